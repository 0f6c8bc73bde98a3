"""SECDED on tags and data: every row of the ECC table, the scrubber, and errors in the random mix."""

import random

import cocotb

import sb_coverage as coverage
from ecc_inject import DATA_LAYOUT, WAYS, granules, tag_layout
from ecc_scenarios import (
    ERR_ECC_DOUBLE, ERR_ECC_SINGLE, at_falling_edge, clear_errors, ecc_bring_up, expect_record, line_index,
    idle, read_record, scrub_interval, set_scrub_interval, settle_and_check, wait_record,
)
from scenarios import (
    conflict_lines, full_mask, hold_fills, hold_reads_of_lines, random_entry, random_traffic, release_fills,
)
from counters import counter_address, read_counters
from maint_driver import MaintDriver
from sb_types import CONFIGS, NUM_CLIENTS, ST_OK, ST_POISONED
from xlate_model import XL_OK
from xlate_scenarios import Region

SETTLE = 40
CONFIG_SETS = {name: cfg.sets for name, cfg in CONFIGS.items()}


async def make_resident(env, cache, set_index, tag, dirty, rng, client=0):
    """Bring a line in by a read (clean) or a full write (dirty) and wait for it."""
    index = line_index(cache, set_index, tag)
    if dirty:
        pending = env.write(cache, client, index, random_entry(rng, cache), full_mask(cache))
    else:
        pending = env.read(cache, client, index)
    await env.wait_done([pending], 3000, f"bringing in {cache} line {index:#x}")
    assert pending.status == ST_OK

    # The install reaches its bank through the write queue after the response
    await env.cycles(SETTLE)
    return CONFIGS[cache].line_of(index)


async def hit(env, cache, index, client=0, what="the hit"):
    """A read that must be answered ST_OK at exactly t+5."""
    pending = env.read(cache, client, index, expect_fixed=True)
    await env.wait_done([pending], 200, what)
    assert pending.status == ST_OK and pending.latency == 5, \
        f"{what}: status {pending.status} latency {pending.latency}, expected ST_OK at t+5"
    return pending


def reads_of(env, cache, line):
    return sum(1 for read in env.fill_log if read.cache == cache and read.line == line)


def pick(rng, width, count):
    return rng.sample(range(width), count)


async def clean_with_double(env, inject, rng, cache, set_index, tag=1, client=0):
    """A clean line in way 0 of an empty set, with two bits flipped in one granule."""
    line = await make_resident(env, cache, set_index, tag, dirty=False, rng=rng, client=client)
    await at_falling_edge(env)
    inject.flip_data(cache, set_index, 0, rng.randrange(granules(cache)), pick(rng, DATA_LAYOUT.width, 2))
    return line


def expect_refetch(env, cache, line, log_start, finders, what):
    """Exactly one more host read of the line, and each request that met the error answered ST_OK after it."""
    reads = [read for read in env.fill_log[log_start:] if read.cache == cache and read.line == line]
    assert len(reads) == 1, f"{what}: {len(reads)} host reads of {cache} line {line:#x}, expected one refetch"
    for pending in finders:
        assert pending.status == ST_OK, f"{what}: status {pending.status}, expected ST_OK after a refetch"
        assert pending.rsp_cycle > reads[0].last_cycle, \
            f"{what}: answered in cycle {pending.rsp_cycle}, before the refetch's last beat in {reads[0].last_cycle}"


@cocotb.test()
async def test_single_bit_tag(dut):
    """A flipped bit in a valid way's tag is corrected on the fly and in the tag RAM, and the hit stays at t+5."""
    env, inject = await ecc_bring_up(dut, "test_single_bit_tag", seed=201)
    rng = random.Random(201)
    for number, cache in enumerate(("qpc", "cqc", "srqc", "mpt", "mtt")):
        set_index = 11 + number
        for way in range(WAYS):
            await make_resident(env, cache, set_index, way + 1, dirty=way % 2 == 1, rng=rng)
        way = rng.randrange(WAYS)
        before = inject.tag_codeword(cache, set_index, way)
        bits = pick(rng, tag_layout(cache).width, 1)
        await at_falling_edge(env)
        inject.flip_tag(cache, set_index, way, bits)
        await hit(env, cache, line_index(cache, set_index, way + 1), what=f"{cache} hit on a tag with bit {bits}")
        env.model[cache].events.ecc_found("ecc_corrected")
        coverage.ecc_event(cache, "tag", "single", "request", "dirty" if way % 2 else "clean")
        await env.cycles(SETTLE)
        after = inject.tag_codeword(cache, set_index, way)
        assert after == before, f"{cache} set {set_index} way {way}: tag field {after:#x} after the correction, " \
                                f"{before:#x} before the flip of bit {bits}"
        await expect_record(env, cache, ERR_ECC_SINGLE, set_index, overflow=0, what=f"{cache} single-bit tag")
        assert await env.registers.read("SB_IRQ_STATUS") == env.registers.address("SB_CLASS_ECC_SINGLE")
        await clear_errors(env)
    await settle_and_check(env)


@cocotb.test()
async def test_single_bit_data(dut):
    """A flipped bit in a data granule, payload or check bits, is corrected in the response at t+5 and in the bank."""
    env, inject = await ecc_bring_up(dut, "test_single_bit_data", seed=202)
    rng = random.Random(202)
    for number, cache in enumerate(("qpc", "cqc", "srqc", "mpt", "mtt")):
        cfg = CONFIGS[cache]
        for dirty in (False, True):
            set_index = 20 + 2 * number + dirty
            line = await make_resident(env, cache, set_index, 3, dirty, rng)
            granule = rng.randrange(granules(cache))
            before = inject.granule_codeword(cache, set_index, 0, granule)
            bits = pick(rng, DATA_LAYOUT.width, 1)
            await at_falling_edge(env)
            inject.flip_data(cache, set_index, 0, granule, bits)
            offset = rng.randrange(cfg.entries_per_line)
            await hit(env, cache, (line << cfg.offset_bits) | offset, client=1,
                      what=f"{cache} hit on granule {granule} with bit {bits}")
            env.model[cache].events.ecc_found("ecc_corrected")
            coverage.ecc_event(cache, "data", "single", "request", "dirty" if dirty else "clean")
            await env.cycles(SETTLE)
            after = inject.granule_codeword(cache, set_index, 0, granule)
            assert after == before, f"{cache} line {line:#x} granule {granule}: {after:#x} after the correction, " \
                                    f"{before:#x} before the flip of bit {bits}"
            await expect_record(env, cache, ERR_ECC_SINGLE, line << cfg.offset_bits, overflow=0,
                                what=f"{cache} single-bit data")
            await clear_errors(env)
    coverage.ecc_case_event("hit at t+5")
    await settle_and_check(env)


@cocotb.test()
async def test_double_bit_data_clean(dut):
    """Two flipped bits in a clean line's granule: the line is dropped and the read answered ST_OK after a refetch."""
    env, inject = await ecc_bring_up(dut, "test_double_bit_data_clean", seed=203)
    rng = random.Random(203)
    for number, cache in enumerate(("qpc", "cqc", "mtt")):
        cfg = CONFIGS[cache]
        set_index = 30 + number
        line = await clean_with_double(env, inject, rng, cache, set_index)
        env.model[cache].ecc_refetch(line)
        log_start = len(env.fill_log)
        pending = env.read(cache, 2, line << cfg.offset_bits)
        await env.wait_done([pending], 3000, f"{cache} read of a clean line with a double-bit error")
        expect_refetch(env, cache, line, log_start, [pending], f"{cache} read")
        coverage.ecc_event(cache, "data", "double", "request", "clean")
        coverage.ecc_case_event("refetch read")
        await expect_record(env, cache, ERR_ECC_DOUBLE, line << cfg.offset_bits, overflow=0,
                            what=f"{cache} double-bit clean data")
        assert await env.registers.read("SB_IRQ_STATUS") == env.registers.address("SB_CLASS_ECC_DOUBLE")
        await clear_errors(env)
        await hit(env, cache, line << cfg.offset_bits, what=f"{cache} hit after the refetch")
    await settle_and_check(env)


