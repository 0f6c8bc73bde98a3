"""Host port: 4 KB splits, out-of-order and interleaved returns, fill and write-back errors."""

import random

import cocotb

from counters import check_counters
from env import default_bases
from scenarios import bring_up, conflict_lines, fill_set_dirty, full_mask, random_entry, random_traffic
from sb_types import AXI_DECERR, AXI_SLVERR, CONFIGS, NUM_CLIENTS, ST_HOST_ERR, ST_OK, ST_POISONED

CACHES = list(CONFIGS)

# With the QPC table 64 bytes past a 4 KB boundary, every line 16k+15 straddles the next one
SPLIT_BASES = dict(default_bases(), qpc=default_bases()["qpc"] + 0x40)


def fills_of(env, cache, line):
    return [read for read in env.fill_log if read.cache == cache and read.line == line]


@cocotb.test()
async def test_split_line_4k(dut):
    """A QPC line across a 4 KB boundary is read and written back as two pieces under one ID."""
    env = await bring_up(dut, "test_split_line_4k", seed=41, bases=SPLIT_BASES, watchdog=3000)
    rng = random.Random(41)
    env.host.set_backpressure(0.2)
    cache = "qpc"
    for line in (15, 31):
        pendings = [env.read(cache, 0, line), env.write(cache, 1, line, random_entry(rng, cache), 0xF0F0)]
        await env.wait_done(pendings, 2000, f"split line {line}")
    await fill_set_dirty(env, cache, 47, [0, 1, 2, 3])
    await env.wait_done([env.read(cache, 2, env.index_of(cache, 47, 4))], 2000)
    await env.final_check()
    assert env.axi.stats["split_reads"] >= 3, env.axi.stats
    assert env.axi.stats["split_writes"] >= 1, env.axi.stats


