"""Way partitioning: directed cases of the holds, wake-ups and fallback at a close."""

import random

import cocotb

from env import Watch, default_sizes
from maint_driver import MaintDriver
from scenarios import bring_up, full_mask, random_entry, set_way_masks
from sb_types import AXI_SLVERR, CONFIGS, ST_HOST_ERR, ST_OK

HIT = 5
LINE_INVALID, LINE_DIRTY, LINE_LOCKED = 0, 2, 4


def bit(handle):
    return int(handle.value)


def way_state(row, way):
    return (row >> (3 * way)) & 0x7


class WaitProbe(Watch):
    """Side port that reads an engine's wait queue and way state every cycle, to show that a test reached its case.

    Nothing here is driven, and no expected value is taken from it.
    """

    def __init__(self, env, cache, conditions=None):
        super().__init__(env)
        engine = getattr(env.dut, f"u_{cache}").u_cache
        self.wait = engine.u_mshr.u_wait
        self.ways = engine.u_tag_pipe.u_way_state
        self.pipe = engine.u_tag_pipe
        self.closes = []
        self.wake_grants = []
        self.commands = []
        self.conditions = conditions or {}
        self.seen = {name: [] for name in self.conditions}

    def sample(self, cycle):
        wait = self.wait
        if bit(wait.close_valid_i):
            self.closes.append(dict(cycle=cycle, set=bit(wait.close_set_i), way=bit(wait.close_way_i),
                                    held=bit(wait.close_hold_o), holds=bin(bit(wait.hold_valid_q)).count("1"),
                                    parked=bit(wait.parked_o), slot_wait=bit(wait.wake_wb_q)))
        if bit(wait.wake_valid_o) and bit(wait.wake_ready_i):
            self.wake_grants.append(cycle)
        new_park = bit(wait.cmd_new_entry_i) and bit(wait.cmd_park_i)
        if new_park or bit(wait.cmd_repark_i) or bit(wait.cmd_unpark_i):
            kind = "park" if new_park else "repark" if bit(wait.cmd_repark_i) else "unpark"
            hold_way = bit(wait.hold_s3_way_o)
            self.commands.append(dict(cycle=cycle, kind=kind, set=bit(wait.cmd_set_i), way=bit(wait.cmd_way_i),
                                      keep_hold=bit(wait.cmd_keep_hold_i), holder=bit(wait.hold_s3_valid_o),
                                      hold_way=hold_way,
                                      hold_state=way_state(bit(self.ways.s3_state_o), hold_way)))
        for name, condition in self.conditions.items():
            if condition(self):
                self.seen[name].append(cycle)
        return False

    def parked(self):
        return bin(bit(self.wait.parked_o)).count("1")

    def closes_of(self, set_index, after=-1):
        return [close for close in self.closes if close["set"] == set_index and close["cycle"] > after]

    def commands_of(self, set_index, kind=None, after=-1):
        return [c for c in self.commands
                if c["set"] == set_index and c["cycle"] > after and (kind is None or c["kind"] == kind)]


async def start(dut, name, seed):
    env = await bring_up(dut, name, seed=seed, watchdog=3000, read_latency=(60, 60), write_latency=(60, 60))
    env.core.interleave = False
    return env, random.Random(seed)


def line(cache, set_index, tag):
    return CONFIGS[cache].line_from(set_index, tag)


def index(cache, set_index, tag):
    return line(cache, set_index, tag) << CONFIGS[cache].offset_bits


def hold_fill(env, cache, line_number):
    env.core.delay_reads(env.line_matcher(cache, line_number), 1 << 30)


def release_fill(env, cache, line_number, ready):
    """Let a held host read start its R beats in the given cycle."""
    match = env.line_matcher(cache, line_number)
    held = [read for queue in env.core.read_queues.values() for read in queue if match(read)]
    assert len(held) == 1, f"{cache} line {line_number:#x}: {len(held)} held reads"
    held[0].ready_at = ready


async def poison_every_slot(env, rng, cache):
    """Poison every write-back slot of the cache: a dirty line per set, evicted with a failing write-back."""
    cfg = CONFIGS[cache]
    poisoned = [line(cache, s, 0) for s in range(cfg.wb_slots)]
    for target in poisoned:
        env.core.inject("write", AXI_SLVERR, env.line_matcher(cache, target))
    writes = [env.write(cache, 0, target, random_entry(rng, cache), full_mask(cache), not_before=env.cycle + n)
              for n, target in enumerate(poisoned)]
    await env.wait_done(writes, 2000, "the dirty lines")
    evicting = [env.read(cache, 1 + k % 4, line(cache, s, k), not_before=env.cycle + 4 * s + k)
                for s in range(cfg.wb_slots) for k in range(1, 5)]
    await env.wait_done(evicting, 4000, "the evicting reads")
    await env.wait_for(lambda: not env.core.writes_in_flight(), 2000, "the failed B responses")
    return poisoned


