#!/usr/bin/env python3
"""Test runner behind `make test`."""

import argparse
import concurrent.futures
import json
import os
import re
import subprocess
import sys
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CASES = ROOT / "dv" / "tests" / "cases"
KNOWN_ISSUES = ROOT / "dv" / "tests" / "known_issues.txt"
MODEL = ROOT / "dv" / "model"
DEFS = ROOT / "rtl" / "include" / "hb_defs.vh"
VECTOR_TIMEOUT = 600
SIM_TIMEOUT = 900
CHECK_TIMEOUT = 300
PERF_TIMEOUT = 6 * 3600

# model runs must leave no bytecode in the source tree
CHILD_ENV = dict(os.environ, PYTHONDONTWRITEBYTECODE="1")

# top cases that also run with rst_n asserted in mid-traffic
RESET_CASES = ("top_one_stream_288", "top_four_engines", "top_soft_streams")

# short accuracy runs on the engine testbench, on hard and on soft input;
# make perf runs the full ones
ACCURACY_CI_WINDOWS = 100
ACCURACY_SHORT_RUNS = {
    "accuracy_ci": [],
    "accuracy_soft_ci": ["--p", "0.03", "--separation", "3.76", "--no-hard"],
}

# A perf run whose nominal misses are compared window by window with those of
# another run of the same traffic. The deadline run is repeated with the
# overloaded stream's windows ending at once, and a miss of the deadline run
# that the repeat does not have is one that the overloaded stream adds.
PERF_BASELINES = {"overload_quiet": "overload"}

# make coverage: the folder that takes one coverage file per simulator run, and
# the files the runs are expected to write
COVERAGE_DIR = None
coverage_files = []
# coverage builds simulate more slowly, so their runs get longer time-outs
COVERAGE_TIMEOUT_FACTOR = 3

# cycles from a dispatch to the engine's start or resume, which the load
# checker asserts in every top-level test
LOAD_ALLOWANCE = 200

# load and restore cycle counts printed by the top-level testbench, by test
LOAD_FIGURES = {}


class Result:
    def __init__(self, name, passed, detail, log=None, may_be_known=True):
        self.name = name
        self.passed = passed
        self.detail = detail
        self.log = log
        self.may_be_known = may_be_known


def is_known(result, known):
    """A failure excused by the known-issues list. A checker that did not run is never excused."""
    return not result.passed and result.may_be_known and result.name in known


def seed_of(name):
    # fixed per test, so a failure replays with the same seed
    return zlib.crc32(name.encode()) % 100000 + 1


def run(command, log_path, timeout, cwd=ROOT):
    """Runs a command with its output in a log file; returns (exit code, text)."""
    if COVERAGE_DIR is not None:
        timeout *= COVERAGE_TIMEOUT_FACTOR
    try:
        completed = subprocess.run(command, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, timeout=timeout, text=True,
                                   errors="replace", env=CHILD_ENV)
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


def load_known_issues():
    known = {}
    if not KNOWN_ISSUES.exists():
        return known
    for number, line in enumerate(KNOWN_ISSUES.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) != 2:
            sys.exit(f"{KNOWN_ISSUES.name}:{number}: a known issue needs a test name and a reason")
        known[parts[0]] = parts[1]
    return known


def model_selftest(build):
    if not MODEL.is_dir():
        return Result("model_unittest", False, "dv/model is missing")
    code, text = run([sys.executable, "-m", "unittest", "discover", "dv/model"],
                     build / "logs" / "model_unittest.log", VECTOR_TIMEOUT)
    match = re.search(r"^Ran (\d+) tests?", text, re.M)
    count = int(match.group(1)) if match else 0
    if code == 0 and count > 0 and re.search(r"^OK", text, re.M):
        return Result("model_unittest", True, f"{count} tests")
    if count == 0:
        return Result("model_unittest", False, "no test ran")
    return Result("model_unittest", False, f"exit {code}, {count} tests")


