#!/usr/bin/env python3
"""Draw, locate, apply and retire the one-line RTL mutants of the mutant table."""

import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
RETIRED = Path(__file__).with_name("retired.tsv")
COLUMNS = "id\tkind\tfile\tline\told\tnew\ttest"
RETIRED_COLUMNS = "id\tkind\tfile\tline\told\tnew\ttest\treason\treplaced_by"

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


def read_table(path, columns):
    """Comment lines, the column line and the rows of a table."""
    if not path.exists():
        return [], []
    comments, rows = [], []
    for text in path.read_text().splitlines():
        if text.startswith("#"):
            comments.append(text)
        elif text and text != columns:
            rows.append(text.split("\t"))
    return comments, rows


def write_table(path, comments, columns, rows):
    body = "\n".join(comments + [columns] + ["\t".join(row) for row in rows])
    path.write_text(body + "\n")


def seed_of(comments):
    for text in comments:
        match = re.match(r"#\s*seed\s+(\d+)", text, re.I)
        if match:
            return int(match.group(1))
    raise SystemExit("draw: the table header names no seed")


def seeded_bytes(seed, label, size=1 << 16):
    """A fixed byte stream for shuf --random-source, from the seed and a label."""
    out = bytearray()
    counter = 0
    while len(out) < size:
        out += hashlib.sha256(f"{seed}:{label}:{counter}".encode()).digest()
        counter += 1
    return bytes(out)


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


def locate(path, line, old):
    """Line number holding the old text, nearest the drawn line, or 0 when gone."""
    path = Path(path)
    if not path.exists():
        return 0
    lines = path.read_text().split("\n")
    squeeze = lambda text: re.sub(r"\s+", " ", text.strip())
    for same in (lambda text: text.strip() == old, lambda text: squeeze(text) == squeeze(old)):
        hits = [number for number, text in enumerate(lines, 1) if same(text)]
        if hits:
            return min(hits, key=lambda number: abs(number - line))
    return 0


def apply(path, line, old, new):
    """Replace the old text by the new on one line of a copy."""
    path = Path(path)
    lines = path.read_text().split("\n")
    text = lines[line - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[line - 1] = indent + new if text.strip() != old else text.replace(old, new, 1)
    path.write_text("\n".join(lines))


def draw(test, shares, files, comments, rows, label):
    """Draw new rows for a test from the files, shares giving the count of each kind."""
    taken = {(row[2], row[3]) for row in rows}
    _, retired = read_table(RETIRED, RETIRED_COLUMNS)
    taken |= {(row[2], row[3]) for row in retired}
    numbers = [int(row[0][1:]) for row in rows + retired]
    next_id = max(numbers, default=0) + 1

    # Pool every mutable line of the unit, split by kind
    pools = {"control": [], "data": []}
    for name in files:
        for number, text, index in mutable_lines(ROOT / name):
            if (name, str(number)) in taken:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            pools[kind].append(f"{name}\t{number}\t{index}")

    # Draw the lines of each kind with shuf, topping up from the other kind when short
    shares = dict(shares)
    for kind, other in (("control", "data"), ("data", "control")):
        if len(pools[kind]) < shares[kind]:
            shares[other] += shares[kind] - len(pools[kind])
            shares[kind] = len(pools[kind])
    drawn = []
    for kind, share in shares.items():
        if not share:
            continue
        with tempfile.NamedTemporaryFile() as source:
            source.write(seeded_bytes(seed_of(comments), f"{label}:{kind}"))
            source.flush()
            picked = subprocess.run(
                ["shuf", "-n", str(share), "--random-source=" + source.name],
                input="\n".join(pools[kind]) + "\n", capture_output=True, text=True,
                check=True).stdout.split("\n")
        drawn += [(kind, line) for line in picked if line]

    # One row per drawn line
    added = []
    for kind, line in drawn:
        name, number, index = line.split("\t")
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        pattern, replacement = OPERATORS[int(index)]
        old = text.strip()
        new = re.sub(pattern, replacement, old, count=1)
        added.append([f"M{next_id:02d}", kind, name, number, old, new, test])
        print(f"draw: M{next_id:02d} {kind} {name}:{number}")
        next_id += 1
    return added


def main():
    usage = ("usage: draw.py TEST COUNT FILE...\n"
             "       draw.py refill TEST FILE...\n"
             "       draw.py retire RESULTS\n"
             "       draw.py locate FILE LINE OLD\n"
             "       draw.py apply FILE LINE OLD NEW")
    args = sys.argv[1:]
    if not args:
        print(usage)
        return 2
    command = args[0]

    if command == "locate" and len(args) == 4:
        print(locate(args[1], int(args[2]), args[3]))
        return 0
    if command == "apply" and len(args) == 5:
        apply(args[1], int(args[2]), args[3], args[4])
        return 0

    comments, rows = read_table(TABLE, COLUMNS)
    retired_comments, retired = read_table(RETIRED, RETIRED_COLUMNS)

    # Move rows that ran as gone or unbuildable to the retired table, with the reason
    if command == "retire" and len(args) == 2:
        verdicts = {}
        for text in Path(args[1]).read_text().splitlines():
            fields = text.split("\t")
            if len(fields) >= 2 and fields[1] in ("gone", "no-build"):
                verdicts[fields[0]] = fields[1]
        reasons = {"gone": "old text no longer in the file", "no-build": "does not build"}
        keep = []
        for row in rows:
            if row[0] in verdicts:
                retired.append(row + [reasons[verdicts[row[0]]], "-"])
                print(f"draw: retired {row[0]} ({reasons[verdicts[row[0]]]})")
            else:
                keep.append(row)
        write_table(TABLE, comments, COLUMNS, keep)
        if not retired_comments:
            retired_comments = ["# Rows that left the mutant table, with the reason and the rows drawn in their place"]
        write_table(RETIRED, retired_comments, RETIRED_COLUMNS, retired)
        return 0

    # Draw one new row for every retired row of a test not yet replaced
    if command == "refill" and len(args) >= 3:
        test, files = args[1], args[2:]
        open_rows = [row for row in retired if row[6] == test and row[8] == "-"]
        if not open_rows:
            print(f"draw: no retired row of {test} to replace")
            return 0
        shares = {kind: sum(1 for row in open_rows if row[1] == kind) for kind in ("control", "data")}
        added = draw(test, shares, files, comments, rows, f"refill:{test}:{len(retired)}")
        for row, new_row in zip(sorted(open_rows, key=lambda row: row[1]),
                                sorted(added, key=lambda row: row[1])):
            row[8] = new_row[0]
        write_table(TABLE, comments, COLUMNS, rows + added)
        write_table(RETIRED, retired_comments, RETIRED_COLUMNS, retired)
        return 0

    # First draw of a unit's share
    if len(args) >= 3 and args[1].isdigit():
        test, count, files = args[0], int(args[1]), args[2:]
        shares = {"control": (count + 1) // 2, "data": count // 2}
        added = draw(test, shares, files, comments, rows, f"draw:{test}:{len(rows)}")
        write_table(TABLE, comments, COLUMNS, rows + added)
        return 0

    print(usage)
    return 2


if __name__ == "__main__":
    sys.exit(main())
