"""Reset in mid-traffic and requests in the first cycle out of reset."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from counters import check_counters
from env import Env
from xlate_model import XL_INVALID_KEY, XL_OK
from xlate_scenarios import Region, random_translations
from registers import register_list
import sb_coverage as coverage
from maint_driver import MaintDriver
from sb_model import NOT_CONFIGURED
from scenarios import bring_up, conflict_lines, full_mask, live_traffic, lock_client, random_entry, random_traffic
from sb_types import AXI_SLVERR, CONFIGS, NUM_CLIENTS, OP_FLUSH, ST_HOST_ERR, ST_LOCK_ERR, ST_OK, ST_RANGE_ERR

CACHES = list(CONFIGS)


async def reset_mismatches(env):
    """Read every mapped register and list those that do not hold their reset value."""
    wrong = []
    for name, address, reset, _ in register_list(env.registers, CACHES):
        seen = await env.registers.read_at(address)
        if seen != reset:
            wrong.append(f"{name} at {address:#05x} reads {seen:#x}, reset value {reset:#x}")
    return wrong


@cocotb.test()
async def test_register_reset_values(dut):
    """Every register holds its reset value after reset, from the random start and after being written."""
    env = Env(dut, seed=50, watchdog=2000, name="test_register_reset_values")
    await env.start()
    wrong = await reset_mismatches(env)
    assert not wrong, "after the first reset: " + "; ".join(wrong)

    # Move every register off its reset value, the error record and status included
    await env.configure()
    regs = env.registers
    rng = random.Random(50)
    written = {}
    for name, address, reset, stored in register_list(regs, CACHES):
        if not stored or name.startswith("TABLE"):
            continue
        value = rng.getrandbits(32) & stored
        while value == reset:
            value = rng.getrandbits(32) & stored
        if name == "SB_ERR_ENABLE":
            value = 0x5
        await regs.write_at(address, value)
        written[name] = (address, value)
    cfg = CONFIGS["mtt"]
    line = cfg.line_from(5, 3)
    env.core.inject("read", AXI_SLVERR, env.line_matcher("mtt", line))
    failed = env.read("mtt", 2, (line << cfg.offset_bits) | 6)
    dirty = env.write("qpc", 1, 77, random_entry(rng, "qpc"), full_mask("qpc"))
    await env.wait_done([failed, dirty], 2000)
    assert failed.status == ST_HOST_ERR and dirty.status == ST_OK
    await env.cycles(4)
    for name, (address, value) in written.items():
        seen = await regs.read_at(address)
        assert seen == value, f"{name} reads {seen:#x} after writing {value:#x}"
    for name in ("SB_ERR_RECORD", "SB_ERR_INDEX", "SB_IRQ_STATUS"):
        assert await regs.read(name) != 0, f"{name} is still zero after a failed fill"
    for cache in CACHES:
        assert await regs.table_size(cache) == env.model[cache].table_size

    await env.reset(cycles=4)
    wrong = await reset_mismatches(env)
    assert not wrong, "after a reset from written values: " + "; ".join(wrong)
    await env.final_check(evict=False)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with fills and write-backs outstanding: nothing old is answered, and traffic runs again after."""
    env = await bring_up(dut, "test_reset_mid_traffic", seed=51, watchdog=3000)
    rng = random.Random(51)
    env.host.set_backpressure(0.1)
    for cache in CACHES:
        random_traffic(env, cache, rng, 150, conflict_lines(cache, 4, 8), write_ratio=0.6, gap=(0, 2))
    await env.wait_for(lambda: env.axi.reads_by_id and env.axi.writes_by_id, 4000,
                       "fills and write-backs outstanding together")
    reads, writes = len(env.axi.reads_by_id), len(env.axi.writes_by_id)
    dut._log.info(f"reset with {reads} reads and {writes} write-backs outstanding")
    await env.reset(cycles=6)

    # The tables are back to size zero
    probes = [env.read(cache, 0, 1, expect_fixed=True) for cache in CACHES]
    await env.wait_done(probes, 100)
    assert all(p.status == ST_RANGE_ERR for p in probes)

    await env.configure()
    for cache in CACHES:
        random_traffic(env, cache, rng, 100, conflict_lines(cache, 4, 8), write_ratio=0.5, gap=(0, 3))
    await env.final_check()
    await check_counters(env)


