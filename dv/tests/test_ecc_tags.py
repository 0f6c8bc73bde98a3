"""Double-bit tag errors in ways whose line has a write-back awaiting B or a chain hidden by an invalidate."""

import random

import cocotb

from ecc_inject import tag_layout
from ecc_scenarios import (
    ERR_ECC_DOUBLE, at_falling_edge, clear_errors, ecc_bring_up, expect_record, settle_and_check,
)
from maint_driver import MaintDriver
from scenarios import fill_set_dirty, random_entry
from test_ecc_design import Probe
from sb_types import AXI_SLVERR, CONFIGS, ST_HOST_ERR, ST_OK, ST_POISONED

SETTLE = 40


def fills_of(env, cache, line):
    return [read for read in env.fill_log if read.cache == cache and read.line == line]


def high_tag_bits(cache):
    # Two payload bits at the top of the tag, so the corrupted tag names no
    # line inside the table and no request of the test compares equal to it
    top = tag_layout(cache).payload_bits
    return [top - 1, top - 2]


async def hit(env, cache, index, client, what):
    pending = env.read(cache, client, index, expect_fixed=True)
    await env.wait_done([pending], 200, what)
    assert pending.status == ST_OK and pending.latency == 5, \
        f"{what}: status {pending.status} latency {pending.latency}, expected ST_OK at t+5"


async def drop_way_before_failed_b(env, inject, maint, cache, set_index, tags):
    """Fills ways 0 to 3 of the set with the tags, all dirty, then drops way 0 by a double-bit tag error while its
    write-back from write back all awaits a B that fails."""
    cfg = CONFIGS[cache]
    regs = env.registers
    lines = [cfg.line_from(set_index, tag) for tag in tags]
    lost = lines[0]

    # Ways 0 to 3 hold the four tags, all dirty
    await fill_set_dirty(env, cache, set_index, tags)
    await env.cycles(SETTLE)

    # Write back all leaves way 0 marked while its B is held, and that B fails
    match = env.line_matcher(cache, lost)
    env.core.inject("write", AXI_SLVERR, match)
    hold = env.core.hold_writes(match)
    command = await maint.writeback_all(cache)
    await env.wait_for(lambda: (cache, lost) in env.axi.writes_by_line, 4000, "the write-back of way 0")

    # The next read of the set drops way 0 with the B still outstanding
    await at_falling_edge(env)
    inject.flip_tag(cache, set_index, 0, high_tag_bits(cache))
    env.model[cache].events.way_dropped(set_index)
    env.model[cache].events.ecc_found("ecc_uncorrected")
    await hit(env, cache, lines[1] << cfg.offset_bits, 1, "a hit beside the way with the double-bit tag")
    await expect_record(env, cache, ERR_ECC_DOUBLE, set_index, overflow=0, what="double-bit tag of a marked way")
    await clear_errors(env)

    env.core.release(hold)
    status = await maint.wait(command, 20000)
    assert status == ST_HOST_ERR, f"write back all ended {status}, expected ST_HOST_ERR"
    await regs.write("SB_MAINT_ERROR", regs.address("SB_MAINT_ERROR_HOST_ERR"))


