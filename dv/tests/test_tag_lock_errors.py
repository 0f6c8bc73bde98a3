"""Double-bit tag errors in QPC ways that hold a lock, hand one over, or were released beside a held B."""

import random

import cocotb

import sb_coverage as coverage
from ecc_scenarios import ERR_ECC_DOUBLE, at_falling_edge, clear_errors, ecc_bring_up, expect_record
from maint_driver import MaintDriver
from scenarios import full_mask, random_entry, random_mask
from sb_types import AXI_SLVERR, CONFIGS, ST_HOST_ERR, ST_OK, ST_POISONED

QPC = CONFIGS["qpc"]
FULL = full_mask("qpc")
SETTLE = 40
HOST_LATENCY = 150

# Tag bits 0 and 1 flipped turn tag 4 into tag 7
LOCKED_TAG = 4
NEIGHBOUR_TAG = 5
NAMED_TAG = 7
FLIP = [0, 1]


def index_of(line):
    return line << QPC.offset_bits


def lines_of(set_index):
    return QPC.line_from(set_index, LOCKED_TAG), QPC.line_from(set_index, NEIGHBOUR_TAG), \
        QPC.line_from(set_index, NAMED_TAG)


def reads_of(env, line, first=0, last=None):
    """Host reads of a QPC line whose AR came in [first, last], finished or still in flight."""
    reads = [read for read in env.fill_log if read.cache == "qpc" and read.line == line]
    open_read = env.axi.reads_by_line.get(("qpc", line))
    if open_read is not None:
        reads.append(open_read)
    return [read for read in reads if read.first_cycle >= first and (last is None or read.first_cycle <= last)]


async def start(dut, name, seed):
    env, inject = await ecc_bring_up(dut, name, seed=seed)
    env.core.set_fixed_latency(HOST_LATENCY)
    return env, inject, random.Random(seed)


async def done_within(env, pendings, limit):
    """Wait up to limit cycles, without failing, and say whether all were answered."""
    begin = env.cycle
    while not all(p.done for p in pendings) and env.cycle - begin < limit:
        await env.cycles(1)
    return all(p.done for p in pendings)


async def corrupt_and_find(env, inject, set_index, way, finder, what):
    """Flip two bits of the way's tag, then let a t+5 hit on another line of the set find them."""
    await at_falling_edge(env)
    inject.flip_tag("qpc", set_index, way, FLIP)
    hit = env.read("qpc", 5, index_of(finder), expect_fixed=True)
    await env.wait_done([hit], 200, f"{what}: the hit that finds the tag error")
    assert hit.status == ST_OK and hit.latency == 5, f"{what}: hit beside the error {hit.status} at t+{hit.latency}"
    await expect_record(env, "qpc", ERR_ECC_DOUBLE, set_index, what=f"{what}: double-bit tag")
    await clear_errors(env)
    coverage.ecc_event("qpc", "tag", "double", "request", "dirty")


async def check_locked_line(env, rng, owner, line, named, locked_from, what):
    """Owner requests at t+5 on the locked line, other clients waiting behind it, the named index from the host,
    then the unlock at t+5 and the waiters after it. Returns every request it made.

    Nothing may read the locked line from the host while it is locked, and a
    read of the index the corrupted tag names must neither wait for the lock
    nor be served from the locked way.
    """
    target = index_of(line)
    others = [client for client in range(5) if client != owner]
    own = [env.read("qpc", owner, target, expect_fixed=True),
           env.write("qpc", owner, target, random_entry(rng, "qpc"), random_mask(rng, "qpc", 0), expect_fixed=True),
           env.read("qpc", owner, target, expect_fixed=True)]
    await env.wait_done(own, 200, f"{what}: the owner's requests")
    assert all(p.status == ST_OK and p.latency == 5 for p in own), \
        f"{what}: owner requests {[(p.status, p.latency) for p in own]}, expected ST_OK at t+5"

    waiters = [env.read("qpc", others[0], target),
               env.write("qpc", others[1], target, random_entry(rng, "qpc"), random_mask(rng, "qpc", 0)),
               env.read("qpc", others[2], target)]
    named_fills = len(reads_of(env, named))
    named_read = env.read("qpc", others[3], index_of(named))
    named_done = await done_within(env, [named_read], 4 * HOST_LATENCY)
    await env.cycles(SETTLE)
    passed = [p for p in waiters if p.done]

    unlock = env.write_unlock(owner, target, random_entry(rng, "qpc"), random_mask(rng, "qpc", 0), expect_fixed=True)
    await env.wait_done([unlock] + waiters + [named_read], 2000, f"{what}: the unlock and the waiters")
    copies = reads_of(env, line, locked_from, unlock.grant)

    assert not passed, f"{what}: {len(passed)} requests of other clients answered while the line was locked"
    assert not copies, f"{what}: the locked line was read from the host in cycle {copies[0].first_cycle}, " \
        f"while it was locked from cycle {locked_from} to the unlock in cycle {unlock.grant}"
    assert named_done, f"{what}: the read of the index the corrupted tag names waited for the lock"
    assert named_read.status == ST_OK, f"{what}: the named index answered {named_read.status}"
    assert len(reads_of(env, named)) == named_fills + 1, f"{what}: the named index was not read from the host"
    assert unlock.status == ST_OK and unlock.latency == 5, \
        f"{what}: write-unlock {unlock.status} at t+{unlock.latency}, expected ST_OK at t+5"
    assert all(p.status == ST_OK and p.rsp_cycle > unlock.grant for p in waiters), \
        f"{what}: waiters {[(p.status, p.rsp_cycle) for p in waiters]}, unlock granted in cycle {unlock.grant}"
    return own + waiters + [named_read, unlock]


