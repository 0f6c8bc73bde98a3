"""Way partitioning per function and the per-function hit counters."""

import random

import cocotb

import sb_coverage as coverage
from counters import check_counters, read_func_hits, write_func_hit
from env import Watch
from maint_driver import MaintDriver
from registers import (
    RESERVED_RANGES, WAY_MASK_RESET, func_hit_address, way_mask_address, way_mask_word,
)
from scenarios import bring_up, conflict_lines, full_mask, random_entry, random_traffic, set_way_masks
from sb_types import (
    AXI_SLVERR, CONFIGS, NUM_CLIENTS, NUM_FUNCTIONS, OP_WRITEBACK, ST_HOST_ERR, ST_OK, ST_POISONED,
)
from xlate_scenarios import Region

CACHES = list(CONFIGS)
HIT = 5


async def start(dut, name, seed, **options):
    options.setdefault("watchdog", 4000)
    options.setdefault("read_latency", (60, 160))
    options.setdefault("write_latency", (60, 160))
    env = await bring_up(dut, name, seed=seed, **options)
    return env, random.Random(seed)


def index(cache, set_index, tag, offset=0):
    cfg = CONFIGS[cache]
    return (cfg.line_from(set_index, tag) << cfg.offset_bits) | offset


def line(cache, set_index, tag):
    return CONFIGS[cache].line_from(set_index, tag)


def reads_of(env, cache, lines, after=-1):
    """Host reads of the lines, finished or in flight, first issued after the cycle given."""
    done = [r for r in env.fill_log if r.cache == cache and r.line in lines and r.first_cycle > after]
    flying = [r for r in env.axi.reads_by_id.values() if r.cache == cache and r.line in lines and r.first_cycle > after]
    return done + flying


def writebacks_of(env, cache, lines, after=-1):
    done = [w for w in env.writeback_log if w.cache == cache and w.line in lines and w.first_cycle > after]
    flying = [w for w in env.axi.writes_by_id.values() if w.cache == cache and w.line in lines
              and w.first_cycle > after]
    return done + flying


def first_read(env, cache, line_number):
    reads = reads_of(env, cache, {line_number})
    return min(reads, key=lambda r: r.first_cycle) if reads else None


async def fill_ways(env, cache, set_index, tags, func, client=0, dirty=True, rng=None):
    """One line per tag into an empty set, one after the other, so that way w of the function's mask holds tags[w]."""
    rng = rng or random.Random(set_index)
    pendings = []
    for tag in tags:
        if dirty:
            pending = env.write(cache, client, index(cache, set_index, tag), random_entry(rng, cache),
                                full_mask(cache), func=func)
        else:
            pending = env.read(cache, client, index(cache, set_index, tag), func=func)
        await env.wait_done([pending], 4000, f"bringing {cache} line {line(cache, set_index, tag):#x} in")
        assert pending.status == ST_OK
        pendings.append(pending)

    # The install reaches its bank through the write queue after the response
    await env.cycles(40)
    return pendings


async def expect_hits(env, cache, set_index, tags, func=0, client=5, what=""):
    """Read each line once and require ST_OK at t+5."""
    pendings = []
    for tag in tags:
        pending = env.read(cache, client, index(cache, set_index, tag), expect_fixed=True, func=func)
        await env.wait_done([pending], 200, f"{what}: read of {cache} tag {tag}")
        assert pending.status == ST_OK and pending.latency == HIT, \
            f"{what}: {cache} set {set_index} tag {tag} answered {pending.status} after {pending.latency} cycles, " \
            f"expected a hit at t+5"
        pendings.append(pending)
    return pendings


class ApbWatch(Watch):
    """Side port that dates the access phase of every APB write, in the environment's own cycle count."""

    def __init__(self, env):
        super().__init__(env)
        self.writes = []
        dut = env.dut
        self.handles = (dut.s_apb_psel, dut.s_apb_penable, dut.s_apb_pready, dut.s_apb_pwrite)

    def sample(self, cycle):
        if all(int(handle.value) for handle in self.handles):
            self.writes.append((cycle, int(self.env.dut.s_apb_paddr.value), int(self.env.dut.s_apb_pwdata.value)))
        return False

    async def write(self, address, value):
        """Write a register and return the cycle of its access phase."""
        count = len(self.writes)
        started = self.env.cycle
        await self.env.registers.write_at(address, value)
        await self.env.cycles(1)
        seen = [cycle for cycle, where, _ in self.writes[count:] if where == address]
        assert len(seen) == 1, f"APB write to {address:#x} started in cycle {started}: access phases {seen}"
        return started, seen[0]


