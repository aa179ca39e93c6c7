#!/usr/bin/env python3
"""Generate top-level test cases: stimulus script, memory images and expected results"""

import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from hnlmodel import dump  # noqa: E402
from hnlmodel import job_model as jm  # noqa: E402
from hnlmodel.channel import Channel, front_end, seed_of  # noqa: E402
from hnlmodel.constants import BLK_STOP_CRC, BLK_STOP_NO_CHANGE  # noqa: E402
from hnlmodel.decoder import Decoder, StopRule, decode, run_call  # noqa: E402
from hnlmodel.encoder import encode  # noqa: E402
from hnlmodel.profile import ChainLayout, default_profile  # noqa: E402
from hnlmodel.taps import build_taps, closest_taps  # noqa: E402

FILL = 0xC3
GUARD = 64
HEAP_BASE = 0x12_3400_0000
RING_BASE = 0x80_0000_0000

# Cycles the harness waits for a settle before it fails the case
SETTLE_TIMEOUT = 400_000

STATUS_ENCODER_BUSY = 1 << 1


class RecordingModel(jm.JobModel):
    """The job model, keeping the calls of every decode it runs for the per-call monitor."""

    def __init__(self, num_cores=8):
        self.calls = {}
        self.decoded = {}
        super().__init__(num_cores)

    def _decode(self, job, profile, record, record_addr, sizes):
        captured = []
        plain = jm.decode

        # Run the model's own decode with the call dump on, once for each distinct input
        def recording(p, systematic, parity, early=False, **kwargs):
            key = (repr(p), np.asarray(systematic).tobytes(), np.asarray(parity).tobytes(), early)
            if key not in self.decoded:
                self.decoded[key] = plain(p, systematic, parity, early=early, dump=True, **kwargs)
            result = self.decoded[key]
            captured.append(result.records)
            return result

        jm.decode = recording
        try:
            expect = super()._decode(job, profile, record, record_addr, sizes)
        finally:
            jm.decode = plain
        variants = self.calls.setdefault(job.descriptor.tag, [])
        if not any(len(records) == len(captured[0]) and all(
                np.array_equal(a.extrinsic, b.extrinsic) and np.array_equal(a.x_hat, b.x_hat)
                for a, b in zip(records, captured[0])) for _, records in variants):
            variants.append((profile, captured[0]))
        return expect