@cocotb.test()
async def test_request_in_first_cycle(dut):
    """Requests held valid through reset are granted in cycle r and answered ST_RANGE_ERR at r+5."""
    env = await bring_up(dut, "test_request_in_first_cycle", seed=52, watchdog=2000)
    rng = random.Random(52)
    for cache in CACHES:
        random_traffic(env, cache, rng, 40, conflict_lines(cache, 2, 6), gap=(0, 1))
    await env.cycles(150)

    # Queue one request per cache and an APB read while the block is in reset
    reset = cocotb.start_soon(env.reset(cycles=5))
    await FallingEdge(dut.clk_i)
    probes = [env.read(cache, 0, 3, expect_fixed=True) for cache in CACHES]
    table_size = cocotb.start_soon(env.registers.table_size("qpc"))
    await reset
    await env.wait_done(probes, 100)
    for probe in probes:
        assert probe.grant == env.ready_from, (
            f"{probe.cache}: granted in cycle {probe.grant}, the first cycle out of reset is {env.ready_from}")
        assert probe.status == ST_RANGE_ERR
    assert await table_size == 0
    await env.configure()
    for cache in CACHES:
        random_traffic(env, cache, rng, 40, conflict_lines(cache, 2, 6), gap=(0, 1))
    await env.final_check()


@cocotb.test()
async def test_first_requests_after_reset(dut):
    """After a reset under full traffic, the first request to every line used before it misses and reads the host."""
    env = await bring_up(dut, "test_first_requests_after_reset", seed=53, watchdog=3000)
    rng = random.Random(53)
    env.core.set_fixed_latency(40)
    for round_number in range(4):
        # Hits and writes at one grant a cycle on resident lines, with misses among them
        lines = {}
        for cache in CACHES:
            cfg = CONFIGS[cache]
            resident = [cfg.line_from(s, t) for s in range(8 * round_number, 8 * round_number + 4) for t in range(3)]
            await env.warm(cache, [line << cfg.offset_bits for line in resident])
            misses = [cfg.line_from(200 + s, 5 + round_number) for s in range(6)]
            lines[cache] = resident + misses
            random_traffic(env, cache, rng, 120, lines[cache], write_ratio=0.5, gap=(0, 0))
        await env.cycles(rng.randrange(20, 60))
        await env.reset(cycles=3 + round_number)

        # Every line is invalid after reset, so each first request needs a host read
        await env.configure()
        fills_before = len(env.fill_log)
        first = {}
        for cache in CACHES:
            cfg = CONFIGS[cache]
            for number, line in enumerate(lines[cache]):
                first[(cache, line)] = env.read(cache, number % NUM_CLIENTS,
                                                line << cfg.offset_bits | number % cfg.entries_per_line)
        await env.wait_done(list(first.values()), 6000, "the first requests after reset")
        fetched = {(read.cache, read.line) for read in env.fill_log[fills_before:]}
        hits = [f"{cache} line {line:#x}" for (cache, line) in first if (cache, line) not in fetched]
        assert not hits, f"round {round_number}: answered with no host read after reset: {', '.join(hits[:8])}"
        early = [f"{p.cache} index {p.index:#x}" for p in first.values() if p.latency <= 5]
        assert not early, f"round {round_number}: answered as hits after reset: {', '.join(early[:8])}"
    await env.final_check()


@cocotb.test()
async def test_reset_mid_walks(dut):
    """Reset with walks in flight: none is answered, and translations work again once the tables are set."""
    env = await bring_up(dut, "test_reset_mid_walks", seed=55, watchdog=3000, read_latency=(100, 300))
    xl = env.translation()
    rng = random.Random(55)
    regions = [Region(env, 400 + number, number % 3, mtt_index=(800 + 16 * number) << 3, pages=16)
               for number in range(6)]
    random_translations(env, rng, regions, 80, gap=(0, 2), hint_ratio=0)
    for cache in ("mpt", "mtt"):
        random_traffic(env, cache, rng, 60, conflict_lines(cache, 2, 6), write_ratio=0.3, gap=(0, 3))
    await env.wait_for(lambda: sum(1 for p in xl.port.in_flight() if p.rsp_valid is None) >= 8, 3000,
                       "eight walks in flight")
    walking = len(xl.port.in_flight())
    await env.reset(cycles=4)
    dut._log.info(f"reset with {walking} translations accepted and not answered")

    # Table sizes are back to zero, so the MPT read is a range error
    probe = regions[0].translate(0, 0x100)
    await env.wait_done([probe], 200)
    assert probe.status == XL_INVALID_KEY, f"status {probe.status} with the MPT table size at 0"

    await env.configure()
    cases = [(region.translate(number, 5 << region.page_shift | 0x40), region.expected(5 << region.page_shift | 0x40))
             for number, region in enumerate(regions)]
    await env.wait_done([case[0] for case in cases], 3000, "the translations after reset")
    for pending, address in cases:
        assert (pending.status, pending.phys_addr) == (XL_OK, address), pending.describe()
    await env.final_check()


