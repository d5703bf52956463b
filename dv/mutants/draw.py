#!/usr/bin/env python3
"""Draw one-line RTL mutants and append them to the mutant table."""

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
HEADER = "id\tkind\tfile\tline\told\tnew\ttest\n"

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?!\s*[^;]*;)", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![-=<>])>(?![>=])", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r" - 1'b1", " + 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![&|])\|(?![|])", "&"),
    (r" \+ ", " - "),
    (r" - ", " + "),
]

CONTROL = re.compile(
    r"valid|ready|state|count|full|empty|pending|busy|abort|drain|head|tail|"
    r"grant|take|credit|deficit|enable|_en\b|flag|hold|stall|last|first|free|dead|owner")


def mutable_lines(path):
    """Yield (line number, text, operator index) for lines an operator applies to."""
    in_block_comment = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if in_block_comment:
            in_block_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        if (not stripped or stripped.startswith("//") or stripped.startswith("`")
                or re.match(r"(input|output|parameter|localparam|import|module|"
                            r"typedef|logic|function|end|begin|else\s*begin)\b", stripped)
                or stripped.startswith("a_") or "assert" in stripped):
            continue
        code = stripped.split("//")[0]
        for index, (pattern, _) in enumerate(OPERATORS):
            if re.search(pattern, code):
                yield number, text, index
                break


def main():
    if len(sys.argv) < 4:
        print("usage: draw.py TEST COUNT FILE...")
        return 2
    test, count, files = sys.argv[1], int(sys.argv[2]), sys.argv[3:]
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = TABLE.read_text().splitlines()[1:]
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in rows if row}
    next_id = len(rows) + 1

    # Pool every mutable line of the unit, split by kind
    pools = {"control": [], "data": []}
    for name in files:
        for number, text, index in mutable_lines(ROOT / name):
            if (name, str(number)) in taken:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            pools[kind].append(f"{name}\t{number}\t{index}")

    # Draw half control and half data lines with shuf
    drawn = []
    shares = {"control": (count + 1) // 2, "data": count // 2}
    for kind, other in (("control", "data"), ("data", "control")):
        if len(pools[kind]) < shares[kind]:
            shares[other] += shares[kind] - len(pools[kind])
            shares[kind] = len(pools[kind])
    for kind, share in shares.items():
        if not share:
            continue
        picked = subprocess.run(
            ["shuf", "-n", str(share), "--random-source=" + str(TABLE)],
            input="\n".join(pools[kind]) + "\n", capture_output=True, text=True,
            check=True).stdout.split("\n")
        drawn += [(kind, line) for line in picked if line]

    # Append one row per drawn line
    with TABLE.open("a") as table:
        for kind, line in drawn:
            name, number, index = line.split("\t")
            text = (ROOT / name).read_text().splitlines()[int(number) - 1]
            pattern, replacement = OPERATORS[int(index)]
            old = text.strip()
            new = re.sub(pattern, replacement, old, count=1)
            table.write(f"M{next_id:02d}\t{kind}\t{name}\t{number}\t{old}\t{new}\t{test}\n")
            print(f"draw: M{next_id:02d} {kind} {name}:{number}")
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
