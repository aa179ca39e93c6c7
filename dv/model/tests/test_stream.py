"""Stream input model tests"""

import numpy as np
import pytest

from hnlmodel import job_model as jm
from hnlmodel import stream as st
from hnlmodel.channel import Channel, front_end
from hnlmodel.decoder import decode
from hnlmodel.encoder import encode, pack_bits
from hnlmodel.profile import default_profile
from test_job_model import Bench

LARGEST = dict(k=1, m=63, j=4, taps=((0, 5, 20, 63),), t_len=1024, w=3)
PUNCTURED = dict(punct_period=4, punct_mask=(0b1011, 0b0101))
EMPTY_TAIL = dict(msc=1, punct_mask=(0, 0))


def chain_llr(profile, length, seed, ebn0=3.5):
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, (length, profile.payload_bits), dtype=np.uint8)
    codeword = encode(profile, payload)
    return Channel(ebn0, codeword.layout.rate).transmit(codeword.bits, f"stream{seed}")


def decoded(profile, length, llr):
    decoder_input = front_end(profile, length, llr)
    result = decode(profile, decoder_input.systematic, decoder_input.parity)
    return [bytes(block.tobytes()) for block in pack_bits(result.payload[0])]


def retagged(packet, first=None, channel=None):
    return st.Packet(packet.channel if channel is None else channel, packet.first if first is None else first,
                     list(packet.beats), packet.transmission)


def raw_packet(channel, first, sizes, keeps=None):
    """A packet of the given beat byte counts, with keep masks from byte 0 unless given."""
    beats = [st.Beat(bytes(range(16)), st.last_keep(size)) for size in sizes]
    if keeps is not None:
        for beat, keep in zip(beats, keeps):
            beat.keep = keep
    beats[-1].last = True
    return st.Packet(channel, first, beats)


class StreamBench(Bench):
    """A job bench whose decode jobs take their LLRs from the stream."""

    def stream_job(self, profile, length, channel, tag):
        sizes = jm.chain_sizes(profile, length)
        llr = chain_llr(profile, length, tag)
        descriptor = jm.Descriptor(op=jm.OP_DECODE, profile=0, chain_length=length, tag=tag, stream=True,
                                   channel=channel, in_addr=0xDEAD_0000, in_len=0,
                                   out_addr=self.alloc(sizes["decode_out"]),
                                   status_addr=self.alloc(sizes["decode_status"]),
                                   out_len=sizes["decode_out"], status_len=sizes["decode_status"])
        return descriptor, st.packetize(profile, length, llr, channel), llr

    def expect_of(self, tag):
        return next(expect for expect in self.model.expects if expect.record.tag == tag)

    def dropped(self, channel):
        return self.model.read(jm.stream_dropped_reg(channel))[0]


@pytest.fixture
def bench():
    bench = StreamBench()
    bench.model.write(jm.REG_CTRL, 1)
    assert bench.commit(0, default_profile()) & 0xFF02 == jm.COMMIT_STATUS_DONE
    return bench


def check_decoded(bench, tag, profile, length, llr):
    expect = bench.expect_of(tag)
    blocks = decoded(profile, length, llr)
    assert expect.exact and expect.record.code == jm.JOB_OK
    assert [region.expected for region in expect.payload] == blocks
    for region in expect.payload:
        assert bench.memory.read(region.addr, len(region.expected)) == region.expected


# ---------------------------------------------------------------------------
# Packetizing
# ---------------------------------------------------------------------------

