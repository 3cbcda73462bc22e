from dataclasses import dataclass, field

from cone.top.cone_campaign_stream import MALFORMED, crc_of
from puw.model.arithmetic import Registers
from puw.model.reference import (ADDRESS, CRC, LENGTH, MISSING_TRAILER, NUM_COUNTERS, OVER_LENGTH,
                                 STRAY, Inputs, simulate)
from puw.top.puw_stimulus import LATENCY, SLOT, PuwEventSource, place, trailer

FAULT_CLASSES = ("truncated", "over_length", "bad_crc", "missing_trailer", "stray")


@dataclass
class Planned:
    """One event as placed in the stream, with the counter increments it should cause."""
    fault: str = None
    header_at: int = None                       # offset of the header in the stream
    own: dict = field(default_factory=dict)     # offset: (tdata, tlast) of this event's words
    counts: list = field(default_factory=lambda: [0] * NUM_COUNTERS)
    complete: bool = True


def well_formed_candidate(word, last):
    return word >> 62 == 0b01 and not last and not word >> 58 & 0xF and (word >> 37 & 7) < 5


def judge_trailer(sent):
    """Counter increments of a sent event that ends in a well-formed trailer, from its words alone."""
    counts = [0] * NUM_COUNTERS
    received = sum(1 for word, last in sent[1:-1] if well_formed_candidate(word, last))
    if received >= 65:
        counts[OVER_LENGTH] += 1
    tail = sent[-1][0]
    if (tail >> 32 & 0x7F) != min(received, 127):
        counts[LENGTH] += 1
    if (tail & 0xFFFFFFFF) != crc_of([word for word, _ in sent[:-1]]):
        counts[CRC] += 1
    return counts


