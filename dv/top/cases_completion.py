"""Top-level cases of completion entries and of records written ahead of the head"""

from hnlmodel import job_model as jm
from hnlmodel.profile import default_profile

# The module of gen_top_case, whose case and helpers these cases use
top = None

# Cycles that cover the slowest record write response after its address is seen
RESPONSE_WAIT = 400


def partial_settle(case, running, timeout=None):
    """Let every job but the running ones end in the model, and wait until the block shows
    the same heads and halt and abort bits."""
    case.model.settle(running=running)
    timeout = timeout or top.SETTLE_TIMEOUT
    for q, queue in enumerate(case.model.queues):
        case.poll(jm.queue_reg(q, jm.Q_CPL_HEAD), queue.cpl_head, 0xFFFF, timeout)
        case.poll(jm.queue_reg(q, jm.Q_DESC_HEAD), queue.desc_head, 0xFFFF, timeout)
        status = case.model.read(jm.queue_reg(q, jm.Q_STATUS))[0]
        case.poll(jm.queue_reg(q, jm.Q_STATUS), status, jm.Q_STATUS_ABORTING | jm.Q_STATUS_HALTED, timeout)
    case._dump_bounded()


def record_addr(case, q, position):
    queue = case.model.queues[q]
    return queue.cpl_base + (position & ((1 << queue.cpl_size) - 1)) * jm.CPL_BYTES


def wait_record_write(case, q, position, timeout=200_000):
    """Wait for the record write at a ring position, and for its response. A job above a
    failed position may never be dispatched, so only the failed write or one below it is
    waited for."""
    addr = record_addr(case, q, position)
    case.emit(f"WAIT_AW {addr:x} {addr + jm.CPL_BYTES:x} {timeout:x}")
    case.wait(RESPONSE_WAIT)


def fail_record(case, q, position):
    addr = record_addr(case, q, position)
    case.emit(f"WRERR {addr:x} {addr + jm.CPL_BYTES:x} 2")
    case.memory.add_write_error(addr, addr + jm.CPL_BYTES)


def clear_errors(case):
    case.emit("CLEAR_ERR")
    case.memory.clear_errors()


def long_and_short(case, profile, length, short, tag):
    """A decode job of length blocks, then one-block encode jobs that end while it runs."""
    jobs = [case.decode_job(profile, 0, length, tag=tag, ebn0=3.5)]
    jobs += [case.encode_job(profile, 0, 1, tag=tag + 1 + i, skew=i % 32) for i in range(short)]
    return jobs


def advance_head(case, q, count, tag):
    """Run one-block encode jobs until the queue's head has moved by count, and acknowledge them."""
    profile = case.model.profiles[0]
    case.post(q, [case.encode_job(profile, 0, 1, tag=tag + i, skew=i) for i in range(count)])
    case.settle()
    case.ack(q)


def queue_checks(case, q, dropped=True):
    """Read the queue back. The dropped count is final only once no job of the queue is in flight."""
    offsets = [jm.Q_CTRL, jm.Q_STATUS, jm.Q_DESC_HEAD, jm.Q_CPL_HEAD] + ([jm.Q_DROPPED] if dropped else [])
    for offset in offsets:
        case.check(jm.queue_reg(q, offset))


def start(case):
    profile = default_profile()
    top.bring_up(case)
    case.load_profile(0, profile)
    return profile


# ---------------------------------------------------------------------------
# Cases
# ---------------------------------------------------------------------------

# Chain length of the job that holds the head. It must outlast the 127 one-block encode
# jobs behind it, which take about 300 cycles each, where a block of the long job takes
# about 1,300.
FLAG_FILL_LENGTH = 80
FLAG_FILL_SHORT = 150


