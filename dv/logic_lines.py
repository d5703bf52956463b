#!/usr/bin/env python3
"""Logic lines of each RTL module, against the split limit of the requirements."""
import re
import sys

LIMIT = 600
DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|typedef|genvar)\b")


def logic_lines(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    count = 0
    for line in text.splitlines():
        line = line.split("//", 1)[0]
        if line.strip() and not DECLARATION.match(line):
            count += 1
    return count


def main(paths):
    sizes = []
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            sizes.append((logic_lines(handle.read()), path))
    sizes.sort(reverse=True)
    for size, path in sizes[:5]:
        print(f"logic_lines: {size:5d}  {path}")
    over = [(size, path) for size, path in sizes if size > LIMIT]
    for size, path in over:
        print(f"logic_lines: {path} has {size} lines of logic, over {LIMIT}")
    if not sizes:
        print("logic_lines: no RTL files given")
        return 1
    print(f"logic_lines: {len(sizes)} files, {len(over)} over {LIMIT}")
    return 1 if over else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
