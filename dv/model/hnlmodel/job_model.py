"""Job-level model of the register port, profile store, rings and interrupts"""

import collections
import dataclasses

import numpy as np

from . import constants as pkg
from .channel import front_end
from .decoder import decode
from .encoder import column_sources, encode, pack_bits, unpack_bits
from .profile import Profile, buffer_rows, validate
from . import stream as st

NUM_QUEUES = 4
NUM_PROFILES = 8
NUM_SLOTS = 2

# Responses
OKAY = 0
SLVERR = 2
DECERR = 3

# Global registers
REG_ID = 0x0000
REG_CONFIG = 0x0004
REG_CTRL = 0x0008
REG_STATUS = 0x000C
REG_CORE_AWAKE = 0x0010
REG_IRQ_STATUS = 0x0014
REG_SLOT_BUSY = 0x0018
REG_STREAM_STATUS = 0x0020
REG_STREAM_DROPPED = 0x0040
ID_VALUE = 0x484E4C13  # block code "HNL", release 1.3

# Shadow profile and commit
REG_SH_CODE = 0x0100
REG_SH_BLOCK = 0x0104
REG_SH_SCHED = 0x0108
REG_SH_PUNCT = 0x010C
REG_SH_PUNCT_MASK0 = 0x0110
REG_SH_PUNCT_MASK1 = 0x0114
REG_SH_CRC_POLY = 0x0118
REG_SH_CRC_INIT = 0x011C
REG_SH_TAPS_BASE = 0x0120
REG_SH_PERM_INDEX = 0x0140
REG_SH_PERM_DATA = 0x0144
REG_COMMIT = 0x0150
REG_COMMIT_STATUS = 0x0154
REG_PROFILE_VALID = 0x0158

# Writable bits of the shadow registers
SHADOW_MASKS = {
    REG_SH_CODE: 0x07373F07,
    REG_SH_BLOCK: 0x000307FF,
    REG_SH_SCHED: 0x1F0FFFF7,
    REG_SH_PUNCT: 0x0000003F,
    REG_SH_PUNCT_MASK0: 0xFFFFFFFF,
    REG_SH_PUNCT_MASK1: 0xFFFFFFFF,
    REG_SH_CRC_POLY: 0xFFFFFFFF,
    REG_SH_CRC_INIT: 0xFFFFFFFF,
}
for _generator in range(pkg.K_MAX):
    SHADOW_MASKS[REG_SH_TAPS_BASE + 8 * _generator] = 0x3F3F3F3F
    SHADOW_MASKS[REG_SH_TAPS_BASE + 8 * _generator + 4] = 0x00003F3F
PERM_INDEX_MASK = 0x3FF

# Queue registers
REG_QUEUE_BASE = 0x1000
QUEUE_STRIDE = 0x100
Q_CTRL = 0x00
Q_STATUS = 0x04
Q_DESC_BASE_LO = 0x08
Q_DESC_BASE_HI = 0x0C
Q_DESC_SIZE = 0x10
Q_DESC_TAIL = 0x14
Q_DESC_HEAD = 0x18
Q_CPL_BASE_LO = 0x20
Q_CPL_BASE_HI = 0x24
Q_CPL_SIZE = 0x28
Q_CPL_HEAD = 0x2C
Q_CPL_TAIL = 0x30
Q_IRQ_COUNT = 0x34
Q_IRQ_TIMEOUT = 0x38
Q_DROPPED = 0x3C
Q_ABORT_FIRST = 0x40
Q_ABORT_COUNT = 0x44

Q_CTRL_ENABLE = 1 << 0
Q_CTRL_HIGH = 1 << 1
Q_CTRL_ABORT = 1 << 2
Q_CTRL_IRQ_ENABLE = 1 << 3

Q_STATUS_ENABLED = 1 << 0
Q_STATUS_HALTED = 1 << 1
Q_STATUS_ABORTING = 1 << 2
Q_STATUS_ABORT_DONE = 1 << 3
Q_STATUS_IRQ = 1 << 4
Q_STATUS_CAUSE_LSB = 8
CAUSE_NONE = 0
CAUSE_DESC_ERROR = 1
CAUSE_CPL_WRITE_ERROR = 2

CPL_ENTRIES = 32
CPL_QUEUE_CAP = 20
CPL_QUEUE_RESERVE = 4
CPL_FLAGS = 128
INDEX_MASK = 0xFFFF

# Descriptor and completion record
DESC_BYTES = 64
CPL_BYTES = 32
OP_ENCODE = 1
OP_DECODE = 2

JOB_OK = 0
JOB_PROFILE_EMPTY = 1
JOB_LENGTH_ERROR = 2
JOB_BUS_ERROR = 3
JOB_ABORTED = 4
JOB_DESC_ERROR = 5
JOB_BAD_DESCRIPTOR = 6
JOB_STREAM_ERROR = 7

CONTROL_STREAM = 1 << 11
CONTROL_CHANNEL_LSB = 12

CRC_LENGTHS = (0, 16, 24, 32)

COMMIT_STATUS_BUSY = 1 << 0
COMMIT_STATUS_DONE = 1 << 1


def queue_reg(queue, offset):
    return REG_QUEUE_BASE + queue * QUEUE_STRIDE + offset


def stream_dropped_reg(channel):
    return REG_STREAM_DROPPED + 4 * channel


def apply_strobe(old, new, strobe):
    mask = 0
    for byte in range(4):
        if strobe >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask) | (new & mask)


# ---------------------------------------------------------------------------
# Memory
# ---------------------------------------------------------------------------

class Memory:
    """Sparse byte memory with error ranges, like the testbench's memory slave.

    Unwritten bytes read 0. An error range [lo, hi) answers SLVERR to any transfer
    that touches it; a failed write changes nothing.
    """

    PAGE = 4096

    def __init__(self):
        self.pages = {}
        self.read_errors = []
        self.write_errors = []

    def copy(self):
        other = Memory()
        other.pages = {number: bytearray(page) for number, page in self.pages.items()}
        other.read_errors = list(self.read_errors)
        other.write_errors = list(self.write_errors)
        return other

    def write(self, addr, data):
        data = bytes(data)
        position = 0
        while position < len(data):
            number, offset = divmod(addr + position, self.PAGE)
            count = min(len(data) - position, self.PAGE - offset)
            page = self.pages.setdefault(number, bytearray(self.PAGE))
            page[offset:offset + count] = data[position:position + count]
            position += count

    def read(self, addr, count):
        out = bytearray()
        while len(out) < count:
            number, offset = divmod(addr + len(out), self.PAGE)
            take = min(count - len(out), self.PAGE - offset)
            page = self.pages.get(number)
            out += page[offset:offset + take] if page is not None else bytes(take)
        return bytes(out)

    def add_read_error(self, lo, hi):
        self.read_errors.append((lo, hi))

    def add_write_error(self, lo, hi):
        self.write_errors.append((lo, hi))

    def clear_errors(self):
        self.read_errors.clear()
        self.write_errors.clear()

    @staticmethod
    def _first_hit(ranges, addr, count):
        hits = [max(lo, addr) - addr for lo, hi in ranges if lo < addr + count and addr < hi]
        return min(hits) if hits else None

    def read_fault(self, addr, count):
        """Offset of the first byte of [addr, addr+count) in a read error range, or None."""
        return self._first_hit(self.read_errors, addr, count) if count > 0 else None

    def write_fault(self, addr, count):
        return self._first_hit(self.write_errors, addr, count) if count > 0 else None