def case_cpl_flags_fill(case):
    """One long job with one-block jobs behind it until every written flag of the queue is in use."""
    profile = start(case)
    cpl_base = case.setup_queue(0, desc_log2=8, cpl_log2=8, irq_count=0, irq=False)
    top.record_checks(case, 0, cpl_base, 8)
    jobs = long_and_short(case, profile, FLAG_FILL_LENGTH, FLAG_FILL_SHORT, tag=0x5000)

    case.echo(f"a {FLAG_FILL_LENGTH}-block decode job and {FLAG_FILL_SHORT} one-block encode jobs on queue 0")
    case.post(0, jobs)
    partial_settle(case, {jobs[0].tag}, timeout=600_000)
    assert case.model.queues[0].desc_head == jm.CPL_FLAGS

    case.echo("fetching stops with 128 positions from the head fetched")
    case.wait(2000)
    case.check(jm.queue_reg(0, jm.Q_DESC_HEAD))
    case.check(jm.queue_reg(0, jm.Q_CPL_HEAD))

    case.echo("the long job ends, the head catches up and fetching resumes")
    case.settle(1_000_000)
    case.check(jm.queue_reg(0, jm.Q_CPL_HEAD))
    case.check(jm.queue_reg(0, jm.Q_DESC_HEAD))
    return 3_000_000


def case_cpl_fail_ahead(case):
    """A record write fails two positions ahead of a running job, with a record written between."""
    profile = start(case)
    case.setup_queue(0, desc_log2=5, cpl_log2=5, irq_count=0)

    case.echo("move the head to 10")
    advance_head(case, 0, 10, tag=0x6000)

    # Job 12 decodes on the other slot while 13 and 14 end on the encoder, so that every
    # job is fetched before its write fails
    case.echo("a long job at 10, a record at 11, a failing record at 12 and two more behind")
    jobs = long_and_short(case, profile, 24, 1, tag=0x6100)
    jobs.append(case.decode_job(profile, 0, 4, tag=0x6102, ebn0=3.5, skew=5))
    jobs += [case.encode_job(profile, 0, 1, tag=0x6103 + i, skew=i + 1) for i in range(2)]
    fail_record(case, 0, 12)
    case.post(0, jobs)
    wait_record_write(case, 0, 12)
    partial_settle(case, {jobs[0].tag})
    assert case.model.queues[0].failed_at == 12

    case.echo("fetching has stopped and nothing shows past the running job")
    case.post(0, [case.encode_job(profile, 0, 1, tag=0x6180)])
    case.wait(1500)
    for offset in (jm.Q_STATUS, jm.Q_DESC_HEAD, jm.Q_CPL_HEAD):
        case.check(jm.queue_reg(0, offset))

    case.echo("the long job ends: the head passes 10 and 11 and halts at 12")
    case.settle()
    case.irq_wait(0, 1)
    queue_checks(case, 0)
    queue = case.model.queues[0]
    fetched = (queue.cpl_next - 10) & jm.INDEX_MASK
    shown = (queue.cpl_head - 10) & jm.INDEX_MASK
    assert (shown, queue.dropped(), fetched) == (2, 3, 5), (shown, queue.dropped(), fetched)
    case.echo(f"{shown} records shown and {queue.dropped()} dropped of {fetched} fetched")

    case.echo("queue 1: a failed record at 3, then a lower one at 1 from a job that ends later")
    case.setup_queue(1, desc_log2=4, cpl_log2=4, irq_count=0)
    jobs = [case.decode_job(profile, 0, 24, tag=0x6140, ebn0=3.5), case.decode_job(profile, 0, 8, tag=0x6141, skew=3)]
    jobs += [case.encode_job(profile, 0, 1, tag=0x6142 + i, skew=i) for i in range(3)]
    fail_record(case, 1, 3)
    fail_record(case, 1, 1)
    case.post(1, jobs)
    wait_record_write(case, 1, 3)
    partial_settle(case, {jobs[0].tag, jobs[1].tag})
    wait_record_write(case, 1, 1)
    partial_settle(case, {jobs[0].tag})
    case.check(jm.queue_reg(1, jm.Q_STATUS))
    case.settle()
    case.irq_wait(1, 1)
    queue_checks(case, 1)
    queue = case.model.queues[1]
    assert (queue.cpl_head, queue.dropped(), queue.cpl_next) == (1, 4, 5)
    return 800_000


