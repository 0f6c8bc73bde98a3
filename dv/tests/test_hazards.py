"""Requests that meet on one line or resource, and the cases of the design review."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from maint_driver import MaintDriver
from scenarios import (
    bring_up, fill_set_dirty, full_mask, hold_fills, hold_reads_of_lines, random_entry, random_mask, release_fills,
    set_way_masks,
)
from sb_types import AXI_SLVERR, CONFIGS, NUM_CLIENTS, PID_WIDTH, ST_HOST_ERR, ST_OK, ST_POISONED

CACHES = list(CONFIGS)


def fills_of(env, cache, line):
    return [read for read in env.fill_log if read.cache == cache and read.line == line]


def reads_in_flight(env, cache):
    return sum(1 for read in env.axi.reads_by_id.values() if read.cache == cache)


@cocotb.test()
async def test_write_to_pending_fill(dut):
    """Writes granted from just after the miss to just after the fill merge or hit, and land in order."""
    env = await bring_up(dut, "test_write_to_pending_fill", seed=21, watchdog=2000)
    rng = random.Random(21)
    env.core.set_fixed_latency(150)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        for offset in range(0, 24, 3):
            line = cfg.line_from(50 + offset, 2)
            index = line << cfg.offset_bits
            miss = env.read(cache, 0, index, not_before=env.cycle + 3)
            await env.wait_for(lambda: fills_of(env, cache, line) or (cache, line) in env.axi.reads_by_line,
                               400, "the fill to start")
            read = env.axi.reads_by_line.get((cache, line))
            expected_end = (read.first_cycle if read else env.cycle) + 150 + cfg.line_beats
            pendings = [miss]
            for number in range(4):
                when = expected_end - 12 + offset + number
                pendings.append(env.write(cache, 1 + number, index, random_entry(rng, cache),
                                          random_mask(rng, cache), not_before=when))
            pendings.append(env.read(cache, 5, index, not_before=expected_end - 8 + offset))
            await env.wait_done(pendings, 1000, f"{cache} writes around the fill")
            assert len(fills_of(env, cache, line)) == 1
    await env.final_check()


@cocotb.test()
async def test_miss_to_writeback_line(dut):
    """A write and a read to a line in the write-back buffer wait for its B, then fetch it once."""
    env = await bring_up(dut, "test_miss_to_writeback_line", seed=22, watchdog=3000)
    rng = random.Random(22)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        set_index = 60
        await fill_set_dirty(env, cache, set_index, [1, 2, 3, 4])
        victim = cfg.line_from(set_index, 1)
        hold = env.core.hold_writes(env.line_matcher(cache, victim))
        miss = env.read(cache, 5, env.index_of(cache, set_index, 9))
        await env.wait_for(lambda: (cache, victim) in env.axi.writes_by_line, 1500, "the write-back")
        index = env.index_of(cache, set_index, 1)
        waiting = [env.write(cache, 1, index, random_entry(rng, cache), full_mask(cache)),
                   env.read(cache, 2, index),
                   env.write(cache, 3, index, random_entry(rng, cache), 0x3)]
        await env.cycles(200)
        assert not any(p.done for p in waiting), "a request to the line finished before its write-back's B"
        assert not fills_of(env, cache, victim)[1:], "the line was fetched while its write-back awaited B"
        env.core.release(hold)
        await env.wait_done(waiting + [miss], 2000, f"{cache} chain behind the write-back")
        assert len(fills_of(env, cache, victim)) == 2
    await env.final_check()


@cocotb.test()
async def test_pid_exhaustion_one_target(dut):
    """More requests to one line than the cache has PIDs: the extra ones wait in the retry queue, in order."""
    env = await bring_up(dut, "test_pid_exhaustion_one_target", seed=23, watchdog=3000)
    rng = random.Random(23)
    env.core.set_fixed_latency(600)
    everything = []
    for cache in CACHES:
        cfg = CONFIGS[cache]
        line = cfg.line_from(70, 4)
        start = env.cycle + 4
        for number in range(cfg.pids + 24):
            client = number % NUM_CLIENTS
            index = line << cfg.offset_bits | rng.randrange(cfg.entries_per_line)
            if number % 4 == 1:
                everything.append(env.write(cache, client, index, random_entry(rng, cache),
                                            random_mask(rng, cache), not_before=start + number))
            else:
                everything.append(env.read(cache, client, index, not_before=start + number))
    await env.wait_done(everything, 6000, "every chained request")
    for cache in CACHES:
        assert len(fills_of(env, cache, CONFIGS[cache].line_from(70, 4))) == 1, f"{cache}: more than one read"
    await env.final_check()


@cocotb.test()
async def test_fill_error_with_waiters(dut):
    """SLVERR on a fill answers the whole chain ST_HOST_ERR and drops its writes; the next read refetches."""
    env = await bring_up(dut, "test_fill_error_with_waiters", seed=24, watchdog=2000, strict_chains=True)
    rng = random.Random(24)
    env.core.set_fixed_latency(300)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        line = cfg.line_from(80, 6)
        index = line << cfg.offset_bits
        env.core.inject("read", AXI_SLVERR, env.line_matcher(cache, line))
        start = env.cycle + 4
        chain = [env.read(cache, 0, index, not_before=start)]
        for number in range(5):
            if number % 2:
                chain.append(env.write(cache, 1 + number, index, random_entry(rng, cache), full_mask(cache),
                                       not_before=start + 3 + number))
            else:
                chain.append(env.read(cache, 1 + number, index, not_before=start + 3 + number))
        await env.wait_done(chain, 1500, f"{cache} failed chain")
        assert [p.status for p in chain] == [ST_HOST_ERR] * 6, f"{cache}: {[p.status for p in chain]}"
        again = env.read(cache, 2, index)
        await env.wait_done([again], 1500)
        assert again.status == ST_OK and len(fills_of(env, cache, line)) == 2
    await env.final_check()


@cocotb.test()
async def test_rsp_backpressure_isolation(dut):
    """One client stops taking responses; other clients' chains and other caches' fills still complete."""
    env = await bring_up(dut, "test_rsp_backpressure_isolation", seed=25, watchdog=3000)
    rng = random.Random(25)
    env.set_response_ready("cqc", 0, 0.0)
    stalled, others = [], []
    for number in range(12):
        line = CONFIGS["cqc"].line_from(90 + number % 3, number // 3)
        stalled.append(env.read("cqc", 0, line, not_before=env.cycle + 2 + number))
        others.append(env.read("cqc", 1 + number % 5, line, not_before=env.cycle + 4 + number))
    for cache in CACHES:
        cfg = CONFIGS[cache]
        for number in range(20):
            line = cfg.line_from(100 + number, 1)
            others.append(env.write(cache, 1 + number % 5, line << cfg.offset_bits, random_entry(rng, cache),
                                    full_mask(cache), not_before=env.cycle + 10 + number))
    await env.wait_done(others, 3000, "the other clients' responses while CQC client 0 is stalled")
    assert not all(p.done for p in stalled)
    env.set_response_ready("cqc", 0, 1.0)
    await env.wait_done(stalled, 2000, "the stalled client's responses")
    await env.final_check()


@cocotb.test()
async def test_release_no_starvation(dut):
    """A client that issues a hit every cycle still gets its released responses."""
    env = await bring_up(dut, "test_release_no_starvation", seed=26, watchdog=3000)
    env.core.set_fixed_latency(200)
    for cache in ("qpc", "mtt"):
        cfg = CONFIGS[cache]
        resident = cfg.line_from(5, 0) << cfg.offset_bits
        await env.warm(cache, [resident])
        start = env.cycle + 4
        misses = [env.read(cache, 0, cfg.line_from(110 + n, 1) << cfg.offset_bits, not_before=start + n)
                  for n in range(8)]
        hits = [env.read(cache, 0, resident, not_before=start + 8 + n, expect_fixed=True) for n in range(500)]
        await env.wait_done(misses, 1200, f"{cache} released responses of a client that hits every cycle")
        await env.wait_done(hits, 1200)
    await env.final_check()


@cocotb.test()
async def test_evict_then_read_back_to_back(dut):
    """Miss M evicts dirty V, and a read of V follows 0 to 3 cycles later: V is never fetched ahead of its B."""
    env = await bring_up(dut, "test_evict_then_read_back_to_back", seed=27, watchdog=3000)
    deltas = {}
    for cache in ("qpc", "mpt", "mtt"):
        cfg = CONFIGS[cache]
        for delta in range(4):
            set_index = 120 + delta
            await fill_set_dirty(env, cache, set_index, [1, 2, 3, 4])
            start = env.cycle + 5
            miss = env.read(cache, 0, env.index_of(cache, set_index, 9), not_before=start)
            read = env.read(cache, 1, env.index_of(cache, set_index, 1), not_before=start + delta)
            await env.wait_done([miss, read], 3000, f"{cache} evict and read back, delta {delta}")
            deltas.setdefault(cache, []).append(read.grant - miss.grant)
    dut._log.info(f"read-after-miss grant distances: {deltas}")
    assert all(1 in seen for seen in deltas.values()), f"the one-cycle case was not produced: {deltas}"
    await env.final_check()


@cocotb.test()
async def test_b_between_s1_and_s3(dut):
    """A write-back's B lands at every cycle around a chained write's S1 to S3; nothing hangs or reads early."""
    env = await bring_up(dut, "test_b_between_s1_and_s3", seed=28, watchdog=2000)
    rng = random.Random(28)
    env.core.set_fixed_latency(80)
    seen = []
    cache = "mpt"
    cfg = CONFIGS[cache]
    for number, release_at in enumerate(range(-4, 7)):
        set_index = 140 + number
        await fill_set_dirty(env, cache, set_index, [1, 2, 3, 4])
        victim = cfg.line_from(set_index, 1)
        hold = env.core.hold_writes(env.line_matcher(cache, victim))
        miss = env.read(cache, 5, env.index_of(cache, set_index, 9))
        await env.wait_for(lambda: (cache, victim) in env.axi.writes_by_line, 1000, "the write-back")
        await env.cycles(120)
        start = env.cycle + 10
        write = env.write(cache, 1, env.index_of(cache, set_index, 1), random_entry(rng, cache),
                          full_mask(cache), not_before=start)
        await env.wait_for(lambda: env.cycle >= start + release_at, 100, "the release cycle")
        env.core.release(hold)
        await env.wait_done([write, miss], 2000, f"write with the B released at {release_at}")
        b_cycle = [w.last_cycle for w in env.writeback_log if w.cache == cache and w.line == victim][-1]
        seen.append(b_cycle - write.grant)
    dut._log.info(f"B handshake minus write grant: {seen}")
    assert {1, 2, 3} <= set(seen), f"the B did not land in S1 to S3 of the write: {seen}"
    await env.final_check()


@cocotb.test()
async def test_retry_same_line_pair(dut):
    """With no PID free, a write and a read of one line both wait in the retry queue and replay in order."""
    env = await bring_up(dut, "test_retry_same_line_pair", seed=29, watchdog=3000)
    rng = random.Random(29)
    env.core.set_fixed_latency(500)
    for cache in ("cqc", "mpt"):
        cfg = CONFIGS[cache]
        start = env.cycle + 4
        blockers = [env.read(cache, n % 4, cfg.line_from(150 + n % 40, 1 + n // 40) << cfg.offset_bits,
                             not_before=start + n) for n in range(cfg.pids)]
        await env.wait_for(lambda: reads_in_flight(env, cache) == cfg.pids, 400, f"every {cache} PID in use")
        index = cfg.line_from(200, 7) << cfg.offset_bits
        pair = [env.write(cache, 4, index, random_entry(rng, cache), full_mask(cache)),
                env.read(cache, 5, index),
                env.write(cache, 4, index, random_entry(rng, cache), 0x1),
                env.read(cache, 5, index)]
        await env.wait_done(blockers + pair, 4000, f"{cache} retried pair")
        assert all(p.status == ST_OK for p in pair)
    await env.final_check()


@cocotb.test()
async def test_wait_queue_wake(dut):
    """A miss to a set whose four ways are all pending parks, takes later requests to its line, then wakes."""
    env = await bring_up(dut, "test_wait_queue_wake", seed=30, watchdog=3000)
    rng = random.Random(30)
    env.core.set_fixed_latency(400)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        set_index = 101
        start = env.cycle + 4
        pending_ways = [env.read(cache, n, env.index_of(cache, set_index, 1 + n), not_before=start + n)
                        for n in range(4)]
        parked = env.index_of(cache, set_index, 9)
        later = [env.write(cache, 4, parked, random_entry(rng, cache), full_mask(cache), not_before=start + 8),
                 env.read(cache, 5, parked, not_before=start + 9),
                 env.read(cache, 4, parked, not_before=start + 12)]
        await env.wait_done(pending_ways + later, 3000, f"{cache} parked miss")
        assert len(fills_of(env, cache, cfg.line_from(set_index, 9))) == 1
        assert min(p.rsp_cycle for p in later) > min(p.rsp_cycle for p in pending_ways)
    await env.final_check()


@cocotb.test()
async def test_pid_exhaustion_full_rate(dut):
    """Misses at one request per cycle on every cache run the PID pool and retry queue dry; none is lost."""
    env = await bring_up(dut, "test_pid_exhaustion_full_rate", seed=31, watchdog=3000)
    rng = random.Random(31)
    env.core.set_fixed_latency(400)
    pendings = []
    start = env.cycle + 4
    for cache in CACHES:
        cfg = CONFIGS[cache]
        count = cfg.pids + 60
        for number in range(count):
            line = cfg.line_from(number % cfg.sets, 2 + number // cfg.sets)
            index = line << cfg.offset_bits
            if number % 5 == 0:
                pendings.append(env.write(cache, number % NUM_CLIENTS, index, random_entry(rng, cache),
                                          full_mask(cache), not_before=start + number))
            else:
                pendings.append(env.read(cache, number % NUM_CLIENTS, index, not_before=start + number))
    await env.wait_done(pendings, 8000, "every request of the full-rate miss burst")
    refused = {cache: sum(env.requests[cache].refused) for cache in CACHES}
    dut._log.info(f"refused request cycles: {refused}")
    assert any(refused.values()), "request ready never dropped, so the retry queue never filled"
    await env.final_check()


@cocotb.test()
async def test_hot_line_write_stream(dut):
    """Writes to one resident QPC line at one per cycle are all accepted and answered at t+5."""
    env = await bring_up(dut, "test_hot_line_write_stream", seed=32, watchdog=1000)
    rng = random.Random(32)
    cache = "qpc"
    index = CONFIGS[cache].line_from(12, 0)
    await env.warm(cache, [index])
    start = env.cycle + 4
    port = env.requests[cache]
    refused_before, idle_before = port.refused_cycles, port.idle_cycles
    writes = []
    for number in range(300):
        if number % 7 == 6:
            writes.append(env.read(cache, number % NUM_CLIENTS, index, not_before=start + number,
                                   expect_fixed=True))
        else:
            writes.append(env.write(cache, number % NUM_CLIENTS, index, random_entry(rng, cache),
                                    random_mask(rng, cache, 0), not_before=start + number, expect_fixed=True))
    await env.wait_done(writes, 1000, "the write stream")
    refused = port.refused_cycles - refused_before
    lost = port.idle_cycles - idle_before
    first = next((p for p in writes if p.grant != p.presented), None)
    assert refused == 0, (f"{refused} cycles with a request refused and {lost} with no grant in the stream of "
                          f"{len(writes)}, the first refused request presented in cycle "
                          f"{first.presented if first else None}, {writes.index(first) if first else None} "
                          f"cycles into the stream")
    await env.final_check()


@cocotb.test()
async def test_chain_head_pid_reuse(dut):
    """A chain head answered before its chain has closed keeps its PID until the walk ends."""
    env = await bring_up(dut, "test_chain_head_pid_reuse", seed=33, watchdog=3000)
    rng = random.Random(33)
    cache = "cqc"
    cfg = CONFIGS[cache]
    env.core.set_fixed_latency(300)
    line = cfg.line_from(210, 1)
    start = env.cycle + 4
    chain = [env.read(cache, n % NUM_CLIENTS, line, not_before=start + n) for n in range(12)]
    blockers = [env.read(cache, 1 + n % 5, cfg.line_from(220 + n % 30, 2 + n // 30), not_before=start + 20 + n)
                for n in range(cfg.pids - 1)]
    followers = [env.write(cache, 0, cfg.line_from(230 + n, 3), random_entry(rng, cache), full_mask(cache),
                           not_before=start + 60 + n) for n in range(8)]
    await env.wait_done(chain + blockers + followers, 4000, "chain, blockers and followers")
    await env.final_check()


@cocotb.test()
async def test_all_writeback_slots_poisoned(dut):
    """With every write-back slot poisoned, misses that need no slot still complete, parked ones included."""
    env = await bring_up(dut, "test_all_writeback_slots_poisoned", seed=91, watchdog=4000)
    rng = random.Random(91)
    env.core.set_fixed_latency(333)
    cache = "mpt"
    cfg = CONFIGS[cache]
    for set_index in range(cfg.wb_slots):
        env.core.inject("write", AXI_SLVERR, env.line_matcher(cache, cfg.line_from(set_index, 0)))
        write = env.write(cache, 0, set_index, random_entry(rng, cache), full_mask(cache))
        await env.wait_done([write], 2000, f"the write of set {set_index}")
        reads = [env.read(cache, 1, set_index + cfg.sets * k) for k in range(1, 5)]
        await env.wait_done(reads, 3000, f"the evicting reads of set {set_index}")
    await env.wait_for(lambda: not env.core.writes_in_flight(), 2000, "the failed B responses")
    await env.cycles(20)
    poisoned = sum(1 for write in env.writeback_log if write.cache == cache and write.error)
    assert poisoned == cfg.wb_slots, f"{poisoned} write-backs failed, expected {cfg.wb_slots}"

    # More misses than PIDs, to invalid ways, then five misses to one set so the last parks
    start = env.cycle + 4
    misses = [env.read(cache, n % NUM_CLIENTS, cfg.line_from(64 + n, 1), not_before=start + n) for n in range(100)]
    parked = [env.read(cache, 5, cfg.line_from(300, 2 + k), not_before=start + 100 + k) for k in range(5)]
    await env.wait_done(misses + parked, 6000, "the misses that need no write-back slot")
    assert all(pending.status == ST_OK for pending in misses + parked)
    if env.errors:
        raise AssertionError(env.errors[0])


@cocotb.test()
async def test_writes_drain_under_way0_hits(dut):
    """Hits every cycle to way 0 of every set hold back neither queued writes nor installs."""
    env = await bring_up(dut, "test_writes_drain_under_way0_hits", seed=92, watchdog=4000)
    rng = random.Random(92)
    env.core.set_fixed_latency(333)
    cache = "mpt"
    cfg = CONFIGS[cache]
    await env.warm(cache, list(range(cfg.sets)), limit=20000)

    # Reads rotate over three clients because one client's credits allow less than one a cycle
    start = env.cycle + 4
    length = 3000
    reads = [env.read(cache, (0, 2, 4)[t % 3], t % cfg.sets, not_before=start + t) for t in range(length)]
    writes = [env.write(cache, 1, index, random_entry(rng, cache), full_mask(cache), not_before=start + 10 + index)
              for index in (1, 2, 3)]
    writes += [env.write(cache, 1, 4 + n, random_entry(rng, cache), full_mask(cache), not_before=start + 20 + n)
               for n in range(20)]
    misses = [env.read(cache, 3, cfg.sets + 7, not_before=start + 30),
              env.read(cache, 3, cfg.sets + 8, not_before=start + 31)]
    await env.wait_done(writes + misses, length + 3000, "the writes and the misses")
    last = max(pending.rsp_cycle for pending in writes + misses)
    assert last < start + 1000, f"writes or installs waited until cycle {last - start} of a {length}-cycle read stream"
    await env.wait_done(reads, length + 3000)
    assert all(pending.status == ST_OK for pending in writes + misses)
    if env.errors:
        raise AssertionError(env.errors[0])


async def evict_with_held_b(env, rng, cache, line, client=0):
    """Dirty the line, evict it from its set and keep its write-back's B back, to be answered SLVERR.

    Way 0 takes the line, three misses fill ways 1 to 3, and the fourth evicts way 0, which the tree PLRU
    then points at. Returns the hold, for release().
    """
    cfg = CONFIGS[cache]
    set_index, tag = cfg.set_of_line(line), cfg.tag_of_line(line)
    match = env.line_matcher(cache, line)
    env.core.inject("write", AXI_SLVERR, match)
    hold = env.core.hold_writes(match)
    write = env.write(cache, client, line << cfg.offset_bits, random_entry(rng, cache), full_mask(cache))
    await env.wait_done([write], 1000, "the write that dirties the line")
    for other in range(1, 5):
        read = env.read(cache, client, cfg.line_from(set_index, tag + other) << cfg.offset_bits)
        await env.wait_done([read], 1000, "a miss that fills the set")
    await env.wait_for(lambda: any(match(write) for write in env.core.writes), 200, "the line's write-back")
    return hold


@cocotb.test()
async def test_retried_read_after_failed_writeback_invalidate(dut):
    """A read of a line whose write-back awaits its B waits in the retry queue for a PID; the B fails and the
    driver invalidates the line before the read replays.

    The read was granted before the invalidate was queued and after the line's last write, whose data is lost,
    so it must be answered ST_POISONED. A read granted after the invalidate completed gets the host copy.
    """
    env = await bring_up(dut, "test_retried_read_after_failed_writeback_invalidate", seed=31, watchdog=2000,
                         read_latency=(60, 60), write_latency=(60, 60))
    rng = random.Random(31)
    maint = MaintDriver(env)
    cache, cfg = "srqc", CONFIGS["srqc"]
    victim = cfg.line_from(10, 1)
    index = victim << cfg.offset_bits

    # V evicted dirty, its B held, and a write that waits for the B
    hold = await evict_with_held_b(env, rng, cache, victim)
    chained = env.write(cache, 1, index, random_entry(rng, cache), full_mask(cache))
    await env.cycles(20)
    assert chained.grant is not None and not chained.done, "the write to the evicted line did not wait"

    # Every PID on a held fill of another line
    others = [cfg.line_from(20 + n, 1) for n in range(cfg.pids)]
    holders = await hold_reads_of_lines(env, cache, others)

    # The read of V waits for a PID
    retried = env.read(cache, 5, index)
    await env.cycles(30)
    assert retried.grant is not None and not retried.done, "the read of the evicted line was answered early"

    # The B fails, the driver frees the slot, then the PIDs come back
    env.core.release(hold)
    await env.wait_done([chained], 300, "the write waiting for the failed B")
    assert chained.status == ST_POISONED, f"the chained write answered {chained.status}, expected ST_POISONED"
    failed = max(w.last_cycle for w in env.writeback_log if w.cache == cache and w.line == victim)
    command = await maint.invalidate(cache, index)
    assert await maint.wait(command, 500) == ST_OK
    release_fills(env, cache, others, env.cycle + 5)

    limit = env.cycle + 1000
    await env.wait_for(lambda: retried.done or env.cycle > limit, 1100, "the retried read")
    assert retried.done, f"the read of line {victim:#x} granted in cycle {retried.grant} was not answered by cycle {limit}"
    assert retried.status == ST_POISONED, \
        (f"read of line {victim:#x} granted in cycle {retried.grant}, before the B failed in cycle {failed} and "
         f"the invalidate was queued in cycle {command.started}, answered {retried.status} in cycle "
         f"{retried.rsp_cycle}, expected ST_POISONED ({ST_POISONED})")
    await env.wait_done(holders, 1000, "the held misses")

    # After the invalidate the host copy is current
    after = env.read(cache, 5, index)
    await env.wait_done([after], 1000, "a read after the invalidate")
    assert after.status == ST_OK
    await env.final_check()


@cocotb.test()
async def test_parked_write_after_failed_writeback_invalidate(dut):
    """As above, but the request to the line is a write that waits in its set's wait queue: its function may use
    only way 0, which is fill-pending for another line when the B fails and the driver invalidates the line.

    The write must be answered ST_POISONED, and a read granted after the invalidate gets the host copy.
    """
    env = await bring_up(dut, "test_parked_write_after_failed_writeback_invalidate", seed=32, watchdog=2000,
                         read_latency=(60, 60), write_latency=(60, 60))
    rng = random.Random(32)
    maint = MaintDriver(env)
    cache, cfg = "srqc", CONFIGS["srqc"]
    func, set_index = 7, 12
    victim = cfg.line_from(set_index, 1)
    index = victim << cfg.offset_bits
    await set_way_masks(env, func, {cache: 0x1})
    wait_queue = getattr(dut, f"u_{cache}").u_cache.u_mshr.u_wait

    # V evicted dirty with its B held, then way 0 fill-pending for another line of the function
    hold = await evict_with_held_b(env, rng, cache, victim)
    pending_line = cfg.line_from(set_index, 6)
    hold_fills(env, cache, [pending_line])
    fill = env.read(cache, 0, pending_line << cfg.offset_bits, func=func)
    await env.cycles(20)
    assert fill.grant is not None and not fill.done

    # A write of V parks on way 0
    parked = env.write(cache, 5, index, random_entry(rng, cache), full_mask(cache), func=func)
    await env.cycles(30)
    assert parked.grant is not None and not parked.done, \
        f"the write of the evicted line granted in {parked.grant} was answered {parked.status} in {parked.rsp_cycle}"
    assert int(wait_queue.parked_o.value) != 0, "the write of the evicted line did not park"

    # The B fails, the driver frees the slot, then way 0 closes
    env.core.release(hold)
    await env.wait_for(lambda: any(w.error for w in env.writeback_log if w.cache == cache and w.line == victim),
                       300, "the failed B")
    failed = max(w.last_cycle for w in env.writeback_log if w.cache == cache and w.line == victim)
    command = await maint.invalidate(cache, index)
    assert await maint.wait(command, 500) == ST_OK
    release_fills(env, cache, [pending_line], env.cycle + 5)

    limit = env.cycle + 1000
    await env.wait_for(lambda: parked.done or env.cycle > limit, 1100, "the parked write")
    assert parked.done, f"the write of line {victim:#x} granted in cycle {parked.grant} was not answered by cycle {limit}"
    assert parked.status == ST_POISONED, \
        (f"write of line {victim:#x} granted in cycle {parked.grant}, before the B failed in cycle {failed} and "
         f"the invalidate was queued in cycle {command.started}, answered {parked.status} in cycle "
         f"{parked.rsp_cycle}, expected ST_POISONED ({ST_POISONED})")
    assert fill.status == ST_OK

    after = env.read(cache, 5, index, func=func)
    await env.wait_done([after], 1000, "a read after the invalidate")
    assert after.status == ST_OK
    await set_way_masks(env, func, {})
    await env.final_check()


@cocotb.test()
async def test_retried_read_invalidate_sweep(dut):
    """The read of the case above is taken up again at a sweep of cycles around the driver's invalidate.

    The two PIDs that the read waits for are freed earlier or later from one run to the next, so its replay
    reaches S3 before the invalidate frees the slot, while it is in flight in the invalidate's S3 cycle, or
    after. The read was granted before the B failed, so in every run it must be answered ST_POISONED.
    """
    env = await bring_up(dut, "test_retried_read_invalidate_sweep", seed=33, watchdog=3000,
                         read_latency=(60, 60), write_latency=(60, 60))
    rng = random.Random(33)
    maint = MaintDriver(env)
    cache, cfg = "srqc", CONFIGS["srqc"]
    engine = getattr(dut, f"u_{cache}").u_cache
    pipe, retry = engine.u_tag_pipe, engine.u_retry_queue

    # Replay in flight, from its grant to its S3, in the cycle the invalidate frees the slot
    meets = []

    async def watch():
        while True:
            await RisingEdge(dut.clk_i)
            if int(pipe.wb_release_valid_o.value):
                meets.append(int(retry.in_flight_q.value))

    watcher = cocotb.start_soon(watch())
    outcomes = []
    for run_number, offset in enumerate(list(range(10)) + [20, 40]):
        victim = cfg.line_from(run_number, 1)
        index = victim << cfg.offset_bits
        hold = await evict_with_held_b(env, rng, cache, victim)
        chained = env.write(cache, 1, index, random_entry(rng, cache), full_mask(cache))
        await env.cycles(20)

        # Every PID on a held fill, the last holder claimed behind them
        others = [cfg.line_from(64 + n, 2 + run_number) for n in range(cfg.pids)]
        holders = await hold_reads_of_lines(env, cache, others)
        retried = env.read(cache, 5, index)
        await env.cycles(30)
        assert retried.grant is not None and not retried.done

        # The B fails, then two PIDs come back near the invalidate's S3, counted from the cycle the driver
        # starts to queue the invalidate. A replay takes a PID only while two are free, since the last one is
        # kept for claimed misses.
        env.core.release(hold)
        await env.wait_done([chained], 300, "the write waiting for the failed B")
        before = len(meets)
        release_fills(env, cache, others[:2], env.cycle + offset)
        command = await maint.invalidate(cache, index)
        assert await maint.wait(command, 500) == ST_OK
        await env.wait_done([retried], 600, "the retried read")
        outcomes.append((offset, retried.status, meets[before] if len(meets) > before else None))
        release_fills(env, cache, others[2:], env.cycle + 2)
        await env.wait_done(holders, 1000, "the held misses")

    watcher.cancel()
    wrong = [(offset, status) for offset, status, _ in outcomes if status != ST_POISONED]
    assert not wrong, f"retried reads not answered ST_POISONED, as (PID offset, status): {wrong}; " \
        f"(offset, status, replay in flight at the invalidate's S3) of every run: {outcomes}"
    assert any(flight for _, _, flight in outcomes), \
        f"no run had the replay in flight at the invalidate's S3: {outcomes}"
    await env.final_check()


@cocotb.test()
async def test_read_beside_lost_parked_write(dut):
    """The parked write of the case above, with a read of the line granted after the invalidate completed and
    before the write is woken.

    The write must still be answered ST_POISONED. The read comes after the invalidate, so it must not join the
    write's chain and must get the host copy.
    """
    env = await bring_up(dut, "test_read_beside_lost_parked_write", seed=34, watchdog=2000,
                         read_latency=(60, 60), write_latency=(60, 60))
    rng = random.Random(34)
    maint = MaintDriver(env)
    cache, cfg = "srqc", CONFIGS["srqc"]
    func, set_index = 7, 14
    victim = cfg.line_from(set_index, 1)
    index = victim << cfg.offset_bits
    await set_way_masks(env, func, {cache: 0x1})

    hold = await evict_with_held_b(env, rng, cache, victim)
    pending_line = cfg.line_from(set_index, 6)
    hold_fills(env, cache, [pending_line])
    fill = env.read(cache, 0, pending_line << cfg.offset_bits, func=func)
    await env.cycles(20)
    parked = env.write(cache, 5, index, random_entry(rng, cache), full_mask(cache), func=func)
    await env.cycles(30)
    assert parked.grant is not None and not parked.done

    env.core.release(hold)
    await env.wait_for(lambda: any(w.error for w in env.writeback_log if w.cache == cache and w.line == victim),
                       300, "the failed B")
    command = await maint.invalidate(cache, index)
    assert await maint.wait(command, 500) == ST_OK
    after = env.read(cache, 4, index)
    await env.cycles(40)
    assert not after.done, f"the read after the invalidate was answered {after.status} while the write was parked"
    release_fills(env, cache, [pending_line], env.cycle + 5)

    await env.wait_done([parked, after, fill], 1000, "the parked write and the read after the invalidate")
    assert parked.status == ST_POISONED, f"the parked write answered {parked.status}"
    assert after.status == ST_OK, f"the read after the invalidate answered {after.status}"
    await set_way_masks(env, func, {})
    await env.final_check()


# Write-back slot reused while a head waits

def slot_of(transfer):
    return transfer.axi_id & ((1 << PID_WIDTH) - 1)


def writebacks_of(env, cache, line):
    return [write for write in env.writeback_log if write.cache == cache and write.line == line]


def busy_slots(env, cache):
    return {slot_of(write) for write in env.axi.writes_by_id.values() if write.cache == cache}


def fetch_cycles(env, cache, line):
    """AR cycles of the line's host reads, finished or in flight."""
    cycles = [read.first_cycle for read in fills_of(env, cache, line)]
    if (cache, line) in env.axi.reads_by_line:
        cycles.append(env.axi.reads_by_line[(cache, line)].first_cycle)
    return cycles


