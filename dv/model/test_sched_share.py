"""Self-tests of the sharing rules, their timing model and the trace replay."""

import re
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
        # N = 64: 70 x 64 + 43 x 8 + 1088 = 5,912 cycles before the deadline
        self.assertEqual(sm.latest_start(16000, 200, 0, 64), 16000 - 5912)
        # N is limited by the iterations left under the cap
        self.assertEqual(sm.latest_start(16000, 10, 4, 64), 16000 - (70 * 6 + 43 + 1088))
        # N = 9 takes two initial passes
        self.assertEqual(sm.latest_start(0, 200, 0, 9), -(630 + 86 + 1088))

    def test_window_at_the_cap_starts_before_its_ready_time(self):
        # with the victim's save at its bound, a share of 200 is urgent 163 cycles
        # before the window is ready
        self.assertEqual(sm.latest_start(16000, 200, 0, 200), -163)

    def test_deficit_reaches_urgency_three_cycles_late(self):
        ref = sm.ShareScheduler()
        ref.configure(0, weight=8, enabled=1)
        ref.enable(0)
        # deadline 1,100, so past the latest start, but eligible only from cycle 101
        ref.clock = 100 - sm.HEAD_LAG
        ref.window_ready(0, 0, 1100 - 16000)
        ref.clock = 100
        self.assertTrue(ref.settle_deficits())
        self.assertEqual(ref.streams[0].deficit, sm.QUANTUM * 8)
        self.assertEqual(ref.window_class(0, 103), sm.ELIGIBLE)
        self.assertEqual(ref.window_class(0, 104), sm.URGENT)

    def test_preempted_window_is_urgent_four_cycles_after_its_save(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 8})
        ref.clock = 10
        ref.window_ready(0, 0, 1100 - 16000)
        ref.dispatch(0, 0, 20)
        ref.engine_state(0, sm.ESTATE_RUNNING)
        ref.set_deficit(0, 5)
        self.assertEqual(ref.window_class(0, 60), sm.URGENT)
        ref.engine_state(0, sm.ESTATE_STOPPED)
        ref.clock = 100
        ref.save_done(0)
        self.assertEqual(ref.head(0).state, sm.PREEMPTED)
        self.assertEqual(ref.window_class(0, 103), sm.ELIGIBLE)
        self.assertEqual(ref.window_class(0, 104), sm.URGENT)
        self.assertEqual(ref.next_threshold(101), 104)


def stream_set(ref, weights):
    for s, weight in weights.items():
        ref.configure(s, weight=weight, enabled=1)
        ref.enable(s)


def cycle(ref, now, topup=None, ticks=()):
    """One cycle of the rules: the top-up the rules call for unless given, and ticks."""
    ref.clock = now
    ref.begin_cycle()
    due = ref.needs_replenish() if topup is None else topup
    for s in ticks:
        ref.ticks[s] += 1
    ref.end_cycle(due)
    return due


Q = sm.QUANTUM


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
        ref.clock = sm.HEAD_LAG
        ref.settle_deficits()
        self.assertEqual((ref.streams[0].deficit, ref.streams[1].deficit), (Q, 2 * Q))
        # stream 0 commits its head with credit left, its next window queued behind
        ref.head(0).state = sm.COMMITTING
        ref.set_deficit(1, 0)
        self.assertTrue(ref.backlogged(0))
        self.assertFalse(ref.active(0))
        self.assertTrue(ref.settle_deficits())
        self.assertEqual((ref.streams[0].deficit, ref.streams[1].deficit), (2 * Q, 2 * Q))

    def test_no_top_up_without_an_active_stream(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 1})
        ref.window_ready(0, 0, 0)
        ref.window_ready(0, 1, 0)
        ref.head(0).state = sm.COMMITTING
        # the quantum it gets as it becomes backlogged is no top-up
        self.assertFalse(ref.settle_deficits())
        self.assertEqual(ref.streams[0].deficit, Q)
        self.assertFalse(ref.settle_deficits())
        self.assertEqual(ref.streams[0].deficit, Q)

    def test_halted_stream_holds_no_credit(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 1, 1: 1})
        ref.window_ready(0, 0, 0)
        ref.window_ready(1, 0, 0)
        ref.clock = sm.HEAD_LAG
        ref.settle_deficits()
        ref.streams[0].halted = True
        ref.settle_deficits()
        self.assertEqual(ref.streams[0].deficit, 0)
        self.assertEqual(ref.streams[1].deficit, Q)

    def test_idle_stream_repays_debt_and_banks_no_credit(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 2, 1: 1})
        ref.set_deficit(0, 5)
        ref.settle_deficits()
        self.assertEqual(ref.streams[0].deficit, 0)
        ref.set_deficit(0, -30)
        ref.settle_deficits()
        self.assertEqual(ref.streams[0].deficit, -30)
        # a top-up made for stream 1 repays the idle stream at its weighted rate
        ref.window_ready(1, 0, 0)
        ref.clock = sm.HEAD_LAG
        self.assertTrue(ref.settle_deficits())
        self.assertEqual(ref.streams[0].deficit, -30 + 2 * Q)
        ref.set_deficit(0, -1)
        ref.set_deficit(1, 0)
        self.assertTrue(ref.settle_deficits())
        self.assertEqual(ref.streams[0].deficit, 0)

    def test_credit_kept_across_a_hand_over(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 4, 1: 1})
        ref.window_ready(0, 0, 0)
        ref.window_ready(1, 0, 0)
        cycle(ref, 10)
        credit = ref.streams[0].deficit
        self.assertGreater(credit, 0)
        # the head is committed, and the next window is ready four cycles later
        ref.head(0).state = sm.COMMITTING
        ref.retire(0, 11)
        for now in range(12, 16):
            cycle(ref, now, topup=False)
            self.assertEqual(ref.streams[0].deficit, credit)
        ref.window_ready(0, 1, 15)
        cycle(ref, 16, topup=False)
        self.assertEqual(ref.streams[0].deficit, credit)

    def test_credit_lost_once_the_stream_has_no_window(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 4, 1: 1})
        ref.window_ready(0, 0, 0)
        ref.window_ready(1, 0, 0)
        cycle(ref, 10)
        ref.head(0).state = sm.COMMITTING
        ref.retire(0, 11)
        for now in range(12, 12 + sm.LINGER_CYCLES):
            cycle(ref, now, topup=False)
            self.assertGreater(ref.streams[0].deficit, 0)
        cycle(ref, 12 + sm.LINGER_CYCLES, topup=False)
        self.assertEqual(ref.streams[0].deficit, 0)

    def test_credit_kept_until_the_deadline_of_a_truncated_window(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 4, 1: 1})
        window = waiting(ref, 0, 20000)
        ref.window_ready(1, 0, 0)
        cycle(ref, 10)
        credit = ref.streams[0].deficit
        self.assertGreater(credit, 0)
        # committed without an engine at its point, 136 cycles before its deadline
        ref.truncate_commit(0)
        ref.retire(0, 20000 - 136)
        for now in (20000 - 135, 20000, 20000 + sm.TRUNC_LINGER_CYCLES):
            cycle(ref, now, topup=False)
            self.assertEqual(ref.streams[0].deficit, credit)
        self.assertTrue(window.truncated)
        cycle(ref, 20000 + sm.TRUNC_LINGER_CYCLES + 1, topup=False)
        self.assertEqual(ref.streams[0].deficit, 0)

    def test_credit_kept_for_a_round_that_the_ingest_lands_late(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 4, 1: 1})
        waiting(ref, 0, 20000)
        ref.window_ready(1, 0, 0)
        cycle(ref, 10)
        credit = ref.streams[0].deficit
        ref.truncate_commit(0)
        ref.retire(0, 20000 - 136)
        # the next round lands 192 cycles after its due time and is announced 2 cycles later
        for now in (20000 + 4, 20000 + 5, 20000 + 194):
            cycle(ref, now, topup=False)
        ref.window_ready(0, 1, 20000 + 192)
        cycle(ref, 20000 + 195, topup=False)
        self.assertEqual(ref.streams[0].deficit, credit)

    def test_balance_grows_while_idle(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 1, 1: 3})
        ref.window_ready(0, 0, 0)
        for now in range(20):
            cycle(ref, now, topup=True, ticks=[0])
        self.assertEqual(ref.streams[1].deficit, 0)
        self.assertEqual(ref.streams[1].balance, 20 * 3 * Q)
        self.assertEqual(ref.streams[0].balance, 20 * (Q - 1))

    def test_one_charge_and_one_top_up_a_cycle(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 1})
        ref.window_ready(0, 0, 0)
        ref.set_deficit(0, sm.DEFICIT_MAX)
        cycle(ref, 5, topup=True, ticks=[0])
        # the sum is limited once, after the top-up and the charge
        self.assertEqual(ref.streams[0].deficit, min(sm.DEFICIT_MAX, sm.DEFICIT_MAX + Q - 1))

    def test_weight_applies_from_next_dispatch(self):
        ref = sm.ShareScheduler()
        ref.configure(0, weight=1, enabled=1)
        ref.enable(0)
        ref.window_ready(0, 0, 0)
        ref.settle_deficits()
        ref.dispatch(0, 0, 1)
        ref.configure(0, weight=8)
        ref.set_deficit(0, 0)
        ref.settle_deficits()
        self.assertEqual(ref.streams[0].deficit, Q)


