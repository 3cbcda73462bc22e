import random
from collections import Counter

import cocotb

from tag.model.words import crc32_words
from tag.top.tag_stimulus import (FAULTS, SLOT, TIMEOUT_AGE, EventSource, Forest, classify,
                                  corrupt, event_words, feature_word, jet_words, slot_items,
                                  stray_word, trailer_word)
from tag.top.tag_tb import TagBench, counts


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

    def clean_event(self, jets=None, header=None):
        self.add(slot_items(self.source.complete(jets), self.rng, header=header))
        self.clean += 1

    def idle(self, count):
        self.items += [None] * count

    def counters(self):
        return counts(**self.expected)


async def run(bench, plan, forest=None):
    await bench.load(forest or Forest.random(plan.rng))
    await bench.play(plan.items)
    result = await bench.finish()
    assert bench.final_counters == plan.counters(), \
        f"counters {bench.final_counters}, injected {plan.counters()}"
    return result


@cocotb.test()
async def each_fault_class(dut):
    rng = random.Random(3051)
    source = EventSource(rng)
    plan = Plan(rng, source)
    for _ in range(3):
        for fault in FAULTS:
            words, raised = corrupt(source, fault)
            if fault == "missing_trailer":
                plan.add([words[0]] + [None] * rng.randint(0, 3) + words[1:], **raised)
                plan.idle(SLOT + rng.randint(0, 5))
            elif fault == "truncated":
                plan.add(words, **raised)
            else:
                plan.add(slot_items(words, rng), **raised)
            plan.clean_event()
    bench = await TagBench.create(dut, budget=len(plan.items) + 9000)
    result = await run(bench, plan)
    assert len(bench.packets()) == len(result.complete_events())
    bench.log.info("%d fault classes three times each, counters %s", len(FAULTS), bench.final_counters)


