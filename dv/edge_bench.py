"""Edge counting, waiting, reset and APB port sampling of the stream block benches."""
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_sim_time

PERIOD_PS = 2000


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
