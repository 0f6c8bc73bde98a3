"""Directed tests of the protocol models' counterexamples whose features are built."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from counters import read_counters
from ecc_inject import DATA_LAYOUT, Injector, granules
from ecc_scenarios import ERR_ECC_DOUBLE, at_falling_edge, clear_errors, ecc_bring_up, expect_record, settle_and_check
from maint_driver import MaintDriver, invalidate_with_probe
from scenarios import bring_up, fill_set_dirty, full_mask, random_entry, random_mask, unlock_on_response
from sb_types import AXI_SLVERR, CONFIGS, NUM_CLIENTS, OP_READ, OP_READ_LOCK, OP_WRITE, ST_HOST_ERR, ST_LOCK_ERR, \
    ST_OK, ST_POISONED, merge_entry
from test_bank_decisions import holds
from test_ecc import expect_refetch, make_resident, pick
from test_ecc_design import hold_other_ways
from test_review_cases import host_entry

# Cycles after a chain's close before its line is read from the bank
SETTLE = 40


@cocotb.test()
async def test_model_wb_read_b(dut):
    """A read of an evicted dirty line whose S3 falls around the write-back's B returns the evicted data."""
    env = await bring_up(dut, "test_model_wb_read_b", seed=81, watchdog=2000)
    env.core.set_fixed_latency(80)
    seen = []
    for cache in ("cqc", "qpc"):
        cfg = CONFIGS[cache]
        for number, release_at in enumerate(range(-3, 9)):
            set_index = 40 + number
            await fill_set_dirty(env, cache, set_index, [1, 2, 3, 4])
            victim = cfg.line_from(set_index, 1)
            hold = env.core.hold_writes(env.line_matcher(cache, victim))
            miss = env.read(cache, 5, env.index_of(cache, set_index, 9))
            await env.wait_for(lambda: (cache, victim) in env.axi.writes_by_line, 1000, "the write-back")
            await env.cycles(120)
            start = env.cycle + 10
            read = env.read(cache, 1, env.index_of(cache, set_index, 1), not_before=start)
            await env.wait_for(lambda: env.cycle >= start + release_at, 100, "the release cycle")
            env.core.release(hold)
            await env.wait_done([read, miss], 2000, f"{cache} read with the B released at {release_at}")
            await env.wait_for(lambda: (cache, victim) not in env.axi.writes_by_line, 200, "the B")
            b_cycle = [w.last_cycle for w in env.writeback_log if w.cache == cache and w.line == victim][-1]
            seen.append(b_cycle - read.grant)
    dut._log.info(f"B handshake minus read grant: {seen}")
    assert 4 in seen, f"no read had its S3 in the cycle before the B: {seen}"
    await env.final_check()


@cocotb.test()
async def test_model_dwq_full(dut):
    """A chain of two writes installs while write hits to other lines of the set keep the write queue busy."""
    env = await bring_up(dut, "test_model_dwq_full", seed=82, watchdog=2000)
    rng = random.Random(82)
    env.core.set_fixed_latency(200)
    for cache in ("qpc", "mpt", "mtt"):
        cfg = CONFIGS[cache]
        set_index = 60
        resident = [env.index_of(cache, set_index, tag) for tag in (1, 2)]
        await env.warm(cache, resident)
        line = cfg.line_from(set_index, 5)
        start = env.cycle + 4
        chain = [env.write(cache, 0, line << cfg.offset_bits, random_entry(rng, cache), random_mask(rng, cache),
                           not_before=start),
                 env.write(cache, 1, line << cfg.offset_bits, random_entry(rng, cache), random_mask(rng, cache),
                           not_before=start + 1)]
        await env.wait_for(lambda: (cache, line) in env.axi.reads_by_line, 200, "the fill to start")
        fill_end = env.axi.reads_by_line[(cache, line)].first_cycle + 200 + cfg.line_beats
        hits = []
        for number in range(40):
            when = fill_end - 10 + number
            client = 2 + number % (NUM_CLIENTS - 2)
            if number % 3 == 2:
                hits.append(env.read(cache, client, resident[0], not_before=when))
            else:
                hits.append(env.write(cache, client, resident[number % 2], random_entry(rng, cache),
                                      random_mask(rng, cache), not_before=when))
        await env.wait_done(chain + hits, 1000, f"{cache} chain and write hits")
        later = [env.read(cache, 0, line << cfg.offset_bits)] + [env.read(cache, 1, index) for index in resident]
        await env.wait_done(later, 200)
    await env.final_check()


