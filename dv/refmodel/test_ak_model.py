#!/usr/bin/env python3
"""Ackee-PDC transaction model self-tests"""

import os
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ak_compare import Compare                                     # noqa: E402
from ak_crc import crc16_bytes, crc32_bytes, event_crc32            # noqa: E402
from ak_front import F_ALIGN, F_CORR, F_CRC, F_INCOMPLETE, F_LATE, F_RESYNC, F_TIMESTAMP, Token  # noqa: E402
from ak_model import Model, Options, centroid, drain_closes, zone_code  # noqa: E402
from ak_resync import check_resync_markers, owed, resync_markers, resync_spans, resync_switch  # noqa: E402
from ak_stim import NEVER, read_log                                 # noqa: E402
from ak_stimgen import Builder, body_words, frame                    # noqa: E402

QUIET = lambda text: None  # noqa: E731
START, PERIOD = 4200, 12


def stim_of(builder):
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "stim.log")
        builder.save(path)
        return read_log(path, progress=QUIET)


def model_of(builder, **options):
    return Model(stim_of(builder), Options(**options), progress=QUIET).run().expectation()


def resync_builder(write_crossing, mark_crossing):
    """One link, a CTRL.RESYNC write and the marked strobe, at crossings counted from START."""
    builder = Builder(PERIOD, START)
    builder.link(0)
    builder.write(100, 0x010, 1)
    builder.write(START + write_crossing * PERIOD + 5, 0x008, 1)
    builder.at(START + mark_crossing * PERIOD + 3, f"M {START + mark_crossing * PERIOD + 3}")
    return builder


def by_cn(result):
    return {entry["crossing"]: entry for entry in result["crossings"]}


def one_link(frames, crossings=60, context=False, group=False, offset=0, setup=None):
    builder = Builder(PERIOD, START)
    builder.link(0, offset)
    builder.write(100, 0x010, 1)
    if context:
        builder.write(101, 0x014, 1)
    if group:
        builder.write(102, 0x018, 1)
    if setup:
        setup(builder)
    builder.run(crossings, frames)
    return builder


def plain(link, n, context=False, group=False):
    hits = [(n, 2, 3, 40, 0x1234)] if group else [(n, 2, 3, 40, 7), (n, 2, 3, 41, 3)]
    return frame(n, body_words(hits, context, group))


def stream_of(result):
    """Zone and readout streams of an ideal DUT, for the comparator tests."""
    zones = {zone: [] for zone in range(8)}
    cycle = 0
    for entry in result["crossings"]:
        if entry["optional"] or entry["wild"]:
            continue
        for zone in range(8):
            mine = [r for r in entry["records"] if r[3] & 7 == zone or (r[3] & 8 and (r[3] + 1) & 7 == zone)]
            for r in mine:
                beat = 1 << 62 | entry["cid"] << 52 | r[0] << 37 | r[1] << 22 | r[2] << 21 | r[3] << 17 | r[5] << 16
                zones[zone].append((cycle, beat, 0))
            end = 2 << 62 | entry["cid"] << 52 | len(mine) << 38 | entry["must"] << 22
            zones[zone].append((entry["tick"] + 100, end, 1))
    crossings = {entry["crossing"]: entry for entry in result["crossings"]}
    readout = []
    for event in result["events"]:
        alternative = event["alternatives"][0]
        records = []
        flags = alternative["must"]
        if alternative["kind"] == "full":
            entry = crossings[alternative["crossing"]]
            records = [r[0] << 12 | r[1] << 27 | r[2] << 42 | r[3] << 43 | r[4] << 47 | r[5] << 63
                       for r in entry["records"]]
            header = 0xE << 60 | alternative["cid"] << 50 | len(records) << 36 | flags << 20 | event["number"] << 12
        else:
            header = 0xE << 60 | alternative["cid"] << 50 | event["number"] << 12
        trailer = 3 << 62 | len(records) << 48 | flags << 32 | event_crc32([header] + records)
        readout += [(0, beat, 0) for beat in [header] + records] + [(0, trailer, 1)]
    return zones, readout


# Check values

def test_crc16_check_value():
    assert crc16_bytes(b"123456789") == 0x29B1


def test_crc32_check_value():
    assert crc32_bytes(b"123456789") ^ 0xFFFFFFFF == 0xFC891918


