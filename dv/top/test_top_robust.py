import random

import cocotb

from faults import (COUNTER_NAMES, FAULT_CLASSES, StreamBuilder, check_closures, isolated_outputs,
                    narrowed_edges)
from rjec_model import Config, L, S, Tables
from tb import Bench, REGS

EVENTS = 2000
EVENTS_BARE = 200           # the build with both units left out gets a short run
FAULT_EVERY = 10


def phase_configs(rng):
    """Reset values first, then a low RHO_LIMIT and the longest timeout with random sum cuts."""
    return [Config(),
            Config(ht_pt_min=rng.randrange(300), ht_eta_max=rng.randrange(500, 1024),
                   mht_pt_min=rng.randrange(300), mht_eta_max=rng.randrange(500, 1024),
                   rho_limit=rng.randrange(400, 900), event_timeout=255)]


def clean_after_bad(builder, start, record, tables, config, pileup, residual):
    """Runs every clean event that follows a corrupted one through a fresh model and compares."""
    jets_by_edge = {beat[0]: beat[1] for beat in record.jets}
    summaries_by_edge = dict(record.summaries)
    problems, checked = [], 0
    for previous, planned in zip(builder.events, builder.events[1:]):
        if planned.fault is not None or previous.fault is None:
            continue
        checked += 1
        jets, summaries = isolated_outputs(builder.own_items(planned), tables, config, pileup, residual)
        first, close = start + planned.header_at, start + planned.close_at
        seen = [jets_by_edge[edge] for edge in range(first + 1 + L, close + L + 1) if edge in jets_by_edge]
        summary = summaries_by_edge.get(close + S)
        if seen != jets or [summary] != summaries:
            wrong = [n for n, (a, b) in enumerate(zip(seen, jets)) if a != b]
            problems.append(f"clean event {planned.header >> 20 & 0xFFFFFF:#x} after a {previous.fault} "
                            f"event differs from the same event alone: {len(seen)} beats for {len(jets)}, "
                            f"beats {wrong[:5]} differ, summary {'differs' if [summary] != summaries else 'equal'}")
    return problems, checked


@cocotb.test()
async def corrupted_stream(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    pileup, residual = int(dut.PileupPresent.value), int(dut.ResidualPresent.value)
    total = EVENTS if pileup or residual else EVENTS_BARE

    # STIMULUS
    tables = narrowed_edges(Tables.random(rng), rng)
    configs = phase_configs(rng)
    builders = []
    number = 1
    for config in configs:
        builder = StreamBuilder(rng, tables, config, first_number=number)
        builder.build(total // len(configs), FAULT_EVERY)
        number = builder.number
        builders.append(builder)

    bench = await Bench.create(dut, budget=sum(len(b.items) for b in builders) + 60000)
    await bench.load_tables(tables)

    # PHASES
    problems, closures, starts, reads = [], [], [], []
    for phase, (config, builder) in enumerate(zip(configs, builders)):
        bench.log.info("phase %d: %s, %d events, %d cycles", phase, config, len(builder.events),
                       len(builder.items))
        await bench.configure(config)
        await bench.set_mode(True)
        start = await bench.play(builder.items)
        starts.append(start)
        await bench.cycles(S + 10)

        closures += builder.closures(start)
        expected = builder.counts(start)
        counters = await bench.read_counters()
        reads.append((expected, counters, bench.record.transfers[-len(counters):]))
        for k, name in enumerate(COUNTER_NAMES):
            if counters[k] != expected[k]:
                problems.append(f"phase {phase}: {name} counter {counters[k]}, injected {expected[k]}")

        await bench.write(REGS.COUNTER_CLEAR, 0xFF)
        await bench.set_mode(False)
        await bench.wait_config_active()

    # INDEPENDENT CHECKS
    problems += check_closures(bench.record, closures, L, S)
    checked = 0
    for config, builder, start in zip(configs, builders, starts):
        found, count = clean_after_bad(builder, start, bench.record, tables, config, bool(pileup),
                                       bool(residual))
        problems += found
        checked += count

    # MODEL
    try:
        bench.check()
    except AssertionError as error:
        problems.append(f"model comparison: {error}")

    # REPORT
    injected = {name: 0 for name in FAULT_CLASSES}
    variants = {}
    for builder in builders:
        for planned in builder.events:
            if planned.fault:
                injected[planned.fault] += 1
        for key, value in builder.variants.items():
            variants[key] = variants.get(key, 0) + value
    bench.log.info("events %d, corrupted %d, clean events after a corrupted one %d (each also run alone)",
                   len(closures), sum(injected.values()), checked)
    bench.log.info("fault classes injected: %s", ", ".join(f"{k} {v}" for k, v in injected.items()))
    bench.log.info("fault variants: %s", ", ".join(f"{k} {v}" for k, v in sorted(variants.items())))
    scoreboard = bench.scoreboard
    for phase, (expected, counters, transfers) in enumerate(reads):
        model = [scoreboard.counter_value(k, t.access) for k, t in enumerate(transfers)] \
            if scoreboard is not None and hasattr(scoreboard, "_updates") else ["?"] * len(counters)
        bench.log.info("phase %d counters (injected / model / design):", phase)
        for k, name in enumerate(COUNTER_NAMES):
            bench.log.info("  %d %-16s %6d %6s %6d", k, name, expected[k], model[k], counters[k])

    for line in problems[:40]:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
