#!/usr/bin/env python3
"""Checks a sharing run: scheduler trace, timing-dependent frames, counters, shares and rings."""

import argparse
import json
import re
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import hb_engine as he  # noqa: E402
import hb_gf2  # noqa: E402
import hb_sched_model as sm  # noqa: E402
import hb_sched_trace as st  # noqa: E402
import hb_stream as hs  # noqa: E402
import hb_top_guard  # noqa: E402
import hb_top_random  # noqa: E402
import hb_top_share as ts  # noqa: E402
import hb_top_vectors as tv  # noqa: E402

LATE_BIT = 50
TRUNC_BIT = 51
TIMING_MASK = ~((1 << LATE_BIT) | (1 << TRUNC_BIT)) & ((1 << 64) - 1)
IRQ_DEADLINE = 1 << 2
IRQ_UNCONV = 1 << 3
# A window committed this close to its deadline may carry either late flag,
# because the commit cycle is taken a cycle or two after cmt_done.
LATE_MARGIN = 2


class Verdicts:
    def __init__(self, name):
        self.name = name
        self.failed = False
        self.count = 0

    def say(self, suffix, passed, detail):
        print(f"{'PASS' if passed else 'FAIL'} {self.name}_{suffix}: {detail}", flush=True)
        self.failed |= not passed
        self.count += 1


def verdicts_asked(spec):
    """Suffixes of the verdicts that a sharing case asks for, in the order they are given."""
    asked = ["sched", "frames"]
    if spec.get("edf_edge"):
        asked.append("edf_edge")
    asked.append("counters")
    if "fairness" in spec:
        asked += ["share", "whole", "order"]
    if "weight_change" in spec:
        asked.append("weight")
        if spec["weight_change"].get("while_running"):
            asked.append("boundary")
    if "stop_check" in spec:
        asked.append("stop")
    if "guard_check" in spec:
        asked.append("guard")
    if "offer_check" in spec:
        asked.append("offer")
    if spec.get("resume_first"):
        asked.append("resume")
    if "fairness" in spec:
        asked.append("idle")
    if "ring_max" in spec:
        asked.append("rings")
    if "overload" in spec:
        asked.append("overload")
    return asked


def header_fields(header):
    return {
        "stream": header & 0xF,
        "wseq": (header >> 16) & 0xFFFF,
        "iterations": (header >> 32) & 0xFF,
        "legs": (header >> 40) & 0x1F,
        "solutions": (header >> 45) & 0x7,
        "unconverged": (header >> 48) & 1,
        "late": (header >> LATE_BIT) & 1,
        "truncated": (header >> TRUNC_BIT) & 1,
    }


def missed(fields):
    """A window misses its deadline when it is truncated or committed after it."""
    return bool(fields["late"] or fields["truncated"])


def nominal_misses(received, overloaded):
    """Header fields of every frame of the other streams that missed its deadline."""
    return [fields for stream, frames in sorted(received.items()) if stream != overloaded
            for fields in (header_fields(beats[0]) for beats in frames) if missed(fields)]


def read_dumps(log_text):
    dumps = {}
    for match in re.finditer(r"^DUMP ([0-9a-fA-F]{4}) ([0-9a-fA-F]{8}) (\d)", log_text, re.M):
        if match.group(3) != "0":
            raise ValueError(f"DUMP read of {match.group(1)} answered {match.group(3)}")
        dumps[int(match.group(1), 16)] = int(match.group(2), 16)
    return dumps


def feeds_of(spec):
    host = tv.Host()
    _, feeds = ts.build_feeds(spec, host, tv.ClassTables())
    return feeds


def never_dispatched(feed, window, carry):
    """Frame of a window committed at its deadline without an engine."""
    result = he.Result(0, 0, 0, True, False, None, True, {}, [])
    beats = [hs.frame_header(window.stream, window.wseq, result, window.erase)]
    zero_data = np.zeros(feed.code_class.n, dtype=np.uint8)
    zero_meas = np.zeros(feed.code_class.m, dtype=np.uint8)
    for _ in range(hs.COMMIT_ROUNDS):
        beats += hs.pack_bits(zero_data)
        beats += hs.pack_bits(zero_meas)
    folded = carry.copy()
    for t in range(hs.COMMIT_ROUNDS):
        folded ^= window.events[:, t]
    return beats, folded


def check_loose_frames(feed, received):
    """Each frame against the model decode cut where the header says the window ended."""
    problems = []
    model = hs.StreamModel(feed.stream, feed.code_class.m)
    model.enable()
    sspec = feed.spec
    cut = {"full": 0, "truncated": 0, "never": 0, "unconverged": 0, "extra_leg": 0}
    pending = list(received)
    for _, _, drop, packet in feed.run.packets():
        if drop:
            continue
        model.accept(packet)
        for window in model.ready_windows():
            if not pending:
                return problems, cut
            problems += check_one(feed, model, window, pending.pop(0), cut)
    return problems, cut


def check_one(feed, model, window, beats, cut):
    """One timing-dependent frame, with the stream model's carry moved on past it."""
    problems = []
    sspec = feed.spec
    fields = header_fields(beats[0])
    if fields["unconverged"]:
        cut["unconverged"] += 1
    if fields["truncated"] and fields["legs"] == 0:
        cut["never"] += 1
        expected, model.carry = never_dispatched(feed, window, model.carry)
        model.released = max(model.released, hs.COMMIT_ROUNDS * (window.wseq + 1))
    else:
        stop = fields["iterations"] if fields["truncated"] else None
        cut["truncated" if stop is not None else "full"] += 1

        def decoder(graph, cls, win, stop=stop):
            return he.decode(graph, cls, win, stop_after=stop)

        frame = hs.decode_window(model, window, feed.code_class, sspec.get("seed", 0),
                                 sspec.get("solutions", 1), sspec.get("cap", 200), 0,
                                 decoder=decoder)
        expected = frame.beats
    if len(expected) != len(beats):
        problems.append(f"stream {feed.stream} window {window.wseq}: {len(beats)} beats, "
                        f"expected {len(expected)}")
        return problems
    # A window cut at a leg boundary may have completed the next leg's initial
    # pass before it ends. That pass writes no decision, so we take one more
    # leg in the header as the same frame and count the case.
    legs_field = 0x1F << 40
    if (fields["truncated"] and fields["legs"] == ((expected[0] >> 40) & 0x1F) + 1
            and (beats[0] & ~legs_field & TIMING_MASK)
            == (expected[0] & ~legs_field & TIMING_MASK)):
        cut["extra_leg"] += 1
        expected = [beats[0]] + list(expected[1:])
    for i, (got, want) in enumerate(zip(beats, expected)):
        mask = TIMING_MASK if i == 0 else (1 << 64) - 1
        if (got & mask) != (want & mask):
            where = (f"cut at {fields['iterations']}" if fields["truncated"] else "whole")
            problems.append(f"stream {feed.stream} window {window.wseq} ({where}): beat {i} "
                            f"is {got:016x}, model {want:016x}")
            break
    return problems