@cocotb.test()
async def test_translation_in_first_cycle(dut):
    """A translation held valid through reset is accepted in cycle r and answered XL_INVALID_KEY."""
    env = await bring_up(dut, "test_translation_in_first_cycle", seed=56, watchdog=2000)
    xl = env.translation()
    region = Region(env, 12, 1, mtt_index=900 << 3, pages=8)
    warm = region.translate(1, 0x2000)
    await env.wait_done([warm], 3000)
    assert (warm.status, warm.phys_addr) == (XL_OK, region.expected(0x2000))

    reset = cocotb.start_soon(env.reset(cycles=5))
    await FallingEdge(dut.clk_i)
    first = region.translate(3, 0x2000)
    await reset
    await env.wait_done([first], 200)
    assert first.accepted == env.ready_from, (
        f"accepted in cycle {first.accepted}, the first cycle out of reset is {env.ready_from}")
    assert first.status == XL_INVALID_KEY
    await env.configure()
    again = region.translate(3, 0x2000)
    await env.wait_done([again], 3000)
    assert (again.status, again.phys_addr) == (XL_OK, region.expected(0x2000))
    await env.final_check()


@cocotb.test()
async def test_sets_usable_after_reset(dut):
    """Reset during a stream of misses leaves every way of every set free for new lines."""
    env = await bring_up(dut, "test_sets_usable_after_reset", seed=54, watchdog=3000)
    rng = random.Random(54)
    env.core.set_fixed_latency(30)
    for round_number in range(5):
        # One miss a cycle to fresh lines, each in its own set, on every cache
        used = {}
        for cache in CACHES:
            cfg = CONFIGS[cache]
            first_set = 40 * round_number
            used[cache] = [first_set + number for number in range(40)]
            start = env.cycle + 3
            for number, set_index in enumerate(used[cache]):
                line = cfg.line_from(set_index, 1 + round_number)
                if number % 3:
                    env.write(cache, number % NUM_CLIENTS, line << cfg.offset_bits, random_entry(rng, cache),
                              full_mask(cache), not_before=start + number)
                else:
                    env.read(cache, number % NUM_CLIENTS, line << cfg.offset_bits, not_before=start + number)
        await env.cycles(rng.randrange(8, 40))
        await env.reset(cycles=2 + round_number % 3)
        await env.configure()

        # Four new lines fit in each of those sets, and all four then hit
        for cache in CACHES:
            cfg = CONFIGS[cache]
            lines = [cfg.line_from(s, 20 + 4 * round_number + way) for s in used[cache] for way in range(cfg.ways)]
            misses = [env.read(cache, number % NUM_CLIENTS, line << cfg.offset_bits)
                      for number, line in enumerate(lines)]
            await env.wait_done(misses, 4000, f"{cache}: four misses into each set")
            hits = [env.read(cache, number % NUM_CLIENTS, line << cfg.offset_bits, expect_fixed=True)
                    for number, line in enumerate(lines)]
            await env.wait_done(hits, 1000, f"{cache}: reads of the lines just filled")
            evicted = [w for w in env.writeback_log if w.cache == cache and w.first_cycle > env.ready_from]
            assert not evicted, f"{cache}: line {evicted[0].line:#x} was written back after reset"
    await env.final_check()


