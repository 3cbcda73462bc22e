import random

import cocotb

from menu.model.reference import CONFIG_BOUND, FINAL_OFFSET
from menu.top.menu_stimulus import (REG, SLOT, TIMEOUT_AGE, EventSource, always_firing,
                                    expected_passes, menu_writes, random_menu, slot_items)
from menu.top.menu_tb import MenuBench

CONFIG_NAMES = [name for name in REG
                if name.rstrip("0123456789") in ("FINAL_MASK", "VETO_MASK", "SUM", "CUT_CTRL",
                                                 "CUT_PT", "CUT_ETA", "PAIR_CTRL", "PAIR_DETA",
                                                 "PAIR_DPHI", "PAIR_DR2_MIN", "PAIR_DR2_MAX",
                                                 "PAIR_MASS_MIN", "PAIR_MASS_MAX", "ALGO_TRUE",
                                                 "ALGO_FALSE", "PRESCALE")]


def rise_bounds(result, episode):
    """Edges X + 1 and X + 3 of an episode, X the later of the MODE = 0 edge and the final stage
    of the last run-mode event that opened before it."""
    finals = [event.c + FINAL_OFFSET for event in result.events
              if event.run_mode and event.h <= episode.mode_edge and event.c is not None]
    base = max([episode.mode_edge, *finals])
    return base + 1, base + CONFIG_BOUND


async def refused_configuration(bench, rng, count=4):
    """Writes of configuration registers that must end with PSLVERR, and reads of them, which
    must not. The model checks the answers."""
    for _ in range(count):
        name = rng.choice(CONFIG_NAMES)
        transfer = await bench.access(REG[name], write=True, data=rng.getrandbits(32))
        assert transfer.pslverr == 1, f"write of {name} accepted at edge {transfer.access}"
        transfer = await bench.access(REG[name])
        assert transfer.pslverr == 0, f"read of {name} refused at edge {transfer.access}"


@cocotb.test()
async def mode_write_at_header(dut):
    """MODE = 1 and MODE = 0 taking effect one edge before a header, at its edge and one edge
    after it. The header takes the mode that stood before its edge, and a MODE = 1 write at the
    header's edge marks the next run-mode header, also when MODE is 1 already."""
    rng = random.Random(4031)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=30000)
    menu = always_firing(random_menu(rng, source), (1, 2, 3))
    await bench.load(menu, mode=False)

    expected = []                 # (run mode, restart) of every record
    for offset in (-1, 0, 1, -1, 0, 1):
        # MODE = 1 around the header of the first event, then a second event in run mode
        first, second = source.complete(), source.complete()
        items = slot_items(first, rng, len(first) + 6, "first") + second
        start = bench.next_edge() + 4
        player = bench.play_soon(items, start)
        transfer = await bench.access(REG["CONTROL"], write=True, data=1, setup=start + offset - 1)
        assert transfer.access == start + offset
        await player
        expected += [(1, 1), (1, 0)] if offset < 0 else [(0, 0), (1, 1)]

        # MODE = 0 around the header of a third event
        words = source.complete()
        start = bench.next_edge() + 4
        player = bench.play_soon(words, start)
        transfer = await bench.access(REG["CONTROL"], write=True, data=0, setup=start + offset - 1)
        assert transfer.access == start + offset
        await player
        expected.append((0, 0) if offset < 0 else (1, 0))
        await bench.poll_config_active()

    # MODE = 1 again in run mode, one edge before a header and at its edge
    await bench.access(REG["CONTROL"], write=True, data=1)
    await bench.play(source.complete())
    expected.append((1, 1))
    for offset in (-1, 0, -1, 0):
        first, second = source.complete(), source.complete()
        start = bench.next_edge() + 4
        player = bench.play_soon(first + second, start)
        transfer = await bench.access(REG["CONTROL"], write=True, data=1, setup=start + offset - 1)
        assert transfer.access == start + offset
        await player
        expected += [(1, 1), (1, 0)] if offset < 0 else [(1, 0), (1, 1)]

    # A restart armed by an earlier write still marks a run-mode header at whose edge, or one
    # edge after it, MODE = 1 is written again, and that write marks the next header.
    for offset in (0, 1, 0, 1):
        await bench.access(REG["CONTROL"], write=True, data=1)
        first, second = source.complete(), source.complete()
        start = bench.next_edge() + 4
        player = bench.play_soon(first + second, start)
        transfer = await bench.access(REG["CONTROL"], write=True, data=1, setup=start + offset - 1)
        assert transfer.access == start + offset
        await player
        expected += [(1, 1), (1, 1)]

    # MODE = 1 one edge after a run-mode header with no restart armed marks the next header
    for _ in range(2):
        first, second = source.complete(), source.complete()
        start = bench.next_edge() + 4
        player = bench.play_soon(first + second, start)
        transfer = await bench.access(REG["CONTROL"], write=True, data=1, setup=start)
        assert transfer.access == start + 1
        await player
        expected += [(1, 0), (1, 1)]

    result = await bench.finish()
    seen = [(1 - fields["config_mode"], fields["restart"]) for fields in bench.decoded()]
    assert seen == expected, f"run mode and restart of the records {seen}, expected {expected}"
    assert len(result.complete_events()) == len(expected)


