"""Stimulus and checks shared by the ECC, error-record and counter tests."""

from dataclasses import dataclass

from cocotb.triggers import FallingEdge

import sb_coverage as coverage
from counters import check_counters
from ecc_inject import Injector
from scenarios import bring_up
from sb_types import CONFIGS

ERR_FILL_SLVERR = 0
ERR_WB_SLVERR = 2
ERR_ECC_SINGLE = 4
ERR_ECC_DOUBLE = 5


@dataclass
class Record:
    valid: int
    overflow: int
    kind: int
    cache: int
    index: int

    def describe(self):
        return (f"record valid {self.valid} overflow {self.overflow} kind {self.kind} cache {self.cache} "
                f"index {self.index:#x}")


async def ecc_bring_up(dut, name, seed, interval=0, **options):
    """The usual bring-up, the scrubber set to interval and an injector on the RAM models."""
    options.setdefault("watchdog", 3000)
    env = await bring_up(dut, name, seed=seed, **options)
    await set_scrub_interval(env, interval)
    return env, Injector(env)


def scrub_interval_address(env):
    # SCRUB_INTERVAL is the first word of the ECC range
    defines = env.registers.defines
    return defines.get("SB_SCRUB_INTERVAL", defines["SB_ECC_FIRST"])


async def set_scrub_interval(env, cycles):
    await env.registers.write_at(scrub_interval_address(env), cycles)


async def scrub_interval(env):
    return await env.registers.read_at(scrub_interval_address(env))


async def read_record(env):
    regs = env.registers
    word = await regs.read("SB_ERR_RECORD")
    index = await regs.read("SB_ERR_INDEX")
    return Record(word & 1, (word >> 1) & 1, (word >> regs.address("SB_ERR_RECORD_KIND_SHIFT")) & 7,
                  (word >> regs.address("SB_ERR_RECORD_CACHE_SHIFT")) & 7, index)


async def clear_errors(env):
    await env.registers.write("SB_ERR_RECORD", env.registers.address("SB_ERR_RECORD_VALID"))
    await env.registers.write("SB_IRQ_STATUS", 0xF)


async def expect_record(env, cache, kind, index, overflow=None, what=""):
    record = await read_record(env)
    wanted = Record(1, record.overflow if overflow is None else overflow, kind, CONFIGS[cache].ctx, index)
    assert record == wanted, f"{what}: {record.describe()}, expected {wanted.describe()}"
    coverage.error_record_event(kind, record.overflow)
    return record


async def wait_record(env, limit, poll=16):
    """Poll ERR_RECORD until it is valid, and return the cycle it was first seen valid."""
    start = env.cycle
    while True:
        record = await read_record(env)
        if record.valid or env.cycle - start > limit:
            env.last_progress = env.cycle
            return env.cycle if record.valid else None
        await env.cycles(poll)


async def idle(env, cycles):
    """Wait with nothing to do. Register accesses are no progress, so the watchdog restarts afterwards."""
    await env.cycles(cycles)
    env.last_progress = env.cycle


async def at_falling_edge(env):
    """Stored bits are flipped between edges, so that no RAM write of the same edge is lost."""
    await FallingEdge(env.dut.clk_i)


def line_index(cache, set_index, tag):
    cfg = CONFIGS[cache]
    return cfg.line_from(set_index, tag) << cfg.offset_bits


async def settle_and_check(env, caches=None):
    """Final read-back and eviction, then every counter against the model."""
    await env.final_check()
    await check_counters(env, caches)
