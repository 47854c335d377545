#!/usr/bin/env python3
"""Write engine (.evec) and top-level (.tvec) vectors from a scenario file."""

import argparse
import json
import sys
import time
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import hb_codes as hc  # noqa: E402
import hb_engine as he  # noqa: E402
import hb_formats as fmt  # noqa: E402
import hb_sched_model as sm  # noqa: E402
from hb_noise import SoftReadout, soft_window, window_events  # noqa: E402

DEFAULT_CLASS = {
    "priors": [0.01, 0.01, 0.0, 0.0],
    "offset": 0,
    "gamma0": 0,
    "gamma_table": [0] * 16,
    "leglen": 8,
}

DEFAULT_WINDOW = {
    "stream": 0,
    "epoch": 1,
    "wseq": 0,
    "cap": 200,
    "solutions": 1,
    "copy": 0,
    "seed": 0,
    "erase": 0,
    "soft": False,
}

CODE_SWEEP_ROUND_STEP = 5


# a check phase of the full-size engine, from its first read to its last write
CHECK_PHASE_CYCLES = 28


class CaseError(RuntimeError):
    pass


def merged(defaults, *overrides):
    out = dict(defaults)
    for extra in overrides:
        out.update(extra or {})
    return out


def converted(probabilities):
    """9-bit priors of binary32 probabilities, given as numbers or hex strings."""
    priors = []
    for p in probabilities:
        bits = int(p, 16) if isinstance(p, str) else fmt.float_to_bits(p)
        priors.append(fmt.prior_from_bits(bits))
    return priors


def soft_table(spec):
    """The soft prior table, given as 16 probabilities or as the readout's separation."""
    if isinstance(spec, dict):
        return converted(SoftReadout(spec["separation"]).table())
    return converted(spec)


def class_params(spec):
    soft = soft_table(spec["soft_priors"]) if "soft_priors" in spec else None
    return he.ClassParams(converted(spec["priors"]), spec["offset"], spec["gamma0"],
                          list(spec["gamma_table"]), spec["leglen"], soft)


def engine_syndrome(case, code):
    """Syndrome [check, round] in engine numbering, carry folded into round 0."""
    syndrome = np.zeros((hc.MAX_CHECKS, he.ROUNDS), dtype=np.uint8)
    erase = case["window"].get("erase", 0)
    if "events" in case:
        for c, t in case["events"]:
            syndrome[c, t] ^= 1
    if "noise" in case:
        noise = case["noise"]
        if "separation" in noise:
            events, _, _ = soft_window(code.h(), noise["p"], noise["separation"], noise["seed"],
                                       erase)
        else:
            events = window_events(code.h(), noise["p"], noise["q"], noise["seed"], erase)
        syndrome[:code.m] ^= events
        carry_p = noise.get("carry", 0.0)
        if carry_p:
            rng = np.random.default_rng(noise["seed"] + 1_000_003)
            carry = (rng.random(code.m) < carry_p).astype(np.uint8)
            syndrome[:code.m, 0] ^= carry
    if "carry" in case:
        for c in case["carry"]:
            syndrome[c, 0] ^= 1
    return syndrome


def engine_codes(case, code):
    """Confidence codes [check, round] in engine numbering, or None for a hard case.

    `codes` gives the source for the real checks (`readout` from the soft
    noise, `sweep` with code (c + 5 t) mod 16, or `random` from its seed)
    and `padding` the codes of checks m to 143 (a code, `same` to run the
    source on through them, or `random` from `padding_seed`).
    """
    spec = case.get("codes")
    if spec is None:
        return None
    source = spec.get("source", "readout")
    checks = np.arange(hc.MAX_CHECKS)[:, None]
    rounds = np.arange(he.ROUNDS)[None, :]
    if source == "sweep":
        full = (checks + CODE_SWEEP_ROUND_STEP * rounds) % he.SOFT_ENTRIES
    elif source == "random":
        rng = np.random.default_rng(spec["seed"])
        full = rng.integers(0, he.SOFT_ENTRIES, (hc.MAX_CHECKS, he.ROUNDS))
    elif source == "readout":
        noise = case["noise"]
        _, readout, _ = soft_window(code.h(), noise["p"], noise["separation"], noise["seed"],
                                    case["window"].get("erase", 0))
        full = np.zeros((hc.MAX_CHECKS, he.ROUNDS), dtype=np.int64)
        full[:code.m] = readout
    else:
        raise CaseError(f"{case['name']}: unknown code source {source}")
    codes = np.array(full, dtype=np.int32)
    padding = spec.get("padding", 0)
    if padding == "random":
        rng = np.random.default_rng(spec.get("padding_seed", 0))
        codes[code.m:] = rng.integers(0, he.SOFT_ENTRIES, codes[code.m:].shape)
    elif padding != "same":
        codes[code.m:] = int(padding)
    return codes


