"""Four-state start: outputs known from the first cycle out of reset, through traffic, errors and resets."""

import random

import cocotb

from env import Env
from registers import WAY_MASK_RESET, register_list, way_mask_address
from scenarios import conflict_lines, random_traffic
from sb_types import AXI_DECERR, AXI_SLVERR, CONFIGS, NUM_FUNCTIONS

CACHES = list(CONFIGS)


@cocotb.test()
async def test_outputs_known_after_reset(dut):
    """From cycle r on, every control output is 0 or 1, and every payload is while its valid is high."""
    env = Env(dut, seed=81, watchdog=3000, name="test_outputs_known_after_reset", check_known=True)
    rng = random.Random(81)
    await env.start()
    await env.cycles(30)

    # Registers straight out of reset
    for name, address, reset, _ in register_list(env.registers, CACHES):
        seen = await env.registers.read_at(address)
        assert seen == reset, f"{name} reads {seen:#x} out of reset, reset value {reset:#x}"
    for func in range(NUM_FUNCTIONS):
        seen = await env.registers.read_at(way_mask_address(func))
        assert seen == WAY_MASK_RESET, f"WAY_MASK of function {func} reads {seen:#x} out of reset"
    for cache in CACHES:
        seen = await env.registers.func_hits(cache)
        assert not any(seen), f"{cache} per-function hit counters out of reset: {seen}"

    for round_number in range(2):
        await env.configure()
        await env.registers.write("SB_IRQ_ENABLE", env.registers.address("SB_CLASS_ALL"))
        env.host.set_backpressure(0.2)
        env.set_all_response_ready(0.8)
        env.core.inject("read", AXI_SLVERR, lambda burst: rng.random() < 0.03, count=20)
        env.core.inject("read", AXI_DECERR, lambda burst: rng.random() < 0.02, count=20)
        env.core.inject("write", AXI_SLVERR, lambda burst: rng.random() < 0.03, count=20)
        for cache in CACHES:
            random_traffic(env, cache, rng, 80, conflict_lines(cache, 3, 6, first_set=4 * round_number),
                           write_ratio=0.5, gap=(0, 3))
        if round_number == 0:
            await env.wait_for(lambda: env.axi.reads_by_id and env.axi.writes_by_id, 4000,
                               "fills and write-backs in flight together")
            await env.reset(cycles=5)
            await env.cycles(30)
    await env.final_check()
    record = await env.registers.read("SB_ERR_RECORD")
    status = await env.registers.read("SB_IRQ_STATUS")
    dut._log.info(f"ERR_RECORD {record:#x}, IRQ_STATUS {status:#x}, irq_o {dut.irq_o.value}")
