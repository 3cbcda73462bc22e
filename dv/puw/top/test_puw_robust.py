import random

import cocotb

from puw.model.arithmetic import Registers
from puw.model.events import random_registers
from puw.top.puw_campaign_stream import FAULT_CLASSES, CampaignStream, alone_words, seen_words
from puw.top.puw_stimulus import LATENCY
from puw.top.puw_tb import COUNTER_NAMES, REG, PuwBench

EVENTS = 2000
FAULT_EVERY = 10
SHOWN = 40


def check_plan(stream, start, events_by_header):
    """The model must see every event as the stimulus intends, or the campaign proves less."""
    problems = []
    for planned in stream.events:
        event = events_by_header.get(start + planned.header_at)
        fate = event.fate if event else "missing"
        wanted = "output" if planned.complete else "incomplete"
        if fate != wanted:
            problems.append(f"stimulus: {planned.fault or 'clean'} event at edge {start + planned.header_at} "
                            f"is {fate} in the model, planned {wanted}")
    return problems


def check_events_in_order(bench, streams, starts):
    """Every complete event leaves in order with its header at t_h + L and its trailer and vertex
    record at its input trailer + L, and no incomplete event leaves anything."""
    problems = []
    expected_headers, expected_closes = [], []
    for stream, start in zip(streams, starts):
        for planned in stream.events:
            if not planned.complete:
                continue
            t_h = start + planned.header_at
            closes = [start + offset for offset, (word, last) in planned.own.items()
                      if word >> 62 == 0b11 and last and not word >> 39 & 0x7FFFFF]
            expected_headers.append(t_h + LATENCY)
            expected_closes.append(max(closes) + LATENCY)
    headers_seen = [edge for edge, tdata, _, _ in bench.cand_words if tdata >> 62 == 0b10]
    closes_seen = [edge for edge, _, _, tlast in bench.cand_words if tlast]
    records_seen = [edge for edge, *_ in bench.vtx_words]
    for name, seen, expected in (("output headers", headers_seen, expected_headers),
                                 ("output trailers", closes_seen, expected_closes),
                                 ("vertex records", records_seen, expected_closes)):
        if seen != expected:
            missing = sorted(set(expected) - set(seen))
            extra = sorted(set(seen) - set(expected))
            problems.append(f"{name}: {len(expected)} expected, {len(seen)} seen, first missing "
                            f"{missing[:3]}, first unexpected {extra[:3]}")
    return problems


def check_clean_after_bad(bench, stream, start, registers):
    problems, checked = [], 0
    for previous, planned in zip(stream.events, stream.events[1:]):
        if planned.fault is not None or previous.fault is None:
            continue
        checked += 1
        cand, vtx = alone_words(planned.own, registers)
        span = max(word[0] for word in cand + vtx) - LATENCY + 1
        seen = seen_words(bench, start + planned.header_at, span)
        if seen != (cand, vtx):
            problems.append(f"clean event at edge {start + planned.header_at} after a {previous.fault} "
                            f"event differs from the same event alone: expected {cand + vtx}, "
                            f"seen {seen[0] + seen[1]}")
    return problems, checked


@cocotb.test()
async def corrupted_stream(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    register_sets = [Registers(), random_registers(rng)]
    streams = []
    number = 1
    for _ in register_sets:
        stream = CampaignStream(rng, first_number=number).build(EVENTS // len(register_sets), FAULT_EVERY)
        number = stream.source.number + 1
        streams.append(stream)
    bench = await PuwBench.create(dut, budget=sum(len(s.items) for s in streams) + 20000)

    # PHASES
    problems, starts, reads = [], [], []
    for phase, (registers, stream) in enumerate(zip(register_sets, streams)):
        bench.log.info("phase %d: %s, %d events, %d edges", phase, registers, len(stream.events),
                       len(stream.items))
        for name in registers.names():
            transfer = await bench.write(REG[name.upper()], getattr(registers, name))
            assert transfer.pslverr == 0, f"write of {name} refused"
        starts.append(await bench.play(stream.items))
        await bench.drain()
        counters = await bench.read_counters()
        injected = stream.injected()
        reads.append((injected, counters))
        for k, name in enumerate(COUNTER_NAMES):
            if counters[k] != injected[k]:
                problems.append(f"phase {phase}: {name} counter {counters[k]}, injected {injected[k]}")
        if phase < len(streams) - 1:
            await bench.write(REG["COUNTER_CLEAR"], 0x1F)

    # MODEL
    # Every counter read above is an APB read, so the model checks each of them as well.
    try:
        await bench.finish(drain=False)
    except AssertionError as error:
        problems.append(f"model comparison: {error}")
    result = bench.result
    events_by_header = {event.t_h: event for event in result.events}

    # INDEPENDENT CHECKS
    checked = 0
    for registers, stream, start in zip(register_sets, streams, starts):
        problems += check_plan(stream, start, events_by_header)
        found, count = check_clean_after_bad(bench, stream, start, registers)
        problems += found
        checked += count
    problems += check_events_in_order(bench, streams, starts)

    # REPORT
    faults = {name: sum(s.faults()[name] for s in streams) for name in FAULT_CLASSES}
    variants = {}
    for stream in streams:
        for key, value in stream.variants.items():
            variants[key] = variants.get(key, 0) + value
    fates = {}
    for event in result.events:
        fates[event.fate] = fates.get(event.fate, 0) + 1
    bench.log.info("events %d, corrupted %d, clean events after a corrupted one %d (each also run alone)",
                   sum(len(s.events) for s in streams), sum(faults.values()), checked)
    bench.log.info("faults injected: %s", ", ".join(f"{k} {v}" for k, v in faults.items()))
    bench.log.info("variants: %s", ", ".join(f"{k} {v}" for k, v in sorted(variants.items())))
    bench.log.info("model fates: %s", ", ".join(f"{k} {v}" for k, v in sorted(fates.items())))
    for phase, (injected, counters) in enumerate(reads):
        bench.log.info("phase %d counters (injected / design):", phase)
        for k, name in enumerate(COUNTER_NAMES):
            bench.log.info("  %d %-16s %6d %6d", k, name, injected[k], counters[k])

    for line in problems[:SHOWN]:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
