"""Directed top-level scenarios for disables, aborts, late windows and refused host accesses."""

import numpy as np

import hb_sched_model as sm
import hb_stream as hs
import hb_top_share as ts
import hb_top_vectors as tv
from hb_top_vectors import Host, ScenarioError

SETTLE_CYCLES = 2000
WINDOW_MARGIN = 1.5
SSTATUS_MASK = 0xFF03
SSTATUS_ENABLED = 0x1
SSTATUS_HALTED = 0x2
IRQ_DEADLINE = 1 << 2
LATE_BIT = 50
# the quickest load: events, window and class words at one word a cycle
LOAD_MIN = 30


def stalled_packet_line(cycle, packet, stalls):
    """PKT record with STALL tokens; stalls maps a beat index to the idle cycles before it."""
    tokens = []
    for index, (tdest, data) in enumerate(packet.beats):
        if stalls.get(index):
            tokens.append(f"STALL {stalls[index]}")
        tokens.append(f"{tdest:X}:{data:016X}")
    return f"PKT {cycle} {len(packet.beats)} {packet.tlast} " + " ".join(tokens)


def beats_through(packets, last):
    """Beats of the first last + 1 packets, as the testbench counts them per stream."""
    return sum(len(packet.beats) for packet in packets[:last + 1])


class StreamFeed:
    """One stream's packets through the model, with the frames and log entries they give."""

    def __init__(self, stream, spec, code_class):
        self.stream = stream
        self.spec = spec
        self.code_class = code_class
        self.model = hs.StreamModel(stream, code_class.m, soft=spec.get("soft", False))
        self.frames = []
        self.errors = []
        self.ends = []

    def accept(self, packet, cycle, decode=True):
        found = self.model.accept(packet)
        self.errors += found
        windows = self.model.ready_windows()
        if decode:
            for window in windows:
                self.decode(window, cycle + len(packet.beats))
        return found, windows

    def decode(self, window, ready):
        frame = hs.decode_window(self.model, window, self.code_class, self.spec.get("seed", 0),
                                 self.spec.get("solutions", 1), self.spec.get("cap", 200), 0)
        tv.verify_frame(frame, self.code_class)
        self.frames.append(frame)
        cost = sm.window_cycles(frame.result.iterations, frame.result.legs)
        self.ends.append(ready + int(WINDOW_MARGIN * cost))
        return frame

    def end(self):
        return max(self.ends, default=0)


def noise_raws(code_class, spec, rounds):
    run = hs.StreamRun(0, code_class, rounds, spec.get("p", 0.0), spec.get("q", spec.get("p", 0.0)),
                       spec.get("noise_seed", 1)).generate()
    return run.raws


def _setup(spec, host, tables):
    host.read(tv.REG_ID, tv.ID_VALUE)
    return {c["class"]: tv.program_class(host, tables, c["class"], c) for c in spec["classes"]}


def _status(enabled, halted, epoch):
    return (int(enabled) * SSTATUS_ENABLED) | (int(halted) * SSTATUS_HALTED) | (epoch << 8)


def _finish(title, host, lines, tail, feeds, errors, end, extra_irq=0, irq_mask=tv.IRQ_CHECKED):
    frames = [frame for feed in feeds for frame in feed.frames]
    if len(errors) > tv.MAX_LOG:
        raise ScenarioError("more log entries than the log holds")
    tail.read(tv.REG_ERRLOG_LEVEL, len(errors), 0x11F)
    tail.read(tv.REG_IRQ_STATUS, tv.irq_expected(errors, frames) | extra_irq, irq_mask)
    out = [f"# {title}"] + host.lines + lines + tail.lines
    out += [tv.frame_line(frame) for frame in frames]
    out += [tv.err_line(entry) for entry in errors]
    out.append(f"DONE_AFTER {end + tail.cycles + SETTLE_CYCLES}")
    return out, frames


