"""Top-level cases of the stream input"""

import numpy as np

from hnlmodel import job_model as jm
from hnlmodel import stream as st
from hnlmodel.channel import Channel, front_end
from hnlmodel.decoder import decode
from hnlmodel.encoder import encode
from hnlmodel.profile import default_profile

# The module of gen_top_case, whose case and helpers these cases use
top = None

# Packet flags of the source's files
UNREQUESTED = 1
AFTER_RESET = 2

LARGEST = dict(k=1, m=63, j=4, taps=((0, 5, 20, 63),), t_len=1024, w=3)
PUNCTURED = dict(punct_period=4, punct_mask=(0b1011, 0b0101))
EMPTY_TAIL = dict(msc=1, punct_mask=(0, 0))

# Input address of every stream job. Reads of it answer SLVERR, so a stream job that
# reads IN_ADDR ends with BUS_ERROR instead of its expected record.
UNUSED_IN_ADDR = 0x3F_DEAD_0000


def chain_llr(case, profile, length, tag, ebn0=3.5, payload=None):
    """LLR bytes of a chain, drawn as a memory decode job of the same tag draws them."""
    payload = case.payload(profile, length) if payload is None else payload
    codeword = encode(profile, payload)
    return np.asarray(Channel(ebn0, codeword.layout.rate).transmit(codeword.bits, f"{case.name}-{tag}"), np.int8)


def stream_job(case, profile, slot, length, channel, tag, ebn0=3.5, early=False, llr=None, skew=0):
    """A stream decode descriptor with its output buffers, its packets and its LLR bytes."""
    sizes = jm.chain_sizes(profile, length)
    llr = chain_llr(case, profile, length, tag, ebn0) if llr is None else np.asarray(llr, np.int8)
    out_addr = case.alloc(sizes["decode_out"], 64, (skew * 5) % 32)
    status_addr = case.alloc(sizes["decode_status"], 64, (skew * 4) % 32)
    descriptor = jm.Descriptor(op=jm.OP_DECODE, profile=slot, chain_length=length, early=early, tag=tag,
                               stream=True, channel=channel, in_addr=UNUSED_IN_ADDR, in_len=0,
                               out_addr=out_addr, status_addr=status_addr, out_len=sizes["decode_out"],
                               status_len=sizes["decode_status"])
    case.allow(out_addr, descriptor.out_len)
    case.allow(status_addr, descriptor.status_len)
    return descriptor, st.packetize(profile, length, llr, channel), llr


def guard_input(case):
    case.emit(f"RDERR {UNUSED_IN_ADDR:x} {UNUSED_IN_ADDR + 0x10000:x} 2")


def packet_lines(packet, flags=0, pause=0):
    lines = [f"P {packet.channel:x} {int(packet.first):x} {len(packet.beats):x} {flags:x} {pause:x}"]
    for beat in packet.beats:
        lines.append(f"B {beat.keep:x} {int(beat.last):x} {bytes(beat.data)[::-1].hex()}")
    return lines


def send(case, packets, flags=0, pause=0):
    """Give the source packets in a file of their own. The model takes them at the same step."""
    name = f"stream{len(case.files)}.txt"
    lines = []
    for packet in packets:
        lines += packet_lines(packet, flags, pause)
    case.files[name] = lines
    case.emit(f"STREAM LOAD {name}")
    outcomes = []
    for packet in packets:
        if flags & UNREQUESTED:
            outcomes.append(case.model.stream_push(packet))
        elif not flags & AFTER_RESET and not pause:
            case.model.stream_queue(packet.channel, [packet])
    return outcomes


def model_beats(case, packet, beats):
    """Feed beats of a packet to the model's port one by one."""
    outcome = None
    for beat in beats:
        outcome = case.model.stream.beat(packet.channel, packet.first, beat.data, beat.keep, beat.last)
    case.model._drain()
    return outcome


def source_settings(case, gap=30, delay=20):
    case.emit(f"STREAM GAP {gap:x}")
    case.emit(f"STREAM DELAY {delay:x}")


def source_idle(case, timeout=400_000):
    case.emit(f"STREAM IDLE {timeout:x}")


