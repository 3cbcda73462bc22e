import random
from collections import Counter

import cocotb

from tag.model.reference import Inputs, simulate
from tag.top.tag_stimulus import (FAULTS, LATENCY, SLOT, EventSource, Forest, corrupt,
                                  run_mode_writes, slot_items)
from tag.top.tag_tb import TagBench, counts

EVENTS = 2000
BAD_SHARE = 0.1


def alone(forest, items):
    """Output words of one event run alone through the model after a fresh load, with edges
    counted from its header."""
    inputs = Inputs()
    edge = 2
    for address, value in run_mode_writes(forest):
        inputs.write(edge, address, value)
        edge += 3
    start = edge + 10
    inputs.play(start, items)
    first = start + next(k for k, item in enumerate(items) if item is not None)
    result = simulate(inputs, start + len(items) + LATENCY + 5)
    return [(word[0] - first, *word[1:]) for word in result.words]


@cocotb.test()
async def campaign(dut):
    rng = random.Random(3071)
    source = EventSource(rng)
    forest = Forest.random(rng)

    # PLAN
    items = []
    expected = Counter()
    after_bad = []                # (offset of the event's items, its items) of clean events after a bad one
    faults = Counter()
    bad_before = False
    for _ in range(EVENTS):
        if rng.random() < BAD_SHARE:
            fault = rng.choice(FAULTS)
            words, raised = corrupt(source, fault)
            faults[fault] += 1
            expected.update(raised)
            if fault == "missing_trailer":
                items += words + [None] * (SLOT + rng.randint(0, 8))
            elif fault == "truncated":
                items += words
            else:
                items += slot_items(words, rng)
            bad_before = True
            continue
        event = slot_items(source.complete(), rng)
        if bad_before:
            after_bad.append((len(items), event))
        items += event
        bad_before = False

    bench = await TagBench.create(dut, budget=len(items) + 12000)
    await bench.load(forest)
    start = await bench.play(items)
    result = await bench.finish()

    # EVERY COMPLETE EVENT IN ORDER AT L, EVERY FAULT COUNTED
    clean = EVENTS - sum(faults.values())
    complete = result.complete_events()
    packets = bench.packets()
    assert len(packets) == len(complete), f"{len(packets)} packets, {len(complete)} complete events"
    assert len(complete) >= clean, f"{len(complete)} complete events, {clean} clean ones were sent"
    assert bench.final_counters == counts(**expected), \
        f"counters {bench.final_counters}, injected {counts(**expected)}"
    found = bench.latencies()
    assert not found["unmatched"] and set(found["header"] + found["result"] + found["trailer"]) == {LATENCY}

    # CLEAN EVENTS AFTER A BAD ONE, AS IF ALONE
    by_header = {packet[0][0]: packet for packet in packets}
    for offset, event_items in after_bad:
        first = start + offset + next(k for k, item in enumerate(event_items) if item is not None)
        packet = by_header.get(first + LATENCY)
        assert packet is not None, f"no packet for the clean event of edge {first}"
        seen = [(word[0] - first - LATENCY, *word[1:]) for word in packet]
        want = [(word[0] - LATENCY, *word[1:]) for word in alone(forest, event_items)]
        assert seen == want, f"the clean event of edge {first} differs from the same event alone"
    bench.log.info("%d events, faults %s, %d clean events after a bad one checked alone, counters %s",
                   EVENTS, dict(faults), len(after_bad), bench.final_counters)
