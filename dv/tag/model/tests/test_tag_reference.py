import random

import pytest

from tag.model import reference as ref
from tag.model.forest import Forest, leaf_address, node_address
from tag.model.reference import REG, Inputs, simulate
from tag.model.words import (crc32_words, decode_output_trailer, decode_result_word, event_words,
                             feature_word, header_word, jet_words, output_trailer_word, result_word,
                             trailer_word)
from tag.top.tag_stimulus import EventSource, corrupt, run_mode_writes, slot_items

L = ref.LATENCY
STRAY, MISSING, OVER, LENGTH, CRC, BROKEN = range(6)


def load(inputs, forest, edge=10, mode=1):
    """Writes every table entry, BIAS and the working points, then MODE, one transfer every
    three edges. Returns the edge after the MODE write."""
    writes = run_mode_writes(forest)
    if not mode:
        writes = writes[:-1]
    for address, value in writes:
        inputs.write(edge, address, value)
        edge += 3
    return edge


def loaded(seed=1, mode=1):
    forest = Forest.random(random.Random(seed))
    inputs = Inputs()
    edge = load(inputs, forest, mode=mode)
    return inputs, forest, edge


def place(inputs, edge, words, gaps=()):
    """Puts words on consecutive edges from edge, with idle edges after the positions in gaps."""
    edges = []
    for position, (word, last) in enumerate(words):
        inputs.put(edge, word, last)
        edges.append(edge)
        edge += 1 + gaps.count(position)
    return edges


def jets(rng, count):
    return [[rng.randint(-3000, 3000) for _ in range(16)] for _ in range(count)]


def body_of(jet_list):
    return [word for features in jet_list for word in jet_words(features)]


def counters_around(result, edge, k):
    return result.counters_at(edge - 1)[k], result.counters_at(edge)[k]


# SCHEDULE AND OUTPUT WORDS

def test_run_mode_event_schedule_and_words():
    inputs, forest, edge = loaded()
    rng = random.Random(2)
    jet_list = jets(rng, 3)
    head = header_word(0x5A5, 1234)
    words = event_words(head, body_of(jet_list))
    edges = place(inputs, edge + 5, words, gaps=(0, 2, 6, 9))
    result = simulate(inputs, edges[-1] + L + 5)

    out = result.words
    assert [w[0] for w in out] == [edges[0] + L, edges[4] + L, edges[8] + L, edges[12] + L,
                                   edges[13] + L]
    assert out[0][1:] == (head, 0x5A5, 0)
    results = []
    for ordinal, features in enumerate(jet_list):
        score = forest.score(features)
        word = result_word(ordinal, forest.passes(score), score, features[1], features[0])
        assert out[1 + ordinal][1:] == (word, 0x5A5, 0)
        results.append(word)
    crc = crc32_words([head, *results])
    assert out[4][1:] == (output_trailer_word(3, crc), 0x5A5, 1)
    assert result.counters == [0] * 6
    assert result.complete_events()[0].run_mode


def test_config_mode_event_leaves_header_and_empty_trailer():
    inputs, forest, edge = loaded(mode=0)
    head = header_word(7, 8)
    words = event_words(head, body_of(jets(random.Random(3), 2)))
    edges = place(inputs, edge, words)
    result = simulate(inputs, edges[-1] + L + 1)
    assert [w[0] for w in result.words] == [edges[0] + L, edges[-1] + L]
    trailer = decode_output_trailer(result.words[1][1])
    assert trailer["count"] == 0 and trailer["config_mode"] == 1
    assert trailer["crc"] == crc32_words([head])


def test_length_and_crc_faults_invert_the_output_crc():
    inputs, forest, edge = loaded()
    rng = random.Random(4)
    for count, crc, flags in ((None, 1, {"crc_flag": 1}), (5, None, {"length": 1})):
        head = header_word(1, edge)
        body = body_of(jets(rng, 1))
        words = event_words(head, body, count=count, crc=crc)
        edges = place(inputs, edge, words)
        edge = edges[-1] + 5
    result = simulate(inputs, edge + L)
    events = result.complete_events()
    assert [e.crc_fault for e in events] == [True, False]
    assert [e.length for e in events] == [False, True]
    for event in events:
        trailer = decode_output_trailer(event.words[-1][1])
        good = crc32_words([event.header, event.words[1][1]])
        assert trailer["crc"] == good ^ 0xFFFFFFFF
        assert trailer["count"] == 1
    assert result.counters == [0, 0, 0, 1, 1, 0]


