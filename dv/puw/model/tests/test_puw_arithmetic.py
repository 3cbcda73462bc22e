import math
import random

import pytest

from cone.model.reference import distance2 as cone_distance2
from puw.model.arithmetic import (G_TABLE, MANTISSA, NO_VERTEX, SIGMOID, Lane, Registers, alpha,
                                  associated, dr2, g_index, g_value, hist_bin, histogram, region,
                                  vertex_search, weigh_neutral, weighted_pt, x_value)


# HISTOGRAM AND VERTEX

@pytest.mark.parametrize("z0, expected", [(-512, 0), (-497, 0), (-496, 1), (-1, 31), (0, 32),
                                          (15, 32), (16, 33), (511, 63)])
def test_hist_bin(z0, expected):
    assert hist_bin(z0) == expected


def test_histogram_caps_pt_per_candidate():
    bins = histogram([(0, 5000), (3, 10), (-512, 7)])
    assert bins[32] == 1033 and bins[0] == 7 and sum(bins) == 1040
    assert max(histogram([(0, 0xFFFF)] * 64)) == 65472


def test_no_vertex_when_every_bin_is_zero():
    assert vertex_search([0] * 64) == NO_VERTEX
    found, index, z, window_sum = vertex_search([0] * 64)
    assert (found, index, z, window_sum) == (False, 0, 0, 0)


def test_vertex_centre_and_window_sum():
    bins = [0] * 64
    bins[20], bins[21], bins[22] = 3, 10, 4
    assert tuple(vertex_search(bins)) == (True, 21, 16 * 21 - 504, 17)


def test_window_ties_go_to_the_larger_bin_then_the_lowest():
    bins = [0] * 64
    bins[10] = 5                      # W_9, W_10 and W_11 are all 5
    assert tuple(vertex_search(bins)) == (True, 10, 16 * 10 - 504, 5)
    bins = [0] * 64
    bins[5] = bins[40] = 7
    assert vertex_search(bins).bin == 5
    bins = [0] * 64
    bins[20] = bins[21] = 4           # W_20 = W_21 = 8 and H_20 = H_21
    assert vertex_search(bins).bin == 20


def test_vertex_at_the_histogram_ends():
    bins = [0] * 64
    bins[0] = 9
    assert tuple(vertex_search(bins)) == (True, 0, -504, 9)
    bins = [0] * 64
    bins[63] = 9
    bins[62] = 1
    assert tuple(vertex_search(bins)) == (True, 63, 16 * 63 - 504, 10)


def test_association_window_edges():
    bins = [0] * 64
    bins[31] = bins[32] = bins[33] = 1
    vertex = vertex_search(bins)
    assert vertex.z == 8
    assert associated(28, vertex, 20) and associated(-12, vertex, 20)
    assert not associated(29, vertex, 20) and not associated(-13, vertex, 20)
    assert associated(8, vertex, 0) and not associated(9, vertex, 0)
    assert associated(-512, vertex, 1023)
    assert not associated(8, NO_VERTEX, 1023)
    assert not associated(8, None, 1023)
    assert associated(8, 8, 0)


# DISTANCE

@pytest.mark.parametrize("eta_a, phi_a, eta_b, phi_b, expected", [
    (0, 0, 0, 0, 0),
    (0, 0, 3, 0, 9),
    (0, 0, 0, 1, 4),                  # (25 + 8) >> 4 = 2
    (0, 0, 0, 1023, 4),
    (0, 0, 0, 512, 256 * 256),
    (0, 10, 0, 9, 4),
    (-1024, 0, 1023, 0, 65536),
    (-1024, 0, 1023, 512, 131071),
])
def test_dr2(eta_a, phi_a, eta_b, phi_b, expected):
    assert dr2(eta_a, phi_a, eta_b, phi_b) == expected
    assert dr2(eta_b, phi_b, eta_a, phi_a) == expected


def test_dr2_is_the_cone_rule():
    rng = random.Random(3)
    for _ in range(5000):
        eta, eta_j = rng.randint(-1024, 1023), rng.randint(-1024, 1023)
        if rng.random() < 0.5:
            eta_j = max(-1024, min(1023, eta + rng.randint(-300, 300)))
        phi, phi_j = rng.randrange(1024), rng.randrange(1024)
        assert dr2(eta, phi, eta_j, phi_j) == cone_distance2(eta_j, phi_j, eta, phi)