def case_cpl_abort_failed(case):
    """Aborts after a failed record write while a job below it runs, of a halted queue, and with
    records written ahead."""
    profile = start(case)
    case.setup_queue(0, desc_log2=4, cpl_log2=4, irq_count=0)
    case.setup_queue(1, desc_log2=4, cpl_log2=4, irq_count=0)

    case.echo("queue 0: a long job, a record written ahead, a failed record and one more")
    jobs = long_and_short(case, profile, 24, 1, tag=0x6200)
    jobs.append(case.decode_job(profile, 0, 4, tag=0x6202, ebn0=3.5, skew=5))
    jobs.append(case.encode_job(profile, 0, 1, tag=0x6203, skew=2))
    fail_record(case, 0, 2)
    case.post(0, jobs)
    wait_record_write(case, 0, 2)
    partial_settle(case, {jobs[0].tag})

    case.echo("abort queue 0 while its long job runs below the failed record: taken")
    ctrl = jm.queue_reg(0, jm.Q_CTRL)
    response = case.write(ctrl, jm.Q_CTRL_ABORT | jm.Q_CTRL_IRQ_ENABLE)
    assert response == jm.OKAY
    case.check(jm.queue_reg(0, jm.Q_STATUS))
    case.check(ctrl)

    case.echo("enable while the abort runs is refused")
    assert case.write(ctrl, jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE) == jm.SLVERR
    case.check(ctrl)

    case.echo("the long job stops, the head halts at the failed record and the abort ends")
    case.settle()
    long_job = next(e for e in case.model.expects if e.queue == 0 and e.record.tag == jobs[0].tag)
    assert jm.JOB_ABORTED in long_job.codes and long_job.record_written
    case.irq_wait(0, 1)
    queue_checks(case, 0)
    case.check(jm.queue_reg(0, jm.Q_ABORT_COUNT))

    case.echo("queue 1: a failed record at its head halts it with one record behind")
    jobs = [case.encode_job(profile, 0, 1, tag=0x6280 + i, skew=i) for i in range(2)]
    fail_record(case, 1, 0)
    case.post(1, jobs)
    case.settle()
    case.irq_wait(1, 1)
    queue_checks(case, 1)

    case.echo("abort the halted queue")
    case.write(jm.queue_reg(1, jm.Q_CTRL), jm.Q_CTRL_ABORT | jm.Q_CTRL_IRQ_ENABLE)
    case.settle()
    queue_checks(case, 1)

    case.echo("queue 2: an abort whose stopped job fails its record write ahead of the head")
    case.setup_queue(2, desc_log2=4, cpl_log2=4, irq_count=0)
    jobs = long_and_short(case, profile, 24, 1, tag=0x6290)
    jobs.append(case.decode_job(profile, 0, 24, tag=0x629F, ebn0=3.5, skew=9))
    fail_record(case, 2, 2)
    case.post(2, jobs)
    wait_record_write(case, 2, 1)
    partial_settle(case, {jobs[0].tag, jobs[2].tag})
    case.write(jm.queue_reg(2, jm.Q_CTRL), jm.Q_CTRL_ABORT | jm.Q_CTRL_IRQ_ENABLE)
    case.settle()
    case.irq_wait(2, 1)
    queue_checks(case, 2)

    case.echo("queue 3: an abort with records written ahead and no failure")
    cpl3 = case.setup_queue(3, desc_log2=4, cpl_log2=4, irq_count=0)
    top.record_checks(case, 3, cpl3, 4)
    jobs = long_and_short(case, profile, 24, 3, tag=0x62A0)
    case.post(3, jobs)
    wait_record_write(case, 3, 3)
    partial_settle(case, {jobs[0].tag})
    case.write(jm.queue_reg(3, jm.Q_CTRL), jm.Q_CTRL_ABORT | jm.Q_CTRL_IRQ_ENABLE)
    case.settle()
    case.irq_wait(3, 1)
    queue_checks(case, 3)

    case.echo("enable every queue again: the next records take the failed positions")
    clear_errors(case)
    for q in (0, 1, 2):
        case.write(jm.queue_reg(q, jm.Q_CTRL), jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE)
        case.check(jm.queue_reg(q, jm.Q_STATUS))
        case.ack(q)
        case.post(q, [case.encode_job(profile, 0, 1, tag=0x62C0 + q)])
    case.settle()
    for q in (0, 1, 2):
        case.check(jm.queue_reg(q, jm.Q_CPL_HEAD))
    return 800_000


