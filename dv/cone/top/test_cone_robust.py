import random

import cocotb

from cone.model.reference import Registers
from cone.top.cone_campaign_stream import (FAULT_CLASSES, LATENCY, CampaignStream, alone_records,
                                           load_registers, random_registers, seen_records)
from cone.top.cone_tb import COUNTER_NAMES, REG, ConeBench

EVENTS = 2000
FAULT_EVERY = 10
SHOWN = 40


def expected_fates(planned):
    """Fates by header offset that the stimulus sets up, the model being free to drop the last."""
    if planned.fault == "missing_trailer":
        return {planned.header_at: ("incomplete",)}
    if planned.fault == "overrun":
        first, held, *late = [planned.header_at] + planned.extra_headers
        fates = {first: ("searched",), held: ("searched",)}
        fates.update({offset: ("overrun", "dropped") for offset in late})
        return fates
    return {planned.header_at: ("searched",)}


def check_plan(stream, start, events_by_header):
    """The model must see every event as the stimulus intends, or the campaign proves less."""
    problems = []
    for planned in stream.events:
        for offset, fates in expected_fates(planned).items():
            event = events_by_header.get(start + offset)
            fate = event["fate"] if event else "missing"
            if fate not in fates:
                problems.append(f"stimulus: {planned.fault or 'clean'} event at edge {start + offset} "
                                f"is {fate} in the model, planned {' or '.join(fates)}")
    return problems


def check_records_in_order(bench, streams, starts, events_by_header):
    """Every event that makes records has its header and its END word at the fixed latency."""
    problems = []
    headers_seen = [(edge, tdata, tuser) for edge, tdata, tuser, tlast in bench.jet_words
                    if tdata >> 62 == 0b10]
    tau_by_edge = {word[0]: word for word in bench.tau_words}
    expected = []
    for stream, start in zip(streams, starts):
        for planned in stream.events:
            for offset in [planned.header_at] + planned.extra_headers:
                event = events_by_header.get(start + offset)
                if event is None or event["fate"] in ("incomplete", "dropped"):
                    continue
                t_h = start + offset
                expected.append((t_h + LATENCY, event["header"], event["bx"]))
                ends = [tau_by_edge.get(t_h + LATENCY + n) for n in range(9)]
                end = next((word for word in ends if word is not None and word[3]), None)
                if end is None or end[1] >> 62 != 0b11 or (end[1] >> 46 & 0xFFF) != event["bx"] or \
                        (end[1] >> 22 & 0xFFFFFF) != event["event_number"]:
                    problems.append(f"event with header at edge {t_h}: no END word of its own within "
                                    f"{LATENCY} + 8 edges, seen {end}")
    if headers_seen != expected:
        missing = sorted(set(expected) - set(headers_seen))
        extra = sorted(set(headers_seen) - set(expected))
        problems.append(f"jet record headers: {len(expected)} expected, {len(headers_seen)} seen, "
                        f"first missing {missing[:3]}, first unexpected {extra[:3]}")
    return problems


def check_clean_after_bad(bench, stream, start, registers):
    problems, checked = [], 0
    for previous, planned in zip(stream.events, stream.events[1:]):
        if planned.fault is not None or previous.fault is None:
            continue
        checked += 1
        jets, taus = alone_records(planned.own, registers)
        seen = seen_records(bench, start + planned.header_at, len(jets), len(taus))
        if seen != (jets, taus):
            problems.append(f"clean event at edge {start + planned.header_at} after a {previous.fault} "
                            f"event differs from the same event alone: expected {jets + taus}, "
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
    bench = await ConeBench.create(dut, budget=sum(len(s.items) for s in streams) + 20000)

    # PHASES
    problems, starts, reads = [], [], []
    for phase, (registers, stream) in enumerate(zip(register_sets, streams)):
        bench.log.info("phase %d: %s, %d events, %d edges", phase, registers, len(stream.events),
                       len(stream.items))
        await load_registers(bench, registers)
        starts.append(await bench.play(stream.items))
        await bench.drain()
        counters = await bench.read_counters()
        injected = stream.injected()
        reads.append((injected, counters))
        for k, name in enumerate(COUNTER_NAMES):
            if counters[k] != injected[k]:
                problems.append(f"phase {phase}: {name} counter {counters[k]}, injected {injected[k]}")
        if phase < len(streams) - 1:
            await bench.write(REG["COUNTER_CLEAR"], 0x3F)

    # MODEL
    # Every counter read above is an APB read, so the model checks each of them as well.
    try:
        await bench.finish(drain=False)
    except AssertionError as error:
        problems.append(f"model comparison: {error}")
    result = bench.result
    events_by_header = {event["t_h"]: event for event in result.events}

    # INDEPENDENT CHECKS
    checked = 0
    for registers, stream, start in zip(register_sets, streams, starts):
        problems += check_plan(stream, start, events_by_header)
        found, count = check_clean_after_bad(bench, stream, start, registers)
        problems += found
        checked += count
    problems += check_records_in_order(bench, streams, starts, events_by_header)

    # REPORT
    faults = {name: sum(s.faults()[name] for s in streams) for name in FAULT_CLASSES}
    variants = {}
    for stream in streams:
        for key, value in stream.variants.items():
            variants[key] = variants.get(key, 0) + value
    fates = {}
    for event in result.events:
        fates[event["fate"]] = fates.get(event["fate"], 0) + 1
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
