"""Accuracy study of the number format against a floating-point LMMSE detector.

Runs 8 line-of-sight and 8 non-line-of-sight seeded channel sets at 30 dB SNR
with 256-QAM, at stride 5 or 15, in antenna and beamspace mode, and reports each
user's post-equalization SINR of the bit-accurate format and of the float
detector with the same basepoints and interpolation. In beamspace mode it also
reports the SINR cost and the share of gated MACs of the gating thresholds
(the recommended pair unless --thresholds is given). Exits non-zero when a
target of the requirements is missed. With --sweep it instead tabulates the
gating cost and share over a grid of thresholds on the line-of-sight sets.
With --users 16 it studies the 16-layer build instead, in antenna mode only,
because that build has neither the FFT nor gating.

With --irc it studies interference-rejection combining: 6 users and 2
interferers of a second cell (12 and 4 with --users 16), each interferer with
its own seeded channel and 256-QAM symbols, received at a user's nominal power
and again 10 dB above it. Their channel estimates, with the users' estimation
error, are the interference vectors. It reports each user's SINR of the format
against the float IRC detector, and each set's mean SINR of the format with and
without the interference vectors on the same received data.

With --csets it studies channel sets on a moving channel: every path has a
Doppler shift of f_max cos(phi), f_max being 5% of the subcarrier spacing, and
each data symbol of 13 sees the channel of its own time, held within the
symbol. A set's estimate is the channel at the set's middle symbol with its
own estimation error. It reports each user's SINR of the format against the
float detector with a set at every symbol (D = 13), and each set's mean SINR
of D = 13, D = 4 and D = 2 against one set estimated at symbol 6, on the same
received data.

With --soft it studies soft input: 8 users (16 with --users 16) with priors from
the consistent Gaussian model at I_A of 0, 0.5 and 0.9, each user's SINR after
cancellation and the mutual information of its LLRs against the float soft-input
detector, and the rise of each set's mean SINR over the same job without soft
input. Without a target it reports I_A of 1 against the matched-filter bound, a
run at 20 dB SNR and the zero-prior SINR terms against the plain job's by lane.

Every run also reports, without a target, the users that the bias engine finds
unresolved at its basepoints and the largest gain |x| of a resolved user on the
other columns.
"""

import argparse
import sys

import numpy as np

import lup_format as fx
import lup_priors
from lmmse_sinr import float_llr, lmmse, soft_cancel, soft_terms

SPACING_HZ = 120e3
ENTRY_RMS = 2.0**-6
DEFAULT_THRESHOLDS = (64, 16)
IRC_SHAPES = {8: (6, 2), fx.MAX_USERS: (12, 4)}
IRC_POWERS_DB = (0.0, 10.0)

# symbol duration over the useful duration with the normal cyclic prefix
SYMBOL_PER_USEFUL = 2192 / 2048
CS_DOPPLER_SHARE = 0.05
CS_SYMBOLS = 13
CS_STARTS = {13: tuple(range(CS_SYMBOLS)), 1: (0,), 2: (0, 7), 4: (0, 4, 7, 10)}
SWEEP_DATA = (16, 23, 32, 45, 64, 91, 128, 181, 256, 362, 512, 724, 1024, 2048, 32768)
SWEEP_MATRIX = (2, 4, 8, 16, 32, 64, 128, 256, 512, 1024, 2048, 32768)


def paths(rng, los, nsc):
    """One geometric channel of unit mean entry power over [subcarrier][antenna]."""
    k = np.arange(nsc)[:, None]
    b = np.arange(fx.ANTENNAS)[None, :]
    if los:
        gains = np.array([1.0])
        delays = rng.uniform(0, 50e-9, 1)
    else:
        gains = (rng.standard_normal(6) + 1j * rng.standard_normal(6)) / np.sqrt(12)
        delays = rng.uniform(0, 300e-9, 6)
    angles = rng.uniform(-np.pi / 3, np.pi / 3, len(gains))
    h = np.zeros((nsc, fx.ANTENNAS), dtype=complex)
    for gain, angle, delay in zip(gains, angles, delays):
        steering = np.exp(1j * np.pi * b * np.sin(angle))
        h += gain * steering * np.exp(-2j * np.pi * k * SPACING_HZ * delay)
    return h


def channel(rng, los, nsc, users):
    h = np.zeros((nsc, fx.ANTENNAS, users), dtype=complex)
    for u in range(users):
        h[:, :, u] = paths(rng, los, nsc)
        spread = 10 ** (rng.uniform(-3, 3) / 20)
        h[:, :, u] *= spread * ENTRY_RMS
    return h


def qam256(rng, shape):
    bits = rng.integers(0, 2, shape + (8,))
    i = (1 - 2 * bits[..., 0]) * (8 - (1 - 2 * bits[..., 2]) * (4 - (1 - 2 * bits[..., 4]) * (2 - (1 - 2 * bits[..., 6]))))
    q = (1 - 2 * bits[..., 1]) * (8 - (1 - 2 * bits[..., 3]) * (4 - (1 - 2 * bits[..., 5]) * (2 - (1 - 2 * bits[..., 7]))))
    return (i + 1j * q) / np.sqrt(170)


def complex_noise(rng, n0, shape):
    return np.sqrt(n0 / 2) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def transmission(rng, h, symbols, nsc, users, snr_db):
    """Noise power, symbols, receiver noise and channel estimate of a set, drawn in this order."""
    n0 = ENTRY_RMS**2 * 10 ** (-snr_db / 10)
    s = qam256(rng, (symbols, nsc, users))
    noise = complex_noise(rng, n0, (symbols, nsc, fx.ANTENNAS))
    h_est = h + complex_noise(rng, n0, h.shape)
    return n0, s, noise, h_est


def quantize(x):
    re = np.clip(np.floor(np.real(x) * 2**15 + 0.5), -32768, 32767).astype(np.int64)
    im = np.clip(np.floor(np.imag(x) * 2**15 + 0.5), -32768, 32767).astype(np.int64)
    return re, im


