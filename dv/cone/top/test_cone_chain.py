import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from rjec_model import Config, S, Tables
from rjec_model.tables import COUNT_CRC, COUNT_LENGTH, COUNT_MISSING_TRAILER, COUNT_OVER_LENGTH, COUNT_STRAY
from regs import REGS
from scoreboard import Scoreboard
from tb import Record, Transfer

from cone.model.reference import Registers
from cone.top.cone_campaign_stream import load_registers, random_registers
from cone.top.cone_stimulus import EventSource, place
from cone.top.cone_tb import LATENCY, ConeBench
from edge_bench import value_of

EVENTS_PER_PHASE = 100
APB_TIMEOUT = 16
ENGINE_APB = ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot")
LINK_COUNTERS = {COUNT_STRAY: "stray", COUNT_MISSING_TRAILER: "missing trailer",
                 COUNT_OVER_LENGTH: "over-length", COUNT_LENGTH: "length", COUNT_CRC: "CRC"}


class EngineSide:
    """The calibration engine inside the chain: its own APB port and a record of its ports per edge.

    The record has the form that the engine's scoreboard reads, with the finder's jet stream as the
    engine's input."""

    def __init__(self, dut, bench):
        self.dut = dut
        self.bench = bench
        self.record = Record()
        self.violations = []
        self._pending = None

    @staticmethod
    def quiet(dut):
        for name in ENGINE_APB:
            getattr(dut, f"engine_apb_{name}_i").value = 0

    def start(self):
        cocotb.start_soon(self._sample())

    # SAMPLER
    async def _sample(self):
        dut, record = self.dut, self.record
        while True:
            await FallingEdge(dut.clk_i)
            edge = self.bench.edge + 1
            if record.first is None:
                record.first = edge
            record.last = edge
            if value_of(dut.rst_ni) != 1:
                record.resets.append(edge)
                if self._pending is not None:
                    self._pending.aborted = True
                    record.transfers.append(self._pending)
                    self._pending = None
                continue

            if value_of(dut.m_axis_jet_tvalid_o) == 1:
                record.inputs[edge] = (value_of(dut.m_axis_jet_tdata_o), value_of(dut.m_axis_jet_tlast_o))
            if value_of(dut.engine_m_axis_jet_tvalid_o):
                record.jets.append((edge, value_of(dut.engine_m_axis_jet_tdata_o),
                                    value_of(dut.engine_m_axis_jet_tuser_o),
                                    value_of(dut.engine_m_axis_jet_tlast_o)))
            if value_of(dut.engine_m_axis_sum_tvalid_o):
                record.summaries.append((edge, value_of(dut.engine_m_axis_sum_tdata_o)))
            self._sample_apb(edge)

    def _sample_apb(self, edge):
        dut = self.dut
        pending = self._pending
        if not value_of(dut.engine_apb_psel_i):
            return
        if not value_of(dut.engine_apb_penable_i):
            self._pending = Transfer(setup=edge, addr=value_of(dut.engine_apb_paddr_i),
                                     write=bool(value_of(dut.engine_apb_pwrite_i)),
                                     wdata=value_of(dut.engine_apb_pwdata_i),
                                     strb=value_of(dut.engine_apb_pstrb_i))
            return
        if pending is None:
            return
        if pending.access is None:
            pending.access = edge
        if not value_of(dut.engine_apb_pready_o):
            pending.waits += 1
            return
        pending.end = edge
        pending.pslverr = value_of(dut.engine_apb_pslverr_o)
        pending.prdata = value_of(dut.engine_apb_prdata_o)
        self.record.transfers.append(pending)
        self._pending = None

    # APB
    async def access(self, addr, write=False, data=0):
        """One transfer, started just after the current rising edge. Returns the seen Transfer."""
        dut = self.dut
        count = len(self.record.transfers)
        dut.engine_apb_psel_i.value = 1
        dut.engine_apb_penable_i.value = 0
        dut.engine_apb_pwrite_i.value = int(write)
        dut.engine_apb_paddr_i.value = addr
        dut.engine_apb_pwdata_i.value = data & 0xFFFFFFFF
        dut.engine_apb_pstrb_i.value = 0xF if write else 0
        await RisingEdge(dut.clk_i)
        dut.engine_apb_penable_i.value = 1
        for _ in range(APB_TIMEOUT):
            await FallingEdge(dut.clk_i)
            ready = value_of(dut.engine_apb_pready_o) == 1
            await RisingEdge(dut.clk_i)
            if ready:
                break
        else:
            raise AssertionError(f"engine: no PREADY within {APB_TIMEOUT} edges at 0x{addr:04x}")
        self.quiet(dut)
        await FallingEdge(dut.clk_i)
        await RisingEdge(dut.clk_i)
        return self.record.transfers[count]

    async def write_all(self, writes, what):
        await RisingEdge(self.dut.clk_i)
        for addr, value in writes:
            transfer = await self.access(addr, write=True, data=value)
            assert not transfer.pslverr, f"engine: {what} write to 0x{addr:04x} refused"

    async def read(self, addr):
        await RisingEdge(self.dut.clk_i)
        return (await self.access(addr)).prdata


@cocotb.test()
async def finder_into_engine(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    source = EventSource(rng)
    tables = Tables.random(rng)
    config = Config(rho_limit=rng.randrange(300, 4096), event_timeout=80)
    phases = [Registers(), random_registers(rng)]

    EngineSide.quiet(dut)
    bench = await ConeBench.create(dut, budget=60000 + 72 * EVENTS_PER_PHASE * len(phases))
    engine = EngineSide(dut, bench)
    engine.start()

    # ENGINE SET-UP
    await engine.write_all(tables.apb_writes(pileup=True, residual=True), "table")
    await engine.write_all(config.apb_writes(), "configuration")
    await engine.write_all([(REGS.CONTROL, REGS.CONTROL_MODE_RUN)], "CONTROL")
    bench.log.info("engine: tables, %s and RUN mode loaded by edge %d", config, bench.edge)

    # FINDER TRAFFIC
    for phase, registers in enumerate(phases):
        bench.log.info("phase %d: %s", phase, registers)
        await load_registers(bench, registers)
        items = []
        for _ in range(EVENTS_PER_PHASE):
            items += place(source.event(rng.randint(0, 64), clustered=rng.random() < 0.8), rng)
        await bench.play(items)
        await bench.drain(LATENCY + S + 100)

    # BOTH MODELS
    problems = []
    engine_counters = [await engine.read(REGS.COUNTER(k)) for k in range(REGS.NUM_COUNTERS)]
    try:
        result = await bench.finish(drain=False)
    except AssertionError as error:
        problems.append(f"finder against its model: {error}")
        result = bench.result
    await bench.cycles(4)
    problems += [f"engine: {line}" for line in engine.violations]
    problems += [f"engine against its model: {line}" for line in Scoreboard(engine.record, 1, 1).compare()]

    # LINK
    for k, name in LINK_COUNTERS.items():
        if engine_counters[k]:
            problems.append(f"engine counted {engine_counters[k]} {name} faults on the finder's jet records")
    searched = sum(1 for event in result.events if event["fate"] == "searched")
    records = sum(1 for _, _, _, last in bench.jet_words if last)
    ends = sum(1 for _, tdata, _, last in engine.record.jets if last)
    bench.log.info("finder: %d events searched, %d jet records; engine: %d inputs, %d end beats, "
                   "%d summaries, counters %s", searched, records, len(engine.record.inputs), ends,
                   len(engine.record.summaries), engine_counters)
    if ends != records:
        problems.append(f"{records} jet records sent, the engine closed {ends} events")

    for line in problems[:40]:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
