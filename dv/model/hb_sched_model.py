"""Transaction-level model of window dispatch over the four engines."""

import heapq
from dataclasses import dataclass, field

ENGINES = 4
DEADLINE_ROUNDS = 4

# cycle costs of one window on a free engine
LOAD_CYCLES = 200
INIT_PASS_CYCLES = 42
ITERATION_CYCLES = 72
FINAL_CYCLES = 64
COMMIT_CYCLES = 150


def window_cycles(iterations, legs):
    """Upper bound of one window's engine occupancy, commit included."""
    return (LOAD_CYCLES + INIT_PASS_CYCLES * max(legs, 1) + ITERATION_CYCLES * iterations
            + FINAL_CYCLES + COMMIT_CYCLES)


@dataclass
class WindowJob:
    stream: int
    wseq: int
    ready: int
    cycles: int
    iterations: int = 0
    period: int = 4000
    weight: int = 1
    start: int = None
    finish: int = None
    engine: int = None
    truncated: bool = False
    skipped: bool = False        # committed at its deadline without reaching an engine
    iterations_done: int = None

    @property
    def deadline(self):
        return self.ready + DEADLINE_ROUNDS * self.period


@dataclass
class ScheduleRun:
    jobs: list
    engine_busy: list = field(default_factory=lambda: [0] * ENGINES)

    def late(self):
        return [job for job in self.jobs if job.finish > job.deadline]

    def shares(self, start, stop):
        """Each stream's fraction of the engine iterations executed in [start, stop)."""
        totals = {}
        for job in self.jobs:
            if job.start is None or job.cycles == 0:
                continue
            overlap = max(0, min(job.finish, stop) - max(job.start, start))
            done = (job.iterations_done or 0) * overlap / job.cycles
            totals[job.stream] = totals.get(job.stream, 0.0) + done
        grand = sum(totals.values()) or 1.0
        return {stream: value / grand for stream, value in totals.items()}