# ---------------------------------------------------------------------------
# Descriptors, records and profiles as bytes and register writes
# ---------------------------------------------------------------------------

@dataclasses.dataclass
class Descriptor:
    op: int
    profile: int
    chain_length: int
    early: bool = False
    harq_combine: bool = False
    harq_store: bool = False
    tag: int = 0
    in_addr: int = 0
    out_addr: int = 0
    status_addr: int = 0
    harq_in_addr: int = 0
    harq_out_addr: int = 0
    in_len: int = 0
    out_len: int = 0
    status_len: int = 0
    harq_len: int = 0
    stream: bool = False
    channel: int = 0

    def control(self):
        return ((self.op & 3) | (self.profile & 7) << 4 | int(self.early) << 8 | int(self.harq_combine) << 9
                | int(self.harq_store) << 10 | int(self.stream) << 11 | (self.channel & 0xF) << CONTROL_CHANNEL_LSB
                | (self.chain_length & 0xFFFF) << 16)

    def to_bytes(self):
        words = [(0x00, 4, self.control()), (0x04, 4, self.tag), (0x08, 8, self.in_addr), (0x10, 8, self.out_addr),
                 (0x18, 8, self.status_addr), (0x20, 8, self.harq_in_addr), (0x28, 8, self.harq_out_addr),
                 (0x30, 4, self.in_len), (0x34, 4, self.out_len), (0x38, 4, self.status_len),
                 (0x3C, 4, self.harq_len)]
        data = bytearray(DESC_BYTES)
        for offset, size, value in words:
            data[offset:offset + size] = int(value).to_bytes(size, "little")
        return bytes(data)

    @classmethod
    def from_bytes(cls, data):
        def field(offset, size):
            return int.from_bytes(data[offset:offset + size], "little")
        control = field(0x00, 4)
        return cls(op=control & 3, profile=control >> 4 & 7, early=bool(control >> 8 & 1),
                   harq_combine=bool(control >> 9 & 1), harq_store=bool(control >> 10 & 1),
                   stream=bool(control & CONTROL_STREAM), channel=control >> CONTROL_CHANNEL_LSB & 0xF,
                   chain_length=control >> 16, tag=field(0x04, 4), in_addr=field(0x08, 8),
                   out_addr=field(0x10, 8), status_addr=field(0x18, 8), harq_in_addr=field(0x20, 8),
                   harq_out_addr=field(0x28, 8), in_len=field(0x30, 4), out_len=field(0x34, 4),
                   status_len=field(0x38, 4), harq_len=field(0x3C, 4))


@dataclasses.dataclass
class Record:
    ring_idx: int
    code: int
    op: int = 0
    tag: int = 0
    blocks: int = 0
    crc_passes: int = 0
    calls: int = 0
    mem_accesses: int = 0

    def status(self):
        return (self.code & 0xFF) | (self.op & 3) << 8 | (self.ring_idx & INDEX_MASK) << 16

    def to_bytes(self):
        words = [self.tag, self.status(), self.blocks, self.crc_passes, self.calls, self.mem_accesses, 0, 0]
        return b"".join(int(word & 0xFFFFFFFF).to_bytes(4, "little") for word in words)

    @classmethod
    def from_bytes(cls, data):
        words = [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(8)]
        return cls(ring_idx=words[1] >> 16, code=words[1] & 0xFF, op=words[1] >> 8 & 3, tag=words[0],
                   blocks=words[2], crc_passes=words[3], calls=words[4], mem_accesses=words[5])


def crc_select(crc_len):
    return CRC_LENGTHS.index(crc_len)


def profile_writes(profile):
    """Register writes that load a profile into the shadow, permutation included."""
    p = profile
    writes = [
        (REG_SH_CODE, (p.k & 7) | (p.m & 0x3F) << 8 | (p.j & 7) << 16 | (p.msc & 3) << 20 | (p.w & 7) << 24),
        (REG_SH_BLOCK, (p.t_len & 0x7FF) | crc_select(p.crc_len) << 16),
        (REG_SH_SCHED, (p.iv & 7) | (p.ih & 0xF) << 4 | (p.min_sweeps & 0xF) << 8 | (p.change_window & 1) << 12
         | (p.crc_next & 1) << 13 | (p.first_reverse & 1) << 14
         | (p.feedback & 1) << 15 | (p.offset & 0xF) << 16 | (p.scale & 0x1F) << 24),
        (REG_SH_PUNCT, p.punct_period & 0x3F),
        (REG_SH_PUNCT_MASK0, p.punct_mask[0]),
        (REG_SH_PUNCT_MASK1, p.punct_mask[1]),
        (REG_SH_CRC_POLY, p.crc_poly & 0xFFFFFFFF),
        (REG_SH_CRC_INIT, p.crc_init & 0xFFFFFFFF),
    ]
    for generator in range(pkg.K_MAX):
        taps = list(p.taps[generator]) if generator < len(p.taps) else []
        taps = (taps + [0] * pkg.J_MAX)[:pkg.J_MAX]
        low = sum((tap & 0x3F) << (8 * i) for i, tap in enumerate(taps[:4]))
        high = (taps[4] & 0x3F) | (taps[5] & 0x3F) << 8
        writes += [(REG_SH_TAPS_BASE + 8 * generator, low), (REG_SH_TAPS_BASE + 8 * generator + 4, high)]
    writes.append((REG_SH_PERM_INDEX, 0))
    writes += [(REG_SH_PERM_DATA, entry & PERM_INDEX_MASK) for entry in p.perm]
    return writes


