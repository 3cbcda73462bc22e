import random
import re
from pathlib import Path
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from apb_unit import cut_write, drop_bus
from packing import Layout

ROOT = Path(__file__).resolve().parents[3]
TIMEOUT_US = 4000

# Figures of the interface specification
ID_VALUE = 0x54414720
VERSION_VALUE = 0x00010000
LATENCY_VALUE = 0x004C1868
ID, VERSION, LATENCY, COUNTER_CLEAR = 0x000, 0x004, 0x008, 0x00C
CONTROL, STATUS, BIAS = 0x010, 0x014, 0x018
NUM_WP = 3
NUM_COUNTERS = 6
COUNTER_MAX = 0xFFFFFFFF
NUM_TREES = 64
NODES_PER_TREE = 15
LEAVES_PER_TREE = 16
BIAS_MASK = 0x3FFFF
WP_MASK = 0xFFFFF
THRESHOLD_MASK = 0x7FFF
FEATURE_SHIFT = 16
LEAF_MASK = 0xFFF
READ_ONLY = {ID: ID_VALUE, VERSION: VERSION_VALUE, LATENCY: LATENCY_VALUE}


def wp_addr(k):
    return 0x01C + 4 * k


def counter_addr(k):
    return 0x080 + 4 * k


def node_addr(tree, node):
    return 0x1000 + 64 * tree + 4 * node


def leaf_addr(tree, leaf):
    return 0x2000 + 64 * tree + 4 * leaf


def node_read_value(word):
    """A node word as it reads back: feature index in 19:16, threshold in 14:0."""
    return word & ((0xF << FEATURE_SHIFT) | THRESHOLD_MASK)


UNMAPPED = [0x028, 0x02C, 0x030, 0x040, 0x07C, 0x098, 0x09C, 0x0A0, 0x0C0, 0x0FC, 0x100, 0x400,
            0x800, 0xFFC, node_addr(0, 15), node_addr(1, 15), node_addr(31, 15), node_addr(63, 15),
            0x3000, 0x3004, 0x3040, 0x3FFC]

# Port layouts of the package types
FAULTS = Layout(("broken_jet", 1), ("crc", 1), ("length", 1), ("over_length", 1),
                ("missing_trailer", 1), ("stray", 1))
FAULT_COUNTERS = ("stray", "missing_trailer", "over_length", "length", "crc", "broken_jet")
TABLE_ADDR = Layout(("leaf", 1), ("tree", 6), ("entry", 4))
TABLE_WRITE = Layout(("valid", 1), ("leaf", 1), ("tree", 6), ("entry", 4), ("data", 19))
NODE = Layout(("feature", 4), ("threshold", 15))


def load_register_map():
    """Evaluates the #defines of the register header, function-like ones as lambdas."""
    text = (ROOT / "sw" / "include" / "rjec_tag_regs.h").read_text()
    space = {}
    define = re.compile(r"^#define\s+RJEC_TAG_(\w+)(?:\(([^)]*)\))?[ \t]+(.+?)\s*$", re.M)
    for name, params, body in define.findall(text):
        if name == "REGS_H":
            continue
        body = re.sub(r"/\*.*?\*/", "", body)
        body = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU]\b", r"\1", body)
        body = re.sub(r"\bRJEC_TAG_(\w+)", r"\1", body)
        space[name] = eval(f"lambda {params}: {body}" if params else body, space)
    return SimpleNamespace(**{k: v for k, v in space.items() if not k.startswith("__")})


class ForestTables:
    """Stand-in for the forest's tables: read data from table_read_addr_o, writes from
    table_write_o, applied at the edge that samples them. The tables start random."""

    def __init__(self, rng):
        self.entries = {}
        for tree in range(NUM_TREES):
            for node in range(16):
                self.entries[(0, tree, node)] = rng.getrandbits(19)
            for leaf in range(LEAVES_PER_TREE):
                self.entries[(1, tree, leaf)] = rng.getrandbits(12)
        self.initial = dict(self.entries)

    def read(self, leaf, tree, entry):
        return self.entries[(leaf, tree, entry)]

    def write(self, leaf, tree, entry, data):
        self.entries[(leaf, tree, entry)] = data & LEAF_MASK if leaf else data


