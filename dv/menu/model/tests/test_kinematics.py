import math

import pytest

from menu.model import kinematics as kin
from menu.model.kinematics import (JET, TAU, Algo, Cut, Menu, Object, PairCond, SumCond, algo_fires,
                                   conditions, cosine, cut_passes, delta_eta, delta_phi, dr2, mass2,
                                   mass_term, pair_condition, pair_passes, pair_qualifies)


# TABLES

def test_table_ends_and_sizes():
    assert len(kin.COSH_TABLE) == 512 and len(kin.SINE_TABLE) == 257
    assert kin.COSH_TABLE[0] == 4096
    assert kin.COSH_TABLE[511] == 6_045_674
    assert max(kin.COSH_TABLE).bit_length() == 23
    assert kin.SINE_TABLE[0] == 0 and kin.SINE_TABLE[256] == 16384
    assert kin.SINE_TABLE[128] == 11585                  # 16384 / sqrt(2) = 11585.2


def test_tables_follow_their_rule():
    for i, value in enumerate(kin.COSH_TABLE):
        assert abs(value - 4096 * math.cosh((4 * i + 1.5) / 256)) <= 0.5
    for j, value in enumerate(kin.SINE_TABLE):
        assert abs(value - 16384 * math.sin(2 * math.pi * j / 1024)) <= 0.5


def test_cosine_at_the_quarter_points():
    assert cosine(0) == 16384
    assert cosine(256) == 0
    assert cosine(512) == -16384
    assert cosine(100) == kin.SINE_TABLE[156] == 13395
    assert cosine(300) == -kin.SINE_TABLE[44]
    with pytest.raises(ValueError):
        cosine(513)


# DIFFERENCES AND DISTANCE

@pytest.mark.parametrize("phi1,phi2,m", [(0, 0, 0), (0, 1023, 1), (1023, 0, 1), (512, 0, 512),
                                         (0, 512, 512), (100, 611, 511), (100, 613, 511),
                                         (300, 44, 256)])
def test_delta_phi_wraps(phi1, phi2, m):
    assert delta_phi(phi1, phi2) == m


def test_delta_eta_range():
    assert delta_eta(1023, -1024) == 2047
    assert delta_eta(-5, 5) == 10


@pytest.mark.parametrize("eta1,phi1,eta2,phi2,expected", [
    (0, 0, 3, 4, 45),                                     # b = (100 + 8) >> 4 = 6
    (0, 0, 255, 0, 65025),
    (0, 0, 256, 0, 65536),                                # a saturated
    (1023, 0, -1024, 0, 65536),
    (0, 0, 0, 164, 65536),                                # b = 4108 >> 4 = 256
    (0, 0, 0, 163, 255 * 255),                            # b = 4083 >> 4 = 255
    (0, 0, 0, 512, 65536),
    (0, 0, 256, 512, 131071),                             # both saturated
    (-700, 1000, 700, 200, 131071),
])
def test_dr2(eta1, phi1, eta2, phi2, expected):
    assert dr2(eta1, phi1, eta2, phi2) == expected


# MASS

def test_mass_of_hand_computed_pairs():
    # Back to back at 100 GeV each: T = 4 x 4096 + 16384, 2 x 100 x 100 x 2 GeV^2
    assert mass_term(0, 512) == 32768
    assert mass2(400, 0, 0, 400, 0, 512) == 40000
    # Collinear: T = 0
    assert mass2(400, 17, 3, 400, 17, 3) == 0
    # At right angles: T = 16384, so 20000 GeV^2
    assert mass2(400, 0, 0, 400, 0, 256) == 20000
    # a = 10 (C[2] = 4099), m = 100 (K = 13395): T = 3001, 20000 x 3001 >> 17
    assert mass_term(10, 100) == 3001
    assert mass2(100, 5, 0, 200, -5, 100) == 457
    # a = 256 (C[64] = 6349), m = 30 (K = 16107): T = 9289, 960000 x 9289 >> 17
    assert kin.COSH_TABLE[64] == 6349 and cosine(30) == 16107
    assert mass2(800, 300, 10, 1200, 44, 40) == 68034


def test_mass_table_index_serves_four_values():
    assert [mass_term(a, 0) for a in range(4, 8)] == [4 * kin.COSH_TABLE[1] - 16384] * 4


