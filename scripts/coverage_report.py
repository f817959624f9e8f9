#!/usr/bin/env python3
# =============================================================================
# coverage_report.py
# Line, branch and cover point figures from Verilator data
# =============================================================================

import argparse
import collections
import fnmatch
import pathlib
import re
import shlex
import sys

# Cover points of the test plan and the cover statements that make them up
PLAN_POINTS = {
    "Qualified peak in each detection position": [
        "c_peak_position_0", "c_peak_position_1", "c_peak_position_2", "c_peak_position_3"],
    "Peak qualified only by the parabolic height": ["c_peak_parabola_only"],
    "Two peaks closer than the guard across a lane edge": ["c_guard_pair_lane_edge"],
    "Two peaks closer than the guard across a beat edge": ["c_guard_pair_beat_edge"],
    "Merged peak": ["c_merged_peak"],
    "Secondary peak started": ["c_secondary_start"],
    "Secondary peak merged in a later iteration": ["c_secondary_merged"],
    "Dropped peak with every generator busy": ["c_dropped_peak"],
    "Generator reused on the first free beat": ["c_reuse_first_free"],
    "Start in each lane and phase": [
        "c_start_lane_0_phase_0", "c_start_lane_0_phase_1",
        "c_start_lane_1_phase_0", "c_start_lane_1_phase_1"],
    "Saturation in cancellation": ["c_saturation"],
    "Saturation counted in the injected energy": ["c_saturation_injected"],
    "Marker inside a measured window": ["c_marker_measured_window"],
    "Window after a swap split by the new bank record": ["c_swap_window_end"],
    "Window start with a complete pulse": ["c_start_with_pulse"],
    "Window start with a build in progress": ["c_start_while_building"],
    "Window start in the cycle its pulse is ready": ["c_start_at_ready"],
    "Pass waiting for the bank of the previous window": ["c_pass_waited_bank"],
    "Commit with no enabled carrier": ["c_commit_empty_table"],
    "Marker inside the minimum window": ["c_short_window_marker"],
    "Shadow write while a commit is pending": ["c_shadow_write_pending"],
    "Prototype write to a slot in use": ["c_proto_write_in_use"],
    "Backpressure for more than one pulse length": ["c_long_backpressure"],
    "Reset with pulses running and a build in progress": ["c_reset_in_operation"],
    "Window with no power in any bin": ["c_band_total_zero"],
    "Enabled carrier with an empty band": ["c_band_empty"],
    "Stall while band sums drain": ["c_band_drain_stall"],
    "Reset while band sums drain": ["c_band_reset_pending"],
}

# Unit testbench tops and the unit tests of the test plan that run them
UNIT_TESTS = {
    "kcf_detect": "unit_detect",
    "kcf_excess": "unit_excess",
    "kcf_ctrl": "unit_synth",
    "kcf_fair_math": "unit_synth",
    "kcf_fair": "unit_fair",
    "kcf_band_fft_tb": "unit_fft",
    "kcf_fair_band": "unit_band",
}

# -----------------------------------------------------------------------------
# Input
# -----------------------------------------------------------------------------


def parse_lines(spans):
    """Source lines of a point, from a list such as 113,129-131."""
    lines = set()
    for span in filter(None, spans.split(",")):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    """Counts and source lines per point, merged over hierarchy and build."""
    counts = collections.Counter()
    spans = collections.defaultdict(set)
    with open(path, encoding="latin-1") as data:
        for line in data:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            key = (fields["f"], int(fields["l"]), int(fields["n"]), fields["t"], fields.get("o", ""))
            counts[key] += int(match.group(2))
            spans[key] |= parse_lines(fields.get("S", fields["l"]))
    return counts, spans


def read_plan(path):
    """Rows of the cover point table, as (name, planned tests)."""
    text = pathlib.Path(path).read_text().split("Cover points", 1)[1]
    rows = []
    rules = 0
    for line in text.splitlines():
        if re.match(r"^=+(\s+=+)+\s*$", line):
            rules += 1
            if rules == 3:
                break
            continue
        if rules == 2 and line.strip():
            name, tests = re.split(r"\s{2,}", line.strip(), maxsplit=1)
            rows.append((name, {test.strip() for test in tests.split(",")}))
    return rows


def read_waivers(path, root):
    """Waivers as (file, kind, lines, text), checked against the source."""
    waivers = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        words = shlex.split(line)
        if len(words) < 4 or ":" not in words[0]:
            sys.exit(f"{path}:{number}: expected file:line, kind, quoted source line and reason")
        source, start = words[0].rsplit(":", 1)
        kind, text = words[1], words[2]
        code = (root / source).read_text().splitlines()
        start = int(start)
        if start > len(code) or code[start - 1].strip() != text:
            sys.exit(f"{path}:{number}: {source}:{start} no longer reads '{text}'")
        lines = {start}
        if kind == "body":
            end = start
            while not code[end - 1].strip().startswith("endfunction"):
                end += 1
            lines = set(range(start, end + 1))
        waivers.append((source, kind, lines, text))
    return waivers