def reads_of(env, cache, line_number):
    done = [r for r in env.fill_log if r.cache == cache and r.line == line_number]
    flying = [r for r in env.axi.reads_by_id.values() if r.cache == cache and r.line == line_number]
    return sorted(done + flying, key=lambda r: r.first_cycle)


async def measure_close(env, probe, cache, func, set_index):
    """Cycles from a held read's release to its close, and from the close to the grant of the miss it wakes.

    The directed cases below place their requests by these two numbers.
    """
    first, second = line(cache, set_index, 1), line(cache, set_index, 2)
    hold_fill(env, cache, first)
    fill = env.read(cache, 0, first << CONFIGS[cache].offset_bits, func=func)
    await env.cycles(10)
    waiter = env.read(cache, 1, second << CONFIGS[cache].offset_bits, func=func)
    await env.cycles(20)
    assert len(probe.commands_of(set_index, "park")) == 1, "the calibration miss did not park"
    ready = env.cycle + 10
    release_fill(env, cache, first, ready)
    await env.wait_done([fill, waiter], 1000, "the calibration misses")
    close = probe.closes_of(set_index)[0]["cycle"]
    wake = min(cycle for cycle in probe.wake_grants if cycle > close)
    env.dut._log.info(f"{cache}: close {close - ready} cycles after the release, woken miss granted "
                      f"{wake - close} cycles after the close")
    return close - ready, wake - close


async def finish(env, funcs):
    for func in funcs:
        await set_way_masks(env, func, {})
    await env.final_check()


@cocotb.test()
async def test_review_q1_two_closes(dut):
    """Case q1: ways 0 and 1 close one cycle apart with one miss of mask 0x3 parked on both.

    The miss may hold only one of them, so a function with mask 0x1 that misses the set afterwards
    still gets way 0 and is answered.
    """
    env, rng = await start(dut, "test_review_q1_two_closes", 921)
    cache = "cqc"
    probe = WaitProbe(env, cache)
    wide, narrow, set_index = 22, 23, 30
    await set_way_masks(env, wide, {cache: 0x3})
    await set_way_masks(env, narrow, {cache: 0x1})

    # Ways 0 and 1 fill-pending, and a third miss parked behind them
    first, second = line(cache, set_index, 1), line(cache, set_index, 2)
    fills = []
    for number, target in enumerate((first, second)):
        hold_fill(env, cache, target)
        fills.append(env.read(cache, number, index(cache, set_index, 1 + number), func=wide))
        await env.cycles(8)
    waiter = env.read(cache, 2, index(cache, set_index, 3), func=wide)
    await env.cycles(20)
    assert probe.parked() == 1 and len(probe.commands_of(set_index, "park")) == 1, "the third miss did not park"

    ready = env.cycle + 10
    release_fill(env, cache, first, ready)
    release_fill(env, cache, second, ready + 1)
    await env.wait_for(lambda: len(probe.closes_of(set_index)) >= 2, 200, "the two closes")
    beats = [reads_of(env, cache, target)[0].last_cycle for target in (first, second)]
    closes = probe.closes_of(set_index)
    assert beats[1] == beats[0] + 1, f"last R beats in cycles {beats}, wanted one cycle apart"
    assert closes[1]["cycle"] == closes[0]["cycle"] + 1, f"closes in cycles {[c['cycle'] for c in closes]}"
    assert closes[0]["held"] and closes[1]["holds"] == 1, \
        f"the first close held {closes[0]['held']}, holds at the second close {closes[1]['holds']}"
    assert not closes[1]["held"], "the second close was held for the miss that already holds way 0"

    # Mask 0x1 misses to the set, during and after the parked miss's turn
    after = closes[1]["cycle"]
    misses = [env.read(cache, 3 + n, index(cache, set_index, 4 + n), func=narrow, not_before=after + 1 + 4 * n)
              for n in range(2)]
    await env.wait_done(fills + [waiter] + misses, 2000, "the misses of the set")
    late = env.read(cache, 5, index(cache, set_index, 6), func=narrow)
    await env.wait_done([late], 1000, "a later miss with mask 0x1")
    assert all(p.status == ST_OK for p in fills + [waiter] + misses + [late])
    env.dut._log.info(f"closes in {[c['cycle'] for c in closes]}, way 0 held at the first, "
                      f"{closes[1]['holds']} hold standing and none given at the second")
    await finish(env, (wide, narrow))


