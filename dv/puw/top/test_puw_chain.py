import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from rjec_model import Config, S, Tables
from rjec_model.tables import COUNT_CRC, COUNT_LENGTH, COUNT_MISSING_TRAILER, COUNT_OVER_LENGTH, COUNT_STRAY
from regs import REGS
from scoreboard import Scoreboard

from cone.model.reference import Inputs as ConeInputs
from cone.model.reference import simulate as cone_simulate
from cone.top.cone_stimulus import describe_jet_stream, describe_tau_stream
from cone.top.cone_tb import COUNTER_NAMES as CONE_COUNTER_NAMES
from cone.top.cone_tb import COUNTERS as CONE_COUNTERS
from cone.top.cone_tb import LATENCY as CONE_LATENCY
from cone.top.cone_tb import REG as CONE_REG
from cone.top.cone_tb import compare_stream, split_records, value_of
from cone.top.test_cone_chain import EngineSide
from puw.model.arithmetic import Registers
from puw.model.events import random_registers, random_stream
from puw.top.puw_stimulus import LATENCY, items_of
from puw.top.puw_tb import REG, PuwBench

# RJEC_CHAIN_EVENTS shortens the chain, as the coverage run does.
EVENTS_PER_PHASE = int(os.environ.get("RJEC_CHAIN_EVENTS", 100))
APB_TIMEOUT = 16
CONE_APB = ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot")
LINK_COUNTERS = {COUNT_STRAY: "stray", COUNT_MISSING_TRAILER: "missing trailer",
                 COUNT_OVER_LENGTH: "over-length", COUNT_LENGTH: "length", COUNT_CRC: "CRC"}


