import zlib
from dataclasses import dataclass, field

from cone.model.reference import (ADDRESS, CRC, LENGTH, MISSING_TRAILER, NUM_COUNTERS, OVER_LENGTH,
                                  OVERRUN, STRAY, Inputs, Registers, simulate)
from cone.top.cone_stimulus import (SLOT, EventSource, candidate, event_words, header, place,
                                    trailer)

FAULT_CLASSES = ("truncated", "over_length", "bad_crc", "missing_trailer", "stray", "overrun")
MASK64 = (1 << 64) - 1
LATENCY = 150

# Malformed words, each with its TLAST
MALFORMED = (
    lambda rng: (rng.getrandbits(62), 0),                                  # kind 00
    lambda rng: (candidate(rng.randrange(500)) | 1 << (58 + rng.randrange(4)), 0),
    lambda rng: (candidate(rng.randrange(500), pid=rng.randint(5, 7)), 0),
    lambda rng: (candidate(rng.randrange(500)), 1),
    lambda rng: (header(bx=rng.randrange(0x1000)) | 1 << (56 + rng.randrange(6)), 0),
    lambda rng: (header(bx=rng.randrange(0x1000)), 1),
    lambda rng: (trailer(0, rng.getrandbits(32)), 0),
    lambda rng: (trailer(0, rng.getrandbits(32)) | 1 << (39 + rng.randrange(23)), 1),
)


@dataclass
class Planned:
    """One event, or one fault with its events, as placed in the stream."""
    fault: str = None
    header_at: int = None                       # offset of the header, for a single event
    own: dict = field(default_factory=dict)     # offset: (tdata, tlast) of this event's words
    counts: list = field(default_factory=lambda: [0] * NUM_COUNTERS)
    complete: bool = True
    extra_headers: list = field(default_factory=list)   # offsets of squeezed-in events


def crc_of(words):
    return zlib.crc32(b"".join((w & MASK64).to_bytes(8, "little") for w in words))


def judge_trailer(sent):
    """Counter increments of a sent event that ends in a well-formed trailer, from its words alone."""
    counts = [0] * NUM_COUNTERS
    body = sent[1:-1]
    received = sum(1 for word, last in body if word >> 62 == 0b01 and not last
                   and not word >> 58 & 0xF and (word >> 37 & 7) < 5)
    if received >= 65:
        counts[OVER_LENGTH] += 1
    tail = sent[-1][0]
    if (tail >> 32 & 0x7F) != min(received, 127):
        counts[LENGTH] += 1
    if (tail & 0xFFFFFFFF) != crc_of([word for word, _ in sent[:-1]]):
        counts[CRC] += 1
    return counts


