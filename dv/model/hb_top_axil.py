"""Host scenario with overlapping AXI4-Lite writes and reads on independent channels."""

import random

import hb_formats as fmt
import hb_stream as hs
import hb_top_vectors as tv
from hb_top_vectors import Host, ScenarioError

STREAMS = 16
CLASSES = 4
ORDERS = "ADSR"
SETTLE_CYCLES = 2000
GROUP_CYCLES = 60
STATUS_READY = 0x1
SSTATUS_MASK = 0xFF07
LOG_ENTRIES = 16


class RegisterFile:
    """The host's view of the registers this scenario touches."""

    def __init__(self):
        self.values = {}
        self.masks = {}
        self.unknown = set()

        self.add(tv.REG_IRQ_ENABLE, 0, 0x3F)
        # no stream is enabled here, so every in-range mode value is taken
        self.add(tv.REG_INPUT_MODE, 0, 0xFFFF)
        for stream in range(STREAMS):
            self.add(tv.stream_reg(stream, tv.SREG_WEIGHT), 1, 0xF)
            self.add(tv.stream_reg(stream, tv.SREG_CAP), 200, 0xFF)
            self.add(tv.stream_reg(stream, tv.SREG_SOLUTIONS), 1, 0x7)
            self.add(tv.stream_reg(stream, tv.SREG_PERIOD), 4000, 0xFFFFFF)
            self.add(tv.stream_reg(stream, tv.SREG_SEED), 0, 0xFFFFFFFF)
        for cls in range(CLASSES):
            self.add(tv.class_reg(cls, tv.KREG_OFFSET), 0, 0xF)
            self.add(tv.class_reg(cls, tv.KREG_GAMMA0), 0, 0x3F)
            self.add(tv.class_reg(cls, tv.KREG_LEGLEN), 0, 0x7F)
            for i in range(4):
                self.add(tv.class_reg(cls, tv.KREG_GAMMA_TABLE + 4 * i), 0, 0x3F3F3F3F)
            for entry in (0, 6, 15):
                self.add(tv.soft_prior_reg(cls, entry), fmt.PRIOR_ZERO, 0x1FF)
            # the schedule window is SRAM, so a word holds nothing known before its first write
            for b in (0, 17, 35):
                for j in (0, 3, 7):
                    self.add(tv.sched_reg(cls, b, j), 0, 0xFFFFFFFF)
                    self.unknown.add(tv.sched_reg(cls, b, j))

        # read-only registers with the value they hold while nothing runs
        self.fixed = [(tv.REG_ID, tv.ID_VALUE, 0xFFFFFFFF),
                      (tv.REG_STATUS, STATUS_READY, 0xF1),
                      (tv.REG_DROPPED, 0, 0xFFFFFFFF),
                      (tv.REG_CLASS_STATUS + 4, 0xF0, 0x1F7),
                      (tv.stream_reg(5, tv.SREG_STATUS), 0, SSTATUS_MASK),
                      (tv.count_reg(9, tv.CREG_WINDOWS), 0, 0xFFFFFFFF),
                      (tv.count_reg(14, tv.CREG_MISSES), 0, 0xFFFFFFFF)]
        self.unmapped = [0x0028, 0x00FC, 0x0300, 0x0614, 0x09FC, 0x0B00, 0x3FFC, 0x8000]

    def add(self, addr, reset, mask):
        self.values[addr] = reset
        self.masks[addr] = mask

    def readback(self, addr, value):
        """What a register reads after a taken write of value."""
        if is_soft_prior(addr):
            return fmt.prior_from_bits(value)
        return value

    def stream_of(self, addr):
        if tv.REG_STREAM_BASE <= addr < tv.REG_STREAM_BASE + 0x20 * STREAMS:
            return (addr - tv.REG_STREAM_BASE) // 0x20
        return 0


