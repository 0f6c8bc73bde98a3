"""The specification's targets, measured: hit latency, throughput and chain release."""

import random
from statistics import mean

import cocotb

from counters import check_counters
from env import bit_reader
from maint_driver import MaintDriver
from scenarios import bring_up, fresh_lines, offered_stream, random_entry, random_mask
from sb_types import CONFIGS, NUM_CLIENTS, ST_OK

CACHES = list(CONFIGS)
HOST_LATENCY = 333

# Loads and miss rates of the throughput target
LOADS = {"qpc": (1, 0.15), "cqc": (2, 0.15), "srqc": (2, 0.15), "mpt": (1, 0.15), "mtt": (1, 0.30)}

# Two functions share the load of the split-mask tests, with these way masks
SPLIT_FUNCTIONS = (5, 9)
SPLITS = ((0x3, 0xC), (0x1, 0xE))


def hot_lines(cache, sets=8):
    """Four lines in each of the first sets, which no miss of the test touches."""
    cfg = CONFIGS[cache]
    return [cfg.line_from(s, t) for s in range(sets) for t in range(cfg.ways)]


def band_lines(cache, first_set, sets, first_tag):
    """Lines of a band of sets, set by set and then tag by tag."""
    cfg = CONFIGS[cache]
    tag = first_tag
    while True:
        for set_index in range(first_set, first_set + sets):
            yield cfg.line_from(set_index, tag)
        tag += 1


async def split_ways(env, masks, caches):
    """Give each of the two functions its mask in the named caches, every way elsewhere, and read it back."""
    for func, mask in zip(SPLIT_FUNCTIONS, masks):
        await env.registers.set_way_masks(func, {cache: mask for cache in caches})
        read = await env.registers.way_masks(func)
        expected = {cache: mask if cache in caches else 0xF for cache in CONFIGS}
        assert read == expected, f"function {func}: WAY_MASK reads {read}, expected {expected}"


def split_label(masks):
    return f"ways split {masks[0]:#x}/{masks[1]:#x}"


class ParkWatch:
    """Park to unpark of every PID of one cache, read from its wait queue's parked vector.

    Parking cannot be seen at the ports, so this reads parked_q of
    sb_mshr_wait and drives nothing. A miss that parks again stays parked, so
    its wait runs from its first park to its unpark.
    """

    def __init__(self, env, cache):
        self.env = env
        wait = getattr(env.dut, f"u_{cache}").u_cache.u_mshr.u_wait
        self.read = bit_reader(wait.parked_q)
        self.since = {}
        self.waits = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self.run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def run(self):
        last = 0
        while True:
            await self.env.rising
            value = int(self.read(), 2)
            if value == last:
                continue
            changed = value ^ last
            pid = 0
            while changed:
                if changed & 1:
                    if (value >> pid) & 1:
                        self.since[pid] = self.env.cycle
                    else:
                        self.waits.append(self.env.cycle - self.since.pop(pid))
                changed >>= 1
                pid += 1
            last = value

    @property
    def parks(self):
        return len(self.waits) + len(self.since)

    def longest(self):
        return max(self.waits) if self.waits else None


@cocotb.test()
async def test_hit_latency_under_misses(dut):
    """Every hit answers at t+5 over a random mix with 50% misses, with every PID in use."""
    env = await bring_up(dut, "test_hit_latency_under_misses", seed=61, watchdog=3000)
    rng = random.Random(61)
    env.core.set_fixed_latency(HOST_LATENCY)
    streams = {}
    for cache in CACHES:
        hot = hot_lines(cache)
        await env.warm(cache, [line << CONFIGS[cache].offset_bits for line in hot])
    peak = {cache: 0 for cache in CACHES}

    def track(*_):
        for cache in CACHES:
            peak[cache] = max(peak[cache], sum(1 for r in env.axi.reads_by_id.values() if r.cache == cache))

    env.grant_listeners.append(track)
    start = env.cycle + 4
    for cache in CACHES:
        hot = hot_lines(cache)
        streams[cache] = offered_stream(env, cache, rng, 500, 1, 0.5, hot, fresh_lines(cache, 8), start)
        for pending in streams[cache]:
            pending.expect_fixed = pending.hot
    await env.final_check()
    await check_counters(env)

    for cache in CACHES:
        hits = [p for p in streams[cache] if p.hot]
        on_time = sum(1 for p in hits if p.latency == 5)
        full = peak[cache] >= CONFIGS[cache].pids
        env.record_figure(f"{cache} hits answered at t+5", f"{on_time} of {len(hits)}", "all", "",
                          on_time == len(hits),
                          note=f"peak misses in flight {peak[cache]} of {CONFIGS[cache].pids} PIDs")
        assert full, f"{cache}: only {peak[cache]} of {CONFIGS[cache].pids} PIDs were ever in use"
    assert all(f["result"] == "pass" for f in env.figures)