# Isolation
@cocotb.test()
async def test_partition_isolation(dut):
    """Function B's dirty lines in ways 2 and 3 survive function A's streams of misses into the same sets.

    A's mask is 0x3 for the first group of sets and 0x1 for the second, and B's is 0xC. A streams eight
    lines into each set, more than its ways hold, so its own lines evict each other. Afterwards B's lines
    hit at t+5, and none of them was read or written back while A streamed.
    """
    env, rng = await start(dut, "test_partition_isolation", 901)
    func_a, func_b = 3, 12
    for cache in CACHES:
        for a_mask, sets in ((0x3, (20, 21, 22)), (0x1, (30, 31))):
            await set_way_masks(env, func_a, {cache: a_mask})
            await set_way_masks(env, func_b, {cache: 0xC})
            b_lines = set()
            for set_index in sets:
                await fill_ways(env, cache, set_index, (1, 2), func_b, client=1, rng=rng)
                b_lines |= {line(cache, set_index, tag) for tag in (1, 2)}
            mark = env.cycle

            # A's stream, half writes, from every client
            stream = []
            begin = env.cycle + 2
            for number, (set_index, tag) in enumerate((s, t) for t in range(3, 11) for s in sets):
                client = number % NUM_CLIENTS
                where = index(cache, set_index, tag, rng.randrange(CONFIGS[cache].entries_per_line))
                if number % 2:
                    stream.append(env.write(cache, client, where, random_entry(rng, cache), full_mask(cache),
                                            not_before=begin + number, func=func_a))
                else:
                    stream.append(env.read(cache, client, where, not_before=begin + number, func=func_a))
            await env.wait_done(stream, 12000, f"{cache}: A's stream with mask {a_mask:#x}")
            await env.drain()
            assert all(p.status == ST_OK for p in stream)

            # The sets were under pressure: A's dirty lines were evicted from its own ways
            a_lines = {line(cache, s, t) for s in sets for t in range(3, 11)}
            evicted = writebacks_of(env, cache, a_lines, after=mark)
            assert len(evicted) >= len(sets), f"{cache}: A's stream evicted none of its own dirty lines"

            await expect_hits(env, cache, sets[0], (1, 2), func=func_b, what=f"{cache} B after A's mask {a_mask:#x}")
            for set_index in sets[1:]:
                await expect_hits(env, cache, set_index, (1, 2), func=func_b, client=4, what=f"{cache} B")
            touched = reads_of(env, cache, b_lines, after=mark) + writebacks_of(env, cache, b_lines, after=mark)
            assert not touched, f"{cache}: B's lines went to the host while A streamed: " \
                                f"{[(hex(t.line), t.first_cycle) for t in touched]}"
        await set_way_masks(env, func_a, {})
        await set_way_masks(env, func_b, {})
    await env.final_check()
    await check_counters(env)


