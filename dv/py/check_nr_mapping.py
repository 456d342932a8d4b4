#!/usr/bin/env python3
"""Checks the plant's constellations and the LLR bit order and sign against NR.

NR modulation and soft demodulation come from py3gpp. The checks are:
  * every symbol the plant drew equals py3gpp's nrSymbolModulate of its bits;
  * the LLR rule of the number format specification, evaluated in floating point,
    gives every constellation point of py3gpp the sign of its own bits (positive
    means bit 0), bit 2k on the I axis and bit 2k+1 on the Q axis;
  * that rule has the sign of py3gpp's nrSymbolDemodulate soft output for QPSK and
    16-QAM, and of the exact max-log LLR over py3gpp's constellation for every order;
  * given the reference model's results, each of its LLRs whose magnitude is at
    least 2 has the sign of the max-log LLR of its own unbiased estimate.
"""

import argparse
import itertools
import sys

import numpy as np
from py3gpp import nrSymbolDemodulate, nrSymbolModulate

from lup_plant_files import Slot, load_model_llr, load_model_z

NAMES = {2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
NORM = {2: 2.0, 4: 10.0, 6: 42.0, 8: 170.0}


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, condition, text):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL: {text}")


def constellation(qm):
    """All 2^Q bit patterns (bit q in column q) and their py3gpp symbols."""
    bits = np.array(list(itertools.product([0, 1], repeat=qm)), int)
    symbols = np.asarray(nrSymbolModulate(bits.reshape(-1), NAMES[qm].lower()), complex)
    return bits, symbols


def spec_llr(z, qm):
    """LLR rule of the number format specification in floating point, without its scale."""
    v = np.asarray(z, complex) * np.sqrt(NORM[qm])
    m = qm // 2
    out = np.zeros((len(v), qm))
    for axis, values in ((0, v.real), (1, v.imag)):
        t = values.copy()
        out[:, axis] = t
        for k in range(1, m):
            t = 2 ** (m - k) - np.abs(t)
            out[:, 2 * k + axis] = t
    return out


def maxlog_llr(z, qm):
    """Exact max-log LLR, min distance to a 1 bit minus min distance to a 0 bit."""
    bits, symbols = constellation(qm)
    distance = np.abs(np.asarray(z, complex)[:, None] - symbols[None, :]) ** 2
    out = np.zeros((len(z), qm))
    for q in range(qm):
        out[:, q] = (distance[:, bits[:, q] == 1].min(axis=1)
                     - distance[:, bits[:, q] == 0].min(axis=1))
    return out


def check_rule(checker, rng):
    for qm in NAMES:
        bits, symbols = constellation(qm)

        # noise-free points carry the sign of their own bits
        llr = spec_llr(symbols, qm)
        checker.check(np.all(np.sign(llr) == 1 - 2 * bits),
                      f"{NAMES[qm]}: rule disagrees with the bits of a constellation point")

        # noisy points agree with max-log and, where py3gpp has it, with its demodulator
        noisy = rng.choice(symbols, 4000) + 0.3 * (rng.standard_normal(4000)
                                                  + 1j * rng.standard_normal(4000)) / np.sqrt(2)
        rule = spec_llr(noisy, qm)
        exact = maxlog_llr(noisy, qm)
        clear = np.abs(exact) > 1e-9
        checker.check(np.all(np.sign(rule[clear]) == np.sign(exact[clear])),
                      f"{NAMES[qm]}: rule sign differs from max-log")
        if qm <= 4:
            soft = np.asarray(nrSymbolDemodulate(noisy, NAMES[qm], 0.1, "soft")).reshape(-1, qm)
            clear = np.abs(soft) > 1e-9
            checker.check(np.all(np.sign(rule[clear]) == np.sign(soft[clear])),
                          f"{NAMES[qm]}: rule sign differs from py3gpp soft demodulation")


def check_plant(checker, slot):
    for u in range(slot.users):
        qm = slot.qm[u]
        bits = slot.bits[u].reshape(-1)
        expected = np.asarray(nrSymbolModulate(bits, NAMES[qm].lower()), complex)
        drawn = slot.x[u].reshape(-1)
        error = np.max(np.abs(drawn - expected))
        checker.check(error < 1e-6, f"user {u} {NAMES[qm]}: plant symbol off NR by {error:.2e}")


def check_model(checker, slot, z_path, llr_path):
    z = load_model_z(z_path, slot.users, slot.symbols, slot.nsc)
    llr = load_model_llr(llr_path, slot.qm, slot.symbols, slot.nsc)
    for u in range(slot.users):
        qm = slot.qm[u]
        model = llr[u].reshape(-1, qm)
        exact = maxlog_llr(z[u].reshape(-1), qm)
        firm = (np.abs(model) >= 2) & (np.abs(exact) > 1e-9)
        agree = np.mean(np.sign(model[firm]) == np.sign(exact[firm])) if firm.any() else 0.0
        checker.check(firm.any() and agree == 1.0,
                      f"user {u} {NAMES[qm]}: {100 * agree:.3f}% of firm model LLRs "
                      "have the max-log sign")
        errors = np.mean((model <= 0) != (slot.bits[u].reshape(-1, qm) == 1))
        print(f"user {u} {NAMES[qm]}: model hard-decision bit error rate {errors:.2e}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("slot", nargs="?", help="folder of the plant files")
    parser.add_argument("--model-z", help="unbiased estimates of the reference model")
    parser.add_argument("--model-llr", help="LLRs of the reference model")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if bool(args.model_z) != bool(args.model_llr):
        parser.error("--model-z and --model-llr go together")
    if args.model_z and not args.slot:
        parser.error("the model's results need the plant slot")

    checker = Checker()
    check_rule(checker, np.random.default_rng(args.seed))
    if args.slot:
        slot = Slot(args.slot)
        check_plant(checker, slot)
        if args.model_z:
            check_model(checker, slot, args.model_z, args.model_llr)
    print(f"{checker.passed} passed, {checker.failed} failed")
    return 1 if checker.failed or not checker.passed else 0


if __name__ == "__main__":
    sys.exit(main())