@cocotb.test()
async def test_tag_error_locked_way(dut):
    """A double-bit tag error in the way of a locked, dirty QPC line, found by a hit on the next way.

    The Interface (ECC and scrubber) says the locked line stays findable and
    single through its lock record. The owner's
    requests and its write-unlock act on it at t+5 with the model's data,
    other clients wait behind the lock and see the owner's data after the
    unlock, no copy of the line is read from the host while it is locked,
    and a read of the index the corrupted tag names is a plain miss. The
    final read-back expects every write to the line, the owner's included.
    """
    env, inject, rng = await start(dut, "test_tag_error_locked_way", 1801)
    set_index = 200
    line, neighbour, named = lines_of(set_index)

    # The line dirty in way 0, the neighbour clean in way 1
    setup = [env.write("qpc", 0, index_of(line), random_entry(rng, "qpc"), FULL),
             env.read("qpc", 1, index_of(neighbour))]
    await env.wait_done(setup, 2000, "the two lines of the set")
    await env.cycles(SETTLE)

    lock = env.read_lock(0, index_of(line), expect_fixed=True)
    await env.wait_done([lock], 200, "the read-lock")
    assert lock.status == ST_OK and lock.latency == 5, f"read-lock {lock.status} at t+{lock.latency}"
    early = env.write("qpc", 0, index_of(line), random_entry(rng, "qpc"), random_mask(rng, "qpc", 0),
                      expect_fixed=True)
    await env.wait_done([early], 200, "the owner's write before the error")

    await corrupt_and_find(env, inject, set_index, 0, neighbour, "locked way")
    coverage.ecc_case_event("tag error in a locked way")
    await check_locked_line(env, rng, 0, line, named, lock.grant, "locked way")

    later = [env.read("qpc", 3, index_of(line)), env.read("qpc", 4, index_of(named))]
    await env.wait_done(later, 2000, "reads of both indexes after the unlock")
    assert all(p.status == ST_OK for p in later), [p.status for p in later]
    await env.final_check()


@cocotb.test()
async def test_tag_error_lock_handoff_chain(dut):
    """A double-bit tag error in a fill-pending way whose chain hands the lock to a waiting read-lock at its close.

    The Interface (ECC and scrubber) says the lock taken in the walk holds
    the line, which stays findable and single through the lock record, so
    the checks are those of a locked way. Other clients' entries of the
    chain stay behind the new lock.
    """
    env, inject, rng = await start(dut, "test_tag_error_lock_handoff_chain", 1802)
    set_index = 210
    line, neighbour, named = lines_of(set_index)

    # The neighbour in way 0, so the line's chain takes way 1
    await env.warm("qpc", [index_of(neighbour)])
    await env.cycles(SETTLE)

    env.core.delay_reads(env.line_matcher("qpc", line), 600)
    begin = env.cycle + 2
    head = env.read("qpc", 0, index_of(line), not_before=begin)
    lock = env.read_lock(1, index_of(line), not_before=begin + 2)
    behind = [env.read("qpc", 2, index_of(line), not_before=begin + 4)]
    await env.wait_for(lambda: ("qpc", line) in env.axi.reads_by_line, 200, "the fill to start")
    await env.cycles(20)

    await corrupt_and_find(env, inject, set_index, 1, neighbour, "lock handoff chain")
    coverage.ecc_case_event("tag error in a lock handoff chain")
    assert ("qpc", line) in env.axi.reads_by_line, "the fill returned before the error was found"
    behind.append(env.read("qpc", 3, index_of(line)))
    await env.wait_done([head, lock], 2000, "the chain's head and read-lock")
    assert head.status == ST_OK and lock.status == ST_OK, f"head {head.status}, read-lock {lock.status}"
    fill_end = reads_of(env, line)[0].last_cycle

    requests = await check_locked_line(env, rng, 1, line, named, fill_end + 1, "lock handoff chain")
    unlock = requests[-1]
    await env.wait_done(behind, 200, "the chain entries behind the new lock")
    assert all(p.status == ST_OK and p.rsp_cycle > unlock.grant for p in behind), \
        f"entries behind the new lock {[(p.status, p.rsp_cycle) for p in behind]}, unlock in cycle {unlock.grant}"
    assert len(reads_of(env, line)) == 1, f"{len(reads_of(env, line))} host reads of the line, expected the one fill"
    await env.final_check()


