"""Floating-point sum-product decoder on the same graph, legs and stop rules."""

import numpy as np

import hb_engine as he
import hb_formats as fmt
from hb_codes import DATA_POSITIONS, MAX_CHECKS, POSITIONS, PORTS, SLOTS, VAR_CYCLES

ROUNDS = he.ROUNDS
LSB = 0.25
INF_WEIGHT = 16.0
TANH_LIMIT = 1.0 - 1e-15


class FloatEngine(he.Engine):
    """Same phases as the bit-exact engine with real-valued messages and exact priors."""

    def __init__(self, graph, cls, win, probabilities=None):
        self.probabilities = probabilities
        super().__init__(graph, cls, win)
        self.v2c = np.zeros((MAX_CHECKS, SLOTS, ROUNDS))
        self.c2v = np.zeros_like(self.v2c)
        self.marg = np.zeros((VAR_CYCLES, POSITIONS, ROUNDS))

    def _priors(self):
        super()._priors()
        # exact log-likelihoods where the probabilities are known, else the fixed-point prior
        l0 = self.l0.astype(float) * LSB
        if self.probabilities is not None:
            probs = np.array(self.probabilities, dtype=float)[self.graph.types]
            with np.errstate(divide="ignore"):
                exact = np.log((1 - probs) / probs)
            exact = np.repeat(exact[:, :, None], ROUNDS, axis=2)
            erased = np.array([(self.win.erase >> t) & 1 for t in range(ROUNDS)], dtype=bool)
            meas = np.arange(POSITIONS) >= DATA_POSITIONS
            exact = np.where(meas[None, :, None] & erased[None, None, :], 0.0, exact)
            l0 = np.where(self.pinned, 0.0, exact)

        # A soft window with its readout LLRs gives each measurement variable
        # of finite type prior its exact |LLR|, or zero in an erased round.
        if self.win.soft and self.win.readout_llr is not None:
            llr = np.asarray(self.win.readout_llr, dtype=float)[self.graph.meas_check]
            type_codes = np.array(self.cls.priors, dtype=np.int32)[self.graph.types]
            finite = ((type_codes[:, DATA_POSITIONS:] >> fmt.PRIOR_EXN_LSB) & 3) != fmt.EXN_INF
            erased = np.array([(self.win.erase >> t) & 1 for t in range(ROUNDS)], dtype=bool)
            exact = np.where(erased[None, None, :], 0.0, llr)
            soft = np.repeat(finite[:, :, None], ROUNDS, axis=2)
            l0[:, DATA_POSITIONS:] = np.where(soft, exact, l0[:, DATA_POSITIONS:])
            self.pinned[:, DATA_POSITIONS:] &= ~soft
        self.l0 = l0
        self.weight = np.where(self.pinned, INF_WEIGHT, np.abs(l0))

    def gammas(self, leg):
        return super().gammas(leg) / 32.0

    def check_phase(self):
        t = np.tanh(np.clip(self.v2c, -40, 40) / 2)
        prefix = np.ones_like(t)
        suffix = np.ones_like(t)
        for s in range(1, SLOTS):
            prefix[:, s] = prefix[:, s - 1] * t[:, s - 1]
            suffix[:, SLOTS - 1 - s] = suffix[:, SLOTS - s] * t[:, SLOTS - s]
        others = prefix * suffix
        sign = 1.0 - 2.0 * self.syndrome[:, None, :]
        self.c2v = 2 * np.arctanh(np.clip(others, -TANH_LIMIT, TANH_LIMIT)) * sign

    def _c2v_inputs(self, zero):
        inputs = np.zeros((VAR_CYCLES, POSITIONS, PORTS, ROUNDS))
        if zero:
            return inputs
        g = self.graph
        data = self.c2v[g.data_check, g.data_slot, :]
        inputs[:, :DATA_POSITIONS] = np.where(g.used[..., None], data, 0.0)
        meas = self.c2v[g.meas_check]
        inputs[:, DATA_POSITIONS:, 0, :] = meas[:, :, 6, :]
        inputs[:, DATA_POSITIONS:, 1, :ROUNDS - 1] = meas[:, :, 7, 1:]
        return inputs

    def variable_phase(self, mode, gamma):
        g = self.graph
        inputs = self._c2v_inputs(zero=mode != "iterate")
        lam = self.l0 if mode == "first" else self.l0 + gamma * (self.marg - self.l0)
        total = lam + inputs.sum(axis=2)
        pinned = self.pinned[:, :, None, :]
        signed_inf = np.where(self.pin_sign == 1, -np.inf, np.inf)[:, :, None, :]
        out = np.where(pinned, signed_inf, total[:, :, None, :] - inputs)

        v2c = np.empty_like(self.v2c)
        data_out = np.where(g.used[..., None], out[:, :DATA_POSITIONS], np.inf)
        v2c.reshape(-1, ROUNDS)[g.data_flat.reshape(-1)] = data_out.reshape(-1, ROUNDS)
        meas_out = out[:, DATA_POSITIONS:]
        v2c[g.meas_check, 6, :] = meas_out[:, :, 0, :]
        v2c[g.meas_check, 7, 0] = np.inf
        v2c[g.meas_check, 7, 1:] = meas_out[:, :, 1, :ROUNDS - 1]
        self.v2c = v2c

        decision = np.where(self.pinned, self.pin_sign == 1, total < 0)
        marginal = np.where(self.pinned, np.where(self.pin_sign == 1, -np.inf, np.inf), total)
        if mode == "later":
            return None
        self.marg = np.where(self.pinned, 0.0, marginal)
        return decision

    def scan(self, decision):
        unsatisfied, flipped, _ = super().scan(decision)
        weight = float((self.weight * decision).sum())
        return unsatisfied, flipped, weight


def decode(graph, cls, win, probabilities=None, **options):
    """Float decode of one window; probabilities gives exact priors per variable type."""
    def factory(g, c, w):
        return FloatEngine(g, c, w, probabilities)
    return he.decode(graph, cls, win, engine_type=factory, **options)
