import random
import re
from pathlib import Path
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from apb_unit import cut_write, drop_bus
from packing import Layout

ROOT = Path(__file__).resolve().parents[3]
TIMEOUT_US = 2000

# Figures of the interface specification
ID_VALUE = 0x434F4E45
VERSION_VALUE = 0x00010000
LATENCY_VALUE = 0x00429696
NUM_COUNTERS = 6
COUNTER_MAX = 0xFFFFFFFF
# register: (reset value, value mask, config_o field)
SEARCH_REGISTERS = {
    "JET_RADIUS2": (10486, 0xFFFF, "jet_radius2"),
    "JET_SEED_PT": (8, 0xFFFF, "jet_seed_pt"),
    "JET_LIMIT": (16, 0x1F, "jet_limit"),
    "JET_AREA": (32, 0xFF, "jet_area"),
    "TAU_SEED_PT": (8, 0xFFFF, "tau_seed_pt"),
    "TAU_SIGNAL_RADIUS2": (656, 0xFFFF, "tau_signal_radius2"),
    "TAU_ISOLATION_RADIUS2": (10486, 0xFFFF, "tau_isolation_radius2"),
    "TAU_LIMIT": (8, 0xF, "tau_limit"),
}
LIMIT_RANGES = {"JET_LIMIT": (1, 16), "TAU_LIMIT": (1, 8)}
READ_ONLY = ("ID", "VERSION", "LATENCY")

CONFIG = Layout(("jet_radius2", 16), ("jet_seed_pt", 16), ("jet_limit", 5), ("jet_area", 8),
                ("tau_seed_pt", 16), ("tau_signal_radius2", 16), ("tau_isolation_radius2", 16),
                ("tau_limit", 4))
FAULTS = Layout(("stray", 1), ("missing_trailer", 1), ("over_length", 1), ("length", 1),
                ("crc", 1))
FAULT_COUNTERS = ("stray", "missing_trailer", "over_length", "length", "crc")
OVERRUN = 5


def load_register_map():
    """Evaluates the #defines of the register header, function-like ones as lambdas."""
    text = (ROOT / "sw" / "include" / "rjec_cone_regs.h").read_text()
    space = {}
    define = re.compile(r"^#define\s+RJEC_CONE_(\w+)(?:\(([^)]*)\))?[ \t]+(.+?)\s*$", re.M)
    for name, params, body in define.findall(text):
        body = re.sub(r"/\*.*?\*/", "", body)
        body = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU]\b", r"\1", body)
        body = re.sub(r"\bRJEC_CONE_(\w+)", r"\1", body)
        space[name] = eval(f"lambda {params}: {body}" if params else body, space)
    return SimpleNamespace(**{k: v for k, v in space.items() if not k.startswith("__")})


REG = load_register_map()
UNMAPPED = [0x030, 0x034, 0x038, 0x03C, 0x058, 0x05C, 0x060, 0x07C, 0x080, 0x0C0, 0x100,
            0x40C, 0x800, 0x840, 0xFFC]


def pulse_value(counters):
    """faults_i and overrun_i for a dict of counter index to increment."""
    faults = {name: counters.get(k, 0) for k, name in enumerate(FAULT_COUNTERS)}
    return FAULTS.pack(**faults), counters.get(OVERRUN, 0)


