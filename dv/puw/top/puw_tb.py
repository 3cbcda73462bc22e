"""Testbench of rjec_puw_top: drives the ports, records every edge and compares with the model.

A test builds the bench, drives it and ends with finish():

    bench = await PuwBench.create(dut, budget=20000)
    start = await bench.play(items)                 # one (tdata, tlast) or None per edge
    await bench.send(frames)                        # whole events through the stream source
    await bench.write(REG["CENTRAL_CUT"], 0)        # or bench.access(..., setup=edge) for exact edges
    await bench.reset(hold=3, first=edge)           # rst_ni sampled low at edges first..first+hold-1
    result = await bench.finish()                   # drain, read the counters, compare

finish() passes everything seen at the input ports to the reference model and fails the test on
the first differences of any output word or its edge, APB response or counter.
"""
import bisect
import logging
import pickle

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, Lock, RisingEdge, Timer
from cocotb.utils import get_sim_time

from edge_bench import PERIOD_PS, ApbPortSampler, EdgeTiming, value_of
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamMonitor, AxiStreamSource

from cone.top.cone_tb import compare_stream, split_records
from puw.model.reference import Inputs, simulate
from puw.top.puw_stimulus import (DECISION, LATENCY, describe_cand_stream, describe_vertex,
                                  kind_of)

APB_TIMEOUT = 16
MASK64 = (1 << 64) - 1

REG = {
    "ID": 0x000, "VERSION": 0x004, "LATENCY": 0x008, "COUNTER_CLEAR": 0x00C,
    "VERTEX_WINDOW": 0x010, "RMIN2": 0x014, "R02": 0x018, "REGION_EDGE": 0x01C,
    "CENTRAL_A0": 0x020, "CENTRAL_A": 0x024, "CENTRAL_P0": 0x028, "CENTRAL_B": 0x02C,
    "CENTRAL_CUT": 0x030,
    "FORWARD_A0": 0x040, "FORWARD_A": 0x044, "FORWARD_P0": 0x048, "FORWARD_B": 0x04C,
    "FORWARD_CUT": 0x050,
}
COUNTERS = 5
REG.update({f"COUNTER{k}": 0x080 + 4 * k for k in range(COUNTERS)})
NAMES = {addr: name for name, addr in REG.items()}

RESET_VALUES = {
    "ID": 0x50555720, "VERSION": 0x00010000, "LATENCY": 0x00005470, "COUNTER_CLEAR": 0,
    "VERTEX_WINDOW": 20, "RMIN2": 7, "R02": 5898, "REGION_EDGE": 614,
    "CENTRAL_A0": 640, "CENTRAL_A": 512, "CENTRAL_P0": 8, "CENTRAL_B": 256, "CENTRAL_CUT": 4,
    "FORWARD_A0": 768, "FORWARD_A": 384, "FORWARD_P0": 8, "FORWARD_B": 256, "FORWARD_CUT": 8,
}
RESET_VALUES.update({f"COUNTER{k}": 0 for k in range(COUNTERS)})
FIELD_MASKS = {
    "VERTEX_WINDOW": 0x3FF, "RMIN2": 0xFFFF, "R02": 0xFFFF, "REGION_EDGE": 0x7FF,
    "CENTRAL_A0": 0x7FF, "CENTRAL_A": 0xFFFF, "CENTRAL_P0": 0xFFFF, "CENTRAL_B": 0xFFFF,
    "CENTRAL_CUT": 0xFFFF,
    "FORWARD_A0": 0x7FF, "FORWARD_A": 0xFFFF, "FORWARD_P0": 0xFFFF, "FORWARD_B": 0xFFFF,
    "FORWARD_CUT": 0xFFFF,
}

STRAY, MISSING_TRAILER, OVER_LENGTH, LENGTH, CRC = range(COUNTERS)
COUNTER_NAMES = ("stray", "missing trailer", "over-length", "length", "CRC")
APB_SIGNALS = ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot")
SHOWN = 12