class Case:
    """One test case, kept in step with the job model as its script is written."""

    def __init__(self, name, cores=8):
        self.name = name
        self.model = RecordingModel(cores)
        self.posted_decodes = []
        self.memory = self.model.memory
        self.lines = []
        self.images = []
        self.pending_image = []
        self.watch = []
        self.dont_care = []
        self.checks = []
        self.heap = HEAP_BASE
        self.ring_heap = RING_BASE
        self.tails = [0] * jm.NUM_QUEUES
        self.rng = np.random.default_rng(seed_of(name))
        self.dumped = 0
        self.files = {}

    # -- script and images ------------------------------------------------

    def emit(self, line):
        self._flush()
        self.lines.append(line)

    def echo(self, text):
        self.emit(f"ECHO {text}")

    def _flush(self):
        if not self.pending_image:
            return
        name = f"image{len(self.images)}.mem"
        self.images.append((name, self.pending_image))
        self.pending_image = []
        self.lines.append(f"LOAD {name}")

    def load(self, addr, data):
        """Place bytes in memory before the next script step."""
        data = bytes(data)
        self.memory.write(addr, data)
        for position in range(0, len(data), 32):
            self.pending_image.append((addr + position, data[position:position + 32]))

    def fill(self, addr, count, value=FILL):
        self.load(addr, bytes([value]) * count)

    def alloc(self, count, align=1, skew=0):
        """Heap buffer of count bytes with a guard after it, filled and watched."""
        addr = -(-self.heap // align) * align + skew
        self.heap = addr + count + GUARD + 192
        self.fill(addr, count + GUARD)
        self.watch.append((addr, count + GUARD))
        return addr

    def allow(self, addr, count):
        if count > 0:
            self.emit(f"ALLOW {addr:x} {addr + count:x}")

    # -- register access in step with the model ----------------------------

    def write(self, addr, value, strobe=0xF):
        response = self.model.write(addr, value, strobe)
        if strobe == 0xF:
            self.emit(f"W {addr:x} {value & 0xFFFFFFFF:x} {response:x}")
        else:
            self.emit(f"WS {addr:x} {value & 0xFFFFFFFF:x} {strobe:x} {response:x}")
        return response

    def check(self, addr, mask=0xFFFFFFFF):
        value, response = self.model.read(addr)
        self.emit(f"R {addr:x} {value & mask:x} {mask:x} {response:x}")
        return value

    def poll(self, addr, value, mask, timeout=SETTLE_TIMEOUT):
        self.emit(f"POLL {addr:x} {value & mask:x} {mask:x} {timeout:x}")

    def settle(self, timeout=SETTLE_TIMEOUT):
        """Let the model finish its work and make the harness wait until the block has too."""
        self.model.settle()
        for q, queue in enumerate(self.model.queues):
            self.poll(jm.queue_reg(q, jm.Q_CPL_HEAD), queue.cpl_head, 0xFFFF, timeout)
            self.poll(jm.queue_reg(q, jm.Q_DESC_HEAD), queue.desc_head, 0xFFFF, timeout)
            status = self.model.read(jm.queue_reg(q, jm.Q_STATUS))[0]
            self.poll(jm.queue_reg(q, jm.Q_STATUS), status, jm.Q_STATUS_ABORTING | jm.Q_STATUS_HALTED, timeout)
        self.poll(jm.REG_STATUS, self.model.read(jm.REG_STATUS)[0], 1, timeout)
        self.poll(jm.REG_COMMIT_STATUS, 0, jm.COMMIT_STATUS_BUSY, timeout)
        self._dump_bounded()

    def _dump_bounded(self):
        """Have the harness record what each job with a bounded outcome left, before rings wrap."""
        for index in range(self.dumped, len(self.model.expects)):
            expect = self.model.expects[index]
            if expect.exact:
                continue
            for region in expect.regions():
                self.emit(f"DUMP_MEM {region.addr:x} {len(region.expected):x} job{index}")
            if expect.record_written:
                self.emit(f"DUMP_MEM {expect.record_addr:x} {jm.CPL_BYTES:x} job{index}")
        self.dumped = len(self.model.expects)

    def wait(self, cycles):
        self.emit(f"WAIT {cycles:x}")

    def mark(self, tag):
        self.emit(f"MARK {tag}")

    # -- profiles and queues -----------------------------------------------

    def load_profile(self, slot, profile, check=True):
        for addr, value in jm.profile_writes(profile):
            self.write(addr, value)
        self.write(jm.REG_COMMIT, slot)
        self.settle()
        if check:
            self.check(jm.REG_COMMIT_STATUS)
            self.check(jm.REG_PROFILE_VALID)

    def setup_queue(self, q, desc_log2=4, cpl_log2=4, high=False, irq_count=1, irq_timeout=0, irq=True):
        desc_base = self.ring_heap
        cpl_base = desc_base + (jm.DESC_BYTES << desc_log2) + 0x1000
        self.ring_heap = cpl_base + (jm.CPL_BYTES << cpl_log2) + 0x1000
        self.fill(desc_base, jm.DESC_BYTES << desc_log2, 0x5A)
        self.fill(cpl_base, (jm.CPL_BYTES << cpl_log2) + GUARD)
        self.watch.append((cpl_base, (jm.CPL_BYTES << cpl_log2) + GUARD))
        self.allow(cpl_base, jm.CPL_BYTES << cpl_log2)
        base = jm.queue_reg(q, 0)
        self.write(base + jm.Q_DESC_BASE_LO, desc_base & 0xFFFFFFFF)
        self.write(base + jm.Q_DESC_BASE_HI, desc_base >> 32)
        self.write(base + jm.Q_DESC_SIZE, desc_log2)
        self.write(base + jm.Q_CPL_BASE_LO, cpl_base & 0xFFFFFFFF)
        self.write(base + jm.Q_CPL_BASE_HI, cpl_base >> 32)
        self.write(base + jm.Q_CPL_SIZE, cpl_log2)
        self.write(base + jm.Q_IRQ_COUNT, irq_count)
        self.write(base + jm.Q_IRQ_TIMEOUT, irq_timeout)
        self.write(base + jm.Q_CTRL, jm.Q_CTRL_ENABLE | (jm.Q_CTRL_HIGH if high else 0)
                   | (jm.Q_CTRL_IRQ_ENABLE if irq else 0))
        for offset in (jm.Q_DESC_BASE_LO, jm.Q_DESC_BASE_HI, jm.Q_CPL_BASE_LO, jm.Q_CPL_SIZE, jm.Q_CTRL):
            self.check(base + offset)
        self.tails[q] = self.model.queues[q].desc_tail
        return cpl_base

    def post(self, q, descriptors, doorbell=True):
        queue = self.model.queues[q]
        for descriptor in descriptors:
            if descriptor.op == jm.OP_DECODE:
                self.posted_decodes.append((descriptor, descriptor.tag, self.model.profiles[descriptor.profile]))
            index = self.tails[q]
            addr = queue.desc_base + (index & ((1 << queue.desc_size) - 1)) * jm.DESC_BYTES
            self.load(addr, descriptor.to_bytes())
            self.tails[q] = (index + 1) & jm.INDEX_MASK
        if doorbell:
            self.write(jm.queue_reg(q, jm.Q_DESC_TAIL), self.tails[q])

    def ack(self, q, count=None):
        queue = self.model.queues[q]
        tail = queue.cpl_head if count is None else (queue.cpl_tail + count) & jm.INDEX_MASK
        self.write(jm.queue_reg(q, jm.Q_CPL_TAIL), tail)

    # -- jobs ------------------------------------------------------------------

    def payload(self, profile, length):
        return self.rng.integers(0, 2, (length, profile.payload_bits), dtype=np.uint8)

    def encode_job(self, profile, slot, length, tag, skew=3, outputs=True, **lengths):
        sizes = jm.chain_sizes(profile, length)
        data = np.packbits(self.payload(profile, length), axis=-1, bitorder="little").tobytes()
        in_addr = self.alloc(sizes["encode_in"], 64, skew)
        self.load(in_addr, data)
        out_addr = self.alloc(sizes["encode_out"], 64, (skew * 7) % 32)
        descriptor = jm.Descriptor(op=jm.OP_ENCODE, profile=slot, chain_length=length, tag=tag, in_addr=in_addr,
                                   out_addr=out_addr, in_len=lengths.get("in_len", sizes["encode_in"]),
                                   out_len=lengths.get("out_len", sizes["encode_out"]))
        if outputs:
            self.allow(out_addr, descriptor.out_len)
        return descriptor

    def decode_job(self, profile, slot, length, tag, ebn0=3.5, early=False, skew=0, llr=None, outputs=True,
                   payload=None, **lengths):
        sizes = jm.chain_sizes(profile, length)
        if llr is None:
            payload = self.payload(profile, length) if payload is None else payload
            codeword = encode(profile, payload)
            llr = Channel(ebn0, codeword.layout.rate).transmit(codeword.bits, f"{self.name}-{tag}")
        llr = np.asarray(llr, np.int8)
        assert llr.size == sizes["decode_in"]
        in_addr = self.alloc(llr.size, 64, skew)
        self.load(in_addr, llr.tobytes())
        out_addr = self.alloc(sizes["decode_out"], 64, (skew * 5) % 32)
        status_addr = self.alloc(sizes["decode_status"], 64, (skew * 4) % 32)
        descriptor = jm.Descriptor(op=jm.OP_DECODE, profile=slot, chain_length=length, early=early, tag=tag,
                                   in_addr=in_addr, out_addr=out_addr, status_addr=status_addr,
                                   in_len=lengths.get("in_len", sizes["decode_in"]),
                                   out_len=lengths.get("out_len", sizes["decode_out"]),
                                   status_len=lengths.get("status_len", sizes["decode_status"]))
        if outputs:
            self.allow(out_addr, descriptor.out_len)
            self.allow(status_addr, descriptor.status_len)
        return descriptor

    def noiseless_llr(self, profile, payload):
        """LLR bytes of a noiseless transmission, with random magnitudes past the saturation."""
        bits = encode(profile, payload).bits
        magnitude = self.rng.integers(6, 60, bits.size)
        return np.where(bits == 1, -magnitude, magnitude).astype(np.int8)

    # -- interrupts ------------------------------------------------------------

    def irq_expect(self, q, timer_expired=None):
        level = self.model.irq_level(q, timer_expired)
        self.emit(f"IRQ_EXPECT {q:x} {int(level):x}")

    def irq_wait(self, q, level, timeout=20000):
        self.emit(f"WAIT_IRQ {q:x} {int(level):x} {timeout:x}")

    def irq_allow(self, q, allow):
        self.emit(f"IRQ_ALLOW {q:x} {int(allow):x}")

    # -- output files ------------------------------------------------------

    def write_files(self, out_dir, watchdog):
        self._flush()
        os.makedirs(out_dir, exist_ok=True)
        for name, chunks in self.images:
            with open(os.path.join(out_dir, name), "w") as image:
                for addr, data in chunks:
                    image.write(f"{addr:x} {len(data):x} {data[::-1].hex()}\n")

        # Bytes with a bounded outcome are judged by the checker, not compared
        uncertain = set(self.model.uncertain)
        for addr, count in self.dont_care:
            uncertain.update(range(addr, addr + count))

        script = [f"WATCHDOG {watchdog:x}"] + self.lines
        script.append("COMPARE expect.mem")
        script.append("END")
        with open(os.path.join(out_dir, "script.txt"), "w") as handle:
            handle.write("\n".join(script) + "\n")

        with open(os.path.join(out_dir, "expect.mem"), "w") as handle:
            for addr, count in self.watch:
                data = self.memory.read(addr, count)
                for position in range(0, count, 32):
                    chunk = data[position:position + 32]
                    mask = sum(1 << i for i in range(len(chunk)) if addr + position + i not in uncertain)
                    if mask:
                        handle.write(f"{addr + position:x} {len(chunk):x} {mask:x} {chunk[::-1].hex()}\n")

        self._write_calls(out_dir)

        expect = {
            "case": self.name,
            "jobs": [dict(e.to_json(), index=i) for i, e in enumerate(self.model.expects) if not e.exact],
            "checks": self.checks,
        }
        with open(os.path.join(out_dir, "expect.json"), "w") as handle:
            json.dump(expect, handle, indent=1)

        # Files of a case's own, a list of lines each
        for name, lines in self.files.items():
            with open(os.path.join(out_dir, name), "w") as handle:
                handle.write("".join(f"{line}\n" for line in lines))


    def _write_calls(self, out_dir):
        """Per-call files of every decode job, by tag, and the tags that must run whole."""
        folder = os.path.join(out_dir, "calls")
        os.makedirs(folder, exist_ok=True)
        for name in os.listdir(folder):
            os.remove(os.path.join(folder, name))
        calls = dict(self.model.calls)

        # Jobs that a reset cut before the model ran them are decoded from their inputs here
        for descriptor, tag, profile in self.posted_decodes:
            if tag in calls or profile is None or descriptor.harq_combine:
                continue
            sizes = jm.chain_sizes(profile, descriptor.chain_length)
            if descriptor.in_len < sizes["decode_in"]:
                continue
            stream = np.frombuffer(self.memory.read(descriptor.in_addr, sizes["decode_in"]), np.int8)
            decoder_input = front_end(profile, descriptor.chain_length, stream)
            result = decode(profile, decoder_input.systematic, decoder_input.parity, early=descriptor.early,
                            dump=True)
            calls[tag] = [(profile, result.records)]

        tags = [tag for _, tag, _ in self.posted_decodes]
        whole = []
        for expect in self.model.expects:
            record = expect.record
            complete = expect.exact and record.code == jm.JOB_OK
            raced = expect.variants and all(variant.record.code == jm.JOB_OK for _, variant in expect.variants)
            if expect.op == jm.OP_DECODE and (complete or raced) and record.blocks:
                if tags.count(record.tag) != 1:
                    raise ValueError(f"{self.name}: decode tag {record.tag:#x} is not unique")
                whole.append(record.tag)
        for tag, variants in calls.items():
            dump.write_job_calls(os.path.join(folder, f"{tag:08x}.hex"), variants)
        with open(os.path.join(folder, "whole.txt"), "w") as handle:
            handle.write("".join(f"{tag:08x}\n" for tag in whole))
        self.call_files = len(calls)


# ---------------------------------------------------------------------------
# Common steps
# ---------------------------------------------------------------------------

def bring_up(case, latency=(20, 120), stall=15, axil_delay=2):
    case.emit(f"LATENCY {latency[0]:x} {latency[1]:x}")
    case.emit(f"STALL {stall:x}")
    case.emit("REORDER 1")
    case.emit(f"AXIL_DELAY {axil_delay:x}")
    case.echo("identity and configuration")
    for addr in (jm.REG_ID, jm.REG_CONFIG, jm.REG_CTRL, jm.REG_STATUS, jm.REG_PROFILE_VALID, jm.REG_COMMIT_STATUS):
        case.check(addr)
    case.write(jm.REG_CTRL, 1)
    case.check(jm.REG_CTRL)


def record_checks(case, q, cpl_base, cpl_log2):
    case.checks.append({"type": "record_order", "queue": q, "base": cpl_base, "entries": 1 << cpl_log2})


# Queue registers read after an abort, and after a halt
ABORT_CHECKS = (jm.Q_STATUS, jm.Q_CPL_HEAD, jm.Q_ABORT_COUNT)
HALT_CHECKS = (jm.Q_CTRL, jm.Q_STATUS, jm.Q_DESC_HEAD, jm.Q_CPL_HEAD, jm.Q_DROPPED)


def check_queue(case, q, offsets=ABORT_CHECKS):
    for offset in offsets:
        case.check(jm.queue_reg(q, offset))


def abort_queue(case, q, ctrl=jm.Q_CTRL_ABORT):
    """Write the abort, wait for the subsystem to settle and read the queue back."""
    case.write(jm.queue_reg(q, jm.Q_CTRL), ctrl)
    case.settle()
    check_queue(case, q)


def logged_queue(case, profiles):
    """Load the profiles from slot 0 on, open queue 0 without interrupts and log every engine call."""
    bring_up(case)
    for slot, profile in enumerate(profiles):
        assert not jm.validate(profile), jm.validate(profile)
        case.load_profile(slot, profile)
    cpl_base = case.setup_queue(0, irq_count=0, irq=False)
    record_checks(case, 0, cpl_base, 4)
    case.emit("ENGINE_LOG 1")


def store_harq(case, d, sizes, skew, combine_from=None):
    """Give a decode job a HARQ output buffer, and with combine_from the stored LLRs to add."""
    d.harq_store = True
    if combine_from is not None:
        d.harq_combine = True
        d.harq_in_addr = combine_from
    d.harq_out_addr = case.alloc(sizes["harq"], 64, skew)
    d.harq_len = sizes["harq"]
    case.allow(d.harq_out_addr, sizes["harq"])
    return d.harq_out_addr


def decode_after_reset(case, profile, q, tag, early=False):
    case.echo("a decode job from the reset state")
    bring_up(case)
    case.load_profile(0, profile)
    cpl_base = case.setup_queue(q, irq_count=1)
    record_checks(case, q, cpl_base, 4)
    case.post(q, [case.decode_job(profile, 0, 2, tag=tag, ebn0=3.5, early=early)])
    case.settle()
    case.irq_wait(q, 1)


# ---------------------------------------------------------------------------
# Cases
# ---------------------------------------------------------------------------

def case_encode_default(case):
    profile = default_profile()
    bring_up(case)
    case.echo("load the default profile")
    case.load_profile(0, profile)
    for addr in (jm.REG_SH_CODE, jm.REG_SH_BLOCK, jm.REG_SH_SCHED, jm.REG_SH_TAPS_BASE, jm.REG_SH_TAPS_BASE + 8):
        case.check(addr)
    cpl_base = case.setup_queue(0, irq_count=1)
    record_checks(case, 0, cpl_base, 4)
    case.checks.append({"type": "irq_count", "queue": 0, "base": cpl_base, "entries": 16, "count": 1})

    case.echo("encode a chain of five blocks")
    job = case.encode_job(profile, 0, 5, tag=0xE0C0DE01, skew=3)
    case.post(0, [job])
    case.settle()
    case.irq_wait(0, 1)
    case.irq_expect(0)
    case.check(jm.REG_IRQ_STATUS)
    case.check(jm.queue_reg(0, jm.Q_STATUS))
    case.check(jm.queue_reg(0, jm.Q_CPL_HEAD))

    case.echo("acknowledge the record")
    case.ack(0)
    case.irq_wait(0, 0, 200)
    case.check(jm.queue_reg(0, jm.Q_STATUS))

    case.echo("encode one block at the smallest alignment")
    job = case.encode_job(profile, 0, 1, tag=0xE0C0DE02, skew=31)
    case.post(0, [job])
    case.settle()
    case.irq_wait(0, 1)
    case.ack(0)
    case.irq_wait(0, 0, 200)
    case.check(jm.REG_STATUS)
    return 200_000


def case_decode_default(case):
    profile = default_profile()
    bring_up(case)
    case.load_profile(0, profile)
    cpl_base = case.setup_queue(0, irq_count=3)
    record_checks(case, 0, cpl_base, 4)
    case.checks.append({"type": "irq_count", "queue": 0, "base": cpl_base, "entries": 16, "count": 3})
    case.irq_allow(0, 0)

    case.echo("three decode jobs: fixed schedule, early termination, clean channel")
    jobs = [case.decode_job(profile, 0, 4, tag=0xDEC00001, ebn0=3.5, early=False, skew=0),
            case.decode_job(profile, 0, 4, tag=0xDEC00002, ebn0=3.5, early=True, skew=7),
            case.decode_job(profile, 0, 3, tag=0xDEC00003, ebn0=4.0, early=True, skew=13)]
    case.post(0, jobs[:2])
    case.settle()
    case.irq_expect(0)
    case.irq_allow(0, 1)
    case.post(0, jobs[2:])
    case.settle()
    case.irq_wait(0, 1)
    case.check(jm.queue_reg(0, jm.Q_STATUS))
    case.check(jm.REG_IRQ_STATUS)

    case.echo("acknowledge one record: two pending stay below the count")
    case.ack(0, 1)
    case.irq_wait(0, 0, 200)
    case.irq_expect(0)
    case.ack(0)
    case.check(jm.REG_STATUS)
    case.check(jm.REG_SLOT_BUSY)
    return 400_000


def case_two_queues(case):
    profile = default_profile()
    bring_up(case)
    case.load_profile(0, profile)

    case.echo("queues 0 and 2 low, queue 1 high; queue 1 interrupts by timeout")
    base0 = case.setup_queue(0, desc_log2=2, cpl_log2=3, irq_count=2)
    base1 = case.setup_queue(1, desc_log2=3, cpl_log2=3, high=True, irq_count=0, irq_timeout=600)
    base2 = case.setup_queue(2, desc_log2=2, cpl_log2=2, irq_count=1)
    base3 = case.setup_queue(3, desc_log2=2, cpl_log2=2, irq_count=0, irq=False)
    for q, base, log2 in ((0, base0, 3), (1, base1, 3), (2, base2, 2), (3, base3, 2)):
        record_checks(case, q, base, log2)
    case.checks.append({"type": "irq_timeout", "queue": 1, "base": base1, "entries": 8, "timeout": 600})

    case.echo("a job posted while the block is disabled is not fetched")
    case.write(jm.REG_CTRL, 0)
    blocker = case.encode_job(profile, 0, 40, tag=0x3A00)
    case.post(3, [blocker])
    case.wait(2000)
    case.check(jm.queue_reg(3, jm.Q_DESC_HEAD))
    case.check(jm.REG_STATUS)

    case.echo("enable the block and let the long encode job hold the encoder")
    case.write(jm.REG_CTRL, 1)
    case.poll(jm.REG_STATUS, STATUS_ENCODER_BUSY, STATUS_ENCODER_BUSY, 20000)

    # Encoder jobs of both classes are fetched while the encoder is held
    low = [case.encode_job(profile, 0, 6, tag=0x0A00 + i, skew=i) for i in range(2)]
    high = [case.encode_job(profile, 0, 6, tag=0x1A00 + i, skew=i + 5) for i in range(3)]
    late = case.decode_job(profile, 0, 2, tag=0x0D00, ebn0=3.5, skew=9)
    side = case.decode_job(profile, 0, 3, tag=0x2D00, ebn0=3.5, early=True, skew=11)
    case.post(0, low + [late])
    case.post(1, high)
    case.post(2, [side])
    case.checks.append({
        "type": "priority",
        "jobs": [{"queue": 0, "high": False, "addr": d.in_addr, "bytes": d.in_len} for d in low]
        + [{"queue": 1, "high": True, "addr": d.in_addr, "bytes": d.in_len} for d in high],
    })
    case.checks.append({
        "type": "not_blocked", "decode": {"addr": side.in_addr, "bytes": side.in_len},
        "encoder": [{"addr": d.out_addr, "bytes": d.out_len} for d in high],
    })
    case.settle()
    case.wait(700)
    case.model.expire_timers()
    for q in range(3):
        case.irq_expect(q)
        case.check(jm.queue_reg(q, jm.Q_CPL_HEAD))

    case.echo("acknowledge and wrap the rings")
    for q in range(3):
        case.ack(q)
    case.wait(50)
    for q in range(3):
        case.irq_expect(q)
    more0 = [case.encode_job(profile, 0, 2, tag=0x0B00 + i, skew=i) for i in range(3)]
    more2 = [case.decode_job(profile, 0, 2, tag=0x2E00 + i, ebn0=4.0, early=True, skew=i) for i in range(3)]
    case.post(0, more0)
    case.post(2, more2[:1])
    case.settle()
    case.ack(2)
    case.post(2, more2[1:])
    case.settle()
    case.wait(700)
    case.model.expire_timers()
    for q in range(3):
        case.irq_expect(q)
        case.check(jm.queue_reg(q, jm.Q_DESC_HEAD))
        case.check(jm.queue_reg(q, jm.Q_CPL_HEAD))
    return 600_000


def case_noiseless(case):
    profile = default_profile()
    bring_up(case)
    case.load_profile(0, profile)
    cpl_base = case.setup_queue(0, irq_count=2)
    record_checks(case, 0, cpl_base, 4)

    case.echo("noiseless chains decode unchanged, with and without early termination")
    payloads = [case.payload(profile, 4) for _ in range(2)]
    jobs = []
    for index, early in enumerate((True, False)):
        llr = case.noiseless_llr(profile, payloads[index])
        jobs.append(case.decode_job(profile, 0, 4, tag=0x0C1EA000 + index, early=early, llr=llr, skew=index))
    case.post(0, jobs)
    case.settle()

    # The model must agree with the source itself
    for expect, payload in zip(case.model.expects[-2:], payloads):
        decoded = b"".join(region.expected for region in expect.payload)
        assert decoded == np.packbits(payload, axis=-1, bitorder="little").tobytes(), "model changed a clean chain"
    first = case.model.expects[-2]
    assert all(int.from_bytes(r.expected, "little") >> 2 & 3 == jm.pkg.BLK_STOP_CRC for r in first.status)
    case.irq_wait(0, 1)
    case.ack(0)
    return 300_000


def mutate_profile(profile, code):
    """A profile whose commit fails with exactly this code."""
    p = profile
    perm = list(p.perm)
    if code == 1:
        return p.replace(k=5)
    if code == 2:
        return p.replace(m=0)
    if code == 3:
        return p.replace(j=5)
    if code == 4:
        return p.replace(msc=3)
    if code == 5:
        return p.replace(w=1)
    if code == 6:
        return p.replace(t_len=408, perm=tuple(range(408)))
    if code == 7:
        return p.replace(w=5, t_len=832)
    if code == 8:
        return p.replace(msc=2, t_len=32, crc_len=16)
    if code == 9:
        return p.replace(iv=0)
    if code == 10:
        return p.replace(ih=9, min_sweeps=1)
    if code == 11:
        return p.replace(min_sweeps=5)
    if code == 12:
        return p.replace(punct_period=33)
    if code == 13:
        return p.replace(t_len=32, crc_len=32)
    if code == 14:
        return p.replace(m=12)
    if code == 15:
        return p.replace(taps=((0, 3, 3, 12), (0, 2, 7, 13)))
    if code == 16:
        perm[37] = p.t_len + 5
        return p.replace(perm=tuple(perm))
    if code == 17:
        a = 16 * 3 + 2
        b = next(i for i in range(16 * 9, 16 * 10) if perm[i] % 16 != perm[a] % 16)
        perm[a], perm[b] = perm[b], perm[a]
        return p.replace(perm=tuple(perm))
    if code == 18:
        a = 16 * 20 + 4
        b = next(i for i in range(16 * 5, 16 * 6) if perm[i] % 16 == perm[a] % 16)
        perm[a] = perm[b]
        return p.replace(perm=tuple(perm))
    raise ValueError(code)


def case_commit_errors(case):
    profile = default_profile()
    bring_up(case)
    case.echo("commit the default profile to slots 0 and 1")
    case.load_profile(0, profile)
    case.write(jm.REG_COMMIT, 1)
    case.settle()
    case.check(jm.REG_COMMIT_STATUS)
    case.check(jm.REG_PROFILE_VALID)

    for code in range(1, 19):
        bad = mutate_profile(profile, code)
        case.echo(f"commit error {code}")
        for addr, value in jm.profile_writes(bad):
            case.write(addr, value)
        case.write(jm.REG_COMMIT, 1)
        case.settle()
        status = case.check(jm.REG_COMMIT_STATUS)
        assert status >> 8 & 0xFF == code, (code, status)
        case.check(jm.REG_PROFILE_VALID)

    case.echo("the rejected commits left slot 1 unchanged")
    cpl_base = case.setup_queue(0, irq_count=1)
    record_checks(case, 0, cpl_base, 4)
    job = case.decode_job(profile, 1, 2, tag=0x5107, ebn0=3.5, early=True)
    case.post(0, [job])
    case.settle()
    case.ack(0)

    case.echo("shadow lock while a long commit runs")
    long_profile = profile.replace(t_len=1024, w=4)
    for addr, value in jm.profile_writes(long_profile):
        case.write(addr, value)
    case.emit("AXIL_DELAY 0")
    case.write(jm.REG_COMMIT, 2)
    case.check(jm.REG_COMMIT_STATUS, jm.COMMIT_STATUS_BUSY | jm.COMMIT_STATUS_DONE)
    case.write(jm.REG_SH_CODE, 0x01020304)
    case.write(jm.REG_SH_PERM_DATA, 7)
    case.write(jm.REG_COMMIT, 3)
    case.settle()
    case.emit("AXIL_DELAY 2")
    case.check(jm.REG_COMMIT_STATUS)
    case.check(jm.REG_SH_CODE)
    case.check(jm.REG_SH_PERM_INDEX)
    case.check(jm.REG_PROFILE_VALID)

    case.echo("permutation window, strobes and unmapped addresses")
    case.write(jm.REG_SH_PERM_INDEX, 5)
    case.check(jm.REG_SH_PERM_DATA)
    case.check(jm.REG_SH_PERM_INDEX)
    case.write(jm.REG_SH_SCHED, 0xFFFFFFFF, strobe=0x2)
    case.check(jm.REG_SH_SCHED)
    for addr in (jm.REG_ID, jm.REG_CONFIG, jm.REG_PROFILE_VALID, jm.REG_COMMIT_STATUS, 0x001C, 0x0148, 0x0200,
                 jm.queue_reg(0, jm.Q_CPL_HEAD), jm.queue_reg(0, 0x1C), 0x1400, 0x2000):
        case.write(addr, 0x12345678)
    for addr in (jm.REG_COMMIT, 0x001C, 0x015C, 0x1400, jm.queue_reg(3, 0x48)):
        case.check(addr)

    case.echo("a job on the committed long profile")
    job = case.encode_job(long_profile, 2, 2, tag=0x5108)
    case.post(0, [job])
    case.settle()
    return 600_000


def case_job_errors(case):
    profile = default_profile()
    bring_up(case)
    case.load_profile(0, profile)
    sizes = jm.chain_sizes(profile, 3)

    case.echo("empty profile, short buffers and bad descriptors")
    cpl0 = case.setup_queue(0, irq_count=1)
    record_checks(case, 0, cpl0, 4)
    jobs = [
        case.decode_job(profile, 6, 3, tag=0xE1, outputs=False),
        case.decode_job(profile, 0, 3, tag=0xE2, outputs=False, out_len=sizes["decode_out"] - 1),
        case.decode_job(profile, 0, 3, tag=0xE3, outputs=False, status_len=4 * 3 - 1),
        case.encode_job(profile, 0, 3, tag=0xE4, outputs=False, in_len=sizes["encode_in"] - 1),
        case.encode_job(profile, 0, 3, tag=0xE5, outputs=False, out_len=sizes["encode_out"] - 1),
        jm.Descriptor(op=3, profile=0, chain_length=2, tag=0xE6),
        jm.Descriptor(op=jm.OP_DECODE, profile=0, chain_length=0, tag=0xE7),
        case.decode_job(profile, 0, 2, tag=0xE8, ebn0=4.0),
    ]
    case.post(0, jobs)
    case.settle()
    case.ack(0)

    case.echo("bus errors on a decode input, a status write and an encode input")
    cpl1 = case.setup_queue(1, irq_count=1)
    record_checks(case, 1, cpl1, 4)
    read_bad = case.decode_job(profile, 0, 5, tag=0xB1, ebn0=3.5)
    offsets = jm.transmission_offsets(profile, 5)
    lo = read_bad.in_addr + offsets[4] + 100
    case.emit(f"RDERR {lo:x} {lo + 8:x} 2")
    case.memory.add_read_error(lo, lo + 8)
    write_bad = case.decode_job(profile, 0, 4, tag=0xB2, ebn0=3.5)
    lo = write_bad.status_addr + 4 * 2
    case.emit(f"WRERR {lo:x} {lo + 4:x} 2")
    case.memory.add_write_error(lo, lo + 4)
    encode_bad = case.encode_job(profile, 0, 4, tag=0xB3)
    lo = encode_bad.in_addr + 2 * (profile.payload_bits // 8) + 5
    case.emit(f"RDERR {lo:x} {lo + 1:x} 3")
    case.memory.add_read_error(lo, lo + 1)
    after = case.decode_job(profile, 0, 2, tag=0xB4, ebn0=4.0, early=True)
    case.post(1, [read_bad, write_bad, encode_bad, after])
    case.settle()
    case.ack(1)

    case.echo("descriptor read error behind two jobs")
    cpl2 = case.setup_queue(2, desc_log2=3, irq_count=0)
    record_checks(case, 2, cpl2, 4)
    good = [case.decode_job(profile, 0, 2, tag=0xD1, ebn0=4.0), case.encode_job(profile, 0, 2, tag=0xD2)]
    case.post(2, good + [jm.Descriptor(op=jm.OP_ENCODE, profile=0, chain_length=1, tag=0xD3)], doorbell=False)
    lo = case.model.queues[2].desc_base + 2 * jm.DESC_BYTES + 16
    case.emit(f"RDERR {lo:x} {lo + 4:x} 2")
    case.memory.add_read_error(lo, lo + 4)
    case.write(jm.queue_reg(2, jm.Q_DESC_TAIL), case.tails[2])
    case.settle()
    case.irq_wait(2, 1)
    check_queue(case, 2, HALT_CHECKS)

    case.echo("failed completion write halts the queue and drops the records behind it")
    cpl3 = case.setup_queue(3, irq_count=1)
    lo = cpl3 + jm.CPL_BYTES
    case.emit(f"WRERR {lo:x} {lo + jm.CPL_BYTES:x} 2")
    case.memory.add_write_error(lo, lo + jm.CPL_BYTES)
    jobs = [case.decode_job(profile, 0, 1, tag=0xC1, ebn0=4.0), case.decode_job(profile, 0, 2, tag=0xC2, ebn0=4.0),
            case.decode_job(profile, 0, 3, tag=0xC3, ebn0=4.0)]
    case.post(3, jobs)
    case.settle()
    case.irq_wait(3, 1)
    check_queue(case, 3, HALT_CHECKS)

    case.echo("re-enable the halted queues with one write each and run one job each")
    case.emit("CLEAR_ERR")
    case.memory.clear_errors()
    for q in (2, 3):
        case.write(jm.queue_reg(q, jm.Q_CTRL), jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE)
        case.irq_wait(q, case.model.irq_level(q), 200)
        case.check(jm.queue_reg(q, jm.Q_CTRL))
        case.check(jm.queue_reg(q, jm.Q_STATUS))
        case.check(jm.queue_reg(q, jm.Q_DROPPED))
        case.ack(q)
        case.post(q, [case.encode_job(profile, 0, 1, tag=0xF0 + q)])
    case.settle()
    for q in (2, 3):
        case.check(jm.queue_reg(q, jm.Q_CPL_HEAD))
    return 800_000


def case_abort(case):
    profile = default_profile()
    bring_up(case)
    case.load_profile(0, profile)

    case.echo("six jobs, room for four records, then abort")
    cpl_base = case.setup_queue(0, desc_log2=3, cpl_log2=2, irq_count=0)
    record_checks(case, 0, cpl_base, 2)
    jobs = [case.decode_job(profile, 0, 3, tag=0xAB00 + i, ebn0=3.5, skew=i) for i in range(6)]
    case.post(0, jobs)
    case.poll(jm.queue_reg(0, jm.Q_DESC_HEAD), 4, 0xFFFF)
    case.wait(1500)

    # Each record of the abort waits at least the memory's shortest latency, so a
    # write that follows the abort at once finds the queue still aborting
    case.emit("AXIL_DELAY 0")
    case.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ABORT | jm.Q_CTRL_IRQ_ENABLE)
    assert case.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE) == jm.SLVERR
    case.emit("AXIL_DELAY 2")
    case.settle()
    case.irq_wait(0, 1)
    for offset in (jm.Q_CTRL, jm.Q_STATUS, jm.Q_DESC_HEAD, jm.Q_CPL_HEAD, jm.Q_ABORT_FIRST, jm.Q_ABORT_COUNT):
        case.check(jm.queue_reg(0, offset))

    case.echo("enable again and run a job from the next entry")
    case.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE)
    case.irq_wait(0, 0, 200)
    case.check(jm.queue_reg(0, jm.Q_STATUS))
    case.ack(0)
    case.post(0, [case.decode_job(profile, 0, 2, tag=0xAB10, ebn0=4.0, early=True)])
    case.settle()

    case.echo("abort fetched jobs that wait for the encoder behind a long job of queue 1")
    case.ack(0)
    case.setup_queue(1, irq_count=0)
    case.post(1, [case.encode_job(profile, 0, 80, tag=0xAB30)])
    case.wait(300)
    case.post(0, [case.encode_job(profile, 0, 2, tag=0xAB20), case.encode_job(profile, 0, 2, tag=0xAB21)])
    case.poll(jm.queue_reg(0, jm.Q_DESC_HEAD), case.tails[0], 0xFFFF)
    case.model.hold(0)
    abort_queue(case, 0, jm.Q_CTRL_ABORT | jm.Q_CTRL_IRQ_ENABLE)
    return 500_000


