import random
import struct
import zlib

import pytest

from cone.model import reference as ref
from cone.model.reference import Inputs, Registers, simulate
from cone.model.words import (candidate_word, classify, crc32_words, decode_jet_word,
                              decode_tau_end_word, decode_tau_word, event_words, header_word,
                              trailer_word)


# STREAM HELPERS

class Stream:
    def __init__(self):
        self.transfers = []
        self.apb = []
        self.resets = []
        self.next_event_number = 1

    def put(self, edge, word, last=0):
        self.transfers.append((edge, word, last))

    def event(self, edge, candidates, gaps=None, bx=None, count=None, crc=None, trailer=True):
        """Places one event from its header at edge; gaps[n] idle edges go before word n + 1."""
        number = self.next_event_number
        self.next_event_number += 1
        words = event_words(number & 0xFFF if bx is None else bx, number, 7, 3, candidates,
                            count=count, crc=crc)
        if not trailer:
            words = words[:-1]
        for n, (word, last) in enumerate(words):
            if n and gaps:
                edge += gaps[n - 1]
            self.put(edge, word, last)
            edge += 1
        return edge - 1

    def read(self, edge, address):
        self.apb.append((edge, 0, address, 0, 0))

    def write(self, edge, address, value, strb=0xF):
        self.apb.append((edge, 1, address, value, strb))

    def run(self, last_edge):
        self.transfers.sort()
        return simulate(Inputs(self.transfers, sorted(self.apb), self.resets), last_edge)


def cand(pt, eta=0, phi=0, pid=0):
    return (pt, eta, phi, pid)


def slotted_stream(rng, events, tight=False, fault_rate=0.0):
    """Events that each lie inside their own 72-edge slot, with idle edges anywhere in the slot."""
    stream = Stream()
    slot = 20
    for _ in range(events):
        n = 70 if tight else rng.choice([0, 1, 2, 5, 10, 30, 64, 65, 70, rng.randrange(71)])
        candidates = [cand(rng.choice([0, 3, 8, 40, 500, rng.randrange(0x10000)]),
                           rng.randrange(-300, 300), rng.randrange(1024), rng.randrange(5))
                      for _ in range(n)]
        places = sorted(rng.sample(range(72), n + 2)) if not tight else list(range(72))
        words = event_words(rng.randrange(0x1000), rng.randrange(1 << 24), 0, 0, candidates,
                            crc=0 if rng.random() < fault_rate else None)
        for offset, (word, last) in zip(places, words):
            stream.put(slot + offset, word, last)
        slot += 72 + (0 if tight or rng.random() < 0.6 else rng.randrange(200))
    return stream, slot


def check_records_apart(result):
    """Words on each stream come one per edge and each record is contiguous."""
    for words in (result.jet_words, result.tau_words):
        edges = [w[0] for w in words]
        assert edges == sorted(set(edges))
    for event in result.events:
        for record in (event["jet_words"], event["tau_words"]):
            if record:
                assert [w[0] for w in record] == list(range(record[0][0], record[0][0] + len(record)))
                assert [w[3] for w in record] == [0] * (len(record) - 1) + [1]


# CRC

def test_crc_is_zlib():
    assert crc32_words([]) == 0
    assert zlib.crc32(b"123456789") == 0xCBF43926
    rng = random.Random(1)
    for _ in range(200):
        words = [rng.getrandbits(64) for _ in range(rng.randrange(1, 80))]
        image = b"".join(struct.pack("<Q", w) for w in words)
        assert crc32_words(words) == zlib.crc32(image)


def test_crc_includes_malformed_words_and_skips_idle():
    stream = Stream()
    header = header_word(5, 9, 0, 0)
    good = candidate_word(100, 0, 0, 0)
    stray = candidate_word(100, 0, 0, 6)
    stream.put(10, header)
    stream.put(12, good)
    stream.put(13, stray)
    stream.put(17, trailer_word(1, crc32_words([header, good, stray])), 1)
    result = stream.run(400)
    event = result.events[0]
    assert event["complete"] and not event["flags"]["crc"] and not event["flags"]["length"]
    assert result.counters == [1, 0, 0, 0, 0, 0]


# DISTANCE

