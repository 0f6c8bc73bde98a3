"""Event counters, the error record and the interrupt classes."""

import random

import cocotb
from cocotb.triggers import RisingEdge

import sb_coverage as coverage
from counters import COUNTER_STRIDE, check_counters, counter_address, read_counters, write_counter
from ecc_inject import DATA_LAYOUT, granules, tag_layout
from ecc_scenarios import (
    ERR_ECC_DOUBLE, ERR_ECC_SINGLE, ERR_FILL_SLVERR, ERR_WB_SLVERR, at_falling_edge, clear_errors, ecc_bring_up,
    expect_record, line_index, read_record, set_scrub_interval, wait_record,
)
from sb_model import COUNTERS
from sb_types import AXI_DECERR, AXI_SLVERR, CONFIGS, NUM_CLIENTS, ST_HOST_ERR, ST_OK
from scenarios import full_mask, random_entry

CACHES = list(CONFIGS)


async def resident(env, cache, set_index, tag, dirty=False, client=0, rng=None):
    rng = rng or random.Random(set_index * 7 + tag)
    index = line_index(cache, set_index, tag)
    if dirty:
        pending = env.write(cache, client, index, random_entry(rng, cache), full_mask(cache))
    else:
        pending = env.read(cache, client, index)
    await env.wait_done([pending], 3000, f"bringing in {cache} line {index:#x}")

    # The install reaches its bank through the write queue after the response
    await env.cycles(40)
    return pending


async def expect_counts(env, cache, wanted, what):
    """Counters by hand, for the counters named in wanted; the model checks all of them as well."""
    read = await read_counters(env, cache)
    for counter, value in wanted.items():
        assert read[counter] == value, f"{what}: {cache} {counter} counter reads {read[counter]}, expected {value}"
    return read


@cocotb.test()
async def test_counters_after_reset(dut):
    """Every counter reads zero after reset and again after a reset in mid-traffic, and the spare words are unmapped."""
    env, _ = await ecc_bring_up(dut, "test_counters_after_reset", seed=301)
    rng = random.Random(301)
    for cache in CACHES:
        assert await read_counters(env, cache) == dict.fromkeys(COUNTERS, 0), f"{cache} counters after reset"
        spare = env.registers.address("SB_COUNTERS_FIRST") + CONFIGS[cache].ctx * COUNTER_STRIDE + 0x1C
        await env.registers.read_at(spare, error_expected=True)
    for cache in CACHES:
        await resident(env, cache, 3, 1, rng=rng)
        await resident(env, cache, 3, 1, client=2, rng=rng)
    await check_counters(env)
    for cache in CACHES:
        read = await read_counters(env, cache)
        assert read["miss"] == 1 and read["hit"] == 1, f"{cache} after one miss and one hit: {read}"

    for cache in CACHES:
        cfg = CONFIGS[cache]
        for number in range(12):
            env.read(cache, number % NUM_CLIENTS, line_index(cache, 5 + number, 2) + rng.randrange(cfg.entries_per_line))
    await env.cycles(150)
    await env.reset()
    await env.configure()
    for cache in CACHES:
        assert await read_counters(env, cache) == dict.fromkeys(COUNTERS, 0), f"{cache} counters after the reset"
    await env.final_check()