class Bench:
    """Clock, edge count, fault pulses and run_busy_i by edge, the forest stand-in, a log of the
    outputs after every edge, and an APB master with timing checks."""

    def __init__(self, dut, seed=7):
        self.dut = dut
        self.edge = 0
        self.pulses = {}
        self.pulse_log = {}
        self.busy = 0
        self.busy_plan = {}
        self.busy_log = {}
        self.outputs = {}
        self.table_writes = []
        self.forest = ForestTables(random.Random(seed))
        self.table_addr_seen = None

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        self.drop_bus()
        dut.pprot_i.value = 0
        dut.faults_i.value = 0
        dut.run_busy_i.value = 0
        dut.table_read_data_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(self._count())
        cocotb.start_soon(self._drive())
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        await self.reset()

    async def _count(self):
        """Counts the edges and logs the outputs as they settle after each."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            self.edge += 1
            await ReadOnly()
            write = TABLE_WRITE.unpack(int(dut.table_write_o.value))
            self.outputs[self.edge] = SimpleNamespace(
                mode=int(dut.mode_o.value), config=int(dut.config_active_o.value),
                bias=int(dut.bias_o.value), wps=int(dut.working_points_o.value), write=write)
            if write["valid"]:
                self.table_writes.append((self.edge, write))

    async def _drive(self):
        """Sets the inputs for the next edge."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            in_reset = not int(dut.rst_ni.value)
            write = self.outputs[self.edge].write if self.edge in self.outputs else {"valid": 0}
            counters = self.pulses.pop(self.edge + 1, set())
            if counters and not in_reset:
                self.pulse_log[self.edge + 1] = counters
            dut.faults_i.value = FAULTS.pack(
                **{name: k in counters for k, name in enumerate(FAULT_COUNTERS)})

            self.busy = self.busy_plan.pop(self.edge + 1, self.busy)
            self.busy_log[self.edge + 1] = self.busy
            dut.run_busy_i.value = self.busy

            # The table flops change at the next edge, after that edge's read.
            addr = TABLE_ADDR.unpack(int(dut.table_read_addr_o.value))
            dut.table_read_data_i.value = self.forest.read(addr["leaf"], addr["tree"],
                                                           addr["entry"])
            if write["valid"]:
                self.forest.write(write["leaf"], write["tree"], write["entry"], write["data"])

    def plan(self, edge, counters):
        """Faults sampled at the given edge, as a set of counter indices."""
        assert edge >= self.edge + 2, f"edge {edge} planned too late at {self.edge}"
        self.pulses.setdefault(edge, set()).update(counters)

    def plan_busy(self, edge, value):
        """run_busy_i as sampled from the given edge on."""
        assert edge >= self.edge + 2, f"edge {edge} planned too late at {self.edge}"
        self.busy_plan[edge] = int(value)

    async def tick(self, count=1):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    async def until(self, edge):
        """Waits for the falling edge that follows the given rising edge."""
        while self.edge < edge:
            await FallingEdge(self.dut.clk_i)

    async def reset(self, cycles=3):
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        self.drop_bus()
        await self.tick(cycles)
        self.dut.rst_ni.value = 1
        self.pulses.clear()
        self.pulse_log.clear()

    def drop_bus(self):
        drop_bus(self.dut)

    def state(self):
        """Outputs after the latest edge."""
        return self.outputs[self.edge]

    def scoring(self):
        state = self.outputs[self.edge]
        return state.mode, state.config, state.bias, state.wps

    async def transfer(self, write, addr, data=0, strb=0xF, prot=None):
        """One APB transfer whose setup phase is the cycle that starts now, at a falling edge.

        Returns (rdata, slverr, effect), effect being the edge at which PENABLE is first
        sampled high. table_read_addr_o in the access cycle is kept in table_addr_seen."""
        dut = self.dut
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(write)
        dut.paddr_i.value = addr
        dut.pwdata_i.value = data
        dut.pstrb_i.value = strb
        dut.pprot_i.value = random.randrange(8) if prot is None else prot
        assert int(dut.pready_o.value) == 0, f"PREADY high in the setup phase at {addr:#06x}"
        await FallingEdge(dut.clk_i)
        effect = self.edge + 1
        dut.penable_i.value = 1
        self.table_addr_seen = TABLE_ADDR.unpack(int(dut.table_read_addr_o.value))
        assert int(dut.pready_o.value) == 0, f"PREADY high in the first access cycle at {addr:#06x}"
        await FallingEdge(dut.clk_i)
        assert int(dut.pready_o.value) == 1, f"PREADY low in the second access cycle at {addr:#06x}"
        rdata = int(dut.prdata_o.value)
        slverr = int(dut.pslverr_o.value)
        await FallingEdge(dut.clk_i)
        self.drop_bus()
        assert int(dut.pready_o.value) == 0, f"PREADY held after the transfer at {addr:#06x}"
        if write:
            assert rdata == 0, f"PRDATA {rdata:#x} on a write to {addr:#06x}"
        if slverr:
            assert rdata == 0, f"PRDATA {rdata:#x} with PSLVERR at {addr:#06x}"
        return rdata, slverr, effect

    async def transfer_at(self, effect, write, addr, data=0, strb=0xF):
        """A transfer that takes effect at the given edge."""
        await self.until(effect - 2)
        result = await self.transfer(write, addr, data, strb)
        assert result[2] == effect
        return result

    async def read(self, addr):
        rdata, slverr, _ = await self.transfer(False, addr)
        assert not slverr, f"PSLVERR on a read of {addr:#06x}"
        return rdata

    async def write(self, addr, data):
        _, slverr, effect = await self.transfer(True, addr, data)
        assert not slverr, f"PSLVERR on a write of {addr:#06x} with {data:#x}"
        return effect

    async def expect_error(self, write, addr, data=0, strb=0xF):
        before = self.scoring()
        writes = len(self.table_writes)
        _, slverr, _ = await self.transfer(write, addr, data, strb)
        kind = "write" if write else "read"
        assert slverr, f"no PSLVERR on a {kind} of {addr:#06x} with {data:#x}, strobes {strb:#x}"
        assert self.scoring() == before, f"refused {kind} of {addr:#06x} changed an output"
        assert len(self.table_writes) == writes, f"refused {kind} of {addr:#06x} wrote a table"

    def deposit_counters(self, values):
        word = 0
        for k, value in enumerate(values):
            word |= value << (32 * k)
        self.dut.u_counters.count_q.value = word


class CounterModel:
    """Counters replayed edge by edge from the pulses that were driven and the clears."""

    def __init__(self, bench, values=None):
        self.bench = bench
        self.values = list(values or [0] * NUM_COUNTERS)
        self.clears = {}
        self.counted_to = bench.edge

    def advance(self, edge):
        """Brings the model to the state just after the given edge."""
        for e in range(self.counted_to + 1, edge + 1):
            pulses = self.bench.pulse_log.get(e, set())
            clear = self.clears.pop(e, 0)
            for k in range(NUM_COUNTERS):
                hit = int(k in pulses)
                if (clear >> k) & 1:
                    self.values[k] = hit
                else:
                    self.values[k] = min(COUNTER_MAX, self.values[k] + hit)
        self.counted_to = max(self.counted_to, edge)


