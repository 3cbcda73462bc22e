import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

from packing import Layout
from puw.model import arithmetic as model

PASS_LATENCY = 24
NUM_LANES = 71
MAX_USED = 64
PT_FULL = 0xFFFF
WEIGHT_ONE = 128
TIMEOUT_US = 4000

BEAT_NONE, BEAT_HEADER, BEAT_CAND, BEAT_TRAILER = range(4)
CHARGED = (0, 1, 2)
NEUTRAL = (3, 4)

CAND_WORD = Layout(("kind", 2), ("reserved", 4), ("weight", 8), ("z0", 10), ("pid", 3),
                   ("phi", 10), ("eta", 11), ("pt", 16))
LANE = Layout(("used", 1), ("associated", 1), ("eta", 11), ("phi", 10), ("pt", 16))
FATE_WIDTH = 36
PASS_BEAT = Layout(("kind", 2), ("position", 7), ("associated", 1), ("fate", FATE_WIDTH),
                   ("word", 64))
OUT_BEAT = Layout(("kind", 2), ("keep", 1), ("charged", 1), ("fate", FATE_WIDTH), ("word", 64))
REGION = Layout(("a0", 11), ("a", 16), ("p0", 16), ("b", 16), ("cut", 16))
CONFIG = Layout(("vertex_window", 10), ("rmin2", 16), ("r02", 16), ("region_edge", 11),
                ("central", REGION.width), ("forward", REGION.width))

RESET_CONFIG = {
    "vertex_window": 20, "rmin2": 7, "r02": 5898, "region_edge": 614,
    "central": {"a0": 640, "a": 512, "p0": 8, "b": 256, "cut": 4},
    "forward": {"a0": 768, "a": 384, "p0": 8, "b": 256, "cut": 8},
}


# REFERENCE
def registers(config):
    """The model's register copy of a configuration."""
    fields = {name: config[name] for name in ("vertex_window", "rmin2", "r02", "region_edge")}
    for region in ("central", "forward"):
        for part, value in config[region].items():
            fields[f"{region}_{part}"] = value & 0xFFFF
    return model.Registers(**fields)


def weigh(cands, index, config):
    """The model's weighting of the neutral cands[index] among the event's used candidates."""
    lanes = [model.Lane(c["eta"], c["phi"], c["pt"], c["pid"] in CHARGED, c["associated"])
             for c in cands]
    return model.weigh_neutral(lanes, index, registers(config))


# PACKING
def pack_config(config):
    fields = dict(config)
    fields["central"] = REGION.pack(**config["central"])
    fields["forward"] = REGION.pack(**config["forward"])
    return CONFIG.pack(**fields)


def pack_lanes(lanes):
    bits = 0
    for k, lane in enumerate(lanes):
        bits |= LANE.pack(**lane) << (LANE.width * k)
    return bits


def cand_word(cand, rng):
    return CAND_WORD.pack(kind=1, reserved=0, weight=rng.randrange(256), z0=cand["z0"],
                          pid=cand["pid"], phi=cand["phi"], eta=cand["eta"], pt=cand["pt"])


def with_config(**fields):
    config = {name: (dict(value) if isinstance(value, dict) else value)
              for name, value in RESET_CONFIG.items()}
    for name, value in fields.items():
        if name in ("central", "forward"):
            config[name].update(value)
        else:
            config[name] = value
    return config


def cand(pt, eta=0, phi=0, pid=3, z0=0, associated=False):
    return {"pt": pt, "eta": eta, "phi": phi % 1024, "pid": pid, "z0": z0,
            "associated": bool(associated and pid in CHARGED)}