# INVERSE DISTANCE

@pytest.mark.parametrize("distance2, index", [
    (0, 0), (1, 1), (2, 9), (3, 13), (4, 17), (5, 19), (7, 23), (8, 25), (9, 26), (15, 32),
    (16, 33), (64, 49), (72, 50), (131071, 136), (65536, 129)])
def test_g_index(distance2, index):
    assert g_index(distance2) == index


def test_g_table_end_points():
    assert len(G_TABLE) == 137
    assert g_value(0) == 255
    assert all(g_value(d) == 255 for d in range(64))
    assert g_value(131071) == 6
    assert G_TABLE[-1] == 6


def test_g_is_248_at_dr2_64():
    assert g_value(64) == 248


def test_g_table_cells():
    assert G_TABLE[g_index(64)] == round(2048 / math.sqrt(68))
    assert G_TABLE[g_index(5898)] == round(2048 / math.sqrt(4096 * (1 + 3.5 / 8)))
    reachable = sorted({g_index(d) for d in range(131072)})
    assert reachable[0] == 0 and reachable[-1] == 136
    values = [G_TABLE[k] for k in reachable]
    assert values == sorted(values, reverse=True)


def test_g_within_its_error_of_eight_over_delta_r():
    for distance2 in range(65, 131072, 7):
        exact = 2048 / math.sqrt(distance2)
        assert abs(g_value(distance2) / exact - 1) <= 0.031 + 0.5 / exact + 1e-9


# ACTIVITY

def test_mantissa_end_points():
    assert len(MANTISSA) == 64
    assert MANTISSA[0] == 0 and MANTISSA[63] == 63
    assert MANTISSA[32] == 37
    assert list(MANTISSA) == sorted(MANTISSA)


@pytest.mark.parametrize("activity, expected", [
    (0, 0), (1, 0), (2, 64), (3, 64 + 37), (64, 384), (65, 385), (127, 384 + 63),
    ((1 << 31) - 1, 1983)])
def test_alpha(activity, expected):
    assert alpha(activity) == expected


def test_alpha_near_log2():
    rng = random.Random(4)
    for _ in range(2000):
        activity = rng.randrange(64, 1 << 31)
        assert abs(alpha(activity) / 64 - math.log2(activity)) <= 0.03


# WEIGHT

def test_x_rounds_half_up():
    # a = 1 and b = 0 make T = alpha - a0
    assert x_value(256, 0, 0, 1, 0, 0) == 1
    assert x_value(255, 0, 0, 1, 0, 0) == 0
    assert x_value(0, 0, 256, 1, 0, 0) == 0
    assert x_value(0, 0, 257, 1, 0, 0) == -1
    assert x_value(768, 0, 0, 1, 0, 0) == 2
    assert x_value(0, 0, 768, 1, 0, 0) == -1


def test_x_clamps():
    assert x_value(1983, 0, 0, 0x7FFF, 0, 0) == 255
    assert x_value(0, 0, 2047, 0x7FFF, 0, 0) == -256
    assert x_value(0, 0, 2047, 0x8000, 0, 0) == 255
    assert x_value(0, 0xFFFF, 0, 0, 0, 0x8000) == -256


def test_x_signed_fields_as_written_or_signed():
    assert x_value(100, 20, 640, 0xFE00, 8, 0xFF00) == x_value(100, 20, 640, -512, 8, -256)


def test_default_registers_give_half_weight_at_the_knee():
    registers = Registers()
    assert x_value(640, 8, *registers.region("central")[:4]) == 0
    assert SIGMOID[256] == 64


def test_sigmoid_end_points():
    assert len(SIGMOID) == 512
    assert SIGMOID[0] == 0 and SIGMOID[511] == 128
    assert list(SIGMOID) == sorted(SIGMOID)
    assert all(SIGMOID[256 + k] + SIGMOID[256 - k] == 128 for k in range(1, 256))