def scenario_disable_midpacket(spec):
    """Disable and re-enable while a packet of the stream waits between two beats."""
    host = Host()
    tables = tv.ClassTables()
    classes = _setup(spec, host, tables)
    sspec = spec["stream"]
    stream = sspec["stream"]
    code_class = classes[sspec["class"]]
    feed = StreamFeed(stream, sspec, code_class)
    tv.configure_stream(host, stream, sspec, tv.MAX_PERIOD)
    feed.model.enable()
    tv.enable_stream(host, stream, feed.model)

    before = sspec["rounds_before"]
    after = sspec["rounds_after"]
    spacing = sspec["spacing"]
    stall = sspec["stall"]
    raws = noise_raws(code_class, sspec, before + 1 + after)
    first = sspec.get("first_seq", 0)
    packets = [hs.round_packet(stream, (first + r) % hs.SEQ_MOD, raws[r], code_class.m)
               for r in range(before + 1 + after)]
    if len(packets[before].beats) < 3:
        raise ScenarioError("the stalled packet needs a header and at least two data beats")

    # the stall leaves room for four host accesses at their slowest
    if stall < 8 * tv.HOST_ACCESS_MAX:
        raise ScenarioError("stall too short for the disable and enable")

    lines = []
    cycle = host.latest() + SETTLE_CYCLES
    stalled_cycle = 0
    for r, packet in enumerate(packets):
        if r == before:
            stalled_cycle = cycle
            lines.append(stalled_packet_line(cycle, packet, {2: stall}))
            feed.errors.append((hs.ERR_DISABLED, stream, None))
            feed.model.enable()
            cycle += stall + spacing
            continue
        lines.append(tv.packet_line(cycle, packet))
        found, windows = feed.accept(packet, cycle)
        if found:
            raise ScenarioError(f"round {r}: unexpected log entries {found}")
        if r < before and windows:
            raise ScenarioError("a window is ready before the stall; send fewer rounds first")
        cycle += spacing
    if not feed.frames:
        raise ScenarioError("the new sequence decodes no window")

    # the host acts once the header and one data beat of the stalled packet are in
    host.lines.append(f"WAIT_BEATS {stream} {beats_through(packets, before - 1) + 2}")
    host.write(tv.stream_reg(stream, tv.SREG_ENABLE), 0)
    host.read(tv.stream_reg(stream, tv.SREG_STATUS), _status(0, 0, 1), SSTATUS_MASK)
    host.write(tv.stream_reg(stream, tv.SREG_ENABLE), 1)
    host.read(tv.stream_reg(stream, tv.SREG_STATUS), _status(1, 0, 2), SSTATUS_MASK)

    end = max(feed.end(), cycle) + SETTLE_CYCLES
    tail = Host()
    tail.wait(end - stalled_cycle)
    tail.read(tv.count_reg(stream, tv.CREG_WINDOWS), len(feed.frames))
    tail.read(tv.REG_DROPPED, 1)
    tail.read(tv.stream_reg(stream, tv.SREG_STATUS), _status(1, 0, feed.model.epoch),
              SSTATUS_MASK)
    out, frames = _finish(spec.get("title", "disable mid-packet"), host, lines, tail, [feed],
                          feed.errors, end)
    summary = [f"{len(frames)} frames in the new sequence, iterations "
               f"{[f.result.iterations for f in frames]}, stall {stall} cycles"]
    return out, summary, frames


def scenario_disable_at_announce(spec):
    """A disable that lands in the cycle in which the stream's first window is announced.

    The last beat of the window's eighth round waits after a stall, and the
    host's write of 0 to ENABLE is aimed from the beat before the stall, so
    that the stream reads disabled from the cycle of the announcement. The
    window is never dispatched and leaves no frame.
    """
    host = Host()
    tables = tv.ClassTables()
    classes = _setup(spec, host, tables)
    sspec = spec["stream"]
    stream = sspec["stream"]
    code_class = classes[sspec["class"]]
    feed = StreamFeed(stream, sspec, code_class)
    tv.configure_stream(host, stream, sspec, tv.MAX_PERIOD)
    feed.model.enable()
    tv.enable_stream(host, stream, feed.model)

    spacing = sspec["spacing"]
    stall = sspec["stall"]
    raws = noise_raws(code_class, sspec, hs.ROUNDS)
    first = sspec.get("first_seq", 0)
    packets = [hs.round_packet(stream, (first + r) % hs.SEQ_MOD, raws[r], code_class.m)
               for r in range(hs.ROUNDS)]
    last_beat = len(packets[-1].beats) - 1

    lines = []
    cycle = host.latest() + SETTLE_CYCLES
    first_cycle = cycle
    ready = []
    for r, packet in enumerate(packets):
        if r == len(packets) - 1:
            lines.append(stalled_packet_line(cycle, packet, {last_beat: stall}))
        else:
            lines.append(tv.packet_line(cycle, packet))
        found, windows = feed.accept(packet, cycle, decode=False)
        if found:
            raise ScenarioError(f"round {r}: unexpected log entries {found}")
        ready += [window.wseq for window in windows]
        cycle += spacing
    if ready != [0]:
        raise ScenarioError("the eighth round must make window 0 ready, and only it")

    # aimed from the beat in front of the stall
    beats = beats_through(packets, len(packets) - 1) - 1
    enable = tv.stream_reg(stream, tv.SREG_ENABLE)
    host.lines.append(f"WRITE_AT_BEAT {stream} {beats} {sspec['write_offset']} {enable:04X} "
                      "00000000")
    host.read(tv.stream_reg(stream, tv.SREG_STATUS), _status(0, 0, 1), SSTATUS_MASK)

    end = cycle + stall + SETTLE_CYCLES
    tail = Host()
    tail.wait(end - first_cycle)
    tail.read(tv.stream_reg(stream, tv.SREG_STATUS), _status(0, 0, 1), SSTATUS_MASK | 0x4)
    tail.read(tv.count_reg(stream, tv.CREG_WINDOWS), 0)
    tail.read(tv.REG_DROPPED, 0)
    out, frames = _finish(spec.get("title", "disable at the announcement"), host, lines, tail,
                          [feed], feed.errors, end)
    out[1:1] = [f"ANNOUNCED_AT_DISABLE {stream} 0", f"NEVER_STARTED {stream} 0"]
    summary = [f"stream {stream}: window 0 announced as the disable lands, write aimed "
               f"{sspec['write_offset']} cycles after beat {beats}, stall {stall}"]
    return out, summary, frames


