"""Bit-accurate NumPy model of the number format specification.

Complex fixed-point values are kept as pairs of int64 arrays (re, im).
"""

import numpy as np

ANTENNAS = 64
USERS = 8
MAX_USERS = 16
LANES = 16
W_FRAC = 8
VP_LIM = 2048
FFT_GUARD = 2


def rs(x, k):
    x = np.asarray(x, dtype=np.int64)
    if k > 0:
        return (x + (np.int64(1) << (k - 1))) >> k
    return x << (-k)


def rs_var(x, k):
    """rs with a per-element shift."""
    x = np.asarray(x, dtype=np.int64)
    k = np.asarray(k, dtype=np.int64)
    pos = np.maximum(k, 0)
    rounded = (x + np.where(pos > 0, np.int64(1) << np.maximum(pos - 1, 0), 0)) >> pos
    return np.where(k > 0, rounded, x << np.maximum(-k, 0))


class Counter:
    def __init__(self):
        self.saturations = 0
        self.floors = 0
        self.gated = 0


def sat_s(x, bits, counter=None, mask=None):
    lo = -(1 << (bits - 1))
    hi = (1 << (bits - 1)) - 1
    x = np.asarray(x, dtype=np.int64)
    out = np.clip(x, lo, hi)
    if counter is not None:
        changed = out != x
        if mask is not None:
            changed = changed & mask
        counter.saturations += int(np.count_nonzero(changed))
    return out


def sat_u(x, bits, counter=None, mask=None):
    x = np.asarray(x, dtype=np.int64)
    out = np.clip(x, 0, (1 << bits) - 1)
    if counter is not None:
        changed = out != x
        if mask is not None:
            changed = changed & mask
        counter.saturations += int(np.count_nonzero(changed))
    return out


def msb(x):
    x = np.asarray(x, dtype=np.int64)
    out = np.zeros_like(x)
    for bit in range(63):
        out = np.where((x >> bit) & 1 == 1, bit, out)
    return out


def fround(v):
    return np.floor(np.asarray(v, dtype=np.float64) + 0.5).astype(np.int64)


TWIDDLE_RE = fround(16384 * np.cos(2 * np.pi * np.arange(32) / 64))
TWIDDLE_IM = fround(-16384 * np.sin(2 * np.pi * np.arange(32) / 64))
FFT_SCALE = (1, 0, 1, 0, 1, 0)
SEED = {i: int(fround(2**16 / np.sqrt((i + 0.5) / 16))) for i in range(16, 64)}
RECIP = fround(2**24 / (np.arange(256) + 256.5))
C_Q = {2: 5793, 4: 12953, 6: 26545, 8: 53405}
K_Q = {2: 32768, 4: 6554, 6: 1560, 8: 386}  # LSB 2^-14


def bitrev6(k):
    return int(f"{k:06b}"[::-1], 2)


def fft64(xr, xi, counter=None, mask=None):
    """Beamspace FFT over the last axis (64 antennas). Returns values in output-cycle order."""
    xr = np.array(xr, dtype=np.int64) << FFT_GUARD
    xi = np.array(xi, dtype=np.int64) << FFT_GUARD
    width = 18 + FFT_GUARD
    if mask is not None:
        mask = np.broadcast_to(np.asarray(mask)[..., None], xr.shape)
    for stage in range(1, 7):
        half = 1 << (6 - stage)
        sigma = FFT_SCALE[stage - 1]
        out_r = xr.copy()
        out_i = xi.copy()
        for n0 in range(0, 64, 2 * half):
            for n in range(half):
                a_r, a_i = xr[..., n0 + n], xi[..., n0 + n]
                b_r, b_i = xr[..., n0 + n + half], xi[..., n0 + n + half]
                m = None if mask is None else mask[..., 0]
                out_r[..., n0 + n] = sat_s(rs(a_r + b_r, sigma), width, counter, m)
                out_i[..., n0 + n] = sat_s(rs(a_i + b_i, sigma), width, counter, m)
                k = n * (1 << (stage - 1))
                d_r = a_r - b_r
                d_i = a_i - b_i
                p_r = d_r * TWIDDLE_RE[k] - d_i * TWIDDLE_IM[k]
                p_i = d_r * TWIDDLE_IM[k] + d_i * TWIDDLE_RE[k]
                out_r[..., n0 + n + half] = sat_s(rs(p_r, 14 + sigma), width, counter, m)
                out_i[..., n0 + n + half] = sat_s(rs(p_i, 14 + sigma), width, counter, m)
        xr, xi = out_r, out_i
    return sat_s(rs(xr, FFT_GUARD), 16, counter, mask), sat_s(rs(xi, FFT_GUARD), 16, counter, mask)


def rsqrt(d):
    p = int(msb(d))
    s = (p - 20) // 2
    m = int(d) << (2 - 2 * s)
    y = SEED[m >> 18]
    for _ in range(2):
        a = int(rs(y * y, 16))
        b = int(rs(m * a, 22))
        c = 3 * (1 << 16) - b
        y = int(rs(y * c, 17))
    return y << (1 - s)


