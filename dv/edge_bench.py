"""Timing, start-up, driving, APB transfers and model checks shared by the stream block benches."""
import bisect
import logging
import pickle

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, Lock, RisingEdge, Timer
from cocotb.utils import get_sim_time

from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamFrame, AxiStreamSource

PERIOD_PS = 2000
APB_TIMEOUT = 16
APB_SIGNALS = ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot")
MASK64 = (1 << 64) - 1
SHOWN = 12


def value_of(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


class Access:
    """One APB transfer as seen at the ports."""

    def __init__(self, setup, addr, write, wdata, strb, names):
        self.setup = setup
        self.addr = addr
        self.write = write
        self.wdata = wdata
        self.strb = strb
        self.names = names
        self.access = None        # edge at which PENABLE is first sampled high
        self.end = None           # edge at which PREADY is sampled high
        self.prdata = None
        self.pslverr = None
        self.waits = 0
        self.cut = False          # never answered because of a reset

    def __repr__(self):
        kind = f"write 0x{self.wdata:08x} strb {self.strb:04b}" if self.write else "read"
        name = self.names.get(self.addr, f"0x{self.addr:03x}") if self.addr is not None \
            else "unknown address"
        return f"{kind} {name} at edge {self.access}"


class EdgeTiming:
    """Needs dut, budget (edges) and _t0 (time of edge 0, set when the clock starts)."""

    async def _watchdog(self):
        await Timer(self.budget * PERIOD_PS, "ps")
        raise AssertionError(f"cycle budget of {self.budget} edges used up at edge {self.edge}")

    # TIME
    @property
    def edge(self):
        """Latest rising edge of clk_i, edge 0 being the first."""
        return int((get_sim_time("ps") - self._t0) // PERIOD_PS)

    def _time_of(self, edge):
        return self._t0 + edge * PERIOD_PS

    def next_edge(self):
        """First edge whose inputs can still be driven."""
        now = get_sim_time("ps")
        return self.edge + (1 if now == self._time_of(self.edge) else 2)

    async def at(self, edge):
        """Returns in the time step of rising edge edge - 1, so that values driven now are
        sampled at edge."""
        now = get_sim_time("ps")
        target = self._time_of(edge - 1)
        if now == target:
            return
        if now > target:
            raise RuntimeError(f"edge {edge} asked for after edge {self.edge}")
        gap = edge - 1 - self.edge
        if gap > 2:
            await ClockCycles(self.dut.clk_i, gap - 2)
        while get_sim_time("ps") < target:
            await RisingEdge(self.dut.clk_i)
        if get_sim_time("ps") != target:
            raise RuntimeError(f"edge {edge} missed")

    async def cycles(self, count):
        await ClockCycles(self.dut.clk_i, count)

    # RESET
    async def reset(self, hold=4, first=None, offset=0.3):
        """Asserts rst_ni inside the cycle before edge first and releases it just after an edge.

        rst_ni is sampled low at hold edges. Returns the first working edge after release."""
        if first is None:
            first = self.next_edge()
        await self.at(first)
        await Timer(int(offset * PERIOD_PS), "ps")
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, hold)
        await Timer(PERIOD_PS // 8, "ps")
        self.dut.rst_ni.value = 1
        return first + hold


class ApbPortSampler:
    """Needs dut, register_names (address to name), _pending, accesses and violation()."""

    def _new_access(self, setup):
        dut = self.dut
        return Access(setup, value_of(dut.apb_paddr_i), bool(value_of(dut.apb_pwrite_i)),
                      value_of(dut.apb_pwdata_i), value_of(dut.apb_pstrb_i), self.register_names)

    def _cut_pending(self):
        if self._pending is not None:
            self._pending.cut = True
            self.accesses.append(self._pending)
            self._pending = None

    def _sample_apb(self, edge):
        dut = self.dut
        pending = self._pending
        if not value_of(dut.apb_psel_i):
            if pending is not None and pending.setup is not None:
                self.violation(edge, f"PSEL dropped before PREADY in {pending!r}")
            self._cut_pending()
            return

        if not value_of(dut.apb_penable_i):
            if pending is not None:
                self.violation(edge, f"setup phase inside {pending!r}")
            self._pending = self._new_access(edge)
            return

        if pending is None:
            # Access phase whose setup phase was sampled in reset. It must never be answered.
            pending = self._pending = self._new_access(None)
        if pending.access is None:
            pending.access = edge
        ready = value_of(dut.apb_pready_o)
        if ready is None:
            self.violation(edge, f"PREADY unknown in {pending!r}")
            return
        if not ready:
            pending.waits += 1
            return

        pending.end = edge
        pending.prdata = value_of(dut.apb_prdata_o)
        pending.pslverr = value_of(dut.apb_pslverr_o)
        if pending.setup is None:
            self.violation(edge, f"{pending!r} answered, but its setup phase was sampled in reset")
        elif pending.waits != 1:
            self.violation(edge, f"{pending.waits} wait states in {pending!r}, expected 1")
        self.accesses.append(pending)
        self._pending = None


class StreamBench(EdgeTiming, ApbPortSampler):
    """A bench names its ports, registers and model in the class attributes below and samples its
    own outputs in _sample_outputs()."""

    input_stream = None       # port prefix of the input stream
    output_streams = ()       # port prefixes of the output streams
    tdata_mask = None         # applied to input TDATA before it is driven
    registers = {}
    register_names = {}
    counter_count = 0
    drain_edges = 0
    inputs_type = None

    def __init__(self, dut, budget):
        self.dut = dut
        self.budget = budget
        self.transfers = []       # (edge, tdata, tlast)
        self.resets = []          # edges with rst_ni sampled low
        self.accesses = []
        self.violations = []
        self.final_counters = None
        self.result = None
        self.first = None
        self.last = None
        self.source = None
        self.apb = None
        self._pending = None
        self._t0 = None
        self._apb_lock = Lock()
        self._input_valid = self._input_data = self._input_last = None

    # START
    @classmethod
    async def create(cls, dut, budget, hold=4):
        bench = cls(dut, budget)
        await bench._start(hold)
        return bench

    async def _start(self, hold):
        dut = self.dut
        self._input_valid, self._input_data, self._input_last = (
            getattr(dut, f"{self.input_stream}_{name}_i") for name in ("tvalid", "tdata", "tlast"))

        # Reset and clock are set before the first evaluation, so that the random start state
        # never sees a rising edge with reset released.
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        self._input_valid.value = 0
        self._input_data.value = 0
        self._input_last.value = 0
        for name in APB_SIGNALS:
            getattr(dut, f"apb_{name}_i").value = 0
        await Timer(PERIOD_PS // 4, "ps")

        self._t0 = get_sim_time("ps")
        Clock(dut.clk_i, PERIOD_PS, "ps").start(start_high=True)
        cocotb.start_soon(self._sample())
        cocotb.start_soon(self._watchdog())
        self._start_agents()

        await ClockCycles(dut.clk_i, hold)
        await Timer(PERIOD_PS // 8, "ps")
        dut.rst_ni.value = 1
        self._start_monitors()

    def _start_agents(self):
        pass

    def _start_monitors(self):
        pass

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

            if value_of(self._input_valid) == 1:
                self.transfers.append((edge, value_of(self._input_data), value_of(self._input_last)))
            self._sample_outputs(edge)
            self._sample_apb(edge)

    def _first_after_reset(self, edge):
        return bool(self.resets) and self.resets[-1] == edge - 1

    def _sample_stream(self, edge, stream, words, after_reset=False):
        """Records a word of the output stream. after_reset flags TVALID high in the first cycle
        after a reset."""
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
        if any(value_of(getattr(dut, f"{stream}_tvalid_o")) != 0 for stream in self.output_streams):
            self.violation(edge, "output TVALID not low in reset")
        if value_of(dut.apb_pready_o) != 0:
            self.violation(edge, "PREADY not low in reset")
        self._cut_pending()

    def violation(self, edge, text):
        message = f"edge {edge}: {text}"
        if len(self.violations) < 40:
            self.log.error(message)
        self.violations.append(message)

    def register_name(self, addr):
        if addr is None:
            return "unknown address"
        return self.register_names.get(addr, f"0x{addr:03x}")

    # INPUT STREAM
    def drive(self, item):
        if item is None:
            self._input_valid.value = 0
        else:
            self._input_valid.value = 1
            self._input_data.value = item[0] if self.tdata_mask is None else item[0] & self.tdata_mask
            self._input_last.value = int(item[1])

    async def play(self, items, start=None):
        """Drives one item per edge from edge start, None for TVALID low. Returns start."""
        if self.source is not None and not self.source.idle():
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
                                         f"{self.register_name(addr)}")
            for name in APB_SIGNALS:
                getattr(dut, f"apb_{name}_i").value = 0

            # The sampler runs at the falling edge, so its record of this transfer is complete.
            if cut:
                return None
            return self.accesses[count]

    async def read_counters(self):
        return [await self.read(self.registers[f"COUNTER{k}"]) for k in range(self.counter_count)]

    async def drain(self, count=None):
        """Waits until every word of the traffic so far has left."""
        await self.cycles(self.drain_edges if count is None else count)

    # CHECK
    def reset_spans(self):
        """Runs of reset edges as (first low edge, first high edge)."""
        spans = []
        for edge in self.resets:
            if spans and spans[-1][1] == edge:
                spans[-1][1] = edge + 1
            else:
                spans.append([edge, edge + 1])
        return [tuple(span) for span in spans]

    def model_accesses(self):
        """Transfers the model answers: those with a setup phase and an access phase out of reset.
        An access phase whose setup phase was sampled in reset is checked by the sampler alone."""
        reset_edges = set(self.resets)
        return [t for t in self.accesses
                if t.setup is not None and t.access is not None and t.access not in reset_edges]

    def inputs(self):
        apb = [(t.access, t.write, t.addr, t.wdata, t.strb) for t in self.model_accesses()]
        return self.inputs_type(transfers=list(self.transfers), apb=apb, resets=self.reset_spans())

    async def finish(self, drain=True):
        if drain:
            await self.drain()
        self.final_counters = await self.read_counters()
        await self.cycles(2)
        return self.check()

    def fail(self, problems, dump_name, dump):
        # The inputs are kept so that the model can be run on them outside the simulator.
        with open(dump_name, "wb") as out:
            pickle.dump(dump, out)
        for line in problems[:SHOWN]:
            self.log.error(line)
        raise AssertionError(f"{len(problems)} differences, first: {problems[0]}")

    def compare_apb(self, expected):
        """Against model answers of the form (edge, prdata, pslverr), prdata None for no answer."""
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

    def compare_responses(self, expected):
        """Against model responses with answered, edge, prdata and pslverr, where a prdata of None
        accepts any value."""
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


class MasterTransfers:
    """Whole events through the stream source and register transfers through the APB master, for
    a StreamBench that names its input bus in input_bus."""

    input_bus = None

    def _start_agents(self):
        dut = self.dut
        self.source = AxiStreamSource(self.input_bus(dut), dut.clk_i)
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

    def register_address(self, name):
        return self.registers[name]

    async def write_registers(self, values):
        """Writes a dictionary of register names and values, each of which must be accepted."""
        for name, value in values.items():
            addr = self.register_address(name)
            transfer = await self.write(addr, value)
            assert transfer.pslverr == 0, f"write of {self.register_name(addr)} refused"


# MONITOR VIEWS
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


def monitor_difference(monitor, words, resets):
    """The monitor's frames against the sampler's closed records of the same stream. Returns None
    when they agree, else the frame count, the record count and the first differing index."""
    frames = []
    while not monitor.empty():
        frame = monitor.recv_nowait(compact=False)
        frames.append([(int(data), int(user)) for data, user in zip(frame.tdata, frame.tuser)])
    records = [[(tdata, tuser) for _, tdata, tuser, _ in record]
               for record in closed_records(words, resets)]
    if frames == records:
        return None
    first = next((n for n, (a, b) in enumerate(zip(frames, records)) if a != b),
                 min(len(frames), len(records)))
    return len(frames), len(records), first
