import random

import pytest

from puw.model import reference as ref
from puw.model.arithmetic import Registers, weighted_pt
from puw.model.events import random_stream
from puw.model.reference import Inputs, simulate
from puw.model.words import (candidate_word, crc32_words, decode_vertex_record, event_words,
                             header_word, trailer_word, vertex_record, with_weight)

L = ref.LATENCY
D = ref.DECISION


def cand(pt, eta=0, phi=0, pid=0, z0=0):
    return {"pt": pt, "eta": eta, "phi": phi, "pid": pid, "z0": z0}


def place(inputs, edges, words):
    for edge, (word, last) in zip(edges, words):
        inputs.put(edge, word, last)


def counters_around(result, edge, k):
    return result.counters_at(edge - 1)[k], result.counters_at(edge)[k]


# SCHEDULE

def test_simple_event_schedule():
    candidates = [cand(100, 0, 0, 0, 0), cand(40, 10, 5, 3), cand(60, 0, 0, 0, 300),
                  cand(2, 300, 0, 4)]
    words = event_words(0x123, 77, 5, 2, candidates)
    edges = [10, 11, 14, 15, 20, 25]
    inputs = Inputs()
    place(inputs, edges, words)
    result = simulate(inputs, 400)

    event = result.events[0]
    assert event.complete and event.fate == "output"
    header, charged, neutral = words[0][0], words[1][0], words[2][0]
    assert [w[0] for w in result.cand_words] == [10 + L, 11 + L, 14 + L, 25 + L]
    assert result.cand_words[0][1] == header
    assert result.cand_words[1][1] == with_weight(charged, 128)
    assert all(w[2] == 0x123 for w in result.cand_words)
    assert [w[3] for w in result.cand_words] == [0, 0, 0, 1]

    weight = event.neutrals[0]["weight"]
    assert event.neutrals[0]["edge"] == 14 and weight.kept
    assert result.cand_words[2][1] & 0xFFFF == weight.q == weighted_pt(40, weight.w)
    assert (result.cand_words[2][1] >> 50) & 0xFF == weight.w

    kept = [w[1] for w in result.cand_words[1:3]]
    assert result.cand_words[3][1] == trailer_word(2, crc32_words([header, *kept]))

    assert len(result.vtx_words) == 1
    edge, record, tuser, tlast = result.vtx_words[0]
    assert (edge, tuser, tlast) == (25 + L, 0x123, 1)
    fields = decode_vertex_record(record)
    assert fields == {"bx": 0x123, "event_number": 77, "vertex_z": 8, "vertex_bin": 32,
                      "window_sum": 100, "associated": 1, "dropped": 1, "kept_neutral": 1,
                      "zero": 0, "no_vertex": 0, "over_length": 0, "length": 0, "crc": 0}
    assert result.counters == [0] * 5


def test_back_to_back_events_do_not_overlap():
    inputs = Inputs()
    edge = 0
    for number in range(3):
        words = event_words(number, number, 0, 0, [cand(50 + number)] * 70)
        place(inputs, range(edge, edge + len(words)), words)
        edge += len(words)
    result = simulate(inputs, edge + 300)
    edges = [w[0] for w in result.cand_words]
    assert edges == sorted(set(edges))
    assert len(result.vtx_words) == 3
    assert [e.over_length for e in result.events] == [True] * 3
    assert result.counters == [0, 0, 3, 0, 0]


def test_cycles_from_edge_zero():
    words = event_words(1, 2, 0, 0, [cand(9)])
    cycles = [(0, 0, 0), *[(1, w, l) for w, l in words]]
    result = simulate(Inputs.from_cycles(cycles), 300)
    assert [w[0] for w in result.cand_words] == [1 + L, 2 + L, 3 + L]


# FRAMING

def test_incomplete_event_makes_nothing():
    inputs = Inputs()
    words = event_words(1, 2, 0, 0, [cand(50), cand(20, 5, 5, 3)])[:-1]
    place(inputs, [100, 101, 102], words)
    result = simulate(inputs, 500)
    assert result.cand_words == [] and result.vtx_words == []
    event = result.events[0]
    assert event.close_reason == "timeout" and event.close_edge == 172
    assert counters_around(result, 175, ref.MISSING_TRAILER) == (0, 1)


