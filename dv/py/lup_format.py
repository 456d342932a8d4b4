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
        self.unresolved = 0
        self.resolved_gain = 0.0  # largest |x| of a resolved user, in value units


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
PRECISION_ONE = 256
TANH = fround(4096 * np.tanh(np.arange(129) / 8))
SECH = fround(4096 / np.cosh(np.arange(129) / 8) ** 2)
N_Q = {2: 46341, 4: 41449, 6: 40450, 8: 40211}
V_Q = {2: 32768, 4: 26214, 6: 24966, 8: 24672}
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


def vp(re, im, top=7):
    """Variable-point operand; top is 8 for the 20-bit gain sums of the bias engine."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    exp = np.full(re.shape, top, dtype=np.int64)
    for e in range(top, -1, -1):
        fits = ((re >> e) >= -VP_LIM) & ((re >> e) <= VP_LIM - 1) & ((im >> e) >= -VP_LIM) & ((im >> e) <= VP_LIM - 1)
        exp = np.where(fits, e, exp)
    return re >> exp, im >> exp, exp


def recip(x):
    """Returns (T, p) with 1/x ~ T * 2^-(p + 7) in the value domain, T u24 with LSB 2^-22."""
    x = np.asarray(x, dtype=np.int64)
    p = msb(x)
    n = np.where(p <= 15, x << np.maximum(15 - p, 0), x >> np.maximum(p - 15, 0))
    t0 = RECIP[(n >> 7) & 255]
    d = (np.int64(1) << 32) - n * t0
    return rs(t0 * d, 24), p


def loading(noise_var, precisions, users, columns):
    """l[c] of every active column; interference columns take a precision of 1.0."""
    r = list(precisions[:users]) + [PRECISION_ONE] * (columns - users)
    return [int(rs(noise_var * int(r[c]), 8)) for c in range(columns)]


def bpu(hr, hi, users, noise_var, counter, columns=None, precisions=None, unresolved=None):
    """hr, hi: [64][slots] rows as they leave the FFT, with 8 or 16 user slots.

    The matrix has `columns` active columns (the users, then the interference
    vectors, default the users alone), and the bias engine serves the users.
    Returns W (s16 pairs [64][slots]), inv_bias and sinr. With the users'
    precisions (a soft-input job) it returns SoftTerms instead. A list given as
    unresolved receives the basepoint's flags of every slot.
    """
    if columns is None:
        columns = users
    soft = precisions is not None
    load = loading(noise_var, precisions, users, columns) if soft else [noise_var] * columns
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
                gr = g_r[i, j] + (load[i] if i == j else 0)
                gi = 0 if i == j else g_i[i, j]
                a_r[i, j] = sat_s(rs(gr, 4), 24, counter)
                a_i[i, j] = sat_s(rs(gi, 4), 24, counter) if i != j else 0
        if i >= columns:
            a_r[i, i] = 1 << 20
    l_r = np.zeros((slots, slots), dtype=np.int64)
    l_i = np.zeros((slots, slots), dtype=np.int64)
    r = np.zeros(slots, dtype=np.int64)
    floor_add = [0] * slots
    for j in range(slots):
        d = int(a_r[j, j])
        if d < (1 << 6):
            floor_add[j] = (1 << 6) - d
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
    def forward(start_r, start_i):
        """L z = v from the initial values of each row's running sum."""
        z_r = np.zeros(slots, dtype=np.int64)
        z_i = np.zeros(slots, dtype=np.int64)
        for i in range(slots):
            cnt = counter if i < columns else None
            acc_r = start_r(i, cnt)
            acc_i = start_i(i, cnt)
            for k in range(i):
                p_r = l_r[i, k] * z_r[k] - l_i[i, k] * z_i[k]
                p_i = l_r[i, k] * z_i[k] + l_i[i, k] * z_r[k]
                acc_r = sat_s(acc_r - rs(p_r, 13), 24, cnt)
                acc_i = sat_s(acc_i - rs(p_i, 13), 24, cnt)
            z_r[i] = sat_s(rs(acc_r * r[i], 24), 16, cnt)
            z_i[i] = sat_s(rs(acc_i * r[i], 24), 16, cnt)
        return z_r, z_i

    def back(z_r, z_i, start):
        """L^H w = z, each row's running sum starting from start(z, cnt)."""
        wa_r = np.zeros(slots, dtype=np.int64)
        wa_i = np.zeros(slots, dtype=np.int64)
        for i in range(slots - 1, -1, -1):
            cnt = counter if i < columns else None
            acc_r = start(z_r[i], cnt)
            acc_i = start(z_i[i], cnt)
            for k in range(slots - 1, i, -1):
                # conj(L[k][i]) * w[k]
                p_r = l_r[k, i] * wa_r[k] + l_i[k, i] * wa_i[k]
                p_i = l_r[k, i] * wa_i[k] - l_i[k, i] * wa_r[k]
                acc_r = sat_s(acc_r - rs(p_r, 20), 24, cnt)
                acc_i = sat_s(acc_i - rs(p_i, 20), 24, cnt)
            wa_r[i] = sat_s(rs(acc_r * r[i], 17), 24, cnt)
            wa_i[i] = sat_s(rs(acc_i * r[i], 17), 24, cnt)
        return wa_r, wa_i

    w_r = np.zeros((ANTENNAS, slots), dtype=np.int64)
    w_i = np.zeros((ANTENNAS, slots), dtype=np.int64)
    for b in range(ANTENNAS):
        z_r, z_i = forward(lambda i, cnt: sat_s(hr[b, i] << 8, 24, cnt),
                          lambda i, cnt: sat_s(-hi[b, i] << 8, 24, cnt))
        wa_r, wa_i = back(z_r, z_i, lambda v, cnt: v << 4)
        for i in range(slots):
            cnt = counter if i < columns else None
            w_r[b, i] = sat_s(rs(wa_r[i], 14 - W_FRAC), 16, cnt)
            w_i[b, i] = sat_s(rs(wa_i[i], 14 - W_FRAC), 16, cnt)

    # unit columns: w_j = column j of A_f^-1 diag(lambda) = I - T
    unit_r = np.zeros((columns, slots), dtype=np.int64)
    unit_i = np.zeros((columns, slots), dtype=np.int64)
    if soft:
        for j in range(columns):
            total = load[j] + 16 * floor_add[j]
            shift = (18 - int(msb(total))) // 2 if total > 0 else 0
            z_r, z_i = forward(lambda i, cnt: sat_s(rs(total, 1 - shift), 24, cnt) if i == j else 0,
                              lambda i, cnt: 0)
            unit_r[j], unit_i[j] = back(z_r, z_i, lambda v, cnt: sat_s(rs(v, shift - 4), 24, cnt))
    # bias engine, with the gain x of each user's row on the other active columns
    inv_bias = np.zeros(slots, dtype=np.int64)
    sinr = np.zeros(slots, dtype=np.int64)
    flags = np.zeros(slots, dtype=bool)
    gain_r = np.zeros(slots, dtype=np.int64)
    gain_i = np.zeros(slots, dtype=np.int64)
    column_r = hr[:, :columns].sum(axis=1)
    column_i = hi[:, :columns].sum(axis=1)
    for u in range(users):
        mw_r, mw_i, ew = vp(w_r[:, u], w_i[:, u])
        mh_r, mh_i, eh = vp(hr[:, u], hi[:, u])
        mu_acc = int(np.sum((mw_r * mh_r - mw_i * mh_i) << (ew + eh)))
        mg_r, mg_i, eg = vp(column_r - hr[:, u], column_i - hi[:, u], top=8)
        x_r = int(np.sum((mw_r * mg_r - mw_i * mg_i) << (ew + eg)))
        x_i = int(np.sum((mw_r * mg_i + mw_i * mg_r) << (ew + eg)))
        gain_r[u] = sat_s(rs(x_r, W_FRAC + 3), 16)
        gain_i[u] = sat_s(rs(x_i, W_FRAC + 3), 16)
        mu_raw = int(rs(mu_acc, 9 - (10 - W_FRAC)))
        mu = int(np.clip(mu_raw, 1, (1 << 16) - 1))
        flags[u] = floor_add[u] != 0 or mu_raw > (1 << 16) + (1 << 12)
        t, p = recip(mu)
        inv_bias[u] = sat_u(rs_var(t, p - 5), 16, counter)
        if soft:
            sinr[u] = mu
            continue
        tq, pq = recip((1 << 16) - mu)
        sinr[u] = sat_u(rs_var(mu * tq, 17 + pq), 22, counter)
        gain_power = int(gain_r[u]) ** 2 + int(gain_i[u]) ** 2
        if gain_power << 6 > max(mu * ((1 << 16) - mu), 1 << 28):
            flags[u] = True
        if flags[u]:
            sinr[u] = 0
    if not soft:
        note_unresolved(counter, unresolved, flags, gain_r, gain_i, users)
        return w_r, w_i, inv_bias, sinr

    # effective channel and noise term
    t_r = np.zeros((slots, slots), dtype=np.int64)
    t_i = np.zeros((slots, slots), dtype=np.int64)
    noise = np.zeros(slots, dtype=np.int64)
    for u in range(users):
        for j in range(users):
            if j != u:
                t_r[u, j] = sat_s(rs(-unit_r[j, u], 8), 16, counter)
                t_i[u, j] = sat_s(rs(-unit_i[j, u], 8), 16, counter)
        own = int(np.sum(w_r[:, u] ** 2 + w_i[:, u] ** 2))
        interference = sum(int(unit_r[c, u]) ** 2 + int(unit_i[c, u]) ** 2 for c in range(users, columns))
        noise[u] = int(sat_u(rs(noise_var * own + (interference << 6), 24), 24, counter))

        # the gain that the cancellation does not know of; the interference columns' terms
        # are formed like T and never counted
        d_r = int(gain_r[u])
        d_i = int(gain_i[u])
        for j in range(columns):
            if j == u:
                continue
            if j < users:
                d_r -= int(t_r[u, j])
                d_i -= int(t_i[u, j])
            else:
                d_r -= int(sat_s(rs(-unit_r[j, u], 8), 16))
                d_i -= int(sat_s(rs(-unit_i[j, u], 8), 16))
        if d_r * d_r + d_i * d_i > max(int(noise[u]) << 4, 1 << 22):
            flags[u] = True

        # an unresolved user takes the largest term, after the formula's saturation is counted
        if flags[u]:
            noise[u] = (1 << 24) - 1
    note_unresolved(counter, unresolved, flags, gain_r, gain_i, users)
    return SoftTerms(w_r, w_i, inv_bias, sinr, t_r, t_i, noise)