@cocotb.test()
async def test_tag_double_in_flight_way(dut):
    """A way dropped by a double-bit tag error while its write-back awaits a failing B is free again after the
    driver's invalidate, so the next miss of the set takes it and evicts nothing."""
    env, inject = await ecc_bring_up(dut, "test_tag_double_in_flight_way", seed=1601, watchdog=6000)
    maint = MaintDriver(env)
    env.core.set_fixed_latency(150)
    cache = "srqc"
    cfg = CONFIGS[cache]
    set_index = 40
    tags = [1, 2, 3, 4]
    lines = [cfg.line_from(set_index, tag) for tag in tags]
    lost = lines[0]

    await drop_way_before_failed_b(env, inject, maint, cache, set_index, tags)
    poisoned = env.read(cache, 2, lost << cfg.offset_bits, expect_fixed=True)
    await env.wait_done([poisoned], 200, "a read of the line whose write-back failed")
    assert poisoned.status == ST_POISONED, f"status {poisoned.status}, expected ST_POISONED"

    # The driver's invalidate frees the poisoned slot
    invalidate = await maint.invalidate(cache, lost << cfg.offset_bits)
    status = await maint.wait(invalidate, 4000)
    assert status == ST_OK, f"invalidate ended {status}"

    # Way 0 is invalid, so a new line takes it and tags 2 to 4 stay cached
    newcomer = env.read(cache, 3, cfg.line_from(set_index, 5) << cfg.offset_bits)
    await env.wait_done([newcomer], 2000, "a miss to the set")
    assert newcomer.status == ST_OK
    await env.cycles(SETTLE)
    for client, line in enumerate(lines[1:]):
        await hit(env, cache, line << cfg.offset_bits, client,
                  f"tag {line >> (cfg.sets - 1).bit_length()} after the miss that should have taken way 0")
    await settle_and_check(env, [cache])


@cocotb.test()
async def test_tag_double_failed_b_way_taken(dut):
    """A way dropped by a double-bit tag error while its write-back awaits a failing B is free once the B has
    failed: a miss takes it before any invalidate, and afterwards all four ways of the set hold lines."""
    env, inject = await ecc_bring_up(dut, "test_tag_double_failed_b_way_taken", seed=1604, watchdog=6000)
    maint = MaintDriver(env)
    env.core.set_fixed_latency(150)
    cache = "srqc"
    cfg = CONFIGS[cache]
    set_index = 41
    lost = cfg.line_from(set_index, 1)
    await drop_way_before_failed_b(env, inject, maint, cache, set_index, [1, 2, 3, 4])

    # A miss takes the free way with the failed B's slot still poisoned
    newcomer = env.read(cache, 3, cfg.line_from(set_index, 5) << cfg.offset_bits)
    await env.wait_done([newcomer], 2000, "a miss to the set after the failed B")
    assert newcomer.status == ST_OK, f"status {newcomer.status}, expected ST_OK"
    await env.cycles(SETTLE)

    # Four consecutive misses fill every way, so all four lines stay cached
    others = [cfg.line_from(set_index, tag) for tag in (6, 7, 8, 9)]
    for client, other in enumerate(others):
        fetched = env.read(cache, client, other << cfg.offset_bits)
        await env.wait_done([fetched], 2000, f"line {other:#x} into the set")
        assert fetched.status == ST_OK, f"line {other:#x}: status {fetched.status}, expected ST_OK"
    await env.cycles(SETTLE)
    for client, other in enumerate(others):
        await hit(env, cache, other << cfg.offset_bits, client, f"line {other:#x} with the set full")

    poisoned = env.read(cache, 4, lost << cfg.offset_bits, expect_fixed=True)
    await env.wait_done([poisoned], 200, "a read of the line whose write-back failed")
    assert poisoned.status == ST_POISONED, f"status {poisoned.status}, expected ST_POISONED"
    invalidate = await maint.invalidate(cache, lost << cfg.offset_bits)
    status = await maint.wait(invalidate, 4000)
    assert status == ST_OK, f"invalidate ended {status}"
    await settle_and_check(env, [cache])


