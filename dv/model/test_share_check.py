"""Self-tests of the sharing check: deadline misses, the GF(2) carry, and the runner's reading."""

import contextlib
import importlib.util
import io
import json
import re
import sys
import tempfile
import unittest
from pathlib import Path
from types import SimpleNamespace
from unittest import mock

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import hb_gf2  # noqa: E402
import hb_share_check as sc  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
_runner = importlib.util.spec_from_file_location("run_tests", ROOT / "dv" / "run_tests.py")
run_tests = importlib.util.module_from_spec(_runner)
_runner.loader.exec_module(run_tests)

FAIRNESS_CASE = ROOT / "dv" / "tests" / "cases" / "top_fairness.json"
FAIRNESS_VERDICTS = ("sched", "frames", "counters", "share", "whole", "order", "idle", "rings")
TRACEBACK = ("Traceback (most recent call last):\n"
             '  File "hb_share_check.py", line 905, in main\n'
             "ZeroDivisionError: division by zero\n")


def header(stream, wseq, iterations=0, late=0, truncated=0):
    return (stream | wseq << 16 | iterations << 32 | late << sc.LATE_BIT
            | truncated << sc.TRUNC_BIT)


class Misses(unittest.TestCase):
    def test_truncated_or_late(self):
        self.assertFalse(sc.missed(sc.header_fields(header(1, 0, 12))))
        self.assertTrue(sc.missed(sc.header_fields(header(1, 0, 197, truncated=1))))
        self.assertTrue(sc.missed(sc.header_fields(header(1, 0, 12, late=1))))
        self.assertTrue(sc.missed(sc.header_fields(header(1, 0, 0, late=1, truncated=1))))

    def test_overloaded_stream_adds_no_entry(self):
        received = {
            0: [[header(0, w, 200, truncated=1)] for w in range(3)],
            3: [[header(3, 0, 5)], [header(3, 1, 198, truncated=1)]],
            7: [[header(7, 0, 9, late=1)], [header(7, 1, 4)]],
        }
        found = [(f["stream"], f["wseq"], f["iterations"])
                 for f in sc.nominal_misses(received, 0)]
        self.assertEqual(found, [(3, 1, 198), (7, 0, 9)])

    def test_timing_flags_left_out_of_the_comparison(self):
        word = header(2, 5, 40, late=1, truncated=1)
        self.assertEqual(word & sc.TIMING_MASK, header(2, 5, 40))


class ExactFrameCarry(unittest.TestCase):
    # two checks on three qubits, rounds 0 to 3 committed
    H = np.array([[1, 1, 0], [0, 1, 1]], dtype=np.uint8)
    EVENTS_0 = np.array([[1, 0, 1, 0], [0, 1, 1, 1]], dtype=np.uint8)
    DATA_1 = np.array([[0, 1, 0, 0], [1, 0, 0, 0], [0, 0, 0, 1]], dtype=np.uint8)
    MEAS_1 = np.array([[0, 0, 1, 0], [1, 0, 0, 0]], dtype=np.uint8)

    def run_check(self, first_legs):
        # window 0 leaves no correction; the fold of its events is carry [0, 1]
        folded = np.bitwise_xor.reduce(self.EVENTS_0, axis=1)
        events_1 = hb_gf2.correction_parity(self.H, self.DATA_1, self.MEAS_1, folded)
        frames = [SimpleNamespace(wseq=0, events=self.EVENTS_0),
                  SimpleNamespace(wseq=1, events=events_1)]
        cut = 1 << sc.TRUNC_BIT | 1 << 48 | first_legs << 40
        received = [[header(0, 0) | cut], [header(0, 1, 9) | 1 << 40]]
        decoded = {0: (np.zeros((3, 4), dtype=np.uint8), np.zeros((2, 4), dtype=np.uint8)),
                   1: (self.DATA_1, self.MEAS_1)}
        code_class = SimpleNamespace(n=3, m=2, code=SimpleNamespace(h=lambda: self.H))
        feed = SimpleNamespace(stream=0, code_class=code_class, frames=frames)

        def unpack(beats, n, m):
            return decoded[sc.header_fields(beats[0])["wseq"]]

        with mock.patch.object(sc.tv, "unpack_frame", unpack):
            return sc.check_exact_frames(feed, received)

    def test_fold_moves_the_carry(self):
        self.assertEqual(self.run_check(first_legs=0), ([], 1))

    def test_engine_frame_carries_its_round_3_flips(self):
        # the same zero frame from an engine leaves a zero carry, which does
        # not reproduce window 1's events
        problems, checked = self.run_check(first_legs=1)
        self.assertEqual(checked, 1)
        self.assertEqual(len(problems), 1)


