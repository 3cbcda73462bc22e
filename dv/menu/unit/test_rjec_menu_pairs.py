import random
from collections import Counter
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from menu.model.kinematics import (DR2_MAX, JET, MASS_MAX, NUM_CUTS, NUM_PAIR_CONDS, PT_SATURATED,
                                   TAU, Object, PairCond, delta_eta, delta_phi, pair_condition,
                                   pair_dr2, pair_mass2, pair_passes, pair_qualifies)
from packing import Layout

CLOSE_DELAY = 13              # path_i sampled at s, close_o sampled at s + 13
MAX_OBJECTS = 20
ETA_MIN, ETA_MAX = -1024, 1023
PHI_BINS = 1024
PT_TOP = 0xFFFF
DETA_TOP = (1 << 12) - 1      # register fields
DPHI_TOP = (1 << 10) - 1
ALL_CUTS = (1 << NUM_CUTS) - 1
SHOWN = 8

OBJECT = Layout(("valid", 1), ("object_type", 1), ("index", 5), ("pt", 16), ("eta", 11),
                ("phi", 10), ("cuts", NUM_CUTS))
CLOSE = Layout(("valid", 1), ("run_mode", 1), ("restart", 1), ("line_addr", 7), ("bx", 12),
               ("event_number", 24), ("flags", 5), ("multiplicity", NUM_CUTS))
SUMS = Layout(("ht", 20), ("mhtx", 20), ("mhty", 20))
PATH = Layout(("header", 1), ("object", OBJECT.width), ("close", CLOSE.width),
              ("sums", SUMS.width))
PAIR_COND = Layout(("cut_a", 4), ("cut_b", 4), ("mass", 1), ("dr2", 1), ("dphi", 1), ("deta", 1),
                   ("deta_min", 12), ("deta_max", 12), ("dphi_min", 10), ("dphi_max", 10),
                   ("dr2_min", 17), ("dr2_max", 17), ("mass_min", 32), ("mass_max", 32))

# window name, PairCond fields, top of the register field, value of a pair
WINDOWS = (
    ("deta", "deta", "deta_min", "deta_max", DETA_TOP, lambda j, k: delta_eta(j.eta, k.eta)),
    ("dphi", "dphi", "dphi_min", "dphi_max", DPHI_TOP, lambda j, k: delta_phi(j.phi, k.phi)),
    ("dr2", "distance", "dr2_min", "dr2_max", DR2_MAX, pair_dr2),
    ("mass", "mass", "mass_min", "mass_max", MASS_MAX, pair_mass2),
)


def pack_cond(cond):
    return PAIR_COND.pack(cut_a=cond.cut_a, cut_b=cond.cut_b, mass=cond.mass, dr2=cond.distance,
                          dphi=cond.dphi, deta=cond.deta, deta_min=cond.deta_min,
                          deta_max=cond.deta_max, dphi_min=cond.dphi_min, dphi_max=cond.dphi_max,
                          dr2_min=cond.dr2_min, dr2_max=cond.dr2_max, mass_min=cond.mass_min,
                          mass_max=cond.mass_max)


def pack_conds(conds):
    word = 0
    for p, cond in enumerate(conds):
        word |= pack_cond(cond) << (PAIR_COND.width * p)
    return word


def expected_bits(conds, objects):
    return sum(int(pair_condition(cond, objects)) << p for p, cond in enumerate(conds))


def describe_cond(cond):
    text = [f"cuts {cond.cut_a}/{cond.cut_b}"]
    for name, enable, low, high, _, _ in WINDOWS:
        if getattr(cond, enable):
            text.append(f"{name} [{getattr(cond, low)}, {getattr(cond, high)}"
                        f"{')' if name == 'dr2' else ']'}")
    return " ".join(text)


def describe_pair(obj_j, obj_k):
    return (f"({obj_j.index}, {obj_k.index}) a {delta_eta(obj_j.eta, obj_k.eta)} "
            f"m {delta_phi(obj_j.phi, obj_k.phi)} dR2 {pair_dr2(obj_j, obj_k)} "
            f"M2 {pair_mass2(obj_j, obj_k)}")


