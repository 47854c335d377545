"""Top-level scenarios for counters, the error log and the late flag, each at an edge in time."""

import numpy as np

import hb_codes as hc
import hb_engine as he
import hb_formats as fmt
import hb_sched_model as sm
import hb_stream as hs
import hb_top_vectors as tv
from hb_top_faults import SETTLE_CYCLES, _setup
from hb_top_preempt import (LATE_BIT, TRUNC_BIT, Stream, running_counts, truncated_range,
                            window_frame)
from hb_top_vectors import Host, ScenarioError

IRQ_DEADLINE = 1 << 2
IRQ_ALL = 0x3F
SSTATUS_MASK = 0xFF03

# pops that empty the log between phases, more than it can hold
DRAIN_POPS = 20

COUNTER_NAMES = {
    tv.CREG_WINDOWS: "WINDOWS",
    tv.CREG_ITERATIONS: "ITERATIONS",
    tv.CREG_PREEMPTIONS: "PREEMPTIONS",
    tv.CREG_MISSES: "MISSES",
    tv.CREG_UNCONVERGED: "UNCONVERGED",
}


def counter_mask(stream):
    return 1 << stream


def drain_group(host):
    """ERRLOG pops in one group; their entries join the final comparison."""
    host.lines.append("AXIL_GROUP")
    host.lines += ["AXIL_POP"] * DRAIN_POPS
    host.lines.append("AXIL_END")
    host.cycles += DRAIN_POPS * tv.HOST_ACCESS_CYCLES
    host.accesses += DRAIN_POPS


def cut_windows(stream, errors, extra, counts):
    """A special() for play(): every window of the stream is cut at its deadline.

    The class is pinned, so every cut keeps the all-zero decision and the
    model gives the frame for each allowed iteration count.
    """
    def special(feed_stream, window, _):
        if feed_stream is not stream:
            return False
        label = f"stream {stream.stream} window {window.wseq}"
        result, decision, pairs = truncated_range(stream.feed, window, counts, label)
        if not result.unconverged:
            raise ScenarioError(f"{label}: a cut window of the pinned class must be unconverged")
        window_frame(stream.feed, window, result, truncated=True, committed=decision)
        errors.append((hs.ERR_DEADLINE, stream.stream, window.wseq))
        extra.append(f"TRUNC_WINDOW {stream.stream} {window.wseq} " + " ".join(pairs))
        return True
    return special


def cut_counts(spec, stream):
    """Iteration counts a cut can land on, widened below for an earlier truncation point."""
    counts = running_counts(stream.spec["period_register"], stream.code_class.params.leglen)
    low = max(1, counts[0] - spec.get("cut_margin", 0))
    return list(range(low, counts[-1] + 1))


def feed_packets(stream, start, special):
    """Packet lines of one stream from a start cycle, decoding windows as they become ready."""
    lines = []
    for cycle, packet in stream.schedule(start):
        lines.append(tv.packet_line(cycle, packet))
        found, windows = stream.feed.accept(packet, cycle, decode=False)
        if found:
            raise ScenarioError(f"stream {stream.stream}: unexpected log entries {found}")
        for window in windows:
            ready = cycle + len(packet.beats)
            stream.windows.append((window, ready))
            if special is None or not special(stream, window, ready):
                stream.feed.decode(window, ready)
    return lines


def closing(title, head, host, lines, tail, streams, errors, end, extra, irq):
    frames = [frame for stream in streams for frame in stream.feed.frames]
    tail.read(tv.REG_IRQ_STATUS, irq, tv.IRQ_CHECKED | IRQ_DEADLINE)
    out = [f"# {title}", "CHECK_TRUNC"] + head + list(extra)
    out += host.lines + lines + tail.lines
    out += [tv.frame_line(frame) for frame in frames]
    out += [tv.err_line(entry) for entry in errors]
    out.append(f"DONE_AFTER {end + SETTLE_CYCLES}")
    return out, frames