def test_centroid_exhaustive():
    checked = 0
    for pulses_word in range(1 << 16):
        pulses = [(pulses_word >> (4 * slot)) & 0xF for slot in range(4)]
        for hitmask in range(1, 16):
            weights = pulses if any(pulses) else [hitmask >> slot & 1 for slot in range(4)]
            exact = sum(slot * weights[slot] for slot in range(4)) / sum(weights)
            value = centroid(pulses, hitmask)
            assert 0 <= value <= 96
            assert abs(value / 32 - exact) <= 1 / 64 + 1e-12, (pulses, hitmask, value, exact)
            checked += 1
    print(f"[test] centroid: {checked} cases within 1/64 pixel")


def test_zone_code_table():
    def entry(zone, boundary, margin):
        return zone << 33 | boundary << 36 | margin << 45
    cases = [(entry(7, 100, 3), 96, 0x7), (entry(7, 100, 3), 97, 0xF), (entry(7, 100, 3), 102, 0xF),
             (entry(7, 100, 3), 103, 0x0), (entry(2, 100, 0), 99, 0x2), (entry(2, 100, 0), 100, 0x3),
             (entry(4, 256, 0), 255, 0x4), (entry(4, 0, 0), 0, 0x5), (entry(1, 3, 5), 0, 0x9)]
    for value, row, code in cases:
        assert zone_code(value, row) == code, (row, zone_code(value, row), code)


# Marker table

def test_on_time_link_all_offsets():
    for offset in (0, 1, 17, 31):
        result = model_of(one_link(plain, crossings=30, offset=offset))
        crossings = by_cn(result)
        for n in range(1, 25):
            assert len(crossings[n]["records"]) == 1 and crossings[n]["must"] == 0, (offset, crossings[n])
            assert crossings[n]["closing"] == "early"


def test_slip_flagged_every_frame():
    def frames(link, n):
        ts = n + 2 if n >= 20 else n
        return frame(ts, body_words([(ts, 2, 3, 40, 7)], False, False))
    crossings = by_cn(model_of(one_link(frames)))
    assert crossings[19]["must"] == 0 and len(crossings[19]["records"]) == 1
    for n in range(20, 50):
        assert crossings[n]["must"] & F_TIMESTAMP, n
        assert not crossings[n]["records"], n
        assert crossings[n]["closing"] == "early"


def test_one_lost_frame_flagged_once():
    def frames(link, n):
        words = frame(n, body_words([(n, 2, 3, 40, 7)] if n != 31 else [], False, False))
        if n == 30:
            words[-1] ^= 0x1
        return words
    crossings = by_cn(model_of(one_link(frames)))
    assert crossings[30]["must"] == F_CRC and not crossings[30]["records"]
    for n in list(range(1, 30)) + list(range(31, 55)):
        assert crossings[n]["must"] == 0, (n, crossings[n])
        assert crossings[n]["closing"] == "early", n
    assert all(len(crossings[n]["records"]) == 1 for n in range(32, 55))


def test_next_frame_hits_after_lost_frame_are_checked_by_age():
    def frames(link, n):
        words = frame(n, body_words([(n, 2, 3, 40, 7)], False, False))
        if n == 30:
            words[-1] ^= 0x1
        return words
    crossings = by_cn(model_of(one_link(frames)))
    assert crossings[30]["must"] == F_CRC
    assert len(crossings[31]["records"]) == 1 and crossings[31]["must"] == 0


def test_silently_dropped_frame_is_a_lasting_slip():
    def frames(link, n):
        return [] if n == 30 else plain(link, n)
    crossings = by_cn(model_of(one_link(frames)))
    for n in range(31, 55):
        assert crossings[n]["must"] & F_TIMESTAMP, n


def test_adopt_mode():
    def frames(link, n):
        if n < 10:
            return frame((n + 100) & 0xFF, [])
        return plain(link, n)
    result = model_of(one_link(frames))
    crossings = by_cn(result)
    assert result["links"][0]["timestamp"] == 10
    assert crossings[1]["must"] == F_INCOMPLETE and crossings[1]["closing"] == "latest"

    # Adoption of marker 10 completes the link through 10, so 8 and 9 close early unflagged
    for n in range(3, 8):
        assert crossings[n]["closing"] == "either" and crossings[n]["may"] == F_INCOMPLETE, n
    for n in range(8, 10):
        assert crossings[n]["must"] == 0 and crossings[n]["closing"] == "early", n
    for n in range(11, 50):
        assert crossings[n]["must"] == 0 and len(crossings[n]["records"]) == 2 - 1, n


