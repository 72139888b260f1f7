#!/usr/bin/env python3
import re
import subprocess
import sys
from pathlib import Path

TABLE = re.compile(r"^\.\. list-table:: ``make pnr-unit")
ROW_UNIT = re.compile(r"^   \* - ``(\w+)``$")
ROW_CELL = re.compile(r"^     - (\S+)$")
COMMIT = re.compile(r"^[0-9a-f]{7,40}$")
CONSTRAINTS = ["syn/*.sdc", "syn/*.tcl"]


class CheckError(Exception):
    pass


def table_rows(document):
    rows = []
    in_table = False
    lines = document.read_text().splitlines()
    for number, line in enumerate(lines):
        if TABLE.match(line):
            in_table = True
            continue
        if in_table and line and not line.startswith(" "):
            break
        unit = ROW_UNIT.match(line) if in_table else None
        if unit:
            cell = ROW_CELL.match(lines[number + 1]) if number + 1 < len(lines) else None
            if not cell or not COMMIT.match(cell[1]):
                raise CheckError(f"{document}:{number + 2}: no RTL commit for {unit[1]}")
            rows.append((unit[1], cell[1]))
    if not rows:
        raise CheckError(f"{document}: no layout table found")
    return rows


def run(command, cwd=None):
    result = subprocess.run(command, cwd=cwd, capture_output=True, text=True)
    if result.returncode != 0:
        tail = "\n".join((result.stdout + result.stderr).splitlines()[-10:])
        raise CheckError(f"{' '.join(command[:3])} failed in {cwd or '.'}:\n{tail}")
    return result.stdout


def unit_sources(unit):
    words = run(["make", "--no-print-directory", "-s", "pnr-rtl-sources", f"UNIT={unit}"]).split()
    if not words:
        raise CheckError(f"no source list for {unit}")
    return words


# the reference that eqcheck reads, less its version line, and its box ports
def reference(root, unit, sources, out):
    macros = (root / "rtl" / "macros" / "files.f").read_text().split()
    boxes = [word for model in macros for word in ("--blackbox", Path(model).stem)]
    run(["gatesyn", "ref", "--top", unit, "-o", str(out), *boxes, *sources,
         "-f", "rtl/macros/files.f"], cwd=root)
    text = [line for line in out.read_text().splitlines() if "generated-by:" not in line]
    boxes_file = Path(f"{out}.boxes")
    return text, boxes_file.read_text() if boxes_file.is_file() else None


def main():
    document, build = Path(sys.argv[1]), Path(sys.argv[2]).resolve()
    tree = Path.cwd()
    failed = False
    try:
        rows = table_rows(document)
    except CheckError as error:
        print(error)
        return 1
    for unit, commit in rows:
        try:
            folder = build / commit
            if not (folder / "rtl").is_dir():
                folder.mkdir(parents=True, exist_ok=True)
                archive = subprocess.run(["git", "archive", commit, "rtl"], capture_output=True)
                if archive.returncode != 0:
                    raise CheckError(f"commit {commit} not found: {archive.stderr.decode().strip()}")
                subprocess.run(["tar", "-x", "-C", str(folder)], input=archive.stdout, check=True)
            sources = unit_sources(unit)
            now = reference(tree, unit, sources, build / f"{unit}.tree.v")
            then = reference(folder, unit, sources, build / f"{unit}.{commit}.v")
            if now != then:
                first = next((index for index, (a, b) in enumerate(zip(now[0], then[0])) if a != b),
                             min(len(now[0]), len(then[0])))
                verdict = f"differs from the tree at reference line {first + 1}" if now[0] != then[0] \
                    else "box ports differ from the tree"
            # syn/config.mk sets each unit's floorplan by name and is not compared
            elif subprocess.run(["git", "diff", "--quiet", commit, "--", *CONSTRAINTS]).returncode:
                verdict = "constraints or layout hooks differ from the tree"
            else:
                verdict = "same"
        except (CheckError, OSError, subprocess.CalledProcessError) as error:
            verdict = f"failed: {error}"
        if verdict != "same":
            failed = True
        print(f"{unit:20s} {commit}  {verdict}")
    print(f"{len(rows)} rows, {'some differ from the tree or did not run' if failed else 'all the same as the tree'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