def cycle_budget(result):
    """Cycles from START to DONE that the window budget allows, load left out."""
    return (sm.ITERATION_CYCLES * result.iterations + sm.INIT_PASS_CYCLES * result.legs
            + sm.FINAL_CYCLES)


def check_expectations(name, expect, result, cls, rerun=None):
    if not expect:
        return
    problems = []
    if "unconverged" in expect and result.unconverged != expect["unconverged"]:
        problems.append(f"unconverged is {result.unconverged}")
    if "zero_exit" in expect and result.zero_exit != expect["zero_exit"]:
        problems.append(f"zero_exit is {result.zero_exit}")
    if "iterations" in expect and result.iterations != expect["iterations"]:
        problems.append(f"iterations is {result.iterations}")
    if expect.get("iterations_at_cap") and result.iterations != expect["cap"]:
        problems.append(f"iterations {result.iterations} is not the cap")
    if "legs" in expect and result.legs != expect["legs"]:
        problems.append(f"legs is {result.legs}")
    if "min_legs" in expect and result.legs < expect["min_legs"]:
        problems.append(f"only {result.legs} legs")
    if "solutions" in expect and result.solutions != expect["solutions"]:
        problems.append(f"solutions is {result.solutions}")
    if expect.get("solution_at_leg_end"):
        ends = [entry for entry in result.trace
                if entry[3] == 0 and entry[2] == cls.leglen]
        if not ends:
            problems.append("no solution on the last iteration of a leg")
    if "erasure_changes_decode" in expect:
        plain = rerun(erase=0)
        same = (plain.iterations == result.iterations
                and np.array_equal(plain.committed, result.committed))
        if same == expect["erasure_changes_decode"]:
            problems.append("the erasure flags " + ("do not change" if same else "change")
                            + " the decode")
    if "soft_changes_decode" in expect:
        plain = rerun(soft=False)
        same = (plain.iterations == result.iterations
                and np.array_equal(plain.committed, result.committed))
        if same == expect["soft_changes_decode"]:
            problems.append("the codes " + ("do not change" if same else "change")
                            + " the decode")
    if expect.get("padding_codes_ignored"):
        for other in (0, he.SOFT_ENTRIES - 1):
            moved = rerun(padding=other)
            if (moved.iterations != result.iterations or moved.legs != result.legs
                    or not np.array_equal(moved.committed, result.committed)):
                problems.append(f"padding codes of {other} change the decode")
    if problems:
        raise CaseError(f"{name}: " + ", ".join(problems))


def codes_in_use(graph, cls, win, m, rounds=range(he.ROUNDS)):
    """Codes that give some measurement variable its prior in a soft window."""
    types = np.array(cls.priors)[graph.types[:, hc.DATA_POSITIONS:]]
    finite = ((types >> fmt.PRIOR_EXN_LSB) & 3) != fmt.EXN_INF
    checks = graph.meas_check
    used = set()
    codes = win.code_array()
    for t in rounds:
        if (win.erase >> t) & 1:
            continue
        looked_up = codes[checks, t][finite & (checks < m)]
        used.update(int(k) for k in np.unique(looked_up))
    return used