@cocotb.test()
async def test_review_q2_park_at_close(dut):
    """Case q2: a mask 0x1 miss parks at the edge of the close of way 0, with no other waiter and no later traffic.

    Five sets, the miss's S3 two cycles before to two cycles after the close. The miss must be answered
    in every set, and in one of them it must have parked in the close cycle itself.
    """
    env, rng = await start(dut, "test_review_q2_park_at_close", 922)
    cache = "cqc"
    probe = WaitProbe(env, cache)
    func = 26
    await set_way_masks(env, func, {cache: 0x1})
    close_delay, _ = await measure_close(env, probe, cache, func, 39)

    at_edge = []
    for trial, offset in enumerate(range(-2, 3)):
        set_index = 40 + trial
        target = line(cache, set_index, 1)
        hold_fill(env, cache, target)
        fill = env.read(cache, 0, index(cache, set_index, 1), func=func)
        await env.cycles(20)
        ready = env.cycle + 10
        close = ready + close_delay
        miss = env.read(cache, 1, index(cache, set_index, 2), func=func, not_before=close - 3 + offset)
        release_fill(env, cache, target, ready)
        await env.wait_done([fill, miss], 2000, f"the miss whose S3 is {offset} cycles from the close")
        assert fill.status == ST_OK and miss.status == ST_OK
        assert miss.grant == close - 3 + offset, f"miss granted in {miss.grant}, wanted {close - 3 + offset}"
        seen = probe.closes_of(set_index)[0]["cycle"]
        parks = [c["cycle"] for c in probe.commands_of(set_index, "park")]
        env.dut._log.info(f"S3 at close {offset:+d}: close in {seen}, parked in {parks}, "
                          f"answered in {miss.rsp_cycle}")
        if seen in parks:
            at_edge.append(offset)
    assert at_edge, "no miss parked in the cycle of the close it waited for"
    await finish(env, (func,))


@cocotb.test()
async def test_review_q3_holder_without_slot(dut):
    """Case q3: every CQC write-back slot poisoned, then a mask 0x1 miss parked on a fill-pending way 0.

    The fill closes clean. The parked miss and a second one behind it need no slot, and must complete
    without a driver invalidate.
    """
    env, rng = await start(dut, "test_review_q3_holder_without_slot", 923)
    maint = MaintDriver(env)
    cache, cfg = "cqc", CONFIGS["cqc"]
    probe = WaitProbe(env, cache)

    poisoned = await poison_every_slot(env, rng, cache)
    failed = sum(1 for w in env.writeback_log if w.cache == cache and w.error)
    assert failed == cfg.wb_slots, f"{failed} write-backs failed, expected {cfg.wb_slots}"

    # Way 0 fill-pending for C, A's miss and C's next miss parked on it
    func_a, func_c, set_index = 24, 25, 200
    for func in (func_a, func_c):
        await set_way_masks(env, func, {cache: 0x1})
    target = line(cache, set_index, 1)
    hold_fill(env, cache, target)
    fill = env.read(cache, 0, index(cache, set_index, 1), func=func_c)
    await env.cycles(10)
    holder = env.read(cache, 2, index(cache, set_index, 2), func=func_a)
    await env.cycles(10)
    behind = env.read(cache, 3, index(cache, set_index, 3), func=func_c)
    await env.cycles(20)
    assert len(probe.commands_of(set_index, "park")) == 2, "the two misses did not park"

    release_fill(env, cache, target, env.cycle + 10)
    await env.wait_done([fill, holder, behind], 2000, "the misses parked with every slot poisoned")
    assert all(p.status == ST_OK for p in (fill, holder, behind))
    close = probe.closes_of(set_index)[0]
    assert close["held"], "the clean close held its way for no parked miss"
    env.dut._log.info(f"close in {close['cycle']} held way 0, parked misses waiting for a slot at the close: "
                      f"{bin(close['slot_wait']).count('1')}")

    # The driver frees the slots only now, so that the final check can evict
    await maint.wait(await maint.invalidate(cache, poisoned[0], poisoned[-1]))
    await finish(env, (func_a, func_c))