def check_exact_frames(feed, received):
    """GF(2) check of converged frames, carry from the previous received frame.

    A frame committed from an engine leaves its round-3 measurement flips as
    the carry. A window that never ran (truncated with no leg) has its events
    of rounds 0 to 3 folded into the carry instead.
    """
    problems = []
    checked = 0
    carry = np.zeros(feed.code_class.m, dtype=np.uint8)
    for frame, beats in zip(feed.frames, received):
        data, meas = tv.unpack_frame(beats, feed.code_class.n, feed.code_class.m)
        fields = header_fields(beats[0])
        if not fields["unconverged"]:
            if not hb_gf2.reproduces_events(feed.code_class.code.h(), data, meas, carry,
                                            frame.events):
                problems.append(f"stream {feed.stream} window {frame.wseq}: corrections do not "
                                "reproduce the events")
            checked += 1
        if fields["truncated"] and fields["legs"] == 0:
            events = np.asarray(frame.events, dtype=np.uint8)
            for t in range(hs.COMMIT_ROUNDS):
                carry = carry ^ events[:, t]
        else:
            carry = meas[:, hs.COMMIT_ROUNDS - 1].copy()
    return problems, checked


def share_table(out, spec, weights):
    cfg = spec["fairness"]
    length, count, tolerance = cfg["interval"], cfg["intervals"], cfg["tolerance"]
    streams = sorted(weights)
    start = max(out.win_cycles[s][0] for s in streams)
    last = max(cycle for cycle, _ in out.iterations)
    problems = []
    if start + count * length > last:
        problems.append(f"the run ends at cycle {last}, before {count} intervals of {length} "
                        f"cycles from cycle {start}")
    table = st.interval_shares(out, start, length, count)
    total_weight = sum(weights[s] for s in streams)
    worst = {}
    print(f"shares per {length}-cycle interval from cycle {start} (saturated weights sum "
          f"{total_weight}, limit {100 * tolerance:.0f}% of the stream's own weighted share)")
    print("interval stream weight iterations share% weighted% deviation%own deviation_pp")
    for k, row in enumerate(table):
        total = sum(row)
        if total == 0:
            problems.append(f"interval {k}: no iterations")
            continue
        for s in streams:
            weighted = weights[s] / total_weight
            share = row[s] / total
            relative = (share - weighted) / weighted
            points = 100 * (share - weighted)
            print(f"{k} {s} {weights[s]} {row[s]} {100 * share:.3f} {100 * weighted:.3f} "
                  f"{100 * relative:+.2f} {points:+.3f}")
            key = weights[s]
            if key not in worst or abs(relative) > abs(worst[key][0]):
                worst[key] = (relative, points, k, s)
            if abs(relative) > tolerance:
                problems.append(f"interval {k} stream {s} weight {weights[s]}: share "
                                f"{100 * share:.2f}%, weighted {100 * weighted:.2f}%, "
                                f"{100 * relative:+.1f}% of its own share")
    for weight, (relative, points, k, s) in sorted(worst.items()):
        print(f"worst at weight {weight}: {100 * relative:+.2f}% of its own share "
              f"({points:+.3f} points), stream {s} interval {k}")

    # the whole run, which has no leg granularity to excuse a bias
    whole = [sum(row[s] for row in table) for s in range(sm.STREAMS)]
    grand = sum(whole) or 1
    whole_problems = []
    print("stream weight iterations whole-run share% weighted% deviation%own deviation_pp")
    for s in streams:
        weighted = weights[s] / total_weight
        share = whole[s] / grand
        relative = (share - weighted) / weighted
        print(f"{s} {weights[s]} {whole[s]} {100 * share:.3f} {100 * weighted:.3f} "
              f"{100 * relative:+.2f} {100 * (share - weighted):+.3f}")
        if abs(relative) > tolerance:
            whole_problems.append(f"stream {s} weight {weights[s]}: whole-run share "
                                  f"{100 * share:.2f}%, {100 * relative:+.1f}% of its own share")

    # a heavier weight never gets fewer iterations than a lighter one
    inversions = []
    for k, row in enumerate(table):
        for a in streams:
            for b in streams:
                if weights[a] > weights[b] and row[a] < row[b]:
                    inversions.append(f"interval {k}: stream {a} (weight {weights[a]}) got "
                                      f"{row[a]}, stream {b} (weight {weights[b]}) {row[b]}")
    return problems, worst, whole_problems, inversions


def load_report(out, first, last):
    span = max(1, last - first)
    engine_total = sum(out.engine_cycles.values()) or 1
    parts = ", ".join(f"{kind} {100 * cycles / engine_total:.1f}%"
                      for kind, cycles in sorted(out.engine_cycles.items()))
    print(f"engine time: {parts}")
    print(f"engine time on saves {100 * out.save_cycles / engine_total:.1f}% and on restores "
          f"{100 * out.restore_cycles / engine_total:.1f}% ({out.save_cycles} and "
          f"{out.restore_cycles} engine cycles over {span} cycles), {out.resumes} resumes, "
          f"{out.stops} stop requests ({out.lapsed_stops} lapsed)")
    return out.engine_cycles.get("idle", 0) / engine_total


def ring_check(out, stream, period, ring_max):
    """Window w must be committed before round 4 w + ring_max of its stream arrives."""
    problems = []
    worst = 0
    for window in out.windows:
        if window.stream != stream or window.committed is None:
            continue
        arrivals = (window.committed - window.ready) // period
        occupancy = 8 + arrivals
        worst = max(worst, occupancy)
        if occupancy > ring_max:
            problems.append(f"stream {stream} window {window.wseq} committed "
                            f"{window.committed - window.ready} cycles after ready: ring holds "
                            f"{occupancy} rounds")
    return problems, worst