def engine_case(case, defaults):
    code = hc.make_code(case["code"], case.get("basis", "X"))
    schedule = hc.build_schedule(code)
    graph = he.Graph(schedule)
    cls = class_params(merged(DEFAULT_CLASS, defaults.get("class"), case.get("class")))
    window_spec = merged(DEFAULT_WINDOW, defaults.get("window"), case.get("window"))
    case = dict(case, window=window_spec)
    syndrome = engine_syndrome(case, code)
    codes = engine_codes(case, code)
    if window_spec["soft"] and codes is None:
        raise CaseError(f"{case['name']}: a soft window needs codes")

    def window(erase=window_spec["erase"], soft=window_spec["soft"], padding=None):
        window_codes = codes
        if padding is not None:
            window_codes = codes.copy()
            window_codes[code.m:] = padding
        return he.WindowParams(syndrome, erase, window_spec["stream"], window_spec["epoch"],
                               window_spec["wseq"], window_spec["cap"],
                               window_spec["solutions"], window_spec["copy"],
                               window_spec["seed"], soft, window_codes)

    win = window()
    if case.get("expect", {}).get("codes_cover"):
        missing = set(range(he.SOFT_ENTRIES)) - codes_in_use(graph, cls, win, code.m)
        if missing:
            raise CaseError(f"{case['name']}: codes {sorted(missing)} give no variable its prior")
    if case.get("expect", {}).get("infinite_entry_erased"):
        erased = he.WindowParams(syndrome, 0, soft=True, codes=codes)
        table = np.array(cls.soft_priors)
        pinned_codes = {k for k in range(he.SOFT_ENTRIES)
                        if (table[k] >> fmt.PRIOR_EXN_LSB) & 3 == fmt.EXN_INF}
        in_erased = set()
        for t in range(he.ROUNDS):
            if (win.erase >> t) & 1:
                in_erased |= codes_in_use(graph, cls, erased, code.m, rounds=[t])
        if not pinned_codes & in_erased:
            raise CaseError(f"{case['name']}: no infinite entry is looked up in an erased round")
    snaps = case.get("snapshots")
    wanted = set(snaps) if snaps else None
    expect = case.get("expect")
    stop_spec = case.get("stop")
    result = he.decode(graph, cls, win, snapshot=wanted, trace=True,
                       stop_request=stop_spec["request"] if stop_spec else None)
    if expect:
        # The rerun keeps the syndrome, so only the prior replacement differs.
        check_expectations(case["name"], dict(expect, cap=win.cap), result, cls,
                           rerun=lambda **change: he.decode(graph, cls, window(**change)))

    lines = [f"CASE {case['name']}"]
    lines.append(f"# code {code.name} basis {code.basis} n {code.n} m {code.m}")
    lines += load_records(schedule, cls, win)
    lines.append("START")
    if "truncate" in case or "abort" in case:
        control_lines, control_summary = engine_control(case, graph, cls, win, result)
        lines += control_lines + ["END"]
        return lines, f"{case['name']}: {control_summary}"
    if stop_spec:
        stop_lines = stop_records(case, code, schedule, graph, cls, win, result, defaults)
        lines += stop_lines
    lines.append(f"EXPECT_RESULT {result.iterations} {result.legs} {result.solutions} "
                 f"{int(result.unconverged)} {int(result.zero_exit)}")
    if case.get("cycle_budget"):
        lines.append(f"EXPECT_MAX_CYCLES {cycle_budget(result)}")
    for index, word in enumerate(result.committed_words()):
        lines.append(f"EXPECT_COMMIT {index // 2} {index % 2} {word:012X}")
    snapshots = sorted(result.snapshots.items(), key=lambda item: (item[0][1], item[0][0]))
    for (kind, iteration), array in snapshots:
        if kind in ("c2v", "v2c"):
            tag = "EXPECT_C2V" if kind == "c2v" else "EXPECT_V2C"
            for k in range(hc.LANES):
                for s in range(hc.SLOTS):
                    for a in range(hc.ADDRESSES):
                        word = he.bank_word(array[6 * a + k, s, :])
                        lines.append(f"{tag} {iteration} {k} {s} {a} {word:016X}")
        else:
            for lane in range(hc.POSITIONS):
                for b in range(hc.VAR_CYCLES):
                    word = he.marg_word(array[b, lane, :])
                    lines.append(f"EXPECT_MARG {iteration} {lane} {b} {word:016X}")
    lines.append("END")
    summary = (f"{case['name']}: iterations {result.iterations} legs {result.legs} "
               f"solutions {result.solutions} unconverged {int(result.unconverged)} "
               f"zero {int(result.zero_exit)}")
    if case.get("cycle_budget"):
        summary += f" max cycles {cycle_budget(result)}"
    if stop_spec:
        summary += (f" stop at iteration {result.stop.iterations}" if result.stop
                    else " stop lapses")
    return lines, summary