def case_cpl_enable_running(case):
    """Enable refused after a failed record write while the job below it runs, taken once the
    queue has halted with no job in flight, and the next records at the failed position."""
    profile = start(case)
    case.setup_queue(0, desc_log2=4, cpl_log2=4, irq_count=0)
    advance_head(case, 0, 3, tag=0x6300)

    case.echo("a long job at 3, a failing record at 4 and a record at 5")
    jobs = long_and_short(case, profile, 16, 2, tag=0x6310)
    fail_record(case, 0, 4)
    case.post(0, jobs)
    wait_record_write(case, 0, 4)
    partial_settle(case, {jobs[0].tag})

    case.echo("enable while the long job runs is refused")
    ctrl = jm.queue_reg(0, jm.Q_CTRL)
    response = case.write(ctrl, jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE)
    assert response == jm.SLVERR
    queue_checks(case, 0, dropped=False)

    case.echo("the long job ends and the queue halts at 4")
    case.settle()
    case.irq_wait(0, 1)
    queue_checks(case, 0)

    case.echo("enable with no job in flight is taken")
    clear_errors(case)
    assert case.write(ctrl, jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE) == jm.OKAY
    case.irq_wait(0, 0, 200)
    queue_checks(case, 0)

    case.echo("the next two records are written at positions 4 and 5")
    case.post(0, [case.encode_job(profile, 0, 1, tag=0x6320 + i, skew=i) for i in range(2)])
    case.settle()
    queue_checks(case, 0)
    assert case.model.queues[0].cpl_head == 6
    return 600_000


def case_cpl_desc_error_running(case):
    """A descriptor read error behind a running job halts the queue only after every record
    up to the error record shows."""
    profile = start(case)
    cpl_base = case.setup_queue(0, desc_log2=3, cpl_log2=4, irq_count=0)
    top.record_checks(case, 0, cpl_base, 4)

    case.echo("a long job, two short ones and a descriptor that cannot be read")
    jobs = long_and_short(case, profile, 20, 2, tag=0x6400)
    later = case.encode_job(profile, 0, 1, tag=0x6480, outputs=False)
    case.post(0, jobs + [jm.Descriptor(op=jm.OP_ENCODE, profile=0, chain_length=1, tag=0x64EE), later],
              doorbell=False)
    bad = case.model.queues[0].desc_base + len(jobs) * jm.DESC_BYTES + 8
    case.emit(f"RDERR {bad:x} {bad + 4:x} 2")
    case.memory.add_read_error(bad, bad + 4)
    case.irq_allow(0, False)
    case.write(jm.queue_reg(0, jm.Q_DESC_TAIL), case.tails[0])
    wait_record_write(case, 0, 2)
    partial_settle(case, {jobs[0].tag})

    case.echo("no halt while the long job runs")
    case.wait(3000)
    for offset in (jm.Q_STATUS, jm.Q_DESC_HEAD, jm.Q_CPL_HEAD):
        case.check(jm.queue_reg(0, offset))
    case.irq_expect(0)

    case.echo("disabled before the halt, the queue cannot be enabled again")
    ctrl = jm.queue_reg(0, jm.Q_CTRL)
    value = case.model.read(ctrl)[0] & ~jm.Q_CTRL_ENABLE
    assert case.write(ctrl, value) == jm.OKAY
    assert case.write(ctrl, value | jm.Q_CTRL_ENABLE) == jm.SLVERR
    case.check(ctrl)

    case.echo("the long job ends, then the queue halts")
    case.irq_allow(0, True)
    case.settle()
    case.irq_wait(0, 1)
    queue_checks(case, 0)
    return 600_000


