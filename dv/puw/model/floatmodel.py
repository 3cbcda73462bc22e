import math
from dataclasses import dataclass, field

import numpy as np

from cone.model.floatmodel import exact_distance2, phi_steps, quantization_bound

from .arithmetic import BIN_PT_MAX, BINS, CENTRAL, Lane, Registers, bin_centre, hist_bin, region
from .words import to_signed

X_LIMIT = 8.0
TARGET_FRACTION = 0.999


# ONE NEUTRAL

def float_weigh_neutral(lanes, index, registers):
    """Real-number weight of the neutral in lane index, with the fixed model's neighbours."""
    neutral = lanes[index]
    region_name = region(neutral.eta, registers.region_edge)
    a0, a, p0, b, _ = registers.region(region_name)
    if region_name == CENTRAL:
        candidates = [j for j, lane in enumerate(lanes) if lane.charged and lane.associated]
    else:
        candidates = [j for j in range(len(lanes)) if j != index]

    # Annulus on the exact distance
    eta = np.array([lanes[j].eta for j in candidates], dtype=float)
    phi = np.array([lanes[j].phi for j in candidates], dtype=np.int64)
    pt = np.array([lanes[j].pt for j in candidates], dtype=float)
    distance = np.sqrt(exact_distance2(eta, phi, neutral.eta, neutral.phi)) / 256
    inner = math.sqrt(registers.rmin2) / 256
    outer = math.sqrt(registers.r02) / 256
    inside = (distance >= inner) & (distance < outer)

    # Activity, alpha and weight
    with np.errstate(divide="ignore"):
        g = np.where(distance > 0, np.minimum(255.0, 8 / distance), 255.0)
    activity = float((pt[inside] * g[inside]).sum())
    alpha = math.log2(activity) if activity > 0 else 0.0
    x = (to_signed(a, 16) / 256) * (alpha - a0 / 64) + (to_signed(b, 16) / 4096) * (neutral.pt - p0)
    x = min(X_LIMIT, max(-X_LIMIT, x))
    w = 128 / (1 + math.exp(-x))
    return {"region": region_name, "annulus": tuple(int(candidates[k]) for k in np.flatnonzero(inside)),
            "activity": activity, "alpha": alpha, "x": x, "w": w, "pt": neutral.pt * w / 128}


# VERTEX

def float_vertex(charged):
    """(found, bin, z) from (z0, pt) pairs with a float histogram of the same bins."""
    bins = np.zeros(BINS)
    for z0, pt in charged:
        bins[hist_bin(z0)] += min(float(pt), BIN_PT_MAX)
    if not bins.any():
        return False, 0, 0.0
    sums = np.convolve(bins, np.ones(3), mode="same")
    index = max(range(BINS), key=lambda i: (sums[i], bins[i], -i))
    return True, index, float(bin_centre(index))


# COMPARISON WITH THE FIXED MODEL

@dataclass
class Comparison:
    neutrals: list = field(default_factory=list)      # one entry per neutral
    vertex_mismatches: list = field(default_factory=list)
    association_mismatches: list = field(default_factory=list)

    @property
    def same_annulus(self):
        return [n for n in self.neutrals if not n["differing"]]

    @property
    def differing_annulus(self):
        return [n for n in self.neutrals if n["differing"]]

    @property
    def outside_weight_bound(self):
        return [n for n in self.same_annulus if not n["within"]]

    @property
    def outside_distance_band(self):
        return [n for n in self.differing_annulus if not n["in_band"]]

    @property
    def fraction(self):
        """Share of neutrals within the weight bound or with every differing neighbour in the band."""
        if not self.neutrals:
            return None
        good = sum(1 for n in self.neutrals if n["differing"] and n["in_band"]
                   or not n["differing"] and n["within"])
        return good / len(self.neutrals)

    @property
    def meets_target(self):
        return self.fraction is not None and self.fraction >= TARGET_FRACTION

    def worst(self, count=10):
        """Neutrals with the same annulus, closest to the weight bound or past it first."""
        return sorted(self.same_annulus, key=lambda n: n["margin"])[:count]

    def report(self, count=10):
        lines = [f"neutrals {len(self.neutrals)}, same annulus {len(self.same_annulus)}, "
                 f"outside the weight bound {len(self.outside_weight_bound)}, "
                 f"differing annulus {len(self.differing_annulus)}, "
                 f"outside the distance band {len(self.outside_distance_band)}, "
                 f"fraction {self.fraction}, vertex mismatches {len(self.vertex_mismatches)}, "
                 f"association mismatches {len(self.association_mismatches)}"]
        lines.append("event  neutral  w  w_float  difference  bound")
        for n in self.worst(count):
            lines.append(f"{n['event']}  {n['neutral']}  {n['w']}  {n['w_float']:.3f}  "
                         f"{n['difference']:+.3f}  {n['bound']:.3f}")
        for n in self.outside_distance_band[:count]:
            lines.append(f"event {n['event']} neutral {n['neutral']}: neighbours "
                         f"{[d['lane'] for d in n['neighbours'] if not d['in_band']]} "
                         "differ outside the distance band")
        return "\n".join(lines)


