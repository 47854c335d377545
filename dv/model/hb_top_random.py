"""Random traffic: own periods, jitter, dropped rounds and backpressure, or short deadlines."""

import random

import hb_sched_model as sm
import hb_stream as hs
import hb_top_share as ts
import hb_top_stops as stops
import hb_top_vectors as tv
from hb_top_vectors import Host, ScenarioError, StreamPlan

STREAMS = 16
RING_LIMIT = 12
SETTLE_CYCLES = 20000
PERIOD_STEP = 1.25
PERIOD_TRIES = 12
# the model's window cost is a bound, and this margin covers the commit queue
COST_MARGIN = 1.5


def arrivals(plan, period, jitter, late):
    """Arrival time of every round, rounds after a drop stored with the next accepted one."""
    step = period + jitter if late else period - jitter
    times = [(r + 1) * step for r in range(plan.spec["rounds"])]
    stored = list(times)
    for r in reversed(range(len(times) - 1)):
        if r in plan.run.drops:
            stored[r] = stored[r + 1]
    return stored


def check_timing(plans, timing):
    """Streams whose ring passes 12 rounds or whose window ends after its deadline."""
    jobs = []
    for plan in plans:
        period, jitter = timing[plan.stream]
        ready_times = arrivals(plan, period, jitter, late=True)
        for frame in plan.frames:
            ready = ready_times[4 * frame.wseq + 7]
            cost = int(COST_MARGIN * sm.window_cycles(frame.result.iterations, frame.result.legs))
            jobs.append(sm.WindowJob(plan.stream, frame.wseq, ready, cost,
                                     frame.result.iterations, period))
    run = sm.simulate(jobs)
    by_stream = {}
    for job in jobs:
        by_stream.setdefault(job.stream, []).append(job)
    early = {plan.stream: arrivals(plan, *timing[plan.stream], late=False) for plan in plans}
    peaks = sm.ring_peak(by_stream, early)
    end = max(job.finish for job in jobs)
    behind = {stream for stream, peak in peaks.items() if peak > RING_LIMIT}
    behind |= {job.stream for job in run.late()}
    return behind, end


def scenario_random_streams(spec):
    """All sixteen streams over the four classes, with per-stream timing drawn from the seed."""
    rng = random.Random(spec["seed"])
    host = Host()
    tables = tv.ClassTables()
    host.read(tv.REG_ID, tv.ID_VALUE)
    classes = {}
    for cspec in spec["classes"]:
        classes[cspec["class"]] = tv.program_class(host, tables, cspec["class"], cspec)

    # streams, one run of dropped rounds on each of a few of them
    gaps = spec["gaps"]
    owners = rng.sample(range(STREAMS), len(gaps))
    plans = []
    low, high = spec["rate"]
    for stream in range(STREAMS):
        cls = stream % len(classes)
        rounds = rng.randint(*spec["rounds"])
        rate = rng.uniform(low, high)
        sspec = {"stream": stream, "class": cls, "rounds": rounds, "p": rate, "q": rate,
                 "noise_seed": spec["seed"] * 100 + stream, "seed": rng.getrandbits(32),
                 "solutions": rng.randint(1, 4), "cap": rng.choice(spec["caps"]),
                 "first_seq": rng.randrange(1 << 16), "weight": rng.randint(1, 8)}
        if stream in owners:
            size = gaps[owners.index(stream)]
            start = rng.randint(2, rounds - hs.MAX_GAP - 4)
            sspec["drops"] = list(range(start, start + size))
        plans.append(StreamPlan(stream, sspec, classes[cls]).play())

    gap_sizes = sorted(detail for code, _, detail in
                       (e for plan in plans for e in plan.errors) if code == hs.ERR_GAP)
    if sorted(gaps) != gap_sizes:
        raise ScenarioError(f"gaps {gap_sizes} where {sorted(gaps)} were planned")

    # own period and jitter per stream, widened where the model is behind
    timing = {}
    for plan in plans:
        period = rng.randint(*spec["period"])
        jitter = int(period * rng.uniform(0.0, spec["jitter_fraction"]))
        timing[plan.stream] = (period, jitter)
    for _ in range(PERIOD_TRIES):
        behind, end = check_timing(plans, timing)
        if not behind:
            break
        for stream in behind:
            period, jitter = timing[stream]
            timing[stream] = (int(period * PERIOD_STEP), int(jitter * PERIOD_STEP))
    else:
        raise ScenarioError("no set of periods keeps the rings from filling")

    for plan in plans:
        tv.configure_stream(host, plan.stream, plan.spec, timing[plan.stream][0])
    for plan in plans:
        tv.enable_stream(host, plan.stream, plan.model)

    errors = [e for plan in plans for e in plan.errors]
    frames = [f for plan in plans for f in plan.frames]
    if len(errors) > tv.MAX_LOG:
        raise ScenarioError("more log entries than the log holds")

    lines = [f"# {spec.get('title', 'random streams')}"] + host.lines
    lines.append(f"CONSUMER {spec['ready_percent']}")
    for plan in plans:
        period, jitter = timing[plan.stream]
        lines.append(f"TIMING {plan.stream} {period} {jitter}")
    for plan in plans:
        lines += plan.round_lines()

    tail = Host()
    tail.wait(end + SETTLE_CYCLES)
    tv.final_reads(tail, plans, errors, tv.irq_expected(errors, frames))
    for plan in plans:
        tail.read(tv.count_reg(plan.stream, tv.CREG_MISSES), 0)
    lines += tail.lines
    lines.append("EXPECT_ENGINES")
    lines += [tv.frame_line(frame) for frame in frames]
    lines += [tv.err_line(e) for e in errors]
    lines.append(f"DONE_AFTER {host.cycles + tail.cycles + 2000}")

    iterations = [f.result.iterations for f in frames]
    summary = [f"{len(frames)} frames, {len(errors)} log entries, gaps {gap_sizes}, "
               f"end about cycle {end}, iterations up to {max(iterations)}, "
               f"{sum(int(f.result.unconverged) for f in frames)} unconverged"]
    for plan in plans:
        period, jitter = timing[plan.stream]
        summary.append(f"stream {plan.stream} class {plan.spec['class']}: period {period} "
                       f"jitter {jitter}, {plan.spec['rounds']} rounds, drops "
                       f"{plan.spec.get('drops', [])}, {len(plan.frames)} frames, cap "
                       f"{plan.spec['cap']}, S {plan.spec['solutions']}")
    return lines, summary, frames


