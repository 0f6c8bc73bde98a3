"""Unit tests of the outstanding manager with its PID pool and response router.

The testbench plays the tag pipeline (lookups and commands at S3), the host
(fetches and fill beats), the write-back buffer and the clients, and checks
every event against the chain reference in mshr_model.
"""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from mshr_model import (
    OP_PREFETCH,
    OP_READ,
    OP_WRITE,
    ST_HOST_ERR,
    ST_OK,
    ST_POISONED,
    ModelError,
    MshrModel,
)

CMD_MISS, CMD_PARK, CMD_APPEND, CMD_UNPARK, CMD_REPARK = range(5)
NUM_REQUESTERS = 9
BEAT_BYTES = 64

# Engine sizes of the two harness builds (CFG_SEL 0 is QPC, 4 is MTT)
CONFIGS = {
    0: dict(pids=64, line_bytes=256, offset_bits=0, sets=512, ways=4, wb_slots=32),
    4: dict(pids=128, line_bytes=64, offset_bits=3, sets=1024, ways=4, wb_slots=64),
}

# ctl_t fields, most significant first
CTL_FIELDS = [
    ("op", 4),
    ("requester", 4),
    ("func", 6),
    ("tag", 8),
    ("index", 24),
    ("replay", 1),
    ("wake", 1),
    ("pid", 7),
    ("early_valid", 1),
    ("early_status", 4),
]


def pack_ctl(**values):
    word = 0
    for name, width in CTL_FIELDS:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack_ctl(word):
    values = {}
    for name, width in reversed(CTL_FIELDS):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def value(handle):
    return int(handle.value)


def lane(bits, index, width):
    """Element of a packed array read as a bit string, which may hold X elsewhere."""
    end = len(bits) - index * width
    return int(bits[end - width:end], 2)


def to_int(data):
    return int.from_bytes(data, "little")


def to_bytes(number, length):
    return number.to_bytes(length, "little")