def vp(re, im):
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    exp = np.full(re.shape, 7, dtype=np.int64)
    for e in range(7, -1, -1):
        fits = ((re >> e) >= -VP_LIM) & ((re >> e) <= VP_LIM - 1) & ((im >> e) >= -VP_LIM) & ((im >> e) <= VP_LIM - 1)
        exp = np.where(fits, e, exp)
    return re >> exp, im >> exp, exp


def recip(x):
    """Returns (T, p) with 1/x ~ T * 2^-(p + 7) in the value domain, T u24 with LSB 2^-22."""
    x = np.asarray(x, dtype=np.int64)
    p = msb(x)
    n = x << (15 - p)
    t0 = RECIP[(n >> 7) & 255]
    d = (np.int64(1) << 32) - n * t0
    return rs(t0 * d, 24), p


def bpu(hr, hi, users, noise_var, counter, columns=None):
    """hr, hi: [64][slots] rows as they leave the FFT, with 8 or 16 user slots.

    The matrix has `columns` active columns (the users, then the interference
    vectors, default the users alone), and the bias engine serves the users.
    Returns W (s16 pairs [64][slots]), inv_bias and sinr.
    """
    if columns is None:
        columns = users
    hr = np.asarray(hr, dtype=np.int64)
    hi = np.asarray(hi, dtype=np.int64)
    slots = hr.shape[1]
    # Gram, lower triangle
    g_r = np.einsum("bi,bj->ij", hr, hr) + np.einsum("bi,bj->ij", hi, hi)
    g_i = np.einsum("bi,bj->ij", hr, hi) - np.einsum("bi,bj->ij", hi, hr)
    a_r = np.zeros((slots, slots), dtype=np.int64)
    a_i = np.zeros((slots, slots), dtype=np.int64)
    for i in range(slots):
        for j in range(i + 1):
            if i < columns and j < columns:
                gr = g_r[i, j] + (noise_var if i == j else 0)
                gi = 0 if i == j else g_i[i, j]
                a_r[i, j] = sat_s(rs(gr, 4), 24, counter)
                a_i[i, j] = sat_s(rs(gi, 4), 24, counter) if i != j else 0
        if i >= columns:
            a_r[i, i] = 1 << 20
    l_r = np.zeros((slots, slots), dtype=np.int64)
    l_i = np.zeros((slots, slots), dtype=np.int64)
    r = np.zeros(slots, dtype=np.int64)
    for j in range(slots):
        d = int(a_r[j, j])
        if d < (1 << 6):
            d = 1 << 6
            if j < columns:
                counter.floors += 1
        r[j] = rsqrt(d)
        for i in range(j + 1, slots):
            cnt = counter if (i < columns and j < columns) else None
            l_r[i, j] = sat_s(rs(a_r[i, j] * r[j], 17), 24, cnt)
            l_i[i, j] = sat_s(rs(a_i[i, j] * r[j], 17), 24, cnt)
        for i in range(j + 1, slots):
            for k in range(j + 1, i + 1):
                cnt = counter if i < columns else None
                p_r = l_r[i, j] * l_r[k, j] + l_i[i, j] * l_i[k, j]
                a_r[i, k] = sat_s(a_r[i, k] - rs(p_r, 20), 24, cnt)
                if k != i:
                    p_i = l_i[i, j] * l_r[k, j] - l_r[i, j] * l_i[k, j]
                    a_i[i, k] = sat_s(a_i[i, k] - rs(p_i, 20), 24, cnt)
    w_r = np.zeros((ANTENNAS, slots), dtype=np.int64)
    w_i = np.zeros((ANTENNAS, slots), dtype=np.int64)
    for b in range(ANTENNAS):
        z_r = np.zeros(slots, dtype=np.int64)
        z_i = np.zeros(slots, dtype=np.int64)
        for i in range(slots):
            cnt = counter if i < columns else None
            acc_r = sat_s(hr[b, i] << 8, 24, cnt)
            acc_i = sat_s(-hi[b, i] << 8, 24, cnt)
            for k in range(i):
                p_r = l_r[i, k] * z_r[k] - l_i[i, k] * z_i[k]
                p_i = l_r[i, k] * z_i[k] + l_i[i, k] * z_r[k]
                acc_r = sat_s(acc_r - rs(p_r, 13), 24, cnt)
                acc_i = sat_s(acc_i - rs(p_i, 13), 24, cnt)
            z_r[i] = sat_s(rs(acc_r * r[i], 24), 16, cnt)
            z_i[i] = sat_s(rs(acc_i * r[i], 24), 16, cnt)
        wa_r = np.zeros(slots, dtype=np.int64)
        wa_i = np.zeros(slots, dtype=np.int64)
        for i in range(slots - 1, -1, -1):
            cnt = counter if i < columns else None
            acc_r = z_r[i] << 4
            acc_i = z_i[i] << 4
            for k in range(slots - 1, i, -1):
                # conj(L[k][i]) * w[k]
                p_r = l_r[k, i] * wa_r[k] + l_i[k, i] * wa_i[k]
                p_i = l_r[k, i] * wa_i[k] - l_i[k, i] * wa_r[k]
                acc_r = sat_s(acc_r - rs(p_r, 20), 24, cnt)
                acc_i = sat_s(acc_i - rs(p_i, 20), 24, cnt)
            wa_r[i] = sat_s(rs(acc_r * r[i], 17), 24, cnt)
            wa_i[i] = sat_s(rs(acc_i * r[i], 17), 24, cnt)
            w_r[b, i] = sat_s(rs(wa_r[i], 14 - W_FRAC), 16, cnt)
            w_i[b, i] = sat_s(rs(wa_i[i], 14 - W_FRAC), 16, cnt)
    # bias engine
    inv_bias = np.zeros(slots, dtype=np.int64)
    sinr = np.zeros(slots, dtype=np.int64)
    for u in range(users):
        mw_r, mw_i, ew = vp(w_r[:, u], w_i[:, u])
        mh_r, mh_i, eh = vp(hr[:, u], hi[:, u])
        mu_acc = int(np.sum((mw_r * mh_r - mw_i * mh_i) << (ew + eh)))
        mu = int(np.clip(rs(mu_acc, 9 - (10 - W_FRAC)), 1, (1 << 16) - 1))
        t, p = recip(mu)
        inv_bias[u] = sat_u(rs_var(t, p - 5), 16, counter)
        tq, pq = recip((1 << 16) - mu)
        sinr[u] = sat_u(rs_var(mu * tq, 17 + pq), 22, counter)
    return w_r, w_i, inv_bias, sinr


