"""Directed top-level scenarios for preemption, context tags, truncation and the commit hand-over."""

import copy

import numpy as np

import hb_engine as he
import hb_sched_model as sm
import hb_stream as hs
import hb_top_vectors as tv
from hb_top_faults import SETTLE_CYCLES, StreamFeed, _setup, _status, beats_through, noise_raws
from hb_top_vectors import Host, ScenarioError

LATE_BIT = 50
TRUNC_BIT = 51
IRQ_DEADLINE = 1 << 2
SSTATUS_MASK = 0xFF03
HANDOVER_MAX = 64
# a full-size load with the schedule, and the quickest one without it
LOAD_MAX = sm.LOAD_CYCLES
LOAD_MIN = 30
ITERATION_MIN = 70


def soft_codes(spec, m, rounds):
    """Confidence codes [round][check] of a soft stream, None for a hard one.

    Codes are drawn uniformly from the stream's own seed, so every entry of
    the class's soft table is used.
    """
    if not spec.get("soft", False):
        return None
    rng = np.random.default_rng(spec.get("code_seed", 1000 + spec["stream"]))
    return [rng.integers(0, 16, size=m, dtype=np.uint8) for _ in range(rounds)]


class Stream:
    """A stream's packets at fixed cycles, with the windows they make ready."""

    def __init__(self, spec, code_class):
        self.spec = spec
        self.stream = spec["stream"]
        self.feed = StreamFeed(self.stream, spec, code_class)
        self.code_class = code_class
        self.raws = self.make_raws()
        self.codes = soft_codes(spec, code_class.m, len(self.raws))
        first = spec.get("first_seq", 0)
        self.packets = [hs.round_packet(self.stream, (first + r) % hs.SEQ_MOD, raw, code_class.m,
                                        codes=None if self.codes is None else self.codes[r])
                        for r, raw in enumerate(self.raws)]
        self.windows = []

    def make_raws(self):
        rounds = self.spec["rounds"]
        if "event_rounds" in self.spec:
            # a pinned class with events that no decision can explain
            raws = []
            raw = np.zeros(self.code_class.m, dtype=np.uint8)
            for r in range(rounds):
                if r in self.spec["event_rounds"]:
                    raw = raw.copy()
                    raw[self.spec["event_check"]] ^= 1
                raws.append(raw)
            return raws
        return noise_raws(self.code_class, self.spec, rounds)

    def schedule(self, start):
        """(cycle, packet) pairs from a start cycle at the stream's spacing."""
        spacing = self.spec["spacing"]
        return [(start + self.spec.get("offset", 0) + r * spacing, packet)
                for r, packet in enumerate(self.packets)]


def window_frame(feed, window, result, late=False, truncated=False, committed=None):
    """A frame from a result (or a committed decision given apart), and the carry it leaves."""
    cls = feed.code_class
    decision = result.committed if committed is None else committed
    carry = feed.model.carry.copy()
    data, meas = hs.split_decision(decision, cls.n, cls.m)
    header = hs.frame_header(window.stream, window.wseq, result, window.erase)
    header |= (int(late) << LATE_BIT) | (int(truncated) << TRUNC_BIT)
    beats = [header]
    for t in range(hs.COMMIT_ROUNDS):
        beats += hs.pack_bits(data[:, t])
        beats += hs.pack_bits(meas[:, t])
    frame = hs.Frame(window.stream, window.wseq, beats, result, data[:, :hs.COMMIT_ROUNDS],
                     meas[:, :hs.COMMIT_ROUNDS], carry, window.events[:, :hs.COMMIT_ROUNDS])
    frame.code_class = cls
    feed.model.commit(window, frame)
    feed.frames.append(frame)
    return frame


def decode_result(feed, window, stop_after=None, stop_request=None):
    cls = feed.code_class
    spec = feed.spec
    win = hs.engine_window(window, feed.model.carry.copy(), cls, spec.get("seed", 0),
                           spec.get("solutions", 1), spec.get("cap", 200), feed.model.epoch, 0)
    return he.decode(cls.graph, cls.params, win, stop_after=stop_after, stop_request=stop_request,
                     trace=True)


