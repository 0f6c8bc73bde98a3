"""Maintenance commands: invalidate, write back all, flush all and forced unlock, and the hazards they open."""

import random

import cocotb

import sb_coverage as coverage
from env import default_sizes
from maint_driver import MaintDriver, invalidate_with_probe
from scenarios import (
    bring_up, fill_set_dirty, full_mask, hold_fills, lock_with_every_pid_waiting, random_entry, random_mask,
    release_fills,
)
from sb_model import NOT_CONFIGURED
from sb_types import (
    AXI_SLVERR, CONFIGS, NUM_CLIENTS, OP_FLUSH, OP_INVALIDATE, OP_WRITEBACK, ST_HOST_ERR, ST_LOCK_ERR, ST_OK,
    ST_POISONED,
)

CACHES = list(CONFIGS)


async def start(dut, name, seed, **options):
    env = await bring_up(dut, name, seed=seed, watchdog=options.pop("watchdog", 4000), **options)
    return env, MaintDriver(env), random.Random(seed)


def fills_of(env, cache, line):
    return [read for read in env.fill_log if read.cache == cache and read.line == line]


def writebacks_of(env, cache, line):
    return [write for write in env.writeback_log if write.cache == cache and write.line == line]


def host_line(env, cache, line):
    model = env.model[cache]
    return bytes(env.core.memory.read(model.line_address(line), model.cfg.line_bytes))


def first_index(cache, line):
    return line << CONFIGS[cache].offset_bits


def last_index(cache, line):
    return first_index(cache, line) + CONFIGS[cache].entries_per_line - 1


async def run(env, maint, command, limit=20000, expected=ST_OK):
    status = await maint.wait(command, limit)
    assert status == expected, f"{command.command.describe()}: status {status}, expected {expected}"
    return status


