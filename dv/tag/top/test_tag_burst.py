import random

import cocotb

from tag.top.tag_stimulus import (LATENCY, EventSource, Forest, event_words, jet_words,
                                  slot_items)
from tag.top.tag_tb import TagBench, counts


def check_packets(bench, result, expected_events):
    """Every complete input event left whole, in order, from its header at t_h + L."""
    complete = result.complete_events()
    assert len(complete) == expected_events, f"{len(complete)} complete events, {expected_events} sent"
    packets = bench.packets()
    assert len(packets) == len(complete), f"{len(packets)} packets for {len(complete)} complete events"
    for packet, event in zip(packets, complete):
        assert packet[0][0] == event.t_h + LATENCY and packet[0][1] == event.header, \
            f"packet at edge {packet[0][0]} is not the event of edge {event.t_h}"
        assert len(packet) == len(event.words)


@cocotb.test()
async def header_bursts(dut):
    """Fates are kept by header address, so a burst of one-edge events must not disturb the fate
    of a complete event around it, also when the burst wraps the 128 line addresses."""
    rng = random.Random(3021)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=16000)
    await bench.load(Forest.random(rng))

    items = []
    complete = 0
    for burst in (60, 64, 127, 128, 129, 200):
        # A complete event, the burst, then the burst's last header starts a complete event
        items += slot_items(source.complete(rng.randint(1, 16)), rng)
        complete += 1
        heads = [source.head() for _ in range(burst)]
        items += [(head, 0) for head in heads]
        tail = event_words(heads[-1], [w for _ in range(rng.randint(0, 16))
                                       for w in jet_words(source.features())])
        items += tail[1:]
        complete += 1
        for _ in range(3):
            items += slot_items(source.complete(), rng)
            complete += 1
        items += [None] * rng.randint(0, 5)

    start = await bench.play(items)
    result = await bench.finish()
    check_packets(bench, result, complete)
    # Every header of a burst but the last closes an event as incomplete
    burst_total = 60 + 64 + 127 + 128 + 129 + 200
    assert bench.final_counters == counts(missing_trailer=burst_total - 6), \
        f"counters {bench.final_counters}"
    bench.log.info("%d complete events around %d one-edge events from edge %d", complete,
                   burst_total - 6, start)


@cocotb.test()
async def repeated_event_number(dut):
    """Header N at edge 0, header N again at edge 1 with its trailer later: only the second
    event leaves, and the first never takes its fate."""
    rng = random.Random(3022)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=12000)
    await bench.load(Forest.random(rng))

    items = []
    sent = 0
    for case in range(24):
        first = source.head()
        second = source.complete(rng.randint(0, 16), head=first)
        gap = [None] * rng.choice((0, 0, 1, 3))
        items += [(first, 0)] + gap + slot_items(second, rng, header="first")
        sent += 1

        # The first event also with words of its own before the second header
        if case % 3 == 2:
            own = source.event(rng.randint(1, 3), head=first)
            items += [(word, 0) for word in own] + slot_items(second, rng, header="first")
            sent += 1
        items += [None] * rng.randint(0, 4)

    await bench.play(items)
    result = await bench.finish()
    check_packets(bench, result, sent)
    assert bench.final_counters[1] == sent, f"missing-trailer counter {bench.final_counters[1]}"
    bench.log.info("%d repeated event numbers, each second event exact", sent)


@cocotb.test()
async def one_edge_events(dut):
    """A one-edge event before complete events that close within a few edges of their header, so
    that their fates are written before their headers enter the release line."""
    rng = random.Random(3023)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=16000)
    await bench.load(Forest.random(rng))

    items = []
    sent = 0
    for case in range(60):
        items.append((source.head(), 0))
        for _ in range(rng.randint(1, 4)):
            words = source.complete(rng.choice((0, 0, 1, 2, rng.randint(3, 16))))
            items += words
            sent += 1
            items += [None] * rng.choice((0, 0, 1, 2))
        if case % 10 == 9:
            items += [None] * rng.randint(100, 140)
    await bench.play(items)
    result = await bench.finish()
    check_packets(bench, result, sent)
