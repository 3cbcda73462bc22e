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


def seen_at(words, edges):
    return [word for word in words if word[0] in edges]


@cocotb.test()
async def first_edge_after_reset_with_records_in_flight(dut):
    rng = random.Random(1065)
    source = EventSource(rng)
    bench = await ConeBench.create(dut, budget=4000)
    away = {"JET_LIMIT": 12, "JET_AREA": 50, "TAU_LIMIT": 6}
    rounds = []

    # Each reset is released five edges into both records of a busy event, so both records are
    # in flight through it. The header and the transfer both start on the first working edge, and
    # a read targets a register that was written away from its reset value.
    for hold, name, value in ((1, "JET_LIMIT", None), (2, "JET_AREA", 44),
                              (3, "TAU_LIMIT", None), (4, "JET_LIMIT", 3)):
        for register, setting in away.items():
            await bench.write(REG[register], setting)
        start = bench.next_edge() + 2
        await bench.play(busy_event(source), start=start)
        release = start + LATENCY + 5
        first = release - hold

        player = bench.play_soon(source.event(20), release)
        access = cocotb.start_soon(bench.access(REG[name], write=value is not None,
                                                data=value or 0, setup=release))
        assert await bench.reset(hold=hold, first=first) == release
        transfer = await access
        await player
        rounds.append((start, first, release, name, value, transfer))
        await bench.drain()

    result = await bench.finish(drain=False)
    events = {event["t_h"]: event for event in result.events}
    answers = dict(zip(bench.model_accesses(), result.apb))
    for start, first, release, name, value, transfer in rounds:
        reset_edges = set(range(first, release))
        quiet = set(range(first, release + 1))

        # RECORDS IN FLIGHT, QUIET IN RESET AND ON THE FIRST WORKING EDGE
        busy = events[start]
        for stream, words in (("jet", bench.jet_words), ("tau", bench.tau_words)):
            planned = {word[0] for word in busy[f"{stream}_words"]}
            assert {first - 1} | quiet <= planned, f"{stream} record not in flight at edge {first}"
            assert seen_at(words, {first - 1}), f"{stream} record not started before edge {first}"
            assert not seen_at(words, quiet), f"{stream} word between edges {first} and {release}"
        assert reset_edges <= set(bench.resets)

        # TRANSFER SET UP ON THE FIRST WORKING EDGE
        assert transfer is not None, f"{name} transfer at edge {release} cut off"
        assert (transfer.setup, transfer.access) == (release, release + 1)
        expected = answers[transfer]
        assert (transfer.end, transfer.prdata, transfer.pslverr) == expected, \
            f"{transfer!r}: model answers {expected}"
        if value is None:
            assert expected[1:] == (RESET_VALUES[name], 0), f"model reads {name} as {expected}"

        # EVENT OPENED ON THE FIRST WORKING EDGE
        event = events.get(release)
        assert event is not None and event["fate"] == "searched", f"no normal event at {release}"
        if value is not None:
            assert getattr(event["registers"], name.lower()) == value, f"{name} write not used"
        for stream, words in (("jet", bench.jet_words), ("tau", bench.tau_words)):
            record = event[f"{stream}_words"]
            assert record[0][0] == release + LATENCY
            assert seen_at(words, {word[0] for word in record}) == record, \
                f"{stream} record of the event at edge {release} differs from the model"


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