def note_unresolved(counter, unresolved, flags, gain_r, gain_i, users):
    counter.unresolved += int(np.count_nonzero(flags[:users]))
    for u in range(users):
        if not flags[u]:
            gain = float(np.hypot(int(gain_r[u]), int(gain_i[u]))) / 4096
            counter.resolved_gain = max(counter.resolved_gain, gain)
    if unresolved is not None:
        unresolved.append(flags.copy())


class SoftTerms(tuple):
    """Terms of a soft-input basepoint or lane: W, inv_bias, mu (in the SINR term's
    field), T and n. Interpolation keeps the type."""

    def __new__(cls, *fields):
        return super().__new__(cls, fields)

    w_r = property(lambda self: self[0])
    w_i = property(lambda self: self[1])
    inv_bias = property(lambda self: self[2])
    mu = property(lambda self: self[3])
    t_r = property(lambda self: self[4])
    t_i = property(lambda self: self[5])
    noise = property(lambda self: self[6])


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


def interpolate_group(terms, valid_lanes, stride):
    """Terms of every valid lane of a group from the terms of its basepoint lanes.

    terms maps each basepoint lane to a tuple of arrays, such as bpu's
    (w_r, w_i, inv_bias, sinr); every array of the tuple is interpolated.
    """
    _, sources = lane_sources(valid_lanes, stride)
    lanes = []
    for a, b, c in sources:
        values = [interp(terms[a][i], terms[b][i], c) for i in range(len(terms[a]))]
        lanes.append(SoftTerms(*values) if isinstance(terms[a], SoftTerms) else tuple(values))
    return lanes


