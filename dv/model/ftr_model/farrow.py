# =============================================================================
# farrow.py
# Cubic Farrow interpolation and on-time derivative forms
# =============================================================================

import numpy as np

# Lagrange nodes of the cubic Farrow, relative to the base index
NODES = np.array([-1, 0, 1, 2])


def lagrange_weights(mu):
    """Cubic Lagrange value weights for x[n-1..n+2], one row per mu."""
    mu = np.asarray(mu, dtype=float)[..., None]
    return np.concatenate(
        [
            -mu * (mu - 1) * (mu - 2) / 6,
            (mu + 1) * (mu - 1) * (mu - 2) / 2,
            -(mu + 1) * mu * (mu - 2) / 2,
            (mu + 1) * mu * (mu - 1) / 6,
        ],
        axis=-1,
    )


def lagrange_slope_weights(mu):
    """Derivative over mu of the cubic Lagrange weights."""
    mu = np.asarray(mu, dtype=float)[..., None]
    return np.concatenate(
        [
            -(3 * mu**2 - 6 * mu + 2) / 6,
            (3 * mu**2 - 4 * mu - 1) / 2,
            -(3 * mu**2 - 2 * mu - 2) / 2,
            (3 * mu**2 - 1) / 6,
        ],
        axis=-1,
    )


def linear_weights(mu):
    mu = np.asarray(mu, dtype=float)[..., None]
    zero = np.zeros_like(mu)
    return np.concatenate([zero, 1 - mu, mu, zero], axis=-1)


def gather(x, base, nodes=NODES):
    """x[b, base[b] + node] for each node, shape (bursts, nodes)."""
    rows = np.arange(x.shape[0])[:, None]
    return x[rows, base[:, None] + nodes[None, :]]


def lagrange_nodes(points):
    return np.arange(points) - (points // 2 - 1)


def general_weights(mu, points, slope=False):
    """Lagrange value (or d/dmu) weights over an even number of nodes."""
    nodes = lagrange_nodes(points)
    mu = np.asarray(mu, dtype=float)[..., None]
    out = []
    for i, xi in enumerate(nodes):
        others = np.delete(nodes, i)
        denominator = np.prod(xi - others)
        if not slope:
            out.append(np.prod(mu - others, axis=-1) / denominator)
        else:
            total = 0.0
            for j in range(len(others)):
                rest = np.delete(others, j)
                total = total + np.prod(mu - rest, axis=-1)
            out.append(total / denominator)
    return np.stack(out, axis=-1)


def split(t):
    base = np.floor(t).astype(int)
    return base, t - base


def interpolate(x, t, points=4):
    """Farrow value at fractional sample position t, one per burst, cubic by default."""
    base, mu = split(t)
    if points != 4:
        return np.sum(gather(x, base, lagrange_nodes(points)) * general_weights(mu, points), axis=-1)
    return np.sum(gather(x, base) * lagrange_weights(mu), axis=-1)


def derivative_fir(x, taps):
    """Antisymmetric derivative FIR at sample instants: sum_j h_j (x[k+j] - x[k-j])."""
    out = np.zeros_like(x)
    n = x.shape[-1]
    for j, h in enumerate(taps, start=1):
        out[..., j : n - j] += h * (x[..., 2 * j :] - x[..., : n - 2 * j])
    return out


class Derivative:
    """On-time derivative per sample, from the Farrow or from a FIR then interpolation."""

    def __init__(self, taps=None, interp="cubic", points=4):
        self.taps = None if taps is None else np.asarray(taps, dtype=float)
        self.interp = interp
        self.points = points

    @property
    def name(self):
        if self.taps is None:
            return "farrow" if self.points == 4 else f"lagrange{self.points}"
        if self.interp == "lagrange6":
            return f"fir{2 * len(self.taps) + 1}_lagrange6"
        return f"fir{2 * len(self.taps) + 1}_{self.interp}"

    def prepare(self, x):
        return x if self.taps is None else derivative_fir(x, self.taps)

    def at(self, prepared, t):
        base, mu = split(t)
        if self.taps is None and self.points != 4:
            nodes = lagrange_nodes(self.points)
            weights = general_weights(mu, self.points, slope=True)
            return np.sum(gather(prepared, base, nodes) * weights, axis=-1)
        if self.interp == "lagrange6":
            weights = general_weights(mu, 6)
            return np.sum(gather(prepared, base, lagrange_nodes(6)) * weights, axis=-1)
        if self.taps is None:
            weights = lagrange_slope_weights(mu)
        elif self.interp == "cubic":
            weights = lagrange_weights(mu)
        else:
            weights = linear_weights(mu)
        return np.sum(gather(prepared, base) * weights, axis=-1)

    def span(self):
        """Samples needed around the base index, as (first, last) offsets."""
        reach = 0 if self.taps is None else len(self.taps)
        if self.taps is None:
            nodes = lagrange_nodes(self.points)
        elif self.interp == "linear":
            nodes = np.array([0, 1])
        else:
            nodes = lagrange_nodes(6 if self.interp == "lagrange6" else 4)
        return int(nodes[0]) - reach, int(nodes[-1]) + reach


def central_difference_taps(half):
    """Maximally flat antisymmetric derivative taps h_1..h_half (per sample)."""
    # Solve sum_j h_j * 2 * j^(2m+1) = [m == 0] for m = 0..half-1
    j = np.arange(1, half + 1)
    powers = np.array([2.0 * j ** (2 * m + 1) for m in range(half)])
    rhs = np.zeros(half)
    rhs[0] = 1.0
    return np.linalg.solve(powers, rhs)
