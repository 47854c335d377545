"""Top-level scenarios driven mostly from the host: every register, and a busy class copy."""

import hb_codes as hc
import hb_formats as fmt
import hb_sched_model as sm
import hb_stream as hs
import hb_top_vectors as tv
from hb_top_vectors import Host, ScenarioError

STREAMS = 16
CLASSES = 4
COMMIT_NONE = 15
SETTLE_CYCLES = 2000

# A full iteration takes 69 cycles, so a window at its cap cannot end sooner
# than this after dispatch.
MIN_ITERATION_CYCLES = 69

STATUS_READY = 0x1
STATUS_MASK = 0xF1
IRQ_ALL = 0x3F
CLASS_STATUS_MASK = 0x1F7
SSTATUS_MASK = 0xFF07

# per-stream registers: offset, reset value, field mask
STREAM_RESET = (
    (tv.SREG_ENABLE, 0, 0x1),
    (tv.SREG_CLASS, 0, 0x3),
    (tv.SREG_WEIGHT, 1, 0xF),
    (tv.SREG_CAP, 200, 0xFF),
    (tv.SREG_SOLUTIONS, 1, 0x7),
    (tv.SREG_PERIOD, 4000, 0xFFFFFF),
    (tv.SREG_SEED, 0, 0xFFFFFFFF),
    (tv.SREG_STATUS, 0, SSTATUS_MASK),
)
COUNTERS = (tv.CREG_WINDOWS, tv.CREG_ITERATIONS, tv.CREG_PREEMPTIONS, tv.CREG_MISSES,
            tv.CREG_UNCONVERGED)

# in-range values at both ends of each field
STREAM_VALUES = (
    (tv.SREG_WEIGHT, 8, 0xF),
    (tv.SREG_CAP, 1, 0xFF),
    (tv.SREG_SOLUTIONS, 4, 0x7),
    (tv.SREG_PERIOD, 0xFFFFFF, 0xFFFFFF),
    (tv.SREG_SEED, 0xA5C3F00F, 0xFFFFFFFF),
    (tv.SREG_WEIGHT, 1, 0xF),
    (tv.SREG_CAP, 200, 0xFF),
    (tv.SREG_SOLUTIONS, 1, 0x7),
    (tv.SREG_PERIOD, 1, 0xFFFFFF),
)


def reset_reads(host, tables):
    host.read(tv.REG_ID, tv.ID_VALUE)
    host.read(tv.REG_STATUS, STATUS_READY, STATUS_MASK)
    host.read(tv.REG_IRQ_STATUS, 0, IRQ_ALL)
    host.read(tv.REG_IRQ_ENABLE, 0, IRQ_ALL)
    host.read(tv.REG_ERRLOG, 0)
    host.read(tv.REG_ERRLOG_LEVEL, 0, 0x11F)
    host.read(tv.REG_DROPPED, 0)
    for cls in range(CLASSES):
        host.read(tv.REG_CLASS_STATUS + 4 * cls, tables.status(cls, COMMIT_NONE),
                  CLASS_STATUS_MASK)
    for stream in range(STREAMS):
        for offset, value, mask in STREAM_RESET:
            host.read(tv.stream_reg(stream, offset), value, mask)
        for offset in COUNTERS:
            host.read(tv.count_reg(stream, offset), 0)


def read_only_writes(host):
    """Writes to read-only registers are refused without a log entry."""
    for addr in (tv.REG_ID, tv.REG_STATUS, tv.REG_ERRLOG, tv.REG_ERRLOG_LEVEL, tv.REG_DROPPED,
                 tv.REG_CLASS_STATUS + 8, tv.stream_reg(11, tv.SREG_STATUS),
                 tv.count_reg(11, tv.CREG_WINDOWS), tv.count_reg(11, tv.CREG_MISSES)):
        host.write(addr, 0x1, tv.RESP_SLVERR)


