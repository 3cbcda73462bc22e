import random

import cocotb
from cocotb.triggers import RisingEdge

from menu.top.menu_stimulus import (LATENCY, REG, EventSource, always_firing, random_menu,
                                    slot_items, stray_word)
from menu.top.menu_tb import MenuBench


def traffic(source, rng, events):
    items = []
    for _ in range(events):
        words = source.full() if rng.random() < 0.3 else source.complete()
        items += slot_items(words, rng, len(words) + rng.randint(0, 10), "first")
    return items


@cocotb.test()
async def reset_mid_traffic(dut):
    """Resets while events are open and records are on their way, each followed by a header and
    an APB transfer in the first cycle after release. The menu is loaded again after every
    reset, as software must."""
    rng = random.Random(4071)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=60000)

    for round_, hold in enumerate((4, 1, 2, 7, 3, 1)):
        await bench.load(random_menu(rng, source))
        items = traffic(source, rng, 12)
        start = bench.next_edge() + 2
        first = start + rng.randint(len(items) // 2, len(items) - 1)
        release = first + hold

        # Even rounds stop the stream at release and put a header there. Odd rounds let the
        # rest of the traffic run on as stray words and close nothing.
        after = source.complete()
        if round_ % 2 == 0:
            items = items[:release - start] + after
        else:
            items = items + after
        player = bench.play_soon(items, start)
        resetter = cocotb.start_soon(bench.reset(hold=hold, first=first))

        transfer = await bench.access(REG["STATUS"], setup=release)
        assert transfer is not None and transfer.prdata == 1 and transfer.pslverr == 0
        assert await resetter == release
        await player
        assert await bench.read(REG["CONTROL"]) == 0
        assert await bench.read(REG["FINAL_MASK"]) == 0
        await bench.drain()
        if round_ % 2 == 0:
            assert bench.records[-1][0] == release + LATENCY, \
                f"no record at edge {release + LATENCY} for the header of the first working edge"

    await bench.load(random_menu(rng, source))
    await bench.play(traffic(source, rng, 6))
    result = await bench.finish()
    assert sum(event.lost for event in result.events) >= 6, "no record was cut by a reset"


@cocotb.test()
async def reset_cuts_counts_and_transfers(dut):
    """Fault counts not yet added when reset is asserted are lost, a transfer whose access phase
    meets reset is never answered, and the mode, the rate counters and their copies and the
    prescale counters return to zero."""
    rng = random.Random(4072)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=40000)

    menu = always_firing(random_menu(rng, source), (3, 2))
    await bench.load(menu)
    for lead in (1, 2, 3, 4):
        for _ in range(4):
            await bench.play(source.complete())
        await bench.drain()
        await bench.latch()

        # Stray words on the edges before reset, and a write cut by it
        start = bench.next_edge() + 2
        items = [stray_word(rng) for _ in range(4)]
        player = bench.play_soon(items, start)
        first = start + len(items) - 1 + lead
        resetter = cocotb.start_soon(bench.reset(hold=1 + lead % 2, first=first))
        cut = await bench.access(REG["FINAL_MASK"], write=True, data=123, setup=first - 1)
        assert cut is None, f"a transfer with its access phase at reset edge {first} was answered"
        await player
        await resetter

        assert await bench.read(REG["FINAL_MASK"]) == 0
        assert await bench.read(REG["STATUS"]) == 1
        assert not any(await bench.read_rates()), "rate copies kept through reset"
        await bench.load(menu)
        for _ in range(3):
            await bench.play(source.complete())
        assert await bench.read(REG["COUNTER0"]) == 0
        await bench.drain()

    result = await bench.finish()
    records = bench.decoded()
    passes = [fields["passed"] & 3 for fields in records[-3:]]
    assert passes == [0b00, 0b10, 0b01], f"prescales 3 and 2 after reset: {passes}"
    assert sum(1 for event in result.events if event.lost) == 0


@cocotb.test()
async def setup_phase_in_reset(dut):
    """An APB setup phase sampled on the last reset edge is never answered, although its access
    phase runs on for six edges after release. The next transfer is answered as usual."""
    rng = random.Random(4073)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=8000)

    for hold in (1, 2, 5):
        first = bench.next_edge() + 2
        resetter = cocotb.start_soon(bench.reset(hold=hold, first=first))
        await bench.at(first + hold - 1)
        dut.apb_psel_i.value = 1
        dut.apb_penable_i.value = 0
        dut.apb_pwrite_i.value = rng.randrange(2)
        dut.apb_paddr_i.value = REG["STATUS"]
        dut.apb_pwdata_i.value = 0
        dut.apb_pstrb_i.value = 0xF
        await RisingEdge(dut.clk_i)
        dut.apb_penable_i.value = 1
        await bench.cycles(6)
        dut.apb_psel_i.value = 0
        dut.apb_penable_i.value = 0
        await RisingEdge(dut.clk_i)
        assert await resetter == first + hold
        transfer = await bench.access(REG["STATUS"])
        assert transfer.prdata == 1 and transfer.pslverr == 0
    await bench.play(source.complete())
    await bench.finish()
    orphans = [access for access in bench.accesses if access.setup is None]
    assert len(orphans) == 3 and not any(access.end for access in orphans), \
        f"access phases after a setup phase in reset: {orphans}"
