"""Bit-exact model of one Humpback-BP engine decoding one window."""

from dataclasses import dataclass, field

import numpy as np

import hb_formats as fmt
from hb_codes import (ADDRESSES, DATA_POSITIONS, LANES, MAX_CHECKS, POSITIONS, PORTS, SLOTS,
                      VAR_CYCLES, Schedule, port_slot)

ROUNDS = 8
MASK32 = 0xFFFFFFFF
SBOX = np.array([0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD, 0x3, 0xE, 0xF, 0x8, 0x4, 0x7, 0x1, 0x2],
                dtype=np.int32)
NO_MAG = 255
MEAS_LANES = POSITIONS - DATA_POSITIONS

# engine access map
EA_SCHED = 0x000
EA_SYN = 0x0A0
EA_WIN0 = 0x0C0
EA_WIN1 = 0x0C1
EA_CLS0 = 0x0C2
EA_SOFT0 = 0x0C5
EA_SOFT_WORDS = 3
SOFT_ENTRIES = 16
SOFT_PER_WORD = 7
CODE_W = 4
ECX_CODE = 0xC0
EA_MARG = 0x100
EA_MARG_LANE_STRIDE = 64
EA_DEC_SOL = 0x400
EA_DEC_UNC = 0x480
EA_STATE = 0x580
EA_STATE_WORDS = 4


class IntegrityError(RuntimeError):
    pass


def _check_tables():
    codes = np.arange(256)
    exn = fmt.MSG_EXN[codes]
    invalid = exn == fmt.EXN_INVALID
    sign = fmt.MSG_SIGN[codes].astype(np.uint8)
    mag = np.where(exn < fmt.EXN_INF, fmt.MSG_FINITE_MAG[codes], NO_MAG).astype(np.uint8)

    # output code by (sign, magnitude), with magnitude 32 standing for infinite
    out = np.zeros((2, 33), dtype=np.uint8)
    for s in range(2):
        for m in range(32):
            out[s, m] = fmt.msg_encode_finite([-m if s else m])[0]
        out[s, 32] = fmt.msg_encode_inf([s])[0]
    return invalid, sign, mag, out


