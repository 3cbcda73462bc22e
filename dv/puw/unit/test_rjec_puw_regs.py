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
ID_VALUE = 0x50555720
VERSION_VALUE = 0x00010000
LATENCY_VALUE = 0x00005470
NUM_COUNTERS = 5
COUNTER_MAX = 0xFFFFFFFF
# register: (address, reset value, value mask, config_o field)
WEIGHT_REGISTERS = {
    "VERTEX_WINDOW": (0x010, 20, 0x3FF, "vertex_window"),
    "RMIN2": (0x014, 7, 0xFFFF, "rmin2"),
    "R02": (0x018, 5898, 0xFFFF, "r02"),
    "REGION_EDGE": (0x01C, 614, 0x7FF, "region_edge"),
    "CENTRAL_A0": (0x020, 640, 0x7FF, "central_a0"),
    "CENTRAL_A": (0x024, 512, 0xFFFF, "central_a"),
    "CENTRAL_P0": (0x028, 8, 0xFFFF, "central_p0"),
    "CENTRAL_B": (0x02C, 256, 0xFFFF, "central_b"),
    "CENTRAL_CUT": (0x030, 4, 0xFFFF, "central_cut"),
    "FORWARD_A0": (0x040, 768, 0x7FF, "forward_a0"),
    "FORWARD_A": (0x044, 384, 0xFFFF, "forward_a"),
    "FORWARD_P0": (0x048, 8, 0xFFFF, "forward_p0"),
    "FORWARD_B": (0x04C, 256, 0xFFFF, "forward_b"),
    "FORWARD_CUT": (0x050, 8, 0xFFFF, "forward_cut"),
}
READ_ONLY = {"ID": (0x000, ID_VALUE), "VERSION": (0x004, VERSION_VALUE),
             "LATENCY": (0x008, LATENCY_VALUE)}
COUNTER_CLEAR = 0x00C
COUNTER_BASE = 0x080
UNMAPPED = [0x034, 0x038, 0x03C, 0x054, 0x058, 0x07C, 0x094, 0x098, 0x09C, 0x0A0, 0x0C0, 0x100,
            0x410, 0x800, 0x880, 0xFFC]

REGION = (("a0", 11), ("a", 16), ("p0", 16), ("b", 16), ("cut", 16))
CONFIG = Layout(("vertex_window", 10), ("rmin2", 16), ("r02", 16), ("region_edge", 11),
                *[(f"central_{name}", width) for name, width in REGION],
                *[(f"forward_{name}", width) for name, width in REGION])
FAULTS = Layout(("stray", 1), ("missing_trailer", 1), ("over_length", 1), ("length", 1),
                ("crc", 1))
FAULT_COUNTERS = ("stray", "missing_trailer", "over_length", "length", "crc")


def counter_addr(k):
    return COUNTER_BASE + 4 * k


def load_register_map():
    """Evaluates the #defines of the register header, function-like ones as lambdas."""
    text = (ROOT / "sw" / "include" / "rjec_puw_regs.h").read_text()
    space = {}
    define = re.compile(r"^#define\s+RJEC_PUW_(\w+)(?:\(([^)]*)\))?[ \t]+(.+?)\s*$", re.M)
    for name, params, body in define.findall(text):
        body = re.sub(r"/\*.*?\*/", "", body)
        body = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU]\b", r"\1", body)
        body = re.sub(r"\bRJEC_PUW_(\w+)", r"\1", body)
        space[name] = eval(f"lambda {params}: {body}" if params else body, space)
    return SimpleNamespace(**{k: v for k, v in space.items() if not k.startswith("__")})


