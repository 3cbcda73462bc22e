import random

import cocotb

from cone.top.cone_stimulus import KIND_HEADER, SLOT, EventSource, place
from cone.top.cone_tb import LATENCY, ConeBench

SLOTS = 300
FULL = 64


def record_starts(words):
    """Edge of the first word of every record on one stream."""
    starts = []
    opening = True
    for edge, _, _, tlast in words:
        if opening:
            starts.append(edge)
        opening = bool(tlast)
    return starts


@cocotb.test()
async def full_slots(dut):
    rng = random.Random(102)
    source = EventSource(rng)
    bench = await ConeBench.create(dut, budget=SLOTS * SLOT + 2000)

    # SLOT PLAN
    # Placements: random idle cycles, header first in its slot, header last (trailer on the last
    # edge of the slot), and a short event at the end of a slot before a full one at the start.
    items = []
    placements = []
    prefix = ["first", "last", "first", "short_then_first", "last", "last"]
    index = 0
    while index < SLOTS:
        kind = prefix.pop(0) if prefix else rng.choice(("random", "random", "first", "last",
                                                         "short_then_first"))
        if kind == "short_then_first" and index + 1 < SLOTS:
            short = source.event(rng.randint(0, 5))
            items += place(short, offset=SLOT - len(short))
            items += place(source.event(FULL, clustered=rng.random() < 0.7), offset=0)
            placements += ["short at the end", "first"]
            index += 2
            continue
        words = source.event(FULL, clustered=rng.random() < 0.7)
        offset = {"random": None, "first": 0, "last": SLOT - len(words)}.get(kind)
        items += place(words, rng, offset=offset)
        placements.append(kind if kind != "short_then_first" else "random")
        index += 1

    start = await bench.play(items)
    result = await bench.finish()

    # FIXED LATENCY
    headers = [start + n for n, item in enumerate(items) if item is not None and item[0] >> 62 == KIND_HEADER]
    assert len(headers) == SLOTS
    jet_starts = record_starts(bench.jet_words)
    tau_starts = record_starts(bench.tau_words)
    late = [(t_h, jet, tau) for t_h, jet, tau in zip(headers, jet_starts, tau_starts)
            if jet - t_h != LATENCY or tau - t_h != LATENCY]
    assert len(jet_starts) == len(tau_starts) == SLOTS, \
        f"{len(jet_starts)} jet and {len(tau_starts)} tau records for {SLOTS} events"
    assert not late, f"records not at header + {LATENCY}, first (header, jet, tau) {late[0]}"

    # FIGURES
    fates = [event["fate"] for event in result.events]
    assert fates == ["searched"] * SLOTS, f"not every event searched: {set(fates)}"
    ages = [event["handoff_age"] for event in result.events]
    edges = bench.last - start
    bench.log.info("%d events in %d slots, %d edges: %.3f jet records and %.3f tau records per slot",
                   SLOTS, SLOTS, edges, len(jet_starts) / SLOTS, len(tau_starts) / SLOTS)
    bench.log.info("record latency %d to %d edges, hand-off age %d to %d, results queue peak %d",
                   min(j - h for h, j in zip(headers, jet_starts)),
                   max(j - h for h, j in zip(headers, jet_starts)), min(ages), max(ages),
                   result.queue_peak)
    bench.log.info("output words: %d jet, %d tau; placements: %s", len(bench.jet_words),
                   len(bench.tau_words), {kind: placements.count(kind) for kind in set(placements)})
