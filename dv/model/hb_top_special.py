"""Top-level scenarios with scripted host actions and raw packets."""

import numpy as np

import hb_codes as hc
import hb_sched_model as sm
import hb_stream as hs
import hb_top_vectors as tv
from hb_top_vectors import Host, ScenarioError

PACKET_SPACING = 50
PROGRAM_MARGIN = 10000
SETTLE_CYCLES = 2000
WINDOW_MARGIN = 1.5


def _frames_lines(frames):
    return [tv.frame_line(frame) for frame in frames]


def _decode_all(model, code_class, spec, frames):
    for window in model.ready_windows():
        frame = hs.decode_window(model, window, code_class, spec.get("seed", 0),
                                 spec.get("solutions", 1), spec.get("cap", 200), 0)
        tv.verify_frame(frame, code_class)
        frames.append(frame)


def scenario_packet_errors(spec):
    """Every input case of the interface table, played as raw packets at fixed cycles."""
    host = Host()
    tables = tv.ClassTables()
    classes = {c["class"]: tv.program_class(host, tables, c["class"], c) for c in spec["classes"]}
    normal, pinned = classes[0], classes[1]
    m = normal.m
    if pinned.m != m:
        raise ScenarioError("both classes must have the same m")

    streams = {0: {"class": 0}, 2: {"class": 0}, 3: {"class": 0},
               4: {"class": 1, "cap": spec.get("ring_cap", 200)}}
    models = {}
    for stream, sspec in streams.items():
        tv.configure_stream(host, stream, sspec, tv.MAX_PERIOD)
        models[stream] = hs.StreamModel(stream, m)
        models[stream].enable()
        tv.enable_stream(host, stream, models[stream])
    models[1] = hs.StreamModel(1, m)

    rng = np.random.default_rng(spec.get("noise_seed", 1))
    h = normal.code.h()
    cycle = host.cycles + PROGRAM_MARGIN
    lines = []
    errors = []
    frames = []
    packets = 0

    def send(stream, packet, decode=True):
        nonlocal cycle, packets
        lines.append(tv.packet_line(cycle, packet))
        cycle += PACKET_SPACING
        packets += 1
        found = models[stream].accept(packet)
        errors.extend(found)
        if decode and models[stream].enabled:
            _decode_all(models[stream], normal, streams[stream], frames)
        return found

    def raw_round(error):
        return ((h @ error) & 1).astype(np.uint8)

    # stream 0: eight rounds, a gap of one, a bad TDEST, two bad lengths, two more rounds
    error = np.zeros(normal.n, dtype=np.uint8)
    for seq in range(100, 108):
        error ^= (rng.random(normal.n) < spec.get("p", 0.01)).astype(np.uint8)
        send(0, hs.round_packet(0, seq, raw_round(error), m))
    send(0, hs.round_packet(0, 109, raw_round(error), m))
    bad = hs.round_packet(0, 110, raw_round(error), m)
    bad.beats[1] = (3, bad.beats[1][1])
    send(0, bad)
    short = hs.round_packet(0, 110, raw_round(error), m)
    send(0, hs.Packet(short.beats[:1], 0))
    long = hs.round_packet(0, 110, raw_round(error), m)
    send(0, hs.Packet(long.beats + [(0, 0x5A5A5A5A5A5A5A5A)], len(long.beats)))
    for seq in (110, 111):
        send(0, hs.round_packet(0, seq, raw_round(error), m))

    # stream 1 is disabled
    send(1, hs.round_packet(1, 0, raw_round(error), m))

    # stream 2: a long gap, then halted; stream 3: a duplicate number, then halted
    send(2, hs.round_packet(2, 500, raw_round(error), m))
    send(2, hs.round_packet(2, 510, raw_round(error), m))
    send(2, hs.round_packet(2, 501, raw_round(error), m))
    send(3, hs.round_packet(3, 7, raw_round(error), m))
    send(3, hs.round_packet(3, 7, raw_round(error), m))
    send(3, hs.round_packet(3, 8, raw_round(error), m))

    # stream 4: a window that runs to its cap holds the ring while 17 rounds arrive
    zero = np.zeros(m, dtype=np.uint8)
    event = zero.copy()
    event[spec.get("ring_event_check", 5)] = 1
    ring_start = cycle
    for seq in range(17):
        raw = event if seq == 1 else zero
        found = send(4, hs.round_packet(4, seq, raw, m), decode=False)
        if seq < 16 and found:
            raise ScenarioError("ring filled early")
    if errors[-1][0] != hs.ERR_RING_FULL:
        raise ScenarioError("the 17th round did not find the ring full")
    _decode_all(models[4], pinned, streams[4], frames)
    slow = frames[-3] if len(frames) >= 3 else None
    if slow is None or not slow.result.unconverged:
        raise ScenarioError("the ring-holding window must run to its cap")

    # Stream 4's windows are decoded only after its last packet, so the model
    # assumes window 0 outlasts them. Check that it does by a wide margin.
    slow_cycles = 70 * slow.result.iterations
    if slow_cycles < (cycle - ring_start) * 4:
        raise ScenarioError("ring-holding window too short")

    dropped = sum(1 for code, _, _ in errors if code != hs.ERR_GAP)
    tail = Host()
    tail.wait(cycle - host.cycles + slow_cycles * 2 + 20000)
    tail.read(tv.REG_DROPPED, dropped)
    tail.read(tv.REG_ERRLOG_LEVEL, len(errors), 0x11F)
    tail.read(tv.REG_IRQ_STATUS, tv.irq_expected(errors, frames), tv.IRQ_CHECKED)
    for stream in (2, 3):
        tail.read(tv.stream_reg(stream, tv.SREG_STATUS), 0x3 | (1 << 8), 0xFF03)

    out = [f"# {spec.get('title', 'packet errors')}"] + host.lines + lines + tail.lines
    out += _frames_lines(frames)
    out += [tv.err_line(e) for e in errors]
    out.append(f"DONE_AFTER {host.cycles + tail.cycles + 2000}")
    summary = [f"{packets} packets, {len(frames)} frames, {len(errors)} log entries, "
               f"{dropped} dropped"]
    return out, summary, frames