def test_forced_misalignment_relocks_with_one_flag():
    builder = Builder(PERIOD, START)
    stream = builder.link(0, 3)
    builder.write(100, 0x010, 1)

    # Slip the bit stream in an idle gap
    def frames(link, n):
        if n == 25:
            stream.slip(5)
        return plain(link, n)
    builder.run(60, frames)
    crossings = by_cn(model_of(builder))
    flagged = [n for n in range(1, 55) if crossings[n]["must"]]
    assert flagged and all(crossings[n]["must"] & F_ALIGN for n in flagged), flagged
    assert len(flagged) <= 2 and min(flagged) >= 25, flagged
    assert all(crossings[n]["must"] == 0 for n in range(30, 55))


def test_disable_in_mid_frame_holds_the_receiver_in_hunt():
    # The link is disabled after the sync word of frame 30 and sends nothing until it is enabled again in
    # the middle of frame 31, so no frame is checked across the gap
    disable, enable = START + 30 * PERIOD + 1, START + 31 * PERIOD + 2

    def setup(builder):
        builder.write(disable, 0x010, 0)
        builder.write(enable, 0x010, 1)
    builder = one_link(plain, setup=setup)
    builder.lines = [line for line in builder.lines
                     if not (line.startswith("L ") and disable <= int(line.split()[1]) < enable)]
    result = model_of(builder)
    crossings = by_cn(result)
    assert result["links"][0]["crc"] == 0 and result["links"][0]["align"] == 0, result["links"][0]
    for n in range(28, 50):
        assert not crossings[n]["must"] & (F_CRC | F_ALIGN), (n, crossings[n])
    for n in range(33, 50):
        assert crossings[n]["must"] == 0 and len(crossings[n]["records"]) == 1, (n, crossings[n])


def test_disable_with_clusters_on_the_way():
    # Link 0 is disabled 5 cycles after the marker of frame 30, while its cluster may still be on the way
    # to the writer, so the other link alone can close crossing 30 before the cluster arrives
    disable, enable = START + 30 * PERIOD + 8, START + 32 * PERIOD + 6
    builder = Builder(PERIOD, START)
    builder.link(0)
    builder.link(1, 7)
    builder.write(100, 0x010, 3)
    builder.write(disable, 0x010, 2)
    builder.write(enable, 0x010, 3)
    builder.run(60, plain)
    crossings = by_cn(model_of(builder))
    assert crossings[30]["may"] & F_LATE and len(crossings[30]["maybe"]) == 1, crossings[30]
    for n in list(range(20, 25)) + list(range(35, 50)):
        assert not crossings[n]["maybe"] and len(crossings[n]["records"]) == 2, (n, crossings[n])


# Clustering, mask and formats

def test_clusters_single_and_group():
    def single(link, n):
        hits = [(n, 1, 5, row, 2) for row in (10, 11, 12, 13, 14)] + [(n, 1, 6, 14, 0)]
        return frame(n, body_words(hits, True, False))
    crossings = by_cn(model_of(one_link(single, context=True)))
    assert len(crossings[20]["records"]) == 3
    pulses = sorted(record[4] for record in crossings[20]["records"])
    assert pulses == [0x0, 0x2, 0x2222]

    def group(link, n):
        return frame(n, body_words([(n, 1, 5, 3, 0x0F00), (n, 1, 5, 4, 0x0000)], False, True))
    crossings = by_cn(model_of(one_link(group, group=True)))
    assert len(crossings[20]["records"]) == 1 and crossings[20]["records"][0][4] == 0x00F0


def test_mask_removes_pixels():
    def setup(builder):
        index = (1 << 7) | (5 << 2) | 0
        builder.write(4500, 0x800, 2 << 28 | index)
        builder.write(4501, 0x804, 1 << 11)
        builder.write(4502, 0x808, 0)
    def frames(link, n):
        return frame(n, body_words([(n, 1, 5, row, 3) for row in (10, 11, 12)], False, False))
    crossings = by_cn(model_of(one_link(frames, setup=setup)))
    assert len(crossings[5]["records"]) == 1
    assert len(crossings[60 - 10]["records"]) == 2


