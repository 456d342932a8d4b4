"""Readers for the slot files that the testbench's radio plant writes."""

from pathlib import Path

import numpy as np

FULL_SCALE = 32768.0
ANTENNAS = 64
LANES = 16


class Slot:
    """One plant slot: geometry, channels, received vectors and transmitted data.

    With interferers, h_true and h_est hold the users' columns first and then the
    interferers' (true channels at their received level, and the interference
    vectors as written to memory). h_true is indexed [symbol, subcarrier, column]
    and h_est [set, basepoint, column]. A static channel is written for symbol 0
    alone and is repeated here for every symbol.
    """

    def __init__(self, folder):
        self.folder = Path(folder)
        meta = {}
        for line in (self.folder / "meta.txt").read_text().split("\n"):
            if line.strip():
                key, value = line.split()
                meta[key] = value
        self.meta = meta
        self.users = int(meta["users"])
        self.interferers = int(meta.get("interferers", 0))
        self.columns = self.users + self.interferers
        self.symbols = int(meta["symbols"])
        self.nsc = int(meta["nsc"])
        self.stride = int(meta["stride"])
        self.noise_var = float(meta["noise_var"])
        self.qm = [int(meta[f"qm{u}"]) for u in range(self.users)]
        self.gain = [float(meta[f"gain{u}"]) for u in range(self.users)]

        self.doppler_hz = float(meta.get("doppler_hz", 0.0))
        self.sets = int(meta.get("sets", 1))
        self.set_first = [int(meta.get(f"set_first{d}", 0)) for d in range(self.sets)]

        rows = np.loadtxt(self.folder / "h_true.txt", ndmin=2)
        self.h_true = np.zeros((self.symbols, self.nsc, self.columns, ANTENNAS), complex)
        t, k, u = (rows[:, i].astype(int) for i in range(3))
        self.h_true[t, k, u] = rows[:, 3::2] + 1j * rows[:, 4::2]
        if t.max() == 0:
            self.h_true[1:] = self.h_true[0]

        rows = np.loadtxt(self.folder / "h_est.txt", ndmin=2)
        count = int(rows[:, 1].max()) + 1
        self.h_est = np.zeros((self.sets, count, self.columns, ANTENNAS), complex)
        d, p, u = (rows[:, i].astype(int) for i in range(3))
        self.h_est[d, p, u] = (rows[:, 3::2] + 1j * rows[:, 4::2]) / FULL_SCALE

        rows = np.loadtxt(self.folder / "y.txt", ndmin=2)
        self.y = np.zeros((self.symbols, self.nsc, ANTENNAS), complex)
        s = rows[:, 0].astype(int)
        k = rows[:, 1].astype(int)
        self.y[s, k] = (rows[:, 2::2] + 1j * rows[:, 3::2]) / FULL_SCALE

        rows = np.loadtxt(self.folder / "x.txt", ndmin=2)
        self.x = np.zeros((self.users, self.symbols, self.nsc), complex)
        u, s, k = (rows[:, i].astype(int) for i in range(3))
        self.x[u, s, k] = rows[:, 3] + 1j * rows[:, 4]

        self.bits = [np.zeros((self.symbols, self.nsc, q), int) for q in self.qm]
        for line in (self.folder / "bits.txt").read_text().split("\n"):
            if line.strip():
                values = [int(v) for v in line.split()]
                self.bits[values[0]][values[1], values[2]] = values[3:]

    def set_symbols(self, d):
        """Data symbols of channel set d."""
        last = self.set_first[d + 1] if d + 1 < self.sets else self.symbols
        return range(self.set_first[d], last)

    def groups(self):
        return (self.nsc + LANES - 1) // LANES

    def group_lanes(self, g):
        return min(LANES, self.nsc - LANES * g)

    def basepoint_lanes(self, g):
        """Basepoint lanes of group g, as far as its valid lanes reach."""
        return [lane for lane in range(0, LANES, self.stride) if lane < self.group_lanes(g)]


def load_model_z(path, users, symbols, nsc):
    """Unbiased estimates of the reference model, indexed [user, symbol, subcarrier]."""
    rows = np.loadtxt(path, ndmin=2)
    z = np.zeros((users, symbols, nsc), complex)
    u, s, k = (rows[:, i].astype(int) for i in range(3))
    z[u, s, k] = rows[:, 3] + 1j * rows[:, 4]
    return z


def load_model_llr(path, qm, symbols, nsc):
    """LLRs of the reference model, a list per user of arrays [symbol, subcarrier, bit]."""
    llr = [np.zeros((symbols, nsc, q), int) for q in qm]
    for line in Path(path).read_text().split("\n"):
        if line.strip():
            values = [int(v) for v in line.split()]
            llr[values[0]][values[1], values[2]] = values[3:]
    return llr