@pytest.mark.parametrize("eta, phi, eta_seed, phi_seed, expected", [
    (0, 0, 0, 0, 0),
    (3, 0, 0, 0, 9),
    (-3, 0, 0, 0, 9),
    (0, 1, 0, 0, 4),                  # 25/16 = 1.5625 rounds to 2
    (0, 2, 0, 0, 9),                  # 3.125 rounds to 3
    (0, 8, 0, 0, 169),                # 12.5 rounds half up to 13
    (0, 10, 0, 0, 256),               # 15.625 rounds to 16
    (0, 1014, 0, 0, 256),             # dphi -10
    (0, 1023, 0, 0, 4),               # wraps to dphi -1
    (0, 0, 0, 1023, 4),
    (0, 163, 0, 0, 255 * 255),        # 254.7 rounds to 255
    (0, 164, 0, 0, 256 * 256),        # 256.25 saturates
    (0, 512, 0, 0, 65536),            # dphi -512
    (0, 0, 0, 512, 65536),
    (255, 0, 0, 0, 65025),
    (256, 0, 0, 0, 65536),
    (1000, 0, -1000, 0, 65536),
    (300, 300, 0, 0, 131071),         # 65536 + 65536 saturates
    (12, 7, 2, 3, 100 + 36),          # m = 4 gives 6.25 -> 6
    (-5, 20, 0, 0, 25 + 31 * 31),     # 31.25 -> 31
])
def test_distance_by_hand(eta, phi, eta_seed, phi_seed, expected):
    assert ref.distance2(eta, phi, eta_seed, phi_seed) == expected


def test_distance_boundary_is_outside():
    seed = ref.Candidate(10, 0, 0, 0, 0)
    on_edge = ref.Candidate(5, 3, 0, 0, 1)
    assert not ref.inside(on_edge, seed, 9)
    assert ref.inside(on_edge, seed, 10)
    assert not ref.inside(ref.Candidate(5, 256, 0, 0, 1), seed, 0xFFFF)
    assert ref.inside(ref.Candidate(5, 255, 0, 0, 1), seed, 0xFFFF)


# SORTER

def test_sorter_keeps_highest_keys_earlier_first():
    rng = random.Random(2)
    for _ in range(200):
        pts = [rng.choice([0, 1, 5, 5, 9, rng.randrange(0x10000)]) for _ in range(rng.randrange(90))]
        cells = ref.sorted_cells([cand(pt) for pt in pts])
        expected = sorted(range(len(pts)), key=lambda n: -pts[n])[:64]
        assert [c.edge for c in cells] == expected


# SEARCH

def test_jets_seed_order_limit_and_threshold():
    cells = ref.sorted_cells([cand(100, 0, 0), cand(50, 10, 0), cand(40, 200, 0), cand(7, 400, 0),
                              cand(30, 0, 100)])
    registers = Registers(jet_radius2=1000, jet_seed_pt=8)
    jets = ref.find_jets(cells, registers)
    assert [(j["pt"], j["count"], j["eta"], j["phi"]) for j in jets] == [
        (150, 2, 0, 0), (40, 1, 200, 0), (30, 1, 0, 100)]
    assert ref.find_jets(cells, Registers(jet_radius2=1000, jet_limit=2))[-1]["eta"] == 200
    low = ref.find_jets(cells, Registers(jet_radius2=1000, jet_seed_pt=0))
    assert [j["pt"] for j in low] == [150, 40, 30, 7]


def test_jet_saturation_and_radius_zero():
    cells = ref.sorted_cells([cand(0xFFFF), cand(0, 1, 0)])
    jets = ref.find_jets(cells, Registers())
    assert (jets[0]["pt"], jets[0]["saturated"], jets[0]["count"]) == (0xFFFF, 1, 2)
    cells = ref.sorted_cells([cand(0x8000), cand(0x7FFF, 1, 0)])
    jets = ref.find_jets(cells, Registers())
    assert (jets[0]["pt"], jets[0]["saturated"]) == (0xFFFF, 1)
    cells = ref.sorted_cells([cand(0x8000), cand(0x7FFE, 1, 0)])
    assert ref.find_jets(cells, Registers())[0]["saturated"] == 0
    only_seeds = ref.find_jets(cells, Registers(jet_radius2=0, jet_seed_pt=0))
    assert [j["count"] for j in only_seeds] == [1, 1]


