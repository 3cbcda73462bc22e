import bisect
import logging

from edge_bench import MasterTransfers, StreamBench, monitor_difference
from cocotbext.axi import AxiStreamBus, AxiStreamMonitor

from tag.model.reference import COUNTER_NAMES, LATENCY, NUM_COUNTERS, REG, Inputs, simulate
from tag.model.words import MASK64, describe, kind_of
from tag.top.tag_stimulus import run_mode_writes

NAMES = {addr: name for name, addr in REG.items()}


def register_name(addr):
    if addr is None:
        return "unknown address"
    if addr in NAMES:
        return NAMES[addr]
    if 0x1000 <= addr < 0x2000:
        return f"NODE {(addr - 0x1000) >> 6}.{(addr >> 2) & 15} (0x{addr:04x})"
    if 0x2000 <= addr < 0x3000:
        return f"LEAF {(addr - 0x2000) >> 6}.{(addr >> 2) & 15} (0x{addr:04x})"
    return f"0x{addr:04x}"


class RegisterNames(dict):
    def get(self, addr, default=None):
        return register_name(addr)


def counts(**values):
    unknown = set(values) - set(COUNTER_NAMES)
    if unknown:
        raise ValueError(f"no counter {unknown}")
    return [values.get(name, 0) for name in COUNTER_NAMES]


# STREAM BUSES
class JetInputBus(AxiStreamBus):
    _signals = {"tdata": "s_axis_jet_tdata_i"}
    _optional_signals = {"tvalid": "s_axis_jet_tvalid_i", "tlast": "s_axis_jet_tlast_i"}


class TagOutputBus(AxiStreamBus):
    _signals = {"tdata": "m_axis_tag_tdata_o"}
    _optional_signals = {"tvalid": "m_axis_tag_tvalid_o", "tlast": "m_axis_tag_tlast_o",
                         "tuser": "m_axis_tag_tuser_o"}


