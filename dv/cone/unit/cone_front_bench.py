import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import RisingEdge, Timer

CLOCK_NS = 2


def read_bits(handle):
    """Returns (value, mask of known bits) of a port."""
    text = str(handle.value).lower()
    value = int("".join("1" if ch == "1" else "0" for ch in text), 2)
    known = int("".join("1" if ch in "01" else "0" for ch in text), 2)
    return value, known


def all_known(handle, mask):
    return read_bits(handle)[1] & mask == mask


async def start_clock(dut, drive_reset):
    """Holds reset, lets drive_reset set the other inputs, and starts the clock.

    Reset and clock are written at once, because the simulator can take a first
    edge from its random start values before the next write phase and the
    assertions would then see random state.
    """
    dut.rst_ni.value = Immediate(0)
    dut.clk_i.value = Immediate(0)
    drive_reset()
    await Timer(1, unit="ns")
    clock = Clock(dut.clk_i, CLOCK_NS, unit="ns")
    clock.start()
    return clock


async def watchdog(dut, limit):
    for _ in range(limit):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"watchdog: stream not finished after {limit} cycles")


def start_watchdog(dut, limit):
    return cocotb.start_soon(watchdog(dut, limit))