def weight_check(out, spec, verdicts, trace=None):
    """The written weight must be in force from the stream's next dispatch on."""
    change = spec["weight_change"]
    stream = change["stream"]
    writes = [(c, w) for c, s, w in out.weight_writes if s == stream and c > out.first_cycle]
    later = []
    reason = f"no weight write to stream {stream} in the trace"
    if writes:
        written = writes[0][0]
        later = [c for c, s, _, _, _, _ in out.dispatch_log if s == stream and c > written]
        reason = f"stream {stream} never dispatched after the weight write"
    if not later:
        # the boundary check needs the write too, so it fails with the same reason
        verdicts.say("weight", False, reason)
        if change.get("while_running"):
            verdicts.say("boundary", False, reason)
        return
    start = max(out.win_cycles[s][0] for s in out.win_cycles)
    end = min(out.win_cycles[s][-1] for s in out.win_cycles)

    def share(first, last):
        mine = sum(1 for c, s in out.iterations if first <= c < last and s == stream)
        total = sum(1 for c, _ in out.iterations if first <= c < last)
        return mine / max(1, total), total

    before, before_total = share(start, written)
    after, after_total = share(later[0], end)
    weights = {s: 1 for s in out.win_cycles}
    old_share = 1 / len(weights)
    weights[stream] = change["weight"]
    new_share = change["weight"] / sum(weights.values())
    print(f"stream {stream}: share {100 * before:.1f}% of {before_total} iterations before the "
          f"write at cycle {written} (weighted {100 * old_share:.1f}%), "
          f"{100 * after:.1f}% of {after_total} from its next dispatch at cycle {later[0]} "
          f"(weighted {100 * new_share:.1f}%)")
    verdicts.say("weight", True, f"weight {change['weight']} written at cycle {written}, next "
                 f"dispatch at cycle {later[0]}, share {100 * before:.1f}% before and "
                 f"{100 * after:.1f}% after (decisions checked by the replay)")
    if change.get("while_running"):
        boundary_check(out, trace, change, written, verdicts)


def boundary_check(out, trace, change, written, verdicts):
    """A weight written while the stream's window runs is in force from the first commit or
    dispatch of the stream after the write, so every later top-up credits the new weight."""
    stream = change["stream"]
    problems = []
    running = [w for w in out.windows if w.stream == stream and w.first_dispatch is not None
               and w.first_dispatch < written and w.committed is not None
               and w.committed > written]
    if not running:
        verdicts.say("boundary", False, f"no window of stream {stream} ran across the write at "
                     f"cycle {written}")
        return
    committed = running[0].committed
    dispatches = [c for c, s, _, _, _, _ in out.dispatch_log if s == stream and c > written]
    sample = min([committed] + dispatches[:1])
    by_commit = sample == committed and not (dispatches and dispatches[0] == committed)
    following = [c for c in dispatches if c > committed]
    gap_end = following[0] if following else out.last_cycle
    print(f"stream {stream}: weight {change['weight']} written at {written}, window "
          f"{running[0].wseq} committed at {committed}, first sample by "
          f"{'the commit' if by_commit else 'a dispatch'} at {sample}, next dispatch after the "
          f"commit at {gap_end}")
    if change.get("sample") == "commit" and not by_commit:
        problems.append(f"the stream was dispatched at {sample}, before the commit at "
                        f"{committed}, so the commit sample is not exercised")

    # B steps by the credit less the stream's iterations between two records
    ticks = {}
    for cycle, s in out.iterations:
        if s == stream:
            ticks[cycle] = ticks.get(cycle, 0) + 1
    later_writes = [c for c, s, _ in out.weight_writes if s == stream and c > written]
    last = later_writes[0] if later_writes else out.last_cycle
    credit = sm.QUANTUM * change["weight"]
    records = []
    for cycle, events in trace:
        if cycle > last:
            break
        tags = {name: args for name, args in events}
        if "BALANCES" in tags:
            records.append((cycle, "TOPUP" in tags, tags["BALANCES"][stream]))
    checked = 0
    in_gap = 0
    for (before_cycle, _, before), (cycle, topup, after) in zip(records, records[1:]):
        if not topup or cycle <= sample:
            continue
        if max(before, after) >= sm.BALANCE_MAX or min(before, after) <= sm.DEFICIT_MIN:
            continue
        used = sum(n for c, n in ticks.items() if before_cycle < c <= cycle)
        checked += 1
        in_gap += int(committed < cycle < gap_end)
        if after - before + used != credit:
            problems.append(f"top-up at cycle {cycle} credits {after - before + used}, weight "
                            f"{change['weight']} gives {credit}")
    if not checked:
        problems.append(f"no top-up after the first sample at {sample}")
    if change.get("sample") == "commit" and not in_gap:
        problems.append(f"no top-up between the commit at {committed} and the next dispatch at "
                        f"{gap_end}")
    for line in problems[:20]:
        print(f"  {line}")
    verdicts.say("boundary", not problems,
                 f"{len(problems)} problems" if problems else
                 f"{checked} top-ups from the first sample at cycle {sample} on credit weight "
                 f"{change['weight']}, {in_gap} of them between the commit and the next dispatch")


def trace_values(trace, tag, cycle):
    """The last DEFICITS or BALANCES record of the trace at or before cycle."""
    found = None
    for when, events in trace:
        if when > cycle:
            break
        for name, args in events:
            if name == tag:
                found = args
    return found


def running_window(out, stream, cycle):
    """The stream's window that was dispatched by the cycle and not yet committed, if any."""
    return next((w for w in out.windows if w.stream == stream and w.first_dispatch is not None
                 and w.first_dispatch <= cycle and (w.committed is None or w.committed > cycle)),
                None)


def iterations_seen(out, window, cycle):
    """Iterations of the window as the rules saw them URGENCY_LAG cycles before the cycle."""
    return sum(1 for when, s in out.iterations
               if s == window.stream and window.first_dispatch <= when < cycle - sm.URGENCY_LAG)