class Env:
    """Drives one harness and checks it against the reference, cycle by cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cfg = CONFIGS[int(os.environ.get("MSHR_CFG_SEL", "0"))]
        self.pids = self.cfg["pids"]
        self.line_bytes = self.cfg["line_bytes"]
        self.line_bits = self.line_bytes * 8
        self.beats = max(1, self.line_bytes // BEAT_BYTES)
        self.model = MshrModel(self.pids, self.line_bytes, self.beats)
        self.cycle = 0
        self.requests = deque()
        self.actions = {}
        self.fills = {}
        self.released = {}
        self.chain_order = {}
        self.first_valid = {}
        self.port_cycle = {}
        self.last_beat = {}
        self.responses = 0
        self.installs = []
        self.frees = 0
        self.parked = {}
        # Holds: the round-robin pointer, and the end of a hold whose way
        # was not taken, which wakes the set a cycle later
        self.hold_pointer = 0
        self.hold_end = None
        self.pending_end = None
        self.edge_cmd_pid = None
        self.slots = [dict(busy=False, poisoned=False, line=0) for _ in range(self.cfg["wb_slots"])]
        self.alloc = None
        # Slot, line and wait each PID last recorded, for the slot match check
        self.wait_record = {}
        self.match_checks = 0
        self.host_error_lines = set()
        self.race_hits = 0
        self.spills = 0
        self.wakes = []
        self.holds = 0
        self.hold_ends = 0
        # Knobs
        self.fetch_ready_p = 1.0
        self.inst_ready_p = 1.0
        self.rsp_ready_p = [1.0] * NUM_REQUESTERS
        self.wake_ready_p = 1.0
        self.latency = (20, 60)
        self.beat_error_p = 0.0
        self.unpark_p = 0.7
        self.rbeat_hold = False

    # Host memory, a fixed pattern per line
    def host_line(self, line):
        return random.Random(line * 7919 + 17).randbytes(self.line_bytes)

    def line_set(self, line):
        return line % self.cfg["sets"]

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        for name in (
            "alloc_i", "cmd_valid_i", "cmd_i", "cmd_pid_i", "cmd_head_i", "cmd_line_i",
            "cmd_way_i", "cmd_ctl_i", "cmd_wb_wait_i", "cmd_wb_slot_i", "cmd_keep_wake_i", "cmd_keep_hold_i",
            "cmd_data_i", "cmd_mask_i", "lookup_line_i", "inst_ready_i", "wb_busy_i",
            "wb_poisoned_i", "wb_alloc_valid_i", "wb_alloc_slot_i", "wb_alloc_line_i",
            "fetch_ready_i", "rbeat_valid_i", "rbeat_pid_i",
            "rbeat_data_i", "rbeat_err_i", "wake_ready_i", "grant_valid_i",
            "grant_requester_i", "credit_ret_valid_i", "credit_ret_requester_i",
            "s5_valid_i", "s5_requester_i", "s5_pid_i", "rsp_ready_i",
        ):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        if value(dut.free_count_o) != self.pids or value(dut.avail_o) != 1:
            raise ModelError("PID pool not full and usable after reset")

    # Requests the testbench plays through S3
    def request(self, line, op=OP_READ, requester=0, data=None, mask=0, park=False, wb_slot=None):
        if data is None:
            data = bytes(self.rng.getrandbits(8) for _ in range(self.line_bytes))
        self.requests.append(
            dict(kind="req", line=line, op=op, requester=requester, data=data, mask=mask,
                 park=park, wb_slot=wb_slot)
        )

    async def allocate(self, slot, line):
        """Give a free slot a new line, as the buffer does at S3, in one cycle."""
        state = self.slots[slot]
        if state["busy"] or state["poisoned"]:
            raise ModelError(f"testbench: slot {slot} allocated while in use")
        self.alloc = (slot, line)
        await self.step()

    def random_write(self, line, requester):
        data = bytes(self.rng.getrandbits(8) for _ in range(self.line_bytes))
        mask = self.rng.getrandbits(self.line_bytes)
        self.request(line, OP_WRITE, requester, data, mask)

    def _drive_cmd(self):
        dut = self.dut
        dut.cmd_valid_i.value = 0
        dut.alloc_i.value = 0
        pending = self.actions.pop(self.cycle, None)
        if pending is None and self.requests:
            pending = self.requests[0]
            if pending["kind"] == "req" and not value(dut.avail_o):
                return None
            self.requests.popleft()
        if pending is None:
            dut.lookup_line_i.value = self.rng.getrandbits(8)
            return None
        cmd = dict(pending)
        if cmd["kind"] == "req":
            line = cmd["line"]
            head = self.model.head_of(line)
            pid = value(dut.pid_o)
            cmd["pid"] = pid
            if head is not None:
                cmd["cmd"] = CMD_APPEND
                cmd["head"] = head
            elif cmd["park"]:
                cmd["cmd"] = CMD_PARK
            else:
                cmd["cmd"] = CMD_MISS
                cmd["way"] = self.rng.randrange(self.cfg["ways"])
            dut.alloc_i.value = 1
            dut.lookup_line_i.value = line
            dut.cmd_line_i.value = line
            dut.cmd_head_i.value = cmd.get("head", 0)
            dut.cmd_way_i.value = cmd.get("way", 0)
            dut.cmd_ctl_i.value = pack_ctl(
                op=cmd["op"], requester=cmd["requester"], tag=pid & 0xFF,
                index=line << self.cfg["offset_bits"], pid=pid)
            if cmd["wb_slot"] is not None:
                state = self.slots[cmd["wb_slot"]]
                if not (state["busy"] or state["poisoned"]) or state["line"] != line:
                    raise ModelError(f"testbench: wait on slot {cmd['wb_slot']}, which does not hold "
                                     f"line {line:#x}")
            dut.cmd_wb_wait_i.value = int(cmd["wb_slot"] is not None)
            dut.cmd_wb_slot_i.value = cmd["wb_slot"] or 0
            dut.cmd_data_i.value = to_int(cmd["data"])
            dut.cmd_mask_i.value = cmd["mask"]
        else:
            dut.lookup_line_i.value = cmd["line"]
            dut.cmd_line_i.value = cmd["line"]
            dut.cmd_way_i.value = cmd.get("way", 0)
            dut.cmd_wb_wait_i.value = 0
            dut.cmd_keep_wake_i.value = int(cmd.get("keep", False))
            dut.cmd_keep_hold_i.value = int(cmd.get("keep_hold", False))
        dut.cmd_valid_i.value = 1
        dut.cmd_i.value = cmd["cmd"]
        dut.cmd_pid_i.value = cmd["pid"]
        return cmd

    def _drive_beat(self):
        dut = self.dut
        dut.rbeat_valid_i.value = 0
        dut.rbeat_err_i.value = 0
        ready = [pid for pid, fill in self.fills.items() if fill["due"] <= self.cycle]
        if not ready or self.rbeat_hold:
            return None
        pid = self.rng.choice(ready)
        fill = self.fills[pid]
        index = fill["sent"]
        data = fill["data"][index * BEAT_BYTES:(index + 1) * BEAT_BYTES]
        error = fill["errors"][index]
        dut.rbeat_valid_i.value = 1
        dut.rbeat_pid_i.value = pid
        dut.rbeat_data_i.value = to_int(data)
        dut.rbeat_err_i.value = int(error)
        return pid, data, error

    def _drive_wb(self):
        busy = poisoned = 0
        for slot, state in enumerate(self.slots):
            busy |= int(state["busy"]) << slot
            poisoned |= int(state["poisoned"]) << slot
        self.dut.wb_busy_i.value = busy
        self.dut.wb_poisoned_i.value = poisoned
        self.dut.wb_alloc_valid_i.value = int(self.alloc is not None)
        if self.alloc is not None:
            self.dut.wb_alloc_slot_i.value = self.alloc[0]
            self.dut.wb_alloc_line_i.value = self.alloc[1]

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        cmd = self._drive_cmd()
        beat = self._drive_beat()
        self._drive_wb()
        dut.fetch_ready_i.value = int(self.rng.random() < self.fetch_ready_p)
        dut.inst_ready_i.value = int(self.rng.random() < self.inst_ready_p)
        dut.wake_ready_i.value = int(self.rng.random() < self.wake_ready_p)
        ready = 0
        for requester in range(NUM_REQUESTERS):
            ready |= int(self.rng.random() < self.rsp_ready_p[requester]) << requester
        dut.rsp_ready_i.value = ready

        await ReadOnly()
        self._sample(cmd, beat)
        await RisingEdge(dut.clk_i)
        self.cycle += 1
        if self.alloc is not None:
            slot, line = self.alloc
            self.slots[slot].update(busy=True, poisoned=False, line=line)
            self.alloc = None

    def _check_known(self):
        # Flags and pool state are known in every cycle out of reset, payloads while valid
        dut = self.dut
        flags = ["avail_o", "free_count_o", "free_mask_o", "lookup_hit_o", "lookup_parked_o", "inst_valid_o",
                 "fetch_valid_o", "fill_err_valid_o", "wake_valid_o", "rel_valid_o", "spill_done_o",
                 "rsp_valid_o", "credit_ok_o", "skip_grant_o"]
        payloads = {"avail_o": ["pid_o"], "lookup_hit_o": ["lookup_pid_o"],
                    "inst_valid_o": ["inst_line_o", "inst_way_o", "inst_dirty_o", "inst_fail_o", "inst_data_o"],
                    "fetch_valid_o": ["fetch_pid_o", "fetch_line_o"],
                    "fill_err_valid_o": ["fill_err_resp_o", "fill_err_line_o"],
                    "wake_valid_o": ["wake_ctl_o", "wake_line_o"],
                    "rel_valid_o": ["rel_accept_o", "rel_pid_o", "rel_status_o", "rel_line_o"],
                    "spill_done_o": ["spill_done_pid_o"]}
        unknown = [name for name in flags if not getattr(dut, name).value.is_resolvable]
        for flag, names in payloads.items():
            handle = getattr(dut, flag)
            if handle.value.is_resolvable and int(handle.value):
                unknown += [name for name in names if not getattr(dut, name).value.is_resolvable]
        if unknown:
            raise ModelError(f"cycle {self.cycle} after reset: unknown value on {', '.join(unknown)}")

    def _check_slot_match(self):
        # A waiting PID's match flop must say whether its slot holds its line,
        # by the testbench's own slot lines
        fill = self.dut.u_mshr.u_fill
        match = value(fill.wb_match_q)
        for pid, (slot, line, wait) in self.wait_record.items():
            if not wait:
                continue
            expected = int(self.slots[slot]["line"] == line)
            if (match >> pid) & 1 != expected:
                raise ModelError(f"cycle {self.cycle}: slot match of PID {pid} (slot {slot}, line "
                                 f"{line:#x}) is {(match >> pid) & 1}, expected {expected}")
            self.match_checks += 1

    def _record_wait(self, cmd):
        kind = cmd["cmd"]
        pid = cmd["pid"]
        if kind in (CMD_MISS, CMD_PARK):
            slot = cmd["wb_slot"]
            self.wait_record[pid] = (slot or 0, cmd["line"], slot is not None)
        elif kind == CMD_APPEND:
            self.wait_record[pid] = (0, cmd["line"], False)
        elif kind == CMD_UNPARK:
            slot, line, _ = self.wait_record[pid]
            self.wait_record[pid] = (slot, line, False)

    def _sample(self, cmd, beat):
        dut = self.dut
        model = self.model
        self._check_known()
        self._check_slot_match()
        if cmd is not None:
            self._record_wait(cmd)

        # Lookup against the reference CAM before this edge's command
        self.edge_cmd_pid = None
        if cmd is not None:
            head = model.head_of(cmd["line"])
            hit = value(dut.lookup_hit_o)
            if hit != (head is not None) or (hit and value(dut.lookup_pid_o) != head):
                raise ModelError(f"lookup of line {cmd['line']:#x} gave hit={hit}, expected head {head}")
            self._apply_cmd(cmd)

        # Close racing an append
        release = dut.u_mshr.u_release
        if value(release.tail_now) and value(release.append_now):
            self.race_hits += 1

        # Released responses
        if value(dut.rel_valid_o):
            pid = value(dut.rel_pid_o)
            status = value(dut.rel_status_o)
            line = to_bytes(value(dut.rel_line_o), self.line_bytes)
            model.release(pid, status, line)
            entry = model.entries[pid]
            position = entry.chain.entries.index(entry)
            # A PID can be reused once its response is in the FIFO, so more than
            # one response may wait under one PID.
            self.released.setdefault((entry.requester, pid), deque()).append(
                (status, line, entry.chain, position))
            if value(dut.rel_accept_o):
                model.response_done(pid)
            else:
                self.spills += 1
        if value(dut.spill_done_o):
            model.response_done(value(dut.spill_done_pid_o))

        # Client ports
        valid = value(dut.rsp_valid_o)
        ready = value(dut.rsp_ready_i)
        pids = str(dut.rsp_pid_o.value) if valid else ""
        for requester in range(NUM_REQUESTERS):
            if not (valid >> requester) & 1:
                continue
            pid = lane(pids, requester, 7)
            self.first_valid.setdefault(pid, self.cycle)
            if (ready >> requester) & 1:
                status = lane(str(dut.rsp_status_o.value), requester, 4)
                line = to_bytes(lane(str(dut.rsp_line_o.value), requester, self.line_bits),
                                self.line_bytes)
                waiting = self.released.get((requester, pid))
                if not waiting:
                    raise ModelError(f"port {requester} gave a response for PID {pid} with no release")
                expected = waiting.popleft()
                if not waiting:
                    del self.released[(requester, pid)]
                if expected[:2] != (status, line):
                    raise ModelError(
                        f"port {requester} response for PID {pid} differs from its release: "
                        f"status {status}, expected {expected[0]}")
                # Responses of one chain to one client leave in chain order
                chain, position = expected[2:]
                previous = self.chain_order.get((id(chain), requester), -1)
                if position < previous:
                    raise ModelError(f"port {requester} answered PID {pid} out of chain order")
                self.chain_order[(id(chain), requester)] = position
                self.port_cycle[pid] = self.cycle
                self.first_valid.pop(pid, None)
                self.responses += 1

        # End of a hold at the last edge: every head of the set but the
        # holder is woken, as every head waits for every way here
        if self.hold_end is not None:
            end_set, end_pid = self.hold_end
            for pid, state in self.parked.items():
                if self.line_set(state["line"]) == end_set and pid != end_pid:
                    state["pending"] = True
        self.hold_end = self.pending_end
        self.pending_end = None

        # Install. The way is held for the first parked head of the set after
        # the last one picked that is neither in flight nor holding, and only
        # that head is woken. Without one, every head of the set is woken.
        if value(dut.inst_valid_o) and value(dut.inst_ready_i):
            line = value(dut.inst_line_o)
            way = value(dut.inst_way_o)
            chain = model.install(
                line, way, bool(value(dut.inst_dirty_o)),
                bool(value(dut.inst_fail_o)), to_bytes(value(dut.inst_data_o), self.line_bytes))
            self.installs.append((self.cycle, chain))
            same_set = [pid for pid, state in self.parked.items()
                        if self.line_set(state["line"]) == self.line_set(line)]
            candidates = [pid for pid in same_set if not self.parked[pid]["flight"]
                          and self.parked[pid].get("hold") is None and pid != self.edge_cmd_pid]
            if candidates:
                later = sorted(pid for pid in candidates if pid >= self.hold_pointer)
                pick = later[0] if later else min(candidates)
                self.parked[pick]["pending"] = True
                self.parked[pick]["hold"] = way
                self.hold_pointer = (pick + 1) % self.pids
                self.holds += 1
            else:
                for pid in same_set:
                    self.parked[pid]["pending"] = True

        # Fetch
        if value(dut.fetch_valid_o) and value(dut.fetch_ready_i):
            pid = value(dut.fetch_pid_o)
            line = value(dut.fetch_line_o)
            chain = model.heads.get(pid)
            if chain is not None and chain.wb_slot is not None:
                slot = self.slots[chain.wb_slot]
                if slot["busy"] and slot["line"] == line:
                    raise ModelError(f"fetch of line {line:#x} passed its own write-back")
            model.fetch(pid, line)
            errors = [self.rng.random() < self.beat_error_p for _ in range(self.beats)]
            if line in self.host_error_lines:
                errors[self.rng.randrange(self.beats)] = True
            self.fills[pid] = dict(
                due=self.cycle + self.rng.randint(*self.latency), sent=0,
                data=self.host_line(line), errors=errors)

        # Fill beat
        if beat is not None:
            pid, data, error = beat
            model.beat(pid, data, error)
            fill = self.fills[pid]
            fill["sent"] += 1
            if fill["sent"] == self.beats:
                del self.fills[pid]
                self.last_beat[pid] = self.cycle

        # Wake offer taken; S3 decides three cycles later
        if value(dut.wake_valid_o) and value(dut.wake_ready_i):
            ctl = unpack_ctl(value(dut.wake_ctl_o))
            pid = ctl["pid"]
            state = self.parked.get(pid)
            if state is None or not state["pending"] or state["flight"]:
                raise ModelError(f"wake of PID {pid}, which has no install pending")
            if value(dut.wake_line_o) != state["line"] or not ctl["wake"]:
                raise ModelError(f"wake of PID {pid} with the wrong line or control word")
            state["pending"] = False
            state["flight"] = True
            self.wakes.append(pid)
            when = self.cycle + 3
            while when in self.actions:
                when += 1
            if self.rng.random() < self.unpark_p:
                self.actions[when] = dict(kind="unpark", cmd=CMD_UNPARK, pid=pid, line=state["line"],
                                          way=self.rng.randrange(self.cfg["ways"]))
            else:
                self.actions[when] = dict(kind="repark", cmd=CMD_REPARK, pid=pid, line=state["line"],
                                          keep=self.rng.random() < 0.3)

        # PID return
        mask = value(dut.free_mask_o)
        pid = 0
        while mask:
            if mask & 1:
                model.free(pid)
                self.frees += 1
            mask >>= 1
            pid += 1

    def _apply_cmd(self, cmd):
        model = self.model
        kind = cmd["cmd"]
        installed_set = None
        if value(self.dut.inst_valid_o) and value(self.dut.inst_ready_i):
            installed_set = self.line_set(value(self.dut.inst_line_o))
        end_set = self.hold_end[0] if self.hold_end is not None else None
        self.edge_cmd_pid = cmd["pid"] if kind in (CMD_PARK, CMD_REPARK, CMD_UNPARK) else None
        if kind in (CMD_UNPARK, CMD_REPARK):
            way = self.parked[cmd["pid"]].get("hold")
            if way is not None and not (kind == CMD_UNPARK and cmd["way"] == way):
                self.hold_ends += 1
                next_end = (self.line_set(cmd["line"]), cmd["pid"])
            else:
                next_end = None
        if kind == CMD_APPEND:
            model.append(cmd["head"], cmd["pid"], cmd["op"], cmd["requester"], cmd["data"], cmd["mask"])
        elif kind in (CMD_MISS, CMD_PARK):
            model.new_head(cmd["pid"], cmd["line"], cmd.get("way"), cmd["op"], cmd["requester"],
                           cmd["data"], cmd["mask"], parked=kind == CMD_PARK, wb_slot=cmd["wb_slot"])
            if kind == CMD_PARK:
                self.parked[cmd["pid"]] = dict(
                    line=cmd["line"], flight=False,
                    pending=self.line_set(cmd["line"]) in (installed_set, end_set))
        elif kind == CMD_UNPARK:
            model.unpark(cmd["pid"], cmd["way"])
            del self.parked[cmd["pid"]]
        elif kind == CMD_REPARK:
            state = self.parked[cmd["pid"]]
            state["flight"] = False
            state["pending"] = state["pending"] or cmd["keep"]
            state["hold"] = None
            if self.line_set(cmd["line"]) in (installed_set, end_set):
                state["pending"] = True
        if kind in (CMD_UNPARK, CMD_REPARK) and next_end is not None:
            self.pending_end = next_end

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        """Run until every request is answered and every PID is back."""
        self.rsp_ready_p = [1.0] * NUM_REQUESTERS
        self.inst_ready_p = 1.0
        self.fetch_ready_p = 1.0
        self.wake_ready_p = 1.0
        self.rbeat_hold = False
        for slot in self.slots:
            slot["busy"] = False
        self.unpark_p = 1.0
        start = self.cycle
        while True:
            await self.step()
            # A parked head with nothing to wake it gets a miss in its set
            if not self.requests and not self.actions:
                for pid, state in self.parked.items():
                    if not state["pending"] and not state["flight"]:
                        other = state["line"] + self.cfg["sets"] * (1 + self.rng.randrange(50, 60))
                        if self.model.head_of(other) is None:
                            self.request(other, OP_READ, 0)
                        break
            idle = (not self.requests and not self.actions and not self.fills and not self.released
                    and self.model.idle() and value(self.dut.free_count_o) == self.pids)
            if idle:
                return
            if self.cycle - start > limit:
                raise ModelError(
                    f"watchdog: not drained after {limit} cycles "
                    f"({len(self.model.entries)} PIDs in use, {len(self.requests)} requests waiting)")


async def setup(dut, seed=1):
    env = Env(dut, seed)
    await env.start()
    return env


@cocotb.test()
async def test_single_miss(dut):
    """One read miss is fetched, answered, installed clean and its PID returned."""
    env = await setup(dut)
    env.request(0x10, OP_READ, 2)
    await env.drain()
    assert env.responses == 1
    assert len(env.installs) == 1 and env.installs[0][1].status == ST_OK
    assert env.frees == 1


@cocotb.test()
async def test_release_bound(dut):
    """The nth entry of a chain answers within n+3 cycles of the last fill beat."""
    env = await setup(dut, seed=2)
    env.latency = (30, 30)
    for length in range(1, 9):
        line = 0x40 + length
        for position in range(length):
            requester = position % NUM_REQUESTERS
            if position % 3 == 1:
                env.random_write(line, requester)
            else:
                env.request(line, OP_READ, requester)
        await env.drain()
        chain = env.installs[-1][1]
        last = env.last_beat[chain.head]
        for position, entry in enumerate(chain.entries, start=1):
            answered = env.port_cycle[entry.pid]
            assert answered - last <= position + 3, (
                f"chain of {length}: entry {position} answered {answered - last} cycles after the fill")
        dut._log.info("chain of %d: last entry answered %d cycles after the fill",
                      length, env.port_cycle[chain.entries[-1].pid] - last)


@cocotb.test()
async def test_writes_in_order(dut):
    """Overlapping writes from several clients are merged in arrival order."""
    env = await setup(dut, seed=3)
    line = 0x77
    for position in range(12):
        requester = env.rng.randrange(NUM_REQUESTERS)
        if position % 2:
            env.request(line, OP_READ, requester)
        else:
            env.random_write(line, requester)
    await env.drain()
    assert env.responses == 12
    assert len(env.installs) == 1


@cocotb.test()
async def test_append_races_close(dut):
    """An append that lands on the tail as the walk reaches it keeps the walk going."""
    env = await setup(dut, seed=4)
    env.latency = (10, 10)
    for delay in range(0, 16):
        line = 0x100 + delay
        env.request(line, OP_READ, 1)
        await env.run(1)
        await env.run(10 + delay // 2)
        env.random_write(line, 3)
        env.request(line, OP_READ, 4)
        await env.drain()
    assert env.race_hits > 0, "no append met a close in this test"
    dut._log.info("appends that met a close: %d", env.race_hits)


@cocotb.test()
async def test_fill_error(dut):
    """An error beat fails the whole chain: host-error status, writes dropped, failed install."""
    env = await setup(dut, seed=5)
    line = 0x33
    env.host_error_lines.add(line)
    for position in range(5):
        if position % 2:
            env.random_write(line, position)
        else:
            env.request(line, OP_READ, position)
    await env.drain()
    assert env.installs[-1][1].status == ST_HOST_ERR
    # The PIDs come back and serve the next miss to the line
    env.host_error_lines.clear()
    env.request(line, OP_READ, 0)
    await env.drain()
    assert env.installs[-1][1].status == ST_OK


@cocotb.test()
async def test_interleaved_fills(dut):
    """Beats of many fills interleave and every chain gets its own data."""
    env = await setup(dut, seed=6)
    env.latency = (5, 40)
    lines = [0x200 + 3 * n for n in range(20)]
    for round_index in range(4):
        for line in lines:
            if env.rng.random() < 0.4:
                env.random_write(line, env.rng.randrange(NUM_REQUESTERS))
            else:
                env.request(line, OP_READ, env.rng.randrange(NUM_REQUESTERS))
    await env.drain()
    assert len(env.installs) >= len(lines)


@cocotb.test()
async def test_spill(dut):
    """A client that stops taking responses has them spilled and drained later."""
    env = await setup(dut, seed=7)
    env.rsp_ready_p[5] = 0.0
    line = 0x55
    for _ in range(10):
        env.request(line, OP_READ, 5)
    for other in range(4):
        env.request(line + 0x1000 * (other + 1), OP_READ, 1)
    await env.run(400)
    assert env.spills > 0, "no response was spilled"
    assert any(pid in env.model.entries for _, pid in env.released), "spilled PIDs returned early"
    await env.drain()


async def watch_spill_reads(env, record):
    """Spill read requests and handshakes of the router, one row a cycle."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        record.append((env.cycle, value(dut.spill_rd_valid), value(dut.spill_rd_ready),
                       value(dut.spill_rd_pid)))


