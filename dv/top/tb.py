import logging
import pickle
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

from rjec_model import S
from scoreboard import Scoreboard
from regs import REGS

PERIOD_PS = 2000

REGISTER_NAMES = {getattr(REGS, name): name for name in (
    "ID", "VERSION", "BUILD_OPTIONS", "LATENCY", "CONTROL", "STATUS", "COUNTER_CLEAR", "HT_PT_MIN",
    "HT_ETA_MAX", "MHT_PT_MIN", "MHT_ETA_MAX", "RHO_LIMIT", "EVENT_TIMEOUT")}
REGISTER_NAMES.update({REGS.COUNTER(k): f"COUNTER{k}" for k in range(REGS.NUM_COUNTERS)})

class JetInputBus(AxiStreamBus):
    _signals = {"tdata": "s_axis_jet_tdata_i"}
    _optional_signals = {"tvalid": "s_axis_jet_tvalid_i", "tlast": "s_axis_jet_tlast_i"}


@dataclass
class Transfer:
    setup: int
    addr: int
    write: bool
    wdata: int
    strb: int
    access: int = None            # edge at which PENABLE is first sampled high
    end: int = None               # edge at which PREADY is sampled high
    pslverr: int = None
    prdata: int = None
    waits: int = 0
    aborted: bool = False


@dataclass
class Record:
    inputs: dict = field(default_factory=dict)         # edge -> (data, last)
    resets: list = field(default_factory=list)         # edges with rst_ni sampled low
    jets: list = field(default_factory=list)           # (edge, tdata, tuser, tlast)
    summaries: list = field(default_factory=list)      # (edge, tdata)
    transfers: list = field(default_factory=list)
    first: int = None
    last: int = None