def simulate(jobs, engines=ENGINES, truncate=False):
    """Earliest-deadline dispatch, lowest stream on ties, lowest free engine first.

    A stream's next window waits for the commit of its previous one. With
    truncate, a window still running at its deadline ends there.
    """
    by_stream = {}
    for job in sorted(jobs, key=lambda j: (j.stream, j.wseq)):
        by_stream.setdefault(job.stream, []).append(job)
    head = {stream: 0 for stream in by_stream}
    busy_until = [0] * engines
    stream_free = {stream: 0 for stream in by_stream}
    times = sorted({job.ready for job in jobs})
    pending = list(times)
    heapq.heapify(pending)
    now = 0
    remaining = len(jobs)

    while remaining:
        if pending:
            now = max(now, heapq.heappop(pending))
        candidates = []
        for stream, queue in by_stream.items():
            if head[stream] >= len(queue):
                continue
            job = queue[head[stream]]
            if job.ready <= now and stream_free[stream] <= now:
                candidates.append((job.deadline, stream, job))
        candidates.sort(key=lambda c: (c[0], c[1]))
        dispatched = False
        for _, stream, job in candidates:
            if truncate and now >= job.deadline:
                # never reached an engine: zero correction, committed at once
                job.start = job.finish = now
                job.truncated = job.skipped = True
                job.iterations_done = 0
                stream_free[stream] = now
                head[stream] += 1
                remaining -= 1
                heapq.heappush(pending, now)
                dispatched = True
                continue
            free = [e for e in range(engines) if busy_until[e] <= now]
            if not free:
                continue
            engine = free[0]
            job.start = now
            job.engine = engine
            cycles = job.cycles
            job.iterations_done = job.iterations
            if truncate and now + cycles > job.deadline:
                # a running window ends at its next iteration boundary
                overhead = LOAD_CYCLES + INIT_PASS_CYCLES
                done = max(0, (job.deadline - now - overhead) // ITERATION_CYCLES + 1)
                job.iterations_done = min(done, job.iterations)
                cycles = min(cycles, overhead + ITERATION_CYCLES * job.iterations_done
                             + FINAL_CYCLES + COMMIT_CYCLES)
                job.truncated = True
            job.finish = now + cycles
            busy_until[engine] = job.finish
            stream_free[stream] = job.finish
            head[stream] += 1
            remaining -= 1
            heapq.heappush(pending, job.finish)
            dispatched = True
        if not dispatched and not pending:
            # nothing ready yet: jump to the next engine release or stream release
            upcoming = [t for t in busy_until + list(stream_free.values()) if t > now]
            if not upcoming:
                raise RuntimeError("scheduler model made no progress")
            heapq.heappush(pending, min(upcoming))
    return ScheduleRun(jobs)


def ring_peak(jobs_by_stream, arrivals):
    """Largest ring occupancy per stream, given round arrival times and window commits."""
    peaks = {}
    for stream, times in arrivals.items():
        commits = sorted(job.finish for job in jobs_by_stream.get(stream, []))
        peak = 0
        for r, arrival in enumerate(times):
            released = 4 * sum(1 for finish in commits if finish <= arrival)
            peak = max(peak, r + 1 - released)
        peaks[stream] = peak
    return peaks


# Weighted-fair sharing, latest start, preemption and truncation

QUANTUM = 8
DEFICIT_MIN = -2048
DEFICIT_MAX = 2047
ITER_COST = 72
LEG_COST = 42
FIXED_COST = 5500
STREAMS = 16
QUEUE_DEPTH = 3

# head window states
WAITING = "waiting"
LOADING = "loading"
RUNNING = "running"
SAVING = "saving"
PREEMPTED = "preempted"
COMMITTING = "committing"

# engine states as on eng_state
ESTATE_IDLE = 0
ESTATE_RUNNING = 1
ESTATE_DONE = 2
ESTATE_STOPPED = 3

URGENT = 1
ELIGIBLE = 2
OTHER = 3


def clamp_deficit(value):
    return max(DEFICIT_MIN, min(DEFICIT_MAX, value))


def latest_start(deadline, cap, done, deficit):
    n = min(cap - done, deficit)
    return deadline - (ITER_COST * n + LEG_COST * (n // 8 + 1) + FIXED_COST)


@dataclass
class ShareWindow:
    stream: int
    wseq: int
    ready: int
    deadline: int
    erase: int = 0
    state: str = WAITING
    done: int = 0
    cap: int = None              # latched at the first dispatch
    engine: int = None
    dispatched: bool = False
    truncating: bool = False
    retiring: bool = False
    eligible_at_ready: bool = None
    share_at_ready: int = None   # N at the ready time, for the within-share test
    ls_at_ready: int = None
    first_dispatch: int = None
    first_eligible: int = None
    share_first: int = None
    ls_first: int = None
    committed: int = None
    truncated: bool = False
    stops: int = 0


@dataclass
class ShareStream:
    enabled: bool = False
    halted: bool = False
    deficit: int = 0
    weight_reg: int = 1
    weight_sampled: int = None
    cap_reg: int = 200
    period_reg: int = 4000
    queue: list = field(default_factory=list)
    finished: list = field(default_factory=list)

    def weight(self):
        return self.weight_reg if self.weight_sampled is None else self.weight_sampled


@dataclass
class ShareEngine:
    state: int = ESTATE_IDLE
    window: ShareWindow = None
    leg_done: int = 0
    leglen: int = 8


class ShareScheduler:
    """The scheduler's rules, driven by events at its ports.

    The same object is fed either by the trace of a simulation or by the
    timing model below, and answers what the rules decide at a given cycle.
    """

    def __init__(self, engines=ENGINES):
        self.streams = [ShareStream() for _ in range(STREAMS)]
        self.engines = [ShareEngine() for _ in range(engines)]
        self.stop_engine = None
        self.replenishments = 0

    # stream status

    def backlogged(self, s):
        return any(w.state != COMMITTING and not w.retiring for w in self.streams[s].queue)

    def eligible(self, s):
        return self.backlogged(s) and self.streams[s].deficit > 0

    def settle_deficits(self):
        """Idle streams give up credit. Returns True when a replenishment was made."""
        backlog = []
        for s, stream in enumerate(self.streams):
            if self.backlogged(s):
                backlog.append(s)
            else:
                stream.deficit = min(stream.deficit, 0)
        if backlog and not any(self.streams[s].deficit > 0 for s in backlog):
            for s in backlog:
                stream = self.streams[s]
                stream.deficit = clamp_deficit(stream.deficit + QUANTUM * stream.weight())
            self.replenishments += 1
            return True
        return False

    def needs_replenish(self):
        backlog = [s for s in range(STREAMS) if self.backlogged(s)]
        return bool(backlog) and not any(self.streams[s].deficit > 0 for s in backlog)

    def head(self, s):
        queue = self.streams[s].queue
        return queue[0] if queue else None

    def window_cap(self, s, window):
        return window.cap if window.cap is not None else self.streams[s].cap_reg

    def latest(self, s, window):
        return latest_start(window.deadline, self.window_cap(s, window), window.done,
                            self.streams[s].deficit)

    def dispatchable(self, s, now):
        stream = self.streams[s]
        window = self.head(s)
        return (stream.enabled and not stream.halted and window is not None
                and not window.retiring and window.state in (WAITING, PREEMPTED)
                and now <= window.deadline)

    def window_class(self, s, now):
        if not self.eligible(s):
            return OTHER
        return URGENT if now >= self.latest(s, self.head(s)) else ELIGIBLE

    def free_engines(self):
        return [e for e, engine in enumerate(self.engines)
                if engine.state == ESTATE_IDLE and engine.window is None]

    def ranked(self, now):
        """Dispatchable heads, best first: (class, deadline, stream)."""
        return sorted((self.window_class(s, now), self.head(s).deadline, s)
                      for s in range(STREAMS) if self.dispatchable(s, now))

    def choice(self, now):
        """(stream, engine, resume) of the next dispatch, or None."""
        ranked = self.ranked(now)
        free = self.free_engines()
        if not ranked or not free:
            return None
        s = ranked[0][2]
        return (s, free[0], int(self.head(s).dispatched))

    def stop_pick(self, now):
        """The engine the rules ask to stop at this cycle, or None."""
        if self.stop_engine is not None or self.free_engines():
            return None
        ranked = self.ranked(now)
        if not ranked or ranked[0][0] == OTHER:
            return None
        # an engine being saved will serve one of the waiting windows
        saving = sum(1 for engine in self.engines if engine.state == ESTATE_STOPPED)
        if sum(1 for entry in ranked if entry[0] != OTHER) <= saving:
            return None
        urgent = ranked[0][0] == URGENT
        picks = []
        for e, engine in enumerate(self.engines):
            window = engine.window
            if engine.state != ESTATE_RUNNING or window is None or window.truncating:
                continue
            if window.state != RUNNING or window.retiring:
                continue
            deficit = self.streams[window.stream].deficit
            if (urgent and deficit <= 0) or (not urgent and -deficit > QUANTUM):
                picks.append((engine.leglen - engine.leg_done, e))
        return min(picks)[1] if picks else None

    def truncations(self, now):
        """Heads past their deadline: (stream, kind) with kind engine, saved or waiting."""
        due = []
        for s in range(STREAMS):
            window = self.head(s)
            if window is None or window.retiring or now <= window.deadline:
                continue
            if window.state == RUNNING and not window.truncating:
                due.append((s, "engine"))
            elif window.state == PREEMPTED:
                due.append((s, "saved"))
            elif window.state == WAITING:
                due.append((s, "waiting"))
        return due

    def next_threshold(self, now):
        """First cycle after now at which a class or a deadline changes by time alone."""
        times = []
        for s in range(STREAMS):
            window = self.head(s)
            if window is None or window.retiring:
                continue
            if window.deadline >= now:
                times.append(window.deadline + 1)
            if window.state in (WAITING, PREEMPTED) and self.eligible(s):
                ls = self.latest(s, window)
                if ls > now:
                    times.append(ls)
        return min(times) if times else None

    # events

    def configure(self, s, weight=None, cap=None, period=None, enabled=None):
        stream = self.streams[s]
        if weight is not None:
            stream.weight_reg = weight
        if cap is not None:
            stream.cap_reg = cap
        if period is not None:
            stream.period_reg = period
        if enabled is not None:
            stream.enabled = bool(enabled)

    def enable(self, s):
        stream = self.streams[s]
        stream.enabled = True
        stream.halted = False
        stream.weight_sampled = None
        stream.queue = [w for w in stream.queue if w.engine is not None]

    def disable(self, s):
        stream = self.streams[s]
        stream.enabled = False
        keep = []
        for window in stream.queue:
            if window.engine is not None or window.state == COMMITTING:
                window.retiring = True
                keep.append(window)
        stream.queue = keep

    def window_ready(self, s, wseq, ready, erase=0):
        stream = self.streams[s]
        window = ShareWindow(s, wseq, ready, ready + DEADLINE_ROUNDS * stream.period_reg, erase)
        stream.queue.append(window)
        return window

    def note_ready(self, window):
        """Within-share status of a window, taken once its stream is settled at its ready time."""
        s = window.stream
        window.eligible_at_ready = self.eligible(s)
        if window.eligible_at_ready:
            cap = self.streams[s].cap_reg
            window.share_at_ready = min(cap, self.streams[s].deficit)
            window.ls_at_ready = latest_start(window.deadline, cap, 0, self.streams[s].deficit)

    def dispatch(self, s, e, now):
        stream = self.streams[s]
        window = self.head(s)
        if not window.dispatched:
            window.cap = stream.cap_reg
            window.first_dispatch = now
        window.dispatched = True
        window.state = LOADING
        window.engine = e
        stream.weight_sampled = stream.weight_reg
        self.engines[e].window = window
        self.engines[e].leg_done = 0
        return window

    def engine_state(self, e, state):
        engine = self.engines[e]
        old = engine.state
        engine.state = state
        window = engine.window
        if old == ESTATE_RUNNING and state != ESTATE_RUNNING and self.stop_engine == e:
            self.stop_engine = None
        if window is None:
            return
        if state == ESTATE_RUNNING and window.state == LOADING:
            window.state = RUNNING
            engine.leg_done = 0
        elif state == ESTATE_DONE:
            window.state = COMMITTING
        elif state == ESTATE_STOPPED:
            window.state = SAVING
            window.stops += 1
        elif state == ESTATE_IDLE and old != ESTATE_IDLE:
            window.engine = None
            engine.window = None

    def iteration(self, e):
        engine = self.engines[e]
        window = engine.window
        if window is None:
            return None
        window.done += 1
        engine.leg_done += 1
        stream = self.streams[window.stream]
        stream.deficit = clamp_deficit(stream.deficit - 1)
        return window.stream

    def leg(self, e):
        self.engines[e].leg_done = 0

    def save_done(self, s):
        window = self.head(s)
        if window is None:
            return None
        window.engine = None
        if window.state == SAVING:
            window.state = PREEMPTED
        return window

    def stop_request(self, e):
        self.stop_engine = e

    def truncate_request(self, e):
        window = self.engines[e].window
        if window is not None:
            window.truncating = True
            window.truncated = True
        return window

    def truncate_commit(self, s):
        window = self.head(s)
        if window is not None:
            window.state = COMMITTING
            window.truncated = True
        return window

    def retire(self, s, now):
        """The head leaves: committed, dropped or aborted."""
        stream = self.streams[s]
        if not stream.queue:
            return None
        window = stream.queue.pop(0)
        window.committed = now
        for engine in self.engines:
            if engine.window is window:
                engine.window = None
        if not window.retiring:
            stream.finished.append(window)
        return window

    def load_abort(self, e, now):
        window = self.engines[e].window
        self.engines[e].window = None
        if window is not None:
            self.streams[window.stream].halted = True
            if self.head(window.stream) is window:
                window.retiring = True
                self.retire(window.stream, now)


# Timing model of engines, context manager and commit around the rules

RESTORE_CYCLES = LOAD_CYCLES + 580
SAVE_CYCLES = 600
SCAN_CYCLES = 24
HANDOVER_CYCLES = 64
TRUNC_COMMIT_CYCLES = 100


@dataclass
class PlannedWindow:
    """A window as the stream model decoded it, uninterrupted."""
    stream: int
    wseq: int
    ready: int
    iterations: int
    leglen: int


class ShareSim:
    """Engines, the two context channels and commit, driven by the rules.

    Costs are the budgets of the specification (72 cycles an iteration, 42 an
    initial pass, 200 a load, 600 a save), so the figures are on the slow side
    of what the RTL does.
    """

    def __init__(self, config, windows, engines=ENGINES, iteration_cycles=ITER_COST):
        self.ref = ShareScheduler(engines)
        self.iteration_cycles = iteration_cycles
        for s, cfg in config.items():
            self.ref.configure(s, weight=cfg.get("weight", 1), cap=cfg.get("cap", 200),
                               period=cfg.get("period", 4000), enabled=1)
            self.ref.enable(s)
        self.plans = sorted(windows, key=lambda w: (w.ready, w.stream))
        self.events = []
        self.sequence = 0
        self.load_busy_until = 0
        self.load_queue = []          # trunc commits waiting for the load channel
        self.save_busy_until = 0
        self.engine_plan = [None] * engines
        self.iterations = []          # (cycle, stream)
        self.log = []
        self.trace = []               # port events in the format of the RTL trace
        self.offer = None
        self.trunc_offer = None
        self.config = config

    def emit(self, now, tag, *args):
        self.trace.append(f"{now} {tag}" + "".join(f" {a}" for a in args))

    def set_engine(self, now, e, state):
        if self.ref.engines[e].state != state:
            self.emit(now, "ESTATE", e, state)
        self.ref.engine_state(e, state)

    def push(self, time, kind, *args):
        self.sequence += 1
        heapq.heappush(self.events, (time, self.sequence, kind, args))

    def run(self, until=None):
        for plan in self.plans:
            self.push(plan.ready, "ready", plan)
        ref = self.ref
        now = 0
        for s, cfg in sorted(self.config.items()):
            self.emit(0, "CFG_EN", s, 1)
            self.emit(0, "CFG_WEIGHT", s, cfg.get("weight", 1))
            self.emit(0, "CFG_CAP", s, cfg.get("cap", 200))
            self.emit(0, "CFG_PERIOD", s, cfg.get("period", 4000))
        while self.events:
            now = self.events[0][0]
            if until is not None and now > until:
                break
            while self.events and self.events[0][0] == now:
                _, _, kind, args = heapq.heappop(self.events)
                getattr(self, "on_" + kind)(now, *args)
            while ref.needs_replenish():
                ref.settle_deficits()
            ref.settle_deficits()
            self.note_eligible(now)
            self.decide(now)
            wake = ref.next_threshold(now)
            if wake is not None:
                self.push(wake, "tick")
        return self

    def note_eligible(self, now):
        """Share and latest start of each window at the first cycle its stream is eligible."""
        ref = self.ref
        for s, stream in enumerate(ref.streams):
            if not ref.eligible(s):
                continue
            for window in stream.queue:
                if window.state == WAITING and window.first_eligible is None:
                    cap = stream.cap_reg
                    window.first_eligible = now
                    window.share_first = min(cap, stream.deficit)
                    window.ls_first = latest_start(window.deadline, cap, 0, stream.deficit)

    # decisions

    def decide(self, now):
        ref = self.ref
        for s, kind in ref.truncations(now):
            window = ref.head(s)
            if kind == "engine":
                self.emit(now, "TRUNC_REQ", window.engine)
                ref.truncate_request(window.engine)
            elif not getattr(window, "trunc_queued", False):
                window.trunc_queued = True
                self.load_queue.append(window)
        self.serve_load_channel(now)
        pick = ref.stop_pick(now)
        if pick is not None:
            self.emit(now, "STOP_REQ", pick)
            ref.stop_request(pick)
            self.log.append((now, "stop", pick))

    def offer_pending(self, now):
        """Offers stand while the channel is busy, as disp_valid and trunc_valid do."""
        ref = self.ref
        if self.load_queue and self.trunc_offer is not self.load_queue[0]:
            window = self.load_queue[0]
            self.emit(now, "TRUNC_OFFER", window.stream, window.wseq,
                      int(window.state == PREEMPTED))
            self.trunc_offer = window
        choice = ref.choice(now)
        if choice is None:
            self.offer = None
        elif self.load_busy_until > now:
            offer = choice[:2] + (ref.head(choice[0]).wseq, choice[2])
            if offer != self.offer:
                self.emit(now, "DISP_OFFER", *offer)
                self.offer = offer

    def serve_load_channel(self, now):
        ref = self.ref
        self.offer_pending(now)
        while self.load_busy_until <= now:
            if self.load_queue:
                window = self.load_queue.pop(0)
                saved = int(window.state == PREEMPTED)
                self.emit(now, "TRUNC", window.stream, window.wseq, saved)
                self.trunc_offer = None
                ref.truncate_commit(window.stream)
                self.load_busy_until = now + TRUNC_COMMIT_CYCLES
                self.push(self.load_busy_until, "commit", window.stream)
                self.push(self.load_busy_until, "channel")
                self.offer_pending(now)
                continue
            choice = ref.choice(now)
            if choice is None:
                self.offer = None
                return
            s, e, resume = choice
            wseq = ref.head(s).wseq
            if self.offer != (s, e, wseq, resume):
                self.emit(now, "DISP_OFFER", s, e, wseq, resume)
            self.offer = None
            self.emit(now, "DISP", s, e, wseq, resume)
            window = ref.dispatch(s, e, now)
            self.log.append((now, "dispatch", s, e, resume))
            cost = RESTORE_CYCLES if resume else LOAD_CYCLES
            self.load_busy_until = now + cost
            self.push(now + cost, "start", e, window, resume)
            self.push(now + cost, "channel")
        self.offer_pending(now)

    # events

    def on_tick(self, now):
        pass

    def on_channel(self, now):
        pass

    def on_ready(self, now, plan):
        self.emit(now, "WIN", plan.stream, plan.wseq, 0, 0)
        window = self.ref.window_ready(plan.stream, plan.wseq, now)
        window.need = plan.iterations
        window.leglen = plan.leglen
        self.ref.settle_deficits()
        self.ref.note_ready(window)

    def on_start(self, now, e, window, resume):
        engine = self.ref.engines[e]
        if engine.leglen != window.leglen:
            self.emit(now, "LEGLEN", e, window.leglen)
        engine.leglen = window.leglen
        self.set_engine(now, e, ESTATE_RUNNING)
        self.engine_plan[e] = window
        window.target = min(window.need, window.cap)
        if window.done >= window.target:
            self.push(now + SCAN_CYCLES, "finish", e, window)
        else:
            self.push(now + LEG_COST + self.iteration_cycles, "iteration", e, window)

    def on_iteration(self, now, e, window):
        ref = self.ref
        if ref.engines[e].window is not window:
            return
        ref.iteration(e)
        self.emit(now, "ITER", e)
        self.emit(now, "CNT_ITER", window.stream)
        self.iterations.append((now, window.stream))
        engine = ref.engines[e]
        if window.done >= window.target or window.truncating:
            self.push(now + SCAN_CYCLES, "finish", e, window)
        elif engine.leg_done >= engine.leglen:
            if ref.stop_engine == e:
                self.push(now + SCAN_CYCLES, "stopped", e, window)
            else:
                ref.leg(e)
                self.emit(now, "LEG", e)
                self.push(now + LEG_COST + self.iteration_cycles, "iteration", e, window)
        else:
            self.push(now + self.iteration_cycles, "iteration", e, window)

    def on_finish(self, now, e, window):
        self.emit(now, "EDONE", e)
        self.set_engine(now, e, ESTATE_DONE)
        self.push(now + HANDOVER_CYCLES, "commit", window.stream)
        self.push(now + HANDOVER_CYCLES, "release", e)

    def on_stopped(self, now, e, window):
        self.set_engine(now, e, ESTATE_STOPPED)
        start = max(now, self.save_busy_until)
        self.save_busy_until = start + SAVE_CYCLES
        self.push(self.save_busy_until, "saved", e, window)

    def on_saved(self, now, e, window):
        self.set_engine(now, e, ESTATE_IDLE)
        self.emit(now, "SAVE_DONE", window.stream)
        self.emit(now, "CNT_PREEMPT", window.stream)
        self.ref.save_done(window.stream)

    def on_release(self, now, e):
        self.set_engine(now, e, ESTATE_IDLE)

    def on_commit(self, now, s):
        self.emit(now, "CMT_DONE", s)
        self.ref.retire(s, now)

    def windows(self):
        return [w for stream in self.ref.streams for w in stream.finished]
