"""Directed scenarios of the stop rules, with every round sent at a chosen cycle."""

import hb_stream as hs
import hb_top_share as ts
import hb_top_vectors as tv
from hb_top_faults import SETTLE_CYCLES
from hb_top_vectors import Host

# after the last round: four periods to the last deadline, and the commits
TAIL_CYCLES = 40000


def timed_packets(feeds, start, period):
    """(cycle, stream, packet) of every round that is sent, in cycle order."""
    packets = []
    for feed in feeds:
        first = feed.spec.get("first", 0)
        spacing = feed.spec.get("spacing", period)
        pause_round, pause = feed.spec.get("pause", [0, 0])
        burst = feed.spec.get("burst", 0)
        for r, _, drop, packet in feed.run.packets():
            if not drop:
                delay = pause if pause_round and r >= pause_round else 0
                step = max(0, r - burst + 1) if burst else r
                packets.append((start + first + step * spacing + delay, feed.stream, packet))
    packets.sort(key=lambda item: (item[0], item[1]))
    return packets


def scenario_stops(spec):
    """Streams whose rounds start at their own cycle and follow at their own spacing.

    The round period register stays at the scenario's period, so a window's
    deadline is its ready time plus four periods however fast its rounds came.
    A stream may program a period register of its own, and may have it set
    back to the scenario's period once its first window is ready, so that only
    that window gets the short deadline. A stream's rounds may pause before a
    given round, its first rounds may go out in one burst at its first cycle
    with the rest following at its spacing, and the host may write one
    stream's weight once a given window of it runs.
    """
    host = Host()
    tables = tv.ClassTables()
    host.read(tv.REG_ID, tv.ID_VALUE)
    _, feeds = ts.build_feeds(spec, host, tables)
    period = spec.get("period", ts.ROUND_PERIOD)
    for feed in feeds:
        tv.configure_stream(host, feed.stream, feed.spec,
                            feed.spec.get("period_register", period))
    for feed in feeds:
        tv.enable_stream(host, feed.stream, feed.model)
    relaxed = [feed for feed in feeds if feed.spec.get("relax_period")]
    if len(relaxed) > 1:
        raise tv.ScenarioError("only one stream may have its period set back")

    # host waits after this point are counted from start
    start = host.latest() + SETTLE_CYCLES
    packets = timed_packets(feeds, start, period)
    last = packets[-1][0]

    # the write lands after the first window is ready and before the second
    for feed in relaxed:
        rounds = [packet for _, _, drop, packet in feed.run.packets() if not drop]
        if len(rounds) <= hs.ROUNDS:
            raise tv.ScenarioError(f"stream {feed.stream} needs a window after the first")
        beats = sum(len(packet.beats) for packet in rounds[:hs.ROUNDS])
        host.lines.append(f"WAIT_BEATS {feed.stream} {beats}")
        host.write(tv.stream_reg(feed.stream, tv.SREG_PERIOD), period)

    # period registers written between two rounds of a stream, in the order given
    for write in spec.get("period_writes", []):
        feed = next(f for f in feeds if f.stream == write["stream"])
        sent = [packet for r, _, drop, packet in feed.run.packets()
                if not drop and r < write["round"]]
        host.lines.append(f"WAIT_BEATS {feed.stream} {sum(len(p.beats) for p in sent)}")
        host.write(tv.stream_reg(feed.stream, tv.SREG_PERIOD), write["period"])

    # a weight written while one of the stream's windows runs
    change = spec.get("weight_change")
    if change:
        host.lines.append(f"WAIT_ENGINE RUN {change['stream']} {change['after_window']} "
                          f"{change.get('delay', 0)}")
        host.write(tv.stream_reg(change["stream"], tv.SREG_WEIGHT), change["weight"])

    tail = Host()
    tail.wait(last + TAIL_CYCLES - start)
    ts.final_reads(tail, feeds)
    lines = [f"# {spec.get('title', 'stop rules')}", "CHECK_LATE"] + host.lines
    lines += [tv.packet_line(cycle, packet) for cycle, _, packet in packets]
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
    summary = [f"stream {feed.stream} weight {feed.spec.get('weight', 1)}: first round at "
               f"{start + feed.spec.get('first', 0)}, {feed.window_count} windows, iterations "
               f"{[f.result.iterations for f in feed.frames] or 'after the run'}"
               for feed in feeds]
    return lines, summary, frames


tv.SCENARIOS.update({
    "stops": scenario_stops,
})
