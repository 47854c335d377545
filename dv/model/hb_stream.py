"""Stream-level model: ingest, windows, carry and correction frames."""

from dataclasses import dataclass, field

import numpy as np

import hb_codes as hc
import hb_engine as he
from hb_noise import PhenomenologicalNoise

ROUNDS = 8
COMMIT_ROUNDS = 4
RING_ROUNDS = 16
SEQ_MOD = 1 << 16
MAX_GAP = 4
CODE_BITS = 4
CODES_PER_BEAT = 64 // CODE_BITS

# error log codes
ERR_BAD_TDEST = 1
ERR_BAD_LENGTH = 2
ERR_RING_FULL = 3
ERR_GAP = 4
ERR_SYNC_LOST = 5
ERR_DISABLED = 6
ERR_HALTED = 7
ERR_CLASS_REFUSED = 8
ERR_COPY_BUSY = 9
ERR_PRIOR_INVALID = 10
ERR_COMMIT_REFUSED = 11
ERR_TAG_MISMATCH = 12
ERR_INTEGRITY = 13
ERR_ENABLE_REFUSED = 14
ERR_DEADLINE = 15
ERR_BAD_VALUE = 16
ERR_MODE_REFUSED = 17


def beats_for(bits):
    return -(-bits // 64)


def code_beats_for(m):
    return -(-m // CODES_PER_BEAT)


def packet_beats(m, soft):
    """Beats after the header of a well-formed round packet."""
    return beats_for(m) + (code_beats_for(m) if soft else 0)


@dataclass
class CodeClass:
    """One committed class copy as the engines see it."""
    code: hc.Code
    schedule: hc.Schedule
    graph: he.Graph
    params: he.ClassParams

    @property
    def n(self):
        return self.code.n

    @property
    def m(self):
        return self.code.m


def make_class(code, params):
    schedule = hc.build_schedule(code)
    return CodeClass(code, schedule, he.Graph(schedule), params)


@dataclass
class Packet:
    """One input packet: beats of (tdest, data) and the index of the TLAST beat."""
    beats: list
    tlast: int

    @property
    def stream(self):
        return self.beats[0][1] & 0xF

    @property
    def seq(self):
        return (self.beats[0][1] >> 16) & 0xFFFF


def round_packet(stream, seq, raw, m, padding_ones=False, codes=None):
    """padding_ones sets the bits and codes at or above m, which ingest must ignore.

    With codes (one 4-bit code per check) the packet is a soft round packet,
    with the confidence beats after the hard beats.
    """
    header = (stream & 0xF) | ((seq & 0xFFFF) << 16)
    beats = [(stream, header)]
    for w in range(beats_for(m)):
        word = 0
        for i in range(64):
            c = 64 * w + i
            if (c < m and raw[c]) or (c >= m and padding_ones):
                word |= 1 << i
        beats.append((stream, word))
    if codes is not None:
        for j in range(code_beats_for(m)):
            word = 0
            for i in range(CODES_PER_BEAT):
                c = CODES_PER_BEAT * j + i
                if c < m:
                    code = int(codes[c]) & 0xF
                else:
                    code = 0xF if padding_ones else 0
                word |= code << (CODE_BITS * i)
            beats.append((stream, word))
    return Packet(beats, len(beats) - 1)


@dataclass
class Window:
    stream: int
    wseq: int
    events: np.ndarray      # [check, round], real checks only
    erase: int
    codes: np.ndarray = None  # [check, round], soft streams only


@dataclass
class Frame:
    stream: int
    wseq: int
    beats: list
    result: he.Result = None
    data_correction: np.ndarray = None   # [qubit, committed round]
    meas_flips: np.ndarray = None        # [check, committed round]
    carry_in: np.ndarray = None
    events: np.ndarray = None            # [check, committed round]


class StreamModel:
    """Ingest state of one stream and the windows it has made ready."""

    def __init__(self, stream, m, soft=False):
        self.stream = stream
        self.m = m
        self.soft = soft           # input mode, set by the host while disabled
        self.enabled = False
        self.halted = False
        self.epoch = 0
        self.reset_sequence()

    def reset_sequence(self):
        self.started = False
        self.expected = 0
        self.previous = np.zeros(self.m, dtype=np.uint8)
        self.events = []           # per stored round: events [m]
        self.codes = []            # per stored round: codes [m], zero for a missing round
        self.erased = []
        self.released = 0          # rounds released by commits
        self.carry = np.zeros(self.m, dtype=np.uint8)
        self.next_window = 0

    def enable(self):
        self.epoch = (self.epoch + 1) & 0xFF
        self.enabled = True
        self.halted = False
        self.reset_sequence()

    def ring_room(self):
        return RING_ROUNDS - (len(self.events) - self.released)

    def accept(self, packet, m=None):
        """Apply one packet; returns a list of (code, stream, detail) log entries.

        A detail of None is a field the interface leaves open.
        """
        m = self.m if m is None else m
        stream = packet.stream
        hard_beats = beats_for(m)
        expected_beats = packet_beats(m, self.soft)

        # packet-level checks come before the stream's state
        if packet.tlast != expected_beats:
            received = min(packet.tlast + 1, 255)
            return [(ERR_BAD_LENGTH, stream, received)]
        for tdest, _ in packet.beats[:packet.tlast + 1]:
            if tdest != stream:
                return [(ERR_BAD_TDEST, stream, tdest)]
        if not self.enabled:
            return [(ERR_DISABLED, stream, None)]
        if self.halted:
            return [(ERR_HALTED, stream, None)]

        raw = np.zeros(self.m, dtype=np.uint8)
        for w in range(hard_beats):
            word = packet.beats[1 + w][1]
            for i in range(64):
                c = 64 * w + i
                if c < self.m:
                    raw[c] = (word >> i) & 1
        codes = np.zeros(self.m, dtype=np.uint8)
        if self.soft:
            for j in range(code_beats_for(m)):
                word = packet.beats[1 + hard_beats + j][1]
                for i in range(CODES_PER_BEAT):
                    c = CODES_PER_BEAT * j + i
                    if c < self.m:
                        codes[c] = (word >> (CODE_BITS * i)) & 0xF
        if not self.started:
            gap = 0
        else:
            gap = (packet.seq - self.expected) % SEQ_MOD
        if gap > MAX_GAP:
            self.halted = True
            return [(ERR_SYNC_LOST, stream, gap)]
        if self.ring_room() < gap + 1:
            return [(ERR_RING_FULL, stream, None)]

        log = []
        if gap:
            log.append((ERR_GAP, stream, gap))
            for _ in range(gap):
                self.events.append(np.zeros(self.m, dtype=np.uint8))
                self.codes.append(np.zeros(self.m, dtype=np.uint8))
                self.erased.append(True)
        self.events.append(raw ^ self.previous)
        self.codes.append(codes)
        self.erased.append(False)
        self.previous = raw
        self.started = True
        self.expected = (packet.seq + 1) % SEQ_MOD
        return log

    def ready_windows(self):
        """Windows whose 8 rounds are stored and that have not been handed out yet."""
        windows = []
        while len(self.events) >= COMMIT_ROUNDS * self.next_window + ROUNDS:
            w = self.next_window
            first = COMMIT_ROUNDS * w
            events = np.stack(self.events[first:first + ROUNDS], axis=1)
            erase = sum(1 << t for t in range(ROUNDS) if self.erased[first + t])
            codes = None
            if self.soft:
                codes = np.stack(self.codes[first:first + ROUNDS], axis=1)
            windows.append(Window(self.stream, w & 0xFFFF, events, erase, codes))
            self.next_window += 1
        return windows

    def commit(self, window, frame):
        """Carry from round 3 and ring release, after the window's frame."""
        self.carry = frame.meas_flips[:, COMMIT_ROUNDS - 1].copy()
        self.released = max(self.released, COMMIT_ROUNDS * (window.wseq + 1))


def engine_window(window, carry, cls: CodeClass, seed, solutions, cap, epoch, copy):
    syndrome = np.zeros((hc.MAX_CHECKS, ROUNDS), dtype=np.uint8)
    syndrome[:cls.m] = window.events
    syndrome[:cls.m, 0] ^= carry
    win = he.WindowParams(syndrome, window.erase, window.stream, epoch, window.wseq, cap,
                          solutions, copy, seed)
    if window.codes is not None:
        codes = np.zeros((hc.MAX_CHECKS, ROUNDS), dtype=np.uint8)
        codes[:cls.m] = window.codes
        win.soft = True
        win.codes = codes
    return win


def split_decision(decision, n, m):
    """Engine-position decisions to data corrections [qubit, round] and flips [check, round]."""
    data = np.zeros((n, ROUNDS), dtype=np.uint8)
    meas = np.zeros((m, ROUNDS), dtype=np.uint8)
    for b in range(hc.VAR_CYCLES):
        for j in range(hc.DATA_POSITIONS):
            q = hc.position_qubit(b, j, n)
            if q is not None:
                data[q] = decision[b, j]
        for j in range(hc.DATA_POSITIONS, hc.POSITIONS):
            c = hc.position_check(b, j, m)
            if c is not None:
                meas[c] = decision[b, j]
    return data, meas


def pack_bits(bits):
    words = []
    for w in range(beats_for(len(bits))):
        word = 0
        for i in range(64):
            k = 64 * w + i
            if k < len(bits) and bits[k]:
                word |= 1 << i
        words.append(word)
    return words


def frame_header(stream, wseq, result, erase):
    header = (stream & 0xF) | ((wseq & 0xFFFF) << 16)
    header |= (result.iterations & 0xFF) << 32
    header |= (result.legs & 0x1F) << 40
    header |= (result.solutions & 0x7) << 45
    header |= int(result.unconverged) << 48
    header |= int(erase != 0) << 49
    header |= (erase & 0xFF) << 56
    return header


def decode_window(stream_model, window, cls: CodeClass, seed, solutions, cap, copy, decoder=None):
    """Decode one window on the engine model (or another decoder) and build its frame."""
    carry = stream_model.carry.copy()
    win = engine_window(window, carry, cls, seed, solutions, cap, stream_model.epoch, copy)
    result = (decoder or he.decode)(cls.graph, cls.params, win)
    data, meas = split_decision(result.committed, cls.n, cls.m)
    beats = [frame_header(window.stream, window.wseq, result, window.erase)]
    for t in range(COMMIT_ROUNDS):
        beats += pack_bits(data[:, t])
        beats += pack_bits(meas[:, t])
    frame = Frame(window.stream, window.wseq, beats, result, data[:, :COMMIT_ROUNDS],
                  meas[:, :COMMIT_ROUNDS], carry, window.events[:, :COMMIT_ROUNDS])
    frame.full_data = data
    frame.full_meas = meas
    frame.code_class = cls
    stream_model.commit(window, frame)
    return frame


@dataclass
class StreamRun:
    """A stream fed by the noise source, decoded window by window."""
    stream: int
    cls: CodeClass
    rounds: int
    p: float
    q: float
    noise_seed: int
    first_seq: int = 0
    drops: set = field(default_factory=set)
    data_errors: list = field(default_factory=list)
    meas_errors: list = field(default_factory=list)
    raws: list = field(default_factory=list)
    padding_ones: bool = False

    def generate(self):
        noise = PhenomenologicalNoise(self.cls.code.h(), self.p, self.q, self.noise_seed)
        for _ in range(self.rounds):
            data, meas, raw = noise.next_round()
            self.data_errors.append(data)
            self.meas_errors.append(meas)
            self.raws.append(raw)
        return self

    def packets(self):
        out = []
        for r, raw in enumerate(self.raws):
            seq = (self.first_seq + r) % SEQ_MOD
            out.append((r, seq, r in self.drops,
                        round_packet(self.stream, seq, raw, self.cls.m, self.padding_ones)))
        return out
