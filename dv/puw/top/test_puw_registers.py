import random

import cocotb

from puw.top.puw_stimulus import (CANDIDATE, DECISION, PHOTON, PuwEventSource, candidate,
                                  event_words, place)
from puw.top.puw_tb import FIELD_MASKS, REG, RESET_VALUES, PuwBench, counts

READ_ONLY = ("ID", "VERSION", "LATENCY") + tuple(f"COUNTER{k}" for k in range(5))
UNMAPPED = (0x034, 0x038, 0x03C, 0x054, 0x058, 0x07C, 0x094, 0x098, 0x0FC, 0x100, 0x400, 0x800, 0xFFC)


async def expect_error(bench, addr, write=False, data=0, strb=None):
    transfer = await bench.access(addr, write=write, data=data, strb=strb)
    assert transfer.pslverr == 1 and transfer.prdata == 0, \
        f"{transfer!r}: PSLVERR {transfer.pslverr} PRDATA 0x{transfer.prdata:08x}"


@cocotb.test()
async def reset_values_and_read_back(dut):
    rng = random.Random(2051)
    bench = await PuwBench.create(dut, budget=4000)

    # RESET VALUES
    for name, addr in REG.items():
        value = await bench.read(addr)
        assert value == RESET_VALUES[name], f"{name} reads 0x{value:08x} after reset"
    latency = await bench.read(REG["LATENCY"])
    assert (latency & 0xFF, latency >> 8 & 0xFF) == (112, 84)

    # FIELD WIDTHS, SIGNED FIELDS AS WRITTEN
    for name, mask in FIELD_MASKS.items():
        for value in (0xFFFFFFFF, rng.getrandbits(32), 0x00008000, 0x00007FFF, 0):
            transfer = await bench.write(REG[name], value)
            assert not transfer.pslverr, f"write of {name} refused"
            assert await bench.read(REG[name]) == value & mask, f"{name} after writing 0x{value:08x}"

    # BACK TO THE RESET VALUES, READ THROUGH THE PORT DRIVER AS WELL
    for name, mask in FIELD_MASKS.items():
        await bench.access(REG[name], write=True, data=RESET_VALUES[name])
        transfer = await bench.access(REG[name])
        assert (transfer.prdata, transfer.pslverr) == (RESET_VALUES[name], 0)
    await bench.finish(drain=False)


@cocotb.test()
async def refused_transfers(dut):
    rng = random.Random(2052)
    bench = await PuwBench.create(dut, budget=4000)
    await bench.play([(candidate(3), 0)] * 3)
    await bench.cycles(6)

    # READ-ONLY REGISTERS
    for name in READ_ONLY:
        await expect_error(bench, REG[name], write=True, data=rng.getrandbits(32))
    for name in ("ID", "VERSION", "LATENCY", "COUNTER1"):
        assert await bench.read(REG[name]) == RESET_VALUES[name]
    assert await bench.read(REG["COUNTER0"]) == 3

    # WRITE STROBES
    for strb in (0x0, 0x1, 0x3, 0x7, 0x8, 0xE):
        await expect_error(bench, REG["CENTRAL_CUT"], write=True, data=0x55, strb=strb)
        await expect_error(bench, REG["RMIN2"], write=True, data=4, strb=strb)
        await expect_error(bench, REG["COUNTER_CLEAR"], write=True, data=0x1F, strb=strb)
    assert await bench.read(REG["CENTRAL_CUT"]) == RESET_VALUES["CENTRAL_CUT"]
    assert await bench.read(REG["RMIN2"]) == RESET_VALUES["RMIN2"]
    assert await bench.read(REG["COUNTER0"]) == 3

    # MISALIGNED AND UNMAPPED ADDRESSES
    for addr in (REG["ID"], REG["VERTEX_WINDOW"], REG["COUNTER_CLEAR"], REG["FORWARD_CUT"], REG["COUNTER4"]):
        for low in (1, 2, 3):
            await expect_error(bench, addr + low)
            await expect_error(bench, addr + low, write=True, data=0x1)
    for addr in UNMAPPED:
        await expect_error(bench, addr)
        await expect_error(bench, addr, write=True, data=0xFFFFFFFF)
    assert await bench.read(REG["VERTEX_WINDOW"]) == RESET_VALUES["VERTEX_WINDOW"]
    assert await bench.read(REG["COUNTER0"]) == 3

    # IGNORED PSTRB ON READS AND PPROT
    transfer = await bench.access(REG["VERSION"], strb=0x5, prot=0x7)
    assert (transfer.pslverr, transfer.prdata) == (0, RESET_VALUES["VERSION"])
    transfer = await bench.access(REG["CENTRAL_CUT"], write=True, data=77, prot=0x5)
    assert not transfer.pslverr and transfer.prdata == 0
    assert await bench.read(REG["COUNTER_CLEAR"]) == 0
    await bench.finish()


