import random

import cocotb

from packing import OUT_END_WORD, SUMMARY
from rjec_model import L, S, Config, Tables, classify
from stimulus import EventSource
from tb import Bench, REGS

CONFIG_FLAG = 1 << 6


async def run_mode(bench, tables, config):
    await bench.load_tables(tables)
    await bench.configure(config)
    await bench.set_mode(True)


def traffic(source, events, count=40, gap=2):
    items = []
    trailers = []
    for _ in range(events):
        items += source.event(count)
        trailers.append(len(items) - 1)
        items += [None] * gap
    return items, trailers


@cocotb.test()
async def reset_under_traffic(dut):
    rng = random.Random(6)
    bench = await Bench.create(dut, budget=60000)
    tables = Tables.random(rng)
    config = Config(ht_pt_min=10, rho_limit=900, event_timeout=200)
    source = EventSource(rng, tables)
    await run_mode(bench, tables, config)

    # RESET IN MID-TRAFFIC AND IN THE ACCESS PHASE OF A TRANSFER
    first_number = source.number + 1
    items, trailers = traffic(source, 12, count=60)
    start = bench.edge + 10
    player = cocotb.start_soon(bench.play(items, start=start))
    # Reset falls after the first jet of event 4 has left and before the summary of event 3.
    first_low = start + trailers[3] + L + 5
    assert start + trailers[3] + S >= first_low
    assert classify(*items[first_low - start - 1]) == "jet"
    transfer = cocotb.start_soon(bench.transfer(REGS.COUNTER_CLEAR, write=True, data=0xFF,
                                                setup=first_low - 2))
    release = await bench.reset(hold=3, first=first_low)
    assert await transfer is None
    cut = [t for t in bench.record.transfers if t.aborted]
    assert len(cut) == 1 and cut[0].access == first_low - 1
    await player
    await bench.idle()
    assert any(beat[0] == first_low - 1 and not beat[3] for beat in bench.record.jets), \
        "no jet leaving when reset was asserted"
    numbers = [SUMMARY.unpack(t)["event_number"] for _, t in bench.record.summaries]
    assert first_number + 3 not in numbers and first_number + 4 not in numbers
    ends = [OUT_END_WORD.unpack(t) for e, t, _, last in bench.record.jets if last and e >= release]
    assert ends and all(end["flags"] & CONFIG_FLAG for end in ends), "events after reset not in configuration mode"
    counters = await bench.read_counters()
    bench.log.info("first reset: low from edge %d, first working edge %d, counters after %s",
                   first_low, release, counters)
    assert counters[REGS.COUNT_STRAY] > 0, "tail of the interrupted event not counted as stray"
    for addr, value in Config().apb_writes():
        assert await bench.read(addr) == value, f"{bench.name(addr)} not reset"

    # RESET IN THE SETUP PHASE, THEN A HEADER AND AN ACCESS IN THE FIRST CYCLE AFTER RELEASE
    await run_mode(bench, tables, config)
    items, trailers = traffic(source, 4, count=64, gap=0)
    start = bench.edge + 10
    first_low = start + trailers[1] + 20
    hold = 2
    release = first_low + hold
    # The traffic stops while rst_ni is low, so that nothing else drives the first working cycle.
    player = cocotb.start_soon(bench.play(items[:release - 1 - start], start=start))
    transfer = cocotb.start_soon(bench.transfer(REGS.CONTROL, write=True, data=0, setup=first_low - 1))
    opening = source.event(6)
    number = source.number
    header = cocotb.start_soon(bench.play(opening + source.event(0), start=release))
    access = cocotb.start_soon(bench.transfer(REGS.HT_PT_MIN, write=True, data=0x321, setup=release))
    assert await bench.reset(hold=hold, first=first_low) == release
    assert await transfer is None
    await player
    await header
    done = await access
    assert done is not None and done.setup == release and not done.pslverr, "first-cycle access"
    assert await bench.read(REGS.HT_PT_MIN) == 0x321
    await bench.idle()
    ends = {OUT_END_WORD.unpack(t)["event_number"]: (e, OUT_END_WORD.unpack(t))
            for e, t, _, last in bench.record.jets if last}
    assert number in ends, "header in the first cycle after release did not open an event"
    edge, end = ends[number]
    assert edge == release + len(opening) - 1 + L, f"end beat at edge {edge}, release {release}"
    assert end["jets_received"] == 6 and end["flags"] & CONFIG_FLAG

    # RUN AGAIN AFTER RELOADING THE TABLES
    await run_mode(bench, tables, config)
    items, _ = traffic(source, 6, count=20, gap=3)
    await bench.play(items)
    await bench.idle()
    await bench.read_counters()
    bench.check()