class ModeModel:
    """MODE and CONFIG_ACTIVE replayed edge by edge from run_busy_i and the CONTROL writes.

    At an edge a MODE = 1 write clears CONFIG_ACTIVE. Otherwise CONFIG_ACTIVE is set when MODE
    was 0 just before the edge and run_busy_i is sampled low."""

    def __init__(self, bench, mode=0, config=1):
        self.bench = bench
        self.mode = mode
        self.config = config
        self.control_writes = {}
        self.counted_to = bench.edge
        self.history = {bench.edge: (mode, config)}

    def advance(self, edge, check=True):
        for e in range(self.counted_to + 1, edge + 1):
            write = self.control_writes.pop(e, None)
            if write == 1:
                self.config = 0
            elif self.mode == 0 and not self.bench.busy_log[e]:
                self.config = 1
            if write is not None:
                self.mode = write
            self.history[e] = (self.mode, self.config)
            if check:
                state = self.bench.outputs[e]
                assert (state.mode, state.config) == (self.mode, self.config), \
                    f"after edge {e}: MODE {state.mode}, CONFIG_ACTIVE {state.config}, " \
                    f"expected {self.mode}, {self.config}"
        self.counted_to = max(self.counted_to, edge)

    def before(self, edge):
        """(MODE, CONFIG_ACTIVE) just before the given edge."""
        self.advance(edge - 1)
        return self.history[edge - 1]