class Bench:
    """Clock, edge count, the counter inputs by edge, and an APB master with timing checks."""

    def __init__(self, dut):
        self.dut = dut
        self.edge = 0
        self.pulses = {}
        self.pulse_log = {}

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        self.drop_bus()
        dut.pprot_i.value = 0
        dut.faults_i.value = 0
        dut.overrun_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(self._count())
        cocotb.start_soon(self._drive())
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        await self.reset()

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.edge += 1

    async def _drive(self):
        """Sets faults_i and overrun_i for the cycle that ends at the next edge."""
        while True:
            await FallingEdge(self.dut.clk_i)
            counters = self.pulses.pop(self.edge + 1, {})
            if counters and int(self.dut.rst_ni.value):
                self.pulse_log[self.edge + 1] = counters
            faults, overrun = pulse_value(counters)
            self.dut.faults_i.value = faults
            self.dut.overrun_i.value = overrun

    def plan(self, edge, counters):
        """Increments sampled at the given edge: a dict of counter index to 1 (2 for overruns)."""
        assert edge >= self.edge + 2, f"edge {edge} planned too late at {self.edge}"
        slot = self.pulses.setdefault(edge, {})
        for k, value in counters.items():
            slot[k] = slot.get(k, 0) + value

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

    def config(self):
        return CONFIG.unpack(int(self.dut.config_o.value))

    async def transfer(self, write, addr, data=0, strb=0xF, prot=None):
        """One APB transfer whose setup phase is the cycle that starts now, at a falling edge.

        Returns (rdata, slverr, effect), effect being the edge at which PENABLE is first
        sampled high. The bus is dropped one cycle after the transfer ends, so that another
        transfer started at that time runs back to back."""
        dut = self.dut
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(write)
        dut.paddr_i.value = addr
        dut.pwdata_i.value = data
        dut.pstrb_i.value = strb
        dut.pprot_i.value = random.randrange(8) if prot is None else prot
        assert int(dut.pready_o.value) == 0, f"PREADY high in the setup phase at {addr:#05x}"
        await FallingEdge(dut.clk_i)
        effect = self.edge + 1
        dut.penable_i.value = 1
        assert int(dut.pready_o.value) == 0, f"PREADY high in the first access cycle at {addr:#05x}"
        await FallingEdge(dut.clk_i)
        assert int(dut.pready_o.value) == 1, f"PREADY low in the second access cycle at {addr:#05x}"
        rdata = int(dut.prdata_o.value)
        slverr = int(dut.pslverr_o.value)
        await FallingEdge(dut.clk_i)
        self.drop_bus()
        assert int(dut.pready_o.value) == 0, f"PREADY held after the transfer at {addr:#05x}"
        if write:
            assert rdata == 0, f"PRDATA {rdata:#x} on a write to {addr:#05x}"
        if slverr:
            assert rdata == 0, f"PRDATA {rdata:#x} with PSLVERR at {addr:#05x}"
        return rdata, slverr, effect

    async def transfer_at(self, effect, write, addr, data=0, strb=0xF):
        """A transfer that takes effect at the given edge."""
        await self.until(effect - 2)
        result = await self.transfer(write, addr, data, strb)
        assert result[2] == effect
        return result

    async def read(self, addr):
        rdata, slverr, _ = await self.transfer(False, addr)
        assert not slverr, f"PSLVERR on a read of {addr:#05x}"
        return rdata

    async def write(self, addr, data):
        _, slverr, effect = await self.transfer(True, addr, data)
        assert not slverr, f"PSLVERR on a write of {addr:#05x} with {data:#x}"
        return effect

    async def expect_error(self, write, addr, data=0, strb=0xF):
        before = self.config()
        _, slverr, _ = await self.transfer(write, addr, data, strb)
        kind = "write" if write else "read"
        assert slverr, f"no PSLVERR on a {kind} of {addr:#05x} with {data:#x}, strobes {strb:#x}"
        assert self.config() == before, f"refused {kind} of {addr:#05x} changed config_o"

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
            pulses = self.bench.pulse_log.get(e, {})
            clear = self.clears.pop(e, 0)
            for k in range(NUM_COUNTERS):
                hit = pulses.get(k, 0)
                if (clear >> k) & 1:
                    self.values[k] = hit
                else:
                    self.values[k] = min(COUNTER_MAX, self.values[k] + hit)
        self.counted_to = max(self.counted_to, edge)


