import random

import cocotb
from rjec_model.words import jet_word as engine_jet_word

from menu.model.kinematics import COND_PAIR_LSB, cut_passes
from menu.model.reference import COUNT_OFFSET, RATE_EVALUATED
from menu.top.menu_stimulus import (JET, NUM_CUTS, REG, TAU, TIMEOUT_AGE, Algo, Cut, EventSource,
                                    Menu, PairCond, always_firing, event_words, expected_passes,
                                    kept_objects, random_menu, slot_items, tau_word)
from menu.top.menu_tb import MenuBench

HARD, SOFT = 400, 20              # pt limits of the hard and soft objects of M3


def bits_of(records, count):
    return [fields["fired"] & ((1 << count) - 1) for fields in records]


# M1
def quality_menu(rng):
    """Cuts on quality patterns, some with a pt or eta limit as well, each a multiplicity
    condition with N = 1, and algorithm k firing on cut k and algorithm 16 + k on its absence."""
    menu = Menu()
    patterns = [(0, 0), (0xFF, 0xFF), (0xFF, 0), (0x01, 0x01), (0x80, 0x00), (0xF0, 0xA0),
                (0x0F, 0x05), (0x3C, 0x14), (0xFF, 0x5A), (0x81, 0x81), (0x02, 0x00),
                (0x07, 0x07), (0xE0, 0x20), (0x55, 0x55), (0x00, 0x01), (0x18, 0x08)]
    for k, (mask, value) in enumerate(patterns):
        menu.cuts[k] = Cut(object_type=TAU if k % 4 == 3 else JET, pt_min=rng.choice((0, 0, 30)),
                           eta_max=rng.choice((2047, 2047, 600)), quality_mask=mask,
                           quality_value=value, multiplicity=1)
        menu.algos[k] = Algo(1 << k, 0, 1)
        menu.algos[16 + k] = Algo(0, 1 << k, 1)
    menu.final_mask = 0xFFFF
    return menu


@cocotb.test()
async def m1_engine_jet_words(dut):
    """Jets built by the calibration engine's own encoder, with area and quality set, and taus in
    the same layout. One object per event, so that every cut's fired bit is that cut's decision
    on the object, which is checked against the model's cut."""
    rng = random.Random(4081)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=40000)
    menu = quality_menu(rng)
    await bench.load(menu)

    items, objects = [], []
    for case in range(480):
        cut = menu.cuts[case % NUM_CUTS]
        draw = rng.random()
        masked = [b for b in range(8) if cut.quality_mask >> b & 1]
        if draw < 0.4:
            quality = cut.quality_value & cut.quality_mask | rng.getrandbits(8) & ~cut.quality_mask
        elif draw < 0.8 and masked:
            quality = cut.quality_value ^ 1 << rng.choice(masked)
        else:
            quality = rng.getrandbits(8)
        pt = rng.choice((0, 29, 30, 31, rng.randrange(0x10000), 0xFFFF))
        eta = rng.choice((600, -600, 601, -601, rng.randint(-1024, 1023)))
        area = rng.randint(1, 0xFF)
        if rng.random() < 0.75:
            word = engine_jet_word(pt, eta, rng.randrange(1024), area, quality)
        else:
            word = tau_word(pt, eta, rng.randrange(1024), quality, area)
        body = [word] + ([source.sums()] if rng.random() < 0.3 else [])
        words = event_words(source.head(), body)
        items += slot_items(words, rng, len(words) + rng.randint(0, 4), "first")
        objects.append(kept_objects([word])[0][0])
    await bench.play(items)
    await bench.finish()

    wrong = []
    for fields, obj in zip(bench.decoded(), objects):
        want = sum(cut_passes(cut, obj) << k for k, cut in enumerate(menu.cuts))
        want |= (~want & 0xFFFF) << 16
        if fields["fired"] != want:
            wrong.append(f"edge {fields['edge']}: {obj} fired 0x{fields['fired']:08x}, cuts give "
                         f"0x{want:08x}")
    assert len(objects) == len(bench.records) and not wrong, \
        f"{len(wrong)} objects decided unlike the cuts, first {wrong[0] if wrong else None}"
    passes = [sum(fields["fired"] >> k & 1 for fields in bench.decoded()) for k in range(NUM_CUTS)]
    bench.log.info("objects passing each cut: %s", passes)