def stream_checks(case, channels=range(st.STREAM_CHANNELS)):
    case.check(jm.REG_STREAM_STATUS)
    for channel in channels:
        case.check(jm.stream_dropped_reg(channel))


def start(case, profiles=(None,), queues=(0,), gap=30, delay=20):
    top.bring_up(case)
    for slot, profile in enumerate(profiles):
        case.load_profile(slot, profile or default_profile())
    for q in queues:
        cpl_base = case.setup_queue(q, irq_count=0, irq=False)
        top.record_checks(case, q, cpl_base, 4)
    guard_input(case)
    source_settings(case, gap, delay)
    stream_checks(case, range(4))


def retagged(packet, channel=None, first=None):
    return st.Packet(packet.channel if channel is None else channel, packet.first if first is None else first,
                     list(packet.beats), packet.transmission)


# ---------------------------------------------------------------------------
# Cases
# ---------------------------------------------------------------------------

def case_stream_decode_default(case):
    profile = default_profile()
    start(case)

    case.echo("three stream decodes on channels 0, 5 and 15: fixed schedule, early termination, clean channel")
    jobs = [stream_job(case, profile, 0, 4, 0, 0x5D000001),
            stream_job(case, profile, 0, 4, 5, 0x5D000002, early=True, skew=7),
            stream_job(case, profile, 0, 3, 15, 0x5D000003, ebn0=4.0, early=True, skew=13)]
    case.post(0, [d for d, _, _ in jobs])
    for _, packets, _ in jobs:
        send(case, packets)
    case.settle()
    source_idle(case)
    stream_checks(case)
    case.check(jm.REG_STATUS)
    return 400_000


def case_stream_channels(case):
    profile = default_profile()
    start(case, queues=range(jm.NUM_QUEUES), gap=20, delay=30)
    case.emit("STALL 1e")

    case.echo("two chains back to back on each of the 16 channels, with memory decodes beside them")
    chains = {}
    for round_ in range(2):
        for channel in range(st.STREAM_CHANNELS):
            tag = 0x5C000000 | round_ << 8 | channel
            chains[tag] = stream_job(case, profile, 0, 2 + (channel + round_) % 2, channel, tag, skew=channel)
    memory = [case.decode_job(profile, 0, 3, tag=0x5C00F000 + i, skew=i) for i in range(8)]
    for q in range(jm.NUM_QUEUES):
        posted = []
        for round_ in range(2):
            posted += [chains[0x5C000000 | round_ << 8 | c][0] for c in range(q, st.STREAM_CHANNELS, 4)]
            posted += memory[2 * q + round_:2 * q + round_ + 1]
        case.post(q, posted)
    for tag, (_, packets, _) in chains.items():
        send(case, packets)
    case.settle(1_000_000)
    source_idle(case)
    stream_checks(case)
    return 1_500_000


def kind_packet(packet, kind):
    """A copy of a packet with one framing fault."""
    beats = [st.Beat(beat.data, beat.keep, beat.last) for beat in packet.beats]
    if kind == st.SHORT:
        beats = beats[:-1]
        beats[-1].last = True
    elif kind == st.LONG:
        beats[-1].keep = st.FULL_KEEP
        beats[-1].last = False
        beats.append(st.Beat(bytes(range(16)), 0x7, True))
    elif kind == st.KEEP:
        beats[1].keep = 0xFFFE
    elif kind == st.OVERSIZE:
        for beat in beats:
            beat.keep, beat.last = st.FULL_KEEP, False
        # Run past the buffer's 200 beats, so that no reading of its size holds it
        while len(beats) * 16 <= st.STREAM_BYTES_MAX + 16:
            beats.append(st.Beat(bytes(range(16)), st.FULL_KEEP, False))
        beats[-1].last = True
    return st.Packet(packet.channel, kind == st.MARK or packet.first, beats, packet.transmission)


