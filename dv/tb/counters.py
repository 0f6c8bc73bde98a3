"""Event counters over APB, checked against the model's ranges."""

import sb_coverage as coverage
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


def internal_traffic(env):
    """Doorbell hints taken and translations answered, which bound the prefetches and walk reads."""
    if env.xlate is None:
        return 0, 0
    return len(env.xlate.doorbell.accepted), len(env.xlate.port.completed)


async def check_counters(env, caches=None):
    """Read every counter of every cache and compare it with the model, on an idle block."""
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
        for counter, (low, high) in events.ranges(hints, translations, maintained).items():
            if counter in COUNTERS:
                coverage.counter_event(counter, low == high)
    for problem in problems:
        env.fail(problem)
    if problems:
        raise AssertionError(problems[0])
    return problems