class HeldEngineTopUp(unittest.TestCase):
    """Engines 0 and 1 run streams 0 and 1, and stream 2 waits for an engine."""

    def setUp(self):
        self.ref = ref = sm.ShareScheduler()
        stream_set(ref, {0: 1, 1: 1, 2: 1})
        running(ref, 0, 0, 3)
        running(ref, 1, 1, 3)
        waiting(ref, 2, 16000)
        ref.clock = 10
        ref.set_deficit(0, 5)
        ref.set_deficit(1, -3)
        ref.set_deficit(2, -1)

    def test_round_ends_while_a_stream_with_credit_runs(self):
        self.assertTrue(self.ref.needs_replenish())
        cycle(self.ref, 10)
        self.assertEqual([self.ref.streams[s].deficit for s in range(3)], [5 + Q, -3 + Q, -1 + Q])

    def test_not_while_a_waiting_stream_has_credit(self):
        self.ref.set_deficit(2, 1)
        self.assertFalse(self.ref.needs_replenish())

    def test_not_while_every_running_stream_has_credit(self):
        self.ref.set_deficit(1, 2)
        self.assertFalse(self.ref.needs_replenish())

    def test_not_for_an_engine_that_is_not_running(self):
        self.ref.engine_state(1, sm.ESTATE_STOPPED)
        self.assertFalse(self.ref.needs_replenish())

    def test_not_without_a_waiting_head(self):
        self.ref.head(2).state = sm.COMMITTING
        self.assertFalse(self.ref.needs_replenish())

    def test_preempted_head_counts_as_waiting(self):
        window = self.ref.head(2)
        window.dispatched = True
        window.state = sm.PREEMPTED
        self.assertTrue(self.ref.needs_replenish())

    def test_waiting_head_past_its_dispatch_limit_does_not_count(self):
        self.ref.clock = self.ref.dispatch_limit(2) + 1
        self.assertFalse(self.ref.active(2))
        self.assertFalse(self.ref.needs_replenish())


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

    def test_idle_engine_before_one_being_saved(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {s: 1 for s in range(5)})
        running(ref, 1, 0, 8)
        ref.engine_state(1, sm.ESTATE_STOPPED)
        running(ref, 2, 1, 0)
        running(ref, 3, 2, 0)
        self.assertEqual(ref.free_engines(), [0, 1])
        ref.window_ready(3, 0, 0)
        ref.window_ready(4, 0, 0)
        ref.settle_deficits()
        ref.dispatch(3, 0, 10)
        self.assertEqual(ref.choice(11), (4, 1, 0))
        ref.dispatch(4, 1, 11)
        self.assertEqual(ref.free_engines(), [])
        # the save ends and the window loaded beside it takes the engine
        ref.save_done(0)
        ref.engine_state(1, sm.ESTATE_IDLE)
        self.assertIs(ref.engines[1].window, ref.head(4))
        ref.engine_state(1, sm.ESTATE_RUNNING)
        self.assertEqual(ref.head(4).state, sm.RUNNING)
        self.assertEqual(ref.head(0).state, sm.PREEMPTED)


class Resume(unittest.TestCase):
    def test_resume_waits_for_an_idle_engine(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {s: 1 for s in range(5)})
        for e, s in enumerate((0, 1, 2, 3)):
            running(ref, e, s, 8)
        ref.engine_state(1, sm.ESTATE_STOPPED)
        # the earliest deadline, ahead of the window being saved
        ref.window_ready(4, 0, -100)
        window = ref.head(4)
        window.dispatched = True
        window.state = sm.PREEMPTED
        ref.settle_deficits()
        self.assertIsNone(ref.choice(10))
        ref.save_done(1)
        ref.engine_state(1, sm.ESTATE_IDLE)
        self.assertEqual(ref.choice(11), (4, 1, 1))


def running(ref, e, s, leg_done, leglen=8, cap=200, deadline_from=0):
    ref.window_ready(s, 0, deadline_from)
    ref.dispatch(s, e, 0)
    ref.engine_state(e, sm.ESTATE_RUNNING)
    ref.engines[e].leglen = leglen
    ref.engines[e].leg_done = leg_done
    ref.head(s).cap = cap
    return ref.head(s)


