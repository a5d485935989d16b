"""Ackee-PDC end markers of the crossings ticked during a resync"""

from ak_front import F_INCOMPLETE, F_RESYNC
from ak_model import DESC_FLAGS, Options, configure
from ak_stim import NEVER, Timeline


def resync_spans(stim):
    """Every resync of the log: its write, its restart strobe and the crossings ticked between them."""
    _, _, _, writes, _ = configure(stim, Options(), [])
    timeline = Timeline(stim, writes, progress=lambda text: None)
    spans = []
    for index, era in enumerate(timeline.eras):
        if era.resync_write >= NEVER:
            continue
        following = timeline.eras[index + 1] if index + 1 < len(timeline.eras) else None
        restart = following.start if following is not None and following.kind == "resync" else None
        ticked = sorted(absolute for absolute in timeline.dead if timeline.era_of[absolute] is era)
        spans.append({"write": era.resync_write, "restart": restart, "ticked": ticked,
                      "ticks": {absolute: timeline.tick[absolute] for absolute in ticked}})
    return spans, timeline


def resync_markers(expected, spans):
    """From the write to the restart every ticked crossing is closed at once with the resync flag and no
    records, so each one takes an end marker on every zone output. The crossings open at the write keep
    the model's own expectation."""
    by_number = {entry["crossing"]: entry for entry in expected["crossings"]}
    required = 0
    for span in spans:
        if span["restart"] is None:
            continue
        for absolute in span["ticked"]:
            entry = by_number.get(absolute)
            if entry is None:
                continue
            entry.update(optional=False, wild=False, closing="resync", records=[], maybe=[],
                         must=(entry["must"] | F_RESYNC) & ~F_INCOMPLETE, may=F_RESYNC | DESC_FLAGS)
            entry["notes"].append("ticked during a resync, closed at once with the resync flag")
            required += 1
    return required
