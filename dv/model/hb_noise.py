"""Phenomenological noise source."""

import numpy as np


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
