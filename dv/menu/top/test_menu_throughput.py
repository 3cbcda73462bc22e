import random

import cocotb

from menu.top.menu_stimulus import (LATENCY, MAX_JETS, MAX_TAUS, SLOT, EventSource, event_words,
                                    random_menu, slot_items, spread)
from menu.top.menu_tb import MenuBench, counts

FULL_EVENTS = 900
SPREAD_EVENTS = 500


def span(values):
    return f"{min(values)} to {max(values)}" if values else "none"


def check_latency(bench, expected_records=None):
    found, problems = bench.latencies()
    wrong = [value for value in found if value != LATENCY]
    assert not problems, f"{len(problems)} records out of order, first: {problems[0]}"
    assert found and not wrong, f"L measured {span(found)} over {len(found)} records, expected {LATENCY}"
    if expected_records is not None:
        assert len(found) == expected_records, f"{len(found)} records, {expected_records} headers sent"
    bench.log.info("measured L of %d records: %s edges after the header", len(found), span(found))
    return found


@cocotb.test()
async def full_events_back_to_back(dut):
    """Events of 12 jets, 8 taus and a sums word at one word per edge, each header on the edge
    after the previous trailer, so that one event closes every 23 edges."""
    rng = random.Random(4011)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=FULL_EVENTS * 23 + 3000)
    await bench.load(random_menu(rng, source))

    items = []
    for _ in range(FULL_EVENTS):
        items += source.full()
    start = await bench.play(items)
    result = await bench.finish()

    check_latency(bench, FULL_EVENTS)
    evaluated = [event for event in result.events if event.evaluated]
    assert len(evaluated) == FULL_EVENTS, f"{len(evaluated)} of {FULL_EVENTS} events evaluated"
    assert bench.final_counters == counts()
    fired = sum(1 for event in evaluated if event.fired)
    bench.log.info("%d full events from edge %d over %d edges, %d with an algorithm fired, "
                   "%d accepted", FULL_EVENTS, start, len(items), fired,
                   sum(event.accept for event in evaluated))


@cocotb.test()
async def idle_cycles_anywhere(dut):
    """Events of any size with idle edges anywhere: before the header, between objects and
    before the trailer. Some slots are exactly as long as the event, and blocks of empty events
    put a header and its trailer on adjacent edges."""
    rng = random.Random(4012)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=SPREAD_EVENTS * SLOT + 4000)
    await bench.load(random_menu(rng, source))

    items = []
    sent = 0
    placements = {}
    for index in range(SPREAD_EVENTS):
        kind = rng.choice(("random", "random", "first", "last"))
        words = source.complete() if index % 4 else source.full()
        length = rng.choice((SLOT, rng.randint(len(words), SLOT), len(words)))
        items += slot_items(words, rng, length, kind)
        placements[kind] = placements.get(kind, 0) + 1
        sent += 1
        if index % 40 == 39:
            for _ in range(rng.randint(20, 40)):
                items += source.complete(0, 0, False)
                sent += 1
            for _ in range(rng.randint(4, 10)):
                words = source.complete(rng.randint(0, 2), rng.randint(0, 1))
                items += spread(words, rng, len(words) + rng.randint(0, 3), "first")
                sent += 1
    await bench.play(items)
    result = await bench.finish()

    check_latency(bench, sent)
    assert len(result.complete_events()) == sent and bench.final_counters == counts()
    bench.log.info("%d events over %d edges, placements %s", sent, len(items), placements)


@cocotb.test()
async def header_bursts(dut):
    """Bursts of 60 and more headers on consecutive edges, each of which closes the event before
    it one edge after its header, also when a burst wraps the 128 entries of the decision line.
    The last header of a burst opens a full event."""
    rng = random.Random(4013)
    source = EventSource(rng)
    bursts = (60, 64, 127, 128, 129, 200)
    bench = await MenuBench.create(dut, budget=sum(bursts) + len(bursts) * 5 * SLOT + 4000)
    await bench.load(random_menu(rng, source))

    items = []
    sent = 0
    for burst in bursts:
        items += slot_items(source.complete(), rng)
        heads = [source.head() for _ in range(burst)]
        items += [(head, 0) for head in heads]
        items += event_words(heads[-1], source.body(MAX_JETS, MAX_TAUS, True))[1:]
        for _ in range(3):
            items += slot_items(source.complete(), rng)
        items += [None] * rng.randint(0, 5)
        sent += burst + 4
    await bench.play(items)
    result = await bench.finish()

    check_latency(bench, sent)
    incomplete = sum(bursts) - len(bursts)
    assert bench.final_counters == counts(missing_trailer=incomplete), \
        f"counters {bench.final_counters}"
    assert sum(event.c == event.h + 1 for event in result.events) >= incomplete
    bench.log.info("%d records, %d of them of one-edge events closed by the next header", sent,
                   incomplete)


def pauses(rng, share):
    while True:
        yield rng.random() < share


@cocotb.test()
async def stream_source(dut):
    """Whole events from the stream source with TVALID low at random."""
    rng = random.Random(4014)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=40000)
    await bench.load(random_menu(rng, source))

    events = []
    for _ in range(900):
        draw = rng.random()
        if draw < 0.2:
            events.append(source.complete(0, 0, rng.random() < 0.5))
        elif draw < 0.5:
            events.append(source.complete(rng.randint(0, 2), rng.randint(0, 2)))
        else:
            events.append(source.full())
    await bench.send([[word for word, _ in words] for words in events], pauses(rng, 0.05))
    result = await bench.finish()

    check_latency(bench, len(events))
    assert len(result.complete_events()) == len(events)
    bench.log.info("%d events sent, every record at L = %d", len(events), LATENCY)
