import random
from collections import Counter

import cocotb

from menu.top.menu_stimulus import (FAULTS, JET, MAX_JETS, MAX_TAUS, MAX_WORDS, REG, SLOT, TAU,
                                    TIMEOUT_AGE, EventSource, classify, corrupt, crc32_words,
                                    event_words, malformed_object, random_menu, slot_items,
                                    stray_word, trailer_word)
from menu.top.menu_tb import MenuBench, counts

FAULT_DELAY = 3


class Plan:
    """Items to play and the counts they must raise."""

    def __init__(self, rng, source):
        self.rng = rng
        self.source = source
        self.items = []
        self.expected = Counter()
        self.clean = 0

    def add(self, items, **raised):
        self.items += items
        self.expected.update(raised)

    def clean_event(self, header=None):
        self.add(slot_items(self.source.complete(), self.rng, header=header))
        self.clean += 1

    def idle(self, count):
        self.items += [None] * count

    def counters(self):
        return counts(**self.expected)


def add_fault(plan, fault):
    """One event with the fault, placed so that it closes as the fault needs."""
    rng = plan.rng
    words, raised = corrupt(plan.source, fault)
    if fault == "missing_by_timeout":
        plan.add([words[0]] + [None] * rng.randint(0, 3) + words[1:], **raised)
        plan.idle(SLOT + rng.randint(0, 5))
    elif fault == "missing_by_header":
        plan.add(words, **raised)
    elif len(words) > SLOT - 6:
        plan.add(words, **raised)
    else:
        plan.add(slot_items(words, rng), **raised)
    plan.clean_event(header="first")


async def run(bench, plan, menu=None):
    await bench.load(menu or random_menu(plan.rng, plan.source))
    await bench.play(plan.items)
    result = await bench.finish()
    assert bench.final_counters == plan.counters(), \
        f"counters {bench.final_counters}, injected {plan.counters()}"
    return result


async def read_and_check(bench, plan):
    """Every fault counter read and held to the counts injected so far."""
    await bench.cycles(FAULT_DELAY + 2)
    seen = await bench.read_counters()
    assert seen == plan.counters(), f"counters {seen}, injected {plan.counters()}"


@cocotb.test()
async def each_fault_class(dut):
    """Every fault class eight times, each followed by a clean event whose header comes at once
    and by words outside events. The counters are read after every round."""
    rng = random.Random(4021)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=80000)
    await bench.load(random_menu(rng, source))

    plan = Plan(rng, source)
    for _ in range(8):
        start = len(plan.items)
        for fault in FAULTS:
            add_fault(plan, fault)
            outside = rng.sample([stray_word(rng), (malformed_object(rng), 0),
                                  (source.object(TAU), 0), (source.sums(), 0)], rng.randint(1, 4))
            plan.add(outside, stray=len(outside))
        await bench.play(plan.items[start:])
        await read_and_check(bench, plan)
    result = await bench.finish()
    assert bench.final_counters == plan.counters()
    assert len(result.complete_events()) == 8 * (len(FAULTS) - 2) + plan.clean
    bench.log.info("%d fault classes eight times each, counters %s", len(FAULTS),
                   bench.final_counters)


def combined_body(rng, source, over_length):
    """Object words of an event, whether they make it over-length (a 13th jet, a 9th tau, a
    second sums word or a 65th word, alone or together) and how many malformed objects fill it."""
    if not over_length:
        return source.body(rng.randint(0, MAX_JETS), rng.randint(0, MAX_TAUS)), False, 0
    jets = MAX_JETS + rng.choice((0, 1, 3))
    taus = MAX_TAUS + rng.choice((0, 1, 2))
    body = source.body(jets, taus, True)
    extra = rng.choice(("sums", "words", "none"))
    padding = 0
    if extra == "sums":
        body.insert(rng.randrange(len(body) + 1), source.sums())
    elif extra == "words":
        # Malformed objects fill the event up to 64 received words, then a jet or tau is word 65
        padding = MAX_WORDS - len(body)
        for _ in range(padding):
            body.insert(rng.randrange(len(body) + 1), malformed_object(rng))
        body.append(source.object(rng.choice((JET, TAU))))
    return body, jets > MAX_JETS or taus > MAX_TAUS or extra != "none", padding