async def step_until(env, done, limit, what):
    start = env.cycle
    while not done():
        if env.cycle - start > limit:
            raise ModelError(f"watchdog: {what} not seen after {limit} cycles")
        await env.step()


@cocotb.test()
async def test_spill_drain_during_walk(dut):
    """Spilled responses drain while a long chain of another client is walked.

    The line RAM's read port serves the release engine's load of a head's line
    and the router's spill drain otherwise. Later entries are answered from the
    merged line, so every walk cycle after the head's load leaves the port to
    the drain.
    """
    env = await setup(dut, seed=10)
    env.latency = (40, 40)
    spill_requester, walk_requester = 5, 1
    spill_line, walk_line = 0x66, 0x99
    walk_length = 20
    fifo_depth = 4
    record = []
    cocotb.start_soon(watch_spill_reads(env, record))

    # Client 5 stops taking responses, so most of its chain spills
    env.rsp_ready_p[spill_requester] = 0.0
    for _ in range(6):
        env.request(spill_line, OP_READ, spill_requester)
    await step_until(env, lambda: env.model.head_of(spill_line) is not None, 50, "first miss")
    spill_chain = env.model.chain_of(env.model.head_of(spill_line))
    await step_until(env, lambda: not env.requests and all(e.released for e in spill_chain.entries),
                     500, "release of the spilled chain")
    spilled = {entry.pid for entry in spill_chain.entries if not entry.response_done}
    assert len(spilled) >= 2, f"only {len(spilled)} responses spilled"

    # A long chain of client 1, whose port is open
    for _ in range(walk_length):
        env.request(walk_line, OP_READ, walk_requester)
    await step_until(env, lambda: env.model.head_of(walk_line) is not None, 50, "walk chain miss")
    walk_chain = env.model.chain_of(env.model.head_of(walk_line))
    await step_until(env, lambda: walk_chain.entries[0].released, 500, "release of the walk head")
    assert len(walk_chain.entries) == walk_length, "walk chain not complete at its release"
    head_cycle = env.cycle - 1

    # Client 5 takes responses again from the cycle after the head's release
    env.rsp_ready_p[spill_requester] = 1.0
    await step_until(env, lambda: walk_chain.entries[-1].released, 100, "end of the walk")
    last_cycle = env.cycle - 1

    # The FIFO backlog leaves one a cycle; a drain is a handshake, the line a
    # cycle later and its FIFO write, three cycles at most
    deadline = head_cycle + 1 + fifo_depth + 3 * len(spilled)
    assert deadline <= last_cycle, (
        f"walk of {last_cycle - head_cycle} cycles too short for {len(spilled)} spilled")
    taken = {}
    for cycle, valid, ready, pid in record:
        if not head_cycle < cycle <= last_cycle or not valid:
            continue
        if not ready:
            raise ModelError(f"walk cycle {cycle - head_cycle} after the head's release: "
                             f"spill read of PID {pid} refused")
        taken.setdefault(pid, cycle)
    late = sorted(pid for pid in spilled if taken.get(pid, last_cycle + 1) > deadline)
    assert not late, f"spilled PIDs {late} not read by walk cycle {deadline - head_cycle}"
    dut._log.info("%d spilled responses read by walk cycle %d of %d", len(spilled),
                  max(taken[pid] for pid in spilled) - head_cycle, last_cycle - head_cycle)
    await env.drain()


