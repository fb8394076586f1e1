#!/usr/bin/env python3
"""Apply one mutant row to a file: replace the drawn line, following it if it has moved."""
import sys


def main():
    path, number, old, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
    lines = open(path).read().split("\n")
    if number > len(lines) or lines[number - 1].strip() != old:
        # the line may have moved since it was drawn: take it if it is still there exactly once
        found = [i + 1 for i, line in enumerate(lines) if line.strip() == old]
        if len(found) != 1:
            sys.exit(1)
        number = found[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new
    open(out, "w").write("\n".join(lines))


if __name__ == "__main__":
    main()
