"""The specification's targets over long runs, for a release rather than for every change."""

import os
import random
from collections import Counter
from math import sqrt
from statistics import mean

import cocotb
from cocotb.triggers import RisingEdge

from counters import read_counters, read_func_hits, walks_by_function
from env import default_sizes
from scenarios import bring_up, fresh_lines, offered_stream
from sb_types import CONFIGS, NUM_CLIENTS
from test_targets import HOST_LATENCY, LOADS, SPLIT_FUNCTIONS, SPLITS, ParkWatch, hot_lines, split_label, split_ways

CACHES = list(CONFIGS)

# Lengths asked of the long runs
MEASURED_REQUESTS = 20000
WARMUP_REQUESTS = 2000
HITS_PER_CACHE = 5000

# A short throughput run of chosen caches and mixes, for tracing, is asked for with
# SB_TARGETS_CACHES=qpc,mpt SB_TARGETS_WRITES=0,30 SB_TARGETS_REQUESTS=n SB_TARGETS_TRACE=1.
# Such a run records its figures like the full one, with its length in the note.
THROUGHPUT_CACHES = [c for c in os.environ.get("SB_TARGETS_CACHES", ",".join(CACHES)).split(",") if c]
THROUGHPUT_WRITES = [int(w) / 100 for w in os.environ.get("SB_TARGETS_WRITES", "0,30").split(",") if w]
THROUGHPUT_REQUESTS = int(os.environ.get("SB_TARGETS_REQUESTS", MEASURED_REQUESTS))
TRACE_LIMIT = int(os.environ.get("SB_TARGETS_TRACE", "0"))

# Split-mask runs of QPC, measured with no target. SB_TARGETS_SPLIT_WRITES
# takes the write mixes as SB_TARGETS_WRITES does.
SPLIT_WRITES = [int(w) / 100 for w in os.environ.get("SB_TARGETS_SPLIT_WRITES", "30").split(",") if w]
SPLIT_BAND = 64

# Each lost grant slot is put under one of these causes, the front end's
# reason for granting no client request in that cycle
LOST_CAUSES = ("retry check", "queue room", "idle cycle", "replay", "wake-up", "credit", "port rule",
               "unlock lane", "other")

# A miss that would have claimed its way but for an unclaimed retry head
BLOCKED_CLAIM = "miss with no PID, claim blocked behind an unclaimed head"

# Fields of ctl_t, from the least significant bit
CTL_REQUESTER = (46, 4)
CTL_TAG = (38, 8)


def ctl_field(word, field):
    low, width = field
    return (word >> low) & ((1 << width) - 1)