def scenario_disable_commit(spec):
    """Disable while the commit unit reads a finished window out of its engine."""
    host = Host()
    tables = tv.ClassTables()
    classes = _setup(spec, host, tables)
    # one stream, or several with the side of the commit edge each must reach
    sspecs = spec["streams"] if "streams" in spec else [spec["stream"]]
    feeds = []
    for sspec in sspecs:
        feed = StreamFeed(sspec["stream"], sspec, classes[sspec["class"]])
        tv.configure_stream(host, feed.stream, sspec, tv.MAX_PERIOD)
        feeds.append(feed)
    for feed in feeds:
        feed.model.enable()
        tv.enable_stream(host, feed.stream, feed.model)

    lines = []
    extra = []
    cycle = host.latest() + SETTLE_CYCLES
    first_ready = None
    dropped = 0
    for feed in feeds:
        sspec = feed.spec
        stream = feed.stream
        code_class = feed.code_class
        target = sspec["disabled_window"]
        side = sspec.get("side")
        rounds = hs.COMMIT_ROUNDS * target + hs.ROUNDS
        late_rounds = sspec.get("rounds_after", 2)
        spacing = sspec["spacing"]
        raws = noise_raws(code_class, sspec, rounds + late_rounds)
        first = sspec.get("first_seq", 0)
        packets = [hs.round_packet(stream, (first + r) % hs.SEQ_MOD, raws[r], code_class.m)
                   for r in range(rounds + late_rounds)]

        for r in range(rounds):
            lines.append(tv.packet_line(cycle, packets[r]))
            if first_ready is None:
                first_ready = cycle
            found, windows = feed.accept(packets[r], cycle, decode=False)
            if found:
                raise ScenarioError(f"round {r}: unexpected log entries {found}")
            for window in windows:
                frame = feed.decode(window, cycle + len(packets[r].beats))
                if window.wseq == target:
                    if frame.result.iterations == 0:
                        raise ScenarioError("the disabled window must run iterations")
                    # the frame leaves only when the commit comes before the disable
                    if side != "frame":
                        feed.frames.pop()
            cycle += spacing
        if len(feed.frames) != target + int(side == "frame"):
            raise ScenarioError("every window ahead of the disabled one must give a frame")

        host.lines.append(f"WAIT_ENGINE DONE {stream} {target} {sspec['disable_delay']}")
        host.write(tv.stream_reg(stream, tv.SREG_ENABLE), 0)
        host.read(tv.stream_reg(stream, tv.SREG_STATUS), _status(0, 0, 1), SSTATUS_MASK)
        if side is not None:
            extra.append(f"DISABLE_EDGE {stream} {target} {side.upper()}")

        # rounds after the disable come once the window has surely ended
        cycle = max(cycle, feed.end()) + SETTLE_CYCLES
        for r in range(rounds, rounds + late_rounds):
            lines.append(tv.packet_line(cycle, packets[r]))
            feed.errors.append((hs.ERR_DISABLED, stream, None))
            cycle += spacing
        dropped += late_rounds
        cycle += SETTLE_CYCLES

    end = cycle + SETTLE_CYCLES
    tail = Host()
    tail.wait(end - first_ready)
    for feed in feeds:
        tail.read(tv.count_reg(feed.stream, tv.CREG_WINDOWS), len(feed.frames))
    tail.read(tv.REG_DROPPED, dropped)
    for feed in feeds:
        tail.read(tv.stream_reg(feed.stream, tv.SREG_STATUS), _status(0, 0, 1),
                  SSTATUS_MASK | 0x4)
    errors = [entry for feed in feeds for entry in feed.errors]
    out, frames = _finish(spec.get("title", "disable during commit"), host, lines, tail, feeds,
                          errors, end)
    out[1:1] = extra
    summary = [f"stream {feed.stream}: {len(feed.frames)} frames, window "
               f"{feed.spec['disabled_window']} disabled {feed.spec['disable_delay']} cycles "
               f"after done{', side ' + feed.spec['side'] if 'side' in feed.spec else ''}"
               for feed in feeds]
    return out, summary, frames