# Per-function hit counters
@cocotb.test()
async def test_partition_func_hit_counters(dut):
    """Hits of several functions on every cache, write-unlocks and translation walks counted by hand per function."""
    env, rng = await start(dut, "test_partition_func_hit_counters", 902)
    funcs = (0, 5, 17, 63)
    expected = {cache: dict.fromkeys(funcs, 0) for cache in CACHES}
    for cache in CACHES:
        for number, func in enumerate(funcs):
            # Sets three apart, so that the MTT next-line prefetcher never fetches a line of the next set
            set_index = 40 + 3 * number
            tags = (1, 2)
            await fill_ways(env, cache, set_index, tags, func, client=number, dirty=bool(number % 2), rng=rng)

            # Hits of this function, and of the next one on the same lines
            other = funcs[(number + 1) % len(funcs)]
            hits = []
            for count in range(3 + number):
                tag = tags[count % 2]
                if count % 3 == 2:
                    hits.append(env.write(cache, count % NUM_CLIENTS, index(cache, set_index, tag),
                                          random_entry(rng, cache), full_mask(cache), expect_fixed=True, func=func))
                else:
                    hits.append(env.read(cache, count % NUM_CLIENTS, index(cache, set_index, tag),
                                         expect_fixed=True, func=func))
            hits.append(env.read(cache, 5, index(cache, set_index, 1), expect_fixed=True, func=other))
            await env.wait_done(hits, 500, f"{cache} hits of function {func}")
            assert all(p.status == ST_OK and p.latency == HIT for p in hits)
            expected[cache][func] += len(hits) - 1
            expected[cache][other] += 1

    # A read-lock and its write-unlock count under the function each of them carries
    cfg = CONFIGS["qpc"]
    target = index("qpc", 40, 1)
    lock = env.read_lock(2, target, func=5, expect_fixed=True)
    await env.wait_done([lock], 200)
    assert lock.status == ST_OK and lock.latency == HIT
    owner = env.write("qpc", 2, target, random_entry(rng, "qpc"), full_mask("qpc"), func=63, expect_fixed=True)
    await env.wait_done([owner], 200)
    unlock = env.write_unlock(2, target, random_entry(rng, "qpc"), func=17)
    await env.wait_done([unlock], 200)
    assert unlock.status == ST_OK and unlock.latency == HIT
    for func in (5, 63, 17):
        expected["qpc"][func] += 1

    # Translations whose MPT and MTT lines are resident: one MPT and one MTT hit per walk
    env.translation()
    region = Region(env, mpt_index=300, levels=1, mtt_index=800, pages=8)
    await env.warm("mpt", [300], client=3)
    await env.warm("mtt", [800], client=3)
    for page, func in ((0, 17), (3, 17), (5, 63)):
        walk = region.translate(page % NUM_CLIENTS, page << 12, func=func)
        await env.wait_for(lambda: walk.done, 2000, "a translation")
        assert walk.status == 0 and walk.phys_addr == region.expected(page << 12)
        expected["mpt"][func] += 1
        expected["mtt"][func] += 1
    await env.drain()
    await env.cycles(20)

    for cache in CACHES:
        read = await read_func_hits(env, cache)
        wanted = [expected[cache].get(func, 0) for func in range(NUM_FUNCTIONS)]
        assert read == wanted, f"{cache} hits per function: read " \
                               f"{ {f: v for f, v in enumerate(read) if v} }, expected " \
                               f"{ {f: v for f, v in enumerate(wanted) if v} }"
    await check_counters(env)

    # A write sets the counter, which then counts on, and wraps
    for cache, func, value in (("mtt", 63, 0x1234_5678), ("cqc", 5, 0xFFFF_FFFE)):
        address = func_hit_address(cache, func)
        await write_func_hit(env, cache, func, value)
        assert await env.registers.read_at(address) == value
        env.model[cache].events.preset_func_hit(func, value, counted=expected[cache][func])
        set_index = 40 + 3 * funcs.index(func)
        hits = [env.read(cache, n, index(cache, set_index, 2), expect_fixed=True, func=func) for n in range(3)]
        await env.wait_done(hits, 300)
        assert all(p.latency == HIT for p in hits)
        await env.cycles(12)
        seen = await env.registers.read_at(address)
        assert seen == (value + 3) % (1 << 32), f"{cache} function {func}: {seen:#x} after {value:#x} and three hits"
        if value + 3 >= 1 << 32:
            coverage.counter_wrap_event("hit")
    await env.final_check()
    await check_counters(env)


