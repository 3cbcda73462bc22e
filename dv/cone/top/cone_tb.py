"""Testbench of rjec_cone_top: drives the ports, records every edge and compares with the model.

A test builds the bench, drives it and ends with finish():

    bench = await ConeBench.create(dut, budget=20000)
    start = await bench.play(items)                 # one (tdata, tlast) or None per edge
    await bench.write(REG["JET_LIMIT"], 4)          # or bench.access(..., setup=edge) for exact edges
    await bench.reset(hold=3, first=edge)           # rst_ni sampled low at edges first..first+hold-1
    result = await bench.finish()                   # drain, read the counters, compare

Edges are numbered from the first rising edge of clk_i. play() and access() take the edge at which
their first word or setup phase is sampled, and play_soon() runs a stream beside other traffic.
finish() passes everything seen at the input ports to cone.model.reference.simulate and fails the
test on the first differences of any output word or its edge, APB response or counter. The model's
result stays in bench.result for checks of the scenario itself.
"""
import logging
import pickle

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, Lock, RisingEdge, Timer
from cocotb.utils import get_sim_time

from edge_bench import PERIOD_PS, ApbPortSampler, EdgeTiming, value_of

from cone.model.reference import Inputs, simulate
from cone.top.cone_stimulus import describe_jet_stream, describe_tau_stream

LATENCY = 150
APB_TIMEOUT = 16

REG = {
    "ID": 0x000, "VERSION": 0x004, "LATENCY": 0x008, "COUNTER_CLEAR": 0x00C,
    "JET_RADIUS2": 0x010, "JET_SEED_PT": 0x014, "JET_LIMIT": 0x018, "JET_AREA": 0x01C,
    "TAU_SEED_PT": 0x020, "TAU_SIGNAL_RADIUS2": 0x024, "TAU_ISOLATION_RADIUS2": 0x028,
    "TAU_LIMIT": 0x02C,
}
COUNTERS = 6
REG.update({f"COUNTER{k}": 0x040 + 4 * k for k in range(COUNTERS)})
NAMES = {addr: name for name, addr in REG.items()}

RESET_VALUES = {
    "ID": 0x434F4E45, "VERSION": 0x00010000, "LATENCY": 0x00429696, "COUNTER_CLEAR": 0,
    "JET_RADIUS2": 10486, "JET_SEED_PT": 8, "JET_LIMIT": 16, "JET_AREA": 32, "TAU_SEED_PT": 8,
    "TAU_SIGNAL_RADIUS2": 656, "TAU_ISOLATION_RADIUS2": 10486, "TAU_LIMIT": 8,
}
RESET_VALUES.update({f"COUNTER{k}": 0 for k in range(COUNTERS)})

COUNTER_NAMES = ("stray", "missing trailer", "over-length", "length", "CRC", "overrun")
APB_SIGNALS = ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot")
SHOWN = 12


def register_name(addr):
    return NAMES.get(addr, f"0x{addr:03x}") if addr is not None else "unknown address"