def covered_check(out, trace, cfg, stop, problems):
    """The covered window was a stop candidate clear of the deadline threshold, and was left
    alone."""
    cycle, e, engines = stop
    covered = cfg["covered"]
    window = running_window(out, covered, cycle)
    slot = next((i for i, (s, _, _) in enumerate(engines) if s == covered), None)
    if window is None or slot is None:
        problems.append(f"stream {covered} runs no window at the stop in cycle {cycle}")
        return
    _, leg_done, leglen = engines[slot]
    deficits = trace_values(trace, "DEFICITS", cycle)
    balances = trace_values(trace, "BALANCES", cycle - sm.URGENCY_LAG)
    if deficits is None or balances is None:
        problems.append("the trace gives no deficits or balances before the stop")
        return
    longest = max(length for s, _, length in engines if s is not None)

    def clearance(w):
        """Cycles by which the window is clear of missing its deadline if stopped, and its
        iterations left, as the rules saw them URGENCY_LAG cycles before the stop."""
        done = iterations_seen(out, w, cycle)
        rest = w.cap - done
        return (w.deadline - cycle) - (sm.work_cost(rest) + sm.STOP_COST
                                       + sm.ITER_COST * longest), rest, done

    margin, left, done = clearance(window)
    # every other candidate would miss its deadline if stopped, so only the
    # balance rule keeps the stop off the covered window
    for other, _, _ in engines:
        if other is None or other == covered:
            continue
        current = running_window(out, other, cycle)
        if current is None:
            continue
        other_margin, _, _ = clearance(current)
        print(f"stream {other} at the stop: {other_margin} cycles clear of the deadline threshold")
        if other_margin >= 0:
            problems.append(f"stream {other} could be stopped without harm, so the stop rules "
                            "need not reach the balance rule")
    print(f"stream {covered} at the stop: {done} of {window.cap} iterations done, D "
          f"{deficits[covered]} against {leglen - leg_done} left in its leg, B "
          f"{balances[covered]} against {left} left in the window, {margin} cycles clear of "
          f"the deadline threshold, engine {slot}")
    # the premises that make the window a candidate that only its balance protects
    if deficits[covered] > leglen - leg_done:
        problems.append(f"stream {covered} is within its share at the stop (D "
                        f"{deficits[covered]}), so the scenario does not test the balance rule")
    if balances[covered] < left:
        problems.append(f"stream {covered}'s balance {balances[covered]} does not cover the "
                        f"{left} iterations left")
    if not 0 <= margin < cfg.get("margin_max", 600):
        problems.append(f"stream {covered} is {margin} cycles clear of the deadline threshold, "
                        f"outside 0 to {cfg.get('margin_max', 600)}")
    if e == slot:
        problems.append(f"the stop went to stream {covered}, whose balance covers its window")
    if window.stops:
        problems.append(f"stream {covered} window {window.wseq} was stopped {window.stops} "
                        "times")


def covered_urgent_check(out, trace, cfg, stop, weights, problems):
    """The watched window was urgent at the stop, every engine ran a window that its stream's
    balance covered, and the stop went to the covered window whose stop lands first."""
    cycle, e, engines = stop
    watched = cfg["stream"]
    deficits = trace_values(trace, "DEFICITS", cycle)
    lagged = trace_values(trace, "DEFICITS", cycle - sm.URGENCY_LAG)
    balances = trace_values(trace, "BALANCES", cycle - sm.URGENCY_LAG)
    if deficits is None or lagged is None or balances is None:
        problems.append("the trace gives no deficits or balances before the stop")
        return

    # the waiting window was urgent, and was dispatched as urgent
    window = next((w for w in out.windows if w.stream == watched), None)
    if window is None:
        problems.append(f"stream {watched} has no window")
        return
    # The trace writes deficits only with a top-up, a dispatch or a stop
    # request, so the quantum that a stream back from idle gets at once shows
    # only in the next record. Add it here when it fell after the lagged record.
    seen = lagged[watched]
    recorded = max((when for when, events in trace if when <= cycle - sm.URGENCY_LAG
                    and any(name == "DEFICITS" for name, _ in events)), default=None)
    fresh = (window.wseq == 0 and seen == 0 and recorded is not None
             and window.head_from is not None
             and recorded < window.head_from - 1 <= cycle - sm.URGENCY_LAG)
    if fresh:
        seen = sm.QUANTUM * weights[watched]
        print(f"stream {watched}: quantum at once in cycle {window.head_from - 1}, after the "
              f"record of cycle {recorded}")
    latest = sm.latest_start(window.deadline, window.cap or cfg.get("cap", 200), 0, seen)
    print(f"stream {watched} at the stop: D {seen} {sm.URGENCY_LAG} cycles before, "
          f"latest start {latest}; window 0 ready at {window.ready}, dispatched at "
          f"{window.first_dispatch}, committed at {window.committed}, deadline {window.deadline}")
    if seen <= 0 or cycle < latest:
        problems.append(f"stream {watched} was not urgent at the stop in cycle {cycle}")
    classes = [cls for when, s, _, resume, cls, _ in out.dispatch_log
               if s == watched and not resume]
    if classes[:1] != [sm.URGENT]:
        problems.append(f"stream {watched} was dispatched in class {classes[:1]}, not as urgent")

    # every running window covered, and the stop that lands first among the candidates
    candidates = []
    for slot, (stream, leg_done, leglen) in enumerate(engines):
        running = running_window(out, stream, cycle) if stream is not None else None
        if running is None:
            problems.append(f"engine {slot} runs no window at the stop, so no stop was needed")
            continue
        left = running.cap - iterations_seen(out, running, cycle)
        covered = balances[stream] >= left
        candidate = deficits[stream] <= leglen - leg_done
        print(f"engine {slot}: stream {stream}, {leg_done} of {leglen} iterations of its leg "
              f"done, D {deficits[stream]}, B {balances[stream]} against {left} left in the "
              f"window, {'covered' if covered else 'not covered'}"
              f"{', a candidate' if candidate else ''}")
        if not covered:
            problems.append(f"stream {stream}'s balance does not cover its window, so the stop "
                            "need not reach the covered group")
        if candidate:
            candidates.append((leglen - leg_done,
                               Fraction(balances[stream], max(1, weights[stream])), slot))
    if len(candidates) < 2:
        problems.append(f"{len(candidates)} stop candidates, so the pick among covered windows "
                        "is not tested")
    elif e != min(candidates)[2]:
        problems.append(f"the stop went to engine {e}, the rules pick engine {min(candidates)[2]}")
    stopped = running_window(out, engines[e][0], cycle) if engines[e][0] is not None else None
    if stopped is None or stopped.stops != 1:
        problems.append(f"the stopped window was saved {stopped.stops if stopped else 0} times, "
                        "once expected")


