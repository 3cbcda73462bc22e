import random
from collections import Counter

import cocotb

from menu.model.reference import Inputs, simulate
from menu.model.words import decode_record, jet_word, tau_word, trailer_word
from menu.top.menu_stimulus import (LATENCY, SLOT, EventSource, corrupt, random_menu,
                                    run_mode_writes, slot_items, spread, stray_word)
from menu.top.menu_tb import MenuBench, counts

EVENTS = 2000
BAD_SHARE = 0.1
FAULTS = ("truncated", "missing_by_header", "missing_by_timeout", "jet_13", "tau_9", "sums_2",
          "word_65", "crc", "length", "stray_inside", "stray_outside", "malformed_object")
OPEN_AFTER = ("truncated", "missing_by_header")
HISTORY_FREE = ("bx", "event_number", "config_mode", "crc", "length", "over_length",
                "missing_trailer", "evaluated", "fired")


def outside_words(rng):
    """Words sent between events: malformed words, and well-formed objects and trailers, which
    are stray there as well."""
    words = []
    for _ in range(rng.randint(1, 3)):
        draw = rng.random()
        if draw < 0.6:
            words.append(stray_word(rng))
        elif draw < 0.8:
            word = jet_word if rng.random() < 0.5 else tau_word
            words.append((word(rng.randrange(0x10000), rng.randint(-1024, 1023),
                               rng.randrange(1024)), 0))
        else:
            words.append((trailer_word(rng.randrange(128), rng.getrandbits(32)), 1))
    return words


def truncated(source):
    """A clean event cut short: no trailer and part of its body."""
    words = source.complete()[:-1]
    return words[:source.rng.randint(1, len(words))], {"missing_trailer": 1}


def bad_items(rng, source, fault, header=None):
    """Items of one faulty event and the counts it raises."""
    if fault == "truncated":
        words, raised = truncated(source)
        return spread(words, rng, len(words) + rng.randint(0, 4), "first"), raised
    if fault == "stray_outside":
        words = outside_words(rng)
        return spread(words, rng, len(words) + rng.randint(0, 3), "random"), \
            {"stray": len(words)}
    words, raised = corrupt(source, fault)
    if fault == "missing_by_timeout":
        return [words[0]] + [None] * rng.randint(0, 3) + words[1:] + \
            [None] * (SLOT + rng.randint(0, 8)), raised
    if fault == "missing_by_header":
        return spread(words, rng, len(words) + rng.randint(0, 4), "first"), raised
    if len(words) > SLOT - 6:
        return words, raised
    return slot_items(words, rng, header=header), raised


def alone(menu, items):
    """The record of one event run alone through the model after a fresh load, with its edge
    counted from the event's header."""
    inputs = Inputs()
    edge = 2
    for address, value in run_mode_writes(menu):
        inputs.write(edge, address, value)
        edge += 3
    start = edge + 10
    inputs.play(start, items)
    first = start + next(k for k, item in enumerate(items) if item is not None)
    result = simulate(inputs, start + len(items) + LATENCY + 5)
    return [(record[0] - first, record[1]) for record in result.records]


def history_free(tdata):
    fields = decode_record(tdata)
    return {name: fields[name] for name in HISTORY_FREE}


@cocotb.test()
async def campaign(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    source = EventSource(rng)
    menu = random_menu(rng, source)

    # PLAN
    items = []
    expected = Counter()
    faults = Counter()
    after_bad = []                # (offset of the event's items, its items)
    headers = 0
    open_before = bad_before = False
    for _ in range(EVENTS):
        if rng.random() < BAD_SHARE:
            # After an open event the next word must be a header, which closes it
            fault = rng.choice(FAULTS)
            if open_before and fault == "stray_outside":
                fault = "stray_inside"
            placed, raised = bad_items(rng, source, fault, "first" if open_before else None)
            items += placed
            expected.update(raised)
            faults[fault] += 1
            headers += fault != "stray_outside"
            open_before = fault in OPEN_AFTER
            bad_before = True
            continue
        placed = slot_items(source.complete(), rng, header="first" if open_before else None)
        if bad_before:
            after_bad.append((len(items), placed))
        items += placed
        headers += 1
        open_before = bad_before = False

    bench = await MenuBench.create(dut, budget=len(items) + 8000)
    await bench.load(menu)
    start = await bench.play(items)
    problems = []
    try:
        await bench.finish()
    except AssertionError as error:
        problems.append(f"records against the reference model: {error}")

    # EVERY HEADER ANSWERED AT L, EVERY FAULT COUNTED
    found, order = bench.latencies()
    problems += order
    if len(found) != headers or set(found) != {LATENCY}:
        problems.append(f"{len(found)} records for {headers} headers, L seen "
                        f"{sorted(set(found))}")
    if bench.final_counters != counts(**expected):
        problems.append(f"counters {bench.final_counters}, injected {counts(**expected)}")

    # CLEAN EVENTS AFTER A BAD ONE, AS IF ALONE
    records = {edge: tdata for edge, tdata, _, _ in bench.records}
    checked = 0
    for offset, event_items in after_bad:
        first = start + offset + next(k for k, item in enumerate(event_items) if item is not None)
        tdata = records.get(first + LATENCY)
        want = alone(menu, event_items)
        if tdata is None or len(want) != 1 or want[0][0] != LATENCY:
            problems.append(f"clean event of edge {first}: record {tdata}, alone {want}")
            continue
        seen, wanted = history_free(tdata), history_free(want[0][1])
        if seen != wanted:
            problems.append(f"clean event of edge {first} after a bad one: {seen}, alone "
                            f"{wanted}")
        checked += 1

    evaluated = sum(decode_record(tdata)["evaluated"] for tdata in records.values())
    bench.log.info("%d events (%d headers), faults %s, %d evaluated, %d clean events after a "
                   "bad one checked alone, counters %s", EVENTS, headers, dict(faults), evaluated,
                   checked, bench.final_counters)
    for line in problems[:20]:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
