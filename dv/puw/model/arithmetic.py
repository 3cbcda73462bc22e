import math
from dataclasses import dataclass, fields, replace

from cone.model.words import to_signed

# WIDTHS AND LIMITS
BINS = 64
BIN_WIDTH = 16
BIN_PT_MAX = 1023
Z0_OFFSET = 512
PT_SATURATED = 0xFFFF
AXIS_MAX = 256
DR2_MAX = 131071
G_ENTRIES = 137
MANTISSA_ENTRIES = 64
SIGMOID_ENTRIES = 512
X_MIN = -256
X_MAX = 255
WEIGHT_ONE = 128
CENTRAL = "central"
FORWARD = "forward"


def lo(value):
    """Position of the leading one of a positive integer."""
    if value <= 0:
        raise ValueError(f"lo({value}) is undefined")
    return value.bit_length() - 1


def round_half_up(value):
    return math.floor(value + 0.5)


def below_leading_one(value, count):
    """The count bits below the leading one of value, zero-filled on the right."""
    p = lo(value)
    if p >= count:
        return (value >> (p - count)) & ((1 << count) - 1)
    return (value << (count - p)) & ((1 << count) - 1)


# REGISTER COPY

@dataclass
class Registers:
    vertex_window: int = 20
    rmin2: int = 7
    r02: int = 5898
    region_edge: int = 614
    central_a0: int = 640
    central_a: int = 512
    central_p0: int = 8
    central_b: int = 256
    central_cut: int = 4
    forward_a0: int = 768
    forward_a: int = 384
    forward_p0: int = 8
    forward_b: int = 256
    forward_cut: int = 8

    def copy(self):
        return replace(self)

    def region(self, name):
        """(a0, a, p0, b, cut) of one region, a and b as written (16 bits)."""
        return tuple(getattr(self, f"{name}_{part}") for part in ("a0", "a", "p0", "b", "cut"))

    def names(self):
        return [f.name for f in fields(self)]


# VERTEX

def hist_bin(z0):
    if not -512 <= z0 <= 511:
        raise ValueError(f"z0 = {z0} outside -512..511")
    return (z0 + Z0_OFFSET) >> 4


def histogram(charged):
    """The 64 bins after the used charged candidates, given as (z0, pt) pairs."""
    bins = [0] * BINS
    for z0, pt in charged:
        bins[hist_bin(z0)] += min(pt, BIN_PT_MAX)
    return bins


def window_sums(bins):
    padded = [0, *bins, 0]
    return [padded[i] + padded[i + 1] + padded[i + 2] for i in range(BINS)]


def bin_centre(index):
    return BIN_WIDTH * index - 504


@dataclass(frozen=True)
class Vertex:
    found: bool
    bin: int
    z: int
    window_sum: int

    def __iter__(self):
        return iter((self.found, self.bin, self.z, self.window_sum))


NO_VERTEX = Vertex(False, 0, 0, 0)


def vertex_search(bins):
    """(found, bin, z, window_sum): largest window sum, then largest bin, then lowest bin."""
    if len(bins) != BINS:
        raise ValueError(f"{len(bins)} bins, expected {BINS}")
    if not any(bins):
        return NO_VERTEX
    sums = window_sums(bins)
    index = max(range(BINS), key=lambda i: (sums[i], bins[i], -i))
    return Vertex(True, index, bin_centre(index), sums[index])


def associated(z0, vertex, window):
    """vertex is a Vertex, a vertex z or None for no vertex."""
    if isinstance(vertex, Vertex):
        if not vertex.found:
            return False
        vertex = vertex.z
    if vertex is None:
        return False
    return abs(z0 - vertex) <= window


# DISTANCE

def signed_phi(dphi):
    dphi %= 1024
    return dphi - 1024 if dphi >= 512 else dphi


def dr2(eta_a, phi_a, eta_b, phi_b):
    """Squared distance from a to b in (1/256)^2 eta units, the cone finder's rule."""
    a = min(abs(eta_b - eta_a), AXIS_MAX)
    m = abs(signed_phi(phi_b - phi_a))
    b = min((25 * m + 8) >> 4, AXIS_MAX)
    return min(a * a + b * b, DR2_MAX)


def in_annulus(distance2, rmin2, r02):
    return rmin2 <= distance2 < r02


# INVERSE DISTANCE

def g_index(distance2):
    if not 0 <= distance2 <= DR2_MAX:
        raise ValueError(f"dR2 = {distance2} outside 0..{DR2_MAX}")
    if distance2 == 0:
        return 0
    return 1 + 8 * lo(distance2) + below_leading_one(distance2, 3)


