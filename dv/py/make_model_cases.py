#!/usr/bin/env python3
"""Cross-check cases of the SystemVerilog reference model.

Inputs come from a fixed seed and expected outputs from the NumPy model of the
number format. Each file starts with its stage name and case count, which the
sets with interference vectors, channel sets or soft input precede with a note
line. The channel-set and soft-input cases are whole jobs, their inputs and
results in one block each. A basepoint case ends with the flag of each user slot
that the bias engine finds unresolved.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import lup_format as fmt  # noqa: E402
import lup_priors as priors_mod  # noqa: E402

ANTENNAS = fmt.ANTENNAS
LANES = fmt.LANES
USERS = fmt.USERS
MODULATIONS = (2, 4, 6, 8)
NOMINAL_RMS = 512.0  # per entry, 2^-6 of full scale
NOISE_30DB = 262  # 2^-12 / 1000 with LSB 2^-30


def s16(v):
    return np.clip(np.floor(np.asarray(v, dtype=np.float64) + 0.5), -32768, 32767).astype(np.int64)


def gauss_pair(rng, shape, rms):
    scale = rms / np.sqrt(2.0)
    return s16(rng.standard_normal(shape) * scale), s16(rng.standard_normal(shape) * scale)


def noise_for_snr(snr_db):
    return int(np.floor(2.0**18 / 10.0 ** (snr_db / 10.0) + 0.5))


class CaseFile:
    def __init__(self, path, title, note=None):
        self.path = path
        self.title = title
        self.note = note
        self.blocks = []

    def add(self, words, *arrays):
        lines = [" ".join(str(w) for w in words)]
        for array in arrays:
            flat = np.asarray(array, dtype=np.int64).reshape(-1)
            for start in range(0, flat.size, 16):
                lines.append(" ".join(str(int(v)) for v in flat[start:start + 16]))
        self.blocks.append(lines)

    def write(self):
        cases = sum(1 for block in self.blocks if block[0].startswith("case "))
        with open(self.path, "w", encoding="ascii") as out:
            if self.note:
                out.write(f"# {self.note}\n")
            out.write(f"{self.title} {cases}\n")
            for block in self.blocks:
                out.write("\n".join(block) + "\n")


# beamspace FFT

def fft_inputs(rng):
    cases = []
    n = np.arange(ANTENNAS)
    for level in (6, 9, 12, 13, 14, 15):
        for trial in range(4):
            top = (1 << level) - 1
            cases.append((f"uniform_l{level}_{trial}",
                          rng.integers(-top - 1, top + 1, ANTENNAS),
                          rng.integers(-top - 1, top + 1, ANTENNAS)))
    for beam in (0, 1, 17, 32, 63):
        for amplitude in (3900.0, 32767.0):
            phase = rng.uniform(0, 2 * np.pi)
            angle = 2 * np.pi * beam * n / 64 + phase
            cases.append((f"tone_b{beam}_a{int(amplitude)}",
                          s16(amplitude * np.cos(angle)), s16(amplitude * np.sin(angle))))
    for re, im in ((32767, 0), (32767, 32767), (-32768, -32768), (-32768, 32767), (4095, -4096)):
        cases.append((f"const_{re}_{im}", np.full(ANTENNAS, re), np.full(ANTENNAS, im)))
    alternating = np.where(n % 2 == 0, 32767, -32768)
    cases.append(("alternating", alternating, -alternating - 1))
    cases.append(("impulse_min", np.where(n == 0, -32768, 0), np.where(n == 0, -32768, 0)))
    extremes = rng.choice(np.array([-32768, 32767]), (2, ANTENNAS))
    cases.append(("random_extremes", extremes[0], extremes[1]))
    return cases


def make_fft(rng, path):
    out = CaseFile(path, "fft")
    for name, xr, xi in fft_inputs(rng):
        counter = fmt.Counter()
        yr, yi = fmt.fft64(xr, xi, counter)
        out.add(("case", name), xr, xi, yr, yi, [counter.saturations])
    out.write()


# basepoint unit

def zero_padded(hr, hi, users):
    hr = hr.copy()
    hi = hi.copy()
    hr[:, users:] = 0
    hi[:, users:] = 0
    return hr, hi


def bpu_inputs(rng):
    shape = (ANTENNAS, USERS)
    cases = []
    for snr_db in (30.0, 10.0, 0.0, -10.0):
        for users in (1, 3, 8) if USERS == 8 else (1, 3, 8, 11, 16):
            hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
            hr, hi = zero_padded(hr, hi, users)
            cases.append((f"rayleigh_{int(snr_db)}db_u{users}", users, noise_for_snr(snr_db), hr, hi))

    # beamspace line of sight: each user on one or two beams
    for users in (4, 8) if USERS == 8 else (4, 8, 16):
        hr = np.zeros(shape, dtype=np.int64)
        hi = np.zeros(shape, dtype=np.int64)
        for u in range(users):
            beams = rng.choice(ANTENNAS, 2, replace=False)
            for beam, share in zip(beams, (0.9, 0.1)):
                amplitude = 4096.0 * np.sqrt(share)
                phase = rng.uniform(0, 2 * np.pi)
                hr[beam, u] = s16(amplitude * np.cos(phase))
                hi[beam, u] = s16(amplitude * np.sin(phase))
            small_r, small_i = gauss_pair(rng, ANTENNAS, 40.0)
            hr[:, u] += small_r
            hi[:, u] += small_i
        cases.append((f"los_u{users}", users, NOISE_30DB, hr, hi))

    # two users on almost the same beam, small noise: W entries clip
    hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
    dr, di = gauss_pair(rng, ANTENNAS, 4.0)
    hr[:, 1] = hr[:, 0] + dr
    hi[:, 1] = hi[:, 0] + di
    hr, hi = zero_padded(hr, hi, 4)
    cases.append(("near_collinear_u4", 4, 4, hr, hi))

    # rank-deficient pairs with zero noise: floored pivot
    pairs = ((2, 0, 1), (8, 3, 5), (5, 0, 4))
    if USERS > 8:
        pairs += ((16, 9, 14), (11, 2, 10))
    for users, first, second in pairs:
        hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
        hr[:, second] = hr[:, first]
        hi[:, second] = hi[:, first]
        hr, hi = zero_padded(hr, hi, users)
        cases.append((f"rank_deficient_u{users}", users, 0, hr, hi))

    # a lone user with a zero channel, pivot N0 / 16 floored or not
    for noise in (0, 1015, 1016, 1024):
        cases.append((f"zero_channel_n{noise}", 1, noise,
                      np.zeros(shape, dtype=np.int64), np.zeros(shape, dtype=np.int64)))

    # strong channel: the Gram matrix and the factor saturate
    for rms in (8192.0, 20000.0):
        hr, hi = gauss_pair(rng, shape, rms)
        hr, hi = zero_padded(hr, hi, 6)
        cases.append((f"strong_rms{int(rms)}", 6, NOISE_30DB, hr, hi))

    # imaginary parts of -2^15 clip in the forward substitution
    hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
    hi[rng.choice(ANTENNAS, 6, replace=False), 0] = -32768
    hi[5, 2] = -32768
    hr[7, 1] = -32768
    hr, hi = zero_padded(hr, hi, 3)
    cases.append(("conj_min_u3", 3, NOISE_30DB, hr, hi))

    # weak channel with large noise: small mu, inverse bias clips
    for rms, noise in ((16.0, 1 << 20), (64.0, 1 << 18), (128.0, 1 << 16)):
        hr, hi = gauss_pair(rng, shape, rms)
        hr, hi = zero_padded(hr, hi, 4)
        cases.append((f"weak_rms{int(rms)}", 4, noise, hr, hi))

    # noiseless nominal channel: mu at the top of its range
    hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
    cases.append((f"noiseless_u{USERS}", USERS, 0, hr, hi))
    hr, hi = gauss_pair(rng, shape, 2048.0)
    hr, hi = zero_padded(hr, hi, 2)
    cases.append(("high_level_u2", 2, 1, hr, hi))
    return cases


# users that the format does not resolve, and ordinary sets beside them

def los_user(rng, sine, amplitude=NOMINAL_RMS):
    """A line-of-sight column of sin(angle) `sine` and a random phase."""
    phase = np.pi * np.arange(ANTENNAS) * sine + rng.uniform(0, 2 * np.pi)
    return amplitude * np.exp(1j * phase)


def estimated(rng, h, noise):
    """Columns [antenna][column] with an estimation error of variance N0 in LSB units."""
    error = np.sqrt(noise / 2.0) * (rng.standard_normal(h.shape) + 1j * rng.standard_normal(h.shape))
    return split(h + error)


def unresolved_inputs(rng):
    """(name, users, noise, hr, hi, floored) of single basepoints. floored lists the users
    whose own pivot is floored, and None marks an ordinary set, where no pivot is floored and
    no user may be unresolved."""
    shape = (ANTENNAS, USERS)
    cases = []

    # user 1 equal to user 0 and an independent user 2: floored up to N0 = 256
    for noise in (0, 256, 1016):
        for trial in range(2):
            hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
            hr[:, 1] = hr[:, 0]
            hi[:, 1] = hi[:, 0]
            hr, hi = zero_padded(hr, hi, 3)
            cases.append((f"equal_pair_n{noise}_{trial}", 3, noise, hr, hi,
                          [1] if noise < 1016 else []))

    # two line-of-sight users 1e-4 apart in sin(angle) beside two others, at 35 dB
    for trial in range(3):
        sine = rng.uniform(-0.85, 0.85)
        h = np.zeros(shape, dtype=complex)
        h[:, 0] = los_user(rng, sine)
        h[:, 1] = los_user(rng, sine + 1e-4)
        for u in (2, 3):
            h[:, u] = los_user(rng, rng.uniform(-0.85, 0.85))
        hr, hi = estimated(rng, h, 83)
        hr, hi = zero_padded(hr, hi, 4)
        cases.append((f"close_los_pair_{trial}", 4, 83, hr, hi, []))

    # ordinary sets at 30 dB, every slot a user, the line-of-sight users half a beam apart
    hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
    cases.append((f"ordinary_rayleigh_u{USERS}", USERS, NOISE_30DB, hr, hi, None))
    for trial in range(2):
        sines = []
        while len(sines) < USERS:
            sine = rng.uniform(-0.85, 0.85)
            if all(abs(sine - other) >= 1 / 64 for other in sines):
                sines.append(sine)
        h = np.stack([los_user(rng, sine) for sine in sines], axis=1)
        hr, hi = estimated(rng, h, NOISE_30DB)
        cases.append((f"ordinary_los_u{USERS}_{trial}", USERS, NOISE_30DB, hr, hi, None))
    return cases


def check_unresolved(name, users, flags, floored, floors, terms, soft):
    """Stops when the NumPy model's marks of one basepoint depart from what the number format
    specification fixes for them."""
    marked = [u for u in range(users) if flags[u]]
    if floors != len(floored or []):
        sys.exit(f"{name}: {floors} floored pivots, expected {len(floored or [])}")
    if floored is None and marked:
        sys.exit(f"{name}: users {marked} unresolved in an ordinary set")
    for u in floored or []:
        if not flags[u]:
            sys.exit(f"{name}: floored user {u} is not unresolved")
    for u in marked:
        if soft and int(terms.noise[u]) != (1 << 24) - 1:
            sys.exit(f"{name}: unresolved user {u} has the noise term {int(terms.noise[u])}")
        if not soft and int(terms[3][u]) != 0:
            sys.exit(f"{name}: unresolved user {u} has the SINR term {int(terms[3][u])}")


def make_bpu(rng, path, extra):
    out = CaseFile(path, "bpu")
    # the earlier cases carry no expectation of their marks
    cases = [case + (False,) for case in bpu_inputs(rng)] + unresolved_inputs(extra)
    for name, users, noise, hr, hi, floored in cases:
        counter = fmt.Counter()
        flags = []
        terms = fmt.bpu(hr, hi, users, noise, counter, unresolved=flags)
        if floored is not False:
            check_unresolved(name, users, flags[0], floored, counter.floors, terms, False)
        out.add(("case", name, users, noise), hr, hi, *terms,
                [counter.saturations, counter.floors], flags[0])
    out.write()


# equalizer

def make_eq(rng, path):
    out = CaseFile(path, "eq")
    shape = (ANTENNAS, USERS)
    matrices = []
    for level in (181.0, 181.0, 1024.0, 8192.0, 23000.0, 40.0):
        matrices.append(gauss_pair(rng, shape, level))
    # exact extremes of the stored range
    matrices.append((rng.choice(np.array([-32768, 32767]), shape),
                     rng.choice(np.array([-32768, 32767]), shape)))
    # sparse matrix of small entries, to gate most terms
    wr, wi = gauss_pair(rng, shape, 181.0)
    small = rng.random(shape) < 0.7
    wr[small] //= 64
    wi[small] //= 64
    matrices.append((wr, wi))
    for index, (wr, wi) in enumerate(matrices):
        out.add(("matrix", index), wr, wi)

    for index, (wr, wi) in enumerate(matrices):
        for trial in range(10):
            users = int(rng.integers(1, USERS + 1))
            level = float(rng.choice([64.0, 512.0, 4096.0, 23000.0]))
            yr, yi = gauss_pair(rng, ANTENNAS, level)
            if trial == 9:
                yr[::3] = -32768
                yi[1::3] = -32768
            gating = trial % 3 != 2
            if trial % 4 == 0:
                thr_data, thr_matrix = 0, 0
            else:
                thr_data = int(rng.integers(0, int(level) + 1))
                thr_matrix = int(rng.integers(0, 600))
            counter = fmt.Counter()
            xr, xi = fmt.equalize(wr, wi, yr, yi, users, thr_data, thr_matrix, counter, gating)
            out.add(("case", f"m{index}_t{trial}", index, users, thr_data, thr_matrix, int(gating)),
                    yr, yi, xr, xi, [counter.saturations, counter.gated])
    out.write()


# LLR unit

def make_llr(rng, path):
    out = CaseFile(path, "llr")
    for trial in range(160):
        users = int(rng.integers(1, USERS + 1))
        qm = rng.choice(np.array(MODULATIONS), USERS)
        level = float(rng.choice([1024.0, 8192.0, 16384.0, 40000.0]))
        xr = s16(rng.standard_normal(USERS) * level)
        xi = s16(rng.standard_normal(USERS) * level)
        if trial % 16 == 15:
            xr[0], xi[0] = -32768, 32767
            xr[1], xi[1] = 32767, -32768
        inv_bias = rng.integers(2048, 16384, USERS)
        inv_bias[rng.random(USERS) < 0.15] = 65535
        sinr = np.floor(2.0 ** rng.uniform(0.0, 22.0, USERS)).astype(np.int64)
        sinr = np.minimum(sinr, (1 << 22) - 1)
        if trial % 20 == 0:
            sinr[0] = (1 << 22) - 1
            sinr[1] = 0
        counter = fmt.Counter()
        active = np.arange(USERS) < users
        zr, zi = fmt.unbias(xr, xi, inv_bias, counter, active)
        llr = np.zeros((USERS, 8), dtype=np.int64)
        for u in range(USERS):
            bits = fmt.llr(int(zr[u]), int(zi[u]), int(sinr[u]), int(qm[u]),
                           counter if u < users else None)
            llr[u, :len(bits)] = bits
        out.add(("case", f"t{trial}", users), qm, xr, xi, inv_bias, sinr, zr, zi, llr,
                [counter.saturations])
    out.write()


# interpolation

SAMPLED_ROWS = (0, 21, 42, 63)


def make_interp(rng, path):
    out = CaseFile(path, "interp")
    units = 4
    wr = rng.integers(-32768, 32768, (units, ANTENNAS, USERS))
    wi = rng.integers(-32768, 32768, (units, ANTENNAS, USERS))
    wr[0, 0, 0], wi[0, 0, 0], wr[1, 0, 0], wi[1, 0, 0] = -32768, 32767, 32767, -32768
    inv_bias = rng.integers(0, 1 << 16, (units, USERS))
    sinr = rng.integers(0, 1 << 22, (units, USERS))
    sinr[0, 0], sinr[1, 0], sinr[3, 0] = (1 << 22) - 1, 0, (1 << 22) - 1
    out.add(("basepoints",), wr, wi, inv_bias, sinr)
    rows = list(SAMPLED_ROWS)
    for stride in (5, 15):
        for valid_lanes in (16, 15, 11, 6, 1):
            _, sources = fmt.lane_sources(valid_lanes, stride)
            for lane, (lane_a, lane_b, c) in enumerate(sources):
                unit_a, unit_b = lane_a // 5, lane_b // 5
                lr = fmt.interp(wr[unit_a][rows], wr[unit_b][rows], c)
                li = fmt.interp(wi[unit_a][rows], wi[unit_b][rows], c)
                out.add(("case", f"s{stride}_v{valid_lanes}_l{lane}", stride, valid_lanes, lane),
                        lr, li, fmt.interp(inv_bias[unit_a], inv_bias[unit_b], c),
                        fmt.interp(sinr[unit_a], sinr[unit_b], c))
    out.write()


# interference-rejection combining: the basepoint unit with C = U + K columns

def irc_note():
    users = " --users 16" if USERS > 8 else ""
    return f"generated by dv/py/make_model_cases.py --irc{users}, do not edit"


def irc_pairs():
    """(U, K) pairs that fill every slot, then two that leave padded slots."""
    if USERS == 8:
        return ((1, 7), (3, 5), (6, 2), (7, 1)), ((2, 3), (4, 2))
    return ((1, 15), (4, 12), (12, 4), (15, 1)), ((5, 6), (9, 3))


def los_columns(rng, hr, hi, columns, amplitude):
    """Columns on one or two beams each, as in a beamspace line-of-sight channel."""
    for c in columns:
        hr[:, c] = 0
        hi[:, c] = 0
        beams = rng.choice(ANTENNAS, 2, replace=False)
        for beam, share in zip(beams, (0.9, 0.1)):
            phase = rng.uniform(0, 2 * np.pi)
            hr[beam, c] = s16(amplitude * np.sqrt(share) * np.cos(phase))
            hi[beam, c] = s16(amplitude * np.sqrt(share) * np.sin(phase))
        small_r, small_i = gauss_pair(rng, ANTENNAS, 40.0)
        hr[:, c] = s16(hr[:, c] + small_r)
        hi[:, c] = s16(hi[:, c] + small_i)


def irc_inputs(rng):
    shape = (ANTENNAS, USERS)
    full, partial = irc_pairs()
    users, interferers = full[2]
    columns = users + interferers
    cases = []

    # K = Umax - U, every slot active
    for snr_db in (30.0, 10.0, 0.0):
        for u, k in full:
            hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
            cases.append((f"rayleigh_{int(snr_db)}db_u{u}_k{k}", u, u + k, noise_for_snr(snr_db),
                          hr, hi))

    # U + K below Umax, padded slots after the interference vectors
    for u, k in partial:
        hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
        hr, hi = zero_padded(hr, hi, u + k)
        cases.append((f"rayleigh_30db_u{u}_k{k}", u, u + k, NOISE_30DB, hr, hi))

    # beamspace line of sight, users and interferers on their own beams
    hr = np.zeros(shape, dtype=np.int64)
    hi = np.zeros(shape, dtype=np.int64)
    los_columns(rng, hr, hi, range(columns), 4096.0)
    cases.append((f"los_u{users}_k{interferers}", users, columns, NOISE_30DB, hr, hi))

    # an interference vector equal to a user's column: rank-deficient with zero noise
    for noise in (0, NOISE_30DB):
        hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
        hr[:, columns - 1] = hr[:, 2]
        hi[:, columns - 1] = hi[:, 2]
        hr, hi = zero_padded(hr, hi, columns)
        cases.append((f"equal_user_n{noise}", users, columns, noise, hr, hi))
    hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
    hr[:, 1] = hr[:, 0]
    hi[:, 1] = hi[:, 0]
    hr, hi = zero_padded(hr, hi, 2)
    cases.append(("equal_user_u1_k1", 1, 2, 0, hr, hi))
    hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
    hr[:, USERS - 1] = hr[:, USERS - 2]
    hi[:, USERS - 1] = hi[:, USERS - 2]
    cases.append((f"equal_interferers_u{USERS - 3}_k3", USERS - 3, USERS, 0, hr, hi))

    # an all-zero interference vector, its pivot N0 / 16 floored or not
    for noise in (0, NOISE_30DB, 1015, 1016):
        hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
        hr[:, columns - 1] = 0
        hi[:, columns - 1] = 0
        hr, hi = zero_padded(hr, hi, columns)
        cases.append((f"zero_vector_n{noise}", users, columns, noise, hr, hi))
    hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
    hr, hi = zero_padded(hr, hi, USERS // 2)
    cases.append((f"zero_vectors_u{USERS // 2}_k{USERS // 2}", USERS // 2, USERS, NOISE_30DB,
                  hr, hi))

    # interferers 10 and 20 dB above a user's power
    for above_db in (10, 20):
        gain = 10.0 ** (above_db / 20.0)
        hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
        strong_r, strong_i = gauss_pair(rng, (ANTENNAS, interferers), NOMINAL_RMS * gain)
        hr[:, users:columns] = strong_r
        hi[:, users:columns] = strong_i
        hr, hi = zero_padded(hr, hi, columns)
        cases.append((f"strong_{above_db}db_u{users}_k{interferers}", users, columns, NOISE_30DB,
                      hr, hi))
        hr = np.zeros(shape, dtype=np.int64)
        hi = np.zeros(shape, dtype=np.int64)
        los_columns(rng, hr, hi, range(users), 4096.0)
        los_columns(rng, hr, hi, range(users, columns), 4096.0 * gain)
        cases.append((f"los_strong_{above_db}db_u{users}_k{interferers}", users, columns,
                      NOISE_30DB, hr, hi))
    return cases


def make_irc(rng, path):
    out = CaseFile(path, "irc", irc_note())
    for name, users, columns, noise, hr, hi in irc_inputs(rng):
        counter = fmt.Counter()
        flags = []
        wr, wi, inv_bias, sinr = fmt.bpu(hr, hi, users, noise, counter, columns, unresolved=flags)
        out.add(("case", name, users, columns, noise), hr, hi, wr, wi, inv_bias, sinr,
                [counter.saturations, counter.floors], flags[0])
    out.write()


def make_irc_fft(rng, path):
    """Interference vectors at a user's level and 10 and 20 dB above it."""
    out = CaseFile(path, "fft", irc_note())
    b = np.arange(ANTENNAS)
    for above_db in (0, 10, 20):
        rms = NOMINAL_RMS * 10.0 ** (above_db / 20.0)
        for trial in range(3):
            angle = np.pi * b * np.sin(rng.uniform(-np.pi / 3, np.pi / 3))
            angle = angle + rng.uniform(0, 2 * np.pi)
            tone = (s16(rms * np.cos(angle)), s16(rms * np.sin(angle)))
            cases = ((f"los_{above_db}db_{trial}",) + tone,
                     (f"rayleigh_{above_db}db_{trial}",) + gauss_pair(rng, ANTENNAS, rms))
            for name, xr, xi in cases:
                counter = fmt.Counter()
                yr, yi = fmt.fft64(xr, xi, counter)
                out.add(("case", name), xr, xi, yr, yi, [counter.saturations])
    out.write()


