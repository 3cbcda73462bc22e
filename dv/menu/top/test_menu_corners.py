import math
import random

import cocotb

from menu.model.kinematics import (COND_PAIR_LSB, COND_SUM_LSB, JET, MASS_MAX, NUM_ALGOS,
                                   NUM_CONDS, PT_SATURATED, TAU, Algo, Cut, Menu, PairCond,
                                   SumCond)
from menu.model.reference import LATENCY
from menu.model.words import decode_record, event_words, object_word, sums_word
from menu.top.menu_stimulus import EventSource, slot_items
from menu.top.menu_tb import MenuBench, counts

COSH_LAST = 6045674           # C[511]
SINE_QUARTER = 16384          # S[256]
SUM_MIN = -(1 << 19)
SUM_MAX = (1 << 19) - 1
HT_MAX = (1 << 20) - 1
HT_T = 123456
MHT_T = 5000
MHT_WIDE_T = 741455           # the largest T with T^2 <= 2^39
MASS_A2047 = (100 * 100 * (4 * COSH_LAST - SINE_QUARTER)) >> 17

# CUTS
SATURATED_JET, SATURATED_TAU, ANY_JET, ANY_TAU = 7, 8, 10, 11
QUALITY_JETS, MARKED_JET, MARKED_TAU, SATURATED_JETS = 12, 13, 14, 15
MARK = 0x80
PAIRED = 0x40


def cut(object_type, multiplicity, pt_min=0, quality=0):
    return Cut(object_type, pt_min, 1024, quality, quality, multiplicity)


CUTS = [
    cut(JET, 12), cut(JET, 13), cut(TAU, 8), cut(TAU, 9),
    cut(JET, 0), cut(JET, 21), cut(TAU, 0), cut(JET, 1, PT_SATURATED),
    cut(TAU, 1, PT_SATURATED), cut(TAU, 31), cut(JET, 1), cut(TAU, 1),
    cut(JET, 2, quality=PAIRED), cut(JET, 1, quality=MARK), cut(TAU, 1, quality=MARK),
    cut(JET, 2, PT_SATURATED),
]
SUMS = [SumCond(False, HT_T), SumCond(True, MHT_T), SumCond(True, MHT_WIDE_T), SumCond(False, 1)]
PAIRS = [
    PairCond(ANY_JET, ANY_TAU, mass=True, mass_min=MASS_MAX, mass_max=MASS_MAX),
    PairCond(QUALITY_JETS, QUALITY_JETS, mass=True, mass_min=MASS_A2047, mass_max=MASS_A2047),
    PairCond(QUALITY_JETS, QUALITY_JETS, dphi=True, dphi_min=1, dphi_max=1),
    PairCond(QUALITY_JETS, QUALITY_JETS, dphi=True, dphi_min=512, dphi_max=512),
    PairCond(MARKED_JET, MARKED_TAU),
    PairCond(ANY_JET, ANY_TAU),
    PairCond(SATURATED_JETS, SATURATED_JETS, mass=True, mass_min=MASS_MAX, mass_max=MASS_MAX),
    PairCond(SATURATED_JET, ANY_JET, mass=True, mass_min=0, mass_max=MASS_MAX - 1),
]


def corner_menu():
    """Algorithm a fires on condition bit a alone, so the fired bits are the conditions."""
    algos = [Algo(1 << a, 0, 1) if a < NUM_CONDS else Algo() for a in range(NUM_ALGOS)]
    return Menu(cuts=CUTS, sums=SUMS, pairs=PAIRS, algos=algos, final_mask=1)


def pair(p):
    return COND_PAIR_LSB + p


def total(p):
    return COND_SUM_LSB + p


def jet(rng, pt=None, eta=None, phi=None, quality=0):
    return object_word(JET, rng.randint(0, 1000) if pt is None else pt,
                       rng.randint(-1024, 1023) if eta is None else eta,
                       rng.randrange(1024) if phi is None else phi, quality, rng.getrandbits(8))


def tau(rng, pt=None, eta=None, phi=None, quality=0):
    return object_word(TAU, rng.randint(0, 1000) if pt is None else pt,
                       rng.randint(-1024, 1023) if eta is None else eta,
                       rng.randrange(1024) if phi is None else phi, quality, rng.getrandbits(8))


def conditions(*set_bits):
    return sum(1 << bit for bit in set_bits)


class Corner:
    """An event's body words and what its record must show: every condition bit when conditions
    is given, else the bits in want, and the flags in flags."""

    def __init__(self, name, body, conditions=None, want=None, flags=None):
        self.name = name
        self.body = body
        self.conditions = conditions
        self.want = want or {}
        self.flags = {"evaluated": 1, "over_length": 0, **(flags or {})}

    def problems(self, fields):
        found = []
        fired = fields["fired"] & ((1 << NUM_CONDS) - 1)
        if self.conditions is not None and fired != self.conditions:
            found.append(f"conditions 0x{fired:07x}, expected 0x{self.conditions:07x}")
        for bit, value in self.want.items():
            if fired >> bit & 1 != value:
                found.append(f"condition bit {bit} is {fired >> bit & 1}, expected {value}")
        for name, value in self.flags.items():
            if fields[name] != value:
                found.append(f"{name} {fields[name]}, expected {value}")
        return [f"{self.name}: {text}" for text in found]


