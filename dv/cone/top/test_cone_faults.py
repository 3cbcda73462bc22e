import random

import cocotb

from cone.top.cone_stimulus import (CANDIDATE, TAU_END, EventSource, candidate, crc32,
                                    event_words, header, idle, place, trailer)
from cone.top.cone_tb import REG, ConeBench, split_records

STRAY, MISSING, OVER_LENGTH, LENGTH, CRC, OVERRUN = range(6)


def malformed(rng):
    """Every kind of malformed word, as (tdata, tlast)."""
    return [
        (0x0000_0000_0000_1234, 0),
        (0x0000_0000_0000_0000, 1),
        (candidate(10, eta=3, phi=4) | 1 << 58, 0),
        (candidate(10, eta=3, phi=4) | 1 << 61, 0),
        (CANDIDATE.pack(pt=11, pid=5), 0),
        (CANDIDATE.pack(pt=12, pid=6), 0),
        (CANDIDATE.pack(pt=13, pid=7), 0),
        (candidate(14, eta=1, phi=1), 1),
        (header(bx=1, number=2) | 1 << 56, 0),
        (header(bx=1, number=2) | 1 << 61, 0),
        (header(bx=1, number=2), 1),
        (trailer(0, 0) | 1 << 39, 1),
        (trailer(0, 0) | 1 << 61, 1),
        (trailer(3, rng.getrandbits(32)), 0),
    ]


def end_words(bench):
    return [TAU_END.unpack(record[-1][1]) for record in split_records(bench.tau_words)]


def counts(**values):
    names = ("stray", "missing", "over_length", "length", "crc", "overrun")
    return [values.get(name, 0) for name in names]


@cocotb.test()
async def fault_classes(dut):
    rng = random.Random(1041)
    source = EventSource(rng)
    bench = await ConeBench.create(dut, budget=6000)
    bad = malformed(rng)
    expected_flags = []

    # OUTSIDE AN EVENT
    outside = bad + [(candidate(30, eta=5, phi=5), 0), (trailer(0, 0), 1)]
    items = place(outside, rng)
    stray = len(outside)

    # ONE FAULT PER EVENT
    def add(words, flags):
        nonlocal items
        items += place(words, rng)
        expected_flags.append(flags)

    add(source.event(10, count=11), "length")
    add(source.event(10, crc=rng.getrandbits(32)), "crc")
    add(source.event(66), "over_length")
    inside = [(n + 1, word, last) for n, (word, last) in enumerate(bad)]
    add(source.event(20, extra=inside), "")
    stray += len(bad)

    # FAULTS TOGETHER
    add(source.event(12, count=3, crc=0), "length crc")
    add(source.event(68, count=64, crc=0), "over_length length crc")
    add(source.event(70, count=70), "over_length")
    head = source.head()
    body = [candidate(20, eta=n, phi=n) for n in range(8)]
    words = [(head, 0), (0x1, 0)] + [(word, 0) for word in body] + [(trailer(8, crc32([head] + body)), 1)]
    add(words, "crc")
    stray += 1

    await bench.play(items)
    await bench.finish()

    seen = [" ".join(name for name in ("over_length", "length_flag", "crc_flag") if end[name])
            .replace("_flag", "") for end in end_words(bench)]
    assert seen == expected_flags, f"END flags {seen}, expected {expected_flags}"
    assert bench.final_counters == counts(stray=stray, over_length=3, length=3, crc=4), bench.final_counters


