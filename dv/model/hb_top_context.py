"""Top-level scenarios of the context path: loads, saves, restores and epochs."""

import numpy as np

import hb_engine as he
import hb_sched_model as sm
import hb_stream as hs
import hb_top_vectors as tv
from hb_top_faults import SETTLE_CYCLES, _status, beats_through
from hb_top_preempt import (IRQ_DEADLINE, ITERATION_MIN, LOAD_MIN, SSTATUS_MASK,
                            decode_result, final_reads, finish, play, relax_period,
                            require_soft_matters, run_end, setup, truncated_range, window_frame)
from hb_top_vectors import Host, ScenarioError

# window in flight in SSTATUS
SSTATUS_ACTIVE = 0x4
# cycles a finished window must wait in DONE before we take its lane as full
HELD_CYCLES = 300
RETIRE_WAIT = 400
# cycles from a window's dispatch, or from its ready time when it is ready on
# an idle engine, to its start
LOAD_ALLOWANCE = 200


def settle(tail, streams, lines, end):
    """Waits until the last packet is sent, then until the end of the traffic.

    The host is usually done long before the packets start, so its waits are
    counted from the last packet rather than from the start.
    """
    last_cycle, last_stream = max((int(line.split()[1]), line) for line in lines
                                  if line.startswith("PKT "))
    beats = sum(int(line.split()[2]) for line in lines if line.startswith("PKT ")
                and line.split()[4].split(":")[0] == last_stream.split()[4].split(":")[0])
    stream = int(last_stream.split()[4].split(":")[0], 16)
    tail.lines.append(f"WAIT_BEATS {stream} {beats}")
    tail.wait(max(end - last_cycle, 0))


def new_sequence(target, first_seq, rounds, start, lines):
    """Rounds of a new epoch from a zero carry, decoded as they make windows ready."""
    target.feed.model.enable()
    cycle = start
    for r in range(rounds):
        raw = target.raws[r % len(target.raws)]
        packet = hs.round_packet(target.stream, (first_seq + r) % hs.SEQ_MOD, raw,
                                 target.code_class.m)
        lines.append(tv.packet_line(cycle, packet))
        found, _ = target.feed.accept(packet, cycle)
        if found:
            raise ScenarioError(f"stream {target.stream} new sequence: log entries {found}")
        cycle += target.spec["spacing"]
    return cycle


def scenario_epoch_full_buffer(spec):
    """Disable and enable while the old window waits behind a full output bank.

    The consumer holds every frame, so the target's lane fills its bank and
    the next finished window stays in its engine. The host then disables and
    enables the stream and lets the consumer go. The frames committed before
    the disable still leave, the held window and the later old ones never
    do, and the new epoch decodes from a zero carry, so the old window wrote
    no carry and released no ring rounds for it.
    """
    host, _, _, streams, by_id = setup(spec)
    target = by_id[spec["target"]]
    host.lines.append("CONSUMER_HOLD")

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start)
    old_frames = len(target.feed.frames)
    if (old_frames - 1) * hs.COMMIT_ROUNDS + hs.ROUNDS != len(target.packets):
        raise ScenarioError("the old sequence must end with a whole window")
    # Rounds from the held window on stay in the ring, so a hold at the
    # earliest window we allow must still leave the ring within 16 rounds.
    earliest = spec["earliest_hold"]
    if len(target.packets) - hs.COMMIT_ROUNDS * earliest > 16:
        raise ScenarioError(f"a hold at window {earliest} would fill the ring")

    for frame in target.feed.frames[earliest:]:
        frame.optional = True

    epoch = target.feed.model.epoch
    host.lines.append(f"WAIT_HELD {target.stream} {HELD_CYCLES}")
    host.write(tv.stream_reg(target.stream, tv.SREG_ENABLE), 0)
    host.wait(RETIRE_WAIT)
    host.read(tv.stream_reg(target.stream, tv.SREG_STATUS), _status(0, 0, epoch),
              SSTATUS_MASK | SSTATUS_ACTIVE)
    host.write(tv.stream_reg(target.stream, tv.SREG_ENABLE), 1)
    host.read(tv.stream_reg(target.stream, tv.SREG_STATUS), _status(1, 0, epoch + 1),
              SSTATUS_MASK)
    host.lines.append("CONSUMER_GO")

    restart = last + spec["restart_after"]
    end = new_sequence(target, spec["restart_seq"], spec["restart_rounds"], restart, lines)
    if len(target.feed.frames) == old_frames:
        raise ScenarioError("the new epoch must give a frame")
    end = max(run_end(streams, last), end + 3 * SETTLE_CYCLES,
              target.feed.end() + SETTLE_CYCLES)
    tail = Host()
    settle(tail, streams, lines, end)
    others = [stream for stream in streams if stream is not target]
    final_reads(tail, others)
    extra = [f"EPOCH_CUT {target.stream} {old_frames}"]
    out, frames = finish(spec.get("title", "epoch change behind a full output bank"), host,
                         lines, tail, streams, [], end, extra)
    summary = [f"stream {target.stream}: {old_frames} old windows, a hold expected from window "
               f"{earliest} on, {len(target.feed.frames) - old_frames} frames of epoch "
               f"{epoch + 1}; {len(frames)} frames in all"]
    return out, summary, frames


