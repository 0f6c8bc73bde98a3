"""Reference of the outstanding manager's chains, written from the unit contract.

The model knows nothing about cycles inside the design. The testbench reports
what it saw at the ports (commands, fetches, fill beats, released responses,
installs, PID returns) and the model checks each event against the rules:
one head per line, entries answered in chain order with the line as it stands
at their place, writes merged in arrival order, a failed fill answered with the
host-error status and installed as a failure, and a PID returned only once its
chain has closed and its own response has gone to the client FIFO.
"""

from dataclasses import dataclass, field

OP_READ = 0
OP_WRITE = 1
OP_READ_LOCK = 2
OP_WRITE_UNLOCK = 3
OP_PREFETCH = 4

ST_OK = 0
ST_HOST_ERR = 1
ST_POISONED = 4


class ModelError(AssertionError):
    pass


@dataclass
class Entry:
    pid: int
    chain: "Chain"
    op: int
    requester: int
    data: bytes
    mask: int
    released: bool = False
    response_done: bool = False
    freed: bool = False

    @property
    def has_response(self):
        return self.op != OP_PREFETCH

    @property
    def is_write(self):
        return self.op in (OP_WRITE, OP_WRITE_UNLOCK)


@dataclass
class Chain:
    head: int
    line: int
    way: int | None
    parked: bool
    wb_slot: int | None
    entries: list = field(default_factory=list)
    status: int | None = None
    fill: bytes | None = None
    fetched: bool = False
    beats: list = field(default_factory=list)
    closed: bool = False
    walk: int = 0


def merge(line, data, mask):
    out = bytearray(line)
    for byte in range(len(line)):
        if (mask >> byte) & 1:
            out[byte] = data[byte]
    return bytes(out)