@cocotb.test()
async def test_write_back_wait(dut):
    """A head waiting on a write-back slot fetches after B, or fails poisoned."""
    env = await setup(dut, seed=8)
    await env.allocate(2, 0x90)
    env.request(0x90, OP_WRITE, 1, mask=0xF, wb_slot=2)
    env.request(0x90, OP_READ, 2)
    await env.run(80)
    assert not any(c.line == 0x90 and c.fetched for c in env.model.heads.values())
    env.slots[2]["busy"] = False
    await env.drain()
    assert env.installs[-1][1].status == ST_OK

    await env.allocate(3, 0x91)
    env.request(0x91, OP_WRITE, 1, mask=0xF0, wb_slot=3)
    env.request(0x91, OP_READ, 2)
    await env.run(40)
    head = env.model.head_of(0x91)
    env.model.poison(head)
    env.slots[3].update(busy=False, poisoned=True)
    await env.run(40)
    env.slots[3]["poisoned"] = False
    await env.drain()
    assert env.installs[-1][1].status == ST_POISONED


async def hold_issue(env, line, requester):
    """Park a fetch of a line of its own in the issue register, with the host not ready."""
    env.fetch_ready_p = 0.0
    env.request(line, OP_READ, requester)
    await step_until(env, lambda: value(env.dut.fetch_valid_o) and value(env.dut.fetch_line_o) == line,
                     40, f"fetch of line {line:#x} in the issue register")