def _g_entry(index):
    if index == 0:
        return 255
    p, f = divmod(index - 1, 8)
    if p >= 3:
        cell = 2 ** p * (1 + (f + 0.5) / 8)
    else:
        # Below 8 a cell holds one value, and cells that no dR2 reaches are 255 like their neighbours
        value = (8 + f) >> (3 - p)
        cell = value if g_index(value) == index else 2 ** p
    return min(255, round_half_up(2048 / math.sqrt(cell)))


G_TABLE = tuple(_g_entry(index) for index in range(G_ENTRIES))


def g_value(distance2):
    return G_TABLE[g_index(distance2)]


# ACTIVITY

MANTISSA = tuple(round_half_up(64 * math.log2(1 + m / 64)) for m in range(MANTISSA_ENTRIES))


def alpha(activity):
    """log2 of the activity sum as UQ5.6, 0 for an empty sum."""
    if activity < 0 or activity >= 1 << 31:
        raise ValueError(f"S = {activity} outside 31 bits")
    if activity == 0:
        return 0
    return 64 * lo(activity) + MANTISSA[below_leading_one(activity, 6)]


# WEIGHT

def t_value(alpha_value, pt, a0, a, p0, b):
    """T in units of 2^-14, with a and b as written (16 bits) or signed."""
    return (alpha_value - a0) * to_signed(a, 16) + 4 * (pt - p0) * to_signed(b, 16)


def x_value(alpha_value, pt, a0, a, p0, b):
    """Sigmoid argument in 1/32, rounded half up and clamped."""
    t = t_value(alpha_value, pt, a0, a, p0, b)
    return max(X_MIN, min(X_MAX, (t + 256) >> 9))


SIGMOID = tuple(round_half_up(128 / (1 + math.exp(-(i - 256) / 32))) for i in range(SIGMOID_ENTRIES))


def sigmoid(x):
    return SIGMOID[x + 256]


def weighted_pt(pt, w):
    """round_even(pt x w / 128)."""
    product = pt * w
    q = product >> 7
    low = product & 0x7F
    if low > 64 or (low == 64 and q & 1):
        q += 1
    return q


def region(eta, region_edge):
    return CENTRAL if abs(eta) < region_edge else FORWARD


# ONE NEUTRAL

@dataclass(frozen=True)
class Lane:
    eta: int
    phi: int
    pt: int
    charged: bool = False
    associated: bool = False


@dataclass(frozen=True)
class NeutralWeight:
    region: str
    neighbours: tuple                 # lane indices that are neighbours
    annulus: tuple                    # lane indices in the annulus
    distances: tuple                  # dR2 of each lane in the annulus
    activity: int
    alpha: int
    t: int
    x: int
    w: int
    q: int
    cut: int
    kept: bool
    out_pt: int


def _lane(value):
    if isinstance(value, Lane):
        return value
    if isinstance(value, dict):
        return Lane(value["eta"], value["phi"], value["pt"], bool(value.get("charged", False)),
                    bool(value.get("associated", False)))
    return Lane(*value)


def neighbours(lanes, index, region_name):
    if region_name == CENTRAL:
        return [j for j, lane in enumerate(lanes) if lane.charged and lane.associated]
    return [j for j in range(len(lanes)) if j != index]


def weigh_neutral(lanes, index, registers):
    """Weight of the neutral in lane index from the event's used candidates and register copy."""
    lanes = [_lane(lane) for lane in lanes]
    neutral = lanes[index]
    region_name = region(neutral.eta, registers.region_edge)
    a0, a, p0, b, cut = registers.region(region_name)

    # Annulus and activity
    candidates = neighbours(lanes, index, region_name)
    annulus, distances = [], []
    activity = 0
    for j in candidates:
        distance2 = dr2(neutral.eta, neutral.phi, lanes[j].eta, lanes[j].phi)
        if in_annulus(distance2, registers.rmin2, registers.r02):
            annulus.append(j)
            distances.append(distance2)
            activity += lanes[j].pt * g_value(distance2)

    # Weight and cut
    alpha_value = alpha(activity)
    t = t_value(alpha_value, neutral.pt, a0, a, p0, b)
    x = x_value(alpha_value, neutral.pt, a0, a, p0, b)
    w = sigmoid(x)
    q = weighted_pt(neutral.pt, w)
    out_pt = PT_SATURATED if neutral.pt == PT_SATURATED else q
    return NeutralWeight(region_name, tuple(candidates), tuple(annulus), tuple(distances), activity,
                         alpha_value, t, x, w, q, cut, q >= cut, out_pt)
