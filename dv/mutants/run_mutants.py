#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs its test."""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "formal"))
import draw  # noqa: E402
import run_formal  # noqa: E402
import run_tests  # noqa: E402

# what a copy needs to build a testbench
COPIED = ("Makefile", "rtl", "dv/tb", "dv/sva", "dv/lint")
WAIVER_LIMIT = 2
# k-induction depth of the miter harnesses, whose supporting invariants close it
MITER_DEPTH = 4
BUILD_TIMEOUT = 3600

# Mutant copies build without Verilator's DFG optimizer, because it numbers
# its temporaries across the whole design. A fault that adds or removes one
# would renumber every unit's files and rebuild the whole model, where without
# it only the mutated unit's files miss the cache of the base copy.
MUTANT_FLAGS = "SIM_EXTRA=-fno-dfg"

# exit codes of a simulator that stopped on its own: a verdict or $fatal
BENCH_EXITS = (0, 1)


def now():
    return time.monotonic()


def test_passed(test, results, options):
    """An engine scenario passes when every case it holds passed, a top-level
    one when its run and its GF(2) check (if any) passed."""
    if engine_bench(test):
        vector = options.verdicts / "vectors" / f"{test}.evec"
        names = run_tests.engine_cases(vector) if vector.exists() else []
    else:
        names = [test] + ([f"{test}_gf2"] if f"{test}_gf2" in results else [])
    return bool(names) and all(results.get(name, {}).get("passed") for name in names)


def unit_tests_pass(rows, results, options):
    """A unit's own tests are the tests its rows name. Its share runs once all of
    them passed in the last test run."""
    tests = {}
    for row in rows:
        tests.setdefault(row["unit"], set()).add(row["test"])
    return {unit: sorted(name for name in names if not test_passed(name, results, options))
            for unit, names in tests.items()}


def locate(row):
    """Line number that holds the row's old text now, or None when the line is gone."""
    path = ROOT / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines()
    number = int(row["line"])
    code = lambda text: text.split("//")[0].strip()
    if 0 < number <= len(lines) and code(lines[number - 1]) == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if code(text) == row["old"]]
    return matches[0] if len(matches) == 1 else None


def make_copy(row, number, scratch):
    copy = scratch / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    for part in COPIED:
        source = ROOT / part
        target = copy / part
        target.parent.mkdir(parents=True, exist_ok=True)
        if source.is_dir():
            shutil.copytree(source, target)
        else:
            shutil.copy2(source, target)
    if number is None:
        return copy
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    before = lines[number - 1]
    lines[number - 1] = before.replace(row["old"], row["new"], 1)
    if lines[number - 1] == before:
        raise RuntimeError(f"{row['id']}: old text not found on {row['file']}:{number}")
    path.write_text("".join(lines))
    return copy


def engine_bench(test):
    return test.startswith("eng_")


def bench_target(test):
    return "build/eng_tb/Vhb_eng_tb" if engine_bench(test) else "build/top_tb/Vhb_top_tb"


def build(copy, targets, jobs, options):
    env = dict(os.environ)
    env["CCACHE_BASEDIR"] = str(copy)
    command = ["make", "-C", str(copy), "BUILD=build", f"JOBS={jobs}", MUTANT_FLAGS,
               f"CCACHE_DIR={options.ccache}"] + targets
    log = copy / "build.log"
    try:
        completed = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   text=True, errors="replace", env=env, timeout=BUILD_TIMEOUT)
        code, text = completed.returncode, completed.stdout
    except subprocess.TimeoutExpired:
        code, text = None, f"build time-out after {BUILD_TIMEOUT} s\n"
    log.write_text(text)
    return code == 0 and all((copy / target).exists() for target in targets)


def build_base(rows, options):
    """Builds the testbenches of the selected rows once from an unmutated copy,
    so that the cache holds every file that a mutant leaves alone."""
    targets = sorted({bench_target(row["test"]) for row in rows})
    if not targets:
        return True, ""
    copy = make_copy({"id": "base"}, None, options.scratch)
    start = now()
    built = build(copy, targets, options.jobs, options)
    shutil.rmtree(copy / "build", ignore_errors=True)
    return built, f"{now() - start:.0f} s"