def scenario_soft_packets(spec):
    """Soft and hard round packets on soft and hard streams, as raw packets at fixed cycles."""
    host = Host()
    tables = tv.ClassTables()
    classes = {c["class"]: tv.program_class(host, tables, c["class"], c) for c in spec["classes"]}
    streams = {s["stream"]: s for s in spec["streams"]}

    mode = sum(1 << stream for stream, sspec in streams.items() if sspec["soft"])
    host.write(tv.REG_INPUT_MODE, mode)
    host.read(tv.REG_INPUT_MODE, mode)
    models = {}
    for stream, sspec in streams.items():
        tv.configure_stream(host, stream, sspec, tv.MAX_PERIOD)
        models[stream] = hs.StreamModel(stream, classes[sspec["class"]].m, soft=sspec["soft"])
        models[stream].enable()
        tv.enable_stream(host, stream, models[stream])

    rng = np.random.default_rng(spec.get("noise_seed", 1))
    cycle = host.cycles + PROGRAM_MARGIN
    lines = []
    errors = []
    frames = []
    outcomes = []

    def send(stream, packet):
        nonlocal cycle
        lines.append(tv.packet_line(cycle, packet))
        cycle += PACKET_SPACING
        found = models[stream].accept(packet)
        errors.extend(found)
        outcomes.append(f"{stream}:{packet.seq}:{len(packet.beats)}:"
                        f"{','.join(str(code) for code, _, _ in found) or 'ok'}")
        code_class = classes[streams[stream]["class"]]
        _decode_all(models[stream], code_class, streams[stream], frames)

    # Each stream's script is a list of steps: a round as its own mode wants it,
    # or one malformed packet (the other mode's length, one beat too many, a
    # stray TDEST on the last beat).
    state = {stream: np.zeros(classes[sspec["class"]].n, dtype=np.uint8)
             for stream, sspec in streams.items()}

    def packet_for(stream, seq, kind):
        sspec = streams[stream]
        code_class = classes[sspec["class"]]
        m = code_class.m
        if kind == "round":
            state[stream] ^= (rng.random(code_class.n) < spec.get("p", 0.01)).astype(np.uint8)
        raw = ((code_class.code.h() @ state[stream]) & 1).astype(np.uint8)
        codes = rng.integers(0, 16, m, dtype=np.uint8)
        soft = sspec["soft"]
        if kind == "other_mode":
            soft = not soft
        packet = hs.round_packet(stream, seq, raw, m, sspec.get("padding_ones", False),
                                 codes if soft else None)
        if kind == "long":
            packet = hs.Packet(packet.beats + [(stream, 0x0123456789ABCDEF)], len(packet.beats))
        elif kind == "stray_tdest":
            tdest, data = packet.beats[-1]
            packet.beats[-1] = ((tdest + 1) & 0xF, data)
        return packet

    steps = max(len(sspec["script"]) for sspec in streams.values())
    for step in range(steps):
        for stream, sspec in streams.items():
            if step < len(sspec["script"]):
                seq, kind = sspec["script"][step]
                send(stream, packet_for(stream, seq, kind))

    for stream, model in models.items():
        if not model.codes or len(model.codes) != len(model.events):
            raise ScenarioError(f"stream {stream} stored no round")
    if not any(code == hs.ERR_BAD_LENGTH for code, _, _ in errors):
        raise ScenarioError("no packet was refused for its length")
    if len(errors) > tv.MAX_LOG:
        raise ScenarioError("more log entries than the log holds")

    dropped = sum(1 for code, _, _ in errors if code != hs.ERR_GAP)
    tail = Host()
    tail.wait(cycle - host.cycles + spec.get("settle", 20000))
    tail.read(tv.REG_DROPPED, dropped)
    tail.read(tv.REG_ERRLOG_LEVEL, len(errors), 0x11F)
    tail.read(tv.REG_IRQ_STATUS, tv.irq_expected(errors, frames), tv.IRQ_CHECKED)
    tail.read(tv.REG_INPUT_MODE, mode)
    for stream in streams:
        windows = sum(1 for frame in frames if frame.stream == stream)
        tail.read(tv.count_reg(stream, tv.CREG_WINDOWS), windows)

    out = [f"# {spec.get('title', 'soft packets')}"] + host.lines + lines + tail.lines
    out += _frames_lines(frames)
    out += [tv.err_line(e) for e in errors]
    out.append(f"DONE_AFTER {host.cycles + tail.cycles + 2000}")
    summary = [f"{len(outcomes)} packets, {len(frames)} frames, {len(errors)} log entries, "
               f"{dropped} dropped", "outcomes " + " ".join(outcomes)]
    return out, summary, frames