def case_reset_traffic(case):
    profile = default_profile()
    bring_up(case)
    case.load_profile(0, profile)
    cpl_base = case.setup_queue(0, irq_count=1)
    case.dont_care.append((cpl_base, 16 * jm.CPL_BYTES))
    jobs = [case.decode_job(profile, 0, 3, tag=0x3E00 + i, ebn0=3.5, skew=i) for i in range(3)]
    jobs.append(case.encode_job(profile, 0, 8, tag=0x3E10))
    for d in jobs:
        if d.op == jm.OP_DECODE:
            case.dont_care += [(d.out_addr, d.out_len), (d.status_addr, d.status_len)]
        else:
            case.dont_care.append((d.out_addr, d.out_len))
    case.post(0, jobs)

    case.echo("reset in mid traffic, then read ID in the first cycle")
    case.wait(2500)
    case.emit("RESET 10 1")
    case.model.reset()
    case.emit("CLEAR_ALLOW")
    for addr in (jm.REG_CTRL, jm.REG_STATUS, jm.REG_CORE_AWAKE, jm.REG_IRQ_STATUS, jm.REG_SLOT_BUSY,
                 jm.REG_PROFILE_VALID, jm.REG_COMMIT_STATUS, jm.REG_SH_CODE, jm.REG_SH_PERM_INDEX):
        case.check(addr)
    for offset in (jm.Q_CTRL, jm.Q_STATUS, jm.Q_DESC_BASE_LO, jm.Q_DESC_TAIL, jm.Q_DESC_HEAD, jm.Q_CPL_HEAD,
                   jm.Q_CPL_TAIL, jm.Q_DROPPED):
        case.check(jm.queue_reg(0, offset))

    case.echo("reset again, then write a register in the first cycle")
    case.emit(f"RESET 3 2 {jm.queue_reg(1, jm.Q_IRQ_COUNT):x} 2a")
    case.model.reset()
    case.model.write(jm.queue_reg(1, jm.Q_IRQ_COUNT), 0x2A)

    case.echo("run a job from the reset state")
    case.write(jm.REG_CTRL, 1)
    case.load_profile(0, profile)
    cpl_base = case.setup_queue(1, irq_count=1)
    record_checks(case, 1, cpl_base, 4)
    job = case.decode_job(profile, 0, 3, tag=0x3E20, ebn0=3.5, early=True)
    case.post(1, [job])
    case.settle()
    case.irq_wait(1, 1)
    return 400_000


def case_harq_punctured(case):
    """A punctured profile, a first transmission stored and a retransmission combined."""
    profile = default_profile(punct_period=4, punct_mask=(0b1011, 0b0111))
    bring_up(case)
    case.load_profile(0, default_profile())
    case.load_profile(1, profile)
    cpl_base = case.setup_queue(0, irq_count=1)
    record_checks(case, 0, cpl_base, 4)
    length = 3
    sizes = jm.chain_sizes(profile, length)
    payload = case.payload(profile, length)

    case.echo("first transmission: decode and store the received LLRs")
    first = case.decode_job(profile, 1, length, tag=0x4A01, ebn0=2.0, early=True, payload=payload)
    stored = store_harq(case, first, sizes, 9)
    case.post(0, [first])
    case.settle()
    case.ack(0)

    case.echo("retransmission: combine with the stored LLRs, beside a job of the default profile")
    second = case.decode_job(profile, 1, length, tag=0x4A02, ebn0=2.0, early=True, payload=payload, skew=5)
    store_harq(case, second, sizes, 17, combine_from=stored)
    beside = case.decode_job(default_profile(), 0, 3, tag=0x4A03, ebn0=3.5, skew=21)
    case.post(0, [second, beside])
    case.settle()
    case.ack(0)
    return 300_000


def disagreeing_llr(profile, chain_length, position=60, magnitude=20):
    """LLR bytes of the all-zero chain in which one weak bit per block has every upper check
    against it, so its upper and lower votes disagree."""
    layout = ChainLayout(profile, chain_length)
    systematic = np.full((chain_length, profile.t_len), magnitude, np.int16)
    parity = np.full((2, layout.columns, profile.geometry.n_par), magnitude, np.int16)
    stream, step = position % profile.k, position // profile.k
    assert position < profile.geometry.sub_start[1]
    for block in range(chain_length):
        systematic[block, position] = 2
        for tap in profile.taps[stream][:profile.j]:
            parity[0, block, step + tap] = -magnitude
    return layout.join(systematic, parity)[layout.kept].astype(np.int8)


def case_votes_no_change(case):
    """Disagreeing votes stop on the no-change rule; both rules are judged on the last sweep."""
    no_crc = default_profile(crc_len=0, min_sweeps=1)
    last_no_crc = default_profile(crc_len=0, min_sweeps=4)
    last_crc = default_profile(min_sweeps=4)
    bring_up(case)
    for slot, profile in enumerate((no_crc, last_no_crc, last_crc)):
        case.load_profile(slot, profile)
    cpl_base = case.setup_queue(0, irq_count=1)
    record_checks(case, 0, cpl_base, 4)

    case.echo("a weak bit per block whose component votes disagree, no CRC")
    length = 3
    llr = disagreeing_llr(no_crc, length)
    decoder_input = front_end(no_crc, length, llr)
    result = decode(no_crc, decoder_input.systematic, decoder_input.parity, early=True, dump=True)
    for target in range(length):
        calls = [r for r in result.records if r.target == target and r.column == target]
        assert all(r.x_hat[60] == 1 for r in calls if r.component == 0), "upper vote does not flip the weak bit"
        assert all(r.x_hat[60] == 0 for r in calls if r.component == 1), "lower vote flips the weak bit"
    assert (result.stop[0] == BLK_STOP_NO_CHANGE).all() and (result.sweeps[0] == 1).all()
    jobs = [case.decode_job(no_crc, 0, length, tag=0x2A00, early=True, llr=llr),
            case.decode_job(no_crc, 0, 4, tag=0x2A01, ebn0=3.0, early=True, skew=5)]

    case.echo("rules that fire on the last sweep: no change alone, and both at once")
    payloads = [case.payload(profile, 2) for profile in (last_no_crc, last_crc)]
    jobs += [case.decode_job(last_no_crc, 1, 2, tag=0x2A02, early=True, skew=9,
                             llr=case.noiseless_llr(last_no_crc, payloads[0])),
             case.decode_job(last_crc, 2, 2, tag=0x2A03, early=True, skew=13,
                             llr=case.noiseless_llr(last_crc, payloads[1])),
             case.decode_job(last_crc, 2, 4, tag=0x2A04, ebn0=2.6, early=True, skew=17)]
    case.post(0, jobs)
    case.settle()
    expects = case.model.expects[-len(jobs):]
    for expect, reason in zip(expects[2:4], (BLK_STOP_NO_CHANGE, BLK_STOP_CRC)):
        for region in expect.status:
            word = int.from_bytes(region.expected, "little")
            assert word >> 2 & 3 == reason and word >> 8 & 0xF == last_crc.ih, hex(word)
    case.irq_wait(0, 1)
    case.ack(0)
    return 300_000


def regrouped_permutation(profile, seed):
    """The profile's permutation with its aligned groups of 16 entries in another order."""
    groups = np.asarray(profile.perm).reshape(-1, 16)
    order = np.random.default_rng(seed).permutation(len(groups))
    return profile.replace(perm=tuple(int(entry) for entry in groups[order].reshape(-1)))


def case_commit_race(case):
    """A commit of a new permutation while jobs of its slot are being dispatched."""
    profile = default_profile()
    other = regrouped_permutation(profile, 23)
    assert not jm.validate(other) and other.perm != profile.perm
    bring_up(case)
    case.load_profile(0, profile)
    case.load_profile(1, profile)
    bases = [case.setup_queue(q, irq_count=0) for q in range(3)]
    for q, base in enumerate(bases):
        record_checks(case, q, base, 4)

    case.echo("load the new permutation into the shadow")
    for addr, value in jm.profile_writes(other):
        case.write(addr, value)

    case.echo("decode jobs on two queues and encode jobs on a third, then commit")
    decodes = [case.decode_job(profile, 0, 2, tag=0x5000 + i, ebn0=3.5, skew=i) for i in range(12)]
    later = [case.decode_job(profile, 1 if i % 5 == 2 else 0, 2, tag=0x5100 + i, ebn0=3.5, skew=i + 3)
             for i in range(10)]
    encodes = [case.encode_job(profile, 0, 3, tag=0x5200 + i, skew=i) for i in range(12)]
    case.post(0, decodes)
    case.post(2, encodes)
    case.post(1, later)
    case.wait(1200)
    case.emit("AXIL_DELAY 0")
    case.write(jm.REG_COMMIT, 0)
    case.model.race_commit()
    case.emit("AXIL_DELAY 2")
    case.settle()
    case.check(jm.REG_COMMIT_STATUS)
    case.checks.append({"type": "commit_race", "labels": ["old", "new"]})

    case.echo("a job after the commit runs with the new permutation")
    for q in range(3):
        case.ack(q)
    case.post(0, [case.encode_job(profile, 0, 2, tag=0x5300)])
    case.settle()
    return 600_000