# STREAM
class Stream:
    """Inputs of every cycle and the output expected PASS_LATENCY cycles later."""

    def __init__(self, rng):
        self.rng = rng
        self.cycles = []
        self.loads_from = 0
        self.neutrals = 0
        self.annulus = 0
        self.weights = [0, 0, 0]
        self.kept = {"neutral": 0, "charged": 0}
        self.dropped = {"neutral": 0, "charged": 0}

    def junk_beat(self, kind=BEAT_NONE):
        rng = self.rng
        return {"kind": kind, "position": rng.randrange(128), "associated": rng.randrange(2),
                "fate": rng.getrandbits(FATE_WIDTH), "word": rng.getrandbits(64)}

    def junk_lanes(self):
        rng = self.rng
        lanes = []
        for _ in range(NUM_LANES):
            used = rng.randrange(2)
            lanes.append({"used": used, "associated": used & rng.randrange(2),
                          "eta": rng.randrange(2048), "phi": rng.randrange(1024),
                          "pt": rng.randrange(1 << 16)})
        return lanes

    def idle(self, count, junk_loads=0.2):
        """Cycles without a beat. Lanes and registers may be reloaded from two
        edges after the last candidate, as the decision edge of an event that
        makes no output does."""
        for _ in range(count):
            load = None
            if len(self.cycles) >= self.loads_from and self.rng.random() < junk_loads:
                load = (pack_lanes(self.junk_lanes()), pack_config(random_config(self.rng)))
            self.cycles.append((self.junk_beat(), load, None))

    def event(self, cands, config, gaps=0.0, trailer_gap=0, positions=None):
        """One complete event: header, candidates at their positions, trailer."""
        rng = self.rng
        if positions is None:
            positions = []
            position = 0
            for _ in cands:
                position += 1
                last_free = NUM_LANES - (len(cands) - len(positions)) + 1
                while rng.random() < gaps and position < last_free:
                    position += 1
                positions.append(position)
        assert len(positions) == len(cands) and len(cands) <= MAX_USED
        assert all(1 <= p <= NUM_LANES for p in positions) and positions == sorted(set(positions))
        lanes = self.junk_lanes()
        for lane in lanes:
            lane["used"] = 0
            lane["associated"] = 0
        for position, c in zip(positions, cands):
            lanes[position - 1] = {"used": 1, "associated": int(c["associated"]), "eta": c["eta"],
                                   "phi": c["phi"], "pt": c["pt"]}
        last = positions[-1] if positions else 0
        trailer = min(last + 1 + trailer_gap, NUM_LANES + 1)

        header = self.junk_beat(BEAT_HEADER)
        header["word"] = (2 << 62) | rng.getrandbits(56)
        start = len(self.cycles)
        self.cycles.append((header, (pack_lanes(lanes), pack_config(config)),
                            expect_frame(header)))
        by_position = {position: (index, c) for index, (position, c)
                       in enumerate(zip(positions, cands))}
        for position in range(1, trailer):
            if position not in by_position:
                self.cycles.append((self.junk_beat(), None, None))
                continue
            index, c = by_position[position]
            beat = self.junk_beat(BEAT_CAND)
            beat["position"] = position
            beat["associated"] = int(c["associated"])
            beat["word"] = cand_word(c, rng)
            self.cycles.append((beat, None, self.expect_cand(beat, cands, index, config)))
        trailer_beat = self.junk_beat(BEAT_TRAILER)
        trailer_beat["word"] = (3 << 62) | rng.getrandbits(39)
        self.cycles.append((trailer_beat, None, expect_frame(trailer_beat)))
        assert len(self.cycles) - start == trailer + 1
        self.loads_from = start + last + 2

    def event_twice(self, cands, config, index=0):
        """The event with config, and again with the weight of cands[index] centred."""
        self.event(cands, config)
        self.event(cands, centred(cands, config, index))

    def expect_cand(self, beat, cands, index, config):
        c = cands[index]
        fields = CAND_WORD.unpack(beat["word"])
        if c["pid"] in CHARGED:
            keep = c["associated"]
            self.count("charged", keep)
            fields["weight"] = WEIGHT_ONE
            return {"kind": BEAT_CAND, "keep": int(keep), "charged": 1,
                    "word": CAND_WORD.pack(**fields) if keep else None}
        result = weigh(cands, index, config)
        self.neutrals += 1
        self.count("neutral", result.kept)
        self.weights[min(result.w, 1) + (result.w == WEIGHT_ONE)] += 1
        self.annulus += len(result.annulus) > 0
        fields["weight"] = result.w
        fields["pt"] = result.out_pt
        return {"kind": BEAT_CAND, "keep": int(result.kept), "charged": 0,
                "word": CAND_WORD.pack(**fields) if result.kept else None}

    def count(self, kind, keep):
        (self.kept if keep else self.dropped)[kind] += 1


def expect_frame(beat):
    expected = {"kind": beat["kind"], "word": beat["word"]}
    if beat["kind"] == BEAT_TRAILER:
        expected["fate"] = beat["fate"]
    return expected


# BENCH
async def start(dut, rng):
    dut.rst_ni.value = Immediate(0)
    dut.clk_i.value = Immediate(0)
    dut.pass_i.value = Immediate(0)
    dut.lanes_i.value = Immediate(pack_lanes(Stream(rng).junk_lanes()))
    dut.config_i.value = Immediate(pack_config(RESET_CONFIG))
    await Timer(1, unit="ns")
    Clock(dut.clk_i, 2, unit="ns").start()
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        assert OUT_BEAT.unpack(int(dut.out_o.value))["kind"] == BEAT_NONE, "beat out in reset"
    dut.rst_ni.value = 1