def scenario_class_rewrite(spec):
    """New priors committed while another stream's window still holds the old copy."""
    host = Host()
    tables = tv.ClassTables()
    old_spec = spec["classes"][0]
    old = tv.program_class(host, tables, 0, old_spec)
    new_spec = dict(old_spec, **spec["rewrite"])
    new_params = tv.class_params(new_spec)
    new = hs.make_class(old.code, new_params)

    holder_spec, reader_spec = spec["holder"], spec["reader"]
    holder = tv.StreamPlan(holder_spec["stream"], holder_spec, old).play()
    reader = tv.StreamPlan(reader_spec["stream"], reader_spec, new).play()
    reader_old = tv.StreamPlan(reader_spec["stream"], reader_spec, old).play()
    if len(holder.frames) != 1 or not holder.frames[0].result.unconverged:
        raise ScenarioError("the holding stream must have one window that runs to its cap")
    if [f.beats for f in reader.frames] == [f.beats for f in reader_old.frames]:
        raise ScenarioError("the new priors do not change the reading stream's frames")

    for plan in (holder, reader):
        tv.configure_stream(host, plan.stream, plan.spec, tv.MAX_PERIOD)
        tv.enable_stream(host, plan.stream, plan.model)

    # timing: the holder's window is dispatched long before the rewrite, and
    # the reader's first window becomes ready long after it
    holder_ready = 8 * (holder_spec["period"] + holder_spec["jitter"])
    holder_end = holder_ready + 70 * holder.frames[0].result.iterations
    rewrite_start = spec["rewrite_wait"]
    rewrite = Host()
    rewrite.wait(rewrite_start)
    tv.write_graph(rewrite, 0, new)
    tv.write_params(rewrite, 0, new_spec, new_params)
    tables.shadow[0] = new
    rewrite_cycles = rewrite.cycles + tv.COMMIT_WAIT + 2 * tv.HOST_ACCESS_CYCLES
    tables.hold(holder.stream, 0)
    tv.commit(rewrite, tables, 0, hc.COMMIT_OK)
    reader_ready = 8 * (reader_spec["period"] - reader_spec["jitter"])
    if not holder_ready + 1000 < rewrite_start:
        raise ScenarioError("rewrite starts before the holder's window is dispatched")
    if not rewrite_cycles + 3000 < holder_end:
        raise ScenarioError("holder's window may end before the rewrite is committed")
    if not rewrite_cycles + 4000 < reader_ready:
        raise ScenarioError("reader's first window may be dispatched before the commit")

    lines = [f"# {spec.get('title', 'class rewrite')}"] + host.lines
    for plan in (holder, reader):
        lines.append(f"TIMING {plan.stream} {plan.spec['period']} {plan.spec['jitter']}")
    for plan in (holder, reader):
        lines += plan.round_lines()
    lines += rewrite.lines
    end = max(holder_end, (reader_spec["rounds"] + 1) * (reader_spec["period"]
                                                          + reader_spec["jitter"]))
    tail = Host()
    tail.wait(end + 20000)
    frames = holder.frames + reader.frames
    tv.final_reads(tail, [holder, reader], [], tv.irq_expected([], frames))
    lines += tail.lines
    lines += _frames_lines(frames)
    lines.append(f"DONE_AFTER {host.cycles + rewrite.cycles + tail.cycles + 2000}")
    summary = [f"holder iterations {holder.frames[0].result.iterations}, reader iterations "
               f"{[f.result.iterations for f in reader.frames]} (old copy would give "
               f"{[f.result.iterations for f in reader_old.frames]})"]
    return lines, summary, frames


