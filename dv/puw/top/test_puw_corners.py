import random

import cocotb

from puw.model.arithmetic import Registers, sigmoid, x_value
from puw.top.puw_stimulus import (CANDIDATE, CHARGED_HADRON, DECISION, ELECTRON, MUON,
                                  NEUTRAL_HADRON, PHOTON, TRAILER, WEIGHT_ONE, PuwEventSource,
                                  bin_centre, crc32, describe_vertex, event_words, header,
                                  nearest_offsets, offsets_at, slots)
from puw.top.puw_tb import PuwBench, counts


class Numbering:
    def __init__(self):
        self.number = 0

    def event(self, candidates, **trailer_fields):
        self.number += 1
        return event_words(header(bx=0x100 + self.number, number=self.number), candidates,
                           **trailer_fields)


def seen_events(bench):
    """Decoded output events: candidates, trailer and vertex record."""
    events = []
    for words, record in bench.records():
        events.append({"candidates": [CANDIDATE.unpack(word[1]) for word in words[1:-1]],
                       "trailer": TRAILER.unpack(words[-1][1]),
                       "vertex": describe_vertex(record[1])})
    return events


async def play_decided(bench, items):
    """Plays the items and waits until the last event has passed its decision edge, so that
    register writes after it cannot reach it."""
    await bench.play(items)
    await bench.cycles(DECISION)


async def run(bench, rng, events, writes=None):
    if writes:
        await bench.write_registers(writes)
    await play_decided(bench, slots(events, rng))
    await bench.finish()
    return seen_events(bench)


def charged(pt, eta=0, phi=0, z0=0, pid=CHARGED_HADRON):
    return CANDIDATE.pack(pt=pt, eta=eta, phi=phi % 1024, pid=pid, z0=z0)


def neutral(pt, eta=0, phi=0, pid=PHOTON, z0=0):
    return CANDIDATE.pack(pt=pt, eta=eta, phi=phi % 1024, pid=pid, z0=z0)


def weight_without_activity(pt, registers, region):
    a0, a, p0, b, _ = registers.region(region)
    return sigmoid(x_value(0, pt, a0, a, p0, b))


@cocotb.test()
async def empty_and_pt_zero(dut):
    rng = random.Random(2031)
    bench = await PuwBench.create(dut, budget=4000)
    events = Numbering()
    # Every neutral is kept, and A0 = 0 makes the weight without activity well above 0.
    registers = Registers(central_a0=0, forward_a0=0, central_cut=0, forward_cut=0)

    # EMPTY EVENT, AND A VERTEX WHOSE NEIGHBOURS ALL HAVE PT 0
    # The vertex comes from a charged candidate far from the neutrals, so every annulus holds only
    # pt-0 candidates and the activity is zero.
    far = charged(500, eta=-900, phi=512, z0=40)
    zero_pt = [charged(0, eta=10 * n, phi=3 * n, z0=40) for n in range(1, 6)]
    central = neutral(40, eta=0, phi=0)
    forward = neutral(40, eta=800, phi=0, pid=NEUTRAL_HADRON)
    forward_neighbours = [neutral(0, eta=800 + 10 * n, phi=2 * n) for n in range(1, 4)]
    seen = await run(bench, rng, [
        events.event([]),
        events.event([far] + zero_pt + [central, forward] + forward_neighbours),
    ], {"CENTRAL_A0": 0, "FORWARD_A0": 0, "CENTRAL_CUT": 0, "FORWARD_CUT": 0})

    empty, event = seen
    assert empty["candidates"] == [] and empty["trailer"]["count"] == 0
    assert empty["trailer"]["crc"] == crc32([header(bx=0x101, number=1)])
    assert empty["vertex"]["no_vertex"] == 1 and empty["vertex"]["bin"] == 0
    weights = {(c["eta"], c["pid"]): c["weight"] for c in event["candidates"] if c["pid"] >= PHOTON}
    assert weights[(0, PHOTON)] == weight_without_activity(40, registers, "central")
    assert weights[(800, NEUTRAL_HADRON)] == weight_without_activity(40, registers, "forward")
    assert event["vertex"]["associated"] == 6