# M2
@cocotb.test()
async def m2_timeout_close(dut):
    """Events still open at age 72 with a header at h + 72, which closes the event with priority,
    or at h + 73, one edge after the timeout close. Some events end with an object at h + 71, and
    timeouts follow each other."""
    rng = random.Random(4082)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=40000)
    await bench.load(random_menu(rng, source))

    items = []
    for case in range(40):
        words = [(word, 0) for word in source.event()]
        if case % 3 == 0:
            # Last object on the edge before the close
            pad = TIMEOUT_AGE - len(words)
            items += words[:1] + [None] * pad + words[1:]
        else:
            items += slot_items(words, rng, TIMEOUT_AGE, "first")
        if case % 2:
            items.append(None)
        if case % 5 == 4:
            items += slot_items(source.complete(), rng, header="first")
    await bench.play(items)
    result = await bench.finish()

    opened = [event for event in result.events if event.missing_trailer]
    assert len(opened) == 40 and all(event.c == event.h + TIMEOUT_AGE for event in opened), \
        f"closes {[event.c - event.h for event in opened]}"
    by_header = sum(event.close_reason == "header" for event in opened)
    assert by_header and by_header < 40
    assert bench.final_counters[1] == 40
    bench.log.info("%d events closed at h + 72, %d of them by a header there", len(opened), by_header)


# M3
def leak_menu():
    """Hard jets pass cut 0 (N = 2), cut 2 (N = 0) and cut 3 (N = 1), hard taus pass cut 1.
    Pair 0 is a hard tau next to a hard jet, pair 1 two hard jets with a mass window."""
    menu = Menu()
    menu.cuts[0] = Cut(JET, HARD, 2047, 0, 0, 2)
    menu.cuts[1] = Cut(TAU, HARD, 2047, 0, 0, 1)
    menu.cuts[2] = Cut(JET, HARD, 2047, 0, 0, 0)
    menu.cuts[3] = Cut(JET, HARD, 2047, 0, 0, 1)
    menu.pairs[0] = PairCond(1, 2, deta=True, dphi=True, deta_min=0, deta_max=20, dphi_min=0,
                             dphi_max=20)
    menu.pairs[1] = PairCond(2, 2, mass=True, mass_min=0, mass_max=0xFFFFFFFF)
    menu.algos[0] = Algo(1 << 0, 0, 1)
    menu.algos[1] = Algo(1 << COND_PAIR_LSB, 0, 1)
    menu.algos[2] = Algo(1 << 3, 0, 1)
    menu.algos[3] = Algo(1 << (COND_PAIR_LSB + 1), 0, 1)
    menu.algos[4] = Algo(0, 1 << 3, 1)
    menu.final_mask = 0x1F
    return menu


def leak_pair(source, rng, close):
    """Items of event A, whose last object is a hard jet X on the edge before A's close, and of
    event B, which holds a hard tau next to X and no hard jet. Returns the items and the fired
    bits of both."""
    eta, phi = rng.randint(-800, 800), rng.randrange(1024)
    near = (eta + rng.randint(-10, 10), (phi + rng.randint(-10, 10)) % 1024)
    hard_first = source.object(JET, pt=HARD + rng.randint(0, 400), eta=rng.randint(-1000, 1000),
                               phi=rng.randrange(1024))
    last = source.object(JET, pt=HARD + rng.randint(0, 400), eta=eta, phi=phi)
    soft = [source.object(JET, pt=rng.randint(0, SOFT)) for _ in range(rng.randint(0, 3))]
    a_body = soft + [hard_first] + [source.object(JET, pt=rng.randint(0, SOFT))] + [last]
    a_items = event_words(source.head(), a_body)
    if close == "header":
        a_items.pop()
    tau = source.object(TAU, pt=HARD + rng.randint(0, 100), eta=near[0], phi=near[1])
    b_body = [tau] + [source.object(JET, pt=rng.randint(0, SOFT)) for _ in range(rng.randint(0, 3))]
    b_words = event_words(source.head(), b_body)
    gap = [None] if close == "trailer_gap" else []
    return a_items + gap + b_words, (0b01101, 0b10000)


@cocotb.test()
async def m3_last_object_leak(dut):
    """Events back to back whose last object comes on the edge before the close, by the trailer
    and by the next header. The next event's pair and multiplicity conditions would fire if that
    object leaked into it, and the first event's would not if it were lost."""
    rng = random.Random(4083)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=20000)
    await bench.load(leak_menu())

    items, expected = [], []
    for case in range(60):
        close = ("trailer", "header", "trailer_gap")[case % 3]
        pair, fired = leak_pair(source, rng, close)
        items += pair
        expected += list(fired)
        items += [None] * rng.choice((0, 0, 1, 5))
    await bench.play(items)
    await bench.finish()

    seen = bits_of(bench.decoded(), 5)
    assert len(seen) == len(expected), f"{len(seen)} records, {len(expected)} events"
    wrong = [k for k, (a, b) in enumerate(zip(seen, expected)) if a != b]
    assert not wrong, f"{len(wrong)} records with other fired bits, first record {wrong[0]}: " \
                      f"0b{seen[wrong[0]]:05b}, expected 0b{expected[wrong[0]]:05b}"