@cocotb.test()
async def test_invalidate_index(dut):
    """Invalidate of a clean, a dirty and an absent line on every cache, and of a locked QPC line."""
    env, maint, rng = await start(dut, "test_invalidate_index", 701)
    env.core.set_fixed_latency(150)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        clean, dirty, absent = cfg.line_from(20, 1), cfg.line_from(21, 1), cfg.line_from(22, 1)
        offset = cfg.entries_per_line - 1

        # Clean: dropped with no write-back, the next read fetches it again
        await env.warm(cache, [first_index(cache, clean) + offset])
        await run(env, maint, await maint.invalidate(cache, first_index(cache, clean) + offset))
        assert not writebacks_of(env, cache, clean), f"{cache}: a clean line was written back"

        # Dirty: written back once with the model's data, then dropped
        write = env.write(cache, 1, first_index(cache, dirty), random_entry(rng, cache), full_mask(cache))
        await env.wait_done([write], 2000)
        await run(env, maint, await maint.invalidate(cache, first_index(cache, dirty)))
        assert len(writebacks_of(env, cache, dirty)) == 1, f"{cache}: dirty line written back " \
            f"{len(writebacks_of(env, cache, dirty))} times"
        assert host_line(env, cache, dirty) == env.model[cache].lines[dirty].value

        # Absent: nothing on the host port
        await run(env, maint, await maint.invalidate(cache, first_index(cache, absent)))
        assert not fills_of(env, cache, absent) and not writebacks_of(env, cache, absent)

        again = [env.read(cache, 2, first_index(cache, line)) for line in (clean, dirty)]
        await env.wait_done(again, 2000)
        assert len(fills_of(env, cache, clean)) == 2 and len(fills_of(env, cache, dirty)) == 2, \
            f"{cache}: an invalidated line was still cached"

    # Locked: the invalidate waits behind the lock like another client's request
    target = CONFIGS["qpc"].line_from(23, 1)
    lock = env.read_lock(0, target)
    await env.wait_done([lock], 2000)
    assert lock.status == ST_OK
    owner = env.write("qpc", 0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
    await env.wait_done([owner], 100)
    command = await maint.invalidate("qpc", target)
    coverage.maint_case_event("locked line")
    await env.cycles(300)
    done, _ = await maint.completed(command)
    assert not done, "the invalidate of a locked line completed while the lock was held"
    assert not writebacks_of(env, "qpc", target)
    unlock = env.write_unlock(0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
    await env.wait_done([unlock], 200)
    await run(env, maint, command)
    assert len(writebacks_of(env, "qpc", target)) == 1
    assert host_line(env, "qpc", target) == env.model["qpc"].lines[target].value
    later = env.read("qpc", 3, target)
    await env.wait_done([later], 2000)
    assert len(fills_of(env, "qpc", target)) == 2
    await env.final_check()


@cocotb.test()
async def test_invalidate_range(dut):
    """A range over the end of the table drops its lines, writes back the dirty ones and skips the rest."""
    sizes = {"qpc": 600, "cqc": 300, "srqc": 200, "mpt": 700, "mtt": 8 * 700 + 3}
    env, maint, rng = await start(dut, "test_invalidate_range", 702, sizes=sizes)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        size = sizes[cache]
        top = (size - 1) >> cfg.offset_bits
        lines = list(range(top - 9, top + 1))
        writes = [env.write(cache, n % NUM_CLIENTS, first_index(cache, line), random_entry(rng, cache),
                            full_mask(cache)) for n, line in enumerate(lines[::2])]
        reads = [env.read(cache, n % NUM_CLIENTS, first_index(cache, line)) for n, line in enumerate(lines[1::2])]
        await env.wait_done(writes + reads, 3000)
        first = first_index(cache, lines[0]) + min(1, cfg.entries_per_line - 1)
        command = await maint.invalidate(cache, first, size + 5000)
        assert command.command.lines == lines
        await run(env, maint, command)
        for line in lines:
            expected = 1 if line in lines[::2] else 0
            assert len(writebacks_of(env, cache, line)) == expected, f"{cache} line {line:#x}: written back " \
                f"{len(writebacks_of(env, cache, line))} times, expected {expected}"
        beyond = [read for read in env.fill_log if read.cache == cache and read.line > top]
        assert not beyond and not [w for w in env.writeback_log if w.cache == cache and w.line > top]
        again = [env.read(cache, 3, first_index(cache, line)) for line in lines]
        await env.wait_done(again, 3000)
        assert all(len(fills_of(env, cache, line)) == 2 for line in lines), f"{cache}: a line survived the range"

        # A range whose last index is below its first does nothing
        await run(env, maint, await maint.invalidate(cache, first_index(cache, lines[5]), first_index(cache, lines[2])))
        hits = [env.read(cache, 4, first_index(cache, line), expect_fixed=True) for line in lines]
        await env.wait_done(hits, 200)
    await env.final_check()


@cocotb.test()
async def test_writeback_all(dut):
    """Write back all writes each dirty line once and leaves every line valid and clean, a locked one locked."""
    env, maint, rng = await start(dut, "test_writeback_all", 703)
    env.core.set_fixed_latency(120)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        dirty = [cfg.line_from(100 + n, 1 + n % 3) for n in range(12)]
        clean = [cfg.line_from(130 + n, 1) for n in range(4)]
        writes = [env.write(cache, n % NUM_CLIENTS, first_index(cache, line), random_entry(rng, cache),
                            random_mask(rng, cache, 0)) for n, line in enumerate(dirty)]
        await env.wait_done(writes, 3000)
        await env.warm(cache, [first_index(cache, line) for line in clean])
        locked = None
        if cache == "qpc":
            locked = cfg.line_from(140, 1)
            lock = env.read_lock(0, locked)
            await env.wait_done([lock], 2000)
            owner = env.write("qpc", 0, locked, random_entry(rng, "qpc"), full_mask("qpc"))
            await env.wait_done([owner], 100)
        before = len([w for w in env.writeback_log if w.cache == cache])
        command = await maint.writeback_all(cache)
        if locked is not None:
            coverage.maint_case_event("locked line")
        await run(env, maint, command)
        for line in dirty + ([locked] if locked is not None else []):
            assert len(writebacks_of(env, cache, line)) == 1, f"{cache} line {line:#x}"
            assert host_line(env, cache, line) == env.model[cache].lines[line].value
        assert len([w for w in env.writeback_log if w.cache == cache]) - before == len(dirty) + (locked is not None)
        assert not maint.host_problems(command)

        # Still valid: hits at t+5 and no fill. Still clean: evicting them writes nothing back.
        hits = [env.read(cache, 1 + n % 5, first_index(cache, line), expect_fixed=True)
                for n, line in enumerate(dirty + clean)]
        await env.wait_done(hits, 300)
        assert all(len(fills_of(env, cache, line)) == 1 for line in dirty + clean)
        sets = sorted({cfg.set_of_line(line) for line in dirty[:3]})
        evicting = [env.read(cache, 5, first_index(cache, cfg.line_from(s, 20 + k))) for s in sets for k in range(4)]
        await env.wait_done(evicting, 3000)
        assert all(len(writebacks_of(env, cache, line)) == 1 for line in dirty[:3]), "a written-back line was dirty"
        gone = [env.read(cache, 4, first_index(cache, line)) for line in dirty[:3]]
        await env.wait_done(gone, 3000)
        assert all(len(fills_of(env, cache, line)) == 2 for line in dirty[:3]), "the evicting misses missed their aim"

        if locked is not None:
            waiter = env.read("qpc", 2, locked)
            await env.cycles(100)
            assert not waiter.done, "the locked line was unlocked by write back all"
            unlock = env.write_unlock(0, locked, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
            await env.wait_done([unlock, waiter], 300)
            assert unlock.status == ST_OK and waiter.status == ST_OK
    await env.final_check()


@cocotb.test()
async def test_flush_all(dut):
    """After flush all the host holds every line as the model does, and every line is fetched again."""
    env, maint, rng = await start(dut, "test_flush_all", 704)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        lines = [cfg.line_from(200 + n, 1 + n % 4) for n in range(16)]
        pendings = []
        for n, line in enumerate(lines):
            index = first_index(cache, line) + rng.randrange(cfg.entries_per_line)
            if n % 3:
                pendings.append(env.write(cache, n % NUM_CLIENTS, index, random_entry(rng, cache),
                                          random_mask(rng, cache)))
            else:
                pendings.append(env.read(cache, n % NUM_CLIENTS, index))
        await env.wait_done(pendings, 3000)
        command = await maint.flush_all(cache)
        await run(env, maint, command)
        problems = maint.host_problems(command)
        assert not problems, problems[0]
        for line in lines:
            assert host_line(env, cache, line) == env.model[cache].lines[line].value, f"{cache} line {line:#x}"
        again = [env.read(cache, 2, first_index(cache, line)) for line in lines]
        await env.wait_done(again, 3000)
        assert all(len(fills_of(env, cache, line)) == 2 for line in lines), f"{cache}: a line survived the flush"
    await env.final_check()


@cocotb.test()
async def test_force_unlock_with_waiters(dut):
    """A forced unlock releases the waiters, a read-lock in the chain takes the lock, the owner's unlock fails."""
    env, maint, rng = await start(dut, "test_force_unlock_with_waiters", 705)
    env.core.set_fixed_latency(200)
    cfg = CONFIGS["qpc"]
    for variant, set_index in (("hit", 40), ("miss", 41)):
        target = cfg.line_from(set_index, 2)
        if variant == "hit":
            await env.warm("qpc", [target])
        lock = env.read_lock(0, target)
        await env.wait_done([lock], 2000)
        assert lock.status == ST_OK
        owner = env.write("qpc", 0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
        waiters = [env.write("qpc", 1, target, random_entry(rng, "qpc"), random_mask(rng, "qpc")),
                   env.read("qpc", 2, target)]
        chained_lock = env.read_lock(3, target, not_before=env.cycle + 4)
        behind = env.read("qpc", 4, target, not_before=env.cycle + 8)
        await env.cycles(100)
        assert not any(p.done for p in waiters + [chained_lock, behind])
        command = await maint.force_unlock(target)
        coverage.maint_case_event("forced unlock with waiters")
        released = waiters + [chained_lock, owner]
        await env.wait_for(lambda: all(p.done for p in released) or env.cycle > command.written + 500, 600,
                           "the waiters after the forced unlock")
        if not all(p.done for p in released):
            done, status = await maint.completed(command)
            raise AssertionError(f"{variant}: 500 cycles after the forced unlock was written in cycle "
                                 f"{command.written}, answered {[p.done for p in released]} of the write, "
                                 f"the read, the read-lock and the owner's write; command complete {done}, "
                                 f"MAINT_STATUS {status['raw']:#010x}")
        await run(env, maint, command)
        assert all(p.status == ST_OK for p in waiters + [owner])
        assert chained_lock.status == ST_OK, "the read-lock waiting in the chain did not take the lock"
        await env.cycles(50)
        assert not behind.done, "a read granted behind the new lock was answered while it was held"

        # The old owner's unlock is refused, the new owner's is accepted
        stale = env.write_unlock(0, target, random_entry(rng, "qpc"))
        await env.wait_done([stale], 100)
        assert stale.status == ST_LOCK_ERR and stale.latency == 5
        unlock = env.write_unlock(3, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
        await env.wait_done([unlock, behind], 300)
        assert unlock.status == ST_OK and behind.status == ST_OK

        # The old owner can lock again
        relock = env.read_lock(0, target)
        await env.wait_done([relock], 300)
        assert relock.status == ST_OK
        await env.wait_done(unlock_after(env, relock, rng), 300)

    # A forced unlock of a line nobody holds does nothing, and a later read-lock takes it
    idle = cfg.line_from(42, 2)
    command = await maint.force_unlock(idle)
    coverage.maint_case_event("forced unlock of an unlocked line")
    await run(env, maint, command)
    relock = env.read_lock(5, idle)
    await env.wait_done([relock], 2000)
    assert relock.status == ST_OK
    await env.wait_done(unlock_after(env, relock, rng), 300)
    assert not fills_of(env, "qpc", idle)[1:]
    await env.final_check()


def unlock_after(env, lock, rng):
    return [env.write_unlock(lock.client, lock.index, random_entry(rng, "qpc"), random_mask(rng, "qpc"))]


@cocotb.test()
async def test_command_queue_full(dut):
    """Four commands fill the queue, a fifth is refused with PSLVERR and queues nothing, then one fits again."""
    env, maint, rng = await start(dut, "test_command_queue_full", 706)
    env.core.set_fixed_latency(400)
    regs = env.registers
    cache, cfg = "mpt", CONFIGS["mpt"]
    lines = [cfg.line_from(300 + n, 1) for n in range(40)]
    writes = [env.write(cache, n % NUM_CLIENTS, line, random_entry(rng, cache), full_mask(cache))
              for n, line in enumerate(lines)]
    await env.wait_done(writes, 4000)

    # The write-backs of the first flush take several host latencies, so the queue stays full meanwhile
    commands = [await maint.flush_all(cache)]
    commands += [await maint.invalidate(cache, lines[n]) for n in range(3)]
    status = await maint.status()
    assert status["full"] and status["count"] == 4, f"MAINT_STATUS {status['raw']:#010x} with four commands queued"
    word = maint.command_word(cache, OP_INVALIDATE, lines[5], lines[5])
    await maint.write_command(word, lines[5], lines[5], error_expected=True)
    coverage.maint_case_event("queue full")
    for command in commands:
        await maint.wait(command)
    assert await regs.read("SB_MAINT_ERROR") == 0, "a queued command completed with an error"
    status = await maint.status()
    assert status["done"] == 4 and status["count"] == 0 and not status["full"] and not status["busy"] \
        and status["last"] == regs.address("SB_MAINT_LAST_OK"), \
        f"MAINT_STATUS {status['raw']:#010x} after four completions, the refused command not among them"
    await run(env, maint, await maint.writeback_all(cache))
    assert (await maint.status())["done"] == 5

    # Refused encodings: an unknown OP, a cache number of 5 or more, a forced unlock outside QPC
    for cache_number, op_value in ((3, 0), (3, 6), (3, 7), (5, 1), (7, 3), (1, 5), (4, 5)):
        word = op_value | (cache_number << regs.address("SB_MAINT_CMD_CACHE_SHIFT"))
        await maint.write_command(word, 0, 0, error_expected=True)
    coverage.maint_case_event("refused command")
    await env.cycles(20)
    status = await maint.status()
    assert status["done"] == 5 and status["count"] == 0, f"MAINT_STATUS {status['raw']:#010x} after refused writes"
    assert await regs.read("SB_MAINT_CMD") == 0
    await env.final_check()


@cocotb.test()
async def test_command_to_unconfigured_cache(dut):
    """A command to a cache whose table size is zero completes at once as NOT_CONFIGURED and sets MAINT_ERROR."""
    sizes = {"qpc": 1 << 12, "cqc": 0, "srqc": 1 << 10, "mpt": 1 << 12, "mtt": 1 << 14}
    env, maint, rng = await start(dut, "test_command_to_unconfigured_cache", 707, sizes=sizes)
    regs = env.registers
    await regs.write("SB_IRQ_ENABLE", regs.address("SB_CLASS_MAINT"))
    for op, first, last in ((OP_INVALIDATE, 0, 50), (OP_INVALIDATE, 7, 7), (OP_WRITEBACK, 0, 0), (OP_FLUSH, 0, 0)):
        command = await maint.issue("cqc", op, first, last)
        await run(env, maint, command, limit=200, expected=NOT_CONFIGURED)
        assert command.done_cycle - command.written < 60
        assert await regs.read("SB_MAINT_ERROR") == regs.address("SB_MAINT_ERROR_NOT_CONFIGURED")
        assert await regs.read("SB_IRQ_STATUS") == regs.address("SB_CLASS_MAINT") and int(dut.irq_o.value) == 1
        await regs.write("SB_MAINT_ERROR", regs.address("SB_MAINT_ERROR_NOT_CONFIGURED"))
        await regs.write("SB_IRQ_STATUS", regs.address("SB_CLASS_MAINT"))
        assert await regs.read("SB_MAINT_ERROR") == 0 and int(dut.irq_o.value) == 0
    assert not env.fill_log and not env.writeback_log

    # The queue moves on to a configured cache
    write = env.write("srqc", 0, 9, random_entry(rng, "srqc"), full_mask("srqc"))
    await env.wait_done([write], 2000)
    await run(env, maint, await maint.invalidate("srqc", 9))
    assert len(writebacks_of(env, "srqc", 9)) == 1
    await env.final_check()


@cocotb.test()
async def test_completion_status_and_irq(dut):
    """Every completion sets MAINT in IRQ_STATUS, irq_o follows IRQ_ENABLE, and a write of one clears it."""
    env, maint, rng = await start(dut, "test_completion_status_and_irq", 708)
    regs = env.registers
    bit = regs.address("SB_CLASS_MAINT")
    assert await regs.read("SB_IRQ_STATUS") == 0 and int(dut.irq_o.value) == 0

    # Disabled: the status bit is set, irq_o stays low
    await run(env, maint, await maint.invalidate("cqc", 3))
    assert await regs.read("SB_IRQ_STATUS") == bit and int(dut.irq_o.value) == 0
    status = await maint.status()
    assert status["done"] == 1 and status["last"] == regs.address("SB_MAINT_LAST_OK")

    # Enabled: irq_o rises with the pending bit and falls with its clear
    await regs.write("SB_IRQ_ENABLE", bit)
    await env.cycles(2)
    assert int(dut.irq_o.value) == 1
    await regs.write("SB_IRQ_STATUS", bit)
    await env.cycles(2)
    assert await regs.read("SB_IRQ_STATUS") == 0 and int(dut.irq_o.value) == 0

    # A command that writes back: irq_o low until the completion, which comes after the B
    cache, cfg = "qpc", CONFIGS["qpc"]
    env.core.set_fixed_latency(300)
    write = env.write(cache, 0, 77, random_entry(rng, cache), full_mask(cache))
    await env.wait_done([write], 2000)
    hold = env.core.hold_writes(env.line_matcher(cache, 77))
    command = await maint.invalidate(cache, 77)
    await env.wait_for(lambda: writebacks_of(env, cache, 77) or (cache, 77) in env.axi.writes_by_line, 1000,
                       "the write-back")
    await env.cycles(100)
    assert int(dut.irq_o.value) == 0 and not (await maint.completed(command))[0], "completed before its B"
    env.core.release(hold)
    await run(env, maint, command)
    assert int(dut.irq_o.value) == 1 and await regs.read("SB_IRQ_STATUS") == bit
    b_cycle = writebacks_of(env, cache, 77)[-1].last_cycle
    assert command.done_cycle > b_cycle
    await regs.write("SB_IRQ_STATUS", bit)
    await regs.write("SB_IRQ_ENABLE", 0)
    assert await regs.read("SB_MAINT_ERROR") == 0
    await env.final_check()


@cocotb.test()
async def test_invalidate_meets_pending_fill(dut):
    """An invalidate meets a pending fill: the waiters are served, the line is not installed, a dirty one is written back."""
    env, maint, rng = await start(dut, "test_invalidate_meets_pending_fill", 709)
    env.core.set_fixed_latency(300)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        for variant, set_index in (("clean", 60), ("dirty", 61)):
            line = cfg.line_from(set_index, 3)
            index = first_index(cache, line)
            chain = [env.read(cache, 0, index)]
            await env.wait_for(lambda: (cache, line) in env.axi.reads_by_line, 200, "the fill to start")
            for client in range(1, 4):
                if variant == "dirty" and client != 2:
                    chain.append(env.write(cache, client, index + client % cfg.entries_per_line,
                                           random_entry(rng, cache), random_mask(rng, cache)))
                else:
                    chain.append(env.read(cache, client, index))
            await env.cycles(10)
            command = await maint.invalidate(cache, index)
            coverage.maint_case_event(f"pending fill, {variant} chain")
            assert (cache, line) in env.axi.reads_by_line, "the fill returned before the invalidate was queued"
            await env.wait_done(chain, 1000, f"{cache} chain met by the invalidate")
            await run(env, maint, command)
            assert all(p.status == ST_OK for p in chain)
            expected = 1 if variant == "dirty" else 0
            assert len(writebacks_of(env, cache, line)) == expected, f"{cache} {variant}: " \
                f"{len(writebacks_of(env, cache, line))} write-backs"
            assert host_line(env, cache, line) == env.model[cache].lines[line].value
            later = env.read(cache, 5, index)
            await env.wait_done([later], 1000)
            assert len(fills_of(env, cache, line)) == 2, f"{cache} {variant}: the line was installed"
    await env.final_check()


@cocotb.test()
async def test_requests_after_invalidate(dut):
    """Requests granted after an invalidate of a dirty chain fetch only after the chain's write-back has its B."""
    env, maint, rng = await start(dut, "test_requests_after_invalidate", 710)
    env.core.set_fixed_latency(250)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        line = cfg.line_from(70, 2)
        index = first_index(cache, line)
        await env.warm(cache, [first_index(cache, line - 1)], client=5)
        hold = env.core.hold_writes(env.line_matcher(cache, line))
        chain = [env.read(cache, 0, index), env.write(cache, 1, index, random_entry(rng, cache), full_mask(cache))]
        await env.wait_for(lambda: (cache, line) in env.axi.reads_by_line, 200, "the fill to start")
        command, dropped = await invalidate_with_probe(env, maint, cache, line)
        await env.cycles(10)
        assert (cache, line) in env.axi.reads_by_line, f"{cache}: the fill ended before the invalidate was granted " \
            f"(written in cycles {command.started} to {command.written}, line before seen dropped in cycle {dropped}, " \
            f"fills {[(r.first_cycle, r.last_cycle) for r in fills_of(env, cache, line)]})"
        after = [env.read(cache, 2, index),
                 env.write(cache, 3, index + cfg.entries_per_line - 1, random_entry(rng, cache),
                           random_mask(rng, cache)),
                 env.read(cache, 4, index + cfg.entries_per_line - 1)]
        await env.wait_done(chain, 1000)
        await env.wait_for(lambda: (cache, line) in env.axi.writes_by_line, 500, "the chain's write-back")
        coverage.maint_case_event("write-back awaiting B")
        await env.cycles(300)
        assert len(fills_of(env, cache, line)) == 1 and (cache, line) not in env.axi.reads_by_line, \
            f"{cache}: the new chain fetched while the old chain's write-back awaited B"
        answered = [(p.grant, p.rsp_cycle) for p in after if p.done]
        assert not answered, f"{cache}: requests granted in cycles {[a[0] for a in answered]}, after the " \
            f"invalidate of the line before was seen in cycle {dropped}, were answered in cycles " \
            f"{[a[1] for a in answered]} before the old chain's write-back returned (fill ended in cycle " \
            f"{fills_of(env, cache, line)[0].last_cycle})"
        assert not (await maint.completed(command))[0]
        env.core.release(hold)
        await env.wait_done(after, 1500)
        await run(env, maint, command)
        assert all(p.status == ST_OK for p in chain + after)
        b_cycle = writebacks_of(env, cache, line)[0].last_cycle
        assert fills_of(env, cache, line)[1].first_cycle > b_cycle
    await env.final_check()


@cocotb.test()
async def test_invalidate_five_deep_chain(dut):
    """An invalidate meets a five-deep chain of reads and writes from five clients; a sixth client reads after it."""
    env, maint, rng = await start(dut, "test_invalidate_five_deep_chain", 711)
    env.core.set_fixed_latency(300)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        for number in range(2):
            line = cfg.line_from(80 + 2 * number, 4)
            index = first_index(cache, line)
            await env.warm(cache, [first_index(cache, line - 1)], client=5)
            chain = []
            for client in range(5):
                entry = index + rng.randrange(cfg.entries_per_line)
                if client % 2:
                    chain.append(env.write(cache, client, entry, random_entry(rng, cache), random_mask(rng, cache)))
                else:
                    chain.append(env.read(cache, client, entry))
                await env.cycles(3)
            await env.wait_for(lambda: (cache, line) in env.axi.reads_by_line, 200, "the fill to start")
            command, dropped = await invalidate_with_probe(env, maint, cache, line, client=5)
            await env.cycles(10)
            assert (cache, line) in env.axi.reads_by_line, f"{cache}: the fill ended before the invalidate"
            after = [env.read(cache, 5, index + rng.randrange(cfg.entries_per_line)),
                     env.write(cache, 0, index, random_entry(rng, cache), random_mask(rng, cache))]
            if number:
                after.append(env.read(cache, 2, index))
            await env.wait_done(chain + after, 3000, f"{cache} five-deep chain and the requests after it")
            await run(env, maint, command)
            assert all(p.status == ST_OK for p in chain + after)
            fills = fills_of(env, cache, line)
            assert len(fills) == 2, f"{cache}: {len(fills)} fills; the line before was seen dropped in cycle " \
                f"{dropped}, requests granted in {[p.grant for p in chain + after]}, fill from " \
                f"{fills[0].first_cycle} to {fills[0].last_cycle}, write-backs ending " \
                f"{[w.last_cycle for w in writebacks_of(env, cache, line)]}"
            assert len(writebacks_of(env, cache, line)) == 1, "the chain's writes were not written back"
            assert fills[1].first_cycle > writebacks_of(env, cache, line)[0].last_cycle
    await env.final_check()


@cocotb.test()
async def test_writeback_all_then_evict(dut):
    """Write back all sends X=1, a client writes X=2 before the B, misses evict X: the host ends with X=2."""
    env, maint, rng = await start(dut, "test_writeback_all_then_evict", 712)
    env.core.set_fixed_latency(150)
    env.core.write_order = "newest"
    for cache in ("qpc", "cqc", "mtt"):
        cfg = CONFIGS[cache]
        set_index = 90
        x = cfg.line_from(set_index, 1)
        await fill_set_dirty(env, cache, set_index, [1, 2, 3, 4])
        command = await maint.writeback_all(cache)
        await env.wait_for(lambda: (cache, x) in env.axi.writes_by_line, 2000, "X's write-back")
        first_aw = env.axi.writes_by_line[(cache, x)].first_cycle
        match = env.line_matcher(cache, x)
        hold = env.core.hold_writes(lambda write: match(write) and write.accepted <= first_aw + 2)
        coverage.maint_case_event("write-back awaiting B")
        second = env.write(cache, 1, first_index(cache, x), random_entry(rng, cache), full_mask(cache))
        await env.wait_done([second], 200)
        misses = [env.read(cache, 2 + k % 4, first_index(cache, cfg.line_from(set_index, 10 + k)))
                  for k in range(5)]
        await env.cycles(400)
        assert len(writebacks_of(env, cache, x)) == 0 and (cache, x) in env.axi.writes_by_line
        env.core.release(hold)
        await env.wait_done(misses, 3000)
        await run(env, maint, command)
        evict = [env.read(cache, 5, first_index(cache, cfg.line_from(set_index, 20 + k))) for k in range(4)]
        await env.wait_done(evict, 3000)
        await env.wait_for(lambda: not env.core.writes_in_flight(), 2000, "the last write-back")
        assert host_line(env, cache, x) == env.model[cache].lines[x].value, f"{cache}: X=2 was lost on the host"
        assert len(writebacks_of(env, cache, x)) == 2
    await env.final_check()


@cocotb.test()
async def test_invalidate_poisoned_slot(dut):
    """Every write-back slot poisoned and the retry queue full of misses with dirty victims; invalidates free them."""
    env, maint, rng = await start(dut, "test_invalidate_poisoned_slot", 713, watchdog=6000)
    env.core.set_fixed_latency(200)
    cache, cfg = "cqc", CONFIGS["cqc"]

    # Poison every slot: lines 0 to 15 are written, then evicted with a failing write-back
    poisoned = [cfg.line_from(s, 0) for s in range(cfg.wb_slots)]
    for line in poisoned:
        env.core.inject("write", AXI_SLVERR, env.line_matcher(cache, line))
        write = env.write(cache, 0, line, random_entry(rng, cache), full_mask(cache))
        await env.wait_done([write], 2000)
        reads = [env.read(cache, 1, cfg.line_from(cfg.set_of_line(line), k)) for k in range(1, 5)]
        await env.wait_done(reads, 3000)
    await env.wait_for(lambda: not env.core.writes_in_flight(), 2000, "the failed B responses")
    assert sum(1 for w in env.writeback_log if w.cache == cache and w.error) == cfg.wb_slots

    # A flush walks the ways, so the slots of evicted lines survive it
    await run(env, maint, await maint.flush_all(cache))
    still = [env.read(cache, 4, line, expect_fixed=True) for line in poisoned[:4]]
    await env.wait_done(still, 100)
    assert all(p.status == ST_POISONED for p in still), f"after a flush: {[p.status for p in still]}"

    # Sets full of dirty lines, then misses that need a slot for their dirty victim
    dirty_sets = list(range(100, 124))
    fills = [env.write(cache, n % NUM_CLIENTS, cfg.line_from(set_index, tag), random_entry(rng, cache),
                       full_mask(cache), not_before=env.cycle + n)
             for n, (set_index, tag) in enumerate((s, t) for s in dirty_sets for t in range(1, 5))]
    await env.wait_done(fills, 6000, "the dirty sets")
    start_cycle = env.cycle + 2
    misses = [env.read(cache, n % NUM_CLIENTS, cfg.line_from(dirty_sets[n], 7), not_before=start_cycle + n)
              for n in range(len(dirty_sets))]
    await env.cycles(800)
    stuck = sum(1 for p in misses if not p.done)
    assert stuck == len(misses), f"{len(misses) - stuck} misses with dirty victims completed with every slot poisoned"
    coverage.maint_case_event("poisoned slot")

    # The driver frees the slots: one index at a time, then the rest as a range
    commands = [await maint.invalidate(cache, line) for line in poisoned[:3]]
    await env.wait_for(lambda: any(p.done for p in misses), 3000, "a miss after the first invalidates")
    commands.append(await maint.invalidate(cache, poisoned[3], poisoned[-1]))
    for command in commands:
        await maint.wait(command)
    status = await maint.status()
    assert await env.registers.read("SB_MAINT_ERROR") == 0 and status["last"] == ST_OK, \
        f"MAINT_STATUS {status['raw']:#010x} after the invalidates of poisoned slots"
    await env.wait_done(misses, 6000, "the misses after the slots were freed")
    assert all(p.status == ST_OK for p in misses)

    # The dropped lines come from the host again, without the lost writes
    again = [env.read(cache, 3, line) for line in poisoned]
    await env.wait_done(again, 3000)
    assert all(p.status == ST_OK for p in again)
    await env.final_check()


@cocotb.test()
async def test_command_writeback_failure(dut):
    """A command's write-back fails: HOST_ERR, the line stays poisoned, and a second invalidate drops it."""
    env, maint, rng = await start(dut, "test_command_writeback_failure", 714)
    env.core.set_fixed_latency(150)
    regs = env.registers
    for cache, op in (("cqc", OP_INVALIDATE), ("qpc", OP_WRITEBACK), ("mtt", OP_FLUSH)):
        cfg = CONFIGS[cache]
        line = cfg.line_from(150, 2)
        host = host_line(env, cache, line)
        write = env.write(cache, 0, first_index(cache, line), random_entry(rng, cache), full_mask(cache))
        await env.wait_done([write], 2000)
        env.core.inject("write", AXI_SLVERR, env.line_matcher(cache, line))
        command = await maint.issue(cache, op, first_index(cache, line))
        await run(env, maint, command, expected=ST_HOST_ERR)
        assert await regs.read("SB_MAINT_ERROR") & regs.address("SB_MAINT_ERROR_HOST_ERR")
        await regs.write("SB_MAINT_ERROR", regs.address("SB_MAINT_ERROR_HOST_ERR"))
        await env.cycles(2)
        poisoned = [env.read(cache, 1, first_index(cache, line), expect_fixed=True),
                    env.write(cache, 2, first_index(cache, line), random_entry(rng, cache), full_mask(cache),
                              expect_fixed=True)]
        await env.wait_done(poisoned, 100)
        assert [p.status for p in poisoned] == [ST_POISONED] * 2
        await run(env, maint, await maint.invalidate(cache, first_index(cache, line)))
        assert len(writebacks_of(env, cache, line)) == 1
        dropped = env.read(cache, 3, first_index(cache, line))
        await env.wait_done([dropped], 1000)
        assert dropped.status == ST_OK
        assert host_line(env, cache, line) == host, "the failed write reached the host"
    await env.final_check()


@cocotb.test()
async def test_flush_with_requests_in_flight(dut):
    """Flush all queued while clean and dirty chains wait on their fills and clients keep reading resident lines."""
    env, maint, rng = await start(dut, "test_flush_with_requests_in_flight", 715, watchdog=8000)
    env.core.set_fixed_latency(300)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        dirty = [cfg.line_from(160 + n, 1) for n in range(4)]
        clean = [cfg.line_from(165 + n, 1) for n in range(4)]
        writes = [env.write(cache, n % NUM_CLIENTS, first_index(cache, line), random_entry(rng, cache),
                            random_mask(rng, cache)) for n, line in enumerate(dirty)]
        await env.wait_done(writes, 2000)
        await env.warm(cache, [first_index(cache, line) for line in clean])

        # Two chains wait on their fills when the flush is queued, one clean and one that writes its line
        clean_chain_line, dirty_chain_line = cfg.line_from(170, 2), cfg.line_from(171, 2)
        clean_chain = [env.read(cache, client, first_index(cache, clean_chain_line)) for client in range(3)]
        dirty_chain = [env.read(cache, 3, first_index(cache, dirty_chain_line))]
        dirty_chain += [env.write(cache, client, last_index(cache, dirty_chain_line), random_entry(rng, cache),
                                  random_mask(rng, cache, 0), not_before=env.cycle + 2 * client)
                        for client in (4, 5)]
        await env.wait_for(lambda: all((cache, line) in env.axi.reads_by_line
                                       for line in (clean_chain_line, dirty_chain_line)), 200, "both fills to start")
        await env.cycles(10)
        command = await maint.flush_all(cache)
        assert all((cache, line) in env.axi.reads_by_line for line in (clean_chain_line, dirty_chain_line)), \
            f"{cache}: a fill ended before the flush was queued"
        assert not any(p.done for p in clean_chain + dirty_chain)

        # Clients go on reading two of the lines while the flush runs, so those may be fetched again
        during = [env.read(cache, n % NUM_CLIENTS, first_index(cache, clean[n % 2]), not_before=env.cycle + 7 * n)
                  for n in range(12)]
        await env.wait_done(clean_chain + dirty_chain + during, 3000, f"{cache} requests around the flush")
        await run(env, maint, command)
        assert all(p.status == ST_OK for p in clean_chain + dirty_chain + during)

        # The flush waited for both fills and for its write-backs' B responses
        fill_ends = [fills_of(env, cache, line)[0].last_cycle for line in (clean_chain_line, dirty_chain_line)]
        assert command.done_cycle > max(fill_ends), f"{cache}: flush complete in cycle {command.done_cycle}, " \
            f"fills ended in cycles {fill_ends}"
        assert not writebacks_of(env, cache, clean_chain_line), f"{cache}: the clean chain's line was written back"
        for line in dirty + [dirty_chain_line]:
            backs = writebacks_of(env, cache, line)
            assert len(backs) == 1, f"{cache} line {line:#x}: written back {len(backs)} times"
            assert command.done_cycle > backs[0].last_cycle
        problems = maint.host_problems(command)
        assert not problems, problems[0]

        # Nothing else survives the flush
        lines = dirty + clean[2:] + [clean_chain_line, dirty_chain_line]
        before = {line: len(fills_of(env, cache, line)) for line in lines}
        again = [env.read(cache, 1, first_index(cache, line)) for line in lines]
        await env.wait_done(again, 3000)
        assert all(len(fills_of(env, cache, line)) == before[line] + 1 for line in lines), \
            f"{cache}: a line survived the flush"
    await env.final_check()


@cocotb.test()
async def test_force_unlock_unconfigured_cache(dut):
    """A forced unlock while the QPC table size is zero completes NOT_CONFIGURED and leaves a held lock alone."""
    sizes = dict(default_sizes(), qpc=0)
    env, maint, rng = await start(dut, "test_force_unlock_unconfigured_cache", 716, sizes=sizes)
    env.core.set_fixed_latency(150)
    regs = env.registers
    await regs.write("SB_IRQ_ENABLE", regs.address("SB_CLASS_MAINT"))

    async def force_not_configured(qpn):
        command = await maint.force_unlock(qpn)
        await run(env, maint, command, limit=200, expected=NOT_CONFIGURED)
        assert command.done_cycle - command.written < 60
        status = await maint.status()
        assert status["last"] == regs.address("SB_MAINT_LAST_NOT_CONFIGURED") and not status["busy"]
        assert await regs.read("SB_MAINT_ERROR") == regs.address("SB_MAINT_ERROR_NOT_CONFIGURED")
        assert await regs.read("SB_IRQ_STATUS") == regs.address("SB_CLASS_MAINT") and int(dut.irq_o.value) == 1
        await regs.write("SB_MAINT_ERROR", regs.address("SB_MAINT_ERROR_NOT_CONFIGURED"))
        await regs.write("SB_IRQ_STATUS", regs.address("SB_CLASS_MAINT"))
        assert await regs.read("SB_MAINT_ERROR") == 0 and int(dut.irq_o.value) == 0

    # Never configured
    await force_not_configured(5)
    await force_not_configured(0xFF_FFFF)
    assert not env.fill_log and not env.writeback_log

    # Configured, locked, then the size set to zero with no request in flight: the command is not run
    base, size = env.model["qpc"].table_base, 1 << 12
    await regs.set_table("qpc", base, size)
    env.model["qpc"].configure(base, size)
    target = CONFIGS["qpc"].line_from(50, 1)
    lock = env.read_lock(0, target)
    await env.wait_done([lock], 1000)
    assert lock.status == ST_OK
    await env.drain(1000)
    await regs.write_at(regs.table("qpc", 2), 0)
    env.model["qpc"].configure(base, 0)
    await force_not_configured(target)
    await regs.write_at(regs.table("qpc", 2), size)
    env.model["qpc"].configure(base, size)

    waiter = env.read("qpc", 1, target)
    await env.cycles(100)
    assert not waiter.done, "another client's read was answered, so the lock was released"
    unlock = env.write_unlock(0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
    await env.wait_done([unlock, waiter], 300)
    assert unlock.status == ST_OK and unlock.latency == 5, f"the owner's unlock got {unlock.status}"
    assert waiter.status == ST_OK
    await env.final_check()


@cocotb.test()
async def test_force_unlock_every_pid_waiting(dut):
    """Every QPC PID and retry slot held by requests behind a lock: the forced unlock still gets through."""
    env, maint, rng = await start(dut, "test_force_unlock_every_pid_waiting", 717, watchdog=6000)
    env.core.set_fixed_latency(600)
    target = CONFIGS["qpc"].line_from(44, 3)
    _, waiting = await lock_with_every_pid_waiting(env, rng, target)

    command = await maint.force_unlock(target)
    coverage.maint_case_event("forced unlock with waiters")
    await env.wait_done(waiting, 6000, "the requests behind the forced unlock")
    await run(env, maint, command)
    assert all(p.status == ST_OK for p in waiting)
    stale = env.write_unlock(0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
    await env.wait_done([stale], 100)
    assert stale.status == ST_LOCK_ERR and stale.latency == 5
    assert len(fills_of(env, "qpc", target)) == 1
    await env.final_check()


@cocotb.test()
async def test_force_unlock_read_lock_on_fill(dut):
    """A forced unlock while the read-lock still waits on its fill does nothing; the read-lock takes the lock later."""
    env, maint, rng = await start(dut, "test_force_unlock_read_lock_on_fill", 718)
    env.core.set_fixed_latency(400)
    target = CONFIGS["qpc"].line_from(46, 2)
    lock = env.read_lock(0, target)
    await env.wait_for(lambda: ("qpc", target) in env.axi.reads_by_line, 200, "the read-lock's fill")
    await env.cycles(10)

    # Resolved ahead of the chain, so it completes while the fill is out
    command = await maint.force_unlock(target)
    await run(env, maint, command, limit=300)
    assert not lock.done and ("qpc", target) in env.axi.reads_by_line, \
        f"the forced unlock completed in cycle {command.done_cycle}, after the fill it should not wait for"

    waiter = env.read("qpc", 1, target)
    await env.wait_done([lock], 1000)
    assert lock.status == ST_OK, "the read-lock waiting in the chain did not take the lock"
    await env.cycles(60)
    assert not waiter.done, "another client's read was answered while the read-lock's client held the line"
    unlock = env.write_unlock(0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
    await env.wait_done([unlock, waiter], 300)
    assert unlock.status == ST_OK and unlock.latency == 5 and waiter.status == ST_OK
    await env.final_check()


@cocotb.test()
async def test_flush_locked_line(dut):
    """Flush all waits on a locked QPC line until its unlock; after a forced unlock it runs through."""
    env, maint, rng = await start(dut, "test_flush_locked_line", 719, watchdog=8000)
    env.core.set_fixed_latency(150)
    cfg = CONFIGS["qpc"]
    for variant, set_index in (("unlocked by its owner", 52), ("forced unlock first", 53)):
        target = cfg.line_from(set_index, 1)
        lock = env.read_lock(0, target)
        await env.wait_done([lock], 1000)
        assert lock.status == ST_OK
        owner = env.write("qpc", 0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc", 0))
        await env.wait_done([owner], 100)
        if variant == "forced unlock first":
            await run(env, maint, await maint.force_unlock(target))
        command = await maint.flush_all("qpc")
        coverage.maint_case_event("locked line")

        if variant == "unlocked by its owner":
            # A flush of every QPC way takes about 2,100 cycles, so 3,000 leave it waiting on the lock alone
            await env.cycles(3000)
            done, status = await maint.completed(command)
            assert not done, f"the flush completed while the line was locked (MAINT_STATUS {status['raw']:#010x})"
            assert not writebacks_of(env, "qpc", target), "the locked line was written back while locked"
            unlock = env.write_unlock(0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
            await env.wait_done([unlock], 100)
            assert unlock.status == ST_OK
        await run(env, maint, command)
        backs = writebacks_of(env, "qpc", target)
        assert len(backs) == 1, f"{variant}: the line was written back {len(backs)} times"
        assert host_line(env, "qpc", target) == env.model["qpc"].lines[target].value
        problems = maint.host_problems(command)
        assert not problems, problems[0]
        if variant == "forced unlock first":
            stale = env.write_unlock(0, target, random_entry(rng, "qpc"))
            await env.wait_done([stale], 100)
            assert stale.status == ST_LOCK_ERR
        later = env.read("qpc", 2, target)
        await env.wait_done([later], 1000)
        assert len(fills_of(env, "qpc", target)) == 2, f"{variant}: the line survived the flush"
    await env.final_check()


@cocotb.test()
async def test_writeback_all_skips_pending_fill(dut):
    """Write back all completes without waiting for a fill-pending line, whose chain then installs it dirty."""
    env, maint, rng = await start(dut, "test_writeback_all_skips_pending_fill", 720, watchdog=8000)
    env.core.set_fixed_latency(150)
    cache, cfg = "srqc", CONFIGS["srqc"]
    line = cfg.line_from(50, 2)
    others = [cfg.line_from(60 + n, 1) for n in range(3)]
    writes = [env.write(cache, n, first_index(cache, other), random_entry(rng, cache), full_mask(cache))
              for n, other in enumerate(others)]
    await env.wait_done(writes, 1000)

    env.core.delay_reads(env.line_matcher(cache, line), 3000)
    chain = [env.read(cache, 0, first_index(cache, line)),
             env.write(cache, 1, first_index(cache, line), random_entry(rng, cache), random_mask(rng, cache, 0)),
             env.write(cache, 2, first_index(cache, line), random_entry(rng, cache), random_mask(rng, cache, 0))]
    await env.wait_for(lambda: (cache, line) in env.axi.reads_by_line, 200, "the fill to start")
    await env.cycles(10)
    command = await maint.writeback_all(cache)
    await run(env, maint, command, limit=2500)
    assert (cache, line) in env.axi.reads_by_line and not any(p.done for p in chain), \
        f"write back all completed in cycle {command.done_cycle}, after the fill it should skip"
    assert not writebacks_of(env, cache, line)
    assert all(len(writebacks_of(env, cache, other)) == 1 for other in others)

    # The chain installs the line dirty: it hits, and the next write back all sends it
    await env.wait_done(chain, 4000)
    hit = env.read(cache, 3, first_index(cache, line), expect_fixed=True)
    await env.wait_done([hit], 100)
    assert len(fills_of(env, cache, line)) == 1
    await run(env, maint, await maint.writeback_all(cache))
    assert len(writebacks_of(env, cache, line)) == 1
    assert host_line(env, cache, line) == env.model[cache].lines[line].value
    await env.final_check()


@cocotb.test()
async def test_commands_in_queue_order(dut):
    """A queued range keeps the FIRST and LAST it was written with and runs only after the flush ahead of it."""
    env, maint, rng = await start(dut, "test_commands_in_queue_order", 721, watchdog=8000)
    env.core.set_fixed_latency(300)
    regs = env.registers
    mpt = [CONFIGS["mpt"].line_from(300 + n, 1) for n in range(30)]
    writes = [env.write("mpt", n % NUM_CLIENTS, line, random_entry(rng, "mpt"), full_mask("mpt"))
              for n, line in enumerate(mpt)]
    cfg = CONFIGS["cqc"]
    kept = [cfg.line_from(20 + n, 1) for n in range(4)]
    dropped = [cfg.line_from(40 + n, 1) for n in range(4)]
    writes += [env.write("cqc", n % NUM_CLIENTS, line, random_entry(rng, "cqc"), full_mask("cqc"))
               for n, line in enumerate(kept + dropped)]
    await env.wait_done(writes, 3000)

    flush = await maint.flush_all("mpt")
    invalidate = await maint.invalidate("cqc", dropped[0], dropped[-1])
    await regs.write("SB_MAINT_FIRST", kept[0])
    await regs.write("SB_MAINT_LAST", kept[-1])
    status = await maint.status()
    assert status["count"] == 2, f"MAINT_STATUS {status['raw']:#010x} with the flush running and one queued"
    await maint.wait(flush)
    await maint.wait(invalidate)
    status = await maint.status()
    assert status["done"] == 2 and status["last"] == regs.address("SB_MAINT_LAST_OK")
    assert await regs.read("SB_MAINT_ERROR") == 0
    assert await regs.read("SB_MAINT_FIRST") == kept[0] and await regs.read("SB_MAINT_LAST") == kept[-1]

    flush_end = max(w.last_cycle for line in mpt for w in writebacks_of(env, "mpt", line))
    for line in dropped:
        backs = writebacks_of(env, "cqc", line)
        assert len(backs) == 1, f"cqc line {line:#x}: written back {len(backs)} times"
        assert backs[0].first_cycle > flush_end, f"cqc line {line:#x} written back from cycle " \
            f"{backs[0].first_cycle}, before the flush ahead of it had its last B in cycle {flush_end}"
    assert not any(writebacks_of(env, "cqc", line) for line in kept), "the range took the later FIRST and LAST"
    hits = [env.read("cqc", 1, line, expect_fixed=True) for line in kept]
    misses = [env.read("cqc", 2, line) for line in dropped]
    await env.wait_done(hits + misses, 2000)
    assert all(len(fills_of(env, "cqc", line)) == 2 for line in dropped)
    await env.final_check()


@cocotb.test()
async def test_flush_all_slots_poisoned(dut):
    """SRQC flush all with more dirty lines than write-back slots, and every B answered SLVERR.

    The flush writes back and drops sixteen lines, whose failed B responses poison every slot. It must leave
    the other four dirty lines cached with their data and complete with HOST_ERR. Reads of the sixteen are
    answered ST_POISONED, and an invalidate of one of them then completes and frees its slot.
    """
    env, maint, rng = await start(dut, "test_flush_all_slots_poisoned", 731, watchdog=3000)
    env.core.set_fixed_latency(60)
    cache, cfg = "srqc", CONFIGS["srqc"]

    # Twenty dirty lines, more than the sixteen slots
    lines = [cfg.line_from(s, 1) for s in range(cfg.wb_slots + 4)]
    writes = [env.write(cache, n % NUM_CLIENTS, first_index(cache, line), random_entry(rng, cache),
                        full_mask(cache), not_before=env.cycle + n) for n, line in enumerate(lines)]
    await env.wait_done(writes, 2000, "the dirty lines")
    assert all(p.status == ST_OK for p in writes)

    # Every SRQC write-back fails
    failing = env.core.inject("write", AXI_SLVERR, lambda burst: burst.axi_id >> 7 == cfg.ctx, count=1 << 20)
    flush = await maint.flush_all(cache)
    await run(env, maint, flush, limit=3000, expected=ST_HOST_ERR)
    failed = [w.line for w in env.writeback_log if w.cache == cache and w.error]
    assert len(failed) == cfg.wb_slots, f"{len(failed)} write-backs failed, expected one per slot"
    failing.count = 0

    # The lines written back are poisoned, the others still cached with their data
    kept = [line for line in lines if line not in failed]
    poisoned = [env.read(cache, n % NUM_CLIENTS, first_index(cache, line), not_before=env.cycle + 2 + n)
                for n, line in enumerate(failed)]
    hits = [env.read(cache, n % NUM_CLIENTS, first_index(cache, line), expect_fixed=True,
                     not_before=env.cycle + 40 + n) for n, line in enumerate(kept)]
    await env.wait_done(poisoned + hits, 1000, "the reads of the flushed lines")
    wrong = [(hex(line), p.status) for line, p in zip(failed, poisoned) if p.status != ST_POISONED]
    assert not wrong, f"lines whose write-back failed answered {wrong}, expected ST_POISONED"
    assert all(p.status == ST_OK and p.latency == 5 for p in hits), \
        f"lines the flush could not write back: {[(p.status, p.latency) for p in hits]}, expected hits"

    # The driver frees one slot, and a dirty victim is then written back through it
    await run(env, maint, await maint.invalidate(cache, first_index(cache, failed[0])), limit=1000)
    victim_set = 100
    victim = cfg.line_from(victim_set, 1)
    dirty = env.write(cache, 0, first_index(cache, victim), random_entry(rng, cache), full_mask(cache))
    await env.wait_done([dirty], 1000, "a dirty line in a fresh set")
    evicting = [env.read(cache, 1, first_index(cache, cfg.line_from(victim_set, tag))) for tag in range(2, 6)]
    await env.wait_done(evicting, 2000, "the misses that evict the dirty line through the freed slot")
    assert any(not w.error for w in writebacks_of(env, cache, victim)), \
        "the dirty victim was not written back through the freed slot"

    # Free the other slots and write the kept lines back, so that the final check can evict
    await run(env, maint, await maint.invalidate(cache, first_index(cache, lines[0]),
                                                 last_index(cache, lines[-1])), limit=2000)
    await env.final_check()


@cocotb.test()
async def test_range_every_slot_poisoned(dut):
    """An invalidate range whose first write-back takes and poisons the last free slot of CQC.

    The two dirty lines after it find every slot poisoned, so they stay cached with their data, nothing of them
    reaches the host and the range completes with HOST_ERR. Once the driver has freed the slots, the same range
    writes them back.
    """
    env, maint, rng = await start(dut, "test_range_every_slot_poisoned", 733, watchdog=6000)
    env.core.set_fixed_latency(120)
    cache, cfg = "cqc", CONFIGS["cqc"]

    # Every slot but one poisoned by evictions whose write-backs fail
    poisoned = [cfg.line_from(s, 0) for s in range(cfg.wb_slots - 1)]
    for line in poisoned:
        env.core.inject("write", AXI_SLVERR, env.line_matcher(cache, line))
        write = env.write(cache, 0, line, random_entry(rng, cache), full_mask(cache))
        await env.wait_done([write], 2000)
        reads = [env.read(cache, 1, cfg.line_from(cfg.set_of_line(line), k)) for k in range(1, 5)]
        await env.wait_done(reads, 3000)
    await env.wait_for(lambda: not env.core.writes_in_flight(), 2000, "the failed B responses")

    # Three dirty lines in consecutive sets, the first of which fails its write-back too
    lines = [cfg.line_from(s, 1) for s in (60, 61, 62)]
    writes = [env.write(cache, n, first_index(cache, line), random_entry(rng, cache), full_mask(cache))
              for n, line in enumerate(lines)]
    await env.wait_done(writes, 2000, "the dirty lines")
    env.core.inject("write", AXI_SLVERR, env.line_matcher(cache, lines[0]))
    command = await maint.invalidate(cache, first_index(cache, lines[0]), last_index(cache, lines[-1]))
    await run(env, maint, command, limit=3000, expected=ST_HOST_ERR)
    assert [bool(w.error) for w in writebacks_of(env, cache, lines[0])] == [True]
    assert not writebacks_of(env, cache, lines[1]) and not writebacks_of(env, cache, lines[2]), \
        "a line was written back with every slot poisoned"

    # The kept lines still hit with their latest data, the failed one is poisoned
    kept = [env.read(cache, 2 + n, first_index(cache, line), expect_fixed=True) for n, line in enumerate(lines[1:])]
    lost = env.read(cache, 4, first_index(cache, lines[0]), expect_fixed=True)
    await env.wait_done(kept + [lost], 100)
    assert [p.status for p in kept] == [ST_OK, ST_OK] and lost.status == ST_POISONED
    assert all(len(fills_of(env, cache, line)) == 1 for line in lines[1:]), "a kept line was fetched again"

    # The driver frees the slots and runs the range again
    await run(env, maint, await maint.invalidate(cache, first_index(cache, poisoned[0]),
                                                 last_index(cache, poisoned[-1])))
    await run(env, maint, await maint.invalidate(cache, first_index(cache, lines[0])))
    await run(env, maint, await maint.invalidate(cache, first_index(cache, lines[1]),
                                                 last_index(cache, lines[2])))
    for line in lines[1:]:
        assert [bool(w.error) for w in writebacks_of(env, cache, line)] == [False]
        assert host_line(env, cache, line) == env.model[cache].lines[line].value
    await env.final_check()



@cocotb.test()
async def test_range_parked_miss_slots_poisoned(dut):
    """An invalidate range meets a parked miss that waits for a write-back slot, and the last free slot is
    poisoned while the range runs.

    SRQC: 15 slots poisoned by a flush, the 16th busy with an eviction whose B is held. A read of line L parks
    on a set of four fill-pending writes, and once they install dirty it waits for a slot for its victim. The
    range from the evicted line to L meets dirty lines and L's parked miss. When the held B fails every slot is
    poisoned, so the range must leave those lines and complete with HOST_ERR, and once the driver has freed the
    slots the parked read is answered.
    """
    env, maint, rng = await start(dut, "test_range_parked_miss_slots_poisoned", 734,
                                  watchdog=4000)
    env.core.set_fixed_latency(60)
    cache, cfg = "srqc", CONFIGS["srqc"]

    # Fifteen slots poisoned by a flush whose write-backs all fail
    flushed = [cfg.line_from(s, 1) for s in range(cfg.wb_slots - 1)]
    writes = [env.write(cache, n % NUM_CLIENTS, first_index(cache, line), random_entry(rng, cache),
                        full_mask(cache), not_before=env.cycle + n) for n, line in enumerate(flushed)]
    await env.wait_done(writes, 2000, "the dirty lines")
    failing = env.core.inject("write", AXI_SLVERR, lambda burst: burst.axi_id >> 7 == cfg.ctx, count=1 << 20)
    await run(env, maint, await maint.flush_all(cache), limit=2000, expected=ST_HOST_ERR)
    failing.count = 0

    # A read of L parks on four fill-pending writes of its set
    parked_set, dirty_set, evicted_set = 40, 42, 41
    pending = [cfg.line_from(parked_set, tag) for tag in range(1, 5)]
    hold_fills(env, cache, pending)
    fills = [env.write(cache, n, first_index(cache, line), random_entry(rng, cache), full_mask(cache),
                       not_before=env.cycle + n) for n, line in enumerate(pending)]
    await env.cycles(20)
    target = cfg.line_from(parked_set, 5)
    parked = env.read(cache, 5, first_index(cache, target))
    await env.cycles(20)
    wait_queue = getattr(dut, f"u_{cache}").u_cache.u_mshr.u_wait
    assert parked.grant is not None and not parked.done and int(wait_queue.parked_o.value) != 0, \
        "the read of L did not park"

    # The last free slot takes an eviction whose B is held and will fail
    evicted = cfg.line_from(evicted_set, 1)
    match = env.line_matcher(cache, evicted)
    env.core.inject("write", AXI_SLVERR, match)
    hold = env.core.hold_writes(match)
    write = env.write(cache, 0, first_index(cache, evicted), random_entry(rng, cache), full_mask(cache))
    await env.wait_done([write], 1000)
    for tag in range(2, 6):
        read = env.read(cache, 1, first_index(cache, cfg.line_from(evicted_set, tag)))
        await env.wait_done([read], 1000, "a miss that fills the set")
    await env.wait_for(lambda: any(match(w) for w in env.core.writes), 200, "the eviction's write-back")

    # The pending writes install dirty, and L's woken miss finds only dirty victims and no free slot
    dirty = cfg.line_from(dirty_set, 1)
    write = env.write(cache, 2, first_index(cache, dirty), random_entry(rng, cache), full_mask(cache))
    release_fills(env, cache, pending, env.cycle + 2)
    await env.wait_done(fills + [write], 1000, "the pending writes")
    await env.cycles(100)
    assert not parked.done, "the parked read was answered with no free slot for its victim"

    # The range waits while the eviction's slot is busy, and fails its lines once it is poisoned
    command = await maint.invalidate(cache, first_index(cache, evicted), last_index(cache, target))
    await env.cycles(200)
    done, _ = await maint.completed(command)
    assert not done, "the range completed while a slot was still busy"
    env.core.release(hold)
    await run(env, maint, command, limit=3000, expected=ST_HOST_ERR)
    assert not writebacks_of(env, cache, dirty), "a line was written back with every slot poisoned"
    kept = [env.read(cache, 3, first_index(cache, line), expect_fixed=True) for line in [dirty] + pending]
    await env.wait_done(kept, 100)
    assert all(p.status == ST_OK for p in kept), f"lines the range left answered {[p.status for p in kept]}"
    assert not parked.done

    # The driver frees the slots, and the parked read is answered
    for line in flushed + [evicted]:
        await run(env, maint, await maint.invalidate(cache, first_index(cache, line)), limit=1000)
    await env.wait_done([parked], 2000, "the parked read once slots are free")
    assert parked.status == ST_OK
    await env.final_check()


@cocotb.test()
async def test_invalidate_dirty_slots_poisoned(dut):
    """Invalidate and invalidate range of dirty SRQC lines while every write-back slot is poisoned by evictions.

    Each command must complete with HOST_ERR and leave its lines cached and dirty with their data. Once an
    invalidate of a poisoned index has freed a slot, an invalidate of such a line writes it back.
    """
    env, maint, rng = await start(dut, "test_invalidate_dirty_slots_poisoned", 732, watchdog=3000)
    env.core.set_fixed_latency(60)
    cache, cfg = "srqc", CONFIGS["srqc"]

    # Sixteen dirty lines evicted with failing write-backs, one per set
    poisoned = [cfg.line_from(s, 1) for s in range(cfg.wb_slots)]
    for line in poisoned:
        env.core.inject("write", AXI_SLVERR, env.line_matcher(cache, line))
    writes = [env.write(cache, n % NUM_CLIENTS, first_index(cache, line), random_entry(rng, cache),
                        full_mask(cache), not_before=env.cycle + n) for n, line in enumerate(poisoned)]
    await env.wait_done(writes, 1000, "the lines to be poisoned")
    evicting = [env.read(cache, 1 + k % 4, first_index(cache, cfg.line_from(s, 1 + k)),
                         not_before=env.cycle + 4 * s + k) for s in range(cfg.wb_slots) for k in range(1, 5)]
    await env.wait_done(evicting, 2000, "the evicting reads")
    await env.wait_for(lambda: not env.core.writes_in_flight(), 1000, "the failed B responses")
    failed = sum(1 for w in env.writeback_log if w.cache == cache and w.error)
    assert failed == cfg.wb_slots, f"{failed} write-backs failed, expected {cfg.wb_slots}"

    # Four dirty lines that no slot can take
    dirty = [cfg.line_from(s, 1) for s in range(40, 44)]
    writes = [env.write(cache, n, first_index(cache, line), random_entry(rng, cache), full_mask(cache))
              for n, line in enumerate(dirty)]
    await env.wait_done(writes, 1000, "the dirty lines")
    await run(env, maint, await maint.invalidate(cache, first_index(cache, dirty[0])), limit=1000,
              expected=ST_HOST_ERR)
    await run(env, maint, await maint.invalidate(cache, first_index(cache, dirty[1]), last_index(cache, dirty[-1])),
              limit=1000, expected=ST_HOST_ERR)
    assert not any(writebacks_of(env, cache, line) for line in dirty), "a line was written back with no free slot"
    hits = [env.read(cache, n, first_index(cache, line), expect_fixed=True) for n, line in enumerate(dirty)]
    await env.wait_done(hits, 200, "the reads of the lines left dirty")
    assert all(p.status == ST_OK and p.latency == 5 for p in hits), \
        f"lines the invalidates could not write back: {[(p.status, p.latency) for p in hits]}, expected hits"

    # A freed slot lets the next invalidate write a line back
    await run(env, maint, await maint.invalidate(cache, first_index(cache, poisoned[0])), limit=1000)
    await run(env, maint, await maint.invalidate(cache, first_index(cache, dirty[0])), limit=1000)
    assert [w.error for w in writebacks_of(env, cache, dirty[0])] == [0], "the line was not written back once"
    await run(env, maint, await maint.invalidate(cache, first_index(cache, poisoned[1]),
                                                 last_index(cache, poisoned[-1])), limit=2000)
    await env.final_check()