@cocotb.test()
async def missing_trailer_and_timeout(dut):
    rng = random.Random(1042)
    source = EventSource(rng)
    bench = await ConeBench.create(dut, budget=6000)
    start = bench.next_edge() + 4
    schedule = []

    def at(offset, words):
        schedule.append((start + offset, words))

    # MISSING TRAILER FOLLOWED AT ONCE BY A GOOD HEADER
    first = source.event(6)[:-1]
    at(0, first + source.event(5))

    # AGE 72: TRAILER, HEADER, PLAIN WORD, MALFORMED WORD, NOTHING
    window = 200
    body = source.event(4)
    at(1 * window, body[:-1] + idle(72 - len(body) + 1) + body[-1:])
    at(2 * window, body[:-1] + idle(72 - len(body) + 1) + source.event(3))
    at(3 * window, body[:-1] + idle(72 - len(body) + 1) + [(candidate(9), 0)])
    at(4 * window, body[:-1] + idle(72 - len(body) + 1) + [(0x5, 0)])
    at(5 * window, body[:-1] + idle(72 - len(body) + 2) + body[-1:])

    # AGE 71
    at(6 * window, body[:-1] + idle(71 - len(body) + 1) + body[-1:])

    # OVER-LENGTH EVENT WITHOUT A TRAILER
    at(7 * window, source.event(68)[:-1])

    for edge, items in schedule:
        await bench.play(items, start=edge)
    result = await bench.finish()

    headers = [event["t_h"] for event in result.events]
    assert headers[2] == start + window and result.events[2]["complete"]
    closes = [(event["close_edge"] - event["t_h"], event["complete"]) for event in result.events[2:]]
    bench.log.info("close ages of the timeout events: %s", closes)
    assert bench.final_counters == counts(stray=3, missing=6, over_length=1), bench.final_counters


@cocotb.test()
async def more_than_64(dut):
    rng = random.Random(1043)
    source = EventSource(rng)
    bench = await ConeBench.create(dut, budget=3000)
    await bench.write(REG["JET_RADIUS2"], 0xFFFF)

    # DISTINCT PT, ONE CONE
    pts = list(range(1, 71))
    rng.shuffle(pts)
    distinct = event_words(source.head(), [candidate(pt, eta=pt % 7, phi=pt % 5) for pt in pts])

    # EQUAL PT, EARLIER ARRIVALS KEPT
    equal = event_words(source.head(), [candidate(50, eta=n % 9, phi=n % 11, pid=n % 5) for n in range(70)])

    await bench.play(place(distinct, offset=0) + place(equal, offset=0))
    await bench.finish()

    jets = split_records(bench.jet_words)
    jet = jets[0][1][1]
    assert (jet & 0xFFFF, jet >> 45 & 0x7F) == (sum(range(7, 71)), 64), f"jet word 0x{jet:016x}"
    ends = end_words(bench)
    assert [(end["received"], end["over_length"]) for end in ends] == [(70, 1), (70, 1)]
    assert bench.final_counters == counts(over_length=2), bench.final_counters


def tiny(source):
    """An event with no candidate, two words long."""
    return source.event(0)


@cocotb.test()
async def overrun_blocked_and_busy(dut):
    rng = random.Random(1044)
    source = EventSource(rng)
    bench = await ConeBench.create(dut, budget=4000)

    # EVENT HELD WHILE THE NEXT EVENT'S CANDIDATES ARRIVE
    start = bench.next_edge() + 2
    items = tiny(source) + tiny(source) + source.event(6)
    await bench.play(items, start=start)

    # EVENT CLOSING WHILE ONE IS HELD
    start = bench.next_edge() + 300
    items = tiny(source) + tiny(source) + tiny(source)
    await bench.play(items, start=start)

    # RECOVERY
    await bench.play(source.event(10), start=bench.next_edge() + 300)
    result = await bench.finish()

    fates = [(event["fate"], event["overrun_reason"]) for event in result.events]
    bench.log.info("fates: %s", fates)
    overruns = [end["overrun"] for end in end_words(bench)]
    assert overruns == [0, 0, 1, 0, 0, 1, 0], overruns
    assert bench.final_counters == counts(overrun=2), bench.final_counters


