import random

import cocotb

from puw.model import floatmodel
from puw.model.arithmetic import Registers
from puw.model.events import random_registers, random_stream
from puw.top.puw_stimulus import items_of
from puw.top.puw_tb import REG, PuwBench

PHASES = 4
EVENTS_PER_PHASE = 150
WORST_SHOWN = 10


@cocotb.test()
async def random_events_against_float(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    phases = [Registers()] + [random_registers(rng) for _ in range(PHASES - 1)]
    bench = await PuwBench.create(dut, budget=PHASES * (EVENTS_PER_PHASE * 100 + 600) + 4000)

    # PHASES
    # Events from the model's generator: jets from a primary vertex and soft pile-up vertices
    # spread along z, some with saturated pt, placed as the generator places them.
    for phase, registers in enumerate(phases):
        bench.log.info("phase %d: %s", phase, registers)
        for name in registers.names():
            transfer = await bench.write(REG[name.upper()], getattr(registers, name))
            assert transfer.pslverr == 0, f"write of {name} refused"
        inputs, _, _ = random_stream(rng, EVENTS_PER_PHASE, saturated_share=0.02 if phase % 2 else 0.0)
        await bench.play(items_of(inputs))
        await bench.drain()

    # BIT-EXACT AGAINST THE MODEL
    problems = []
    try:
        await bench.finish(drain=False)
    except AssertionError as error:
        problems.append(f"model comparison: {error}")

    # MODEL AGAINST FLOAT
    events = bench.result.complete_events()
    comparison = floatmodel.compare(events)
    for line in comparison.report(WORST_SHOWN).splitlines():
        bench.log.info("%s", line)
    within = len(comparison.same_annulus) - len(comparison.outside_weight_bound)
    in_band = len(comparison.differing_annulus) - len(comparison.outside_distance_band)
    bench.log.info("%d events, %d neutrals: %d with the same annulus and %d of them within "
                   "1 + 8 |A/256|, %d with a differing neighbour and %d of them in the distance "
                   "band; fraction %.5f against the target %.3f", len(events),
                   len(comparison.neutrals), len(comparison.same_annulus), within,
                   len(comparison.differing_annulus), in_band, comparison.fraction or 0.0,
                   floatmodel.TARGET_FRACTION)
    largest = max(comparison.same_annulus, key=lambda n: abs(n["difference"]), default=None)
    if largest is not None:
        bench.log.info("largest weight difference with the same annulus %+.3f (bound %.3f) at event "
                       "%d neutral %d, alpha %d/64 against %.3f", largest["difference"],
                       largest["bound"], largest["event"], largest["neutral"], largest["alpha"],
                       largest["alpha_float"])
    gaps = [d["gap"] for n in comparison.differing_annulus for d in n["neighbours"]]
    if gaps:
        bench.log.info("differing neighbours: %d, largest distance from a radius %.3f of 1/256",
                       len(gaps), max(gaps))

    if not comparison.meets_target:
        problems.append(f"accuracy target missed: fraction {comparison.fraction} below "
                        f"{floatmodel.TARGET_FRACTION}")
    if comparison.vertex_mismatches or comparison.association_mismatches:
        problems.append(f"{len(comparison.vertex_mismatches)} vertex and "
                        f"{len(comparison.association_mismatches)} association differences from "
                        "the float model")
    for line in problems:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