def _swap_for_conflict(rows):
    """Swap two slot-0 fields so one row selects a bank twice while coverage stays exact."""
    schedule = hc.unpack_rows(rows, 0, 0)
    lane, addr = schedule.lane.copy(), schedule.addr.copy()
    target = int(lane[0, 0, 0])
    for b in range(1, hc.VAR_CYCLES):
        for j in range(4):
            if lane[b, j, 0] == target:
                lane[0, 1, 0], lane[b, j, 0] = lane[b, j, 0], lane[0, 1, 0]
                addr[0, 1, 0], addr[b, j, 0] = addr[b, j, 0], addr[0, 1, 0]
                return hc.pack_rows(lane, addr, schedule.used, schedule.types)
    raise ScenarioError("no field to swap")


def _lane_out_of_range(rows):
    schedule = hc.unpack_rows(rows, 0, 0)
    lane = schedule.lane.copy()
    lane[3, 2, 1] = 6
    return hc.pack_rows(lane, schedule.addr, schedule.used, schedule.types)


def _double_cover(rows):
    """Point one port at a word that another row already covers, in the same bank."""
    schedule = hc.unpack_rows(rows, 0, 0)
    addr = schedule.addr.copy()
    lane = schedule.lane
    k = lane[0, 0, 0]
    for b in range(1, hc.VAR_CYCLES):
        for j in range(4):
            if lane[b, j, 0] == k:
                addr[0, 0, 0] = addr[b, j, 0]
                return hc.pack_rows(lane, addr, schedule.used, schedule.types)
    raise ScenarioError("no word to cover twice")


