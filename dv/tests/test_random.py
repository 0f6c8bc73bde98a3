"""Random mixes on fixed seeds over all five caches."""

import random
from collections import Counter

import cocotb

from scenarios import bring_up, conflict_lines, random_traffic
from sb_types import AXI_DECERR, AXI_SLVERR, CONFIGS, NUM_CLIENTS
from xlate_model import XL_HOST_ERR, XL_STATUS_NAMES
from xlate_scenarios import Region, random_translations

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
async def test_random_mix_errors(dut):
    """The mix with SLVERR and DECERR on some fills and SLVERR on some write-backs."""
    await random_mix(dut, "test_random_mix_errors", 303, 200, errors=True)


async def translation_mix(dut, name, seed, count, errors=False):
    env = await bring_up(dut, name, seed=seed, watchdog=3000)
    xl = env.translation()
    rng = random.Random(seed)
    env.host.set_backpressure(0.2)
    if errors:
        # A quarter of the fills of the regions' MPT and MTT lines fail, so walks see every read fail
        def walked(burst):
            for cache, first, last in (("mpt", 300, 320), ("mtt", 640, 740)):
                line = env.model[cache].line_of_address(burst.address)
                if burst.axi_id >> 7 == CONFIGS[cache].ctx and line is not None and first <= line < last:
                    return True
            return False

        env.core.inject("read", AXI_SLVERR, lambda burst: walked(burst) and rng.random() < 0.15, count=1000)
        env.core.inject("read", AXI_DECERR, lambda burst: walked(burst) and rng.random() < 0.1, count=1000)
    env.set_all_response_ready(0.7)
    for client in range(NUM_CLIENTS):
        xl.set_response_ready(client, 0.6)

    # Regions of every level, their entries also rewritten by clients with the same or moved layouts
    regions = [Region(env, 300 + 3 * number, number % 3, mtt_index=(640 + 16 * number) << 3, pages=24,
                      frames=[rng.getrandbits(36) for _ in range(24)]) for number in range(6)]
    for cache in CACHES:
        lines = conflict_lines(cache, 6, 7, first_set=rng.randrange(8)) + [CONFIGS[cache].line_from(90, 1)]
        random_traffic(env, cache, rng, count, lines, write_ratio=0.45, gap=(0, 4))
    start = env.cycle + 2
    for number in range(count // 5):
        region = rng.choice(regions)
        when = start + rng.randrange(4 * count)
        if rng.random() < 0.5:
            env.write("mpt", rng.randrange(NUM_CLIENTS), region.mpt_index, region.entry ^ rng.choice([0, 0, 1 << 200]),
                      not_before=when)
        elif region.levels:
            page = rng.randrange(24)
            index = region.mtt_index + (page if region.levels == 1 else page >> 3)
            env.write("mtt", rng.randrange(NUM_CLIENTS), index, rng.getrandbits(64) | 1, mask=rng.getrandbits(8),
                      not_before=when)
    wild = [(line << 8) | rng.getrandbits(8) for line in conflict_lines("mpt", 2, 3)]
    walks = random_translations(env, rng, regions, 3 * count, gap=(0, 4), start=start, wild_keys=wild)
    await env.final_check()
    statuses = Counter(XL_STATUS_NAMES[p.status] for p in walks)
    dut._log.info(f"translation statuses: {dict(statuses)}, {xl.model.ambiguous} with more than one allowed outcome")
    assert statuses["OK"] > len(walks) // 4, f"too few translations succeeded to exercise the walk: {dict(statuses)}"
    return env


@cocotb.test()
async def test_random_mix_translation(dut):
    """The mix with translations and doorbell hints, while clients write the walked MPT and MTT entries."""
    await translation_mix(dut, "test_random_mix_translation", 404, 200)


@cocotb.test()
async def test_random_mix_translation_errors(dut):
    """The translation mix on another seed with SLVERR and DECERR on some MPT and MTT fills."""
    env = await translation_mix(dut, "test_random_mix_translation_errors", 505, 200, errors=True)
    failed = [p for p in env.xlate.port.completed if p.status == XL_HOST_ERR]
    assert failed, "no translation ended with XL_HOST_ERR"
