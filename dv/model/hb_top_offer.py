"""Trains of window announcements beside idle engines, with every round sent at a chosen cycle."""

import hb_sched_model as sm
import hb_stream as hs
import hb_top_share as ts
import hb_top_vectors as tv
from hb_top_faults import SETTLE_CYCLES
from hb_top_vectors import Host, ScenarioError

# a window every four rounds
WINDOW_STEP = hs.COMMIT_ROUNDS
# cycles between two sweeps of rounds that complete no window
SWEEP_CYCLES = 40
# idle cycles ahead of a sweep that completes windows, so every engine is idle again
TRAIN_GAP = 3000
# a period register this short puts a window past its dispatch limit at once
FOLD_PERIOD = 1
# after the sweep of the folded windows, so that every one of them is announced first
FOLD_SETTLE = 300
# after the last sweep: the commits and the final reads
TAIL_CYCLES = 8000


def completes_window(r):
    return r >= hs.ROUNDS - 1 and (r - hs.ROUNDS + 1) % WINDOW_STEP == 0


def packet_cycles(feed):
    return 1 + hs.beats_for(feed.code_class.m)


def sweep_cycles(feeds):
    """(start of each sweep, relative to the first) for the rounds of every stream."""
    rounds = max(feed.spec["rounds"] for feed in feeds)
    length = sum(packet_cycles(feed) for feed in feeds)
    gap = max(SWEEP_CYCLES, length + 8)
    starts = []
    at = 0
    for r in range(rounds):
        if r:
            at += TRAIN_GAP if completes_window(r) else gap
        starts.append(at)
    return starts


def timed_packets(feeds, start):
    """(cycle, stream, round, packet) of every round: each sweep sends the streams back to back
    in stream order."""
    starts = sweep_cycles(feeds)
    packets = []
    offset = 0
    for feed in sorted(feeds, key=lambda f: f.stream):
        for r, _, drop, packet in feed.run.packets():
            if not drop:
                packets.append((start + starts[r] + offset, feed.stream, r, packet))
        offset += packet_cycles(feed)
    packets.sort(key=lambda item: (item[0], item[1]))
    return packets


def scenario_offer_train(spec):
    """Sweeps of one round of every stream, and after an idle gap the sweep that completes a
    window of each, so that the windows are announced a packet apart while the engines are idle.

    With fold_windows, the first windows of every stream are due at once (a period register of
    1) and are committed without an engine, and the host writes the scenario's period back
    before the next train.
    """
    host = Host()
    tables = tv.ClassTables()
    host.read(tv.REG_ID, tv.ID_VALUE)
    _, feeds = ts.build_feeds(spec, host, tables)
    period = spec.get("period", ts.ROUND_PERIOD)
    folds = spec.get("fold_windows", 0)
    if folds and not all(feed.loose for feed in feeds):
        raise ScenarioError("a folded window leaves a timing-dependent carry, so every stream "
                            "is loose")
    for feed in feeds:
        own = FOLD_PERIOD if folds else feed.spec.get("period_register", period)
        tv.configure_stream(host, feed.stream, feed.spec, own)
    for feed in feeds:
        tv.enable_stream(host, feed.stream, feed.model)

    start = host.latest() + SETTLE_CYCLES
    packets = timed_packets(feeds, start)
    last = packets[-1][0]
    if any(feed.window_count <= folds for feed in feeds):
        raise ScenarioError("every stream needs a window after the folded ones")

    # The final reads count from the end of the host's own records, which may be long
    # before start.
    since = host.earliest()

    # period set back once every folded window has been announced
    if folds:
        last_folded = hs.ROUNDS - 1 + WINDOW_STEP * (folds - 1)
        final = max(feeds, key=lambda f: f.stream)
        rounds = [packet for _, _, drop, packet in final.run.packets() if not drop]
        beats = sum(len(packet.beats) for packet in rounds[:last_folded + 1])
        host.lines.append(f"WAIT_BEATS {final.stream} {beats}")
        host.wait(FOLD_SETTLE)
        since = max(c for c, s, r, _ in packets if s == final.stream and r == last_folded)
        since += FOLD_SETTLE
        for feed in feeds:
            host.write(tv.stream_reg(feed.stream, tv.SREG_PERIOD),
                       feed.spec.get("period_register", period))
        trains = [c for c, _, r, _ in packets if r == last_folded + WINDOW_STEP]
        spare = min(trains) - max(c for c, _, r, _ in packets if r == last_folded)
        if spare < FOLD_SETTLE + tv.HOST_ACCESS_MAX * (len(feeds) + 1):
            raise ScenarioError(f"only {spare} cycles between the folded windows and the next "
                                "train for the period writes")

    tail = Host()
    tail.wait(last + TAIL_CYCLES - since)
    ts.final_reads(tail, feeds)
    lines = [f"# {spec.get('title', 'offer train')}", "CHECK_LATE"] + host.lines
    lines += [tv.packet_line(cycle, packet) for cycle, _, _, packet in packets]
    lines += tail.lines
    frames = []
    for feed in feeds:
        if feed.loose:
            lines.append(f"LOOSE {feed.stream} 0 {feed.window_count} {feed.frame_beats()}")
            lines.append(f"ERR_OPTIONAL {hs.ERR_DEADLINE} {feed.stream}")
        else:
            lines += [tv.frame_line(frame) for frame in feed.frames]
            frames += feed.frames
    lines.append(f"DONE_AFTER {last + TAIL_CYCLES + SETTLE_CYCLES}")

    summary = []
    for r in sorted({r for _, _, r, _ in packets if completes_window(r)}):
        sent = [c for c, _, rr, _ in packets if rr == r]
        summary.append(f"round {r}: {len(sent)} packets from cycle {min(sent)} to {max(sent)}, "
                       f"completing window {(r - hs.ROUNDS + 1) // WINDOW_STEP} of every stream")
    for feed in feeds:
        summary.append(f"stream {feed.stream} weight {feed.spec.get('weight', 1)} period "
                       f"register {feed.spec.get('period_register', period)}: "
                       f"{feed.window_count} windows, iterations "
                       f"{[f.result.iterations for f in feed.frames] or 'after the run'}")
    return lines, summary, frames


tv.SCENARIOS.update({
    "offer_train": scenario_offer_train,
})