@cocotb.test()
async def configuration_refused_until_active(dut):
    """MODE = 0 with run-mode events open: configuration writes end with PSLVERR until
    CONFIG_ACTIVE is read as set, which happens within X + 1 to X + 3. Reads of configuration
    registers are answered at any time."""
    rng = random.Random(4032)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=60000)
    await bench.load(random_menu(rng, source))

    for case in range(8):
        # Events in flight, one of them open at the write, some closed by the timeout
        items = []
        for _ in range(rng.randint(1, 3)):
            items += slot_items(source.complete(), rng, header="first")
        if case % 3 == 2:
            items += [(word, 0) for word in source.event(rng.randint(0, 4), 1)] + [None] * SLOT
        start = bench.next_edge() + 2
        player = bench.play_soon(items, start)
        await bench.access(REG["CONTROL"], write=True, data=0,
                           setup=start + rng.randint(0, len(items) - 1))

        # Writes until one is accepted, on back-to-back transfers in half of the cases so that
        # one of them falls in the rise window, else with STATUS and register reads between
        accepted = None
        for attempt in range(200):
            name = rng.choice(CONFIG_NAMES)
            transfer = await bench.access(REG[name], write=True, data=rng.getrandbits(32))
            if not transfer.pslverr:
                accepted = transfer.access
                break
            if case % 2:
                await bench.access(REG["STATUS"])
                await bench.access(REG[name])
        assert accepted is not None, "configuration writes still refused 600 edges after MODE = 0"
        await player
        await bench.poll_config_active()
        await bench.load(random_menu(rng, source))

    result = await bench.finish()
    for episode in result.episodes:
        low, high = rise_bounds(result, episode)
        assert episode.rise is not None and low <= episode.rise <= high, \
            f"CONFIG_ACTIVE rose at edge {episode.rise}, window {low} to {high}"


@cocotb.test()
async def refused_in_run_mode(dut):
    """Every configuration register is refused in run mode and read back unchanged, also on the
    transfer right after the MODE = 1 write."""
    rng = random.Random(4033)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=20000)
    menu = random_menu(rng, source)
    await bench.load(menu)
    await bench.access(REG["CONTROL"], write=True, data=1)
    await refused_configuration(bench, rng, 1)
    for name in CONFIG_NAMES:
        transfer = await bench.access(REG[name], write=True, data=rng.getrandbits(32))
        assert transfer.pslverr == 1, f"write of {name} accepted in run mode"
    values = dict(menu_writes(menu))
    for name in CONFIG_NAMES:
        seen = await bench.read(REG[name])
        assert seen == values[REG[name]], f"{name} reads 0x{seen:08x} after refused writes"
    await bench.play(source.complete())
    await bench.finish()


