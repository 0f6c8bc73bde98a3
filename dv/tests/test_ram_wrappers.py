"""Word addresses, macro rows and columns of every array, seen at the ports of sb_top."""

import random
from collections import Counter

import cocotb

from scenarios import bring_up, full_mask, hold_fills, random_entry, random_mask, release_fills
from sb_types import CONFIGS, NUM_CLIENTS, PID_WIDTH

CACHES = list(CONFIGS)
HOST_LATENCY = (20, 60)
ID_LOW_MASK = (1 << PID_WIDTH) - 1
RSP_FIFO_DEPTH = 4
DWQ_ENTRIES = 24

# Tables of 2**24 entries, 1 TB apart, so that every tag bit can be used
WIDE_TABLE = 1 << 24
WIDE_BASES = {name: (cfg.ctx + 1) << 40 for name, cfg in CONFIGS.items()}

# The shallowest macro that an array is tiled on has 32 words, so a set at
# every multiple of 32 reaches every macro row of the tag RAMs and data banks
SHALLOWEST_MACRO = 32


def probe_sets(cache):
    """Sets 0 and all-ones, each with every single bit flipped, and the first set of every macro row."""
    sets = CONFIGS[cache].sets
    top = sets - 1
    picked = {0, top}
    for bit in range(top.bit_length()):
        picked |= {1 << bit, top ^ (1 << bit)}
    picked |= set(range(0, sets, SHALLOWEST_MACRO))
    return sorted(picked)


def pick_lines(rng, cache, sets, per_set, taken):
    """per_set lines of random tags in each set, none of them next to a line already taken.

    With no two lines consecutive the MTT next-line prefetcher never fetches
    into a probed set. The top 16 tags are left for the spare lines of the
    final check.
    """
    cfg = CONFIGS[cache]
    tags = (WIDE_TABLE >> cfg.offset_bits) // cfg.sets - 16
    chosen = {}
    for set_index in sets:
        chosen[set_index] = []
        while len(chosen[set_index]) < per_set:
            line = cfg.line_from(set_index, rng.randrange(tags))
            if not {line - 1, line, line + 1} & taken:
                taken.add(line)
                chosen[set_index].append(line)
    return chosen


def index_of_line(cache, line, entry=0):
    return (line << CONFIGS[cache].offset_bits) | entry


def reads_in_flight(env, cache):
    return [read for read in env.axi.reads_by_id.values() if read.cache == cache]


def writebacks(env, cache):
    return [write for write in env.writeback_log if write.cache == cache]


def write_queue(env, cache):
    return getattr(env.dut, f"u_{cache}").u_cache.u_dwq


async def write_queue_empty(env, cache, limit=400):
    # The read-back must find every line in its bank, not in the queue
    valid = write_queue(env, cache).valid_q
    await env.wait_for(lambda: int(valid.value) == 0, limit, f"the {cache} write queue to drain")


async def no_errors_recorded(env):
    # Nothing is injected, so a corrected ECC error means a stored bit came back wrong
    status = await env.registers.read("SB_IRQ_STATUS")
    record = await env.registers.read("SB_ERR_RECORD")
    assert status == 0 and record & 1 == 0, f"IRQ_STATUS {status:#x}, ERR_RECORD {record:#x} after error-free traffic"


def set_ready(env, cache, probability):
    for client in range(NUM_CLIENTS):
        env.set_response_ready(cache, client, probability)


# Tag RAM and data banks

