from .tables import MANTISSA, TRIG
from .words import to_signed

PT_SATURATED = 0xFFFF
HT_MAX = (1 << 20) - 1
MHT_MIN = -(1 << 19)
MHT_MAX = (1 << 19) - 1
ACC_MIN = -(1 << 27)
ACC_MAX = (1 << 27) - 1
RESPONSE_MAX = (1 << 20) - 1
LIST_SIZE = 12


def sat(value, low, high):
    return low if value < low else high if value > high else value


# ETA CLAMP

def clamp_eta(edges, eta):
    """Clamped eta and whether it was clamped.

    The clamped value is the low 11 bits of edge 0 or edge 64 - 1, read back as a signed eta, so a
    table with edge 0 below -1024 or edge 64 above +1024 wraps here exactly as the field does."""
    if eta < edges[0]:
        return to_signed(edges[0], 11), True
    if eta >= edges[64]:
        return to_signed(edges[64] - 1, 11), True
    return eta, False


# BIN SEARCH

def bin_search(edges, invw, eta):
    bin_ = sum(1 for k in range(1, 64) if edges[k] <= eta)
    if bin_ == 63:
        return bin_, 4096
    return bin_, sat(((eta - edges[bin_]) * invw[bin_]) >> 4, 0, 4096)


# PILE-UP SUBTRACTION

def subtract_pileup(pt, rho, area, factor):
    if pt == PT_SATURATED:
        return PT_SATURATED, False
    offset = (rho * area * factor + (1 << 19)) >> 20
    pt_sub = max(pt - offset, 0)
    return pt_sub, pt_sub == 0 and pt != 0


# LOG-PT, SEGMENT AND RESIDUAL INDEX

def log2_pt(pt_sub):
    if pt_sub == 0:
        return 0
    p = pt_sub.bit_length() - 1
    frac = (pt_sub << (15 - p)) & 0x7FFF
    return p * 4096 + MANTISSA[frac >> 5]


def segment(knots, log_pt):
    k0, k1, k2, k3, k4 = knots
    u1 = k0 if log_pt < k0 else (k4 if log_pt > k4 else log_pt)
    seg = (k1 <= u1) + (k2 <= u1) + (k3 <= u1)
    return u1, seg, u1 - knots[seg]


def residual_index(log_pt):
    u = 2 * log_pt
    if (u >> 12) >= 31:
        return 30, 4096
    return u >> 12, u & 0xFFF


# HORNER EVALUATION

def horner(coef, x):
    """Response (UQ4.16) and the response-clamped flag."""
    acc = coef[4] << 6
    clamped = False
    for n in (3, 2, 1, 0):
        t = (acc * x + (1 << 11)) >> 12
        total = t + (coef[n] << 6)
        acc = sat(total, ACC_MIN, ACC_MAX)
        clamped |= acc != total
    r = (acc + 32) >> 6
    response = sat(r, 0, RESPONSE_MAX)
    return response, clamped or response != r


# RESIDUAL INTERPOLATION

def lerp(a, b, w):
    return a + ((w * (b - a)) >> 12)


def interpolate_residual(grid, bin_, eta_weight, u_cell, u_weight):
    i = 62 if bin_ == 63 else bin_
    j = u_cell
    r0 = lerp(grid[i][j], grid[i + 1][j], eta_weight)
    r1 = lerp(grid[i][j + 1], grid[i + 1][j + 1], eta_weight)
    return lerp(r0, r1, u_weight)


# APPLY AND SATURATE

def round_half_even(numerator, shift):
    q, rem = divmod(numerator, 1 << shift)
    half = 1 << (shift - 1)
    if rem > half or (rem == half and q & 1):
        q += 1
    return q


def apply_corrections(pt, pt_sub, response, residual):
    """pt_out, overflow, saturated and the rounded product before saturation.

    A saturated input leaves overflow clear. Its response-clamped flag is still the one that the
    Horner step gives for pt_sub = 0xFFFF."""
    if pt == PT_SATURATED:
        return PT_SATURATED, False, True, None
    q = round_half_even(pt_sub * response * residual, 30)
    if q >= PT_SATURATED:
        return PT_SATURATED, True, False, q
    return q, False, False, q


