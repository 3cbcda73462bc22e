import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from packing import Layout

TIMEOUT_US = 2000
DEPTH = 4
RECORD_LATENCY = 150
START_LIMIT = 74
SEARCH_CYCLES = 66
MAX_JETS = 16
MAX_TAUS = 8

FLAGS = Layout(("crc", 1), ("length", 1), ("over_length", 1))
CONTEXT = Layout(("bx", 12), ("event_number", 24), ("rho", 12), ("vertices", 8),
                 ("header_time", 8), ("cand_count", 7), ("flags", FLAGS.width))
ALLOCATE = Layout(("valid", 1), ("overrun", 1), ("event_info", CONTEXT.width))
HANDOFF = Layout(("valid", 1), ("search", 1), ("entry", 2))
CONFIG = Layout(("jet_radius2", 16), ("jet_seed_pt", 16), ("jet_limit", 5), ("jet_area", 8),
                ("tau_seed_pt", 16), ("tau_signal_radius2", 16), ("tau_isolation_radius2", 16),
                ("tau_limit", 4))
JET_RESULT = Layout(("found", 1), ("saturated", 1), ("members", 7), ("phi", 10), ("eta", 11),
                    ("pt", 16))
TAU_RESULT = Layout(("found", 1), ("saturated", 1), ("neutral", 4), ("charged", 4),
                    ("isolation", 16), ("phi", 10), ("eta", 11), ("pt", 16))
JET_WRITE = Layout(("valid", 1), ("entry", 2), ("index", 4), ("result", JET_RESULT.width))
TAU_WRITE = Layout(("valid", 1), ("entry", 2), ("index", 3), ("result", TAU_RESULT.width))


def random_result(rng, layout, found):
    values = {name: rng.getrandbits(width) for name, width, _ in layout.fields}
    values["found"] = int(found)
    return layout.pack(**values)


class Event:
    """One complete event as the results queue sees it: close, fate, search writes, records."""

    def __init__(self, rng, number, header, trailer, jets, taus):
        self.header = header
        self.close = trailer + 2
        self.context = CONTEXT.pack(bx=rng.getrandbits(12), event_number=number,
                                    rho=rng.getrandbits(12), vertices=rng.getrandbits(8),
                                    header_time=header % 256, cand_count=rng.getrandbits(7),
                                    flags=rng.getrandbits(3))
        self.jets = [random_result(rng, JET_RESULT, True) for _ in range(jets)]
        self.taus = [random_result(rng, TAU_RESULT, True) for _ in range(taus)]
        self.fate = None          # searched, age drop, overrun, dropped
        self.entry = None
        self.handoff = None
        self.area = None

    @property
    def first_load(self):
        return self.header + RECORD_LATENCY - 1

    def record_words(self):
        if self.fate in ("overrun", "age drop"):
            return 2, 1
        return len(self.jets) + 2, len(self.taus) + 1

    @property
    def release(self):
        jet_words, tau_words = self.record_words()
        return self.first_load + max(jet_words, tau_words) - 1


def make_stream(rng, count, dense):
    """Events with the header after the previous trailer, in close order."""
    events = []
    edge = 20
    for number in range(count):
        cands = rng.choice([0, 0, 1, 2, 5]) if dense else rng.choice([0, 3, 10, 20, 40, 64])
        jets = min(cands, rng.choice([0, 1, 2, MAX_JETS]))
        taus = min(cands, rng.choice([0, 1, 3, MAX_TAUS]))
        span = cands + 2
        inner = 0 if dense else rng.choice([0, 0, rng.randrange(72 - span + 1)])
        header = edge + (rng.randrange(3) if dense else rng.randrange(40))
        trailer = header + span - 1 + inner
        events.append(Event(rng, number, header, trailer, jets, taus))
        edge = trailer + 1
    return events