@cocotb.test()
async def same_position_and_inner_radius(dut):
    rng = random.Random(2032)
    bench = await PuwBench.create(dut, budget=4000)
    events = Numbering()

    # RMIN2 = 0: A NEIGHBOUR AT THE SAME POSITION IS IN THE ANNULUS WITH G = 255
    pair = [charged(300, eta=100, phi=200), neutral(30, eta=100, phi=200)]
    # FORWARD NEUTRAL ON TOP OF ANOTHER NEUTRAL AND OF A PILE-UP CHARGED CANDIDATE
    stacked = [charged(300, eta=0, phi=0), neutral(20, eta=700, phi=50), neutral(25, eta=700, phi=50),
               charged(60, eta=-700, phi=900, z0=-400), neutral(22, eta=-700, phi=900, pid=NEUTRAL_HADRON)]

    # The same events at RMIN2 = 0, where dR2 = 0 is in the annulus, and at the default, where it
    # is inside the inner radius. Without activity every neutral here has weight 0.
    await bench.write_registers({"RMIN2": 0})
    await play_decided(bench, slots([events.event(pair), events.event(stacked)], rng))
    await bench.write_registers({"RMIN2": 7})
    await play_decided(bench, slots([events.event(pair), events.event(stacked)], rng))
    await bench.finish()

    seen = seen_events(bench)
    assert [event["trailer"]["count"] for event in seen] == [2, 4, 1, 1]
    assert seen[0]["candidates"][1]["weight"] == WEIGHT_ONE


@cocotb.test()
async def vertex_corners(dut):
    rng = random.Random(2033)
    bench = await PuwBench.create(dut, budget=8000)
    events = Numbering()

    plans = []

    def add(candidates, vertex_bin, note):
        plans.append((events.event(candidates), vertex_bin, note))

    # NO CHARGED CANDIDATE
    add([neutral(50, eta=20 * n, phi=7 * n) for n in range(10)] +
        [neutral(50, eta=700 + 5 * n, phi=3 * n) for n in range(5)], None, "no charged")
    # CHARGED CANDIDATES OF PT 0 ONLY
    add([charged(0, z0=10 * n) for n in range(8)] + [neutral(50)], None, "charged of pt 0")
    # ALL CHARGED AT ONE Z0
    add([charged(rng.randint(1, 2000), eta=rng.randint(-600, 600), phi=rng.randrange(1024), z0=100,
                 pid=rng.choice((CHARGED_HADRON, ELECTRON, MUON))) for _ in range(64)], 38, "one z0")
    # A SINGLE BIN: THREE WINDOWS TIE AND THE BIN OF THE PEAK WINS
    add([charged(100, z0=-350)], 10, "one bin")
    # TWO EQUAL NEIGHBOURING BINS: WINDOWS AND BINS TIE, THE LOWEST WINS
    add([charged(50, z0=-350), charged(50, z0=-330)], 10, "two bins")
    # A HIGHER BIN WITH THE SAME WINDOW SUM
    add([charged(30, z0=-350), charged(30, z0=-330), charged(40, z0=-310), charged(30, z0=-290)], 12,
        "higher bin")
    # TWO EQUAL CLUSTERS FAR APART
    add([charged(200, z0=300), charged(200, z0=-300)], 13, "two clusters")
    # FIRST BIN
    add([charged(400, z0=-512), charged(400, z0=-500)], 0, "first bin")
    # LAST BIN
    add([charged(400, z0=511), charged(400, z0=500)], 63, "last bin")
    # PT CAPPED AT 1023 IN THE HISTOGRAM
    add([charged(0xFFFF, z0=0)] + [charged(600, z0=200)] * 2, 44, "capped pt")
    # ASSOCIATION ON THE WINDOW EDGE: W_9 is the largest, so z_v = -360
    add([charged(1000, z0=-345), charged(5, z0=-340), charged(5, z0=-339), charged(5, z0=-380),
         charged(5, z0=-381)], 9, "window edge")

    seen = await run(bench, rng, [words for words, _, _ in plans])

    for event, (_, vertex_bin, note) in zip(seen, plans):
        vertex = event["vertex"]
        if vertex_bin is None:
            assert (vertex["no_vertex"], vertex["bin"], vertex["z"], vertex["window"],
                    vertex["associated"]) == (1, 0, 0, 0, 0), f"{note}: {vertex}"
        else:
            assert (vertex["no_vertex"], vertex["bin"], vertex["z"]) == \
                (0, vertex_bin, bin_centre(vertex_bin)), f"{note}: {vertex}"
    assert seen[2]["vertex"]["associated"] == 64 and seen[2]["trailer"]["count"] == 64
    assert all(c["weight"] == WEIGHT_ONE for c in seen[2]["candidates"])
    assert seen[9]["vertex"]["window"] == 1200, seen[9]["vertex"]
    assert (seen[10]["vertex"]["associated"], seen[10]["vertex"]["dropped"]) == (3, 2), seen[10]["vertex"]
    assert seen[1]["vertex"]["dropped"] == 8


