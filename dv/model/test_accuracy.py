"""Self-tests of the accuracy scoring and the new top-level scenario generators."""

import sys
import tempfile
import unittest
from pathlib import Path

import galois
import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import hb_accuracy as acc  # noqa: E402
import hb_codes as hc  # noqa: E402
import hb_engine as he  # noqa: E402
import hb_gf2  # noqa: E402
import hb_top_vectors as tv  # noqa: E402


class CommittedWords(unittest.TestCase):
    def test_round_trip(self):
        rng = np.random.default_rng(5)
        decision = rng.random((hc.VAR_CYCLES, hc.POSITIONS, he.ROUNDS)) < 0.3
        words = he.decision_words(decision)
        self.assertTrue(np.array_equal(acc.words_to_decision(words), decision))

    def test_unparsed_line_fails(self):
        with tempfile.TemporaryDirectory() as folder:
            path = Path(folder) / "bad.committed"
            path.write_text("COMMITTED acc_r0000_w00 000002 0000\n")
            with self.assertRaises(ValueError):
                acc.read_committed(path)


class Scoring(unittest.TestCase):
    """A residual that is a logical operator fails, a stabilizer does not."""

    @classmethod
    def setUpClass(cls):
        cls.code_class = acc.accuracy_class("small", 0.005)
        code = cls.code_class.code
        cls.h = code.h()
        cls.logicals = hb_gf2.logical_operators(cls.h, code.other_h())
        cls.stream = acc.StreamRun(cls.code_class, 0.0, 0.0, 2, 1, he.decode)

    def residual_failure(self, error):
        self.stream.data_error = np.asarray(error, dtype=np.uint8)
        return self.stream.failure(self.logicals)

    def test_clean_run(self):
        self.assertFalse(self.residual_failure(np.zeros(self.code_class.n)))

    def test_stabilizer(self):
        stabilizer = np.asarray(galois.GF2(self.code_class.code.other_h().astype(np.uint8))[0])
        self.assertFalse(self.residual_failure(stabilizer))

    def test_logical(self):
        kernel = galois.GF2(self.h.astype(np.uint8)).null_space()
        flagged = [self.residual_failure(np.asarray(v)) for v in kernel]
        self.assertTrue(any(flagged))

    def test_syndrome_left(self):
        error = np.zeros(self.code_class.n, dtype=np.uint8)
        error[0] = 1
        self.assertTrue(self.residual_failure(error))


class Scenarios(unittest.TestCase):
    def test_axil_overlap_orders(self):
        spec = {"scenario": "axil_overlap", "seed": 3, "groups": 12}
        lines, _, _ = tv.run_scenario(spec)
        orders = {line.split()[-1] for line in lines if line.startswith("AXIL_W")}
        self.assertEqual(orders, set("ADSR"))
        self.assertIn("EXPECT_OVERLAP", lines)
        self.assertEqual(lines.count("AXIL_GROUP"), 12)
        self.assertEqual(lines.count("AXIL_END"), 12)


if __name__ == "__main__":
    unittest.main()
