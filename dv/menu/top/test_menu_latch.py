import random

import cocotb

from menu.model.reference import COUNT_OFFSET, NUM_RATES
from menu.top.menu_stimulus import REG, EventSource, random_menu, slot_items
from menu.top.menu_tb import MenuBench, bit_totals

TARGETS = ("count", "before", "after", "count", "random")


def planned_traffic(source, rng, events, start):
    """Items of short events, mostly clean, and the counting edges c + 20 of the clean ones when
    played from edge start."""
    items, counting = [], []
    for _ in range(events):
        words = source.complete(rng.randint(0, 6), rng.randint(0, 3))
        clean = rng.random() < 0.9
        if not clean:
            words[-1] = (words[-1][0] ^ 1, 1)
        placed = slot_items(words, rng, len(words) + rng.randint(0, 6), "first")
        close = start + len(items) + max(k for k, item in enumerate(placed) if item is not None)
        if clean:
            counting.append(close + COUNT_OFFSET)
        items += placed
    return items, counting


async def read_interval(bench, totals):
    copies = await bench.read_rates()
    for i, value in enumerate(copies):
        totals[i] += value
    return copies


@cocotb.test()
async def latch_under_traffic(dut):
    """LATCH written at counting edges, one edge before and after them and at random edges while
    events keep arriving, with all 66 copies read after each. The sum of the intervals is every
    evaluated record's increments, so no event is lost or counted twice."""
    rng = random.Random(4051)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=100000)
    await bench.load(random_menu(rng, source))

    start = bench.next_edge() + 4
    items, counting = planned_traffic(source, rng, 4000, start)
    player = bench.play_soon(items, start)
    end = start + len(items)

    totals = [0] * NUM_RATES
    kinds = {}
    index = 0
    while bench.next_edge() + 230 < end:
        kind = TARGETS[index % len(TARGETS)]
        index += 1
        soonest = bench.next_edge() + 3
        if kind == "random":
            target = soonest + rng.randint(0, 20)
        else:
            target = next(edge for edge in counting if edge >= soonest + 1)
            target += {"count": 0, "before": -1, "after": 1}[kind]
        latched = await bench.latch(setup=target - 1)
        assert latched == target
        kinds[kind] = kinds.get(kind, 0) + 1
        await read_interval(bench, totals)
    await player

    await bench.drain()
    await bench.latch()
    await read_interval(bench, totals)
    result = await bench.finish()

    want = bit_totals(bench.records)
    assert totals == want, "intervals summed against the records: " + ", ".join(
        f"RATE{i} {got} != {expected}" for i, (got, expected) in enumerate(zip(totals, want))
        if got != expected)
    assert want[-1] == sum(1 for event in result.events if event.evaluated)
    bench.log.info("%d latches %s, %d evaluated events, %d accepts, summed exactly",
                   sum(kinds.values()), kinds, want[-1], want[-2])


@cocotb.test()
async def latch_corners(dut):
    """Latches on back-to-back transfers, a LATCH write with bit 0 clear, which does nothing,
    and rate reads on the transfer right after a latch."""
    rng = random.Random(4052)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=30000)
    await bench.load(random_menu(rng, source))

    for case in range(8):
        start = bench.next_edge() + 2
        items, _ = planned_traffic(source, rng, 30, start)
        player = bench.play_soon(items, start)
        for _ in range(rng.randint(2, 5)):
            await bench.latch()
            await bench.read(REG[f"RATE{rng.randrange(NUM_RATES)}"])
        transfer = await bench.access(REG["LATCH"], write=True, data=0xFFFFFFFE)
        assert transfer.pslverr == 0
        await bench.latch()
        await bench.read_rates()
        await player
        await bench.drain()
        await bench.latch()
        copies = await bench.read_rates()
        assert copies[-1] > 0, "no evaluated event in an interval that held traffic"
    await bench.finish()
