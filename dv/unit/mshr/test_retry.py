"""Unit tests of the retry queue against a plain list of waiting requests."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from test_mshr import CONFIGS, pack_ctl, unpack_ctl, value

# retry_depth of CfgQpc
DEPTH = 40


class RetryEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cfg = CONFIGS[int(os.environ.get("MSHR_CFG_SEL", "0"))]
        self.line_bytes = self.cfg["line_bytes"]
        self.queue = []
        self.in_flight = None
        self.resolve_at = None
        self.head_wb = False
        self.replays = 0
        self.pushes = 0
        self.cycle = 0
        self.last_push = None
        self.last_push2 = None
        self.lates = 0
        self.left_last = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        for name in ("stage_valid_i", "push_valid_i", "push_ctl_i", "lookup_line_i",
                     "replay_ready_i", "resolve_valid_i", "resolve_keep_i", "resolve_wb_i",
                     "pid_avail_i", "pid_free_i", "wb_free_i", "push_claim_i", "push_way_i", "bind_ready_i",
                     "push_own_i", "lock_held_i", "own_clear_i", "s5_data_i", "s5_mask_i", "late_stage_i",
                     "late_valid_i", "late_own_i", "late_ctl_i", "flight_leave_i", "lost_mark_i", "lost_line_i"):
            getattr(dut, name).value = 0
        # Every client has room, so the head never waits for its own and no entry passes it
        dut.room_i.value = (1 << 9) - 1
        dut.rst_ni.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def drive_payload(self, push):
        """The payload follows its push by two cycles, from S5, and is random while no push is there."""
        dut = self.dut
        last = self.last_push2
        dut.s5_data_i.value = last["data"] if last else self.rng.getrandbits(self.line_bytes * 8)
        dut.s5_mask_i.value = last["mask"] if last else self.rng.getrandbits(self.line_bytes)
        self.last_push2 = self.last_push
        self.last_push = push

    async def step(self, push_p, ready_p, keep_p, lines, late_p=0.0):
        dut = self.dut
        await FallingEdge(dut.clk_i)

        # A hit at S5 that is pushed after its double-bit error, only when no
        # S3 push sits at S5 and there is room for it. It goes ahead of the S3
        # pushes of this cycle and the one before, which were granted after it.
        late = None
        before = self.last_push
        if self.last_push2 is None and len(self.queue) < DEPTH and self.rng.random() < late_p:
            line = self.rng.choice(lines)
            late = dict(
                ctl=pack_ctl(op=self.rng.randrange(2), requester=self.rng.randrange(9),
                             tag=self.rng.getrandbits(8), index=line << self.cfg["offset_bits"],
                             pid=self.rng.getrandbits(7)),
                data=self.rng.getrandbits(self.line_bytes * 8),
                mask=self.rng.getrandbits(self.line_bytes),
                line=line)
        room = DEPTH - len(self.queue) - (late is not None)
        push = None
        if room > 0 and self.rng.random() < push_p:
            line = self.rng.choice(lines)
            push = dict(
                ctl=pack_ctl(op=self.rng.randrange(5), requester=self.rng.randrange(9),
                             tag=self.rng.getrandbits(8), index=line << self.cfg["offset_bits"],
                             pid=self.rng.getrandbits(7)),
                data=self.rng.getrandbits(self.line_bytes * 8),
                mask=self.rng.getrandbits(self.line_bytes),
                line=line)
        # The queue writes every staged request to its free slot, so staged
        # requests that are not pushed must leave the queue as it was
        stage = push is not None or self.rng.random() < 0.5
        dut.stage_valid_i.value = int(stage)
        dut.push_valid_i.value = int(push is not None)
        if push is not None:
            dut.push_ctl_i.value = push["ctl"]
        elif stage:
            index = self.rng.choice(lines) << self.cfg["offset_bits"]
            dut.push_ctl_i.value = pack_ctl(index=index, tag=self.rng.getrandbits(8))
        if late is not None:
            dut.late_valid_i.value = 1
            dut.late_stage_i.value = 1
            dut.late_ctl_i.value = late["ctl"]
            dut.s5_data_i.value = late["data"]
            dut.s5_mask_i.value = late["mask"]
            self.last_push2 = self.last_push
            self.last_push = push
        else:
            dut.late_valid_i.value = 0
            # A candidate that finds no error still writes its payload to its slot
            dut.late_stage_i.value = int(self.last_push2 is None and late_p > 0 and self.rng.random() < 0.5)
            dut.late_ctl_i.value = pack_ctl(index=self.rng.choice(lines) << self.cfg["offset_bits"])
            self.drive_payload(push)
        # The line compare at S3 is always for the request that may be pushed
        lookup = push["line"] if push is not None else self.rng.choice(lines)
        dut.lookup_line_i.value = lookup
        # A replay needs a PID that S3 may take, which the pool's last one is not
        avail = self.rng.random() < 0.85
        dut.pid_avail_i.value = int(avail)
        dut.pid_free_i.value = int(avail and self.rng.random() < 0.9)
        dut.wb_free_i.value = int(self.rng.random() < 0.9)
        dut.replay_ready_i.value = int(self.rng.random() < ready_p)
        resolve = self.resolve_at == self.cycle
        keep = resolve and self.rng.random() < keep_p
        dut.resolve_valid_i.value = int(resolve)
        dut.resolve_keep_i.value = int(keep)
        wb = keep and self.rng.random() < 0.5
        dut.resolve_wb_i.value = int(wb)

        await ReadOnly()
        expected_hit = any(entry["line"] == lookup for entry in self.queue)
        assert value(dut.lookup_hit_o) == int(expected_hit), f"lookup of line {lookup:#x}"
        # The free count is a register that sees an entry leave a cycle late
        assert value(dut.free_o) == DEPTH - len(self.queue) - self.left_last, "free slot count"
        offered = value(dut.replay_valid_o)
        if offered:
            assert self.queue and self.in_flight is None, "replay offered with nothing to replay"
            assert value(dut.pid_free_i), "replay offered without a PID that S3 may take"
            assert value(dut.wb_free_i) or not self.head_wb, "replay sent back for a slot offered without one"
            head = self.queue[0]
            ctl = unpack_ctl(value(dut.replay_ctl_o))
            want = unpack_ctl(head["ctl"])
            want["replay"] = 1
            assert ctl == want, "replayed control word differs from the head"
            assert value(dut.replay_data_o) == head["data"], "replayed data differs from the head"
            assert value(dut.replay_mask_o) == head["mask"], "replayed mask differs from the head"
            if value(dut.replay_ready_i):
                self.in_flight = head
                self.resolve_at = self.cycle + 3
                self.replays += 1
        self.left_last = int(resolve and not keep)
        if resolve:
            self.in_flight = None
            self.head_wb = keep and wb
            if not keep:
                self.queue.pop(0)
        if late is not None:
            place = next((n for n, entry in enumerate(self.queue) if entry is before), len(self.queue))
            self.queue.insert(place, late)
            self.lates += 1
        if push is not None:
            self.queue.append(push)
            self.pushes += 1
        await RisingEdge(dut.clk_i)
        self.cycle += 1


@cocotb.test()
async def test_retry_order(dut):
    """Head-only replay in order, one at a time, with lookups and sent-back replays."""
    env = RetryEnv(dut, seed=11)
    await env.start()
    lines = [0x10 + 7 * n for n in range(6)]
    for phase in range(4):
        for _ in range(500):
            await env.step(push_p=0.5 if phase % 2 == 0 else 0.1, ready_p=0.6, keep_p=0.3, lines=lines)
    for _ in range(2000):
        if not env.queue and env.in_flight is None:
            break
        await env.step(push_p=0.0, ready_p=1.0, keep_p=0.0, lines=lines)
    assert not env.queue, "queue did not drain"
    assert env.pushes > 200 and env.replays > 200
    dut._log.info("pushes %d, replays %d", env.pushes, env.replays)


@cocotb.test()
async def test_retry_late_push(dut):
    """Pushes from S5, alone and beside the S3 pushes granted after them, keep their place and their payload."""
    env = RetryEnv(dut, seed=13)
    await env.start()
    lines = [0x20 + 5 * n for n in range(6)]
    for phase in range(4):
        for _ in range(500):
            await env.step(push_p=0.6 if phase % 2 == 0 else 0.2, ready_p=0.5, keep_p=0.3, lines=lines,
                           late_p=0.3)
    for _ in range(3000):
        if not env.queue and env.in_flight is None:
            break
        await env.step(push_p=0.0, ready_p=1.0, keep_p=0.0, lines=lines)
    assert not env.queue, "queue did not drain"
    assert env.lates > 100 and env.pushes > 100 and env.replays > 200
    dut._log.info("pushes %d, pushes from S5 %d, replays %d", env.pushes, env.lates, env.replays)


@cocotb.test()
async def test_retry_full(dut):
    """The queue fills to its depth and drains in order."""
    env = RetryEnv(dut, seed=12)
    await env.start()
    lines = [0x40, 0x41]
    while len(env.queue) < DEPTH:
        await env.step(push_p=1.0, ready_p=0.0, keep_p=0.0, lines=lines)
    # Every step checks free_o against the reference, here at zero
    for _ in range(5):
        await env.step(push_p=0.0, ready_p=0.0, keep_p=0.0, lines=lines)
    for _ in range(300):
        await env.step(push_p=0.0, ready_p=1.0, keep_p=0.2, lines=lines)
    assert not env.queue


# Inputs that are low unless a cycle names them
PULSES = ("stage_valid_i", "push_valid_i", "push_own_i", "late_stage_i", "late_valid_i", "late_own_i",
          "replay_ready_i", "resolve_valid_i")


async def cycle(dut, **inputs):
    """Drive one cycle and return the outputs the owner rules speak of, as they settle in it."""
    await FallingEdge(dut.clk_i)
    for name in PULSES:
        getattr(dut, name).value = inputs.pop(name, 0)
    for name, level in inputs.items():
        getattr(dut, name).value = level
    await ReadOnly()
    seen = {name: value(getattr(dut, name)) for name in ("own_wait_o", "replay_valid_o", "free_o")}
    if seen["replay_valid_o"]:
        seen.update({name: value(getattr(dut, name)) for name in ("replay_ctl_o", "replay_data_o", "replay_mask_o")})
    await RisingEdge(dut.clk_i)
    return seen


@cocotb.test()
async def test_retry_owner_entries(dut):
    """Pushes from S5 mark owner entries by their own flag, and a held lock lets its owner entry out first."""
    env = RetryEnv(dut, seed=14)
    await env.start()
    rng = env.rng
    offset = env.cfg["offset_bits"]

    def entry(op, requester, line):
        return dict(ctl=pack_ctl(op=op, requester=requester, tag=rng.getrandbits(8), index=line << offset),
                    data=rng.getrandbits(env.line_bytes * 8), mask=rng.getrandbits(env.line_bytes))

    def replayed(seen, want):
        ctl = unpack_ctl(want["ctl"])
        ctl["replay"] = 1
        return (unpack_ctl(seen["replay_ctl_o"]), seen["replay_data_o"], seen["replay_mask_o"]) == \
            (ctl, want["data"], want["mask"])

    # No PID, so nothing replays from the head
    dut.pid_avail_i.value = 0
    dut.pid_free_i.value = 0
    dut.wb_free_i.value = 1
    dut.lock_held_i.value = 0

    # Head from S3, client 3, with its payload from S5 two cycles later
    head = entry(0, 3, 0x31)
    await cycle(dut, stage_valid_i=1, push_valid_i=1, push_ctl_i=head["ctl"], lookup_line_i=0x31)
    await cycle(dut)
    await cycle(dut, s5_data_i=head["data"], s5_mask_i=head["mask"])

    # Client 2's owner request staged and not pushed, which leaves its slot free
    await cycle(dut, stage_valid_i=1, push_own_i=1, push_ctl_i=entry(1, 2, 0x32)["ctl"], lookup_line_i=0x32)

    # From S5, client 2's plain hit into that slot, then client 1's owner hit
    plain = entry(1, 2, 0x33)
    owner = entry(0, 1, 0x34)
    for pushed, own in ((plain, 0), (owner, 1)):
        await cycle(dut, late_valid_i=1, late_stage_i=1, late_own_i=own, late_ctl_i=pushed["ctl"],
                    s5_data_i=pushed["data"], s5_mask_i=pushed["mask"])

    for _ in range(4):
        seen = await cycle(dut)
        assert seen["own_wait_o"] == 1 << 1, \
            f"owner entries waiting for clients {seen['own_wait_o']:#b}, expected client 1 alone"
        assert not seen["replay_valid_o"], "replay offered with no PID and no lock held"

    # Client 1's lock is held: its owner entry leaves ahead of the head, with no PID
    dut.lock_held_i.value = 1 << 1
    for wait in range(4):
        seen = await cycle(dut, replay_ready_i=1)
        if seen["replay_valid_o"]:
            break
    assert seen["replay_valid_o"], "the held owner entry was not offered"
    assert wait <= 1, f"the held owner entry was offered {wait + 1} cycles after its lock was held"
    assert replayed(seen, owner), "the entry offered is not client 1's owner entry"
    for _ in range(2):
        seen = await cycle(dut)
        assert not seen["replay_valid_o"], "replay offered while the owner entry is in flight"
    await cycle(dut, resolve_valid_i=1)
    dut.lock_held_i.value = 0
    for _ in range(2):
        seen = await cycle(dut)
    assert seen["own_wait_o"] == 0, f"owner entries still waiting for clients {seen['own_wait_o']:#b}"

    # With PIDs back the head and the plain entry replay in order
    dut.pid_avail_i.value = 1
    dut.pid_free_i.value = 1
    order = []
    resolve_at = None
    for number in range(40):
        seen = await cycle(dut, replay_ready_i=1, resolve_valid_i=int(number == resolve_at))
        if seen["replay_valid_o"]:
            order.append(seen)
            resolve_at = number + 3
    assert len(order) == 2, f"{len(order)} replays after the owner entry left, expected the head and one more"
    assert replayed(order[0], head) and replayed(order[1], plain), "the head and the plain entry out of order"
    assert seen["free_o"] == DEPTH, f"{seen['free_o']} slots free after the queue emptied"


@cocotb.test()
async def test_retry_lost_marks(dut):
    """An invalidate that frees a poisoned slot marks the entries of its line, a push from S5 beside it and the
    replay in flight, and each marked entry carries the mark to the S3 of every later replay."""
    env = RetryEnv(dut, seed=15)
    await env.start()
    rng = env.rng
    offset = env.cfg["offset_bits"]
    marked, other, late_line = 0x51, 0x52, 0x53

    def entry(requester, line):
        return dict(ctl=pack_ctl(op=0, requester=requester, tag=rng.getrandbits(8), index=line << offset),
                    data=rng.getrandbits(env.line_bytes * 8), mask=rng.getrandbits(env.line_bytes), line=line)

    async def step(**inputs):
        # An invalidate's mark names the line of its own lookup
        if "lookup_line_i" in inputs:
            inputs.setdefault("lost_line_i", inputs["lookup_line_i"])
        await FallingEdge(dut.clk_i)
        for name in PULSES + ("lost_mark_i",):
            getattr(dut, name).value = inputs.pop(name, 0)
        for name, level in inputs.items():
            getattr(dut, name).value = level
        await ReadOnly()
        seen = {name: value(getattr(dut, name)) for name in ("replay_valid_o", "replay_lost_o")}
        if seen["replay_valid_o"]:
            seen["line"] = unpack_ctl(value(dut.replay_ctl_o))["index"] >> offset
        await RisingEdge(dut.clk_i)
        return seen

    async def push(pushed):
        await step(stage_valid_i=1, push_valid_i=1, push_ctl_i=pushed["ctl"], lookup_line_i=pushed["line"])
        await step()
        await step(s5_data_i=pushed["data"], s5_mask_i=pushed["mask"])

    async def replays(count, keep=()):
        """Replay count entries, each resolved at its S3, and return (line, mark at S3) of each in order."""
        seen_replays = []
        resolve_at = None
        for number in range(12 * count):
            resolving = number == resolve_at
            keeping = resolving and len(seen_replays) - 1 in keep
            seen = await step(replay_ready_i=1, resolve_valid_i=int(resolving), resolve_keep_i=int(keeping))
            if resolving:
                seen_replays[-1] = (seen_replays[-1], seen["replay_lost_o"])
                if len(seen_replays) == count:
                    return seen_replays
            if seen["replay_valid_o"] and resolve_at is not None and number < resolve_at:
                raise AssertionError("a second replay offered while one is in flight")
            if seen["replay_valid_o"] and (resolve_at is None or number > resolve_at):
                seen_replays.append(seen["line"])
                resolve_at = number + 3
        raise AssertionError(f"only {len(seen_replays)} of {count} replays came: {seen_replays}")

    dut.pid_avail_i.value = 0
    dut.pid_free_i.value = 0
    dut.wb_free_i.value = 1
    dut.lock_held_i.value = 0

    # Two entries of the marked line around one of another line, then the mark with a push from S5 of a third
    # line in the next cycle: the mark reaches it through the registered line only if the lines agree
    for line in (marked, other, marked):
        await push(entry(1, line))
    await step(lost_mark_i=1, lookup_line_i=marked)
    late = entry(2, late_line)
    await step(late_valid_i=1, late_stage_i=1, late_ctl_i=late["ctl"], s5_data_i=late["data"],
               s5_mask_i=late["mask"], lookup_line_i=late_line)
    await step(lost_mark_i=1, lookup_line_i=late_line)
    late2 = entry(3, late_line)
    await step(late_valid_i=1, late_stage_i=1, late_ctl_i=late2["ctl"], s5_data_i=late2["data"],
               s5_mask_i=late2["mask"], lookup_line_i=other)
    for _ in range(3):
        await step()

    # The first replay of the marked line is sent back and keeps its mark
    dut.pid_avail_i.value = 1
    dut.pid_free_i.value = 1
    order = await replays(6, keep={0})
    assert [line for line, _ in order] == [marked, marked, other, marked, late_line, late_line], \
        f"replay order {order}"
    assert [lost for _, lost in order] == [1, 1, 0, 1, 1, 1], f"marks at S3 {order}"

    # A mark while a replay of the line is in flight reaches that replay at its S3
    dut.pid_avail_i.value = 0
    dut.pid_free_i.value = 0
    await push(entry(4, other))
    dut.pid_avail_i.value = 1
    dut.pid_free_i.value = 1
    granted = seen_lost = None
    for number in range(20):
        marking = granted is not None and number == granted + 1
        resolving = granted is not None and number == granted + 3
        seen = await step(replay_ready_i=int(granted is None), lost_mark_i=int(marking), lookup_line_i=other,
                          resolve_valid_i=int(resolving))
        if resolving:
            seen_lost = seen["replay_lost_o"]
            break
        if granted is None and seen["replay_valid_o"]:
            granted = number
    assert granted is not None, "the entry was not offered"
    assert seen_lost == 1, "the replay in flight did not carry the mark to its S3"

    # A mark while the replay is a refetch candidate at S4, sent back from S5, reaches its next replay
    third = 0x54
    dut.pid_avail_i.value = 0
    dut.pid_free_i.value = 0
    await push(entry(5, third))
    dut.pid_avail_i.value = 1
    dut.pid_free_i.value = 1
    granted = None
    marks = []
    for number in range(40):
        leaving = granted is not None and number in (granted + 4, granted + 5)
        resolving = granted is not None and number == granted + 5
        seen = await step(replay_ready_i=int(granted is None or number > granted + 5),
                          flight_leave_i=int(leaving), lost_mark_i=int(granted is not None and number == granted + 4),
                          lookup_line_i=third, resolve_valid_i=int(resolving), resolve_keep_i=int(resolving))
        if seen["replay_valid_o"] and (granted is None or number > granted + 5):
            if granted is not None:
                again = number
                break
            granted = number
    else:
        raise AssertionError("the entry sent back from S5 was not offered again")
    for number in range(3):
        seen = await step(resolve_valid_i=int(number == 2))
        marks.append(seen["replay_lost_o"])
    assert marks[-1] == 1, f"the replay after a refetch sent back lost its mark: {marks}, offered in step {again}"