class Preemption(unittest.TestCase):
    def setUp(self):
        self.ref = sm.ShareScheduler()
        stream_set(self.ref, {s: 1 for s in range(8)})
        self.ref.clock = 100

    def test_several_requests_one_per_cycle(self):
        ref = self.ref
        for e in range(4):
            running(ref, e, e, leg_done=e)
            ref.set_deficit(e, -20)
            ref.set_balance(e, -20)
        ref.window_ready(4, 0, 5)
        ref.window_ready(5, 0, 5)
        ref.set_deficit(4, 8)
        ref.set_deficit(5, 8)
        self.assertEqual(ref.stop_pick(200), 3)
        ref.stop_request(3)
        self.assertEqual(ref.stop_pick(201), 2)
        ref.stop_request(2)
        self.assertIsNone(ref.stop_pick(202))

    def test_stream_within_its_share_is_not_stopped(self):
        ref = self.ref
        for e in range(4):
            running(ref, e, e, leg_done=2)
            ref.set_deficit(e, 9)
        ref.set_deficit(1, 6)
        ref.window_ready(4, 0, 0)
        ref.set_deficit(4, 8)
        # engine 1 has 6 iterations left in its leg and its stream 6 credit
        self.assertEqual(ref.stop_pick(200), 1)
        ref.set_deficit(1, 7)
        self.assertIsNone(ref.stop_pick(200))

    def test_stop_that_lands_first_then_furthest_over_its_share(self):
        ref = self.ref
        for e, s in enumerate((0, 1, 2, 3)):
            running(ref, e, s, leg_done=3)
            ref.set_deficit(s, -10)
        ref.engines[0].leg_done = 1
        ref.set_balance(1, 40)
        ref.set_balance(2, -60)
        ref.set_balance(3, -60)
        ref.window_ready(4, 0, 0)
        ref.set_deficit(4, 8)
        ref.clock = 200
        # engines 1 to 3 land in the same iteration, and streams 2 and 3 are
        # furthest over; engine 2 is the lower one
        self.assertEqual(ref.stop_pick(200), 2)
        ref.streams[3].weight_reg = 2
        ref.set_balance(3, -150)
        self.assertEqual(ref.stop_pick(200), 3)

    def test_no_stop_in_the_cycles_a_leg_begins(self):
        ref = self.ref
        for e in range(4):
            running(ref, e, e, leg_done=0)
            ref.set_deficit(e, 9)
        for s, balance in ((0, -2), (3, 3)):
            ref.set_deficit(s, -2)
            ref.set_balance(s, balance)
        ref.window_ready(4, 0, 0)
        ref.set_deficit(4, 8)
        ref.clock = 200
        # engine 3 began its leg in cycle 100 and engine 0 begins one now;
        # stream 0 is further over its share
        ref.leg(0)
        self.assertEqual(ref.stop_pick(200), 3)
        self.assertEqual(ref.stop_pick(201), 3)
        self.assertLessEqual(ref.next_threshold(201), 202)
        self.assertEqual(ref.stop_pick(202), 0)

    def test_covered_window_only_for_an_urgent_one(self):
        ref = self.ref
        # a window at the cap with its deadline close, and a balance that covers it
        window = running(ref, 0, 0, leg_done=1, deadline_from=-8000)
        for e in (1, 2, 3):
            running(ref, e, e, leg_done=1, deadline_from=0)
            ref.set_deficit(e, 50)
        ref.set_deficit(0, -50)
        ref.set_balance(0, 1000)
        ref.clock = 200
        self.assertTrue(ref.covered(window))
        ref.window_ready(4, 0, 0)
        ref.set_deficit(4, 1)
        self.assertEqual(ref.window_class(4, 200), sm.ELIGIBLE)
        self.assertIsNone(ref.stop_pick(200))
        # urgent, with no other candidate
        past = ref.latest(4, ref.head(4), 300) + 10
        ref.clock = past
        self.assertEqual(ref.window_class(4, past), sm.URGENT)
        self.assertEqual(ref.stop_pick(past), 0)
        # a hard stream has no balance to cover its window
        ref.set_balance(0, 100)
        ref.clock = past + sm.URGENCY_LAG
        self.assertFalse(ref.covered(window))

    def test_window_that_would_miss_goes_after_the_others(self):
        ref = self.ref
        near = running(ref, 0, 0, leg_done=6, deadline_from=-8000)
        far = running(ref, 1, 1, leg_done=1, cap=100, deadline_from=0)
        for e, s in ((2, 2), (3, 3)):
            running(ref, e, s, leg_done=0)
            ref.set_deficit(s, 50)
        for s in (0, 1):
            ref.set_deficit(s, -5)
        # a heavier stream with a leg of credit, so that the window within its share is
        # no longer protected
        ref.window_ready(4, 0, 0)
        ref.configure(4, weight=2)
        ref.set_deficit(4, sm.STOP_CREDIT)
        ref.clock = 200
        self.assertTrue(ref.would_miss(near, 200))
        self.assertFalse(ref.would_miss(far, 200))
        # engine 0 lands first but would miss its deadline, so engine 1 goes
        self.assertEqual(ref.stop_pick(200), 1)
        ref.engine_state(1, sm.ESTATE_DONE)
        self.assertEqual(ref.stop_pick(200), 0)

    def test_window_within_its_share_over_its_deadline(self):
        ref = self.ref
        windows = [running(ref, e, e, leg_done=2, cap=100) for e in range(4)]
        for s in range(4):
            ref.set_deficit(s, -6)
        ref.window_ready(4, 0, 0)
        ref.set_deficit(4, sm.QUANTUM)
        ref.clock = 200
        # five backlogged streams of weight 1: 100 iterations fit the share of 4 / 5 engines
        self.assertTrue(ref.in_share(windows[0], 200))
        self.assertEqual(ref.window_class(4, 200), sm.ELIGIBLE)
        self.assertIsNone(ref.stop_pick(200))
        # a waiting stream of the same weight owed a whole leg does not stop it
        ref.set_deficit(4, sm.STOP_CREDIT)
        self.assertIsNone(ref.stop_pick(200))
        # a heavier one does, while the window is still within its share
        ref.configure(4, weight=2)
        self.assertTrue(ref.in_share(windows[0], 200))
        self.assertEqual(ref.stop_pick(200), 0)
        ref.configure(4, weight=1)
        ref.set_deficit(4, sm.QUANTUM)
        # the share ends as the deadline nears, and the window is a plain candidate again
        edge = ref.share_end(windows[0], 200)
        need = sm.work_cost(100) * 5
        self.assertEqual(edge, windows[0].deadline + sm.SHARE_SLACK_LAG + 1 - (need + 3) // 4)
        self.assertTrue(ref.in_share(windows[0], edge - 1))
        self.assertFalse(ref.in_share(windows[0], edge))
        self.assertLessEqual(ref.next_threshold(200), edge)
        ref.clock = edge
        self.assertFalse(ref.would_miss(windows[0], edge))
        self.assertEqual(ref.stop_pick(edge), 0)

    def test_share_takes_the_iterations_four_cycles_late(self):
        ref = self.ref
        window = running(ref, 0, 0, leg_done=0, cap=100)
        ref.clock = 200
        need = ref.share_need(window)
        ref.iteration(0)
        ref.clock = 200 + sm.SHARE_LAG
        self.assertEqual(ref.share_need(window), need)
        ref.clock = 201 + sm.SHARE_LAG
        self.assertLess(ref.share_need(window), need)

    def test_longer_legs_make_the_stop_dearer(self):
        ref = self.ref
        window = running(ref, 0, 0, leg_done=0, deadline_from=0)
        ref.clock = 200
        edge = window.deadline - ref.left_cost(window) - sm.STOP_COST - 70 * 8
        self.assertFalse(ref.would_miss(window, edge - 1))
        ref.engines[0].leglen = 64
        self.assertTrue(ref.would_miss(window, edge - 1))


class DeficitTrace(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.sim = saturated(windows_per_stream=3)

    def test_deficits_are_compared(self):
        out = replay_lines(self.sim.trace)
        self.assertEqual(out.violations, [])
        self.assertGreater(out.topups, 0)
        self.assertGreater(out.deficit_checks, 0)

    def test_wrong_deficit_is_caught(self):
        lines = list(self.sim.trace)
        index = next(i for i, line in enumerate(lines) if " DEFICITS " in line)
        fields = lines[index].split()
        fields[5] = str(int(fields[5]) + 1)
        lines[index] = " ".join(fields)
        self.assertGreater(replay_lines(lines).violation_count, 0)

    def test_missing_top_up_is_caught(self):
        lines = [line for line in self.sim.trace if not line.endswith(" TOPUP")]
        self.assertGreater(replay_lines(lines).violation_count, 0)

    def test_top_up_not_due_is_caught(self):
        lines = list(self.sim.trace)
        index = next(i for i, line in enumerate(lines) if " DISP " in line)
        for later in range(index + 1, len(lines)):
            cycle = int(lines[later].split()[0])
            if cycle > int(lines[index].split()[0]) + 20:
                break
        lines.insert(later, f"{cycle} TOPUP")
        self.assertGreater(replay_lines(lines).violation_count, 0)


def configured(weights):
    lines = []
    for s, weight in weights.items():
        lines += [f"0 CFG_EN {s} 1", f"0 CFG_WEIGHT {s} {weight}", f"0 ENABLE {s}"]
    return lines


def started(streams):
    # stream s dispatched to engine s in cycle 13 + s, all running from cycle 20
    lines = []
    for s in streams:
        lines += [f"{13 + s} DISP_OFFER {s} {s} 0 0", f"{13 + s} DISP {s} {s} 0 0",
                  f"20 ESTATE {s} 1"]
    return lines


def violations(lines):
    return replay_lines(sorted(lines, key=lambda line: int(line.split()[0]))).violations


class RegisteredDecisions(unittest.TestCase):
    """Decisions that the scheduler's registers place a cycle or two after the rules."""

    @staticmethod
    def new_head_trace(commit):
        # Stream 1 commits its head with credit left and its next window queued,
        # in cycle commit. In cycle 90 the last other stream with credit finishes,
        # and stream 0 runs on in debt.
        lines = configured({0: 1, 1: 8, 2: 4})
        lines += ["10 WIN 0 0 0 0", "10 WIN 1 0 0 0", "10 WIN 1 1 0 0", "10 WIN 2 0 0 0"]
        lines += started((0, 1, 2))
        lines += ["30 ITER 0", "31 ITER 0", "50 ESTATE 1 2", f"{commit} CMT_DONE 1",
                  "90 ESTATE 2 2", "91 TOPUP", f"{commit + 3} DISP_OFFER 1 3 1 0",
                  f"{commit + 3} DISP 1 3 1 0"]
        return lines

    def test_top_up_beside_a_new_head(self):
        # the new head can go only from cycle 92, so in cycle 91 no active stream
        # has credit
        self.assertEqual(violations(self.new_head_trace(90)), [])

    def test_top_up_beside_a_settled_head_is_caught(self):
        self.assertEqual(violations(self.new_head_trace(80)),
                         ["cycle 91: top-up while an active stream has credit"])

    @staticmethod
    def deadline_trace(offer):
        # The window becomes the head in cycle 48, with its deadline 640 cycles
        # after cycle 50. So 50 is the last cycle in which it may be offered an
        # engine (its loading guard of 170, then the start of a new window at
        # its bound, an initial pass and an iteration).
        lines = configured({0: 1})
        lines += [f"48 WIN 0 0 {48 - (690 - 16000)} 0",
                  f"{offer} DISP_OFFER 0 0 0 0", f"{offer} DISP 0 0 0 0"]
        return lines

    def test_offer_the_cycle_after_a_pick_at_the_dispatch_limit(self):
        self.assertEqual(violations(self.deadline_trace(51)), [])

    def test_offer_of_a_pick_after_the_dispatch_limit_is_caught(self):
        self.assertEqual(violations(self.deadline_trace(52)),
                         ["cycle 52: stream 0 dispatched with no dispatchable window"])

    @staticmethod
    def stop_trace(tick):
        # Streams 4 and 5 wait with credit while engines 0, 1 and 3 run in debt and
        # engine 2 is done. Engine 3 lands first, and engines 0 and 1 tie until
        # engine 1 ends an iteration in cycle tick.
        lines = configured({s: 1 for s in range(6)})
        lines += [f"10 WIN {s} 0 0 0" for s in range(4)]
        lines += started(range(4))
        lines += ["25 ESTATE 2 2", "30 ITER 0", "32 ITER 0", "30 ITER 1", "32 ITER 1"]
        lines += [f"{30 + k} ITER 3" for k in range(4)]
        lines += ["33 WIN 4 0 0 0", "33 WIN 5 0 0 0", "36 STOP_REQ 3",
                  f"{tick} ITER 1", "37 STOP_REQ 0", "45 ESTATE 0 2", "45 ESTATE 3 2"]
        return lines

    def test_stop_pick_beside_an_iteration(self):
        # the pick of cycle 36 sees the request to engine 3 but not the iteration
        self.assertEqual(violations(self.stop_trace(36)), [])

    def test_stop_pick_after_an_iteration_is_caught(self):
        found = violations(self.stop_trace(35))
        self.assertEqual(len(found), 1)
        self.assertTrue(found[0].startswith("cycle 37: stop request to engine 0;"))


class OfferTrain(unittest.TestCase):
    """Windows announced every second cycle while all four engines are idle."""

    @staticmethod
    def train(first_offer):
        lines = configured({s: 8 if s == 15 else 1 for s in range(16)})
        lines += [f"{100 + 2 * s} WIN {s} 0 0 0" for s in range(16)]
        # the four earliest deadlines, one offer every three cycles
        for s in range(4):
            at = first_offer + 3 * s
            lines += [f"{at} DISP_OFFER {s} {s} 0 0", f"{at} DISP {s} {s} 0 0"]
        return lines

    def test_offers_during_the_train(self):
        # stream 0 can go from cycle 102
        out = replay_lines(sorted(self.train(104), key=lambda line: int(line.split()[0])))
        self.assertEqual(out.violations, [])
        self.assertEqual(out.idle_excess, 0)

    def test_offers_held_until_the_train_ends_are_caught(self):
        out = replay_lines(sorted(self.train(132), key=lambda line: int(line.split()[0])))
        self.assertTrue(any(v.startswith("cycle 102: no dispatch offered") for v in
                            out.violations), out.violations)
        self.assertGreater(out.idle_excess, 0)


class GuardConstants(unittest.TestCase):
    def write_defs(self, change):
        text = sm.DEFS_PATH.read_text()
        for name, value in change.items():
            text = re.sub(rf"(localparam integer {name} = )-?\d+;", rf"\g<1>{value};", text)
        handle = tempfile.NamedTemporaryFile("w", suffix=".vh", delete=False)
        handle.write(text)
        handle.close()
        self.addCleanup(Path(handle.name).unlink)
        return handle.name

    def test_include_file_values(self):
        # the figures that the specification derives
        expected = {"HB_SCHED_COMMIT_COST": 66, "HB_SCHED_GUARD_RUN": 162,
                    "HB_SCHED_GUARD_EL": 136, "HB_SCHED_GUARD_ABORT": 34,
                    "HB_SCHED_STOP_GUARD": 380, "HB_SCHED_START_MARGIN": 113,
                    "HB_SCHED_DISPATCH_CUT": 470, "HB_SCHED_RESUME_CUT": 360,
                    "HB_SCHED_FIXED_COST": 1088, "HB_SCHED_STOP_COST": 782}
        for name, value in expected.items():
            self.assertEqual(sm.DEFS[name], value, name)

    def test_bound_not_carried_through_is_refused(self):
        path = self.write_defs({"HB_CTX_SAVE_BOUND": 400})
        with self.assertRaisesRegex(RuntimeError, "HB_SCHED_STOP_GUARD = 380, derived 424"):
            sm.guard_defs(path)

    def test_soft_restore_bound_is_carried_through(self):
        path = self.write_defs({"HB_CTX_SOFT_RESTORE_BOUND": 300})
        with self.assertRaisesRegex(RuntimeError, "HB_SCHED_RESUME_CUT = 360, derived 413"):
            sm.guard_defs(path)

    def test_missing_constant_is_refused(self):
        text = sm.DEFS_PATH.read_text().replace("HB_SCHED_COMMIT_COST", "HB_SCHED_GONE")
        handle = tempfile.NamedTemporaryFile("w", suffix=".vh", delete=False)
        handle.write(text)
        handle.close()
        self.addCleanup(Path(handle.name).unlink)
        with self.assertRaisesRegex(RuntimeError, "has no HB_SCHED_COMMIT_COST"):
            sm.guard_defs(handle.name)


def waiting(ref, s, deadline):
    ref.window_ready(s, 0, deadline - 16000)
    return ref.head(s)


class TruncationPoints(unittest.TestCase):
    def setUp(self):
        self.ref = sm.ShareScheduler()
        stream_set(self.ref, {s: 1 for s in range(8)})

    def test_running_window(self):
        ref = self.ref
        window = running(ref, 0, 0, 3, deadline_from=0)
        self.assertEqual(ref.points(0)[0], 16000 - 162)
        self.assertEqual(ref.truncations(16000 - 163), [])
        self.assertEqual(ref.truncations(16000 - 162), [(0, "engine")])
        # With a second ready window the head is committed from its engine by
        # that window's lane point, which has the head's rank.
        ref.window_ready(0, 1, 10)
        self.assertEqual(ref.points(0)[0], 16000 - 162 - 136)
        waiting(ref, 1, 15000)
        self.assertEqual(ref.points(0)[0], 16000 - 162 - 136 - 66)
        self.assertEqual(ref.points(0)[1], 16000 - 136 - 2 * 66)
        window.truncating = True
        self.assertEqual(ref.truncations(16000), [(1, "waiting")])

    def test_commit_lane_in_deadline_order(self):
        # the example of the specification: three windows that never ran
        ref = self.ref
        for s, deadline in ((0, 10000), (1, 10010), (2, 10020)):
            waiting(ref, s, deadline)
        self.assertEqual([ref.points(s)[1] for s in range(3)], [9864, 9808, 9752])
        self.assertEqual(ref.truncations(9751), [])
        self.assertEqual(ref.truncations(9752), [(2, "waiting")])
        self.assertEqual(ref.lane_pick(9864), 0)
        # equal deadlines go by stream number
        waiting(ref, 3, 10000)
        self.assertEqual(ref.rank(0), 0)
        self.assertEqual(ref.rank(3), 1)

    def test_rank_counts_heads_short_of_their_commit(self):
        ref = self.ref
        waiting(ref, 1, 10000)
        running(ref, 0, 2, 0, deadline_from=10000 - 16000 - 50)
        later = waiting(ref, 3, 10100)
        # the running head of stream 2 can still be stopped and join the lane
        self.assertEqual(ref.rank(3), 2)
        # a second window counts as well
        ref.window_ready(1, 1, 0)
        self.assertEqual(ref.rank(3), 3)
        self.assertEqual(ref.points(3)[1], later.deadline - 136 - 3 * 66)
        # a head being saved counts, a halted stream does not
        ref.head(2).state = sm.SAVING
        self.assertEqual(ref.rank(3), 3)
        ref.streams[2].halted = True
        self.assertEqual(ref.rank(3), 2)
        # a committing head does not count, its second window does
        ref.truncate_commit(1)
        self.assertEqual(ref.rank(3), 1)

    def test_dispatch_limit_takes_the_rank_three_cycles_late(self):
        ref = self.ref
        for s in range(7):
            waiting(ref, s, 20000 + s)
        later = ref.head(6)
        later.dispatched = True
        later.state = sm.PREEMPTED
        ref.note_ranks(100)
        # rank 6: the lane point comes first, 136 + 6 x 66 before the deadline
        self.assertEqual(ref.dispatch_limit(6, 20000 - 600), 20006 - 532 - 1)
        # stream 0's head leaves the lane, and the limit follows three cycles later
        ref.disable(0)
        ref.note_ranks(20000 - 600)
        self.assertEqual(ref.rank(6), 5)
        self.assertEqual(ref.dispatch_limit(6, 20000 - 598), 20006 - 532 - 1)
        self.assertEqual(ref.dispatch_limit(6, 20000 - 597), 20006 - 522)
        self.assertEqual(ref.next_threshold(20000 - 600), 20000 - 597)

    def test_commit_lane_takes_an_engine_end_four_cycles_late(self):
        # Stream 0's running head comes first in the ranks of streams 1 and 2.
        # Its engine shows done, which moves stream 1's point past the present
        # cycle. The head register takes the end a cycle later and the ranks
        # and the point compare three more, so until then stream 1 is still
        # due and goes ahead of stream 2.
        ref = self.ref
        running(ref, 0, 0, 3, deadline_from=20000 - 16000 - 10)
        waiting(ref, 1, 20000)
        waiting(ref, 2, 20010)
        ref.note_ranks(100)
        self.assertEqual([ref.points(s)[1] for s in (1, 2)], [20000 - 202, 20010 - 268])
        now = 20000 - 170
        ref.clock = now
        ref.engine_state(0, sm.ESTATE_DONE)
        ref.note_ranks(now)
        self.assertEqual(ref.rank(1), 0)
        self.assertEqual(ref.truncations(now + 3), [(1, "waiting"), (2, "waiting")])
        self.assertEqual(ref.lane_pick(now + 3), 1)
        self.assertEqual(ref.truncations(now + 4), [(2, "waiting")])
        self.assertEqual(ref.lane_pick(now + 4), 2)
        self.assertEqual(ref.next_threshold(now), now + 4)

    def test_lane_keeps_the_place_of_a_second_window(self):
        ref = self.ref
        waiting(ref, 0, 20000)
        ref.window_ready(0, 1, 20000 - 16000)
        waiting(ref, 1, 20000)
        ref.note_ranks(100)
        self.assertEqual(ref.lane_pick(20000 - 200), 0)
        ref.truncate_commit(0)
        # stream 1 is due, but stream 0's second window comes first
        self.assertEqual(ref.truncations(20000 - 130), [(1, "waiting")])
        self.assertIsNone(ref.lane_pick(20000 - 130))
        ref.retire(0, 20000 - 130)
        self.assertEqual(ref.lane_pick(20000 - 130), 0)

    def test_dispatch_limit_follows_the_head_registers(self):
        # A window announced in cycle t reaches stream 6's limit in t + 4,
        # after the head register, and a resume offered in cycle t in t + 3.
        ref = self.ref
        for s in range(7):
            waiting(ref, s, 20000 + s)
        for s in (0, 6):
            ref.head(s).dispatched = True
            ref.head(s).state = sm.PREEMPTED
        ref.note_ranks(100)
        now = 20000 - 600
        ref.clock = now
        waiting(ref, 7, 20003)
        ref.note_ranks(now)
        self.assertEqual(ref.rank(6), 7)
        self.assertEqual(ref.dispatch_limit(6, now + 3), 20006 - 532 - 1)
        self.assertEqual(ref.dispatch_limit(6, now + 4), 20006 - 598 - 1)
        now += 10
        ref.clock = now
        # stream 0's resume keeps it on the ranks, its offer on the lane does not
        ref.dispatch(0, 0, now)
        ref.note_ranks(now)
        self.assertEqual(ref.rank(6), 7)
        ref.engines[0].window = None
        ref.head(0).state = sm.PREEMPTED
        now += 10
        ref.clock = now
        ref.truncate_commit(0)
        ref.note_ranks(now)
        self.assertEqual(ref.rank(6), 6)
        self.assertEqual(ref.dispatch_limit(6, now + 2), 20006 - 598 - 1)
        self.assertEqual(ref.dispatch_limit(6, now + 3), 20006 - 532 - 1)
        self.assertEqual(ref.next_threshold(now), now + 3)

    def test_new_head_takes_the_rank_of_its_register(self):
        # Stream 6's head register keeps the deadline of its last window, so
        # a window announced into the empty stream is checked against the
        # rank of that deadline (0) until its own rank of 6 comes through.
        ref = self.ref
        for s in range(6):
            waiting(ref, s, 20000 + s)
        waiting(ref, 6, 10000)
        ref.note_ranks(100)
        ref.retire(6, 200)
        ref.note_ranks(200)
        now = 19100
        ref.clock = now
        waiting(ref, 6, 20010)
        ref.note_ranks(now)
        self.assertEqual(ref.rank(6), 6)
        self.assertTrue(ref.dispatchable(6, now + 2))
        self.assertEqual(ref.dispatch_limit(6, now + 3), 20010 - 170 - 470)
        self.assertEqual(ref.dispatch_limit(6, now + 4), 20010 - 170 - 6 * 66 - 470)
        self.assertFalse(ref.dispatchable(6, now + 4))

    def test_loading_window_is_aborted(self):
        ref = self.ref
        window = waiting(ref, 0, 20000)
        ref.clock = 5
        ref.dispatch(0, 0, 5)
        # rank 0: the abort and then the lane, 34 + 136, before the running point
        self.assertEqual(ref.points(0)[2], 20000 - 170)
        self.assertEqual(ref.truncations(20000 - 170), [(0, "abort")])
        # rank 2: 34 + 136 + 2 x 66
        waiting(ref, 1, 19000)
        waiting(ref, 2, 19500)
        self.assertEqual(ref.points(0)[2], 20000 - 302)
        ref.load_request(0)
        self.assertEqual(ref.truncations(20000), [(1, "waiting"), (2, "waiting")])
        ref.load_abort(0, 20000 - 280)
        self.assertEqual(window.state, sm.WAITING)
        self.assertFalse(window.dispatched)
        self.assertFalse(ref.streams[0].halted)
        self.assertIsNone(ref.engines[0].window)
        # its lane point comes 34 cycles after its loading point
        self.assertNotIn((0, "waiting"), ref.truncations(20000 - 269))
        self.assertIn((0, "waiting"), ref.truncations(20000 - 268))

    def test_start_wins_over_an_abort(self):
        ref = self.ref
        window = waiting(ref, 0, 20000)
        ref.dispatch(0, 0, 5)
        ref.load_request(0)
        ref.engine_state(0, sm.ESTATE_RUNNING)
        self.assertEqual(window.state, sm.RUNNING)
        self.assertFalse(window.abort_requested)
        self.assertEqual(ref.truncations(20000 - 162), [(0, "engine")])

    def test_disable_during_a_load_drops_the_window(self):
        ref = self.ref
        waiting(ref, 0, 20000)
        ref.dispatch(0, 0, 5)
        ref.disable(0)
        ref.load_abort(0, 50)
        self.assertIsNone(ref.head(0))


class DispatchLimit(unittest.TestCase):
    def test_new_window_and_resume(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 1, 1: 1})
        window = waiting(ref, 0, 20000)
        ref.set_deficit(0, 4)
        self.assertTrue(ref.dispatchable(0, 20000 - 640))
        self.assertFalse(ref.dispatchable(0, 20000 - 639))
        window.dispatched = True
        window.state = sm.PREEMPTED
        self.assertTrue(ref.dispatchable(0, 20000 - 522))
        self.assertFalse(ref.dispatchable(0, 20000 - 521))
        # a lane-bound window ahead moves only the new window's limit
        waiting(ref, 1, 19000)
        self.assertTrue(ref.dispatchable(0, 20000 - 522))
        window.dispatched = False
        window.state = sm.WAITING
        self.assertEqual(ref.dispatch_limit(0), 20000 - 34 - 136 - 66 - 470)


class StopCutoff(unittest.TestCase):
    def setUp(self):
        self.ref = ref = sm.ShareScheduler()
        stream_set(ref, {s: 1 for s in range(6)})
        ref.clock = 1000
        for e in range(4):
            running(ref, e, e, 0, deadline_from=-16000 + 100000)
            ref.engines[e].leg_start = None
            ref.engines[e].last_tick = 990
            ref.set_deficit(e, -5)
            ref.set_balance(e, -5)
        ref.window_ready(4, 0, 0)
        ref.set_deficit(4, 4)

    def test_stop_that_cannot_be_committed_in_time_is_no_candidate(self):
        ref = self.ref
        # engine 2 is the only stream over its share
        for s in (0, 1, 3):
            ref.set_deficit(s, 50)
        # engine 2 lands at 990 + 70 x 2; with its scan, save and commit at
        # rank 0 that is 380 + 136 more
        ref.engines[2].leg_done = 6
        self.assertEqual(ref.land(2), 1130)
        ref.head(2).deadline = 1130 + 516
        self.assertTrue(ref.stop_in_time(2))
        self.assertEqual(ref.stop_pick(1002), 2)
        ref.head(2).deadline -= 1
        self.assertFalse(ref.stop_in_time(2))
        self.assertIsNone(ref.stop_pick(1002))

    def test_outstanding_stop_turns_into_a_truncation(self):
        ref = self.ref
        ref.engines[2].leg_done = 6
        ref.head(2).deadline = 1130 + 516 + 66
        ref.stop_request(2)
        self.assertEqual(ref.conversions(), [])
        # a window that never ran, with an earlier deadline, joins the lane
        ref.window_ready(5, 0, 1500 - 16000)
        self.assertEqual(ref.rank(2), 1)
        self.assertEqual(ref.conversions(), [])
        ref.window_ready(5, 1, 0)
        self.assertEqual(ref.conversions(), [2])

    def test_initial_pass_counts_toward_the_landing(self):
        ref = self.ref
        ref.clock = 2000
        ref.leg(1)
        self.assertEqual(ref.land(1), 2000 + 43 + 8 * 70)


class QuantumAtOnce(unittest.TestCase):
    def test_stream_back_from_idle(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 3, 1: 1})
        cycle(ref, 10)
        ref.window_ready(0, 0, 10)
        # backlogged from the next cycle, which credits Q x w without a top-up
        self.assertFalse(cycle(ref, 11))
        self.assertEqual(ref.streams[0].deficit, Q * 3)
        self.assertEqual(ref.streams[0].balance, Q * 3)
        self.assertFalse(cycle(ref, 12))
        self.assertEqual(ref.streams[0].deficit, Q * 3)

    def test_no_quantum_for_a_stream_in_debt(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 1})
        ref.set_deficit(0, -3)
        cycle(ref, 10)
        ref.window_ready(0, 0, 10)
        cycle(ref, 11, topup=False)
        self.assertEqual(ref.streams[0].deficit, -3)

    def test_once_beside_a_top_up(self):
        ref = sm.ShareScheduler()
        stream_set(ref, {0: 2})
        cycle(ref, 10)
        ref.window_ready(0, 0, 10)
        cycle(ref, 11, topup=True)
        self.assertEqual(ref.streams[0].deficit, Q * 2)


