"""Transaction-level reference model of Shadbush-CC as seen at its ports."""

from collections import deque
from dataclasses import dataclass, field

from sb_types import (
    CONFIGS, NUM_CLIENTS, STATUS_NAMES,
    OP_READ, OP_WRITE, OP_READ_LOCK, OP_WRITE_UNLOCK, OP_INVALIDATE, OP_WRITEBACK, OP_FLUSH, OP_FORCE_UNLOCK,
    ST_OK, ST_HOST_ERR, ST_RANGE_ERR, ST_LOCK_ERR, ST_POISONED, ST_UNSUPPORTED,
)

HIT_LATENCY = 5

# A chain opened by a prefetch or a walk has no client head, so a client request
# granted up to this many cycles after its last beat may still have joined it
INTERNAL_JOIN_SLACK = 3

# A failed chain takes new requests until its release walk passes its tail.
# The walk reaches an entry no later than that entry's response, and a request
# joins at S3, so a request granted more than this many cycles after the
# response of the chain's previous entry cannot have joined it.
CHAIN_JOIN_SLACK = 2

# A request granted in any cycle after a failed B finds the line poisoned
POISON_SETTLE = 1

# Chain release: the nth entry is at its port by f+n+3, and for a
# write-unlock granted in cycle t the role of f is taken by t+4
RELEASE_SLACK = 3
UNLOCK_RELEASE_START = 4


class ModelError(Exception):
    pass


@dataclass
class Txn:
    cache: str
    client: int
    port: str
    op: int
    index: int
    tag: int
    mask: int
    data: int
    grant: int
    line: int = 0
    offset: int = 0
    early: int = None
    fixed_latency: bool = False
    status: int = None
    rsp_data: int = None
    rsp_cycle: int = None
    expected: int = None
    owner_request: bool = False
    released: list = None
    release_start: int = None
    release_position: int = None
    poisoned_behind_lock: int = None
    behind_lock_at_drop: bool = False
    func: int = 0

    def describe(self):
        return (f"{self.cache} client {self.client} tag {self.tag:#04x} op {self.op} "
                f"index {self.index:#x} granted in cycle {self.grant}")


@dataclass
class WriteBack:
    data: bytes
    cycle: int
    error: bool


# Completion of a command to a cache whose table size is zero
NOT_CONFIGURED = "not configured"

COMMAND_NAMES = {OP_INVALIDATE: "invalidate", OP_WRITEBACK: "write back all", OP_FLUSH: "flush all",
                 OP_FORCE_UNLOCK: "force unlock"}


@dataclass
class Command:
    cache: str
    op: int
    first: int
    last: int
    queued: int
    completed: int = None
    status: int = None
    lines: list = field(default_factory=list)
    settled: set = field(default_factory=set)
    configured: bool = True
    slots_poisoned: bool = False

    def describe(self):
        what = COMMAND_NAMES.get(self.op, str(self.op))
        if self.op == OP_INVALIDATE:
            what += f" {self.first:#x} to {self.last:#x}"
        elif self.op == OP_FORCE_UNLOCK:
            what += f" {self.first:#x}"
        return f"{self.cache} {what} queued in cycle {self.queued}"


@dataclass
class LineState:
    versions: list
    effect: deque = field(default_factory=deque)
    deferred: list = field(default_factory=list)
    owner: int = None
    lock_txn: object = None
    holder: int = None
    poisoned: bool = False
    wb_error_cycle: int = None
    fill_failures: list = field(default_factory=list)
    writebacks: deque = field(default_factory=deque)
    last_wb_version: int = 0
    host_version: int = 0
    last_judged: tuple = None
    claimed_failures: set = field(default_factory=set)
    internal_reads: set = field(default_factory=set)
    version_grants: dict = field(default_factory=dict)
    poison_drop: list = None
    flush_drop: int = None
    failed_writebacks: list = field(default_factory=list)
    writeback_cycles: list = field(default_factory=list)
    fill_started: int = None
    ecc_poison_cycle: int = None

    @property
    def value(self):
        return self.versions[-1]


