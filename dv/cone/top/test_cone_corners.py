import random

import cocotb

from cone.top.cone_stimulus import (CHARGED_HADRON, ELECTRON, JET, MUON, NEUTRAL_HADRON, PHOTON, TAU,
                                    TAU_END, candidate, event_words, header, nearest_offsets,
                                    offsets_at, slots)
from cone.top.cone_tb import REG, ConeBench, split_records

GRID = [(-700 + 200 * i, 64 + 128 * j) for j in range(8) for i in range(8)]


async def run(bench, rng, events, writes=()):
    for name, value in writes:
        transfer = await bench.write(REG[name], value)
        assert not transfer.pslverr, f"write of {name} refused"
    items = slots(events, rng)
    await bench.play(items)
    return await bench.finish()


def seen_events(bench):
    """Decoded records per event: the jets, the taus and the tau END word."""
    events = []
    for jets, taus in zip(split_records(bench.jet_words), split_records(bench.tau_words)):
        events.append({"jets": [JET.unpack(word[1]) for word in jets[1:-1]],
                       "taus": [TAU.unpack(word[1]) for word in taus[:-1]],
                       "end": TAU_END.unpack(taus[-1][1])})
    return events


class Numbering:
    def __init__(self):
        self.number = 0

    def event(self, candidates, **trailer_fields):
        self.number += 1
        return event_words(header(bx=self.number, number=self.number), candidates, **trailer_fields)


@cocotb.test()
async def empty_and_single(dut):
    rng = random.Random(1031)
    bench = await ConeBench.create(dut, budget=3000)
    events = Numbering()

    result = await run(bench, rng, [
        events.event([]),
        events.event([candidate(50, eta=0, phi=0)]),
        events.event([candidate(50, eta=-1, phi=1023, pid=ELECTRON)]),
        events.event([candidate(9, eta=1, phi=1), candidate(8, eta=-1, phi=1023, pid=PHOTON),
                      candidate(7, eta=0, phi=2)]),
    ])

    seen = seen_events(bench)
    assert [len(event["jets"]) for event in seen] == [0, 1, 1, 1]
    assert [len(event["taus"]) for event in seen] == [0, 1, 1, 1]
    assert seen[3]["jets"][0]["members"] == 3 and seen[3]["jets"][0]["pt"] == 24
    assert all(event["fate"] == "searched" for event in result.events)


@cocotb.test()
async def zero_thresholds_and_zero_pt(dut):
    rng = random.Random(1032)
    bench = await ConeBench.create(dut, budget=4000)
    events = Numbering()
    zero_pt = [candidate(0, eta=eta, phi=phi) for eta, phi in GRID[:6]]
    mixed = [candidate(0, eta=0, phi=0), candidate(7, eta=400, phi=0), candidate(8, eta=-400, phi=0),
             candidate(0, eta=5, phi=5, pid=PHOTON)]

    # DEFAULT THRESHOLDS: PT 0 IS A MEMBER, NEVER A SEED
    for words in (events.event(zero_pt), events.event(mixed)):
        await bench.play(slots([words], rng))

    # THRESHOLDS OF 0: ANY CANDIDATE SEEDS
    await bench.write(REG["JET_SEED_PT"], 0)
    await bench.write(REG["TAU_SEED_PT"], 0)
    for words in (events.event(zero_pt), events.event(mixed)):
        await bench.play(slots([words], rng))
    await bench.finish()

    seen = seen_events(bench)
    assert [len(event["jets"]) for event in seen] == [0, 1, 6, 3]
    assert [len(event["taus"]) for event in seen] == [0, 1, 6, 3]


@cocotb.test()
async def one_cone_and_isolated(dut):
    rng = random.Random(1033)
    bench = await ConeBench.create(dut, budget=3000)
    events = Numbering()
    packed = [candidate(rng.randint(1, 200), eta=rng.randint(-20, 20), phi=rng.randint(-10, 10),
                        pid=rng.randrange(5)) for _ in range(64)]
    isolated = [candidate(rng.randint(10, 500), eta=eta, phi=phi, pid=rng.choice((0, 1)))
                for eta, phi in GRID]

    await run(bench, rng, [events.event(packed), events.event(isolated)])

    seen = seen_events(bench)
    assert len(seen[0]["jets"]) == 1 and seen[0]["jets"][0]["members"] == 64
    assert len(seen[1]["jets"]) == 16 and all(jet["members"] == 1 for jet in seen[1]["jets"])
    assert len(seen[1]["taus"]) == 8
    top = sorted((word & 0xFFFF for word in isolated), reverse=True)
    assert [jet["pt"] for jet in seen[1]["jets"]] == top[:16]