def generate(case, build):
    try:
        kind = json.loads(case.read_text()).get("format", "evec")
    except (OSError, ValueError) as error:
        return None, Result(case.stem, False, f"unreadable case file: {error}")
    if kind not in ("evec", "tvec"):
        return None, Result(case.stem, False, f"unknown vector format {kind}")
    vector = build / "vectors" / f"{case.stem}.{kind}"
    vector.parent.mkdir(parents=True, exist_ok=True)
    code, _ = run([sys.executable, "dv/model/hb_vectors.py", str(case), "-o", str(vector)],
                  build / "logs" / f"{case.stem}.vectors.log", VECTOR_TIMEOUT)
    if code != 0 or not vector.exists() or vector.stat().st_size == 0:
        return None, Result(case.stem, False, f"vector generation failed (exit {code})",
                            build / "logs" / f"{case.stem}.vectors.log")
    return vector, None


def coverage_args(name):
    """Plusarg that names the run's coverage file, when coverage is collected."""
    if COVERAGE_DIR is None:
        return []
    path = COVERAGE_DIR / f"{name}.dat"
    if path.exists():
        path.unlink()
    coverage_files.append(path)
    return [f"+verilator+coverage+file+{path}"]


def parse_bench(text, expected_names, log):
    """Maps each expected case name to a Result from PASS/FAIL lines of a testbench."""
    verdicts = {}
    for line in text.splitlines():
        match = re.match(r"^(PASS|FAIL) (\S+?):? (.*)$", line) or re.match(r"^(PASS|FAIL) (\S+)$", line)
        if match:
            name = match.group(2).rstrip(":")
            detail = match.group(3) if match.lastindex >= 3 else ""
            if name in verdicts and verdicts[name].passed and match.group(1) == "FAIL":
                verdicts[name] = Result(name, False, detail, log)
            elif name not in verdicts:
                verdicts[name] = Result(name, match.group(1) == "PASS", detail, log)
    stopped = re.search(r"%Error: .*?Assertion failed in (\S+?):? ", text)
    missing = f"stopped by assertion {stopped.group(1)}" if stopped else \
        "no verdict from the testbench"
    return [verdicts.get(name) or Result(name, False, missing, log) for name in expected_names]


def engine_cases(vector):
    return [line.split()[1] for line in vector.read_text().splitlines()
            if line.startswith("CASE ") and len(line.split()) > 1]


def run_engine(binary, vector, build):
    names = engine_cases(vector)
    if not names:
        return [Result(vector.stem, False, "vector file holds no case")], []
    seed = seed_of(vector.stem)
    log = build / "logs" / f"{vector.stem}.sim.log"
    code, text = run([str(binary), f"+vec={vector}", "+verilator+rand+reset+2",
                      f"+verilator+seed+{seed}"] + coverage_args(vector.stem), log, SIM_TIMEOUT)
    results = parse_bench(text, names, log)
    if code not in (0, 1):
        results = [r if not r.passed else Result(r.name, False, f"simulator exit {code}", log)
                   for r in results]
    iteration_max = [int(m.group(1)) for m in re.finditer(r"^ITER_MAX \S+ (\d+)", text, re.M)]
    return results, iteration_max


def frames_check(case, frames, build):
    """The model's GF(2) check of the frames that the top testbench received."""
    name = f"{case.stem}_gf2"
    log = build / "logs" / f"{name}.log"
    if not frames.exists():
        return Result(name, False, "no received-frame file", log)
    code, text = run([sys.executable, "dv/model/hb_vectors.py", str(case), "--check-frames",
                      str(frames)], log, CHECK_TIMEOUT)
    match = re.search(r"^(\d+) converged frames checked, (\d+) problems", text, re.M)
    if code != 0 or not match:
        return Result(name, False, f"GF(2) check of received frames failed (exit {code})", log)
    if int(match.group(1)) == 0:
        print(f"note: {name} not counted, the scenario has no converged frame to check")
        return None
    return Result(name, True, f"{match.group(1)} converged frames reproduce their events")


