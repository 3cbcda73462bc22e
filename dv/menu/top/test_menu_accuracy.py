import math
import random
from collections import Counter
from dataclasses import replace

import cocotb

from menu.model import floatmodel
from menu.model.kinematics import (AXIS_MAX, COND_PAIR_LSB, DR2_MAX, JET, MASS_MAX, NUM_ALGOS,
                                   NUM_CONDS, NUM_CUTS, NUM_PAIR_CONDS, PT_SATURATED, TAU, Algo,
                                   Cut, Menu, PairCond, delta_eta, delta_phi, pair_dr2,
                                   pair_mass2, pair_passes, pair_qualifies)
from menu.model.reference import LATENCY, REG
from menu.model.words import decode_record, event_words, object_word
from menu.top.menu_stimulus import EventSource, random_pair, spread
from menu.top.menu_tb import MenuBench

ETA_MIN, ETA_MAX = -1024, 1023
PHI_BINS = 1024
PT_TOP = 0xFFFF
DETA_TOP = (1 << 12) - 1
DPHI_TOP = (1 << 10) - 1
MAX_JETS, MAX_TAUS = 12, 8
EDGE_BLOCKS = 40
RANDOM_BLOCKS = 30
RANDOM_EVENTS = 50
RELATIVE_FLOOR = 100.0        # GeV^2: smallest float mass for the relative mass error
WORST_SHOWN = 5

# window name, PairCond fields, top of the register field, value of a pair
WINDOWS = (
    ("deta", "deta", "deta_min", "deta_max", DETA_TOP, lambda j, k: delta_eta(j.eta, k.eta)),
    ("dphi", "dphi", "dphi_min", "dphi_max", DPHI_TOP, lambda j, k: delta_phi(j.phi, k.phi)),
    ("dr2", "distance", "dr2_min", "dr2_max", DR2_MAX, pair_dr2),
    ("mass", "mass", "mass_min", "mass_max", MASS_MAX, pair_mass2),
)


class Obj:
    """An object as sent: its word fields, and the cut bits the menu below gives it."""

    def __init__(self, object_type, pt, eta, phi, quality=0xFF):
        self.object_type = object_type
        self.pt = pt
        self.eta = eta
        self.phi = phi
        self.quality = quality
        self.cuts = quality << (8 if object_type == TAU else 0)
        self.index = None

    def moved(self, **fields):
        values = {"object_type": self.object_type, "pt": self.pt, "eta": self.eta,
                  "phi": self.phi, "quality": self.quality}
        values.update(fields)
        return Obj(**values)

    def word(self, rng):
        return object_word(self.object_type, self.pt, self.eta, self.phi, self.quality,
                           rng.getrandbits(8))


def observing_menu(pairs):
    """Cuts 0 to 7 pass jets and cuts 8 to 15 taus, each on one quality bit, and algorithm a
    fires on condition bit a alone, so that the fired bits of a record are its conditions."""
    cuts = [Cut(JET if k < 8 else TAU, 0, 1024, 1 << (k % 8), 1 << (k % 8), 0)
            for k in range(NUM_CUTS)]
    algos = [Algo(1 << a, 0, 1) if a < NUM_CONDS else Algo() for a in range(NUM_ALGOS)]
    return Menu(cuts=cuts, pairs=[replace(cond) for cond in pairs], algos=algos,
                final_mask=(1 << NUM_CONDS) - 1)


def pair_cut(obj, rng):
    """A cut that the object passes."""
    bit = rng.choice([b for b in range(8) if obj.quality >> b & 1])
    return bit + (8 if obj.object_type == TAU else 0)


# STIMULUS

def event_items(rng, source, objects, idle_share=0.2):
    words = event_words(source.head(), [obj.word(rng) for obj in objects])
    if rng.random() < idle_share:
        return spread(words, rng, len(words) + rng.randint(1, 4), "first")
    return words


def random_object(rng, object_type=None, quality=None):
    draw = rng.random()
    if draw < 0.04:
        pt = PT_SATURATED
    elif draw < 0.08:
        pt = rng.choice((0, 1, PT_TOP - 1))
    elif draw < 0.2:
        pt = rng.randrange(PT_TOP)
    else:
        pt = rng.randint(0, 800)
    eta = rng.choice((ETA_MIN, ETA_MAX)) if rng.random() < 0.05 else rng.randint(ETA_MIN, ETA_MAX)
    phi = rng.choice((0, 1023, 512)) if rng.random() < 0.05 else rng.randrange(PHI_BINS)
    return Obj(rng.choice((JET, TAU)) if object_type is None else object_type, pt, eta, phi,
               rng.getrandbits(8) if quality is None else quality)


