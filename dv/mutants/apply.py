#!/usr/bin/env python3
"""Write a copy of an RTL file with one drawn line replaced by a mutant's new text."""
import sys


def main():
    source, number, old, new, target = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
    lines = open(source).read().split("\n")

    # Find the drawn text at its line, or at the one line that still holds it after edits above it
    if not (0 < number <= len(lines) and lines[number - 1].strip() == old):
        found = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
        if len(found) != 1:
            print(f"[apply] {source}:{number}: drawn text found on {len(found)} lines", file=sys.stderr)
            return 1
        print(f"[apply] {source}: drawn line {number} now at {found[0]}")
        number = found[0]

    text = lines[number - 1]
    lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
    open(target, "w").write("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
