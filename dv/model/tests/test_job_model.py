"""Job-level model tests"""

import numpy as np
import pytest

from hnlmodel import job_model as jm
from hnlmodel.channel import Channel, front_end
from hnlmodel.decoder import decode
from hnlmodel.encoder import encode, pack_bits, unpack_bits
from hnlmodel.profile import default_profile

DESC_RING = 0x10_0000_0000
CPL_RING = 0x10_0001_0000
HEAP = 0x20_0000_0000


class Bench:
    """A model with a heap, queues and job builders."""

    def __init__(self, cores=8):
        self.model = jm.JobModel(cores)
        self.memory = self.model.memory
        self.heap = HEAP
        self.tails = [0] * jm.NUM_QUEUES
        self.rng = np.random.default_rng(5)

    def alloc(self, count):
        addr = self.heap + 3
        self.heap += count + 0x100
        self.memory.write(addr, bytes([0xC3]) * (count + 64))
        return addr

    def commit(self, slot, profile):
        for addr, value in jm.profile_writes(profile):
            assert self.model.write(addr, value) == jm.OKAY
        assert self.model.write(jm.REG_COMMIT, slot) == jm.OKAY
        self.model.settle()
        return self.model.read(jm.REG_COMMIT_STATUS)[0]

    def queue(self, q, desc_log2=4, cpl_log2=4, high=False, irq_count=1, irq_timeout=0):
        base = jm.queue_reg(q, 0)
        writes = [(jm.Q_DESC_BASE_LO, (DESC_RING + q * 0x10000) & 0xFFFFFFFF), (jm.Q_DESC_BASE_HI, DESC_RING >> 32),
                  (jm.Q_DESC_SIZE, desc_log2), (jm.Q_CPL_BASE_LO, (CPL_RING + q * 0x10000) & 0xFFFFFFFF),
                  (jm.Q_CPL_BASE_HI, CPL_RING >> 32), (jm.Q_CPL_SIZE, cpl_log2), (jm.Q_IRQ_COUNT, irq_count),
                  (jm.Q_IRQ_TIMEOUT, irq_timeout),
                  (jm.Q_CTRL, jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE | (jm.Q_CTRL_HIGH if high else 0))]
        for offset, value in writes:
            assert self.model.write(base + offset, value) == jm.OKAY

    def post(self, q, descriptors):
        queue = self.model.queues[q]
        for descriptor in descriptors:
            addr = queue.desc_base + (self.tails[q] % (1 << queue.desc_size)) * jm.DESC_BYTES
            self.memory.write(addr, descriptor.to_bytes())
            self.tails[q] = (self.tails[q] + 1) & 0xFFFF
        return self.model.write(jm.queue_reg(q, jm.Q_DESC_TAIL), self.tails[q])

    def encode_job(self, profile, length, tag=0, slot=0):
        sizes = jm.chain_sizes(profile, length)
        payload = self.rng.integers(0, 2, (length, profile.payload_bits), dtype=np.uint8)
        in_addr = self.alloc(sizes["encode_in"])
        self.memory.write(in_addr, pack_bits(payload).tobytes())
        out_addr = self.alloc(sizes["encode_out"])
        descriptor = jm.Descriptor(op=jm.OP_ENCODE, profile=slot, chain_length=length, tag=tag, in_addr=in_addr,
                                   out_addr=out_addr, in_len=sizes["encode_in"], out_len=sizes["encode_out"])
        return descriptor, payload

    def decode_job(self, profile, length, tag=0, slot=0, ebn0=3.5, early=False, llr=None):
        sizes = jm.chain_sizes(profile, length)
        payload = self.rng.integers(0, 2, (length, profile.payload_bits), dtype=np.uint8)
        if llr is None:
            codeword = encode(profile, payload)
            llr = Channel(ebn0, codeword.layout.rate).transmit(codeword.bits, f"job{tag}")
        in_addr = self.alloc(sizes["decode_in"])
        self.memory.write(in_addr, np.asarray(llr, np.int8).tobytes())
        descriptor = jm.Descriptor(op=jm.OP_DECODE, profile=slot, chain_length=length, early=early, tag=tag,
                                   in_addr=in_addr, out_addr=self.alloc(sizes["decode_out"]),
                                   status_addr=self.alloc(sizes["decode_status"]), in_len=sizes["decode_in"],
                                   out_len=sizes["decode_out"], status_len=sizes["decode_status"])
        return descriptor, llr

    def run_harq_job(self, q, descriptor, stored):
        """Combine the job's input with stored LLRs, store the sums, and run the job to its end."""
        descriptor.harq_combine = descriptor.harq_store = True
        descriptor.harq_in_addr = self.alloc(len(stored))
        descriptor.harq_out_addr = self.alloc(len(stored))
        descriptor.harq_len = len(stored)
        self.memory.write(descriptor.harq_in_addr, stored.tobytes())
        self.post(q, [descriptor])
        self.model.settle()

    def record(self, q, index):
        queue = self.model.queues[q]
        addr = queue.cpl_base + (index % (1 << queue.cpl_size)) * jm.CPL_BYTES
        return jm.Record.from_bytes(self.memory.read(addr, jm.CPL_BYTES))

    def reg(self, q, offset):
        return self.model.read(jm.queue_reg(q, offset))[0]


@pytest.fixture
def bench():
    bench = Bench()
    bench.model.write(jm.REG_CTRL, 1)
    assert bench.commit(0, default_profile()) & 0xFF02 == jm.COMMIT_STATUS_DONE
    return bench


