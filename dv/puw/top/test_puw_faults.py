import random

import cocotb

from puw.top.puw_stimulus import (CANDIDATE, LATENCY, TIMEOUT_AGE, TRAILER, PuwEventSource,
                                  candidate, crc32, describe_vertex, header, idle,
                                  place, spaced, timeline, trailer)
from puw.top.puw_tb import REG, PuwBench, counts, split_records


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


def output_crc_ok(words):
    """Whether an output event's trailer holds the CRC of its header and candidates, and whether
    that CRC is inverted."""
    crc = crc32([word[1] for word in words[:-1]])
    stored = TRAILER.unpack(words[-1][1])["crc"]
    return {crc: "plain", crc ^ 0xFFFFFFFF: "inverted"}.get(stored, "wrong")


def flags_of(record):
    fields = describe_vertex(record[1])
    return " ".join(name for name in ("over_length", "length", "crc") if fields[name])


@cocotb.test()
async def fault_classes(dut):
    rng = random.Random(2041)
    source = PuwEventSource(rng)
    bench = await PuwBench.create(dut, budget=8000)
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
    add(source.event(66, count=66, crc=1), "over_length crc")
    head = source.head()
    body = [candidate(20, eta=n, phi=n) for n in range(8)]
    words = [(head, 0), (0x1, 0)] + [(word, 0) for word in body] + [(trailer(8, crc32([head] + body)), 1)]
    add(words, "crc")
    stray += 1

    await bench.play(items)
    await bench.finish()

    records = bench.records()
    assert [flags_of(record) for _, record in records] == expected_flags, \
        f"vertex record flags {[flags_of(record) for _, record in records]}, expected {expected_flags}"
    crc_kinds = [output_crc_ok(words) for words, _ in records]
    expected_kinds = ["inverted" if "length" in flags.split() or "crc" in flags.split() else "plain"
                      for flags in expected_flags]
    assert crc_kinds == expected_kinds, f"output CRCs {crc_kinds}, expected {expected_kinds}"
    assert bench.final_counters == counts(stray=stray, over_length=4, length=3, crc=5), bench.final_counters


@cocotb.test()
async def missing_trailer_and_timeout(dut):
    rng = random.Random(2042)
    source = PuwEventSource(rng)
    bench = await PuwBench.create(dut, budget=8000)
    start = bench.next_edge() + 4
    window = 240
    entries = []
    expect_out = []             # header offsets of the events that must leave

    # MISSING TRAILER FOLLOWED AT ONCE BY A GOOD HEADER
    first = source.event(6)[:-1]
    following = source.event(5)
    entries.append((0, first + following))
    expect_out.append(len(first))

    # AGE 72: TRAILER, HEADER, PLAIN WORD, MALFORMED WORD, NOTHING; THEN AGE 71 AND 73
    body = source.event(4)
    late = source.event(3)
    entries.append((1 * window, spaced(body, TIMEOUT_AGE)))
    expect_out.append(1 * window)
    entries.append((2 * window, body[:-1] + idle(TIMEOUT_AGE - len(body) + 1) + late))
    expect_out.append(2 * window + TIMEOUT_AGE)
    entries.append((3 * window, body[:-1] + idle(TIMEOUT_AGE - len(body) + 1) + [(candidate(9), 0)]))
    entries.append((4 * window, body[:-1] + idle(TIMEOUT_AGE - len(body) + 1) + [(0x5, 0)]))
    entries.append((5 * window, spaced(body, TIMEOUT_AGE + 1)))
    entries.append((6 * window, spaced(body, TIMEOUT_AGE - 1)))
    expect_out.append(6 * window)

    # A FULL EVENT WHOSE TRAILER IS ONE EDGE LATE, AND ONE ON TIME
    full = source.event(64)
    entries.append((7 * window, spaced(full, TIMEOUT_AGE + 1)))
    entries.append((8 * window, spaced(full, TIMEOUT_AGE)))
    expect_out.append(8 * window)

    # OVER-LENGTH EVENT WITHOUT A TRAILER
    entries.append((9 * window, source.event(68)[:-1]))

    await bench.play(timeline(entries), start=start)
    await bench.finish()

    headers_out = [words[0][0] - LATENCY for words, _ in bench.records()]
    assert headers_out == [start + offset for offset in expect_out], \
        f"output events for headers at {headers_out}, expected {[start + o for o in expect_out]}"
    # Missing trailers: the header-closed event, the timeouts at age 72 under a header, a plain
    # word, a malformed word and the late trailers, and the over-length event. The word at age 72 is
    # stray in the plain-word and malformed cases, as are the late trailers.
    assert bench.final_counters == counts(stray=4, missing=7, over_length=1), bench.final_counters


@cocotb.test()
async def counter_clear(dut):
    rng = random.Random(2043)
    bench = await PuwBench.create(dut, budget=4000)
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

    # INCREMENTS MEETING AT ONE EDGE
    # A length and a CRC fault of one trailer, and a stray word and a missing trailer at one edge.
    source = PuwEventSource(rng)
    await bench.write(REG["COUNTER_CLEAR"], 0x1F)
    head = source.head()
    await bench.play(place(source.event(5, count=9, crc=0), rng) +
                     [(head, 0)] + idle(TIMEOUT_AGE - 1) + [stray])
    await bench.drain(20)
    assert await bench.read_counters() == counts(stray=1, missing=1, length=1, crc=1)

    # CLEAR MASK
    await bench.write(REG["COUNTER_CLEAR"], 1 << 4)
    assert await bench.read_counters() == counts(stray=1, missing=1, length=1)
    await bench.write(REG["COUNTER_CLEAR"], 0xFFFFFFE0)
    assert await bench.read_counters() == counts(stray=1, missing=1, length=1)
    await bench.write(REG["COUNTER_CLEAR"], 0x0A)
    assert await bench.read_counters() == counts(stray=1)
    await bench.write(REG["COUNTER_CLEAR"], 0xFFFFFFFF)
    assert await bench.read_counters() == counts()
    await bench.finish()


@cocotb.test()
async def every_record_field_under_faults(dut):
    rng = random.Random(2044)
    source = PuwEventSource(rng)
    bench = await PuwBench.create(dut, budget=12000)

    # Random faulty events back to back with clean ones, each record checked by the model. A
    # malformed word inside an event is kept in its CRC, so half of them get a trailer with that CRC.
    bad = malformed(rng)
    items = []
    for _ in range(60):
        draw = rng.random()
        size = rng.randint(0, 64)
        if draw < 0.2:
            words = source.event(size, count=(size + rng.randint(1, 3)) % 128)
        elif draw < 0.4:
            words = source.event(size, crc=rng.getrandbits(32))
        elif draw < 0.6:
            extra = [(rng.randint(1, size + 1), *rng.choice(bad)) for _ in range(rng.randint(1, 3))]
            words = source.event(min(size, 60), extra=extra)
        elif draw < 0.7:
            words = source.event(rng.randint(65, 70), count=rng.choice((None, 64, 3)))
        else:
            words = source.event(size)
        items += place(words, rng) if len(words) <= 72 else words
    await bench.play(items)
    await bench.finish()

    for words, record in bench.records():
        fields = describe_vertex(record[1])
        kind = output_crc_ok(words)
        expected = "inverted" if fields["length"] or fields["crc"] else "plain"
        assert kind == expected, f"output event at edge {words[0][0]}: CRC {kind}, flags {fields}"
        assert TRAILER.unpack(words[-1][1])["count"] == len(words) - 2
        assert fields["associated"] + fields["neutrals"] == len(words) - 2
    assert len(split_records(bench.cand_words)) == 60