tv.SCENARIOS.update({
    "epoch_full_buffer": scenario_epoch_full_buffer,
})


def scenario_trunc_meets_end(spec):
    """Deadlines placed across the last iteration of windows that run to their cap.

    Each stream has one pinned window whose events no decision explains, so
    it runs to its cap with a zero correction, and its own period register
    puts the deadline at its own offset from the ready time. Where the
    truncation request reaches the engine in the last iteration or in the
    final scan, the window's own end wins: the frame gives the cap's count
    with the truncated flag clear and the late flag of its commit cycle.
    Earlier deadlines cut the window with the truncated flag set.
    """
    host, _, _, streams, _ = setup(spec)
    extra = [f"EXPECT_MEETS_END {spec['min_meetings']}"]

    def special(stream, window, _):
        feed = stream.feed
        natural = decode_result(feed, window)
        cap = stream.spec["cap"]
        if not natural.unconverged or natural.iterations != cap:
            raise ScenarioError(f"stream {stream.stream}: the window must run to its cap")
        pairs = [f"{natural.iterations}:{natural.legs}"]
        leglen = stream.code_class.params.leglen
        for count in range(1, cap):
            cut = decode_result(feed, window, stop_after=count)
            if not cut.truncated or not np.array_equal(cut.committed, natural.committed):
                raise ScenarioError(f"stream {stream.stream}: a cut at {count} changes the frame")
            pairs.append(f"{cut.iterations}:{cut.legs}")
            # the next leg's initial pass may be done before the cut lands
            if count % leglen == 0:
                pairs.append(f"{cut.iterations}:{cut.legs + 1}")
        extra.append(f"TRUNC_MEETS_END {stream.stream} {window.wseq} " + " ".join(pairs))
        window_frame(feed, window, natural)
        return True

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start, special)
    offsets = sorted(4 * stream.spec["period_register"] for stream in streams)
    end = run_end(streams, last)
    tail = Host()
    settle(tail, streams, lines, end)
    for stream in streams:
        frames = stream.feed.frames
        tail.read(tv.count_reg(stream.stream, tv.CREG_WINDOWS), len(frames))
        tail.read(tv.count_reg(stream.stream, tv.CREG_UNCONVERGED), len(frames))
    # Every late window logs DEADLINE, which the testbench adds from the
    # traced deadlines, and at least one meeting is late.
    irq = tv.IRQ_ERROR | tv.IRQ_UNCONV | IRQ_DEADLINE
    tail.read(tv.REG_IRQ_STATUS, irq, tv.IRQ_CHECKED | IRQ_DEADLINE)
    frames = [frame for stream in streams for frame in stream.feed.frames]
    out = [f"# {spec.get('title', 'truncation next to the window end')}", "CHECK_DEADLINES"]
    out += extra + host.lines + lines + tail.lines
    out += [tv.frame_line(frame) for frame in frames]
    out.append(f"DONE_AFTER {end + SETTLE_CYCLES}")
    summary = [f"{len(frames)} windows to cap {streams[0].spec['cap']}, deadlines "
               f"{offsets[0]} to {offsets[-1]} cycles after ready"]
    return out, summary, frames


tv.SCENARIOS.update({
    "trunc_meets_end": scenario_trunc_meets_end,
})