def test_taus_counts_isolation_and_seeds():
    members = [cand(20, n % 5, 0, pid=n % 5) for n in range(40)]
    cells = ref.sorted_cells([cand(30, 0, 0, pid=3), cand(25, 0, 0, pid=2), cand(24, 0, 0, pid=1)]
                             + members + [cand(9, 90, 0, pid=0), cand(9, 0, 512, pid=0)])
    registers = Registers(tau_signal_radius2=100, tau_isolation_radius2=10000)
    taus = ref.find_taus(cells, registers)

    # Photon and muon never seed; the electron does
    first = taus[0]
    assert cells[first["seed"]].pid == 1
    signal_pids = [cells[n].pid for n in first["signal"]]
    assert first["charged"] == min(sum(p in (0, 1, 2) for p in signal_pids), 15) == 15
    assert first["neutral"] == 15
    assert first["isolation_pt"] == 9
    assert first["pt"] == sum(cells[n].pt for n in first["signal"])

    # The far candidate seeds its own tau and sees the first tau's members as isolation
    second = taus[1]
    assert cells[second["seed"]].eta == 90
    assert second["isolation_pt"] == sum(cells[n].pt for n in second["isolation"])
    assert any(n in first["signal"] for n in second["isolation"])
    assert len(taus) == 3


def test_tau_limit_and_saturation():
    cells = ref.sorted_cells([cand(0xFFFF, 0, 0), cand(100, 0, 200)] + [cand(10, 60 * n, 0) for n in range(1, 12)])
    taus = ref.find_taus(cells, Registers(tau_limit=3))
    assert len(taus) == 3
    assert taus[0]["saturated"] == 1 and taus[1]["saturated"] == 0
    isolated = ref.find_taus(ref.sorted_cells([cand(10, 0, 0), cand(0xFFFF, 0, 40, pid=3)]), Registers())
    assert isolated[0]["isolation_pt"] == 0xFFFF and isolated[0]["saturated"] == 1


# RECORDS

def test_single_event_records():
    stream = Stream()
    t_h = 10
    stream.event(t_h, [cand(40), cand(30, 10, 5, 3), cand(10, 300, 0, 1)], bx=0xABC)
    result = stream.run(400)
    event = result.events[0]
    assert event["handoff_edge"] == t_h + 4 + 2

    jets = result.jet_words
    assert [w[0] for w in jets] == [t_h + 150 + n for n in range(4)]
    assert all(w[2] == 0xABC for w in jets + result.tau_words)
    assert jets[0][1] == header_word(0xABC, 1, 7, 3)
    first = decode_jet_word(jets[1][1])
    assert (first["pt"], first["count"], first["area"], first["saturated"]) == (70, 2, 32, 0)
    assert jets[3][1] == trailer_word(2, crc32_words([w[1] for w in jets[:3]]))
    assert classify(jets[3][1], 1) == "trailer" and [w[3] for w in jets] == [0, 0, 0, 1]

    taus = result.tau_words
    assert [w[0] for w in taus] == [t_h + 150 + n for n in range(3)]
    tau = decode_tau_word(taus[0][1])
    assert (tau["pt"], tau["charged"], tau["neutral"]) == (70, 1, 1)
    end = decode_tau_end_word(taus[-1][1])
    assert (end["bx"], end["event_number"], end["received"], end["n_jets"], end["n_taus"]) == (0xABC, 1, 3, 2, 2)
    assert (end["overrun"], end["crc"], end["length"], end["over_length"], end["zero"]) == (0, 0, 0, 0, 0)


def test_fault_flags_reach_the_end_word():
    stream = Stream()
    stream.event(10, [cand(40)] * 66, count=3, crc=0x1234)
    result = stream.run(400)
    end = decode_tau_end_word(result.tau_words[-1][1])
    assert (end["crc"], end["length"], end["over_length"], end["received"]) == (1, 1, 1, 66)
    assert result.events[0]["fate"] == "searched"
    trailer_edge = 10 + 67
    assert sorted(result.counter_updates) == [(10 + 65 + 3, ref.OVER_LENGTH), (trailer_edge + 3, ref.LENGTH),
                                               (trailer_edge + 3, ref.CRC)]


def test_count_field_against_received():
    # An event is closed by age 72, so the received count never reaches its saturation at 127
    stream = Stream()
    words = event_words(1, 1, 0, 0, [cand(1)] * 69, count=127)
    for n, (word, last) in enumerate(words):
        stream.put(10 + n, word, last)
    stream.put(10 + len(words), candidate_word(1, 0, 0, 0))
    result = stream.run(400)
    assert result.events[0]["received"] == 69
    assert result.events[0]["flags"]["length"] == 1
    assert result.counters[ref.STRAY] == 1


