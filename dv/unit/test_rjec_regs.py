import random
import re
from pathlib import Path
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

import packing

ROOT = Path(__file__).resolve().parents[2]

# Figures of the interface specification
ID_VALUE = 0x524A4543
VERSION_VALUE = 0x00010000
JET_LATENCY = 37
SUM_LATENCY = 43
FRAMER_LATENCY = 2
CONFIG_RESET = {
    "HT_PT_MIN": (0, 0xFFFF),
    "HT_ETA_MAX": (1024, 0x7FF),
    "MHT_PT_MIN": (0, 0xFFFF),
    "MHT_ETA_MAX": (1024, 0x7FF),
    "RHO_LIMIT": (1024, 0xFFF),
    "EVENT_TIMEOUT": (80, 0xFF),
}
CONFIG_FIELDS = {
    "HT_PT_MIN": "ht_pt_min",
    "HT_ETA_MAX": "ht_eta_max",
    "MHT_PT_MIN": "mht_pt_min",
    "MHT_ETA_MAX": "mht_eta_max",
    "RHO_LIMIT": "rho_limit",
    "EVENT_TIMEOUT": "event_timeout",
}
NUM_COUNTERS = 8
COUNTER_MAX = 0xFFFFFFFF
STATUS_CONFIG_ACTIVE = 1
STATUS_EVENT_OPEN = 2
STATUS_DRAINING = 4
IDS = packing.TABLE_IDS


def load_register_map():
    """Evaluates the #defines of the register header, function-like ones as lambdas."""
    text = (ROOT / "sw" / "include" / "rjec_regs.h").read_text()
    space = {}
    define = re.compile(r"^#define\s+RJEC_(\w+)(?:\(([^)]*)\))?[ \t]+(.+?)\s*$", re.M)
    for name, params, body in define.findall(text):
        body = re.sub(r"/\*.*?\*/", "", body)
        body = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU]\b", r"\1", body)
        body = re.sub(r"\bRJEC_(\w+)", r"\1", body)
        space[name] = eval(f"lambda {params}: {body}" if params else body, space)
    return SimpleNamespace(**{k: v for k, v in space.items() if not k.startswith("__")})


REG = load_register_map()


def table_list(pileup, residual):
    """Every table as (name, id, entry addresses with their index, value mask, present)."""
    return [
        ("edge", IDS["edge"], [(REG.EDGE(k), k) for k in range(65)], 0xFFF, True),
        ("invwidth", IDS["invwidth"], [(REG.INV_WIDTH(b), b) for b in range(64)], 0xFFFF, True),
        ("factor", IDS["factor"], [(REG.FACTOR(b), b) for b in range(64)], 0xFFFF, pileup),
        ("knot", IDS["knot"],
         [(REG.KNOT(b, m), 8 * b + m) for b in range(64) for m in range(5)], 0xFFFF, True),
        ("residual", IDS["residual"],
         [(REG.RESIDUAL(i, j), 32 * i + j) for i in range(64) for j in range(32)], 0xFFFF,
         residual),
        ("coef", IDS["coef"],
         [(REG.COEF(b, s, p), 8 * (4 * b + s) + p)
          for b in range(64) for s in range(4) for p in range(5)], 0xFFFFF, True),
    ]


def unmapped_addresses(pileup, residual):
    addrs = [0x001C, 0x0038, 0x003C, 0x0060, 0x0100, 0x03FC,
             REG.EDGE(65), REG.EDGE(127), REG.INV_WIDTH(64), REG.INV_WIDTH(127),
             REG.FACTOR(64), REG.FACTOR(127), 0x0A00, 0x0FFC,
             REG.KNOT(0, 5), REG.KNOT(17, 6), REG.KNOT(63, 7), REG.KNOT(64, 0), 0x1FFC,
             REG.COEF(0, 0, 5), REG.COEF(40, 2, 6), REG.COEF(63, 3, 7),
             0x6000, 0x8000, 0xC000, 0xFFFC]
    if not pileup:
        addrs += [REG.FACTOR(0), REG.FACTOR(63)]
    if not residual:
        addrs += [REG.RESIDUAL(0, 0), REG.RESIDUAL(63, 31)]
    return addrs


