"""Host memory behind the AXI4 master port."""

import random
from collections import deque
from dataclasses import dataclass, field

from cocotbext.axi.memory import Memory
from cocotbext.axi.sparse_memory import SparseMemory

from sb_types import AXI_DATA_BYTES, AXI_BEAT_SIZE, AXI_OKAY

PAGE_BYTES = 4096
BURST_INCR = 1


class ProtocolError(Exception):
    pass


class PatternMemory(SparseMemory):
    """Sparse memory whose untouched pages hold a fixed pseudo-random pattern.

    Every line of every table then has distinct content without a preload, and
    the reference model reads the same bytes before a line is first cached.
    """

    def __init__(self, size=2**63 - 1, seed=1):
        super().__init__(size)
        self.seed = seed

    def _page(self, page_address):
        block = self.segs.get(page_address)
        if block is None:
            block = bytearray(random.Random(self.seed * 0x9E3779B97F4A7C15 ^ page_address).randbytes(PAGE_BYTES))
            self.segs[page_address] = block
        return block

    def read(self, address, length, **kwargs):
        data = bytearray()
        while length > 0:
            offset = address & (PAGE_BYTES - 1)
            chunk = min(PAGE_BYTES - offset, length)
            data.extend(self._page(address - offset)[offset:offset + chunk])
            address += chunk
            length -= chunk
        return bytes(data)

    def write(self, address, data, **kwargs):
        position = 0
        length = len(data)
        while length > 0:
            offset = address & (PAGE_BYTES - 1)
            chunk = min(PAGE_BYTES - offset, length)
            self._page(address - offset)[offset:offset + chunk] = data[position:position + chunk]
            address += chunk
            position += chunk
            length -= chunk


@dataclass
class ReadBurst:
    axi_id: int
    address: int
    beats: int
    accepted: int
    ready_at: int
    resp: int
    data: list = field(default_factory=list)
    sent: int = 0


@dataclass
class WriteBurst:
    axi_id: int
    address: int
    beats: int
    accepted: int
    resp: int = AXI_OKAY
    data: list = field(default_factory=list)
    strobes: list = field(default_factory=list)
    done_at: int = None


@dataclass
class ErrorRule:
    kind: str
    match: object
    resp: int
    count: int