@cocotb.test()
async def test_double_bit_data_dirty(dut):
    """Two flipped bits in a dirty line's granule poison it: ST_POISONED at t+5, never evicted, never written back."""
    env, inject = await ecc_bring_up(dut, "test_double_bit_data_dirty", seed=204)
    rng = random.Random(204)
    for number, cache in enumerate(("qpc", "srqc", "mtt")):
        cfg = CONFIGS[cache]
        set_index = 40 + number
        line = await make_resident(env, cache, set_index, 1, dirty=True, rng=rng)
        granule = rng.randrange(granules(cache))
        await at_falling_edge(env)
        inject.flip_data(cache, set_index, 0, granule, pick(rng, DATA_LAYOUT.width, 2))
        env.model[cache].ecc_poison(line, env.cycle + 1)
        index = line << cfg.offset_bits
        pendings = [env.read(cache, 0, index, expect_fixed=True),
                    env.write(cache, 3, index, random_entry(rng, cache), full_mask(cache), expect_fixed=True),
                    env.read(cache, 5, index, expect_fixed=True)]
        await env.wait_done(pendings, 300, f"{cache} requests to the poisoned line")
        assert [p.status for p in pendings] == [ST_POISONED] * 3
        env.model[cache].events.ecc_found("ecc_uncorrected")
        coverage.ecc_event(cache, "data", "double", "request", "dirty")
        await expect_record(env, cache, ERR_ECC_DOUBLE, index, overflow=0, what=f"{cache} double-bit dirty data")
        await clear_errors(env)

        # Eight misses to the set leave the poisoned way where it is
        for tag in range(2, 10):
            await make_resident(env, cache, set_index, tag, dirty=tag % 2 == 0, rng=rng, client=tag % NUM_CLIENTS)
        late = env.read(cache, 4, index, expect_fixed=True)
        await env.wait_done([late], 300)
        assert late.status == ST_POISONED, f"{cache}: the poisoned line answered {late.status} after the misses"
        assert not [w for w in env.writeback_log if w.cache == cache and w.line == line], \
            f"{cache} line {line:#x} was written back after it was poisoned"
        record = await read_record(env)
        assert not record.valid, f"{cache}: the poisoned line was counted as a new error: {record.describe()}"
    await settle_and_check(env)


@cocotb.test()
async def test_double_bit_dirty_miss_behind(dut):
    """A miss to a full set granted one to three cycles after the read that poisons a dirty line must not evict it."""
    env, inject = await ecc_bring_up(dut, "test_double_bit_dirty_miss_behind", seed=216)
    rng = random.Random(216)
    cache = "qpc"
    cfg = CONFIGS[cache]
    for number, gap in enumerate((1, 2, 3)):
        set_index = 60 + number
        line = await make_resident(env, cache, set_index, 1, dirty=True, rng=rng)

        # The other three ways wait for their fills, so the poisoned way is the only one a miss could take
        others = [cfg.line_from(set_index, tag) for tag in (2, 3, 4)]
        for other in others:
            env.core.delay_reads(env.line_matcher(cache, other), 600)
        fills = [env.read(cache, 3 + n, other) for n, other in enumerate(others)]
        await env.wait_for(lambda: all(p.grant is not None for p in fills), 100, "the three misses")
        await env.cycles(5)
        await at_falling_edge(env)
        inject.flip_data(cache, set_index, 0, rng.randrange(granules(cache)), pick(rng, DATA_LAYOUT.width, 2))
        env.model[cache].ecc_poison(line, env.cycle + 1)
        env.model[cache].events.ecc_found("ecc_uncorrected")
        start = env.cycle + 6
        first = env.read(cache, 0, line, not_before=start, expect_fixed=True)
        miss = env.read(cache, 1, cfg.line_from(set_index, 5), not_before=start + gap)
        later = [env.read(cache, 2, line, not_before=start + 10, expect_fixed=True),
                 env.read(cache, 2, line, not_before=start + 800, expect_fixed=True)]
        await env.wait_done([first, miss] + later + fills, 3000, f"gap {gap}")
        assert miss.grant - first.grant == gap, f"the miss was granted {miss.grant - first.grant} cycles after the read"
        assert [p.status for p in [first] + later] == [ST_POISONED] * 3, \
            f"gap {gap}: statuses {[p.status for p in [first] + later]} for the poisoned line"
        assert not [w for w in env.writeback_log if w.cache == cache and w.line == line], \
            f"gap {gap}: the poisoned line {line:#x} was written back"
        await clear_errors(env)
    await settle_and_check(env)


@cocotb.test()
async def test_double_bit_dirty_victim(dut):
    """A double-bit error first found when its dirty line is read as a victim: never written back, then poisoned."""
    env, inject = await ecc_bring_up(dut, "test_double_bit_dirty_victim", seed=217)
    rng = random.Random(217)
    for number, cache in enumerate(("qpc", "mpt")):
        cfg = CONFIGS[cache]
        set_index = 110 + number
        line = await make_resident(env, cache, set_index, 1, dirty=True, rng=rng)
        for tag in (2, 3, 4):
            await make_resident(env, cache, set_index, tag, dirty=False, rng=rng)
        await at_falling_edge(env)
        inject.flip_data(cache, set_index, 0, rng.randrange(granules(cache)), pick(rng, DATA_LAYOUT.width, 2))

        # After four allocations in turn the tree PLRU points at way 0
        await make_resident(env, cache, set_index, 5, dirty=False, rng=rng, client=1)
        await env.cycles(20)
        env.model[cache].ecc_poison(line, env.cycle)
        env.model[cache].events.ecc_found("ecc_uncorrected")
        coverage.ecc_event(cache, "data", "double", "request", "dirty")
        await expect_record(env, cache, ERR_ECC_DOUBLE, line << cfg.offset_bits, overflow=0,
                            what=f"{cache} double-bit error in a dirty victim")
        await clear_errors(env)
        later = [env.read(cache, 2, line << cfg.offset_bits, expect_fixed=True),
                 env.write(cache, 3, line << cfg.offset_bits, random_entry(rng, cache), full_mask(cache),
                           expect_fixed=True)]
        await env.wait_done(later, 200, f"{cache} requests to the lost victim")
        assert [p.status for p in later] == [ST_POISONED] * 2, [p.status for p in later]
        await env.cycles(600)
        assert not [w for w in env.writeback_log if w.cache == cache and w.line == line], \
            f"{cache} line {line:#x} was written back with a double-bit error"
    await settle_and_check(env)


@cocotb.test()
async def test_double_bit_tag(dut):
    """Two flipped bits in a way's tag drop the way. A dirty way's data is lost and the host copy is read again."""
    env, inject = await ecc_bring_up(dut, "test_double_bit_tag", seed=205)
    rng = random.Random(205)
    for number, cache in enumerate(("qpc", "cqc", "mpt", "mtt")):
        cfg = CONFIGS[cache]
        for dirty in (False, True):
            set_index = 50 + 2 * number + dirty
            lines = [await make_resident(env, cache, set_index, tag, dirty=dirty and tag == 2, rng=rng)
                     for tag in (1, 2, 3)]
            line = lines[1]
            await at_falling_edge(env)
            inject.flip_tag(cache, set_index, 1, pick(rng, tag_layout(cache).width, 2))
            if dirty:
                env.model[cache].ecc_drop_dirty(line)
            env.model[cache].events.way_dropped(set_index)
            reads = reads_of(env, cache, line)
            pending = env.read(cache, 1, line << cfg.offset_bits)
            await env.wait_done([pending], 3000, f"{cache} read of a line whose tag has a double-bit error")
            assert pending.status == ST_OK
            assert reads_of(env, cache, line) == reads + 1, f"{cache} line {line:#x} was not read from the host"
            env.model[cache].events.ecc_found("ecc_uncorrected")
            coverage.ecc_event(cache, "tag", "double", "request", "dirty" if dirty else "clean")
            await expect_record(env, cache, ERR_ECC_DOUBLE, set_index, overflow=0,
                                what=f"{cache} double-bit tag, {'dirty' if dirty else 'clean'} way")
            await clear_errors(env)
            for other in (lines[0], lines[2]):
                await hit(env, cache, other << cfg.offset_bits, what=f"{cache} hit on another way of the set")
    await settle_and_check(env)


@cocotb.test()
async def test_error_beside_pending_chain(dut):
    """Tag and data errors in way 0 while a chain with a write waits for its fill in way 1 of the same set."""
    env, inject = await ecc_bring_up(dut, "test_error_beside_pending_chain", seed=206)
    rng = random.Random(206)
    for cache in ("qpc", "mtt"):
        cfg = CONFIGS[cache]
        set_index = 60
        resident = await make_resident(env, cache, set_index, 1, dirty=False, rng=rng)
        pending_line = cfg.line_from(set_index, 2)
        env.core.delay_reads(env.line_matcher(cache, pending_line), 1500)
        chain = [env.read(cache, 0, pending_line << cfg.offset_bits),
                 env.write(cache, 1, pending_line << cfg.offset_bits, random_entry(rng, cache),
                           rng.getrandbits(cfg.entry_bytes)),
                 env.read(cache, 2, pending_line << cfg.offset_bits)]
        await env.wait_for(lambda: all(p.grant is not None for p in chain), 100, "the chain's grants")
        await env.cycles(30)

        await at_falling_edge(env)
        inject.flip_tag(cache, set_index, 0, pick(rng, tag_layout(cache).width, 1))
        inject.flip_data(cache, set_index, 0, rng.randrange(granules(cache)), pick(rng, DATA_LAYOUT.width, 1))
        await hit(env, cache, resident << cfg.offset_bits, client=3, what=f"{cache} hit beside the pending chain")
        env.model[cache].events.ecc_found("ecc_corrected", 2)
        await env.cycles(SETTLE)

        # A double-bit tag error in way 0 with the chain still waiting
        await at_falling_edge(env)
        inject.flip_tag(cache, set_index, 0, pick(rng, tag_layout(cache).width, 2))
        env.model[cache].events.way_dropped(set_index)
        env.model[cache].events.ecc_found("ecc_uncorrected")
        again = env.read(cache, 4, resident << cfg.offset_bits)
        await env.wait_done([again], 3000, f"{cache} refetch of the dropped way")
        assert not any(p.done for p in chain), "the chain was answered before its delayed fill"
        await env.wait_done(chain, 3000, f"{cache} chain beside the errors")
        assert all(p.status == ST_OK for p in chain)
        await hit(env, cache, pending_line << cfg.offset_bits, client=5, what=f"{cache} hit on the installed line")
        record = await read_record(env)
        assert record.valid and record.overflow and record.kind == ERR_ECC_SINGLE, record.describe()
        await clear_errors(env)
    coverage.ecc_case_event("chain on neighbour way")
    await settle_and_check(env)