# soft input: soft mapper, cancellation, interference power and per-element SINR

def sign_moments(byte):
    """TANH and SECH entries of one prior byte."""
    byte = int(byte)
    t = int(TANH[byte]) if byte >= 0 else -int(TANH[-byte])
    return t, int(SECH[abs(byte)])


def soft_symbol(prior, q):
    """Mean xh (s16 pair, LSB 2^-14) and variance e (u16, LSB 2^-14) of one user's
    symbol from its Q prior bytes."""
    m = q // 2
    means = []
    variances = []
    for axis in range(2):
        signs = [sign_moments(prior[2 * k + axis]) for k in range(m)]
        levels = [0] * m
        levels[m - 1] = 1 << 12
        for k in range(m - 2, -1, -1):
            levels[k] = (1 << (m - 1 - k + 12)) - int(rs(signs[k + 1][0] * levels[k + 1], 12))
        means.append(signs[0][0] * levels[0])
        variances.append(sum(signs[k][1] * int(rs(levels[k] * levels[k], 12)) for k in range(m)))
    xh_r = int(rs(means[0] * N_Q[q], 25 + m))
    xh_i = int(rs(means[1] * N_Q[q], 25 + m))
    e = int(rs((variances[0] + variances[1]) * V_Q[q], 24 + 2 * m))
    return xh_r, xh_i, e