def test_header_closes_the_open_event():
    inputs = Inputs()
    first = event_words(1, 1, 0, 0, [cand(50)])[:-1]
    second = event_words(2, 2, 0, 0, [cand(60)])
    place(inputs, [10, 11], first)
    place(inputs, [30, 31, 32], second)
    result = simulate(inputs, 400)
    assert result.events[0].close_reason == "header" and result.events[0].close_edge == 30
    assert [w[0] for w in result.cand_words] == [30 + L, 31 + L, 32 + L]
    assert counters_around(result, 33, ref.MISSING_TRAILER) == (0, 1)


@pytest.mark.parametrize("kind", ["trailer", "header", "candidate", "malformed", "idle"])
def test_word_at_age_72(kind):
    inputs = Inputs()
    words = event_words(1, 1, 0, 0, [cand(50)])
    place(inputs, [0, 1], words[:2])
    if kind == "trailer":
        inputs.put(72, *words[2])
    elif kind == "header":
        inputs.put(72, header_word(2, 2))
        inputs.put(73, trailer_word(0, crc32_words([header_word(2, 2)])), 1)
    elif kind == "candidate":
        inputs.put(72, candidate_word(5, 0, 0, 0))
    elif kind == "malformed":
        inputs.put(72, candidate_word(5, 0, 0, 6))
    result = simulate(inputs, 400)
    first = result.events[0]
    counters = result.counters_at(400)
    if kind == "trailer":
        assert first.complete and not first.length and not first.crc_fault
        assert result.cand_words[-1][0] == 72 + L and counters == [0] * 5
    elif kind == "header":
        assert first.close_reason == "header" and counters == [0, 1, 0, 0, 0]
        assert [w[0] for w in result.cand_words] == [72 + L, 73 + L]
    else:
        assert first.close_reason == "timeout" and result.cand_words == []
        stray = 0 if kind == "idle" else 1
        assert counters == [stray, 1, 0, 0, 0]
        assert result.counters_at(74) == [0] * 5
        assert result.counters_at(75) == [stray, 1, 0, 0, 0]


def test_stray_words_outside_events():
    inputs = Inputs()
    inputs.put(5, candidate_word(5, 0, 0, 0))
    inputs.put(6, trailer_word(0, 0), 1)
    inputs.put(7, header_word(1, 1), 1)              # TLAST on a header is malformed
    inputs.put(8, 0)                                 # kind 00
    result = simulate(inputs, 100)
    assert result.events == [] and result.cand_words == []
    assert [result.counters_at(edge)[ref.STRAY] for edge in range(7, 12)] == [0, 1, 2, 3, 4]


def test_malformed_words_stay_in_the_crc():
    header, good = header_word(5, 9), candidate_word(100, 0, 0, 0)
    malformed = candidate_word(100, 0, 0, 6)
    inputs = Inputs()
    inputs.put(10, header)
    inputs.put(12, good)
    inputs.put(13, malformed)
    inputs.put(17, trailer_word(1, crc32_words([header, good, malformed])), 1)
    result = simulate(inputs, 400)
    event = result.events[0]
    assert event.complete and not event.crc_fault and not event.length
    assert result.counters == [1, 0, 0, 0, 0]
    assert result.cand_words[-1][1] == trailer_word(
        1, crc32_words([header, with_weight(good, 128)]))


@pytest.mark.parametrize("fault", ["length", "crc", "both"])
def test_length_or_crc_fault_inverts_the_output_crc(fault):
    words = event_words(3, 4, 0, 0, [cand(50), cand(10, 0, 0, 0, 400)],
                        count=3 if fault != "crc" else None, crc=0 if fault != "length" else None)
    inputs = Inputs()
    place(inputs, range(20, 24), words)
    result = simulate(inputs, 400)
    header = words[0][0]
    trailer = result.cand_words[-1][1]
    good_crc = crc32_words([header, with_weight(words[1][0], 128)])
    assert trailer == trailer_word(1, good_crc ^ 0xFFFFFFFF)
    record = decode_vertex_record(result.vtx_words[0][1])
    assert record["length"] == int(fault != "crc") and record["crc"] == int(fault != "length")
    assert record["dropped"] == 1 and record["associated"] == 1
    expected = [0, 0, 0, int(fault != "crc"), int(fault != "length")]
    assert result.counters_at(25) == [0] * 5 and result.counters_at(26) == expected