def mutated(profile, code):
    p = profile
    perm = list(p.perm)
    changes = {1: dict(k=0), 2: dict(m=0), 3: dict(j=5), 4: dict(msc=0), 5: dict(w=7), 6: dict(t_len=0, perm=()),
               7: dict(w=6, t_len=704), 8: dict(msc=2, t_len=32, crc_len=16), 9: dict(iv=5), 10: dict(ih=0),
               11: dict(min_sweeps=0), 12: dict(punct_period=0), 13: dict(t_len=32, crc_len=32),
               14: dict(taps=((0, 3, 4, 12), (0, 2, 7, 14))), 15: dict(taps=((0, 3, 4, 12), (0, 2, 2, 13)))}
    if code in changes:
        return p.replace(**changes[code]), 1 if code in (14, 15) else 0
    if code == 16:
        perm[200] = 1023
        return p.replace(perm=tuple(perm)), 200
    if code == 17:
        a, b = 16 * 4 + 1, next(i for i in range(16 * 7, 16 * 8) if perm[i] % 16 != perm[16 * 4 + 1] % 16)
        perm[a], perm[b] = perm[b], perm[a]
        return p.replace(perm=tuple(perm)), 64
    a = 16 * 10 + 3
    b = next(i for i in range(16 * 2, 16 * 3) if perm[i] % 16 == perm[a] % 16)
    perm[a] = perm[b]
    return p.replace(perm=tuple(perm)), a


# ---------------------------------------------------------------------------
# Registers and profiles
# ---------------------------------------------------------------------------

def test_reset_values():
    model = jm.JobModel(8)
    assert model.read(jm.REG_ID) == (jm.ID_VALUE, jm.OKAY)
    assert model.read(jm.REG_CONFIG) == (0x080408, jm.OKAY)
    for addr in (jm.REG_CTRL, jm.REG_STATUS, jm.REG_IRQ_STATUS, jm.REG_PROFILE_VALID, jm.REG_COMMIT_STATUS,
                 jm.REG_SH_CODE, jm.queue_reg(2, jm.Q_STATUS), jm.queue_reg(3, jm.Q_DESC_HEAD)):
        assert model.read(addr) == (0, jm.OKAY)


def test_register_access_rules():
    model = jm.JobModel(8)
    for addr in (jm.REG_ID, jm.REG_CONFIG, jm.REG_STATUS, jm.REG_COMMIT_STATUS, jm.REG_PROFILE_VALID,
                 jm.queue_reg(0, jm.Q_STATUS), jm.queue_reg(0, jm.Q_CPL_HEAD), jm.queue_reg(1, jm.Q_DROPPED)):
        assert model.write(addr, 0xFFFFFFFF) == jm.SLVERR
    for addr in (0x001C, 0x0148, 0x015C, 0x0200, 0x1400, jm.queue_reg(0, 0x1C), jm.queue_reg(3, 0x48), 0x0102):
        assert model.write(addr, 1) == jm.SLVERR
        assert model.read(addr) == (0, jm.SLVERR)
    assert model.read(jm.REG_COMMIT) == (0, jm.OKAY)

    # Reserved bits and byte strobes
    model.write(jm.REG_SH_CODE, 0xFFFFFFFF)
    assert model.read(jm.REG_SH_CODE)[0] == 0x07373F07
    model.write(jm.REG_SH_SCHED, 0)
    model.write(jm.REG_SH_SCHED, 0xFFFFFFFF, strobe=0b0010)
    assert model.read(jm.REG_SH_SCHED)[0] == 0x0000FF00
    model.write(jm.queue_reg(0, jm.Q_DESC_BASE_LO), 0x12345678)
    assert model.read(jm.queue_reg(0, jm.Q_DESC_BASE_LO))[0] == 0x12345640
    model.write(jm.queue_reg(0, jm.Q_CPL_BASE_LO), 0x1234567F)
    assert model.read(jm.queue_reg(0, jm.Q_CPL_BASE_LO))[0] == 0x12345660


def test_permutation_window():
    model = jm.JobModel(8)
    model.write(jm.REG_SH_PERM_INDEX, 10)
    for value in (7, 8, 9):
        model.write(jm.REG_SH_PERM_DATA, value)
    assert model.read(jm.REG_SH_PERM_INDEX)[0] == 13
    model.write(jm.REG_SH_PERM_INDEX, 11)
    assert model.read(jm.REG_SH_PERM_DATA)[0] == 8
    assert model.read(jm.REG_SH_PERM_DATA)[0] == 8
    assert model.read(jm.REG_SH_PERM_INDEX)[0] == 11
    model.write(jm.REG_SH_PERM_INDEX, 1023)
    model.write(jm.REG_SH_PERM_DATA, 5)
    assert model.read(jm.REG_SH_PERM_INDEX)[0] == 0


def test_default_profile_commit():
    bench = Bench()
    profile = default_profile()
    status = bench.commit(3, profile)
    assert status == jm.COMMIT_STATUS_DONE | 3 << 16
    assert bench.model.read(jm.REG_PROFILE_VALID)[0] == 1 << 3
    assert bench.model.profiles[3] == profile


@pytest.mark.parametrize("code", range(1, 19))
def test_commit_errors(code):
    bench = Bench()
    profile = default_profile()
    bench.commit(1, profile)
    bad, detail = mutated(profile, code)
    status = bench.commit(1, bad)
    assert status & 0xFF == jm.COMMIT_STATUS_DONE
    assert (status >> 8 & 0xFF, status >> 16 & 7, status >> 20) == (code, 1, detail)
    assert bench.model.profiles[1] == profile
    assert bench.model.read(jm.REG_PROFILE_VALID)[0] == 0b10


def test_commit_reports_lowest_code():
    bench = Bench()
    bad = default_profile().replace(iv=0, ih=0, punct_period=0)
    assert bench.commit(0, bad) >> 8 & 0xFF == 9


