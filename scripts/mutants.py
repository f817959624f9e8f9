#!/usr/bin/env python3
# =============================================================================
# mutants.py
# Draws, applies and runs the planted RTL faults
# =============================================================================
"""Usage:
  mutants.py draw  [--count N]   draw the table once (refuses if it exists)
  mutants.py run   [--ids 1,2]   apply each row to a copy and run its test
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
RESULTS = os.path.join(ROOT, "build", "mutants", "results.tsv")
SEED_TEXT = "kohima-cfr mutant draw"
NOTE = ("# Deliberate test bugs: each row is a one-line fault planted in a copy\n"
        "# of the RTL to show that the named test catches it. None of them is\n"
        "# ever applied to the design itself.\n")

# Units and the test that is expected to catch a fault in each
UNIT_TEST = {
    "kcf_detect": "unit_detect",
    "kcf_halfband": "unit_detect",
    "kcf_excess": "unit_excess",
    "kcf_rsqrt": "unit_excess",
    "kcf_recip": "unit_excess",
    "kcf_ctrl": "top_smoke",
    "kcf_alloc": "top_burst",
    "kcf_cpg": "top_random",
    "kcf_cancel": "top_random",
    "kcf_delay": "top_random",
    "kcf_iteration": "top_random",
    "kcf_window": "top_swap_in_flight",
    "kcf_synth": "top_smoke",
    "kcf_fair": "unit_fair",
    "kcf_regs": "top_regs",
    "kcf_stats": "top_random",
    "kcf_top": "top_random",
    "kcf_axis_slice": "top_random",
}

# Fixed operator list, tried in this order from a per-line start point
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (">>>", ">>"),
    (" + ", " - "),
    (" - ", " + "),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|busy|free|hold|count|cnt|state|commit|win|bank|ready|merge|"
    r"accept|drop|guard|marker|sel|enable|\ben\b|\bwe\b|start|last|full|"
    r"empty|pending|flag|evt|apply|swap|parity|rst|reset|phase|beat|hit|"
    r"write|access|addr|index|select|lowest|reach")


def unit_of(path):
    name = os.path.basename(path)[:-3]
    for unit in sorted(UNIT_TEST, key=len, reverse=True):
        if name.startswith(unit):
            return unit
    return None


def candidate_lines():
    rows = []
    rtl = os.path.join(ROOT, "rtl")
    for name in sorted(os.listdir(rtl)):
        if not name.endswith(".sv") or name.endswith("_pkg.sv"):
            continue
        unit = unit_of(name)
        if unit is None:
            continue
        in_assert = False
        with open(os.path.join(rtl, name)) as handle:
            for number, text in enumerate(handle, start=1):
                stripped = text.strip()
                if stripped.startswith("`ifndef SYNTHESIS"):
                    in_assert = True
                if stripped.startswith("`endif"):
                    in_assert = False
                if in_assert or not stripped or stripped.startswith("//"):
                    continue
                if stripped.startswith(("import", "module", "parameter",
                                        "localparam", "input", "output")):
                    continue
                code = text.split("//")[0]
                # Elaboration-time checks only stop a build
                if "_check" in code:
                    continue
                if not any(old in code for old, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((name, number, code.rstrip("\n"), kind, unit))
    return rows


def mutate(code, start):
    for step in range(len(OPERATORS)):
        old, new = OPERATORS[(start + step) % len(OPERATORS)]
        if old == "!":
            # Logical negation only, never the first character of !=
            match = re.search(r"!(?!=)", code)
            if match is None:
                continue
            return code[:match.start()] + code[match.end():]
        if old in code:
            return code.replace(old, new, 1)
    return None


def shuf(lines, count):
    # shuf with a fixed random source keeps the draw reproducible
    source = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((SEED_TEXT * 4096).encode())
    result = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + source],
        input="\n".join(lines) + "\n", capture_output=True, text=True,
        check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(count):
    if os.path.exists(TABLE):
        sys.exit("mutants.py: the table exists; later draws only add rows")
    rows = candidate_lines()
    keys = {"control": [], "data": []}
    for index, row in enumerate(rows):
        keys[row[3]].append(str(index))
    picked = shuf(keys["control"], count // 2) + \
        shuf(keys["data"], count - count // 2)
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write(NOTE)
        out = csv.writer(handle, delimiter="\t", lineterminator="\n")
        out.writerow(["id", "file", "line", "class", "old", "new", "test"])
        for number, key in enumerate(picked, start=1):
            name, line, code, kind, unit = rows[int(key)]
            new = mutate(code, number)
            out.writerow([number, "rtl/" + name, line, kind, code.strip(),
                          new.strip(), UNIT_TEST[unit]])


def run_one(row):
    work = os.path.join(ROOT, "build", "mutants", "m" + row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        # The line may have moved; it is gone only if its text is
        matches = [n for n, text in enumerate(lines) if row["old"] in text]
        if len(matches) != 1:
            return "line-gone"
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.writelines(lines)
    proc = subprocess.run(["make", "-C", work, "mutant_test",
                           "MUTANT_TEST=" + row["test"]],
                          capture_output=True, text=True)
    output = proc.stdout + proc.stderr
    with open(work + ".log", "w") as handle:
        handle.write(output)
    shutil.rmtree(work, ignore_errors=True)
    # A fault that stops Verilator or the compiler is no kill
    if re.search(r"%Error-|Exiting due to|\berror: ", output):
        return "build-error"
    return "killed" if proc.returncode != 0 else "survived"


def run(ids, jobs):
    with open(TABLE) as handle:
        body = [line for line in handle if not line.startswith("#")]
    rows = [row for row in csv.DictReader(body, delimiter="\t")
            if not ids or row["id"] in ids]
    os.makedirs(os.path.dirname(RESULTS), exist_ok=True)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_one, row): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()
            print(row["id"], row["file"], row["test"], results[row["id"]],
                  flush=True)
    with open(RESULTS, "w") as handle:
        for row in rows:
            handle.write(row["id"] + "\t" + results[row["id"]] + "\n")
    killed = sum(1 for v in results.values() if v == "killed")
    survived = [i for i, v in results.items() if v == "survived"]
    other = len(results) - killed - len(survived)
    print("mutants: %d killed, %d survived, %d did not build or lost their line"
          % (killed, len(survived), other))
    print("%d passed, %d failed" % (killed, len(survived)))
    return 1 if survived else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run"])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--ids", default="")
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count)
    else:
        sys.exit(run([i for i in args.ids.split(",") if i], args.jobs))


if __name__ == "__main__":
    main()