def test_over_length_event():
    candidates = [cand(10 + n, 0, 0, 0) for n in range(66)]
    words = event_words(3, 4, 0, 0, candidates)
    inputs = Inputs()
    place(inputs, range(0, len(words)), words)
    result = simulate(inputs, 400)
    event = result.events[0]
    assert event.over_length and not event.length and not event.crc_fault
    assert len(event.used) == 64 and event.received == 66
    assert len(result.cand_words) == 66
    header = words[0][0]
    kept = [w[1] for w in result.cand_words[1:-1]]
    assert result.cand_words[-1][1] == trailer_word(64, crc32_words([header, *kept]))
    assert decode_vertex_record(result.vtx_words[0][1])["over_length"] == 1
    assert counters_around(result, 65 + 3, ref.OVER_LENGTH) == (0, 1)


# VERTEX RECORD

def test_record_counts_and_no_vertex():
    candidates = [cand(0, 0, 0, 0, 100), cand(0, 0, 0, 1, -100), cand(30, 40, 0, 3),
                  cand(1, 700, 0, 4)]
    words = event_words(3, 4, 0, 0, candidates)
    inputs = Inputs()
    place(inputs, range(0, len(words)), words)
    result = simulate(inputs, 400)
    fields = decode_vertex_record(result.vtx_words[0][1])
    assert fields["no_vertex"] == 1 and fields["vertex_z"] == 0 and fields["vertex_bin"] == 0
    assert fields["window_sum"] == 0
    assert fields["associated"] == 0 and fields["dropped"] == 2
    event = result.events[0]
    assert [n["weight"].alpha for n in event.neutrals][0] == 0
    kept = sum(1 for n in event.neutrals if n["weight"].kept)
    assert fields["kept_neutral"] == kept
    assert (result.cand_words[-1][1] >> 32) & 0x7F == fields["associated"] + kept


def test_record_sums_match_trailer_on_random_events():
    rng = random.Random(11)
    inputs, placed, end = random_stream(rng, 40)
    result = simulate(inputs, end + L + 10)
    assert len(result.vtx_words) == 40
    trailers = [w for w in result.cand_words if w[3]]
    for (_, record, _, _), (_, trailer, _, _), event in zip(result.vtx_words, trailers, placed):
        fields = decode_vertex_record(record)
        assert fields["associated"] + fields["kept_neutral"] == (trailer >> 32) & 0x7F
        charged = sum(1 for c in event["candidates"] if c["pid"] < 3)
        assert fields["associated"] + fields["dropped"] == charged
        assert (fields["bx"], fields["event_number"]) == (event["bx"], event["event_number"])


def test_vertex_record_packing():
    record = vertex_record(bx=0xABC, event_number=0x123456, vertex_z=-504, vertex_bin=0,
                           window_sum=0xFFFF, associated=64, dropped=1, kept_neutral=2, crc=1)
    assert record >> 84 == 0xABC
    assert decode_vertex_record(record)["vertex_z"] == -504
    assert record.bit_length() <= 96


# REGISTERS

@pytest.mark.parametrize("write_offset, window_used", [(-1, 0), (0, 20), (1, 20)])
def test_write_at_the_decision_edge_reaches_the_next_event(write_offset, window_used):
    candidates = [cand(100, 0, 0, 0, 0), cand(50, 0, 0, 0, 16)]
    inputs = Inputs()
    place(inputs, range(10, 14), event_words(1, 1, 0, 0, candidates))
    place(inputs, range(100, 104), event_words(2, 2, 0, 0, candidates))
    inputs.write(10 + D + write_offset, "vertex_window", 0)
    result = simulate(inputs, 400)
    first, second = result.events
    assert first.registers.vertex_window == window_used
    assert second.registers.vertex_window == 0
    first_fields = decode_vertex_record(result.vtx_words[0][1])
    # Bins 32 and 33 tie, so z_v = 8 and both candidates are 8 away
    assert first_fields["associated"] == (0 if window_used == 0 else 2)