def sinr_db(z, s):
    return 10 * np.log10(np.mean(np.abs(s) ** 2, axis=0) / np.mean(np.abs(z - s) ** 2, axis=0))


def set_seed(los, index):
    return 1000 * (1 + los) + index


def unresolved_line(name, unresolved, terms, gain):
    """The users that the bias engine finds unresolved and the largest gain x of a resolved
    user, over the basepoints of a run."""
    return (f"{name} unresolved users {unresolved} of {terms} basepoint terms, "
            f"largest |x| of a resolved user {gain:.3f} (no target)")


class ChannelSet:
    """Threshold-independent part of one set: equalizer inputs of every lane and symbol."""

    def __init__(self, seed, los, beamspace, stride=5, users=8, groups=3, symbols=2, snr_db=30.0):
        rng = np.random.default_rng(seed)
        nsc = 16 * groups
        h = channel(rng, los, nsc, users)
        n0, s, noise, h_est = transmission(rng, h, symbols, nsc, users, snr_db)
        noise_var = int(round(n0 * 2**30))
        y = np.einsum("kbu,sku->skb", h, s) + noise

        self.users = users
        self.s = s.reshape(-1, users)
        self.inputs = []
        self.terms = 0
        z_float = np.zeros((symbols, nsc, users), dtype=complex)
        counter = fx.Counter()
        for g in range(groups):
            bps, sources = fx.lane_sources(16, stride)
            fixed_terms = {}
            float_terms = {}
            for lane in bps:
                k = 16 * g + lane
                he = h_est[k]
                w_f = np.linalg.solve(he.conj().T @ he + n0 * np.eye(users), he.conj().T)
                float_terms[lane] = (w_f, 1.0 / np.real(np.diag(w_f @ he)))
                hr, hi = quantize(he)
                if beamspace:
                    hr, hi = fx.fft64(hr.T, hi.T, counter)
                    hr, hi = hr.T, hi.T
                slots = fx.USERS if users <= fx.USERS else fx.MAX_USERS
                hr_slots = np.zeros((fx.ANTENNAS, slots), dtype=np.int64)
                hi_slots = np.zeros((fx.ANTENNAS, slots), dtype=np.int64)
                hr_slots[:, :users] = hr
                hi_slots[:, :users] = hi
                fixed_terms[lane] = fx.bpu(hr_slots, hi_slots, users, noise_var, counter)
                self.terms += users
            for lane, (a, b, c) in enumerate(sources):
                k = 16 * g + lane
                wa, wb = fixed_terms[a], fixed_terms[b]
                w_r = fx.interp(wa[0], wb[0], c)
                w_i = fx.interp(wa[1], wb[1], c)
                inv_bias = fx.interp(wa[2], wb[2], c)
                wfa, wfb = float_terms[a], float_terms[b]
                frac = 0.0 if a == b else (lane - a) / (b - a)
                w_f = (1 - frac) * wfa[0] + frac * wfb[0]
                inv_mu_f = (1 - frac) * wfa[1] + frac * wfb[1]
                for sym in range(symbols):
                    yr, yi = quantize(y[sym, k])
                    if beamspace:
                        yr, yi = fx.fft64(yr, yi, counter)
                    self.inputs.append((sym, k, w_r, w_i, inv_bias, yr, yi))
                    z_float[sym, k] = (w_f @ y[sym, k]) * inv_mu_f
        self.shape = (symbols, nsc, users)
        self.macs = len(self.inputs) * fx.ANTENNAS * users
        self.unresolved = counter.unresolved
        self.resolved_gain = counter.resolved_gain
        self.sinr_float = sinr_db(z_float.reshape(-1, users), self.s)
        self.sinr_fixed, _ = self.detect((0, 0))

    def detect(self, thresholds):
        """Per-user SINR of the bit-accurate format and the number of gated MACs."""
        z_fix = np.zeros(self.shape, dtype=complex)
        counter = fx.Counter()
        for sym, k, w_r, w_i, inv_bias, yr, yi in self.inputs:
            x_r, x_i = fx.equalize(w_r, w_i, yr, yi, self.users, thresholds[0], thresholds[1], counter)
            z_r, z_i = fx.unbias(x_r, x_i, inv_bias, counter)
            z_fix[sym, k] = (z_r[: self.users] + 1j * z_i[: self.users]) * 2.0**-13
        return sinr_db(z_fix.reshape(-1, self.users), self.s), counter.gated