def probe_event(source):
    """An event whose kept candidates show which register copy weighted it: two charged
    candidates 0 and 15 units from the vertex, two central and two forward neutrals, all kept at
    the reset values."""
    return event_words(source.head(), [
        candidate(500, eta=0, phi=0, z0=-8), candidate(40, eta=100, phi=100, z0=7),
        candidate(300, eta=10, phi=10, pid=PHOTON), candidate(200, eta=-20, phi=5, pid=PHOTON),
        candidate(100, eta=700, phi=20, pid=PHOTON), candidate(90, eta=710, phi=25, pid=PHOTON),
    ])


def signature(words):
    """Kept central neutrals, forward neutrals and charged candidates of a probe event."""
    fields = [CANDIDATE.unpack(word[1]) for word in words[1:-1]]
    return (sum(1 for c in fields if c["pid"] == PHOTON and abs(c["eta"]) < 614),
            sum(1 for c in fields if c["pid"] == PHOTON and abs(c["eta"]) >= 614),
            sum(1 for c in fields if c["pid"] != PHOTON))


DEFAULT = (2, 2, 2)
PROBES = {                      # register: (value, signature with it)
    "CENTRAL_CUT": (0xFFFF, (0, 2, 2)),
    "VERTEX_WINDOW": (0, (2, 2, 1)),
    "REGION_EDGE": (0x7FF, (2, 0, 2)),
    "FORWARD_CUT": (0xFFFF, (2, 0, 2)),
    "CENTRAL_A": (0x8000, (0, 2, 2)),
    "RMIN2": (0xFFFF, (1, 0, 2)),
}


@cocotb.test()
async def writes_at_the_decision_edge(dut):
    rng = random.Random(2053)
    source = PuwEventSource(rng)
    bench = await PuwBench.create(dut, budget=20000)
    expected = []

    # Each event closes long before its decision edge d = t_h + 84. A write whose access phase
    # starts at d - 1 weights the event, one at d or d + 1 only the events after it.
    for name, (value, changed) in PROBES.items():
        for shift in (-1, 0, 1):
            start = bench.next_edge() + 2
            player = bench.play_soon(probe_event(source), start)
            transfer = await bench.access(REG[name], write=True, data=value,
                                          setup=start + DECISION + shift - 1)
            assert transfer.access == start + DECISION + shift and not transfer.pslverr
            await player
            await bench.cycles(20)
            await bench.play(place(probe_event(source), rng))
            await bench.cycles(100)
            await bench.write(REG[name], RESET_VALUES[name])
            await bench.cycles(20)
            expected += [changed if shift < 0 else DEFAULT, changed]

    # A WRITE AT THE DECISION EDGE OF THE SECOND OF FOUR BACK-TO-BACK EVENTS, EIGHT EDGES APART
    events = [probe_event(source) for _ in range(4)]
    start = bench.next_edge() + 2
    player = bench.play_soon([word for words in events for word in words], start)
    second = start + len(events[0])
    await bench.access(REG["CENTRAL_CUT"], write=True, data=0xFFFF, setup=second + DECISION - 1)
    await player
    expected += [DEFAULT] * 2 + [PROBES["CENTRAL_CUT"][1]] * 2
    await bench.finish()

    seen = [signature(words) for words, _ in bench.records()]
    assert seen == expected, f"kept (central, forward, charged) per event {seen}, expected {expected}"
    assert bench.final_counters == counts()