class ConeBench(EdgeTiming, ApbPortSampler):
    register_names = NAMES

    def __init__(self, dut, budget):
        self.dut = dut
        self.budget = budget
        self.log = logging.getLogger("cocotb.cone")
        self.transfers = []       # (edge, tdata, tlast)
        self.resets = []          # edges with rst_ni sampled low
        self.jet_words = []       # (edge, tdata, tuser, tlast)
        self.tau_words = []
        self.accesses = []
        self.violations = []
        self.final_counters = None
        self.result = None
        self.first = None
        self.last = None
        self._pending = None
        self._t0 = None
        self._apb_lock = Lock()

    # START
    @classmethod
    async def create(cls, dut, budget, hold=4):
        bench = cls(dut, budget)
        await bench._start(hold)
        return bench

    async def _start(self, hold):
        dut = self.dut

        # Reset and clock are set before the first evaluation, so that the random start state
        # never sees a rising edge with reset released.
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        dut.s_axis_cand_tvalid_i.value = 0
        dut.s_axis_cand_tdata_i.value = 0
        dut.s_axis_cand_tlast_i.value = 0
        for name in APB_SIGNALS:
            getattr(dut, f"apb_{name}_i").value = 0
        await Timer(PERIOD_PS // 4, "ps")

        self._t0 = get_sim_time("ps")
        Clock(dut.clk_i, PERIOD_PS, "ps").start(start_high=True)
        cocotb.start_soon(self._sample())
        cocotb.start_soon(self._watchdog())

        await ClockCycles(dut.clk_i, hold)
        await Timer(PERIOD_PS // 8, "ps")
        dut.rst_ni.value = 1

    # SAMPLER
    async def _sample(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            edge = self.edge + 1
            if self.first is None:
                self.first = edge
            self.last = edge

            if value_of(dut.rst_ni) != 1:
                self.resets.append(edge)
                self._sample_in_reset(edge)
                continue

            if value_of(dut.s_axis_cand_tvalid_i) == 1:
                self.transfers.append((edge, value_of(dut.s_axis_cand_tdata_i),
                                       value_of(dut.s_axis_cand_tlast_i)))
            self._sample_stream(edge, "jet", self.jet_words)
            self._sample_stream(edge, "tau", self.tau_words)
            self._sample_apb(edge)

    def _sample_stream(self, edge, stream, words):
        dut = self.dut
        valid = value_of(getattr(dut, f"m_axis_{stream}_tvalid_o"))
        if valid is None:
            self.violation(edge, f"m_axis_{stream}_tvalid_o unknown")
        elif valid:
            word = (edge, value_of(getattr(dut, f"m_axis_{stream}_tdata_o")),
                    value_of(getattr(dut, f"m_axis_{stream}_tuser_o")),
                    value_of(getattr(dut, f"m_axis_{stream}_tlast_o")))
            if None in word:
                self.violation(edge, f"m_axis_{stream} word with unknown bits")
            words.append(word)

    def _sample_in_reset(self, edge):
        dut = self.dut
        if value_of(dut.m_axis_jet_tvalid_o) != 0 or value_of(dut.m_axis_tau_tvalid_o) != 0:
            self.violation(edge, "output TVALID not low in reset")
        if value_of(dut.apb_pready_o) != 0:
            self.violation(edge, "PREADY not low in reset")
        self._cut_pending()

    def violation(self, edge, text):
        message = f"edge {edge}: {text}"
        if len(self.violations) < 40:
            self.log.error(message)
        self.violations.append(message)

    # INPUT STREAM
    def drive(self, item):
        dut = self.dut
        if item is None:
            dut.s_axis_cand_tvalid_i.value = 0
        else:
            dut.s_axis_cand_tvalid_i.value = 1
            dut.s_axis_cand_tdata_i.value = item[0]
            dut.s_axis_cand_tlast_i.value = int(item[1])

    async def play(self, items, start=None):
        """Drives one item per edge from edge start, None for TVALID low. Returns start."""
        if start is None:
            start = self.next_edge()
        await self.at(start)
        for index, item in enumerate(items):
            if index:
                await RisingEdge(self.dut.clk_i)
            self.drive(item)
        await RisingEdge(self.dut.clk_i)
        self.drive(None)
        return start

    def play_soon(self, items, start):
        return cocotb.start_soon(self.play(items, start))

    # APB
    async def access(self, addr, write=False, data=0, strb=None, setup=None, prot=0):
        """One transfer with its setup phase sampled at edge setup (the next free edge without it).

        Returns the Access, or None when a reset cut it off."""
        dut = self.dut
        async with self._apb_lock:
            await self.at(self.next_edge() if setup is None else setup)
            count = len(self.accesses)
            dut.apb_psel_i.value = 1
            dut.apb_penable_i.value = 0
            dut.apb_pwrite_i.value = int(write)
            dut.apb_paddr_i.value = addr
            dut.apb_pwdata_i.value = data & 0xFFFFFFFF if write else 0
            dut.apb_pstrb_i.value = (0xF if write else 0) if strb is None else strb
            dut.apb_pprot_i.value = prot
            await FallingEdge(dut.clk_i)
            cut = value_of(dut.rst_ni) != 1
            await RisingEdge(dut.clk_i)

            if not cut:
                dut.apb_penable_i.value = 1
                for _ in range(APB_TIMEOUT):
                    await FallingEdge(dut.clk_i)
                    cut = value_of(dut.rst_ni) != 1
                    answered = cut or value_of(dut.apb_pready_o) == 1
                    await RisingEdge(dut.clk_i)
                    if answered:
                        break
                else:
                    raise AssertionError(f"no PREADY within {APB_TIMEOUT} edges for "
                                         f"{register_name(addr)}")
            for name in APB_SIGNALS:
                getattr(dut, f"apb_{name}_i").value = 0

            # The sampler runs at the falling edge, so its record of this transfer is complete.
            if cut:
                return None
            return self.accesses[count]

    async def read(self, addr):
        transfer = await self.access(addr)
        return transfer.prdata

    async def write(self, addr, value, strb=0xF):
        return await self.access(addr, write=True, data=value, strb=strb)

    async def read_counters(self):
        return [await self.read(REG[f"COUNTER{k}"]) for k in range(COUNTERS)]

    async def drain(self, count=None):
        """Waits until every record of the traffic so far has left."""
        await self.cycles(LATENCY + 80 if count is None else count)

    # CHECK
    def inputs(self):
        resets = []
        for edge in self.resets:
            if resets and resets[-1][1] == edge:
                resets[-1][1] = edge + 1
            else:
                resets.append([edge, edge + 1])
        reset_edges = set(self.resets)
        apb = [(t.access, t.write, t.addr, t.wdata, t.strb) for t in self.accesses
               if t.access is not None and t.access not in reset_edges]
        return Inputs(transfers=list(self.transfers), apb=apb,
                      resets=[tuple(span) for span in resets])

    async def finish(self, drain=True):
        if drain:
            await self.drain()
        self.final_counters = await self.read_counters()
        await self.cycles(2)
        return self.check()

    def check(self):
        inputs = self.inputs()
        self.result = result = simulate(inputs, self.last)
        problems = list(self.violations)
        problems += compare_stream("m_axis_jet", result.jet_words, self.jet_words, describe_jet_stream)
        problems += compare_stream("m_axis_tau", result.tau_words, self.tau_words, describe_tau_stream)
        problems += self.compare_apb(result.apb)
        if self.final_counters is not None and list(result.counters) != list(self.final_counters):
            problems.append("counters at the end: " + "; ".join(
                f"{name} expected {want} seen {got}"
                for name, want, got in zip(COUNTER_NAMES, result.counters, self.final_counters)))

        if problems:
            # The inputs are kept so that the model can be run on them outside the simulator.
            with open("cone_inputs.pickle", "wb") as out:
                pickle.dump((inputs, self.last), out)
            for line in problems[:SHOWN]:
                self.log.error(line)
            raise AssertionError(f"{len(problems)} differences, first: {problems[0]}")
        self.log.info("matched %d jet words, %d tau words, %d APB transfers over %d edges",
                      len(self.jet_words), len(self.tau_words), len(self.accesses), self.last)
        return result

    def compare_apb(self, expected):
        reset_edges = set(self.resets)
        seen = [t for t in self.accesses if t.access is not None and t.access not in reset_edges]
        problems = []
        if len(expected) != len(seen):
            problems.append(f"model answered {len(expected)} APB transfers, {len(seen)} were made")
        for transfer, (edge, prdata, pslverr) in zip(seen, expected):
            if prdata is None:
                if not transfer.cut:
                    problems.append(f"{transfer!r}: answered at edge {transfer.end}, expected no "
                                    "answer because of reset")
                continue
            if transfer.cut:
                problems.append(f"{transfer!r}: not answered, expected PRDATA 0x{prdata:08x} "
                                f"PSLVERR {pslverr} at edge {edge}")
                continue
            if edge != transfer.end:
                problems.append(f"{transfer!r}: expected PREADY at edge {edge}, seen at edge "
                                f"{transfer.end}")
            if (transfer.prdata, transfer.pslverr) != (prdata, pslverr):
                problems.append(f"{transfer!r}: expected PRDATA 0x{prdata:08x} PSLVERR {pslverr}, "
                                f"seen PRDATA 0x{transfer.prdata:08x} PSLVERR {transfer.pslverr}")
        return problems


def split_records(words):
    """Words of one stream grouped into records, each ending with TLAST."""
    records, current = [], []
    for word in words:
        current.append(word)
        if word[3]:
            records.append(current)
            current = []
    return records


def compare_stream(stream, expected, seen, decode):
    """Every word and its edge. Returns one readable entry per differing edge."""
    want = {word[0]: word for word in expected}
    got = {word[0]: word for word in seen}
    problems = []
    for edge in sorted(set(want) | set(got)):
        if want.get(edge) == got.get(edge):
            continue
        problems.append(describe_difference(stream, edge, want.get(edge), got.get(edge), decode))
    if problems:
        problems.insert(0, f"{stream}: {len(problems)} edges differ, {len(expected)} words "
                           f"expected, {len(seen)} seen")
    return problems


def describe_difference(stream, edge, expected, seen, decode):
    def fields(word):
        if word is None:
            return {}
        _, tdata, tuser, tlast = word
        values = {"tuser": tuser, "tlast": tlast}
        values.update(decode(tdata) if tdata is not None else {"tdata": None})
        return values

    if expected is None:
        return f"{stream} edge {edge}: unexpected word {fields(seen)}"
    if seen is None:
        return f"{stream} edge {edge}: missing word {fields(expected)}"
    want, got = fields(expected), fields(seen)
    lines = [f"{stream} edge {edge}: word differs"]
    for key in want:
        marker = "  " if want[key] == got.get(key) else "!="
        lines.append(f"  {marker} {key:<12} expected {want[key]!s:<12} seen {got.get(key)}")
    return "\n".join(lines)
