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

from edge_bench import APB_SIGNALS, APB_TIMEOUT, StreamBench, value_of  # noqa: F401

from cone.model.reference import Inputs, simulate
from cone.top.cone_stimulus import describe_jet_stream, describe_tau_stream

LATENCY = 150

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


class ConeBench(StreamBench):
    input_stream = "s_axis_cand"
    output_streams = ("m_axis_jet", "m_axis_tau")
    registers = REG
    register_names = NAMES
    counter_count = COUNTERS
    drain_edges = LATENCY + 80
    inputs_type = Inputs

    def __init__(self, dut, budget):
        super().__init__(dut, budget)
        self.log = logging.getLogger("cocotb.cone")
        self.jet_words = []       # (edge, tdata, tuser, tlast)
        self.tau_words = []

    # SAMPLER
    def _sample_outputs(self, edge):
        after_reset = self._first_after_reset(edge)
        self._sample_stream(edge, "m_axis_jet", self.jet_words, after_reset)
        self._sample_stream(edge, "m_axis_tau", self.tau_words, after_reset)

    # APB
    async def read(self, addr):
        transfer = await self.access(addr)
        return transfer.prdata

    async def write(self, addr, value, strb=0xF):
        return await self.access(addr, write=True, data=value, strb=strb)

    # CHECK
    def model_accesses(self):
        """Transfers with an access phase out of reset. Unlike the other stream blocks, an access
        phase whose setup phase was sampled in reset goes to the model as well."""
        reset_edges = set(self.resets)
        return [t for t in self.accesses if t.access is not None and t.access not in reset_edges]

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
            self.fail(problems, "cone_inputs.pickle", (inputs, self.last))
        self.log.info("matched %d jet words, %d tau words, %d APB transfers over %d edges",
                      len(self.jet_words), len(self.tau_words), len(self.accesses), self.last)
        return result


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
