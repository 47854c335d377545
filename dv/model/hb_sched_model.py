"""Transaction-level model of window dispatch over the four engines."""

import heapq
import math
import re
from fractions import Fraction
from dataclasses import dataclass, field
from pathlib import Path

ENGINES = 4
DEADLINE_ROUNDS = 4

# cycle costs of one window on a free engine
LOAD_CYCLES = 200
INIT_PASS_CYCLES = 43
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

DEFS_PATH = Path(__file__).resolve().parents[2] / "rtl" / "include" / "hb_defs.vh"


def read_defs(path=DEFS_PATH):
    """Integer localparams of the include file, by name."""
    pattern = r"localparam\s+integer\s+(\w+)\s*=\s*(-?\d+)\s*;"
    return {name: int(value) for name, value in re.findall(pattern, Path(path).read_text())}


GUARD_NAMES = ("HB_SCHED_QUANTUM", "HB_ITER_COST", "HB_LEG_COST", "HB_CHECK_CYCLES",
               "HB_HANDOVER_MAX", "HB_SCHED_FIXED_COST", "HB_SCHED_STOP_COST",
               "HB_SCHED_REQ_LAT", "HB_CTX_ABORT_LAT", "HB_CTX_COMMIT_BOUND",
               "HB_CTX_FOLD_BOUND", "HB_CTX_SAVE_BOUND", "HB_CTX_RESTORE_BOUND",
               "HB_CTX_LOAD_BOUND", "HB_CTX_SOFT_LOAD_BOUND", "HB_CTX_SOFT_RESTORE_BOUND",
               "HB_SCHED_COMMIT_COST", "HB_SCHED_GUARD_RUN",
               "HB_SCHED_GUARD_EL", "HB_SCHED_GUARD_ABORT", "HB_SCHED_STOP_GUARD",
               "HB_SCHED_START_MARGIN", "HB_SCHED_DISPATCH_CUT", "HB_SCHED_RESUME_CUT")
# the scheduler's own decisions between a latest start and the dispatch offer
DECISION_CYCLES = 16
# legs of the victims that the latest start protects against
VICTIM_LEG = 8
# a lane's commit cycle after its last word: the third cycle at the earliest,
# and four more while the other lanes go first
COMMIT_CYCLE_AFTER = 7


def derived_constants(defs):
    """Every guard constant computed from the cycle counts and bounds it rests on."""
    scan = defs["HB_CHECK_CYCLES"]
    iteration = defs["HB_ITER_COST"]
    initial = defs["HB_LEG_COST"]
    request = defs["HB_SCHED_REQ_LAT"]
    save = defs["HB_CTX_SAVE_BOUND"]
    # a soft window's start and restore have bounds of their own
    load = max(defs["HB_CTX_LOAD_BOUND"], defs["HB_CTX_SOFT_LOAD_BOUND"])
    restore = max(defs["HB_CTX_RESTORE_BOUND"], defs["HB_CTX_SOFT_RESTORE_BOUND"])
    commit = max(defs["HB_CTX_COMMIT_BOUND"], defs["HB_CTX_FOLD_BOUND"]) + COMMIT_CYCLE_AFTER
    margin = initial + iteration
    # a new window may be loaded beside a save and starts the cycle after its release
    start_new = max(load, save + 1)
    return {
        "HB_SCHED_COMMIT_COST": commit,
        "HB_SCHED_GUARD_RUN": request + iteration + scan + defs["HB_HANDOVER_MAX"],
        "HB_SCHED_GUARD_EL": request + 2 * commit,
        "HB_SCHED_GUARD_ABORT": request + defs["HB_CTX_ABORT_LAT"],
        "HB_SCHED_STOP_GUARD": scan + save,
        "HB_SCHED_START_MARGIN": margin,
        "HB_SCHED_DISPATCH_CUT": start_new + margin,
        "HB_SCHED_RESUME_CUT": restore + margin,
        "HB_SCHED_FIXED_COST": (initial + VICTIM_LEG * iteration + scan + start_new
                                + scan + defs["HB_HANDOVER_MAX"] + DECISION_CYCLES),
        "HB_SCHED_STOP_COST": (scan + initial + scan + save + restore + scan
                               + defs["HB_HANDOVER_MAX"]),
    }


def guard_defs(path=DEFS_PATH):
    """The include file's scheduler constants, refused when one is missing or does not follow
    from the others."""
    defs = read_defs(path)
    missing = [name for name in GUARD_NAMES if name not in defs]
    if missing:
        raise RuntimeError(f"{Path(path).name} has no {', '.join(missing)}")
    wrong = [f"{name} = {defs[name]}, derived {value}"
             for name, value in derived_constants(defs).items() if defs[name] != value]
    if wrong:
        raise RuntimeError(f"{Path(path).name}: " + "; ".join(wrong))
    return defs


DEFS = guard_defs()
QUANTUM = DEFS["HB_SCHED_QUANTUM"]
DEFICIT_MIN = -2048
DEFICIT_MAX = 2047
ITER_COST = DEFS["HB_ITER_COST"]
LEG_COST = DEFS["HB_LEG_COST"]
SCAN_CYCLES = DEFS["HB_CHECK_CYCLES"]
# Latest start: the victim's leg and scan with legs of 8, its save at the
# arbitration bound with the new window loaded beside it and started the
# cycle after the release, the final scan and hand-over, and 16 cycles of
# decision latency.
FIXED_COST = DEFS["HB_SCHED_FIXED_COST"]
# A stopped window also needs its scan, the initial pass and scan of the leg
# it waits for on another engine, that engine's save and its own restore at
# their bounds, and the final scan and hand-over. The 70 L of that leg is
# added where L is known.
STOP_COST = DEFS["HB_SCHED_STOP_COST"]