def vector_for(test, options):
    stem = test[:-len("_reset")] if test.endswith("_reset") else test
    case = ROOT / "dv" / "tests" / "cases" / f"{stem}.json"
    if not case.exists():
        return case, None, f"no scenario file for {test}"
    suffix = ".evec" if engine_bench(stem) else ".tvec"
    vector = options.verdicts / "vectors" / f"{stem}{suffix}"
    if vector.exists():
        return case, vector, None
    vector, failure = run_tests.generate(case, options.verdicts)
    return case, vector, (failure.detail if failure else None)


def simulate(binary, copy, test, options):
    """Runs the row's test on the mutant; returns (verdict, detail)."""
    case, vector, problem = vector_for(test, options)
    if problem:
        return "error", problem
    run_tests.SIM_TIMEOUT = options.timeout
    run_tests.CHECK_TIMEOUT = options.timeout
    bench_build = copy / "build"
    if engine_bench(test):
        results, _ = run_tests.run_engine(binary, vector, bench_build)
        log = bench_build / "logs" / f"{vector.stem}.sim.log"
    else:
        reset = test.endswith("_reset")
        results, _ = run_tests.run_top(binary, case, vector, bench_build, reset)
        log = bench_build / "logs" / f"{test}.sim.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    failed = [result for result in results if not result.passed]
    if not failed:
        return "survived", f"{len(results)} verdicts passed"
    if "\nTIMEOUT after" in text:
        return "timeout", f"wall-clock time-out after {options.timeout} s"

    # A kill is a verdict of the testbench, a failed assertion, the model's
    # check of the received frames, or a FAIL line of the sharing check (rule
    # replay, frames, counters, shares). A crash without a verdict is not.
    verdict = re.search(r"^FAIL .*$", text, re.M)
    assertion = re.search(r"Assertion failed in \S+", text)
    if verdict or assertion:
        return "killed", (verdict.group(0) if verdict else assertion.group(0))[:160]
    frames = [result for result in failed if result.name.endswith("_gf2")]
    if frames:
        return "killed", f"{frames[0].name}: {frames[0].detail}"
    share_log = bench_build / "logs" / f"{test}.share.log"
    share_text = share_log.read_text(errors="replace") if share_log.exists() else ""
    shared = [result for result in failed if result.name.startswith(f"{test}_") and
              re.search(rf"^FAIL {re.escape(result.name)}: ", share_text, re.M)]
    if shared:
        return "killed", f"{shared[0].name}: {shared[0].detail}"[:160]
    return "error", f"{failed[0].name}: {failed[0].detail}"


def run_one(row, options):
    start = now()
    number = locate(row)
    if number is None:
        return row, "line gone", "the old text is no longer in the file", 0.0
    if row["resolution"].startswith("eqy "):
        proved, detail = prove_equivalent(row, number, options)
        return row, "equivalent" if proved else "unproved", detail, now() - start
    if row["resolution"].startswith("sby "):
        proved, detail = prove_miter(row, number, options)
        return row, "equivalent" if proved else "unproved", detail, now() - start
    copy = make_copy(row, number, options.scratch)
    target = bench_target(row["test"])
    if not build(copy, [target], options.build_jobs, options):
        return row, "no build", f"see {copy / 'build.log'}", now() - start
    binary = copy / target
    built = now()
    verdict, detail = simulate(binary, copy, row["test"], options)
    detail = f"{detail} (build {built - start:.0f} s, run {now() - built:.0f} s)"
    if verdict == "killed" and not options.keep:
        shutil.rmtree(copy / "build" / ("eng_tb" if engine_bench(row["test"]) else "top_tb"),
                      ignore_errors=True)
    return row, verdict, detail, now() - start


