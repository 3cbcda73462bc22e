import random

import pytest

from menu.model import reference as ref
from menu.model.kinematics import JET, TAU, Algo, Cut, Menu, PairCond, SumCond
from menu.model.reference import REG, Inputs, simulate
from menu.model.words import (crc32_words, decode_record, event_words, header_word, jet_word,
                              object_word, sums_word, tau_word, trailer_word)

L = ref.LATENCY
STRAY, MISSING, OVER, LENGTH, CRC = range(5)
ALWAYS = 1                            # cut 0 with multiplicity 0 is always true


def program(inputs, menu, edge=2, mode=1):
    """Writes the menu's nonzero registers and then MODE. Returns the edge after the MODE write."""
    edge = inputs.program(edge, [(address, value) for address, value in menu.to_registers()
                                 if value])
    if mode:
        inputs.write(edge, "CONTROL", 1)
    return edge + 3


def prescaled(*prescales, final_mask=0, veto_mask=0):
    menu = Menu(final_mask=final_mask, veto_mask=veto_mask)
    for a, prescale in enumerate(prescales):
        menu.algos[a] = Algo(true_mask=ALWAYS, prescale=prescale)
    return menu


def place(inputs, edge, items, gaps=()):
    """Puts items on consecutive edges from edge, with an idle edge after each position in gaps.
    Returns the edges used."""
    edges = []
    for position, (word, last) in enumerate(items):
        inputs.put(edge, word, last)
        edges.append(edge)
        edge += 1 + gaps.count(position)
    return edges


def simple_event(number, objects=(), **trailer):
    return event_words(header_word(number & 0xFFF, number), list(objects) or [jet_word(80, 0, 0)],
                       **trailer)


def counters_around(result, edge, k):
    return result.counters_at(edge - 1)[k], result.counters_at(edge)[k]


def record_fields(result):
    return [decode_record(tdata) for _, tdata, _, _ in result.records]


# RECORDS AND SCHEDULE

def test_record_of_an_evaluated_event():
    menu = prescaled(1, final_mask=1)
    inputs = Inputs()
    edge = program(inputs, menu)
    words = event_words(header_word(0x5A5, 0x12345), [jet_word(100, 3, 7), tau_word(50, -3, 9)])
    edges = place(inputs, edge + 4, words, gaps=(0, 1))
    result = simulate(inputs, edges[0] + L + 5)

    assert len(result.records) == 1
    record_edge, tdata, tuser, tlast = result.records[0]
    assert (record_edge, tuser, tlast) == (edges[0] + L, 0x5A5, 1)
    fields = decode_record(tdata)
    assert fields == {"zero_high": 0, "bx": 0x5A5, "event_number": 0x12345, "zero_low": 0,
                      "restart": 1, "config_mode": 0, "crc": 0, "length": 0, "over_length": 0,
                      "missing_trailer": 0, "evaluated": 1, "accept": 1, "passed": 1, "fired": 1}
    event = result.events[0]
    assert (event.h, event.c, event.close_reason) == (edges[0], edges[-1], "trailer")
    assert event.prescale_edge == edges[-1] + 18 and event.count_edge == edges[-1] + 20
    assert [(o.object_type, o.pt, o.eta, o.phi, o.index) for o in event.objects] == [
        (JET, 100, 3, 7, 0), (TAU, 50, -3, 9, 1)]
    assert result.counters == [0] * 5


def test_configuration_mode_event_has_no_decision():
    inputs = Inputs()
    edge = program(inputs, prescaled(1, final_mask=1), mode=0)
    edges = place(inputs, edge, simple_event(9))
    result = simulate(inputs, edges[0] + L)
    fields = record_fields(result)[0]
    assert fields["config_mode"] == 1 and fields["evaluated"] == 0
    assert fields["fired"] == fields["passed"] == fields["accept"] == fields["restart"] == 0
    assert result.events[0].conditions & ALWAYS
    assert result.running == [0] * ref.NUM_RATES


def test_records_leave_in_header_order_on_consecutive_edges():
    inputs = Inputs()
    for k in range(5):
        inputs.put(10 + k, header_word(k, k))
    edges = place(inputs, 15, simple_event(5))
    result = simulate(inputs, 300)
    assert [r[0] for r in result.records] == [110, 111, 112, 113, 114, 115]
    assert [r[2] for r in result.records] == [0, 1, 2, 3, 4, 5]
    assert result.counters[MISSING] == 5
    assert [e.c for e in result.events] == [11, 12, 13, 14, 15, edges[-1]]