@cocotb.test()
async def test_single_bit_masked_merge(dut):
    """A byte-masked write hit on a granule with a flipped bit merges into the corrected data."""
    env, inject = await ecc_bring_up(dut, "test_single_bit_masked_merge", seed=207)
    rng = random.Random(207)
    for cache in ("qpc", "cqc", "mtt"):
        cfg = CONFIGS[cache]
        for dirty in (False, True):
            set_index = 70 + dirty
            line = await make_resident(env, cache, set_index, 1, dirty, rng)
            granule = rng.randrange(granules(cache))
            await at_falling_edge(env)
            inject.flip_data(cache, set_index, 0, granule, pick(rng, DATA_LAYOUT.width, 1))

            # The write takes half the bytes of the flipped granule's entry and leaves the rest
            entry = (granule * 8) // cfg.entry_bytes
            first = granule * 8 - entry * cfg.entry_bytes
            mask = sum(1 << (first + byte) for byte in range(0, 8, 2)) | (rng.getrandbits(cfg.entry_bytes) & ~(
                0xFF << first))
            index = (line << cfg.offset_bits) | entry
            write = env.write(cache, 2, index, random_entry(rng, cache), mask, expect_fixed=True)
            await env.wait_done([write], 200, f"{cache} masked write on the flipped granule")
            assert write.status == ST_OK and write.latency == 5
            env.model[cache].events.ecc_found("ecc_corrected")
            await env.cycles(SETTLE)
            await hit(env, cache, index, client=4, what=f"{cache} read after the merge")
            stored = inject.stored_line(cache, set_index, 0)
            assert stored == env.model[cache].lines[line].value, f"{cache} line {line:#x}: the bank holds data " \
                                                                 f"other than the merged line"
            await clear_errors(env)
    coverage.ecc_case_event("masked merge")
    await settle_and_check(env)


@cocotb.test()
async def test_single_bit_several_granules(dut):
    """One flipped bit in each of several granules of one line: all corrected in one hit, each counted."""
    env, inject = await ecc_bring_up(dut, "test_single_bit_several_granules", seed=208)
    rng = random.Random(208)
    for cache, count in (("qpc", 9), ("mpt", granules("mpt"))):
        cfg = CONFIGS[cache]
        set_index = 80
        line = await make_resident(env, cache, set_index, 1, dirty=cache == "qpc", rng=rng)
        chosen = sorted(rng.sample(range(granules(cache)), count))
        await at_falling_edge(env)
        for granule in chosen:
            inject.flip_data(cache, set_index, 0, granule, pick(rng, DATA_LAYOUT.width, 1))
        await hit(env, cache, line << cfg.offset_bits, what=f"{cache} hit on granules {chosen}")
        env.model[cache].events.ecc_found("ecc_corrected", count)
        await env.cycles(SETTLE)
        assert inject.stored_line(cache, set_index, 0) == env.model[cache].lines[line].value, \
            f"{cache} line {line:#x} not corrected in the bank"
        await expect_record(env, cache, ERR_ECC_SINGLE, line << cfg.offset_bits, what=f"{cache} several granules")
        await clear_errors(env)
    coverage.ecc_case_event("several granules")
    await settle_and_check(env)


@cocotb.test()
async def test_hit_latency_with_errors(dut):
    """Six clients hit six lines in consecutive cycles, each line with a corrected error, all at t+5."""
    env, inject = await ecc_bring_up(dut, "test_hit_latency_with_errors", seed=209)
    rng = random.Random(209)
    cache = "cqc"
    cfg = CONFIGS[cache]
    lines = [await make_resident(env, cache, 90 + n, 1, dirty=n % 2 == 1, rng=rng) for n in range(NUM_CLIENTS)]
    await at_falling_edge(env)
    for number, line in enumerate(lines):
        if number % 3 == 2:
            inject.flip_tag(cache, cfg.set_of_line(line), 0, pick(rng, tag_layout(cache).width, 1))
        else:
            inject.flip_data(cache, cfg.set_of_line(line), 0, rng.randrange(granules(cache)),
                             pick(rng, DATA_LAYOUT.width, 1))
    start = env.cycle + 4
    pendings = [env.read(cache, n, line << cfg.offset_bits, not_before=start, expect_fixed=True)
                for n, line in enumerate(lines)]
    await env.wait_done(pendings, 300, "the hits")
    assert all(p.status == ST_OK and p.latency == 5 for p in pendings), \
        [(p.status, p.latency) for p in pendings]
    env.model[cache].events.ecc_found("ecc_corrected", len(lines))

    # Tag errors are found a stage ahead of data errors, so the first recorded need not be the first granted
    indices = [cfg.set_of_line(line) if n % 3 == 2 else line << cfg.offset_bits for n, line in enumerate(lines)]
    record = await read_record(env)
    assert record.valid and record.overflow and record.kind == ERR_ECC_SINGLE and record.cache == cfg.ctx \
        and record.index in indices, f"six corrected hits: {record.describe()}, indices {indices}"
    await clear_errors(env)
    coverage.ecc_case_event("hit at t+5")
    await settle_and_check(env)


@cocotb.test()
async def test_scrubber_double_bit_dirty(dut):
    """The scrubber finds a double-bit error in a dirty line with no request, and later requests get ST_POISONED."""
    env, inject = await ecc_bring_up(dut, "test_scrubber_double_bit_dirty", seed=210)
    rng = random.Random(210)
    cache = "srqc"
    cfg = CONFIGS[cache]
    set_index = 100
    line = await make_resident(env, cache, set_index, 1, dirty=True, rng=rng)
    clean = await make_resident(env, cache, set_index + 3, 1, dirty=False, rng=rng)
    await at_falling_edge(env)
    inject.flip_data(cache, set_index, 0, 3, pick(rng, DATA_LAYOUT.width, 2))
    inject.flip_data(cache, set_index + 3, 0, 5, pick(rng, DATA_LAYOUT.width, 2))
    interval = 4
    await set_scrub_interval(env, interval)
    seen = await wait_record(env, cfg.sets * interval * 2 + 200, poll=8)
    assert seen is not None, f"the scrubber at interval {interval} found nothing in {cfg.sets * interval * 2} cycles"
    await env.cycles(cfg.sets * interval + 50)
    await set_scrub_interval(env, 0)
    env.model[cache].ecc_poison(line, env.cycle)
    env.model[cache].events.ecc_found("ecc_uncorrected", 2)
    env.model[cache].events.way_dropped(set_index + 3)
    coverage.ecc_event(cache, "data", "double", "scrubber", "dirty")
    coverage.ecc_event(cache, "data", "double", "scrubber", "clean")
    record = await read_record(env)
    assert record.valid and record.overflow and record.kind == ERR_ECC_DOUBLE and record.cache == cfg.ctx \
        and record.index in (line << cfg.offset_bits, clean << cfg.offset_bits), \
        f"after the scrubber found two double-bit errors: {record.describe()}"
    poisoned = env.read(cache, 0, line << cfg.offset_bits, expect_fixed=True)
    refetched = env.read(cache, 1, clean << cfg.offset_bits)
    await env.wait_done([poisoned, refetched], 3000)
    assert poisoned.status == ST_POISONED and refetched.status == ST_OK
    assert reads_of(env, cache, clean) == 2, "the clean line the scrubber dropped was not read again"
    await clear_errors(env)
    await settle_and_check(env)


