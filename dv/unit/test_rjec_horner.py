import collections
import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from beat_bench import foreign_request, power_on
from packing import BEAT, TABLE_IDS, TABLE_REQ

LATENCY = 14
PERIOD_NS = 2
ROWS = 256
POWERS = 5
COEF_MIN = -(1 << 19)
COEF_MAX = (1 << 19) - 1
X_MIN = -(1 << 16)
X_MAX = (1 << 16) - 1
ACC_MIN = -(1 << 27)
ACC_MAX = (1 << 27) - 1
RESPONSE_MAX = (1 << 20) - 1
BEAT_FIELD_WIDTHS = {name: width for name, width, _ in BEAT.fields}


def sat(value, low, high):
    return min(max(value, low), high)


def horner(coefs, x):
    """Returns the response, response_clamped and the clamp of each step."""
    acc = coefs[4] << 6
    clamped = False
    step_clamps = []
    for power in (3, 2, 1, 0):
        t = (acc * x + 2**11) >> 12
        total = t + (coefs[power] << 6)
        acc = sat(total, ACC_MIN, ACC_MAX)
        step_clamps.append(acc != total)
        clamped |= acc != total
    rounded = (acc + 32) >> 6
    response = sat(rounded, 0, RESPONSE_MAX)
    return response, clamped or response != rounded, step_clamps


def to_raw(value, width):
    return value & ((1 << width) - 1)


def random_beat(rng, kind, x_range=(X_MIN, X_MAX)):
    fields = {name: rng.getrandbits(width) for name, width in BEAT_FIELD_WIDTHS.items()}
    fields["valid"] = int(kind != "bubble")
    fields["is_end"] = int(kind == "end") if kind != "bubble" else rng.getrandbits(1)
    fields["coef_row"] = rng.randrange(ROWS)
    fields["horner_x"] = to_raw(rng.randint(*x_range), 17)
    return fields


def jet_beat(rng, row, x):
    fields = random_beat(rng, "jet")
    fields["coef_row"] = row
    fields["horner_x"] = to_raw(x, 17)
    return fields


