from dataclasses import dataclass
from fractions import Fraction

import cocotb

from packing import OUT_JET_WORD, SUMMARY
from rjec_model import TRIG, Config, Tables, event_words
from tb import Bench

IDLE = [None] * 4
BIG = 0xFFFE
HT_MAX = (1 << 20) - 1
MHT_MIN, MHT_MAX = -(1 << 19), (1 << 19) - 1
UNITY = 1 << 16                     # response 1.0
ONE = 1 << 14                       # residual 1.0
TOP = 0xFFFF

# jet flags, bits 55:51 of the jet beat
RESPONSE_CLAMPED, SUB_ZERO, OVERFLOW, SATURATED = 16, 8, 4, 2

# sum flags, bits 79:77 of the summary
HT_SAT, MHTX_SAT, MHTY_SAT = 1, 2, 4

# RESPONSE, RESIDUAL AND PT OF THE APPLY BINS
APPLY_BINS = {
    4: (98304, ONE, (0, 1, 3, 5, 43687, 43689, 43690, 43691, BIG)),
    5: (131069, ONE, (1, 2, 32767, 32768)),
    6: (UNITY, 8192, (1, 2, 3, 5, 65533, BIG)),
    7: (500161, 62696, (2243, 2244)),
    8: (518127, 43669, (3109, 3110)),
    9: (222637, 47521, (6651, 6652)),
    10: (404453, 6637, (1, 2)),
    11: (500719, 5361, (1, 2)),
    13: (0, ONE, (1, BIG)),
    14: (UNITY, 0, (1, BIG)),
}

# Exact products of the apply bins (pt_sub x response x residual / 2**30) with their result.
# The factors of bins 7 to 11 come from a divisor search. Bin 7 gives the product nearest 65534.9
# and bins 8 to 11 the nearest ones on either side of a tie, which no round response reaches.
APPLY_POINTS = [
    (5, 32768, Fraction(131069, 2), 65534),
    (4, 43690, Fraction(65535), TOP),
    (7, 2244, Fraction("65534.9") + Fraction(1, 167772160), TOP),
    (8, 3110, Fraction(131069, 2) + Fraction(1, 1 << 29), TOP),
    (9, 6651, Fraction(131069, 2) - Fraction(1, 1 << 30), 65534),
    (4, 43689, Fraction(131067, 2), 65534),
    (4, 43687, Fraction(131061, 2), 65530),
    (4, 3, Fraction(9, 2), 4),
    (4, 5, Fraction(15, 2), 8),
    (6, 1, Fraction(1, 2), 0),
    (6, 3, Fraction(3, 2), 2),
    (6, 65533, Fraction(65533, 2), 32766),
    (10, 1, Fraction(5, 2) + Fraction(1, 1 << 30), 3),
    (11, 1, Fraction(5, 2) - Fraction(1, 1 << 30), 2),
]

# SATURATED-INPUT BIN
SATURATED_BIN = 12
SATURATED_RESPONSE = (1 << 19) - 1
SATURATED_RESIDUAL = 0xFFFF
SATURATED_RHO = 1024                # offset 4080 at area 255 and factor 1.0

# RESIDUAL-RANGE BINS, RESPONSE 0.25
RESIDUAL_BINS = (44, 45, 46, 47, 48, 49, 50, 51, 62, 63)
RESIDUAL_RESPONSE = 1 << 14
RESIDUAL_PTS = (1, 3, 100, 1000, 12345, 46000, 46341, 50000, BIG, 0, 7, 30000)
RESIDUAL_OFFSETS = (0, 1, 15, 16, 30, 31, 31, 0, 8, 24, 2, 29)

# HORNER BINS: knots and the coefficients of segments 0 to 3
HORNER_BINS = {
    54: ((16384, 20480, 24576, 28672, 32768),
         [(49152, 16384, 0, 0, 0), (60000, 1000, 0, 0, 0), (62000, 0, 500, 0, 0),
          (65536, 8192, -4096, 2048, -1024)]),
    55: ((8192, 12288, 16384, 20480, 24576),
         [(65536, -131072, 0, 0, 0), (0, 0, 0, 0, 0), (0, 0, 0, 0, 0), (32768, -65536, 0, 0, 0)]),
    56: ((0, 4096, 8192, 12288, 65535), [(-65536, 0, 0, 0, 0)] * 4),
    57: ((0, 0, 0, 0, 65535), [(0, 0, 0, 0, 0)] * 3 + [(0, 0, 0, 0, (1 << 19) - 1)]),
    58: ((0, 0, 0, 0, 65535), [(0, 0, 0, 0, 0)] * 3 + [(0, 0, 0, 0, -(1 << 19))]),
    59: ((4096, 8192, 8192, 8192, 8192),
         [(65536, 16384, 0, 0, 0), (70000, 0, 0, 0, 0), (80000, 0, 0, 0, 0), (90000, 5000, 0, 0, 0)]),
}

