import math
import random
import re
import zlib
from decimal import Decimal, getcontext
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest

from rjec_model import (L, S, Config, Engine, FloatModel, Tables, classify, crc32_words, event_words,
                        header_word, jet_word, trailer_word)
from rjec_model import arithmetic, tables as table_module
from rjec_model.arithmetic import horner, interpolate_residual, lerp, log2_pt, residual_index
from rjec_model.beats import decode_end_beat, decode_jet_beat, decode_summary

ROOT = Path(__file__).resolve().parents[3]


# EXPECTED-VALUE HELPERS
# Expected words are packed here from the field tables by bit ranges, apart from the model's packers.

def pack(fields, width=64):
    word = 0
    for high, low, value in fields:
        size = high - low + 1
        assert -(1 << size) < value < (1 << size), (high, low, value)
        word |= (value & ((1 << size) - 1)) << low
    assert word < (1 << width)
    return word


def expected_jet_beat(pt_out, eta, phi, index, bin_, quality=0, response_clamped=0, sub_zero=0,
                      overflow=0, saturated=0, eta_clamped=0):
    return pack([(63, 62, 0b01), (61, 56, bin_), (55, 55, response_clamped), (54, 54, sub_zero),
                 (53, 53, overflow), (52, 52, saturated), (51, 51, eta_clamped), (50, 43, quality),
                 (42, 37, index), (36, 27, phi), (26, 16, eta), (15, 0, pt_out)])


def expected_end_beat(flags, forwarded, received, event_number, bx):
    return pack([(63, 62, 0b11), (56, 50, flags), (49, 43, forwarded), (42, 36, received),
                 (35, 12, event_number), (11, 0, bx)])


def expected_summary(bx, event_number, rho, vertices, received, forwarded, flags, ht=0, mhtx=0, mhty=0,
                     ht_sat=0, mhtx_sat=0, mhty_sat=0, entries=()):
    fields = [(11, 0, bx), (35, 12, event_number), (47, 36, rho), (55, 48, vertices), (62, 56, received),
              (69, 63, forwarded), (76, 70, flags), (77, 77, ht_sat), (78, 78, mhtx_sat),
              (79, 79, mhty_sat), (99, 80, ht), (119, 100, mhtx), (139, 120, mhty),
              (143, 140, len(entries))]
    for k, (pt_out, eta, phi, index) in enumerate(entries):
        base = 144 + 44 * k
        fields += [(base + 15, base, pt_out), (base + 26, base + 16, eta), (base + 36, base + 27, phi),
                   (base + 42, base + 37, index), (base + 43, base + 43, 1)]
    return pack(fields, 768)


MISSING_TRAILER, OVER_LENGTH, LENGTH, CRC, BAD_RHO, ETA_CLAMPED, CONFIG_EVENT = (1 << n for n in range(7))
STRAY_COUNT, MISSING_COUNT, OVER_COUNT, LENGTH_COUNT, CRC_COUNT, RHO_COUNT, ETA_COUNT, EVENTS_COUNT = range(8)


def jet_item(pt, eta=0, phi=0, area=0, quality=0):
    return (jet_word(pt, eta, phi, area, quality), 0)


def header_item(bx=1, event_number=1, rho=0, vertices=0):
    return (header_word(bx, event_number, rho, vertices), 0)


def trailer_for(words, jet_count=None, crc=None):
    """Trailer of an event given every data word from its header on."""
    count = sum(1 for data, last in words if classify(data, last) == "jet") if jet_count is None else jet_count
    return (trailer_word(count, crc32_words([d for d, _ in words]) if crc is None else crc), 1)


def at_edges(placed, length=None):
    """Input list from {offset: item}."""
    length = max(placed) + 1 if length is None else length
    return [placed.get(n) for n in range(length)]


def counts(result):
    return list(result.counters)


def beats_by_kind(result):
    jets = [b for b in result.jets if b[3] == 0]
    ends = [b for b in result.jets if b[3] == 1]
    return jets, ends


# CRC AND WORDS