def check(dut, cycle, expected):
    got = OUT_BEAT.unpack(int(dut.out_o.value))
    if expected is None:
        if got["kind"] != BEAT_NONE:
            return [f"cycle {cycle}: beat of kind {got['kind']} out of nothing"]
        return []
    errors = []
    if got["kind"] != expected["kind"]:
        return [f"cycle {cycle}: kind {got['kind']}, want {expected['kind']}"]
    for name in ("keep", "charged", "fate"):
        if name in expected and got[name] != expected[name]:
            errors.append(f"cycle {cycle}: {name} {got[name]:#x}, want {expected[name]:#x}")
    if expected.get("word") is not None and got["word"] != expected["word"]:
        errors.append(f"cycle {cycle}: word {CAND_WORD.unpack(got['word'], signed=('eta',))}")
        errors.append(f"cycle {cycle}: want {CAND_WORD.unpack(expected['word'], signed=('eta',))}")
    return errors


async def run(dut, stream, max_errors=20):
    stream.idle(PASS_LATENCY + 2, junk_loads=0)
    errors = []
    for cycle, (beat, load, _) in enumerate(stream.cycles):
        await FallingEdge(dut.clk_i)
        if cycle >= PASS_LATENCY:
            errors += check(dut, cycle - PASS_LATENCY, stream.cycles[cycle - PASS_LATENCY][2])
        elif OUT_BEAT.unpack(int(dut.out_o.value))["kind"] != BEAT_NONE:
            errors.append(f"cycle {cycle}: beat out before any came in")
        if len(errors) > max_errors:
            break
        dut.pass_i.value = PASS_BEAT.pack(**beat)
        if load is not None:
            dut.lanes_i.value = load[0]
            dut.config_i.value = load[1]
    for line in errors:
        dut._log.error(line)
    dut._log.info(f"{stream.neutrals} neutrals ({stream.annulus} with a neighbour in the annulus, "
                  f"weights 0 / between / 128: {stream.weights}), kept {stream.kept}, "
                  f"dropped {stream.dropped}")
    assert not errors, f"{len(errors)} mismatches"


# STIMULUS
def random_region(rng):
    """Limits and random values, and gentle slopes that keep many weights off 0 and 128."""
    return {"a0": rng.choice([0, 640, 768, rng.randrange(900, 1800), rng.randrange(2048)]),
            "a": rng.choice([512, 384, -512, 0, 0x7FFF, -0x8000, rng.randrange(-300, 300),
                             rng.randrange(-0x8000, 0x8000)]),
            "p0": rng.choice([0, 8, rng.randrange(400), rng.randrange(1 << 16)]),
            "b": rng.choice([256, 0, -256, 0x7FFF, -0x8000, rng.randrange(-40, 40),
                             rng.randrange(-0x8000, 0x8000)]),
            "cut": rng.choice([0, 4, 8, rng.randrange(64), rng.randrange(1 << 16)])}


def random_config(rng):
    r02 = rng.choice([5898, 0, 1, 2000, 65535, rng.randrange(1 << 16)])
    return {"vertex_window": rng.randrange(1024),
            "rmin2": rng.choice([7, 0, 1, 64, r02, rng.randrange(max(1, r02))]),
            "r02": r02,
            "region_edge": rng.choice([614, 0, 1024, 1025, 2047, rng.randrange(2048)]),
            "central": random_region(rng), "forward": random_region(rng)}


def random_cands(rng, count=None):
    count = rng.choice([0, 1, 5, 20, 40, 64]) if count is None else count
    centres = [(rng.randrange(-1024, 1024), rng.randrange(1024))
               for _ in range(rng.randrange(1, 6))]
    spread = rng.choice([2, 10, 40, 120])
    cands = []
    for _ in range(count):
        eta, phi = rng.choice(centres)
        pid = rng.choice([0, 0, 1, 2, 3, 3, 4, 4])
        pt = rng.choice([0, rng.randrange(16), rng.randrange(400), rng.randrange(1 << 16), PT_FULL])
        cands.append(cand(pt, max(-1024, min(1023, eta + rng.randrange(-spread, spread + 1))),
                          phi + rng.randrange(-spread, spread + 1), pid,
                          z0=rng.randrange(1024), associated=rng.random() < 0.6))
    return cands