def never_dispatched(feed, window):
    """Zero correction, and the events of rounds 0 to 3 folded into the carry."""
    cls = feed.code_class
    zero = np.zeros((hs.hc.VAR_CYCLES, hs.hc.POSITIONS, hs.ROUNDS), dtype=bool)
    result = he.Result(0, 0, 0, True, False, zero, True)
    carry = feed.model.carry.copy()
    folded = carry ^ np.bitwise_xor.reduce(window.events[:, :hs.COMMIT_ROUNDS], axis=1)
    frame = window_frame(feed, window, result, truncated=True)
    frame.folds_events = True
    feed.model.carry = folded.astype(np.uint8)
    return frame


def truncated_range(feed, window, counts, label, stop_state=False):
    """The committed decision shared by every allowed end, or an error.

    counts are the iteration counts the deadline allows. For a window that
    runs, each is a truncation there; for a preempted window, each is a leg
    boundary where it may have stopped.
    """
    pairs = []
    decision = None
    chosen = None
    for count in counts:
        if stop_state:
            result = decode_result(feed, window, stop_request=count)
            stop = result.stop
            if stop is None or stop.iterations != count:
                raise ScenarioError(f"{label}: no leg boundary at iteration {count}")
            committed = stop.best_solution if stop.best_solution is not None else \
                stop.best_unconverged
            header = he.Result(stop.iterations, stop.legs, stop.solutions,
                               stop.best_solution is None, False, committed, True)
        else:
            header = decode_result(feed, window, stop_after=count)
            if not header.truncated:
                raise ScenarioError(f"{label}: the window ends on its own by iteration {count}")
            committed = header.committed
        if decision is None:
            decision, chosen = committed, header
        elif not np.array_equal(decision, committed):
            raise ScenarioError(f"{label}: the kept decision changes between iteration "
                                f"{counts[0]} and {count}; choose another noise seed")
        pairs.append(f"{header.iterations}:{header.legs}")
    return chosen, decision, pairs


def running_counts(period_register, leglen):
    """Iteration counts a window started on a free engine can reach by its deadline."""
    budget = 4 * period_register
    low = 0
    while True:
        legs = low // leglen + 1
        if LOAD_MAX + sm.INIT_PASS_CYCLES * legs + sm.ITERATION_CYCLES * (low + 1) \
                + sm.FINAL_CYCLES > budget:
            break
        low += 1
    high = (budget - LOAD_MIN - sm.INIT_PASS_CYCLES) // ITERATION_MIN + 1
    return list(range(max(low, 1), high + 1))


def play(streams, start, special=None):
    """Packet lines in cycle order, with every window decoded as it becomes ready.

    special(stream, window, ready) handles a window itself and returns True,
    or returns False for an uninterrupted decode. Host waits after this point
    are counted from start, which no host record can precede.
    """
    events = []
    for stream in streams:
        for cycle, packet in stream.schedule(start):
            events.append((cycle, stream.stream, stream, packet))
    events.sort(key=lambda item: (item[0], item[1]))
    lines = []
    for cycle, _, stream, packet in events:
        lines.append(tv.packet_line(cycle, packet))
        found, windows = stream.feed.accept(packet, cycle, decode=False)
        if found:
            raise ScenarioError(f"stream {stream.stream}: unexpected log entries {found}")
        for window in windows:
            ready = cycle + len(packet.beats)
            stream.windows.append((window, ready))
            if special is None or not special(stream, window, ready):
                stream.feed.decode(window, ready)
    return lines, events[-1][0]


def deadline_miss(frame):
    """A truncated or late window counts as a deadline miss, late or not."""
    return bool((frame.beats[0] >> TRUNC_BIT) & 1 or (frame.beats[0] >> LATE_BIT) & 1)


def final_reads(tail, streams, iterations=True):
    for stream in streams:
        frames = stream.feed.frames
        tail.read(tv.count_reg(stream.stream, tv.CREG_WINDOWS), len(frames))
        tail.read(tv.count_reg(stream.stream, tv.CREG_UNCONVERGED),
                  sum(int(f.result.unconverged) for f in frames))
        tail.read(tv.count_reg(stream.stream, tv.CREG_MISSES),
                  sum(int(deadline_miss(f)) for f in frames))
        if iterations and stream.spec.get("count_iterations", True):
            tail.read(tv.count_reg(stream.stream, tv.CREG_ITERATIONS),
                      sum(f.result.iterations for f in frames))