class GrantTrace:
    """Why an offered request was not granted, cycle by cycle, read from the cache's front end.

    A cycle with a client request valid and none granted is a lost slot, and
    its cause is taken from the front end's own decision. A cycle with one
    client granted and another refused is counted apart, since at one request
    per cycle it is the backlog that a lost slot leaves. Requests pushed into
    the retry queue are recorded with the S3 outcome that sent them there, so
    a replay is named by the reason it waited.
    """

    def __init__(self, env, cache, limit):
        self.env = env
        self.cache = cache
        self.limit = limit
        engine = getattr(env.dut, f"u_{cache}").u_cache
        self.front = engine.u_frontend
        self.resolve = engine.u_tag_pipe.u_resolve
        self.engine = engine
        self.causes = Counter()
        self.lost = Counter()
        self.pushes = Counter()
        self.why = {}
        self.events = []
        self.in_use = Counter()
        self.queue_peak = 0
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self.run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()

    @staticmethod
    def bits(handle):
        return int(handle.value)

    def push_reason(self):
        r = self.resolve
        if self.bits(r.retry_wb_o):
            return "no write-back slot"
        if self.bits(r.retry_hit_i):
            return "line already in the retry queue"
        if self.bits(r.cam_hit_i):
            return "merge with no PID"
        if not self.bits(r.pid_ok) and self.bits(r.claim_block_i) and self.bits(r.victim_valid_o):
            return BLOCKED_CLAIM
        if not self.bits(r.pid_ok):
            return "miss with no PID, way not claimed"
        return "other retry"

    @staticmethod
    def category(cause):
        """The lost-slot cause of a cycle, from the reason lost_cause gives."""
        if cause in ("scrub slot", "data write queue drain"):
            return "idle cycle"
        if cause.startswith("replay"):
            return "replay"
        if cause.startswith("wake-up"):
            return "wake-up"
        if cause.startswith("unlock lane"):
            return "unlock lane"
        found = []
        for reason, name in (("response credit", "credit"), ("released response on the port", "port rule"),
                             ("retry slots", "retry check"), ("data write queue room", "queue room"),
                             ("other", "other")):
            if reason in cause:
                found.append(name)
        return found[0] if found else "other"

    def lost_cause(self):
        f = self.front
        if not self.bits(f.open):
            if self.bits(self.engine.scrub_slot_req):
                return "scrub slot"
            return "data write queue drain"
        if self.bits(f.take_replay):
            ctl = self.bits(f.replay_ctl_i)
            key = (ctl_field(ctl, CTL_REQUESTER), ctl_field(ctl, CTL_TAG))
            waited = "after yielding" if self.bits(f.replay_waited_q) else "first try"
            return f"replay ({self.why.get(key, 'reason not seen')}, {waited})"
        if self.bits(f.take_wake):
            return "wake-up of a parked miss"
        if self.bits(f.take_unlock):
            return "unlock lane"
        valid = self.bits(f.req_valid_i)
        reasons = []
        credit = self.bits(f.credit_ok_i)
        skip = self.bits(f.skip_grant_i)
        for r in range(9):
            if not (valid >> r) & 1:
                continue
            if not (credit >> r) & 1:
                reasons.append("response credit")
            elif (skip >> r) & 1:
                reasons.append("released response on the port")
            elif not self.bits(f.retry_room):
                reasons.append(f"retry slots (free {self.bits(f.retry_free_i)}, "
                               f"grants that may push {self.bits(f.push_count)}, "
                               f"free PIDs {self.bits(self.engine.pid_free_count)})")
            elif not self.bits(f.dwq_room):
                queue = self.engine.u_dwq
                reasons.append(f"data write queue room (queued {self.bits(queue.count_o)}, "
                               f"writes in S1 to S5 {self.bits(queue.flight_valid_i):05b}, "
                               f"new lines {self.bits(queue.flight_new):05b})")
            else:
                reasons.append("other")
        return "refused: " + ", ".join(sorted(set(reasons)))

    async def run(self):
        edge = RisingEdge(self.env.dut.clk_i)
        while True:
            await edge
            if self.bits(self.resolve.valid_i) and self.bits(self.resolve.retry_o):
                ctl = self.bits(self.resolve.ctl_i)
                reason = self.push_reason()
                self.why[(ctl_field(ctl, CTL_REQUESTER), ctl_field(ctl, CTL_TAG))] = reason
                self.pushes[reason] += 1
            for name in ("park_o", "claim_o"):
                if self.bits(self.resolve.valid_i) and self.bits(getattr(self.resolve, name)):
                    self.pushes[name[:-2]] += 1
            self.in_use[CONFIGS[self.cache].pids - self.bits(self.engine.pid_free_count)] += 1
            self.queue_peak = max(self.queue_peak, self.bits(self.engine.u_retry_queue.count_q))
            valid = self.bits(self.front.req_valid_i)
            ready = self.bits(self.front.req_ready_o)
            if not valid & ~ready:
                continue
            if ready:
                self.causes["another client granted"] += 1
                continue
            cause = self.lost_cause()
            self.causes[cause] += 1
            self.lost[self.category(cause)] += 1
            if len(self.events) < self.limit:
                self.events.append(f"cycle {self.env.cycle + 1}: {cause}, valid {valid:09b}")

    def report(self):
        lines = [f"{self.cache} refused cycles by cause:"]
        lines += [f"  {count:7d}  {cause}" for cause, count in self.causes.most_common()]
        lines.append(f"{self.cache} S3 outcomes that wait (retry pushes by reason, parks, claims):")
        lines += [f"  {count:7d}  {cause}" for cause, count in self.pushes.most_common()]
        cycles = sum(self.in_use.values())
        if cycles:
            pids = CONFIGS[self.cache].pids
            average = sum(k * v for k, v in self.in_use.items()) / cycles
            full = sum(v for k, v in self.in_use.items() if k >= pids)
            lines.append(f"{self.cache} PIDs in use: mean {average:.1f} of {pids}, all in use in {full} of "
                         f"{cycles} cycles")
        lines += ["  " + event for event in self.events]
        return "\n".join(lines)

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
    for cache in THROUGHPUT_CACHES:
        period, miss_rate = LOADS[cache]
        hot = hot_lines(cache, sets=4)
        await env.warm(cache, [line << CONFIGS[cache].offset_bits for line in hot])
        fresh = fresh_lines(cache, 4)
        for write_ratio in THROUGHPUT_WRITES:
            port = env.requests[cache]
            start = env.cycle + 4
            count = WARMUP_REQUESTS + THROUGHPUT_REQUESTS
            trace = GrantTrace(env, cache, TRACE_LIMIT)
            stream = offered_stream(env, cache, rng, count, period, miss_rate, hot, fresh, start,
                                    write_ratio=write_ratio)

            # Traced from the first offer, since a slot lost in the warm-up leaves its backlog
            trace.start()

            # Counted from the first measured request's offer
            measured_from = start + WARMUP_REQUESTS * period
            await env.wait_for(lambda: env.cycle >= measured_from, count * period + 100, "the end of the warm-up")
            refused_before, idle_before = port.refused_cycles, port.idle_cycles
            await wait_all(env, stream, count * period + 5000, f"{cache} throughput stream")
            trace.stop()
            if TRACE_LIMIT:
                spans = [read.last_cycle - read.first_cycle for read in env.fill_log
                         if read.cache == cache and read.first_cycle >= start]
                dut._log.info(f"{int(write_ratio * 100)}% writes, {len(spans)} fills, first to last beat "
                              f"mean {mean(spans) if spans else 0:.1f}\n" + trace.report())
            refused = port.refused_cycles - refused_before
            lost = port.idle_cycles - idle_before
            measured = stream[WARMUP_REQUESTS:]
            misses = sum(1 for p in measured if not p.hot)
            mix = f"{int(write_ratio * 100)}% writes"
            window = round_trip_window(stream, period)
            note = (f"{len(measured)} requests after {WARMUP_REQUESTS} of warm-up, 1 per {period} cycles, "
                    f"{misses} misses ({100 * misses / len(measured):.1f}%, at most {window:.1f}% in any "
                    f"host round trip), {mix}")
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
            for cause in LOST_CAUSES:
                env.record_figure(f"{cache} grant slots lost to {cause}, {mix}, long run", trace.lost[cause],
                                  "reported", "slots", True, note="from the first offer, warm-up included")
            lifetime, in_flight = miss_occupancy(measured)
            env.record_figure(f"{cache} miss lifetime, grant to response, {mix}, long run", lifetime, "reported",
                              "cycles", True)
            env.record_figure(f"{cache} misses in flight, {mix}, long run", in_flight, "reported", "", True,
                              note="sampled every cycle once the warm-up's misses have left, "
                                   "up to the last measured grant")
            record_claim_figures(env, trace, f"{cache} ", f", {mix}, long run", "reported")
            await env.cycles(20)
    # The read-back of every touched entry runs faster with a short host latency
    env.core.set_fixed_latency(20)
    await env.final_check()
    misses = [f["figure"] for f in env.figures if f["result"] != "pass"]
    assert not misses, f"targets missed: {misses}"