def run_name(path):
    """Test and build of one run's data file."""
    top, build, test = path.stem.split("-", 2)
    if top == "kcf_top":
        return test, build
    return UNIT_TESTS.get(top, top), build


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------


def figure(hit, total):
    share = 100.0 * hit / total if total else 100.0
    return f"{hit:>5}/{total:<5} {share:5.1f}%", share


def check_plan(plan, counts, runs, failures):
    """Hits of the test plan's cover points, and the runs that reached them."""
    hits = collections.Counter()
    for key, count in counts.items():
        if key[3] == "user":
            hits[key[4]] += count
    reached = collections.defaultdict(set)
    for path in runs:
        test, build = run_name(pathlib.Path(path))
        run_counts, _ = read_points(path)
        for key, count in run_counts.items():
            if key[3] == "user" and count > 0:
                reached[key[4]].add((test, build))

    print("\nCover points")
    for name, planned in read_plan(plan):
        labels = PLAN_POINTS.get(name)
        if labels is None:
            failures.append(f"cover point without a cover statement: {name}")
            print(f"  {'none':>8}  {name}")
            continue
        tests = collections.defaultdict(set)
        for label in labels:
            for test, build in reached[label]:
                tests[test].add(build)
        found = ", ".join(f"{test} ({', '.join(sorted(tests[test]))})" for test in sorted(tests))
        print(f"  {min(hits[label] for label in labels):>8}  {name}: {found or 'not hit'}")
        if tests and not planned & set(tests):
            print(f"  {'':>8}  not reached by {', '.join(sorted(planned))}")
        for label in labels:
            if label not in hits:
                failures.append(f"cover statement missing from the data: {label}")
            elif hits[label] == 0:
                failures.append(f"cover point not hit: {name} ({label})")


def main():
    parser = argparse.ArgumentParser(description="Coverage figures and cover point check")
    parser.add_argument("merged", help="merged coverage data")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--plan", help="test plan with the cover point table")
    parser.add_argument("--waivers", required=True, help="exclusion list")
    parser.add_argument("--runs", nargs="*", default=[], help="data files of the single runs")
    parser.add_argument("--minimum", type=float, default=90.0, help="required percentage")
    parser.add_argument("--include", default="rtl/*", help="counted sources, as a pattern")
    args = parser.parse_args()

    root = pathlib.Path(args.root)
    counts, spans = read_points(args.merged)
    failures = []

    # Exclusions
    waived = set()
    waivers = read_waivers(args.waivers, root)
    for source, kind, lines, text in waivers:
        matched = [key for key in counts if key[0] == source and key[1] in lines and
                   key[3] != "user" and kind in ("body", key[4])]
        if not matched:
            failures.append(f"waiver matches no point: {source} {kind} '{text}'")
        for key in matched:
            if counts[key] > 0:
                failures.append(f"waived point was hit: {source}:{key[1]} {key[3]} {key[4]}")
            waived.add(key)

    # A source line is covered when every line point that spans it was hit
    line_hit = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    missed = collections.defaultdict(list)
    for key, count in sorted(counts.items()):
        source, line, _, kind, comment = key
        if not fnmatch.fnmatch(source, args.include) or kind not in ("line", "branch") or \
                key in waived:
            continue
        module = pathlib.Path(source).stem
        if kind == "line":
            for number in spans[key]:
                line_hit[module][number] = line_hit[module].get(number, True) and count > 0
        else:
            branches[module][1] += 1
            branches[module][0] += count > 0
        if count == 0:
            missed[module].append((line, kind, comment))

    print(f"{'Module':<20} {'Lines':>19} {'Branches':>19}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for module in sorted(set(line_hit) | set(branches)):
        lines = [sum(line_hit[module].values()), len(line_hit[module])]
        for index in (0, 1):
            total_lines[index] += lines[index]
            total_branches[index] += branches[module][index]
        print(f"{module:<20} {figure(*lines)[0]:>19} {figure(*branches[module])[0]:>19}")
    line_text, line_share = figure(*total_lines)
    branch_text, branch_share = figure(*total_branches)
    print(f"{'all':<20} {line_text:>19} {branch_text:>19}")
    print(f"{len(waived)} points excluded by {len(waivers)} waivers")

    if line_share < args.minimum:
        failures.append(f"line coverage {line_share:.1f}% is below {args.minimum}%")
    if branch_share < args.minimum:
        failures.append(f"branch coverage {branch_share:.1f}% is below {args.minimum}%")

    # Uncovered points with their source
    if missed:
        print("\nUncovered points")
        for module in sorted(missed):
            code = (root / "rtl" / f"{module}.sv").read_text().splitlines()
            for line, kind, comment in missed[module]:
                place = f"rtl/{module}.sv:{line}"
                print(f"  {place:<26} {kind:<6} {comment:<9} {code[line - 1].strip()}")

    # Cover points of the test plan, where the block has them
    if args.plan:
        check_plan(args.plan, counts, args.runs, failures)

    if failures:
        print("\nCoverage check failed")
        for failure in failures:
            print(f"  {failure}")
        return 1
    print("\nCoverage check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