def scenario_refused_graph(spec):
    """Refused commits, refused class switches and enables, and out-of-range values."""
    host = Host()
    tables = tv.ClassTables()
    errors = []
    host.read(tv.REG_ID, tv.ID_VALUE)

    # unmapped and read-only accesses are refused without a log entry
    host.write(0x0030, 0x1, tv.RESP_SLVERR)
    host.read(0x0030, 0, 0xFFFFFFFF, tv.RESP_SLVERR)
    host.write(tv.REG_ID, 0x0, tv.RESP_SLVERR)

    # enable before any class is valid
    host.write(tv.stream_reg(2, tv.SREG_ENABLE), 1, tv.RESP_SLVERR)
    errors.append((hs.ERR_ENABLE_REFUSED, 2, None))

    specs = {c["class"]: c for c in spec["classes"]}
    classes = {c: tv.program_class(host, tables, c, specs[c]) for c in (0, 1, 2)}
    stream_spec = dict(spec["stream"])
    stream = stream_spec["stream"]
    tv.configure_stream(host, stream, dict(stream_spec, **{"class": 0}), tv.MAX_PERIOD)
    plan = tv.StreamPlan(stream, stream_spec, classes[stream_spec["class"]])
    tv.enable_stream(host, stream, plan.model)

    # class switches: another graph, no valid copy, then the same graph
    host.write(tv.stream_reg(stream, tv.SREG_CLASS), 1, tv.RESP_SLVERR)
    errors.append((hs.ERR_CLASS_REFUSED, stream, None))
    host.write(tv.stream_reg(stream, tv.SREG_CLASS), 3, tv.RESP_SLVERR)
    errors.append((hs.ERR_CLASS_REFUSED, stream, None))

    # a graph change of the class the enabled stream selects
    if classes[1].schedule.rows == classes[0].schedule.rows:
        raise ScenarioError("classes 0 and 1 must have different graphs")
    host.comment("class 0 shadow with another graph")
    tv.write_graph(host, 0, classes[1])
    tv.write_params(host, 0, specs[1], classes[1].params)
    tv.commit(host, tables, 0, hc.COMMIT_GRAPH_IN_USE)
    errors.append((hs.ERR_COMMIT_REFUSED, spec.get("host_error_stream", 0),
                   hc.COMMIT_GRAPH_IN_USE))

    host.write(tv.stream_reg(stream, tv.SREG_CLASS), 2)

    # commit checks on class 3
    base = classes[0]
    for name, rows, n, m, result in (
            ("bank conflict", _swap_for_conflict(base.schedule.rows), base.n, base.m, 1),
            ("lane out of range", _lane_out_of_range(base.schedule.rows), base.n, base.m, 2),
            ("word covered twice", _double_cover(base.schedule.rows), base.n, base.m, 3),
            ("m out of range", base.schedule.rows, base.n, 148, 5)):
        if hc.commit_check(rows, n, m) != result:
            raise ScenarioError(f"{name}: model commit check gives "
                                f"{hc.commit_check(rows, n, m)}, not {result}")
        host.comment(f"class 3 shadow: {name}")
        tv.write_graph(host, 3, rows=rows, n=n, m=m)
        if name == "bank conflict":
            tv.write_params(host, 3, specs[2], classes[2].params)
        tv.commit(host, tables, 3, result)
        errors.append((hs.ERR_COMMIT_REFUSED, spec.get("host_error_stream", 0), result))

    # out-of-range stream values and an invalid prior
    for offset, value in ((tv.SREG_CAP, 201), (tv.SREG_CAP, 0), (tv.SREG_WEIGHT, 9),
                          (tv.SREG_SOLUTIONS, 5), (tv.SREG_PERIOD, 0)):
        host.write(tv.stream_reg(stream, offset), value, tv.RESP_SLVERR)
        errors.append((hs.ERR_BAD_VALUE, stream, None))
    host.write(tv.class_reg(3, tv.KREG_PRIOR), 0x7FC00000, tv.RESP_SLVERR)
    errors.append((hs.ERR_PRIOR_INVALID, spec.get("host_error_stream", 0), None))
    host.read(tv.REG_CLASS_STATUS + 12, tables.status(3, 5), 0x1F7)

    plan.play()
    lines = [f"# {spec.get('title', 'refused graph changes')}"] + host.lines
    period = stream_spec["period"]
    jitter = stream_spec["jitter"]
    lines.append(f"TIMING {stream} {period} {jitter}")
    lines += plan.round_lines()
    tail = Host()
    end = (stream_spec["rounds"] + 1) * (period + jitter)
    end += sum(70 * f.result.iterations + 1000 for f in plan.frames)
    tail.wait(end + 20000)
    tv.final_reads(tail, [plan], errors, tv.irq_expected(errors, plan.frames))
    lines += tail.lines
    lines += _frames_lines(plan.frames)
    lines += [tv.err_line(e) for e in errors]
    lines.append(f"DONE_AFTER {host.cycles + tail.cycles + 2000}")
    if len(errors) > tv.MAX_LOG:
        raise ScenarioError("more log entries than the log holds")
    summary = [f"{len(errors)} log entries, {len(plan.frames)} frames, iterations "
               f"{[f.result.iterations for f in plan.frames]}"]
    return lines, summary, plan.frames


