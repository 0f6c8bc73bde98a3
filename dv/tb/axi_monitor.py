"""Host port rules and line events, from the AXI handshakes of sb_top."""

from collections import deque
from dataclasses import dataclass, field

from sb_types import AXI_DATA_BYTES, AXI_OKAY, CACHE_BY_CTX, PID_WIDTH

PAGE_BYTES = 4096


@dataclass
class LineTransfer:
    cache: str
    axi_id: int
    line: int
    address: int
    beats_expected: int
    first_cycle: int
    pieces: list = field(default_factory=list)
    beats: int = 0
    data: list = field(default_factory=list)
    error: int = AXI_OKAY
    last_cycle: int = None
    b_count: int = 0


class AxiRules:
    """Checks the rules the block promises on its host port.

    The caller feeds it every handshake with its cycle. Complete fills and
    write-backs go to the listeners as line events.
    """

    def __init__(self, model):
        self.model = model
        self.errors = []
        self.fill_listeners = []
        self.writeback_listeners = []
        self.internal_readers = []
        self.internal_reads = []
        self.stats = {"reads": 0, "writes": 0, "split_reads": 0, "split_writes": 0,
                      "interleaved_beats": 0, "read_errors": 0, "write_errors": 0}
        self.reset()

    def reset(self):
        self.reads_by_id = {}
        self.reads_by_line = {}
        self.writes_by_id = {}
        self.writes_by_line = {}
        self.write_order = deque()
        self.w_beats = deque()
        self.last_r_id = None
        self.r_open = set()

    def _fail(self, text):
        self.errors.append(text)

    def _split(self, axi_id):
        cfg = CACHE_BY_CTX.get(axi_id >> PID_WIDTH)
        return cfg, axi_id & ((1 << PID_WIDTH) - 1)

    # AR
    def ar(self, cycle, axi_id, address, length):
        cfg, pid = self._split(axi_id)
        if cfg is None:
            self._fail(f"cycle {cycle}: AR with ID {axi_id:#x} names no cache")
            return
        if pid >= cfg.pids:
            self._fail(f"cycle {cycle}: AR ID {axi_id:#x} carries PID {pid}, {cfg.name} has {cfg.pids}")
        beats = length + 1
        open_read = self.reads_by_id.get(axi_id)
        if open_read is not None and open_read.beats_expected > sum(p[1] for p in open_read.pieces):
            self._check_continuation(cycle, "AR", open_read, address)
            open_read.pieces.append((address, beats))
            self._check_piece(cycle, "AR", open_read, address, beats)
            return
        if open_read is not None:
            self._fail(f"cycle {cycle}: AR reuses ID {axi_id:#x} before its previous read of line "
                       f"{open_read.line:#x} has returned every beat")
        model = self.model[cfg.name]
        line = model.line_of_address(address)
        if line is None:
            self._fail(f"cycle {cycle}: {cfg.name} AR at {address:#x} is not the start of a line")
            return
        read = LineTransfer(cfg.name, axi_id, line, address, cfg.line_beats, cycle, [(address, beats)])
        self._check_piece(cycle, "AR", read, address, beats)
        key = (cfg.name, line)
        if key in self.reads_by_line:
            self._fail(f"cycle {cycle}: second read of {cfg.name} line {line:#x} while one is in flight")
        if key in self.writes_by_line:
            self._fail(f"cycle {cycle}: read of {cfg.name} line {line:#x} while its write-back awaits B")
        if not model.has_waiters(line):
            kind = self._internal_read(cfg.name, line, cycle)
            if kind:
                model.line_state(line).internal_reads.add(cycle)
                self.internal_reads.append((cfg.name, line, cycle, kind))
            else:
                self._fail(f"cycle {cycle}: read of {cfg.name} line {line:#x}, which no request waits for")
        self.reads_by_id[axi_id] = read
        self.reads_by_line[key] = read
        self.stats["reads"] += 1
        model.fill_started(line, cycle)

    def _internal_read(self, cache, line, cycle):
        """A read with no client waiting may be a prefetch, or a walk of the translation unit."""
        model = self.model[cache]
        if line << model.cfg.offset_bits >= model.table_size:
            return None
        if cache == "qpc" and line in model.hinted:
            return "prefetch"
        if cache == "mtt" and {line - 1, line - 2} <= model.read_lines:
            return "prefetch"
        for reader in self.internal_readers:
            kind = reader(cache, line, cycle)
            if kind:
                return kind
        return None

    def _check_continuation(self, cycle, channel, transfer, address):
        # A later piece starts where the beats issued so far end, counted from the line address
        issued = sum(p[1] for p in transfer.pieces)
        expected = (transfer.address + issued * AXI_DATA_BYTES) % (1 << 64)
        if address != expected or address % PAGE_BYTES:
            self._fail(f"cycle {cycle}: {channel} piece of ID {transfer.axi_id:#x} at {address:#x}, expected "
                       f"{expected:#x} on a 4 KB boundary ({transfer.cache} line {transfer.line:#x} at "
                       f"{transfer.address:#x})")

    def _check_piece(self, cycle, channel, transfer, address, beats):
        if (address % PAGE_BYTES) + beats * AXI_DATA_BYTES > PAGE_BYTES:
            self._fail(f"cycle {cycle}: {channel} at {address:#x} of {beats} beats crosses 4 KB")
        total = sum(p[1] for p in transfer.pieces)
        if total > transfer.beats_expected:
            self._fail(f"cycle {cycle}: {channel} pieces of ID {transfer.axi_id:#x} add up to {total} beats, "
                       f"the line has {transfer.beats_expected}")
        if len(transfer.pieces) > 1:
            self.stats["split_reads" if channel == "AR" else "split_writes"] += 1
        line_end = transfer.address + transfer.beats_expected * AXI_DATA_BYTES
        if len(transfer.pieces) == 1 and beats < transfer.beats_expected:
            boundary = (address // PAGE_BYTES + 1) * PAGE_BYTES
            if address + beats * AXI_DATA_BYTES != boundary or boundary >= line_end:
                self._fail(f"cycle {cycle}: {channel} of ID {transfer.axi_id:#x} is short of a line "
                           f"without ending on a 4 KB boundary")

    # R
    def r(self, cycle, axi_id, resp, last):
        read = self.reads_by_id.get(axi_id)
        if read is None:
            self._fail(f"cycle {cycle}: R beat with ID {axi_id:#x} and no read in flight")
            return
        if self.last_r_id is not None and self.last_r_id != axi_id and self.last_r_id in self.r_open:
            self.stats["interleaved_beats"] += 1
        self.last_r_id = axi_id
        read.beats += 1
        if resp != AXI_OKAY and read.error == AXI_OKAY:
            read.error = resp
        issued = sum(p[1] for p in read.pieces)
        if read.beats > issued:
            self._fail(f"cycle {cycle}: more R beats for ID {axi_id:#x} than its AR asked for")
        if read.beats < read.beats_expected:
            self.r_open.add(axi_id)
            return
        self.r_open.discard(axi_id)
        read.last_cycle = cycle
        del self.reads_by_id[axi_id]
        del self.reads_by_line[(read.cache, read.line)]
        if read.error != AXI_OKAY:
            self.stats["read_errors"] += 1
        for listener in self.fill_listeners:
            listener(read)

    # AW, W, B
    def aw(self, cycle, axi_id, address, length):
        cfg, slot = self._split(axi_id)
        if cfg is None:
            self._fail(f"cycle {cycle}: AW with ID {axi_id:#x} names no cache")
            return
        if slot >= cfg.wb_slots:
            self._fail(f"cycle {cycle}: AW ID {axi_id:#x} names write-back slot {slot}")
        beats = length + 1
        open_write = self.writes_by_id.get(axi_id)
        if open_write is not None and open_write.beats_expected > sum(p[1] for p in open_write.pieces):
            self._check_continuation(cycle, "AW", open_write, address)
            open_write.pieces.append((address, beats))
            self._check_piece(cycle, "AW", open_write, address, beats)
            self.write_order.append((open_write, beats))
            self._pair_w()
            return
        if open_write is not None:
            self._fail(f"cycle {cycle}: AW reuses ID {axi_id:#x} before its previous write-back has its B")
        line = self.model[cfg.name].line_of_address(address)
        if line is None:
            self._fail(f"cycle {cycle}: {cfg.name} AW at {address:#x} is not the start of a line")
            return
        write = LineTransfer(cfg.name, axi_id, line, address, cfg.line_beats, cycle, [(address, beats)])
        self._check_piece(cycle, "AW", write, address, beats)
        key = (cfg.name, line)
        if key in self.writes_by_line:
            self._fail(f"cycle {cycle}: second write-back of {cfg.name} line {line:#x} before the first has its B")
        self.writes_by_id[axi_id] = write
        self.writes_by_line[key] = write
        self.write_order.append((write, beats))
        self.stats["writes"] += 1
        self._pair_w()

    def w(self, cycle, data, strobe, last):
        if strobe != (1 << AXI_DATA_BYTES) - 1:
            self._fail(f"cycle {cycle}: W strobe {strobe:#x} is not all ones")
        self.w_beats.append((data, last, cycle))
        self._pair_w()

    def _pair_w(self):
        while self.w_beats and self.write_order:
            write, beats = self.write_order[0]
            data, last, cycle = self.w_beats.popleft()
            write.data.append(data)
            remaining = beats - 1
            if remaining == 0:
                self.write_order.popleft()
                if not last:
                    self._fail(f"cycle {cycle}: WLAST low on the last beat of a piece of ID {write.axi_id:#x}")
            else:
                self.write_order[0] = (write, remaining)
                if last:
                    self._fail(f"cycle {cycle}: WLAST high before the end of a piece of ID {write.axi_id:#x}")

    def b(self, cycle, axi_id, resp):
        write = self.writes_by_id.get(axi_id)
        if write is None:
            self._fail(f"cycle {cycle}: B with ID {axi_id:#x} and no write-back in flight")
            return
        write.b_count += 1
        if resp != AXI_OKAY and write.error == AXI_OKAY:
            write.error = resp
        if write.b_count < len(write.pieces) or sum(p[1] for p in write.pieces) < write.beats_expected:
            return
        if len(write.data) < write.beats_expected:
            self._fail(f"cycle {cycle}: B for ID {axi_id:#x} before all write data was sent")
        write.last_cycle = cycle
        del self.writes_by_id[axi_id]
        del self.writes_by_line[(write.cache, write.line)]
        if write.error != AXI_OKAY:
            self.stats["write_errors"] += 1
        for listener in self.writeback_listeners:
            listener(write)

    def busy(self):
        return bool(self.reads_by_id or self.writes_by_id)
