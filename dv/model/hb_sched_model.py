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
