"""Phenomenological noise source, with an optional soft readout of every measurement."""

import math

import numpy as np

CODES = 16
CODE_BIN_WIDTH = 1.0
PERFECT_LLR = 40.0


class PhenomenologicalNoise:
    def __init__(self, h, p, q, seed):
        self.h = np.asarray(h, dtype=np.int64)
        self.p = p
        self.q = q
        self.rng = np.random.default_rng(seed)
        self.data_error = np.zeros(self.h.shape[1], dtype=np.uint8)

    def next_round(self):
        """Fresh data flips and measurement flips of one round, and its raw syndrome."""
        m, n = self.h.shape
        data_flips = (self.rng.random(n) < self.p).astype(np.uint8)
        meas_flips = (self.rng.random(m) < self.q).astype(np.uint8)
        self.data_error ^= data_flips
        raw = ((self.h @ self.data_error) & 1).astype(np.uint8) ^ meas_flips
        return data_flips, meas_flips, raw


def _phi(z):
    """Standard normal distribution function."""
    if z == math.inf:
        return 1.0
    if z == -math.inf:
        return 0.0
    return 0.5 * math.erfc(-z / math.sqrt(2.0))


class SoftReadout:
    """Readout of a check bit from two unit-variance Gaussians `separation` apart.

    Bit 0 reads as x ~ N(+s/2, 1) and bit 1 as x ~ N(-s/2, 1), and the hard
    outcome is x < 0, so a measurement is wrong with probability
    Phi(-s/2). The readout LLR ln(P(x | 0) / P(x | 1)) is s x, and the
    probability that the hard outcome is wrong given x is 1 / (1 + e^|LLR|),
    so |LLR| is the exact prior of the measurement variable.

    Code k covers k <= |LLR| < k + 1 for k = 0 to 14, and code 15 every
    |LLR| from 15 on.
    """

    def __init__(self, separation):
        if separation <= 0:
            raise ValueError("the separation must be positive")
        self.separation = float(separation)
        self.mean = self.separation / 2

    @property
    def flip_probability(self):
        return _phi(-self.mean)

    @staticmethod
    def bin_edges(code):
        low = CODE_BIN_WIDTH * code
        high = math.inf if code == CODES - 1 else CODE_BIN_WIDTH * (code + 1)
        return low, high

    @staticmethod
    def code_of(llr_abs):
        codes = np.floor(np.asarray(llr_abs, dtype=float) / CODE_BIN_WIDTH)
        return np.minimum(codes, CODES - 1).astype(np.int32)

    def code_probability(self, code):
        """P(the hard outcome is wrong | its |LLR| falls in the code's bin).

        This is the average of 1 / (1 + e^|LLR|) over the bin, weighted by
        how often a readout lands there. By symmetry we condition on bit 0,
        whose readouts with |x| in [a, b) are wrong for x < 0.
        """
        low, high = self.bin_edges(code)
        a, b = low / self.separation, high / self.separation
        wrong = _phi(-a - self.mean) - _phi(-b - self.mean)
        right = _phi(b - self.mean) - _phi(a - self.mean)
        return wrong / (wrong + right)

    def table(self):
        """Host table: entry k is the probability that a measurement with code k is wrong."""
        return [self.code_probability(k) for k in range(CODES)]

    def read(self, rng, bits):
        """Hard outcomes, wrong flags and |LLR| of one readout of each bit."""
        bits = np.asarray(bits, dtype=np.uint8)
        x = np.where(bits == 1, -self.mean, self.mean) + rng.standard_normal(bits.shape)
        hard = (x < 0).astype(np.uint8)
        return hard, hard ^ bits, self.separation * np.abs(x)


class SoftNoise(PhenomenologicalNoise):
    """Data flips at rate p and a soft readout of every check in every round.

    next_round() returns what the hard source returns and keeps the round's
    |LLR| and codes in `llr` and `codes`. Setting q to 0 makes the readout
    perfect, with every |LLR| at PERFECT_LLR (code 15).
    """

    def __init__(self, h, p, separation, seed):
        self.readout = SoftReadout(separation)
        super().__init__(h, p, self.readout.flip_probability, seed)
        self.llr = None
        self.codes = None

    def next_round(self):
        m, n = self.h.shape
        data_flips = (self.rng.random(n) < self.p).astype(np.uint8)
        self.data_error ^= data_flips
        true_bits = ((self.h @ self.data_error) & 1).astype(np.uint8)
        if self.q == 0:
            raw, meas_flips = true_bits, np.zeros_like(true_bits)
            self.llr = np.full(m, PERFECT_LLR)
        else:
            raw, meas_flips, self.llr = self.readout.read(self.rng, true_bits)
        self.codes = SoftReadout.code_of(self.llr)
        return data_flips, meas_flips, raw


def window_events(h, p, q, seed, erase=0, rounds=8):
    """Detection events [check, round] of one stand-alone window, erased rounds zero."""
    noise = PhenomenologicalNoise(h, p, q, seed)
    previous = np.zeros(h.shape[0], dtype=np.uint8)
    events = np.zeros((h.shape[0], rounds), dtype=np.uint8)
    for t in range(rounds):
        _, _, raw = noise.next_round()
        if (erase >> t) & 1:
            continue
        events[:, t] = raw ^ previous
        previous = raw
    return events


def soft_window(h, p, separation, seed, erase=0, rounds=8):
    """Events, codes and |LLR| [check, round] of one stand-alone soft window.

    An erased round has zero events, and its codes stay as read (ingest
    writes 0 for a missing round, but the erasure makes them unused).
    """
    noise = SoftNoise(h, p, separation, seed)
    previous = np.zeros(h.shape[0], dtype=np.uint8)
    events = np.zeros((h.shape[0], rounds), dtype=np.uint8)
    codes = np.zeros((h.shape[0], rounds), dtype=np.int32)
    llr = np.zeros((h.shape[0], rounds))
    for t in range(rounds):
        _, _, raw = noise.next_round()
        if (erase >> t) & 1:
            continue
        events[:, t] = raw ^ previous
        codes[:, t] = noise.codes
        llr[:, t] = noise.llr
        previous = raw
    return events, codes, llr
