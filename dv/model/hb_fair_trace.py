#!/usr/bin/env python3
"""Where the per-interval share deviations of a saturation run come from, on the scheduler model."""

import argparse
import json
import sys
from collections import Counter
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import hb_sched_model as sm  # noqa: E402
import hb_sched_study as study  # noqa: E402

# tallies kept per stream and interval
ITERATION_KINDS = ("within", "leg_rest", "held_unasked", "held_elsewhere", "dispatched_over")
CYCLE_KINDS = ("waiting_new", "waiting_preempted", "waiting_release", "blocked", "in_debt")
EVENT_KINDS = ("credit", "credit_blocked", "credit_cut", "handover_cuts", "stops", "resumes",
               "resume_wait",
               "passed_by_load", "trunc_engine", "trunc_abort", "trunc_saved", "trunc_waiting",
               "credit_at_trunc")


def nearest_legs(due, leglen):
    """Distance from the iterations due to the nearest whole number of legs."""
    below = (int(due) // leglen) * leglen
    return min(due - below, below + leglen - due)


class TracedSim(sm.ShareSim):
    """The timing model, with every iteration, top-up, stop and truncation tallied per stream
    and interval and every stream's waiting time sorted by what it waited for."""

    def __init__(self, config, windows, costs, length, count, watch=None):
        super().__init__(config, windows, costs=costs)
        # the intervals start when the last stream announces its first window
        self.origin = None
        self.watch_at = watch
        self.first_seen = set()
        self.length = length
        self.count = count
        self.tally = [[Counter() for _ in range(sm.STREAMS)] for _ in range(count)]
        self.boundary_deficits = {}
        self.topups = []
        self.next_boundary = 0
        self.leg_info = {}
        self.saved_at = {}
        self.timeline = []
        self.watch = None
        # per stream: credit cut since its last window left, and its windows never dispatched
        self.cut_since = [0] * sm.STREAMS
        self.announced = [None] * sm.STREAMS
        self.never = []
        ref = self.ref
        ref_end_cycle = ref.end_cycle
        ref_leg = ref.leg
        ref_truncate_request = ref.truncate_request
        ref_truncate_commit = ref.truncate_commit
        ref_dispatch = ref.dispatch

        def end_cycle(topup):
            ticks = list(ref.ticks)
            deficits = [stream.deficit for stream in ref.streams]
            before = list(ref.before)
            if topup:
                self.topups.append((ref.clock, sum(1 for s in range(sm.STREAMS)
                                                   if ref.active(s))))
            ref_end_cycle(topup)
            for s, stream in enumerate(ref.streams):
                backlogged, open_, weight = before[s]
                if backlogged and sm.DEFICIT_MIN < stream.deficit < sm.DEFICIT_MAX:
                    # no cut, so the deficit shows every credit, the quantum at once included
                    credit = stream.deficit - deficits[s] + ticks[s]
                else:
                    credit = ref.quantum * weight if topup and open_ else 0
                if credit:
                    self.add(ref.clock, s, "credit", credit)
                    if self.blocked(s):
                        self.add(ref.clock, s, "credit_blocked", credit)
                # a stream that was not backlogged in the cycle loses what it held
                cut = deficits[s] + credit - ticks[s] - stream.deficit
                if cut > 0:
                    self.add(ref.clock, s, "credit_cut", cut)
                    if not self.cut_since[s]:
                        self.add(ref.clock, s, "handover_cuts", 1)
                    self.cut_since[s] += cut
                # a cut in the cycle of an announcement is the new window's hand-over
                window = self.announced[s]
                if window is not None:
                    window.cut_before = self.cut_since[s]
                    window.deficit_ready = stream.deficit
                    self.cut_since[s] = 0
                    self.announced[s] = None

        def leg(e):
            ref_leg(e)
            self.leg_started(e, "boundary")

        def truncate_request(e):
            window = ref_truncate_request(e)
            if window is not None:
                self.add(ref.clock, window.stream, "trunc_engine", 1)
                self.note(ref.clock, window.stream, "truncated on its engine")
            return window

        def truncate_commit(s):
            head = ref.head(s)
            if head is not None:
                kind = "trunc_saved" if head.state == sm.PREEMPTED else "trunc_waiting"
                if kind == "trunc_waiting":
                    self.never.append(self.never_row(head))
                self.add(ref.clock, s, kind, 1)
                self.add(ref.clock, s, "credit_at_trunc", max(0, self.deficit(s)))
                self.note(ref.clock, s, f"committed without an engine ({kind[6:]})")
            return ref_truncate_commit(s)

        def dispatch(s, e, now):
            head = ref.head(s)
            resume = head.dispatched
            beside_save = ref.engines[e].state == sm.ESTATE_STOPPED
            if beside_save and not resume:
                for other in range(sm.STREAMS):
                    waiting = ref.head(other)
                    if (other != s and waiting is not None and waiting.state == sm.PREEMPTED
                            and ref.dispatchable(other, now) and ref.eligible(other)):
                        self.add(now, other, "passed_by_load", 1)
            if resume:
                self.add(now, s, "resumes", 1)
                self.add(now, s, "resume_wait", now - self.saved_at.pop(s, now))
            self.note(now, s, f"{'resumed' if resume else 'dispatched'} on engine {e}"
                      + (" beside a save" if beside_save else ""))
            return ref_dispatch(s, e, now)

        if hasattr(ref, "load_request"):
            ref_load_request = ref.load_request

            def load_request(s):
                self.add(ref.clock, s, "trunc_abort", 1)
                self.note(ref.clock, s, "load aborted at its truncation point")
                return ref_load_request(s)

            ref.load_request = load_request
        ref.end_cycle = end_cycle
        ref.leg = leg
        ref.truncate_request = truncate_request
        ref.truncate_commit = truncate_commit
        ref.dispatch = dispatch

    def interval(self, cycle):
        if self.origin is None:
            return None
        k = (cycle - self.origin) // self.length
        return k if 0 <= k < self.count else None

    def add(self, cycle, s, kind, amount):
        k = self.interval(cycle)
        if k is not None:
            self.tally[k][s][kind] += amount

    def note(self, cycle, s, text):
        if self.watch is not None and s == self.watch[0] and self.watch[1] <= cycle < self.watch[2]:
            self.timeline.append((cycle, f"D {self.deficit(s):+d}, {text}"))

    def blocked(self, s):
        """The stream's head is neither on an engine nor dispatchable."""
        head = self.ref.head(s)
        if head is None:
            return True
        if head.state in (sm.LOADING, sm.RUNNING, sm.SAVING):
            return False
        return not self.ref.dispatchable(s, self.ref.clock)

    def deficit(self, s):
        """The stream's deficit with the iterations already counted in this cycle."""
        return self.ref.streams[s].deficit - self.ref.ticks[s]

    def waiting_for_stop(self, now):
        """Windows of the first two classes, and the engines that will take them."""
        ref = self.ref
        waiting = sum(1 for entry in ref.ranked(now) if entry[0] != sm.OTHER)
        return waiting, len(ref.free_engines()) + len(ref.stop_engines)

    def leg_started(self, e, how):
        ref = self.ref
        window = ref.engines[e].window
        if window is None:
            return
        now = ref.clock
        waiting, serving = self.waiting_for_stop(now)
        self.leg_info[e] = (window, how, self.deficit(window.stream), waiting > 0)
        if how == "boundary" and self.deficit(window.stream) <= 0:
            self.note(now, window.stream, f"goes on into another leg over its share, "
                      f"{waiting} waiting windows of the first two classes, {serving} engines "
                      f"free or asked to stop")

    # hooks into the timing model

    def start(self, now, e, window):
        super().start(now, e, window)
        self.leg_started(e, "dispatch")

    def on_iteration(self, now, e, window, token):
        ref = self.ref
        live = token == self.token[e] and ref.engines[e].window is window
        if live and ref.engines[e].state == sm.ESTATE_RUNNING:
            s = window.stream
            before = self.deficit(s)
            _, how, at_leg, asked = self.leg_info.get(e, (None, "dispatch", 1, False))
            if before > 0:
                kind = "within"
            elif at_leg > 0:
                kind = "leg_rest"
            elif how == "dispatch":
                kind = "dispatched_over"
            else:
                kind = "held_elsewhere" if asked else "held_unasked"
            self.add(now, s, kind, 1)
        super().on_iteration(now, e, window, token)

    def on_stopped(self, now, e, window, token):
        if token == self.token[e]:
            self.add(now, window.stream, "stops", 1)
            self.note(now, window.stream, f"stopped on engine {e}")
        super().on_stopped(now, e, window, token)

    def on_saved(self, now, e, window):
        self.saved_at[window.stream] = now
        super().on_saved(now, e, window)

    def waste(self, now, until):
        super().waste(now, until)
        ref = self.ref
        while (self.origin is not None and self.next_boundary <= self.count
               and self.origin + self.next_boundary * self.length <= until):
            self.boundary_deficits[self.next_boundary] = [stream.deficit
                                                          for stream in ref.streams]
            self.next_boundary += 1
        idle = any(engine.state == sm.ESTATE_IDLE and engine.window is None
                   and engine.incoming is None for engine in ref.engines)
        saving = any(engine.state == sm.ESTATE_STOPPED and engine.incoming is None
                     for engine in ref.engines)
        for s, stream in enumerate(ref.streams):
            head = ref.head(s)
            if head is None or head.state in (sm.LOADING, sm.RUNNING, sm.SAVING):
                continue
            if ref.dispatchable(s, now) and not head.dispatched:
                if not hasattr(head, "waits"):
                    head.waits = Counter()
                head.waits["over" if stream.deficit <= 0 else "within"] += until - now
            if stream.deficit <= 0:
                kind = "in_debt"
            elif not ref.dispatchable(s, now):
                kind = "blocked"
            elif not head.dispatched:
                kind = "waiting_new"
            elif saving and not idle:
                kind = "waiting_release"
            else:
                kind = "waiting_preempted"
            self.split(now, until, s, kind)

    def on_ready(self, now, plan, ready=None):
        super().on_ready(now, plan, ready)
        self.announced[plan.stream] = self.ref.streams[plan.stream].queue[-1]
        self.first_seen.add(plan.stream)
        if self.origin is None and len(self.first_seen) == len(self.config):
            self.origin = now
            if self.watch_at is not None:
                stream, k = self.watch_at
                self.watch = (stream, now + k * self.length - 2000, now + (k + 1) * self.length)

    def never_row(self, window):
        """Why a window was never dispatched: its stream's credit, and how long it could
        have been dispatched within and over its share."""
        waits = getattr(window, "waits", Counter())
        return {"stream": window.stream, "wseq": window.wseq, "ready": window.ready,
                "cut_before": getattr(window, "cut_before", 0),
                "deficit_ready": getattr(window, "deficit_ready", 0),
                "deficit_end": self.deficit(window.stream),
                "within": waits["within"], "over": waits["over"]}

    def split(self, first, last, s, kind):
        """Cycles first to last - 1 into the intervals they fall in."""
        if self.origin is None:
            return
        cycle = max(first, self.origin)
        while cycle < last:
            k = self.interval(cycle)
            if k is None:
                return
            end = min(last, self.origin + (k + 1) * self.length)
            self.tally[k][s][kind] += end - cycle
            cycle = end


def run(case, cache, quantum, windows=None, watch=None, args=None):
    spec, streams = study.load_legs(case, cache)
    if windows is not None:
        for v in streams.values():
            v["windows"] = v["windows"][:windows]
    config, plans = study.plan_windows(spec, streams)
    costs = study.study_costs(args, quantum=quantum)
    fairness = spec["fairness"]
    sim = TracedSim(config, plans, costs, fairness["interval"], fairness["intervals"], watch)
    sim.run()
    start = sim.origin
    last = max(cycle for cycle, _ in sim.iterations)
    count = min(fairness["intervals"], (last - start) // fairness["interval"])
    table = study.interval_table(sim, start, fairness["interval"], count)
    return spec, streams, sim, table, count


def topup_lines(sim):
    """How the top-ups fell: alone or in consecutive cycles, and how many streams were active."""
    if not sim.topups:
        return ["top-ups: none"]
    runs = []
    for cycle, active in sim.topups:
        if runs and runs[-1][1] == cycle - 1:
            runs[-1][1] = cycle
            runs[-1][2] += 1
            runs[-1][3] = min(runs[-1][3], active)
        else:
            runs.append([cycle, cycle, 1, active])
    in_runs = sum(run[2] for run in runs if run[2] > 1)
    fewest = sum(1 for _, active in sim.topups if active <= 4)
    return [f"top-ups: {len(sim.topups)}, {in_runs} of them in runs of consecutive cycles, "
            f"longest run {max(run[2] for run in runs)}, {fewest} with at most 4 streams active, "
            f"{sum(active for _, active in sim.topups) / len(sim.topups):.1f} streams active on "
            f"average"]


def rows_of(spec, streams, sim, table, count):
    weights = {s: v["weight"] for s, v in streams.items()}
    total_weight = sum(weights.values())
    rows = []
    for k in range(count):
        total = sum(table[k])
        for s in sorted(streams):
            w = weights[s]
            due = total * w / total_weight
            served = table[k][s]
            leglen = streams[s]["leglen"]
            rows.append({
                "stream": s, "weight": w, "interval": k, "due": due, "served": served,
                "deviation": (served - due) / due, "floor": nearest_legs(due, leglen) / due,
                "deficit_start": sim.boundary_deficits[k][s],
                "deficit_end": sim.boundary_deficits[k + 1][s],
                **{kind: sim.tally[k][s][kind]
                   for kind in ITERATION_KINDS + CYCLE_KINDS + EVENT_KINDS}})
    return rows


def summary(rows, tolerance):
    """Worst deviation per weight, and the iteration kinds summed over every interval."""
    lines = []
    for w in sorted({r["weight"] for r in rows}):
        mine = [r for r in rows if r["weight"] == w]
        worst = max(mine, key=lambda r: abs(r["deviation"]))
        over = [r for r in mine if abs(r["deviation"]) > tolerance]
        above_floor = [r for r in mine if abs(r["deviation"]) > max(tolerance, r["floor"])]
        served = sum(r["served"] for r in mine) or 1
        kinds = ", ".join(f"{kind} {100 * sum(r[kind] for r in mine) / served:.1f}%"
                          for kind in ITERATION_KINDS)
        lines.append(f"weight {w}: worst {100 * worst['deviation']:+.1f}% (stream "
                     f"{worst['stream']}, interval {worst['interval']}, floor "
                     f"{100 * worst['floor']:.1f}%), {len(over)} of {len(mine)} stream intervals "
                     f"beyond {100 * tolerance:.0f}%, {len(above_floor)} beyond both it and "
                     f"the floor")
        lines.append(f"  iterations served: {kinds}")
        held = sum(r["held_unasked"] + r["held_elsewhere"] for r in mine)
        lines.append(f"  credit {sum(r['credit'] for r in mine)}, of it while the head could not "
                     f"be dispatched {sum(r['credit_blocked'] for r in mine)}, credit cut "
                     f"{sum(r['credit_cut'] for r in mine)} at "
                     f"{sum(r['handover_cuts'] for r in mine)} hand-overs")
        low = min(min(r["deficit_start"], r["deficit_end"]) for r in mine)
        high = max(max(r["deficit_start"], r["deficit_end"]) for r in mine)
        lines.append(f"  deficit range {low} to {high}, iterations in legs held over share {held}, "
                     f"stops {sum(r['stops'] for r in mine)}, "
                     f"truncations on an engine {sum(r['trunc_engine'] for r in mine)}, loads "
                     f"aborted {sum(r['trunc_abort'] for r in mine)}, from a context "
                     f"{sum(r['trunc_saved'] for r in mine)}, never dispatched "
                     f"{sum(r['trunc_waiting'] for r in mine)}")
    return lines


def never_lines(sim, weights):
    """Windows never dispatched, by weight: the credit cut at their hand-over, their stream's
    D, and the cycles they could be dispatched within and over their share."""
    lines = []
    for w in sorted(set(weights.values())):
        mine = [r for r in sim.never if weights[r["stream"]] == w]
        if not mine:
            lines.append(f"weight {w}: no window never dispatched")
            continue
        within = sum(r["within"] for r in mine)
        over = sum(r["over"] for r in mine)
        cut = [r for r in mine if r["cut_before"] > 0]
        per_stream = Counter(r["stream"] for r in mine)
        lines.append(f"weight {w}: {len(mine)} never dispatched "
                     f"({', '.join(f'stream {s} {n}' for s, n in sorted(per_stream.items()))}), "
                     f"{len(cut)} after a credit cut at the hand-over "
                     f"({sum(r['cut_before'] for r in cut)} iterations cut), mean D "
                     f"{sum(r['deficit_ready'] for r in mine) / len(mine):+.1f} at ready and "
                     f"{sum(r['deficit_end'] for r in mine) / len(mine):+.1f} at the commit, "
                     f"dispatchable {within / len(mine):.0f} cycles within its share and "
                     f"{over / len(mine):.0f} over it on average")
    return lines


def split_deviation(rows, total_weight):
    """Each row's deviation in iterations as a deficit term and a credit term.

    A stream is served the credit it keeps plus the fall of its deficit, and it is due its
    weighted part of the same sums over every stream. The deficit term is the stream's own
    fall less its weighted part of all falls, and the credit term likewise for the credit
    kept. With every stream backlogged throughout, all get the same top-ups and no cut, so
    the credit term is zero."""
    for k in {r["interval"] for r in rows}:
        mine = [r for r in rows if r["interval"] == k]
        falls = sum(r["deficit_start"] - r["deficit_end"] for r in mine)
        kept = sum(r["credit"] - r["credit_cut"] for r in mine)
        for r in mine:
            share = r["weight"] / total_weight
            r["deficit_term"] = r["deficit_start"] - r["deficit_end"] - share * falls
            r["credit_term"] = r["credit"] - r["credit_cut"] - share * kept


def explained(rows, tolerance):
    """The deviations beyond the tolerance, by term and by what ran or waited."""
    lines = []
    for w in sorted({r["weight"] for r in rows}):
        mine = [r for r in rows if r["weight"] == w and abs(r["deviation"]) > tolerance]
        if not mine:
            continue
        gap = sum(abs(r["served"] - r["due"]) for r in mine)
        own = sum(abs(r["deficit_term"]) for r in mine)
        credit = sum(abs(r["credit_term"]) for r in mine)
        surplus = [r for r in mine if r["deviation"] > 0]
        shortfall = [r for r in mine if r["deviation"] < 0]
        held = sum(r["held_unasked"] + r["held_elsewhere"] + r["dispatched_over"]
                   for r in surplus)
        extra = sum(r["served"] - r["due"] for r in surplus)
        debt = sum(max(0, -r["deficit_start"]) for r in shortfall)
        short = sum(r["due"] - r["served"] for r in shortfall)
        lines.append(f"weight {w}: {len(mine)} intervals beyond {100 * tolerance:.0f}%, "
                     f"{gap:.0f} iterations off, deficit term {own:.0f}, credit term "
                     f"{credit:.0f}")
        if surplus:
            lines.append(f"  {len(surplus)} served over: {extra:.0f} iterations over, "
                         f"{held} iterations run in legs begun over share")
        if shortfall:
            lines.append(f"  {len(shortfall)} served under: {short:.0f} iterations under, "
                         f"{debt} iterations of debt brought in")
    return lines


def table_lines(rows, tolerance, everything):
    head = ("stream weight interval due served deviation floor D_start D_end "
            + " ".join(ITERATION_KINDS + CYCLE_KINDS + EVENT_KINDS))
    out = [head]
    for r in rows:
        if not everything and abs(r["deviation"]) <= tolerance:
            continue
        fields = [r["stream"], r["weight"], r["interval"], f"{r['due']:.1f}", r["served"],
                  f"{100 * r['deviation']:+.1f}%", f"{100 * r['floor']:.1f}%",
                  r["deficit_start"], r["deficit_end"]]
        fields += [r[kind] for kind in ITERATION_KINDS + CYCLE_KINDS + EVENT_KINDS]
        out.append(" ".join(str(f) for f in fields))
    return out


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("--cache", default="build/study")
    parser.add_argument("--quantum", type=int, default=sm.QUANTUM)
    parser.add_argument("--windows", type=int, default=None,
                        help="keep only this many windows per stream")
    parser.add_argument("--table", action="store_true",
                        help="print every stream interval, not only those beyond the tolerance")
    parser.add_argument("--watch", help="stream:interval whose decisions are printed")
    parser.add_argument("--json", help="write the rows to this file")
    study.add_model_options(parser)
    args = parser.parse_args(argv)
    watch = tuple(int(x) for x in args.watch.split(":")) if args.watch else None
    spec, streams, sim, table, count = run(args.case, args.cache, args.quantum, args.windows,
                                           watch, args)
    tolerance = spec["fairness"]["tolerance"]
    rows = rows_of(spec, streams, sim, table, count)
    split_deviation(rows, sum(v["weight"] for v in streams.values()))
    print(f"fair trace: {args.case}, quantum {args.quantum}, {count} intervals of {spec['fairness']['interval']} cycles from cycle {sim.origin}, "
          f"{sum(map(sum, table))} iterations")
    print("\n".join(summary(rows, tolerance)))
    print("deviations beyond the tolerance, in iterations:")
    print("\n".join(explained(rows, tolerance)))
    print("\n".join(topup_lines(sim)))
    print("windows never dispatched:")
    print("\n".join(never_lines(sim, {s: v["weight"] for s, v in streams.items()})))
    report = study.Report()
    study.engine_time(sim, report)
    print("\n".join(report.lines))
    print("\n".join(table_lines(rows, tolerance, args.table)))
    for cycle, text in sim.timeline:
        print(f"{cycle} {text}")
    if args.json:
        Path(args.json).write_text(json.dumps(rows))
    return 0


if __name__ == "__main__":
    sys.exit(main())