@dataclass
class ClassParams:
    priors: list                 # four 9-bit priors, by variable type
    offset: int = 0
    gamma0: int = 0              # signed, LSB 1/32
    gamma_table: list = field(default_factory=lambda: [0] * 16)
    leglen: int = 8
    soft_priors: list = None     # sixteen 9-bit priors, by confidence code

    def cls_words(self):
        cls0 = 0
        for i, prior in enumerate(self.priors):
            cls0 |= (prior & 0x1FF) << (9 * i)
        cls0 |= (self.offset & 0xF) << 36
        cls0 |= fmt.gamma_encode(self.gamma0) << 40
        cls0 |= (self.leglen & 0x7F) << 48
        halves = []
        for base in (0, 8):
            word = 0
            for e in range(8):
                word |= fmt.gamma_encode(self.gamma_table[base + e]) << (8 * e)
            halves.append(word)
        return [cls0] + halves

    def soft_table(self):
        if self.soft_priors is None or len(self.soft_priors) != SOFT_ENTRIES:
            raise ValueError("a soft window needs sixteen soft priors")
        return np.array(self.soft_priors, dtype=np.int32) & 0x1FF

    def soft_words(self):
        """SOFT0 to SOFT2: entry e in bits [9(e mod 7)+8 : 9(e mod 7)] of word e div 7."""
        words = [0] * EA_SOFT_WORDS
        for e, prior in enumerate(self.soft_table()):
            words[e // SOFT_PER_WORD] |= int(prior) << (9 * (e % SOFT_PER_WORD))
        return words


@dataclass
class WindowParams:
    syndrome: np.ndarray         # [check, round], carry already folded into round 0
    erase: int = 0               # erasure flag of round t in bit t
    stream: int = 0
    epoch: int = 0
    wseq: int = 0
    cap: int = 200
    solutions: int = 1
    copy: int = 0
    seed: int = 0
    soft: bool = False
    codes: np.ndarray = None     # [check, round] confidence codes, engine numbering
    readout_llr: np.ndarray = None  # [check, round] exact |LLR|, for the float model only

    def win0(self):
        return ((self.stream & 0xF) | (self.epoch & 0xFF) << 8 | (self.wseq & 0xFFFF) << 16
                | (self.cap & 0xFF) << 32 | (self.solutions & 7) << 40 | (self.copy & 7) << 48
                | int(bool(self.soft)) << 52 | (self.erase & 0xFF) << 56)

    def code_rows(self):
        """Wide-port rows 0xC0 + t: check c's code of round t in bits [4c+3:4c]."""
        codes = self.code_array()
        rows = []
        for t in range(ROUNDS):
            row = 0
            for c in range(MAX_CHECKS):
                row |= int(codes[c, t]) << (CODE_W * c)
            rows.append((ECX_CODE + t, row))
        return rows

    def code_array(self):
        if self.codes is None:
            return np.zeros((MAX_CHECKS, ROUNDS), dtype=np.int32)
        codes = np.asarray(self.codes, dtype=np.int32)
        if codes.shape != (MAX_CHECKS, ROUNDS) or codes.min() < 0 or codes.max() >= SOFT_ENTRIES:
            raise ValueError("codes must be [144, 8] values 0 to 15")
        return codes

    def syndrome_words(self):
        words = []
        for a in range(ADDRESSES):
            word = 0
            for k in range(LANES):
                for t in range(ROUNDS):
                    if self.syndrome[6 * a + k, t]:
                        word |= 1 << (8 * k + t)
            words.append(word)
        return words


@dataclass
class Result:
    iterations: int
    legs: int
    solutions: int
    unconverged: bool
    zero_exit: bool
    committed: np.ndarray        # [b, j, t] bool
    truncated: bool = False
    snapshots: dict = field(default_factory=dict)
    trace: list = field(default_factory=list)
    stop: object = None

    def committed_words(self):
        """Committed decision words, index 2b + h, 48 bits each."""
        return decision_words(self.committed)


@dataclass
class StopState:
    """What an engine holds when it stops at a leg boundary for a context save."""
    iterations: int
    legs: int
    solutions: int
    marginals: np.ndarray        # [b, j, t], the read copy after the last pass
    best_solution: object        # [b, j, t] bool, or None when no solution is kept
    best_unconverged: object     # the same, or None


def committable_region(stop):
    """Access-port base and contents of the kept decision a save keeps."""
    if stop.best_solution is not None:
        return EA_DEC_SOL, stop.best_solution
    return EA_DEC_UNC, stop.best_unconverged


def decision_words(decision):
    words = []
    shifts = (8 * np.arange(6)[:, None] + np.arange(ROUNDS)[None, :]).astype(object)
    for b in range(VAR_CYCLES):
        for h in range(2):
            bits = decision[b, 6 * h:6 * h + 6, :].astype(object)
            words.append(int((bits * (np.ones_like(bits) << shifts)).sum()))
    return words


def leg_key(seed, wseq, leg):
    k = (seed ^ (((wseq & 0xFFFF) << 16) | ((leg & 0xFF) << 8) | 0xA5)) & MASK32
    for _ in range(3):
        k ^= (k << 13) & MASK32
        k ^= k >> 17
        k ^= (k << 5) & MASK32
    return k


_VAR_INDEX = ((12 * np.arange(VAR_CYCLES)[:, None, None] + np.arange(POSITIONS)[None, :, None]) * 8
              + np.arange(ROUNDS)[None, None, :]).astype(np.int32)


def gamma_indices(key):
    v = _VAR_INDEX
    return (SBOX[(v & 0xF) ^ (key & 0xF)] ^ SBOX[((v >> 4) & 0xF) ^ ((key >> 4) & 0xF)]
            ^ SBOX[((v >> 8) & 0xF) ^ ((key >> 8) & 0xF)] ^ ((key >> 12) & 0xF))


_INF_MAG = 32
_CNU_INVALID, _CNU_SIGN, _CNU_MAG, _CNU_OUT = _check_tables()
_SMALL, _LARGE = np.meshgrid(np.arange(64), np.arange(64), indexing="ij")
_PAIR_CORR = np.where(_LARGE >= _SMALL,
                      fmt.CORR_TABLE[np.minimum(_SMALL + _LARGE, 63)]
                      - fmt.CORR_TABLE[np.abs(_LARGE - _SMALL)], 0).astype(np.int16)


class Graph:
    """Index arrays of a schedule in engine numbering."""

    def __init__(self, schedule: Schedule):
        self.schedule = schedule
        slot = np.array([[port_slot(j, p) for p in range(PORTS)] for j in range(DATA_POSITIONS)])
        self.data_check = (6 * schedule.addr + schedule.lane).astype(np.int64)
        self.data_slot = np.broadcast_to(slot, self.data_check.shape).astype(np.int64)
        self.used = schedule.used.copy()
        self.types = schedule.types.copy()
        self.meas_check = (4 * np.arange(VAR_CYCLES)[:, None] + np.arange(MEAS_LANES)[None, :])
        flat = self.data_check * SLOTS + self.data_slot
        if len(np.unique(flat)) != flat.size or (schedule.lane >= LANES).any():
            raise ValueError("schedule does not cover the data words exactly once")
        self.data_flat = flat


def _encode_v2c(values, pinned, pin_sign):
    codes = fmt.msg_encode_finite(np.clip(values, -fmt.MSG_MAG_MAX, fmt.MSG_MAG_MAX))
    return np.where(pinned, fmt.msg_encode_inf(pin_sign), codes)


class Engine:
    """One window on one engine, phase by phase."""

    def __init__(self, graph: Graph, cls: ClassParams, win: WindowParams):
        self.graph = graph
        self.cls = cls
        self.win = win
        self.syndrome = np.asarray(win.syndrome, dtype=np.uint8).reshape(MAX_CHECKS, ROUNDS) & 1
        self._priors()
        self.v2c = np.zeros((MAX_CHECKS, SLOTS, ROUNDS), dtype=np.uint8)
        self.c2v = np.zeros_like(self.v2c)
        self.marg = np.zeros((VAR_CYCLES, POSITIONS, ROUNDS), dtype=np.int32)

    def _priors(self):
        priors = np.array(self.cls.priors, dtype=np.int32)
        codes = np.repeat(priors[self.graph.types][:, :, None], ROUNDS, axis=2)
        meas = np.zeros((POSITIONS,), dtype=bool)
        meas[DATA_POSITIONS:] = True

        # A soft window's measurement variable takes the entry of its code
        # unless its type prior is infinite (padding or pinned).
        if self.win.soft:
            table = self.cls.soft_table()
            looked_up = table[self.win.code_array()[self.graph.meas_check]]
            type_exn = (codes[:, DATA_POSITIONS:] >> fmt.PRIOR_EXN_LSB) & 3
            codes[:, DATA_POSITIONS:] = np.where(type_exn == fmt.EXN_INF,
                                                 codes[:, DATA_POSITIONS:], looked_up)

        exn = (codes >> fmt.PRIOR_EXN_LSB) & 3
        if (exn == fmt.EXN_INVALID).any():
            raise IntegrityError("invalid prior tag")

        # The erasure looks at the prior after the lookup, so an infinite
        # table entry stays pinned in an erased round.
        erased = np.array([(self.win.erase >> t) & 1 for t in range(ROUNDS)], dtype=bool)
        replace = meas[None, :, None] & erased[None, None, :] & (exn != fmt.EXN_INF)
        codes = np.where(replace, fmt.PRIOR_ZERO, codes)
        exn = (codes >> fmt.PRIOR_EXN_LSB) & 3
        sign = (codes >> fmt.PRIOR_SIGN_BIT) & 1
        mag = np.where(exn == fmt.EXN_NORMAL, codes & fmt.PRIOR_MAG_MAX, 0)
        self.pinned = exn == fmt.EXN_INF
        self.pin_sign = sign.astype(np.int32)
        self.l0 = np.where(self.pinned, 0, np.where(sign == 1, -mag, mag)).astype(np.int32)
        self.weight = np.where(self.pinned, fmt.PRIOR_INF_WEIGHT, mag).astype(np.int64)

    def gammas(self, leg):
        if leg == 0:
            return np.full((VAR_CYCLES, POSITIONS, ROUNDS), self.cls.gamma0, dtype=np.int32)
        table = np.array(self.cls.gamma_table, dtype=np.int32)
        return table[gamma_indices(leg_key(self.win.seed, self.win.wseq, leg))]

    # check phase
    def check_phase(self):
        # slot-major copy, one column per (check, round)
        v2c = np.ascontiguousarray(self.v2c.transpose(1, 0, 2)).reshape(SLOTS, -1)
        if _CNU_INVALID[v2c].any():
            raise IntegrityError("invalid message at a check node")
        sign = _CNU_SIGN[v2c]
        mag = _CNU_MAG[v2c]
        columns = np.arange(mag.shape[1])

        first = mag.argmin(axis=0)
        min1 = mag[first, columns].astype(np.int16)
        mag[first, columns] = NO_MAG
        min2 = mag.min(axis=0).astype(np.int16)

        both = (min1 != NO_MAG) & (min2 != NO_MAG)
        corr = _PAIR_CORR[np.minimum(min1, 63), np.minimum(min2, 63)]
        corr = np.where(both, corr, 0).astype(np.int16)

        parity = (self.syndrome.reshape(-1) + np.bitwise_xor.reduce(sign, axis=0)) & 1
        base = np.broadcast_to(min1, mag.shape).copy()
        base[first, columns] = min2
        out_mag = np.clip(base + (corr - self.cls.offset), 0, fmt.MSG_MAG_MAX)
        out_mag[base == NO_MAG] = _INF_MAG
        out = _CNU_OUT[parity ^ sign, out_mag]
        self.c2v = out.reshape(SLOTS, MAX_CHECKS, ROUNDS).transpose(1, 0, 2).copy()

    # variable phase
    def _c2v_inputs(self, zero):
        inputs = np.zeros((VAR_CYCLES, POSITIONS, PORTS, ROUNDS), dtype=np.int32)
        if zero:
            return inputs
        g = self.graph
        data = fmt.MSG_VNU_VALUE[self.c2v[g.data_check, g.data_slot, :]]
        inputs[:, :DATA_POSITIONS] = np.where(g.used[..., None], data, 0)
        meas = fmt.MSG_VNU_VALUE[self.c2v[g.meas_check]]
        inputs[:, DATA_POSITIONS:, 0, :] = meas[:, :, 6, :]
        inputs[:, DATA_POSITIONS:, 1, :ROUNDS - 1] = meas[:, :, 7, 1:]
        return inputs

    def variable_phase(self, mode, gamma):
        """mode: 'first' (leg-0 initial pass), 'later' (later initial pass) or 'iterate'."""
        g = self.graph
        inputs = self._c2v_inputs(zero=mode != "iterate")
        if mode == "first":
            lam = self.l0
        else:
            lam = self.l0 + ((gamma * (self.marg - self.l0) + 16) >> 5)
        total = lam + inputs.sum(axis=2)
        pinned = self.pinned[:, :, None, :]
        pin_sign = self.pin_sign[:, :, None, :]
        out = _encode_v2c(total[:, :, None, :] - inputs, pinned, pin_sign)

        # V2C write
        v2c = np.empty_like(self.v2c)
        data_out = np.where(g.used[..., None], out[:, :DATA_POSITIONS], fmt.MSG_POS_INF)
        v2c.reshape(-1, ROUNDS)[g.data_flat.reshape(-1)] = data_out.reshape(-1, ROUNDS)
        meas_out = out[:, DATA_POSITIONS:]
        v2c[g.meas_check, 6, :] = meas_out[:, :, 0, :]
        v2c[g.meas_check, 7, 0] = fmt.MSG_POS_INF
        v2c[g.meas_check, 7, 1:] = meas_out[:, :, 1, :ROUNDS - 1]
        self.v2c = v2c

        decision = np.where(self.pinned, self.pin_sign == 1, total < 0)
        marginal = np.where(self.pinned, np.where(self.pin_sign == 1, fmt.MARG_MIN, fmt.MARG_MAX),
                            np.clip(total, fmt.MARG_MIN, fmt.MARG_MAX)).astype(np.int32)
        if mode == "later":
            return None
        self.marg = marginal
        return decision

    def scan(self, decision):
        """Unsatisfied checks, flipped flag and weight of a decision pass."""
        g = self.graph
        hits = np.zeros((MAX_CHECKS, SLOTS, ROUNDS), dtype=np.uint8)
        data_dec = g.used[..., None] & decision[:, :DATA_POSITIONS, None, :]
        hits.reshape(-1, ROUNDS)[g.data_flat.reshape(-1)] = data_dec.reshape(-1, ROUNDS)
        meas_dec = decision[:, DATA_POSITIONS:].astype(np.uint8)
        hits[g.meas_check, 6, :] = meas_dec
        hits[g.meas_check, 7, 1:] = meas_dec[:, :, :ROUNDS - 1]
        parity = (self.syndrome + hits.sum(axis=1)) & 1
        unsatisfied = int(parity.sum())
        flipped = bool(decision.any())
        weight = int((self.weight * decision).sum())
        return unsatisfied, flipped, weight


def decode(graph, cls, win, snapshot=None, stop_after=None, trace=False, engine_type=None,
           stop_request=None):
    """Run one window to its end.

    snapshot: None, 'all' or a set of iteration numbers whose C2V, V2C and
    marginal state is kept. stop_after: truncate at this iteration boundary;
    a window that ends there on its own (converged, or at its cap) keeps
    that end and is not marked truncated.
    engine_type replaces the bit-exact phases (the floating-point model).
    stop_request: a stop asked for once this many iterations are complete.
    The window still runs to its end, since a resume continues it exactly,
    and the state at the first leg boundary after the request goes into
    Result.stop (None when the window ends in that leg).
    """
    engine = (engine_type or Engine)(graph, cls, win)
    snaps = {}
    log = []

    def keep(kind, iteration, array):
        if snapshot is not None and (snapshot == "all" or iteration in snapshot):
            snaps[(kind, iteration)] = array.copy()

    leg = 0
    legs = 1
    in_leg = 0
    iterations = 0
    solutions = 0
    best_solution = None
    best_weight = None
    best_unconverged = None
    best_unsatisfied = None
    stopped = None

    gamma = engine.gammas(0)
    decision = engine.variable_phase("first", gamma)
    keep("v2c", 0, engine.v2c)
    keep("marg", 0, engine.marg)

    while True:
        unsatisfied, flipped, weight = engine.scan(decision)
        if trace:
            log.append((iterations, leg, in_leg, unsatisfied, flipped, weight))
        if unsatisfied == 0 and not flipped:
            zeros = np.zeros_like(decision)
            return Result(iterations, legs, solutions + 1, False, True, zeros, False, snaps, log,
                          stopped)
        leg_over = False
        if unsatisfied == 0:
            if best_solution is None or weight < best_weight:
                best_solution, best_weight = decision, weight
            solutions += 1
            if solutions == win.solutions:
                return Result(iterations, legs, solutions, False, False, best_solution, False,
                              snaps, log, stopped)
            leg_over = True
        elif best_unconverged is None or unsatisfied < best_unsatisfied:
            best_unconverged, best_unsatisfied = decision, unsatisfied

        # A truncation that meets the cap leaves the window's own end, with
        # the truncated flag clear.
        capped = iterations >= win.cap
        truncated = stop_after is not None and iterations >= stop_after and not capped
        if capped or truncated:
            if best_solution is not None:
                return Result(iterations, legs, solutions, False, False, best_solution, truncated,
                              snaps, log, stopped)
            return Result(iterations, legs, solutions, True, False, best_unconverged, truncated,
                          snaps, log, stopped)

        if leg_over or in_leg == cls.leglen:
            if stop_request is not None and stopped is None and iterations >= stop_request:
                stopped = StopState(iterations, legs, solutions, engine.marg.copy(),
                                    None if best_solution is None else best_solution.copy(),
                                    None if best_unconverged is None else best_unconverged.copy())
            leg += 1
            legs += 1
            in_leg = 0
            gamma = engine.gammas(leg)
            engine.variable_phase("later", gamma)

        iterations += 1
        in_leg += 1
        engine.check_phase()
        keep("c2v", iterations, engine.c2v)
        decision = engine.variable_phase("iterate", gamma)
        keep("v2c", iterations, engine.v2c)
        keep("marg", iterations, engine.marg)


# access-port views

def bank_word(messages):
    """64-bit word from eight per-round message bytes."""
    return int(sum(int(v) << (8 * t) for t, v in enumerate(messages)))


def marg_word(marginals):
    return bank_word(fmt.marg_to_byte(marginals))


def access_writes(schedule, cls, win):
    """(address, data) pairs that load a window through the access port."""
    writes = [(EA_SCHED + i, w) for i, w in enumerate(schedule.words64())]
    writes += [(EA_SYN + a, w) for a, w in enumerate(win.syndrome_words())]
    writes.append((EA_WIN0, win.win0()))
    writes.append((EA_WIN1, win.seed & MASK32))
    cls_words = cls.cls_words()
    writes += [(EA_CLS0 + i, w) for i, w in enumerate(cls_words)]
    if win.soft:
        writes += [(EA_SOFT0 + i, w) for i, w in enumerate(cls.soft_words())]
    return writes