class CacheModel:
    """One cache engine: an image per line, changed in grant order."""

    def __init__(self, name, read_host, strict_chains=False):
        self.cfg = CONFIGS[name]
        self.name = name
        self.read_host = read_host
        self.strict_chains = strict_chains
        self.table_base = 0
        self.table_size = 0
        self.reset()

    def reset(self):
        self.read_lines = set()
        self.hinted = set()
        self.lines = {}
        self.outstanding = [dict() for _ in range(NUM_CLIENTS)]
        self.lock_record = [None] * NUM_CLIENTS
        self.touched = set()
        self.completed = []
        self.unlocks = []
        self.lock_listeners = getattr(self, "lock_listeners", [])
        self.commands = []
        self.table_base = 0
        self.table_size = 0
        self.events = CacheEvents(self.cfg)

    def configure(self, base, size):
        self.table_base = base
        self.table_size = size

    # addresses
    def line_address(self, line):
        return (self.table_base + line * self.cfg.line_bytes) % (1 << 64)

    def line_of_address(self, address):
        offset = (address - self.table_base) % (1 << 64)
        if offset % self.cfg.line_bytes:
            return None
        return offset // self.cfg.line_bytes

    def line_state(self, line):
        state = self.lines.get(line)
        if state is None:
            data = bytes(self.read_host(self.line_address(line), self.cfg.line_bytes))
            state = LineState(versions=[data])
            self.lines[line] = state
        return state

    def entry(self, line_bytes, offset):
        start = offset * self.cfg.entry_bytes
        return int.from_bytes(line_bytes[start:start + self.cfg.entry_bytes], "little")

    def merged(self, line_bytes, offset, data, mask):
        start = offset * self.cfg.entry_bytes
        merged = bytearray(line_bytes)
        fresh = data.to_bytes(self.cfg.entry_bytes, "little")
        for position in range(self.cfg.entry_bytes):
            if (mask >> position) & 1:
                merged[start + position] = fresh[position]
        return bytes(merged)

    # requests
    def early_status(self, port, client, op, index, cycle=None):
        if port == "unlock":
            if self.name != "qpc" or op != OP_WRITE_UNLOCK:
                return ST_UNSUPPORTED
        elif op not in (OP_READ, OP_WRITE) and not (op == OP_READ_LOCK and self.name == "qpc"):
            return ST_UNSUPPORTED
        if index >= self.table_size:
            return ST_RANGE_ERR
        if op == OP_READ_LOCK and self.lock_record[client] is not None:
            return ST_LOCK_ERR
        if op == OP_WRITE_UNLOCK:
            line = self.cfg.line_of(index)
            state = self.lines.get(line)
            unanswered = self._read_lock_unanswered(client, cycle)
            if unanswered:
                return ST_LOCK_ERR
            if unanswered is None:
                raise ModelError(f"{self.name} client {client}: write-unlock of index {index:#x} granted in cycle "
                                 f"{cycle}, after the block may have answered its read-lock and before the client "
                                 f"took the answer, so either ST_OK or ST_LOCK_ERR may follow (Interface, Locks)")
            if self.lock_record[client] != line or state is None or state.owner != client:
                return ST_LOCK_ERR
        return None

    def _read_lock_unanswered(self, client, cycle):
        """True if a read-lock of the client is sure to be unanswered by the block in this cycle.

        None if one may or may not be, when it waited and its response is not
        taken yet, and False if every read-lock of the client has been taken.
        Grants of a cycle are seen before its responses, so a read-lock taken in
        this cycle still counts.
        """
        doubtful = False
        for txn in self.outstanding[client].values():
            if txn.op != OP_READ_LOCK:
                continue
            if cycle <= txn.grant + HIT_LATENCY:
                return True
            if txn.fixed_latency:
                continue
            state = self.lines.get(txn.line)
            if state is not None and any(waiting is txn for waiting in state.deferred):
                return True
            if state is not None and state.fill_started is not None and state.fill_started > txn.grant:
                return True
            doubtful = True
        return None if doubtful else False

    def grant(self, client, op, index, tag, mask, data, cycle, port="req", func=0):
        if tag in self.outstanding[client]:
            raise ModelError(f"{self.name} client {client} reused tag {tag:#04x} while outstanding")
        txn = Txn(self.name, client, port, op, index, tag, mask, data, cycle, func=func)
        self.outstanding[client][tag] = txn
        txn.early = self.early_status(port, client, op, index, cycle)
        self.events.granted(txn)
        if txn.early is not None:
            txn.fixed_latency = True
            return txn

        txn.line = self.cfg.line_of(index)
        txn.offset = self.cfg.offset_of(index)
        self.touched.add(index)
        if op == OP_READ:
            self.read_lines.add(txn.line)
        state = self.line_state(txn.line)
        if state.wb_error_cycle is not None and cycle >= state.wb_error_cycle + POISON_SETTLE \
                and state.flush_drop is None:
            txn.fixed_latency = True
        if self._ecc_poisoned(state, cycle):
            txn.fixed_latency = True

            # Another client's request one or two cycles behind a read-lock of the line goes to the retry
            # queue, because the read-lock may give its lock back at S5
            lock = state.lock_txn
            if lock is not None and lock.client != client and cycle - 2 <= lock.grant <= cycle - 1:
                txn.fixed_latency = False

        if op == OP_READ_LOCK:
            self.lock_record[client] = txn.line
        if op == OP_WRITE_UNLOCK:
            txn.fixed_latency = True
            state.holder = None
        elif state.owner == client and state.holder == client and cycle > state.lock_txn.rsp_cycle:
            # The lock is in the cache once its read-lock has been answered
            txn.fixed_latency = True
            txn.owner_request = True
        if state.owner is not None and client != state.owner:
            state.deferred.append(txn)
            return txn
        self._take_effect(state, txn)
        if op == OP_WRITE_UNLOCK:
            self.unlocks.append(txn)
        return txn

    def _take_effect(self, state, txn):
        state.effect.append(txn)
        if txn.op == OP_READ_LOCK:
            state.owner = txn.client
            state.lock_txn = txn
        elif txn.op == OP_WRITE_UNLOCK:
            state.owner = None
            state.lock_txn = None
            self.lock_record[txn.client] = None
            txn.released = self._replay_deferred(state, txn.grant + UNLOCK_RELEASE_START)

    def _replay_deferred(self, state, release_start=None):
        """Apply the queued requests in order while the line has no owner or they come from it.

        Entries left queued behind a new owner still count as places of the
        walk, so a released entry's place is its place in the whole queue.
        """
        waiting = state.deferred
        state.deferred = []
        applied = []
        for position, txn in enumerate(waiting, 1):
            if state.owner is None or txn.client == state.owner:
                state.effect.append(txn)
                applied.append(txn)
                txn.release_start = release_start
                txn.release_position = position
                if txn.op == OP_READ_LOCK:
                    state.owner = txn.client
                    state.lock_txn = txn
            else:
                state.deferred.append(txn)
        return applied

    # responses
    def response(self, client, tag, status, data, cycle):
        txn = self.outstanding[client].pop(tag, None)
        if txn is None:
            raise ModelError(f"{self.name} client {client} got a response with tag {tag:#04x} "
                             f"in cycle {cycle} and has no such request outstanding")
        txn.status = status
        txn.rsp_data = data
        txn.rsp_cycle = cycle
        self.completed.append(txn)
        if cycle < txn.grant + HIT_LATENCY:
            raise ModelError(f"{txn.describe()}: response in cycle {cycle}, earlier than t+{HIT_LATENCY}")
        if status != ST_OK and data != 0:
            raise ModelError(f"{txn.describe()}: status {STATUS_NAMES.get(status, status)} with non-zero data")
        if txn.early is not None:
            if status != txn.early:
                raise ModelError(f"{txn.describe()}: status {STATUS_NAMES.get(status, status)}, "
                                 f"expected {STATUS_NAMES[txn.early]}")
            return txn
        state = self.lines[txn.line]
        if status == ST_OK and any(waiting is txn for waiting in state.deferred):
            raise ModelError(f"{txn.describe()}: answered ST_OK in cycle {cycle} while it waits behind client "
                             f"{state.owner}'s lock")
        if txn.op == OP_READ_LOCK:
            self._lock_answered(txn)
        elif txn.op == OP_WRITE_UNLOCK and status != ST_OK:
            raise ModelError(f"{txn.describe()}: write-unlock of a held lock answered "
                             f"{STATUS_NAMES.get(status, status)}")
        self._resolve(txn.line)
        return txn

    def _lock_answered(self, txn):
        # The record goes with an error answer, and an ST_OK answer makes the client the holder
        state = self.lines[txn.line]
        if txn.status != ST_OK:
            if self.lock_record[txn.client] == txn.line:
                self.lock_record[txn.client] = None
            self._drop_lock(state, txn)
            return
        if state.holder is not None and state.holder != txn.client:
            raise ModelError(f"{txn.describe()}: read-lock answered ST_OK in cycle {txn.rsp_cycle} while "
                             f"client {state.holder} still holds the line")
        for line, other in self.lines.items():
            if other.holder == txn.client and line != txn.line:
                raise ModelError(f"{txn.describe()}: read-lock answered ST_OK while the client holds line "
                                 f"{line:#x}")
        if state.owner != txn.client or self.lock_record[txn.client] != txn.line:
            raise ModelError(f"{txn.describe()}: read-lock answered ST_OK in cycle {txn.rsp_cycle} before "
                             f"the requests ahead of it in the line's order let it take the lock")
        state.holder = txn.client
        for listener in self.lock_listeners:
            listener(self.name, txn)

    def _resolve(self, line):
        state = self.lines[line]
        while state.effect and state.effect[0].status is not None:
            txn = state.effect.popleft()
            self._judge(state, txn)
            state.last_judged = (txn.status, txn.rsp_cycle)
        self._match_writebacks(state, final=False)

    def _judge(self, state, txn):
        status = txn.status
        name = STATUS_NAMES.get(status, str(status))
        if status == ST_POISONED and self._before_poison_drop(state, txn):
            return
        if status == ST_OK and state.flush_drop is not None and txn.grant >= state.flush_drop:
            self._drop_poisoned(state, txn.line, state.flush_drop, queued=False)
            state.poison_drop[1] = txn.grant
        if status == ST_OK:
            self._check_waited_through_failure(state, txn)
            owner_kept = self._owner_on_failed_line(state, txn)
            if state.poisoned and not owner_kept:
                raise ModelError(f"{txn.describe()}: ST_OK on a line already poisoned")
            if self._ecc_poisoned(state, txn.grant):
                raise ModelError(f"{txn.describe()}: ST_OK, but the line was poisoned by a double-bit error "
                                 f"on its dirty data from cycle {state.ecc_poison_cycle}")
            if txn.poisoned_behind_lock is not None:
                raise ModelError(f"{txn.describe()}: ST_OK, but it waited behind a lock when the line's "
                                 f"write-back failed in cycle {txn.poisoned_behind_lock}")
            if (state.wb_error_cycle is not None and txn.grant >= state.wb_error_cycle + POISON_SETTLE
                    and not owner_kept):
                raise ModelError(f"{txn.describe()}: ST_OK, but the line's write-back failed in "
                                 f"cycle {state.wb_error_cycle}")
            if self.strict_chains:
                for failure in state.fill_failures:
                    if failure[0] <= txn.grant <= failure[1] - 4:
                        raise ModelError(f"{txn.describe()}: ST_OK, but it was granted while the failed "
                                         f"fill read in cycle {failure[0]} was outstanding")
            if txn.op in (OP_WRITE, OP_WRITE_UNLOCK):
                state.versions.append(self.merged(state.value, txn.offset, txn.data, txn.mask))
                state.version_grants[len(state.versions) - 1] = txn.grant
            txn.expected = self.entry(state.value, txn.offset)
            if txn.rsp_data != txn.expected:
                raise ModelError(f"{txn.describe()}: data {txn.rsp_data:#x}, expected {txn.expected:#x}")
            return
        if status == ST_HOST_ERR:
            if state.poisoned:
                raise ModelError(f"{txn.describe()}: ST_HOST_ERR on a poisoned line")
            if not self._joins_failed_chain(state, txn):
                raise ModelError(f"{txn.describe()}: ST_HOST_ERR, but it neither opened a chain whose read "
                                 f"failed nor followed the previous entry of such a chain in time")
            self._drop_lock(state, txn)
            return
        if status == ST_POISONED:
            if self._ecc_poisoned(state, txn.grant):
                state.poisoned = True
                self._drop_lock(state, txn)
                return
            if state.wb_error_cycle is None or txn.rsp_cycle < state.wb_error_cycle:
                raise ModelError(f"{txn.describe()}: ST_POISONED with no failed write-back of the line")
            state.poisoned = True
            self._drop_lock(state, txn)
            return
        raise ModelError(f"{txn.describe()}: unexpected status {name}")

    def _check_waited_through_failure(self, state, txn):
        """A request granted before the invalidate that dropped a line after its failed write-back is placed
        before the drop, so one still waiting when the B failed must not be answered ST_OK.

        Hits answered at t+5 are exempt, since they read the line as it stood at their grant, and so are the
        lock owner's requests and those that waited behind its lock, which take the locked copy.
        """
        drop = state.poison_drop
        if drop is None or not drop[3] or txn.grant >= drop[0]:
            return
        if txn.op == OP_WRITE_UNLOCK or txn.owner_request or txn.behind_lock_at_drop:
            return
        if txn.rsp_cycle > drop[2] and txn.rsp_cycle > txn.grant + HIT_LATENCY:
            raise ModelError(f"{txn.describe()}: ST_OK in cycle {txn.rsp_cycle}, but it was still waiting when "
                             f"the line's write-back failed in cycle {drop[2]}, and it was granted before the "
                             f"invalidate queued in cycle {drop[0]}, so it must be answered ST_POISONED")

    def _owner_on_failed_line(self, state, txn):
        # The lock owner keeps using its locked line after the line's write-back failed
        if state.wb_error_cycle is None or state.ecc_poison_cycle is not None:
            return False
        return txn.op == OP_WRITE_UNLOCK or txn.owner_request

    def _joins_failed_chain(self, state, txn):
        # Later entry: the previous request of the line in grant order failed, and its
        # chain was still open when this one reached S3
        previous = state.last_judged
        if previous is not None and previous[0] == ST_HOST_ERR and txn.grant <= previous[1] + CHAIN_JOIN_SLACK:
            return True

        # Head: granted before the failed read was issued, answered after its last beat
        for number, (first, last) in enumerate(state.fill_failures):
            if number not in state.claimed_failures and txn.grant <= first and txn.rsp_cycle >= last:
                state.claimed_failures.add(number)
                return True

        # Any request granted while a read of a prefetch or a walk was outstanding
        for first, last in state.fill_failures:
            if first in state.internal_reads and first <= txn.grant <= last + INTERNAL_JOIN_SLACK:
                return True
        return False

    def _drop_lock(self, state, txn):
        # A failed read-lock took no lock, so the queue behind it goes on as if it had not been issued
        if txn.op != OP_READ_LOCK or state.lock_txn is not txn:
            return
        state.owner = None
        state.lock_txn = None
        self._replay_deferred(state)

    # host events
    def fill_started(self, line, cycle):
        self.line_state(line).fill_started = cycle

    def fill_done(self, line, first_cycle, last_cycle, error):
        self.events.fill(line, error)
        self.line_state(line).fill_started = None
        if error:
            self.line_state(line).fill_failures.append((first_cycle, last_cycle))

    def writeback_done(self, line, data, cycle, error):
        state = self.lines.get(line)
        if state is None:
            raise ModelError(f"{self.name}: write-back of line {line:#x}, which no client has touched")
        self.events.writeback(line)
        if state.ecc_poison_cycle is not None:
            raise ModelError(f"{self.name}: write-back of line {line:#x} in cycle {cycle}, which a double-bit "
                             f"error poisoned in cycle {state.ecc_poison_cycle}")
        state.writebacks.append(WriteBack(bytes(data), cycle, error))
        state.writeback_cycles.append(cycle)
        if error and state.wb_error_cycle is None:
            state.wb_error_cycle = cycle

            # An invalidate or flush of the line queued earlier and still running may reach the line before or
            # after this B, so a later request may find it poisoned or dropped, and either is accepted
            if any(command.completed is None and command.op in (OP_INVALIDATE, OP_FLUSH) and line in command.lines
                   for command in self.commands):
                state.flush_drop = cycle
        if error:
            state.failed_writebacks.append(cycle)

            # Only the owner reaches the cached copy now, so the unlock must release the requests
            # waiting behind the lock as poisoned
            if state.flush_drop is None:
                for txn in state.deferred:
                    txn.poisoned_behind_lock = cycle
        self._match_writebacks(state, final=False)

    def _match_writebacks(self, state, final, extra_versions=()):
        versions = list(state.versions) + list(extra_versions)
        while state.writebacks:
            record = state.writebacks[0]
            match = None
            for number in range(state.last_wb_version + 1, len(versions)):
                if versions[number] == record.data:
                    match = number
                    break
            if match is None:
                if final:
                    raise ModelError(f"{self.name}: write-back in cycle {record.cycle} carries data that is "
                                     f"no newer version of the line the clients wrote")
                return
            state.writebacks.popleft()
            state.last_wb_version = match
            if not record.error:
                state.host_version = match

    # chain release behind a write-unlock
    def release_slack(self, unlock):
        """Response cycle minus the bound of every entry released by a write-unlock, in chain order.

        The bound of the nth entry is t+4+n+3, moved out by one for each cycle
        in which its client's port carried another response. A read-lock that
        takes the lock in the walk answers when the walk closes (Protocol
        models, rule 1), which the bound does not cover, so it is left out.
        """
        released = unlock.released or []
        members = {id(txn) for txn in released}
        slack = []
        for txn in released:
            if txn.rsp_cycle is None:
                raise ModelError(f"{txn.describe()}: released by the write-unlock granted in cycle "
                                 f"{unlock.grant} and not answered")
            if txn.op == OP_READ_LOCK:
                continue
            others = sum(1 for other in self.completed
                         if other.client == txn.client and id(other) not in members
                         and txn.release_start < other.rsp_cycle < txn.rsp_cycle)
            slack.append(txn.rsp_cycle - (txn.release_start + txn.release_position + RELEASE_SLACK + others))
        return slack

    def _check_release_order(self, unlock):
        last = {}
        for txn in unlock.released or []:
            if txn.op == OP_READ_LOCK or txn.rsp_cycle is None:
                continue
            if txn.rsp_cycle < last.get(txn.client, -1):
                return (f"{txn.describe()}: released by the write-unlock granted in cycle {unlock.grant}, it left "
                        f"in cycle {txn.rsp_cycle}, before a response ahead of it in the chain to the same client")
            last[txn.client] = txn.rsp_cycle
        return None

    # maintenance commands
    def command_queued(self, op, first, last, cycle):
        """A driver command written to the queue in cycle, placed in the line order at some time after it."""
        command = Command(self.name, op, first, last, cycle)
        command.configured = self.table_size != 0
        if not command.configured:
            return command
        if op == OP_FORCE_UNLOCK:
            command.lines = [first] if first < self.table_size else []
            for line in command.lines:
                self._force_unlock(line, cycle)
            return command
        if op == OP_INVALIDATE:
            top = min(last, self.table_size - 1)
            command.lines = sorted({self.cfg.line_of(index) for index in range(first, top + 1)})
        else:
            command.lines = sorted(self.lines)
        for line in command.lines:
            state = self.lines.get(line)
            if state is None:
                continue
            if not state.effect and not state.deferred:
                command.settled.add(line)
            if state.wb_error_cycle is None and state.ecc_poison_cycle is None:
                continue
            if op == OP_INVALIDATE:
                self._drop_poisoned(state, line, cycle)
            elif op == OP_FLUSH:
                # A flush drops a poisoned line still in a way but not the slot of an evicted one, which
                # the model cannot tell apart, so either outcome is accepted
                state.flush_drop = cycle
        self.commands.append(command)
        return command

    def _force_unlock(self, line, cycle):
        # Released like a write-unlock with an empty mask, which changes no byte but leaves the line dirty
        state = self.lines.get(line)
        if state is None or state.owner is None:
            return

        # A read-lock still waiting in a chain holds nothing yet and takes the lock later. A hit is
        # answered at t+5, so one granted longer ago and not answered is still waiting. Closer than
        # that the command may fall on either side of the lock's S3, which tests must avoid.
        lock = state.lock_txn
        if lock is not None and lock.rsp_cycle is None:
            if cycle > lock.grant + HIT_LATENCY:
                return
            raise ModelError(f"{self.name} force unlock of line {line:#x} queued in cycle {cycle}, within "
                             f"{HIT_LATENCY} cycles of the read-lock {lock.describe()}, so the lock may or may "
                             f"not be held when the command reaches the line")
        state.versions.append(state.value)
        state.version_grants[len(state.versions) - 1] = cycle
        owner = state.owner
        if self.lock_record[owner] == line:
            self.lock_record[owner] = None
        state.owner = None
        state.lock_txn = None
        state.holder = None
        self._replay_deferred(state)

    def _drop_poisoned(self, state, line, cycle, queued=True):
        # The dropped write is lost for good, so the host copy becomes the line's latest version
        held = bytes(self.read_host(self.line_address(line), self.cfg.line_bytes))
        error = state.wb_error_cycle if state.wb_error_cycle is not None else state.ecc_poison_cycle
        state.poison_drop = [cycle, None, error, queued and state.wb_error_cycle is not None]
        state.ecc_poison_cycle = None
        state.versions.append(held)
        state.last_wb_version = len(state.versions) - 1
        state.host_version = state.last_wb_version
        state.wb_error_cycle = None
        state.poisoned = False
        state.flush_drop = None
        state.writebacks.clear()
        for txn in state.deferred:
            txn.poisoned_behind_lock = None
            txn.behind_lock_at_drop = True

    def _before_poison_drop(self, state, txn):
        """A request granted before the dropping command completed may still find the poisoned line."""
        drop = state.poison_drop
        if drop is None:
            return False
        return drop[2] is not None and (drop[1] is None or txn.grant <= drop[1])

    def command_done(self, command, status, cycle):
        """The driver saw the command complete by cycle. Returns the problems found."""
        command.completed = cycle
        command.status = status
        problems = []
        for line in command.lines:
            state = self.lines.get(line)
            if state is not None and state.poison_drop is not None and state.poison_drop[1] is None:
                state.poison_drop[1] = cycle
        if not command.configured:
            if status != NOT_CONFIGURED:
                problems.append(f"{command.describe()}: completion status {status}, expected {NOT_CONFIGURED} "
                                f"because the table size is zero")
            return problems
        if status not in (ST_OK, ST_HOST_ERR, None):
            problems.append(f"{command.describe()}: completion status {status}, expected OK or host error")
        if status == ST_HOST_ERR and command.op != OP_FORCE_UNLOCK:
            failed = [record for line in command.lines if line in self.lines
                      for record in self.lines[line].failed_writebacks
                      if command.queued <= record <= cycle]
            poisoned = self.poisoned_slots()
            command.slots_poisoned = poisoned >= self.cfg.wb_slots
            if not failed and not command.slots_poisoned:
                problems.append(f"{command.describe()}: host error, but no write-back of its lines failed "
                                f"between cycles {command.queued} and {cycle}, and only {poisoned} of the "
                                f"{self.cfg.wb_slots} write-back slots may be poisoned")
        if status == ST_HOST_ERR and command.op == OP_FORCE_UNLOCK:
            problems.append(f"{command.describe()}: host error from a forced unlock, which writes nothing back")
        return problems

    def poisoned_slots(self):
        """Lines whose write-back failed, or whose dirty data a double-bit error poisoned, and not yet dropped.

        Each may hold a poisoned write-back slot, so this bounds the poisoned slots from above.
        """
        return sum(1 for state in self.lines.values()
                   if state.wb_error_cycle is not None or state.ecc_poison_cycle is not None)

    def floor_version(self, state, cycle):
        """The newest version of a line written by a request granted before cycle."""
        floor = 0
        for number in range(len(state.versions)):
            if state.version_grants.get(number, -1) < cycle:
                floor = number
        return floor

    def host_problems(self, command, read_host=None):
        """After a write back all or flush, the host must hold each line as of the command or newer."""
        read_host = read_host or self.read_host
        problems = []

        lines = command.lines if command.op == OP_FLUSH else sorted(command.settled)
        for line in lines:
            state = self.lines.get(line)
            if state is None or state.poisoned or state.wb_error_cycle is not None:
                continue

            # With every write-back slot poisoned a command leaves a dirty line it cannot write back cached and
            # completes with host error, which shows as no write-back of the line while the command ran
            if command.status == ST_HOST_ERR and command.slots_poisoned and command.completed is not None \
                    and not any(command.queued <= b <= command.completed for b in state.writeback_cycles):
                continue
            if state.poison_drop is not None and state.poison_drop[0] >= command.queued:
                continue
            held = bytes(read_host(self.line_address(line), self.cfg.line_bytes))
            floor = self.floor_version(state, command.queued)
            if held not in state.versions[floor:]:
                older = [number for number, value in enumerate(state.versions) if value == held]
                problems.append(f"{command.describe()}: host holds {self.name} line {line:#x} as version "
                                f"{older or 'none'}, expected version {floor} or newer of "
                                f"{len(state.versions) - 1}")
        return problems
    # ECC outcomes the tests cause
    def _ecc_poisoned(self, state, cycle):
        return state.ecc_poison_cycle is not None and cycle >= state.ecc_poison_cycle

    def ecc_poison(self, line, cycle):
        """A double-bit error in the line's dirty data, found by a request granted in cycle or by the scrubber."""
        state = self.line_state(line)
        if state.ecc_poison_cycle is None or cycle < state.ecc_poison_cycle:
            state.ecc_poison_cycle = cycle

    def ecc_refetch(self, line, found=1, possible=0):
        """A double-bit data error in a clean line: the way is dropped and the line read again.

        The host holds the line's value, so responses need nothing new. A
        request that found the error is answered ST_OK after the refetch, at
        no fixed latency, and only the counters see it.
        """
        state = self.line_state(line)
        held = bytes(self.read_host(self.line_address(line), self.cfg.line_bytes))
        if held != state.value:
            raise ModelError(f"{self.name} line {line:#x}: a clean-line error injected into a line the host "
                             f"does not hold as the model does")
        self.events.refetch_dropped(self.cfg.set_of_line(line))
        self.events.ecc_found("ecc_uncorrected", found)
        if possible:
            self.events.ecc_possible("ecc_uncorrected", possible)

    def ecc_drop_dirty(self, line):
        """A double-bit tag error dropped the line's dirty way, so the host copy is current again.

        Call it only while no request of the line is in flight.
        """
        state = self.line_state(line)
        if state.effect or state.deferred:
            raise ModelError(f"{self.name} line {line:#x}: dropped by a tag error while requests wait on it")
        held = bytes(self.read_host(self.line_address(line), self.cfg.line_bytes))
        state.versions.append(held)
        state.last_wb_version = len(state.versions) - 1
        state.host_version = state.last_wb_version

    def has_waiters(self, line):
        state = self.lines.get(line)
        return state is not None and (bool(state.effect) or bool(state.deferred))

    def pending(self):
        return sum(len(tags) for tags in self.outstanding)

    def expected_host(self, line):
        """Bytes the host must hold for a line once every dirty line is written back."""
        state = self.lines.get(line)
        if state is None or state.poisoned or state.wb_error_cycle is not None:
            return None
        if state.ecc_poison_cycle is not None:
            return None
        return state.value

    def check_idle(self):
        problems = []
        for client, tags in enumerate(self.outstanding):
            for txn in tags.values():
                problems.append(f"{txn.describe()}: no response")
        for line, state in self.lines.items():
            if state.effect or state.deferred:
                problems.append(f"{self.name} line {line:#x}: requests left unresolved")
            if state.owner is not None:
                problems.append(f"{self.name} line {line:#x}: still locked by client {state.owner} at the end")
            try:
                self._match_writebacks(state, final=True)
            except ModelError as error:
                problems.append(str(error))
        for unlock in self.unlocks:
            problem = self._check_release_order(unlock)
            if problem:
                problems.append(problem)
        return problems

    def abandon(self):
        """Check write-backs against every version that could have been reached, then forget all."""
        problems = []
        for state in self.lines.values():
            extra = []
            value = state.value
            for txn in state.effect:
                if txn.op in (OP_WRITE, OP_WRITE_UNLOCK):
                    value = self.merged(value, txn.offset, txn.data, txn.mask)
                    extra.append(value)
            try:
                self._match_writebacks(state, final=True, extra_versions=extra)
            except ModelError as error:
                problems.append(str(error))
        base, size = self.table_base, self.table_size
        touched = self.touched
        self.reset()
        self.touched = touched
        self.table_base, self.table_size = base, size
        return problems