@cocotb.test()
async def equal_pt(dut):
    rng = random.Random(1034)
    bench = await ConeBench.create(dut, budget=3000)
    events = Numbering()
    spread = [candidate(40, eta=eta, phi=phi) for eta, phi in GRID[:12]]
    together = [candidate(40, eta=3 * n, phi=2 * n, pid=PHOTON if n % 2 else ELECTRON) for n in range(8)]

    await run(bench, rng, [events.event(spread), events.event(together)])

    seen = seen_events(bench)
    assert [(jet["eta"], jet["phi"]) for jet in seen[0]["jets"]] == GRID[:12]
    assert (seen[1]["jets"][0]["eta"], seen[1]["jets"][0]["phi"]) == (0, 0)
    assert (seen[1]["taus"][0]["eta"], seen[1]["taus"][0]["phi"]) == (0, 0)


def ring(seed_eta, seed_phi, offsets, pt=20, pid=PHOTON):
    """Candidates at the given (deta, dphi) from a seed, in all four sign combinations."""
    words = []
    for deta, dphi in offsets:
        for sign_eta, sign_phi in ((1, 1), (-1, -1), (1, -1), (-1, 1)):
            words.append(candidate(pt, eta=seed_eta + sign_eta * deta,
                                   phi=(seed_phi + sign_phi * dphi) % 1024, pid=pid))
    return words


@cocotb.test()
async def radius_boundaries(dut):
    rng = random.Random(1035)
    bench = await ConeBench.create(dut, budget=6000)
    events = Numbering()
    seed = candidate(1000, eta=0, phi=300, pid=CHARGED_HADRON)

    # DEFAULT RADII
    # No offset gives a dR2 of exactly 10486, so the jet cone is checked at its nearest values.
    below, above = nearest_offsets(10486)
    words = [events.event([seed] + ring(0, 300, [below[1:]]) + ring(0, 300, [above[1:]]))]
    signal = offsets_at(656)
    inner, _ = nearest_offsets(656)
    words.append(events.event([seed] + ring(0, 300, signal) + ring(0, 300, [inner[1:]])))
    for item in words:
        await bench.play(slots([item], rng))

    # RADII WITH EXACT BOUNDARY OFFSETS
    for name, value in (("JET_RADIUS2", 10000), ("TAU_SIGNAL_RADIUS2", 2500),
                        ("TAU_ISOLATION_RADIUS2", 10000)):
        await bench.write(REG[name], value)
    words = [events.event([seed] + ring(0, 300, offsets_at(10000, limit=4)) + ring(0, 300, [(99, 0)])),
             events.event([seed] + ring(0, 300, offsets_at(2500, limit=4)) + ring(0, 300, [(49, 0)])
                          + ring(0, 300, [(0, 64)], pid=NEUTRAL_HADRON))]
    for item in words:
        await bench.play(slots([item], rng))
    await bench.finish()

    seen = seen_events(bench)
    assert seen[0]["jets"][0]["members"] == 1 + 4
    assert seen[1]["taus"][0]["charged"] + seen[1]["taus"][0]["neutral"] == 1 + 4
    assert seen[2]["jets"][0]["members"] == 1 + 4
    assert seen[3]["taus"][0]["neutral"] == 4 and seen[3]["taus"][0]["isolation"] == 20 * 4 * 4


@cocotb.test()
async def phi_wrap(dut):
    rng = random.Random(1036)
    bench = await ConeBench.create(dut, budget=3000)
    events = Numbering()

    result = await run(bench, rng, [
        events.event([candidate(500, eta=0, phi=1023), candidate(10, eta=0, phi=0),
                      candidate(10, eta=5, phi=3), candidate(10, eta=-5, phi=1020)]),
        events.event([candidate(500, eta=100, phi=0), candidate(10, eta=100, phi=1023),
                      candidate(10, eta=100, phi=1000), candidate(10, eta=100, phi=24)]),
    ])

    seen = seen_events(bench)
    assert seen[0]["jets"][0]["members"] == 4 and seen[1]["jets"][0]["members"] == 4
    assert seen[0]["taus"][0]["charged"] == 4 and seen[1]["taus"][0]["charged"] == 2
    assert all(event["fate"] == "searched" for event in result.events)


