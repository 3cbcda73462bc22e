import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

NUM_ALGOS = 32
NUM_RATES = 2 * NUM_ALGOS + 2
COUNT_MAX = (1 << 32) - 1
PERIOD_PS = 2000


def event_increments(rng):
    """Increments of one evaluated event: fired bits, passed bits among them, accept, and the
    evaluated count."""
    fired = rng.getrandbits(NUM_ALGOS)
    passed = fired & rng.getrandbits(NUM_ALGOS)
    accept = rng.getrandbits(1)
    return 1 << (NUM_RATES - 1) | accept << (2 * NUM_ALGOS) | passed << NUM_ALGOS | fired


class RatesBench:
    """Drives increments and LATCH on the falling edge, so that they are sampled at the next
    rising edge, and keeps the spec's running counts and copies beside the unit."""

    def __init__(self, dut):
        self.dut = dut
        self.running = [0] * NUM_RATES
        self.copies = [0] * NUM_RATES

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        dut.increments_i.value = 0
        dut.latch_i.value = 0
        dut.read_index_i.value = 0
        await Timer(PERIOD_PS // 4, "ps")
        Clock(dut.clk_i, PERIOD_PS, "ps").start(start_high=True)
        await ClockCycles(dut.clk_i, 3)
        await Timer(PERIOD_PS // 8, "ps")
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def load(self, value):
        """Places value in every running count between two edges, as if that many increments had
        been added."""
        for index in range(NUM_RATES):
            self.dut.running_q[index].value = value
            self.running[index] = value

    async def edge(self, increments, latch=False):
        self.dut.increments_i.value = increments
        self.dut.latch_i.value = int(latch)
        steps = [(increments >> index) & 1 for index in range(NUM_RATES)]
        if latch:
            self.copies = list(self.running)
            self.running = steps
        else:
            self.running = [min(count + step, COUNT_MAX)
                            for count, step in zip(self.running, steps)]
        await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        self.dut.increments_i.value = 0
        self.dut.latch_i.value = 0

    async def check_copies(self):
        problems = []
        for index in range(NUM_RATES + 2):
            self.dut.read_index_i.value = index
            await Timer(1, "ps")
            seen = int(self.dut.read_data_o.value)
            want = self.copies[index] if index < NUM_RATES else 0
            if seen != want:
                problems.append(f"copy {index}: 0x{seen:08x}, expected 0x{want:08x}")
        assert not problems, "; ".join(problems[:8])


@cocotb.test()
async def saturation(dut):
    """Every count loaded two below the top takes three increments and stays at 0xFFFFFFFF,
    counts without increments keep their value, and a LATCH at the edge of a fourth increment
    copies the saturated counts and restarts every count from that edge's own increment."""
    rng = random.Random(4101)
    bench = RatesBench(dut)
    await bench.start()
    bench.load(COUNT_MAX - 2)
    every = (1 << NUM_RATES) - 1
    for _ in range(3):
        await bench.edge(every)
    some = event_increments(rng)
    await bench.edge(some, latch=True)
    await bench.check_copies()
    assert all(value == COUNT_MAX for value in bench.copies)

    # The restarted counts hold the latch edge's own increments
    await bench.edge(0, latch=True)
    await bench.check_copies()
    assert bench.copies == [(some >> index) & 1 for index in range(NUM_RATES)]


@cocotb.test()
async def latch_around_increments(dut):
    """Random increments with LATCH at random edges, every copy against the rule: the copy takes
    the running count as it stood before the edge, and the count restarts from that edge's own
    increment."""
    rng = random.Random(4102)
    bench = RatesBench(dut)
    await bench.start()
    bench.load(COUNT_MAX - 40)
    for _ in range(60):
        latch = rng.random() < 0.2
        await bench.edge(event_increments(rng) if rng.random() < 0.7 else 0, latch)
        if latch:
            await bench.check_copies()
    await bench.edge(0, latch=True)
    await bench.check_copies()