def load_records(schedule, cls, win, prefix=""):
    """Access-port words and, for a soft window, its code rows on the wide port."""
    lines = [f"{prefix}W {addr:03X} {data:016X}"
             for addr, data in he.access_writes(schedule, cls, win)]
    if win.soft:
        lines += [f"{prefix}WX {row:02X} {data:0144X}" for row, data in win.code_rows()]
    return lines


def ends_leg_or_window(entry, cls, win):
    """Whether the scan of a trace entry ends its leg or the window."""
    iterations, _, in_leg, unsatisfied, _, _ = entry
    return unsatisfied == 0 or in_leg == cls.leglen or iterations >= win.cap


def request_point_checks(name, result, cls, win, request, after_scan=False):
    """A request raised just after iteration `request` completes must not meet
    the scan of that same pass ending the leg or the window, because the
    request then races the scan and the outcome is not defined by the text.
    A request raised after that scan is over may meet a leg end."""
    entry = next((e for e in result.trace if e[0] == request and (e[2] != 0 or request == 0)),
                 None)
    if entry is None or result.iterations <= request:
        raise CaseError(f"{name}: the window ends by iteration {request}")
    if after_scan:
        return
    if ends_leg_or_window(entry, cls, win):
        raise CaseError(f"{name}: the scan of iteration {request} ends a leg or the window; "
                        "move the request")


def save_records(stop):
    """Expected words of a context save, named by their access-port addresses.

    Only the kept decision that can still be committed is saved: the best
    solution once one is kept, else the best unconverged decision. The wide
    port's rows are these words side by side (lane l of marginal row b is
    word 0x100 + 64 l + b, and decision row b is words 2b and 2b + 1 of its
    region, half 0 low).
    """
    lines = []
    for lane in range(hc.POSITIONS):
        for b in range(hc.VAR_CYCLES):
            word = he.marg_word(stop.marginals[b, lane, :])
            address = he.EA_MARG + he.EA_MARG_LANE_STRIDE * lane + b
            lines.append(f"EXPECT_SAVE {address:03X} {word:016X} {fmt_mask(64)}")
    base, decision = he.committable_region(stop)
    for index, word in enumerate(he.decision_words(decision)):
        lines.append(f"EXPECT_SAVE {base + index:03X} {word:016X} {fmt_mask(48)}")
    return lines


def fmt_mask(bits):
    return f"{(1 << bits) - 1:016X}"


