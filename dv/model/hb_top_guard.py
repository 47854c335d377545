"""Deadline guard scenarios, their timeline in the timing model, and the checks of a run."""

import hb_sched_model as sm
import hb_sched_trace as st
import hb_stream as hs
import hb_top_share as ts
import hb_top_stops as stops
import hb_top_vectors as tv
from hb_top_vectors import ScenarioError

# engine and commit timing of the specification
CHECK_PHASE_CYCLES = 28
HANDOVER_MAX = 64

# Placement of a running window's truncation point, with the running guard
# of the scheduler model. A release run traced the start on an idle engine 46
# cycles after the ready time, each iteration tick one cycle after the end the
# specification counts, and eng_trunc_req one cycle after the point it was
# due. The run checks where the request really fell, so these only aim the
# stimulus.
RUNNING_GUARD = sm.GUARD_RUN
START_DELAY = 47
REQUEST_LAG = 1

# where in its phase a truncation request must fall, in cycles after the
# iteration tick that ends the previous iteration
CHECK_START_SPAN = 10
VARIABLE_MIDDLE = (CHECK_PHASE_CYCLES + 8, sm.ITER_COST - 8)
# a preempted window must have waited this long after its save before its
# commit from the context, and a saving one no longer than the decision latency
PREEMPTED_WAIT_MIN = 100

ESTATE_NAMES = {sm.ESTATE_IDLE: "idle", sm.ESTATE_RUNNING: "running", sm.ESTATE_DONE: "done",
                sm.ESTATE_STOPPED: "stopped"}
TIMELINE_TAGS = ("WIN", "DISP", "ESTATE", "STOP_REQ", "STOP_DROP", "TRUNC_REQ", "TRUNC_OFFER",
                 "TRUNC", "SAVE_DONE", "CMT_DONE", "LOAD_ABORT_REQ", "LOAD_ABORT", "EDONE")
ENGINE_TAGS = ("ESTATE", "STOP_REQ", "STOP_DROP", "TRUNC_REQ", "LOAD_ABORT_REQ", "LOAD_ABORT",
               "EDONE")