@cocotb.test()
async def test_counters_directed(dut):
    """Hits, misses, merges and evictions counted by hand on each cache, with early statuses counting in none."""
    env, _ = await ecc_bring_up(dut, "test_counters_directed", seed=302)
    rng = random.Random(302)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        set_index = 9
        lines = [cfg.line_from(set_index, tag) for tag in range(1, 8)]

        # Four misses fill the set, four hits and a write hit follow
        for line in lines[:4]:
            await resident(env, cache, set_index, cfg.tag_of_line(line), rng=rng)
        for number, line in enumerate(lines[:4]):
            await env.wait_done([env.read(cache, number, line << cfg.offset_bits, expect_fixed=True)], 100)
        await env.wait_done([env.write(cache, 4, lines[1] << cfg.offset_bits, random_entry(rng, cache),
                                       full_mask(cache), expect_fixed=True)], 100)
        await expect_counts(env, cache, {"miss": 4, "hit": 5, "merge": 0, "eviction": 0}, "after the fills and hits")

        # One miss that evicts, with three requests merging onto its fill
        env.core.delay_reads(env.line_matcher(cache, lines[4]), 400)
        start = env.cycle + 3
        chain = [env.read(cache, n, lines[4] << cfg.offset_bits, not_before=start + 4 * n) for n in range(4)]
        await env.wait_done(chain, 1500, "the chain")
        assert all(p.status == ST_OK for p in chain)

        # Two more misses, the second evicting the dirty line or another
        await resident(env, cache, set_index, cfg.tag_of_line(lines[5]), rng=rng)
        await resident(env, cache, set_index, cfg.tag_of_line(lines[6]), dirty=True, rng=rng)

        # Early statuses count in none
        size = env.model[cache].table_size
        early = [env.read(cache, 5, size + 1, expect_fixed=True), env.submit(cache, 3, 12, 0, expect_fixed=True)]
        await env.wait_done(early, 100)
        await env.drain()
        await expect_counts(env, cache, {"miss": 7, "hit": 5, "merge": 3, "eviction": 3, "ecc_corrected": 0,
                                         "ecc_uncorrected": 0, "prefetch_drop": 0}, "after the chain and evictions")
    await check_counters(env)
    await env.final_check()
    await check_counters(env)


@cocotb.test()
async def test_counter_prefetch_drop(dut):
    """With the PID reserve above the PID count every doorbell hint to an absent line is dropped and counted."""
    env, _ = await ecc_bring_up(dut, "test_counter_prefetch_drop", seed=303)
    translation = env.translation()
    await env.registers.write("SB_PID_RESERVE", 0xFF)
    hints = [CONFIGS["qpc"].line_from(200 + n, 3) for n in range(6)]
    for number, qpn in enumerate(hints):
        translation.hint(qpn, not_before=env.cycle + 2 + 40 * number)
    await env.wait_for(lambda: len(translation.doorbell.accepted) == len(hints), 600, "the hints")
    await env.cycles(100)
    await env.drain()
    assert not env.axi.internal_reads, f"prefetches were issued with the reserve at 255: {env.axi.internal_reads}"
    await expect_counts(env, "qpc", {"prefetch_drop": len(hints), "miss": 0, "hit": 0, "merge": 0}, "dropped hints")
    await env.registers.write("SB_PID_RESERVE", 8)
    await check_counters(env)


@cocotb.test()
async def test_counter_wrap(dut):
    """Counters are written near 2^32 - 1 and wrap to zero on the next events."""
    env, _ = await ecc_bring_up(dut, "test_counter_wrap", seed=304)
    rng = random.Random(304)
    cache = "qpc"
    cfg = CONFIGS[cache]
    line = cfg.line_from(33, 1)
    await resident(env, cache, 33, 1, rng=rng)
    events = env.model[cache].events
    for counter, value in (("hit", 0xFFFF_FFFE), ("miss", 0xFFFF_FFFF)):
        await write_counter(env, cache, counter, value)
        assert await env.registers.read_at(counter_address(env, cache, counter)) == value
        events.preset(counter, value)
    for client in range(3):
        await env.wait_done([env.read(cache, client, line << cfg.offset_bits, expect_fixed=True)], 100)
    await resident(env, cache, 34, 1, rng=rng)
    read = await expect_counts(env, cache, {"hit": 1, "miss": 0}, "after the wrap")
    for counter in ("hit", "miss"):
        coverage.counter_wrap_event(counter)
    env.dut._log.info(f"{cache} counters after the wrap: {read}")
    await check_counters(env, caches=[cache])

    # A counter of another cache is written too, and wraps on its own events
    await write_counter(env, "mtt", "miss", 0xFFFF_FFFF)
    env.model["mtt"].events.preset("miss", 0xFFFF_FFFF)
    await resident(env, "mtt", 5, 1, rng=rng)
    await resident(env, "mtt", 9, 1, rng=rng)
    await expect_counts(env, "mtt", {"miss": 1}, "MTT miss counter after the wrap")
    await env.final_check()
    await check_counters(env)