def test_header_before_mode_write_edge_is_configuration_mode():
    """MODE just before the header's edge decides, so a header at the write's edge is not run mode."""
    forest = Forest.random(random.Random(5))
    inputs = Inputs()
    edge = load(inputs, forest, mode=0)
    inputs.write(edge, "CONTROL", 1)
    first = event_words(header_word(1, 1), body_of(jets(random.Random(1), 1)))
    second = event_words(header_word(1, 2), body_of(jets(random.Random(1), 1)))
    place(inputs, edge, first)
    place(inputs, edge + 20, second)
    result = simulate(inputs, edge + 200)
    assert [e.run_mode for e in result.events] == [False, True]


# FRAMING

def test_timeout_edge():
    inputs, forest, edge = loaded()
    t_h = edge
    head = header_word(2, 2)
    # Trailer at age 72 wins against the timeout
    inputs.put(t_h, head)
    inputs.put(t_h + 72, trailer_word(0, crc32_words([head])), 1)
    # Header at age 72 closes the event as incomplete and opens its own
    t2 = t_h + 100
    inputs.put(t2, head)
    inputs.put(t2 + 72, head)
    inputs.put(t2 + 73, trailer_word(0, crc32_words([head])), 1)
    # A feature word at age 72 is stray, and so is a trailer at age 73
    t3 = t2 + 200
    inputs.put(t3, head)
    inputs.put(t3 + 72, feature_word(0, [0, 0, 0, 0]))
    inputs.put(t3 + 73, trailer_word(1, 0), 1)
    result = simulate(inputs, t3 + 300)

    reasons = [(e.t_h - t_h, e.close_reason, e.close_edge - e.t_h) for e in result.events]
    assert reasons == [(0, "trailer", 72), (100, "header", 72), (172, "trailer", 1),
                       (300, "timeout", 72)]
    assert counters_around(result, t2 + 75, MISSING) == (0, 1)
    assert counters_around(result, t3 + 75, MISSING) == (1, 2)
    assert counters_around(result, t3 + 75, STRAY) == (0, 1)
    assert counters_around(result, t3 + 76, STRAY) == (1, 2)
    assert [w[0] - L for w in result.words] == [t_h, t_h + 72, t2 + 72, t2 + 73]


def test_timeout_without_a_word():
    inputs = Inputs()
    inputs.put(0, header_word(0, 0))
    inputs.put(71, feature_word(0, [0] * 4))
    result = simulate(inputs, 100)
    assert result.events[0].close_reason == "timeout" and result.events[0].close_edge == 72
    assert counters_around(result, 75, MISSING) == (0, 1)


def test_65th_feature_word():
    inputs, forest, edge = loaded()
    rng = random.Random(6)
    jet_list = jets(rng, 17)
    body = body_of(jet_list)[:66]
    head = header_word(3, 3)
    edges = place(inputs, edge, event_words(head, body))
    result = simulate(inputs, edges[-1] + L + 1)
    event = result.events[0]
    assert event.received == 66 and event.used == 64 and event.over_length
    assert not event.length and not event.crc_fault and not event.broken_jet
    assert len(event.jets) == 16
    assert counters_around(result, edges[65] + 3, OVER) == (0, 1)
    assert result.counters == [0, 0, 1, 0, 0, 0]
    trailer = decode_output_trailer(result.words[-1][1])
    assert trailer["over_length"] == 1 and trailer["count"] == 16
    assert [w[0] for w in result.words[1:-1]] == [edges[4 * k + 4] + L for k in range(16)]


def test_stray_words_inside_and_outside_events():
    inputs = Inputs()
    head = header_word(4, 4)
    bad = (feature_word(1, [1, 1, 1, 1]), 1)
    inputs.put(0, trailer_word(0, 0), 1)                 # outside
    inputs.put(1, feature_word(0, [0] * 4))              # outside
    words = event_words(head, [bad] + jet_words([5] * 16))
    edges = place(inputs, 5, words)
    result = simulate(inputs, edges[-1] + L + 1)
    event = result.complete_events()[0]
    assert not event.crc_fault and not event.length
    assert event.received == 4
    assert result.counters[STRAY] == 3
    assert counters_around(result, 6 + 3, STRAY) == (2, 3)


