"""NR constellations on the odd-integer grid and their bit mapping."""

import numpy as np
from py3gpp.nrSymbolModulate import nrSymbolModulate

QPSK, QAM16, QAM64, QAM256 = 0, 1, 2, 3

NAMES = {QPSK: "qpsk", QAM16: "16qam", QAM64: "64qam", QAM256: "256qam"}
QM = {QPSK: 2, QAM16: 4, QAM64: 6, QAM256: 8}
NORM = {QPSK: 2, QAM16: 10, QAM64: 42, QAM256: 170}
LEVELS = {QPSK: 2, QAM16: 4, QAM64: 8, QAM256: 16}


def _build(code):
    qm = QM[code]
    count = 1 << qm
    # Every symbol index once, bits b0 first.
    bits = ((np.arange(count)[:, None] >> (qm - 1 - np.arange(qm))[None, :]) & 1)
    symbols = nrSymbolModulate(bits.reshape(-1).astype(np.int8), NAMES[code])
    grid = symbols * np.sqrt(NORM[code])
    grid_i = np.rint(grid.real).astype(np.int64)
    grid_q = np.rint(grid.imag).astype(np.int64)
    assert np.allclose(grid_i, grid.real) and np.allclose(grid_q, grid.imag)
    return bits.astype(np.int64), symbols, grid_i, grid_q


class Constellation:
    """Table of one modulation: symbols, grid levels and per-bit level sets.

    bits[s, b] is bit b (3GPP order) of symbol index s, symbols[s] the unit
    power point from py3gpp, grid_i / grid_q its odd-integer levels.
    level_sets[b] = (levels with bit b = 0, levels with bit b = 1) on the
    axis that carries bit b (even b on I, odd b on Q).
    """

    def __init__(self, code):
        self.code = code
        self.qm = QM[code]
        self.norm = NORM[code]
        self.levels = LEVELS[code]
        self.bits, self.symbols, self.grid_i, self.grid_q = _build(code)
        self.level_sets = []
        for b in range(self.qm):
            axis = self.grid_i if b % 2 == 0 else self.grid_q
            zero = np.unique(axis[self.bits[:, b] == 0])
            one = np.unique(axis[self.bits[:, b] == 1])
            self.level_sets.append((zero, one))

    def modulate(self, bits):
        """bits [n, qm] of 0/1 -> unit-power complex symbols [n]."""
        weights = 1 << (self.qm - 1 - np.arange(self.qm))
        index = bits.astype(np.int64) @ weights
        return self.symbols[index]


TABLES = {code: Constellation(code) for code in (QPSK, QAM16, QAM64, QAM256)}
