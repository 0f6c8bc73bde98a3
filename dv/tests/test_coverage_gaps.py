"""Directed tests for RTL that make coverage found unreached."""

import random

import cocotb

from ecc_inject import DATA_LAYOUT, granules
from ecc_scenarios import ERR_ECC_DOUBLE, at_falling_edge, clear_errors, ecc_bring_up, expect_record, settle_and_check
from maint_driver import MaintDriver
from scenarios import full_mask, random_entry
from sb_types import CONFIGS, ST_OK, ST_POISONED

SETTLE = 40


def writebacks_of(env, cache, line):
    return [write for write in env.writeback_log if write.cache == cache and write.line == line]


def fills_of(env, cache, line):
    return [read for read in env.fill_log if read.cache == cache and read.line == line]


async def dirty_line(env, cache, set_index, tag, rng, client=0):
    cfg = CONFIGS[cache]
    line = cfg.line_from(set_index, tag)
    write = env.write(cache, client, line << cfg.offset_bits, random_entry(rng, cache), full_mask(cache))
    await env.wait_done([write], 3000, f"the write that brings in {cache} line {line:#x}")
    assert write.status == ST_OK

    # The install reaches its bank through the write queue after the response
    await env.cycles(SETTLE)
    return line


async def poisoned_answers(env, cache, index, clients, what):
    pendings = [env.read(cache, client, index, expect_fixed=True) for client in clients]
    await env.wait_done(pendings, 300, what)
    statuses = [pending.status for pending in pendings]
    assert statuses == [ST_POISONED] * len(clients), f"{what}: statuses {statuses}, expected ST_POISONED at t+5"


@cocotb.test()
async def test_invalidate_line_poisoned_by_ecc(dut):
    """An invalidate drops a dirty line that a double-bit error poisoned, with no write-back, and the host copy returns."""
    env, inject = await ecc_bring_up(dut, "test_invalidate_line_poisoned_by_ecc", seed=1201)
    maint = MaintDriver(env)
    rng = random.Random(1201)
    env.core.set_fixed_latency(150)
    for number, cache in enumerate(("qpc", "srqc", "mtt")):
        cfg = CONFIGS[cache]
        set_index = 90 + number
        line = await dirty_line(env, cache, set_index, 1, rng)
        index = line << cfg.offset_bits

        # Two flips in way 0 poison the line at the next read
        await at_falling_edge(env)
        inject.flip_data(cache, set_index, 0, rng.randrange(granules(cache)), rng.sample(range(DATA_LAYOUT.width), 2))
        env.model[cache].ecc_poison(line, env.cycle + 1)
        await poisoned_answers(env, cache, index, (2, 4), f"{cache} reads of the poisoned line")
        env.model[cache].events.ecc_found("ecc_uncorrected")
        await expect_record(env, cache, ERR_ECC_DOUBLE, index, overflow=0, what=f"{cache} double-bit dirty data")
        await clear_errors(env)

        # The invalidate drops it without a write-back
        reads_before = len(fills_of(env, cache, line))
        status = await maint.wait(await maint.invalidate(cache, index), 3000)
        assert status == ST_OK, f"{cache}: invalidate of the poisoned line completed with {status}"
        assert not writebacks_of(env, cache, line), f"{cache} line {line:#x}: a poisoned line was written back"

        # The next read fetches the host copy again, and its hits are plain
        again = env.read(cache, 3, index)
        await env.wait_done([again], 2000, f"{cache} read after the invalidate")
        assert again.status == ST_OK, f"{cache}: read after the invalidate answered {again.status}"
        assert len(fills_of(env, cache, line)) == reads_before + 1, f"{cache}: the line was not fetched again"
        await env.cycles(SETTLE)
        hit = env.read(cache, 5, index, expect_fixed=True)
        await env.wait_done([hit], 200)
        assert hit.status == ST_OK and hit.latency == 5
    await settle_and_check(env)


@cocotb.test()
async def test_writeback_all_double_bit_dirty(dut):
    """Write back all that meets a double-bit error in a dirty line sends nothing for it and leaves it poisoned."""
    env, inject = await ecc_bring_up(dut, "test_writeback_all_double_bit_dirty", seed=1202)
    maint = MaintDriver(env)
    rng = random.Random(1202)
    env.core.set_fixed_latency(150)
    for number, cache in enumerate(("qpc", "cqc", "mpt")):
        cfg = CONFIGS[cache]
        set_index = 100 + number
        bad = await dirty_line(env, cache, set_index, 1, rng)
        good = await dirty_line(env, cache, set_index, 2, rng, client=1)

        # Two flips in the first line's way, read by nothing but the command
        await at_falling_edge(env)
        inject.flip_data(cache, set_index, 0, rng.randrange(granules(cache)), rng.sample(range(DATA_LAYOUT.width), 2))
        command = await maint.writeback_all(cache)
        status = await maint.wait(command, 20000)
        assert status == ST_OK, f"{cache}: write back all completed with {status}"
        env.model[cache].ecc_poison(bad, env.cycle)
        env.model[cache].events.ecc_found("ecc_uncorrected")

        # The good line went out, the bad one did not
        assert len(writebacks_of(env, cache, good)) == 1, f"{cache}: the clean-data line was written back " \
            f"{len(writebacks_of(env, cache, good))} times"
        assert not writebacks_of(env, cache, bad), f"{cache} line {bad:#x}: written back with a double-bit error"
        await expect_record(env, cache, ERR_ECC_DOUBLE, bad << cfg.offset_bits, overflow=0,
                            what=f"{cache} double-bit error found by write back all")
        await clear_errors(env)
        await poisoned_answers(env, cache, bad << cfg.offset_bits, (0, 3), f"{cache} reads after write back all")

        # An invalidate frees it, and the host copy comes back
        assert await maint.wait(await maint.invalidate(cache, bad << cfg.offset_bits), 3000) == ST_OK
        assert not writebacks_of(env, cache, bad)
        again = env.read(cache, 2, bad << cfg.offset_bits)
        await env.wait_done([again], 2000, f"{cache} read after the invalidate")
        assert again.status == ST_OK, f"{cache}: read after the invalidate answered {again.status}"
    await settle_and_check(env)