@pytest.mark.parametrize("pt, w, expected", [
    (1, 64, 0),                       # 0.5 to even
    (3, 64, 2),                       # 1.5 to even
    (5, 64, 2),                       # 2.5 to even
    (1, 65, 1),
    (3, 63, 1),
    (100, 128, 100),
    (0xFFFF, 128, 0xFFFF),
    (0xFFFF, 127, 65023),
    (0, 128, 0),
])
def test_weighted_pt(pt, w, expected):
    assert weighted_pt(pt, w) == expected


def test_weighted_pt_never_above_pt():
    rng = random.Random(5)
    for _ in range(5000):
        pt, w = rng.randrange(0x10000), rng.randrange(129)
        q = weighted_pt(pt, w)
        assert q <= pt
        assert abs(q - pt * w / 128) <= 0.5


def test_region_edges():
    assert region(613, 614) == "central" and region(-613, 614) == "central"
    assert region(614, 614) == "forward" and region(-614, 614) == "forward"
    assert region(-1024, 1024) == "forward" and region(-1024, 1025) == "central"
    assert region(0, 0) == "forward"


# ONE NEUTRAL

def test_central_neutral_uses_associated_charged_in_the_annulus():
    registers = Registers(rmin2=9, r02=100)
    lanes = [
        Lane(0, 0, 40),                               # the neutral
        Lane(3, 0, 10, charged=True, associated=True),     # dR2 9, on the inner radius
        Lane(0, 5, 20, charged=True, associated=True),     # dR2 64
        Lane(10, 0, 30, charged=True, associated=True),    # dR2 100, on the outer radius
        Lane(2, 0, 50, charged=True, associated=True),     # dR2 4, inside the inner radius
        Lane(4, 0, 60, charged=True, associated=False),    # pile-up
        Lane(5, 0, 70),                                    # another neutral
    ]
    result = weigh_neutral(lanes, 0, registers)
    assert result.region == "central"
    assert result.neighbours == (1, 2, 3, 4)
    assert result.annulus == (1, 2) and result.distances == (9, 64)
    assert result.activity == 10 * 255 + 20 * 248
    a0, a, p0, b, cut = registers.region("central")
    assert result.alpha == alpha(result.activity)
    assert result.x == x_value(result.alpha, 40, a0, a, p0, b)
    assert result.w == SIGMOID[result.x + 256]
    assert result.q == weighted_pt(40, result.w)
    assert result.kept == (result.q >= cut)


def test_forward_neutral_uses_every_other_lane():
    registers = Registers()
    lanes = [Lane(700, 0, 40, charged=True), Lane(700, 10, 30), Lane(705, 10, 25),
             Lane(-700, 10, 90, charged=True, associated=True)]
    result = weigh_neutral(lanes, 1, registers)
    assert result.region == "forward"
    assert result.neighbours == (0, 2, 3)
    assert result.annulus == (0, 2)
    assert result.activity == 40 * g_value(dr2(700, 10, 700, 0)) + 25 * g_value(25)


def test_empty_annulus_gives_alpha_zero():
    result = weigh_neutral([Lane(0, 0, 8)], 0, Registers())
    assert result.activity == 0 and result.alpha == 0
    assert result.t == -640 * 512 and result.x == -256 and result.w == 0 and not result.kept


def test_neighbours_with_zero_pt_give_alpha_zero():
    lanes = [Lane(0, 0, 100), Lane(10, 0, 0, charged=True, associated=True)]
    result = weigh_neutral(lanes, 0, Registers())
    assert result.annulus == (1,) and result.activity == 0 and result.alpha == 0


def test_saturated_neutral_keeps_its_pt_field_and_is_cut_on_q():
    registers = Registers(central_a=0, central_b=0x8000)
    result = weigh_neutral([Lane(0, 0, 0xFFFF)], 0, registers)
    assert result.x == -256 and result.w == 0 and result.q == 0
    assert not result.kept
    registers = Registers()
    result = weigh_neutral([Lane(0, 0, 0xFFFF)], 0, registers)
    assert result.w == 128 and result.q == 0xFFFF and result.out_pt == 0xFFFF and result.kept
