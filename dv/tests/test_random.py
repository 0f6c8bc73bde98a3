"""Random mixes on fixed seeds over all five caches."""

import random

import cocotb
import xlate_scenarios

from scenarios import bring_up, conflict_lines, random_traffic
from sb_types import AXI_DECERR, AXI_SLVERR, CONFIGS

CACHES = list(CONFIGS)


async def random_mix(dut, name, seed, count, errors=False):
    env = await bring_up(dut, name, seed=seed, watchdog=3000)
    rng = random.Random(seed)
    env.host.set_backpressure(0.2)
    env.set_all_response_ready(0.7)
    if errors:
        # About one fill in thirty and one write-back in fifty fail
        env.core.inject("read", AXI_SLVERR, lambda burst: rng.random() < 0.02, count=1000)
        env.core.inject("read", AXI_DECERR, lambda burst: rng.random() < 0.015, count=1000)
        env.core.inject("write", AXI_SLVERR, lambda burst: rng.random() < 0.02, count=1000)
    for cache in CACHES:
        lines = conflict_lines(cache, 6, 7, first_set=rng.randrange(8)) + [CONFIGS[cache].line_from(90, 1)]
        random_traffic(env, cache, rng, count, lines, write_ratio=0.45, gap=(0, 4))
    await env.final_check()
    return env


@cocotb.test()
async def test_random_mix_seed1(dut):
    """Reads and writes from six clients per cache over a few crowded sets, with backpressure everywhere."""
    await random_mix(dut, "test_random_mix_seed1", 101, 250)


@cocotb.test()
async def test_random_mix_seed2(dut):
    """The same mix on another seed."""
    await random_mix(dut, "test_random_mix_seed2", 202, 250)


@cocotb.test()
async def test_random_mix_translation(dut):
    """The mix with translations and doorbell hints, while clients write the walked MPT and MTT entries."""
    await xlate_scenarios.translation_mix(dut, "test_random_mix_translation", 404, 200)


@cocotb.test()
async def test_random_mix_translation_errors(dut):
    """The translation mix on another seed with SLVERR and DECERR on some MPT and MTT fills."""
    env = await xlate_scenarios.translation_mix(dut, "test_random_mix_translation_errors", 505, 200, errors=True)
    failed = [p for p in env.xlate.port.completed if p.status == xlate_scenarios.XL_HOST_ERR]
    assert failed, "no translation ended with XL_HOST_ERR"


@cocotb.test()
async def test_random_mix_errors(dut):
    """The mix with SLVERR and DECERR on some fills and SLVERR on some write-backs."""
    await random_mix(dut, "test_random_mix_errors", 303, 200, errors=True)