@cocotb.test()
async def test_tag_error_released_way_failed_b(dut):
    """A double-bit tag error in a way that a write-unlock released to its waiters while the write-back of write back
    all awaits a B, which then fails with SLVERR.

    The hit that finds the error is presented 2 to 11 cycles after the
    unlock's grant, over the unlock's walk, and once after the waiters have
    their answers. As the Interface says, the line is
    poisoned once the B fails, until the driver's invalidate. Neither the line
    nor the index that the corrupted tag names may be installed under the
    corrupted tag: reads of both must come from the host, with the model's
    data.
    """
    env, inject, rng = await start(dut, "test_tag_error_released_way_failed_b", 1803)
    maint = MaintDriver(env)
    regs = env.registers
    for number, offset in enumerate(list(range(1, 11)) + [None]):
        set_index = 220 + number
        line, neighbour, named = lines_of(set_index)
        what = "error after the walk" if offset is None else f"error {offset} cycles after the unlock"

        setup = [env.write("qpc", 0, index_of(line), random_entry(rng, "qpc"), FULL),
                 env.read("qpc", 1, index_of(neighbour))]
        await env.wait_done(setup, 2000, f"{what}: the two lines of the set")
        await env.cycles(SETTLE)
        lock = env.read_lock(0, index_of(line), expect_fixed=True)
        await env.wait_done([lock], 200, f"{what}: the read-lock")
        assert lock.status == ST_OK
        waiters = [env.write("qpc", 1, index_of(line), random_entry(rng, "qpc"), random_mask(rng, "qpc", 0)),
                   env.read("qpc", 2, index_of(line)),
                   env.write("qpc", 3, index_of(line), random_entry(rng, "qpc"), random_mask(rng, "qpc", 0)),
                   env.read("qpc", 4, index_of(line))]
        await env.cycles(20)
        assert not any(p.done for p in waiters), f"{what}: a waiter passed the lock"

        # Write back all sends the locked line and its B is held, to fail later
        match = env.line_matcher("qpc", line)
        env.core.inject("write", AXI_SLVERR, match)
        hold = env.core.hold_writes(match)
        command = await maint.writeback_all("qpc")
        await env.wait_for(lambda: ("qpc", line) in env.axi.writes_by_line, 4000, f"{what}: the write-back")

        unlock = env.write_unlock(0, index_of(line), random_entry(rng, "qpc"), random_mask(rng, "qpc", 0),
                                  expect_fixed=True)
        if offset is None:
            await env.wait_done([unlock] + waiters, 500, f"{what}: the unlock and its waiters")
        else:
            await env.wait_for(lambda: unlock.grant is not None and env.cycle >= unlock.grant + offset, 200,
                               f"{what}: the unlock's grant")
        await corrupt_and_find(env, inject, set_index, 0, neighbour, what)
        coverage.ecc_case_event("tag error beside a held B")
        await env.wait_done([unlock] + waiters, 500, f"{what}: the unlock and its waiters")
        assert ("qpc", line) in env.axi.writes_by_line, f"{what}: the B came back before the error was found"
        assert unlock.status == ST_OK and unlock.latency == 5, f"{what}: unlock {unlock.status} at t+{unlock.latency}"
        assert all(p.status == ST_OK and p.rsp_cycle > unlock.grant for p in waiters), \
            f"{what}: waiters {[(p.status, p.rsp_cycle) for p in waiters]}"

        # The B fails
        env.core.release(hold)
        await env.wait_for(lambda: ("qpc", line) not in env.axi.writes_by_line, 2000, f"{what}: the failed B")
        status = await maint.wait(command, 20000)
        assert status == ST_HOST_ERR, f"{what}: write back all ended {status}, expected ST_HOST_ERR"
        await regs.write("SB_MAINT_ERROR", regs.address("SB_MAINT_ERROR_HOST_ERR"))
        await clear_errors(env)
        await env.cycles(4)

        # The line is poisoned and the named index is read from the host
        line_fills, named_fills = len(reads_of(env, line)), len(reads_of(env, named))
        poisoned = env.read("qpc", 3, index_of(line), expect_fixed=True)
        named_read = env.read("qpc", 4, index_of(named))
        await env.wait_done([poisoned, named_read], 2000, f"{what}: reads of both indexes after the failed B")
        assert poisoned.status == ST_POISONED, f"{what}: the line answered {poisoned.status}, expected ST_POISONED"
        assert named_read.status == ST_OK, f"{what}: the named index answered {named_read.status}"
        assert len(reads_of(env, named)) == named_fills + 1, f"{what}: the named index was not read from the host"

        # After the invalidate the line comes from the host as it is
        invalidate = await maint.invalidate("qpc", index_of(line))
        status = await maint.wait(invalidate, 4000)
        assert status == ST_OK, f"{what}: invalidate ended {status}"
        again = env.read("qpc", 5, index_of(line))
        await env.wait_done([again], 2000, f"{what}: the line after the invalidate")
        assert again.status == ST_OK, f"{what}: the line after the invalidate answered {again.status}"
        assert len(reads_of(env, line)) == line_fills + 1, f"{what}: the line was not read from the host again"
        await env.cycles(SETTLE)
    await env.final_check()