def is_soft_prior(addr):
    return tv.REG_SOFT_PRIOR <= addr < tv.REG_SOFT_PRIOR + 0x40 * CLASSES


def legal_value(rng, addr):
    """A value inside the register's range."""
    offset = (addr - tv.REG_STREAM_BASE) % 0x20 if addr >= tv.REG_STREAM_BASE else None
    if addr == tv.REG_IRQ_ENABLE:
        return rng.randrange(0x40)
    if addr == tv.REG_INPUT_MODE:
        return rng.getrandbits(16)
    if is_soft_prior(addr):
        return fmt.float_to_bits(rng.choice((0.0, 0.5, 1.0, rng.uniform(1e-6, 0.2))))
    if addr < tv.REG_CLASS_BASE:
        return {tv.SREG_WEIGHT: lambda: rng.randint(1, 8),
                tv.SREG_CAP: lambda: rng.randint(1, 200),
                tv.SREG_SOLUTIONS: lambda: rng.randint(1, 4),
                tv.SREG_PERIOD: lambda: rng.randint(1, 0xFFFFFF),
                tv.SREG_SEED: lambda: rng.getrandbits(32)}[offset]()
    if addr >= tv.REG_SCHED_BASE:
        return rng.getrandbits(32)
    field = (addr - tv.REG_CLASS_BASE) % 0x40
    if field == tv.KREG_OFFSET:
        return rng.randrange(16)
    if field == tv.KREG_GAMMA0:
        return rng.randrange(64)
    if field == tv.KREG_LEGLEN:
        return rng.randint(8, 64)
    return rng.getrandbits(32) & 0x3F3F3F3F


def out_of_range(rng, addr):
    """A value the register refuses and the code it logs, or None where every value is taken."""
    if addr == tv.REG_INPUT_MODE:
        return (1 << rng.randrange(16, 32)) | rng.getrandbits(16), hs.ERR_BAD_VALUE
    if is_soft_prior(addr):
        return rng.choice((0x7FC00000, 0xBF800000, 0x3F800001, 0x7F800000)), hs.ERR_PRIOR_INVALID
    if not tv.REG_STREAM_BASE <= addr < tv.REG_COUNT_BASE:
        return None
    offset = (addr - tv.REG_STREAM_BASE) % 0x20
    choices = {tv.SREG_WEIGHT: (0, 9, 0x11), tv.SREG_CAP: (0, 201, 0x100),
               tv.SREG_SOLUTIONS: (0, 5, 0x101), tv.SREG_PERIOD: (0, 0x1000000)}
    if offset not in choices:
        return None
    return rng.choice(choices[offset]), hs.ERR_BAD_VALUE