def element_sinr(mu, npi):
    """mu^2 / npi, u22 with LSB 2^-6; the clamp is not a saturation event."""
    if npi == 0:
        return (1 << 22) - 1
    tn, pn = recip(npi)
    a = int(rs(mu * int(tn), 16))
    return int(np.clip(rs(mu * a, int(pn) - 5), 0, (1 << 22) - 1))


def cancel_user(lane_terms, x_r, x_i, u, users, soft_symbols, counter=None):
    """xs of user u (s16 pair, LSB 2^-13) and its per-element SINR."""
    t_r = lane_terms.t_r
    t_i = lane_terms.t_i
    acc_r = acc_i = 0
    npi = int(lane_terms.noise[u]) << 16
    for j in range(users):
        if j == u:
            continue
        xh_r, xh_i, e = soft_symbols[j]
        tr, ti = int(t_r[u, j]), int(t_i[u, j])
        acc_r += tr * xh_r - ti * xh_i
        acc_i += tr * xh_i + ti * xh_r
        npi += (tr * tr + ti * ti) * e
    xs_r = int(sat_s(int(x_r) - int(rs(acc_r, 13)), 16, counter))
    xs_i = int(sat_s(int(x_i) - int(rs(acc_i, 13)), 16, counter))
    return xs_r, xs_i, element_sinr(int(lane_terms.mu[u]), npi)


# channel sets and group-segments

JOB_SYMBOLS = 13


def set_first_symbols(field, symbols):
    """First data symbol of each channel set. Set 0 starts at symbol 0, and only
    the starts below S count, as in the region check of the descriptor."""
    return [0] + [s for s in range(1, min(symbols, JOB_SYMBOLS)) if (field >> s) & 1]


class JobResult:
    def __init__(self, users, symbols, nsc, qm):
        self.llr = [np.zeros(symbols * nsc * qm[u], dtype=np.int64) for u in range(users)]
        self.z_r = [np.zeros(symbols * nsc, dtype=np.int64) for _ in range(users)]
        self.z_i = [np.zeros(symbols * nsc, dtype=np.int64) for _ in range(users)]
        self.fft = Counter()
        self.bpu = Counter()
        self.eq = Counter()
        self.llr_unit = Counter()
        self.matrices = 0

    @property
    def saturations(self):
        return sum(c.saturations for c in (self.fft, self.bpu, self.eq, self.llr_unit))

    @property
    def floors(self):
        return self.bpu.floors

    @property
    def gated(self):
        return self.eq.gated