def test_shadow_lock():
    bench = Bench()
    profile = default_profile()
    for addr, value in jm.profile_writes(profile):
        bench.model.write(addr, value)
    assert bench.model.write(jm.REG_COMMIT, 2) == jm.OKAY
    assert bench.model.read(jm.REG_COMMIT_STATUS)[0] & 3 == jm.COMMIT_STATUS_BUSY
    for addr in (jm.REG_SH_CODE, jm.REG_SH_TAPS_BASE + 4, jm.REG_SH_PERM_INDEX, jm.REG_SH_PERM_DATA, jm.REG_COMMIT):
        assert bench.model.write(addr, 1) == jm.SLVERR
    assert bench.model.read(jm.REG_SH_CODE)[0] != 1
    bench.model.settle()
    assert bench.model.read(jm.REG_COMMIT_STATUS)[0] == jm.COMMIT_STATUS_DONE | 2 << 16
    assert bench.model.profiles[2] == profile
    assert bench.model.write(jm.REG_SH_CODE, 1) == jm.OKAY


# ---------------------------------------------------------------------------
# Jobs
# ---------------------------------------------------------------------------

def test_encode_job(bench):
    profile = default_profile()
    bench.queue(0)
    descriptor, payload = bench.encode_job(profile, 3, tag=0x55)
    bench.post(0, [descriptor])
    bench.model.settle()
    stream = pack_bits(encode(profile, payload).bits).tobytes()
    assert bench.memory.read(descriptor.out_addr, len(stream)) == stream
    assert bench.memory.read(descriptor.out_addr + len(stream), 1) == b"\xc3"
    record = bench.record(0, 0)
    assert record == jm.Record(ring_idx=0, code=jm.JOB_OK, op=jm.OP_ENCODE, tag=0x55, blocks=3)
    assert bench.reg(0, jm.Q_CPL_HEAD) == 1 and bench.reg(0, jm.Q_DESC_HEAD) == 1


@pytest.mark.parametrize("early", [False, True])
def test_decode_job(bench, early):
    profile = default_profile()
    bench.queue(0)
    descriptor, llr = bench.decode_job(profile, 4, tag=0x66, early=early)
    bench.post(0, [descriptor])
    bench.model.settle()
    decoder_input = front_end(profile, 4, llr)
    result = decode(profile, decoder_input.systematic, decoder_input.parity, early=early)
    payload = pack_bits(result.payload[0]).tobytes()
    assert bench.memory.read(descriptor.out_addr, len(payload)) == payload
    status = bench.memory.read(descriptor.status_addr, 16)
    assert [int.from_bytes(status[4 * t:4 * t + 4], "little") for t in range(4)] == list(result.status[0])
    record = bench.record(0, 0)
    calls = int(result.calls.sum())
    # Default profile, L=4: 25 groups, 7 parity words, 4 buffer words. Columns 0..4 hold
    # 12, 25, 25, 25 and 13 groups of the chain, and a column costs 7 G + 14 accesses a
    # sweep (upper 3 G + 7, lower 4 G + 7), so windows 0..3 cost 476, 567, 483 and 294.
    # Loads 4*25 + 5*2*7, clears 4*2*4 and the permutation copy 25 add 227.
    per_sweep = [476, 567, 483, 294]
    accesses = sum(cost * int(sweeps) for cost, sweeps in zip(per_sweep, result.sweeps[0])) + 227
    assert record == jm.Record(ring_idx=0, code=jm.JOB_OK, op=jm.OP_DECODE, tag=0x66, blocks=4,
                               crc_passes=int((result.crc == 1).sum()), calls=calls, mem_accesses=accesses)


def test_noiseless_chain_unchanged(bench):
    profile = default_profile()
    bench.queue(0)
    payload = bench.rng.integers(0, 2, (3, profile.payload_bits), dtype=np.uint8)
    llr = np.where(encode(profile, payload).bits == 1, -40, 40)
    descriptor, _ = bench.decode_job(profile, 3, early=True, llr=llr)
    bench.post(0, [descriptor])
    bench.model.settle()
    assert bench.memory.read(descriptor.out_addr, 3 * 48) == pack_bits(payload).tobytes()
    words = bench.memory.read(descriptor.status_addr, 12)
    for t in range(3):
        word = int.from_bytes(words[4 * t:4 * t + 4], "little")
        assert word & 0xF == jm.pkg.BLK_CRC_PASS | jm.pkg.BLK_STOP_CRC << 2
        assert word >> 8 & 0xF == 1


def test_harq_store_and_combine(bench):
    profile = default_profile()
    sizes = jm.chain_sizes(profile, 2)
    bench.queue(0)
    descriptor, llr = bench.decode_job(profile, 2)
    stored = bench.rng.integers(-100, 100, sizes["harq"]).astype(np.int8)
    bench.run_harq_job(0, descriptor, stored)
    expected = front_end(profile, 2, llr, stored).harq
    written = np.frombuffer(bench.memory.read(descriptor.harq_out_addr, sizes["harq"]), np.int8)
    assert np.array_equal(written, expected)
    assert np.frombuffer(bench.memory.read(descriptor.harq_in_addr, sizes["harq"]), np.int8).tolist() == \
        stored.tolist()


def test_harq_sum_saturates_symmetrically(bench):
    profile = default_profile()
    sizes = jm.chain_sizes(profile, 1)
    bench.queue(0)
    llr = np.full(sizes["decode_in"], -128, np.int8)
    llr[1::4], llr[2::4], llr[3::4] = 127, -100, 5
    descriptor, _ = bench.decode_job(profile, 1, llr=llr)
    stored = np.full(sizes["harq"], -128, np.int8)
    stored[1::2] = 127
    bench.run_harq_job(0, descriptor, stored)
    written = np.frombuffer(bench.memory.read(descriptor.harq_out_addr, sizes["harq"]), np.int8).astype(int)
    assert written.min() == -127 and written.max() == 127
    assert written[0] == -127 and written[2] == -127 and written[3] == 127