def class_readback(host, cls, code_class):
    """Every field of a shadow copy reads back as written."""
    params = code_class.params
    host.read(tv.class_reg(cls, tv.KREG_SIZE), code_class.m | (code_class.n << 16), 0x01FF00FF)
    host.read(tv.class_reg(cls, tv.KREG_OFFSET), params.offset, 0xF)
    host.read(tv.class_reg(cls, tv.KREG_GAMMA0), fmt.gamma_encode(params.gamma0), 0x3F)
    host.read(tv.class_reg(cls, tv.KREG_LEGLEN), params.leglen, 0x7F)
    for i in range(4):
        word = 0
        for j in range(4):
            word |= fmt.gamma_encode(params.gamma_table[4 * i + j]) << (8 * j)
        host.read(tv.class_reg(cls, tv.KREG_GAMMA_TABLE + 4 * i), word, 0x3F3F3F3F)
    for b, row in enumerate(code_class.schedule.rows):
        for j in range(8):
            host.read(tv.sched_reg(cls, b, j), (row >> (32 * j)) & 0xFFFFFFFF)


def scenario_registers(spec):
    """Reset value and read-back of every register, with no traffic."""
    host = Host()
    tables = tv.ClassTables()
    reset_reads(host, tables)

    # global read-write and write-one-to-clear registers
    for value in (IRQ_ALL, 0x15, 0):
        host.write(tv.REG_IRQ_ENABLE, value)
        host.read(tv.REG_IRQ_ENABLE, value, IRQ_ALL)
    host.write(tv.REG_IRQ_STATUS, IRQ_ALL)
    host.read(tv.REG_IRQ_STATUS, 0, IRQ_ALL)
    host.write(tv.REG_COUNTER_CLEAR, 0xFFFF)
    read_only_writes(host)

    # per-stream values at the ends of their ranges
    for stream in spec.get("streams", [0, 7, 15]):
        for offset, value, mask in STREAM_VALUES:
            host.write(tv.stream_reg(stream, offset), value)
            host.read(tv.stream_reg(stream, offset), value, mask)

    # a class shadow copy read back before its commit, then a stream on it
    cspec = spec["class_spec"]
    cls = cspec["class"]
    code = hc.make_code(cspec["code"], cspec.get("basis", "X"))
    code_class = hs.make_class(code, tv.class_params(cspec))
    host.comment(f"class {cls}: {code.name} basis {code.basis}, read back before the commit")
    host.write(tv.class_reg(cls, tv.KREG_SIZE), code.m | (code.n << 16))
    tv.write_params(host, cls, cspec, code_class.params)
    tv.write_graph(host, cls, code_class, size=False)
    class_readback(host, cls, code_class)
    tables.shadow[cls] = code_class
    tv.commit(host, tables, cls, hc.COMMIT_OK)

    stream = spec.get("enable_stream", 7)
    host.write(tv.stream_reg(stream, tv.SREG_CLASS), cls)
    host.read(tv.stream_reg(stream, tv.SREG_CLASS), cls, 0x3)
    for epoch in (1, 2):
        host.write(tv.stream_reg(stream, tv.SREG_ENABLE), 1)
        host.read(tv.stream_reg(stream, tv.SREG_ENABLE), 1, 0x1)
        host.read(tv.stream_reg(stream, tv.SREG_STATUS), 1 | (epoch << 8), SSTATUS_MASK)
        host.write(tv.stream_reg(stream, tv.SREG_ENABLE), 0)
        host.read(tv.stream_reg(stream, tv.SREG_ENABLE), 0, 0x1)
        host.read(tv.stream_reg(stream, tv.SREG_STATUS), epoch << 8, SSTATUS_MASK)

    # a zero written to a disabled stream enables nothing and keeps the epoch
    host.write(tv.stream_reg(stream, tv.SREG_ENABLE), 0)
    host.read(tv.stream_reg(stream, tv.SREG_ENABLE), 0, 0x1)
    host.read(tv.stream_reg(stream, tv.SREG_STATUS), 2 << 8, SSTATUS_MASK)

    host.read(tv.REG_ERRLOG_LEVEL, 0, 0x11F)
    host.read(tv.REG_IRQ_STATUS, 0, IRQ_ALL)
    host.read(tv.REG_DROPPED, 0)
    lines = [f"# {spec.get('title', 'registers')}"] + host.lines
    lines.append(f"DONE_AFTER {host.cycles + SETTLE_CYCLES}")
    reads = sum(1 for line in host.lines if line.startswith("REG_R"))
    writes = sum(1 for line in host.lines if line.startswith("REG_W"))
    return lines, [f"{reads} reads, {writes} writes"], []