@cocotb.test()
async def test_hit_latency_split_masks(dut):
    """Every hit answers at t+5 with the ways split between two functions whose misses park in the hits' sets.

    Each split takes 16 sets of its own, warmed at the reset masks so that
    way w holds tag w (the lowest invalid way is taken first). Function A
    misses in the first eight sets and B in the other eight, each to its own
    new lines. A never evicts outside its mask and neither function has a
    locked, poisoned or marked way, so the lines in the ways outside the mask
    of the set's missing function stay, and requests to them are hits, like
    those to the untouched sets 0 to 7.
    """
    env = await bring_up(dut, "test_hit_latency_split_masks", seed=64, watchdog=3000)
    rng = random.Random(64)
    env.core.set_fixed_latency(HOST_LATENCY)
    first_shared = 8
    band = 8

    # Warm-up at the reset masks, seven sets at a time so no miss waits for a PID
    warm_sets = list(range(first_shared + 2 * band * len(SPLITS)))
    for batch in range(0, len(warm_sets), 7):
        pendings = []
        for cache in CACHES:
            cfg = CONFIGS[cache]
            for set_index in warm_sets[batch:batch + 7]:
                pendings += [env.read(cache, 0, cfg.line_from(set_index, tag) << cfg.offset_bits)
                             for tag in range(cfg.ways)]
        await env.wait_done(pendings, 5000, "warming the hit and shared sets")

    for number, masks in enumerate(SPLITS):
        await split_ways(env, masks, CACHES)
        first_set = first_shared + 2 * band * number
        watches = {cache: ParkWatch(env, cache) for cache in CACHES}
        for watch in watches.values():
            watch.start()
        start = env.cycle + 4
        streams = {}
        for cache in CACHES:
            cfg = CONFIGS[cache]
            protected = []
            misses = {}
            for side, (func, mask) in enumerate(zip(SPLIT_FUNCTIONS, masks)):
                sets = range(first_set + side * band, first_set + (side + 1) * band)
                protected += [cfg.line_from(s, way) for s in sets for way in range(cfg.ways)
                              if not (mask >> way) & 1]
                misses[func] = band_lines(cache, sets[0], band, cfg.ways)
            shared = set(protected)
            hot = hot_lines(cache) + protected
            stream = []
            for count in range(200):
                func = rng.choice(SPLIT_FUNCTIONS)
                miss = rng.random() < 0.25
                line = next(misses[func]) if miss else rng.choice(hot)
                index = (line << cfg.offset_bits) | rng.randrange(cfg.entries_per_line)
                options = {"not_before": start + count, "func": func, "expect_fixed": not miss}
                if rng.random() < 0.3:
                    pending = env.write(cache, count % NUM_CLIENTS, index, random_entry(rng, cache),
                                        random_mask(rng, cache, 0), **options)
                else:
                    pending = env.read(cache, count % NUM_CLIENTS, index, **options)
                pending.hot = not miss
                pending.shared = line in shared
                stream.append(pending)
            streams[cache] = stream
        await env.wait_done([p for cache in CACHES for p in streams[cache]], 20000,
                            f"the streams, {split_label(masks)}")
        for watch in watches.values():
            watch.stop()

        for cache in CACHES:
            hits = [p for p in streams[cache] if p.hot]
            on_time = sum(1 for p in hits if p.latency == 5)
            watch = watches[cache]
            env.record_figure(f"{cache} hits answered at t+5, {split_label(masks)}", f"{on_time} of {len(hits)}",
                              "all", "", on_time == len(hits),
                              note=f"{sum(1 for p in hits if p.shared)} hits in the sets of the misses, "
                                   f"{watch.parks} misses parked, longest park {watch.longest()} cycles")
            assert watch.parks, f"{cache}, {split_label(masks)}: no miss parked, so no wake-up met a hit"
        await env.cycles(20)

    await env.final_check()
    await check_counters(env)
    assert all(f["result"] == "pass" for f in env.figures)


@cocotb.test()
async def test_throughput_per_cache(dut):
    """At the target loads and miss rates with 333-cycle host latency, no offered request is refused.

    The specification does not fix the mix of reads and writes, so each cache
    is measured twice, with reads only and with 30% writes.
    """
    env = await bring_up(dut, "test_throughput_per_cache", seed=62, watchdog=3000)
    rng = random.Random(62)
    env.core.set_fixed_latency(HOST_LATENCY)
    env.core.interleave = False
    for cache in CACHES:
        period, miss_rate = LOADS[cache]
        hot = hot_lines(cache, sets=4)
        await env.warm(cache, [line << CONFIGS[cache].offset_bits for line in hot])
        fresh = fresh_lines(cache, 4)
        for write_ratio in (0.0, 0.3):
            port = env.requests[cache]
            refused_before, idle_before = port.refused_cycles, port.idle_cycles
            start = env.cycle + 4
            count = 1500 // period
            stream = offered_stream(env, cache, rng, count, period, miss_rate, hot, fresh, start,
                                    write_ratio=write_ratio)
            await env.wait_done(stream, count * period + 3000, f"{cache} throughput stream")
            refused = port.refused_cycles - refused_before
            lost = port.idle_cycles - idle_before
            mix = f"{int(write_ratio * 100)}% writes"
            note = f"{count} requests, 1 per {period} cycles, {int(miss_rate * 100)}% misses, {mix}"
            env.record_figure(f"{cache} refused request cycles, {mix}", refused, 0, "cycles", refused == 0,
                              note=note)
            env.record_figure(f"{cache} cycles offered but no grant, {mix}", lost, "reported", "cycles", True)

            fills = {read.line: read.last_cycle for read in env.fill_log
                     if read.cache == cache and read.first_cycle >= start}
            delays = [p.rsp_cycle - fills[CONFIGS[cache].line_of(p.index)] for p in stream
                      if not p.hot and CONFIGS[cache].line_of(p.index) in fills]
            if delays:
                env.record_figure(f"{cache} response after last fill beat, {mix}",
                                  f"mean {mean(delays):.1f} max {max(delays)}", "reported", "cycles", True)
            await env.cycles(20)
    await env.final_check()
    await check_counters(env)
    misses = [f["figure"] for f in env.figures if f["result"] != "pass"]
    assert not misses, f"targets missed: {misses}"