def stop_spec(spec):
    """The streams of a random sharing run drawn from the seed, as a stop-rule scenario.

    Every stream sends its first seven rounds in one burst and the rest at a
    round period of its own, which is also its period register. The drawn
    streams take the class and the other fields from stream_defaults.
    """
    if spec.get("scenario") != "random_stops":
        return spec
    rng = random.Random(spec["seed"])
    draw = spec["draw"]
    count = draw["streams"]
    heavy = rng.sample(range(count), draw["heavy"])
    noisy = rng.sample(range(count), draw["random"])
    streams = []
    for stream in range(count):
        period = rng.randint(*draw["period"])
        rate = draw["random_rate"] if stream in noisy else draw["rate"]
        streams.append({"stream": stream, "seed": rng.getrandbits(32),
                        "noise_seed": spec["seed"] * 100 + stream, "p": rate, "q": rate,
                        "weight": 8 if stream in heavy else rng.randint(*draw["weight"]),
                        "first": rng.randrange(draw["first_spread"]), "burst": hs.ROUNDS - 1,
                        "spacing": period, "period_register": period})

    # one run of dropped rounds in each of a few streams, after the first window
    for size in draw["gaps"]:
        entry = streams[rng.randrange(count)]
        if "drops" in entry:
            continue
        start = rng.randint(hs.ROUNDS, spec["rounds"] - size - 1)
        entry["drops"] = list(range(start, start + size))
    return dict(spec, scenario="stops", streams=streams)


def scenario_random_stops(spec):
    """Streams drawn from the seed, with their own round periods and short deadlines."""
    expanded = stop_spec(spec)
    lines, summary, frames = stops.scenario_stops(expanded)
    feeds = ts.build_feeds(expanded, Host(), tv.ClassTables())[1]
    # The deadline entries of the loose streams can fill the log before a gap
    # is logged, so the gap entries are allowed rather than required.
    errors = sorted({f"ERR_OPTIONAL {code} {stream}" for feed in feeds
                     for code, stream, _ in feed.errors})
    lines = lines[:-1] + errors + lines[-1:]
    summary = [f"stream {entry['stream']}: weight {entry['weight']}, rate {entry['p']}, period "
               f"{entry['spacing']}, first round at {entry['first']}, drops "
               f"{entry.get('drops', [])}" for entry in expanded["streams"]] + summary
    return lines, summary, frames


tv.SCENARIOS.update({
    "random_streams": scenario_random_streams,
    "random_stops": scenario_random_stops,
})