def mask_traces(builder):
    model = Model(stim_of(builder), Options(), progress=QUIET).run()
    return model, [words for _, words, _ in model.mask_words[0] if words]


def test_mask_reads_reuse_word():
    rows = {20: (10, 11, 14, 62, 63, 64, 100, 101, 102, 103, 104)}

    def frames(link, n):
        return frame(n, body_words([(n, 1, 5, row, 3) for row in rows.get(n, (200,))], False, False))
    _, traces = mask_traces(one_link(frames))
    word = (1 << 7) | (5 << 2)
    assert traces == [[(word + 3, True)], [(word, True), (word + 1, True)], [(word + 3, True)]], traces


def test_mask_reads_group_words():
    def frames(link, n):
        groups = [(n, 1, 6, 50, 0x0000)] if n == 20 else []
        return frame(n, body_words(groups + [(n, 1, 5, 50, 0x1111)], False, True))
    _, traces = mask_traces(one_link(frames, group=True))
    word = (1 << 7) | (5 << 2) | 3
    assert traces == [[(word, True)], [(word + 4, True), (word, True)]], traces


def sparse_frames(link, n):
    """A hit on mask word {1, 5, 3} at every tenth crossing from 10 to 60, and frames without hits between."""
    hits = [(n, 1, 5, 200, 3)] if n % 10 == 0 and 10 <= n <= 60 else []
    return frame(n, body_words(hits, False, False))


def mask_write(builder, cycle, index, value=0):
    builder.write(cycle - 2, 0x800, 2 << 28 | index)
    builder.write(cycle - 1, 0x804, value & 0xFFFFFFFF)
    builder.write(cycle, 0x808, value >> 32)


def test_mask_write_drops_word():
    # A write of another word between the frames of 20 and 30, and one as the frame of 40 is committed
    def setup(builder):
        mask_write(builder, START + 335, 7)
        mask_write(builder, START + 484, 7)
    _, traces = mask_traces(one_link(sparse_frames, crossings=70, setup=setup))
    word = (1 << 7) | (5 << 2) | 3
    assert traces == [[(word, True)], [(word, True)], [(word, False)], [(word, False)]], traces


def test_mask_upset_through_reused_word():
    word = (1 << 7) | (5 << 2) | 3

    def setup(write):
        def apply(builder):
            builder.write(103, 0x034, 0x00100000 | int(write is None))
            builder.at(START + 300, f"U {START + 300} mask {word} 1 0")
            if write:
                mask_write(builder, START + 450, 7)
        return apply

    # Crossing 30 reuses the read of crossing 10, made before the upset
    result = model_of(one_link(sparse_frames, crossings=70, setup=setup(False)))
    crossings = by_cn(result)
    assert result["counters"]["ecc_corrected"] == [0, 0], result["counters"]
    assert not any(crossings[n]["may"] & F_CORR for n in (10, 20, 30, 40, 50, 60)), crossings

    # A write of another word drops the clean word, so crossing 40 reads the upset one and 50 and 60 reuse it
    result = model_of(one_link(sparse_frames, crossings=70, setup=setup(True)))
    crossings = by_cn(result)
    assert result["counters"]["ecc_corrected"] == [1, 1], result["counters"]
    assert not crossings[30]["may"] & F_CORR
    assert all(crossings[n]["must"] & F_CORR for n in (40, 50, 60)), crossings

    # The scrubber may write the word back at any time after the upset, so every later item may read it
    crossings = by_cn(model_of(one_link(sparse_frames, crossings=70, setup=setup(None))))
    assert crossings[30]["may"] & F_CORR and not crossings[30]["must"] & F_CORR, crossings[30]


def test_malformed_context_hit_before_context():
    def frames(link, n):
        body = body_words([(n, 1, 5, 10, 3)], True, False)
        return frame(n, [body[1]] + body)
    crossings = by_cn(model_of(one_link(frames, context=True)))
    assert crossings[20]["must"] & 0x8 and len(crossings[20]["records"]) == 1


# Late hits and close rules

def test_late_hit_of_earlier_crossing():
    def frames(link, n):
        hits = [(n, 2, 3, 40, 7)] + ([(n - 12, 2, 3, 90, 1)] if n == 40 else [])
        return frame(n, body_words(hits, False, False))
    result = model_of(one_link(frames))
    crossings = by_cn(result)
    assert crossings[28]["late"] == 1 and len(crossings[28]["records"]) == 1
    assert result["counters"]["late_hits"] == 1