def stop_records(case, code, schedule, graph, cls, win, result, defaults):
    """Stop request, the state at the stop, the scrub window and the restore."""
    name = case["name"]
    stop_spec = case["stop"]
    request = stop_spec["request"]
    request_point_checks(name, result, cls, win, request)
    lines = [f"STOP_REQ {request}"]
    lands = case.get("expect", {}).get("stop_lands")
    stop = result.stop
    if stop is None:
        if lands not in (None, "lapses"):
            raise CaseError(f"{name}: the window ends in the leg of the stop request")
        lines.append("EXPECT_NO_STOP")
        return lines
    entry = next(e for e in result.trace if e[0] == stop.iterations and e[2] != 0)
    if lands == "lapses":
        raise CaseError(f"{name}: the stop does not lapse, it lands at {stop.iterations}")
    if lands == "leg_end_solution" and not (entry[3] == 0 and entry[2] == cls.leglen):
        raise CaseError(f"{name}: no solution on the last iteration of the stopped leg")
    if lands == "solution_before_stop" and entry[3] != 0:
        raise CaseError(f"{name}: the last iteration before the stop finds no solution")
    if lands == "unconverged_leg" and entry[3] == 0:
        raise CaseError(f"{name}: the stopped leg ends with a solution")
    lines.append(f"EXPECT_STOP {stop.iterations} {stop.legs} {stop.solutions}")
    lines += save_records(stop)
    # The window may be meant to commit the saved decision itself, so that
    # the restored region is what leaves the engine.
    if case.get("expect", {}).get("commits_saved"):
        _, saved = he.committable_region(stop)
        if not np.array_equal(result.committed, saved):
            raise CaseError(f"{name}: the window does not commit the decision it saved")
    if "saves_solution" in case.get("expect", {}):
        if (stop.best_solution is not None) != case["expect"]["saves_solution"]:
            raise CaseError(f"{name}: the stop keeps " +
                            ("a solution" if stop.best_solution is not None else "no solution"))

    # Another window runs on the engine between the save and the restore, so
    # that nothing the restore leaves out can survive from the stopped run.
    scrub = stop_spec.get("scrub")
    if scrub:
        scrub_case = dict(case, noise=dict(case["noise"], seed=scrub["noise_seed"]))
        if "codes" in case and "codes_seed" in scrub:
            scrub_case["codes"] = dict(case["codes"], seed=scrub["codes_seed"])
        scrub_win = he.WindowParams(engine_syndrome(scrub_case, code), win.erase, win.stream,
                                    win.epoch, (win.wseq + 1) & 0xFFFF, win.cap, win.solutions,
                                    win.copy, win.seed ^ 0x5A5A5A5A, win.soft,
                                    engine_codes(scrub_case, code))
        lines += load_records(schedule, cls, scrub_win, "SCRUB_")
        # The scrub window's own result shows that the load written beside
        # the save, its code rows included, is what the engine ran on.
        scrub_result = he.decode(graph, cls, scrub_win)
        lines.append(f"SCRUB_RESULT {scrub_result.iterations} {scrub_result.legs} "
                     f"{scrub_result.solutions} {int(scrub_result.unconverged)} "
                     f"{int(scrub_result.zero_exit)}")
    if stop_spec.get("reset"):
        lines.append("RESTORE_RESET")
    return lines


def engine_control(case, graph, cls, win, result):
    """Records of a truncation or an abort request at an iteration tick."""
    name = case["name"]
    if "abort" in case:
        spec = case["abort"]
        request_point_checks(name, result, cls, win, spec["request"])
        if result.iterations <= spec["request"] + 1:
            raise CaseError(f"{name}: the window ends on its own next to the abort")
        return ([f"ABORT_REQ {spec['request']} {spec['delay']}", "EXPECT_ABORT"],
                f"abort after iteration {spec['request']} (the window runs "
                f"{result.iterations} iterations)")

    spec = case["truncate"]
    request, delay = spec["request"], spec["delay"]
    if spec.get("meets_end"):
        ends = meeting_ends(name, result, request, delay)
    else:
        request_point_checks(name, result, cls, win, request, delay >= CHECK_PHASE_CYCLES)
        # A request in the check phase that runs beside the scan of the last
        # pass may end the window at that pass or at the next one; once the
        # scan is over, only the next boundary is allowed.
        ends = [(request, 0), (request + 1, 0)] if delay < CHECK_PHASE_CYCLES \
            else [(request + 1, 0)]
        # A request that lands in a later leg's initial pass may also end the
        # window at the end of that pass, which is iteration 0 of the new leg:
        # the iteration count stays, and the leg counts as started.
        entry = next(e for e in result.trace if e[0] == request and (e[2] != 0 or request == 0))
        if ends_leg_or_window(entry, cls, win) and delay < sm.INIT_PASS_CYCLES:
            ends.insert(0, (request, 1))
    lines = [f"TRUNC_REQ {request} {delay}"]
    counts = []
    for end, initial_pass in ends:
        stopped = he.decode(graph, cls, win, stop_after=end)
        if not stopped.truncated and not spec.get("meets_end"):
            raise CaseError(f"{name}: the window ends on its own by iteration {end}")
        lines.append(f"EXPECT_RESULT {stopped.iterations} {stopped.legs + initial_pass} "
                     f"{stopped.solutions} {int(stopped.unconverged)} {int(stopped.zero_exit)} "
                     f"{int(stopped.truncated)}")
        for index, word in enumerate(stopped.committed_words()):
            lines.append(f"EXPECT_COMMIT {index // 2} {index % 2} {word:012X}")
        where = " after the initial pass" if initial_pass else ""
        how = "truncated, " if stopped.truncated else "its own end, "
        counts.append(f"{end}{where} ({how}"
                      f"{'unconverged' if stopped.unconverged else 'converged'})")
    return lines, f"truncate after iteration {request} + {delay} cycles, ends at " + \
        " or ".join(counts)


