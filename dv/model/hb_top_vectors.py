"""Top-level scenarios: host programming, rounds, expected frames and error-log entries."""

import numpy as np

import hb_codes as hc
import hb_engine as he
import hb_formats as fmt
import hb_gf2
import hb_sched_model as sm
import hb_stream as hs

# host register map
REG_ID = 0x0000
REG_STATUS = 0x0004
REG_IRQ_STATUS = 0x0008
REG_IRQ_ENABLE = 0x000C
REG_ERRLOG = 0x0010
REG_ERRLOG_LEVEL = 0x0014
REG_COUNTER_CLEAR = 0x0018
REG_DROPPED = 0x001C
REG_CLASS_COMMIT = 0x0020
REG_INPUT_MODE = 0x0024
REG_CLASS_STATUS = 0x0040
REG_STREAM_BASE = 0x0100
REG_COUNT_BASE = 0x0400
REG_CLASS_BASE = 0x0800
REG_SOFT_PRIOR = 0x0A00
REG_SCHED_BASE = 0x4000
ID_VALUE = 0x48425031

SREG_ENABLE = 0x00
SREG_CLASS = 0x04
SREG_WEIGHT = 0x08
SREG_CAP = 0x0C
SREG_SOLUTIONS = 0x10
SREG_PERIOD = 0x14
SREG_SEED = 0x18
SREG_STATUS = 0x1C

CREG_WINDOWS = 0x00
CREG_ITERATIONS = 0x04
CREG_PREEMPTIONS = 0x08
CREG_MISSES = 0x0C
CREG_UNCONVERGED = 0x10

KREG_SIZE = 0x00
KREG_OFFSET = 0x04
KREG_GAMMA0 = 0x08
KREG_LEGLEN = 0x0C
KREG_PRIOR = 0x10
KREG_GAMMA_TABLE = 0x20

SOFT_ENTRIES = 16

IRQ_ERROR = 1 << 0
IRQ_SYNC_LOST = 1 << 1
IRQ_UNCONV = 1 << 3
IRQ_INTEGRITY = 1 << 4
IRQ_LOG_OVERFLOW = 1 << 5
IRQ_CHECKED = IRQ_ERROR | IRQ_SYNC_LOST | IRQ_UNCONV | IRQ_INTEGRITY | IRQ_LOG_OVERFLOW

RESP_OKAY = 0
RESP_SLVERR = 2

MAX_PERIOD = (1 << 24) - 1
COMMIT_WAIT = 1000
HOST_ACCESS_CYCLES = 12
# A slow bound for one host access, used where packets at fixed cycles must
# come after host records.
HOST_ACCESS_MAX = 40
MAX_LOG = 16


class ScenarioError(RuntimeError):
    pass


def stream_reg(stream, offset):
    return REG_STREAM_BASE + 0x20 * stream + offset


def count_reg(stream, offset):
    return REG_COUNT_BASE + 0x20 * stream + offset


def class_reg(cls, offset):
    return REG_CLASS_BASE + 0x40 * cls + offset


def sched_reg(cls, b, j):
    return REG_SCHED_BASE + 0x1000 * cls + 0x20 * b + 4 * j


def soft_prior_reg(cls, entry):
    return REG_SOFT_PRIOR + 0x40 * cls + 4 * entry


class Host:
    """Host records in file order, with a rough count of the cycles they take."""

    def __init__(self):
        self.lines = []
        self.cycles = 0
        self.accesses = 0
        self.waited = 0

    def write(self, addr, data, resp=RESP_OKAY):
        self.lines.append(f"REG_W {addr:04X} {data & 0xFFFFFFFF:08X} {resp}")
        self.cycles += HOST_ACCESS_CYCLES
        self.accesses += 1

    def read(self, addr, data, mask=0xFFFFFFFF, resp=RESP_OKAY):
        self.lines.append(f"REG_R {addr:04X} {data & mask:08X} {mask:08X} {resp}")
        self.cycles += HOST_ACCESS_CYCLES
        self.accesses += 1

    def wait(self, cycles):
        self.lines.append(f"WAIT {cycles}")
        self.cycles += cycles
        self.waited += cycles

    def earliest(self):
        """No host record can have ended before this cycle."""
        return self.waited

    def latest(self):
        """Every host record so far has ended by this cycle."""
        return self.waited + HOST_ACCESS_MAX * self.accesses

    def comment(self, text):
        self.lines.append(f"# {text}")


