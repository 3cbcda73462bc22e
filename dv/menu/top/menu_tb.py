import logging
import random

from edge_bench import MasterTransfers, StreamBench, monitor_difference
from cocotbext.axi import AxiStreamBus, AxiStreamMonitor

from menu.model.reference import (COUNTER_NAMES, LATENCY, NUM_COUNTERS, NUM_RATES, REG, Inputs,
                                  simulate)
from menu.model.words import MASK64, classify, decode_header, decode_record
from menu.top.menu_stimulus import run_mode_writes

NAMES = {addr: name for name, addr in REG.items()}
POLL_LIMIT = 40


def counts(**values):
    unknown = set(values) - set(COUNTER_NAMES)
    if unknown:
        raise ValueError(f"no counter {unknown}")
    return [values.get(name, 0) for name in COUNTER_NAMES]


# STREAM BUSES
class ObjectInputBus(AxiStreamBus):
    _signals = {"tdata": "s_axis_obj_tdata_i"}
    _optional_signals = {"tvalid": "s_axis_obj_tvalid_i", "tlast": "s_axis_obj_tlast_i"}


class DecisionOutputBus(AxiStreamBus):
    _signals = {"tdata": "m_axis_dec_tdata_o"}
    _optional_signals = {"tvalid": "m_axis_dec_tvalid_o", "tlast": "m_axis_dec_tlast_o",
                         "tuser": "m_axis_dec_tuser_o"}


class MenuBench(MasterTransfers, StreamBench):
    input_stream = "s_axis_obj"
    input_bus = ObjectInputBus
    output_streams = ("m_axis_dec",)
    tdata_mask = MASK64
    registers = REG
    register_names = NAMES
    counter_count = NUM_COUNTERS
    drain_edges = LATENCY + 8
    inputs_type = Inputs

    def __init__(self, dut, budget):
        super().__init__(dut, budget)
        self.log = logging.getLogger("cocotb.menu")
        self.records = []         # (edge, tdata, tuser, tlast)
        self.monitor = None
        self._noise = random.Random(0x4D454E55)

    # INPUT STREAM
    def drive(self, item):
        """TDATA and TLAST carry noise while TVALID is low, since they are don't-care there."""
        if item is None:
            self._input_valid.value = 0
            self._input_data.value = self._noise.getrandbits(64)
            self._input_last.value = self._noise.getrandbits(1)
        else:
            super().drive(item)

    # START
    def _start_monitors(self):
        dut = self.dut

        # The monitor watches rst_ni for its edges only, so it starts after the first release and
        # drops a record that a later reset cuts.
        self.monitor = AxiStreamMonitor(DecisionOutputBus(dut), dut.clk_i, dut.rst_ni,
                                        reset_active_level=False, byte_lanes=1)
        self.monitor.log.setLevel(logging.WARNING)

    # SAMPLER
    def _sample_outputs(self, edge):
        self._sample_stream(edge, "m_axis_dec", self.records, self._first_after_reset(edge))

    # APB
    def register_address(self, name):
        return self.registers.get(name, name)

    async def load(self, menu, mode=True):
        """Writes every configuration register of a menu on back-to-back transfers, then
        MODE = 1 unless mode is False. Returns the access edge of the last write."""
        writes = run_mode_writes(menu) if mode else run_mode_writes(menu)[:-1]
        transfer = None
        for addr, value in writes:
            transfer = await self.access(addr, write=True, data=value)
            assert transfer is not None and transfer.pslverr == 0, \
                f"load: write of {self.register_name(addr)} refused"
        return transfer.access

    async def config_active(self):
        return (await self.read(REG["STATUS"])) & 1

    async def poll_config_active(self, limit=POLL_LIMIT):
        """Reads STATUS until CONFIG_ACTIVE is set. Returns the access edge of that read."""
        for _ in range(limit):
            transfer = await self.access(REG["STATUS"])
            if transfer.prdata & 1:
                return transfer.access
        raise AssertionError(f"CONFIG_ACTIVE still clear after {limit} reads of STATUS")

    async def to_configuration(self):
        transfer = await self.access(REG["CONTROL"], write=True, data=0)
        assert transfer.pslverr == 0, "write of CONTROL refused"
        return await self.poll_config_active()

    async def latch(self, setup=None):
        """A LATCH write. Returns its access edge."""
        transfer = await self.access(REG["LATCH"], write=True, data=1, setup=setup)
        assert transfer.pslverr == 0, "write of LATCH refused"
        return transfer.access

    async def read_rates(self):
        return [await self.read(REG[f"RATE{i}"]) for i in range(NUM_RATES)]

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
        problems += compare_records(result.records, self.records)
        problems += record_rules(self.records)
        problems += self.compare_monitor()
        problems += self.compare_responses(result.apb)
        if self.final_counters is not None:
            want = result.counters_at(self.last)
            if want != list(self.final_counters):
                problems.append("counters at the end: " + "; ".join(
                    f"{name} expected {expected} seen {seen}"
                    for name, expected, seen in zip(COUNTER_NAMES, want, self.final_counters)
                    if expected != seen))

        if problems:
            self.fail(problems, "menu_inputs.pickle", (inputs, self.last, self.observed()))
        evaluated = sum(1 for event in result.events if event.evaluated and not event.lost)
        self.log.info("matched %d records (%d evaluated events), %d APB transfers over %d edges",
                      len(self.records), evaluated, len(self.accesses), self.last)
        return result

    def compare_monitor(self):
        """The stream monitor's packets against the records of the edge sampler."""
        difference = monitor_difference(self.monitor, self.records, self.resets)
        if difference is None:
            return []
        packets, records, first = difference
        return [f"m_axis_dec: the monitor saw {packets} packets, the sampler {records}, first "
                f"difference at packet {first}"]

    # VIEWS FOR SCENARIO CHECKS
    def headers(self):
        """Edges and words of the well-formed headers whose record must leave: those transferred
        outside reset whose record edge h + L meets no reset."""
        resets = self.resets
        found = []
        for edge, tdata, tlast in self.transfers:
            if classify(tdata, tlast) != "header":
                continue
            if any(edge < low <= edge + LATENCY for low in resets):
                continue
            found.append((edge, tdata))
        return found

    def latencies(self):
        """L of every record, measured from the header it belongs to, and the problems found.
        Records are matched to headers in order and must carry that header's BX id and event
        number."""
        headers = [(edge, tdata) for edge, tdata in self.headers() if edge + LATENCY <= self.last]
        problems = []
        if len(headers) != len(self.records):
            problems.append(f"{len(self.records)} records for {len(headers)} headers")
        found = []
        for (edge, head), (out_edge, tdata, tuser, _) in zip(headers, self.records):
            found.append(out_edge - edge)
            fields, header = decode_record(tdata), decode_header(head)
            if (fields["bx"], fields["event_number"], tuser) != \
                    (header["bx"], header["event_number"], header["bx"]):
                problems.append(f"record at edge {out_edge} carries bx 0x{fields['bx']:03x} event "
                                f"{fields['event_number']} TUSER 0x{tuser:03x}, the header of edge "
                                f"{edge} bx 0x{header['bx']:03x} event {header['event_number']}")
        return found, problems

    def decoded(self):
        """Fields of every record seen, with its edge."""
        return [dict(decode_record(tdata), edge=edge) for edge, tdata, _, _ in self.records]