def test_incomplete_run_mode_event_shows_its_fired_bits():
    menu = prescaled(1, final_mask=1)
    menu.cuts[1] = Cut(JET, pt_min=50, eta_max=1024, multiplicity=1)
    menu.algos[1] = Algo(true_mask=1 << 1, prescale=1)
    inputs = Inputs()
    edge = program(inputs, menu)
    inputs.put(edge, header_word(1, 1))
    inputs.put(edge + 1, jet_word(60, 0, 0))
    inputs.put(edge + 2, header_word(2, 2))
    inputs.put(edge + 3, trailer_word(0, crc32_words([header_word(2, 2)])), 1)
    result = simulate(inputs, edge + L + 10)
    first, second = record_fields(result)
    assert first["missing_trailer"] == 1 and first["evaluated"] == 0
    assert first["fired"] == 0b11 and first["passed"] == 0 and first["accept"] == 0
    assert second["evaluated"] == 1 and second["fired"] == 0b01 and second["passed"] == 0b01
    assert result.rates_at(edge + 500) == [0] * ref.NUM_RATES
    assert result.running[ref.RATE_EVALUATED] == 1 and result.running[0] == 1
    assert result.running[1] == 0


def test_length_and_crc_faults_stop_evaluation():
    inputs = Inputs()
    edge = program(inputs, prescaled(1, final_mask=1))
    edges = place(inputs, edge, simple_event(1, count=2))
    edges2 = place(inputs, edges[-1] + 1, simple_event(2, crc=5))
    result = simulate(inputs, edges2[-1] + L)
    first, second = record_fields(result)
    assert (first["length"], first["crc"], first["evaluated"], first["fired"]) == (1, 0, 0, 1)
    assert (second["length"], second["crc"], second["evaluated"], second["fired"]) == (0, 1, 0, 1)
    assert counters_around(result, edges[-1] + 3, LENGTH) == (0, 1)
    assert counters_around(result, edges2[-1] + 3, CRC) == (0, 1)
    assert result.running == [0] * ref.NUM_RATES


# FRAMING

def test_timeout_and_its_priorities():
    inputs = Inputs()
    head = header_word(2, 2)
    trailer = trailer_word(0, crc32_words([head]))
    # Trailer at age 72 wins against the timeout
    t1 = 10
    inputs.put(t1, head)
    inputs.put(t1 + 72, trailer, 1)
    # Header at age 72 closes the event and opens its own
    t2 = 100
    inputs.put(t2, head)
    inputs.put(t2 + 72, head)
    inputs.put(t2 + 73, trailer, 1)
    # An object word at age 72 is stray, and so is the trailer after it
    t3 = 300
    inputs.put(t3, head)
    inputs.put(t3 + 72, jet_word(1, 0, 0))
    inputs.put(t3 + 73, trailer_word(1, 0), 1)
    # Nothing after the header
    t4 = 500
    inputs.put(t4, head)
    result = simulate(inputs, 700)

    closes = [(e.h, e.close_reason, e.c - e.h) for e in result.events]
    assert closes == [(t1, "trailer", 72), (t2, "header", 72), (t2 + 72, "trailer", 1),
                      (t3, "timeout", 72), (t4, "timeout", 72)]
    assert counters_around(result, t2 + 75, MISSING) == (0, 1)
    assert counters_around(result, t3 + 75, MISSING) == (1, 2)
    assert counters_around(result, t3 + 75, STRAY) == (0, 1)
    assert counters_around(result, t3 + 76, STRAY) == (1, 2)
    assert result.counters == [2, 3, 0, 0, 0]
    assert [r[0] for r in result.records] == [t1 + L, t2 + L, t2 + 72 + L, t3 + L, t4 + L]
    assert [f["missing_trailer"] for f in record_fields(result)] == [0, 1, 0, 1, 1]


def test_stray_words_outside_and_inside_events():
    inputs = Inputs()
    inputs.put(0, trailer_word(0, 0), 1)
    inputs.put(1, jet_word(1, 1, 1))
    inputs.put(2, header_word(1, 1) | 1 << 60)           # reserved bit
    head = header_word(3, 3)
    body = [jet_word(5, 0, 0), (0x1234, 0), (jet_word(6, 0, 0), 1), (tau_word(7, 0, 0), 0)]
    edges = place(inputs, 5, event_words(head, body))
    result = simulate(inputs, edges[-1] + L + 1)
    event = result.events[0]
    assert event.complete and not event.crc_fault and not event.length
    assert event.received == 2 and [o.pt for o in event.objects] == [5, 7]
    assert result.counters[STRAY] == 5
    assert counters_around(result, 3, STRAY) == (0, 1)
    assert counters_around(result, edges[2] + 3, STRAY) == (3, 4)


# OBJECT RULES