@cocotb.test()
async def test_write_back_slot_reused(dut):
    """A head waits on a slot that is freed and allocated again.

    While the slot is free the issue register holds another fetch, so the head
    cannot leave then. Given its own line again the slot blocks the head as
    before. Given another line it no longer holds the head's line, so the head
    is fetched while the slot is still busy.
    """
    env = await setup(dut, seed=13)
    env.latency = (10, 10)
    slot = 5
    line, other = 0x1A0, 0x1A1
    await env.allocate(slot, line)

    # Head on the line, behind the slot's write-back
    await hold_issue(env, 0x2B0, 0)
    env.request(line, OP_READ, 1, wb_slot=slot)
    await env.run(10)
    head = env.model.head_of(line)
    assert head is not None and not env.model.heads[head].fetched

    # B returns, then the slot is taken by the same line again
    env.slots[slot]["busy"] = False
    await env.run(4)
    await env.allocate(slot, line)
    env.fetch_ready_p = 1.0
    await env.run(60)
    assert not env.model.heads[head].fetched, "head fetched past a write-back of its own line"

    # B returns, then the slot is taken by another line
    await hold_issue(env, 0x2B1, 2)
    env.slots[slot]["busy"] = False
    await env.run(4)
    assert not env.model.heads[head].fetched
    await env.allocate(slot, other)
    env.fetch_ready_p = 1.0
    await step_until(env, lambda: env.model.heads[head].fetched, 20,
                     "fetch of the head once its slot holds another line")
    assert env.slots[slot]["busy"] and env.slots[slot]["line"] == other

    env.slots[slot]["busy"] = False
    await env.drain()
    assert all(chain.status == ST_OK for _, chain in env.installs)
    dut._log.info("slot match checked %d times", env.match_checks)
    assert env.match_checks > 0


