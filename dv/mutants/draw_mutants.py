#!/usr/bin/env python3
import argparse
import re
import subprocess
from pathlib import Path

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", None),  # assignment, not a compare: skipped
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r">=", ">"),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=[\s(])!(?=[\w(])", ""),
    (r"(?<=[\s(])~(?=[\w(])", ""),
    (r"\s&\s", " | "),
    (r"\s\|\s", " & "),
    (r"\s\^\s", " & "),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|_en\b|enable|count|ptr|pointer|idx|index|last|busy|done|full|empty|halt|grant|start|release|phase|live|wrap"
)
SKIP = re.compile(r"^\s*(//|assert|assume|cover|\$|`|import|input|output|localparam|parameter|typedef|module|end|begin|function|return|property|else\s*$)")


def mutate(text):
    """First operator of the list that applies to a line, with its new text."""
    for pattern, replacement in OPERATORS:
        if replacement is None:
            continue
        match = re.search(pattern, text)
        if match:
            return text[: match.start()] + replacement + text[match.end():]
    return None


def candidates(files, assertion_free, match=None):
    """Mutable lines of each file. A file given as PATH@FIRST-LAST is drawn from those lines only."""
    rows = []
    for spec in files:
        path, _, span = spec.partition("@")
        first, last = (int(value) for value in span.split("-")) if span else (1, None)
        lines = Path(path).read_text().splitlines()
        in_checks = False
        for number, line in enumerate(lines, start=1):
            if assertion_free.search(line):
                in_checks = True
            if number < first or (last is not None and number > last):
                continue
            if in_checks or SKIP.match(line) or "<=" not in line and "=" not in line and "if" not in line:
                continue
            if match and not match.search(line):
                continue
            new = mutate(line)
            if new is None or new == line:
                continue
            kind = "control" if CONTROL_WORDS.search(line) else "data"
            rows.append((path, number, line, new, kind))
    return rows


def shuffled(rows, seed):
    keys = "\n".join(f"{index}" for index in range(len(rows))) + "\n"
    source = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {seed})"],
        input=keys, capture_output=True, text=True, check=True,
    ).stdout.split()
    return [rows[int(key)] for key in source]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--unit", action="append", required=True,
                        help="UNIT=TEST:FILE[,FILE...], a FILE as PATH@FIRST-LAST for a line range")
    parser.add_argument("--count", type=int, required=True, help="rows per unit")
    parser.add_argument("--seed", default="cfec")
    parser.add_argument("--control", type=int, help="control rows per unit, half rounded up if not given")
    parser.add_argument("--match", help="only lines that match this expression")
    args = parser.parse_args()

    table = Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else [
        "id\tunit\tkind\tfile\tline\told\tnew\ttest"]
    next_id = 1 + max([int(row.split("\t")[0][1:]) for row in existing[1:]] or [0])
    taken = {(row.split("\t")[3], row.split("\t")[4]) for row in existing[1:]}
    checks = re.compile(r"^\s*// ASSERTIONS|^\s*`ifndef SYNTHESIS|^\s*// synopsys translate_off")
    match = re.compile(args.match) if args.match else None
    control_count = args.count - args.count // 2 if args.control is None else args.control

    for spec in args.unit:
        unit, rest = spec.split("=", 1)
        test, files = rest.split(":", 1)
        rows = [row for row in shuffled(candidates(files.split(","), checks, match), args.seed)
                if (row[0], str(row[1])) not in taken]
        control = [row for row in rows if row[4] == "control"]
        data = [row for row in rows if row[4] == "data"]
        picked = control[:control_count] + data[: args.count - control_count]
        if len(picked) < args.count:
            picked += [row for row in rows if row not in picked][: args.count - len(picked)]
        for path, number, old, new, kind in picked:
            existing.append("\t".join([f"M{next_id:02d}", unit, kind, path, str(number),
                                       old.strip(), new.strip(), test]))
            next_id += 1
    table.write_text("\n".join(existing) + "\n")


if __name__ == "__main__":
    main()
