import random

import cocotb

from cone.top.cone_stimulus import ELECTRON, JET, EventSource, candidate, event_words, place
from cone.top.cone_tb import REG, RESET_VALUES, ConeBench, split_records

FIELD_MASKS = {"JET_RADIUS2": 0xFFFF, "JET_SEED_PT": 0xFFFF, "JET_AREA": 0xFF, "TAU_SEED_PT": 0xFFFF,
               "TAU_SIGNAL_RADIUS2": 0xFFFF, "TAU_ISOLATION_RADIUS2": 0xFFFF}
LIMITS = {"JET_LIMIT": 16, "TAU_LIMIT": 8}
UNMAPPED = (0x030, 0x034, 0x038, 0x03C, 0x058, 0x05C, 0x060, 0x080, 0x100, 0x400, 0x800, 0xFFC)


async def expect_error(bench, addr, write=False, data=0, strb=None):
    transfer = await bench.access(addr, write=write, data=data, strb=strb)
    assert transfer.pslverr == 1 and transfer.prdata == 0, \
        f"{transfer!r}: PSLVERR {transfer.pslverr} PRDATA 0x{transfer.prdata:08x}"


@cocotb.test()
async def read_back(dut):
    rng = random.Random(1051)
    bench = await ConeBench.create(dut, budget=4000)

    # FIELD WIDTHS
    for name, mask in FIELD_MASKS.items():
        for value in (0xFFFFFFFF, rng.getrandbits(32), 0):
            transfer = await bench.write(REG[name], value)
            assert not transfer.pslverr, f"write of {name} refused"
            assert await bench.read(REG[name]) == value & mask, f"{name} after writing 0x{value:08x}"

    # LIMITS IN AND OUT OF RANGE
    for name, top in LIMITS.items():
        for value in (1, top, rng.randint(2, top - 1)):
            transfer = await bench.write(REG[name], value)
            assert not transfer.pslverr, f"{name} = {value} refused"
            assert await bench.read(REG[name]) == value
        for value in (0, top + 1, 31, 32 + top, 0x10000 | top, 0x80000001, 0xFFFFFFFF):
            before = await bench.read(REG[name])
            await expect_error(bench, REG[name], write=True, data=value)
            assert await bench.read(REG[name]) == before, f"{name} changed by a refused write"

    await bench.finish(drain=False)


@cocotb.test()
async def refused_transfers(dut):
    rng = random.Random(1052)
    bench = await ConeBench.create(dut, budget=4000)
    await bench.play([(candidate(3), 0)] * 3)
    await bench.cycles(6)

    # READ-ONLY REGISTERS
    for name in ("ID", "VERSION", "LATENCY") + tuple(f"COUNTER{k}" for k in range(6)):
        await expect_error(bench, REG[name], write=True, data=rng.getrandbits(32))
    for name in ("ID", "VERSION", "LATENCY", "COUNTER1"):
        assert await bench.read(REG[name]) == RESET_VALUES[name]
    assert await bench.read(REG["COUNTER0"]) == 3

    # WRITE STROBES
    for strb in (0x0, 0x1, 0x3, 0x7, 0x8, 0xE):
        await expect_error(bench, REG["JET_AREA"], write=True, data=0x55, strb=strb)
        await expect_error(bench, REG["JET_LIMIT"], write=True, data=4, strb=strb)
        await expect_error(bench, REG["COUNTER_CLEAR"], write=True, data=0x3F, strb=strb)
    assert await bench.read(REG["JET_AREA"]) == RESET_VALUES["JET_AREA"]
    assert await bench.read(REG["JET_LIMIT"]) == RESET_VALUES["JET_LIMIT"]
    assert await bench.read(REG["COUNTER0"]) == 3

    # MISALIGNED AND UNMAPPED ADDRESSES
    for addr in (REG["ID"], REG["JET_AREA"], REG["COUNTER_CLEAR"], REG["COUNTER5"]):
        for low in (1, 2, 3):
            await expect_error(bench, addr + low)
            await expect_error(bench, addr + low, write=True, data=0x1)
    for addr in UNMAPPED:
        await expect_error(bench, addr)
        await expect_error(bench, addr, write=True, data=0xFFFFFFFF)
    assert await bench.read(REG["JET_AREA"]) == RESET_VALUES["JET_AREA"]
    assert await bench.read(REG["COUNTER0"]) == 3

    # IGNORED PSTRB ON READS AND PPROT
    transfer = await bench.access(REG["VERSION"], strb=0x5, prot=0x7)
    assert (transfer.pslverr, transfer.prdata) == (0, RESET_VALUES["VERSION"])
    transfer = await bench.access(REG["JET_AREA"], write=True, data=77, prot=0x5)
    assert not transfer.pslverr
    assert await bench.read(REG["COUNTER_CLEAR"]) == 0
    await bench.finish()