@cocotb.test()
async def test_scrub_interval(dut):
    """SCRUB_INTERVAL resets to zero, zero stops the scrubber, and a set is read every interval cycles."""
    env, inject = await ecc_bring_up(dut, "test_scrub_interval", seed=211)
    rng = random.Random(211)
    cache = "srqc"
    cfg = CONFIGS[cache]
    assert await scrub_interval(env) == 0, "SCRUB_INTERVAL is not zero after reset"
    first, second = 10, 70
    lines = [await make_resident(env, cache, set_index, 1, dirty=set_index == second, rng=rng)
             for set_index in (first, second)]
    await at_falling_edge(env)
    flipped = {}
    for set_index in (first, second):
        flipped[set_index] = inject.granule_codeword(cache, set_index, 0, 1)
        inject.flip_data(cache, set_index, 0, 1, pick(rng, DATA_LAYOUT.width, 1))

    # Stopped: nothing is found, and the flipped bits stay
    await idle(env, 3 * cfg.sets * 8)
    record = await read_record(env)
    assert not record.valid, f"the scrubber ran with SCRUB_INTERVAL 0: {record.describe()}"
    for set_index in (first, second):
        assert inject.granule_codeword(cache, set_index, 0, 1) != flipped[set_index]
    coverage.ecc_case_event("scrubber stopped")

    interval = 6
    await set_scrub_interval(env, interval)
    env.last_progress = env.cycle
    found = {}
    for _ in range(2):
        cycle = await wait_record(env, cfg.sets * interval + 100, poll=0)
        assert cycle is not None, "the scrubber did not reach both sets"
        record = await read_record(env)
        set_index = cfg.set_of_line(record.index >> cfg.offset_bits)
        found[set_index] = cycle
        await clear_errors(env)
    await set_scrub_interval(env, 0)
    assert set(found) == {first, second}, found
    later, earlier = (second, first) if found[second] > found[first] else (first, second)
    gap = found[later] - found[earlier]
    expected = ((later - earlier) % cfg.sets) * interval
    assert abs(gap - expected) <= interval + 12, \
        f"sets {earlier} and {later} were scrubbed {gap} cycles apart, expected about {expected} at interval {interval}"
    await env.cycles(SETTLE)
    for set_index in (first, second):
        assert inject.granule_codeword(cache, set_index, 0, 1) == flipped[set_index], \
            f"set {set_index} not corrected in the bank by the scrubber"
    env.model[cache].events.ecc_found("ecc_corrected", 2)
    coverage.ecc_event(cache, "data", "single", "scrubber", "clean")
    coverage.ecc_event(cache, "data", "single", "scrubber", "dirty")
    coverage.ecc_case_event("scrubber interval")
    env.dut._log.info(f"scrubber interval {interval}: sets {earlier} and {later} found {gap} cycles apart")
    await settle_and_check(env)


@cocotb.test()
async def test_scrub_first_period(dut):
    """Every cache reads a set in the first period after SCRUB_INTERVAL is written, and one in each period after.

    A scrubber takes the first cycle of a period in which nothing is granted,
    which with every cache idle comes a cycle or two into the period. The
    single-bit errors placed in sets 0 and 4 of each cache must therefore be
    corrected in their banks within 200 cycles and within about five periods.
    """
    env, inject = await ecc_bring_up(dut, "test_scrub_first_period", seed=219)
    rng = random.Random(219)
    sets = (0, 4)
    flipped = {}
    for cache in CONFIGS:
        for set_index in sets:
            await make_resident(env, cache, set_index, 1, dirty=False, rng=rng)
    await at_falling_edge(env)
    for cache in CONFIGS:
        for set_index in sets:
            flipped[cache, set_index] = inject.granule_codeword(cache, set_index, 0, 1)
            inject.flip_data(cache, set_index, 0, 1, pick(rng, DATA_LAYOUT.width, 1))

    def uncorrected(set_index):
        return [cache for cache in CONFIGS
                if inject.granule_codeword(cache, set_index, 0, 1) != flipped[cache, set_index]]

    interval = 1000
    written = env.cycle
    await set_scrub_interval(env, interval)
    env.last_progress = env.cycle
    await idle(env, 200)
    first = uncorrected(0)
    for _ in range(5):
        await idle(env, interval)
    later = uncorrected(4)
    await set_scrub_interval(env, 0)
    assert not first, (f"set 0 of {first} not corrected within 200 cycles of SCRUB_INTERVAL {interval} "
                       f"written in cycle {written}")
    assert not later, f"set 4 of {later} not corrected within five periods of {interval} cycles"
    for cache in CONFIGS:
        env.model[cache].events.ecc_found("ecc_corrected", len(sets))
    await clear_errors(env)
    await settle_and_check(env)


@cocotb.test()
async def test_scrubber_locked_line(dut):
    """The scrubber corrects a tag and a data flip in a locked QPC line, and the owner's requests stay at t+5."""
    env, inject = await ecc_bring_up(dut, "test_scrubber_locked_line", seed=214)
    rng = random.Random(214)
    cache = "qpc"
    set_index = 37
    line = await make_resident(env, cache, set_index, 1, dirty=False, rng=rng)
    lock = env.read_lock(2, line, expect_fixed=True)
    await env.wait_done([lock], 100, "the read-lock")
    assert lock.status == ST_OK and lock.latency == 5
    await env.cycles(SETTLE)
    tag_before = inject.tag_codeword(cache, set_index, 0)
    await at_falling_edge(env)
    inject.flip_tag(cache, set_index, 0, pick(rng, tag_layout(cache).width, 1))
    inject.flip_data(cache, set_index, 0, 7, pick(rng, DATA_LAYOUT.width, 1))
    await set_scrub_interval(env, 6)
    seen = await wait_record(env, CONFIG_SETS[cache] * 6 + 200, poll=8)
    assert seen is not None, "the scrubber did not find the flips in the locked line"
    await env.cycles(SETTLE)
    await set_scrub_interval(env, 0)
    assert inject.tag_codeword(cache, set_index, 0) == tag_before, "the locked way's tag was not corrected"
    assert inject.stored_line(cache, set_index, 0) == env.model[cache].lines[line].value, \
        "the locked line was not corrected in its bank"
    env.model[cache].events.ecc_found("ecc_corrected", 2)
    coverage.ecc_event(cache, "tag", "single", "scrubber", "clean")
    record = await read_record(env)
    assert record.valid and record.kind == ERR_ECC_SINGLE and record.index in (set_index, line), record.describe()
    await clear_errors(env)

    owner = env.write(cache, 2, line, random_entry(rng, cache), rng.getrandbits(CONFIGS[cache].entry_bytes),
                      expect_fixed=True)
    await env.wait_done([owner], 100, "the owner's write")
    unlock = env.write_unlock(2, line, random_entry(rng, cache), rng.getrandbits(CONFIGS[cache].entry_bytes))
    await env.wait_done([unlock], 200, "the write-unlock")
    assert owner.status == ST_OK and unlock.status == ST_OK
    await settle_and_check(env)