def base_pairs(rng):
    """Pairs at the limits of every quantity, as (object, object)."""
    def pt():
        return rng.randint(1, 600)

    def kind():
        return rng.choice((JET, JET, TAU))

    def pair(pt1, eta1, phi1, pt2, eta2, phi2):
        return (Obj(kind(), pt1, eta1, phi1), Obj(kind(), pt2, eta2, phi2))

    pairs = []
    for eta1, eta2 in ((-1024, 1023), (1023, -1024), (0, 0), (0, 1), (-1, 0), (0, 255),
                       (0, 256), (0, 257), (-1024, 1022), (-1023, 1023)):
        pairs.append(pair(pt(), eta1, rng.randrange(PHI_BINS), pt(), eta2,
                          rng.randrange(PHI_BINS)))
    for phi1, phi2 in ((0, 1023), (1023, 0), (0, 512), (512, 0), (1023, 511), (0, 511), (0, 513),
                       (1, 0), (0, 0), (256, 768), (0, 163), (0, 164), (1023, 163), (1, 513)):
        eta = rng.randint(-300, 300)
        pairs.append(pair(pt(), eta, phi1, pt(), eta + rng.randint(-20, 20), phi2))
    for a, m in ((255, 0), (256, 0), (257, 0), (0, 163), (0, 164), (256, 164), (255, 163),
                 (2047, 512), (181, 116), (1, 1), (40, 30), (120, 90), (200, 10)):
        eta1 = rng.randint(ETA_MIN, ETA_MAX - a)
        phi1 = rng.randrange(PHI_BINS)
        pairs.append(pair(pt(), eta1, phi1, pt(), eta1 + a, (phi1 + m) % PHI_BINS))
    for pt1, pt2, a, m in ((PT_SATURATED, 100, 10, 20), (100, PT_SATURATED, 10, 20),
                           (PT_SATURATED, PT_SATURATED, 0, 0), (0, 500, 700, 300),
                           (PT_TOP - 1, PT_TOP - 1, 2047, 512), (PT_TOP - 1, 1, 1000, 100),
                           (1, 1, 0, 512), (400, 400, 2047, 512), (30, 40, 2047, 0),
                           (5000, 6000, 300, 256), (65000, 200, 12, 0), (200, 300, 100, 200),
                           (40, 60, 30, 400), (1000, 1000, 600, 50)):
        eta1 = rng.randint(ETA_MIN, ETA_MAX - a)
        phi1 = rng.randrange(PHI_BINS)
        pairs.append(pair(pt1, eta1, phi1, pt2, eta1 + a, (phi1 + m) % PHI_BINS))
    for i in (0, 1, 63, 127, 255, 383, 510):
        for a in (4 * i + 3, 4 * i + 4):
            eta1 = rng.randint(ETA_MIN, ETA_MAX - a)
            phi1 = rng.randrange(PHI_BINS)
            pairs.append(pair(pt(), eta1, phi1, pt(), eta1 + a,
                              (phi1 + rng.choice((0, 256, 512, rng.randrange(PHI_BINS))))
                              % PHI_BINS))
    return pairs


def neighbours(obj_j, obj_k):
    """The pair, swapped, and with one field of one object moved by one."""
    out = [(obj_j, obj_k), (obj_k, obj_j)]
    for which in (0, 1):
        for name, step in (("eta", -1), ("eta", 1), ("phi", -1), ("phi", 1), ("pt", -1),
                           ("pt", 1)):
            pair = [obj_j, obj_k]
            moved = pair[which]
            if name == "eta":
                value = min(max(moved.eta + step, ETA_MIN), ETA_MAX)
            elif name == "phi":
                value = (moved.phi + step) % PHI_BINS
            else:
                value = min(max(moved.pt + step, 0), PT_TOP)
            if value == getattr(moved, name):
                continue
            pair[which] = moved.moved(**{name: value})
            out.append(tuple(pair))
    return out