class ClassTables:
    """The host's view of the four class copies."""

    def __init__(self):
        self.active_index = [0] * 4
        self.valid = [False] * 4
        self.active = [None] * 4     # CodeClass of the active copy
        self.shadow = [None] * 4     # what was last written into the shadow copy
        self.references = {}         # copy id held by each stream's window in flight
        # converted soft priors of each copy id, which reset to the zero prior
        self.soft = [[fmt.PRIOR_ZERO] * SOFT_ENTRIES for _ in range(8)]

    def copy_id(self, cls, shadow=False):
        return 2 * cls + (self.active_index[cls] ^ int(shadow))

    def hold(self, stream, cls):
        """The stream's window is dispatched on the class's active copy.

        A window references its copy from its dispatch until it is committed
        or retired, so a saved window still holds it while it waits to resume.
        """
        self.references[stream] = self.copy_id(cls)

    def release(self, stream):
        self.references.pop(stream, None)

    def shadow_referenced(self, cls):
        return self.copy_id(cls, shadow=True) in self.references.values()

    def write_response(self, cls):
        """Response to a host write into the class's shadow copy (COPY_BUSY when held)."""
        return RESP_SLVERR if self.shadow_referenced(cls) else RESP_OKAY

    def soft_write(self, cls, entry, bits):
        """Response and log entry of a SOFT_PRIOR write into the class's shadow copy."""
        addr = soft_prior_reg(cls, entry)
        if self.shadow_referenced(cls):
            return RESP_SLVERR, (hs.ERR_COPY_BUSY, 0, addr)
        try:
            prior = fmt.prior_from_bits(bits)
        except fmt.PriorRefused:
            return RESP_SLVERR, (hs.ERR_PRIOR_INVALID, 0, addr)
        self.soft[self.copy_id(cls, shadow=True)][entry] = prior
        return RESP_OKAY, None

    def soft_table(self, cls, shadow=False):
        """The 16 converted soft priors of the class's active (or shadow) copy."""
        return list(self.soft[self.copy_id(cls, shadow)])

    def status(self, cls, result):
        return ((self.active_index[cls] << 1) | (int(self.valid[cls]) << 2) | (result << 4)
                | (int(self.shadow_referenced(cls)) << 8))


class InputMode:
    """The host's view of INPUT_MODE, where bit s set means stream s takes soft round packets."""

    def __init__(self):
        self.bits = 0

    def write(self, value, enabled):
        """Response and log entry of a write while the streams in the mask enabled are enabled.

        A write that flips the bit of an enabled stream is refused whole.
        """
        value &= 0xFFFFFFFF
        if value >> 16:
            return RESP_SLVERR, (hs.ERR_BAD_VALUE, 0, REG_INPUT_MODE)
        if (value ^ self.bits) & enabled:
            return RESP_SLVERR, (hs.ERR_MODE_REFUSED, 0, REG_INPUT_MODE)
        self.bits = value
        return RESP_OKAY, None


def prior_bits(value):
    if isinstance(value, str):
        return int(value, 16)
    return fmt.float_to_bits(value)


def class_params(spec):
    priors = [fmt.prior_from_bits(prior_bits(p)) for p in spec["priors"]]
    params = he.ClassParams(priors, spec.get("offset", 0), spec.get("gamma0", 0),
                            list(spec.get("gamma_table", [0] * 16)), spec.get("leglen", 8))
    # a soft table left unwritten keeps its reset value, the zero prior
    params.soft_priors = [fmt.PRIOR_ZERO] * SOFT_ENTRIES
    if "soft_priors" in spec:
        params.soft_priors = [fmt.prior_from_bits(prior_bits(p)) for p in spec["soft_priors"]]
    return params