def exact_region(**fields):
    return {"a0": 0, "a": 0, "p0": 0, "b": 0, "cut": 0, **fields}


def centred(cands, config, index=0):
    """config with both regions set so that the neutral cands[index] weighs 64 and every
    change of its activity moves the weight: A0 at its alpha, A = 1.0, B = 0, no cut."""
    region = exact_region(a0=weigh(cands, index, config).alpha, a=256)
    return {**config, "central": region, "forward": dict(region)}


# TESTS
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def directed_cases(dut):
    """Neighbour rules, radii, region edge, phi wrap, saturation, weight and cut limits."""
    rng = random.Random(11)
    stream = Stream(rng)
    stream.idle(3)
    close = [cand(100, eta=10, pid=0, associated=True),
             cand(80, eta=-20, phi=15, pid=1, associated=True),
             cand(60, eta=30, phi=-30, pid=2, associated=False)]

    # neighbours of pt 0 only, central and forward
    stream.event_twice([cand(40), cand(0, eta=10, pid=0, associated=True),
                        cand(0, eta=-5, phi=5, pid=1, associated=True)], with_config())
    stream.event_twice([cand(40, eta=700), cand(0, eta=710, pid=3), cand(0, eta=690, pid=0)],
                       with_config())

    # RMIN2 = 0 with a neighbour on the same spot, and the default inner radius excluding it
    on_spot = [cand(50, eta=100, phi=200), cand(300, eta=100, phi=200, pid=0, associated=True)]
    stream.event_twice(on_spot, with_config(rmin2=0))
    stream.event_twice(on_spot, with_config())

    # a forward neutral on top of others, its own lane left out even at dR2 = 0
    stack = [cand(90, eta=-800, phi=500, pid=0), cand(70, eta=-800, phi=500, pid=4),
             cand(20, eta=-800, phi=500, pid=3), cand(10, eta=-801, phi=500, pid=2)]
    stream.event_twice(stack, with_config(rmin2=0), index=1)
    stream.event_twice(stack, with_config(), index=1)

    # neighbours exactly on the radii, by eta and by phi (m = 7 gives b = 11)
    radii = [cand(30, eta=0, phi=0)] + [
        cand(10 + k, eta=d, pid=0, associated=True) for k, d in enumerate([10, -9, 60, -59, 61])]
    stream.event_twice(radii, with_config(rmin2=100, r02=3600))
    stream.event_twice(radii, with_config(rmin2=101, r02=3601))
    by_phi = [cand(30, phi=5)] + [cand(40, phi=5 + d, pid=1, associated=True)
                                  for d in (7, -7, 6, 8)]
    stream.event_twice(by_phi, with_config(rmin2=121, r02=122))
    stream.event_twice(by_phi, with_config(rmin2=0, r02=121))

    # sums below 64, whose mantissa is zero-filled
    stream.event_twice([cand(25), cand(1, eta=200, pid=0, associated=True),
                        cand(2, eta=-150, phi=40, pid=2, associated=True)],
                       with_config(r02=65535))
    stream.event_twice([cand(25), cand(1, eta=255, phi=110, pid=0, associated=True)],
                       with_config(r02=65535))

    # region edge: both signs, one count inside, and eta = -1024
    sides = with_config(central={"a0": 0, "a": 0, "p0": 0, "b": 0, "cut": 0},
                        forward={"a0": 0, "a": 0, "p0": 0, "b": -0x8000, "cut": 0})
    edge = [cand(40, eta=e) for e in (614, -614, 613, -613, -1024, 1023)]
    stream.event(edge + [cand(10, eta=600, pid=0, associated=True), cand(10, eta=620, pid=1)],
                 sides)
    stream.event(edge, with_config(region_edge=1024))
    stream.event(edge, with_config(region_edge=1025))
    stream.event(edge, with_config(region_edge=0))
    stream.event(edge, with_config(region_edge=2047))

    # phi wrap-around and the half-turn
    wrap = [cand(60, phi=1020), cand(50, phi=3, pid=0, associated=True),
            cand(45, phi=1010, pid=0, associated=True), cand(33, phi=2),
            cand(44, phi=1023, pid=1, associated=True), cand(20, phi=514, pid=2, associated=True)]
    stream.event_twice(wrap, with_config())
    stream.event_twice([cand(70, eta=900, phi=1), cand(70, eta=900, phi=513, pid=3)],
                       with_config(r02=65535, rmin2=0))

    # saturated pt, kept and dropped on q, and as a neighbour
    saturated = [cand(PT_FULL, eta=5, phi=5), cand(PT_FULL, eta=20, pid=0, associated=True),
                 cand(PT_FULL, eta=900, phi=400), cand(PT_FULL, eta=905, phi=404, pid=4)]
    stream.event(saturated, with_config())
    stream.event(saturated, with_config(central=exact_region(a=0x7FFF, cut=PT_FULL),
                                        forward=exact_region(a=-0x8000, cut=1)))
    stream.event(saturated, with_config(central=exact_region(a=-0x8000),
                                        forward=exact_region(b=0x7FFF, cut=PT_FULL)))
    # T beyond 2^33 either way, which needs all 35 bits
    steep = with_config(central=exact_region(a=-0x8000, b=-0x8000),
                        forward=exact_region(a=0x7FFF, b=0x7FFF, cut=PT_FULL))
    assert abs(weigh(saturated, 0, steep).t) > 1 << 33 and weigh(saturated, 2, steep).t > 1 << 33
    stream.event(saturated, steep)

    # weights of 0 and 128 from either slope, and the sigmoid's middle
    first = stream.weights[:]
    for region in (exact_region(a=0x7FFF), exact_region(a=-0x8000), exact_region(),
                   exact_region(b=0x7FFF), exact_region(b=-0x8000),
                   exact_region(b=-0x8000, p0=PT_FULL), exact_region(b=0x7FFF, p0=PT_FULL)):
        stream.event([cand(1000, phi=5)] + close + [cand(999, eta=-700), cand(7, eta=-710)],
                     with_config(central=region, forward=region))
    seen = [now - before for now, before in zip(stream.weights, first)]
    assert seen == [9, 3, 9], seen

    # cuts at the boundary: kept at q, dropped at q + 1, for both regions
    base = with_config()
    probe = [cand(500, eta=3, phi=9)] + close + [cand(400, eta=800), cand(90, eta=805, pid=0)]
    q_central = weigh(probe, 0, base).q
    q_forward = weigh(probe, 4, base).q
    for shift in (0, 1):
        stream.event(probe, with_config(central={"cut": q_central + shift},
                                        forward={"cut": q_forward + shift}))

    # charged candidates kept and dropped, every particle id
    stream.event([cand(100 + k, eta=k, phi=3 * k, pid=k % 3, associated=k % 2) for k in range(12)],
                 with_config())

    # a neutral on every edge: 64 of them, then 64 spread over all 71 positions
    many = [cand(50 + k, eta=-400 + 13 * k, phi=7 * k, pid=3 + k % 2) for k in range(MAX_USED)]
    stream.event(many, with_config(region_edge=100), trailer_gap=0)
    stream.event(many, with_config(rmin2=0, r02=65535), positions=sorted(
        rng.sample(range(1, NUM_LANES + 1), MAX_USED)))
    stream.event(random_cands(rng, MAX_USED), random_config(rng),
                 positions=list(range(NUM_LANES - MAX_USED + 1, NUM_LANES + 1)))

    # an empty event
    stream.event([], with_config())
    stream.idle(5)
    await start(dut, rng)
    await run(dut, stream)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_events(dut):
    """Random events, registers and spacing, with reloads between events."""
    rng = random.Random(12)
    stream = Stream(rng)
    stream.idle(2)
    for _ in range(200):
        stream.event(random_cands(rng), random_config(rng) if rng.random() < 0.7 else with_config(),
                     gaps=rng.choice([0.0, 0.05, 0.3]), trailer_gap=rng.choice([0, 0, 1, 5]))
        stream.idle(rng.choice([0, 0, 1, 2, 10]))
    await start(dut, rng)
    await run(dut, stream)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def dense_neighbours(dut):
    """Full events in tight clusters, so that most lanes are in the annulus."""
    rng = random.Random(13)
    stream = Stream(rng)
    stream.idle(1)
    for _ in range(40):
        cands = random_cands(rng, MAX_USED)
        for c in cands:
            c["eta"] = max(-1024, min(1023, rng.randrange(-30, 30) + (c["eta"] // 512) * 512))
            c["phi"] = rng.randrange(-30, 30) % 1024
        config = with_config(rmin2=rng.choice([0, 7]), r02=rng.choice([5898, 65535]),
                             region_edge=rng.choice([614, 2047]),
                             central=random_region(rng), forward=random_region(rng))
        stream.event(cands, config, trailer_gap=0)
    await start(dut, rng)
    await run(dut, stream)