@cocotb.test()
async def test_review_q5_young_held_way(dut):
    """Case q5: A and C on mask 0x1, C reads its new line one or two grants before A's woken grant.

    The held way is young at A's S3. A must keep its turn: its line is read before that of C's next
    miss, granted right after A's woken grant, and way 0 is A's before it is C's.
    """
    env, rng = await start(dut, "test_review_q5_young_held_way", 925)
    cache = "cqc"
    probe = WaitProbe(env, cache)
    func_a, func_c = 27, 28
    for func in (func_a, func_c):
        await set_way_masks(env, func, {cache: 0x1})
    close_delay, wake_delay = await measure_close(env, probe, cache, func_c, 49)

    young = []
    for trial, lead in enumerate((2, 1)):
        set_index = 50 + trial
        own, line_a, line_c = (line(cache, set_index, tag) for tag in (1, 2, 3))
        hold_fill(env, cache, own)
        fill = env.read(cache, 0, index(cache, set_index, 1), func=func_c)
        await env.cycles(10)
        miss_a = env.read(cache, 1, index(cache, set_index, 2), func=func_a)
        await env.cycles(20)
        ready = env.cycle + 10
        wake = ready + close_delay + wake_delay
        hit = env.read(cache, 2, index(cache, set_index, 1), func=func_c, expect_fixed=True, not_before=wake - lead)
        miss_c = env.read(cache, 3, index(cache, set_index, 3), func=func_c, not_before=wake + 1)
        release_fill(env, cache, own, ready)
        await env.wait_done([fill, miss_a, hit, miss_c], 2000, "A's woken miss and C's requests")

        assert all(p.status == ST_OK for p in (fill, miss_a, hit, miss_c))
        assert hit.latency == HIT and hit.grant == wake - lead, f"C's hit granted in {hit.grant}, wanted {wake - lead}"
        assert wake in probe.wake_grants, f"no woken miss granted in {wake}"
        assert miss_c.grant == wake + 1, f"C's miss granted in {miss_c.grant}, wanted {wake + 1}"
        read_a, read_c = reads_of(env, cache, line_a)[0], reads_of(env, cache, line_c)[0]
        assert read_a.last_cycle < read_c.first_cycle, \
            f"C's miss was read in {read_c.first_cycle}, before A's fill ended in {read_a.last_cycle}"
        assert miss_a.rsp_cycle < miss_c.rsp_cycle

        # Way 0 went from C's line to A's: C's first line is read from the host again
        again = env.read(cache, 4, index(cache, set_index, 1), func=func_c)
        await env.wait_done([again], 1000)
        assert again.status == ST_OK and len(reads_of(env, cache, own)) == 2
        kept = [c for c in probe.commands_of(set_index, "repark") if c["keep_hold"]]
        env.dut._log.info(f"C's hit {lead} grants before A's woken grant in {wake}: A parked again keeping its "
                          f"hold in {[c['cycle'] for c in kept]}")
        if kept:
            young.append(lead)
    assert young, "the held way was never young at the holder's S3"
    await finish(env, (func_a, func_c))


@cocotb.test()
async def test_review_q7_held_way_locked(dut):
    """Case q7: a read-lock hits the held way between its close and the woken miss's S3.

    Ways 1 to 3 are invalid, so A, on mask 0x1, must be answered by the fallback while the lock is
    still held.
    """
    env, rng = await start(dut, "test_review_q7_held_way_locked", 927)
    cache = "qpc"
    probe = WaitProbe(env, cache)
    func_a, func_c = 29, 30
    for func in (func_a, func_c):
        await set_way_masks(env, func, {cache: 0x1})
    close_delay, wake_delay = await measure_close(env, probe, cache, func_c, 59)

    locked_at_s3 = []
    for trial, lead in enumerate((wake_delay, wake_delay - 1)):
        set_index = 60 + trial
        own, line_a = line(cache, set_index, 1), line(cache, set_index, 2)
        hold_fill(env, cache, own)
        fill = env.read(cache, 0, index(cache, set_index, 1), func=func_c)
        await env.cycles(10)
        miss_a = env.read(cache, 1, index(cache, set_index, 2), func=func_a)
        await env.cycles(20)
        ready = env.cycle + 10
        wake = ready + close_delay + wake_delay
        lock = env.read_lock(4, index(cache, set_index, 1), func=func_c, expect_fixed=True, not_before=wake - lead)
        release_fill(env, cache, own, ready)
        await env.wait_done([fill, lock, miss_a], 2000, "A's miss beside the new lock")

        assert fill.status == ST_OK and miss_a.status == ST_OK
        assert lock.status == ST_OK and lock.latency == HIT and lock.grant == wake - lead, \
            f"read-lock granted in {lock.grant}, wanted a hit granted in {wake - lead}"

        # Both lines resident at once, with the lock still held
        owner = env.read(cache, 4, index(cache, set_index, 1), func=func_c, expect_fixed=True)
        again = env.read(cache, 1, index(cache, set_index, 2), func=func_a, expect_fixed=True)
        await env.wait_done([owner, again], 200)
        assert owner.latency == HIT and again.latency == HIT and again.status == ST_OK
        assert len(reads_of(env, cache, line_a)) == 1
        unlock = env.write_unlock(4, index(cache, set_index, 1), random_entry(rng, cache), func=func_c)
        await env.wait_done([unlock], 300)
        assert unlock.status == ST_OK

        at_s3 = [c for c in probe.commands_of(set_index) if c["holder"] and c["hold_state"] == LINE_LOCKED]
        env.dut._log.info(f"read-lock {lead} grants before A's woken grant in {wake}: held way locked at "
                          f"the holder's S3 in {[c['cycle'] for c in at_s3]}, A answered in {miss_a.rsp_cycle}")
        if at_s3:
            locked_at_s3.append(lead)
    assert locked_at_s3, "the held way was never locked at the holder's S3"
    await finish(env, (func_a, func_c))