def value_of(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


class Bench:
    """One simulation of rjec_top with everything seen at its ports recorded per edge."""

    def __init__(self, dut, budget):
        self.dut = dut
        self.budget = budget
        self.log = logging.getLogger("cocotb.bench")
        self.record = Record()
        self.violations = []
        self.pileup, self.residual = self._build_options()
        self.scoreboard = None
        self._t0 = None
        self._pending = None

    # BUILD
    def _build_options(self):
        options = int(self.dut.PileupPresent.value), int(self.dut.ResidualPresent.value)
        self.log.info("build: pile-up %d, residual %d", *options)
        return options

    @property
    def build_options(self):
        return (REGS.BUILD_OPTIONS_PILEUP if self.pileup else 0) | \
               (REGS.BUILD_OPTIONS_RESIDUAL if self.residual else 0)

    # START
    @classmethod
    async def create(cls, dut, budget):
        bench = cls(dut, budget)
        await bench._start()
        await bench.reset()
        return bench

    async def _start(self):
        dut = self.dut
        # Reset and clock are set before the first evaluation, so that a random start state never
        # sees a clock edge with reset released.
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        dut.s_axis_jet_tvalid_i.value = 0
        dut.s_axis_jet_tdata_i.value = 0
        dut.s_axis_jet_tlast_i.value = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, f"apb_{name}_i").value = 0
        await Timer(PERIOD_PS // 4, "ps")
        self._t0 = get_sim_time("ps")
        self.clock = Clock(dut.clk_i, PERIOD_PS, "ps")
        self.clock.start(start_high=True)
        cocotb.start_soon(self._sample())
        cocotb.start_soon(self._watchdog())

        bus = ApbBus(dut, None,
                     signals={"psel": "apb_psel_i", "pwrite": "apb_pwrite_i", "paddr": "apb_paddr_i",
                              "pwdata": "apb_pwdata_i", "pready": "apb_pready_o",
                              "prdata": "apb_prdata_o"},
                     optional_signals={"penable": "apb_penable_i", "pstrb": "apb_pstrb_i",
                                       "pprot": "apb_pprot_i", "pslverr": "apb_pslverr_o"})
        self.apb = ApbMaster(bus, dut.clk_i, seednum=1)
        self.apb.log.setLevel(logging.WARNING)
        self.apb.return_int = True
        # The sampler checks PSLVERR on every transfer with the address in its message, so the
        # host's own check, which raises inside its task without the address, is turned off.
        self.apb.pslverr_present = False

        self.source = AxiStreamSource(JetInputBus(dut), dut.clk_i)
        self.source.log.setLevel(logging.WARNING)

    async def _watchdog(self):
        await Timer(self.budget * PERIOD_PS, "ps")
        raise AssertionError(f"cycle budget of {self.budget} edges used up at edge {self.edge}")

    # TIME
    @property
    def edge(self):
        """Number of the latest rising edge of clk_i (edge 0 at the clock's start)."""
        return int((get_sim_time("ps") - self._t0 + PERIOD_PS // 4) // PERIOD_PS)

    async def at(self, edge):
        """Returns just after rising edge edge - 1, so that values driven now are sampled at edge."""
        gap = edge - 1 - self.edge
        if gap > 1:
            await ClockCycles(self.dut.clk_i, gap - 1)
        while True:
            await RisingEdge(self.dut.clk_i)
            if self.edge >= edge - 1:
                break
        if self.edge != edge - 1:
            raise RuntimeError(f"edge {edge} asked for at edge {self.edge}")

    async def cycles(self, count):
        await ClockCycles(self.dut.clk_i, count)

    # RESET
    async def reset(self, hold=4, offset=0.3, first=None):
        """Asserts rst_ni inside the cycle before edge first and releases it just after a rising edge.

        rst_ni is sampled low at hold edges. Returns the first working edge after the release."""
        if first is None:
            await RisingEdge(self.dut.clk_i)
            first = self.edge + 1
        else:
            await self.at(first)
        await Timer(int(offset * PERIOD_PS), "ps")
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, hold)
        await Timer(PERIOD_PS // 8, "ps")
        self.dut.rst_ni.value = 1
        return first + hold

    # SAMPLER
    async def _sample(self):
        dut = self.dut
        record = self.record
        clock = dut.clk_i
        while True:
            await FallingEdge(clock)
            edge = self.edge + 1
            if record.first is None:
                record.first = edge
            record.last = edge
            reset = dut.rst_ni.value
            if not reset.is_resolvable or int(reset) == 0:
                record.resets.append(edge)
                self._sample_in_reset(edge)
                continue

            if value_of(dut.s_axis_jet_tvalid_i) == 1:
                record.inputs[edge] = (value_of(dut.s_axis_jet_tdata_i), value_of(dut.s_axis_jet_tlast_i))

            valid = value_of(dut.m_axis_jet_tvalid_o)
            if valid is None:
                self.violation(edge, "m_axis_jet_tvalid_o unknown")
            elif valid:
                beat = (edge, value_of(dut.m_axis_jet_tdata_o), value_of(dut.m_axis_jet_tuser_o),
                        value_of(dut.m_axis_jet_tlast_o))
                if None in beat:
                    self.violation(edge, "m_axis_jet beat with unknown bits")
                record.jets.append(beat)

            valid = value_of(dut.m_axis_sum_tvalid_o)
            if valid is None:
                self.violation(edge, "m_axis_sum_tvalid_o unknown")
            elif valid:
                tdata = value_of(dut.m_axis_sum_tdata_o)
                if tdata is None:
                    self.violation(edge, "m_axis_sum beat with unknown bits")
                if value_of(dut.m_axis_sum_tlast_o) != 1:
                    self.violation(edge, "m_axis_sum_tlast_o not set with TVALID")
                record.summaries.append((edge, tdata))

            self._sample_apb(edge)

    def _sample_in_reset(self, edge):
        dut = self.dut
        if value_of(dut.m_axis_jet_tvalid_o) != 0 or value_of(dut.m_axis_sum_tvalid_o) != 0:
            self.violation(edge, "output TVALID not low in reset")
        if value_of(dut.apb_pready_o) != 0:
            self.violation(edge, "PREADY not low in reset")
        if self._pending is not None:
            self._pending.aborted = True
            self.record.transfers.append(self._pending)
            self._pending = None

    def _sample_apb(self, edge):
        dut = self.dut
        psel = value_of(dut.apb_psel_i)
        penable = value_of(dut.apb_penable_i)
        pending = self._pending
        if not psel:
            if pending is not None:
                self.violation(edge, f"PSEL dropped before PREADY at {self.name(pending.addr)}")
                pending.aborted = True
                self.record.transfers.append(pending)
                self._pending = None
            return

        if not penable:
            if pending is not None:
                self.violation(edge, "setup phase inside a transfer")
            self._pending = Transfer(setup=edge, addr=value_of(dut.apb_paddr_i),
                                     write=bool(value_of(dut.apb_pwrite_i)),
                                     wdata=value_of(dut.apb_pwdata_i), strb=value_of(dut.apb_pstrb_i))
            return

        if pending is None:
            # access phase without a setup phase, only after a reset cut the transfer
            return
        if pending.access is None:
            pending.access = edge
        ready = value_of(dut.apb_pready_o)
        if ready is None:
            self.violation(edge, "PREADY unknown")
            return
        if not ready:
            pending.waits += 1
            return

        pending.end = edge
        pending.pslverr = value_of(dut.apb_pslverr_o)
        pending.prdata = value_of(dut.apb_prdata_o)
        if pending.waits != 1:
            self.violation(edge, f"{pending.waits} wait states at {self.name(pending.addr)}, "
                                 "expected exactly 1")
        self.record.transfers.append(pending)
        self._pending = None

    def expect(self, condition, text):
        """A check that does not stop the test. Its failure is reported by check()."""
        if not condition:
            self.violations.append(text)

    def violation(self, edge, text):
        message = f"edge {edge}: {text}"
        if len(self.violations) < 50:
            self.log.error(message)
        self.violations.append(message)

    @staticmethod
    def name(addr):
        return REGISTER_NAMES.get(addr, f"0x{addr:04x}") if addr is not None else "unknown address"

    # INPUT STREAM
    def drive(self, item):
        dut = self.dut
        if item is None:
            dut.s_axis_jet_tvalid_i.value = 0
        else:
            dut.s_axis_jet_tvalid_i.value = 1
            dut.s_axis_jet_tdata_i.value = item[0]
            dut.s_axis_jet_tlast_i.value = int(item[1])

    async def play(self, items, start=None):
        """Drives one item per edge, None for TVALID low. Returns the edge of the first item."""
        if start is None:
            await RisingEdge(self.dut.clk_i)
            start = self.edge + 1
        else:
            await self.at(start)
        for index, item in enumerate(items):
            if index:
                await RisingEdge(self.dut.clk_i)
            self.drive(item)
        await RisingEdge(self.dut.clk_i)
        self.drive(None)
        return start

    async def send_frame(self, words):
        """Sends words through the stream source. The last word of the frame carries TLAST."""
        data = b"".join((word & ((1 << 64) - 1)).to_bytes(8, "little") for word in words)
        await self.source.send(AxiStreamFrame(data))

    # APB
    async def _completed(self, count):
        while len(self.record.transfers) <= count:
            await RisingEdge(self.dut.clk_i)
        await RisingEdge(self.dut.clk_i)
        return self.record.transfers[count]

    def _check_error(self, transfer, error):
        if error is not None and transfer.pslverr != int(error):
            kind = "write" if transfer.write else "read"
            raise AssertionError(f"{kind} of {self.name(transfer.addr)} at edge {transfer.access}: "
                                 f"PSLVERR {transfer.pslverr}, expected {int(error)}")

    async def write(self, addr, value, error=False, strb=0xF):
        count = len(self.record.transfers)
        await self.apb.write(addr, value & 0xFFFFFFFF, strb=strb)
        transfer = await self._completed(count)
        self._check_error(transfer, error)
        return transfer

    async def read(self, addr, error=False):
        count = len(self.record.transfers)
        await self.apb.read(addr)
        transfer = await self._completed(count)
        self._check_error(transfer, error)
        return transfer.prdata

    async def write_many(self, writes):
        """Back-to-back writes. Returns the transfers, each with its PSLVERR."""
        count = len(self.record.transfers)
        for addr, value in writes:
            self.apb.write_nowait(addr, value & 0xFFFFFFFF)
        await self.apb.wait()
        transfers = []
        while len(transfers) < len(writes):
            transfers = self.record.transfers[count:count + len(writes)]
            await RisingEdge(self.dut.clk_i)
        return transfers

    async def transfer(self, addr, write=False, data=0, strb=None, setup=None, prot=0):
        """One transfer driven directly, with its setup phase sampled at edge setup.

        A reset cuts it off and returns None."""
        dut = self.dut
        if setup is None:
            await RisingEdge(dut.clk_i)
        else:
            await self.at(setup)
        count = len(self.record.transfers)
        dut.apb_psel_i.value = 1
        dut.apb_penable_i.value = 0
        dut.apb_pwrite_i.value = int(write)
        dut.apb_paddr_i.value = addr
        dut.apb_pwdata_i.value = data & 0xFFFFFFFF if write else 0
        dut.apb_pstrb_i.value = (0xF if write else 0) if strb is None else strb
        dut.apb_pprot_i.value = prot
        await RisingEdge(dut.clk_i)
        dut.apb_penable_i.value = 1
        cut = False
        while True:
            await FallingEdge(dut.clk_i)
            if value_of(dut.rst_ni) != 1:
                cut = True
                break
            if value_of(dut.apb_pready_o) == 1:
                break
            await RisingEdge(dut.clk_i)
        await RisingEdge(dut.clk_i)
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, f"apb_{name}_i").value = 0
        if cut:
            return None
        return self.record.transfers[count]

    # REGISTER HELPERS
    async def load_tables(self, tables):
        transfers = await self.write_many(tables.apb_writes(pileup=bool(self.pileup),
                                                            residual=bool(self.residual)))
        refused = [t for t in transfers if t.pslverr]
        assert not refused, (f"{len(refused)} table writes refused, first "
                             f"{self.name(refused[0].addr)} at edge {refused[0].access}")

    async def configure(self, config):
        transfers = await self.write_many(config.apb_writes())
        refused = [t for t in transfers if t.pslverr]
        assert not refused, f"configuration write to {self.name(refused[0].addr)} refused"

    async def set_mode(self, run):
        transfer = await self.write(REGS.CONTROL, REGS.CONTROL_MODE_RUN if run else 0)
        return transfer.access

    async def wait_config_active(self, limit=2000):
        for _ in range(limit):
            if await self.read(REGS.STATUS) & REGS.STATUS_CONFIG_ACTIVE:
                return self.record.transfers[-1].access
        raise AssertionError(f"CONFIG_ACTIVE not set after {limit} STATUS reads")

    async def read_counters(self):
        return [await self.read(REGS.COUNTER(k)) for k in range(REGS.NUM_COUNTERS)]

    async def idle(self, count=None):
        """Waits until every output of the traffic so far has left."""
        await self.cycles(S + 8 if count is None else count)

    # CHECK
    def check(self):
        """Runs the model on what the design saw and compares every output and register read."""
        self.scoreboard = Scoreboard(self.record, self.pileup, self.residual)
        problems = list(self.violations)
        problems += self.scoreboard.compare()
        if problems:
            # The record is kept for replay against the model outside the simulator.
            with open("record.pickle", "wb") as out:
                pickle.dump((self.record, self.pileup, self.residual), out)
            for line in problems[:40]:
                self.log.error(line)
            raise AssertionError(f"{len(problems)} problems, first: {problems[0]}")
        self.log.info("scoreboard: %d jet-stream beats, %d summaries, %d APB transfers matched",
                      len(self.record.jets), len(self.record.summaries), len(self.record.transfers))
        return self.scoreboard