async def dirty_lines(env, rng, cache, lines, func, limit=2000):
    cfg = CONFIGS[cache]
    writes = [env.write(cache, n % NUM_CLIENTS, line << cfg.offset_bits, random_entry(rng, cache), full_mask(cache),
                        func=func) for n, line in enumerate(lines)]
    await env.wait_done(writes, limit, f"the writes that dirty {len(lines)} {cache} lines")
    assert all(write.status == ST_OK for write in writes)


async def hold_every_slot_but_one(env, rng, cache, func, sets):
    """Evict a dirty line from way 0 of each set and hold every B, leaving exactly one write-back slot free.

    The function's mask allows only way 0, so the write and the read of each set both take it.
    """
    cfg = CONFIGS[cache]
    assert len(sets) == cfg.wb_slots - 1
    lines = [cfg.line_from(set_index, 1) for set_index in sets]
    await dirty_lines(env, rng, cache, lines, func)
    matches = [env.line_matcher(cache, line) for line in lines]
    hold = env.core.hold_writes(lambda write: any(match(write) for match in matches))
    evictors = [env.read(cache, n % NUM_CLIENTS, cfg.line_from(set_index, 2) << cfg.offset_bits, func=func)
                for n, set_index in enumerate(sets)]
    await env.wait_done(evictors, 2000, "the reads that evict the held lines")
    await env.wait_for(lambda: all((cache, line) in env.axi.writes_by_line for line in lines), 500,
                       "the held write-backs")
    slots = busy_slots(env, cache)
    assert len(slots) == cfg.wb_slots - 1, f"{len(slots)} {cache} write-back slots busy, expected {cfg.wb_slots - 1}"
    return hold


