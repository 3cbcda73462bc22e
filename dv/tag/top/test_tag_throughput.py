import random

import cocotb

from tag.top.tag_stimulus import LATENCY, SLOT, EventSource, Forest, slot_items, spread
from tag.top.tag_tb import TagBench

SLOTS = 320
FULL = 16
SHORT_BLOCKS = 5


def span(values):
    return f"{min(values)} to {max(values)}" if values else "none"


@cocotb.test()
async def full_slots(dut):
    rng = random.Random(3011)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=(SLOTS + 2 * SHORT_BLOCKS) * SLOT + 9000)
    await bench.load(Forest.random(rng))

    # SLOT PLAN
    # Events of 16 jets with the idle cycles anywhere, inside jets too. The header is on the
    # first edge of its slot or after all of the slot's idle edges, and some slots are as short
    # as the 66 words, so that a header follows a trailer on the next edge.
    items = []
    placements = {}
    plan = ["first", "last", "first", "last", "last", "random"]
    for index in range(SLOTS):
        kind = plan[index] if index < len(plan) else rng.choice(("random", "random", "first", "last"))
        words = source.complete(FULL)
        length = rng.choice((SLOT, SLOT, rng.randint(len(words), SLOT), len(words)))
        items += slot_items(words, rng, length, kind)
        placements[kind] = placements.get(kind, 0) + 1

        # SHORT EVENTS
        # Empty events with header and trailer on adjacent edges, then events of one to three
        # jets back to back, between two full events.
        if index % (SLOTS // SHORT_BLOCKS) == SLOTS // SHORT_BLOCKS - 1:
            block = []
            for _ in range(rng.randint(20, 36)):
                block += source.complete(0)
            for _ in range(rng.randint(4, 10)):
                words = source.complete(rng.randint(1, 3))
                block += spread(words, rng, len(words) + rng.randint(0, 4), "first")
            items += block
            placements["short block"] = placements.get("short block", 0) + 1

    start = await bench.play(items)
    result = await bench.finish()

    # FIXED LATENCY
    headers = [start + n for n, item in enumerate(items) if item is not None and item[0] >> 62 == 0b10]
    packets = bench.packets()
    assert len(packets) == len(headers), f"{len(packets)} output packets for {len(headers)} input events"
    found = bench.latencies()
    assert not found["unmatched"], f"output words with no input word, first at edge {found['unmatched'][0]}"
    for kind in ("header", "result", "trailer"):
        wrong = [value for value in found[kind] if value != LATENCY]
        assert found[kind] and not wrong, f"{kind} latency {span(found[kind])}, expected {LATENCY}"
    jets = sum(len(event.jets) for event in result.complete_events())
    assert len(found["result"]) == jets

    # FIGURES
    bench.log.info("%d input events (%d of 16 jets) over %d edges, placements %s", len(headers),
                   SLOTS, bench.last - start, placements)
    bench.log.info("measured L: header %s, result %s, trailer %s edges over %d words",
                   span(found["header"]), span(found["result"]), span(found["trailer"]),
                   len(bench.words))


def pauses(rng, share):
    while True:
        yield rng.random() < share


@cocotb.test()
async def stream_source(dut):
    rng = random.Random(3012)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=40000)
    await bench.load(Forest.random(rng))

    # Whole events from the stream source with TVALID low at random: empty events, short ones and
    # events of up to 16 jets.
    events = []
    for _ in range(240):
        draw = rng.random()
        jets = 0 if draw < 0.2 else rng.randint(1, 4) if draw < 0.5 else rng.randint(10, 16)
        events.append(source.complete(jets))
    await bench.send([[word for word, _ in words] for words in events], pauses(rng, 0.05))
    result = await bench.finish()

    # Every input event is complete unless its pauses took it past age 72.
    complete = result.complete_events()
    found = bench.latencies()
    assert not found["unmatched"], f"output words with no input word, first at edge {found['unmatched'][0]}"
    assert len(bench.packets()) == len(complete) and len(complete) >= 220, \
        f"{len(bench.packets())} output packets, {len(complete)} complete input events"
    assert set(found["header"] + found["result"] + found["trailer"]) == {LATENCY}
    bench.log.info("%d events sent, %d complete, %d output words, every one at L = %d",
                   len(events), len(complete), len(bench.words), LATENCY)
