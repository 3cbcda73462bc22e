import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from packing import Layout
from puw.model.arithmetic import NO_VERTEX, histogram, vertex_search

TIMEOUT_US = 2000
SEARCH_LATENCY = 8
MAX_USED = 64
Z0_MIN = -512
Z0_MAX = 511
PT_SATURATED = 0xFFFF

HIST_BEAT = Layout(("valid", 1), ("z0", 10), ("pt", 16))
VERTEX = Layout(("found", 1), ("bin", 6), ("z", 10), ("window_sum", 16))
VERTEX_RESULT = Layout(("valid", 1), ("vertex", VERTEX.width))


def bin_low(index):
    """Lowest z0 of a histogram bin."""
    return 16 * index + Z0_MIN


def bin_z0(rng, index):
    return bin_low(index) + rng.randrange(16)


class Schedule:
    """Inputs by edge, and the vertex results the reference model expects by edge.

    An entry at edge e is the value the inputs take from edge e on, so the unit samples it at
    e + 1, and a search at e gives its result at e + 8."""

    def __init__(self, start):
        self.edge = start
        self.inputs = {}
        self.expected = {}
        self.charged = []

    def idle(self, count=1):
        self.edge += count

    def hist(self, z0, pt):
        assert len(self.charged) < MAX_USED, "more used candidates than an event can hold"
        self.inputs[self.edge] = {"hist": (z0, pt)}
        self.charged.append((z0, pt))
        self.edge += 1

    def clear(self):
        self.inputs[self.edge] = {"clear": True}
        self.charged = []
        self.edge += 1

    def search(self):
        self.inputs[self.edge] = {"search": True}
        self.expected[self.edge + SEARCH_LATENCY] = vertex_search(histogram(self.charged))
        self.charged = []
        self.edge += 1

    def event(self, rng, charged, gap=0.3, close="search"):
        """Opens an event, adds the charged candidates with random idle edges between them, and
        closes it with a search, an incomplete close (clear) or not at all."""
        self.clear()
        for z0, pt in charged:
            while rng.random() < gap:
                self.idle()
            self.hist(z0, pt)
        while rng.random() < gap:
            self.idle()
        if close == "search":
            self.search()
        elif close == "clear":
            self.clear()

    @property
    def end(self):
        return self.edge + SEARCH_LATENCY + 2


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.edge = 0
        self.schedule = None
        self.seen = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        self.drive({})
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        cocotb.start_soon(self._count())
        await self.reset()

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.edge += 1

    def drive(self, entry):
        z0, pt = entry.get("hist", (0, 0))
        self.dut.hist_i.value = HIST_BEAT.pack(valid="hist" in entry, z0=z0, pt=pt)
        self.dut.clear_i.value = int(entry.get("clear", False))
        self.dut.search_i.value = int(entry.get("search", False))

    async def reset(self, cycles=3):
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        self.drive({})
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            assert not self.result()["valid"], "vertex_o valid in reset"
        self.dut.rst_ni.value = 1

    def result(self):
        word = VERTEX_RESULT.unpack(int(self.dut.vertex_o.value))
        word.update(VERTEX.unpack(word["vertex"], signed=("z",)))
        return word

    def new_schedule(self, lead=2):
        """A schedule whose first entry is driven lead edges from now."""
        return Schedule(self.edge + lead)

    async def run(self, schedule, end=None):
        """Drives the schedule and checks vertex_o at every edge up to its end."""
        end = schedule.end if end is None else end
        while self.edge < end:
            await FallingEdge(self.dut.clk_i)
            self.check(schedule)
            self.drive(schedule.inputs.get(self.edge, {}))

    def check(self, schedule):
        got = self.result()
        expected = schedule.expected.get(self.edge)
        if expected is None:
            assert not got["valid"], f"vertex_o valid at edge {self.edge} with no search due"
            return
        assert got["valid"], f"no vertex_o at edge {self.edge}, search at {self.edge - 8}"
        seen = (bool(got["found"]), got["bin"], got["z"], got["window_sum"])
        assert seen == tuple(expected), \
            f"vertex at edge {self.edge}: {seen}, expected {tuple(expected)}"
        self.seen += 1


