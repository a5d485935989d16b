#!/usr/bin/env python3
"""Input vectors of the netlist reference-model run"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))

from ak_stimgen import Builder, body_words, frame  # noqa: E402

RELEASE = 10
START = 4200
PERIOD = 12
LINKS = 16


def build(crossings, seed):
    rng = random.Random(seed)
    builder = Builder(PERIOD, START)
    for link in range(LINKS):
        builder.link(link, offset=rng.randrange(32))

    # Draw up to two hits a frame on links 0 to 3 and send empty frames on the others. The translator
    # tables are left at their reset values, which send every hit to one zone, so the rate stays below
    # what one zone output can carry.
    hits = {}
    for link in range(LINKS):
        for crossing in range(crossings + 1):
            count = rng.randrange(3) if link < 4 else 0
            hits[link, crossing] = sorted((crossing, link % 4 + 1, rng.randrange(32), rng.randrange(256),
                                           rng.randrange(1, 16)) for _ in range(count))

    def frames(link, crossing):
        return frame(crossing, body_words(hits[link, crossing], False, False))

    # Accept every fifth crossing a few crossings after its strobe
    for crossing in range(5, crossings - 10, 5):
        builder.accept(START + (crossing + 4) * PERIOD + 3, crossing & 0x3FF)
    builder.run(crossings, frames)
    return builder


def vectors(builder, tail):
    """One line a cycle: rst_n, strobe, mark, accept valid, accept id, link valids, link words (link 15 first)."""
    end = builder.cycle + tail
    rst = [0] * end
    strobe, mark = [0] * end, [0] * end
    accept, accept_id = [0] * end, [0] * end
    valid = [0] * end
    words = [[0] * LINKS for _ in range(end)]
    for line in builder.lines:
        fields = line.split()
        kind, cycle = fields[0], int(fields[1])
        if kind == "RST" and int(fields[2]):
            for later in range(cycle, end):
                rst[later] = 1
        elif kind == "S":
            strobe[cycle], mark[cycle] = 1, int(fields[2])
        elif kind == "A":
            accept[cycle], accept_id[cycle] = 1, int(fields[2])
        elif kind == "L":
            link = int(fields[2])
            valid[cycle] |= 1 << link
            words[cycle][link] = int(fields[3], 16)
    lines = []
    for cycle in range(end):
        head = rst[cycle] << 29 | strobe[cycle] << 28 | mark[cycle] << 27 | accept[cycle] << 26 \
            | accept_id[cycle] << 16 | valid[cycle]
        lines.append(f"{head:08x}" + "".join(f"{words[cycle][link]:08x}" for link in reversed(range(LINKS))))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--crossings", type=int, default=60)
    parser.add_argument("--tail", type=int, default=600)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    # Write the vectors and report their length
    builder = build(args.crossings, args.seed)
    lines = vectors(builder, args.tail)
    with open(args.output, "w") as out:
        out.write("\n".join(lines) + "\n")
    accepts = sum(1 for line in builder.lines if line.startswith("A "))
    print(f"[netlist] stimulus: {len(lines)} cycles, release at {RELEASE}, {args.crossings} crossings from cycle "
          f"{START}, {accepts} accepts, {LINKS} links")
    return 0


if __name__ == "__main__":
    sys.exit(main())