# EVENTS

def object_corners(rng):
    corners = []

    # Empty event, and N = 0 against N of 21 and 31
    corners.append(Corner("empty event", [], conditions(4, 6)))

    # 20 objects: marks on object 0 and object 19 only
    jets = [jet(rng, quality=MARK)] + [jet(rng) for _ in range(11)]
    taus = [tau(rng) for _ in range(7)] + [tau(rng, quality=MARK)]
    middle = jets[1:] + taus[:-1]
    rng.shuffle(middle)
    corners.append(Corner("20 objects", [jets[0]] + middle + [taus[-1]],
                          conditions(0, 2, 4, 6, ANY_JET, ANY_TAU, MARKED_JET, MARKED_TAU,
                                     pair(4), pair(5))))

    # The 13th jet is dropped, so its mark and its count are lost
    body = [jet(rng) for _ in range(12)] + [jet(rng, quality=MARK), tau(rng, quality=MARK)]
    corners.append(Corner("13th jet", body,
                          conditions(0, 4, 6, ANY_JET, ANY_TAU, MARKED_TAU, pair(5)),
                          flags={"over_length": 1}))
    body = [tau(rng, quality=MARK)] + [jet(rng) for _ in range(13)]
    corners.append(Corner("13th jet after a tau", body, want={0: 1, 1: 0, pair(4): 0},
                          flags={"over_length": 1}))

    # The 9th tau likewise
    body = [jet(rng, quality=MARK)] + [tau(rng) for _ in range(8)] + [tau(rng, quality=MARK)]
    corners.append(Corner("9th tau", body,
                          conditions(2, 4, 6, ANY_JET, ANY_TAU, MARKED_JET, pair(5)),
                          flags={"over_length": 1}))

    # Saturated pt in a pair
    body = [jet(rng, pt=PT_SATURATED), tau(rng, pt=100), jet(rng, pt=200)]
    corners.append(Corner("saturated jet with a tau and a jet", body,
                          conditions(4, 6, SATURATED_JET, ANY_JET, ANY_TAU, pair(0), pair(5))))
    body = [tau(rng, pt=PT_SATURATED), jet(rng, pt=0)]
    corners.append(Corner("saturated tau with a jet of pt 0", body,
                          conditions(4, 6, SATURATED_TAU, ANY_JET, ANY_TAU, pair(0), pair(5))))
    body = [jet(rng, pt=PT_SATURATED), jet(rng, pt=PT_SATURATED)]
    corners.append(Corner("two saturated jets", body,
                          conditions(4, 6, SATURATED_JET, ANY_JET, SATURATED_JETS, pair(6))))
    body = [jet(rng, pt=PT_SATURATED, eta=0, phi=0), jet(rng, pt=1, eta=0, phi=0)]
    corners.append(Corner("saturated jet with a jet of pt 1 at the same place", body,
                          want={pair(7): 0, SATURATED_JET: 1}))

    # Mass at the largest delta eta, and on both sides of the last cosh bin
    for eta1, eta2, passes in ((-1024, 1023, 1), (1023, -1024, 1), (-1024, 1022, 1),
                               (-1023, 1023, 1), (-1024, 1019, 0), (-1024, 1020, 1)):
        phi = rng.randrange(1024)
        body = [jet(rng, 100, eta1, phi, PAIRED), jet(rng, 100, eta2, phi, PAIRED)]
        corners.append(Corner(f"mass at delta eta {abs(eta1 - eta2)}", body,
                              want={pair(1): passes, QUALITY_JETS: 1}))
    body = [jet(rng, 100, -1024, 7, PAIRED), jet(rng, 101, 1023, 7, PAIRED)]
    corners.append(Corner("mass at delta eta 2047, one pt moved", body, want={pair(1): 0}))

    # Delta phi at the wrap
    for phi1, phi2, one, half in ((0, 1023, 1, 0), (1023, 0, 1, 0), (0, 512, 0, 1),
                                  (512, 0, 0, 1), (1023, 511, 0, 1), (511, 1023, 0, 1),
                                  (0, 511, 0, 0), (0, 513, 0, 0), (1, 0, 1, 0), (0, 1022, 0, 0),
                                  (1023, 1023, 0, 0), (513, 1, 0, 1)):
        body = [jet(rng, phi=phi1, quality=PAIRED), jet(rng, phi=phi2, quality=PAIRED)]
        corners.append(Corner(f"delta phi of phi {phi1} and {phi2}", body,
                              want={pair(2): one, pair(3): half}))
    return corners