class Bench:
    """Clock, edge count, fault pulses by edge, and an APB master with timing checks."""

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
        """Sets faults_i for the cycle that ends at the next edge."""
        while True:
            await FallingEdge(self.dut.clk_i)
            counters = self.pulses.pop(self.edge + 1, set())
            if counters and int(self.dut.rst_ni.value):
                self.pulse_log[self.edge + 1] = counters
            self.dut.faults_i.value = FAULTS.pack(
                **{name: k in counters for k, name in enumerate(FAULT_COUNTERS)})

    def plan(self, edge, counters):
        """Faults sampled at the given edge, as a set of counter indices."""
        assert edge >= self.edge + 2, f"edge {edge} planned too late at {self.edge}"
        self.pulses.setdefault(edge, set()).update(counters)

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
        sampled high."""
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


async def start(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_values(dut):
    """Every register and config_o after reset, and the header against the specification."""
    tb = await start(dut)
    reg = load_register_map()
    expected = {addr: value for addr, value in READ_ONLY.values()}
    expected[COUNTER_CLEAR] = 0
    for addr, value, _, _ in WEIGHT_REGISTERS.values():
        expected[addr] = value
    for k in range(NUM_COUNTERS):
        expected[counter_addr(k)] = 0
    for addr, value in expected.items():
        got = await tb.read(addr)
        assert got == value, f"register {addr:#05x} reads {got:#x} after reset, expected {value:#x}"

    config = tb.config()
    for name, (addr, value, mask, field) in WEIGHT_REGISTERS.items():
        assert config[field] == value, f"config_o.{field} is {config[field]} after reset"
        assert getattr(reg, name) == addr, f"header address of {name}"
        assert getattr(reg, f"{name}_RESET") == value, f"header reset value of {name}"
    for name, (addr, value) in READ_ONLY.items():
        assert getattr(reg, name) == addr, f"header address of {name}"
    assert (reg.ID_VALUE, reg.VERSION_VALUE) == (ID_VALUE, VERSION_VALUE)
    assert (reg.LATENCY_OUTPUT(LATENCY_VALUE), reg.LATENCY_DECISION(LATENCY_VALUE)) == (112, 84)
    assert reg.COUNTER_CLEAR == COUNTER_CLEAR
    assert [reg.COUNTER(k) for k in range(NUM_COUNTERS)] == \
        [counter_addr(k) for k in range(NUM_COUNTERS)]
    for region in ("CENTRAL", "FORWARD"):
        base = getattr(reg, f"{region}_BASE")
        for part in ("A0", "A", "P0", "B", "CUT"):
            assert base + getattr(reg, f"OFFSET_{part}") == getattr(reg, f"{region}_{part}")
    masks = {"VERTEX_WINDOW": reg.VERTEX_WINDOW_MASK, "RMIN2": reg.RADIUS2_MASK,
             "R02": reg.RADIUS2_MASK, "REGION_EDGE": reg.REGION_EDGE_MASK}
    for region in ("CENTRAL", "FORWARD"):
        masks.update({f"{region}_A0": reg.A0_MASK, f"{region}_A": reg.SLOPE_MASK,
                      f"{region}_P0": reg.PT_MASK, f"{region}_B": reg.SLOPE_MASK,
                      f"{region}_CUT": reg.PT_MASK})
    for name, mask in masks.items():
        assert mask == WEIGHT_REGISTERS[name][2], f"header mask of {name}"
    names = ("STRAY", "MISSING_TRAILER", "OVER_LENGTH", "LENGTH", "CRC")
    assert [getattr(reg, f"COUNT_{n}") for n in names] == list(range(NUM_COUNTERS))
    assert reg.NUM_COUNTERS == NUM_COUNTERS


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_weight_registers(dut):
    """Value bits only, config_o follows, every field at its limits, signed slopes as written."""
    tb = await start(dut)
    rng = random.Random(41)
    current = {name: reset for name, (_, reset, _, _) in WEIGHT_REGISTERS.items()}

    def check_config():
        config = tb.config()
        for name, (_, _, _, field) in WEIGHT_REGISTERS.items():
            assert config[field] == current[name], \
                f"config_o.{field} {config[field]:#x}, expected {current[name]:#x}"

    for name, (addr, _, mask, _) in WEIGHT_REGISTERS.items():
        values = (0, mask, 0xFFFFFFFF, rng.getrandbits(32) | (1 << 31), 1, mask - 1,
                  (mask + 1) >> 1, ((mask + 1) >> 1) - 1, mask + 1)
        for value in values:
            await tb.write(addr, value)
            current[name] = value & mask
            got = await tb.read(addr)
            assert got == value & mask, f"{name} reads {got:#x} after a write of {value:#x}"
            check_config()

    # a write to one register leaves the others alone
    for _ in range(3):
        for name, (addr, _, mask, _) in WEIGHT_REGISTERS.items():
            value = rng.getrandbits(32)
            await tb.write(addr, value)
            current[name] = value & mask
            check_config()
        for name, (addr, _, _, _) in WEIGHT_REGISTERS.items():
            assert await tb.read(addr) == current[name]

    # COUNTER_CLEAR is write-only and reads zero
    await tb.write(COUNTER_CLEAR, 0xFFFFFFFF)
    assert await tb.read(COUNTER_CLEAR) == 0
    check_config()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_slave_errors(dut):
    """Unmapped and misaligned addresses, read-only writes, partial strobes, with no effect."""
    tb = await start(dut)

    for addr in UNMAPPED:
        await tb.expect_error(False, addr)
        await tb.expect_error(True, addr, 0xFFFFFFFF)

    targets = [0x000, 0x008, COUNTER_CLEAR, 0x010, 0x024, 0x050, counter_addr(0),
               counter_addr(4)]
    for addr in targets:
        for offset in (1, 2, 3):
            await tb.expect_error(False, addr + offset)
            await tb.expect_error(True, addr + offset, 4)
    assert await tb.read(0x010) == 20
    assert await tb.read(0x024) == 512

    # read-only registers keep their value
    tb.plan(tb.edge + 2, {0, 3})
    await tb.tick(3)
    read_only = {addr: value for addr, value in READ_ONLY.values()}
    read_only.update({counter_addr(k): int(k in (0, 3)) for k in range(NUM_COUNTERS)})
    for addr, value in read_only.items():
        await tb.expect_error(True, addr, 0)
        await tb.expect_error(True, addr, 0xFFFFFFFF)
        assert await tb.read(addr) == value, f"read-only {addr:#05x} changed"

    # partial strobes on every writable register, including a clear
    writable = [addr for addr, _, _, _ in WEIGHT_REGISTERS.values()] + [COUNTER_CLEAR]
    for strb in (0x0, 0x1, 0x3, 0x7, 0xE, 0x8, 0xB):
        for addr in writable:
            await tb.expect_error(True, addr, 5, strb)
    assert await tb.read(counter_addr(3)) == 1
    assert await tb.read(0x050) == 8

    # strobes are ignored on reads
    for strb in (0x0, 0x5, 0xF):
        rdata, slverr, _ = await tb.transfer(False, 0x000, strb=strb)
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
    task = cocotb.start_soon(tb.transfer(True, 0x030, 0x1234))
    await FallingEdge(clk)
    effect = tb.edge + 1
    assert tb.config()["central_cut"] == 4, "write visible in its setup phase"
    await FallingEdge(clk)
    assert tb.edge == effect
    assert tb.config()["central_cut"] == 0x1234, "write not visible after its first access edge"
    await task

    # back-to-back transfers with PSEL held high
    results = []
    for write, addr, value in ((False, 0x000, 0), (True, 0x044, 0x8001), (False, 0x044, 0),
                               (True, 0x010, 0x3FF), (False, 0x010, 0), (False, 0x034, 0),
                               (False, 0x008, 0)):
        results.append(await tb.transfer(write, addr, value))
    assert [r[:2] for r in results] == [(ID_VALUE, 0), (0, 0), (0x8001, 0), (0, 0), (0x3FF, 0),
                                        (0, 1), (LATENCY_VALUE, 0)]
    effects = [r[2] for r in results]
    assert effects == list(range(effects[0], effects[0] + 3 * len(effects), 3)), \
        f"not back to back {effects}"

    # a read sees the faults added before its first access edge
    await tb.write(COUNTER_CLEAR, 0x1F)
    for offset in (-2, -1, 0, 1):
        effect = tb.edge + 8
        tb.plan(effect + offset, {2})
        rdata, _, _ = await tb.transfer_at(effect, False, counter_addr(2))
        seen = 1 if offset < 0 else 0
        assert rdata == seen, f"read at edge {effect} with a fault at {offset}: {rdata}"
        await tb.tick(3)
        assert await tb.read(counter_addr(2)) == 1
        await tb.write(COUNTER_CLEAR, 1 << 2)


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
    rng = random.Random(42)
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
    tb.plan(clear_edge, {1, 4})
    tb.plan(clear_edge + 1, {0})
    model.advance(tb.edge)
    model.clears[clear_edge] = 0b10011
    await tb.transfer_at(clear_edge, True, COUNTER_CLEAR, 0xFFFFFFF3)
    model.advance(tb.edge)
    assert [model.values[k] for k in (0, 1, 4)] == [1, 1, 1]
    for k in range(NUM_COUNTERS):
        assert await tb.read(counter_addr(k)) == model.values[k], f"counter {k} after a clear"

    # saturation
    await tb.write(COUNTER_CLEAR, 0x1F)
    start_values = [COUNTER_MAX - 1, COUNTER_MAX, COUNTER_MAX - 2, COUNTER_MAX, 5]
    tb.deposit_counters(start_values)
    await tb.tick()
    for k in range(NUM_COUNTERS):
        assert await tb.read(counter_addr(k)) == start_values[k]
    for step in ({0, 1, 2, 3, 4}, {0, 1, 2, 3}, {0, 2}):
        tb.plan(tb.edge + 2, step)
        await tb.tick(3)
    final = [COUNTER_MAX, COUNTER_MAX, COUNTER_MAX, COUNTER_MAX, 6]
    for k in range(NUM_COUNTERS):
        assert await tb.read(counter_addr(k)) == final[k], f"counter {k} did not saturate"

    # a clear of a saturated counter meeting a fault
    clear_edge = tb.edge + 6
    tb.plan(clear_edge, {0, 4})
    await tb.transfer_at(clear_edge, True, COUNTER_CLEAR, 0x13)
    expected = [1, 0, COUNTER_MAX, COUNTER_MAX, 1]
    for k in range(NUM_COUNTERS):
        assert await tb.read(counter_addr(k)) == expected[k], \
            f"counter {k} after a saturated clear"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset(dut):
    """PREADY low in reset, no answer to a cut transfer, setup right after release, lost faults."""
    tb = await start(dut)
    clk = dut.clk_i

    for cycle in (0, 1, 2):
        await tb.write(0x01C, 99)
        await cut_write(dut, 0x01C, 7, cycle)
        assert tb.config()["region_edge"] == 614
        assert await tb.read(0x01C) == 614

    # reset clears the registers and counters
    await tb.write(0x04C, 0xFFFF)
    tb.plan(tb.edge + 2, set(range(NUM_COUNTERS)))
    await tb.tick(3)
    await tb.reset()
    assert tb.config()["forward_b"] == 256
    for k in range(NUM_COUNTERS):
        assert await tb.read(counter_addr(k)) == 0

    # a fault due at the edge where reset is asserted is lost
    pulse = tb.edge + 3
    tb.plan(pulse, {1, 4})
    await tb.until(pulse - 1)
    dut.rst_ni.value = 0
    await tb.tick(2)
    dut.rst_ni.value = 1
    for k in (1, 4):
        assert await tb.read(counter_addr(k)) == 0

    # a setup phase in the first cycle after release is handled normally
    for write in (True, False):
        await tb.write(0x028, 5)
        await FallingEdge(clk)
        dut.rst_ni.value = 0
        await tb.tick(3)
        dut.rst_ni.value = 1
        release = tb.edge
        tb.plan(release + 2, {3})
        if write:
            _, slverr, effect = await tb.transfer(True, 0x028, 0x3FF)
            assert not slverr
            assert await tb.read(0x028) == 0x3FF
        else:
            rdata, slverr, effect = await tb.transfer(False, 0x028)
            assert not slverr and rdata == 8
        assert effect == release + 2
        assert await tb.read(counter_addr(3)) == 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_traffic(dut):
    """Random transfers, errors and faults against a register model."""
    tb = await start(dut)
    rng = random.Random(43)
    model = CounterModel(tb)
    current = {name: reset for name, (_, reset, _, _) in WEIGHT_REGISTERS.items()}
    names = list(READ_ONLY) + ["COUNTER_CLEAR"] + list(WEIGHT_REGISTERS)
    addresses = {name: addr for name, (addr, _) in READ_ONLY.items()}
    addresses["COUNTER_CLEAR"] = COUNTER_CLEAR
    addresses.update({name: addr for name, (addr, _, _, _) in WEIGHT_REGISTERS.items()})
    planned = tb.edge + 1

    for _ in range(600):
        while planned < tb.edge + 8:
            planned += 1
            if planned >= tb.edge + 2 and rng.random() < 0.5:
                tb.plan(planned, {k for k in range(NUM_COUNTERS) if rng.random() < 0.3})

        write = rng.random() < 0.5
        strb = 0xF if rng.random() < 0.85 else rng.randrange(15)
        data = rng.getrandbits(32)
        choice = rng.random()
        counter = None
        if choice < 0.6:
            name = rng.choice(names)
            addr = addresses[name]
            if name == "COUNTER_CLEAR" and rng.random() < 0.7:
                data = 1 << rng.randrange(NUM_COUNTERS)
        elif choice < 0.9:
            name = "COUNTER"
            counter = rng.randrange(NUM_COUNTERS)
            addr = counter_addr(counter)
        else:
            name = None
            addr = rng.choice(UNMAPPED)
        misaligned = rng.random() < 0.05
        if misaligned:
            addr += rng.randrange(1, 4)

        read_only = name in READ_ONLY or name == "COUNTER"
        error = name is None or misaligned or (write and (strb != 0xF or read_only))

        rdata, slverr, effect = await tb.transfer(write, addr, data, strb)
        model.advance(effect - 1)
        assert slverr == error, f"{'write' if write else 'read'} {addr:#05x} PSLVERR {slverr}"
        if not error and not write:
            if name == "COUNTER":
                expected = model.values[counter]
            elif name in WEIGHT_REGISTERS:
                expected = current[name]
            elif name == "COUNTER_CLEAR":
                expected = 0
            else:
                expected = READ_ONLY[name][1]
            assert rdata == expected, f"read {name} {addr:#05x}: {rdata:#x}, expected {expected:#x}"
        if not error and write:
            if name in WEIGHT_REGISTERS:
                current[name] = data & WEIGHT_REGISTERS[name][2]
            elif name == "COUNTER_CLEAR":
                model.clears[effect] = data & ((1 << NUM_COUNTERS) - 1)

        config = tb.config()
        for reg_name, (_, _, _, field) in WEIGHT_REGISTERS.items():
            assert config[field] == current[reg_name], f"config_o.{field} after {name}"
