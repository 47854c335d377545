"""Top-level sharing scenarios: latest start, weights, saturation and overload."""

import numpy as np

import hb_sched_model as sm
import hb_stream as hs
import hb_top_vectors as tv
from hb_top_vectors import Host, ScenarioError

IRQ_DEADLINE = 1 << 2
ROUND_PERIOD = 4000
SETTLE_CYCLES = 20000
# Rounds of all streams leave the readout one packet after another, so a
# round lands up to this many cycles after it was due.
ROUND_SPREAD = 200
# one round packet of the full-size code, header and four beats, with a gap
PACKET_CYCLES = 6
SHORTEST_LEG = 8

COUNTERS = (("WINDOWS", tv.CREG_WINDOWS), ("ITERATIONS", tv.CREG_ITERATIONS),
            ("PREEMPTIONS", tv.CREG_PREEMPTIONS), ("MISSES", tv.CREG_MISSES),
            ("UNCONVERGED", tv.CREG_UNCONVERGED))


def dump(host, addr):
    host.lines.append(f"DUMP_R {addr:04X}")
    host.cycles += tv.HOST_ACCESS_CYCLES
    host.accesses += 1


def stream_specs(spec):
    """Stream entries with the scenario's defaults filled in."""
    defaults = spec.get("stream_defaults", {})
    out = []
    for entry in spec["streams"]:
        merged = dict(defaults)
        merged.update(entry)
        merged.setdefault("rounds", spec["rounds"])
        merged.setdefault("noise_seed", 1000 + merged["stream"])
        out.append(merged)
    return out


class ShareFeed:
    """One stream: its rounds and, for a checked stream, its frames from the model."""

    def __init__(self, sspec, code_class):
        self.stream = sspec["stream"]
        self.spec = sspec
        self.code_class = code_class
        self.loose = bool(sspec.get("loose", False))
        self.model = hs.StreamModel(self.stream, code_class.m)
        self.model.enable()
        self.run = hs.StreamRun(self.stream, code_class, sspec["rounds"], sspec.get("p", 0.0),
                                sspec.get("q", sspec.get("p", 0.0)), sspec["noise_seed"],
                                sspec.get("first_seq", 0),
                                drops=set(sspec.get("drops", []))).generate()
        self.frames = []
        self.window_count = 0
        # entries that the stream's dropped rounds log
        self.errors = []
        for _, _, drop, packet in self.run.packets():
            if drop:
                continue
            found = self.model.accept(packet)
            if found and not self.run.drops:
                raise ScenarioError(f"stream {self.stream}: unexpected log entry")
            self.errors += found
            for window in self.model.ready_windows():
                self.window_count += 1
                if self.loose:
                    # outcome depends on the timing, checked after the run
                    self.model.commit(window, _zero_frame(code_class))
                    continue
                frame = hs.decode_window(self.model, window, code_class, sspec.get("seed", 0),
                                         sspec.get("solutions", 1), sspec.get("cap", 200), 0)
                tv.verify_frame(frame, code_class)
                self.frames.append(frame)

    def planned(self, start, period):
        """Windows for the timing model, each ready when its eighth round is due."""
        out = []
        leglen = self.code_class.params.leglen
        for w in range(self.window_count):
            ready = start + (4 * w + 7) * period + ROUND_SPREAD + PACKET_CYCLES * self.stream
            iterations = (self.spec.get("cap", 200) if self.loose
                          else self.frames[w].result.iterations)
            out.append(sm.PlannedWindow(self.stream, w, ready, iterations, leglen))
        return out

    def frame_beats(self):
        return 1 + hs.COMMIT_ROUNDS * (hs.beats_for(self.code_class.n)
                                       + hs.beats_for(self.code_class.m))


def _zero_frame(code_class):
    frame = hs.Frame(0, 0, [])
    frame.meas_flips = np.zeros((code_class.m, hs.COMMIT_ROUNDS), dtype=np.uint8)
    return frame


def build_feeds(spec, host, tables):
    classes = {c["class"]: tv.program_class(host, tables, c["class"], c) for c in spec["classes"]}
    feeds = [ShareFeed(sspec, classes[sspec["class"]]) for sspec in stream_specs(spec)]
    return classes, feeds


def plan(spec, feeds, start=0):
    """The timing model's run of the scenario, for its premises and the summary."""
    period = spec.get("period", ROUND_PERIOD)
    config = {f.stream: {"weight": f.spec.get("weight", 1), "cap": f.spec.get("cap", 200),
                         "period": period} for f in feeds}
    windows = [w for f in feeds for w in f.planned(start, period)]
    return sm.ShareSim(config, windows).run()


