import collections
import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from beat_bench import foreign_request, power_on
from packing import BEAT, TABLE_IDS, TABLE_REQ

LATENCY = 14
PERIOD_NS = 2
ROWS = 64
COLUMNS = 32
GRID_MAX = 0xFFFF
ONE = 4096
BEAT_FIELD_WIDTHS = {name: width for name, width, _ in BEAT.fields}


def lerp(a, b, w):
    return a + ((w * (b - a)) >> 12)


def residual(grid, bin_, eta_weight, u_cell, u_weight):
    i = 62 if bin_ == 63 else bin_
    j = u_cell
    r0 = lerp(grid[i][j], grid[i + 1][j], eta_weight)
    r1 = lerp(grid[i][j + 1], grid[i + 1][j + 1], eta_weight)
    return lerp(r0, r1, u_weight)


def random_beat(rng, kind):
    fields = {name: rng.getrandbits(width) for name, width in BEAT_FIELD_WIDTHS.items()}
    fields["valid"] = int(kind != "bubble")
    fields["is_end"] = int(kind == "end") if kind != "bubble" else rng.getrandbits(1)
    if kind == "jet":
        fields["bin"] = rng.randrange(ROWS)
        fields["u_cell"] = rng.randrange(COLUMNS - 1)
        fields["eta_weight"] = random_weight(rng)
        fields["u_weight"] = random_weight(rng)
    return fields


def random_weight(rng):
    return rng.choice([0, 1, ONE - 1, ONE, rng.randint(0, ONE), rng.randint(0, ONE)])


def jet_beat(rng, bin_, eta_weight, u_cell, u_weight):
    fields = random_beat(rng, "jet")
    fields.update(bin=bin_, eta_weight=eta_weight, u_cell=u_cell, u_weight=u_weight)
    return fields


