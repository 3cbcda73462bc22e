import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from cone.top.cone_stimulus import ELECTRON, JET, EventSource, candidate, event_words, place
from cone.top.cone_tb import (APB_SIGNALS, APB_TIMEOUT, LATENCY, REG, RESET_VALUES, ConeBench,
                              split_records, value_of)

GRID = [(-700 + 200 * i, 64 + 128 * j) for j in range(8) for i in range(8)]


def busy_event(source):
    """Sixteen jets and eight taus, so that both records are long."""
    return event_words(source.head(), [candidate(300 - n, eta=eta, phi=phi, pid=ELECTRON)
                                       for n, (eta, phi) in enumerate(GRID[:24])])


@cocotb.test()
async def reset_mid_event(dut):
    rng = random.Random(1061)
    source = EventSource(rng)
    bench = await ConeBench.create(dut, budget=3000)

    # REGISTERS AND COUNTERS AWAY FROM RESET VALUES
    for name, value in (("JET_RADIUS2", 1), ("JET_SEED_PT", 2), ("JET_LIMIT", 3), ("JET_AREA", 4),
                        ("TAU_SEED_PT", 5), ("TAU_SIGNAL_RADIUS2", 6), ("TAU_ISOLATION_RADIUS2", 7),
                        ("TAU_LIMIT", 1)):
        await bench.write(REG[name], value)
    await bench.play(place(source.event(5, crc=1, count=9), rng) + [(candidate(1), 0)])

    # RESET INSIDE AN EVENT
    # Words while rst_ni is low are ignored and the rest of the event is stray after release.
    words = source.event(40)
    start = bench.next_edge() + 2
    player = bench.play_soon(words, start)
    release = await bench.reset(hold=3, first=start + 12)
    await player
    stray = len(words) - (release - start)
    await bench.cycles(10)

    assert await bench.read_counters() == [stray, 0, 0, 0, 0, 0]
    for name, value in RESET_VALUES.items():
        if not name.startswith("COUNTER"):
            assert await bench.read(REG[name]) == value, f"{name} not at its reset value"

    # RECOVERY
    await bench.play(place(source.event(20), rng))
    await bench.finish()
    assert len(split_records(bench.jet_words)) == 1


@cocotb.test()
async def reset_mid_search_and_record(dut):
    rng = random.Random(1062)
    source = EventSource(rng)
    bench = await ConeBench.create(dut, budget=6000)
    cut_edges = []

    # RESET DURING THE SEARCH, WITH A HELD EVENT
    first, second = busy_event(source), source.event(3)
    start = bench.next_edge() + 2
    await bench.play(first + second, start=start)
    handoff = start + len(first) - 1 + 2
    await bench.reset(hold=2, first=handoff + 30)

    # RESET INSIDE BOTH RECORDS, INSIDE THE JET RECORD ONLY, AND INSIDE THE TAU RECORD
    # The jet record is 18 words long and the tau record 9.
    for offset in (4, 12):
        start = bench.next_edge() + 2
        await bench.play(busy_event(source), start=start)
        cut_edges.append(start + LATENCY + offset)
        await bench.reset(hold=2, first=cut_edges[-1])
    await bench.write(REG["JET_LIMIT"], 1)
    start = bench.next_edge() + 2
    await bench.play(busy_event(source), start=start)
    cut_edges.append(start + LATENCY + 5)
    await bench.reset(hold=2, first=cut_edges[-1])

    # RECOVERY
    await bench.play(place(busy_event(source), rng))
    result = await bench.finish()

    bench.log.info("fates: %s", [event["fate"] for event in result.events])
    jet_edges = {word[0] for word in bench.jet_words}
    tau_edges = {word[0] for word in bench.tau_words}
    for cut in cut_edges[:2]:
        assert cut - 1 in jet_edges and cut not in jet_edges, f"jet record not cut at edge {cut}"
    for cut in cut_edges[0], cut_edges[2]:
        assert cut - 1 in tau_edges and cut not in tau_edges, f"tau record not cut at edge {cut}"
    assert len(split_records(bench.jet_words)) == 2
    assert len(split_records(bench.tau_words)) == 2