# deadline guard
LANE_COMMIT = DEFS["HB_SCHED_COMMIT_COST"]
GUARD_RUN = DEFS["HB_SCHED_GUARD_RUN"]
GUARD_LANE = DEFS["HB_SCHED_GUARD_EL"]
GUARD_ABORT = DEFS["HB_SCHED_GUARD_ABORT"]
STOP_GUARD = DEFS["HB_SCHED_STOP_GUARD"]
DISPATCH_CUT = DEFS["HB_SCHED_DISPATCH_CUT"]
RESUME_CUT = DEFS["HB_SCHED_RESUME_CUT"]
# at most this many lane commits ahead of a window: 15 other streams, each
# with a second window, and its own second window
MOST_AHEAD = 2 * (16 - 1) + 1
# No truncation point or dispatch limit lies further than this before a
# deadline, so the rank need not be computed earlier.
HORIZON = GUARD_LANE + LANE_COMMIT * MOST_AHEAD + GUARD_ABORT + DISPATCH_CUT
# cycles a stream keeps its deficit after its last window is committed
LINGER_CYCLES = 4
# cycles a stream keeps its deficit after the deadline of a truncated last window: the
# ingest lands a stream's round up to 16 packets x 4 beats x 3 ring reads = 192 cycles
# later than its round before, and announces it 2 to 3 cycles after that
TRUNC_LINGER_CYCLES = 256
# The balance is a second deficit that every enabled stream is topped up in,
# whether backlogged or not, up to about one window at the cap.
BALANCE_MAX = 2047
STREAMS = 16
QUEUE_DEPTH = 3
# cycles between a deficit or iteration count change and the urgency or
# protection that uses it
URGENCY_LAG = 3
# The share test of a running window takes its iterations done SHARE_LAG
# cycles before and its time to the deadline SHARE_SLACK_LAG cycles before,
# because the scheduler selects each engine's window figures, forms the
# products and compares them in three registered stages.
SHARE_LAG = 4
SHARE_SLACK_LAG = 3
# the time to the deadline in that test, counted up to 2^15 - 1 cycles
SHARE_SLACK_MAX = 32767
# A window within its share until its deadline is stopped for a window that is
# only eligible when the waiting window's stream holds at least this much
# credit, the shortest leg, and has a greater weight than the window's stream.
STOP_CREDIT = DEFS["HB_LEGLEN_MIN"]
# A window that becomes the head in cycle t can be dispatched from cycle
# t + HEAD_LAG, because the scheduler checks its deadline from the registered
# head.
HEAD_LAG = 2
# A head that starts to wait in cycle t (announced, behind a window that left, back from an
# aborted load, or at the end of its save) shows in the scheduler's head register from t + 1,
# and its latest start takes the two registered stages after that, so it can be urgent from
# t + HEAD_URGENT_LAG.
HEAD_URGENT_LAG = 4
# A change of a head's rank reaches its dispatch limit and the lane this many
# cycles after the scheduler's head registers show it, because the scheduler
# counts the ranks in two registered stages and registers each point compare
# after them.
RANK_LAG = 3
# The head registers take an event at the ports one cycle later (an engine
# that shows stopped in cycle t puts its head in the save state in t + 1), so
# such a rank change reaches the limits and the lane in t + 4. The scheduler's
# own offers change the head register in the cycle the offer shows, and the
# enable bit enters the count at once, so a dispatch, a lane offer and a
# disable are seen in t + 3.
# An engine is no stop candidate in the cycle its leg begins or the next one,
# because its count of iterations left and its stop cut-off follow the new
# leg only after that. A stop asked in those cycles would land at the end of
# the new leg anyway.
LEG_SETTLE = 2
# A window announced in cycle t is counted in its stream's queue from t + 1, so a lane offer
# that shows in cycle t + 2 (picked in t + 1) is the first to see it as a second window.
PAIR_LAG = 2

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