def test_latest_close_incomplete_with_silent_link():
    builder = one_link(plain, setup=lambda builder: builder.write(200, 0x010, 3))
    crossings = by_cn(model_of(builder))
    for n in range(5, 40):
        assert crossings[n]["must"] == F_INCOMPLETE and crossings[n]["closing"] == "latest"
        assert len(crossings[n]["records"]) == 1


def test_incomplete_close_logged_with_its_mask():
    builder = one_link(plain, setup=lambda builder: builder.write(200, 0x010, 3))
    logged = {entry["crossing"]: entry for entry in model_of(builder)["errlog"] if entry["source"] == 18}
    # Crossings near the end of the log are optional, so their entries may be missing
    for n in range(5, 30):
        entry = logged[n]
        assert entry["cause"] == 5 and entry["status"] == "must", entry
        assert entry["detail_must"] == entry["detail_may"] == 0x2, entry


def token_flood():
    """Sixteen links leave out the frames of crossings 16 to 18, so every later frame raises two tokens."""
    builder = Builder(PERIOD, START)
    for link in range(16):
        builder.link(link, link)

    def frames(link, n):
        if 16 <= n <= 18:
            return []
        return frame(n, body_words([(n, 4 * link, 3, 40, 7)], False, False))
    builder.run(60, frames)
    return builder


def test_token_flood_delays_the_frame_ends():
    result = model_of(token_flood())
    crossings = by_cn(result)
    assert result["counters"]["token_burst"] > 32
    for n in range(10, 16):
        assert crossings[n]["closing"] == "early" and crossings[n]["must"] == 0
        assert len(crossings[n]["records"]) == 16
    for n in range(20, 40):
        assert crossings[n]["closing"] != "early" and crossings[n]["may"] & F_INCOMPLETE, crossings[n]
        assert not crossings[n]["must"] & F_TIMESTAMP
    logged = [entry for entry in result["errlog"] if entry["source"] < 16]
    assert logged and all(entry["status"] == "maybe" and entry["cause"] == 4 for entry in logged)


def test_frames_waiting_behind_tokens_may_decode_later():
    """Sixteen links whose markers name the crossing before their own from crossing 10 raise two tokens per frame,
    more than the merger passes at period 24, so their frames wait in the FIFO and a marker can be older than 32
    crossings when it is decoded."""
    builder = Builder(24, START)
    for link in range(16):
        builder.link(link, link)
    builder.run(120, lambda link, n: frame(n - 1 if n >= 10 else n, []))
    result = model_of(builder)
    crossings = by_cn(result)
    assert result["counters"]["token_burst"] > 32
    assert not crossings[5]["wild"] and crossings[5]["closing"] == "early"
    for n in range(12, 100):
        assert crossings[n]["closing"] != "early" and crossings[n]["may"] & F_INCOMPLETE, crossings[n]
    assert sum(crossings[n]["wild"] for n in range(12, 100)) >= 40
    assert any("decodes differently depending on the parser delay" in note for note in result["notes"])


# Trigger

def test_two_accepts_for_one_crossing():
    def setup(builder):
        cycle = START + 50 * PERIOD + 3
        builder.accept(cycle, 45)
        builder.accept(cycle + 1, 45)
    result = model_of(one_link(plain, crossings=80, setup=setup))
    first, second = result["events"]
    assert [alt["kind"] for alt in first["alternatives"]] == ["full"]
    assert first["alternatives"] == second["alternatives"] and first["alternatives"][0]["crossing"] == 45
    assert (first["number"], second["number"]) == (0, 1)


def test_expiry_boundary():
    def setup(builder):
        builder.write(300, 0x020, 20)
        strobe = START + 60 * PERIOD
        builder.accept(strobe + 5, 41)          # age 20, live
        builder.accept(strobe + 12 + 5, 41)     # age 21, expired
        builder.accept(strobe + 12, 41)         # same cycle as the strobe
    result = model_of(one_link(plain, crossings=80, setup=setup))
    kinds = [[alt["kind"] for alt in event["alternatives"]] for event in result["events"]]
    assert kinds[0] == ["full"] and set(kinds[1]) == {"full", "expired"} and kinds[2] == ["expired"], kinds