async def cause(env, inject, kind, cache, set_index, rng, resp=AXI_SLVERR):
    """Make one error of an interrupt class happen and wait for it to be seen at the ports."""
    cfg = CONFIGS[cache]
    model = env.model[cache]
    decerr = int(resp == AXI_DECERR)
    if kind == "fill":
        index = line_index(cache, set_index, 1)
        env.core.inject("read", resp, env.line_matcher(cache, cfg.line_of(index)))
        pending = env.read(cache, 0, index)
        await env.wait_done([pending], 3000)
        assert pending.status == ST_HOST_ERR
        return ERR_FILL_SLVERR + decerr, index
    if kind == "write_back":
        victim = await resident(env, cache, set_index, 1, dirty=True, rng=rng)
        env.core.inject("write", resp, env.line_matcher(cache, cfg.line_of(victim.index)))
        for tag in range(2, 6):
            await resident(env, cache, set_index, tag, rng=rng)
        await env.wait_for(lambda: any(w.cache == cache and w.line == cfg.line_of(victim.index)
                                       for w in env.writeback_log), 3000, "the failed write-back")
        await env.cycles(10)
        return ERR_WB_SLVERR + decerr, victim.index
    line = await resident(env, cache, set_index, 1, rng=rng)
    await at_falling_edge(env)
    if kind == "ecc_single":
        inject.flip_data(cache, set_index, 0, rng.randrange(granules(cache)), rng.sample(range(DATA_LAYOUT.width), 1))
        model.events.ecc_found("ecc_corrected")
        result = ERR_ECC_SINGLE, line.index
    else:
        inject.flip_tag(cache, set_index, 0, rng.sample(range(tag_layout(cache).width), 2))
        model.events.ecc_found("ecc_uncorrected")
        model.events.way_dropped(set_index)
        result = ERR_ECC_DOUBLE, set_index
    pending = env.read(cache, 1, line.index)
    await env.wait_done([pending], 3000)
    assert pending.status == ST_OK
    await env.cycles(5)
    return result


CLASSES = [("fill", "SB_CLASS_FILL"), ("write_back", "SB_CLASS_WRITE_BACK"), ("ecc_single", "SB_CLASS_ECC_SINGLE"),
           ("ecc_double", "SB_CLASS_ECC_DOUBLE")]