def prove_equivalent(row, number, options):
    """Runs eqy on the row's module, the tree against the mutant copy."""
    match = re.match(r"^eqy (\w+): ", row["resolution"])
    if not match:
        return False, "the resolution names no module for eqy"
    module = match.group(1)
    copy = make_copy(dict(row, id=f"{row['id']}_eqy"), number, options.scratch)
    files = [line.strip() for line in (ROOT / "rtl" / "hb_top.f").read_text().splitlines()
             if line.strip().endswith(".v")]

    def design(base):
        paths = " ".join(str(base / path) for path in files)
        return (f"read_slang -I {base}/rtl/include -I {base}/rtl/eng -I {base}/rtl/ctab "
                f"{paths} --top {module}\nprep -top {module}\n")

    config = copy / "equivalence.eqy"
    # One partition per module: the default split per output bit gives more
    # than a thousand solver runs for a single bus-wide module.
    config.write_text(f"[gold]\n{design(ROOT)}\n[gate]\n{design(copy)}\n"
                      "[partition *]\nmerge *\n\n"
                      "[strategy sby]\nuse sby\ndepth 4\nengine smtbmc yices\n")
    log = copy / "eqy.log"
    try:
        completed = subprocess.run(["eqy", "-f", "-d", str(copy / "eqy"), str(config)],
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                   errors="replace", timeout=options.proof_timeout)
        code, text = completed.returncode, completed.stdout
    except subprocess.TimeoutExpired:
        code, text = None, f"eqy time-out after {options.proof_timeout} s\n"
    except OSError as error:
        code, text = None, f"cannot run eqy: {error}\n"
    log.write_text(text)
    if code == 0 and "Successfully proved designs equivalent" in text:
        return True, f"eqy proved {module} equivalent"
    return False, f"eqy did not prove {module} equivalent, see {log}"


def prove_miter(row, number, options):
    """Runs the row's miter harness of dv/formal with sby: the tree's module
    beside the mutant copy's, renamed <module>_gate, and the harness asserts
    that every output agrees."""
    match = re.match(r"^sby (\w+): ", row["resolution"])
    if not match:
        return False, "the resolution names no miter of dv/formal"
    name = match.group(1)
    harness = ROOT / "dv" / "formal" / f"hb_{name}_fv.sv"
    if not harness.exists():
        return False, f"dv/formal has no harness hb_{name}_fv.sv"
    module = Path(row["file"]).stem
    gate_module = f"{module}_gate"
    if not re.search(rf"^\s*{gate_module}\s+\w+\s*\(", harness.read_text(), re.M):
        return False, f"hb_{name}_fv.sv does not instantiate {gate_module}"

    # the mutant's module under its own name, so both can be read at once
    copy = make_copy(dict(row, id=f"{row['id']}_sby"), number, options.scratch)
    header = re.compile(rf"^module\s+{module}\b", re.M)
    text = (copy / row["file"]).read_text()
    if len(header.findall(text)) != 1:
        return False, f"{row['file']} does not hold module {module} exactly once"
    gate = copy / f"{gate_module}.v"
    gate.write_text(header.sub(f"module {gate_module}", text))

    files = [ROOT / line.strip() for line in (ROOT / "rtl" / "hb_top.f").read_text().splitlines()
             if line.strip().endswith(".v")]
    includes = " ".join(f"-I {ROOT / folder}" for folder in ("rtl/include", "rtl/eng", "rtl/ctab"))
    sources = " ".join(str(path) for path in files + [gate, harness])
    top = f"hb_{name}_fv"

    # Registers without a reset start at zero on both sides. Left free, they
    # would start apart and the miter would fail on power-up contents.
    config = copy / "miter.sby"
    config.write_text(f"[options]\nmode prove\ndepth {MITER_DEPTH}\n\n"
                      "[engines]\nsmtbmc yices\n\n[script]\n"
                      f"read_slang -D FORMAL {includes} {sources} --top {top}\n"
                      f"prep -top {top}\nflatten\nmemory_map\n"
                      "techmap t:$shiftx t:$shift\nsetundef -anyseq\nsetundef -zero -init\n")
    log = copy / "sby.log"
    code, text = run_formal.run(["sby", "-f", "-j", "1", "-d", str(copy / "sby"), str(config)],
                                copy, log, options.proof_timeout,
                                dict(os.environ, TMPDIR="/tmp"))
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    if code == 0 and done and done[-1][0] == "PASS":
        return True, f"sby proved {top} on the mutant"
    if code is None:
        return False, f"sby time-out after {options.proof_timeout} s, see {log}"
    failed = re.findall(r"failed assertion (\S+)", text)
    status = done[-1][0] if done else f"no verdict (exit {code})"
    return False, f"sby {status} on {top}{', ' + failed[0] if failed else ''}, see {log}"


