"""Test codes built from commuting circulant sums and their engine schedules."""

from dataclasses import dataclass, field

import numpy as np

MAX_QUBITS = 288
MAX_CHECKS = 144
LANES = 6
SLOTS = 8
DATA_SLOTS = 6
ADDRESSES = 24
VAR_CYCLES = 36
POSITIONS = 12
DATA_POSITIONS = 8
PORTS = 3
FIELD_BITS = 9
TYPE_LSB = 216

TYPE_DATA = 0
TYPE_MEAS = 1
TYPE_PAD = 2

# commit check results
COMMIT_OK = 0
COMMIT_BANK_CONFLICT = 1
COMMIT_OUT_OF_RANGE = 2
COMMIT_COVERAGE = 3
COMMIT_GRAPH_IN_USE = 4
COMMIT_BAD_SIZE = 5


def shift_matrix(size, power):
    matrix = np.zeros((size, size), dtype=np.uint8)
    for i in range(size):
        matrix[i, (i + power) % size] = 1
    return matrix


def monomial(l, m, x_power, y_power):
    """x^a y^b on Z_l x Z_m, with x = S_l (x) I_m and y = I_l (x) S_m."""
    return np.kron(shift_matrix(l, x_power), shift_matrix(m, y_power)).astype(np.uint8)


@dataclass
class Code:
    name: str
    l: int
    m_group: int
    a_terms: list
    b_terms: list
    basis: str = "X"
    check_order: np.ndarray = None
    a_mats: list = field(default_factory=list)
    b_mats: list = field(default_factory=list)

    def __post_init__(self):
        self.a_mats = [monomial(self.l, self.m_group, *t) for t in self.a_terms]
        self.b_mats = [monomial(self.l, self.m_group, *t) for t in self.b_terms]
        if self.check_order is None:
            self.check_order = np.arange(self.half)

    @property
    def half(self):
        return self.l * self.m_group

    @property
    def n(self):
        return 2 * self.half

    @property
    def m(self):
        return self.half

    @property
    def a(self):
        return np.bitwise_xor.reduce(np.array(self.a_mats), axis=0)

    @property
    def b(self):
        return np.bitwise_xor.reduce(np.array(self.b_mats), axis=0)

    def h_x(self):
        return np.hstack([self.a, self.b]).astype(np.uint8)

    def h_z(self):
        return np.hstack([self.b.T, self.a.T]).astype(np.uint8)

    def port_terms(self):
        """Permutation matrices reaching the checks of left and right qubits, one per port."""
        if self.basis == "X":
            return self.a_mats, self.b_mats
        return [t.T for t in self.b_mats], [t.T for t in self.a_mats]

    def h(self):
        """Check matrix of this basis, rows in base check numbering."""
        full = self.h_x() if self.basis == "X" else self.h_z()
        return full[self.check_order]

    def other_h(self):
        full = self.h_z() if self.basis == "X" else self.h_x()
        return full


def code_288(basis="X"):
    return Code("bb288", 12, 12, [(3, 0), (0, 2), (0, 7)], [(0, 3), (1, 0), (2, 0)], basis)


def code_144(basis="X"):
    return Code("bb144", 12, 6, [(3, 0), (0, 1), (0, 2)], [(0, 3), (1, 0), (2, 0)], basis)


def code_small(basis="X"):
    return Code("bb72", 6, 6, [(3, 0), (0, 1), (0, 2)], [(0, 3), (1, 0), (2, 0)], basis)


def code_toric(basis="X"):
    return Code("toric288", 12, 12, [(0, 0), (1, 0)], [(0, 0), (0, 1)], basis)


def code_128(basis="X"):
    # n = 128 and m = 64 fill whole output words. The 16 x 4 torus keeps four
    # consecutive qubits on four lanes, which an 8 x 8 torus does not.
    return Code("toric128", 16, 4, [(0, 0), (1, 0)], [(0, 0), (0, 1)], basis)


CODES = {
    "288": code_288,
    "144": code_144,
    "small": code_small,
    "deg2": code_toric,
    "128": code_128,
}


def make_code(name, basis="X"):
    return CODES[name](basis)


@dataclass
class Schedule:
    """Engine schedule of one code: 36 rows of 256 bits plus the decoded fields."""
    n: int
    m: int
    rows: list
    lane: np.ndarray     # [b, j, p]
    addr: np.ndarray     # [b, j, p]
    used: np.ndarray     # [b, j, p] bool
    types: np.ndarray    # [b, j]

    def words64(self):
        """Row b word j (bits 64j+63..64j) at index 4b + j."""
        return [(row >> (64 * j)) & ((1 << 64) - 1) for row in self.rows for j in range(4)]