@pytest.mark.parametrize("crc_len, reason", [(16, jm.pkg.BLK_STOP_CRC), (0, jm.pkg.BLK_STOP_NO_CHANGE)])
def test_stop_reason_on_the_last_sweep(bench, crc_len, reason):
    profile = default_profile(crc_len=crc_len, min_sweeps=4)
    assert bench.commit(1, profile) & 0xFF00 == 0
    bench.queue(0)
    payload = bench.rng.integers(0, 2, (2, profile.payload_bits), dtype=np.uint8)
    llr = np.where(encode(profile, payload).bits == 1, -40, 40)
    descriptor, _ = bench.decode_job(profile, 2, slot=1, early=True, llr=llr)
    bench.post(0, [descriptor])
    bench.model.settle()
    words = bench.memory.read(descriptor.status_addr, 8)
    for t in range(2):
        fields = jm.pkg.status_fields(int.from_bytes(words[4 * t:4 * t + 4], "little"))
        assert fields["stop"] == reason and fields["sweeps"] == profile.ih


def test_job_errors(bench):
    profile = default_profile()
    sizes = jm.chain_sizes(profile, 2)
    bench.queue(0)
    empty, _ = bench.decode_job(profile, 2, slot=5)
    short, _ = bench.decode_job(profile, 2)
    short.status_len = 7
    no_harq, _ = bench.decode_job(profile, 2)
    no_harq.harq_store = True
    no_harq.harq_len = sizes["harq"] - 1
    encode_short, _ = bench.encode_job(profile, 2)
    encode_short.out_len -= 1
    bad_op = jm.Descriptor(op=0, profile=0, chain_length=1, tag=9)
    no_blocks = jm.Descriptor(op=jm.OP_ENCODE, profile=0, chain_length=0, tag=10)
    outputs = [(d.out_addr, bench.memory.read(d.out_addr, 64)) for d in (empty, short, no_harq, encode_short)]
    bench.post(0, [empty, short, no_harq, encode_short, bad_op, no_blocks])
    bench.model.settle()
    codes = [bench.record(0, i).code for i in range(6)]
    assert codes == [jm.JOB_PROFILE_EMPTY, jm.JOB_LENGTH_ERROR, jm.JOB_LENGTH_ERROR, jm.JOB_LENGTH_ERROR,
                     jm.JOB_BAD_DESCRIPTOR, jm.JOB_BAD_DESCRIPTOR]
    assert all(bench.record(0, i).blocks == 0 for i in range(6))
    assert bench.record(0, 4).op == 0 and bench.record(0, 4).tag == 9
    for addr, data in outputs:
        assert bench.memory.read(addr, 64) == data


# ---------------------------------------------------------------------------
# Queues
# ---------------------------------------------------------------------------

def test_completion_order_and_ring_room(bench):
    profile = default_profile()
    bench.queue(0, desc_log2=3, cpl_log2=2, irq_count=0)
    jobs = [bench.encode_job(profile, 1, tag=100 + i)[0] for i in range(7)]
    assert bench.post(0, jobs) == jm.OKAY
    assert bench.reg(0, jm.Q_DESC_HEAD) == 4
    bench.model.settle()
    assert bench.reg(0, jm.Q_CPL_HEAD) == 4 and bench.reg(0, jm.Q_DESC_HEAD) == 4
    assert [bench.record(0, i).tag for i in range(4)] == [100, 101, 102, 103]

    # Acknowledging two records lets two more jobs in; the ring wraps
    assert bench.model.write(jm.queue_reg(0, jm.Q_CPL_TAIL), 2) == jm.OKAY
    bench.model.settle()
    assert bench.reg(0, jm.Q_CPL_HEAD) == 6
    assert [bench.record(0, i).tag for i in range(4)] == [104, 105, 102, 103]
    assert [bench.record(0, i).ring_idx for i in range(2)] == [4, 5]


def test_completion_entries_kept_for_each_queue(bench):
    for q in range(jm.NUM_QUEUES):
        bench.queue(q, desc_log2=5, cpl_log2=5, irq_count=0)

    # Jobs keep their entries until the next settle, as with late record responses
    def bad(count, tag):
        return [jm.Descriptor(op=3, profile=0, chain_length=1, tag=tag + i) for i in range(count)]

    bench.post(0, bad(26, 0x100))
    bench.post(1, bad(26, 0x200))
    bench.post(2, bad(26, 0x300))
    assert [bench.reg(q, jm.Q_DESC_HEAD) for q in range(3)] == [20, 4, 4]
    bench.post(3, bad(1, 0x400))
    assert bench.reg(3, jm.Q_DESC_HEAD) == 1
    bench.model.settle()
    assert [bench.reg(q, jm.Q_CPL_HEAD) for q in range(4)] == [26, 26, 26, 1]


def test_doorbell_and_acknowledge_limits(bench):
    bench.queue(0, desc_log2=2, cpl_log2=4)
    assert bench.model.write(jm.queue_reg(0, jm.Q_DESC_TAIL), 5) == jm.SLVERR
    assert bench.reg(0, jm.Q_DESC_TAIL) == 0
    assert bench.model.write(jm.queue_reg(0, jm.Q_CPL_TAIL), 1) == jm.SLVERR
    assert bench.model.write(jm.queue_reg(0, jm.Q_DESC_BASE_LO), 0) == jm.SLVERR
    assert bench.model.write(jm.queue_reg(0, jm.Q_CTRL), 0) == jm.OKAY
    assert bench.model.write(jm.queue_reg(0, jm.Q_DESC_SIZE), 3) == jm.OKAY


def test_priority_and_round_robin(bench):
    profile = default_profile()
    bench.model.write(jm.REG_CTRL, 0)
    for q, high in ((0, False), (1, True), (2, False), (3, True)):
        bench.queue(q, high=high)
        bench.post(q, [bench.encode_job(profile, 1, tag=16 * q + i)[0] for i in range(2)])
    bench.model.write(jm.REG_CTRL, 1)
    bench.model.settle()
    queues = [expect.queue for expect in bench.model.expects]
    assert queues == [1, 3, 1, 3, 0, 2, 0, 2]