async def start(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_values(dut):
    """Every register and config_o after reset, and the header against the specification."""
    tb = await start(dut)
    expected = {REG.ID: ID_VALUE, REG.VERSION: VERSION_VALUE, REG.LATENCY: LATENCY_VALUE,
                REG.COUNTER_CLEAR: 0}
    for name, (value, _, _) in SEARCH_REGISTERS.items():
        expected[getattr(REG, name)] = value
    for k in range(NUM_COUNTERS):
        expected[REG.COUNTER(k)] = 0
    for addr, value in expected.items():
        got = await tb.read(addr)
        assert got == value, f"register {addr:#05x} reads {got:#x} after reset, expected {value:#x}"

    latency = await tb.read(REG.LATENCY)
    assert (REG.LATENCY_JET(latency), REG.LATENCY_TAU(latency), REG.LATENCY_SEARCH(latency)) \
        == (150, 150, 66)

    config = tb.config()
    for name, (value, mask, field) in SEARCH_REGISTERS.items():
        assert config[field] == value, f"config_o.{field} is {config[field]} after reset"
        assert getattr(REG, f"{name}_RESET") == value, f"header reset value of {name}"
    assert (REG.RADIUS2_MASK, REG.SEED_PT_MASK, REG.JET_AREA_MASK) == (0xFFFF, 0xFFFF, 0xFF)
    assert (REG.JET_LIMIT_MASK, REG.TAU_LIMIT_MASK) == (0x1F, 0xF)
    assert (REG.JET_LIMIT_MIN, REG.JET_LIMIT_MAX) == LIMIT_RANGES["JET_LIMIT"]
    assert (REG.TAU_LIMIT_MIN, REG.TAU_LIMIT_MAX) == LIMIT_RANGES["TAU_LIMIT"]
    names = ("STRAY", "MISSING_TRAILER", "OVER_LENGTH", "LENGTH", "CRC", "OVERRUN")
    assert [getattr(REG, f"COUNT_{n}") for n in names] == list(range(NUM_COUNTERS))
    assert REG.NUM_COUNTERS == NUM_COUNTERS


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_search_registers(dut):
    """Value bits only, config_o follows, every 16- and 8-bit value, limits range-checked."""
    tb = await start(dut)
    rng = random.Random(11)
    current = {name: reset for name, (reset, _, _) in SEARCH_REGISTERS.items()}

    def check_config():
        config = tb.config()
        for name, (_, _, field) in SEARCH_REGISTERS.items():
            assert config[field] == current[name], f"config_o.{field} {config[field]:#x}"

    for name, (_, mask, _) in SEARCH_REGISTERS.items():
        if name in LIMIT_RANGES:
            continue
        addr = getattr(REG, name)
        for value in (0, mask, 0xFFFFFFFF, rng.getrandbits(32) | (1 << 31), 1, mask - 1):
            await tb.write(addr, value)
            current[name] = value & mask
            assert await tb.read(addr) == value & mask, f"{name} after a write of {value:#x}"
            check_config()

    for name, (low, high) in LIMIT_RANGES.items():
        addr = getattr(REG, name)
        for value in range(low, high + 1):
            await tb.write(addr, value)
            current[name] = value
            assert await tb.read(addr) == value
            check_config()
        mask = SEARCH_REGISTERS[name][1]
        refused = [0, high + 1, mask, mask + 1 + low, 1 << 31, (1 << 31) | low, 0xFFFFFFFF,
                   1 << 8, (1 << 16) | high]
        refused += [rng.randrange(high + 1, 1 << 32) for _ in range(6)]
        for value in refused:
            await tb.expect_error(True, addr, value)
            assert await tb.read(addr) == current[name], f"{name} changed by refused {value:#x}"
        check_config()

    # a write to one register leaves the others alone
    for name in SEARCH_REGISTERS:
        low, high = LIMIT_RANGES.get(name, (0, SEARCH_REGISTERS[name][1]))
        value = rng.randrange(low, high + 1)
        await tb.write(getattr(REG, name), value)
        current[name] = value
        check_config()
    for name in SEARCH_REGISTERS:
        assert await tb.read(getattr(REG, name)) == current[name]

    # COUNTER_CLEAR is write-only and reads zero
    await tb.write(REG.COUNTER_CLEAR, 0xFFFFFFFF)
    assert await tb.read(REG.COUNTER_CLEAR) == 0
    check_config()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_slave_errors(dut):
    """Unmapped and misaligned addresses, read-only writes, partial strobes, with no effect."""
    tb = await start(dut)

    for addr in UNMAPPED:
        await tb.expect_error(False, addr)
        await tb.expect_error(True, addr, 0xFFFFFFFF)

    targets = [REG.ID, REG.LATENCY, REG.COUNTER_CLEAR, REG.JET_RADIUS2, REG.JET_LIMIT,
               REG.TAU_LIMIT, REG.COUNTER(0), REG.COUNTER(5)]
    for addr in targets:
        for offset in (1, 2, 3):
            await tb.expect_error(False, addr + offset)
            await tb.expect_error(True, addr + offset, 4)
    assert await tb.read(REG.JET_LIMIT) == 16
    assert await tb.read(REG.JET_RADIUS2) == 10486

    # read-only registers keep their value
    tb.plan(tb.edge + 2, {0: 1, 3: 1, OVERRUN: 2})
    await tb.tick(3)
    read_only = {getattr(REG, name): value for name, value in
                 zip(READ_ONLY, (ID_VALUE, VERSION_VALUE, LATENCY_VALUE))}
    read_only.update({REG.COUNTER(k): {0: 1, 3: 1, OVERRUN: 2}.get(k, 0)
                      for k in range(NUM_COUNTERS)})
    for addr, value in read_only.items():
        await tb.expect_error(True, addr, 0)
        await tb.expect_error(True, addr, 0xFFFFFFFF)
        assert await tb.read(addr) == value, f"read-only {addr:#05x} changed"

    # partial strobes on every writable register, including a clear
    writable = [getattr(REG, name) for name in SEARCH_REGISTERS] + [REG.COUNTER_CLEAR]
    for strb in (0x0, 0x1, 0x3, 0x7, 0xE, 0x8, 0xB):
        for addr in writable:
            await tb.expect_error(True, addr, 5, strb)
    assert await tb.read(REG.COUNTER(OVERRUN)) == 2
    assert await tb.read(REG.JET_LIMIT) == 16
    assert await tb.read(REG.JET_AREA) == 32

    # strobes are ignored on reads
    for strb in (0x0, 0x5, 0xF):
        rdata, slverr, _ = await tb.transfer(False, REG.ID, strb=strb)
        assert not slverr and rdata == ID_VALUE


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_apb_timing(dut):
    """One wait state, writes at the first access edge, reads of the state just before it."""
    tb = await start(dut)
    clk = dut.clk_i

    for _ in range(3):
        await FallingEdge(clk)
        assert int(dut.pready_o.value) == 0, "PREADY high outside a transfer"

    # a write takes effect at its first access edge
    task = cocotb.start_soon(tb.transfer(True, REG.JET_SEED_PT, 0x1234))
    await FallingEdge(clk)
    effect = tb.edge + 1
    assert tb.config()["jet_seed_pt"] == 8, "write visible in its setup phase"
    await FallingEdge(clk)
    assert tb.edge == effect
    assert tb.config()["jet_seed_pt"] == 0x1234, "write not visible after its first access edge"
    await task

    # back-to-back transfers with PSEL held high
    expected = [(REG.ID, ID_VALUE), (REG.VERSION, VERSION_VALUE), (REG.JET_SEED_PT, 0x1234),
                (REG.LATENCY, LATENCY_VALUE)]
    for addr, value in expected:
        rdata, slverr, _ = await tb.transfer(False, addr)
        assert (rdata, slverr) == (value, 0), f"back-to-back read of {addr:#05x}"
    results = []
    for addr, value in ((REG.JET_AREA, 77), (REG.JET_AREA, None), (REG.TAU_LIMIT, 3),
                        (REG.TAU_LIMIT, None), (0x030, None)):
        write = value is not None
        results.append(await tb.transfer(write, addr, value or 0))
    assert [r[:2] for r in results] == [(0, 0), (77, 0), (0, 0), (3, 0), (0, 1)]
    effects = [r[2] for r in results]
    assert effects == list(range(effects[0], effects[0] + 15, 3)), f"not back to back {effects}"

    # a read sees the increments added before its first access edge
    await tb.write(REG.COUNTER_CLEAR, 0x3F)
    for offset in (-2, -1, 0, 1):
        effect = tb.edge + 8
        tb.plan(effect + offset, {2: 1})
        rdata, _, _ = await tb.transfer_at(effect, False, REG.COUNTER(2))
        seen = 1 if offset < 0 else 0
        assert rdata == seen, f"read at edge {effect} with a pulse at {offset}: {rdata}"
        await tb.tick(3)
        assert await tb.read(REG.COUNTER(2)) == 1
        await tb.write(REG.COUNTER_CLEAR, 1 << 2)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_counters(dut):
    """Each class into its own counter, two overruns at once, clears, saturation."""
    tb = await start(dut)

    for k in range(NUM_COUNTERS):
        pulse = tb.edge + 6
        tb.plan(pulse, {k: 1})
        before, _, _ = await tb.transfer_at(pulse, False, REG.COUNTER(k))
        after, _, _ = await tb.transfer_at(pulse + 3, False, REG.COUNTER(k))
        assert (before, after) == (0, 1), f"counter {k} reads {before}, {after}"
        for other in range(NUM_COUNTERS):
            expected = 1 if other <= k else 0
            assert await tb.read(REG.COUNTER(other)) == expected, f"counter {other} after pulse {k}"

    tb.plan(tb.edge + 2, {OVERRUN: 2})
    await tb.tick(3)
    assert await tb.read(REG.COUNTER(OVERRUN)) == 3

    # random pulse trains, overruns up to two an edge
    rng = random.Random(12)
    model = CounterModel(tb, [1, 1, 1, 1, 1, 3])
    first = tb.edge + 2
    for edge in range(first, first + 200):
        counters = {k: 1 for k in range(5) if rng.random() < 0.4}
        overruns = rng.choice([0, 0, 1, 2])
        if overruns:
            counters[OVERRUN] = overruns
        tb.plan(edge, counters)
    await tb.until(first + 201)
    model.advance(tb.edge)
    for k in range(NUM_COUNTERS):
        got = await tb.read(REG.COUNTER(k))
        assert got == model.values[k], f"counter {k} reads {got} after a pulse train"

    # a clear meeting an increment leaves the increment, other cleared counters go to 0
    clear_edge = tb.edge + 6
    tb.plan(clear_edge - 1, {k: 1 for k in range(5)} | {OVERRUN: 1})
    tb.plan(clear_edge, {1: 1, 4: 1, OVERRUN: 2})
    tb.plan(clear_edge + 1, {0: 1})
    model.advance(tb.edge)
    model.clears[clear_edge] = 0b110011
    await tb.transfer_at(clear_edge, True, REG.COUNTER_CLEAR, 0xFFFFFFF3)
    model.advance(tb.edge)
    assert [model.values[k] for k in (0, 1, 4, 5)] == [1, 1, 1, 2]
    for k in range(NUM_COUNTERS):
        assert await tb.read(REG.COUNTER(k)) == model.values[k], f"counter {k} after a clear"

    # saturation, by one and by two
    await tb.write(REG.COUNTER_CLEAR, 0x3F)
    start_values = [COUNTER_MAX - 1, COUNTER_MAX - 1, COUNTER_MAX, COUNTER_MAX - 3, COUNTER_MAX,
                    COUNTER_MAX - 2]
    tb.deposit_counters(start_values)
    await tb.tick()
    for k in range(NUM_COUNTERS):
        assert await tb.read(REG.COUNTER(k)) == start_values[k]
    steps = [{k: 1 for k in range(5)} | {OVERRUN: 2}] * 2 + [{OVERRUN: 1, 2: 1}]
    for step in steps:
        tb.plan(tb.edge + 2, step)
        await tb.tick(3)
    final = [COUNTER_MAX, COUNTER_MAX, COUNTER_MAX, COUNTER_MAX - 1, COUNTER_MAX, COUNTER_MAX]
    for k in range(NUM_COUNTERS):
        assert await tb.read(REG.COUNTER(k)) == final[k], f"counter {k} did not saturate"

    # a clear of a saturated counter meeting an increment
    clear_edge = tb.edge + 6
    tb.plan(clear_edge, {0: 1, OVERRUN: 2})
    await tb.transfer_at(clear_edge, True, REG.COUNTER_CLEAR, 0x23)
    expected = [1, 0, COUNTER_MAX, COUNTER_MAX - 1, COUNTER_MAX, 2]
    for k in range(NUM_COUNTERS):
        assert await tb.read(REG.COUNTER(k)) == expected[k], f"counter {k} after a saturated clear"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset(dut):
    """PREADY low in reset, no answer to a cut transfer, setup right after release, lost pulses."""
    tb = await start(dut)
    clk = dut.clk_i

    for cycle in (0, 1, 2):
        await tb.write(REG.JET_AREA, 99)
        await cut_write(dut, REG.JET_AREA, 7, cycle)
        assert tb.config()["jet_area"] == 32
        assert await tb.read(REG.JET_AREA) == 32

    # reset clears the registers and counters
    await tb.write(REG.TAU_LIMIT, 2)
    tb.plan(tb.edge + 2, {k: 1 for k in range(5)} | {OVERRUN: 2})
    await tb.tick(3)
    await tb.reset()
    assert tb.config()["tau_limit"] == 8
    for k in range(NUM_COUNTERS):
        assert await tb.read(REG.COUNTER(k)) == 0

    # an increment due at the edge where reset is asserted is lost
    pulse = tb.edge + 3
    tb.plan(pulse, {1: 1, OVERRUN: 2})
    await tb.until(pulse - 1)
    dut.rst_ni.value = 0
    await tb.tick(2)
    dut.rst_ni.value = 1
    for k in (1, OVERRUN):
        assert await tb.read(REG.COUNTER(k)) == 0

    # a setup phase in the first cycle after release is handled normally
    for write in (True, False):
        await tb.write(REG.JET_SEED_PT, 5)
        await FallingEdge(clk)
        dut.rst_ni.value = 0
        await tb.tick(3)
        dut.rst_ni.value = 1
        release = tb.edge
        tb.plan(release + 2, {OVERRUN: 1})
        if write:
            _, slverr, effect = await tb.transfer(True, REG.JET_SEED_PT, 0x3FF)
            assert not slverr
            assert await tb.read(REG.JET_SEED_PT) == 0x3FF
        else:
            rdata, slverr, effect = await tb.transfer(False, REG.JET_SEED_PT)
            assert not slverr and rdata == 8
        assert effect == release + 2
        assert await tb.read(REG.COUNTER(OVERRUN)) == 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_traffic(dut):
    """Random transfers, errors and counter pulses against a register model."""
    tb = await start(dut)
    rng = random.Random(13)
    model = CounterModel(tb)
    current = {name: reset for name, (reset, _, _) in SEARCH_REGISTERS.items()}
    names = list(READ_ONLY) + ["COUNTER_CLEAR"] + list(SEARCH_REGISTERS)
    planned = tb.edge + 1

    for _ in range(500):
        while planned < tb.edge + 8:
            planned += 1
            if planned >= tb.edge + 2 and rng.random() < 0.5:
                counters = {k: 1 for k in range(5) if rng.random() < 0.3}
                if rng.random() < 0.3:
                    counters[OVERRUN] = rng.choice([1, 2])
                tb.plan(planned, counters)

        write = rng.random() < 0.5
        strb = 0xF if rng.random() < 0.85 else rng.randrange(15)
        data = rng.getrandbits(32)
        choice = rng.random()
        counter = None
        if choice < 0.6:
            name = rng.choice(names)
            addr = getattr(REG, name)
            if name in LIMIT_RANGES and rng.random() < 0.6:
                data = rng.randrange(LIMIT_RANGES[name][0], LIMIT_RANGES[name][1] + 1)
            if name == "COUNTER_CLEAR" and rng.random() < 0.7:
                data = 1 << rng.randrange(NUM_COUNTERS)
        elif choice < 0.9:
            name = "COUNTER"
            counter = rng.randrange(NUM_COUNTERS)
            addr = REG.COUNTER(counter)
        else:
            name = None
            addr = rng.choice(UNMAPPED)
        misaligned = rng.random() < 0.05
        if misaligned:
            addr += rng.randrange(1, 4)

        read_only = name in READ_ONLY or name == "COUNTER"
        bad_limit = (name in LIMIT_RANGES
                     and not LIMIT_RANGES[name][0] <= data <= LIMIT_RANGES[name][1])
        error = (name is None or misaligned or (write and strb != 0xF) or (write and read_only)
                 or (write and bad_limit))

        rdata, slverr, effect = await tb.transfer(write, addr, data, strb)
        model.advance(effect - 1)
        assert slverr == error, f"{'write' if write else 'read'} {addr:#05x} PSLVERR {slverr}"
        if not error and not write:
            if name == "COUNTER":
                expected = model.values[counter]
            elif name in SEARCH_REGISTERS:
                expected = current[name]
            else:
                expected = {"ID": ID_VALUE, "VERSION": VERSION_VALUE, "LATENCY": LATENCY_VALUE,
                            "COUNTER_CLEAR": 0}[name]
            assert rdata == expected, f"read {name} {addr:#05x}: {rdata:#x}, expected {expected:#x}"
        if not error and write:
            if name in SEARCH_REGISTERS:
                current[name] = data & SEARCH_REGISTERS[name][1]
            elif name == "COUNTER_CLEAR":
                model.clears[effect] = data & ((1 << NUM_COUNTERS) - 1)

        config = tb.config()
        for reg_name, (_, _, field) in SEARCH_REGISTERS.items():
            assert config[field] == current[reg_name], f"config_o.{field} after {name}"