def test_missing_trailer_then_header_at_once():
    inputs, forest, edge = loaded()
    head1, head2 = header_word(1, 10), header_word(2, 11)
    body = body_of(jets(random.Random(7), 2))
    place(inputs, edge, [(head1, 0)] + [(w, 0) for w in body])
    edges = place(inputs, edge + 9, event_words(head2, body))
    result = simulate(inputs, edges[-1] + L + 1)
    assert result.events[0].close_reason == "header"
    assert [w[0] for w in result.words] == [edges[0] + L, edges[4] + L, edges[8] + L, edges[9] + L]
    assert result.counters[MISSING] == 1


def test_headers_on_consecutive_edges_and_repeated_number():
    inputs, forest, edge = loaded()
    for k in range(70):
        inputs.put(edge + k, header_word(k, k))
    head = header_word(9, 69)
    edges = place(inputs, edge + 70, event_words(head, body_of(jets(random.Random(8), 1))))
    # Header N at edge 0, header N at edge 1 and its trailer later
    again = edges[-1] + 10
    inputs.put(again, head)
    edges2 = place(inputs, again + 1, event_words(head, body_of(jets(random.Random(9), 2))))
    result = simulate(inputs, edges2[-1] + L + 1)
    assert result.counters[MISSING] == 71
    out = [w[0] - L for w in result.words]
    assert out == [edges[0], edges[4], edges[5], edges2[0], edges2[4], edges2[8], edges2[9]]


# JETS

def broken_case(indices, trailer_after=True):
    inputs = Inputs()
    head = header_word(0, 0)
    body = [feature_word(i, [10 * n + i] * 4) for n, i in enumerate(indices)]
    words = event_words(head, body) if trailer_after else [(head, 0)] + [(w, 0) for w in body]
    edges = place(inputs, 0, words)
    if not trailer_after:
        inputs.put(edges[-1] + 1, header_word(1, 1))
    result = simulate(inputs, 300)
    return result, edges


@pytest.mark.parametrize("indices,complete,broken_at", [
    ([0, 1, 2, 3, 0, 1, 2, 3], [3, 7], None),
    ([0, 2, 3, 0, 1, 2, 3], [6], 1),                     # index skipped, skip until index 0
    ([0, 1, 1, 2, 3, 0, 1, 2, 3], [8], 2),               # repeated, then skipped to the next 0
    ([0, 1, 0, 1, 2, 3], [5], 2),                        # a 0 that breaks starts a jet
    ([1, 0, 1, 2, 3], [4], 0),                           # a first word other than 0
    ([0, 1, 3, 2, 0, 1, 2, 3, 2, 1], [7], 2),            # out of order, and a second break
    ([0, 1, 2, 3, 0, 1], [3], "trailer"),                # trailer inside a jet
    ([0, 1, 2, 3, 2], [3], 4),                           # trailer while skipping, counted once
    ([0, 2, 3, 1, 2, 3], [], 1),                         # skipping until the trailer
])
def test_broken_jets(indices, complete, broken_at):
    result, edges = broken_case(indices)
    event = result.events[0]
    assert [jet.edge for jet in event.jets] == [edges[1 + k] for k in complete]
    assert [jet.ordinal for jet in event.jets] == list(range(len(complete)))
    assert event.broken_jet == (broken_at is not None)
    assert result.counters[BROKEN] == (broken_at is not None)
    if broken_at is not None:
        edge = edges[-1] if broken_at == "trailer" else edges[1 + broken_at]
        assert counters_around(result, edge + 3, BROKEN) == (0, 1)
    if complete:
        first = event.jets[0]
        start = complete[0] - 3
        assert first.features[0] == 10 * start and first.features[15] == 10 * (start + 3) + 3


def test_trailer_in_jet_sets_the_output_flag():
    result, edges = broken_case([0, 1, 2, 3, 0, 1, 2])
    trailer = decode_output_trailer(result.words[-1][1])
    assert trailer["broken_jet"] == 1


def test_broken_jet_of_incomplete_event_is_counted():
    result, edges = broken_case([0, 2, 3], trailer_after=False)
    # The closing header's own event times out too
    assert result.counters[BROKEN] == 1 and result.counters[MISSING] == 2
    assert result.words == []


def test_header_closing_inside_a_jet_sets_no_flag():
    result, edges = broken_case([0, 1, 2, 3, 0, 1], trailer_after=False)
    assert result.counters[BROKEN] == 0 and result.counters[MISSING] == 2


# COUNTERS

