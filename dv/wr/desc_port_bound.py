#!/usr/bin/env python3
"""Descriptor table port wait bounds"""

import functools
import itertools
import re
import sys

# Port cycle kinds: r read that writes back, s scrub read that writes back, p read without
# write-back, W write-back, C close, - idle. A write-back falls 3 cycles after its read.
KINDS = "rspWC-"


def close_allowed(history):
    """The writer may make a close: no write-back now, and no close or write-back just before."""
    return history[0] not in "rs" and history[2] not in "CW"


@functools.lru_cache(maxsize=None)
def turn_wait(history, others, forced_scrub):
    """Longest wait of a turn read, given the reads still ahead of it in the turns."""
    write_back = history[0] in "rs"
    worst = 0
    for close in ([False, True] if close_allowed(history) else [False]):
        for scrub in ([False, True] if forced_scrub else [False]):
            if write_back:
                if close or scrub:
                    continue
                cycles = 1 + turn_wait(history[1:] + "W", others, forced_scrub)
            elif close:
                if scrub:
                    continue
                cycles = 1 + turn_wait(history[1:] + "C", others, forced_scrub)
            elif scrub:
                cycles = 1 + turn_wait(history[1:] + "s", others, False)
            elif others:
                cycles = 1 + turn_wait(history[1:] + others[0], others[1:], forced_scrub)
            else:
                cycles = 0
            worst = max(worst, cycles)
    return worst


@functools.lru_cache(maxsize=None)
def scrub_wait(history):
    """Longest wait of a forced scrub read, which only write-backs and closes go ahead of."""
    write_back = history[0] in "rs"
    worst = 0
    for close in ([False, True] if close_allowed(history) else [False]):
        if write_back:
            if close:
                continue
            cycles = 1 + scrub_wait(history[1:] + "W")
        elif close:
            cycles = 1 + scrub_wait(history[1:] + "C")
        else:
            cycles = 0
        worst = max(worst, cycles)
    return worst


def main():
    # Read the bounds of the interface reference from the include file
    defs = open("rtl/include/ak_pdc_defs.vh").read()
    wait_max = int(re.search(r"AK_DT_WAIT_MAX = (\d+);", defs).group(1))

    # The other three requesters hold at least one of the trigger unit and APB, which never write back
    orders = set()
    for late in "rp":
        for expire in "rp":
            orders.update(itertools.permutations(["p", late, expire]))
    histories = ["".join(h) for h in itertools.product(KINDS, repeat=3)]

    turn = max(turn_wait(h, order[:n], forced)
               for h in histories for order in orders for n in range(4) for forced in (False, True))
    scrub = max(scrub_wait(h) for h in histories)
    print(f"[bound] turn read: at most {turn} cycles to its grant (AK_DT_WAIT_MAX {wait_max})")
    print(f"[bound] forced scrub read: at most {scrub} port cycles after its 16-cycle wait (reference 3)")
    if turn > wait_max or scrub > 3:
        print("[bound] FAIL")
        return 1
    print("[bound] PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