@cocotb.test()
async def test_error_classes(dut):
    """Each of the four error classes: disabled, recorded without interrupt, then with interrupt, cleared by W1C."""
    env, inject = await ecc_bring_up(dut, "test_error_classes", seed=305)
    rng = random.Random(305)
    regs = env.registers
    irq = dut.irq_o
    set_index = 100
    for number, (kind, class_name) in enumerate(CLASSES):
        cache = CACHES[number % len(CACHES)]
        bit = regs.address(class_name)

        # Class disabled: neither recorded nor flagged
        await regs.write("SB_ERR_ENABLE", 0xF & ~bit)
        await regs.write("SB_IRQ_ENABLE", 0xF)
        await cause(env, inject, kind, cache, set_index, rng)
        set_index += 1
        record = await read_record(env)
        status = await regs.read("SB_IRQ_STATUS")
        assert not record.valid and status == 0 and int(irq.value) == 0, \
            f"{kind} disabled: {record.describe()}, IRQ_STATUS {status:#x}, irq_o {irq.value}"
        coverage.irq_event(number, False, False)

        # Enabled, interrupt masked: status and record set, irq_o low
        await regs.write("SB_ERR_ENABLE", 0xF)
        await regs.write("SB_IRQ_ENABLE", 0xF & ~bit)
        error_kind, index = await cause(env, inject, kind, cache, set_index, rng)
        set_index += 1
        await expect_record(env, cache, error_kind, index, overflow=0, what=f"{kind} recorded")
        assert await regs.read("SB_IRQ_STATUS") == bit and int(irq.value) == 0, f"{kind}: irq_o {irq.value}"
        coverage.irq_event(number, False, True)

        # The enable raises irq_o at once, writing zero changes nothing, writing one clears
        await regs.write("SB_IRQ_ENABLE", bit)
        await env.cycles(2)
        assert int(irq.value) == 1, f"{kind}: irq_o low with status and enable both set"
        coverage.irq_event(number, True, True)
        await regs.write("SB_IRQ_STATUS", 0xF & ~bit)
        assert await regs.read("SB_IRQ_STATUS") == bit
        await regs.write("SB_IRQ_STATUS", bit)
        await env.cycles(2)
        assert await regs.read("SB_IRQ_STATUS") == 0 and int(irq.value) == 0, f"{kind}: not cleared by W1C"
        await regs.write("SB_ERR_RECORD", regs.address("SB_ERR_RECORD_VALID"))
        assert not (await read_record(env)).valid
    await regs.write("SB_IRQ_ENABLE", 0)
    await env.final_check()
    await check_counters(env)


@cocotb.test()
async def test_error_record_first_and_overflow(dut):
    """The record keeps the first error, later ones set OVERFLOW only, and the clear empties it for the next."""
    env, inject = await ecc_bring_up(dut, "test_error_record_first_and_overflow", seed=306)
    rng = random.Random(306)
    kind, index = await cause(env, inject, "ecc_single", "mpt", 40, rng)
    await expect_record(env, "mpt", kind, index, overflow=0, what="first error")
    await cause(env, inject, "ecc_double", "qpc", 41, rng)
    await cause(env, inject, "fill", "cqc", 42, rng)
    await expect_record(env, "mpt", kind, index, overflow=1, what="after two more errors")
    assert await env.registers.read("SB_IRQ_STATUS") == 0b1101
    await clear_errors(env)
    record = await read_record(env)
    assert not record.valid and not record.overflow, record.describe()
    kind, index = await cause(env, inject, "fill", "srqc", 43, rng)
    await expect_record(env, "srqc", kind, index, overflow=0, what="first error after the clear")
    await clear_errors(env)

    # The DECERR kinds
    for kind_name, cache, set_index in (("fill", "mtt", 44), ("write_back", "cqc", 45)):
        kind, index = await cause(env, inject, kind_name, cache, set_index, rng, resp=AXI_DECERR)
        await expect_record(env, cache, kind, index, overflow=0, what=f"{kind_name} DECERR")
        await clear_errors(env)
    await env.final_check()
    await check_counters(env)


async def edge_log(env, cycles, start_write=None):
    """Per cycle of the test's own loop: irq_o, and whether an APB write access to IRQ_STATUS is on the bus."""
    dut = env.dut
    address = env.registers.address("SB_IRQ_STATUS")
    log = []
    for step in range(cycles):
        if start_write is not None and step == start_write[0]:
            cocotb.start_soon(env.registers.write("SB_IRQ_STATUS", start_write[1]))
        await RisingEdge(dut.clk_i)
        access = all(int(h.value) for h in (dut.s_apb_psel, dut.s_apb_penable, dut.s_apb_pready, dut.s_apb_pwrite))
        access = access and int(dut.s_apb_paddr.value) == address
        log.append((env.cycle, int(dut.irq_o.value), access))
    return log


def first_change(log, value):
    for cycle, irq, _ in log:
        if irq == value:
            return cycle
    return None