def case_cpl_fail_far_ahead(case):
    """A record write fails 100 positions ahead of the head, with every record below it
    written ahead, and the head catches up and halts there."""
    profile = start(case)
    case.setup_queue(0, desc_log2=8, cpl_log2=8, irq_count=0)

    # Job 100 decodes on the other slot while the jobs above it end on the encoder, so
    # that every job is fetched before the write fails and the dropped count is fixed
    jobs = long_and_short(case, profile, 60, 99, tag=0x6800)
    jobs.append(case.decode_job(profile, 0, 4, tag=0x6864, ebn0=3.5, skew=7))
    jobs += [case.encode_job(profile, 0, 1, tag=0x6865 + i, skew=i) for i in range(4)]
    fail_record(case, 0, 100)

    case.echo("a long job, 99 one-block jobs, a four-block job whose record write fails and four more")
    case.post(0, jobs)
    wait_record_write(case, 0, 100)
    partial_settle(case, {jobs[0].tag})
    case.check(jm.queue_reg(0, jm.Q_STATUS))

    case.echo("the long job ends: the head passes 100 records and halts")
    case.settle()
    case.irq_wait(0, 1)
    queue_checks(case, 0)
    queue = case.model.queues[0]
    assert (queue.cpl_head, queue.dropped(), queue.cpl_next) == (100, 5, 105)
    return 800_000


def case_cpl_stale_flag(case):
    """A record written ahead and then dropped leaves no written flag for the job that takes
    its position after the queue is enabled again."""
    profile = start(case)
    case.setup_queue(0, desc_log2=4, cpl_log2=4, irq_count=0)

    case.echo("a long job at 0, a shorter job at 1 whose record fails, and a record at 2 written ahead")
    jobs = [case.decode_job(profile, 0, 24, tag=0x6900, ebn0=3.5), case.decode_job(profile, 0, 8, tag=0x6901, skew=3)]
    jobs.append(case.encode_job(profile, 0, 1, tag=0x6902))
    fail_record(case, 0, 1)
    case.post(0, jobs)
    wait_record_write(case, 0, 2)
    partial_settle(case, {jobs[0].tag, jobs[1].tag})
    wait_record_write(case, 0, 1)
    partial_settle(case, {jobs[0].tag})
    case.settle()
    case.irq_wait(0, 1)
    queue_checks(case, 0)

    case.echo("enable again: the next record takes 1 and the head stops at 2")
    clear_errors(case)
    case.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE)
    case.post(0, [case.encode_job(profile, 0, 1, tag=0x6910)])
    case.settle()
    case.wait(500)
    case.check(jm.queue_reg(0, jm.Q_CPL_HEAD))
    assert case.model.queues[0].cpl_head == 2

    case.echo("the next record takes 2")
    case.post(0, [case.encode_job(profile, 0, 1, tag=0x6911, skew=5)])
    case.settle()
    queue_checks(case, 0)
    return 600_000


