from dataclasses import dataclass

import numpy as np

from .kinematics import (AXIS_MAX, MASS_MAX, PT_SATURATED, delta_eta, delta_phi, pair_mass2,
                         pair_qualifies)

__all__ = ["DISTANCE_SLOPE", "distance", "mass2_float", "distance_bound", "mass_bound",
           "FloatDecision", "decide"]

DISTANCE_SLOPE = 0.0084


def distance(a, m):
    """Float distance in 1/256 eta units."""
    a, m = np.asarray(a, dtype=np.float64), np.asarray(m, dtype=np.float64)
    return np.sqrt(a * a + (np.pi / 2 * m) ** 2)


def mass2_float(pt1, pt2, a, m):
    """Float squared mass in GeV^2 of two massless objects, pt in 0.25 GeV."""
    pt1, pt2 = np.asarray(pt1, dtype=np.float64), np.asarray(pt2, dtype=np.float64)
    a, m = np.asarray(a, dtype=np.float64), np.asarray(m, dtype=np.float64)
    return 2 * (pt1 / 4) * (pt2 / 4) * (np.cosh(a / 256) - np.cos(2 * np.pi * m / 1024))


def distance_bound(m):
    return 0.5 + DISTANCE_SLOPE * np.asarray(m, dtype=np.float64)


def mass_bound(pt1, pt2, a):
    pt1, pt2 = np.asarray(pt1, dtype=np.float64), np.asarray(pt2, dtype=np.float64)
    a = np.asarray(a, dtype=np.float64)
    step = np.sinh((a + 1.5) / 256) * 1.5 / 256
    return 2 * (pt1 / 4) * (pt2 / 4) * (step + 0.5 / 4096 + 0.5 / 16384) + 1


@dataclass
class FloatDecision:
    must_agree: bool                  # every enabled window edge lies outside its bound
    passes: bool                      # the float model's decision
    distance: float
    mass2: float
    undecided: tuple = ()             # windows with an edge inside its bound, or without a bound


def decide(cond, obj_j, obj_k, cuts=None):
    """The float decision of a pair condition for one pair, and whether the fixed decision must
    equal it. Cut bits come from the objects or from cuts, as in pair_qualifies."""
    a = delta_eta(obj_j.eta, obj_k.eta)
    m = delta_phi(obj_j.phi, obj_k.phi)
    d = float(distance(a, m))
    mass = float(mass2_float(obj_j.pt, obj_k.pt, a, m))
    if not pair_qualifies(cond, obj_j, obj_k, cuts):
        return FloatDecision(True, False, d, mass)

    inside = True
    undecided = []
    if cond.deta:
        inside &= cond.deta_min <= a <= cond.deta_max
    if cond.dphi:
        inside &= cond.dphi_min <= m <= cond.dphi_max
    if cond.distance:
        inside &= np.sqrt(cond.dr2_min) <= d < np.sqrt(cond.dr2_max)
        b = min((25 * m + 8) >> 4, AXIS_MAX)
        bounded = a < AXIS_MAX and b < AXIS_MAX
        bound = float(distance_bound(m))
        # A lower edge at zero holds every pair in both models, so it is left out
        edges = [cond.dr2_max] + ([cond.dr2_min] if cond.dr2_min else [])
        if not bounded or any(abs(d - np.sqrt(edge)) <= bound for edge in edges):
            undecided.append("distance")
    if cond.mass:
        inside &= cond.mass_min <= mass <= cond.mass_max
        bounded = (PT_SATURATED not in (obj_j.pt, obj_k.pt)
                   and pair_mass2(obj_j, obj_k) < MASS_MAX)
        bound = float(mass_bound(obj_j.pt, obj_k.pt, a))
        edges = [cond.mass_max] + ([cond.mass_min] if cond.mass_min else [])
        if not bounded or any(abs(mass - edge) <= bound for edge in edges):
            undecided.append("mass")
    return FloatDecision(not undecided, bool(inside), d, mass, tuple(undecided))
