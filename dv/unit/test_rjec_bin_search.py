import cocotb

from beat_bench import BeatBench, bubble, end_beat
from packing import BEAT, JET_PAYLOAD, TABLE_REQ, TABLE_IDS

LATENCY = 5
NUM_BINS = 64
NUM_EDGES = 65
WEIGHT_ONE = 4096


# REFERENCE MODEL

def bin_search(edges, inv_widths, eta):
    """Bin and eta weight of a clamped eta, as the specification's bin search gives them."""
    bin_ = sum(1 for k in range(1, NUM_BINS) if edges[k] <= eta)
    if bin_ == NUM_BINS - 1:
        return bin_, WEIGHT_ONE
    weight = ((eta - edges[bin_]) * inv_widths[bin_]) >> 4
    return bin_, min(max(weight, 0), WEIGHT_ONE)


def inverse_widths(edges):
    widths = [edges[b + 1] - edges[b] for b in range(NUM_BINS)]
    return [65535 if w <= 0 else min(65535, round(65536 / w)) for w in widths]


def uniform_edges():
    return [-1024 + 32 * k for k in range(NUM_EDGES)]


def random_sorted_edges(rng, low, high, repeats=False):
    if repeats:
        inner = sorted(rng.randint(low + 1, high - 1) for _ in range(NUM_EDGES - 2))
    else:
        inner = sorted(rng.sample(range(low + 1, high), NUM_EDGES - 2))
    return [low, *inner, high]


# BENCH

class Bench(BeatBench):
    latency = LATENCY

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.edges = None
        self.inv_widths = None

    async def load(self, edges, inv_widths):
        for k, value in enumerate(edges):
            await self.request("edge", k, we=1, wdata=value & 0xFFF)
            assert self.rdata() == 0, f"rdata not zero after an edge write at {k}"
        for b, value in enumerate(inv_widths):
            await self.request("invwidth", b, we=1, wdata=value)
            assert self.rdata() == 0, f"rdata not zero after a width write at {b}"
        self.edges = list(edges)
        self.inv_widths = list(inv_widths)
        await self.tick()

    def expect(self, beat):
        """The output that a beat must produce LATENCY cycles later."""
        fields = BEAT.unpack(beat)
        if not fields["valid"] or fields["is_end"]:
            return beat
        eta = JET_PAYLOAD.unpack(fields["payload"], signed=("eta",))["eta"]
        fields["bin"], fields["eta_weight"] = bin_search(self.edges, self.inv_widths, eta)
        return BEAT.pack(**fields)


def jet_beat(rng, eta):
    fields = BEAT.unpack(rng.getrandbits(BEAT.width))
    payload = JET_PAYLOAD.unpack(rng.getrandbits(JET_PAYLOAD.width))
    payload["eta"] = eta
    fields.update(valid=1, is_end=0, payload=JET_PAYLOAD.pack(**payload))
    return BEAT.pack(**fields)


def random_stream(rng, count, etas):
    beats = []
    for _ in range(count):
        roll = rng.random()
        if roll < 0.2:
            beats.append(bubble(rng))
        elif roll < 0.3:
            beats.append(end_beat(rng))
        else:
            beats.append(jet_beat(rng, etas()))
    return beats


# TESTS