@cocotb.test()
async def test_review_q8_failed_close_dirty_way(dut):
    """Case q8: a failed fill leaves way 0 invalid and held, and a mask 0x3 miss with way 1 dirty meets it.

    The mask 0x3 miss is granted from two cycles before the close to one after, in four sets. Every
    request must be answered with the model's data, and no assertion may fire.
    """
    env, rng = await start(dut, "test_review_q8_failed_close_dirty_way", 928)
    cache = "cqc"

    def held_invalid_beside_dirty(probe):
        row = bit(probe.ways.s3_state_o)
        return (bit(probe.pipe.s3_valid_q) and not bit(probe.wait.hold_s3_valid_o)
                and bit(probe.ways.s3_held_o) & 0x1 and way_state(row, 0) == LINE_INVALID
                and way_state(row, 1) == LINE_DIRTY)

    def dirty_victim_not_read(probe):
        return bit(probe.pipe.out_retry_wb) and bit(probe.pipe.wb_free_i) and not bit(probe.pipe.s3_way_young)

    probe = WaitProbe(env, cache, {"held": held_invalid_beside_dirty, "not read": dirty_victim_not_read})
    func_c, func_p, func_x = 31, 32, 33
    for func, mask in ((func_c, 0x1), (func_p, 0x1), (func_x, 0x3)):
        await set_way_masks(env, func, {cache: mask})
    close_delay, _ = await measure_close(env, probe, cache, func_c, 4)

    met = []
    for trial, offset in enumerate(range(-2, 2)):
        set_index = 5 + trial
        failing = line(cache, set_index, 1)
        hold_fill(env, cache, failing)
        env.core.inject("read", AXI_SLVERR, env.line_matcher(cache, failing))
        fill = env.read(cache, 0, index(cache, set_index, 1), func=func_c)
        await env.cycles(10)
        dirty = env.write(cache, 1, index(cache, set_index, 2), random_entry(rng, cache), full_mask(cache),
                          func=func_x)
        await env.wait_done([dirty], 1000, "X's write into way 1")
        parked = env.read(cache, 2, index(cache, set_index, 3), func=func_p)
        await env.cycles(20)
        assert len(probe.commands_of(set_index, "park")) == 1, "P's miss did not park"

        ready = env.cycle + 10
        close = ready + close_delay
        before = len(probe.seen["held"])
        miss_x = env.read(cache, 3, index(cache, set_index, 4), func=func_x, not_before=close + offset)
        release_fill(env, cache, failing, ready)
        await env.wait_done([fill, parked, miss_x], 2000, "the requests around the failed close")
        assert fill.status == ST_HOST_ERR, f"the failed fill answered {fill.status}"
        assert parked.status == ST_OK and miss_x.status == ST_OK
        assert miss_x.grant == close + offset
        seen = probe.seen["held"][before:]
        env.dut._log.info(f"X granted {offset:+d} from the close: S3 saw way 0 invalid and held beside a dirty "
                          f"way 1 in {seen}")
        if seen:
            met.append(offset)
        await env.drain()
    assert met, "no miss reached S3 with way 0 invalid and held and way 1 dirty"
    assert not probe.seen["not read"], f"a dirty victim's line was not at hand in {probe.seen['not read']}"
    await finish(env, (func_c, func_p, func_x))


