import math
from dataclasses import dataclass, field

import numpy as np

from .reference import CHARGED_PIDS, NEUTRAL_PIDS, TAU_SEED_PIDS, find_jets, find_taus, inside

HALF_PI = math.pi / 2
BOUND_OFFSET = 0.5
BOUND_SLOPE = 0.0084


def _arrays(cells):
    eta = np.array([c.eta for c in cells], dtype=float)
    phi = np.array([c.phi for c in cells], dtype=np.int64)
    pt = np.array([c.pt for c in cells], dtype=float)
    pid = np.array([c.pid for c in cells], dtype=np.int64)
    return eta, phi, pt, pid


def phi_steps(phi, phi_seed):
    """Signed phi difference in 2 pi / 1024 steps, -512 to 511."""
    dphi = (np.asarray(phi, dtype=np.int64) - phi_seed) % 1024
    return np.where(dphi >= 512, dphi - 1024, dphi)


def exact_distance2(eta, phi, eta_seed, phi_seed):
    """Squared distance in (1/256)^2 eta units with the phi step scaled by pi/2 exactly."""
    deta = np.asarray(eta, dtype=float) - eta_seed
    return deta ** 2 + (HALF_PI * phi_steps(phi, phi_seed)) ** 2


def quantization_bound(m):
    """Largest distance from the cone edge, in 1/256 units, at which the fixed rule may differ."""
    return BOUND_OFFSET + BOUND_SLOPE * np.asarray(m, dtype=float)


# FREE-RUNNING SEARCH

def search(cells, registers):
    """Float jets and taus in seed order, with unrounded and unsaturated sums."""
    eta, phi, pt, pid = _arrays(cells)
    count = len(cells)

    jets = []
    clustered = np.zeros(count, dtype=bool)
    while len(jets) < registers.jet_limit:
        candidates = np.flatnonzero(~clustered & (pt >= registers.jet_seed_pt))
        if not len(candidates):
            break
        seed = int(candidates[0])
        inside = exact_distance2(eta, phi, eta[seed], phi[seed]) < registers.jet_radius2
        members = ~clustered & inside
        members[seed] = True
        clustered |= members
        jets.append({"seed": seed, "members": np.flatnonzero(members).tolist(),
                     "pt": float(pt[members].sum())})

    taus = []
    in_tau = np.zeros(count, dtype=bool)
    seedable = np.isin(pid, TAU_SEED_PIDS)
    while len(taus) < registers.tau_limit:
        candidates = np.flatnonzero(~in_tau & seedable & (pt >= registers.tau_seed_pt))
        if not len(candidates):
            break
        seed = int(candidates[0])
        d2 = exact_distance2(eta, phi, eta[seed], phi[seed])
        signal = ~in_tau & (d2 < registers.tau_signal_radius2)
        signal[seed] = True
        isolation = (d2 < registers.tau_isolation_radius2) & ~signal
        in_tau |= signal
        taus.append({"seed": seed, "signal": np.flatnonzero(signal).tolist(),
                     "isolation": np.flatnonzero(isolation).tolist(),
                     "pt": float(pt[signal].sum()), "isolation_pt": float(pt[isolation].sum()),
                     "charged": int(np.isin(pid[signal], CHARGED_PIDS).sum()),
                     "neutral": int(np.isin(pid[signal], NEUTRAL_PIDS).sum())})
    return jets, taus


# COMPARISON WITH THE FIXED SEARCH

@dataclass
class Comparison:
    differences: list = field(default_factory=list)   # every membership decision that differs
    jet_pt_differences: list = field(default_factory=list)
    decisions: int = 0

    @property
    def outside_bound(self):
        return [d for d in self.differences if not d["within"]]

    @property
    def largest_jet_pt_difference(self):
        return max((abs(d) for d in self.jet_pt_differences), default=0.0)

    def worst(self, count=5):
        """Differences closest to breaking the bound first."""
        return sorted(self.differences, key=lambda d: d["margin"])[:count]


def _decisions(comparison, search_name, iteration, cells, seed, indices, fixed_inside, radius2):
    if not len(indices):
        return np.zeros(0, dtype=bool)
    eta, phi, _, _ = _arrays([cells[n] for n in indices])
    d2 = exact_distance2(eta, phi, cells[seed].eta, cells[seed].phi)
    float_inside = d2 < radius2
    comparison.decisions += len(indices)
    m = np.abs(phi_steps(phi, cells[seed].phi))
    for k in np.flatnonzero(float_inside != fixed_inside):
        distance = math.sqrt(d2[k])
        bound = float(quantization_bound(m[k]))
        gap = abs(distance - math.sqrt(radius2))
        comparison.differences.append({
            "search": search_name, "iteration": iteration, "seed": seed, "cell": int(indices[k]),
            "deta": cells[int(indices[k])].eta - cells[seed].eta, "dphi": int(m[k]),
            "radius2": radius2, "distance": distance, "gap": gap, "bound": bound,
            "margin": bound - gap, "within": gap <= bound,
            "fixed_inside": bool(fixed_inside[k]), "float_inside": bool(float_inside[k]),
        })
    return float_inside


def compare(cells, registers, jets=None, taus=None):
    """Checks the fixed search against float distances one iteration at a time.

    Each float iteration starts from the fixed seed and the fixed set of candidates still free, so
    a difference never cascades into later iterations. jets and taus default to a fresh fixed
    search of the cells."""
    if jets is None:
        jets = find_jets(cells, registers)
    if taus is None:
        taus = find_taus(cells, registers)
    comparison = Comparison()

    for iteration, jet in enumerate(jets):
        seed = jet["seed"]
        others = [n for n in jet["available"] if n != seed]
        fixed = np.array([n in jet["members"] for n in others], dtype=bool)
        float_inside = _decisions(comparison, "jet", iteration, cells, seed, others, fixed,
                                  registers.jet_radius2)
        float_pt = cells[seed].pt + sum(cells[n].pt for n, keep in zip(others, float_inside) if keep)
        comparison.jet_pt_differences.append(float_pt - jet["sum"])

    for iteration, tau in enumerate(taus):
        seed = tau["seed"]
        others = [n for n in tau["available"] if n != seed]
        fixed = np.array([n in tau["signal"] for n in others], dtype=bool)
        _decisions(comparison, "tau signal", iteration, cells, seed, others, fixed,
                   registers.tau_signal_radius2)

        # Isolation is judged on the radius alone, since signal members are left out of it after
        everyone = [n for n in range(len(cells)) if n != seed]
        radius2 = registers.tau_isolation_radius2
        fixed = np.array([inside(cells[n], cells[seed], radius2) for n in everyone], dtype=bool)
        _decisions(comparison, "tau isolation", iteration, cells, seed, everyone, fixed, radius2)
    return comparison