def _play_epoch(model, code_class, spec, run, start, lines):
    """One epoch of a stream as PKT records every period from start.

    Returns the frames, the latest cycle each window can end, and the cycle
    after the last packet. Every window must end before the next one is
    ready, so the stream only ever uses the lowest free engine.
    """
    period = spec["period"]
    frames = []
    ends = []
    arrivals = []
    cycle = start
    for _, _, _, packet in run.packets():
        lines.append(tv.packet_line(cycle, packet))
        arrivals.append(cycle)
        found = model.accept(packet)
        if found:
            raise ScenarioError(f"stream {model.stream}: unexpected log entries {found}")
        for window in model.ready_windows():
            frame = hs.decode_window(model, window, code_class, spec.get("seed", 0),
                                     spec.get("solutions", 1), spec.get("cap", 200), 0)
            tv.verify_frame(frame, code_class)
            frames.append(frame)
            cost = sm.window_cycles(frame.result.iterations, frame.result.legs)
            ends.append(cycle + len(packet.beats) + int(WINDOW_MARGIN * cost))
        cycle += period
    for w, end in enumerate(ends):
        following = hs.COMMIT_ROUNDS * w + hs.ROUNDS + hs.COMMIT_ROUNDS - 1
        if following < len(arrivals) and end >= arrivals[following]:
            raise ScenarioError(f"window {w} may still run when the next one is ready; "
                                "lengthen the period")
    return frames, ends, cycle


def _stale_frames(code_class, params, spec, run, epoch):
    """Frames the same rounds would give on a schedule the engine should have dropped."""
    stale = hs.make_class(code_class.code, params)
    model = hs.StreamModel(run.stream, stale.m)
    model.epoch = epoch - 1
    model.enable()
    frames = []
    for _, _, _, packet in run.packets():
        model.accept(packet)
        for window in model.ready_windows():
            frames.append(hs.decode_window(model, window, stale, spec.get("seed", 0),
                                           spec.get("solutions", 1), spec.get("cap", 200), 0))
    return frames