@cocotb.test()
async def wide_vertex_window(dut):
    rng = random.Random(2037)
    bench = await PuwBench.create(dut, budget=6000)
    events = Numbering()

    # WINDOW 600: ON THE EDGE, ONE PAST IT, AND WELL INSIDE
    # The vertex is at bin 44 (z_v = 200), and the others are too light to move it.
    wide = [charged(1000, z0=200), charged(5, z0=-400), charged(5, z0=-401), charged(5, z0=100)]
    await bench.write_registers({"VERTEX_WINDOW": 600})
    await play_decided(bench, slots([events.event(wide)], rng))

    # WINDOW 1023, THE LARGEST: EVERY Z0 FROM THE FIRST BIN'S CENTRE IS INSIDE
    widest = [charged(1000, z0=-512), charged(5, z0=7), charged(5, z0=8), charged(5, z0=511)]
    await bench.write_registers({"VERTEX_WINDOW": 1023})
    await play_decided(bench, slots([events.event(widest)], rng))
    await bench.write_registers({"VERTEX_WINDOW": 20})
    await bench.finish()

    seen = seen_events(bench)
    assert [event["vertex"]["z"] for event in seen] == [bin_centre(44), bin_centre(0)]
    assert [(event["vertex"]["associated"], event["vertex"]["dropped"]) for event in seen] == \
        [(3, 1), (4, 0)], [event["vertex"] for event in seen]
    assert [c["z0"] for c in seen[0]["candidates"]] == [200, -400, 100]
    assert [c["z0"] for c in seen[1]["candidates"]] == [-512, 7, 8, 511]


