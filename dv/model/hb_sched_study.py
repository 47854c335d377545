#!/usr/bin/env python3
"""Sharing scenarios on the scheduler's timing model: late windows, shares and engine time."""

import argparse
import dataclasses
import json
import sys
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import hb_engine as he  # noqa: E402
import hb_sched_model as sm  # noqa: E402
import hb_stream as hs  # noqa: E402
import hb_top_share as ts  # noqa: E402
import hb_top_vectors as tv  # noqa: E402


def leg_lengths(log, iterations):
    """Iterations of each leg, from the scan log of a decode."""
    legs = {}
    for done, leg, in_leg, *_ in log:
        legs[leg] = max(legs.get(leg, 0), in_leg)
    lengths = [legs[k] for k in sorted(legs)]
    if sum(lengths) != iterations:
        raise RuntimeError(f"legs {lengths} do not add up to {iterations} iterations")
    return lengths


def decode_legs(spec):
    """Per stream, the leg lengths of each window as the engine model decodes it."""
    host = tv.Host()
    classes = {c["class"]: tv.program_class(host, tv.ClassTables(), c["class"], c)
               for c in spec["classes"]}
    out = {}
    for sspec in ts.stream_specs(spec):
        code_class = classes[sspec["class"]]
        stream = sspec["stream"]
        model = hs.StreamModel(stream, code_class.m)
        model.enable()
        run = hs.StreamRun(stream, code_class, sspec["rounds"], sspec.get("p", 0.0),
                           sspec.get("q", sspec.get("p", 0.0)), sspec["noise_seed"],
                           sspec.get("first_seq", 0)).generate()
        windows = []
        cap = sspec.get("cap", 200)
        leglen = code_class.params.leglen
        for _, _, _, packet in run.packets():
            model.accept(packet)
            for window in model.ready_windows():
                if sspec.get("loose", False):
                    # never converges: whole legs up to the cap
                    full, rest = divmod(cap, leglen)
                    windows.append([leglen] * full + ([rest] if rest else []))
                    model.commit(window, ts._zero_frame(code_class))
                    continue

                def traced(graph, cls, win):
                    return he.decode(graph, cls, win, trace=True)

                frame = hs.decode_window(model, window, code_class, sspec.get("seed", 0),
                                         sspec.get("solutions", 1), cap, 0, decoder=traced)
                windows.append(leg_lengths(frame.result.trace, frame.result.iterations))
        out[stream] = {"weight": sspec.get("weight", 1), "cap": cap, "leglen": leglen,
                       "loose": bool(sspec.get("loose", False)), "windows": windows}
    return out


def load_legs(case, cache):
    spec = json.loads(Path(case).read_text())
    path = Path(cache) / f"{Path(case).stem}.legs.json"
    if path.exists():
        streams = {int(s): v for s, v in json.loads(path.read_text()).items()}
    else:
        streams = decode_legs(spec)
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(json.dumps(streams))
    return spec, streams


def plan_windows(spec, streams):
    period = spec.get("period", ts.ROUND_PERIOD)
    config = {s: {"weight": v["weight"], "cap": v["cap"], "period": period}
              for s, v in streams.items()}
    plans = []
    for s, v in streams.items():
        for w, legs in enumerate(v["windows"]):
            # the readout sends every stream's round at once, lowest stream first
            due = (4 * w + 7) * period + ts.ROUND_SPREAD
            ready = due + ts.PACKET_CYCLES * s
            plans.append(sm.PlannedWindow(s, w, ready, sum(legs), v["leglen"], legs, due))
    return config, plans


def study_costs(args=None, **changes):
    """The model's costs for a study run, with the ingest's port between the readout and
    the ready times unless the options ask for the planned ready times."""
    costs = sm.Costs(ingest=True, **changes)
    if args is not None:
        costs.ingest = not args.planned_ready
        if args.trunc_linger is not None:
            costs.trunc_linger = args.trunc_linger
        costs.eligible_by_credit = getattr(args, "eligible_by_credit", False)
        costs.owed_rule = getattr(args, "owed_rule", "heavier")
    return costs


def add_model_options(parser):
    parser.add_argument("--planned-ready", action="store_true",
                        help="windows ready at their planned cycles, without the ingest's port")
    parser.add_argument("--trunc-linger", type=int, default=None,
                        help="cycles a stream stays backlogged after the deadline of a "
                        f"truncated last window (default {sm.TRUNC_LINGER_CYCLES})")
    parser.add_argument("--owed-rule", choices=("heavier", "leg", "none"), default="heavier",
                        help="who lifts the share protection: a waiting heavier stream owed "
                        "a leg (the rule), any waiting stream owed a leg, or none (studied)")
    parser.add_argument("--eligible-by-credit", action="store_true",
                        help="a studied rule: the second class by D / w, most first, before "
                        "the deadline")