def random_close(rng):
    return CLOSE.pack(valid=1) | rng.getrandbits(CLOSE.width - 1)


# STIMULUS

def edge_heavy(rng, low, high, share=0.05):
    draw = rng.random()
    if draw < share:
        return low
    if draw < 2 * share:
        return high
    return rng.randint(low, high)


def random_pt(rng):
    draw = rng.random()
    if draw < 0.04:
        return PT_SATURATED
    if draw < 0.08:
        return rng.choice((0, 1, PT_SATURATED - 1))
    if draw < 0.2:
        return rng.randrange(PT_TOP)
    return rng.randint(0, 800)


def random_object(rng, cut_density=0.3):
    cuts = sum(1 << c for c in range(NUM_CUTS) if rng.random() < cut_density)
    return Object(rng.choice((JET, TAU)), random_pt(rng), edge_heavy(rng, ETA_MIN, ETA_MAX),
                  edge_heavy(rng, 0, PHI_BINS - 1), cuts=cuts)


def near(rng, value, top):
    return min(max(value + rng.choice((-1, 0, 0, 1)), 0), top)


def random_cond(rng, pairs, window_share=0.5):
    """Cuts drawn at random and windows with edges on or next to values of the given pairs."""
    cut_a = rng.randrange(NUM_CUTS)
    cond = PairCond(cut_a, cut_a if rng.random() < 0.25 else rng.randrange(NUM_CUTS))
    for _, enable, low, high, top, value in WINDOWS:
        if not pairs or rng.random() >= window_share:
            continue
        setattr(cond, enable, True)
        first = near(rng, value(*rng.choice(pairs)), top)
        second = near(rng, value(*rng.choice(pairs)), top)
        draw = rng.random()
        if draw < 0.3:
            edges = (first, top)
        elif draw < 0.6:
            edges = (0, first)
        elif draw < 0.95:
            edges = tuple(sorted((first, second)))
        else:
            edges = (max(first, second), min(first, second))
        setattr(cond, low, edges[0])
        setattr(cond, high, edges[1])
    return cond


def pairs_of(events):
    return [(objects[j], objects[k]) for objects in events
            for k in range(len(objects)) for j in range(k)]


def beats_of(rng, events, merge=0.5, gap=0.1, idle_after=0.3):
    """Beats of events back to back. An event closes in the same beat as the next header or
    alone, and the next event's objects follow its header with no idle beat unless drawn."""
    beats = []
    carry = None
    for objects in events:
        beats.append({"header": True, "close": carry})
        carry = None
        for obj in objects:
            while rng.random() < gap:
                beats.append({})
            beats.append({"object": obj})
        while rng.random() < gap:
            beats.append({})
        if rng.random() < merge:
            carry = random_close(rng)
        else:
            beats.append({"close": random_close(rng)})
            while rng.random() < idle_after:
                beats.append({})
    if carry is not None:
        beats.append({"close": carry})
    return beats


# BENCH

class Expected:
    def __init__(self, close, bits, objects, conds):
        self.close = close
        self.bits = bits
        self.objects = objects
        self.conds = conds


class PairsBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.edge = 0
        self.conds = [PairCond() for _ in range(NUM_PAIR_CONDS)]
        self.objects = None           # objects of the open event, None outside an event
        self.expected = {}            # edge -> Expected
        self.in_reset = True
        self.errors = []
        self.closes = 0
        self.decisions = 0            # pair and condition decisions behind the checked bits
        self.qualifying = 0
        self.set_bits = [0] * NUM_PAIR_CONDS
        self.clear_bits = [0] * NUM_PAIR_CONDS
        self.edge_hits = Counter()    # window -> qualifying pairs on an edge or one across it
        self.sizes = Counter()

    async def start(self):
        dut = self.dut
        for port, layout in ((dut.path_i, PATH), (dut.close_o, CLOSE)):
            if len(port) != layout.width:
                raise AssertionError(f"{port._name} is {len(port)} bits, the bench packs "
                                     f"{layout.width}")
        if len(dut.pair_conds_i) != NUM_PAIR_CONDS * PAIR_COND.width:
            raise AssertionError(f"pair_conds_i is {len(dut.pair_conds_i)} bits, the bench packs "
                                 f"{NUM_PAIR_CONDS * PAIR_COND.width}")
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        dut.path_i.value = Immediate(self._path_word({}))
        dut.pair_conds_i.value = Immediate(pack_conds(self.conds))
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        cocotb.start_soon(self._count())
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.in_reset = False

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.edge += 1

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= 40:
            self.dut._log.error("%s", text)

    # ONE EDGE
    async def step(self, beat=None):
        """Checks the outputs sampled at the next edge and drives the beat that edge samples:
        header (bool), object (Object) and close (a packed close_info_t, valid set)."""
        beat = beat or {}
        await FallingEdge(self.dut.clk_i)
        edge = self.edge + 1
        self._check(edge)

        close = beat.get("close")
        if close is not None:
            if self.objects is None:
                raise RuntimeError(f"close at edge {edge} with no open event")
            bits = expected_bits(self.conds, self.objects)
            self.expected[edge + CLOSE_DELAY] = Expected(close, bits, self.objects,
                                                         list(self.conds))
            self._count_decisions(self.objects)
            self.objects = None
        if beat.get("header"):
            self.objects = []
        obj = beat.get("object")
        if obj is not None:
            if self.objects is None or len(self.objects) == MAX_OBJECTS:
                raise RuntimeError(f"object at edge {edge} outside an event or past the 20th")
            obj = replace(obj, index=len(self.objects))
            self.objects.append(obj)
            beat = {**beat, "object": obj}
        self.dut.path_i.value = self._path_word(beat)
        return edge

    def _path_word(self, beat):
        rng = self.rng
        obj = beat.get("object")
        if obj is None:
            object_word = rng.getrandbits(OBJECT.width - 1)
        else:
            object_word = OBJECT.pack(valid=1, object_type=obj.object_type, index=obj.index,
                                      pt=obj.pt, eta=obj.eta, phi=obj.phi, cuts=obj.cuts)
        close = beat.get("close")
        close_word = rng.getrandbits(CLOSE.width - 1) if close is None else close
        return PATH.pack(header=bool(beat.get("header")), object=object_word, close=close_word,
                         sums=rng.getrandbits(SUMS.width))

    async def run(self, beats):
        for beat in beats:
            await self.step(beat)

    async def idle(self, count=1):
        for _ in range(count):
            await self.step()

    async def drain(self):
        """Steps until every close driven so far has been checked."""
        if self.objects is not None:
            raise RuntimeError("drain with an open event")
        while self.expected:
            await self.step()
        await self.step()

    async def set_conds(self, conds):
        """New pair conditions, driven once nothing is in flight."""
        await self.drain()
        self.conds = [replace(cond) for cond in conds]
        self.dut.pair_conds_i.value = pack_conds(self.conds)
        await self.step()

    async def reset(self, edges=3):
        """rst_ni sampled low at edges edges. Closes in flight are lost."""
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        self.dut.path_i.value = self._path_word({})
        self.in_reset = True
        for _ in range(edges):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.in_reset = False
        self.expected.clear()
        self.objects = None

    # CHECKS
    def _check(self, edge):
        if self.in_reset:
            return
        close = self.dut.close_o.value
        want = self.expected.pop(edge, None)
        valid = str(close)[0]
        if want is None:
            if valid != "0":
                self.error(f"edge {edge}: close_o.valid is {valid} with no close sampled "
                           f"{CLOSE_DELAY} edges before")
            return
        self.closes += 1
        pairs = self.dut.pair_o.value
        if not close.is_resolvable or not pairs.is_resolvable:
            self.error(f"edge {edge}: close_o {close} pair_o {pairs} with unknown bits")
            return
        if int(close) != want.close:
            self.error(f"edge {edge}: close_o {CLOSE.unpack(int(close))}, expected "
                       f"{CLOSE.unpack(want.close)}")
        got = int(pairs)
        for p in range(NUM_PAIR_CONDS):
            (self.set_bits if want.bits >> p & 1 else self.clear_bits)[p] += 1
        if got != want.bits:
            self.error(self._describe_difference(edge, want, got))

    def _describe_difference(self, edge, want, got):
        lines = [f"edge {edge}: pair_o {got:08b}, expected {want.bits:08b}, event of "
                 f"{len(want.objects)} objects closed at edge {edge - CLOSE_DELAY}"]
        objects = want.objects
        for p, cond in enumerate(want.conds):
            if (got ^ want.bits) >> p & 1:
                passing = [describe_pair(objects[j], objects[k]) for k in range(len(objects))
                           for j in range(k) if pair_passes(cond, objects[j], objects[k])]
                lines.append(f"  condition {p} ({describe_cond(cond)}): passing pairs "
                             f"{passing[:3] or 'none'}")
        for obj in objects[:MAX_OBJECTS]:
            lines.append(f"  object {obj.index}: pt {obj.pt} eta {obj.eta} phi {obj.phi} "
                         f"cuts {obj.cuts:04x}")
        return "\n".join(lines)

    def _count_decisions(self, objects):
        self.sizes[len(objects)] += 1
        for k in range(len(objects)):
            for j in range(k):
                for cond in self.conds:
                    self.decisions += 1
                    if not pair_qualifies(cond, objects[j], objects[k]):
                        continue
                    self.qualifying += 1
                    for name, enable, low, high, _, value in WINDOWS:
                        if not getattr(cond, enable):
                            continue
                        v = value(objects[j], objects[k])
                        if v - getattr(cond, low) in (-1, 0) or v - getattr(cond, high) in (0, 1):
                            self.edge_hits[name] += 1

    def finish(self, name):
        if self.expected:
            self.error(f"{len(self.expected)} closes never seen on close_o")
        log = self.dut._log
        log.info("%s: %d closes checked, %d pair decisions (%d qualifying), bits set per "
                 "condition %s, clear %s, qualifying pairs on or next to a window edge %s, "
                 "events by size %s", name, self.closes, self.decisions, self.qualifying,
                 self.set_bits, self.clear_bits, dict(self.edge_hits),
                 dict(sorted(self.sizes.items())))
        assert not self.errors, f"{len(self.errors)} errors, first: " + "; ".join(
            self.errors[:SHOWN])


