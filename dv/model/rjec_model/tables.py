import math

import numpy as np

from .words import to_unsigned

L = 37
S = 43

NUM_BINS = 64
NUM_EDGES = 65
NUM_KNOTS = 5
NUM_SEGMENTS = 4
NUM_POWERS = 5
GRID_ETA = 64
GRID_U = 32

# CONSTANT TABLES
MANTISSA = [min(4095, math.floor(4096 * math.log2(1 + (i + 0.5) / 1024) + 0.5)) for i in range(1024)]
TRIG = [math.floor(16384 * math.sin(2 * math.pi * i / 1024) + 0.5) for i in range(257)]

# REGISTER MAP
REG_ID = 0x0000
REG_VERSION = 0x0004
REG_BUILD_OPTIONS = 0x0008
REG_LATENCY = 0x000C
REG_CONTROL = 0x0010
REG_STATUS = 0x0014
REG_COUNTER_CLEAR = 0x0018
REG_HT_PT_MIN = 0x0020
REG_HT_ETA_MAX = 0x0024
REG_MHT_PT_MIN = 0x0028
REG_MHT_ETA_MAX = 0x002C
REG_RHO_LIMIT = 0x0030
REG_EVENT_TIMEOUT = 0x0034
REG_COUNTER_BASE = 0x0040

ID_VALUE = 0x524A4543
VERSION_VALUE = 0x00010000
LATENCY_VALUE = (S << 8) | L

TABLE_EDGE = 0x0400
TABLE_INV_WIDTH = 0x0600
TABLE_FACTOR = 0x0800
TABLE_KNOT = 0x1000
TABLE_RESIDUAL = 0x2000
TABLE_COEF = 0x4000

# COUNTER INDEXES
COUNT_STRAY = 0
COUNT_MISSING_TRAILER = 1
COUNT_OVER_LENGTH = 2
COUNT_LENGTH = 3
COUNT_CRC = 4
COUNT_BAD_RHO = 5
COUNT_ETA_RANGE = 6
COUNT_EVENTS = 7
NUM_COUNTERS = 8


def counter_address(k):
    return REG_COUNTER_BASE + 4 * k


def edge_address(k):
    return TABLE_EDGE + 4 * k


def inv_width_address(bin_):
    return TABLE_INV_WIDTH + 4 * bin_


def factor_address(bin_):
    return TABLE_FACTOR + 4 * bin_


def knot_address(bin_, m):
    return TABLE_KNOT + 4 * (8 * bin_ + m)


def residual_address(i, j):
    return TABLE_RESIDUAL + 4 * (32 * i + j)


def coef_address(bin_, seg, power):
    return TABLE_COEF + 4 * (8 * (4 * bin_ + seg) + power)


def inverse_width(width):
    return min(65535, round(65536 / width))


def _in_range(name, values, low, high):
    for index, value in enumerate(values):
        if not low <= value <= high:
            raise ValueError(f"{name}[{index}] = {value} outside {low}..{high}")


