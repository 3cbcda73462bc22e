import math
from dataclasses import dataclass, field

__all__ = ["COSH_TABLE", "SINE_TABLE", "JET", "TAU", "SUMS", "RESERVED", "PT_SATURATED",
           "DR2_MAX", "AXIS_MAX", "MASS_MAX", "NUM_CUTS", "NUM_SUM_CONDS", "NUM_PAIR_CONDS",
           "NUM_CONDS", "NUM_ALGOS", "COND_SUM_LSB", "COND_PAIR_LSB", "Object", "Cut", "SumCond",
           "PairCond", "Algo", "Menu", "delta_eta", "delta_phi", "dr2", "cosine", "mass_term",
           "mass2", "pair_mass2", "pair_dr2", "cut_passes", "cut_bits", "multiplicity",
           "sum_passes", "pair_qualifies", "pair_inside", "pair_passes", "pair_condition",
           "conditions", "algo_fires", "fired_bits", "cut_address", "sum_address",
           "pair_address", "algo_address", "prescale_address", "FINAL_MASK_ADDRESS",
           "VETO_MASK_ADDRESS", "CUT_WORDS", "PAIR_WORDS", "ALGO_WORDS", "COND_MASK",
           "PRESCALE_MASK", "MAX_OBJECTS"]

# OBJECT TYPES
JET, TAU, SUMS, RESERVED = range(4)
PT_SATURATED = 0xFFFF

# MENU SIZE
NUM_CUTS = 16
NUM_SUM_CONDS = 4
NUM_PAIR_CONDS = 8
NUM_CONDS = NUM_CUTS + NUM_SUM_CONDS + NUM_PAIR_CONDS
NUM_ALGOS = 32
COND_SUM_LSB = NUM_CUTS
COND_PAIR_LSB = NUM_CUTS + NUM_SUM_CONDS
MAX_OBJECTS = 20

# KINEMATICS
PHI_BINS = 1024
AXIS_MAX = 256
DR2_MAX = 131071
MASS_MAX = 0xFFFFFFFF
MASS_SHIFT = 17
COSH_ENTRIES = 512
SINE_ENTRIES = 257

# REGISTER MAP
FINAL_MASK_ADDRESS = 0x020
VETO_MASK_ADDRESS = 0x024
SUM_BASE = 0x040
CUT_BASE, CUT_STRIDE = 0x100, 16
PAIR_BASE, PAIR_STRIDE = 0x200, 32
ALGO_BASE, ALGO_STRIDE = 0x300, 8
PRESCALE_BASE = 0x400

CUT_WORDS = ("CTRL", "PT", "ETA")
PAIR_WORDS = ("CTRL", "DETA", "DPHI", "DR2_MIN", "DR2_MAX", "MASS_MIN", "MASS_MAX")
ALGO_WORDS = ("TRUE", "FALSE")

COND_MASK = (1 << NUM_CONDS) - 1
PRESCALE_MASK = 0xFFFFFF


def _round_half_up(value):
    return math.floor(value + 0.5)


COSH_TABLE = tuple(_round_half_up(4096 * math.cosh((4 * i + 1.5) / 256))
                   for i in range(COSH_ENTRIES))
SINE_TABLE = tuple(_round_half_up(16384 * math.sin(2 * math.pi * j / 1024))
                   for j in range(SINE_ENTRIES))


def _bits(value, high, low):
    return (int(value) >> low) & ((1 << (high - low + 1)) - 1)


def _field(value, high, low):
    return (int(value) & ((1 << (high - low + 1)) - 1)) << low


def cut_address(k, word="CTRL"):
    return CUT_BASE + CUT_STRIDE * k + 4 * CUT_WORDS.index(word)


def sum_address(s):
    return SUM_BASE + 4 * s


def pair_address(p, word="CTRL"):
    return PAIR_BASE + PAIR_STRIDE * p + 4 * PAIR_WORDS.index(word)


def algo_address(a, word="TRUE"):
    return ALGO_BASE + ALGO_STRIDE * a + 4 * ALGO_WORDS.index(word)


def prescale_address(a):
    return PRESCALE_BASE + 4 * a