def commit_detail(profile, code):
    """Error detail of a rejected commit, as the interface specification gives it."""
    p = profile
    if code in (14, 15):
        for generator in range(p.k):
            used = list(p.taps[generator][:p.j])
            if code == 14 and any(tap > p.m for tap in used):
                return generator
            if code == 15 and len(set(used)) != len(used):
                return generator
    perm = list(p.perm)[:p.t_len]
    if code == 16:
        return next(position for position, entry in enumerate(perm) if entry >= p.t_len)
    if code == 17:
        for group in range(p.t_len // pkg.LANES):
            banks = [entry % pkg.BANKS for entry in perm[pkg.LANES * group:pkg.LANES * (group + 1)]]
            if len(set(banks)) != pkg.LANES:
                return pkg.LANES * group
    if code == 18:
        seen = set()
        for position, entry in enumerate(perm):
            if entry in seen:
                return position
            seen.add(entry)
    return 0


# ---------------------------------------------------------------------------
# Buffer sizes and block geometry
# ---------------------------------------------------------------------------

def chain_sizes(profile, chain_length):
    """Bytes each buffer of a job needs."""
    p = profile
    g = p.geometry
    kept = int(g.kept_count[0] + g.kept_count[1])
    columns = chain_length + p.msc
    stream_bits = chain_length * p.t_len + columns * kept
    return {
        "encode_in": chain_length * p.payload_bits // 8,
        "encode_out": -(-stream_bits // 8),
        "decode_in": stream_bits,
        "decode_out": chain_length * p.payload_bits // 8,
        "decode_status": 4 * chain_length,
        "harq": chain_length * p.t_len + columns * 2 * g.n_par,
    }


# ---------------------------------------------------------------------------
# Memory accesses of a decode job
# ---------------------------------------------------------------------------

PAR_STEPS_PER_WORD = 32
COUNT_MAX = (1 << 32) - 1


def copy_accesses(profile):
    """Writes of the slot's permutation copy, one per group row."""
    return profile.t_len // pkg.LANES


def decode_accesses(profile, chain_length, sweeps):
    """Store accesses of a decode job that runs to the end, from the counting rules.

    sweeps holds the sweeps of each target block. A call on a column reads the SYS
    store and one extrinsic store, and writes the other, once for each group of the
    column that lies in the chain; a lower call also reads the permutation copy for
    those groups. Every call reads the N parity steps of its column, 32 to a word.
    Each transmission loads its parity words for both components, a transmission
    with a block also loads the block's rows into SYS after clearing one block buffer
    in E1 and in E2, and the job starts with the permutation copy.
    """
    p = profile
    groups = p.t_len // pkg.LANES
    par_words = -(-p.geometry.n_par // PAR_STEPS_PER_WORD)
    buffer_words = buffer_rows(p.t_len) // pkg.BUF_ROW_ALIGN
    columns = chain_length + p.msc
    block, _ = column_sources(p, chain_length)
    in_chain = (block[0] >= 0).sum(axis=1)
    if np.any(in_chain % pkg.LANES):
        raise ValueError("a sub-block does not end on a group boundary")
    column_groups = in_chain // pkg.LANES

    calls = 0
    for target in range(chain_length):
        for column in range(target, min(target + p.w, columns)):
            upper = 3 * int(column_groups[column]) + par_words
            lower = 4 * int(column_groups[column]) + par_words
            calls += int(sweeps[target]) * p.iv * (upper + lower)
    loads = chain_length * groups + columns * 2 * par_words
    clears = chain_length * 2 * buffer_words
    return min(calls + loads + clears + copy_accesses(p), COUNT_MAX)


def stopped_decode(block_calls, block_crc_pass, calls):
    """Blocks written and CRC passes counted by a decode that stops after the given calls.

    The stop is taken to arrive once the last of those calls has ended. A verdict that
    follows that call then completes, so a window whose last sweep it was is written
    out, and the windows that ended within the calls are exactly the blocks written.
    """
    blocks = 0
    total = 0
    for window_calls in block_calls:
        total += window_calls
        if total > calls:
            break
        blocks += 1
    return blocks, int(sum(block_crc_pass[:blocks]))


def transmission_offsets(profile, chain_length, harq=False):
    """Byte offset of each transmission in the LLR stream (or the HARQ buffer), plus the end."""
    p = profile
    g = p.geometry
    parity = 2 * g.n_par if harq else int(g.kept_count[0] + g.kept_count[1])
    return [min(t, chain_length) * p.t_len + t * parity for t in range(chain_length + p.msc + 1)]


def blocks_before(profile, chain_length, transmission):
    """Target blocks whose whole window lies in transmissions before the given one."""
    p = profile
    last_column = chain_length + p.msc - 1
    return sum(1 for t in range(chain_length) if min(t + p.w - 1, last_column) < transmission)


def transmission_of(offsets, offset):
    return max(t for t in range(len(offsets) - 1) if offsets[t] <= offset)


# ---------------------------------------------------------------------------
# Expected outcome of one job
# ---------------------------------------------------------------------------

@dataclasses.dataclass
class Region:
    """Bytes a job may write: what it writes when it runs to the end, and what was there."""
    addr: int
    expected: bytes
    original: bytes


@dataclasses.dataclass
class JobExpect:
    """What one job must leave in memory and in its completion record.

    With exact set, the record and every region are exactly as given (record.blocks
    blocks written). Otherwise the record code is one of codes; with the full outcome
    allowed (JOB_OK in codes) the job may also have run to the end exactly. A job that
    stopped has written blocks 0..n-1 exactly, with blocks_min <= n <= blocks_max,
    block n possibly in part and nothing after it. A job with variants ran whole with
    one of the profiles that a racing commit left, and matches that variant exactly.
    """
    queue: int
    ring_idx: int
    record_addr: int
    record: Record
    exact: bool = True
    codes: tuple = ()
    blocks_min: int = 0
    blocks_max: int = 0
    record_written: bool = True
    op: int = 0
    position: int = None
    payload: list = dataclasses.field(default_factory=list)
    status: list = dataclasses.field(default_factory=list)
    block_calls: list = dataclasses.field(default_factory=list)
    block_crc_pass: list = dataclasses.field(default_factory=list)
    stream: Region = None
    harq: Region = None
    variants: list = dataclasses.field(default_factory=list)

    def regions(self):
        regions = list(self.payload) + list(self.status)
        regions += [region for region in (self.stream, self.harq) if region is not None]
        spans = {(region.addr, len(region.expected)) for region in regions}
        for _, variant in self.variants:
            for region in variant.regions():
                if (region.addr, len(region.expected)) not in spans:
                    spans.add((region.addr, len(region.expected)))
                    regions.append(region)
        return regions

    def to_json(self):
        def region(r):
            return None if r is None else {"addr": r.addr, "expected": r.expected.hex(), "original": r.original.hex()}
        return {
            "queue": self.queue, "ring_idx": self.ring_idx, "record_addr": self.record_addr,
            "record": self.record.to_bytes().hex(), "exact": self.exact, "codes": list(self.codes),
            "blocks_min": self.blocks_min, "blocks_max": self.blocks_max, "record_written": self.record_written,
            "op": self.op, "payload": [region(r) for r in self.payload], "status": [region(r) for r in self.status],
            "block_calls": list(self.block_calls), "block_crc_pass": list(self.block_crc_pass),
            "stream": region(self.stream), "harq": region(self.harq),
            "variants": [{"label": label, "record": variant.record.to_bytes().hex(),
                          "regions": [region(r) for r in variant.regions()]} for label, variant in self.variants],
        }


@dataclasses.dataclass
class Job:
    queue: int
    ring_idx: int
    position: int = 0
    descriptor: Descriptor = None
    desc_error: bool = False
    started: bool = False
    waiting: bool = False
    abort_uncertain: bool = False
    abort_certain: bool = False
    serial: int = 0
    bound: bool = False
    stalled: bool = False
    stream_profile: Profile = None


# ---------------------------------------------------------------------------
# Queue and block state
# ---------------------------------------------------------------------------

@dataclasses.dataclass
class Queue:
    enable: bool = False
    high: bool = False
    irq_enable: bool = False
    aborting: bool = False
    abort_done: bool = False
    halted: bool = False
    cause: int = CAUSE_NONE
    desc_base: int = 0
    desc_size: int = 0
    desc_tail: int = 0
    desc_head: int = 0
    cpl_base: int = 0
    cpl_size: int = 0
    cpl_head: int = 0
    cpl_tail: int = 0
    irq_count: int = 0
    irq_timeout: int = 0
    abort_first: int = 0
    abort_count: int = 0
    inflight: list = dataclasses.field(default_factory=list)
    cpl_next: int = 0
    written: set = dataclasses.field(default_factory=set)
    desc_error_at: int = None
    failed_at: int = None

    def pending(self):
        return (self.cpl_head - self.cpl_tail) & INDEX_MASK

    def dropped(self):
        """Fetched positions from the lowest failed one up."""
        return 0 if self.failed_at is None else (self.cpl_next - self.failed_at) & INDEX_MASK

    def unpassed(self):
        return (self.cpl_next - self.cpl_head) & INDEX_MASK

    def fetch_stopped(self):
        return self.desc_error_at is not None or self.failed_at is not None


class JobModel:
    """The block as seen at its register port, memory port and interrupt lines.

    The model has no clock. Register accesses act at once, and descriptors are
    fetched as soon as the rules allow. Commits and jobs run in settle(), which
    brings the model to the state the block reaches once it has nothing left to do,
    so call it where the harness waits for the block. Where the outcome depends on
    timing (an abort or a halt meeting running jobs, the blocks a failing job
    writes), the job's JobExpect holds bounds instead of one value, and the bytes
    involved are listed in uncertain.
    """

    def __init__(self, num_cores=8, memory=None):
        self.num_cores = num_cores
        self.memory = memory if memory is not None else Memory()
        self.sources = [collections.deque() for _ in range(st.STREAM_CHANNELS)]
        self.serial = 0
        self.reset()

    def reset(self):
        """State after reset; memory keeps its contents, and what was in flight is lost."""
        self.ctrl_enable = False
        self.shadow = {addr: 0 for addr in SHADOW_MASKS}
        self.perm = [0] * pkg.T_MAX
        self.perm_index = 0
        self.commit_busy = False
        self.commit_done = False
        self.commit_error = 0
        self.commit_slot = 0
        self.commit_detail = 0
        self.profiles = [None] * NUM_PROFILES
        self.queues = [Queue() for _ in range(NUM_QUEUES)]
        self.expects = []
        self.uncertain = set()
        self.last_served = {True: NUM_QUEUES - 1, False: NUM_QUEUES - 1}
        self.timer_expired = [False] * NUM_QUEUES
        self.race = None
        self.stream = st.StreamPort()
        self.running = set()

    # -- register port -------------------------------------------------------

    def write(self, addr, value, strobe=0xF):
        """Register write; returns the response."""
        value &= 0xFFFFFFFF
        if addr & 3:
            return SLVERR
        if addr == REG_CTRL:
            self.ctrl_enable = bool(apply_strobe(int(self.ctrl_enable), value, strobe) & 1)
            for q in range(NUM_QUEUES):
                self._fetch(q)
            return OKAY
        if addr in SHADOW_MASKS or addr in (REG_SH_PERM_INDEX, REG_SH_PERM_DATA, REG_COMMIT):
            return self._write_profile(addr, value, strobe)
        if REG_QUEUE_BASE <= addr < REG_QUEUE_BASE + NUM_QUEUES * QUEUE_STRIDE:
            queue, offset = divmod(addr - REG_QUEUE_BASE, QUEUE_STRIDE)
            return self._write_queue(queue, offset, value, strobe)
        return SLVERR

    def read(self, addr):
        """Register read; returns (value, response)."""
        if addr & 3:
            return 0, SLVERR
        if addr == REG_ID:
            return ID_VALUE, OKAY
        if addr == REG_CONFIG:
            return self.num_cores | NUM_QUEUES << 8 | NUM_PROFILES << 16, OKAY
        if addr == REG_CTRL:
            return int(self.ctrl_enable), OKAY
        if addr == REG_STATUS:
            return int(self.busy()) | int(self.encoder_busy()) << 1, OKAY
        if addr in (REG_CORE_AWAKE, REG_SLOT_BUSY):
            return 0, OKAY
        if addr == REG_STREAM_STATUS:
            return self.stream.status(), OKAY
        if REG_STREAM_DROPPED <= addr < REG_STREAM_DROPPED + 4 * st.STREAM_CHANNELS:
            return self.stream.dropped[(addr - REG_STREAM_DROPPED) // 4], OKAY
        if addr == REG_IRQ_STATUS:
            return sum(int(self.irq_level(q)) << q for q in range(NUM_QUEUES)), OKAY
        if addr in SHADOW_MASKS:
            return self.shadow[addr], OKAY
        if addr == REG_SH_PERM_INDEX:
            return self.perm_index, OKAY
        if addr == REG_SH_PERM_DATA:
            return self.perm[self.perm_index], OKAY
        if addr == REG_COMMIT:
            return 0, OKAY
        if addr == REG_COMMIT_STATUS:
            return (int(self.commit_busy) | int(self.commit_done) << 1 | (self.commit_error & 0xFF) << 8
                    | (self.commit_slot & 7) << 16 | (self.commit_detail & 0xFFF) << 20), OKAY
        if addr == REG_PROFILE_VALID:
            return sum(1 << slot for slot, profile in enumerate(self.profiles) if profile is not None), OKAY
        if REG_QUEUE_BASE <= addr < REG_QUEUE_BASE + NUM_QUEUES * QUEUE_STRIDE:
            queue, offset = divmod(addr - REG_QUEUE_BASE, QUEUE_STRIDE)
            return self._read_queue(queue, offset)
        return 0, SLVERR

    def _write_profile(self, addr, value, strobe):
        if self.commit_busy:
            return SLVERR
        if addr in SHADOW_MASKS:
            self.shadow[addr] = apply_strobe(self.shadow[addr], value, strobe) & SHADOW_MASKS[addr]
        elif addr == REG_SH_PERM_INDEX:
            self.perm_index = apply_strobe(self.perm_index, value, strobe) & PERM_INDEX_MASK
        elif addr == REG_SH_PERM_DATA:
            self.perm[self.perm_index] = apply_strobe(self.perm[self.perm_index], value, strobe) & PERM_INDEX_MASK
            self.perm_index = (self.perm_index + 1) & PERM_INDEX_MASK
        else:
            self.commit_busy = True
            self.commit_done = False
            self.commit_slot = value & 7
        return OKAY

    def shadow_profile(self):
        """The profile the shadow registers describe."""
        code = self.shadow[REG_SH_CODE]
        block = self.shadow[REG_SH_BLOCK]
        sched = self.shadow[REG_SH_SCHED]
        taps = []
        for generator in range(pkg.K_MAX):
            low = self.shadow[REG_SH_TAPS_BASE + 8 * generator]
            high = self.shadow[REG_SH_TAPS_BASE + 8 * generator + 4]
            taps.append(tuple([low >> (8 * i) & 0x3F for i in range(4)] + [high & 0x3F, high >> 8 & 0x3F]))
        t_len = block & 0x7FF
        crc_len = CRC_LENGTHS[block >> 16 & 3]
        mask = (1 << crc_len) - 1
        return Profile(k=code & 7, m=code >> 8 & 0x3F, j=code >> 16 & 7, taps=tuple(taps), msc=code >> 20 & 3,
                       w=code >> 24 & 7, t_len=t_len, iv=sched & 7, ih=sched >> 4 & 0xF,
                       min_sweeps=sched >> 8 & 0xF, change_window=sched >> 12 & 1, crc_next=sched >> 13 & 1,
                       first_reverse=sched >> 14 & 1, feedback=sched >> 15 & 1,
                       offset=sched >> 16 & 0xF, scale=sched >> 24 & 0x1F,
                       punct_period=self.shadow[REG_SH_PUNCT] & 0x3F,
                       punct_mask=(self.shadow[REG_SH_PUNCT_MASK0], self.shadow[REG_SH_PUNCT_MASK1]),
                       crc_len=crc_len, crc_poly=self.shadow[REG_SH_CRC_POLY] & mask,
                       crc_init=self.shadow[REG_SH_CRC_INIT] & mask, perm=tuple(self.perm[:t_len]))

    def _finish_commit(self):
        profile = self.shadow_profile()
        errors = validate(profile)
        code = min(pkg.COMMIT_ERRORS[name] for name in errors) if errors else 0
        self.commit_error = code
        self.commit_detail = commit_detail(profile, code) if code else 0
        if code == 0:
            used = tuple(tuple(delays[:profile.j]) for delays in profile.taps[:profile.k])
            self.profiles[self.commit_slot] = profile.replace(taps=used)
        self.commit_busy = False
        self.commit_done = True

    def _write_queue(self, q, offset, value, strobe):
        queue = self.queues[q]
        if offset == Q_CTRL:
            # A queue stopped by an error takes ENABLE = 1 only once it has halted with no
            # job in flight, so that the next job takes the position where the head stopped.
            # Every other write is taken.
            old = self._read_queue(q, Q_CTRL)[0]
            new = apply_strobe(old, value, strobe)
            abort = new & Q_CTRL_ABORT and value & Q_CTRL_ABORT and strobe & 1
            stopped = queue.halted or queue.fetch_stopped()
            enabling = new & Q_CTRL_ENABLE and not abort
            if queue.aborting or (enabling and stopped and (queue.inflight or queue.written)):
                return SLVERR
            queue.high = bool(new & Q_CTRL_HIGH)
            queue.irq_enable = bool(new & Q_CTRL_IRQ_ENABLE)
            if abort:
                self._abort(q)
            elif new & Q_CTRL_ENABLE:
                if not queue.enable:
                    queue.halted = False
                    queue.cause = CAUSE_NONE
                    queue.abort_done = False
                    queue.desc_error_at = None
                    if queue.failed_at is not None:
                        queue.cpl_next = queue.failed_at
                        queue.written.clear()
                        queue.failed_at = None
                queue.enable = True
            else:
                queue.enable = False
            self._fetch(q)
            return OKAY
        if offset in (Q_DESC_BASE_LO, Q_DESC_BASE_HI, Q_DESC_SIZE, Q_CPL_BASE_LO, Q_CPL_BASE_HI, Q_CPL_SIZE):
            if queue.enable or queue.inflight or queue.aborting:
                return SLVERR
            if offset == Q_DESC_BASE_LO:
                low = apply_strobe(queue.desc_base & 0xFFFFFFFF, value, strobe) & 0xFFFFFFC0
                queue.desc_base = (queue.desc_base & ~0xFFFFFFFF) | low
            elif offset == Q_DESC_BASE_HI:
                high = apply_strobe(queue.desc_base >> 32, value, strobe) & 0xFF
                queue.desc_base = (queue.desc_base & 0xFFFFFFFF) | high << 32
            elif offset == Q_DESC_SIZE:
                queue.desc_size = apply_strobe(queue.desc_size, value, strobe) & 0xF
            elif offset == Q_CPL_BASE_LO:
                low = apply_strobe(queue.cpl_base & 0xFFFFFFFF, value, strobe) & 0xFFFFFFE0
                queue.cpl_base = (queue.cpl_base & ~0xFFFFFFFF) | low
            elif offset == Q_CPL_BASE_HI:
                high = apply_strobe(queue.cpl_base >> 32, value, strobe) & 0xFF
                queue.cpl_base = (queue.cpl_base & 0xFFFFFFFF) | high << 32
            else:
                queue.cpl_size = apply_strobe(queue.cpl_size, value, strobe) & 0xF
            return OKAY
        if offset == Q_DESC_TAIL:
            tail = apply_strobe(queue.desc_tail, value, strobe) & INDEX_MASK
            if (tail - queue.desc_head) & INDEX_MASK > 1 << queue.desc_size:
                return SLVERR
            queue.desc_tail = tail
            self._fetch(q)
            return OKAY
        if offset == Q_CPL_TAIL:
            tail = apply_strobe(queue.cpl_tail, value, strobe) & INDEX_MASK
            if (tail - queue.cpl_tail) & INDEX_MASK > queue.pending():
                return SLVERR
            queue.cpl_tail = tail
            self.timer_expired[q] = False
            self._fetch(q)
            return OKAY
        if offset == Q_IRQ_COUNT:
            queue.irq_count = apply_strobe(queue.irq_count, value, strobe) & 0xFFFF
            return OKAY
        if offset == Q_IRQ_TIMEOUT:
            queue.irq_timeout = apply_strobe(queue.irq_timeout, value, strobe)
            return OKAY
        return SLVERR

    def _read_queue(self, q, offset):
        queue = self.queues[q]
        values = {
            Q_CTRL: (int(queue.enable) | int(queue.high) << 1 | int(queue.aborting) << 2
                     | int(queue.irq_enable) << 3),
            Q_STATUS: (int(queue.enable) | int(queue.halted) << 1 | int(queue.aborting) << 2
                       | int(queue.abort_done) << 3 | int(self.irq_level(q)) << 4 | queue.cause << 8),
            Q_DESC_BASE_LO: queue.desc_base & 0xFFFFFFFF,
            Q_DESC_BASE_HI: queue.desc_base >> 32,
            Q_DESC_SIZE: queue.desc_size,
            Q_DESC_TAIL: queue.desc_tail,
            Q_DESC_HEAD: queue.desc_head,
            Q_CPL_BASE_LO: queue.cpl_base & 0xFFFFFFFF,
            Q_CPL_BASE_HI: queue.cpl_base >> 32,
            Q_CPL_SIZE: queue.cpl_size,
            Q_CPL_HEAD: queue.cpl_head,
            Q_CPL_TAIL: queue.cpl_tail,
            Q_IRQ_COUNT: queue.irq_count,
            Q_IRQ_TIMEOUT: queue.irq_timeout,
            Q_DROPPED: queue.dropped(),
            Q_ABORT_FIRST: queue.abort_first,
            Q_ABORT_COUNT: queue.abort_count,
        }
        if offset not in values:
            return 0, SLVERR
        return values[offset], OKAY

    # -- state seen from outside ---------------------------------------------

    def busy(self):
        return any(queue.inflight for queue in self.queues)

    def encoder_busy(self):
        return any(job.descriptor is not None and job.descriptor.op == OP_ENCODE and job.started
                   for queue in self.queues for job in queue.inflight)

    def irq_level(self, q, timer_expired=None):
        """Interrupt level; the timer rule counts as met once the caller has waited the timeout."""
        queue = self.queues[q]
        expired = self.timer_expired[q] if timer_expired is None else timer_expired
        if not queue.irq_enable:
            return False
        pending = queue.pending()
        by_count = queue.irq_count != 0 and pending >= queue.irq_count
        by_time = queue.irq_timeout != 0 and pending > 0 and expired
        return by_count or by_time or queue.halted or queue.abort_done

    def hold(self, q):
        """Declare that the queue's fetched jobs cannot have started, because what they
        need is held by a longer job. An abort then ends them with no blocks."""
        for job in self.queues[q].inflight:
            job.waiting = True

    def expire_timers(self):
        """Let every queue's timeout run out, as a long enough wait does."""
        for q, queue in enumerate(self.queues):
            if queue.pending() > 0:
                self.timer_expired[q] = True

    # -- memory written by jobs ------------------------------------------------

    def _put(self, addr, data):
        self.memory.write(addr, data)
        self.uncertain.difference_update(range(addr, addr + len(data)))

    def _unsure(self, addr, count):
        self.uncertain.update(range(addr, addr + count))

    # -- fetch, abort and completion ----------------------------------------

    def _room(self, q):
        """Ring room for every fetched record, a written flag for the new position, and a
        completion buffer entry, which a job holds until its record is written. The fetch
        also leaves free what each other queue lacks of its own 4 entries."""
        queue = self.queues[q]
        in_buffer = sum(len(other.inflight) for other in self.queues)
        reserved = sum(max(0, CPL_QUEUE_RESERVE - len(other.inflight))
                       for other in self.queues if other is not queue)
        return ((queue.cpl_next - queue.cpl_tail) & INDEX_MASK < 1 << queue.cpl_size
                and queue.unpassed() < CPL_FLAGS
                and len(queue.inflight) < CPL_QUEUE_CAP and in_buffer + 1 + reserved <= CPL_ENTRIES)

    def _fetch(self, q):
        """Fetch descriptors while the rules let the queue take them."""
        queue = self.queues[q]
        while (self.ctrl_enable and queue.enable and not queue.halted and not queue.aborting
               and queue.desc_head != queue.desc_tail and not queue.fetch_stopped() and self._room(q)):
            index = queue.desc_head
            addr = queue.desc_base + (index & ((1 << queue.desc_size) - 1)) * DESC_BYTES
            job = Job(q, index, queue.cpl_next, serial=self.serial)
            self.serial += 1
            queue.cpl_next = (queue.cpl_next + 1) & INDEX_MASK
            if self.memory.read_fault(addr, DESC_BYTES) is not None:
                job.desc_error = True
                queue.desc_error_at = job.position
            else:
                job.descriptor = Descriptor.from_bytes(self.memory.read(addr, DESC_BYTES))
            queue.inflight.append(job)
            queue.desc_head = (index + 1) & INDEX_MASK

    def _abort(self, q):
        queue = self.queues[q]
        queue.enable = False
        queue.aborting = True
        queue.abort_done = False
        for job in queue.inflight:
            if job.desc_error:
                continue
            if job.waiting or job.stalled or not (self.ctrl_enable or job.started):
                job.abort_certain = True
            else:
                job.abort_uncertain = True
        queue.abort_first = queue.desc_head
        queue.abort_count = (queue.desc_tail - queue.desc_head) & INDEX_MASK
        queue.desc_head = queue.desc_tail

    def race_commit(self):
        """Declare that the commit just written meets jobs of its slot being dispatched.

        The commit ends at once. Until the next settle() ends, every job on the slot
        may have started with the old or the new profile, so it gets both variants.
        """
        if not self.commit_busy:
            raise ValueError("no commit is waiting to race")
        slot, old = self.commit_slot, self.profiles[self.commit_slot]
        self._finish_commit()
        if self.commit_error == 0:
            self.race = (slot, old)

    def settle(self, running=()):
        """Run commits, fetches and jobs until nothing is left to do.

        Jobs whose tags are in running are still running when the harness next waits:
        they neither end nor write their records, while the jobs behind them may end and
        write theirs ahead of the head.
        """
        if self.commit_busy:
            self._finish_commit()
        running = set(running)
        self.running = running
        for channel in range(st.STREAM_CHANNELS):
            self._pump(channel)
        while True:
            for q in range(NUM_QUEUES):
                self._fetch(q)
            picked = self._next_job(running)
            if picked is None:
                break
            q, job = picked
            job.started = True
            self._complete(q, job)
        for q, queue in enumerate(self.queues):
            if queue.aborting and self._abort_finished(queue):
                queue.aborting = False
                queue.abort_done = True
        self.race = None

    @staticmethod
    def _abort_finished(queue):
        """No job in flight, and every fetched position passed by the head or dropped."""
        return not queue.inflight and (queue.cpl_head == queue.cpl_next or queue.cpl_head == queue.failed_at)

    def _next_job(self, running):
        """Oldest job that may end, from the high class first, round robin within a class."""
        for high in (True, False):
            last = self.last_served[high]
            for step in range(1, NUM_QUEUES + 1):
                q = (last + step) % NUM_QUEUES
                queue = self.queues[q]
                if queue.high != high:
                    continue
                for job in queue.inflight:
                    if self._channel_busy(job):
                        break
                    if job.descriptor is not None and job.descriptor.tag in running:
                        if self.ctrl_enable and self._stream_profile(job) is not None and not job.bound:
                            self._bind(job)
                        continue
                    if job.stalled and not self._stream_can_end(job):
                        continue
                    if self.ctrl_enable or job.abort_certain or job.desc_error:
                        self.last_served[high] = q
                        return q, job
                    break
        return None

    def _complete(self, q, job):
        """End one fetched job and write its record at the job's own position."""
        queue = self.queues[q]
        if self._stream_profile(job) is not None:
            if self.race is not None and job.descriptor.profile == self.race[0]:
                raise ValueError("the model does not race a commit with a stream job")
            if not job.bound:
                self._bind(job)
            if not self._stream_can_end(job):
                job.started = job.stalled = True
                return
        queue.inflight.remove(job)
        record_addr = queue.cpl_base + ((job.position & ((1 << queue.cpl_size) - 1)) * CPL_BYTES)
        dropped = queue.failed_at is not None and self._at_or_after(job.position, queue.failed_at)
        if dropped:
            # The job may have run whole or stopped, and its record may have been written
            # ahead before the failure, so the record bytes are not known
            job.started = True
            expect = self._run_job(job, record_addr, dropped=True)
            expect.position = job.position
            expect.record_written = False
            self._unsure(record_addr, CPL_BYTES)
            self.expects.append(expect)
            self._unbind(job)
            return
        if self.race is not None and job.descriptor is not None and job.descriptor.profile == self.race[0]:
            expect = self._run_raced(job, record_addr)
        else:
            expect = self._run_job(job, record_addr)
        expect.position = job.position

        if self.memory.write_fault(record_addr, CPL_BYTES) is not None:
            expect.record_written = False
            self._fail(q, job.position)
        else:
            if expect.exact:
                self._put(record_addr, expect.record.to_bytes())
            else:
                self._unsure(record_addr, CPL_BYTES)
            queue.written.add(job.position)
        self.expects.append(expect)
        self._unbind(job)
        self._advance(queue)

    @staticmethod
    def _at_or_after(position, base):
        return (position - base) & INDEX_MASK < 1 << 15

    def _fail(self, q, position):
        """Latch the lowest failed position and drop every record from it up."""
        queue = self.queues[q]
        if queue.failed_at is None or not self._at_or_after(position, queue.failed_at):
            queue.failed_at = position
        for other in list(queue.written):
            if self._at_or_after(other, queue.failed_at):
                queue.written.discard(other)
                record_addr = queue.cpl_base + ((other & ((1 << queue.cpl_size) - 1)) * CPL_BYTES)
                self._unsure(record_addr, CPL_BYTES)
                for expect in self.expects:
                    if expect.queue == q and expect.position == other and expect.record_written:
                        expect.record_written = False

    def _advance(self, queue):
        """Move the head over written positions, and halt where the rules say."""
        while queue.cpl_head in queue.written:
            queue.written.discard(queue.cpl_head)
            passed = queue.cpl_head
            queue.cpl_head = (queue.cpl_head + 1) & INDEX_MASK
            if passed == queue.desc_error_at and not queue.halted:
                self._halt(queue, CAUSE_DESC_ERROR)
        if queue.failed_at is not None and queue.cpl_head == queue.failed_at and not queue.halted:
            self._halt(queue, CAUSE_CPL_WRITE_ERROR)

    @staticmethod
    def _halt(queue, cause):
        queue.halted = True
        queue.cause = cause
        queue.enable = False

    # -- one job --------------------------------------------------------------

    def _run_raced(self, job, record_addr):
        """Run a job under the profile before and after a racing commit, each on its own memory."""
        slot, old = self.race
        new = self.profiles[slot]
        memory, uncertain = self.memory, self.uncertain
        variants = []
        for label, profile in (("old", old), ("new", new)):
            self.memory, self.uncertain = memory.copy(), set()
            self.profiles[slot] = profile
            variant = self._run_job(job, record_addr)
            if not variant.exact:
                raise ValueError("a job that meets a commit must run whole under either profile")
            variants.append((label, variant))
        self.memory, self.uncertain = memory, uncertain
        self.profiles[slot] = new

        first = variants[0][1]
        expect = dataclasses.replace(first, exact=False, codes=tuple(sorted({v.record.code for _, v in variants})),
                                     payload=[], status=[], stream=None, harq=None, variants=variants)
        for region in expect.regions():
            self._unsure(region.addr, len(region.expected))
        return expect

    def _run_job(self, job, record_addr, dropped=False):
        q = job.queue
        if job.desc_error:
            record = Record(ring_idx=job.ring_idx, code=JOB_DESC_ERROR)
            return JobExpect(q, job.ring_idx, record_addr, record, op=0)
        d = job.descriptor
        base = Record(ring_idx=job.ring_idx, code=JOB_OK, op=d.op, tag=d.tag)
        if self._bad_descriptor(d):
            base.code = JOB_BAD_DESCRIPTOR
            return JobExpect(q, job.ring_idx, record_addr, base, op=d.op)
        if job.abort_certain and not job.bound:
            base.code = JOB_ABORTED
            return JobExpect(q, job.ring_idx, record_addr, base, op=d.op)
        profile = job.stream_profile if job.bound else self.profiles[d.profile]
        if profile is None:
            base.code = JOB_PROFILE_EMPTY
            return JobExpect(q, job.ring_idx, record_addr, base, op=d.op)
        sizes = chain_sizes(profile, d.chain_length)
        if self._short(d, sizes):
            base.code = JOB_LENGTH_ERROR
            if d.op == OP_DECODE:
                base.mem_accesses = copy_accesses(profile)
            return JobExpect(q, job.ring_idx, record_addr, base, op=d.op)
        if d.op == OP_ENCODE:
            expect = self._encode(job, profile, base, record_addr, sizes)
        else:
            expect = self._decode(job, profile, base, record_addr, sizes)
        if job.abort_uncertain or dropped:
            self._loosen(expect, abort=job.abort_uncertain)
        return expect

    @staticmethod
    def _bad_descriptor(d):
        return (d.op not in (OP_ENCODE, OP_DECODE) or d.chain_length == 0
                or (d.op == OP_ENCODE and d.stream))

    @staticmethod
    def _short(d, sizes):
        if d.op == OP_ENCODE:
            return d.in_len < sizes["encode_in"] or d.out_len < sizes["encode_out"]
        return ((not d.stream and d.in_len < sizes["decode_in"]) or d.out_len < sizes["decode_out"]
                or d.status_len < sizes["decode_status"]
                or ((d.harq_combine or d.harq_store) and d.harq_len < sizes["harq"]))

    def _loosen(self, expect, abort):
        """A job that may have been stopped: its full outcome or an early stop."""
        if not expect.exact:
            if abort:
                expect.codes = tuple(sorted(set(expect.codes) | {JOB_ABORTED}))
            return
        for region in expect.regions():
            self.memory.write(region.addr, region.original)
            self._unsure(region.addr, len(region.expected))
        expect.exact = False
        expect.codes = (JOB_OK, JOB_ABORTED) if abort else (JOB_OK,)
        expect.blocks_min = 0
        expect.blocks_max = len(expect.payload) if expect.op == OP_DECODE else expect.record.blocks

    def _encode(self, job, profile, record, record_addr, sizes):
        d = job.descriptor
        p = profile
        memory = self.memory
        payload_bytes = p.payload_bits // 8
        data = memory.read(d.in_addr, sizes["encode_in"])
        payload = unpack_bits(np.frombuffer(data, np.uint8).reshape(d.chain_length, payload_bytes), p.payload_bits)
        stream = bytes(pack_bits(encode(p, payload).bits).tobytes())
        original = memory.read(d.out_addr, len(stream))
        expect = JobExpect(job.queue, job.ring_idx, record_addr, record, op=d.op,
                           stream=Region(d.out_addr, stream, original))
        record.blocks = d.chain_length

        # Bus errors on the input or the output
        read_fault = memory.read_fault(d.in_addr, sizes["encode_in"])
        write_fault = memory.write_fault(d.out_addr, len(stream))
        if read_fault is None and write_fault is None:
            self._put(d.out_addr, stream)
            return expect
        self._unsure(d.out_addr, len(stream))
        expect.exact = False
        expect.codes = (JOB_BUS_ERROR,)
        record.code = JOB_BUS_ERROR
        expect.blocks_min = 0
        limit = d.chain_length
        if read_fault is not None:
            limit = min(limit, read_fault // payload_bytes)
        expect.blocks_max = limit
        return expect

    def _decode(self, job, profile, record, record_addr, sizes):
        d = job.descriptor
        p = profile
        memory = self.memory
        length = d.chain_length
        if d.stream:
            state, stop_at = self._intake(job)
            stream = self._intake_bytes(job, p, length)
        else:
            stream = np.frombuffer(memory.read(d.in_addr, sizes["decode_in"]), np.int8)
        harq_in = None
        if d.harq_combine:
            harq_in = np.frombuffer(memory.read(d.harq_in_addr, sizes["harq"]), np.int8)
        decoder_input = front_end(p, length, stream, harq_in)
        result = decode(p, decoder_input.systematic, decoder_input.parity, early=d.early)
        payload_bytes = p.payload_bits // 8
        packed = pack_bits(result.payload[0])
        status = result.status[0]

        expect = JobExpect(job.queue, job.ring_idx, record_addr, record, op=d.op)
        for t in range(length):
            addr = d.out_addr + t * payload_bytes
            expect.payload.append(Region(addr, bytes(packed[t].tobytes()), memory.read(addr, payload_bytes)))
            addr = d.status_addr + 4 * t
            expect.status.append(Region(addr, int(status[t]).to_bytes(4, "little"), memory.read(addr, 4)))
        expect.block_calls = [int(calls) for calls in result.calls[0]]
        expect.block_crc_pass = [int(crc == pkg.BLK_CRC_PASS) for crc in result.crc[0]]
        if d.harq_store:
            harq = np.asarray(decoder_input.harq, np.int8).reshape(-1).tobytes()
            expect.harq = Region(d.harq_out_addr, harq, memory.read(d.harq_out_addr, len(harq)))
        record.blocks = length
        record.crc_passes = sum(expect.block_crc_pass)
        record.calls = sum(expect.block_calls)
        record.mem_accesses = decode_accesses(p, length, result.sweeps[0])

        # Bus errors: the last block that can still be written whole
        limit = self._decode_fault_limit(d, p, sizes)
        code = JOB_BUS_ERROR

        # Stream jobs that stopped before their last transmission
        if d.stream and state != "done":
            fault = self._fault_transmission(d, p, sizes)
            if fault is None or fault >= stop_at:
                code = JOB_STREAM_ERROR if state == "framing" else JOB_ABORTED
                limit = (0, blocks_before(p, length, stop_at))

        if limit is None:
            for region in expect.regions():
                self._put(region.addr, region.expected)
            return expect
        for region in expect.regions():
            self._unsure(region.addr, len(region.expected))
        expect.exact = False
        expect.codes = (code,)
        record.code = code
        expect.blocks_min, expect.blocks_max = limit
        return expect

    def _decode_fault_limit(self, d, p, sizes):
        """(min, max) blocks a decode with a failing transfer writes, or None without one."""
        memory = self.memory
        length = d.chain_length
        payload_bytes = p.payload_bits // 8
        limits = []
        offsets = transmission_offsets(p, length)
        harq_offsets = transmission_offsets(p, length, harq=True)
        fault = None if d.stream else memory.read_fault(d.in_addr, sizes["decode_in"])
        if fault is not None:
            limits.append((0, blocks_before(p, length, transmission_of(offsets, fault))))
        if d.harq_combine:
            fault = memory.read_fault(d.harq_in_addr, sizes["harq"])
            if fault is not None:
                limits.append((0, blocks_before(p, length, transmission_of(harq_offsets, fault))))
        if d.harq_store:
            fault = memory.write_fault(d.harq_out_addr, sizes["harq"])
            if fault is not None:
                limits.append((0, blocks_before(p, length, transmission_of(harq_offsets, fault))))
        for t in range(length):
            if (memory.write_fault(d.out_addr + t * payload_bytes, payload_bytes) is not None
                    or memory.write_fault(d.status_addr + 4 * t, 4) is not None):
                limits.append((t, t))
                break
        if not limits:
            return None
        return min(low for low, _ in limits), min(high for _, high in limits)

    def _fault_transmission(self, d, p, sizes):
        """First transmission at whose load or write-out a failing transfer stops the job."""
        memory = self.memory
        length = d.chain_length
        harq_offsets = transmission_offsets(p, length, harq=True)
        found = []
        if d.harq_combine:
            fault = memory.read_fault(d.harq_in_addr, sizes["harq"])
            if fault is not None:
                found.append(transmission_of(harq_offsets, fault))
        if d.harq_store:
            fault = memory.write_fault(d.harq_out_addr, sizes["harq"])
            if fault is not None:
                found.append(transmission_of(harq_offsets, fault))
        payload_bytes = p.payload_bits // 8
        for t in range(length):
            if (memory.write_fault(d.out_addr + t * payload_bytes, payload_bytes) is not None
                    or memory.write_fault(d.status_addr + 4 * t, 4) is not None):
                found.append(min(t + p.w - 1, length + p.msc - 1))
                break
        return min(found) if found else None

    # -- stream input ------------------------------------------------------------

    def stream_queue(self, channel, packets):
        """Give the source packets for a channel; it sends one each time the request rises."""
        self.sources[channel].extend(packets)
        self._pump(channel)

    def stream_push(self, packet):
        """Send a packet now, requested or not; returns its stream.Outcome."""
        outcome = self.stream.send(packet)
        self._drain()
        self._pump(packet.channel)
        return outcome

    def stream_pending(self, channel):
        """Packets the source still holds for a channel."""
        return len(self.sources[channel])

    def _pump(self, channel):
        binding = self.stream.bindings[channel]
        if binding is None or binding.job in self._running_serials():
            return
        source = self.sources[channel]
        while source and self.stream.requested(channel) is not None:
            self.stream.send(source.popleft())
            self._drain()

    def _drain(self):
        while self.stream.buffered:
            self.stream.drain()

    def _running_serials(self):
        return {job.serial for queue in self.queues for job in queue.inflight
                if job.descriptor is not None and job.descriptor.tag in self.running}

    def _stream_profile(self, job):
        """Profile of a stream decode job that will load from the stream, else None."""
        d = job.descriptor
        if job.desc_error or d is None or not d.stream or d.op != OP_DECODE or self._bad_descriptor(d):
            return None
        if job.bound:
            return job.stream_profile
        profile = self.profiles[d.profile]
        if profile is None or job.abort_certain or self._short(d, chain_sizes(profile, d.chain_length)):
            return None
        return profile

    def _channel_busy(self, job):
        """A stream job not yet dispatched whose channel another job holds."""
        d = job.descriptor
        if job.bound or job.desc_error or job.abort_certain or d is None or not d.stream or d.op != OP_DECODE:
            return False
        return self.stream.bindings[d.channel] is not None

    def _bind(self, job):
        d = job.descriptor
        job.stream_profile = self.profiles[d.profile]
        job.bound = True
        self.stream.bind(d.channel, job.serial, st.transmission_lengths(job.stream_profile, d.chain_length))
        self._pump(d.channel)

    def _unbind(self, job):
        """Free the channel of a stream job that ends. One that never bound ended before
        its transmission 0 packet, so its channel has that job's chain to skip."""
        d = job.descriptor
        if job.bound:
            self.stream.release(job.serial)
            self._pump(d.channel)
        elif (not job.desc_error and d is not None and d.stream and d.op == OP_DECODE
              and not self._bad_descriptor(d)):
            self.stream.skip_chain(d.channel)
            self._pump(d.channel)

    def _intake(self, job):
        """("done", None), ("framing", t) or ("stall", t) for the next transmission t."""
        loads = self.stream.loads_of(job.serial)
        framing = [load.transmission for load in loads if load.status == st.LOAD_FRAMING]
        if framing:
            return "framing", framing[0]
        taken = len(self.stream.taken(job.serial))
        if taken == job.descriptor.chain_length + job.stream_profile.msc:
            return "done", None
        return "stall", taken

    def _stream_can_end(self, job):
        state, at = self._intake(job)
        if state != "stall" or job.abort_certain or job.abort_uncertain:
            return True
        d = job.descriptor
        fault = self._fault_transmission(d, job.stream_profile, chain_sizes(job.stream_profile, d.chain_length))
        return fault is not None and fault < at

    def _intake_bytes(self, job, profile, length):
        """The job's LLR bytes as loaded, zero where no packet arrived."""
        offsets = transmission_offsets(profile, length)
        data = np.zeros(offsets[-1], np.int8)
        for load in self.stream.loads_of(job.serial):
            if load.status == st.LOAD_DATA:
                t = load.transmission
                data[offsets[t]:offsets[t + 1]] = np.frombuffer(load.data, np.int8)
        return data