def register_name(addr):
    return NAMES.get(addr, f"0x{addr:03x}") if addr is not None else "unknown address"


def counts(**values):
    names = ("stray", "missing", "over_length", "length", "crc")
    unknown = set(values) - set(names)
    if unknown:
        raise ValueError(f"no counter {unknown}")
    return [values.get(name, 0) for name in names]


# STREAM BUSES
class CandidateInputBus(AxiStreamBus):
    _signals = {"tdata": "s_axis_cand_tdata_i"}
    _optional_signals = {"tvalid": "s_axis_cand_tvalid_i", "tlast": "s_axis_cand_tlast_i"}


class CandidateOutputBus(AxiStreamBus):
    _signals = {"tdata": "m_axis_cand_tdata_o"}
    _optional_signals = {"tvalid": "m_axis_cand_tvalid_o", "tlast": "m_axis_cand_tlast_o",
                         "tuser": "m_axis_cand_tuser_o"}


class VertexOutputBus(AxiStreamBus):
    _signals = {"tdata": "m_axis_vtx_tdata_o"}
    _optional_signals = {"tvalid": "m_axis_vtx_tvalid_o", "tlast": "m_axis_vtx_tlast_o",
                         "tuser": "m_axis_vtx_tuser_o"}


class PuwBench(EdgeTiming, ApbPortSampler):
    register_names = NAMES

    def __init__(self, dut, budget):
        self.dut = dut
        self.budget = budget
        self.log = logging.getLogger("cocotb.puw")
        self.transfers = []       # (edge, tdata, tlast)
        self.resets = []          # edges with rst_ni sampled low
        self.cand_words = []      # (edge, tdata, tuser, tlast)
        self.vtx_words = []
        self.accesses = []
        self.violations = []
        self.final_counters = None
        self.result = None
        self.first = None
        self.last = None
        self.source = None
        self.monitors = {}
        self.apb = None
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

        self.source = AxiStreamSource(CandidateInputBus(dut), dut.clk_i)
        self.source.log.setLevel(logging.WARNING)
        bus = ApbBus(dut, None,
                     signals={"psel": "apb_psel_i", "pwrite": "apb_pwrite_i", "paddr": "apb_paddr_i",
                              "pwdata": "apb_pwdata_i", "pready": "apb_pready_o",
                              "prdata": "apb_prdata_o"},
                     optional_signals={"penable": "apb_penable_i", "pstrb": "apb_pstrb_i",
                                       "pprot": "apb_pprot_i", "pslverr": "apb_pslverr_o"})
        self.apb = ApbMaster(bus, dut.clk_i, timeout_max=APB_TIMEOUT)
        self.apb.log.setLevel(logging.WARNING)
        self.apb.return_int = True
        # The sampler checks every answer against the model with the register's name, so the
        # master's own PSLVERR check, which raises inside its task, is turned off.
        self.apb.pslverr_present = False

        await ClockCycles(dut.clk_i, hold)
        await Timer(PERIOD_PS // 8, "ps")
        dut.rst_ni.value = 1

        # The monitors watch rst_ni for its edges only, so they start after the first release and
        # drop a frame that a later reset cuts. Before it the outputs come from the random start
        # state, which only the sampler ignores.
        self.monitors = {
            "m_axis_cand": AxiStreamMonitor(CandidateOutputBus(dut), dut.clk_i, dut.rst_ni,
                                            reset_active_level=False, byte_lanes=1),
            "m_axis_vtx": AxiStreamMonitor(VertexOutputBus(dut), dut.clk_i, dut.rst_ni,
                                           reset_active_level=False, byte_lanes=1)}
        for monitor in self.monitors.values():
            monitor.log.setLevel(logging.WARNING)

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
            after_reset = bool(self.resets) and self.resets[-1] == edge - 1
            self._sample_stream(edge, "m_axis_cand", self.cand_words, after_reset)
            self._sample_stream(edge, "m_axis_vtx", self.vtx_words, after_reset)
            self._sample_apb(edge)

    def _sample_stream(self, edge, stream, words, after_reset):
        dut = self.dut
        valid = value_of(getattr(dut, f"{stream}_tvalid_o"))
        if valid is None:
            self.violation(edge, f"{stream}_tvalid_o unknown")
        elif valid:
            word = (edge, value_of(getattr(dut, f"{stream}_tdata_o")),
                    value_of(getattr(dut, f"{stream}_tuser_o")),
                    value_of(getattr(dut, f"{stream}_tlast_o")))
            if None in word:
                self.violation(edge, f"{stream} word with unknown bits")
            if after_reset:
                self.violation(edge, f"{stream}_tvalid_o high in the first cycle after reset")
            words.append(word)

    def _sample_in_reset(self, edge):
        dut = self.dut
        if value_of(dut.m_axis_cand_tvalid_o) != 0 or value_of(dut.m_axis_vtx_tvalid_o) != 0:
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
        if not self.source.idle():
            raise RuntimeError("play() while the stream source is sending")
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

    async def send(self, events, pauses=None):
        """Sends whole events through the stream source, each a list of words whose last one is
        the trailer. pauses is a generator of TVALID-low requests, one per edge."""
        if pauses is not None:
            self.source.set_pause_generator(pauses)
        for words in events:
            data = b"".join((word & MASK64).to_bytes(8, "little") for word in words)
            await self.source.send(AxiStreamFrame(data))
        await self.source.wait()
        if pauses is not None:
            self.source.clear_pause_generator()
        await RisingEdge(self.dut.clk_i)

    # APB
    async def access(self, addr, write=False, data=0, strb=None, setup=None, prot=0):
        """One transfer driven on the ports, with its setup phase sampled at edge setup (the next
        free edge without it). Returns the Access, or None when a reset cut it off."""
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

    async def _through_master(self, operation):
        """A transfer made by the APB master. Returns its Access as the sampler saw it."""
        async with self._apb_lock:
            count = len(self.accesses)
            await operation
            while len(self.accesses) <= count:
                await FallingEdge(self.dut.clk_i)
            return self.accesses[count]

    async def read(self, addr):
        transfer = await self._through_master(self.apb.read(addr))
        return transfer.prdata

    async def write(self, addr, value, strb=0xF):
        return await self._through_master(self.apb.write(addr, value & 0xFFFFFFFF, strb=strb))

    async def write_registers(self, values):
        """Writes a dictionary of register names and values, each of which must be accepted."""
        for name, value in values.items():
            transfer = await self.write(REG[name], value)
            assert transfer.pslverr == 0, f"write of {name} refused"

    async def read_counters(self):
        return [await self.read(REG[f"COUNTER{k}"]) for k in range(COUNTERS)]

    async def drain(self, count=None):
        """Waits until every word of the traffic so far has left."""
        await self.cycles(LATENCY + 20 if count is None else count)

    # CHECK
    def inputs(self):
        resets = []
        for edge in self.resets:
            if resets and resets[-1][1] == edge:
                resets[-1][1] = edge + 1
            else:
                resets.append([edge, edge + 1])
        apb = [(t.access, t.write, t.addr, t.wdata, t.strb) for t in self.model_accesses()]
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
        problems += compare_stream("m_axis_cand", result.cand_words, self.cand_words,
                                   describe_cand_stream)
        problems += compare_stream("m_axis_vtx", result.vtx_words, self.vtx_words, describe_vertex)
        problems += self.compare_monitors()
        problems += self.compare_apb(result.apb)
        if self.final_counters is not None and list(result.counters) != list(self.final_counters):
            problems.append("counters at the end: " + "; ".join(
                f"{name} expected {want} seen {got}"
                for name, want, got in zip(COUNTER_NAMES, result.counters, self.final_counters)))

        if problems:
            # The inputs are kept so that the model can be run on them outside the simulator.
            with open("puw_inputs.pickle", "wb") as out:
                pickle.dump((inputs, self.last), out)
            for line in problems[:SHOWN]:
                self.log.error(line)
            raise AssertionError(f"{len(problems)} differences, first: {problems[0]}")
        self.log.info("matched %d candidate-stream words, %d vertex records, %d APB transfers over "
                      "%d edges", len(self.cand_words), len(self.vtx_words), len(self.accesses),
                      self.last)
        return result

    def compare_monitors(self):
        """The stream monitors' frames against the records of the edge sampler, so that both views
        of the outputs agree."""
        problems = []
        for stream, words in (("m_axis_cand", self.cand_words), ("m_axis_vtx", self.vtx_words)):
            monitor = self.monitors[stream]
            frames = []
            while not monitor.empty():
                frame = monitor.recv_nowait(compact=False)
                frames.append([(int(data), int(user)) for data, user in zip(frame.tdata, frame.tuser)])
            records = [[(tdata, tuser) for _, tdata, tuser, _ in record]
                       for record in closed_records(words, self.resets)]
            if frames != records:
                first = next((n for n, (a, b) in enumerate(zip(frames, records)) if a != b),
                             min(len(frames), len(records)))
                problems.append(f"{stream}: the monitor saw {len(frames)} frames, the sampler "
                                f"{len(records)} records, first difference at record {first}")
        return problems

    def model_accesses(self):
        """Transfers the model answers: those with a setup phase and an access phase out of reset.
        An access phase whose setup phase was sampled in reset is checked by the sampler alone."""
        reset_edges = set(self.resets)
        return [t for t in self.accesses
                if t.setup is not None and t.access is not None and t.access not in reset_edges]

    def compare_apb(self, expected):
        seen = self.model_accesses()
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

    # VIEWS FOR SCENARIO CHECKS
    def records(self):
        """Output events as (words, vertex record), each word (edge, tdata, tuser, tlast)."""
        return list(zip(split_records(self.cand_words), self.vtx_words))

    def latencies(self):
        """Edges from every input word to the output word made of it, and from every trailer to
        its vertex record, by kind. Output events are found in the input by their header, and
        each output candidate is the next input candidate that differs only in weight and pt."""
        found = {"header": [], "candidate": [], "trailer": [], "vertex": [], "unmatched": []}
        vertex_at = {word[0]: word for word in self.vtx_words}
        sent = self.transfers
        for record in split_records(self.cand_words):
            head_edge, head = record[0][0], record[0][1]
            index = max((n for n, (edge, tdata, _) in enumerate(sent)
                         if tdata == head and edge < head_edge), default=None)
            if index is None:
                found["unmatched"].append(head_edge)
                continue
            found["header"].append(head_edge - sent[index][0])
            for edge, tdata, _, tlast in record[1:]:
                index += 1
                while index < len(sent) and not forwarded_from(sent[index][1], tdata):
                    index += 1
                if index == len(sent):
                    found["unmatched"].append(edge)
                    break
                found["trailer" if tlast else "candidate"].append(edge - sent[index][0])
                if tlast and edge in vertex_at:
                    found["vertex"].append(edge - sent[index][0])
        return found


def closed_records(words, resets):
    """Words grouped into records that end with TLAST, without records cut by a reset."""
    records, current = [], []
    for word in words:
        if current and bisect.bisect_right(resets, current[0][0]) != bisect.bisect_right(resets, word[0]):
            current = []
        current.append(word)
        if word[3]:
            records.append(current)
            current = []
    return records


def forwarded_from(sent, out):
    """Whether an output word can be made of an input word."""
    if kind_of(sent) != kind_of(out):
        return False
    if kind_of(out) == 0b01:
        return not (sent ^ out) & ~(0xFF << 50 | 0xFFFF) & MASK64
    return kind_of(out) == 0b11 or sent == out


def decision_edge(t_h):
    return t_h + DECISION