def scenario_class_switch(spec):
    """A weight and a class change at a window boundary of one stream.

    The host waits until the target's window k runs and then writes the
    stream's weight and its class, which names another class of the same
    graph with other priors. Window k and the ones before decode on the old
    class, every later one on the new class, and the other streams run
    throughout. The new priors must change a later frame, or the scenario
    could not tell a switch that came late.
    """
    host, _, classes, streams, by_id = setup(spec)
    target = by_id[spec["target"]]
    switch = spec["switch"]
    after = switch["after"]
    new_class = classes[switch["class"]]
    old_class = target.code_class
    if new_class.code is not old_class.code and new_class.code.name != old_class.code.name:
        raise ScenarioError("the new class must have the old class's graph")
    changed = []

    def special(stream, window, ready):
        if stream is not target or window.wseq <= after:
            if stream is target and window.wseq == after:
                frame = stream.feed.decode(window, ready)
                if frame.result.iterations < switch["min_iterations"]:
                    raise ScenarioError(f"window {after} ends after {frame.result.iterations} "
                                        "iterations, too soon for the writes")
                return True
            return False
        carry = stream.feed.model.carry.copy()
        stream.feed.code_class = new_class
        frame = stream.feed.decode(window, ready)
        stream.feed.code_class = old_class
        plain = hs.engine_window(window, carry, old_class, stream.spec.get("seed", 0),
                                 stream.spec.get("solutions", 1), stream.spec.get("cap", 200),
                                 stream.feed.model.epoch, 0)
        before = he.decode(old_class.graph, old_class.params, plain)
        if (before.iterations != frame.result.iterations
                or not np.array_equal(before.committed, frame.result.committed)):
            changed.append(window.wseq)
        return True

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start, special)
    if not changed:
        raise ScenarioError("the new class changes no frame after the switch")
    if len(target.feed.frames) <= after + 1:
        raise ScenarioError("the target needs windows after the switch")

    host.lines.append(f"WAIT_ENGINE RUN {target.stream} {after} 0")
    host.write(tv.stream_reg(target.stream, tv.SREG_WEIGHT), switch["weight"])
    host.write(tv.stream_reg(target.stream, tv.SREG_CLASS), switch["class"])
    host.read(tv.stream_reg(target.stream, tv.SREG_WEIGHT), switch["weight"])
    host.read(tv.stream_reg(target.stream, tv.SREG_CLASS), switch["class"])

    # the window before the switch against the first one after it, when they differ in legs
    extra = []
    if spec.get("leg_cost"):
        before = target.feed.frames[after].result
        later = target.feed.frames[after + 1].result
        if later.legs <= before.legs:
            raise ScenarioError(f"window {after + 1} runs {later.legs} legs against "
                                f"{before.legs}, so no leg cost is compared")
        extra.append(f"EXPECT_LEG_COST {target.stream} {after} {after + 1}")

    end = run_end(streams, last)
    tail = Host()
    settle(tail, streams, lines, end)
    final_reads(tail, streams)
    out, frames = finish(spec.get("title", "weight and class switch at a window boundary"), host,
                         lines, tail, streams, [], end, extra)
    summary = [f"stream {target.stream}: windows 0 to {after} on class {target.spec['class']}, "
               f"{len(target.feed.frames) - after - 1} on class {switch['class']}, frames "
               f"changed by the new priors: {changed}; {len(frames)} frames in all"]
    return out, summary, frames


tv.SCENARIOS.update({
    "class_switch": scenario_class_switch,
})


def scenario_four_loads(spec):
    """Four windows of four classes dispatched together, just after four schedule broadcasts.

    Every class has its own graph, so an engine that ran a window from
    another class's schedule slot would give another frame. The host writes
    new priors into each class's shadow copy ahead of the traffic. Once the
    first seven rounds of every stream are in, it commits the four copies,
    which broadcasts their schedules to the engines, and the rounds that
    complete the four windows come right after, one packet after another,
    so the windows are dispatched together on the new copies.
    """
    host, tables, classes, streams, _ = setup(spec)
    new_classes = {}
    for cspec in spec["classes"]:
        cls = cspec["class"]
        changed = dict(cspec, **spec["rewrite"][str(cls)])
        params = tv.class_params(changed)
        code_class = classes[cls]
        tv.write_params(host, cls, changed, params)
        tv.write_graph(host, cls, code_class)
        new_classes[cls] = hs.make_class(code_class.code, params)
        tables.shadow[cls] = new_classes[cls]

    # rounds 0 to 6 of every stream, the host's commits, then the last rounds
    first = spec["first_spacing"]
    commit_room = len(classes) * (tv.COMMIT_WAIT + 2 * tv.HOST_ACCESS_MAX) + spec["gap"]
    for index, stream in enumerate(streams):
        stream.code_class = new_classes[stream.spec["class"]]
        stream.feed.code_class = stream.code_class
        times = [stream.spec["offset"] + r * first for r in range(hs.ROUNDS - 1)]
        last = max(s.spec["offset"] for s in streams) + (hs.ROUNDS - 2) * first + commit_room
        times.append(last + index * spec["last_spacing"])
        for r in range(hs.ROUNDS, len(stream.packets)):
            times.append(last + index * spec["last_spacing"]
                         + (r - hs.ROUNDS + 1) * spec["later_spacing"])
        stream.schedule = (lambda times, stream: lambda start: [
            (start + t, packet) for t, packet in zip(times, stream.packets)])(times, stream)

    start = host.latest() + SETTLE_CYCLES
    lines, last_packet = play(streams, start)
    synced = streams[-1]
    host.lines.append(f"WAIT_BEATS {synced.stream} "
                      f"{beats_through(synced.packets, hs.ROUNDS - 2)}")
    for cls in sorted(classes):
        tv.commit(host, tables, cls, 0)

    old_frames = []
    for stream in streams:
        plain = hs.StreamModel(stream.stream, classes[stream.spec["class"]].m)
        plain.enable()
        for packet in stream.packets[:hs.ROUNDS]:
            plain.accept(packet)
        window = plain.ready_windows()[0]
        frame = hs.decode_window(plain, window, classes[stream.spec["class"]],
                                 stream.spec.get("seed", 0), stream.spec.get("solutions", 1),
                                 stream.spec.get("cap", 200), 0)
        old_frames.append(frame.beats == stream.feed.frames[0].beats)
    if all(old_frames):
        raise ScenarioError("the new priors change none of the first four frames")

    end = run_end(streams, last_packet)
    tail = Host()
    settle(tail, streams, lines, end)
    final_reads(tail, streams)
    # The four windows are ready within a few cycles on idle engines, so each
    # must be loaded within the allowance of its ready time, waits for the
    # dispatches of the others included.
    extra = [f"EXPECT_LOADS_TOGETHER {LOAD_ALLOWANCE} "
             + " ".join(str(stream.stream) for stream in streams),
             f"EXPECT_BESIDE LOAD:{streams[0].stream} LOAD:{streams[-1].stream}"]
    out, frames = finish(spec.get("title", "four loads together"), host, lines, tail, streams,
                         [], end, extra)
    summary = [f"{len(streams)} streams of classes {[s.spec['class'] for s in streams]}, "
               f"last rounds {spec['last_spacing']} cycles apart, {len(frames)} frames, first "
               f"frames changed by the new priors: {[not same for same in old_frames]}"]
    return out, summary, frames