def test_queue_overflow():
    def setup(builder):
        for index in range(40):
            builder.accept(START + 70 * PERIOD + index, (69 - index % 3) & 0x3FF)
    result = model_of(one_link(plain, crossings=90, setup=setup))
    kinds = [[alt["kind"] for alt in event["alternatives"]] for event in result["events"]]
    assert kinds[0] == ["full"] and kinds[39] == ["full", "overflow"] or "overflow" in kinds[39]


def test_accepts_beyond_the_answered_get_no_event():
    def setup(builder):
        for index in range(1200):
            builder.accept(START + 70 * PERIOD + index, (60 - index % 8) & 0x3FF)
    result = model_of(one_link(plain, crossings=200, setup=setup))
    lost = [index for index, event in enumerate(result["events"])
            if "lost" in [alt["kind"] for alt in event["alternatives"]]]
    assert lost and lost[0] >= 32 + 1023 and lost == list(range(lost[0], 1200)), lost[:3]
    assert result["counters"]["accepts_lost"][1] == len(lost)
    assert [event["number"] for event in result["events"][-2:]] == [1198 & 0xFF, 1199 & 0xFF]


def test_accept_during_sweep_is_resync():
    def setup(builder):
        builder.accept(1000, 3)
    result = model_of(one_link(plain, crossings=20, setup=setup))
    assert result["events"][0]["alternatives"][0]["kind"] == "resync"


def test_resync_ticks_take_end_markers():
    builder = resync_builder(30, 60)
    builder.run(100, lambda link, n: frame(n, []), mark_every=75)
    stim = stim_of(builder)
    spans, _ = resync_spans(stim)
    assert len(spans) == 1 and spans[0]["restart"] == START + 74 * PERIOD, spans
    assert len(spans[0]["ticked"]) == 43, spans[0]["ticked"]
    result = Model(stim, Options(), progress=QUIET).run().expectation()
    assert resync_markers(result, spans) == 43
    ticked = [by_cn(result)[absolute] for absolute in spans[0]["ticked"]]
    assert all(not entry["optional"] and entry["must"] & F_RESYNC for entry in ticked)
    owed_at_restart = set(owed(spans[0], by_cn(result)))
    assert len(owed_at_restart) == 49 and not any(by_cn(result)[absolute]["optional"] for absolute in owed_at_restart)
    for entry in result["crossings"]:
        if entry["crossing"] in owed_at_restart:
            entry["wild"] = False
        entry["optional"] |= entry["wild"]
    zones, readout = stream_of(result)
    good = Compare(result)
    good.zones(zones)
    assert not good.errors, good.errors
    assert not check_resync_markers(result, zones, spans, QUIET)

    # A repeated end marker and a missing one are both caught
    last = ticked[-1]["cid"]
    repeated = dict(zones)
    index = next(k for k, beat in enumerate(zones[5]) if beat[2] and (beat[1] >> 52) & 0x3FF == last)
    repeated[5] = zones[5][:index + 1] + [zones[5][index]] + zones[5][index + 1:]
    errors = check_resync_markers(result, repeated, spans, QUIET)
    assert len(errors) == 1 and "more than one end marker" in errors[0], errors
    zones[3] = [beat for beat in zones[3] if not (beat[2] and (beat[1] >> 52) & 0x3FF == last)]
    errors = check_resync_markers(result, zones, spans, QUIET)
    assert len(errors) == 1 and "the last one ticked before the marked strobe" in errors[0], errors
    bad = Compare(result, limit=0)
    bad.zones(zones)
    assert bad.errors


def test_resync_write_on_the_marked_strobe_is_ignored():
    builder = resync_builder(30, 60)
    builder.write(START + 73 * PERIOD + 7, 0x008, 1)
    builder.write(START + 74 * PERIOD, 0x008, 1)
    builder.write(START + 74 * PERIOD + 1, 0x008, 1)
    builder.run(100, lambda link, n: frame(n, []), mark_every=75)
    stim = stim_of(builder)
    spans, _ = resync_spans(stim)
    assert [(span["write"], span["restart"]) for span in spans] == \
        [(START + 30 * PERIOD + 5, START + 74 * PERIOD), (START + 74 * PERIOD + 1, None)], spans


