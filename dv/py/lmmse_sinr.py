#!/usr/bin/env python3
"""Floating-point LMMSE detector with the block's basepoints and linear interpolation.

Reads a plant slot, builds the LMMSE matrix at every basepoint of every channel
set from that set's estimates, interpolates it across the group's lanes, detects
each data symbol with the matrices of its own set, and reports each user's
post-equalization SINR. When the slot carries interference vectors, the matrix is
the IRC filter H^H (H H^H + G G^H + N0 I)^-1 and the SINR counts the interferers.
Given the reference model's unbiased estimates, it also checks that the model's
SINR is within the tolerance of the floating-point one, and with --bit-errors it
counts the hard-decision bit errors of both detectors against the plant's bits.
"""

import argparse
import sys

import numpy as np

from lup_plant_files import LANES, Slot, load_model_z


def lmmse(h, noise_var, users=None):
    """IRC filter of the first `users` rows of h [columns, antennas], the rest being interference vectors.

    Without interference vectors this is W = (H^H H + N0 I)^-1 H^H. With them it is
    H^H (H H^H + G G^H + N0 I)^-1, formed in the antenna domain from the covariance.
    """
    users = h.shape[0] if users is None else users
    users_h = h[:users]
    interference = h[users:]
    covariance = users_h.T @ users_h.conj() + interference.T @ interference.conj() + noise_var * np.eye(h.shape[1])
    return np.linalg.solve(covariance.T, users_h.conj().T).T


def soft_terms(h, noise_var, users, precisions):
    """Soft-input terms of one basepoint from h [columns, antennas], users first.

    The filter W = A^-1 Hc^H has the loading l[c] = N0 r[c] for the users and N0
    for the interference vectors, T = W Hc, mu[u] = T[u][u] and n[u] is the power
    of noise and interference vectors in user u's output. Returns W [columns,
    antennas], T [columns, columns], n [users] and mu [users].
    """
    columns = h.shape[0]
    hc = h.T
    loading = noise_var * np.concatenate([np.asarray(precisions, float)[:users], np.ones(columns - users)])
    a = hc.conj().T @ hc + np.diag(loading)
    w = np.linalg.solve(a, hc.conj().T)
    t = w @ hc
    n = noise_var * np.sum(np.abs(w[:users]) ** 2, axis=1) + np.sum(np.abs(t[:users, users:]) ** 2, axis=1)
    return w, t, n, np.real(np.diag(t))[:users]


def soft_cancel(w, t, n, mu, y, mean, variance):
    """Cancelled estimates of one resource element.

    w, t, n and mu are a lane's interpolated terms, y the received vector and
    mean, variance the users' soft symbols. Returns z = (W_u y - sum over j != u
    of T[u][j] mean[j]) / mu[u] and the element's SINR mu^2 / NPI, with NPI the
    sum over j != u of |T[u][j]|^2 variance[j] plus n[u].
    """
    users = len(mu)
    block = t[:users, :users].copy()
    np.fill_diagonal(block, 0)
    cancel = block @ mean
    npi = np.abs(block) ** 2 @ variance + n
    z = (w[:users] @ y - cancel) / mu
    with np.errstate(divide="ignore"):
        sinr = np.where(npi > 0, mu**2 / np.maximum(npi, 1e-300), np.inf)
    return z, sinr


def float_llr(z, sinr, qm):
    """Max-log LLRs in nats of one user's estimates z with per-element SINR, NR bit order."""
    norm = {2: 2.0, 4: 10.0, 6: 42.0, 8: 170.0}[qm]
    v = np.asarray(z, complex) * np.sqrt(norm)
    m = qm // 2
    scale = 4.0 * np.asarray(sinr, float) / norm
    out = np.zeros(v.shape + (qm,))
    for axis, values in ((0, v.real), (1, v.imag)):
        level = values.copy()
        for k in range(m):
            if k > 0:
                level = 2 ** (m - k) - np.abs(level)
            # an infinite SINR on a level of exactly zero gives no preference
            out[..., 2 * k + axis] = np.where(level == 0, 0.0, scale * level)
    return out


def lane_weights(slot, g, spec_weights):
    """For each valid lane: (left basepoint index, right basepoint index, weight of right)."""
    lanes = slot.basepoint_lanes(g)
    result = []
    for lane in range(slot.group_lanes(g)):
        left = max(i for i, b in enumerate(lanes) if b <= lane)
        if left == len(lanes) - 1:
            result.append((left, left, 0.0))
            continue
        n = lane - lanes[left]
        c = n / slot.stride
        if spec_weights:
            c = np.floor(1024 * c + 0.5) / 1024
        result.append((left, left + 1, c))
    return result


