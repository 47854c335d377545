"""GF(2) checks of committed corrections and logical failure, with galois."""

import galois
import numpy as np

GF2 = galois.GF2


def correction_parity(h, data_correction, meas_flips, carry):
    """Parity per check and round of a committed correction.

    data_correction is [qubit, round], meas_flips [check, round] and carry
    [check], the measurement flips of the round before the first.
    """
    h = GF2(np.asarray(h, dtype=np.uint8))
    data = GF2(np.asarray(data_correction, dtype=np.uint8))
    meas = np.asarray(meas_flips, dtype=np.uint8)
    previous = np.concatenate([np.asarray(carry, dtype=np.uint8)[:, None], meas[:, :-1]], axis=1)
    return np.asarray(h @ data) ^ meas ^ previous


def reproduces_events(h, data_correction, meas_flips, carry, events):
    parity = correction_parity(h, data_correction, meas_flips, carry)
    return bool(np.array_equal(parity, np.asarray(events, dtype=np.uint8)))


def row_space_rank(matrix):
    return int(np.linalg.matrix_rank(GF2(np.asarray(matrix, dtype=np.uint8))))


def logical_operators(h_check, h_other):
    """Operators that commute with h_check's stabilizers and are not in h_other's row space.

    An error that h_check sees (Z errors for an X-check matrix) fails when it
    anticommutes with one of these, the logicals of the other type, which are
    the kernel of h_other modulo the row space of h_check.
    """
    h_check = GF2(np.asarray(h_check, dtype=np.uint8))
    h_other = GF2(np.asarray(h_other, dtype=np.uint8))
    kernel = h_other.null_space()
    base = h_check.row_space()
    rank = base.shape[0]

    # pivot columns of [base; kernel] taken as columns pick kernel rows independent of base
    stacked = np.vstack([base, kernel]).T
    reduced = stacked.row_reduce()
    pivots = [int(np.flatnonzero(row)[0]) for row in np.asarray(reduced) if row.any()]
    chosen = [kernel[p - rank] for p in pivots if p >= rank]
    if len(chosen) != kernel.shape[0] - rank or sum(p < rank for p in pivots) != rank:
        raise ArithmeticError("logical operator count does not match k")
    return np.array(chosen, dtype=np.uint8)


def code_dimension(h_x, h_z):
    n = np.asarray(h_x).shape[1]
    return n - row_space_rank(h_x) - row_space_rank(h_z)


def logical_failure(h_check, logicals, residual):
    """A residual error that leaves no syndrome and flips a logical."""
    h = GF2(np.asarray(h_check, dtype=np.uint8))
    residual = GF2(np.asarray(residual, dtype=np.uint8) & 1)
    if np.asarray(h @ residual).any():
        raise ValueError("residual error still has a syndrome")
    flips = np.asarray(GF2(np.asarray(logicals, dtype=np.uint8)) @ residual)
    return bool(flips.any())