def test_resync_restart_behind_old_crossing_zero():
    builder = resync_builder(4060, 4090)
    builder.run(4110, lambda link, n: frame(n, []), mark_every=4097)
    stim = stim_of(builder)
    spans, _ = resync_spans(stim)
    result = Model(stim, Options(), progress=QUIET).run().expectation()
    resync_markers(result, spans)
    old_zero, new_zero = spans[0]["ticked"][-1], spans[0]["ticked"][-1] + 1
    assert (by_cn(result)[old_zero]["cn"], by_cn(result)[new_zero]["cn"]) == (0, 0)
    for entry in result["crossings"]:
        if entry["crossing"] in owed(spans[0], by_cn(result)) or entry["crossing"] == new_zero:
            entry["wild"] = entry["optional"] = False
        entry["optional"] |= entry["wild"]
    zones, readout = stream_of(result)
    assert not check_resync_markers(result, zones, spans, QUIET)

    # The new crossing 0 alone is taken for the old one, which then lacks the resync flag
    ends = [k for k, beat in enumerate(zones[2]) if beat[2] and (beat[1] >> 52) & 0x3FF == 0][-2:]
    cut = dict(zones)
    cut[2] = zones[2][:ends[0]] + zones[2][ends[0] + 1:]
    errors = check_resync_markers(result, cut, spans, QUIET)
    assert len(errors) == 1 and "zone 2: 1 crossings ticked in the resync end without the resync flag" in errors[0], \
        errors

    # A second end marker of the old crossing 0 is taken for the new one, and the comparison rejects it
    cut[2] = zones[2][:ends[0] + 1] + zones[2][ends[0]:]
    bad = Compare(result, limit=0)
    bad.zones(cut)
    assert any("zone 2 crossing 0" in error for error in bad.errors), bad.errors


def behind_zero_builder(old_zero, silent=None):
    """Two links. A resync is written 13 cycles after the strobe that sends the frames of the crossing at
    strobe old_zero, a crossing 0 of the reset run or of a first restart at strobe 75, so the old run's
    completion pointers stand at that crossing 0. The next marked strobe restarts the count, the frames of
    the new crossing 0 arrive 10 cycles late, and a silent link sends nothing for 12 crossings after it."""
    restart = 150 if old_zero == 75 else old_zero + 45
    builder = Builder(PERIOD, START)
    builder.link(0)
    builder.link(1, 9)
    builder.write(100, 0x010, 3)
    if old_zero == 75:
        builder.write(START + 30 * PERIOD + 5, 0x008, 1)
        builder.at(START + 60 * PERIOD + 3, f"M {START + 60 * PERIOD + 3}")
    builder.write(START + old_zero * PERIOD + 13, 0x008, 1)
    builder.at(START + (restart - 10) * PERIOD + 3, f"M {START + (restart - 10) * PERIOD + 3}")
    bases = [0, 75, restart] if old_zero == 75 else [0, restart]

    def frames(link, n):
        local = n - max(base for base in bases if base <= n)
        if n >= restart and link == silent and local < 12:
            return []
        words = frame(local, body_words([(local, 2, 3, 40 + link, 7)], False, False))
        return [0] * 10 + words if n == restart else words
    builder.run(restart + 40, frames, mark_every=75 if old_zero == 75 else restart)
    return builder, restart


