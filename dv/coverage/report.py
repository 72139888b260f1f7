#!/usr/bin/env python3
"""Merge the coverage runs and give line and branch coverage of the shipped RTL."""

import argparse
import fnmatch
import os
import subprocess
import sys


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_lines(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")


def run_state(folder, stopped):
    """Whether a run counts, and why not."""
    log = os.path.join(folder, "sim.log")
    if not os.path.isfile(log):
        return "not run"
    text = "\n".join(read_lines(log))
    if "%Error" in text or "%Fatal" in text or ": timeout," in text or ": build error" in text:
        return "failed"
    if not os.path.isfile(os.path.join(folder, "coverage.dat")):
        return "no coverage data"
    if "TEST PASSED" in text.splitlines():
        return "pass"
    if stopped and "run stopped at cycle" in text:
        return "stopped"
    return "failed"


def parse_info(path, root):
    """Verilator's line counts by repository path, from its lcov tracefile."""
    files = {}
    lines = None
    for number, line in enumerate(read_lines(path), 1):
        key, _, value = line.partition(":")
        if key == "SF":
            lines = files.setdefault(os.path.relpath(os.path.realpath(value), root), {})
        elif key == "DA" and lines is not None:
            line_number, count = (int(field) for field in value.split(",")[:2])
            lines[line_number] = lines.get(line_number, 0) + count
        elif key == "end_of_record":
            lines = None
        elif key not in ("TN", "BRDA", "LF", "LH", "BRF", "BRH"):
            fail(f"{path}:{number}: unparsed line: {line}")
    return files


def parse_branches(path, root):
    """Branch points by repository path, each the sum over every instance of the module."""
    files = {}
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("#"):
            continue
        if not line.startswith("C '") or "' " not in line:
            fail(f"{path}:{number}: unparsed line: {line}")
        key, _, count = line[3:].rpartition("' ")
        fields = dict(field.split("\x02", 1) for field in key.split("\x01")[1:])
        if fields.get("t") != "branch":
            continue
        source = os.path.relpath(os.path.realpath(fields["f"]), root)
        point = (int(fields["l"]), int(fields["n"]), fields["o"])
        branches = files.setdefault(source, {})
        branches[point] = branches.get(point, 0) + int(count)
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True)
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--stopped", nargs="*", default=[])
    parser.add_argument("--shipped", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--goal", type=float, required=True)
    parser.add_argument("--cpu")
    parser.add_argument("--known", help="known-issues list, whose line 'coverage: reason' lets a missed goal pass")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    root = os.getcwd()

    patterns = []
    for line in read_lines(args.exclusions):
        if line.strip() and not line.startswith("#"):
            patterns.append(line.split()[0])

    def excluded(path):
        return any(fnmatch.fnmatch(os.path.join(root, path), pattern) for pattern in patterns)

    # runs
    counted = []
    refused = []
    for test in args.units + args.stopped:
        state = run_state(os.path.join(args.runs, test), test in args.stopped)
        if state in ("pass", "stopped"):
            counted.append(os.path.join(args.runs, test, "coverage.dat"))
        else:
            refused.append(f"{test}: {state}")
    if not counted:
        fail("no run with coverage data")

    # merge
    info = os.path.join(args.out, "coverage.info")
    merged = os.path.join(args.out, "coverage.dat")
    merge = subprocess.run(["verilator_coverage", "--write", merged, "--write-info", info] + counted,
                           capture_output=True, text=True)
    if merge.returncode != 0:
        fail(f"verilator_coverage failed: {merge.stderr.strip()}")
    files = parse_info(info, root)
    branch_files = parse_branches(merged, root)

    # shipped files: counted, excluded, without countable lines or missing
    read_sources = set()
    for folder, _, names in os.walk(os.path.join(args.runs, "obj")):
        for name in names:
            if name.endswith("__verFiles.dat"):
                for line in read_lines(os.path.join(folder, name)):
                    fields = line.split()
                    if len(fields) >= 3 and fields[0] == "S":
                        read_sources.add(os.path.relpath(os.path.realpath(fields[-1].strip('"')), root))
    rows = []
    missing = []
    uncounted = []
    totals = [0, 0, 0, 0]
    for path in read_lines(args.shipped):
        if not path.strip() or excluded(path):
            continue
        if path not in files:
            (uncounted if path in read_sources else missing).append(path)
            continue
        lines = files[path]
        branches = branch_files.get(path, {})
        figures = [sum(1 for count in lines.values() if count > 0), len(lines),
                   sum(1 for count in branches.values() if count > 0), len(branches)]
        totals = [total + figure for total, figure in zip(totals, figures)]
        rows.append((path, figures))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    report = []
    report.append(f"{'file':56} {'lines':>13} {'branches':>13}")
    for path, (line_hit, line_total, branch_hit, branch_total) in rows:
        report.append(f"{path:56} {line_hit:5}/{line_total:<5} {branch_hit:5}/{branch_total:<5}"
                      f" {percent(line_hit, line_total):5.1f} % {percent(branch_hit, branch_total):5.1f} %")
    for path in uncounted:
        report.append(f"{path:56} read, no countable line")
    for path in missing:
        report.append(f"{path:56} NOT READ by any coverage run")
    report.append(f"runs counted: {len(counted)} of {len(args.units) + len(args.stopped)}"
                  f" ({len(args.stopped)} top-level runs stopped early)")
    for line in refused:
        report.append(f"run not counted: {line}")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    report.append(f"lines: {totals[0]} of {totals[1]}, {line_percent:.1f} %")
    report.append(f"branches: {totals[2]} of {totals[3]}, {branch_percent:.1f} %")
    if args.cpu:
        cpu = sum(float(value) for line in read_lines(args.cpu)
                  if len(line.split()) == 2 and line.replace(".", "").replace(" ", "").isdigit()
                  for value in line.split())
        report.append(f"runs: {cpu:.0f} CPU s, builds and models included")
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report[-(5 + len(refused) + (1 if args.cpu else 0)):]))

    complete = not missing and not refused
    met = line_percent >= args.goal and branch_percent >= args.goal
    print(f"coverage: lines {line_percent:.1f} %, branches {branch_percent:.1f} %, goal {args.goal:g} %"
          f" {'met' if met else 'NOT MET'}, {len(missing)} shipped files not read,"
          f" {len(refused)} runs not counted (per file in {args.out}/summary.txt)")

    # a missed goal listed as a known issue does not fail, as a listed test in make test
    known = None
    if args.known and complete and not met:
        for line in read_lines(args.known):
            if line.startswith("coverage:"):
                known = line.partition(":")[2].strip()
    if known is not None:
        print(f"KNOWN  coverage   {known}")
    sys.exit(0 if complete and (met or known is not None) else 1)


if __name__ == "__main__":
    main()
