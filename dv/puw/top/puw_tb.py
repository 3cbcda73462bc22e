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
import logging

from edge_bench import MASK64, MasterTransfers, StreamBench, monitor_difference
from cocotbext.axi import AxiStreamBus, AxiStreamMonitor

from cone.top.cone_tb import compare_stream, split_records
from puw.model.reference import Inputs, simulate
from puw.top.puw_stimulus import (DECISION, LATENCY, describe_cand_stream, describe_vertex,
                                  kind_of)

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


class PuwBench(MasterTransfers, StreamBench):
    input_stream = "s_axis_cand"
    input_bus = CandidateInputBus
    output_streams = ("m_axis_cand", "m_axis_vtx")
    registers = REG
    register_names = NAMES
    counter_count = COUNTERS
    drain_edges = LATENCY + 20
    inputs_type = Inputs

    def __init__(self, dut, budget):
        super().__init__(dut, budget)
        self.log = logging.getLogger("cocotb.puw")
        self.cand_words = []      # (edge, tdata, tuser, tlast)
        self.vtx_words = []
        self.monitors = {}

    # START
    def _start_monitors(self):
        dut = self.dut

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
    def _sample_outputs(self, edge):
        after_reset = self._first_after_reset(edge)
        self._sample_stream(edge, "m_axis_cand", self.cand_words, after_reset)
        self._sample_stream(edge, "m_axis_vtx", self.vtx_words, after_reset)

    # CHECK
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
            self.fail(problems, "puw_inputs.pickle", (inputs, self.last))
        self.log.info("matched %d candidate-stream words, %d vertex records, %d APB transfers over "
                      "%d edges", len(self.cand_words), len(self.vtx_words), len(self.accesses),
                      self.last)
        return result

    def compare_monitors(self):
        """The stream monitors' frames against the records of the edge sampler, so that both views
        of the outputs agree."""
        problems = []
        for stream, words in (("m_axis_cand", self.cand_words), ("m_axis_vtx", self.vtx_words)):
            difference = monitor_difference(self.monitors[stream], words, self.resets)
            if difference is not None:
                frames, records, first = difference
                problems.append(f"{stream}: the monitor saw {frames} frames, the sampler "
                                f"{records} records, first difference at record {first}")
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


def forwarded_from(sent, out):
    """Whether an output word can be made of an input word."""
    if kind_of(sent) != kind_of(out):
        return False
    if kind_of(out) == 0b01:
        return not (sent ^ out) & ~(0xFF << 50 | 0xFFFF) & MASK64
    return kind_of(out) == 0b11 or sent == out


def decision_edge(t_h):
    return t_h + DECISION
