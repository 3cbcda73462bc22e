import random

import cocotb

from tag.model.forest import leaf_address, node_address
from tag.top.tag_stimulus import REG, EventSource, Forest, slot_items, stray_word
from tag.top.tag_tb import TagBench


def traffic(source, rng, events):
    items = []
    for _ in range(events):
        items += slot_items(source.complete(rng.randint(1, 16)), rng)
    return items


@cocotb.test()
async def reset_mid_event_and_mid_output(dut):
    """Resets inside an input event while an output packet is leaving, each followed by a header
    and an APB transfer in the first cycle after release. The tables are reloaded after every
    reset, as software must."""
    rng = random.Random(3061)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=60000)

    for round_, hold in enumerate((4, 1, 2, 7)):
        await bench.load(Forest.random(rng))
        items = traffic(source, rng, 4)
        start = bench.next_edge() + 2
        await bench.play(items, start)

        # A long event whose words run through the reset, which cuts the output of the traffic.
        # Then a header on the first working edge, or the rest of the event as stray words first.
        start = bench.next_edge() + 2
        first = start + rng.randint(40, 64)
        release = first + hold
        long_items = slot_items(source.complete(16), rng, header="first")
        after = source.complete(rng.randint(1, 4))
        if round_ % 2 == 0:
            items = long_items[:release - start] + after
        else:
            items = long_items + after
        player = bench.play_soon(items, start)
        resetter = cocotb.start_soon(bench.reset(hold=hold, first=first))

        # A transfer set up on the first working edge
        transfer = await bench.access(REG["STATUS"], setup=release)
        assert transfer is not None and transfer.prdata == 1
        assert await resetter == release
        await player
        assert await bench.read(REG["CONTROL"]) == 0

        # Tables hold no defined value after reset, but read without an error
        for address in (node_address(rng.randrange(64), 0), leaf_address(rng.randrange(64), 15)):
            transfer = await bench.access(address)
            assert transfer.pslverr == 0
        await bench.drain()
    await bench.load(Forest.random(rng))
    await bench.play(traffic(source, rng, 6))
    result = await bench.finish()
    assert sum(event.lost for event in result.events) >= 2, "no output packet was cut by reset"


@cocotb.test()
async def reset_cuts_counts_and_transfers(dut):
    """Counts not yet added when reset is asserted are lost, a transfer whose access phase meets
    reset is never answered, and the mode returns to configuration."""
    rng = random.Random(3062)
    source = EventSource(rng)
    bench = await TagBench.create(dut, budget=32000)
    await bench.load(Forest.random(rng))

    for lead in (1, 2, 3, 4):
        # Stray words on the edges before reset
        start = bench.next_edge() + 2
        items = [stray_word(rng) for _ in range(4)]
        player = bench.play_soon(items, start)
        first = start + len(items) - 1 + lead
        resetter = cocotb.start_soon(bench.reset(hold=2, first=first))
        cut = await bench.access(REG["BIAS"], write=True, data=123, setup=first - 1)
        assert cut is None, f"a transfer with its access phase at reset edge {first} was answered"
        await player
        await resetter
        assert await bench.read(REG["BIAS"]) == 0
        await bench.load(Forest.random(rng))
        await bench.play(source.complete(3))
        assert await bench.read(REG["COUNTER0"]) == 0
    await bench.finish()