class Bench:
    """Drives one beat and one table request per cycle and checks every output cycle by cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.grid = [[None] * COLUMNS for _ in range(ROWS)]
        self.in_flight = collections.deque([None] * LATENCY)
        self.expected_rdata = 0
        self.jets_checked = 0
        self.rng = random.Random(20)

    def expected_residual(self, fields):
        if not fields["valid"] or fields["is_end"]:
            return None
        i = 62 if fields["bin"] == 63 else fields["bin"]
        j = fields["u_cell"]
        corners = [self.grid[i + di][j + dj] for di in (0, 1) for dj in (0, 1)]
        assert None not in corners, f"cell ({i}, {j}) used before it was loaded"
        value = residual(self.grid, fields["bin"], fields["eta_weight"], fields["u_cell"],
                         fields["u_weight"])
        assert min(corners) <= value <= max(corners), "model result outside its corners"
        return value

    def check_residual(self, expected, value):
        assert value.is_resolvable, f"residual_o not known: {value}"
        if expected is None:
            return
        got = value.to_unsigned()
        assert got == expected, f"residual_o {got}, expected {expected}"
        self.jets_checked += 1

    def request_effect(self, request):
        """Updates the grid model and returns the read data due in the next cycle."""
        if request is None:
            return 0
        fields = TABLE_REQ.unpack(request)
        if fields["id"] != TABLE_IDS["residual"] or not (fields["we"] or fields["re"]):
            return 0
        i, j = fields["addr"] >> 5, fields["addr"] & 31
        if fields["we"]:
            self.grid[i][j] = fields["wdata"] & GRID_MAX
            return 0
        assert self.grid[i][j] is not None, "read of an entry never written"
        return self.grid[i][j]

    async def cycle(self, beat=None, request=None):
        await FallingEdge(self.dut.clk_i)
        self.check_residual(self.in_flight.popleft(), self.dut.residual_o.value)
        rdata = self.dut.table_rdata_o.value
        assert rdata.is_resolvable, f"table_rdata_o not known: {rdata}"
        assert rdata.to_unsigned() == self.expected_rdata, (
            f"table_rdata_o {rdata.to_unsigned():#x}, expected {self.expected_rdata:#x}")
        self.dut.beat_i.value = BEAT.pack(**beat) if beat else 0
        self.dut.table_req_i.value = request or 0
        self.expected_rdata = self.request_effect(request)
        self.in_flight.append(self.expected_residual(beat) if beat else None)

    async def flush(self):
        for _ in range(LATENCY + 1):
            await self.cycle()

    async def write_node(self, i, j, value, beat=None):
        # The upper wdata bits are outside the value field and must be ignored.
        wdata = value | (self.rng.getrandbits(4) << 16)
        await self.cycle(beat, TABLE_REQ.pack(id=TABLE_IDS["residual"], we=1, addr=32 * i + j,
                                              wdata=wdata))

    async def read_node(self, i, j, beat=None):
        await self.cycle(beat, TABLE_REQ.pack(id=TABLE_IDS["residual"], re=1, addr=32 * i + j))

    async def load_grid(self, rng, value=None):
        for i in range(ROWS):
            for j in range(COLUMNS):
                node = value(i, j) if value else rng.randrange(GRID_MAX + 1)
                await self.write_node(i, j, node, config_beat(rng) if rng.random() < 0.5 else None)


def config_beat(rng):
    """END beats and bubbles, the only beats that can pass while tables are loaded."""
    return random_beat(rng, rng.choice(["end", "bubble"]))


async def start(dut, cycles):
    await power_on(dut, PERIOD_NS, cycles)
    return Bench(dut)


@cocotb.test()
async def table_access(dut):
    """Every node is written and read back, with END beats and foreign requests mixed in."""
    rng = random.Random(21)
    bench = await start(dut, 20000)
    await bench.load_grid(rng)
    for _ in range(200):
        await bench.cycle(config_beat(rng), foreign_request(rng, "residual"))
    nodes = [(i, j) for i in range(ROWS) for j in range(COLUMNS)]
    rng.shuffle(nodes)
    for i, j in nodes:
        await bench.read_node(i, j, config_beat(rng))
        if rng.random() < 0.3:
            await bench.cycle(None, foreign_request(rng, "residual"))
    await bench.flush()


@cocotb.test()
async def directed_corners(dut):
    """Nodes at 0 and 65535, weights 0 and 4096, the last bin and the last log-pt cell."""
    rng = random.Random(22)
    bench = await start(dut, 40000)

    # Nodes alternate between 0 and 65535 in a pattern that differs from cell to cell
    def extreme(i, j):
        return GRID_MAX if ((i * 7 + j * 3) >> (i & 1)) & 1 else 0

    await bench.load_grid(rng, extreme)
    weights = [0, 1, 2048, ONE - 1, ONE]
    for eta_weight in weights:
        for u_weight in weights:
            for bin_, u_cell in [(0, 0), (1, 1), (62, 30), (63, 30), (63, 0), (31, 17), (2, 29)]:
                await bench.cycle(jet_beat(rng, bin_, eta_weight, u_cell, u_weight))
    await bench.cycle(jet_beat(rng, 63, ONE, 30, ONE))
    await bench.flush()

    # Every cell, back to back, on a random grid
    await bench.load_grid(rng)
    for bin_ in range(ROWS):
        for u_cell in range(COLUMNS - 1):
            await bench.cycle(jet_beat(rng, bin_, random_weight(rng), u_cell, random_weight(rng)))
    await bench.cycle(jet_beat(rng, 63, ONE, 30, ONE))
    await bench.flush()
    dut._log.info("%d directed jets checked", bench.jets_checked)
    assert bench.jets_checked == 5 * 5 * 7 + 1 + ROWS * (COLUMNS - 1) + 1


@cocotb.test()
async def random_traffic(dut):
    """Random cells and weights with bubbles and END beats between the jets."""
    rng = random.Random(23)
    bench = await start(dut, 40000)
    await bench.load_grid(rng)
    await bench.flush()
    for _ in range(6000):
        kind = rng.choices(["jet", "end", "bubble"], weights=[70, 15, 15])[0]
        await bench.cycle(random_beat(rng, kind))
    await bench.flush()
    assert bench.jets_checked > 3500
    dut._log.info("%d jets checked", bench.jets_checked)


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with beats in flight leaves the output known, and traffic restarts cleanly."""
    rng = random.Random(24)
    bench = await start(dut, 20000)
    await bench.load_grid(rng)
    for _ in range(20):
        await bench.cycle(random_beat(rng, "jet"))

    # Assert reset asynchronously, between the edges
    await FallingEdge(dut.clk_i)
    await Timer(500, unit="ps")
    dut.rst_ni.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        assert dut.residual_o.value.is_resolvable, "residual_o not known during reset"
        assert dut.table_rdata_o.value.to_unsigned() == 0, "table_rdata_o set during reset"
    dut.rst_ni.value = 1
    bench.in_flight = collections.deque([None] * LATENCY)
    bench.expected_rdata = 0

    # Tables are undefined after reset, so the grid is loaded again
    await bench.load_grid(rng)
    for _ in range(2000):
        kind = rng.choices(["jet", "end", "bubble"], weights=[70, 15, 15])[0]
        await bench.cycle(random_beat(rng, kind))
    await bench.flush()
    assert bench.jets_checked > 1000
