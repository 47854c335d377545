"""Directed scenarios of the stop rules, with every round sent at a chosen cycle."""

import hb_stream as hs
import hb_top_share as ts
import hb_top_vectors as tv
from hb_top_faults import SETTLE_CYCLES
from hb_top_vectors import Host

# after the last round: four periods to the last deadline, and the commits
TAIL_CYCLES = 40000


def scenario_stops(spec):
    """Streams whose rounds start at their own cycle and follow at their own spacing.

    The round period register stays at the scenario's period, so a window's
    deadline is its ready time plus four periods however fast its rounds came.
    """
    host = Host()
    tables = tv.ClassTables()
    host.read(tv.REG_ID, tv.ID_VALUE)
    _, feeds = ts.build_feeds(spec, host, tables)
    period = spec.get("period", ts.ROUND_PERIOD)
    for feed in feeds:
        tv.configure_stream(host, feed.stream, feed.spec, period)
    for feed in feeds:
        tv.enable_stream(host, feed.stream, feed.model)

    # host waits after this point are counted from start
    start = host.latest() + SETTLE_CYCLES
    packets = []
    for feed in feeds:
        first = feed.spec.get("first", 0)
        spacing = feed.spec.get("spacing", period)
        for r, _, drop, packet in feed.run.packets():
            if not drop:
                packets.append((start + first + r * spacing, feed.stream, packet))
    packets.sort(key=lambda item: (item[0], item[1]))
    last = packets[-1][0]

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