tv.SCENARIOS.update({
    "four_loads": scenario_four_loads,
})


def scenario_tag_after_handover(spec):
    """A preempted window truncated at its deadline whose owner record fails after the hand-over.

    The target's window is preempted and stays saved past its deadline, so
    the context manager commits it from its context. The testbench flips the
    record's epoch in the cycle after the commit unit takes the window, so
    the decision reads that follow fail their owner check. No frame may
    leave for the window, TAG_MISMATCH is logged with its window sequence,
    and the stream halts, while the other streams stay bit-exact.
    """
    host, _, _, streams, by_id = setup(spec)
    target = by_id[spec["target"]]
    if len(target.packets) != hs.ROUNDS:
        raise ScenarioError("the target must have exactly one window")
    errors = []
    optional = []

    def special(stream, window, _):
        if stream is not target:
            return False
        errors.append((hs.ERR_TAG_MISMATCH, stream.stream, window.wseq))
        # the window is never committed, and a drop before the commit
        # leaves open whether its deadline is logged
        optional.append(f"ERR_OPTIONAL {hs.ERR_DEADLINE} {stream.stream}")
        return True

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start, special)
    target.feed.model.halted = True
    host.lines.append(f"CORRUPT_CTX_TAG_HANDOVER {target.stream}")
    end = max(run_end(streams, last),
              target.windows[0][1] + 4 * target.spec["period_register"] + 3 * SETTLE_CYCLES)
    tail = Host()
    settle(tail, streams, lines, end)
    others = [stream for stream in streams if stream is not target]
    final_reads(tail, others)
    tail.read(tv.count_reg(target.stream, tv.CREG_WINDOWS), 0)
    tail.read(tv.stream_reg(target.stream, tv.SREG_STATUS),
              _status(1, 1, target.feed.model.epoch), SSTATUS_MASK)
    # The log may hold a DEADLINE entry beside the TAG_MISMATCH one, so the
    # drained log is compared and the DEADLINE cause is left out of the read.
    frames = [frame for stream in streams for frame in stream.feed.frames]
    tail.read(tv.REG_IRQ_STATUS, tv.irq_expected(errors, frames), tv.IRQ_CHECKED)
    extra = [f"EXPECT_PREEMPT 1 0 {target.stream}"] + optional
    out = [f"# {spec.get('title', 'owner record failing after the hand-over')}", "CHECK_LATE",
           "CHECK_TRUNC", "CHECK_DEADLINES"] + extra + host.lines + lines + tail.lines
    out += [tv.frame_line(frame) for frame in frames]
    out += [tv.err_line(entry) for entry in errors]
    out.append(f"DONE_AFTER {end + SETTLE_CYCLES}")
    summary = [f"stream {target.stream} window 0 dropped after its hand-over, "
               f"{len(frames)} frames of the other streams"]
    return out, summary, frames