@cocotb.test()
async def test_review_q9_failed_close_wakes(dut):
    """Case q9: the only mask way of a parked miss closes with a failed fill, and nothing else touches the set.

    The failed close must hand the way to the parked miss, which is answered from a new host read.
    """
    env, rng = await start(dut, "test_review_q9_failed_close_wakes", 929)
    cache = "cqc"
    probe = WaitProbe(env, cache)
    func_a, func_c, set_index = 34, 35, 80
    for func in (func_a, func_c):
        await set_way_masks(env, func, {cache: 0x1})

    failing, line_a = line(cache, set_index, 1), line(cache, set_index, 2)
    hold_fill(env, cache, failing)
    env.core.inject("read", AXI_SLVERR, env.line_matcher(cache, failing))
    fill = env.read(cache, 0, index(cache, set_index, 1), func=func_c)
    await env.cycles(10)
    parked = env.read(cache, 1, index(cache, set_index, 2), func=func_a)
    await env.cycles(20)
    assert probe.parked() == 1 and len(probe.commands_of(set_index, "park")) == 1, "A's miss did not park"

    release_fill(env, cache, failing, env.cycle + 10)
    await env.wait_done([fill, parked], 2000, "the parked miss after the failed fill")
    assert fill.status == ST_HOST_ERR and parked.status == ST_OK
    failed = reads_of(env, cache, failing)[0]
    assert failed.error, "the held read did not fail"
    assert reads_of(env, cache, line_a)[0].first_cycle > failed.last_cycle
    close = probe.closes_of(set_index)[0]
    env.dut._log.info(f"failed fill ended in {failed.last_cycle}, close in {close['cycle']} with hold "
                      f"{close['held']}, A answered in {parked.rsp_cycle}")
    await finish(env, (func_a, func_c))


@cocotb.test()
async def test_claimed_way_pid_drain(dut):
    """CQC function 1 on mask 0x1: a miss claims way 0 with no PID free, then a stream of misses to the set meets
    every PID that returns.

    Every request must be answered, the claiming miss included.
    """
    sizes = dict(default_sizes(), cqc=1 << 15)
    env = await bring_up(dut, "test_claimed_way_pid_drain", seed=931, sizes=sizes, watchdog=1500,
                         read_latency=(60, 60), write_latency=(60, 60))
    env.core.interleave = False
    cache, cfg = "cqc", CONFIGS["cqc"]
    func, set_index = 1, 200
    await set_way_masks(env, func, {cache: 0x1})

    # Way 0 of set S clean and resident
    first = env.read(cache, 0, index(cache, set_index, 1), func=func)
    await env.wait_done([first], 500, "the install in way 0")
    assert first.status == ST_OK

    # Every PID on a held fill of another set
    held = [line(cache, s, 1) for s in range(cfg.pids)]
    for target in held:
        hold_fill(env, cache, target)
    holders = [env.read(cache, n % 6, target, not_before=env.cycle + n) for n, target in enumerate(held)]
    await env.wait_for(lambda: env.core.reads_in_flight() == cfg.pids, 300, f"{cfg.pids} held host reads")

    # The claim: a miss to set S with way 0 evictable and no PID
    claim = env.read(cache, 0, index(cache, set_index, 2), func=func)
    await env.cycles(30)
    assert claim.grant is not None and not claim.done, "the claiming miss was not granted or was answered early"
    assert env.core.reads_in_flight() == cfg.pids

    # Fills released one a cycle, misses to set S one a cycle from the first release
    base = env.cycle + 10
    for number, target in enumerate(held):
        release_fill(env, cache, target, base + number)
    stream = [env.read(cache, n % 6, index(cache, set_index, 3 + n), func=func, not_before=base + n)
              for n in range(72)]

    # With a one-way mask the misses to set S install one after another in way 0, each after its own host
    # read, close and wake-up, so the bound allows 100 cycles for each. A hang ends in the watchdog.
    everything = holders + [claim] + stream
    bound = base + 100 * (len(stream) + 1) + 1000
    while env.cycle < bound and not all(p.done for p in everything):
        await env.cycles(10)
    waiting = [p for p in everything if not p.done]
    assert not waiting, (f"{len(waiting)} of {len(everything)} requests not answered by cycle {env.cycle} "
                         f"(claiming miss {'waiting' if not claim.done else 'answered'}, "
                         f"{sum(1 for p in stream if not p.done)} of the 72 misses to set {set_index} waiting, "
                         f"{env.core.reads_in_flight()} host reads in flight)")
    assert all(p.status == ST_OK for p in everything)
    await finish(env, (func,))


# Index field of ctl_t, from the least significant bit
CTL_INDEX = (14, 24)


class ClaimProbe(Watch):
    """Side port that logs an engine's binds, replay grants and free PIDs, to show where a test's requests went.

    Nothing here is driven, and no expected value is taken from it.
    """

    def __init__(self, env, cache):
        super().__init__(env)
        self.engine = getattr(env.dut, f"u_{cache}").u_cache
        self.queue = self.engine.u_retry_queue
        self.binds = []
        self.replays = []
        self.free = {}
        self.refused = 0

    @staticmethod
    def index_of(word):
        low, width = CTL_INDEX
        return (word >> low) & ((1 << width) - 1)

    def sample(self, cycle):
        if bit(self.engine.bind_take):
            self.binds.append((cycle, self.index_of(bit(self.engine.bind_ctl))))
        if bit(self.queue.replay_valid_o) and bit(self.queue.replay_ready_i):
            self.replays.append((cycle, self.index_of(bit(self.queue.replay_ctl_o))))
        self.free[cycle] = bit(self.engine.pid_free_count)
        self.refused += bit(self.engine.bind_refused_q)
        return False

    def bind_of(self, index):
        found = [cycle for cycle, bound in self.binds if bound == index]
        return found[0] if found else None

    def replays_of(self, index):
        return [cycle for cycle, replayed in self.replays if replayed == index]


