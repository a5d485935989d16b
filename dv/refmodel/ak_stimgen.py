"""Ackee-PDC stimulus logs built in Python for the model self-tests"""

from ak_crc import frame_crc16

SYNC = 0x5A3C96E1


def context_word(ts, device):
    return (0x6 << 28) | (ts & 0xFF) << 20 | (device & 0x3F) << 14


def context_hit(column, row, pulse):
    return (0x1 << 28) | (column & 0x1F) << 23 | (row & 0xFF) << 15 | (pulse & 0xF) << 11


def context_group(column, group, pulses):
    return (0x2 << 28) | (column & 0x1F) << 23 | (group & 0x3F) << 17 | (pulses & 0xFFFF)


def fixed_td(ts, device):
    return (0x3 << 28) | (ts & 0xFF) << 20 | (device & 0x3F) << 14


def fixed_hit(ts, device, column, row, pulse):
    return 1 << 31 | (ts & 0xFF) << 23 | (device & 0x3F) << 17 | (column & 0x1F) << 12 | (row & 0xFF) << 4 \
        | (pulse & 0xF)


def body_words(hits, context_format, group_mode):
    """Hits are (ts, device, column, row, pulse) or, in group mode, (ts, device, column, group, pulses)."""
    words = []
    last = None
    for ts, device, column, row, pulse in hits:
        if context_format:
            if (ts, device) != last:
                words.append(context_word(ts, device))
                last = (ts, device)
            words.append(context_group(column, row, pulse) if group_mode else context_hit(column, row, pulse))
        elif group_mode:
            words += [fixed_td(ts, device), context_group(column, row, pulse)]
        else:
            words.append(fixed_hit(ts, device, column, row, pulse))
    return words


def frame(marker_ts, body):
    marker = (0x7 << 28) | (marker_ts & 0xFF) << 16
    return [SYNC] + body + [marker | frame_crc16(SYNC, body, marker)]


class LinkStream:
    """Words of one link, cut into raw words at a bit offset, with bit slips."""

    def __init__(self, offset=0):
        self.bits = "0" * offset
        self.queue = []

    def push(self, words):
        self.queue.extend(words)

    def slip(self, bits=1):
        self.bits += "0" * bits

    def clock(self):
        word = self.queue.pop(0) if self.queue else 0
        self.bits += f"{word:032b}"
        raw, self.bits = self.bits[:32], self.bits[32:]
        return int(raw, 2)


class Builder:
    """Reset, sweep, then crossings at a fixed period with one frame per link and crossing."""

    def __init__(self, period=12, start=4200):
        self.period = period
        self.lines = ["RST 0 0", "RST 10 1"]
        self.cycle = 0
        self.start = start
        self.crossing = 0
        self.links = {}
        self.actions = {}

    def link(self, number, offset=0):
        self.links[number] = LinkStream(offset)
        return self.links[number]

    def at(self, cycle, line):
        self.actions.setdefault(cycle, []).append(line)

    def write(self, cycle, address, data, slverr=0):
        self.at(cycle, f"W {cycle} {address:x} {data:x} f {slverr}")

    def accept(self, cycle, cid):
        self.at(cycle, f"A {cycle} {cid}")

    def run(self, crossings, frames, mark_every=0):
        """frames(link, n) gives the words of the frame of crossing n, sent after strobe n + 1."""
        end = self.start + (crossings + 1) * self.period
        for cycle in range(11, end):
            for line in self.actions.get(cycle, []):
                self.lines.append(line)
            if cycle >= self.start and (cycle - self.start) % self.period == 0:
                self.crossing += 1
                mark = int(bool(mark_every) and self.crossing % mark_every == 0)
                self.lines.append(f"S {cycle} {mark}")
                for number, stream in self.links.items():
                    words = frames(number, self.crossing - 1)
                    if words:
                        stream.push(words)
            if cycle >= self.start - 8:
                for number, stream in self.links.items():
                    self.lines.append(f"L {cycle} {number} {stream.clock():08x}")
        self.lines.append(f"E {end}")
        self.cycle = end

    def save(self, path):
        with open(path, "w") as out:
            out.write("# ak_stim 1\n" + "\n".join(self.lines) + "\n")