# activities a disable can be placed in, by their DISABLE_IN keyword
DISABLE_ACTIVITIES = {
    "SAVE": "save",
    "RESTORE": "restore",
    "RUN": "run on an engine",
    "LOAD": "load beside a save",
    "CTXC": "commit from its context",
    "FOLD": "commit without an engine",
}
# a window disabled while it runs must still run this long past the disable
RUN_MARGIN = 2000


def carry_changes_frame(stream, window, carry, frame):
    """True when the window decodes to another frame from the given carry."""
    cls = stream.code_class
    spec = stream.spec
    win = hs.engine_window(window, carry, cls, spec.get("seed", 0), spec.get("solutions", 1),
                           spec.get("cap", 200), stream.feed.model.epoch, 0)
    result = he.decode(cls.graph, cls.params, win)
    return (result.iterations != frame.result.iterations
            or not np.array_equal(result.committed, frame.result.committed))


def scenario_disable_in(spec):
    """A disable that lands in one activity of the target's only window.

    The activity is a save or a restore of the preempted window, the run on
    an engine, a load beside another window's save, or a commit without an
    engine from the context or of a window never dispatched. The old window
    leaves no frame, the stream is retired once the activity is over, and
    after the enable the new sequence decodes from a zero carry, so nothing
    of the old window reached the new epoch.
    """
    during = spec["during"]
    if during not in DISABLE_ACTIVITIES:
        raise ScenarioError(f"no disable in {during}")
    host, _, _, streams, by_id = setup(spec)
    target = by_id[spec["target"]]
    restart = spec["restart_rounds"]
    old_packets = target.packets[:hs.ROUNDS]
    if len(target.packets) < hs.ROUNDS + restart:
        raise ScenarioError("the target needs the rounds of its new sequence")
    target.packets = old_packets
    truncated = during in ("CTXC", "FOLD")
    leaked = []

    def special(stream, window, _):
        if stream is not target:
            return False
        if window.wseq != 0:
            raise ScenarioError("the old sequence must make exactly one window")
        if during == "RUN":
            # the window must still be running well after the host's wait
            natural = decode_result(stream.feed, window)
            busy = ITERATION_MIN * natural.iterations
            if not natural.unconverged or busy < spec["disable_cycles"] + RUN_MARGIN:
                raise ScenarioError(f"the target's window ends after {natural.iterations} "
                                    "iterations, too soon for the disable")
        if "carry_check" in spec:
            # The carries the old window would leave had it been committed:
            # the fold of its events, the decision kept at each leg boundary
            # where it may stop, or its uninterrupted decision.
            cls = stream.code_class
            decisions = []
            if during == "FOLD":
                carry = stream.feed.model.carry ^ np.bitwise_xor.reduce(
                    window.events[:, :hs.COMMIT_ROUNDS], axis=1)
                leaked.append(carry.astype(np.uint8))
            elif "stop_range" in spec:
                low, high = spec["stop_range"]
                for count in range(low, high + 1):
                    if count % cls.params.leglen:
                        continue
                    stop = decode_result(stream.feed, window, stop_request=count).stop
                    if stop is None or stop.iterations != count:
                        raise ScenarioError(f"no leg boundary at iteration {count}")
                    decisions.append(stop.best_solution if stop.best_solution is not None
                                     else stop.best_unconverged)
            else:
                decisions.append(decode_result(stream.feed, window).committed)
            for decision in decisions:
                _, meas = hs.split_decision(decision, cls.n, cls.m)
                leaked.append(meas[:, hs.COMMIT_ROUNDS - 1].astype(np.uint8))
        return True

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start, special)
    epoch = target.feed.model.epoch
    target.raws = target.raws[hs.ROUNDS:]
    old_frames = len(target.feed.frames)
    end = new_sequence(target, spec["restart_seq"], restart, start + spec["restart_after"], lines)
    if len(target.feed.frames) == old_frames:
        raise ScenarioError("the new sequence must give a frame")
    if leaked:
        first = target.feed.frames[old_frames]
        model = hs.StreamModel(target.stream, target.code_class.m)
        model.enable()
        for r in range(hs.ROUNDS):
            packet = hs.round_packet(target.stream, (spec["restart_seq"] + r) % hs.SEQ_MOD,
                                     target.raws[r], target.code_class.m)
            model.accept(packet)
        new_window = model.ready_windows()[0]
        for carry in leaked:
            if not carry.any() or not carry_changes_frame(target, new_window, carry, first):
                raise ScenarioError("a carry the old window could leave would not change the "
                                    "new epoch's first frame")

    disable = f"DISABLE_IN {during} {target.stream}"
    if "disable_cycles" in spec:
        disable += f" {spec['disable_cycles']}"
    if spec.get("aborted_in_load"):
        # the disable must abort the load before its start pulse
        if during != "LOAD":
            raise ScenarioError("only a load can be aborted before its start")
        disable += " ABORTED"
        if spec.get("abort_at_save_end"):
            # the abort must meet the end of the save beside the load
            disable += " AT_SAVE_END"
    host.lines.append(disable)
    host.wait(RETIRE_WAIT)
    host.read(tv.stream_reg(target.stream, tv.SREG_STATUS), _status(0, 0, epoch),
              SSTATUS_MASK | SSTATUS_ACTIVE)
    if "relax_period" in spec:
        # the new sequence runs without a deadline
        host.write(tv.stream_reg(target.stream, tv.SREG_PERIOD), tv.MAX_PERIOD)
    host.write(tv.stream_reg(target.stream, tv.SREG_ENABLE), 1)
    host.read(tv.stream_reg(target.stream, tv.SREG_STATUS), _status(1, 0, epoch + 1),
              SSTATUS_MASK)

    end = max(run_end(streams, last), end + 3 * SETTLE_CYCLES,
              target.feed.end() + SETTLE_CYCLES)
    tail = Host()
    settle(tail, streams, lines, end)
    target.spec["count_iterations"] = False
    final_reads(tail, streams)
    # A save cut short by the disable may never report its end, so only a
    # restore needs a finished save, and a commit from the context needs one
    # too. A window dropped in its truncation commit may or may not have
    # logged its deadline, so the log level and the ERROR and DEADLINE
    # causes are left to the drained log.
    extra = []
    if during in ("RESTORE", "CTXC"):
        extra.append(f"EXPECT_PREEMPT 1 0 {target.stream}")
    errors = []
    activity = DISABLE_ACTIVITIES[during]
    title = spec.get("title", f"disable during a {activity}")
    if truncated:
        extra.append(f"ERR_OPTIONAL {hs.ERR_DEADLINE} {target.stream}")
    out, frames = finish(title, host, lines, tail, streams, errors, end, extra,
                         log_optional=truncated)
    summary = [f"stream {target.stream}: old window disabled during its {activity}, "
               f"{len(target.feed.frames)} frames of epoch {epoch + 1}, {len(frames)} frames "
               "in all"]
    return out, summary, frames


