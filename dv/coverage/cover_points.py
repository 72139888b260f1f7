#!/usr/bin/env python3
"""Sum the COVER lines of simulation logs and list every bin as hit or not, with its runs."""

import argparse
import fnmatch
import os
import sys


def run_name(log):
    return os.path.basename(os.path.dirname(os.path.abspath(log)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reasons", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("logs", nargs="*")
    args = parser.parse_args()

    counts = {}
    hit_by = {}
    runs = []
    for log in args.logs:
        with open(log, errors="replace") as handle:
            lines = [line.split() for line in handle if line.startswith("COVER ")]
        if not lines:
            continue
        runs.append(run_name(log))
        for fields in lines:
            if len(fields) != 3 or not fields[2].isdigit():
                sys.exit(f"cover points: {log}: unparsed line: {' '.join(fields)}")
            counts[fields[1]] = counts.get(fields[1], 0) + int(fields[2])
            if int(fields[2]) > 0:
                hit_by.setdefault(fields[1], []).append(run_name(log))
    if not runs:
        sys.exit("cover points: no run with cover points")

    reasons = []
    with open(args.reasons) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                pattern, _, reason = line.rstrip("\n").partition("\t")
                reasons.append((pattern, reason.strip()))

    report = []
    unlisted = 0
    listed = 0
    for name in sorted(counts):
        if counts[name] > 0:
            names = sorted(hit_by[name])
            shown = ", ".join(names[:3]) + (f" and {len(names) - 3} more" if len(names) > 3 else "")
            report.append(f"{name:40} hit      {counts[name]:<10} {shown}")
            continue
        reason = next((text for pattern, text in reasons if fnmatch.fnmatch(name, pattern)), None)
        if reason is None:
            unlisted += 1
            report.append(f"{name:40} NOT HIT  no reason listed")
        else:
            listed += 1
            report.append(f"{name:40} not hit  {reason}")
    hit = len(counts) - listed - unlisted
    report.append(f"runs read: {' '.join(sorted(runs))}")
    report.append(f"cover points: {hit} of {len(counts)} bins hit over {len(runs)} runs,"
                  f" {listed} not hit with a listed reason, {unlisted} not hit and not listed")
    with open(args.out, "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))


if __name__ == "__main__":
    main()