def lane_run():
    """Four engines held by cap-200 windows, and three windows of short-period streams that
    can never be dispatched in time, so they take the commit lane."""
    config = {s: {"weight": 1, "cap": 200, "period": 4000} for s in range(4)}
    config.update({s: {"weight": 1, "cap": 200, "period": 120} for s in (4, 5, 6)})
    plans = [sm.PlannedWindow(s, 0, 100 + s, 200, 8) for s in range(4)]
    plans += [sm.PlannedWindow(s, 0, 400 + 5 * s, 5, 8) for s in (6, 5, 4)]
    return sm.ShareSim(config, plans).run()


class CommitLane(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.sim = lane_run()

    def test_committed_by_their_deadlines_in_deadline_order(self):
        lane = sorted((w for w in self.sim.windows() if w.stream >= 4),
                      key=lambda w: w.committed)
        self.assertEqual([w.stream for w in lane], [6, 5, 4])
        for w in lane:
            self.assertEqual(w.cut, "fold")
            self.assertLessEqual(w.committed, w.deadline)

    def test_replay_agrees(self):
        out = replay_lines(self.sim.trace)
        self.assertEqual(out.violations, [])
        self.assertEqual(out.truncations["waiting"], 3)

    def test_early_offer_is_caught(self):
        lines = list(self.sim.trace)
        index = next(i for i, line in enumerate(lines) if " TRUNC_OFFER " in line)
        cycle_, rest = lines[index].split(" ", 1)
        early = int(cycle_) - 20
        moved = [f"{early} {rest}", f"{early} {lines[index + 1].split(' ', 1)[1]}"]
        lines = lines[:index] + lines[index + 2:]
        lines = sorted(lines + moved, key=lambda line: int(line.split()[0]))
        found = replay_lines(lines).violations
        self.assertTrue(any("commit without an engine" in v for v in found), found)


def overrun_run():
    """A window that runs to its running truncation point on a free engine."""
    config = {0: {"weight": 8, "cap": 200, "period": 1500}}
    plans = [sm.PlannedWindow(0, 0, 100, 200, 8)]
    return sm.ShareSim(config, plans).run()


class RunningTruncation(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.sim = overrun_run()

    def test_committed_by_the_deadline(self):
        window = self.sim.windows()[0]
        self.assertEqual(window.cut, "engine")
        self.assertLessEqual(window.committed, window.deadline)
        request = next(int(line.split()[0]) for line in self.sim.trace if " TRUNC_REQ " in line)
        self.assertEqual(request, window.deadline - 162)

    def test_replay_agrees(self):
        self.assertEqual(replay_lines(self.sim.trace).violations, [])

    def test_early_truncation_request_is_caught(self):
        lines = [line for line in self.sim.trace if " TRUNC_REQ " not in line]
        request = next(line for line in self.sim.trace if " TRUNC_REQ " in line)
        cycle_ = int(request.split()[0]) - 100
        lines = sorted(lines + [f"{cycle_} TRUNC_REQ 0"], key=lambda line: int(line.split()[0]))
        found = replay_lines(lines).violations
        self.assertTrue(any("before its running truncation point" in v for v in found), found)

    def test_missing_truncation_request_is_caught(self):
        lines = [line for line in self.sim.trace if " TRUNC_REQ " not in line]
        found = replay_lines(lines).violations
        self.assertTrue(any("not asked to truncate" in v for v in found), found)


def conversion_run():
    """Stream 0's window runs near its deadline on engine 1 and is asked to stop for stream
    4. Two windows with earlier deadlines join the lane, so the stop could no longer be
    committed from its context in time and turns into a truncation."""
    config = {0: {"weight": 1, "cap": 200, "period": 300}}
    config.update({s: {"weight": 8, "cap": 200, "period": 4000} for s in (1, 2, 3)})
    config.update({4: {"weight": 1, "cap": 200, "period": 4000}})
    config.update({s: {"weight": 1, "cap": 200, "period": 250} for s in (5, 6)})
    plans = [sm.PlannedWindow(0, 0, 4, 200, 8)]
    plans += [sm.PlannedWindow(s, 0, s, 200, 8) for s in (1, 2, 3)]
    plans += [sm.PlannedWindow(4, 0, 30, 20, 8)]
    plans += [sm.PlannedWindow(5, 0, 100, 3, 8), sm.PlannedWindow(6, 0, 150, 3, 8)]
    return sm.ShareSim(config, plans).run()


def abort_run():
    """A load that takes longer than the window's slack (a timing model figure chosen to
    reach the loading truncation point) is aborted and the window folded."""
    config = {0: {"weight": 1, "cap": 200, "period": 300}}
    plans = [sm.PlannedWindow(0, 0, 10, 20, 8)]
    return sm.ShareSim(config, plans, costs=sm.Costs(load=1100)).run()


class GuardReplay(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.conversion = conversion_run()
        cls.abort = abort_run()

    def test_stop_turned_into_a_truncation(self):
        sim = self.conversion
        self.assertEqual(sim.conversions, 1)
        window = next(w for w in sim.windows() if w.stream == 0)
        self.assertEqual((window.cut, window.stops), ("engine", 0))
        self.assertLessEqual(window.committed, window.deadline)
        out = replay_lines(sim.trace)
        self.assertEqual(out.violations, [])
        self.assertEqual(out.conversions, 1)

    def test_missing_stop_withdrawal_is_caught(self):
        lines = [line for line in self.conversion.trace if " STOP_DROP " not in line]
        found = replay_lines(lines).violations
        self.assertTrue(any("before its running truncation point" in v for v in found), found)

    def test_load_aborted_and_folded(self):
        sim = self.abort
        self.assertEqual(sim.aborts, 1)
        window = sim.windows()[0]
        self.assertTrue(window.aborted)
        self.assertEqual(window.cut, "fold")
        self.assertLessEqual(window.committed, window.deadline)
        request = next(int(line.split()[0]) for line in sim.trace if "LOAD_ABORT_REQ" in line)
        self.assertEqual(request, window.deadline - 170)
        out = replay_lines(sim.trace)
        self.assertEqual(out.violations, [])
        self.assertEqual((out.load_aborts, out.truncations["waiting"]), (1, 1))

    def test_lane_wait_starts_afresh_when_the_point_moves_later(self):
        # Stream 1 is due on the lane at rank 1 while the lane is busy. Stream 0
        # is then disabled, so its point moves 66 cycles later, and the lane
        # takes it one cycle after that point.
        def lane_trace(offer):
            lines = []
            for s in (0, 1):
                lines += [f"0 CFG_EN {s} 1", f"0 CFG_WEIGHT {s} 1", f"0 CFG_CAP {s} 200",
                          f"0 CFG_PERIOD {s} 100", f"0 ENABLE {s}"]
            return lines + ["0 DISP_READY 0", "0 TRUNC_READY 0", "10 WIN 0 0 0 0",
                            "12 WIN 1 0 0 0", "215 DISABLE 0", "216 TRUNC_READY 1",
                            f"{offer} TRUNC_OFFER 1 0 0", f"{offer} TRUNC 1 0 0",
                            f"{offer + 1} TRUNC_READY 0"]

        out = replay_lines(lane_trace(277))
        self.assertEqual(out.violations, [])
        self.assertEqual(out.truncations["waiting"], 1)
        # ten cycles after the new point is too late
        found = replay_lines(lane_trace(286)).violations
        self.assertTrue(any("cycle 276: stream 1 window 0 (waiting)" in v for v in found), found)

    @staticmethod
    def pair_trace(second):
        # Stream 0's head is offered to the lane in cycle 115 and its second
        # window is announced in cycle second. Stream 1 is due from cycle 210,
        # while the context manager is busy until cycle 300, and is offered in
        # cycle 301, before stream 0's head has committed.
        lines = []
        for s, period in ((0, 60), (1, 100)):
            lines += [f"0 CFG_EN {s} 1", f"0 CFG_WEIGHT {s} 1", f"0 CFG_CAP {s} 200",
                      f"0 CFG_PERIOD {s} {period}", f"0 ENABLE {s}"]
        lines += ["0 DISP_READY 0", "0 TRUNC_READY 1", "10 WIN 0 0 0 0", "12 WIN 1 0 0 0",
                  f"{second} WIN 0 1 0 0", "115 TRUNC_OFFER 0 0 0", "115 TRUNC 0 0 0",
                  "116 TRUNC_READY 0", "300 TRUNC_READY 1", "301 TRUNC_OFFER 1 0 0",
                  "301 TRUNC 1 0 0", "302 TRUNC_READY 0", "303 CMT_DONE 0"]
        return sorted(lines, key=lambda line: int(line.split()[0]))

    def test_second_window_after_the_offer_does_not_hold_the_lane(self):
        # The lane's pick in cycle 114 sees the windows announced up to cycle
        # 113, so a window announced from cycle 114 on takes no hold.
        for second in (114, 150):
            self.assertEqual(replay_lines(self.pair_trace(second)).violations, [], second)

    def test_later_deadline_during_the_hold_is_caught(self):
        found = replay_lines(self.pair_trace(113)).violations
        self.assertTrue(any(v.startswith("cycle 301: commit without an engine for stream 1")
                            for v in found), found)

    def test_missing_load_abort_is_caught(self):
        lines = [line for line in self.abort.trace
                 if "LOAD_ABORT" not in line and " TRUNC" not in line]
        found = replay_lines(lines).violations
        self.assertTrue(any("its load not aborted" in v for v in found), found)


class IngestPort(unittest.TestCase):
    """Ready times of one burst of round packets on the ingest's port."""

    @staticmethod
    def burst(ingest):
        config = {s: {"weight": 1, "cap": 200, "period": 4000} for s in range(4)}
        plans = [sm.PlannedWindow(s, 0, 1000 + 6 * s, 8, 8, None, 1000) for s in range(4)]
        sim = sm.ShareSim(config, plans, costs=sm.Costs(ingest=ingest)).run()
        return [int(line.split()[0]) - int(line.split()[4])
                for line in sim.trace if " WIN " in line]

    def test_planned_ready_without_the_port(self):
        self.assertEqual(self.burst(False), [1000, 1006, 1012, 1018])

    def test_beats_wait_behind_the_reads_of_a_load(self):
        # Four beats a packet from cycle 1000. Stream 0's window is announced two cycles
        # after it is ready and dispatched two cycles later, and its 24 ring reads then go
        # three ahead of every beat.
        self.assertEqual(self.burst(True), [1003, 1007, 1023, 1039])


class EligibleByCredit(unittest.TestCase):
    """The studied order of the second class, which the specification has not taken."""

    def ranked(self, by_credit):
        ref = sm.ShareScheduler(eligible_by_credit=by_credit)
        stream_set(ref, {0: 1, 1: 8})
        waiting(ref, 0, 20000)
        waiting(ref, 1, 20010)
        ref.set_deficit(0, 4)
        ref.set_deficit(1, 16)
        return [(cls, s) for cls, _, s in ref.ranked(100)]

    def test_deadline_first_by_default(self):
        self.assertEqual(self.ranked(False), [(sm.ELIGIBLE, 0), (sm.ELIGIBLE, 1)])

    def test_most_credit_per_weight_first_when_studied(self):
        # 4 / 1 against 16 / 8
        self.assertEqual(self.ranked(True), [(sm.ELIGIBLE, 0), (sm.ELIGIBLE, 1)])
        ref = sm.ShareScheduler(eligible_by_credit=True)
        stream_set(ref, {0: 1, 1: 8})
        waiting(ref, 0, 20000)
        waiting(ref, 1, 20010)
        ref.set_deficit(0, 1)
        ref.set_deficit(1, 16)
        self.assertEqual([s for _, _, s in ref.ranked(100)], [1, 0])


if __name__ == "__main__":
    unittest.main()
