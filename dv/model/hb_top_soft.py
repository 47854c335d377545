"""Top-level scenarios of soft syndrome input: mixed modes, bad lengths, mode writes, loads."""

import numpy as np

import hb_engine as he
import hb_sched_model as sm
import hb_stream as hs
import hb_top_vectors as tv
from hb_top_context import SSTATUS_ACTIVE, carry_changes_frame, settle
from hb_top_faults import SETTLE_CYCLES, _status, beats_through
from hb_top_preempt import (ITERATION_MIN, SSTATUS_MASK, decode_result, final_reads, finish,
                            hard_window, input_mode, play, require_soft_matters, run_end, setup)
from hb_top_vectors import Host, ScenarioError

RETIRE_WAIT = 400
# the load allowance of the requirements, for four loads started together
LOAD_ALLOWANCE = 200


def bad_packet(stream, kind, seq, m):
    """A packet whose length disagrees with the stream's mode."""
    raw = np.zeros(m, dtype=np.uint8)
    if kind == "hard":
        return hs.round_packet(stream.stream, seq, raw, m)
    codes = np.full(m, 7, dtype=np.uint8)
    packet = hs.round_packet(stream.stream, seq, raw, m, codes=codes)
    if kind == "soft":
        return packet
    if kind == "short":
        # the last confidence beat is missing
        beats = packet.beats[:-1]
        return hs.Packet(beats, len(beats) - 1)
    raise ScenarioError(f"unknown bad packet kind {kind}")


def shape_packets(stream):
    """Drops and bad-length packets of a stream's spec, in place."""
    spec = stream.spec
    first = spec.get("first_seq", 0)
    packets = []
    bad = {}
    for entry in spec.get("bad_packets", []):
        bad.setdefault(entry["before_round"], []).append(entry["kind"])
    for r, packet in enumerate(stream.packets):
        for kind in bad.get(r, []):
            packets.append(bad_packet(stream, kind, (first + r) % hs.SEQ_MOD, stream.code_class.m))
        if r not in spec.get("drops", []):
            packets.append(packet)
    stream.packets = packets


def play_logged(streams, start):
    """As hb_top_preempt.play, with the log entries that packets raise kept."""
    events = []
    for stream in streams:
        for cycle, packet in stream.schedule(start):
            events.append((cycle, stream.stream, stream, packet))
    events.sort(key=lambda item: (item[0], item[1]))
    lines = []
    errors = []
    for cycle, _, stream, packet in events:
        lines.append(tv.packet_line(cycle, packet))
        found, windows = stream.feed.accept(packet, cycle, decode=False)
        errors += found
        for window in windows:
            ready = cycle + len(packet.beats)
            stream.windows.append((window, ready))
            stream.feed.decode(window, ready)
    return lines, events[-1][0], errors


def closing(spec, host, streams, lines, last, errors, extra=(), title=""):
    end = run_end(streams, last)
    tail = Host()
    settle(tail, streams, lines, end)
    final_reads(tail, streams)
    tail.read(tv.REG_INPUT_MODE, spec.get("final_mode", input_mode(streams)))
    out, frames = finish(spec.get("title", title), host, lines, tail, streams, errors, end,
                         list(extra))
    return out, frames


def summary_lines(streams, frames, errors):
    text = [f"{len(frames)} frames, {len(errors)} log entries"]
    for stream in streams:
        mode = "soft" if stream.spec.get("soft", False) else "hard"
        text.append(f"stream {stream.stream} class {stream.spec['class']} {mode}: iterations "
                    f"{[f.result.iterations for f in stream.feed.frames]}")
    return text


def reset_beat(streams, lines):
    """An input beat count that ends inside the confidence beats of a soft packet.

    The testbench sends the packets in file order, so the count runs over
    the PKT records. We take the first soft packet past the middle of the
    traffic and stop after two of its confidence beats.
    """
    soft = {s.stream: s.code_class.m for s in streams if s.spec.get("soft", False)}
    packets = [line.split() for line in lines if line.startswith("PKT ")]
    total = sum(int(fields[2]) for fields in packets)
    sent = 0
    for fields in packets:
        stream = int(fields[4].split(":")[0], 16)
        beats = int(fields[2])
        if sent >= total // 2 and stream in soft \
                and beats == 1 + hs.packet_beats(soft[stream], True):
            return sent + 1 + hs.beats_for(soft[stream]) + 2
        sent += beats
    raise ScenarioError("no soft packet in the second half of the traffic")


