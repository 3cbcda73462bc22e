import math

import cocotb

from beat_bench import BeatBench, bubble, end_beat
from packing import BEAT, TABLE_REQ, TABLE_IDS

LATENCY = 6
NUM_BINS = 64
NUM_KNOTS = 5
WEIGHT_ONE = 4096
LOG_PT_MAX = 0xFFFF


# REFERENCE MODEL

MANTISSA = [min(4095, math.floor(4096 * math.log2(1 + (i + 0.5) / 1024) + 0.5))
            for i in range(1024)]


def log_pt_of(pt_sub):
    if pt_sub == 0:
        return 0
    p = pt_sub.bit_length() - 1
    frac = (pt_sub << (15 - p)) & 0x7FFF
    return p * 4096 + MANTISSA[frac >> 5]


def logpt(pt_sub, bin_, knots):
    """Fields written by the log-pt stage, as the specification's pseudocode gives them."""
    log_pt = log_pt_of(pt_sub)
    k = knots
    u1 = k[0] if log_pt < k[0] else (k[4] if log_pt > k[4] else log_pt)
    seg = (k[1] <= u1) + (k[2] <= u1) + (k[3] <= u1)
    x = u1 - k[seg]
    assert -2**16 <= x < 2**16
    u = 2 * log_pt
    if (u >> 12) >= 31:
        u_cell, u_weight = 30, 4096
    else:
        u_cell, u_weight = u >> 12, u & 0xFFF
    return {"log_pt": log_pt, "coef_row": bin_ * 4 + seg, "horner_x": x & 0x1FFFF,
            "u_cell": u_cell, "u_weight": u_weight}


def sorted_knots(rng, low=0, high=LOG_PT_MAX):
    return sorted(rng.randint(low, high) for _ in range(NUM_KNOTS))


# BENCH

class Bench(BeatBench):
    latency = LATENCY

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.knots = None

    async def load(self, knots):
        """Writes the knot table, a list of five knots per bin, at address 8 bin + m."""
        for b in range(NUM_BINS):
            for m in range(NUM_KNOTS):
                await self.request("knot", 8 * b + m, we=1, wdata=knots[b][m])
                assert self.rdata() == 0, f"rdata not zero after a knot write at {b}, {m}"
        self.knots = [list(k) for k in knots]
        await self.tick()

    def expect(self, beat):
        fields = BEAT.unpack(beat)
        if not fields["valid"] or fields["is_end"]:
            return beat
        fields.update(logpt(fields["pt_sub"], fields["bin"], self.knots[fields["bin"]]))
        return BEAT.pack(**fields)


def jet_beat(rng, pt_sub, bin_):
    fields = BEAT.unpack(rng.getrandbits(BEAT.width))
    fields.update(valid=1, is_end=0, pt_sub=pt_sub, bin=bin_)
    return BEAT.pack(**fields)


def random_pt_sub(rng):
    roll = rng.random()
    if roll < 0.1:
        return rng.choice([0, 1, 2, 3, 65535, 65534, 46340, 46341])
    if roll < 0.3:
        return (1 << rng.randint(0, 15)) + rng.randint(-1, 1) & 0xFFFF
    if roll < 0.6:
        return rng.randint(0, 65535)
    return rng.randint(1, 1 << rng.randint(1, 16)) - 1


def random_stream(rng, count):
    beats = []
    for _ in range(count):
        roll = rng.random()
        if roll < 0.2:
            beats.append(bubble(rng))
        elif roll < 0.3:
            beats.append(end_beat(rng))
        else:
            beats.append(jet_beat(rng, random_pt_sub(rng), rng.randrange(NUM_BINS)))
    return beats


def random_knots(rng):
    """Non-decreasing knots in most bins, with equal, full-range and unordered ones mixed in."""
    table = []
    for b in range(NUM_BINS):
        kind = b % 8
        if kind == 0:
            table.append([0, 16384, 32768, 49152, LOG_PT_MAX])
        elif kind == 1:
            table.append([rng.randint(0, LOG_PT_MAX)] * NUM_KNOTS)
        elif kind == 2:
            table.append([rng.randint(0, LOG_PT_MAX) for _ in range(NUM_KNOTS)])
        elif kind == 3:
            table.append(sorted_knots(rng, 20000, 45000))
        else:
            table.append(sorted_knots(rng))
    return table


# TESTS