def plan(events, rng):
    """Decides every event's fate and entry as the sorter and the search would, edge by edge."""
    taken = []                # events holding entries, oldest first
    allocations = 0
    search_free = 0
    handoff_edges = set()
    for event in events:
        taken = [e for e in taken if e.release >= event.close]
        if len(taken) == DEPTH:
            event.fate = "dropped"
            continue
        event.entry = allocations % DEPTH
        allocations += 1
        taken.append(event)
        if rng.random() < 0.1:
            event.fate = "overrun"
            continue
        start = max(event.close, search_free)
        while start in handoff_edges:
            start += 1
        handoff_edges.add(start)
        event.handoff = start
        if start - event.header > START_LIMIT:
            event.fate = "age drop"
        else:
            event.fate = "searched"
            search_free = start + SEARCH_CYCLES


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.edge = 0
        self.inputs = {}
        self.errors = 0
        self.starts = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        for name in ("cycle_i", "alloc_i", "handoff_i", "config_i", "jet_write_i", "tau_write_i",
                     "done_i", "done_entry_i", "jet_last_i", "tau_last_i"):
            getattr(dut, name).value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(self._count())
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.edge += 1

    def put(self, edge, **values):
        slot = self.inputs.setdefault(edge, {})
        for name, value in values.items():
            assert name not in slot, f"two drivers of {name} for edge {edge}"
            slot[name] = value

    def schedule(self, events):
        """Input values by edge: allocations, hand-offs, search writes, done and the writers."""
        rng = self.rng
        for event in events:
            if event.fate == "dropped":
                continue
            self.put(event.close, alloc=ALLOCATE.pack(valid=1, overrun=event.fate == "overrun",
                                                      event_info=event.context))
            if event.fate == "age drop":
                self.put(event.handoff, handoff=HANDOFF.pack(valid=1, search=0, entry=event.entry))
            if event.fate == "searched":
                h = event.handoff
                area = rng.getrandbits(8)
                event.area = area
                self.put(h, handoff=HANDOFF.pack(valid=1, search=1, entry=event.entry),
                         area=area)
                last = h + 1
                for kind, results, limit in (("jet", event.jets, MAX_JETS),
                                             ("tau", event.taus, MAX_TAUS)):
                    layout = JET_WRITE if kind == "jet" else TAU_WRITE
                    writes = list(results)
                    if len(writes) < limit:
                        writes.append(random_result(rng, JET_RESULT if kind == "jet"
                                                    else TAU_RESULT, False))
                    for index, result in enumerate(writes):
                        edge = h + 2 + 4 * index + (kind == "tau")
                        self.put(edge, **{kind: layout.pack(valid=1, entry=event.entry,
                                                            index=index, result=result)})
                        last = max(last, edge)
                self.put(last + rng.randrange(2), done=event.entry)
            jet_words, tau_words = event.record_words()
            self.put(event.first_load + jet_words - 1, jet_last=1)
            self.put(event.first_load + tau_words - 1, tau_last=1)

    async def run(self, events, until, check=True):
        dut = self.dut
        live = [e for e in events if e.fate != "dropped"]
        while self.edge < until:
            await FallingEdge(dut.clk_i)
            edge = self.edge + 1
            if check:
                self.check_queue(live, edge)
            self.drive(edge)
        assert self.errors == 0, f"{self.errors} mismatches"

    def check_queue(self, live, edge):
        taken = [e for e in live if e.close < edge <= e.release]
        allocated = sum(1 for e in live if e.close < edge)
        released = sum(1 for e in live if e.release < edge)
        self.check(edge, "queue_full_o", len(taken) == DEPTH)
        self.check(edge, "alloc_entry_o", allocated % DEPTH)
        self.check(edge, "head_valid_o", bool(taken))
        head = taken[0] if taken else None
        starting = head is not None and head.first_load == edge
        self.check(edge, "head_start_o", starting)
        upcoming = [e for e in taken if e.first_load == edge + 1]
        self.check(edge, "next_info_o", upcoming[0].context if upcoming else 0)
        if starting:
            self.starts += 1
            assert head.entry == released % DEPTH
            self.check_head(edge, head)

    def drive(self, edge):
        dut = self.dut
        step = self.inputs.pop(edge, {})
        config = CONFIG.pack(**{name: self.rng.getrandbits(width)
                                for name, width, _ in CONFIG.fields})
        if "area" in step:
            config = (config & ~(0xFF << CONFIG.by_name["jet_area"][1])) \
                | (step["area"] << CONFIG.by_name["jet_area"][1])
        dut.cycle_i.value = (edge - 1) % 256
        dut.config_i.value = config
        dut.alloc_i.value = step.get("alloc", ALLOCATE.pack(valid=0,
                                                           event_info=self.rng.getrandbits(CONTEXT.width)))
        dut.handoff_i.value = step.get("handoff", self.rng.getrandbits(3) & 0b011)
        dut.jet_write_i.value = step.get("jet", 0)
        dut.tau_write_i.value = step.get("tau", 0)
        dut.done_i.value = int("done" in step)
        dut.done_entry_i.value = step.get("done", self.rng.getrandbits(2))
        dut.jet_last_i.value = step.get("jet_last", 0)
        dut.tau_last_i.value = step.get("tau_last", 0)

    def check(self, edge, name, want):
        got = int(getattr(self.dut, name).value)
        if got != int(want):
            self.errors += 1
            if self.errors <= 10:
                self.dut._log.error("before edge %d: %s is %d, expected %d", edge, name, got,
                                    int(want))

    def check_head(self, edge, event):
        dut = self.dut
        searched = event.fate == "searched"
        jets = event.jets if searched else []
        taus = event.taus if searched else []
        self.check(edge, "head_info_o", event.context)
        self.check(edge, "head_overrun_o", not searched)
        self.check(edge, "head_num_jets_o", len(jets))
        self.check(edge, "head_num_taus_o", len(taus))
        if searched:
            self.check(edge, "head_jet_area_o", event.area)
        jet_bits = int(dut.head_jets_o.value)
        for j, result in enumerate(jets):
            self.check_bits(edge, f"jet {j}", jet_bits >> (JET_RESULT.width * j), JET_RESULT, result)
        tau_bits = int(dut.head_taus_o.value)
        for i, result in enumerate(taus):
            self.check_bits(edge, f"tau {i}", tau_bits >> (TAU_RESULT.width * i), TAU_RESULT, result)

    def check_bits(self, edge, what, bits, layout, want):
        got = bits & ((1 << layout.width) - 1)
        if got != want:
            self.errors += 1
            if self.errors <= 10:
                self.dut._log.error("before edge %d: head %s is %s, expected %s", edge, what,
                                    layout.unpack(got), layout.unpack(want))