@cocotb.test()
async def test_chain_release_bound(dut):
    """With the release engine idle, the nth request of a chain is at its port by f+n+3, n from 1 to 9."""
    env = await bring_up(dut, "test_chain_release_bound", seed=63, watchdog=3000)
    env.core.set_fixed_latency(HOST_LATENCY)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        line = cfg.line_from(40, 2)
        start = env.cycle + 4
        chain = [env.read(cache, n % NUM_CLIENTS, (line << cfg.offset_bits) | n % cfg.entries_per_line,
                          not_before=start + n) for n in range(9)]
        await env.wait_done(chain, 2000, f"{cache} chain of nine")
        fill = [read for read in env.fill_log if read.cache == cache and read.line == line][-1]
        ordered = sorted(chain, key=lambda p: p.grant)
        slack = [p.rsp_cycle - (fill.last_cycle + n + 3) for n, p in enumerate(ordered, 1)]
        worst = max(slack)
        for client in range(NUM_CLIENTS):
            own = [p.rsp_cycle for p in ordered if p.client == client]
            assert own == sorted(own), f"{cache} client {client}: chain responses left out of chain order"
        env.record_figure(f"{cache} chain of 9, worst (response - (f+n+3))", worst, "<= 0", "cycles", worst <= 0,
                          note="per n: " + " ".join(str(s) for s in slack))
        await env.cycles(50)
    await env.final_check()
    await check_counters(env)
    misses = [f["figure"] for f in env.figures if f["result"] != "pass"]
    assert not misses, f"targets missed: {misses}"


@cocotb.test()
async def test_maintenance_cycles_per_line(dut):
    """Cycles per line of write back all and flush all over a full QPC, every line clean and every line dirty."""
    env = await bring_up(dut, "test_maintenance_cycles_per_line", seed=66, watchdog=5000)
    env.core.set_fixed_latency(HOST_LATENCY)
    maint = MaintDriver(env)
    rng = random.Random(66)
    cfg = CONFIGS["qpc"]
    lines = list(range(cfg.sets * cfg.ways))

    # A clean line costs one grant, so a run over clean lines that waited for each line's round trip would
    # take the five pipeline cycles per line or more
    steps = (("write back all", "clean", False), ("write back all", "dirty", True),
             ("flush all", "dirty", True), ("flush all", "clean", False))
    for kind, state, write in steps:
        start = env.cycle + 4
        if write:
            pendings = [env.write("qpc", n % NUM_CLIENTS, line, random_entry(rng, "qpc"), 0,
                                  not_before=start + n // NUM_CLIENTS) for n, line in enumerate(lines)]
        else:
            pendings = [env.read("qpc", n % NUM_CLIENTS, line, not_before=start + n // NUM_CLIENTS)
                        for n, line in enumerate(lines)]
        await env.wait_done(pendings, 40000, f"making every QPC line {state}")
        await env.cycles(20)
        before = sum(1 for w in env.writeback_log if w.cache == "qpc")
        command = await (maint.writeback_all("qpc") if kind == "write back all" else maint.flush_all("qpc"))
        status = await maint.wait(command, limit=100000, poll=1)
        written = sum(1 for w in env.writeback_log if w.cache == "qpc") - before
        per_line = (command.done_cycle - command.started) / len(lines)
        assert status == ST_OK and written == (len(lines) if write else 0), f"{kind}, {state}: {written} write-backs"
        assert not maint.host_problems(command)
        if state == "clean":
            env.record_figure(f"qpc {kind}, {len(lines)} clean lines, cycles per line", f"{per_line:.2f}",
                              "< 5", "cycles", per_line < 5, note="from the MAINT_CMD write to the completion seen")
        else:
            env.record_figure(f"qpc {kind}, {len(lines)} dirty lines, cycles per line", f"{per_line:.2f}",
                              "reported", "cycles", True,
                              note=f"host write latency {HOST_LATENCY}, {cfg.wb_slots} write-back slots")
    await env.final_check()
    misses = [f["figure"] for f in env.figures if f["result"] != "pass"]
    assert not misses, f"targets missed: {misses}"
