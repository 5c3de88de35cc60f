#!/usr/bin/env python3
"""Standard cells per unit and in total from a Yosys stat report, RAM macros excluded."""
import argparse
import re
import sys

MACRO = re.compile(r"^fake(ram|regfile)")


def read_modules(path):
    modules = {}
    name = None
    in_cells = False
    for line in open(path, encoding="utf-8"):
        header = re.match(r"^=== (.+) ===$", line.strip())
        if header:
            name = header.group(1)
            if name == "design hierarchy":
                break
            modules[name] = {}
            continue
        cell = re.match(r"^\s+(\d+)\s+\S+\s+(\S+)$", line)
        if cell and cell.group(2) == "cells":
            in_cells = True
        elif name and cell and in_cells:
            modules[name][cell.group(2)] = int(cell.group(1))
        else:
            in_cells = False
    return modules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stat")
    parser.add_argument("--top", required=True)
    parser.add_argument("--limit", type=int, default=150000)
    args = parser.parse_args()

    modules = read_modules(args.stat)
    if args.top not in modules:
        sys.exit(f"FAIL: module {args.top} not found in {args.stat}")

    def standard(name):
        return sum(n for t, n in modules[name].items() if t not in modules and not MACRO.match(t))

    def macros(name, counts):
        for cell_type, n in modules[name].items():
            if cell_type in modules:
                macros(cell_type, counts)
            elif MACRO.match(cell_type):
                counts[cell_type] = counts.get(cell_type, 0) + n
        return counts

    def total(name):
        return standard(name) + sum(
            n * total(t) for t, n in modules[name].items() if t in modules)

    print(f"{'unit':<32} {'instance':<20} {'cells':>8}")
    for cell_type in sorted(t for t in modules[args.top] if t in modules):
        unit, _, instance = cell_type.partition("$")
        print(f"{unit:<32} {instance.split('.')[-1]:<20} {total(cell_type):>8}")
    print(f"{'top-level logic':<53} {standard(args.top):>8}")
    cells = total(args.top)
    print(f"{'total':<53} {cells:>8}")
    for macro, n in sorted(macros(args.top, {}).items()):
        print(f"RAM macro {macro}: {n}")

    if cells > args.limit:
        print(f"FAIL: {cells} standard cells, limit {args.limit}")
        sys.exit(1)
    print(f"PASS: {cells} standard cells, limit {args.limit}")


if __name__ == "__main__":
    main()
