"""Self-tests of the sharing rules, their timing model and the trace replay."""

import sys
import tempfile
import unittest
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import hb_sched_model as sm  # noqa: E402
import hb_sched_trace as st  # noqa: E402


def saturated(windows_per_stream=6, weights=(1, 2, 4, 8)):
    config = {s: {"weight": weights[s % len(weights)], "cap": 200, "period": 4000}
              for s in range(16)}
    plans = [sm.PlannedWindow(s, w, (4 * w + 7) * 4000 + 10 * s, 200, 8)
             for s in range(16) for w in range(windows_per_stream)]
    return sm.ShareSim(config, plans).run()


def replay_lines(lines):
    with tempfile.NamedTemporaryFile("w", suffix=".trace", delete=False) as handle:
        handle.write("\n".join(lines) + "\n")
        path = handle.name
    try:
        return st.replay(st.read_trace(path))
    finally:
        Path(path).unlink()


class LatestStart(unittest.TestCase):
    def test_formula(self):
        # N = 64: 72 x 64 + 42 x 9 + 5,500 = 10,486 cycles before the deadline
        self.assertEqual(sm.latest_start(16000, 200, 0, 64), 16000 - 10486)
        # N is limited by the iterations left under the cap
        self.assertEqual(sm.latest_start(16000, 10, 4, 64), 16000 - (72 * 6 + 42 + 5500))
        # N = 8 takes two initial passes
        self.assertEqual(sm.latest_start(0, 200, 0, 8), -(576 + 84 + 5500))


class Deficit(unittest.TestCase):
    def test_replenish_only_when_no_backlogged_stream_has_credit(self):
        ref = sm.ShareScheduler()
        for s, weight in ((0, 1), (1, 8)):
            ref.configure(s, weight=weight, enabled=1)
            ref.enable(s)
        ref.window_ready(0, 0, 0)
        self.assertTrue(ref.settle_deficits())
        self.assertEqual(ref.streams[0].deficit, 8)
        ref.window_ready(1, 0, 1)
        self.assertFalse(ref.settle_deficits())
        self.assertEqual(ref.streams[1].deficit, 0)

    def test_idle_stream_keeps_debt_and_loses_credit(self):
        ref = sm.ShareScheduler()
        ref.configure(0, weight=2, enabled=1)
        ref.enable(0)
        ref.streams[0].deficit = 5
        ref.settle_deficits()
        self.assertEqual(ref.streams[0].deficit, 0)
        ref.streams[0].deficit = -30
        ref.settle_deficits()
        self.assertEqual(ref.streams[0].deficit, -30)

    def test_weight_applies_from_next_dispatch(self):
        ref = sm.ShareScheduler()
        ref.configure(0, weight=1, enabled=1)
        ref.enable(0)
        ref.window_ready(0, 0, 0)
        ref.settle_deficits()
        ref.dispatch(0, 0, 1)
        ref.configure(0, weight=8)
        ref.streams[0].deficit = 0
        ref.settle_deficits()
        self.assertEqual(ref.streams[0].deficit, 8)


class Replay(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.sim = saturated()

    def test_timing_model_obeys_the_rules(self):
        out = replay_lines(self.sim.trace)
        self.assertEqual(out.violations, [])
        self.assertGreater(out.stops, 0)
        self.assertGreater(out.classes[sm.URGENT], 0)
        self.assertGreater(out.truncations["waiting"] + out.truncations["saved"], 0)

    def test_wrong_engine_is_caught(self):
        lines = list(self.sim.trace)
        index = next(i for i, line in enumerate(lines) if " STOP_REQ " in line)
        cycle, _, engine = lines[index].split()
        lines[index] = f"{cycle} STOP_REQ {(int(engine) + 1) % 4}"
        self.assertGreater(replay_lines(lines).violation_count, 0)

    def test_missing_truncation_is_caught(self):
        lines = [line for line in self.sim.trace if " TRUNC_REQ " not in line]
        self.assertGreater(replay_lines(lines).violation_count, 0)

    def test_swapped_dispatch_is_caught(self):
        lines = list(self.sim.trace)
        offers = [i for i, line in enumerate(lines) if " DISP_OFFER " in line]
        first = lines[offers[0]].split()
        for i in offers[1:]:
            other = lines[i].split()
            if other[2] != first[2] and other[0] != first[0]:
                break
        lines[offers[0]] = " ".join(first[:2] + [other[2]] + first[3:])
        self.assertGreater(replay_lines(lines).violation_count, 0)


if __name__ == "__main__":
    unittest.main()