class CampaignStream:
    """Events in 72-edge slots, or back to back, with one in fault_every replaced by a corrupted
    one."""

    def __init__(self, rng, first_number=1):
        self.rng = rng
        self.source = PuwEventSource(rng, number=first_number - 1)
        self.items = []
        self.events = []
        self.variants = {}

    def _put(self, words, planned, offset=None, tight=False):
        """Places the words in a slot of their own, or directly after the previous word."""
        base = len(self.items)
        slot = list(words) if tight else place(words, self.rng, offset=offset)
        kept = iter(words)
        for position, item in enumerate(slot):
            if item is None:
                continue
            planned.own[base + position] = next(kept)
        self.items += slot
        if planned.header_at is None:
            planned.header_at = min(offset for offset, (word, last) in planned.own.items()
                                    if word >> 62 == 0b10 and not last and not word >> 56 & 0x3F)
        return planned

    def build(self, events, fault_every):
        for index in range(events):
            fault = FAULT_CLASSES[(index // fault_every) % len(FAULT_CLASSES)] \
                if index % fault_every == fault_every - 1 else None
            planned = getattr(self, f"_{fault or 'clean'}")()
            planned.fault = fault
            self.events.append(planned)
        self.items += [None] * SLOT
        return self

    def _count(self, name):
        self.variants[name] = self.variants.get(name, 0) + 1

    # CLEAN
    def _clean(self):
        rng = self.rng
        words = self.source.event(rng.randint(0, 64), pileup=rng.choice((0.1, 0.3, 0.5)))
        return self._put(words, Planned(), tight=rng.random() < 0.2)

    # FAULTS
    def _truncated(self):
        rng = self.rng
        words = self.source.event(rng.randint(2, 64))
        lost = sorted(rng.sample(range(1, len(words) - 1), rng.randint(1, len(words) - 3)), reverse=True)
        for position in lost:
            del words[position]
        self._count(f"truncated by {'one' if len(lost) == 1 else 'several'}")
        return self._put(words, Planned(counts=judge_trailer(words)))

    def _over_length(self):
        words = self.source.event(self.rng.randint(65, 70))
        self._count("over-length")
        return self._put(words, Planned(counts=judge_trailer(words)))

    def _bad_crc(self):
        words = self.source.event(self.rng.randint(0, 64))
        tail, last = words[-1]
        words[-1] = (tail ^ 1 << self.rng.randrange(32), last)
        self._count("bad CRC")
        return self._put(words, Planned(counts=judge_trailer(words)))

    def _missing_trailer(self):
        rng = self.rng
        words = self.source.event(rng.randint(0, 64))[:-1]
        counts = [0] * NUM_COUNTERS
        counts[MISSING_TRAILER] = 1
        # Header first in the slot half of the time, so that the next header can meet the
        # timeout, and directly before the next event's header a quarter of the time.
        draw = rng.random()
        if draw < 0.25:
            self._count("missing trailer, next header at once")
            return self._put(words, Planned(counts=counts, complete=False), tight=True)
        offset = 0 if draw < 0.6 else None
        self._count("missing trailer, header at slot start" if offset == 0 else "missing trailer")
        return self._put(words, Planned(counts=counts, complete=False), offset=offset)

    def _stray(self):
        rng = self.rng
        inside = rng.randint(1, 4)
        outside = rng.randint(0, 2)
        words = self.source.event(rng.randint(0, 64 - inside - outside))
        head, body = words[0], words[1:-1]
        for _ in range(inside):
            body.insert(rng.randint(0, len(body)), rng.choice(MALFORMED)(rng))
        covered = [head[0]] + [word for word, _ in body]
        tail = trailer(sum(1 for word, last in body if well_formed_candidate(word, last)), crc_of(covered))
        sent = [head] + body + [(tail, 1)]
        before = rng.randint(0, outside)
        sent = [rng.choice(MALFORMED)(rng) for _ in range(before)] + sent + \
            [rng.choice(MALFORMED)(rng) for _ in range(outside - before)]
        counts = [0] * NUM_COUNTERS
        counts[STRAY] = inside + outside
        self._count("stray words inside and outside" if outside else "stray words inside")
        planned = Planned(counts=counts)
        self._put(sent, planned)
        planned.header_at = min(offset for offset, item in planned.own.items() if item == head)
        return planned

    # TOTALS
    def injected(self):
        totals = [0] * NUM_COUNTERS
        for planned in self.events:
            totals = [a + b for a, b in zip(totals, planned.counts)]
        return totals

    def faults(self):
        found = {name: 0 for name in FAULT_CLASSES}
        for planned in self.events:
            if planned.fault:
                found[planned.fault] += 1
        return found


# ISOLATED EVENTS

ALONE_AT = 400


def alone_words(own, registers):
    """Both output streams of an event run through a fresh model by itself, as (edge offset from
    the header, tdata, tuser, tlast)."""
    first = min(own)
    default = Registers()
    writes = [(address, getattr(registers, name)) for name, address in ADDRESS.items()
              if getattr(registers, name) != getattr(default, name)]
    apb = [(10 + 3 * n, 1, address, value, 0xF) for n, (address, value) in enumerate(writes)]
    transfers = [(ALONE_AT + offset - first, word, last) for offset, (word, last) in sorted(own.items())]
    header_edge = next(edge for edge, word, last in transfers if word >> 62 == 0b10 and not last)
    result = simulate(Inputs(transfers=transfers, apb=apb), header_edge + LATENCY + 80)
    return ([(e - header_edge, d, u, l) for e, d, u, l in result.cand_words],
            [(e - header_edge, d, u, l) for e, d, u, l in result.vtx_words])


def seen_words(bench, t_h, span):
    """Words seen on both streams from an event's header + L over span edges, offsets as
    alone_words."""
    window = range(t_h + LATENCY, t_h + LATENCY + span)
    return ([(e - t_h, d, u, l) for e, d, u, l in bench.cand_words if e in window],
            [(e - t_h, d, u, l) for e, d, u, l in bench.vtx_words if e in window])