@cocotb.test()
async def faults_in_combination(dut):
    """Events with stray words, malformed objects, over-length, a length and a CRC fault
    together, some closed without a trailer. Over-length is counted once per event."""
    rng = random.Random(4022)
    source = EventSource(rng)
    plan = Plan(rng, source)
    for case in range(200):
        faults = {name for name in ("stray", "malformed", "over_length", "length", "crc", "missing")
                  if rng.random() < 0.5}
        head = source.head()
        body, over, padding = combined_body(rng, source, "over_length" in faults)

        # Malformed objects go among the first 64 received words, stray words anywhere
        malformed = 0
        if "malformed" in faults and len(body) <= MAX_WORDS - 3:
            malformed = rng.randint(1, 3)
            for _ in range(malformed):
                body.insert(rng.randrange(len(body) + 1), malformed_object(rng))
        items = [(word, 0) for word in body]
        strays = rng.randint(1, 3) if "stray" in faults else 0
        for _ in range(strays):
            items.insert(rng.randrange(len(items) + 1), stray_word(rng))

        received = sum(1 for word, last in items if classify(word, last) == "object")
        words = event_words(head, items,
                            count=received + rng.choice((-1, 2)) if "length" in faults else None)
        if "crc" in faults:
            words[-1] = (words[-1][0] ^ 1 << rng.randrange(32), 1)
        raised = {"stray": strays + malformed + padding, "over_length": int(over)}
        if "missing" in faults:
            words = words[:-1]
            raised["missing_trailer"] = 1
        else:
            raised["length"] = int("length" in faults)
            raised["crc"] = int("crc" in faults)
        # An event without a trailer keeps its words before age 72, where the timeout would
        # turn the last one into a stray word.
        if len(words) > SLOT - 4:
            plan.add(words, **raised)
        else:
            plan.add(slot_items(words, rng, rng.randint(len(words), SLOT - 1), "first"), **raised)
        if "missing" in faults and rng.random() < 0.5:
            plan.idle(SLOT)
        if case % 2 or "missing" in faults:
            plan.clean_event(header="first")
    bench = await MenuBench.create(dut, budget=len(plan.items) + 4000)
    await run(bench, plan)


@cocotb.test()
async def stray_and_missing_trailers(dut):
    """Words outside events, and events without a trailer closed by a good header at once or by
    the timeout with a good header on the next edge."""
    rng = random.Random(4023)
    source = EventSource(rng)
    plan = Plan(rng, source)
    for case in range(24):
        outside = [stray_word(rng) for _ in range(rng.randint(1, 3))]
        outside.append((source.object(rng.choice((JET, TAU))), 0))
        outside.append((source.sums(), 0))
        outside.append((trailer_word(0, rng.getrandbits(32)), 1))
        outside.append((malformed_object(rng), 0))
        rng.shuffle(outside)
        plan.add(outside, stray=len(outside))

        words = [(word, 0) for word in source.event()]
        plan.add(words, missing_trailer=1)
        plan.clean_event(header="first")

        words = [(word, 0) for word in source.event(rng.randint(0, 6), rng.randint(0, 4))]
        plan.add(words + [None] * (TIMEOUT_AGE + 1 - len(words)), missing_trailer=1)
        plan.clean_event(header="first")
        plan.idle(rng.randint(0, 4))
    bench = await MenuBench.create(dut, budget=len(plan.items) + 4000)
    await run(bench, plan)


