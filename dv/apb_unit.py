"""APB slave port driving shared by the register blocks' unit testbenches."""
from cocotb.triggers import FallingEdge, Timer

APB_INPUTS = ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i")


def drop_bus(dut):
    for name in APB_INPUTS:
        getattr(dut, name).value = 0


async def cut_write(dut, addr, data, cycle):
    """Starts a write and asserts reset in the given cycle of it (0 is the setup phase).
    The master holds the access phase through reset and past release."""
    clk = dut.clk_i
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 1
    dut.paddr_i.value = addr
    dut.pwdata_i.value = data
    dut.pstrb_i.value = 0xF
    for _ in range(cycle):
        await FallingEdge(clk)
        dut.penable_i.value = 1
    await Timer(500, unit="ps")
    dut.rst_ni.value = 0
    await Timer(100, unit="ps")
    assert int(dut.pready_o.value) == 0 and int(dut.pslverr_o.value) == 0
    dut.penable_i.value = 1
    for _ in range(3):
        await FallingEdge(clk)
        assert int(dut.pready_o.value) == 0, "PREADY high in reset"
    dut.rst_ni.value = 1
    for _ in range(4):
        await FallingEdge(clk)
        assert int(dut.pready_o.value) == 0, "a transfer cut by reset was answered"
    # The master leaves the transfer in reset, as a master reset with the block would.
    dut.rst_ni.value = 0
    drop_bus(dut)
    await FallingEdge(clk)
    dut.rst_ni.value = 1