def test_interrupt_rules(bench):
    profile = default_profile()
    bench.queue(0, irq_count=2, irq_timeout=500)
    bench.post(0, [bench.encode_job(profile, 1)[0]])
    bench.model.settle()
    assert not bench.model.irq_level(0)
    bench.model.expire_timers()
    assert bench.model.irq_level(0)
    bench.model.write(jm.queue_reg(0, jm.Q_CPL_TAIL), 0)
    assert not bench.model.irq_level(0)
    bench.post(0, [bench.encode_job(profile, 1)[0]])
    bench.model.settle()
    assert bench.model.irq_level(0)
    assert bench.model.read(jm.REG_IRQ_STATUS)[0] == 1
    assert bench.reg(0, jm.Q_STATUS) == jm.Q_STATUS_ENABLED | jm.Q_STATUS_IRQ
    bench.model.write(jm.queue_reg(0, jm.Q_CPL_TAIL), 1)
    assert not bench.model.irq_level(0)
    bench.model.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ENABLE)
    bench.model.expire_timers()
    assert not bench.model.irq_level(0)


def test_abort_with_unfetched_descriptors(bench):
    profile = default_profile()
    bench.queue(0, desc_log2=3, cpl_log2=2, irq_count=0)
    jobs = [bench.decode_job(profile, 2, tag=i)[0] for i in range(6)]
    bench.post(0, jobs)
    assert bench.reg(0, jm.Q_DESC_HEAD) == 4
    bench.model.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ABORT | jm.Q_CTRL_IRQ_ENABLE)
    assert bench.reg(0, jm.Q_CTRL) & (jm.Q_CTRL_ENABLE | jm.Q_CTRL_ABORT) == jm.Q_CTRL_ABORT
    assert (bench.reg(0, jm.Q_ABORT_FIRST), bench.reg(0, jm.Q_ABORT_COUNT), bench.reg(0, jm.Q_DESC_HEAD)) == (4, 2, 6)
    bench.model.settle()
    assert bench.reg(0, jm.Q_STATUS) == jm.Q_STATUS_ABORT_DONE | jm.Q_STATUS_IRQ
    assert bench.reg(0, jm.Q_CPL_HEAD) == 4
    for expect in bench.model.expects:
        assert not expect.exact and expect.codes == (jm.JOB_OK, jm.JOB_ABORTED)
        assert (expect.blocks_min, expect.blocks_max) == (0, 2)
        for region in expect.regions():
            assert bench.memory.read(region.addr, len(region.expected)) == region.original
    assert len(bench.model.uncertain) > 0

    # Enabling again clears abort done and runs from the next descriptor
    bench.model.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE)
    assert not bench.model.irq_level(0)
    bench.model.write(jm.queue_reg(0, jm.Q_CPL_TAIL), 4)
    bench.post(0, [bench.encode_job(profile, 1, tag=77)[0]])
    bench.model.settle()
    assert bench.record(0, 4).ring_idx == 6 and bench.record(0, 4).tag == 77


def test_abort_before_dispatch(bench):
    profile = default_profile()
    bench.queue(0, irq_count=0)
    bench.post(0, [bench.encode_job(profile, 2, tag=i)[0] for i in range(2)])
    bench.model.write(jm.REG_CTRL, 0)
    bench.model.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ABORT)
    bench.model.settle()
    assert [bench.record(0, i).code for i in range(2)] == [jm.JOB_ABORTED] * 2
    assert all(expect.exact and expect.record.blocks == 0 for expect in bench.model.expects)
    assert bench.reg(0, jm.Q_ABORT_COUNT) == 0


def test_block_disable_stops_fetch(bench):
    profile = default_profile()
    bench.model.write(jm.REG_CTRL, 0)
    bench.queue(0, irq_count=0)
    bench.post(0, [bench.encode_job(profile, 1, tag=i)[0] for i in range(3)])
    bench.model.settle()
    assert bench.reg(0, jm.Q_DESC_HEAD) == 0 and bench.model.read(jm.REG_STATUS)[0] == 0

    # An abort discards the descriptors that were never fetched
    bench.model.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ABORT)
    bench.model.settle()
    assert (bench.reg(0, jm.Q_ABORT_FIRST), bench.reg(0, jm.Q_ABORT_COUNT), bench.reg(0, jm.Q_DESC_HEAD)) == (0, 3, 3)
    assert bench.reg(0, jm.Q_CPL_HEAD) == 0 and not bench.model.expects

    # Enabling the block fetches again
    bench.model.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ENABLE)
    bench.post(0, [bench.encode_job(profile, 1, tag=9)[0]])
    assert bench.reg(0, jm.Q_DESC_HEAD) == 3
    bench.model.write(jm.REG_CTRL, 1)
    assert bench.reg(0, jm.Q_DESC_HEAD) == 4
    bench.model.settle()
    assert bench.record(0, 0).tag == 9 and bench.record(0, 0).ring_idx == 3