def test_counter_clear_and_saturation():
    inputs = Inputs()
    for edge in (0, 1, 2):
        inputs.put(edge, 0x1234, 0)                      # stray, counted at 3, 4 and 5
    inputs.write(4, "COUNTER_CLEAR", 1 << STRAY)
    inputs.read(10, "COUNTER0")
    result = simulate(inputs, 20)
    assert [result.counters_at(e)[STRAY] for e in (2, 3, 4, 5)] == [0, 1, 1, 2]
    assert result.apb[-1].prdata == 2

    tagger = ref._Tagger(Inputs(), None, "latest")
    tagger.counters[STRAY] = 0xFFFFFFFF
    tagger.pending_counts[0] = [STRAY]
    tagger._count(0, None)
    assert tagger.counters[STRAY] == 0xFFFFFFFF


def test_reset_drops_pending_counts_and_output():
    inputs, forest, edge = loaded()
    head = header_word(1, 1)
    edges = place(inputs, edge, event_words(head, body_of(jets(random.Random(1), 2))))
    inputs.put(edges[-1] + 1, 0x55, 0)
    reset_at = edges[4] + L + 1
    inputs.reset(reset_at, reset_at + 2)
    inputs.put(edges[-1] + 2, 0x55, 0)
    early = Inputs(transfers=list(inputs.transfers), apb=list(inputs.apb),
                   resets=[(edges[-1] + 3, edges[-1] + 5)])
    result = simulate(inputs, reset_at + 300)
    assert [w[0] for w in result.words] == [edges[0] + L, edges[4] + L]
    assert result.events[0].lost
    assert result.counters == [0] * 6

    # A stray count due at the first reset edge is lost with the one after it
    result = simulate(early, edges[-1] + 20)
    assert result.counters[STRAY] == 0
    assert result.words == []


# REGISTERS

def test_reset_values_and_access_rules():
    inputs = Inputs()
    edge = 2
    for name in ref.RESET_VALUES:
        inputs.read(edge, name)
        edge += 3
    bad = [(1, 0x001, 0xF), (1, REG["ID"], 0xF), (1, REG["STATUS"], 0xF), (1, REG["COUNTER5"], 0xF),
           (1, REG["CONTROL"], 0x7), (1, 0x098, 0xF), (1, 0x1000 + 60, 0xF), (1, 0x3000, 0xF),
           (0, 0x028, 0), (0, 0x1000 + 64 * 5 + 60, 0), (0, 0x3FFC, 0), (0, 0x2002, 0)]
    for write, address, strb in bad:
        inputs.apb.append((edge, write, address, 0x5A5A5A5A, strb))
        edge += 3
    inputs.read(edge, "CONTROL")
    result = simulate(inputs, edge + 5)
    values = [(r.prdata, r.pslverr) for r in result.apb]
    assert values[:len(ref.RESET_VALUES)] == [(v, 0) for v in ref.RESET_VALUES.values()]
    assert values[len(ref.RESET_VALUES):-1] == [(0, 1)] * len(bad)
    assert values[-1] == (0, 0)
    assert ref.RESET_VALUES["LATENCY"] == 0x004C1868
    assert all(r.edge == a[0] + 1 for r, a in zip(result.apb, inputs.apb))


def test_table_read_back_and_undefined_entries():
    inputs = Inputs()
    inputs.write(2, node_address(3, 4), 0xFFFF_FFFF)
    inputs.write(5, leaf_address(63, 15), 0x8FFF)
    inputs.write(8, "BIAS", 0xFFFF_FFFF)
    inputs.write(11, "WP2", 0x0008_0000)
    for k, address in enumerate((node_address(3, 4), leaf_address(63, 15), REG["BIAS"], REG["WP2"],
                                 node_address(0, 0))):
        inputs.read(14 + 3 * k, address)
    result = simulate(inputs, 40)
    reads = [(r.prdata, r.pslverr) for r in result.apb[4:]]
    assert reads == [(0xF7FFF, 0), (0xFFF, 0), (0x3FFFF, 0), (0x80000, 0), (None, 0)]


def test_gated_access_in_run_mode():
    inputs, forest, edge = loaded()
    inputs.read(edge, node_address(0, 0))
    inputs.write(edge + 3, "BIAS", 5)
    inputs.read(edge + 6, "STATUS")
    inputs.read(edge + 9, "CONTROL")
    result = simulate(inputs, edge + 20)
    assert [(r.prdata, r.pslverr) for r in result.apb[-4:]] == [(0, 1), (0, 1), (0, 0), (1, 0)]