# channel sets: whole jobs, each set's estimates taken from a channel that turns in time

SPACING_HZ = 120e3


def cs_note():
    users = " --users 16" if USERS > 8 else ""
    return f"generated by dv/py/make_model_cases.py --cs{users}, do not edit"


def turning_channel(rng, symbols, nsc, columns, paths=3):
    """[symbol][subcarrier][antenna][column] in LSB units, each path turning by up to 2 rad
    over 12 symbols."""
    s = np.arange(symbols)[:, None, None]
    k = np.arange(nsc)[None, :, None]
    b = np.arange(ANTENNAS)[None, None, :]
    h = np.zeros((symbols, nsc, ANTENNAS, columns), dtype=complex)
    for c in range(columns):
        for _ in range(paths):
            gain = (rng.standard_normal() + 1j * rng.standard_normal()) / np.sqrt(2 * paths)
            angle = rng.uniform(-np.pi / 3, np.pi / 3)
            delay = rng.uniform(0, 300e-9)
            turn = 2.0 / 12 * np.cos(rng.uniform(0, 2 * np.pi))
            h[..., c] += (gain * np.exp(1j * np.pi * b * np.sin(angle))
                          * np.exp(-2j * np.pi * k * SPACING_HZ * delay) * np.exp(1j * turn * s))
    return h * NOMINAL_RMS


