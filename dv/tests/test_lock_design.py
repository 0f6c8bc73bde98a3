"""Directed QPC lock cases from the designer's side, checked by the reference model."""

import cocotb

from scenarios import bring_up, full_mask
from sb_types import (
    AXI_SLVERR, CONFIGS, OP_READ, OP_READ_LOCK, OP_WRITE, OP_WRITE_UNLOCK, ST_HOST_ERR, ST_LOCK_ERR,
    ST_OK, ST_RANGE_ERR,
)

QPC = CONFIGS["qpc"]


async def lock_env(dut, name, seed, **options):
    env = await bring_up(dut, name, seed=seed, **options)
    return env


def read_lock(env, client, index, **options):
    return env.submit("qpc", client, OP_READ_LOCK, index, **options)


def unlock(env, client, index, data, mask=None, **options):
    mask = full_mask("qpc") if mask is None else mask
    return env.submit("qpc", client, OP_WRITE_UNLOCK, index, mask=mask, data=data, lane="unlock", **options)


def entry_of(pending):
    return pending.rsp_data


@cocotb.test()
async def test_lock_hit_owner_requests(dut):
    """A read-lock hit, owner read and write at t+5, a waiter behind the lock, the unlock at t+5."""
    env = await lock_env(dut, "test_lock_hit_owner_requests", seed=301, watchdog=3000)
    index = env.index_of("qpc", 5, 1)
    await env.warm("qpc", [index])
    lock = read_lock(env, 0, index, expect_fixed=True)
    await env.wait_done([lock], 50)
    assert lock.status == ST_OK and lock.latency == 5
    waiter = env.write("qpc", 1, index, 0x1111, mask=0xf)
    own = [env.write("qpc", 0, index, 0x2222_0000, mask=0xf0, expect_fixed=True),
           env.read("qpc", 0, index, expect_fixed=True)]
    await env.wait_done(own, 100)
    assert all(p.latency == 5 for p in own)
    await env.cycles(20)
    assert not waiter.done, "a write of another client passed the lock"
    release = unlock(env, 0, index, 0x3333_3333_0000_0000, mask=0xff00, expect_fixed=True)
    await env.wait_done([release, waiter], 100)
    assert release.status == ST_OK and release.latency == 5
    assert waiter.rsp_cycle <= release.grant + 4 + 1 + 3, "waiter released later than (t+4)+n+3"
    await env.final_check()


@cocotb.test()
async def test_lock_miss_five_waiters(dut):
    """A read-lock that misses, the five other clients chained behind it, all released by the unlock."""
    env = await lock_env(dut, "test_lock_miss_five_waiters", seed=302, watchdog=5000)
    index = env.index_of("qpc", 9, 2)
    lock = read_lock(env, 0, index)
    waiters = []
    for client in range(1, 6):
        op_write = client % 2 == 0
        if op_write:
            waiters.append(env.write("qpc", client, index, client << 8, mask=0x2, not_before=env.cycle + client))
        else:
            waiters.append(env.read("qpc", client, index, not_before=env.cycle + client))
    await env.wait_done([lock], 2000)
    assert lock.status == ST_OK
    await env.cycles(30)
    assert not any(p.done for p in waiters), "a waiter passed the lock"
    release = unlock(env, 0, index, 0x77, mask=0x1, expect_fixed=True)
    await env.wait_done([release] + waiters, 200)
    ends = sorted(p.rsp_cycle - (release.grant + 4) for p in waiters)
    for number, end in enumerate(ends, start=1):
        assert end <= number + 3, f"waiter {number} answered at f+{end}"
    await env.final_check()


@cocotb.test()
async def test_lock_miss_owner_write_then_unlock(dut):
    """Read-lock X that misses, a write X=1 without waiting, then the unlock X=2: X ends as 2."""
    env = await lock_env(dut, "test_lock_miss_owner_write_then_unlock", seed=303, watchdog=5000)
    index = env.index_of("qpc", 17, 3)
    other = env.index_of("qpc", 17, 4)
    lock = read_lock(env, 0, index)
    first = env.write("qpc", 0, index, 1, mask=0xff)
    behind = env.read("qpc", 2, index)
    await env.wait_done([lock, first], 2000)
    release = unlock(env, 0, index, 2, mask=0xff, expect_fixed=True)
    await env.wait_done([release, behind], 300)
    assert release.status == ST_OK
    check = env.read("qpc", 3, index, expect_fixed=True)
    await env.wait_done([check], 100)
    assert entry_of(check) & 0xff == 2, f"X is {entry_of(check) & 0xff}"
    assert entry_of(behind) & 0xff == 2
    env.read("qpc", 4, other)
    await env.final_check()


@cocotb.test()
async def test_lock_pid_exhaustion_unlock_lane(dut):
    """Every PID and retry slot waits behind a lock; the owner's unlock on its lane still gets through."""
    env = await lock_env(dut, "test_lock_pid_exhaustion_unlock_lane", seed=304, watchdog=20000)
    index = env.index_of("qpc", 30, 1)
    other = env.index_of("qpc", 31, 1)
    await env.warm("qpc", [index, other])
    lock = read_lock(env, 0, index, expect_fixed=True)
    await env.wait_done([lock], 50)
    waiters = []
    for number in range(QPC.pids + 40):
        waiters.append(env.read("qpc", 1 + number % 5, index))
    await env.cycles(400)
    blocked = env.read("qpc", 0, other)
    release = unlock(env, 0, index, 0xabc, mask=0x3)
    await env.wait_done([release], 400, "the unlock behind a full PID pool")
    assert release.status == ST_OK
    await env.wait_done(waiters + [blocked], 8000)
    await env.final_check()