def test_queue_control_while_aborting_or_halted(bench):
    profile = default_profile()
    bench.queue(0, irq_count=0)
    bench.post(0, [bench.decode_job(profile, 2, tag=i)[0] for i in range(2)])
    ctrl = jm.queue_reg(0, jm.Q_CTRL)
    assert bench.model.write(ctrl, jm.Q_CTRL_ABORT) == jm.OKAY
    for value in (jm.Q_CTRL_ENABLE, 0, jm.Q_CTRL_IRQ_ENABLE, jm.Q_CTRL_ABORT):
        assert bench.model.write(ctrl, value) == jm.SLVERR
    assert bench.reg(0, jm.Q_CTRL) == jm.Q_CTRL_ABORT
    bench.model.settle()
    assert bench.reg(0, jm.Q_STATUS) == jm.Q_STATUS_ABORT_DONE
    assert bench.model.write(ctrl, jm.Q_CTRL_IRQ_ENABLE) == jm.OKAY
    assert bench.reg(0, jm.Q_STATUS) == jm.Q_STATUS_ABORT_DONE | jm.Q_STATUS_IRQ

    # A halted queue with records in flight refuses only a write that enables it
    queue = bench.model.queues[0]
    queue.halted, queue.cause, queue.failed_at = True, jm.CAUSE_CPL_WRITE_ERROR, queue.cpl_head
    queue.cpl_next = (queue.cpl_head + 3) & jm.INDEX_MASK
    assert bench.reg(0, jm.Q_DROPPED) == 3
    queue.inflight.append(jm.Job(0, 9))
    assert bench.model.write(ctrl, jm.Q_CTRL_ENABLE) == jm.SLVERR
    assert bench.model.write(ctrl, jm.Q_CTRL_HIGH) == jm.OKAY
    assert bench.reg(0, jm.Q_CTRL) == jm.Q_CTRL_HIGH
    queue.inflight.clear()
    assert bench.model.write(ctrl, jm.Q_CTRL_ENABLE | jm.Q_CTRL_HIGH) == jm.OKAY
    assert bench.reg(0, jm.Q_STATUS) == jm.Q_STATUS_ENABLED
    assert bench.reg(0, jm.Q_DROPPED) == 0
    assert bench.reg(0, jm.Q_CTRL) == jm.Q_CTRL_ENABLE | jm.Q_CTRL_HIGH

    # A write with ENABLE while enabled changes only the other fields
    assert bench.model.write(ctrl, jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE) == jm.OKAY
    assert bench.reg(0, jm.Q_CTRL) == jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE


def test_descriptor_error_behind_jobs(bench):
    profile = default_profile()
    bench.queue(0, irq_count=0)
    jobs = [bench.encode_job(profile, 1, tag=i)[0] for i in range(2)]
    queue = bench.model.queues[0]
    bad = queue.desc_base + 2 * jm.DESC_BYTES
    bench.memory.add_read_error(bad + 40, bad + 41)
    bench.post(0, jobs + [jm.Descriptor(op=1, profile=0, chain_length=1), bench.encode_job(profile, 1)[0]])
    bench.model.settle()
    assert [bench.record(0, i).code for i in range(3)] == [jm.JOB_OK, jm.JOB_OK, jm.JOB_DESC_ERROR]
    assert bench.record(0, 2).tag == 0 and bench.record(0, 2).ring_idx == 2
    assert bench.reg(0, jm.Q_DESC_HEAD) == 3 and bench.reg(0, jm.Q_CPL_HEAD) == 3
    assert bench.reg(0, jm.Q_STATUS) == jm.Q_STATUS_HALTED | jm.Q_STATUS_IRQ | jm.CAUSE_DESC_ERROR << 8
    assert bench.reg(0, jm.Q_CTRL) == jm.Q_CTRL_IRQ_ENABLE
    assert bench.reg(0, jm.Q_DROPPED) == 0
    bench.memory.clear_errors()
    bench.model.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE)
    bench.model.settle()
    assert bench.reg(0, jm.Q_CPL_HEAD) == 4 and bench.record(0, 3).ring_idx == 3


def test_failed_completion_write(bench):
    profile = default_profile()
    bench.queue(0, irq_count=0)
    queue = bench.model.queues[0]
    bench.memory.add_write_error(queue.cpl_base + jm.CPL_BYTES, queue.cpl_base + 2 * jm.CPL_BYTES)
    jobs = [bench.decode_job(profile, 1, tag=i, ebn0=4.0)[0] for i in range(4)]
    bench.post(0, jobs)
    bench.model.settle()
    assert bench.reg(0, jm.Q_CPL_HEAD) == 1 and bench.reg(0, jm.Q_DROPPED) == 3
    assert bench.reg(0, jm.Q_STATUS) == (jm.Q_STATUS_HALTED | jm.Q_STATUS_IRQ
                                         | jm.CAUSE_CPL_WRITE_ERROR << jm.Q_STATUS_CAUSE_LSB)
    assert bench.model.irq_level(0)
    written = [expect.record_written for expect in bench.model.expects]
    assert written == [True, False, False, False]
    assert bench.model.expects[1].exact and not bench.model.expects[2].exact
    assert bench.memory.read(queue.cpl_base + jm.CPL_BYTES, jm.CPL_BYTES) == b"\x00" * jm.CPL_BYTES

    # Enabling again clears the halt and the count, and fetching resumes after the dropped entries
    bench.memory.clear_errors()
    assert bench.model.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ENABLE) == jm.OKAY
    assert bench.reg(0, jm.Q_STATUS) == jm.Q_STATUS_ENABLED and bench.reg(0, jm.Q_DROPPED) == 0
    bench.post(0, [bench.encode_job(profile, 1, tag=50)[0]])
    bench.model.settle()
    assert bench.record(0, 1).ring_idx == 4 and bench.record(0, 1).tag == 50


def long_and_short_jobs(bench, short, length=40, tag=0):
    """One long decode job and one-block encode jobs behind it on one queue."""
    profile = default_profile()
    jobs = [bench.decode_job(profile, length, tag=tag, ebn0=4.0)[0]]
    jobs += [bench.encode_job(profile, 1, tag=tag + 1 + i)[0] for i in range(short)]
    return jobs


def test_records_written_ahead_of_the_head(bench):
    bench.queue(0, irq_count=0)
    queue = bench.model.queues[0]
    bench.post(0, long_and_short_jobs(bench, 5))
    bench.model.settle(running={0})
    assert bench.reg(0, jm.Q_CPL_HEAD) == 0 and queue.written == {1, 2, 3, 4, 5}
    assert [bench.record(0, i).tag for i in range(1, 6)] == [1, 2, 3, 4, 5]
    assert bench.model.write(jm.queue_reg(0, jm.Q_CPL_TAIL), 1) == jm.SLVERR
    bench.model.settle()
    assert bench.reg(0, jm.Q_CPL_HEAD) == 6 and not queue.written
    assert bench.record(0, 0).tag == 0 and bench.record(0, 0).code == jm.JOB_OK