def write_params(host, cls, spec, params):
    host.write(class_reg(cls, KREG_OFFSET), params.offset)
    host.write(class_reg(cls, KREG_GAMMA0), fmt.gamma_encode(params.gamma0))
    host.write(class_reg(cls, KREG_LEGLEN), params.leglen)
    for i, p in enumerate(spec["priors"]):
        host.write(class_reg(cls, KREG_PRIOR + 4 * i), prior_bits(p))
    for i in range(4):
        word = 0
        for j in range(4):
            word |= fmt.gamma_encode(params.gamma_table[4 * i + j]) << (8 * j)
        host.write(class_reg(cls, KREG_GAMMA_TABLE + 4 * i), word)
    for i, prior in enumerate(params.priors):
        host.read(class_reg(cls, KREG_PRIOR + 4 * i), prior, 0x1FF)
    if "soft_priors" in spec:
        for k, p in enumerate(spec["soft_priors"]):
            host.write(soft_prior_reg(cls, k), prior_bits(p))
        for k, prior in enumerate(params.soft_priors):
            host.read(soft_prior_reg(cls, k), prior, 0x1FF)


def write_soft_priors(host, tables, cls, values, errors):
    """SOFT_PRIOR writes of the class's shadow copy, entry k = values[k], each read back.

    A value is a probability or the hex text of its binary32 bits. Refused
    writes add their log entry to errors.
    """
    for entry, value in enumerate(values):
        bits = prior_bits(value)
        resp, error = tables.soft_write(cls, entry, bits)
        host.write(soft_prior_reg(cls, entry), bits, resp)
        if error is not None:
            errors.append(error)
        host.read(soft_prior_reg(cls, entry), tables.soft_table(cls, shadow=True)[entry], 0x1FF)


def write_soft_priors(host, tables, cls, values, errors):
    """SOFT_PRIOR writes of the class's shadow copy, entry k = values[k], each read back.

    A value is a probability or the hex text of its binary32 bits. Refused
    writes add their log entry to errors.
    """
    for entry, value in enumerate(values):
        bits = prior_bits(value)
        resp, error = tables.soft_write(cls, entry, bits)
        host.write(soft_prior_reg(cls, entry), bits, resp)
        if error is not None:
            errors.append(error)
        host.read(soft_prior_reg(cls, entry), tables.soft_table(cls, shadow=True)[entry], 0x1FF)


def write_graph(host, cls, code_class=None, rows=None, n=None, m=None, size=True):
    rows = code_class.schedule.rows if rows is None else rows
    n = code_class.n if n is None else n
    m = code_class.m if m is None else m
    if size:
        host.write(class_reg(cls, KREG_SIZE), m | (n << 16))
    for b, row in enumerate(rows):
        for j in range(8):
            host.write(sched_reg(cls, b, j), (row >> (32 * j)) & 0xFFFFFFFF)


def commit(host, tables, cls, result):
    host.write(REG_CLASS_COMMIT, cls)
    host.wait(COMMIT_WAIT)
    if result == hc.COMMIT_OK:
        tables.active_index[cls] ^= 1
        tables.valid[cls] = True
        tables.active[cls], tables.shadow[cls] = tables.shadow[cls], tables.active[cls]
    host.read(REG_CLASS_STATUS + 4 * cls, tables.status(cls, result), 0x1F7)


def program_class(host, tables, cls, spec):
    code = hc.make_code(spec["code"], spec.get("basis", "X"))
    params = class_params(spec)
    code_class = hs.make_class(code, params)
    host.comment(f"class {cls}: {code.name} basis {code.basis}")
    host.write(class_reg(cls, KREG_SIZE), code.m | (code.n << 16))
    write_params(host, cls, spec, params)
    write_graph(host, cls, code_class, size=False)
    tables.shadow[cls] = code_class
    commit(host, tables, cls, hc.COMMIT_OK)
    return code_class


def configure_stream(host, stream, spec, period_reg):
    host.write(stream_reg(stream, SREG_CLASS), spec["class"])
    host.write(stream_reg(stream, SREG_CAP), spec.get("cap", 200))
    host.write(stream_reg(stream, SREG_SOLUTIONS), spec.get("solutions", 1))
    host.write(stream_reg(stream, SREG_SEED), spec.get("seed", 0))
    host.write(stream_reg(stream, SREG_WEIGHT), spec.get("weight", 1))
    host.write(stream_reg(stream, SREG_PERIOD), period_reg)


def enable_stream(host, stream, model):
    host.write(stream_reg(stream, SREG_ENABLE), 1)
    host.read(stream_reg(stream, SREG_STATUS), 1 | (model.epoch << 8), 0xFF03)


