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
        # N = 64: 72 x 64 + 42 x 9 + 7,000 = 11,986 cycles before the deadline
        self.assertEqual(sm.latest_start(16000, 200, 0, 64), 16000 - 11986)
        # N is limited by the iterations left under the cap
        self.assertEqual(sm.latest_start(16000, 10, 4, 64), 16000 - (72 * 6 + 42 + 7000))
        # N = 8 takes two initial passes
        self.assertEqual(sm.latest_start(0, 200, 0, 8), -(576 + 84 + 7000))

    def test_deficit_reaches_urgency_three_cycles_late(self):
        ref = sm.ShareScheduler()
        ref.configure(0, weight=8, enabled=1)
        ref.enable(0)
        ref.clock = 100
        # deadline 5,100, so far past the latest start, but eligible only from cycle 100
        ref.window_ready(0, 0, 5100 - 16000)
        ref.settle_deficits()
        self.assertEqual(ref.streams[0].deficit, 64)
        self.assertEqual(ref.window_class(0, 102), sm.ELIGIBLE)
        self.assertEqual(ref.window_class(0, 103), sm.URGENT)


def stream_set(ref, weights):
    for s, weight in weights.items():
        ref.configure(s, weight=weight, enabled=1)
        ref.enable(s)


class Deficit(unittest.TestCase):
    def test_enable_clears_the_deficit(self):
        ref = sm.ShareScheduler()
        ref.streams[3].deficit = -100
        stream_set(ref, {3: 1})
        self.assertEqual(ref.streams[3].deficit, 0)

    def test_only_active_streams_hold_back_the_top_up(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 1, 1: 2})
        ref.window_ready(0, 0, 0)
        ref.window_ready(0, 1, 0)
        ref.window_ready(1, 0, 0)
        ref.settle_deficits()
        self.assertEqual((ref.streams[0].deficit, ref.streams[1].deficit), (8, 16))
        # stream 0 commits its head with credit left, its next window queued behind
        ref.head(0).state = sm.COMMITTING
        ref.streams[1].deficit = 0
        self.assertTrue(ref.backlogged(0))
        self.assertFalse(ref.active(0))
        self.assertTrue(ref.settle_deficits())
        self.assertEqual((ref.streams[0].deficit, ref.streams[1].deficit), (16, 16))

    def test_no_top_up_without_an_active_stream(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 1})
        ref.window_ready(0, 0, 0)
        ref.window_ready(0, 1, 0)
        ref.head(0).state = sm.COMMITTING
        self.assertFalse(ref.settle_deficits())
        self.assertEqual(ref.streams[0].deficit, 0)

    def test_halted_stream_holds_no_credit(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 1, 1: 1})
        ref.window_ready(0, 0, 0)
        ref.window_ready(1, 0, 0)
        ref.settle_deficits()
        ref.streams[0].halted = True
        ref.settle_deficits()
        self.assertEqual(ref.streams[0].deficit, 0)
        self.assertEqual(ref.streams[1].deficit, 8)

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


class Dispatch(unittest.TestCase):
    def test_third_class_goes_by_deficit_first(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 1, 1: 1, 2: 1})
        for s in range(3):
            ref.window_ready(s, 0, 10 - s)
        ref.streams[0].deficit = -5
        ref.streams[1].deficit = -40
        ref.streams[2].deficit = -40
        order = [entry[2] for entry in ref.ranked(20)]
        self.assertEqual(order, [0, 2, 1])


class Preemption(unittest.TestCase):
    def running(self, ref, e, s, leg_done, leglen=8):
        ref.window_ready(s, 0, 0)
        ref.dispatch(s, e, 0)
        ref.engine_state(e, sm.ESTATE_RUNNING)
        ref.engines[e].leglen = leglen
        ref.engines[e].leg_done = leg_done

    def test_several_requests_one_per_cycle(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {s: 1 for s in range(6)})
        for e in range(4):
            self.running(ref, e, e, leg_done=e)
            ref.streams[e].deficit = -20
        ref.window_ready(4, 0, 5)
        ref.window_ready(5, 0, 5)
        ref.streams[4].deficit = 8
        ref.streams[5].deficit = 8
        self.assertEqual(ref.stop_pick(10), 3)
        ref.stop_request(3)
        self.assertEqual(ref.stop_pick(11), 2)
        ref.stop_request(2)
        self.assertIsNone(ref.stop_pick(12))

    def test_urgent_candidate_by_credit_left_in_the_leg(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {s: 1 for s in range(5)})
        for e in range(4):
            self.running(ref, e, e, leg_done=2)
            ref.set_deficit(e, 9)
        ref.set_deficit(1, 6)
        ref.window_ready(4, 0, 0)
        ref.set_deficit(4, 8)
        past_ls = ref.head(4).deadline - 100
        self.assertEqual(ref.window_class(4, past_ls), sm.URGENT)
        # engine 1 has 6 iterations left in its leg and its stream 6 credit
        self.assertEqual(ref.stop_pick(past_ls), 1)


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