async def evict_into_free_slot(env, cache, line, evictor, func, client=0, hold_fill=False):
    """Evict the dirty line from way 0 with a read of evictor and hold its B. Returns the hold, the read and the
    slot that the AW names."""
    cfg = CONFIGS[cache]
    hold = env.core.hold_writes(env.line_matcher(cache, line))
    if hold_fill:
        hold_fills(env, cache, [evictor])
    read = env.read(cache, client, evictor << cfg.offset_bits, func=func)
    await env.wait_for(lambda: (cache, line) in env.axi.writes_by_line, 300, f"the write-back of line {line:#x}")
    return hold, read, slot_of(env.axi.writes_by_line[(cache, line)])


async def wait_writeback_done(env, cache, line, count, limit=500):
    await env.wait_for(lambda: len(writebacks_of(env, cache, line)) >= count, limit,
                       f"the B of {cache} line {line:#x}")
    return writebacks_of(env, cache, line)[count - 1]


async def check_poisoned_then_invalidate(env, maint, cache, line, client=4):
    """A read of a line whose write-back failed is answered ST_POISONED, and after the driver's invalidate the host
    copy."""
    cfg = CONFIGS[cache]
    index = line << cfg.offset_bits
    before = env.read(cache, client, index)
    await env.wait_done([before], 200, f"a read of line {line:#x} after its failed B")
    assert before.status == ST_POISONED, f"read of line {line:#x} after its failed B answered {before.status}"
    command = await maint.invalidate(cache, index)
    assert await maint.wait(command, 500) == ST_OK
    after = env.read(cache, client, index)
    await env.wait_done([after], 500, f"a read of line {line:#x} after the invalidate")
    assert after.status == ST_OK, f"read of line {line:#x} after the invalidate answered {after.status}"