# FRAMING

def test_timeout_at_age_72():
    stream = Stream()
    stream.event(10, [cand(40)], trailer=False)
    stream.put(10 + 72, candidate_word(5, 0, 0, 0))
    result = stream.run(400)
    event = result.events[0]
    assert (event["close_edge"], event["close_reason"], event["complete"]) == (82, "timeout", False)
    assert sorted(result.counter_updates) == [(85, ref.STRAY), (85, ref.MISSING_TRAILER)]
    assert result.jet_words == [] and result.tau_words == []


@pytest.mark.parametrize("last_word, reason", [("trailer", "trailer"), ("header", "header")])
def test_trailer_or_header_wins_at_age_72(last_word, reason):
    stream = Stream()
    stream.event(10, [cand(40)], trailer=False)
    if last_word == "trailer":
        stream.put(82, trailer_word(1, crc32_words([header_word(1, 1, 7, 3), candidate_word(40, 0, 0, 0)])), 1)
    else:
        stream.put(82, header_word(2, 2, 0, 0))
    result = stream.run(400)
    assert result.events[0]["close_reason"] == reason
    assert result.events[0]["complete"] == (reason == "trailer")


def test_stray_words_outside_and_inside():
    stream = Stream()
    stream.put(5, candidate_word(1, 0, 0, 0))
    stream.put(6, trailer_word(0, 0), 1)
    stream.put(7, header_word(1, 1, 0, 0) | 1 << 60)
    stream.put(8, header_word(1, 1, 0, 0), 1)
    stream.put(9, 0)
    last = stream.event(20, [cand(3)])
    stream.put(last + 1, trailer_word(0, 0), 1)
    result = stream.run(400)
    assert result.counters == [6, 0, 0, 0, 0, 0]
    assert len(result.events) == 1


def test_header_closes_open_event():
    stream = Stream()
    stream.event(10, [cand(40), cand(30)], trailer=False)
    stream.event(13, [cand(20)])
    result = stream.run(400)
    first, second = result.events
    assert first["close_reason"] == "header" and not first["complete"]
    assert [c["pt"] for c in second["cells"]] == [20]
    assert result.counters[ref.MISSING_TRAILER] == 1
    assert [w[0] for w in result.jet_words][0] == 13 + 150


# SORTER STEPS

def test_hold_then_hand_off():
    stream = Stream()
    stream.event(0, [])
    stream.event(2, [cand(50)])
    result = stream.run(400)
    first, second = result.events
    assert (first["fate"], first["handoff_edge"]) == ("searched", 3)
    assert (second["fate"], second["handoff_edge"], second["handoff_age"]) == ("searched", 69, 67)
    assert [c["pt"] for c in second["cells"]] == [50]


def test_candidate_dropped_while_held_blocks_its_event():
    stream = Stream()
    stream.event(0, [])
    stream.event(2, [])
    stream.event(4, [cand(50)], gaps=[0, 64])
    stream.event(80, [cand(60)])
    result = stream.run(600)
    blocked, after = result.events[2:]
    assert (blocked["fate"], blocked["overrun_reason"]) == ("overrun", "blocked")
    assert result.counter_updates == [(blocked["close_edge"] + 3, ref.OVERRUN)]
    end = decode_tau_end_word(blocked["tau_words"][-1][1])
    assert (end["overrun"], end["n_jets"], end["n_taus"], end["received"]) == (1, 0, 0, 1)
    assert len(blocked["jet_words"]) == 2
    assert after["fate"] == "searched" and [c["pt"] for c in after["cells"]] == [60]


def test_close_while_held_is_overrun():
    stream = Stream()
    stream.event(0, [])
    stream.event(2, [])
    stream.event(4, [])
    result = stream.run(400)
    assert [e["fate"] for e in result.events] == ["searched", "searched", "overrun"]
    assert result.events[2]["overrun_reason"] == "sorter busy"
    assert result.counters[ref.OVERRUN] == 1


def test_start_limit():
    stream = Stream()
    stream.event(0, [])
    stream.event(2, [])
    stream.event(4, [], gaps=[62])
    result = stream.run(400)
    late = result.events[2]
    assert late["sorter_close_edge"] == 69
    assert (late["fate"], late["overrun_reason"]) == ("overrun", "start limit")
    assert result.counter_updates == [(69 + 66 + 1, ref.OVERRUN)]