def final_reads(tail, feeds):
    for feed in feeds:
        if not feed.loose:
            frames = feed.frames
            tail.read(tv.count_reg(feed.stream, tv.CREG_WINDOWS), len(frames))
            tail.read(tv.count_reg(feed.stream, tv.CREG_ITERATIONS),
                      sum(f.result.iterations for f in frames))
            tail.read(tv.count_reg(feed.stream, tv.CREG_UNCONVERGED),
                      sum(int(f.result.unconverged) for f in frames))
            tail.read(tv.count_reg(feed.stream, tv.CREG_MISSES), 0)
        # enabled and never halted, so no sync loss
        tail.read(tv.stream_reg(feed.stream, tv.SREG_STATUS), 1, 0x3)
    tail.read(tv.REG_DROPPED, 0)
    for feed in feeds:
        for _, offset in COUNTERS:
            dump(tail, tv.count_reg(feed.stream, offset))
    dump(tail, tv.REG_IRQ_STATUS)
    dump(tail, tv.REG_ERRLOG_LEVEL)


def assemble(spec, host, feeds, tail_ops, end):
    """Vector lines: host prefix, timing, rounds, timed host actions, reads, frames."""
    period = spec.get("period", ROUND_PERIOD)
    for feed in feeds:
        tv.configure_stream(host, feed.stream, feed.spec, spec.get("period_register", period))
    for feed in feeds:
        tv.enable_stream(host, feed.stream, feed.model)

    lines = [f"# {spec.get('title', 'sharing scenario')}"] + host.lines
    for feed in feeds:
        lines.append(f"TIMING {feed.stream} {period} {spec.get('jitter', 0)}")
    for feed in feeds:
        lines += [tv.round_line(feed.stream, seq, drop, packet)
                  for _, seq, drop, packet in feed.run.packets()]

    tail = Host()
    waited = 0
    for cycle, op in sorted(tail_ops, key=lambda item: item[0]):
        if cycle > waited:
            tail.wait(cycle - waited)
            waited = cycle
        op(tail)
        waited += tv.HOST_ACCESS_MAX
    if end > waited:
        tail.wait(end - waited)
    final_reads(tail, feeds)
    lines += tail.lines
    for feed in feeds:
        if feed.loose:
            lines.append(f"LOOSE {feed.stream} 0 {feed.window_count} {feed.frame_beats()}")
            lines.append(f"ERR_OPTIONAL {hs.ERR_DEADLINE} {feed.stream}")
        else:
            lines += [tv.frame_line(frame) for frame in feed.frames]
    lines.append(f"DONE_AFTER {host.cycles + tail.cycles + 2000}")
    return lines


def traffic_end(spec, feeds):
    period = spec.get("period", ROUND_PERIOD)
    rounds = max(feed.spec["rounds"] for feed in feeds)
    return rounds * period + 4 * period + SETTLE_CYCLES


def summary_of(sim, feeds, spec):
    lines = []
    windows = sim.windows()
    late = [w for w in windows if w.committed is not None and w.committed > w.deadline]
    lines.append(f"timing model: {len(windows)} windows committed, {len(late)} late, "
                 f"{sim.ref.replenishments} replenishments")
    for feed in feeds:
        mine = [w for w in windows if w.stream == feed.stream]
        its = [f.result.iterations for f in feed.frames]
        lines.append(f"stream {feed.stream} weight {feed.spec.get('weight', 1)} cap "
                     f"{feed.spec.get('cap', 200)}{' loose' if feed.loose else ''}: "
                     f"{feed.window_count} windows, model iterations {its or 'after the run'}, "
                     f"timing model late {sum(1 for w in mine if w in late)}")
    return lines


# scenarios

