import cocotb

from beat_bench import BeatBench, bubble, end_beat
from packing import BEAT, JET_PAYLOAD, TABLE_REQ, TABLE_IDS

LATENCY = 4
NUM_BINS = 64
PT_SATURATED = 0xFFFF


# REFERENCE MODEL

def pileup(pt, rho, area, factor):
    """pt_sub and sub_zero as the specification's pile-up subtraction gives them."""
    if pt == PT_SATURATED:
        return PT_SATURATED, 0
    offset = (rho * area * factor + 2**19) >> 20
    pt_sub = max(pt - offset, 0)
    return pt_sub, int(pt_sub == 0 and pt != 0)


def offset_of(rho, area, factor):
    return (rho * area * factor + 2**19) >> 20


# BENCH

class Bench(BeatBench):
    latency = LATENCY

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.factors = None

    async def load(self, factors):
        for b, value in enumerate(factors):
            await self.request("factor", b, we=1, wdata=value)
            assert self.rdata() == 0, f"rdata not zero after a factor write at {b}"
        self.factors = list(factors)
        await self.tick()

    def expect(self, beat):
        fields = BEAT.unpack(beat)
        if not fields["valid"] or fields["is_end"]:
            return beat
        jet = JET_PAYLOAD.unpack(fields["payload"])
        fields["pt_sub"], fields["sub_zero"] = pileup(jet["pt"], jet["rho"], jet["area"],
                                                      self.factors[fields["bin"]])
        return BEAT.pack(**fields)


def jet_beat(rng, pt, rho, area, bin_):
    fields = BEAT.unpack(rng.getrandbits(BEAT.width))
    payload = JET_PAYLOAD.unpack(rng.getrandbits(JET_PAYLOAD.width))
    payload.update(pt=pt, rho=rho, area=area)
    fields.update(valid=1, is_end=0, bin=bin_, payload=JET_PAYLOAD.pack(**payload))
    return BEAT.pack(**fields)


def random_jet(rng):
    """Mostly offsets of the same order as pt, with full-range and saturated jets mixed in."""
    rho = rng.choice([0, 4095, rng.randint(0, 4095), rng.randint(0, 400)])
    area = rng.choice([0, 255, rng.randint(0, 255), rng.randint(40, 90)])
    roll = rng.random()
    if roll < 0.05:
        pt = PT_SATURATED
    elif roll < 0.5:
        pt = rng.randint(0, 65534)
    else:
        pt = rng.randint(0, 4000)
    return pt, rho, area, rng.randrange(NUM_BINS)


def random_stream(rng, count):
    beats = []
    for _ in range(count):
        roll = rng.random()
        if roll < 0.2:
            beats.append(bubble(rng))
        elif roll < 0.3:
            beats.append(end_beat(rng))
        else:
            beats.append(jet_beat(rng, *random_jet(rng)))
    return beats


def random_factors(rng):
    return [rng.choice([0, 16384, 65535, rng.randint(0, 65535), rng.randint(8000, 24000)])
            for _ in range(NUM_BINS)]


# TESTS

