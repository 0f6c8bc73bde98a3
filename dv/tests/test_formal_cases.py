"""Top-level cases behind the formal harnesses' input rules, run against the engine's own assertions."""

import random

import cocotb

from maint_driver import MaintDriver
from scenarios import bring_up, random_entry, random_mask
from sb_types import CONFIGS, ST_OK


def writebacks_of(env, line):
    return [write for write in env.writeback_log if write.cache == "qpc" and write.line == line]


def fills_of(env, line):
    return [read for read in env.fill_log if read.cache == "qpc" and read.line == line]


@cocotb.test()
async def test_invalidate_meets_unlock_release(dut):
    """An invalidate spinning on a locked line meets the chain that the write-unlock releases."""
    seed = 911
    env = await bring_up(dut, "test_invalidate_meets_unlock_release", seed=seed, watchdog=4000)
    maint = MaintDriver(env)
    rng = random.Random(seed)
    env.core.set_fixed_latency(150)
    cfg = CONFIGS["qpc"]

    # The invalidate comes back "again" every few cycles while the line is
    # locked, so we step the unlock over eight cycles to meet the window in
    # which the released chain holds the way fill-pending
    for step in range(8):
        target = cfg.line_from(70 + step, 1)
        await env.warm("qpc", [target])
        lock = env.read_lock(0, target)
        await env.wait_done([lock], 2000)
        assert lock.status == ST_OK

        # Five waiters chain behind the lock
        waiters = []
        for client in range(1, 6):
            if client % 2:
                waiters.append(env.read("qpc", client, target))
            else:
                waiters.append(env.write("qpc", client, target, random_entry(rng, "qpc"),
                                         random_mask(rng, "qpc")))
        await env.cycles(40)
        assert not any(p.done for p in waiters), f"step {step}: a waiter was answered under the lock"

        command = await maint.invalidate("qpc", target)
        await env.cycles(60 + step)
        done, _ = await maint.completed(command)
        assert not done, f"step {step}: the invalidate of a locked line completed under the lock"

        unlock = env.write_unlock(0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
        await env.wait_done([unlock] + waiters, 1000, f"step {step}: the unlock and its waiters")
        assert unlock.status == ST_OK
        assert all(p.status == ST_OK for p in waiters), f"step {step}: {[p.status for p in waiters]}"
        status = await maint.wait(command, 5000)
        assert status == ST_OK, f"step {step}: invalidate status {status}"

        # The unlock and the writes left the line dirty, so the invalidate
        # wrote it back once, and the next read fetches it again
        assert len(writebacks_of(env, target)) == 1, \
            f"step {step}: {len(writebacks_of(env, target))} write-backs"
        later = env.read("qpc", 3, target)
        await env.wait_done([later], 2000)
        assert later.status == ST_OK
        assert len(fills_of(env, target)) == 2, f"step {step}: {len(fills_of(env, target))} fills"
    await env.final_check()