class Tables:
    """Contents of every table, as the integers software loads."""

    def __init__(self, edges, invw, factor, knots, grid, coef):
        self.edges = [int(v) for v in edges]
        self.invw = [int(v) for v in invw]
        self.factor = [int(v) for v in factor]
        self.knots = [[int(v) for v in row] for row in knots]
        self.grid = [[int(v) for v in row] for row in grid]
        self.coef = [[int(v) for v in row] for row in coef]
        self.check()

    def check(self):
        if (len(self.edges), len(self.invw), len(self.factor)) != (NUM_EDGES, NUM_BINS, NUM_BINS):
            raise ValueError("edge, inverse width or factor table has the wrong length")
        if len(self.knots) != NUM_BINS or any(len(row) != NUM_KNOTS for row in self.knots):
            raise ValueError("knot table must be 64 x 5")
        if len(self.grid) != GRID_ETA or any(len(row) != GRID_U for row in self.grid):
            raise ValueError("residual grid must be 64 x 32")
        if len(self.coef) != NUM_BINS * NUM_SEGMENTS or any(len(row) != NUM_POWERS for row in self.coef):
            raise ValueError("coefficient table must be 256 x 5")
        _in_range("edges", self.edges, -2048, 2047)
        _in_range("invw", self.invw, 0, 0xFFFF)
        _in_range("factor", self.factor, 0, 0xFFFF)
        _in_range("knots", [v for row in self.knots for v in row], 0, 0xFFFF)
        _in_range("grid", [v for row in self.grid for v in row], 0, 0xFFFF)
        _in_range("coef", [v for row in self.coef for v in row], -(1 << 19), (1 << 19) - 1)

    def copy(self):
        return Tables(self.edges, self.invw, self.factor, self.knots, self.grid, self.coef)

    # FLAT TABLES
    @classmethod
    def flat(cls):
        edges = [-1024 + 32 * k for k in range(NUM_EDGES)]
        invw = [2048] * NUM_BINS
        factor = [16384] * NUM_BINS
        knots = [[0, 4096, 8192, 12288, 65535] for _ in range(NUM_BINS)]
        grid = [[16384] * GRID_U for _ in range(GRID_ETA)]
        coef = [[65536, 0, 0, 0, 0] for _ in range(NUM_BINS * NUM_SEGMENTS)]
        return cls(edges, invw, factor, knots, grid, coef)

    # RANDOM TABLES
    @classmethod
    def random(cls, rng, max_segment_log2=8.0):
        edges = _random_edges(rng)
        invw = [inverse_width(edges[b + 1] - edges[b]) for b in range(NUM_BINS)]
        factor = [round(16384 * rng.uniform(0.5, 1.5)) for _ in range(NUM_BINS)]
        knots = [_random_knots(rng, max_segment_log2) for _ in range(NUM_BINS)]
        coef = []
        for bin_ in range(NUM_BINS):
            response = _random_response(rng)
            for seg in range(NUM_SEGMENTS):
                start = knots[bin_][seg] / 4096
                width = (knots[bin_][seg + 1] - knots[bin_][seg]) / 4096
                coef.append(_fit_segment(response, start, width))
        grid = _random_grid(rng)
        return cls(edges, invw, factor, knots, grid, coef)

    # APB IMAGE
    def apb_writes(self, pileup=True, residual=True):
        writes = [(edge_address(k), to_unsigned(v, 12)) for k, v in enumerate(self.edges)]
        writes += [(inv_width_address(b), v) for b, v in enumerate(self.invw)]
        if pileup:
            writes += [(factor_address(b), v) for b, v in enumerate(self.factor)]
        writes += [(knot_address(b, m), v) for b, row in enumerate(self.knots) for m, v in enumerate(row)]
        if residual:
            writes += [(residual_address(i, j), v) for i, row in enumerate(self.grid) for j, v in enumerate(row)]
        writes += [(coef_address(row // 4, row % 4, n), to_unsigned(v, 20))
                   for row, powers in enumerate(self.coef) for n, v in enumerate(powers)]
        return writes


def _random_edges(rng):
    widths = [rng.uniform(0.4, 1.6) for _ in range(NUM_BINS)]
    total = sum(widths)
    edges = [-1024]
    running = 0.0
    for width in widths[:-1]:
        running += width
        edges.append(-1024 + round(2048 * running / total))
    edges.append(1024)
    return edges


def _random_knots(rng, max_segment_log2):
    # One segment of every bin is made exactly max_segment_log2 wide, so the accuracy runs cover
    # the widest segment that the tables are meant to hold.
    first = rng.uniform(0.0, 1.0)
    room = 65535 / 4096 - first - 0.01
    widest = min(max_segment_log2, room - 0.3)
    others = min(max_segment_log2, (room - widest) / 3)
    widths = [rng.uniform(0.3, 1.0) * others for _ in range(NUM_SEGMENTS)]
    widths[rng.randrange(NUM_SEGMENTS)] = widest
    positions = [first]
    for width in widths:
        positions.append(positions[-1] + width)
    return [min(65535, round(4096 * p)) for p in positions]


def _random_response(rng):
    low = rng.uniform(0.65, 0.9)
    high = rng.uniform(1.05, 1.5)
    scale = rng.uniform(2.0, 6.0)
    ripple = rng.uniform(0.0, 0.05)
    period = rng.uniform(6.0, 20.0)
    phase = rng.uniform(0.0, 2 * math.pi)

    def response(log_pt):
        return (high - (high - low) * np.exp(-log_pt / scale)
                + ripple * np.sin(2 * math.pi * log_pt / period + phase))
    return response


def _fit_segment(response, start, width):
    # Fix the highest power first and refit the lower ones around its rounded value, so the
    # rounding of each coefficient is absorbed by the next and wide segments stay accurate.
    if width <= 0:
        return [round(65536 * float(response(start))), 0, 0, 0, 0]
    x = np.linspace(0.0, width, 96)
    target = response(start + x)
    coef = [0] * NUM_POWERS
    for power in range(NUM_POWERS - 1, -1, -1):
        fit = np.polynomial.polynomial.polyfit(x, target, power)
        value = round(65536 * float(fit[power]))
        value = max(-(1 << 19), min((1 << 19) - 1, value))
        coef[power] = value
        target = target - value / 65536 * x ** power
    return coef


def _random_grid(rng):
    terms = []
    budget = 0.18
    for _ in range(3):
        amplitude = rng.uniform(0.2, 0.5) * budget
        budget -= amplitude
        terms.append((amplitude, rng.uniform(0.3, 2.0), rng.uniform(0.3, 1.5), rng.uniform(0, 2 * math.pi)))
    grid = []
    for i in range(GRID_ETA):
        row = []
        for j in range(GRID_U):
            value = 1.0 + sum(a * math.sin(2 * math.pi * (fi * i / GRID_ETA + fj * j / GRID_U) + ph)
                              for a, fi, fj, ph in terms)
            row.append(round(16384 * value))
        grid.append(row)
    return grid


class Config:
    """Configuration registers, with their reset values as defaults."""

    FIELDS = (("ht_pt_min", REG_HT_PT_MIN, 16), ("ht_eta_max", REG_HT_ETA_MAX, 11),
              ("mht_pt_min", REG_MHT_PT_MIN, 16), ("mht_eta_max", REG_MHT_ETA_MAX, 11),
              ("rho_limit", REG_RHO_LIMIT, 12), ("event_timeout", REG_EVENT_TIMEOUT, 8))

    def __init__(self, ht_pt_min=0, ht_eta_max=1024, mht_pt_min=0, mht_eta_max=1024, rho_limit=1024,
                 event_timeout=80):
        self.ht_pt_min = ht_pt_min
        self.ht_eta_max = ht_eta_max
        self.mht_pt_min = mht_pt_min
        self.mht_eta_max = mht_eta_max
        self.rho_limit = rho_limit
        self.event_timeout = event_timeout
        for name, _, width in self.FIELDS:
            value = getattr(self, name)
            if not 0 <= value < (1 << width):
                raise ValueError(f"{name} = {value} does not fit {width} bits")

    def apb_writes(self):
        return [(address, getattr(self, name)) for name, address, _ in self.FIELDS]

    def __repr__(self):
        fields = ", ".join(f"{name}={getattr(self, name)}" for name, _, _ in self.FIELDS)
        return f"Config({fields})"