def fail_or_hold_other_line(env, cache, other, fail):
    """Fail M's next B, or hold it; returns the hold, or None when it fails."""
    if fail:
        env.core.inject("write", AXI_SLVERR, env.line_matcher(cache, other))
        return None
    return env.core.hold_writes(env.line_matcher(cache, other))


async def finish_other_line(env, maint, cache, other, fail, hold, evicting):
    """M after L's chain: poisoned until the driver's invalidate if its B failed, else its held B released."""
    if fail:
        await check_poisoned_then_invalidate(env, maint, cache, other)
    else:
        assert (cache, other) in env.axi.writes_by_line, f"the held B of line {other:#x} returned"
        env.core.release(hold)
        await wait_writeback_done(env, cache, other, 1)
    await env.wait_done([evicting], 1000, "the read that evicted M")


@cocotb.test()
async def test_parked_head_slot_reused(dut):
    """A write of line L parks on a fill-pending way 0 while L's write-back waits for its B in slot s. The B
    returns OKAY, and before the head wakes, slot s takes the write-back of another line M.

    In the first run M's B fails, so s is poisoned with M: L's chain must be answered ST_OK with L's data,
    reads of M ST_POISONED until the driver's invalidate and the host copy after it. In the second run M's B is
    held: L's head must fetch and answer its chain while M's write-back still waits.
    """
    env = await bring_up(dut, "test_parked_head_slot_reused", seed=41, watchdog=3000,
                         read_latency=(60, 60), write_latency=(60, 60))
    rng = random.Random(41)
    maint = MaintDriver(env)
    cache, cfg = "srqc", CONFIGS["srqc"]
    func = 7
    await set_way_masks(env, func, {cache: 0x1})
    fillers = await hold_every_slot_but_one(env, rng, cache, func, range(100, 100 + cfg.wb_slots - 1))
    free_slot = None

    for run_number, fail in enumerate((True, False)):
        line, pending_line = cfg.line_from(10 + 2 * run_number, 1), cfg.line_from(10 + 2 * run_number, 2)
        other, evictor = cfg.line_from(11 + 2 * run_number, 1), cfg.line_from(11 + 2 * run_number, 2)
        index = line << cfg.offset_bits
        await dirty_lines(env, rng, cache, [line, other], func)

        # L written back from the last free slot, way 0 left fill-pending
        hold_line, pending, slot = await evict_into_free_slot(env, cache, line, pending_line, func, hold_fill=True)
        free_slot = slot if free_slot is None else free_slot
        assert slot == free_slot, f"line {line:#x} written back from slot {slot}, the free slot was {free_slot}"

        # The head and its chain park behind way 0
        chain = [env.write(cache, 1, index, random_entry(rng, cache), full_mask(cache), func=func),
                 env.read(cache, 2, index, func=func, not_before=env.cycle + 3),
                 env.write(cache, 3, index, random_entry(rng, cache), random_mask(rng, cache), func=func,
                           not_before=env.cycle + 5)]
        await env.cycles(30)
        assert all(p.grant is not None and not p.done for p in chain), "a request of the parked chain was answered"

        # L's B returns, then M takes slot s
        hold_other = fail_or_hold_other_line(env, cache, other, fail)
        env.core.release(hold_line)
        line_b = await wait_writeback_done(env, cache, line, 1)
        assert not line_b.error
        evicting = env.read(cache, 0, evictor << cfg.offset_bits, func=func)
        await env.wait_for(lambda: (cache, other) in env.axi.writes_by_line, 300, f"the write-back of {other:#x}")
        other_aw = env.axi.writes_by_line[(cache, other)]
        assert slot_of(other_aw) == free_slot, \
            f"line {other:#x} written back from slot {slot_of(other_aw)}, expected slot {free_slot}"
        dut._log.info(f"run {run_number}: line {line:#x} AW in slot {slot}, B in cycle {line_b.last_cycle}; "
                      f"line {other:#x} AW in slot {slot_of(other_aw)} in cycle {other_aw.first_cycle}")

        if fail:
            other_b = await wait_writeback_done(env, cache, other, 1)
            assert other_b.error, f"the B of line {other:#x} did not fail"
            chain.append(env.read(cache, 5, index, func=func))
            await env.cycles(20)
        assert not fetch_cycles(env, cache, line)[1:], "the parked head fetched before its way was installed"
        assert not any(p.done for p in chain), "a request of the parked chain was answered before its wake"

        # Way 0 installed, the head wakes and fetches L
        release_fills(env, cache, [pending_line], env.cycle + 2)
        await env.wait_done(chain + [pending], 1000, f"the chain of line {line:#x}")
        statuses = [p.status for p in chain]
        assert statuses == [ST_OK] * len(chain), f"line {line:#x} chain answered {statuses}, expected ST_OK"
        fill_end = fills_of(env, cache, pending_line)[-1].last_cycle
        fetch = fetch_cycles(env, cache, line)[-1]
        assert fetch > fill_end, f"line {line:#x} fetched in cycle {fetch}, before way 0 was filled in {fill_end}"
        await finish_other_line(env, maint, cache, other, fail, hold_other, evicting)

    env.core.release(fillers)
    await set_way_masks(env, func, {})
    await env.final_check()