async def take_every_pid(env, cache, sets, tag=1):
    """Hold one host read in each of the given sets until every PID of the cache is taken."""
    cfg = CONFIGS[cache]
    held = [line(cache, s, tag) for s in sets]
    for target in held:
        hold_fill(env, cache, target)
    readers = [env.read(cache, n % 6, target << cfg.offset_bits, not_before=env.cycle + n)
               for n, target in enumerate(held)]
    await env.wait_for(lambda: env.core.reads_in_flight() == len(held), 300, f"{len(held)} held host reads")
    return held, readers


@cocotb.test()
async def test_claims_pass_merge_head(dut):
    """A merge with no PID heads the CQC retry queue, with two claimed misses behind it, and PIDs come back one at a
    time.

    With one PID free only a bind may take it, so each returned PID goes to the next claim while the merge waits.
    The merge replays only once two PIDs are free, and every request is answered.
    """
    env, rng = await start(dut, "test_claims_pass_merge_head", 941)
    cache, cfg = "cqc", CONFIGS["cqc"]
    probe = ClaimProbe(env, cache)
    held, readers = await take_every_pid(env, cache, range(cfg.pids))

    # The first claim heads the queue, the merge onto the held read of set 0 waits behind it, then two claims.
    # The claims' own fills are held too, so that each PID they bind stays taken.
    claimed = [index(cache, 40 + n, 1) for n in range(3)]
    for target in claimed:
        hold_fill(env, cache, cfg.line_of(target))
    head_claim = env.read(cache, 0, claimed[0])
    await env.cycles(10)
    merge = env.read(cache, 1, held[0] << cfg.offset_bits)
    await env.cycles(10)
    claims = [env.read(cache, 2 + n, claimed[1 + n], not_before=env.cycle + 4 * n) for n in range(2)]
    await env.cycles(20)
    assert all(probe.bind_of(target) is None for target in claimed), "a claim bound with every PID taken"
    assert not probe.replays_of(held[0] << cfg.offset_bits), "the merge replayed with every PID taken"

    # Held reads of sets 5 to 9 let go one at a time, far apart. Once the claims have bound, a miss to set 43
    # comes while the merge heads the queue and may not claim.
    steps = []
    late = None
    for step, s in enumerate(range(5, 10)):
        if step == 3:
            late = env.read(cache, 5, index(cache, 43, 1))
            await env.cycles(10)
        ready = env.cycle + 10
        release_fill(env, cache, held[s], ready)
        await env.cycles(100)
        steps.append(ready)
    first, second, third = (probe.bind_of(target) for target in claimed)
    merge_replays = probe.replays_of(held[0] << cfg.offset_bits)
    env.dut._log.info(f"releases from {steps}, binds {probe.binds}, merge replays {merge_replays}, "
                      f"{probe.refused} cycles after a bind turned away by S3")
    assert None not in (first, second, third), f"claims bound: {probe.binds}"
    assert steps[0] < first < steps[1] < second < steps[2] < third < steps[3], \
        f"each returned PID should bind the next claim: binds in {first}, {second}, {third}, releases {steps}"
    assert merge_replays and merge_replays[0] > steps[4], \
        f"the merge replayed in {merge_replays}, before two PIDs were free (fifth release {steps[4]})"
    assert probe.bind_of(index(cache, 43, 1)) is None, "the miss that came behind the merge claimed and bound"

    for target in held[1:5] + held[10:] + held[:1] + [cfg.line_of(t) for t in claimed]:
        release_fill(env, cache, target, env.cycle + 2)
        await env.cycles(2)
    everything = readers + [head_claim, merge, late] + claims
    await env.wait_done(everything, 2000, "every request")
    assert all(p.status == ST_OK for p in everything)
    late_replays = probe.replays_of(index(cache, 43, 1))
    assert late_replays and late_replays[0] > merge_replays[0], \
        f"the later miss replayed in {late_replays}, not after the merge's first replay {merge_replays[0]}"
    await env.final_check()