def finish(title, host, lines, tail, streams, errors, end, extra=(), irq=0,
           log_optional=False):
    """Closing reads and the scenario file. With log_optional the error log is
    left to the drain, so its level and the ERROR and DEADLINE causes are not
    read."""
    frames = [frame for stream in streams for frame in stream.feed.frames]
    if len(errors) > tv.MAX_LOG:
        raise ScenarioError("more log entries than the log holds")
    if log_optional:
        checked = tv.IRQ_CHECKED & ~tv.IRQ_ERROR
        tail.read(tv.REG_IRQ_STATUS, (tv.irq_expected(errors, frames) | irq) & checked, checked)
    else:
        tail.read(tv.REG_ERRLOG_LEVEL, len(errors), 0x11F)
        checked = tv.IRQ_CHECKED | IRQ_DEADLINE
        expected_irq = tv.irq_expected(errors, frames) | irq
        if any(deadline_miss(frame) for frame in frames):
            expected_irq |= IRQ_DEADLINE
        tail.read(tv.REG_IRQ_STATUS, expected_irq, checked)
    out = [f"# {title}", "CHECK_LATE", "CHECK_TRUNC", "CHECK_DEADLINES"] + list(extra)
    out += host.lines + lines + tail.lines
    out += [tv.frame_line(frame) for frame in frames]
    out += [tv.err_line(entry) for entry in errors]
    out.append(f"DONE_AFTER {end + SETTLE_CYCLES}")
    return out, frames


def setup(spec):
    host = Host()
    tables = tv.ClassTables()
    classes = _setup(spec, host, tables)
    streams = [Stream(sspec, classes[sspec["class"]]) for sspec in spec["streams"]]
    by_id = {stream.stream: stream for stream in streams}
    for stream in streams:
        period = stream.spec.get("period_register", tv.MAX_PERIOD)
        tv.configure_stream(host, stream.stream, stream.spec, period)
    soft = input_mode(streams)
    if soft:
        host.write(tv.REG_INPUT_MODE, soft)
        host.read(tv.REG_INPUT_MODE, soft)
    for stream in streams:
        stream.feed.model.enable()
        tv.enable_stream(host, stream.stream, stream.feed.model)
    return host, tables, classes, streams, by_id


def input_mode(streams):
    """INPUT_MODE bits of the soft streams."""
    return sum(1 << stream.stream for stream in streams if stream.spec.get("soft", False))


def hard_window(window):
    plain = copy.copy(window)
    plain.codes = None
    return plain


def soft_matters(stream):
    """Windows of a soft stream whose decode changes when the codes are left out."""
    changed = []
    cls = stream.code_class
    spec = stream.spec
    for (window, _), frame in zip(stream.windows, stream.feed.frames):
        win = hs.engine_window(hard_window(window), frame.carry_in, cls, spec.get("seed", 0),
                               spec.get("solutions", 1), spec.get("cap", 200),
                               stream.feed.model.epoch, 0)
        hard = he.decode(cls.graph, cls.params, win)
        if (hard.iterations != frame.result.iterations
                or not np.array_equal(hard.committed, frame.result.committed)):
            changed.append(window.wseq)
    return changed


def require_soft_matters(streams):
    for stream in streams:
        if stream.spec.get("soft", False) and stream.windows and not soft_matters(stream):
            raise ScenarioError(f"stream {stream.stream}: the codes change no window; choose "
                                "another code seed or soft table")


def run_end(streams, last):
    """A cycle by which every window has been committed, with the engines shared.

    A stream's windows run one after another, since each needs the carry of
    the one before, so each stream's chain is added up from its first ready
    time, and the work of all streams spread over the engines comes on top.
    """
    chains = []
    for stream in streams:
        cycle = 0
        for (_, ready), frame in zip(stream.windows, stream.feed.frames):
            cycle = max(cycle, ready) + sm.window_cycles(frame.result.iterations,
                                                         frame.result.legs)
        chains.append(cycle)
    shared = sum(sm.window_cycles(f.result.iterations, f.result.legs)
                 for s in streams for f in s.feed.frames) // sm.ENGINES
    return max([last] + chains) + shared + 3 * SETTLE_CYCLES


def relax_period(host, stream, packets_before):
    """Wait until the packets of the truncated window are in, then lift the period, so later
    windows of the stream have no deadline in the run."""
    host.lines.append(f"WAIT_BEATS {stream.stream} {beats_through(stream.packets, packets_before)}")
    host.write(tv.stream_reg(stream.stream, tv.SREG_PERIOD), tv.MAX_PERIOD)