def pack_rows(lane, addr, used, types):
    rows = []
    for b in range(VAR_CYCLES):
        row = 0
        for j in range(DATA_POSITIONS):
            for p in range(PORTS):
                i = 3 * j + p
                fld = (int(used[b, j, p]) << 8) | (int(lane[b, j, p]) << 5) | int(addr[b, j, p])
                row |= fld << (FIELD_BITS * i)
        for j in range(POSITIONS):
            row |= int(types[b, j]) << (TYPE_LSB + 2 * j)
        rows.append(row)
    return rows


def unpack_rows(rows, n, m):
    lane = np.zeros((VAR_CYCLES, DATA_POSITIONS, PORTS), dtype=np.int32)
    addr = np.zeros_like(lane)
    used = np.zeros(lane.shape, dtype=bool)
    types = np.zeros((VAR_CYCLES, POSITIONS), dtype=np.int32)
    for b, row in enumerate(rows):
        for j in range(DATA_POSITIONS):
            for p in range(PORTS):
                fld = (row >> (FIELD_BITS * (3 * j + p))) & 0x1FF
                used[b, j, p] = bool(fld >> 8)
                lane[b, j, p] = (fld >> 5) & 7
                addr[b, j, p] = fld & 0x1F
        for j in range(POSITIONS):
            types[b, j] = (row >> (TYPE_LSB + 2 * j)) & 3
    return Schedule(n, m, list(rows), lane, addr, used, types)


def position_qubit(b, j, n):
    """Data qubit of data position j in cycle b, or None for padding."""
    half = n // 2
    offset = 4 * b + (j if j < 4 else j - 4)
    if offset >= half:
        return None
    return offset if j < 4 else half + offset


def position_check(b, j, m):
    c = 4 * b + (j - 8)
    return c if c < m else None


def port_slot(j, p):
    return p if j < 4 else 3 + p


def _max_flow_assign(demand, allowed, supply):
    """Give each cycle `demand[b]` distinct lanes from `allowed[b]`, lane use bounded by supply."""
    cycles = len(demand)
    assign = {b: [] for b in range(cycles)}
    use = [0] * LANES

    def augment(b, seen):
        for lane in range(LANES):
            if lane not in allowed[b] or lane in assign[b] or lane in seen:
                continue
            seen.add(lane)
            if use[lane] < supply[lane]:
                assign[b].append(lane)
                use[lane] += 1
                return True
            # take the lane from another cycle that can move elsewhere
            for other in range(cycles):
                if other != b and lane in assign[other]:
                    assign[other].remove(lane)
                    if augment(other, seen):
                        assign[b].append(lane)
                        return True
                    assign[other].append(lane)
        return False

    for b in range(cycles):
        for _ in range(demand[b]):
            if not augment(b, set()):
                raise ValueError("no conflict-free placement for unused ports")
    return assign


