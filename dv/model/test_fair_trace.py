"""Self-tests of the fairness trace on a short saturation run."""

import sys
import tempfile
import types
import unittest
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import hb_fair_trace as ft  # noqa: E402

CASE = Path(__file__).resolve().parents[2] / "dv" / "tests" / "cases" / "perf_fairness.json"
WINDOWS = 14
# enough windows for one interval with cuts at the hand-overs
CUT_WINDOWS = 6


class FairTrace(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        with tempfile.TemporaryDirectory() as cache:
            spec, streams, sim, table, count = ft.run(CASE, cache, 2, windows=WINDOWS)
        cls.count = count
        cls.sim = sim
        cls.weights = {s: v["weight"] for s, v in streams.items()}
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

    def test_never_dispatched_windows_listed(self):
        folds = [w for w in self.sim.windows() if w.cut == "fold"]
        self.assertEqual(sorted((r["stream"], r["wseq"]) for r in self.sim.never),
                         sorted((w.stream, w.wseq) for w in folds))
        for row in self.sim.never:
            self.assertGreaterEqual(row["within"], 0)
            self.assertGreaterEqual(row["over"], 0)
        self.assertEqual(len(ft.never_lines(self.sim, self.weights)), 4)



class FairTraceCut(unittest.TestCase):
    """The first windows with a linger of 4 cycles after a truncated window, which cuts credit
    at the hand-overs that the ingest lands late."""

    @classmethod
    def setUpClass(cls):
        options = types.SimpleNamespace(planned_ready=False, trunc_linger=4,
                                        eligible_by_credit=False)
        with tempfile.TemporaryDirectory() as cache:
            spec, streams, sim, table, count = ft.run(CASE, cache, 2, windows=CUT_WINDOWS,
                                                      args=options)
        cls.sim = sim
        cls.weights = {s: v["weight"] for s, v in streams.items()}
        cls.rows = ft.rows_of(spec, streams, sim, table, count)

    def test_handover_cuts_counted(self):
        cuts = sum(row["handover_cuts"] for row in self.rows)
        self.assertGreater(cuts, 0)
        self.assertGreaterEqual(sum(row["credit_cut"] for row in self.rows), cuts)

    def test_window_after_a_cut_starts_with_a_quantum_at_most(self):
        after = [w for w in self.sim.windows() if getattr(w, "cut_before", 0) > 0]
        self.assertGreater(len(after), 0)
        for window in after:
            # nothing but the quantum that a stream back from idle gets at once
            weight = self.weights[window.stream]
            self.assertLessEqual(window.deficit_ready, 2 * weight, window)


if __name__ == "__main__":
    unittest.main()