def record_claim_figures(env, trace, prefix, suffix, target):
    """Misses kept from claiming behind an unclaimed retry head, and the retry queue's largest occupancy."""
    env.record_figure(f"{prefix}misses kept from claiming{suffix}", trace.pushes[BLOCKED_CLAIM], target,
                      "requests", True, note="each replays later and takes a grant slot, from the first offer")
    env.record_figure(f"{prefix}retry queue entries, largest{suffix}", trace.queue_peak, target, "", True,
                      note="count_q of the retry queue sampled every cycle, from the first offer")


def spread(values):
    """Mean, standard deviation and largest value, as text."""
    average = mean(values)
    deviation = sqrt(sum((v - average) ** 2 for v in values) / len(values))
    return f"mean {average:.1f} SD {deviation:.1f} max {max(values)}"


def miss_occupancy(measured):
    """Lifetime of each miss from grant to response, and the misses between those two points in each cycle."""
    misses = [p for p in measured if not p.hot and p.grant is not None and p.rsp_cycle is not None]
    if not misses:
        return "no misses", "no misses"
    first = min(p.grant for p in misses)
    last = max(p.rsp_cycle for p in misses)
    steps = [0] * (last - first + 2)
    for p in misses:
        steps[p.grant - first] += 1
        steps[p.rsp_cycle - first] -= 1
    counts = []
    running = 0
    for step in steps[:-1]:
        running += step
        counts.append(running)

    # Only cycles in which every miss in flight was a measured one, and the stream still offered
    lifetimes = [p.rsp_cycle - p.grant for p in misses]
    settled = counts[max(lifetimes):max(p.grant for p in misses) - first]
    return spread(lifetimes), spread(settled or counts)


