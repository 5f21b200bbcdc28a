"""Register model of the control port, written from the Registers section of the specification.

Offsets, reset values, access types and refusal rules are copied from the register table and
the paragraphs below it. The model is event based: the test applies writes, reads and hardware
events to it in the order the bench drives them, and reads are only compared in quiet cycles.
"""

from collections import deque

OKAY, SLVERR = 0, 2

ID, VERSION, GEOMETRY, CTRL, STATUS = 0x000, 0x004, 0x008, 0x00C, 0x010
SHAPE, BUBBLE, SCRUB = 0x014, 0x018, 0x01C
CMD_BASE_LO, CMD_BASE_HI, CMD_SIZE, CMD_PROD, CMD_CONS, HALT_INFO = 0x020, 0x024, 0x028, 0x02C, 0x030, 0x034
CPL_BASE_LO, CPL_BASE_HI, CPL_SIZE, CPL_PROD, CPL_CONS = 0x040, 0x044, 0x048, 0x04C, 0x050
INT_STATUS, INT_ENABLE, INT_COALESCE = 0x060, 0x064, 0x068
URPF_DISCARD_LO, URPF_DISCARD_HI = 0x070, 0x074
ECMP_WINDOW, ECMP_SEED, ECMP_GEOMETRY = 0x078, 0x07C, 0x080
ACL_CTRL, ACL_GEOMETRY = 0x084, 0x088
COUNTER_BASE, COUNTERS = 0x100, 23
ERRLOG_STATUS, ERRLOG_DATA0, ERRLOG_DATA1, ERRLOG_POP = 0x200, 0x204, 0x208, 0x20C
UELOG_PENDING, UELOG_BASE, RAMS = 0x220, 0x240, 23

CTRL_LOOKUP_EN, CTRL_RING_EN, CTRL_RING_RESET, CTRL_RING_RESTART = 0, 1, 2, 3
INT_COMPLETION, INT_RING_HALT, INT_CPL_WRITE_ERROR, INT_ECC_CORRECTED = 0, 1, 2, 3
INT_ECC_UNCORRECTABLE, INT_LOG_OVERFLOW, INT_SHAPE_REFUSED, INT_RING_RESET_DONE = 4, 5, 6, 7
CNT_CORRECTED, CNT_UNCORRECTABLE, CNT_SCRUB_PASSES = 10, 11, 12
CNT_URPF_CHECKED, CNT_URPF_FAILS, CNT_URPF_UNKNOWN, CNT_STALL_SECOND_SLOT = 13, 14, 15, 16
CNT_ECMP_RESOLVED, CNT_ECMP_EMPTY = 17, 18
CNT_ACL_CLASSIFIED, CNT_ACL_MATCHES, CNT_ACL_NO_MATCH, CNT_ACL_POISONED = 19, 20, 21, 22
RAM_VDEF, RAM_GROUP, RAM_MEMBER = 10, 11, 12
RAM_ACL_ROOT, RAM_ACL_LEVEL0, RAM_ACL_RULE = 13, 14, 22
# bits 3:0 of ERRLOG_DATA1 keep the codes below 15 and read 15 for an ACL RAM
RAM_OLD_ACL = 15
ACL_LEVELS, ACL_BANKS = 8, 16
ACL_CTRL_ENABLE = 0x1
VERSION_VALUE = 0x00010003
LATENCY = 56
ECMP_WINDOW_ENABLE, ECMP_WINDOW_BASE_SHIFT = 0x1, 12
KIND_CORRECTED, KIND_UNCORRECTABLE, KIND_FORMAT, KIND_MAP_FAULT = 0, 1, 2, 3
LOG_DEPTH = 16
OVERFLOW_MAX = 255

# read/write registers: reset value and the bits that hold state
STORED = {
    CTRL: (0, 0x3),
    SHAPE: (0x1710, 0x1F1F),
    BUBBLE: (63, 0x3F),
    SCRUB: (0, 0xFFFF),
    CMD_BASE_LO: (0, 0xFFFFF000),
    CMD_BASE_HI: (0, 0xFFFFFFFF),
    CMD_SIZE: (4, 0x1F),
    CMD_PROD: (0, 0xFFFFF),
    CPL_BASE_LO: (0, 0xFFFFFFE0),
    CPL_BASE_HI: (0, 0xFFFFFFFF),
    CPL_SIZE: (2, 0x1F),
    CPL_CONS: (0, 0xFFFFF),
    INT_ENABLE: (0, 0xFF),
    INT_COALESCE: (0x00000001, 0xFFFF00FF),
    URPF_DISCARD_LO: (0xFFFFF, 0xFFFFF),
    URPF_DISCARD_HI: (0, 0xFFFFF),
    ECMP_WINDOW: (0, 0xFF << ECMP_WINDOW_BASE_SHIFT | ECMP_WINDOW_ENABLE),
    ECMP_SEED: (0, 0xFFFF),
    ACL_CTRL: (0, ACL_CTRL_ENABLE),
}
READ_ONLY = {ID, VERSION, GEOMETRY, STATUS, HALT_INFO, CPL_PROD, ECMP_GEOMETRY, ACL_GEOMETRY, ERRLOG_STATUS,
             ERRLOG_DATA0, ERRLOG_DATA1}