# CUT BOUNDARIES
ETA_CUT = 300
PT_CUT_LOW, PT_CUT_HIGH = 1000, 2000


@dataclass
class Jet:
    pt: int
    eta: int
    phi: int = 0
    area: int = 0
    expect: tuple = None            # (pt_out, flags)


def edge_of(bin_):
    return -1024 + 32 * bin_


def nearest_even(value):
    floor = value.numerator // value.denominator
    rest = value - floor
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and floor & 1):
        floor += 1
    return floor


def applied(pt, response, residual):
    q = nearest_even(Fraction(pt * response * residual, 1 << 30))
    return (TOP, OVERFLOW) if q >= TOP else (q, 0)


def lerp(low, high, weight):
    return low + ((weight * (high - low)) >> 12)


def sin_cos(phi):
    quadrant, rest = phi >> 8, phi & 255
    return [(TRIG[rest], TRIG[256 - rest]), (TRIG[256 - rest], -TRIG[rest]),
            (-TRIG[rest], -TRIG[256 - rest]), (-TRIG[256 - rest], TRIG[rest])][quadrant]


def projected(pt, trig):
    magnitude = (pt * abs(trig) + 8192) >> 14
    return -magnitude if trig < 0 else magnitude


def event_sums(jets, config):
    ht = mhtx = mhty = 0
    flags = 0
    for pt, eta, phi in jets:
        if pt >= config.ht_pt_min and abs(eta) <= config.ht_eta_max:
            if pt == TOP or ht + pt > HT_MAX:
                ht, flags = HT_MAX, flags | HT_SAT
            else:
                ht += pt
        if pt >= config.mht_pt_min and abs(eta) <= config.mht_eta_max:
            sin, cos = sin_cos(phi)
            x, y = mhtx - projected(pt, cos), mhty - projected(pt, sin)
            mhtx, mhty = min(max(x, MHT_MIN), MHT_MAX), min(max(y, MHT_MIN), MHT_MAX)
            flags |= (MHTX_SAT if mhtx != x else 0) | (MHTY_SAT if mhty != y else 0)
            if pt == TOP:
                flags |= MHTX_SAT | MHTY_SAT
    return {"ht": ht, "mhtx": mhtx, "mhty": mhty, "sum_flags": flags}


# TABLES
def arithmetic_tables():
    tables = Tables.flat()
    tables.factor = [0] * 64
    for bin_, (response, residual, _) in APPLY_BINS.items():
        tables.grid[bin_] = [residual] * 32
        for seg in range(4):
            tables.coef[4 * bin_ + seg] = [response, 0, 0, 0, 0]

    tables.factor[SATURATED_BIN] = 1 << 14
    tables.grid[SATURATED_BIN] = [SATURATED_RESIDUAL] * 32
    for seg in range(4):
        tables.coef[4 * SATURATED_BIN + seg] = [SATURATED_RESPONSE, 0, 0, 0, 0]

    # neighbouring grid values at 0 and 0xFFFF in every cell of the residual bins
    checker = [0xFFFF * (j & 1) for j in range(32)]
    rows = {44: checker, 45: checker[1:] + [0], 46: checker, 47: [0] * 32, 48: [0xFFFF] * 32,
            49: checker, 50: [0] * 32, 51: [0xFFFF] * 32, 52: [0xFFFF] * 32, 62: [0] * 32,
            63: checker}
    for row, values in rows.items():
        tables.grid[row] = list(values)
    for bin_ in RESIDUAL_BINS:
        for seg in range(4):
            tables.coef[4 * bin_ + seg] = [RESIDUAL_RESPONSE, 0, 0, 0, 0]

    for bin_, (knots, segments) in HORNER_BINS.items():
        tables.knots[bin_] = list(knots)
        for seg, coef in enumerate(segments):
            tables.coef[4 * bin_ + seg] = list(coef)
    tables.check()
    return tables