@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_table_access(dut):
    """Knots read back as written at 8 bin + m, other ids are ignored, rdata is zero at rest."""
    bench = Bench(dut, 31)
    await bench.start()
    rng = bench.rng
    knots = [[rng.randint(0, LOG_PT_MAX) for _ in range(NUM_KNOTS)] for _ in range(NUM_BINS)]
    await bench.load(knots)

    for table in ("edge", "invwidth", "factor", "residual", "coef", "none"):
        await bench.request(table, 8, we=1, wdata=0x5A5A5)
        await bench.request(table, 8, re=1)
        assert bench.rdata() == 0, f"answered a read of table {table}"
        await bench.tick()

    for b in range(NUM_BINS):
        for m in range(NUM_KNOTS):
            got = await bench.read("knot", 8 * b + m)
            assert got == knots[b][m], f"knot {b}, {m}: read {got:#x}, wrote {knots[b][m]:#x}"

    dut.table_req_i.value = TABLE_REQ.pack(id=TABLE_IDS["knot"], re=1, addr=8 * 9 + 4)
    await bench.tick()
    dut.table_req_i.value = TABLE_REQ.pack(id=TABLE_IDS["knot"], re=1, addr=8 * 63 + 0)
    assert bench.rdata() == knots[9][4]
    await bench.tick()
    dut.table_req_i.value = 0
    assert bench.rdata() == knots[63][0]
    await bench.tick()
    assert bench.rdata() == 0


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_directed_corners(dut):
    """pt_sub limits, log_pt below k0, above k4 and on every knot, and u at and above 31."""
    bench = Bench(dut, 32)
    await bench.start()
    rng = bench.rng

    anchors = [10, 100, 1000, 10000, 40000]
    knots = random_knots(rng)
    knots[5] = [log_pt_of(p) for p in anchors]
    knots[6] = [0, 0, 0, 0, 0]
    knots[7] = [LOG_PT_MAX] * NUM_KNOTS
    knots[8] = [40000, 30000, 50000, 20000, 60000]
    await bench.load(knots)

    # No mantissa entry is 2048, so u never equals 31.0 exactly. u31 is the
    # first pt_sub at or above it.
    u31 = next(p for p in range(1, 65536) if log_pt_of(p) >= 31 * 2048)
    pts = [0, 1, 2, 3, 4, 5, 65535, 65534, 32767, 32768, u31 - 1, u31, u31 + 1]
    beats = []
    for bin_ in (0, 5, 6, 7, 8, 63):
        beats += [jet_beat(rng, p, bin_) for p in pts]
    for p in anchors:
        beats += [jet_beat(rng, q, 5) for q in (p - 1, p, p + 1)]
    beats += [jet_beat(rng, 9, 5), jet_beat(rng, 40001, 5), jet_beat(rng, 65535, 5)]
    got = await bench.stream(beats)

    got_by_pt = {(BEAT.unpack(b)["bin"], BEAT.unpack(b)["pt_sub"]): g for b, g in zip(beats, got)}
    assert got_by_pt[(0, 0)]["log_pt"] == 0
    assert got_by_pt[(0, 65535)]["log_pt"] == LOG_PT_MAX
    assert (got_by_pt[(0, u31)]["u_cell"], got_by_pt[(0, u31)]["u_weight"]) == (30, WEIGHT_ONE)
    assert got_by_pt[(0, u31 - 1)]["u_cell"] == 30
    for seg, p in enumerate(anchors[:4]):
        row = got_by_pt[(5, p)]
        assert (row["coef_row"], row["horner_x"]) == (5 * 4 + seg, 0), f"on knot {seg}"
    assert got_by_pt[(5, 9)]["horner_x"] == 0
    assert got_by_pt[(5, 9)]["coef_row"] == 5 * 4
    assert got_by_pt[(5, 40001)]["coef_row"] == 5 * 4 + 3


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_every_pt_sub(dut):
    """All 65,536 pt_sub values through one bin, back to back."""
    bench = Bench(dut, 33)
    await bench.start()
    rng = bench.rng
    knots = random_knots(rng)
    knots[17] = [5000, 20000, 35000, 50000, 62000]
    await bench.load(knots)
    await bench.stream([jet_beat(rng, p, 17) for p in range(65536)])


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_random_stream(dut):
    """Random jets with bubbles and END beats, back to back, on several knot tables."""
    bench = Bench(dut, 34)
    await bench.start()
    rng = bench.rng
    for _ in range(2):
        await bench.load(random_knots(rng))
        await bench.stream(random_stream(rng, 2000))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_reset_in_traffic(dut):
    """Beats in flight at a reset are lost, and an END beat right after release goes through."""
    bench = Bench(dut, 35)
    await bench.start()
    rng = bench.rng
    knots = random_knots(rng)
    await bench.load(knots)

    for _ in range(LATENCY - 2):
        dut.beat_i.value = jet_beat(rng, random_pt_sub(rng), rng.randrange(NUM_BINS))
        await bench.tick()
    # bin 3 has knots well above zero, so the knot RAMs hold non-zero data in reset
    dut.beat_i.value = jet_beat(rng, random_pt_sub(rng), 3)
    await bench.tick()
    dut.rst_ni.value = 0
    dut.beat_i.value = end_beat(rng)
    await bench.tick()
    assert BEAT.unpack(bench.beat_out())["valid"] == 0, "valid while in reset"
    assert bench.rdata() == 0, "rdata not zero in reset"
    await bench.tick()
    assert bench.rdata() == 0, "rdata not zero in reset"
    dut.rst_ni.value = 1
    got = await bench.stream([end_beat(rng)] + [bubble(rng)] * LATENCY)
    assert got[0]["valid"] == 1 and got[0]["is_end"] == 1
    for i in range(LATENCY - 1):
        assert BEAT.unpack(bench.outputs[i])["valid"] == 0, f"beat from before the reset at {i}"

    # tables are not defined after a reset, so they are loaded again before jets
    await bench.load(knots)
    await bench.stream(random_stream(rng, 100))