class MshrModel:
    def __init__(self, pids, line_bytes, beats):
        self.pids = pids
        self.line_bytes = line_bytes
        self.beats = beats
        self.entries = {}
        self.heads = {}
        self.cam = {}
        self.released_order = []

    # Questions the testbench asks when it plays the pipeline
    def head_of(self, line):
        return self.cam.get(line)

    def chain_of(self, pid):
        return self.entries[pid].chain

    def busy(self, pid):
        return pid in self.entries

    # Commands
    def new_head(self, pid, line, way, op, requester, data, mask, parked=False, wb_slot=None):
        if pid in self.entries:
            raise ModelError(f"PID {pid} given to a new head while still in use")
        if line in self.cam:
            raise ModelError(f"second head for line {line:#x}")
        chain = Chain(head=pid, line=line, way=way, parked=parked, wb_slot=wb_slot)
        self.heads[pid] = chain
        self.cam[line] = pid
        self._add(chain, pid, op, requester, data, mask)

    def append(self, head, pid, op, requester, data, mask):
        if pid in self.entries:
            raise ModelError(f"PID {pid} appended while still in use")
        chain = self.heads.get(head)
        if chain is None or chain.closed:
            raise ModelError(f"append to head {head}, which has no open chain")
        self._add(chain, pid, op, requester, data, mask)

    def _add(self, chain, pid, op, requester, data, mask):
        entry = Entry(pid=pid, chain=chain, op=op, requester=requester, data=data, mask=mask)
        self.entries[pid] = entry
        chain.entries.append(entry)

    def unpark(self, head, way, wb_slot=None):
        chain = self.heads[head]
        chain.parked = False
        chain.way = way
        chain.wb_slot = wb_slot

    # Host side
    def fetch(self, pid, line):
        chain = self.heads.get(pid)
        if chain is None:
            raise ModelError(f"fetch for PID {pid}, which is not an open head")
        if chain.fetched or chain.parked:
            raise ModelError(f"fetch for PID {pid} twice or while parked")
        if line != chain.line:
            raise ModelError(f"fetch of line {line:#x} for head {pid} of line {chain.line:#x}")
        chain.fetched = True

    def beat(self, pid, data, error):
        chain = self.heads.get(pid)
        if chain is None or not chain.fetched or chain.status is not None:
            raise ModelError(f"fill beat for PID {pid} with no fetch outstanding")
        chain.beats.append((data, error))
        if len(chain.beats) == self.beats:
            chain.fill = b"".join(data for data, _ in chain.beats)
            chain.status = ST_HOST_ERR if any(error for _, error in chain.beats) else ST_OK

    def poison(self, head):
        chain = self.heads[head]
        chain.status = ST_POISONED
        chain.fill = bytes(self.line_bytes)

    # Expected line of an entry: the fill with every earlier write of the chain
    def expected_line(self, chain, upto):
        line = chain.fill
        for entry in chain.entries[: upto + 1]:
            if entry.is_write and chain.status == ST_OK:
                line = merge(line, entry.data, entry.mask)
        return line

    def release(self, pid, status, line):
        entry = self.entries.get(pid)
        if entry is None:
            raise ModelError(f"release of PID {pid}, which is not in use")
        chain = entry.chain
        if chain.status is None:
            raise ModelError(f"release of PID {pid} before its chain's fill completed")
        position = chain.entries.index(entry)
        if entry.released:
            raise ModelError(f"PID {pid} released twice")
        for earlier in chain.entries[:position]:
            if earlier.has_response and not earlier.released:
                raise ModelError(f"PID {pid} released ahead of PID {earlier.pid} of the same chain")
        if not entry.has_response:
            raise ModelError(f"prefetch PID {pid} got a response")
        if status != chain.status:
            raise ModelError(f"PID {pid} released with status {status}, expected {chain.status}")
        if status == ST_OK:
            expected = self.expected_line(chain, position)
            if line != expected:
                wrong = [n for n in range(len(line)) if line[n] != expected[n]]
                raise ModelError(
                    f"PID {pid} released with the wrong line data, {len(wrong)} bytes differ "
                    f"from byte {wrong[0]}: got {line[wrong[0]:wrong[0]+8].hex()} "
                    f"expected {expected[wrong[0]:wrong[0]+8].hex()}")
        entry.released = True
        chain.walk = position + 1
        self.released_order.append(pid)

    def response_done(self, pid):
        entry = self.entries[pid]
        if not entry.released:
            raise ModelError(f"PID {pid} entered a FIFO before its release")
        entry.response_done = True

    def install(self, line, way, dirty, fail, data):
        head = self.cam.get(line)
        if head is None:
            raise ModelError(f"install of line {line:#x} with no open chain")
        chain = self.heads[head]
        if chain.status is None:
            raise ModelError(f"install of line {line:#x} before its fill")
        for entry in chain.entries:
            if entry.has_response and not entry.released:
                raise ModelError(f"chain of line {line:#x} closed before PID {entry.pid} was answered")
        if way != chain.way:
            raise ModelError(f"install of line {line:#x} into way {way}, expected {chain.way}")
        expect_fail = chain.status != ST_OK
        if fail != expect_fail:
            raise ModelError(f"install of line {line:#x} fail={fail}, expected {expect_fail}")
        if not expect_fail:
            wrote = any(entry.is_write for entry in chain.entries)
            if dirty != wrote:
                raise ModelError(f"install of line {line:#x} dirty={dirty}, expected {wrote}")
            if data != self.expected_line(chain, len(chain.entries) - 1):
                raise ModelError(f"install of line {line:#x} with the wrong data")
        chain.closed = True
        del self.cam[line]
        del self.heads[head]
        return chain

    def may_free(self, pid):
        entry = self.entries.get(pid)
        if entry is None:
            return "not in use"
        chain = entry.chain
        if entry.has_response and not entry.response_done:
            return "its response has not entered the FIFO"
        if not entry.has_response:
            if chain.status is None:
                return "its chain has not been released"
            position = chain.entries.index(entry)
            waiting = [e for e in chain.entries[:position] if e.has_response and not e.released]
            if waiting:
                return "the walk has not reached it"
        if pid == chain.head and not chain.closed:
            return "its chain is still open"
        return None

    def free(self, pid):
        reason = self.may_free(pid)
        if reason is not None:
            raise ModelError(f"PID {pid} returned to the pool while {reason}")
        self.entries.pop(pid)

    def idle(self):
        return not self.entries and not self.cam