def scenario_truncate_waiting(spec):
    """A window that never reaches an engine is committed at its deadline."""
    host, _, _, streams, by_id = setup(spec)
    target = by_id[spec["target"]]
    relax_period(host, target, hs.ROUNDS)
    errors = []

    def special(stream, window, _):
        if stream is not target or window.wseq != 0:
            return False
        never_dispatched(stream.feed, window)
        errors.append((hs.ERR_DEADLINE, stream.stream, window.wseq))
        return True

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start, special)
    if len(target.feed.frames) < 2:
        raise ScenarioError("the target needs a window after the truncated one")
    blockers = [s for s in streams if s is not target]
    busy_until = min(ready + sm.LOAD_CYCLES + sm.ITERATION_CYCLES * f.result.iterations
                     for s in blockers for f, (_, ready) in zip(s.feed.frames, s.windows))
    target_ready = target.windows[0][1]
    deadline = target_ready + 4 * target.spec["period_register"]
    if busy_until < deadline + 1000 or len(blockers) < sm.ENGINES:
        raise ScenarioError("the other streams must hold all four engines past the deadline")

    end = run_end(streams, last)
    tail = Host()
    tail.wait(end - start)
    final_reads(tail, streams)
    out, frames = finish(spec.get("title", "truncate a waiting window"), host, lines, tail,
                         streams, errors, end)
    summary = [f"stream {target.stream} window 0 ready at {target_ready}, deadline {deadline}, "
               f"engines held until about {busy_until}; {len(frames)} frames"]
    return out, summary, frames


def scenario_truncate_running(spec):
    """A window still running at its deadline ends at the next iteration boundary."""
    host, _, classes, streams, by_id = setup(spec)
    target = by_id[spec["target"]]
    relax_period(host, target, hs.ROUNDS)
    errors = []
    extra = []
    leglen = target.code_class.params.leglen
    counts = running_counts(target.spec["period_register"], leglen)

    def special(stream, window, _):
        if stream is not target or window.wseq != 0:
            return False
        label = f"stream {stream.stream} window 0"
        result, decision, pairs = truncated_range(stream.feed, window, counts, label)
        window_frame(stream.feed, window, result, truncated=True, committed=decision)
        errors.append((hs.ERR_DEADLINE, stream.stream, window.wseq))
        extra.append(f"TRUNC_WINDOW {stream.stream} {window.wseq} " + " ".join(pairs))
        return True

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start, special)
    end = max(run_end(streams, last),
              target.windows[0][1] + 4 * target.spec["period_register"] + 3 * SETTLE_CYCLES)
    tail = Host()
    tail.wait(end - start)
    target.spec["count_iterations"] = False
    final_reads(tail, streams)
    out, frames = finish(spec.get("title", "truncate a running window"), host, lines, tail,
                         streams, errors, end, extra)
    summary = [f"stream {target.stream} window 0 may end at {counts[0]} to {counts[-1]} "
               f"iterations, the same decision at each; {len(frames)} frames"]
    return out, summary, frames


def scenario_truncate_preempted(spec):
    """A preempted window whose deadline passes is committed from its context."""
    host, _, _, streams, by_id = setup(spec)
    target = by_id[spec["target"]]
    relax_period(host, target, hs.ROUNDS)
    errors = []
    extra = [f"EXPECT_PREEMPT 1 0 {target.stream}"]
    leglen = target.code_class.params.leglen
    low, high = spec["stop_range"]
    counts = [n for n in range(low, high + 1) if n % leglen == 0]

    def special(stream, window, _):
        if stream is not target or window.wseq != 0:
            return False
        label = f"stream {stream.stream} window 0"
        result, decision, pairs = truncated_range(stream.feed, window, counts, label,
                                                  stop_state=True)
        window_frame(stream.feed, window, result, truncated=True, committed=decision)
        errors.append((hs.ERR_DEADLINE, stream.stream, window.wseq))
        extra.append(f"TRUNC_WINDOW {stream.stream} {window.wseq} " + " ".join(pairs))
        return True

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start, special)
    end = run_end(streams, last)
    tail = Host()
    tail.wait(end - start)
    target.spec["count_iterations"] = False
    final_reads(tail, streams)
    tail.lines.append(f"READ_PREEMPTIONS {target.stream}")
    out, frames = finish(spec.get("title", "truncate a preempted window"), host, lines, tail,
                         streams, errors, end, extra)
    summary = [f"stream {target.stream} window 0 stops at a leg boundary in {low}..{high} and is "
               f"committed from its context; {len(frames)} frames"]
    return out, summary, frames