def scenario_copy_busy(spec):
    """A write into a shadow copy that a running window still references."""
    host = Host()
    tables = tv.ClassTables()
    host.read(tv.REG_ID, tv.ID_VALUE)
    cspec = spec["class_spec"]

    # both copies of class 0 hold the same graph, so a later commit of new
    # parameters alone passes the commit check
    old = tv.program_class(host, tables, 0, cspec)
    tv.program_class(host, tables, 0, cspec)
    new_spec = dict(cspec, **spec["rewrite"])
    new_params = tv.class_params(new_spec)

    holder_spec = spec["holder"]
    holder = tv.StreamPlan(holder_spec["stream"], holder_spec, old).play()
    if len(holder.frames) != 1 or not holder.frames[0].result.unconverged:
        raise ScenarioError("the holding stream must have one window that runs to its cap")
    tv.configure_stream(host, holder.stream, holder_spec, tv.MAX_PERIOD)
    tv.enable_stream(host, holder.stream, holder.model)

    # Times count from the start of the rounds, which is also where the
    # records below start.
    period, jitter = holder_spec["period"], holder_spec["jitter"]
    last_round = hs.ROUNDS - 1
    ready_min = last_round * (period - jitter)
    ready_max = jitter + last_round * (period + jitter) + 100
    result = holder.frames[0].result
    end_min = ready_min + MIN_ITERATION_CYCLES * result.iterations
    end_max = ready_max + int(1.5 * sm.window_cycles(result.iterations, result.legs))

    after = Host()
    after.wait(ready_max + sm.LOAD_CYCLES + SETTLE_CYCLES)
    tv.write_params(after, 0, new_spec, new_params)
    tables.shadow[0] = hs.make_class(old.code, new_params)
    tables.hold(holder.stream, 0)
    tv.commit(after, tables, 0, hc.COMMIT_OK)
    response = tables.write_response(0)
    after.write(tv.class_reg(0, tv.KREG_OFFSET), new_params.offset, response)
    errors = [(hs.ERR_COPY_BUSY, 0, None)] if response == tv.RESP_SLVERR else []
    if spec.get("busy_schedule_write"):
        after.write(tv.sched_reg(0, 0, 0), old.schedule.rows[0] & 0xFFFFFFFF, response)
        if response == tv.RESP_SLVERR:
            errors.append((hs.ERR_COPY_BUSY, 0, None))
    refused_by = after.latest()
    if refused_by + SETTLE_CYCLES >= end_min:
        raise ScenarioError("the refused write may come after the holding window ends")

    # once the window is committed the copy can be written again
    after.wait(max(0, end_max + SETTLE_CYCLES - after.earliest()))
    tables.release(holder.stream)
    after.read(tv.REG_CLASS_STATUS, tables.status(0, hc.COMMIT_OK), CLASS_STATUS_MASK)
    after.write(tv.class_reg(0, tv.KREG_OFFSET), new_params.offset, tables.write_response(0))
    tv.final_reads(after, [holder], errors, tv.irq_expected(errors, holder.frames))

    lines = [f"# {spec.get('title', 'copy busy')}"] + host.lines
    lines.append(f"TIMING {holder.stream} {period} {jitter}")
    lines += holder.round_lines()
    lines += after.lines
    lines += [tv.frame_line(frame) for frame in holder.frames]
    lines += [tv.err_line(entry) for entry in errors]
    lines.append(f"DONE_AFTER {host.cycles + after.cycles + SETTLE_CYCLES}")
    summary = [f"holder iterations {result.iterations}, refused write by cycle {refused_by} "
               f"of the rounds, window ends after {end_min}"]
    return lines, summary, holder.frames


tv.SCENARIOS.update({
    "registers": scenario_registers,
    "copy_busy": scenario_copy_busy,
})
