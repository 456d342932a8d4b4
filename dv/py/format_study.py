"""Accuracy study of the number format against a floating-point LMMSE detector.

Runs 8 line-of-sight and 8 non-line-of-sight seeded channel sets at 30 dB SNR
with 256-QAM, at stride 5 or 15, in antenna and beamspace mode, and reports each
user's post-equalization SINR of the bit-accurate format and of the float
detector with the same basepoints and interpolation. With --thresholds it also
reports the SINR cost and the share of gated MACs of the given gating
thresholds. Exits non-zero when a target of the requirements is missed.
"""

import argparse
import sys

import numpy as np

import lup_format as fx

SPACING_HZ = 120e3
ENTRY_RMS = 2.0**-6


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


def run_set(seed, los, beamspace, thresholds, stride=5, users=8, groups=3, symbols=2, snr_db=30.0):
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

    z_fix = np.zeros((symbols, nsc, users), dtype=complex)
    z_float = np.zeros((symbols, nsc, users), dtype=complex)
    counter = fx.Counter()
    macs = 0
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
            hr8 = np.zeros((fx.ANTENNAS, fx.USERS), dtype=np.int64)
            hi8 = np.zeros((fx.ANTENNAS, fx.USERS), dtype=np.int64)
            hr8[:, :users] = hr
            hi8[:, :users] = hi
            fixed_terms[lane] = fx.bpu(hr8, hi8, users, noise_var, counter)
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
                x_r, x_i = fx.equalize(w_r, w_i, yr, yi, users, thresholds[0], thresholds[1], counter)
                z_r, z_i = fx.unbias(x_r, x_i, inv_bias, counter)
                z_fix[sym, k] = (z_r[:users] + 1j * z_i[:users]) * 2.0**-13
                z_float[sym, k] = (w_f @ y[sym, k]) * inv_mu_f
                macs += fx.ANTENNAS * users
    return sinr_db(z_fix.reshape(-1, users), s.reshape(-1, users)), sinr_db(z_float.reshape(-1, users), s.reshape(-1, users)), counter, macs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sets", type=int, default=8)
    parser.add_argument("--stride", type=int, choices=(5, 15), default=5)
    parser.add_argument("--thresholds", type=int, nargs=2, default=None, metavar=("DATA", "MATRIX"))
    args = parser.parse_args()

    failed = False
    for beamspace in (False, True):
        for los in (True, False):
            worst = 0.0
            loss = []
            gated_share = []
            for seed in range(args.sets):
                set_seed = 1000 * (1 + los) + seed
                fixed, floating, counter, macs = run_set(set_seed, los, beamspace, (0, 0), args.stride)
                worst = max(worst, float(np.max(np.abs(fixed - floating))))
                if beamspace and args.thresholds is not None:
                    gated, _, gcounter, _ = run_set(set_seed, los, beamspace, tuple(args.thresholds), args.stride)
                    loss.append(float(np.max(fixed - gated)))
                    gated_share.append(gcounter.gated / macs)
            name = f"stride {args.stride} {'beamspace' if beamspace else 'antenna'} {'los' if los else 'nlos'}"
            verdict = "ok" if worst <= 0.3 else "MISSED"
            failed |= worst > 0.3
            print(f"{name:26s} worst |SINR(format) - SINR(float)| = {worst:.3f} dB (target 0.3) {verdict}")
            if loss:
                share = min(gated_share)
                verdict = "ok" if (max(loss) <= 0.1 and (share >= 0.4 or not los)) else "MISSED"
                failed |= verdict != "ok"
                print(f"{name:26s} gating {args.thresholds}: worst SINR cost {max(loss):.3f} dB (target 0.1), "
                      f"gated share min {share:.3f} (target 0.4 on los) {verdict}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