# what a test run reads: a change to any of these makes its verdicts stale
RUN_INPUTS = ("rtl", "dv/tb", "dv/sva", "dv/model", "dv/tests/cases")
COVERAGE_INPUTS = ("dv/cov",)
COVERAGE_SUFFIXES = (".sv", ".h", ".cpp")


def last_run(folders):
    """The folder of the latest test run among those of make test and make coverage.
    Exits when there is none, or when a testbench or a source is newer than its
    verdicts."""
    runs = [folder for folder in folders if (folder / "test_results.json").exists()]
    if not runs:
        sys.exit("mutants: no test_results.json in " + " or ".join(map(str, folders)) +
                 ", run make test or make coverage first")
    folder = max(runs, key=lambda run: (run / "test_results.json").stat().st_mtime)
    results_file = folder / "test_results.json"

    # a coverage run leaves its data list, and its testbenches sit beside its folder
    coverage = (folder / "data" / "runs.txt").exists()
    if coverage:
        binaries = [folder.parent / "cov_eng_tb" / "Vhb_eng_tb",
                    folder.parent / "cov_top_tb" / "Vhb_top_tb"]
    else:
        binaries = [folder / "eng_tb" / "Vhb_eng_tb", folder / "top_tb" / "Vhb_top_tb"]
    inputs = [path for part in RUN_INPUTS for path in (ROOT / part).rglob("*")
              if path.is_file() and "__pycache__" not in path.parts]
    if coverage:
        inputs += [path for part in COVERAGE_INPUTS for path in (ROOT / part).rglob("*")
                   if path.suffix in COVERAGE_SUFFIXES]
    finished = results_file.stat().st_mtime
    newer = [path for path in binaries + inputs
             if path.exists() and path.stat().st_mtime > finished]
    if newer:
        sys.exit(f"mutants: {shown(newer[0])} is newer than {shown(results_file)}, "
                 f"run {'make coverage' if coverage else 'make test'} first")
    return folder


