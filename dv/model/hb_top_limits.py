"""Top-level scenario at the host and input limits: a full error log, a busy commit, long packets."""

import numpy as np

import hb_codes as hc
import hb_stream as hs
import hb_top_vectors as tv
from hb_top_vectors import Host, ScenarioError

CLASS_STATUS_MASK = 0x1F7
LEVEL_MASK = 0x11F
LEVEL_OVERFLOW = 1 << 8
IRQ_ALL = 0x3F
IRQ_LOG_OVERFLOW = 1 << 5
SSTATUS_MASK = 0xFF07
PACKET_MARGIN = 2000
SETTLE_CYCLES = 2000

# out-of-range values of per-stream registers, each refused as BAD_VALUE
BAD_STREAM_VALUES = (
    (tv.SREG_WEIGHT, 0),
    (tv.SREG_WEIGHT, 9),
    (tv.SREG_CAP, 0),
    (tv.SREG_CAP, 201),
    (tv.SREG_SOLUTIONS, 0),
    (tv.SREG_SOLUTIONS, 5),
    (tv.SREG_PERIOD, 0),
)


def scenario_host_limits(spec):
    """Refused commits and leg lengths, a held class access, a full and overflowing error log
    and an input packet longer than 255 beats."""
    host = Host()
    tables = tv.ClassTables()
    host.read(tv.REG_ID, tv.ID_VALUE)
    errors = []

    # write-only registers read 0
    host.read(tv.REG_COUNTER_CLEAR, 0)
    host.read(tv.REG_CLASS_COMMIT, 0)

    # class 0 committed once, then its shadow copy written and committed while a second
    # commit, a class read and a stream class write arrive during the check
    cspec = spec["class_spec"]
    code_class = tv.program_class(host, tables, 0, cspec)
    code = code_class.code
    host.write(tv.class_reg(0, tv.KREG_SIZE), code.m | (code.n << 16))
    tv.write_params(host, 0, cspec, code_class.params)
    tv.write_graph(host, 0, code_class, size=False)
    tables.shadow[0] = code_class
    host.write(tv.REG_CLASS_COMMIT, 0)
    host.write(tv.REG_CLASS_COMMIT, 0, tv.RESP_SLVERR)
    host.read(tv.class_reg(0, tv.KREG_LEGLEN), code_class.params.leglen, 0x7F)
    held_stream = spec.get("held_stream", 5)
    host.write(tv.stream_reg(held_stream, tv.SREG_CLASS), 0)
    host.wait(tv.COMMIT_WAIT)
    tables.active_index[0] ^= 1
    tables.active[0], tables.shadow[0] = tables.shadow[0], tables.active[0]
    host.read(tv.REG_CLASS_STATUS, tables.status(0, hc.COMMIT_OK), CLASS_STATUS_MASK)

    # a commit of a class out of range and leg lengths out of range
    host.write(tv.REG_CLASS_COMMIT, 4, tv.RESP_SLVERR)
    errors.append((hs.ERR_BAD_VALUE, 0, tv.REG_CLASS_COMMIT))
    for leglen in (7, 65):
        host.write(tv.class_reg(0, tv.KREG_LEGLEN), leglen, tv.RESP_SLVERR)
        errors.append((hs.ERR_BAD_VALUE, 0, tv.class_reg(0, tv.KREG_LEGLEN)))
    host.read(tv.class_reg(0, tv.KREG_LEGLEN), code_class.params.leglen, 0x7F)

    # a packet of more than 255 beats for a disabled stream is dropped as BAD_LENGTH
    long_stream = spec.get("long_stream", 3)
    long_beats = spec.get("long_beats", 300)
    model = hs.StreamModel(long_stream, code.m)
    packet = hs.round_packet(long_stream, 0, np.zeros(code.m, dtype=np.uint8), code.m)
    beats = packet.beats + [(long_stream, 0x0123456789ABCDEF ^ i)
                            for i in range(long_beats - len(packet.beats))]
    long_packet = hs.Packet(beats, long_beats - 1)
    found = model.accept(long_packet)
    if found != [(hs.ERR_BAD_LENGTH, long_stream, 255)]:
        raise ScenarioError(f"the long packet gives {found}, not a BAD_LENGTH of 255 beats")
    errors += found
    packet_cycle = host.latest() + PACKET_MARGIN
    packet_lines = [tv.packet_line(packet_cycle, long_packet)]

    # the log fills to 16 entries, then two more are dropped with the overflow flag
    tail = Host()
    tail.wait(packet_cycle + long_beats + PACKET_MARGIN - host.earliest())
    tail.read(tv.REG_DROPPED, 1)
    streams = spec.get("streams", [1, 6, 12])
    stream_writes = [(stream, offset, value) for stream in streams
                     for offset, value in BAD_STREAM_VALUES]
    kept = tv.MAX_LOG - len(errors)
    if len(stream_writes) < kept + 2:
        raise ScenarioError("too few refused writes to overflow the log")
    for index, (stream, offset, value) in enumerate(stream_writes[:kept + 2]):
        tail.write(tv.stream_reg(stream, offset), value, tv.RESP_SLVERR)
        if index < kept:
            errors.append((hs.ERR_BAD_VALUE, stream, tv.stream_reg(stream, offset)))
        if index == kept - 1:
            tail.read(tv.REG_ERRLOG_LEVEL, tv.MAX_LOG, LEVEL_MASK)
    tail.read(tv.REG_ERRLOG_LEVEL, tv.MAX_LOG | LEVEL_OVERFLOW, LEVEL_MASK)
    tail.read(tv.REG_IRQ_STATUS, tv.IRQ_ERROR | IRQ_LOG_OVERFLOW, IRQ_ALL)
    tail.write(tv.REG_IRQ_STATUS, IRQ_LOG_OVERFLOW)
    tail.read(tv.REG_ERRLOG_LEVEL, tv.MAX_LOG, LEVEL_MASK)
    tail.read(tv.REG_IRQ_STATUS, tv.IRQ_ERROR, IRQ_ALL)
    tail.read(tv.stream_reg(held_stream, tv.SREG_CLASS), 0, 0x3)
    tail.read(tv.stream_reg(long_stream, tv.SREG_STATUS), 0, SSTATUS_MASK)

    lines = [f"# {spec.get('title', 'host and input limits')}"] + host.lines + packet_lines
    lines += tail.lines
    lines += [tv.err_line(entry) for entry in errors]
    lines.append(f"DONE_AFTER {host.cycles + tail.cycles + SETTLE_CYCLES}")
    summary = [f"{len(errors)} log entries kept, 2 dropped, packet of {long_beats} beats at "
               f"cycle {packet_cycle}"]
    return lines, summary, []


tv.SCENARIOS.update({
    "host_limits": scenario_host_limits,
})