def sums_corners(rng):
    corners = []

    def mht(x, y, threshold):
        return int(x * x + y * y >= threshold * threshold)

    # No sums word: HT, MHTx and MHTy are zero
    corners.append(Corner("no sums word", [jet(rng), tau(rng)],
                          want={total(0): 0, total(1): 0, total(2): 0, total(3): 0}))
    corners.append(Corner("sums word of zeros", [sums_word(0, 0, 0)],
                          conditions(4, 6)))

    # A second sums word is dropped
    first, second = sums_word(HT_T, 3000, 4000), sums_word(0, 0, 0)
    corners.append(Corner("second sums word of zeros", [jet(rng), first, tau(rng), second],
                          want={total(0): 1, total(1): 1, total(2): 0, total(3): 1},
                          flags={"over_length": 1}))
    corners.append(Corner("second sums word over zeros", [second, jet(rng), first],
                          want={total(0): 0, total(1): 0, total(2): 0, total(3): 0},
                          flags={"over_length": 1}))

    # HT at T
    for ht in (HT_T, HT_T - 1, HT_T + 1, HT_MAX, 1, 0):
        corners.append(Corner(f"HT {ht}", [sums_word(ht, 0, 0)],
                              want={total(0): int(ht >= HT_T), total(3): int(ht >= 1)}))

    # MHT at exactly T^2, next to it, in every quadrant and at the field limits
    for x, y in ((3000, 4000), (3000, 3999), (-3000, -4000), (-4000, 3000), (4000, -3000),
                 (5000, 0), (0, -5000), (4999, 0), (0, 5001), (-5000, 0), (1, 4999),
                 (SUM_MIN, SUM_MIN), (SUM_MIN, SUM_MIN + 1), (SUM_MAX, SUM_MAX),
                 (SUM_MIN, 0), (0, SUM_MAX)):
        corners.append(Corner(f"MHT of ({x}, {y})", [sums_word(0, x, y)],
                              want={total(1): mht(x, y, MHT_T), total(2): mht(x, y, MHT_WIDE_T)}))
    return corners


def wide_mht_corners(rng, thresholds):
    """MHT components of up to 19 bits on and next to the circle of each large threshold, so
    that every partial product of the squares carries its top bits."""
    corners = []
    for s, threshold in enumerate(thresholds):
        for _ in range(10):
            x = rng.randint(threshold // 8, min(threshold, SUM_MAX))
            rest = threshold * threshold - x * x
            y = math.isqrt(rest)
            y += y * y < rest
            for dy in (0, -1, 1):
                if abs(y + dy) > SUM_MAX:
                    continue
                sx, sy = rng.choice((1, -1)) * x, rng.choice((1, -1)) * (y + dy)
                if sx < SUM_MIN or sy < SUM_MIN:
                    continue
                corners.append(Corner(
                    f"MHT of ({sx}, {sy}) against {threshold}", [sums_word(0, sx, sy)],
                    want={total(k): int(sx * sx + sy * sy >= t * t)
                          for k, t in enumerate(thresholds)}))
    return corners


def wide_mht_menu(thresholds):
    algos = [Algo(1 << a, 0, 1) if a < NUM_CONDS else Algo() for a in range(NUM_ALGOS)]
    return Menu(cuts=CUTS, sums=[SumCond(True, t) for t in thresholds], pairs=PAIRS,
                algos=algos, final_mask=1)


# RUN

async def run(dut, corners, seed, menu=None):
    rng = random.Random(seed)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=len(corners) * 80 + 4000)
    await bench.load(menu or corner_menu())

    items = []
    headers = []
    for index, corner in enumerate(corners):
        words = event_words(source.head(), corner.body)
        placed = words if index % 3 else slot_items(words, rng)
        offset = next(k for k, item in enumerate(placed) if item is not None)
        headers.append(len(items) + offset)
        items += placed
    start = await bench.play(items)

    problems = []
    try:
        await bench.finish()
    except AssertionError as error:
        problems.append(f"records against the reference model: {error}")
    if bench.final_counters != counts(over_length=sum(c.flags["over_length"] for c in corners)):
        problems.append(f"fault counters {bench.final_counters}")
    records = {edge: tdata for edge, tdata, _, _ in bench.records}
    for corner, offset in zip(corners, headers):
        tdata = records.get(start + offset + LATENCY)
        if tdata is None:
            problems.append(f"{corner.name}: no record")
            continue
        problems += corner.problems(decode_record(tdata))
    for line in problems:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    bench.log.info("%d corner events, each record as the corner needs", len(corners))


@cocotb.test()
async def object_limits_and_pairs(dut):
    await run(dut, object_corners(random.Random(cocotb.RANDOM_SEED)), cocotb.RANDOM_SEED)


@cocotb.test()
async def sum_thresholds(dut):
    await run(dut, sums_corners(random.Random(cocotb.RANDOM_SEED + 1)), cocotb.RANDOM_SEED + 1)


@cocotb.test()
async def wide_mht_thresholds(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    thresholds = [rng.randint(1 << 17, MHT_WIDE_T) for _ in range(4)]
    await run(dut, wide_mht_corners(rng, thresholds), cocotb.RANDOM_SEED + 2,
              wide_mht_menu(thresholds))