def test_type_limits_count_over_length_once():
    head = header_word(4, 4)
    body = [jet_word(10 + k, 0, 0) for k in range(14)] + [tau_word(k, 0, 0) for k in range(9)]
    body += [sums_word(100, 1, 2), sums_word(200, 3, 4)]
    inputs = Inputs()
    edges = place(inputs, 0, event_words(head, body))
    result = simulate(inputs, edges[-1] + L + 1)
    event = result.events[0]
    assert event.over_length and event.received == 25 and not event.length
    assert [o.pt for o in event.objects] == list(range(10, 22)) + list(range(8))
    assert [o.index for o in event.objects] == list(range(20))
    assert (event.ht, event.mhtx, event.mhty) == (100, 1, 2)
    assert counters_around(result, edges[13] + 3, OVER) == (0, 1)
    assert result.counters == [0, 0, 1, 0, 0]
    assert record_fields(result)[0]["over_length"] == 1


def test_65th_word_and_malformed_objects():
    head = header_word(5, 5)
    body = [jet_word(1, 0, 0)] * 12 + [tau_word(1, 0, 0)] * 8 + [sums_word(1, 0, 0)]
    body += [object_word(3, 1, 0, 0)] * 40 + [jet_word(1, 0, 0, reserved=1)] * 3
    body += [jet_word(2, 0, 0), tau_word(2, 0, 0)]
    assert len(body) == 66
    inputs = Inputs()
    inputs.write(1, "CONTROL", 1)
    edges = place(inputs, 5, event_words(head, body))
    result = simulate(inputs, edges[-1] + L + 1)
    event = result.events[0]
    assert event.received == 66 and not event.length and not event.crc_fault
    assert len(event.objects) == 20 and event.over_length and event.evaluated
    assert counters_around(result, edges[65] + 3, OVER) == (0, 1)
    assert result.counters == [43, 0, 1, 0, 0]


def test_malformed_objects_stay_received_words():
    body = [object_word(3, 1, 0, 0), jet_word(1, 0, 0, reserved=0x7F), jet_word(9, 0, 0)]
    inputs = Inputs()
    place(inputs, 0, event_words(header_word(1, 1), body))
    result = simulate(inputs, 200)
    event = result.events[0]
    assert event.received == 3 and not event.length
    assert [o.pt for o in event.objects] == [9]
    assert result.counters == [2, 0, 0, 0, 0]


def test_malformed_object_past_the_64th_word():
    body = [object_word(3, 1, 0, 0)] * 65
    inputs = Inputs()
    edges = place(inputs, 0, event_words(header_word(1, 1), body))
    result = simulate(inputs, 200)
    # The 65th word is only over-length, because the first rule that matches decides.
    assert result.counters == [64, 0, 1, 0, 0]
    assert counters_around(result, edges[65] + 3, STRAY) == (64, 64)
    assert counters_around(result, edges[65] + 3, OVER) == (0, 1)


# CONDITIONS THROUGH AN EVENT

def test_pair_sum_and_multiplicity_conditions():
    menu = Menu(final_mask=0b111)
    menu.cuts[0] = Cut(JET, pt_min=40, eta_max=1024, multiplicity=2)
    menu.cuts[1] = Cut(TAU, pt_min=40, eta_max=1024, multiplicity=1)
    menu.sums[0] = SumCond(False, 500)
    menu.sums[3] = SumCond(True, 500)
    menu.pairs[0] = PairCond(0, 0, mass=True, mass_min=30000, mass_max=50000)
    menu.pairs[7] = PairCond(0, 1, dphi=True, dphi_min=256, dphi_max=256)
    menu.algos[0] = Algo(true_mask=1 << 20, prescale=1)
    menu.algos[1] = Algo(true_mask=1 << 27 | 1 << 16, prescale=1)
    menu.algos[2] = Algo(true_mask=1 << 18, false_mask=1 << 1, prescale=1)
    inputs = Inputs()
    edge = program(inputs, menu)
    back_to_back = [jet_word(400, 0, 0), jet_word(400, 0, 512), tau_word(40, 0, 256),
                    sums_word(500, 300, 400)]
    square = [jet_word(400, 0, 0), jet_word(400, 0, 256), sums_word(499, 300, 399)]
    edges = place(inputs, edge, event_words(header_word(1, 1), back_to_back))
    place(inputs, edges[-1] + 1, event_words(header_word(2, 2), square))
    result = simulate(inputs, edge + 300)
    first, second = result.events
    # Cuts 2 to 15, sums 1 and 2 and pairs 1 to 6 are left at zero, so they are always true
    # (pairs when two jets pass cut 0)
    assert first.conditions == 0xFFFFFFF
    assert first.fired == 0b011
    assert second.conditions == 0b0111_1110 << 20 | 0b0110 << 16 | 0xFFFD
    assert second.fired == 0b100