class TagBench(MasterTransfers, StreamBench):
    input_stream = "s_axis_jet"
    input_bus = JetInputBus
    output_streams = ("m_axis_tag",)
    tdata_mask = MASK64
    registers = REG
    register_names = RegisterNames()
    counter_count = NUM_COUNTERS
    drain_edges = LATENCY + 20
    inputs_type = Inputs

    def __init__(self, dut, budget):
        super().__init__(dut, budget)
        self.log = logging.getLogger("cocotb.tag")
        self.words = []           # (edge, tdata, tuser, tlast)
        self.monitor = None

    # START
    def _start_monitors(self):
        dut = self.dut

        # The monitor watches rst_ni for its edges only, so it starts after the first release and
        # drops a packet that a later reset cuts.
        self.monitor = AxiStreamMonitor(TagOutputBus(dut), dut.clk_i, dut.rst_ni,
                                        reset_active_level=False, byte_lanes=1)
        self.monitor.log.setLevel(logging.WARNING)

    # SAMPLER
    def _sample_outputs(self, edge):
        self._sample_stream(edge, "m_axis_tag", self.words, self._first_after_reset(edge))

    # APB
    def register_address(self, name):
        """Register names and plain addresses are both taken, for nodes and leaves."""
        return self.registers.get(name, name)

    async def load(self, forest, mode=True):
        """Writes every node and leaf, BIAS and the working points on back-to-back transfers, then
        MODE = 1 unless mode is False. Returns the access edge of the last write."""
        writes = run_mode_writes(forest) if mode else run_mode_writes(forest)[:-1]
        transfer = None
        for addr, value in writes:
            transfer = await self.access(addr, write=True, data=value)
            assert transfer is not None and transfer.pslverr == 0, \
                f"load: write of {register_name(addr)} refused"
        return transfer.access

    async def config_active(self):
        return (await self.read(REG["STATUS"])) & 1

    # CHECK
    def observed(self):
        """APB answers seen, by access edge. The model takes CONFIG_ACTIVE from them where the
        specification allows either value."""
        return {t.access: (t.prdata, t.pslverr) for t in self.model_accesses() if not t.cut}

    def check(self):
        inputs = self.inputs()
        self.result = result = simulate(inputs, self.last, observed=self.observed())
        problems = list(self.violations)
        problems += result.problems
        problems += compare_stream(result.words, self.words)
        problems += self.compare_monitor()
        problems += self.compare_responses(result.apb)
        if self.final_counters is not None and list(result.counters) != list(self.final_counters):
            problems.append("counters at the end: " + "; ".join(
                f"{name} expected {want} seen {got}"
                for name, want, got in zip(COUNTER_NAMES, result.counters, self.final_counters)
                if want != got))

        if problems:
            self.fail(problems, "tag_inputs.pickle", (inputs, self.last, self.observed()))
        self.log.info("matched %d output words of %d complete events, %d APB transfers over %d edges",
                      len(self.words), len(result.complete_events()), len(self.accesses), self.last)
        return result

    def compare_monitor(self):
        """The stream monitor's packets against the records of the edge sampler."""
        difference = monitor_difference(self.monitor, self.words, self.resets)
        if difference is None:
            return []
        packets, records, first = difference
        return [f"m_axis_tag: the monitor saw {packets} packets, the sampler {records}, first "
                f"difference at packet {first}"]

    # VIEWS FOR SCENARIO CHECKS
    def packets(self):
        return split_packets(self.words)

    def latencies(self):
        """Edges from every input word to the output word made of it, by kind. Each output packet
        is matched to the latest complete input event before it with the same header, its result
        words to that event's jets by ordinal, and its trailer to the event's trailer."""
        found = {"header": [], "result": [], "trailer": [], "unmatched": []}
        events = self.result.complete_events() if self.result else []
        starts = [event.t_h for event in events]
        for packet in self.packets():
            head_edge, head = packet[0][0], packet[0][1]
            position = bisect.bisect_left(starts, head_edge)
            event = next((e for e in reversed(events[:position]) if e.header == head), None)
            if event is None:
                found["unmatched"].append(head_edge)
                continue
            found["header"].append(head_edge - event.t_h)
            for edge, tdata, _, tlast in packet[1:]:
                if tlast:
                    found["trailer"].append(edge - event.close_edge)
                    continue
                ordinal = (tdata >> 53) & 0xF
                if ordinal >= len(event.jets):
                    found["unmatched"].append(edge)
                    continue
                found["result"].append(edge - event.jets[ordinal].edge)
        return found


def split_packets(words):
    packets, current = [], []
    for word in words:
        if current and kind_of(word[1]) == 0b10:
            packets.append(current)
            current = []
        current.append(word)
        if word[3]:
            packets.append(current)
            current = []
    if current:
        packets.append(current)
    return packets


def compare_stream(expected, seen):
    """Every word and its edge. An expected TDATA of None matches any value. Returns one readable
    entry per differing edge."""
    want = {word[0]: word for word in expected}
    got = {word[0]: word for word in seen}
    problems = []
    for edge in sorted(set(want) | set(got)):
        a, b = want.get(edge), got.get(edge)
        if a is not None and b is not None and a[1] is None and a[2:] == b[2:]:
            continue
        if a == b:
            continue
        problems.append(describe_difference(edge, a, b))
    if problems:
        problems.insert(0, f"m_axis_tag: {len(problems)} edges differ, {len(expected)} words "
                           f"expected, {len(seen)} seen")
    return problems


def describe_difference(edge, expected, seen):
    def fields(word):
        if word is None:
            return {}
        _, tdata, tuser, tlast = word
        return {"tuser": tuser, "tlast": tlast, **describe(tdata)}

    if expected is None:
        return f"m_axis_tag edge {edge}: unexpected word {fields(seen)}"
    if seen is None:
        return f"m_axis_tag edge {edge}: missing word {fields(expected)}"
    want, got = fields(expected), fields(seen)
    lines = [f"m_axis_tag edge {edge}: word differs"]
    for key in dict.fromkeys([*want, *got]):
        marker = "  " if want.get(key) == got.get(key) else "!="
        lines.append(f"  {marker} {key:<12} expected {want.get(key)!s:<12} seen {got.get(key)}")
    return "\n".join(lines)
