#!/usr/bin/env python3
"""Writes the port toggle cover points of one RTL module for make coverage."""

# Verilator's toggle coverage instruments every signal and makes the top-level
# build several times larger, so we count port toggles only. Each port gets a
# bound module hb_port_cov_<module>_<port> with rise_<bit> and fall_<bit> points.

import argparse
import re
import sys
from pathlib import Path


def ports_of(path):
    """(name, width) of every port of the module in path, widths written as [msb:0]."""
    header = re.search(r"\bmodule\s+\w+\s*(?:#\s*\(.*?\)\s*)?\((.*?)\);", path.read_text(), re.S)
    if not header:
        sys.exit(f"gen_port_cov: no port list in {path}")
    body = re.sub(r"//[^\n]*|/\*.*?\*/", "", header.group(1), flags=re.S)
    ports = []
    for declaration in filter(str.strip, body.split(",")):
        match = re.fullmatch(r"\s*(?:input|output|inout)\s+(?:wire|reg|logic)?\s*"
                             r"(?:\[\s*(\d+)\s*:\s*0\s*\])?\s*(\w+)\s*", declaration)
        if not match:
            sys.exit(f"gen_port_cov: {path}: cannot read the width of port '{declaration.strip()}'")
        ports.append((match.group(2), int(match.group(1) or 0) + 1))
    return ports


def cover_module(module, port, width):
    name = f"hb_port_cov_{module}_{port}"
    range_ = f"[{width - 1}:0] " if width > 1 else ""
    lines = [
        f"module {name} (",
        "    input logic clk,",
        f"    input logic {range_}value",
        ");",
        "",
        "  logic started;",
        f"  logic {range_}last;",
        f"  logic {range_}rose;",
        f"  logic {range_}fell;",
        "",
        "  initial begin",
        "    started = 1'b0;",
        "    rose = '0;",
        "    fell = '0;",
        "  end",
        "",
        "  // both clock edges, so that the clock port toggles too",
        "  always @(clk) begin",
        "    if (started) begin",
        "      rose |= value & ~last;",
        "      fell |= ~value & last;",
        "    end",
        "    last = value;",
        "    started = 1'b1;",
        "  end",
        "",
        "  final begin",
    ]
    for bit in range(width):
        select = f"[{bit}]" if width > 1 else ""
        lines.append(f"    rise_{bit} : cover (rose{select});")
        lines.append(f"    fall_{bit} : cover (fell{select});")
    lines += [
        "  end",
        "",
        "endmodule",
        "",
        f"bind {module} {name} u_port_cov_{port} (",
        "    .clk  (clk),",
        f"    .value({port})",
        ");",
        "",
    ]
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rtl", type=Path, help="RTL file of the module")
    parser.add_argument("out", type=Path, help="SystemVerilog file to write")
    options = parser.parse_args()

    module = options.rtl.stem
    ports = ports_of(options.rtl)
    if "clk" not in [name for name, _ in ports]:
        sys.exit(f"gen_port_cov: {module} has no clk port to sample with")
    lines = [f"// Port toggle cover points of {module}, written by dv/cov/gen_port_cov.py", ""]
    for port, width in ports:
        lines += cover_module(module, port, width)
    options.out.parent.mkdir(parents=True, exist_ok=True)
    options.out.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