@cocotb.test()
async def test_reset_with_locks_held(dut):
    """Reset while clients hold QPC locks with requests behind them: every lock and record is gone after it."""
    env = await bring_up(dut, "test_reset_with_locks_held", seed=55, watchdog=3000)
    rng = random.Random(55)
    env.core.set_fixed_latency(150)
    qpc = CONFIGS["qpc"]
    targets = [qpc.line_from(60, 1), qpc.line_from(60, 2), qpc.line_from(61, 1), qpc.line_from(62, 3)]
    await env.warm("qpc", targets[:2])
    locks = [env.read_lock(client, target) for client, target in enumerate(targets)]
    await env.wait_done(locks, 1000, "the locks")
    assert all(lock.status == ST_OK for lock in locks)

    # Waiters behind every lock, fresh misses and traffic on the other caches
    begin = env.cycle + 2
    for number in range(40):
        client = 4 + number % 2
        target = targets[number % 4]
        if number % 3:
            env.read("qpc", client, target, not_before=begin + number)
        else:
            env.write("qpc", client, target, random_entry(rng, "qpc"), full_mask("qpc"), not_before=begin + number)
    for cache in CACHES:
        random_traffic(env, cache, rng, 60, conflict_lines(cache, 3, 6), write_ratio=0.5, gap=(0, 2))
    await env.wait_for(lambda: env.axi.reads_by_id, 1000, "fills in flight")
    await env.cycles(30)
    assert env.model["qpc"].lines[targets[0]].deferred, "no request waited behind the lock at the reset"
    await env.reset(cycles=4)
    await env.configure()

    # The old owners hold nothing: their unlocks fail, and any client can lock the lines, which miss
    stale = [env.write_unlock(client, target, random_entry(rng, "qpc"), expect_fixed=True)
             for client, target in enumerate(targets)]
    await env.wait_done(stale, 100)
    assert [p.status for p in stale] == [ST_LOCK_ERR] * 4
    fills_before = len(env.fill_log)
    relocks = [env.read_lock((client + 2) % NUM_CLIENTS, target) for client, target in enumerate(targets)]
    await env.wait_done(relocks, 1000, "the read-locks after reset")
    assert all(p.status == ST_OK and p.latency > 5 for p in relocks)
    assert len(env.fill_log) - fills_before == len(targets), "a line survived the reset"
    unlocks = [env.write_unlock(lock.client, lock.index, random_entry(rng, "qpc")) for lock in relocks]
    await env.wait_done(unlocks, 200)
    await env.final_check()


@cocotb.test()
async def test_read_lock_in_first_cycle(dut):
    """A write-unlock and a read-lock held through reset, with a lock held before it, are granted in r and r+1."""
    env = await bring_up(dut, "test_read_lock_in_first_cycle", seed=56, watchdog=2000)
    rng = random.Random(56)
    target = CONFIGS["qpc"].line_from(70, 2)
    lock = env.read_lock(0, target)
    await env.wait_done([lock], 1000)
    assert lock.status == ST_OK

    reset = cocotb.start_soon(env.reset(cycles=5))
    await FallingEdge(dut.clk_i)
    probes = [env.read_lock(0, target, expect_fixed=True),
              env.write_unlock(1, target, random_entry(rng, "qpc"), expect_fixed=True)]
    await reset
    await env.wait_done(probes, 100)
    # One grant a cycle, and the unlock lanes go ahead of the request ports
    lock_probe, unlock_probe = probes
    assert unlock_probe.grant == env.ready_from, (
        f"the write-unlock was granted in cycle {unlock_probe.grant}, the first cycle out of reset is {env.ready_from}")
    assert lock_probe.grant == env.ready_from + 1, (
        f"the read-lock was granted in cycle {lock_probe.grant}, the cycle after the unlock's is {env.ready_from + 1}")
    assert [probe.status for probe in probes] == [ST_RANGE_ERR, ST_RANGE_ERR]

    # Once configured, the first read-lock after reset succeeds with no record left over
    await env.configure()
    again = env.read_lock(0, target)
    await env.wait_done([again], 1000)
    assert again.status == ST_OK and again.latency > 5
    unlock = env.write_unlock(0, target, random_entry(rng, "qpc"), not_before=again.rsp_cycle + 1)
    await env.wait_done([unlock], 100)
    await env.final_check()


