#!/usr/bin/env python3
"""Write a copy of an RTL file with one line replaced by a mutant's new text."""
import sys


def main():
    source, number, new, target = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    lines = open(source).read().split("\n")
    text = lines[number - 1]
    lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
    open(target, "w").write("\n".join(lines))


if __name__ == "__main__":
    main()