def _differing_neighbour(lanes, index, lane_index, registers, fixed_inside):
    neutral, other = lanes[index], lanes[lane_index]
    distance = math.sqrt(float(exact_distance2(other.eta, other.phi, neutral.eta, neutral.phi)))
    m = int(abs(phi_steps(other.phi, neutral.phi)))
    gap = min(abs(distance - math.sqrt(registers.rmin2)), abs(distance - math.sqrt(registers.r02)))
    band = float(quantization_bound(m))
    return {"lane": lane_index, "distance": distance, "dphi": m, "gap": gap, "band": band,
            "in_band": gap <= band, "fixed_inside": fixed_inside}


def compare_event(comparison, number, event):
    """Adds one decided event of the reference model to the comparison."""
    registers = event.registers or Registers()
    used = event.candidates

    # Vertex and association
    charged = [(c["z0"], c["pt"]) for c in used if c["charged"]]
    found, index, z = float_vertex(charged)
    if (found, index) != (event.vertex.found, event.vertex.bin) or found and z != event.vertex.z:
        comparison.vertex_mismatches.append({"event": number, "fixed": tuple(event.vertex),
                                             "float": (found, index, z)})
    for position, c in enumerate(used):
        if c["charged"]:
            float_associated = found and abs(c["z0"] - z) <= registers.vertex_window
            if float_associated != c["associated"]:
                comparison.association_mismatches.append({"event": number, "lane": position})

    # Neutrals
    lanes = [_lane_of(c) for c in used]
    for position, c in enumerate(used):
        if c["charged"]:
            continue
        fixed = c["weight"]
        real = float_weigh_neutral(lanes, position, registers)
        _, a, _, _, _ = registers.region(fixed.region)
        bound = 1 + 8 * abs(to_signed(a, 16) / 256)
        difference = fixed.w - real["w"]
        fixed_set, float_set = set(fixed.annulus), set(real["annulus"])
        neighbours = [_differing_neighbour(lanes, position, j, registers, j in fixed_set)
                      for j in sorted(fixed_set ^ float_set)]
        comparison.neutrals.append({
            "event": number, "neutral": position, "region": fixed.region, "pt": c["pt"],
            "w": fixed.w, "w_float": real["w"], "difference": difference, "bound": bound,
            "margin": bound - abs(difference), "within": abs(difference) <= bound,
            "alpha": fixed.alpha, "alpha_float": real["alpha"], "x": fixed.x, "x_float": real["x"],
            "q": fixed.q, "pt_float": real["pt"],
            "differing": bool(neighbours), "neighbours": neighbours,
            "in_band": all(d["in_band"] for d in neighbours),
        })


def _lane_of(candidate):
    return Lane(candidate["eta"], candidate["phi"], candidate["pt"], candidate["charged"],
                candidate["associated"])


def compare(events):
    """Compares every decided event (reference model Events) with the float model."""
    comparison = Comparison()
    for number, event in enumerate(events):
        compare_event(comparison, number, event)
    return comparison
