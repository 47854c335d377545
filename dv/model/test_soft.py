"""Self-tests of soft windows: the prior lookup, the readout noise and the float priors."""

import math
import sys
import unittest
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import hb_accuracy as acc  # noqa: E402
import hb_codes as hc  # noqa: E402
import hb_engine as he  # noqa: E402
import hb_float as hf  # noqa: E402
import hb_formats as fmt  # noqa: E402
import hb_vectors as hv  # noqa: E402
from hb_noise import SoftNoise, SoftReadout, soft_window, window_events  # noqa: E402

GAMMA_TABLE = [-8, -4, 0, 2, 4, 6, 8, 10, 12, 14, 16, -2, -6, 3, 5, 7]
MEAS = hc.DATA_POSITIONS


def table_of(probabilities):
    return [fmt.prior_from_float(p) for p in probabilities]


def prior_value(prior):
    """(pinned, signed magnitude) of a 9-bit prior."""
    exn = (prior >> fmt.PRIOR_EXN_LSB) & 3
    sign = -1 if (prior >> fmt.PRIOR_SIGN_BIT) & 1 else 1
    if exn == fmt.EXN_INF:
        return True, sign
    if exn == fmt.EXN_ZERO:
        return False, 0
    return False, sign * (prior & fmt.PRIOR_MAG_MAX)


class Setting:
    def __init__(self, code_name, p=0.01, q=0.01, seed=3, erase=0, table=None, codes_seed=7):
        self.code = hc.make_code(code_name)
        self.graph = he.Graph(hc.build_schedule(self.code))
        self.table = table or table_of(np.geomspace(0.4, 1e-5, 16))
        self.cls = he.ClassParams(table_of([p, q, 0.0, 0.02]), 1, 4, GAMMA_TABLE, 8, self.table)
        syndrome = np.zeros((hc.MAX_CHECKS, he.ROUNDS), dtype=np.uint8)
        syndrome[:self.code.m] = window_events(self.code.h(), p, q, seed, erase)
        rng = np.random.default_rng(codes_seed)
        self.codes = rng.integers(0, 16, (hc.MAX_CHECKS, he.ROUNDS))
        self.win = he.WindowParams(syndrome, erase, soft=True, codes=self.codes)

    def engine(self, **change):
        return he.Engine(self.graph, self.cls, replace(self.win, **change))