@cocotb.test()
async def first_cycle_after_reset(dut):
    rng = random.Random(1063)
    source = EventSource(rng)
    bench = await ConeBench.create(dut, budget=3000)

    # PENDING INCREMENT LOST, TRANSFER CUT IN ITS ACCESS PHASE
    start = bench.next_edge() + 4
    player = bench.play_soon([(0x3, 0)], start)
    cut = cocotb.start_soon(bench.access(REG["JET_AREA"], write=True, data=9, setup=start))
    release = await bench.reset(hold=3, first=start + 2)
    await player
    assert await cut is None, "transfer answered across reset"

    # HEADER AND ACCESS IN THE FIRST CYCLE AFTER RELEASE
    # Both are started before the reset, because reset() returns after the release edge.
    first = bench.next_edge() + 4
    release = first + 2
    player = bench.play_soon(source.event(12), release)
    access = cocotb.start_soon(bench.access(REG["JET_AREA"], write=True, data=44, setup=release))
    assert await bench.reset(hold=2, first=first) == release
    transfer = await access
    assert transfer is not None and transfer.access == release + 1 and not transfer.pslverr
    await player
    assert await bench.read(REG["JET_AREA"]) == 44
    await bench.finish()

    jets = split_records(bench.jet_words)
    assert len(jets) == 1 and jets[0][0][0] == release + LATENCY
    assert JET.unpack(jets[0][1][1])["area"] == 44
    assert bench.final_counters[0] == 0, "increment pending at reset not lost"


async def hold_access_phase(bench, addr, setup, edges):
    """A read with its setup phase sampled at edge setup and its access phase held for the given
    number of edges, then until rst_ni falls. Returns PREADY as sampled at each of those edges."""
    dut = bench.dut
    await bench.at(setup)
    dut.apb_psel_i.value = 1
    dut.apb_penable_i.value = 0
    dut.apb_pwrite_i.value = 0
    dut.apb_paddr_i.value = addr
    await RisingEdge(dut.clk_i)
    dut.apb_penable_i.value = 1
    ready = []
    for _ in range(edges):
        await FallingEdge(dut.clk_i)
        ready.append(value_of(dut.apb_pready_o))
    if value_of(dut.rst_ni) == 1:
        await FallingEdge(dut.rst_ni)
    for name in APB_SIGNALS:
        getattr(dut, f"apb_{name}_i").value = 0
    return ready


@cocotb.test()
async def access_across_release(dut):
    bench = await ConeBench.create(dut, budget=2000)

    # SETUP PHASE IN RESET, ACCESS PHASE AFTER RELEASE
    first = bench.next_edge() + 4
    release = first + 3
    hung = cocotb.start_soon(hold_access_phase(bench, REG["ID"], setup=release - 1,
                                               edges=APB_TIMEOUT))
    assert await bench.reset(hold=3, first=first) == release

    # MASTER RESET WITH THE BLOCK, NEXT SETUP PHASE IN THE FIRST CYCLE AFTER RELEASE
    # A transfer that never gets PREADY can only end in reset, so the master is reset with the
    # block right after the last access edge.
    first = release + APB_TIMEOUT
    second = first + 2
    access = cocotb.start_soon(bench.access(REG["JET_AREA"], write=True, data=44, setup=second))
    assert await bench.reset(hold=2, first=first) == second
    ready = await hung
    assert ready == [0] * APB_TIMEOUT, \
        f"PREADY {ready} in the access phase at edges {release} to {first - 1}"
    hung_transfer = next(t for t in bench.accesses if t.access == release)
    assert hung_transfer.setup is None and hung_transfer.end is None and hung_transfer.cut

    transfer = await access
    assert transfer is not None, "transfer after release cut off"
    assert transfer.setup == second and transfer.access == second + 1
    assert transfer.end == second + 2 and not transfer.pslverr
    assert await bench.read(REG["JET_AREA"]) == 44
    await bench.finish(drain=False)
