import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from packing import Layout

TIMEOUT_US = 2000
WRITER_LATENCY = 3
MAX_USED = 64
MAX_POSITION = 72
MASK32 = 0xFFFFFFFF

BEAT_NONE, BEAT_HEADER, BEAT_CAND, BEAT_TRAILER = range(4)
KIND_CAND, KIND_HEADER, KIND_TRAILER = 1, 2, 3

VERTEX = Layout(("found", 1), ("bin", 6), ("z", 10), ("window_sum", 16))
FATE = Layout(("vertex", VERTEX.width), ("over_length", 1), ("length", 1), ("crc", 1))
OUT_BEAT = Layout(("kind", 2), ("keep", 1), ("charged", 1), ("fate", FATE.width), ("word", 64))

HEADER_WORD = Layout(("kind", 2), ("reserved", 6), ("bx", 12), ("event_number", 24), ("rho", 12),
                     ("vertices", 8))
CAND_WORD = Layout(("kind", 2), ("reserved", 4), ("weight", 8), ("z0", 10), ("pid", 3),
                   ("phi", 10), ("eta", 11), ("pt", 16))
TRAILER_WORD = Layout(("kind", 2), ("reserved", 23), ("count", 7), ("crc", 32))
RECORD = Layout(("bx", 12), ("event_number", 24), ("z", 10), ("bin", 6), ("window_sum", 16),
                ("associated", 7), ("dropped", 7), ("neutrals", 7), ("reserved", 3),
                ("no_vertex", 1), ("over_length", 1), ("length", 1), ("crc", 1))


def crc32(words):
    """zlib CRC-32 over the little-endian images of 64-bit words."""
    return zlib.crc32(b"".join(w.to_bytes(8, "little") for w in words)) & MASK32


class Event:
    """One complete event as the pass hands it over: header, candidate beats, trailer and fate."""

    def __init__(self, rng, cands=None, flags=None, vertex=None, kept_last=None):
        self.bx = rng.getrandbits(12)
        self.number = rng.getrandbits(24)
        self.header = HEADER_WORD.pack(kind=KIND_HEADER, bx=self.bx, event_number=self.number,
                                       rho=rng.getrandbits(12), vertices=rng.getrandbits(8))
        count = rng.randrange(MAX_USED + 1) if cands is None else cands
        self.cands = [self.random_cand(rng) for _ in range(count)]
        if kept_last is not None and self.cands:
            self.cands[-1]["keep"] = kept_last
        self.trailer = TRAILER_WORD.pack(kind=KIND_TRAILER, count=rng.getrandbits(7),
                                         crc=rng.getrandbits(32))
        self.flags = flags if flags is not None else {
            name: int(rng.random() < 0.15) for name in ("over_length", "length", "crc")}
        if vertex is None:
            found = rng.random() < 0.85
            vertex = {"found": int(found), "bin": rng.randrange(64) if found else 0,
                      "window_sum": rng.randrange(1, 65473) if found else 0}
            vertex["z"] = 16 * vertex["bin"] - 504 if found else 0
        self.vertex = vertex

    @staticmethod
    def random_cand(rng):
        keep = rng.random() < 0.6
        charged = rng.random() < 0.6
        weight = 128 if charged else rng.randrange(129)
        pid = rng.randrange(3) if charged else rng.randrange(3, 5)
        word = CAND_WORD.pack(kind=KIND_CAND, weight=weight,
                              z0=rng.getrandbits(10), pid=pid, phi=rng.getrandbits(10),
                              eta=rng.getrandbits(11), pt=rng.getrandbits(16))
        return {"keep": int(keep), "charged": int(charged), "word": word}

    def fate(self):
        return FATE.pack(vertex=VERTEX.pack(**self.vertex), **self.flags)

    def outputs(self):
        """(stream words with their TLAST, vertex record) the writer must send."""
        kept = [c["word"] for c in self.cands if c["keep"]]
        crc = crc32([self.header, *kept])
        if self.flags["length"] or self.flags["crc"]:
            crc ^= MASK32
        trailer = TRAILER_WORD.pack(kind=KIND_TRAILER, count=len(kept), crc=crc)
        words = [(self.header, 0), *[(w, 0) for w in kept], (trailer, 1)]
        associated = sum(1 for c in self.cands if c["keep"] and c["charged"])
        dropped = sum(1 for c in self.cands if not c["keep"] and c["charged"])
        neutrals = sum(1 for c in self.cands if c["keep"] and not c["charged"])
        record = RECORD.pack(bx=self.bx, event_number=self.number, z=self.vertex["z"],
                             bin=self.vertex["bin"], window_sum=self.vertex["window_sum"],
                             associated=associated, dropped=dropped, neutrals=neutrals,
                             no_vertex=1 - self.vertex["found"], **self.flags)
        return words, record


