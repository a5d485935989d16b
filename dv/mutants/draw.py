#!/usr/bin/env python3
"""Draw mutant lines from a unit's RTL with shuf and append them to the mutant table."""
import argparse
import re
import subprocess
import sys
import tempfile
from pathlib import Path

# Fault operators, the first one found on the drawn line is applied
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|\?")
SKIP = re.compile(r"^\s*(//|input|output|localparam|parameter|`|module|end|\.|\)|/\*|\*)")
NONBLOCKING = re.compile(r"^(\s*[\w\[\]:+\-]+\s*<=\s)")


def mutate(text):
    """Return the line with its first operator replaced, or None."""
    head = ""
    body = text
    match = NONBLOCKING.match(text)
    if match:
        head, body = match.group(1), text[match.end():]
    code = body.split("//")[0]
    for old, new in OPERATORS:
        if old in code:
            return head + body.replace(old, new, 1)
    return None


def candidates(path):
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text.split("//")[0]
        if not code.strip() or SKIP.match(code) or "rst_n" in code or re.match(r"^\s*(wire|reg)\s+(\[[^]]*\]\s*)?\w+;", code):
            continue
        new = mutate(text)
        if new is not None and new != text:
            yield number, text.strip(), new.strip(), "control" if CONTROL.search(code) else "data"


def draw(pool, count, seed):
    """Pick count lines from pool with shuf on a fixed random source."""
    if count == 0 or not pool:
        return []
    with tempfile.NamedTemporaryFile() as source:
        source.write((seed * 4096).encode())
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="\n".join(pool).encode(), capture_output=True, check=True)
    return result.stdout.decode().splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    pool = {"control": [], "data": []}
    for name in args.files:
        for number, old, new, kind in candidates(Path(name)):
            pool[kind].append(f"{name}\t{number}\t{old}\t{new}")

    # Draw half the rows from control lines and half from data lines
    rows = []
    want = {"control": (args.count + 1) // 2, "data": args.count // 2}
    for kind in ("control", "data"):
        for line in draw(pool[kind], want[kind], f"{args.unit}-{kind}"):
            rows.append((kind, line))

    table = Path(args.table)
    lines = table.read_text().splitlines() if table.exists() else [
        "# Deliberate test bugs, each applied to a copy of the RTL and never to the product",
        "id\tunit\tclass\tfile\tline\told\tnew\ttest",
    ]
    next_id = 1 + sum(1 for line in lines if line[:1].isdigit())
    for kind, line in rows:
        name, number, old, new = line.split("\t")
        lines.append(f"{next_id}\t{args.unit}\t{kind}\t{name}\t{number}\t{old}\t{new}\t{args.test}")
        print(f"[draw] {next_id} {args.unit} {kind} {name}:{number}")
        next_id += 1
    table.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    sys.exit(main())