def qam_points(rng, bits, shape):
    """Unit-power QAM symbols on the odd-integer grid of each axis."""
    m = 1 << (bits // 2)
    levels = 2 * rng.integers(0, m, shape + (2,)) - (m - 1)
    energy = 2 * (m * m - 1) / 3
    return (levels[..., 0] + 1j * levels[..., 1]) / np.sqrt(energy)


def split(v):
    return s16(np.real(v)), s16(np.imag(v))


def cs_job(rng, name, users, symbols, stride, nsc, set_starts, interferers=0, mode=0, fr1=0,
           thr=(0, 0), qm=None, noise=NOISE_30DB, level=None, duplicate=None):
    """One job with its inputs and the NumPy model's results. level scales one set's estimates
    ({set: gain}), and duplicate makes column 1 of a set equal to column 0 ({set})."""
    columns = users + interferers
    if qm is None:
        qm = [MODULATIONS[u % 4] for u in range(users)]
    qm = list(qm) + [0] * (USERS - users)
    job = fmt.Job(users, symbols, stride, nsc, noise, qm=qm[:users], interferers=interferers,
                  mode=mode, thr_data=thr[0], thr_matrix=thr[1], set_starts=set_starts,
                  slots=USERS, fr1=bool(fr1))
    h = turning_channel(rng, symbols, nsc, columns)

    # set d's estimate: the channel at its middle symbol, the lower one for an even count
    h_r = np.zeros((job.sets, job.basepoints, columns, ANTENNAS), dtype=np.int64)
    h_i = np.zeros_like(h_r)
    for d in range(job.sets):
        middle = job.set_middle_symbol(d)
        gain = (level or {}).get(d, 1.0)
        for g in range(job.groups):
            bps, _ = fmt.lane_sources(job.group_lanes(g), stride)
            for i, lane in enumerate(bps):
                p = job.group_first_basepoint[g] + i
                err_r, err_i = gauss_pair(rng, (ANTENNAS, columns), NOMINAL_RMS / np.sqrt(1000))
                estimate = h[middle, LANES * g + lane] * gain + err_r + 1j * err_i
                if duplicate and d in duplicate:
                    estimate[:, 1] = estimate[:, 0]
                h_r[d, p], h_i[d, p] = split(estimate.T)

    # received vectors of every column's symbols
    x = np.zeros((symbols, nsc, columns), dtype=complex)
    for c in range(columns):
        x[..., c] = qam_points(rng, qm[c] if c < users else 8, (symbols, nsc))
    n_r, n_i = gauss_pair(rng, (symbols, nsc, ANTENNAS), NOMINAL_RMS / np.sqrt(1000))
    y_r, y_i = split(np.einsum("skbc,skc->skb", h, x) + n_r + 1j * n_i)

    result = job.run(h_r, h_i, y_r, y_i)
    header = ("case", name, fr1, users, interferers, symbols, stride, mode, nsc, noise, thr[0],
              thr[1], set_starts, job.sets, job.basepoints)
    expected = []
    for u in range(users):
        expected += [result.z_r[u], result.z_i[u], result.llr[u]]
    counts = [result.fft.saturations, result.bpu.saturations, result.eq.saturations,
              result.llr_unit.saturations, result.floors, result.gated, result.matrices]
    print(f"{name}: {job.sets} sets, {result.matrices} matrices, counts {counts}", flush=True)
    return header, [qm, h_r, h_i, y_r, y_i] + expected + [counts]


def starts_of(*symbols):
    return sum(1 << s for s in symbols)


def cs_cases(rng):
    every = starts_of(*range(1, 13))
    if USERS == 8:
        return [
            cs_job(rng, "two_sets_s15", 8, 13, 15, 24, starts_of(7), qm=[8] * 8),
            cs_job(rng, "two_sets_s5_beamspace", 8, 13, 5, 24, starts_of(7), mode=1),
            cs_job(rng, "thirteen_sets_s5", 4, 13, 5, 24, every),
            cs_job(rng, "thirteen_sets_s15_beamspace", 6, 13, 15, 24, every, mode=1),
            cs_job(rng, "one_symbol", 4, 1, 5, 12, 0),
            cs_job(rng, "two_symbols_two_sets", 3, 2, 15, 12, starts_of(1)),
            cs_job(rng, "last_set_one_symbol", 5, 6, 5, 24, starts_of(3, 5)),
            cs_job(rng, "gating_sets", 8, 4, 5, 12, starts_of(1, 3), mode=1, thr=(400, 300)),
            cs_job(rng, "fr1_sets", 8, 5, 15, 36, starts_of(2, 4), fr1=1, thr=(400, 300)),
            cs_job(rng, "irc_sets_s5", 5, 7, 5, 24, starts_of(2, 5), interferers=3),
            cs_job(rng, "irc_sets_s15_beamspace", 6, 9, 15, 24, starts_of(4, 8), interferers=2,
                   mode=1),
            cs_job(rng, "rank_deficient_set", 4, 4, 5, 12, starts_of(2), noise=0, duplicate={1}),
            cs_job(rng, "strong_set", 6, 3, 15, 12, starts_of(1, 2), level={2: 8.0}),
            cs_job(rng, "strong_set_beamspace", 8, 3, 5, 12, starts_of(1), mode=1,
                   level={1: 16.0}),
        ]
    return [
        cs_job(rng, "two_sets_s15", 16, 13, 15, 24, starts_of(7), qm=[8] * 16),
        cs_job(rng, "thirteen_sets_s15", 16, 13, 15, 12, every),
        cs_job(rng, "thirteen_sets_s5", 8, 13, 5, 12, every),
        cs_job(rng, "irc_sets_s5", 12, 5, 5, 24, starts_of(1, 4), interferers=4),
        cs_job(rng, "last_set_one_symbol", 16, 3, 5, 12, starts_of(2)),
        cs_job(rng, "one_symbol", 10, 1, 15, 12, 0),
        cs_job(rng, "rank_deficient_set", 16, 2, 15, 12, starts_of(1), noise=0, duplicate={1}),
    ]


def make_cs(rng, path):
    out = CaseFile(path, "cs", cs_note())
    for header, arrays in cs_cases(rng):
        out.add(header, *arrays)
    out.write()


# soft input: whole jobs with priors, and plain jobs beside them

def soft_note():
    users = " --users 16" if USERS > 8 else ""
    return f"generated by dv/py/make_model_cases.py --soft{users}, do not edit"


def soft_job(rng, name, users, symbols, stride, nsc, info=0.5, soft=True, interferers=0, mode=0,
             fr1=0, thr=(0, 0), qm=None, noise=NOISE_30DB, set_starts=0, precisions=None,
             duplicate=False, inputs=None):
    """One job with its inputs and the NumPy model's results.

    The priors come from the plant's consistent Gaussian model at mutual information
    info, and the precisions from the priors unless given. duplicate makes column 1
    of every estimate equal to column 0. inputs reuses another case's draws, so
    that a plain job and a soft one see the same slot.

    The block holds the header with the options word last, Q and the precisions
    of every user slot (zero without soft input), H and Y as in the channel-set
    cases, each user's priors in the order of its LLRs when the options word is
    1, each user's z and LLRs, and the seven counts of the channel-set cases.
    """
    columns = users + interferers
    if qm is None:
        qm = [MODULATIONS[u % 4] for u in range(users)]
    qm = list(qm) + [0] * (USERS - users)
    if inputs is None:
        sets = len(fmt.set_first_symbols(set_starts, symbols))
        probe = fmt.Job(users, symbols, stride, nsc, noise, qm=qm[:users], set_starts=set_starts)
        h = turning_channel(rng, symbols, nsc, columns)
        h_r = np.zeros((sets, probe.basepoints, columns, ANTENNAS), dtype=np.int64)
        h_i = np.zeros_like(h_r)
        for d in range(sets):
            middle = probe.set_middle_symbol(d)
            for g in range(probe.groups):
                bps, _ = fmt.lane_sources(probe.group_lanes(g), stride)
                for i, lane in enumerate(bps):
                    p = probe.group_first_basepoint[g] + i
                    err_r, err_i = gauss_pair(rng, (ANTENNAS, columns), NOMINAL_RMS / np.sqrt(1000))
                    estimate = h[middle, LANES * g + lane] + err_r + 1j * err_i
                    if duplicate:
                        estimate[:, 1] = estimate[:, 0]
                    h_r[d, p], h_i[d, p] = split(estimate.T)
        bits = [rng.integers(0, 2, (symbols, nsc, qm[u])) for u in range(users)]
        x = np.zeros((symbols, nsc, columns), dtype=complex)
        for c in range(columns):
            if c < users:
                x[..., c] = priors_mod.nr_symbol(bits[c], qm[c])
            else:
                x[..., c] = qam_points(rng, 8, (symbols, nsc))
        if duplicate:
            h[..., 1] = h[..., 0]
        n_r, n_i = gauss_pair(rng, (symbols, nsc, ANTENNAS), NOMINAL_RMS / np.sqrt(1000))
        y_r, y_i = split(np.einsum("skbc,skc->skb", h, x) + n_r + 1j * n_i)
        prior_seed = int(rng.integers(0, 1 << 62))
        inputs = (h_r, h_i, y_r, y_i, bits, prior_seed)
    h_r, h_i, y_r, y_i, bits, prior_seed = inputs

    header_precisions = [0] * USERS
    priors = None
    if soft:
        drawn = priors_mod.draw_priors(prior_seed, info, bits)
        priors = [p.reshape(-1) for p in drawn]
        if precisions is None:
            precisions = [priors_mod.precision(drawn[u], qm[u]) for u in range(users)]
        header_precisions[:users] = precisions
    job = fmt.Job(users, symbols, stride, nsc, noise, qm=qm[:users], interferers=interferers,
                  mode=mode, thr_data=thr[0], thr_matrix=thr[1], set_starts=set_starts,
                  slots=USERS, fr1=bool(fr1), precisions=header_precisions if soft else None)
    result = job.run(h_r, h_i, y_r, y_i, priors)
    header = ("case", name, fr1, users, interferers, symbols, stride, mode, nsc, noise, thr[0],
              thr[1], set_starts, job.sets, job.basepoints, int(soft))
    arrays = [qm, header_precisions, h_r, h_i, y_r, y_i]
    if soft:
        arrays += priors
    for u in range(users):
        arrays += [result.z_r[u], result.z_i[u], result.llr[u]]
    counts = [result.fft.saturations, result.bpu.saturations, result.eq.saturations,
              result.llr_unit.saturations, result.floors, result.gated, result.matrices]
    arrays.append(counts)
    print(f"{name}: soft {int(soft)}, precisions {header_precisions[:users]}, counts {counts}",
          flush=True)
    return header, arrays, inputs


def soft_cases(rng):
    top = 65535
    cases = []

    def add(*args, **kwargs):
        header, arrays, inputs = soft_job(rng, *args, **kwargs)
        cases.append((header, arrays))
        return inputs

    if USERS == 8:
        for q in MODULATIONS:
            add(f"all_q{q}", 4, 2, 5, 24, info=0.5, qm=[q] * 4)
        add("mixed_q_s15", 8, 2, 15, 24, info=0.5)
        add("one_user", 1, 2, 5, 24, info=0.9, qm=[8])
        add("full_u5_k3", 5, 2, 5, 24, info=0.5, interferers=3)
        add("full_u8", 8, 1, 15, 24, info=0.9, qm=[8] * 8)
        add("zero_priors", 6, 2, 5, 24, info=0.0)
        add("zero_priors_r_one", 6, 2, 15, 24, info=0.0, precisions=[256] * 6)
        add("saturated_priors", 4, 2, 5, 24, info=1.0, qm=[8, 6, 4, 2])
        add("saturated_priors_k2", 4, 1, 15, 24, info=1.0, interferers=2, precisions=[top] * 4)
        add("rank_deficient", 3, 2, 5, 12, info=0.5, noise=0, duplicate=True)
        add("rank_deficient_saturated", 2, 1, 15, 12, info=1.0, noise=0, duplicate=True,
            qm=[8, 8])
        add("partial_group_v4", 5, 2, 5, 36, info=0.5)
        add("partial_group_v12_s15", 5, 2, 15, 60, info=0.5)
        add("mixed_precisions", 4, 2, 5, 24, info=0.5, precisions=[256, 300, 4096, top])
        add("beamspace", 6, 2, 5, 24, info=0.5, mode=1, thr=(64, 16))
        add("fr1_sets", 4, 4, 15, 24, info=0.5, fr1=1, set_starts=starts_of(2))
        add("low_snr", 4, 2, 5, 24, info=0.5, noise=noise_for_snr(0.0))

        # the same slot alternately without and with soft input
        inputs = add("alternate_plain_0", 4, 2, 5, 24, soft=False)
        add("alternate_soft_1", 4, 2, 5, 24, info=0.5, inputs=inputs)
        add("alternate_plain_2", 4, 2, 5, 24, soft=False, inputs=inputs)
        add("alternate_soft_3", 4, 2, 5, 24, info=0.9, inputs=inputs)

        # At 30 dB the cancellation term of most elements is below an LSB of x, so these
        # cases carry the cancellation and the per-element SINR into the LLRs.
        add("low_snr_u8_s15", 8, 2, 15, 24, info=0.9, noise=noise_for_snr(10.0))
        add("low_snr_k3_beamspace", 5, 2, 5, 24, info=0.5, interferers=3, mode=1, thr=(64, 16),
            noise=noise_for_snr(10.0))
        add("low_snr_partial_group", 6, 2, 15, 36, info=0.9, qm=[2, 4, 6, 8, 8, 8],
            noise=noise_for_snr(0.0))

        # two users on one beam, no noise, r = 1
        add("rank_deficient_r_one", 2, 2, 5, 12, info=0.5, noise=0, duplicate=True,
            precisions=[256, 256])

        # the same with a noise variance that still floors user 1's pivot
        add("rank_deficient_n256", 2, 2, 5, 12, info=0.5, noise=256, duplicate=True,
            precisions=[256, 256])
        return cases

    add("mixed_q_s15", 16, 1, 15, 24, info=0.5)
    add("one_user", 1, 2, 5, 24, info=0.9, qm=[8])
    add("full_u12_k4", 12, 1, 5, 24, info=0.5, interferers=4)
    add("zero_priors", 10, 1, 5, 24, info=0.0)
    add("saturated_priors", 16, 1, 15, 24, info=1.0)
    add("rank_deficient", 3, 1, 5, 12, info=0.5, noise=0, duplicate=True)
    add("partial_group_v4", 8, 1, 5, 36, info=0.5)
    inputs = add("alternate_plain_0", 9, 1, 15, 24, soft=False)
    add("alternate_soft_1", 9, 1, 15, 24, info=0.5, inputs=inputs)
    add("low_snr", 16, 1, 5, 24, info=0.9, noise=noise_for_snr(10.0))
    add("low_snr_k4", 12, 1, 15, 36, info=0.5, interferers=4, noise=noise_for_snr(5.0))
    add("rank_deficient_r_one", 2, 1, 15, 12, info=0.5, noise=0, duplicate=True,
        precisions=[256, 256])
    add("rank_deficient_n256", 2, 1, 15, 12, info=0.5, noise=256, duplicate=True,
        precisions=[256, 256])
    return cases


def make_soft(rng, path):
    out = CaseFile(path, "soft", soft_note())
    for header, arrays in soft_cases(rng):
        out.add(header, *arrays)
    out.write()


def soft_bpu_inputs(rng, late):
    """(name, users, columns, noise, precisions, hr, hi) of single basepoints.

    Cases added after the first set draw from `late`, so that the earlier cases
    and the whole jobs behind them keep their inputs.
    """
    shape = (ANTENNAS, USERS)
    full, partial = irc_pairs()
    top = 65535
    cases = []
    for users in (1, 3, USERS):
        hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
        hr, hi = zero_padded(hr, hi, users)
        precisions = [int(v) for v in rng.integers(256, top + 1, users)]
        cases.append((f"rayleigh_u{users}", users, users, NOISE_30DB, precisions, hr, hi))
    for u, k in full + partial:
        hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
        hr, hi = zero_padded(hr, hi, u + k)
        precisions = [int(v) for v in rng.integers(256, 4096, u)]
        cases.append((f"irc_u{u}_k{k}", u, u + k, NOISE_30DB, precisions, hr, hi))
    for name, precisions in (("r_one", [256] * 4), ("r_top", [top] * 4),
                             ("r_spread", [256, top, 256, top])):
        for noise in (NOISE_30DB, noise_for_snr(0.0), 0):
            hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
            hr, hi = zero_padded(hr, hi, 4)
            cases.append((f"{name}_n{noise}", 4, 4, noise, precisions, hr, hi))

    # floored pivots: two equal columns, and an all-zero interference vector
    for noise in (0, 1015):
        hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
        hr[:, 1] = hr[:, 0]
        hi[:, 1] = hi[:, 0]
        hr, hi = zero_padded(hr, hi, 3)
        cases.append((f"rank_deficient_n{noise}", 3, 3, noise, [600, 900, 256], hr, hi))
    hr, hi = gauss_pair(rng, shape, NOMINAL_RMS)
    hr[:, 3] = 0
    hi[:, 3] = 0
    hr, hi = zero_padded(hr, hi, 4)
    cases.append(("zero_vector", 3, 4, NOISE_30DB, [700, 256, top], hr, hi))

    # large loadings: weak channels at low SNR, strong channels
    for rms, noise in ((64.0, 1 << 18), (16.0, 1 << 22)):
        hr, hi = gauss_pair(rng, shape, rms)
        hr, hi = zero_padded(hr, hi, 4)
        cases.append((f"weak_rms{int(rms)}", 4, 4, noise, [top, 256, 9000, top], hr, hi))
    hr, hi = gauss_pair(rng, shape, 8192.0)
    hr, hi = zero_padded(hr, hi, 5)
    cases.append(("strong_rms8192", 5, 5, NOISE_30DB, [256, top, 300, 2000, 256], hr, hi))

    # floored users whose noise term the formula saturates as well
    hr, hi = gauss_pair(late, shape, 8192.0)
    hr, hi = zero_padded(hr, hi, 5)
    cases.append(("strong_rms8192_k1", 4, 5, NOISE_30DB, [256] * 4, hr, hi))
    return cases


def make_soft_bpu(rng, path, late, extra):
    """The cases of unresolved users take r = 1.0, apart from a copy of each ordinary set
    with precisions spread from 1 to 16."""
    out = CaseFile(path, "soft_bpu", soft_note())
    cases = [case + (False,) for case in soft_bpu_inputs(rng, late)]
    for name, users, noise, hr, hi, floored in unresolved_inputs(extra):
        cases.append((name, users, users, noise, [256] * users, hr, hi, floored))
        if floored is None:
            spread = [int(v) for v in extra.integers(256, 4097, users)]
            cases.append((f"{name}_spread", users, users, noise, spread, hr, hi, None))
    for name, users, columns, noise, precisions, hr, hi, floored in cases:
        counter = fmt.Counter()
        flags = []
        header = list(precisions) + [0] * (USERS - users)
        terms = fmt.bpu(hr, hi, users, noise, counter, columns, header, unresolved=flags)
        if floored is not False:
            check_unresolved(name, users, flags[0], floored, counter.floors, terms, True)
        out.add(("case", name, users, columns, noise), header, hr, hi, terms.w_r, terms.w_i,
                terms.inv_bias, terms.mu, terms.t_r, terms.t_i, terms.noise,
                [counter.saturations, counter.floors], flags[0])
    out.write()


def make_soft_map(rng, path):
    """Soft symbols of single users' prior bytes; bytes from Q on are zero."""
    out = CaseFile(path, "soft_map", soft_note())
    fixed = (0, 1, -1, 38, 39, -39, 41, 42, -42, 127, -128)
    for q in MODULATIONS:
        patterns = [(f"q{q}_b{b}", [b] * q) for b in fixed]
        for trial in range(12):
            patterns.append((f"q{q}_random{trial}", [int(v) for v in rng.integers(-128, 128, q)]))
        for trial in range(4):
            patterns.append((f"q{q}_small{trial}", [int(v) for v in rng.integers(-8, 9, q)]))
        for name, prior in patterns:
            xh_r, xh_i, e = fmt.soft_symbol(prior, q)
            out.add(("case", name, q), prior + [0] * (8 - q), [xh_r, xh_i, e])
    out.write()


def check_variable_point():
    """Stops when lup_format's variable-point rule departs from the specification."""
    probe_re = np.array([2211, -4097, 2047, -2048, 32767, -32768, 4095])
    probe_im = np.array([-2050, 3, -2049, 0, -1, 5, -4096])
    mant_re, mant_im, exp = fmt.vp(probe_re, probe_im)
    for re, im, got_re, got_im, got_exp in zip(probe_re, probe_im, mant_re, mant_im, exp):
        e = 0
        while not all(-2048 <= (v >> e) <= 2047 for v in (int(re), int(im))):
            e += 1
        if (int(got_re), int(got_im), int(got_exp)) != (int(re) >> e, int(im) >> e, e):
            sys.exit(f"lup_format.vp({re}, {im}) = ({got_re}, {got_im}, {got_exp}), "
                     f"the specification gives ({int(re) >> e}, {int(im) >> e}, {e})")


def check_soft_mapper(rng):
    """Stops when lup_format's soft mapper departs from the mean and variance of the priors
    in floating point by more than the error of its 12-bit tables allows."""
    for q in MODULATIONS:
        for trial in range(400):
            span = 128 if trial % 2 else 20
            prior = [int(v) for v in rng.integers(-span, span, q)]
            xh_r, xh_i, e = fmt.soft_symbol(prior, q)
            mean, variance = priors_mod.symbol_moments(np.array(prior), q)
            error = max(abs(xh_r / 16384 - mean.real), abs(xh_i / 16384 - mean.imag),
                        abs(e / 16384 - variance))
            if error > 2.0**-11:
                sys.exit(f"lup_format.soft_symbol({prior}, {q}) = ({xh_r}, {xh_i}, {e}), "
                         f"{error:.2e} from the mean {mean:.5f} and variance {variance:.5f}")


def main():
    global USERS
    here = os.path.dirname(os.path.abspath(__file__))
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--users", type=int, choices=(8, fmt.MAX_USERS), default=8,
                        help="user slots of the build; the 16-layer build's cases go to cases/l16")
    parser.add_argument("--irc", action="store_true",
                        help="write the cases with interference vectors to cases/irc, "
                        "or cases/l16_irc with 16 user slots")
    parser.add_argument("--cs", action="store_true",
                        help="write whole jobs with channel sets to cases/cs, or cases/l16_cs "
                        "with 16 user slots")
    parser.add_argument("--soft", action="store_true",
                        help="write whole jobs with and without soft input to cases/soft, or "
                        "cases/l16_soft with 16 user slots")
    parser.add_argument("--out")
    parser.add_argument("--seed", type=int, default=20240)
    args = parser.parse_args()
    USERS = args.users
    if args.out is None:
        args.out = os.path.join(here, "..", "tests", "cases")
        if args.irc:
            args.out = os.path.join(args.out, "l16_irc" if USERS > 8 else "irc")
        elif args.cs:
            args.out = os.path.join(args.out, "l16_cs" if USERS > 8 else "cs")
        elif args.soft:
            args.out = os.path.join(args.out, "l16_soft" if USERS > 8 else "soft")
        elif USERS > 8:
            args.out = os.path.join(args.out, "l16")
    check_variable_point()
    check_soft_mapper(np.random.default_rng(args.seed + 1))
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    if args.cs:
        make_cs(rng, os.path.join(args.out, "model_cs.txt"))
        return
    if args.soft:
        make_soft_map(rng, os.path.join(args.out, "model_soft_map.txt"))
        make_soft_bpu(rng, os.path.join(args.out, "model_soft_bpu.txt"),
                      np.random.default_rng(args.seed + 2), np.random.default_rng(args.seed + 3))
        make_soft(rng, os.path.join(args.out, "model_soft.txt"))
        return
    if args.irc:
        make_irc_fft(rng, os.path.join(args.out, "model_fft.txt"))
        make_irc(rng, os.path.join(args.out, "model_irc.txt"))
        return
    make_fft(rng, os.path.join(args.out, "model_fft.txt"))
    make_bpu(rng, os.path.join(args.out, "model_bpu.txt"), np.random.default_rng(args.seed + 3))
    make_eq(rng, os.path.join(args.out, "model_eq.txt"))
    make_llr(rng, os.path.join(args.out, "model_llr.txt"))
    make_interp(rng, os.path.join(args.out, "model_interp.txt"))


if __name__ == "__main__":
    main()