@cocotb.test()
async def radius_and_region_edges(dut):
    rng = random.Random(2034)
    bench = await PuwBench.create(dut, budget=8000)
    events = Numbering()
    anchor = charged(2000, eta=-1000, phi=600)

    # NEIGHBOURS EXACTLY ON EACH RADIUS AND ONE STEP INSIDE AND OUTSIDE
    inner, outer = 8, 5897
    (inner_deta, inner_dphi), = offsets_at(inner, 1)
    (outer_deta, outer_dphi), = offsets_at(outer, 1)
    below_inner, above_inner = nearest_offsets(inner)
    below_outer, above_outer = nearest_offsets(outer)
    radius_events, inside = [], []
    for (deta, dphi), in_annulus in (((inner_deta, inner_dphi), True), ((outer_deta, outer_dphi), False),
                                     (below_inner[1:], False), (above_inner[1:], True),
                                     (below_outer[1:], True), (above_outer[1:], False)):
        inside += [in_annulus] * 4
        for centre in (0, 700):
            radius_events.append(events.event([anchor, charged(300, eta=centre + deta, phi=100 + dphi),
                                               neutral(30, eta=centre, phi=100)]))
            radius_events.append(events.event([anchor, charged(300, eta=centre - deta, phi=100 - dphi),
                                               neutral(30, eta=centre, phi=100)]))

    # REGION EDGE: ON THE EDGE IS FORWARD, ONE INSIDE IS CENTRAL, ETA = -1024 IS FORWARD
    # The neighbour is pile-up, which only a forward neutral sees.
    region_etas = (613, 614, 615, -613, -614, -615, -1024, 1023)
    region_events = [events.event([anchor, neutral(30, eta=eta, phi=300),
                                   charged(200, eta=eta - 20 if eta > 0 else eta + 20, phi=310, z0=-300)])
                     for eta in region_etas]

    # PHI WRAP-AROUND
    wrap_events = [events.event([anchor, charged(250, eta=5, phi=phi_neighbour), neutral(40, eta=0, phi=phi)])
                   for phi, phi_neighbour in ((1020, 5), (3, 1000), (0, 1023), (1023, 0), (512, 0))]

    await bench.write_registers({"RMIN2": inner, "R02": outer})
    await play_decided(bench, slots(radius_events + region_events, rng))
    await bench.write_registers({"RMIN2": 7, "R02": 5898, "REGION_EDGE": 614})
    await play_decided(bench, slots(wrap_events, rng))
    await bench.finish()

    # Without a neighbour in the annulus the weight is 0 and the neutral is dropped, with the one
    # neighbour it is kept.
    seen = seen_events(bench)
    kept = [any(c["pid"] == PHOTON for c in event["candidates"]) for event in seen]
    radius_kept = kept[:len(radius_events)]
    region_kept = kept[len(radius_events):len(radius_events) + len(region_events)]
    wrap_kept = kept[len(radius_events) + len(region_events):]
    assert radius_kept == inside, f"neutrals kept {radius_kept}, neighbour in the annulus {inside}"
    assert region_kept == [abs(eta) >= 614 for eta in region_etas], region_kept
    assert wrap_kept == [True, True, True, True, False], wrap_kept


@cocotb.test()
async def saturated_and_extreme_weights(dut):
    rng = random.Random(2035)
    bench = await PuwBench.create(dut, budget=8000)
    events = Numbering()

    # SATURATED CANDIDATES
    # Every candidate saturated at one point, so that the forward activity is the largest sum.
    stacked = [charged(0xFFFF, eta=700, phi=10, z0=0) for _ in range(32)] + \
              [neutral(0xFFFF, eta=700, phi=10) for _ in range(32)]
    mixed = [charged(0xFFFF, eta=0, phi=0), neutral(0xFFFF, eta=30, phi=10), neutral(0xFFFE, eta=-30, phi=5),
             neutral(0xFFFF, eta=900, phi=0), charged(0xFFFF, eta=910, phi=2, z0=-500)]
    await bench.write_registers({"RMIN2": 0})
    await play_decided(bench, slots([events.event(stacked), events.event(mixed)], rng))

    # WEIGHT 128: THE PT TERM DRIVES X TO ITS TOP
    await bench.write_registers({"CENTRAL_B": 0x7FFF, "FORWARD_B": 0x7FFF, "CENTRAL_P0": 0,
                                 "FORWARD_P0": 0, "CENTRAL_A": 0, "FORWARD_A": 0, "CENTRAL_CUT": 0,
                                 "FORWARD_CUT": 0, "RMIN2": 7})
    heavy = [charged(500)] + [neutral(pt, eta=10 * n, phi=5 * n) for n, pt in enumerate((1, 2, 3, 100, 0xFFFF))] + \
            [neutral(pt, eta=800 + 10 * n, phi=5 * n) for n, pt in enumerate((1, 7, 8, 9, 0xFFFF))]
    await play_decided(bench, slots([events.event(heavy)], rng))

    # WEIGHT 0: KEPT WITH PT 0 WHEN THE CUT IS 0, DROPPED OTHERWISE
    await bench.write_registers({"CENTRAL_B": 0x8000, "FORWARD_B": 0x8000, "CENTRAL_CUT": 0,
                                 "FORWARD_CUT": 1})
    await play_decided(bench, slots([events.event(heavy)], rng))
    await bench.finish()

    seen = seen_events(bench)
    full, high, low = seen[0], seen[2], seen[3]
    assert full["trailer"]["count"] == 64
    assert all((c["weight"], c["pt"]) == (WEIGHT_ONE, 0xFFFF) for c in full["candidates"])
    assert [c["weight"] for c in high["candidates"] if c["pid"] >= PHOTON] == [WEIGHT_ONE] * 10
    assert [c["pt"] for c in high["candidates"] if c["pid"] >= PHOTON] == [1, 2, 3, 100, 0xFFFF, 1, 7, 8, 9, 0xFFFF]
    kept = [c for c in low["candidates"] if c["pid"] >= PHOTON]
    assert [(c["eta"], c["weight"], c["pt"]) for c in kept] == \
        [(10 * n, 0, 0xFFFF if pt == 0xFFFF else 0) for n, pt in enumerate((1, 2, 3, 100, 0xFFFF))]