@cocotb.test()
async def test_claim_past_slot_wait_head(dut):
    """Every CQC write-back slot poisoned, a miss with a dirty victim heads the retry queue waiting for one, and
    function 1 on mask 0x1 claims way 0 of set 200 while every PID is taken, then misses to that set stream in.

    The claim passes the waiting head and binds, the stream is answered, and the head completes after the
    driver's invalidate.
    """
    env, rng = await start(dut, "test_claim_past_slot_wait_head", 942)
    maint = MaintDriver(env)
    cache, cfg = "cqc", CONFIGS["cqc"]
    probe = ClaimProbe(env, cache)
    func, set_index, dirty_set = 1, 200, 100
    await set_way_masks(env, func, {cache: 0x1})

    poisoned = await poison_every_slot(env, rng, cache)

    # Way 0 of set 200 clean, every way of set 100 dirty, and a miss to set 100 that needs a slot
    first = env.read(cache, 0, index(cache, set_index, 1), func=func)
    dirty = [env.write(cache, 1, index(cache, dirty_set, 1 + w), random_entry(rng, cache), full_mask(cache))
             for w in range(4)]
    await env.wait_done([first] + dirty, 1000, "the clean line and the dirty set")
    slot_wait = env.read(cache, 2, index(cache, dirty_set, 5))
    await env.cycles(40)
    assert not slot_wait.done, "the miss with a dirty victim was answered with every slot poisoned"
    assert probe.replays_of(index(cache, dirty_set, 5)), "the miss waiting for a slot never replayed"

    # Every PID held, then the claim of way 0
    held, readers = await take_every_pid(env, cache, range(32, 32 + cfg.pids))
    claim = env.read(cache, 3, index(cache, set_index, 2), func=func)
    await env.cycles(30)
    assert not claim.done and probe.bind_of(index(cache, set_index, 2)) is None, "the claim bound with no PID"

    # Fills let go one a cycle while misses to set 200 arrive one a cycle. Those that find no PID wait in the
    # retry queue behind the miss that needs a slot, as the Interface (Errors) says, while those that park
    # on way 0 are answered in turn after the claim.
    base = env.cycle + 10
    for number, target in enumerate(held):
        release_fill(env, cache, target, base + number)
    stream = [env.read(cache, n % 6, index(cache, set_index, 3 + n), func=func, not_before=base + n)
              for n in range(12)]
    await env.wait_done(readers + [claim], 1500, "the held reads and the claim")
    await env.cycles(1200)
    assert all(p.status == ST_OK for p in readers + [claim])
    assert not slot_wait.done, "the miss with a dirty victim was answered with every slot still poisoned"
    early = [p for p in stream if p.done]
    env.dut._log.info(f"claim bound in {probe.bind_of(index(cache, set_index, 2))} and answered in "
                      f"{claim.rsp_cycle}, {len(early)} of {len(stream)} misses of set {set_index} answered "
                      f"before the invalidate, {probe.refused} cycles after a bind turned away by S3")

    # The driver frees the slots, and everything left completes
    await maint.wait(await maint.invalidate(cache, poisoned[0], poisoned[-1]))
    await env.wait_done([slot_wait] + stream, 3000, "the requests that waited behind the slot")
    assert all(p.status == ST_OK for p in [slot_wait] + stream)
    await finish(env, (func,))


@cocotb.test()
async def test_prefetch_leaves_last_pid(dut):
    """PID_RESERVE 0 and one QPC PID left: a doorbell prefetch is dropped, and a claimed miss binds that PID."""
    env = await bring_up(dut, "test_prefetch_leaves_last_pid", seed=943, watchdog=3000,
                         read_latency=(60, 60), write_latency=(60, 60))
    env.core.interleave = False
    xl = env.translation()
    cache, cfg = "qpc", CONFIGS["qpc"]
    probe = ClaimProbe(env, cache)
    await env.registers.write("SB_PID_RESERVE", 0)

    # All but one PID on held reads
    held, readers = await take_every_pid(env, cache, range(cfg.pids - 1))
    await env.cycles(10)
    assert probe.free[env.cycle - 1] == 1, f"{probe.free[env.cycle - 1]} PIDs free, expected one"

    hinted = line(cache, 300, 1)
    xl.hint(hinted << cfg.offset_bits)
    await env.cycles(40)
    assert not [r for r in env.axi.internal_reads if r[0] == cache and r[3] == "prefetch"], \
        "a prefetch took the last PID"
    assert probe.free[env.cycle - 1] == 1, "the last PID was taken with only a prefetch offered"

    miss = env.read(cache, 0, index(cache, 301, 1))
    await env.cycles(40)
    assert probe.bind_of(index(cache, 301, 1)) is not None, "the miss did not claim and bind the last PID"
    for number, target in enumerate(held):
        release_fill(env, cache, target, env.cycle + 2 + number)
    await env.wait_done(readers + [miss], 2000, "every request")
    assert all(p.status == ST_OK for p in readers + [miss])
    await env.final_check()