@cocotb.test()
async def test_tag_double_hidden_chain(dut):
    """A double-bit tag error in the way of a chain that an invalidate has hidden: a later read of the line
    fetches only after the hidden chain has closed, and the invalidate completes."""
    env, inject = await ecc_bring_up(dut, "test_tag_double_hidden_chain", seed=1602, watchdog=6000)
    maint = MaintDriver(env)
    env.core.set_fixed_latency(120)
    for number, cache in enumerate(("qpc", "mtt")):
        cfg = CONFIGS[cache]
        set_index = 70 + number
        line = cfg.line_from(set_index, 3)
        index = line << cfg.offset_bits

        # A clean chain in way 0 whose fill is held back
        env.core.delay_reads(env.line_matcher(cache, line), 1200)
        chain = [env.read(cache, 0, index), env.read(cache, 1, index)]
        await env.wait_for(lambda: (cache, line) in env.axi.reads_by_line, 200, "the fill to start")
        command = await maint.invalidate(cache, index)
        await env.cycles(60)
        assert (cache, line) in env.axi.reads_by_line, "the fill returned before the invalidate met it"

        await at_falling_edge(env)
        inject.flip_tag(cache, set_index, 0, high_tag_bits(cache))
        env.model[cache].events.way_dropped(set_index)
        env.model[cache].events.ecc_found("ecc_uncorrected")
        after = env.read(cache, 2, index)
        await env.wait_done(chain + [after], 4000, f"{cache} hidden chain and the read after it")
        assert all(p.status == ST_OK for p in chain + [after]), [p.status for p in chain + [after]]
        status = await maint.wait(command, 4000)
        assert status == ST_OK, f"{cache} invalidate ended {status}"

        fills = fills_of(env, cache, line)
        assert len(fills) == 2, f"{cache}: {len(fills)} host reads of the line, expected the hidden chain's and one " \
            f"after it"
        assert fills[1].first_cycle > fills[0].last_cycle, f"{cache}: the read after the invalidate fetched in cycle " \
            f"{fills[1].first_cycle}, before the hidden chain's fill ended in cycle {fills[0].last_cycle}"
        await expect_record(env, cache, ERR_ECC_DOUBLE, set_index, overflow=0,
                            what=f"{cache} double-bit tag of a hidden chain's way")
        await clear_errors(env)
        await env.cycles(SETTLE)
        await hit(env, cache, index, 3, f"{cache} hit on the line fetched after the invalidate")

        # Every way of the set is usable again: three more lines and the
        # line itself all stay cached
        others = [cfg.line_from(set_index, tag) for tag in (4, 5, 6)]
        fetched = [env.read(cache, 4, other << cfg.offset_bits) for other in others]
        await env.wait_done(fetched, 2000, f"{cache} three more lines of the set")
        await env.cycles(SETTLE)
        for other in others + [line]:
            await hit(env, cache, other << cfg.offset_bits, 5, f"{cache} line {other:#x} with the set full")
    await settle_and_check(env, ["qpc", "mtt"])


@cocotb.test()
async def test_tag_double_pending_chain(dut):
    """A double-bit tag error in a fill-pending way, found by a hit on the next way: the chain is served but its
    line is not installed, so the index that the corrupted tag names reads its own entry from the host."""
    env, inject = await ecc_bring_up(dut, "test_tag_double_pending_chain", seed=1603, watchdog=6000)
    env.core.set_fixed_latency(120)
    for number, cache in enumerate(("qpc", "cqc", "mtt")):
        cfg = CONFIGS[cache]
        set_index = 90 + number
        resident = cfg.line_from(set_index, 5)
        line = cfg.line_from(set_index, 4)
        # Tag bits 0 and 1 flipped turn tag 4 into tag 7
        named = cfg.line_from(set_index, 7)

        first = env.read(cache, 0, resident << cfg.offset_bits)
        await env.wait_done([first], 2000, f"{cache} resident line in way 0")
        await env.cycles(SETTLE)
        env.core.delay_reads(env.line_matcher(cache, line), 600)
        chain = [env.read(cache, 1, line << cfg.offset_bits), env.read(cache, 2, line << cfg.offset_bits)]
        await env.wait_for(lambda: (cache, line) in env.axi.reads_by_line, 200, "the fill to start")
        await env.cycles(20)

        await at_falling_edge(env)
        inject.flip_tag(cache, set_index, 1, [0, 1])
        env.model[cache].events.way_dropped(set_index)
        env.model[cache].events.ecc_found("ecc_uncorrected")
        await hit(env, cache, resident << cfg.offset_bits, 3, f"{cache} hit beside the pending way")
        assert (cache, line) in env.axi.reads_by_line, "the fill returned before the error was found"
        await env.wait_done(chain, 2000, f"{cache} chain of the way with the lost tag")
        assert all(p.status == ST_OK for p in chain)
        await expect_record(env, cache, ERR_ECC_DOUBLE, set_index, overflow=0,
                            what=f"{cache} double-bit tag of a fill-pending way")
        await clear_errors(env)
        await env.cycles(SETTLE)

        reads = len(fills_of(env, cache, named))
        wrong = env.read(cache, 4, named << cfg.offset_bits)
        await env.wait_done([wrong], 2000, f"{cache} read of the index the corrupted tag names")
        assert wrong.status == ST_OK
        assert len(fills_of(env, cache, named)) == reads + 1, f"{cache}: line {named:#x} was not read from the host"
        again = env.read(cache, 5, line << cfg.offset_bits)
        await env.wait_done([again], 2000, f"{cache} read of the line after its chain")
        assert again.status == ST_OK
        assert len(fills_of(env, cache, line)) == 2, f"{cache}: the line was installed under its corrupted tag"
    await settle_and_check(env, ["qpc", "cqc", "mtt"])