class Schedule:
    """out_i by edge, and the stream words and records expected by edge."""

    def __init__(self, start, junk=None):
        self.edge = start
        self.junk = junk
        self.beats = {}
        self.words = {}
        self.records = {}
        self.events = 0

    def idle(self, count=1):
        """Idle edges, with random fields behind kind NONE when the schedule has a junk source."""
        for _ in range(count):
            if self.junk:
                self.beats[self.edge] = self.junk.getrandbits(OUT_BEAT.width) & \
                    ~OUT_BEAT.pack(kind=3)
            self.edge += 1

    def beat(self, kind, word, keep=0, charged=0, fate=0):
        self.beats[self.edge] = OUT_BEAT.pack(kind=kind, keep=keep, charged=charged, fate=fate,
                                              word=word)
        self.edge += 1

    def event(self, rng, event, gap=0.2, junk_fate=True):
        """The event's beats from position 0, with idle positions, up to position 72 at most."""
        words, record = event.outputs()
        header_edge = self.edge
        self.beat(BEAT_HEADER, event.header, keep=rng.getrandbits(1), charged=rng.getrandbits(1),
                  fate=rng.getrandbits(FATE.width) if junk_fate else 0)
        sent = [header_edge]
        budget = MAX_POSITION - 1 - len(event.cands)
        for cand in event.cands:
            while budget > 0 and rng.random() < gap:
                self.idle()
                budget -= 1
            if cand["keep"]:
                sent.append(self.edge)
            self.beat(BEAT_CAND, cand["word"], keep=cand["keep"], charged=cand["charged"],
                      fate=rng.getrandbits(FATE.width) if junk_fate else 0)
        while budget > 0 and rng.random() < gap:
            self.idle()
            budget -= 1
        sent.append(self.edge)
        self.beat(BEAT_TRAILER, event.trailer, keep=rng.getrandbits(1), charged=rng.getrandbits(1),
                  fate=event.fate())
        assert self.edge - 1 - header_edge <= MAX_POSITION
        for edge, (word, last) in zip(sent, words):
            self.words[edge + WRITER_LATENCY] = (word, event.bx, last)
        self.records[sent[-1] + WRITER_LATENCY] = (record, event.bx)
        self.events += 1

    @property
    def end(self):
        return self.edge + WRITER_LATENCY + 2


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.edge = 0
        self.words_seen = 0
        self.records_seen = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        dut.out_i.value = Immediate(0)
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        cocotb.start_soon(self._count())
        await self.reset()

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.edge += 1

    async def reset(self, cycles=3):
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        self.dut.out_i.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.check_quiet("in reset")
        self.dut.rst_ni.value = 1

    def check_quiet(self, when):
        dut = self.dut
        assert int(dut.m_axis_cand_tvalid_o.value) == 0, f"stream word {when} at {self.edge}"
        assert int(dut.m_axis_vtx_tvalid_o.value) == 0, f"vertex record {when} at {self.edge}"

    def new_schedule(self, lead=2, junk=None):
        return Schedule(self.edge + lead, junk)

    async def run(self, schedule, end=None):
        end = schedule.end if end is None else end
        while self.edge < end:
            await FallingEdge(self.dut.clk_i)
            self.check(schedule)
            self.dut.out_i.value = schedule.beats.get(self.edge, 0)

    def check(self, schedule):
        dut = self.dut
        edge = self.edge
        word = schedule.words.get(edge)
        valid = int(dut.m_axis_cand_tvalid_o.value)
        if word is None:
            assert not valid, f"stream word at edge {edge} with none due"
        else:
            assert valid, f"no stream word at edge {edge}"
            seen = (int(dut.m_axis_cand_tdata_o.value), int(dut.m_axis_cand_tuser_o.value),
                    int(dut.m_axis_cand_tlast_o.value))
            assert seen == word, f"stream at edge {edge}: {seen[0]:#018x} user {seen[1]:#x} " \
                f"last {seen[2]}, expected {word[0]:#018x} user {word[1]:#x} last {word[2]}"
            self.words_seen += 1
        record = schedule.records.get(edge)
        valid = int(dut.m_axis_vtx_tvalid_o.value)
        if record is None:
            assert not valid, f"vertex record at edge {edge} with none due"
        else:
            assert valid, f"no vertex record at edge {edge}"
            seen = (int(dut.m_axis_vtx_tdata_o.value), int(dut.m_axis_vtx_tuser_o.value))
            assert seen == record, f"record at edge {edge}: {RECORD.unpack(seen[0])} " \
                f"user {seen[1]:#x}, expected {RECORD.unpack(record[0])} user {record[1]:#x}"
            assert int(dut.m_axis_vtx_tlast_o.value) == 1, f"record without TLAST at {edge}"
            self.records_seen += 1


