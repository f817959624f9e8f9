#!/usr/bin/env python3
# =============================================================================
# shell_ports.py
# Ports of a shell run that only pass a net through
# =============================================================================

import argparse
import json
import sys
from pathlib import Path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--json", type=Path, required=True)
    parser.add_argument("--top", required=True)
    args = parser.parse_args()

    design = json.loads(args.json.read_text())
    if args.top not in design["modules"]:
        print(f"error: {args.json} has no module {args.top}", file=sys.stderr)
        return 1
    module = design["modules"][args.top]
    ports = module["ports"]

    used = set()
    for cell in module["cells"].values():
        for bits in cell["connections"].values():
            used.update(bit for bit in bits if isinstance(bit, int))

    inputs = set()
    for port in ports.values():
        if port["direction"] == "input":
            inputs.update(port["bits"])

    # An output bit that is an input bit passes a net through, and an input
    # bit that reaches no cell is then unused
    def dropped(name, port):
        if port["direction"] == "output":
            return [bit in inputs for bit in port["bits"]]
        if name == "clk":
            return [False for bit in port["bits"]]
        return [bit not in used for bit in port["bits"]]

    # A port of which only some bits go is split into bits first
    for name, port in ports.items():
        flags = dropped(name, port)
        if all(flags):
            print(f"drop {name}")
        elif any(flags):
            print(f"split {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