async def resident(env, cache, client, line, what):
    fetched = env.read(cache, client, line << CONFIGS[cache].offset_bits)
    await env.wait_done([fetched], 2000, what)
    assert fetched.status == ST_OK, f"{what}: status {fetched.status}"
    await env.cycles(SETTLE)


@cocotb.test()
async def test_tag_double_locked_way(dut):
    """A double-bit tag error in a locked way whose corrupted tag names another line, once cached in the next way
    and once not cached: the request that finds it reaches that line, the owner's requests and unlock reach the
    locked line, another client waits behind the lock, and the locked line is fetched once."""
    env, inject = await ecc_bring_up(dut, "test_tag_double_locked_way", seed=1605, watchdog=8000)
    env.core.set_fixed_latency(120)
    rng = random.Random(1605)
    cache = "qpc"
    cfg = CONFIGS[cache]
    for number, cached in enumerate((True, False)):
        set_index = 100 + number
        filler = cfg.line_from(set_index, 5)
        locked = cfg.line_from(set_index, 1)
        # Tag bits 0 and 1 flipped turn tag 1 into tag 2
        named = cfg.line_from(set_index, 2)

        # Way 0 holds a filler, way 1 the line to lock and way 2 the named line
        await resident(env, cache, 0, filler, "filler line in way 0")
        await resident(env, cache, 0, locked, "line to lock in way 1")
        if cached:
            await resident(env, cache, 0, named, "named line in way 2")
        lock = env.read_lock(1, locked, expect_fixed=True)
        await env.wait_done([lock], 200, "the read-lock hit")
        assert lock.status == ST_OK, f"read-lock answered {lock.status}"
        named_reads = len(fills_of(env, cache, named))

        await at_falling_edge(env)
        inject.flip_tag(cache, set_index, 1, [0, 1])
        env.model[cache].events.ecc_found("ecc_uncorrected")
        finder = env.read(cache, 3, named, expect_fixed=cached)
        await env.wait_done([finder], 1000, "the request to the named line, with the lock held")
        assert finder.status == ST_OK, f"named line: status {finder.status}"
        assert len(fills_of(env, cache, named)) == named_reads + (0 if cached else 1), \
            f"named line: {len(fills_of(env, cache, named)) - named_reads} host reads while the lock was held"
        await expect_record(env, cache, ERR_ECC_DOUBLE, set_index, overflow=0, what="double-bit tag of a locked way")
        await clear_errors(env)

        # The owner reaches its line at t+5 and another client waits behind the lock
        owner = [env.write(cache, 1, locked, random_entry(rng, cache), expect_fixed=True),
                 env.read(cache, 1, locked, expect_fixed=True)]
        await env.wait_done(owner, 200, "the owner's requests after the error")
        assert all(p.status == ST_OK for p in owner), [p.status for p in owner]
        waiter = env.read(cache, 4, locked)
        await env.cycles(40)
        assert not waiter.done, f"another client's read was answered {waiter.status} while the lock was held"
        unlock = env.write_unlock(1, locked, random_entry(rng, cache), expect_fixed=True)
        await env.wait_done([unlock, waiter], 400, "the unlock and the read behind the lock")
        assert unlock.status == ST_OK and waiter.status == ST_OK, (unlock.status, waiter.status)

        # After the unlock the line hits under its own tag and was never read again
        await env.cycles(SETTLE)
        after = env.read(cache, 5, locked, expect_fixed=True)
        again = env.read(cache, 5, named, expect_fixed=True)
        await env.wait_done([after, again], 200, "hits on the unlocked and the named line")
        assert after.status == ST_OK and again.status == ST_OK, (after.status, again.status)
        assert len(fills_of(env, cache, locked)) == 1, \
            f"the locked line was read {len(fills_of(env, cache, locked))} times from the host"
    await settle_and_check(env, [cache])