@cocotb.test()
async def test_reset_mid_lock_mix(dut):
    """Reset at a random point of a lock mix, three times, then the same clients lock the same lines again."""
    env = await bring_up(dut, "test_reset_mid_lock_mix", seed=57, watchdog=3000)
    rng = random.Random(57)
    env.host.set_backpressure(0.1)
    env.set_all_response_ready(0.7)
    lines = conflict_lines("qpc", 3, 6, first_set=4)
    held = 0
    for round_number in range(4):
        tasks = [cocotb.start_soon(live_traffic(env, "qpc", random.Random(rng.random()), 150, lines,
                                                write_ratio=0.5, gap=(0, 2)))]
        tasks += [cocotb.start_soon(lock_client(env, client, lines[:6], random.Random(rng.random()), 40,
                                                gap=(0, 10), hold=(0, 20)))
                  for client in range(NUM_CLIENTS)]
        if round_number == 3:
            break
        await env.cycles(rng.randrange(300, 900))
        held += sum(1 for state in env.model["qpc"].lines.values() if state.owner is not None)
        await env.reset(cycles=3 + round_number)
        for task in tasks:
            await task
        await env.configure()
    for task in tasks:
        await task
    dut._log.info(f"locks held at the three resets: {held}")
    assert held, "no lock was held at any of the resets"
    await env.final_check()
    await check_counters(env)


@cocotb.test()
async def test_reset_during_command(dut):
    """A reset while a flush writes back abandons it and the command behind it; the queue starts empty after it."""
    env = await bring_up(dut, "test_reset_during_command", seed=58, watchdog=3000)
    maint = MaintDriver(env)
    rng = random.Random(58)
    env.core.set_fixed_latency(200)
    regs = env.registers
    await regs.write("SB_IRQ_ENABLE", regs.address("SB_CLASS_MAINT"))
    writes = [env.write("qpc", n % NUM_CLIENTS, CONFIGS["qpc"].line_from(n, 1), random_entry(rng, "qpc"),
                        full_mask("qpc")) for n in range(60)]
    await env.wait_done(writes, 4000)
    await maint.flush_all("qpc")
    await maint.invalidate("cqc", 5)
    await env.wait_for(lambda: env.axi.writes_by_line, 500, "the flush's first write-back")
    await env.cycles(30)
    await env.reset()
    coverage.maint_case_event("reset while running")
    status = await maint.status()
    assert status["raw"] == 0, f"MAINT_STATUS {status['raw']:#010x} after reset"
    assert await regs.read("SB_MAINT_ERROR") == 0 and await regs.read("SB_IRQ_STATUS") == 0
    assert int(dut.irq_o.value) == 0

    # Traffic and a command after the reset
    await env.configure()
    await regs.write("SB_IRQ_ENABLE", regs.address("SB_CLASS_MAINT"))
    write = env.write("qpc", 0, 5, random_entry(rng, "qpc"), full_mask("qpc"))
    await env.wait_done([write], 2000)
    command = await maint.invalidate("qpc", 5)
    assert await maint.wait(command) == ST_OK
    assert (await maint.status())["done"] == 1 and int(dut.irq_o.value) == 1
    assert sum(1 for w in env.writeback_log if w.cache == "qpc" and w.line == 5 and w.last_cycle > env.ready_from) == 1
    await env.final_check()


@cocotb.test()
async def test_command_in_first_cycle(dut):
    """A MAINT_CMD write held through reset is taken in cycle r, finds every table size zero and completes NOT_CONFIGURED."""
    env = await bring_up(dut, "test_command_in_first_cycle", seed=59, watchdog=2000)
    maint = MaintDriver(env)
    rng = random.Random(59)
    for cache in CACHES:
        random_traffic(env, cache, rng, 30, conflict_lines(cache, 2, 6), gap=(0, 1))
    await env.cycles(150)

    reset = cocotb.start_soon(env.reset(cycles=5))
    await FallingEdge(dut.clk_i)
    early = cocotb.start_soon(maint.issue("qpc", OP_FLUSH, setup=False))
    await reset
    command = await early
    coverage.maint_case_event("first cycle after reset")
    assert command.written <= env.ready_from + 2, (
        f"the MAINT_CMD write ended in cycle {command.written}, the first cycle out of reset is {env.ready_from}")
    assert await maint.wait(command, limit=200) == NOT_CONFIGURED
    regs = env.registers
    assert await regs.read("SB_MAINT_ERROR") == regs.address("SB_MAINT_ERROR_NOT_CONFIGURED")
    assert (await maint.status())["done"] == 1

    await env.configure()
    write = env.write("mpt", 0, 40, random_entry(rng, "mpt"), full_mask("mpt"))
    await env.wait_done([write], 2000)
    second = await maint.invalidate("mpt", 40)
    assert await maint.wait(second) == ST_OK
    assert (await maint.status())["done"] == 2
    await env.final_check()