def case_desc_error_inflight(case):
    """A descriptor read error while jobs of its own and another queue run."""
    profile = default_profile()
    bring_up(case)
    case.load_profile(0, profile)
    cpl0 = case.setup_queue(0, irq_count=0)
    cpl1 = case.setup_queue(1, irq_count=0)
    record_checks(case, 0, cpl0, 4)
    record_checks(case, 1, cpl1, 4)

    case.echo("jobs ahead of a descriptor whose second beat fails, and jobs behind it")
    sizes = jm.chain_sizes(profile, 2)
    victim = case.alloc(2048)
    ahead = [case.decode_job(profile, 0, 4, tag=0x7E00 + i, ebn0=3.5, skew=i) for i in range(3)]
    ahead.append(case.encode_job(profile, 0, 4, tag=0x7E03))
    source = case.alloc(sizes["decode_in"])
    case.load(source, case.rng.integers(-31, 32, sizes["decode_in"]).astype(np.int8).tobytes())
    failing = jm.Descriptor(op=jm.OP_DECODE, profile=0, chain_length=2, tag=0x7EEE, in_addr=source,
                            out_addr=victim, status_addr=victim + 1024, in_len=sizes["decode_in"],
                            out_len=sizes["decode_out"], status_len=sizes["decode_status"])
    behind = [case.decode_job(profile, 0, 2, tag=0x7E10, ebn0=4.0, outputs=False),
              case.encode_job(profile, 0, 2, tag=0x7E11, outputs=False)]
    others = [case.decode_job(profile, 0, 4, tag=0x7F00 + i, ebn0=3.5, skew=i + 7) for i in range(3)]
    case.post(0, ahead + [failing] + behind, doorbell=False)
    queue = case.model.queues[0]
    lo = queue.desc_base + len(ahead) * jm.DESC_BYTES + 0x30
    case.emit(f"RDERR {lo:x} {lo + 4:x} 2")
    case.memory.add_read_error(lo, lo + 4)
    case.write(jm.queue_reg(0, jm.Q_DESC_TAIL), case.tails[0])
    case.post(1, others)
    case.settle()
    case.irq_wait(0, 1)
    check_queue(case, 0, HALT_CHECKS)
    case.check(jm.queue_reg(1, jm.Q_STATUS))
    case.check(jm.queue_reg(1, jm.Q_CPL_HEAD))

    case.echo("enable the halted queue: the jobs behind the failed entry run")
    case.emit("CLEAR_ERR")
    case.memory.clear_errors()
    for descriptor in behind:
        case.allow(descriptor.out_addr, descriptor.out_len)
        if descriptor.op == jm.OP_DECODE:
            case.allow(descriptor.status_addr, descriptor.status_len)
    case.ack(0)
    case.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE)
    case.check(jm.queue_reg(0, jm.Q_STATUS))
    case.settle()
    case.check(jm.queue_reg(0, jm.Q_CPL_HEAD))
    return 400_000


def strong_llr(case, profile, payload, ebn0, tag, lowest=-128):
    """Channel bytes with a fifth of them pushed to the ends of the byte range."""
    bits = encode(profile, payload).bits
    llr = Channel(ebn0, ChainLayout(profile, len(payload)).rate).transmit(bits, f"{case.name}-{tag}")
    llr = llr.astype(np.int16)
    strong = case.rng.random(llr.size) < 0.2
    magnitude = case.rng.integers(100, 129, llr.size)
    llr[strong] = np.where(bits[strong] == 1, np.maximum(-magnitude[strong], lowest),
                           np.minimum(magnitude[strong], 127))
    return llr.astype(np.int8)


def harq_case(case, profile, length):
    bring_up(case)
    case.load_profile(0, profile)
    cpl_base = case.setup_queue(0, irq_count=1)
    record_checks(case, 0, cpl_base, 4)
    return jm.chain_sizes(profile, length), case.payload(profile, length)


def case_harq_saturation(case):
    """Sums of received and stored bytes saturate to -127..127 at both ends."""
    profile = default_profile(punct_period=4, punct_mask=(0b1011, 0b0111))
    length = 2
    sizes, payload = harq_case(case, profile, length)

    case.echo("combine with a stored buffer that holds -128 and 127")
    held = case.rng.integers(-128, 128, sizes["harq"]).astype(np.int8)
    held[::7], held[3::7] = -128, 127
    combine = case.decode_job(profile, 0, length, tag=0x6B02, early=True, skew=7,
                              llr=strong_llr(case, profile, payload, 2.0, 2))
    held_addr = case.alloc(sizes["harq"], 64, 11)
    case.load(held_addr, held.tobytes())
    store_harq(case, combine, sizes, 19, combine_from=held_addr)
    case.post(0, [combine])
    case.settle()
    combined = np.frombuffer(case.model.expects[-1].harq.expected, np.int8)
    assert -128 not in combined and (combined == -127).any() and (combined == 127).any()
    case.irq_wait(0, 1)
    case.ack(0)
    return 200_000


def case_harq_store_raw(case):
    """Without combining, the store writes the received bytes as they are, -128 included."""
    profile = default_profile(punct_period=4, punct_mask=(0b1011, 0b0111))
    length = 2
    sizes, payload = harq_case(case, profile, length)

    case.echo("store without combining a stream that holds -128")
    llr = strong_llr(case, profile, payload, 2.0, 1)
    store = case.decode_job(profile, 0, length, tag=0x6B01, early=True, llr=llr)
    store_harq(case, store, sizes, 3)
    case.post(0, [store])
    case.settle()
    assert (np.frombuffer(case.model.expects[-1].harq.expected, np.int8) == -128).any()
    case.irq_wait(0, 1)
    case.ack(0)
    return 200_000


def case_harq_retry(case):
    """A combining job fails on a bus error and is retried from the same stored values."""
    profile = default_profile(punct_period=4, punct_mask=(0b1011, 0b0111))
    length = 4
    sizes, payload = harq_case(case, profile, length)
    cpl_base = case.model.queues[0].cpl_base

    case.echo("first transmission: decode and store")
    first_llr = strong_llr(case, profile, payload, 1.5, 1, lowest=-127)
    first = case.decode_job(profile, 0, length, tag=0x6A01, early=True, llr=first_llr)
    stored = store_harq(case, first, sizes, 9)
    case.post(0, [first])
    case.settle()
    case.ack(0)

    case.echo("second transmission: combine, with a read error late in its input")
    case.emit("CLEAR_ALLOW")
    case.allow(cpl_base, 16 * jm.CPL_BYTES)
    second_llr = strong_llr(case, profile, payload, 1.5, 2)
    second = case.decode_job(profile, 0, length, tag=0x6A02, early=True, llr=second_llr, skew=5)
    store_harq(case, second, sizes, 17, combine_from=stored)
    lo = second.in_addr + jm.transmission_offsets(profile, length)[3] + 40
    case.emit(f"RDERR {lo:x} {lo + 1:x} 2")
    case.memory.add_read_error(lo, lo + 1)
    case.post(0, [second])
    case.settle()
    case.ack(0)
    assert case.model.expects[-1].record.code == jm.JOB_BUS_ERROR

    # The sums must reach past both ends of the byte range
    depunctured = ChainLayout(profile, length).depuncture(second_llr.astype(np.int16))
    held = np.frombuffer(case.memory.read(stored, sizes["harq"]), np.int8).astype(np.int16)
    sums = depunctured + held
    assert (sums < -127).any() and (sums > 127).any() and (second_llr == -128).any()

    case.echo("retry the same descriptor: the stored values are unchanged")
    case.emit("CLEAR_ERR")
    case.memory.clear_errors()
    second.tag = 0x6A03
    case.post(0, [second])
    case.settle()
    expect = case.model.expects[-1]
    assert expect.exact and expect.record.code == jm.JOB_OK
    assert -128 not in np.frombuffer(expect.harq.expected, np.int8)
    case.irq_wait(0, 1)
    case.ack(0)
    return 400_000


def case_random_init(case):
    """A short encode and decode from a random start state."""
    profile = default_profile()
    bring_up(case)
    case.load_profile(0, profile)
    cpl_base = case.setup_queue(0, irq_count=2)
    record_checks(case, 0, cpl_base, 4)
    jobs = [case.encode_job(profile, 0, 2, tag=0x7A00), case.decode_job(profile, 0, 2, tag=0x7A01, ebn0=3.5)]
    case.post(0, jobs)
    case.settle()
    case.irq_wait(0, 1)
    return 300_000


def slow_memory_start(case, profile):
    """Set the rate runs' memory (200-cycle latency, 30 % ready stalls, reordering), enable, load profile 0."""
    case.emit("LATENCY c8 c8")
    case.emit("STALL 1e")
    case.emit("REORDER 1")
    case.write(jm.REG_CTRL, 1)
    case.load_profile(0, profile, check=False)


