"""Self-tests of the host's register model: INPUT_MODE and the SOFT_PRIOR tables."""

import unittest

import hb_stream as hs
import hb_top_vectors as tv


class InputModeTest(unittest.TestCase):
    def test_disabled_streams_take_any_value(self):
        mode = tv.InputMode()
        self.assertEqual(mode.write(0xFFFF, 0), (tv.RESP_OKAY, None))
        self.assertEqual(mode.bits, 0xFFFF)
        self.assertEqual(mode.write(0x0000, 0), (tv.RESP_OKAY, None))
        self.assertEqual(mode.bits, 0)

    def test_enabled_stream_bit_is_kept(self):
        # only stream 3 enabled, mode 0: 0x00F0 is taken, 0x00F8 refused whole
        mode = tv.InputMode()
        self.assertEqual(mode.write(0x00F0, 0x0008), (tv.RESP_OKAY, None))
        refused = (tv.RESP_SLVERR, (hs.ERR_MODE_REFUSED, 0, 0x0024))
        self.assertEqual(mode.write(0x00F8, 0x0008), refused)
        self.assertEqual(mode.bits, 0x00F0)
        # clearing the bit of an enabled soft stream is refused as well
        mode.bits = 0x0008
        self.assertEqual(mode.write(0x0000, 0x0008), refused)
        self.assertEqual(mode.bits, 0x0008)

    def test_high_bits_are_bad_value(self):
        mode = tv.InputMode()
        self.assertEqual(mode.write(0x0001_0000, 0),
                         (tv.RESP_SLVERR, (hs.ERR_BAD_VALUE, 0, 0x0024)))
        self.assertEqual(mode.bits, 0)


class SoftPriorTest(unittest.TestCase):
    def test_addresses(self):
        self.assertEqual(tv.soft_prior_reg(0, 0), 0x0A00)
        self.assertEqual(tv.soft_prior_reg(3, 15), 0x0AFC)

    def test_conversion_and_refusals(self):
        tables = tv.ClassTables()
        self.assertEqual(tables.soft_table(1, shadow=True), [0] * 16)
        # 0.5 is the zero prior, 0 and -0 pin +infinity, 1 pins -infinity,
        # and 0.45 gives round(4 ln(0.55 / 0.45)) = 1
        for bits, prior in ((0x3F000000, 0x000), (0x00000000, 0x100), (0x80000000, 0x100),
                            (0x3F800000, 0x140), (0x3EE66666, 0x081)):
            self.assertEqual(tables.soft_write(1, 4, bits), (tv.RESP_OKAY, None))
            self.assertEqual(tables.soft_table(1, shadow=True)[4], prior)
        for bits in (0x7FC00000, 0xBF800000, 0x3F800001, 0x7F800000):
            self.assertEqual(tables.soft_write(1, 4, bits),
                             (tv.RESP_SLVERR, (hs.ERR_PRIOR_INVALID, 0, 0x0A50)))
        self.assertEqual(tables.soft_table(1, shadow=True)[4], 0x081)

    def test_copies_and_busy(self):
        tables = tv.ClassTables()
        tables.soft_write(2, 0, 0x3F800000)
        # the commit makes the written copy active and shows the other one
        tables.active_index[2] ^= 1
        self.assertEqual(tables.soft_table(2)[0], 0x140)
        self.assertEqual(tables.soft_table(2, shadow=True)[0], 0)
        # a window on the active copy, then a commit: its copy is the shadow
        tables.hold(9, 2)
        tables.active_index[2] ^= 1
        self.assertEqual(tables.soft_write(2, 0, 0x3F000000),
                         (tv.RESP_SLVERR, (hs.ERR_COPY_BUSY, 0, 0x0A80)))
        self.assertEqual(tables.soft_table(2, shadow=True)[0], 0x140)
        tables.release(9)
        self.assertEqual(tables.soft_write(2, 0, 0x3F000000), (tv.RESP_OKAY, None))


if __name__ == "__main__":
    unittest.main()