@cocotb.test()
async def test_error_wins_over_clear(dut):
    """A single-bit error that sets IRQ_STATUS in the cycle its W1C clear lands leaves the bit set."""
    env, inject = await ecc_bring_up(dut, "test_error_wins_over_clear", seed=307)
    rng = random.Random(307)
    regs = env.registers
    cache = "mpt"
    cfg = CONFIGS[cache]
    bit = regs.address("SB_CLASS_ECC_SINGLE")
    await regs.write("SB_IRQ_ENABLE", bit)
    lines = [(await resident(env, cache, 60 + n, 1, rng=rng)).index for n in range(9)]
    await at_falling_edge(env)
    for number in range(len(lines)):
        inject.flip_data(cache, 60 + number, 0, rng.randrange(granules(cache)), rng.sample(range(DATA_LAYOUT.width), 1))
    env.model[cache].events.ecc_found("ecc_corrected", len(lines))

    # Calibration: cycles from a hit's grant to irq_o rising, and from the write's start to irq_o falling
    await env.cycles(2)
    hit = env.read(cache, 0, lines[0], not_before=env.cycle + 3, expect_fixed=True)
    log = await edge_log(env, 20)
    rise = first_change(log, 1)
    assert rise is not None and hit.latency == 5, f"no irq_o after the first corrected hit: {log}"
    error_lag = rise - hit.grant
    await env.cycles(4)
    start = env.cycle
    log = await edge_log(env, 20, start_write=(0, bit))
    fall = first_change(log, 0)
    assert fall is not None, f"the W1C did not clear IRQ_STATUS: {log}"
    clear_lag = fall - start
    env.dut._log.info(f"irq_o rises {error_lag} cycles after the grant and falls {clear_lag} after the write starts")

    # Trials: the error lands one cycle before, in, and one cycle after the clear's cycle
    outcome = []
    for number, offset in enumerate((1, 0, -1, 0)):
        # Another line's error sets the bit first, so that the clear has something to clear
        await env.wait_done([env.read(cache, 3, lines[5 + number], expect_fixed=True)], 50)
        await env.cycles(8)
        assert await regs.read("SB_IRQ_STATUS") & bit
        await env.cycles(2)
        start = env.cycle + 16
        grant = start + clear_lag - error_lag - offset
        trial = env.read(cache, 1, lines[1 + number], not_before=grant, expect_fixed=True)
        await edge_log(env, start - env.cycle)
        await edge_log(env, 24, start_write=(0, bit))
        assert trial.grant == grant, f"trial hit granted in {trial.grant}, wanted {grant}"
        left = bool(await regs.read("SB_IRQ_STATUS") & bit)
        outcome.append((offset, left))
        coverage.clear_race_event(-offset)
        await regs.write("SB_IRQ_STATUS", bit)
    env.dut._log.info(f"clear race outcomes (error cycles after the clear, bit left set): {outcome}")
    for offset, left in outcome:
        if offset > 0:
            assert not left, f"an error {offset} cycle before the clear survived it"
        else:
            assert left, f"an error {-offset} cycles after the clear's cycle (0: same cycle) was lost: {outcome}"
    await regs.write("SB_IRQ_ENABLE", 0)
    await clear_errors(env)
    await env.final_check()
    await check_counters(env)