def case_throughput(case, length=12, profile=None, tag_base=0x7000):
    """Eight cores, every slot busy, early termination off, slow memory."""
    profile = profile or default_profile()
    slow_memory_start(case, profile)
    slots = jm.NUM_SLOTS * case.model.num_cores
    per_queue = -(-slots // jm.NUM_QUEUES)
    jobs = {q: [] for q in range(jm.NUM_QUEUES)}
    for index in range(slots):
        q = index % jm.NUM_QUEUES
        jobs[q].append(case.decode_job(profile, 0, length, tag=tag_base + index, ebn0=3.5, early=False,
                                       skew=index % 32))
    for q in range(jm.NUM_QUEUES):
        case.setup_queue(q, desc_log2=3, cpl_log2=3, irq_count=per_queue)
    case.mark("start")
    for q in range(jm.NUM_QUEUES):
        case.post(q, jobs[q])
    case.poll(jm.REG_SLOT_BUSY, (1 << slots) - 1, (1 << slots) - 1, 20_000)
    case.settle(2_000_000)
    case.mark("done")
    case.checks.append({
        "type": "throughput", "t_len": profile.t_len, "payload_bits": profile.payload_bits, "clock_mhz": 425.0,
        "target_gbps": 2.0, "status": [{"addr": d.status_addr, "blocks": d.chain_length}
                                       for q in range(jm.NUM_QUEUES) for d in jobs[q]],
    })
    return 3_000_000


def case_power_waves(case, waves=(1, 3, 2, 5, 4)):
    """Light traffic in waves with idle gaps, reading which cores are awake."""
    profile = default_profile()
    bring_up(case)
    case.load_profile(0, profile)
    cpl_base = case.setup_queue(0, desc_log2=5, cpl_log2=5, irq=False)
    record_checks(case, 0, cpl_base, 5)
    cores = case.model.num_cores
    tag = 0x90E00000
    for wave, wanted in enumerate(waves):
        jobs = min(wanted, jm.NUM_SLOTS * cores)

        # Jobs fill the lowest free slots of awake cores, and a sleeping core wakes only
        # when every awake slot is taken, so a wave of n jobs wakes the lowest ceil(n/2)
        awake = (1 << -(-jobs // jm.NUM_SLOTS)) - 1
        case.echo(f"wave {wave}: {jobs} decode jobs from sleep, cores {awake:#x} expected awake")
        case.emit(f"R {jm.REG_CORE_AWAKE:x} 0 ffffffff 0")
        descriptors = []
        for _ in range(jobs):
            tag += 1
            descriptors.append(case.decode_job(profile, 0, 3, tag=tag, ebn0=3.5, early=False,
                                               skew=int(case.rng.integers(0, 32))))
        case.post(0, descriptors)
        case.poll(jm.REG_SLOT_BUSY, (1 << jobs) - 1, 0xFFFFFFFF)
        case.emit(f"R {jm.REG_CORE_AWAKE:x} {awake:x} ffffffff 0")
        case.settle()
        case.ack(0)

        # Every core sleeps 16 idle cycles after its last job
        case.wait(64)
        case.emit(f"R {jm.REG_CORE_AWAKE:x} 0 ffffffff 0")
        case.check(jm.REG_SLOT_BUSY)
    return 1_000_000


def zero_votes(case, tags):
    """Written positions whose vote sums to exactly zero, over the model's calls of these jobs."""
    zeros = 0
    for tag in tags:
        for profile, records in case.model.calls.get(tag, []):
            for record in records:
                result = run_call(profile, record.channel, record.apriori, record.known, record.parity)
                zero = (result.flags.vote == 0) & result.flags.written
                assert not np.any(result.flags.e_hat[zero]), f"job {tag:#x}: a vote of zero decided an error"
                zeros += int(zero.sum())
    return zeros


def side_profiles():
    """Profiles at the edges of the specification's limits, one per profile slot."""
    k1_taps, k1_m = build_taps(1, 4, seed=0)
    k3_taps, k3_m = build_taps(3, 4, seed=0)
    k4_taps, k4_m, _ = closest_taps(4, 6, seed=0)
    return [
        ("m_sc 2 at w 3", default_profile(msc=2, w=3, t_len=192, ih=3)),
        ("k 1", default_profile(k=1, m=k1_m, taps=k1_taps, t_len=256)),
        ("k 3, CRC-24", default_profile(k=3, m=k3_m, taps=k3_taps, crc_len=24)),
        ("k 4, J 6, CRC-32, I_V 2", default_profile(k=4, m=k4_m, j=6, taps=k4_taps, t_len=256, w=4, iv=2, ih=3,
                                                     crc_len=32, offset=2, scale=11)),
        ("T 1024 at w 4", default_profile(t_len=1024, w=4, ih=2, crc_len=32)),
        ("w 6 and I_H 8", default_profile(t_len=672, w=6, ih=8, min_sweeps=2, crc_len=24)),
        ("I_V 2 and I_H 8", default_profile(iv=2, ih=8, min_sweeps=3)),
        ("parity punctured to one in eight", default_profile(punct_period=8, punct_mask=(0x01, 0x11))),
    ]


def case_profiles(case):
    """Decode jobs on eight profiles at the limits, two profiles on each core at once."""
    profiles = side_profiles()
    bring_up(case)
    for slot, (label, profile) in enumerate(profiles):
        assert not jm.validate(profile), (label, jm.validate(profile))
        case.echo(f"profile slot {slot}: {label}")
        case.load_profile(slot, profile)
    cpl0 = case.setup_queue(0, desc_log2=4, cpl_log2=4, irq_count=0)
    record_checks(case, 0, cpl0, 4)

    # Jobs posted in pairs land on one core, a free slot of an awake core going first
    case.echo("decode jobs in pairs of different profiles")
    plan = [(0, 1, 3.5, False), (1, 3, 3.0, True), (0, 2, 4.0, True), (2, 3, 3.0, False),
            (3, 2, 4.0, False), (4, 2, 3.5, False), (5, 2, 3.0, True), (6, 3, 1.0, False),
            (7, 3, 6.0, True), (6, 2, 3.0, True)]
    decodes = [case.decode_job(profiles[slot][1], slot, length, tag=0x9D00 + index, ebn0=ebn0, early=early,
                               skew=(5 * index) % 32)
               for index, (slot, length, ebn0, early) in enumerate(plan)]
    case.post(0, decodes)
    case.settle()
    case.emit("MIXED_SLOTS 1")
    zeros = zero_votes(case, [d.tag for d in decodes])
    assert zeros > 0, "no vote sums to zero"
    case.echo(f"the model's calls hold {zeros} written positions whose votes sum to zero")
    return 1_500_000


def case_encode_profiles(case):
    """Encode jobs on the eight profiles at the limits, one at a time."""
    profiles = side_profiles()
    bring_up(case)
    for slot, (label, profile) in enumerate(profiles):
        case.load_profile(slot, profile)
    cpl_base = case.setup_queue(1, desc_log2=4, cpl_log2=4, irq_count=0)
    record_checks(case, 1, cpl_base, 4)
    for slot, (label, profile) in enumerate(profiles):
        for length in ((1, 2) if profile.msc == 2 else (2,)):
            case.echo(f"encode {length} blocks on profile slot {slot}: {label}")
            case.post(1, [case.encode_job(profile, slot, length, tag=0x9E00 + 16 * slot + length,
                                          skew=(3 * slot + length) % 32)])
            case.settle()
    return 1_000_000


def case_abort_window(case):
    """Abort two decode jobs in the middle of their chains, one on m_sc 2 at the smallest window."""
    short = default_profile(msc=2, w=3, t_len=192, ih=3)
    bring_up(case)
    case.load_profile(0, default_profile())
    case.load_profile(1, short)
    cpl_base = case.setup_queue(0, desc_log2=3, cpl_log2=3, irq_count=0)
    record_checks(case, 0, cpl_base, 3)
    jobs = [case.decode_job(short, 1, 8, tag=0xA800, ebn0=3.5, skew=3),
            case.decode_job(default_profile(), 0, 8, tag=0xA801, ebn0=3.5, skew=9),
            case.decode_job(short, 1, 2, tag=0xA802, ebn0=3.5, skew=12)]
    case.post(0, jobs)
    case.poll(jm.REG_SLOT_BUSY, 3, 3, 20_000)

    # A block of the short profile takes about 18 calls of 15 cycles, so the abort falls
    # while both windows hold target blocks not yet written
    case.echo("abort with both windows holding unfinished target blocks")
    case.wait(1800)
    abort_queue(case, 0, jm.Q_CTRL_ABORT | jm.Q_CTRL_IRQ_ENABLE)

    by_tag = {expect.record.tag: expect for expect in case.model.expects}
    case.checks.append({"type": "stop_in_window", "jobs": [
        {"tag": d.tag, "block_calls": list(by_tag[d.tag].block_calls)} for d in jobs[:2]]})

    case.echo("the slots take a job after the abort")
    case.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE)
    case.ack(0)
    case.post(0, [case.decode_job(short, 1, 2, tag=0xA810, ebn0=4.0, skew=1),
                  case.decode_job(default_profile(), 0, 2, tag=0xA811, ebn0=4.0, skew=2)])
    case.settle()
    return 500_000


def case_reset_activity(case):
    """Reset during an encode, during decode loads, during a completion write and during a
    commit, each followed by a register access in the first cycle after it."""
    profile = default_profile()
    long_profile = default_profile(t_len=1024, w=4)

    def start(q, jobs, label):
        case.echo(label)
        bring_up(case)
        case.load_profile(0, profile)
        cpl_base = case.setup_queue(q, irq_count=1)
        case.dont_care.append((cpl_base, 16 * jm.CPL_BYTES))
        for d in jobs:
            case.dont_care.append((d.out_addr, d.out_len))
            if d.op == jm.OP_DECODE:
                case.dont_care.append((d.status_addr, d.status_len))
        case.post(q, jobs)
        return cpl_base

    def after_reset(mode, q):
        if mode == 1:
            case.emit("RESET 6 1")
            case.model.reset()
        else:
            case.emit(f"RESET 6 2 {jm.queue_reg(q, jm.Q_IRQ_COUNT):x} 15")
            case.model.reset()
            case.model.write(jm.queue_reg(q, jm.Q_IRQ_COUNT), 0x15)
        case.emit("CLEAR_ALLOW")
        for addr in (jm.REG_CTRL, jm.REG_STATUS, jm.REG_CORE_AWAKE, jm.REG_SLOT_BUSY, jm.REG_PROFILE_VALID,
                     jm.REG_COMMIT_STATUS):
            case.check(addr)
        for offset in (jm.Q_CTRL, jm.Q_STATUS, jm.Q_DESC_HEAD, jm.Q_CPL_HEAD, jm.Q_IRQ_COUNT):
            case.check(jm.queue_reg(q, offset))

    # Encode in progress
    jobs = [case.encode_job(profile, 0, 30, tag=0xC500)]
    start(0, jobs, "reset while the encoder runs")
    case.poll(jm.REG_STATUS, STATUS_ENCODER_BUSY, STATUS_ENCODER_BUSY, 20_000)
    case.wait(300)
    after_reset(1, 0)

    # Decode input reads in flight
    jobs = [case.decode_job(profile, 0, 4, tag=0xC510 + i, ebn0=3.5, skew=i) for i in range(3)]
    start(1, jobs, "reset while decode loads are in flight")
    lo = jobs[1].in_addr
    case.emit(f"WAIT_AR {lo:x} {lo + jobs[1].in_len:x} 40000")
    after_reset(2, 1)

    # Completion record writes in flight
    jobs = [case.decode_job(profile, 0, 1, tag=0xC520 + i, ebn0=4.0, skew=i) for i in range(4)]
    cpl_base = start(2, jobs, "reset while a completion record is written")
    case.emit(f"WAIT_AW {cpl_base + jm.CPL_BYTES:x} {cpl_base + 16 * jm.CPL_BYTES:x} 200000")
    after_reset(1, 2)

    # Commit in progress
    case.echo("reset while a commit runs")
    bring_up(case)
    for addr, value in jm.profile_writes(long_profile):
        case.write(addr, value)
    case.emit("AXIL_DELAY 0")
    case.write(jm.REG_COMMIT, 4)
    case.check(jm.REG_COMMIT_STATUS, jm.COMMIT_STATUS_BUSY)
    after_reset(2, 3)
    case.emit("AXIL_DELAY 2")

    decode_after_reset(case, profile, 3, 0xC530, early=True)
    return 800_000


def wait_loaded(case, profile, jobs, timeout=200_000):
    """Wait for the read of each job's last transmission, then for its load to end."""
    for d in jobs:
        offsets = jm.transmission_offsets(profile, d.chain_length)
        lo = (d.in_addr + offsets[-2]) & ~31
        case.emit(f"WAIT_AR {lo:x} {d.in_addr + d.in_len:x} {timeout:x}")
    case.wait(1200)


def wait_first_read(case, d, timeout=60_000):
    case.emit(f"WAIT_AR {d.in_addr & ~31:x} {d.in_addr + 32:x} {timeout:x}")


def overlap_start(case, profile, old_queue, filler_queue, tag, new_profile=None, new_slot=0, new_length=3):
    """An old job on slot 0 of core 0 and a longer one on slot 1, then a next job once the
    old job's loads have ended, so that it joins slot 0 while the old job still runs."""
    old = case.decode_job(profile, 0, 6, tag=tag, ebn0=3.5, skew=1)
    filler = case.decode_job(profile, 0, 10, tag=tag + 1, ebn0=3.5, skew=2)
    case.post(old_queue, [old])
    case.poll(jm.REG_SLOT_BUSY, 1, 1, 20_000)
    case.wait(2000)
    case.post(filler_queue, [filler])
    case.poll(jm.REG_SLOT_BUSY, 3, 3, 20_000)
    wait_loaded(case, profile, [old])
    new = case.decode_job(new_profile or profile, new_slot, new_length, tag=tag + 2, ebn0=3.5, skew=3)
    return old, filler, new


def case_overlap_copy(case):
    """Next jobs copy their permutation while the last jobs of their slots still read theirs."""
    profile = default_profile()
    other = regrouped_permutation(profile, 29)

    # A new head for the old job's profile slot of the same store geometry: another
    # permutation, min-sum offset and scale, and CRC polynomial
    newer = regrouped_permutation(profile, 31).replace(offset=2, scale=10, crc_poly=0x8005)
    assert other.perm != profile.perm and newer.perm != profile.perm and not jm.validate(newer)
    bring_up(case)
    case.load_profile(0, profile)
    case.load_profile(1, other)
    bases = [case.setup_queue(q, irq_count=0) for q in range(3)]
    for q, base in enumerate(bases):
        record_checks(case, q, base, 4)

    case.echo("a next job of one block and another permutation joins slot 0, slow memory")
    old, filler, new = overlap_start(case, profile, 0, 1, 0x0C00, new_profile=other, new_slot=1, new_length=1)
    case.emit("LATENCY c8 c8")
    case.emit("STALL 3c")
    case.post(2, [new])
    case.settle()
    case.emit("LATENCY 14 78")
    case.emit("STALL f")
    overlaps = [new.tag]

    case.echo("a commit to the old job's profile slot, then a next job of that slot copies it")
    for q in range(3):
        case.ack(q)
    for addr, value in jm.profile_writes(newer):
        case.write(addr, value)
    old, filler, new = overlap_start(case, profile, 0, 1, 0x0C10)
    case.write(jm.REG_COMMIT, 0)
    case.model.race_commit()
    case.post(2, [new])
    case.settle()
    case.check(jm.REG_COMMIT_STATUS)
    overlaps.append(new.tag)
    labels = {old.tag: "old", filler.tag: "old", new.tag: "new"}
    case.checks.append({"type": "overlap", "label": "next job joins a running slot", "tags": overlaps,
                        "profiles": [{"index": i, "label": labels[e.record.tag]}
                                     for i, e in enumerate(case.model.expects) if e.record.tag in labels]})
    return 400_000


def case_overlap_stops(case):
    """Aborts, a bus error and a reset while a slot holds an old job and a next one."""
    profile = default_profile()
    bring_up(case)
    case.load_profile(0, profile)
    bases = [case.setup_queue(q, irq_count=0) for q in range(4)]
    for q, base in enumerate(bases):
        record_checks(case, q, base, 4)
    overlaps = []

    # Queues of the old job, the filler, the next job and the aborted job
    aborts = [("abort the old job while the next one loads", (0, 1, 2, 0), 0x0D00),
              ("abort the next job while the old one runs", (1, 2, 3, 3), 0x0D10)]
    for index, (text, (old_queue, filler_queue, new_queue, aborted_queue), tag) in enumerate(aborts):
        case.echo(text)
        if index:
            for q in range(4):
                case.ack(q)
        old, filler, new = overlap_start(case, profile, old_queue, filler_queue, tag)
        case.post(new_queue, [new])
        wait_first_read(case, new)
        abort_queue(case, aborted_queue)
        overlaps.append(new.tag)

    case.echo("a bus error on the next job's first read")
    for q in range(4):
        case.ack(q)
    old, filler, new = overlap_start(case, profile, 1, 2, 0x0D20)
    case.emit(f"RDERR {new.in_addr:x} {new.in_addr + 1:x} 2")
    case.memory.add_read_error(new.in_addr, new.in_addr + 1)
    case.post(1, [new])
    case.settle()
    assert case.model.expects[-1].record.code == jm.JOB_BUS_ERROR
    case.emit("CLEAR_ERR")
    case.memory.clear_errors()
    overlaps.append(new.tag)
    case.checks.append({"type": "overlap", "label": "next job joins a running slot", "tags": overlaps})
    return 600_000


def case_overlap_reset(case):
    """A reset while a slot holds an old job and a next one that loads."""
    profile = default_profile()
    bring_up(case)
    case.load_profile(0, profile)
    bases = [case.setup_queue(q, irq_count=0) for q in range(3)]
    case.echo("reset while the next job loads")
    old, filler, new = overlap_start(case, profile, 1, 2, 0x0D30)
    case.post(1, [new])
    for d in (old, filler, new):
        case.dont_care += [(d.out_addr, d.out_len), (d.status_addr, d.status_len)]
    for base in bases:
        case.dont_care.append((base, 16 * jm.CPL_BYTES))
    wait_first_read(case, new)
    case.mark("reset")
    case.emit("RESET 6 1")
    case.model.reset()
    case.emit("CLEAR_ALLOW")
    for addr in (jm.REG_CTRL, jm.REG_STATUS, jm.REG_SLOT_BUSY, jm.REG_PROFILE_VALID):
        case.check(addr)

    decode_after_reset(case, profile, 0, 0x0D40)
    case.checks.append({"type": "overlap", "label": "next job joins a running slot before the reset",
                        "tags": [new.tag], "reset_mark": "reset"})
    return 400_000


DISTINCT_INPUTS = 8


def turnover_jobs(case, profile, jobs_per_slot, length, tag_base, harq=False, queues=jm.NUM_QUEUES):
    """Decode jobs spread over the first queues, more of them than there are slots. A list of
    lengths gives the jobs their chain lengths in turn."""
    slots = jm.NUM_SLOTS * case.model.num_cores
    count = jobs_per_slot * slots
    per_queue = -(-count // queues)
    log2 = max(2, (per_queue - 1).bit_length())
    lengths = list(length) if isinstance(length, (list, tuple)) else [length]
    jobs = {q: [] for q in range(queues)}

    # Eight distinct inputs of each length take turns, so that the model decodes each once
    inputs = {}
    for chain_length in dict.fromkeys(lengths):
        sizes = jm.chain_sizes(profile, chain_length)
        inputs[chain_length] = []
        for index in range(DISTINCT_INPUTS):
            payload = case.payload(profile, chain_length)
            bits = encode(profile, payload).bits
            seed = f"{case.name}-input{index}" if len(lengths) == 1 else f"{case.name}-{chain_length}-input{index}"
            llr = Channel(3.5, ChainLayout(profile, chain_length).rate).transmit(bits, seed)
            held = case.rng.integers(-40, 41, sizes["harq"]).astype(np.int8).tobytes()
            inputs[chain_length].append((llr, held))
    for index in range(count):
        chain_length = lengths[index % len(lengths)]
        sizes = jm.chain_sizes(profile, chain_length)
        llr, held = inputs[chain_length][index % DISTINCT_INPUTS]
        descriptor = case.decode_job(profile, 0, chain_length, tag=tag_base + index, early=False, llr=llr,
                                     skew=index % 32)
        if harq:
            stored = case.alloc(sizes["harq"], 64, (index * 3) % 32)
            case.load(stored, held)
            store_harq(case, descriptor, sizes, (index * 5) % 32, combine_from=stored)
        jobs[index % queues].append(descriptor)
    for q in range(queues):
        case.setup_queue(q, desc_log2=log2, cpl_log2=log2, irq_count=0, irq=False)
    case.mark("start")
    for q in range(queues):
        case.post(q, jobs[q])
    case.settle(4_000_000)
    case.mark("done")
    return slots, [d for q in range(queues) for d in jobs[q]]


def turnover_run(case, label, jobs_per_slot, length, tag_base, queues=jm.NUM_QUEUES, harq=False,
                 dispatch_loss=False, target_gbps=2.0):
    """Decode jobs of the default profile on every slot against the slow memory, with the rate
    checks of the turnover interval. The dispatch loss is reported only where asked."""
    profile = default_profile()
    slow_memory_start(case, profile)
    slots, jobs = turnover_jobs(case, profile, jobs_per_slot, length, tag_base, harq=harq, queues=queues)
    check = {"type": "turnover", "label": label, "slots": slots, "jobs_per_slot": jobs_per_slot,
             "t_len": profile.t_len, "payload_bits": profile.payload_bits, "clock_mhz": 425.0,
             "target_gbps": target_gbps}
    if dispatch_loss:
        check["dispatch_loss"] = True
    check["status"] = [{"addr": d.status_addr, "blocks": d.chain_length, "tag": d.tag, "in_addr": d.in_addr,
                        "in_len": d.in_len} for d in jobs]
    case.checks.append(check)
    return 6_000_000


def case_turnover(case, jobs_per_slot=3, length=50):
    """Three jobs a slot of 50 blocks each, so that job ends and starts fall in the measured span."""
    return turnover_run(case, "throughput under job turnover", jobs_per_slot, length, 0x7100)


def case_turnover_short(case):
    """The turnover run with jobs of 12 blocks, four a slot, where job changes weigh most."""
    return turnover_run(case, "throughput under short-job turnover", 4, 12, 0x7600)


# Chain lengths of the staggered turnover run, taken in turn. Seven lengths against four
# queues and 16 slots give neighbouring slots and consecutive jobs of a queue different
# lengths, so that slots free at different times and short jobs finish behind long ones.
STAGGERED_LENGTHS = (50, 8, 36, 22, 43, 15, 29)


def case_turnover_staggered(case, jobs_per_slot=3):
    """The turnover run with chains of seven lengths in turn, so that a next job can be bound to a
    slot with windows to go while another slot frees sooner."""
    return turnover_run(case, "throughput under staggered turnover", jobs_per_slot, STAGGERED_LENGTHS, 0x7800,
                        dispatch_loss=True)


def case_turnover_staggered_one_queue(case, jobs_per_slot=3):
    """The staggered turnover run with every job on queue 0, where short jobs end behind long
    ones and their records are written ahead of the head."""
    return turnover_run(case, "throughput under staggered one-queue turnover", jobs_per_slot, STAGGERED_LENGTHS,
                        0x7E00, queues=1, dispatch_loss=True)


def case_turnover_one_queue(case, jobs_per_slot=2, length=50):
    """The turnover run with every job on queue 0, which may hold 20 of the 32 completion buffer
    entries, so that at most four slots hold a next job at once."""
    return turnover_run(case, "throughput under one-queue turnover", jobs_per_slot, length, 0x7A00, queues=1,
                        dispatch_loss=True)


def case_turnover_short_one_queue(case, jobs_per_slot=3, length=12):
    """The one-queue turnover run with jobs of 12 blocks."""
    return turnover_run(case, "throughput under one-queue short-job turnover", jobs_per_slot, length, 0x7C00,
                        queues=1, dispatch_loss=True)


def case_harq_throughput(case, jobs_per_slot=2, length=24):
    """The turnover run with HARQ combining and storing on every job, reported without a target."""
    return turnover_run(case, "HARQ throughput", jobs_per_slot, length, 0x7400, harq=True, target_gbps=None)


# ---------------------------------------------------------------------------
# Early termination
# ---------------------------------------------------------------------------

# The profile that meets the early-termination target, and the operating point of
# its study: the fixed schedule's BER 1e-3 point plus 0.5 dB
ET_CHOSEN = {"change_window": 1, "crc_next": 1, "first_reverse": 1, "min_sweeps": 1}
ET_CHOSEN_SCHED = 0x0C017141
ET_OPERATING_EBN0 = 3.741


def sched_of(profile):
    return dict(jm.profile_writes(profile))[jm.REG_SH_SCHED]


def record_decodes(case, jobs):
    """Have the harness record the outputs of finished decode jobs, for a report block by block.

    jobs holds (descriptor, stimulus text) pairs. Returns the check entries in the same order.
    """
    by_tag = {expect.record.tag: expect for expect in case.model.expects}
    entries = []
    for descriptor, stimulus in jobs:
        expect = by_tag[descriptor.tag]
        assert expect.exact and expect.record.code == jm.JOB_OK, f"job {descriptor.tag:#x} is not a plain decode"
        label = f"decode{descriptor.tag:x}"
        payload = b"".join(region.expected for region in expect.payload)
        status = [int.from_bytes(region.expected, "little") for region in expect.status]
        case.emit(f"DUMP_MEM {descriptor.out_addr:x} {len(payload):x} {label}")
        case.emit(f"DUMP_MEM {descriptor.status_addr:x} {4 * len(status):x} {label}")
        case.emit(f"DUMP_MEM {expect.record_addr:x} {jm.CPL_BYTES:x} {label}")
        entries.append({
            "name": f"queue {expect.queue} entry {expect.ring_idx} tag {descriptor.tag:#x}",
            "stimulus": stimulus, "dump": label, "record_addr": expect.record_addr,
            "record": expect.record.to_bytes().hex(), "out_addr": descriptor.out_addr,
            "block_bytes": len(expect.payload[0].expected), "payload": payload.hex(),
            "status_addr": descriptor.status_addr, "status": status,
        })
    return entries


def slots_busy(case, jobs):
    """Wait until the lowest job slots hold jobs at once, both slots of core 0 among them."""
    busy = (1 << min(jobs, jm.NUM_SLOTS * case.model.num_cores)) - 1
    case.poll(jm.REG_SLOT_BUSY, busy, busy, 20_000)


def case_et_operating_point(case):
    """Chains at the study's operating point with the chosen profile, both slots of each core busy."""
    profile = default_profile(**ET_CHOSEN)
    assert sched_of(profile) == ET_CHOSEN_SCHED
    bring_up(case)
    case.echo(f"commit the chosen early-termination profile, SH_SCHED {ET_CHOSEN_SCHED:#010x}")
    case.load_profile(0, profile)
    case.check(jm.REG_SH_SCHED)
    bases = [case.setup_queue(q, irq_count=0, irq=False) for q in range(2)]
    for q, base in enumerate(bases):
        record_checks(case, q, base, 4)

    lengths = (24, 20, 24, 22, 20, 23)
    case.echo(f"{len(lengths)} chains of 20 to 24 blocks at {ET_OPERATING_EBN0} dB with early termination, "
              "on two queues")
    jobs = []
    for index, length in enumerate(lengths):
        tag = 0xE7A00000 + index
        descriptor = case.decode_job(profile, 0, length, tag=tag, ebn0=ET_OPERATING_EBN0, early=True,
                                     skew=(5 * index) % 32)
        stimulus = (f"L {length}, SH_SCHED {ET_CHOSEN_SCHED:#010x}, early termination on, "
                    f"{ET_OPERATING_EBN0} dB, noise seed {case.name}-{tag}")
        jobs.append((index % 2, descriptor, stimulus))
    for q in range(2):
        case.post(q, [descriptor for queue, descriptor, _ in jobs if queue == q])
    slots_busy(case, len(jobs))
    case.settle(2_000_000)
    entries = record_decodes(case, [(descriptor, stimulus) for _, descriptor, stimulus in jobs])
    case.checks.append({"type": "decode_outcome", "jobs": entries})

    # Every stop reason, CRC result and a range of sweep counts must occur
    words = [word for entry in entries for word in entry["status"]]
    fields = [jm.pkg.status_fields(word) for word in words]
    assert {f["stop"] for f in fields} == {0, 1, 2}, "the chains miss a stop reason"
    assert {f["crc"] for f in fields} == {1, 2}, "the chains miss a CRC result"
    assert {f["sweeps"] for f in fields} == {1, 2, 3, 4}, "the chains miss a sweep count"
    stops = [sum(1 for f in fields if f["stop"] == reason) for reason in (0, 1, 2)]
    case.echo(f"model: of {len(words)} windows {stops[0]} ran every sweep, {stops[1]} stopped on the CRC "
              f"and {stops[2]} on no change")
    return 3_000_000


def case_et_msc2(case):
    """Two coupling steps in the narrowest window, all three early-termination bits set."""
    profile = default_profile(msc=2, w=3, **ET_CHOSEN)
    assert not jm.validate(profile)
    bring_up(case)
    case.echo(f"commit m_sc 2, w 3, SH_SCHED {sched_of(profile):#010x}")
    case.load_profile(0, profile)
    case.check(jm.REG_SH_CODE)
    case.check(jm.REG_SH_SCHED)
    cpl_base = case.setup_queue(0, irq_count=0, irq=False)
    record_checks(case, 0, cpl_base, 4)

    ebn0 = 4.0
    case.echo(f"two chains of 8 blocks at {ebn0} dB, both slots of one core")
    jobs = []
    for index in range(2):
        tag = 0xE7B00000 + index
        descriptor = case.decode_job(profile, 0, 8, tag=tag, ebn0=ebn0, early=True, skew=9 * index)
        jobs.append((descriptor, f"m_sc 2, w 3, L 8, SH_SCHED {sched_of(profile):#010x}, early termination on, "
                                 f"{ebn0} dB, noise seed {case.name}-{tag}"))
    case.post(0, [descriptor for descriptor, _ in jobs])
    slots_busy(case, len(jobs))
    case.settle()
    entries = record_decodes(case, jobs)
    case.checks.append({"type": "decode_outcome", "jobs": entries})
    fields = [jm.pkg.status_fields(word) for entry in entries for word in entry["status"]]
    assert {f["stop"] for f in fields} == {0, 1, 2}, "the chains miss a stop reason"
    assert len({f["sweeps"] for f in fields}) >= 3, "the chains miss sweep counts"
    return 600_000


def case_et_off_reverse(case):
    """With early termination off, the first-sweep-reverse bit changes nothing."""
    forward = default_profile()
    chosen = default_profile(**ET_CHOSEN)
    reverse_only = default_profile(first_reverse=1)
    profiles = (forward, chosen, reverse_only)
    bring_up(case)
    for slot, profile in enumerate(profiles):
        case.echo(f"slot {slot}: SH_SCHED {sched_of(profile):#010x}")
        case.load_profile(slot, profile)
        case.check(jm.REG_SH_SCHED)
    cpl_base = case.setup_queue(0, irq_count=0, irq=False)
    record_checks(case, 0, cpl_base, 4)

    length, ebn0 = 6, 3.0
    payload = case.payload(forward, length)
    codeword = encode(forward, payload)
    llr = Channel(ebn0, codeword.layout.rate).transmit(codeword.bits, f"{case.name}-chain")

    # The chain must tell the two directions apart: a reverse first sweep in every
    # window, run to the last sweep, leaves other payload bits
    decoder_input = front_end(forward, length, np.asarray(llr, np.int8))
    forward_result = decode(forward, decoder_input.systematic, decoder_input.parity)
    reverse_result = Decoder(reverse_only, length, rule=StopRule(min_sweeps=reverse_only.ih + 1, change_scope=None)) \
        .decode(decoder_input.systematic, decoder_input.parity, early=True)
    assert (forward_result.payload != reverse_result.payload).any(), "the chain decodes alike in both directions"

    case.echo(f"one chain of {length} blocks at {ebn0} dB on each slot, early termination off")
    jobs = []
    for slot, profile in enumerate(profiles):
        tag = 0xE7C00000 + slot
        descriptor = case.decode_job(profile, slot, length, tag=tag, early=False, llr=llr, skew=11 * slot)
        jobs.append((descriptor, f"L {length}, SH_SCHED {sched_of(profile):#010x}, early termination off, "
                                 f"{ebn0} dB, noise seed {case.name}-chain"))
    case.post(0, [descriptor for descriptor, _ in jobs])
    slots_busy(case, 2)
    case.settle()
    entries = record_decodes(case, jobs)

    # The model must follow the same rule, so that its outcomes agree
    agree = all(entry["payload"] == entries[0]["payload"] and entry["status"] == entries[0]["status"]
                for entry in entries[1:])
    case.checks.append({"type": "decode_outcome", "jobs": entries, "same": [[0, 1], [0, 2]],
                        "model": {"ok": agree, "detail": "the model decodes the three profiles alike" if agree else
                                  "the model applies first sweep reverse with early termination off"}})
    return 400_000


class VerdictDecoder(Decoder):
    """The model's decoder, noting after which call each verdict falls and what it read."""

    def decode(self, systematic, parity, early=False, dump=False):
        self.call_verdicts = []
        return super().decode(systematic, parity, early=early, dump=True)

    def _verdict(self, rows, target, sweep, changed, next_present, next_received):
        reason = super()._verdict(rows, target, sweep, changed, next_present, next_received)
        both = bool(self.profile.crc_next and next_present and self._crc_pass(rows, target)[0])
        self.call_verdicts.append([len(self.records) - 1, target, sweep, int(both), int(reason[0])])
        return reason


def et_verdicts(profile, length, llr, calls):
    """Verdicts of one chain in call order: last call of the sweep, target, sweep, whether
    the CRC of block t+1 was read, and the stop reason."""
    decoder_input = front_end(profile, length, np.asarray(llr, np.int8))
    decoder = VerdictDecoder(profile, length)
    result = decoder.decode(decoder_input.systematic, decoder_input.parity, early=True)
    assert int(result.calls.sum()) == calls, "the verdict run does not repeat the model's calls"
    return decoder.call_verdicts


def case_et_throughput(case, jobs_per_slot=2, length=50):
    """Every slot decodes 50-block chains at the operating point with the chosen profile, on the
    memory of the throughput cases. The run records every engine call for the busy and verdict
    figures."""
    profile = default_profile(**ET_CHOSEN)
    assert sched_of(profile) == ET_CHOSEN_SCHED and profile.k == 2
    case.emit("LATENCY c8 c8")
    case.emit("STALL 1e")
    case.emit("REORDER 1")
    case.emit("ENGINE_LOG 1")
    case.write(jm.REG_CTRL, 1)
    case.load_profile(0, profile, check=False)

    slots = jm.NUM_SLOTS * case.model.num_cores
    count = jobs_per_slot * slots
    per_queue = -(-count // jm.NUM_QUEUES)
    log2 = max(2, (per_queue - 1).bit_length())
    jobs = {q: [] for q in range(jm.NUM_QUEUES)}
    inputs = {}
    for index in range(count):
        tag = 0xE7D00000 + index
        payload = case.payload(profile, length)
        codeword = encode(profile, payload)
        llr = Channel(ET_OPERATING_EBN0, codeword.layout.rate).transmit(codeword.bits, f"{case.name}-{tag}")
        descriptor = case.decode_job(profile, 0, length, tag=tag, early=True, llr=llr, skew=index % 32)
        stimulus = (f"L {length}, SH_SCHED {ET_CHOSEN_SCHED:#010x}, early termination on, "
                    f"{ET_OPERATING_EBN0} dB, noise seed {case.name}-{tag}")
        jobs[index % jm.NUM_QUEUES].append((descriptor, stimulus))
        inputs[tag] = llr
    for q in range(jm.NUM_QUEUES):
        case.setup_queue(q, desc_log2=log2, cpl_log2=log2, irq_count=0, irq=False)
    case.echo(f"{count} chains of {length} blocks at {ET_OPERATING_EBN0} dB with early termination on "
              f"{slots} slots, 200-cycle latency, 30 % ready stalls")
    case.mark("start")
    for q in range(jm.NUM_QUEUES):
        case.post(q, [descriptor for descriptor, _ in jobs[q]])
    case.settle(4_000_000)
    case.mark("done")
    posted = [job for q in range(jm.NUM_QUEUES) for job in jobs[q]]
    entries = record_decodes(case, posted)
    case.checks.append({"type": "decode_outcome", "jobs": entries})

    # Verdicts of every chain, for the engine's idle time around them
    verdicts, job_calls = {}, {}
    for descriptor, _ in posted:
        key = f"{descriptor.tag:08x}"
        job_calls[key] = len(case.model.calls[descriptor.tag][0][1])
        verdicts[key] = et_verdicts(profile, length, inputs[descriptor.tag], job_calls[key])
    words = [word for entry in entries for word in entry["status"]]
    model_calls = sum(jm.pkg.status_fields(word)["calls"] for word in words)
    case.echo(f"model: {model_calls} calls for {len(words)} blocks, {model_calls / len(words):.2f} a block")
    case.checks.append({
        "type": "et_throughput", "label": "early-termination throughput", "slots": slots,
        "jobs_per_slot": jobs_per_slot, "t_len": profile.t_len, "payload_bits": profile.payload_bits,
        "clock_mhz": 425.0, "groups": profile.t_len // 16, "stream_cycles": -(-profile.geometry.n_par // 8),
        "calls_full": 2 * profile.w * profile.iv * profile.ih, "study_calls": 12.53, "study_blocks": 96_000,
        "status": [{"addr": d.status_addr, "blocks": d.chain_length, "tag": d.tag, "in_addr": d.in_addr,
                    "in_len": d.in_len} for d, _ in posted],
        "calls": job_calls, "verdicts": verdicts,
    })
    return 6_000_000


WINDOW_HOLD_CYCLES = 600


def output_checks(case, descriptors):
    """Check entries for held output writes and for writes that land once each."""
    held, once = [], []
    for descriptor in descriptors:
        profile = case.model.profiles[descriptor.profile]
        block_bytes = profile.payload_bits // 8
        held.append({"tag": descriptor.tag, "out_addr": descriptor.out_addr, "block_bytes": block_bytes,
                     "blocks": descriptor.chain_length})
        once.append({"tag": descriptor.tag, "out_addr": descriptor.out_addr,
                     "out_bytes": block_bytes * descriptor.chain_length, "status_addr": descriptor.status_addr,
                     "status_bytes": 4 * descriptor.chain_length})
    return held, once


def case_window_start_stall(case):
    """Write ready held low from every window start, so that each block drains while the next window runs."""
    fixed = default_profile()
    chosen = default_profile(**ET_CHOSEN)
    bring_up(case)
    case.load_profile(0, fixed)
    case.load_profile(1, chosen)
    bases = [case.setup_queue(q, irq_count=0, irq=False) for q in range(2)]
    for q, base in enumerate(bases):
        record_checks(case, q, base, 4)

    # Queue 0 holds the chains without early termination and queue 1 those with it, so
    # that round robin puts one of each on both slots of cores 0 and 1
    plan = [(0, fixed, 0, 5, 3.5, False), (1, chosen, 1, 6, ET_OPERATING_EBN0, True),
            (0, fixed, 0, 4, 3.0, False), (1, chosen, 1, 6, 3.3, True)]
    jobs = []
    for index, (q, profile, slot, length, ebn0, early) in enumerate(plan):
        tag = 0xE8D00000 + index
        descriptor = case.decode_job(profile, slot, length, tag=tag, ebn0=ebn0, early=early, skew=(7 * index) % 32)
        jobs.append((q, descriptor, f"L {length}, SH_SCHED {sched_of(profile):#010x}, early termination "
                                    f"{'on' if early else 'off'}, {ebn0} dB, noise seed {case.name}-{tag}, write "
                                    f"ready low for {WINDOW_HOLD_CYCLES} cycles from every window start"))
    case.echo(f"four chains, write ready held low for {WINDOW_HOLD_CYCLES} cycles from every window start")
    case.emit(f"WINDOW_HOLD {WINDOW_HOLD_CYCLES:x}")
    for q in range(2):
        case.post(q, [descriptor for queue, descriptor, _ in jobs if queue == q])
    slots_busy(case, len(jobs))
    case.settle(2_000_000)
    case.emit("WINDOW_HOLD 0")
    entries = record_decodes(case, [(descriptor, stimulus) for _, descriptor, stimulus in jobs])
    held, once = output_checks(case, [descriptor for _, descriptor, _ in jobs])
    case.checks += [{"type": "decode_outcome", "jobs": entries}, {"type": "window_hold", "jobs": held},
                    {"type": "writes_once", "jobs": once}]

    # The chains with early termination must hold windows that stop early and windows that run every sweep
    fields = [jm.pkg.status_fields(word) for entry in entries[1::2] for word in entry["status"]]
    assert {f["stop"] for f in fields} >= {0, 1}, "the chains with early termination miss a stop reason"
    return 2_000_000


VERDICT_ABORT_DELAYS = (0, 8, 16, 24, 32, 40, 48, 56)
VERDICT_KINDS = ("continuing", "stopping", "last sweep")


def sweep_ends(records):
    """Calls of the job at the end of each sweep."""
    return [index + 1 for index, record in enumerate(records)
            if index + 1 == len(records) or (records[index + 1].target, records[index + 1].sweep)
            != (record.target, record.sweep)]


def verdict_cycles(profile, verdict):
    """Cycles of a verdict's CRC passes, T/16 + 3 for each block it reads, as the design guide gives them."""
    return (profile.t_len // 16 + 3) * (2 if verdict.next_checked else 1)


def verdict_chains(case, profile, length, ebn0, wanted):
    """Chains whose verdicts include each wanted kind, found among chains drawn in order.

    A kind is the first verdict that reads block t+1, in a window before the last, and
    that lets the window go on, stops it, or follows its last sweep.
    """
    found = {}
    for index in range(40):
        payload = case.payload(profile, length)
        codeword = encode(profile, payload)
        seed = f"{case.name}-chain{index}"
        llr = np.asarray(Channel(ebn0, codeword.layout.rate).transmit(codeword.bits, seed), np.int8)
        decoder_input = front_end(profile, length, llr)
        result = decode(profile, decoder_input.systematic, decoder_input.parity, early=True, dump=True)
        for verdict in result.verdicts:
            if not verdict.next_checked:
                continue
            kind = "stopping" if verdict.stop else "last sweep" if verdict.sweep == profile.ih else "continuing"
            if kind in wanted and kind not in found:
                found[kind] = (llr, seed, result, verdict)
        if len(found) == len(wanted):
            return found
    raise ValueError(f"no chain has a verdict of each kind {wanted}")


def case_et_verdict_abort(case):
    """Queue aborts written across verdicts that read two blocks, with the chosen profile."""
    profile = default_profile(**ET_CHOSEN)
    length, ebn0 = 3, 4.0
    bring_up(case)
    case.load_profile(0, profile)
    cpl_base = case.setup_queue(0, desc_log2=3, cpl_log2=3, irq_count=0, irq=False)
    record_checks(case, 0, cpl_base, 3)

    chains = verdict_chains(case, profile, length, ebn0, VERDICT_KINDS)
    companion_llr = chains["stopping"][0]
    aborted = []
    round_index = 0
    for kind in VERDICT_KINDS:
        llr, seed, result, verdict = chains[kind]
        for delay in VERDICT_ABORT_DELAYS:
            case.echo(f"abort {delay} cycles after the last call of sweep {verdict.sweep} of block {verdict.target}, "
                      f"a {kind} verdict")
            timed = case.decode_job(profile, 0, length, tag=0xE8E00000 + round_index, early=True, llr=llr,
                                    skew=round_index % 32)
            beside = case.decode_job(profile, 0, length, tag=0xE8F00000 + round_index, early=True,
                                     llr=companion_llr, skew=(round_index * 3 + 7) % 32)
            case.post(0, [timed, beside])
            case.emit("AXIL_DELAY 0")
            case.emit(f"WAIT_CALLS {timed.tag:x} {verdict.calls:x} 186a0")
            if delay:
                case.wait(delay)
            case.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ABORT)
            case.emit("AXIL_DELAY 2")
            case.settle()
            check_queue(case, 0)
            case.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ENABLE)
            case.ack(0)
            stimulus = (f"L {length}, SH_SCHED {sched_of(profile):#010x}, early termination on, {ebn0} dB, noise "
                        f"seed {seed}, abort written {delay} cycles after call {verdict.calls} ended, the last of "
                        f"sweep {verdict.sweep} of block {verdict.target}")
            aborted.append((timed, result, stimulus, {"kind": kind, "calls": verdict.calls, "delay": delay}))
            aborted.append((beside, chains["stopping"][2], f"beside job {timed.tag:#x} on the other slot", None))
            round_index += 1

    by_tag = {expect.record.tag: (index, expect) for index, expect in enumerate(case.model.expects)}
    jobs = []
    for descriptor, result, stimulus, timed in aborted:
        index, expect = by_tag[descriptor.tag]
        assert not expect.exact, f"job {descriptor.tag:#x} has an exact outcome"
        jobs.append({"tag": descriptor.tag, "index": index, "record_addr": expect.record_addr,
                     "block_calls": expect.block_calls, "block_crc_pass": expect.block_crc_pass,
                     "sweep_ends": sweep_ends(result.records), "mem_whole": expect.record.mem_accesses,
                     "verdict_cycles": {str(v.calls): verdict_cycles(profile, v) for v in result.verdicts},
                     "timed": timed, "stimulus": stimulus})
    case.checks.append({"type": "verdict_abort", "jobs": jobs})
    return 3_000_000


# ---------------------------------------------------------------------------
# Limits and stops that the cases above do not reach
# ---------------------------------------------------------------------------

# Keep masks of a 32-step puncture pattern that no shorter period repeats
PUNCT32_MASKS = (0xB5E37D6F, 0x7ADBE5B6)


def corner_profiles():
    """Profiles at the limits that side_profiles leaves out, one per profile slot."""
    small_taps, small_m = build_taps(1, 4, m_max=7, seed=0)
    return [
        ("k 1, m 7, T 32, I_V 4, I_H 1, puncture period 32",
         default_profile(k=1, m=small_m, taps=small_taps, t_len=32, w=3, iv=4, ih=1, min_sweeps=1,
                         punct_period=32, punct_mask=PUNCT32_MASKS)),
        ("T 64, I_H 8", default_profile(t_len=64, ih=8, min_sweeps=1)),
        ("extrinsic scale 0", default_profile(scale=0)),
    ]


def case_profile_corners(case):
    """Decode jobs on a profile of m 7 and T 32 with one sweep, on one with eight sweeps,
    and on one whose extrinsic scale is 0."""
    profiles = corner_profiles()
    small = profiles[0][1]
    assert small.m <= 7 and small.t_len == 16 * (small.msc + 1)
    bring_up(case)
    for slot, (label, profile) in enumerate(profiles):
        assert not jm.validate(profile), (label, jm.validate(profile))
        case.echo(f"profile slot {slot}: {label}")
        case.load_profile(slot, profile)
        for addr in (jm.REG_SH_CODE, jm.REG_SH_BLOCK, jm.REG_SH_SCHED, jm.REG_SH_PUNCT):
            case.check(addr)
    cpl_base = case.setup_queue(0, irq_count=0, irq=False)
    record_checks(case, 0, cpl_base, 4)

    case.echo("decode jobs on the three profiles, eight sweeps with early termination off")
    plan = [(0, 6, 6.0, False), (0, 4, 5.0, True), (1, 3, 3.5, False), (2, 2, 3.5, True)]
    jobs = [case.decode_job(profiles[slot][1], slot, length, tag=0xC0A00 + index, ebn0=ebn0, early=early,
                            skew=(7 * index) % 32)
            for index, (slot, length, ebn0, early) in enumerate(plan)]
    case.post(0, jobs)
    case.settle()

    # Every target block of the one-sweep and eight-sweep jobs must show its sweeps
    expects = case.model.expects[-len(jobs):]
    for expect, (slot, *_) in zip(expects, plan):
        assert expect.exact and expect.record.code == jm.JOB_OK, f"job on slot {slot} does not complete"
        sweeps = {jm.pkg.status_fields(int.from_bytes(region.expected, "little"))["sweeps"]
                  for region in expect.status}
        if slot == 0:
            assert sweeps == {1}, sweeps
        if slot == 1:
            assert sweeps == {jm.pkg.IH_MAX}, sweeps
    return 600_000


def case_queue_limits(case):
    """A full descriptor ring, a doorbell past it, a queue at its share of the completion
    buffer, a second queue up to the reserves of the others, and a third queue in its reserve."""
    profile = default_profile()
    bring_up(case)
    case.load_profile(0, profile)

    case.echo("fill a ring of four entries while fetching is off, then ring past it")
    case.write(jm.REG_CTRL, 0)
    cpl2 = case.setup_queue(2, desc_log2=2, cpl_log2=3, irq_count=0, irq=False)
    record_checks(case, 2, cpl2, 3)
    case.post(2, [case.encode_job(profile, 0, 1, tag=0x0F200 + i, skew=i) for i in range(4)])
    case.check(jm.queue_reg(2, jm.Q_DESC_HEAD))
    case.check(jm.queue_reg(2, jm.Q_DESC_TAIL))
    response = case.write(jm.queue_reg(2, jm.Q_DESC_TAIL), 5)
    assert response == jm.SLVERR
    case.check(jm.queue_reg(2, jm.Q_DESC_TAIL))
    case.write(jm.REG_CTRL, 1)
    case.settle()
    case.check(jm.queue_reg(2, jm.Q_DESC_HEAD))

    # Jobs free their entries at their record's write response, so the memory keeps back
    # the responses of both rings. Every job of queues 0 and 1 then holds its entry
    # however fast it ends, which is what the model assumes until the next settle.
    case.ack(2)
    cpl0 = case.setup_queue(0, desc_log2=5, cpl_log2=5, irq_count=0, irq=False)
    cpl1 = case.setup_queue(1, desc_log2=4, cpl_log2=4, irq_count=0, irq=False)
    record_checks(case, 0, cpl0, 5)
    record_checks(case, 1, cpl1, 4)
    for base, log2 in ((cpl0, 5), (cpl1, 4)):
        case.emit(f"HOLD_RESP {base:x} {base + (jm.CPL_BYTES << log2):x}")

    case.echo("queue 0 stops fetching at its share of 20 entries")
    first = [case.decode_job(profile, 0, 4, tag=0x0F000, ebn0=3.5)]
    first += [case.encode_job(profile, 0, 1, tag=0x0F001 + i, skew=i) for i in range(23)]
    case.post(0, first)
    queue0 = case.model.queues[0]
    assert queue0.desc_head == jm.CPL_QUEUE_CAP and len(queue0.inflight) == jm.CPL_QUEUE_CAP
    case.poll(jm.queue_reg(0, jm.Q_DESC_HEAD), queue0.desc_head, 0xFFFF, 40_000)
    encode_ended_wait(case, first[jm.CPL_QUEUE_CAP - 1])
    for offset in (jm.Q_DESC_HEAD, jm.Q_CPL_HEAD):
        case.check(jm.queue_reg(0, offset))

    case.echo("queue 1 fetches until only the reserves of queues 2 and 3 are left")
    second = [case.decode_job(profile, 0, 4, tag=0x0F100, ebn0=3.5, skew=5)]
    second += [case.encode_job(profile, 0, 1, tag=0x0F101 + i, skew=i + 7) for i in range(13)]
    case.post(1, second)
    fetched = jm.CPL_ENTRIES - jm.CPL_QUEUE_CAP - 2 * jm.CPL_QUEUE_RESERVE
    queue1 = case.model.queues[1]
    assert queue1.desc_head == fetched < jm.CPL_QUEUE_CAP, queue1.desc_head
    case.poll(jm.queue_reg(1, jm.Q_DESC_HEAD), queue1.desc_head, 0xFFFF, 40_000)
    encode_ended_wait(case, second[fetched - 1])
    for q in range(2):
        for offset in (jm.Q_DESC_HEAD, jm.Q_CPL_HEAD):
            case.check(jm.queue_reg(q, offset))

    # The jobs of queue 2 end and show their records, which the model leaves to the settle
    case.echo("queue 2 fetches into its own reserve while queues 0 and 1 hold their entries")
    case.post(2, [case.encode_job(profile, 0, 1, tag=0x0F204 + i, skew=i) for i in range(2)])
    assert case.model.queues[2].desc_head == 6
    case.wait(3000)
    for q in range(3):
        case.check(jm.queue_reg(q, jm.Q_DESC_HEAD))
    for q in range(2):
        case.check(jm.queue_reg(q, jm.Q_CPL_HEAD))

    case.echo("release the record responses, and every queue runs to its tail")
    case.emit("RELEASE_RESP")
    case.settle()
    for q in range(3):
        for offset in (jm.Q_DESC_HEAD, jm.Q_CPL_HEAD):
            case.check(jm.queue_reg(q, offset))
    return 1_000_000


def encode_ended_wait(case, d, timeout=60_000):
    """Wait for an output write of an encode job, then long enough for the job to end."""
    case.emit(f"WAIT_AW {d.out_addr:x} {d.out_addr + d.out_len:x} {timeout:x}")
    case.wait(1000)


def case_bus_error_running(case):
    """Write errors on a status word and on a HARQ store, each stopping a long decode job as it runs."""
    profile = default_profile()
    bring_up(case)
    case.load_profile(0, profile)
    cpl_base = case.setup_queue(0, irq_count=0, irq=False)
    record_checks(case, 0, cpl_base, 4)

    case.echo("decode eight blocks with SLVERR on the status word of block 0, beside a clean job")
    failing = case.decode_job(profile, 0, 8, tag=0xBE00, ebn0=3.5, early=False)
    lo = failing.status_addr
    case.emit(f"WRERR {lo:x} {lo + 4:x} 2")
    case.memory.add_write_error(lo, lo + 4)
    beside = case.decode_job(profile, 0, 3, tag=0xBE01, ebn0=3.5, early=True, skew=7)
    case.post(0, [failing, beside])
    case.settle()

    # The front end stores a transmission's LLRs while the window runs on earlier blocks
    case.echo("decode eight blocks and store their LLRs, with SLVERR on the store of transmission 5")
    case.emit("CLEAR_ERR")
    case.memory.clear_errors()
    sizes = jm.chain_sizes(profile, 8)
    storing = case.decode_job(profile, 0, 8, tag=0xBE02, ebn0=3.5, early=False, skew=11)
    store_harq(case, storing, sizes, 3)
    lo = storing.harq_out_addr + jm.transmission_offsets(profile, 8, harq=True)[5] + 70
    case.emit(f"WRERR {lo:x} {lo + 1:x} 2")
    case.memory.add_write_error(lo, lo + 1)
    case.post(0, [storing])
    case.settle()

    case.echo("the slot takes a job after the stops")
    case.emit("CLEAR_ERR")
    case.memory.clear_errors()
    case.post(0, [case.decode_job(profile, 0, 2, tag=0xBE03, ebn0=4.0, early=True, skew=13)])
    case.settle()
    case.check(jm.queue_reg(0, jm.Q_CPL_HEAD))
    return 800_000


# Target blocks that a job stopped by a bus error must have decoded before the error
# reaches its core, so that the stop meets a window in the middle of its chain
BUS_ERROR_DECODED = 3


def bus_error_case(case, tag, length, kind, error_at, text):
    """A long chain stopped by a bus error at the address that error_at gives, beside a
    chain on the other slot of its core and one more, which runs on a second core when
    there is one."""
    profile = default_profile()
    logged_queue(case, (profile,))

    case.echo(f"decode {length} blocks with {text}, beside chains of 7 and 8 blocks")
    failing = case.decode_job(profile, 0, length, tag=tag, ebn0=3.5)
    beside = case.decode_job(profile, 0, 7, tag=tag + 1, ebn0=3.5, skew=7)
    others = [case.decode_job(profile, 0, 8, tag=tag + 2, ebn0=3.5, skew=11)]
    lo, response = error_at(profile, failing)
    if kind == "read":
        case.emit(f"RDERR {lo:x} {lo + 1:x} {response}")
        case.memory.add_read_error(lo, lo + 1)
    else:
        case.emit(f"WRERR {lo:x} {lo + 1:x} {response}")
        case.memory.add_write_error(lo, lo + 1)
    case.post(0, [failing, beside] + others)
    slots_busy(case, 2)
    case.settle()
    case.emit("CLEAR_ERR")
    case.memory.clear_errors()
    case.check(jm.queue_reg(0, jm.Q_CPL_HEAD))

    # The failing job's outcome is bounded in the model, and the others are exact. Where
    # the model fixes the blocks written (a failed block write), the checker wants them.
    expect = next(e for e in case.model.expects if e.record.tag == tag)
    assert not expect.exact and expect.codes == (jm.JOB_BUS_ERROR,), f"job {tag:#x} does not fail"
    assert expect.blocks_max >= BUS_ERROR_DECODED, f"job {tag:#x} fails before block {BUS_ERROR_DECODED}"
    entry = {"tag": tag, "index": case.model.expects.index(expect), "kind": kind, "lo": lo, "hi": lo + 1,
             "beside": beside.tag, "others": [d.tag for d in others], "cores": case.model.num_cores,
             "blocks": expect.blocks_min if expect.blocks_min == expect.blocks_max else None,
             "decoded": BUS_ERROR_DECODED, "record_addr": expect.record_addr,
             "block_calls": list(expect.block_calls), "block_crc_pass": list(expect.block_crc_pass),
             "mem_whole": expect.record.mem_accesses, "out_addr": failing.out_addr,
             "status_addr": failing.status_addr, "block_bytes": profile.payload_bits // 8, "length": length}
    entries = record_decodes(case, [(d, f"L {d.chain_length}, {case.name} chain") for d in [beside] + others])
    case.checks += [{"type": "bus_error_stop", "jobs": [entry]}, {"type": "decode_outcome", "jobs": entries}]
    return 400_000


def case_bus_error_input_read(case):
    """DECERR on a decode's input read in the middle of a long chain."""
    length, transmission = 10, 7

    # The front end reads a transmission one window ahead, so transmission 7 is read
    # as the window of target 4 starts
    def error_at(profile, d):
        return d.in_addr + jm.transmission_offsets(profile, length)[transmission] + 100, jm.DECERR

    return bus_error_case(case, 0xBE10, length, "read", error_at,
                          f"DECERR on the input read of transmission {transmission}")


def case_bus_error_block_write(case):
    """SLVERR on the payload write of a block in the middle of a long chain."""
    length, block = 8, 4

    # Block 4 is written while the window of target 5 runs
    def error_at(profile, d):
        block_bytes = profile.payload_bits // 8
        return d.out_addr + block * block_bytes + block_bytes // 2, jm.SLVERR

    return bus_error_case(case, 0xBE20, length, "write", error_at, f"SLVERR on the payload write of block {block}")


# Cycles after the old job's last call at which the abort is written. With the memory
# latency fixed at 20 cycles, the top takes the completion 82 cycles after that
# call, and a stop reaches the slot 5 cycles after the abort write starts. An abort
# written d cycles after the call lands d - 82 cycles from the take, in both variants
# and both simulators, so the delays cover the checked span of -14 to +8 and two
# cycles on each side of it.
CHANGE_ABORT_DELAYS = tuple(range(66, 93))


def fixed_calls(profile, length):
    """Calls of a decode with early termination off."""
    return sum(2 * profile.iv * profile.ih * min(profile.w, length + profile.msc - t) for t in range(length))


def case_abort_job_change(case):
    """Aborts written in every cycle around the take of a slot's older completion, while
    the slot already holds its next job, of the older job's queue and of the next job's."""
    profile = default_profile()
    bring_up(case, latency=(20, 20), stall=0)
    case.load_profile(0, profile)
    bases = [case.setup_queue(q, irq_count=0, irq=False) for q in range(3)]
    for q, base in enumerate(bases):
        record_checks(case, q, base, 4)

    rounds = []
    round_index = 0
    for variant, aborted_queue in (("older", 0), ("newer", 2)):
        for delay in CHANGE_ABORT_DELAYS:
            case.echo(f"abort the {variant} job's queue {delay} cycles after the older job's last call")
            tag = 0xAC000000 + (round_index << 4)
            old, filler, new = overlap_start(case, profile, 0, 1, tag)
            case.post(2, [new])
            case.emit(f"WAIT_CALLS {old.tag:x} {fixed_calls(profile, old.chain_length):x} 186a0")
            case.emit("AXIL_DELAY 0")
            if delay:
                case.wait(delay)
            mark = f"abort {round_index}"
            case.mark(mark)
            case.write(jm.queue_reg(aborted_queue, jm.Q_CTRL), jm.Q_CTRL_ABORT)
            case.emit("AXIL_DELAY 2")
            case.settle()
            check_queue(case, aborted_queue)
            case.check(jm.REG_SLOT_BUSY)
            case.write(jm.queue_reg(aborted_queue, jm.Q_CTRL), jm.Q_CTRL_ENABLE)
            for q in range(3):
                case.ack(q)
            aborted = old if variant == "older" else new
            kept = [filler, new] if variant == "older" else [old, filler]
            rounds.append({"variant": variant, "delay": delay, "mark": mark, "old": old.tag, "new": new.tag,
                           "aborted": aborted.tag, "kept": [d.tag for d in kept],
                           "must_abort": variant == "newer"})
            round_index += 1

    by_tag = {expect.record.tag: index for index, expect in enumerate(case.model.expects)}
    for entry in rounds:
        index = by_tag[entry["aborted"]]
        entry["aborted_index"] = index
        entry["aborted_record"] = case.model.expects[index].record_addr
        assert not case.model.expects[index].exact
        assert all(case.model.expects[by_tag[tag]].exact for tag in entry["kept"])
    case.checks.append({"type": "overlap", "label": "next job joins a running slot",
                        "tags": [entry["new"] for entry in rounds]})
    case.checks.append({"type": "change_abort", "rounds": rounds, "span": [-14, 8]})
    return 200_000 * len(rounds)


def calls_seen_check(case, label, jobs, notes=None):
    """Ask the checker to count each job's calls at the engine against the model's record."""
    by_tag = {expect.record.tag: expect for expect in case.model.expects}
    entries = []
    for d in jobs:
        expect = by_tag[d.tag]
        assert expect.exact and expect.record.code == jm.JOB_OK, f"job {d.tag:#x} does not complete"
        entries.append({"tag": d.tag, "calls": expect.record.calls, "note": (notes or {}).get(d.tag, "")})
    case.checks.append({"type": "calls_seen", "label": label, "jobs": entries})


def case_chain_ends_msc2(case):
    """Short chains of m_sc 2 at the smallest window, whose windows all meet a chain end,
    and at the widest window, which narrows there."""
    smallest = default_profile(msc=2, w=3, t_len=48, ih=3)
    wider = default_profile(msc=2, w=3, t_len=192, ih=2, crc_len=0)
    widest = default_profile(msc=2, w=6, t_len=192, ih=2)
    logged_queue(case, (smallest, wider, widest))

    case.echo("chains of one to five blocks, m_sc 2, w 3 at T 48 and T 192, and w 6 at T 192")
    plan = [(0, 1, False), (0, 2, False), (0, 3, True), (0, 5, False), (1, 1, True), (1, 2, False), (1, 4, True),
            (2, 2, False), (2, 5, True)]
    profiles = (smallest, wider, widest)
    jobs = [case.decode_job(profiles[slot], slot, length, tag=0xCE200 + index, ebn0=3.0, early=early,
                            skew=(9 * index) % 32)
            for index, (slot, length, early) in enumerate(plan)]
    case.post(0, jobs)
    case.settle()

    # Count the model's calls on the two end columns, and take each window's width from its calls
    notes = {}
    for d, (slot, length, early) in zip(jobs, plan):
        profile, records = case.model.calls[d.tag][0]
        ends = [sum(1 for record in records if record.column == column) for column in (length, length + 1)]
        assert all(ends), f"job {d.tag:#x}: the model made no call on an end column, {ends}"
        widths = [len({record.column for record in records if record.target == t}) for t in range(length)]
        assert widths == [min(profile.w, length + profile.msc - t) for t in range(length)], widths
        notes[d.tag] = (f"T {profile.t_len}, w {profile.w}, L {length}, window widths {widths}, "
                        f"{ends[0]} and {ends[1]} calls on end columns {length} and {length + 1}")
        case.echo(f"job {d.tag:#x}: the model's calls hold {ends[0]} and {ends[1]} calls on the end columns")
    calls_seen_check(case, "chain end", jobs, notes)

    case.echo("encode chains of one, two and five blocks at T 48")
    encode_base = case.setup_queue(1, irq_count=0, irq=False)
    record_checks(case, 1, encode_base, 4)
    case.post(1, [case.encode_job(smallest, 0, length, tag=0xCE210 + length, skew=(5 * length) % 32)
                  for length in (1, 2, 5)])
    case.settle()
    return 600_000


def erased_checks(profile, records):
    """Checks of the model's calls whose parity bit was punctured, so their min1 is 0."""
    count = 0
    for record in records:
        mask = profile.punct_mask[record.component]
        steps = np.arange(profile.geometry.n_par)
        erased = ((mask >> (steps % profile.punct_period)) & 1) == 0
        count += int((erased & (np.asarray(record.parity) == 0)).sum())
    return count


def case_punctured_zero_weight(case):
    """Punctured parity that leaves checks of zero weight, down to a component with none kept."""
    sparse = default_profile(punct_period=8, punct_mask=(0x01, 0x11))
    upper_only = default_profile(punct_period=1, punct_mask=(0x1, 0x0), crc_len=24)
    logged_queue(case, (sparse, upper_only))

    case.echo("parity kept at one step in eight, and a lower component with no parity kept")
    plan = [(0, 3, 6.0, False), (0, 2, 7.0, True), (1, 3, 5.0, False), (1, 2, 6.0, True)]
    profiles = (sparse, upper_only)
    jobs = [case.decode_job(profiles[slot], slot, length, tag=0xCE300 + index, ebn0=ebn0, early=early,
                            skew=(11 * index) % 32)
            for index, (slot, length, ebn0, early) in enumerate(plan)]
    case.post(0, jobs)
    case.settle()

    notes = {}
    total = 0
    for d, (slot, *_) in zip(jobs, plan):
        variants = case.model.calls[d.tag]
        profile, records = variants[0]
        erased = erased_checks(profile, records)
        total += erased
        note = f"{erased} checks of zero weight in {len(records)} calls"
        if slot == 1:
            lower = [record for record in records if record.component == 1]
            assert lower and all(not np.any(record.extrinsic) for record in lower), "lower extrinsics not 0"
            note += f", all {len(lower)} lower calls with extrinsics of 0"
        notes[d.tag] = note
        case.echo(f"job {d.tag:#x}: the model's calls hold {note}")
    assert total > 0, "no check of zero weight"
    calls_seen_check(case, "zero-weight checks", jobs, notes)
    return 600_000


def case_noiseless_one_call(case):
    """Noiseless chains: every call finds zero syndromes and changes no decision."""
    profiles = (default_profile(), default_profile(msc=2, w=3, t_len=192, ih=3))
    logged_queue(case, profiles)

    case.echo("noiseless chains with and without early termination, m_sc 1 and 2")
    plan = [(0, 3, True), (0, 2, False), (1, 3, True), (1, 2, False)]
    jobs, sources = [], []
    for index, (slot, length, early) in enumerate(plan):
        profile = profiles[slot]
        payload = case.payload(profile, length)
        llr = case.noiseless_llr(profile, payload)
        jobs.append(case.decode_job(profile, slot, length, tag=0xCE400 + index, early=early, llr=llr,
                                    skew=(13 * index) % 32))
        sources.append(np.packbits(payload, axis=-1, bitorder="little").tobytes())
    case.post(0, jobs)
    case.settle()

    # Every call of the model must see zero syndromes and decide no error
    notes = {}
    entries = []
    for d, source, (slot, length, early) in zip(jobs, sources, plan):
        profile, records = case.model.calls[d.tag][0]
        for record in records:
            result = run_call(profile, record.channel, record.apriori, record.known, record.parity)
            assert not np.any(result.flags.syndrome), f"job {d.tag:#x}: a noiseless call has a syndrome of 1"
            assert not np.any(result.flags.e_hat & result.flags.written), f"job {d.tag:#x}: a decision changed"
        notes[d.tag] = f"{len(records)} calls, every syndrome 0 and no decision changed in the model"
        case.echo(f"job {d.tag:#x}: {notes[d.tag]}")
        case.emit(f"DUMP_MEM {d.out_addr:x} {len(source):x} source{d.tag:x}")
        case.emit(f"DUMP_MEM {d.status_addr:x} {4 * length:x} source{d.tag:x}")
        entries.append({"tag": d.tag, "out_addr": d.out_addr, "source": source.hex(), "status_addr": d.status_addr,
                        "blocks": length, "early": early, "sweeps": 1 if early else profile.ih,
                        "crc": profile.crc_len != 0})
    calls_seen_check(case, "noiseless", jobs, notes)
    case.checks.append({"type": "noiseless", "jobs": entries})
    return 400_000


def case_perm_once(case):
    """Weight-one payloads at every position: each information bit must reach each component
    encoder once."""
    profile = regrouped_permutation(default_profile(crc_len=0), 37)
    assert not jm.validate(profile)
    bring_up(case)
    case.load_profile(0, profile)
    cpl_base = case.setup_queue(1, irq_count=0, irq=False)
    record_checks(case, 1, cpl_base, 4)

    positions = list(range(profile.payload_bits))
    case.echo(f"encode {len(positions)} one-block payloads, each with a single 1")
    jobs = []
    for index, position in enumerate(positions):
        bits = np.zeros((1, profile.payload_bits), np.uint8)
        bits[0, position] = 1
        sizes = jm.chain_sizes(profile, 1)
        in_addr = case.alloc(sizes["encode_in"], 64, index % 32)
        out_addr = case.alloc(sizes["encode_out"], 64, (index * 7) % 32)
        case.load(in_addr, np.packbits(bits, axis=-1, bitorder="little").tobytes())
        d = jm.Descriptor(op=jm.OP_ENCODE, profile=0, chain_length=1, tag=0xCE500 + index, in_addr=in_addr,
                          out_addr=out_addr, in_len=sizes["encode_in"], out_len=sizes["encode_out"])
        case.allow(out_addr, d.out_len)
        jobs.append((d, position))
    for start in range(0, len(jobs), 8):
        case.post(1, [d for d, _ in jobs[start:start + 8]])
        case.settle()
        case.ack(1)

    offsets = jm.transmission_offsets(profile, 1)
    n_par = profile.geometry.n_par
    entries = []
    for d, position in jobs:
        case.emit(f"DUMP_MEM {d.out_addr:x} {d.out_len:x} stream{d.tag:x}")
        entries.append({"tag": d.tag, "position": position, "out_addr": d.out_addr, "out_len": d.out_len})
    case.checks.append({"type": "perm_once", "t_len": profile.t_len, "n_par": n_par, "j": profile.j,
                        "offsets": [int(o) for o in offsets], "jobs": entries})
    return 1_000_000


CASES = {
    "encode_default": case_encode_default,
    "decode_default": case_decode_default,
    "two_queues": case_two_queues,
    "noiseless": case_noiseless,
    "commit_errors": case_commit_errors,
    "job_errors": case_job_errors,
    "abort": case_abort,
    "reset_traffic": case_reset_traffic,
    "harq_punctured": case_harq_punctured,
    "votes_no_change": case_votes_no_change,
    "commit_race": case_commit_race,
    "desc_error_inflight": case_desc_error_inflight,
    "harq_retry": case_harq_retry,
    "harq_saturation": case_harq_saturation,
    "power_waves": case_power_waves,
    "harq_store_raw": case_harq_store_raw,
    "random_init": case_random_init,
    "throughput": case_throughput,
    "turnover": case_turnover,
    "turnover_short": case_turnover_short,
    "turnover_staggered": case_turnover_staggered,
    "turnover_one_queue": case_turnover_one_queue,
    "turnover_staggered_one_queue": case_turnover_staggered_one_queue,
    "turnover_short_one_queue": case_turnover_short_one_queue,
    "overlap_copy": case_overlap_copy,
    "overlap_stops": case_overlap_stops,
    "overlap_reset": case_overlap_reset,
    "profiles": case_profiles,
    "encode_profiles": case_encode_profiles,
    "abort_window": case_abort_window,
    "reset_activity": case_reset_activity,
    "harq_throughput": case_harq_throughput,
    "et_operating_point": case_et_operating_point,
    "et_msc2": case_et_msc2,
    "et_off_reverse": case_et_off_reverse,
    "et_throughput": case_et_throughput,
    "window_start_stall": case_window_start_stall,
    "et_verdict_abort": case_et_verdict_abort,
    "profile_corners": case_profile_corners,
    "queue_limits": case_queue_limits,
    "bus_error_running": case_bus_error_running,
    "bus_error_input_read": case_bus_error_input_read,
    "bus_error_block_write": case_bus_error_block_write,
    "abort_job_change": case_abort_job_change,
    "chain_ends_msc2": case_chain_ends_msc2,
    "punctured_zero_weight": case_punctured_zero_weight,
    "noiseless_one_call": case_noiseless_one_call,
    "perm_once": case_perm_once,
}

# Add the decision-feedback and completion cases
import cases_completion  # noqa: E402
import cases_feedback  # noqa: E402
import cases_stream  # noqa: E402

CASES.update(cases_feedback.cases(sys.modules[__name__]))
CASES.update(cases_completion.register(sys.modules[__name__]))
CASES.update(cases_stream.register(sys.modules[__name__]))


def generate(name, out_root, cores):
    case = Case(name, cores)
    watchdog = CASES[name](case)
    out_dir = os.path.join(out_root, name)
    case.write_files(out_dir, watchdog)
    jobs = len(case.model.expects)
    loose = sum(1 for expect in case.model.expects if not expect.exact)
    print(f"gen_top_case: {name}: {len(case.lines)} script lines, {jobs} jobs ({loose} bounded), "
          f"{case.call_files} per-call files in {out_dir}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", help="case names (default: all)")
    parser.add_argument("--out", default="build/top", help="output folder")
    parser.add_argument("--cores", type=int, default=8)
    parser.add_argument("--list", action="store_true", help="list the cases")
    args = parser.parse_args()
    if args.list:
        print("\n".join(CASES))
        return 0
    for name in args.cases or list(CASES):
        if name not in CASES:
            parser.error(f"unknown case {name}")
        generate(name, args.out, args.cores)
    return 0


if __name__ == "__main__":
    sys.exit(main())
