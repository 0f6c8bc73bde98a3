"""Write-unlocks sent before the client's read-lock is answered, which get ST_LOCK_ERR and leave the lock held."""

import random

import cocotb

from ecc_inject import DATA_LAYOUT, granules
from ecc_scenarios import at_falling_edge, clear_errors, ecc_bring_up
from scenarios import bring_up, full_mask, random_entry
from sb_types import CONFIGS, ST_LOCK_ERR, ST_OK

QPC = CONFIGS["qpc"]
FULL = full_mask("qpc")
SETTLE = 40


def index(set_index, tag):
    return QPC.line_from(set_index, tag)


async def start(dut, name, seed, **options):
    options.setdefault("watchdog", 3000)
    return await bring_up(dut, name, seed=seed, locks_built=True, **options)


def background(env, rng, lines, begin, count=12):
    """Hits of the other clients on their own resident lines from the cycle after the read-lock, each due at t+5."""
    clients = (1, 2, 4)
    return [env.read("qpc", clients[n % len(clients)], lines[n % len(lines)], not_before=begin + 1 + n,
                     expect_fixed=True) for n in range(count)]


async def check_still_locked(env, rng, lock, early, waiter, others, what):
    """The early unlock wrote nothing and the lock holds until a proper unlock, which the waiter then sees."""
    assert early.status == ST_LOCK_ERR and early.latency == 5, \
        f"{what}: early unlock {early.status} at t+{early.latency}, expected ST_LOCK_ERR at t+5"
    assert lock.status == ST_OK, f"{what}: read-lock answered {lock.status}"
    assert all(p.status == ST_OK and p.latency == 5 for p in others), \
        f"{what}: other clients' hits {[(p.status, p.latency) for p in others]}"
    await env.cycles(30)
    assert not waiter.done, f"{what}: client {waiter.client}'s read was answered while the lock should be held"
    unlock = env.write_unlock(lock.client, lock.index, random_entry(rng, "qpc"), FULL)
    await env.wait_done([unlock, waiter], 300, f"{what}: the proper unlock and the waiter")
    assert unlock.status == ST_OK and unlock.latency == 5, f"{what}: proper unlock {unlock.status}"
    assert waiter.status == ST_OK and waiter.rsp_data == unlock.rsp_data == unlock.data, \
        f"{what}: the waiter did not see the proper unlock's data"
    assert waiter.rsp_cycle > unlock.grant


@cocotb.test()
async def test_early_unlock_hit(dut):
    """A read-lock that hits and its client's write-unlock granted one, two, three and five cycles later."""
    env = await start(dut, "test_early_unlock_hit", 431)
    rng = random.Random(431)
    targets = [index(140 + n, 1) for n in range(4)]
    others = [index(150 + n, 1) for n in range(4)]
    await env.warm("qpc", targets + others)
    for number, gap in enumerate((1, 2, 3, 5)):
        target = targets[number]
        client = number % 2 * 5
        what = f"unlock {gap} cycles after the read-lock"
        begin = env.cycle + 3
        lock = env.read_lock(client, target, not_before=begin, expect_fixed=True)
        early = env.write_unlock(client, target, random_entry(rng, "qpc"), FULL, not_before=begin + gap)
        hits = background(env, rng, others, begin)
        waiter = env.read("qpc", 3, target, not_before=begin + 6)
        await env.wait_done([lock, early] + hits, 200, what)
        assert early.grant - lock.grant == gap, f"{what}: granted {early.grant - lock.grant} cycles apart"
        assert lock.latency == 5 and early.grant <= lock.rsp_cycle
        await check_still_locked(env, rng, lock, early, waiter, hits, what)
    await env.final_check()


@cocotb.test()
async def test_early_unlock_miss(dut):
    """A read-lock that misses and its client's write-unlock granted before the fill, at t+2 and at t+20."""
    env = await start(dut, "test_early_unlock_miss", 432)
    rng = random.Random(432)
    env.core.set_fixed_latency(200)
    others = [index(160 + n, 1) for n in range(4)]
    await env.warm("qpc", others)
    for number, gap in enumerate((2, 20)):
        target = index(170 + number, 2)
        client = number * 5
        what = f"unlock {gap} cycles after a read-lock that misses"
        begin = env.cycle + 3
        lock = env.read_lock(client, target, not_before=begin)
        early = env.write_unlock(client, target, random_entry(rng, "qpc"), FULL, not_before=begin + gap)
        hits = background(env, rng, others, begin)
        waiter = env.read("qpc", 3, target, not_before=begin + gap + 2)
        await env.wait_done([early] + hits, 200, what)
        assert early.grant - lock.grant == gap, f"{what}: granted {early.grant - lock.grant} cycles apart"
        assert not any(read.line == target for read in env.fill_log if read.cache == "qpc"), \
            f"{what}: the fill ended before the unlock"
        await env.wait_done([lock], 1000, f"{what}: the read-lock")
        assert lock.latency > 5 and lock.rsp_cycle > early.rsp_cycle
        await check_still_locked(env, rng, lock, early, waiter, hits, what)
    await env.final_check()


@cocotb.test()
async def test_early_unlock_double_bit(dut):
    """A read-lock hit that finds a double-bit error in a clean line, and its client's unlock one cycle later.

    The read-lock gives its lock back at S4, in the cycle the unlock is at S3,
    and is answered ST_OK after a refetch. The unlock gets ST_LOCK_ERR.
    """
    env, inject = await ecc_bring_up(dut, "test_early_unlock_double_bit", seed=433, locks_built=True)
    rng = random.Random(433)
    set_index = 180
    line = index(set_index, 1)
    warm = env.read("qpc", 0, line)
    await env.wait_done([warm], 3000, "bringing the line in")
    await env.cycles(SETTLE)
    await at_falling_edge(env)
    inject.flip_data("qpc", set_index, 0, rng.randrange(granules("qpc")), rng.sample(range(DATA_LAYOUT.width), 2))
    env.model["qpc"].ecc_refetch(line)
    begin = env.cycle + 3
    lock = env.read_lock(4, line, not_before=begin)
    early = env.write_unlock(4, line, random_entry(rng, "qpc"), FULL, not_before=begin + 1)
    waiter = env.read("qpc", 3, line, not_before=begin + 6)
    await env.wait_done([lock, early], 3000, "the read-lock and the early unlock")
    assert early.grant - lock.grant == 1, f"granted {early.grant - lock.grant} cycles apart"
    assert lock.latency > 5, "the read-lock was not refetched"
    await clear_errors(env)
    await check_still_locked(env, rng, lock, early, waiter, [], "unlock one cycle after a read-lock that refetches")
    await env.final_check()