async def started(dut, seed_offset):
    bench = PairsBench(dut, random.Random(cocotb.RANDOM_SEED + seed_offset))
    await bench.start()
    await bench.idle(2)
    return bench


# WINDOW EDGES

def obj(pt, eta, phi, cuts=ALL_CUTS, object_type=JET):
    return Object(object_type, pt, eta, phi, cuts=cuts)


def base_pairs(rng):
    """Pairs whose values sit at the limits of each quantity."""
    def pt():
        return rng.randint(1, 600)

    def phi():
        return rng.randrange(PHI_BINS)

    pairs = []

    # delta eta
    for eta1, eta2 in ((-1024, 1023), (1023, -1024), (0, 0), (0, 1), (-1024, -1024),
                       (1023, 1023), (-1, 0), (-128, 128), (0, 255), (0, 256), (0, 257),
                       (-1024, 1022), (-1023, 1023)):
        pairs.append((obj(pt(), eta1, phi()), obj(pt(), eta2, phi())))

    # delta phi at the wrap
    for phi1, phi2 in ((0, 1023), (1023, 0), (0, 512), (512, 0), (1023, 511), (511, 1023),
                       (0, 511), (511, 0), (0, 513), (513, 0), (1, 0), (0, 0), (1023, 1023),
                       (512, 1023), (256, 768), (0, 163), (0, 164), (0, 165), (1023, 163),
                       (860, 0), (1, 513)):
        eta = rng.randint(-300, 300)
        pairs.append((obj(pt(), eta, phi1), obj(pt(), eta + rng.randint(-20, 20), phi2)))

    # distance: axis clamps, 65536 and the 17-bit clamp
    for a, m in ((255, 0), (256, 0), (257, 0), (0, 163), (0, 164), (0, 165), (256, 164),
                 (255, 163), (257, 165), (2047, 512), (181, 116), (256, 163), (255, 164),
                 (1, 1), (0, 0), (600, 300)):
        eta1 = rng.randint(ETA_MIN, ETA_MAX - a)
        phi1 = phi()
        pairs.append((obj(pt(), eta1, phi1), obj(pt(), eta1 + a, (phi1 + m) % PHI_BINS)))

    # mass: saturated and zero pt, product saturation, largest a, both sides of cosh bins
    for pt1, pt2, a, m in ((PT_SATURATED, 100, 10, 20), (100, PT_SATURATED, 10, 20),
                           (PT_SATURATED, PT_SATURATED, 0, 0), (PT_SATURATED, 0, 0, 0),
                           (0, 500, 700, 300), (PT_SATURATED - 1, PT_SATURATED - 1, 2047, 512),
                           (PT_SATURATED - 1, PT_SATURATED - 1, 0, 0),
                           (PT_SATURATED - 1, 1, 1000, 100), (1, 1, 0, 512), (1, 1, 2047, 0),
                           (400, 400, 2047, 512), (30, 40, 2047, 0), (2, 3, 0, 1),
                           (5000, 6000, 300, 256), (65000, 200, 12, 0)):
        eta1 = rng.randint(ETA_MIN, ETA_MAX - a)
        phi1 = phi()
        pairs.append((obj(pt1, eta1, phi1), obj(pt2, eta1 + a, (phi1 + m) % PHI_BINS)))
    for i in (0, 1, 2, 63, 127, 128, 255, 383, 510):
        for a in (4 * i + 3, 4 * i + 4):
            eta1 = rng.randint(ETA_MIN, ETA_MAX - a)
            phi1 = phi()
            phi2 = (phi1 + rng.choice((0, 256, 512, phi()))) % PHI_BINS
            pairs.append((obj(pt(), eta1, phi1), obj(pt(), eta1 + a, phi2)))
    return pairs


