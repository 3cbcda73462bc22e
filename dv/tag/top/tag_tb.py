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

from tag.model.reference import COUNTER_NAMES, LATENCY, NUM_COUNTERS, REG, Inputs, simulate
from tag.model.words import MASK64, describe, kind_of
from tag.top.tag_stimulus import run_mode_writes

APB_TIMEOUT = 16
NAMES = {addr: name for name, addr in REG.items()}
APB_SIGNALS = ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot")
SHOWN = 12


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


class TagBench(EdgeTiming, ApbPortSampler):
    register_names = RegisterNames()

    def __init__(self, dut, budget):
        self.dut = dut
        self.budget = budget
        self.log = logging.getLogger("cocotb.tag")
        self.transfers = []       # (edge, tdata, tlast)
        self.resets = []          # edges with rst_ni sampled low
        self.words = []           # (edge, tdata, tuser, tlast)
        self.accesses = []
        self.violations = []
        self.final_counters = None
        self.result = None
        self.first = None
        self.last = None
        self.source = None
        self.monitor = None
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
        dut.s_axis_jet_tvalid_i.value = 0
        dut.s_axis_jet_tdata_i.value = 0
        dut.s_axis_jet_tlast_i.value = 0
        for name in APB_SIGNALS:
            getattr(dut, f"apb_{name}_i").value = 0
        await Timer(PERIOD_PS // 4, "ps")

        self._t0 = get_sim_time("ps")
        Clock(dut.clk_i, PERIOD_PS, "ps").start(start_high=True)
        cocotb.start_soon(self._sample())
        cocotb.start_soon(self._watchdog())

        self.source = AxiStreamSource(JetInputBus(dut), dut.clk_i)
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
        # The sampler checks every answer against the model, so the master's own PSLVERR check,
        # which raises inside its task, is turned off.
        self.apb.pslverr_present = False

        await ClockCycles(dut.clk_i, hold)
        await Timer(PERIOD_PS // 8, "ps")
        dut.rst_ni.value = 1

        # The monitor watches rst_ni for its edges only, so it starts after the first release and
        # drops a packet that a later reset cuts.
        self.monitor = AxiStreamMonitor(TagOutputBus(dut), dut.clk_i, dut.rst_ni,
                                        reset_active_level=False, byte_lanes=1)
        self.monitor.log.setLevel(logging.WARNING)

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

            if value_of(dut.s_axis_jet_tvalid_i) == 1:
                self.transfers.append((edge, value_of(dut.s_axis_jet_tdata_i),
                                       value_of(dut.s_axis_jet_tlast_i)))
            after_reset = bool(self.resets) and self.resets[-1] == edge - 1
            self._sample_output(edge, after_reset)
            self._sample_apb(edge)

    def _sample_output(self, edge, after_reset):
        dut = self.dut
        valid = value_of(dut.m_axis_tag_tvalid_o)
        if valid is None:
            self.violation(edge, "m_axis_tag_tvalid_o unknown")
        elif valid:
            word = (edge, value_of(dut.m_axis_tag_tdata_o), value_of(dut.m_axis_tag_tuser_o),
                    value_of(dut.m_axis_tag_tlast_o))
            if None in word:
                self.violation(edge, "m_axis_tag word with unknown bits")
            if after_reset:
                self.violation(edge, "m_axis_tag_tvalid_o high in the first cycle after reset")
            self.words.append(word)

    def _sample_in_reset(self, edge):
        dut = self.dut
        if value_of(dut.m_axis_tag_tvalid_o) != 0:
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
            dut.s_axis_jet_tvalid_i.value = 0
        else:
            dut.s_axis_jet_tvalid_i.value = 1
            dut.s_axis_jet_tdata_i.value = item[0] & MASK64
            dut.s_axis_jet_tlast_i.value = int(item[1])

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
        """Writes register names or addresses with their values, each of which must be accepted."""
        for name, value in values.items():
            transfer = await self.write(REG.get(name, name), value)
            assert transfer.pslverr == 0, f"write of {register_name(REG.get(name, name))} refused"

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

    async def read_counters(self):
        return [await self.read(REG[f"COUNTER{k}"]) for k in range(NUM_COUNTERS)]

    async def config_active(self):
        return (await self.read(REG["STATUS"])) & 1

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

    def observed(self):
        """APB answers seen, by access edge. The model takes CONFIG_ACTIVE from them where the
        specification allows either value."""
        return {t.access: (t.prdata, t.pslverr) for t in self.model_accesses() if not t.cut}

    async def finish(self, drain=True):
        if drain:
            await self.drain()
        self.final_counters = await self.read_counters()
        await self.cycles(2)
        return self.check()

    def check(self):
        inputs = self.inputs()
        self.result = result = simulate(inputs, self.last, observed=self.observed())
        problems = list(self.violations)
        problems += result.problems
        problems += compare_stream(result.words, self.words)
        problems += self.compare_monitor()
        problems += self.compare_apb(result.apb)
        if self.final_counters is not None and list(result.counters) != list(self.final_counters):
            problems.append("counters at the end: " + "; ".join(
                f"{name} expected {want} seen {got}"
                for name, want, got in zip(COUNTER_NAMES, result.counters, self.final_counters)
                if want != got))

        if problems:
            # The inputs are kept so that the model can be run on them outside the simulator.
            with open("tag_inputs.pickle", "wb") as out:
                pickle.dump((inputs, self.last, self.observed()), out)
            for line in problems[:SHOWN]:
                self.log.error(line)
            raise AssertionError(f"{len(problems)} differences, first: {problems[0]}")
        self.log.info("matched %d output words of %d complete events, %d APB transfers over %d edges",
                      len(self.words), len(result.complete_events()), len(self.accesses), self.last)
        return result

    def compare_monitor(self):
        """The stream monitor's packets against the records of the edge sampler."""
        frames = []
        while not self.monitor.empty():
            frame = self.monitor.recv_nowait(compact=False)
            frames.append([(int(data), int(user)) for data, user in zip(frame.tdata, frame.tuser)])
        records = [[(tdata, tuser) for _, tdata, tuser, _ in record]
                   for record in closed_records(self.words, self.resets)]
        if frames != records:
            first = next((n for n, (a, b) in enumerate(zip(frames, records)) if a != b),
                         min(len(frames), len(records)))
            return [f"m_axis_tag: the monitor saw {len(frames)} packets, the sampler "
                    f"{len(records)}, first difference at packet {first}"]
        return []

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
        for transfer, response in zip(seen, expected):
            if not response.answered:
                if not transfer.cut:
                    problems.append(f"{transfer!r}: answered at edge {transfer.end}, expected no "
                                    "answer because of reset")
                continue
            if transfer.cut:
                problems.append(f"{transfer!r}: not answered, expected PSLVERR {response.pslverr} "
                                f"at edge {response.edge}")
                continue
            if response.edge != transfer.end:
                problems.append(f"{transfer!r}: expected PREADY at edge {response.edge}, seen at "
                                f"edge {transfer.end}")
            prdata_ok = response.prdata is None or transfer.prdata == response.prdata
            if not prdata_ok or transfer.pslverr != response.pslverr:
                want = "any" if response.prdata is None else f"0x{response.prdata:08x}"
                got = "unknown" if transfer.prdata is None else f"0x{transfer.prdata:08x}"
                problems.append(f"{transfer!r}: expected PRDATA {want} PSLVERR {response.pslverr}, "
                                f"seen PRDATA {got} PSLVERR {transfer.pslverr}")
        return problems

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


def closed_records(words, resets):
    """Words grouped into packets that end with TLAST, without packets cut by a reset."""
    records, current = [], []
    for word in words:
        if current and bisect.bisect_right(resets, current[0][0]) != bisect.bisect_right(resets, word[0]):
            current = []
        current.append(word)
        if word[3]:
            records.append(current)
            current = []
    return records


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