async def sweep_sets(dut, cache, seed):
    env = await bring_up(dut, f"test_{cache}_sets", seed=seed, watchdog=1000, bases=WIDE_BASES,
                         sizes={name: WIDE_TABLE for name in CACHES},
                         read_latency=HOST_LATENCY, write_latency=HOST_LATENCY)
    rng = random.Random(seed)
    cfg = CONFIGS[cache]
    sets = probe_sets(cache)
    taken = set()
    filled = pick_lines(rng, cache, sets, cfg.ways, taken)
    evicting = pick_lines(rng, cache, sets, cfg.ways, taken)
    lines = [line for set_index in sets for line in filled[set_index]]

    # Four dirty ways in every probed set
    start = env.cycle + 4
    writes = []
    for number, line in enumerate(lines):
        index = index_of_line(cache, line, rng.randrange(cfg.entries_per_line))
        writes.append(env.write(cache, number % NUM_CLIENTS, index, random_entry(rng, cache), full_mask(cache),
                                not_before=start + number))
    await env.wait_done(writes, 4000, f"the {cache} write misses")
    evicted = writebacks(env, cache)
    assert not evicted, f"{cache}: line {evicted[0].line:#x} was evicted while four lines went into its set"
    await write_queue_empty(env, cache)

    # Every entry of every line back from the arrays, in an order that hops between macro rows
    entries = [(line, entry) for line in lines for entry in range(cfg.entries_per_line)]
    rng.shuffle(entries)
    reads = [env.read(cache, number % NUM_CLIENTS, index_of_line(cache, line, entry), expect_fixed=True)
             for number, (line, entry) in enumerate(entries)]
    await env.wait_done(reads, len(reads) + 1000, f"the {cache} read-back")
    slow = [p for p in reads if p.latency != 5]
    assert not slow, f"{cache}: read of index {slow[0].index:#x} answered after {slow[0].latency} cycles, not as a hit"

    # Evictions in batches that fit the write-back slots, so that the four
    # misses of a set are pending together and take all four ways
    per_batch = cfg.wb_slots // cfg.ways
    for first in range(0, len(sets), per_batch):
        batch = [line for set_index in sets[first:first + per_batch] for line in evicting[set_index]]
        misses = [env.read(cache, number % NUM_CLIENTS, index_of_line(cache, line))
                  for number, line in enumerate(batch)]
        await env.wait_done(misses, 2000, f"the {cache} evicting misses")
        await env.drain(2000)
    written = Counter(write.line for write in writebacks(env, cache))
    wrong = [line for line in lines if written[line] != 1]
    assert not wrong and len(written) == len(lines), \
        (f"{cache}: {len(wrong)} of {len(lines)} dirty lines not written back exactly once (line {wrong[0]:#x} "
         f"{written[wrong[0]]} times)" if wrong else f"{cache}: write-backs of lines never written")
    dut._log.info(f"{cache}: {len(sets)} sets, {len(lines)} lines written, read back and written back")
    await env.final_check()
    await no_errors_recorded(env)


@cocotb.test()
async def test_qpc_sets(dut):
    """QPC tag RAM and data banks: four dirty ways in sets 0, 511, each with one bit flipped, and every 32nd set."""
    await sweep_sets(dut, "qpc", 901)


@cocotb.test()
async def test_cqc_sets(dut):
    """CQC tag RAM and data banks: four dirty ways in sets 0, 255, each with one bit flipped, and every 32nd set."""
    await sweep_sets(dut, "cqc", 902)


@cocotb.test()
async def test_srqc_sets(dut):
    """SRQC tag RAM and data banks: four dirty ways in sets 0, 127, each with one bit flipped, and every 32nd set."""
    await sweep_sets(dut, "srqc", 903)


@cocotb.test()
async def test_mpt_sets(dut):
    """MPT tag RAM and data banks: four dirty ways in sets 0, 511, each with one bit flipped, and every 32nd set."""
    await sweep_sets(dut, "mpt", 904)


@cocotb.test()
async def test_mtt_sets(dut):
    """MTT tag RAM and data banks: four dirty ways in sets 0, 1023, each with one bit flipped, and every 32nd set."""
    await sweep_sets(dut, "mtt", 905)


# PID-indexed and slot-indexed RAMs

