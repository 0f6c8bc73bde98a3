"""A client that stops taking responses, and the other clients' retried requests."""

import cocotb

from scenarios import bring_up, fresh_lines
from sb_types import CONFIGS

HOST_LATENCY = 333
SLOW = 0
OTHER = 1
BACKGROUND = (2, 3, 4, 5)
HOLD = 4000


def reads_in_flight(env, cache):
    return sum(1 for read in env.axi.reads_by_id.values() if read.cache == cache)


async def stuck_head(env, cache):
    """Put two replays of the slow client at the retry queue's head with its FIFO full, and another client behind.

    The slow client misses line A, then reads A twice while every PID is
    taken, so both reads wait in the retry queue still holding their
    credits. Two hits then fill two of its four FIFO slots. The release of
    its miss takes a third, and the first replay finds A present and answers
    into the fourth. The other client's miss waits in the queue behind the
    second replay, which cannot go until the slow client takes a response.
    Its first request is a write miss that has taken its way and lacks only a PID,
    and its second one wants to join a background line's chain, so one binds
    and the other replays.
    """
    cfg = CONFIGS[cache]
    hot = [cfg.line_from(0, tag) for tag in range(2)]
    await env.warm(cache, [line << cfg.offset_bits for line in hot])
    fresh = fresh_lines(cache, 8)
    peak = [0]

    def track(*_):
        peak[0] = max(peak[0], reads_in_flight(env, cache))

    env.grant_listeners.append(track)
    env.set_response_ready(cache, SLOW, 0.0)
    start = env.cycle + 4
    line_a = next(fresh)
    miss = env.read(cache, SLOW, line_a << cfg.offset_bits, not_before=start)
    background = [env.read(cache, BACKGROUND[n % len(BACKGROUND)], next(fresh) << cfg.offset_bits,
                           not_before=start + 1 + n) for n in range(cfg.pids + 8)]
    late = start + cfg.pids + 16
    replays = [env.read(cache, SLOW, (line_a << cfg.offset_bits) | offset % cfg.entries_per_line,
                        not_before=late + offset) for offset in (1, 2)]
    other = [env.write(cache, OTHER, next(fresh) << cfg.offset_bits, 0x5A5A_0F0F, 0x3C, not_before=late + 4),
             env.read(cache, OTHER, background[-1].index, not_before=late + 5)]
    hits = [env.read(cache, SLOW, line << cfg.offset_bits, not_before=late + 6 + n) for n, line in enumerate(hot)]
    return start, miss, background, replays, other, hits, peak


@cocotb.test()
async def test_slow_client_replays(dut):
    """Another client's retried requests are answered while the slow client holds response ready low.

    The slow client's back-pressure may reach the other client only through
    PIDs, retry slots and write-back slots. Here every background fill comes
    back within one host round trip, so PIDs free from then on, and the other
    client's requests need a PID each and one more round trip. The bound below is
    three round trips from the first grant plus 200 cycles for grants and
    releases, well inside the time the slow client holds ready low.
    """
    env = await bring_up(dut, "test_slow_client_replays", seed=141, watchdog=HOLD + 3000)
    env.core.set_fixed_latency(HOST_LATENCY)
    cache = "cqc"
    start, miss, background, replays, other, hits, peak = await stuck_head(env, cache)
    release = start + HOLD
    bound = start + 3 * HOST_LATENCY + 200
    await env.wait_for(lambda: all(p.done for p in other) or env.cycle >= release, HOLD + 100,
                       "the other client's responses")
    seen = None if not all(p.done for p in other) else max(p.rsp_cycle for p in other)
    await env.wait_for(lambda: env.cycle >= release, HOLD + 100, "the end of the hold")
    env.set_response_ready(cache, SLOW, 1.0)
    await env.wait_done([miss] + other + background + replays + hits, 3000, "every response")

    # The case was set up as described
    fill = [read for read in env.fill_log if read.cache == cache and read.line == CONFIGS[cache].line_of(miss.index)]
    assert fill and all(p.grant < fill[0].last_cycle for p in replays), "the replays were granted after A's fill"
    assert peak[0] >= CONFIGS[cache].pids - 8, f"only {peak[0]} misses were ever in flight"

    env.record_figure(f"{cache} other client's retried requests while one client holds ready low",
                      f"response in cycle {seen - start}" if seen is not None else "no response",
                      f"by cycle {bound - start}", "", seen is not None and seen <= bound,
                      note=f"slow client held ready low for {HOLD} cycles")
    assert seen is not None and seen <= bound, (
        f"{cache}: the other client's requests were answered by cycle {seen} (from {start}), bound {bound}, "
        f"and the slow client held ready low until {release}")
    await env.final_check()