class HostMemoryCore:
    """Cycle-stepped host memory: latencies, ordering, interleaving and errors.

    Reads return after 100 to 600 cycles (or a fixed latency), out of order
    across IDs and in order within one ID. Beats of different IDs interleave
    when interleave is set. Write data is applied when the B response is
    issued, and anything in flight at reset is dropped. With write_order set
    to "newest", writes of different IDs get their B (and reach memory)
    youngest first, and with "random" in any order among those due.
    """

    def __init__(self, rng=None, read_latency=(100, 600), write_latency=(100, 600),
                 interleave=True, beat_gap=0.0, memory=None):
        self.rng = rng or random.Random(1)
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.interleave = interleave
        self.beat_gap = beat_gap
        self.memory = memory if memory is not None else Memory(mem=PatternMemory())
        self.rules = []
        self.holds = []
        self.write_order = "oldest"
        self.protocol_errors = []
        self.reset()

    # configuration
    def set_fixed_latency(self, cycles):
        self.read_latency = (cycles, cycles)
        self.write_latency = (cycles, cycles)

    def inject(self, kind, resp, match=lambda burst: True, count=1):
        """Give the next count matching read or write bursts the response resp."""
        rule = ErrorRule(kind, match, resp, count)
        self.rules.append(rule)
        return rule

    def delay_reads(self, match, cycles, count=1):
        """Give the next count matching reads this latency instead of a drawn one."""
        rule = ErrorRule("latency", match, cycles, count)
        self.rules.append(rule)
        return rule

    def hold_writes(self, match):
        """Keep the B of matching writes back until release() is called with the same match."""
        self.holds.append(match)
        return match

    def release(self, match):
        self.holds.remove(match)

    def _held(self, write):
        return bool(self.holds) and any(match(write) for match in self.holds)

    def _error_for(self, kind, burst):
        for rule in self.rules:
            if rule.kind == kind and rule.count > 0 and rule.match(burst):
                rule.count -= 1
                return rule.resp
        return AXI_OKAY

    def _latency(self, bounds):
        low, high = bounds
        return low if low == high else self.rng.randint(low, high)

    def reset(self):
        self.read_queues = {}
        self.current_read = None
        self.writes = deque()
        self.next_due = None
        self.write_beats = deque()
        self.completed_writes = []

    # checks common to both directions
    def _check_burst(self, channel, address, length, size, burst):
        beats = length + 1
        if size != AXI_BEAT_SIZE:
            self.protocol_errors.append(f"{channel}: size {size}, expected {AXI_BEAT_SIZE}")
        if burst != BURST_INCR:
            self.protocol_errors.append(f"{channel}: burst type {burst}, expected INCR")
        if address % AXI_DATA_BYTES:
            self.protocol_errors.append(f"{channel}: address {address:#x} not beat aligned")
        if (address & (PAGE_BYTES - 1)) + beats * AXI_DATA_BYTES > PAGE_BYTES:
            self.protocol_errors.append(f"{channel}: burst at {address:#x} of {beats} beats crosses 4 KB")
        return beats

    # read side
    def accept_ar(self, cycle, axi_id, address, length, size=AXI_BEAT_SIZE, burst=BURST_INCR):
        beats = self._check_burst("AR", address, length, size, burst)
        read = ReadBurst(axi_id, address, beats, cycle, cycle + self._latency(self.read_latency), AXI_OKAY)
        read.resp = self._error_for("read", read)
        for rule in self.rules:
            if rule.kind == "latency" and rule.count > 0 and rule.match(read):
                rule.count -= 1
                read.ready_at = cycle + rule.resp
                break

        # Data is taken when the read is accepted, so a read issued ahead of
        # the write it depends on returns the old bytes.
        raw = self.memory.read(address, beats * AXI_DATA_BYTES)
        read.data = [raw[i * AXI_DATA_BYTES:(i + 1) * AXI_DATA_BYTES] for i in range(beats)]
        self.read_queues.setdefault(axi_id, deque()).append(read)
        return read

    def reads_in_flight(self):
        return sum(len(queue) for queue in self.read_queues.values())

    def next_r(self, cycle):
        """Return (id, data, resp, last) for the beat to present, or None."""
        if self.beat_gap and self.rng.random() < self.beat_gap:
            return None
        if not self.interleave and self.current_read is not None:
            read = self.current_read
        else:
            eligible = [queue[0] for queue in self.read_queues.values()
                        if queue and queue[0].ready_at <= cycle]
            if not eligible:
                return None
            if self.interleave:
                read = self.rng.choice(eligible)
            else:
                read = min(eligible, key=lambda burst: (burst.ready_at, burst.accepted))
        beat = read.data[read.sent]
        read.sent += 1
        last = read.sent == read.beats
        if last:
            self.read_queues[read.axi_id].popleft()
            self.current_read = None
        else:
            self.current_read = read
        return read.axi_id, beat, read.resp, last

    # write side
    def accept_aw(self, cycle, axi_id, address, length, size=AXI_BEAT_SIZE, burst=BURST_INCR):
        beats = self._check_burst("AW", address, length, size, burst)
        write = WriteBurst(axi_id, address, beats, cycle)
        self.writes.append(write)
        self._pair_write_data(cycle)
        return write

    def accept_w(self, cycle, data, strobe, last):
        self.write_beats.append((bytes(data), strobe, last))
        self._pair_write_data(cycle)

    def _pair_write_data(self, cycle):
        # W carries no ID, so data goes to the oldest write still short of beats
        for write in self.writes:
            if write.done_at is None:
                break
        else:
            return
        while self.write_beats and len(write.data) < write.beats:
            data, strobe, last = self.write_beats.popleft()
            write.data.append(data)
            write.strobes.append(strobe)
            if last != (len(write.data) == write.beats):
                self.protocol_errors.append(
                    f"W: WLAST {int(last)} on beat {len(write.data)} of {write.beats} for ID {write.axi_id:#x}")
        if len(write.data) == write.beats:
            write.done_at = cycle + self._latency(self.write_latency)
            if self.next_due is None or write.done_at < self.next_due:
                self.next_due = write.done_at
            write.resp = self._error_for("write", write)
            self._pair_write_data(cycle)

    def writes_in_flight(self):
        return len(self.writes)

    def next_b(self, cycle):
        """Return (id, resp) of a write that has completed, or None."""
        if self.next_due is None or self.next_due > cycle:
            return None
        blocked = set()
        heads = []
        for write in self.writes:
            if write.done_at is None:
                break
            if write.axi_id in blocked:
                continue
            blocked.add(write.axi_id)
            if not self._held(write):
                heads.append(write)

        # Youngest first makes an older write wait while a younger one of another ID is pending
        if self.write_order == "newest":
            heads = heads[-1:]
        ready = [write for write in heads if write.done_at <= cycle]
        if not ready:
            return None
        write = self.rng.choice(ready) if self.write_order == "random" else ready[0]
        self.writes.remove(write)
        self.next_due = min((other.done_at for other in self.writes if other.done_at is not None), default=None)
        if write.resp == AXI_OKAY:
            self._apply(write)
        self.completed_writes.append(write)
        return write.axi_id, write.resp

    def _apply(self, write):
        for position, (data, strobe) in enumerate(zip(write.data, write.strobes)):
            base = write.address + position * AXI_DATA_BYTES
            if strobe == (1 << AXI_DATA_BYTES) - 1:
                self.memory.write(base, data)
                continue
            old = bytearray(self.memory.read(base, AXI_DATA_BYTES))
            for byte in range(AXI_DATA_BYTES):
                if (strobe >> byte) & 1:
                    old[byte] = data[byte]
            self.memory.write(base, bytes(old))
