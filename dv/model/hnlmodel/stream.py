"""Stream input port and channel table"""

import dataclasses

import numpy as np

from .profile import ChainLayout

STREAM_CHANNELS = 16
STREAM_BYTES_MAX = 3198
STREAM_BUFFERS = 2
BEAT_BYTES = 16
FULL_KEEP = (1 << BEAT_BYTES) - 1
COUNT_MASK = 0xFFFFFFFF

# Framing error kinds
SHORT = 0
LONG = 1
KEEP = 2
MARK = 3
OVERSIZE = 4
KIND_NAMES = ("short", "long", "keep", "mark", "oversize")

# Packet fates
LOADED = "loaded"
UNREQUESTED = "unrequested"
RESYNC = "resync"
SKIPPED = "skipped"
FRAMING = "framing"
CUT = "cut"
COUNTED = (UNREQUESTED, RESYNC, SKIPPED, CUT)

# Load status
LOAD_DATA = 0
LOAD_EMPTY = 1
LOAD_FRAMING = 2
LOAD_WITHDRAWN = 3


class ProtocolError(Exception):
    """An event that the front end or the source must never present."""


@dataclasses.dataclass
class Beat:
    data: bytes
    keep: int = FULL_KEEP
    last: bool = False


@dataclasses.dataclass
class Packet:
    channel: int
    first: bool
    beats: list
    transmission: int = None

    @property
    def data(self):
        out = bytearray()
        for beat in self.beats:
            out += bytes(byte for i, byte in enumerate(beat.data) if beat.keep >> i & 1)
        return bytes(out)


def last_keep(count):
    return (1 << count) - 1


def beats_of(data):
    """Split bytes into beats of 16, the last one padded with zeros and kept from byte 0."""
    data = bytes(data)
    if not data:
        raise ValueError("a packet carries at least one byte")
    beats = []
    for start in range(0, len(data), BEAT_BYTES):
        chunk = data[start:start + BEAT_BYTES]
        beats.append(Beat(chunk.ljust(BEAT_BYTES, b"\0"), last_keep(len(chunk)), False))
    beats[-1].last = True
    return beats


def transmission_lengths(profile, chain_length):
    """B_t of every transmission: T systematic bytes while t < L, then the kept parity K_0 + K_1."""
    kept = profile.geometry.kept_count
    parity = int(kept[0]) + int(kept[1])
    return [(profile.t_len if t < chain_length else 0) + parity for t in range(chain_length + profile.msc)]


def packetize(profile, chain_length, llr, channel):
    """Packets of one chain for a channel, one per transmission that carries bytes.

    The bytes are cut from the memory input at the transmission lengths and checked
    against the chain layout, which places every kept bit of a transmission.
    """
    llr = np.asarray(llr, np.int8)
    layout = ChainLayout(profile, chain_length)
    kept = profile.geometry.kept
    lengths = transmission_lengths(profile, chain_length)
    if sum(lengths) != layout.stream_length or llr.size != layout.stream_length:
        raise ValueError(f"{llr.size} LLR bytes, the chain holds {layout.stream_length}")

    # Rebuild each transmission from the depunctured buffer
    depunctured = layout.depuncture(llr)
    packets = []
    offset = 0
    for t, length in enumerate(lengths):
        data = llr[offset:offset + length].tobytes()
        parts = [depunctured[layout.systematic[t]]] if t < chain_length else []
        parts += [depunctured[layout.parity[c, t][kept[c]]] for c in range(2)]
        if np.concatenate(parts).astype(np.int8).tobytes() != data:
            raise ValueError(f"transmission {t} does not match the chain layout")
        offset += length
        if length:
            packets.append(Packet(channel, t == 0, beats_of(data), t))
    return packets


def chain_bytes(packets):
    return b"".join(packet.data for packet in packets)


@dataclasses.dataclass
class Load:
    """One transmission of a bound job as the front end receives it."""
    job: object
    channel: int
    transmission: int
    status: int
    data: bytes = b""


@dataclasses.dataclass
class Outcome:
    """The fate of one packet on the port."""
    channel: int
    fate: str
    job: object = None
    transmission: int = None
    kind: int = None
    count: int = 0

    @property
    def counted(self):
        return self.fate in COUNTED


@dataclasses.dataclass
class Binding:
    job: object
    lengths: list
    next: int = 0
    request: int = None
    stopped: bool = False