class SubsystemModel:
    """The five caches, each with its own order. Between caches nothing is ordered."""

    def __init__(self, read_host, strict_chains=False):
        self.caches = {name: CacheModel(name, read_host, strict_chains) for name in CONFIGS}

    def __getitem__(self, name):
        return self.caches[name]

    def reset(self):
        problems = []
        for cache in self.caches.values():
            problems += cache.abandon()
            cache.table_base, cache.table_size = 0, 0
        return problems

    def check_idle(self):
        problems = []
        for cache in self.caches.values():
            problems += cache.check_idle()
        return problems


# Event counters, in register order
COUNTERS = ("hit", "miss", "merge", "eviction", "ecc_corrected", "ecc_uncorrected", "prefetch_drop")
COUNTER_WRAP = 1 << 32

# The translation unit reads at most one MPT entry and two MTT entries per walk
WALK_READS = {"mpt": 1, "mtt": 2}


class CacheEvents:
    """What the ports show of one cache's counted events, kept as a range per counter.

    A request's class (hit, miss, merge) is internal, so the ports fix only
    some sums: every read on the host port is one miss, and every request
    that is not answered with an early status is one hit, miss or merge.
    Prefetches are not seen at all, and ECC errors are seen only as far as
    the tests that inject them can tell.
    """

    def __init__(self, cfg):
        self.cfg = cfg
        self.requests = []
        self.reads = 0
        self.reads_by_set = {}
        self.failed_by_set = {}
        self.writebacks_by_set = {}
        self.dropped_by_set = {}
        self.ecc = {"ecc_corrected": [0, 0], "ecc_uncorrected": [0, 0]}
        self.ecc_evictions = 0
        self.base = dict.fromkeys(COUNTERS, 0)
        self.func_base = {}
        self.split_masks = False

    # port events
    def granted(self, txn):
        self.requests.append(txn)

    def fill(self, line, error):
        set_index = self.cfg.set_of_line(line)
        self.reads += 1
        self.reads_by_set[set_index] = self.reads_by_set.get(set_index, 0) + 1
        if error:
            self.failed_by_set[set_index] = self.failed_by_set.get(set_index, 0) + 1

    def writeback(self, line):
        set_index = self.cfg.set_of_line(line)
        self.writebacks_by_set[set_index] = self.writebacks_by_set.get(set_index, 0) + 1

    # what the tests know of injected errors
    def ecc_found(self, counter, count=1):
        """Errors a test has made certain to be found and counted."""
        self.ecc[counter][0] += count
        self.ecc[counter][1] += count

    def ecc_possible(self, counter, count=1):
        """Errors that may or may not be found before the end of the test."""
        self.ecc[counter][1] += count

    def way_dropped(self, set_index, count=1):
        """Ways a test has made invalid by an error, so a later miss may take them without an eviction."""
        self.dropped_by_set[set_index] = self.dropped_by_set.get(set_index, 0) + count

    def refetch_dropped(self, set_index, count=1):
        """Clean lines dropped at S5. A miss that took the way at S3 in that cycle keeps it and counts an eviction."""
        self.way_dropped(set_index, count)
        self.ecc_evictions += count

    def preset(self, counter, value):
        """The counter was written to value while the cache was idle."""
        self.base[counter] = value - self._exact_so_far(counter)

    def _exact_so_far(self, counter):
        low, high = self.ranges()[counter]
        if low != high:
            raise ModelError(f"{self.cfg.name} {counter} counter preset while its count is not exact")
        return low

    def preset_func_hit(self, func, value, counted=None, walks=None):
        """A function's hit counter was written to value while the cache was idle.

        counted is the test's own count of the function's hits so far. Without
        it the model's range must be exact.
        """
        if counted is None:
            low, high = self.func_hit_ranges(walks).get(func, (0, 0))
            if low != high:
                raise ModelError(f"{self.cfg.name} hit counter of function {func} preset while its count is not "
                                 f"exact")
            counted = low
        self.func_base[func] = value - counted

    # expected counts
    def func_hit_ranges(self, walks=None):
        """(low, high) of the hit counter of each function seen, before wrapping, for an idle cache.

        A response with ST_OK at exactly t+5 is a hit, as for the hit counter.
        Any other ST_OK may be a hit that waited for its port or a replay that
        hit, and an ST_LOCK_ERR answer may count too. walks gives the number of
        translations of each function, whose walk reads may hit.
        """
        ranges = {}
        for txn in self.requests:
            if txn.status is None or txn.early in (ST_UNSUPPORTED, ST_RANGE_ERR):
                continue
            low, high = ranges.get(txn.func, (0, 0))
            if txn.status == ST_OK and txn.rsp_cycle == txn.grant + HIT_LATENCY:
                low += 1
                high += 1
            elif txn.status in (ST_OK, ST_LOCK_ERR):
                high += 1
            ranges[txn.func] = (low, high)
        per_walk = WALK_READS.get(self.cfg.name, 0)
        for func, count in (walks or {}).items():
            low, high = ranges.get(func, (0, 0))
            ranges[func] = (low, high + count * per_walk)
        return ranges

    def compare_func_hits(self, read, hit_read, walks=None):
        """Problems with the per-function hit counters read, a list by function, and the hit counter read."""
        problems = []
        ranges = self.func_hit_ranges(walks)
        total = 0
        for func, value in enumerate(read):
            low, high = ranges.get(func, (0, 0))
            seen = (value - self.func_base.get(func, 0)) % COUNTER_WRAP
            total += seen
            if not low <= seen <= high:
                base = self.func_base.get(func, 0)
                where = f"exactly {(low + base) % COUNTER_WRAP}" if low == high else \
                    f"between {(low + base) % COUNTER_WRAP} and {(high + base) % COUNTER_WRAP}"
                problems.append(f"{self.cfg.name} hit counter of function {func} reads {value}, expected {where}")
        hits = (hit_read - self.base["hit"]) % COUNTER_WRAP
        if total % COUNTER_WRAP != hits:
            problems.append(f"{self.cfg.name} per-function hit counters add up to {total % COUNTER_WRAP} counted "
                            f"hits, the hit counter to {hits}")
        return problems

    def _classes(self):
        sure = ambiguous = fixed_ok = 0
        self.late_poisoned = 0
        for txn in self.requests:
            if txn.status is None or txn.early in (ST_UNSUPPORTED, ST_RANGE_ERR):
                continue

            # ST_POISONED at t+5 counts in none. A later one either waited in a chain for a failed
            # write-back, a miss or merge whose head may have had no read, or was a replay answered at its t+5.
            if txn.status == ST_POISONED:
                if txn.rsp_cycle > txn.grant + HIT_LATENCY:
                    ambiguous += 1
                    self.late_poisoned += 1
                continue
            if txn.early is not None or txn.status == ST_LOCK_ERR:
                ambiguous += 1
                continue
            sure += 1
            if txn.status == ST_OK and txn.rsp_cycle == txn.grant + HIT_LATENCY:
                fixed_ok += 1
        return sure, ambiguous, fixed_ok

    def ranges(self, hints=0, translations=0, maintained=False):
        """(low, high) of each counter, before wrapping, for an idle cache.

        Maintenance commands free ways and write lines back without a miss, so
        with any of them the evictions keep only their upper bound. Once a way
        mask of the cache has left out a way, every miss may evict.
        """
        sure, ambiguous, fixed_ok = self._classes()
        internal = translations * WALK_READS.get(self.cfg.name, 0)
        prefetches = 0
        if self.cfg.name == "qpc":
            prefetches = hints
        elif self.cfg.name == "mtt":
            prefetches = sum(1 for txn in self.requests if txn.early is None and txn.op == OP_READ)
            prefetches += internal
        miss = self.reads
        total = (sure, sure + ambiguous + internal + prefetches)
        eviction_low = eviction_high = 0
        for set_index, misses in self.reads_by_set.items():
            freed = self.failed_by_set.get(set_index, 0) + self.dropped_by_set.get(set_index, 0)

            # A mask of fewer ways evicts while other ways of the set are still invalid
            eviction_high += misses if self.split_masks else max(0, misses - self.cfg.ways)
            if not maintained:
                eviction_low += max(self.writebacks_by_set.get(set_index, 0), misses - self.cfg.ways - freed)
        ranges = {
            "miss": (miss, miss + self.late_poisoned),
            "hit": (fixed_ok, max(fixed_ok, total[1] - miss)),
            "merge": (0, max(0, total[1] - miss - fixed_ok)),
            "eviction": (eviction_low, eviction_high + self.late_poisoned + self.ecc_evictions),
            "ecc_corrected": tuple(self.ecc["ecc_corrected"]),
            "ecc_uncorrected": tuple(self.ecc["ecc_uncorrected"]),
            "prefetch_drop": (0, prefetches),
        }
        ranges["hit_merge_miss"] = total
        return ranges

    def compare(self, read, hints=0, translations=0, maintained=False):
        """Problems with the counter values read, a dict by counter name."""
        problems = []
        ranges = self.ranges(hints, translations, maintained)
        for counter in COUNTERS:
            low, high = (value + self.base[counter] for value in ranges[counter])
            seen = read[counter]
            if high - low >= COUNTER_WRAP:
                continue
            if (seen - low) % COUNTER_WRAP > high - low:
                where = f"exactly {low % COUNTER_WRAP}" if low == high else \
                    f"between {low % COUNTER_WRAP} and {high % COUNTER_WRAP}"
                problems.append(f"{self.cfg.name} {counter} counter reads {seen}, expected {where}")
        low, high = ranges["hit_merge_miss"]
        low += self.base["hit"] + self.base["merge"] + self.base["miss"]
        high += self.base["hit"] + self.base["merge"] + self.base["miss"]
        seen = read["hit"] + read["merge"] + read["miss"]
        if (seen - low) % COUNTER_WRAP > high - low:
            problems.append(f"{self.cfg.name} hit + merge + miss counters sum to {seen % COUNTER_WRAP}, "
                            f"expected between {low % COUNTER_WRAP} and {high % COUNTER_WRAP}")
        return problems


