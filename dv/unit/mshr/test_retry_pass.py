"""Unit tests of entries passing a retry queue head that waits for its own client's room."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from test_mshr import pack_ctl, unpack_ctl, value
from test_retry import DEPTH, RetryEnv

REQUESTERS = 9


class PassEnv(RetryEnv):
    """The list reference of RetryEnv, with per-client room and replays from anywhere allowed by the rule."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.room = (1 << REQUESTERS) - 1
        self.passes = 0
        self.in_flight_head = False

    def older_of_line(self, entry):
        position = self.queue.index(entry)
        return any(other["line"] == entry["line"] for other in self.queue[:position])

    async def step(self, push_p, ready_p, keep_p, lines, room, pid_p=0.8):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        # A passed entry leaves a hole that keeps its slot until the head reaches
        # it, so the queue's own free count says whether a push fits
        push = None
        if value(dut.free_o) > 0 and self.rng.random() < push_p:
            line = self.rng.choice(lines)
            push = dict(
                ctl=pack_ctl(op=self.rng.randrange(5),
                             requester=0 if self.rng.random() < 0.3 else self.rng.randrange(1, REQUESTERS),
                             tag=self.pushes % 256, index=line << self.cfg["offset_bits"]),
                data=self.rng.getrandbits(self.line_bytes * 8),
                mask=self.rng.getrandbits(self.line_bytes),
                line=line)
            push["requester"] = unpack_ctl(push["ctl"])["requester"]
        dut.stage_valid_i.value = int(push is not None)
        dut.push_valid_i.value = int(push is not None)
        if push is not None:
            dut.push_ctl_i.value = push["ctl"]
        self.drive_payload(push)
        # The line compare at S3 is always for the request that may be pushed
        lookup = push["line"] if push is not None else self.rng.choice(lines)
        dut.lookup_line_i.value = lookup
        pid = int(self.rng.random() < pid_p)
        dut.pid_avail_i.value = pid
        dut.pid_free_i.value = pid
        dut.wb_free_i.value = 1
        dut.room_i.value = room
        resolve = self.resolve_at == self.cycle
        keep = resolve and self.rng.random() < keep_p
        dut.resolve_valid_i.value = int(resolve)
        dut.resolve_keep_i.value = int(keep)
        dut.resolve_wb_i.value = 0

        # The front end takes a replay only when its client has room
        await Timer(1, unit="ns")
        has_room = True
        if value(dut.replay_valid_o):
            has_room = bool((room >> unpack_ctl(value(dut.replay_ctl_o))["requester"]) & 1)
        dut.replay_ready_i.value = int(self.rng.random() < ready_p and has_room)

        await ReadOnly()
        expected_hit = any(entry["line"] == lookup for entry in self.queue)
        assert value(dut.lookup_hit_o) == int(expected_hit), f"lookup of line {lookup:#x}"
        assert value(dut.free_o) <= DEPTH - len(self.queue), "free slot count above the entries waiting"
        if value(dut.replay_valid_o):
            assert self.queue and self.in_flight is None, "replay offered with nothing to replay"
            assert pid, "replay offered without a PID"
            ctl = unpack_ctl(value(dut.replay_ctl_o))
            matches = [entry for entry in self.queue if entry["ctl"] == pack_ctl(**{**ctl, "replay": 0})]
            assert len(matches) == 1, f"replayed control word {ctl} is no queued entry"
            entry = matches[0]
            assert value(dut.replay_data_o) == entry["data"], "replayed data differs from the entry"
            assert value(dut.replay_mask_o) == entry["mask"], "replayed mask differs from the entry"
            if entry is not self.queue[0]:
                assert (room >> entry["requester"]) & 1, "an entry passed the head without room of its own"
                assert not self.older_of_line(entry), "an entry passed an older entry of its line"
            if value(dut.replay_ready_i):
                self.in_flight = entry
                self.in_flight_head = entry is self.queue[0]
                self.passes += int(not self.in_flight_head)
                self.resolve_at = self.cycle + 3
                self.replays += 1
        if resolve:
            entry = self.in_flight
            self.in_flight = None
            if not keep:
                self.queue.remove(entry)
        if push is not None:
            self.queue.append(push)
            self.pushes += 1
        await RisingEdge(dut.clk_i)
        self.cycle += 1