def weight(n, stride):
    return int(fround(1024 * n / stride))


def interp(v_a, v_b, c):
    return rs((1024 - c) * np.asarray(v_a, dtype=np.int64) + c * np.asarray(v_b, dtype=np.int64), 10)


def lane_sources(valid_lanes, stride):
    """For each valid lane: (basepoint lane a, basepoint lane b, weight c)."""
    step = 5 if stride == 5 else 15
    bps = [lane for lane in range(0, 16, step) if lane < valid_lanes]
    out = []
    for lane in range(valid_lanes):
        if lane in bps:
            out.append((lane, lane, 0))
            continue
        lower = max(b for b in bps if b <= lane)
        upper = [b for b in bps if b > lane]
        if not upper:
            out.append((lower, lower, 0))
        else:
            out.append((lower, upper[0], weight(lane - lower, upper[0] - lower)))
    return bps, out


def equalize(w_r, w_i, y_r, y_i, users, thr_data, thr_matrix, counter, gating=True):
    """One lane: W [64][slots], y [64]. Returns x (s16 pairs [slots]) and the gated count."""
    my_r, my_i, ey = vp(y_r, y_i)
    mw_r, mw_i, ew = vp(w_r, w_i)
    prod_r = (mw_r * my_r[:, None] - mw_i * my_i[:, None]) << (ew + ey[:, None])
    prod_i = (mw_r * my_i[:, None] + mw_i * my_r[:, None]) << (ew + ey[:, None])

    def mag(re, im):
        a = np.where(re < 0, -re - 1, re)
        b = np.where(im < 0, -im - 1, im)
        return np.maximum(a, b)

    gate = np.zeros(prod_r.shape, dtype=bool)
    if gating:
        gate = (mag(y_r, y_i)[:, None] < thr_data) & (mag(w_r, w_i) < thr_matrix)
    active = np.arange(w_r.shape[1]) < users
    counter.gated += int(np.count_nonzero(gate[:, active]))
    acc_r = np.sum(np.where(gate, 0, prod_r), axis=0)
    acc_i = np.sum(np.where(gate, 0, prod_i), axis=0)
    x_r = sat_s(rs(acc_r, 12 - (10 - W_FRAC)), 16, counter, active)
    x_i = sat_s(rs(acc_i, 12 - (10 - W_FRAC)), 16, counter, active)
    return x_r, x_i


def unbias(x_r, x_i, inv_bias, counter=None, mask=None):
    z_r = sat_s(rs(x_r * inv_bias, 12), 16, counter, mask)
    z_i = sat_s(rs(x_i * inv_bias, 12), 16, counter, mask)
    return z_r, z_i


def llr(z_r, z_i, sinr, q, counter=None):
    """LLR bytes of one user of one lane, in NR bit order."""
    v = [int(sat_s(rs(z_r * C_Q[q], 15), 16, counter)), int(sat_s(rs(z_i * C_Q[q], 15), 16, counter))]
    g = int(rs(sinr * K_Q[q], 14))
    m = q // 2
    out = [0] * q
    for axis in range(2):
        t = v[axis]
        for k in range(m):
            if k > 0:
                t = (1 << (m - k)) * 1024 - abs(t)
            out[2 * k + axis] = int(sat_s(rs(t * g, 14), 8, counter))
    return out