@cocotb.test()
async def timeout_edge(dut):
    """Words at age 72: a trailer or a header there wins, any other word is stray after the
    event closes by the timeout. A trailer at age 73 finds no event."""
    rng = random.Random(4024)
    source = EventSource(rng)
    plan = Plan(rng, source)
    for case in range(6):
        jets, taus = rng.randint(0, 6), rng.randint(0, 4)

        # Trailer at age 72
        words = source.complete(jets, taus)
        plan.add([words[0]] + [None] * (TIMEOUT_AGE - len(words) + 1) + words[1:])
        plan.clean += 1

        # Header at age 72, which then completes its own event
        items = [(word, 0) for word in source.event(jets, taus)]
        plan.add(items + [None] * (TIMEOUT_AGE - len(items)), missing_trailer=1)
        plan.clean_event(header="first")

        # Object word, malformed word or nothing at age 72, then the trailer at age 73
        for tail in ("object", "malformed", "malformed object", "idle"):
            words = source.complete(jets, taus)
            items = [words[0]] + words[1:-1]
            items += [None] * (TIMEOUT_AGE - len(items))
            if tail == "object":
                items.append((source.object(JET), 0))
            elif tail == "malformed":
                items.append(stray_word(rng))
            elif tail == "malformed object":
                items.append((malformed_object(rng), 0))
            else:
                items.append(None)
            items.append(words[-1])
            plan.add(items, missing_trailer=1, stray=2 if tail != "idle" else 1)
            plan.idle(rng.randint(0, 2))
    bench = await MenuBench.create(dut, budget=len(plan.items) + 4000)
    result = await run(bench, plan)
    assert len(result.complete_events()) == plan.clean
    timeouts = [event for event in result.events if event.close_reason == "timeout"]
    assert timeouts and all(event.c == event.h + TIMEOUT_AGE for event in timeouts)


@cocotb.test()
async def over_length_words(dut):
    """The 65th received word is dropped even when it would be kept, and over-length is counted
    once per event at its first cause: the 13th jet, the 9th tau, a second sums word or word 65.
    Over-length events are still evaluated on what was kept."""
    rng = random.Random(4025)
    source = EventSource(rng)
    plan = Plan(rng, source)
    for case in range(24):
        head = source.head()
        cause = case % 4
        if cause == 0:
            body = source.body(rng.randint(0, 10), rng.randint(0, 7), rng.random() < 0.5)
            padding = MAX_WORDS - len(body)
            for _ in range(padding):
                body.insert(rng.randrange(len(body) + 1), malformed_object(rng))
            body += [rng.choice((source.object(JET), source.object(TAU), source.sums()))
                     for _ in range(rng.randint(1, 3))]
            plan.add(event_words(head, body), stray=padding, over_length=1)
        elif cause == 1:
            body = source.body(MAX_JETS + rng.randint(1, 8), rng.randint(0, MAX_TAUS + 4), True)
            plan.add(slot_items(event_words(head, body), rng, header="first"), over_length=1)
        elif cause == 2:
            body = source.body(rng.randint(0, MAX_JETS), MAX_TAUS + rng.randint(1, 6),
                               rng.random() < 0.5)
            plan.add(slot_items(event_words(head, body), rng, header="first"), over_length=1)
        else:
            body = source.body(rng.randint(0, MAX_JETS), rng.randint(0, MAX_TAUS), True)
            body.insert(rng.randrange(len(body) + 1), source.sums())
            plan.add(slot_items(event_words(head, body), rng, header="first"), over_length=1)
        plan.clean_event(header="first")
    bench = await MenuBench.create(dut, budget=len(plan.items) + 4000)
    result = await run(bench, plan)
    over = [event for event in result.complete_events() if event.over_length]
    assert len(over) == 24 and all(event.evaluated for event in over)
    assert all(event.jets <= MAX_JETS and event.taus <= MAX_TAUS for event in over)


@cocotb.test()
async def malformed_object_past_word_64(dut):
    """Malformed objects at received word 65 and later only make the event over-length. They
    are not counted as stray words, since the first object rule that matches decides."""
    rng = random.Random(4026)
    source = EventSource(rng)
    plan = Plan(rng, source)
    for case in range(12):
        head = source.head()
        body = source.body(rng.randint(0, 8), rng.randint(0, 6), rng.random() < 0.5)
        padding = MAX_WORDS - len(body)
        for _ in range(padding):
            body.insert(rng.randrange(len(body) + 1), malformed_object(rng))
        body += [malformed_object(rng) for _ in range(rng.randint(1, 4))]
        plan.add(event_words(head, body), stray=padding, over_length=1)
        plan.clean_event(header="first")
    bench = await MenuBench.create(dut, budget=len(plan.items) + 4000)
    result = await run(bench, plan)
    assert all(event.over_length and event.evaluated for event in result.complete_events()[::2])