@cocotb.test()
async def test_fetching_head_slot_reused(dut):
    """A write of line L takes an invalid way and waits for L's write-back in slot s. The B returns OKAY, the
    head's fetch is kept from the host, and slot s takes the write-back of another line M.

    Three runs: L's host read is issued and its data held while M's B fails; the host keeps AR ready low, with
    eight fetches of other lines ahead of L's, while M's B fails; the same while M's B is held. L's chain must
    be answered ST_OK with L's data every time, and in the last run while M's write-back still waits.
    """
    env = await bring_up(dut, "test_fetching_head_slot_reused", seed=42, watchdog=3000,
                         read_latency=(60, 60), write_latency=(60, 60))
    rng = random.Random(42)
    maint = MaintDriver(env)
    cache, cfg = "srqc", CONFIGS["srqc"]
    func = 7
    await set_way_masks(env, func, {cache: 0x1})
    fillers = await hold_every_slot_but_one(env, rng, cache, func, range(100, 100 + cfg.wb_slots - 1))
    free_slot = None

    for run_number, (stall, fail) in enumerate(((False, True), (True, True), (True, False))):
        line, evictor_l = cfg.line_from(20 + 2 * run_number, 1), cfg.line_from(20 + 2 * run_number, 2)
        other, evictor = cfg.line_from(21 + 2 * run_number, 1), cfg.line_from(21 + 2 * run_number, 2)
        index = line << cfg.offset_bits
        await dirty_lines(env, rng, cache, [line, other], func)

        # L written back from the last free slot, and a write of L from a function with every way waits for it
        hold_line, evicting_l, slot = await evict_into_free_slot(env, cache, line, evictor_l, func)
        free_slot = slot if free_slot is None else free_slot
        assert slot == free_slot, f"line {line:#x} written back from slot {slot}, the free slot was {free_slot}"
        await env.wait_done([evicting_l], 500, "the read that evicted L")
        chain = [env.write(cache, 1, index, random_entry(rng, cache), full_mask(cache)),
                 env.read(cache, 2, index, not_before=env.cycle + 3),
                 env.write(cache, 3, index, random_entry(rng, cache), random_mask(rng, cache),
                           not_before=env.cycle + 5)]
        await env.cycles(30)
        assert all(p.grant is not None and not p.done for p in chain), "a request of the chain did not wait for B"

        # Keep L's fetch back, either at the host or behind other fetches
        ahead = []
        if stall:
            env.host.ar.pause = True
            ahead = [env.read(cache, n % NUM_CLIENTS, cfg.line_from(40 + 8 * run_number + n, 3) << cfg.offset_bits)
                     for n in range(8)]
            await env.cycles(12)
        else:
            hold_fills(env, cache, [line])
        hold_other = fail_or_hold_other_line(env, cache, other, fail)
        env.core.release(hold_line)
        line_b = await wait_writeback_done(env, cache, line, 1)
        assert not line_b.error
        if not stall:
            await env.wait_for(lambda: len(fetch_cycles(env, cache, line)) == 2, 100, f"the fetch of {line:#x}")

        # M takes slot s
        evicting = env.read(cache, 0, evictor << cfg.offset_bits, func=func)
        await env.wait_for(lambda: (cache, other) in env.axi.writes_by_line, 300, f"the write-back of {other:#x}")
        other_aw = env.axi.writes_by_line[(cache, other)]
        assert slot_of(other_aw) == free_slot, \
            f"line {other:#x} written back from slot {slot_of(other_aw)}, expected slot {free_slot}"
        if fail:
            other_b = await wait_writeback_done(env, cache, other, 1)
            assert other_b.error, f"the B of line {other:#x} did not fail"
            chain.append(env.read(cache, 5, index))
            await env.cycles(20)
        fetches = fetch_cycles(env, cache, line)
        dut._log.info(f"run {run_number}: line {line:#x} AW in slot {slot}, B in cycle {line_b.last_cycle}, "
                      f"fetches {fetches}; line {other:#x} AW in slot {slot_of(other_aw)} in cycle "
                      f"{other_aw.first_cycle}")
        if stall:
            assert len(fetches) == 1, f"line {line:#x} fetched in cycle {fetches[-1]} while AR ready was low"
        else:
            assert fetches[-1] < other_aw.first_cycle
        assert not any(p.done for p in chain), "a request of the chain was answered before its fetch"

        # The fetch goes out and the chain completes
        if stall:
            env.host.ar.pause = False
        else:
            release_fills(env, cache, [line], env.cycle + 2)
        await env.wait_done(chain + ahead, 1000, f"the chain of line {line:#x}")
        statuses = [p.status for p in chain]
        assert statuses == [ST_OK] * len(chain), f"line {line:#x} chain answered {statuses}, expected ST_OK"
        await finish_other_line(env, maint, cache, other, fail, hold_other, evicting)

    env.core.release(fillers)
    await set_way_masks(env, func, {})
    await env.final_check()