def case_stream_framing(case):
    profile = default_profile()
    start(case, queues=range(jm.NUM_QUEUES))

    case.echo("one framing error of each kind at t = 2 of a chain of 6, each on a channel of its own")
    old = {}
    for kind in range(len(st.KIND_NAMES)):
        channel = 3 + kind
        old[kind] = stream_job(case, profile, 0, 6, channel, 0x5F000010 + kind, skew=kind)
    for kind, (d, packets, _) in old.items():
        case.post(kind % jm.NUM_QUEUES, [d])
        send(case, packets[:2] + [kind_packet(packets[2], kind)])
    case.settle()
    source_idle(case)
    stream_checks(case)

    case.echo("the rest of each old chain, then the next chain on the same channel")
    new = {}
    for kind, (d, packets, _) in old.items():
        channel = 3 + kind
        new[kind] = stream_job(case, profile, 0, 3, channel, 0x5F000020 + kind, skew=kind + 8)
        send(case, packets[3:] + new[kind][1])
        case.post(kind % jm.NUM_QUEUES, [new[kind][0]])
    case.settle()
    source_idle(case)
    stream_checks(case)
    return 600_000


def enable_again(case, q):
    case.write(jm.queue_reg(q, jm.Q_CTRL), jm.Q_CTRL_ENABLE)


def next_chain(case, profile, q, channel, rest, tag, skew=0):
    """Send the rest of an old chain and then the next chain, and post the next chain's job."""
    d, packets, _ = stream_job(case, profile, 0, 3, channel, tag, skew=skew)
    send(case, rest + packets)
    case.post(q, [d])
    case.settle()
    source_idle(case)
    stream_checks(case)


def case_stream_bus_error(case):
    profile = default_profile()
    start(case)
    length = 12

    case.echo("HARQ input read error at transmission 6 of a stream job with combine")
    sizes = jm.chain_sizes(profile, length)
    d, packets, _ = stream_job(case, profile, 0, length, 9, 0x5B000001)
    harq_in = case.alloc(sizes["harq"], 64, 5)
    case.load(harq_in, case.rng.integers(-40, 40, sizes["harq"], dtype=np.int8).tobytes())
    d.harq_combine, d.harq_in_addr, d.harq_len = True, harq_in, sizes["harq"]
    offsets = jm.transmission_offsets(profile, length, harq=True)
    fault = harq_in + (offsets[6] + offsets[7]) // 2
    case.emit(f"RDERR {fault:x} {fault + 1:x} 2")
    case.memory.add_read_error(fault, fault + 1)
    case.post(0, [d])
    send(case, packets[:7])
    case.settle()
    source_idle(case)
    stream_checks(case)

    case.echo("the rest of the old chain, then the next chain")
    case.emit("CLEAR_ERR")
    case.memory.clear_errors()
    guard_input(case)
    next_chain(case, profile, 0, 9, packets[7:], 0x5B000002)
    return 600_000


def case_stream_abort(case):
    profile = default_profile()
    start(case)
    length = 12

    case.echo("abort a stream job that waits for transmission 5")
    d, packets, _ = stream_job(case, profile, 0, length, 10, 0x5A000001)
    case.post(0, [d])
    send(case, packets[:5])
    case.settle()
    source_idle(case)
    case.poll(jm.REG_STREAM_STATUS, 1 << 10 | 1 << 26, 0xFFFFFFFF, 100_000)
    top.abort_queue(case, 0)
    stream_checks(case)
    enable_again(case, 0)
    case.echo("the rest of the old chain, then the next chain")
    next_chain(case, profile, 0, 10, packets[5:], 0x5A000002)

    case.echo("abort a stream job in the middle of the packet of transmission 5")
    d, packets, _ = stream_job(case, profile, 0, length, 11, 0x5A000003, skew=3)
    case.post(0, [d])
    send(case, packets[:5])
    send(case, packets[5:6], pause=3)
    case.settle()
    case.emit("STREAM PAUSED 100000")
    model_beats(case, packets[5], packets[5].beats[:3])
    case.wait(200)
    top.abort_queue(case, 0)
    case.emit("STREAM RESUME")
    outcome = model_beats(case, packets[5], packets[5].beats[3:])
    assert outcome.fate == st.CUT, outcome
    source_idle(case)
    stream_checks(case)
    enable_again(case, 0)
    case.echo("the rest of the old chain, then the next chain")
    next_chain(case, profile, 0, 11, packets[6:], 0x5A000004, skew=5)
    return 800_000