def first_jet(record):
    return JET.unpack(record[1][1])


@cocotb.test()
async def writes_at_the_hand_off(dut):
    rng = random.Random(1053)
    source = EventSource(rng)
    bench = await ConeBench.create(dut, budget=6000)
    seeded = [candidate(20, eta=0, phi=0, pid=ELECTRON), candidate(15, eta=300, phi=300),
              candidate(5, eta=10, phi=0)]
    handoffs = []

    # Each event closes with the search free, so its hand-off is at trailer + 2.
    async def event_with_write(name, value, shift, words=None):
        words = words or event_words(source.head(), seeded)
        start = bench.next_edge() + 2
        handoff = start + len(words) - 1 + 2
        player = bench.play_soon(words, start)
        transfer = await bench.access(REG[name], write=True, data=value, setup=handoff + shift - 1)
        assert transfer.access == handoff + shift and not transfer.pslverr
        await player
        handoffs.append(handoff)
        await bench.cycles(80)

    # WRITE ONE EDGE BEFORE, AT AND AFTER THE HAND-OFF
    await event_with_write("JET_AREA", 50, -1)
    await event_with_write("JET_AREA", 60, 0)
    await event_with_write("JET_AREA", 70, 1)
    await event_with_write("TAU_SEED_PT", 30, 0)
    await event_with_write("JET_RADIUS2", 0, 0)
    await event_with_write("JET_SEED_PT", 0xFFFF, 30)

    # HELD EVENT: HAND-OFF AT THE END OF THE PREVIOUS SEARCH
    await bench.write(REG["JET_SEED_PT"], 8)
    await bench.write(REG["TAU_SEED_PT"], 8)
    await bench.write(REG["JET_RADIUS2"], 10486)
    start = bench.next_edge() + 2
    first, second, third = (event_words(source.head(), seeded) for _ in range(3))
    player = bench.play_soon(first + second, start)
    held_handoff = start + len(first) - 1 + 2 + 66
    await bench.access(REG["JET_AREA"], write=True, data=90, setup=held_handoff - 1)
    await player
    await bench.play(place(third, rng), start=held_handoff + 10)

    # BACK-TO-BACK FULL EVENTS, WRITE AT THE SECOND HAND-OFF
    full = [event_words(source.head(), (seeded * 22)[:64]) for _ in range(3)]
    start = bench.next_edge() + 100
    items = place(full[0], offset=72 - len(full[0])) + place(full[1], offset=0) + place(full[2], offset=0)
    player = bench.play_soon(items, start)
    second_trailer = start + 72 + len(full[1]) - 1
    await bench.access(REG["JET_AREA"], write=True, data=110, setup=second_trailer + 2 - 1)
    await player
    result = await bench.finish()

    jets = [first_jet(record) for record in split_records(bench.jet_words)]
    taus = [len(record) - 1 for record in split_records(bench.tau_words)]
    assert [jet["area"] for jet in jets] == [50, 50, 60, 70, 70, 70, 70, 70, 90, 90, 90, 110], jets
    assert [jet["members"] for jet in jets[:7]] == [2, 2, 2, 2, 2, 1, 2], jets
    assert taus[:7] == [2, 2, 2, 2, 0, 0, 2], taus
    assert [event["handoff_edge"] for event in result.events[:6]] == handoffs
    assert result.events[7]["handoff_edge"] == held_handoff
