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

CELLS_LINE = re.compile(r"^\s*\d+\s+([0-9.]+(?:[eE][+-]?\d+)?)\s+cells$", re.M)
PORTS_LINE = re.compile(r"^\s*(\d+)\s+-\s+port bits$", re.M)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stat", type=Path, required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--margin", type=float, required=True)
    parser.add_argument("--pin-pitch", type=float, required=True)
    parser.add_argument("--spare", type=float, required=True)
    args = parser.parse_args()

    text = args.stat.read_text()
    cells = CELLS_LINE.search(text)
    ports = PORTS_LINE.search(text)
    if not cells or not ports:
        print(f"error: {args.stat} has no cell area or port bits", file=sys.stderr)
        return 1
    area = float(cells[1])
    pins = int(ports[1])

    # Die side at which the edge holds every pin, spare included
    side = pins * args.pin_pitch * args.spare / 4
    core = side - 2 * args.margin
    utilization = args.target
    if core > 0:
        utilization = min(utilization, 100 * area / core**2)

    # Rounded down, so the die is never smaller than the pins need
    print(f"{math.floor(utilization * 100) / 100:.2f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