async def crowd_pids(dut, cache, seed):
    env = await bring_up(dut, f"test_{cache}_pids_and_slots", seed=seed, watchdog=1000,
                         read_latency=HOST_LATENCY, write_latency=HOST_LATENCY)
    rng = random.Random(seed)
    cfg = CONFIGS[cache]

    # Even sets only, so that no two lines are consecutive (the MTT prefetcher)
    groups = cfg.pids // cfg.ways
    held_sets = [2 * group for group in range(groups)]
    held = [cfg.line_from(set_index, tag) for set_index in held_sets for tag in range(1, 5)]
    claim_count = cfg.retry_depth - 6
    claimed = [cfg.line_from(2 * (groups + number), 1) for number in range(claim_count)]
    hot = [cfg.line_from(2 * (groups + claim_count + client), 1) for client in range(NUM_CLIENTS)]

    # Client c first takes c hits, which moves its FIFO ring on by c slots, so the heads sit in different slots
    await env.warm(cache, [index_of_line(cache, line) for line in hot])
    turns = [env.read(cache, client, index_of_line(cache, hot[client]))
             for client in range(NUM_CLIENTS) for _ in range(client % RSP_FIFO_DEPTH)]
    await env.wait_done(turns, 200, f"the {cache} hits that turn the FIFOs")

    # Every PID on a held fill, each with its own write
    set_ready(env, cache, 0.0)
    hold_fills(env, cache, held)
    start = env.cycle + 4
    misses = []
    for number, line in enumerate(held):
        index = index_of_line(cache, line, rng.randrange(cfg.entries_per_line))
        misses.append(env.write(cache, number % NUM_CLIENTS, index, random_entry(rng, cache),
                                random_mask(rng, cache, 0), not_before=start + number))
    await env.wait_for(lambda: len(reads_in_flight(env, cache)) == cfg.pids, 600,
                       f"a host read on every {cache} PID")
    pids = {read.axi_id & ID_LOW_MASK for read in reads_in_flight(env, cache)}
    assert pids == set(range(cfg.pids)), f"{cache}: held reads carry PIDs {sorted(pids)}"

    # Claimed misses wait in the retry queue with their data
    start = env.cycle + 2
    claims = []
    for number, line in enumerate(claimed):
        index = index_of_line(cache, line, rng.randrange(cfg.entries_per_line))
        claims.append(env.write(cache, number % NUM_CLIENTS, index, random_entry(rng, cache),
                                random_mask(rng, cache, 0), not_before=start + number))
    await env.wait_for(lambda: all(p.grant is not None for p in claims), 400, f"the {cache} claimed misses")

    # Four hits a client fill the response FIFOs, so every released response waits in the line RAM
    hits = [env.write(cache, client, index_of_line(cache, hot[client], rng.randrange(cfg.entries_per_line)),
                      random_entry(rng, cache), full_mask(cache))
            for client in range(NUM_CLIENTS) for _ in range(RSP_FIFO_DEPTH)]
    await env.wait_for(lambda: all(p.grant is not None for p in hits), 400, f"the {cache} hits")
    await env.cycles(10)
    assert len(reads_in_flight(env, cache)) == cfg.pids, f"{cache}: a claimed miss found a PID"

    release_fills(env, cache, held, env.cycle + 1)
    await env.wait_for(lambda: not reads_in_flight(env, cache), 2000, f"the {cache} held fills")
    await env.cycles(cfg.pids + 40)

    # Ready at 30% keeps responses of the release engine and of the line RAM in the FIFOs together
    set_ready(env, cache, 0.3)
    await env.wait_done(hits + misses + claims, 6000, f"the {cache} misses, claims and hits")
    set_ready(env, cache, 1.0)
    await env.drain(2000)

    # Dirty victims fill every write-back slot while AW and W are stalled
    env.host.aw.pause = True
    env.host.w.pause = True
    start = env.cycle + 4
    evictions = []
    for number, (set_index, tag) in enumerate((s, t) for s in held_sets for t in (5, 6)):
        index = env.index_of(cache, set_index, tag, rng.randrange(cfg.entries_per_line))
        evictions.append(env.write(cache, number % NUM_CLIENTS, index, random_entry(rng, cache),
                                   random_mask(rng, cache, 0), not_before=start + number))
    await env.wait_done(evictions, 2000, f"the {cache} evicting misses")
    assert not writebacks(env, cache), f"{cache}: a write-back finished while AW and W were stalled"

    # Victims read back from the write-back buffer, the rest of the sets from the banks
    reads = [env.read(cache, number % NUM_CLIENTS, index_of_line(cache, line, entry), expect_fixed=True)
             for number, line in enumerate(held) for entry in range(cfg.entries_per_line)]
    await env.wait_done(reads, len(reads) + 500, f"the {cache} reads of the victims")
    env.host.aw.pause = False
    env.host.w.pause = False
    await env.wait_for(lambda: len(writebacks(env, cache)) >= cfg.wb_slots, 1000, f"the {cache} write-backs")
    await env.drain(2000)

    victims = writebacks(env, cache)
    slots = {write.axi_id & ID_LOW_MASK for write in victims}
    assert len(victims) == cfg.wb_slots and slots == set(range(cfg.wb_slots)), \
        f"{cache}: {len(victims)} write-backs on slots {sorted(slots)}, expected one on each of {cfg.wb_slots}"
    assert {write.line for write in victims} <= set(held), f"{cache}: a write-back of a line not written"
    dut._log.info(f"{cache}: {cfg.pids} PIDs held at once, {claim_count} claimed misses queued, "
                  f"{cfg.wb_slots} write-back slots filled at once")
    await env.final_check()
    await no_errors_recorded(env)


