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