def iteration_end(k, leglen):
    """Cycles from a window's start pulse to the end of its iteration k (k >= 1)."""
    return sm.LEG_COST * (1 + (k - 1) // leglen) + sm.ITER_COST * k


def place(spec):
    """Sets the period register of the placed stream so that its running window's truncation
    request falls in the phase the case names."""
    cfg = spec.get("place")
    if not cfg:
        return spec
    entry = next((s for s in spec["streams"] if s["stream"] == cfg["stream"]), None)
    if entry is None:
        raise ScenarioError(f"no stream {cfg['stream']} to place")
    cls = entry.get("class", spec.get("stream_defaults", {}).get("class", 0))
    leglen = next(c["leglen"] for c in spec["classes"] if c["class"] == cls)
    phase = cfg["phase"]
    k = cfg.get("iteration")
    if phase == "check":
        if k % leglen == 0:
            raise ScenarioError(f"iteration {k} ends a leg, so an initial pass follows it")
        at = iteration_end(k, leglen) + cfg.get("offset", 3)
    elif phase == "variable":
        if k % leglen == 0:
            raise ScenarioError(f"iteration {k} ends a leg, so an initial pass follows it")
        at = iteration_end(k, leglen) + CHECK_PHASE_CYCLES + cfg.get("offset", 21)
    elif phase == "scan":
        cap = entry.get("cap", spec.get("stream_defaults", {}).get("cap", 200))
        at = iteration_end(cap, leglen) + cfg.get("offset", 10)
    else:
        raise ScenarioError(f"unknown phase {phase}")
    deadline = START_DELAY + at - REQUEST_LAG + RUNNING_GUARD
    entry["period_register"] = (deadline + 2) // 4
    return spec


class GuardSim(sm.ShareSim):
    """The timing model with each window's own period register."""

    def __init__(self, config, windows, periods):
        super().__init__(config, windows)
        self.periods = periods

    def on_ready(self, now, plan):
        period = self.periods[(plan.stream, plan.wseq)]
        if self.ref.streams[plan.stream].period_reg != period:
            self.emit(now, "CFG_PERIOD", plan.stream, period)
            self.ref.streams[plan.stream].period_reg = period
        super().on_ready(now, plan)


def model_run(spec, feeds):
    """The timing model's run of the scenario's rounds as they are sent."""
    period = spec.get("period", ts.ROUND_PERIOD)
    windows = []
    periods = {}
    first_ready = {}
    models = {}
    for feed in feeds:
        models[feed.stream] = hs.StreamModel(feed.stream, feed.code_class.m)
        models[feed.stream].enable()
    for cycle, s, packet in stops.timed_packets(feeds, 0, period):
        feed = next(f for f in feeds if f.stream == s)
        model = models[s]
        model.accept(packet)
        for window in model.ready_windows():
            model.commit(window, ts._zero_frame(feed.code_class))
            iterations = (feed.spec.get("cap", 200) if feed.loose
                          else feed.frames[window.wseq].result.iterations)
            ready = cycle + len(packet.beats)
            windows.append(sm.PlannedWindow(s, window.wseq, ready, iterations,
                                            feed.code_class.params.leglen))
            # the period is set back once the first window's packets are in, so a window
            # that the same packet makes ready keeps the short one
            own = feed.spec.get("period_register", period)
            first_ready.setdefault(s, ready)
            relaxed = feed.spec.get("relax_period") and ready > first_ready[s]
            periods[(s, window.wseq)] = period if relaxed else own
    config = {f.stream: {"weight": f.spec.get("weight", 1), "cap": f.spec.get("cap", 200),
                         "period": period} for f in feeds}
    return GuardSim(config, windows, periods).run()


def watched_streams(cfg):
    if cfg["kind"] in ("lane_burst", "cap_burst"):
        return set(range(sm.STREAMS))
    return {cfg["stream"]} | set(cfg.get("also", []))


def model_trace(sim):
    groups = {}
    for line in sim.trace:
        fields = line.split()
        groups.setdefault(int(fields[0]), []).append((fields[1], [int(x) for x in fields[2:]]))
    return sorted(groups.items())


def timeline(trace, out, streams):
    """Lines of the port events that concern the watched streams and their engines."""
    engines = {e for c, s, e, _, _, _ in out.dispatch_log if s in streams}
    lines = []
    for window in out.windows:
        if window.stream in streams:
            lines.append(f"stream {window.stream} window {window.wseq}: ready {window.ready}, "
                         f"deadline {window.deadline}, committed {window.committed}")
    for cycle, events in trace:
        for tag, args in events:
            if tag not in TIMELINE_TAGS:
                continue
            on_engine = tag in ENGINE_TAGS
            if tag == "DISP":
                mine = args[0] in streams
            elif on_engine:
                mine = args[0] in engines
            else:
                mine = args[0] in streams
            if not mine:
                continue
            text = " ".join(str(a) for a in args)
            if tag == "ESTATE":
                text = f"{args[0]} {ESTATE_NAMES.get(args[1], args[1])}"
            lines.append(f"  {cycle} {tag} {text}")
    return lines


def placement(spec, trace, out):
    """Where the planned truncation request of the placed window falls in the timing model."""
    cfg = spec["place"]
    run = Run(trace, out)
    window = run.window(cfg["stream"], 0)
    request = window.deadline - RUNNING_GUARD + REQUEST_LAG
    dispatches = run.dispatches(window)
    if not dispatches:
        return f"placed window never dispatched in the timing model, request planned at {request}"
    engine = dispatches[0][1]
    ticks = run.engine_ticks("ITER", engine, dispatches[0][0], request)
    last = ticks[-1] if ticks else dispatches[0][0]
    return (f"planned truncation request at {request} (deadline less {RUNNING_GUARD} plus "
            f"{REQUEST_LAG}): {len(ticks)} iterations done in the timing model, "
            f"{request - last} cycles after the last tick")


def scenario_guard(spec):
    """A stop-rule scenario whose watched windows meet the deadline guard."""
    spec = place(spec)
    lines, summary, frames = stops.scenario_stops(spec)
    feeds = ts.build_feeds(spec, tv.Host(), tv.ClassTables())[1]
    extra = ["CHECK_DEADLINES"]
    if spec.get("consumer_no_stall"):
        extra += ["CONSUMER 100", "CONSUMER_NO_STALL"]
    for first, second in spec.get("beside", []):
        extra.append(f"EXPECT_BESIDE {first} {second}")
    errors = [tv.err_line(entry) for feed in feeds for entry in feed.errors]
    lines = lines[:1] + extra + lines[1:-1] + errors + lines[-1:]

    # the situation as the timing model plays it, with its own checks
    cfg = spec["guard_check"]
    if cfg["kind"] == "cap_burst":
        summary += caps_reached(spec)
    watched = watched_streams(cfg)
    sim = model_run(spec, feeds)
    trace = model_trace(sim)
    out = st.replay(trace)
    summary += [f"timing model, placed period register "
                f"{next(s.get('period_register') for s in spec['streams'] if s['stream'] == cfg['stream'])}"
                if spec.get("place") else "timing model"]
    summary += timeline(trace, out, watched)
    if spec.get("place"):
        summary.append(placement(spec, trace, out))
    if cfg["kind"] == "lane_burst":
        summary += lane_lines(Run(trace, out))
    problems = points(cfg, trace, out, None, feeds)
    summary += [f"timing model against the test's points: {'met' if not problems else 'missed'}"]
    summary += [f"  {line}" for line in problems]
    return lines, summary, frames


def caps_reached(spec):
    """Fails unless the model decode of every window runs to its stream's cap unconverged, so
    that a window cut short shows in its iteration count."""
    exact = dict(spec, stream_defaults=dict(spec.get("stream_defaults", {}), loose=False),
                 streams=[dict(entry, loose=False) for entry in spec["streams"]])
    feeds = ts.build_feeds(exact, tv.Host(), tv.ClassTables())[1]
    early = [f"stream {feed.stream} window {frame.wseq} after {frame.result.iterations}"
             for feed in feeds for frame in feed.frames
             if not frame.result.unconverged or frame.result.iterations != feed.spec["cap"]]
    if early:
        raise ScenarioError("windows that end before their cap: " + ", ".join(early))
    return [f"model decode: all {sum(len(feed.frames) for feed in feeds)} windows run to their "
            "caps unconverged"]


tv.SCENARIOS.update({
    "guard": scenario_guard,
})


# checks of a run

def header_fields(header):
    return {
        "wseq": (header >> 16) & 0xFFFF,
        "iterations": (header >> 32) & 0xFF,
        "legs": (header >> 40) & 0x1F,
        "unconverged": (header >> 48) & 1,
        "late": (header >> 50) & 1,
        "truncated": (header >> 51) & 1,
    }


class Run:
    """Port events of one run, by tag, with the replay's windows."""

    def __init__(self, trace, out):
        self.out = out
        self.events = {}
        for cycle, events in trace:
            for tag, args in events:
                self.events.setdefault(tag, []).append((cycle, args))

    def window(self, stream, wseq):
        return next((w for w in self.out.windows if w.stream == stream and w.wseq == wseq
                     and not w.retiring), None)

    def tagged(self, tag, first, last):
        """(cycle, args) of a tag within cycles first..last."""
        return [(cycle, args) for cycle, args in self.events.get(tag, [])
                if first <= cycle <= last]

    def dispatches(self, window):
        """(cycle, engine, resume) of the window's dispatches."""
        end = window.committed if window.committed is not None else self.out.last_cycle
        return [(cycle, args[1], args[3]) for cycle, args in self.events.get("DISP", [])
                if args[0] == window.stream and args[2] == window.wseq and cycle <= end]

    def state_changes(self, engine, first, last):
        return [(cycle, args[1]) for cycle, args in self.events.get("ESTATE", [])
                if args[0] == engine and first <= cycle <= last]

    def engine_ticks(self, tag, engine, first, last):
        return [cycle for cycle, args in self.events.get(tag, [])
                if args[0] == engine and first <= cycle <= last]

    def commits(self, window):
        """TRUNC handshakes of the window: (cycle, saved)."""
        return [(cycle, args[2]) for cycle, args in self.events.get("TRUNC", [])
                if args[0] == window.stream and args[1] == window.wseq]

    def offers(self, window):
        return [(cycle, args[2]) for cycle, args in self.events.get("TRUNC_OFFER", [])
                if args[0] == window.stream and args[1] == window.wseq]


def frame_of(received, stream, wseq):
    if received is None:
        return None
    for beats in received.get(stream, []):
        if (beats[0] >> 16) & 0xFFFF == wseq:
            return header_fields(beats[0])
    return "missing"


def on_time(run, window, fields, problems, label):
    """Committed by the deadline, by the trace and by the frame's late flag."""
    if window.committed is None:
        problems.append(f"{label}: never committed")
        return
    margin = window.deadline - window.committed
    print(f"{label}: ready {window.ready}, deadline {window.deadline}, committed "
          f"{window.committed} ({margin} cycles {'before' if margin >= 0 else 'after'} its "
          "deadline)")
    if margin < 0:
        problems.append(f"{label}: committed {-margin} cycles after its deadline")
    if isinstance(fields, dict) and fields["late"]:
        problems.append(f"{label}: the frame carries the late flag")


def frame_flags(fields, problems, label, truncated=True, engine_less=None):
    if fields is None:
        return
    if fields == "missing":
        problems.append(f"{label}: no frame received")
        return
    print(f"{label} frame: iterations {fields['iterations']}, legs {fields['legs']}, "
          f"unconverged {fields['unconverged']}, late {fields['late']}, truncated "
          f"{fields['truncated']}")
    if fields["truncated"] != int(truncated):
        problems.append(f"{label}: truncated flag {fields['truncated']}, "
                        f"{int(truncated)} expected")
    if engine_less is True and fields["legs"] != 0:
        problems.append(f"{label}: {fields['legs']} legs, committed from an engine or a context "
                        "where a window that never ran was due")
    if engine_less is False and fields["legs"] == 0:
        problems.append(f"{label}: 0 legs, committed as a window that never ran")


def engine_path(run, window, problems, label):
    """Engine, start and end of a window that ran once without a stop: (engine, start, end)."""
    dispatches = run.dispatches(window)
    if len(dispatches) != 1 or dispatches[0][2]:
        problems.append(f"{label}: dispatched {dispatches}, one new dispatch expected")
        return None
    cycle, engine, _ = dispatches[0]
    changes = run.state_changes(engine, cycle, window.committed or run.out.last_cycle)
    start = next((c for c, state in changes if state == sm.ESTATE_RUNNING), None)
    done = next((c for c, state in changes if state == sm.ESTATE_DONE), None)
    if window.stops or any(state == sm.ESTATE_STOPPED for _, state in changes):
        problems.append(f"{label}: stopped on engine {engine}")
        return None
    if start is None or done is None:
        problems.append(f"{label}: no start or no end on engine {engine}")
        return None
    return engine, start, done


def running_point(run, cfg, window, fields, leglen, problems, label):
    path = engine_path(run, window, problems, label)
    if path is None:
        return
    engine, start, done = path
    ticks = run.engine_ticks("ITER", engine, start, done)
    requests = run.engine_ticks("TRUNC_REQ", engine, start, done)
    if not requests:
        problems.append(f"{label}: no truncation request while it ran on engine {engine}")
        return
    request = requests[0]
    before = [t for t in ticks if t <= request]
    kind = cfg["kind"]
    print(f"{label}: engine {engine}, started {start}, truncation request {request} after "
          f"{len(before)} iterations ({request - before[-1] if before else request - start} "
          f"cycles after the last tick), {len(ticks)} iterations, done {done}")
    if kind == "run_scan":
        cap = cfg["cap"]
        if len(before) != cap or len(ticks) != cap:
            problems.append(f"{label}: request after {len(before)} of {len(ticks)} iterations, "
                            f"not in the final scan after iteration {cap}")
        frame_flags(fields, problems, label, truncated=False)
        if isinstance(fields, dict) and fields["iterations"] != cap:
            problems.append(f"{label}: frame gives {fields['iterations']} iterations, the cap "
                            f"is {cap}")
        return
    if not before or len(before) % leglen == 0:
        problems.append(f"{label}: request after {len(before)} iterations, so no iteration's "
                        "check phase follows the last tick")
        return
    offset = request - before[-1]
    if kind == "run_check" and not 0 <= offset < CHECK_START_SPAN:
        problems.append(f"{label}: request {offset} cycles into the iteration, not at the "
                        f"start of its check phase (0 to {CHECK_START_SPAN - 1})")
    if kind == "run_variable" and not VARIABLE_MIDDLE[0] <= offset <= VARIABLE_MIDDLE[1]:
        problems.append(f"{label}: request {offset} cycles into the iteration, not in the "
                        f"middle of its variable phase ({VARIABLE_MIDDLE[0]} to "
                        f"{VARIABLE_MIDDLE[1]})")
    # the iteration under way completes, and the window ends there
    if len(ticks) != len(before) + 1:
        problems.append(f"{label}: {len(ticks)} iterations, the window should end at the next "
                        f"boundary after {len(before)}")
    frame_flags(fields, problems, label, truncated=True, engine_less=False)
    if isinstance(fields, dict) and fields["iterations"] != len(ticks):
        problems.append(f"{label}: frame gives {fields['iterations']} iterations, the engine "
                        f"ticked {len(ticks)}")


def saved_then_committed(run, window, problems, label):
    """(save end, commit handshake) of a window saved once and committed from its context."""
    if window.stops != 1:
        problems.append(f"{label}: stopped {window.stops} times, once expected")
    if any(resume for _, _, resume in run.dispatches(window)):
        problems.append(f"{label}: resumed after its save")
    end = window.committed if window.committed is not None else run.out.last_cycle
    saves = [c for c, args in run.events.get("SAVE_DONE", [])
             if args[0] == window.stream and (window.first_dispatch or 0) <= c <= end]
    commits = run.commits(window)
    if not saves or not commits:
        problems.append(f"{label}: save ends {saves}, context commits {commits}")
        return None
    if commits[0][1] != 1:
        problems.append(f"{label}: committed without an engine as a window that never ran")
    return saves[0], commits[0][0]


def points(cfg, trace, out, received, feeds):
    """Problems with the test's own points in a run (received frames given) or in the timing
    model's run (received None, so no frame is looked at)."""
    run = Run(trace, out)
    problems = []
    kind = cfg["kind"]
    if kind == "lane_burst":
        return lane_burst(run, cfg, received)
    if kind == "cap_burst":
        return cap_burst(run, received, feeds)
    stream = cfg["stream"]
    wseq = cfg.get("wseq", 0)
    window = run.window(stream, wseq)
    label = f"stream {stream} window {wseq}"
    if window is None:
        return [f"{label}: not announced"]
    fields = frame_of(received, stream, wseq)
    feed = next(f for f in feeds if f.stream == stream)
    leglen = feed.code_class.params.leglen

    if kind in ("run_check", "run_variable", "run_scan"):
        running_point(run, cfg, window, fields, leglen, problems, label)

    elif kind in ("waiting", "fold_loads"):
        if window.first_dispatch is not None:
            problems.append(f"{label}: dispatched at {window.first_dispatch}")
        commits = run.commits(window)
        if not commits or commits[0][1] != 0:
            problems.append(f"{label}: commits without an engine {commits}, one of a window "
                            "that never ran expected")
        frame_flags(fields, problems, label, engine_less=True)
        if kind == "fold_loads" and commits:
            offer = (run.offers(window) or commits)[0][0]
            loads = []
            for cycle, args in run.events.get("DISP", []):
                if args[3] or cycle > offer:
                    continue
                started = run.state_changes(args[1], cycle + 1, run.out.last_cycle)
                start = next((c for c, s in started if s == sm.ESTATE_RUNNING), None)
                if start is not None and start >= offer:
                    loads.append((args[0], args[1], cycle, start))
            print(f"{label}: offered for its fold at {offer}, loads still running then "
                  f"(stream, engine, dispatch, start): {loads}")
            if len(loads) < cfg.get("loads", 4):
                problems.append(f"{label}: {len(loads)} loads under way at the fold's offer, "
                                f"{cfg.get('loads', 4)} expected")

    elif kind in ("preempted", "commit_restore", "saving"):
        found = saved_then_committed(run, window, problems, label)
        frame_flags(fields, problems, label, engine_less=False)
        if found:
            saved, committed = found
            offer = (run.offers(window) or [(committed, 1)])[0][0]
            print(f"{label}: save ended {saved}, offered for its commit from the context at "
                  f"{offer}, handshake {committed}")
            if kind == "saving" and offer - saved > st.SELECT_LATENCY:
                problems.append(f"{label}: offered {offer - saved} cycles after its save ended, "
                                "so its truncation point had not passed during the save")
            if kind != "saving" and offer - saved < PREEMPTED_WAIT_MIN:
                problems.append(f"{label}: offered {offer - saved} cycles after its save ended, "
                                f"less than the {PREEMPTED_WAIT_MIN} that show a preempted wait")
            if kind == "commit_restore":
                restores = []
                for cycle, args in run.events.get("DISP", []):
                    if not args[3] or args[0] == stream:
                        continue
                    started = run.state_changes(args[1], cycle + 1, run.out.last_cycle)
                    resumed = next((c for c, s in started if s == sm.ESTATE_RUNNING), None)
                    if resumed is not None and cycle <= window.committed and resumed >= committed:
                        restores.append((args[0], cycle, resumed))
                print(f"{label}: restores beside its commit (stream, dispatch, resume): "
                      f"{restores}")
                if not restores:
                    problems.append(f"{label}: no restore ran beside its commit")

    elif kind == "stop_cutoff":
        path = engine_path(run, window, problems, label)
        if path:
            engine, start, done = path
            asked = run.engine_ticks("STOP_REQ", engine, start, done)
            cut = run.engine_ticks("TRUNC_REQ", engine, start, done)
            print(f"{label}: engine {engine}, stop requested {asked}, truncation requested "
                  f"{cut}, done {done}")
            if not asked or not cut or cut[0] < asked[0]:
                problems.append(f"{label}: no stop request that a truncation request followed")
            elif cut[0] - asked[0] > sm.LEG_COST + 8 * sm.ITER_COST:
                problems.append(f"{label}: the truncation came {cut[0] - asked[0]} cycles after "
                                "the stop request, more than a leg")
        frame_flags(fields, problems, label, engine_less=False)

    elif kind == "overload_pair":
        overloaded = run.window(cfg["overloaded"], cfg.get("overloaded_wseq", 0))
        olabel = f"stream {cfg['overloaded']} window {cfg.get('overloaded_wseq', 0)}"
        if overloaded is None:
            problems.append(f"{olabel}: not announced")
        else:
            found = saved_then_committed(run, overloaded, problems, olabel)
            ofields = frame_of(received, overloaded.stream, overloaded.wseq)
            frame_flags(ofields, problems, olabel, engine_less=False)
            on_time(run, overloaded, ofields, problems, olabel)
            mine = run.commits(window)
            frame_flags(fields, problems, label)
            if found and mine:
                print(f"{olabel} committed from its context at {found[1]}, {label} without an "
                      f"engine at {mine[0][0]}; deadlines {overloaded.deadline} and "
                      f"{window.deadline}")
                gap = window.deadline - overloaded.deadline
                if not 0 <= gap <= cfg.get("deadline_gap_max", 2 * HANDOVER_MAX):
                    problems.append(f"{label}: deadline {gap} cycles after the overloaded "
                                    "window's, not just behind it")
            elif not mine:
                problems.append(f"{label}: not committed without an engine")

    elif kind == "gap_pair":
        second = run.window(stream, wseq + 1)
        slabel = f"stream {stream} window {wseq + 1}"
        if second is None:
            problems.append(f"{slabel}: not announced")
        else:
            if second.ready != window.ready:
                problems.append(f"{label} and {slabel} ready at {window.ready} and "
                                f"{second.ready}, not by one packet")
            sfields = frame_of(received, stream, wseq + 1)
            frame_flags(fields, problems, label)
            frame_flags(sfields, problems, slabel)
            on_time(run, second, sfields, problems, slabel)
            if (window.committed is not None and second.committed is not None
                    and not window.committed < second.committed):
                problems.append(f"{slabel}: committed at {second.committed}, not after "
                                f"{label} at {window.committed}")

    elif kind == "idle_cap":
        frame_flags(fields, problems, label, truncated=False)
        if isinstance(fields, dict) and fields["unconverged"] and fields["iterations"] != cfg["cap"]:
            problems.append(f"{label}: ended unconverged after {fields['iterations']} "
                            f"iterations, not at its cap of {cfg['cap']}")
        earlier = [w for w in run.out.windows if w.stream == stream and w.wseq < wseq]
        last = max((w.committed for w in earlier if w.committed is not None), default=None)
        if last is not None and window.ready - last < cfg.get("idle_min", 2000):
            problems.append(f"{label}: its stream was idle only {window.ready - last} cycles")
        span = cfg.get("aligned", 80)
        starts = []
        for e in range(sm.ENGINES):
            legs = run.engine_ticks("LEG", e, window.ready - span, window.ready + span)
            runs = [c for c, s in run.state_changes(e, window.ready - span, window.ready + span)
                    if s == sm.ESTATE_RUNNING]
            starts.append(sorted(legs + runs)[:1])
        print(f"{label}: ready {window.ready}, legs or starts of the engines within {span} "
              f"cycles of it: {starts}")
        if not all(starts):
            problems.append(f"{label}: not every engine started a leg within {span} cycles of "
                            "its ready time")
        asked = run.tagged("STOP_REQ", window.ready, window.ready + cfg.get("stop_within", 60))
        if not asked:
            problems.append(f"{label}: no stop request within {cfg.get('stop_within', 60)} "
                            "cycles of its ready time")

    elif kind == "load_abort":
        dispatches = run.dispatches(window)
        if not dispatches or dispatches[0][2]:
            problems.append(f"{label}: dispatches {dispatches}, a new dispatch expected")
        else:
            cycle, engine, _ = dispatches[0]
            before = [s for c, s in run.state_changes(engine, 0, cycle)]
            aborts = run.engine_ticks("LOAD_ABORT", engine, cycle, run.out.last_cycle)
            if before[-1:] != [sm.ESTATE_STOPPED]:
                problems.append(f"{label}: engine {engine} was not being saved at the dispatch")
            if not aborts:
                problems.append(f"{label}: no load abort on engine {engine}")
            else:
                starts = [c for c, s in run.state_changes(engine, cycle, aborts[0])
                          if s == sm.ESTATE_RUNNING]
                print(f"{label}: dispatched at {cycle} to engine {engine} beside its save, load "
                      f"aborted at {aborts[0]}, starts on the engine before it {starts}")
                if starts:
                    problems.append(f"{label}: engine {engine} started at {starts[0]}, before "
                                    "the load abort")
        commits = run.commits(window)
        if not commits or commits[0][1] != 0:
            problems.append(f"{label}: commits without an engine {commits}, the fold of a "
                            "window that never ran expected")
        frame_flags(fields, problems, label, engine_less=True)
    else:
        problems.append(f"unknown guard check {kind}")

    if kind != "overload_pair" or window.committed is not None:
        on_time(run, window, fields, problems, label)
    for other in cfg.get("on_time", []):
        for w in (w for w in run.out.windows if w.stream == other and not w.retiring):
            if w.committed is None or w.committed > w.deadline:
                problems.append(f"stream {other} window {w.wseq} committed at {w.committed}, "
                                f"deadline {w.deadline}")
    return problems


def lane_lines(run):
    """One line per commit from the lane, in offer order, with its place on the lane, and the
    lane commits that went ahead of each late one after its point."""
    lines = []
    offers = run.out.lane_log
    taken = {(args[0], args[1]): cycle for cycle, args in run.events.get("TRUNC", [])}
    spans = []
    for cycle, s, wseq, saved, deadline, rank, point, due in offers:
        window = run.window(s, wseq)
        committed = window.committed if window is not None else None
        spans.append((cycle, s, wseq, deadline, committed))
        cost = "never committed" if committed is None else f"{committed - cycle} cycles"
        lines.append(f"lane: stream {s} window {wseq} {'context' if saved else 'fold'}, ready "
                     f"{window.ready if window else None}, deadline {deadline}, rank {rank}, "
                     f"point {point}, due {due}, offered {cycle}, taken {taken.get((s, wseq))}, "
                     f"committed {committed} ({cost} from the offer)")
    for cycle, s, wseq, deadline, committed in spans:
        if committed is None or committed <= deadline:
            continue
        entry = next(e for e in offers if e[1] == s and e[2] == wseq)
        due = entry[7] if entry[7] is not None else cycle
        ahead = [(c, x, w, d, done) for c, x, w, d, done in spans
                 if due <= c < cycle or (c < due and done is not None and done > due)]
        text = ", ".join(f"{x}:{w} (deadline {d}, {done - c if done else None} cycles)"
                         for c, x, w, d, done in ahead)
        lines.append(f"late by {committed - deadline}: stream {s} window {wseq}, due {due}, "
                     f"offered {cycle}, lane commits after its point: {len(ahead)}, "
                     f"its rank {entry[5]}: {text}")
    return lines


def lane_burst(run, cfg, received):
    """Every window of the run committed by its deadline with the late flag clear, and at
    least lane_min of them committed from the lane."""
    problems = []
    windows = [w for w in run.out.windows if not w.retiring]
    for window in windows:
        label = f"stream {window.stream} window {window.wseq}"
        fields = frame_of(received, window.stream, window.wseq)
        if fields == "missing":
            problems.append(f"{label}: no frame received")
            continue
        on_time(run, window, fields, problems, label)
    lane = len(run.out.lane_log)
    print(f"{len(windows)} windows, {lane} offered to the lane")
    if lane < cfg.get("lane_min", 1):
        problems.append(f"{lane} windows offered to the lane, at least "
                        f"{cfg.get('lane_min', 1)} expected")
    return problems


def cap_burst(run, received, feeds):
    """Every window of the run ran to its stream's cap and was committed by its deadline,
    neither truncated nor late."""
    problems = []
    caps = {feed.stream: feed.spec.get("cap", 200) for feed in feeds}
    windows = [w for w in run.out.windows if not w.retiring]
    for window in windows:
        label = f"stream {window.stream} window {window.wseq}"
        fields = frame_of(received, window.stream, window.wseq)
        frame_flags(fields, problems, label, truncated=False)
        if isinstance(fields, dict) and fields["iterations"] != caps[window.stream]:
            problems.append(f"{label}: {fields['iterations']} iterations, its cap is "
                            f"{caps[window.stream]}")
        on_time(run, window, fields, problems, label)
    print(f"{len(windows)} windows")
    return problems


def carry_distinguished(feed, path_frames, same_frame, wseq):
    """The next window decodes differently after a fold than after a cut on an engine, so the
    frame check can tell which carry it got."""
    never = path_frames(feed, 0, never=True)
    cut = path_frames(feed, 1, never=False)
    return len(never) > wseq + 1 and not same_frame(never[wseq + 1], cut[wseq + 1])


def guard_check(out, trace, spec, feeds, received, verdicts):
    import hb_share_check as sc
    cfg = spec["guard_check"]
    watched = watched_streams(cfg)
    print("timeline of the watched streams:")
    for line in timeline(trace, out, watched):
        print(line)
    problems = points(cfg, trace, out, received, feeds)
    if cfg.get("carry"):
        feed = next(f for f in feeds if f.stream == cfg["stream"])
        if cfg.get("wseq", 0) != 0:
            problems.append("the carry check takes window 0 of its stream")
        elif not carry_distinguished(feed, sc.path_frames, sc.same_frame, 0):
            problems.append(f"stream {cfg['stream']} window 1 decodes the same after a fold and "
                            "after a cut on an engine, so its frame cannot tell the carry")
    if cfg["kind"] == "lane_burst":
        for line in lane_lines(Run(trace, out)):
            print(line)
    for line in problems:
        print(f"  {line}")
    failed = f"{len(problems)} problems"
    if cfg["kind"] == "cap_burst":
        done = "every window ran to its cap and was committed by its deadline, neither " \
            "truncated nor late"
        caps = {feed.stream: feed.spec.get("cap", 200) for feed in feeds}
        windows = [w for w in out.windows if not w.retiring]
        fields = [(w, frame_of(received, w.stream, w.wseq)) for w in windows]
        short = [f"{w.stream}/{w.wseq}" for w, f in fields
                 if isinstance(f, dict) and (f["truncated"] or f["iterations"] != caps[w.stream])]
        late = [f"{w.stream}/{w.wseq}" for w, f in fields
                if (isinstance(f, dict) and f["late"]) or w.committed is None
                or w.committed > w.deadline]
        if short:
            failed += (f", {len(short)} of {len(windows)} windows short of their caps "
                       f"({', '.join(short)})")
        if late:
            failed += f", {len(late)} late ({', '.join(late)})"
    elif cfg["kind"] == "lane_burst":
        done = "every window committed by its deadline with the late flag clear"
        windows = [w for w in out.windows if not w.retiring]
        late = [w.committed - w.deadline for w in windows
                if w.committed is not None and w.committed > w.deadline]
        if late:
            failed += (f", {len(late)} of {len(windows)} windows committed late, by up to "
                       f"{max(late)} cycles")
    else:
        done = (f"{cfg['kind']}: stream {cfg['stream']} window {cfg.get('wseq', 0)} committed "
                "by its deadline as the guard requires")
    verdicts.say("guard", not problems, failed if problems else done)