@cocotb.test()
async def test_retry_pass_stuck_head(dut):
    """Requester 0 often has no room: other entries pass it, and none stays unless an older entry of its line does."""
    env = PassEnv(dut, seed=21)
    await env.start()
    rng = random.Random(21)
    lines = [0x20 + 5 * n for n in range(8)]
    everyone = (1 << REQUESTERS) - 1
    for cycle in range(3000):
        # Requester 0 has room one stretch in three, the others now and then lose theirs
        room = everyone if (cycle // 100) % 3 == 0 else everyone & ~1
        if rng.random() < 0.2:
            room &= ~(1 << rng.randrange(1, REQUESTERS))
        await env.step(push_p=0.4, ready_p=0.7, keep_p=0.2, lines=lines, room=room)
    for _ in range(400):
        await env.step(push_p=0.0, ready_p=1.0, keep_p=0.0, lines=lines, room=everyone & ~1, pid_p=1.0)
    for entry in env.queue:
        assert entry["requester"] == 0 or env.older_of_line(entry), (
            f"requester {entry['requester']}'s entry of line {entry['line']:#x} stayed behind a stuck head")
    assert env.passes > 50, f"only {env.passes} entries passed the head"

    # With room back the rest leaves in order
    for _ in range(400):
        await env.step(push_p=0.0, ready_p=1.0, keep_p=0.0, lines=lines, room=everyone, pid_p=1.0)
    assert not env.queue, "queue did not drain"
    assert value(dut.free_o) == DEPTH, "holes left behind after the queue drained"
    dut._log.info("pushes %d, replays %d, passes %d", env.pushes, env.replays, env.passes)


# Inputs that are low unless a cycle names them, for the claim cases
CLAIM_PULSES = ("stage_valid_i", "push_valid_i", "push_claim_i", "push_own_i", "late_stage_i", "late_valid_i",
                "replay_ready_i", "resolve_valid_i", "resolve_keep_i", "resolve_wb_i")
CLAIM_OUTPUTS = ("replay_valid_o", "replay_ctl_o", "replay_data_o", "bind_valid_o", "bind_ctl_o", "bind_way_o",
                 "claim_block_o", "free_o")


async def tick(dut, **inputs):
    """Drive one cycle and return the outputs that the claim rules speak of, as they settle in it."""
    await FallingEdge(dut.clk_i)
    for name in CLAIM_PULSES:
        getattr(dut, name).value = inputs.pop(name, 0)
    for name, level in inputs.items():
        getattr(dut, name).value = level
    await ReadOnly()
    seen = {name: value(getattr(dut, name)) for name in CLAIM_OUTPUTS}
    await RisingEdge(dut.clk_i)
    return seen


@cocotb.test()
async def test_retry_claims_pass_head(dut):
    """An unclaimed head that waits for a PID S3 may take is passed by the claimed entries behind it.

    The pool has one PID left, so the head may not replay while binds may take it. The claims bind in
    queue order, except one whose line has an older entry, and claims stay blocked while the head waits.
    """
    env = RetryEnv(dut, seed=23)
    await env.start()
    rng = env.rng
    offset = env.cfg["offset_bits"]
    dut.pid_avail_i.value = 1
    dut.pid_free_i.value = 0
    dut.wb_free_i.value = 1
    dut.bind_ready_i.value = 0

    def entry(requester, line, claim, way=0):
        return dict(ctl=pack_ctl(op=1, requester=requester, tag=rng.getrandbits(8), index=line << offset),
                    data=rng.getrandbits(env.line_bytes * 8), mask=rng.getrandbits(env.line_bytes),
                    line=line, claim=claim, way=way)

    head = entry(3, 0x31, 0)
    first = entry(1, 0x32, 1, 2)
    same_line = entry(2, 0x31, 1, 1)
    last = entry(4, 0x35, 1, 3)
    pushes = [head, first, same_line, last]

    # Back-to-back pushes from S3, each payload from S5 two cycles later
    for number in range(len(pushes) + 2):
        inputs = {}
        if number < len(pushes):
            pushed = pushes[number]
            inputs.update(stage_valid_i=1, push_valid_i=1, push_claim_i=pushed["claim"], push_way_i=pushed["way"],
                          push_ctl_i=pushed["ctl"], lookup_line_i=pushed["line"])
        if number >= 2:
            inputs.update(s5_data_i=pushes[number - 2]["data"], s5_mask_i=pushes[number - 2]["mask"])
        await tick(dut, **inputs)

    # The first claim is offered and held while the bind is refused, with the head blocking claims
    binds = []
    for number in range(40):
        ready = int(number % 4 == 3)
        seen = await tick(dut, bind_ready_i=ready)
        assert not seen["replay_valid_o"], "the head replayed with only the pool's last PID"
        if number > 4:
            assert seen["claim_block_o"], "claims not blocked behind the unclaimed head"
        if seen["bind_valid_o"]:
            ctl = seen["bind_ctl_o"]
            match = [e for e in pushes if e["ctl"] == ctl]
            assert len(match) == 1, f"bound control word {unpack_ctl(ctl)} is no queued entry"
            bound = match[0]
            assert bound["claim"], "an unclaimed entry was offered as a bind"
            assert seen["bind_way_o"] == bound["way"], "bind with the wrong way"
            assert seen["replay_data_o"] == bound["data"], "bind with the wrong payload"
            if ready:
                binds.append(bound)
    assert binds == [first, last], \
        f"binds {[hex(b['line']) for b in binds]}, expected lines 0x32 and 0x35 and none of line 0x31"

    # With two PIDs free the head replays and leaves, and the claim of its line binds from the head
    dut.pid_free_i.value = 1
    resolve_at = None
    replays = []
    for number in range(30):
        seen = await tick(dut, replay_ready_i=1, bind_ready_i=1, resolve_valid_i=int(number == resolve_at))
        if seen["replay_valid_o"]:
            replays.append(seen["replay_ctl_o"])
            resolve_at = number + 3
        if seen["bind_valid_o"]:
            assert seen["bind_ctl_o"] == same_line["ctl"], "a bind other than the claim of the head's line"
            assert replays, "the claim of the head's line bound ahead of the head"
            binds.append(same_line)
    assert len(replays) == 1 and unpack_ctl(replays[0])["tag"] == unpack_ctl(head["ctl"])["tag"], \
        "the head did not replay exactly once"
    assert binds[-1] is same_line, "the claim of the head's line never bound"
    assert seen["free_o"] == DEPTH and not seen["claim_block_o"], "the queue did not empty"


@cocotb.test()
async def test_retry_claim_block_slot_wait(dut):
    """An unclaimed head blocks claims only while a write-back slot is free, also when it waits for one."""
    env = RetryEnv(dut, seed=24)
    await env.start()
    offset = env.cfg["offset_bits"]
    dut.pid_avail_i.value = 1
    dut.pid_free_i.value = 1
    dut.wb_free_i.value = 1
    head = pack_ctl(op=0, requester=2, tag=0x5a, index=0x44 << offset)
    await tick(dut, stage_valid_i=1, push_valid_i=1, push_ctl_i=head, lookup_line_i=0x44)
    offered = None
    for number in range(8):
        seen = await tick(dut, replay_ready_i=1)
        if seen["replay_valid_o"]:
            offered = number
            break
    assert offered is not None, "the head was not offered"
    await tick(dut)
    await tick(dut)
    # Sent back for want of a slot, with none free
    await tick(dut, resolve_valid_i=1, resolve_keep_i=1, resolve_wb_i=1, wb_free_i=0)
    blocks = []
    for number in range(6):
        seen = await tick(dut, wb_free_i=0)
        blocks.append(seen["claim_block_o"])
        assert not seen["replay_valid_o"], "a head waiting for a slot replayed with none free"
    assert blocks[2:] == [0] * 4, f"claims blocked by a head that waits for a slot with none free: {blocks}"
    blocks = []
    for number in range(4):
        seen = await tick(dut, wb_free_i=1)
        blocks.append(seen["claim_block_o"])
    assert blocks[1:] == [1] * 3, f"claims not blocked once a slot is free: {blocks}"
