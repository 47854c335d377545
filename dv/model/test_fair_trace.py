"""Self-tests of the fairness trace on a short saturation run."""

import sys
import tempfile
import unittest
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import hb_fair_trace as ft  # noqa: E402

CASE = Path(__file__).resolve().parents[2] / "dv" / "tests" / "cases" / "perf_fairness.json"
WINDOWS = 14


class FairTrace(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        with tempfile.TemporaryDirectory() as cache:
            spec, streams, sim, table, count = ft.run(CASE, cache, 2, windows=WINDOWS)
        cls.count = count
        cls.rows = ft.rows_of(spec, streams, sim, table, count)
        cls.total_weight = sum(v["weight"] for v in streams.values())

    def test_intervals_traced(self):
        self.assertGreaterEqual(self.count, 2)
        self.assertEqual(len(self.rows), 16 * self.count)

    def test_every_iteration_sorted_once(self):
        for row in self.rows:
            self.assertEqual(sum(row[kind] for kind in ft.ITERATION_KINDS), row["served"], row)

    def test_served_is_credit_and_fall_of_deficit(self):
        for row in self.rows:
            fall = row["deficit_start"] - row["deficit_end"]
            self.assertEqual(row["credit"] - row["credit_cut"] + fall, row["served"], row)

    def test_deviation_split_into_terms(self):
        ft.split_deviation(self.rows, self.total_weight)
        for row in self.rows:
            self.assertAlmostEqual(row["deficit_term"] + row["credit_term"],
                                   row["served"] - row["due"], places=9)


if __name__ == "__main__":
    unittest.main()