# OBJECTS

@dataclass(frozen=True)
class Object:
    object_type: int                  # JET or TAU
    pt: int
    eta: int
    phi: int
    quality: int = 0
    cuts: int = 0                     # bit k set when the object passes cut k
    index: int = None                 # arrival order in its event, 0 to 19


# PAIR KINEMATICS

def delta_eta(eta1, eta2):
    return abs(eta1 - eta2)


def delta_phi(phi1, phi2):
    d = (phi1 - phi2) % PHI_BINS
    if d >= PHI_BINS // 2:
        d -= PHI_BINS
    return abs(d)


def dr2(eta1, phi1, eta2, phi2):
    a = min(delta_eta(eta1, eta2), AXIS_MAX)
    b = min((25 * delta_phi(phi1, phi2) + 8) >> 4, AXIS_MAX)
    return min(a * a + b * b, DR2_MAX)


def cosine(m):
    if not 0 <= m <= 512:
        raise ValueError(f"m = {m} outside 0..512")
    return SINE_TABLE[256 - m] if m <= 256 else -SINE_TABLE[m - 256]


def mass_term(a, m):
    return 4 * COSH_TABLE[a >> 2] - cosine(m)


def mass2(pt1, eta1, phi1, pt2, eta2, phi2):
    if pt1 == PT_SATURATED or pt2 == PT_SATURATED:
        return MASS_MAX
    term = mass_term(delta_eta(eta1, eta2), delta_phi(phi1, phi2))
    return min((pt1 * pt2 * term) >> MASS_SHIFT, MASS_MAX)


def pair_mass2(obj_j, obj_k):
    return mass2(obj_j.pt, obj_j.eta, obj_j.phi, obj_k.pt, obj_k.eta, obj_k.phi)


def pair_dr2(obj_j, obj_k):
    return dr2(obj_j.eta, obj_j.phi, obj_k.eta, obj_k.phi)


# CONFIGURATION

@dataclass
class Cut:
    object_type: int = JET
    pt_min: int = 0
    eta_max: int = 0
    quality_mask: int = 0
    quality_value: int = 0
    multiplicity: int = 0

    def register_values(self):
        """CUT_CTRL, CUT_PT and CUT_ETA."""
        ctrl = (_field(self.object_type, 0, 0) | _field(self.multiplicity, 12, 8)
                | _field(self.quality_mask, 23, 16) | _field(self.quality_value, 31, 24))
        return [ctrl, _field(self.pt_min, 15, 0), _field(self.eta_max, 10, 0)]

    def to_registers(self, k=None):
        """(byte address, value) of cut k, or (register name, value) without k."""
        if k is None:
            return [(f"CUT_{word}", value)
                    for word, value in zip(CUT_WORDS, self.register_values())]
        return [(cut_address(k, word), value)
                for word, value in zip(CUT_WORDS, self.register_values())]

    @classmethod
    def from_registers(cls, ctrl, pt, eta):
        return cls(_bits(ctrl, 0, 0), _bits(pt, 15, 0), _bits(eta, 10, 0), _bits(ctrl, 23, 16),
                   _bits(ctrl, 31, 24), _bits(ctrl, 12, 8))


@dataclass
class SumCond:
    mht: bool = False                 # False compares HT, True MHTx^2 + MHTy^2
    threshold: int = 0

    def register_values(self):
        return [_field(int(self.mht), 31, 31) | _field(self.threshold, 19, 0)]

    def to_registers(self, s=None):
        return [("SUM" if s is None else sum_address(s), self.register_values()[0])]

    @classmethod
    def from_registers(cls, value):
        return cls(bool(_bits(value, 31, 31)), _bits(value, 19, 0))