def scenario_preempt_resume(spec):
    """Heavy windows preempted and resumed, with host writes while they are saved."""
    host, tables, _, streams, by_id = setup(spec)
    watched = [by_id[s] for s in spec["preempted"]]

    # The shadow copy of the watched streams' class gets other priors and
    # gamma table ahead of the traffic. Once one of them is preempted, that
    # copy is committed and their seed, S and cap are written. Each has one
    # window, dispatched before the writes, so no frame may change.
    first = watched[0]
    cls = first.spec["class"]
    changes = spec["changes"]
    class_spec = next(c for c in spec["classes"] if c["class"] == cls)
    changed = dict(class_spec, priors=changes["priors"], gamma_table=changes["gamma_table"])
    code_class = first.code_class
    host.write(tv.class_reg(cls, tv.KREG_SIZE), code_class.m | (code_class.n << 16))
    tv.write_params(host, cls, changed, tv.class_params(changed))
    tv.write_graph(host, cls, code_class, size=False)
    for stream in streams:
        if stream.spec["class"] == cls and len(stream.packets) >= hs.ROUNDS + hs.COMMIT_ROUNDS:
            raise ScenarioError("every stream of the rewritten class must have one window")

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start)
    for stream in watched:
        iterations = stream.feed.frames[0].result.iterations
        if iterations < spec["min_iterations"]:
            raise ScenarioError(f"stream {stream.stream}: the window ends after {iterations} "
                                "iterations, too soon to be preempted")

    host.lines.append("WAIT_PREEMPTED " + " ".join(str(s.stream) for s in watched))
    for stream in watched:
        tables.hold(stream.stream, cls)
    host.write(tv.REG_CLASS_COMMIT, cls)
    for stream in watched:
        host.write(tv.stream_reg(stream.stream, tv.SREG_SEED), changes["seed"])
        host.write(tv.stream_reg(stream.stream, tv.SREG_SOLUTIONS), changes["solutions"])
        host.write(tv.stream_reg(stream.stream, tv.SREG_CAP), changes["cap"])
    host.wait(tv.COMMIT_WAIT)
    tables.active_index[cls] ^= 1
    host.read(tv.REG_CLASS_STATUS + 4 * cls, tables.status(cls, 0), 0x1F7)

    extra = ["EXPECT_PREEMPT {} {} {}".format(spec["min_saves"], spec["min_moved"],
                                             " ".join(str(s.stream) for s in watched))]
    end = run_end(streams, last)
    tail = Host()
    tail.wait(end - start)
    final_reads(tail, streams)
    for stream in watched:
        tail.lines.append(f"READ_PREEMPTIONS {stream.stream}")
    out, frames = finish(spec.get("title", "preemption and resume"), host, lines, tail, streams,
                         [], end, extra)
    iterations = [f.result.iterations for s in watched for f in s.feed.frames]
    summary = [f"{len(frames)} frames; streams {[s.stream for s in watched]} watched for "
               f"preemption, iterations {iterations}"]
    return out, summary, frames


def scenario_context_tag(spec):
    """A flipped owner record is caught when the preempted window comes back."""
    host, _, _, streams, by_id = setup(spec)
    target = by_id[spec["target"]]
    errors = []

    def special(stream, window, _):
        if stream is not target:
            return False
        if window.wseq != 0:
            raise ScenarioError("the target stream must have exactly one window")
        errors.append((hs.ERR_TAG_MISMATCH, stream.stream, window.wseq))
        return True

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start, special)
    target.feed.model.halted = True
    host.lines.append(f"CORRUPT_CTX_TAG {target.stream}")
    end = run_end(streams, last)
    tail = Host()
    tail.wait(end - start)
    target.spec["count_iterations"] = False
    final_reads(tail, streams)
    tail.read(tv.stream_reg(target.stream, tv.SREG_STATUS),
              _status(1, 1, target.feed.model.epoch), SSTATUS_MASK)
    extra = [f"EXPECT_PREEMPT 1 0 {target.stream}"]
    out, frames = finish(spec.get("title", "owner record corrupted"), host, lines, tail, streams,
                         errors, end, extra)
    summary = [f"stream {target.stream} window 0 aborted by a tag mismatch, {len(frames)} frames "
               "of the other streams"]
    return out, summary, frames


