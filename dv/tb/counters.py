"""Event counters over APB, checked against the model's ranges."""

import sb_coverage as coverage
from registers import func_hit_address
from sb_model import COUNTERS
from sb_types import CONFIGS

COUNTER_STRIDE = 0x20


def counter_address(env, cache, counter):
    first = env.registers.address("SB_COUNTERS_FIRST")
    return first + CONFIGS[cache].ctx * COUNTER_STRIDE + 4 * COUNTERS.index(counter)


async def read_counters(env, cache):
    return {counter: await env.registers.read_at(counter_address(env, cache, counter)) for counter in COUNTERS}


async def write_counter(env, cache, counter, value):
    await env.registers.write_at(counter_address(env, cache, counter), value)


async def read_func_hits(env, cache):
    return await env.registers.func_hits(cache)


async def write_func_hit(env, cache, func, value):
    await env.registers.write_at(func_hit_address(cache, func), value)


def walks_by_function(env):
    """Translations answered, by function, which bound the walk reads each function made."""
    walks = {}
    if env.xlate is not None:
        for pending in env.xlate.port.completed:
            walks[pending.request.func] = walks.get(pending.request.func, 0) + 1
    return walks


def internal_traffic(env):
    """Doorbell hints taken and translations answered, which bound the prefetches and walk reads."""
    if env.xlate is None:
        return 0, 0
    return len(env.xlate.doorbell.accepted), len(env.xlate.port.completed)


async def check_counters(env, caches=None):
    """Read every counter of every cache, the per-function hit counters included, and compare them with the model.

    The block must be idle.
    """
    caches = caches or list(CONFIGS)
    hints, translations = internal_traffic(env)
    for cache in caches:
        ranges = env.model[cache].events.ranges(hints, translations, bool(getattr(env.model[cache], "commands", None)))
        env.dut._log.info(f"{cache} counter ranges from the model: " +
                          ", ".join(f"{name} {low}..{high}" for name, (low, high) in ranges.items()))
    problems = []
    for cache in caches:
        read = await read_counters(env, cache)
        env.dut._log.info(f"{cache} counters: " + ", ".join(f"{name} {read[name]}" for name in COUNTERS))
        events = env.model[cache].events
        maintained = bool(getattr(env.model[cache], "commands", None))
        problems += events.compare(read, hints, translations, maintained)
        problems += events.compare_func_hits(await read_func_hits(env, cache), read["hit"], walks_by_function(env))
        for counter, (low, high) in events.ranges(hints, translations, maintained).items():
            if counter in COUNTERS:
                coverage.counter_event(counter, low == high)
    for problem in problems:
        env.fail(problem)
    if problems:
        raise AssertionError(problems[0])
    return problems