class Report:
    def __init__(self):
        self.lines = []
        self.figures = {}

    def say(self, text):
        self.lines.append(text)


def interval_table(sim, start, length, count):
    table = [[0] * sm.STREAMS for _ in range(count)]
    for cycle, stream in sim.iterations:
        k = (cycle - start) // length
        if 0 <= k < count:
            table[k][stream] += 1
    return table


def fairness(sim, spec, streams, report):
    cfg = spec["fairness"]
    length = cfg["interval"]
    weights = {s: v["weight"] for s, v in streams.items()}
    total_weight = sum(weights.values())
    start = max(min(w.ready for w in sim.windows() if w.stream == s) for s in streams)
    start += sim.costs.announce
    last = max(cycle for cycle, _ in sim.iterations)
    count = min(cfg["intervals"], (last - start) // length)
    table = interval_table(sim, start, length, count)
    worst = {}
    inversions = []
    for k, row in enumerate(table):
        total = sum(row)
        for s in streams:
            due = weights[s] / total_weight
            share = row[s] / total
            relative = (share - due) / due
            points = 100 * (share - due)
            key = weights[s]
            if key not in worst or abs(relative) > abs(worst[key][0]):
                worst[key] = (relative, points, k, s)
        for a in streams:
            for b in streams:
                if weights[a] > weights[b] and row[a] < row[b]:
                    inversions.append((k, a, b))
    whole = [sum(row[s] for row in table) for s in range(sm.STREAMS)]
    grand = sum(whole)
    whole_worst = {}
    for s in streams:
        due = weights[s] / total_weight
        relative = (whole[s] / grand - due) / due
        if weights[s] not in whole_worst or abs(relative) > abs(whole_worst[weights[s]]):
            whole_worst[weights[s]] = relative
    report.say(f"fairness: {count} intervals of {length} cycles from cycle {start}, "
               f"{grand} iterations")
    for weight, (relative, points, k, s) in sorted(worst.items()):
        report.say(f"  weight {weight}: worst {100 * relative:+.1f}% of its own share "
                   f"({points:+.2f} points, stream {s}, interval {k}), whole run "
                   f"{100 * whole_worst[weight]:+.1f}%")
    report.say(f"  heavier weight served less than a lighter one: {len(inversions)} times"
               + (f", first {inversions[0]}" if inversions else ""))
    report.figures["worst"] = {w: v[0] for w, v in worst.items()}
    report.figures["whole"] = whole_worst
    report.figures["inversions"] = len(inversions)


def nominal_misses(sim, overloaded):
    """Windows of the other streams truncated short of their own end or committed late."""
    found = []
    for w in sim.windows():
        if w.stream == overloaded or w.retiring:
            continue
        late = w.committed > w.deadline
        cut = w.truncated and not w.own_end
        if late or cut:
            found.append(w)
    return found


def miss_line(w):
    how = {"engine": "truncated on its engine", "context": "truncated, committed from its "
           "context", "fold": "truncated, never ran"}.get(w.cut, "late")
    if w.own_end:
        how = "late"
    dispatch = ("never dispatched" if w.first_dispatch is None
                else f"first dispatch +{w.first_dispatch - w.ready}")
    return (f"  stream {w.stream} window {w.wseq}: {w.done} of {w.need} iterations, {how}, "
            f"ready {w.ready}, {dispatch}, {w.stops} stops, committed "
            f"{w.committed - w.deadline:+d} against its deadline"
            + (", its load aborted" if w.aborted else ""))


def overload(sim, spec, report):
    cfg = spec["overload"]
    period = spec.get("period", ts.ROUND_PERIOD)
    windows = sim.windows()
    hard = [w for w in windows if w.stream == cfg["stream"]]
    nominal = len(windows) - len(hard)
    misses = nominal_misses(sim, cfg["stream"])
    late = [w for w in misses if w.committed > w.deadline]
    ring = max(8 + (w.committed - w.ready) // period for w in hard) if hard else 0
    report.say(f"overload: {len(misses)} of {nominal} nominal windows miss their deadline "
               f"({len(misses) - len(late)} truncated, {len(late)} committed late), stream "
               f"{cfg['stream']} late in {sum(w.committed > w.deadline for w in hard)} of "
               f"{len(hard)}, its ring at most {ring} rounds")
    for w in misses:
        report.say(miss_line(w))
    report.figures["misses"] = [(w.stream, w.wseq) for w in misses]
    report.figures["late"] = len(late)
    report.figures["ring"] = ring


def engine_time(sim, report):
    total = sum(sim.engine_cycles.values()) or 1
    parts = ", ".join(f"{kind} {100 * c / total:.1f}%"
                      for kind, c in sorted(sim.engine_cycles.items()))
    report.say(f"engine time: {parts}")
    report.say(f"  idle while a window could be dispatched: {100 * sim.idle_waste / total:.2f}% "
               f"({sim.idle_waste} engine cycles)")
    report.say(f"  {sim.stops} stop requests, {sim.saves} saves, {sim.resumes} resumes, "
               f"saves {100 * sim.save_cycles / total:.1f}% and restores "
               f"{100 * sim.restore_cycles / total:.1f}% of engine time")
    cuts = {}
    for w in sim.windows():
        if w.truncated and not w.own_end:
            cuts[w.cut] = cuts.get(w.cut, 0) + 1
    report.say(f"  truncations {dict(sorted(cuts.items()))}, {sim.conversions} stop requests "
               f"turned into truncations, {sim.aborts} loads aborted")
    windows = sim.windows()
    if windows:
        late = sum(w.committed > w.deadline for w in windows)
        margin = min(w.deadline - w.committed for w in windows)
        report.say(f"  {len(windows)} windows committed, {late} after their deadline, the "
                   f"closest {margin} cycles before it")
    report.figures["idle_waste"] = sim.idle_waste / total
    report.figures["switch"] = (sim.save_cycles + sim.restore_cycles) / total


def study_report(sim, spec, streams):
    report = Report()
    if "overload" in spec:
        overload(sim, spec, report)
    if "fairness" in spec:
        fairness(sim, spec, streams, report)
    engine_time(sim, report)
    return report


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("--cache", default="build/study")
    parser.add_argument("--quantum", type=int, default=None)
    parser.add_argument("--quanta", help="comma-separated quanta to compare in one table")
    parser.add_argument("--windows", type=int, default=None,
                        help="keep only this many windows per stream")
    parser.add_argument("--compare", action="store_true",
                        help="repeat the deadline run with the overloaded stream's windows "
                        "ending at once")
    add_model_options(parser)
    args = parser.parse_args(argv)
    spec, streams = load_legs(args.case, args.cache)
    if args.windows is not None:
        for v in streams.values():
            v["windows"] = v["windows"][:args.windows]
    config, plans = plan_windows(spec, streams)
    if args.quanta:
        return quantum_table(spec, streams, config, plans,
                             [int(q) for q in args.quanta.split(",")], args)
    costs = study_costs(args)
    if args.quantum is not None:
        costs.quantum = args.quantum
    sim = sm.ShareSim(config, plans, costs=costs).run()
    report = study_report(sim, spec, streams)
    print("\n".join(report.lines), flush=True)
    if "overload" in spec and args.compare:
        return compare_overload(spec, streams, costs, report)
    return 0


def compare_overload(spec, streams, costs, report):
    """The same run with the overloaded stream's windows ending at once: the misses that the
    bursts cause alone, and those that the overloaded stream adds."""
    overloaded = spec["overload"]["stream"]
    quiet = {s: dict(v) for s, v in streams.items()}
    quiet[overloaded]["windows"] = [[0] for _ in streams[overloaded]["windows"]]
    config, plans = plan_windows(spec, quiet)
    sim = sm.ShareSim(config, plans, costs=dataclasses.replace(costs)).run()
    alone = study_report(sim, spec, quiet)
    print(f"with stream {overloaded}'s windows ending at once:")
    print("\n".join(alone.lines))
    both = set(report.figures["misses"])
    burst = set(alone.figures["misses"])
    added = sorted(both - burst)
    print(f"misses in both runs (the bursts alone): {len(both & burst)}; only with stream "
          f"{overloaded} overloaded: {len(added)} {added}; only with it quiet: "
          f"{len(burst - both)} {sorted(burst - both)}")
    return 0


def quantum_table(spec, streams, config, plans, quanta, args=None):
    """Worst per-interval deviation at each weight, and engine time on saves and restores."""
    rows = []
    for quantum in quanta:
        costs = study_costs(args, quantum=quantum)
        sim = sm.ShareSim(config, plans, costs=costs).run()
        report = study_report(sim, spec, streams)
        print("\n".join([f"quantum {quantum}:"] + report.lines), flush=True)
        rows.append((quantum, report.figures))
    weights = sorted(rows[0][1]["worst"])
    print("quantum | " + " | ".join(f"weight {w}" for w in weights)
          + " | whole run, worst | saves and restores | idle while dispatchable")
    for quantum, figures in rows:
        cells = [f"{100 * figures['worst'][w]:+.1f}%" for w in weights]
        whole = max(figures["whole"].values(), key=abs)
        print(f"{quantum} | " + " | ".join(cells) + f" | {100 * whole:+.1f}% | "
              f"{100 * figures['switch']:.1f}% | {100 * figures['idle_waste']:.2f}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())