def work_cost(n):
    """Cycles of n iterations with their initial passes in legs of at least 8."""
    return ITER_COST * n + LEG_COST * ((n + 7) // 8)


def latest_start(deadline, cap, done, deficit, fixed=FIXED_COST):
    n = min(cap - done, deficit)
    return deadline - (work_cost(n) + fixed)


@dataclass
class ShareWindow:
    stream: int
    wseq: int
    ready: int
    deadline: int
    erase: int = 0
    head_from: int = None        # first cycle it can be dispatched as the head
    urgent_from: int = None      # first cycle it can be urgent in its present wait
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
    restoring: bool = False      # the load under way is a resume
    abort_requested: bool = False
    aborted: bool = False        # a load of it was aborted at its truncation point
    own_end: bool = False        # it ended on its own where a truncation would have ended it
    cut: str = None              # where a truncated window was committed from
    announced: int = None        # cycle of its announcement
    lane_pair: bool = None       # a second window waited when the lane was offered it
    done_log: list = field(default_factory=lambda: [(0, 0)])

    def count(self, cycle, done):
        self.done = done
        if self.done_log[-1][0] == cycle:
            self.done_log[-1] = (cycle, done)
        else:
            self.done_log.append((cycle, done))
        while len(self.done_log) > 1 and self.done_log[1][0] <= cycle - SHARE_LAG:
            self.done_log.pop(0)

    def done_at(self, cycle):
        value = self.done_log[0][1]
        for when, logged in self.done_log:
            if when > cycle:
                break
            value = logged
        return value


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
    linger_until: int = None
    balance: int = 0

    def weight(self):
        return self.weight_reg if self.weight_sampled is None else self.weight_sampled


@dataclass
class ShareEngine:
    state: int = ESTATE_IDLE
    window: ShareWindow = None
    # a window dispatched while the engine's previous one is being saved
    incoming: ShareWindow = None
    leg_done: int = 0
    leglen: int = 8
    # cycle at which the current leg's initial pass began, while it runs
    leg_start: int = None
    last_tick: int = 0


class ShareScheduler:
    """The scheduler's rules, driven by events at its ports.

    The same object is fed either by the trace of a simulation or by the
    timing model below, and answers what the rules decide at a given cycle.
    """

    def __init__(self, engines=ENGINES, quantum=QUANTUM, fixed_cost=FIXED_COST,
                 trunc_linger=TRUNC_LINGER_CYCLES, eligible_by_credit=False,
                 owed_rule="heavier"):
        self.streams = [ShareStream() for _ in range(STREAMS)]
        self.trunc_linger = trunc_linger
        # a studied rule, not the specification's: the second class by D / w before deadline
        self.eligible_by_credit = eligible_by_credit
        self.owed_rule = owed_rule
        self.engines = [ShareEngine() for _ in range(engines)]
        self.stop_engines = set()
        self.replenishments = 0
        self.quantum = quantum
        self.fixed_cost = fixed_cost
        # The driver sets the cycle before each group of events, so that the
        # latest start can use the deficit of URGENCY_LAG cycles before.
        self.clock = 0
        self.deficit_log = [[(0, 0)] for _ in range(STREAMS)]
        self.balance_log = [[(0, 0)] for _ in range(STREAMS)]
        self.ticks = [0] * STREAMS
        self.before = None
        self.backlogged_last = [False] * STREAMS
        # each head's rank from the cycle the head registers show its change
        self.rank_log = [[] for _ in range(STREAMS)]
        # each stream's place on the lane as its head registers hold it, and the
        # streams whose change of this cycle shows there at once
        self.lane_view = [None] * STREAMS
        self.seen_at_once = set()
        # the deadline that each head register holds, kept after its window leaves
        self.register_deadline = [0] * STREAMS

    # stream status

    def logged(self, log, value):
        if log[-1][0] == self.clock:
            log[-1] = (self.clock, value)
        else:
            log.append((self.clock, value))
        # keep what the lag can still reach
        while len(log) > 1 and log[1][0] <= self.clock - URGENCY_LAG:
            log.pop(0)

    def set_deficit(self, s, value):
        stream = self.streams[s]
        if value == stream.deficit:
            return
        stream.deficit = value
        self.logged(self.deficit_log[s], value)

    def set_balance(self, s, value):
        stream = self.streams[s]
        if value == stream.balance:
            return
        stream.balance = value
        self.logged(self.balance_log[s], value)

    @staticmethod
    def value_at(log, cycle):
        value = log[0][1]
        for when, logged in log:
            if when > cycle:
                break
            value = logged
        return value

    def deficit_at(self, s, cycle):
        return self.value_at(self.deficit_log[s], cycle)

    def balance_at(self, s, cycle):
        return self.value_at(self.balance_log[s], cycle)

    def backlogged(self, s):
        """A stream with any window, or one whose last window was committed just now."""
        stream = self.streams[s]
        if not stream.enabled or stream.halted:
            return False
        if any(not w.retiring for w in stream.queue):
            return True
        return stream.linger_until is not None and self.clock <= stream.linger_until

    def active(self, s):
        if not self.backlogged(s):
            return False
        window = self.head(s)
        if window is None:
            return False
        if window.state in (LOADING, RUNNING, SAVING):
            return True
        return self.dispatchable(s, self.clock)

    def eligible(self, s):
        return self.backlogged(s) and self.streams[s].deficit > 0

    def begin_cycle(self):
        """Takes the stream status that this cycle's deficit update depends on.

        Port events of a cycle change the status from the next cycle on, so the
        driver calls this before it applies the events of the cycle.
        """
        self.before = [(self.backlogged(s), stream.enabled and not stream.halted,
                        stream.weight()) for s, stream in enumerate(self.streams)]
        self.ticks = [0] * STREAMS

    def end_cycle(self, topup):
        """Deficits and balances at the end of the cycle: a top-up adds Q x w to every open
        stream, the cycle's iterations are charged, and a stream that was not backlogged
        holds no credit."""
        self.clock += 1
        for s, stream in enumerate(self.streams):
            backlogged, open_, weight = self.before[s]
            # a stream back from an idle spell with no debt gets its quantum at once
            fresh = backlogged and not self.backlogged_last[s] and stream.deficit == 0
            credit = self.quantum * weight if (topup or fresh) and open_ else 0
            total = stream.deficit + credit - self.ticks[s]
            if not backlogged and total > 0:
                total = 0
            self.set_deficit(s, clamp_deficit(total))
            self.set_balance(s, max(DEFICIT_MIN, min(BALANCE_MAX,
                                                     stream.balance + credit - self.ticks[s])))
        self.clock -= 1
        self.backlogged_last = [entry[0] for entry in self.before]
        self.ticks = [0] * STREAMS
        if topup:
            self.replenishments += 1

    def settle_deficits(self):
        """One cycle with no events: a top-up when one is due. Returns True when it was made."""
        self.begin_cycle()
        topup = self.needs_replenish()
        self.end_cycle(topup)
        return topup

    def needs_replenish(self):
        active = [s for s in range(STREAMS) if self.active(s)]
        if not active:
            return False
        if not any(self.streams[s].deficit > 0 for s in active):
            return True
        # An engine held by a stream over its share while every waiting window's stream is
        # in debt ends the round too, so that the next stop goes to the waiting stream with
        # the least debt instead of leaving the engine where it is.
        waiting = [s for s in active if self.head(s).state in (WAITING, PREEMPTED)]
        held = [engine for engine in self.engines
                if engine.state == ESTATE_RUNNING and engine.window is not None
                and self.streams[engine.window.stream].deficit <= 0]
        return (bool(waiting) and bool(held)
                and not any(self.streams[s].deficit > 0 for s in waiting))

    def head(self, s):
        queue = self.streams[s].queue
        return queue[0] if queue else None

    def window_cap(self, s, window):
        return window.cap if window.cap is not None else self.streams[s].cap_reg

    def latest(self, s, window, cycle=None):
        """LS of the window, with the deficit as it was URGENCY_LAG cycles before cycle."""
        if cycle is None:
            deficit = self.streams[s].deficit
        else:
            deficit = self.deficit_at(s, cycle - URGENCY_LAG)
        return latest_start(window.deadline, self.window_cap(s, window), window.done, deficit,
                            self.fixed_cost)

    def urgent(self, s, now):
        # a stream that turned eligible less than URGENCY_LAG cycles ago is not urgent yet
        if self.deficit_at(s, now - URGENCY_LAG) <= 0:
            return False
        window = self.head(s)
        if window.urgent_from is not None and now < window.urgent_from:
            return False
        return now >= self.latest(s, window, now)

    def dispatchable(self, s, now):
        stream = self.streams[s]
        window = self.head(s)
        return (stream.enabled and not stream.halted and window is not None
                and not window.retiring and window.state in (WAITING, PREEMPTED)
                and now <= window.deadline
                and (window.head_from is None or now >= window.head_from)
                and now <= self.dispatch_limit(s, now))

    # deadline guard

    def behind(self, s):
        """1 while the stream holds a second window behind its head."""
        return int(sum(1 for w in self.streams[s].queue if not w.retiring) > 1)

    def open_stream(self, s):
        stream = self.streams[s]
        return stream.enabled and not stream.halted

    def lane_bound(self, s):
        """The stream's head may still be committed without an engine: any head that is not
        committing, since a running window can still be stopped and join the lane."""
        window = self.head(s)
        if window is None or window.retiring or not self.open_stream(s):
            return False
        return window.state != COMMITTING

    def second_bound(self, s):
        """1 while the stream holds a second window, whatever its head's state."""
        if not self.open_stream(s) or self.head(s) is None:
            return 0
        return self.behind(s)

    def rank(self, s):
        """Windows ahead of the head of stream s on the commit lane: the lane-bound heads of
        other streams with an earlier deadline (lower stream on ties), and their second
        windows."""
        key = (self.head(s).deadline, s)
        return sum(int(self.lane_bound(j)) + self.second_bound(j) for j in range(STREAMS)
                   if j != s and self.head(j) is not None and (self.head(j).deadline, j) < key)

    def points(self, s, rank=None):
        """Truncation points of the stream's head: (running, lane, loading). A head with a
        second window must be committed from its engine by the second window's lane point."""
        window = self.head(s)
        second = self.behind(s)
        if rank is None:
            rank = self.rank(s)
        lane = window.deadline - GUARD_LANE - LANE_COMMIT * (rank + second)
        run = window.deadline - GUARD_RUN
        if second:
            run -= GUARD_LANE + LANE_COMMIT * rank
        return run, lane, min(run, lane - GUARD_ABORT)

    def lane_entry(self, s):
        """(lane bound, second window, deadline) of the stream's head register. A stream with
        no window keeps the deadline of its last head (0 after reset) and counts in no other
        rank, but its own rank is still counted from that deadline, and a window announced
        into it sees that rank at its limit until its own rank has come through."""
        window = self.head(s)
        if window is None:
            return (False, 0, self.register_deadline[s])
        return (self.lane_bound(s), self.second_bound(s), window.deadline)

    @staticmethod
    def view_rank(view, s):
        if view[s] is None:
            return None
        key = (view[s][2], s)
        return sum(int(entry[0]) + entry[1] for j, entry in enumerate(view)
                   if j != s and entry is not None and (entry[2], j) < key)

    def log_rank(self, s, when, value, now):
        log = self.rank_log[s]
        if log and log[-1][1] == value:
            return
        if log and log[-1][0] == when:
            log[-1] = (when, value)
        else:
            log.append((when, value))
        while len(log) > 1 and log[1][0] <= now - RANK_LAG:
            log.pop(0)

    def note_ranks(self, now):
        """Logs the heads' ranks after the events of cycle now, dated by the cycle in which
        the head registers show them. The driver calls this once the cycle's events are
        applied."""
        present = [self.lane_entry(s) for s in range(STREAMS)]
        self.register_deadline = [entry[2] for entry in present]
        held = [present[s] if s in self.seen_at_once else self.lane_view[s]
                for s in range(STREAMS)]
        self.seen_at_once = set()
        self.lane_view = present
        for s in range(STREAMS):
            self.log_rank(s, now, self.view_rank(held, s), now)
            self.log_rank(s, now + 1, self.view_rank(present, s), now)

    def lagged_rank(self, s, now):
        """The head's rank as the dispatch limit sees it in cycle now: as logged RANK_LAG
        cycles before, or the present one where nothing was logged for this head then."""
        value = None
        for when, logged in self.rank_log[s]:
            if when > now - RANK_LAG:
                break
            value = logged
        return self.rank(s) if value is None else value

    def dispatch_limit(self, s, now=None):
        """Last cycle in which the head may be offered an engine, with the rank as it was
        RANK_LAG cycles before now."""
        if now is not None and now < self.head(s).deadline - HORIZON:
            return now
        rank = self.rank(s) if now is None else self.lagged_rank(s, now)
        run, lane, loading = self.points(s, rank)
        if self.head(s).dispatched:
            start = run - RESUME_CUT
        else:
            start = loading - DISPATCH_CUT
        # a head past its lane point is never offered an engine
        return min(start, lane - 1)

    def land(self, e):
        """Latest cycle at which a stop of engine e lands, from its last tick or leg start."""
        engine = self.engines[e]
        if engine.leg_start is not None:
            return engine.leg_start + LEG_COST + ITER_COST * engine.leglen
        return engine.last_tick + ITER_COST * max(0, engine.leglen - engine.leg_done)

    def stop_in_time(self, e):
        """A stop of engine e can still land, scan, save and be committed from its context by
        the window's deadline."""
        window = self.engines[e].window
        s = window.stream
        land = self.land(e)
        if land + STOP_GUARD + GUARD_LANE + LANE_COMMIT * MOST_AHEAD <= window.deadline:
            return True
        spacing = LANE_COMMIT * (self.rank(s) + self.behind(s))
        return land + STOP_GUARD + GUARD_LANE + spacing <= window.deadline

    def conversions(self):
        """Engines whose outstanding stop request must turn into a truncation."""
        found = []
        for e in sorted(self.stop_engines):
            engine = self.engines[e]
            window = engine.window
            if engine.state != ESTATE_RUNNING or window is None or window.state != RUNNING:
                continue
            if window.truncating or window.retiring:
                continue
            if not self.stop_in_time(e):
                found.append(e)
        return found

    def lane_pick(self, now):
        """The window the commit lane takes next: the earliest deadline among the heads past
        their lane truncation point. A head offered to the lane with a second window behind
        it keeps the second window's place, so nothing behind it is taken until that window
        is the head."""
        due = [(self.head(s).deadline, s) for s, kind in self.truncations(now)
               if kind in ("saved", "waiting")]
        if not due:
            return None
        first = min(due)
        held = [(self.head(s).deadline, s) for s in range(STREAMS) if self.lane_held(s)]
        if held and min(held) < first:
            return None
        return first[1]

    def lane_held(self, s):
        """The stream's head is being committed from the lane and its second window already
        waited when the lane was offered the head. The hold is taken with the offer, so a
        window announced while its head is on the lane does not hold the lane."""
        window = self.head(s)
        return (window is not None and not window.retiring and self.open_stream(s)
                and window.state == COMMITTING and window.cut in ("context", "fold")
                and bool(window.lane_pair))

    def lane_offer(self, s, seen=None):
        """Notes whether a second window waits behind the head that the lane is offered,
        counting only windows announced up to cycle seen when it is given."""
        window = self.head(s)
        if window is not None:
            window.lane_pair = any(not other.retiring
                                   and (seen is None or other.announced is None
                                        or other.announced <= seen)
                                   for other in self.streams[s].queue[1:])

    def window_class(self, s, now):
        if not self.eligible(s):
            return OTHER
        return URGENT if self.urgent(s, now) else ELIGIBLE

    def free_engines(self):
        """Idle engines, lowest first, then engines whose window is being saved."""
        idle = [e for e, engine in enumerate(self.engines)
                if engine.state == ESTATE_IDLE and engine.window is None
                and engine.incoming is None]
        saving = [e for e, engine in enumerate(self.engines)
                  if engine.state == ESTATE_STOPPED and engine.incoming is None]
        return idle + saving

    def ranked(self, now):
        """Dispatchable heads, best first: (class, order, stream).

        The order is the deadline in the first two classes, and (-D, deadline)
        in the third, so the stream furthest below its share goes first there.
        """
        entries = []
        for s in range(STREAMS):
            if not self.dispatchable(s, now):
                continue
            cls = self.window_class(s, now)
            deadline = self.head(s).deadline
            order = (-self.streams[s].deficit, deadline) if cls == OTHER else deadline
            if cls == ELIGIBLE and self.eligible_by_credit:
                stream = self.streams[s]
                order = (-Fraction(stream.deficit, max(1, stream.weight())), deadline)
            entries.append((cls, order, s))
        return sorted(entries)

    def choice(self, now):
        """(stream, engine, resume) of the next dispatch, or None.

        A resume waits for an idle engine, since its restore could start only
        at the release of an engine being saved anyway.
        """
        ranked = self.ranked(now)
        if not ranked:
            return None
        s = ranked[0][2]
        resume = int(self.head(s).dispatched)
        free = self.free_engines()
        if resume:
            free = [e for e in free if self.engines[e].state == ESTATE_IDLE]
        if not free:
            return None
        return (s, free[0], resume)

    def overshare(self, s):
        """How far the stream is over its weighted share over its recent windows."""
        stream = self.streams[s]
        return Fraction(-stream.balance, max(1, stream.weight()))

    def left_cost(self, window):
        """Cycles of the window's iterations left under its cap, as counted URGENCY_LAG ago."""
        done = window.done_at(self.clock - URGENCY_LAG)
        return work_cost(max(0, self.window_cap(window.stream, window) - done))

    def longest_leg(self):
        return max([engine.leglen for engine in self.engines
                    if engine.state == ESTATE_RUNNING] or [8])

    def covered(self, window):
        """The stream's balance covers the rest of the window, which is so within the
        stream's share over its recent windows."""
        done = window.done_at(self.clock - URGENCY_LAG)
        balance = self.balance_at(window.stream, self.clock - URGENCY_LAG)
        return balance >= self.window_cap(window.stream, window) - done

    def weight_total(self):
        """Sum of the weights of the backlogged streams."""
        return sum(self.streams[s].weight() for s in range(STREAMS) if self.backlogged(s))

    def share_need(self, window):
        """Cycles of the window's iterations left under its cap, as counted SHARE_LAG ago,
        times the sum of the weights."""
        done = window.done_at(self.clock - SHARE_LAG)
        left = max(0, self.window_cap(window.stream, window) - done)
        return work_cost(left) * self.weight_total()

    def in_share(self, window, now):
        """The rest of the window fits its stream's weighted share of the engines until
        its deadline: work(cap - done) W <= 4 w (deadline - now)."""
        slack = min(SHARE_SLACK_MAX, window.deadline - (now - SHARE_SLACK_LAG))
        room = len(self.engines) * self.streams[window.stream].weight() * max(0, slack)
        return self.share_need(window) <= room

    def share_end(self, window, now):
        """First cycle after now at which the window's share test fails by time alone."""
        room = len(self.engines) * self.streams[window.stream].weight()
        if room == 0:
            return None
        need = self.share_need(window)
        edge = window.deadline + SHARE_SLACK_LAG + 1 - (need + room - 1) // room
        return edge if edge > now else None

    def owed_weight(self, ranked):
        """The greatest weight among the streams of waiting windows of the first two
        classes that hold STOP_CREDIT, 0 when there is none."""
        return max((self.streams[s].weight() for cls, _, s in ranked
                    if cls != OTHER and self.streams[s].deficit >= STOP_CREDIT), default=0)

    def would_miss(self, window, now):
        """The window would miss its deadline if it were stopped now."""
        cost = self.left_cost(window) + STOP_COST + ITER_COST * self.longest_leg()
        return window.deadline - now < cost

    @staticmethod
    def leg_settling(engine, now):
        """The engine's leg began in this cycle or the one before."""
        return engine.leg_start is not None and now - engine.leg_start < LEG_SETTLE

    def stop_pick(self, now):
        """The engine the rules ask to stop at this cycle, or None."""
        ranked = self.ranked(now)
        if not ranked or ranked[0][0] == OTHER:
            return None
        # free engines (idle or being saved) and engines asked to stop will
        # each serve one of the waiting windows
        serving = len(self.free_engines()) + len(self.stop_engines)
        if sum(1 for entry in ranked if entry[0] != OTHER) <= serving:
            return None
        urgent = ranked[0][0] == URGENT
        owed = self.owed_weight(ranked)
        plain, late, guarded = [], [], []
        for e, engine in enumerate(self.engines):
            window = engine.window
            if e in self.stop_engines:
                continue
            if engine.state != ESTATE_RUNNING or window is None or window.truncating:
                continue
            if window.state != RUNNING or window.retiring:
                continue
            if self.leg_settling(engine, now):
                continue
            # a stop that could not be committed from its context by the deadline
            if not self.stop_in_time(e):
                continue
            deficit = self.streams[window.stream].deficit
            left = max(0, engine.leglen - engine.leg_done)
            # over its share by the time the stop lands
            if deficit > left:
                continue
            entry = (left, -self.overshare(window.stream), e)
            # within its share until its deadline, and no waiting stream of a greater
            # weight owed a leg
            if self.owed_rule == "heavier":
                lifted = owed > self.streams[window.stream].weight()
            else:
                # studied rules: a leg of credit at any weight, or never
                lifted = self.owed_rule == "leg" and owed > 0
            protected = self.in_share(window, now) and not lifted
            if self.covered(window) or protected:
                guarded.append(entry)
            elif self.would_miss(window, now):
                late.append(entry)
            else:
                plain.append(entry)
        # A window that would miss its deadline is stopped only when no other
        # candidate exists, and a covered or protected window only for an urgent
        # one and last.
        picks = plain or late or (guarded if urgent else [])
        return min(picks)[2] if picks else None

    def truncations(self, now):
        """Heads past their truncation point: (stream, kind), kind engine (ask the engine to
        truncate), abort (abort the load), saved or waiting (commit without an engine)."""
        due = []
        for s in range(STREAMS):
            window = self.head(s)
            if window is None or window.retiring:
                continue
            # a halted or disabled stream's windows are dropped, not truncated
            if not self.streams[s].enabled or self.streams[s].halted:
                continue
            if window.state not in (RUNNING, LOADING, PREEMPTED, WAITING):
                continue
            if now < window.deadline - HORIZON:
                continue
            # the lane and the load abort take the rank of RANK_LAG cycles before
            run, lane, loading = self.points(s, self.lagged_rank(s, now))
            if window.state == RUNNING and not window.truncating and now >= run:
                due.append((s, "engine"))
            elif (window.state == LOADING and not window.restoring
                  and not window.abort_requested and now >= loading):
                due.append((s, "abort"))
            elif window.state == PREEMPTED and now >= lane:
                due.append((s, "saved"))
            elif window.state == WAITING and now >= lane:
                due.append((s, "waiting"))
        return due

    def next_threshold(self, now):
        """First cycle after now at which a class, a protection or a deadline changes by time."""
        times = []
        for s, stream in enumerate(self.streams):
            if stream.linger_until is not None and stream.linger_until >= now:
                times.append(stream.linger_until + 1)
            window = self.head(s)
            if window is None or window.retiring:
                continue
            if window.deadline >= now:
                times.append(window.deadline + 1)
            if now < window.deadline - HORIZON:
                times.append(window.deadline - HORIZON)
            elif self.streams[s].enabled and not self.streams[s].halted:
                run, lane, loading = self.points(s, self.lagged_rank(s, now))
                times += [point for point in (run, lane, loading) if point > now]
                edge = self.dispatch_limit(s, now) + 1
                if edge > now:
                    times.append(edge)
            for when, _ in self.rank_log[s]:
                if now < when + RANK_LAG:
                    times.append(when + RANK_LAG)
            if window.head_from is not None and window.head_from > now:
                times.append(window.head_from)
            if window.urgent_from is not None and window.urgent_from > now:
                times.append(window.urgent_from)
            if window.state in (WAITING, PREEMPTED) and self.eligible(s):
                ls = self.latest(s, window, now)
                if ls > now:
                    times.append(ls)
            if window.state == RUNNING:
                cost = self.left_cost(window) + STOP_COST + ITER_COST * self.longest_leg()
                edge = window.deadline - cost + 1
                if edge > now:
                    times.append(edge)
                for when, _ in window.done_log:
                    for lag in (URGENCY_LAG, SHARE_LAG):
                        if now < when + lag:
                            times.append(when + lag)
                edge = self.share_end(window, now)
                if edge is not None:
                    times.append(edge)
            # a deficit or balance change reaches the latest start and the
            # protection URGENCY_LAG cycles later
            for when, _ in self.deficit_log[s] + self.balance_log[s]:
                if now < when + URGENCY_LAG:
                    times.append(when + URGENCY_LAG)
        for engine in self.engines:
            if self.leg_settling(engine, now):
                times.append(engine.leg_start + LEG_SETTLE)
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
            if stream.enabled and not enabled:
                self.seen_at_once.add(s)
            stream.enabled = bool(enabled)

    def enable(self, s):
        stream = self.streams[s]
        stream.enabled = True
        stream.halted = False
        stream.weight_sampled = None
        stream.linger_until = None
        self.set_balance(s, 0)
        self.set_deficit(s, 0)
        stream.queue = [w for w in stream.queue if w.engine is not None]

    def disable(self, s):
        stream = self.streams[s]
        stream.enabled = False
        self.seen_at_once.add(s)
        keep = []
        for window in stream.queue:
            if window.engine is not None or window.state == COMMITTING:
                window.retiring = True
                keep.append(window)
        stream.queue = keep

    def window_ready(self, s, wseq, ready, erase=0):
        stream = self.streams[s]
        window = ShareWindow(s, wseq, ready, ready + DEADLINE_ROUNDS * stream.period_reg, erase)
        window.announced = self.clock
        stream.queue.append(window)
        if len(stream.queue) == 1:
            window.head_from = self.clock + HEAD_LAG
            window.urgent_from = self.clock + HEAD_URGENT_LAG
        return window

    def note_ready(self, window):
        """Within-share status of a window, taken once its stream is settled at its ready time."""
        s = window.stream
        window.eligible_at_ready = self.eligible(s)
        if window.eligible_at_ready:
            cap = self.streams[s].cap_reg
            window.share_at_ready = min(cap, self.streams[s].deficit)
            window.ls_at_ready = latest_start(window.deadline, cap, 0, self.streams[s].deficit,
                                              self.fixed_cost)

    def dispatch(self, s, e, now):
        stream = self.streams[s]
        window = self.head(s)
        window.restoring = window.dispatched
        if not window.dispatched:
            window.cap = stream.cap_reg
            if window.first_dispatch is None:
                window.first_dispatch = now
        window.dispatched = True
        window.state = LOADING
        window.engine = e
        self.seen_at_once.add(s)
        stream.weight_sampled = stream.weight_reg
        engine = self.engines[e]
        if engine.state == ESTATE_STOPPED:
            engine.incoming = window
        else:
            engine.window = window
            engine.leg_done = 0
        return window

    def engine_state(self, e, state):
        engine = self.engines[e]
        old = engine.state
        engine.state = state
        if old == ESTATE_RUNNING and state != ESTATE_RUNNING:
            self.stop_engines.discard(e)
        if state == ESTATE_IDLE and old != ESTATE_IDLE:
            # the engine is released, and a window loaded beside its save takes it
            previous = engine.window
            if previous is not None and previous is not engine.incoming and previous.engine == e:
                previous.engine = None
            engine.window = engine.incoming
            engine.incoming = None
            engine.leg_done = 0
            return
        window = engine.window
        if window is None:
            return
        if state == ESTATE_RUNNING and window.state == LOADING:
            window.state = RUNNING
            # a start wins over a load abort requested in the same cycle
            window.abort_requested = False
            engine.leg_done = 0
            engine.leg_start = self.clock
        elif state == ESTATE_DONE:
            window.state = COMMITTING
        elif state == ESTATE_STOPPED:
            window.state = SAVING
            window.stops += 1

    def iteration(self, e):
        engine = self.engines[e]
        window = engine.window
        if window is None or engine.state != ESTATE_RUNNING:
            return None
        # the count holds from the next cycle, as the stream's iteration register
        window.count(self.clock + 1, window.done + 1)
        engine.leg_done += 1
        engine.leg_start = None
        engine.last_tick = self.clock
        self.ticks[window.stream] += 1
        return window.stream

    def leg(self, e):
        self.engines[e].leg_done = 0
        self.engines[e].leg_start = self.clock

    def save_done(self, s):
        window = self.head(s)
        if window is None:
            return None
        if window.state == SAVING:
            window.state = PREEMPTED
            window.engine = None
            window.urgent_from = self.clock + HEAD_URGENT_LAG
        return window

    def stop_request(self, e):
        self.stop_engines.add(e)

    def truncate_request(self, e):
        window = self.engines[e].window
        if window is not None:
            window.truncating = True
            window.truncated = True
            window.cut = "engine"
        return window

    def truncate_commit(self, s):
        window = self.head(s)
        if window is not None:
            if window.lane_pair is None:
                self.lane_offer(s)
            window.cut = "context" if window.state == PREEMPTED else "fold"
            window.state = COMMITTING
            self.seen_at_once.add(s)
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
            if engine.incoming is window:
                engine.incoming = None
        if stream.queue:
            stream.queue[0].head_from = now + HEAD_LAG
            stream.queue[0].urgent_from = now + HEAD_URGENT_LAG
        if not window.retiring:
            stream.finished.append(window)
            # the weight is sampled again at each commit
            stream.weight_sampled = stream.weight_reg
            if not stream.queue:
                # A truncated window leaves before its deadline, and the stream's
                # next window is ready only at about that deadline, as late as the
                # ingest lands its round, so the stream stays backlogged until then.
                stream.linger_until = now + LINGER_CYCLES
                if window.truncated:
                    stream.linger_until = max(stream.linger_until,
                                              window.deadline + self.trunc_linger)
        return window

    def load_request(self, s):
        """The scheduler asks for the head's load to be aborted."""
        window = self.head(s)
        window.abort_requested = True
        return window

    def load_abort(self, e, now):
        engine = self.engines[e]
        window = engine.incoming if engine.incoming is not None else engine.window
        if engine.incoming is not None:
            engine.incoming = None
        else:
            engine.window = None
        if window is None:
            return None
        stream = self.streams[window.stream]
        if window.abort_requested and stream.enabled and not window.retiring:
            # back to a window that never reached an engine, committed without one
            window.state = WAITING
            window.engine = None
            window.dispatched = False
            window.restoring = False
            window.abort_requested = False
            window.aborted = True
            window.cap = None
            window.urgent_from = now + HEAD_URGENT_LAG
            return window
        stream.halted = True
        if self.head(window.stream) is window:
            window.retiring = True
            self.retire(window.stream, now)
        return window


# Timing model of engines, context manager and commit around the rules

@dataclass
class Costs:
    """Cycle figures of the timing model (the engine's and the context path's)."""
    iteration: int = 70
    initial_pass: int = 42
    # a later leg's pass waits one cycle for the marginal swap
    later_pass: int = 43
    load: int = 37
    save: int = 80
    restore: int = 91
    scan: int = 24
    handover: int = 43
    # commits without an engine, request to commit cycle, alone
    trunc_commit: int = 60
    trunc_fold: int = 61
    # load abort request to the context manager's answer
    abort: int = 4
    # a window is announced this many cycles after its ready time
    announce: int = 2
    # cycles between two dispatches, as the selection pipeline allows
    dispatch_gap: int = 3
    quantum: int = QUANTUM
    fixed_cost: int = FIXED_COST
    trunc_linger: int = TRUNC_LINGER_CYCLES
    eligible_by_credit: bool = False
    # who lifts the share protection: "heavier" (the rule), "leg" or "none" (studied)
    owed_rule: str = "heavier"
    # The ingest's SRAM port. With ingest on, a window is ready when the last beat of its
    # round packet is written, and a beat waits behind up to read_run ring reads.
    ingest: bool = False
    packet_beats: int = 4
    read_run: int = 3
    # ring reads of a load or restore (8 rounds) and of a fold (4 rounds), 3 words a round
    window_reads: int = 24
    fold_reads: int = 12


@dataclass
class PlannedWindow:
    """A window as the stream model decoded it, uninterrupted."""
    stream: int
    wseq: int
    ready: int
    iterations: int
    leglen: int
    # iterations of each leg, whole legs up to the iterations when not given
    legs: list = None
    # cycle at which the readout sends the window's last round, for the ingest model
    due: int = None

    def leg_plan(self):
        if self.legs is not None:
            return list(self.legs)
        full, rest = divmod(self.iterations, self.leglen)
        return [self.leglen] * full + ([rest] if rest or not full else [])


class ContextBanks:
    """Saves and restores share the lane-interleaved banks. With k of them running, each
    goes at 1 / sqrt(k) of its speed alone, which is how the context manager measures."""

    def __init__(self, sim):
        self.sim = sim
        self.running = {}        # key -> [remaining work, callback]
        self.last = 0
        self.version = 0
        self.busy = 0            # cycles with any transfer running

    def advance(self, now):
        if self.running and now > self.last:
            share = (now - self.last) / math.sqrt(len(self.running))
            for entry in self.running.values():
                entry[0] -= share
            self.busy += now - self.last
        self.last = now

    def add(self, now, key, work, callback):
        self.advance(now)
        self.running[key] = [float(work), callback]
        self.reschedule(now)

    def reschedule(self, now):
        self.version += 1
        if self.running:
            least = min(entry[0] for entry in self.running.values())
            finish = now + max(0, math.ceil(least * math.sqrt(len(self.running))))
            self.sim.push(finish, "banks", self.version)

    def on_event(self, now, version):
        if version != self.version:
            return
        self.advance(now)
        finished = [key for key, entry in self.running.items() if entry[0] <= 1e-9]
        callbacks = [self.running.pop(key)[1] for key in finished]
        self.reschedule(now)
        for callback in callbacks:
            callback(now)


class ShareSim:
    """Engines, the context banks and commit, driven by the rules."""

    def __init__(self, config, windows, engines=ENGINES, costs=None, iteration_cycles=None):
        self.costs = costs or Costs()
        if iteration_cycles is not None:
            self.costs.iteration = iteration_cycles
        self.ref = ShareScheduler(engines, self.costs.quantum, self.costs.fixed_cost,
                                  self.costs.trunc_linger, self.costs.eligible_by_credit,
                                  self.costs.owed_rule)
        for s, cfg in config.items():
            self.ref.configure(s, weight=cfg.get("weight", 1), cap=cfg.get("cap", 200),
                               period=cfg.get("period", 4000), enabled=1)
            self.ref.enable(s)
        self.plans = sorted(windows, key=lambda w: (w.ready, w.stream))
        self.config = config
        self.events = []
        self.sequence = 0
        self.banks = ContextBanks(self)
        self.trunc_busy_until = 0
        self.next_dispatch = 0
        self.token = [0] * engines
        self.iterations = []          # (cycle, stream)
        self.log = []
        self.trace = []               # port events in the format of the RTL trace
        self.engine_since = [0] * engines
        self.engine_kind = ["idle"] * engines
        self.engine_cycles = {}
        self.idle_waste = 0           # engine cycles idle while a window could be dispatched
        self.stops = 0
        self.saves = 0
        self.resumes = 0
        self.save_cycles = 0
        self.restore_cycles = 0
        self.conversions = 0
        self.aborts = 0
        self.lane_ready = True
        # ingest port: packets waiting, ring reads pending, cycle of the last port update
        self.packets = []
        self.port_reads = 0
        self.port_since = 0
        self.port_busy = False

    def emit(self, now, tag, *args):
        self.trace.append(f"{now} {tag}" + "".join(f" {a}" for a in args))

    def push(self, time, kind, *args):
        self.sequence += 1
        heapq.heappush(self.events, (time, self.sequence, kind, args))

    def set_engine(self, now, e, state):
        if self.ref.engines[e].state != state:
            self.emit(now, "ESTATE", e, state)
        self.ref.engine_state(e, state)

    # engine time

    def kind_of(self, e):
        engine = self.ref.engines[e]
        if engine.state == ESTATE_IDLE:
            return "loading" if engine.window is not None else "idle"
        return {ESTATE_RUNNING: "running", ESTATE_DONE: "done",
                ESTATE_STOPPED: "stopped"}[engine.state]

    def account(self, now):
        for e in range(len(self.ref.engines)):
            kind = self.kind_of(e)
            if kind != self.engine_kind[e]:
                old = self.engine_kind[e]
                self.engine_cycles[old] = self.engine_cycles.get(old, 0) + now - self.engine_since[e]
                self.engine_kind[e] = kind
                self.engine_since[e] = now

    def waste(self, now, until):
        ref = self.ref
        idle = sum(1 for engine in ref.engines
                   if engine.state == ESTATE_IDLE and engine.window is None)
        if idle:
            ready = sum(1 for s in range(STREAMS) if ref.dispatchable(s, now))
            self.idle_waste += min(idle, ready) * (until - now)

    def run(self, until=None):
        for plan in self.plans:
            if self.costs.ingest and plan.due is not None:
                self.push(plan.due, "due", plan)
            else:
                self.push(plan.ready + self.costs.announce, "ready", plan)
        ref = self.ref
        for s, cfg in sorted(self.config.items()):
            self.emit(0, "CFG_EN", s, 1)
            self.emit(0, "CFG_WEIGHT", s, cfg.get("weight", 1))
            self.emit(0, "CFG_CAP", s, cfg.get("cap", 200))
            self.emit(0, "CFG_PERIOD", s, cfg.get("period", 4000))
        now = 0
        while self.events:
            upcoming = self.events[0][0]
            if until is not None and upcoming > until:
                break
            self.waste(now, upcoming)
            if upcoming > now + 1:
                # the cycle after the last events, with the status they left
                ref.clock = now + 1
                ref.settle_deficits()
            now = upcoming
            ref.clock = now
            ref.begin_cycle()
            topup = ref.needs_replenish()
            self.marks = 0
            while self.events and self.events[0][0] == now:
                _, _, kind, args = heapq.heappop(self.events)
                getattr(self, "on_" + kind)(now, *args)
            ref.end_cycle(topup)
            if topup:
                self.emit(now, "TOPUP")
            self.note_eligible(now)
            self.decide(now)
            ref.note_ranks(now)
            if topup or self.marks:
                self.emit(now, "DEFICITS", *[stream.deficit for stream in ref.streams])
                self.emit(now, "BALANCES", *[stream.balance for stream in ref.streams])
            self.account(now)
            wake = ref.next_threshold(now)
            if ref.needs_replenish():
                wake = now + 1
            if wake is not None:
                self.push(wake, "tick")
        self.account(now)
        self.end = now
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
                    window.ls_first = latest_start(window.deadline, cap, 0, stream.deficit,
                                                   ref.fixed_cost)

    # decisions

    def decide(self, now):
        ref = self.ref
        for e in ref.conversions():
            # the stop could no longer be committed from its context in time
            self.emit(now, "STOP_DROP", e)
            self.emit(now, "TRUNC_REQ", e)
            ref.stop_engines.discard(e)
            ref.truncate_request(e)
            self.early_end(now, e)
            self.conversions += 1
        for s, kind in ref.truncations(now):
            window = ref.head(s)
            if kind == "engine":
                self.emit(now, "TRUNC_REQ", window.engine)
                ref.truncate_request(window.engine)
                self.early_end(now, window.engine)
            elif kind == "abort":
                self.emit(now, "LOAD_ABORT_REQ", window.engine)
                ref.load_request(s)
                self.push(now + self.costs.abort, "abort_answer", window.engine, window)
        self.serve_trunc_path(now)
        self.serve_dispatch(now)
        pick = ref.stop_pick(now)
        if pick is not None:
            self.marks += 1
            self.emit(now, "STOP_REQ", pick)
            ref.stop_request(pick)
            self.log.append((now, "stop", pick))
            self.stops += 1
            # another engine may be asked in the next cycle
            self.push(now + 1, "tick")

    def early_end(self, now, e):
        """A truncation in an initial pass ends the window when that pass ends."""
        engine = self.ref.engines[e]
        window = engine.window
        end = getattr(window, "initial_end", None)
        if engine.state != ESTATE_RUNNING or end is None or now >= end:
            return
        self.token[e] += 1
        first = window.leg_index == 0 and window.in_leg == 0 and not window.restoring
        self.push(end + (self.costs.scan if first else 0), "finish", e, window, self.token[e])

    def serve_trunc_path(self, now):
        """The lane takes the earliest deadline past its truncation point, and is offered a
        window only while it is free."""
        ref = self.ref
        if self.trunc_busy_until > now:
            return
        if not self.lane_ready:
            self.emit(now, "TRUNC_READY", 1)
            self.lane_ready = True
        s = ref.lane_pick(now)
        if s is None:
            return
        window = ref.head(s)
        saved = int(window.state == PREEMPTED)
        self.emit(now, "TRUNC_OFFER", s, window.wseq, saved)
        self.emit(now, "TRUNC", s, window.wseq, saved)
        ref.truncate_commit(s)
        self.emit(now, "TRUNC_READY", 0)
        self.lane_ready = False
        self.trunc_busy_until = now + (self.costs.trunc_commit if saved
                                       else self.costs.trunc_fold)
        if not saved:
            self.ring_reads(now, self.costs.fold_reads)
        self.push(self.trunc_busy_until, "commit", s)
        self.push(self.trunc_busy_until, "tick")

    def serve_dispatch(self, now):
        ref = self.ref
        choice = ref.choice(now)
        if choice is None:
            return
        if now < self.next_dispatch:
            self.push(self.next_dispatch, "tick")
            return
        s, e, resume = choice
        wseq = ref.head(s).wseq
        self.marks += 1
        self.emit(now, "DISP_OFFER", s, e, wseq, resume)
        self.emit(now, "DISP", s, e, wseq, resume)
        overlap = ref.engines[e].state == ESTATE_STOPPED
        window = ref.dispatch(s, e, now)
        self.log.append((now, "dispatch", s, e, resume))
        self.next_dispatch = now + self.costs.dispatch_gap
        self.push(self.next_dispatch, "tick")
        window.loaded = False
        window.released = not overlap
        # the wide writes of a restore wait for the release, the rest goes ahead
        window.restore_pending = bool(resume and overlap)
        if resume:
            self.resumes += 1
            if not overlap:
                self.start_restore(now, e, window, self.costs.restore)
        else:
            self.ring_reads(now, self.costs.window_reads)
            self.push(now + self.costs.load, "loaded", e, window)

    def start_restore(self, now, e, window, work):
        first = now
        self.ring_reads(now, self.costs.window_reads)

        def restored(end, e=e, window=window, first=first):
            self.restore_cycles += end - first
            self.on_loaded(end, e, window)

        self.banks.add(now, ("restore", e), work, restored)

    # ingest port

    def ring_reads(self, now, count):
        """Ring reads of a load, restore or fold join those pending on the ingest's port."""
        if not self.costs.ingest:
            return
        if not self.port_busy:
            # with no beat waiting, the reads go one a cycle
            self.port_reads = max(0, self.port_reads - (now - self.port_since))
            self.port_since = now
        self.port_reads += count

    def on_due(self, now, plan):
        self.packets.append([plan, self.costs.packet_beats])
        if not self.port_busy:
            self.port_reads = max(0, self.port_reads - (now - self.port_since))
            self.port_busy = True
            self.push(now, "port")

    def on_port(self, now):
        """One input beat, after as many pending ring reads as go ahead of it."""
        if not self.packets:
            self.port_busy = False
            self.port_since = now
            return
        reads = min(self.port_reads, self.costs.read_run)
        self.port_reads -= reads
        beat = now + reads
        packet = self.packets[0]
        packet[1] -= 1
        if packet[1] == 0:
            self.packets.pop(0)
            self.push(beat + self.costs.announce, "ready", packet[0], beat)
        self.push(beat + 1, "port")

    # events

    def on_tick(self, now):
        pass

    def on_banks(self, now, version):
        self.banks.on_event(now, version)

    def on_ready(self, now, plan, ready=None):
        if ready is None:
            ready = plan.ready
        self.emit(now, "WIN", plan.stream, plan.wseq, now - ready, 0)
        window = self.ref.window_ready(plan.stream, plan.wseq, ready)
        window.need = plan.iterations
        window.leglen = plan.leglen
        window.legs = plan.leg_plan()
        window.leg_index = 0
        window.in_leg = 0
        self.ref.note_ready(window)

    def on_loaded(self, now, e, window):
        window.loaded = True
        self.try_start(now, e, window)

    def on_abort_answer(self, now, e, window):
        # a start in the meantime wins, and the window runs on
        if window.state != LOADING or not window.abort_requested:
            return
        self.emit(now, "LOAD_ABORT", e)
        self.ref.load_abort(e, now)
        self.aborts += 1

    def try_start(self, now, e, window):
        engine = self.ref.engines[e]
        if not window.loaded or not window.released or engine.window is not window:
            return
        if window.state != LOADING:
            return
        self.start(now, e, window)

    def start(self, now, e, window):
        engine = self.ref.engines[e]
        if engine.leglen != window.leglen:
            self.emit(now, "LEGLEN", e, window.leglen)
        engine.leglen = window.leglen
        self.set_engine(now, e, ESTATE_RUNNING)
        self.token[e] += 1
        window.target = min(window.need, window.cap)
        costs = self.costs
        window.initial_end = now + costs.initial_pass
        if window.done >= window.target:
            self.push(now + costs.initial_pass + costs.scan, "finish", e, window, self.token[e])
        else:
            self.push(now + costs.initial_pass + costs.iteration, "iteration", e, window,
                      self.token[e])

    def on_iteration(self, now, e, window, token):
        ref = self.ref
        if token != self.token[e] or ref.engines[e].window is not window:
            return
        ref.iteration(e)
        self.emit(now, "ITER", e)
        self.emit(now, "CNT_ITER", window.stream)
        self.iterations.append((now, window.stream))
        window.in_leg += 1
        costs = self.costs
        leg_over = (window.in_leg >= window.legs[window.leg_index]
                    if window.leg_index < len(window.legs) else True)
        if window.done >= window.target or window.truncating:
            window.own_end = window.done >= window.target
            self.push(now + costs.scan, "finish", e, window, token)
        elif leg_over:
            window.leg_index += 1
            window.in_leg = 0
            if e in ref.stop_engines:
                self.push(now + costs.scan, "stopped", e, window, token)
            else:
                ref.leg(e)
                self.emit(now, "LEG", e)
                window.initial_end = now + costs.later_pass
                self.push(now + costs.later_pass + costs.iteration, "iteration", e, window,
                          token)
        else:
            self.push(now + costs.iteration, "iteration", e, window, token)

    def on_finish(self, now, e, window, token):
        if token != self.token[e]:
            return
        self.emit(now, "EDONE", e)
        self.set_engine(now, e, ESTATE_DONE)
        self.push(now + self.costs.handover, "release", e)
        self.push(now + self.costs.handover, "commit", window.stream)

    def on_stopped(self, now, e, window, token):
        if token != self.token[e]:
            return
        self.set_engine(now, e, ESTATE_STOPPED)
        self.saves += 1
        first = now

        def saved(end, e=e, window=window, first=first):
            self.save_cycles += end - first
            self.on_saved(end, e, window)

        self.banks.add(now, ("save", e), self.costs.save, saved)

    def on_saved(self, now, e, window):
        engine = self.ref.engines[e]
        incoming = engine.incoming
        self.emit(now, "SAVE_DONE", window.stream)
        self.emit(now, "CNT_PREEMPT", window.stream)
        self.ref.save_done(window.stream)
        self.set_engine(now, e, ESTATE_IDLE)
        if incoming is not None:
            if incoming.restore_pending:
                incoming.released = True
                incoming.restore_pending = False
                self.start_restore(now, e, incoming, self.costs.restore)
            else:
                # a new window loaded beside the save starts the cycle after the release
                self.push(now + 1, "released", e, incoming)

    def on_released(self, now, e, window):
        window.released = True
        self.try_start(now, e, window)

    def on_release(self, now, e):
        self.set_engine(now, e, ESTATE_IDLE)

    def on_commit(self, now, s):
        self.emit(now, "CMT_DONE", s)
        self.ref.retire(s, now)

    def windows(self):
        return [w for stream in self.ref.streams for w in stream.finished]