def case_cpl_ring_wrap(case):
    """Records written ahead in a ring of four, which wraps over acknowledged records only."""
    profile = start(case)
    cpl_base = case.setup_queue(0, desc_log2=3, cpl_log2=2, irq_count=0)
    top.record_checks(case, 0, cpl_base, 2)

    case.echo("a long job and five one-block jobs, with room for four records")
    jobs = long_and_short(case, profile, 16, 5, tag=0x6700)
    case.post(0, jobs)
    wait_record_write(case, 0, 3)
    partial_settle(case, {jobs[0].tag})
    case.wait(1000)
    for offset in (jm.Q_DESC_HEAD, jm.Q_CPL_HEAD):
        case.check(jm.queue_reg(0, offset))

    case.echo("acknowledging records written ahead of the head is refused")
    assert case.write(jm.queue_reg(0, jm.Q_CPL_TAIL), 2) == jm.SLVERR
    case.check(jm.queue_reg(0, jm.Q_CPL_TAIL))

    case.echo("the long job ends, and each acknowledgement lets one more record in")
    case.settle()
    case.check(jm.queue_reg(0, jm.Q_DESC_HEAD))
    case.ack(0, 1)
    case.settle()
    case.check(jm.queue_reg(0, jm.Q_DESC_HEAD))
    case.ack(0, 2)
    case.settle()
    for offset in (jm.Q_DESC_HEAD, jm.Q_CPL_HEAD):
        case.check(jm.queue_reg(0, offset))
    assert case.model.queues[0].cpl_head == 6
    return 600_000


IRQ_TIMEOUT = 2000


def case_cpl_irq_ahead(case):
    """Interrupts by count and by timeout count what the head shows, not records written ahead."""
    profile = start(case)
    cpl0 = case.setup_queue(0, desc_log2=3, cpl_log2=4, irq_count=3)
    cpl1 = case.setup_queue(1, desc_log2=3, cpl_log2=4, irq_count=0, irq_timeout=IRQ_TIMEOUT)
    top.record_checks(case, 0, cpl0, 4)
    top.record_checks(case, 1, cpl1, 4)

    case.echo("queue 0: four records written ahead of a long job, count threshold 3")
    first = long_and_short(case, profile, 24, 4, tag=0x6500)
    case.irq_allow(0, False)
    case.irq_allow(1, False)
    case.post(0, first)
    wait_record_write(case, 0, 4)
    partial_settle(case, {first[0].tag})
    case.irq_expect(0)

    case.echo("queue 1: two records written ahead of a long job, past the timeout")
    second = long_and_short(case, profile, 48, 2, tag=0x6580)
    case.post(1, second)
    wait_record_write(case, 1, 2)
    partial_settle(case, {first[0].tag, second[0].tag})
    case.wait(IRQ_TIMEOUT + 500)
    case.irq_expect(1)
    for q in (0, 1):
        case.check(jm.queue_reg(q, jm.Q_CPL_HEAD))
        case.check(jm.queue_reg(q, jm.Q_STATUS), ~jm.Q_STATUS_IRQ & 0xFFFFFFFF)

    case.echo("the long jobs end: the count rule fires at once, the timeout rule after its wait")
    case.irq_allow(0, True)
    partial_settle(case, {second[0].tag})
    case.irq_wait(0, 1, 100)
    case.ack(0)
    case.irq_wait(0, 0, 100)
    case.settle()
    case.irq_expect(1, timer_expired=False)
    case.irq_allow(1, True)
    case.irq_wait(1, 1, IRQ_TIMEOUT + 200)
    case.ack(1)
    case.irq_wait(1, 0, 100)
    return 800_000