def path_frames(feed, iterations, never):
    """Frames of the stream's windows with window 0 cut at its deadline, committed from its
    engine after the given iterations or, with never set, as a never-dispatched window."""
    model = hs.StreamModel(feed.stream, feed.code_class.m)
    model.enable()
    sspec = feed.spec
    frames = []
    for _, _, drop, packet in feed.run.packets():
        if drop:
            continue
        model.accept(packet)
        for window in model.ready_windows():
            if window.wseq == 0 and never:
                beats, model.carry = never_dispatched(feed, window, model.carry)
                model.released = max(model.released, hs.COMMIT_ROUNDS)
                frames.append(beats)
                continue
            stop = iterations if window.wseq == 0 else None

            def decoder(graph, cls, win, stop=stop):
                return he.decode(graph, cls, win, stop_after=stop)

            frame = hs.decode_window(model, window, feed.code_class, sspec.get("seed", 0),
                                     sspec.get("solutions", 1), sspec.get("cap", 200), 0,
                                     decoder=decoder)
            frames.append(frame.beats)
    return frames


def same_frame(got, want):
    return len(got) == len(want) and all(
        (a & (TIMING_MASK if i == 0 else (1 << 64) - 1))
        == (b & (TIMING_MASK if i == 0 else (1 << 64) - 1))
        for i, (a, b) in enumerate(zip(got, want)))


def loading_check(out, trace, cfg, problems, feeds=(), received=None):
    """The watched window's loading truncation point passed while it loaded: the load was
    aborted and the window committed as one that never ran, or the start met the abort
    request and won, and either way the frame left by the deadline."""
    watched = cfg["stream"]
    window = next((w for w in out.windows if w.stream == watched), None)
    if window is None or window.first_dispatch is None:
        problems.append(f"stream {watched} window 0 was never dispatched")
        return
    dispatch = window.first_dispatch
    engine = next(e for c, s, e, _, _, _ in out.dispatch_log if s == watched and c == dispatch)
    state_at_dispatch = None
    started = requested = aborted = None
    for when, events in trace:
        for name, args in events:
            if not args or args[0] != engine:
                continue
            if name == "ESTATE" and when < dispatch:
                state_at_dispatch = args[1]
            elif when < dispatch:
                continue
            elif name == "ESTATE" and args[1] == sm.ESTATE_RUNNING and started is None:
                started = when
            elif name == "LOAD_ABORT_REQ" and requested is None:
                requested = when
            elif name == "LOAD_ABORT" and aborted is None:
                aborted = when
    beside = state_at_dispatch == sm.ESTATE_STOPPED
    print(f"stream {watched} window 0: ready {window.ready}, dispatched at {dispatch} to engine "
          f"{engine}{' beside its save' if beside else ''}, load abort requested at "
          f"{requested}, aborted at {aborted}, started at {started}, deadline "
          f"{window.deadline}, committed at {window.committed}")
    if cfg.get("beside_save") and not beside:
        problems.append(f"engine {engine} was not being saved at the dispatch")
    if requested is None:
        problems.append("no load abort was requested")
        return
    start_won = started is not None and (aborted is None or started < aborted)
    if start_won and started > requested + sm.DEFS["HB_CTX_ABORT_LAT"]:
        problems.append(f"the start at {started} came {started - requested} cycles after the "
                        f"abort request, past the answer bound of "
                        f"{sm.DEFS['HB_CTX_ABORT_LAT']}")
    if not start_won and aborted is None:
        problems.append("the load abort request was never answered")
    if window.committed is None or window.committed > window.deadline:
        problems.append(f"stream {watched} window 0 committed at {window.committed}, after its "
                        f"deadline {window.deadline}")

    # The two paths leave different frames and carries, so the next window
    # tells them apart.
    feed = next(f for f in feeds if f.stream == watched)
    got = (received or {}).get(watched, [])
    if len(got) < 2:
        problems.append(f"stream {watched}: {len(got)} frames, two needed")
        return
    fields = header_fields(got[0][0])
    print(f"stream {watched} window 0 frame: iterations {fields['iterations']}, legs "
          f"{fields['legs']}, late {fields['late']}, truncated {fields['truncated']}; "
          f"{'the start won' if start_won else 'the load was aborted'}")
    if not fields["truncated"] or fields["late"]:
        problems.append(f"stream {watched} window 0 has truncated {fields['truncated']} and "
                        f"late {fields['late']}, expected truncated and not late")
    engine_path = path_frames(feed, fields["iterations"], never=False)
    never_path = path_frames(feed, 0, never=True)
    if same_frame(engine_path[1], never_path[1]):
        problems.append(f"stream {watched} window 1 decodes the same after either path, so the "
                        "scenario cannot tell them apart")
    expected = engine_path if start_won else never_path
    for wseq in (0, 1):
        if not same_frame(got[wseq], expected[wseq]):
            problems.append(f"stream {watched} window {wseq} differs from the frame of the "
                            f"{'engine' if start_won else 'never-dispatched'} path")