def test_written_flags_hold_fetching(bench):
    bench.queue(0, desc_log2=8, cpl_log2=8, irq_count=0)
    bench.post(0, long_and_short_jobs(bench, 140))
    bench.model.settle(running={0})
    assert bench.reg(0, jm.Q_DESC_HEAD) == jm.CPL_FLAGS and bench.reg(0, jm.Q_CPL_HEAD) == 0
    bench.model.settle()
    assert bench.reg(0, jm.Q_DESC_HEAD) == 141 and bench.reg(0, jm.Q_CPL_HEAD) == 141
    assert [bench.record(0, i).tag for i in range(141)] == list(range(141))


def test_failed_write_ahead_of_a_running_job(bench):
    bench.queue(0, irq_count=0)
    queue = bench.model.queues[0]
    bench.memory.add_write_error(queue.cpl_base + 2 * jm.CPL_BYTES, queue.cpl_base + 3 * jm.CPL_BYTES)
    bench.post(0, long_and_short_jobs(bench, 4))
    bench.model.settle(running={0})
    assert bench.reg(0, jm.Q_CPL_HEAD) == 0 and bench.reg(0, jm.Q_DROPPED) == 3
    assert bench.reg(0, jm.Q_STATUS) == jm.Q_STATUS_ENABLED

    # Fetching has stopped, and the record behind the running job still shows
    bench.post(0, long_and_short_jobs(bench, 1, length=1, tag=10))
    assert bench.reg(0, jm.Q_DESC_HEAD) == 5
    bench.model.settle()
    assert bench.reg(0, jm.Q_CPL_HEAD) == 2 and bench.reg(0, jm.Q_DROPPED) == 3
    assert bench.reg(0, jm.Q_STATUS) == (jm.Q_STATUS_HALTED | jm.Q_STATUS_IRQ
                                         | jm.CAUSE_CPL_WRITE_ERROR << jm.Q_STATUS_CAUSE_LSB)
    assert [bench.record(0, i).tag for i in range(2)] == [0, 1]
    assert bench.reg(0, jm.Q_CPL_HEAD) + bench.reg(0, jm.Q_DROPPED) == 5
    assert [e.record_written for e in sorted(bench.model.expects[-5:], key=lambda e: e.position)] == [
        True, True, False, False, False]


def test_enable_after_failed_write(bench):
    bench.queue(0, irq_count=0)
    queue = bench.model.queues[0]
    bench.memory.add_write_error(queue.cpl_base, queue.cpl_base + jm.CPL_BYTES)
    profile = default_profile()
    jobs = [bench.encode_job(profile, 1, tag=0)[0], bench.decode_job(profile, 20, tag=1, ebn0=4.0)[0]]
    bench.post(0, jobs)
    bench.model.settle(running={1})
    assert bench.reg(0, jm.Q_STATUS) & jm.Q_STATUS_HALTED and bench.reg(0, jm.Q_CPL_HEAD) == 0
    ctrl = jm.queue_reg(0, jm.Q_CTRL)
    assert bench.model.write(ctrl, jm.Q_CTRL_ENABLE) == jm.SLVERR
    bench.model.settle()
    assert bench.reg(0, jm.Q_DROPPED) == 2
    bench.memory.clear_errors()
    assert bench.model.write(ctrl, jm.Q_CTRL_ENABLE) == jm.OKAY
    assert bench.reg(0, jm.Q_DROPPED) == 0 and bench.reg(0, jm.Q_STATUS) == jm.Q_STATUS_ENABLED
    bench.post(0, [bench.encode_job(profile, 1, tag=7)[0], bench.encode_job(profile, 1, tag=8)[0]])
    bench.model.settle()
    assert bench.reg(0, jm.Q_CPL_HEAD) == 2
    assert [(bench.record(0, i).tag, bench.record(0, i).ring_idx) for i in range(2)] == [(7, 2), (8, 3)]


def test_abort_after_failed_write(bench):
    bench.queue(0, irq_count=0)
    queue = bench.model.queues[0]
    bench.memory.add_write_error(queue.cpl_base + 2 * jm.CPL_BYTES, queue.cpl_base + 3 * jm.CPL_BYTES)
    bench.post(0, long_and_short_jobs(bench, 3))
    bench.model.settle(running={0})

    # The abort is taken while the job below the failure runs, and a re-enable is refused
    ctrl = jm.queue_reg(0, jm.Q_CTRL)
    assert bench.model.write(ctrl, jm.Q_CTRL_ABORT) == jm.OKAY
    assert bench.model.write(ctrl, jm.Q_CTRL_ENABLE) == jm.SLVERR
    bench.model.settle()
    status = bench.reg(0, jm.Q_STATUS)
    assert status & jm.Q_STATUS_ABORT_DONE and status & jm.Q_STATUS_HALTED
    assert bench.reg(0, jm.Q_CPL_HEAD) == 2 and bench.reg(0, jm.Q_DROPPED) == 2
    assert bench.model.expects[-1].position == 0 and jm.JOB_ABORTED in bench.model.expects[-1].codes

    # An abort of the halted queue ends too
    bench.memory.clear_errors()
    assert bench.model.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ENABLE) == jm.OKAY
    bench.memory.add_write_error(queue.cpl_base + 2 * jm.CPL_BYTES, queue.cpl_base + 3 * jm.CPL_BYTES)
    bench.post(0, long_and_short_jobs(bench, 1, length=1, tag=20))
    bench.model.settle()
    assert bench.reg(0, jm.Q_STATUS) & jm.Q_STATUS_HALTED and bench.reg(0, jm.Q_DROPPED) == 2
    assert bench.model.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ABORT) == jm.OKAY
    bench.model.settle()
    assert bench.reg(0, jm.Q_STATUS) & jm.Q_STATUS_ABORT_DONE


