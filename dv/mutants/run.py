#!/usr/bin/env python3
import argparse
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test", "waiver"]
MAX_WAIVED = 2
PROVED = "equivalent, proved by "


def read_table():
    lines = (HERE / "mutants.tsv").read_text().splitlines()
    rows = [line.split("\t") for line in lines if line and not line.startswith("#")]
    if rows[0] != COLUMNS:
        sys.exit(f"mutants: unexpected columns {rows[0]}")
    for row in rows[1:]:
        if len(row) != len(COLUMNS):
            sys.exit(f"mutants: row {row[0]} has {len(row)} columns")
    return [dict(zip(COLUMNS, row)) for row in rows[1:]]


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)

    def skipped(folder, names):
        if Path(folder) == ROOT:
            return [name for name in names if name in ("build", ".git")]
        return [name for name in names if name == "__pycache__"]

    shutil.copytree(ROOT, destination, ignore=skipped, symlinks=True)


def run_test(tree, test, timeout):
    # A wall-clock limit ends the run without a verdict, so it never counts as a kill.
    with open(tree / "run.log", "w") as log:
        try:
            subprocess.run(["make", "-C", str(tree), f"test-{test}"], stdout=log,
                           stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return "timeout"
    verdicts = list(tree.glob(f"build/*/{test}/verdict"))
    if len(verdicts) != 1:
        return "not run"
    return verdicts[0].read_text().strip()


def mutated(row, tree):
    path = tree / row["file"]
    if not path.is_file():
        return None
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        return None
    lines[number - 1] = row["new"]
    return "\n".join(lines)


def apply(row, tree):
    text = mutated(row, tree)
    if text is None:
        return False
    (tree / row["file"]).write_text(text)
    return True


def prove(row, tree, timeout):
    # the proof reads the unmutated tree and writes the mutant beside its own run
    script = Path(row["waiver"][len(PROVED):].strip())
    if script.parent != Path("dv/mutants/eqy") or not (tree / script).is_file():
        return f"proof {script} missing"
    with open(tree / f"proof-{row['id']}.log", "w") as log:
        try:
            result = subprocess.run(["make", "-C", str(tree), "-f", "dv/mutants/eqy/eqy.mk",
                                     f"mutant-proof-{script.stem}"], stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return "proof timeout"
    return "equivalent" if result.returncode == 0 else "proof failed"


def run_mutant(row, build, timeout):
    tree = build / row["id"]
    copy_tree(tree)
    if not apply(row, tree):
        return "line gone"
    verdict = run_test(tree, row["test"], timeout)
    outcome = {"fail": "killed", "pass": "survived"}.get(verdict, verdict)
    if row["waiver"].startswith(PROVED):
        if outcome == "killed":
            return "killed, but listed as equivalent"
        if outcome == "survived":
            return prove(row, build / "base", timeout)
    return outcome


def write_mutant(ident, output):
    rows = [row for row in read_table() if row["id"] == ident]
    if len(rows) != 1:
        sys.exit(f"mutants: no single row {ident}")
    text = mutated(rows[0], ROOT)
    if text is None:
        sys.exit(f"mutants: the line of {ident} is gone")
    Path(output).write_text(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--write", metavar="ID", help="write the mutated file of one row and stop")
    parser.add_argument("--output", help="where --write puts the mutated file")
    args = parser.parse_args()

    if args.write:
        if not args.output:
            sys.exit("mutants: --write needs --output")
        write_mutant(args.write, args.output)
        return

    rows = read_table()
    enabled = (HERE / "enabled.txt").read_text().split()
    waived = [row for row in rows if row["waiver"] and not row["waiver"].startswith(PROVED)]
    problems = []
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} rows are waived, at most {MAX_WAIVED} may be")
    for unit in enabled:
        if not any(row["unit"] == unit for row in rows):
            problems.append(f"unit {unit} is enabled but has no rows")
    selected = [row for row in rows if row["unit"] in enabled]
    if not enabled:
        print("mutants: no unit is enabled, so no mutant runs")

    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)

    # every named test must pass on the tree as it is, or a failure would pass for a kill
    tests = sorted({row["test"] for row in selected})
    baseline = {}
    if tests:
        copy_tree(build / "base")
        for test in tests:
            baseline[test] = run_test(build / "base", test, args.timeout)
            if baseline[test] != "pass":
                problems.append(f"test {test} does not pass without a mutant ({baseline[test]})")

    runnable = [row for row in selected if baseline[row["test"]] == "pass"]
    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        outcomes = list(pool.map(lambda row: run_mutant(row, build, args.timeout), runnable))

    counts = {}
    for row, outcome in zip(runnable, outcomes):
        note = ""
        if outcome == "survived" and row["waiver"] and not row["waiver"].startswith(PROVED):
            outcome = "waived"
            note = f"   {row['waiver']}"
        elif outcome == "equivalent":
            note = f"   {row['waiver']}"
        elif outcome != "killed":
            problems.append(f"{row['id']} {outcome}")
        counts[outcome] = counts.get(outcome, 0) + 1
        print(f"{row['id']}  {outcome:12} {row['test']:24} {row['file']}:{row['line']} "
              f"({row['kind']}){note}")

    summary = ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()))
    print(f"mutants: ran {len(runnable)} of {len(rows)} rows, units enabled: "
          f"{' '.join(enabled) or 'none'}{', ' + summary if summary else ''}")
    for problem in problems:
        print(f"mutants: {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
