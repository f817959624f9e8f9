#!/usr/bin/env python3
# =============================================================================
# utilization.py
# Core utilization that leaves room for every pin
# =============================================================================

import argparse
import math
import re
import sys
from pathlib import Path

MODULE_LINE = re.compile(r"^=== (\S+) ===$", re.M)
AREA_LINE = re.compile(r"^\s*Chip area for module '\\?(\S+)': ([0-9.]+)$", re.M)
PORTS_LINE = re.compile(r"^\s*(\d+)\s+-\s+port bits$", re.M)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stat", type=Path, required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--margin", type=float, required=True)
    parser.add_argument("--pin-pitch", type=float, required=True)
    parser.add_argument("--spare", type=float, required=True)
    parser.add_argument("--corner", type=float, required=True)
    parser.add_argument("--min-core", type=float, required=True)
    args = parser.parse_args()

    # The flow's netlist is flat, so the statistics hold the top alone
    text = args.stat.read_text()
    modules = MODULE_LINE.findall(text)
    areas = AREA_LINE.findall(text)
    ports = PORTS_LINE.findall(text)
    if len(modules) != 1 or len(areas) != 1 or len(ports) != 1:
        print(f"error: {args.stat} does not hold exactly one module with its area and port bits",
              file=sys.stderr)
        return 1
    area = float(areas[0][1])
    pins = int(ports[0])

    # Die side at which the edge holds every pin, with the spare and the
    # positions that the placer keeps free at each corner, and a core wide
    # enough for the power straps
    side = pins * args.pin_pitch * args.spare / 4 + args.corner
    core = max(side - 2 * args.margin, args.min_core)
    utilization = min(args.target, 100 * area / core**2)

    # Rounded down, so the die is never smaller than the pins need
    utilization = math.floor(utilization * 100) / 100
    if utilization <= 0:
        print(f"error: no utilization leaves room for {pins} pins around {area} um2", file=sys.stderr)
        return 1
    print(f"{utilization:.2f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
