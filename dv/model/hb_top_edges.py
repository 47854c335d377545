"""Top-level scenario of commits next to their deadlines and dispatches next to an engine's end."""

import numpy as np

import hb_engine as he
import hb_stream as hs
import hb_top_share as ts
import hb_top_vectors as tv
from hb_top_faults import SETTLE_CYCLES
from hb_top_vectors import Host, ScenarioError

EDGE_DELTAS = (-2, -1, 0, 1, 2)
TRUNC_BIT = 51
# room between a held window's commit and the next window's ready time, for
# the release of one frame
RELEASE_ROOM = 2 * tv.HOST_ACCESS_MAX
# A window is taken as held by a full bank once it has waited this long in
# DONE, longer than any hand-over with a free slot (HB_HANDOVER_MAX), so
# that a release counts the stream's commits only after the earlier ones.
HELD_CYCLES = 100


class TimedFeed:
    """A checked sharing stream with its packets placed at fixed cycles."""

    def __init__(self, feed, base):
        self.feed = feed
        self.stream = feed.stream
        sspec = feed.spec
        packets = [packet for _, _, _, packet in feed.run.packets()]
        start = base + sspec["start"]
        self.times = [start + r * sspec["spacing"] for r in range(len(packets))]
        if "last_at" in sspec:
            self.times[-1] = base + sspec["last_at"]
        self.packets = packets

    def window_packets(self):
        """Index of the packet that completes each window."""
        return [hs.ROUNDS - 1 + hs.COMMIT_ROUNDS * w for w in range(self.feed.window_count)]


class GapFeed:
    """Rounds in which every fourth round after the first window comes with a gap of four, so
    one packet makes two windows ready. The rounds are zero but for the case's data errors."""

    def __init__(self, gspec, code_class, base):
        self.spec = gspec
        self.stream = gspec["stream"]
        self.code_class = code_class
        self.model = hs.StreamModel(self.stream, code_class.m)
        self.model.enable()
        self.frames = []
        self.errors = []
        self.packets = []
        self.times = []
        self.completing = []     # (packet index, pair index)
        # pairs whose first window is placed at or after its deadline: the
        # second shares that deadline, so it becomes the head too late for a
        # dispatch and is committed as never dispatched
        self.cut = set(gspec.get("second_never_dispatched", []))
        self.never = []
        self.pair = 0
        # data errors as (packet index, qubit), held in every later round
        h = np.asarray(code_class.code.h(), dtype=np.uint8)
        errors = {}
        for index, qubit in gspec.get("data_errors", []):
            errors.setdefault(index, []).append(qubit)
        self.raw = np.zeros(code_class.m, dtype=np.uint8)

        def packet(seq):
            for qubit in errors.get(len(self.packets), []):
                self.raw ^= h[:, qubit]
            return hs.round_packet(self.stream, seq % hs.SEQ_MOD, self.raw, code_class.m)

        cycle = base + gspec["start"]
        seq = gspec.get("first_seq", 0)
        for pair in range(len(gspec["releases"])):
            self.pair = pair
            count = hs.ROUNDS - 1 if pair == 0 else hs.COMMIT_ROUNDS - 1
            for _ in range(count):
                self.add(packet(seq), cycle)
                seq += 1
                cycle += gspec["spacing"]
            seq += hs.MAX_GAP
            self.completing.append((len(self.packets), pair))
            windows = self.add(packet(seq), cycle)
            if len(windows) != 2:
                raise ScenarioError(f"gap pair {pair}: the packet makes {len(windows)} windows "
                                    "ready, not two")
            seq += 1
            cycle += gspec["pair_spacing"]

    def never_dispatched(self, window):
        """Zero correction, 0 iterations, legs and solutions, unconverged and truncated."""
        cls = self.code_class
        zero = np.zeros((hs.hc.VAR_CYCLES, hs.hc.POSITIONS, hs.ROUNDS), dtype=bool)
        result = he.Result(0, 0, 0, True, False, zero, True)
        carry = self.model.carry.copy()
        data, meas = hs.split_decision(zero, cls.n, cls.m)
        header = hs.frame_header(window.stream, window.wseq, result, window.erase)
        header |= 1 << TRUNC_BIT
        beats = [header]
        for t in range(hs.COMMIT_ROUNDS):
            beats += hs.pack_bits(data[:, t])
            beats += hs.pack_bits(meas[:, t])
        frame = hs.Frame(window.stream, window.wseq, beats, result, data[:, :hs.COMMIT_ROUNDS],
                         meas[:, :hs.COMMIT_ROUNDS], carry, window.events[:, :hs.COMMIT_ROUNDS])
        self.model.commit(window, frame)
        self.model.carry = (carry ^ np.bitwise_xor.reduce(window.events[:, :hs.COMMIT_ROUNDS],
                                                          axis=1)).astype(np.uint8)
        self.never.append(window.wseq)
        return frame

    def add(self, packet, cycle):
        found = self.model.accept(packet)
        self.errors += found
        windows = self.model.ready_windows()
        for index, window in enumerate(windows):
            if index == 1 and self.pair in self.cut:
                self.frames.append(self.never_dispatched(window))
                continue
            frame = hs.decode_window(self.model, window, self.code_class,
                                     self.spec.get("seed", 0), 1, self.spec.get("cap", 200), 0)
            tv.verify_frame(frame, self.code_class)
            self.frames.append(frame)
        self.packets.append(packet)
        self.times.append(cycle)
        return windows