def share_check(case, name, frames, trace, log, build):
    """Scheduler trace, timing-dependent frames, counters, shares and rings of a sharing run."""
    check_log = build / "logs" / f"{name}.share.log"
    if not trace.exists():
        return [share_check_failure(name, "no scheduler trace", check_log)]
    code, text = run([sys.executable, "dv/model/hb_share_check.py", str(case), "--name", name,
                      "--trace", str(trace), "--frames", str(frames), "--log", str(log)],
                     check_log, CHECK_TIMEOUT * 4)
    return share_results(case, name, code, text, check_log)


def share_check_failure(name, detail, log=None):
    # a name that no verdict takes, and one the known-issues list cannot excuse
    return Result(f"{name}_share_check", False, detail, log, may_be_known=False)


def share_verdicts(case, name):
    """Names of the verdicts that a sharing case asks of the checker."""
    sys.dont_write_bytecode = True
    if str(MODEL) not in sys.path:
        sys.path.insert(0, str(MODEL))
    import hb_share_check
    spec = json.loads(case.read_text())
    return [f"{name}_{suffix}" for suffix in hb_share_check.verdicts_asked(spec)]


def share_results(case, name, code, text, log):
    """The verdicts in the checker's output, and the checker's own failure when it did not
    run to its end, gave a verdict that the case does not ask for or left one out."""
    problems = []
    verdicts = {}
    failed = any(line.startswith("FAIL ") for line in text.splitlines())
    last = next((line.strip() for line in reversed(text.splitlines()) if line.strip()), "")
    if code is None:
        problems.append("timed out")
    elif not re.search(rf"^END {re.escape(name)}:", text, re.M):
        problems.append(f"stopped before its end with exit {code} (\"{last[:100]}\")")
    elif code != int(failed):
        given = "a failed verdict" if failed else "passing verdicts"
        problems.append(f"exit {code} after {given}")

    try:
        asked = share_verdicts(case, name)
    except Exception as error:
        asked = None
        problems.append(f"cannot tell the verdicts that the case asks for ({error})")

    for line in text.splitlines():
        if not line.startswith(("PASS ", "FAIL ")):
            continue
        match = re.match(r"^(PASS|FAIL) (\S+?): (.*)$", line)
        verdict = match.group(2) if match else None
        if verdict is None or (asked is not None and verdict not in asked):
            problems.append(f"unexpected line \"{line[:100]}\"")
        elif verdict in verdicts:
            problems.append(f"{verdict} given twice")
        else:
            verdicts[verdict] = Result(verdict, match.group(1) == "PASS", match.group(3), log)
    missing = [verdict[len(name) + 1:] for verdict in asked or [] if verdict not in verdicts]
    if missing:
        problems.append(f"no verdict for {', '.join(missing)}")

    results = list(verdicts.values())
    if problems:
        results.append(share_check_failure(name, "; ".join(problems), log))
    return results