tv.SCENARIOS.update({
    "tag_after_handover": scenario_tag_after_handover,
    "disable_in": scenario_disable_in,
})


# activities a SYNC_LOST halt can be placed in, by their HALT_IN keyword
HALT_ACTIVITIES = {
    "RUN": "run on an engine",
    "WAIT": "wait for an engine",
}
# the round that loses synchronization is this far ahead of the expected one
HALT_GAP = 100


def scenario_halt_in(spec):
    """A SYNC_LOST halt while the target's only window runs or waits for an engine.

    The target's window would run to its cap. A round 100 ahead of the
    expected number arrives a set number of cycles after the window's ready
    beat, so the ingest logs SYNC_LOST and halts the stream. A running window
    must leave its engine at its next iteration boundary and a waiting one
    must never be dispatched. Neither leaves a frame, WINDOWS stays 0, and
    ITERATIONS holds exactly the iterations the engines ran for the stream.
    For the wait, the other streams hold all four engines with long windows.
    """
    during = spec["during"]
    if during not in HALT_ACTIVITIES:
        raise ScenarioError(f"no halt in {during}")
    host, _, _, streams, by_id = setup(spec)
    target = by_id[spec["target"]]
    if len(target.packets) != hs.ROUNDS:
        raise ScenarioError("the target must have exactly one window")
    halt_after = spec["halt_after"]
    readies = []

    def special(stream, window, ready):
        if stream is not target:
            return False
        natural = decode_result(stream.feed, window)
        if not natural.unconverged or natural.iterations != stream.spec["cap"]:
            raise ScenarioError("the target's window must run to its cap")
        if ITERATION_MIN * natural.iterations < halt_after + RUN_MARGIN:
            raise ScenarioError("the target's window ends too soon for the halt")
        readies.append(ready)
        return True

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start, special)
    ready = readies[0]
    halt = ready + halt_after
    if halt <= last:
        raise ScenarioError("the halting round must come after every other packet")
    if during == "WAIT":
        holders = [stream for stream in streams if stream is not target]
        if len(holders) != sm.ENGINES:
            raise ScenarioError("the wait needs one long window per engine")
        for stream in holders:
            (_, held_ready), = stream.windows
            frame, = stream.feed.frames
            if held_ready > ready or held_ready + ITERATION_MIN * frame.result.iterations \
                    < halt + RUN_MARGIN:
                raise ScenarioError(f"stream {stream.stream} does not hold its engine over "
                                    "the halt")

    seq = (target.spec.get("first_seq", 0) + hs.ROUNDS + HALT_GAP) % hs.SEQ_MOD
    packet = hs.round_packet(target.stream, seq, target.raws[-1], target.code_class.m)
    lines.append(tv.packet_line(halt, packet))
    errors, _ = target.feed.accept(packet, halt, decode=False)
    if errors != [(hs.ERR_SYNC_LOST, target.stream, HALT_GAP)]:
        raise ScenarioError(f"the halting round gives {errors}")

    end = max(run_end(streams, last), halt + 3 * SETTLE_CYCLES)
    tail = Host()
    settle(tail, streams, lines, end)
    target.spec["count_iterations"] = False
    final_reads(tail, streams)
    tail.read(tv.stream_reg(target.stream, tv.SREG_STATUS),
              _status(1, 1, target.feed.model.epoch), SSTATUS_MASK | SSTATUS_ACTIVE)
    if during == "RUN":
        tail.lines.append(f"READ_ITERATIONS {target.stream}")
        extra = [f"HALT_IN RUN {target.stream}"]
    else:
        tail.read(tv.count_reg(target.stream, tv.CREG_ITERATIONS), 0)
        extra = [f"HALT_IN WAIT {target.stream} 0"]
    activity = HALT_ACTIVITIES[during]
    title = spec.get("title", f"SYNC_LOST halt during a {activity}")
    out, frames = finish(title, host, lines, tail, streams, errors, end, extra)
    summary = [f"stream {target.stream}: halted {halt_after} cycles after its window was ready, "
               f"during its {activity}; {len(frames)} frames of the other streams"]
    return out, summary, frames