# STIMULUS
class Plan:
    def __init__(self):
        self.number = 0
        self.config = Config()
        self.jets = {}
        self.sums = {}

    def event(self, jets, rho=0, sums=None):
        """Words of one event. Its sums are checked directly when every pt_out is known, and sums
        given here must agree with the specified ones."""
        self.number += 1
        number = self.number
        self.jets[number] = jets
        if all(jet.expect for jet in jets):
            specified = event_sums([(jet.expect[0], jet.eta, jet.phi) for jet in jets], self.config)
            for key, value in (sums or {}).items():
                assert specified[key] == value, f"event {number}: {key} {value} but specified {specified[key]}"
            self.sums[number] = specified
        else:
            assert sums is None, f"event {number}: sums given with pt_out unknown"
        words = event_words(number, number, rho, 0,
                            [(jet.pt, jet.eta, jet.phi, jet.area, number & 0xFF) for jet in jets])
        return words + IDLE


def unity(pt, eta, phi=0):
    return Jet(pt, eta, phi, 200, (pt, 0))


def apply_event(plan):
    points = {(bin_, pt): (value, pt_out) for bin_, pt, value, pt_out in APPLY_POINTS}
    jets = []
    for bin_, (response, residual, pts) in APPLY_BINS.items():
        for pt in pts:
            expect = applied(pt, response, residual)
            if (bin_, pt) in points:
                value, pt_out = points.pop((bin_, pt))
                assert Fraction(pt * response * residual, 1 << 30) == value, (bin_, pt)
                assert expect == (pt_out, OVERFLOW if pt_out == TOP else 0), (bin_, pt)
            jets.append(Jet(pt, edge_of(bin_), 3 * pt % 1024, 200, expect))
    assert not points, points

    sat = SATURATED_BIN
    for pt, area, expect in ((TOP, 255, (TOP, SATURATED)), (TOP, 0, (TOP, SATURATED)),
                             (4000, 255, (0, SUB_ZERO)), (4080, 255, (0, SUB_ZERO)),
                             (4081, 255, applied(1, SATURATED_RESPONSE, SATURATED_RESIDUAL)),
                             (1, 0, (32, 0)), (BIG, 0, (TOP, OVERFLOW))):
        jets.append(Jet(pt, edge_of(sat), 5, area, expect))
    return plan.event(jets, rho=SATURATED_RHO)


def residual_events(plan, tables):
    jets = []
    for bin_ in RESIDUAL_BINS:
        row, below = (62, 63) if bin_ == 63 else (bin_, bin_ + 1)
        flat = len(set(tables.grid[row])) == 1 and len(set(tables.grid[below])) == 1
        for pt, offset in zip(RESIDUAL_PTS, RESIDUAL_OFFSETS):
            expect = None
            if flat and bin_ != 63:
                residual = lerp(tables.grid[row][0], tables.grid[below][0], 128 * offset)
                expect = applied(pt, RESIDUAL_RESPONSE, residual)
            jets.append(Jet(pt, edge_of(bin_) + offset, 7 * pt % 1024, 100, expect))
    half = len(jets) // 2
    return plan.event(jets[:half]) + plan.event(jets[half:])