@cocotb.test()
async def test_qpc_pids_and_slots(dut):
    """QPC line, payload, retry, write-back and response RAMs: all 64 PIDs and 32 slots in use at once."""
    await crowd_pids(dut, "qpc", 911)


@cocotb.test()
async def test_cqc_pids_and_slots(dut):
    """CQC line, payload, retry, write-back and response RAMs: all 32 PIDs and 16 slots in use at once."""
    await crowd_pids(dut, "cqc", 912)


@cocotb.test()
async def test_srqc_pids_and_slots(dut):
    """SRQC line, payload, retry, write-back and response RAMs: all 32 PIDs and 16 slots in use at once."""
    await crowd_pids(dut, "srqc", 913)


@cocotb.test()
async def test_mpt_pids_and_slots(dut):
    """MPT line, payload, retry, write-back and response RAMs: all 64 PIDs and 32 slots in use at once."""
    await crowd_pids(dut, "mpt", 914)


@cocotb.test()
async def test_mtt_pids_and_slots(dut):
    """MTT line, payload, retry, write-back and response RAMs: all 128 PIDs and 64 slots in use at once."""
    await crowd_pids(dut, "mtt", 915)


# Data write queue

class QueueWatch:
    """Largest number of valid write queue entries seen at once, and the highest entry number."""

    def __init__(self, env, cache):
        self.env = env
        self.valid = write_queue(env, cache).valid_q
        self.peak = 0
        self.highest = -1
        self.running = True

    async def run(self):
        while self.running:
            await self.env.rising
            bits = int(self.valid.value)
            self.peak = max(self.peak, bin(bits).count("1"))
            self.highest = max(self.highest, bits.bit_length() - 1)


async def crowd_write_queue(env, cache, rng):
    cfg = CONFIGS[cache]

    # Way 0 of every fourth set sits in bank 0
    bank_sets = list(range(0, cfg.sets, 4))
    hot = [cfg.line_from(set_index, 1) for set_index in bank_sets[:4]]
    written = [cfg.line_from(set_index, 1) for set_index in bank_sets[4:4 + DWQ_ENTRIES]]
    await env.warm(cache, [index_of_line(cache, line) for line in hot + written])
    await write_queue_empty(env, cache)

    # Three clients read bank 0 in every cycle while the other three write to it, and read the lines back
    # from the queue
    watch = QueueWatch(env, cache)
    task = cocotb.start_soon(watch.run())
    start = env.cycle + 4
    span = 3 * DWQ_ENTRIES + 60
    readers = NUM_CLIENTS // 2
    stream = [env.read(cache, readers + number % readers, index_of_line(cache, hot[number % len(hot)]),
                       not_before=start + number) for number in range(span)]
    for number, line in enumerate(written):
        index = index_of_line(cache, line, rng.randrange(cfg.entries_per_line))
        stream.append(env.write(cache, number % readers, index, random_entry(rng, cache),
                                random_mask(rng, cache, 0), not_before=start + number // readers))
    for number, line in enumerate(written):
        index = index_of_line(cache, line, rng.randrange(cfg.entries_per_line))
        stream.append(env.read(cache, number % readers, index, not_before=start + DWQ_ENTRIES + number))
    await env.wait_done(stream, span + 2000, f"the {cache} stream on bank 0")
    await write_queue_empty(env, cache, 1000)
    watch.running = False
    task.cancel()

    # Every written line back from bank 0
    reads = [env.read(cache, number % NUM_CLIENTS, index_of_line(cache, line, entry), expect_fixed=True)
             for number, line in enumerate(written) for entry in range(cfg.entries_per_line)]
    await env.wait_done(reads, len(reads) + 500, f"the {cache} read-back")
    env.dut._log.info(f"{cache}: {watch.peak} write queue entries held at once, highest entry {watch.highest}")

    # More than 16 entries at once puts some above entry 15, whatever the order they are taken in
    assert watch.peak > 16, f"{cache}: the write queue held at most {watch.peak} entries at once"


@cocotb.test()
async def test_write_queue_entries(dut):
    """Writes to bank 0 queue behind reads of it on all five caches, over 16 entries at once, and read back right."""
    env = await bring_up(dut, "test_write_queue_entries", seed=921, watchdog=1000,
                         read_latency=HOST_LATENCY, write_latency=HOST_LATENCY)
    tasks = [cocotb.start_soon(crowd_write_queue(env, cache, random.Random(921 + number)))
             for number, cache in enumerate(CACHES)]
    for task in tasks:
        await task
    await env.final_check()
    await no_errors_recorded(env)
