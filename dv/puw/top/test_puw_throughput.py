import random

import cocotb

from puw.top.puw_stimulus import LATENCY, SLOT, PuwEventSource, idle, place
from puw.top.puw_tb import PuwBench

SLOTS = 300
FULL = 64
SHORT_BLOCKS = 6


def spread(values):
    return f"{min(values)} to {max(values)}" if values else "none"


@cocotb.test()
async def full_slots(dut):
    rng = random.Random(2011)
    source = PuwEventSource(rng)
    bench = await PuwBench.create(dut, budget=(SLOTS + 4 * SHORT_BLOCKS) * SLOT + 2000)

    # SLOT PLAN
    # Full events with the idle cycles at random, the header on the first edge of its slot, or
    # the trailer on the last edge of its slot followed by a header on the first of the next.
    items = []
    placements = {}
    plan = ["first", "last", "first", "last", "last", "random"]
    for index in range(SLOTS):
        kind = plan[index] if index < len(plan) else rng.choice(("random", "random", "first", "last"))
        words = source.event(FULL, pileup=rng.choice((0.1, 0.3, 0.5)))
        offset = {"random": None, "first": 0, "last": SLOT - len(words)}[kind]
        items += place(words, rng, offset=offset)
        placements[kind] = placements.get(kind, 0) + 1

        # SHORT EVENTS TWO EDGES APART
        # Empty events, header and trailer on adjacent edges, the next header one edge later,
        # then short events back to back, all between two full events.
        if index % (SLOTS // SHORT_BLOCKS) == SLOTS // SHORT_BLOCKS - 1:
            block = []
            for _ in range(rng.randint(20, 36)):
                block += source.event(0)
            for _ in range(rng.randint(4, 10)):
                block += source.event(rng.randint(1, 4))
            items += block + idle(rng.randint(0, 3))
            placements["short block"] = placements.get("short block", 0) + 1

    start = await bench.play(items)
    await bench.finish()

    # FIXED LATENCY
    headers = [start + n for n, item in enumerate(items) if item is not None and item[0] >> 62 == 0b10]
    records = bench.records()
    assert len(records) == len(headers), f"{len(records)} output events for {len(headers)} input events"
    late = [(t_h, words[0][0]) for t_h, (words, _) in zip(headers, records) if words[0][0] - t_h != LATENCY]
    assert not late, f"output headers not at header + {LATENCY}, first (input, output) {late[0]}"
    found = bench.latencies()
    assert not found["unmatched"], f"output words with no input word, first at edge {found['unmatched'][0]}"
    for kind in ("header", "candidate", "trailer", "vertex"):
        wrong = [value for value in found[kind] if value != LATENCY]
        assert found[kind] and not wrong, f"{kind} latency {spread(found[kind])}, expected {LATENCY}"

    # FIGURES
    words = len(bench.cand_words)
    edges = bench.last - start
    bench.log.info("%d input events (%d full) over %d edges, placements %s", len(headers), SLOTS, edges,
                   placements)
    bench.log.info("measured L: header %s, candidate %s, trailer %s edges over %d words",
                   spread(found["header"]), spread(found["candidate"]), spread(found["trailer"]), words)
    bench.log.info("vertex record latency from the trailer: %s edges over %d records",
                   spread(found["vertex"]), len(found["vertex"]))


def pauses(rng, share):
    while True:
        yield rng.random() < share


@cocotb.test()
async def stream_source(dut):
    rng = random.Random(2012)
    source = PuwEventSource(rng)
    bench = await PuwBench.create(dut, budget=30000)

    # Whole events from the stream source, one after another with TVALID low at random: empty
    # two-word events, short ones and events of up to 60 candidates.
    events = []
    for _ in range(240):
        draw = rng.random()
        size = 0 if draw < 0.3 else rng.randint(1, 6) if draw < 0.6 else rng.randint(20, 60)
        events.append(source.event(size))
    await bench.send([[word for word, _ in words] for words in events], pauses(rng, 0.04))
    await bench.finish()

    # Every input event is complete unless its pauses took it past age 72.
    complete = [event for event in bench.result.events if event.complete]
    found = bench.latencies()
    assert not found["unmatched"], f"output words with no input word, first at edge {found['unmatched'][0]}"
    assert len(bench.records()) == len(complete) and len(complete) >= 230, \
        f"{len(bench.records())} output events, {len(complete)} complete input events"
    assert set(found["candidate"] + found["header"] + found["trailer"] + found["vertex"]) == {LATENCY}
    bench.log.info("%d events sent, %d complete, %d output words, every one at L = %d",
                   len(events), len(complete), len(bench.cand_words), LATENCY)