# Mask changes
@cocotb.test()
async def test_partition_mask_change(dut):
    """Narrowing a mask moves no line, widening it frees parked and retried misses, and claimed misses keep their way."""
    env, rng = await start(dut, "test_partition_mask_change", 903)
    func = 9

    # Narrowed: lines outside the mask stay and hit, and misses take only the mask's way
    cache = "srqc"
    await fill_ways(env, cache, 40, (1, 2, 3, 4), func, rng=rng)
    await set_way_masks(env, func, {cache: 0x1})
    mark = env.cycle
    await expect_hits(env, cache, 40, (1, 2, 3, 4), func=func, what="after narrowing to way 0")
    for tag in (5, 6, 7):
        pending = env.read(cache, 2, index(cache, 40, tag), func=func)
        await env.wait_done([pending], 3000)
    await expect_hits(env, cache, 40, (2, 3, 4, 7), func=func, what="after three misses into way 0")
    evicted = sorted(w.line for w in writebacks_of(env, cache, {line(cache, 40, t) for t in range(1, 8)}, after=mark))
    assert evicted == [line(cache, 40, 1)], f"misses with mask 0x1 wrote back {[hex(v) for v in evicted]}"
    coverage.partition_case_event("mask narrowed with lines outside it")

    # One way: misses to one set go to the host one after the other
    cache = "qpc"
    await set_way_masks(env, func, {cache: 0x1})
    env.core.set_fixed_latency(200)
    serial = [env.read("qpc", n, index(cache, 51, 1 + n), func=func, not_before=env.cycle + 2 + n) for n in range(3)]
    await env.wait_done(serial, 3000)
    reads = sorted((first_read(env, cache, line(cache, 51, 1 + n)) for n in range(3)), key=lambda r: r.first_cycle)
    for earlier, later in zip(reads, reads[1:]):
        assert later.first_cycle > earlier.last_cycle, \
            f"with mask 0x1 the read of line {later.line:#x} began in cycle {later.first_cycle}, before the fill of " \
            f"{earlier.line:#x} ended in cycle {earlier.last_cycle}"

    # Widened while misses are parked behind the one fill of the mask's way
    env.core.delay_reads(env.line_matcher(cache, line(cache, 50, 1)), 600)
    parked = [env.read("qpc", n, index(cache, 50, 1 + n), func=func, not_before=env.cycle + 2 + n) for n in range(4)]
    await env.wait_for(lambda: all(p.grant is not None for p in parked), 200, "the grants")
    await env.cycles(60)
    flying = reads_of(env, cache, {line(cache, 50, 1 + n) for n in range(4)})
    assert len(flying) == 1, f"{len(flying)} reads of set 50 in flight with mask 0x1"
    await set_way_masks(env, func, {cache: 0xF})
    await env.wait_done(parked, 3000)
    first = first_read(env, cache, line(cache, 50, 1))
    later = [first_read(env, cache, line(cache, 50, 1 + n)) for n in range(1, 4)]
    assert all(r.first_cycle < min(o.last_cycle for o in later) for r in later), \
        "after widening, the parked misses still went to the host one after the other: " + \
        ", ".join(f"{r.line:#x} {r.first_cycle}-{r.last_cycle}" for r in later)
    env.dut._log.info(f"widened: way 0's fill ended in {first.last_cycle}, the parked misses were read in "
                      f"{[r.first_cycle for r in later]}")
    await expect_hits(env, cache, 50, (1, 2, 3, 4), func=func, what="the four lines after widening")
    coverage.partition_case_event("mask widened with misses parked")

    # Widened while a miss waits in the retry queue for a PID, its way's fill still pending
    cache = "cqc"
    cfg = CONFIGS[cache]
    await set_way_masks(env, func, {cache: 0x1})
    env.core.set_fixed_latency(800)
    head = line(cache, 60, 1)
    env.core.delay_reads(env.line_matcher(cache, head), 2500)
    blocker = env.read(cache, 0, head << cfg.offset_bits, func=func)
    filler_lines = {line(cache, 100 + n, 1) for n in range(cfg.pids - 1)}
    fillers = [env.read(cache, 1 + n % 4, line(cache, 100 + n, 1) << cfg.offset_bits, not_before=env.cycle + 2 + n)
               for n in range(cfg.pids - 1)]
    await env.wait_for(lambda: all(p.grant is not None for p in fillers), 400, "the fillers")
    await env.cycles(20)
    busy = [r for r in env.axi.reads_by_id.values() if r.cache == cache]
    assert len(busy) == cfg.pids, f"{len(busy)} CQC reads in flight, wanted every PID in use"
    retried = env.read(cache, 5, line(cache, 60, 2) << cfg.offset_bits, func=func)
    await env.wait_for(lambda: retried.grant is not None, 200, "the retried miss's grant")
    await env.cycles(30)
    await set_way_masks(env, func, {cache: 0xF})
    await env.wait_done([retried], 3000, "the retried miss")
    done = first_read(env, cache, line(cache, 60, 2))
    held = first_read(env, cache, head)
    first_free = min(r.last_cycle for r in reads_of(env, cache, filler_lines))
    assert done.first_cycle > first_free, "the retried miss was read before any PID was free"
    assert held.last_cycle is None or done.first_cycle < held.last_cycle, \
        f"the retried miss waited for way 0 (read in cycle {done.first_cycle}, way 0's fill ended in " \
        f"{held.last_cycle}) although its mask was widened before its replay"
    await env.wait_done([blocker] + fillers, 4000)
    coverage.partition_case_event("mask widened with a miss in the retry queue")

    # Narrowed after four misses claimed the four ways and wait for PIDs
    await set_way_masks(env, func, {cache: 0xF})
    env.core.set_fixed_latency(600)
    fillers = [env.read(cache, 1 + n % 4, line(cache, 100 + n, 2) << cfg.offset_bits, not_before=env.cycle + 2 + n)
               for n in range(cfg.pids)]
    await env.wait_for(lambda: all(p.grant is not None for p in fillers), 400, "the fillers")
    await env.cycles(20)
    claimed = [env.read(cache, 5, line(cache, 70, 1 + n) << cfg.offset_bits, func=func) for n in range(4)]
    await env.wait_for(lambda: all(p.grant is not None for p in claimed), 200, "the claimed misses' grants")
    await env.cycles(20)
    assert not reads_of(env, cache, {line(cache, 70, 1 + n) for n in range(4)}), "a claimed miss found a PID"
    await set_way_masks(env, func, {cache: 0x1})
    await env.wait_done(claimed + fillers, 4000)
    await expect_hits(env, cache, 70, (1, 2, 3, 4), func=func, what="the claimed lines after narrowing")
    coverage.partition_case_event("mask narrowed with claimed misses")
    await set_way_masks(env, func, {})
    await env.final_check()
    await check_counters(env)


