"""Gate-level test of sb_top with synthesized units: out of reset from X, then misses, hits, write-backs and a lock."""

import random

import cocotb

from env import Env
from registers import register_list
from scenarios import fill_set_dirty, full_mask, random_entry
from sb_types import CONFIGS, ST_OK

CACHES = list(CONFIGS)


@cocotb.test()
async def test_gate_out_of_reset(dut):
    """From X, every control output is 0 or 1 from cycle r on, and the registers read their reset values."""
    env = Env(dut, seed=91, watchdog=1000, name="test_gate_out_of_reset", check_known=True)
    await env.start()
    await env.cycles(30)
    for name, address, reset, _ in register_list(env.registers, CACHES):
        seen = await env.registers.read_at(address)
        assert seen == reset, f"{name} reads {seen:#x} out of reset, reset value {reset:#x}"
    await env.final_check(evict=False)


async def miss_then_hit(env, cache):
    index = env.index_of(cache, 5, 3)
    miss = env.read(cache, 0, index)
    await env.wait_done([miss], 2000, f"{cache} miss")
    hit = env.read(cache, 1, index, expect_fixed=True)
    await env.wait_done([hit], 100, f"{cache} hit")
    assert miss.status == ST_OK and hit.status == ST_OK


async def dirty_eviction(env, cache, set_index=9):
    await fill_set_dirty(env, cache, set_index, [1, 2, 3, 4])
    victim = CONFIGS[cache].line_from(set_index, 1)
    miss = env.read(cache, 2, env.index_of(cache, set_index, 6))
    await env.wait_done([miss], 2000, f"the fifth line of {cache} set {set_index}")
    await env.wait_for(lambda: any(w.cache == cache and w.line == victim for w in env.writeback_log), 2000,
                       f"{cache} write-back of line {victim:#x}")


@cocotb.test()
async def test_gate_miss_hit_writeback_lock(dut):
    """QPC and MTT: a miss and its hit, a dirty eviction with its write-back, and a read-lock with its write-unlock."""
    env = Env(dut, seed=92, watchdog=3000, name="test_gate_miss_hit_writeback_lock", check_known=True)
    rng = random.Random(92)
    await env.start()
    await env.configure()
    env.core.set_fixed_latency(40)

    for cache in ("qpc", "mtt"):
        await miss_then_hit(env, cache)
    await dirty_eviction(env, "qpc")

    # Read-lock, a waiter behind it, and the write-unlock
    target = env.index_of("qpc", 12, 2)
    lock = env.read_lock(3, target)
    await env.wait_done([lock], 2000, "the read-lock")
    assert lock.status == ST_OK
    waiter = env.read("qpc", 4, target)
    await env.cycles(20)
    assert not waiter.done, "a read of a locked line was answered before the unlock"
    unlock = env.write_unlock(3, target, random_entry(rng, "qpc"), full_mask("qpc"))
    await env.wait_done([unlock, waiter], 500, "the write-unlock and its waiter")
    assert unlock.status == ST_OK and waiter.status == ST_OK

    await env.final_check(evict=False)


@cocotb.test()
async def test_gate_every_engine(dut):
    """Every engine: a miss and its hit, then a dirty eviction with its write-back."""
    env = Env(dut, seed=93, watchdog=3000, name="test_gate_every_engine", check_known=True)
    await env.start()
    await env.configure()
    env.core.set_fixed_latency(40)

    for cache in CACHES:
        await miss_then_hit(env, cache)
        await dirty_eviction(env, cache)

    await env.final_check(evict=False)