def case_cpl_reset_ahead(case):
    """A reset while records are written ahead of the head and a failed record waits, and an
    access in the first cycle after it."""
    profile = start(case)
    cpl_base = case.setup_queue(0, desc_log2=4, cpl_log2=4, irq_count=1)
    jobs = long_and_short(case, profile, 16, 4, tag=0x6600)
    case.dont_care.append((cpl_base, 16 * jm.CPL_BYTES))
    for d in jobs:
        if d.op == jm.OP_DECODE:
            case.dont_care += [(d.out_addr, d.out_len), (d.status_addr, d.status_len)]
        else:
            case.dont_care.append((d.out_addr, d.out_len))
    fail_record(case, 0, 3)
    case.post(0, jobs)
    wait_record_write(case, 0, 3)

    case.echo("reset with records written ahead, then read ID in the first cycle")
    case.emit("RESET 10 1")
    case.model.reset()
    case.emit("CLEAR_ALLOW")
    clear_errors(case)
    for offset in (jm.Q_CTRL, jm.Q_STATUS, jm.Q_DESC_HEAD, jm.Q_CPL_HEAD, jm.Q_CPL_TAIL, jm.Q_DROPPED):
        case.check(jm.queue_reg(0, offset))
    case.check(jm.REG_IRQ_STATUS)
    case.irq_expect(0)

    case.echo("reset again, then write a queue register in the first cycle")
    case.emit(f"RESET 4 2 {jm.queue_reg(0, jm.Q_IRQ_COUNT):x} 2")
    case.model.reset()
    case.model.write(jm.queue_reg(0, jm.Q_IRQ_COUNT), 2)

    case.echo("records from the reset state start at position 0, again ahead of a long job")
    case.write(jm.REG_CTRL, 1)
    case.load_profile(0, profile)
    cpl_base = case.setup_queue(1, desc_log2=4, cpl_log2=4, irq_count=1)
    top.record_checks(case, 1, cpl_base, 4)
    jobs = long_and_short(case, profile, 8, 3, tag=0x6680)
    case.post(1, jobs)
    wait_record_write(case, 1, 3)
    partial_settle(case, {jobs[0].tag})
    case.check(jm.queue_reg(1, jm.Q_CPL_HEAD))
    case.settle()
    case.irq_wait(1, 1)
    case.check(jm.queue_reg(1, jm.Q_CPL_HEAD))
    return 600_000


# AXI IDs of descriptor reads and record writes
DESC_READ_ID = 0
RECORD_WRITE_ID = 8

# Record write responses come this late, so every job keeps its completion entry until
# long after the last queue has rung its doorbell
RECORD_DELAY = 6000

# Cycles from a doorbell to the queue's first descriptor read. The memory answers reads
# within 16 cycles, so only a fetch that waits for a freed entry comes near the record delay.
FETCH_BOUND = 300

RESERVE_JOBS = 26
RESERVE_SPACING = 300

# Cycles after the last doorbell at which the heads are read, well inside the record delay
RESERVE_HOLD = 1000


def bad_descriptors(count, tag):
    """Descriptors of operation 3, which complete at once with BAD_DESCRIPTOR."""
    return [jm.Descriptor(op=3, profile=0, chain_length=1, tag=tag + i) for i in range(count)]


