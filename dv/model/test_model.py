"""Self-tests of the reference model."""

import math
import struct
import sys
import unittest
from decimal import Decimal, localcontext
from fractions import Fraction
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import hb_codes as hc  # noqa: E402
import hb_engine as he  # noqa: E402
import hb_float as hf  # noqa: E402
import hb_formats as fmt  # noqa: E402
import hb_gf2  # noqa: E402
import hb_stream as hs  # noqa: E402
import hb_vectors as hv  # noqa: E402
from hb_noise import window_events  # noqa: E402

GAMMA_TABLE = [-8, -4, 0, 2, 4, 6, 8, 10, 12, 14, 16, -2, -6, 3, 5, 7]


def f32(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def as_decimal(value):
    fraction = Fraction(value)
    with localcontext() as ctx:
        ctx.prec = 200
        return Decimal(fraction.numerator) / Decimal(fraction.denominator)


def threshold_bits():
    """Largest binary32 pattern x with x <= 1 / (1 + exp((j - 0.5) / 4)), j = 1..63."""
    table = []
    for j in range(1, 64):
        with localcontext() as ctx:
            ctx.prec = 60
            exact = Decimal(1) / (1 + ((Decimal(j) - Decimal("0.5")) / 4).exp())
        bits = struct.unpack("<I", struct.pack("<f", float(exact)))[0]
        while as_decimal(f32(bits)) > exact:
            bits -= 1
        while as_decimal(f32(bits + 1)) <= exact:
            bits += 1
        table.append(bits)
    return table


THRESHOLDS = threshold_bits()


def prior_by_thresholds(bits):
    """The hardware's table method, written separately from the model's logarithm."""
    value = Fraction(f32(bits))
    if value == 0:
        return fmt.PRIOR_POS_INF
    if value == 1:
        return fmt.PRIOR_NEG_INF
    if value == Fraction(1, 2):
        return fmt.PRIOR_ZERO
    negative = value > Fraction(1, 2)
    small = 1 - value if negative else value
    small_bits = struct.unpack("<I", struct.pack("<f", float(small)))[0]
    assert Fraction(f32(small_bits)) == small, "1 - p must be exact"
    k = sum(1 for t in THRESHOLDS if small_bits <= t)
    if k == 0:
        return fmt.PRIOR_ZERO
    return 0x80 | (int(negative) << 6) | k


class PriorConversion(unittest.TestCase):
    def test_special_values(self):
        self.assertEqual(fmt.prior_from_bits(0x00000000), 0x100)
        self.assertEqual(fmt.prior_from_bits(0x80000000), 0x100)
        self.assertEqual(fmt.prior_from_bits(0x3F800000), 0x140)
        self.assertEqual(fmt.prior_from_bits(0x3F000000), 0x000)
        for bad in (0x7FC00000, 0xFFC00001, 0x7F800001, 0xBF800000, 0x80000001, 0x3F800001,
                    0x7F800000, 0x40000000, 0xFF800000):
            with self.assertRaises(fmt.PriorRefused, msg=hex(bad)):
                fmt.prior_from_bits(bad)

    def test_known_values(self):
        # 4 ln(99) = 18.38 -> 18, 4 ln(3) = 4.39 -> 4, 4 ln(1/0.4995 - 1) = 0.008 -> zero tag
        self.assertEqual(fmt.prior_from_float(0.01), 0x80 | 18)
        self.assertEqual(fmt.prior_from_float(0.99), 0x80 | 0x40 | 18)
        self.assertEqual(fmt.prior_from_float(0.25), 0x80 | 4)
        self.assertEqual(fmt.prior_from_float(0.4995), 0x000)
        self.assertEqual(fmt.prior_from_float(1e-30), 0x80 | 63)

    def test_against_exact_logarithm(self):
        rng = np.random.default_rng(2024)
        values = list(rng.integers(1, 0x3F800000, size=3000))
        for p in rng.random(500):
            values.append(struct.unpack("<I", struct.pack("<f", p))[0])
        for bits in values:
            bits = int(bits)
            p = Fraction(f32(bits))
            if p in (0, 1, Fraction(1, 2)):
                continue
            exact = 4 * abs(math.log((1 - p) / p)) if 0 < p < 1 else None
            got = fmt.prior_from_bits(bits)
            self.assertEqual(got, prior_by_thresholds(bits), hex(bits))
            k = got & 0x3F
            # away from a rounding boundary the double-precision value is good enough
            if abs(exact - math.floor(exact) - 0.5) > 1e-6:
                want = min(int(math.floor(exact + 0.5)), 63)
                self.assertEqual(k, want, hex(bits))

    def test_around_every_threshold(self):
        for t in THRESHOLDS:
            for delta in range(-3, 4):
                bits = t + delta
                self.assertEqual(fmt.prior_from_bits(bits), prior_by_thresholds(bits), hex(bits))
                mirrored = struct.unpack("<I", struct.pack("<f", float(1 - Fraction(f32(bits)))))[0]
                if Fraction(f32(mirrored)) == 1 - Fraction(f32(bits)):
                    self.assertEqual(fmt.prior_from_bits(mirrored), prior_by_thresholds(mirrored),
                                     hex(mirrored))

    def test_correction_table(self):
        table = fmt.corr_table()
        self.assertEqual(table[0], 3)
        self.assertTrue(all(v == 0 for v in table[9:]))
        for z in range(64):
            self.assertEqual(table[z], math.floor(4 * math.log1p(math.exp(-z / 4)) + 0.5))


def small_engine(code_name="small", offset=1, syndrome=None):
    code = hc.make_code(code_name)
    graph = he.Graph(hc.build_schedule(code))
    cls = he.ClassParams([fmt.prior_from_float(0.01)] * 2 + [fmt.PRIOR_POS_INF] * 2, offset, 4,
                         GAMMA_TABLE, 8)
    syn = np.zeros((hc.MAX_CHECKS, 8), dtype=np.uint8) if syndrome is None else syndrome
    return code, graph, he.Engine(graph, cls, he.WindowParams(syn))


def msg(value):
    if value == "inf":
        return fmt.MSG_POS_INF
    if value == "-inf":
        return fmt.MSG_NEG_INF
    return int(fmt.msg_encode_finite([value])[0])


class CheckNode(unittest.TestCase):
    def run_check(self, inputs, syndrome, offset):
        _, _, engine = small_engine(offset=offset)
        engine.syndrome[40, 3] = syndrome
        engine.v2c[40, :, 3] = [msg(v) for v in inputs]
        engine.check_phase()
        return [fmt.msg_value(int(c)) for c in engine.c2v[40, :, 3]]

    def test_hand_worked(self):
        # Inputs +9 -6 +inf +8 +20 -inf +31 +10, syndrome 1, offset 1.
        # Finite magnitudes 9 6 8 20 31 10: min1 = 6 at index 1, min2 = 8.
        # corr = G(14) - G(2) = 0 - 2 = -2.
        # Sign total = 1 xor sign(-6) xor sign(-inf) = 1.
        # Index 1 takes min2: 8 - 2 - 1 = 5, sign 1 xor 1 = 0, so +5.
        # Every other index takes min1: 6 - 2 - 1 = 3, sign 1 xor its own sign,
        # so -3 except index 5 (-inf), which gets +3. Index 2 (+inf) gets a
        # finite -3 because min1 exists.
        out = self.run_check([9, -6, "inf", 8, 20, "-inf", 31, 10], 1, 1)
        self.assertEqual(out, [-3, 5, -3, -3, -3, 3, -3, -3])

    def test_single_finite_input(self):
        # Only index 2 (+4) is finite, so min2 does not exist and corr = 0.
        # Sign total = 0 xor sign(-inf) = 1. Index 2 takes min2 (none), so it
        # is infinite with sign 1 xor 0: -inf. The others take 4 - 0 = 4 with
        # sign 1 xor their own: -4, except index 1 (-inf) which gets +4.
        out = self.run_check(["inf", "-inf", 4, "inf", "inf", "inf", "inf", "inf"], 0, 0)
        self.assertEqual(out, [-4, 4, "-inf", -4, -4, -4, -4, -4])

    def test_zero_tag_and_saturation(self):
        # A zero-tag input is min1 = 0; min2 = 31. corr = G(31) - G(31) = 0.
        # Index 3 takes 31 - 0 = 31 with sign 0 xor 0; others take 0 - 0 = 0,
        # which is the canonical zero.
        out = self.run_check([31, 31, 31, 0, 31, 31, 31, 31], 0, 0)
        self.assertEqual(out, [0, 0, 0, 31, 0, 0, 0, 0])


class VariableNode(unittest.TestCase):
    def test_negative_gamma(self):
        code, graph, engine = small_engine()
        b, j = 2, 1
        ports = [(int(graph.data_check[b, j, p]), int(graph.data_slot[b, j, p])) for p in range(3)]
        t = 5
        # Prior 18 (p = 0.01), previous marginal -20, gamma -8 (-0.25):
        # d = -38, gamma * d = 304, (304 + 16) >>> 5 = 10, so lam = 28.
        # C2V inputs -5, +inf (counts +31) and -12 give M = 28 - 5 + 31 - 12 = 42.
        # V2C: 42 + 5 = 47 -> 31, 42 - 31 = 11, 42 + 12 = 54 -> 31.
        engine.marg[b, j, t] = -20
        for (check, slot), value in zip(ports, [-5, "inf", -12]):
            engine.c2v[check, slot, t] = msg(value)
        gamma = np.zeros((hc.VAR_CYCLES, hc.POSITIONS, 8), dtype=np.int32)
        gamma[b, j, t] = -8
        decision = engine.variable_phase("iterate", gamma)
        self.assertEqual([fmt.msg_value(int(engine.v2c[c, s, t])) for c, s in ports], [31, 11, 31])
        self.assertEqual(int(engine.marg[b, j, t]), 42)
        self.assertFalse(decision[b, j, t])

    def test_negative_product_rounds_down(self):
        _, graph, engine = small_engine()
        b, j, t = 0, 5, 2
        # gamma -3, d = 7 - 18 = -11: 33 + 16 = 49 >>> 5 = 1, lam = 19.
        # gamma -3, d = 25 - 18 = 7: -21 + 16 = -5 >>> 5 = -1, lam = 17.
        gamma = np.zeros((hc.VAR_CYCLES, hc.POSITIONS, 8), dtype=np.int32)
        gamma[b, j, t] = -3
        gamma[b, j, t + 1] = -3
        engine.marg[b, j, t] = 7
        engine.marg[b, j, t + 1] = 25
        engine.variable_phase("iterate", gamma)
        self.assertEqual(int(engine.marg[b, j, t]), 19)
        self.assertEqual(int(engine.marg[b, j, t + 1]), 17)

    def test_pinned_and_erased(self):
        code = hc.make_code("small")
        graph = he.Graph(hc.build_schedule(code))
        cls = he.ClassParams([fmt.prior_from_float(0.01), fmt.prior_from_float(0.01),
                              fmt.PRIOR_POS_INF, fmt.PRIOR_NEG_INF], 0, 0, [0] * 16, 8)
        win = he.WindowParams(np.zeros((hc.MAX_CHECKS, 8), dtype=np.uint8), erase=0x04)
        engine = he.Engine(graph, cls, win)
        decision = engine.variable_phase("first", engine.gammas(0))
        # padding data positions are pinned +inf and write 127
        self.assertEqual(int(engine.marg[20, 0, 0]), 127)
        # erased round 2 of a real measurement position has the zero tag
        self.assertEqual(int(engine.marg[0, 8, 2]), 0)
        self.assertEqual(int(engine.marg[0, 8, 1]), 18)
        self.assertFalse(decision.any())


SBOX = [0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD, 0x3, 0xE, 0xF, 0x8, 0x4, 0x7, 0x1, 0x2]


class ReferenceDecoder:
    """A literal, one check and one variable at a time, reading of the engine rules.

    It works in natural numbering on the real checks and variables only and
    shares no code with the vectorized engine beyond the correction table.
    """

    def __init__(self, code, priors, erase, syndrome, offset, gamma0, table, leglen, cap,
                 solutions, seed, wseq):
        self.code = code
        self.n, self.m = code.n, code.m
        self.offset, self.gamma0, self.table = offset, gamma0, table
        self.leglen, self.cap, self.solutions = leglen, cap, solutions
        self.seed, self.wseq = seed, wseq
        self.syndrome = syndrome
        left, right = code.port_terms()

        # check c, slot s -> data qubit, None for an empty slot
        self.slot_qubit = {}
        for c in range(self.m):
            for s, term in enumerate(left + [None] * (3 - len(left))):
                self.slot_qubit[c, s] = None if term is None else int(np.nonzero(term[c])[0][0])
            for s, term in enumerate(right + [None] * (3 - len(right))):
                self.slot_qubit[c, 3 + s] = (None if term is None else
                                             self.n // 2 + int(np.nonzero(term[c])[0][0]))
        self.qubit_edges = {}
        for (c, s), q in self.slot_qubit.items():
            if q is not None:
                self.qubit_edges.setdefault(q, []).append((c, s))

        def value(prior):
            exn, sign, mag = prior >> 7, (prior >> 6) & 1, prior & 63
            if exn == 2:
                return ("inf", sign)
            return (0 if exn == 0 else (-mag if sign else mag), None)

        self.prior_data = value(priors[0])
        self.prior_meas = [value(priors[1]) if not (erase >> t) & 1 or priors[1] >> 7 == 2
                           else (0, None) for t in range(8)]

    def position(self, kind, index):
        if kind == "d":
            half = self.n // 2
            offset = index if index < half else index - half
            return offset // 4, offset % 4 + (0 if index < half else 4)
        return index // 4, 8 + index % 4

    def leg_key(self, leg):
        k = self.seed ^ (self.wseq << 16 | leg << 8 | 0xA5)
        for _ in range(3):
            k = (k ^ (k << 13)) % (1 << 32)
            k = k ^ (k >> 17)
            k = (k ^ (k << 5)) % (1 << 32)
        return k

    def gamma(self, leg, kind, index, t):
        if leg == 0:
            return self.gamma0
        key = self.leg_key(leg)
        b, j = self.position(kind, index)
        v = (12 * b + j) * 8 + t
        entry = (SBOX[(v & 15) ^ (key & 15)] ^ SBOX[((v >> 4) & 15) ^ ((key >> 4) & 15)]
                 ^ SBOX[((v >> 8) & 15) ^ ((key >> 8) & 15)] ^ ((key >> 12) & 15))
        return self.table[entry]

    @staticmethod
    def cnu(values, s_bit, offset):
        signs = [1 if (v == "-inf" or (not isinstance(v, str) and v < 0)) else 0 for v in values]
        total = s_bit ^ (sum(signs) & 1)
        finite = sorted((abs(v), i) for i, v in enumerate(values) if not isinstance(v, str))
        min1, i1 = finite[0] if finite else (None, None)
        min2 = finite[1][0] if len(finite) > 1 else None
        corr = 0
        if min1 is not None and min2 is not None:
            corr = int(fmt.CORR_TABLE[min1 + min2] - fmt.CORR_TABLE[min2 - min1])
        out = []
        for i in range(8):
            base = min2 if i == i1 else min1
            sign = total ^ signs[i]
            if base is None:
                out.append("-inf" if sign else "inf")
            else:
                mag = max(0, min(31, base + corr - offset))
                out.append(-mag if sign and mag else mag)
        return out

    @staticmethod
    def as_int(v):
        return {"inf": 31, "-inf": -31}[v] if isinstance(v, str) else v

    def variables(self):
        for q in range(self.n):
            for t in range(8):
                yield "d", q, t, self.prior_data
        for c in range(self.m):
            for t in range(8):
                yield "m", c, t, self.prior_meas[t]

    def edges(self, kind, index, t):
        """(check, slot, round) of each edge of a variable."""
        if kind == "d":
            return [(c, s, t) for c, s in self.qubit_edges[index]]
        return [(index, 6, t)] + ([(index, 7, t + 1)] if t < 7 else [])

    def pass_(self, mode, leg, c2v):
        """One variable pass; returns the decision for 'first' and 'iterate'."""
        decision = {}
        new_marg = {}
        for kind, index, t, (l0, pin_sign) in self.variables():
            edges = self.edges(kind, index, t)
            if pin_sign is not None:
                for e in edges:
                    self.v2c[e] = "-inf" if pin_sign else "inf"
                decision[kind, index, t] = pin_sign
                new_marg[kind, index, t] = -128 if pin_sign else 127
                continue
            if mode == "first":
                lam = l0
            else:
                gamma = self.gamma(leg, kind, index, t)
                lam = l0 + ((gamma * (self.marg[kind, index, t] - l0) + 16) >> 5)
            inputs = [0 if mode != "iterate" else self.as_int(c2v[e]) for e in edges]
            total = lam + sum(inputs)
            for e, x in zip(edges, inputs):
                self.v2c[e] = max(-31, min(31, total - x))
            decision[kind, index, t] = int(total < 0)
            new_marg[kind, index, t] = max(-128, min(127, total))
        if mode == "later":
            return None
        self.marg = new_marg
        return decision

    def check(self):
        c2v = {}
        for c in range(self.m):
            for t in range(8):
                values = [self.v2c.get((c, s, t), "inf") for s in range(8)]
                for s, out in enumerate(self.cnu(values, int(self.syndrome[c, t]), self.offset)):
                    c2v[c, s, t] = out
        return c2v

    def score(self, decision):
        unsatisfied = 0
        for c in range(self.m):
            for t in range(8):
                parity = int(self.syndrome[c, t])
                for s in range(6):
                    q = self.slot_qubit[c, s]
                    if q is not None:
                        parity ^= decision["d", q, t]
                parity ^= decision["m", c, t]
                if t > 0:
                    parity ^= decision["m", c, t - 1]
                unsatisfied += parity
        weight = 0
        for kind, index, t, (l0, pin_sign) in self.variables():
            if decision[kind, index, t]:
                weight += 64 if pin_sign is not None else abs(l0)
        return unsatisfied, any(decision.values()), weight

    def decode(self):
        self.v2c = {}
        self.marg = {}
        self.snapshots = {}
        leg, legs, in_leg, iterations, solutions = 0, 1, 0, 0, 0
        best, best_weight, fallback, fallback_unsat = None, None, None, None
        decision = self.pass_("first", 0, None)
        self.snapshots["v2c", 0] = dict(self.v2c)
        while True:
            unsatisfied, flipped, weight = self.score(decision)
            if unsatisfied == 0 and not flipped:
                return iterations, legs, solutions + 1, False, True, None
            leg_over = False
            if unsatisfied == 0:
                if best is None or weight < best_weight:
                    best, best_weight = decision, weight
                solutions += 1
                if solutions == self.solutions:
                    return iterations, legs, solutions, False, False, best
                leg_over = True
            elif fallback is None or unsatisfied < fallback_unsat:
                fallback, fallback_unsat = decision, unsatisfied
            if iterations >= self.cap:
                if best is not None:
                    return iterations, legs, solutions, False, False, best
                return iterations, legs, solutions, True, False, fallback
            if leg_over or in_leg == self.leglen:
                leg, legs, in_leg = leg + 1, legs + 1, 0
                self.pass_("later", leg, None)
            iterations += 1
            in_leg += 1
            c2v = self.check()
            self.snapshots["c2v", iterations] = c2v
            decision = self.pass_("iterate", leg, c2v)
            self.snapshots["v2c", iterations] = dict(self.v2c)


class ReferenceWindows(unittest.TestCase):
    """Whole windows of the literal reference against the vectorized engine."""

    def compare(self, code_name, basis, p, q, erase, seed, cap, solutions, leglen, priors=None,
                gamma0=4, table=None):
        code = hc.make_code(code_name, basis)
        graph = he.Graph(hc.build_schedule(code))
        priors = priors or [fmt.prior_from_float(p), fmt.prior_from_float(q),
                            fmt.PRIOR_POS_INF, fmt.PRIOR_POS_INF]
        syn = np.zeros((hc.MAX_CHECKS, 8), dtype=np.uint8)
        syn[:code.m] = window_events(code.h(), p, q, seed, erase)
        table = table or GAMMA_TABLE
        cls = he.ClassParams(priors, 1, gamma0, table, leglen)
        win = he.WindowParams(syn, erase, wseq=seed * 7 + 1, cap=cap, solutions=solutions,
                              seed=0x9E3779B9 ^ seed)
        result = he.decode(graph, cls, win, snapshot="all")
        reference = ReferenceDecoder(code, priors, erase, syn[:code.m], 1, gamma0, table, leglen,
                                     cap, solutions, win.seed, win.wseq)
        iterations, legs, sols, unconverged, zero, decision = reference.decode()
        self.assertEqual((result.iterations, result.legs, result.solutions, result.unconverged,
                          result.zero_exit), (iterations, legs, sols, unconverged, zero))
        data, meas = hs.split_decision(result.committed, code.n, code.m)
        for q_index in range(code.n):
            for t in range(8):
                want = decision["d", q_index, t] if decision else 0
                self.assertEqual(int(data[q_index, t]), want, f"qubit {q_index} round {t}")
        for c in range(code.m):
            for t in range(8):
                want = decision["m", c, t] if decision else 0
                self.assertEqual(int(meas[c, t]), want, f"check {c} round {t}")

        # messages on the real checks after every phase
        for (kind, iteration), array in result.snapshots.items():
            if kind == "marg":
                continue
            expected = reference.snapshots[kind, iteration]
            for c in range(code.m):
                for s in range(8):
                    for t in range(8):
                        key = (c, s, t)
                        if kind == "v2c" and key not in expected:
                            want = "inf"
                        else:
                            want = expected[key]
                        got = fmt.msg_value(int(array[c, s, t]))
                        self.assertEqual(got, want, f"{kind} iteration {iteration} {key}")
        return result

    def test_small_code_with_legs_and_erasures(self):
        result = self.compare("small", "X", 0.01, 0.01, 0x24, 5, 40, 3, 8)
        self.assertGreater(result.legs, 3)
        self.assertEqual(result.solutions, 3)

    def test_toric_code_unused_ports(self):
        result = self.compare("deg2", "Z", 0.01, 0.01, 0x01, 1, 40, 3, 8)
        self.assertEqual(result.solutions, 3)

    def test_negative_priors_and_cap(self):
        # type 0 flips by default (p = 0.6), gamma reaches -1, and the window
        # runs to its cap
        priors = [fmt.prior_from_float(0.6), fmt.prior_from_float(0.02), fmt.PRIOR_POS_INF,
                  fmt.PRIOR_POS_INF]
        table = [-12, -4, 0, 2, 4, 6, 8, 10, 12, 14, 16, -2, -6, 3, 5, -32]
        result = self.compare("small", "Z", 0.02, 0.02, 0x80, 5, 10, 3, 8, priors, -3, table)
        self.assertTrue(result.unconverged)


class GammaHash(unittest.TestCase):
    def test_leg_key_and_index(self):
        def xorshift(k):
            for _ in range(3):
                k = (k ^ (k << 13)) % (1 << 32)
                k = k ^ (k >> 17)
                k = (k ^ (k << 5)) % (1 << 32)
            return k
        sbox = [0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD, 0x3, 0xE, 0xF, 0x8, 0x4, 0x7, 0x1, 0x2]
        for seed, wseq, leg in ((0, 0, 1), (0xDEADBEEF, 0x1234, 7), (0xFFFFFFFF, 0xFFFF, 255)):
            key = xorshift(seed ^ (wseq << 16 | leg << 8 | 0xA5))
            self.assertEqual(he.leg_key(seed, wseq, leg), key)
            table = he.gamma_indices(key)
            for b, j, t in ((0, 0, 0), (35, 11, 7), (17, 4, 3)):
                v = (12 * b + j) * 8 + t
                want = (sbox[(v & 15) ^ (key & 15)] ^ sbox[((v >> 4) & 15) ^ ((key >> 4) & 15)]
                        ^ sbox[((v >> 8) & 15) ^ ((key >> 8) & 15)] ^ ((key >> 12) & 15))
                self.assertEqual(int(table[b, j, t]), want)


class Codes(unittest.TestCase):
    def test_codes_and_schedules(self):
        for name in hc.CODES:
            for basis in "XZ":
                code = hc.make_code(name, basis)
                a, b = code.a.astype(int), code.b.astype(int)
                self.assertFalse(((a @ b - b @ a) % 2).any())
                self.assertFalse(((code.h_x().astype(int) @ code.h_z().T.astype(int)) % 2).any())
                schedule = hc.build_schedule(code)
                self.assertEqual(hc.check_schedule(schedule, code.h()), [])
                self.assertEqual(hc.commit_check(schedule.rows, code.n, code.m), hc.COMMIT_OK)
                self.assertTrue(np.array_equal(hc.class_check_matrix(schedule), code.h()))

    def test_commit_check_refusals(self):
        code = hc.make_code("288")
        schedule = hc.build_schedule(code)
        lane, addr = schedule.lane.copy(), schedule.addr.copy()
        lane[4, 1, 2] = lane[4, 0, 2]
        rows = hc.pack_rows(lane, addr, schedule.used, schedule.types)
        self.assertEqual(hc.commit_check(rows, code.n, code.m), hc.COMMIT_BANK_CONFLICT)
        addr = schedule.addr.copy()
        addr[7, 6, 0] = 24
        rows = hc.pack_rows(schedule.lane, addr, schedule.used, schedule.types)
        self.assertEqual(hc.commit_check(rows, code.n, code.m), hc.COMMIT_OUT_OF_RANGE)
        self.assertEqual(hc.commit_check(schedule.rows, 296, code.m), hc.COMMIT_BAD_SIZE)

    def test_logical_operators(self):
        code = hc.make_code("144")
        logicals = hb_gf2.logical_operators(code.h_x(), code.h_z())
        self.assertEqual(len(logicals), hb_gf2.code_dimension(code.h_x(), code.h_z()))
        # a stabilizer is harmless, a logical is not
        self.assertFalse(hb_gf2.logical_failure(code.h_x(), logicals, code.h_z()[3]))
        z_logicals = hb_gf2.logical_operators(code.h_z(), code.h_x())
        self.assertTrue(hb_gf2.logical_failure(code.h_x(), logicals, z_logicals[0]))


class Windows(unittest.TestCase):
    def test_low_weight_error_both_models(self):
        code = hc.make_code("288")
        graph = he.Graph(hc.build_schedule(code))
        p = 0.01
        cls = he.ClassParams([fmt.prior_from_float(p)] * 2 + [fmt.PRIOR_POS_INF] * 2, 1, 4,
                             GAMMA_TABLE, 8)
        error = np.zeros((code.n, 8), dtype=np.uint8)
        error[17, 3] = 1
        error[200, 6] = 1
        meas = np.zeros((code.m, 8), dtype=np.uint8)
        meas[50, 1] = 1
        events = (code.h().astype(int) @ error) % 2 ^ meas
        events[:, 1:] ^= meas[:, :-1]
        syn = np.zeros((hc.MAX_CHECKS, 8), dtype=np.uint8)
        syn[:code.m] = events
        win = he.WindowParams(syn, seed=9)
        exact = he.decode(graph, cls, win)
        floating = hf.decode(graph, cls, win, probabilities=[p, p, 0.0, 0.0])
        self.assertFalse(exact.unconverged)
        self.assertFalse(floating.unconverged)
        self.assertTrue(np.array_equal(exact.committed, floating.committed))
        data, flips = hs.split_decision(exact.committed, code.n, code.m)
        self.assertTrue(np.array_equal(data, error))
        self.assertTrue(np.array_equal(flips, meas))

    def test_zero_window(self):
        _, graph, engine = small_engine()
        result = he.decode(graph, engine.cls, engine.win)
        self.assertEqual((result.iterations, result.legs, result.zero_exit), (0, 1, True))

    def test_events_reproduced(self):
        code = hc.make_code("144")
        graph = he.Graph(hc.build_schedule(code))
        cls = he.ClassParams([fmt.prior_from_float(0.01)] * 2 + [fmt.PRIOR_POS_INF] * 2, 1, 4,
                             GAMMA_TABLE, 8)
        rng = np.random.default_rng(3)
        checked = 0
        for seed in range(6):
            # a measurement error of the round before, committed as the carry,
            # shows up in the round-0 events and the fold takes it out again
            carry = (rng.random(code.m) < 0.05).astype(np.uint8)
            events = window_events(code.h(), 0.01, 0.01, seed)
            events[:, 0] ^= carry
            syn = np.zeros((hc.MAX_CHECKS, 8), dtype=np.uint8)
            syn[:code.m] = events
            syn[:code.m, 0] ^= carry
            result = he.decode(graph, cls, he.WindowParams(syn, seed=seed))
            if result.unconverged:
                continue
            data, flips = hs.split_decision(result.committed, code.n, code.m)
            self.assertTrue(hb_gf2.reproduces_events(code.h(), data, flips, carry, events))
            data[0, 0] ^= 1
            self.assertFalse(hb_gf2.reproduces_events(code.h(), data, flips, carry, events))
            checked += 1
        self.assertGreater(checked, 2)


class Ingest(unittest.TestCase):
    def test_gap_and_sync_loss(self):
        model = hs.StreamModel(0, 36)
        model.enable()
        raw = np.zeros(36, dtype=np.uint8)
        raw[3] = 1
        self.assertEqual(model.accept(hs.round_packet(0, 10, raw, 36)), [])
        self.assertEqual(model.accept(hs.round_packet(0, 13, raw, 36)), [(hs.ERR_GAP, 0, 2)])
        self.assertEqual(len(model.events), 4)
        self.assertEqual(model.erased, [False, True, True, False])
        self.assertFalse(model.events[1].any() or model.events[3].any())
        self.assertEqual(model.accept(hs.round_packet(0, 13, raw, 36)),
                         [(hs.ERR_SYNC_LOST, 0, 0xFFFF)])
        self.assertEqual(model.accept(hs.round_packet(0, 14, raw, 36)),
                         [(hs.ERR_HALTED, 0, None)])

    def test_enable_again(self):
        model = hs.StreamModel(4, 36)
        model.enable()
        raw = np.zeros(36, dtype=np.uint8)
        raw[7] = 1
        for seq in range(5, 14):
            self.assertEqual(model.accept(hs.round_packet(4, seq, raw, 36)), [])
        window = model.ready_windows()[0]
        self.assertEqual(int(window.events[7, 0]), 1)
        model.carry[:] = 1
        model.enable()
        # a new epoch starts from any sequence number with nothing carried over
        self.assertEqual(model.epoch, 2)
        self.assertEqual(model.accept(hs.round_packet(4, 60000, raw, 36)), [])
        self.assertEqual(len(model.events), 1)
        self.assertFalse(model.carry.any())
        self.assertEqual(model.ready_windows(), [])

    def test_soft_packets(self):
        m = 36
        raw = np.zeros(m, dtype=np.uint8)
        raw[5] = 1
        codes = np.arange(m, dtype=np.uint8) % 16
        soft = hs.round_packet(2, 40, raw, m, padding_ones=True, codes=codes)
        # header, one hard beat and three confidence beats
        self.assertEqual(len(soft.beats), 5)
        self.assertEqual(soft.tlast, 4)
        self.assertEqual(soft.beats[2][1] & 0xF, 0)
        self.assertEqual((soft.beats[2][1] >> 60) & 0xF, 15)
        self.assertEqual(soft.beats[4][1] >> 16, (1 << 48) - 1)
        hard = hs.round_packet(2, 41, raw, m)

        model = hs.StreamModel(2, m, soft=True)
        model.enable()
        self.assertEqual(model.accept(hard), [(hs.ERR_BAD_LENGTH, 2, 2)])
        self.assertEqual(model.accept(soft), [])
        later = hs.round_packet(2, 43, raw, m, codes=15 - codes)
        self.assertEqual(model.accept(later), [(hs.ERR_GAP, 2, 2)])
        self.assertEqual([int(c[7]) for c in model.codes], [7, 0, 0, 8])
        for seq in range(44, 48):
            model.accept(hs.round_packet(2, seq, raw, m, codes=codes))
        window = model.ready_windows()[0]
        self.assertEqual(window.codes.shape, (m, 8))
        self.assertEqual(int(window.codes[35, 0]), 3)

        plain = hs.StreamModel(3, m)
        plain.enable()
        on_hard = hs.round_packet(3, 0, raw, m, codes=codes)
        self.assertEqual(plain.accept(on_hard), [(hs.ERR_BAD_LENGTH, 3, 5)])
        self.assertEqual(plain.accept(hs.round_packet(3, 0, raw, m)), [])


class EngineCases(unittest.TestCase):
    CLASS = {"priors": [0.02, 0.0, 0.0, 0.02], "offset": 1, "gamma0": 4,
             "gamma_table": GAMMA_TABLE, "leglen": 8}

    def case(self, **extra):
        base = {"name": "unit", "code": "small", "class": self.CLASS,
                "window": {"erase": 0x42, "cap": 16, "seed": 3},
                "noise": {"p": 0.03, "q": 0.0, "seed": 8}}
        base.update(extra)
        return base

    def test_cycle_budget_record(self):
        lines, _ = hv.engine_case(self.case(cycle_budget=True), {})
        result = next(line.split() for line in lines if line.startswith("EXPECT_RESULT"))
        budget = [line.split() for line in lines if line.startswith("EXPECT_MAX_CYCLES")]
        iterations, legs = int(result[1]), int(result[2])
        # 72 cycles per iteration, 43 per initial pass and 64 for the final scan
        self.assertEqual(budget, [["EXPECT_MAX_CYCLES", str(72 * iterations + 43 * legs + 64)]])
        lines, _ = hv.engine_case(self.case(), {})
        self.assertFalse(any(line.startswith("EXPECT_MAX_CYCLES") for line in lines))

    def test_erasure_expectation(self):
        # pinned measurement priors are never replaced, so the flags change nothing
        hv.engine_case(self.case(expect={"erasure_changes_decode": False}), {})
        with self.assertRaises(hv.CaseError):
            hv.engine_case(self.case(expect={"erasure_changes_decode": True}), {})

    def test_truncation_meets_cap(self):
        # a cut at the cap is the window's own end: truncated clear, and the
        # unconverged flag only without a kept solution
        case = self.case()
        code = hc.make_code("small", "X")
        graph = he.Graph(hc.build_schedule(code))
        cls = hv.class_params(dict(hv.DEFAULT_CLASS, **self.CLASS))
        window = dict(hv.DEFAULT_WINDOW, **case["window"])
        win = he.WindowParams(hv.engine_syndrome(dict(case, window=window), code),
                              window["erase"], cap=window["cap"], seed=window["seed"])
        whole = he.decode(graph, cls, win)
        self.assertEqual(whole.iterations, 16)
        at_cap = he.decode(graph, cls, win, stop_after=16)
        self.assertFalse(at_cap.truncated)
        self.assertEqual(at_cap.unconverged, whole.solutions == 0)
        before = he.decode(graph, cls, win, stop_after=15)
        self.assertTrue(before.truncated)

    def test_truncation_meets_end_records(self):
        lines, _ = hv.engine_case(self.case(truncate={"request": 15, "delay": 40,
                                                      "meets_end": True}), {})
        results = [line.split() for line in lines if line.startswith("EXPECT_RESULT")]
        self.assertEqual(len(results), 1)
        self.assertEqual(results[0][1], "16")
        self.assertEqual(results[0][6], "0")
        # a request two iterations before the end does not meet it
        with self.assertRaises(hv.CaseError):
            hv.engine_case(self.case(truncate={"request": 14, "delay": 40, "meets_end": True}),
                           {})

    def test_save_keeps_committable_region(self):
        case = self.case(window={"erase": 0x42, "cap": 40, "seed": 3, "solutions": 4},
                         stop={"request": 2})
        lines, _ = hv.engine_case(case, {})
        saved = [int(line.split()[1], 16) for line in lines if line.startswith("EXPECT_SAVE")]
        regions = {address & 0x780 for address in saved if address >= he.EA_DEC_SOL}
        self.assertEqual(len(regions), 1)
        self.assertEqual(len(saved), hc.POSITIONS * hc.VAR_CYCLES + 2 * hc.VAR_CYCLES)



class FaultScenarios(unittest.TestCase):
    """The directed top-level scenarios generate and carry their own checks."""

    CASES = Path(__file__).resolve().parent.parent / "tests" / "cases"

    def scenario(self, name):
        import json
        import hb_top_vectors as tv
        spec = json.loads((self.CASES / f"{name}.json").read_text())
        lines, _, frames = tv.run_scenario(spec)
        return lines, frames

    def records(self, lines, kind):
        return [line.split() for line in lines if line.split()[:1] == [kind]]

    def test_disable_midpacket(self):
        lines, frames = self.scenario("top_disable_midpacket")
        stalled = [line for line in self.records(lines, "PKT") if "STALL" in line]
        self.assertEqual(len(stalled), 1)
        self.assertEqual(self.records(lines, "ERR"), [["ERR", str(hs.ERR_DISABLED), "5", "*"]])
        # the new sequence starts after the stalled round, so its window 0 is
        # the first window of the frames
        self.assertEqual([frame.wseq for frame in frames], [0, 1])

    def test_disable_at_announce(self):
        lines, frames = self.scenario("top_disable_at_announce")
        self.assertFalse(frames)
        packets = self.records(lines, "PKT")
        self.assertTrue(all("STALL" not in record for record in packets[:-1]))
        self.assertIn("STALL", packets[-1])
        aimed = self.records(lines, "WRITE_AT_BEAT")
        self.assertEqual(len(aimed), 1)
        stream = aimed[0][1]
        # aimed from the beat in front of the stalled last beat
        beats = sum(int(record[2]) for record in packets)
        self.assertEqual(int(aimed[0][2]), beats - 1)
        self.assertEqual(aimed[0][5], "00000000")
        self.assertEqual(self.records(lines, "ANNOUNCED_AT_DISABLE"), [["ANNOUNCED_AT_DISABLE",
                                                                       stream, "0"]])
        self.assertEqual(self.records(lines, "NEVER_STARTED"), [["NEVER_STARTED", stream, "0"]])
        self.assertFalse(self.records(lines, "ERR"))

    def test_integrity_abort(self):
        lines, frames = self.scenario("top_integrity_abort")
        self.assertEqual(len(self.records(lines, "CORRUPT_V2C")), 1)
        codes = sorted(int(record[1]) for record in self.records(lines, "ERR"))
        self.assertEqual(codes, [hs.ERR_HALTED, hs.ERR_HALTED, hs.ERR_INTEGRITY])
        hit = [frame.wseq for frame in frames if frame.stream == 6]
        self.assertEqual(hit, [0, 0])

    def test_late_flags(self):
        lines, frames = self.scenario("top_late")
        self.assertFalse(frames)
        loose = self.records(lines, "LOOSE")
        self.assertEqual(len(loose), 1)
        count = int(loose[0][3])
        errors = self.records(lines, "ERR")
        self.assertEqual(errors, [["ERR", str(hs.ERR_DEADLINE), loose[0][1], f"{w:04X}"]
                                  for w in range(count)])
        self.assertFalse(self.records(lines, "ERR_OPTIONAL"))

    def test_disable_commit_sides(self):
        lines, frames = self.scenario("top_disable_commit_end")
        sides = {int(record[1]): record[3] for record in self.records(lines, "DISABLE_EDGE")}
        self.assertEqual(sorted(sides.values()), ["FRAME", "NONE"])
        for stream, side in sides.items():
            mine = [frame.wseq for frame in frames if frame.stream == stream]
            self.assertEqual(mine, [0, 1, 2] if side == "FRAME" else [0, 1])

    def test_disable_commit_and_strobes(self):
        lines, frames = self.scenario("top_disable_commit")
        self.assertEqual([frame.wseq for frame in frames], [0])
        self.assertEqual(len(self.records(lines, "WAIT_ENGINE")), 1)
        lines, frames = self.scenario("top_axil_strobes")
        self.assertFalse(frames)
        self.assertTrue(all(record[4] == "2" for record in self.records(lines, "REG_WSTRB")))


class ContextScenarios(unittest.TestCase):
    """The context-path scenarios carry the records their checks need."""

    CASES = Path(__file__).resolve().parent.parent / "tests" / "cases"

    def scenario(self, name):
        import json
        import hb_top_vectors as tv
        spec = json.loads((self.CASES / f"{name}.json").read_text())
        lines, _, frames = tv.run_scenario(spec)
        return [line.split() for line in lines], frames

    def test_epoch_cut_and_optional_frames(self):
        import hb_top_vectors as tv
        records, frames = self.scenario("top_epoch_full_buffer")
        cut = [record for record in records if record[0] == "EPOCH_CUT"]
        self.assertEqual(len(cut), 1)
        old = int(cut[0][2])
        mine = [frame for frame in frames if frame.stream == int(cut[0][1])]
        self.assertTrue(all(getattr(frame, "optional", False) for frame in mine[4:old]))
        self.assertFalse(any(getattr(frame, "optional", False) for frame in mine[old:]))
        # received frames that stop at the held window still match the model
        received = [frame.beats for frame in mine[:5] + mine[old:]]
        self.assertEqual(len(tv.matched_frames(mine, received)), len(received))

    def test_disable_in_activities(self):
        for name, during, target in (("top_disable_running", "RUN", 5),
                                     ("top_disable_load_beside_save", "LOAD", 8),
                                     ("top_disable_trunc_commit", "CTXC", 1),
                                     ("top_disable_fold_commit", "FOLD", 5)):
            records, frames = self.scenario(name)
            placed = [record for record in records if record[0] == "DISABLE_IN"]
            self.assertEqual([record[1:3] for record in placed], [[during, str(target)]])
            # only the new epoch's window leaves a frame, and its sequence
            # restarts at window 0
            self.assertEqual([frame.wseq for frame in frames if frame.stream == target], [0])
            optional = [record for record in records if record[0] == "ERR_OPTIONAL"]
            self.assertEqual(len(optional), int(during in ("CTXC", "FOLD")))

    def test_disable_beside_load(self):
        import json
        spec = json.loads((self.CASES / "top_disable_beside_load.json").read_text())
        records, frames = self.scenario("top_disable_beside_load")
        disabled, loading = str(spec["disabled"]), str(spec["loading"])
        self.assertIn(["DISABLE_BESIDE_LOAD", disabled, loading], records)
        self.assertIn(["WAIT_LOAD", loading, "0", str(spec["disable_delay"])], records)
        # the host's only write of 0 after the wait disables the other stream
        wait = records.index(["WAIT_LOAD", loading, "0", str(spec["disable_delay"])])
        self.assertEqual(records[wait + 1][:3],
                         ["REG_W", f"{0x100 + 0x20 * int(disabled):04X}", "00000000"])
        self.assertEqual([(frame.stream, frame.wseq) for frame in frames], [(int(loading), 0)])

    def test_meets_end_pairs(self):
        records, _ = self.scenario("top_trunc_meets_end")
        pairs = [record for record in records if record[0] == "TRUNC_MEETS_END"]
        self.assertEqual(len(pairs), 14)
        self.assertTrue(all(record[3] == "12:2" for record in pairs))
        self.assertIn(["EXPECT_MEETS_END", "1"], records)


if __name__ == "__main__":
    unittest.main()