class Testbench:
    def __init__(self, dut):
        self.dut = dut
        self.pileup = self._parameter("PileupPresent")
        self.residual = self._parameter("ResidualPresent")
        self.next_edge = 0
        self.requests = []
        self.tables = {}
        self.schedule = {}
        self.levels = {"open": 0, "run_open": 0}
        self.events_log = {}
        dut._log.info("build: pile-up %d, residual %d", self.pileup, self.residual)

        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i",
                     "pprot_i", "table_rdata_i", "events_i", "event_open_i",
                     "run_event_open_i", "run_beat_i"):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        cocotb.start_soon(self._harness())

    def _parameter(self, name):
        try:
            return int(getattr(self.dut, name).value)
        except (AttributeError, TypeError, ValueError):
            self.dut._log.info("parameter %s not visible, taking the default build", name)
            return 1

    @property
    def edge(self):
        """Number of the rising edge that was last passed (valid right after it)."""
        return self.next_edge

    async def _harness(self):
        """Table owner and framer stand-in, one step per cycle."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.next_edge += 1
            req = packing.TABLE_REQ.unpack(int(dut.table_req_o.value))
            if req["we"] or req["re"] or req["id"]:
                self.requests.append((self.next_edge, req))
            await RisingEdge(dut.clk_i)
            key = (req["id"], req["addr"])
            if req["we"]:
                self.tables[key] = req["wdata"]
            dut.table_rdata_i.value = self.tables.get(key, 0) if req["re"] else 0
            step = self.schedule.pop(self.next_edge + 1, {})
            for level in ("open", "run_open"):
                if level in step:
                    self.levels[level] = step[level]
            events = step.get("events", 0)
            if events:
                # the counters take a pulse one edge after it is sampled
                self.events_log[self.next_edge + 2] = events
            dut.events_i.value = events
            dut.run_beat_i.value = step.get("run_beat", 0)
            dut.event_open_i.value = self.levels["open"]
            dut.run_event_open_i.value = self.levels["run_open"]

    def plan(self, edge, **values):
        """Sets framer outputs for the cycle that ends at the given edge."""
        assert edge >= self.edge + 2, f"edge {edge} planned too late at {self.edge}"
        self.schedule.setdefault(edge, {}).update(values)

    async def tick(self, count=1):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def until(self, edge):
        assert edge >= self.edge, f"edge {edge} already passed at {self.edge}"
        while self.edge < edge:
            await RisingEdge(self.dut.clk_i)

    async def reset(self, cycles=3):
        self.dut.rst_ni.value = 0
        self.drop_bus()
        await self.tick(cycles)
        self.dut.rst_ni.value = 1
        self.levels = {"open": 0, "run_open": 0}
        self.schedule.clear()

    def drop_bus(self):
        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i"):
            getattr(self.dut, name).value = 0

    def config(self):
        return packing.CONFIG.unpack(int(self.dut.cfg_o.value))

    async def transfer(self, write, addr, data=0, strb=0xF, prot=None):
        """One APB transfer with its setup phase in the next cycle.

        Returns (rdata, slverr, effect) where effect is the edge at which
        PENABLE is first sampled high."""
        dut = self.dut
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(write)
        dut.paddr_i.value = addr
        dut.pwdata_i.value = data
        dut.pstrb_i.value = strb
        dut.pprot_i.value = random.randrange(8) if prot is None else prot
        await FallingEdge(dut.clk_i)
        assert int(dut.pready_o.value) == 0, f"PREADY high in the setup phase at {addr:#06x}"
        await RisingEdge(dut.clk_i)
        effect = self.edge + 1
        dut.penable_i.value = 1
        await FallingEdge(dut.clk_i)
        assert int(dut.pready_o.value) == 0, f"PREADY high in the first access cycle at {addr:#06x}"
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        assert int(dut.pready_o.value) == 1, f"PREADY low in the second access cycle at {addr:#06x}"
        rdata = int(dut.prdata_o.value)
        slverr = int(dut.pslverr_o.value)
        await RisingEdge(dut.clk_i)
        self.drop_bus()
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
        assert not slverr, f"PSLVERR on a write of {addr:#06x}"
        return effect

    async def expect_error(self, write, addr, data=0, strb=0xF):
        before = len(self.requests)
        _, slverr, _ = await self.transfer(write, addr, data, strb)
        kind = "write" if write else "read"
        assert slverr, f"no PSLVERR on a {kind} of {addr:#06x} with strobes {strb:#x}"
        assert len(self.requests) == before, f"table request on a refused {kind} of {addr:#06x}"

    async def wait_config_active(self, limit=200):
        for _ in range(limit):
            if await self.read(REG.STATUS) & STATUS_CONFIG_ACTIVE:
                return
        raise AssertionError("CONFIG_ACTIVE never rose")

    def deposit_counters(self, values):
        word = 0
        for k, value in enumerate(values):
            word |= value << (32 * k)
        self.dut.count_q.value = word


async def start(dut):
    tb = Testbench(dut)
    await tb.tick(2)
    await tb.reset()
    await tb.tick()
    return tb


def apb_master(tb):
    signals = {"psel": "psel_i", "pwrite": "pwrite_i", "paddr": "paddr_i", "pwdata": "pwdata_i",
               "pready": "pready_o", "prdata": "prdata_o"}
    optional = {"penable": "penable_i", "pstrb": "pstrb_i", "pprot": "pprot_i",
                "pslverr": "pslverr_o"}
    bus = Apb4Bus(tb.dut, None, signals=signals, optional_signals=optional)
    master = ApbMaster(bus, tb.dut.clk_i)
    master.return_int = True
    return master


@cocotb.test()
async def test_reset_values(dut):
    tb = await start(dut)
    master = apb_master(tb)
    build = tb.pileup | (tb.residual << 1)
    expected = {
        REG.ID: ID_VALUE,
        REG.VERSION: VERSION_VALUE,
        REG.BUILD_OPTIONS: build,
        REG.LATENCY: (SUM_LATENCY << 8) | JET_LATENCY,
        REG.CONTROL: 0,
        REG.STATUS: STATUS_CONFIG_ACTIVE,
        REG.COUNTER_CLEAR: 0,
    }
    for name, (value, _) in CONFIG_RESET.items():
        expected[getattr(REG, name)] = value
    for k in range(NUM_COUNTERS):
        expected[REG.COUNTER(k)] = 0
    for addr, value in expected.items():
        got = await master.read(addr)
        assert got == value, f"register {addr:#06x} reads {got:#x} after reset, expected {value:#x}"

    latency = await master.read(REG.LATENCY)
    assert REG.LATENCY_JET(latency) == JET_LATENCY
    assert REG.LATENCY_SUM(latency) == SUM_LATENCY
    assert SUM_LATENCY - JET_LATENCY == 6

    cfg = tb.config()
    assert cfg["run"] == 0
    for name, (value, _) in CONFIG_RESET.items():
        assert cfg[CONFIG_FIELDS[name]] == value, f"cfg_o.{CONFIG_FIELDS[name]} after reset"
    assert not tb.requests


@cocotb.test()
async def test_access_rights(dut):
    tb = await start(dut)
    master = apb_master(tb)

    # read-only registers refuse writes and keep their value
    read_only = {REG.ID: ID_VALUE, REG.VERSION: VERSION_VALUE, REG.LATENCY: 0x2B25,
                 REG.BUILD_OPTIONS: tb.pileup | (tb.residual << 1),
                 REG.STATUS: STATUS_CONFIG_ACTIVE}
    read_only.update({REG.COUNTER(k): 0 for k in range(NUM_COUNTERS)})
    for addr, value in read_only.items():
        await master.write(addr, 0xFFFFFFFF, error_expected=True)
        await master.read(addr, value)
    assert tb.config()["run"] == 0

    # configuration registers keep their value bits only
    for name, (_, mask) in CONFIG_RESET.items():
        addr = getattr(REG, name)
        value = random.getrandbits(32) | (1 << 31)
        await master.write(addr, value)
        await master.read(addr, value & mask)
        assert tb.config()[CONFIG_FIELDS[name]] == value & mask
        await master.write(addr, 0xFFFFFFFF)
        await master.read(addr, mask)

    # COUNTER_CLEAR is write-only and reads zero
    await master.write(REG.COUNTER_CLEAR, 0xFFFFFFFF)
    await master.read(REG.COUNTER_CLEAR, 0)

    # CONTROL keeps bit 0 only
    await master.write(REG.CONTROL, 0xFFFFFFFE)
    await master.read(REG.CONTROL, 0)
    assert tb.config()["run"] == 0
    await master.write(REG.CONTROL, 0xFFFFFFFF)
    await master.read(REG.CONTROL, 1)
    assert tb.config()["run"] == 1
    await master.read(REG.STATUS, 0)

    # in run mode configuration writes fail and reads still work
    stored = {}
    for name in CONFIG_RESET:
        addr = getattr(REG, name)
        stored[addr] = await master.read(addr)
        await master.write(addr, 0x5A5, error_expected=True)
        await master.read(addr, stored[addr])
    await master.write(REG.COUNTER_CLEAR, 0xFF)
    await master.read(REG.COUNTER(3), 0)
    await master.read(REG.ID, ID_VALUE)

    await master.write(REG.CONTROL, 0)
    await master.read(REG.CONTROL, 0)
    await tb.tick(4)
    await master.read(REG.STATUS, STATUS_CONFIG_ACTIVE)
    await master.write(REG.RHO_LIMIT, 0x123)
    await master.read(REG.RHO_LIMIT, 0x123)
    assert tb.config()["rho_limit"] == 0x123
    assert not tb.requests


@cocotb.test()
async def test_slave_errors(dut):
    tb = await start(dut)
    tables = table_list(tb.pileup, tb.residual)

    # unmapped addresses, both directions
    for addr in unmapped_addresses(tb.pileup, tb.residual):
        await tb.expect_error(False, addr)
        await tb.expect_error(True, addr, 0xFFFFFFFF)

    # misaligned addresses, registers and tables
    targets = [REG.ID, REG.CONTROL, REG.STATUS, REG.COUNTER_CLEAR, REG.HT_PT_MIN,
               REG.EVENT_TIMEOUT, REG.COUNTER(0), REG.COUNTER(7)]
    targets += [entries[0][0] for _, _, entries, _, present in tables if present]
    for addr in targets:
        for offset in (1, 2, 3):
            await tb.expect_error(False, addr + offset)
            await tb.expect_error(True, addr + offset, 0xFFFFFFFF)
    assert await tb.read(REG.CONTROL) == 0
    assert await tb.read(REG.HT_PT_MIN) == 0
    assert await tb.read(REG.EVENT_TIMEOUT) == 80

    # partial write strobes on every writable kind
    for strb in (0x0, 0x1, 0x3, 0x7, 0xE, 0x8):
        await tb.expect_error(True, REG.CONTROL, 1, strb)
        await tb.expect_error(True, REG.HT_ETA_MAX, 5, strb)
        await tb.expect_error(True, REG.COUNTER_CLEAR, 0xFF, strb)
        for _, _, entries, _, present in tables:
            if present:
                await tb.expect_error(True, entries[-1][0], 0x123, strb)
    assert await tb.read(REG.CONTROL) == 0
    assert await tb.read(REG.HT_ETA_MAX) == 1024

    # strobes are ignored on reads
    rdata, slverr, _ = await tb.transfer(False, REG.ID, strb=0x5)
    assert not slverr and rdata == ID_VALUE

    # counter clear refused by strobes leaves the counter alone
    tb.plan(tb.edge + 3, events=0xFF)
    await tb.tick(4)
    await tb.expect_error(True, REG.COUNTER_CLEAR, 0xFF, 0x1)
    assert await tb.read(REG.COUNTER(5)) == 1

    # tables and configuration writes while CONFIG_ACTIVE is clear
    await tb.write(REG.CONTROL, 1)
    for _, _, entries, _, present in tables:
        if present:
            for addr, _ in (entries[0], entries[-1]):
                await tb.expect_error(False, addr)
                await tb.expect_error(True, addr, 0x42)
    for name in CONFIG_RESET:
        await tb.expect_error(True, getattr(REG, name), 7)
    assert await tb.read(REG.HT_PT_MIN) == 0

    # still refused while draining in configuration mode
    tb.plan(tb.edge + 2, open=1, run_open=1)
    await tb.tick(3)
    await tb.write(REG.CONTROL, 0)
    await tb.expect_error(True, REG.EDGE(3), 0x42)
    await tb.expect_error(True, REG.HT_PT_MIN, 7)
    assert await tb.read(REG.STATUS) == STATUS_EVENT_OPEN | STATUS_DRAINING
    assert not tb.requests


@cocotb.test()
async def test_tables(dut):
    tb = await start(dut)
    tables = table_list(tb.pileup, tb.residual)

    written = {}
    for name, table_id, entries, mask, present in tables:
        picks = [entries[0], entries[-1]] + random.sample(entries, 6)
        for addr, index in picks:
            if not present:
                await tb.expect_error(True, addr, 1)
                continue
            value = random.getrandbits(32)
            before = len(tb.requests)
            _, slverr, effect = await tb.transfer(True, addr, value)
            assert not slverr, f"{name} write to {addr:#06x} refused"
            assert tb.requests[before:] == [(effect, {"id": table_id, "we": 1, "re": 0,
                                                      "addr": index,
                                                      "wdata": value & 0xFFFFF})], \
                f"{name} write request {tb.requests[before:]}"
            written[addr] = (name, table_id, index, value & 0xFFFFF & mask)

    # read back through the owner, masked to the value bits
    for addr, (name, table_id, index, value) in written.items():
        before = len(tb.requests)
        rdata, slverr, effect = await tb.transfer(False, addr)
        assert not slverr
        assert tb.requests[before:] == [(effect, {"id": table_id, "we": 0, "re": 1,
                                                  "addr": index, "wdata": 0})], \
            f"{name} read request {tb.requests[before:]}"
        assert rdata == value, f"{name}[{index}] reads {rdata:#x}, expected {value:#x}"

    # run mode refuses, configuration mode after draining accepts again
    await tb.write(REG.CONTROL, 1)
    for addr in list(written)[:6]:
        await tb.expect_error(False, addr)
    await tb.write(REG.CONTROL, 0)
    await tb.wait_config_active()
    for addr, (name, _, index, value) in written.items():
        rdata = await tb.read(addr)
        assert rdata == value, f"{name}[{index}] reads {rdata:#x} after a run, expected {value:#x}"

    # edge 64 is the last mapped edge
    await tb.write(REG.EDGE(64), 0xFFF)
    assert await tb.read(REG.EDGE(64)) == 0xFFF


@cocotb.test()
async def test_apb_timing(dut):
    tb = await start(dut)
    clk = dut.clk_i

    # PREADY is low outside transfers
    for _ in range(3):
        await FallingEdge(clk)
        assert int(dut.pready_o.value) == 0
    await RisingEdge(clk)

    # a write takes effect at its first access edge
    start_edge = tb.edge
    task = cocotb.start_soon(tb.transfer(True, REG.HT_PT_MIN, 0x1234))
    await RisingEdge(clk)
    await FallingEdge(clk)
    assert tb.config()["ht_pt_min"] == 0, "write visible before its edge"
    await RisingEdge(clk)
    await FallingEdge(clk)
    assert tb.edge == start_edge + 2
    assert tb.config()["ht_pt_min"] == 0x1234, "write not visible after its edge"
    await task

    # back-to-back transfers with PSEL held high
    dut.psel_i.value = 1
    dut.pwrite_i.value = 0
    for addr, value in ((REG.ID, ID_VALUE), (REG.VERSION, VERSION_VALUE), (REG.HT_PT_MIN, 0x1234)):
        dut.paddr_i.value = addr
        dut.penable_i.value = 0
        await FallingEdge(clk)
        assert int(dut.pready_o.value) == 0
        await RisingEdge(clk)
        dut.penable_i.value = 1
        await FallingEdge(clk)
        assert int(dut.pready_o.value) == 0
        await RisingEdge(clk)
        await FallingEdge(clk)
        assert int(dut.pready_o.value) == 1
        assert int(dut.pslverr_o.value) == 0
        assert int(dut.prdata_o.value) == value
        await RisingEdge(clk)
    tb.drop_bus()
    await tb.tick()

    # a read returns the state just before its first access edge
    for open_edge, expected in ((-1, 0), (0, STATUS_EVENT_OPEN), (1, 0)):
        effect = tb.edge + 8
        tb.plan(effect + open_edge, open=1)
        tb.plan(effect + open_edge + 1, open=0)
        rdata, _, _ = await tb.transfer_at(effect, False, REG.STATUS)
        assert rdata == STATUS_CONFIG_ACTIVE | expected, \
            f"STATUS {rdata:#x} with the event open at offset {open_edge}"
        await tb.tick(2)

    # table requests exist only in the first access cycle
    tb.requests.clear()
    _, _, effect = await tb.transfer(True, REG.KNOT(2, 4), 0xBEEF)
    rdata, _, read_effect = await tb.transfer(False, REG.KNOT(2, 4))
    assert [edge for edge, _ in tb.requests] == [effect, read_effect]
    assert rdata == 0xBEEF

    # a read right after a write to the same entry sees the new value
    await tb.transfer(True, REG.COEF(9, 1, 2), 0xFFFFF)
    rdata, _, _ = await tb.transfer(False, REG.COEF(9, 1, 2))
    assert rdata == 0xFFFFF


@cocotb.test()
async def test_counters(dut):
    tb = await start(dut)

    # each class counts into its own counter, added one edge after the pulse
    for k in range(NUM_COUNTERS):
        pulse = tb.edge + 6
        tb.plan(pulse, events=1 << k)
        before, _, _ = await tb.transfer_at(pulse, False, REG.COUNTER(k))
        after, _, _ = await tb.transfer_at(pulse + 3, False, REG.COUNTER(k))
        assert (before, after) == (0, 1), f"counter {k} reads {before}, {after}"
        for other in range(NUM_COUNTERS):
            expected = 1 if other <= k else 0
            assert await tb.read(REG.COUNTER(other)) == expected, f"counter {other} after pulse {k}"

    # random pulse trains
    totals = [1] * NUM_COUNTERS
    edge = tb.edge + 2
    for offset in range(60):
        events = random.getrandbits(NUM_COUNTERS)
        tb.plan(edge + offset, events=events)
        for k in range(NUM_COUNTERS):
            totals[k] += (events >> k) & 1
    await tb.tick(62)
    for k in range(NUM_COUNTERS):
        assert await tb.read(REG.COUNTER(k)) == totals[k], f"counter {k} after a pulse train"

    # a clear meeting an increment leaves 1, other cleared counters go to 0
    clear_edge = tb.edge + 6
    tb.plan(clear_edge - 1, events=0b10100101)
    tb.plan(clear_edge, events=0b00000010)
    await tb.transfer_at(clear_edge, True, REG.COUNTER_CLEAR, 0b00001111)
    expected = [1, 1, 1, 0, totals[4], totals[5] + 1, totals[6], totals[7] + 1]
    for k in range(NUM_COUNTERS):
        assert await tb.read(REG.COUNTER(k)) == expected[k], f"counter {k} after a clear"

    # saturation
    await tb.write(REG.COUNTER_CLEAR, 0xFF)
    tb.deposit_counters([COUNTER_MAX - 1] * NUM_COUNTERS)
    assert await tb.read(REG.COUNTER(6)) == COUNTER_MAX - 1
    for _ in range(3):
        tb.plan(tb.edge + 2, events=0xFF)
        await tb.tick(3)
    for k in range(NUM_COUNTERS):
        assert await tb.read(REG.COUNTER(k)) == COUNTER_MAX, f"counter {k} did not saturate"
    clear_edge = tb.edge + 6
    tb.plan(clear_edge - 1, events=0x0F)
    await tb.transfer_at(clear_edge, True, REG.COUNTER_CLEAR, 0x33)
    expected = [1, 1, COUNTER_MAX, COUNTER_MAX, 0, 0, COUNTER_MAX, COUNTER_MAX]
    for k in range(NUM_COUNTERS):
        assert await tb.read(REG.COUNTER(k)) == expected[k], f"counter {k} after a saturated clear"

    # reset clears every counter
    await tb.reset()
    await tb.tick()
    for k in range(NUM_COUNTERS):
        assert await tb.read(REG.COUNTER(k)) == 0


def plan_event(tb, header, close, jets, mode_run=True):
    """Framer outputs for an event whose header and closing word are sampled at the given edges."""
    tb.plan(header + 1, open=1, run_open=int(mode_run))
    tb.plan(close + 1, open=0, run_open=0)
    if mode_run:
        for jet in jets:
            tb.plan(jet + FRAMER_LATENCY, run_beat=1)
        tb.plan(close + FRAMER_LATENCY, run_beat=1)


async def drain_case(tb, variant, offset):
    """Runs one run-mode event and reads STATUS at close + SUM_LATENCY + offset."""
    await tb.reset()
    await tb.tick()
    run_edge = await tb.write(REG.CONTROL, 1)
    header = run_edge + 4
    if variant == "jets":
        jets = [header + 1 + k for k in range(12)] + [header + 20]
        close = header + 22
    elif variant == "empty":
        jets = []
        close = header + 3
    else:
        jets = [header + 1, header + 2]
        close = header + 3
    plan_event(tb, header, close, jets)
    if variant == "late":
        await tb.until(close + 5)
    else:
        await tb.until(header + 1)
    config_edge = await tb.write(REG.CONTROL, 0)
    assert config_edge <= close + SUM_LATENCY - 3
    target = close + SUM_LATENCY + offset
    rdata, slverr, _ = await tb.transfer_at(target, False, REG.STATUS)
    assert not slverr
    return rdata


@cocotb.test()
async def test_config_active_drain(dut):
    tb = await start(dut)

    # RUN clears CONFIG_ACTIVE at once
    assert await tb.read(REG.STATUS) == STATUS_CONFIG_ACTIVE
    await tb.write(REG.CONTROL, 1)
    assert await tb.read(REG.STATUS) == 0
    assert tb.config()["run"] == 1

    # with nothing in flight it rises within 4 edges of the MODE=0 write
    for delay in range(3, 8):
        await tb.reset()
        await tb.tick()
        await tb.write(REG.CONTROL, 1)
        config_edge = await tb.write(REG.CONTROL, 0)
        assert tb.config()["run"] == 0
        rdata, _, _ = await tb.transfer_at(config_edge + delay, False, REG.STATUS)
        if delay >= 5:
            assert rdata & STATUS_CONFIG_ACTIVE, f"not active {delay} edges after the write"
        tb.dut._log.info("idle drain: STATUS %#x read %d edges after MODE=0", rdata, delay)

    # after a run-mode event it rises 1 to 4 edges after the summary leaves
    for variant in ("jets", "empty", "late", "short"):
        seen = []
        for offset in range(-3, 8):
            rdata = await drain_case(tb, variant, offset)
            active = rdata & STATUS_CONFIG_ACTIVE
            seen.append(int(bool(active)))
            # a read at edge x shows the state after edge x - 1
            if offset <= 1:
                assert not active, f"{variant}: active before the summary left (offset {offset})"
                assert rdata & STATUS_DRAINING or offset == 1, \
                    f"{variant}: not draining at offset {offset}"
            if offset >= 5:
                assert active, f"{variant}: not active 4 edges after the summary (offset {offset})"
                assert not rdata & STATUS_DRAINING
        assert seen == sorted(seen), f"{variant}: CONFIG_ACTIVE not monotonic {seen}"
        rise = seen.index(1) - 3 - 1
        tb.dut._log.info("%s: CONFIG_ACTIVE rose %d edges after the summary", variant, rise)


@cocotb.test()
async def test_mode_race(dut):
    """A MODE=0 write meets a run-mode header at the same edge."""
    tb = await start(dut)
    for tail in (0, 1):
        await tb.reset()
        await tb.tick()
        await tb.write(REG.CONTROL, 1)
        config_edge = tb.edge + 6
        header = config_edge
        close = header + 8 + tail
        plan_event(tb, header, close, [header + 1, header + 2, header + 5])
        await tb.transfer_at(config_edge, True, REG.CONTROL, 0)
        rdata, _, _ = await tb.transfer_at(config_edge + 3, False, REG.STATUS)
        assert not rdata & STATUS_CONFIG_ACTIVE, "CONFIG_ACTIVE rose under a racing header"
        assert rdata & STATUS_DRAINING
        await tb.expect_error(True, REG.EDGE(0), 1)
        rdata, _, _ = await tb.transfer_at(close + SUM_LATENCY + 1, False, REG.STATUS)
        assert not rdata & STATUS_CONFIG_ACTIVE, "CONFIG_ACTIVE rose before the summary left"
        rdata, _, _ = await tb.transfer_at(close + SUM_LATENCY + 5, False, REG.STATUS)
        assert rdata == STATUS_CONFIG_ACTIVE


@cocotb.test()
async def test_reset_during_transfer(dut):
    tb = await start(dut)

    async def interrupted(addr, data, cycle):
        """Starts a write and asserts reset in the given cycle of the transfer (0 setup)."""
        dut.psel_i.value = 1
        dut.pwrite_i.value = 1
        dut.paddr_i.value = addr
        dut.pwdata_i.value = data
        dut.pstrb_i.value = 0xF
        for step in range(3):
            if step == cycle:
                await FallingEdge(dut.clk_i)
                dut.rst_ni.value = 0
                await Timer(100, unit="ps")
                assert int(dut.pready_o.value) == 0
                assert int(dut.pslverr_o.value) == 0
                break
            await RisingEdge(dut.clk_i)
            dut.penable_i.value = 1
        # the master holds the access phase through reset, PREADY stays low
        dut.penable_i.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk_i)
            assert int(dut.pready_o.value) == 0, "PREADY high in reset"
        await RisingEdge(dut.clk_i)
        tb.drop_bus()
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    for cycle in (0, 1, 2):
        await tb.tick()
        await interrupted(REG.CONTROL, 1, cycle)
        await tb.tick()
        assert tb.config()["run"] == 0
        assert await tb.read(REG.CONTROL) == 0
        assert await tb.read(REG.STATUS) == STATUS_CONFIG_ACTIVE
        await interrupted(REG.RHO_LIMIT, 7, cycle)
        await tb.tick()
        assert await tb.read(REG.RHO_LIMIT) == 1024

    # a counter clear cut by reset, and reset clearing configuration
    await tb.write(REG.HT_PT_MIN, 99)
    await tb.write(REG.CONTROL, 1)
    await interrupted(REG.COUNTER_CLEAR, 0xFF, 1)
    await tb.tick()
    assert await tb.read(REG.HT_PT_MIN) == 0
    assert await tb.read(REG.CONTROL) == 0


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    tb = await start(dut)
    for write in (True, False):
        await tb.write(REG.HT_ETA_MAX, 5)
        dut.rst_ni.value = 0
        await tb.tick(3)
        # release just after an edge and put the setup phase in the next cycle
        dut.rst_ni.value = 1
        release = tb.edge
        tb.plan(release + 2, events=0x80)
        if write:
            rdata, slverr, effect = await tb.transfer(True, REG.HT_ETA_MAX, 0x3FF)
            assert not slverr
            assert await tb.read(REG.HT_ETA_MAX) == 0x3FF
        else:
            rdata, slverr, effect = await tb.transfer(False, REG.HT_ETA_MAX)
            assert not slverr and rdata == 1024
        assert effect == release + 2
        assert await tb.read(REG.COUNTER(7)) == 1
    before = len(tb.requests)
    await tb.reset()
    _, slverr, effect = await tb.transfer(True, REG.INV_WIDTH(5), 0x777)
    assert not slverr
    assert tb.requests[before:] == [(effect, {"id": IDS["invwidth"], "we": 1, "re": 0,
                                              "addr": 5, "wdata": 0x777})]


class RegisterModel:
    """Expected register state, with counters replayed edge by edge."""

    def __init__(self, tb):
        self.tb = tb
        self.config = {name: value for name, (value, _) in CONFIG_RESET.items()}
        self.mode = 0
        self.config_active = 1
        self.counters = [0] * NUM_COUNTERS
        self.clears = {}
        self.counted_to = tb.edge
        self.tables = {}

    def advance(self, edge):
        for e in range(self.counted_to + 1, edge + 1):
            events = self.tb.events_log.get(e, 0)
            clear = self.clears.pop(e, 0)
            for k in range(NUM_COUNTERS):
                hit = (events >> k) & 1
                if (clear >> k) & 1:
                    self.counters[k] = hit
                else:
                    self.counters[k] = min(COUNTER_MAX, self.counters[k] + hit)
        self.counted_to = max(self.counted_to, edge)


@cocotb.test()
async def test_random_traffic(dut):
    tb = await start(dut)
    model = RegisterModel(tb)
    tables = [t for t in table_list(tb.pileup, tb.residual) if t[4]]
    registers = ["ID", "VERSION", "BUILD_OPTIONS", "LATENCY", "CONTROL", "STATUS",
                 "COUNTER_CLEAR", *CONFIG_RESET]
    unmapped = unmapped_addresses(tb.pileup, tb.residual)
    planned = tb.edge + 1

    for _ in range(400):
        # keep framer pulses flowing a few cycles ahead
        while planned < tb.edge + 6:
            planned += 1
            if planned >= tb.edge + 2 and random.random() < 0.3:
                tb.plan(planned, events=random.getrandbits(NUM_COUNTERS))

        choice = random.random()
        write = random.random() < 0.5
        strb = 0xF if random.random() < 0.85 else random.randrange(15)
        data = random.getrandbits(32)
        table = None
        if choice < 0.35:
            name = random.choice(registers)
            addr = getattr(REG, name)
        elif choice < 0.55:
            name = "COUNTER"
            k = random.randrange(NUM_COUNTERS)
            addr = REG.COUNTER(k)
        elif choice < 0.9:
            table = random.choice(tables)
            addr, index = random.choice(table[2])
            name = table[0]
        else:
            name = None
            addr = random.choice(unmapped)
        misaligned = random.random() < 0.05
        if misaligned:
            addr += random.randrange(1, 4)
        if name == "CONTROL" and write and random.random() < 0.5:
            data = (data & ~1) | (1 - model.mode)

        # expected outcome, decided on the state before the access edge
        read_only = name in ("ID", "VERSION", "BUILD_OPTIONS", "LATENCY", "STATUS", "COUNTER")
        error = (name is None or misaligned or (write and strb != 0xF)
                 or (write and read_only)
                 or (table is not None and not model.config_active)
                 or (write and name in CONFIG_RESET and not model.config_active))

        rdata, slverr, effect = await tb.transfer(write, addr, data, strb)
        model.advance(effect - 1)
        assert slverr == error, f"{'write' if write else 'read'} {addr:#06x} PSLVERR {slverr}"

        expected = 0
        if not error and not write:
            if table is not None:
                expected = model.tables.get((table[1], index), 0) & table[3]
            elif name == "COUNTER":
                expected = model.counters[k]
            elif name in CONFIG_RESET:
                expected = model.config[name]
            else:
                expected = {
                    "ID": ID_VALUE, "VERSION": VERSION_VALUE,
                    "BUILD_OPTIONS": tb.pileup | (tb.residual << 1),
                    "LATENCY": 0x2B25, "CONTROL": model.mode,
                    "STATUS": model.config_active, "COUNTER_CLEAR": 0,
                }[name]
            assert rdata == expected, f"read {name} {addr:#06x}: {rdata:#x}, expected {expected:#x}"

        if not error and write:
            if table is not None:
                model.tables[(table[1], index)] = data & 0xFFFFF
            elif name in CONFIG_RESET:
                model.config[name] = data & CONFIG_RESET[name][1]
            elif name == "COUNTER_CLEAR":
                model.clears[effect] = data & 0xFF
            elif name == "CONTROL":
                model.mode = data & 1
                if model.mode:
                    model.config_active = 0
                else:
                    # no run-mode beat is in flight here, so it rises within four edges
                    await tb.tick(3)
                    model.config_active = 1

        cfg = tb.config()
        assert cfg["run"] == model.mode
        for reg_name, field in CONFIG_FIELDS.items():
            assert cfg[field] == model.config[reg_name]