@cocotb.test()
async def faults_in_combination(dut):
    """Events with stray words, over-length, a broken jet, a length and a CRC fault together.
    The output trailer carries every flag and the inverted CRC."""
    rng = random.Random(3052)
    source = EventSource(rng)
    plan = Plan(rng, source)
    for case in range(24):
        faults = {name for name in ("stray", "over_length", "broken_jet", "length", "crc")
                  if rng.random() < 0.6}
        head = source.head()
        body = [(w, 0) for _ in range(17 if "over_length" in faults else rng.randint(2, 14))
                for w in jet_words(source.features())]
        if "broken_jet" in faults:
            del body[4 * rng.randrange(len(body) // 4 - 1) + rng.randint(1, 3)]
        if "over_length" in faults:
            body = body[:rng.randint(65, 67)]
        strays = 0
        if "stray" in faults:
            strays = rng.randint(1, 2)
            for _ in range(strays):
                body.insert(rng.randrange(len(body) + 1), stray_word(rng))
        received = sum(1 for word, last in body if classify(word, last) == "feature")
        count = received + rng.choice([-2, 1, 3]) if "length" in faults else received
        words = event_words(head, body, count=max(count, 0))
        if "crc" in faults:
            words[-1] = (words[-1][0] ^ 1 << rng.randrange(32), 1)
        plan.add(slot_items(words, rng), stray=strays, over_length=int("over_length" in faults),
                 broken_jet=int("broken_jet" in faults), length=int("length" in faults),
                 crc=int("crc" in faults))
        if case % 2:
            plan.clean_event()
    bench = await TagBench.create(dut, budget=len(plan.items) + 9000)
    await run(bench, plan)


@cocotb.test()
async def stray_and_missing_trailers(dut):
    """Words outside events, a missing trailer followed at once by a good header, and headers
    that close events inside a jet, which sets no broken-jet flag."""
    rng = random.Random(3053)
    source = EventSource(rng)
    plan = Plan(rng, source)
    for case in range(20):
        outside = [stray_word(rng) for _ in range(rng.randint(1, 3))]
        outside.append((feature_word(rng.randrange(4), source.features()[:4]), 0))
        outside.append((trailer_word(0, rng.getrandbits(32)), 1))
        rng.shuffle(outside)
        plan.add(outside, stray=len(outside))

        cut = source.event(rng.randint(1, 6))
        words = [(w, 0) for w in cut[:len(cut) - rng.randint(0, 3)]]
        plan.add(words, missing_trailer=1)
        plan.clean_event(header="first")
        plan.idle(rng.randint(0, 4))
    bench = await TagBench.create(dut, budget=len(plan.items) + 9000)
    await run(bench, plan)


@cocotb.test()
async def timeout_edge(dut):
    """Words at age 72: a trailer or a header there wins, any other word is stray after the
    event closes. A trailer at age 73 finds no event."""
    rng = random.Random(3054)
    source = EventSource(rng)
    plan = Plan(rng, source)
    for case in range(4):
        jets = rng.randint(0, 6)
        # Trailer at age 72
        words = source.complete(jets)
        plan.add([words[0]] + [None] * (TIMEOUT_AGE - len(words) + 1) + words[1:])
        plan.clean += 1

        # Header at age 72, which then completes its own event
        words = source.event(jets)
        items = [(words[0], 0)] + [(w, 0) for w in words[1:]]
        plan.add(items + [None] * (TIMEOUT_AGE - len(items)), missing_trailer=1)
        plan.clean_event(header="first")

        # Feature word, malformed word or nothing at age 72, then the trailer at age 73
        for tail in ("feature", "malformed", "idle"):
            words = source.complete(jets)
            items = [words[0]] + words[1:-1]
            items += [None] * (TIMEOUT_AGE - len(items))
            if tail == "feature":
                items.append((feature_word(0, [1, 2, 3, 4]), 0))
            elif tail == "malformed":
                items.append(stray_word(rng))
            else:
                items.append(None)
            items.append(words[-1])
            plan.add(items, missing_trailer=1, stray=2 if tail != "idle" else 1)
            plan.idle(rng.randint(0, 2))
    bench = await TagBench.create(dut, budget=len(plan.items) + 9000)
    result = await run(bench, plan)
    assert len(result.complete_events()) == plan.clean


@cocotb.test()
async def over_length(dut):
    """17 jets and more, up to 71 feature words in the 72 edges after a header."""
    rng = random.Random(3055)
    source = EventSource(rng)
    plan = Plan(rng, source)
    for extra in (1, 3, 4, 5, 7, 4, 6, 2):
        head = source.head()
        body = [w for _ in range(18) for w in jet_words(source.features())][:64 + extra]
        plan.add(slot_items(event_words(head, body), rng), over_length=1)
        plan.clean_event()
    # Over-length with the extra words in a broken order, and a trailer count of the used words
    head = source.head()
    body = [w for _ in range(17) for w in jet_words(source.features())]
    body[64], body[65] = body[65], body[64]
    plan.add(slot_items(event_words(head, body, count=64), rng), over_length=1, length=1)
    bench = await TagBench.create(dut, budget=len(plan.items) + 9000)
    result = await run(bench, plan)
    for event in result.complete_events():
        if event.over_length:
            assert len(event.jets) == 16


@cocotb.test()
async def length_and_crc(dut):
    rng = random.Random(3056)
    source = EventSource(rng)
    plan = Plan(rng, source)
    for case in range(30):
        head = source.head()
        body = [w for _ in range(rng.randint(0, 16)) for w in jet_words(source.features())]
        good = crc32_words([head, *body])
        kind = case % 3
        count = len(body) + rng.choice([-1, 1, 2, 64]) if kind != 1 else len(body)
        crc = good ^ (1 << rng.randrange(32)) if kind != 0 else good
        plan.add(slot_items(event_words(head, body, count=min(max(count, 0), 127), crc=crc), rng),
                 length=int(kind != 1 and count >= 0), crc=int(kind != 0))
    bench = await TagBench.create(dut, budget=len(plan.items) + 9000)
    result = await run(bench, plan)
    for event in result.complete_events():
        trailer = event.words[-1][1]
        assert (trailer >> 41) & 1 == event.crc_fault and (trailer >> 40) & 1 == event.length


BROKEN_SEQUENCES = (
    [0, 2, 3, 0, 1, 2, 3],                  # index skipped
    [0, 1, 1, 2, 3, 0, 1, 2, 3],            # repeated
    [0, 1, 3, 2, 0, 1, 2, 3],               # out of order
    [1, 2, 3, 0, 1, 2, 3],                  # no index 0 first
    [0, 1, 2, 3, 0, 1],                     # trailer inside a jet
    [0, 2, 1, 2, 3, 3, 1, 0, 1, 2, 3],      # skipping until index 0
    [0, 1, 2, 3, 3],                        # trailer while skipping
    [0, 1, 0, 1, 2, 3, 0, 0, 1, 2, 3],      # breaking zeros start jets
)


@cocotb.test()
async def broken_jets(dut):
    rng = random.Random(3057)
    source = EventSource(rng)
    plan = Plan(rng, source)
    for round_ in range(3):
        for sequence in BROKEN_SEQUENCES:
            head = source.head()
            body = [feature_word(index, source.features()[:4]) for index in sequence]
            plan.add(slot_items(event_words(head, body), rng), broken_jet=1)
            # The same words in an event closed by the next header, where a jet left open by the
            # close sets no flag
            if round_ == 2:
                by_index = sequence != [0, 1, 2, 3, 0, 1]
                plan.add([(head, 0)] + [(w, 0) for w in body], broken_jet=int(by_index),
                         missing_trailer=1)
            plan.clean_event()
    bench = await TagBench.create(dut, budget=len(plan.items) + 9000)
    result = await run(bench, plan)
    broken = [event for event in result.complete_events() if event.broken_jet]
    assert len(broken) == 3 * len(BROKEN_SEQUENCES)
    for event in broken:
        assert (event.words[-1][1] >> 42) & 1