def scenario_stale_schedule(spec):
    """Copy A held by engine 0, rewritten with another graph while the stream is off."""
    host = Host()
    tables = tv.ClassTables()
    host.read(tv.REG_ID, tv.ID_VALUE)
    held_spec, between_spec, final_spec = spec["graphs"]
    held = tv.program_class(host, tables, 0, held_spec)
    held_index = tables.active_index[0]

    # first epoch: one window, decoded on engine 0 with copy A
    first_spec = dict(spec["stream"], **{"class": 0})
    stream = first_spec["stream"]
    tv.configure_stream(host, stream, first_spec, tv.MAX_PERIOD)
    model = hs.StreamModel(stream, held.m)
    model.enable()
    tv.enable_stream(host, stream, model)
    first_run = hs.StreamRun(stream, held, first_spec["rounds"], first_spec["p"],
                             first_spec.get("q", first_spec["p"]), first_spec["noise_seed"],
                             first_spec.get("first_seq", 0)).generate()
    packets = []
    first_frames, first_ends, cycle = _play_epoch(model, held, first_spec, first_run,
                                                  host.latest() + SETTLE_CYCLES, packets)
    if len(first_frames) != 1:
        raise ScenarioError("the first epoch must decode exactly one window")

    # stream off, then copy B and copy A rewritten and committed in turn
    host.wait(max(0, first_ends[-1] + SETTLE_CYCLES - host.earliest()))
    host.write(tv.stream_reg(stream, tv.SREG_ENABLE), 0)
    host.read(tv.stream_reg(stream, tv.SREG_STATUS), model.epoch << 8, 0xFF07)
    host.read(tv.count_reg(stream, tv.CREG_WINDOWS), len(first_frames))
    tv.program_class(host, tables, 0, between_spec)
    final = tv.program_class(host, tables, 0, final_spec)
    if tables.active_index[0] != held_index:
        raise ScenarioError("the last commit must make copy A active again")
    if final.schedule.rows == held.schedule.rows:
        raise ScenarioError("the rewritten copy A must hold another graph")

    # second epoch on the rewritten copy A
    again_spec = dict(first_spec, **spec.get("again", {}))
    again = hs.StreamModel(stream, final.m)
    again.epoch = model.epoch
    again.enable()
    tv.enable_stream(host, stream, again)
    second_run = hs.StreamRun(stream, final, again_spec["rounds"], again_spec["p"],
                              again_spec.get("q", again_spec["p"]), again_spec["noise_seed"],
                              again_spec.get("first_seq", 0)).generate()
    start = max(cycle, host.latest() + SETTLE_CYCLES)
    second_frames, second_ends, _ = _play_epoch(again, final, again_spec, second_run,
                                                start, packets)
    if not second_frames:
        raise ScenarioError("the second epoch decodes no window")

    # the test only means something if the old graph gives other frames
    stale_note = "sizes differ from the held graph"
    if (held.n, held.m) == (final.n, final.m):
        stale = _stale_frames(held, final.params, again_spec, second_run, again.epoch)
        if stale[0].beats == second_frames[0].beats:
            raise ScenarioError("the held graph gives the same first frame")
        differing = sum(1 for a, b in zip(stale, second_frames) if a.beats != b.beats)
        stale_note = f"{differing} of {len(stale)} frames differ on the held graph"

    frames = first_frames + second_frames
    end = second_ends[-1] + SETTLE_CYCLES
    tail = Host()
    tail.wait(max(0, end - host.earliest()))
    tail.read(tv.count_reg(stream, tv.CREG_WINDOWS), len(frames))
    tail.read(tv.count_reg(stream, tv.CREG_ITERATIONS),
              sum(frame.result.iterations for frame in frames))
    tail.read(tv.count_reg(stream, tv.CREG_UNCONVERGED),
              sum(int(frame.result.unconverged) for frame in frames))
    tail.read(tv.stream_reg(stream, tv.SREG_STATUS), 1 | (again.epoch << 8), 0xFF07)
    tail.read(tv.REG_ERRLOG_LEVEL, 0, 0x11F)
    tail.read(tv.REG_IRQ_STATUS, tv.irq_expected([], frames), tv.IRQ_CHECKED)

    lines = [f"# {spec.get('title', 'stale schedule')}"] + host.lines + packets + tail.lines
    lines += _frames_lines(frames)
    lines.append(f"DONE_AFTER {end}")
    summary = [f"epoch 1: iterations {[f.result.iterations for f in first_frames]}; "
               f"epoch 2: iterations {[f.result.iterations for f in second_frames]}, "
               f"{stale_note}; second epoch from cycle {start}, done after {end}"]
    return lines, summary, frames


tv.SCENARIOS.update({
    "packet_errors": scenario_packet_errors,
    "soft_packets": scenario_soft_packets,
    "class_rewrite": scenario_class_rewrite,
    "refused_graph": scenario_refused_graph,
    "stale_schedule": scenario_stale_schedule,
})
