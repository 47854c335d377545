"""Self-tests of the sharing check: deadline misses, the GF(2) carry and the asked verdicts."""

import json
import re
import sys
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
FAIRNESS_CASE = ROOT / "dv" / "tests" / "cases" / "top_fairness.json"
FAIRNESS_VERDICTS = ("sched", "frames", "counters", "share", "whole", "order", "idle", "rings")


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


class AskedVerdicts(unittest.TestCase):
    """The verdicts that the checker asks of a case."""

    def test_asked_verdicts_are_the_ones_given(self):
        spec = json.loads(FAIRNESS_CASE.read_text())
        self.assertEqual(sc.verdicts_asked(spec), list(FAIRNESS_VERDICTS))

        # every key that asks for a verdict, against every verdict in the sources
        every = {"edf_edge": True, "fairness": {}, "weight_change": {"while_running": True},
                 "stop_check": {}, "guard_check": {}, "offer_check": {}, "resume_first": True,
                 "ring_max": 10, "overload": {}}
        given = set()
        for source in ("hb_share_check.py", "hb_top_guard.py"):
            text = (Path(__file__).resolve().parent / source).read_text()
            given |= set(re.findall(r'verdicts\.say\(\s*"(\w+)"', text))
        asked = sc.verdicts_asked(every)
        self.assertEqual(len(asked), len(set(asked)))
        self.assertEqual(set(asked), given)


if __name__ == "__main__":
    unittest.main()