@cocotb.test()
async def test_partition_mask_two_cycles(dut):
    """A miss granted two cycles after the WAY_MASK write evicts the way of the new mask, on every cache."""
    env, rng = await start(dut, "test_partition_mask_two_cycles", 904)
    watch = ApbWatch(env)
    func = 21
    address = way_mask_address(func)

    # The access phase comes a fixed number of cycles after the write is started
    offsets = set()
    for _ in range(3):
        started, cycle = await watch.write(address, WAY_MASK_RESET)
        offsets.add(cycle - started)
    assert len(offsets) == 1, f"APB access phases at {offsets} cycles after the start"
    lead = offsets.pop()

    for number, cache in enumerate(CACHES):
        for trial, (old, new, distance) in enumerate(((0x2, 0x4, 2), (0x4, 0x8, 3), (0x8, 0x1, 2))):
            set_index = 40 + 12 * number + 3 * trial
            tags = (1, 2, 3, 4)
            await set_way_masks(env, func, {})
            await fill_ways(env, cache, set_index, tags, func, rng=rng)
            await set_way_masks(env, func, {cache: old})
            await env.cycles(10)
            mark = env.cycle
            predicted = env.cycle + lead
            miss = env.read(cache, 0, index(cache, set_index, 9), func=func, not_before=predicted + distance)
            _, written = await watch.write(address, way_mask_word({cache: new}))
            assert written == predicted, f"the write's access phase came in cycle {written}, predicted {predicted}"
            await env.wait_done([miss], 3000)
            assert miss.grant == written + distance, \
                f"{cache}: the miss was granted in cycle {miss.grant}, wanted {written + distance}"
            await env.drain()
            victims = [w.line for w in writebacks_of(env, cache, {line(cache, set_index, t) for t in tags}, after=mark)]
            way = new.bit_length() - 1
            assert victims == [line(cache, set_index, tags[way])], \
                f"{cache}: a miss granted {distance} cycles after the mask went from {old:#x} to {new:#x} wrote " \
                f"back {[hex(v) for v in victims]}, expected the line of way {way}"
            coverage.partition_case_event("new mask two cycles after the write")
    await set_way_masks(env, func, {})
    await env.final_check()
    await check_counters(env)


# Review cases
@cocotb.test()
async def test_partition_refused_cycles_short(dut):
    """Case p1, short: QPC at one request per cycle shared by two functions with split masks, refused cycles reported.

    The specification sets no target for split masks, so the figures are reported only. The full-length
    runs belong in the long target runs.
    """
    env, rng = await start(dut, "test_partition_refused_cycles_short", 905, watchdog=4000)
    env.core.set_fixed_latency(333)
    env.core.interleave = False
    cache, cfg = "qpc", CONFIGS["qpc"]
    port = env.requests[cache]
    funcs = (1, 2)
    for split_number, split in enumerate(((0x3, 0xC), (0x1, 0xE))):
        for func, mask in zip(funcs, split):
            await set_way_masks(env, func, {cache: mask})
        sets = range(8 * split_number, 8 * split_number + 8)
        hot = {}
        for func, mask in zip(funcs, split):
            hot[func] = [cfg.line_from(s, 1 + 4 * func + way) for s in sets for way in range(bin(mask).count("1"))]
            warm = [env.read(cache, func, target << cfg.offset_bits, func=func) for target in hot[func]]
            await env.wait_done(warm, 4000, f"warming function {func}'s lines")
        fresh = iter(cfg.line_from(s, t) for t in range(30 + 10 * split_number, 40 + 10 * split_number)
                     for s in range(64, 512))
        refused_before = port.refused_cycles
        start_cycle = env.cycle + 4
        stream = []
        for number in range(600):
            func = funcs[number % 2]
            miss = rng.random() < 0.15
            target = next(fresh) if miss else rng.choice(hot[func])
            where = (target << cfg.offset_bits) | rng.randrange(cfg.entries_per_line)
            if rng.random() < 0.3:
                pending = env.write(cache, number % NUM_CLIENTS, where, random_entry(rng, cache), full_mask(cache),
                                    not_before=start_cycle + number, func=func)
            else:
                pending = env.read(cache, number % NUM_CLIENTS, where, not_before=start_cycle + number, func=func)
            pending.expect_fixed = not miss
            stream.append(pending)
        await env.wait_done(stream, 8000, "the split stream")
        refused = port.refused_cycles - refused_before
        name = "two-two" if split_number == 0 else "one-three"
        env.record_figure(f"qpc refused cycles, two functions, {name} split (short)", refused, "none set", "cycles",
                          True, note="600 requests, 1 per cycle, 15% misses, 30% writes, host latency 333")
        await env.drain()
    for func in funcs:
        await set_way_masks(env, func, {})
    await env.final_check()
    await check_counters(env)