def run_top(binary, case, vector, build, reset_test=False, timeout=SIM_TIMEOUT):
    name = vector.stem + ("_reset" if reset_test else "")
    seed = seed_of(name)
    log = build / "logs" / f"{name}.sim.log"
    frames = build / "frames" / f"{name}.frames"
    frames.parent.mkdir(parents=True, exist_ok=True)
    if frames.exists():
        frames.unlink()
    command = [str(binary), f"+vec={vector}", f"+name={name}", f"+frames={frames}",
               f"+seed={seed}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if reset_test:
        command.append("+reset_test")
    command += coverage_args(name)
    sharing = not reset_test and json.loads(case.read_text()).get("share_check", False)
    trace = build / "traces" / f"{name}.trace"
    if sharing:
        trace.parent.mkdir(parents=True, exist_ok=True)
        if trace.exists():
            trace.unlink()
        command.append(f"+sched_trace={trace}")
    code, text = run(command, log, timeout)
    result = parse_bench(text, [name], log)[0]
    if result.passed and code != 0:
        result = Result(name, False, f"simulator exit {code}", log)
    results = [result]
    if sharing:
        # the trace tells why a run failed, so it is read whenever the run finished
        if code is not None:
            results += share_check(case, name, frames, trace, log, build)
        else:
            results.append(share_check_failure(name, "not run, the simulation timed out"))
    elif result.passed and not reset_test:
        checked = frames_check(case, frames, build)
        if checked:
            results.append(checked)
    iteration_max = [int(m.group(1)) for m in re.finditer(r"^ITER_MAX \S+ (\d+)", text, re.M)]
    figures = {}
    for kind in ("load", "restore"):
        match = re.search(rf"^{re.escape(name)}: {kind} cycles from dispatch to \S+: (.*)$",
                          text, re.M)
        if match and match.group(1).strip() != "none":
            figures[kind] = [int(value) for value in match.group(1).split()]
    LOAD_FIGURES[name] = figures
    return results, iteration_max


def load_time(names):
    """The longest load and restore over the top-level tests that ran."""
    worst = {}
    for name in names:
        for kind, values in LOAD_FIGURES.get(name, {}).items():
            if values and max(values) > worst.get(kind, (0, ""))[0]:
                worst[kind] = (max(values), name)
    if "load" not in worst:
        return Result("top_load_time", False, "no load measured")
    text = ", ".join(f"longest {kind} {value} cycles in {name}"
                     for kind, (value, name) in sorted(worst.items()))
    passed = all(value <= LOAD_ALLOWANCE for value, _ in worst.values())
    print(f"make test: {text} (allowance {LOAD_ALLOWANCE})")
    return Result("top_load_time", passed, f"{text}, allowance {LOAD_ALLOWANCE}")


def accuracy_short(binary, build, name):
    log = build / "logs" / f"{name}.log"
    # The accuracy script starts the simulator itself, so under coverage it runs
    # in a folder of its own, where the simulator writes coverage.dat.
    cwd = ROOT
    if COVERAGE_DIR is not None:
        cwd = COVERAGE_DIR / name
        cwd.mkdir(parents=True, exist_ok=True)
        (cwd / "coverage.dat").unlink(missing_ok=True)
        coverage_files.append(cwd / "coverage.dat")
    code, text = run([sys.executable, str(MODEL / "hb_accuracy.py"), "--eng-bin",
                      str(Path(binary).resolve()), "--build", str(build / name),
                      "--jobs", "1", "--windows", str(ACCURACY_CI_WINDOWS), "--name", name]
                     + ACCURACY_SHORT_RUNS[name],
                     log, SIM_TIMEOUT, cwd)
    result = parse_bench(text, [name], log)[0]
    if result.passed and code != 0:
        result = Result(name, False, f"exit {code}", log)
    return [result], []


def iteration_budget():
    """The iteration budget of the shared header, so it is stated in one place."""
    match = re.search(r"HB_ITER_BUDGET\s*=\s*(\d+)", DEFS.read_text())
    if not match:
        sys.exit(f"{DEFS.name}: no HB_ITER_BUDGET")
    return int(match.group(1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--eng-bin", required=True)
    parser.add_argument("--top-bin", required=True)
    parser.add_argument("--only", help="run the cases whose file name contains this text")
    parser.add_argument("--perf", help="run the long case perf_<name> alone")
    parser.add_argument("--results", help="write every verdict to this JSON file")
    parser.add_argument("--coverage", help="write one coverage file per simulator run into "
                        "this folder, and their list into its runs.txt")
    options = parser.parse_args()

    build = (ROOT / options.build).resolve()
    if options.coverage:
        global COVERAGE_DIR
        COVERAGE_DIR = (ROOT / options.coverage).resolve()
        COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
    known = load_known_issues()
    if options.perf:
        return perf_run(options.perf, build, Path(options.top_bin), known)
    results = [model_selftest(build)]
    print_result(results[0], known)

    cases = sorted(CASES.glob("*.json")) if CASES.is_dir() else []
    if options.only:
        cases = [case for case in cases if options.only in case.name]
    runnable = [case for case in cases if case.stem.startswith(("eng_", "top_"))]
    for case in cases:
        if case not in runnable and not case.stem.startswith("perf_"):
            print(f"note: {case.name} is neither an eng_ nor a top_ case and is not run")
    if not runnable:
        results.append(Result("cases", False, "no case in dv/tests/cases"))
        print_result(results[-1], known)

    engine_max = []
    top_max = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        generated = list(pool.map(lambda case: generate(case, build), runnable))
        jobs = []
        for case, (vector, failure) in zip(runnable, generated):
            if failure:
                results.append(failure)
                print_result(failure, known)
            elif vector.suffix == ".evec":
                jobs.append(("eng", pool.submit(run_engine, Path(options.eng_bin), vector, build)))
            else:
                jobs.append(("top", pool.submit(run_top, Path(options.top_bin), case, vector,
                                                build)))
                if vector.stem in RESET_CASES:
                    jobs.append(("top", pool.submit(run_top, Path(options.top_bin), case, vector,
                                                    build, True)))
        for name in ACCURACY_SHORT_RUNS:
            if not options.only or options.only in name:
                jobs.append(("acc", pool.submit(accuracy_short, Path(options.eng_bin), build,
                                                name)))
        if not any(case.stem in RESET_CASES for case in runnable) and not options.only:
            results.append(Result("top_reset_mid_traffic", False,
                                  f"none of {', '.join(RESET_CASES)} is in dv/tests/cases"))
            print_result(results[-1], known)
        for bench, job in jobs:
            bench_results, iteration_max = job.result()
            (engine_max if bench == "eng" else top_max).extend(iteration_max)
            for result in bench_results:
                results.append(result)
                print_result(result, known)

    # iteration-time target, measured at full size by both testbenches
    budget = iteration_budget()
    benches_run = {bench for bench, _ in jobs}
    for label, values in (("engine", engine_max), ("top", top_max)):
        if options.only and label[:3] not in benches_run:
            continue
        name = f"{label}_iteration_time"
        measured = [value for value in values if value > 0]
        if not measured:
            result = Result(name, False, "no iteration interval measured")
        else:
            worst = max(measured)
            print(f"make test: maximum cycles per iteration in the {label} testbench: {worst} "
                  f"(budget {budget})")
            result = Result(name, worst <= budget, f"{worst} cycles, budget {budget}")
        results.append(result)
        print_result(result, known)

    if "top" in benches_run:
        result = load_time(sorted(LOAD_FIGURES))
        results.append(result)
        print_result(result, known)

    if COVERAGE_DIR is not None:
        (COVERAGE_DIR / "runs.txt").write_text(
            "".join(f"{path.relative_to(COVERAGE_DIR)}\n" for path in sorted(coverage_files)))

    if options.results:
        Path(options.results).write_text(json.dumps(
            {r.name: {"passed": r.passed, "detail": r.detail} for r in results}, indent=1) + "\n")

    passed = sum(1 for r in results if r.passed)
    failed = sum(1 for r in results if not r.passed and not is_known(r, known))
    known_failing = sum(1 for r in results if is_known(r, known))
    if known_failing:
        print(f"{known_failing} known issues, not counted as failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def perf_run(name, build, binary, known):
    """One long run of make perf, with its own verdicts."""
    case = CASES / f"perf_{name}.json"
    if not case.exists():
        print(f"FAIL perf_{name}: {case.relative_to(ROOT)} is missing")
        return 1
    vector, failure = generate(case, build)
    results = [failure] if failure else run_top(binary, case, vector, build,
                                                timeout=PERF_TIMEOUT)[0]
    for result in results:
        print_result(result, known)
    check_log = build / "logs" / f"perf_{name}.share.log"
    if check_log.exists():
        print(check_log.read_text(), end="")
    if name in PERF_BASELINES:
        results.append(perf_compare(name, PERF_BASELINES[name], case, build, binary))
        print_result(results[-1], known)
    failed = sum(1 for r in results if not r.passed and not is_known(r, known))
    print(f"{sum(1 for r in results if r.passed)} passed, {failed} failed")
    return 1 if failed else 0


def perf_compare(name, baseline, case, build, binary):
    """Nominal misses of a perf run beside those of its baseline run, window by window."""
    sys.dont_write_bytecode = True
    sys.path.insert(0, str(MODEL))
    import hb_share_check as share
    import hb_top_vectors as vectors

    verdict = f"perf_{baseline}_added"
    overloaded = json.loads(case.read_text())["overload"]["stream"]
    received = {}
    for run_name in (baseline, name):
        frames = build / "frames" / f"perf_{run_name}.frames"
        target = f"make perf-{run_name.replace('_', '-')}"
        if not frames.exists():
            return Result(verdict, False, f"no frames of perf_{run_name}, run {target} first")
        if frames.stat().st_mtime < binary.stat().st_mtime:
            return Result(verdict, False, f"the frames of perf_{run_name} are older than "
                          f"{binary.name}, run {target} again")
        received[run_name] = vectors.read_frames(frames)
    counts = {run_name: {s: len(f) for s, f in frames.items() if s != overloaded}
              for run_name, frames in received.items()}
    if counts[baseline] != counts[name]:
        return Result(verdict, False, f"the runs committed different numbers of nominal "
                      f"frames: {counts[baseline]} and {counts[name]}")

    misses = {run_name: {(f["stream"], f["wseq"]): f
                         for f in share.nominal_misses(frames, overloaded)}
              for run_name, frames in received.items()}
    loaded, quiet = misses[baseline], misses[name]

    def entry(fields):
        if fields is None:
            return "-"
        kind = " and ".join(k for k in ("truncated", "late") if fields[k])
        return f"{fields['iterations']} iterations, {kind}"

    print(f"nominal misses, perf_{baseline} (stream {overloaded} overloaded) against "
          f"perf_{name} (its windows ending at once):")
    for key in sorted(set(loaded) | set(quiet)):
        where = ("both" if key in loaded and key in quiet
                 else "overloaded only" if key in loaded else "quiet only")
        print(f"  stream {key[0]} window {key[1]}: {entry(loaded.get(key))} | "
              f"{entry(quiet.get(key))} | {where}")
    added = sorted(set(loaded) - set(quiet))
    both = set(loaded) & set(quiet)
    detail = (f"{len(loaded)} nominal misses with stream {overloaded} overloaded, "
              f"{len(quiet)} with its windows ending at once, {len(both)} in both, "
              f"{len(added)} added by the overloaded stream"
              + (f" ({', '.join(f'stream {s} window {w}' for s, w in added)})" if added else "")
              + f", {len(set(quiet) - set(loaded))} only with it quiet")
    return Result(verdict, not added, detail)


def print_result(result, known):
    log = f" [{result.log.relative_to(ROOT) if result.log and result.log.is_relative_to(ROOT) else result.log}]" \
        if result.log and not result.passed else ""
    if result.passed:
        note = " (listed as a known issue, but passes)" if result.name in known else ""
        print(f"PASS {result.name}: {result.detail}{note}", flush=True)
    elif is_known(result, known):
        print(f"KNOWN {result.name}: {result.detail}{log} ({known[result.name]})", flush=True)
    else:
        note = " (listed as a known issue, which does not excuse a checker that did not run)" \
            if result.name in known else ""
        print(f"FAIL {result.name}: {result.detail}{log}{note}", flush=True)


if __name__ == "__main__":
    sys.exit(main())