@dataclass
class PairCond:
    cut_a: int = 0
    cut_b: int = 0
    deta: bool = False                # window enables
    dphi: bool = False
    distance: bool = False
    mass: bool = False
    deta_min: int = 0
    deta_max: int = 0
    dphi_min: int = 0
    dphi_max: int = 0
    dr2_min: int = 0
    dr2_max: int = 0
    mass_min: int = 0
    mass_max: int = 0

    def register_values(self):
        """PAIR_CTRL, PAIR_DETA, PAIR_DPHI, PAIR_DR2_MIN, PAIR_DR2_MAX, PAIR_MASS_MIN and
        PAIR_MASS_MAX."""
        ctrl = (_field(self.cut_a, 3, 0) | _field(self.cut_b, 7, 4) | _field(self.deta, 8, 8)
                | _field(self.dphi, 9, 9) | _field(self.distance, 10, 10)
                | _field(self.mass, 11, 11))
        return [ctrl, _field(self.deta_min, 11, 0) | _field(self.deta_max, 27, 16),
                _field(self.dphi_min, 9, 0) | _field(self.dphi_max, 25, 16),
                _field(self.dr2_min, 16, 0), _field(self.dr2_max, 16, 0),
                _field(self.mass_min, 31, 0), _field(self.mass_max, 31, 0)]

    def to_registers(self, p=None):
        if p is None:
            return [(f"PAIR_{word}", value)
                    for word, value in zip(PAIR_WORDS, self.register_values())]
        return [(pair_address(p, word), value)
                for word, value in zip(PAIR_WORDS, self.register_values())]

    @classmethod
    def from_registers(cls, ctrl, deta, dphi, dr2_min, dr2_max, mass_min, mass_max):
        return cls(_bits(ctrl, 3, 0), _bits(ctrl, 7, 4), bool(_bits(ctrl, 8, 8)),
                   bool(_bits(ctrl, 9, 9)), bool(_bits(ctrl, 10, 10)), bool(_bits(ctrl, 11, 11)),
                   _bits(deta, 11, 0), _bits(deta, 27, 16), _bits(dphi, 9, 0), _bits(dphi, 25, 16),
                   _bits(dr2_min, 16, 0), _bits(dr2_max, 16, 0), _bits(mass_min, 31, 0),
                   _bits(mass_max, 31, 0))


@dataclass
class Algo:
    true_mask: int = 0
    false_mask: int = 0
    prescale: int = 0

    def register_values(self):
        """ALGO_TRUE, ALGO_FALSE and PRESCALE."""
        return [self.true_mask & COND_MASK, self.false_mask & COND_MASK,
                self.prescale & PRESCALE_MASK]

    def to_registers(self, a=None):
        true_value, false_value, prescale = self.register_values()
        if a is None:
            return [("ALGO_TRUE", true_value), ("ALGO_FALSE", false_value),
                    ("PRESCALE", prescale)]
        return [(algo_address(a, "TRUE"), true_value), (algo_address(a, "FALSE"), false_value),
                (prescale_address(a), prescale)]

    @classmethod
    def from_registers(cls, true_value, false_value, prescale):
        return cls(true_value & COND_MASK, false_value & COND_MASK, prescale & PRESCALE_MASK)


@dataclass
class Menu:
    cuts: list = field(default_factory=lambda: [Cut() for _ in range(NUM_CUTS)])
    sums: list = field(default_factory=lambda: [SumCond() for _ in range(NUM_SUM_CONDS)])
    pairs: list = field(default_factory=lambda: [PairCond() for _ in range(NUM_PAIR_CONDS)])
    algos: list = field(default_factory=lambda: [Algo() for _ in range(NUM_ALGOS)])
    final_mask: int = 0
    veto_mask: int = 0

    def to_registers(self):
        """Every configuration register as (byte address, value), in address order."""
        writes = [(FINAL_MASK_ADDRESS, self.final_mask & MASS_MAX),
                  (VETO_MASK_ADDRESS, self.veto_mask & MASS_MAX)]
        for s, cond in enumerate(self.sums):
            writes += cond.to_registers(s)
        for k, cut in enumerate(self.cuts):
            writes += cut.to_registers(k)
        for p, cond in enumerate(self.pairs):
            writes += cond.to_registers(p)
        for a, algo in enumerate(self.algos):
            writes += algo.to_registers(a)[:2]
        writes += [(prescale_address(a), algo.register_values()[2])
                   for a, algo in enumerate(self.algos)]
        return writes

    @classmethod
    def from_registers(cls, values):
        """From a mapping of byte address to register value, absent registers being zero."""
        def get(address):
            return values.get(address, 0)

        return cls([Cut.from_registers(*(get(cut_address(k, w)) for w in CUT_WORDS))
                    for k in range(NUM_CUTS)],
                   [SumCond.from_registers(get(sum_address(s))) for s in range(NUM_SUM_CONDS)],
                   [PairCond.from_registers(*(get(pair_address(p, w)) for w in PAIR_WORDS))
                    for p in range(NUM_PAIR_CONDS)],
                   [Algo.from_registers(get(algo_address(a, "TRUE")), get(algo_address(a, "FALSE")),
                                        get(prescale_address(a))) for a in range(NUM_ALGOS)],
                   get(FINAL_MASK_ADDRESS), get(VETO_MASK_ADDRESS))


