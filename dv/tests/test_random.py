"""Random mixes on fixed seeds over all five caches."""

import random

import cocotb
import xlate_scenarios

from counters import check_counters
import sb_coverage as coverage
from maint_driver import MaintDriver
from scenarios import bring_up, conflict_lines, live_traffic, lock_client, random_traffic
from sb_types import AXI_DECERR, AXI_SLVERR, CONFIGS, NUM_CLIENTS, OP_FLUSH, OP_WRITEBACK, ST_OK

CACHES = list(CONFIGS)


async def random_mix(dut, name, seed, count, errors=False):
    env = await bring_up(dut, name, seed=seed, watchdog=3000)
    rng = random.Random(seed)
    env.host.set_backpressure(0.2)
    env.set_all_response_ready(0.7)
    if errors:
        # About one fill in thirty and one write-back in fifty fail
        env.core.inject("read", AXI_SLVERR, lambda burst: rng.random() < 0.02, count=1000)
        env.core.inject("read", AXI_DECERR, lambda burst: rng.random() < 0.015, count=1000)
        env.core.inject("write", AXI_SLVERR, lambda burst: rng.random() < 0.02, count=1000)
    for cache in CACHES:
        lines = conflict_lines(cache, 6, 7, first_set=rng.randrange(8)) + [CONFIGS[cache].line_from(90, 1)]
        random_traffic(env, cache, rng, count, lines, write_ratio=0.45, gap=(0, 4))
    await env.final_check()
    await check_counters(env)
    return env


@cocotb.test()
async def test_random_mix_seed1(dut):
    """Reads and writes from six clients per cache over a few crowded sets, with backpressure everywhere."""
    await random_mix(dut, "test_random_mix_seed1", 101, 250)


@cocotb.test()
async def test_random_mix_seed2(dut):
    """The same mix on another seed."""
    await random_mix(dut, "test_random_mix_seed2", 202, 250)


@cocotb.test()
async def test_random_mix_translation(dut):
    """The mix with translations and doorbell hints, while clients write the walked MPT and MTT entries."""
    env = await xlate_scenarios.translation_mix(dut, "test_random_mix_translation", 404, 200)
    await check_counters(env)


@cocotb.test()
async def test_random_mix_translation_errors(dut):
    """The translation mix on another seed with SLVERR and DECERR on some MPT and MTT fills."""
    env = await xlate_scenarios.translation_mix(dut, "test_random_mix_translation_errors", 505, 200, errors=True)
    await check_counters(env)
    failed = [p for p in env.xlate.port.completed if p.status == xlate_scenarios.XL_HOST_ERR]
    assert failed, "no translation ended with XL_HOST_ERR"


@cocotb.test()
async def test_random_mix_errors(dut):
    """The mix with SLVERR and DECERR on some fills and SLVERR on some write-backs."""
    await random_mix(dut, "test_random_mix_errors", 303, 200, errors=True)


async def random_lock_mix(dut, name, seed, count, rounds, errors=False):
    """The random mix with every QPC client also locking, changing and unlocking lines of the crowded sets."""
    env = await bring_up(dut, name, seed=seed, watchdog=3000, locks_built=True)
    rng = random.Random(seed)
    env.host.set_backpressure(0.2)
    env.set_all_response_ready(0.7)
    if errors:
        env.core.inject("read", AXI_SLVERR, lambda burst: rng.random() < 0.03, count=1000)
        env.core.inject("write", AXI_SLVERR, lambda burst: rng.random() < 0.02, count=1000)
    lock_lines = []
    tasks = []
    for cache in CACHES:
        lines = conflict_lines(cache, 4, 7, first_set=rng.randrange(8))
        if cache == "qpc":
            lock_lines = lines[:10]
        tasks.append(cocotb.start_soon(live_traffic(env, cache, random.Random(rng.random()), count, lines,
                                                    write_ratio=0.45, gap=(0, 4))))
    tasks += [cocotb.start_soon(lock_client(env, client, lock_lines, random.Random(seed * 7 + client), rounds,
                                            gap=(0, 40), hold=(0, 15)))
              for client in range(NUM_CLIENTS)]
    for task in tasks:
        await task
    await env.final_check()
    await check_counters(env)
    return env


@cocotb.test()
async def test_random_mix_locks(dut):
    """Six QPC clients lock, change and unlock crowded lines in the middle of the random mix."""
    await random_lock_mix(dut, "test_random_mix_locks", 404, 200, 10)


@cocotb.test()
async def test_random_mix_locks_errors(dut):
    """The lock mix with SLVERR on some fills and write-backs, so some read-locks fail or find poisoned lines."""
    await random_lock_mix(dut, "test_random_mix_locks_errors", 505, 150, 8, errors=True)


async def hot_lock_mix(dut, name, seed, errors):
    """Locks, owner requests and plain traffic crowded on twelve QPC lines of two sets, with slow response ports."""
    env = await bring_up(dut, name, seed=seed, watchdog=4000, locks_built=True)
    rng = random.Random(seed)
    env.host.set_backpressure(0.3)
    env.set_all_response_ready(0.3 + 0.1 * (seed % 4))
    if errors:
        env.core.inject("read", AXI_SLVERR, lambda burst: rng.random() < 0.05, count=1000)
        env.core.inject("write", AXI_SLVERR, lambda burst: rng.random() < 0.03, count=1000)
    lines = conflict_lines("qpc", 2, 6, first_set=rng.randrange(8))
    tasks = [cocotb.start_soon(live_traffic(env, "qpc", random.Random(seed + 99), 400, lines, write_ratio=0.5,
                                            gap=(0, 1)))]
    tasks += [cocotb.start_soon(lock_client(env, client, lines[:3 + seed % 3], random.Random(seed * 7 + client), 15,
                                            gap=(0, 8), hold=(0, 30), owner_ops=0.8))
              for client in range(NUM_CLIENTS)]
    for task in tasks:
        await task
    await env.final_check()
    await check_counters(env)