@cocotb.test()
async def test_partition_lock_fallback(dut):
    """Case p2: function F has only way 0, whose line is locked and handed from client 0 to client 1.

    F's misses to the set take the fallback and are answered while the lock is held, before and during
    the hand-over.
    """
    env, rng = await start(dut, "test_partition_lock_fallback", 906)
    cache, func, set_index = "qpc", 7, 90
    await set_way_masks(env, func, {cache: 0x1})
    locked = index(cache, set_index, 1)
    await fill_ways(env, cache, set_index, (1,), func, client=2, dirty=False)
    first = env.read_lock(0, locked, func=func, expect_fixed=True)
    await env.wait_done([first], 200)
    assert first.status == ST_OK
    second = env.read_lock(1, locked, func=func)
    await env.cycles(10)
    assert not second.done

    # Six lines for three ways outside the mask, so the fallback also evicts
    mark = env.cycle
    misses = [env.read(cache, 3 + n % 3, index(cache, set_index, 2 + n), func=func, not_before=env.cycle + 2 + 3 * n)
              for n in range(6)]
    await env.wait_done(misses, 4000, "F's misses while way 0 is locked")
    assert all(p.status == ST_OK for p in misses) and env.model[cache].lines[line(cache, set_index, 1)].owner == 0
    assert len(reads_of(env, cache, {line(cache, set_index, 2 + n) for n in range(6)}, after=mark)) == 6
    coverage.partition_case_event("fallback past a lock")

    # The hand-over, with more misses of F around it
    unlock = env.write_unlock(0, locked, random_entry(rng, cache), func=func)
    around = [env.read(cache, 3 + n % 3, index(cache, set_index, 8 + n), func=func, not_before=env.cycle + n)
              for n in range(4)]
    await env.wait_done([unlock, second], 1000)
    assert unlock.status == ST_OK and second.status == ST_OK
    await env.wait_done(around, 4000, "F's misses around the hand-over")
    assert env.model[cache].lines[line(cache, set_index, 1)].owner == 1
    late = [env.read(cache, 3, index(cache, set_index, 12 + n), func=func) for n in range(2)]
    await env.wait_done(late, 3000, "F's misses while client 1 holds the lock")
    final = env.write_unlock(1, locked, random_entry(rng, cache), func=func)
    await env.wait_done([final], 500)
    assert final.status == ST_OK
    await set_way_masks(env, func, {})
    await env.final_check()
    await check_counters(env)


@cocotb.test()
async def test_partition_poisoned_way_fallback(dut):
    """Case p3: the only way of F's mask holds a line poisoned by a failed write-back; F's misses are answered."""
    env, rng = await start(dut, "test_partition_poisoned_way_fallback", 907)
    maint = MaintDriver(env)
    func, set_index = 11, 70
    for cache in ("mpt", "qpc"):
        await set_way_masks(env, func, {cache: 0x1})
        victim = line(cache, set_index, 1)
        await fill_ways(env, cache, set_index, (1,), func, client=1, rng=rng)
        env.core.inject("write", AXI_SLVERR, env.line_matcher(cache, victim))
        command = await maint.issue(cache, OP_WRITEBACK)
        status = await maint.wait(command)
        assert status == ST_HOST_ERR, f"{cache}: write back all ended {status}"
        probe = env.read(cache, 2, index(cache, set_index, 1), expect_fixed=True, func=func)
        await env.wait_done([probe], 100)
        assert probe.status == ST_POISONED

        mark = env.cycle
        misses = [env.read(cache, n % NUM_CLIENTS, index(cache, set_index, 2 + n), func=func,
                           not_before=env.cycle + 2 + 2 * n) for n in range(5)]
        await env.wait_done(misses, 4000, f"{cache}: F's misses beside the poisoned way")
        assert all(p.status == ST_OK for p in misses)
        assert len(reads_of(env, cache, {line(cache, set_index, 2 + n) for n in range(5)}, after=mark)) == 5
        coverage.partition_case_event("fallback past a poisoned line")

        again = env.read(cache, 4, index(cache, set_index, 1), expect_fixed=True, func=func)
        await env.wait_done([again], 100)
        assert again.status == ST_POISONED
        await maint.wait(await maint.invalidate(cache, index(cache, set_index, 1)))
        await env.registers.write("SB_MAINT_ERROR", env.registers.address("SB_MAINT_ERROR_HOST_ERR"))
        await set_way_masks(env, func, {})
    await env.final_check()
    await check_counters(env)


