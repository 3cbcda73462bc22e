import cocotb

from packing import OUT_END_WORD, OUT_JET_WORD, SUMMARY, top_entries
from rjec_model import Config, Tables, event_words, header_word, jet_word, trailer_word
from rjec_model.tables import inverse_width
from tb import Bench, REGS

TIMEOUT = 80
IDLE = [None] * 4


def jets_at(etas, pt=500):
    return [(pt, eta, 17 * n % 1024, 10) for n, eta in enumerate(etas)]


def summary_of(bench, event_number):
    for _, tdata in bench.record.summaries:
        fields = SUMMARY.unpack(tdata, signed=("mhtx", "mhty"))
        if fields["event_number"] == event_number:
            fields["list"] = top_entries(fields["top"])
            return fields
    raise AssertionError(f"no summary for event {event_number}")


def jets_of(bench, bx):
    return [OUT_JET_WORD.unpack(tdata, signed=("eta",)) for _, tdata, tuser, last in bench.record.jets
            if tuser == bx and not last]


def narrow_tables(low, high):
    tables = Tables.flat()
    tables.edges = [low + round((high - low) * k / 64) for k in range(65)]
    tables.invw = [inverse_width(tables.edges[b + 1] - tables.edges[b]) for b in range(64)]
    return tables


@cocotb.test()
async def corner_cases(dut):
    bench = await Bench.create(dut, budget=40000)
    flat = Tables.flat()
    await bench.load_tables(flat)
    await bench.configure(Config(rho_limit=0xFFF, event_timeout=TIMEOUT))
    await bench.set_mode(True)
    edges = flat.edges
    items = []

    # ETA ON BIN EDGES, FULL-RANGE TABLE (edge 64 = +1024)
    assert edges[0] == -1024 and edges[64] == 1024
    on_edges = [edges[0], edges[1], edges[1] - 1, edges[63], edges[63] - 1, -1024, 1023, 0]
    items += event_words(0x010, 10, 0, 1, jets_at(on_edges)) + IDLE

    # SUBTRACTION TO ZERO: rho 4095 x area 255 x factor 1.0 gives an offset of 16316
    zero_jets = [(100, 5, 1, 255), (16316, 5, 2, 255), (16317, 5, 3, 255), (0, 5, 4, 255),
                 (0xFFFF, 5, 5, 255), (1, 5, 6, 255)]
    items += event_words(0x011, 11, 0xFFF, 2, zero_jets) + IDLE

    # EMPTY EVENT
    items += event_words(0x012, 12, 3, 3, []) + IDLE

    # SATURATED JETS OVERFLOWING HT, AND A SUM THAT OVERFLOWS
    items += event_words(0x013, 13, 0, 4, [(0xFFFF, 16 * n - 512, 16 * n, 0) for n in range(64)])
    items += event_words(0x014, 14, 0, 5, [(0xFFFE, 0, 256 * (n % 4), 0) for n in range(64)]) + IDLE

    # EQUAL PT: 12 AND 13 JETS
    items += event_words(0x015, 15, 0, 6, [(777, 0, n, 0) for n in range(12)])
    items += event_words(0x016, 16, 0, 7, [(777, 0, n, 0) for n in range(13)]) + IDLE
    items += event_words(0x017, 17, 0, 8, [(5 + (n % 3), 0, n, 0) for n in range(20)]) + IDLE

    # HEADERS ON CONSECUTIVE CYCLES, SO END BEATS ON CONSECUTIVE CYCLES
    items += [(header_word(0x020 + n, 20 + n, 0, 0), 0) for n in range(4)]
    items += event_words(0x024, 24, 0, 0, jets_at([1, 2]))
    items += event_words(0x025, 25, 0, 0, [])
    items += event_words(0x026, 26, 0, 0, []) + IDLE

    # MISSING TRAILER FOLLOWED AT ONCE BY A GOOD HEADER
    items += event_words(0x030, 30, 0, 0, jets_at([100, 200, 300]))[:-1]
    items += event_words(0x031, 31, 0, 0, jets_at([400, 500])) + IDLE

    # CLOSING WORDS AROUND THE TIMEOUT EDGE
    for offset, number in ((TIMEOUT - 1, 40), (TIMEOUT, 41), (TIMEOUT + 1, 42)):
        words = event_words(0x040 + offset - TIMEOUT + 1, number, 0, 0, jets_at([10, 20, 30]))
        items += words[:-1] + [None] * (offset - len(words) + 1) + [words[-1]] + IDLE
    words = event_words(0x043, 43, 0, 0, jets_at([10]))[:-1]
    items += words + [None] * (TIMEOUT - len(words)) + [(header_word(0x044, 44, 0, 0), 0)]
    items += [(jet_word(9, 9, 9, 9), 0), (trailer_word(0, 0), 1)] + [None] * TIMEOUT
    words = event_words(0x045, 45, 0, 0, jets_at([10]))[:-1]
    items += words + [None] * (TIMEOUT - len(words)) + [(jet_word(9, 9, 9, 9), 0)] + IDLE

    # STRAY WORDS OUTSIDE AN EVENT
    items += [(jet_word(1, 2, 3, 4), 0), (jet_word(1, 2, 3, 4), 1), (trailer_word(1, 5), 1),
              (header_word(1, 2, 3, 4), 1), (header_word(1, 2, 3, 4) | 1 << 58, 0), (0, 0)]
    items += event_words(0x050, 50, 0, 0, jets_at([0])) + IDLE

    await bench.play(items)
    await bench.idle(TIMEOUT + 60)

    # ETA EDGES OF A NARROW TABLE, AND JETS BEYOND THEM
    await bench.set_mode(False)
    await bench.wait_config_active()
    narrow = narrow_tables(-700, 700)
    await bench.load_tables(narrow)
    await bench.configure(Config(event_timeout=0))
    await bench.set_mode(True)
    edges = narrow.edges
    beyond = [edges[0] - 1, edges[0], edges[1], edges[63], edges[64] - 1, edges[64], -1024, 1023]
    await bench.play(event_words(0x060, 60, 0, 0, jets_at(beyond)) + IDLE)

    # RECEIVED COUNT SATURATING AT 127, WITH THE TIMEOUT DISABLED
    await bench.play(event_words(0x061, 61, 0, 0, jets_at([0] * 130)) + IDLE)
    await bench.idle()
    counters = await bench.read_counters()
    bench.log.info("counters: %s", counters)
    bench.check()

    # DIRECT CHECKS OF THE SPECIFIED FIELDS
    beats = jets_of(bench, 0x010)
    assert [b["eta"] for b in beats] == on_edges and not any(b["flags"] & 1 for b in beats)
    assert [b["bin"] for b in beats] == [0, 1, 0, 63, 62, 0, 63, 32]

    summary = summary_of(bench, 11)
    assert summary["top_count"] == len(zero_jets), summary["top_count"]
    assert [b["pt"] for b in jets_of(bench, 0x011)] == [0, 0, 1, 0, 0xFFFF, 0]
    assert [b["flags"] >> 3 & 1 for b in jets_of(bench, 0x011)] == [1, 1, 0, 0, 0, 1]

    summary = summary_of(bench, 12)
    assert summary["top_count"] == 0 and summary["ht"] == 0 and summary["top"] == 0

    for number in (13, 14):
        summary = summary_of(bench, number)
        assert summary["ht"] == (1 << 20) - 1 and summary["sum_flags"] & 1, f"event {number} HT"

    for number, count in ((15, 12), (16, 13)):
        entries = summary_of(bench, number)["list"]
        assert [e["index"] for e in entries] == list(range(12)), f"event {number} tie order"
        assert all(e["valid"] and e["pt"] == 777 for e in entries)

    ends = [(edge, OUT_END_WORD.unpack(tdata)) for edge, tdata, _, last in bench.record.jets if last]
    closes = {fields["event_number"]: (edge, fields) for edge, fields in ends}
    assert [closes[20 + n][0] for n in range(4)] == [closes[20][0] + n for n in range(4)]
    assert all(closes[20 + n][1]["flags"] & 1 for n in range(4))
    assert closes[30][1]["flags"] == 1 and closes[31][1]["flags"] == 0

    assert closes[40][1]["flags"] == 0 and closes[41][1]["flags"] == 0
    assert closes[42][1]["flags"] == 1 and closes[43][1]["flags"] == 1 and closes[45][1]["flags"] == 1

    beats = jets_of(bench, 0x060)
    clamped = [edges[0], edges[0], edges[1], edges[63], edges[64] - 1, edges[64] - 1, edges[0], edges[64] - 1]
    assert [b["eta"] for b in beats] == clamped, [b["eta"] for b in beats]
    assert [b["flags"] & 1 for b in beats] == [1, 0, 0, 0, 0, 1, 1, 1]
    assert counters[REGS.COUNT_ETA_RANGE] == 4

    edge, end = [(edge, fields) for edge, fields in ends if fields["event_number"] == 61][0]
    assert end["jets_received"] == 127 and end["jets_forwarded"] == 64 and end["flags"] == 0b10, end