def scenario_soft_streams(spec):
    """Soft and hard streams side by side, with drops and bad-length packets.

    Every frame is the uninterrupted decode. With reset_probe, a soft
    packet for that stream is offered from the first cycle after the reset
    of the mid-traffic pass, whose reset comes inside the confidence beats
    of a soft packet. The reset clears INPUT_MODE, so the probe is too long
    for a hard stream and is logged as a bad length.
    """
    host, _, _, streams, _ = setup(spec)
    if "reset_probe" in spec:
        # the checked pass follows a reset, so the mode reads its reset value
        host.lines.insert(1, f"REG_R {tv.REG_INPUT_MODE:04X} 00000000 FFFFFFFF 0")
        host.accesses += 1
    for stream in streams:
        shape_packets(stream)
    start = host.latest() + SETTLE_CYCLES
    lines, last, errors = play_logged(streams, start)
    require_soft_matters(streams)
    for stream in streams:
        if stream.spec.get("at_cap"):
            its = [f.result.iterations for f in stream.feed.frames]
            if any(n != stream.spec["cap"] for n in its):
                raise ScenarioError(f"stream {stream.stream} must run every window to its cap, "
                                    f"iterations {its}")

    extra = []
    if "reset_probe" in spec:
        target = next(s for s in streams if s.stream == spec["reset_probe"])
        m = target.code_class.m
        codes = np.arange(m, dtype=np.uint8) % 16
        packet = hs.round_packet(target.stream, 0, np.zeros(m, dtype=np.uint8), m, codes=codes)
        beats = " ".join(f"{tdest:X}:{data:016X}" for tdest, data in packet.beats)
        extra.append(f"RESET_PROBE_PKT {len(packet.beats)} {packet.tlast} {beats}")
        extra.append(f"RESET_PROBE_ERR {hs.ERR_BAD_LENGTH} {target.stream} "
                     f"{len(packet.beats):04X}")
        extra.append(f"RESET_AT_BEAT {reset_beat(streams, lines)}")
    out, frames = closing(spec, host, streams, lines, last, errors, extra,
                          "soft and hard streams")
    return out, summary_lines(streams, frames, errors), frames