def shown(path):
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build", help="build folder of make test")
    parser.add_argument("--runs", nargs="+", help="folders of test runs (make test, make "
                        "coverage), of which the latest gives the verdicts (default BUILD)")
    parser.add_argument("--scratch", help="folder for the mutant copies (default BUILD/mutants)")
    parser.add_argument("--jobs", type=int, default=2, help="mutants run at the same time")
    parser.add_argument("--build-jobs", type=int, default=1, help="compile jobs of one mutant")
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per run")
    parser.add_argument("--proof-timeout", type=int, default=1800,
                        help="wall-clock seconds per eqy or sby proof")
    parser.add_argument("--all", action="store_true",
                        help="run every row, also of units whose tests do not pass")
    parser.add_argument("--only", help="comma-separated row ids")
    parser.add_argument("--keep", action="store_true", help="keep the builds of killed mutants")
    options = parser.parse_args()

    options.build = (ROOT / options.build).resolve()
    options.scratch = Path(options.scratch).resolve() if options.scratch else \
        options.build / "mutants"
    options.scratch.mkdir(parents=True, exist_ok=True)
    options.ccache = os.environ.get("CCACHE_DIR") or str(options.build / "ccache")
    rows = draw.read_table()
    if not rows:
        sys.exit("mutants: the table is empty")

    # each unit's share runs once the unit's own tests pass in the last test run
    options.verdicts = last_run([(ROOT / run).resolve() for run in options.runs or
                                 [options.build]])
    results_file = options.verdicts / "test_results.json"
    print(f"mutants: verdicts of {shown(results_file)}")
    results = json.loads(results_file.read_text())
    waiting = unit_tests_pass(rows, results, options)
    selected = [row for row in rows if options.all or not waiting[row["unit"]]]
    if options.only:
        wanted = set(options.only.split(","))
        selected = [row for row in selected if row["id"] in wanted]
    if options.only:
        unknown = wanted - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"mutants: no row {', '.join(sorted(unknown))} in the table")

    # A row that cannot run because its unit's tests fail is a check that
    # did not run, so it counts as a problem.
    problems = 0
    for unit, failing in sorted(waiting.items()):
        if failing and not options.all:
            share = [row["id"] for row in rows if row["unit"] == unit and
                     (not options.only or row["id"] in wanted)]
            if share:
                print(f"FAIL unit {unit} not run ({', '.join(share)}): its tests do not pass "
                      f"({', '.join(failing)})")
                problems += len(share)

    # A survivor listed as mutant_<id> is reported as KNOWN, as make test does.
    # It is neither killed nor proved, so it counts as a waiver like a row
    # waived in the table. Rows past the limit fail unless the overrun is
    # listed as mutant_waivers.
    known = run_tests.load_known_issues()
    waived = [row for row in rows if row["resolution"].startswith("waived:") or
              f"mutant_{row['id']}" in known]
    if len(waived) > WAIVER_LIMIT:
        overrun = (f"{len(waived)} rows are neither killed nor proved, against at most "
                   f"{WAIVER_LIMIT}: {', '.join(row['id'] for row in waived)}")
        if "mutant_waivers" in known:
            print(f"KNOWN {overrun} ({known['mutant_waivers']})")
        else:
            print(f"FAIL {overrun}")
            problems += 1

    # A failed base build leaves the mutants to build in full, so it is a
    # problem but not a reason to stop.
    built = [row for row in selected
             if not row["resolution"].startswith(("eqy ", "sby ")) and locate(row) is not None]
    base_built, base_time = build_base(built, options)
    if base_built and base_time:
        print(f"base copy built in {base_time}")
    elif not base_built:
        print(f"FAIL base copy did not build, see {options.scratch / 'base' / 'build.log'}")
        problems += 1

    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        jobs = [pool.submit(run_one, row, options) for row in selected]
        for job in concurrent.futures.as_completed(jobs):
            row, verdict, detail, _ = job.result()
            resolution = row["resolution"]
            accepted = verdict in ("killed", "equivalent")
            listed = known.get(f"mutant_{row['id']}")
            label = "PASS" if accepted else "FAIL"
            if verdict == "survived" and resolution.startswith("waived:"):
                accepted = True
                label = "PASS"
                detail += f" ({resolution})"
            elif verdict == "survived" and listed:
                accepted = True
                label = "KNOWN"
                detail += f" ({listed})"
            elif listed and accepted:
                detail += " (listed as a known issue, but no longer survives)"
            outcome[row["id"]] = (row, verdict, accepted)
            proof = resolution.startswith(("eqy ", "sby "))
            print(f"{label} {row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"{verdict}{'' if proof else ' by ' + row['test']}: {detail}", flush=True)
            if not accepted:
                problems += 1

    # kill count per unit
    lines = ["unit\trows\trun\tkilled\tequivalent\tsurvived\tother"]
    for unit in sorted({row["unit"] for row in rows}):
        share = [row for row in rows if row["unit"] == unit]
        ran = [outcome[row["id"]] for row in share if row["id"] in outcome]
        killed = sum(1 for _, verdict, _ in ran if verdict == "killed")
        equivalent = sum(1 for _, verdict, _ in ran if verdict == "equivalent")
        survived = sum(1 for _, verdict, _ in ran if verdict == "survived")
        lines.append(f"{unit}\t{len(share)}\t{len(ran)}\t{killed}\t{equivalent}\t{survived}\t"
                     f"{len(ran) - killed - equivalent - survived}")
    summary = "\n".join(lines) + "\n"
    (options.scratch / "summary.tsv").write_text(summary)
    print(summary, end="")
    total_killed = sum(1 for _, verdict, _ in outcome.values() if verdict == "killed")
    total_known = sum(1 for row, verdict, _ in outcome.values()
                      if verdict == "survived" and f"mutant_{row['id']}" in known and
                      not row["resolution"].startswith("waived:"))
    print(f"make mutants: {total_killed} of {len(outcome)} run mutants killed, "
          f"{total_known} known survivors, {len(rows) - len(outcome)} not run, "
          f"{problems} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