def test_final_or_and_veto():
    menu = prescaled(1, 0, 1, final_mask=0b011)
    menu.algos[3] = Algo(true_mask=1 << 16, prescale=0)  # sum condition 0 with HT >= 100
    menu.sums[0] = SumCond(False, 100)
    menu.veto_mask = 1 << 3
    inputs = Inputs()
    edge = program(inputs, menu)
    edges = place(inputs, edge, simple_event(1, [jet_word(1, 0, 0), sums_word(99, 0, 0)]))
    edges = place(inputs, edges[-1] + 1, simple_event(2, [sums_word(100, 0, 0)]))
    result = simulate(inputs, edges[-1] + L)
    first, second = record_fields(result)
    assert (first["fired"], first["passed"], first["accept"]) == (0b0111, 0b101, 1)
    assert (second["fired"], second["passed"], second["accept"]) == (0b1111, 0b101, 0)
    assert result.running[ref.RATE_ACCEPT] == 1 and result.running[3] == 1


# PRESCALES

def run_events(inputs, edge, count, spacing=6, faults=None):
    """count events of one jet each, spacing edges apart. faults maps an event's position to
    the trailer fields it overrides."""
    starts = []
    for k in range(count):
        starts.append(place(inputs, edge, simple_event(k, **(faults or {}).get(k, {})))[0])
        edge += spacing
    return starts, edge


def passed_bits(result):
    return [f["passed"] for f in record_fields(result)]


def test_prescale_sequences():
    inputs = Inputs()
    edge = program(inputs, prescaled(0, 1, 2, 3, final_mask=0b0001))
    starts, edge = run_events(inputs, edge, 7)
    inputs.write(edge + 30, "LATCH", 1)
    for i in (0, 1, 2, 3, 32, 33, 34, 35, 64, 65):
        inputs.read(edge + 33 + 3 * i, f"RATE{i}")
    result = simulate(inputs, edge + 300)
    assert [f["fired"] for f in record_fields(result)] == [0b1111] * 7
    assert passed_bits(result) == [0b0010, 0b0110, 0b1010, 0b0110, 0b0010, 0b1110, 0b0010]
    assert [f["accept"] for f in record_fields(result)] == [0] * 7
    assert [r.prdata for r in result.apb[-10:]] == [7, 7, 7, 7, 0, 7, 3, 2, 0, 7]
    assert result.prescale_counters_at(edge + 300)[:4] == [0, 0, 1, 1]


def test_events_not_evaluated_leave_the_counters():
    inputs = Inputs()
    edge = program(inputs, prescaled(2, final_mask=1))
    starts, edge = run_events(inputs, edge, 4, faults={1: {"crc": 1}, 2: {"count": 0}})
    result = simulate(inputs, edge + L)
    assert passed_bits(result) == [0, 0, 0, 1]
    assert [f["evaluated"] for f in record_fields(result)] == [1, 0, 0, 1]


@pytest.mark.parametrize("offset,marks,passes", [
    (-1, [1, 0, 0, 1, 0], [0, 0, 1, 0, 0]),            # write after the header: the next is marked
    (0, [1, 0, 0, 1, 0], [0, 0, 1, 0, 0]),             # write at the header's edge: the same
    (1, [1, 0, 1, 0, 0], [0, 0, 0, 0, 1]),             # write before the header: it is marked
])
def test_restart_mark_around_a_header(offset, marks, passes):
    inputs = Inputs()
    edge = program(inputs, prescaled(3, final_mask=1))
    starts, edge = run_events(inputs, edge, 5, spacing=40)
    inputs.write(starts[2] - offset, "CONTROL", 1)
    result = simulate(inputs, edge + L)
    assert [f["restart"] for f in record_fields(result)] == marks
    assert [e.restart for e in result.events] == [bool(m) for m in marks]
    assert passed_bits(result) == passes
    assert all(e.run_mode for e in result.events)


def test_armed_restart_and_a_new_write_at_the_same_header():
    inputs = Inputs()
    edge = program(inputs, prescaled(1))
    starts, edge = run_events(inputs, edge, 5, spacing=10)
    inputs.write(starts[2] - 5, "CONTROL", 1)
    inputs.write(starts[2], "CONTROL", 1)
    result = simulate(inputs, edge + L)
    assert [e.restart for e in result.events] == [True, False, True, True, False]


def test_mode_one_at_a_configuration_header_marks_the_next():
    inputs = Inputs()
    edge = program(inputs, prescaled(1), mode=0)
    starts, edge = run_events(inputs, edge, 3)
    inputs.write(starts[0], "CONTROL", 1)
    result = simulate(inputs, edge + L)
    assert [e.run_mode for e in result.events] == [False, True, True]
    assert [e.restart for e in result.events] == [False, True, False]