@cocotb.test()
async def wide_radius(dut):
    rng = random.Random(1037)
    bench = await ConeBench.create(dut, budget=3000)
    events = Numbering()
    seed = candidate(2000, eta=0, phi=200)
    inside = [candidate(5, eta=255, phi=200), candidate(5, eta=-255, phi=200),
              candidate(5, eta=0, phi=200 + 163), candidate(5, eta=0, phi=200 - 163)]
    outside = [candidate(5, eta=384, phi=200), candidate(5, eta=-384, phi=200),
               candidate(5, eta=256, phi=200), candidate(5, eta=0, phi=200 + 164),
               candidate(5, eta=0, phi=200 + 512), candidate(5, eta=255, phi=200 + 163)]
    writes = [(name, 0xFFFF) for name in ("JET_RADIUS2", "TAU_SIGNAL_RADIUS2", "TAU_ISOLATION_RADIUS2")]
    writes += [("JET_SEED_PT", 100), ("TAU_SEED_PT", 100)]

    await run(bench, rng, [events.event([seed] + inside + outside)], writes)

    seen = seen_events(bench)
    assert seen[0]["jets"][0]["members"] == 5 and seen[0]["jets"][0]["pt"] == 2020
    assert seen[0]["taus"][0]["pt"] == 2020 and seen[0]["taus"][0]["isolation"] == 0


@cocotb.test()
async def zero_radius(dut):
    rng = random.Random(1038)
    bench = await ConeBench.create(dut, budget=3000)
    events = Numbering()
    stack = [candidate(100 - n, eta=50, phi=50, pid=ELECTRON) for n in range(6)]
    writes = [(name, 0) for name in ("JET_RADIUS2", "TAU_SIGNAL_RADIUS2", "TAU_ISOLATION_RADIUS2")]

    await run(bench, rng, [events.event(stack)], writes)

    seen = seen_events(bench)
    assert [jet["members"] for jet in seen[0]["jets"]] == [1] * 6
    assert [(tau["pt"], tau["isolation"]) for tau in seen[0]["taus"]] == [(100 - n, 0) for n in range(6)]


@cocotb.test()
async def saturation(dut):
    rng = random.Random(1039)
    bench = await ConeBench.create(dut, budget=4000)
    events = Numbering()
    writes = [("TAU_SIGNAL_RADIUS2", 100)]

    await run(bench, rng, [
        events.event([candidate(0xFFFF, eta=0, phi=0), candidate(3, eta=2, phi=2)]),
        events.event([candidate(0x8000, eta=0, phi=0), candidate(0x7FFF, eta=1, phi=1)]),
        events.event([candidate(0x8000, eta=0, phi=0), candidate(0x7FFE, eta=1, phi=1)]),
        events.event([candidate(0x8000, eta=0, phi=0)] + [candidate(0x7FFF, eta=n, phi=0) for n in (2, 3, 4)]),
        events.event([candidate(100, eta=0, phi=0), candidate(0x8000, eta=60, phi=0, pid=PHOTON),
                      candidate(0x7FFF, eta=-60, phi=0, pid=PHOTON)]),
        events.event([candidate(100, eta=0, phi=0), candidate(0x7FFF, eta=60, phi=0, pid=PHOTON),
                      candidate(0x7FFF, eta=-60, phi=0, pid=PHOTON)]),
    ], writes)

    seen = seen_events(bench)
    assert [(e["jets"][0]["pt"], e["jets"][0]["saturated"]) for e in seen[:4]] == \
        [(0xFFFF, 1), (0xFFFF, 1), (0xFFFE, 0), (0xFFFF, 1)]
    assert (seen[4]["taus"][0]["isolation"], seen[4]["taus"][0]["saturated"]) == (0xFFFF, 1)
    assert (seen[5]["taus"][0]["isolation"], seen[5]["taus"][0]["saturated"]) == (0xFFFE, 0)