class PriorLookup(unittest.TestCase):
    def test_each_measurement_variable_takes_its_entry(self):
        s = Setting("288")
        engine = s.engine()
        for b in range(hc.VAR_CYCLES):
            for lane in range(4):
                c = 4 * b + lane
                for t in range(he.ROUNDS):
                    pinned, value = prior_value(s.table[s.codes[c, t]])
                    self.assertEqual(engine.pinned[b, MEAS + lane, t], pinned)
                    if not pinned:
                        self.assertEqual(engine.l0[b, MEAS + lane, t], value)
                        self.assertEqual(engine.weight[b, MEAS + lane, t], abs(value))

    def test_data_variables_keep_their_type_prior(self):
        s = Setting("288")
        soft, hard = s.engine(), s.engine(soft=False)
        self.assertTrue(np.array_equal(soft.l0[:, :MEAS], hard.l0[:, :MEAS]))
        self.assertTrue(np.array_equal(soft.pinned[:, :MEAS], hard.pinned[:, :MEAS]))

    def test_table_of_the_type_prior_decodes_as_hard(self):
        s = Setting("144", p=0.02, q=0.02)
        s.cls = replace(s.cls, soft_priors=[s.cls.priors[hc.TYPE_MEAS]] * 16)
        soft = he.decode(s.graph, s.cls, s.win, snapshot={0, 1})
        hard = he.decode(s.graph, s.cls, replace(s.win, soft=False), snapshot={0, 1})
        self.assertEqual(soft.iterations, hard.iterations)
        self.assertTrue(np.array_equal(soft.committed, hard.committed))
        for key in soft.snapshots:
            self.assertTrue(np.array_equal(soft.snapshots[key], hard.snapshots[key]))

    def test_codes_change_a_decode(self):
        s = Setting("144", p=0.02, q=0.02)
        soft = he.decode(s.graph, s.cls, s.win, snapshot={0})
        hard = he.decode(s.graph, s.cls, replace(s.win, soft=False), snapshot={0})
        self.assertFalse(np.array_equal(soft.snapshots[("v2c", 0)], hard.snapshots[("v2c", 0)]))

    def test_padding_keeps_its_pinned_prior(self):
        s = Setting("small")
        engine = s.engine()
        padding = np.array([[hc.position_check(b, j, s.code.m) is None
                             for j in range(MEAS, hc.POSITIONS)] for b in range(hc.VAR_CYCLES)])
        self.assertTrue(padding.any())
        meas_pinned = engine.pinned[:, MEAS:]
        self.assertTrue(meas_pinned[padding].all())
        self.assertTrue((engine.pin_sign[:, MEAS:][padding] == 0).all())
        other = he.decode(s.graph, s.cls, replace(s.win, codes=np.where(
            np.arange(hc.MAX_CHECKS)[:, None] >= s.code.m, 15 - s.codes, s.codes)))
        first = he.decode(s.graph, s.cls, s.win)
        self.assertEqual(first.iterations, other.iterations)
        self.assertTrue(np.array_equal(first.committed, other.committed))

    def test_pinned_type_prior_ignores_the_codes(self):
        s = Setting("288")
        s.cls = replace(s.cls, priors=table_of([0.01, 0.0, 0.0, 0.02]))
        engine = s.engine()
        self.assertTrue(engine.pinned[:, MEAS:].all())

    def test_erasure_after_the_lookup(self):
        table = table_of(np.geomspace(0.4, 1e-5, 16))
        table[5] = fmt.PRIOR_POS_INF
        table[6] = fmt.PRIOR_NEG_INF
        s = Setting("288", erase=0b00100010, table=table)
        engine = s.engine()
        for t in (1, 5):
            codes = s.codes[s.graph.meas_check, t]
            finite = (codes != 5) & (codes != 6)
            self.assertTrue((engine.l0[:, MEAS:, t][finite] == 0).all())
            self.assertFalse(engine.pinned[:, MEAS:, t][finite].any())
            self.assertTrue(engine.pinned[:, MEAS:, t][codes == 5].all())
            self.assertTrue((engine.pin_sign[:, MEAS:, t][codes == 6] == 1).all())
            self.assertTrue((engine.weight[:, MEAS:, t][~finite] == fmt.PRIOR_INF_WEIGHT).all())
        kept = s.engine(erase=0)
        self.assertTrue(np.array_equal(engine.l0[:, :, 0], kept.l0[:, :, 0]))

    def test_weight_uses_the_looked_up_prior(self):
        s = Setting("288")
        engine = s.engine()
        decision = np.zeros((hc.VAR_CYCLES, hc.POSITIONS, he.ROUNDS), dtype=bool)
        b, lane, t = 7, 2, 3
        decision[b, MEAS + lane, t] = True
        _, flipped, weight = engine.scan(decision)
        pinned, value = prior_value(s.table[s.codes[4 * b + lane, t]])
        self.assertTrue(flipped)
        self.assertEqual(weight, fmt.PRIOR_INF_WEIGHT if pinned else abs(value))

    def test_soft_window_without_table_fails(self):
        s = Setting("small")
        s.cls = replace(s.cls, soft_priors=None)
        with self.assertRaises(ValueError):
            s.engine()