def scenario_axil_overlap(spec):
    """Groups of writes and reads that overlap on the host port, with no traffic."""
    rng = random.Random(spec["seed"])
    regs = RegisterFile()
    host = Host()
    host.read(tv.REG_ID, tv.ID_VALUE)
    errors = []
    counts = {"writes": 0, "reads": 0, "refused": 0, "pops": 0}
    writable = sorted(regs.values)
    order_turn = 0

    for _ in range(spec["groups"]):
        writes = []
        reads = []
        targets = rng.sample(writable, rng.randint(2, spec.get("max_writes", 6)))
        pending = {}
        accepted = set()
        for addr in targets:
            order = ORDERS[order_turn % len(ORDERS)]
            order_turn += 1
            old = regs.values[addr]
            kind = rng.random()
            bad = out_of_range(rng, addr)
            if kind < 0.15 and bad is not None and len(errors) < spec.get("max_errors", 12):
                value, code = bad
                writes.append(f"AXIL_W {addr:04X} {value:08X} F {tv.RESP_SLVERR} {order}")
                errors.append((code, regs.stream_of(addr), addr))
                counts["refused"] += 1
                pending[addr] = old
            elif kind < 0.25:
                value = legal_value(rng, addr)
                strobe = rng.choice([0x0, 0x1, 0x3, 0x7, 0x8, 0xC, 0xE])
                writes.append(f"AXIL_W {addr:04X} {value:08X} {strobe:X} {tv.RESP_SLVERR} "
                              f"{order}")
                counts["refused"] += 1
                pending[addr] = old
            else:
                value = legal_value(rng, addr)
                writes.append(f"AXIL_W {addr:04X} {value:08X} F {tv.RESP_OKAY} {order}")
                pending[addr] = regs.readback(addr, value)
                accepted.add(addr)
        if rng.random() < 0.3:
            fixed, value, mask = rng.choice(regs.fixed)
            writes.append(f"AXIL_W {fixed:04X} {rng.getrandbits(32):08X} F {tv.RESP_SLVERR} "
                          f"{ORDERS[order_turn % len(ORDERS)]}")
            order_turn += 1
            counts["refused"] += 1

        # Reads of a register written in the same group may see either value,
        # because the interface leaves the order of a read and a write open.
        for _ in range(rng.randint(2, spec.get("max_reads", 6))):
            choice = rng.random()
            if choice < 0.45:
                addr = rng.choice(targets)
                if addr in regs.unknown:
                    continue
                old, new = regs.values[addr], pending[addr]
                mask = regs.masks[addr]
                reads.append(f"AXIL_R {addr:04X} {old & mask:08X} {new & mask:08X} {mask:08X} "
                             f"{tv.RESP_OKAY}")
            elif choice < 0.7:
                addr = rng.choice(writable)
                if addr in pending or addr in regs.unknown:
                    continue
                mask = regs.masks[addr]
                value = regs.values[addr] & mask
                reads.append(f"AXIL_R {addr:04X} {value:08X} {value:08X} {mask:08X} "
                             f"{tv.RESP_OKAY}")
            elif choice < 0.82:
                addr, value, mask = rng.choice(regs.fixed)
                reads.append(f"AXIL_R {addr:04X} {value & mask:08X} {value & mask:08X} "
                             f"{mask:08X} {tv.RESP_OKAY}")
            elif choice < 0.9:
                addr = rng.choice(regs.unmapped)
                reads.append(f"AXIL_R {addr:04X} 00000000 00000000 FFFFFFFF {tv.RESP_SLVERR}")
            else:
                reads.append("AXIL_POP")
                counts["pops"] += 1

        regs.values.update(pending)
        regs.unknown -= accepted
        host.lines.append("AXIL_GROUP")
        host.lines += writes + reads
        host.lines.append("AXIL_END")
        host.cycles += GROUP_CYCLES + tv.HOST_ACCESS_CYCLES * (len(writes) + len(reads))
        counts["writes"] += len(writes)
        counts["reads"] += len(reads)

    # every register once more, one access at a time
    for addr in writable:
        if addr not in regs.unknown:
            host.read(addr, regs.values[addr], regs.masks[addr])
    if len(errors) > LOG_ENTRIES:
        raise ScenarioError("more refused values than the log holds")
    host.read(tv.REG_ERRLOG_LEVEL, 0, 0x100)
    host.read(tv.REG_IRQ_STATUS, tv.IRQ_ERROR if errors else 0, tv.IRQ_ERROR | tv.IRQ_LOG_OVERFLOW)

    lines = [f"# {spec.get('title', 'overlapping host accesses')}"] + host.lines
    lines.append("EXPECT_OVERLAP")
    lines += [tv.err_line(entry) for entry in errors]
    lines.append(f"DONE_AFTER {host.cycles + SETTLE_CYCLES}")
    summary = [f"{spec['groups']} groups, {counts['writes']} writes ({counts['refused']} "
               f"refused), {counts['reads']} reads ({counts['pops']} log pops), "
               f"{len(errors)} log entries"]
    return lines, summary, []


tv.SCENARIOS.update({
    "axil_overlap": scenario_axil_overlap,
})