def round_trip_window(stream, period):
    """Highest share of misses, in percent, among the requests offered in any window of one host round trip.

    The misses are drawn one by one, so over the time a PID is held their
    share can run well above the average that the specification names.
    """
    size = max(1, (HOST_LATENCY + 16) // period)
    flags = [0 if p.hot else 1 for p in stream]
    if len(flags) < size:
        return 100 * sum(flags) / max(1, len(flags))
    running = sum(flags[:size])
    peak = running
    for i in range(size, len(flags)):
        running += flags[i] - flags[i - size]
        peak = max(peak, running)
    return 100 * peak / size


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


@cocotb.test()
async def test_throughput_split_masks(dut):
    """QPC at its target load with two functions sharing it and the ways split, measured with no target.

    Each request goes to function A or B at random. Each split runs twice,
    once with the misses walking the sets above the band in turn, as the
    throughput target spreads them, and once with them in the 64 sets of the
    band, each picked at random, where a function's misses meet in a set
    often enough to park. In the walk two misses to one set are about 3,000
    cycles apart, so none is expected to park there. Parks are read from the
    wait queue (ParkWatch).
    """
    # A larger QPC table leaves tags for the band's lines over every run
    sizes = dict(default_sizes(), qpc=1 << 18)
    env = await bring_up(dut, "test_throughput_split_masks", seed=164, watchdog=5000, sizes=sizes)
    rng = random.Random(164)
    env.core.set_fixed_latency(HOST_LATENCY)
    env.core.interleave = False
    cache = "qpc"
    period, miss_rate = LOADS[cache]
    hot = hot_lines(cache, sets=4)
    await env.warm(cache, [line << CONFIGS[cache].offset_bits for line in hot])
    spreads = {"misses over every set": fresh_lines(cache, 4 + SPLIT_BAND),
               f"misses in {SPLIT_BAND} sets": random_band_lines(cache, rng, 4, SPLIT_BAND)}
    port = env.requests[cache]

    for masks in SPLITS:
        await split_ways(env, masks, [cache])
        for where, fresh in spreads.items():
            for write_ratio in SPLIT_WRITES:
                start = env.cycle + 4
                count = WARMUP_REQUESTS + THROUGHPUT_REQUESTS
                trace = GrantTrace(env, cache, TRACE_LIMIT)
                watch = ParkWatch(env, cache)
                stream = offered_stream(env, cache, rng, count, period, miss_rate, hot, fresh, start,
                                        write_ratio=write_ratio)
                for pending in stream:
                    pending.func = rng.choice(SPLIT_FUNCTIONS)
                trace.start()
                watch.start()

                measured_from = start + WARMUP_REQUESTS * period
                await env.wait_for(lambda: env.cycle >= measured_from, count * period + 100,
                                   "the end of the warm-up")
                refused_before, idle_before = port.refused_cycles, port.idle_cycles
                await wait_all(env, stream, 3 * count * period + 5000, f"{cache} split-mask stream")
                trace.stop()
                watch.stop()
                if TRACE_LIMIT:
                    dut._log.info(trace.report())

                refused = port.refused_cycles - refused_before
                lost = port.idle_cycles - idle_before
                measured = stream[WARMUP_REQUESTS:]
                misses = sum(1 for p in measured if not p.hot)
                label = f"{split_label(masks)}, {where}, {int(write_ratio * 100)}% writes"
                note = (f"{len(measured)} requests after {WARMUP_REQUESTS} of warm-up, 1 per {period} cycles, "
                        f"{misses} misses ({100 * misses / len(measured):.1f}%), functions "
                        f"{SPLIT_FUNCTIONS[0]} and {SPLIT_FUNCTIONS[1]} at random")
                env.record_figure(f"{cache} refused request cycles, {label}, long run", refused, "measured",
                                  "cycles", True, note=note)
                env.record_figure(f"{cache} cycles offered but no grant, {label}, long run", lost, "measured",
                                  "cycles", True)
                causes = ", ".join(f"{cause} {trace.lost[cause]}" for cause in LOST_CAUSES if trace.lost[cause])
                env.record_figure(f"{cache} grant slots lost by cause, {label}, long run", causes or "none",
                                  "measured", "", True, note="from the first offer, warm-up included")
                waits = watch.waits
                env.record_figure(f"{cache} longest wait of a parked miss, {label}, long run",
                                  max(waits) if waits else "no miss parked", "measured",
                                  "cycles" if waits else "", True,
                                  note=(f"{len(waits)} parks, wait {spread(waits)}, " if waits else "")
                                  + "park to unpark read from parked_q of the wait queue, from the first offer")
                lifetime, in_flight = miss_occupancy(measured)
                env.record_figure(f"{cache} miss lifetime, grant to response, {label}, long run", lifetime,
                                  "measured", "cycles", True)
                env.record_figure(f"{cache} misses in flight, {label}, long run", in_flight, "measured", "", True)
                record_claim_figures(env, trace, f"{cache} ", f", {label}, long run", "measured")
                assert not watch.since, f"{label}: PIDs {sorted(watch.since)} still parked with every request answered"
                await env.cycles(20)

    # The read-back of every touched entry runs faster with a short host latency
    env.core.set_fixed_latency(20)
    await env.final_check()
    await check_split_counters(env, cache)


def random_band_lines(cache, rng, first_set, sets, first_tag=1):
    """New lines in a band of sets, each in a set picked at random."""
    cfg = CONFIGS[cache]
    tags = [first_tag] * sets
    while True:
        position = rng.randrange(sets)
        yield cfg.line_from(first_set + position, tags[position])
        tags[position] += 1


async def check_split_counters(env, cache):
    """The event and per-function hit counters against the model, the eviction count against a bound of our own.

    The model's upper bound on evictions takes a miss to a set with an
    invalid way to take that way, which a split mask forbids when the way is
    outside it. So the evictions are held to the model's lower bound and to
    one eviction per host read instead.
    """
    events = env.model[cache].events
    read = await read_counters(env, cache)
    problems = [p for p in events.compare(read) if not p.startswith(f"{cache} eviction counter")]
    problems += events.compare_func_hits(await read_func_hits(env, cache), read["hit"], walks_by_function(env))
    low, _ = events.ranges()["eviction"]
    high = events.reads + events.late_poisoned + events.ecc_evictions
    evictions = (read["eviction"] - events.base["eviction"]) % (1 << 32)
    env.dut._log.info(f"{cache} evictions {evictions}, expected {low} to {high}")
    if not low <= evictions <= high:
        problems.append(f"{cache} eviction counter reads {read['eviction']}, expected {low} to {high} "
                        f"over base {events.base['eviction']}")
    for problem in problems:
        env.fail(problem)
    assert not problems
