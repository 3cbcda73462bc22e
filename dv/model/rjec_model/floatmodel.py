import numpy as np
from scipy.interpolate import RegularGridInterpolator


class FloatModel:
    """Double-precision correction from the same table contents, with no rounding or saturation."""

    def __init__(self, tables, pileup=True, residual=True):
        self.pileup = pileup
        self.residual = residual
        self.edges = np.array(tables.edges, dtype=float)
        self.factor = np.array(tables.factor, dtype=float) / 16384
        self.knots = np.array(tables.knots, dtype=float) / 4096
        self.coef = np.array(tables.coef, dtype=float) / 65536
        self.grid = RegularGridInterpolator(
            (self.edges[:64], np.arange(32, dtype=float)), np.array(tables.grid, dtype=float) / 16384,
            method="linear", bounds_error=True)

    def corrected_pt(self, pt, eta, area, rho):
        """Corrected pt in pt units for scalars or equal-length arrays.

        eta is clamped to edge 0 .. edge 64 - 1 and rho is used as given (after RHO_LIMIT)."""
        scalar = np.ndim(pt) == 0
        pt, eta, area, rho = (np.atleast_1d(np.asarray(v, dtype=float)) for v in (pt, eta, area, rho))
        pt, eta, area, rho = np.broadcast_arrays(pt, eta, area, rho)

        # ETA BIN
        eta = np.clip(eta, self.edges[0], self.edges[64] - 1)
        bins = (self.edges[None, 1:64] <= eta[:, None]).sum(axis=1)

        # PILE-UP
        if self.pileup:
            pt_sub = np.maximum(pt - rho * area / 64 * self.factor[bins], 0.0)
        else:
            pt_sub = pt.copy()
        positive = pt_sub > 0
        log_pt = np.log2(np.where(positive, pt_sub, 1.0))

        # RESPONSE
        knots = self.knots[bins]
        u1 = np.clip(log_pt, knots[:, 0], knots[:, 4])
        seg = (knots[:, 1] <= u1).astype(int) + (knots[:, 2] <= u1) + (knots[:, 3] <= u1)
        x = u1 - knots[np.arange(len(seg)), seg]
        coef = self.coef[4 * bins + seg]
        response = coef[:, 4]
        for n in (3, 2, 1, 0):
            response = response * x + coef[:, n]
        response = np.maximum(response, 0.0)

        # RESIDUAL
        # u is also held at 0 from below, which only a pt_sub under one unit can reach.
        if self.residual:
            u = np.clip(2 * log_pt, 0.0, 31.0)
            eta_node = np.minimum(eta, self.edges[63])
            residual = self.grid(np.column_stack([eta_node, u]))
        else:
            residual = np.ones_like(pt_sub)

        result = np.where(positive, pt_sub * response * residual, 0.0)
        return float(result[0]) if scalar else result
