#!/usr/bin/env python3
"""Summary table of a make synth run, formed from the metrics of each flow run."""

import argparse
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
ENGINES = 4
CORNERS = (("slow", "max"), ("fast", "min"), ("fast", "max"), ("slow", "min"))


class MissingReport(Exception):
    pass


def read_metrics(path):
    if not path.is_file():
        raise MissingReport(f"{path} is missing")
    metrics = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        parts = line.split()
        if len(parts) != 3:
            raise MissingReport(f"{path}:{number}: cannot parse '{line}'")
        view, key, value = parts
        metrics.setdefault(view, {})[key] = value
    if metrics.get("all", {}).get("complete") != "1":
        raise MissingReport(f"{path} has no completion line")
    return metrics


def number(view, key, path):
    if key not in view:
        raise MissingReport(f"{path}: no {key}")
    try:
        return float(view[key])
    except ValueError as error:
        raise MissingReport(f"{path}: {key} is '{view[key]}'") from error


def block_figures(path, view_name):
    metrics = read_metrics(path)
    if view_name not in metrics:
        raise MissingReport(f"{path}: no view {view_name}")
    view = metrics[view_name]
    figures = {
        "cells": number(view, "standard_cells", path) + number(view, "buffer_cells", path),
        "area": number(view, "standard_area", path) + number(view, "buffer_area", path),
        "macros": number(view, "macro_cells", path),
        "macro_area": number(view, "macro_area", path),
    }
    for corner, delay in CORNERS:
        key = f"slack_{corner}_{delay}_clk"
        if view.get(key) == "none":
            raise MissingReport(f"{path}: no constrained path at {corner} {delay}")
        figures[f"{corner}_{delay}"] = number(view, key, path)
    if "synth" in metrics and view_name != "synth":
        synth = metrics["synth"]
        figures["synth_cells"] = (number(synth, "standard_cells", path)
                                  + number(synth, "buffer_cells", path))
    return figures


def slack_text(value):
    return f"{value:+.3f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=Path)
    parser.add_argument("--placed", default="", help="units that were placed, space separated")
    options = parser.parse_args()
    work = options.work.resolve()

    blocks = (
        ("hb_eng", ENGINES, work / "eng" / "reports" / PLATFORM / "hb_eng" / "base"),
        ("shared part of hb_top", 1, work / "shared" / "reports" / PLATFORM / "hb_top" / "shared"),
    )
    lines = []
    try:
        rows = []
        for name, copies, reports in blocks:
            rows.append((name, copies, block_figures(reports / "hb_metrics_synth.txt", "buffered")))
        placed = []
        for unit in options.placed.split():
            reports = work / unit / "reports" / PLATFORM / unit / "base"
            placed.append((unit, block_figures(reports / "hb_metrics_place.txt", "placed")))
    except MissingReport as error:
        sys.exit(f"synth: {error}")

    lines.append("Blocks after synthesis and repair_design without placement "
                 "(slow 1.08 V 125 C, fast 1.32 V -55 C, 80 MHz)")
    lines.append("")
    header = (f"{'block':<24}{'copies':>7}{'cells synth':>13}{'cells buffered':>16}"
              f"{'cell mm2':>10}{'macros':>8}{'macro mm2':>11}"
              f"{'setup slow':>12}{'hold fast':>11}{'setup fast':>12}{'hold slow':>11}")
    lines.append(header)
    total = {"cells": 0.0, "area": 0.0, "macros": 0.0, "macro_area": 0.0, "synth_cells": 0.0}
    for name, copies, figures in rows:
        lines.append(f"{name:<24}{copies:>7}{figures['synth_cells']:>13,.0f}{figures['cells']:>16,.0f}"
                     f"{figures['area'] / 1e6:>10.3f}{figures['macros']:>8.0f}"
                     f"{figures['macro_area'] / 1e6:>11.3f}"
                     f"{slack_text(figures['slow_max']):>12}{slack_text(figures['fast_min']):>11}"
                     f"{slack_text(figures['fast_max']):>12}{slack_text(figures['slow_min']):>11}")
        for key in total:
            total[key] += copies * figures[key]
    lines.append(f"{'hb_top, sum':<24}{'':>7}{total['synth_cells']:>13,.0f}{total['cells']:>16,.0f}"
                 f"{total['area'] / 1e6:>10.3f}{total['macros']:>8.0f}"
                 f"{total['macro_area'] / 1e6:>11.3f}")
    lines.append(f"hb_top total area {(total['area'] + total['macro_area']) / 1e6:.3f} mm2 "
                 f"(cells and macros, before placement)")
    lines.append("")

    if placed:
        lines.append("Units placed alone (global and detailed placement, flow buffering, "
                     "placement parasitics)")
        lines.append("")
        lines.append(f"{'unit':<24}{'cells':>10}{'cell mm2':>10}{'macros':>8}"
                     f"{'setup slow':>12}{'hold fast':>11}{'setup fast':>12}{'hold slow':>11}")
        for unit, figures in placed:
            lines.append(f"{unit:<24}{figures['cells']:>10,.0f}{figures['area'] / 1e6:>10.3f}"
                         f"{figures['macros']:>8.0f}"
                         f"{slack_text(figures['slow_max']):>12}{slack_text(figures['fast_min']):>11}"
                         f"{slack_text(figures['fast_max']):>12}{slack_text(figures['slow_min']):>11}")
    else:
        lines.append("No unit was placed.")

    text = "\n".join(lines) + "\n"
    (work / "summary.txt").write_text(text)
    print(text, end="")


if __name__ == "__main__":
    main()