def horner_event(plan):
    # x = 0 below knot 0, and x = 1.0 above knot 4, where the response is the coefficient sum
    below54 = [Jet(pt, edge_of(54), 0, 0, applied(pt, 49152, ONE)) for pt in (0, 1, 2, 7, 15)]
    inside54 = [Jet(pt, edge_of(54) + 9) for pt in (16, 100, 200, 255)]
    above54 = [Jet(pt, edge_of(54) + 20, 0, 0, applied(pt, 70656, ONE))
               for pt in (256, 257, 1000, BIG)]
    # response 1 - 2x in segment 0 and -0.5 at the last knot
    jets55 = [Jet(pt, edge_of(55), 0, 0, (pt, 0)) for pt in (1, 2, 3)]
    jets55 += [Jet(pt, edge_of(55) + 3) for pt in (5, 6, 8, 12, 40)]
    jets55 += [Jet(pt, edge_of(55) + 30, 0, 0, (0, RESPONSE_CLAMPED)) for pt in (64, 65, 1000, BIG)]
    # A saturated input still carries the response-clamped flag of its own Horner step.
    jets55 += [Jet(TOP, edge_of(55), 0, 0, (TOP, SATURATED | RESPONSE_CLAMPED))]
    jets56 = [Jet(pt, edge_of(56) + 4, 0, 0, (0, RESPONSE_CLAMPED)) for pt in (0, 1, 1000, BIG)]
    # accumulator driven past both of its limits
    jets57 = [Jet(128, edge_of(57), 0, 0, (2048, RESPONSE_CLAMPED))]
    jets57 += [Jet(pt, edge_of(57)) for pt in (1, 2, 4, 8)]
    jets58 = [Jet(128, edge_of(58), 0, 0, (0, RESPONSE_CLAMPED))]
    jets58 += [Jet(pt, edge_of(58)) for pt in (1, 2, 4, 8)]
    # knots 1 to 4 equal, so every pt above knot 0 takes segment 3 at x = 0
    jets59 = [Jet(1, edge_of(59), 0, 0, (1, 0)), Jet(3, edge_of(59)),
              Jet(4, edge_of(59), 0, 0, applied(4, 90000, ONE)),
              Jet(1000, edge_of(59), 0, 0, applied(1000, 90000, ONE)),
              Jet(BIG, edge_of(59), 0, 0, (TOP, OVERFLOW))]
    return plan.event(below54 + inside54 + above54 + jets55 + jets56 + jets57 + jets58 + jets59)


def saturation_events(plan):
    items = []

    # MHTX AND MHTY AT AND PAST THEIR LIMITS
    items += plan.event([unity(BIG, 0, 0)] * 8 + [unity(16, 0, 0)],
                        sums={"mhtx": MHT_MIN, "mhty": 0, "ht": 1 << 19, "sum_flags": 0})
    items += plan.event([unity(BIG, 0, 0)] * 8 + [unity(17, 0, 0), unity(100, 0, 512)],
                        sums={"mhtx": MHT_MIN + 100, "sum_flags": MHTX_SAT})
    items += plan.event([unity(BIG, 0, 512)] * 8 + [unity(15, 0, 512)],
                        sums={"mhtx": MHT_MAX, "sum_flags": 0})
    items += plan.event([unity(BIG, 0, 512)] * 8 + [unity(16, 0, 512)],
                        sums={"mhtx": MHT_MAX, "sum_flags": MHTX_SAT})
    items += plan.event([unity(BIG, 0, 256)] * 9,
                        sums={"mhtx": 0, "mhty": MHT_MIN, "sum_flags": MHTY_SAT})
    items += plan.event([unity(BIG, 0, 768)] * 9,
                        sums={"mhtx": 0, "mhty": MHT_MAX, "sum_flags": MHTY_SAT})

    # HT REACHING ITS LIMIT AND PASSING IT
    around = [unity(BIG, 0, 256 * (n % 4)) for n in range(16)]
    items += plan.event(around + [unity(31, 0, 0)], sums={"ht": HT_MAX, "mhtx": -31, "sum_flags": 0})
    items += plan.event(around + [unity(31, 0, 0), unity(1, 0, 0)],
                        sums={"ht": HT_MAX, "mhtx": -32, "sum_flags": HT_SAT})

    # ONE SATURATED JET, ONE OVERFLOWED JET
    items += plan.event([unity(100, 0, 0), Jet(TOP, 0, 0, 0, (TOP, SATURATED)), unity(200, 0, 0)],
                        sums={"ht": HT_MAX, "mhtx": -65835, "sum_flags": HT_SAT | MHTX_SAT | MHTY_SAT})
    items += plan.event([Jet(43690, edge_of(4), 0, 0, (TOP, OVERFLOW)), unity(100, 0, 256)],
                        sums={"ht": HT_MAX, "mhtx": -TOP, "mhty": -100,
                              "sum_flags": HT_SAT | MHTX_SAT | MHTY_SAT})
    return items


def cut_event(plan):
    jets = [unity(pt, n - 2, 97 * n) for n, pt in enumerate(
        (PT_CUT_LOW - 1, PT_CUT_LOW, PT_CUT_LOW + 1, PT_CUT_HIGH - 1, PT_CUT_HIGH, PT_CUT_HIGH + 1))]
    etas = (ETA_CUT, -ETA_CUT, ETA_CUT + 1, -ETA_CUT - 1, ETA_CUT - 1, -ETA_CUT + 1, -1024, -1023)
    jets += [unity(5000 + 10 * n, eta, 61 * n + 300) for n, eta in enumerate(etas)]
    return plan.event(jets)