def case_stream_ring(case):
    profile = default_profile()
    start(case, gap=0, delay=0)

    case.echo("one queue: 40 blocks on channel 0, 8 on channels 1 and 2, then the next job of each")
    plan = [(0, 40, 0x5E0000A0), (1, 8, 0x5E0000B1), (2, 8, 0x5E0000C2), (0, 2, 0x5E0000A3),
            (1, 2, 0x5E0000B4), (2, 2, 0x5E0000C5)]
    jobs = {tag: stream_job(case, profile, 0, length, channel, tag, skew=i)
            for i, (channel, length, tag) in enumerate(plan)}
    case.post(0, [jobs[tag][0] for _, _, tag in plan])
    for _, _, tag in plan:
        send(case, jobs[tag][1])

    case.echo("unrequested packets on idle channels 5 and 6")
    idle = send(case, [retagged(jobs[0x5E0000B4][1][0], channel=c) for c in (5, 6, 6)], flags=UNREQUESTED)
    assert all(outcome.fate == st.UNREQUESTED for outcome in idle)
    case.model.settle(running={0x5E0000A0})
    for channel, tag in ((1, 0x5E0000B1), (2, 0x5E0000C2)):
        case.emit(f"STREAM SENT {channel:x} {len(jobs[tag][1]):x} 100000")
    case.poll(jm.REG_STREAM_STATUS, 1, 0xFFFF, 100_000)

    case.echo("unrequested packets on channels 1 and 2 while channel 0 holds the queue")
    pushed = send(case, [retagged(jobs[0x5E0000B4][1][1], channel=c) for c in (1, 2)], flags=UNREQUESTED)
    assert all(outcome.fate == st.UNREQUESTED for outcome in pushed)
    case.settle(1_000_000)
    source_idle(case)
    stream_checks(case)
    assert [case.model.read(jm.stream_dropped_reg(c))[0] for c in range(8)] == [0, 1, 1, 0, 0, 1, 2, 0]
    return 1_500_000


def single(case, profile, length, tag, early=False, ebn0=3.5, gap=30):
    start(case, profiles=(profile,), gap=gap)
    d, packets, _ = stream_job(case, profile, 0, length, 6, tag, early=early, ebn0=ebn0)
    case.post(0, [d])
    send(case, packets)
    case.settle()
    source_idle(case)
    stream_checks(case)


def case_stream_empty_tail(case):
    case.echo("m_sc = 1 with keep masks of zero: no packet for the tail transmission")
    single(case, default_profile(**EMPTY_TAIL), 3, 0x5E770001)
    return 400_000


def case_stream_largest(case):
    case.echo("k = 1, T = 1,024, m = 63: packets of 3,198 bytes in 200 beats")
    single(case, default_profile(**LARGEST), 2, 0x5E1A0001, gap=10)
    return 2_000_000


def case_stream_punctured(case):
    case.echo("punctured profile")
    single(case, default_profile(**PUNCTURED), 4, 0x5E9C0001)
    return 600_000


def case_stream_et(case):
    case.echo("early termination on")
    single(case, default_profile(), 6, 0x5EE70001, early=True, ebn0=4.0)
    return 600_000


def case_stream_harq(case):
    profile = default_profile()
    start(case)
    length = 4
    sizes = jm.chain_sizes(profile, length)
    payload = case.payload(profile, length)

    case.echo("round 0 stores its LLRs, round 1 combines and stores")
    first, packets, _ = stream_job(case, profile, 0, length, 12, 0x5EA00001,
                                   llr=chain_llr(case, profile, length, 0x5EA00001, 1.5, payload))
    stored = top.store_harq(case, first, sizes, 3)
    case.post(0, [first])
    send(case, packets)
    case.settle()
    second, packets, _ = stream_job(case, profile, 0, length, 12, 0x5EA00002, skew=4,
                                    llr=chain_llr(case, profile, length, 0x5EA00002, 1.5, payload))
    top.store_harq(case, second, sizes, 6, combine_from=stored)
    case.post(0, [second])
    send(case, packets)
    case.settle()
    source_idle(case)
    stream_checks(case)
    return 600_000