@cocotb.test()
async def test_wait_queue(dut):
    """Parked heads wake on an install of their set, including one parking at that edge."""
    env = await setup(dut, seed=9)
    sets = env.cfg["sets"]
    env.request(0x20, OP_READ, 0)
    env.request(0x20 + sets, OP_READ, 1, park=True)
    env.request(0x20 + sets, OP_READ, 2)
    env.request(0x20 + 2 * sets, OP_WRITE, 3, mask=0x3, park=True)
    await env.drain()
    assert not env.parked


def next_wake(last, pending):
    """Round-robin pick: the first pending PID after the last one offered."""
    later = sorted(pid for pid in pending if pid > last)
    return later[0] if later else min(pending)


@cocotb.test()
async def test_wait_queue_round_robin(dut):
    """A head woken again soon after its offer waits behind the other pending heads."""
    env = await setup(dut, seed=11)
    env.latency = (30, 30)
    env.wake_ready_p = 0.0
    sets = env.cfg["sets"]
    base = 0x24
    env.request(base, OP_READ, 0)
    for tag in range(1, 4):
        env.request(base + tag * sets, OP_READ, tag, park=True)
    env.request(base + 4 * sets, OP_READ, 4)
    env.request(base + 5 * sets, OP_READ, 5)

    # Three parked heads of one set, all pending after the three misses
    # install, since each install holds its way for one more of them
    await step_until(env, lambda: len(env.parked) == 3 and all(
        state["pending"] for state in env.parked.values()), 200, "installs waking the parked heads")
    low, middle, high = sorted(env.parked)
    await env.run(3)

    # The lowest is offered first and taken alone
    env.wake_ready_p = 1.0
    await env.run(1)
    env.wake_ready_p = 0.0
    assert env.wakes == [low], f"first wakes {env.wakes}, expected [{low}]"

    # It parks again wanting a write-back slot, so it is pending again while
    # the middle head waits in the offer register
    cycle, action = next((cycle, action) for cycle, action in env.actions.items()
                         if action["pid"] == low)
    env.actions[cycle] = dict(action, kind="repark", cmd=CMD_REPARK, keep=True)
    await step_until(env, lambda: not env.parked[low]["flight"], 20, "repark of the lowest head")
    assert env.parked[low]["pending"]
    await env.run(2)

    env.unpark_p = 1.0
    env.wake_ready_p = 1.0
    await step_until(env, lambda: len(env.wakes) >= 4, 100, "four wake offers")
    expected = [low]
    pending = {middle, high}
    for _ in range(3):
        pick = next_wake(expected[-1], pending)
        expected.append(pick)
        pending.discard(pick)
        if len(expected) == 2:
            pending.add(low)
    assert env.wakes[:4] == expected, f"wake order {env.wakes[:4]}, expected {expected}"
    await env.drain()
    assert not env.parked