def scenario_soft_mode_switch(spec):
    """INPUT_MODE written while traffic runs: refused for an enabled stream, taken otherwise.

    While the switched stream's hard rounds come in, the host tries to make
    it soft and is refused (SLVERR, MODE_REFUSED, nothing changed, not even
    the bit of a disabled stream in the same write). A write that changes
    only a disabled stream's bit is taken. Once the hard window is
    committed, the host disables the stream, makes it soft and enables it
    again, and its new sequence is decoded as soft windows.
    """
    host, _, _, streams, by_id = setup(spec)
    target = by_id[spec["target"]]
    idle = spec["idle_stream"]
    if idle in by_id or target.spec.get("soft", False):
        raise ScenarioError("the target must be hard and the idle stream unused")
    mode = input_mode(streams)
    errors = []

    old_rounds = spec["old_rounds"]
    new_rounds = spec["new_rounds"]
    target.packets = target.packets[:old_rounds]
    start = host.latest() + SETTLE_CYCLES
    lines, last, found = play_logged(streams, start)
    errors += found
    old_frames = len(target.feed.frames)
    if old_frames == 0:
        raise ScenarioError("the old sequence must give a frame")

    # refused while the target's hard rounds come in
    host.lines.append(f"WAIT_BEATS {target.stream} "
                      f"{beats_through(target.packets, spec['refuse_after_round'])}")
    host.write(tv.REG_INPUT_MODE, mode ^ (1 << target.stream), tv.RESP_SLVERR)
    errors.append((hs.ERR_MODE_REFUSED, 0, tv.REG_INPUT_MODE))
    host.write(tv.REG_INPUT_MODE, mode ^ (1 << target.stream) ^ (1 << idle), tv.RESP_SLVERR)
    errors.append((hs.ERR_MODE_REFUSED, 0, tv.REG_INPUT_MODE))
    host.read(tv.REG_INPUT_MODE, mode)
    mode |= 1 << idle
    host.write(tv.REG_INPUT_MODE, mode)
    host.read(tv.REG_INPUT_MODE, mode)

    # the old window is committed before the disable
    (window, ready), frame = target.windows[-1], target.feed.frames[-1]
    wait = int(1.5 * sm.window_cycles(frame.result.iterations, frame.result.legs)) \
        + SETTLE_CYCLES
    host.lines.append(f"WAIT_BEATS {target.stream} "
                      f"{beats_through(target.packets, len(target.packets) - 1)}")
    host.wait(wait)
    host.write(tv.stream_reg(target.stream, tv.SREG_ENABLE), 0)
    host.wait(RETIRE_WAIT)
    mode |= 1 << target.stream
    host.write(tv.REG_INPUT_MODE, mode)
    host.read(tv.REG_INPUT_MODE, mode)
    target.feed.model.enable()
    target.feed.model.soft = True
    tv.enable_stream(host, target.stream, target.feed.model)

    # the new sequence, soft, well after the host is done
    soft_spec = dict(target.spec, soft=True)
    target.spec = soft_spec
    target.feed.spec = soft_spec
    raws = target.raws[old_rounds:old_rounds + new_rounds]
    if len(raws) != new_rounds:
        raise ScenarioError("the target needs rounds for its new sequence")
    rng = np.random.default_rng(spec.get("code_seed", 77))
    cycle = last + wait + RETIRE_WAIT + 20 * tv.HOST_ACCESS_MAX + spec["restart_after"]
    new_windows = []
    for r, raw in enumerate(raws):
        codes = rng.integers(0, 16, size=target.code_class.m, dtype=np.uint8)
        packet = hs.round_packet(target.stream, (spec["restart_seq"] + r) % hs.SEQ_MOD, raw,
                                 target.code_class.m, codes=codes)
        lines.append(tv.packet_line(cycle, packet))
        found, windows = target.feed.accept(packet, cycle, decode=False)
        errors += found
        for window in windows:
            target.feed.decode(window, cycle + len(packet.beats))
            new_windows.append(window)
        last = cycle
        cycle += target.spec["spacing"]
    if not new_windows:
        raise ScenarioError("the new sequence must give a frame")
    target.windows += [(w, 0) for w in new_windows]

    changed = []
    for window, frame in zip(new_windows, target.feed.frames[old_frames:]):
        win = hs.engine_window(hard_window(window), frame.carry_in, target.code_class,
                               soft_spec.get("seed", 0), soft_spec.get("solutions", 1),
                               soft_spec.get("cap", 200), target.feed.model.epoch, 0)
        hard = he.decode(target.code_class.graph, target.code_class.params, win)
        if not np.array_equal(hard.committed, frame.result.committed) \
                or hard.iterations != frame.result.iterations:
            changed.append(window.wseq)
    if not changed:
        raise ScenarioError("the new soft sequence decodes as it would on hard input")
    require_soft_matters([s for s in streams if s is not target])

    spec = dict(spec, final_mode=mode)
    out, frames = closing(spec, host, streams, lines, last, errors, (),
                          "INPUT_MODE writes with traffic")
    summary = summary_lines(streams, frames, errors)
    summary.append(f"stream {target.stream}: {old_frames} hard frames, then "
                   f"{len(target.feed.frames) - old_frames} soft frames, changed by the codes: "
                   f"{changed}")
    return out, summary, frames


