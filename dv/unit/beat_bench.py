"""Shared bench of the pipeline units that take a beat and own a table."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from packing import BEAT, TABLE_IDS, TABLE_REQ


def bubble(rng):
    return BEAT.pack(**{**BEAT.unpack(rng.getrandbits(BEAT.width)), "valid": 0})


def end_beat(rng):
    return BEAT.pack(**{**BEAT.unpack(rng.getrandbits(BEAT.width)), "valid": 1, "is_end": 1})


def compare(got, want, index):
    want_fields = BEAT.unpack(want)
    got_fields = BEAT.unpack(got)
    if not want_fields["valid"]:
        assert got_fields["valid"] == 0, f"beat {index}: bubble came out valid"
        return
    if got != want:
        diffs = [f"{name} got {got_fields[name]:#x} want {want_fields[name]:#x}"
                 for name in want_fields if got_fields[name] != want_fields[name]]
        raise AssertionError(f"beat {index}: " + ", ".join(diffs))


class BeatBench:
    """Drives beat_i and table_req_i after each falling edge; a unit's bench adds expect()."""

    latency = None

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.outputs = []

    async def start(self):
        dut = self.dut
        # Reset and clock are forced before the first evaluation, so a random start
        # value can't make an edge while reset is released.
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        Clock(dut.clk_i, 2, unit="ns").start(start_high=False)
        dut.beat_i.value = 0
        dut.table_req_i.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await self.tick()

    async def tick(self):
        await FallingEdge(self.dut.clk_i)

    def rdata(self):
        return self.dut.table_rdata_o.value.to_unsigned()

    def beat_out(self):
        return self.dut.beat_o.value.to_unsigned()

    async def request(self, table, addr, we=0, re=0, wdata=0):
        self.dut.table_req_i.value = TABLE_REQ.pack(id=TABLE_IDS[table], we=we, re=re, addr=addr,
                                                    wdata=wdata)
        await self.tick()
        self.dut.table_req_i.value = 0

    async def read(self, table, addr):
        await self.request(table, addr, re=1)
        value = self.rdata()
        await self.tick()
        assert self.rdata() == 0, f"rdata not zero in the cycle after a read of {table} {addr}"
        return value

    def expect(self, beat):
        raise NotImplementedError

    async def stream(self, beats):
        """Drives one beat per cycle and checks every output cycle at the exact latency."""
        expected = [self.expect(b) for b in beats]
        outputs = []
        for i in range(len(beats) + self.latency):
            self.dut.beat_i.value = beats[i] if i < len(beats) else bubble(self.rng)
            await self.tick()
            outputs.append(self.beat_out())
            assert self.rdata() == 0, f"rdata not zero in stream cycle {i}"
        for i, want in enumerate(expected):
            compare(outputs[i + self.latency - 1], want, i)
        self.outputs = outputs
        return [BEAT.unpack(outputs[i + self.latency - 1]) for i in range(len(beats))]


# CYCLE BENCHES
# The Horner and residual benches check every cycle themselves and share only
# their start, watchdog and foreign table requests.

def foreign_request(rng, own):
    """A random table request for any table but the unit's own."""
    ident = rng.choice([v for k, v in TABLE_IDS.items() if k != own])
    return TABLE_REQ.pack(id=ident, we=rng.getrandbits(1), re=rng.getrandbits(1),
                          addr=rng.getrandbits(11), wdata=rng.getrandbits(20))


async def watchdog(dut, cycles):
    await ClockCycles(dut.clk_i, cycles)
    raise AssertionError(f"watchdog: test still running after {cycles} cycles")


async def power_on(dut, period_ns, cycles):
    """Starts the clock with reset asserted, a watchdog of the given cycles, then releases reset."""
    dut.clk_i.value = Immediate(0)
    dut.rst_ni.value = Immediate(0)
    dut.beat_i.value = 0
    dut.table_req_i.value = 0
    await Timer(period_ns, unit="ns")
    Clock(dut.clk_i, period_ns, unit="ns").start(start_high=False)
    cocotb.start_soon(watchdog(dut, cycles))
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