async def start(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


def random_charged(rng, count=None):
    """Charged candidates of one event: around a few peaks, spread, or at the z0 limits."""
    count = rng.randrange(MAX_USED + 1) if count is None else count
    peaks = [rng.randrange(Z0_MIN, Z0_MAX + 1) for _ in range(rng.randrange(1, 4))]
    charged = []
    for _ in range(count):
        shape = rng.random()
        if shape < 0.6:
            z0 = min(Z0_MAX, max(Z0_MIN, rng.choice(peaks) + int(rng.gauss(0, 12))))
        elif shape < 0.9:
            z0 = rng.randrange(Z0_MIN, Z0_MAX + 1)
        else:
            z0 = rng.choice([Z0_MIN, Z0_MIN + 15, Z0_MAX - 15, Z0_MAX])
        kind = rng.random()
        if kind < 0.7:
            pt = rng.randrange(1, 400)
        elif kind < 0.8:
            pt = rng.choice([0, 1, 1022, 1023, 1024])
        elif kind < 0.9:
            pt = rng.randrange(1024, PT_SATURATED)
        else:
            pt = PT_SATURATED
        charged.append((z0, pt))
    return charged


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_directed(dut):
    """No charged candidate, one z0, pt caps, first and last bins, the full histogram."""
    tb = await start(dut)
    rng = random.Random(21)
    s = tb.new_schedule()

    # no charged candidate, and a search straight after reset
    s.search()
    s.event(rng, [])
    s.event(rng, [], gap=0)

    # every candidate at one z0
    s.event(rng, [(37, 100)] * 20)
    s.event(rng, [(-3, 7)] * MAX_USED)
    s.event(rng, [(0, 1)])

    # pt at the cap, above it and saturated
    s.event(rng, [(-200, 1023), (-200, 1024), (250, 2000)])
    s.event(rng, [(100, PT_SATURATED), (300, 1023), (300, 1)])
    s.event(rng, [(5, 60000), (5, PT_SATURATED), (-400, 1023), (-400, 1023)])

    # a pt of zero adds nothing
    s.event(rng, [(10, 0), (20, 0)])
    s.event(rng, [(10, 0), (-480, 1)])

    # first and last bins, from both ends of each bin
    for z0 in (Z0_MIN, Z0_MIN + 15, Z0_MIN + 16, Z0_MAX - 16, Z0_MAX - 15, Z0_MAX):
        s.event(rng, [(z0, 500)])
    s.event(rng, [(Z0_MIN, 3), (Z0_MAX, 3)])
    s.event(rng, [(Z0_MIN, 3), (Z0_MAX, 4)])
    s.event(rng, [(Z0_MAX, 300), (Z0_MAX - 16, 300)])

    # the largest bin and window: 64 candidates at the cap in one bin, then split over three
    s.event(rng, [(bin_z0(rng, 31), PT_SATURATED) for _ in range(MAX_USED)])
    s.event(rng, [(bin_z0(rng, 40 + k % 3), 1023) for k in range(MAX_USED)])
    s.event(rng, [(bin_z0(rng, 63 - k % 2), 5000) for k in range(MAX_USED)])

    # every bin filled
    s.event(rng, [(bin_z0(rng, k), 1 + k) for k in range(MAX_USED)])
    s.event(rng, [(bin_z0(rng, k), 1023 - k) for k in range(MAX_USED)])

    await tb.run(s)
    assert tb.seen == len(s.expected)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ties(dut):
    """Equal window sums: the larger bin wins, then the lowest, also across the tree's groups."""
    tb = await start(dut)
    rng = random.Random(22)
    s = tb.new_schedule()

    # a lone peak keeps its own bin, whose neighbours have the same window sum
    for index in (0, 1, 2, 15, 16, 31, 32, 47, 48, 61, 62, 63):
        s.event(rng, [(bin_z0(rng, index), 5)])
    s.event(rng, [(0, 5)])

    # equal window sums, where the higher bin has the larger content
    s.event(rng, [(bin_z0(rng, k), 20) for k in (9, 10, 11)] + [(bin_z0(rng, 30), 60)])
    s.event(rng, [(bin_z0(rng, k), 20) for k in (40, 41, 42)] + [(bin_z0(rng, 50), 60)])
    s.event(rng, [(bin_z0(rng, 0), 30), (bin_z0(rng, 1), 10), (bin_z0(rng, 5), 40)])
    s.event(rng, [(bin_z0(rng, 20), 10), (bin_z0(rng, 21), 10), (bin_z0(rng, 60), 20)])

    # two equal single-bin peaks, apart and within one window of each other
    for low, high in [(5, 20), (3, 4), (3, 5), (15, 16), (0, 63), (31, 32), (47, 48), (62, 63),
                      (0, 2), (61, 63), (3, 12), (12, 51)]:
        s.event(rng, [(bin_z0(rng, low), 77), (bin_z0(rng, high), 77)])

    # a plateau of equal bins: the first full window wins
    s.event(rng, [(bin_z0(rng, k), 40) for k in range(20, 28)])
    s.event(rng, [(bin_z0(rng, k), 40) for k in range(0, 64, 1)])

    # window ties built from different bins: 2 + 1 against 3, and spread against single
    s.event(rng, [(bin_z0(rng, 10), 200), (bin_z0(rng, 11), 100), (bin_z0(rng, 30), 300)])
    s.event(rng, [(bin_z0(rng, 50), 300), (bin_z0(rng, 8), 100), (bin_z0(rng, 9), 100),
                  (bin_z0(rng, 10), 100)])
    s.event(rng, [(bin_z0(rng, 60), 2), (bin_z0(rng, 62), 1), (bin_z0(rng, 63), 1)])

    # a later window larger by one beats an earlier tie
    s.event(rng, [(bin_z0(rng, 5), 77), (bin_z0(rng, 20), 78), (bin_z0(rng, 40), 77)])

    # random ties in every group of the tree
    for _ in range(60):
        value = rng.randrange(1, 1024)
        bins = rng.sample(range(64), rng.randrange(2, 6))
        s.event(rng, [(bin_z0(rng, k), value) for k in bins])

    # random window ties with different bin contents: a lone peak against split triples
    for _ in range(60):
        value = 3 * rng.randrange(1, 300)
        centres = rng.sample(range(1, 63, 3), 3)
        charged = [(bin_z0(rng, centres[0]), value)]
        for centre in centres[1:]:
            parts = [value // 3] * 3 if rng.random() < 0.5 else [value // 3 - 1, value // 3 + 2,
                                                                 value // 3 - 1]
            charged += [(bin_z0(rng, centre + d), part) for d, part in zip((-1, 0, 1), parts)]
        rng.shuffle(charged)
        s.event(rng, charged)

    await tb.run(s)
    assert tb.seen == len(s.expected)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_back_to_back(dut):
    """Searches on consecutive edges, clears and searches with no idle edge, beats right before."""
    tb = await start(dut)
    rng = random.Random(23)
    s = tb.new_schedule()

    # a run of searches on consecutive edges, the first with a full event
    s.event(rng, random_charged(rng, 30), gap=0)
    for _ in range(12):
        s.search()

    # events of one candidate each, closed on the edge after the beat
    for _ in range(40):
        s.hist(rng.randrange(Z0_MIN, Z0_MAX + 1), rng.randrange(1, 2000))
        s.search()

    # a beat on the edge before each search, then the next event's beat on the edge after
    for _ in range(20):
        s.event(rng, random_charged(rng, rng.randrange(1, 8)), gap=0)
    for _ in range(20):
        s.hist(rng.randrange(Z0_MIN, Z0_MAX + 1), rng.randrange(1, 2000))
        s.search()
        s.hist(rng.randrange(Z0_MIN, Z0_MAX + 1), rng.randrange(1, 2000))
        s.clear()

    # an incomplete close right before a search leaves nothing for it
    s.event(rng, random_charged(rng, 20), close="clear")
    s.search()
    s.event(rng, random_charged(rng, 20), close=None)
    s.clear()
    s.clear()
    s.search()

    await tb.run(s)
    assert tb.seen == len(s.expected)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random(dut):
    """Random events: sizes, z0 and pt spreads, gaps, incomplete closes and consecutive closes."""
    tb = await start(dut)
    rng = random.Random(24)
    s = tb.new_schedule()
    for _ in range(400):
        close = rng.choices(["search", "clear", None], weights=[8, 1, 1])[0]
        gap = rng.choice([0, 0, 0.1, 0.5, 2])
        s.event(rng, random_charged(rng), gap=min(gap, 0.9), close=close)
        if rng.random() < 0.2:
            s.idle(rng.randrange(1, 12))
        if rng.random() < 0.1:
            for _ in range(rng.randrange(1, 4)):
                s.search()
    await tb.run(s)
    assert tb.seen == len(s.expected)
    dut._log.info("%d random searches checked", tb.seen)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset(dut):
    """Reset drops searches in flight and empties the histogram."""
    tb = await start(dut)
    rng = random.Random(25)

    for cut in (1, 3, 7, 8):
        s = tb.new_schedule()
        s.event(rng, random_charged(rng, 20), gap=0)
        search_edge = s.edge - 1
        s.event(rng, random_charged(rng, 10), gap=0, close=None)
        # results due after the reset are lost
        reset_edge = search_edge + cut
        s.expected = {edge: v for edge, v in s.expected.items() if edge <= reset_edge}
        await tb.run(s, end=reset_edge)
        await tb.reset()
        assert tb.result()["valid"] == 0

        # a search with no beats after release finds nothing, then a normal event
        s = tb.new_schedule(lead=1)
        s.search()
        s.event(rng, [(100, 50)], gap=0)
        assert s.expected[min(s.expected)] == NO_VERTEX
        await tb.run(s)