def checker_output(failed=(), left_out=(), end=True):
    """What the checker prints for top_fairness, one line per verdict and the end line."""
    lines = [f"{'FAIL' if suffix in failed else 'PASS'} top_fairness_{suffix}: detail"
             for suffix in FAIRNESS_VERDICTS if suffix not in left_out]
    if end:
        lines.append(f"END top_fairness: {len(lines)} verdicts")
    return "\n".join(lines) + "\n"


class RunnerReading(unittest.TestCase):
    """The test runner's reading of the checker's output, on outputs written here."""

    def printed(self, code, text, known=None):
        with tempfile.TemporaryDirectory() as folder:
            build = Path(folder)
            trace = build / "top_fairness.trace"
            trace.write_text("")
            with mock.patch.object(run_tests, "run", return_value=(code, text)):
                results = run_tests.share_check(FAIRNESS_CASE, "top_fairness", build / "frames",
                                                trace, build / "sim.log", build)
        if known is None:
            known = run_tests.load_known_issues()
        lines = io.StringIO()
        with contextlib.redirect_stdout(lines):
            for result in results:
                run_tests.print_result(result, known)
        return results, lines.getvalue().splitlines()

    def assert_fails(self, code, text):
        results, lines = self.printed(code, text)
        self.assertTrue(any(line.startswith("FAIL ") for line in lines), lines)

        # still a failure with every name it gave listed as a known issue
        listed = {result.name: "listed" for result in results}
        _, listed_lines = self.printed(code, text, listed)
        self.assertTrue(any(line.startswith("FAIL ") for line in listed_lines), listed_lines)
        return lines

    def test_traceback_before_any_verdict(self):
        self.assert_fails(1, TRACEBACK)

    def test_traceback_after_the_share_miss(self):
        text = "".join(f"PASS top_fairness_{suffix}: detail\n"
                       for suffix in ("sched", "frames", "counters"))
        text += "FAIL top_fairness_share: detail\n" + TRACEBACK
        lines = self.assert_fails(1, text)
        self.assertTrue(any(line.startswith("KNOWN top_fairness_share: ") for line in lines),
                        lines)

    def test_missing_verdict(self):
        self.assert_fails(0, checker_output(left_out=("rings",)))
        self.assert_fails(1, checker_output(failed=("share",), left_out=("idle",)))

    def test_exit_that_no_verdict_explains(self):
        self.assert_fails(1, checker_output())
        self.assert_fails(0, checker_output(failed=("share",)))
        self.assert_fails(2, checker_output(failed=("share",)))

    def test_verdict_the_case_does_not_ask_for(self):
        self.assert_fails(0, checker_output() + "PASS top_fairness_overload: detail\n")
        self.assert_fails(0, checker_output() + "PASS top_fairness_sched: detail\n")

    def test_time_out(self):
        self.assert_fails(None, checker_output(left_out=("idle", "rings"), end=False))

    def test_clean_run(self):
        results, lines = self.printed(0, checker_output())
        self.assertEqual([result.name for result in results],
                         [f"top_fairness_{suffix}" for suffix in FAIRNESS_VERDICTS])
        self.assertTrue(all(line.startswith("PASS ") for line in lines), lines)

    def test_listed_share_miss_alone(self):
        results, lines = self.printed(1, checker_output(failed=("share",)))
        self.assertEqual(len(results), len(FAIRNESS_VERDICTS))
        self.assertEqual([line.split(":")[0] for line in lines if not line.startswith("PASS ")],
                         ["KNOWN top_fairness_share"])

    def test_asked_verdicts_are_the_ones_given(self):
        spec = json.loads(FAIRNESS_CASE.read_text())
        self.assertEqual(sc.verdicts_asked(spec), list(FAIRNESS_VERDICTS))

        # every key that asks for a verdict, against every verdict in the sources
        every = {"edf_edge": True, "fairness": {}, "weight_change": {"while_running": True},
                 "stop_check": {}, "guard_check": {}, "ring_max": 10, "overload": {}}
        given = set()
        for source in ("hb_share_check.py", "hb_top_guard.py"):
            text = (Path(__file__).resolve().parent / source).read_text()
            given |= set(re.findall(r'verdicts\.say\(\s*"(\w+)"', text))
        asked = sc.verdicts_asked(every)
        self.assertEqual(len(asked), len(set(asked)))
        self.assertEqual(set(asked), given)


if __name__ == "__main__":
    unittest.main()
