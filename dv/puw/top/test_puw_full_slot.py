import random

import cocotb

from puw.model.arithmetic import histogram, vertex_search
from puw.top.puw_stimulus import (CANDIDATE, CHARGED, LATENCY, TIMEOUT_AGE, PuwEventSource,
                                  describe_vertex, idle, place)
from puw.top.puw_tb import PuwBench, counts

FULL = 64
IDLE = TIMEOUT_AGE - 1 - FULL


def stretched(words, rng, where):
    """A full event whose trailer is at position 72, with the seven idle cycles at the start, at the
    end or at random among the candidates."""
    body = words[1:-1]
    if where == "start":
        body = idle(IDLE) + body
    elif where == "end":
        body = body + idle(IDLE)
    else:
        for _ in range(IDLE):
            body.insert(rng.randint(0, len(body)), None)
    return words[:1] + body + words[-1:]


def expected_vertex(items):
    fields = [CANDIDATE.unpack(item[0]) for item in items[1:-1] if item is not None]
    return vertex_search(histogram([(c["z0"], c["pt"]) for c in fields if c["pid"] in CHARGED]))


@cocotb.test()
async def trailer_at_the_timeout_edge(dut):
    rng = random.Random(2021)
    source = PuwEventSource(rng)
    bench = await PuwBench.create(dut, budget=8000)

    # Each group: an event whose vertex is far from the next one, the full event with its trailer at
    # header + 72, the next header at the very next edge, and events after it. The last group is a
    # chain of stretched events, each header on the edge after the previous trailer.
    groups = []
    for where, far, near in (("random", 420, -400), ("start", -450, 380), ("end", 0, -480)):
        previous = source.event(FULL, vertex=far, pileup=0.1)
        stretch = stretched(source.event(FULL, vertex=near, pileup=0.2), rng, where)
        after = [source.event(FULL, vertex=rng.randint(-480, 480)) for _ in range(3)]
        groups.append((where, previous, stretch, after))
    chain = [stretched(source.event(FULL, vertex=rng.randint(-480, 480)), rng, "random") for _ in range(6)]

    items, stretched_at, vertices = [], [], []
    for where, previous, stretch, after in groups:
        items += place(previous, rng)
        stretched_at.append(len(items))
        vertices.append(expected_vertex(stretch))
        items += stretch
        items += after[0]
        for words in after[1:]:
            items += place(words, rng)
    for words in chain:
        stretched_at.append(len(items))
        vertices.append(expected_vertex(words))
        items += words
    items += source.event(FULL)
    start = await bench.play(items)
    await bench.finish()

    # SCENARIO
    # The trailer is at age 72, so each stretched event is complete and makes its output event.
    assert bench.final_counters == counts(), f"counters {bench.final_counters}"
    by_edge = {word[0]: word for word in bench.cand_words}
    vertex_by_edge = {word[0]: word for word in bench.vtx_words}
    for offset, vertex in zip(stretched_at, vertices):
        t_h = start + offset
        head = by_edge.get(t_h + LATENCY)
        close = by_edge.get(t_h + TIMEOUT_AGE + LATENCY)
        record = vertex_by_edge.get(t_h + TIMEOUT_AGE + LATENCY)
        assert head is not None and head[1] >> 62 == 0b10, f"no header out for the event at edge {t_h}"
        assert close is not None and close[3] == 1, f"no trailer out at edge {t_h + TIMEOUT_AGE + LATENCY}"
        assert record is not None, f"no vertex record for the event at edge {t_h}"
        fields = describe_vertex(record[1])
        assert (fields["bin"], fields["z"], fields["no_vertex"]) == (vertex.bin, vertex.z, 0), \
            f"event at edge {t_h}: vertex {fields}, expected bin {vertex.bin} z {vertex.z}"
        assert by_edge.get(t_h + TIMEOUT_AGE + 1 + LATENCY, (0, 0))[1] >> 62 == 0b10, \
            f"no header out for the event after the one at edge {t_h}"
    bench.log.info("%d stretched events checked, %d output events in all", len(stretched_at),
                   len(bench.records()))
