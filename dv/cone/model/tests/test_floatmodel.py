import math
import random

import numpy as np
import pytest

from cone.model import floatmodel
from cone.model import reference as ref
from cone.model.reference import Registers


def random_cells(rng, count, centres=3, spread=40):
    points = [(rng.randint(-400, 400), rng.randrange(1024)) for _ in range(centres)]
    candidates = []
    for _ in range(count):
        eta, phi = rng.choice(points)
        candidates.append((int(2 ** rng.uniform(0, 10)), eta + rng.randint(-spread, spread),
                           (phi + rng.randint(-spread, spread)) % 1024, rng.randrange(5)))
    return ref.sorted_cells(candidates)


def random_registers(rng):
    return Registers(jet_radius2=rng.choice([0, 656, 2621, 10486, 23593, 65535, rng.randrange(0x10000)]),
                     jet_seed_pt=rng.choice([0, 8, 40]), jet_limit=rng.randint(1, 16),
                     tau_signal_radius2=rng.choice([0, 164, 656, rng.randrange(4000)]),
                     tau_isolation_radius2=rng.choice([2621, 10486, rng.randrange(0x10000)]),
                     tau_seed_pt=rng.choice([0, 8, 20]), tau_limit=rng.randint(1, 8))


def test_bound_holds_for_every_offset_and_radius():
    # For each offset the worst radius is the far end of the interval over which the two rules differ
    a = np.arange(257, dtype=np.int64)[:, None]
    m = np.arange(513, dtype=np.int64)[None, :]
    fixed = np.array([[ref.distance2(int(x), int(y), 0, 0) for y in range(513)] for x in range(257)])
    exact = a ** 2 + (math.pi / 2 * m) ** 2

    low = fixed + 1
    fixed_in_only = (fixed < exact) & (low <= np.minimum(np.floor(exact), 0xFFFF))
    gap_in = np.where(fixed_in_only, np.sqrt(exact) - np.sqrt(low), 0.0)
    high = np.minimum(fixed, 0xFFFF)
    float_in_only = (fixed > exact) & (high > exact)
    gap_out = np.where(float_in_only, np.sqrt(high) - np.sqrt(exact), 0.0)

    gap = np.maximum(gap_in, gap_out)
    assert (gap <= floatmodel.quantization_bound(m)).all()
    assert gap.max() <= 1.9
    assert not (fixed_in_only | float_in_only)[:, 164:].any()


def test_exact_distance():
    assert floatmodel.exact_distance2(3, 0, 0, 0) == 9
    assert floatmodel.exact_distance2(0, 1023, 0, 0) == pytest.approx((math.pi / 2) ** 2)
    assert floatmodel.exact_distance2(0, 0, 0, 512) == pytest.approx((256 * math.pi) ** 2)


def test_free_search_matches_far_apart_candidates():
    cells = ref.sorted_cells([(100, 0, 0, 0), (50, 10, 5, 3), (40, 200, 0, 1), (30, 0, 300, 0)])
    jets, taus = floatmodel.search(cells, Registers())
    fixed_jets, fixed_taus = ref.search(cells, Registers())
    assert [j["members"] for j in jets] == [j["members"] for j in fixed_jets]
    assert [t["signal"] for t in taus] == [t["signal"] for t in fixed_taus]
    assert [t["isolation"] for t in taus] == [t["isolation"] for t in fixed_taus]


@pytest.mark.parametrize("seed", range(4))
def test_fixed_search_within_bound(seed):
    rng = random.Random(seed)
    decisions = differences = 0
    for _ in range(150):
        cells = random_cells(rng, rng.randint(1, 64))
        comparison = floatmodel.compare(cells, random_registers(rng))
        assert comparison.outside_bound == []
        decisions += comparison.decisions
        differences += len(comparison.differences)
    assert decisions > 10000
    assert differences > 0


def test_comparison_flags_a_wrong_radius():
    rng = random.Random(9)
    flagged = 0
    for _ in range(50):
        cells = random_cells(rng, 40)
        registers = Registers(jet_radius2=10486)
        wrong = ref.find_jets(cells, Registers(jet_radius2=9000))
        flagged += len(floatmodel.compare(cells, registers, jets=wrong).outside_bound)
    assert flagged > 0


def test_boundary_candidate_is_reported():
    # dphi 8 gives 12.5 steps, rounded up to 13 by the fixed rule: 169 against 157.9 exact
    cells = ref.sorted_cells([(100, 0, 0, 0), (10, 0, 8, 0)])
    comparison = floatmodel.compare(cells, Registers(jet_radius2=160, tau_signal_radius2=160))
    searches = {d["search"] for d in comparison.differences}
    assert searches == {"jet", "tau signal"}
    assert all(d["within"] and d["float_inside"] and not d["fixed_inside"] for d in comparison.differences)
    assert comparison.largest_jet_pt_difference == 10