@cocotb.test()
async def length_and_crc(dut):
    rng = random.Random(4027)
    source = EventSource(rng)
    plan = Plan(rng, source)
    for case in range(30):
        head = source.head()
        body = source.body()
        good = crc32_words([head, *body])
        kind = case % 3
        count = rng.choice((len(body) - 1, len(body) + 1, len(body) + 2, 127)) if kind != 1 \
            else len(body)
        crc = good ^ (1 << rng.randrange(32)) if kind != 0 else good
        count = count if count >= 0 else len(body) + 1
        plan.add(slot_items(event_words(head, body, count=count, crc=crc), rng),
                 length=int(kind != 1), crc=int(kind != 0))
    bench = await MenuBench.create(dut, budget=len(plan.items) + 4000)
    result = await run(bench, plan)
    for event in result.complete_events():
        assert not event.evaluated and (event.length or event.crc_fault)


def clear_cases(rng, source):
    """(counter, items, offset of the fault's edge t in the items) of one fault per counter."""
    cases = []
    cases.append((0, [stray_word(rng)], 0))
    words = [(word, 0) for word in source.event(2, 1)]
    cases.append((1, words + source.complete(1, 0), len(words)))
    words = [(word, 0) for word in source.event(1, 1)]
    cases.append((1, words + [None] * (TIMEOUT_AGE + 1 - len(words)), TIMEOUT_AGE))
    body = source.body(MAX_JETS + 1, 0, False)
    cases.append((2, event_words(source.head(), body), MAX_JETS + 1))
    words = event_words(source.head(), source.body(2, 2), count=9)
    cases.append((3, words, len(words) - 1))
    words = event_words(source.head(), source.body(2, 2), crc=0x12345678)
    cases.append((4, words, len(words) - 1))
    return cases


@cocotb.test()
async def counter_clear_at_increment(dut):
    """COUNTER_CLEAR of one counter at its fault's increment edge t + 3, one edge before and one
    after. At t + 3 and before it the increment is kept, after it the counter is zero."""
    rng = random.Random(4028)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=20000)
    await bench.load(random_menu(rng, source))

    for counter, items, offset in clear_cases(rng, source):
        for delta, expect in ((FAULT_DELAY, 1), (FAULT_DELAY - 1, 1), (FAULT_DELAY + 1, 0)):
            await bench.access(REG["COUNTER_CLEAR"], write=True, data=0x1F)
            start = bench.next_edge() + 2
            player = bench.play_soon(items, start)
            transfer = await bench.access(REG["COUNTER_CLEAR"], write=True, data=1 << counter,
                                          setup=start + offset + delta - 1)
            assert transfer.access == start + offset + delta
            await player
            await bench.cycles(TIMEOUT_AGE if offset == TIMEOUT_AGE else 6)
            seen = await bench.read(REG[f"COUNTER{counter}"])
            assert seen == expect, f"counter {counter} cleared at fault edge + {delta}: {seen}, " \
                                   f"expected {expect}"
            await bench.play([None] * 80)
    await bench.finish()


@cocotb.test()
async def counter_read_at_increment(dut):
    """A read of a fault counter whose access edge is its fault's increment edge t + 3, and the
    edges either side. The read returns the count as it stood just before its access edge."""
    rng = random.Random(4029)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=20000)
    await bench.load(random_menu(rng, source))

    for counter, items, offset in clear_cases(rng, source):
        for delta, expect in ((FAULT_DELAY, 0), (FAULT_DELAY - 1, 0), (FAULT_DELAY + 1, 1)):
            await bench.access(REG["COUNTER_CLEAR"], write=True, data=0x1F)
            start = bench.next_edge() + 2
            player = bench.play_soon(items, start)
            transfer = await bench.access(REG[f"COUNTER{counter}"],
                                          setup=start + offset + delta - 1)
            assert transfer.access == start + offset + delta
            assert transfer.prdata == expect, \
                f"counter {counter} read at fault edge + {delta}: {transfer.prdata}, " \
                f"expected {expect}"
            await player
            await bench.play([None] * 80)
    await bench.finish()