async def random_traffic(env, cycles, lines, park_p=0.0):
    for _ in range(cycles):
        if len(env.requests) < 3 and env.rng.random() < 0.6:
            line = env.rng.choice(lines)
            requester = env.rng.randrange(NUM_REQUESTERS)
            pick = env.rng.random()
            park = env.rng.random() < park_p
            if pick < 0.45:
                env.request(line, OP_READ, requester, park=park)
            elif pick < 0.85:
                data = bytes(env.rng.getrandbits(8) for _ in range(env.line_bytes))
                env.request(line, OP_WRITE, requester, data, env.rng.getrandbits(env.line_bytes),
                            park=park)
            else:
                env.request(line, OP_PREFETCH, requester, park=park)
        await env.step()


@cocotb.test()
async def test_random(dut):
    """Random chains with back-pressure everywhere, fill errors and parked heads."""
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    env = await setup(dut, seed=seed)
    env.fetch_ready_p = 0.7
    env.inst_ready_p = 0.8
    env.wake_ready_p = 0.6
    env.rsp_ready_p = [0.9, 0.5, 0.2, 1.0, 0.8, 0.05, 1.0, 1.0, 0.7]
    env.latency = (5, 80)
    env.beat_error_p = 0.03
    sets = env.cfg["sets"]
    lines = [base + tag * sets for base in (3, 9, 27) for tag in range(4)]
    await random_traffic(env, 3000, lines, park_p=0.1)
    await env.drain()
    dut._log.info("responses %d, installs %d, spills %d, appends meeting a close %d, "
                  "holds %d, holds ended untaken %d",
                  env.responses, len(env.installs), env.spills, env.race_hits, env.holds,
                  env.hold_ends)
    assert env.responses > 500
    assert env.holds > 0 and env.hold_ends > 0