def scenario_late(spec):
    """A deadline period far below the decode time, so every window is truncated late."""
    host = Host()
    tables = tv.ClassTables()
    host.read(tv.REG_ID, tv.ID_VALUE)
    _, feeds = ts.build_feeds(spec, host, tables)
    if len(feeds) != 1 or not feeds[0].loose:
        raise ScenarioError("the late scenario has one stream, checked after the run")
    feed = feeds[0]
    period = spec["period"]
    period_register = spec["period_register"]

    # No window can be committed within one initial pass and the quickest
    # load of its ready time, so every deadline passes while the window is
    # still unfinished.
    if 4 * period_register >= sm.INIT_PASS_CYCLES + LOAD_MIN:
        raise ScenarioError("period register too long to make every window late")

    for stream_feed in feeds:
        tv.configure_stream(host, stream_feed.stream, stream_feed.spec, period_register)
    for stream_feed in feeds:
        tv.enable_stream(host, stream_feed.stream, stream_feed.model)
    lines = [f"# {spec.get('title', 'late windows')}"] + host.lines
    lines.append(f"TIMING {feed.stream} {period} 0")
    lines += [tv.round_line(feed.stream, seq, drop, packet)
              for _, seq, drop, packet in feed.run.packets()]

    count = feed.window_count
    tail = Host()
    tail.wait(ts.traffic_end(spec, feeds))
    tail.read(tv.count_reg(feed.stream, tv.CREG_WINDOWS), count)
    tail.read(tv.count_reg(feed.stream, tv.CREG_MISSES), count)
    tail.read(tv.stream_reg(feed.stream, tv.SREG_STATUS), 1, 0x3)
    tail.read(tv.REG_DROPPED, 0)
    for _, offset in ts.COUNTERS:
        ts.dump(tail, tv.count_reg(feed.stream, offset))
    ts.dump(tail, tv.REG_IRQ_STATUS)
    tail.read(tv.REG_IRQ_STATUS, IRQ_DEADLINE, IRQ_DEADLINE)
    tail.read(tv.REG_ERRLOG_LEVEL, count, 0x11F)
    lines += tail.lines
    lines.append(f"LOOSE {feed.stream} 0 {count} {feed.frame_beats()}")
    lines += [tv.err_line((hs.ERR_DEADLINE, feed.stream, w)) for w in range(count)]
    lines.append(f"DONE_AFTER {host.cycles + tail.cycles + SETTLE_CYCLES}")
    summary = [f"stream {feed.stream}: {count} windows, all due {4 * period_register} cycles "
               f"after ready, rounds every {period} cycles"]
    return lines, summary, []