class AccessWords(unittest.TestCase):
    def test_win0_soft_bit(self):
        win = he.WindowParams(np.zeros((hc.MAX_CHECKS, he.ROUNDS)), soft=True)
        self.assertEqual((win.win0() >> 52) & 1, 1)
        self.assertEqual((replace(win, soft=False).win0() >> 52) & 1, 0)

    def test_soft_words(self):
        table = [(0x100 | 37 * e) & 0x1FF for e in range(16)]
        words = he.ClassParams([0] * 4, soft_priors=table).soft_words()
        for e, prior in enumerate(table):
            self.assertEqual((words[e // 7] >> (9 * (e % 7))) & 0x1FF, prior)
        self.assertEqual(words[2] >> 18, 0)
        self.assertTrue(all(word < 1 << 63 for word in words))

    def test_code_rows(self):
        rng = np.random.default_rng(2)
        codes = rng.integers(0, 16, (hc.MAX_CHECKS, he.ROUNDS))
        rows = he.WindowParams(np.zeros((hc.MAX_CHECKS, he.ROUNDS)), soft=True,
                               codes=codes).code_rows()
        self.assertEqual([row for row, _ in rows], list(range(0xC0, 0xC8)))
        for t, (_, data) in enumerate(rows):
            self.assertLess(data, 1 << 576)
            for c in range(hc.MAX_CHECKS):
                self.assertEqual((data >> (4 * c)) & 0xF, codes[c, t])

    def test_hard_load_is_unchanged(self):
        s = Setting("small")
        schedule = s.graph.schedule
        hard = he.access_writes(schedule, s.cls, replace(s.win, soft=False))
        soft = he.access_writes(schedule, s.cls, s.win)
        self.assertFalse(any(0x0C5 <= addr <= 0x0C7 for addr, _ in hard))
        self.assertEqual([addr for addr, _ in soft if 0x0C5 <= addr <= 0x0C7],
                         [0x0C5, 0x0C6, 0x0C7])

    def test_vector_records(self):
        s = Setting("small")
        lines = hv.load_records(s.graph.schedule, s.cls, s.win)
        wide = [line.split() for line in lines if line.startswith("WX ")]
        self.assertEqual(len(wide), he.ROUNDS)
        self.assertTrue(all(len(fields[2]) == 144 for fields in wide))


class Readout(unittest.TestCase):
    def test_flip_probability(self):
        readout = SoftReadout(4.0)
        self.assertAlmostEqual(readout.flip_probability, 0.5 * math.erfc(2.0 / math.sqrt(2)))
        rng = np.random.default_rng(11)
        _, wrong, _ = readout.read(rng, np.zeros(400_000, dtype=np.uint8))
        self.assertAlmostEqual(wrong.mean(), readout.flip_probability, delta=0.001)

    def test_bins(self):
        self.assertEqual(list(SoftReadout.code_of([0.0, 0.99, 1.0, 7.5, 14.99, 15.0, 90.0])),
                         [0, 0, 1, 7, 14, 15, 15])

    def test_table_matches_the_readouts(self):
        readout = SoftReadout(3.0)
        rng = np.random.default_rng(12)
        bits = rng.integers(0, 2, 2_000_000).astype(np.uint8)
        _, wrong, llr = readout.read(rng, bits)
        codes = SoftReadout.code_of(llr)
        table = readout.table()
        for k in range(6):
            seen = wrong[codes == k].mean()
            self.assertAlmostEqual(seen, table[k], delta=0.1 * table[k] + 0.002)

    def test_table_lies_inside_its_bins(self):
        table = SoftReadout(4.0).table()
        for k in range(16):
            low, high = SoftReadout.bin_edges(k)
            self.assertLessEqual(table[k], 1 / (1 + math.exp(low)))
            self.assertGreaterEqual(table[k], 0 if high == math.inf else 1 / (1 + math.exp(high)))
        self.assertEqual(sorted(table, reverse=True), table)

    def test_events_match_the_hard_source_shape(self):
        code = hc.make_code("144")
        events, codes, llr = soft_window(code.h(), 0.01, 4.0, 5, erase=0b100)
        self.assertEqual(events.shape, codes.shape)
        self.assertFalse(events[:, 2].any() or codes[:, 2].any() or llr[:, 2].any())
        self.assertTrue(np.array_equal(codes[:, 3], SoftReadout.code_of(llr[:, 3])))

    def test_perfect_readout(self):
        code = hc.make_code("small")
        noise = SoftNoise(code.h(), 0.05, 3.0, 4)
        noise.next_round()
        noise.p = noise.q = 0.0
        _, flips, raw = noise.next_round()
        self.assertFalse(flips.any())
        self.assertTrue(np.array_equal(raw, (code.h().astype(np.int64) @ noise.data_error) & 1))
        self.assertTrue((noise.codes == 15).all())


class FloatPriors(unittest.TestCase):
    def test_exact_readout_llr(self):
        s = Setting("small", erase=0b1000)
        llr = np.random.default_rng(3).random((hc.MAX_CHECKS, he.ROUNDS)) * 12
        engine = hf.FloatEngine(s.graph, s.cls, replace(s.win, readout_llr=llr),
                                [0.01, 0.01, 0.0, 0.02])
        for b in range(hc.VAR_CYCLES):
            for lane in range(4):
                c = 4 * b + lane
                real = c < s.code.m
                for t in range(he.ROUNDS):
                    if not real:
                        self.assertTrue(engine.pinned[b, MEAS + lane, t])
                    elif t == 3:
                        self.assertEqual(engine.l0[b, MEAS + lane, t], 0.0)
                    else:
                        self.assertEqual(engine.l0[b, MEAS + lane, t], llr[c, t])
                        self.assertFalse(engine.pinned[b, MEAS + lane, t])

    def test_soft_run_on_same_noise(self):
        setup = acc.make_setup("small", 0.02, separation=3.0)
        soft = setup.stream(9, 2, he.decode)
        hard = setup.stream(9, 2, he.decode, False)
        self.assertTrue(all(win.soft for win in soft.loads))
        self.assertFalse(any(win.soft for win in hard.loads))
        self.assertTrue(np.array_equal(soft.data_error, hard.data_error))
        # later windows differ by the carry each decoder leaves
        self.assertTrue(np.array_equal(soft.loads[0].syndrome, hard.loads[0].syndrome))
        first = soft.loads[0]
        self.assertTrue(np.array_equal(first.codes, SoftReadout.code_of(first.readout_llr)))


if __name__ == "__main__":
    unittest.main()