async def inject_during(env, inject, rng, targets, period, stop):
    """Flip one bit of a random tag field or data granule of the given sets every period cycles or so."""
    used = set()
    flips = {cache: 0 for cache in targets}
    first = {}
    while not stop():
        await env.cycles(rng.randint(period // 2, period + period // 2))
        cache = rng.choice(list(targets))
        set_index = rng.choice(targets[cache])
        way = rng.randrange(WAYS)
        granule = None if rng.random() < 0.3 else rng.randrange(granules(cache))
        if (cache, set_index, way, granule) in used:
            continue
        used.add((cache, set_index, way, granule))
        await at_falling_edge(env)
        if granule is None:
            inject.flip_tag(cache, set_index, way, pick(rng, tag_layout(cache).width, 1))
        else:
            inject.flip_data(cache, set_index, way, granule, pick(rng, DATA_LAYOUT.width, 1))
        env.model[cache].events.ecc_possible("ecc_corrected")
        flips[cache] += 1
        first.setdefault(cache, (env.cycle, len(env.model[cache].events.requests)))
    return flips, first


def recount_allowance(env, cache, flips, first, interval):
    """Reads that may find a flip again: a correction can be skipped while the write queue is busy."""
    cycle, requests = first
    reads = len(env.model[cache].events.requests) - requests + (env.cycle - cycle) // max(interval, 6)
    return reads * min(flips, granules(cache) + WAYS)


async def sweep_until_clean(env, caches, most=8):
    """Full scrubber sweeps of the idle block until one finds nothing new; the ECC counters after each.

    A sweep corrects at least one word of every set it finds in error, since
    a correction is skipped only while another write of the cache is queued.
    """
    longest = max(CONFIG_SETS[cache] for cache in caches) * WAYS * 6 + 200
    await set_scrub_interval(env, 6)
    counts = []
    while len(counts) < most and (len(counts) < 2 or counts[-1] != counts[-2]):
        await idle(env, longest)
        sweep = {}
        for cache in caches:
            read = await read_counters(env, cache)
            sweep[cache] = (read["ecc_corrected"], read["ecc_uncorrected"])
        counts.append(sweep)
    await set_scrub_interval(env, 0)
    return counts


@cocotb.test()
async def test_ecc_random_mix(dut):
    """The random mix on three caches with single-bit flips injected in the crowded sets and the scrubber running."""
    interval = 24
    env, inject = await ecc_bring_up(dut, "test_ecc_random_mix", seed=212, interval=interval)
    rng = random.Random(212)
    env.host.set_backpressure(0.2)
    env.set_all_response_ready(0.8)
    targets = {}
    pendings = []
    for cache in ("qpc", "cqc", "mtt"):
        lines = conflict_lines(cache, 4, 6, first_set=rng.randrange(16))
        targets[cache] = sorted({CONFIGS[cache].set_of_line(line) for line in lines})
        pendings += random_traffic(env, cache, rng, 220, lines, write_ratio=0.45, gap=(0, 4))
    task = cocotb.start_soon(inject_during(env, inject, random.Random(213), targets, 30,
                                           lambda: all(p.done for p in pendings)))
    await env.wait_done(pendings, 40000, "the mix")
    flips, first = await task
    await env.drain()
    env.dut._log.info(f"single-bit flips injected: {flips}")
    assert sum(flips.values()) >= 20, f"only {flips} flips were injected"
    for cache in first:
        env.model[cache].events.ecc_possible("ecc_corrected",
                                             recount_allowance(env, cache, flips[cache], first[cache], interval))

    # Sweeps of the idle block find what is left, until one finds nothing
    counts = await sweep_until_clean(env, list(targets))
    env.dut._log.info(f"ECC counters (corrected, uncorrected) after each idle sweep: {counts}")
    assert counts[-1] == counts[-2], f"sweeps of the idle block kept finding errors: {counts}"
    for cache in targets:
        env.model[cache].events.ecc_possible("ecc_corrected", flips[cache] * len(counts))
    coverage.ecc_case_event("random mix")
    await settle_and_check(env)


@cocotb.test()
async def test_ecc_random_mix_double(dut):
    """The random mix over sets that hold a poisoned dirty line and a dirty line lost to a double-bit tag error."""
    interval = 24
    env, inject = await ecc_bring_up(dut, "test_ecc_random_mix_double", seed=215, interval=0)
    rng = random.Random(215)
    env.host.set_backpressure(0.2)
    env.set_all_response_ready(0.8)
    pendings = []
    for cache in ("qpc", "srqc"):
        cfg = CONFIGS[cache]
        events = env.model[cache].events
        poisoned = await make_resident(env, cache, 100, 1, dirty=True, rng=rng)
        lost = await make_resident(env, cache, 101, 1, dirty=True, rng=rng)
        await at_falling_edge(env)
        inject.flip_data(cache, 100, 0, rng.randrange(granules(cache)), pick(rng, DATA_LAYOUT.width, 2))
        inject.flip_tag(cache, 101, 0, pick(rng, tag_layout(cache).width, 2))
        env.model[cache].ecc_poison(poisoned, env.cycle + 1)
        env.model[cache].ecc_drop_dirty(lost)
        events.way_dropped(101)
        events.ecc_found("ecc_uncorrected", 2)

        # Both errors are found before the mix, so that no miss takes either way as a dirty victim first
        found = [env.read(cache, 0, poisoned << cfg.offset_bits, expect_fixed=True),
                 env.read(cache, 1, lost << cfg.offset_bits)]
        await env.wait_done(found, 3000, f"{cache} reads of the two lines")
        assert found[0].status == ST_POISONED and found[1].status == ST_OK
        await clear_errors(env)

        # The scrubber may find the poisoned line again on every pass
        events.ecc_possible("ecc_uncorrected", 3000 // (cfg.sets * 6) + 40000 // (cfg.sets * interval) + 2)
        coverage.ecc_event(cache, "data", "double", "request", "dirty")
        coverage.ecc_event(cache, "tag", "double", "request", "dirty")
        lines = conflict_lines(cache, 2, 6, first_set=100)
        pendings += random_traffic(env, cache, rng, 250, lines, write_ratio=0.45, gap=(0, 4))
    await set_scrub_interval(env, interval)
    await env.wait_done(pendings, 40000, "the mix")
    await env.drain()
    await set_scrub_interval(env, 0)
    for cache in ("qpc", "srqc"):
        statuses = [p.status for p in pendings if p.cache == cache
                    and CONFIGS[cache].line_of(p.index) == CONFIGS[cache].line_from(100, 1)]
        assert statuses and set(statuses) == {ST_POISONED}, f"{cache} poisoned line answered {statuses}"
    coverage.ecc_case_event("random mix")
    await settle_and_check(env)


@cocotb.test()
async def test_scrubber_first_and_last_granule(dut):
    """The scrubber alone corrects one flip in granule 0, one in the last granule and one in each, counting each."""
    env, inject = await ecc_bring_up(dut, "test_scrubber_first_and_last_granule", seed=218)
    rng = random.Random(218)
    interval = 4
    for number, cache in enumerate(("srqc", "qpc")):
        cfg = CONFIGS[cache]
        last = granules(cache) - 1
        for step, chosen in enumerate(((0,), (last,), (0, last))):
            set_index = 40 + 3 * number + step
            dirty = step == 1
            line = await make_resident(env, cache, set_index, 1, dirty=dirty, rng=rng)
            before = {granule: inject.granule_codeword(cache, set_index, 0, granule) for granule in chosen}
            counted = await read_counters(env, cache)
            await at_falling_edge(env)
            for granule in chosen:
                inject.flip_data(cache, set_index, 0, granule, pick(rng, DATA_LAYOUT.width, 1))

            # A second sweep after the first finding must add nothing, since the first wrote the line back.
            # A sweep scrubs one line per period, every set and way, and intervals below 6 act as 6.
            sweep = cfg.sets * WAYS * max(interval, 6)
            await set_scrub_interval(env, interval)
            seen = await wait_record(env, sweep * 2 + 200, poll=8)
            assert seen is not None, f"{cache} granules {chosen}: the scrubber found nothing in two sweeps"
            await idle(env, sweep + 50)
            await set_scrub_interval(env, 0)
            await idle(env, SETTLE)

            env.model[cache].events.ecc_found("ecc_corrected", len(chosen))
            counts = await read_counters(env, cache)
            assert counts["ecc_corrected"] - counted["ecc_corrected"] == len(chosen), \
                f"{cache} line {line:#x} granules {chosen}: ECC corrected went from {counted['ecc_corrected']} " \
                f"to {counts['ecc_corrected']}, expected {len(chosen)} more"
            assert counts["ecc_uncorrected"] == counted["ecc_uncorrected"], \
                f"{cache} granules {chosen}: ECC uncorrected moved to {counts['ecc_uncorrected']}"
            for granule in chosen:
                assert inject.granule_codeword(cache, set_index, 0, granule) == before[granule], \
                    f"{cache} line {line:#x} granule {granule} not corrected in the bank by the scrubber"
            await expect_record(env, cache, ERR_ECC_SINGLE, line << cfg.offset_bits,
                                overflow=0 if len(chosen) == 1 else None,
                                what=f"{cache} scrubbed granules {chosen}")
            await clear_errors(env)
            coverage.ecc_event(cache, "data", "single", "scrubber", "dirty" if dirty else "clean")
        coverage.ecc_case_event("scrubbed first and last granule")
    await settle_and_check(env)


def partial_mask(rng, cache):
    """A byte mask that writes some bytes of the entry and keeps others."""
    return (rng.getrandbits(CONFIGS[cache].entry_bytes) | 1) & ~2


@cocotb.test()
async def test_double_bit_clean_masked_write(dut):
    """A byte-masked write hit on a clean line with a double-bit error is applied to the refetched line."""
    env, inject = await ecc_bring_up(dut, "test_double_bit_clean_masked_write", seed=219)
    rng = random.Random(219)
    for number, cache in enumerate(("qpc", "srqc", "mtt")):
        cfg = CONFIGS[cache]
        set_index = 120 + number
        line = await clean_with_double(env, inject, rng, cache, set_index)
        env.model[cache].ecc_refetch(line)
        log_start = len(env.fill_log)
        index = (line << cfg.offset_bits) | rng.randrange(cfg.entries_per_line)
        write = env.write(cache, 1, index, random_entry(rng, cache), partial_mask(rng, cache))
        await env.wait_done([write], 3000, f"{cache} masked write on a clean line with a double-bit error")
        expect_refetch(env, cache, line, log_start, [write], f"{cache} masked write")
        coverage.ecc_event(cache, "data", "double", "request", "clean")
        await expect_record(env, cache, ERR_ECC_DOUBLE, line << cfg.offset_bits, overflow=0,
                            what=f"{cache} double-bit error under a masked write")
        await clear_errors(env)

        # The refetch took the lowest invalid way, which is the dropped way 0
        await hit(env, cache, index, client=3, what=f"{cache} read of the merged entry")
        await env.cycles(SETTLE)
        assert inject.stored_line(cache, set_index, 0) == env.model[cache].lines[line].value, \
            f"{cache} line {line:#x}: the bank does not hold the host line merged with the write"
    coverage.ecc_case_event("refetch masked write")
    await settle_and_check(env)


@cocotb.test()
async def test_double_bit_clean_request_behind(dut):
    """A write one to three cycles behind the read that finds a clean line's double-bit error, then a hit beside it."""
    env, inject = await ecc_bring_up(dut, "test_double_bit_clean_request_behind", seed=220)
    rng = random.Random(220)
    for cache in ("qpc", "mpt"):
        cfg = CONFIGS[cache]
        for number, gap in enumerate((1, 2, 3)):
            set_index = 130 + number
            line = await make_resident(env, cache, set_index, 1, dirty=False, rng=rng)
            neighbour = await make_resident(env, cache, set_index, 2, dirty=False, rng=rng)
            await at_falling_edge(env)
            inject.flip_data(cache, set_index, 0, rng.randrange(granules(cache)), pick(rng, DATA_LAYOUT.width, 2))

            # Requests right behind take the line from the pipeline and do not count the error again
            env.model[cache].ecc_refetch(line)
            log_start = len(env.fill_log)
            start = env.cycle + 4
            index = line << cfg.offset_bits
            first = env.read(cache, 0, index, not_before=start)
            behind = env.write(cache, 1, index, random_entry(rng, cache), partial_mask(rng, cache),
                               not_before=start + gap)
            beside = env.read(cache, 2, neighbour << cfg.offset_bits, not_before=start + gap + 1, expect_fixed=True)
            later = env.read(cache, 3, index, not_before=start + gap + 2)
            await env.wait_done([first, behind, beside, later], 3000, f"{cache} gap {gap}")
            assert behind.grant - first.grant == gap, \
                f"{cache}: the write was granted {behind.grant - first.grant} cycles after the read, not {gap}"
            assert beside.status == ST_OK and beside.latency == 5, \
                f"{cache} gap {gap}: hit on way 1 beside the error answered {beside.status} at t+{beside.latency}"
            expect_refetch(env, cache, line, log_start, [first, behind, later], f"{cache} gap {gap}")
            coverage.ecc_event(cache, "data", "double", "request", "clean")
            await expect_record(env, cache, ERR_ECC_DOUBLE, index, overflow=0, what=f"{cache} gap {gap}")
            await clear_errors(env)
    coverage.ecc_case_event("refetch request behind")
    await settle_and_check(env)


@cocotb.test()
async def test_double_bit_clean_many_readers(dut):
    """Six clients read a clean line with a double-bit error in consecutive cycles, and one refetch answers all."""
    env, inject = await ecc_bring_up(dut, "test_double_bit_clean_many_readers", seed=221)
    rng = random.Random(221)
    for cache in ("qpc", "mtt"):
        cfg = CONFIGS[cache]
        line = await clean_with_double(env, inject, rng, cache, 140)
        env.model[cache].ecc_refetch(line)
        log_start = len(env.fill_log)
        start = env.cycle + 4
        readers = [env.read(cache, n, (line << cfg.offset_bits) | (n % cfg.entries_per_line), not_before=start)
                   for n in range(NUM_CLIENTS)]
        await env.wait_done(readers, 3000, f"{cache} six readers")
        grants = sorted(p.grant for p in readers)
        assert grants == list(range(grants[0], grants[0] + NUM_CLIENTS)), f"{cache}: grants in cycles {grants}"
        expect_refetch(env, cache, line, log_start, readers, f"{cache} six readers")
        coverage.ecc_event(cache, "data", "double", "request", "clean")
        await expect_record(env, cache, ERR_ECC_DOUBLE, line << cfg.offset_bits, overflow=0,
                            what=f"{cache} six readers")
        await clear_errors(env)
        await hit(env, cache, line << cfg.offset_bits, what=f"{cache} hit after the refetch")
    coverage.ecc_case_event("refetch many readers")
    await settle_and_check(env)


@cocotb.test()
async def test_double_bit_clean_read_lock(dut):
    """A read-lock hit on a clean QPC line with a double-bit error is answered ST_OK after a refetch and holds the lock."""
    env, inject = await ecc_bring_up(dut, "test_double_bit_clean_read_lock", seed=222)
    rng = random.Random(222)
    cache = "qpc"
    line = await clean_with_double(env, inject, rng, cache, 150)
    env.model[cache].ecc_refetch(line)
    log_start = len(env.fill_log)
    lock = env.read_lock(1, line)
    other = env.write(cache, 2, line, random_entry(rng, cache), partial_mask(rng, cache), not_before=env.cycle + 4)
    await env.wait_done([lock], 3000, "the read-lock")
    expect_refetch(env, cache, line, log_start, [lock], "read-lock")
    assert other.grant is not None and other.grant > lock.grant, "the other client's write was not granted after it"
    assert not other.done, f"client 2's write was answered {other.status} while client 1 held the lock"
    coverage.ecc_event(cache, "data", "double", "request", "clean")
    await expect_record(env, cache, ERR_ECC_DOUBLE, line, overflow=0, what="read-lock on a clean line")
    await clear_errors(env)

    owner = env.write(cache, 1, line, random_entry(rng, cache), partial_mask(rng, cache), expect_fixed=True)
    await env.wait_done([owner], 200, "the owner's write")
    assert owner.status == ST_OK and owner.latency == 5, f"owner's write {owner.status} at t+{owner.latency}"
    unlock = env.write_unlock(1, line, random_entry(rng, cache), partial_mask(rng, cache))
    await env.wait_done([unlock, other], 600, "the unlock and the write behind the lock")
    assert unlock.status == ST_OK and other.status == ST_OK, (unlock.status, other.status)
    assert other.rsp_cycle > unlock.grant, "the write behind the lock was answered before the unlock"
    coverage.ecc_case_event("refetch read-lock")
    await settle_and_check(env)


@cocotb.test()
async def test_double_bit_clean_walk(dut):
    """Translations whose MPT read, then whose MTT leaf read, finds a double-bit error in a clean line."""
    env, inject = await ecc_bring_up(dut, "test_double_bit_clean_walk", seed=223)
    xl = env.translation()
    rng = random.Random(223)
    region = Region(env, 300, 1, mtt_index=640 << 3, pages=8)
    offsets = [0x100, 0x5123]
    for client, offset in enumerate(offsets):
        first = region.translate(client, offset)
        await env.wait_done([first], 3000, "the first walk")
        assert (first.status, first.phys_addr) == (XL_OK, region.expected(offset)), first.describe()
    await env.cycles(SETTLE)

    for cache, line in (("mpt", region.mpt_index), ("mtt", region.mtt_index >> 3)):
        cfg = CONFIGS[cache]
        await at_falling_edge(env)
        inject.flip_data(cache, cfg.set_of_line(line), 0, rng.randrange(granules(cache)),
                         pick(rng, DATA_LAYOUT.width, 2))
        env.model[cache].ecc_refetch(line)
        log_start = len(env.fill_log)
        walks = [region.translate(client, offset) for client, offset in enumerate(offsets)]
        await env.wait_done(walks, 3000, f"walks over the {cache} error")
        for walk, offset in zip(walks, offsets):
            assert (walk.status, walk.phys_addr) == (XL_OK, region.expected(offset)), \
                f"{walk.describe()}: status {walk.status} address {walk.phys_addr:#x}"
        reads = [read for read in env.fill_log[log_start:] if read.cache == cache and read.line == line]
        assert len(reads) == 1, f"{len(reads)} host reads of {cache} line {line:#x}, expected one refetch"
        assert walks[0].rsp_cycle > reads[0].last_cycle, "the walk that met the error ended before the refetch"
        coverage.ecc_event(cache, "data", "double", "request", "clean")
        await expect_record(env, cache, ERR_ECC_DOUBLE, line << cfg.offset_bits, overflow=0,
                            what=f"walk read of {cache}")
        await clear_errors(env)
    coverage.ecc_case_event("refetch walk read")
    await settle_and_check(env)


@cocotb.test()
async def test_double_bit_clean_during_release(dut):
    """Reads of a clean line with a double-bit error granted while a nine-entry chain of its set is released."""
    env, inject = await ecc_bring_up(dut, "test_double_bit_clean_during_release", seed=224)
    rng = random.Random(224)
    for cache in ("cqc", "mpt"):
        cfg = CONFIGS[cache]
        set_index = 160
        line = await clean_with_double(env, inject, rng, cache, set_index)
        env.model[cache].ecc_refetch(line)
        chained = cfg.line_from(set_index, 2)
        env.core.delay_reads(env.line_matcher(cache, chained), 400)
        log_start = len(env.fill_log)
        chain = []
        for n in range(9):
            index = chained << cfg.offset_bits
            if n == 4:
                chain.append(env.write(cache, n % NUM_CLIENTS, index, random_entry(rng, cache),
                                       partial_mask(rng, cache)))
            else:
                chain.append(env.read(cache, n % NUM_CLIENTS, index))
        await env.wait_for(lambda: any(read.cache == cache and read.line == chained
                                       for read in env.fill_log[log_start:]), 3000, f"{cache} the chain's fill")
        fill = next(read for read in env.fill_log[log_start:] if read.cache == cache and read.line == chained)
        finders = [env.read(cache, 0, line << cfg.offset_bits), env.read(cache, 3, line << cfg.offset_bits)]
        await env.wait_done(chain + finders, 3000, f"{cache} chain and the reads beside it")
        assert max(p.grant for p in chain) < fill.last_cycle - 3, "the chain was not complete before its fill"
        assert finders[0].grant <= fill.last_cycle + 6, \
            f"{cache}: the read was granted {finders[0].grant - fill.last_cycle} cycles after the fill, past the walk"
        assert all(p.status == ST_OK for p in chain), [p.status for p in chain]
        expect_refetch(env, cache, line, log_start, finders, f"{cache} reads during the release")
        coverage.ecc_event(cache, "data", "double", "request", "clean")
        await expect_record(env, cache, ERR_ECC_DOUBLE, line << cfg.offset_bits, overflow=0,
                            what=f"{cache} during the release")
        await clear_errors(env)
    coverage.ecc_case_event("refetch during release")
    await settle_and_check(env)


async def inject_double_clean(env, inject, rng, targets, period, stop):
    """Flip two bits of a random tag field or data granule in sets that only ever hold clean lines."""
    flips = {cache: 0 for cache in targets}
    tag_flips = []
    while not stop():
        await env.cycles(rng.randint(period // 2, period + period // 2))
        cache = rng.choice(list(targets))
        set_index = rng.choice(targets[cache])
        way = rng.randrange(WAYS)
        await at_falling_edge(env)
        if rng.random() < 0.3:
            inject.flip_tag(cache, set_index, way, pick(rng, tag_layout(cache).width, 2))
            tag_flips.append((cache, set_index, env.cycle))
        else:
            inject.flip_data(cache, set_index, way, rng.randrange(granules(cache)), pick(rng, DATA_LAYOUT.width, 2))

        # A data error is counted by the request that drops the line, by the scrubber, or by both
        events = env.model[cache].events
        events.refetch_dropped(set_index)
        events.ecc_possible("ecc_uncorrected", 2)
        flips[cache] += 1
    return flips, tag_flips


def pending_tag_allowance(env, pendings, tag_flips, interval):
    """A double-bit tag error in a fill-pending way changes nothing, so every read of its set may count it."""
    for cache, set_index, cycle in tag_flips:
        cfg = CONFIGS[cache]
        reads = sum(1 for p in pendings if p.cache == cache and p.grant is not None and p.grant >= cycle
                    and cfg.set_of_line(cfg.line_of(p.index)) == set_index)
        passes = (env.cycle - cycle) // (cfg.sets * interval) + 1
        env.model[cache].events.ecc_possible("ecc_uncorrected", reads + passes)


@cocotb.test()
async def test_ecc_random_mix_refetch(dut):
    """The random mix with double-bit flips in sets of read-only lines, so every one found is refetched."""
    interval = 24
    env, inject = await ecc_bring_up(dut, "test_ecc_random_mix_refetch", seed=225, interval=interval)
    rng = random.Random(225)
    env.host.set_backpressure(0.2)
    env.set_all_response_ready(0.8)
    targets = {}
    pendings = []
    for cache in ("qpc", "cqc", "mtt"):
        first_set = 8 + rng.randrange(16)
        clean = conflict_lines(cache, 3, 6, first_set=first_set)
        written = conflict_lines(cache, 3, 6, first_set=first_set + 3)
        targets[cache] = sorted({CONFIGS[cache].set_of_line(line) for line in clean})
        pendings += random_traffic(env, cache, rng, 200, clean, write_ratio=0, gap=(0, 4))
        pendings += random_traffic(env, cache, rng, 120, written, write_ratio=0.45, gap=(0, 6))
    task = cocotb.start_soon(inject_double_clean(env, inject, random.Random(226), targets, 40,
                                                 lambda: all(p.done for p in pendings)))
    await env.wait_done(pendings, 40000, "the mix")
    flips, tag_flips = await task
    await env.drain()
    await set_scrub_interval(env, 0)
    pending_tag_allowance(env, pendings, tag_flips, interval)
    env.dut._log.info(f"double-bit flips injected in clean sets: {flips}, {len(tag_flips)} of them in tags")
    assert sum(flips.values()) >= 20, f"only {flips} flips were injected"
    wrong = [p for p in pendings if p.status != ST_OK]
    assert not wrong, f"{len(wrong)} requests not answered ST_OK, the first {wrong[0].cache} index " \
                      f"{wrong[0].index:#x} status {wrong[0].status}"
    for cache in targets:
        counts = await read_counters(env, cache)
        env.dut._log.info(f"{cache}: ECC uncorrected {counts['ecc_uncorrected']} after {flips[cache]} flips")
    coverage.ecc_case_event("refetch random mix")
    await clear_errors(env)
    await settle_and_check(env)


@cocotb.test()
async def test_scrub_and_request_race(dut):
    """A hit on a single-bit error a few cycles before or after the scrubber reads its set: the error counts once."""
    env, inject = await ecc_bring_up(dut, "test_scrub_and_request_race", seed=227)
    rng = random.Random(227)
    cache = "srqc"
    cfg = CONFIGS[cache]
    interval = 16
    set_index = 20
    line = await make_resident(env, cache, set_index, 1, dirty=False, rng=rng)
    clean_word = inject.granule_codeword(cache, set_index, 0, 0)
    corrected_address = counter_address(env, cache, "ecc_corrected")

    # Two clients keep a read valid in every cycle, so the scrubber's cycles show as cycles with no grant.
    # The reads are out of range because the scrubber holds its write-back while a hit is at S4.
    outside = env.model[cache].table_size
    grants = set()
    env.grant_listeners.append(lambda name, pending: grants.add(pending.grant) if name == cache else None)
    streaming = [True]

    async def feed():
        while streaming[0]:
            for client in (4, 5):
                if len(env.requests[cache].queues[client]) < 2:
                    env.read(cache, client, outside, expect_fixed=True)
            await env.cycles(1)

    def quiet_cycles(first, last):
        return [cycle for cycle in range(first, last + 1) if cycle not in grants]

    feeder = cocotb.start_soon(feed())
    await env.cycles(20)

    # Find the cycle in which the scrubber reads the set from the cycle its correction lands
    await at_falling_edge(env)
    inject.flip_data(cache, set_index, 0, 0, pick(rng, DATA_LAYOUT.width, 1))
    await set_scrub_interval(env, interval)
    start = env.cycle
    while inject.granule_codeword(cache, set_index, 0, 0) != clean_word:
        await env.cycles(1)
        assert env.cycle - start < 2 * cfg.sets * interval, "the scrubber did not correct the flip in two sweeps"
    quiet = quiet_cycles(env.cycle - interval, env.cycle - 1)
    assert len(quiet) == 1, f"cycles with no grant before the correction in cycle {env.cycle}: {quiet}"
    slot = quiet[0]
    env.model[cache].events.ecc_found("ecc_corrected")
    await expect_record(env, cache, ERR_ECC_SINGLE, line << cfg.offset_bits, overflow=0, what="first scrub")
    await clear_errors(env)
    await env.cycles(max(0, slot + 8 * interval - env.cycle))
    later = quiet_cycles(slot, env.cycle - 1)
    periods = {second - first for first, second in zip(later, later[1:])}
    assert len(periods) == 1, f"cycles with no grant after the scrub of set {set_index}: {later}"
    period = periods.pop()
    env.dut._log.info(f"scrubber reads a set every {period} cycles at interval {interval}, set {set_index} "
                      f"in cycle {slot}")

    # One sweep per offset, the request granted near the scrubber's next read of the line, which is a
    # whole sweep of every set and way later
    results = []
    for delta in range(-7, 6):
        predicted = slot + cfg.sets * WAYS * period
        await env.cycles(max(0, slot + 3 * interval - env.cycle))
        assert inject.granule_codeword(cache, set_index, 0, 0) == clean_word, "the last flip is still in the bank"
        before = await env.registers.read_at(corrected_address)
        await at_falling_edge(env)
        inject.flip_data(cache, set_index, 0, 0, pick(rng, DATA_LAYOUT.width, 1))
        probe = env.read(cache, 0, line << cfg.offset_bits, not_before=predicted + delta, expect_fixed=True)
        await env.cycles(max(0, predicted + max(delta, 0) + 3 * interval - env.cycle))
        assert probe.status == ST_OK and probe.latency == 5, f"probe {probe.status} at t+{probe.latency}"
        quiet = [cycle for cycle in quiet_cycles(predicted - 3, predicted + 3) if cycle != probe.grant]
        assert len(quiet) == 1, f"cycles with no grant near cycle {predicted}: {quiet}"
        slot = quiet[0]
        assert inject.granule_codeword(cache, set_index, 0, 0) == clean_word, \
            f"offset {probe.grant - slot}: the flip was not corrected in the bank"
        await env.cycles(10)
        after = await env.registers.read_at(corrected_address)
        results.append((probe.grant - slot, after - before))
        env.model[cache].events.ecc_found("ecc_corrected")
    streaming[0] = False
    await feeder
    await set_scrub_interval(env, 0)
    env.dut._log.info(f"request grant less scrub cycle, and ECC corrected counted: {results}")
    coverage.ecc_event(cache, "data", "single", "scrubber", "clean")
    coverage.ecc_case_event("scrub and request race")
    twice = [offset for offset, counted in results if counted != 1]
    assert not twice, f"one single-bit error counted other than once with the request at offsets {twice} " \
                      f"from the scrub (offset, count): {results}"
    await clear_errors(env)
    await settle_and_check(env)


@cocotb.test()
async def test_ecc_double_clean_full_pipe(dut):
    """Hits that find a clean line's double-bit error at S4 while misses hold every PID and fill the retry queue."""
    env, inject = await ecc_bring_up(dut, "test_ecc_double_clean_full_pipe", seed=228)
    rng = random.Random(228)
    cache = "cqc"
    cfg = CONFIGS[cache]
    set_index = 170
    line = await clean_with_double(env, inject, rng, cache, set_index)
    env.model[cache].ecc_refetch(line)
    env.core.set_fixed_latency(400)
    log_start = len(env.fill_log)

    # Misses enough to take every PID and all but two retry slots, then six hits on the line behind them
    start = env.cycle + 4
    misses = []
    for number in range(cfg.pids + cfg.retry_depth - 2):
        other_set = (set_index + 1 + number) % cfg.sets
        index = cfg.line_from(other_set, 2 + number // cfg.sets) << cfg.offset_bits
        misses.append(env.read(cache, number % NUM_CLIENTS, index, not_before=start + number))
    first_hit = start + cfg.pids + 4
    readers = [env.read(cache, n, line << cfg.offset_bits, not_before=first_hit) for n in range(NUM_CLIENTS)]
    await env.wait_done(misses + readers, 8000, "the misses and the hits on the dropped line")
    refused = sum(env.requests[cache].refused)
    env.dut._log.info(f"{cache}: {refused} refused request cycles, readers granted in cycles "
                      f"{sorted(p.grant for p in readers)}")
    assert all(p.status == ST_OK for p in misses), "a miss of the burst was not answered ST_OK"
    expect_refetch(env, cache, line, log_start, readers, f"{cache} hits behind a full retry queue")
    coverage.ecc_event(cache, "data", "double", "request", "clean")
    await expect_record(env, cache, ERR_ECC_DOUBLE, line << cfg.offset_bits, overflow=0, what=f"{cache} full pipe")
    await clear_errors(env)
    coverage.ecc_case_event("refetch full retry queue")
    await settle_and_check(env)


@cocotb.test()
async def test_double_bit_dirty_read_lock(dut):
    """A read-lock hit on a dirty QPC line with a double-bit error gets ST_POISONED at t+5 and takes no lock."""
    env, inject = await ecc_bring_up(dut, "test_double_bit_dirty_read_lock", seed=229)
    rng = random.Random(229)
    cache = "qpc"
    line = await make_resident(env, cache, 155, 1, dirty=True, rng=rng)
    spare = await make_resident(env, cache, 156, 1, dirty=False, rng=rng)
    await at_falling_edge(env)
    inject.flip_data(cache, 155, 0, rng.randrange(granules(cache)), pick(rng, DATA_LAYOUT.width, 2))
    env.model[cache].ecc_poison(line, env.cycle + 1)
    env.model[cache].events.ecc_found("ecc_uncorrected")
    start = env.cycle + 4
    lock = env.read_lock(1, line, not_before=start, expect_fixed=True)

    # A request one cycle behind goes to the retry queue and is answered from its replay
    adjacent = env.read(cache, 3, line, not_before=start + 1)
    behind = env.write(cache, 2, line, random_entry(rng, cache), partial_mask(rng, cache),
                       not_before=start + 12, expect_fixed=True)
    await env.wait_done([lock, adjacent, behind], 300, "the read-lock and the requests after it")
    assert adjacent.grant - lock.grant == 1, f"the read was granted {adjacent.grant - lock.grant} cycles behind"
    assert (lock.status, lock.latency) == (ST_POISONED, 5), f"read-lock {lock.status} at t+{lock.latency}"
    assert adjacent.status == ST_POISONED, f"read right behind the read-lock {adjacent.status}"
    assert (behind.status, behind.latency) == (ST_POISONED, 5), f"write {behind.status} at t+{behind.latency}"
    coverage.ecc_event(cache, "data", "double", "request", "dirty")
    await expect_record(env, cache, ERR_ECC_DOUBLE, line, overflow=0, what="read-lock on a dirty line")
    await clear_errors(env)

    # The error answer cleared the client's lock record, so it can lock another line
    relock = env.read_lock(1, spare, expect_fixed=True)
    await env.wait_done([relock], 200, "a read-lock of another line")
    assert (relock.status, relock.latency) == (ST_OK, 5), f"second read-lock {relock.status} at t+{relock.latency}"
    unlock = env.write_unlock(1, spare, random_entry(rng, cache), partial_mask(rng, cache))
    await env.wait_done([unlock], 200, "the unlock")
    assert unlock.status == ST_OK
    coverage.ecc_case_event("poisoned read-lock")
    await settle_and_check(env)


@cocotb.test()
async def test_scrubber_fix_in_way_one(dut):
    """The scrubber corrects a flip in way 1 of a full SRQC set, in way 1's bank, and leaves way 0 as it was."""
    env, inject = await ecc_bring_up(dut, "test_scrubber_fix_in_way_one", seed=220)
    rng = random.Random(220)
    cache = "srqc"
    cfg = CONFIGS[cache]
    set_index = 21
    for tag in range(1, WAYS + 1):
        await make_resident(env, cache, set_index, tag, dirty=tag % 2 == 0, rng=rng)
    granule = rng.randrange(granules(cache))
    before = inject.granule_codeword(cache, set_index, 1, granule)
    way_zero = inject.stored_line(cache, set_index, 0)
    await at_falling_edge(env)
    inject.flip_data(cache, set_index, 1, granule, pick(rng, DATA_LAYOUT.width, 1))

    interval = 4
    await set_scrub_interval(env, interval)
    seen = await wait_record(env, cfg.sets * interval * 2 + 200, poll=8)
    assert seen is not None, "the scrubber found nothing in two sweeps"
    await idle(env, cfg.sets * interval + 50)
    await set_scrub_interval(env, 0)
    await idle(env, SETTLE)

    assert inject.granule_codeword(cache, set_index, 1, granule) == before, \
        f"way 1 granule {granule} of set {set_index} not corrected in its bank by the scrubber"
    assert inject.stored_line(cache, set_index, 0) == way_zero, \
        f"way 0 of set {set_index} changed by the correction of way 1"
    env.model[cache].events.ecc_found("ecc_corrected", 1)
    await clear_errors(env)
    await settle_and_check(env)


@cocotb.test()
async def test_poisoned_way_retry_waiter(dut):
    """A read of an SRQC line waits in the retry queue for a PID while a write installs the line dirty, the
    scrubber finds a double-bit error that poisons the line in its way, and the driver's invalidate drops the
    way before the read replays.

    The read was granted before the invalidate and the line's only up-to-date copy was lost, so it must be
    answered ST_POISONED. A read granted after the invalidate completed gets the host copy.
    """
    env, inject = await ecc_bring_up(dut, "test_poisoned_way_retry_waiter", seed=231,
                                     read_latency=(60, 60), write_latency=(60, 60))
    rng = random.Random(231)
    maint = MaintDriver(env)
    cache, cfg = "srqc", CONFIGS["srqc"]
    set_index = 50
    line = cfg.line_from(set_index, 1)
    index = line << cfg.offset_bits

    # The write misses with its fill held, every other PID goes to a held fill, and a read of the line waits
    hold_fills(env, cache, [line])
    write = env.write(cache, 0, index, random_entry(rng, cache), full_mask(cache))
    await env.cycles(20)
    others = [cfg.line_from(64 + n, 1) for n in range(cfg.pids)]
    holders = await hold_reads_of_lines(env, cache, others)
    waiting = env.read(cache, 5, index)
    await env.cycles(30)
    assert waiting.grant is not None and not waiting.done, "the read of the line did not wait"

    # The write installs the line dirty in way 0, and the read still has no PID
    release_fills(env, cache, [line], env.cycle + 2)
    await env.wait_done([write], 500, "the write")
    await env.cycles(SETTLE)
    assert not waiting.done, f"the waiting read was answered {waiting.status} before the PIDs came back"

    # Two flipped bits poison the dirty line, found by the scrubber, since new requests of the line wait in
    # the retry queue behind the read
    await at_falling_edge(env)
    inject.flip_data(cache, set_index, 0, rng.randrange(granules(cache)), pick(rng, DATA_LAYOUT.width, 2))
    interval = 4
    await set_scrub_interval(env, interval)
    seen = await wait_record(env, cfg.sets * interval * 2 + 200, poll=8)
    assert seen is not None, f"the scrubber at interval {interval} found nothing"
    await set_scrub_interval(env, 0)
    env.model[cache].ecc_poison(line, env.cycle)
    env.model[cache].events.ecc_found("ecc_uncorrected")
    await clear_errors(env)
    assert not waiting.done

    # The invalidate drops the poisoned way, then the PIDs come back
    command = await maint.invalidate(cache, index)
    assert await maint.wait(command, 500) == ST_OK
    release_fills(env, cache, others, env.cycle + 5)
    await env.wait_done([waiting], 1000, "the waiting read")
    assert waiting.status == ST_POISONED, \
        f"read granted in cycle {waiting.grant}, before the invalidate, answered {waiting.status}"
    after = env.read(cache, 4, index)
    await env.wait_done(holders + [after], 1000, "the held misses and a read after the invalidate")
    assert after.status == ST_OK
    await settle_and_check(env)