def stop_check(out, spec, feeds, verdicts, trace=None, received=None):
    """The first stop after the watched window is ready goes where the stop rules say."""
    cfg = spec["stop_check"]
    watched = cfg["stream"]
    loose = {feed.stream for feed in feeds if feed.loose}
    # an earlier window of the watched stream may only set up its credit
    first_window = cfg.get("from_window", 0)
    cycles = sorted(out.win_cycles.get(watched, [0]))
    ready = cycles[min(first_window, len(cycles) - 1)]
    stops = [entry for entry in out.stop_log if entry[0] >= ready]
    windows = [w for w in out.windows if w.stream == watched and w.wseq >= first_window]
    problems = []
    if not stops:
        problems.append(f"no stop request after stream {watched} became ready at {ready}")
    else:
        cycle, e, engines = stops[0]
        stream, done, leglen = engines[e]
        print(f"first stop after cycle {ready}: engine {e} (stream {stream}, {done} of {leglen} "
              f"iterations of its leg done) at cycle {cycle}; engines {engines}")
        if stream not in loose and cfg["kind"] != "covered_urgent":
            problems.append(f"the stop went to stream {stream}, which is not over its share")
        if cfg["kind"] == "leg_start" and done > 1:
            problems.append(f"the stopped engine had done {done} iterations of its leg")
        if cfg["kind"] == "covered":
            covered_check(out, trace, cfg, stops[0], problems)
        if cfg["kind"] == "covered_urgent":
            weights = {feed.stream: feed.spec.get("weight", 1) for feed in feeds}
            covered_urgent_check(out, trace, cfg, stops[0], weights, problems)
        if cfg["kind"] == "lands_first":
            sooner = [(s, d, length) for s, d, length in engines
                      if s is not None and s not in loose and length - d < leglen - done]
            if not sooner:
                problems.append("no nominal window's stop would have landed first")
            else:
                print(f"nominal windows whose stops would have landed first: {sooner}")
    if cfg["kind"] == "trunc_loading":
        loading_check(out, trace, cfg, problems, feeds, received)
    for stream in cfg.get("on_time", [watched]):
        for window in (w for w in out.windows if w.stream == stream
                       and (stream != watched or w.wseq >= first_window)):
            if window.committed is None or window.committed > window.deadline:
                problems.append(f"stream {stream} window {window.wseq} committed at "
                                f"{window.committed}, deadline {window.deadline}")
    if not windows:
        problems.append(f"no window of stream {watched} in the trace")
    for line in problems:
        print(f"  {line}")
    verdicts.say("stop", not problems, f"{len(problems)} problems" if problems else
                 f"the stop rules held for stream {watched} ({cfg['kind']}), its windows on time")


def offer_check(out, trace, spec, verdicts):
    """Trains of announcements beside idle engines: each train's first offer within the decision
    latency, every window of a train given an engine, and the folded windows never."""
    cfg = spec["offer_check"]
    wins = {}
    offers = []
    dispatched = {}
    folded = set()
    engine_events = []
    for cycle, events in trace:
        for tag, args in events:
            if tag == "WIN":
                wins.setdefault(args[0], []).append((cycle, args[1]))
            elif tag == "ESTATE":
                engine_events.append((cycle, args[0], args[1]))
            elif tag == "DISP_OFFER":
                offers.append(cycle)
            elif tag == "DISP":
                dispatched.setdefault((args[0], args[2]), cycle)
                engine_events.append((cycle, args[1], None))
            elif tag == "TRUNC" and not args[2]:
                folded.add((args[0], args[1]))

    def free_engines(at):
        # idle, and no dispatch since the engine last changed state
        free = set(range(sm.ENGINES))
        for cycle, e, state in engine_events:
            if cycle >= at:
                break
            if state != sm.ESTATE_IDLE:
                free.discard(e)
            else:
                free.add(e)
        return free

    problems = []
    for k in cfg.get("folded", []):
        for s in sorted(wins):
            if len(wins[s]) <= k:
                problems.append(f"stream {s} has no window {k}")
                continue
            key = (s, wins[s][k][1])
            if key in dispatched or key not in folded:
                problems.append(f"stream {s} window {key[1]} was not committed without an engine")
    for k in cfg["trains"]:
        members = [(s, wins[s][k]) for s in sorted(wins) if len(wins[s]) > k]
        if len(members) != sm.STREAMS:
            problems.append(f"train of window {k}: {len(members)} streams announced it")
            continue
        first = min(cycle for _, (cycle, _) in members)
        last = max(cycle for _, (cycle, _) in members)
        free = free_engines(first)
        if len(free) != sm.ENGINES:
            problems.append(f"train of window {k}: engines {sorted(free)} free at its first "
                            f"announcement in cycle {first}, not all four")
        mine = [c for c in offers if c >= first]
        missing = [f"{s}:{wseq}" for s, (_, wseq) in members if (s, wseq) not in dispatched]
        if not mine:
            problems.append(f"train of window {k}: no dispatch offer after cycle {first}")
            continue
        wait = mine[0] - (first + sm.HEAD_LAG)
        during = sum(1 for c in mine if c <= last)
        ends = max((dispatched.get((s, wseq), 0) for s, (_, wseq) in members), default=0)
        print(f"train of window {k}: announced in cycles {first} to {last}, first offer in cycle "
              f"{mine[0]} ({wait} cycles after the first window could go), {during} offers "
              f"before the last announcement, last window of the train dispatched in cycle {ends}")
        if wait > st.SELECT_LATENCY:
            problems.append(f"train of window {k}: first offer {wait} cycles after the first "
                            f"window could go, past the decision latency of {st.SELECT_LATENCY}")
        if missing:
            problems.append(f"train of window {k}: never given an engine: {' '.join(missing)}")
    if out.idle_excess:
        problems.append(f"{out.idle_excess} engine cycles idle beside a dispatchable window "
                        "past the decision latency")
    for line in problems[:20]:
        print(f"  {line}")
    verdicts.say("offer", not problems,
                 f"{len(problems)} problems" if problems else
                 f"{len(cfg['trains'])} trains offered within the decision latency and every "
                 "window of them dispatched, no engine idle past the latency")