def case_stream_encode_bad(case):
    profile = default_profile()
    start(case)

    case.echo("an encode descriptor with the stream bit, then a good encode and a stream decode")
    bad = case.encode_job(profile, 0, 1, tag=0x5EBD0001, outputs=False)
    bad.stream, bad.channel = True, 4
    good = case.encode_job(profile, 0, 1, tag=0x5EBD0002, skew=5)
    d, packets, _ = stream_job(case, profile, 0, 2, 4, 0x5EBD0003)
    case.post(0, [bad, good, d])
    send(case, packets)
    case.settle()
    source_idle(case)
    stream_checks(case)
    assert [e.record.code for e in case.model.expects] == [jm.JOB_BAD_DESCRIPTOR, jm.JOB_OK, jm.JOB_OK]
    return 400_000


def case_stream_reset(case):
    profile = default_profile()
    start(case)
    length = 12

    case.echo("reset in the middle of the packet of transmission 5 of a chain")
    d, packets, llr = stream_job(case, profile, 0, length, 3, 0x5E5E0001)
    case.dont_care += [(d.out_addr, d.out_len), (d.status_addr, d.status_len)]

    # Give the call monitor the calls of the job that the reset cuts, which the model never runs
    decoder_input = front_end(profile, length, llr)
    result = decode(profile, decoder_input.systematic, decoder_input.parity, dump=True)
    case.model.calls[d.tag] = [(profile, result.records)]
    case.post(0, [d])
    send(case, packets[:5])
    send(case, packets[5:6], flags=AFTER_RESET, pause=3)
    case.settle()
    case.emit("STREAM PAUSED 100000")
    case.wait(100)

    # The packet goes on in the first cycle after the reset, so its rest is a new, unrequested packet
    case.emit("RESET a 1")
    case.model.reset()
    case.emit("CLEAR_ALLOW")
    outcome = model_beats(case, packets[5], packets[5].beats[3:])
    assert outcome.fate == st.UNREQUESTED, outcome
    source_idle(case)
    stream_checks(case)

    case.echo("the rest of the old chain, then the next chain, from the reset state")
    case.write(jm.REG_CTRL, 1)
    case.load_profile(0, profile)
    cpl_base = case.setup_queue(1, irq_count=0, irq=False)
    top.record_checks(case, 1, cpl_base, 4)
    next_chain(case, profile, 1, 3, packets[6:], 0x5E5E0002)
    return 600_000


