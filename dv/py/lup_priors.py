"""A-priori LLRs of a slot from the consistent Gaussian model, as the radio plant draws them.

The generator is the bench's (splitmix64 with the Box-Muller draw of
lup_rng), seeded from the slot's seed, so the priors of a slot depend only on
that seed, I_A and the transmitted bits.
"""

import numpy as np

PRIOR_SEED_XOR = 0xA54FF53A5F1D36F1
MASK64 = (1 << 64) - 1

# J-function approximation of Brannstrom, Rasmussen and Grant
J_H1 = 0.3073
J_H2 = 0.8935
J_H3 = 1.1064

PRECISION_ONE = 256
PRECISION_MAX = 65535
LLR_PER_NAT = 4


class Rng:
    def __init__(self, seed):
        self.state = seed & MASK64

    def next64(self):
        self.state = (self.state + 0x9E3779B97F4A7C15) & MASK64
        z = self.state
        z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
        z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & MASK64
        return z ^ (z >> 31)

    def uniform(self):
        return ((self.next64() >> 11) + 0.5) / 9007199254740992.0

    def gauss(self):
        radius = np.sqrt(-2.0 * np.log(self.uniform()))
        return radius * np.cos(2.0 * np.pi * self.uniform())


def j_function(sigma):
    return (1.0 - 2.0 ** (-J_H1 * sigma ** (2 * J_H2))) ** J_H3


def j_inverse(mutual_information):
    """sigma of the consistent Gaussian LLR with the given mutual information per bit."""
    if mutual_information <= 0.0:
        return 0.0
    if mutual_information >= 1.0:
        return np.inf
    inner = -np.log2(1.0 - mutual_information ** (1.0 / J_H3)) / J_H1
    return inner ** (1.0 / (2 * J_H2))


def draw_priors(seed, mutual_information, bits):
    """Prior bytes of every user, [symbol][subcarrier][bit] like bits.

    bits is a list per user of arrays [symbol][subcarrier][Q]. The draws run
    over users, symbols, subcarriers and bits in this order, one Gaussian each.
    """
    priors = [np.zeros(np.shape(b), dtype=np.int64) for b in bits]
    if mutual_information <= 0.0:
        return priors
    if mutual_information >= 1.0:
        return [np.where(np.asarray(b) == 0, 127, -128).astype(np.int64) for b in bits]
    sigma = j_inverse(mutual_information)
    rng = Rng(seed ^ PRIOR_SEED_XOR)
    for u, user_bits in enumerate(bits):
        flat = np.asarray(user_bits).reshape(-1)
        out = priors[u].reshape(-1)
        for n, bit in enumerate(flat):
            nats = (1.0 - 2.0 * bit) * sigma * sigma / 2.0 + sigma * rng.gauss()
            out[n] = min(127, max(-128, int(np.floor(LLR_PER_NAT * nats + 0.5))))
    return priors


def axis_moments(nats):
    """Mean and mean square of one axis of an NR constellation on the odd-integer grid.

    nats holds the axis's bits [..., m], the sign bit first (bits 0, 2, 4, ... of
    the symbol for I). The level is s_0 (2^(m-1) - s_1 (2^(m-2) - ... s_(m-1)))
    with s = 1 - 2b, whose mean is tanh(L / 2), and the bits are independent.
    """
    t = np.tanh(np.asarray(nats, dtype=np.float64) / 2.0)
    m = t.shape[-1]
    mean = t[..., m - 1]
    square = np.ones(t.shape[:-1])
    for k in range(m - 2, -1, -1):
        step = float(1 << (m - 1 - k))
        mean, square = t[..., k] * (step - mean), step * step - 2.0 * step * mean + square
    return mean, square


NORM = {2: 2.0, 4: 10.0, 6: 42.0, 8: 170.0}


def nr_symbol(bits, q):
    """Unit-energy NR constellation points of bits [..., Q] (3GPP TS 38.211, section 5.1)."""
    signs = 1.0 - 2.0 * np.asarray(bits, dtype=np.float64)
    m = q // 2
    levels = []
    for axis in range(2):
        level = signs[..., 2 * (m - 1) + axis]
        for k in range(m - 2, -1, -1):
            level = signs[..., 2 * k + axis] * ((1 << (m - 1 - k)) - level)
        levels.append(level)
    return (levels[0] + 1j * levels[1]) / np.sqrt(NORM[q])


def symbol_moments(prior_bytes, q):
    """Expected unit-energy symbol and its variance from the prior bytes [..., Q] of one user."""
    nats = np.asarray(prior_bytes, dtype=np.float64) / LLR_PER_NAT
    mean_i, square_i = axis_moments(nats[..., 0::2])
    mean_q, square_q = axis_moments(nats[..., 1::2])
    mean = (mean_i + 1j * mean_q) / np.sqrt(NORM[q])
    variance = (square_i + square_q - mean_i**2 - mean_q**2) / NORM[q]
    return mean, np.maximum(variance, 0.0)


def precision(prior_bytes, q):
    """r[u] of the prior header: 1 / v[u] with 8 fraction bits, clamped to 256 .. 65,535."""
    _, variance = symbol_moments(prior_bytes, q)
    v = float(np.mean(variance))
    if v <= 0.0:
        return PRECISION_MAX
    return int(min(PRECISION_MAX, max(PRECISION_ONE, np.floor(PRECISION_ONE / v + 0.5))))