@cocotb.test()
async def no_charged_seed(dut):
    rng = random.Random(1040)
    bench = await ConeBench.create(dut, budget=3000)
    events = Numbering()
    neutral = [candidate(300, eta=eta, phi=phi, pid=rng.choice((MUON, PHOTON, NEUTRAL_HADRON)))
               for eta, phi in GRID[:10]]
    muon_member = [candidate(300, eta=0, phi=0, pid=MUON), candidate(50, eta=4, phi=3, pid=ELECTRON),
                   candidate(40, eta=-4, phi=2, pid=PHOTON)]

    await run(bench, rng, [events.event(neutral), events.event(muon_member)])

    seen = seen_events(bench)
    assert len(seen[0]["taus"]) == 0 and len(seen[0]["jets"]) == 10
    tau = seen[1]["taus"][0]
    assert (tau["eta"], tau["phi"], tau["charged"], tau["neutral"], tau["pt"]) == (4, 3, 2, 1, 390)


@cocotb.test()
async def tau_isolation(dut):
    rng = random.Random(1041)
    bench = await ConeBench.create(dut, budget=5000)
    events = Numbering()

    # ISOLATION INSIDE THE SIGNAL CONE IS EMPTY
    await bench.write(REG["TAU_ISOLATION_RADIUS2"], 400)
    await bench.play(slots([events.event([candidate(200, eta=0, phi=0), candidate(20, eta=10, phi=0),
                                          candidate(30, eta=30, phi=0)])], rng))

    # EARLIER TAU MEMBERS COUNT AS ISOLATION OF A LATER TAU
    await bench.write(REG["TAU_ISOLATION_RADIUS2"], 10486)
    await bench.play(slots([events.event([candidate(200, eta=0, phi=0), candidate(20, eta=10, phi=0),
                                          candidate(150, eta=70, phi=0), candidate(15, eta=75, phi=2)])], rng))

    # CHARGED AND NEUTRAL COUNTS SATURATE AT 15
    await bench.write(REG["TAU_SIGNAL_RADIUS2"], 0xFFFF)
    crowd = [candidate(500, eta=0, phi=0)]
    crowd += [candidate(10, eta=n, phi=n, pid=(CHARGED_HADRON, ELECTRON, MUON)[n % 3]) for n in range(20)]
    crowd += [candidate(5, eta=-n, phi=-n, pid=(PHOTON, NEUTRAL_HADRON)[n % 2]) for n in range(1, 18)]
    exact = [candidate(500, eta=0, phi=0)] + [candidate(10, eta=n, phi=0, pid=MUON) for n in range(14)]
    exact += [candidate(5, eta=-n, phi=0, pid=PHOTON) for n in range(1, 16)]
    await bench.play(slots([events.event(crowd), events.event(exact)], rng))
    await bench.finish()

    seen = seen_events(bench)
    assert seen[0]["taus"][0]["isolation"] == 0
    assert [tau["isolation"] for tau in seen[1]["taus"]] == [150 + 15, 200 + 20]
    assert (seen[2]["taus"][0]["charged"], seen[2]["taus"][0]["neutral"]) == (15, 15)
    assert (seen[3]["taus"][0]["charged"], seen[3]["taus"][0]["neutral"]) == (15, 15)


@cocotb.test()
async def limits(dut):
    rng = random.Random(1042)
    bench = await ConeBench.create(dut, budget=5000)
    events = Numbering()
    isolated = [candidate(400 - n, eta=eta, phi=phi, pid=ELECTRON) for n, (eta, phi) in enumerate(GRID[:20])]

    for jet_limit, tau_limit in ((1, 1), (16, 8), (15, 7), (16, 1), (1, 8)):
        await bench.write(REG["JET_LIMIT"], jet_limit)
        await bench.write(REG["TAU_LIMIT"], tau_limit)
        await bench.play(slots([events.event(isolated)], rng))
    await bench.finish()

    seen = seen_events(bench)
    assert [(len(e["jets"]), len(e["taus"])) for e in seen] == [(1, 1), (16, 8), (15, 7), (16, 1), (1, 8)]
    assert [(e["end"]["jets"], e["end"]["taus"]) for e in seen] == [(1, 1), (16, 8), (15, 7), (16, 1), (1, 8)]