@pytest.mark.parametrize("header_edge, fate", [(61, "searched"), (60, "overrun")])
def test_start_limit_boundary(header_edge, fate):
    # Held from close edge 70 and searched at edge 135, when the second search ends
    stream = Stream()
    stream.event(0, [])
    stream.event(2, [])
    stream.event(header_edge, [], gaps=[67 - header_edge])
    result = stream.run(400)
    held = result.events[2]
    assert held["sorter_close_edge"] == 70
    assert held["fate"] == fate
    if fate == "searched":
        assert (held["handoff_edge"], held["handoff_age"]) == (135, 74)
    else:
        assert result.counter_updates == [(136, ref.OVERRUN)]


def test_hand_off_frees_the_sorter_at_the_same_edge():
    stream = Stream()
    stream.event(0, [])
    stream.event(2, [])
    stream.event(66, [cand(70)])
    result = stream.run(400)
    third = result.events[2]
    assert [c["pt"] for c in third["cells"]] == [70]
    assert third["handoff_edge"] == 69 + 66


def test_full_results_queue_drops_the_event():
    stream = Stream()
    for n in range(5):
        stream.event(2 * n, [])
    result = stream.run(400)
    assert [e["fate"] for e in result.events] == ["searched", "searched", "overrun", "overrun", "dropped"]
    assert result.events[4]["overrun_reason"] == "queue full"
    assert result.counter_updates == [(8, ref.OVERRUN), (10, ref.OVERRUN), (12, ref.OVERRUN)]
    assert {w[2] for w in result.jet_words} == {1, 2, 3, 4}
    assert result.queue_peak == 4


@pytest.mark.parametrize("header_edge, fate", [(147, "dropped"), (148, "searched")])
def test_queue_entry_free_at_release_edge(header_edge, fate):
    # The first event's last record word is at 151, so its entry serves a close at 151
    stream = Stream()
    for n in range(4):
        stream.event(2 * n, [])
    stream.event(header_edge, [])
    result = stream.run(600)
    assert result.events[0]["release_edge"] == 151
    assert result.events[4]["sorter_close_edge"] == header_edge + 3
    assert result.events[4]["fate"] == fate


def test_incomplete_close_empties_sorter():
    stream = Stream()
    stream.event(10, [cand(500), cand(400)], trailer=False)
    stream.event(20, [cand(5)])
    result = stream.run(400)
    assert [c["pt"] for c in result.events[1]["cells"]] == [5]


# SLOTTED STREAMS

@pytest.mark.parametrize("seed", range(6))
def test_slotted_streams_never_overrun(seed):
    rng = random.Random(100 + seed)
    stream, end = slotted_stream(rng, 60, tight=seed == 0, fault_rate=0.1)
    result = stream.run(end + 400)
    complete = [e for e in result.events if e["complete"]]
    assert complete and all(e["fate"] == "searched" for e in complete)
    assert max(e["handoff_age"] for e in complete) <= 73
    assert result.queue_peak <= 4
    assert result.counters[ref.OVERRUN] == 0
    check_records_apart(result)
    if seed == 0:
        assert max(e["handoff_age"] for e in complete) == 73


@pytest.mark.parametrize("seed", range(4))
def test_records_never_overlap_for_any_stream(seed):
    rng = random.Random(200 + seed)
    stream = Stream()
    edge = 5
    while edge < 3000:
        choice = rng.random()
        if choice < 0.5:
            edge = stream.event(edge, [cand(rng.randrange(300), rng.randrange(-200, 200), rng.randrange(1024),
                                            rng.randrange(5)) for _ in range(rng.randrange(12))],
                                trailer=rng.random() < 0.9) + 1
        elif choice < 0.7:
            stream.put(edge, rng.getrandbits(64), rng.randrange(2))
            edge += 1
        else:
            edge += rng.randrange(1, 20)
    result = stream.run(edge + 400)
    check_records_apart(result)
    assert result.counters[ref.OVERRUN] > 0


# REGISTERS AND APB