def round_line(stream, seq, drop, packet):
    beats = " ".join(f"{tdest:X}:{data:016X}" for tdest, data in packet.beats)
    return f"ROUND {stream} {seq} {int(drop)} {len(packet.beats)} {packet.tlast} {beats}"


def packet_line(cycle, packet):
    beats = " ".join(f"{tdest:X}:{data:016X}" for tdest, data in packet.beats)
    return f"PKT {cycle} {len(packet.beats)} {packet.tlast} {beats}"


def frame_line(frame):
    beats = " ".join(f"{beat:016X}" for beat in frame.beats)
    return f"FRAME {frame.stream} {len(frame.beats)} {beats}"


def err_line(entry):
    code, stream, detail = entry
    text = "*" if detail is None else f"{detail & 0xFFFF:04X}"
    return f"ERR {code} {stream} {text}"


def verify_frame(frame, code_class):
    """A converged frame must reproduce its committed events."""
    if frame.result.unconverged:
        return
    h = code_class.code.h()
    if not hb_gf2.reproduces_events(h, frame.data_correction, frame.meas_flips, frame.carry_in,
                                    frame.events):
        raise ScenarioError(f"stream {frame.stream} window {frame.wseq}: converged frame does "
                            "not reproduce its events")


class StreamPlan:
    """One stream's rounds through the model: packets, drops, frames and log entries."""

    def __init__(self, stream, spec, code_class):
        self.stream = stream
        self.spec = spec
        self.code_class = code_class
        self.model = hs.StreamModel(stream, code_class.m)
        self.model.enable()
        self.run = hs.StreamRun(stream, code_class, spec["rounds"], spec.get("p", 0.0),
                                spec.get("q", spec.get("p", 0.0)), spec.get("noise_seed", stream),
                                spec.get("first_seq", 0), set(spec.get("drops", [])),
                                padding_ones=spec.get("padding_ones", False)).generate()
        self.frames = []
        self.errors = []
        self.jobs = []

    def play(self):
        """Feed every round and decode the windows as they become ready."""
        for r, seq, drop, packet in self.run.packets():
            if drop:
                continue
            self.errors += self.model.accept(packet)
            for window in self.model.ready_windows():
                code_class = self.code_class
                frame = hs.decode_window(self.model, window, code_class, self.spec.get("seed", 0),
                                         self.spec.get("solutions", 1), self.spec.get("cap", 200),
                                         0)
                verify_frame(frame, code_class)
                self.frames.append(frame)
        return self

    def round_lines(self):
        return [round_line(self.stream, seq, drop, packet)
                for _, seq, drop, packet in self.run.packets()]


def choose_period(plans, jitter_fraction=0.05, margin=1.5):
    """Smallest round period that keeps every ring at 12 rounds or fewer and each window on time."""
    candidates = [600, 800, 1000, 1200, 1500, 2000, 2500, 3000, 4000, 5000, 6000, 8000, 10000,
                  12000, 16000, 20000]
    for period in candidates:
        jitter = int(period * jitter_fraction)
        jobs = []
        arrivals = {}
        for plan in plans:
            times = [(r + 1) * (period + jitter) for r in range(plan.spec["rounds"])]
            arrivals[plan.stream] = times
            for frame in plan.frames:
                ready = times[4 * frame.wseq + 7]
                cost = int(margin * sm.window_cycles(frame.result.iterations, frame.result.legs))
                jobs.append(sm.WindowJob(plan.stream, frame.wseq, ready, cost,
                                         frame.result.iterations, period))
        run = sm.simulate(jobs)
        by_stream = {}
        for job in jobs:
            by_stream.setdefault(job.stream, []).append(job)
        # rounds that come early against windows that finish late
        early = {s: [(r + 1) * (period - jitter) for r in range(len(times))]
                 for s, times in arrivals.items()}
        peaks = sm.ring_peak(by_stream, early)
        if max(peaks.values(), default=0) <= 12 and not run.late():
            end = max((job.finish for job in jobs), default=0)
            last_round = max(max(t) for t in arrivals.values())
            return period, jitter, max(end, last_round)
    raise ScenarioError("no round period keeps the rings from filling")


