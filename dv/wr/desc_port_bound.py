#!/usr/bin/env python3
"""Descriptor table port bounds"""

import functools
import itertools
import re
import sys

# Port cycle kinds: r read that writes back, s scrub read that writes back, p read without
# write-back, W write-back, C close, - no read or close. A write-back falls 3 cycles after its read.
KINDS = "rspWC-"
DEFS = "rtl/include/ak_pdc_defs.vh"
NAMES = ("AK_DT_WAIT_MAX", "AK_DT_SCRUB_WAIT", "AK_DT_SCRUB_GRANT_MAX", "AK_DT_CLOSE_FORCE",
         "AK_DT_CLOSE_HOLD_MAX")


def read_figures():
    """Figures of the interface reference, from the shared include file."""
    try:
        text = open(DEFS).read()
    except OSError as error:
        print(f"[bound] FAIL: cannot read {DEFS}: {error}")
        sys.exit(1)
    figures = {}
    for name in NAMES:
        match = re.search(rf"localparam integer {name} = (\d+);", text)
        if not match:
            print(f"[bound] FAIL: {name} not found in {DEFS}")
            sys.exit(1)
        figures[name] = int(match.group(1))
    return figures


FIG = read_figures()
FORCE = FIG["AK_DT_CLOSE_FORCE"]
# An urgent scrub read follows the previous scrub grant by at least the interval of 1 and the wait
SCRUB_GAP = 1 + FIG["AK_DT_SCRUB_WAIT"]


def port_cycle(history, count, read_wait, reads):
    """Yield (kind, room, next count) for every port cycle that the rules allow.

    history holds the kinds of the last three cycles, oldest first, and count the close
    count of the writer. The writer may make a close when the previous cycle left room,
    which is when the count is 0.
    """
    write_back = history[0] in "rs"
    wb_next = history[1] in "rs"
    force = count >= FORCE
    if write_back:
        kinds = ["W"]
    else:
        kinds = (["C"] if count == 0 else []) + reads
    for kind in kinds:
        room = not wb_next and (force or not (kind in "CW" and read_wait))
        if room:
            after = 0
        elif force:
            after = count
        else:
            after = count + 1
        yield kind, room, after


def reachable():
    """Every (history, count) that the port can reach from the end of a sweep."""
    start = ("---", 0)
    seen = {start}
    todo = [start]
    while todo:
        history, count = todo.pop()
        for read_wait in (False, True):
            reads = list("rsp") if read_wait else ["-"]
            for kind, _, after in port_cycle(history, count, read_wait, reads):
                state = (history[1:] + kind, after)
                if state not in seen:
                    seen.add(state)
                    todo.append(state)
    return seen


@functools.lru_cache(maxsize=None)
def turn_wait(history, count, others, since_scrub):
    """Longest wait of a turn read, given the reads still ahead of it in the turns."""
    reads = ["turn"]
    if since_scrub >= SCRUB_GAP:
        reads += ["s", "p"]
    since = min(since_scrub + 1, SCRUB_GAP)
    worst = 0
    for kind, _, after in port_cycle(history, count, True, reads):
        if kind == "turn":
            if not others:
                continue
            cycles = 1 + turn_wait(history[1:] + others[0], after, others[1:], since)
        elif kind in "sp":
            cycles = 1 + turn_wait(history[1:] + kind, after, others, 1)
        else:
            cycles = 1 + turn_wait(history[1:] + kind, after, others, since)
        worst = max(worst, cycles)
    return worst


@functools.lru_cache(maxsize=None)
def scrub_wait(history, count):
    """Longest wait of an urgent scrub read, which only write-backs and closes go ahead of."""
    worst = 0
    for kind, _, after in port_cycle(history, count, True, ["scrub"]):
        if kind != "scrub":
            worst = max(worst, 1 + scrub_wait(history[1:] + kind, after))
    return worst


def close_hold(states):
    """Longest run of cycles without close room, or None when a run can last for ever."""
    longest = {}
    on_path = set()

    def run(state):
        if state in longest:
            return longest[state]
        if state in on_path:
            raise RecursionError
        on_path.add(state)
        history, count = state
        worst = 0
        for read_wait in (False, True):
            reads = list("rsp") if read_wait else ["-"]
            for kind, room, after in port_cycle(history, count, read_wait, reads):
                if not room:
                    worst = max(worst, 1 + run((history[1:] + kind, after)))
        on_path.discard(state)
        longest[state] = worst
        return worst

    try:
        return max(run(state) for state in states)
    except RecursionError:
        return None


def main():
    print(f"[bound] rules: close count forces room after {FORCE} cycles, urgent scrub after "
          f"{FIG['AK_DT_SCRUB_WAIT']} cycles")

    # Find the states of the port
    states = reachable()
    print(f"[bound] {len(states)} reachable port states")

    # Close hold over every run of the port
    hold = close_hold(states)
    hold_text = "without end" if hold is None else f"{hold} cycles"
    print(f"[bound] close held back: at most {hold_text} in a row "
          f"(AK_DT_CLOSE_HOLD_MAX {FIG['AK_DT_CLOSE_HOLD_MAX']})")

    # Turn reads behind up to three others, which hold at least one of the trigger unit and APB
    orders = set()
    for late in "rp":
        for expire in "rp":
            orders.update(itertools.permutations(["p", late, expire]))
    try:
        turn = max(turn_wait(history, count, order[:ahead], since)
                   for history, count in states for order in orders for ahead in range(4)
                   for since in range(SCRUB_GAP + 1))
    except RecursionError:
        turn = None
    turn_text = "without end" if turn is None else f"{turn} cycles"
    print(f"[bound] turn read: granted at most {turn_text} after it is taken "
          f"(AK_DT_WAIT_MAX {FIG['AK_DT_WAIT_MAX']})")

    # Urgent scrub read
    scrub = FIG["AK_DT_SCRUB_WAIT"] + max(scrub_wait(history, count) for history, count in states)
    print(f"[bound] scrub read: granted at most {scrub} cycles after its interval "
          f"(AK_DT_SCRUB_GRANT_MAX {FIG['AK_DT_SCRUB_GRANT_MAX']})")

    failed = []
    if hold is None or hold > FIG["AK_DT_CLOSE_HOLD_MAX"]:
        failed.append("close hold")
    if turn is None or turn > FIG["AK_DT_WAIT_MAX"]:
        failed.append("turn read")
    if scrub > FIG["AK_DT_SCRUB_GRANT_MAX"]:
        failed.append("scrub read")
    if failed:
        print(f"[bound] FAIL: {', '.join(failed)} above the reference")
        return 1
    print("[bound] PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