# Translation walk, as the translation unit must do it
XL_OK = 0
XL_INVALID_KEY = 1
XL_PD_MISMATCH = 2
XL_ACCESS_DENIED = 3
XL_OUT_OF_BOUNDS = 4
XL_NOT_PRESENT = 5
XL_HOST_ERR = 6
XL_POISONED = 7

MPT_FIELDS = {"valid": (0, 1), "key": (1, 32), "pd": (33, 24), "access": (57, 4), "levels": (61, 2),
              "page_shift": (63, 5), "virt_base": (68, 64), "length": (132, 64), "mtt_index": (196, 24),
              "phys_base": (220, 64)}


def field(value, position, width):
    return (value >> position) & ((1 << width) - 1)


def translate(read_mpt, read_mtt, key, pd, access, virt_addr, length):
    """Walk one translation over entry images. read_mpt and read_mtt return an entry or None if out of range."""
    mpt = read_mpt(key >> 8)
    if mpt is None:
        return XL_INVALID_KEY, 0
    entry = {name: field(mpt, *place) for name, place in MPT_FIELDS.items()}
    span = max(length, 1)
    if not entry["valid"] or entry["key"] != key or entry["levels"] > 2:
        return XL_INVALID_KEY, 0
    if entry["pd"] != pd:
        return XL_PD_MISMATCH, 0
    if access & ~entry["access"]:
        return XL_ACCESS_DENIED, 0
    if virt_addr < entry["virt_base"] or virt_addr + span > entry["virt_base"] + entry["length"]:
        return XL_OUT_OF_BOUNDS, 0
    offset = virt_addr - entry["virt_base"]
    shift = entry["page_shift"]
    if offset >> shift != (offset + span - 1) >> shift:
        return XL_OUT_OF_BOUNDS, 0
    page, within = offset >> shift, offset & ((1 << shift) - 1)
    if entry["levels"] == 0:
        return XL_OK, (entry["phys_base"] + offset) % (1 << 64)

    def leaf_read(index):
        if index >= 1 << 24:
            return None
        value = read_mtt(index)
        if value is None or not value & 1:
            return None
        return value >> 12

    if entry["levels"] == 1:
        frame = leaf_read(entry["mtt_index"] + page)
    else:
        directory = leaf_read(entry["mtt_index"] + (page >> 3))
        frame = None if directory is None else leaf_read((directory & 0xFFFFF8) | (page & 7))
    if frame is None:
        return XL_NOT_PRESENT, 0
    return XL_OK, ((frame << 12) + within) % (1 << 64)
