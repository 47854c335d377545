#!/usr/bin/env python3
"""Runner behind `make formal`: the SymbiYosys proofs and the random SVA runs."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
FORMAL = ROOT / "dv" / "formal"
SEEDS = ROOT / "dv" / "tests" / "cases" / "formal_sim.txt"
PROOF_TIMEOUT = 900
BUILD_TIMEOUT = 600
SIM_TIMEOUT = 300

# proofs: name, sby file, task
PROOFS = [
    ("ctab_check", "hb_ctab_check.sby", "prove"),
    ("ctab_read", "hb_ctab_read.sby", "prove"),
    ("sched_select", "hb_sched_select.sby", "prove"),
    ("cnu_node", "hb_cnu_node.sby", "prove"),
    ("prior_conv", "hb_prior_conv.sby", "prove"),
    ("cmt_arb", "hb_cmt_arb.sby", "prove"),
    ("cmt_arb_cover", "hb_cmt_arb.sby", "cover"),
    ("fifo_depth4", "hb_fifo.sby", "depth4"),
    ("fifo_depth3", "hb_fifo.sby", "depth3"),
    ("ing_code", "hb_ing_code.sby", "prove"),
    ("ing_parse", "hb_ing_parse.sby", "prove"),
    ("csr_enable", "hb_csr_enable.sby", "prove"),
    ("csr_enable_cover", "hb_csr_enable.sby", "cover"),
]

# random runs: harness, design files, include folders
SIMS = [
    ("hb_ctab_check", ["rtl/ctab/hb_ctab_check.v"], ["rtl/include"]),
    ("hb_ctab_read", ["rtl/ctab/hb_ctab_read.v"], ["rtl/include"]),
    ("hb_prior_conv", ["rtl/ctab/hb_prior_conv.v"], ["rtl/include", "rtl/ctab"]),
    ("hb_cnu_node", ["rtl/eng/hb_cnu_node.v"], ["rtl/include", "rtl/eng"]),
    ("hb_sched_select", ["rtl/top/hb_sched_select.v"], ["rtl/include", "dv/formal"]),
    ("hb_cmt_arb", ["rtl/top/hb_cmt_arb.v"], ["rtl/include"]),
    ("hb_fifo", ["rtl/lib/hb_fifo.v"], []),
    ("hb_ing_code", ["rtl/top/hb_ing_code.v"], ["rtl/include"]),
    ("hb_ing_parse", ["rtl/top/hb_ing_parse.v", "rtl/top/hb_ing_code.v"], ["rtl/include"]),
    ("hb_csr_enable", ["rtl/top/hb_csr.v", "rtl/top/hb_csr_axil.v", "rtl/top/hb_csr_counters.v",
                       "rtl/top/hb_csr_errlog.v", "rtl/top/hb_csr_errq.v"], ["rtl/include"]),
]


class Result:
    def __init__(self, name, kind, passed, detail, seconds):
        self.name = name
        self.kind = kind
        self.passed = passed
        self.detail = detail
        self.seconds = seconds


def run(command, cwd, log_path, timeout, env=None):
    """Runs a command with its output in a log file; returns (exit code or None, text)."""
    try:
        completed = subprocess.run(command, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, timeout=timeout, text=True,
                                   errors="replace", env=env)
        code, text = completed.returncode, completed.stdout
    except subprocess.TimeoutExpired as error:
        output = error.stdout or ""
        text = output if isinstance(output, str) else output.decode(errors="replace")
        code, text = None, text + f"\nTIMEOUT after {timeout} s\n"
    except OSError as error:
        code, text = 127, f"cannot run {command[0]}: {error}\n"
    log_path.parent.mkdir(parents=True, exist_ok=True)
    log_path.write_text(" ".join(str(part) for part in command) + "\n" + text)
    return code, text


def prove(name, sby_file, task, work):
    start = time.monotonic()
    folder = work / f"{name}"
    # one solver process per proof, so the job count bounds the cores in use
    env = dict(os.environ, TMPDIR="/tmp")
    code, text = run(["sby", "-f", "-j", "1", "-d", str(folder), sby_file, task], FORMAL,
                     work / "logs" / f"{name}.log", PROOF_TIMEOUT, env)
    seconds = time.monotonic() - start
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    if code is None:
        return Result(name, "proof", False, f"timed out after {PROOF_TIMEOUT} s", seconds)
    if not done:
        return Result(name, "proof", False, f"no verdict from sby (exit {code})", seconds)
    status = done[-1][0]
    summary = "; ".join(re.findall(r"summary: (engine_0 .*? returned .*)", text))
    covers = len(re.findall(r"reached cover statement", text))
    if covers:
        summary += f"; {covers} cover statements reached"
    if code == 0 and status == "PASS":
        return Result(name, "proof", True, summary or "PASS", seconds)
    failed = re.findall(r"(failed (?:assertion|cover statement)) \S+ at (\S+)", text)
    detail = status + (f", {failed[0][0]} at {failed[0][1]}" if failed else "")
    return Result(name, "proof", False, detail, seconds)


def read_seeds():
    seeds = {}
    if not SEEDS.exists():
        return seeds
    for number, line in enumerate(SEEDS.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split()
        if len(parts) != 3 or not parts[1].isdigit() or not parts[2].isdigit():
            sys.exit(f"{SEEDS.name}:{number}: expected a harness, a seed and a cycle count")
        seeds[parts[0]] = (int(parts[1]), int(parts[2]))
    return seeds


def simulate(harness, sources, includes, work, seeds):
    start = time.monotonic()
    name = f"{harness}_sim"
    if harness not in seeds:
        return Result(name, "sim", False, f"no seed for {harness} in {SEEDS.name}", 0.0)
    seed, cycles = seeds[harness]
    folder = work / "sim" / harness
    folder.mkdir(parents=True, exist_ok=True)
    top = f"{harness}_fv_tb"
    # The harness functions unroll into large C++ files, and an unoptimised
    # build of them takes a third of the time for a run that is still short.
    command = ["verilator", "--binary", "--assert", "--timing", "-Wno-fatal",
               "--timescale", "1ns/1ps", "-j", "1", "-Mdir", str(folder),
               "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
               "--top-module", top, "-o", top]
    command += [f"-I{ROOT / folder_name}" for folder_name in includes]
    command += [str(ROOT / source) for source in sources]
    command += [str(FORMAL / f"{harness}_fv.sv"), str(FORMAL / f"{top}.sv")]
    code, _ = run(command, ROOT, work / "logs" / f"{name}.build.log", BUILD_TIMEOUT)
    if code != 0:
        return Result(name, "sim", False, f"build failed (exit {code})",
                      time.monotonic() - start)
    code, text = run([str(folder / top), f"+seed={seed}", f"+cycles={cycles}"], ROOT,
                     work / "logs" / f"{name}.log", SIM_TIMEOUT)
    seconds = time.monotonic() - start
    summary = re.search(rf"^{top}: (.*)$", text, re.M)
    stopped = re.search(r"%(Error|Fatal): (.*)", text)
    if code == 0 and summary and not stopped:
        return Result(name, "sim", True, f"seed {seed}, {summary.group(1)}", seconds)
    if stopped:
        return Result(name, "sim", False, stopped.group(2).strip(), seconds)
    return Result(name, "sim", False, f"exit {code}, no summary line", seconds)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", help="run the proofs and runs whose name holds this text")
    options = parser.parse_args()

    work = (ROOT / options.build / "formal").resolve()
    work.mkdir(parents=True, exist_ok=True)
    results = []
    for tool in ("sby", "yosys", "yosys-smtbmc", "yosys-abc", "bitwuzla", "yices-smt2",
                 "verilator"):
        if shutil.which(tool) is None:
            results.append(Result(tool, "tool", False, "not installed", 0.0))

    seeds = read_seeds()
    started = time.monotonic()
    if not results:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
            futures = []
            for name, sby_file, task in PROOFS:
                if not options.only or options.only in name:
                    futures.append(pool.submit(prove, name, sby_file, task, work))
            for harness, sources, includes in SIMS:
                if not options.only or options.only in harness:
                    futures.append(pool.submit(simulate, harness, sources, includes, work,
                                               seeds))
            results += [future.result() for future in futures]
    elapsed = time.monotonic() - started
    if not results:
        results.append(Result(options.only or "formal", "none", False, "nothing selected", 0.0))

    lines = []
    for result in results:
        verdict = "PASS" if result.passed else "FAIL"
        lines.append(f"{verdict} {result.name} {result.seconds:.0f} s: {result.detail}")
    lines.append(f"formal: {sum(r.passed for r in results)} of {len(results)} passed "
                 f"in {elapsed:.0f} s with {options.jobs} jobs")
    (work / "results.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0 if all(result.passed for result in results) else 1


if __name__ == "__main__":
    sys.exit(main())
