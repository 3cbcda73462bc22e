import math
import random

import numpy as np

from menu.model import kinematics as kin
from menu.model.floatmodel import decide, distance, distance_bound, mass2_float, mass_bound
from menu.model.kinematics import JET, Object, PairCond, dr2, mass2, pair_passes

PAIRS = 10_000


def test_float_values_by_hand():
    assert distance(0, 0) == 0
    assert math.isclose(distance(3, 4), math.sqrt(9 + (2 * math.pi) ** 2))
    assert math.isclose(mass2_float(400, 400, 0, 512), 40000)
    assert math.isclose(mass2_float(400, 400, 0, 256), 20000)
    assert mass2_float(400, 400, 0, 0) == 0
    assert math.isclose(mass2_float(100, 200, 10, 100),
                        2 * 25 * 50 * (math.cosh(10 / 256) - math.cos(2 * math.pi * 100 / 1024)))


def test_bounds_by_hand():
    assert distance_bound(0) == 0.5
    assert math.isclose(distance_bound(512), 0.5 + 0.0084 * 512)
    expected = 2 * (math.sinh(1.5 / 256) * 1.5 / 256 + 0.5 / 4096 + 0.5 / 16384) + 1
    assert math.isclose(mass_bound(4, 4, 0), expected)
    assert mass_bound(0, 100, 2047) == 1


def test_mass_term_within_its_share_of_the_bound_for_every_a_and_m():
    # M2 - M2f is P / 8 times the term error plus the final floor, so the term error alone must
    # stay inside the table part of the bound for every a and m
    a = np.arange(2048)[:, None]
    m = np.arange(513)[None, :]
    cosh = np.array(kin.COSH_TABLE)[a >> 2]
    cosine = np.array([kin.cosine(int(value)) for value in range(513)])[m]
    term = (4 * cosh - cosine) / 16384
    exact = np.cosh(a / 256) - np.cos(2 * np.pi * m / 1024)
    allowed = np.sinh((a + 1.5) / 256) * 1.5 / 256 + 0.5 / 4096 + 0.5 / 16384
    assert np.all(np.abs(term - exact) <= allowed)


def random_object(rng):
    pt = min(int(math.exp(rng.uniform(0, math.log(0xFFFF)))), 0xFFFE)
    if rng.random() < 0.02:
        pt = 0xFFFF
    eta = rng.randint(-1024, 1023)
    if rng.random() < 0.5:
        eta = rng.randint(-200, 200)
    return Object(JET, pt, eta, rng.randint(0, 1023), cuts=1)


def random_condition(rng, fixed_dr2, fixed_mass):
    """Windows with edges drawn near the pair's own values, so that every outcome is met."""
    cond = PairCond(0, 0, deta=rng.random() < 0.3, dphi=rng.random() < 0.3,
                    distance=rng.random() < 0.7, mass=rng.random() < 0.7)
    cond.deta_min, cond.deta_max = sorted(rng.randint(0, 2047) for _ in range(2))
    cond.dphi_min, cond.dphi_max = sorted(rng.randint(0, 512) for _ in range(2))
    near = [max(0, min(0x1FFFF, int(fixed_dr2 * rng.uniform(0.8, 1.2)) + rng.randint(-40, 40)))
            for _ in range(2)]
    cond.dr2_min, cond.dr2_max = sorted(near)
    if rng.random() < 0.2:
        cond.dr2_min = 0
    near = [max(0, min(0xFFFFFFFF, int(fixed_mass * rng.uniform(0.9, 1.1)) + rng.randint(-5, 5)))
            for _ in range(2)]
    cond.mass_min, cond.mass_max = sorted(near)
    return cond


def test_fixed_against_float_on_random_pairs():
    rng = random.Random(2024)
    agreed = undecided = passing = 0
    for _ in range(PAIRS):
        one, two = random_object(rng), random_object(rng)
        a = kin.delta_eta(one.eta, two.eta)
        m = kin.delta_phi(one.phi, two.phi)
        fixed_dr2 = dr2(one.eta, one.phi, two.eta, two.phi)
        fixed_mass = mass2(one.pt, one.eta, one.phi, two.pt, two.eta, two.phi)

        # Quantization bounds
        b = min((25 * m + 8) >> 4, 256)
        if a < 256 and b < 256:
            assert abs(math.sqrt(fixed_dr2) - distance(a, m)) <= distance_bound(m)
        else:
            assert fixed_dr2 >= 65536
        if 0xFFFF in (one.pt, two.pt):
            assert fixed_mass == 0xFFFFFFFF
        elif fixed_mass < 0xFFFFFFFF:
            assert abs(fixed_mass - mass2_float(one.pt, two.pt, a, m)) <= mass_bound(one.pt,
                                                                                 two.pt, a)

        # Decisions outside the bounds
        cond = random_condition(rng, fixed_dr2, fixed_mass)
        decision = decide(cond, one, two)
        if decision.must_agree:
            assert pair_passes(cond, one, two) == decision.passes, (cond, one, two, decision)
            agreed += 1
            passing += decision.passes
        else:
            undecided += 1
    assert agreed > PAIRS // 4 and undecided > PAIRS // 10 and passing > PAIRS // 20


def test_decide_cases():
    one, two = Object(JET, 400, 0, 0, cuts=1), Object(JET, 400, 0, 512, cuts=1)
    # Not qualifying: both models refuse
    decision = decide(PairCond(1, 1, mass=True, mass_max=1), one, two)
    assert decision.must_agree and not decision.passes
    # Mass 40000 in both models
    decision = decide(PairCond(0, 0, mass=True, mass_min=39000, mass_max=41000), one, two)
    assert decision.must_agree and decision.passes and math.isclose(decision.mass2, 40000)
    decision = decide(PairCond(0, 0, mass=True, mass_min=39999, mass_max=41000), one, two)
    assert not decision.must_agree and decision.undecided == ("mass",)
    # Saturated pt has no mass bound
    saturated = Object(JET, 0xFFFF, 0, 0, cuts=1)
    assert decide(PairCond(0, 0, mass=True, mass_max=5), saturated, two).undecided == ("mass",)
    # Distance: b saturates at m = 512, so there is no bound
    assert decide(PairCond(0, 0, distance=True, dr2_max=10), one, two).undecided == ("distance",)
    near = Object(JET, 400, 30, 40, cuts=1)
    decision = decide(PairCond(0, 0, distance=True, dr2_min=0, dr2_max=40 * 40), one, near)
    assert decision.must_agree and not decision.passes
    assert math.isclose(decision.distance, math.hypot(30, math.pi / 2 * 40))
    decision = decide(PairCond(0, 0, distance=True, dr2_min=0, dr2_max=80 * 80), one, near)
    assert decision.must_agree and decision.passes
    decision = decide(PairCond(0, 0, distance=True, dr2_min=69 * 69, dr2_max=80 * 80), one, near)
    assert not decision.must_agree
    # Delta eta and delta phi windows are exact
    decision = decide(PairCond(0, 0, deta=True, deta_min=30, deta_max=30, dphi=True,
                               dphi_min=40, dphi_max=40), one, near)
    assert decision.must_agree and decision.passes