def build_schedule(code):
    """Schedule rows of a code, with padding and unused ports placed on free words."""
    n, m = code.n, code.m
    if n % 8 or m % 4 or m > MAX_CHECKS or n > MAX_QUBITS:
        raise ValueError("code size not supported")
    left_terms, right_terms = code.port_terms()
    base_of_row = np.argsort(code.check_order)

    lane = np.zeros((VAR_CYCLES, DATA_POSITIONS, PORTS), dtype=np.int32)
    addr = np.zeros_like(lane)
    used = np.zeros(lane.shape, dtype=bool)
    types = np.full((VAR_CYCLES, POSITIONS), TYPE_PAD, dtype=np.int32)
    taken = np.zeros((MAX_CHECKS, DATA_SLOTS), dtype=bool)

    # real edges
    half = n // 2
    for b in range(VAR_CYCLES):
        for j in range(DATA_POSITIONS):
            q = position_qubit(b, j, n)
            if q is None:
                continue
            types[b, j] = TYPE_DATA
            terms = left_terms if j < 4 else right_terms
            column = q if j < 4 else q - half
            for p, term in enumerate(terms):
                check = int(base_of_row[int(np.nonzero(term[:, column])[0][0])])
                slot = port_slot(j, p)
                if taken[check, slot]:
                    raise ValueError("two qubits on one check slot")
                taken[check, slot] = True
                lane[b, j, p] = check % LANES
                addr[b, j, p] = check // LANES
                used[b, j, p] = True
        for j in range(DATA_POSITIONS, POSITIONS):
            if position_check(b, j, m) is not None:
                types[b, j] = TYPE_MEAS

    # unused ports on free words, slot by slot
    for slot in range(DATA_SLOTS):
        positions = range(4) if slot < 3 else range(4, 8)
        port = slot % 3
        free = {k: [c // LANES for c in range(k, MAX_CHECKS, LANES) if not taken[c, slot]]
                for k in range(LANES)}
        demand, allowed = [], []
        for b in range(VAR_CYCLES):
            busy = {int(lane[b, j, port]) for j in positions if used[b, j, port]}
            demand.append(sum(1 for j in positions if not used[b, j, port]))
            allowed.append({k for k in range(LANES) if k not in busy})
        assign = _max_flow_assign(demand, allowed, [len(free[k]) for k in range(LANES)])
        for b in range(VAR_CYCLES):
            lanes = list(assign[b])
            for j in positions:
                if used[b, j, port]:
                    continue
                k = lanes.pop(0)
                lane[b, j, port] = k
                addr[b, j, port] = free[k].pop(0)

    schedule = Schedule(n, m, pack_rows(lane, addr, used, types), lane, addr, used, types)
    problems = check_schedule(schedule, code.h())
    if problems:
        raise ValueError("schedule check failed: " + "; ".join(problems))
    return schedule


def commit_check(rows, n, m):
    """Result code of the class commit check on a shadow copy."""
    if not (0 < n <= MAX_QUBITS and n % 8 == 0 and 0 < m <= MAX_CHECKS and m % 4 == 0):
        return COMMIT_BAD_SIZE
    schedule = unpack_rows(rows, n, m)
    for b in range(VAR_CYCLES):
        banks = set()
        for j in range(DATA_POSITIONS):
            for p in range(PORTS):
                bank = (int(schedule.lane[b, j, p]), port_slot(j, p))
                if bank in banks:
                    return COMMIT_BANK_CONFLICT
                banks.add(bank)
    if (schedule.lane > LANES - 1).any() or (schedule.addr > ADDRESSES - 1).any():
        return COMMIT_OUT_OF_RANGE
    cover = np.zeros((LANES, DATA_SLOTS, ADDRESSES), dtype=np.int32)
    for b in range(VAR_CYCLES):
        for j in range(DATA_POSITIONS):
            for p in range(PORTS):
                cover[schedule.lane[b, j, p], port_slot(j, p), schedule.addr[b, j, p]] += 1
    if (cover != 1).any():
        return COMMIT_COVERAGE
    return COMMIT_OK


def check_schedule(schedule, h):
    """Every rule a schedule must meet, as a list of problems (empty when good)."""
    problems = []
    n, m = schedule.n, schedule.m
    result = commit_check(schedule.rows, n, m)
    if result != COMMIT_OK:
        problems.append(f"commit check result {result}")
        return problems

    # used ports reproduce H on the real checks and reach no padding check
    rebuilt = np.zeros((MAX_CHECKS, n), dtype=np.uint8)
    for b in range(VAR_CYCLES):
        for j in range(DATA_POSITIONS):
            q = position_qubit(b, j, n)
            if q is None:
                if schedule.types[b, j] != TYPE_PAD or schedule.used[b, j].any():
                    problems.append(f"padding position ({b},{j}) has a used port or a real type")
                continue
            if schedule.types[b, j] != TYPE_DATA:
                problems.append(f"data position ({b},{j}) has type {schedule.types[b, j]}")
            for p in range(PORTS):
                if schedule.used[b, j, p]:
                    check = 6 * schedule.addr[b, j, p] + schedule.lane[b, j, p]
                    if check >= m:
                        problems.append(f"qubit {q} reaches padding check {check}")
                    rebuilt[check, q] ^= 1
        for j in range(DATA_POSITIONS, POSITIONS):
            real = position_check(b, j, m) is not None
            if schedule.types[b, j] != (TYPE_MEAS if real else TYPE_PAD):
                problems.append(f"measurement position ({b},{j}) has type {schedule.types[b, j]}")
    if not np.array_equal(rebuilt[:m], h):
        problems.append("used ports do not reproduce the check matrix")

    # four lanes per cycle on every port
    for b in range(VAR_CYCLES):
        for j0 in (0, 4):
            for p in range(PORTS):
                lanes = [int(schedule.lane[b, j, p]) for j in range(j0, j0 + 4)]
                if len(set(lanes)) != 4:
                    problems.append(f"cycle {b} port {p} repeats a lane")
    return problems


def class_check_matrix(schedule):
    """Check matrix (m x n) rebuilt from a schedule's used ports."""
    h = np.zeros((schedule.m, schedule.n), dtype=np.uint8)
    for b in range(VAR_CYCLES):
        for j in range(DATA_POSITIONS):
            q = position_qubit(b, j, schedule.n)
            if q is None:
                continue
            for p in range(PORTS):
                if schedule.used[b, j, p]:
                    h[6 * schedule.addr[b, j, p] + schedule.lane[b, j, p], q] ^= 1
    return h