@cocotb.test()
async def test_partition_shared_way_wait(dut):
    """Case p4: functions A and C share way 0 of a set, C streams misses, and A's parked miss is woken in time.

    While only this set has parked misses, A's miss must get a hold within as many closes of way 0 as
    the cache has PIDs. The test reports the closes it waited and the most misses parked beside it.
    """
    env, rng = await start(dut, "test_partition_shared_way_wait", 908)
    env.core.set_fixed_latency(150)
    cache, cfg = "qpc", CONFIGS["qpc"]
    func_a, func_c, set_index = 30, 31, 120
    for func in (func_a, func_c):
        await set_way_masks(env, func, {cache: 0x1})

    for round_number in range(3):
        base_tag = 1 + 40 * round_number
        stream = []
        outstanding = lambda: sum(1 for p in stream if not p.done)
        victim = None
        for number in range(14):
            await env.wait_for(lambda: outstanding() < 4, 3000, "room in C's stream")
            pending = env.read(cache, 1 + number % 3, index(cache, set_index, base_tag + number), func=func_c)
            stream.append(pending)
            await env.cycles(rng.randrange(1, 30))
            if number == 3 + round_number:
                victim = env.read(cache, 0, index(cache, set_index, base_tag + 30), func=func_a)

        # Parked misses over A's wait: granted, with no read yet
        await env.wait_done(stream + [victim], 8000, "C's stream and A's miss")
        own = first_read(env, cache, line(cache, set_index, base_tag + 30))
        lines = [line(cache, set_index, base_tag + n) for n in range(14)]
        reads = {l: first_read(env, cache, l) for l in lines}
        waiting_peak = 0
        for cycle in range(victim.grant, own.first_cycle + 1):
            waiting = sum(1 for p in stream if p.grant <= cycle < reads[cfg.line_of(p.index)].first_cycle)
            waiting_peak = max(waiting_peak, waiting + 1)
        installs = [r for r in reads.values() if victim.grant + 3 < r.last_cycle < own.first_cycle]
        env.dut._log.info(f"round {round_number}: A's miss granted in {victim.grant}, read in {own.first_cycle}, "
                          f"after {len(installs)} installs of C's lines, with up to {waiting_peak} misses parked")
        assert installs, f"A's miss was not parked behind C's fills (read in {own.first_cycle})"
        assert len(installs) <= cfg.pids, \
            f"A's parked miss waited {len(installs)} closes of way 0, more than the {cfg.pids} PIDs of QPC"
        if installs:
            coverage.partition_case_event("held way used")
    for func in (func_a, func_c):
        await set_way_masks(env, func, {})
    await env.final_check()
    await check_counters(env)


@cocotb.test()
async def test_partition_writeback_all_one_way(dut):
    """Case p5: write back all of F's only way, a client write to the line and F's misses while its B is held.

    At most one write-back of the line is in flight at any time (the host port rules), F's misses take
    the fallback while the B is held, and the host ends with the line's latest data.
    """
    env, rng = await start(dut, "test_partition_writeback_all_one_way", 909)
    maint = MaintDriver(env)
    cache, cfg = "mpt", CONFIGS["mpt"]
    func, other, set_index = 14, 15, 33
    await set_way_masks(env, func, {cache: 0x1})
    await set_way_masks(env, other, {cache: 0xE})
    target = line(cache, set_index, 1)
    await fill_ways(env, cache, set_index, (1,), func, rng=rng)
    await fill_ways(env, cache, set_index, (2, 3, 4), other, client=2, rng=rng)

    hold = env.core.hold_writes(env.line_matcher(cache, target))
    command = await maint.issue(cache, OP_WRITEBACK)
    await env.wait_for(lambda: writebacks_of(env, cache, {target}), 2000, "the write-back of F's line")
    rewrite = env.write(cache, 3, index(cache, set_index, 1), random_entry(rng, cache), full_mask(cache),
                        func=other)
    await env.wait_done([rewrite], 300)
    misses = [env.write(cache, n % NUM_CLIENTS, index(cache, set_index, 5 + n), random_entry(rng, cache),
                        full_mask(cache), func=func, not_before=env.cycle + 2 + 3 * n) for n in range(4)]
    await env.wait_done(misses, 4000, "F's misses while way 0 awaits its B")
    assert all(p.status == ST_OK for p in misses)
    flying = [w for w in env.axi.writes_by_id.values() if w.cache == cache and w.line == target]
    assert len(flying) == 1, f"{len(flying)} write-backs of F's line in flight"
    coverage.partition_case_event("fallback past a write-back awaiting B")

    env.core.release(hold)
    await maint.wait(command)
    for problem in maint.host_problems(command):
        env.fail(problem)
    after = [env.read(cache, n, index(cache, set_index, 9 + n), func=func) for n in range(3)]
    await env.wait_done(after, 4000)
    await env.drain()
    written = sorted(writebacks_of(env, cache, {target}), key=lambda w: w.first_cycle)
    assert len(written) >= 2, f"F's line was written back {len(written)} times after the rewrite"
    for earlier, later in zip(written, written[1:]):
        assert later.first_cycle > earlier.last_cycle, "two write-backs of F's line overlapped"
    assert b"".join(written[-1].data) == env.model[cache].lines[target].value
    await set_way_masks(env, func, {})
    await set_way_masks(env, other, {})
    await env.final_check()
    await check_counters(env)