@cocotb.test()
async def test_tag_double_pending_lock_walk(dut):
    """A double-bit tag error in a fill-pending way whose walk hands the lock to the read-lock that missed: the
    line is installed locked and found through the lock, the owner reaches it at t+5, another client's read
    waits behind the lock, the named line is fetched apart, and the line hits under its own tag after the unlock."""
    env, inject = await ecc_bring_up(dut, "test_tag_double_pending_lock_walk", seed=1606, watchdog=8000)
    env.core.set_fixed_latency(120)
    rng = random.Random(1606)
    cache = "qpc"
    cfg = CONFIGS[cache]
    set_index = 110
    filler = cfg.line_from(set_index, 5)
    locked = cfg.line_from(set_index, 1)
    named = cfg.line_from(set_index, 2)

    await resident(env, cache, 0, filler, "filler line in way 0")
    env.core.delay_reads(env.line_matcher(cache, locked), 600)
    lock = env.read_lock(1, locked)
    await env.cycles(4)
    kept = env.read(cache, 2, locked)
    await env.wait_for(lambda: (cache, locked) in env.axi.reads_by_line, 200, "the fill to start")
    await env.cycles(20)

    # A hit on the filler finds the error in the pending way 1
    await at_falling_edge(env)
    inject.flip_tag(cache, set_index, 1, [0, 1])
    env.model[cache].events.ecc_found("ecc_uncorrected")
    await hit(env, cache, filler, 3, "hit beside the pending way")
    assert not lock.done, "the fill returned before the error was found"
    await expect_record(env, cache, ERR_ECC_DOUBLE, set_index, overflow=0,
                        what="double-bit tag of a pending way")
    await clear_errors(env)

    await env.wait_done([lock], 2000, "the read-lock at the walk's close")
    assert lock.status == ST_OK, f"read-lock answered {lock.status}"
    assert not kept.done, f"client 2's read was answered {kept.status} although the walk kept it"
    owner = [env.write(cache, 1, locked, random_entry(rng, cache), expect_fixed=True),
             env.read(cache, 1, locked, expect_fixed=True)]
    await env.wait_done(owner, 200, "the owner's requests after the close")
    assert all(p.status == ST_OK for p in owner), [p.status for p in owner]

    # The named line is fetched on its own and does not wait for the lock
    finder = env.read(cache, 4, named)
    await env.wait_done([finder], 1000, "the read of the named line with the lock held")
    assert finder.status == ST_OK
    assert not kept.done, "client 2's read left before the unlock"

    unlock = env.write_unlock(1, locked, random_entry(rng, cache), expect_fixed=True)
    await env.wait_done([unlock, kept], 400, "the unlock and the read kept behind the lock")
    assert unlock.status == ST_OK and kept.status == ST_OK, (unlock.status, kept.status)
    await env.cycles(SETTLE)
    after = [env.read(cache, 5, locked, expect_fixed=True), env.read(cache, 5, named, expect_fixed=True)]
    await env.wait_done(after, 200, "hits on the unlocked and the named line")
    assert all(p.status == ST_OK for p in after), [p.status for p in after]
    assert len(fills_of(env, cache, locked)) == 1, \
        f"the locked line was read {len(fills_of(env, cache, locked))} times from the host"
    await settle_and_check(env, [cache])