tv.SCENARIOS.update({
    "halt_in": scenario_halt_in,
})


def scenario_disable_beside_load(spec):
    """A stream disabled while another stream's new window loads on a second engine.

    The disabled stream's only window is ready first and runs on one engine
    with events that no decision explains, so it is still running at the
    disable and leaves no frame. The other stream's window becomes ready
    just after that start, and the host disables the first stream a few
    cycles into its load. That load is not the disabled stream's, so it
    starts and its window decodes as usual.
    """
    host, _, _, streams, by_id = setup(spec)
    disabled = by_id[spec["disabled"]]
    loading = by_id[spec["loading"]]
    for stream in (disabled, loading):
        if len(stream.packets) != hs.ROUNDS:
            raise ScenarioError(f"stream {stream.stream} must have exactly one window")

    def special(stream, window, _):
        if stream is not disabled:
            return False
        natural = decode_result(stream.feed, window)
        if not natural.unconverged or natural.iterations < 2:
            raise ScenarioError("the disabled stream's window must run to its cap")
        return True

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start, special)
    (_, disabled_ready), = disabled.windows
    (_, loading_ready), = loading.windows
    if loading_ready <= disabled_ready + LOAD_MIN:
        raise ScenarioError("the loading stream's window must be ready after the other starts")

    epoch = disabled.feed.model.epoch
    host.lines.append(f"WAIT_LOAD {loading.stream} 0 {spec['disable_delay']}")
    host.write(tv.stream_reg(disabled.stream, tv.SREG_ENABLE), 0)
    host.read(tv.stream_reg(disabled.stream, tv.SREG_STATUS), _status(0, 0, epoch),
              SSTATUS_MASK)

    end = run_end(streams, last)
    tail = Host()
    settle(tail, streams, lines, end)
    final_reads(tail, [loading])
    tail.read(tv.count_reg(disabled.stream, tv.CREG_WINDOWS), 0)
    tail.read(tv.stream_reg(disabled.stream, tv.SREG_STATUS), _status(0, 0, epoch),
              SSTATUS_MASK | SSTATUS_ACTIVE)
    extra = [f"DISABLE_BESIDE_LOAD {disabled.stream} {loading.stream}"]
    out, frames = finish(spec.get("title", "disable beside another stream's load"), host, lines,
                         tail, streams, [], end, extra)
    summary = [f"stream {disabled.stream} disabled {spec['disable_delay']} cycles into the load "
               f"of stream {loading.stream}, {len(frames)} frames"]
    return out, summary, frames


tv.SCENARIOS.update({
    "disable_beside_load": scenario_disable_beside_load,
})