def check_packets(profile, length, llr, channel):
    packets = st.packetize(profile, length, llr, channel)
    lengths = st.transmission_lengths(profile, length)
    offsets = jm.transmission_offsets(profile, length)
    assert [offsets[t + 1] - offsets[t] for t in range(length + profile.msc)] == lengths
    assert [packet.transmission for packet in packets] == [t for t, size in enumerate(lengths) if size]
    for packet in packets:
        size = lengths[packet.transmission]
        assert packet.channel == channel and packet.first == (packet.transmission == 0)
        assert len(packet.beats) == -(-size // 16)
        assert all(beat.keep == 0xFFFF and not beat.last for beat in packet.beats[:-1])
        assert packet.beats[-1].last and packet.beats[-1].keep == (1 << (size - 16 * (len(packet.beats) - 1))) - 1
    assert st.chain_bytes(packets) == np.asarray(llr, np.int8).tobytes()
    return packets, lengths


def test_packetize_default():
    profile = default_profile()
    llr = chain_llr(profile, 3, 1)
    packets, lengths = check_packets(profile, 3, llr, 5)
    kept = 2 * profile.geometry.n_par
    assert lengths == [400 + kept] * 3 + [kept]
    print("default profile, L = 3: packets of", lengths, "bytes")


def test_packetize_largest():
    profile = default_profile(**LARGEST)
    llr = chain_llr(profile, 1, 2)
    packets, lengths = check_packets(profile, 1, llr, 15)
    assert lengths[0] == st.STREAM_BYTES_MAX == 3198
    assert len(packets[0].beats) == 200 and packets[0].beats[-1].keep == 0x3FFF
    port = st.StreamPort()
    port.bind(15, "big", lengths)
    assert [port.send(packet).fate for packet in packets] == [st.LOADED, st.LOADED]
    assert port.bound() == 0 and port.dropped[15] == 0
    print("largest transmission:", lengths[0], "bytes in", len(packets[0].beats), "beats")


def test_packetize_punctured():
    profile = default_profile(**PUNCTURED)
    llr = chain_llr(profile, 4, 3)
    _, lengths = check_packets(profile, 4, llr, 0)
    assert lengths[0] == 400 + 160 + 107 and lengths[-1] == 160 + 107
    print("punctured profile: packets of", lengths, "bytes")


def test_packetize_empty_tail():
    profile = default_profile(**EMPTY_TAIL)
    llr = chain_llr(profile, 2, 4)
    packets, lengths = check_packets(profile, 2, llr, 1)
    assert lengths == [400, 400, 0] and len(packets) == 2

    # Load the tail empty and free the channel at the last packet
    port = st.StreamPort()
    port.bind(1, "tail", lengths)
    port.send(packets[0])
    assert port.requests() == 1 << 1
    port.send(packets[1])
    assert port.status() == 0
    assert [(load.transmission, load.status) for load in port.loads] == [(0, st.LOAD_DATA), (1, st.LOAD_DATA),
                                                                         (2, st.LOAD_EMPTY)]
    print("empty tail transmission: no packet, no request, loaded empty")


def test_packetize_rejects_wrong_length():
    profile = default_profile()
    llr = chain_llr(profile, 2, 5)
    with pytest.raises(ValueError):
        st.packetize(profile, 2, llr[:-1], 0)


# ---------------------------------------------------------------------------
# Port and channel table
# ---------------------------------------------------------------------------

def test_request_order_and_release():
    port = st.StreamPort(auto_request=False)
    lengths = [20, 20, 4]
    port.bind(3, "job", lengths)
    assert port.status() == 1 << 3
    assert port.request(3) == 0
    assert port.status() == 1 << 3 | 1 << 19
    with pytest.raises(st.ProtocolError):
        port.request(3)
    assert port.send(raw_packet(3, True, [16, 4])).fate == st.LOADED
    assert port.requests() == 0
    assert port.send(raw_packet(3, False, [16, 4])).fate == st.UNREQUESTED
    assert port.request(3) == 1
    assert port.send(raw_packet(3, False, [16, 4])).fate == st.LOADED
    assert port.request(3) == 2
    outcome = port.send(raw_packet(3, False, [4]))
    assert (outcome.fate, outcome.job, outcome.transmission) == (st.LOADED, "job", 2)
    assert port.status() == 0 and port.dropped[3] == 1
    print("requests in order, channel freed by its last packet")


def test_framing_kinds():
    cases = [
        ("short", raw_packet(2, False, [16, 3]), st.SHORT),
        ("long", raw_packet(2, False, [16, 5]), st.LONG),
        ("long by a beat", raw_packet(2, False, [16, 16, 4]), st.LONG),
        ("keep inside", raw_packet(2, False, [16, 4], keeps=[0x7FFF, 0xF]), st.KEEP),
        ("keep gap", raw_packet(2, False, [16, 4], keeps=[0xFFFF, 0xB]), st.KEEP),
        ("keep zero", raw_packet(2, False, [16, 16, 0]), st.KEEP),
        ("mark", raw_packet(2, True, [16, 4]), st.MARK),
        ("oversize", raw_packet(2, False, [16] * 200 + [1]), st.OVERSIZE),
    ]
    for name, packet, kind in cases:
        port = st.StreamPort()
        port.bind(2, "job", [20, 20, 20])
        assert port.send(raw_packet(2, True, [16, 4])).fate == st.LOADED
        outcome = port.send(packet)
        assert (outcome.fate, outcome.kind, outcome.transmission) == (st.FRAMING, kind, 1), name
        assert port.dropped[2] == 0 and port.requests() == 0 and port.bound() == 1 << 2
        assert [load.status for load in port.loads_of("job")] == [st.LOAD_DATA, st.LOAD_FRAMING, st.LOAD_WITHDRAWN]

        # Drop the rest of the chain as unrequested until the job ends
        assert port.send(raw_packet(2, False, [16, 4])).fate == st.UNREQUESTED
        port.release("job")
        assert port.status() == 0 and port.dropped[2] == 1
        print(f"framing error {st.KIND_NAMES[kind]} ({name}): not counted, request withdrawn")


def test_resynchronization_drop():
    port = st.StreamPort()
    port.bind(0, "job", [20, 20])
    for _ in range(3):
        outcome = port.send(raw_packet(0, False, [16, 4]))
        assert outcome.fate == st.RESYNC and port.requested(0) == 0
    assert port.dropped[0] == 3
    assert port.send(raw_packet(0, True, [16, 4])).fate == st.LOADED
    assert port.requested(0) == 1
    print("three unmarked packets dropped and counted, request held for t = 0")


def test_unrequested_drops():
    port = st.StreamPort()
    for channel in (4, 9, 9, 15):
        assert port.send(raw_packet(channel, channel == 9, [16, 16, 2])).fate == st.UNREQUESTED
    port.bind(9, "job", [8])
    assert port.send(raw_packet(9, True, [8])).fate == st.LOADED
    assert port.send(raw_packet(9, True, [8])).fate == st.UNREQUESTED
    assert port.dropped[4] == 1 and port.dropped[9] == 3 and port.dropped[15] == 1
    print("unrequested packets dropped whole on idle and answered channels")


def test_cut_by_job_stop():
    port = st.StreamPort(auto_drain=False)
    port.bind(6, "job", [40, 40])
    port.send(raw_packet(6, True, [16, 16, 8]))
    for beat in raw_packet(6, False, [16, 16, 8]).beats[:2]:
        assert port.beat(6, False, beat.data, beat.keep, beat.last) is None
    port.stop("job")
    assert port.dropped[6] == 1 and port.requests() == 0
    last = raw_packet(6, False, [16, 16, 8]).beats[2]
    assert port.beat(6, False, last.data, last.keep, last.last).fate == st.CUT
    assert port.dropped[6] == 1 and port.buffered == 1
    print("a packet cut by its job's stop is consumed to TLAST and counted")


def test_buffers_hold_requested_packets_only():
    port = st.StreamPort(auto_drain=False)
    port.bind(0, "a", [20, 20, 20])
    port.bind(1, "b", [20])
    port.send(raw_packet(0, True, [16, 4]))
    port.send(raw_packet(1, True, [16, 4]))
    assert port.buffered == 2 and not port.ready()

    # Unrequested packets wait for a buffer but never take one
    port.drain()
    for channel in (1, 2, 3):
        assert port.send(raw_packet(channel, True, [16, 16, 16, 4])).fate == st.UNREQUESTED
        assert port.buffered == 1 and port.ready()
    assert port.send(raw_packet(0, False, [16, 4])).fate == st.LOADED
    print("both buffers full: the port waits; unrequested packets take no buffer")


def test_reset_clears_port():
    port = st.StreamPort()
    port.send(raw_packet(1, False, [8]))
    port.bind(0, "job", [40, 40])
    first = raw_packet(0, True, [16, 16, 8])
    beat = first.beats[0]
    port.beat(0, True, beat.data, beat.keep, beat.last)
    assert port.dropped[1] == 1 and port.requested(0) == 1
    port.reset()
    assert port.status() == 0 and port.dropped == [0] * 16 and port.buffered == 0

    # Take the rest of the cut packet as a new packet
    rest = st.Packet(0, False, first.beats[1:])
    assert port.send(rest).fate == st.UNREQUESTED and port.dropped[0] == 1
    print("reset frees every channel and loses the cut packet")


# ---------------------------------------------------------------------------
# Descriptors and jobs
# ---------------------------------------------------------------------------

def test_descriptor_fields():
    descriptor = jm.Descriptor(op=jm.OP_DECODE, profile=3, chain_length=7, stream=True, channel=11)
    assert descriptor.control() >> 11 & 0x1F == 1 | 11 << 1
    assert jm.Descriptor.from_bytes(descriptor.to_bytes()) == descriptor
    assert jm.Descriptor.from_bytes(jm.Descriptor(op=jm.OP_DECODE, profile=0, chain_length=1).to_bytes()).stream is False
    model = jm.JobModel(8)
    assert model.read(jm.REG_ID)[0] == jm.ID_VALUE
    assert model.read(jm.REG_STREAM_STATUS) == (0, jm.OKAY)
    assert model.read(jm.stream_dropped_reg(15)) == (0, jm.OKAY)
    assert model.write(jm.REG_STREAM_STATUS, 1) == jm.SLVERR
    assert model.write(jm.stream_dropped_reg(3), 1) == jm.SLVERR
    print("CONTROL[11] STREAM, CONTROL[15:12] CHANNEL, stream registers read-only")


def test_stream_job_matches_memory_input(bench):
    profile = default_profile()
    bench.queue(0, irq_count=0)
    descriptor, packets, llr = bench.stream_job(profile, 4, 7, tag=0x51)
    bench.post(0, [descriptor])
    bench.model.settle()
    assert bench.model.read(jm.REG_STREAM_STATUS)[0] == 1 << 7 | 1 << 23
    bench.model.stream_queue(7, packets)
    bench.model.settle()
    check_decoded(bench, 0x51, profile, 4, llr)
    assert bench.model.read(jm.REG_STREAM_STATUS)[0] == 0 and bench.dropped(7) == 0

    # Same chain from memory
    memory_job, _ = bench.decode_job(profile, 4, tag=0x52, llr=llr)
    bench.post(0, [memory_job])
    bench.model.settle()
    stream_expect, memory_expect = bench.expect_of(0x51), bench.expect_of(0x52)
    assert [r.expected for r in stream_expect.payload] == [r.expected for r in memory_expect.payload]
    assert stream_expect.record.mem_accesses == memory_expect.record.mem_accesses
    print("stream job decodes as the memory job, IN_ADDR and IN_LEN unused")


def test_stream_job_empty_tail(bench):
    profile = default_profile(**EMPTY_TAIL)
    assert bench.commit(0, profile) & 0xFF02 == jm.COMMIT_STATUS_DONE
    bench.queue(0, irq_count=0)
    descriptor, packets, llr = bench.stream_job(profile, 3, 2, tag=0x61)
    bench.model.stream_queue(2, packets)
    bench.post(0, [descriptor])
    bench.model.settle()
    check_decoded(bench, 0x61, profile, 3, llr)
    print("m_sc = 1 with keep masks of zero decodes through the stream")


def test_encode_with_stream_is_bad(bench):
    profile = default_profile()
    bench.queue(0, irq_count=0)
    descriptor, _ = bench.encode_job(profile, 1, tag=0x71)
    descriptor.stream = True
    good, _ = bench.encode_job(profile, 1, tag=0x72)
    bench.post(0, [descriptor, good])
    bench.model.settle()
    assert [e.record.code for e in bench.model.expects] == [jm.JOB_BAD_DESCRIPTOR, jm.JOB_OK]
    assert bench.model.expects[0].record.blocks == 0
    print("encode descriptor with STREAM completes with BAD_DESCRIPTOR, queue goes on")


def test_dispatch_waits_for_channel(bench):
    profile = default_profile()
    for q in range(2):
        bench.queue(q, irq_count=0)
    first, first_packets, first_llr = bench.stream_job(profile, 2, 3, tag=0x81)
    second, second_packets, second_llr = bench.stream_job(profile, 2, 3, tag=0x82)
    behind, _ = bench.encode_job(profile, 1, tag=0x83)
    other, _ = bench.encode_job(profile, 1, tag=0x84)
    bench.post(0, [first, second, behind])
    bench.post(1, [other])
    bench.model.settle()

    # First job stalls on its stream, its queue waits at the second, queue 1 goes on
    assert [e.record.tag for e in bench.model.expects] == [0x84]
    assert bench.model.read(jm.REG_STREAM_STATUS)[0] == 1 << 3 | 1 << 19
    bench.model.stream_queue(3, first_packets[:1])
    bench.model.settle()
    assert [e.record.tag for e in bench.model.expects] == [0x84]
    bench.model.stream_queue(3, first_packets[1:] + second_packets)
    bench.model.settle()
    assert [e.record.tag for e in bench.model.expects] == [0x84, 0x81, 0x82, 0x83]
    check_decoded(bench, 0x81, profile, 2, first_llr)
    check_decoded(bench, 0x82, profile, 2, second_llr)
    assert bench.dropped(3) == 0
    print("a stream job waits at its queue head while its channel is bound")


def test_framing_error_job(bench):
    profile = default_profile()
    bench.queue(0, irq_count=0)
    descriptor, packets, llr = bench.stream_job(profile, 6, 4, tag=0x91)
    bench.post(0, [descriptor])
    bad = st.Packet(4, False, packets[5].beats[:-1] + [st.Beat(packets[5].beats[-1].data, 0x1, True)])
    bench.model.stream_queue(4, packets[:5] + [bad])
    bench.model.settle()
    expect = bench.expect_of(0x91)
    assert expect.codes == (jm.JOB_STREAM_ERROR,) and not expect.exact
    assert (expect.blocks_min, expect.blocks_max) == (0, jm.blocks_before(profile, 6, 5)) == (0, 3)
    blocks = decoded(profile, 6, llr)
    assert [region.expected for region in expect.payload[:3]] == blocks[:3]
    assert bench.dropped(4) == 0 and bench.model.read(jm.REG_STREAM_STATUS)[0] == 0
    print("framing error at t = 5: STREAM_ERROR, up to 3 blocks, not counted")


# ---------------------------------------------------------------------------
# Review cases
# ---------------------------------------------------------------------------

def test_ring_of_three_channels(bench):
    """One queue: 40 blocks on channel 0, 8 on channels 1 and 2, then the next job of each."""
    profile = default_profile()
    bench.queue(0, desc_log2=4, cpl_log2=4, irq_count=0)
    plan = [(0, 40, 0xA0), (1, 8, 0xB1), (2, 8, 0xC2), (0, 2, 0xA3), (1, 2, 0xB4), (2, 2, 0xC5)]
    jobs = {tag: bench.stream_job(profile, length, channel, tag) for channel, length, tag in plan}
    bench.post(0, [jobs[tag][0] for _, _, tag in plan])
    for channel, _, tag in plan:
        bench.model.stream_queue(channel, jobs[tag][1])

    # Unrequested packets on idle channels while channel 0 runs
    idle = [bench.model.stream_push(retagged(jobs[0xB4][1][0], channel=c)) for c in (5, 6, 6)]
    assert all(outcome.fate == st.UNREQUESTED for outcome in idle)
    bench.model.settle(running={0xA0})
    assert [e.record.tag for e in bench.model.expects] == [0xB1, 0xC2]
    assert bench.model.read(jm.REG_STREAM_STATUS)[0] & 0xFFFF == 1 << 0
    assert [bench.model.stream_pending(c) for c in range(3)] == [41 + 3, 3, 3]
    pushed = [bench.model.stream_push(retagged(jobs[0xB4][1][1], channel=c)) for c in (1, 2)]
    assert all(outcome.fate == st.UNREQUESTED for outcome in pushed)

    # Channel 0 frees: every next job runs and the port never held a packet without a job
    bench.model.settle()
    assert [e.record.tag for e in bench.model.expects] == [0xB1, 0xC2, 0xA0, 0xA3, 0xB4, 0xC5]
    for channel, length, tag in plan:
        check_decoded(bench, tag, profile, length, jobs[tag][2])
    assert [bench.dropped(c) for c in range(8)] == [0, 1, 1, 0, 0, 1, 2, 0]
    assert bench.model.read(jm.REG_STREAM_STATUS)[0] == 0 and not bench.model.busy()
    assert all(bench.model.stream_pending(c) == 0 for c in range(3))
    print("ring of channels 0, 1, 2 ran to the end, dropped", [bench.dropped(c) for c in range(8)])


def old_then_new(bench, profile, channel, old_length, tag):
    old, old_packets, _ = bench.stream_job(profile, old_length, channel, tag)
    new, new_packets, new_llr = bench.stream_job(profile, 3, channel, tag + 1)
    return old, old_packets, new, new_packets, new_llr


def finish_with_next_chain(bench, profile, channel, rest, new, new_packets, new_llr, tag):
    """Send the rest of the old chain, then the next chain, to the channel's next job."""
    before = bench.dropped(channel)
    bench.model.stream_queue(channel, rest + new_packets)
    bench.post(0, [new])
    bench.model.settle()
    check_decoded(bench, tag, profile, 3, new_llr)
    assert bench.dropped(channel) - before == len(rest)
    assert bench.model.read(jm.REG_STREAM_STATUS)[0] == 0
    return bench.dropped(channel) - before


def test_chain_after_framing_error(bench):
    profile = default_profile()
    bench.queue(0, irq_count=0)
    old, old_packets, new, new_packets, new_llr = old_then_new(bench, profile, 8, 12, 0x170)
    bench.post(0, [old])
    bad = st.Packet(8, False, old_packets[6].beats + old_packets[6].beats[-1:])
    bench.model.stream_queue(8, old_packets[:6] + [bad])
    bench.model.settle()
    assert bench.expect_of(0x170).codes == (jm.JOB_STREAM_ERROR,)
    dropped = finish_with_next_chain(bench, profile, 8, old_packets[7:], new, new_packets, new_llr, 0x171)
    print(f"framing error at t = 6 of 13: next chain loaded, {dropped} dropped")


def test_chain_after_bus_error(bench):
    profile = default_profile()
    bench.queue(0, irq_count=0)
    old, old_packets, new, new_packets, new_llr = old_then_new(bench, profile, 9, 12, 0x180)
    payload_bytes = profile.payload_bits // 8
    bench.memory.add_write_error(old.out_addr + 4 * payload_bytes, old.out_addr + 4 * payload_bytes + 1)
    bench.post(0, [old])

    # Block 4 is written once transmissions up to 6 are in, so the job stops there
    bench.model.stream_queue(9, old_packets[:7])
    bench.model.settle()
    expect = bench.expect_of(0x180)
    assert expect.codes == (jm.JOB_BUS_ERROR,) and (expect.blocks_min, expect.blocks_max) == (4, 4)
    bench.memory.clear_errors()
    dropped = finish_with_next_chain(bench, profile, 9, old_packets[7:], new, new_packets, new_llr, 0x181)
    print(f"bus error at block 4: next chain loaded, {dropped} dropped")


def test_chain_after_abort(bench):
    profile = default_profile()
    bench.queue(0, irq_count=0)
    old, old_packets, new, new_packets, new_llr = old_then_new(bench, profile, 10, 12, 0x190)
    bench.post(0, [old])
    bench.model.stream_queue(10, old_packets[:5])
    bench.model.settle()
    assert bench.model.read(jm.REG_STREAM_STATUS)[0] == 1 << 10 | 1 << 26

    # Abort the job waiting for transmission 5
    ctrl = jm.queue_reg(0, jm.Q_CTRL)
    assert bench.model.write(ctrl, jm.Q_CTRL_ABORT) == jm.OKAY
    bench.model.settle()
    expect = bench.expect_of(0x190)
    assert expect.codes == (jm.JOB_ABORTED,) and (expect.blocks_min, expect.blocks_max) == (0, 3)
    assert bench.model.read(jm.REG_STREAM_STATUS)[0] == 0
    assert bench.model.write(ctrl, jm.Q_CTRL_ENABLE) == jm.OKAY
    dropped = finish_with_next_chain(bench, profile, 10, old_packets[5:], new, new_packets, new_llr, 0x191)
    print(f"abort at t = 5: next chain loaded, {dropped} dropped")


def test_rest_of_chain_cut_and_unrequested():
    """Packets of a stopped chain: cut while open, unrequested before the next job, resync after."""
    profile = default_profile()
    old = st.packetize(profile, 5, chain_llr(profile, 5, 11), 12)
    new = st.packetize(profile, 2, chain_llr(profile, 2, 12), 12)
    port = st.StreamPort()
    port.bind(12, "old", st.transmission_lengths(profile, 5))
    for packet in old[:2]:
        assert port.send(packet).fate == st.LOADED
    beats = old[2].beats
    for beat in beats[:3]:
        port.beat(12, False, beat.data, beat.keep, beat.last)
    port.release("old")
    for beat in beats[3:]:
        outcome = port.beat(12, False, beat.data, beat.keep, beat.last)
    assert outcome.fate == st.CUT
    assert port.send(old[3]).fate == st.UNREQUESTED
    port.bind(12, "new", st.transmission_lengths(profile, 2))
    assert port.send(old[4]).fate == st.RESYNC
    assert [port.send(packet).fate for packet in new] == [st.LOADED] * 3
    assert port.dropped[12] == 3
    assert b"".join(load.data for load in port.loads_of("new")) == st.chain_bytes(new)
    print("cut, unrequested and resynchronization drops all counted; next chain loaded whole")


def early_end(bench, profile, channel, kind, tag):
    """A stream job of the channel that ends before its transmission 0 packet, and its chain."""
    descriptor, packets, _ = bench.stream_job(profile, 2, channel, tag)
    if kind == "empty":
        descriptor.profile = 5
    elif kind == "length":
        descriptor.out_len -= 1
    return descriptor, packets


@pytest.mark.parametrize("kinds", [("empty",), ("length",), ("empty", "length")])
def test_chain_skipped_after_early_end(bench, kinds):
    """Each job that ends before its chain start costs the channel one whole chain, mark included."""
    profile = default_profile(t_len=128, ih=2)
    assert bench.commit(0, profile) & 0xFF00 == 0
    bench.queue(0, irq_count=0)
    early = [early_end(bench, profile, 5, kind, 0x1A0 + i) for i, kind in enumerate(kinds)]
    new, new_packets, new_llr = bench.stream_job(profile, 2, 5, 0x1AF)
    old_packets = [packet for _, packets in early for packet in packets]
    bench.model.stream_queue(5, old_packets + new_packets)
    bench.post(0, [descriptor for descriptor, _ in early] + [new])
    bench.model.settle()
    codes = {"empty": jm.JOB_PROFILE_EMPTY, "length": jm.JOB_LENGTH_ERROR}
    assert [bench.expect_of(0x1A0 + i).record.code for i in range(len(kinds))] == [codes[k] for k in kinds]
    check_decoded(bench, 0x1AF, profile, 2, new_llr)
    fates = [outcome.fate for outcome in bench.model.stream.outcomes]
    skipped = [st.SKIPPED] + [st.RESYNC] * (len(early[0][1]) - 1)
    assert fates == skipped * len(kinds) + [st.LOADED] * len(new_packets)
    assert bench.dropped(5) == len(old_packets) and bench.model.stream.skips[5] == 0
    print(f"{' and '.join(kinds)} before the chain start: {len(kinds)} chains skipped, next chain loaded")


def test_chain_skipped_after_abort_at_start(bench):
    profile = default_profile(t_len=128, ih=2)
    assert bench.commit(0, profile) & 0xFF00 == 0
    bench.queue(0, irq_count=0)
    old, old_packets, new, new_packets, new_llr = old_then_new(bench, profile, 6, 2, 0x1B0)
    bench.post(0, [old])
    bench.model.settle()
    assert bench.model.read(jm.REG_STREAM_STATUS)[0] == 1 << 6 | 1 << 22

    # Abort the job while it waits for transmission 0
    ctrl = jm.queue_reg(0, jm.Q_CTRL)
    assert bench.model.write(ctrl, jm.Q_CTRL_ABORT) == jm.OKAY
    bench.model.settle()
    assert bench.expect_of(0x1B0).codes == (jm.JOB_ABORTED,)
    assert bench.model.stream.skips[6] == 1
    assert bench.model.write(ctrl, jm.Q_CTRL_ENABLE) == jm.OKAY
    dropped = finish_with_next_chain(bench, profile, 6, old_packets, new, new_packets, new_llr, 0x1B1)
    assert dropped == len(old_packets)
    print(f"abort before the chain start: whole chain of {dropped} packets skipped, next chain loaded")


def test_mark_skipped_with_request_high():
    profile = default_profile()
    old = st.packetize(profile, 2, chain_llr(profile, 2, 21), 13)
    new = st.packetize(profile, 2, chain_llr(profile, 2, 22), 13)
    port = st.StreamPort()
    port.skip_chain(13)
    port.bind(13, "new", st.transmission_lengths(profile, 2))
    outcome = port.send(old[0])
    assert outcome.fate == st.SKIPPED and port.requested(13) == 0
    assert [port.send(packet).fate for packet in old[1:]] == [st.RESYNC] * (len(old) - 1)
    assert [port.send(packet).fate for packet in new] == [st.LOADED] * len(new)
    assert port.dropped[13] == len(old)
    print("the owed chain's mark is dropped with the request still high")
