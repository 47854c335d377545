#!/usr/bin/env python3
"""Summary table of a make pnr run, formed from the flow's reports of each block."""

import argparse
import sys
from pathlib import Path

from summarize import MissingReport, number, read_metrics

PLATFORM = "ihp-sg13g2"
CORNERS = (("slow", "max"), ("fast", "max"), ("slow", "min"), ("fast", "min"))
CHECKS = {
    ("clk", "max"): "setup",
    ("clk", "min"): "hold",
    ("asynchronous", "max"): "reset recovery",
    ("asynchronous", "min"): "reset removal",
}


def drc_count(path):
    if not path.is_file():
        raise MissingReport(f"{path} is missing")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def block_figures(reports, results):
    gds = results / "6_final.gds"
    if not gds.is_file() or gds.stat().st_size == 0:
        raise MissingReport(f"{gds} is missing or empty")
    path = reports / "hb_metrics_route.txt"
    metrics = read_metrics(path)
    if "routed" not in metrics:
        raise MissingReport(f"{path}: no routed view")
    view = metrics["routed"]
    figures = {
        "cells": number(view, "standard_cells", path) + number(view, "buffer_cells", path),
        "area": number(view, "standard_area", path) + number(view, "buffer_area", path),
        "macros": number(view, "macro_cells", path),
        "macro_area": number(view, "macro_area", path),
        "utilization": number(view, "utilization", path),
        "unrouted": number(view, "unrouted_nets", path),
        "antenna": number(view, "antenna_nets", path),
        "grid_open": number(view, "grid_VDD_open", path) + number(view, "grid_VSS_open", path),
        "power_slow": number(view, "power_slow_mw", path),
        "power_fast": number(view, "power_fast_mw", path),
        "drc": drc_count(reports / "5_route_drc.rpt"),
    }
    figures.update(slack_figures(view, path))
    return figures


# Every block has flops with an asynchronous reset, so a missing recovery or
# removal figure is a failed check rather than a design without one.
def slack_figures(view, path):
    figures = {}
    for corner, delay in CORNERS:
        for group in ("clk", "asynchronous"):
            key = f"slack_{corner}_{delay}_{group}"
            if view.get(key) == "none":
                raise MissingReport(f"{path}: no constrained path in {group} at {corner} {delay}")
            figures[f"{corner}_{delay}_{group}"] = number(view, key, path)
    return figures


# views written as the flow passes a stage, latest first
STAGE_TITLES = {
    "grt": "global routing and its repair (global route parasitics)",
    "cts": "clock tree synthesis and hold repair (placement parasitics)",
}


def stage_figures(reports):
    """Figures of the latest stage view of a block that has no routed view."""
    for stage in STAGE_TITLES:
        path = reports / f"hb_metrics_{stage}.txt"
        if not path.is_file():
            continue
        metrics = read_metrics(path)
        view = metrics.get(stage)
        if view is None:
            raise MissingReport(f"{path}: no {stage} view")
        figures = {
            "cells": number(view, "standard_cells", path) + number(view, "buffer_cells", path),
            "area": number(view, "standard_area", path) + number(view, "buffer_area", path),
            "macros": number(view, "macro_cells", path),
            "macro_area": number(view, "macro_area", path),
            "power_slow": number(view, "power_slow_mw", path),
            "power_fast": number(view, "power_fast_mw", path),
        }
        figures.update(slack_figures(view, path))
        return stage, figures
    return None


def worst(figures, corner, delay):
    values = [value for key, value in figures.items() if key.startswith(f"{corner}_{delay}_")]
    return min(values)


def misses(figures):
    found = []
    for corner, delay in CORNERS:
        for group in ("clk", "asynchronous"):
            if figures[f"{corner}_{delay}_{group}"] < 0.0:
                found.append(f"negative {CHECKS[group, delay]} slack at {corner}")
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']:.0f} unrouted nets")
    if figures["drc"]:
        found.append(f"{figures['drc']} router DRC violations")
    if figures["antenna"]:
        found.append(f"{figures['antenna']:.0f} nets with antenna violations")
    if figures["grid_open"]:
        found.append("open power grid nodes")
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=Path)
    parser.add_argument("blocks", nargs="+")
    options = parser.parse_args()
    work = options.work.resolve()

    rows = []
    unfinished = []
    for block in options.blocks:
        reports = work / block / "reports" / PLATFORM / block / "base"
        results = work / block / "results" / PLATFORM / block / "base"
        try:
            rows.append((block, block_figures(reports, results)))
        except MissingReport as error:
            try:
                unfinished.append((block, str(error), stage_figures(reports)))
            except MissingReport as stage_error:
                sys.exit(f"pnr: {stage_error}")

    lines = ["Blocks after routing (propagated clock, extracted parasitics, "
             "slow 1.08 V 125 C, fast 1.32 V with cells at -40 C and SRAM at -55 C, 80 MHz), "
             "slack in ns, "
             "reset recovery and removal included", ""]
    lines.append(f"{'block':<12}{'cells':>9}{'cell mm2':>10}{'macros':>8}{'macro mm2':>11}"
                 f"{'util %':>8}{'setup slow':>12}{'setup fast':>12}{'hold slow':>11}"
                 f"{'hold fast':>11}{'DRC':>6}{'antenna':>9}{'unrouted':>10}"
                 f"{'mW slow':>9}{'mW fast':>9}")
    failures = []
    for block, figures in rows:
        lines.append(f"{block:<12}{figures['cells']:>9,.0f}{figures['area'] / 1e6:>10.3f}"
                     f"{figures['macros']:>8.0f}{figures['macro_area'] / 1e6:>11.3f}"
                     f"{figures['utilization']:>8.1f}"
                     f"{worst(figures, 'slow', 'max'):>+12.3f}{worst(figures, 'fast', 'max'):>+12.3f}"
                     f"{worst(figures, 'slow', 'min'):>+11.3f}{worst(figures, 'fast', 'min'):>+11.3f}"
                     f"{figures['drc']:>6}{figures['antenna']:>9.0f}{figures['unrouted']:>10.0f}"
                     f"{figures['power_slow']:>9.2f}{figures['power_fast']:>9.2f}")
        failures += [f"{block}: {miss}" for miss in misses(figures)]
    lines.append("")
    if not failures and not unfinished:
        lines.append("Every block is routed with no unrouted net, no router DRC or antenna "
                     "violation, a connected power grid and no negative slack.")
    lines += failures

    # A block that did not finish routing fails, with its last timing view.
    for block, reason, staged in unfinished:
        lines.append(f"{block}: not routed ({reason})")
        failures.append(f"{block}: not routed")
        if staged is None:
            lines.append(f"{block}: no timing view after clock tree synthesis either")
            continue
        stage, figures = staged
        lines.append(f"{block}: after {STAGE_TITLES[stage]}, {figures['cells']:,.0f} cells in "
                     f"{figures['area'] / 1e6:.3f} mm2, {figures['macros']:.0f} macros in "
                     f"{figures['macro_area'] / 1e6:.3f} mm2, setup slack "
                     f"{worst(figures, 'slow', 'max'):+.3f} / {worst(figures, 'fast', 'max'):+.3f} ns, "
                     f"hold slack {worst(figures, 'slow', 'min'):+.3f} / "
                     f"{worst(figures, 'fast', 'min'):+.3f} ns (slow / fast), power "
                     f"{figures['power_slow']:.2f} / {figures['power_fast']:.2f} mW")

    text = "\n".join(lines) + "\n"
    (work / "summary.txt").write_text(text)
    print(text, end="")
    if failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
