import random

import cocotb

from menu.top.menu_stimulus import (REG, SLOT, EventSource, always_firing, expected_passes,
                                    random_menu, random_prescale, slot_items)
from menu.top.menu_tb import MenuBench, bit_totals

PRESCALES = (0, 1, 2, 3, 7, 40, 0xFFFFFF, 5, 1, 2, 3)


def traffic(source, rng, events, bad_share=0.15):
    """Events with idle edges between and inside them, a share of them not evaluated: CRC and
    length faults and events closed without a trailer."""
    items = []
    for _ in range(events):
        words = source.complete() if rng.random() < 0.7 else source.full()
        draw = rng.random()
        if draw < bad_share / 3:
            words[-1] = (words[-1][0] ^ 1 << rng.randrange(32), 1)
        elif draw < 2 * bad_share / 3:
            words[-1] = (words[-1][0] ^ 1 << 32, 1)
        elif draw < bad_share:
            words = words[:-1]
        items += slot_items(words, rng, rng.choice((len(words), len(words) + rng.randint(0, 8))),
                            "first")
    return items


def check_accept(records, final_mask, veto_mask):
    wrong = [fields for fields in records
             if fields["accept"] != int(bool(fields["evaluated"] and fields["passed"] & final_mask
                                             and not fields["fired"] & veto_mask))]
    assert not wrong, f"{len(wrong)} accept bits against FINAL_MASK 0x{final_mask:08x} and " \
                      f"VETO_MASK 0x{veto_mask:08x}, first at edge {wrong[0]['edge']}"


@cocotb.test()
async def prescale_sequences(dut):
    """Prescales 0, 1, 2, 3, 7 and large on algorithms that fire on every event, beside random
    algorithms with random prescales, over many events with restarts now and then. Rate copies
    at the end hold every event's increments."""
    rng = random.Random(4041)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=100000)
    menu = always_firing(random_menu(rng, source), PRESCALES)
    for algo in menu.algos[len(PRESCALES):]:
        algo.prescale = random_prescale(rng)
    await bench.load(menu)

    for block in range(10):
        await bench.play(traffic(source, rng, 160))
        if block % 2:
            await bench.play([None] * 30)
            await bench.to_configuration()
            await bench.access(REG["CONTROL"], write=True, data=1)
    await bench.drain()
    await bench.latch()
    rates = await bench.read_rates()
    await bench.finish()

    records = bench.decoded()
    for a, prescale in enumerate(PRESCALES):
        seen = [fields["passed"] >> a & 1 for fields in records]
        want = expected_passes(records, prescale)
        assert seen == want, f"algorithm {a} with prescale {prescale}: passed bits differ at " \
                             f"record {next(k for k, (x, y) in enumerate(zip(seen, want)) if x != y)}"
    check_accept(records, menu.final_mask, menu.veto_mask)
    assert rates == bit_totals(bench.records), "rate copies are not the sums of the records' bits"
    bench.log.info("%d records, %d evaluated, passes of the prescaled algorithms %s", len(records),
                   sum(fields["evaluated"] for fields in records),
                   [sum(fields["passed"] >> a & 1 for fields in records)
                    for a in range(len(PRESCALES))])


@cocotb.test()
async def veto_and_final_or(dut):
    """The accept bit under several FINAL_MASK and VETO_MASK settings: none selected, all
    selected, a veto on an algorithm that always fires, vetoes on random algorithms and an
    algorithm in both masks."""
    rng = random.Random(4042)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=60000)
    menu = always_firing(random_menu(rng, source), (1, 2))

    settings = [(0, 0), (0xFFFFFFFF, 0), (0xFFFFFFFF, 1 << 1), (1 << 0 | 1 << 1, 1 << 0)]
    for _ in range(4):
        veto = 0
        for a in rng.sample(range(2, 32), rng.randint(1, 3)):
            veto |= 1 << a
        settings.append((rng.getrandbits(32) | rng.getrandbits(32), veto))
    settings.append((1 << 2 | 1 << 3, 1 << 3))

    masks = []
    for final_mask, veto_mask in settings:
        menu.final_mask, menu.veto_mask = final_mask, veto_mask
        await bench.load(menu)
        first = len(bench.headers())
        await bench.play(traffic(source, rng, 40, 0.1))
        masks.append((first, len(bench.headers()), final_mask, veto_mask))
        await bench.play([None] * SLOT)
        await bench.to_configuration()
    await bench.finish()

    records = bench.decoded()
    for first, end, final_mask, veto_mask in masks:
        check_accept(records[first:end], final_mask, veto_mask)
        accepted = sum(fields["accept"] for fields in records[first:end])
        bench.log.info("FINAL_MASK 0x%08x VETO_MASK 0x%08x: %d of %d accepted", final_mask,
                       veto_mask, accepted, end - first)
    assert not any(fields["accept"] for fields in records[masks[0][0]:masks[0][1]])
    assert not any(fields["accept"] for fields in records[masks[2][0]:masks[2][1]])