def record_rules(records):
    """What holds for every record whatever the menu: TLAST and TUSER, reserved bits, the accept
    bit only for evaluated events, passed bits only for fired algorithms, and nothing fired in
    configuration mode."""
    problems = []
    for edge, tdata, tuser, tlast in records:
        if tdata is None:
            continue
        fields = decode_record(tdata)
        broken = []
        if tlast != 1:
            broken.append("TLAST low")
        if tuser != fields["bx"]:
            broken.append(f"TUSER 0x{tuser:03x} is not the BX id")
        if fields["zero_high"] or fields["zero_low"]:
            broken.append("reserved bits set")
        if fields["accept"] and not fields["evaluated"]:
            broken.append("accept without evaluated")
        if fields["evaluated"] and (fields["config_mode"] or fields["missing_trailer"]
                                    or fields["length"] or fields["crc"]):
            broken.append("evaluated with a flag that forbids it")
        if fields["passed"] & ~fields["fired"]:
            broken.append("passed bit of an algorithm that did not fire")
        if not fields["evaluated"] and fields["passed"]:
            broken.append("passed bits of an event not evaluated")
        if fields["config_mode"] and (fields["fired"] or fields["restart"]):
            broken.append("fired bits or restart mark in configuration mode")
        if broken:
            problems.append(f"m_axis_dec edge {edge}: " + ", ".join(broken))
    return problems


def compare_records(expected, seen):
    """Every record and its edge. Returns one readable entry per differing edge."""
    want = {record[0]: record for record in expected}
    got = {record[0]: record for record in seen}
    problems = []
    for edge in sorted(set(want) | set(got)):
        a, b = want.get(edge), got.get(edge)
        if a == b:
            continue
        problems.append(describe_difference(edge, a, b))
    if problems:
        problems.insert(0, f"m_axis_dec: {len(problems)} edges differ, {len(expected)} records "
                           f"expected, {len(seen)} seen")
    return problems


def _fields(record):
    if record is None:
        return {}
    _, tdata, tuser, tlast = record
    fields = decode_record(tdata)
    shown = {"tuser": f"0x{tuser:03x}", "tlast": tlast}
    for key, value in fields.items():
        shown[key] = f"0x{value:08x}" if key in ("fired", "passed") else value
    return shown


def describe_difference(edge, expected, seen):
    if expected is None:
        return f"m_axis_dec edge {edge}: unexpected record {_fields(seen)}"
    if seen is None:
        return f"m_axis_dec edge {edge}: missing record {_fields(expected)}"
    want, got = _fields(expected), _fields(seen)
    lines = [f"m_axis_dec edge {edge}: record differs"]
    for key in want:
        marker = "  " if want[key] == got[key] else "!="
        lines.append(f"  {marker} {key:<16} expected {want[key]!s:<12} seen {got[key]}")
    return "\n".join(lines)


def bit_totals(records):
    """Sums over evaluated records of every rate counter's increment, in counter order."""
    totals = [0] * NUM_RATES
    algos = (NUM_RATES - 2) // 2
    for _, tdata, _, _ in records:
        fields = decode_record(tdata)
        if not fields["evaluated"]:
            continue
        for a in range(algos):
            totals[a] += fields["fired"] >> a & 1
            totals[algos + a] += fields["passed"] >> a & 1
        totals[2 * algos] += fields["accept"]
        totals[2 * algos + 1] += 1
    return totals
