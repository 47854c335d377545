"""Self-tests of the sharing check's reading of a deadline miss."""

import sys
import unittest
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import hb_share_check as sc  # noqa: E402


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


if __name__ == "__main__":
    unittest.main()