class Bench:
    """Drives one beat and one table request per cycle and checks every output cycle by cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.coefs = [[None] * POWERS for _ in range(ROWS)]
        self.in_flight = collections.deque([None] * LATENCY)
        self.expected_rdata = 0
        self.jets_checked = 0
        self.ends_checked = 0
        self.clamps_seen = 0

    def expected_beat(self, fields):
        out = dict(fields)
        if fields["valid"] and not fields["is_end"]:
            row = self.coefs[fields["coef_row"]]
            assert None not in row, f"row {fields['coef_row']} used before it was loaded"
            x = BEAT.unpack(BEAT.pack(**fields), signed=("horner_x",))["horner_x"]
            out["response"], out["response_clamped"], _ = horner(row, x)
        return out

    def check_beat(self, expected, value):
        assert value.is_resolvable or expected is None, f"beat_o not known: {value}"
        bits = str(value)
        if expected is None:
            assert bits[:2] == "00", f"beat_o control bits {bits[:2]} in a flushed stage"
            return
        got = BEAT.unpack(value.to_unsigned())
        diff = {k: (got[k], v) for k, v in expected.items() if got[k] != v}
        assert not diff, f"beat_o mismatch (got, expected): {diff}"
        if expected["valid"] and not expected["is_end"]:
            self.jets_checked += 1
            self.clamps_seen += expected["response_clamped"]
        elif expected["valid"]:
            self.ends_checked += 1

    def request_effect(self, request):
        """Updates the table model and returns the read data due in the next cycle."""
        if request is None:
            return 0
        fields = TABLE_REQ.unpack(request)
        if fields["id"] != TABLE_IDS["coef"] or not (fields["we"] or fields["re"]):
            return 0
        row, power = fields["addr"] >> 3, fields["addr"] & 7
        assert power < POWERS, "request to an unmapped power"
        if fields["we"]:
            raw = fields["wdata"]
            self.coefs[row][power] = raw - (1 << 20) if raw >> 19 else raw
            return 0
        assert self.coefs[row][power] is not None, "read of an entry never written"
        return to_raw(self.coefs[row][power], 20)

    async def cycle(self, beat=None, request=None):
        await FallingEdge(self.dut.clk_i)
        self.check_beat(self.in_flight.popleft(), self.dut.beat_o.value)
        rdata = self.dut.table_rdata_o.value
        assert rdata.is_resolvable, f"table_rdata_o not known: {rdata}"
        assert rdata.to_unsigned() == self.expected_rdata, (
            f"table_rdata_o {rdata.to_unsigned():#x}, expected {self.expected_rdata:#x}")
        self.dut.beat_i.value = BEAT.pack(**beat) if beat else 0
        self.dut.table_req_i.value = request or 0
        self.expected_rdata = self.request_effect(request)
        self.in_flight.append(self.expected_beat(beat) if beat else
                              {name: 0 for name in BEAT_FIELD_WIDTHS})

    async def flush(self):
        for _ in range(LATENCY + 1):
            await self.cycle()

    async def write_coef(self, row, power, value, beat=None):
        await self.cycle(beat, TABLE_REQ.pack(id=TABLE_IDS["coef"], we=1, addr=8 * row + power,
                                              wdata=to_raw(value, 20)))

    async def read_coef(self, row, power, beat=None):
        await self.cycle(beat, TABLE_REQ.pack(id=TABLE_IDS["coef"], re=1, addr=8 * row + power))

    async def load_row(self, row, coefs):
        for power, value in enumerate(coefs):
            await self.write_coef(row, power, value)


def config_beat(rng):
    """END beats and bubbles, the only beats that can pass while tables are loaded."""
    return random_beat(rng, rng.choice(["end", "bubble"]))


async def start(dut, cycles):
    await power_on(dut, PERIOD_NS, cycles)
    return Bench(dut)


def plausible_row(rng):
    """A response near 1.0 that changes slowly over segments up to eight log2 units wide."""
    coefs = [rng.randint(1 << 15, 1 << 17)]
    for power in range(1, POWERS):
        limit = (1 << 16) >> (3 * power)
        coefs.append(rng.randint(-limit, limit))
    return coefs


async def load_random_table(bench, rng):
    """Loads every row, half of them with plausible responses and half over the whole range."""
    for row in range(ROWS):
        if row % 2:
            coefs = [rng.randint(COEF_MIN, COEF_MAX) for _ in range(POWERS)]
        else:
            coefs = plausible_row(rng)
        for power, value in enumerate(coefs):
            beat = config_beat(rng) if rng.random() < 0.5 else None
            await bench.write_coef(row, power, value, beat)


@cocotb.test()
async def table_access(dut):
    """Every coefficient is written and read back, with END beats and foreign requests mixed in."""
    rng = random.Random(11)
    bench = await start(dut, 20000)
    values = {}
    for row in range(ROWS):
        for power in range(POWERS):
            special = [COEF_MIN, COEF_MAX, 0, -1]
            values[row, power] = rng.choice(special + [rng.randint(COEF_MIN, COEF_MAX)])
            await bench.write_coef(row, power, values[row, power], config_beat(rng))
            if rng.random() < 0.3:
                await bench.cycle(config_beat(rng), foreign_request(rng, "coef"))
    order = list(values)
    rng.shuffle(order)
    for row, power in order:
        await bench.read_coef(row, power, config_beat(rng))
        if rng.random() < 0.3:
            await bench.cycle(None, foreign_request(rng, "coef"))
    await bench.flush()
    assert all(bench.coefs[row][power] == value for (row, power), value in values.items())
    dut._log.info("read back %d coefficients, %d END beats passed", len(values), bench.ends_checked)


@cocotb.test()
async def directed_corners(dut):
    """Saturation at each step in both signs, both response clamps and the extreme x values."""
    rng = random.Random(12)
    bench = await start(dut, 20000)
    cases = []

    # Accumulator saturation first reached at each step, in both signs
    row = 0
    for power in (3, 2, 1, 0):
        for coef in (COEF_MAX, COEF_MIN):
            for x in (X_MAX, X_MIN):
                coefs = [0] * POWERS
                coefs[power + 1] = coef
                cases.append((row, coefs, x, 3 - power))
            row += 1

    # First saturation in the third step with |x| between 1.0 and 1.25. The last step comes back
    # off the rails, so only the response clamp can show the flag.
    off_rail_rows = []
    for x in (4097, 5000, -4097, -5000):
        for first in (COEF_MAX, COEF_MIN):
            coefs = [0] * POWERS
            coefs[4] = first
            sign = 1 if first > 0 else -1
            for power in (3, 2, 1):
                sign *= 1 if x > 0 else -1
                coefs[power] = COEF_MAX if sign > 0 else COEF_MIN
            sign *= 1 if x > 0 else -1
            coefs[0] = COEF_MIN if sign > 0 else COEF_MAX
            cases.append((row, coefs, x, 2))
            off_rail_rows.append(row)
            row += 1

    # Response clamps, the 20-bit boundary and x = 0
    directed = [
        ([-1000, 0, 0, 0, 0], 1234),
        ([-1, 0, 0, 0, 0], 0),
        ([0, 0, 0, 0, 0], X_MAX),
        ([1, COEF_MAX, 0, 0, 0], 8192),
        ([2, COEF_MAX, 0, 0, 0], 8192),
        ([COEF_MAX, COEF_MAX, 0, 0, 0], 8192),
        ([COEF_MAX, COEF_MAX, COEF_MAX, COEF_MAX, COEF_MAX], 0),
        ([COEF_MIN, COEF_MAX, COEF_MAX, COEF_MAX, COEF_MAX], 0),
        ([65536, -3000, 2000, -500, 100], X_MAX),
        ([65536, -3000, 2000, -500, 100], X_MIN),
        ([65536, -3000, 2000, -500, 100], 1),
        ([65536, -3000, 2000, -500, 100], -1),
    ]
    for coefs, x in directed:
        cases.append((row, coefs, x, None))
        row += 1
    for _ in range(24):
        coefs = [rng.randint(COEF_MIN, COEF_MAX) for _ in range(POWERS)]
        for x in (0, X_MAX, X_MIN):
            cases.append((row, coefs, x, None))
        row += 1

    loaded = set()
    for row, coefs, _, _ in cases:
        if row not in loaded:
            await bench.load_row(row, coefs)
            loaded.add(row)

    # Check that the stimulus reaches the corners it was written for
    for row, coefs, x, first_clamp in cases:
        _, _, steps = horner(coefs, x)
        if first_clamp is not None:
            assert steps.index(True) == first_clamp, f"row {row} saturates first at {steps}"
        if row in off_rail_rows:
            assert not steps[-1], f"row {row} saturates in the last step"
    responses = [horner(coefs, x)[:2] for _, coefs, x, _ in cases]
    assert (0, True) in responses and (RESPONSE_MAX, True) in responses
    assert (RESPONSE_MAX, False) in responses and (0, False) in responses

    # Back to back, then spaced by bubbles and END beats
    for row, _, x, _ in cases:
        await bench.cycle(jet_beat(rng, row, x))
    for row, _, x, _ in cases:
        await bench.cycle(jet_beat(rng, row, x))
        for _ in range(rng.randrange(3)):
            await bench.cycle(config_beat(rng))
    await bench.flush()
    assert bench.jets_checked == 2 * len(cases)
    dut._log.info("%d directed jets, %d with response_clamped", bench.jets_checked,
                  bench.clamps_seen)


@cocotb.test()
async def random_traffic(dut):
    """Random rows and x with bubbles and END beats between the jets."""
    rng = random.Random(13)
    bench = await start(dut, 40000)
    await load_random_table(bench, rng)
    await bench.flush()
    for _ in range(6000):
        kind = rng.choices(["jet", "end", "bubble"], weights=[70, 15, 15])[0]
        x_range = rng.choices([(X_MIN, X_MAX), (0, 8 * 4096), (0, 4096)], weights=[1, 3, 1])[0]
        await bench.cycle(random_beat(rng, kind, x_range=x_range))
    await bench.flush()
    assert bench.jets_checked > 3500 and bench.ends_checked > 500
    assert 0 < bench.clamps_seen < bench.jets_checked
    dut._log.info("%d jets (%d clamped) and %d END beats checked", bench.jets_checked,
                  bench.clamps_seen, bench.ends_checked)


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with beats in flight leaves no valid beat behind, and traffic restarts cleanly."""
    rng = random.Random(14)
    bench = await start(dut, 20000)
    await load_random_table(bench, rng)
    await bench.flush()
    for _ in range(20):
        await bench.cycle(random_beat(rng, rng.choice(["jet", "end"])))

    # Assert reset asynchronously, between the edges
    await FallingEdge(dut.clk_i)
    await Timer(500, unit="ps")
    dut.rst_ni.value = 0
    dut.beat_i.value = BEAT.pack(**random_beat(rng, "jet"))
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        value = dut.beat_o.value
        assert str(value)[:2] == "00", "valid or is_end set during reset"
        assert dut.table_rdata_o.value.to_unsigned() == 0, "table_rdata_o set during reset"
    dut.beat_i.value = 0
    dut.rst_ni.value = 1
    bench.in_flight = collections.deque([None] * LATENCY)
    bench.expected_rdata = 0

    # Tables are undefined after reset, so they are loaded again
    await load_random_table(bench, rng)
    for _ in range(2000):
        kind = rng.choices(["jet", "end", "bubble"], weights=[70, 15, 15])[0]
        await bench.cycle(random_beat(rng, kind))
    await bench.flush()
    assert bench.jets_checked > 1000
