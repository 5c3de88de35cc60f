#!/usr/bin/env python3
"""Die and core area of one unit, sized for its cells or its ports."""

import argparse
import math
import re
import sys

MARGIN = 2.0


def port_bits(netlist, top):
    """Port bits of the top module in a Yosys netlist."""
    bits = 0
    inside = False
    with open(netlist) as text:
        for line in text:
            if not inside:
                inside = re.match(r"\s*module\s+\\?" + re.escape(top) + r"\s*\(", line) is not None
                continue
            if re.match(r"\s*endmodule", line):
                return bits
            match = re.match(r"\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(.*);", line)
            if match:
                width = abs(int(match[2]) - int(match[3])) + 1 if match[2] else 1
                bits += width * len(match[4].split(","))
    sys.exit(f"FAIL: module {top} not found in {netlist}")


def chip_area(stat, top):
    """Area of the top with its submodules, or of the top alone if it has none."""
    text = open(stat).read()
    for kind in ("top module", "module"):
        match = re.search(f"Chip area for {kind} '\\\\?{re.escape(top)}':\\s*([\\d.]+)", text)
        if match:
            return float(match[1])
    sys.exit(f"FAIL: no chip area of {top} in {stat}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--pin-pitch", type=float, required=True)
    parser.add_argument("--utilization", type=float, required=True)
    parser.add_argument("netlist")
    parser.add_argument("stat")
    args = parser.parse_args()

    bits = port_bits(args.netlist, args.top)
    area = chip_area(args.stat, args.top)
    side = max(math.sqrt(area * 100 / args.utilization), bits * args.pin_pitch / 4)
    side = math.ceil(side)
    die = side + 2 * MARGIN
    print(f"0 0 {die} {die};{MARGIN} {MARGIN} {side + MARGIN} {side + MARGIN}")
    print(f"{args.top}: {bits} port bits, {area:.0f} um2 of cells, core {side} um square",
          file=sys.stderr)


if __name__ == "__main__":
    main()