def test_mass_saturation():
    assert mass2(0xFFFF, 0, 0, 0xFFFF, 0, 0) == 0xFFFFFFFF           # saturated pt, T = 0
    assert mass2(0xFFFF, 0, 0, 0, 0, 0) == 0xFFFFFFFF
    assert mass2(1, 0, 0, 0xFFFF, 0, 0) == 0xFFFFFFFF
    assert mass2(0xFFFE, 1023, 0, 0xFFFE, -1024, 0) == 0xFFFFFFFF    # product above 32 bits
    assert mass2(0, 1023, 0, 0xFFFE, -1024, 512) == 0
    # Largest term: 4 x 6045674 + 16384, so the product saturates from a modest pt
    term = mass_term(2047, 512)
    assert term == 24_199_080 and term.bit_length() == 25
    pt = math.isqrt(((0xFFFFFFFF + 1) << 17) // term) + 1
    assert mass2(pt, 1023, 0, pt, -1024, 512) == 0xFFFFFFFF
    assert mass2(pt - 2, 1023, 0, pt - 2, -1024, 512) < 0xFFFFFFFF


# CUTS

def test_cut_rules():
    cut = Cut(JET, pt_min=40, eta_max=300, quality_mask=0x0F, quality_value=0x05)
    assert cut_passes(cut, Object(JET, 40, -300, 0, 0x35))
    assert not cut_passes(cut, Object(TAU, 40, -300, 0, 0x35))
    assert not cut_passes(cut, Object(JET, 39, 0, 0, 0x05))
    assert not cut_passes(cut, Object(JET, 40, 301, 0, 0x05))
    assert not cut_passes(cut, Object(JET, 40, 0, 0, 0x04))
    assert cut_passes(Cut(TAU, 0xFFFF, 1024), Object(TAU, 0xFFFF, -1024, 0))
    assert not cut_passes(Cut(TAU, 0, 1023), Object(TAU, 5, -1024, 0))


def test_multiplicity_limits():
    menu = Menu()
    menu.cuts[0] = Cut(JET, multiplicity=0)
    menu.cuts[1] = Cut(JET, multiplicity=2, eta_max=1024)
    menu.cuts[2] = Cut(JET, multiplicity=21, eta_max=1024)
    menu.cuts[3] = Cut(TAU, multiplicity=1, eta_max=1024)
    objects = [Object(JET, 10, 0, 0)] * 20
    bits = conditions(menu, objects)
    assert bits & 0xF == 0b0011
    assert conditions(menu, []) & 0xF == 0b0001


# SUMS

def test_sum_conditions():
    menu = Menu()
    menu.sums = [SumCond(False, 1000), SumCond(True, 500), SumCond(True, 0), SumCond(False, 0)]
    assert conditions(menu, [], 999, 300, 400) >> 16 == 0b1110        # MHT exactly 500
    assert conditions(menu, [], 1000, 300, -399) >> 16 == 0b1101
    assert conditions(menu, [], 0, -(1 << 19), -(1 << 19)) >> 16 == 0b1110


# PAIRS

def tagged(obj, *cuts):
    return Object(obj.object_type, obj.pt, obj.eta, obj.phi, obj.quality,
                  sum(1 << k for k in cuts))


def test_pair_qualifies_in_either_order():
    cond = PairCond(cut_a=2, cut_b=5)
    one, two = tagged(Object(JET, 1, 0, 0), 2), tagged(Object(TAU, 1, 0, 0), 5)
    assert pair_qualifies(cond, one, two) and pair_qualifies(cond, two, one)
    assert not pair_qualifies(cond, one, one)
    same = PairCond(cut_a=2, cut_b=2)
    assert pair_qualifies(same, one, one) and not pair_qualifies(same, one, two)


def test_pair_windows_and_edges():
    one, two = tagged(Object(JET, 400, 0, 0), 0), tagged(Object(JET, 400, 3, 516), 0)
    # a = 3, m = 508, b = 256, dR2 = 9 + 65536, M2 = 40000 - a little
    assert dr2(0, 0, 3, 516) == 65545
    base = PairCond(0, 0)
    assert pair_passes(base, one, two)
    assert pair_passes(PairCond(0, 0, deta=True, deta_min=3, deta_max=3), one, two)
    assert not pair_passes(PairCond(0, 0, deta=True, deta_min=4, deta_max=9), one, two)
    assert pair_passes(PairCond(0, 0, dphi=True, dphi_min=508, dphi_max=508), one, two)
    assert pair_passes(PairCond(0, 0, distance=True, dr2_min=65545, dr2_max=65546), one, two)
    assert not pair_passes(PairCond(0, 0, distance=True, dr2_min=0, dr2_max=65545), one, two)
    mass = mass2(400, 0, 0, 400, 3, 516)
    assert pair_passes(PairCond(0, 0, mass=True, mass_min=mass, mass_max=mass), one, two)
    assert not pair_passes(PairCond(0, 0, mass=True, mass_min=mass + 1, mass_max=0xFFFFFFFF),
                           one, two)
    # Disabled windows are ignored whatever they hold
    assert pair_passes(PairCond(0, 0, deta_min=9, dr2_max=0, mass_min=1 << 31), one, two)


def test_pair_condition_takes_every_pair():
    cuts = [Cut(JET, eta_max=1024), Cut(TAU, eta_max=1024)] + [Cut()] * 14
    objects = [Object(JET, 10, 0, 0), Object(JET, 10, 0, 0), Object(TAU, 10, 100, 0)]
    near = PairCond(0, 1, deta=True, deta_min=0, deta_max=50)
    far = PairCond(0, 1, deta=True, deta_min=100, deta_max=100)
    assert not pair_condition(near, objects, cuts)
    assert pair_condition(far, objects, cuts)
    assert not pair_condition(far, objects[:2], cuts)
    assert pair_condition(PairCond(0, 0), objects[:2], cuts)
    assert not pair_condition(PairCond(0, 0), objects[:1], cuts)


# ALGORITHMS

def test_algorithm_masks():
    assert not algo_fires(Algo(), 0xFFFFFFF)
    assert algo_fires(Algo(true_mask=0b101), 0b111)
    assert not algo_fires(Algo(true_mask=0b101), 0b011)
    assert algo_fires(Algo(false_mask=1 << 27), 0)
    assert not algo_fires(Algo(true_mask=1, false_mask=1), 1)
    assert not algo_fires(Algo(true_mask=1, false_mask=1), 0)


# REGISTER ENCODINGS

def test_register_encodings_round_trip():
    cut = Cut(TAU, 0x1234, 1024, 0xA5, 0x5A, 21)
    assert cut.to_registers(3) == [(0x130, 0x5AA51501), (0x134, 0x1234), (0x138, 0x400)]
    assert Cut.from_registers(*cut.register_values()) == cut
    pair = PairCond(7, 12, True, False, True, True, 2047, 4095, 3, 512, 0x1FFFF, 17, 1, 0xFFFFFFFF)
    assert pair.to_registers(2)[0] == (0x240, 0xDC7)
    assert [value for _, value in pair.to_registers(2)[1:]] == [
        0x0FFF07FF, 0x02000003, 0x1FFFF, 17, 1, 0xFFFFFFFF]
    assert [address for address, _ in pair.to_registers(7)] == list(range(0x2E0, 0x2FC, 4))
    assert PairCond.from_registers(*pair.register_values()) == pair
    assert SumCond(True, 0xFFFFF).to_registers(3) == [(0x04C, 0x800FFFFF)]
    algo = Algo(0xFFFFFFFF, 3, 0x1FFFFFF)
    assert algo.to_registers(31) == [(0x3F8, 0x0FFFFFFF), (0x3FC, 3), (0x47C, 0xFFFFFF)]
    assert cut.to_registers() == [("CUT_CTRL", 0x5AA51501), ("CUT_PT", 0x1234), ("CUT_ETA", 0x400)]
    assert [name for name, _ in pair.to_registers()][-1] == "PAIR_MASS_MAX"
    assert SumCond(False, 3).to_registers() == [("SUM", 3)]
    assert [name for name, _ in algo.to_registers()] == ["ALGO_TRUE", "ALGO_FALSE", "PRESCALE"]
    menu = Menu(final_mask=5, veto_mask=1 << 31)
    menu.cuts[15] = cut
    menu.pairs[2] = pair
    menu.algos[4] = Algo(1, 2, 3)
    writes = menu.to_registers()
    assert len(writes) == 2 + 4 + 48 + 56 + 64 + 32
    assert Menu.from_registers(dict(writes)) == menu