def test_register_reads_and_errors():
    stream = Stream()
    accesses = [
        (0, 0x000, 0, 0xF), (0, 0x004, 0, 0), (0, 0x008, 0, 0), (0, 0x00C, 0, 0), (0, 0x010, 0, 0),
        (0, 0x02C, 0, 0), (0, 0x030, 0, 0), (0, 0x002, 0, 0), (0, 0x058, 0, 0), (0, 0x054, 0, 0),
        (1, 0x000, 5, 0xF), (1, 0x008, 5, 0xF), (1, 0x040, 5, 0xF), (1, 0x030, 5, 0xF), (1, 0x012, 5, 0xF),
        (1, 0x010, 5, 0x7), (1, 0x018, 0, 0xF), (1, 0x018, 17, 0xF), (1, 0x018, 0x21, 0xF),
        (1, 0x02C, 9, 0xF), (1, 0x02C, 0, 0xF), (1, 0x018, 16, 0xF), (1, 0x02C, 1, 0xF),
        (1, 0x010, 0xFFFF1234, 0xF), (0, 0x010, 0, 0), (0, 0x018, 0, 0), (0, 0x02C, 0, 0),
        (1, 0x00C, 0x3F, 0xF),
    ]
    for n, (write, address, value, strb) in enumerate(accesses):
        stream.apb.append((10 + 3 * n, write, address, value, strb))
    result = stream.run(200)
    expected = [
        (0x434F4E45, 0), (0x00010000, 0), (0x00429696, 0), (0, 0), (10486, 0), (8, 0), (0, 1), (0, 1),
        (0, 1), (0, 0),
        (0, 1), (0, 1), (0, 1), (0, 1), (0, 1), (0, 1), (0, 1), (0, 1), (0, 1), (0, 1), (0, 1),
        (0, 0), (0, 0), (0, 0), (0x1234, 0), (16, 0), (1, 0), (0, 0),
    ]
    assert [(d, e) for _, d, e in result.apb] == expected
    assert [edge for edge, _, _ in result.apb] == [11 + 3 * n for n in range(len(accesses))]


def test_write_reaches_next_hand_off_only():
    stream = Stream()
    stream.event(0, [cand(40), cand(30, 10, 0)])
    stream.write(5, 0x010, 0)
    stream.event(100, [cand(40), cand(30, 10, 0)])
    result = stream.run(500)
    first, second = result.events
    assert first["handoff_edge"] == 5
    assert first["registers"].jet_radius2 == 10486 and second["registers"].jet_radius2 == 0
    assert [j["count"] for j in first["jets"]] == [2]
    assert [j["count"] for j in second["jets"]] == [1, 1]


def test_counter_edges_and_clear():
    stream = Stream()
    stream.put(10, candidate_word(1, 0, 0, 0))
    stream.put(20, candidate_word(1, 0, 0, 0))
    for edge in (13, 14, 23):
        stream.read(edge, 0x040)
    stream.write(24, 0x00C, 1)
    stream.read(25, 0x040)
    stream.put(30, candidate_word(1, 0, 0, 0))
    stream.write(33, 0x00C, 1)
    stream.read(34, 0x040)
    result = stream.run(100)
    assert [d for _, d, _ in result.apb] == [0, 1, 1, 0, 0, 0, 1]
    assert result.counters[ref.STRAY] == 1


def test_counter_saturates():
    finder = ref._Finder(Inputs())
    finder.counters[ref.CRC] = ref.COUNTER_MAX - 1
    finder._schedule_count(5, ref.CRC)
    finder._schedule_count(5, ref.CRC)
    finder._count(5, None)
    assert finder.counters[ref.CRC] == ref.COUNTER_MAX


# RESET

def test_reset_cuts_records_and_counters():
    stream = Stream()
    stream.event(10, [cand(40), cand(50, 100, 0)])
    stream.put(30, candidate_word(1, 0, 0, 0))
    stream.resets.append((162, 170))
    stream.event(170, [cand(60)])
    stream.read(200, 0x040)
    result = stream.run(500)
    assert [w[0] for w in result.jet_words if w[2] == 1] == [160, 161]
    assert result.events[0]["cut_by_reset"] == 162
    assert result.events[1]["t_h"] == 170 and result.events[1]["fate"] == "searched"
    assert result.apb[0][1] == 0


def test_reset_inside_event_makes_stray_words():
    stream = Stream()
    stream.event(10, [cand(40)] * 5)
    stream.resets.append((12, 14))
    result = stream.run(400)
    assert result.events[0]["fate"] == "reset"
    assert result.counters[ref.STRAY] == 3
    assert result.jet_words == []


def test_increment_in_flight_is_lost_at_reset():
    stream = Stream()
    stream.put(10, candidate_word(1, 0, 0, 0))
    stream.resets.append((12, 13))
    assert stream.run(100).counters[ref.STRAY] == 0