def scenario_epoch_preempted(spec):
    """Disable and enable while the window is preempted: the old window leaves nothing."""
    host, _, _, streams, by_id = setup(spec)
    target = by_id[spec["target"]]
    restart = spec["restart_rounds"]
    old_packets = target.packets[:hs.ROUNDS]
    new_packets = target.packets[hs.ROUNDS:hs.ROUNDS + restart]
    if len(new_packets) != restart:
        raise ScenarioError("the target needs the rounds of its new sequence")
    target.packets = old_packets

    def special(stream, window, _):
        if stream is not target:
            return False
        if window.wseq != 0:
            raise ScenarioError("the old sequence must make exactly one window")
        return True

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start, special)

    # The new sequence starts well after the windows that hold the engines,
    # so the disable and the enable are over by then.
    target.feed.model.enable()
    epoch = target.feed.model.epoch
    first = spec["restart_seq"]
    cycle = start + spec["restart_after"]
    for r, packet in enumerate(new_packets):
        packet = hs.round_packet(target.stream, (first + r) % hs.SEQ_MOD, target.raws[hs.ROUNDS + r],
                                 target.code_class.m)
        lines.append(tv.packet_line(cycle, packet))
        found, windows = target.feed.accept(packet, cycle)
        if found:
            raise ScenarioError(f"new sequence: unexpected log entries {found}")
        cycle += target.spec["spacing"]
    if not target.feed.frames:
        raise ScenarioError("the new sequence must give a frame")

    host.lines.append(f"WAIT_PREEMPTED {target.stream}")
    host.write(tv.stream_reg(target.stream, tv.SREG_ENABLE), 0)
    host.read(tv.stream_reg(target.stream, tv.SREG_STATUS), _status(0, 0, epoch - 1),
              SSTATUS_MASK | 0x4)
    host.write(tv.stream_reg(target.stream, tv.SREG_ENABLE), 1)
    host.read(tv.stream_reg(target.stream, tv.SREG_STATUS), _status(1, 0, epoch), SSTATUS_MASK)

    end = max(run_end(streams, last), cycle + 3 * SETTLE_CYCLES)
    tail = Host()
    tail.wait(end - start)
    target.spec["count_iterations"] = False
    final_reads(tail, streams)
    extra = [f"EXPECT_PREEMPT 1 0 {target.stream}"]
    out, frames = finish(spec.get("title", "epoch change while preempted"), host, lines, tail,
                         streams, [], end, extra)
    summary = [f"stream {target.stream}: old window discarded while saved, "
               f"{len(target.feed.frames)} frames of epoch {epoch}, {len(frames)} frames in all"]
    return out, summary, frames


def scenario_four_finish(spec):
    """Four engines finishing together while the consumer holds back.

    Each stream's window 0 loads alone on a free engine, so it ends a fixed
    time after it is ready plus its iterations and initial passes. The
    streams' offsets make those ends meet, and the testbench then asserts
    how close the engines really came.
    """
    host, _, _, streams, _ = setup(spec)
    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start)
    spread = spec["done_spread_max"]
    ends = []
    for stream in streams:
        (_, ready), frame = stream.windows[0], stream.feed.frames[0]
        ends.append(ready + ITERATION_MIN * frame.result.iterations
                    + sm.INIT_PASS_CYCLES * frame.result.legs)
    if max(ends) - min(ends) > spread:
        raise ScenarioError(f"window 0 of the streams would end in cycles {ends}, more than "
                            f"{spread} cycles apart")
    end = run_end(streams, last)
    tail = Host()
    tail.wait(end - start)
    final_reads(tail, streams)
    out, frames = finish(spec.get("title", "four engines finish together"), host, lines, tail,
                         streams, [], end,
                         [f"EXPECT_HANDOVER {HANDOVER_MAX}", f"EXPECT_DONE_SPREAD {spread}"])
    summary = [f"{len(frames)} frames, iterations "
               f"{[f.result.iterations for f in frames]}, window 0 planned to end at "
               f"{[e - min(ends) for e in ends]} cycles from the first"]
    return out, summary, frames


tv.SCENARIOS.update({
    "truncate_waiting": scenario_truncate_waiting,
    "truncate_running": scenario_truncate_running,
    "truncate_preempted": scenario_truncate_preempted,
    "preempt_resume": scenario_preempt_resume,
    "context_tag": scenario_context_tag,
    "epoch_preempted": scenario_epoch_preempted,
    "four_finish": scenario_four_finish,
})