async def start(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


def wp_field(word, k):
    return (word >> (20 * k)) & WP_MASK


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_values(dut):
    """Every register and output after reset, and the header against the specification."""
    tb = await start(dut)
    reg = load_register_map()
    await tb.tick()
    state = tb.state()
    assert (state.mode, state.config, state.bias, state.wps) == (0, 1, 0, 0), \
        f"outputs after reset {state}"
    assert not state.write["valid"], "table write after reset"

    expected = dict(READ_ONLY)
    expected.update({COUNTER_CLEAR: 0, CONTROL: 0, STATUS: 1, BIAS: 0})
    for k in range(NUM_WP):
        expected[wp_addr(k)] = 0
    for k in range(NUM_COUNTERS):
        expected[counter_addr(k)] = 0
    for addr, value in expected.items():
        got = await tb.read(addr)
        assert got == value, f"register {addr:#05x} reads {got:#x} after reset, expected {value:#x}"

    latency = await tb.read(LATENCY)
    assert (reg.LATENCY_OUTPUT(latency), reg.LATENCY_ENTRY(latency),
            reg.LATENCY_RELEASE(latency)) == (104, 24, 76)

    # register header
    names = {"ID": ID, "VERSION": VERSION, "LATENCY": LATENCY, "COUNTER_CLEAR": COUNTER_CLEAR,
             "CONTROL": CONTROL, "STATUS": STATUS, "BIAS": BIAS}
    for name, addr in names.items():
        assert getattr(reg, name) == addr, f"header address of {name}"
    assert [reg.WP(k) for k in range(NUM_WP)] == [wp_addr(k) for k in range(NUM_WP)]
    assert [reg.COUNTER(k) for k in range(NUM_COUNTERS)] == \
        [counter_addr(k) for k in range(NUM_COUNTERS)]
    for tree in range(NUM_TREES):
        assert [reg.NODE(tree, n) for n in range(NODES_PER_TREE)] == \
            [node_addr(tree, n) for n in range(NODES_PER_TREE)]
        assert [reg.LEAF(tree, j) for j in range(LEAVES_PER_TREE)] == \
            [leaf_addr(tree, j) for j in range(LEAVES_PER_TREE)]
    assert (reg.NUM_TREES, reg.NODES_PER_TREE, reg.LEAVES_PER_TREE, reg.NUM_WP) == \
        (NUM_TREES, NODES_PER_TREE, LEAVES_PER_TREE, NUM_WP)
    assert (reg.ID_VALUE, reg.VERSION_VALUE) == (ID_VALUE, VERSION_VALUE)
    assert (reg.CONTROL_MODE, reg.MODE_CONFIG, reg.MODE_RUN, reg.STATUS_CONFIG_ACTIVE) == \
        (1, 0, 1, 1)
    assert (reg.BIAS_MASK, reg.WP_MASK, reg.LEAF_VALUE_MASK) == (BIAS_MASK, WP_MASK, LEAF_MASK)
    assert (reg.NODE_THRESHOLD_MASK, reg.NODE_FEATURE_MASK, reg.NODE_FEATURE_SHIFT) == \
        (THRESHOLD_MASK, 0xF << FEATURE_SHIFT, FEATURE_SHIFT)
    for feature, threshold in ((0, 0), (15, -1), (7, -16384), (9, 16383), (3, 12)):
        assert reg.NODE_WORD(feature, threshold) == \
            (feature << FEATURE_SHIFT) | (threshold & THRESHOLD_MASK)
    assert (reg.CONTROL_RESET, reg.STATUS_RESET, reg.BIAS_RESET, reg.WP_RESET) == (0, 1, 0, 0)
    counter_names = ("STRAY", "MISSING_TRAILER", "OVER_LENGTH", "LENGTH", "CRC", "BROKEN_JET")
    assert [getattr(reg, f"COUNT_{n}") for n in counter_names] == list(range(NUM_COUNTERS))
    assert reg.NUM_COUNTERS == NUM_COUNTERS


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_scoring_registers(dut):
    """BIAS and the working points: value bits only, signed as written, outputs follow."""
    tb = await start(dut)
    rng = random.Random(51)
    registers = [(BIAS, BIAS_MASK, None)] + [(wp_addr(k), WP_MASK, k) for k in range(NUM_WP)]
    current = {addr: 0 for addr, _, _ in registers}

    def check_outputs():
        state = tb.state()
        assert state.bias == current[BIAS], f"bias_o {state.bias:#x}, expected {current[BIAS]:#x}"
        for k in range(NUM_WP):
            got = wp_field(state.wps, k)
            assert got == current[wp_addr(k)], f"working_points_o[{k}] {got:#x}"

    for addr, mask, _ in registers:
        sign = (mask + 1) >> 1
        for value in (0, mask, 0xFFFFFFFF, rng.getrandbits(32) | (1 << 31), 1, sign, sign - 1,
                      mask + 1, sign | 1, rng.getrandbits(32)):
            await tb.write(addr, value)
            current[addr] = value & mask
            got = await tb.read(addr)
            assert got == value & mask, f"{addr:#05x} reads {got:#x} after a write of {value:#x}"
            check_outputs()

    # a write to one register leaves the others alone
    for _ in range(3):
        for addr, mask, _ in registers:
            value = rng.getrandbits(32)
            await tb.write(addr, value)
            current[addr] = value & mask
            check_outputs()
        for addr, _, _ in registers:
            assert await tb.read(addr) == current[addr]

    # the most negative and positive values come out as signed fields
    await tb.write(BIAS, 0x20000)
    await tb.write(wp_addr(1), 0x7FFFF)
    state = tb.state()
    assert dut.bias_o.value.to_signed() == -131072
    assert wp_field(state.wps, 1) == 0x7FFFF

    # COUNTER_CLEAR is write-only and reads zero
    await tb.write(COUNTER_CLEAR, 0xFFFFFFFF)
    assert await tb.read(COUNTER_CLEAR) == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_modes(dut):
    """MODE and CONFIG_ACTIVE at every edge, with run_busy_i high and low around the writes."""
    tb = await start(dut)
    model = ModeModel(tb)

    async def control(value, effect=None):
        if effect is None:
            effect = await tb.write(CONTROL, value)
        else:
            _, slverr, _ = await tb.transfer_at(effect, True, CONTROL, value)
            assert not slverr
        model.control_writes[effect] = value & 1
        model.advance(tb.edge)
        return effect

    # busy has no effect in configuration mode once CONFIG_ACTIVE is set
    tb.plan_busy(tb.edge + 2, 1)
    await tb.tick(6)
    tb.plan_busy(tb.edge + 2, 0)
    await tb.tick(3)
    model.advance(tb.edge)
    assert await tb.read(STATUS) == 1 and await tb.read(CONTROL) == 0

    # MODE = 1 clears CONFIG_ACTIVE at its own edge
    effect = await control(1)
    assert model.history[effect - 1] == (0, 1) and model.history[effect] == (1, 0)
    assert await tb.read(STATUS) == 0 and await tb.read(CONTROL) == 1

    # run mode with busy low holds CONFIG_ACTIVE clear
    await tb.tick(20)
    model.advance(tb.edge)
    assert model.config == 0

    # MODE = 0 while busy: CONFIG_ACTIVE rises at the first edge that samples busy low
    tb.plan_busy(tb.edge + 2, 1)
    await tb.tick(2)
    effect = await control(0)
    assert model.history[effect] == (0, 0)
    await tb.tick(10)
    low = tb.edge + 4
    tb.plan_busy(low, 0)
    await tb.until(low + 2)
    model.advance(tb.edge)
    assert model.history[low - 1] == (0, 0) and model.history[low] == (0, 1), \
        "CONFIG_ACTIVE did not rise at the first edge with busy low"
    assert await tb.read(STATUS) == 1

    # MODE = 0 with busy low: CONFIG_ACTIVE rises at the next edge
    await control(1)
    effect = await control(0)
    await tb.tick(2)
    model.advance(tb.edge)
    assert model.history[effect] == (0, 0) and model.history[effect + 1] == (0, 1)

    # a one-cycle drop of busy is enough
    await control(1)
    tb.plan_busy(tb.edge + 2, 1)
    await tb.tick(2)
    await control(0)
    await tb.tick(5)
    low = tb.edge + 3
    tb.plan_busy(low, 0)
    tb.plan_busy(low + 1, 1)
    await tb.until(low + 3)
    model.advance(tb.edge)
    assert model.history[low] == (0, 1) and model.history[low + 2] == (0, 1)

    # CONFIG_ACTIVE, once set, stays set while busy is high in configuration mode
    await tb.tick(10)
    model.advance(tb.edge)
    assert model.config == 1
    tb.plan_busy(tb.edge + 2, 0)
    await tb.tick(2)

    # MODE = 1 at the edge where busy drops: the write wins
    await control(1)
    tb.plan_busy(tb.edge + 2, 1)
    await tb.tick(2)
    await control(0)
    await tb.tick(4)
    effect = tb.edge + 6
    tb.plan_busy(effect, 0)
    await control(1, effect)
    await tb.tick(10)
    model.advance(tb.edge)
    assert model.history[effect] == (1, 0) and model.config == 0

    # MODE = 1 in run mode and MODE = 0 in configuration mode change nothing
    await control(1)
    await control(0)
    await tb.tick(2)
    await control(0)
    tb.plan_busy(tb.edge + 2, 1)
    await tb.tick(2)
    await control(0)
    await tb.tick(4)
    model.advance(tb.edge)
    assert model.history[tb.edge] == (0, 1)
    tb.plan_busy(tb.edge + 2, 0)
    await tb.tick(2)

    # CONTROL keeps bit 0 only
    for value, mode in ((0xFFFFFFFE, 0), (0x80000001, 1), (0xFFFFFFFF, 1), (0x00000002, 0),
                        (0x7FFFFFFF, 1), (0xFFFFFFFE, 0)):
        await control(value)
        assert await tb.read(CONTROL) == mode, f"CONTROL after a write of {value:#x}"
    await tb.tick(3)
    model.advance(tb.edge)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_config_access(dut):
    """Tables, BIAS and working points refused while CONFIG_ACTIVE is clear, as it stood
    before the access edge; the other registers always served."""
    tb = await start(dut)
    model = ModeModel(tb)
    guarded = [BIAS, wp_addr(0), wp_addr(1), wp_addr(2), node_addr(0, 0), node_addr(17, 14),
               node_addr(63, 7), leaf_addr(0, 0), leaf_addr(40, 15), leaf_addr(63, 3)]

    # values to find again after run mode
    await tb.write(BIAS, 0x12345)
    await tb.write(wp_addr(2), 0xABCDE)
    await tb.write(node_addr(17, 14), 0x000B1234)
    await tb.write(leaf_addr(40, 15), 0x00000876)
    effect = await tb.write(CONTROL, 1)
    model.control_writes[effect] = 1

    for addr in guarded:
        await tb.expect_error(False, addr)
        await tb.expect_error(True, addr, 0xFFFFFFFF)
        await tb.expect_error(True, addr, 0)
    tb.plan(tb.edge + 2, {5})
    await tb.tick(3)
    served = {ID: ID_VALUE, CONTROL: 1, STATUS: 0, COUNTER_CLEAR: 0, counter_addr(5): 1}
    for addr, value in served.items():
        assert await tb.read(addr) == value, f"{addr:#05x} in run mode"
    await tb.write(COUNTER_CLEAR, 1 << 5)
    assert await tb.read(counter_addr(5)) == 0

    # busy holds CONFIG_ACTIVE clear in configuration mode too
    tb.plan_busy(tb.edge + 2, 1)
    await tb.tick(2)
    effect = await tb.write(CONTROL, 0)
    model.control_writes[effect] = 0
    for addr in guarded:
        await tb.expect_error(False, addr)
        await tb.expect_error(True, addr, 0)

    # an access at the edge where CONFIG_ACTIVE rises is still refused
    for offset in (-1, 0, 1, 3):
        rise = tb.edge + 8
        tb.plan_busy(rise, 0)
        _, slverr, _ = await tb.transfer_at(rise + offset, True, BIAS, 0x100 + offset)
        assert slverr == (offset <= 0), f"write of BIAS {offset} edges after the rise: {slverr}"
        model.advance(tb.edge)
        assert model.history[rise - 1][1] == 0 and model.history[rise][1] == 1
        expected = 0x100 + offset if offset > 0 else 0x12345
        assert await tb.read(BIAS) == expected
        tb.plan_busy(tb.edge + 2, 1)
        await tb.tick(2)
        effect = await tb.write(CONTROL, 1)
        model.control_writes[effect] = 1
        effect = await tb.write(CONTROL, 0)
        model.control_writes[effect] = 0
    tb.plan_busy(tb.edge + 2, 0)
    await tb.tick(3)
    model.advance(tb.edge)
    assert model.config == 1

    # the values written before run mode are still there
    await tb.write(BIAS, 0x12345)
    assert await tb.read(BIAS) == 0x12345
    assert await tb.read(wp_addr(2)) == 0xABCDE
    assert await tb.read(node_addr(17, 14)) == 0x000B1234 & 0xF7FFF
    assert await tb.read(leaf_addr(40, 15)) == 0x876


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_tables(dut):
    """Every node and leaf written through table_write_o, read back through the forest's
    read data, and table_read_addr_o in each access cycle."""
    tb = await start(dut)
    rng = random.Random(52)

    def check_read_addr(leaf, tree, entry):
        seen = tb.table_addr_seen
        assert (seen["leaf"], seen["tree"], seen["entry"]) == (leaf, tree, entry), \
            f"table_read_addr_o {seen} in the access cycle of {(leaf, tree, entry)}"

    # reads of the tables as they came out of reset
    for _ in range(40):
        tree, node = rng.randrange(NUM_TREES), rng.randrange(NODES_PER_TREE)
        data = NODE.unpack(tb.forest.initial[(0, tree, node)])
        expected = (data["feature"] << FEATURE_SHIFT) | data["threshold"]
        assert await tb.read(node_addr(tree, node)) == expected, f"node {tree}.{node}"
        check_read_addr(0, tree, node)
        tree, leaf = rng.randrange(NUM_TREES), rng.randrange(LEAVES_PER_TREE)
        assert await tb.read(leaf_addr(tree, leaf)) == tb.forest.initial[(1, tree, leaf)]
        check_read_addr(1, tree, leaf)

    # every entry once, in a random order, each write checked on the table bus
    entries = [(0, tree, node) for tree in range(NUM_TREES) for node in range(NODES_PER_TREE)]
    entries += [(1, tree, leaf) for tree in range(NUM_TREES) for leaf in range(LEAVES_PER_TREE)]
    rng.shuffle(entries)
    written = {}
    for leaf, tree, entry in entries:
        word = rng.getrandbits(32)
        if rng.random() < 0.1:
            word |= 0xFFF08000
        addr = leaf_addr(tree, entry) if leaf else node_addr(tree, entry)
        before = len(tb.table_writes)
        effect = await tb.write(addr, word)
        assert len(tb.table_writes) == before + 1, f"{len(tb.table_writes) - before} table " \
            f"writes for one transfer to {addr:#06x}"
        edge, bus = tb.table_writes[-1]
        assert edge == effect, f"table write on the bus after edge {edge}, access edge {effect}"
        assert (bus["leaf"], bus["tree"], bus["entry"]) == (leaf, tree, entry), \
            f"table write address {bus} for {addr:#06x}"
        if leaf:
            assert bus["data"] & LEAF_MASK == word & LEAF_MASK, \
                f"leaf data {bus['data']:#x} for {word:#x}"
        else:
            node = NODE.unpack(bus["data"])
            assert (node["feature"], node["threshold"]) == \
                ((word >> FEATURE_SHIFT) & 0xF, word & THRESHOLD_MASK), \
                f"node data {node} for {word:#x}"
        written[(leaf, tree, entry)] = word
        if rng.random() < 0.2:
            expected = word & LEAF_MASK if leaf else node_read_value(word)
            assert await tb.read(addr) == expected, f"{addr:#06x} right after its write"
            check_read_addr(leaf, tree, entry)

    # read back in address order
    for tree in range(NUM_TREES):
        for node in range(NODES_PER_TREE):
            got = await tb.read(node_addr(tree, node))
            expected = node_read_value(written[(0, tree, node)])
            assert got == expected, f"node {tree}.{node} reads {got:#x}, expected {expected:#x}"
            check_read_addr(0, tree, node)
        for leaf in range(LEAVES_PER_TREE):
            got = await tb.read(leaf_addr(tree, leaf))
            expected = written[(1, tree, leaf)] & LEAF_MASK
            assert got == expected, f"leaf {tree}.{leaf} reads {got:#x}, expected {expected:#x}"
            check_read_addr(1, tree, leaf)

    # reads and refused accesses write nothing
    count = len(tb.table_writes)
    await tb.read(node_addr(5, 5))
    await tb.expect_error(True, node_addr(5, 15), 1)
    await tb.expect_error(True, leaf_addr(5, 5), 1, 0x7)
    await tb.tick(3)
    assert len(tb.table_writes) == count


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_slave_errors(dut):
    """Unmapped and misaligned addresses, read-only writes, partial strobes, with no effect."""
    tb = await start(dut)

    for addr in UNMAPPED:
        await tb.expect_error(False, addr)
        await tb.expect_error(True, addr, 0xFFFFFFFF)

    targets = [ID, LATENCY, COUNTER_CLEAR, CONTROL, STATUS, BIAS, wp_addr(2), counter_addr(0),
               counter_addr(5), node_addr(3, 14), node_addr(63, 0), leaf_addr(63, 15),
               leaf_addr(0, 0)]
    for addr in targets:
        for offset in (1, 2, 3):
            await tb.expect_error(False, addr + offset)
            await tb.expect_error(True, addr + offset, 1)
    assert await tb.read(CONTROL) == 0 and await tb.read(BIAS) == 0

    # read-only registers keep their value
    tb.plan(tb.edge + 2, {0, 3, 5})
    await tb.tick(3)
    read_only = dict(READ_ONLY)
    read_only[STATUS] = 1
    read_only.update({counter_addr(k): int(k in (0, 3, 5)) for k in range(NUM_COUNTERS)})
    for addr, value in read_only.items():
        await tb.expect_error(True, addr, 0)
        await tb.expect_error(True, addr, 0xFFFFFFFF)
        assert await tb.read(addr) == value, f"read-only {addr:#05x} changed"

    # partial strobes on every kind of writable register, including a clear
    writable = [COUNTER_CLEAR, CONTROL, BIAS, wp_addr(0), wp_addr(2), node_addr(9, 3),
                leaf_addr(9, 3)]
    for strb in (0x0, 0x1, 0x3, 0x7, 0xE, 0x8, 0xB):
        for addr in writable:
            await tb.expect_error(True, addr, 0xFFFFFFFF, strb)
    assert await tb.read(counter_addr(3)) == 1
    assert await tb.read(CONTROL) == 0 and await tb.read(STATUS) == 1
    assert await tb.read(wp_addr(0)) == 0

    # strobes are ignored on reads
    await tb.write(leaf_addr(9, 3), 0x5A5)
    for strb in (0x0, 0x5, 0xF):
        rdata, slverr, _ = await tb.transfer(False, ID, strb=strb)
        assert not slverr and rdata == ID_VALUE
        rdata, slverr, _ = await tb.transfer(False, leaf_addr(9, 3), strb=strb)
        assert not slverr and rdata == 0x5A5


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_apb_timing(dut):
    """One wait state, writes at the first access edge, reads of the state just before it."""
    tb = await start(dut)
    clk = dut.clk_i

    for _ in range(3):
        await FallingEdge(clk)
        assert int(dut.pready_o.value) == 0, "PREADY high outside a transfer"

    # a write takes effect at its first access edge
    for addr, value in ((BIAS, 0x1234), (CONTROL, 1), (CONTROL, 0)):
        effect = await tb.write(addr, value)
        before, after = tb.outputs[effect - 1], tb.outputs[effect]
        if addr == BIAS:
            assert (before.bias, after.bias) == (0, 0x1234), "BIAS not written at its edge"
        else:
            assert (before.mode, after.mode) == (1 - value, value), "MODE not written at its edge"
    await tb.tick(2)

    # back-to-back transfers with PSEL held high
    results = []
    for write, addr, value in ((False, ID, 0), (True, wp_addr(1), 0x8001), (False, wp_addr(1), 0),
                               (True, node_addr(2, 2), 0x50007), (False, node_addr(2, 2), 0),
                               (True, leaf_addr(2, 2), 0xABC), (False, leaf_addr(2, 2), 0),
                               (False, 0x030, 0), (False, LATENCY, 0), (False, STATUS, 0)):
        results.append(await tb.transfer(write, addr, value))
    assert [r[:2] for r in results] == [(ID_VALUE, 0), (0, 0), (0x8001, 0), (0, 0), (0x50007, 0),
                                        (0, 0), (0xABC, 0), (0, 1), (LATENCY_VALUE, 0), (1, 0)]
    effects = [r[2] for r in results]
    assert effects == list(range(effects[0], effects[0] + 3 * len(effects), 3)), \
        f"not back to back {effects}"

    # a read sees the faults added before its first access edge
    await tb.write(COUNTER_CLEAR, 0x3F)
    for offset in (-2, -1, 0, 1):
        effect = tb.edge + 8
        tb.plan(effect + offset, {2})
        rdata, _, _ = await tb.transfer_at(effect, False, counter_addr(2))
        seen = 1 if offset < 0 else 0
        assert rdata == seen, f"read at edge {effect} with a fault at {offset}: {rdata}"
        await tb.tick(3)
        assert await tb.read(counter_addr(2)) == 1
        await tb.write(COUNTER_CLEAR, 1 << 2)

    # a read of STATUS sees CONFIG_ACTIVE as it stood before its access edge
    await tb.write(CONTROL, 1)
    tb.plan_busy(tb.edge + 2, 1)
    await tb.tick(2)
    await tb.write(CONTROL, 0)
    for offset in (-1, 0, 1):
        rise = tb.edge + 8
        tb.plan_busy(rise, 0)
        rdata, _, _ = await tb.transfer_at(rise + offset, False, STATUS)
        assert rdata == int(offset > 0), f"STATUS read {offset} edges after the rise: {rdata}"
        tb.plan_busy(tb.edge + 2, 1)
        await tb.tick(2)
        await tb.write(CONTROL, 1)
        await tb.write(CONTROL, 0)
    tb.plan_busy(tb.edge + 2, 0)
    await tb.tick(3)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_counters(dut):
    """Each fault into its own counter at the sampling edge, trains, clears, saturation."""
    tb = await start(dut)

    for k in range(NUM_COUNTERS):
        pulse = tb.edge + 6
        tb.plan(pulse, {k})
        before, _, _ = await tb.transfer_at(pulse, False, counter_addr(k))
        after, _, _ = await tb.transfer_at(pulse + 3, False, counter_addr(k))
        assert (before, after) == (0, 1), f"counter {k} reads {before}, {after}"
        for other in range(NUM_COUNTERS):
            expected = 1 if other <= k else 0
            assert await tb.read(counter_addr(other)) == expected, \
                f"counter {other} after a fault of counter {k}"

    # random fault trains, every class at once on some edges
    rng = random.Random(53)
    model = CounterModel(tb, [1] * NUM_COUNTERS)
    first = tb.edge + 2
    for edge in range(first, first + 300):
        tb.plan(edge, {k for k in range(NUM_COUNTERS) if rng.random() < 0.4})
    await tb.until(first + 301)
    model.advance(tb.edge)
    for k in range(NUM_COUNTERS):
        got = await tb.read(counter_addr(k))
        assert got == model.values[k], f"counter {k} reads {got} after a fault train"

    # a clear meeting a fault leaves the fault, other cleared counters go to 0
    clear_edge = tb.edge + 6
    tb.plan(clear_edge - 1, set(range(NUM_COUNTERS)))
    tb.plan(clear_edge, {1, 4, 5})
    tb.plan(clear_edge + 1, {0})
    model.advance(tb.edge)
    model.clears[clear_edge] = 0b110011
    await tb.transfer_at(clear_edge, True, COUNTER_CLEAR, 0xFFFFFFF3)
    model.advance(tb.edge)
    assert [model.values[k] for k in (0, 1, 4, 5)] == [1, 1, 1, 1]
    for k in range(NUM_COUNTERS):
        assert await tb.read(counter_addr(k)) == model.values[k], f"counter {k} after a clear"

    # saturation
    await tb.write(COUNTER_CLEAR, 0x3F)
    start_values = [COUNTER_MAX - 1, COUNTER_MAX, COUNTER_MAX - 2, COUNTER_MAX, 5, COUNTER_MAX - 1]
    tb.deposit_counters(start_values)
    await tb.tick()
    for k in range(NUM_COUNTERS):
        assert await tb.read(counter_addr(k)) == start_values[k]
    for step in ({0, 1, 2, 3, 4, 5}, {0, 1, 2, 3, 5}, {0, 2, 5}):
        tb.plan(tb.edge + 2, step)
        await tb.tick(3)
    final = [COUNTER_MAX, COUNTER_MAX, COUNTER_MAX, COUNTER_MAX, 6, COUNTER_MAX]
    for k in range(NUM_COUNTERS):
        assert await tb.read(counter_addr(k)) == final[k], f"counter {k} did not saturate"

    # a clear of a saturated counter meeting a fault
    clear_edge = tb.edge + 6
    tb.plan(clear_edge, {0, 4})
    await tb.transfer_at(clear_edge, True, COUNTER_CLEAR, 0x33)
    expected = [1, 0, COUNTER_MAX, COUNTER_MAX, 1, 0]
    for k in range(NUM_COUNTERS):
        assert await tb.read(counter_addr(k)) == expected[k], \
            f"counter {k} after a saturated clear"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset(dut):
    """PREADY low in reset, no answer to a cut transfer, reset back to configuration mode,
    setup right after release, lost faults."""
    tb = await start(dut)
    clk = dut.clk_i

    for cycle in (0, 1, 2):
        await tb.write(BIAS, 99)
        await cut_write(dut, BIAS, 7, cycle)
        assert tb.state().bias == 0
        assert await tb.read(BIAS) == 0
        await cut_write(dut, CONTROL, 1, cycle)
        assert (tb.state().mode, tb.state().config) == (0, 1)
        assert await tb.read(CONTROL) == 0 and await tb.read(STATUS) == 1

    # reset clears the registers and counters and returns to configuration mode, busy or not
    await tb.write(wp_addr(1), 0xFFFFF)
    await tb.write(CONTROL, 1)
    tb.plan_busy(tb.edge + 2, 1)
    tb.plan(tb.edge + 2, set(range(NUM_COUNTERS)))
    await tb.tick(3)
    await tb.reset()
    await tb.tick(4)
    state = tb.state()
    assert (state.mode, state.config, state.wps) == (0, 1, 0), f"after reset {state}"
    assert await tb.read(STATUS) == 1 and await tb.read(CONTROL) == 0
    for k in range(NUM_COUNTERS):
        assert await tb.read(counter_addr(k)) == 0
    tb.plan_busy(tb.edge + 2, 0)
    await tb.tick(2)

    # a fault due at the edge where reset is asserted is lost
    pulse = tb.edge + 3
    tb.plan(pulse, {1, 5})
    await tb.until(pulse - 1)
    dut.rst_ni.value = 0
    await tb.tick(2)
    dut.rst_ni.value = 1
    for k in (1, 5):
        assert await tb.read(counter_addr(k)) == 0

    # a setup phase in the first cycle after release is handled normally
    for write in (True, False):
        await tb.write(BIAS, 5)
        await FallingEdge(clk)
        dut.rst_ni.value = 0
        await tb.tick(3)
        dut.rst_ni.value = 1
        release = tb.edge
        tb.plan(release + 2, {3})
        if write:
            _, slverr, effect = await tb.transfer(True, BIAS, 0x3FF)
            assert not slverr
            assert await tb.read(BIAS) == 0x3FF
        else:
            rdata, slverr, effect = await tb.transfer(False, BIAS)
            assert not slverr and rdata == 0
        assert effect == release + 2
        assert await tb.read(counter_addr(3)) == 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_traffic(dut):
    """Random transfers, mode changes, busy, faults and table traffic against a register model."""
    tb = await start(dut)
    rng = random.Random(54)
    counters = CounterModel(tb)
    modes = ModeModel(tb)
    scoring = {BIAS: 0, **{wp_addr(k): 0 for k in range(NUM_WP)}}
    masks = {BIAS: BIAS_MASK, **{wp_addr(k): WP_MASK for k in range(NUM_WP)}}
    tables = {}
    for (leaf, tree, entry), data in tb.forest.initial.items():
        if leaf:
            tables[leaf_addr(tree, entry)] = data
        elif entry < NODES_PER_TREE:
            fields = NODE.unpack(data)
            tables[node_addr(tree, entry)] = (fields["feature"] << FEATURE_SHIFT) \
                | fields["threshold"]
    fixed = {**READ_ONLY, COUNTER_CLEAR: 0}
    planned = tb.edge + 1
    table_writes = len(tb.table_writes)

    for _ in range(700):
        while planned < tb.edge + 8:
            planned += 1
            if planned >= tb.edge + 2:
                if rng.random() < 0.4:
                    tb.plan(planned, {k for k in range(NUM_COUNTERS) if rng.random() < 0.3})
                if rng.random() < 0.08:
                    tb.plan_busy(planned, 1 - tb.busy_plan.get(planned - 1, tb.busy))

        write = rng.random() < 0.5
        strb = 0xF if rng.random() < 0.9 else rng.randrange(15)
        data = rng.getrandbits(32)
        choice = rng.random()
        if choice < 0.12:
            addr = CONTROL
            data = (data & ~1) | int(rng.random() < 0.5)
        elif choice < 0.2:
            addr = STATUS
        elif choice < 0.3:
            addr = rng.choice(list(fixed))
            if addr == COUNTER_CLEAR and rng.random() < 0.7:
                data = 1 << rng.randrange(NUM_COUNTERS)
        elif choice < 0.45:
            addr = rng.choice(list(scoring))
        elif choice < 0.65:
            addr = counter_addr(rng.randrange(NUM_COUNTERS))
        elif choice < 0.9:
            addr = rng.choice(list(tables))
        else:
            addr = rng.choice(UNMAPPED)
        misaligned = rng.random() < 0.04
        bus_addr = addr + rng.randrange(1, 4) if misaligned else addr

        rdata, slverr, effect = await tb.transfer(write, bus_addr, data, strb)
        counters.advance(effect - 1)
        mode, config = modes.before(effect)

        read_only = addr in READ_ONLY or addr == STATUS or 0x080 <= addr < 0x098
        guarded = addr in scoring or addr in tables
        error = (addr in UNMAPPED or misaligned or (write and (strb != 0xF or read_only))
                 or (guarded and not config))
        assert slverr == error, \
            f"{'write' if write else 'read'} {bus_addr:#06x} with CONFIG_ACTIVE {config}: " \
            f"PSLVERR {slverr}"
        if not error and not write:
            if addr in fixed:
                expected = fixed[addr]
            elif addr == CONTROL:
                expected = mode
            elif addr == STATUS:
                expected = config
            elif addr in scoring:
                expected = scoring[addr]
            elif addr in tables:
                expected = tables[addr]
            else:
                expected = counters.values[(addr - 0x080) // 4]
            assert rdata == expected, f"read {addr:#06x}: {rdata:#x}, expected {expected:#x}"
        if not error and write:
            if addr == CONTROL:
                modes.control_writes[effect] = data & 1
            elif addr == COUNTER_CLEAR:
                counters.clears[effect] = data & ((1 << NUM_COUNTERS) - 1)
            elif addr in scoring:
                scoring[addr] = data & masks[addr]
            elif addr in tables:
                tables[addr] = data & LEAF_MASK if addr >= 0x2000 else node_read_value(data)
                table_writes += 1
        assert len(tb.table_writes) == table_writes, f"table writes after {bus_addr:#06x}"

        modes.advance(tb.edge)
        state = tb.state()
        assert state.bias == scoring[BIAS]
        for k in range(NUM_WP):
            assert wp_field(state.wps, k) == scoring[wp_addr(k)]