def case_throughput_stream(case, length=12, tag_base=0x7800, harq=False):
    """The throughput case with every job on the stream, one channel a slot, 30 % source gaps."""
    profile = default_profile()
    top.slow_memory_start(case, profile)
    guard_input(case)
    source_settings(case, 30, 0)
    slots = jm.NUM_SLOTS * case.model.num_cores
    per_queue = -(-slots // jm.NUM_QUEUES)
    jobs = {q: [] for q in range(jm.NUM_QUEUES)}
    chains = []
    for index in range(slots):
        d, packets, _ = stream_job(case, profile, 0, length, index % st.STREAM_CHANNELS, tag_base + index,
                                   skew=index % 32)
        if harq:
            sizes = jm.chain_sizes(profile, length)
            stored = case.alloc(sizes["harq"], 64, (index * 3) % 32)
            case.load(stored, case.rng.integers(-40, 41, sizes["harq"]).astype(np.int8).tobytes())
            top.store_harq(case, d, sizes, (index * 5) % 32, combine_from=stored)
        jobs[index % jm.NUM_QUEUES].append(d)
        chains.append(packets)
    for q in range(jm.NUM_QUEUES):
        case.setup_queue(q, desc_log2=3, cpl_log2=3, irq_count=per_queue)
    for packets in chains:
        send(case, packets)
    case.mark("start")
    for q in range(jm.NUM_QUEUES):
        case.post(q, jobs[q])
    case.poll(jm.REG_SLOT_BUSY, (1 << slots) - 1, (1 << slots) - 1, 20_000)
    case.settle(2_000_000)
    case.mark("done")
    source_idle(case)
    stream_checks(case)
    case.checks.append({
        "type": "throughput", "t_len": profile.t_len, "payload_bits": profile.payload_bits, "clock_mhz": 425.0,
        "target_gbps": None if harq else 2.0, "status": [{"addr": d.status_addr, "blocks": d.chain_length}
                                       for q in range(jm.NUM_QUEUES) for d in jobs[q]],
    })
    return 3_000_000


def case_harq_throughput_stream(case):
    """The stream throughput case with HARQ combining and storing on every job, reported without a target."""
    return case_throughput_stream(case, length=24, tag_base=0x7900, harq=True)


# ---------------------------------------------------------------------------
# A stream request waiting beside other work, and chains owed by early job ends
# ---------------------------------------------------------------------------

SMALL = dict(t_len=128, ih=2)

# Cycles the source holds a waiting channel's first packet after its request rises, and
# the longest the harness then waits for the other slot's work. The gap between them
# covers the steps between the request and the start of that wait.
HOLD = 10_000
BESIDE_TIMEOUT = 6_000
FIRST_PACKET_TIMEOUT = 3_000


def hold(case, channel, cycles):
    case.emit(f"STREAM HOLD {channel:x} {cycles:x}")


def requested(case, channel, timeout=5_000):
    """Wait until the channel is bound and its request is high."""
    bits = 1 << channel | 1 << (16 + channel)
    case.poll(jm.REG_STREAM_STATUS, bits, bits, timeout)


def owed(case, channel, chains):
    """Tell the source how many marked packets of the channel start chains to be skipped."""
    case.emit(f"STREAM OWED {channel:x} {chains:x}")


def still_waiting(case, channel):
    """The held packet has not been sent, and the channel still asks for it."""
    case.emit(f"STREAM HELD {channel:x}")
    case.check(jm.REG_STREAM_STATUS)
    case.check(jm.stream_dropped_reg(channel))


def compare_now(case, tags, name):
    """Compare the records and outputs of the model's finished jobs with these tags now."""
    lines = []
    for expect in case.model.expects:
        if expect.record.tag not in tags:
            continue
        assert expect.exact and expect.record_written, expect
        spans = [(expect.record_addr, expect.record.to_bytes())]
        spans += [(region.addr, region.expected) for region in expect.regions()]
        for addr, data in spans:
            for position in range(0, len(data), 32):
                chunk = data[position:position + 32]
                lines.append(f"{addr + position:x} {len(chunk):x} {(1 << len(chunk)) - 1:x} {chunk[::-1].hex()}")
    assert lines, tags
    case.files[name] = lines
    case.emit(f"COMPARE {name}")


def beside_wait(case, channel, wait_tag, queue, jobs, timeout):
    """Require the posted jobs of the queue to end while the held stream job still waits."""
    tags = {d.tag for d in jobs}
    case.model.settle(running={wait_tag})
    head = case.model.queues[queue].cpl_head
    assert head == len(jobs), head
    case.poll(jm.queue_reg(queue, jm.Q_CPL_HEAD), head, 0xFFFF, timeout)
    compare_now(case, tags, f"beside{len(case.files)}.mem")
    still_waiting(case, channel)


def case_stream_memory_beside_wait(case):
    profile, small = default_profile(), default_profile(**SMALL)
    start(case, profiles=(profile, small), queues=(0, 1))
    channel = 7

    case.echo(f"stream job on channel 7 in core 0 slot 0, its first packet held {HOLD} cycles after the request")
    d, packets, _ = stream_job(case, profile, 0, 2, channel, 0x5F100001)
    hold(case, channel, HOLD)
    case.post(0, [d])
    send(case, packets)
    case.model.settle(running={d.tag})
    requested(case, channel)
    case.poll(jm.REG_SLOT_BUSY, 1, 1, 2_000)

    case.echo("three memory decodes on queue 1, the first in core 0 slot 1: each ends while channel 7 waits")
    memory = [case.decode_job(small, 1, length, tag=0x5F100010 + length, skew=length) for length in (1, 2, 3)]
    case.post(1, memory)
    case.poll(jm.REG_SLOT_BUSY, 3, 3, 2_000)
    beside_wait(case, channel, d.tag, 1, memory, BESIDE_TIMEOUT)

    case.echo("the held packet, then the stream job to its end")
    case.settle()
    source_idle(case)
    stream_checks(case)
    case.check(jm.queue_reg(0, jm.Q_CPL_HEAD))
    return 200_000


def case_stream_memory_running_wait(case):
    profile = default_profile()
    start(case, queues=(0, 1))
    channel = 9
    held = 14_000

    case.echo("a 6-block memory decode in core 0 slot 0")
    running = case.decode_job(profile, 0, 6, tag=0x5F110001, skew=2)
    case.post(1, [running])
    top.wait_first_read(case, running)
    case.poll(jm.REG_SLOT_BUSY, 1, 1, 2_000)

    case.echo(f"stream job on channel 9 in core 0 slot 1, its first packet held {held} cycles after the request")
    d, packets, _ = stream_job(case, profile, 0, 2, channel, 0x5F110002, skew=5)
    hold(case, channel, held)
    case.post(0, [d])
    send(case, packets)
    case.model.settle(running={d.tag})
    requested(case, channel)
    case.poll(jm.REG_SLOT_BUSY, 3, 3, 2_000)

    case.echo("the memory decode ends while channel 9 waits")
    case.poll(jm.queue_reg(1, jm.Q_CPL_HEAD), 1, 0xFFFF, 10_000)
    compare_now(case, {running.tag}, "running.mem")
    still_waiting(case, channel)

    case.echo("the held packet, then the stream job to its end")
    case.settle()
    source_idle(case)
    stream_checks(case)
    return 200_000


def case_stream_two_channels_wait(case):
    profile = default_profile()
    start(case, queues=(0, 1))
    held, other = 3, 12

    case.echo(f"stream job on channel 3 in core 0 slot 0, its first packet held {HOLD} cycles after the request")
    d, packets, _ = stream_job(case, profile, 0, 2, held, 0x5F120001)
    hold(case, held, HOLD)
    case.post(0, [d])
    send(case, packets)
    case.model.settle(running={d.tag})
    requested(case, held)
    case.poll(jm.REG_SLOT_BUSY, 1, 1, 2_000)

    case.echo("stream job on channel 12 in core 0 slot 1 on queue 1, whose packets the source has")
    beside, beside_packets, _ = stream_job(case, profile, 0, 2, other, 0x5F120002, skew=6)
    send(case, beside_packets)
    case.post(1, [beside])
    case.poll(jm.REG_SLOT_BUSY, 3, 3, 2_000)

    # The source sends only on request, so a packet of channel 12 shows that its request rose
    case.emit(f"STREAM SENT {other:x} 1 {FIRST_PACKET_TIMEOUT:x}")
    beside_wait(case, held, d.tag, 1, [beside], BESIDE_TIMEOUT)

    case.echo("the held packet, then the first stream job to its end")
    case.settle()
    source_idle(case)
    stream_checks(case)
    return 200_000


# Jobs that end before their chain start: PROFILE_EMPTY names empty slot 5, LENGTH_ERROR
# has an output buffer one byte short
EMPTY_SLOT = 5


def early_job(case, profile, channel, kind, tag, skew):
    d, packets, _ = stream_job(case, profile, 0, 2, channel, tag, skew=skew)
    if kind == "empty":
        d.profile = EMPTY_SLOT
    elif kind == "length":
        d.out_len -= 1
    return d, packets


def skipped_chains(case, channel, early, next_job):
    """Check that the channel dropped every packet of the early jobs' chains and no other."""
    dropped = sum(len(packets) for _, packets in early)
    names = {jm.JOB_PROFILE_EMPTY: "PROFILE_EMPTY", jm.JOB_LENGTH_ERROR: "LENGTH_ERROR", jm.JOB_ABORTED: "ABORTED"}
    codes = [names[e.record.code] for e in case.model.expects if e.record.tag in {d.tag for d, _ in early}]
    expect = next(e for e in case.model.expects if e.record.tag == next_job.tag)
    assert expect.exact and expect.record.code == jm.JOB_OK
    assert case.model.read(jm.stream_dropped_reg(channel))[0] == dropped
    assert [o.fate for o in case.model.stream.outcomes if o.channel == channel].count(st.SKIPPED) == len(early)
    case.echo(f"expected: {', '.join(codes)}, then OK on the next job's own chain, and {dropped} packets "
              f"of {len(early)} skipped chains dropped on channel {channel}")
    source_idle(case, 20_000)
    stream_checks(case)


def skip_case(case, kinds, tag_base):
    small = default_profile(**SMALL)
    start(case, profiles=(small,))
    channel = 5
    early = [early_job(case, small, channel, kind, tag_base + i, i) for i, kind in enumerate(kinds)]
    d, packets, _ = stream_job(case, small, 0, 2, channel, tag_base + 0xF, skew=7)

    case.echo(f"stream jobs on channel 5 that end before their chain start ({', '.join(kinds)}), then one "
              "that decodes; the source holds every chain in order")
    case.post(0, [job for job, _ in early] + [d])
    owed(case, channel, len(early))
    send(case, [packet for _, chain in early for packet in chain] + packets)
    case.settle()
    skipped_chains(case, channel, early, d)
    return 200_000


def case_stream_skip_chain(case):
    return skip_case(case, ("empty",), 0x5F130000)


def case_stream_skip_length(case):
    return skip_case(case, ("length",), 0x5F140000)


def case_stream_skip_two(case):
    return skip_case(case, ("empty", "length"), 0x5F150000)


def case_stream_skip_abort(case):
    small = default_profile(**SMALL)
    start(case, profiles=(small,))
    channel = 5

    case.echo("abort a stream job on channel 5 while it waits for transmission 0, before any packet")
    old, old_packets, _ = stream_job(case, small, 0, 2, channel, 0x5F160001)
    case.post(0, [old])
    case.settle()
    requested(case, channel)
    top.abort_queue(case, 0)
    stream_checks(case)
    enable_again(case, 0)

    case.echo("the next job of channel 5; the source holds the aborted job's chain, then its own")
    d, packets, _ = stream_job(case, small, 0, 2, channel, 0x5F160002, skew=7)
    case.post(0, [d])
    owed(case, channel, 1)
    send(case, old_packets + packets)
    case.settle()
    skipped_chains(case, channel, [(old, old_packets)], d)
    return 200_000



def case_stream_skip_abort_queued(case):
    small = default_profile(**SMALL)
    start(case, profiles=(small,))
    channel = 5

    case.echo("abort a stream job on channel 5 that waits for transmission 0, and the next job of the channel, "
              "which waits for the channel and is never dispatched")
    waiting, waiting_packets, _ = stream_job(case, small, 0, 2, channel, 0x5F170001)
    queued, queued_packets, _ = stream_job(case, small, 0, 2, channel, 0x5F170002, skew=3)
    case.post(0, [waiting, queued])
    case.settle()
    requested(case, channel)
    case.model.hold(0)
    top.abort_queue(case, 0)
    stream_checks(case)
    enable_again(case, 0)

    case.echo("the next job of channel 5; the source holds both aborted jobs' chains, then its own")
    d, packets, _ = stream_job(case, small, 0, 2, channel, 0x5F170003, skew=7)
    case.post(0, [d])
    owed(case, channel, 2)
    send(case, waiting_packets + queued_packets + packets)
    case.settle()
    skipped_chains(case, channel, [(waiting, waiting_packets), (queued, queued_packets)], d)
    return 200_000

CASES = {
    "stream_decode_default": case_stream_decode_default,
    "stream_channels": case_stream_channels,
    "stream_framing": case_stream_framing,
    "stream_bus_error": case_stream_bus_error,
    "stream_abort": case_stream_abort,
    "stream_ring": case_stream_ring,
    "stream_empty_tail": case_stream_empty_tail,
    "stream_encode_bad": case_stream_encode_bad,
    "stream_largest": case_stream_largest,
    "stream_punctured": case_stream_punctured,
    "stream_harq": case_stream_harq,
    "stream_et": case_stream_et,
    "stream_reset": case_stream_reset,
    "stream_memory_beside_wait": case_stream_memory_beside_wait,
    "stream_memory_running_wait": case_stream_memory_running_wait,
    "stream_two_channels_wait": case_stream_two_channels_wait,
    "stream_skip_chain": case_stream_skip_chain,
    "stream_skip_length": case_stream_skip_length,
    "stream_skip_abort": case_stream_skip_abort,
    "stream_skip_two": case_stream_skip_two,
    "stream_skip_abort_queued": case_stream_skip_abort_queued,
    "throughput_stream": case_throughput_stream,
    "harq_throughput_stream": case_harq_throughput_stream,
}


def register(module):
    """Give these cases the generator's module and return them by name."""
    global top
    top = module
    return CASES
