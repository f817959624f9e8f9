#!/usr/bin/env python3
# =============================================================================
# mutants.py
# Draws, applies and runs the planted RTL faults
# =============================================================================
"""Usage:
  mutants.py draw  [--count N]   draw the table once (refuses if it exists)
  mutants.py draw  --add N [--kind data|control] [--block cfr|dpd]
                   [--units kcf_a,kcf_b]
                                 append N rows on lines not yet drawn, of the
                                 named units only when --units is given
  mutants.py run   [--ids 1,2] [--timeout S]
                                 apply each row to a copy and run its test
  mutants.py copy  --ids 17 --out DIR
                                 write the mutated file of one row to DIR
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
RESULTS = os.path.join(ROOT, "build", "mutants", "results.tsv")
SEED_TEXT = "kohima-cfr mutant draw"
NOTE = ("# Deliberate test bugs: each row is a one-line fault planted in a copy\n"
        "# of the RTL to show that the named test catches it. None of them is\n"
        "# ever applied to the design itself.\n")

COLUMNS = ["id", "file", "line", "class", "old", "new", "test", "status",
           "note"]

# Row states: only active rows are run; an equivalent row is covered by its
# proof under dv/mutants/eqy and a waived row carries its reason in the note
STATES = ("active", "no-build", "line-gone", "equivalent", "waived")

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
    "kcf_fair_band": "unit_band",
    "kcf_band": "unit_band",
    "kcf_band_fft": "unit_fft",
    "kcf_band_rotate": "unit_fft",
    "kcf_regs": "top_regs",
    "kcf_stats": "top_random",
    "kcf_top": "top_random",
    "kcf_axis_slice": "top_random",
    "kcf_dpd_act": "unit_dpd_act",
    "kcf_dpd_env": "unit_dpd_env",
    "kcf_dpd_isqrt": "unit_dpd_env",
    "kcf_dpd_lut": "unit_dpd_lut",
    "kcf_dpd_align": "unit_dpd_align",
    "kcf_dpd_align_post": "unit_dpd_align",
    "kcf_dpd_corr": "unit_dpd_align",
    "kcf_dpd_div": "unit_dpd_align",
    "kcf_dpd_obs": "unit_dpd_obs",
    "kcf_dpd_capture": "unit_dpd_obs",
    "kcf_dpd_frac": "unit_dpd_obs",
    "kcf_dpd_obs_gain": "unit_dpd_obs",
    "kcf_dpd_regs": "dpd_register_map",
    "kcf_dpd_stats": "dpd_statistics",
    "kcf_dpd_top": "dpd_random_ops",
}

# The DPD actuator's units are drawn apart from the CFR's, and its tests run
# through their own make fragment
DPD_PREFIX = "kcf_dpd_"
DPD_MUTANTS_MK = os.path.join("dv", "dpd", "mutants.mk")

# Order in which the rows of a run are started
START_ORDER = {
    "unit_fair": 0,
    "unit_synth": 1,
    "unit_detect": 2,
    "unit_excess": 3,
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


def block_of(unit):
    return "dpd" if unit.startswith(DPD_PREFIX) else "cfr"


def is_dpd_test(test):
    return test.startswith(("dpd_", "unit_dpd_"))


def candidate_lines(block="cfr"):
    rows = []
    rtl = os.path.join(ROOT, "rtl")
    for name in sorted(os.listdir(rtl)):
        if not name.endswith(".sv") or name.endswith("_pkg.sv"):
            continue
        unit = unit_of(name)
        if unit is None or block_of(unit) != block:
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


def read_table():
    with open(TABLE) as handle:
        body = [line for line in handle if not line.startswith("#")]
    rows = list(csv.DictReader(body, delimiter="\t"))
    for row in rows:
        if row.get("status") not in STATES:
            sys.exit("mutants.py: row %s has no valid status" % row["id"])
    return rows


def write_row(out, number, row, kind):
    name, line, code, _, unit = row
    new = mutate(code, number)
    out.writerow([number, "rtl/" + name, line, kind, code.strip(),
                  new.strip(), UNIT_TEST[unit], "active", ""])


def draw(count, block):
    if os.path.exists(TABLE):
        sys.exit("mutants.py: the table exists; later draws only add rows")
    rows = candidate_lines(block)
    keys = {"control": [], "data": []}
    for index, row in enumerate(rows):
        keys[row[3]].append(str(index))
    picked = shuf(keys["control"], count // 2) + \
        shuf(keys["data"], count - count // 2)
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write(NOTE)
        out = csv.writer(handle, delimiter="\t", lineterminator="\n")
        out.writerow(COLUMNS)
        for number, key in enumerate(picked, start=1):
            row = rows[int(key)]
            write_row(out, number, row, row[3])


def draw_more(count, kind, block, units=()):
    # A line already drawn is known by its file and text, because its number
    # can move while the RTL is edited
    table = read_table()
    taken = {(row["file"], row["old"]) for row in table}
    rows = candidate_lines(block)
    keys = [str(index) for index, row in enumerate(rows)
            if row[3] == kind and
            (not units or row[4] in units) and
            ("rtl/" + row[0], row[2].strip()) not in taken]
    picked = shuf(keys, count)
    first = max(int(row["id"]) for row in table) + 1
    with open(TABLE, "a", newline="") as handle:
        out = csv.writer(handle, delimiter="\t", lineterminator="\n")
        for number, key in enumerate(picked, start=first):
            write_row(out, number, rows[int(key)], kind)
            print("added row", number, rows[int(key)][0], rows[int(key)][1])


def apply(row, tree):
    target = os.path.join(tree, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        # The line may have moved; it is gone only if its text is
        matches = [n for n, text in enumerate(lines) if row["old"] in text]
        if len(matches) != 1:
            return False
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.writelines(lines)
    return True


def copy_ignore(directory, names):
    # Build folders of the tree, including the top-level build-* folders
    skipped = {name for name in names if name in ("build", ".git")}
    if os.path.abspath(directory) == ROOT:
        skipped |= {name for name in names if name.startswith("build-")}
    return skipped


def run_one(row, timeout=None):
    work = os.path.join(ROOT, "build", "mutants", "m" + row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=copy_ignore)
    if not apply(row, work):
        shutil.rmtree(work, ignore_errors=True)
        return "line-gone"
    # The copy reads the test cases of the tree, which no row changes, so its
    # compile commands match the tree's and ccache can reuse their objects
    cases = os.path.join(ROOT, "dv", "tests", "cases")
    command = ["make", "-C", work, "mutant_test"]
    if is_dpd_test(row["test"]):
        command = ["make", "-C", work, "-f", DPD_MUTANTS_MK, "dpd_mutant_test"]
    proc = subprocess.Popen(command + ["MUTANT_TEST=" + row["test"],
                                       "TB_CASES_DIR=" + cases],
                            stdout=subprocess.PIPE, stderr=subprocess.PIPE,
                            text=True, start_new_session=True)
    timed_out = False
    try:
        stdout, stderr = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        stdout, stderr = proc.communicate()
        timed_out = True
    output = stdout + stderr
    with open(work + ".log", "w") as handle:
        handle.write(output)
    shutil.rmtree(work, ignore_errors=True)
    # A fault that stops Verilator or the compiler is no kill, and neither is
    # a wall-clock time-out or a test name that no make target knows
    if timed_out:
        return "timeout"
    if "unknown mutant test" in output:
        return "no-test"
    # The DPD unit testbenches print their own lower-case error lines, so
    # only a compiler's file:line: error counts there
    build_error = r"%Error-|Exiting due to|\berror: "
    if is_dpd_test(row["test"]):
        build_error = r"%Error-|Exiting due to|^\S+:\d+:(\d+:)? (fatal )?error: "
    if re.search(build_error, output, re.MULTILINE):
        return "build-error"
    return "killed" if proc.returncode != 0 else "survived"


def run(ids, jobs, timeout=None):
    table = read_table()
    if ids:
        rows = [row for row in table if row["id"] in ids]
    else:
        rows = [row for row in table if row["status"] == "active"]
    os.makedirs(os.path.dirname(RESULTS), exist_ok=True)
    results = {}
    # Unit rows start first, slowest unit first: their builds share little
    # with the tree's, while a top-level row mostly reuses the tree's objects
    start = sorted(rows, key=lambda row: START_ORDER.get(row["test"],
                                                         len(START_ORDER)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_one, row, timeout): row for row in start}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()
            print(row["id"], row["file"], row["test"], results[row["id"]],
                  flush=True)
    with open(RESULTS, "w") as handle:
        for row in rows:
            handle.write(row["id"] + "\t" + results[row["id"]] + "\n")

    # Summary over the rows run, then the rows left out of the run
    killed = [r["id"] for r in rows if results[r["id"]] == "killed"]
    survived = [r["id"] for r in rows if results[r["id"]] == "survived"]
    broken = [r["id"] for r in rows
              if results[r["id"]] in ("build-error", "line-gone")]
    stopped = [r["id"] for r in rows
               if results[r["id"]] in ("timeout", "no-test")]
    failed = [r["id"] for r in rows if r["status"] == "active" and
              results[r["id"]] != "killed"]
    print("mutants: %d killed, %d survived, %d did not build or lost their line"
          % (len(killed), len(survived), len(broken)))
    if stopped:
        print("timed out or without a known test: " + " ".join(stopped))
    for state in STATES[1:]:
        left = [r["id"] for r in table
                if r["status"] == state and r not in rows]
        if left:
            print("not run, %s: %s" % (state, " ".join(left)))
    if failed:
        print("active rows not killed: " + " ".join(failed))
    print("%d passed, %d failed" % (len(killed), len(survived)))
    return 1 if failed else 0


def copy_file(ident, out):
    # The mutated file alone, for an equivalence proof against the RTL
    row = [r for r in read_table() if r["id"] == ident][0]
    tree = os.path.join(out, "tree")
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(os.path.dirname(os.path.join(tree, row["file"])))
    shutil.copy(os.path.join(ROOT, row["file"]), os.path.join(tree, row["file"]))
    if not apply(row, tree):
        sys.exit("mutants.py: the line of row %s is gone" % ident)
    shutil.move(os.path.join(tree, row["file"]),
                os.path.join(out, os.path.basename(row["file"])))
    shutil.rmtree(tree)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run", "copy"])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--add", type=int, default=0)
    parser.add_argument("--kind", choices=["control", "data"], default="data")
    parser.add_argument("--block", choices=["cfr", "dpd"], default="cfr")
    parser.add_argument("--units", default="",
                        help="comma-separated units that a draw takes lines from")
    parser.add_argument("--timeout", type=float, default=3600.0,
                        help="wall-clock limit of one row, seconds")
    parser.add_argument("--ids", default="")
    parser.add_argument("--jobs", type=int, default=max(2, os.cpu_count() // 2))
    parser.add_argument("--out", default="")
    args = parser.parse_args()
    if args.command == "draw" and args.add:
        draw_more(args.add, args.kind, args.block,
                  tuple(u for u in args.units.split(",") if u))
    elif args.command == "draw":
        draw(args.count, args.block)
    elif args.command == "copy":
        copy_file(args.ids, args.out)
    else:
        sys.exit(run([i for i in args.ids.split(",") if i], args.jobs,
                     args.timeout))


if __name__ == "__main__":
    main()