class ConeSide:
    """The cone finder inside the chain: its input is the weighting unit's candidate stream, and
    its own APB port is used for counter reads only."""

    def __init__(self, dut, bench):
        self.dut = dut
        self.bench = bench
        self.jet_words = []
        self.tau_words = []
        self.reads = []           # (access edge, address, prdata, pslverr)
        self.last = None

    @staticmethod
    def quiet(dut):
        for name in CONE_APB:
            getattr(dut, f"cone_apb_{name}_i").value = 0

    def start(self):
        cocotb.start_soon(self._sample())

    async def _sample(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            edge = self.bench.edge + 1
            self.last = edge
            if value_of(dut.rst_ni) != 1:
                continue
            for stream, words in (("jet", self.jet_words), ("tau", self.tau_words)):
                if value_of(getattr(dut, f"m_axis_{stream}_tvalid_o")):
                    words.append((edge, value_of(getattr(dut, f"m_axis_{stream}_tdata_o")),
                                  value_of(getattr(dut, f"m_axis_{stream}_tuser_o")),
                                  value_of(getattr(dut, f"m_axis_{stream}_tlast_o"))))

    async def read(self, addr):
        """One read with its setup phase at the next edge, its answer recorded for the model."""
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.cone_apb_psel_i.value = 1
        dut.cone_apb_penable_i.value = 0
        dut.cone_apb_pwrite_i.value = 0
        dut.cone_apb_paddr_i.value = addr
        await RisingEdge(dut.clk_i)
        dut.cone_apb_penable_i.value = 1
        access = self.bench.edge + 1
        for _ in range(APB_TIMEOUT):
            await FallingEdge(dut.clk_i)
            ready = value_of(dut.cone_apb_pready_o) == 1
            answer = (access, addr, value_of(dut.cone_apb_prdata_o), value_of(dut.cone_apb_pslverr_o))
            await RisingEdge(dut.clk_i)
            if ready:
                break
        else:
            raise AssertionError(f"cone finder: no PREADY within {APB_TIMEOUT} edges at 0x{addr:03x}")
        self.quiet(dut)
        self.reads.append(answer)
        return answer[2]

    def check(self, puw_bench):
        """The finder's records against its model, which sees the weighting unit's output words
        as its input."""
        transfers = [(edge, tdata, tlast) for edge, tdata, _, tlast in puw_bench.cand_words]
        resets = puw_bench.inputs().resets
        apb = [(access, 0, addr, 0, 0) for access, addr, _, _ in self.reads]
        result = cone_simulate(ConeInputs(transfers=transfers, apb=apb, resets=resets), self.last)
        problems = compare_stream("m_axis_jet", result.jet_words, self.jet_words, describe_jet_stream)
        problems += compare_stream("m_axis_tau", result.tau_words, self.tau_words, describe_tau_stream)
        for (access, addr, prdata, pslverr), (edge, want, want_error) in zip(self.reads, result.apb):
            if (edge, prdata, pslverr) != (access + 1, want, want_error):
                problems.append(f"cone finder read of 0x{addr:03x} at edge {access}: PRDATA {prdata} "
                                f"PSLVERR {pslverr}, expected {want} {want_error} at edge {edge}")
        return result, problems


@cocotb.test()
async def weighting_into_finder_into_engine(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    tables = Tables.random(rng)
    config = Config(rho_limit=rng.randrange(300, 4096), event_timeout=80)
    phases = [Registers(), random_registers(rng)]

    EngineSide.quiet(dut)
    ConeSide.quiet(dut)
    bench = await PuwBench.create(dut, budget=60000 + 100 * EVENTS_PER_PHASE * len(phases))
    engine = EngineSide(dut, bench)
    engine.start()
    cone = ConeSide(dut, bench)
    cone.start()

    # ENGINE SET-UP
    await engine.write_all(tables.apb_writes(pileup=True, residual=True), "table")
    await engine.write_all(config.apb_writes(), "configuration")
    await engine.write_all([(REGS.CONTROL, REGS.CONTROL_MODE_RUN)], "CONTROL")
    bench.log.info("engine: tables, %s and RUN mode loaded by edge %d", config, bench.edge)

    # WEIGHTING UNIT TRAFFIC
    # Events from the model's generator, one per slot of at least 73 edges, so that the finder
    # takes every one of them.
    for phase, registers in enumerate(phases):
        bench.log.info("phase %d: %s", phase, registers)
        for name in registers.names():
            transfer = await bench.write(REG[name.upper()], getattr(registers, name))
            assert transfer.pslverr == 0, f"write of {name} refused"
        inputs, _, _ = random_stream(rng, EVENTS_PER_PHASE, gap=(1, 12))
        await bench.play(items_of(inputs))
        await bench.drain(LATENCY + CONE_LATENCY + S + 100)

    # THREE MODELS
    problems = []
    engine_counters = [await engine.read(REGS.COUNTER(k)) for k in range(REGS.NUM_COUNTERS)]
    cone_counters = [await cone.read(CONE_REG[f"COUNTER{k}"]) for k in range(CONE_COUNTERS)]
    try:
        await bench.finish(drain=False)
    except AssertionError as error:
        problems.append(f"weighting unit against its model: {error}")
    await bench.cycles(4)
    cone_result, found = cone.check(bench)
    problems += [f"cone finder against its model: {line}" for line in found[:20]]
    problems += [f"engine: {line}" for line in engine.violations]
    problems += [f"engine against its model: {line}" for line in Scoreboard(engine.record, 1, 1).compare()]

    # LINKS
    if any(cone_counters):
        problems.append("cone finder counted faults on the weighting unit's output: " + ", ".join(
            f"{name} {value}" for name, value in zip(CONE_COUNTER_NAMES, cone_counters) if value))
    for k, name in LINK_COUNTERS.items():
        if engine_counters[k]:
            problems.append(f"engine counted {engine_counters[k]} {name} faults on the finder's jet records")
    weighted = len(split_records(bench.cand_words))
    searched = sum(1 for event in cone_result.events if event["fate"] == "searched")
    records = sum(1 for _, _, _, last in cone.jet_words if last)
    ends = sum(1 for _, _, _, last in engine.record.jets if last)
    bench.log.info("weighting unit: %d output events, %d candidate words; finder: %d searched, "
                   "%d jet records; engine: %d end beats, %d summaries", weighted,
                   len(bench.cand_words), searched, records, ends, len(engine.record.summaries))
    if not weighted == searched == records == ends == EVENTS_PER_PHASE * len(phases):
        problems.append(f"events lost along the chain: {weighted} weighted, {searched} searched, "
                        f"{records} jet records, {ends} engine events")

    for line in problems[:40]:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