@cocotb.test()
async def prescale_restart(dut):
    """Every MODE = 1 write arms the restart: the first run-mode header after it carries the
    mark, and the prescale counters restart at that event's prescale stage, also when it is not
    evaluated. Events of the old run still in flight advance the counters as before."""
    rng = random.Random(4034)
    source = EventSource(rng)
    prescales = (1, 2, 3, 7, 5, 4)
    bench = await MenuBench.create(dut, budget=60000)
    await bench.load(always_firing(random_menu(rng, source), prescales))

    for case in range(10):
        items = []
        for _ in range(rng.randint(2, 9)):
            words = source.complete()
            if rng.random() < 0.2:
                words[-1] = (words[-1][0] ^ 1, 1)
            items += slot_items(words, rng, header="first")
        start = bench.next_edge() + 2
        player = bench.play_soon(items, start)
        if case % 3 == 0:
            # MODE = 1 again while in run mode, with events in flight
            await bench.access(REG["CONTROL"], write=True, data=1,
                               setup=start + rng.randint(0, len(items) - 1))
            await player
        elif case % 3 == 1:
            await player
            await bench.to_configuration()
            await bench.access(REG["CONTROL"], write=True, data=1)
        else:
            # The next event's header comes right after the write. That event carries the mark
            # and restarts the counters also with a CRC fault or without a trailer.
            await player
            words = source.complete()
            if case == 2:
                words[-1] = (words[-1][0] ^ 1, 1)
            elif case == 5:
                words = words[:-1]
            start = bench.next_edge() + 3
            player = bench.play_soon(words, start)
            await bench.access(REG["CONTROL"], write=True, data=1, setup=start - 2)
            await player
    await bench.play(slot_items(source.complete(), rng, header="first"))

    await bench.finish()
    records = bench.decoded()
    marks = sum(fields["restart"] for fields in records)
    # The load's own MODE = 1 write marks the first event
    assert marks == 11, f"{marks} records with the restart mark, 11 MODE = 1 writes"
    for a, prescale in enumerate(prescales):
        seen = [fields["passed"] >> a & 1 for fields in records]
        want = expected_passes(records, prescale)
        assert seen == want, f"algorithm {a} with prescale {prescale}: passed {seen}, expected {want}"
    bench.log.info("%d records, %d evaluated, %d restarts", len(records),
                   sum(fields["evaluated"] for fields in records), marks)


@cocotb.test()
async def configuration_mode_events(dut):
    """Events in configuration mode, clean and faulty: their records carry the configuration
    flag, nothing fired or passed, and no rate or prescale counter moves."""
    rng = random.Random(4035)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=30000)
    await bench.load(always_firing(random_menu(rng, source), (1, 3)), mode=False)

    items = []
    for case in range(40):
        words = source.complete()
        if case % 5 == 1:
            words[-1] = (words[-1][0] ^ 1 << 33, 1)
        if case % 5 == 2:
            words = words[:-1]
        items += slot_items(words, rng, header="first")
    await bench.play(items)
    await bench.play([None] * 40)
    await bench.latch()
    rates = await bench.read_rates()
    assert not any(rates), f"rate copies after configuration-mode events: {rates}"

    # The first run-mode events count from a restart
    await bench.access(REG["CONTROL"], write=True, data=1)
    for _ in range(6):
        await bench.play(slot_items(source.complete(), rng, header="first"))
    await bench.finish()
    records = bench.decoded()
    for fields in records[:40]:
        assert fields["config_mode"] and not fields["fired"] and not fields["passed"] \
            and not fields["evaluated"] and not fields["accept"], f"record {fields}"
    passes = [fields["passed"] >> 1 & 1 for fields in records[40:]]
    assert passes == [0, 0, 1, 0, 0, 1], f"prescale 3 after configuration mode: {passes}"


@cocotb.test()
async def mode_zero_then_one(dut):
    """MODE = 0 and then MODE = 1 before CONFIG_ACTIVE rises: CONFIG_ACTIVE stays clear, the old
    run's events advance the prescale counters, and the first event after the second write
    restarts them."""
    rng = random.Random(4036)
    source = EventSource(rng)
    prescales = (2, 3, 7)
    bench = await MenuBench.create(dut, budget=40000)
    await bench.load(always_firing(random_menu(rng, source), prescales))

    for case in range(8):
        items = []
        for _ in range(rng.randint(1, 4)):
            items += source.complete(rng.randint(0, 4), rng.randint(0, 2))
        start = bench.next_edge() + 2
        player = bench.play_soon(items + [None] * 4 + source.complete(), start)
        first = start + rng.randint(0, len(items))
        await bench.access(REG["CONTROL"], write=True, data=0, setup=first - 1)
        await bench.access(REG["CONTROL"], write=True, data=1)
        for _ in range(10):
            transfer = await bench.access(REG["STATUS"])
            assert transfer.prdata & 1 == 0, f"CONFIG_ACTIVE set in run mode at edge {transfer.access}"
        await refused_configuration(bench, rng, 2)
        await player
        await bench.play([None] * rng.randint(0, 30))

    result = await bench.finish()
    records = bench.decoded()
    for a, prescale in enumerate(prescales):
        seen = [fields["passed"] >> a & 1 for fields in records]
        assert seen == expected_passes(records, prescale), f"algorithm {a}, prescale {prescale}"
    assert all(episode.rise is None for episode in result.episodes)


