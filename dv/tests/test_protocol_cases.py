"""Directed tests of the protocol models' counterexamples whose features are built."""

import random

import cocotb

from scenarios import bring_up, fill_set_dirty, full_mask, random_entry, random_mask
from sb_types import CONFIGS, NUM_CLIENTS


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