def test_restart_of_a_marked_event_that_is_not_evaluated():
    inputs = Inputs()
    edge = program(inputs, prescaled(3, final_mask=1))
    starts, edge = run_events(inputs, edge, 2, spacing=30)
    inputs.write(edge, "CONTROL", 1)
    more, edge = run_events(inputs, edge + 3, 4, faults={0: {"crc": 0}})
    result = simulate(inputs, edge + L)
    assert [e.restart for e in result.events] == [True, False, True, False, False, False]
    assert [e.evaluated for e in result.events] == [True, True, False, True, True, True]
    assert passed_bits(result) == [0, 0, 0, 0, 0, 1]
    marked = result.events[2]
    counters = result.prescale_counters_at
    assert counters(marked.prescale_edge - 1)[0] == 2 and counters(marked.prescale_edge)[0] == 0


def test_events_of_the_old_run_advance_before_the_restart():
    inputs = Inputs()
    edge = program(inputs, prescaled(3, final_mask=1))
    edges = place(inputs, edge, simple_event(0))
    edges = place(inputs, edges[-1] + 1, simple_event(1))
    close = edges[-1]
    inputs.write(close + 2, "CONTROL", 1)
    starts, edge = run_events(inputs, close + 5, 3)
    result = simulate(inputs, edge + L)
    events = result.events
    assert events[1].prescale_edge > close + 2
    assert result.prescale_counters_at(events[1].prescale_edge)[0] == 2
    assert [e.restart for e in events] == [True, False, True, False, False]
    assert passed_bits(result) == [0, 0, 0, 0, 1]


def test_mode_zero_then_one_before_the_rise():
    inputs = Inputs()
    edge = program(inputs, prescaled(3, final_mask=1))
    starts, edge = run_events(inputs, edge, 2)
    inputs.write(edge, "CONTROL", 0)
    inputs.write(edge + 1, "CONTROL", 1)
    inputs.read(edge + 50, "STATUS")
    inputs.write(edge + 53, "PRESCALE0", 1)
    more, edge = run_events(inputs, edge + 60, 3)
    result = simulate(inputs, edge + L, rise="earliest")
    assert [(r.prdata, r.pslverr) for r in result.apb[-2:]] == [(0, 0), (0, 1)]
    assert [e.restart for e in result.events] == [True, False, True, False, False]
    assert passed_bits(result) == [0, 0, 0, 0, 1]


# RATE COUNTERS

@pytest.mark.parametrize("offset,first,second", [(-1, 1, 1), (0, 1, 1), (1, 2, 0)])
def test_latch_around_a_counting_edge(offset, first, second):
    inputs = Inputs()
    edge = program(inputs, prescaled(1, final_mask=1))
    starts, edge = run_events(inputs, edge, 2, spacing=40)
    result = simulate(inputs, edge + L)
    counting = result.events[1].count_edge

    inputs.write(counting + offset, "LATCH", 1)
    inputs.read(counting + offset + 3, "RATE65")
    inputs.write(counting + 10, "LATCH", 1)
    inputs.read(counting + 13, "RATE65")
    inputs.read(counting + 16, "RATE64")
    inputs.read(counting + 19, "RATE32")
    result = simulate(inputs, edge + L)
    assert [r.prdata for r in result.apb[-5:-2:2]] == [first, second]
    assert [r.prdata for r in result.apb[-2:]] == [second, second]
    assert result.latches == [counting + offset, counting + 10]
    assert result.running_at(counting + offset)[ref.RATE_EVALUATED] == (offset == 0)


def test_latch_keeps_the_running_count_out_of_reach_and_zero_bit_ignored():
    inputs = Inputs()
    edge = program(inputs, prescaled(1, final_mask=1))
    starts, edge = run_events(inputs, edge, 3)
    inputs.write(edge + 30, "LATCH", 2)
    inputs.read(edge + 33, "RATE65")
    inputs.read(edge + 36, "LATCH")
    inputs.write(edge + 39, "LATCH", 1, strb=0x7)
    inputs.write(edge + 42, "LATCH", 3)
    inputs.read(edge + 45, "RATE65")
    inputs.read(edge + 48, "RATE0")
    result = simulate(inputs, edge + 60)
    assert [(r.prdata, r.pslverr) for r in result.apb[-6:]] == [
        (0, 0), (0, 0), (0, 1), (0, 0), (3, 0), (3, 0)]


# FAULT COUNTERS