async def start(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_directed(dut):
    """Empty events, all kept, all dropped, the 64-candidate event, each fault flag, no vertex."""
    tb = await start(dut)
    rng = random.Random(31)
    s = tb.new_schedule()
    clean = {"over_length": 0, "length": 0, "crc": 0}

    s.event(rng, Event(rng, cands=0, flags=clean), gap=0)
    s.idle(3)
    s.event(rng, Event(rng, cands=0, flags=dict(clean, length=1)), gap=0)
    for keep in (1, 0):
        event = Event(rng, cands=20, flags=clean)
        for cand in event.cands:
            cand["keep"] = keep
        s.event(rng, event)
    event = Event(rng, cands=MAX_USED, flags=dict(clean, over_length=1))
    for cand in event.cands:
        cand["keep"] = 1
    s.event(rng, event, gap=0.1)
    for name in ("over_length", "length", "crc"):
        s.event(rng, Event(rng, cands=10, flags=dict(clean, **{name: 1})))
    s.event(rng, Event(rng, cands=10, flags={"over_length": 1, "length": 1, "crc": 1}))
    no_vertex = {"found": 0, "bin": 0, "z": 0, "window_sum": 0}
    s.event(rng, Event(rng, cands=5, flags=clean, vertex=no_vertex))
    for index in (0, 63):
        vertex = {"found": 1, "bin": index, "z": 16 * index - 504, "window_sum": 65472}
        s.event(rng, Event(rng, cands=5, flags=clean, vertex=vertex))

    await tb.run(s)
    assert tb.records_seen == s.events


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_back_to_back(dut):
    """Kept candidates on the edge before the trailer, events with no idle edge between them."""
    tb = await start(dut)
    rng = random.Random(32)
    s = tb.new_schedule()
    for k in range(60):
        event = Event(rng, cands=rng.randrange(0, 6), kept_last=1)
        s.event(rng, event, gap=0 if k % 2 else 0.3)
        if k % 5 == 4:
            s.idle()
    for _ in range(10):
        s.event(rng, Event(rng, cands=1, kept_last=1), gap=0)
    await tb.run(s)
    assert tb.records_seen == s.events


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random(dut):
    """Random events, gaps and fates, with junk on the fields a beat kind does not use."""
    tb = await start(dut)
    rng = random.Random(33)
    s = tb.new_schedule(junk=random.Random(35))
    for _ in range(300):
        s.event(rng, Event(rng), gap=rng.choice([0, 0.05, 0.3, 0.8]))
        if rng.random() < 0.4:
            s.idle(rng.randrange(1, 30))
    await tb.run(s)
    assert tb.records_seen == s.events
    dut._log.info("%d words and %d records checked", tb.words_seen, tb.records_seen)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset(dut):
    """An output event cut by reset stops, and the next event after release is whole."""
    tb = await start(dut)
    rng = random.Random(34)
    for cut in (2, 5, 12):
        s = tb.new_schedule()
        s.event(rng, Event(rng, cands=20), gap=0)
        reset_edge = min(s.words) + cut
        s.words = {e: w for e, w in s.words.items() if e <= reset_edge}
        s.records = {}
        await tb.run(s, end=reset_edge)
        await tb.reset()
        for _ in range(WRITER_LATENCY + 2):
            await FallingEdge(dut.clk_i)
            tb.check_quiet("after reset")
        s = tb.new_schedule(lead=1)
        s.event(rng, Event(rng, cands=8), gap=0.2)
        await tb.run(s)