@dataclasses.dataclass
class Reception:
    channel: int
    fate: str
    binding: Binding = None
    transmission: int = None
    kind: int = None
    count: int = 0
    beats: int = 0
    keep_error: bool = False
    data: bytearray = dataclasses.field(default_factory=bytearray)


class StreamPort:
    """Event-order model of the stream port, its channel table and its packet buffers.

    Events are applied in the order the testbench sees them. The loader is taken to
    ask for a job's next transmission the moment the previous packet starts, and a
    framing error stops its job at once. A stream job that ends before the packet of
    its transmission 0 has started, bound or not, leaves its channel one whole chain
    to skip: the next marked packet of the channel and the unmarked rest behind it
    are dropped and counted. Use auto_request=False and request() to
    raise requests where the testbench sees them instead. With auto_drain the front
    end empties a buffer as soon as its packet is complete, else drain() does.
    """

    def __init__(self, auto_request=True, auto_drain=True):
        self.auto_request = auto_request
        self.auto_drain = auto_drain
        self.reset()

    def reset(self):
        self.bindings = [None] * STREAM_CHANNELS
        self.dropped = [0] * STREAM_CHANNELS
        self.skips = [0] * STREAM_CHANNELS
        self.reception = None
        self.loads = []
        self.outcomes = []
        self.buffered = 0

    # -- channel table ---------------------------------------------------------

    def bind(self, channel, job, lengths):
        if self.bindings[channel] is not None:
            raise ProtocolError(f"channel {channel} is bound to job {self.bindings[channel].job}")
        if not any(lengths):
            raise ProtocolError("a stream job has a transmission with bytes")
        self.bindings[channel] = Binding(job, list(lengths))
        if self.auto_request:
            self.request(channel)

    def request(self, channel):
        """Raise the request for the job's next transmission with bytes; returns t.

        Transmissions with no bytes on the way are loaded empty at once.
        """
        binding = self.bindings[channel]
        if binding is None or binding.stopped:
            raise ProtocolError(f"request on channel {channel} without a running job")
        if binding.request is not None:
            raise ProtocolError(f"channel {channel} already asks for transmission {binding.request}")
        while binding.next < len(binding.lengths) and binding.lengths[binding.next] == 0:
            self.loads.append(Load(binding.job, channel, binding.next, LOAD_EMPTY))
            binding.next += 1
        if binding.next == len(binding.lengths):
            raise ProtocolError(f"job {binding.job} has no transmission left to ask for")
        binding.request = binding.next
        return binding.request

    def skip_chain(self, channel):
        """A stream job of the channel ended before its transmission 0 packet started."""
        self.skips[channel] += 1

    def stop(self, job):
        """The job stops: withdraw its request and cut its packet in reception."""
        channel = self.channel_of(job)
        if channel is None:
            return
        binding = self.bindings[channel]
        if not binding.stopped and binding.next == 0:
            self.skip_chain(channel)
        binding.stopped = True
        if binding.request is not None:
            self.loads.append(Load(job, channel, binding.request, LOAD_WITHDRAWN))
            binding.request = None
        packet = self.reception
        if packet is not None and packet.binding is binding and packet.fate == LOADED:
            packet.fate = CUT
            self.loads.append(Load(job, channel, packet.transmission, LOAD_WITHDRAWN))
            self._count(channel)

    def release(self, job):
        """The job ended: free its channel."""
        self.stop(job)
        channel = self.channel_of(job)
        if channel is not None:
            self.bindings[channel] = None

    def channel_of(self, job):
        return next((c for c, b in enumerate(self.bindings) if b is not None and b.job == job), None)

    def bound(self):
        return sum(1 << c for c, binding in enumerate(self.bindings) if binding is not None)

    def requests(self):
        return sum(1 << c for c, b in enumerate(self.bindings) if b is not None and b.request is not None)

    def status(self):
        """STREAM_STATUS: bound channels in [15:0], request bits in [31:16]."""
        return self.bound() | self.requests() << 16

    def requested(self, channel):
        """Transmission that the channel asks for, or None."""
        binding = self.bindings[channel]
        return None if binding is None else binding.request

    # -- packet buffers ----------------------------------------------------------

    def ready(self):
        """Whether the port takes the next beat now."""
        return self.reception is not None or self.buffered < STREAM_BUFFERS

    def drain(self):
        """The front end has consumed the oldest buffered packet."""
        if self.buffered == 0:
            raise ProtocolError("no complete packet is buffered")
        self.buffered -= 1

    # -- port ----------------------------------------------------------------------

    def beat(self, dest, user, data, keep, last):
        """Take one beat; returns the packet's Outcome on its last beat, else None."""
        if not self.ready():
            raise ProtocolError("the port takes no beat while both buffers are full")
        if self.reception is None:
            self.reception = self._start(dest, user)
        packet = self.reception
        if dest != packet.channel:
            raise ProtocolError("TDEST changed within a packet")
        self._collect(packet, bytes(data), keep, last)
        if not last:
            return None
        self.reception = None
        return self._finish(packet)

    def send(self, packet):
        """Send a whole packet; returns its Outcome."""
        outcome = None
        for beat in packet.beats:
            outcome = self.beat(packet.channel, packet.first, beat.data, beat.keep, beat.last)
        if outcome is None:
            raise ProtocolError("a packet ends with TLAST")
        return outcome

    def _start(self, channel, user):
        binding = self.bindings[channel]
        t = None if binding is None else binding.request

        # A marked packet owed to a job that ended early starts a chain to skip, and any
        # request stays high
        if user and self.skips[channel]:
            self.skips[channel] -= 1
            self._count(channel)
            return Reception(channel, SKIPPED, binding, t)
        if t is None:
            self._count(channel)
            return Reception(channel, UNREQUESTED)
        if t == 0 and not user:
            self._count(channel)
            return Reception(channel, RESYNC, binding, t)

        # Answer the request
        binding.request = None
        binding.next = t + 1
        if t > 0 and user:
            packet = Reception(channel, FRAMING, binding, t, kind=MARK)
        else:
            packet = Reception(channel, LOADED, binding, t)
        if self.auto_request and not binding.stopped and any(binding.lengths[t + 1:]):
            self.request(channel)
        return packet

    def _collect(self, packet, data, keep, last):
        packet.beats += 1
        if last:
            good = keep != 0 and keep & (keep + 1) == 0
        else:
            good = keep == FULL_KEEP
        packet.keep_error |= not good
        count = bin(keep & FULL_KEEP).count("1")
        if packet.fate == LOADED and packet.count + count <= STREAM_BYTES_MAX:
            packet.data += bytes(byte for i, byte in enumerate(data) if keep >> i & 1)
        packet.count += count

    def _finish(self, packet):
        channel, binding, t = packet.channel, packet.binding, packet.transmission
        if packet.fate == LOADED:
            expected = binding.lengths[t]
            if packet.keep_error:
                packet.kind = KEEP
            elif packet.count > STREAM_BYTES_MAX:
                packet.kind = OVERSIZE
            elif packet.count < expected:
                packet.kind = SHORT
            elif packet.count > expected:
                packet.kind = LONG
            if packet.kind is not None:
                packet.fate = FRAMING
        job = None if binding is None else binding.job
        if packet.fate == FRAMING:
            self.loads.append(Load(job, channel, t, LOAD_FRAMING))
            self.stop(job)
        elif packet.fate == LOADED:
            self.loads.append(Load(job, channel, t, LOAD_DATA, bytes(packet.data)))
            self.buffered += 0 if self.auto_drain else 1
        if packet.fate in (LOADED, FRAMING) and not any(binding.lengths[t + 1:]):
            self._finish_intake(channel, binding)
        outcome = Outcome(channel, packet.fate, job if packet.fate in (LOADED, FRAMING, CUT) else None, t,
                          packet.kind, packet.count)
        self.outcomes.append(outcome)
        return outcome

    def _finish_intake(self, channel, binding):
        """Load the empty tail transmissions and free the channel after the last packet."""
        if not binding.stopped:
            for t in range(binding.next, len(binding.lengths)):
                self.loads.append(Load(binding.job, channel, t, LOAD_EMPTY))
            binding.next = len(binding.lengths)
        if self.bindings[channel] is binding:
            self.bindings[channel] = None

    def _count(self, channel):
        self.dropped[channel] = (self.dropped[channel] + 1) & COUNT_MASK

    # -- results ---------------------------------------------------------------------

    def loads_of(self, job):
        return [load for load in self.loads if load.job == job]

    def taken(self, job):
        """Transmissions of the job loaded so far with data or empty, in order."""
        return [load for load in self.loads_of(job) if load.status in (LOAD_DATA, LOAD_EMPTY)]