@cocotb.test()
async def test_lock_errors(dut):
    """Each lock rule broken is answered ST_LOCK_ERR at t+5, and an index beyond the table ST_RANGE_ERR."""
    env = await lock_env(dut, "test_lock_errors", seed=305, watchdog=3000)
    index = env.index_of("qpc", 40, 1)
    other = env.index_of("qpc", 41, 1)
    await env.warm("qpc", [index, other])
    lock = read_lock(env, 0, index, expect_fixed=True)
    await env.wait_done([lock], 50)
    errors = [read_lock(env, 0, other, expect_fixed=True),
              unlock(env, 1, index, 5, expect_fixed=True),
              unlock(env, 0, other, 5, expect_fixed=True),
              unlock(env, 2, other, 5, expect_fixed=True)]
    await env.wait_done(errors, 100)
    assert [p.status for p in errors] == [ST_LOCK_ERR] * 4
    assert all(p.latency == 5 for p in errors)
    beyond = read_lock(env, 3, env.model["qpc"].table_size, expect_fixed=True)
    release = unlock(env, 0, index, 6, expect_fixed=True)
    await env.wait_done([beyond, release], 100)
    assert beyond.status == ST_RANGE_ERR and release.status == ST_OK
    again = unlock(env, 0, index, 7, expect_fixed=True)
    await env.wait_done([again], 50)
    assert again.status == ST_LOCK_ERR
    await env.final_check()


@cocotb.test()
async def test_lock_in_lock_chain(dut):
    """A read-lock waiting behind another lock takes it at the unlock; the others stay behind it."""
    env = await lock_env(dut, "test_lock_in_lock_chain", seed=306, watchdog=5000)
    index = env.index_of("qpc", 50, 1)
    await env.warm("qpc", [index])
    lock = read_lock(env, 0, index, expect_fixed=True)
    await env.wait_done([lock], 50)
    first = env.write("qpc", 1, index, 0x10, mask=0x1)
    second_lock = read_lock(env, 2, index, not_before=env.cycle + 2)
    after = env.write("qpc", 3, index, 0x30, mask=0x1, not_before=env.cycle + 4)
    own = env.write("qpc", 2, index, 0x20, mask=0x2, not_before=env.cycle + 6)
    await env.cycles(30)
    release = unlock(env, 0, index, 0x01, mask=0x1, expect_fixed=True)
    await env.wait_done([release, first, second_lock, own], 300)
    await env.cycles(40)
    assert not after.done, "another client's write passed the new lock"
    release2 = unlock(env, 2, index, 0x4000, mask=0x2, expect_fixed=True)
    await env.wait_done([release2, after], 300)
    assert release2.status == ST_OK
    await env.final_check()


@cocotb.test()
async def test_lock_fill_error(dut):
    """A read-lock whose fill fails gets ST_HOST_ERR and takes no lock; the client can lock again."""
    env = await lock_env(dut, "test_lock_fill_error", seed=307, watchdog=5000)
    index = env.index_of("qpc", 60, 1)
    env.core.inject("read", AXI_SLVERR, env.line_matcher("qpc", QPC.line_of(index)))
    lock = read_lock(env, 0, index)
    behind = env.read("qpc", 0, index, not_before=env.cycle + 3)
    await env.wait_done([lock, behind], 2000)
    assert lock.status == ST_HOST_ERR and behind.status == ST_HOST_ERR
    again = read_lock(env, 0, index)
    await env.wait_done([again], 2000)
    assert again.status == ST_OK
    release = unlock(env, 0, index, 9, expect_fixed=True)
    await env.wait_done([release], 50)
    assert release.status == ST_OK
    await env.final_check()


@cocotb.test()
async def test_owner_write_in_retry_queue(dut):
    """The owner's write waits in the retry queue for a PID when its read-lock takes the lock; it goes first."""
    env = await lock_env(dut, "test_owner_write_in_retry_queue", seed=308, watchdog=8000)
    env.core.set_fixed_latency(500)
    index = env.index_of("qpc", 70, 1)
    lock = read_lock(env, 0, index)
    await env.cycles(2)
    others = [env.read("qpc", 1 + n % 5, env.index_of("qpc", 80 + n, 2)) for n in range(QPC.pids + 4)]
    await env.wait_for(lambda: sum(p.grant is not None for p in others) >= QPC.pids + 2, 400, "the PIDs taken")
    own = env.write("qpc", 0, index, 1, mask=0xff)
    other = env.read("qpc", 2, index, not_before=env.cycle + 3)
    await env.wait_done([lock, own], 3000)
    assert lock.status == ST_OK and own.status == ST_OK
    assert lock.rsp_cycle >= own.rsp_cycle, "the read-lock was answered before the owner's earlier write"
    release = unlock(env, 0, index, 2, mask=0xff, expect_fixed=True)
    await env.wait_done([release, other] + others, 3000)
    assert entry_of(other) & 0xff == 2, f"the waiting read saw {entry_of(other) & 0xff}"
    await env.final_check()
