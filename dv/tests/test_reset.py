"""Reset in mid-traffic and requests in the first cycle out of reset."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from scenarios import bring_up, conflict_lines, random_traffic
from sb_types import CONFIGS, NUM_CLIENTS, ST_RANGE_ERR

CACHES = list(CONFIGS)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with fills and write-backs outstanding: nothing old is answered, and traffic runs again after."""
    env = await bring_up(dut, "test_reset_mid_traffic", seed=51, watchdog=3000)
    rng = random.Random(51)
    env.host.set_backpressure(0.1)
    for cache in CACHES:
        random_traffic(env, cache, rng, 150, conflict_lines(cache, 4, 8), write_ratio=0.6, gap=(0, 2))
    await env.wait_for(lambda: env.axi.reads_by_id and env.axi.writes_by_id, 4000,
                       "fills and write-backs outstanding together")
    reads, writes = len(env.axi.reads_by_id), len(env.axi.writes_by_id)
    dut._log.info(f"reset with {reads} reads and {writes} write-backs outstanding")
    await env.reset(cycles=6)

    # The tables are back to size zero
    probes = [env.read(cache, 0, 1, expect_fixed=True) for cache in CACHES]
    await env.wait_done(probes, 100)
    assert all(p.status == ST_RANGE_ERR for p in probes)

    await env.configure()
    for cache in CACHES:
        random_traffic(env, cache, rng, 100, conflict_lines(cache, 4, 8), write_ratio=0.5, gap=(0, 3))
    await env.final_check()


@cocotb.test()
async def test_request_in_first_cycle(dut):
    """Requests held valid through reset are granted in cycle r and answered ST_RANGE_ERR at r+5."""
    env = await bring_up(dut, "test_request_in_first_cycle", seed=52, watchdog=2000)
    rng = random.Random(52)
    for cache in CACHES:
        random_traffic(env, cache, rng, 40, conflict_lines(cache, 2, 6), gap=(0, 1))
    await env.cycles(150)

    # Queue one request per cache and an APB read while the block is in reset
    reset = cocotb.start_soon(env.reset(cycles=5))
    await FallingEdge(dut.clk_i)
    probes = [env.read(cache, 0, 3, expect_fixed=True) for cache in CACHES]
    table_size = cocotb.start_soon(env.registers.table_size("qpc"))
    await reset
    await env.wait_done(probes, 100)
    for probe in probes:
        assert probe.grant == env.ready_from, (
            f"{probe.cache}: granted in cycle {probe.grant}, the first cycle out of reset is {env.ready_from}")
        assert probe.status == ST_RANGE_ERR
    assert await table_size == 0
    await env.configure()
    for cache in CACHES:
        random_traffic(env, cache, rng, 40, conflict_lines(cache, 2, 6), gap=(0, 1))
    await env.final_check()
