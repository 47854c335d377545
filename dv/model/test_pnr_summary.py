"""Self-tests of the routed layout summary on report files written here."""

import os
import subprocess
import sys
import tempfile
import unittest
from pathlib import Path

SUMMARY = Path(__file__).resolve().parents[2] / "syn" / "summarize_pnr.py"
BLOCK = "hb_block"
CORNERS = (("slow", "max"), ("fast", "max"), ("slow", "min"), ("fast", "min"))
GROUPS = ("clk", "asynchronous")
CHECKS = {
    ("clk", "max"): "setup",
    ("clk", "min"): "hold",
    ("asynchronous", "max"): "reset recovery",
    ("asynchronous", "min"): "reset removal",
}

DRC_VIOLATION = """violation type: Short
\tsrcs: net_a net_b
\tbbox = ( 10.2, 20.4 ) - ( 10.4, 20.6 ) on Layer Metal2
"""


def clean_view():
    view = {
        "standard_cells": "1200",
        "buffer_cells": "150",
        "standard_area": "14000.0",
        "buffer_area": "900.0",
        "macro_cells": "0",
        "macro_area": "0.0",
        "utilization": "24.50",
        "unrouted_nets": "0",
        "antenna_nets": "0",
        "grid_VDD_open": "0",
        "grid_VSS_open": "0",
        "power_slow_mw": "1.2500",
        "power_fast_mw": "2.0000",
    }
    for corner, delay in CORNERS:
        for group in GROUPS:
            view[f"slack_{corner}_{delay}_{group}"] = "0.250"
    return view


class RoutedSummary(unittest.TestCase):
    def setUp(self):
        self.folder = tempfile.TemporaryDirectory()
        self.work = Path(self.folder.name)
        self.reports = self.work / BLOCK / "reports" / "ihp-sg13g2" / BLOCK / "base"
        self.results = self.work / BLOCK / "results" / "ihp-sg13g2" / BLOCK / "base"
        self.reports.mkdir(parents=True)
        self.results.mkdir(parents=True)

    def tearDown(self):
        self.folder.cleanup()

    def write_block(self, view, drc="", gds=b"gds"):
        lines = [f"routed {key} {value}" for key, value in view.items()]
        lines.append("all complete 1")
        (self.reports / "hb_metrics_route.txt").write_text("\n".join(lines) + "\n")
        if drc is not None:
            (self.reports / "5_route_drc.rpt").write_text(drc)
        if gds is not None:
            (self.results / "6_final.gds").write_bytes(gds)

    def summarize(self):
        environment = dict(os.environ, PYTHONDONTWRITEBYTECODE="1")
        done = subprocess.run([sys.executable, str(SUMMARY), str(self.work), BLOCK],
                              capture_output=True, text=True, env=environment, timeout=60)
        return done.returncode, done.stdout + done.stderr

    def assert_fails(self, reason):
        code, text = self.summarize()
        self.assertNotEqual(code, 0, text)
        self.assertIn(reason, text)
        self.assertNotIn("Every block is routed", text)

    def test_clean_block_passes(self):
        self.write_block(clean_view())
        code, text = self.summarize()
        self.assertEqual(code, 0, text)
        self.assertIn("Every block is routed", text)

    def test_antenna_violation_fails(self):
        view = clean_view()
        view["antenna_nets"] = "2"
        self.write_block(view)
        self.assert_fails(f"{BLOCK}: 2 nets with antenna violations")

    def test_each_negative_slack_fails(self):
        for corner, delay in CORNERS:
            for group in GROUPS:
                with self.subTest(corner=corner, delay=delay, group=group):
                    view = clean_view()
                    view[f"slack_{corner}_{delay}_{group}"] = "-0.004"
                    self.write_block(view)
                    self.assert_fails(f"{BLOCK}: negative {CHECKS[group, delay]} slack at {corner}")

    def test_each_missing_slack_fails(self):
        for corner, delay in CORNERS:
            for group in GROUPS:
                with self.subTest(corner=corner, delay=delay, group=group):
                    view = clean_view()
                    del view[f"slack_{corner}_{delay}_{group}"]
                    self.write_block(view)
                    self.assert_fails(f"no slack_{corner}_{delay}_{group}")

    def test_each_unconstrained_group_fails(self):
        for corner, delay in CORNERS:
            for group in GROUPS:
                with self.subTest(corner=corner, delay=delay, group=group):
                    view = clean_view()
                    view[f"slack_{corner}_{delay}_{group}"] = "none"
                    self.write_block(view)
                    self.assert_fails(f"no constrained path in {group} at {corner} {delay}")

    def test_router_drc_fails(self):
        self.write_block(clean_view(), drc=DRC_VIOLATION * 3)
        self.assert_fails(f"{BLOCK}: 3 router DRC violations")

    def test_unrouted_net_fails(self):
        view = clean_view()
        view["unrouted_nets"] = "1"
        self.write_block(view)
        self.assert_fails(f"{BLOCK}: 1 unrouted nets")

    def test_open_power_grid_fails(self):
        for net in ("VDD", "VSS"):
            with self.subTest(net=net):
                view = clean_view()
                view[f"grid_{net}_open"] = "1"
                self.write_block(view)
                self.assert_fails(f"{BLOCK}: open power grid nodes")

    def test_missing_drc_report_fails(self):
        self.write_block(clean_view(), drc=None)
        self.assert_fails("5_route_drc.rpt is missing")

    def test_missing_or_empty_gds_fails(self):
        self.write_block(clean_view(), gds=None)
        self.assert_fails("6_final.gds is missing or empty")
        self.write_block(clean_view(), gds=b"")
        self.assert_fails("6_final.gds is missing or empty")

    def test_missing_routed_metrics_fail(self):
        self.write_block(clean_view())
        (self.reports / "hb_metrics_route.txt").unlink()
        self.assert_fails(f"{BLOCK}: not routed")

    def test_each_sign_off_figure_must_be_present(self):
        for key in ("unrouted_nets", "antenna_nets", "grid_VDD_open", "grid_VSS_open"):
            with self.subTest(key=key):
                view = clean_view()
                del view[key]
                self.write_block(view)
                self.assert_fails(f"no {key}")

    def test_unparsed_lines_fail(self):
        view = clean_view()
        view["antenna_nets"] = ""
        self.write_block(view)
        self.assert_fails("cannot parse 'routed antenna_nets '")
        view["antenna_nets"] = "some"
        self.write_block(view)
        self.assert_fails("antenna_nets is 'some'")

    def test_incomplete_metrics_fail(self):
        self.write_block(clean_view())
        path = self.reports / "hb_metrics_route.txt"
        path.write_text(path.read_text().replace("all complete 1\n", ""))
        self.assert_fails("has no completion line")


if __name__ == "__main__":
    unittest.main()