def test_resync_restart_behind_new_crossing_zero():
    for old_zero in (75, 4096):
        builder, restart = behind_zero_builder(old_zero)
        stim = stim_of(builder)
        spans, timeline = resync_spans(stim)
        assert [span["restart"] for span in spans][-1] == START + (restart - 1) * PERIOD, spans
        model = Model(stim, Options(), progress=QUIET).run()
        result = model.expectation()
        new_zero = timeline.eras[-1].base
        assert timeline.cn[new_zero] == 0 and timeline.cn[old_zero] == 0, (old_zero, new_zero)

        # The old run's pointers stand at its crossing 0 at the write, and the restart sets them to 4,095
        write = spans[-1]["write"]
        for link in (0, 1):
            assert model.complete[link][old_zero] < write <= model.complete[link].get(old_zero + 1, NEVER), \
                (old_zero, link, model.complete[link].get(old_zero), model.complete[link].get(old_zero + 1))
            assert model.complete[link][new_zero - 1] == timeline.eras[-1].start, \
                (old_zero, link, model.complete[link][new_zero - 1], timeline.eras[-1].start)

        # The new crossing 0 closes early once both frame ends of it are in, and keeps both hits
        ends = [item.cycle for item in model.items if isinstance(item, Token) and item.kind == "end"
                and item.last == new_zero]
        entry = by_cn(result)[new_zero]
        assert len(ends) == 2 and min(ends) > timeline.tick[new_zero] + PERIOD + 10, (old_zero, ends)
        assert entry["closing"] == "early" and entry["lo"] == max(ends), (old_zero, entry["closing"], entry["lo"])
        assert len(entry["records"]) == 2 and not entry["maybe"] and entry["must"] == entry["may"] == 0, entry

        # With link 1 silent it closes at tick W + 1, flagged incomplete, with the hit of link 0
        builder, _ = behind_zero_builder(old_zero, silent=1)
        stim = stim_of(builder)
        timeline = Model(stim, Options(), progress=QUIET).timeline
        entry = by_cn(model_of(builder))[new_zero]
        assert entry["closing"] == "latest" and entry["lo"] == timeline.tick[new_zero + 9], entry
        assert entry["must"] == F_INCOMPLETE and len(entry["records"]) == 1, entry


# Comparator

def test_comparator_accepts_ideal_and_rejects_errors():
    def setup(builder):
        builder.accept(START + 40 * PERIOD + 3, 30)
    result = model_of(one_link(plain, crossings=60, setup=setup))
    zones, readout = stream_of(result)
    good = Compare(result)
    good.zones(zones)
    good.events(readout)
    assert not good.errors, good.errors
    for zone, beats in zones.items():
        for index, (cycle, beat, last) in enumerate(beats):
            if not last:
                beats[index] = (cycle, beat ^ (1 << 40), last)
                break
    readout[1] = (0, readout[1][1] ^ (1 << 20), 0)
    bad = Compare(result, limit=0)
    bad.zones(zones)
    bad.events(readout)
    assert len(bad.errors) >= 2


def test_resync_drain_closes_before_the_resync_closes():
    builder = resync_builder(30, 60)
    builder.run(100, lambda link, n: frame(n, []), mark_every=75)
    stim = stim_of(builder)

    # Expectation with every crossing owed at the restart compared and no other open one
    def expectation():
        spans, _ = resync_spans(stim)
        model = Model(stim, Options(), progress=QUIET).run()
        result = model.expectation()
        drain_closes(result, model, model, Options(), QUIET)
        resync_markers(result, spans)
        needed = owed(spans[0], by_cn(result))
        for entry in result["crossings"]:
            entry["wild"] &= entry["crossing"] not in needed
            entry["optional"] |= entry["wild"]
        return result, spans, needed

    # Streams of a DUT whose step 3 comes halfway through the crossings that can still close normally
    result, spans, needed = expectation()
    crossings = by_cn(result)
    drained = [absolute for absolute in needed if "normal" in crossings[absolute]]
    assert len(drained) > 4 and set(drained) & set(spans[0]["ticked"]), drained
    switch = drained[len(drained) // 2]
    for absolute in needed:
        if absolute < switch:
            crossings[absolute].update(crossings[absolute]["normal"], optional=False, wild=False)
    zones, _ = stream_of(result)

    def errors(streams):
        expected, spans, needed = expectation()
        assert resync_switch(expected, streams, spans, QUIET) == needed.index(switch)
        compare = Compare(expected, limit=0)
        compare.zones(streams)
        return compare.errors + check_resync_markers(expected, streams, spans, QUIET)
    assert not errors(zones), errors(zones)

    # A normal close after the first resync close is caught
    late = crossings[switch + 1]["cid"]
    normal_after = {zone: [(cycle, beat & ~(F_RESYNC << 22) if last and (beat >> 52) & 0x3FF == late else beat, last)
                           for cycle, beat, last in beats] for zone, beats in zones.items()}
    assert any("miss 0x1000" in error for error in errors(normal_after))

def main():
    tests = [(name, test) for name, test in globals().items() if name.startswith("test_")]
    failed = 0
    for name, test in tests:
        try:
            test()
            print(f"[test] {name}: PASS")
        except AssertionError as error:
            failed += 1
            print(f"[test] {name}: FAIL {error}")
    print(f"[test] {len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