def detect(slot, spec_weights=False):
    """Unbiased estimates z[user, symbol, subcarrier], analytic SINR terms, and the gain of
    each user's unbiased estimate on the true channel, each indexed [user, symbol, subcarrier].

    Each group-segment (a group with one channel set) has the matrices of its own set's
    estimates, interpolated across the group's lanes.
    """
    users = slot.users
    shape = (users, slot.symbols, slot.nsc)
    z = np.zeros(shape, complex)
    gain = np.zeros(shape, complex)
    signal = np.zeros(shape)
    disturbance = np.zeros(shape)
    p = 0
    for g in range(slot.groups()):
        count = len(slot.basepoint_lanes(g))
        for d in range(slot.sets):
            h = slot.h_est[d, p : p + count]
            w_bp = [lmmse(h[i], slot.noise_var, users) for i in range(count)]
            mu_bp = [np.real(np.sum(w * h[i, :users], axis=1)) for i, w in enumerate(w_bp)]
            symbols = list(slot.set_symbols(d))
            for lane, (a, b, c) in enumerate(lane_weights(slot, g, spec_weights)):
                k = LANES * g + lane
                w = (1 - c) * w_bp[a] + c * w_bp[b]
                mu = (1 - c) * mu_bp[a] + c * mu_bp[b]
                x_hat = w @ slot.y[symbols, k, :].T
                z[:, symbols, k] = x_hat / mu[:, None]

                # true channels of the users and interferers at each symbol's own time
                noise = slot.noise_var * np.sum(np.abs(w) ** 2, axis=1)
                for s in symbols:
                    cross = w @ slot.h_true[s, k].T
                    gain[:, s, k] = np.diag(cross[:, :users]) / mu
                    power = np.abs(cross) ** 2
                    signal[:, s, k] = np.diag(power[:, :users])
                    disturbance[:, s, k] = power.sum(axis=1) - np.diag(power) + noise
        p += count
    return z, signal, disturbance, gain


def sinr_db(estimate, truth):
    error = np.mean(np.abs(estimate - truth) ** 2)
    return 10 * np.log10(np.mean(np.abs(truth) ** 2) / error)


def bit_errors(slot, u, z):
    """Hard decisions of user u's estimates z[symbol, subcarrier] against the plant's bits:
    the error count and the (symbol, subcarrier) of every symbol with an error."""
    # imported here, so that the study does not need py3gpp
    from check_nr_mapping import spec_llr

    decided = spec_llr(z.reshape(-1), slot.qm[u]) < 0
    wrong = decided != slot.bits[u].reshape(-1, slot.qm[u]).astype(bool)
    places = [divmod(int(n), slot.nsc) for n in np.flatnonzero(wrong.any(axis=1))]
    return int(wrong.sum()), places


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("slot", help="folder of the plant files")
    parser.add_argument("--model-z", help="unbiased estimates of the reference model")
    parser.add_argument("--tolerance-db", type=float, default=0.3)
    parser.add_argument("--spec-weights", action="store_true",
                        help="round the interpolation weights to 1/1024 as the block does")
    parser.add_argument("--bit-errors", action="store_true",
                        help="count the hard-decision bit errors of each user")
    args = parser.parse_args()

    slot = Slot(args.slot)
    z, signal, disturbance, gain = detect(slot, args.spec_weights)
    model_z = None
    if args.model_z:
        model_z = load_model_z(args.model_z, slot.users, slot.symbols, slot.nsc)

    failures = 0
    print(f"{slot.users} users, {slot.interferers} interferers, {slot.nsc} subcarriers, {slot.symbols} symbols, "
          f"stride {slot.stride}, N0 {slot.noise_var:.3e}, {slot.sets} channel sets, Doppler {slot.doppler_hz:.0f} Hz")
    print("user  Q  analytic dB  float dB  model dB  difference dB")
    for u in range(slot.users):
        analytic = 10 * np.log10(signal[u].sum() / disturbance[u].sum())
        floating = sinr_db(z[u], slot.x[u])
        line = f"{u:4d} {slot.qm[u]:2d} {analytic:12.2f} {floating:9.2f}"
        if model_z is not None:
            fixed = sinr_db(model_z[u], slot.x[u])
            difference = fixed - floating
            verdict = "ok" if abs(difference) <= args.tolerance_db else "FAIL"
            failures += verdict != "ok"
            line += f" {fixed:9.2f} {difference:14.2f}  {verdict}"
        print(line)

    if args.bit_errors:
        for u in range(slot.users):
            count, places = bit_errors(slot, u, z[u])
            line = f"user {u}: float {count} bit errors of {slot.bits[u].size} at {places}"
            if model_z is not None:
                count, places = bit_errors(slot, u, model_z[u])
                line += f", model {count} at {places}"
            print(line)
            for n, k in sorted(set(places)):
                print(f"  symbol {n} subcarrier {k}: gain {abs(gain[u, n, k]):.4f} at "
                      f"{np.degrees(np.angle(gain[u, n, k])):.2f} degrees")

    if model_z is not None:
        print(f"{failures} failed, {slot.users - failures} passed "
              f"(tolerance {args.tolerance_db} dB)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