@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_table_access(dut):
    """Factors read back as written, other ids are ignored, rdata is zero at rest."""
    bench = Bench(dut, 21)
    await bench.start()
    factors = [bench.rng.randint(0, 65535) for _ in range(NUM_BINS)]
    await bench.load(factors)

    for table in ("edge", "invwidth", "knot", "residual", "coef", "none"):
        await bench.request(table, 0, we=1, wdata=0xA5A5A)
        await bench.request(table, 1, re=1)
        assert bench.rdata() == 0, f"answered a read of table {table}"
        await bench.tick()

    for b in range(NUM_BINS):
        got = await bench.read("factor", b)
        assert got == factors[b], f"factor {b}: read {got:#x}, wrote {factors[b]:#x}"

    dut.table_req_i.value = TABLE_REQ.pack(id=TABLE_IDS["factor"], re=1, addr=7)
    await bench.tick()
    dut.table_req_i.value = TABLE_REQ.pack(id=TABLE_IDS["factor"], re=1, addr=63)
    assert bench.rdata() == factors[7]
    await bench.tick()
    dut.table_req_i.value = 0
    assert bench.rdata() == factors[63]
    await bench.tick()
    assert bench.rdata() == 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_directed_corners(dut):
    """Subtraction to exactly zero, saturated pt, zero pt, rounding ties and the largest offset."""
    bench = Bench(dut, 22)
    await bench.start()
    rng = bench.rng
    factors = [16384] * NUM_BINS
    factors[1] = 1024
    factors[2] = 65535
    factors[3] = 0
    factors[4] = 3 * 1024
    await bench.load(factors)

    # rho * area * factor = 2^19 rounds up to 1, 2^18 down to 0 and 3 * 2^19 up to 2
    cases = [
        (5, 8, 64, 1),            # offset 1
        (5, 4, 64, 1),            # 2^18, offset 0
        (5, 8, 64, 4),            # 3 * 2^19, offset 2
        (100, 400, 64, 0),        # offset 400 floors pt 100 at zero
        (400, 400, 64, 0),        # exactly zero
        (401, 400, 64, 0),        # one left
        (0, 400, 64, 0),          # zero pt is not subtracted to zero
        (0, 0, 0, 0),
        (PT_SATURATED, 4095, 255, 2),
        (PT_SATURATED, 0, 0, 3),
        (65534, 0, 0, 0),         # largest unsaturated pt, no offset
        (65534, 4095, 255, 2),    # largest offset
        (65535 - 1, 4095, 255, 3),
        (1, 1, 1, 0),
        (1, 1, 64, 0),            # offset exactly 1 leaves zero
    ]
    largest = offset_of(4095, 255, 65535)
    cases += [(largest, 4095, 255, 2), (largest + 1, 4095, 255, 2), (largest - 1, 4095, 255, 2)]
    beats = [jet_beat(rng, *case) for case in cases]
    got = await bench.stream(beats)

    assert (got[0]["pt_sub"], got[1]["pt_sub"], got[2]["pt_sub"]) == (4, 5, 3)
    assert (got[3]["pt_sub"], got[3]["sub_zero"]) == (0, 1)
    assert (got[4]["pt_sub"], got[4]["sub_zero"]) == (0, 1)
    assert (got[5]["pt_sub"], got[5]["sub_zero"]) == (1, 0)
    assert (got[6]["pt_sub"], got[6]["sub_zero"]) == (0, 0)
    assert (got[8]["pt_sub"], got[8]["sub_zero"]) == (PT_SATURATED, 0)
    assert (got[10]["pt_sub"], got[10]["sub_zero"]) == (65534, 0)
    assert (got[14]["pt_sub"], got[14]["sub_zero"]) == (0, 1)
    assert (got[15]["pt_sub"], got[15]["sub_zero"]) == (0, 1)
    assert (got[16]["pt_sub"], got[16]["sub_zero"]) == (1, 0)

    # every bin picks its own factor
    factors = [(b * 1031) & 0xFFFF for b in range(NUM_BINS)]
    await bench.load(factors)
    beats = [jet_beat(rng, 60000, 4095, 255, b) for b in range(NUM_BINS)]
    beats += [jet_beat(rng, 3000, 1024, 64, b) for b in range(NUM_BINS)]
    await bench.stream(beats)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_random_stream(dut):
    """Random jets with bubbles and END beats, back to back, on several factor tables."""
    bench = Bench(dut, 23)
    await bench.start()
    rng = bench.rng
    for _ in range(3):
        await bench.load(random_factors(rng))
        await bench.stream(random_stream(rng, 1500))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_in_traffic(dut):
    """Beats in flight at a reset are lost, and an END beat right after release goes through."""
    bench = Bench(dut, 24)
    await bench.start()
    rng = bench.rng
    factors = random_factors(rng)
    await bench.load(factors)

    for _ in range(LATENCY - 1):
        dut.beat_i.value = jet_beat(rng, *random_jet(rng))
        await bench.tick()
    dut.rst_ni.value = 0
    dut.beat_i.value = end_beat(rng)
    await bench.tick()
    assert BEAT.unpack(bench.beat_out())["valid"] == 0, "valid while in reset"
    await bench.tick()
    dut.rst_ni.value = 1
    expected = [end_beat(rng)] + [bubble(rng)] * LATENCY
    got = await bench.stream(expected)
    assert got[0]["valid"] == 1 and got[0]["is_end"] == 1
    for i in range(LATENCY - 1):
        assert BEAT.unpack(bench.outputs[i])["valid"] == 0, f"beat from before the reset at {i}"

    # tables are not defined after a reset, so they are loaded again before jets
    await bench.load(factors)
    await bench.stream(random_stream(rng, 100))