def test_counter_clear_at_an_increment_keeps_the_increment():
    inputs = Inputs()
    for edge in (0, 1, 2):
        inputs.put(edge, 0x1234)
    inputs.read(4, "COUNTER0")
    inputs.write(5, "COUNTER_CLEAR", 1 << STRAY | 1 << CRC)
    inputs.read(10, "COUNTER0")
    result = simulate(inputs, 20)
    assert [result.counters_at(e)[STRAY] for e in (2, 3, 4, 5)] == [0, 1, 2, 1]
    assert [r.prdata for r in result.apb] == [1, 0, 1]


def test_counter_saturation():
    unit = ref._MenuUnit(Inputs(), None, "latest")
    unit.counters[STRAY] = 0xFFFFFFFF
    unit.pending_counts[0] = [STRAY, STRAY]
    unit._count_faults(0, None)
    assert unit.counters[STRAY] == 0xFFFFFFFF
    unit.running[5] = 0xFFFFFFFF
    event = ref.Event(0, 0, 0, 0, True, 0, fired=1 << 5, evaluated=True, c=0)
    unit.count_stage[20] = event
    unit._count_rates(20, None)
    assert unit.running[5] == 0xFFFFFFFF and unit.running[ref.RATE_EVALUATED] == 1


# REGISTERS

def test_reset_values_and_access_rules():
    inputs = Inputs()
    edge = 2
    for name in ref.RESET_VALUES:
        inputs.read(edge, name)
        edge += 3
    bad = [(0, 0x002, 0), (0, 0x01C, 0), (0, 0x10C, 0), (0, 0x2FC, 0), (0, 0x094, 0),
           (0, 0x480, 0), (0, 0x608, 0), (0, 0x050, 0), (1, REG["ID"], 0xF),
           (1, REG["STATUS"], 0xF), (1, REG["COUNTER4"], 0xF), (1, REG["RATE65"], 0xF),
           (1, REG["CONTROL"], 0x7), (1, REG["CUT_PT3"], 0xE), (1, 0x21C, 0xF)]
    for write, address, strb in bad:
        inputs.apb.append((edge, write, address, 0x5A5A5A5A, strb))
        edge += 3
    inputs.read(edge, "CONTROL")
    result = simulate(inputs, edge + 5)
    values = [(r.prdata, r.pslverr) for r in result.apb]
    count = len(ref.RESET_VALUES)
    assert values[:count] == [(value, 0) for value in ref.RESET_VALUES.values()]
    assert values[count:-1] == [(0, 1)] * len(bad)
    assert values[-1] == (0, 0)
    assert ref.RESET_VALUES["LATENCY"] == 0x00101464
    assert count == 9 + 4 + 5 + 48 + 56 + 64 + 32 + 66
    assert all(r.edge == a[0] + 1 for r, a in zip(result.apb, inputs.apb))


def test_configuration_registers_hold_their_bits_only():
    inputs = Inputs()
    names = ["FINAL_MASK", "SUM2", "CUT_CTRL5", "CUT_PT5", "CUT_ETA5", "PAIR_CTRL1", "PAIR_DETA1",
             "PAIR_DPHI1", "PAIR_DR2_MIN1", "PAIR_DR2_MAX1", "PAIR_MASS_MAX1", "ALGO_TRUE9",
             "ALGO_FALSE9", "PRESCALE31", "CONTROL"]
    edge = 2
    for name in names:
        inputs.write(edge, name, 0xFFFFFFFF)
        inputs.read(edge + 3, name)
        edge += 6
    inputs.read(edge, REG["CONTROL"] | 0x1000)           # PADDR is 12 bits wide
    result = simulate(inputs, edge + 5)
    reads = [r.prdata for r in result.apb[1::2]]
    assert reads == [0xFFFFFFFF, 0x800FFFFF, 0xFFFF1F01, 0xFFFF, 0x7FF, 0xFFF, 0x0FFF0FFF,
                     0x03FF03FF, 0x1FFFF, 0x1FFFF, 0xFFFFFFFF, 0x0FFFFFFF, 0x0FFFFFFF, 0xFFFFFF,
                     1]
    assert result.apb[-1].prdata == 1


def test_configuration_writes_refused_in_run_mode():
    inputs = Inputs()
    inputs.write(2, "CUT_PT0", 7)
    inputs.write(5, "CONTROL", 1)
    inputs.write(8, "CUT_PT0", 9)
    inputs.read(11, "CUT_PT0")
    inputs.read(14, "STATUS")
    inputs.write(17, "LATCH", 1)
    inputs.write(20, "COUNTER_CLEAR", 0x1F)
    result = simulate(inputs, 30)
    assert [(r.prdata, r.pslverr) for r in result.apb] == [
        (0, 0), (0, 0), (0, 1), (7, 0), (0, 0), (0, 0), (0, 0)]