def scenario_integrity_abort(spec):
    """An invalid V2C tag in a window that has two more windows of its stream queued."""
    host = Host()
    tables = tv.ClassTables()
    classes = _setup(spec, host, tables)
    hit_spec, other_spec = spec["hit"], spec["other"]
    hit_stream, other_stream = hit_spec["stream"], other_spec["stream"]
    hit_class, other_class = classes[hit_spec["class"]], classes[other_spec["class"]]
    hit = StreamFeed(hit_stream, hit_spec, hit_class)
    other = StreamFeed(other_stream, other_spec, other_class)
    for feed in (hit, other):
        tv.configure_stream(host, feed.stream, feed.spec, tv.MAX_PERIOD)
    for feed in (hit, other):
        feed.model.enable()
        tv.enable_stream(host, feed.stream, feed.model)

    # The hit stream's window 0 runs to its cap while 16 rounds arrive, so
    # windows 1 and 2 are both waiting when window 1 is dispatched.
    m = hit_class.m
    raws = []
    for r in range(hs.RING_ROUNDS):
        raw = np.zeros(m, dtype=np.uint8)
        if r in hit_spec["event_rounds"]:
            raw[hit_spec["event_check"]] = 1
        raws.append(raw)
    hit_packets = [hs.round_packet(hit_stream, r, raws[r], m) for r in range(hs.RING_ROUNDS)]
    other_raws = noise_raws(other_class, other_spec, other_spec["rounds"])
    other_packets = [hs.round_packet(other_stream, r, other_raws[r], other_class.m)
                     for r in range(other_spec["rounds"])]

    spacing = spec["spacing"]
    target = 1
    lines = []
    cycle = host.latest() + SETTLE_CYCLES
    queue = []
    for r in range(max(len(hit_packets), len(other_packets))):
        if r < len(hit_packets):
            queue.append((cycle, hit, hit_packets[r]))
        if r < len(other_packets):
            queue.append((cycle + spacing // 2, other, other_packets[r]))
        cycle += spacing
    hit_windows = []
    for when, feed, packet in queue:
        lines.append(tv.packet_line(when, packet))
        found, windows = feed.accept(packet, when, decode=feed is other)
        if found:
            raise ScenarioError(f"stream {feed.stream}: unexpected log entries {found}")
        if feed is hit:
            hit_windows += [(window, when) for window in windows]

    if [w.wseq for w, _ in hit_windows] != [0, 1, 2]:
        raise ScenarioError("the hit stream must make windows 0, 1 and 2 ready")
    slow, slow_ready = hit_windows[0]
    hit.decode(slow, slow_ready)
    slow_frame = hit.frames[0]
    if not slow_frame.result.unconverged:
        raise ScenarioError("the hit stream's window 0 must run to its cap")
    slow_start = slow_ready + sm.LOAD_CYCLES
    slow_min = sm.ITERATION_CYCLES * slow_frame.result.iterations // 2
    queued_ready = hit_windows[2][1]
    if queued_ready + 1000 > slow_start + slow_min:
        raise ScenarioError("window 2 may not be waiting when window 0 ends")
    aborted = hit_windows[target][0]
    carry_events = aborted.events.copy()
    carry_events[:, 0] ^= hit.model.carry
    if not carry_events.any():
        raise ScenarioError("the aborted window needs events, or it ends before a check phase")
    # window 1 is aborted without a frame and the stream halts
    hit.errors.append((hs.ERR_INTEGRITY, hit_stream, aborted.wseq))
    hit.model.halted = True

    lane, slot, addr, byte = spec["corrupt"]
    host.lines.append(f"CORRUPT_V2C {hit_stream} {aborted.wseq} {lane} {slot} {addr} {byte}")
    host.wait(SETTLE_CYCLES)
    host.read(tv.stream_reg(hit_stream, tv.SREG_STATUS), _status(1, 1, hit.model.epoch),
              SSTATUS_MASK)
    host.read(tv.REG_IRQ_STATUS, tv.IRQ_INTEGRITY, tv.IRQ_INTEGRITY)

    # later rounds of the halted stream are dropped
    slow_end = hit.end()
    cycle = max(cycle, slow_end) + 3 * SETTLE_CYCLES
    halted_packets = [hs.round_packet(hit_stream, hs.RING_ROUNDS + r, raws[-1], m)
                      for r in range(2)]
    for packet in halted_packets:
        anchor = cycle
        lines.append(tv.packet_line(cycle, packet))
        found, _ = hit.accept(packet, cycle, decode=False)
        if [code for code, _, _ in found] != [hs.ERR_HALTED]:
            raise ScenarioError("a round of the halted stream must be logged as HALTED")
        cycle += spacing

    # disable and enable again, then a fresh sequence of quiet rounds
    host.lines.append(f"WAIT_BEATS {hit_stream} {beats_through(hit_packets + halted_packets, 17)}")
    host.write(tv.stream_reg(hit_stream, tv.SREG_ENABLE), 0)
    host.wait(100)
    host.read(tv.stream_reg(hit_stream, tv.SREG_STATUS), _status(0, 0, hit.model.epoch),
              SSTATUS_MASK & ~SSTATUS_HALTED)
    hit.model.enable()
    tv.enable_stream(host, hit_stream, hit.model)
    cycle += SETTLE_CYCLES
    first = hit_spec.get("restart_seq", 500)
    for r in range(hs.ROUNDS):
        packet = hs.round_packet(hit_stream, first + r, np.zeros(m, dtype=np.uint8), m)
        lines.append(tv.packet_line(cycle, packet))
        found, _ = hit.accept(packet, cycle)
        if found:
            raise ScenarioError(f"restarted stream: unexpected log entries {found}")
        cycle += spacing
    if len(hit.frames) != 2:
        raise ScenarioError("the restarted stream must give one window")

    end = max(cycle, hit.end(), other.end()) + SETTLE_CYCLES
    tail = Host()
    tail.wait(end - anchor)
    tail.read(tv.count_reg(hit_stream, tv.CREG_WINDOWS), len(hit.frames))
    tail.read(tv.count_reg(hit_stream, tv.CREG_UNCONVERGED),
              sum(int(f.result.unconverged) for f in hit.frames))
    tail.read(tv.count_reg(other_stream, tv.CREG_WINDOWS), len(other.frames))
    tail.read(tv.count_reg(other_stream, tv.CREG_ITERATIONS),
              sum(f.result.iterations for f in other.frames))
    tail.read(tv.stream_reg(hit_stream, tv.SREG_STATUS), _status(1, 0, hit.model.epoch),
              SSTATUS_MASK)
    tail.read(tv.stream_reg(other_stream, tv.SREG_STATUS), _status(1, 0, other.model.epoch),
              SSTATUS_MASK)
    errors = hit.errors + other.errors
    out, frames = _finish(spec.get("title", "integrity abort"), host, lines, tail, [hit, other],
                          errors, end, tv.IRQ_INTEGRITY)
    summary = [f"hit stream window 0 {slow_frame.result.iterations} iterations, window 1 "
               f"aborted, {len(other.frames)} frames of the other stream"]
    return out, summary, frames


def scenario_axil_strobes(spec):
    """Partial write strobes and unmapped accesses, refused with SLVERR."""
    host = Host()
    host.read(tv.REG_ID, tv.ID_VALUE)
    refused = 0
    for addr, value, reset in ((tv.stream_reg(2, tv.SREG_SEED), 0x12345678, 0),
                               (tv.REG_IRQ_ENABLE, 0x15, 0),
                               (tv.stream_reg(7, tv.SREG_PERIOD), 0x000BB8, 4000)):
        host.read(addr, reset)
        for strobe in spec["strobes"]:
            host.lines.append(f"REG_WSTRB {addr:04X} {~value & 0xFFFFFFFF:08X} {strobe:X} "
                              f"{tv.RESP_SLVERR}")
            host.cycles += tv.HOST_ACCESS_CYCLES
            refused += 1
        host.read(addr, reset)
        host.write(addr, value)
        for strobe in spec["strobes"]:
            host.lines.append(f"REG_WSTRB {addr:04X} {~value & 0xFFFFFFFF:08X} {strobe:X} "
                              f"{tv.RESP_SLVERR}")
            host.cycles += tv.HOST_ACCESS_CYCLES
            refused += 1
        host.read(addr, value)
    for addr in spec["unmapped"]:
        host.read(addr, 0, 0xFFFFFFFF, tv.RESP_SLVERR)
        host.write(addr, 0xFFFFFFFF, tv.RESP_SLVERR)
    host.read(tv.REG_ERRLOG_LEVEL, 0, 0x11F)
    host.read(tv.REG_IRQ_STATUS, 0, 0x3F)
    lines = [f"# {spec.get('title', 'write strobes and unmapped reads')}"] + host.lines
    lines.append(f"DONE_AFTER {host.cycles + SETTLE_CYCLES}")
    summary = [f"{refused} partial writes, {len(spec['unmapped'])} unmapped addresses"]
    return lines, summary, []


tv.SCENARIOS.update({
    "disable_midpacket": scenario_disable_midpacket,
    "disable_at_announce": scenario_disable_at_announce,
    "disable_commit": scenario_disable_commit,
    "late": scenario_late,
    "integrity_abort": scenario_integrity_abort,
    "axil_strobes": scenario_axil_strobes,
})