def test_descriptor_error_behind_a_running_job(bench):
    bench.queue(0, irq_count=0)
    queue = bench.model.queues[0]
    bad = queue.desc_base + 2 * jm.DESC_BYTES
    bench.memory.add_read_error(bad, bad + 1)
    jobs = long_and_short_jobs(bench, 1)
    bench.post(0, jobs + [jm.Descriptor(op=1, profile=0, chain_length=1)] + long_and_short_jobs(bench, 1, 1, 5))
    assert bench.reg(0, jm.Q_DESC_HEAD) == 3
    bench.model.settle(running={0})
    assert bench.reg(0, jm.Q_CPL_HEAD) == 0 and queue.written == {1, 2}
    assert bench.reg(0, jm.Q_STATUS) == jm.Q_STATUS_ENABLED

    # Disabled before the halt, the queue cannot be enabled again until it has halted
    ctrl = jm.queue_reg(0, jm.Q_CTRL)
    assert bench.model.write(ctrl, jm.Q_CTRL_IRQ_ENABLE) == jm.OKAY
    assert bench.model.write(ctrl, jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE) == jm.SLVERR
    bench.model.settle()
    assert bench.reg(0, jm.Q_CPL_HEAD) == 3 and bench.reg(0, jm.Q_DESC_HEAD) == 3
    assert bench.reg(0, jm.Q_STATUS) == (jm.Q_STATUS_HALTED | jm.Q_STATUS_IRQ
                                         | jm.CAUSE_DESC_ERROR << jm.Q_STATUS_CAUSE_LSB)
    assert bench.model.write(ctrl, jm.Q_CTRL_ENABLE) == jm.OKAY


def test_bus_errors(bench):
    profile = default_profile()
    bench.queue(0, irq_count=0)
    read_bad, _ = bench.decode_job(profile, 5)
    offsets = jm.transmission_offsets(profile, 5)
    bench.memory.add_read_error(read_bad.in_addr + offsets[4] + 10, read_bad.in_addr + offsets[4] + 11)
    write_bad, _ = bench.decode_job(profile, 4)
    bench.memory.add_write_error(write_bad.out_addr + 3 * 48, write_bad.out_addr + 3 * 48 + 1)
    encode_bad, _ = bench.encode_job(profile, 4)
    bench.memory.add_read_error(encode_bad.in_addr + 100, encode_bad.in_addr + 101)
    good, _ = bench.encode_job(profile, 1)
    bench.post(0, [read_bad, write_bad, encode_bad, good])
    bench.model.settle()
    expects = bench.model.expects
    assert [e.record.code for e in expects] == [jm.JOB_BUS_ERROR] * 3 + [jm.JOB_OK]
    assert [(e.blocks_min, e.blocks_max) for e in expects[:3]] == [(0, 2), (3, 3), (0, 2)]
    assert expects[3].exact
    assert bench.reg(0, jm.Q_CPL_HEAD) == 4 and bench.reg(0, jm.Q_STATUS) & jm.Q_STATUS_HALTED == 0


def test_busy_and_reset(bench):
    profile = default_profile()
    bench.queue(0)
    descriptor, _ = bench.encode_job(profile, 1)
    bench.post(0, [descriptor])
    bench.model.write(jm.REG_CTRL, 0)
    bench.model.settle()
    assert bench.model.read(jm.REG_STATUS)[0] & 1 == 1
    data = bench.memory.read(descriptor.in_addr, 16)
    bench.model.reset()
    assert bench.model.read(jm.REG_STATUS)[0] == 0
    assert bench.model.read(jm.REG_PROFILE_VALID)[0] == 0
    assert bench.memory.read(descriptor.in_addr, 16) == data


def test_commit_racing_dispatch(bench):
    profile = default_profile()
    groups = np.asarray(profile.perm).reshape(-1, 16)
    shuffled = groups[np.random.default_rng(8).permutation(len(groups))]
    other = profile.replace(perm=tuple(int(entry) for entry in shuffled.reshape(-1)))
    assert not jm.validate(other)
    bench.queue(0, irq_count=0)
    jobs = [bench.decode_job(profile, 1, tag=1)[0], bench.encode_job(profile, 2, tag=2)[0]]
    bench.post(0, jobs)
    for addr, value in jm.profile_writes(other):
        bench.model.write(addr, value)
    bench.model.write(jm.REG_COMMIT, 0)
    bench.model.race_commit()
    assert bench.model.profiles[0] == other
    bench.model.settle()
    for expect, descriptor in zip(bench.model.expects, jobs):
        assert not expect.exact and [label for label, _ in expect.variants] == ["old", "new"]
        old, new = (variant for _, variant in expect.variants)
        assert old.exact and new.exact and old.regions() != new.regions()
        assert all(bench.memory.read(r.addr, len(r.original)) == r.original for r in expect.regions())
    payload = unpack_bits(np.frombuffer(bench.memory.read(jobs[1].in_addr, 96), np.uint8).reshape(2, 48), 384)
    stream = pack_bits(encode(other, payload).bits).tobytes()
    assert bench.model.expects[1].variants[1][1].stream.expected == stream

    # Later jobs take the new profile alone
    bench.post(0, [bench.encode_job(profile, 1, tag=3)[0]])
    bench.model.settle()
    assert bench.model.expects[-1].exact and not bench.model.expects[-1].variants


def test_descriptor_and_record_bytes():
    descriptor = jm.Descriptor(op=2, profile=5, chain_length=300, early=True, harq_store=True, tag=0xABCDEF01,
                               in_addr=0x12_3456_789A, out_len=77)
    data = descriptor.to_bytes()
    assert len(data) == 64 and data[0:4] == (2 | 5 << 4 | 1 << 8 | 1 << 10 | 300 << 16).to_bytes(4, "little")
    assert jm.Descriptor.from_bytes(data) == descriptor
    record = jm.Record(ring_idx=0x1234, code=4, op=2, tag=7, blocks=3, crc_passes=2, calls=50, mem_accesses=99)
    data = record.to_bytes()
    assert data[4:8] == (4 | 2 << 8 | 0x1234 << 16).to_bytes(4, "little") and data[24:] == bytes(8)
    assert jm.Record.from_bytes(data) == record