@cocotb.test()
async def test_counters_refetch(dut):
    """A clean line's double-bit error sends a read and the write behind it to a refetch: a miss, a merge, no hit."""
    env, inject = await ecc_bring_up(dut, "test_counters_refetch", seed=309)
    rng = random.Random(309)
    for cache in ("qpc", "mtt"):
        cfg = CONFIGS[cache]
        set_index = 12
        await resident(env, cache, set_index, 1, rng=rng)
        line = cfg.line_from(set_index, 1)
        await at_falling_edge(env)
        inject.flip_data(cache, set_index, 0, rng.randrange(granules(cache)), rng.sample(range(DATA_LAYOUT.width), 2))
        env.model[cache].ecc_refetch(line)
        await expect_counts(env, cache, {"miss": 1, "hit": 0, "merge": 0}, "after the fill")

        # The write right behind follows the read to the retry queue and merges onto its refetch
        start = env.cycle + 3
        read = env.read(cache, 1, line << cfg.offset_bits, not_before=start)
        write = env.write(cache, 2, line << cfg.offset_bits, random_entry(rng, cache), full_mask(cache),
                          not_before=start + 1)
        await env.wait_done([read, write], 3000, f"{cache} read and write on the refetched line")
        assert write.grant - read.grant == 1 and read.status == ST_OK and write.status == ST_OK
        await env.wait_done([env.read(cache, 3, line << cfg.offset_bits, expect_fixed=True)], 100)
        await env.drain()
        await expect_counts(env, cache, {"miss": 2, "hit": 1, "merge": 1, "eviction": 0, "ecc_corrected": 0,
                                         "ecc_uncorrected": 1}, "after the refetch")
        await expect_record(env, cache, ERR_ECC_DOUBLE, line << cfg.offset_bits, overflow=0, what=f"{cache} refetch")
        await clear_errors(env)
        coverage.ecc_case_event("refetch read")
    await check_counters(env)
    await env.final_check()
    await check_counters(env)


@cocotb.test()
async def test_error_record_sources_of_one_cache(dut):
    """A tag error and a data error of one cache found by one read: the tag error is recorded, with OVERFLOW.

    A request, and then the scrubber, finds a single-bit error in the tag of way 1 and one in the data
    of its own line in way 0. The tag source comes first in the source order, and a tag error names the
    set, while the data error would name the line's first entry.
    """
    env, inject = await ecc_bring_up(dut, "test_error_record_sources_of_one_cache", seed=310)
    rng = random.Random(310)
    for cache, set_index in (("qpc", 50), ("mtt", 51), ("cqc", 52)):
        cfg = CONFIGS[cache]
        own = await resident(env, cache, set_index, 1, rng=rng)
        await resident(env, cache, set_index, 2, rng=rng)
        assert cfg.line_from(set_index, 1) << cfg.offset_bits != set_index
        await at_falling_edge(env)
        inject.flip_tag(cache, set_index, 1, rng.sample(range(tag_layout(cache).width), 1))
        inject.flip_data(cache, set_index, 0, rng.randrange(granules(cache)), rng.sample(range(DATA_LAYOUT.width), 1))
        env.model[cache].events.ecc_found("ecc_corrected", 2)
        pending = env.read(cache, 3, own.index, expect_fixed=True)
        await env.wait_done([pending], 100)
        assert pending.status == ST_OK
        await env.cycles(10)
        await expect_record(env, cache, ERR_ECC_SINGLE, set_index, overflow=1, what=f"{cache} request")
        await clear_errors(env)

    # The scrubber takes way 0 of every set in turn from set 0
    cache, set_index = "srqc", 20
    own = await resident(env, cache, set_index, 1, rng=rng)
    await resident(env, cache, set_index, 2, rng=rng)
    await at_falling_edge(env)
    inject.flip_tag(cache, set_index, 1, rng.sample(range(tag_layout(cache).width), 1))
    inject.flip_data(cache, set_index, 0, rng.randrange(granules(cache)), rng.sample(range(DATA_LAYOUT.width), 1))
    events = env.model[cache].events
    events.ecc_found("ecc_corrected", 2)
    events.ecc_possible("ecc_corrected", 1)
    await set_scrub_interval(env, 8)
    seen = await wait_record(env, 8 * 4 * CONFIGS[cache].sets)
    await set_scrub_interval(env, 0)
    assert seen is not None, "the scrubber found neither error"
    await expect_record(env, cache, ERR_ECC_SINGLE, set_index, overflow=1, what="scrubber")
    await clear_errors(env)
    await env.final_check()
    await check_counters(env)