def resume_first_check(out, trace, verdicts):
    """A preempted window offered its resume in the first cycle in which its head shows
    preempted: the scheduler sees the end of the save a cycle after the port, and its offer
    shows on the port a cycle after it is made, so the offer comes two cycles after the save's
    end."""
    saves = {}
    for cycle, events in trace:
        for tag, args in events:
            if tag == "SAVE_DONE":
                saves.setdefault(args[0], []).append(cycle)
    found = [(cycle, stream, wseq, rank, second)
             for cycle, stream, wseq, resume, rank, second in out.offer_log
             if resume and cycle - 2 in saves.get(stream, [])]
    legal = 0
    for cycle, stream, wseq, rank, second in found:
        window = next((w for w in out.windows if w.stream == stream and w.wseq == wseq), None)
        if window is None:
            continue
        # a pair's running and loading points lie the running guard before the second
        # window's lane point
        run_guard = sm.GUARD_RUN
        load_guard = max(sm.GUARD_ABORT + sm.GUARD_LANE + sm.LANE_COMMIT * rank, sm.GUARD_RUN)
        if second:
            run_guard += sm.GUARD_LANE + sm.LANE_COMMIT * rank
            load_guard = run_guard
        resume_cut = run_guard + sm.RESUME_CUT
        new_cut = load_guard + sm.DISPATCH_CUT
        # the offer is made in the cycle before it shows on the port
        slack = window.deadline - (cycle - 1)
        # the case is only worth its name while the slack tells the two cut-offs apart
        legal += int(resume_cut <= slack < new_cut)
        print(f"stream {stream} window {wseq}: resume on the port at {cycle}, two cycles after "
              f"its save ended, offered {slack} cycles before its deadline at rank {rank} "
              f"(second window {second}, resume cut-off {resume_cut}, new-window cut-off "
              f"{new_cut})")
    verdicts.say("resume", legal > 0,
                 f"{legal} resumes offered in the first cycle their heads showed preempted, "
                 "inside their resume cut-off and past the new-window cut-off of their rank"
                 if legal else
                 f"no resume offered in the first cycle its head showed preempted inside its "
                 f"resume cut-off and past the new-window cut-off of its rank "
                 f"({len(found)} in all)")


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("--name", required=True)
    parser.add_argument("--trace", required=True)
    parser.add_argument("--frames", required=True)
    parser.add_argument("--log", required=True)
    args = parser.parse_args(argv)

    spec = hb_top_random.stop_spec(json.loads(Path(args.case).read_text()))
    verdicts = Verdicts(args.name)
    feeds = feeds_of(spec)
    received = tv.read_frames(Path(args.frames))
    dumps = read_dumps(Path(args.log).read_text(errors="replace"))

    # scheduler decisions
    trace = st.read_trace(args.trace)
    out = st.replay(trace)
    print(f"trace: {out.dispatches} dispatches ({out.resumes} resumes; classes urgent "
          f"{out.classes[1]}, eligible {out.classes[2]}, other {out.classes[3]}), "
          f"{out.stops} stop requests, truncations {out.truncations}")
    for line in out.violations:
        print(f"  {line}")
    verdicts.say("sched", out.violation_count == 0,
                 f"{out.violation_count} decisions differ from the rules" if out.violation_count
                 else f"{out.dispatches} dispatches, {out.stops} stop requests and {out.topups} "
                 f"top-ups as the rules decide, deficits and balances equal at "
                 f"{out.deficit_checks} points")

    # frames
    problems = []
    cuts = {}
    checked = 0
    for feed in feeds:
        got = received.get(feed.stream, [])
        if len(got) != feed.window_count:
            problems.append(f"stream {feed.stream}: {len(got)} frames, {feed.window_count} due")
        if feed.loose:
            found, cut = check_loose_frames(feed, got)
            cuts[feed.stream] = cut
            if spec.get("all_truncated"):
                # every deadline passes before the window can finish (the late
                # flag is checked against the commit cycles below)
                for beats in got:
                    fields = header_fields(beats[0])
                    if not fields["truncated"]:
                        found.append(f"stream {feed.stream} window {fields['wseq']}: not "
                                     "truncated")
        else:
            found, count = check_exact_frames(feed, got)
            checked += count
        problems += found
    for stream, cut in sorted(cuts.items()):
        print(f"stream {stream}: {cut['full']} whole, {cut['truncated']} truncated on an engine "
              f"or from a context, {cut['never']} never dispatched, {cut['unconverged']} "
              f"unconverged, {cut['extra_leg']} cut at a leg boundary after the next initial "
              "pass")
    for line in problems[:20]:
        print(f"  {line}")
    verdicts.say("frames", not problems,
                 f"{len(problems)} frame problems" if problems else
                 f"timing-dependent frames match the model cut where they ended, {checked} "
                 "converged frames reproduce their events")

    # A window ready in the two cycles before an engine frees, against an
    # older one of its class with a later deadline. The third class orders by
    # debt first, so there the two must owe the same.
    def later_deadline(order, than):
        if isinstance(order, tuple):
            return order[0] == than[0] and order[1] > than[1]
        return order > than

    if spec.get("edf_edge"):
        met = []
        for cycle, engine, freed, chosen, candidates in out.free_dispatches:
            for cls, deadline, stream, ready in candidates:
                if not freed - 2 <= ready < freed:
                    continue
                older = [c for c in candidates if c[0] == cls and c[2] != stream
                         and c[3] < ready and later_deadline(c[1], deadline)]
                if older:
                    met.append(f"engine {engine} idle at {freed}, stream {stream} ready at "
                               f"{ready} (deadline {deadline}) against stream {older[0][2]} "
                               f"(deadline {older[0][1]}), stream {chosen} dispatched at {cycle}")
        for line in met:
            print(f"  {line}")
        verdicts.say("edf_edge", bool(met),
                     f"{len(met)} dispatches with a window ready in the two cycles before its "
                     "engine went idle, order checked by the replay" if met else
                     "no window became ready in the two cycles before an engine went idle "
                     "while an older window of its class waited")

    # counters
    problems = []
    late_trace, borderline = st.late_windows(out, LATE_MARGIN)
    trace_iterations = st.iteration_counts(out)
    any_miss = False
    any_unconverged = False
    for feed in feeds:
        s = feed.stream
        got = received.get(s, [])
        fields = [header_fields(beats[0]) for beats in got]
        values = {}
        for label, offset in ts.COUNTERS:
            addr = tv.count_reg(s, offset)
            if addr not in dumps:
                problems.append(f"stream {s}: no read of {label}")
            values[label] = dumps.get(addr)
        misses = sum(1 for f in fields if missed(f))
        truncated = {f["wseq"] for f in fields if f["truncated"]}
        unconverged = sum(f["unconverged"] for f in fields)
        any_miss |= misses > 0
        any_unconverged |= unconverged > 0
        header_iterations = sum(f["iterations"] for f in fields)
        mine_late = {w.wseq for w in late_trace if w.stream == s}
        mine_border = {w.wseq for w in borderline if w.stream == s}
        fewest = len(mine_late | truncated)
        most = len(mine_late | truncated | mine_border)
        # the late flag is the commit cycle against the deadline
        for f in fields:
            if f["wseq"] in mine_border:
                continue
            if f["late"] != (f["wseq"] in mine_late):
                problems.append(f"stream {s} window {f['wseq']}: late flag {f['late']}, but "
                                f"committed {'after' if f['wseq'] in mine_late else 'by'} its "
                                "deadline in the trace")
        expect = {
            "WINDOWS": [len(got)],
            "ITERATIONS": [trace_iterations[s]],
            "PREEMPTIONS": [out.preemptions[s]],
            "MISSES": list(range(fewest, most + 1)),
            "UNCONVERGED": [unconverged],
        }
        for label, allowed in expect.items():
            if values[label] is not None and values[label] not in allowed:
                problems.append(f"stream {s}: {label} reads {values[label]}, expected "
                                f"{allowed[0] if len(allowed) == 1 else allowed}")
        if header_iterations != trace_iterations[s]:
            problems.append(f"stream {s}: frames report {header_iterations} iterations, the "
                            f"engines ticked {trace_iterations[s]}")
        if out.counter_iterations[s] != trace_iterations[s]:
            problems.append(f"stream {s}: cnt_iter_inc pulsed {out.counter_iterations[s]} "
                            f"times for {trace_iterations[s]} iterations")
        if out.counter_preemptions[s] != out.preemptions[s]:
            problems.append(f"stream {s}: cnt_preempt_inc pulsed {out.counter_preemptions[s]} "
                            f"times for {out.preemptions[s]} saves")
        if values["MISSES"] is not None and values["MISSES"] != misses:
            problems.append(f"stream {s}: MISSES reads {values['MISSES']}, {misses} frames "
                            "carry the late or the truncated flag")
        print(f"stream {s}: windows {values['WINDOWS']}, iterations {values['ITERATIONS']}, "
              f"preemptions {values['PREEMPTIONS']}, misses {values['MISSES']}, unconverged "
              f"{values['UNCONVERGED']}")
    irq = dumps.get(tv.REG_IRQ_STATUS)
    if irq is None:
        problems.append("no read of IRQ_STATUS")
    else:
        if bool(irq & IRQ_DEADLINE) != any_miss:
            problems.append(f"IRQ_STATUS {irq:#x}: DEADLINE cause {bool(irq & IRQ_DEADLINE)}, "
                            f"truncated or late frames {any_miss}")
        if bool(irq & IRQ_UNCONV) != any_unconverged:
            problems.append(f"IRQ_STATUS {irq:#x}: UNCONV cause {bool(irq & IRQ_UNCONV)}, "
                            f"unconverged frames {any_unconverged}")
    for line in problems[:20]:
        print(f"  {line}")
    verdicts.say("counters", not problems,
                 f"{len(problems)} counter problems" if problems else
                 "counters and interrupt causes match the trace and the frames")

    # shares, load and rings
    if "fairness" in spec:
        weights = {feed.stream: feed.spec.get("weight", 1) for feed in feeds}
        problems, worst, whole_problems, inversions = share_table(out, spec, weights)
        for line in problems[:20]:
            print(f"  {line}")
        worst_text = ", ".join(f"weight {w} {100 * r:+.1f}% ({p:+.2f} points)"
                               for w, (r, p, _, _) in sorted(worst.items()))
        verdicts.say("share", not problems,
                     f"worst deviation from the weighted share: {worst_text}")
        for line in whole_problems:
            print(f"  {line}")
        verdicts.say("whole", not whole_problems,
                     f"{len(whole_problems)} streams off their weighted share over the whole run"
                     if whole_problems else "every stream within 3% of its weighted share over "
                     "the whole run")
        for line in inversions[:20]:
            print(f"  {line}")
        verdicts.say("order", not inversions,
                     f"{len(inversions)} times a heavier weight got fewer iterations in an "
                     "interval" if inversions else "no heavier weight got fewer iterations than "
                     "a lighter one in any interval")
    if "weight_change" in spec:
        weight_check(out, spec, verdicts, trace)
    if "stop_check" in spec:
        stop_check(out, spec, feeds, verdicts, trace, received)
    if "guard_check" in spec:
        hb_top_guard.guard_check(out, trace, spec, feeds, received, verdicts)
    if "offer_check" in spec:
        offer_check(out, trace, spec, verdicts)
    if spec.get("resume_first"):
        resume_first_check(out, trace, verdicts)
    idle = load_report(out, out.first_cycle, out.last_cycle)
    print(f"engines idle {100 * idle:.1f}% of the run")
    engine_total = sum(out.engine_cycles.values()) or 1
    print(f"engines idle while a window could be dispatched: "
          f"{100 * out.idle_waste / engine_total:.2f}% of engine time ({out.idle_waste} engine "
          f"cycles), {out.idle_excess} engine cycles past the decision latency of "
          f"{st.SELECT_LATENCY} cycles")
    if "fairness" in spec:
        verdicts.say("idle", out.idle_excess == 0,
                     f"{out.idle_excess} engine cycles idle beside a dispatchable window past the "
                     f"decision latency ({out.idle_waste} in all)")
    if "ring_max" in spec:
        problems = []
        peaks = []
        for feed in feeds:
            found, worst = ring_check(out, feed.stream, spec.get("period", ts.ROUND_PERIOD),
                                      spec["ring_max"])
            problems += found
            peaks.append(worst)
        for line in problems[:20]:
            print(f"  {line}")
        verdicts.say("rings", not problems,
                     f"every ring peaks at {max(peaks)} rounds or fewer (limit "
                     f"{spec['ring_max']})")
    if "overload" in spec:
        cfg = spec["overload"]
        problems, worst = ring_check(out, cfg["stream"], spec.get("period", ts.ROUND_PERIOD),
                                     cfg["ring_max"])
        misses = nominal_misses(received, cfg["stream"])
        problems += [f"stream {f['stream']} window {f['wseq']}: "
                     f"{'truncated' if f['truncated'] else 'not truncated'}"
                     f"{' and late' if f['late'] else ''} after {f['iterations']} iterations"
                     for f in misses]
        for line in problems[:40]:
            print(f"  {line}")
        mine = sum(1 for w in late_trace if w.stream == cfg["stream"])
        verdicts.say("overload", not problems,
                     f"{len(misses)} windows of the other streams truncated or late, stream "
                     f"{cfg['stream']} late in {mine} of "
                     f"{sum(1 for w in out.windows if w.stream == cfg['stream'])} windows, "
                     f"its ring peaks at {worst} rounds")

    # the runner takes a missing end line as a checker that stopped early
    print(f"END {args.name}: {verdicts.count} verdicts", flush=True)
    return 1 if verdicts.failed else 0


if __name__ == "__main__":
    sys.exit(main())