@cocotb.test()
async def dropped_and_over_length(dut):
    rng = random.Random(2036)
    bench = await PuwBench.create(dut, budget=8000)
    events = Numbering()
    source = PuwEventSource(rng)

    # EVERY CANDIDATE DROPPED
    # Charged candidates 3 units off the bin centre with a window of 0, neutrals below the cut.
    off_centre = [charged(100 + n, eta=20 * n, phi=n, z0=bin_centre(20) + 3) for n in range(10)]
    low = [neutral(1, eta=20 * n, phi=n + 50) for n in range(10)] + [neutral(2, eta=900, phi=n) for n in range(5)]
    await bench.write_registers({"VERTEX_WINDOW": 0})
    await play_decided(bench, slots([events.event(off_centre + low)], rng))
    await bench.write_registers({"VERTEX_WINDOW": 20})

    # OVER-LENGTH EVENTS: 65 AND 70 CANDIDATES, THE LAST ONES NOT USED
    over = [events.event(source.candidates(65)), events.event(source.candidates(70)),
            events.event(source.candidates(67), count=3), events.event(source.candidates(64))]

    # A 65th candidate, associated and inside the annulus of a central neutral,
    # is not used, so it is no neighbour and the neutral has no activity.
    vertex_z = bin_centre(20)
    far = [charged(50, eta=800, phi=4 * n, z0=vertex_z) for n in range(63)]
    unused_neighbour = charged(400, eta=10, phi=0, z0=vertex_z)
    over.append(events.event([neutral(40)] + far + [unused_neighbour]))
    await play_decided(bench, slots(over, rng))
    await bench.finish()

    seen = seen_events(bench)
    dropped = seen[0]
    assert dropped["candidates"] == [] and dropped["trailer"]["count"] == 0
    assert (dropped["vertex"]["associated"], dropped["vertex"]["dropped"], dropped["vertex"]["neutrals"]) == (0, 10, 0)
    assert [event["vertex"]["over_length"] for event in seen[1:]] == [1, 1, 1, 0, 1]
    assert [event["vertex"]["length"] for event in seen[1:]] == [0, 0, 1, 0, 0]
    assert all(event["trailer"]["count"] <= 64 for event in seen)
    assert bench.final_counters == counts(over_length=4, length=1)
    # Without activity the neutral's weight is 0 and it falls below the cut.
    # Counted as a neighbour, the unused candidate would give it a weight of 128.
    lone = seen[-1]
    assert weight_without_activity(40, Registers(), "central") == 0
    assert (lone["vertex"]["associated"], lone["vertex"]["neutrals"]) == (63, 0)
    assert len(lone["candidates"]) == 63