@cocotb.test()
async def test_tag_double_pending_named_first(dut):
    """The request that finds a double-bit tag error in a fill-pending way is itself to the index the corrupted
    tag names, once cached in another way (a hit at t+5) and once not cached (a miss of its own). The pending
    chain is served, and its line is not installed."""
    env, inject = await ecc_bring_up(dut, "test_tag_double_pending_named_first", seed=1607, watchdog=8000)
    env.core.set_fixed_latency(120)
    for number, (cache, cached) in enumerate((("qpc", True), ("qpc", False), ("mtt", True), ("cqc", False))):
        cfg = CONFIGS[cache]
        set_index = 120 + number
        line = cfg.line_from(set_index, 1)
        named = cfg.line_from(set_index, 2)
        filler = named if cached else cfg.line_from(set_index, 5)

        await resident(env, cache, 0, filler, f"{cache} line in way 0")
        env.core.delay_reads(env.line_matcher(cache, line), 600)
        chain = [env.read(cache, 1, line << cfg.offset_bits), env.read(cache, 2, line << cfg.offset_bits)]
        await env.wait_for(lambda: (cache, line) in env.axi.reads_by_line, 200, "the fill to start")
        await env.cycles(20)
        named_reads = len(fills_of(env, cache, named))

        await at_falling_edge(env)
        inject.flip_tag(cache, set_index, 1, [0, 1])
        env.model[cache].events.way_dropped(set_index)
        env.model[cache].events.ecc_found("ecc_uncorrected")
        finder = env.read(cache, 3, named << cfg.offset_bits, expect_fixed=cached)
        await env.wait_done([finder], 1000, f"{cache} request to the named index")
        assert finder.status == ST_OK, f"{cache}: status {finder.status}"
        assert not all(p.done for p in chain), f"{cache}: the fill returned before the named request"
        assert len(fills_of(env, cache, named)) == named_reads + (0 if cached else 1), \
            f"{cache}: {len(fills_of(env, cache, named)) - named_reads} host reads of the named line"
        await expect_record(env, cache, ERR_ECC_DOUBLE, set_index, overflow=0,
                            what=f"{cache} double-bit tag of a pending way")
        await clear_errors(env)

        await env.wait_done(chain, 2000, f"{cache} chain of the way with the lost tag")
        assert all(p.status == ST_OK for p in chain), [p.status for p in chain]
        await env.cycles(SETTLE)
        again = env.read(cache, 4, line << cfg.offset_bits)
        await env.wait_done([again], 2000, f"{cache} read of the line after its chain")
        assert again.status == ST_OK
        assert len(fills_of(env, cache, line)) == 2, f"{cache}: the line was installed under its corrupted tag"
        await hit(env, cache, named << cfg.offset_bits, 5, f"{cache} hit on the named line")
    await settle_and_check(env, ["qpc", "mtt", "cqc"])


async def lock_dirty_line(env, rng, cache, set_index, what):
    """Way 1 of the set dirty and read-locked by client 0, another line resident, and the index that two
    flipped tag bits will name. Returns the locked line, the other line and the named index."""
    cfg = CONFIGS[cache]
    line = cfg.line_from(set_index, 1)
    neighbour = cfg.line_from(set_index, 5)
    named = cfg.line_from(set_index, 2)
    setup = [env.write(cache, 0, line, random_entry(rng, cache)), env.read(cache, 1, neighbour)]
    await env.wait_done(setup, 2000, f"{what}: the two lines of the set")
    await env.cycles(SETTLE)
    lock = env.read_lock(0, line, expect_fixed=True)
    await env.wait_done([lock], 200, f"{what}: the read-lock")
    assert lock.status == ST_OK
    return line, neighbour, named