# CONFIG_ACTIVE

def config_case(observed=None, rise="latest"):
    inputs, forest, edge = loaded()
    head = header_word(1, 1)
    edges = place(inputs, edge + 2, event_words(head, body_of(jets(random.Random(1), 2))))
    mode_zero = edges[5]
    inputs.write(mode_zero, "CONTROL", 0)
    close = edges[-1]
    reads = list(range(mode_zero + 3, close + 40, 2))
    for read in reads:
        inputs.read(read, "STATUS")
    result = simulate(inputs, close + 200, observed=observed, rise=rise)
    return result, close, reads


def test_config_active_rises_at_the_latest_legal_edge_by_default():
    result, close, reads = config_case()
    status = {r.edge - 1: r.prdata for r in result.apb[-len(reads):]}
    assert [status[a] for a in reads if a - 1 < close + 28] == [0] * sum(a - 1 < close + 28 for a in reads)
    assert all(status[a] == 1 for a in reads if a - 1 >= close + 28)
    assert result.episodes[-1].rise == close + 28


def test_config_active_follows_the_observed_rise():
    seen_at = None
    result, close, reads = config_case()
    for read in reads:
        if read - 1 >= close + 5:
            seen_at = read
            break
    observed = {read: (int(read >= seen_at), 0) for read in reads}
    result, close, reads = config_case(observed)
    status = [r.prdata for r in result.apb[-len(reads):]]
    assert status == [int(read >= seen_at) for read in reads]
    episode = result.episodes[-1]
    assert episode.low <= episode.rise == seen_at - 1


def test_config_active_before_close_is_never_accepted():
    result, close, reads = config_case()
    observed = {read: (1, 0) for read in reads}
    result, close, reads = config_case(observed)
    status = [r.prdata for r in result.apb[-len(reads):]]
    assert status == [int(read - 1 > close) for read in reads]


# RANDOM TRAFFIC

def test_random_traffic_keeps_the_invariants():
    rng = random.Random(11)
    source = EventSource(rng)
    inputs, forest, edge = loaded(seed=11)
    for _ in range(60):
        if rng.random() < 0.2:
            words, _ = corrupt(source, rng.choice(["crc", "length", "stray", "skip", "order",
                                                   "truncated", "over_length"]))
        else:
            words = source.complete()
        items = slot_items(words, rng)
        edge = inputs.play(edge, items)
    result = simulate(inputs, edge + L + 10)
    edges = [w[0] for w in result.words]
    assert edges == sorted(set(edges))
    for event in result.complete_events():
        assert event.words[0][0] == event.t_h + L and event.words[-1][0] == event.close_edge + L
        assert len(event.words) == 2 + len(event.jets)
        assert all(word[1] is not None and word[2] == event.bx for word in event.words)
        assert all(decode_result_word(w[1])["ordinal"] == k for k, w in enumerate(event.words[1:-1]))


@pytest.mark.parametrize("offset", [-1, 0, 1, 2])
def test_mode_zero_around_a_header(offset):
    inputs, forest, edge = loaded()
    head = header_word(1, 1)
    edges = place(inputs, edge + 10, event_words(head, body_of(jets(random.Random(2), 3))),
                  gaps=(0, 5, 12))
    inputs.write(edges[0] + offset, "CONTROL", 0)
    close = edges[-1]
    reads = list(range(edges[0] + 3, close - 1, 3)) + [close + 1, close + 2]
    for read in reads:
        inputs.read(read, "STATUS")
    result = simulate(inputs, close + 200, observed={read: (1, 0) for read in reads},
                      rise="earliest")
    assert result.events[0].run_mode == (offset >= 0)
    status = [r.prdata for r in result.apb[-len(reads):]]
    if offset >= 0:
        # Clear while the run-mode event is open, free from one edge after its close
        assert status == [0] * (len(reads) - 1) + [1]
        assert result.episodes[-1].low == close + 1
    else:
        assert status == [1] * len(reads)


def test_mode_one_clears_config_active_inside_the_rise_window():
    inputs, forest, edge = loaded()
    inputs.write(edge, "CONTROL", 0)
    inputs.write(edge + 3, "CONTROL", 1)
    inputs.read(edge + 4, "STATUS")
    result = simulate(inputs, edge + 100, rise="earliest")
    assert result.apb[-1].prdata == 0
    assert result.episodes[-1].ended == edge + 3