# ONE JET

def correct_jet(tables, pt, eta, phi, area, rho, quality=0, pileup=True, residual=True):
    """Every intermediate value of one jet through the datapath. eta and rho are taken as given."""
    bin_, eta_weight = bin_search(tables.edges, tables.invw, eta)
    if pileup:
        pt_sub, sub_zero = subtract_pileup(pt, rho, area, tables.factor[bin_])
    else:
        pt_sub, sub_zero = pt, False
    log_pt = log2_pt(pt_sub)
    u1, seg, x = segment(tables.knots[bin_], log_pt)
    coef_row = 4 * bin_ + seg
    u_cell, u_weight = residual_index(log_pt)
    response, response_clamped = horner(tables.coef[coef_row], x)
    if residual:
        residual_value = interpolate_residual(tables.grid, bin_, eta_weight, u_cell, u_weight)
    else:
        residual_value = 16384
    pt_out, overflow, saturated, rounded = apply_corrections(pt, pt_sub, response, residual_value)
    return {
        "pt": pt, "eta": eta, "phi": phi, "area": area, "rho": rho, "quality": quality,
        "bin": bin_, "eta_weight": eta_weight, "pt_sub": pt_sub, "log_pt": log_pt, "u1": u1,
        "seg": seg, "x": x, "coef_row": coef_row, "u_cell": u_cell, "u_weight": u_weight,
        "response": response, "residual": residual_value, "rounded": rounded, "pt_out": pt_out,
        "flags": {"response_clamped": response_clamped, "sub_zero": sub_zero, "overflow": overflow,
                  "saturated": saturated, "eta_clamped": False},
    }


# SUMS

def sin_cos(phi):
    q, r = phi >> 8, phi & 255
    if q == 0:
        return TRIG[r], TRIG[256 - r]
    if q == 1:
        return TRIG[256 - r], -TRIG[r]
    if q == 2:
        return -TRIG[r], -TRIG[256 - r]
    return -TRIG[256 - r], TRIG[r]


def _project(pt_out, trig):
    magnitude = (pt_out * abs(trig) + 8192) >> 14
    return -magnitude if trig < 0 else magnitude


def event_sums(jets, config):
    """HT, MHTx, MHTy and their saturation flags over jets in input order (pt_out, eta, phi)."""
    ht = mhtx = mhty = 0
    ht_sat = mhtx_sat = mhty_sat = False
    for jet in jets:
        pt_out, eta, phi = jet["pt_out"], jet["eta"], jet["phi"]
        if pt_out >= config.ht_pt_min and abs(eta) <= config.ht_eta_max:
            if pt_out == PT_SATURATED:
                ht, ht_sat = HT_MAX, True
            else:
                # Sum exceeded is read as a sum above 2**20 - 1, so reaching it exactly is no saturation.
                ht_sat |= ht + pt_out > HT_MAX
                ht = min(ht + pt_out, HT_MAX)
        if pt_out >= config.mht_pt_min and abs(eta) <= config.mht_eta_max:
            sin, cos = sin_cos(phi)
            x = mhtx - _project(pt_out, cos)
            y = mhty - _project(pt_out, sin)
            mhtx, mhty = sat(x, MHT_MIN, MHT_MAX), sat(y, MHT_MIN, MHT_MAX)
            mhtx_sat |= mhtx != x
            mhty_sat |= mhty != y
            if pt_out == PT_SATURATED:
                mhtx_sat = mhty_sat = True
    return {"ht": ht, "mhtx": mhtx, "mhty": mhty,
            "ht_sat": ht_sat, "mhtx_sat": mhtx_sat, "mhty_sat": mhty_sat}


# TOP-12 LIST

def top_list(jets):
    order = sorted(range(len(jets)), key=lambda n: (-jets[n]["pt_out"], n))
    return [jets[n] for n in order[:LIST_SIZE]]