def test_signed_registers_read_back_as_written():
    inputs = Inputs()
    inputs.write(1, "central_a", 0xFE00)
    inputs.read(3, "central_a")
    inputs.write(4, 0x024, 0x1FFFF)
    inputs.read(6, 0x024)
    result = simulate(inputs, 10)
    assert result.apb == [(2, 0, 0), (4, 0xFE00, 0), (5, 0, 0), (7, 0xFFFF, 0)]
    assert result.registers_at(4).central_a == 0xFFFF


def test_apb_errors_and_read_only():
    inputs = Inputs()
    inputs.read(1, ref.ADDR_ID)
    inputs.read(3, ref.ADDR_LATENCY)
    inputs.write(5, ref.ADDR_ID, 1)
    inputs.write(7, "rmin2", 3, strb=0x7)
    inputs.read(9, 0x016)
    inputs.read(11, 0x034)
    inputs.read(13, "rmin2")
    inputs.read(15, ref.ADDR_COUNTER_CLEAR)
    inputs.read(17, ref.counter_address(5))
    result = simulate(inputs, 30)
    assert result.apb == [(2, 0x50555720, 0), (4, 0x5470, 0), (6, 0, 1), (8, 0, 1), (10, 0, 1),
                          (12, 0, 1), (14, 7, 0), (16, 0, 0), (18, 0, 1)]


# COUNTERS

def test_clear_meets_increment():
    inputs = Inputs()
    inputs.put(1, 0)
    inputs.put(2, 0)
    inputs.clear(5, 1 << ref.STRAY)
    result = simulate(inputs, 20)
    assert [result.counters_at(edge)[ref.STRAY] for edge in (3, 4, 5, 6)] == [0, 1, 1, 1]
    assert result.counters == [1, 0, 0, 0, 0]


def test_counter_saturates():
    unit = ref._Unit(Inputs(transfers=[(0, 0, 0), (1, 0, 0)]))
    unit.counters = [ref.COUNTER_MAX - 1] + [0] * 4
    result = unit.run(10)
    assert result.counters[ref.STRAY] == ref.COUNTER_MAX
    assert result.counters_at(3)[ref.STRAY] == ref.COUNTER_MAX


def test_increments_at_one_edge_are_all_added():
    words = event_words(3, 4, 0, 0, [cand(50)], count=5, crc=1)
    inputs = Inputs()
    place(inputs, [0, 1, 2], words)
    result = simulate(inputs, 300)
    assert result.counters_at(5) == [0, 0, 0, 1, 1]


# RESET

def test_reset_loses_events_in_flight_and_restores_registers():
    inputs = Inputs()
    inputs.write(0, "vertex_window", 40)
    first = event_words(1, 1, 0, 0, [cand(50), cand(60)])
    place(inputs, range(10, 14), first)
    second = event_words(2, 2, 0, 0, [cand(70)])
    place(inputs, range(60, 63), second)
    inputs.put(200, 0)                               # stray at 200, lands at 203
    inputs.reset(10 + L + 2, 10 + L + 5)             # cuts the first output event
    third = event_words(3, 3, 0, 0, [cand(80)])
    place(inputs, range(10 + L + 5, 10 + L + 8), third)
    result = simulate(inputs, 600)
    assert [w[0] for w in result.cand_words] == [10 + L, 11 + L] + [10 + 2 * L + 5 + k for k in range(3)]
    assert [w[0] for w in result.vtx_words] == [10 + 2 * L + 7]
    assert [e.fate for e in result.events] == ["reset", "reset", "output"]
    assert result.events[2].registers == Registers()
    assert result.counters_at(10 + L + 1) == [0] * 5


def test_reset_drops_pending_increment_and_then_counts_stray_rest():
    inputs = Inputs()
    inputs.put(10, 0)                                # lands at 13, after reset asserts
    inputs.reset(12, 14)
    words = event_words(1, 1, 0, 0, [cand(5)])
    place(inputs, [20, 21], words[:2])
    inputs.reset(22, 23)
    inputs.put(23, *words[2])                        # rest of the event is stray
    result = simulate(inputs, 300)
    assert result.counters == [1, 0, 0, 0, 0]
    assert result.cand_words == []
