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
"""

import argparse
import sys

import numpy as np

import lup_format as fx

SPACING_HZ = 120e3
ENTRY_RMS = 2.0**-6
DEFAULT_THRESHOLDS = (64, 16)
SWEEP_DATA = (16, 23, 32, 45, 64, 91, 128, 181, 256, 362, 512, 724, 1024, 2048, 32768)
SWEEP_MATRIX = (2, 4, 8, 16, 32, 64, 128, 256, 512, 1024, 2048, 32768)


def channel(rng, los, nsc, users):
    k = np.arange(nsc)[:, None]
    b = np.arange(fx.ANTENNAS)[None, :]
    h = np.zeros((nsc, fx.ANTENNAS, users), dtype=complex)
    for u in range(users):
        if los:
            gains = np.array([1.0])
            delays = rng.uniform(0, 50e-9, 1)
        else:
            gains = (rng.standard_normal(6) + 1j * rng.standard_normal(6)) / np.sqrt(12)
            delays = rng.uniform(0, 300e-9, 6)
        angles = rng.uniform(-np.pi / 3, np.pi / 3, len(gains))
        spread = 10 ** (rng.uniform(-3, 3) / 20)
        for gain, angle, delay in zip(gains, angles, delays):
            steering = np.exp(1j * np.pi * b * np.sin(angle))
            h[:, :, u] += gain * steering * np.exp(-2j * np.pi * k * SPACING_HZ * delay)
        h[:, :, u] *= spread * ENTRY_RMS
    return h


def qam256(rng, shape):
    bits = rng.integers(0, 2, shape + (8,))
    i = (1 - 2 * bits[..., 0]) * (8 - (1 - 2 * bits[..., 2]) * (4 - (1 - 2 * bits[..., 4]) * (2 - (1 - 2 * bits[..., 6]))))
    q = (1 - 2 * bits[..., 1]) * (8 - (1 - 2 * bits[..., 3]) * (4 - (1 - 2 * bits[..., 5]) * (2 - (1 - 2 * bits[..., 7]))))
    return (i + 1j * q) / np.sqrt(170)


def quantize(x):
    re = np.clip(np.floor(np.real(x) * 2**15 + 0.5), -32768, 32767).astype(np.int64)
    im = np.clip(np.floor(np.imag(x) * 2**15 + 0.5), -32768, 32767).astype(np.int64)
    return re, im


def sinr_db(z, s):
    return 10 * np.log10(np.mean(np.abs(s) ** 2, axis=0) / np.mean(np.abs(z - s) ** 2, axis=0))


def set_seed(los, index):
    return 1000 * (1 + los) + index


class ChannelSet:
    """Threshold-independent part of one set: equalizer inputs of every lane and symbol."""

    def __init__(self, seed, los, beamspace, stride=5, users=8, groups=3, symbols=2, snr_db=30.0):
        rng = np.random.default_rng(seed)
        nsc = 16 * groups
        h = channel(rng, los, nsc, users)
        n0 = ENTRY_RMS**2 * 10 ** (-snr_db / 10)
        noise_var = int(round(n0 * 2**30))
        s = qam256(rng, (symbols, nsc, users))
        noise = np.sqrt(n0 / 2) * (rng.standard_normal((symbols, nsc, fx.ANTENNAS)) + 1j * rng.standard_normal((symbols, nsc, fx.ANTENNAS)))
        y = np.einsum("kbu,sku->skb", h, s) + noise
        est_err = np.sqrt(n0 / 2) * (rng.standard_normal(h.shape) + 1j * rng.standard_normal(h.shape))
        h_est = h + est_err

        self.users = users
        self.s = s.reshape(-1, users)
        self.inputs = []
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
    args = parser.parse_args()

    if args.sweep:
        sweep(args)
        return 0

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
            if beamspace:
                cost, least, mean = gating_cost(sets, tuple(args.thresholds))
                verdict = "ok" if (cost <= 0.1 and (least >= 0.4 or not los)) else "MISSED"
                failed |= verdict != "ok"
                print(f"{name:26s} gating {args.thresholds[0]}/{args.thresholds[1]}: worst SINR cost {cost:.3f} dB "
                      f"(target 0.1), gated share least {100 * least:.1f}% mean {100 * mean:.1f}% (target 40% on los) {verdict}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
