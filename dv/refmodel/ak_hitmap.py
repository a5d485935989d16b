"""Ackee-PDC hit-map model"""

from collections import defaultdict

WORDS = 8192


def word_index(device, column, row):
    return (device << 7) | (column << 2) | (row >> 6)


def pixels(cluster):
    """Hit-map word and bit of every pixel in a cluster's hit mask."""
    _, _, _, device, column, row, hitmask, _ = cluster[:8]
    for slot in range(4):
        if hitmask >> slot & 1:
            yield word_index(device, column, row + slot), (row + slot) & 0x3F


def idle_buffer(clusters, opened, closed, slack):
    """Words of the buffer filled between two swaps.

    Each swap is known to lie within a window of cycles, and a cluster leaves
    the merger between its commit cycle and slack cycles later, so a bit is
    certain when its cluster left well inside the period and possible when it
    may have left at any time within it.
    """
    start_lo, start_hi = opened
    end_lo, end_hi = closed
    must, may = defaultdict(int), defaultdict(int)
    for cluster in clusters:
        commit = cluster[0]
        if commit + slack < start_lo or commit > end_hi:
            continue
        certain = commit > start_hi and commit + slack < end_lo
        for index, bit in pixels(cluster):
            may[index] |= 1 << bit
            if certain:
                must[index] |= 1 << bit
    return must, may


def compare(words, must, may, report):
    """Check every word read from the idle buffer against the model's bounds."""
    errors = []
    for index in range(WORDS):
        got = words.get(index, 0)
        missing = must.get(index, 0) & ~got
        extra = got & ~may.get(index, 0)
        if missing or extra:
            errors.append(f"hit-map word {index}: read 0x{got:016x}, missing 0x{missing:016x}, "
                          f"unexpected 0x{extra:016x}")
    report(f"hit map: {len(words)} nonzero words read, model sets {sum(1 for v in must.values() if v)} words "
           f"for certain and {sum(1 for v in may.values() if v)} at most, {len(errors)} words differ")
    return errors