@cocotb.test()
async def test_slot_reuse_b_sweep(dut):
    """The parked head of test_parked_head_slot_reused, with L's B released at a sweep of cycles around the
    head's grant and the read that evicts M granted in the next cycle, so that M takes slot s as early as it can:
    at its own S3 if the slot is free by then, or at its replay once the B has freed it.

    Each distance runs twice, once with M's B failing and once with it held. L's chain must be answered ST_OK
    every time, without waiting for M's B.
    """
    env = await bring_up(dut, "test_slot_reuse_b_sweep", seed=43, watchdog=3000,
                         read_latency=(60, 60), write_latency=(60, 60))
    rng = random.Random(43)
    maint = MaintDriver(env)
    cache, cfg = "srqc", CONFIGS["srqc"]
    func = 7
    await set_way_masks(env, func, {cache: 0x1})
    fillers = await hold_every_slot_but_one(env, rng, cache, func, range(100, 100 + cfg.wb_slots - 1))
    runs = [(offset, fail) for offset in range(-4, 9) for fail in (True, False)]
    await dirty_lines(env, rng, cache, [cfg.line_from(set_index, 1) for set_index in range(2 * len(runs))], func)
    free_slot = None
    outcomes = []

    for run_number, (offset, fail) in enumerate(runs):
        line, pending_line = cfg.line_from(2 * run_number, 1), cfg.line_from(2 * run_number, 2)
        other, evictor = cfg.line_from(2 * run_number + 1, 1), cfg.line_from(2 * run_number + 1, 2)
        index = line << cfg.offset_bits
        hold_line, pending, slot = await evict_into_free_slot(env, cache, line, pending_line, func, hold_fill=True)
        free_slot = slot if free_slot is None else free_slot
        assert slot == free_slot, f"line {line:#x} written back from slot {slot}, the free slot was {free_slot}"
        hold_other = fail_or_hold_other_line(env, cache, other, fail)

        # Head of L, the read that evicts M right behind it, and L's B at the offset. The host's write latency
        # has passed by then, so the B follows its release.
        await env.cycles(80)
        start = env.cycle + 12
        chain = [env.write(cache, 1, index, random_entry(rng, cache), full_mask(cache), func=func, not_before=start),
                 env.read(cache, 3, index, func=func, not_before=start + 6)]
        evicting = env.read(cache, 2, evictor << cfg.offset_bits, func=func, not_before=start + 1)
        await env.wait_for(lambda: env.cycle >= start + offset, 100, "the release cycle")
        env.core.release(hold_line)
        line_b = await wait_writeback_done(env, cache, line, 1)
        await env.wait_for(lambda: (cache, other) in env.axi.writes_by_line or writebacks_of(env, cache, other),
                           300, f"the write-back of {other:#x}")
        other_aw = env.axi.writes_by_line.get((cache, other)) or writebacks_of(env, cache, other)[0]
        assert slot_of(other_aw) == free_slot, \
            f"line {other:#x} written back from slot {slot_of(other_aw)}, expected slot {free_slot}"
        head = chain[0]
        if fail:
            other_b = await wait_writeback_done(env, cache, other, 1)
            assert other_b.error
            chain.append(env.read(cache, 5, index, func=func))
            await env.cycles(20)
        assert not fetch_cycles(env, cache, line)[1:], "the parked head fetched before its way was installed"

        # Way 0 installed, the head wakes
        release_fills(env, cache, [pending_line], env.cycle + 2)
        await env.wait_done(chain + [pending], 1000, f"the chain of line {line:#x}")
        statuses = [p.status for p in chain]
        outcomes.append({"offset": offset, "fail": fail, "b": line_b.last_cycle - head.grant,
                         "evict": evicting.grant - head.grant, "aw": other_aw.first_cycle - evicting.grant,
                         "statuses": statuses})
        assert statuses == [ST_OK] * len(chain), f"line {line:#x} chain answered {statuses}: {outcomes[-1]}"
        await finish_other_line(env, maint, cache, other, fail, hold_other, evicting)

    for outcome in outcomes:
        dut._log.info(f"L's B {outcome['b']} cycles after the head's grant, M's AW {outcome['aw']} cycles after the "
                      f"evicting read's grant, M's B {'failed' if outcome['fail'] else 'held'}")
    assert all(outcome["evict"] == 1 for outcome in outcomes), \
        f"the read that evicts M was not granted right behind the head: {outcomes}"

    # The earliest AW is that of a read that took the slot at its own S3. The head's S3 is a cycle ahead of the
    # evicting read's, so where a B two cycles after the head's grant still let the read take the slot and a B
    # one cycle later did not, the head was made on a busy slot that was allocated again in the next cycle.
    direct = min(outcome["aw"] for outcome in outcomes)
    taken = {outcome["b"] for outcome in outcomes if outcome["aw"] == direct}
    turned = {outcome["b"] for outcome in outcomes if outcome["aw"] > direct}
    assert 2 in taken and 3 in turned, \
        (f"no run had slot s allocated at the S3 right after the head's: the evicting read took the slot at once "
         f"with L's B at {sorted(taken)} and was sent back with it at {sorted(turned)} cycles after the head's grant")
    env.core.release(fillers)
    await set_way_masks(env, func, {})
    await env.final_check()