async def unlock_beside_held_b(env, inject, maint, cache, set_index, line, neighbour, offset, what):
    """Write back all sends the locked line and its B is held, the owner's write-unlock with an empty mask
    releases the waiters, and two tag bits of way 0 flip offset cycles after the unlock's grant, found by a
    read of the other line. Returns the B's hold, the command, the unlock, the probe of a lost tag beside
    a mark, and the finder."""
    match = env.line_matcher(cache, line)
    hold = env.core.hold_writes(match)
    command = await maint.writeback_all(cache)
    await env.wait_for(lambda: (cache, line) in env.axi.writes_by_line, 4000, f"{what}: the write-back")

    unlock = env.write_unlock(0, line, 0, 0, expect_fixed=True)
    await env.wait_for(lambda: unlock.grant is not None and env.cycle >= unlock.grant + offset, 200,
                       f"{what}: the unlock's grant")
    probe = Probe(env, cache, lambda engine: int(engine.u_tag_pipe.u_way_state.tag_lost_flight.value) != 0)
    await at_falling_edge(env)
    inject.flip_tag(cache, set_index, 0, [0, 1])
    finder = env.read(cache, 5, neighbour, expect_fixed=True)
    return hold, command, unlock, probe, finder


@cocotb.test()
async def test_tag_double_released_way_b_ok(dut):
    """A double-bit tag error found over the walk of a write-unlock that released eight reads while write back
    all's B for the line was due, and the B then succeeds. The unlock's mask is empty, so the host copy is the
    line's latest value whether the line is installed or dropped. Whatever the offset, every answer carries
    the model's data, the index the corrupted tag names is read from the host with its own entry, and the
    set's four ways all take and keep new lines afterwards."""
    env, inject = await ecc_bring_up(dut, "test_tag_double_released_way_b_ok", seed=1608, watchdog=12000)
    env.core.set_fixed_latency(150)
    maint = MaintDriver(env)
    rng = random.Random(1608)
    cache = "qpc"
    cfg = CONFIGS[cache]

    # The offsets at which the error met the pending way with its mark still waiting for the B, the case
    # the test is for, seen in the engine
    lost_beside_mark = []
    for number, offset in enumerate(range(2, 10)):
        set_index = 140 + number
        what = f"error {offset} cycles after the unlock"
        line, neighbour, named = await lock_dirty_line(env, rng, cache, set_index, what)
        waiters = [env.read(cache, 1 + n % 4, line) for n in range(8)]
        await env.cycles(20)
        assert not any(p.done for p in waiters), f"{what}: a waiter passed the lock"

        # Write back all sends the locked line and its B is held
        hold, command, unlock, probe, finder = await unlock_beside_held_b(env, inject, maint, cache, set_index,
                                                                          line, neighbour, offset, what)
        await env.wait_done([unlock, finder] + waiters, 1000, f"{what}: the unlock, the finder and the waiters")
        if probe.stop():
            lost_beside_mark.append(offset)
        assert unlock.status == ST_OK and finder.status == ST_OK, (unlock.status, finder.status)
        assert all(p.status == ST_OK for p in waiters), [p.status for p in waiters]
        assert (cache, line) in env.axi.writes_by_line, f"{what}: the B came back before the error was found"
        await expect_record(env, cache, ERR_ECC_DOUBLE, set_index, overflow=0, what=what)
        await clear_errors(env)

        # The B succeeds, and both indexes read their own entries
        env.core.release(hold)
        status = await maint.wait(command, 20000)
        assert status == ST_OK, f"{what}: write back all ended {status}"
        await env.cycles(SETTLE)
        named_fills = len(fills_of(env, cache, named))
        later = [env.read(cache, 2, line), env.read(cache, 3, named)]
        await env.wait_done(later, 2000, f"{what}: reads of both indexes after the B")
        assert all(p.status == ST_OK for p in later), [p.status for p in later]
        assert len(fills_of(env, cache, named)) == named_fills + 1, f"{what}: the named index was not read"

        # Every way of the set takes and keeps a new line
        await env.cycles(SETTLE)
        others = [cfg.line_from(set_index, tag) for tag in (6, 7, 8, 9)]
        for client, other in enumerate(others):
            fetched = env.read(cache, client, other)
            await env.wait_done([fetched], 2000, f"{what}: line {other:#x} into the set")
            assert fetched.status == ST_OK
        await env.cycles(SETTLE)
        for client, other in enumerate(others):
            await hit(env, cache, other, client, f"{what}: line {other:#x} with the set full")
    env.dut._log.info(f"the error met the pending way beside its mark at offsets {lost_beside_mark}")
    assert lost_beside_mark, "no offset found the error while the released way was pending"
    await env.final_check()