@cocotb.test()
async def test_model_lock_resp(dut):
    """B read-locks a line that misses, A writes it before the fill, B unlocks the cycle after its lock response."""
    env = await bring_up(dut, "test_model_lock_resp", seed=83, watchdog=2000)
    rng = random.Random(83)
    env.core.set_fixed_latency(200)
    for number, gap in enumerate((1, 3, 8)):
        target = CONFIGS["qpc"].line_from(180 + number, 2)
        begin = env.cycle + 3
        lock = env.read_lock(1, target, not_before=begin)
        write = env.write("qpc", 0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"), not_before=begin + gap)
        unlocks = unlock_on_response(env, lock, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
        await env.wait_done([lock], 1000)
        assert unlocks, f"the read-lock was answered {lock.status}"
        unlock = unlocks[0]
        await env.wait_done([write, unlock], 300)
        assert lock.status == ST_OK and unlock.status == ST_OK and write.status == ST_OK
        assert unlock.presented == lock.rsp_cycle + 1 and write.rsp_cycle > unlock.grant
        later = env.read("qpc", 2, target)
        await env.wait_done([later], 100)
    await env.final_check()


@cocotb.test()
async def test_model_fill_err_lock(dut):
    """A and B read-lock one line and its fill fails: both get ST_HOST_ERR, and B's later read-lock succeeds."""
    env = await bring_up(dut, "test_model_fill_err_lock", seed=84, watchdog=2000, strict_chains=True)
    rng = random.Random(84)
    env.core.set_fixed_latency(200)
    target = CONFIGS["qpc"].line_from(190, 4)
    env.core.inject("read", AXI_SLVERR, env.line_matcher("qpc", target))
    locks = [env.read_lock(0, target, not_before=env.cycle + 3), env.read_lock(1, target, not_before=env.cycle + 5)]
    await env.wait_done(locks, 1000)
    assert [p.status for p in locks] == [ST_HOST_ERR, ST_HOST_ERR]
    again = env.read_lock(1, target)
    await env.wait_done([again], 1000)
    assert again.status == ST_OK
    unlock = env.write_unlock(1, target, random_entry(rng, "qpc"), not_before=again.rsp_cycle + 1)
    await env.wait_done([unlock], 100)
    await env.final_check()


@cocotb.test()
async def test_model_wb_read_inv(dut):
    """A write waits for L's write-back, the driver invalidates L, and a later read returns the write's data."""
    env = await bring_up(dut, "test_model_wb_read_inv", seed=85, watchdog=3000)
    maint = MaintDriver(env)
    rng = random.Random(85)
    env.core.set_fixed_latency(150)
    for number, cache in enumerate(("cqc", "qpc", "mtt")):
        cfg = CONFIGS[cache]
        set_index = 50 + number
        await fill_set_dirty(env, cache, set_index, [1, 2, 3, 4])
        victim = cfg.line_from(set_index, 1)
        await env.warm(cache, [(victim - 1) << cfg.offset_bits], client=4)
        hold = env.core.hold_writes(env.line_matcher(cache, victim))
        miss = env.read(cache, 5, env.index_of(cache, set_index, 9))
        await env.wait_for(lambda: (cache, victim) in env.axi.writes_by_line, 1000, "the eviction's write-back")
        write = env.write(cache, 1, victim << cfg.offset_bits, random_entry(rng, cache), random_mask(rng, cache))
        await env.cycles(10)
        command, dropped = await invalidate_with_probe(env, maint, cache, victim, client=4)
        await env.cycles(10)
        read = env.read(cache, 2, victim << cfg.offset_bits)
        await env.cycles(200)
        assert not read.done, f"{cache}: the read was answered while the line's write-back awaited B"
        env.core.release(hold)
        await env.wait_done([miss, write, read], 2000)
        assert await maint.wait(command) == ST_OK
        backs = [w for w in env.writeback_log if w.cache == cache and w.line == victim]
        assert len(backs) == 2, f"{cache}: {len(backs)} write-backs of the line, expected the eviction and the chain's"
        assert read.rsp_cycle > backs[1].last_cycle, f"{cache}: the read granted in cycle {read.grant}, after the " \
            f"invalidate of the line before was seen in cycle {dropped}, was answered in cycle {read.rsp_cycle}, " \
            f"before the B of the chain's write-back in cycle {backs[1].last_cycle}"
    await env.final_check()


@cocotb.test()
async def test_model_inv_locked(dut):
    """The driver force-unlocks a line locked through a missing read-lock, then invalidates it; reads come from the host."""
    env = await bring_up(dut, "test_model_inv_locked", seed=86, watchdog=3000)
    maint = MaintDriver(env)
    rng = random.Random(86)
    env.core.set_fixed_latency(200)
    target = CONFIGS["qpc"].line_from(195, 3)
    lock = env.read_lock(0, target)
    waiter = env.write("qpc", 1, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"), not_before=env.cycle + 6)
    await env.wait_done([lock], 1000)
    assert lock.status == ST_OK
    await maint.wait(await maint.force_unlock(target))
    await env.wait_done([waiter], 300)
    command = await maint.invalidate("qpc", target)
    assert await maint.wait(command) == ST_OK
    backs = [w for w in env.writeback_log if w.cache == "qpc" and w.line == target]
    assert len(backs) == 1
    stale = env.write_unlock(0, target, random_entry(rng, "qpc"))
    later = env.read("qpc", 2, target)
    await env.wait_done([stale, later], 1000)
    assert stale.status == ST_LOCK_ERR and later.status == ST_OK
    assert len([r for r in env.fill_log if r.cache == "qpc" and r.line == target]) == 2
    await env.final_check()


@cocotb.test()
async def test_model_poison_waiter(dut):
    """A read waits on an invalidated chain whose write-back fails; it is answered ST_POISONED, never with host data."""
    env = await bring_up(dut, "test_model_poison_waiter", seed=87, watchdog=3000)
    maint = MaintDriver(env)
    rng = random.Random(87)
    env.core.set_fixed_latency(200)
    for number, cache in enumerate(("cqc", "mpt", "qpc")):
        cfg = CONFIGS[cache]
        line = cfg.line_from(60 + number, 5)
        index = line << cfg.offset_bits
        await env.warm(cache, [index - cfg.entries_per_line], client=4)
        env.core.inject("write", AXI_SLVERR, env.line_matcher(cache, line))
        write = env.write(cache, 0, index, random_entry(rng, cache), full_mask(cache))
        await env.wait_for(lambda: (cache, line) in env.axi.reads_by_line, 200, "the fill to start")
        first, dropped = await invalidate_with_probe(env, maint, cache, line, client=4)
        await env.cycles(10)
        assert (cache, line) in env.axi.reads_by_line, f"{cache}: the fill ended before the invalidate"
        read = env.read(cache, 1, index)

        # The driver frees the poisoned slot as soon as it sees the failed B
        await env.wait_for(lambda: any(w.cache == cache and w.line == line and w.error for w in env.writeback_log),
                           2000, "the failed write-back")
        second = await maint.invalidate(cache, index)
        await env.wait_done([write, read], 1000)
        assert write.status == ST_OK
        assert read.status == ST_POISONED, f"{cache}: the read granted in cycle {read.grant}, after the invalidate " \
            f"of the line before was seen in cycle {dropped}, was answered {read.status} in cycle {read.rsp_cycle}"
        assert await maint.wait(first) == ST_HOST_ERR
        assert await maint.wait(second) == ST_OK
        later = env.read(cache, 2, index)
        await env.wait_done([later], 1000)
        assert later.status == ST_OK
    await env.final_check()


@cocotb.test()
async def test_model_poison_lock_waiter(dut):
    """B's read waits behind A's lock while write back all fails on the line, and is answered only after the unlock."""
    env = await bring_up(dut, "test_model_poison_lock_waiter", seed=88, watchdog=3000)
    maint = MaintDriver(env)
    rng = random.Random(88)
    env.core.set_fixed_latency(150)
    cfg = CONFIGS["qpc"]
    line = cfg.line_from(70, 3)
    index = line << cfg.offset_bits

    # Dirty the line and lock it
    write = env.write("qpc", 0, index, random_entry(rng, "qpc"), full_mask("qpc"))
    await env.wait_done([write], 1000)
    assert write.status == ST_OK
    lock = env.read_lock(0, index)
    await env.wait_done([lock], 100)
    assert lock.status == ST_OK and lock.rsp_cycle == lock.grant + 5, \
        f"the read-lock hit was answered {lock.status} in cycle {lock.rsp_cycle}, granted in {lock.grant}"

    # B waits behind the lock
    waiter = env.read("qpc", 1, index)
    await env.wait_for(lambda: waiter.grant is not None, 100, "the waiting read's grant")
    await env.cycles(20)
    assert not waiter.done, f"the read granted in cycle {waiter.grant} passed the lock"

    # Write back all fails on the locked line
    env.core.inject("write", AXI_SLVERR, env.line_matcher("qpc", line))
    command = await maint.writeback_all("qpc")
    assert await maint.wait(command) == ST_HOST_ERR
    failed = [w for w in env.writeback_log if w.cache == "qpc" and w.line == line]
    assert len(failed) == 1 and failed[0].error, f"write-backs of the line: {failed}"
    await env.cycles(200)
    assert not waiter.done, f"the read granted in cycle {waiter.grant} behind the lock was answered " \
        f"{waiter.status} in cycle {waiter.rsp_cycle}, after the failed B in cycle {failed[0].last_cycle} " \
        f"and before the owner's unlock"

    # The owner's unlock releases the waiter
    unlock = env.write_unlock(0, index, random_entry(rng, "qpc"), random_mask(rng, "qpc", zero_mask=0))
    await env.wait_done([unlock, waiter], 1000)
    assert unlock.status == ST_OK and unlock.rsp_cycle == unlock.grant + 5, \
        f"the owner's unlock was answered {unlock.status} in cycle {unlock.rsp_cycle}, granted in {unlock.grant}"
    assert waiter.rsp_cycle > unlock.grant, f"the waiting read was answered in cycle {waiter.rsp_cycle}, " \
        f"before the unlock's grant in cycle {unlock.grant}"
    carried = "with" if waiter.rsp_data == unlock.rsp_data else "without"
    assert waiter.status == ST_POISONED, f"the read granted in cycle {waiter.grant} behind the lock was " \
        f"answered {waiter.status} {carried} the unlock's entry in cycle {waiter.rsp_cycle}, after the failed B " \
        f"in cycle {failed[0].last_cycle} and the unlock granted in cycle {unlock.grant}"

    # Drop the poisoned line, then the host copy comes back
    assert await maint.wait(await maint.invalidate("qpc", index)) == ST_OK
    assert len([w for w in env.writeback_log if w.cache == "qpc" and w.line == line]) == 1
    later = env.read("qpc", 2, index)
    await env.wait_done([later], 1000)
    assert later.status == ST_OK
    await env.final_check()


async def poisoned_lock_chain(env, maint, rng, index, waiters):
    """Client 0 dirties and locks QPC index, waiters queue behind the lock, write back all fails, 0 unlocks.

    waiters holds (client, op) pairs, submitted one a cycle. Returns the unlock, the waiters' requests, the
    failed write-back and the QPC counters read before the waiters and after the release.
    """
    cfg = CONFIGS["qpc"]
    line = cfg.line_of(index)
    write = env.write("qpc", 0, index, random_entry(rng, "qpc"), full_mask("qpc"))
    await env.wait_done([write], 1000)
    assert write.status == ST_OK
    lock = env.read_lock(0, index)
    await env.wait_done([lock], 100)
    assert lock.status == ST_OK and lock.rsp_cycle == lock.grant + 5, \
        f"the read-lock hit was answered {lock.status} in cycle {lock.rsp_cycle}, granted in {lock.grant}"

    # The waiters queue behind the lock
    before = await read_counters(env, "qpc")
    start = env.cycle + 2
    chain = []
    for number, (client, op) in enumerate(waiters):
        if op == OP_WRITE:
            chain.append(env.write("qpc", client, index, random_entry(rng, "qpc"), full_mask("qpc"),
                                   not_before=start + number))
        else:
            chain.append(env.submit("qpc", client, op, index, not_before=start + number))
    await env.wait_for(lambda: all(p.grant is not None for p in chain), 200, "the waiters' grants")
    await env.cycles(20)
    early = [p for p in chain if p.done]
    assert not early, f"requests granted in cycles {[p.grant for p in early]} passed the lock"

    # Write back all fails on the locked line
    env.core.inject("write", AXI_SLVERR, env.line_matcher("qpc", line))
    command = await maint.writeback_all("qpc")
    assert await maint.wait(command) == ST_HOST_ERR
    failed = [w for w in env.writeback_log if w.cache == "qpc" and w.line == line]
    assert len(failed) == 1 and failed[0].error, f"write-backs of the line: {failed}"
    await env.cycles(200)
    early = [p for p in chain if p.done]
    assert not early, f"requests granted in cycles {[p.grant for p in early]} behind the lock were answered " \
        f"in cycles {[p.rsp_cycle for p in early]}, after the failed B in cycle {failed[0].last_cycle} and " \
        f"before the owner's unlock"

    # The owner's unlock releases the chain
    unlock = env.write_unlock(0, index, random_entry(rng, "qpc"), random_mask(rng, "qpc", zero_mask=0))
    await env.wait_done([unlock] + chain, 1000)
    assert unlock.status == ST_OK and unlock.rsp_cycle == unlock.grant + 5, \
        f"the owner's unlock was answered {unlock.status} in cycle {unlock.rsp_cycle}, granted in {unlock.grant}"
    after = await read_counters(env, "qpc")
    return unlock, chain, failed[0], before, after


def check_poisoned_release(unlock, chain, failed):
    """Every waiter ST_POISONED after the unlock, within the release bound, each client's in chain order."""
    for position, pending in enumerate(chain, 1):
        assert pending.status == ST_POISONED, f"entry {position} of the chain, client {pending.client} op " \
            f"{pending.op} granted in cycle {pending.grant}, was answered {pending.status} in cycle " \
            f"{pending.rsp_cycle}, after the failed B in cycle {failed.last_cycle} and the unlock granted in " \
            f"cycle {unlock.grant}"
        assert unlock.grant < pending.rsp_cycle <= unlock.grant + 4 + position + 3, \
            f"entry {position} of the chain was answered in cycle {pending.rsp_cycle}, outside " \
            f"{unlock.grant + 1} to {unlock.grant + 4 + position + 3} for the unlock granted in cycle {unlock.grant}"
    for client in {p.client for p in chain}:
        cycles = [p.rsp_cycle for p in chain if p.client == client]
        assert cycles == sorted(cycles), f"client {client}'s responses left out of chain order: {cycles}"


def check_chain_counted(before, after, chain):
    """The waiters count as merges whatever their status, and the unlock as an owner hit (Counters)."""
    delta = {name: (after[name] - before[name]) % (1 << 32) for name in ("hit", "miss", "merge")}
    assert delta == {"hit": 1, "miss": 0, "merge": len(chain)}, \
        f"QPC counters moved by {delta} over {len(chain)} waiters and one unlock"


async def drop_poisoned_line(env, maint, index, client=3):
    """The driver's invalidate frees the slot without a second write-back, and the host copy comes back."""
    line = CONFIGS["qpc"].line_of(index)
    assert await maint.wait(await maint.invalidate("qpc", index)) == ST_OK
    assert len([w for w in env.writeback_log if w.cache == "qpc" and w.line == line]) == 1
    later = env.read("qpc", client, index)
    await env.wait_done([later], 1000)
    assert later.status == ST_OK


@cocotb.test()
async def test_model_poison_lock_write_waiter(dut):
    """B's write waits behind A's lock while write back all fails; it is poisoned and never reaches the line."""
    env = await bring_up(dut, "test_model_poison_lock_write_waiter", seed=90, watchdog=3000)
    maint = MaintDriver(env)
    inject = Injector(env)
    rng = random.Random(90)
    env.core.set_fixed_latency(150)
    cfg = CONFIGS["qpc"]
    set_index = 72
    line = cfg.line_from(set_index, 3)
    index = line << cfg.offset_bits

    unlock, chain, failed, before, after = await poisoned_lock_chain(env, maint, rng, index, [(1, OP_WRITE)])
    check_poisoned_release(unlock, chain, failed)
    check_chain_counted(before, after, chain)

    # The way holds the unlock's line as the model has it, without the waiter's bytes
    await env.cycles(SETTLE)
    model = env.model["qpc"]
    expected = model.lines[line].value
    waiter = chain[0]
    with_waiter = model.merged(expected, cfg.offset_of(index), waiter.data, waiter.mask)
    assert with_waiter != expected
    stored = [inject.stored_line("qpc", set_index, way) for way in range(cfg.ways)]
    assert expected in stored, f"no way of set {set_index} holds line {line:#x} as the unlock left it"
    assert with_waiter not in stored, f"a way of set {set_index} holds the poisoned write's data"

    await drop_poisoned_line(env, maint, index)
    await env.final_check()


@cocotb.test()
async def test_model_poison_lock_two_waiters(dut):
    """B and C wait behind A's lock while write back all fails; the unlock answers the whole chain ST_POISONED."""
    env = await bring_up(dut, "test_model_poison_lock_two_waiters", seed=91, watchdog=3000)
    maint = MaintDriver(env)
    rng = random.Random(91)
    env.core.set_fixed_latency(150)
    cfg = CONFIGS["qpc"]
    index = cfg.line_from(74, 1) << cfg.offset_bits

    # C's read-lock sits between two of B's requests, so a lock taken by the walk would keep B's write
    waiters = [(1, OP_READ), (2, OP_READ_LOCK), (1, OP_WRITE)]
    unlock, chain, failed, before, after = await poisoned_lock_chain(env, maint, rng, index, waiters)
    check_poisoned_release(unlock, chain, failed)
    check_chain_counted(before, after, chain)

    # C's record went with its error answer, so C can lock another line
    other = cfg.line_from(75, 1) << cfg.offset_bits
    relock = env.read_lock(2, other)
    await env.wait_done([relock], 1000)
    assert relock.status == ST_OK, f"client 2's read-lock after its poisoned one was answered {relock.status}"
    release = env.write_unlock(2, other, random_entry(rng, "qpc"), not_before=relock.rsp_cycle + 1)
    await env.wait_done([release], 100)
    assert release.status == ST_OK

    await drop_poisoned_line(env, maint, index)
    await env.final_check()


@cocotb.test()
async def test_model_inv_wb_open(dut):
    """An invalidate of a line rewritten while its write back all awaits B writes the new data back after that B."""
    env = await bring_up(dut, "test_model_inv_wb_open", seed=89, watchdog=3000)
    maint = MaintDriver(env)
    rng = random.Random(89)
    env.core.set_fixed_latency(150)
    for number, cache in enumerate(("qpc", "cqc")):
        cfg = CONFIGS[cache]
        line = cfg.line_from(75 + number, 2)
        index = line << cfg.offset_bits
        model = env.model[cache]

        first = env.write(cache, 0, index, random_entry(rng, cache), full_mask(cache))
        await env.wait_done([first], 1000)
        assert first.status == ST_OK

        # Write back all with its B held
        hold = env.core.hold_writes(env.line_matcher(cache, line))
        write_back = await maint.writeback_all(cache)
        await env.wait_for(lambda: (cache, line) in env.axi.writes_by_line, 1000, "the write-back's AW")
        second_value = random_entry(rng, cache)
        second = env.write(cache, 0, index, second_value, full_mask(cache))
        await env.wait_done([second], 100)
        assert second.status == ST_OK and second.rsp_data == second_value
        invalidate = await maint.invalidate(cache, index)

        # Nothing more for the line while the B is held
        await env.cycles(300)
        backs = [w for w in env.writeback_log if w.cache == cache and w.line == line]
        assert (cache, line) in env.axi.writes_by_line and not backs
        done, _ = await maint.completed(invalidate)
        assert not done, f"{cache}: the invalidate completed while the line's write-back awaited B"

        # The second write-back follows the B, and the invalidate completes after its own B
        env.core.release(hold)
        await env.wait_for(lambda: any(w.cache == cache and w.line == line for w in env.writeback_log), 500,
                           "the first B")
        assert await maint.wait(write_back) == ST_OK
        while len([w for w in env.writeback_log if w.cache == cache and w.line == line]) < 2:
            done, _ = await maint.completed(invalidate)
            assert not done, f"{cache}: the invalidate completed in cycle {env.cycle} before the B of its write-back"
            if env.cycle > write_back.done_cycle + 1000:
                env.fail(f"{cache}: no second write-back of line {line:#x}")
        assert await maint.wait(invalidate) == ST_OK
        backs = [w for w in env.writeback_log if w.cache == cache and w.line == line]
        assert len(backs) == 2 and backs[1].first_cycle > backs[0].last_cycle, \
            f"{cache}: write-backs AW/B {[(w.first_cycle, w.last_cycle) for w in backs]}"
        assert model.entry(b"".join(backs[0].data), 0) == first.data
        assert model.entry(b"".join(backs[1].data), 0) == second_value
        held = bytes(env.core.memory.read(model.line_address(line), cfg.line_bytes))
        assert model.entry(held, 0) == second_value

        later = env.read(cache, 3, index)
        await env.wait_done([later], 1000)
        assert later.status == ST_OK and later.rsp_data == second_value
        assert len([r for r in env.fill_log if r.cache == cache and r.line == line]) == 2
    await env.final_check()


class RefetchBeside:
    """Cycles in which a hit that may refetch is at S4 and a request of its set is at S3, and what S3 saw."""

    def __init__(self, env, cache, set_index):
        self.env = env
        self.pipe = getattr(env.dut, f"u_{cache}").u_cache.u_tag_pipe
        self.set_index = set_index
        self.candidate = []
        self.beside = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        pipe = self.pipe
        while True:
            await FallingEdge(self.env.dut.clk_i)

            # Sampled mid-cycle, after the edge that logged the cycle before
            cycle = self.env.cycle + 1
            if not (int(pipe.s4_valid.value) and int(pipe.s4_refetch.value)
                    and int(pipe.s4_set.value) == self.set_index):
                continue
            way = int(pipe.s4_way.value)
            self.candidate.append((cycle, way))
            if int(pipe.s3_valid_q.value) and int(pipe.s3_set.value) == self.set_index:
                self.beside.append((cycle, way, int(pipe.repl_evictable_o.value),
                                    int(pipe.repl_victim_valid_i.value), int(pipe.repl_victim_way_i.value),
                                    int(pipe.retry_push_valid_o.value)))

    def stop(self):
        self.task.cancel()


@cocotb.test()
async def test_model_refetch_victim(dut):
    """A miss in the S4 cycle of a clean hit that refetches cannot take its way and let a later write pass it."""
    env, inject = await ecc_bring_up(dut, "test_model_refetch_victim", seed=92, read_latency=(30, 80),
                                     write_latency=(30, 80))
    rng = random.Random(92)
    cache = "qpc"
    cfg = CONFIGS[cache]
    set_index = 96
    target = await make_resident(env, cache, set_index, 1, dirty=False, rng=rng)
    index = target << cfg.offset_bits
    assert holds(inject, cache, target, 0), f"line {target:#x} is not in way 0 of set {set_index}"

    # Ways 1 to 3 wait for fills, so way 0 is the only victim
    held = await hold_other_ways(env, cache, set_index)
    await at_falling_edge(env)
    inject.flip_data(cache, set_index, 0, rng.randrange(granules(cache)), pick(rng, DATA_LAYOUT.width, 2))
    env.model[cache].ecc_refetch(target)

    # Expected entries from the host copy, before any of the three is granted
    before = host_entry(env, cache, index)
    written = random_entry(rng, cache)
    while written == before:
        written = random_entry(rng, cache)
    after = merge_entry(cfg, before, written, full_mask(cache))
    log_start = len(env.fill_log)

    def describe(entry):
        named = {before: "the host's entry", after: "Y's entry"}
        return named.get(entry, f"entry {entry:#x}")

    # X, W and Y in back-to-back grants
    watch = RefetchBeside(env, cache, set_index)
    start = env.cycle + 4
    first = env.read(cache, 0, index, not_before=start)
    miss = env.write(cache, 0, env.index_of(cache, set_index, 5), random_entry(rng, cache), full_mask(cache),
                     not_before=start + 1)
    second = env.write(cache, 1, index, written, full_mask(cache), not_before=start + 2)
    await env.wait_done(held + [first, miss, second], 3000, "X, W and Y")
    watch.stop()
    grants = [p.grant for p in (first, miss, second)]
    assert grants == [grants[0], grants[0] + 1, grants[0] + 2], f"X, W and Y granted in cycles {grants}"

    # W at S3 in X's S4 cycle, with X's way the only one it could take
    assert (first.grant + 4, 0) in watch.candidate, \
        f"X granted in cycle {first.grant} was not a refetch candidate of way 0 at S4: {watch.candidate}"
    seen = [entry for entry in watch.beside if entry[0] == miss.grant + 3]
    assert seen, f"W granted in cycle {miss.grant} did not reach S3 beside X at S4: {watch.beside}"
    _, way, evictable, victim_valid, victim_way, pushed = seen[0]
    assert evictable == 1 << way and victim_valid and victim_way == way, \
        f"at W's S3 the evictable ways were {evictable:04b} and the victim {victim_way} (valid {victim_valid}), " \
        f"not X's way {way} alone"
    dut._log.info(f"W at S3 beside X: {'pushed into the retry queue' if pushed else 'no retry push'}")

    # Order of line 0 is X, then Y
    expect_refetch(env, cache, target, log_start, [first], "X")
    assert first.rsp_data == before, f"X granted in cycle {first.grant} was answered in cycle " \
        f"{first.rsp_cycle} with {describe(first.rsp_data)}, not the host's entry"
    assert second.status == ST_OK and second.rsp_data == after, \
        f"Y was answered {second.status} with {describe(second.rsp_data)}, not ST_OK with its own entry"
    assert miss.status == ST_OK and all(p.status == ST_OK for p in held)
    later = env.read(cache, 2, index)
    await env.wait_done([later], 2000, "the read after Y")
    assert later.status == ST_OK and later.rsp_data == after, \
        f"the read after Y was answered {later.status} with {describe(later.rsp_data)}, not Y's entry"
    await expect_record(env, cache, ERR_ECC_DOUBLE, index, overflow=0, what="X")
    await clear_errors(env)
    await settle_and_check(env)
