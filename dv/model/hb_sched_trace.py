"""Replay of an hb_sched port trace through the scheduler rules."""

from collections import deque
from dataclasses import dataclass, field

import hb_sched_model as sm

# The specification fixes the order of decisions but not their latency. We
# accept a decision that the rules made in any of the last SELECT_LATENCY
# cycles, and flag a decision that is still missing after that many cycles.
SELECT_LATENCY = 8
MAX_REPORTED = 30

INPUT_ORDER = ("RESET", "CFG_EN", "CFG_WEIGHT", "CFG_CAP", "CFG_PERIOD", "ENABLE", "DISABLE",
               "HALT", "WIN", "ESTATE", "LEGLEN", "ITER", "LEG", "EDONE", "SAVE_DONE", "DROP",
               "CMT_DONE", "LOAD_ABORT")
OUTPUT_TAGS = ("DISP_OFFER", "DISP", "STOP_REQ", "STOP_DROP", "TRUNC_REQ", "ABORT_REQ",
               "LOAD_ABORT_REQ", "TRUNC_OFFER", "TRUNC", "TOPUP")
INFO_TAGS = ("CNT_ITER", "CNT_PREEMPT", "LATE", "END", "DISP_READY", "TRUNC_READY", "DEFICITS",
             "BALANCES")


class TraceError(RuntimeError):
    pass


def read_trace(path):
    """Events grouped by cycle, in cycle order: [(cycle, [(tag, args)])]."""
    groups = {}
    known = set(INPUT_ORDER) | set(OUTPUT_TAGS) | set(INFO_TAGS)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) < 2 or fields[1] not in known:
                raise TraceError(f"{path}:{number}: unparsed trace line {line.strip()[:60]}")
            try:
                cycle = int(fields[0])
                args = [int(x) for x in fields[2:]]
            except ValueError as error:
                raise TraceError(f"{path}:{number}: {error}") from None
            groups.setdefault(cycle, []).append((fields[1], args))
    if not groups:
        raise TraceError(f"{path}: empty trace")
    return sorted(groups.items())


@dataclass
class Snapshot:
    choice: tuple
    stop: int
    truncations: list
    ranked: list
    replenish: bool = False
    lane: int = None            # the stream the commit lane takes next
    conversions: list = field(default_factory=list)


@dataclass
class Replay:
    violations: list = field(default_factory=list)
    violation_count: int = 0
    iterations: list = field(default_factory=list)        # (cycle, stream)
    counter_iterations: list = field(default_factory=lambda: [0] * sm.STREAMS)
    counter_preemptions: list = field(default_factory=lambda: [0] * sm.STREAMS)
    preemptions: list = field(default_factory=lambda: [0] * sm.STREAMS)
    windows: list = field(default_factory=list)           # every ShareWindow seen
    dispatches: int = 0
    resumes: int = 0
    stops: int = 0
    topups: int = 0
    deficit_checks: int = 0
    # engine cycles idle while a window could be dispatched, in all and past the latency
    idle_waste: int = 0
    idle_excess: int = 0
    lapsed_stops: int = 0
    truncations: dict = field(default_factory=lambda: {"engine": 0, "saved": 0, "waiting": 0})
    conversions: int = 0
    load_aborts: int = 0
    classes: dict = field(default_factory=lambda: {1: 0, 2: 0, 3: 0})
    dispatch_log: list = field(default_factory=list)      # (cycle, stream, engine, resume, class, D)
    weight_writes: list = field(default_factory=list)     # (cycle, stream, weight)
    engine_cycles: dict = field(default_factory=dict)     # state -> engine cycles
    save_cycles: int = 0                                  # engine cycles stopped for saves
    restore_cycles: int = 0                               # engine cycles loading restores
    ctx_busy_cycles: int = 0
    first_cycle: int = 0
    last_cycle: int = 0
    win_cycles: dict = field(default_factory=dict)        # stream -> cycles of WIN
    # (cycle, engine, cycle the engine went idle, stream dispatched, candidates as
    # (class, deadline, stream, ready))
    free_dispatches: list = field(default_factory=list)
    # (cycle, engine, the engines as (stream, iterations done in the leg, leg length))
    stop_log: list = field(default_factory=list)
    # lane offers: (cycle, stream, wseq, saved, deadline, rank, lane point, first cycle due)
    lane_log: list = field(default_factory=list)
    # dispatch offers: (cycle, stream, wseq, resume, rank, second window), with the rank the
    # dispatch limit used in the cycle before the offer showed
    offer_log: list = field(default_factory=list)

    def violate(self, cycle, text):
        self.violation_count += 1
        if len(self.violations) < MAX_REPORTED:
            self.violations.append(f"cycle {cycle}: {text}")