@cocotb.test()
async def overrun_start_limit(dut):
    rng = random.Random(1045)
    source = EventSource(rng)
    bench = await ConeBench.create(dut, budget=4000)

    # The first event is handed off at start + 3 and the second is held until start + 69, so the
    # third waits for the hand-off at start + 135. Its age there is 135 - header offset.
    overruns = []
    for header_offset in (50, 60, 61):
        start = bench.next_edge() + 2
        third = source.event(6)
        items = tiny(source) + tiny(source) + idle(header_offset - 4)
        items += third[:1] + idle(67 - header_offset - 1) + third[1:]
        await bench.play(items, start=start)
        overruns.append(int(135 - header_offset > 74))
        await bench.cycles(300)
    result = await bench.finish()

    bench.log.info("hand-off ages: %s", [event["handoff_age"] for event in result.events])
    seen = [end["overrun"] for end in end_words(bench)]
    assert seen == [flag for overrun in overruns for flag in (0, 0, overrun)], seen
    assert bench.final_counters == counts(overrun=sum(overruns)), bench.final_counters


@cocotb.test()
async def overrun_queue_full(dut):
    rng = random.Random(1046)
    source = EventSource(rng)
    bench = await ConeBench.create(dut, budget=4000)

    # Eight two-word events back to back: the first is searched, the second held, the next two
    # overrun with a queue entry each and the last four find the queue full.
    items = []
    for _ in range(8):
        items += tiny(source)
    await bench.play(items)
    await bench.play(source.event(20), start=bench.next_edge() + 200)
    result = await bench.finish()

    bench.log.info("fates: %s", [(event["fate"], event["overrun_reason"]) for event in result.events])
    seen = [end["overrun"] for end in end_words(bench)]
    assert seen == [0, 0, 1, 1, 0], seen
    assert bench.final_counters == counts(overrun=6), bench.final_counters


@cocotb.test()
async def counter_clear(dut):
    rng = random.Random(1047)
    bench = await ConeBench.create(dut, budget=3000)
    stray = (candidate(5), 0)

    # CLEAR BEFORE, AT AND AFTER THE EDGE OF AN INCREMENT
    seen = []
    for shift in (2, 3, 4):
        edge = bench.next_edge() + 4
        player = bench.play_soon([stray], edge)
        await bench.access(REG["COUNTER_CLEAR"], write=True, data=0x1, setup=edge + shift - 1)
        await player
        seen.append(await bench.read(REG["COUNTER0"]))
    assert seen == [1, 1, 0], f"COUNTER0 after clears at t + 2, t + 3 and t + 4: {seen}"

    # CLEAR MASK
    source = EventSource(rng)
    await bench.play(place(source.event(5, crc=0), rng) + [stray, stray])
    await bench.drain(20)
    await bench.write(REG["COUNTER_CLEAR"], 1 << CRC)
    assert await bench.read_counters() == counts(stray=2)
    await bench.write(REG["COUNTER_CLEAR"], 0xFFFFFFC0)
    assert await bench.read_counters() == counts(stray=2)
    await bench.write(REG["COUNTER_CLEAR"], 0xFFFFFFFF)
    assert await bench.read_counters() == counts()
    await bench.finish()


def timeline(entries):
    """Items from (offset, words) entries, each word list starting at its offset."""
    items = []
    for offset, words in entries:
        if offset < len(items):
            raise ValueError(f"words at offset {offset} overlap earlier ones")
        items += [None] * (offset - len(items)) + list(words)
    return items


def spread(source, count, pt=20):
    """An event whose candidates are far apart, so that each makes its own jet."""
    return event_words(source.head(), [candidate(pt, eta=-600 + 150 * n, phi=100 * n) for n in range(count)])