# CHECKS
def check_jets(bench, plan, problems):
    beats = {}
    for _, tdata, tuser, last in bench.record.jets:
        if not last:
            beats.setdefault(tuser, []).append(OUT_JET_WORD.unpack(tdata, signed=("eta",)))
    for number, jets in plan.jets.items():
        seen = beats.get(number, [])
        if len(seen) != len(jets):
            problems.append(f"event {number}: {len(seen)} jet beats for {len(jets)} jets")
            continue
        for index, (jet, beat) in enumerate(zip(jets, seen)):
            if jet.expect and (beat["pt"], beat["flags"]) != jet.expect:
                problems.append(f"event {number} jet {index} (pt {jet.pt}, eta {jet.eta}, area {jet.area}): "
                                f"pt_out {beat['pt']} flags 0b{beat['flags']:05b}, expected "
                                f"{jet.expect[0]} flags 0b{jet.expect[1]:05b}")


def check_sums(bench, plan, problems):
    summaries = {}
    for _, tdata in bench.record.summaries:
        fields = SUMMARY.unpack(tdata, signed=("mhtx", "mhty"))
        summaries[fields["event_number"]] = fields
    for number, expected in plan.sums.items():
        seen = summaries.get(number)
        if seen is None:
            problems.append(f"event {number}: no summary")
            continue
        for key, value in expected.items():
            if seen[key] != value:
                problems.append(f"event {number}: {key} {seen[key]}, expected {value}")


@cocotb.test()
async def arithmetic_corners(dut):
    bench = await Bench.create(dut, budget=60000)
    assert bench.pileup and bench.residual, "needs the full build"
    tables = arithmetic_tables()
    await bench.load_tables(tables)
    plan = Plan()

    # APPLY, RESIDUAL, HORNER AND SUMS AT THE RESET THRESHOLDS
    await bench.configure(plan.config)
    await bench.set_mode(True)
    items = apply_event(plan) + residual_events(plan, tables) + horner_event(plan)
    items += saturation_events(plan)
    items += plan.event([unity(5000, -1024, 0), unity(6000, -1023, 256)],
                        sums={"ht": 11000, "mhtx": -5000, "mhty": -6000, "sum_flags": 0})
    items += cut_event(plan)
    await bench.play(items)
    await bench.idle()

    # CUTS AT THEIR BOUNDARIES, HT AND MHT SWAPPED
    cuts = (Config(ht_pt_min=PT_CUT_LOW, ht_eta_max=ETA_CUT, mht_pt_min=PT_CUT_HIGH, mht_eta_max=1023),
            Config(ht_pt_min=PT_CUT_HIGH, ht_eta_max=1023, mht_pt_min=PT_CUT_LOW, mht_eta_max=ETA_CUT))
    for config in cuts:
        await bench.set_mode(False)
        await bench.wait_config_active()
        plan.config = config
        await bench.configure(config)
        await bench.set_mode(True)
        await bench.play(cut_event(plan))
        await bench.idle()

    # ONLY PT_OUT 0xFFFF AT ETA 0 PASSES
    await bench.set_mode(False)
    await bench.wait_config_active()
    plan.config = Config(ht_pt_min=TOP, ht_eta_max=0, mht_pt_min=TOP, mht_eta_max=0)
    await bench.configure(plan.config)
    await bench.set_mode(True)
    saturated = [Jet(TOP, eta, 0, 0, (TOP, SATURATED)) for eta in (1, 0, -1)]
    items = plan.event([unity(BIG, 0)] + saturated,
                       sums={"ht": HT_MAX, "mhtx": -TOP, "sum_flags": HT_SAT | MHTX_SAT | MHTY_SAT})
    items += plan.event([unity(BIG, 0), saturated[0], saturated[2]],
                        sums={"ht": 0, "mhtx": 0, "sum_flags": 0})
    await bench.play(items)
    await bench.idle()

    problems = []
    check_jets(bench, plan, problems)
    check_sums(bench, plan, problems)
    bench.log.info("direct checks: %d jets, %d summaries",
                   sum(1 for jets in plan.jets.values() for jet in jets if jet.expect), len(plan.sums))
    try:
        bench.check()
    except AssertionError as error:
        problems.append(f"scoreboard: {error}")
    for line in problems:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
