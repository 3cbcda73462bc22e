import math
import random

import cocotb

from cone.model import floatmodel
from cone.model.reference import Candidate
from cone.top.cone_campaign_stream import load_registers, random_registers
from cone.top.cone_stimulus import EventSource, candidate, event_words, place
from cone.top.cone_tb import ConeBench

PHASES = 8
EVENTS_PER_PHASE = 40
WORST_SHOWN = 10


def near_edge_candidates(rng, registers, count):
    """Candidates around a few seeds, many of them within two units of a cone edge."""
    radii = [registers.jet_radius2, registers.tau_signal_radius2, registers.tau_isolation_radius2]
    centres = [(rng.randint(-700, 700), rng.randrange(1024)) for _ in range(rng.randint(1, 4))]
    words = [candidate(rng.randint(300, 3000), eta=eta, phi=phi, pid=rng.choice((0, 1)))
             for eta, phi in centres]
    while len(words) < count:
        eta, phi = rng.choice(centres)
        edge = math.sqrt(rng.choice(radii))
        draw = rng.random()
        if draw < 0.6:
            distance = max(0.0, edge + rng.uniform(-2.0, 2.0))
        elif draw < 0.9:
            distance = rng.uniform(0, edge)
        else:
            distance = rng.uniform(0, 400)
        angle = rng.uniform(0, 2 * math.pi)
        deta = round(distance * math.cos(angle))
        dphi = round(distance * math.sin(angle) / (math.pi / 2))
        pt = rng.choice((0, 1, rng.randrange(4, 64), rng.randrange(64, 2000), rng.randrange(0x10000)))
        words.append(candidate(pt, eta=max(-1024, min(1023, eta + deta)), phi=(phi + dphi) % 1024,
                               pid=rng.randrange(5)))
    rng.shuffle(words)
    return words


def float_comparison(events, log):
    """Membership of every searched event against float distances; returns the out-of-bound cases."""
    differences, pt_differences = [], []
    decisions = searched = 0
    for event in events:
        if event["fate"] != "searched":
            continue
        searched += 1
        cells = [Candidate(c["pt"], c["eta"], c["phi"], c["pid"], c["edge"]) for c in event["cells"]]
        comparison = floatmodel.compare(cells, event["registers"], event["jets"], event["taus"])
        decisions += comparison.decisions
        for difference in comparison.differences:
            differences.append((event["t_h"], difference))
        pt_differences += [(abs(d), event["t_h"], n) for n, d in enumerate(comparison.jet_pt_differences)]

    outside = [(t_h, d) for t_h, d in differences if not d["within"]]
    log.info("float comparison: %d searched events, %d membership decisions, %d differ, %d outside "
             "the bound", searched, decisions, len(differences), len(outside))
    for t_h, d in sorted(differences, key=lambda item: item[1]["margin"])[:WORST_SHOWN]:
        log.info("  header %d %s iteration %d cell %d: deta %d |dphi| %d, distance %.3f against "
                 "sqrt(R) %.3f (R %d), gap %.3f bound %.3f, fixed %s float %s", t_h, d["search"],
                 d["iteration"], d["cell"], d["deta"], d["dphi"], d["distance"], math.sqrt(d["radius2"]),
                 d["radius2"], d["gap"], d["bound"], "in" if d["fixed_inside"] else "out",
                 "in" if d["float_inside"] else "out")
    if pt_differences:
        largest, t_h, jet = max(pt_differences)
        log.info("largest jet pt difference %d units (%.2f GeV), jet %d of the event with header "
                 "at edge %d", largest, largest * 0.25, jet, t_h)
    return outside


@cocotb.test()
async def random_events_against_float(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    source = EventSource(rng)
    phases = [random_registers(rng) for _ in range(PHASES)]
    bench = await ConeBench.create(dut, budget=PHASES * (EVENTS_PER_PHASE * 72 + 600) + 4000)

    # PHASES
    for phase, registers in enumerate(phases):
        bench.log.info("phase %d: %s", phase, registers)
        await load_registers(bench, registers)
        items = []
        for _ in range(EVENTS_PER_PHASE):
            count = rng.choice((1, 8, 24, 48, 64, rng.randint(0, 64)))
            candidates = near_edge_candidates(rng, registers, count) if rng.random() < 0.8 \
                else [source.candidate() for _ in range(count)]
            items += place(event_words(source.head(), candidates), rng)
        await bench.play(items)
        await bench.drain()

    # BIT-EXACT AGAINST THE MODEL
    problems = []
    try:
        await bench.finish(drain=False)
    except AssertionError as error:
        problems.append(f"model comparison: {error}")

    # MODEL AGAINST FLOAT
    outside = float_comparison(bench.result.events, bench.log)
    for t_h, d in outside[:WORST_SHOWN]:
        problems.append(f"header {t_h} {d['search']} iteration {d['iteration']} cell {d['cell']}: "
                        f"fixed {d['fixed_inside']} float {d['float_inside']} at distance "
                        f"{d['distance']:.3f}, {d['gap']:.3f} from the edge, bound {d['bound']:.3f}")
    for line in problems:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