def reserve_run(case, busy, late, high=(), late_encode=False):
    """The busy queues post RESERVE_JOBS bad descriptors each, RESERVE_SPACING cycles apart,
    and the late queue one job after them, while every record write is answered late."""
    profile = default_profile(t_len=64)
    assert not jm.validate(profile)
    top.bring_up(case, latency=(4, 16), stall=0)
    case.load_profile(0, profile)
    rings = []
    for q in range(jm.NUM_QUEUES):
        cpl_base = case.setup_queue(q, desc_log2=5, cpl_log2=5, high=q in high, irq_count=0, irq=False)
        top.record_checks(case, q, cpl_base, 5)
        queue = case.model.queues[q]
        rings.append({"queue": q, "desc_base": queue.desc_base, "desc_bytes": jm.DESC_BYTES << 5,
                      "cpl_base": cpl_base, "cpl_bytes": jm.CPL_BYTES << 5})
    case.emit(f"WRITE_DELAY {RECORD_WRITE_ID:x} {RECORD_DELAY:x}")

    # Post the busy queues, then the late one
    posted = []
    for number, q in enumerate(busy):
        if number:
            case.wait(RESERVE_SPACING)
        case.echo(f"{RESERVE_JOBS} bad descriptors on queue {q}")
        case.mark(f"doorbell {q}")
        case.post(q, bad_descriptors(RESERVE_JOBS, 0x7000 + 0x100 * q))
        posted.append(q)
    case.wait(RESERVE_SPACING)
    if late_encode:
        case.echo(f"one encode job on queue {late}, the high-priority queue")
        job = case.encode_job(profile, 0, 1, tag=0x7000 + 0x100 * late)
    else:
        case.echo(f"one bad descriptor on queue {late}")
        job = bad_descriptors(1, 0x7000 + 0x100 * late)[0]
    case.mark(f"doorbell {late}")
    case.post(late, [job])
    posted.append(late)

    # Read the heads while every record response is still held back
    heads = [case.model.queues[q].desc_head for q in range(jm.NUM_QUEUES)]
    case.echo(f"descriptor heads while the records wait, from the model: {heads}")
    case.wait(RESERVE_HOLD)
    for q in range(jm.NUM_QUEUES):
        case.check(jm.queue_reg(q, jm.Q_DESC_HEAD))

    case.echo("the record responses arrive and every queue runs to its tail")
    case.settle()
    for q in range(jm.NUM_QUEUES):
        for offset in (jm.Q_DESC_HEAD, jm.Q_CPL_HEAD, jm.Q_STATUS):
            case.check(jm.queue_reg(q, offset))
    assert all(case.model.queues[q].cpl_head == (RESERVE_JOBS if q in busy else 1) for q in posted)

    case.checks.append({"type": "entries_held", "read_id": DESC_READ_ID, "write_id": RECORD_WRITE_ID,
                        "entries": jm.CPL_ENTRIES, "cap": jm.CPL_QUEUE_CAP, "reserve": jm.CPL_QUEUE_RESERVE,
                        "queues": rings})
    for q in posted:
        case.checks.append({"type": "fetch_bound", "queue": q, "mark": f"doorbell {q}", "read_id": DESC_READ_ID,
                            "lo": rings[q]["desc_base"], "bytes": rings[q]["desc_bytes"], "bound": FETCH_BOUND})
    if late_encode:
        case.checks.append({"type": "first_input", "queue": late, "mark": f"doorbell {late}",
                            "addr": job.in_addr, "bytes": job.in_len})
    return 600_000


def case_cpl_reserve(case):
    """Two queues fill the completion buffer to their shares while their record responses are
    held back, and a third queue still fetches at once into the entries kept for it."""
    return reserve_run(case, busy=(0, 1), late=2)


def case_cpl_reserve_high(case):
    """The same with the third queue of high priority and an encode job on it."""
    return reserve_run(case, busy=(0, 1), late=2, high=(2,), late_encode=True)


def case_cpl_reserve_four(case):
    """Three busy queues and a fourth that posts one job after them."""
    return reserve_run(case, busy=(0, 1, 2), late=3)


CASES = {
    "cpl_flags_fill": case_cpl_flags_fill,
    "cpl_fail_ahead": case_cpl_fail_ahead,
    "cpl_abort_failed": case_cpl_abort_failed,
    "cpl_enable_running": case_cpl_enable_running,
    "cpl_desc_error_running": case_cpl_desc_error_running,
    "cpl_fail_far_ahead": case_cpl_fail_far_ahead,
    "cpl_stale_flag": case_cpl_stale_flag,
    "cpl_ring_wrap": case_cpl_ring_wrap,
    "cpl_irq_ahead": case_cpl_irq_ahead,
    "cpl_reset_ahead": case_cpl_reset_ahead,
    "cpl_reserve": case_cpl_reserve,
    "cpl_reserve_high": case_cpl_reserve_high,
    "cpl_reserve_four": case_cpl_reserve_four,
}


def register(module):
    """Give these cases the generator's module and return them by name."""
    global top
    top = module
    return CASES