def neighbours(obj_j, obj_k):
    """The pair, the pair swapped, and the pair with one field of one object moved by one."""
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
            pair[which] = replace(moved, **{name: value})
            out.append(tuple(pair))
    return out


def one_side(rng, value, top):
    """A window with one edge on or one away from the value and the other at a limit."""
    choices = [(value, top), (0, value)]
    if value < top:
        choices += [(value + 1, top), (0, value + 1)]
    if value > 0:
        choices += [(0, value - 1), (value - 1, top)]
    return rng.choice(choices)


def edge_conds(rng, obj_j, obj_k):
    """Eight conditions with window edges on the values of the pair: an exact window and a
    one-sided one for each quantity, now and then with another window wide open beside it."""
    cuts = [rng.randrange(NUM_CUTS) for _ in range(NUM_PAIR_CONDS)]
    conds = []
    for p in range(NUM_PAIR_CONDS):
        name, enable, low, high, top, value = WINDOWS[p // 2]
        v = value(obj_j, obj_k)
        cond = PairCond(cuts[p], cuts[p] if rng.random() < 0.5 else rng.randrange(NUM_CUTS))
        setattr(cond, enable, True)
        if p % 2 == 0:
            edges = (v, min(v + 1, top)) if name == "dr2" else (v, v)
        else:
            edges = one_side(rng, v, top)
        setattr(cond, low, edges[0])
        setattr(cond, high, edges[1])
        if rng.random() < 0.3:
            _, other, other_low, other_high, other_top, _ = rng.choice(
                [w for w in WINDOWS if w[0] != name])
            setattr(cond, other, True)
            setattr(cond, other_low, 0)
            setattr(cond, other_high, other_top)
        conds.append(cond)
    if rng.random() < 0.3:
        # every window exact on the pair in one condition
        cond = conds[rng.randrange(NUM_PAIR_CONDS)]
        for name, enable, low, high, top, value in WINDOWS:
            v = value(obj_j, obj_k)
            setattr(cond, enable, True)
            setattr(cond, low, v)
            setattr(cond, high, min(v + 1, top) if name == "dr2" else v)
    return conds


async def edge_batch(bench, rng, obj_j, obj_k):
    await bench.set_conds(edge_conds(rng, obj_j, obj_k))
    events = [list(pair) for pair in neighbours(obj_j, obj_k)]
    rng.shuffle(events)
    await bench.run(beats_of(rng, events, merge=0.7, gap=0.05, idle_after=0.2))


def extreme_conds():
    return [
        PairCond(0, 0, deta=True, deta_min=0, deta_max=DETA_TOP),
        PairCond(0, 0, deta=True, deta_min=2047, deta_max=2047),
        PairCond(0, 0, dphi=True, dphi_min=512, dphi_max=512),
        PairCond(0, 0, dphi=True, dphi_min=513, dphi_max=DPHI_TOP),
        PairCond(0, 0, distance=True, dr2_min=65536, dr2_max=DR2_MAX),
        PairCond(0, 0, distance=True, dr2_min=DR2_MAX, dr2_max=0),
        PairCond(0, 0, mass=True, mass_min=MASS_MAX, mass_max=MASS_MAX),
        PairCond(0, 0, mass=True, mass_min=0, mass_max=MASS_MAX - 1),
    ]


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def window_edges(dut):
    bench = await started(dut, 0)
    rng = bench.rng
    for obj_j, obj_k in base_pairs(rng):
        await edge_batch(bench, rng, obj_j, obj_k)

    # Register values at their limits, with the pairs at the limits
    await bench.set_conds(extreme_conds())
    events = [list(pair) for pair in base_pairs(rng)]
    await bench.run(beats_of(rng, events, merge=0.7, gap=0.0))

    # Random pairs
    for _ in range(300):
        await edge_batch(bench, rng, random_object(rng, 1.0), random_object(rng, 1.0))
    await bench.drain()
    bench.finish("window edges")


# QUALIFICATION

def cut_combo(rng, cut_a, cut_b):
    """Cut bits of a pair: one of A only, B only, both, neither, for each object."""
    choices = (0, 1 << cut_a, 1 << cut_b, (1 << cut_a) | (1 << cut_b))
    return rng.choice(choices), rng.choice(choices)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def qualification(dut):
    bench = await started(dut, 1)
    rng = bench.rng
    for round_index in range(12):
        # Distinct cuts per condition, the same cut twice in some
        conds = []
        for p in range(NUM_PAIR_CONDS):
            cut_a = rng.randrange(NUM_CUTS)
            cut_b = cut_a if p % 3 == 0 else rng.randrange(NUM_CUTS)
            conds.append(PairCond(cut_a, cut_b))
        if round_index % 3 == 2:
            for cond in conds[::2]:
                cond.deta, cond.deta_min, cond.deta_max = True, 0, 1024
        await bench.set_conds(conds)

        events = []
        for _ in range(60):
            count = rng.choice((2, 2, 2, 3, 4))
            objects = [random_object(rng, 0.0) for _ in range(count)]
            for cond in conds:
                j, k = rng.sample(range(count), 2)
                bits_j, bits_k = cut_combo(rng, cond.cut_a, cond.cut_b)
                objects[j] = replace(objects[j], cuts=objects[j].cuts | bits_j)
                objects[k] = replace(objects[k], cuts=objects[k].cuts | bits_k)
            events.append(objects)

        # Either order: the same pair with its objects swapped
        events += [list(reversed(objects)) for objects in events if len(objects) == 2]
        rng.shuffle(events)
        await bench.run(beats_of(rng, events))
    await bench.drain()
    bench.finish("qualification")


# FULL EVENTS

@cocotb.test(timeout_time=4000, timeout_unit="us")
async def full_events(dut):
    """Each condition sees one qualifying pair (j, k), and over the events every pair of the
    20 cells is the qualifying one, with windows open, on an edge and just outside."""
    bench = await started(dut, 2)
    rng = bench.rng
    targets = [(j, k) for k in range(MAX_OBJECTS) for j in range(k)]
    for mode in ("open", "edge", "edge"):
        rng.shuffle(targets)
        for start in range(0, len(targets), NUM_PAIR_CONDS):
            chosen = targets[start:start + NUM_PAIR_CONDS]
            objects = [random_object(rng, 0.0) for _ in range(MAX_OBJECTS)]
            conds = []
            for p, (j, k) in enumerate(chosen):
                cut_a, cut_b = 2 * p, 2 * p + (rng.random() < 0.8)
                if rng.random() < 0.5:
                    j, k = k, j
                objects[j] = replace(objects[j], cuts=objects[j].cuts | 1 << cut_a)
                objects[k] = replace(objects[k], cuts=objects[k].cuts | 1 << cut_b)
                conds.append(PairCond(cut_a, cut_b))
            if mode == "edge":
                for p, (j, k) in enumerate(chosen):
                    windowed = edge_conds(rng, objects[j], objects[k])[rng.randrange(8)]
                    windowed.cut_a, windowed.cut_b = conds[p].cut_a, conds[p].cut_b
                    conds[p] = windowed
            while len(conds) < NUM_PAIR_CONDS:
                conds.append(PairCond(15, 15))
            await bench.set_conds(conds)
            await bench.run(beats_of(rng, [objects], merge=0.0, gap=0.0))

    # Dense random events, every cell busy
    for _ in range(10):
        events = [[random_object(rng, 0.6) for _ in range(MAX_OBJECTS)] for _ in range(6)]
        await bench.set_conds([random_cond(rng, pairs_of(events), 0.7)
                               for _ in range(NUM_PAIR_CONDS)])
        await bench.run(beats_of(rng, events, merge=0.8, gap=0.0))
    await bench.drain()
    bench.finish("full events")


# EVENT BOUNDARIES

def chain(rng, sizes):
    """Events whose cut bits make pairs across neighbouring events differ from pairs inside
    one, so that any object or result carried over changes a bit."""
    events = []
    for n, size in enumerate(sizes):
        even = n % 2 == 0
        objects = []
        for i in range(size):
            cuts = 1 << (0 if even else 1) | 1 << 13
            cuts |= (1 << 2) if i == size - 1 else 0
            cuts |= (1 << 3) if i == 0 else 0
            if even and i >= size - 2:
                cuts |= 1 << (4 if i == size - 2 else 5)
            if not even and i < 2:
                cuts |= 1 << (6 if i == 0 else 7)
            if (even and i == size - 1) or (not even and i == 0):
                cuts |= 1 << 8
            cuts |= (1 << 9) | (1 << 10)
            eta = rng.randint(-40, 40) + (0 if even else 600)
            objects.append(Object(rng.choice((JET, TAU)), random_pt(rng), eta,
                                  rng.randrange(PHI_BINS), cuts=cuts))
        events.append(objects)
    return events


def chain_conds():
    return [
        PairCond(0, 1),
        PairCond(2, 3),
        PairCond(4, 5),
        PairCond(6, 7),
        PairCond(8, 8),
        PairCond(9, 10, deta=True, deta_min=520, deta_max=720),
        PairCond(9, 10, mass=True, mass_min=1, mass_max=MASS_MAX - 1),
        PairCond(13, 13),
    ]


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def header_with_close(dut):
    """A header in the same beat as the close and the next event's first object on the very
    next edge. Nothing of one event may reach another."""
    bench = await started(dut, 3)
    rng = bench.rng
    await bench.set_conds(chain_conds())
    patterns = ([1] * 12, [2] * 12, [0, 1, 0, 2, 0, 20, 1, 20, 0, 0, 3],
                [20] * 6, [1, 20] * 4, [19, 1, 19, 2, 18])
    for sizes in patterns:
        await bench.run(beats_of(rng, chain(rng, sizes), merge=1.0, gap=0.0))
        await bench.idle(rng.randint(0, 3))
    for _ in range(40):
        sizes = [rng.choice((0, 1, 1, 2, 2, 3, 5, 19, 20)) for _ in range(rng.randint(2, 8))]
        await bench.run(beats_of(rng, chain(rng, sizes), merge=0.8, gap=0.02, idle_after=0.0))
        await bench.idle(rng.randint(0, 3))

    # The close on the edge after the last object, alone, and the next header on the edge after
    for _ in range(20):
        sizes = [rng.choice((1, 2, 3, 20)) for _ in range(4)]
        await bench.run(beats_of(rng, chain(rng, sizes), merge=0.0, gap=0.0, idle_after=0.0))

    # Random windows on the same chains
    for _ in range(8):
        events = chain(rng, [rng.choice((1, 2, 4, 20)) for _ in range(6)])
        conds = chain_conds()
        for p in range(0, NUM_PAIR_CONDS, 2):
            windowed = random_cond(rng, pairs_of(events), 0.8)
            windowed.cut_a, windowed.cut_b = conds[p].cut_a, conds[p].cut_b
            conds[p] = windowed
        await bench.set_conds(conds)
        await bench.run(beats_of(rng, events, merge=0.9, gap=0.0, idle_after=0.0))
    await bench.drain()
    bench.finish("header with close")


# RANDOM EVENTS

@cocotb.test(timeout_time=6000, timeout_unit="us")
async def random_events(dut):
    bench = await started(dut, 4)
    rng = bench.rng
    for _ in range(100):
        events = []
        for _ in range(rng.randint(5, 25)):
            count = rng.choice((0, 1, 2, 2, 3, 4, 6, 10, 15, 19, 20))
            events.append([random_object(rng, rng.choice((0.1, 0.3, 0.6)))
                           for _ in range(count)])
        await bench.set_conds([random_cond(rng, pairs_of(events), rng.choice((0.2, 0.5, 0.9)))
                               for _ in range(NUM_PAIR_CONDS)])
        await bench.run(beats_of(rng, events, merge=rng.random(), gap=rng.choice((0.0, 0.1, 0.4)),
                                 idle_after=rng.choice((0.0, 0.3))))
    await bench.drain()
    bench.finish("random events")


# RESET AND CLOSE TIMING

@cocotb.test(timeout_time=2000, timeout_unit="us")
async def reset_in_flight(dut):
    """Resets with events open and closes in flight. Nothing from before a reset comes out
    after it, and the next events are exact."""
    bench = await started(dut, 5)
    rng = bench.rng
    for _ in range(12):
        events = [[random_object(rng, 0.5) for _ in range(rng.randint(0, MAX_OBJECTS))]
                  for _ in range(4)]
        await bench.set_conds([random_cond(rng, pairs_of(events), 0.5)
                               for _ in range(NUM_PAIR_CONDS)])
        beats = beats_of(rng, events, merge=0.7, gap=0.0)
        cut = rng.randrange(len(beats))
        await bench.run(beats[:cut])
        await bench.reset(rng.randint(1, 4))
        events = [[random_object(rng, 0.5) for _ in range(rng.randint(0, MAX_OBJECTS))]
                  for _ in range(3)]
        await bench.run(beats_of(rng, events, merge=0.7, gap=0.0))
        await bench.drain()
    bench.finish("reset in flight")


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def close_timing(dut):
    """Closes with every field random: one-edge events back to back, closes alone, and closes
    on the edge after the last object. close_o must carry each exactly 13 edges later."""
    bench = await started(dut, 6)
    rng = bench.rng
    await bench.set_conds([random_cond(rng, [], 0.0) for _ in range(NUM_PAIR_CONDS)])

    # One-edge events: a header and the previous close on every edge
    beats = [{"header": True}] + [{"header": True, "close": random_close(rng)}
                                  for _ in range(100)]
    await bench.run(beats + [{"close": random_close(rng)}])

    # Header and close alone on alternate edges
    for _ in range(50):
        await bench.run([{"header": True}, {"close": random_close(rng)}])

    # Mixed, with objects
    for _ in range(30):
        events = [[random_object(rng, 0.5) for _ in range(rng.choice((0, 1, 2, 20)))]
                  for _ in range(rng.randint(1, 6))]
        await bench.run(beats_of(rng, events, merge=0.5, gap=0.0, idle_after=0.5))
    await bench.drain()
    bench.finish("close timing")
