import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from puw.top.puw_stimulus import LATENCY, PuwEventSource, candidate, place
from puw.top.puw_tb import COUNTERS, REG, RESET_VALUES, PuwBench, counts, split_records

AWAY = {"VERTEX_WINDOW": 3, "RMIN2": 1, "R02": 100, "REGION_EDGE": 5, "CENTRAL_A0": 6,
        "CENTRAL_A": 0xFFF7, "CENTRAL_P0": 8, "CENTRAL_B": 0x8009, "CENTRAL_CUT": 10,
        "FORWARD_A0": 11, "FORWARD_A": 12, "FORWARD_P0": 13, "FORWARD_B": 14, "FORWARD_CUT": 15}


def nothing_old_after(bench, release):
    """Output words after a reset that belong to events whose header came before it."""
    old = [edge for edge, *_ in bench.cand_words + bench.vtx_words if release <= edge < release + LATENCY]
    return old


@cocotb.test()
async def reset_in_mid_traffic(dut):
    rng = random.Random(2061)
    source = PuwEventSource(rng)
    bench = await PuwBench.create(dut, budget=12000)

    # REGISTERS AND COUNTERS AWAY FROM RESET VALUES
    await bench.write_registers(AWAY)
    await bench.play(place(source.event(5, crc=1, count=9), rng) + [(candidate(1), 0)])
    await bench.cycles(10)
    assert await bench.read_counters() == counts(stray=1, length=1, crc=1)
    await bench.write_registers({name: RESET_VALUES[name] for name in AWAY})

    # RESET INSIDE AN INPUT EVENT, WITH EARLIER EVENTS STILL IN THE DELAY LINE
    # Words while rst_ni is low are ignored and the rest of the event is stray after release.
    events = [source.event(64) for _ in range(3)]
    start = bench.next_edge() + 2
    items = events[0] + events[1] + events[2]
    player = bench.play_soon(items, start)
    cut = start + len(events[0]) + len(events[1]) + 20
    release = await bench.reset(hold=3, first=cut)
    await player
    stray = len(items) - (release - start)
    await bench.cycles(LATENCY + 20)
    assert await bench.read_counters() == counts(stray=stray)
    for name, value in RESET_VALUES.items():
        if not name.startswith("COUNTER"):
            assert await bench.read(REG[name]) == value, f"{name} not at its reset value"
    releases = [release]

    # RESET WHILE AN OUTPUT EVENT LEAVES, AND AT THE DECISION EDGE OF THE NEXT ONE
    for offset in (LATENCY + 30, 84):
        start = bench.next_edge() + 2
        player = bench.play_soon(events[0] + events[1], start)
        releases.append(await bench.reset(hold=2, first=start + offset))
        await player
        await bench.cycles(LATENCY + 20)

    # RESET OF ONE EDGE
    start = bench.next_edge() + 2
    await bench.play(place(source.event(30), rng), start=start)
    releases.append(await bench.reset(hold=1, first=start + 100))

    # RECOVERY
    await bench.cycles(3)
    await bench.play(place(source.event(20), rng) + place(source.event(64), rng))
    await bench.finish()

    for release in releases:
        old = nothing_old_after(bench, release)
        assert not old, f"words of events from before the reset at edge {release} left at {old[:4]}"
    assert len(split_records(bench.cand_words)) >= 2


@cocotb.test()
async def first_cycle_after_reset(dut):
    rng = random.Random(2062)
    source = PuwEventSource(rng)
    bench = await PuwBench.create(dut, budget=4000)

    # PENDING INCREMENT LOST, TRANSFER CUT IN ITS ACCESS PHASE
    start = bench.next_edge() + 4
    player = bench.play_soon([(0x3, 0)], start)
    cut = cocotb.start_soon(bench.access(REG["CENTRAL_CUT"], write=True, data=9, setup=start))
    release = await bench.reset(hold=3, first=start + 2)
    await player
    assert await cut is None, "transfer answered across reset"

    # HEADER AND ACCESS IN THE FIRST CYCLE AFTER RELEASE
    # Both are started before the reset, because reset() returns after the release edge.
    first = bench.next_edge() + 4
    release = first + 2
    player = bench.play_soon(source.event(12), release)
    access = cocotb.start_soon(bench.access(REG["CENTRAL_CUT"], write=True, data=44, setup=release))
    assert await bench.reset(hold=2, first=first) == release
    transfer = await access
    assert transfer is not None and transfer.access == release + 1 and not transfer.pslverr
    await player
    assert await bench.read(REG["CENTRAL_CUT"]) == 44
    await bench.finish()

    records = split_records(bench.cand_words)
    assert len(records) == 1 and records[0][0][0] == release + LATENCY
    assert bench.final_counters == counts(), "increment pending at reset not lost"


@cocotb.test()
async def setup_phase_in_reset(dut):
    bench = await PuwBench.create(dut, budget=3000)
    dut = bench.dut

    # The setup phase is sampled at the last edge in reset and the access phase is held for eight
    # edges after release: PREADY must stay low.
    first = bench.next_edge() + 4
    hold = 3
    driver = cocotb.start_soon(bench.reset(hold=hold, first=first))
    await bench.at(first + hold - 1)
    dut.apb_psel_i.value = 1
    dut.apb_penable_i.value = 0
    dut.apb_pwrite_i.value = 1
    dut.apb_paddr_i.value = REG["CENTRAL_CUT"]
    dut.apb_pwdata_i.value = 77
    dut.apb_pstrb_i.value = 0xF
    await RisingEdge(dut.clk_i)
    dut.apb_penable_i.value = 1
    readies = []
    for _ in range(8):
        await FallingEdge(dut.clk_i)
        readies.append(int(dut.apb_pready_o.value))
    await driver
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb"):
        getattr(dut, f"apb_{name}_i").value = 0
    await bench.cycles(2)

    assert not any(readies), f"PREADY after a setup phase in reset: {readies}"
    assert await bench.read(REG["CENTRAL_CUT"]) == RESET_VALUES["CENTRAL_CUT"]
    assert await bench.read_counters() == [0] * COUNTERS
    await bench.finish(drain=False)