class IrcSet:
    """One IRC set: users and interferers of a second cell, detected at each interferer power."""

    def __init__(self, seed, los, beamspace, stride, users, interferers, groups=3, symbols=2, snr_db=30.0):
        rng = np.random.default_rng(seed)
        nsc = 16 * groups
        h = channel(rng, los, nsc, users)
        n0, s, noise, h_est = transmission(rng, h, symbols, nsc, users, snr_db)
        noise_var = int(round(n0 * 2**30))

        # interferers, each from a generator of its own
        g_unit = np.zeros((nsc, fx.ANTENNAS, interferers), dtype=complex)
        g_err = np.zeros_like(g_unit)
        t = np.zeros((symbols, nsc, interferers), dtype=complex)
        for i in range(interferers):
            rng_i = np.random.default_rng([seed, i + 1])
            g_unit[:, :, i] = paths(rng_i, los, nsc) * ENTRY_RMS
            t[:, :, i] = qam256(rng_i, (symbols, nsc))
            g_err[:, :, i] = complex_noise(rng_i, n0, (nsc, fx.ANTENNAS))
        y_users = np.einsum("kbu,sku->skb", h, s) + noise

        self.users = users
        self.columns = users + interferers
        self.slots = fx.USERS if self.columns <= fx.USERS else fx.MAX_USERS
        self.beamspace = beamspace
        self.noise_var = noise_var
        self.s = s.reshape(-1, users)
        self.results = {}
        reference = {}
        for power_db in IRC_POWERS_DB:
            g = g_unit * 10 ** (power_db / 20)
            y = y_users + np.einsum("kbi,ski->skb", g, t)
            self.results[power_db] = self.detect(stride, h_est, g + g_err, y, n0, reference)

    def basepoint(self, columns, counter_fft, counter_bpu, users_only=False):
        """Fixed-point terms of one basepoint from the vectors [antenna][column] as written to memory."""
        hr, hi = quantize(columns)
        if self.beamspace:
            hr, hi = fx.fft64(hr.T, hi.T, counter_fft)
            hr, hi = hr.T, hi.T
        hr_slots = np.zeros((fx.ANTENNAS, self.slots), dtype=np.int64)
        hi_slots = np.zeros((fx.ANTENNAS, self.slots), dtype=np.int64)
        hr_slots[:, : hr.shape[1]] = hr
        hi_slots[:, : hi.shape[1]] = hi
        if users_only:
            return fx.bpu(hr_slots, hi_slots, self.users, self.noise_var, counter_bpu)
        return fx.bpu(hr_slots, hi_slots, self.users, self.noise_var, counter_bpu, columns=self.columns)

    def detect(self, stride, h_est, g_est, y, n0, reference):
        symbols, nsc = y.shape[:2]
        users = self.users
        shape = (symbols, nsc, users)
        z_irc = np.zeros(shape, dtype=complex)
        z_plain = np.zeros(shape, dtype=complex)
        z_float = np.zeros(shape, dtype=complex)
        counters = {name: fx.Counter() for name in ("fft_h", "bpu", "fft_y", "lanes")}
        scratch = fx.Counter()
        basepoints = 0
        for g in range(nsc // 16):
            bps, sources = fx.lane_sources(16, stride)
            fixed_terms = {}
            float_terms = {}
            for lane in bps:
                k = 16 * g + lane
                both = np.concatenate([h_est[k], g_est[k]], axis=1)
                w_f = lmmse(both.T, n0, users)
                float_terms[lane] = (w_f, 1.0 / np.real(np.diag(w_f @ h_est[k])))
                fixed_terms[lane] = self.basepoint(both, counters["fft_h"], counters["bpu"])
                basepoints += 1
                # the users alone do not depend on the interferers' power
                if k not in reference:
                    reference[k] = self.basepoint(h_est[k], scratch, scratch, users_only=True)
            for lane, (a, b, c) in enumerate(sources):
                k = 16 * g + lane
                frac = 0.0 if a == b else (lane - a) / (b - a)
                w_f = (1 - frac) * float_terms[a][0] + frac * float_terms[b][0]
                inv_mu_f = (1 - frac) * float_terms[a][1] + frac * float_terms[b][1]
                lane_terms = []
                for terms in (fixed_terms, {a: reference[16 * g + a], b: reference[16 * g + b]}):
                    lane_terms.append(tuple(fx.interp(terms[a][i], terms[b][i], c) for i in range(3)))
                for sym in range(symbols):
                    yr, yi = quantize(y[sym, k])
                    if self.beamspace:
                        yr, yi = fx.fft64(yr, yi, counters["fft_y"])
                    for (w_r, w_i, inv_bias), z, counter in zip(lane_terms, (z_irc, z_plain), (counters["lanes"], scratch)):
                        x_r, x_i = fx.equalize(w_r, w_i, yr, yi, users, 0, 0, counter)
                        z_r, z_i = fx.unbias(x_r, x_i, inv_bias, counter)
                        z[sym, k] = (z_r[:users] + 1j * z_i[:users]) * 2.0**-13
                    z_float[sym, k] = (w_f @ y[sym, k]) * inv_mu_f
        return {
            "irc": sinr_db(z_irc.reshape(-1, users), self.s),
            "float": sinr_db(z_float.reshape(-1, users), self.s),
            "plain": sinr_db(z_plain.reshape(-1, users), self.s),
            "counters": counters,
            "basepoints": basepoints,
        }


def irc_study(args):
    users, interferers = IRC_SHAPES[args.users]
    failed = False
    modes = (False, True) if args.users <= fx.USERS else (False,)
    for beamspace in modes:
        for los in (True, False):
            sets = [IrcSet(set_seed(los, seed), los, beamspace, args.stride, users, interferers, groups=args.groups,
                           symbols=args.symbols) for seed in range(args.sets)]
            name = f"IRC {users}+{interferers} stride {args.stride} {'beamspace' if beamspace else 'antenna'} {'los' if los else 'nlos'}"
            for power_db in IRC_POWERS_DB:
                target = power_db == 0.0
                label = f"{name} interferers {power_db:+.0f} dB"
                worst = 0.0
                least_gain = None
                saturations = floors = fft_saturations = lane_saturations = basepoints = 0
                unresolved = 0
                resolved_gain = 0.0
                for seed, data in enumerate(sets):
                    result = data.results[power_db]
                    difference = result["irc"] - result["float"]
                    worst = max(worst, float(np.max(np.abs(difference))))
                    gain = float(np.mean(result["irc"]) - np.mean(result["plain"]))
                    least_gain = gain if least_gain is None else min(least_gain, gain)
                    counters = result["counters"]
                    saturations += counters["bpu"].saturations
                    floors += counters["bpu"].floors
                    unresolved += counters["bpu"].unresolved
                    resolved_gain = max(resolved_gain, counters["bpu"].resolved_gain)
                    fft_saturations += counters["fft_h"].saturations + counters["fft_y"].saturations
                    lane_saturations += counters["lanes"].saturations
                    basepoints += result["basepoints"]
                    print(f"  {label} set {seed}: mean SINR IRC {np.mean(result['irc']):6.2f} dB "
                          f"(float {np.mean(result['float']):6.2f}), K=0 {np.mean(result['plain']):6.2f} dB, "
                          f"worst |difference| {np.max(np.abs(difference)):.3f} dB", flush=True)
                if target:
                    verdict = "ok" if worst <= 0.3 else "MISSED"
                    raised = "ok" if least_gain > 0 else "MISSED"
                    failed |= verdict != "ok" or raised != "ok"
                    print(f"{label} worst |SINR(format) - SINR(float IRC)| = {worst:.3f} dB (target 0.3) {verdict}")
                    print(f"{label} mean SINR raised over K=0 by at least {least_gain:.2f} dB (target above 0) {raised}")
                else:
                    print(f"{label} worst |SINR(format) - SINR(float IRC)| = {worst:.3f} dB (no target)")
                    print(f"{label} mean SINR raised over K=0 by at least {least_gain:.2f} dB (no target)")
                print(f"{label} basepoint saturations {saturations / basepoints:.2f} and floors {floors / basepoints:.2f} "
                      f"a basepoint, FFT saturations {fft_saturations}, lane saturations {lane_saturations}", flush=True)
                print(unresolved_line(label, unresolved, basepoints * users, resolved_gain), flush=True)
    return 1 if failed else 0


def moving_paths(rng, motion, los, nsc, symbols):
    """A geometric channel as paths(), evaluated at every data symbol [symbol][subcarrier][antenna]."""
    k = np.arange(nsc)[:, None]
    b = np.arange(fx.ANTENNAS)[None, :]
    if los:
        gains = np.array([1.0])
        delays = rng.uniform(0, 50e-9, 1)
    else:
        gains = (rng.standard_normal(6) + 1j * rng.standard_normal(6)) / np.sqrt(12)
        delays = rng.uniform(0, 300e-9, 6)
    angles = rng.uniform(-np.pi / 3, np.pi / 3, len(gains))
    shifts = CS_DOPPLER_SHARE * np.cos(motion.uniform(0, 2 * np.pi, len(gains)))
    h = np.zeros((symbols, nsc, fx.ANTENNAS), dtype=complex)
    for gain, angle, delay, shift in zip(gains, angles, delays, shifts):
        steering = np.exp(1j * np.pi * b * np.sin(angle))
        path = gain * steering * np.exp(-2j * np.pi * k * SPACING_HZ * delay)
        for sym in range(symbols):
            h[sym] += path * np.exp(2j * np.pi * shift * sym * SYMBOL_PER_USEFUL)
    return h


def set_middles(starts, symbols):
    """Symbol of each set's estimate, the lower middle one of an even count."""
    ends = list(starts[1:]) + [symbols]
    return [first + (end - first - 1) // 2 for first, end in zip(starts, ends)]


class MovingSet:
    """One moving channel set detected with D channel sets for each D of CS_STARTS.

    The estimate at symbol m carries the same error in every D, so that a D
    differs from another only in which symbols' channels it sees.
    """

    def __init__(self, seed, los, beamspace, stride, users, groups=3, snr_db=30.0):
        rng = np.random.default_rng(seed)
        motion = np.random.default_rng([seed, 0x5E75])
        symbols = CS_SYMBOLS
        nsc = 16 * groups
        h = np.zeros((symbols, nsc, fx.ANTENNAS, users), dtype=complex)
        for u in range(users):
            spread = 10 ** (rng.uniform(-3, 3) / 20)
            h[..., u] = moving_paths(rng, motion, los, nsc, symbols) * spread * ENTRY_RMS
        n0, s, noise, h_est = transmission(rng, h, symbols, nsc, users, snr_db)
        noise_var = int(round(n0 * 2**30))
        y = np.einsum("skbu,sku->skb", h, s) + noise

        self.users = users
        self.s = s.reshape(-1, users)
        slots = fx.USERS if users <= fx.USERS else fx.MAX_USERS
        counter = fx.Counter()

        # equalizer inputs of every lane and symbol
        y_fixed = {}
        for sym in range(symbols):
            for k in range(nsc):
                yr, yi = quantize(y[sym, k])
                if beamspace:
                    yr, yi = fx.fft64(yr, yi, counter)
                y_fixed[sym, k] = (yr, yi)

        # terms of the estimate at symbol m, built once for every D that uses it
        fixed_terms = {}
        float_terms = {}

        def terms(m, k):
            if (m, k) not in fixed_terms:
                he = h_est[m, k]
                w_f = lmmse(he.T, n0, users)
                float_terms[m, k] = (w_f, 1.0 / np.real(np.diag(w_f @ he)))
                hr, hi = quantize(he)
                if beamspace:
                    hr, hi = fx.fft64(hr.T, hi.T, counter)
                    hr, hi = hr.T, hi.T
                hr_slots = np.zeros((fx.ANTENNAS, slots), dtype=np.int64)
                hi_slots = np.zeros((fx.ANTENNAS, slots), dtype=np.int64)
                hr_slots[:, :users] = hr
                hi_slots[:, :users] = hi
                fixed_terms[m, k] = fx.bpu(hr_slots, hi_slots, users, noise_var, counter)
            return fixed_terms[m, k], float_terms[m, k]

        self.sinr_fixed = {}
        self.sinr_float = {}
        for count, starts in CS_STARTS.items():
            middles = set_middles(starts, symbols)
            ends = list(starts[1:]) + [symbols]
            z_fix = np.zeros((symbols, nsc, users), dtype=complex)
            z_float = np.zeros((symbols, nsc, users), dtype=complex)
            for g in range(groups):
                bps, sources = fx.lane_sources(16, stride)
                for first, end, m in zip(starts, ends, middles):
                    bp_terms = {lane: terms(m, 16 * g + lane) for lane in bps}
                    for lane, (a, b, c) in enumerate(sources):
                        k = 16 * g + lane
                        (fa, la), (fb, lb) = bp_terms[a], bp_terms[b]
                        w_r = fx.interp(fa[0], fb[0], c)
                        w_i = fx.interp(fa[1], fb[1], c)
                        inv_bias = fx.interp(fa[2], fb[2], c)
                        frac = 0.0 if a == b else (lane - a) / (b - a)
                        w_f = (1 - frac) * la[0] + frac * lb[0]
                        inv_mu_f = (1 - frac) * la[1] + frac * lb[1]
                        for sym in range(first, end):
                            yr, yi = y_fixed[sym, k]
                            x_r, x_i = fx.equalize(w_r, w_i, yr, yi, users, 0, 0, counter)
                            z_r, z_i = fx.unbias(x_r, x_i, inv_bias, counter)
                            z_fix[sym, k] = (z_r[:users] + 1j * z_i[:users]) * 2.0**-13
                            z_float[sym, k] = (w_f @ y[sym, k]) * inv_mu_f
            self.sinr_fixed[count] = sinr_db(z_fix.reshape(-1, users), self.s)
            self.sinr_float[count] = sinr_db(z_float.reshape(-1, users), self.s)
        self.saturations = counter.saturations
        self.floors = counter.floors
        self.unresolved = counter.unresolved
        self.resolved_gain = counter.resolved_gain
        self.terms = len(fixed_terms) * users


def cs_study(args):
    users = args.users
    failed = False
    modes = (False, True) if users <= fx.USERS else (False,)
    prefix = "" if users <= fx.USERS else f"{users} users "
    for beamspace in modes:
        for los in (True, False):
            name = f"channel sets {prefix}stride {args.stride} {'beamspace' if beamspace else 'antenna'} {'los' if los else 'nlos'}"
            worst = {count: 0.0 for count in CS_STARTS}
            least_gain = {count: None for count in CS_STARTS if count != 1}
            unresolved = terms = 0
            resolved_gain = 0.0
            for seed in range(args.sets):
                data = MovingSet(set_seed(los, seed), los, beamspace, args.stride, users, groups=args.groups)
                unresolved += data.unresolved
                terms += data.terms
                resolved_gain = max(resolved_gain, data.resolved_gain)
                line = f"  {name} set {seed}:"
                for count in CS_STARTS:
                    difference = data.sinr_fixed[count] - data.sinr_float[count]
                    worst[count] = max(worst[count], float(np.max(np.abs(difference))))
                    line += f" D={count} {np.mean(data.sinr_fixed[count]):6.2f} dB"
                    if count != 1:
                        gain = float(np.mean(data.sinr_fixed[count]) - np.mean(data.sinr_fixed[1]))
                        least_gain[count] = gain if least_gain[count] is None else min(least_gain[count], gain)
                line += f", worst |difference| D=13 {np.max(np.abs(data.sinr_fixed[13] - data.sinr_float[13])):.3f} dB"
                line += f", saturations {data.saturations}, floors {data.floors}"
                print(line, flush=True)
            verdict = "ok" if worst[13] <= 0.3 else "MISSED"
            raised = "ok" if least_gain[13] > 0 else "MISSED"
            failed |= verdict != "ok" or raised != "ok"
            print(f"{name} D=13 worst |SINR(format) - SINR(float)| = {worst[13]:.3f} dB (target 0.3) {verdict}")
            print(f"{name} D=13 mean SINR raised over D=1 by at least {least_gain[13]:.2f} dB (target above 0) {raised}")
            for count in (2, 4):
                print(f"{name} D={count} worst |SINR(format) - SINR(float)| = {worst[count]:.3f} dB, "
                      f"mean SINR raised over D=1 by at least {least_gain[count]:.2f} dB (no target)")
            print(f"{name} D=1 worst |SINR(format) - SINR(float)| = {worst[1]:.3f} dB (no target)", flush=True)
            print(unresolved_line(name, unresolved, terms, resolved_gain), flush=True)
    return 1 if failed else 0


SOFT_INFO = (0.0, 0.5, 0.9)
SOFT_TOP_INFO = 1.0
SOFT_LOW_SNR_DB = 20.0
SOFT_LOW_SNR_INFO = 0.5
LLR_RANGE_NATS = (-32.0, 31.75)


def bit_information(llr_nats, bits):
    """Mutual information per bit between LLRs and their bits, from the histogram of the
    LLRs on the 1/4-nat grid of the LLR format, with the bit's sign taken out.

    A histogram is used because max-log LLRs are not consistent: where the SINR that the
    filter assumes exceeds the true one, the mean of log2(1 + e^-sL) goes negative.
    """
    levels = np.clip(np.floor(4 * np.asarray(llr_nats, dtype=np.float64) + 0.5), -128, 127).astype(np.int64)
    signed = np.where(np.asarray(bits) == 0, levels, -levels).reshape(-1)
    p = np.bincount(signed + 128, minlength=257) / signed.size
    mirror = p[::-1]
    used = p > 0
    return float(np.sum(p[used] * np.log2(2 * p[used] / (p[used] + mirror[used]))))


class SoftSet:
    """One channel set detected with soft input at each I_A, and without it, by the format and
    by the float detector. The slot's draws do not depend on I_A; the priors draw from a
    generator of their own."""

    def __init__(self, seed, los, beamspace, stride, users, groups=3, symbols=2, snr_db=30.0, infos=SOFT_INFO):
        rng = np.random.default_rng(seed)
        nsc = 16 * groups
        h = channel(rng, los, nsc, users)
        n0 = ENTRY_RMS**2 * 10 ** (-snr_db / 10)
        bits = rng.integers(0, 2, (users, symbols, nsc, 8))
        s = np.stack([lup_priors.nr_symbol(bits[u], 8) for u in range(users)], axis=-1)
        noise = complex_noise(rng, n0, (symbols, nsc, fx.ANTENNAS))
        h_est = h + complex_noise(rng, n0, h.shape)
        y = np.einsum("kbu,sku->skb", h, s) + noise

        self.users = users
        self.stride = stride
        self.bits = bits
        self.s = s
        self.n0 = n0
        self.noise_var = int(round(n0 * 2**30))
        self.slots = fx.USERS if users <= fx.USERS else fx.MAX_USERS
        self.beamspace = beamspace
        self.h_est = h_est
        self.y = y
        self.groups = groups
        self.counter = fx.Counter()
        self.rows = {}
        self.y_fixed = {}
        for k in range(nsc):
            for sym in range(symbols):
                yr, yi = quantize(y[sym, k])
                if beamspace:
                    yr, yi = fx.fft64(yr, yi, self.counter)
                self.y_fixed[sym, k] = (yr, yi)
        self.mfb_db = 10 * np.log10(np.mean(np.sum(np.abs(h) ** 2, axis=1), axis=0) / n0)
        self.terms = groups * len(fx.lane_sources(16, stride)[0]) * users
        self.plain = self.detect_plain()
        self.runs = {info: self.detect_soft(seed, info) for info in infos}

    def basepoint_rows(self, k):
        if k not in self.rows:
            hr, hi = quantize(self.h_est[k])
            if self.beamspace:
                hr, hi = fx.fft64(hr.T, hi.T, self.counter)
                hr, hi = hr.T, hi.T
            rows_r = np.zeros((fx.ANTENNAS, self.slots), dtype=np.int64)
            rows_i = np.zeros((fx.ANTENNAS, self.slots), dtype=np.int64)
            rows_r[:, : self.users] = hr
            rows_i[:, : self.users] = hi
            self.rows[k] = (rows_r, rows_i)
        return self.rows[k]

    def lanes(self, g, precisions, marks):
        """Terms of group g's lanes. The set's counter takes every event and floor, and marks
        the unresolved users of the one job."""
        bps, sources = fx.lane_sources(16, self.stride)
        terms = {}
        for lane in bps:
            rows_r, rows_i = self.basepoint_rows(16 * g + lane)
            part = fx.Counter()
            terms[lane] = fx.bpu(rows_r, rows_i, self.users, self.noise_var, part, precisions=precisions)
            self.counter.saturations += part.saturations
            self.counter.floors += part.floors
            marks.unresolved += part.unresolved
            marks.resolved_gain = max(marks.resolved_gain, part.resolved_gain)
        return fx.interpolate_group(terms, 16, self.stride), sources

    def detect_plain(self):
        symbols, nsc = self.y.shape[:2]
        z = np.zeros((symbols, nsc, self.users), dtype=complex)
        llr = np.zeros((symbols, nsc, self.users, 8))
        term = np.zeros((nsc, self.users))
        marks = fx.Counter()
        for g in range(self.groups):
            lanes, _ = self.lanes(g, None, marks)
            for lane, (w_r, w_i, inv_bias, sinr) in enumerate(lanes):
                k = 16 * g + lane
                term[k] = sinr[: self.users]
                for sym in range(symbols):
                    yr, yi = self.y_fixed[sym, k]
                    x_r, x_i = fx.equalize(w_r, w_i, yr, yi, self.users, 0, 0, self.counter)
                    z_r, z_i = fx.unbias(x_r, x_i, inv_bias)
                    z[sym, k] = (z_r[: self.users] + 1j * z_i[: self.users]) * 2.0**-13
                    for u in range(self.users):
                        llr[sym, k, u] = fx.llr(int(z_r[u]), int(z_i[u]), int(sinr[u]), 8)
        return {"sinr": sinr_db(z.reshape(-1, self.users), self.s.reshape(-1, self.users)),
                "llr": llr, "term": term, "marks": marks}

    def detect_soft(self, seed, info):
        symbols, nsc = self.y.shape[:2]
        users = self.users
        priors = lup_priors.draw_priors(seed, info, [self.bits[u] for u in range(users)])
        precisions = [lup_priors.precision(priors[u], 8) for u in range(users)] + [0] * (self.slots - users)
        mean, variance = zip(*(lup_priors.symbol_moments(priors[u], 8) for u in range(users)))
        mean = np.stack(mean, axis=-1)
        variance = np.stack(variance, axis=-1)

        z_fix = np.zeros((symbols, nsc, users), dtype=complex)
        z_flt = np.zeros((symbols, nsc, users), dtype=complex)
        llr_fix = np.zeros((symbols, nsc, users, 8))
        llr_flt = np.zeros((symbols, nsc, users, 8))
        term = np.zeros((nsc, users))
        r_float = np.array(precisions[:users]) / 256.0
        marks = fx.Counter()
        for g in range(self.groups):
            lanes, sources = self.lanes(g, precisions, marks)
            float_terms = {a: soft_terms(self.h_est[16 * g + a].T, self.n0, users, r_float) for a, _, _ in sources}
            for lane, terms in enumerate(lanes):
                k = 16 * g + lane
                a, b, _ = sources[lane]
                frac = 0.0 if a == b else (lane - a) / (b - a)
                if b not in float_terms:
                    float_terms[b] = soft_terms(self.h_est[16 * g + b].T, self.n0, users, r_float)
                w, t, n, mu = ((1 - frac) * fa + frac * fb for fa, fb in zip(float_terms[a], float_terms[b]))
                for sym in range(symbols):
                    yr, yi = self.y_fixed[sym, k]
                    x_r, x_i = fx.equalize(terms.w_r, terms.w_i, yr, yi, users, 0, 0, self.counter)
                    lane_priors = [priors[u][sym, k] for u in range(users)]
                    soft = [fx.soft_symbol(lane_priors[j], 8) for j in range(users)]
                    for u in range(users):
                        xs_r, xs_i, sinr = fx.cancel_user(terms, x_r[u], x_i[u], u, users, soft, self.counter)
                        z_r, z_i = fx.unbias(np.array([xs_r]), np.array([xs_i]), terms.inv_bias[u], self.counter)
                        z_fix[sym, k, u] = (int(z_r[0]) + 1j * int(z_i[0])) * 2.0**-13
                        llr_fix[sym, k, u] = fx.llr(int(z_r[0]), int(z_i[0]), sinr, 8, self.counter)
                        if sym == 0:
                            term[k, u] = sinr
                    z, sinr = soft_cancel(w, t, n, mu, self.y[sym, k], mean[sym, k], variance[sym, k])
                    z_flt[sym, k] = z
                    llr_flt[sym, k] = np.clip(float_llr(z, sinr, 8), *LLR_RANGE_NATS)
        flat = (-1, users)
        result = {"fixed": sinr_db(z_fix.reshape(flat), self.s.reshape(flat)),
                  "float": sinr_db(z_flt.reshape(flat), self.s.reshape(flat)),
                  "precisions": precisions[:users], "term": term, "llr": llr_fix, "marks": marks}
        bits = self.bits.transpose(1, 2, 0, 3)
        result["mi_fixed"] = np.array([bit_information(llr_fix[:, :, u] / 4.0, bits[:, :, u]) for u in range(users)])
        result["mean_float"] = float(np.mean(result["float"]))
        result["mi_float"] = np.array([bit_information(llr_flt[:, :, u], bits[:, :, u]) for u in range(users)])
        return result


def soft_study(args):
    users = args.users
    failed = False
    modes = (False, True) if users <= fx.USERS else (False,)
    prefix = "" if users <= fx.USERS else f"{users} users "
    for beamspace in modes:
        for los in (True, False):
            name = f"soft input {prefix}stride {args.stride} {'beamspace' if beamspace else 'antenna'} {'los' if los else 'nlos'}"
            worst_sinr = {info: 0.0 for info in SOFT_INFO}
            worst_mi = {info: 0.0 for info in SOFT_INFO}
            least_gain = None
            top_gap = []
            low_worst = 0.0
            offsets = {}
            unresolved = {}
            terms = 0
            resolved_gain = 0.0
            for seed in range(args.sets):
                data = SoftSet(set_seed(los, seed), los, beamspace, args.stride, users, groups=args.groups,
                               symbols=args.symbols, infos=SOFT_INFO + (SOFT_TOP_INFO,))
                line = f"  {name} set {seed}: plain {np.mean(data.plain['sinr']):6.2f} dB"
                for info in SOFT_INFO:
                    run = data.runs[info]
                    worst_sinr[info] = max(worst_sinr[info], float(np.max(np.abs(run["fixed"] - run["float"]))))
                    worst_mi[info] = max(worst_mi[info], float(np.max(np.abs(run["mi_fixed"] - run["mi_float"]))))
                    line += (f", I_A {info}: {np.mean(run['fixed']):6.2f} dB (float {np.mean(run['float']):6.2f}),"
                             f" MI {np.mean(run['mi_fixed']):.3f} (float {np.mean(run['mi_float']):.3f})")
                gain = float(np.mean(data.runs[0.9]["fixed"]) - np.mean(data.plain["sinr"]))
                least_gain = gain if least_gain is None else min(least_gain, gain)
                float_gain = data.runs[0.9]["mean_float"] - data.runs[0.0]["mean_float"]
                least_float_gain = float_gain if seed == 0 else min(least_float_gain, float_gain)
                top = data.runs[SOFT_TOP_INFO]
                top_gap.append(float(np.max(data.mfb_db - top["fixed"])))
                line += f", I_A 1: {np.mean(top['fixed']):6.2f} dB against the bound {np.mean(data.mfb_db):6.2f} dB"

                # zero priors against the plain job, by lane offset from the basepoint below
                zero = data.runs[0.0]
                for k in range(zero["term"].shape[0]):
                    offset = (k % 16) % args.stride if (k % 16) < 15 else args.stride
                    soft_db = 10 * np.log10(np.maximum(zero["term"][k], 1) / 64)
                    plain_db = 10 * np.log10(np.maximum(data.plain["term"][k], 1) / 64)
                    same = np.mean(zero["llr"][:, k] == data.plain["llr"][:, k])
                    offsets.setdefault(offset, []).append((float(np.mean(np.abs(soft_db - plain_db))), float(same)))

                low = SoftSet(set_seed(los, seed), los, beamspace, args.stride, users, groups=args.groups,
                              symbols=args.symbols, snr_db=SOFT_LOW_SNR_DB, infos=(SOFT_LOW_SNR_INFO,))
                run = low.runs[SOFT_LOW_SNR_INFO]
                low_worst = max(low_worst, float(np.max(np.abs(run["fixed"] - run["float"]))))
                jobs = [("plain", data.plain)] + [(f"I_A {info}", data.runs[info]) for info in SOFT_INFO + (SOFT_TOP_INFO,)]
                jobs += [(f"{SOFT_LOW_SNR_DB:.0f} dB SNR plain", low.plain),
                         (f"{SOFT_LOW_SNR_DB:.0f} dB SNR I_A {SOFT_LOW_SNR_INFO}", run)]
                for job, result in jobs:
                    unresolved[job] = unresolved.get(job, 0) + result["marks"].unresolved
                    resolved_gain = max(resolved_gain, result["marks"].resolved_gain)
                terms += data.terms
                line += (f", {SOFT_LOW_SNR_DB:.0f} dB SNR I_A {SOFT_LOW_SNR_INFO}: {np.mean(run['fixed']):6.2f} dB "
                         f"(float {np.mean(run['float']):6.2f})")
                line += (f", saturations {data.counter.saturations}, floors {data.counter.floors}"
                         f" ({low.counter.floors} at {SOFT_LOW_SNR_DB:.0f} dB SNR)")
                print(line, flush=True)
            for info in SOFT_INFO:
                verdict = "ok" if worst_sinr[info] <= 0.3 else "MISSED"
                mi_verdict = "ok" if worst_mi[info] <= 0.02 else "MISSED"
                failed |= verdict != "ok" or mi_verdict != "ok"
                print(f"{name} I_A {info} worst |SINR(format) - SINR(float)| = {worst_sinr[info]:.3f} dB (target 0.3) {verdict}")
                print(f"{name} I_A {info} worst |MI(format) - MI(float)| = {worst_mi[info]:.4f} bit (target 0.02) {mi_verdict}")
            raised = "ok" if least_gain > 0 else "MISSED"
            failed |= raised != "ok"
            print(f"{name} I_A 0.9 mean SINR raised over the plain job by at least {least_gain:.2f} dB (target above 0) {raised}")
            print(f"{name} I_A 0.9 float detector's mean SINR raised over I_A 0 by at least {least_float_gain:.2f} dB (no target)")
            print(f"{name} I_A 1 largest shortfall of a user's SINR from its matched-filter bound {max(top_gap):.2f} dB (no target)")
            print(f"{name} {SOFT_LOW_SNR_DB:.0f} dB SNR I_A {SOFT_LOW_SNR_INFO} worst |SINR(format) - SINR(float)| = {low_worst:.3f} dB (no target)")
            counts = ", ".join(f"{job} {count}" for job, count in unresolved.items())
            print(f"{name} unresolved users of {terms} basepoint terms a job: {counts}; "
                  f"largest |x| of a resolved user {resolved_gain:.3f} (no target)", flush=True)
            for offset in sorted(offsets):
                values = np.array(offsets[offset])
                print(f"{name} I_A 0 against the plain job, lane offset {offset}: mean |SINR term difference| "
                      f"{np.mean(values[:, 0]):.3f} dB, LLR bytes equal {100 * np.mean(values[:, 1]):.1f}% (no target)", flush=True)
    return 1 if failed else 0


def gating_cost(sets, thresholds):
    """Worst per-user SINR cost and least gated share of the thresholds over the sets."""
    cost = []
    share = []
    for data in sets:
        gated, count = data.detect(thresholds)
        cost.append(float(np.max(data.sinr_fixed - gated)))
        share.append(count / data.macs)
    return max(cost), min(share), float(np.mean(share))


def sweep(args):
    # the line-of-sight sets in beamspace mode, where the target applies
    sets = []
    for seed in range(args.sets):
        sets.append(ChannelSet(set_seed(True, seed), True, True, args.stride, groups=args.groups, symbols=args.symbols))
    print(f"line-of-sight sets {args.sets}, stride {args.stride}, {args.groups} groups, {args.symbols} symbols")
    print("data  matrix  worst cost dB  least share  mean share")
    best = None
    for data_thr in SWEEP_DATA:
        for matrix_thr in SWEEP_MATRIX:
            cost, least, mean = gating_cost(sets, (data_thr, matrix_thr))
            print(f"{data_thr:5d}  {matrix_thr:6d}  {cost:13.3f}  {100 * least:10.1f}%  {100 * mean:9.1f}%", flush=True)
            if cost <= 0.1 and (best is None or least > best[2]):
                best = (data_thr, matrix_thr, least, cost)
    if best is None:
        print("no pair costs 0.1 dB or less")
    else:
        verdict = "meets" if best[2] >= 0.4 else "misses"
        print(f"most gating within 0.1 dB: data {best[0]}, matrix {best[1]}, least share {100 * best[2]:.1f}%, "
              f"cost {best[3]:.3f} dB ({verdict} the 40% target)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sets", type=int, default=8)
    parser.add_argument("--stride", type=int, choices=(5, 15), default=5)
    parser.add_argument("--thresholds", type=int, nargs=2, default=DEFAULT_THRESHOLDS, metavar=("DATA", "MATRIX"))
    parser.add_argument("--sweep", action="store_true", help="tabulate gating over a grid of thresholds")
    parser.add_argument("--groups", type=int, default=3)
    parser.add_argument("--symbols", type=int, default=2)
    parser.add_argument("--users", type=int, choices=(8, fx.MAX_USERS), default=8,
                        help="16 runs the 16-layer build, antenna mode without gating")
    parser.add_argument("--verbose", action="store_true", help="print every set's differences")
    parser.add_argument("--irc", action="store_true", help="study interference-rejection combining")
    parser.add_argument("--csets", action="store_true", help="study channel sets on a moving channel")
    parser.add_argument("--soft", action="store_true", help="study soft input at several I_A")
    args = parser.parse_args()

    if args.sweep:
        sweep(args)
        return 0
    if args.irc:
        return irc_study(args)
    if args.csets:
        return cs_study(args)
    if args.soft:
        return soft_study(args)

    failed = False
    modes = (False, True) if args.users <= fx.USERS else (False,)
    prefix = "" if args.users <= fx.USERS else f"{args.users} users "
    for beamspace in modes:
        for los in (True, False):
            worst = 0.0
            sets = []
            for seed in range(args.sets):
                data = ChannelSet(set_seed(los, seed), los, beamspace, args.stride, args.users, groups=args.groups,
                                  symbols=args.symbols)
                difference = data.sinr_fixed - data.sinr_float
                worst = max(worst, float(np.max(np.abs(difference))))
                if args.verbose:
                    print(f"  set {seed}: " + " ".join(f"{d:+.3f}" for d in difference), flush=True)
                sets.append(data)
            name = f"{prefix}stride {args.stride} {'beamspace' if beamspace else 'antenna'} {'los' if los else 'nlos'}"
            verdict = "ok" if worst <= 0.3 else "MISSED"
            failed |= worst > 0.3
            print(f"{name:26s} worst |SINR(format) - SINR(float)| = {worst:.3f} dB (target 0.3) {verdict}", flush=True)
            print(unresolved_line(f"{name:26s}", sum(data.unresolved for data in sets),
                                  sum(data.terms for data in sets),
                                  max(data.resolved_gain for data in sets)), flush=True)
            if beamspace:
                cost, least, mean = gating_cost(sets, tuple(args.thresholds))
                verdict = "ok" if (cost <= 0.1 and (least >= 0.4 or not los)) else "MISSED"
                failed |= verdict != "ok"
                print(f"{name:26s} gating {args.thresholds[0]}/{args.thresholds[1]}: worst SINR cost {cost:.3f} dB "
                      f"(target 0.1), gated share least {100 * least:.1f}% mean {100 * mean:.1f}% (target 40% on los) {verdict}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
