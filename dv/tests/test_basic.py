"""Client reads and writes on all five caches: hits, misses, merges, chains and evictions."""

import cocotb

from env import Env
from sb_types import CONFIGS, NUM_CLIENTS, OP_READ, OP_READ_LOCK, OP_WRITE, OP_WRITE_UNLOCK, ST_OK

CACHES = list(CONFIGS)


@cocotb.test()
async def test_unconfigured_range_error(dut):
    """Every request before the tables are configured is answered ST_RANGE_ERR at t+5."""
    env = Env(dut, seed=11, watchdog=200, name="test_unconfigured_range_error")
    await env.start()
    pendings = []
    for cache in CACHES:
        for client in range(NUM_CLIENTS):
            pendings.append(env.read(cache, client, client * 3, expect_fixed=True))
            pendings.append(env.write(cache, client, client * 5 + 1, 0x55, expect_fixed=True))
    await env.wait_done(pendings, 200)
    await env.final_check(evict=False)