class CampaignStream:
    """Events in 72-edge slots with one in fault_every replaced by a corrupted one."""

    def __init__(self, rng, first_number=1):
        self.rng = rng
        self.source = EventSource(rng)
        self.source.number = first_number - 1
        self.items = []
        self.events = []
        self.variants = {}

    def _slot(self, words, planned, offset=None):
        base = len(self.items)
        slot = place(words, self.rng, offset=offset)
        kept = iter(words)
        for position, item in enumerate(slot):
            if item is None:
                continue
            planned.own[base + position] = next(kept)
        self.items += slot
        return planned

    def _header_offset(self, planned):
        return min(offset for offset, (word, last) in planned.own.items()
                   if word >> 62 == 0b10 and not last and not word >> 56 & 0x3F)

    def build(self, events, fault_every):
        rng = self.rng
        for index in range(events):
            fault = FAULT_CLASSES[(index // fault_every) % len(FAULT_CLASSES)] \
                if index % fault_every == fault_every - 1 else None
            planned = getattr(self, f"_{fault or 'clean'}")()
            planned.fault = fault
            if planned.header_at is None:
                planned.header_at = self._header_offset(planned)
            self.events.append(planned)
        self.items += [None] * SLOT
        return self

    def _count(self, name):
        self.variants[name] = self.variants.get(name, 0) + 1

    # CLEAN
    def _clean(self):
        words = self.source.event(self.rng.randint(0, 64), clustered=self.rng.random() < 0.8)
        return self._slot(words, Planned())

    # FAULTS
    def _truncated(self):
        rng = self.rng
        words = self.source.event(rng.randint(2, 64))
        lost = sorted(rng.sample(range(1, len(words) - 1), rng.randint(1, len(words) - 3)), reverse=True)
        for position in lost:
            del words[position]
        planned = Planned(counts=judge_trailer(words))
        self._count(f"truncated by {'one' if len(lost) == 1 else 'several'}")
        return self._slot(words, planned)

    def _over_length(self):
        words = self.source.event(self.rng.randint(65, 70))
        self._count("over-length")
        return self._slot(words, Planned(counts=judge_trailer(words)))

    def _bad_crc(self):
        words = self.source.event(self.rng.randint(0, 64))
        tail, last = words[-1]
        words[-1] = (tail ^ 1 << self.rng.randrange(32), last)
        self._count("bad CRC")
        return self._slot(words, Planned(counts=judge_trailer(words)))

    def _missing_trailer(self):
        rng = self.rng
        words = self.source.event(rng.randint(0, 64))[:-1]
        counts = [0] * NUM_COUNTERS
        counts[MISSING_TRAILER] = 1
        # Header first in the slot half of the time, so that the next header can meet the timeout
        offset = 0 if rng.random() < 0.5 else None
        self._count("missing trailer, header at slot start" if offset == 0 else "missing trailer")
        return self._slot(words, Planned(counts=counts, complete=False), offset=offset)

    def _stray(self):
        rng = self.rng
        inside = rng.randint(1, 4)
        outside = rng.randint(0, 2)
        words = self.source.event(rng.randint(0, 64 - inside - outside))
        head, body = words[0], words[1:-1]
        for _ in range(inside):
            body.insert(rng.randint(0, len(body)), rng.choice(MALFORMED)(rng))
        covered = [head[0]] + [word for word, _ in body]
        tail = trailer(sum(1 for word, last in body if _well_formed_candidate(word, last)), crc_of(covered))
        sent = [head] + body + [(tail, 1)]
        before = rng.randint(0, outside)
        sent = [rng.choice(MALFORMED)(rng) for _ in range(before)] + sent + \
            [rng.choice(MALFORMED)(rng) for _ in range(outside - before)]
        counts = [0] * NUM_COUNTERS
        counts[STRAY] = inside + outside
        self._count("stray words inside and outside" if outside else "stray words inside")
        planned = self._slot(sent, Planned(counts=counts))
        planned.header_at = min(offset for offset, item in planned.own.items() if item == head)
        return planned

    def _overrun(self):
        """A slot of idle, one event followed at once by three to five short events, then two idle
        slots.

        The first short event is held until the search is free and then searched. The others close
        while it is held, so each is one overrun, whether it takes a results-queue entry or finds
        the queue full."""
        rng = self.rng
        self.items += [None] * SLOT
        first = self.source.event(rng.randint(0, 30))
        squeezed = [self.source.event(0) for _ in range(rng.randint(3, 5))]
        words = first + [word for event in squeezed for word in event]
        counts = [0] * NUM_COUNTERS
        counts[OVERRUN] = len(squeezed) - 1
        planned = Planned(counts=counts)
        self._slot(words, planned, offset=rng.randint(0, 72 - len(words)))
        headers = sorted(offset for offset, (word, _) in planned.own.items() if word >> 62 == 0b10)
        planned.header_at = headers[0]
        planned.extra_headers = headers[1:]
        self.items += [None] * (2 * SLOT)
        self._count(f"overrun with {len(squeezed)} short events")
        return planned

    # TOTALS
    def injected(self, fault=None):
        totals = [0] * NUM_COUNTERS
        for planned in self.events:
            if fault is None or planned.fault == fault:
                totals = [a + b for a, b in zip(totals, planned.counts)]
        return totals

    def faults(self):
        found = {name: 0 for name in FAULT_CLASSES}
        for planned in self.events:
            if planned.fault:
                found[planned.fault] += 1
        return found


def _well_formed_candidate(word, last):
    return word >> 62 == 0b01 and not last and not word >> 58 & 0xF and (word >> 37 & 7) < 5


# ISOLATED EVENTS

ALONE_AT = 400


def alone_records(own, registers):
    """Jet and tau records of an event run through a fresh model by itself.

    own maps offsets to the event's words. Returns both records as (edge offset from the header,
    tdata, tuser, tlast)."""
    first = min(own)
    apb = [(10 + 3 * n, 1, address, value, 0xF) for n, (address, value) in enumerate(registers.writes())]
    transfers = [(ALONE_AT + offset - first, word, last) for offset, (word, last) in sorted(own.items())]
    header_edge = next(edge for edge, word, last in transfers if word >> 62 == 0b10 and not last)
    result = simulate(Inputs(transfers=transfers, apb=apb), header_edge + LATENCY + 40)
    shift = header_edge
    return ([(e - shift, d, u, l) for e, d, u, l in result.jet_words],
            [(e - shift, d, u, l) for e, d, u, l in result.tau_words])


def seen_records(bench, t_h, jet_length, tau_length):
    """The words seen on both streams where an event's records must be, offsets as alone_records."""
    records = []
    for words, length in ((bench.jet_words, jet_length), (bench.tau_words, tau_length)):
        by_edge = {word[0]: word for word in words}
        seen = [by_edge.get(t_h + LATENCY + n) for n in range(length)]
        records.append([None if word is None else (word[0] - t_h, *word[1:]) for word in seen])
    return tuple(records)


def random_registers(rng):
    """Register values inside their legal ranges, with radii from a point cone to beyond 1.0."""
    return Registers(
        jet_radius2=rng.choice([0, 164, 2621, 10486, 23593, 41943, 65535, rng.randrange(0x10000)]),
        jet_seed_pt=rng.choice([0, 1, 8, 40, 400, rng.randrange(0x10000)]),
        jet_limit=rng.randint(1, 16), jet_area=rng.randrange(256),
        tau_seed_pt=rng.choice([0, 8, 20, 200, rng.randrange(0x10000)]),
        tau_signal_radius2=rng.choice([0, 164, 656, 2621, rng.randrange(0x10000)]),
        tau_isolation_radius2=rng.choice([656, 10486, 23593, 65535, rng.randrange(0x10000)]),
        tau_limit=rng.randint(1, 8))


async def load_registers(bench, registers):
    """Writes every register of the set, the reset values included."""
    for name, address in ADDRESS.items():
        transfer = await bench.write(address, getattr(registers, name))
        assert transfer is not None and transfer.pslverr == 0, f"write of {name} refused"