# CONFIG_ACTIVE

def config_case(mode_zero_offset, observed=None, rise="latest"):
    """One run-mode event, MODE = 0 at its close plus offset, and STATUS reads on every edge
    from the close to 30 edges after it."""
    inputs = Inputs()
    edge = program(inputs, prescaled(1))
    edges = place(inputs, edge, simple_event(1))
    close = edges[-1]
    inputs.write(close + mode_zero_offset, "CONTROL", 0)
    reads = [e for e in range(close - 2, close + 40) if e != close + mode_zero_offset]
    for read in reads:
        inputs.read(read, "STATUS")
    result = simulate(inputs, close + 200, observed=observed, rise=rise)
    status = {r.edge - 1: r.prdata for r in result.apb[-len(reads):]}
    return result, close, status


@pytest.mark.parametrize("rise,offset", [("latest", 3), ("earliest", 1)])
def test_config_active_window_after_the_final_stage(rise, offset):
    result, close, status = config_case(5, rise=rise)
    x = close + 19
    assert result.episodes[-1].rise == x + offset
    assert all(value == int(read > x + offset) for read, value in status.items())


def test_config_active_window_after_a_late_mode_write():
    result, close, status = config_case(25)
    w = close + 25
    assert result.episodes[-1].rise == w + 3
    assert all(value == int(read > w + 3) for read, value in status.items() if read != w)


def test_config_active_follows_the_observed_rise():
    result, close, status = config_case(5)
    x = close + 19
    observed = {read: (int(read > x + 2), 0) for read in status}
    result, close, status = config_case(5, observed)
    assert result.episodes[-1].rise == x + 2
    assert all(value == int(read > x + 2) for read, value in status.items())
    assert result.problems == []


def test_config_active_seen_before_its_window_is_a_problem():
    result, close, status = config_case(5)
    x = close + 19
    observed = {read: (int(read > x), 0) for read in status}
    result, close, status = config_case(5, observed)
    assert status[x + 1] == 0
    assert len(result.problems) == 1 and f"edge {x + 1}" in result.problems[0]
    assert result.episodes[-1].rise == x + 1


def test_configuration_write_inside_the_window_follows_the_answer():
    for pslverr in (0, 1):
        inputs = Inputs()
        inputs.write(2, "CONTROL", 1)
        inputs.write(5, "CONTROL", 0)
        inputs.write(7, "CUT_PT0", 11)
        inputs.read(20, "CUT_PT0")
        result = simulate(inputs, 30, observed={7: (0, pslverr)}, rise="earliest")
        assert [(r.prdata, r.pslverr) for r in result.apb[-2:]] == [
            (0, pslverr), (0 if pslverr else 11, 0)]
        assert result.episodes[-1].rise == (7 if pslverr else 6)


def test_mode_one_clears_config_active_at_its_own_edge():
    inputs = Inputs()
    inputs.write(2, "CONTROL", 1)
    inputs.write(5, "CONTROL", 0)
    inputs.write(6, "CONTROL", 1)                        # the latest rise would be at 8
    inputs.read(7, "STATUS")
    inputs.read(30, "STATUS")
    result = simulate(inputs, 40, rise="earliest")
    assert [r.prdata for r in result.apb[-2:]] == [0, 0]
    assert result.episodes[-1].rise is None and result.episodes[-1].ended == 6


# RESET

def test_reset_drops_records_counts_and_transfers():
    inputs = Inputs()
    edge = program(inputs, prescaled(1, final_mask=1))
    first = place(inputs, edge, simple_event(1))
    second = place(inputs, first[-1] + 1, simple_event(2))
    inputs.put(second[-1] + 1, 0x55)
    reset_at = first[0] + L + 1
    inputs.reset(reset_at, reset_at + 3)
    inputs.read(reset_at - 1, "STATUS")                  # access phase cut by reset
    inputs.read(reset_at + 3, "STATUS")                  # setup phase sampled in reset
    inputs.read(reset_at + 6, "CONTROL")
    after = place(inputs, reset_at + 3, simple_event(3))
    result = simulate(inputs, reset_at + 300)

    assert [r[0] for r in result.records] == [first[0] + L, after[0] + L]
    assert [e.lost for e in result.events] == [False, True, False]
    assert result.events[2].restart is False and not result.events[2].run_mode
    assert [r.answered for r in result.apb[-3:]] == [False, False, True]
    assert result.apb[-1].prdata == 0
    assert result.counters_at(reset_at - 1)[STRAY] == 1
    assert result.counters == [0] * 5
    assert result.running == [0] * ref.NUM_RATES