def replay(trace, engines=sm.ENGINES, latency=SELECT_LATENCY):
    """Runs the rules beside the trace and checks every decision of the RTL."""
    ref = sm.ShareScheduler(engines)
    out = Replay()
    spans = deque()             # (first, last, Snapshot)
    offer = None                # (cycle, stream, engine, wseq, resume)
    trunc_offer = None          # (cycle, stream, wseq, saved)
    # The context manager may hold its ready low while a load runs, and the
    # scheduler need not offer meanwhile.
    ready = {"DISP_READY": 1, "TRUNC_READY": 1}
    reported = {"idle": False, "stop": False, "topup": False}
    idle_since = None
    stop_since = None
    topup_since = None
    waste_since = None
    trunc_due = {}              # id(window) -> first cycle due
    lane_due = {}               # id(window) -> first cycle past its lane point
    engine_since = [None] * engines
    engine_kind = [None] * engines
    save_since = {}             # engine -> (cycle, stream)
    restore_since = {}          # engine -> (cycle, stream)
    stop_window = {}            # engine -> window asked to stop
    freed_at = [None] * engines
    out.first_cycle = trace[0][0]

    def snapshot(now):
        ranked = ref.ranked(now)
        return Snapshot(ref.choice(now), ref.stop_pick(now), ref.truncations(now), ranked,
                        ref.needs_replenish(), ref.lane_pick(now), ref.conversions())

    def seen_in_window(now, test):
        for first, last, snap in spans:
            if last >= now - latency and first <= now and test(snap):
                return True
        return False

    def describe(now):
        text = []
        for first, last, snap in spans:
            if last >= now - latency:
                text.append(f"[{first}..{last}] choice {snap.choice} stop {snap.stop} "
                            f"ranked {snap.ranked[:4]}")
        return "; ".join(text[-3:])

    def engine_kind_of(e):
        engine = ref.engines[e]
        if engine.state == sm.ESTATE_IDLE:
            return "loading" if engine.window is not None else "idle"
        return {sm.ESTATE_RUNNING: "running", sm.ESTATE_DONE: "done",
                sm.ESTATE_STOPPED: "stopped"}[engine.state]

    def account(now):
        for e in range(engines):
            kind = engine_kind_of(e)
            if engine_kind[e] != kind:
                if engine_kind[e] is not None:
                    out.engine_cycles[engine_kind[e]] = (out.engine_cycles.get(engine_kind[e], 0)
                                                         + now - engine_since[e])
                engine_kind[e] = kind
                engine_since[e] = now

    def waste(first, last):
        """Idle engines beside dispatchable windows over cycles first..last."""
        nonlocal waste_since
        idle = sum(1 for engine in ref.engines if engine.state == sm.ESTATE_IDLE
                   and engine.window is None and engine.incoming is None)
        ready_count = sum(1 for s in range(sm.STREAMS) if ref.dispatchable(s, first)) if idle else 0
        count = min(idle, ready_count)
        if not count:
            waste_since = None
            return
        waste_since = first if waste_since is None else waste_since
        out.idle_waste += count * (last - first + 1)
        excess = max(first, waste_since + latency + 1)
        if excess <= last:
            out.idle_excess += count * (last - excess + 1)

    def hold(first, last, snap):
        """Checks of decisions that must not stay missing, over cycles first..last."""
        nonlocal idle_since, stop_since, topup_since
        if snap.replenish:
            topup_since = first if topup_since is None else topup_since
            if last - topup_since > latency and not reported["topup"]:
                out.violate(topup_since, "no top-up while no active stream has credit")
                reported["topup"] = True
        else:
            topup_since = None
            reported["topup"] = False
        # one violation per episode, however long it lasts
        if snap.choice is not None and offer is None and ready["DISP_READY"]:
            idle_since = first if idle_since is None else idle_since
            if last - idle_since > latency and not reported["idle"]:
                out.violate(idle_since, f"no dispatch offered while {snap.choice} could go")
                reported["idle"] = True
        else:
            idle_since = None
            reported["idle"] = False
        if snap.stop is not None:
            stop_since = first if stop_since is None else stop_since
            if last - stop_since > latency and not reported["stop"]:
                out.violate(stop_since, f"no stop request while engine {snap.stop} qualifies "
                            f"(ranked {snap.ranked[:3]})")
                reported["stop"] = True
        else:
            stop_since = None
            reported["stop"] = False
        # A head whose point moved later again (its rank fell) waits afresh
        # once it is due again.
        due_now = {id(ref.head(s)) for s, _ in snap.truncations}
        for key in [key for key in trunc_due if not isinstance(key, tuple) and key not in due_now]:
            del trunc_due[key]
        for s, kind in snap.truncations:
            window = ref.head(s)
            key = id(window)
            trunc_due.setdefault(key, first)
            if kind in ("saved", "waiting"):
                lane_due.setdefault(key, first)
            # A commit without an engine waits while the lane is busy and while
            # a window with an earlier deadline goes first.
            if kind in ("saved", "waiting") and (trunc_offer is not None
                                                 or not ready["TRUNC_READY"] or s != snap.lane):
                trunc_due[key] = last
                continue
            waited = last - trunc_due[key]
            if waited <= latency:
                continue
            if kind == "engine":
                out.violate(trunc_due[key], f"stream {s} window {window.wseq} past its running "
                            "truncation point and not asked to truncate")
                window.truncating = True
            elif kind == "abort":
                out.violate(trunc_due[key], f"stream {s} window {window.wseq} past its loading "
                            "truncation point and its load not aborted")
                window.abort_requested = True
            else:
                out.violate(trunc_due[key], f"stream {s} window {window.wseq} ({kind}) past its "
                            "truncation point and not offered for commit")
                trunc_due[key] = last
        for e in range(engines):
            if e not in snap.conversions:
                trunc_due.pop(("stop", e), None)
        for e in snap.conversions:
            key = ("stop", e)
            trunc_due.setdefault(key, first)
            if last - trunc_due[key] > latency:
                out.violate(trunc_due[key], f"stop request to engine {e} outstanding past the "
                            "point where it can be committed from its context, not turned into "
                            "a truncation")
                trunc_due[key] = last

    def advance(until):
        """Carries the rules from the current cycle up to, not including, until."""
        nonlocal now
        while now < until:
            ref.clock = now
            snap = snapshot(now)
            nxt = until
            threshold = ref.next_threshold(now)
            if threshold is not None and now < threshold < nxt:
                nxt = threshold
            if ref.needs_replenish():
                nxt = now + 1
            spans.append((now, nxt - 1, snap))
            while spans and spans[0][1] < nxt - 1 - 4 * latency:
                spans.popleft()
            hold(now, nxt - 1, snap)
            waste(now, nxt - 1)
            # the span's first cycle, with no events and no top-up
            ref.begin_cycle()
            ref.end_cycle(False)
            now = nxt
            ref.clock = now

    def compare(cycle, events):
        """Deficits and balances that the trace gives for the end of the cycle."""
        for tag, args in events:
            if tag not in ("DEFICITS", "BALANCES"):
                continue
            mine = [stream.deficit if tag == "DEFICITS" else stream.balance
                    for stream in ref.streams]
            out.deficit_checks += 1
            if list(args) != mine:
                differ = [f"stream {s} {a} against {m}" for s, (a, m) in
                          enumerate(zip(args, mine)) if a != m]
                out.violate(cycle, f"{tag.lower()} differ from the replay: "
                            + ", ".join(differ[:4]))
                # carry on from the scheduler's values, so one cause is reported once
                for s, value in enumerate(args):
                    if tag == "DEFICITS":
                        ref.set_deficit(s, value)
                    else:
                        ref.set_balance(s, value)

    now = trace[0][0]
    for cycle, events in trace:
        advance(cycle)
        ref.clock = cycle
        account(cycle)
        before = snapshot(cycle)
        spans.append((cycle, cycle, before))
        # A stop request shows the cycle after its pick, and the pick sees the
        # requests already out but the engines' iterations of that cycle only
        # from the next one. So the next request may come from the rules with
        # this cycle's requests and none of its inputs.
        requested = [args[0] for tag, args in events if tag == "STOP_REQ"]
        if requested:
            outstanding = set(ref.stop_engines)
            ref.stop_engines.update(requested)
            spans.append((cycle, cycle, snapshot(cycle)))
            ref.stop_engines = outstanding
        ref.begin_cycle()
        inputs = sorted((e for e in events if e[0] in INPUT_ORDER),
                        key=lambda e: INPUT_ORDER.index(e[0]))
        new_windows = []
        for tag, args in inputs:
            if tag == "RESET":
                ref = sm.ShareScheduler(engines)
                ref.clock = cycle
            elif tag == "CFG_EN":
                ref.configure(args[0], enabled=args[1])
            elif tag == "CFG_WEIGHT":
                ref.configure(args[0], weight=args[1])
                out.weight_writes.append((cycle, args[0], args[1]))
            elif tag == "CFG_CAP":
                ref.configure(args[0], cap=args[1])
            elif tag == "CFG_PERIOD":
                ref.configure(args[0], period=args[1])
            elif tag == "ENABLE":
                ref.enable(args[0])
            elif tag == "DISABLE":
                ref.disable(args[0])
            elif tag == "HALT":
                ref.streams[args[0]].halted = True
            elif tag == "WIN":
                s, wseq, lag, erase = args
                window = ref.window_ready(s, wseq, cycle - lag, erase)
                out.windows.append(window)
                new_windows.append(window)
                out.win_cycles.setdefault(s, []).append(cycle)
                if len(ref.streams[s].queue) > sm.QUEUE_DEPTH:
                    out.violate(cycle, f"stream {s} holds {len(ref.streams[s].queue)} windows")
            elif tag == "ESTATE":
                e, state = args
                old = ref.engines[e].state
                window = ref.engines[e].window
                if state == sm.ESTATE_STOPPED and window is not None:
                    save_since[e] = (cycle, window.stream)
                if old == sm.ESTATE_STOPPED and e in save_since:
                    first, s = save_since.pop(e)
                    out.save_cycles += cycle - first
                if state == sm.ESTATE_RUNNING and e in restore_since:
                    first, s = restore_since.pop(e)
                    out.restore_cycles += cycle - first
                if state == sm.ESTATE_DONE and stop_window.get(e) is window:
                    out.lapsed_stops += 1
                    stop_window.pop(e, None)
                if state == sm.ESTATE_STOPPED:
                    if stop_window.pop(e, None) is None:
                        out.violate(cycle, f"engine {e} stopped without a stop request")
                if state == sm.ESTATE_IDLE and old != sm.ESTATE_IDLE:
                    freed_at[e] = cycle
                ref.engine_state(e, state)
            elif tag == "LEGLEN":
                ref.engines[args[0]].leglen = args[1]
            elif tag == "ITER":
                stream = ref.iteration(args[0])
                if stream is None:
                    out.violate(cycle, f"iteration tick on engine {args[0]} with no window")
                else:
                    out.iterations.append((cycle, stream))
            elif tag == "LEG":
                ref.leg(args[0])
            elif tag == "SAVE_DONE":
                window = ref.save_done(args[0])
                if window is None or window.state != sm.PREEMPTED:
                    if window is None or not window.retiring:
                        out.violate(cycle, f"save done for stream {args[0]} with no window "
                                    "being saved")
                else:
                    out.preemptions[args[0]] += 1
            elif tag in ("DROP", "CMT_DONE"):
                window = ref.head(args[0])
                if window is None:
                    out.violate(cycle, f"{tag} for stream {args[0]} with no window")
                    continue
                if tag == "CMT_DONE" and window.state != sm.COMMITTING and not window.retiring:
                    out.violate(cycle, f"commit of stream {args[0]} window {window.wseq} in "
                                f"state {window.state}")
                ref.retire(args[0], cycle)
                trunc_due.pop(id(window), None)
            elif tag == "LOAD_ABORT":
                ref.load_abort(args[0], cycle)
        for tag, args in events:
            if tag in ready:
                ready[tag] = args[0]
            if tag == "CNT_ITER":
                out.counter_iterations[args[0]] += 1
            elif tag == "CNT_PREEMPT":
                out.counter_preemptions[args[0]] += 1
        topup = any(tag == "TOPUP" for tag, _ in events)
        if topup:
            out.topups += 1
            if not seen_in_window(cycle, lambda x: x.replenish):
                out.violate(cycle, "top-up while an active stream has credit")
        ref.end_cycle(topup)
        compare(cycle, events)
        for window in new_windows:
            ref.note_ready(window)
        snap = snapshot(cycle)
        spans.append((cycle, cycle, snap))

        new_stops = sum(1 for tag, _ in events if tag == "STOP_REQ")
        if new_stops > 1:
            out.violate(cycle, f"{new_stops} new stop requests in one cycle")
        for tag, args in events:
            if tag == "DISP_OFFER":
                s, e, wseq, resume = args
                offer = (cycle, s, e, wseq, resume)
                head = ref.head(s)
                if head is None or head.wseq != wseq:
                    out.violate(cycle, f"dispatch of stream {s} window {wseq}, head is "
                                f"{head.wseq if head else None}")
                    continue
                out.offer_log.append((cycle, s, wseq, resume, ref.lagged_rank(s, cycle - 1),
                                      ref.behind(s)))
                if not seen_in_window(cycle, lambda x: x.choice == (s, e, resume)):
                    out.violate(cycle, f"dispatch of stream {s} to engine {e} resume {resume}; "
                                f"the rules chose {describe(cycle)}")
            elif tag == "DISP":
                s, e, wseq, resume = args
                if offer is None or offer[1:] != (s, e, wseq, resume):
                    out.violate(cycle, "dispatch transfer without its offer")
                # An offer stands until the context manager takes it, so a window
                # offered before its deadline may be taken after it. A registered
                # offer shows the cycle after its pick, so the window may have been
                # dispatchable in that cycle instead.
                offered = offer[0] if offer is not None else cycle
                offer = None
                head = ref.head(s)
                if head is None or not (ref.dispatchable(s, offered)
                                        or ref.dispatchable(s, offered - 1)):
                    out.violate(cycle, f"stream {s} dispatched with no dispatchable window")
                    continue
                if e not in ref.free_engines():
                    out.violate(cycle, f"stream {s} dispatched to busy engine {e}")
                if freed_at[e] is not None:
                    out.free_dispatches.append(
                        (cycle, e, freed_at[e], s,
                         [(c, d, x, ref.head(x).ready) for c, d, x in snap.ranked]))
                    freed_at[e] = None
                for cls, _, stream in snap.ranked:
                    if stream == s:
                        out.classes[cls] += 1
                        out.dispatch_log.append((cycle, s, e, resume, cls,
                                                 ref.streams[s].deficit))
                if resume:
                    out.resumes += 1
                    restore_since[e] = (cycle, s)
                if resume != int(head.dispatched):
                    out.violate(cycle, f"stream {s} dispatched with resume {resume}, window "
                                f"{'was' if head.dispatched else 'never'} dispatched before")
                ref.dispatch(s, e, cycle)
                out.dispatches += 1
                # a dispatch ends a wait beside a free engine, and the next one starts afresh
                idle_since = None
                waste_since = None
                # a stop decided in the cycle of a dispatch sees that dispatch
                spans.append((cycle, cycle, snapshot(cycle)))
            elif tag == "STOP_REQ":
                e = args[0]
                out.stops += 1
                out.stop_log.append((cycle, e, [
                    (engine.window.stream if engine.window is not None else None,
                     engine.leg_done, engine.leglen) for engine in ref.engines]))
                if not seen_in_window(cycle, lambda x, e=e: x.stop == e):
                    out.violate(cycle, f"stop request to engine {e}; the rules chose "
                                f"{describe(cycle)}")
                ref.stop_request(e)
                stop_window[e] = ref.engines[e].window
            elif tag == "STOP_DROP":
                e = args[0]
                if e not in ref.stop_engines:
                    out.violate(cycle, f"stop request to engine {e} withdrawn, none outstanding")
                    continue
                if not seen_in_window(cycle, lambda x, e=e: e in x.conversions):
                    out.violate(cycle, f"stop request to engine {e} withdrawn while it could "
                                "still be committed from its context")
                if ("TRUNC_REQ", [e]) not in events:
                    out.violate(cycle, f"stop request to engine {e} withdrawn without a "
                                "truncation request")
                ref.stop_engines.discard(e)
                stop_window.pop(e, None)
                trunc_due.pop(("stop", e), None)
                out.conversions += 1
            elif tag == "TRUNC_REQ":
                e = args[0]
                window = ref.engines[e].window
                if window is None:
                    out.violate(cycle, f"truncation request to engine {e} with no window")
                    continue
                converted = ("STOP_DROP", [e]) in events
                s = window.stream
                if not converted and not seen_in_window(
                        cycle, lambda x, s=s: (s, "engine") in x.truncations):
                    out.violate(cycle, f"truncation request for stream {s} window "
                                f"{window.wseq} before its running truncation point")
                if ref.engines[e].state != sm.ESTATE_RUNNING:
                    out.violate(cycle, f"truncation request to engine {e} while not running")
                ref.truncate_request(e)
                out.truncations["engine"] += 1
            elif tag == "LOAD_ABORT_REQ":
                e = args[0]
                engine = ref.engines[e]
                window = engine.incoming if engine.incoming is not None else engine.window
                if window is None or window.state != sm.LOADING or window.restoring:
                    out.violate(cycle, f"load abort request to engine {e}, which loads no new "
                                "window")
                    continue
                s = window.stream
                if not seen_in_window(cycle, lambda x, s=s: (s, "abort") in x.truncations):
                    out.violate(cycle, f"load abort request for stream {s} window "
                                f"{window.wseq} before its loading truncation point")
                ref.load_request(s)
                trunc_due.pop(id(window), None)
                out.load_aborts += 1
            elif tag == "TRUNC_OFFER":
                s, wseq, saved = args
                trunc_offer = (cycle, s, wseq, saved)
                window = ref.head(s)
                if window is None or window.wseq != wseq:
                    out.violate(cycle, f"commit without an engine for stream {s} window {wseq}, "
                                "which is not its head")
                    continue
                # the pair's hold on the lane is taken with the second windows the pick saw
                ref.lane_offer(s, cycle - sm.PAIR_LAG)
                if not seen_in_window(cycle, lambda x, s=s: x.lane == s):
                    out.violate(cycle, f"commit without an engine for stream {s} window {wseq}; "
                                f"the lane takes {snap.lane} (truncation points "
                                f"{ref.points(s)}, deadline {window.deadline})")
                rank = ref.lagged_rank(s, cycle)
                out.lane_log.append((cycle, s, wseq, saved, window.deadline, rank,
                                     ref.points(s, rank)[1], lane_due.get(id(window))))
                expected = window.state == sm.PREEMPTED
                if window.state not in (sm.PREEMPTED, sm.WAITING) or saved != int(expected):
                    out.violate(cycle, f"commit without an engine for stream {s} window {wseq} "
                                f"saved {saved} in state {window.state}")
            elif tag == "TRUNC":
                s, wseq, saved = args
                trunc_offer = None
                window = ref.truncate_commit(s)
                if window is not None:
                    out.truncations["saved" if saved else "waiting"] += 1
        ref.note_ranks(cycle)
        # The event cycle itself, after its decisions: a cycle that carries an
        # event (a top-up in every cycle, say) must not escape the checks of
        # missing decisions.
        if topup:
            topup_since = None
            reported["topup"] = False
        hold(cycle, cycle, snapshot(cycle))
        waste(cycle, cycle)
        out.last_cycle = cycle
        now = cycle + 1
        ref.clock = now

    account(out.last_cycle)
    for e in range(engines):
        if stop_window.get(e) is not None:
            out.violate(out.last_cycle, f"stop request to engine {e} still open at the end")
    out.reference = ref
    return out


def iteration_counts(out):
    counts = [0] * sm.STREAMS
    for _, stream in out.iterations:
        counts[stream] += 1
    return counts


def late_windows(out, margin=0):
    """Windows committed after their deadline, and those within margin cycles of it."""
    late, borderline = [], []
    for window in out.windows:
        if window.committed is None or window.retiring:
            continue
        if abs(window.committed - window.deadline) <= margin:
            borderline.append(window)
        elif window.committed > window.deadline:
            late.append(window)
    return late, borderline


def interval_shares(out, start, length, count):
    """Per interval: iterations of each stream within [start + k length, start + (k+1) length)."""
    table = [[0] * sm.STREAMS for _ in range(count)]
    for cycle, stream in out.iterations:
        k = (cycle - start) // length
        if 0 <= k < count:
            table[k][stream] += 1
    return table
