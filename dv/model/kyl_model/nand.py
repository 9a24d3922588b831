"""Channel sequencers behind the sense request port, as the testbench sees them."""

import collections
from dataclasses import dataclass, field

import numpy as np
from cocotbext.axi import AxiStreamFrame

from .block import BEAT_TAG, SENSE_REQ, bits_to_beats

BEAT_BYTES = 64


@dataclass
class Fault:
    """One deviation from a clean packet.

    short: the packet ends amount beats early. long: amount extra beats, tlast on the last.
    fail: read_fail on beat index amount. stale: a copy with a wrong epoch (or sequence, with
    field "seq") goes ahead of the real packet. dup: a copy follows the real one. hold: the packet
    waits until release() names it.
    """
    kind: str
    amount: int = 1
    field: str = "epoch"


@dataclass
class Packet:
    request: dict
    beats: list
    channel: int
    ready_cycle: int
    kind: str = "data"
    faults: list = field(default_factory=list)
    expected_beats: int = 0
    sent: int = 0
    accepted: int = 0
    end_cycle: int = None
    first_cycle: int = None
    held: bool = False

    @property
    def read_error(self):
        return any(f.kind in ("short", "long", "fail") for f in self.faults)


class SenseSequencer:
    """Takes sense requests with random backpressure and returns each one as a packet of beats
    on the AXI4-Stream source; packets of different channels interleave beat by beat."""

    def __init__(self, dut, source, rng, data=None, channels=16, ready_probability=0.7,
                 latency=(0, 40), beat_interval=1):
        self.dut = dut
        self.source = source
        self.rng = rng
        self.data = data
        self.channels = channels
        self.ready_probability = ready_probability
        self.latency = latency
        self.beat_interval = beat_interval
        self.vectors = {}
        self.fault_for = lambda request: []
        self.on_request = None
        self.on_packet_end = None
        self.reset()

    def reset(self):
        self.queues = [collections.deque() for _ in range(self.channels)]
        self.next_beat = [0] * self.channels
        self.in_flight = collections.deque()
        self.held = []
        self.requests = []
        self.drops_low = 0
        self.drops_high = 0
        self.ready = 0
        self.turn = 0

    # request port
    def drive_ready(self):
        self.ready = int(self.rng.random() < self.ready_probability)
        self.dut.sreq_ready.value = self.ready

    def take_request(self, word, cycle):
        request = SENSE_REQ.unpack(word)
        request["cycle"] = cycle
        self.requests.append(request)
        faults = list(self.fault_for(request) or [])
        bits = self.serve(request)
        if self.on_request is not None:
            self.on_request(request, bits, faults)
        self.schedule(request, bits, faults, cycle)
        return request

    def serve(self, request):
        key = (request["die"], request["page"], request["offset_idx"], request["sense_idx"])
        if key in self.vectors:
            return self.vectors[key]
        if self.data is None:
            raise LookupError(f"no data for sense request {key}")
        return self.data(request)

    def tag(self, request, read_fail=0, **override):
        values = dict(read_fail=read_fail, epoch=request["epoch"], seq=request["seq"],
                      sense_idx=request["sense_idx"], slot=request["slot"])
        values.update(override)
        return BEAT_TAG.pack(values)

    def latency_of(self, request):
        if callable(self.latency):
            return int(self.latency(request))
        low, high = self.latency
        return int(self.rng.integers(low, high + 1))

    def schedule(self, request, bits, faults, cycle):
        count = request["beats"]
        words = bits_to_beats(np.asarray(bits, dtype=np.uint8)[:count * 512], count)
        channel = request["die"] % self.channels
        ready = cycle + self.latency_of(request)
        kinds = {f.kind: f for f in faults}

        if "stale" in kinds:
            fault = kinds["stale"]
            if fault.field == "seq":
                tag = self.tag(request, seq=(request["seq"] - 1) & 0xF)
            else:
                tag = self.tag(request, epoch=(request["epoch"] + 1) & 0xFF)
            beats = [(w, tag, k == count - 1) for k, w in enumerate(words)]
            self.queue(Packet(request, beats, channel, ready, kind="stale"), drops=(count, count))

        tag = self.tag(request)
        beats = [(w, tag, k == count - 1) for k, w in enumerate(words)]
        drops = (0, 0)
        if "short" in kinds:
            cut = max(1, count - kinds["short"].amount)
            beats = beats[:cut]
            beats[-1] = (beats[-1][0], tag, True)
        if "long" in kinds:
            extra = kinds["long"].amount
            beats = [(w, t, False) for w, t, _ in beats]
            beats += [(int(self.rng.integers(0, 1 << 62)), tag, k == extra - 1)
                      for k in range(extra)]
            drops = (extra, extra)
        if "fail" in kinds:
            index = min(kinds["fail"].amount, len(beats) - 1)
            word, _, last = beats[index]
            beats[index] = (word, self.tag(request, read_fail=1), last)
        packet = Packet(request, beats, channel, ready, faults=faults, expected_beats=count)
        packet.held = "hold" in kinds
        self.queue(packet, drops=drops)

        if "dup" in kinds:
            copy = Packet(request, list(beats), channel, ready, kind="dup")
            self.queue(copy, drops=(len(beats), len(beats)))

    def queue(self, packet, drops=(0, 0)):
        packet.drops = drops
        if packet.held:
            self.held.append(packet)
        else:
            self.queues[packet.channel].append(packet)

    def inject(self, packet, drops):
        """Queue a packet built by a test, with the number of its beats ingest must drop."""
        self.queue(packet, drops=drops)

    def release(self, predicate=lambda packet: True):
        keep = []
        for packet in self.held:
            if predicate(packet):
                packet.held = False
                self.queues[packet.channel].append(packet)
            else:
                keep.append(packet)
        self.held = keep

    # ingest
    def feed(self, cycle):
        """Hand the next beat to the stream source, keeping its queue short so that the order of
        beats on the port is decided here."""
        if self.source.count() >= 2:
            return
        candidates = [c for c in range(self.channels)
                      if self.queues[c] and self.queues[c][0].ready_cycle <= cycle
                      and self.next_beat[c] <= cycle]
        if not candidates:
            return
        channel = candidates[int(self.rng.integers(len(candidates)))]
        packet = self.queues[channel][0]
        word, tag, last = packet.beats[packet.sent]
        packet.sent += 1
        if packet.sent == len(packet.beats):
            self.queues[channel].popleft()
        self.next_beat[channel] = cycle + self.beat_interval
        self.in_flight.append((packet, packet.sent - 1))
        frame = self.source_frame(word, tag, last)
        self.source.send_nowait(frame)

    def source_frame(self, word, tag, last):
        return AxiStreamFrame(word.to_bytes(BEAT_BYTES, "little"), tuser=tag, tdest=int(last))

    def beat_accepted(self, cycle):
        """A beat left on the port. A data packet ends at its tlast or at its beat number beats,
        whichever comes first."""
        packet, index = self.in_flight.popleft()
        if packet.first_cycle is None:
            packet.first_cycle = cycle
        packet.accepted += 1
        last = packet.accepted == len(packet.beats)
        if packet.end_cycle is None and (last or index == packet.expected_beats - 1):
            packet.end_cycle = cycle
            if self.on_packet_end is not None and packet.kind == "data":
                self.on_packet_end(packet, cycle)
        if last:
            self.drops_low += packet.drops[0]
            self.drops_high += packet.drops[1]
        return packet

    def idle(self):
        return (not self.in_flight and not self.held and not any(self.queues)
                and self.source.count() == 0)

    def pending(self):
        return sum(len(q) for q in self.queues) + len(self.held) + len(self.in_flight)