def test_reset_inside_an_event_turns_its_rest_into_stray_words():
    inputs = Inputs()
    edges = place(inputs, 0, simple_event(1, [jet_word(1, 0, 0)] * 6))
    inputs.reset(3, 5)
    result = simulate(inputs, 200)
    assert result.events[0].close_reason == "reset" and result.events[0].lost
    assert result.counters[STRAY] == len(edges) - 5
    assert result.records == []


# RANDOM TRAFFIC

def random_menu(rng):
    menu = Menu(final_mask=rng.getrandbits(32), veto_mask=rng.getrandbits(32) & rng.getrandbits(32))
    for k in range(16):
        menu.cuts[k] = Cut(rng.randint(0, 1), rng.randint(0, 300), rng.randint(200, 1024),
                           rng.choice([0, 0x0F]), rng.choice([0, 0x05]), rng.randint(0, 3))
    for s in range(4):
        menu.sums[s] = SumCond(rng.random() < 0.5, rng.randint(0, 2000))
    for p in range(8):
        menu.pairs[p] = PairCond(rng.randint(0, 15), rng.randint(0, 15), rng.random() < 0.5,
                                 rng.random() < 0.5, rng.random() < 0.5, rng.random() < 0.5,
                                 0, rng.randint(0, 800), 0, rng.randint(0, 512), 0,
                                 rng.randint(0, 131071), 0, rng.randint(0, 1 << 20))
    for a in range(32):
        menu.algos[a] = Algo(rng.getrandbits(28) & rng.getrandbits(28) & rng.getrandbits(28),
                             rng.getrandbits(28) & rng.getrandbits(28) & rng.getrandbits(28),
                             rng.randint(0, 4))
    return menu


def random_items(rng, number):
    objects = []
    for _ in range(rng.randint(0, 24)):
        kind = rng.random()
        if kind < 0.6:
            objects.append(jet_word(rng.randint(0, 600), rng.randint(-1024, 1023),
                                    rng.randint(0, 1023), rng.getrandbits(8)))
        elif kind < 0.9:
            objects.append(tau_word(rng.randint(0, 600), rng.randint(-1024, 1023),
                                    rng.randint(0, 1023), rng.getrandbits(8)))
        else:
            objects.append(sums_word(rng.randint(0, 3000), rng.randint(-1500, 1500),
                                     rng.randint(-1500, 1500)))
    fault = rng.random()
    if fault < 0.05:
        items = event_words(header_word(number & 0xFFF, number), objects, crc=rng.getrandbits(32))
    elif fault < 0.1:
        items = event_words(header_word(number & 0xFFF, number), objects, count=99)
    elif fault < 0.15:
        items = event_words(header_word(number & 0xFFF, number), objects)[:-1]
    elif fault < 0.2:
        items = event_words(header_word(number & 0xFFF, number), objects + [(0x77, 0)])
    else:
        items = event_words(header_word(number & 0xFFF, number), objects)
    spread = []
    for item in items:
        spread.append(item)
        if rng.random() < 0.2:
            spread.append(None)
    return spread


def test_random_traffic_keeps_the_invariants():
    rng = random.Random(12)
    inputs = Inputs()
    edge = program(inputs, random_menu(rng))
    for number in range(150):
        edge = inputs.play(edge, random_items(rng, number))
        if number == 75:
            inputs.write(edge - 3, "CONTROL", 1)
    inputs.write(edge + 30, "LATCH", 1)
    result = simulate(inputs, edge + L + 10)

    events = result.events
    assert [r[0] for r in result.records] == [e.h + L for e in events]
    evaluated = 0
    for (_, tdata, tuser, tlast), event in zip(result.records, events):
        fields = decode_record(tdata)
        assert tuser == event.bx == fields["bx"] and tlast == 1
        assert fields["passed"] & ~fields["fired"] == 0
        assert not fields["accept"] or fields["evaluated"]
        assert fields["evaluated"] == event.evaluated
        assert event.c - event.h <= 72
        evaluated += event.evaluated
    copies = result.rates
    assert copies[ref.RATE_EVALUATED] == evaluated > 50
    assert copies[ref.RATE_ACCEPT] == sum(e.accept for e in events) > 0
    for a in range(32):
        assert copies[a] == sum(e.fired >> a & 1 for e in events if e.evaluated)
        assert copies[32 + a] == sum(e.passed >> a & 1 for e in events)
    assert result.counters[MISSING] == sum(e.missing_trailer for e in events)
    assert result.counters[CRC] == sum(e.crc_fault for e in events) > 0
    assert result.counters[LENGTH] == sum(e.length for e in events) > 0
    assert sum(e.restart for e in events) == 2