@cocotb.test()
async def test_fill_error_split_burst(dut):
    """SLVERR on the first piece of a split fill, then a miss that is waiting for the PID it frees."""
    env = await bring_up(dut, "test_fill_error_split_burst", seed=42, bases=SPLIT_BASES, watchdog=3000,
                         strict_chains=True)
    cache = "qpc"
    cfg = CONFIGS[cache]
    env.core.set_fixed_latency(900)
    line = 15
    first_piece = env.model[cache].line_address(line)
    second_piece = (first_piece // 4096 + 1) * 4096
    env.core.inject("read", AXI_SLVERR, lambda burst: burst.address == first_piece)
    env.core.delay_reads(lambda burst: burst.address == first_piece, 150)
    env.core.delay_reads(lambda burst: burst.address == second_piece, 450)

    start = env.cycle + 4
    chain = [env.read(cache, n, line, not_before=start + n) for n in range(4)]
    blockers = [env.read(cache, 1 + n % 5, cfg.line_from(100 + n, 1), not_before=start + 8 + n)
                for n in range(cfg.pids - len(chain))]
    follower = env.write(cache, 0, cfg.line_from(200, 1), random_entry(random.Random(42), cache),
                         full_mask(cache), not_before=start + 8 + len(blockers) + 4)
    await env.wait_done(chain, 1500, "the failed split chain")
    assert [p.status for p in chain] == [ST_HOST_ERR] * 4
    await env.wait_done([follower], 1500, "the miss that waited for a PID")
    assert follower.grant < chain[0].rsp_cycle, "the follower was granted after the chain closed"
    await env.wait_done(blockers, 1500)
    await env.final_check()


@cocotb.test()
async def test_interleaved_beats(dut):
    """Many misses on every cache with beats of different IDs interleaved and every channel stalled at random."""
    env = await bring_up(dut, "test_interleaved_beats", seed=43, bases=SPLIT_BASES, watchdog=3000)
    rng = random.Random(43)
    env.host.set_backpressure(0.3)
    pendings = []
    for cache in CACHES:
        cfg = CONFIGS[cache]
        lines = [cfg.line_from(s, t) for s in range(0, 64, 4) for t in range(2)]
        pendings += random_traffic(env, cache, rng, 120, lines, write_ratio=0.3, gap=(0, 2))
    await env.wait_done(pendings, 8000, "the interleaved traffic")
    assert env.axi.stats["interleaved_beats"] > 0, "no beats of different IDs were interleaved"
    await env.final_check()
    await check_counters(env)


@cocotb.test()
async def test_decerr_one_beat_fill(dut):
    """DECERR on a one-beat fill answers every waiter ST_HOST_ERR, on CQC, SRQC, MPT and MTT."""
    env = await bring_up(dut, "test_decerr_one_beat_fill", seed=44, watchdog=2000, strict_chains=True)
    rng = random.Random(44)
    env.core.set_fixed_latency(250)
    for cache in ("cqc", "srqc", "mpt", "mtt"):
        cfg = CONFIGS[cache]
        line = cfg.line_from(9, 3)
        env.core.inject("read", AXI_DECERR, env.line_matcher(cache, line))
        start = env.cycle + 4
        chain = [env.read(cache, 0, line << cfg.offset_bits, not_before=start)]
        chain += [env.write(cache, n, (line << cfg.offset_bits) | n % cfg.entries_per_line,
                            random_entry(rng, cache), full_mask(cache), not_before=start + 2 + n)
                  for n in range(1, 4)]
        await env.wait_done(chain, 1000, f"{cache} chain on a DECERR fill")
        assert [p.status for p in chain] == [ST_HOST_ERR] * 4, f"{cache}: {[p.status for p in chain]}"
        after = env.read(cache, 5, (line << cfg.offset_bits) | 1 % cfg.entries_per_line)
        await env.wait_done([after], 1000)
        assert after.status == ST_OK
    await env.final_check()


@cocotb.test()
async def test_decerr_fill_long_chain(dut):
    """DECERR on a fill with ten entries chained answers every one ST_HOST_ERR, and a later read refetches."""
    env = await bring_up(dut, "test_decerr_fill_long_chain", seed=45, watchdog=3000, strict_chains=True)
    rng = random.Random(45)
    env.core.set_fixed_latency(300)
    cache = "mpt"
    cfg = CONFIGS[cache]
    line = cfg.line_from(11, 2)
    env.core.inject("read", AXI_DECERR, env.line_matcher(cache, line))
    start = env.cycle + 4
    chain = [env.read(cache, 0, line << cfg.offset_bits, not_before=start)]
    for n in range(1, 10):
        client = n % NUM_CLIENTS
        if n % 2:
            chain.append(env.write(cache, client, line << cfg.offset_bits, random_entry(rng, cache), full_mask(cache),
                                   not_before=start + 2 + n))
        else:
            chain.append(env.read(cache, client, line << cfg.offset_bits, not_before=start + 2 + n))
    await env.wait_done(chain, 1500, "ten entries on a DECERR fill")
    assert [p.status for p in chain] == [ST_HOST_ERR] * 10, [p.status for p in chain]
    assert len(fills_of(env, cache, line)) == 1, "one host read for the whole chain"
    after = env.read(cache, 3, line << cfg.offset_bits)
    await env.wait_done([after], 1500)
    assert after.status == ST_OK
    assert len(fills_of(env, cache, line)) == 2, "the later read fetches the line again"
    await env.final_check()


@cocotb.test()
async def test_writeback_error_poisons(dut):
    """SLVERR on a write-back's B poisons the line for the write waiting on it and for every later request."""
    env = await bring_up(dut, "test_writeback_error_poisons", seed=45, watchdog=3000)
    rng = random.Random(45)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        set_index = 20
        await fill_set_dirty(env, cache, set_index, [1, 2, 3, 4])
        victim = cfg.line_from(set_index, 1)
        index = victim << cfg.offset_bits
        hold = env.core.hold_writes(env.line_matcher(cache, victim))
        env.core.inject("write", AXI_SLVERR, env.line_matcher(cache, victim))
        miss = env.read(cache, 5, env.index_of(cache, set_index, 9))
        await env.wait_for(lambda: (cache, victim) in env.axi.writes_by_line, 1500, "the write-back")
        early_read = env.read(cache, 0, index, expect_fixed=True)
        await env.wait_done([early_read], 50)
        waiting = [env.write(cache, 1, index, random_entry(rng, cache), full_mask(cache)),
                   env.read(cache, 2, index)]
        await env.cycles(20)
        env.core.release(hold)
        await env.wait_for(lambda: (cache, victim) not in env.axi.writes_by_line, 1500, "the failed B")
        await env.wait_done(waiting + [miss], 1500)
        assert early_read.status == ST_OK
        assert [p.status for p in waiting] == [ST_POISONED] * 2, f"{cache}: {[p.status for p in waiting]}"
        later = [env.read(cache, 3, index, expect_fixed=True),
                 env.write(cache, 4, index, random_entry(rng, cache), full_mask(cache), expect_fixed=True)]
        await env.wait_done(later, 100)
        assert [p.status for p in later] == [ST_POISONED] * 2
        assert len(fills_of(env, cache, victim)) == 1, "the poisoned line was fetched again"
    await env.final_check()


@cocotb.test()
async def test_writeback_split_b_error(dut):
    """DECERR on the second piece of a split write-back fails it, with a chained write waiting."""
    env = await bring_up(dut, "test_writeback_split_b_error", seed=46, bases=SPLIT_BASES, watchdog=3000)
    rng = random.Random(46)
    cache = "qpc"
    cfg = CONFIGS[cache]
    await fill_set_dirty(env, cache, 15, [0, 1, 2, 3])
    victim = 15
    second_piece = (env.model[cache].line_address(victim) // 4096 + 1) * 4096
    hold = env.core.hold_writes(env.line_matcher(cache, victim))
    env.core.inject("write", AXI_DECERR, lambda burst: burst.address == second_piece)
    miss = env.read(cache, 5, env.index_of(cache, 15, 4))
    await env.wait_for(lambda: (cache, victim) in env.axi.writes_by_line, 1500, "the split write-back")
    chained = env.write(cache, 1, victim, random_entry(rng, cache), full_mask(cache))
    await env.cycles(30)
    env.core.release(hold)
    await env.wait_done([chained, miss], 1500)
    assert chained.status == ST_POISONED, f"status {chained.status}"
    later = env.read(cache, 2, victim, expect_fixed=True)
    await env.wait_done([later], 100)
    assert later.status == ST_POISONED
    assert env.axi.stats["split_writes"] >= 1
    await env.final_check()


@cocotb.test()
async def test_error_record_and_irq(dut):
    """A failed fill and a failed write-back fill the error record once, set their classes and raise irq_o."""
    env = await bring_up(dut, "test_error_record_and_irq", seed=47, watchdog=3000)
    regs = env.registers
    rng = random.Random(47)
    assert await regs.read("SB_ID") == 0x5342_0101
    await regs.read_at(regs.table("qpc", 0) + 0xC, error_expected=True)
    await regs.read_at(regs.address("SB_MAINT_ERROR") + 4, error_expected=True)
    await regs.write("SB_IRQ_ENABLE", regs.address("SB_CLASS_FILL") | regs.address("SB_CLASS_WRITE_BACK"))
    assert int(dut.irq_o.value) == 0

    # Failed fill of MTT index 8k+5: the record names the line's first entry
    cache, cfg = "mtt", CONFIGS["mtt"]
    line = cfg.line_from(7, 2)
    env.core.inject("read", AXI_SLVERR, env.line_matcher(cache, line))
    failed = env.read(cache, 0, (line << cfg.offset_bits) | 5)
    await env.wait_done([failed], 1500)
    await env.cycles(4)
    record = await regs.read("SB_ERR_RECORD")
    status = await regs.read("SB_IRQ_STATUS")
    index = await regs.read("SB_ERR_INDEX")
    seen = f"ERR_RECORD {record:#x}, ERR_INDEX {index:#x}, IRQ_STATUS {status:#x}, irq_o {dut.irq_o.value}"
    expected = (regs.address("SB_CACHE_MTT") << regs.address("SB_ERR_RECORD_CACHE_SHIFT")) | (
        regs.address("SB_ERR_FILL_SLVERR") << regs.address("SB_ERR_RECORD_KIND_SHIFT")) | regs.address(
        "SB_ERR_RECORD_VALID")
    assert record == expected, f"after a failed MTT fill expected ERR_RECORD {expected:#x}, saw {seen}"
    assert index == line << cfg.offset_bits, f"expected ERR_INDEX {line << cfg.offset_bits:#x}, saw {seen}"
    assert status == regs.address("SB_CLASS_FILL") and int(dut.irq_o.value) == 1, seen

    # A second error only sets overflow, and a write-back error sets its own class
    cache, cfg = "cqc", CONFIGS["cqc"]
    await fill_set_dirty(env, cache, 11, [1, 2, 3, 4])
    env.core.inject("write", AXI_DECERR, env.line_matcher(cache, cfg.line_from(11, 1)))
    miss = env.read(cache, 1, env.index_of(cache, 11, 7))
    await env.wait_done([miss], 1500)
    await env.wait_for(lambda: any(w.cache == cache and w.error for w in env.writeback_log), 1500, "the failed B")
    await env.cycles(4)
    record = await regs.read("SB_ERR_RECORD")
    assert record & regs.address("SB_ERR_RECORD_OVERFLOW")
    assert (record >> regs.address("SB_ERR_RECORD_CACHE_SHIFT")) & 7 == regs.address("SB_CACHE_MTT")
    classes = regs.address("SB_CLASS_FILL") | regs.address("SB_CLASS_WRITE_BACK")
    assert await regs.read("SB_IRQ_STATUS") == classes

    # Clearing
    await regs.write("SB_ERR_RECORD", regs.address("SB_ERR_RECORD_VALID"))
    await regs.write("SB_IRQ_STATUS", classes)
    assert await regs.read("SB_ERR_RECORD") & 3 == 0
    assert await regs.read("SB_IRQ_STATUS") == 0
    assert int(dut.irq_o.value) == 0
    await env.final_check()