def one_side(rng, value, top):
    choices = [(value, top), (0, value)]
    if value < top:
        choices += [(value + 1, top), (0, value + 1)]
    if value > 0:
        choices += [(0, value - 1), (value - 1, top)]
    return rng.choice(choices)


def edge_cond(rng, window, obj_j, obj_k):
    """A condition on the pair's own cuts with one window whose edge is on or one away from the
    pair's value: an exact window, or one edge at a limit."""
    name, enable, low, high, top, value = window
    v = value(obj_j, obj_k)
    cond = PairCond(pair_cut(obj_j, rng), pair_cut(obj_k, rng))
    setattr(cond, enable, True)
    if rng.random() < 0.4:
        edges = (v, min(v + 1, top)) if name == "dr2" else (v, v)
    else:
        edges = one_side(rng, v, top)
    setattr(cond, low, edges[0])
    setattr(cond, high, edges[1])
    return cond


def near(rng, value, top):
    return min(max(value + rng.choice((-1, 0, 0, 1)), 0), top)


def random_cond(rng, pairs):
    """Cuts at random and windows with edges near the values of pairs of the block, or drawn
    the way the random menus draw them."""
    if rng.random() < 0.3:
        cond = random_pair(rng)
        if cond.cut_b is None:
            cond.cut_b = cond.cut_a
        return cond
    cut_a = rng.randrange(NUM_CUTS)
    cond = PairCond(cut_a, cut_a if rng.random() < 0.2 else rng.randrange(NUM_CUTS))
    for _, enable, low, high, top, value in WINDOWS:
        if rng.random() >= 0.5:
            continue
        setattr(cond, enable, True)
        first = near(rng, value(*rng.choice(pairs)), top)
        second = near(rng, value(*rng.choice(pairs)), top)
        draw = rng.random()
        if draw < 0.35:
            edges = (first, top)
        elif draw < 0.7:
            edges = (0, first)
        else:
            edges = tuple(sorted((first, second)))
        setattr(cond, low, edges[0])
        setattr(cond, high, edges[1])
    return cond


