"""The specification's targets over long runs, for a release rather than for every change."""

import random
from statistics import mean

import cocotb

from scenarios import bring_up, fresh_lines, offered_stream
from sb_types import CONFIGS, NUM_CLIENTS
from test_targets import HOST_LATENCY, LOADS, hot_lines

CACHES = list(CONFIGS)

# Lengths asked of the long runs
MEASURED_REQUESTS = 20000
WARMUP_REQUESTS = 2000
HITS_PER_CACHE = 5000

# The nth chain entry is due at its port by f+n+3
RELEASE_SLACK = 3


@cocotb.test()
async def test_hit_latency_long(dut):
    """At least 5,000 hits per cache answer at t+5 while misses keep every PID in use."""
    env = await bring_up(dut, "test_hit_latency_long", seed=161, watchdog=5000)
    rng = random.Random(161)
    env.core.set_fixed_latency(HOST_LATENCY)
    for cache in CACHES:
        await env.warm(cache, [line << CONFIGS[cache].offset_bits for line in hot_lines(cache)])
    peak = {cache: 0 for cache in CACHES}
    full_cycles = {cache: 0 for cache in CACHES}

    # Half misses at one request a cycle, enough for 5,000 hits with room to spare
    count = int(HITS_PER_CACHE * 2.2)
    start = env.cycle + 4
    streams = {}
    for cache in CACHES:
        streams[cache] = offered_stream(env, cache, rng, count, 1, 0.5, hot_lines(cache), fresh_lines(cache, 8),
                                        start)
        for pending in streams[cache]:
            pending.expect_fixed = pending.hot

    async def count_full():
        while True:
            busy = {cache: 0 for cache in CACHES}
            for read in env.axi.reads_by_id.values():
                busy[read.cache] += 1
            for cache in CACHES:
                peak[cache] = max(peak[cache], busy[cache])
                if busy[cache] >= CONFIGS[cache].pids:
                    full_cycles[cache] += 1
            await env.cycles(1)

    counter = cocotb.start_soon(count_full())
    await wait_all(env, [p for cache in CACHES for p in streams[cache]], count * 40, "the hit latency streams")
    counter.cancel()

    for cache in CACHES:
        hits = [p for p in streams[cache] if p.hot]
        on_time = sum(1 for p in hits if p.latency == 5)
        enough = len(hits) >= HITS_PER_CACHE
        env.record_figure(f"{cache} hits answered at t+5, long run", f"{on_time} of {len(hits)}", "all", "",
                          on_time == len(hits) and enough,
                          note=f"peak misses in flight {peak[cache]} of {CONFIGS[cache].pids} PIDs, "
                               f"{full_cycles[cache]} cycles with every PID in use")
    # The read-back of every touched entry runs faster with a short host latency
    env.core.set_fixed_latency(20)
    await env.final_check()
    for cache in CACHES:
        assert len([p for p in streams[cache] if p.hot]) >= HITS_PER_CACHE, f"{cache}: too few hits were offered"
        assert peak[cache] >= CONFIGS[cache].pids, (
            f"{cache}: only {peak[cache]} of {CONFIGS[cache].pids} PIDs were ever in use")
    misses = [f["figure"] for f in env.figures if f["result"] != "pass"]
    assert not misses, f"targets missed: {misses}"


@cocotb.test()
async def test_throughput_long(dut):
    """No offered request is refused at the target loads over 20,000 requests per mix after a warm-up."""
    env = await bring_up(dut, "test_throughput_long", seed=162, watchdog=5000)
    rng = random.Random(162)
    env.core.set_fixed_latency(HOST_LATENCY)
    env.core.interleave = False
    for cache in CACHES:
        period, miss_rate = LOADS[cache]
        hot = hot_lines(cache, sets=4)
        await env.warm(cache, [line << CONFIGS[cache].offset_bits for line in hot])
        fresh = fresh_lines(cache, 4)
        for write_ratio in (0.0, 0.3):
            port = env.requests[cache]
            start = env.cycle + 4
            count = WARMUP_REQUESTS + MEASURED_REQUESTS
            stream = offered_stream(env, cache, rng, count, period, miss_rate, hot, fresh, start,
                                    write_ratio=write_ratio)

            # Counted from the first measured request's offer
            measured_from = start + WARMUP_REQUESTS * period
            await env.wait_for(lambda: env.cycle >= measured_from, count * period + 100, "the end of the warm-up")
            refused_before, idle_before = port.refused_cycles, port.idle_cycles
            await wait_all(env, stream, count * period + 5000, f"{cache} throughput stream")
            refused = port.refused_cycles - refused_before
            lost = port.idle_cycles - idle_before
            measured = stream[WARMUP_REQUESTS:]
            misses = sum(1 for p in measured if not p.hot)
            mix = f"{int(write_ratio * 100)}% writes"
            note = (f"{len(measured)} requests after {WARMUP_REQUESTS} of warm-up, 1 per {period} cycles, "
                    f"{misses} misses ({100 * misses / len(measured):.1f}%), {mix}")
            env.record_figure(f"{cache} refused request cycles, {mix}, long run", refused, 0, "cycles",
                              refused == 0, note=note)
            env.record_figure(f"{cache} cycles offered but no grant, {mix}, long run", lost, "reported", "cycles",
                              True)
            fills = {read.line: read.last_cycle for read in env.fill_log
                     if read.cache == cache and read.first_cycle >= start}
            delays = [p.rsp_cycle - fills[CONFIGS[cache].line_of(p.index)] for p in measured
                      if not p.hot and CONFIGS[cache].line_of(p.index) in fills]
            if delays:
                env.record_figure(f"{cache} response after last fill beat, {mix}, long run",
                                  f"mean {mean(delays):.1f} max {max(delays)}", "reported", "cycles", True)
            await env.cycles(20)
    # The read-back of every touched entry runs faster with a short host latency
    env.core.set_fixed_latency(20)
    await env.final_check()
    misses = [f["figure"] for f in env.figures if f["result"] != "pass"]
    assert not misses, f"targets missed: {misses}"