async def run_stream(dut, seed, count, dense):
    rng = random.Random(seed)
    events = make_stream(rng, count, dense)
    plan(events, rng)
    bench = Bench(dut, rng)
    await bench.start()
    bench.schedule(events)
    last = max(e.release for e in events if e.fate != "dropped")
    await bench.run(events, last + 10)
    fates = [e.fate for e in events]
    dut._log.info("fates: %s", {f: fates.count(f) for f in set(fates)})
    assert bench.starts == sum(f != "dropped" for f in fates)
    return fates


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def spread_events(dut):
    """Events of every size with idle cycles, so entries wait, search and leave in order."""
    fates = await run_stream(dut, 41, 120, dense=False)
    assert fates.count("searched") > 60


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def dense_events(dut):
    """Short events back to back: a full queue, drops, age drops, back-to-back records."""
    fates = await run_stream(dut, 42, 300, dense=True)
    for fate in ("dropped", "age drop", "overrun", "searched"):
        assert fate in fates, f"no {fate} event"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_with_entries_taken(dut):
    """Reset with a full queue empties it, and allocation starts again at entry 0."""
    rng = random.Random(43)
    bench = Bench(dut, rng)
    await bench.start()
    for k in range(DEPTH):
        bench.put(bench.edge + 3 + k, alloc=ALLOCATE.pack(valid=1, overrun=1,
                                                          event_info=CONTEXT.pack(
                                                              header_time=bench.edge)))
    await bench.run([], bench.edge + 8, check=False)
    assert int(dut.queue_full_o.value) == 1
    dut.rst_ni.value = 0
    bench.inputs.clear()
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)
    assert int(dut.queue_full_o.value) == 0
    assert int(dut.head_valid_o.value) == 0
    assert int(dut.alloc_entry_o.value) == 0
    assert int(dut.head_start_o.value) == 0