def final_reads(host, plans, errors, irq):
    for plan in plans:
        iterations = sum(frame.result.iterations for frame in plan.frames)
        unconverged = sum(int(frame.result.unconverged) for frame in plan.frames)
        host.read(count_reg(plan.stream, CREG_WINDOWS), len(plan.frames))
        host.read(count_reg(plan.stream, CREG_ITERATIONS), iterations)
        host.read(count_reg(plan.stream, CREG_UNCONVERGED), unconverged)
    host.read(REG_ERRLOG_LEVEL, min(len(errors), MAX_LOG) | (int(len(errors) > MAX_LOG) << 8),
              0x11F)
    host.read(REG_IRQ_STATUS, irq, IRQ_CHECKED)


def irq_expected(errors, frames):
    irq = 0
    if errors:
        irq |= IRQ_ERROR
    if any(code == hs.ERR_SYNC_LOST for code, _, _ in errors):
        irq |= IRQ_SYNC_LOST
    if any(frame.result.unconverged for frame in frames):
        irq |= IRQ_UNCONV
    return irq


# scenarios

def scenario_streams(spec):
    """Classes, streams with noise and drops, played at a period the model finds safe."""
    host = Host()
    tables = ClassTables()
    host.read(REG_ID, ID_VALUE)
    classes = {}
    for cspec in spec["classes"]:
        classes[cspec["class"]] = program_class(host, tables, cspec["class"], cspec)

    plans = []
    for sspec in spec["streams"]:
        plan = StreamPlan(sspec["stream"], sspec, classes[sspec["class"]]).play()
        plans.append(plan)
    if spec.get("require_drops") and not any(plan.run.drops for plan in plans):
        raise ScenarioError("scenario asks for drops but has none")

    period, jitter, end = choose_period(plans)
    for plan in plans:
        configure_stream(host, plan.stream, plan.spec, spec.get("period_register", MAX_PERIOD))
    for plan in plans:
        enable_stream(host, plan.stream, plan.model)

    errors = [e for plan in plans for e in plan.errors]
    frames = [f for plan in plans for f in plan.frames]
    if len(errors) > MAX_LOG:
        raise ScenarioError("more log entries than the log holds")

    lines = [f"# {spec.get('title', 'top-level scenario')}"] + host.lines
    for plan in plans:
        lines.append(f"TIMING {plan.stream} {period} {jitter}")
    for plan in plans:
        lines += plan.round_lines()

    tail = Host()
    settle = end + 20000
    tail.wait(settle)
    final_reads(tail, plans, errors, irq_expected(errors, frames))
    lines += tail.lines
    for frame in frames:
        lines.append(frame_line(frame))
    lines += [err_line(e) for e in errors]
    lines.append(f"DONE_AFTER {host.cycles + tail.cycles + 2000}")

    summary = [f"period {period} jitter {jitter}, {len(frames)} frames, {len(errors)} log entries"]
    for plan in plans:
        its = [f.result.iterations for f in plan.frames]
        unc = sum(int(f.result.unconverged) for f in plan.frames)
        summary.append(f"stream {plan.stream} class {plan.spec['class']}: {len(plan.frames)} "
                       f"frames, iterations {its}, unconverged {unc}")
    return lines, summary, frames


SCENARIOS = {
    "streams": scenario_streams,
}


def run_scenario(scenario):
    import hb_top_host  # noqa: F401  (registers the host-side scenarios)
    import hb_top_special  # noqa: F401  (registers the special scenarios)
    import hb_top_faults  # noqa: F401  (registers the directed fault scenarios)
    import hb_top_preempt  # noqa: F401  (registers the preemption and truncation scenarios)
    import hb_top_share  # noqa: F401  (registers the sharing scenarios)
    import hb_top_stops  # noqa: F401  (registers the stop-rule scenarios)
    import hb_top_axil  # noqa: F401  (registers the overlapping host scenario)
    import hb_top_edges  # noqa: F401  (registers the deadline edge scenario)
    import hb_top_random  # noqa: F401  (registers the random stream scenario)
    import hb_top_limits  # noqa: F401  (registers the host and input limit scenario)
    import hb_top_context  # noqa: F401  (registers the context-path scenarios)
    import hb_top_guard  # noqa: F401  (registers the deadline guard scenarios)
    import hb_top_csr  # noqa: F401  (registers the counter, error-log and late-flag scenarios)
    import hb_top_soft  # noqa: F401  (registers the soft syndrome input scenarios)
    import hb_top_offer  # noqa: F401  (registers the announcement train scenarios)
    kind = scenario.get("scenario", "streams")
    if kind not in SCENARIOS:
        raise ScenarioError(f"unknown scenario {kind}")
    return SCENARIOS[kind](scenario)