# CUTS AND CONDITIONS

def cut_passes(cut, obj):
    return (obj.object_type == cut.object_type and obj.pt >= cut.pt_min
            and abs(obj.eta) <= cut.eta_max
            and obj.quality & cut.quality_mask == cut.quality_value)


def cut_bits(cuts, obj):
    return sum(1 << k for k, cut in enumerate(cuts) if cut_passes(cut, obj))


def multiplicity(cut, objects):
    return sum(cut_passes(cut, obj) for obj in objects) >= cut.multiplicity


def sum_passes(cond, ht, mhtx, mhty):
    if cond.mht:
        return mhtx * mhtx + mhty * mhty >= cond.threshold * cond.threshold
    return ht >= cond.threshold


def _cut_flags(obj, cuts):
    return cut_bits(cuts, obj) if cuts is not None else obj.cuts


def pair_qualifies(cond, obj_j, obj_k, cuts=None):
    """One object passes cut A and the other cut B. The cut bits come from the objects' own cuts
    field, or from the given list of Cut."""
    flags_j, flags_k = _cut_flags(obj_j, cuts), _cut_flags(obj_k, cuts)
    a, b = cond.cut_a, cond.cut_b
    return bool((flags_j >> a & 1 and flags_k >> b & 1) or (flags_j >> b & 1 and flags_k >> a & 1))


def pair_inside(cond, obj_j, obj_k):
    """Every enabled window holds the pair."""
    if cond.deta and not cond.deta_min <= delta_eta(obj_j.eta, obj_k.eta) <= cond.deta_max:
        return False
    if cond.dphi and not cond.dphi_min <= delta_phi(obj_j.phi, obj_k.phi) <= cond.dphi_max:
        return False
    if cond.distance and not cond.dr2_min <= pair_dr2(obj_j, obj_k) < cond.dr2_max:
        return False
    if cond.mass and not cond.mass_min <= pair_mass2(obj_j, obj_k) <= cond.mass_max:
        return False
    return True


def pair_passes(cond, obj_j, obj_k, cuts=None):
    return pair_qualifies(cond, obj_j, obj_k, cuts) and pair_inside(cond, obj_j, obj_k)


def pair_condition(cond, objects, cuts=None):
    return any(pair_passes(cond, objects[j], objects[k], cuts)
               for k in range(len(objects)) for j in range(k))


def conditions(menu, objects, ht=0, mhtx=0, mhty=0):
    """The 28 condition bits of an event's objects and sums."""
    bits = 0
    for k, cut in enumerate(menu.cuts):
        bits |= int(multiplicity(cut, objects)) << k
    for s, cond in enumerate(menu.sums):
        bits |= int(sum_passes(cond, ht, mhtx, mhty)) << (COND_SUM_LSB + s)
    for p, cond in enumerate(menu.pairs):
        bits |= int(pair_condition(cond, objects, menu.cuts)) << (COND_PAIR_LSB + p)
    return bits


def algo_fires(algo, bits):
    true_mask, false_mask = algo.true_mask & COND_MASK, algo.false_mask & COND_MASK
    return bool(true_mask | false_mask) and bits & true_mask == true_mask and not bits & false_mask


def fired_bits(menu, bits):
    return sum(1 << a for a, algo in enumerate(menu.algos) if algo_fires(algo, bits))
