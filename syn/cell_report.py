#!/usr/bin/env python3
"""Standard cells per unit and per submodule instance from a Yosys stat report, RAM macros excluded."""
import argparse
import re
import sys

MACRO = re.compile(r"^fake(ram|regfile)")
FLOP = re.compile(r"^(DFF|ASYNC_DFF|SDF|DHL|DLL|ICG)")
BUFFER = re.compile(r"^(BUF|HB)")
HEADER = re.compile(r"^=== (.+) ===$")
COUNT = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")
KINDS = ("flops", "buffers", "logic")


def read_modules(path):
    """Map each module to its cell and submodule counts, as Yosys lists them."""
    modules = {}
    name = None
    for line in open(path, encoding="utf-8"):
        header = HEADER.match(line.strip())
        if header:
            name = header.group(1)
            if name == "design hierarchy":
                break
            modules[name] = {}
            continue
        count = COUNT.match(line)
        if name and count and count.group(3) not in ("cells", "wires", "ports"):
            modules[name][count.group(3)] = int(count.group(1))
        elif name and re.match(r"^\s+(\d+)\s+-\s+(\S+)$", line):
            # submodule lines carry no area: "   1   -   name"
            sub = re.match(r"^\s+(\d+)\s+-\s+(\S+)$", line)
            if sub.group(2) in ("submodules", "wires", "ports", "memories", "processes"):
                continue
            modules[name][sub.group(2)] = int(sub.group(1))
    return modules


def kind(cell_type):
    if FLOP.match(cell_type):
        return "flops"
    if BUFFER.match(cell_type):
        return "buffers"
    return "logic"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stat")
    parser.add_argument("--top", required=True)
    parser.add_argument("--limit", type=int, default=150000)
    args = parser.parse_args()

    modules = read_modules(args.stat)
    if args.top not in modules:
        sys.exit(f"FAIL: module {args.top} not found in {args.stat}")

    def split(name):
        counts = dict.fromkeys(KINDS, 0)
        for cell_type, n in modules[name].items():
            if cell_type in modules:
                for k, v in split(cell_type).items():
                    counts[k] += n * v
            elif not MACRO.match(cell_type):
                counts[kind(cell_type)] += n
        return counts

    def macros(name, counts):
        for cell_type, n in modules[name].items():
            if cell_type in modules:
                macros(cell_type, counts)
            elif MACRO.match(cell_type):
                counts[cell_type] = counts.get(cell_type, 0) + n
        return counts

    def row(label, counts, indent=""):
        total = sum(counts.values())
        print(f"{indent + label:<44} {total:>8} {counts['flops']:>8} "
              f"{counts['buffers']:>8} {counts['logic']:>8}")

    print(f"{'unit / instance':<44} {'cells':>8} {'flops':>8} {'buffers':>8} {'logic':>8}")
    for unit in sorted(t for t in modules[args.top] if t in modules):
        unit_name = unit.partition("$")[0]
        row(unit_name, split(unit))
        children = sorted(t for t in modules[unit] if t in modules)
        for child in children:
            instance = child.partition("$")[2].split(f"{unit.partition('$')[2]}.")[-1]
            row(instance, split(child), "  ")
        if children:
            local = dict.fromkeys(KINDS, 0)
            for cell_type, n in modules[unit].items():
                if cell_type not in modules and not MACRO.match(cell_type):
                    local[kind(cell_type)] += n
            row("(unit's own logic)", local, "  ")
    top_local = dict.fromkeys(KINDS, 0)
    for cell_type, n in modules[args.top].items():
        if cell_type not in modules and not MACRO.match(cell_type):
            top_local[kind(cell_type)] += n
    row("top-level logic", top_local)
    totals = split(args.top)
    row("total", totals)
    for macro, n in sorted(macros(args.top, {}).items()):
        print(f"RAM macro {macro}: {n}")

    cells = sum(totals.values())
    if cells > args.limit:
        print(f"FAIL: {cells} standard cells, limit {args.limit}")
        sys.exit(1)
    print(f"PASS: {cells} standard cells, limit {args.limit}")


if __name__ == "__main__":
    main()