def reference_crc32(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def test_crc_matches_zlib():
    assert reference_crc32(b"123456789") == 0xCBF43926 == zlib.crc32(b"123456789")
    rng = random.Random(11)
    for length in (0, 1, 2, 9, 66, 130):
        words = [rng.getrandbits(64) for _ in range(length)]
        image = b"".join(bytes((w >> (8 * n)) & 0xFF for n in range(8)) for w in words)
        assert crc32_words(words) == reference_crc32(image) == zlib.crc32(image)


def test_word_encoders():
    assert header_word(0xABC, 0x123456, 0x789, 0x5A) == 0x80ABC1234567895A
    expected = int("01" + "0" * 9 + f"{0xEF:08b}" + f"{0xCD:08b}" + f"{0x2AB:010b}" + f"{0x7FD:011b}"
                   + f"{0x1234:016b}", 2)
    assert jet_word(0x1234, -3, 0x2AB, 0xCD, 0xEF) == expected
    assert jet_word(0, -1024, 0, 0) == int("01" + "0" * 35 + "10000000000" + "0" * 16, 2)
    assert trailer_word(0x41, 0xDEADBEEF) == int("11" + "0" * 23 + f"{0x41:07b}", 2) << 32 | 0xDEADBEEF
    for bad in (dict(pt=0x10000), dict(eta=1024), dict(eta=-1025), dict(phi=1024), dict(area=256)):
        args = dict(pt=1, eta=0, phi=0, area=0) | bad
        with pytest.raises(ValueError):
            jet_word(**args)


def test_event_words():
    jets = [(100, 0, 1, 2, 3), {"pt": 200, "eta": -5, "phi": 7, "area": 8}]
    items = event_words(5, 6, 7, 8, jets)
    words = [header_word(5, 6, 7, 8), jet_word(100, 0, 1, 2, 3), jet_word(200, -5, 7, 8, 0)]
    image = b"".join(w.to_bytes(8, "little") for w in words)
    assert items == [(w, 0) for w in words] + [(trailer_word(2, zlib.crc32(image)), 1)]
    assert event_words(5, 6, 7, 8, jets, jet_count=9, crc=1)[-1] == (trailer_word(9, 1), 1)


def test_classify():
    header, jet, trailer = header_word(1, 2, 3, 4), jet_word(1, 2, 3, 4), trailer_word(1, 2)
    assert [classify(header, 0), classify(jet, 0), classify(trailer, 1)] == ["header", "jet", "trailer"]
    assert classify(0x0123456789ABCDEF & ~(3 << 62), 0) == "malformed"
    assert classify(header | 1 << 56, 0) == "malformed"
    assert classify(header | 1 << 61, 0) == "malformed"
    assert classify(jet | 1 << 53, 0) == "malformed"
    assert classify(trailer | 1 << 39, 1) == "malformed"
    assert classify(header, 1) == classify(jet, 1) == classify(trailer, 0) == "malformed"


# CONSTANT TABLES

def test_mantissa_table():
    getcontext().prec = 40
    ln2 = Decimal(2).ln()
    for i, value in enumerate(table_module.MANTISSA):
        exact = 4096 * (1 + (Decimal(i) + Decimal("0.5")) / 1024).ln() / ln2
        # No entry lies near a rounding tie, so double precision and the exact value agree.
        assert abs(exact - int(exact) - Decimal("0.5")) > Decimal("1e-6")
        assert value == min(4095, int(exact + Decimal("0.5")))
        assert value == min(4095, int(np.floor(4096 * np.log1p((i + 0.5) / 1024) / np.log(2) + 0.5)))
    assert table_module.MANTISSA[0] == 3
    assert table_module.MANTISSA[448] == 2147
    assert table_module.MANTISSA[1023] == 4095
    assert all(a <= b for a, b in zip(table_module.MANTISSA, table_module.MANTISSA[1:]))


def test_sine_table():
    trig = table_module.TRIG
    assert len(trig) == 257
    for i, value in enumerate(trig):
        exact = 16384 * np.sin(2 * np.pi * i / 1024)
        assert i in (0, 256) or abs(exact - math.floor(exact) - 0.5) > 1e-6
        assert value == math.floor(exact + 0.5)
    assert (trig[0], trig[64], trig[128], trig[256]) == (0, 6270, 11585, 16384)
    assert arithmetic.sin_cos(0) == (0, 16384)
    assert arithmetic.sin_cos(64) == (6270, 15137)
    assert arithmetic.sin_cos(384) == (11585, -11585)
    assert arithmetic.sin_cos(576) == (-6270, -15137)
    assert arithmetic.sin_cos(256) == (16384, 0)
    assert arithmetic.sin_cos(512) == (0, -16384)
    assert arithmetic.sin_cos(768) == (-16384, 0)
    assert arithmetic.sin_cos(896) == (-11585, 11585)


# REGISTER MAP AND TABLE IMAGES

def header_defines():
    text = (ROOT / "sw" / "include" / "rjec_regs.h").read_text()
    return {name: int(value, 16) for name, value in re.findall(r"#define\s+(RJEC_\w+)\s+0x([0-9A-Fa-f]+)u", text)}


def test_addresses_match_register_header():
    defines = header_defines()
    for name in ("ID", "VERSION", "BUILD_OPTIONS", "LATENCY", "CONTROL", "STATUS", "COUNTER_CLEAR",
                 "HT_PT_MIN", "HT_ETA_MAX", "MHT_PT_MIN", "MHT_ETA_MAX", "RHO_LIMIT", "EVENT_TIMEOUT"):
        assert getattr(table_module, f"REG_{name}") == defines[f"RJEC_{name}"], name
    for name in ("EDGE", "INV_WIDTH", "FACTOR", "KNOT", "RESIDUAL", "COEF"):
        assert getattr(table_module, f"TABLE_{name}") == defines[f"RJEC_TABLE_{name}"], name
    assert table_module.ID_VALUE == defines["RJEC_ID_VALUE"]
    assert table_module.VERSION_VALUE == defines["RJEC_VERSION_VALUE"]
    assert table_module.LATENCY_VALUE == 0x00002B25 and (L, S) == (37, 43)
    assert table_module.counter_address(7) == 0x005C
    assert table_module.coef_address(63, 3, 4) == 0x4000 + 4 * (8 * 255 + 4)
    assert table_module.knot_address(2, 4) == 0x1000 + 4 * 20


def test_table_images():
    tables = Tables.random(random.Random(3))
    writes = dict(tables.apb_writes())
    assert len(tables.apb_writes()) == 65 + 64 + 64 + 64 * 5 + 2048 + 256 * 5
    assert len(tables.apb_writes(pileup=False, residual=False)) == 65 + 64 + 64 * 5 + 256 * 5
    assert not any(0x0800 <= a < 0x0900 for a, _ in tables.apb_writes(pileup=False))
    assert not any(0x2000 <= a < 0x4000 for a, _ in tables.apb_writes(residual=False))
    assert writes[0x0400] == (-1024) & 0xFFF
    assert writes[0x0400 + 4 * 64] == 1024
    assert writes[0x0600 + 4 * 5] == tables.invw[5]
    assert writes[0x1000 + 4 * (8 * 9 + 3)] == tables.knots[9][3]
    assert writes[0x2000 + 4 * (32 * 7 + 31)] == tables.grid[7][31]
    row = 4 * 10 + 2
    for n in range(5):
        assert writes[0x4000 + 4 * (8 * row + n)] == tables.coef[row][n] & 0xFFFFF
    assert all(0 <= value < (1 << 20) for _, value in tables.apb_writes())
    config = Config(ht_pt_min=5, rho_limit=300, event_timeout=90)
    assert config.apb_writes() == [(0x20, 5), (0x24, 1024), (0x28, 0), (0x2C, 1024), (0x30, 300), (0x34, 90)]
    with pytest.raises(ValueError):
        Config(event_timeout=256)


def test_random_tables_are_realistic():
    for seed in range(4):
        tables = Tables.random(random.Random(seed), max_segment_log2=8.0)
        edges = tables.edges
        assert edges[0] == -1024 and edges[64] == 1024
        assert all(a < b for a, b in zip(edges, edges[1:]))
        assert tables.invw == [min(65535, round(65536 / (edges[b + 1] - edges[b]))) for b in range(64)]
        assert all(8192 <= f <= 24576 for f in tables.factor)
        for knots in tables.knots:
            assert all(a <= b for a, b in zip(knots, knots[1:]))
            widths = [(b - a) / 4096 for a, b in zip(knots, knots[1:])]
            assert 7.99 <= max(widths) <= 8.01
        assert all(0.8 * 16384 <= g <= 1.2 * 16384 for row in tables.grid for g in row)
        for bin_ in range(64):
            knots = tables.knots[bin_]
            for log_pt in range(knots[0], knots[4] + 1, 256):
                _, seg, x = arithmetic.segment(knots, log_pt)
                response, clamped = horner(tables.coef[4 * bin_ + seg], x)
                assert not clamped and 0.55 * 65536 < response < 1.65 * 65536


# ARITHMETIC, HAND-WORKED

def test_flat_jet_hand_worked():
    engine = Engine(Tables.flat())
    # bin 32 (edges -1024 + 32k <= 0 for k = 1..32), offset (64 * 32 * 16384 + 2**19) >> 20 = 32,
    # 368 = 2**8 * 1.4375 gives frac 14336 and MANT[448] = 2147, u = 69830 is cell 17 weight 198
    jet = engine.correct(400, 0, 0, 32, 64)
    assert (jet["bin"], jet["eta_weight"], jet["pt_sub"]) == (32, 0, 368)
    assert (jet["log_pt"], jet["seg"], jet["x"]) == (8 * 4096 + 2147, 3, 34915 - 12288)
    assert (jet["u_cell"], jet["u_weight"]) == (17, 198)
    assert (jet["response"], jet["residual"], jet["pt_out"]) == (65536, 16384, 368)
    assert not any(jet["flags"].values())


def test_jet_on_each_bin_edge():
    for tables in (Tables.flat(), Tables.random(random.Random(5))):
        engine = Engine(tables)
        edges = tables.edges
        for k in range(64):
            jet = engine.correct(1000, edges[k], 0, 0, 0)
            assert (jet["bin"], jet["eta_weight"]) == (k, 4096 if k == 63 else 0)
            if k > 0:
                below = engine.correct(1000, edges[k] - 1, 0, 0, 0)
                width = edges[k] - edges[k - 1]
                expected = min(4096, ((width - 1) * tables.invw[k - 1]) >> 4)
                assert (below["bin"], below["eta_weight"]) == (k - 1, expected)
        top = engine.correct(1000, 1023, 0, 0, 0)
        assert (top["bin"], top["eta_weight"], top["flags"]["eta_clamped"]) == (63, 4096, False)
    flat = Engine(Tables.flat())
    assert flat.correct(1000, -1, 0, 0, 0)["eta_weight"] == (31 * 2048) >> 4 == 3968
    assert flat.correct(1000, -1024, 0, 0, 0)["bin"] == 0


def test_eta_limits_and_clamp():
    tables = Tables.flat()
    tables.edges[0], tables.edges[64] = -1000, 1000
    engine = Engine(tables)
    cases = {-1024: (-1000, True), -1001: (-1000, True), -1000: (-1000, False), 999: (999, False),
             1000: (999, True), 1023: (999, True)}
    for eta, (eta_out, clamped) in cases.items():
        jet = engine.correct(500, eta, 0, 0, 0)
        assert (jet["eta"], jet["flags"]["eta_clamped"]) == (eta_out, clamped), eta


def test_pileup_subtraction():
    engine = Engine(Tables.flat())
    # offset = 1024 * 255 * 16384 / 2**20 = 4080 exactly
    zero = engine.correct(4080, 0, 0, 255, 1024)
    assert (zero["pt_sub"], zero["flags"]["sub_zero"], zero["log_pt"], zero["pt_out"]) == (0, True, 0, 0)
    assert engine.correct(100, 0, 0, 255, 1024)["pt_sub"] == 0
    assert engine.correct(4081, 0, 0, 255, 1024)["pt_sub"] == 1
    assert engine.correct(4081, 0, 0, 255, 1024)["log_pt"] == 3
    nothing = engine.correct(0, 0, 0, 255, 1024)
    assert (nothing["pt_sub"], nothing["flags"]["sub_zero"]) == (0, False)
    # half a unit rounds up, just under half rounds down
    assert engine.correct(10, 0, 0, 32, 1)["pt_sub"] == 9
    assert engine.correct(10, 0, 0, 31, 1)["pt_sub"] == 10
    # RHO_LIMIT applies before the subtraction
    assert engine.correct(5000, 0, 0, 255, 4000)["pt_sub"] == 5000 - 4080
    saturated = engine.correct(0xFFFF, 0, 0, 255, 1024)
    assert (saturated["pt_sub"], saturated["pt_out"]) == (0xFFFF, 0xFFFF)
    assert saturated["flags"] == {"response_clamped": False, "sub_zero": False, "overflow": False,
                                  "saturated": True, "eta_clamped": False}
    bare = Engine(Tables.flat(), pileup=False)
    assert bare.correct(4080, 0, 0, 255, 1024)["pt_out"] == 4080


def test_log_pt_and_indexes():
    assert log2_pt(0) == 0 and log2_pt(1) == 3 and log2_pt(2) == 4096 + 3
    assert log2_pt(368) == 8 * 4096 + 2147
    assert log2_pt(65534) == 65535 and log2_pt(32768) == 15 * 4096 + 3
    assert residual_index(65535) == (30, 4096)
    assert residual_index(63488) == (30, 4096)           # u = 31.0
    assert residual_index(63487) == (30, 4094)
    assert residual_index(2048) == (1, 0)
    knots = [4096, 8192, 8192, 20480, 40960]
    assert arithmetic.segment(knots, 100) == (4096, 0, 0)
    assert arithmetic.segment(knots, 8191) == (8191, 0, 4095)
    assert arithmetic.segment(knots, 8192) == (8192, 2, 0)   # equal knots skip segment 1
    assert arithmetic.segment(knots, 20480) == (20480, 3, 0)
    assert arithmetic.segment(knots, 65535) == (40960, 3, 20480)


def test_horner_hand_worked():
    # 1 + 0.1 x at x = 2.0: c1 << 6 = 419456, times 2 exactly, plus 65536 << 6
    assert horner([65536, 6554, 0, 0, 0], 8192) == (65536 + 2 * 6554, False)
    # c1 = 2**-16 at x = 0.5 gives t = 32.5, floored to 32, and r = (32 + 32) >> 6 = 1
    assert horner([0, 1, 0, 0, 0], 2048) == (1, False)
    # t = 31.5 rounds to 32 before the final rounding, which then gives 1 instead of 0
    assert horner([0, 1, 0, 0, 0], 2016) == (1, False)
    # below zero clamps without touching the accumulator
    assert horner([-100, 0, 0, 0, 0], 0) == (0, True)
    # c4 at full scale times x = 16 overflows the accumulator at the first step
    assert horner([0, 0, 0, 0, (1 << 19) - 1], 65535) == ((1 << 20) - 1, True)
    # acc within range but r above 2**20 - 1
    assert horner([(1 << 19) - 1, (1 << 19) - 1, 0, 0, 0], 8192) == ((1 << 20) - 1, True)
    # x = 1.5, 0.5 + 0.25 x + 0.125 x^2 = 1.15625 exactly
    assert horner([32768, 16384, 8192, 0, 0], 6144) == (75776, False)


def test_residual_hand_worked():
    grid = [[16384 + 100 * i + 10 * j for j in range(32)] for i in range(64)]
    # r0 = 16914 + 50, r1 = 16924 + 50, residual = 16964 + floor(10240 / 4096) = 16966
    assert interpolate_residual(grid, 5, 2048, 3, 1024) == 16966
    falling = [[20000 - 100 * i - 10 * j for j in range(32)] for i in range(64)]
    # r0 = 19470 - 50, r1 = 19460 - 50, residual = 19420 + floor(-10240 / 4096) = 19417
    assert interpolate_residual(falling, 5, 2048, 3, 1024) == 19417
    assert interpolate_residual(grid, 63, 4096, 30, 4096) == grid[63][31]
    assert lerp(100, 50, 1) == 99 and lerp(50, 100, 4095) == 99


def test_residual_stays_within_corners():
    rng = random.Random(2)
    for _ in range(3000):
        corners = [rng.randrange(65536) for _ in range(4)]
        grid = [[0] * 32 for _ in range(64)]
        grid[10][4], grid[11][4], grid[10][5], grid[11][5] = corners
        value = interpolate_residual(grid, 10, rng.randint(0, 4096), 4, rng.randint(0, 4096))
        assert min(corners) <= value <= max(corners)


def constant_tables(response, grid=16384):
    tables = Tables.flat()
    tables.coef = [[response, 0, 0, 0, 0] for _ in range(256)]
    tables.grid = [[grid] * 32 for _ in range(64)]
    return tables


@pytest.mark.parametrize("pt, response, exact, pt_out, overflow", [
    (32768, 131067, Fraction(131067, 2), 65534, False),     # 65533.5 rounds up to even
    (32768, 131069, Fraction(131069, 2), 65534, False),     # 65534.5 rounds down to even
    (43690, 98304, Fraction(65535), 0xFFFF, True),          # 65535.0
    (55043, 78028, Fraction(55043 * 78028, 65536), 0xFFFF, True),   # 65534.89996
    (32768, 131071, Fraction(131071, 2), 0xFFFF, True),     # 65535.5
])
def test_apply_rounding_and_overflow(pt, response, exact, pt_out, overflow):
    jet = Engine(constant_tables(response)).correct(pt, 0, 0, 0, 0)
    assert Fraction(jet["pt_sub"] * jet["response"] * jet["residual"], 1 << 30) == exact
    assert jet["response"] == response
    assert (jet["pt_out"], jet["flags"]["overflow"], jet["flags"]["saturated"]) == (pt_out, overflow, False)


def test_apply_with_residual():
    # 1000 * 1.25 * 0.75 = 937.5 rounds to 938, 1001 * 1.25 * 0.75 = 938.4375 rounds to 938
    engine = Engine(constant_tables(81920, 12288))
    assert engine.correct(1000, 0, 0, 0, 0)["pt_out"] == 938
    assert engine.correct(1001, 0, 0, 0, 0)["pt_out"] == 938
    assert Engine(constant_tables(81920, 12288), residual=False).correct(1000, 0, 0, 0, 0)["pt_out"] == 1250


# SUMS AND TOP-12 LIST

def run_event(engine, jets, bx=1, event_number=1, rho=0, vertices=0, gap=0):
    words = event_words(bx, event_number, rho, vertices, jets)
    return engine.run(words + [None] * gap)


def test_top_list_ties():
    pts = [100, 300, 200, 300, 100, 50, 300, 0]
    result = run_event(Engine(Tables.flat()), [(pt, 0, 0, 0) for pt in pts])
    order = [1, 3, 6, 2, 0, 4, 5, 7]
    summary = decode_summary(result.summaries[0][1])
    assert summary["entries"] == 8
    assert [(e["pt_out"], e["index"], e["valid"]) for e in summary["list"][:8]] == [(pts[n], n, 1) for n in order]
    assert all(e == {"pt_out": 0, "eta": 0, "phi": 0, "index": 0, "valid": 0} for e in summary["list"][8:])


def test_thirteen_equal_jets():
    jets = [(777, -3, 5 * n, 0) for n in range(13)]
    result = run_event(Engine(Tables.flat()), jets)
    entries = [(777, -3, 5 * n, n) for n in range(12)]
    ht = 13 * 777
    summary = decode_summary(result.summaries[0][1])
    assert summary["entries"] == 12 and summary["ht"] == ht
    assert result.summaries[0][1] == expected_summary(1, 1, 0, 0, 13, 13, 0, ht=ht, mhtx=summary["mhtx"],
                                                      mhty=summary["mhty"], entries=entries)


def test_saturated_jets_overflow_ht():
    result = run_event(Engine(Tables.flat()), [(0xFFFF, 0, 0, 200)] * 64)
    summary = decode_summary(result.summaries[0][1])
    assert (summary["ht"], summary["ht_sat"], summary["mhtx_sat"], summary["mhty_sat"]) == ((1 << 20) - 1, 1, 1, 1)
    # each jet at phi 0 gives tx = (65535 * 16384 + 8192) >> 14 = 65535, and the ninth one clamps
    assert (summary["mhtx"], summary["mhty"]) == (-(1 << 19), 0)
    assert [e["index"] for e in summary["list"]] == list(range(12))
    jets, _ = beats_by_kind(result)
    assert all(decode_jet_beat(b[1])["saturated"] == 1 and decode_jet_beat(b[1])["pt_out"] == 0xFFFF for b in jets)


def test_large_jets_overflow_ht_by_sum():
    result = run_event(Engine(Tables.flat()), [(0xFFFE, 0, 256 * (n % 4), 0) for n in range(64)])
    summary = decode_summary(result.summaries[0][1])
    # 16 * 65534 = 1048544 fits and the 17th jet passes 2**20 - 1
    assert (summary["ht"], summary["ht_sat"]) == ((1 << 20) - 1, 1)
    assert (summary["mhtx"], summary["mhty"], summary["mhtx_sat"], summary["mhty_sat"]) == (0, 0, 0, 0)
    just = run_event(Engine(Tables.flat()), [(0xFFFE, 0, 0, 0)] * 16 + [(31, 0, 0, 0)])
    summary = decode_summary(just.summaries[0][1])
    assert (summary["ht"], summary["ht_sat"]) == ((1 << 20) - 1, 0)


def test_mht_and_cuts():
    jets = [(1000, 0, 0, 0), (1000, 0, 256, 0), (1000, 0, 128, 0), (1000, 0, 640, 0),
            (1000, 700, 0, 0), (99, 0, 0, 0), (1000, -1024, 512, 0), (100, 600, 768, 0)]
    config = Config(ht_pt_min=100, ht_eta_max=600, mht_pt_min=99, mht_eta_max=700)
    summary = decode_summary(run_event(Engine(Tables.flat(), config), jets).summaries[0][1])
    # HT takes jets 0 to 3 and 7 (both limits inclusive), MHT drops jet 6 for its eta
    # 45 degrees: (1000 * 11585 + 8192) >> 14 = 707
    assert summary["ht"] == 4100
    assert summary["mhtx"] == -1000 - 0 - 707 + 707 - 1000 - 99 - 0
    assert summary["mhty"] == 0 - 1000 - 707 + 707 - 0 - 0 + 100
    default = decode_summary(run_event(Engine(Tables.flat()), jets).summaries[0][1])
    assert default["ht"] == 6199
    assert (default["mhtx"], default["mhty"]) == (-1000 - 707 + 707 - 1000 - 99 + 1000, -900)


def test_mht_rounding():
    # 1000 * 15137 / 16384 = 923.89 and 1000 * 6270 / 16384 = 382.69
    summary = decode_summary(run_event(Engine(Tables.flat()), [(1000, 0, 64, 0)]).summaries[0][1])
    assert (summary["mhtx"], summary["mhty"]) == (-924, -383)
    summary = decode_summary(run_event(Engine(Tables.flat()), [(1000, 0, 576, 0)]).summaries[0][1])
    assert (summary["mhtx"], summary["mhty"]) == (924, 383)


# FRAMER

def test_clean_event_timing_and_fields():
    words = [header_item(0x123, 7, 0, 3), jet_item(100, 0, 0), jet_item(300, 5, 256, 0, 0x81)]
    words_c = words + [jet_item(200, -2, 512)]
    trailer = trailer_for(words_c)
    inputs = at_edges({0: words[0], 1: words[1], 2: words[2], 4: words_c[3], 5: trailer})
    result = Engine(Tables.flat()).run(inputs, start_edge=100)
    assert result.jets == [
        (101 + L, expected_jet_beat(100, 0, 0, 0, 32), 0x123, 0),
        (102 + L, expected_jet_beat(300, 5, 256, 1, 32, quality=0x81), 0x123, 0),
        (104 + L, expected_jet_beat(200, -2, 512, 2, 31), 0x123, 0),
        (105 + L, expected_end_beat(0, 3, 3, 7, 0x123), 0x123, 1),
    ]
    assert result.summaries == [(105 + S, expected_summary(
        0x123, 7, 0, 3, 3, 3, 0, ht=600, mhtx=-100 + 200, mhty=-300,
        entries=[(300, 5, 256, 1), (200, -2, 512, 2), (100, 0, 0, 0)]))]
    assert result.counter_updates == [(108, EVENTS_COUNT)]
    event = result.events[0]
    assert (event.open_edge, event.close_edge, event.close_reason) == (100, 105, "trailer")


def test_empty_event():
    result = Engine(Tables.flat()).run(event_words(9, 10, 11, 12, []))
    assert result.jets == [(1 + L, expected_end_beat(0, 0, 0, 10, 9), 9, 1)]
    assert result.summaries == [(1 + S, expected_summary(9, 10, 11, 12, 0, 0, 0))]


def test_stray_words_outside_event():
    stray = [jet_item(5), (trailer_word(0, 0), 1), (0x0123_4567_89AB_CDEF, 0),
             (header_word(1, 1, 1, 1), 1), (header_word(1, 1, 1, 1) | 1 << 60, 0)]
    result = Engine(Tables.flat()).run(stray)
    assert result.jets == [] and result.summaries == [] and result.events == []
    assert counts(result) == [5, 0, 0, 0, 0, 0, 0, 0]
    assert result.counter_updates == [(n + 3, STRAY_COUNT) for n in range(5)]


def test_malformed_word_inside_event():
    malformed = (jet_word(50, 0, 0, 0) | 1 << 60, 0)
    body = [header_item(2, 3), jet_item(10), malformed, jet_item(20)]
    good = Engine(Tables.flat()).run(body + [trailer_for(body, jet_count=2)])
    assert good.events[0].flags == 0
    assert counts(good) == [1, 0, 0, 0, 0, 0, 0, 1]
    assert [decode_jet_beat(b[1])["index"] for b in beats_by_kind(good)[0]] == [0, 1]
    skipped = [w for w in body if w is not malformed]
    bad = Engine(Tables.flat()).run(body + [trailer_for(skipped, jet_count=2)])
    assert bad.events[0].flags == CRC
    assert counts(bad) == [1, 0, 0, 0, 1, 0, 0, 1]


def test_header_closes_event():
    first = [header_item(1, 1), jet_item(10), jet_item(11)]
    second = [header_item(2, 2, rho=2000), jet_item(12)]
    result = Engine(Tables.flat()).run(first + second + [trailer_for(second)])
    assert result.jets[2] == (3 + L, expected_end_beat(MISSING_TRAILER, 2, 2, 1, 1), 1, 1)
    assert result.jets[4] == (5 + L, expected_end_beat(BAD_RHO, 1, 1, 2, 2), 2, 1)
    assert result.counter_updates == [(6, MISSING_COUNT), (6, EVENTS_COUNT), (6, RHO_COUNT),
                                      (8, EVENTS_COUNT)]
    assert [e.close_reason for e in result.events] == ["header", "trailer"]
    assert decode_summary(result.summaries[1][1])["rho"] == 1024


def test_rho_limit():
    for rho, flags in ((1023, 0), (1024, 0), (1025, BAD_RHO), (4095, BAD_RHO)):
        result = Engine(Tables.flat()).run(event_words(1, 1, rho, 0, []))
        assert result.events[0].flags == flags
        assert decode_summary(result.summaries[0][1])["rho"] == min(rho, 1024)
    result = Engine(Tables.flat(), Config(rho_limit=0)).run(event_words(1, 1, 1, 0, []))
    assert result.events[0].flags == BAD_RHO and counts(result) == [0, 0, 0, 0, 0, 1, 0, 1]


def test_trailer_faults():
    body = [header_item(), jet_item(10), jet_item(20)]
    cases = [(dict(jet_count=3), LENGTH, [0, 0, 0, 1, 0, 0, 0, 1]),
             (dict(crc=0x12345678), CRC, [0, 0, 0, 0, 1, 0, 0, 1]),
             (dict(jet_count=0, crc=0), LENGTH | CRC, [0, 0, 0, 1, 1, 0, 0, 1])]
    for override, flags, expected in cases:
        result = Engine(Tables.flat()).run(body + [trailer_for(body, **override)])
        assert result.events[0].flags == flags
        assert counts(result) == expected
        assert decode_end_beat(result.jets[-1][1])["flags"] == flags


def test_over_length_event():
    body = [header_item()] + [jet_item(10 + n) for n in range(70)]
    result = Engine(Tables.flat()).run(body + [trailer_for(body)])
    jets, ends = beats_by_kind(result)
    assert [b[0] for b in jets] == [n + L for n in range(1, 65)]
    assert [decode_jet_beat(b[1])["index"] for b in jets] == list(range(64))
    assert ends == [(71 + L, expected_end_beat(OVER_LENGTH, 64, 70, 1, 1), 1, 1)]
    assert result.counter_updates == [(65 + 3, OVER_COUNT), (71 + 3, EVENTS_COUNT)]
    config_mode = Engine(Tables.flat()).run(body + [trailer_for(body)], run_mode=lambda edge: False)
    assert config_mode.jets == [(71 + L, expected_end_beat(OVER_LENGTH | CONFIG_EVENT, 0, 70, 1, 1), 1, 1)]
    assert counts(config_mode) == [0, 0, 1, 0, 0, 0, 0, 1]


def test_received_count_saturates():
    body = [header_item()] + [jet_item(10)] * 130
    result = Engine(Tables.flat(), Config(event_timeout=200)).run(body + [trailer_for(body, jet_count=127)])
    assert result.events[0].flags == OVER_LENGTH
    assert decode_end_beat(result.jets[-1][1])["received"] == 127


def test_full_slot_with_idle_cycles():
    body = [header_item(3, 4)] + [jet_item(100 + n) for n in range(64)]
    placed = {0: body[0]}
    edge = 1
    for n, word in enumerate(body[1:]):
        if n in (10, 30, 31, 50):
            edge += 1 if n != 30 else 2
        placed[edge] = word
        edge += 1
    placed[71] = trailer_for(body)
    assert edge == 70
    result = Engine(Tables.flat()).run(at_edges(placed))
    assert result.events[0].flags == 0 and result.events[0].close_edge == 71
    assert result.summaries[0][0] == 71 + S
    assert result.summaries[0][0] - max(b[0] for b in beats_by_kind(result)[0]) <= 16


@pytest.mark.parametrize("offset", [79, 80, 81])
def test_timeout_around_trailer(offset):
    body = [header_item(), jet_item(10)]
    result = Engine(Tables.flat()).run(at_edges({0: body[0], 1: body[1], offset: trailer_for(body)}))
    event = result.events[0]
    if offset <= 80:
        assert (event.close_edge, event.close_reason, event.flags) == (offset, "trailer", 0)
        assert counts(result) == [0, 0, 0, 0, 0, 0, 0, 1]
    else:
        assert (event.close_edge, event.close_reason, event.flags) == (80, "timeout", MISSING_TRAILER)
        assert result.counter_updates == [(83, MISSING_COUNT), (83, EVENTS_COUNT), (84, STRAY_COUNT)]
    assert result.jets[-1][0] == event.close_edge + L


def test_jet_and_header_at_timeout_edge():
    result = Engine(Tables.flat()).run(at_edges({0: header_item(), 80: jet_item(10)}))
    assert result.jets == [(80 + L, expected_end_beat(MISSING_TRAILER, 0, 0, 1, 1), 1, 1)]
    assert result.counter_updates == [(83, MISSING_COUNT), (83, EVENTS_COUNT), (83, STRAY_COUNT)]

    second = [header_item(2, 2), jet_item(20)]
    result = Engine(Tables.flat()).run(at_edges({0: header_item(), 80: second[0], 81: second[1],
                                                  82: trailer_for(second)}))
    assert [(e.close_edge, e.close_reason, e.flags) for e in result.events] == [
        (80, "header", MISSING_TRAILER), (82, "trailer", 0)]
    assert counts(result) == [0, 1, 0, 0, 0, 0, 0, 2]


def test_timeout_values():
    config = Config(event_timeout=10)
    result = Engine(Tables.flat(), config).run(at_edges({0: header_item(), 9: jet_item(1)}))
    assert [(e.close_edge, e.close_reason) for e in result.events] == [(10, "timeout")]
    assert result.jets[0][0] == 9 + L and result.jets[1][0] == 10 + L

    # the count stops at 255 and a timeout of 255 still fires there
    result = Engine(Tables.flat(), Config(event_timeout=255)).run([header_item()])
    assert result.events[0].close_edge == 255

    disabled = Engine(Tables.flat(), Config(event_timeout=0))
    result = disabled.run([header_item()] + [None] * 400)
    assert result.events == [] and result.open_event is not None
    later = disabled.run([trailer_for([header_item()])], start_edge=401)
    assert [(e.close_edge, e.close_reason, e.flags) for e in later.events] == [(401, "trailer", 0)]


def test_slot_boundary():
    first = [header_item(1, 1)] + [jet_item(10)] * 3
    second = [header_item(2, 2)]
    result = Engine(Tables.flat()).run(at_edges({0: first[0], 1: first[1], 2: first[2], 3: first[3],
                                                  71: trailer_for(first), 72: second[0],
                                                  73: trailer_for(second)}))
    assert [(e.close_edge, e.close_reason, e.flags) for e in result.events] == [(71, "trailer", 0),
                                                                                (73, "trailer", 0)]


def test_drain_closes_open_event():
    result = Engine(Tables.flat()).run([header_item(), jet_item(10)])
    assert result.events[0].close_edge == 80 and result.summaries[0][0] == 80 + S
    assert result.open_event is None and result.last_edge == 80


def test_eta_range_faults():
    tables = Tables.flat()
    tables.edges[0], tables.edges[64] = -1000, 1000
    body = [header_item(), jet_item(10, -1010), jet_item(10, 5), jet_item(10, 1005)]
    result = Engine(tables).run(body + [trailer_for(body)])
    jets, ends = beats_by_kind(result)
    assert [decode_jet_beat(b[1])["eta"] for b in jets] == [-1000, 5, 999]
    assert [decode_jet_beat(b[1])["eta_clamped"] for b in jets] == [1, 0, 1]
    assert decode_end_beat(ends[0][1])["flags"] == ETA_CLAMPED
    assert result.counter_updates == [(4, ETA_COUNT), (6, ETA_COUNT), (7, EVENTS_COUNT)]
    config_mode = Engine(tables).run(body + [trailer_for(body)], run_mode=lambda edge: False)
    assert counts(config_mode) == [0, 0, 0, 0, 0, 0, 0, 1]


def test_mode_taken_at_header():
    body = [header_item(), jet_item(10), jet_item(20)]
    result = Engine(Tables.flat()).run(body + [trailer_for(body)] + body + [trailer_for(body)],
                                       run_mode=lambda edge: edge >= 1)
    config_event, run_event_ = result.events
    assert config_event.flags == CONFIG_EVENT and config_event.forwarded == 0 and config_event.received == 2
    assert run_event_.flags == 0 and run_event_.forwarded == 2
    assert result.summaries[0][1] == expected_summary(1, 1, 0, 0, 2, 0, CONFIG_EVENT)
    assert [b[0] for b in result.jets] == [3 + L, 5 + L, 6 + L, 7 + L]


def test_reset_in_mid_event():
    first = [header_item(1, 1, rho=2000), jet_item(10), jet_item(11), jet_item(12), jet_item(13)]
    second = [header_item(2, 2), jet_item(20)]
    inputs = first + [trailer_for(first)] + second + [trailer_for(second)]
    result = Engine(Tables.flat()).run(inputs, reset=lambda edge: edge in (2, 3))
    # the bad-rho count would land at edge 3 and is lost, the words at edges 4 and 5 are stray
    assert result.resets == [(2, 3)]
    assert result.jets == [(7 + L, expected_jet_beat(20, 0, 0, 0, 32), 2, 0),
                           (8 + L, expected_end_beat(0, 1, 1, 2, 2), 2, 1)]
    assert result.counter_updates == [(7, STRAY_COUNT), (8, STRAY_COUNT), (11, EVENTS_COUNT)]
    assert counts(result) == [2, 0, 0, 0, 0, 0, 0, 1]
    assert result.events[0].close_reason == "reset" and not result.events[0].end_sent

    header_first = Engine(Tables.flat()).run([header_item(), None, None] + second[1:] + [trailer_for(second)],
                                             reset=lambda edge: edge in (1, 2))
    assert header_first.events[-1].event_number == 1 and header_first.events[-1].close_reason == "reset"
    opened = Engine(Tables.flat()).run([None, None] + second + [trailer_for(second)],
                                       reset=lambda edge: edge in (0, 1))
    assert [(e.open_edge, e.close_reason) for e in opened.events] == [(2, "trailer")]


def test_reset_after_close_drops_summary():
    body = [header_item(), jet_item(10)]
    inputs = body + [trailer_for(body)] + [None] * 50
    result = Engine(Tables.flat()).run(inputs, reset=lambda edge: edge == 2 + L + 1)
    assert [b[0] for b in result.jets] == [1 + L, 2 + L]
    assert result.summaries == []
    assert result.events[0].end_sent and not result.events[0].summary_sent
    assert counts(result) == [0] * 8


# STREAM PROPERTIES

def random_stream(rng, events, tables):
    inputs = []
    for number in range(events):
        jets = [(rng.randint(0, 0xFFFF), rng.randint(-1024, 1023), rng.randrange(1024), rng.randrange(256),
                 rng.randrange(256)) for _ in range(rng.choice([0, 1, 5, 30, 64, 66]))]
        words = event_words(rng.randrange(4096), number, rng.randint(0, 1500), rng.randrange(256), jets)
        fault = rng.random()
        if fault < 0.1:
            words = words[:-1]
        elif fault < 0.2:
            words[-1] = (words[-1][0] ^ 1, 1)
        elif fault < 0.3:
            words.insert(rng.randrange(1, len(words)), (rng.getrandbits(64), rng.randrange(2)))
        for word in words:
            inputs.append(word)
            while rng.random() < 0.05:
                inputs.append(None)
        inputs += [None] * rng.randrange(8)
    return inputs


def test_stream_properties():
    rng = random.Random(21)
    tables = Tables.random(rng)
    inputs = random_stream(rng, 60, tables)
    result = Engine(tables).run(inputs, run_mode=lambda edge: edge % 997 > 60)
    edges = [b[0] for b in result.jets]
    assert edges == sorted(set(edges))
    ends = [b for b in result.jets if b[3] == 1]
    assert len(ends) == len(result.summaries) == len(result.events) == sum(counts(result)[7:])
    for event, end, summary in zip(result.events, ends, result.summaries):
        assert end[0] == event.close_edge + L and summary[0] == event.close_edge + S
        assert summary[0] - end[0] == S - L == 6
        assert decode_end_beat(end[1])["event_number"] == decode_summary(summary[1])["event_number"]
        assert decode_summary(summary[1])["pad"] == 0
    for edge, tdata, tuser, last in result.jets:
        if not last:
            beat = decode_jet_beat(tdata)
            assert beat["pt_out"] < 0xFFFF or beat["saturated"] or beat["overflow"]
            assert not (beat["saturated"] and beat["overflow"])
    for event in result.events:
        for jet in event.jets:
            assert jet["edge_out"] == jet["edge_in"] + L


def test_split_runs_match_one_run():
    rng = random.Random(8)
    tables = Tables.random(rng)
    inputs = random_stream(rng, 20, tables)
    whole = Engine(tables).run(inputs)
    engine = Engine(tables)
    cut = len(inputs) // 2 + 3
    first = engine.run(inputs[:cut], drain=False)
    second = engine.run(inputs[cut:], start_edge=cut)
    assert first.jets + second.jets == whole.jets
    assert first.summaries + second.summaries == whole.summaries
    assert [a + b for a, b in zip(first.counters, second.counters)] == whole.counters
    with pytest.raises(ValueError):
        engine.run([None], start_edge=cut)


# ACCURACY AGAINST THE FLOAT MODEL

TOLERANCE_ABSOLUTE = 2.0
TOLERANCE_RELATIVE = 0.002


def accuracy_sample(rng, tables, count, pileup=True, residual=True):
    engine = Engine(tables, pileup=pileup, residual=residual)
    floats = FloatModel(tables, pileup=pileup, residual=residual)
    jets = [(min(65534, round(2 ** rng.uniform(0, 16))), rng.randint(-1024, 1023), rng.randint(0, 128),
             rng.randint(0, 300)) for _ in range(count)]
    array = np.array(jets, dtype=float)
    expected = floats.corrected_pt(array[:, 0], array[:, 1], array[:, 2], array[:, 3])
    cases = []
    for (pt, eta, area, rho), value in zip(jets, expected):
        fixed = engine.correct(pt, eta, 0, area, rho)["pt_out"]
        # pt_out saturates at 0xFFFF by definition, so the float value is held there as well
        error = abs(fixed - min(value, 0xFFFF))
        tolerance = TOLERANCE_ABSOLUTE + TOLERANCE_RELATIVE * value
        cases.append((error / tolerance, error, fixed, float(value), (pt, eta, area, rho)))
    return cases


def report(cases, title):
    within = sum(1 for ratio, *_ in cases if ratio <= 1) / len(cases)
    lines = [f"{title}: {len(cases)} jets, {100 * within:.3f}% within 2 + 0.002 * float, worst cases:"]
    for ratio, error, fixed, value, (pt, eta, area, rho) in sorted(cases, reverse=True)[:5]:
        lines.append(f"  pt {pt:5d} eta {eta:5d} area {area:3d} rho {rho:3d}: fixed {fixed:5d} "
                     f"float {value:10.3f} error {error:6.3f} ({100 * ratio:.0f}% of tolerance)")
    return within, "\n".join(lines)


def test_float_model_on_flat_tables():
    model = FloatModel(Tables.flat())
    assert model.corrected_pt(400, 0, 32, 64) == pytest.approx(368.0)
    assert model.corrected_pt(400, 0, 33, 64) == pytest.approx(400 - 64 * 33 / 64)
    assert model.corrected_pt(10, 0, 255, 1024) == 0.0


def test_accuracy_against_float_model(capsys):
    rng = random.Random(2024)
    cases = []
    for _ in range(10):
        cases += accuracy_sample(rng, Tables.random(rng, max_segment_log2=8.0), 2000)
    within, text = report(cases, "full build, segments of 8 log2 units")
    with capsys.disabled():
        print("\n" + text)
    assert len(cases) == 20000
    assert within >= 0.999


@pytest.mark.parametrize("pileup, residual", [(False, True), (True, False), (False, False)])
def test_accuracy_other_builds(capsys, pileup, residual):
    rng = random.Random(77)
    cases = []
    for _ in range(2):
        cases += accuracy_sample(rng, Tables.random(rng), 1500, pileup, residual)
    within, text = report(cases, f"pile-up {int(pileup)} residual {int(residual)}")
    with capsys.disabled():
        print("\n" + text)
    assert within >= 0.999
