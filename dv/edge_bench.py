"""Edge counting, waiting and reset of the stream block benches."""
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_sim_time

PERIOD_PS = 2000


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