def scenario_latest_start(spec):
    """Every window within its share: all must finish by their deadlines."""
    host = Host()
    tables = tv.ClassTables()
    host.read(tv.REG_ID, tv.ID_VALUE)
    _, feeds = build_feeds(spec, host, tables)
    if any(feed.loose for feed in feeds):
        raise ScenarioError("every stream of this scenario is checked frame by frame")

    sim = plan(spec, feeds)
    problems = []
    literal = 0
    for window in sim.windows():
        # A stream that is not backlogged holds no credit, and a top-up of one
        # quantum credits only a few iterations, so few windows are within their
        # share at the very cycle they become ready. We hold each window to the
        # credit of one round of shortest legs instead (8 iterations for each
        # unit of weight), and count how many also meet the literal reading.
        literal += int(bool(window.eligible_at_ready and window.need <= window.share_at_ready
                            and window.ls_at_ready >= window.ready))
        stream = sim.ref.streams[window.stream]
        share = min(stream.cap_reg, SHORTEST_LEG * stream.weight_reg)
        ls = sm.latest_start(window.deadline, stream.cap_reg, 0, share)
        if window.need > share or ls < window.ready:
            problems.append(f"stream {window.stream} window {window.wseq}: needs {window.need} "
                            f"iterations, share {share}, latest start {ls - window.ready} "
                            "cycles after ready")
    if problems:
        raise ScenarioError("windows outside their share: " + "; ".join(problems[:4]))
    if any(w.committed > w.deadline for w in sim.windows()):
        raise ScenarioError("the timing model misses a deadline, so the scenario is not the "
                            "within-share case")

    lines = assemble(spec, host, feeds, [], traffic_end(spec, feeds))
    lines.insert(1, "CHECK_LATE")
    frames = [f for feed in feeds for f in feed.frames]
    summary = summary_of(sim, feeds, spec)
    summary.append(f"{literal} of {len(sim.windows())} windows are eligible at the very cycle "
                   "they become ready")
    waits = [w.first_dispatch - w.ready for w in sim.windows()]
    summary.append(f"timing model: longest wait from ready to dispatch {max(waits)} cycles, "
                   f"latest commit {max(w.committed - w.ready for w in sim.windows())} cycles "
                   "after ready")
    return lines, summary, frames


def scenario_weights(spec):
    """A weight written at a window boundary while the other streams run."""
    host = Host()
    tables = tv.ClassTables()
    host.read(tv.REG_ID, tv.ID_VALUE)
    _, feeds = build_feeds(spec, host, tables)
    change = spec["weight_change"]
    period = spec.get("period", ROUND_PERIOD)
    stream = change["stream"]
    # just after the window is ready, so the write falls between two of its dispatches
    at = (4 * change["after_window"] + 7) * period + ROUND_SPREAD + change.get("delay", 0)

    def write(tail):
        if change.get("while_running"):
            # the write lands while the window runs, so its commit or a resume samples it
            tail.lines.append(f"WAIT_ENGINE RUN {stream} {change['after_window']} "
                              f"{change.get('delay', 0)}")
        tail.write(tv.stream_reg(stream, tv.SREG_WEIGHT), change["weight"])
        dump(tail, tv.count_reg(stream, tv.CREG_ITERATIONS))

    sim = plan(spec, feeds)
    lines = assemble(spec, host, feeds, [(at, write)], traffic_end(spec, feeds))
    frames = [f for feed in feeds for f in feed.frames]
    summary = summary_of(sim, feeds, spec)
    summary.append(f"weight of stream {stream} set to {change['weight']} about cycle {at} after "
                   "the rounds start")
    return lines, summary, frames


def scenario_saturation(spec):
    """Never-converging windows on every stream at the minimum round period."""
    host = Host()
    tables = tv.ClassTables()
    host.read(tv.REG_ID, tv.ID_VALUE)
    _, feeds = build_feeds(spec, host, tables)
    if not all(feed.loose for feed in feeds):
        raise ScenarioError("a saturation run has no frame-by-frame stream")
    sim = plan(spec, feeds)
    lines = assemble(spec, host, feeds, [], traffic_end(spec, feeds))
    return lines, summary_of(sim, feeds, spec), []


def scenario_overload(spec):
    """One stream at its cap, the others at nominal load: none of the others may miss."""
    host = Host()
    tables = tv.ClassTables()
    host.read(tv.REG_ID, tv.ID_VALUE)
    _, feeds = build_feeds(spec, host, tables)
    overloaded = [feed for feed in feeds if feed.loose]
    if len(overloaded) != 1:
        raise ScenarioError("exactly one stream is overloaded")
    sim = plan(spec, feeds)
    lines = assemble(spec, host, feeds, [], traffic_end(spec, feeds))
    frames = [f for feed in feeds for f in feed.frames]
    nominal = [f.result.iterations for feed in feeds if not feed.loose for f in feed.frames]
    summary = summary_of(sim, feeds, spec)
    summary.append(f"nominal streams: mean {sum(nominal) / max(1, len(nominal)):.1f} iterations "
                   f"over {len(nominal)} windows")
    return lines, summary, frames


tv.SCENARIOS.update({
    "latest_start": scenario_latest_start,
    "weights": scenario_weights,
    "saturation": scenario_saturation,
    "overload": scenario_overload,
})