def release_lines(stream, wseq, aim):
    return [f"WAIT_HELD {stream} {HELD_CYCLES}", f"RELEASE_FRAME {stream} {wseq} {aim}"]


def scenario_deadline_edges(spec):
    """Commits held next to their deadlines, and a dispatch just after a window is ready.

    The consumer holds its frames while the held stream and then the gap
    stream run one window at a time on engine 0, so that engine 0's frame
    slots and the output path behind them fill and every later window waits
    in DONE. The host then lets out one frame per window, at once or aimed
    at the window's deadline plus an offset, so that the window is committed
    there. The EDF part runs after the consumer goes on.
    """
    host = Host()
    tables = tv.ClassTables()
    host.read(tv.REG_ID, tv.ID_VALUE)
    classes, feeds = ts.build_feeds(spec, host, tables)
    if any(feed.loose for feed in feeds):
        raise ScenarioError("every stream of this scenario is checked frame by frame")
    gspec = spec["gap"]
    for feed in feeds:
        tv.configure_stream(host, feed.stream, feed.spec, feed.spec["period_register"])
    tv.configure_stream(host, gspec["stream"], gspec, gspec["period_register"])
    for feed in feeds:
        tv.enable_stream(host, feed.stream, feed.model)

    # the gap stream's enable and status read come after this point
    base = host.latest() + 2 * tv.HOST_ACCESS_MAX + SETTLE_CYCLES
    timed = [TimedFeed(feed, base) for feed in feeds]
    gap = GapFeed(gspec, classes[gspec["class"]], base)
    tv.enable_stream(host, gap.stream, gap.model)

    # blockers must run to their caps, so they hold their engines
    for feed in feeds:
        if feed.spec.get("blocker"):
            for frame in feed.frames:
                if frame.result.iterations != feed.spec["cap"]:
                    raise ScenarioError(f"blocker {feed.stream} ends after "
                                        f"{frame.result.iterations} iterations")

    # held frames: the bank fills with the first windows, then one release
    # for each later window in window order
    held = next(item for item in timed if "releases" in item.feed.spec)
    hspec = held.feed.spec
    fill = hspec["fill"]
    if held.feed.window_count != fill + len(hspec["releases"]):
        raise ScenarioError(f"stream {held.stream}: {held.feed.window_count} windows for "
                            f"{fill} to fill the bank and {len(hspec['releases'])} releases")
    ready = [held.times[i] for i in held.window_packets()]
    for first, second in zip(ready, ready[1:]):
        if second - first <= 4 * hspec["period_register"] + RELEASE_ROOM:
            raise ScenarioError(f"stream {held.stream}: a window is ready before the one "
                                "ahead of it can be committed at its deadline")
    host.lines.append("CONSUMER_HOLD")
    for index, aim in enumerate(hspec["releases"]):
        host.lines += release_lines(held.stream, fill + index, aim)
    if gap.times[gap.completing[0][0]] <= ready[-1] + 4 * hspec["period_register"]:
        raise ScenarioError("the gap stream's first pair comes before the held stream's last "
                            "commit")
    for (index, pair), aims in zip(gap.completing, gspec["releases"]):
        first, second = aims
        host.lines += release_lines(gap.stream, 2 * pair, first)
        if pair in gap.cut:
            if second is not None:
                raise ScenarioError(f"gap pair {pair}: a never-dispatched window has no release")
        else:
            host.lines += release_lines(gap.stream, 2 * pair + 1, second)
    host.lines.append("CONSUMER_GO")
    held_end = gap.times[gap.completing[-1][0]] + 4 * gspec["period_register"]

    placed = [(cycle, item.stream, packet) for item in timed
              for cycle, packet in zip(item.times, item.packets)]
    placed += [(cycle, gap.stream, packet) for cycle, packet in zip(gap.times, gap.packets)]
    placed.sort(key=lambda item: (item[0], item[1]))
    lines = [tv.packet_line(cycle, packet) for cycle, _, packet in placed]
    last = placed[-1][0]
    if min(item.times[0] for item in timed if item is not held) <= held_end:
        raise ScenarioError("the EDF part starts before the held frames are let out")

    frames = [frame for feed in feeds for frame in feed.frames] + gap.frames
    errors = list(gap.errors)
    longest = max(ts.sm.window_cycles(f.result.iterations, f.result.legs) for f in frames)
    end = last + 2 * longest + SETTLE_CYCLES
    tail = Host()
    tail.wait(end - held_end)
    for feed in feeds:
        tail.read(tv.count_reg(feed.stream, tv.CREG_WINDOWS), len(feed.frames))
        tail.read(tv.count_reg(feed.stream, tv.CREG_ITERATIONS),
                  sum(f.result.iterations for f in feed.frames))
        tail.read(tv.count_reg(feed.stream, tv.CREG_UNCONVERGED),
                  sum(int(f.result.unconverged) for f in feed.frames))
    tail.read(tv.count_reg(gap.stream, tv.CREG_WINDOWS), len(gap.frames))
    tail.read(tv.count_reg(gap.stream, tv.CREG_ITERATIONS),
              sum(f.result.iterations for f in gap.frames))
    tail.read(tv.REG_DROPPED, 0)
    tail.read(tv.REG_IRQ_STATUS, tv.irq_expected(errors, frames), tv.IRQ_CHECKED)
    for feed in feeds:
        for _, offset in ts.COUNTERS:
            ts.dump(tail, tv.count_reg(feed.stream, offset))
    ts.dump(tail, tv.REG_IRQ_STATUS)
    ts.dump(tail, tv.REG_ERRLOG_LEVEL)

    out = [f"# {spec.get('title', 'deadline edges')}", "CHECK_TRUNC", "CHECK_DEADLINES",
           "EXPECT_DEADLINE_EDGES " + " ".join(str(d) for d in EDGE_DELTAS)]
    gap_windows = [(2 * pair, 2 * pair + 1) for _, pair in gap.completing]
    out.append("EDGE_WINDOWS gap_first " + " ".join(f"{gap.stream}:{w}" for w, _ in gap_windows))
    out.append("EDGE_WINDOWS gap_second " + " ".join(f"{gap.stream}:{w}" for _, w in gap_windows))
    out += [f"NEVER_DISPATCHED {gap.stream} {wseq}" for wseq in gap.never]
    out += host.lines + lines + tail.lines
    out += [tv.frame_line(frame) for frame in frames]
    out += [tv.err_line(entry) for entry in errors]
    out.append(f"DONE_AFTER {end + tail.cycles}")

    summary = []
    for item in timed:
        its = [f.result.iterations for f in item.feed.frames]
        summary.append(f"stream {item.stream}: {item.feed.window_count} windows, iterations {its}, "
                       f"windows ready at {[item.times[i] for i in item.window_packets()]}")
    summary.append(f"gap stream {gap.stream}: {len(gap.frames)} windows, iterations "
                   f"{[f.result.iterations for f in gap.frames]}, pairs ready at "
                   f"{[gap.times[i] for i, _ in gap.completing]}")
    return out, summary, frames


tv.SCENARIOS.update({
    "deadline_edges": scenario_deadline_edges,
})