@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_table_access(dut):
    """Edges and widths read back as written, other ids are ignored, rdata is zero at rest."""
    bench = Bench(dut, 11)
    await bench.start()
    rng = bench.rng
    edges = [rng.randint(-2048, 2047) for _ in range(NUM_EDGES)]
    edges[0], edges[NUM_EDGES - 1] = -2048, 2047
    widths = [rng.randint(0, 65535) for _ in range(NUM_BINS)]
    await bench.load(edges, widths)

    assert dut.edge_low_o.value.to_signed() == -2048
    assert dut.edge_high_o.value.to_signed() == 2047

    for table in ("factor", "knot", "residual", "coef", "none"):
        await bench.request(table, 0, we=1, wdata=0x5A5A5)
        await bench.request(table, 1, re=1)
        assert bench.rdata() == 0, f"answered a read of table {table}"
        await bench.tick()

    for k in range(NUM_EDGES):
        got = await bench.read("edge", k)
        assert got == edges[k] & 0xFFF, f"edge {k}: read {got:#x}, wrote {edges[k] & 0xFFF:#x}"
    for b in range(NUM_BINS):
        got = await bench.read("invwidth", b)
        assert got == widths[b], f"width {b}: read {got:#x}, wrote {widths[b]:#x}"

    # back-to-back reads answer one per cycle
    dut.table_req_i.value = TABLE_REQ.pack(id=TABLE_IDS["edge"], re=1, addr=3)
    await bench.tick()
    dut.table_req_i.value = TABLE_REQ.pack(id=TABLE_IDS["invwidth"], re=1, addr=5)
    assert bench.rdata() == edges[3] & 0xFFF
    await bench.tick()
    dut.table_req_i.value = 0
    assert bench.rdata() == widths[5]
    await bench.tick()
    assert bench.rdata() == 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_directed_corners(dut):
    """Eta on edges 0, 1, 63 and 64, at the code limits, and in bin 63."""
    bench = Bench(dut, 12)
    await bench.start()
    rng = bench.rng

    edges = uniform_edges()
    await bench.load(edges, inverse_widths(edges))
    assert dut.edge_low_o.value.to_signed() == -1024
    assert dut.edge_high_o.value.to_signed() == 1024
    etas = [-1024, -1023, edges[1] - 1, edges[1], edges[1] + 1, edges[2] - 1, edges[32], -1,
            0, 1, edges[62] + 31, edges[63] - 1, edges[63], edges[63] + 1, 1022, 1023]
    beats = [jet_beat(rng, eta) for eta in etas]
    got = await bench.stream(beats)
    assert (got[0]["bin"], got[0]["eta_weight"]) == (0, 0)
    assert (got[3]["bin"], got[3]["eta_weight"]) == (1, 0)
    assert (got[11]["bin"], got[11]["eta_weight"]) == (62, 31 * 2048 >> 4)
    assert (got[12]["bin"], got[12]["eta_weight"]) == (63, WEIGHT_ONE)
    assert (got[15]["bin"], got[15]["eta_weight"]) == (63, WEIGHT_ONE)

    # non-uniform bins inside the code range; eta exactly on edge 64 lands in bin 63
    edges = random_sorted_edges(rng, -900, 700)
    await bench.load(edges, inverse_widths(edges))
    etas = [edges[0], edges[0] + 1, edges[1] - 1, edges[1], edges[63] - 1, edges[63],
            edges[64] - 1, edges[64]]
    for k in range(NUM_EDGES):
        etas += [edges[k], max(edges[k] - 1, -1024), min(edges[k] + 1, 1023)]
    await bench.stream([jet_beat(rng, eta) for eta in etas])

    # full 12-bit edges with widths that push the weight past 4096 and below zero
    edges = [rng.randint(-2048, 2047) for _ in range(NUM_EDGES)]
    widths = [rng.choice([0, 1, 65535, rng.randint(0, 65535)]) for _ in range(NUM_BINS)]
    await bench.load(edges, widths)
    etas = [-1024, 1023, 0] + [rng.randint(-1024, 1023) for _ in range(200)]
    await bench.stream([jet_beat(rng, eta) for eta in etas])

    # unordered edges put eta one code below edge[bin], so the product is just below zero
    edges = [-2048, 1, -5] + [2000] * (NUM_EDGES - 3)
    for width in (1, 15, 16, 17, 65535):
        await bench.load(edges, [width] * NUM_BINS)
        got = await bench.stream([jet_beat(rng, 0), jet_beat(rng, -6), jet_beat(rng, 1)])
        assert (got[0]["bin"], got[0]["eta_weight"]) == (1, 0)

    # repeated edges give empty bins
    edges = random_sorted_edges(rng, -1024, 1024, repeats=True)
    edges[10:20] = [edges[10]] * 10
    await bench.load(edges, inverse_widths(edges))
    etas = [edges[10] - 1, edges[10], edges[10] + 1]
    etas += [rng.randint(-1024, 1023) for _ in range(200)]
    await bench.stream([jet_beat(rng, eta) for eta in etas])


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_random_stream(dut):
    """Random jets with bubbles and END beats, back to back, on several tables."""
    bench = Bench(dut, 13)
    await bench.start()
    rng = bench.rng
    tables = [uniform_edges(), random_sorted_edges(rng, -1024, 1024),
              random_sorted_edges(rng, -1000, 1000, repeats=True)]
    for edges in tables:
        await bench.load(edges, inverse_widths(edges))

        def etas(edges=edges):
            if rng.random() < 0.3:
                return min(max(rng.choice(edges) + rng.randint(-1, 1), -1024), 1023)
            return rng.randint(max(edges[0], -1024), min(edges[-1] - 1, 1023))

        await bench.stream(random_stream(rng, 1500, etas))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_in_traffic(dut):
    """Beats in flight at a reset are lost, and an END beat right after release goes through."""
    bench = Bench(dut, 14)
    await bench.start()
    rng = bench.rng
    edges = uniform_edges()
    await bench.load(edges, inverse_widths(edges))

    for _ in range(LATENCY - 1):
        dut.beat_i.value = jet_beat(rng, rng.randint(-1024, 1023))
        await bench.tick()
    dut.rst_ni.value = 0
    dut.beat_i.value = end_beat(rng)
    await bench.tick()
    assert BEAT.unpack(bench.beat_out())["valid"] == 0, "valid while in reset"
    await bench.tick()
    dut.rst_ni.value = 1
    got = await bench.stream([end_beat(rng)] + [bubble(rng)] * LATENCY)
    assert got[0]["valid"] == 1 and got[0]["is_end"] == 1
    for i in range(LATENCY - 1):
        assert BEAT.unpack(bench.outputs[i])["valid"] == 0, f"beat from before the reset at {i}"

    # tables are not defined after a reset, so they are loaded again before jets
    await bench.load(edges, inverse_widths(edges))
    await bench.stream(random_stream(rng, 100, lambda: rng.randint(-1024, 1023)))