# M4
@cocotb.test()
async def m4_latch_at_counting_edge(dut):
    """LATCH at an event's counting edge c + 20 and one edge either side, alone and between the
    counting edges of two events two edges apart. The copies read after it and after the next
    latch place the event in the interval of its counting edge."""
    rng = random.Random(4084)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=40000)
    await bench.load(always_firing(random_menu(rng, source), (1, 2, 3)))

    for case in range(12):
        offset = (-1, 0, 1)[case % 3]
        await bench.latch()
        start = bench.next_edge() + 3
        if case < 6:
            words = source.complete(rng.randint(0, 4), rng.randint(0, 2))
            counting = [start + len(words) - 1 + COUNT_OFFSET]
        else:
            first, second = source.complete(0, 0, False), source.complete(0, 0, False)
            words = first + second
            counting = [start + 1 + COUNT_OFFSET, start + 3 + COUNT_OFFSET]
        player = bench.play_soon(words, start)
        target = counting[-1] + offset
        latched = await bench.latch(setup=target - 1)
        assert latched == target
        await player
        copies = await bench.read_rates()
        await bench.latch()
        rest = await bench.read_rates()
        before = sum(edge < target for edge in counting)
        assert copies[RATE_EVALUATED] == before and rest[RATE_EVALUATED] == len(counting) - before, \
            f"latch at counting edge {offset:+d}: evaluated copies {copies[RATE_EVALUATED]} then " \
            f"{rest[RATE_EVALUATED]}, expected {before} then {len(counting) - before}"
        assert copies[0] + rest[0] == len(counting)
    await bench.finish()


# M5
@cocotb.test()
async def m5_mode_quick_succession(dut):
    """MODE = 0 and then MODE = 1 three to 30 edges later with events in flight, and the second
    write also at a header's edge. Algorithms with prescales 1, 2 and 3 fire on every event, so
    every passed bit follows from the restart marks and the events of the old run still in
    flight."""
    rng = random.Random(4085)
    source = EventSource(rng)
    prescales = (1, 2, 3)
    bench = await MenuBench.create(dut, budget=60000)
    await bench.load(always_firing(random_menu(rng, source), prescales))

    writes = 1
    for case in range(24):
        items, headers = [], []
        for _ in range(rng.randint(6, 14)):
            words = source.complete(rng.randint(0, 3), rng.randint(0, 2), rng.random() < 0.5)
            headers.append(len(items))
            items += words + [None] * rng.choice((0, 0, 1, 3))
        # Both writes come before the last header, so that every MODE = 1 write marks a header
        # of its own traffic. Gaps stay below the earliest rise of CONFIG_ACTIVE.
        start = bench.next_edge() + 2
        player = bench.play_soon(items, start)
        gap = rng.choice((3, 3, 4, 5, 8, 13))
        first = start + rng.randint(0, headers[-1] - gap - 1)
        second = first + gap
        if case % 4 == 3:
            # The second write at a header's edge: that header still takes MODE = 0
            later = [start + h for h in headers if first + 3 <= start + h < start + headers[-1]]
            second = later[0] if later else second
        await bench.access(REG["CONTROL"], write=True, data=0, setup=first - 1)
        transfer = await bench.access(REG["CONTROL"], write=True, data=1, setup=second - 1)
        assert transfer.access == second
        writes += 1
        await player
        await bench.play([None] * rng.choice((0, 2, 20)))

    await bench.play(source.complete())
    result = await bench.finish()
    records = bench.decoded()
    marks = sum(fields["restart"] for fields in records)
    assert marks == writes, f"{marks} restart marks for {writes} MODE = 1 writes"
    for a, prescale in enumerate(prescales):
        seen = [fields["passed"] >> a & 1 for fields in records]
        want = expected_passes(records, prescale)
        wrong = [k for k, (x, y) in enumerate(zip(seen, want)) if x != y]
        assert not wrong, f"algorithm {a} with prescale {prescale}: {len(wrong)} passed bits " \
                          f"differ, first at edge {records[wrong[0]]['edge']}"
    configuration = sum(fields["config_mode"] for fields in records)
    assert configuration, "no event fell between the two writes"
    assert all(episode.rise is None for episode in result.episodes)
    bench.log.info("%d records, %d in configuration mode between the writes, %d restarts",
                   len(records), configuration, marks)