@cocotb.test()
async def test_tag_double_released_way_handoff(dut):
    """The same release beside write back all's held B, with a read-lock of another client among the waiters,
    so the walk hands it the lock at its close. The error is found over the walk. The new owner's requests are
    answered at t+5 from the locked line, the reads kept behind the new lock wait for its unlock, the named
    index is read from the host on its own, and after the B succeeds both indexes read their own entries."""
    env, inject = await ecc_bring_up(dut, "test_tag_double_released_way_handoff", seed=1609, watchdog=12000)
    env.core.set_fixed_latency(150)
    maint = MaintDriver(env)
    rng = random.Random(1609)
    cache = "qpc"
    cfg = CONFIGS[cache]
    lost_beside_mark = []
    for number, offset in enumerate(range(2, 10)):
        set_index = 160 + number
        what = f"error {offset} cycles after the unlock"
        line, neighbour, named = await lock_dirty_line(env, rng, cache, set_index, what)
        ahead = [env.read(cache, 2 + n % 2, line) for n in range(6)]
        await env.wait_for(lambda: all(p.grant is not None for p in ahead), 200, f"{what}: the reads ahead")
        handed = env.read_lock(1, line)
        await env.wait_for(lambda: handed.grant is not None, 200, f"{what}: the read-lock behind the lock")
        kept = [env.read(cache, 2, line), env.read(cache, 3, line)]
        await env.cycles(20)
        assert not any(p.done for p in ahead + [handed] + kept), f"{what}: a waiter passed the lock"

        hold, command, unlock, probe, finder = await unlock_beside_held_b(env, inject, maint, cache, set_index,
                                                                          line, neighbour, offset, what)
        await env.wait_done([unlock, finder, handed] + ahead, 1000, f"{what}: the walk up to the new lock")
        if probe.stop():
            lost_beside_mark.append(offset)
        assert handed.status == ST_OK and all(p.status == ST_OK for p in ahead), \
            (handed.status, [p.status for p in ahead])
        await expect_record(env, cache, ERR_ECC_DOUBLE, set_index, overflow=0, what=what)
        await clear_errors(env)

        # The new owner reaches its line, the kept reads wait, and the named index does not
        owner = [env.read(cache, 1, line, expect_fixed=True),
                 env.write(cache, 1, line, random_entry(rng, cache), expect_fixed=True)]
        await env.wait_done(owner, 200, f"{what}: the new owner's requests")
        assert all(p.status == ST_OK for p in owner), [p.status for p in owner]
        named_fills = len(fills_of(env, cache, named))
        finder_named = env.read(cache, 4, named)
        await env.wait_done([finder_named], 1000, f"{what}: the named index with the lock held")
        assert finder_named.status == ST_OK
        assert len(fills_of(env, cache, named)) == named_fills + 1, f"{what}: the named index was not read"
        assert not any(p.done for p in kept), f"{what}: a read kept behind the new lock passed it"

        # The B succeeds, then the new owner unlocks and the kept reads see its data
        env.core.release(hold)
        status = await maint.wait(command, 20000)
        assert status == ST_OK, f"{what}: write back all ended {status}"
        second = env.write_unlock(1, line, random_entry(rng, cache), expect_fixed=True)
        await env.wait_done([second] + kept, 1000, f"{what}: the second unlock and the kept reads")
        assert second.status == ST_OK and all(p.status == ST_OK for p in kept), \
            (second.status, [p.status for p in kept])
        await env.cycles(SETTLE)
        later = [env.read(cache, 2, line, expect_fixed=True), env.read(cache, 3, named, expect_fixed=True)]
        await env.wait_done(later, 200, f"{what}: hits on both indexes after the unlock")
        assert all(p.status == ST_OK for p in later), [p.status for p in later]
        await env.cycles(SETTLE)
    env.dut._log.info(f"the error met the pending way beside its mark at offsets {lost_beside_mark}")
    assert lost_beside_mark, "no offset found the error while the released way was pending"
    await env.final_check()