def scenario_counter_edges(spec):
    """Counter reads and clears swept across the cycle in which the counter increments.

    One stream runs a window to its cap of 200 iterations, and the host
    places reads and clears of ITERATIONS around its iteration ticks. A
    second stream has every window cut at its deadline, so WINDOWS, MISSES
    and UNCONVERGED all increment in the commit cycle, and the host places
    reads of each of them and clears around those commits.
    """
    host = Host()
    tables = tv.ClassTables()
    classes = _setup(spec, host, tables)
    offsets = spec["offsets"]
    tick_spec, commit_spec = spec["ticks"], spec["commits"]
    ticker = Stream(tick_spec, classes[tick_spec["class"]])
    committer = Stream(commit_spec, classes[commit_spec["class"]])
    streams = [ticker, committer]
    tv.configure_stream(host, ticker.stream, tick_spec, tv.MAX_PERIOD)
    tv.configure_stream(host, committer.stream, commit_spec, commit_spec["period_register"])
    for stream in streams:
        stream.feed.model.enable()
        tv.enable_stream(host, stream.stream, stream.feed.model)

    # ticker: one window that runs to its cap
    start = host.latest() + SETTLE_CYCLES
    lines = feed_packets(ticker, start, None)
    if len(ticker.feed.frames) != 1:
        raise ScenarioError("the ticking stream must make exactly one window ready")
    tick_frame = ticker.feed.frames[0]
    leglen = ticker.code_class.params.leglen
    if not tick_frame.result.unconverged or tick_frame.result.iterations != tick_spec["cap"]:
        raise ScenarioError("the ticking stream's window must run to its cap unconverged")
    if leglen < 6 or (len(offsets) + 2) * leglen > tick_frame.result.iterations:
        raise ScenarioError("the ticking window needs a leg of at least 6 iterations per offset")

    # Each offset takes one leg. An anchor clear between two ticks empties
    # ITERATIONS, a read meets the second tick after it and a clear the fourth.
    mask = counter_mask(ticker.stream)
    host.comment(f"ITERATIONS of stream {ticker.stream} around its iteration ticks")
    for leg, offset in enumerate(offsets, start=1):
        first = leg * leglen + 1
        host.lines.append(f"WAIT_TICK {ticker.stream} {first} {spec['anchor_delay']}")
        host.write(tv.REG_COUNTER_CLEAR, mask)
        host.lines.append(f"EDGE READ ITERATIONS {ticker.stream} TICK {first + 2} {offset} 1 2")
        host.lines.append(f"EDGE CLEAR ITERATIONS {ticker.stream} TICK {first + 4} {offset} 1 0")
    last_anchor = (len(offsets) + 1) * leglen + 1
    host.lines.append(f"WAIT_TICK {ticker.stream} {last_anchor} {spec['anchor_delay']}")
    host.write(tv.REG_COUNTER_CLEAR, mask)
    host.lines.append(f"WAIT_ENGINE DONE {ticker.stream} 0 {SETTLE_CYCLES}")

    # committer: rounds start once the ticking window has surely ended
    tick_ready = ticker.windows[0][1]
    tick_end = tick_ready + int(1.5 * sm.window_cycles(tick_frame.result.iterations,
                                                       tick_frame.result.legs))
    errors = []
    extra = []
    counts = cut_counts(spec, committer)
    lines += feed_packets(committer, tick_end + SETTLE_CYCLES,
                          cut_windows(committer, errors, extra, counts))
    frames = committer.feed.frames
    phases = [tv.CREG_WINDOWS, tv.CREG_MISSES, tv.CREG_UNCONVERGED]
    needed = (len(phases) + 1) * len(offsets) + 1
    if len(frames) != needed:
        raise ScenarioError(f"the committing stream makes {len(frames)} windows ready, "
                            f"{needed} needed")
    spacing = committer.spec["spacing"]
    deadline = 4 * committer.spec["period_register"]
    if 4 * spacing < deadline + sm.LOAD_CYCLES + 2 * sm.FINAL_CYCLES + SETTLE_CYCLES // 4:
        raise ScenarioError("a committing window must end before the next one is ready")

    # Every commit adds one to WINDOWS, MISSES and UNCONVERGED, because every
    # window is cut and unconverged. Reads first, then clears, each clear
    # followed by reads of every counter of the stream.
    name = committer.stream
    mask = counter_mask(name)
    host.comment(f"WINDOWS, MISSES and UNCONVERGED of stream {name} around its commits")
    wseq = 0
    for counter in phases:
        for offset in offsets:
            before = sum(1 for f in frames[:wseq] if counted(f, counter))
            after = before + int(counted(frames[wseq], counter))
            if after == before:
                raise ScenarioError(f"window {wseq} does not count in {COUNTER_NAMES[counter]}")
            host.lines.append(f"EDGE READ {COUNTER_NAMES[counter]} {name} COMMIT {wseq} {offset} "
                              f"{before:X} {after:X}")
            wseq += 1
        drain_group(host)
    for offset in offsets:
        frame = frames[wseq]
        also = " ".join(f"{COUNTER_NAMES[c]} {int(counted(frame, c)):X} 0"
                        for c in (tv.CREG_MISSES, tv.CREG_UNCONVERGED))
        # the window's last tick comes a whole final scan before its commit
        host.lines.append(f"EDGE CLEAR WINDOWS {name} COMMIT {wseq} {offset} 1 0 {also} "
                          f"ITERATIONS 0 0")
        wseq += 1
        if wseq % 6 == 0:
            drain_group(host)
    # an anchor clear between the last placed commit and the final window's
    host.wait(SETTLE_CYCLES // 4)
    host.write(tv.REG_COUNTER_CLEAR, mask)
    drain_group(host)

    # the host's own waits follow the traffic, so the closing reads wait for
    # the last window's engine rather than for a cycle count
    end = committer.windows[-1][1] + deadline + 3 * SETTLE_CYCLES
    tail = Host()
    tail.lines.append(f"WAIT_ENGINE DONE {name} {frames[-1].wseq} {SETTLE_CYCLES}")
    tail.read(tv.count_reg(ticker.stream, tv.CREG_WINDOWS), 1)
    tail.read(tv.count_reg(ticker.stream, tv.CREG_ITERATIONS),
              tick_frame.result.iterations - last_anchor)
    tail.read(tv.count_reg(ticker.stream, tv.CREG_UNCONVERGED), 1)
    tail.read(tv.count_reg(ticker.stream, tv.CREG_MISSES), 0)
    last = frames[-1]
    for counter in phases:
        tail.read(tv.count_reg(name, counter), int(counted(last, counter)))
    tail.read(tv.count_reg(name, tv.CREG_PREEMPTIONS), 0)
    tail.read(tv.count_reg(ticker.stream, tv.CREG_PREEMPTIONS), 0)
    for stream in streams:
        tail.read(tv.stream_reg(stream.stream, tv.SREG_STATUS), 1 | (stream.feed.model.epoch << 8),
                  SSTATUS_MASK)
    irq = tv.IRQ_ERROR | IRQ_DEADLINE | tv.IRQ_UNCONV
    out, all_frames = closing(spec.get("title", "counter edges"), [], host, lines, tail, streams,
                              errors, end, extra, irq)
    summary = [f"offsets {offsets}: ITERATIONS of stream {ticker.stream} over "
               f"{len(offsets)} legs, {len(frames)} cut windows of stream {name} "
               f"({counts[0]} to {counts[-1]} iterations)"]
    return out, summary, all_frames


def counted(frame, counter):
    """Whether a commit of this frame adds one to the counter."""
    header = frame.beats[0]
    if counter == tv.CREG_WINDOWS:
        return True
    if counter == tv.CREG_UNCONVERGED:
        return bool(frame.result.unconverged)
    if counter == tv.CREG_MISSES:
        return bool((header >> TRUNC_BIT) & 1 or (header >> LATE_BIT) & 1)
    raise ScenarioError(f"counter {counter:#x} is not counted at a commit")


def burst_packet(stream):
    """A header beat with TLAST, so always a length fault."""
    header = stream & 0xF
    return hs.Packet([(stream, header)], 0)


def scenario_errors_same_cycle(spec):
    """Input packet faults around two other errors: a cut window's DEADLINE and a host BAD_VALUE.

    A burst of one-beat packets, each a length fault, runs through the
    commit of a window cut at its deadline, so the ingest and the commit
    unit raise errors in one cycle. A second burst runs while the host
    writes an out-of-range weight.
    """
    host = Host()
    tables = tv.ClassTables()
    classes = _setup(spec, host, tables)
    cut_spec = spec["cut"]
    cut = Stream(cut_spec, classes[cut_spec["class"]])
    tv.configure_stream(host, cut.stream, cut_spec, cut_spec["period_register"])
    cut.feed.model.enable()
    tv.enable_stream(host, cut.stream, cut.feed.model)

    # the burst's stream stays disabled, on a class with a valid copy
    burst_spec = spec["burst"]
    burst_stream = burst_spec["stream"]
    burst_class = classes[burst_spec["class"]]
    host.write(tv.stream_reg(burst_stream, tv.SREG_CLASS), burst_spec["class"])
    burst_model = hs.StreamModel(burst_stream, burst_class.m)
    host.write(tv.REG_IRQ_ENABLE, IRQ_ALL)

    errors = []
    extra = []
    counts = cut_counts(spec, cut)
    start = host.latest() + SETTLE_CYCLES
    lines = feed_packets(cut, start, cut_windows(cut, errors, extra, counts))
    if len(cut.feed.frames) != 1:
        raise ScenarioError("the cut stream must make exactly one window ready")

    # first burst: from a fixed delay after the cut window's engine is done
    count = burst_spec["count"]
    packet = burst_packet(burst_stream)
    burst_errors = []
    for _ in range(count):
        found = burst_model.accept(packet)
        if [code for code, _, _ in found] != [hs.ERR_BAD_LENGTH]:
            raise ScenarioError(f"a one-beat packet must be a length fault, not {found}")
        burst_errors += found
    beats = " ".join(f"{tdest:X}:{data:016X}" for tdest, data in packet.beats)
    for _ in range(count):
        lines.append(f"PKT_AFTER_DONE {cut.stream} 0 {burst_spec['delay']} {len(packet.beats)} "
                     f"{packet.tlast} {beats}")
    errors += burst_errors

    # Host: once the window is committed, both causes must be pending. Then
    # the log is emptied and the causes cleared for the second pair.
    host.lines.append(f"WAIT_ENGINE DONE {cut.stream} 0 {SETTLE_CYCLES // 2}")
    both = tv.IRQ_ERROR | IRQ_DEADLINE | tv.IRQ_UNCONV
    host.read(tv.REG_IRQ_STATUS, both, IRQ_ALL)
    drain_group(host)
    host.write(tv.REG_IRQ_STATUS, IRQ_ALL)
    host.read(tv.REG_IRQ_STATUS, 0, IRQ_ALL)

    # second burst at a fixed cycle, with the host's refused write inside it
    ready = cut.windows[0][1]
    second = ready + 4 * cut_spec["period_register"] + spec["second_after"]
    for _ in range(count):
        lines.append(tv.packet_line(second, packet))
        errors += burst_model.accept(packet)
    host.lines.append(f"WAIT_BEATS {burst_stream} {count + burst_spec['host_after_beats']}")
    weight_reg = tv.stream_reg(burst_stream, tv.SREG_WEIGHT)
    host.write(weight_reg, 0, tv.RESP_SLVERR)
    errors.append((hs.ERR_BAD_VALUE, burst_stream, weight_reg))
    host.wait(SETTLE_CYCLES // 4)
    host.read(tv.REG_IRQ_STATUS, tv.IRQ_ERROR, IRQ_ALL)
    host.read(tv.REG_DROPPED, 2 * count)

    if len(burst_errors) + 1 > tv.MAX_LOG or count + 1 > tv.MAX_LOG:
        raise ScenarioError("a burst and its partner must fit in the log")
    end = second + 3 * SETTLE_CYCLES
    tail = Host()
    tail.wait(end - start)
    frame = cut.feed.frames[0]
    tail.read(tv.count_reg(cut.stream, tv.CREG_WINDOWS), 1)
    tail.read(tv.count_reg(cut.stream, tv.CREG_MISSES), 1)
    tail.read(tv.count_reg(cut.stream, tv.CREG_UNCONVERGED), int(frame.result.unconverged))
    tail.read(tv.stream_reg(burst_stream, tv.SREG_WEIGHT), 1, 0xF)
    head = [f"EXPECT_ERRORS_MEET {spec['meets']}"]
    out, frames = closing(spec.get("title", "errors in one cycle"), head, host, lines, tail, [cut],
                          errors, end, extra, tv.IRQ_ERROR)
    summary = [f"stream {cut.stream} window 0 cut at {counts[0]} to {counts[-1]} iterations, "
               f"two bursts of {count} length faults on stream {burst_stream}"]
    return out, summary, frames


def guard_constant(name):
    """A constant of the deadline guard, which the scheduler model reads from the RTL defines."""
    if not hasattr(sm, name):
        raise ScenarioError(f"the scheduler model has no {name}, so the deadline guard this "
                            "scenario needs is not specified yet")
    return getattr(sm, name)


def scenario_late_backpressure(spec):
    """The consumer holds a finished window past its deadline, and a cut window ends on time.

    The held stream's windows fill their lane's output bank while the
    consumer takes nothing, so the next finished window waits in its engine
    until its deadline has passed. It is committed late once the consumer
    goes on, with the late flag and not the truncated one. Before that, a
    pinned window of another stream is cut by the deadline guard and
    committed by its deadline, with the truncated flag and not the late one.
    Both count in MISSES and log DEADLINE.
    """
    host = Host()
    tables = tv.ClassTables()
    classes = _setup(spec, host, tables)
    cut_spec, held_spec = spec["cut"], spec["held"]
    cut = Stream(cut_spec, classes[cut_spec["class"]])
    held = Stream(held_spec, classes[held_spec["class"]])
    streams = [cut, held]
    for stream in streams:
        tv.configure_stream(host, stream.stream, stream.spec, stream.spec["period_register"])
    for stream in streams:
        stream.feed.model.enable()
        tv.enable_stream(host, stream.stream, stream.feed.model)

    # the cut window first, with the consumer free
    errors = []
    extra = []
    counts = cut_counts(spec, cut)
    start = host.latest() + SETTLE_CYCLES
    lines = feed_packets(cut, start, cut_windows(cut, errors, extra, counts))
    if len(cut.feed.frames) != 1:
        raise ScenarioError("the cut stream must make exactly one window ready")
    cut_ready = cut.windows[0][1]
    cut_deadline = cut_ready + 4 * cut_spec["period_register"]

    # then the held stream, whose last window waits behind the full bank
    hold_index = spec["held_window"]
    hold_cycles = spec["hold_cycles"]
    held_period = 4 * held_spec["period_register"]

    def special(stream, window, ready):
        if stream is not held:
            return False
        frame = stream.feed.decode(window, ready)
        if window.wseq == hold_index:
            frame.beats[0] |= 1 << LATE_BIT
            errors.append((hs.ERR_DEADLINE, stream.stream, window.wseq))
            cost = sm.window_cycles(frame.result.iterations, frame.result.legs)
            if cost + hold_cycles < held_period + SETTLE_CYCLES:
                raise ScenarioError("the hold must last well past the held window's deadline")
        elif sm.window_cycles(frame.result.iterations, frame.result.legs) * 2 > held_period:
            raise ScenarioError(f"window {window.wseq} of the held stream may not end on time")
        return True

    held_start = cut_deadline + SETTLE_CYCLES
    lines += feed_packets(held, held_start, special)
    if len(held.feed.frames) != hold_index + 1:
        raise ScenarioError(f"the held stream must end with window {hold_index}")

    host.lines.append(f"WAIT_ENGINE DONE {cut.stream} 0 {SETTLE_CYCLES // 4}")
    host.lines.append("CONSUMER_HOLD")
    host.lines.append(f"WAIT_HELD {held.stream} {hold_cycles}")
    host.lines.append("CONSUMER_GO")

    end = held.windows[-1][1] + held_period + hold_cycles + 3 * SETTLE_CYCLES
    tail = Host()
    tail.wait(end - start)
    for stream in streams:
        frames = stream.feed.frames
        tail.read(tv.count_reg(stream.stream, tv.CREG_WINDOWS), len(frames))
        tail.read(tv.count_reg(stream.stream, tv.CREG_MISSES),
                  sum(int(counted(f, tv.CREG_MISSES)) for f in frames))
        tail.read(tv.count_reg(stream.stream, tv.CREG_UNCONVERGED),
                  sum(int(f.result.unconverged) for f in frames))
    tail.read(tv.count_reg(held.stream, tv.CREG_ITERATIONS),
              sum(f.result.iterations for f in held.feed.frames))
    tail.read(tv.REG_ERRLOG_LEVEL, len(errors), 0x11F)
    irq = tv.IRQ_ERROR | IRQ_DEADLINE | tv.IRQ_UNCONV
    head = ["CHECK_LATE", "CHECK_DEADLINES"]
    out, frames = closing(spec.get("title", "late by backpressure"), head, host, lines, tail,
                          streams, errors, end, extra, irq)
    summary = [f"stream {cut.stream} window 0 cut at {counts[0]} to {counts[-1]} iterations and "
               f"due at {cut_deadline}; stream {held.stream} window {hold_index} held "
               f"{hold_cycles} cycles in its engine"]
    return out, summary, frames


def scenario_guard_too_late(spec):
    """A window made ready too close to its deadline for a load, an initial pass and an iteration.

    The deadline guard commits it without an engine, as a window never
    dispatched, by its deadline: zero correction, unconverged, no
    iterations, and its events folded into the next window's carry. No
    engine time is charged, so ITERATIONS counts only the next window.
    """
    # With no other window on the commit lane, the loading truncation point
    # is the larger guard before the deadline, and the dispatch limit comes
    # DISPATCH_CUT cycles ahead of it.
    loading_guard = max(guard_constant("GUARD_RUN"),
                        guard_constant("GUARD_LANE") + guard_constant("GUARD_ABORT"))
    cut_limit = loading_guard + guard_constant("DISPATCH_CUT")
    lane_guard = guard_constant("GUARD_LANE")
    host = Host()
    tables = tv.ClassTables()
    classes = _setup(spec, host, tables)
    sspec = spec["stream"]
    stream = Stream(sspec, classes[sspec["class"]])
    tv.configure_stream(host, stream.stream, sspec, sspec["period_register"])
    stream.feed.model.enable()
    tv.enable_stream(host, stream.stream, stream.feed.model)
    budget = 4 * sspec["period_register"]
    if budget >= cut_limit:
        raise ScenarioError(f"a deadline {budget} cycles after ready leaves time for an "
                            f"iteration (limit {cut_limit})")
    if budget <= lane_guard:
        raise ScenarioError("the window's point on the commit lane would come before it is "
                            "ready")

    late_wseq = spec["late_window"]
    errors = []

    def special(feed_stream, window, ready):
        if window.wseq != late_wseq:
            return False
        feed = feed_stream.feed
        zero = np.zeros((hs.hc.VAR_CYCLES, hs.hc.POSITIONS, hs.ROUNDS), dtype=bool)
        result = he.Result(0, 0, 0, True, False, zero, True)
        folded = feed.model.carry ^ np.bitwise_xor.reduce(window.events[:, :hs.COMMIT_ROUNDS],
                                                          axis=1)
        frame = window_frame(feed, window, result, truncated=True)
        frame.folds_events = True
        feed.model.carry = folded.astype(np.uint8)
        errors.append((hs.ERR_DEADLINE, feed_stream.stream, window.wseq))
        return True

    # The host lifts the period between the late window's ready time and the
    # next window's, so that the next one runs.
    start = host.latest() + SETTLE_CYCLES
    lines = feed_packets(stream, start, special)
    if len(stream.feed.frames) != late_wseq + 2:
        raise ScenarioError("the stream must have one window after the late one")
    # one round past the late window, so the write surely comes after its ready time
    packets_before = hs.ROUNDS + hs.COMMIT_ROUNDS * late_wseq + 1
    host.lines.append(f"WAIT_BEATS {stream.stream} "
                      f"{sum(len(p.beats) for p in stream.packets[:packets_before])}")
    host.write(tv.stream_reg(stream.stream, tv.SREG_PERIOD), tv.MAX_PERIOD)
    after = stream.feed.frames[late_wseq + 1]
    if after.result.iterations == 0:
        raise ScenarioError("the window after the late one must run iterations")

    end = stream.windows[-1][1] + sm.window_cycles(after.result.iterations,
                                                   after.result.legs) + 3 * SETTLE_CYCLES
    tail = Host()
    tail.wait(end - start)
    frames = stream.feed.frames
    tail.read(tv.count_reg(stream.stream, tv.CREG_WINDOWS), len(frames))
    tail.read(tv.count_reg(stream.stream, tv.CREG_ITERATIONS),
              sum(f.result.iterations for f in frames))
    tail.read(tv.count_reg(stream.stream, tv.CREG_MISSES), 1)
    tail.read(tv.count_reg(stream.stream, tv.CREG_UNCONVERGED),
              sum(int(f.result.unconverged) for f in frames))
    tail.read(tv.REG_ERRLOG_LEVEL, len(errors), 0x11F)
    irq = tv.IRQ_ERROR | IRQ_DEADLINE | tv.IRQ_UNCONV
    head = ["CHECK_LATE", "CHECK_DEADLINES", f"NEVER_STARTED {stream.stream} {late_wseq}"]
    out, frames = closing(spec.get("title", "too late for an iteration"), head, host, lines,
                          tail, [stream], errors, end, [], irq)
    summary = [f"stream {stream.stream} window {late_wseq} due {budget} cycles after ready, "
               f"below the dispatch limit of {cut_limit}"]
    return out, summary, frames


# A full iteration takes 69 cycles, so a window at its cap cannot end sooner
# than this after dispatch.
MIN_ITERATION_CYCLES = 69
ERRLOG_VALID = 1 << 31


def errlog_word(entry):
    code, stream, detail = entry
    return ERRLOG_VALID | (code << 24) | (stream << 16) | (detail & 0xFFFF)


def mode_write(host, mode, value, enabled, errors, pop=False):
    """An INPUT_MODE write with the model's response, then a read-back.

    With pop the refusal's log entry is read at once from ERRLOG, so it is
    checked in order; otherwise it joins the final comparison.
    """
    resp, error = mode.write(value, enabled)
    host.write(tv.REG_INPUT_MODE, value, resp)
    if error is not None:
        if pop:
            host.read(tv.REG_ERRLOG, errlog_word(error))
        else:
            errors.append(error)
    host.read(tv.REG_INPUT_MODE, mode.bits)
    return resp


def scenario_soft_registers(spec):
    """INPUT_MODE and the SOFT_PRIOR tables: reset values, read-back and every refusal.

    With every stream disabled, INPUT_MODE takes any 16-bit value and
    refuses bits above 15. The soft table of class c is written into both
    copies in turn, so that each commit shows the other copy's table, and
    values that are NaN, negative or above 1.0 are refused. Then a soft
    stream and later a hard stream are enabled: a mode write that flips an
    enabled stream's bit, set or clear, is refused and changes no bit, one
    that flips only bits of disabled streams is taken. Last, the
    stream's window holds the shadow copy after a commit, and SOFT_PRIOR
    writes into it are refused as COPY_BUSY until the window is committed.
    """
    host = Host()
    tables = tv.ClassTables()
    mode = tv.InputMode()
    errors = []
    cspec = spec["class_spec"]
    cls = cspec["class"]
    holder_spec = spec["holder"]
    holder_bit = 1 << holder_spec["stream"]

    host.read(tv.REG_ID, tv.ID_VALUE)
    host.comment("reset values")
    host.read(tv.REG_INPUT_MODE, 0)
    for reset_cls in range(4):
        for entry in range(tv.SOFT_ENTRIES):
            host.read(tv.soft_prior_reg(reset_cls, entry), fmt.PRIOR_ZERO)

    host.comment("INPUT_MODE with every stream disabled")
    for value in spec["mode_values"]:
        mode_write(host, mode, value, 0, errors, pop=True)
    for value in spec["mode_out_of_range"]:
        mode_write(host, mode, value, 0, errors, pop=True)

    host.comment(f"soft table of class {cls}, copy by copy")
    tv.write_soft_priors(host, tables, cls, spec["soft_first"], errors)
    for value in spec["soft_invalid"]:
        entry = spec["invalid_entry"]
        resp, error = tables.soft_write(cls, entry, tv.prior_bits(value))
        if resp != tv.RESP_SLVERR:
            raise ScenarioError(f"soft prior {value} must be refused")
        host.write(tv.soft_prior_reg(cls, entry), tv.prior_bits(value), resp)
        host.read(tv.REG_ERRLOG, errlog_word(error))
        host.read(tv.soft_prior_reg(cls, entry), tables.soft_table(cls, shadow=True)[entry], 0x1FF)
    first = tv.program_class(host, tables, cls, cspec)
    for entry, prior in enumerate(tables.soft_table(cls, shadow=True)):
        host.read(tv.soft_prior_reg(cls, entry), prior, 0x1FF)
    tv.write_soft_priors(host, tables, cls, spec["soft_second"], errors)
    tv.program_class(host, tables, cls, cspec)
    if tables.soft_table(cls, shadow=True) == tables.soft_table(cls):
        raise ScenarioError("the two copies must hold different soft tables")
    for entry, prior in enumerate(tables.soft_table(cls, shadow=True)):
        host.read(tv.soft_prior_reg(cls, entry), prior, 0x1FF)
    if errors:
        raise ScenarioError(f"unexpected refusals {errors}")

    # A soft stream enabled with no rounds: clearing its bit is refused too.
    soft_stream = spec["soft_stream"]
    soft_bit = 1 << soft_stream
    if soft_stream == holder_spec["stream"]:
        raise ScenarioError("the soft stream and the holding stream must differ")
    host.comment(f"INPUT_MODE with soft stream {soft_stream} enabled")
    mode_write(host, mode, soft_bit, 0, errors, pop=True)
    host.write(tv.stream_reg(soft_stream, tv.SREG_CLASS), cls)
    host.write(tv.stream_reg(soft_stream, tv.SREG_ENABLE), 1)
    host.read(tv.stream_reg(soft_stream, tv.SREG_STATUS), 1 | (1 << 8), 0xFF03)
    for value in (0, 0xFFFF & ~soft_bit, 0xFFFF, soft_bit):
        mode_write(host, mode, value, soft_bit, errors, pop=True)
    host.write(tv.stream_reg(soft_stream, tv.SREG_ENABLE), 0)
    mode_write(host, mode, 0, 0, errors, pop=True)
    if errors:
        raise ScenarioError(f"unexpected log entries {errors}")

    # the holding stream stays a hard stream, because it carries rounds
    holder = tv.StreamPlan(holder_spec["stream"], holder_spec, first).play()
    if len(holder.frames) != 1 or not holder.frames[0].result.unconverged:
        raise ScenarioError("the holding stream must have one window that runs to its cap")
    tv.configure_stream(host, holder.stream, holder_spec, tv.MAX_PERIOD)
    tv.enable_stream(host, holder.stream, holder.model)
    host.comment(f"INPUT_MODE with stream {holder.stream} enabled")
    if mode.bits & holder_bit:
        raise ScenarioError("the holding stream must be hard when it is enabled")
    for value in (mode.bits | holder_bit, 0xFFFF, 0xFFFF & ~holder_bit, 0):
        mode_write(host, mode, value, holder_bit, errors, pop=True)

    # Times count from the start of the rounds, which is also where the
    # records below start.
    period, jitter = holder_spec["period"], holder_spec["jitter"]
    last_round = hs.ROUNDS - 1
    ready_min = last_round * (period - jitter)
    ready_max = jitter + last_round * (period + jitter) + 100
    result = holder.frames[0].result
    end_min = ready_min + MIN_ITERATION_CYCLES * result.iterations
    end_max = ready_max + int(1.5 * sm.window_cycles(result.iterations, result.legs))

    # A commit with nothing rewritten makes the holder's copy the shadow.
    after = Host()
    after.wait(ready_max + sm.LOAD_CYCLES + SETTLE_CYCLES)
    tables.hold(holder.stream, cls)
    tv.commit(after, tables, cls, hc.COMMIT_OK)
    if not tables.shadow_referenced(cls):
        raise ScenarioError("the holder's copy must be the shadow copy after the commit")
    after.comment("SOFT_PRIOR writes into the referenced shadow copy")
    busy_values = spec["soft_busy"]
    tv.write_soft_priors(after, tables, cls, busy_values, errors)
    mode_write(after, mode, holder_bit, holder_bit, errors)
    refused_by = after.latest()
    if refused_by + SETTLE_CYCLES >= end_min:
        raise ScenarioError("the refused writes may come after the holding window ends")

    # once the window is committed the copy takes writes again, and once
    # the stream is disabled so does its mode bit
    after.wait(max(0, end_max + SETTLE_CYCLES - after.earliest()))
    tables.release(holder.stream)
    after.read(tv.REG_CLASS_STATUS + 4 * cls, tables.status(cls, hc.COMMIT_OK), 0x1F7)
    tv.write_soft_priors(after, tables, cls, busy_values, errors)
    after.write(tv.stream_reg(holder.stream, tv.SREG_ENABLE), 0)
    mode_write(after, mode, holder_bit, 0, errors)
    mode_write(after, mode, 0, 0, errors)
    tv.final_reads(after, [holder], errors, tv.irq_expected(errors, holder.frames))

    lines = [f"# {spec.get('title', 'soft registers')}"] + host.lines
    lines.append(f"TIMING {holder.stream} {period} {jitter}")
    lines += holder.round_lines()
    lines += after.lines
    lines += [tv.frame_line(frame) for frame in holder.frames]
    lines += [tv.err_line(entry) for entry in errors]
    lines.append(f"DONE_AFTER {host.cycles + after.cycles + SETTLE_CYCLES}")
    busy = sum(1 for code, _, _ in errors if code == hs.ERR_COPY_BUSY)
    summary = [f"{busy} SOFT_PRIOR writes refused as COPY_BUSY by cycle {refused_by} of the "
               f"rounds, holder window of {result.iterations} iterations ends after {end_min}"]
    return lines, summary, holder.frames


tv.SCENARIOS.update({
    "counter_edges": scenario_counter_edges,
    "errors_same_cycle": scenario_errors_same_cycle,
    "late_backpressure": scenario_late_backpressure,
    "guard_too_late": scenario_guard_too_late,
    "soft_registers": scenario_soft_registers,
})