class Job:
    """One job of the block, worked in group-segments.

    Channel estimates are indexed [set][basepoint][column] and received
    vectors [symbol][subcarrier], each a vector of the 64 antennas as the job
    places it in memory (int arrays of re and im). Group g with set d builds
    its matrices from set d's estimates and detects the data symbols of set d.
    With set_starts of zero the job has one set, as in release 1.2. A job with
    the users' precisions has soft input, and its run takes each user's prior
    bytes in the order of its LLRs.
    """

    def __init__(self, users, symbols, stride, nsc, noise_var, qm=None, interferers=0,
                 mode=0, thr_data=0, thr_matrix=0, set_starts=0, slots=USERS, fr1=False,
                 precisions=None):
        self.users = users
        self.precisions = None if precisions is None else [int(r) for r in precisions[:users]]
        self.columns = users + interferers
        self.symbols = symbols
        self.stride = stride
        self.nsc = nsc
        self.noise_var = noise_var
        self.qm = list(qm) if qm is not None else [8] * users
        self.slots = slots
        self.fr1 = fr1
        self.beamspace = mode == 1 and not fr1
        self.thr_data = 0 if fr1 else thr_data
        self.thr_matrix = 0 if fr1 else thr_matrix
        self.starts = set_first_symbols(set_starts, symbols)
        self.set_starts = set_starts
        self.groups = (nsc + LANES - 1) // LANES
        first = 0
        self.group_first_basepoint = []
        for g in range(self.groups):
            self.group_first_basepoint.append(first)
            first += len(lane_sources(self.group_lanes(g), stride)[0])
        self.basepoints = first

    @property
    def sets(self):
        return len(self.starts)

    def set_symbols(self, d):
        end = self.starts[d + 1] if d + 1 < self.sets else self.symbols
        return range(self.starts[d], end)

    def set_middle_symbol(self, d):
        """The symbol whose channel set d's estimates stand for, the lower middle one
        for an even count."""
        symbols = self.set_symbols(d)
        return symbols[(len(symbols) - 1) // 2]

    def symbol_set(self, s):
        return max(d for d, first in enumerate(self.starts) if first <= s)

    def group_lanes(self, g):
        return min(LANES, self.nsc - LANES * g)

    def segments(self):
        """(group, set) in the order the block works them."""
        return [(g, d) for g in range(self.groups) for d in range(self.sets)]

    def basepoint_terms(self, h_r, h_i, fft_counter, bpu_counter):
        """W, inv_bias and sinr of one basepoint from its C vectors [column][antenna]."""
        h_r = np.asarray(h_r, dtype=np.int64)
        h_i = np.asarray(h_i, dtype=np.int64)
        if self.beamspace:
            h_r, h_i = fft64(h_r, h_i, fft_counter)
        rows_r = np.zeros((ANTENNAS, self.slots), dtype=np.int64)
        rows_i = np.zeros((ANTENNAS, self.slots), dtype=np.int64)
        rows_r[:, :self.columns] = h_r.T
        rows_i[:, :self.columns] = h_i.T
        return bpu(rows_r, rows_i, self.users, self.noise_var, bpu_counter, self.columns,
                   self.precisions)

    def group_terms(self, h_r, h_i, g, d, fft_counter, bpu_counter):
        """Terms of every valid lane of group g built from the estimates of set d.

        h_r, h_i hold the job's estimates, [set][basepoint][column][antenna].
        """
        bps, _ = lane_sources(self.group_lanes(g), self.stride)
        terms = {}
        for i, lane in enumerate(bps):
            p = self.group_first_basepoint[g] + i
            terms[lane] = self.basepoint_terms(h_r[d][p], h_i[d][p], fft_counter, bpu_counter)
        return interpolate_group(terms, self.group_lanes(g), self.stride)

    def detect(self, lane_terms, y_r, y_i, fft_counter, eq_counter, llr_counter, priors=None):
        """One lane of one symbol: z (s16 pairs of the users) and each user's LLR bytes.

        A soft-input job gives the lane's prior bytes of every user.
        """
        w_r, w_i, inv_bias, sinr = lane_terms[:4]
        y_r = np.asarray(y_r, dtype=np.int64)
        y_i = np.asarray(y_i, dtype=np.int64)
        if self.beamspace:
            y_r, y_i = fft64(y_r, y_i, fft_counter)
        x_r, x_i = equalize(w_r, w_i, y_r, y_i, self.users, self.thr_data, self.thr_matrix,
                            eq_counter, gating=not self.fr1)
        active = np.arange(self.slots) < self.users
        if self.precisions is not None:
            symbols = [soft_symbol(priors[j], self.qm[j]) for j in range(self.users)]
            sinr = np.zeros(self.slots, dtype=np.int64)
            for u in range(self.users):
                x_r[u], x_i[u], sinr[u] = cancel_user(lane_terms, x_r[u], x_i[u], u, self.users,
                                                      symbols, llr_counter)
        z_r, z_i = unbias(x_r, x_i, inv_bias, llr_counter, active)
        bits = [llr(int(z_r[u]), int(z_i[u]), int(sinr[u]), self.qm[u], llr_counter)
                for u in range(self.users)]
        return z_r[:self.users], z_i[:self.users], bits

    def run(self, h_r, h_i, y_r, y_i, priors=None):
        """Every LLR, estimate and statistic of the job."""
        result = JobResult(self.users, self.symbols, self.nsc, self.qm)
        for g, d in self.segments():
            lanes = self.group_terms(h_r, h_i, g, d, result.fft, result.bpu)
            result.matrices += len(lane_sources(self.group_lanes(g), self.stride)[0])
            for s in self.set_symbols(d):
                for lane, terms in enumerate(lanes):
                    k = LANES * g + lane
                    n = s * self.nsc + k
                    lane_priors = None
                    if self.precisions is not None:
                        lane_priors = [priors[u][n * self.qm[u]:(n + 1) * self.qm[u]]
                                       for u in range(self.users)]
                    z_r, z_i, bits = self.detect(terms, y_r[s][k], y_i[s][k], result.fft,
                                                 result.eq, result.llr_unit, lane_priors)
                    for u in range(self.users):
                        q = self.qm[u]
                        result.llr[u][n * q:(n + 1) * q] = bits[u]
                        result.z_r[u][n] = z_r[u]
                        result.z_i[u][n] = z_i[u]
        return result