async def wait_all(env, pendings, limit, what):
    """env.wait_done for long lists: each cycle looks only past the oldest request still open."""
    first = [0]

    def done():
        while first[0] < len(pendings) and pendings[first[0]].done:
            first[0] += 1
        return first[0] == len(pendings)

    await env.wait_for(done, limit, what)


def chain_slack(chain, fill_end, port_log):
    """Response cycle minus f+n+3 for each chain entry in grant order.

    As in the reference model's rule for a release behind a write-unlock,
    each entry's bound moves out by one for every cycle in which its client's
    port carried a response that is not part of the chain.
    """
    members = {id(p) for p in chain}
    ordered = sorted(chain, key=lambda p: p.grant)
    slack = []
    for n, pending in enumerate(ordered, 1):
        taken = sum(1 for other in port_log[pending.client]
                    if id(other) not in members and fill_end < other.rsp_cycle < pending.rsp_cycle)
        slack.append(pending.rsp_cycle - (fill_end + n + RELEASE_SLACK + taken))
    return ordered, slack


@cocotb.test()
async def test_chain_release_long(dut):
    """The nth entry of a chain as long as the PID count is at its port by f+n+3, alone and over a background.

    The background is one request every two cycles, half of them misses, on
    other lines from every client. It starts once the chain holds every PID,
    so its misses wait for PIDs and no other fill completes near f, and its
    hits and replays take the chain's ports, each of which moves that client's
    later bounds out by one as the specification says.
    """
    env = await bring_up(dut, "test_chain_release_long", seed=163, watchdog=5000)
    rng = random.Random(163)
    env.core.set_fixed_latency(HOST_LATENCY)
    port_log = {cache: [[] for _ in range(NUM_CLIENTS)] for cache in CACHES}

    def log(cache, pending):
        port_log[cache][pending.client].append(pending)

    env.response_listeners.append(log)
    for cache in CACHES:
        await env.warm(cache, [line << CONFIGS[cache].offset_bits for line in hot_lines(cache, sets=4)])

    for background in (False, True):
        for cache in CACHES:
            cfg = CONFIGS[cache]
            length = cfg.pids
            line = cfg.line_from(40 + int(background), 2)
            start = env.cycle + 4
            chain = [env.read(cache, n % NUM_CLIENTS, (line << cfg.offset_bits) | n % cfg.entries_per_line,
                              not_before=start + n) for n in range(length)]
            noise = []
            if background:
                count = (HOST_LATENCY + 2 * length + 200) // 2
                noise = offered_stream(env, cache, rng, count, 2, 0.5, hot_lines(cache, sets=4),
                                       fresh_lines(cache, 8, first_tag=5), start + length + 8)
            await env.wait_done(chain, 4000, f"{cache} chain of {length}")
            fills = [read for read in env.fill_log if read.cache == cache and read.line == line]
            assert len(fills) == 1, f"{cache}: {len(fills)} host reads of the chain's line"
            fill = fills[0]
            assert all(p.grant < fill.last_cycle for p in chain), f"{cache}: a chain entry was granted after f"
            ordered, slack = chain_slack(chain, fill.last_cycle, port_log[cache])
            for client in range(NUM_CLIENTS):
                own = [p.rsp_cycle for p in ordered if p.client == client]
                assert own == sorted(own), f"{cache} client {client}: chain responses left out of chain order"
            worst = max(slack)
            late = [f"n={n}:{s}" for n, s in enumerate(slack, 1) if s > 0]
            label = "over a 50%-miss background" if background else "clients ready"
            env.record_figure(f"{cache} chain of {length}, {label}, worst (response - bound)", worst, "<= 0",
                              "cycles", worst <= 0,
                              note=f"n = 1 to {length}, {sum(1 for s in slack if s == 0)} at the bound"
                                   + (f", late: {' '.join(late[:8])}" if late else ""))
            await wait_all(env, noise, 6000, f"{cache} background")
            await env.cycles(50)
    # The read-back of every touched entry runs faster with a short host latency
    env.core.set_fixed_latency(20)
    await env.final_check()
    misses = [f["figure"] for f in env.figures if f["result"] != "pass"]
    assert not misses, f"targets missed: {misses}"