@cocotb.test()
async def test_tag_error_found_by_named_index(dut):
    """The first request to find a double-bit tag error in a fill-pending way is a read of the index the corrupted
    tag names, once with that index uncached and once with it dirty in another way.

    As the Interface says, the chain is answered from the fill and its line
    is not installed, so the next read of the line fetches it again. The named
    index is a miss when it is not cached and a hit at t+5 when it is. No
    simulation assertion may fire.
    """
    env, inject, rng = await start(dut, "test_tag_error_found_by_named_index", 1804)
    for number, cached in enumerate((False, True)):
        set_index = 230 + number
        line, neighbour, named = lines_of(set_index)
        what = "named index cached" if cached else "named index not cached"

        # The neighbour in way 0, the named index dirty in way 1 if cached, the line's chain next
        await env.warm("qpc", [index_of(neighbour)])
        if cached:
            write = env.write("qpc", 0, index_of(named), random_entry(rng, "qpc"), FULL)
            await env.wait_done([write], 2000, f"{what}: the named index")
        way = 2 if cached else 1
        await env.cycles(SETTLE)

        env.core.delay_reads(env.line_matcher("qpc", line), 600)
        begin = env.cycle + 2
        chain = [env.read("qpc", 1, index_of(line), not_before=begin),
                 env.read("qpc", 2, index_of(line), not_before=begin + 2)]
        await env.wait_for(lambda: ("qpc", line) in env.axi.reads_by_line, 200, f"{what}: the fill to start")
        await env.cycles(20)

        named_fills = len(reads_of(env, named))
        await at_falling_edge(env)
        inject.flip_tag("qpc", set_index, way, FLIP)
        finder = env.read("qpc", 3, index_of(named), expect_fixed=cached)
        await env.wait_done([finder], 2000, f"{what}: the read of the named index")
        fill = reads_of(env, line)[-1]
        assert fill.last_cycle is None or fill.last_cycle > finder.grant + 3, \
            f"{what}: the fill ended in cycle {fill.last_cycle}, before the read granted in cycle {finder.grant} " \
            f"could find the error"
        coverage.ecc_event("qpc", "tag", "double", "request", "clean")
        coverage.ecc_case_event("tag error found by the named index")
        env.dut._log.info(f"{what}: the named index was granted in cycle {finder.grant} and answered in cycle "
                          f"{finder.rsp_cycle}, the line's fill ended in cycle {fill.last_cycle}")
        assert finder.status == ST_OK, f"{what}: the named index answered {finder.status}"
        if cached:
            assert finder.latency == 5, f"{what}: the hit on the named index answered at t+{finder.latency}"
            assert len(reads_of(env, named)) == named_fills, f"{what}: the cached named index was read again"
        else:
            assert len(reads_of(env, named)) == named_fills + 1, f"{what}: the named index was not read from the host"
        await expect_record(env, "qpc", ERR_ECC_DOUBLE, set_index, what=f"{what}: double-bit tag")
        await clear_errors(env)

        await env.wait_done(chain, 2000, f"{what}: the chain of the way with the lost tag")
        assert all(p.status == ST_OK for p in chain), [p.status for p in chain]
        await env.cycles(SETTLE)
        line_fills = len(reads_of(env, line))
        later = [env.read("qpc", 4, index_of(line)), env.read("qpc", 5, index_of(named))]
        await env.wait_done(later, 2000, f"{what}: reads of both indexes after the chain")
        assert all(p.status == ST_OK for p in later), [p.status for p in later]
        assert len(reads_of(env, line)) == line_fills + 1, f"{what}: the line was installed under its corrupted tag"
    await env.final_check()