# Registers
@cocotb.test()
async def test_partition_registers(dut):
    """Reset values, read-back and refused writes of the 64 way masks and the 320 hit counters, reserved words, ID."""
    env, rng = await start(dut, "test_partition_registers", 910)
    regs = env.registers
    assert await regs.read("SB_ID") == 0x5342_0101

    async def check_reset(what):
        for func in range(NUM_FUNCTIONS):
            seen = await regs.read_at(way_mask_address(func))
            assert seen == WAY_MASK_RESET, f"{what}: WAY_MASK of function {func} reads {seen:#x}"
        for cache in CACHES:
            seen = await read_func_hits(env, cache)
            assert not any(seen), f"{what}: {cache} hit counters {[(f, v) for f, v in enumerate(seen) if v]}"

    await check_reset("after reset")

    # Every mask and counter takes its own value
    masks = {}
    for func in range(NUM_FUNCTIONS):
        fields = {cache: rng.randrange(1, 16) for cache in CACHES}
        masks[func] = way_mask_word(fields)
        await regs.write_at(way_mask_address(func), masks[func] | (rng.getrandbits(12) << 20))
    counts = {(cache, func): rng.getrandbits(32) for cache in CACHES for func in range(NUM_FUNCTIONS)}
    for (cache, func), value in counts.items():
        await regs.write_at(func_hit_address(cache, func), value)
    for func in range(NUM_FUNCTIONS):
        seen = await regs.read_at(way_mask_address(func))
        assert seen == masks[func], f"WAY_MASK {func}: wrote {masks[func]:#x}, reads {seen:#x}"
    for (cache, func), value in counts.items():
        seen = await regs.read_at(func_hit_address(cache, func))
        assert seen == value, f"{cache} FUNC_HIT {func}: wrote {value:#x}, reads {seen:#x}"

    # A zero field refuses the whole write
    for func in (0, 17, 63):
        for number, cache in enumerate(CACHES):
            fields = {other: rng.randrange(1, 16) for other in CACHES}
            fields[cache] = 0
            await regs.write_at(way_mask_address(func), way_mask_word(fields), error_expected=True)
            seen = await regs.read_at(way_mask_address(func))
            assert seen == masks[func], f"a write with the {cache} field zero changed WAY_MASK {func} to {seen:#x}"
        await regs.write_at(way_mask_address(func), 0xFFF0_0000, error_expected=True)
        assert await regs.read_at(way_mask_address(func)) == masks[func]

    # Unmapped words answer PSLVERR, read as zero and change nothing
    for first, last in RESERVED_RANGES:
        for address in range(first, last + 4, 4):
            assert await regs.read_at(address, error_expected=True) == 0, f"reserved word {address:#x}"
        await regs.write_at(first, 0xFFFF_FFFF, error_expected=True)
        await regs.write_at(last, 0x1, error_expected=True)
    for func in range(NUM_FUNCTIONS):
        assert await regs.read_at(way_mask_address(func)) == masks[func]
    for (cache, func), value in counts.items():
        assert await regs.read_at(func_hit_address(cache, func)) == value

    # A reset puts everything back
    await env.reset()
    await env.configure()
    await check_reset("after a reset from written values")
    assert await regs.read("SB_ID") == 0x5342_0101


# Random mix
@cocotb.test()
async def test_partition_random_mix(dut):
    """The random mix with six functions on split masks of one to four ways, masks changed while it runs."""
    env = await bring_up(dut, "test_partition_random_mix", seed=911, watchdog=4000)
    rng = random.Random(911)
    env.host.set_backpressure(0.2)
    env.set_all_response_ready(0.7)
    funcs = (0, 1, 2, 3, 40, 63)
    shapes = (0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x6, 0x7, 0xE, 0xB, 0xF)
    for func in funcs:
        await set_way_masks(env, func, {cache: rng.choice(shapes) for cache in CACHES})
    for cache in CACHES:
        # Fewer lines than PIDs, so that no miss has to claim a way and wait for a PID: misses parked on a
        # claimed way with every PID taken is the open case of the Interface (Freedom from deadlock)
        lines = conflict_lines(cache, 4, 6, first_set=rng.randrange(8))
        random_traffic(env, cache, rng, 220, lines, write_ratio=0.45, gap=(0, 4), funcs=funcs)
    for _ in range(4):
        await env.cycles(rng.randrange(200, 600))
        await set_way_masks(env, rng.choice(funcs), {cache: rng.choice(shapes) for cache in CACHES})
        coverage.partition_case_event("mask changed under random traffic")

    # The final eviction reads with function 0, so every mask goes back to all ways first
    await env.drain()
    for func in funcs:
        await set_way_masks(env, func, {})
    await env.final_check()
    await check_counters(env)