@cocotb.test()
async def config_active_bound(dut):
    """CONFIG_ACTIVE read on every transfer after MODE = 0: with no event, behind an event
    closed by its trailer and behind one closed by the timeout at age 72."""
    rng = random.Random(4037)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=20000)
    await bench.load(random_menu(rng, source))

    # NO EVENT, THEN MODE = 0 AGAIN, WHICH CHANGES NOTHING
    await bench.access(REG["CONTROL"], write=True, data=0)
    await bench.poll_config_active()
    await bench.access(REG["CONTROL"], write=True, data=0)
    transfer = await bench.access(REG["STATUS"])
    assert transfer.prdata & 1, f"CONFIG_ACTIVE clear after a second MODE = 0 at edge {transfer.access}"
    await bench.access(REG["CONTROL"], write=True, data=1)

    # MODE = 1 AT THE END OF THE RISE WINDOW, WHICH CLEARS CONFIG_ACTIVE ALSO IF IT ROSE THERE
    for _ in range(3):
        await bench.access(REG["CONTROL"], write=True, data=0)
        await bench.access(REG["CONTROL"], write=True, data=1)
        transfer = await bench.access(REG["STATUS"])
        assert transfer.prdata & 1 == 0, f"CONFIG_ACTIVE set after MODE = 1 at edge {transfer.access}"

    # CLOSED BY ITS TRAILER, WITH THE WRITE BEFORE THE CLOSE
    words = source.full()
    start = bench.next_edge() + 2
    player = bench.play_soon(words, start)
    await bench.access(REG["CONTROL"], write=True, data=0, setup=start + 10)
    rise = await bench.poll_config_active()
    assert rise > start + len(words) - 1 + FINAL_OFFSET, f"CONFIG_ACTIVE read set at edge {rise}"
    await player
    await bench.access(REG["CONTROL"], write=True, data=1)

    # CLOSED BY THE TIMEOUT
    items = [(word, 0) for word in source.event(3, 2)]
    start = bench.next_edge() + 2
    player = bench.play_soon(items, start)
    await bench.access(REG["CONTROL"], write=True, data=0, setup=start + 5)
    rise = await bench.poll_config_active(limit=80)
    assert rise > start + TIMEOUT_AGE + FINAL_OFFSET, f"CONFIG_ACTIVE read set at edge {rise}"
    await player

    result = await bench.finish()
    for episode in result.episodes:
        low, high = rise_bounds(result, episode)
        assert episode.ended is not None or low <= episode.rise <= high, \
            f"CONFIG_ACTIVE rose at edge {episode.rise}, window {low} to {high}"
    bench.log.info("CONFIG_ACTIVE rises: %s", [(e.mode_edge, e.rise) for e in result.episodes])


@cocotb.test()
async def configuration_races_the_last_event(dut):
    """Configuration writes tried on every transfer from MODE = 0 on, each of which would change
    the decision of an event that fires every algorithm. The first one accepted comes after the
    last run-mode event's final stage, so its record still has the old values, also when the
    event closes right before the write or after it."""
    rng = random.Random(4038)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=60000)
    menu = always_firing(random_menu(rng, source), (1,) * 32)
    menu.final_mask, menu.veto_mask = 0xFFFFFFFF, 0
    await bench.load(menu)

    races = [("FINAL_MASK", 0), ("VETO_MASK", 0xFFFFFFFF), ("PRESCALE0", 0), ("ALGO_TRUE1", 0),
             ("ALGO_FALSE2", 1 << 15), ("CUT_CTRL15", 1 << 8)]
    for case in range(12):
        words = source.complete(rng.randint(0, 12), rng.randint(0, 8))
        start = bench.next_edge() + 2
        player = bench.play_soon(words, start)
        write_edge = max(start + 1, start + len(words) - 1 + rng.choice((-4, -1, 0, 1, 3)))
        await bench.access(REG["CONTROL"], write=True, data=0, setup=write_edge - 1)
        name, value = races[case % len(races)]
        for attempt in range(40):
            transfer = await bench.access(REG[name], write=True, data=value)
            if not transfer.pslverr:
                break
        assert not transfer.pslverr, f"writes of {name} refused long after the event closed"
        await player
        await bench.poll_config_active()
        await bench.load(menu)

    await bench.finish()
    for fields in bench.decoded():
        assert fields["fired"] == 0xFFFFFFFF and fields["passed"] == 0xFFFFFFFF and fields["accept"], \
            f"record of edge {fields['edge']} decided with a value written after MODE = 0"