def random_event(rng, source):
    centre = source.centre()
    objects = []
    for object_type, limit in ((JET, MAX_JETS), (TAU, MAX_TAUS)):
        for _ in range(rng.choice((0, 2, limit // 2, limit, limit))):
            obj = random_object(rng, object_type)
            if rng.random() < 0.5:
                obj = obj.moved(eta=max(ETA_MIN, min(ETA_MAX, centre[0] + rng.randint(-90, 90))),
                                phi=(centre[1] + rng.randint(-90, 90)) % PHI_BINS)
            objects.append(obj)
    rng.shuffle(objects)
    return objects


# BENCH

async def reprogram(bench, pairs):
    """New pair conditions between runs."""
    await bench.to_configuration()
    for p, cond in enumerate(pairs):
        for address, value in cond.to_registers(p):
            transfer = await bench.access(address, write=True, data=value)
            assert transfer.pslverr == 0, f"write of PAIR{p} refused"
    transfer = await bench.access(REG["CONTROL"], write=True, data=1)
    assert transfer.pslverr == 0, "write of CONTROL refused"


class Block:
    """Events played with one set of pair conditions."""

    def __init__(self, conds, events, items, start):
        self.conds = conds
        self.events = events          # objects of each event, in header order
        self.headers = [start + k for k, item in enumerate(items)
                        if item is not None and item[0] >> 62 == 0b10]


async def play_block(bench, rng, source, conds, events, first=False):
    if first:
        await bench.load(observing_menu(conds))
    else:
        await reprogram(bench, conds)
    items = []
    for objects in events:
        items += event_items(rng, source, objects)
    start = await bench.play(items)
    return Block([replace(cond) for cond in conds], events, items, start)


# FLOAT COMPARISON

class Figures:
    def __init__(self):
        self.pairs = 0                # qualifying pair decisions outside every bound
        self.pairs_equal = 0
        self.direct = 0               # two-object decisions read from a record
        self.direct_equal = 0
        self.events = 0               # event decisions with every qualifying pair outside
        self.events_equal = 0
        self.undecided = Counter()
        self.on_edge = Counter()
        self.differences = []
        self.distance = []            # (error, bound, pair text)
        self.mass = []                # (relative error, error / bound, pair text)
        self.bound_faults = []
        self.seen = set()

    def measure(self, obj_j, obj_k):
        key = tuple(sorted(((obj_j.pt, obj_j.eta, obj_j.phi), (obj_k.pt, obj_k.eta, obj_k.phi))))
        if key in self.seen:
            return
        self.seen.add(key)
        a = delta_eta(obj_j.eta, obj_k.eta)
        m = delta_phi(obj_j.phi, obj_k.phi)
        text = describe_pair(obj_j, obj_k)
        b = min((25 * m + 8) >> 4, AXIS_MAX)
        if a < AXIS_MAX and b < AXIS_MAX:
            error = abs(math.sqrt(pair_dr2(obj_j, obj_k)) - float(floatmodel.distance(a, m)))
            bound = float(floatmodel.distance_bound(m))
            self.distance.append((error, bound, text))
            if error > bound:
                self.bound_faults.append(f"distance error {error:.4f} above {bound:.4f}: {text}")
        mass = pair_mass2(obj_j, obj_k)
        if PT_SATURATED not in (obj_j.pt, obj_k.pt) and mass < MASS_MAX:
            real = float(floatmodel.mass2_float(obj_j.pt, obj_k.pt, a, m))
            bound = float(floatmodel.mass_bound(obj_j.pt, obj_k.pt, a))
            error = abs(mass - real)
            relative = error / real if real >= RELATIVE_FLOOR else 0.0
            self.mass.append((relative, error / bound, error, text))
            if error > bound:
                self.bound_faults.append(f"mass error {error:.3f} above {bound:.3f}: {text}")

    def compare(self, conds, objects, fired):
        """Float decisions of an event against its record's condition bits."""
        for p, cond in enumerate(conds):
            seen = fired >> (COND_PAIR_LSB + p) & 1
            decided = True
            float_pass = False
            qualifying = 0
            for k in range(len(objects)):
                for j in range(k):
                    obj_j, obj_k = objects[j], objects[k]
                    if not pair_qualifies(cond, obj_j, obj_k):
                        continue
                    qualifying += 1
                    self.measure(obj_j, obj_k)
                    decision = floatmodel.decide(cond, obj_j, obj_k)
                    self.note_edges(cond, obj_j, obj_k)
                    if not decision.must_agree:
                        decided = False
                        self.undecided.update(decision.undecided)
                        continue
                    fixed = pair_passes(cond, obj_j, obj_k)
                    float_pass |= decision.passes
                    self.pairs += 1
                    self.pairs_equal += fixed == decision.passes
                    if fixed != decision.passes:
                        self.differences.append(f"condition {p} ({describe_cond(cond)}) pair "
                                                f"{describe_pair(obj_j, obj_k)}: fixed {fixed}, "
                                                f"float {decision.passes}")
                    if len(objects) == 2:
                        self.direct += 1
                        self.direct_equal += seen == decision.passes
                        if seen != decision.passes:
                            self.differences.append(
                                f"condition {p} ({describe_cond(cond)}) pair "
                                f"{describe_pair(obj_j, obj_k)}: record bit {seen}, float "
                                f"{decision.passes}")
            if decided and qualifying:
                self.events += 1
                self.events_equal += seen == float_pass
                if seen != float_pass:
                    self.differences.append(f"condition {p} ({describe_cond(cond)}) event of "
                                            f"{len(objects)} objects: record bit {seen}, float "
                                            f"{float_pass}")

    def note_edges(self, cond, obj_j, obj_k):
        for name, enable, low, high, _, value in WINDOWS:
            if getattr(cond, enable):
                v = value(obj_j, obj_k)
                if v - getattr(cond, low) in (-1, 0) or v - getattr(cond, high) in (-1, 0, 1):
                    self.on_edge[name] += 1

    def report(self, log):
        log.info("float comparison: %d qualifying pair decisions outside every bound, %d equal; "
                 "%d read directly from two-object records, %d equal; %d event decisions with "
                 "qualifying pairs all outside, %d equal", self.pairs, self.pairs_equal,
                 self.direct, self.direct_equal, self.events, self.events_equal)
        log.info("qualifying pairs with an edge inside a bound, by window: %s; on or next to a "
                 "window edge: %s", dict(self.undecided), dict(self.on_edge))
        log.info("%d distinct pairs measured, %d with a bounded distance, %d with a bounded mass",
                 len(self.seen), len(self.distance), len(self.mass))
        for error, bound, text in sorted(self.distance, reverse=True)[:WORST_SHOWN]:
            log.info("  distance error %.4f (bound %.4f): %s", error, bound, text)
        for relative, ratio, error, text in sorted(self.mass, reverse=True)[:WORST_SHOWN]:
            log.info("  relative mass error %.3e (%.3f GeV^2, %.3f of the bound): %s", relative,
                     error, ratio, text)
        for relative, ratio, error, text in sorted(self.mass, key=lambda e: e[1],
                                                   reverse=True)[:WORST_SHOWN]:
            log.info("  mass error %.3f GeV^2, %.3f of the bound: %s", error, ratio, text)


def describe_cond(cond):
    text = [f"cuts {cond.cut_a}/{cond.cut_b}"]
    for name, enable, low, high, _, _ in WINDOWS:
        if getattr(cond, enable):
            text.append(f"{name} [{getattr(cond, low)}, {getattr(cond, high)}"
                        f"{')' if name == 'dr2' else ']'}")
    return " ".join(text)


def describe_pair(obj_j, obj_k):
    a = delta_eta(obj_j.eta, obj_k.eta)
    m = delta_phi(obj_j.phi, obj_k.phi)
    return (f"pt {obj_j.pt}/{obj_k.pt} a {a} m {m} dR2 {pair_dr2(obj_j, obj_k)} "
            f"d {float(floatmodel.distance(a, m)):.3f} M2 {pair_mass2(obj_j, obj_k)} "
            f"M2f {float(floatmodel.mass2_float(obj_j.pt, obj_k.pt, a, m)):.3f}")


def analyse(bench, blocks):
    """Matches every event of the blocks to its record and compares it with the float model."""
    figures = Figures()
    problems = []
    records = {edge: tdata for edge, tdata, _, _ in bench.records}
    for block in blocks:
        if len(block.headers) != len(block.events):
            problems.append(f"{len(block.headers)} headers for {len(block.events)} events")
            continue
        for head, objects in zip(block.headers, block.events):
            tdata = records.get(head + LATENCY)
            if tdata is None:
                problems.append(f"no record for the header of edge {head}")
                continue
            fields = decode_record(tdata)
            if not fields["evaluated"]:
                problems.append(f"event of edge {head} not evaluated")
                continue
            figures.compare(block.conds, objects, fields["fired"])
    return figures, problems


# TESTS

@cocotb.test()
async def pairs_against_float(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    source = EventSource(rng)
    bench = await MenuBench.create(dut, budget=400000)
    blocks = []
    problems = []

    # Pairs on and next to every window edge, in two-object events
    pairs = base_pairs(rng)
    pairs += [(random_object(rng, quality=0xFF), random_object(rng, quality=0xFF))
              for _ in range(NUM_PAIR_CONDS * EDGE_BLOCKS - len(pairs))]
    for start in range(0, len(pairs), NUM_PAIR_CONDS):
        chosen = pairs[start:start + NUM_PAIR_CONDS]
        conds = [edge_cond(rng, WINDOWS[(start // NUM_PAIR_CONDS + p) % len(WINDOWS)], *pair)
                 for p, pair in enumerate(chosen)]
        conds += [PairCond() for _ in range(NUM_PAIR_CONDS - len(conds))]
        events = [list(variant) for pair in chosen for variant in neighbours(*pair)]
        rng.shuffle(events)
        blocks.append(await play_block(bench, rng, source, conds, events, first=not blocks))

    # Random events with many pairs
    for _ in range(RANDOM_BLOCKS):
        events = [random_event(rng, source) for _ in range(RANDOM_EVENTS)]
        every_pair = [(objects[j], objects[k]) for objects in events
                      for k in range(len(objects)) for j in range(k)]
        conds = [random_cond(rng, every_pair) for _ in range(NUM_PAIR_CONDS)]
        blocks.append(await play_block(bench, rng, source, conds, events))

    try:
        await bench.finish()
    except AssertionError as error:
        problems.append(f"records against the reference model: {error}")
    figures, found = analyse(bench, blocks)
    problems += found
    figures.report(bench.log)
    problems += figures.differences
    problems += figures.bound_faults
    if figures.pairs == 0 or figures.direct == 0:
        problems.append("no decision outside the bounds was compared")
    for line in problems[:20]:
        bench.log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