def scenario_context_overlap(spec):
    """Saves, restores, loads and commits from a context that must overlap in time.

    Over-share streams with long windows are stopped for eligible ones, so
    their contexts are saved and later restored, and every frame must equal
    the uninterrupted decode. Optionally the host commits new priors into a
    class once one of its windows is saved, and later windows of that class
    decode on the new copy while the saved one resumes on the old copy. A
    target stream may also stay saved past its deadline and be committed
    from its context. EXPECT_BESIDE records name the pairs that must overlap.
    """
    host, tables, classes, streams, by_id = setup(spec)
    extra = []
    errors = []
    rewrite = spec.get("class_commit")
    new_streams = set()
    if rewrite:
        cls = rewrite["class"]
        class_spec = next(c for c in spec["classes"] if c["class"] == cls)
        changed = dict(class_spec, **rewrite["changes"])
        params = tv.class_params(changed)
        code_class = classes[cls]
        tv.write_params(host, cls, changed, params)
        tv.write_graph(host, cls, code_class)
        new_class = hs.make_class(code_class.code, params)
        tables.shadow[cls] = new_class
        new_streams = set(rewrite["new_streams"])
        for stream in streams:
            if stream.stream in new_streams:
                stream.code_class = new_class
                stream.feed.code_class = new_class

    truncated = {target: by_id[target] for target in spec.get("truncated", [])}
    for stream in truncated.values():
        relax_period(host, stream, hs.ROUNDS)

    changed = []

    def special(stream, window, ready):
        if stream.stream in new_streams:
            # the window must tell the two copies apart
            carry = stream.feed.model.carry.copy()
            frame = stream.feed.decode(window, ready)
            old_class = classes[rewrite["class"]]
            plain = hs.engine_window(window, carry, old_class, stream.spec.get("seed", 0),
                                     stream.spec.get("solutions", 1), stream.spec.get("cap", 200),
                                     stream.feed.model.epoch, 0)
            before = he.decode(old_class.graph, old_class.params, plain)
            if (before.iterations != frame.result.iterations
                    or not np.array_equal(before.committed, frame.result.committed)):
                changed.append((stream.stream, window.wseq))
            return True
        if stream.stream not in truncated or window.wseq != 0:
            return False
        leglen = stream.code_class.params.leglen
        low, high = spec["stop_range"]
        counts = [n for n in range(low, high + 1) if n % leglen == 0]
        label = f"stream {stream.stream} window 0"
        result, decision, pairs = truncated_range(stream.feed, window, counts, label,
                                                  stop_state=True)
        window_frame(stream.feed, window, result, truncated=True, committed=decision)
        errors.append((hs.ERR_DEADLINE, stream.stream, window.wseq))
        extra.append(f"TRUNC_WINDOW {stream.stream} {window.wseq} " + " ".join(pairs))
        return True

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start, special)
    require_soft_matters(streams)
    if rewrite:
        if not changed:
            raise ScenarioError("the new copy changes no frame of the windows meant for it")
        first_new = min(ready for stream in streams if stream.stream in new_streams
                        for _, ready in stream.windows)
        if first_new < start + rewrite["new_ready_after"]:
            raise ScenarioError("a window on the new copy is ready before the commit can end")
        # The saved windows keep the old copy through the commit, and every
        # other stream of the class starts on the new copy, so the saved ones
        # are the only windows that can reference the copy that becomes the
        # shadow.
        held = set(rewrite["after_preempted"])
        others = {stream.stream for stream in streams
                  if stream.spec["class"] == cls} - held - new_streams
        if others:
            raise ScenarioError(f"streams {sorted(others)} of class {cls} may hold either copy "
                                "at the commit")
        host.lines.append("WAIT_PREEMPTED " + " ".join(str(s) for s in rewrite["after_preempted"]))
        for stream in held:
            tables.hold(stream, cls)
        tv.commit(host, tables, cls, 0)

    saves, moved = spec["expect_preempt"][:2]
    watched = spec["expect_preempt"][2:]
    extra.append(f"EXPECT_PREEMPT {saves} {moved} " + " ".join(str(s) for s in watched))
    for pair in spec["beside"]:
        extra.append("EXPECT_BESIDE " + " ".join(pair))
    for stream, after in spec.get("load_in_save", []):
        extra.append(f"EXPECT_LOAD_IN_SAVE {stream} {after}")

    end = run_end(streams, last)
    tail = Host()
    settle(tail, streams, lines, end)
    for stream in truncated.values():
        stream.spec["count_iterations"] = False
    final_reads(tail, streams)
    for stream in watched:
        tail.lines.append(f"READ_PREEMPTIONS {stream}")
    out, frames = finish(spec.get("title", "context path activities side by side"), host, lines,
                         tail, streams, errors, end, extra)
    summary = [f"{len(frames)} frames; iterations per stream " + ", ".join(
        f"{s.stream}: {[f.result.iterations for f in s.feed.frames]}" for s in streams)]
    return out, summary, frames


tv.SCENARIOS.update({
    "context_overlap": scenario_context_overlap,
})