def scenario_soft_four_loads(spec):
    """Four soft windows dispatched together as four blockers end, beside a burst of input.

    Four pinned hard windows hold the engines and end within a few cycles
    of each other, as in four_finish. The four soft windows become ready in
    the blockers' last leg, so no stop can land before the blockers end,
    and wait. When the engines free, the four are dispatched one after the
    other while the other soft streams send rounds back to back.
    """
    host, _, _, streams, by_id = setup(spec)
    blockers = [by_id[s] for s in spec["blockers"]]
    waiting = [by_id[s] for s in spec["waiting"]]
    burst = [by_id[s] for s in spec["burst"]]

    # blockers first, at their own offsets and spacing
    start = host.latest() + SETTLE_CYCLES
    ends = []
    for stream in blockers:
        cycles = stream.schedule(start)
        ready = cycles[hs.ROUNDS - 1][0] + len(stream.packets[hs.ROUNDS - 1].beats)
        cap = stream.spec["cap"]
        legs = -(-cap // stream.code_class.params.leglen)
        ends.append(ready + ITERATION_MIN * cap + sm.INIT_PASS_CYCLES * legs)
    done = max(ends)

    # the waiting windows' last rounds in the blockers' last leg
    before = spec["ready_before_done"]
    spacing = spec["waiting_spacing"]
    for index, stream in enumerate(waiting):
        last_cycle = done - before + index * spacing
        times = [last_cycle - (hs.ROUNDS - 1 - r) * stream.spec["spacing"]
                 for r in range(len(stream.packets))]
        stream.schedule = (lambda times, stream: lambda _: list(zip(times, stream.packets)))(
            times, stream)
    # the burst: every round of the burst streams back to back around the dispatches
    burst_start = done + spec["burst_from"]
    burst_cycles = []
    for stream in burst:
        if len(stream.packets) >= hs.ROUNDS:
            raise ScenarioError("a burst stream must not complete a window")
    for r in range(max(len(s.packets) for s in burst)):
        for stream in burst:
            if r < len(stream.packets):
                burst_cycles.append((stream, r))
    for stream in burst:
        times = [burst_start + i for i, (s, r) in enumerate(burst_cycles) if s is stream]
        stream.schedule = (lambda times, stream: lambda _: list(zip(times, stream.packets)))(
            times, stream)

    lines, last, errors = play_logged(streams, start)
    if errors:
        raise ScenarioError(f"unexpected log entries {errors}")
    for stream in blockers:
        frame = stream.feed.frames[0]
        if frame.result.iterations != stream.spec["cap"]:
            raise ScenarioError(f"blocker {stream.stream} must run to its cap")
    require_soft_matters(waiting)
    burst_beats = sum(len(p.beats) for s in burst for p in s.packets)
    extra = ["EXPECT_LOAD_RUN {} {} {} {}".format(
        spec["dispatch_span"], LOAD_ALLOWANCE, spec["beats_min"],
        " ".join(str(s.stream) for s in waiting))]
    out, frames = closing(spec, host, streams, lines, last, errors, extra,
                          "four soft loads together beside input")
    summary = summary_lines(blockers + waiting, frames, errors)
    summary.append(f"blockers planned to end by cycle {done}, windows "
                   f"ready from {done - before}, burst of {burst_beats} beats from "
                   f"{burst_start}")
    return out, summary, frames


def soft_sequence(target, first_seq, raws, codes, start, lines):
    """Soft rounds of a new epoch from a zero carry, decoded as they make windows ready."""
    target.feed.model.enable()
    cycle = start
    for r, (raw, code) in enumerate(zip(raws, codes)):
        packet = hs.round_packet(target.stream, (first_seq + r) % hs.SEQ_MOD, raw,
                                 target.code_class.m, codes=code)
        lines.append(tv.packet_line(cycle, packet))
        found, windows = target.feed.accept(packet, cycle, decode=False)
        if found:
            raise ScenarioError(f"stream {target.stream} new sequence: log entries {found}")
        for window in windows:
            ready = cycle + len(packet.beats)
            target.windows.append((window, ready))
            target.feed.decode(window, ready)
        cycle += target.spec["spacing"]
    return cycle


def leaked_carries(stream, window, spec):
    """Carries the old window could leave had its frame been committed.

    These are its uninterrupted decision, or the decision kept at each leg
    boundary of stop_range where it may have been stopped for its save.
    """
    cls = stream.code_class
    decisions = []
    if "stop_range" in spec:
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
    carries = []
    for decision in decisions:
        _, meas = hs.split_decision(decision, cls.n, cls.m)
        carries.append(meas[:, hs.COMMIT_ROUNDS - 1].astype(np.uint8))
    return carries


def scenario_soft_disable_in(spec):
    """A soft stream disabled while its window's codes are read from the code ring.

    The disable lands in the load of a new window beside another window's
    save, or in the restore of the stream's preempted window, while the
    context manager reads the window's codes. The window leaves no frame and
    no log entry, the counters do not count it, the stream is retired, and
    after the enable the new soft sequence decodes from a zero carry, which
    the old window's decision would change.
    """
    during = spec["during"]
    if during not in ("LOAD", "RESTORE"):
        raise ScenarioError(f"codes are read only in a load or a restore, not in {during}")
    host, _, _, streams, by_id = setup(spec)
    target = by_id[spec["target"]]
    if not target.spec.get("soft", False):
        raise ScenarioError("the target must be a soft stream")
    restart = spec["restart_rounds"]
    if len(target.packets) < hs.ROUNDS + restart:
        raise ScenarioError("the target needs the rounds of its new sequence")
    new_raws = target.raws[hs.ROUNDS:hs.ROUNDS + restart]
    new_codes = target.codes[hs.ROUNDS:hs.ROUNDS + restart]
    target.packets = target.packets[:hs.ROUNDS]
    leaked = []

    def special(stream, window, _):
        if stream is not target:
            return False
        if window.wseq != 0:
            raise ScenarioError("the old sequence must make exactly one window")
        leaked.extend(leaked_carries(stream, window, spec))
        return True

    start = host.latest() + SETTLE_CYCLES
    lines, last = play(streams, start, special)
    require_soft_matters([s for s in streams if s is not target])
    # the old window gives no frame
    target.windows = []
    epoch = target.feed.model.epoch
    end = soft_sequence(target, spec["restart_seq"], new_raws, new_codes,
                        start + spec["restart_after"], lines)
    if not target.feed.frames:
        raise ScenarioError("the new sequence must give a frame")
    require_soft_matters([target])
    first_window = target.windows[0][0]
    for carry in leaked:
        if not carry.any() or not carry_changes_frame(target, first_window, carry,
                                                      target.feed.frames[0]):
            raise ScenarioError("a carry the old window could leave would not change the "
                                "new epoch's first frame")

    disable = f"DISABLE_IN {during} {target.stream} {spec.get('disable_cycles', 0)}"
    # A new window's load always leaves at once, a restore only while it
    # still reads the context.
    if during == "LOAD" or spec.get("aborted", False):
        disable += " ABORTED"
    host.lines.append(disable)
    host.lines.append(f"EXPECT_CODES_AT_DISABLE {target.stream}")
    host.wait(RETIRE_WAIT)
    host.read(tv.stream_reg(target.stream, tv.SREG_STATUS), _status(0, 0, epoch),
              SSTATUS_MASK | SSTATUS_ACTIVE)
    host.write(tv.stream_reg(target.stream, tv.SREG_ENABLE), 1)
    host.read(tv.stream_reg(target.stream, tv.SREG_STATUS), _status(1, 0, epoch + 1),
              SSTATUS_MASK)

    end = max(run_end(streams, last), end + 3 * SETTLE_CYCLES,
              target.feed.end() + SETTLE_CYCLES)
    tail = Host()
    settle(tail, streams, lines, end)
    target.spec["count_iterations"] = False
    final_reads(tail, streams)
    tail.read(tv.REG_INPUT_MODE, input_mode(streams))
    extra = []
    if during == "RESTORE":
        extra.append(f"EXPECT_PREEMPT 1 0 {target.stream}")
    activity = "load beside a save" if during == "LOAD" else "restore"
    out, frames = finish(spec.get("title", f"soft stream disabled in its {activity}"), host,
                         lines, tail, streams, [], end, extra)
    summary = [f"stream {target.stream}: old soft window disabled during its {activity}, "
               f"{len(target.feed.frames)} frames of epoch {epoch + 1}, {len(frames)} frames "
               "in all, the old window's decision would change the first of them"]
    return out, summary, frames


tv.SCENARIOS.update({
    "soft_streams": scenario_soft_streams,
    "soft_mode_switch": scenario_soft_mode_switch,
    "soft_four_loads": scenario_soft_four_loads,
    "soft_disable_in": scenario_soft_disable_in,
})
