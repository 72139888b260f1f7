#!/usr/bin/env python3
import argparse
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test", "waiver"]

SKIPPED = re.compile(
    r"^\s*($|//|/\*|\*|`|\.\w+\s*\("
    r"|(input|output|inout|module|endmodule|package|endpackage|import|typedef)\b"
    r"|(logic|wire|reg|bit|byte|int|integer|genvar)\b[^=]*;\s*(//.*)?$)"
)
CONTROL = re.compile(
    r"\bif\s*\(|\bcase\b|\?|state|valid|ready|_en\b|enable|start|done|busy|last|full|empty|count"
)
NONBLOCKING = re.compile(r"^\s*[\w.\[\]:+\-' ]+?\s<=\s")
OPERAND = r"(?:[A-Za-z_][\w.]*(?:\[[^\]]*\])*|\d+'[sS]?[bodhBODH][0-9a-fA-F_xXzZ]+|\d+)"


def outside_brackets(line, position):
    return line[:position].count("[") == line[:position].count("]")


def replace_at(line, match, text):
    return line[: match.start()] + text + line[match.end() :]


def comparison_marks(line):
    marks = [m for m in re.finditer(r"(?<=\s)(<=|<|>=|>)(?=\s)", line)]
    start = NONBLOCKING.match(line)
    if start:
        marks = [m for m in marks if m.start() >= start.end()]
    return marks


def swap_first(line, matches, swap):
    for match in matches:
        return replace_at(line, match, swap[match.group()])
    return None


def swap_equality(line):
    matches = re.finditer(r"(?<![=!<>])(==|!=)(?!=)", line)
    return swap_first(line, matches, {"==": "!=", "!=": "=="})


def swap_ordering(line):
    return swap_first(line, comparison_marks(line), {"<": "<=", "<=": "<", ">": ">=", ">=": ">"})


def swap_add(line):
    return swap_first(line, re.finditer(r"(?<=\s)[+-](?=\s)", line), {"+": "-", "-": "+"})


def swap_logic(line):
    matches = re.finditer(r"(?<=\s)(&&|\|\||&|\|)(?=\s)", line)
    return swap_first(line, matches, {"&": "|", "|": "&", "&&": "||", "||": "&&"})


def condition_span(line):
    match = re.search(r"\bif\s*\(", line)
    if not match:
        return None
    depth = 0
    for position in range(match.end() - 1, len(line)):
        depth += {"(": 1, ")": -1}.get(line[position], 0)
        if depth == 0:
            return match.end(), position
    return None


def invert_condition(line):
    span = condition_span(line)
    if not span:
        return None
    start, end = span
    return line[:start] + "!(" + line[start:end] + ")" + line[end:]


def stuck_enable(line):
    span = condition_span(line)
    if not span:
        return None
    start, end = span
    if line[start:end].strip() in ("1'b1", "!rst_n"):
        return None
    return line[:start] + "1'b1" + line[end:]


def change_constant(line):
    pattern = r"(?<![\w'$.])(\d+)'([sS]?)([dhbDHB])([0-9a-fA-F_]+)(?![\w'])|(?<![\w'$.])(\d+)(?![\w'.])"
    for match in re.finditer(pattern, line):
        if not outside_brackets(line, match.start()):
            continue
        if match.group(5):
            return replace_at(line, match, str(int(match.group(5)) + 1))
        width, signed, base = int(match.group(1)), match.group(2), match.group(3).lower()
        radix = {"d": 10, "h": 16, "b": 2}[base]
        value = (int(match.group(4).replace("_", ""), radix) + 1) % (1 << width)
        digits = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
        return replace_at(line, match, f"{width}'{signed}{base}{digits}")
    return None


def drop_term(line):
    pattern = r"\s(\+|-|&&|\|\||&|\||\^)\s" + OPERAND
    for match in re.finditer(pattern, line):
        if outside_brackets(line, match.start()):
            return replace_at(line, match, "")
    return None


OPERATORS = [
    swap_equality,
    swap_ordering,
    swap_add,
    swap_logic,
    invert_condition,
    change_constant,
    drop_term,
    stuck_enable,
]


def faults(line):
    if SKIPPED.match(line) or "\t" in line:
        return []
    results = [(operator.__name__, operator(line)) for operator in OPERATORS]
    return [(name, new) for name, new in results if new and new != line]


def read_table():
    lines = TABLE.read_text().splitlines()
    rows = [line.split("\t") for line in lines if line and not line.startswith("#")]
    return [dict(zip(COLUMNS, row)) for row in rows[1:]]


def shuffled(candidates, seed):
    stream = random.Random(seed).randbytes(1 << 20)
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        text = "\n".join(candidates) + "\n"
        result = subprocess.run(
            ["shuf", f"--random-source={source.name}"],
            input=text,
            capture_output=True,
            text=True,
            check=True,
        )
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--control", type=int, default=0)
    parser.add_argument("--datapath", type=int, default=0)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = []
    for name in args.files:
        for number, line in enumerate(Path(name).read_text().splitlines(), 1):
            if faults(line) and (name, str(number)) not in taken:
                candidates.append(f"{name}:{number}")

    wanted = {"control": args.control, "datapath": args.datapath}
    chooser = random.Random(args.seed)
    # ids of removed rows stay in the comments and are never reused
    next_id = 1 + max((int(number) for number in re.findall(r"\bM(\d{3})\b", TABLE.read_text())), default=0)
    added = []
    for entry in shuffled(candidates, args.seed):
        name, number = entry.rsplit(":", 1)
        line = Path(name).read_text().splitlines()[int(number) - 1]
        kind = "control" if CONTROL.search(line) else "datapath"
        if wanted[kind] == 0:
            continue
        wanted[kind] -= 1
        operator, new = chooser.choice(faults(line))
        row = [f"M{next_id:03d}", args.unit, name, number, line, new, kind, args.test, ""]
        added.append("\t".join(row))
        print(f"M{next_id:03d} {name}:{number} {operator} ({kind})")
        next_id += 1

    if any(wanted.values()):
        sys.exit(f"draw: too few lines, still wanted {wanted}")
    with TABLE.open("a") as table:
        table.writelines(row + "\n" for row in added)


if __name__ == "__main__":
    main()