def meeting_ends(name, result, request, delay):
    """Ends of a truncation request that meets the window's own end.

    The request comes either during the scan that ends the window (after
    its last iteration) or, once the scan of the iteration before is over,
    during the last iteration. Either way the next boundary is the window's
    own end, which wins, so the result is that of the uninterrupted run.
    """
    if result.iterations == request:
        if delay >= CHECK_PHASE_CYCLES:
            raise CaseError(f"{name}: the request comes after the final scan")
    elif result.iterations == request + 1:
        if delay < CHECK_PHASE_CYCLES:
            raise CaseError(f"{name}: the request may meet the scan of iteration {request}")
    else:
        raise CaseError(f"{name}: the window ends at iteration {result.iterations}, not next to "
                        f"the request after iteration {request}")
    return [(result.iterations, 0)]


def search_case(case, defaults, tries):
    """First noise seed from the case's own for which its expectations hold."""
    start = case["noise"]["seed"]
    for seed in range(start, start + tries):
        trial = dict(case, noise=dict(case["noise"], seed=seed), snapshots=None)
        try:
            engine_case(trial, defaults)
        except CaseError:
            continue
        return seed
    raise CaseError(f"{case['name']}: no seed found in {tries} tries")


def write_evec(scenario, out):
    defaults = scenario.get("defaults", {})
    lines = [f"# {scenario.get('title', 'engine vectors')}"]
    summaries = []
    for case in scenario["cases"]:
        case_lines, summary = engine_case(case, defaults)
        lines += case_lines
        summaries.append(summary)
    out.write_text("\n".join(lines) + "\n")
    return summaries


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", type=Path)
    parser.add_argument("-o", "--output", type=Path)
    parser.add_argument("--check-frames", type=Path, metavar="RECEIVED",
                        help="GF(2) check of FRAME records received by the testbench")
    parser.add_argument("-q", "--quiet", action="store_true")
    parser.add_argument("--search", type=int, default=0, metavar="TRIES",
                        help="print the first noise seed that meets each case's expectations")
    args = parser.parse_args(argv)

    start = time.time()
    scenario = json.loads(args.case.read_text())
    kind = scenario.get("format", "evec")
    if args.check_frames:
        import hb_top_vectors
        checked, problems = hb_top_vectors.check_received(scenario, args.check_frames)
        for problem in problems:
            print(problem)
        print(f"{checked} converged frames checked, {len(problems)} problems")
        return 1 if problems else 0
    if args.output is None:
        parser.error("-o is required")
    args.output.parent.mkdir(parents=True, exist_ok=True)
    if args.search:
        for case in scenario["cases"]:
            if case.get("expect") and "noise" in case:
                seed = search_case(case, scenario.get("defaults", {}), args.search)
                print(f"{case['name']}: seed {seed}")
        return 0
    if kind == "evec":
        summaries = write_evec(scenario, args.output)
    elif kind == "tvec":
        import hb_top_vectors
        summaries = hb_top_vectors.write_tvec(scenario, args.output)
    else:
        raise CaseError(f"unknown format {kind}")
    if not args.quiet:
        for line in summaries:
            print(line)
        print(f"wrote {args.output} in {time.time() - start:.2f} s")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # any failure must stop the flow
        print(f"hb_vectors: {error}", file=sys.stderr)
        sys.exit(1)