@cocotb.test()
async def sorter_steps(dut):
    rng = random.Random(1048)
    source = EventSource(rng)
    bench = await ConeBench.create(dut, budget=6000)
    expected_overrun = []

    # In every block the first event is handed off at +3 and the second, closing at +5, is held
    # until +69.
    async def block(entries, overruns):
        start = bench.next_edge() + 2
        await bench.play(timeline([(0, tiny(source)), (2, tiny(source))] + entries), start=start)
        expected_overrun.extend([0, 0] + overruns)
        await bench.cycles(300)

    # HAND-OFF IN STEP 1 AND A CLOSE AT THE SAME EDGE: THE CLOSING EVENT IS HELD
    late = tiny(source)
    await block([(62, late[:1]), (67, late[1:])], [0])

    # START-LIMIT OVERRUN IN STEP 1 AND A CLOSE AT THE SAME EDGE: THE CLOSING EVENT IS HANDED OFF
    third, fourth = source.event(4), tiny(source)
    await block([(50, third[:1]), (67, third[1:]), (74, fourth[:1]), (133, fourth[1:])], [1, 0])

    # THE SAME WITH A BLOCKED CANDIDATE: TWO OVERRUNS ADDED AT ONE EDGE
    third = source.event(4)
    fourth = event_words(source.head(), [candidate(30)])
    await block([(50, third[:1]), (67, third[1:]), (74, fourth[:2]), (133, fourth[2:])], [1, 1])

    # INCOMPLETE CLOSE WHILE AN EVENT IS HELD: THE HELD CELLS SURVIVE
    start = bench.next_edge() + 2
    held = spread(source, 3)
    dropped = source.event(2)[:-1]
    blocked = source.event(2)
    await bench.play(timeline([(0, tiny(source)), (2, held), (7, dropped), (10, blocked)]), start=start)
    expected_overrun.extend([0, 0, 1])
    await bench.cycles(300)

    # FULL QUEUE WITHOUT A HELD EVENT: THE SORTER IS EMPTIED
    start = bench.next_edge() + 2
    squeezed = spread(source, 5, pt=40)
    clean = spread(source, 2)
    entries = [(0, tiny(source)), (2, tiny(source)), (4, tiny(source)), (6, tiny(source)),
               (70, squeezed), (160, clean)]
    await bench.play(timeline(entries), start=start)
    expected_overrun.extend([0, 0, 1, 1, 0])
    result = await bench.finish()

    bench.log.info("fates: %s", [(event["fate"], event["overrun_reason"], event["handoff_age"])
                                 for event in result.events])
    ends = end_words(bench)
    assert [end["overrun"] for end in ends] == expected_overrun, [end["overrun"] for end in ends]
    assert ends[12]["jets"] == 3, "cells of the held event lost"
    assert (ends[-1]["jets"], ends[-1]["received"]) == (2, 2)
    assert bench.final_counters == counts(missing=1, overrun=7), bench.final_counters


@cocotb.test()
async def queue_release_and_freed_sorter(dut):
    rng = random.Random(1049)
    source = EventSource(rng)
    bench = await ConeBench.create(dut, budget=6000)
    expected_overrun = []
    expected_jets = []

    # The first event's entry is given back at +151, when the last word of its jet record leaves.
    # A close reaching the sorter at +151 takes it, one at +150 finds the queue full.
    for close in (151, 150):
        start = bench.next_edge() + 2
        late = spread(source, 2)
        entries = [(0, tiny(source)), (2, tiny(source)), (4, tiny(source)), (6, tiny(source)),
                   (close - 2 - len(late) + 1, late)]
        await bench.play(timeline(entries), start=start)
        expected_overrun.extend([0, 0, 1, 1] + ([0] if close == 151 else []))
        expected_jets.extend([0, 0, 0, 0] + ([2] if close == 151 else []))
        await bench.cycles(300)

    # START-LIMIT DROP IN STEP 1 FREES THE SORTER FOR A CANDIDATE AT THE SAME EDGE
    start = bench.next_edge() + 2
    third = spread(source, 4, pt=25)
    fourth = spread(source, 3, pt=35)
    await bench.play(timeline([(0, tiny(source)), (2, tiny(source)), (50, third[:1]), (67, third[1:]),
                               (72, fourth[:1]), (133, fourth[1:])]), start=start)
    expected_overrun.extend([0, 0, 1, 0])
    expected_jets.extend([0, 0, 0, 3])
    result = await bench.finish()

    bench.log.info("fates: %s", [(event["fate"], event["overrun_reason"], event["handoff_edge"])
                                 for event in result.events])
    ends = end_words(bench)
    assert [end["overrun"] for end in ends] == expected_overrun, [end["overrun"] for end in ends]
    assert [end["jets"] for end in ends] == expected_jets, [end["jets"] for end in ends]
    assert bench.final_counters == counts(overrun=6), bench.final_counters