RANGES = {BUBBLE: (1, 63), CMD_SIZE: (4, 20), CPL_SIZE: (2, 20)}
W_MIN, W_MAX = 8, 24


def counter_offsets():
    return [COUNTER_BASE + 8 * index + half for index in range(COUNTERS) for half in (0, 4)]


def uelog_offsets():
    return [UELOG_BASE + 4 * ram for ram in range(RAMS)]


def mapped(offset):
    return (offset in STORED or offset in READ_ONLY or offset in (CMD_CONS, INT_STATUS, ERRLOG_POP, UELOG_PENDING)
            or offset in counter_offsets() or offset in uelog_offsets())


def strobe_mask(strobes):
    return sum(0xFF << (8 * byte) for byte in range(4) if (strobes >> byte) & 1)


class Inputs:
    """Status the register block reads from the rest of the design."""

    def __init__(self):
        self.init_done = 0
        self.pipe_empty = 1
        self.halted = 0
        self.halt_code = 0
        self.halt_opcode = 0
        self.reset_done = 1
        self.ring_idle = 1
        self.cmd_cons = 0
        self.cpl_prod = 0


class CsrModel:
    def __init__(self, tile_bits, word_bits, record_bits, bucket_bits, group_bits, slot_bits, acl_word_bits,
                 acl_row_bits):
        self.geometry = (8 | (tile_bits << 4) | (word_bits << 8) | (4 << 12) | (record_bits << 16)
                         | (bucket_bits << 20) | (LATENCY << 24))
        self.ecmp_geometry = group_bits | slot_bits << 4
        self.acl_geometry = ACL_LEVELS | acl_word_bits << 4 | ACL_BANKS << 8 | acl_row_bits << 16
        self.inputs = Inputs()
        self.reset()

    def reset(self):
        self.stored = {offset: value for offset, (value, _) in STORED.items()}
        self.int_status = 0
        self.counters = [0] * COUNTERS
        self.counter_steps = [0] * COUNTERS
        self.hi_latch = 0
        self.log = deque()
        self.stage = {}
        self.overflow = 0
        self.overflow_step = 0
        self.ue_pending = [0] * RAMS
        self.ue_addr = [0] * RAMS
        self.coalesced = 0
        self.pulses = []

    # interrupt
    def irq(self):
        return int(bool(self.int_status & self.stored[INT_ENABLE]))

    def raise_cause(self, cause):
        self.int_status |= 1 << cause

    # register access
    def write(self, offset, data, strobes=0xF):
        """Apply a write; return the expected response. Side pulses are queued in self.pulses."""
        mask = strobe_mask(strobes)
        if not mapped(offset):
            return SLVERR
        if offset in READ_ONLY or offset in counter_offsets() or offset in uelog_offsets():
            return OKAY
        if offset == INT_STATUS:
            self.int_status &= ~(data & mask & 0xFF)
            return OKAY
        if offset == UELOG_PENDING:
            for ram in range(RAMS):
                if (data & mask) >> ram & 1:
                    self.ue_pending[ram] = 0
            return OKAY
        if offset == ERRLOG_POP:
            if (data & mask) & 1 and self.log:
                self.log.popleft()
            return OKAY
        if offset == CMD_CONS:
            if not (self.inputs.halted or not self.ctrl(CTRL_RING_EN)):
                return SLVERR
            value = ((self.inputs.cmd_cons & ~mask) | (data & mask)) & 0xFFFFF
            self.pulses.append(("cmd_cons_wr", value))
            return OKAY
        _, keep = STORED[offset]
        value = ((self.stored[offset] & ~mask) | (data & mask)) & keep
        if offset == SHAPE:
            widths = (value & 0x1F, (value >> 8) & 0x1F)
            if (self.ctrl(CTRL_LOOKUP_EN) or not self.inputs.pipe_empty
                    or any(not W_MIN <= width <= W_MAX for width in widths)):
                self.raise_cause(INT_SHAPE_REFUSED)
                return SLVERR
        if offset in RANGES:
            low, high = RANGES[offset]
            if not low <= value <= high:
                return SLVERR
        if offset == CTRL and mask & 0xFF:
            if data >> CTRL_RING_RESET & 1:
                self.pulses.append(("ring_reset", 1))
            if data >> CTRL_RING_RESTART & 1:
                self.pulses.append(("restart", 1))
        if offset == CMD_PROD:
            self.pulses.append(("doorbell", 1))
        self.stored[offset] = value
        return OKAY

    def ctrl(self, bit):
        return self.stored[CTRL] >> bit & 1

    def read(self, offset):
        """Return (data, response) of a read, and apply the read's own side effect."""
        if not mapped(offset):
            return 0, SLVERR
        inputs = self.inputs
        if offset in STORED:
            return self.stored[offset], OKAY
        if offset in counter_offsets():
            index, half = divmod(offset - COUNTER_BASE, 8)
            if half == 0:
                self.hi_latch = self.counters[index] >> 32
                return self.counters[index] & 0xFFFFFFFF, OKAY
            return self.hi_latch, OKAY
        if offset in uelog_offsets():
            return self.ue_addr[(offset - UELOG_BASE) // 4], OKAY
        value = {
            ID: 0x4F4C504D,
            VERSION: VERSION_VALUE,
            GEOMETRY: self.geometry,
            ECMP_GEOMETRY: self.ecmp_geometry,
            ACL_GEOMETRY: self.acl_geometry,
            STATUS: (inputs.init_done | inputs.halted << 1 | inputs.reset_done << 2 | inputs.ring_idle << 3
                     | inputs.pipe_empty << 4),
            CMD_CONS: inputs.cmd_cons,
            HALT_INFO: inputs.halt_code | inputs.halt_opcode << 8,
            CPL_PROD: inputs.cpl_prod,
            INT_STATUS: self.int_status,
            ERRLOG_STATUS: len(self.log) | self.overflow << 16,
            UELOG_PENDING: sum(bit << ram for ram, bit in enumerate(self.ue_pending)),
        }.get(offset)
        if value is not None:
            return value, OKAY
        if offset == ERRLOG_DATA0:
            return (self.data0(self.log[0]) if self.log else None), OKAY
        if offset == ERRLOG_DATA1:
            return (self.data1(self.log[0]) if self.log else None), OKAY
        return None, OKAY

    def apply_counter_steps(self):
        """One clock edge of the counters and the overflow count: the steps registered at the edge before are
        added."""
        for index, step in enumerate(self.counter_steps):
            self.counters[index] = (self.counters[index] + step) % (1 << 64)
        self.counter_steps = [0] * COUNTERS
        self.overflow = min(OVERFLOW_MAX, self.overflow + self.overflow_step)
        self.overflow_step = 0

    # error log
    @staticmethod
    def data0(entry):
        return entry["addr"] | entry["syndrome"] << 20 | entry["codeword"] << 28

    @staticmethod
    def data1(entry):
        ram = entry["ram"]
        return min(ram, RAM_OLD_ACL) | entry["kind"] << 4 | entry["scrub"] << 6 | ram << 8 | 1 << 31

    def error_events(self, events):
        """One clock edge of the error log, with the events found in that cycle (each a dict with ram, kind, addr,
        syndrome, codeword and scrub). Each RAM has one staging entry; the lowest staged entry moves to the FIFO."""
        drained = None
        if self.stage:
            ram = min(self.stage)
            entry = self.stage[ram]
            duplicate = entry["kind"] == KIND_CORRECTED and any(
                held["ram"] == ram and held["addr"] == entry["addr"] for held in self.log)
            if duplicate or len(self.log) < LOG_DEPTH:
                if not duplicate:
                    self.log.append(entry)
                del self.stage[ram]
                drained = ram
        for event in sorted(events, key=lambda item: item["ram"]):
            kind = event["kind"]
            if kind == KIND_CORRECTED:
                self.counter_steps[CNT_CORRECTED] += 1
                self.raise_cause(INT_ECC_CORRECTED)
            if kind == KIND_UNCORRECTABLE:
                self.counter_steps[CNT_UNCORRECTABLE] += 1
                self.raise_cause(INT_ECC_UNCORRECTABLE)
                if not self.ue_pending[event["ram"]]:
                    self.ue_pending[event["ram"]] = 1
                    self.ue_addr[event["ram"]] = event["addr"]
            if event["ram"] in self.stage:
                self.overflow_step += 1
                self.raise_cause(INT_LOG_OVERFLOW)
            else:
                self.stage[event["ram"]] = dict(event)

    # completion coalescing by count; the timer is checked with its own tolerance
    def completion(self):
        count = self.stored[INT_COALESCE] & 0xFF or 1
        self.coalesced += 1
        if self.coalesced >= count:
            self.coalesced = 0
            self.raise_cause(INT_COMPLETION)

    def timer_fired(self):
        self.coalesced = 0
        self.raise_cause(INT_COMPLETION)