def write_tvec(scenario, out):
    lines, summary, _ = run_scenario(scenario)
    out.write_text("\n".join(lines) + "\n")
    return summary


def read_frames(path):
    """FRAME records of a file, per stream in file order."""
    frames = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0] != "FRAME":
            continue
        stream, count = int(fields[1]), int(fields[2])
        beats = [int(word, 16) for word in fields[3:3 + count]]
        if len(beats) != count:
            raise ScenarioError(f"short FRAME record: {line[:60]}")
        frames.setdefault(stream, []).append(beats)
    return frames


def unpack_frame(beats, n, m):
    """Data corrections [qubit, round] and measurement flips [check, round] of a frame."""
    data_beats, meas_beats = hs.beats_for(n), hs.beats_for(m)
    data = np.zeros((n, hs.COMMIT_ROUNDS), dtype=np.uint8)
    meas = np.zeros((m, hs.COMMIT_ROUNDS), dtype=np.uint8)
    index = 1
    for t in range(hs.COMMIT_ROUNDS):
        for target, beats_per_round, size in ((data, data_beats, n), (meas, meas_beats, m)):
            for w in range(beats_per_round):
                word = beats[index]
                index += 1
                for i in range(64):
                    if 64 * w + i < size:
                        target[64 * w + i, t] = (word >> i) & 1
    return data, meas


def matched_frames(frames, received):
    """The model frames that the received ones stand for.

    A frame marked optional (an old epoch's window that a disable may have
    dropped before its commit) is skipped where the received window
    sequence shows it never left.
    """
    out = []
    index = 0
    for beats in received:
        wseq = (beats[0] >> 16) & 0xFFFF
        while (index < len(frames) and getattr(frames[index], "optional", False)
               and frames[index].wseq != wseq):
            index += 1
        if index < len(frames):
            out.append(frames[index])
            index += 1
    out += [frame for frame in frames[index:] if not getattr(frame, "optional", False)]
    return out


def check_received(scenario, path):
    """GF(2) check of received frames against the scenario's own events.

    Each converged frame must reproduce its window's events, with the carry
    taken from the previous received frame of its stream.
    """
    _, _, expected = run_scenario(scenario)
    received = read_frames(path)
    problems = []
    checked = 0
    by_stream = {}
    for frame in expected:
        by_stream.setdefault(frame.stream, []).append(frame)
    for stream in sorted(set(received) - set(by_stream)):
        problems.append(f"stream {stream}: {len(received[stream])} frames received, none expected")
    for stream, frames in by_stream.items():
        got = received.get(stream, [])
        frames = matched_frames(frames, got)
        if len(got) != len(frames):
            problems.append(f"stream {stream}: {len(got)} frames received, {len(frames)} expected")
        carry = np.zeros(frames[0].code_class.m, dtype=np.uint8)
        for model_frame, beats in zip(frames, got):
            code_class = model_frame.code_class
            if model_frame.wseq == 0:
                # an enable starts the sequence again with a zero carry
                carry = np.zeros(code_class.m, dtype=np.uint8)
            data, meas = unpack_frame(beats, code_class.n, code_class.m)
            unconverged = (beats[0] >> 48) & 1
            wseq = (beats[0] >> 16) & 0xFFFF
            if wseq != model_frame.wseq:
                problems.append(f"stream {stream}: window {wseq} where {model_frame.wseq} was due")
            if not unconverged:
                if not hb_gf2.reproduces_events(code_class.code.h(), data, meas, carry,
                                                model_frame.events):
                    problems.append(f"stream {stream} window {wseq}: corrections do not "
                                    "reproduce the events")
                checked += 1
            if getattr(model_frame, "folds_events", False):
                # a window committed without an engine folds its events into the carry
                carry = carry ^ np.bitwise_xor.reduce(
                    model_frame.events[:, :hs.COMMIT_ROUNDS], axis=1).astype(np.uint8)
            else:
                carry = meas[:, hs.COMMIT_ROUNDS - 1].copy()
    return checked, problems