@cocotb.test()
async def test_random_mix_locks_hot(dut):
    """Every QPC client locking three hot lines among plain traffic to the same two sets, no host errors."""
    await hot_lock_mix(dut, "test_random_mix_locks_hot", 24, errors=False)


@cocotb.test()
async def test_random_mix_locks_hot_errors(dut):
    """The hot lock mix with SLVERR on some fills and write-backs, so read-locks wait on failed write-backs."""
    await hot_lock_mix(dut, "test_random_mix_locks_hot_errors", 31, errors=True)


@cocotb.test()
async def test_random_mix_locks_long_hold(dut):
    """Locks held for 20 to 300 cycles on four hot lines while plain QPC traffic, 80% misses, keeps every PID busy."""
    env = await bring_up(dut, "test_random_mix_locks_long_hold", seed=61, watchdog=5000, locks_built=True)
    rng = random.Random(61)
    env.host.set_backpressure(0.2)
    env.set_all_response_ready(0.6)
    env.core.inject("read", AXI_SLVERR, lambda burst: rng.random() < 0.04, count=1000)
    env.core.inject("write", AXI_SLVERR, lambda burst: rng.random() < 0.04, count=1000)
    hot = conflict_lines("qpc", 2, 5, first_set=rng.randrange(8))
    fresh = [CONFIGS["qpc"].line_from(100 + n % 300, 1 + n // 300) for n in range(1200)]
    tasks = [cocotb.start_soon(live_traffic(env, "qpc", random.Random(66), 700, hot * 30 + fresh, write_ratio=0.4,
                                            gap=(0, 0)))]
    tasks += [cocotb.start_soon(lock_client(env, client, hot[:4], random.Random(183 + client), 6, gap=(0, 60),
                                            hold=(20, 300), owner_ops=0.9))
              for client in range(NUM_CLIENTS)]
    for task in tasks:
        await task
    await env.final_check()
    await check_counters(env)


async def maintenance_mix(dut, name, seed, count, commands, errors=False):
    """The random mix on every cache while the driver queues invalidates, write back all and flush all."""
    # A flush of every MTT line takes a few thousand cycles with no grant seen at the ports
    env = await bring_up(dut, name, seed=seed, watchdog=12000)
    maint = MaintDriver(env)
    rng = random.Random(seed)
    env.host.set_backpressure(0.2)
    env.set_all_response_ready(0.7)
    env.core.write_order = "random"
    if errors:
        env.core.inject("write", AXI_SLVERR, lambda burst: rng.random() < 0.03, count=1000)
    crowded = {}
    tasks = []
    for cache in CACHES:
        crowded[cache] = conflict_lines(cache, 4, 7, first_set=rng.randrange(8))
        tasks.append(cocotb.start_soon(live_traffic(env, cache, random.Random(rng.random()), count, crowded[cache],
                                                    write_ratio=0.45, gap=(0, 4))))

    # One command at a time, each checked as it completes
    for _ in range(commands):
        await env.cycles(rng.randrange(20, 300))
        cache = rng.choice(CACHES)
        cfg = CONFIGS[cache]
        kind = rng.random()
        dut._log.info(f"cycle {env.cycle}: queueing a command to {cache}, draw {kind:.2f}")
        if kind < 0.4:
            command = await maint.invalidate(cache, rng.choice(crowded[cache]) << cfg.offset_bits)
        elif kind < 0.6:
            lines = sorted(rng.sample(crowded[cache], 2))
            command = await maint.invalidate(cache, lines[0] << cfg.offset_bits,
                                             (lines[1] << cfg.offset_bits) + cfg.entries_per_line - 1)
        elif kind < 0.8:
            command = await maint.writeback_all(cache)
        else:
            command = await maint.flush_all(cache)
        coverage.maint_case_event("under random traffic")
        dut._log.info(f"{command.command.describe()}, {len(command.command.lines)} lines known to the model")
        status = await maint.wait(command, limit=30000, poll=8)
        dut._log.info(f"{command.command.describe()}: completion {status} seen in cycle {command.done_cycle}")
        if not errors:
            assert status == ST_OK, f"{command.command.describe()}: status {status}"
        problems = maint.host_problems(command) if command.op in (OP_WRITEBACK, OP_FLUSH) else []
        assert not problems, problems[0]
    for task in tasks:
        await task

    # Quiet, then a flush of every cache must leave the host equal to the model
    await env.drain(30000)
    for cache in CACHES:
        command = await maint.flush_all(cache)
        await maint.wait(command, limit=30000)
        problems = maint.host_problems(command)
        assert not problems, problems[0]
    await env.final_check()
    return env


@cocotb.test()
async def test_random_mix_maintenance(dut):
    """Random traffic on every cache with invalidates, ranges, write back all and flush all in between."""
    await maintenance_mix(dut, "test_random_mix_maintenance", 606, 300, 25)


@cocotb.test()
async def test_random_mix_maintenance_errors(dut):
    """The maintenance mix with SLVERR on some write-backs, so commands complete HOST_ERR and drop poisoned lines."""
    await maintenance_mix(dut, "test_random_mix_maintenance_errors", 707, 250, 25, errors=True)
