"""Client reads and writes on all five caches: hits, misses, merges, chains and evictions."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from env import Env
from scenarios import bring_up, fill_set_dirty, full_mask, random_entry
from sb_types import (
    CONFIGS, NUM_CLIENTS, OP_FLUSH, OP_FORCE_UNLOCK, OP_INVALIDATE, OP_PREFETCH, OP_READ_LOCK,
    OP_WRITE_UNLOCK, OP_WRITEBACK, ST_OK, ST_RANGE_ERR, ST_UNSUPPORTED,
)

CACHES = list(CONFIGS)


def fills_of(env, cache, line):
    return [read for read in env.fill_log if read.cache == cache and read.line == line]


def writebacks_of(env, cache, line):
    return [write for write in env.writeback_log if write.cache == cache and write.line == line]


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
    assert all(p.status == ST_RANGE_ERR for p in pendings)
    await env.final_check(evict=False)


@cocotb.test()
async def test_early_status(dut):
    """Index at the table size and opcodes a port does not take are answered at t+5 and change nothing."""
    env = await bring_up(dut, "test_early_status", seed=12, watchdog=400)
    sizes = {name: env.model[name].table_size for name in CACHES}
    pendings = []
    unsupported = [OP_READ_LOCK, OP_WRITE_UNLOCK, OP_PREFETCH, OP_INVALIDATE, OP_WRITEBACK, OP_FLUSH,
                   OP_FORCE_UNLOCK, 9, 12, 15]
    for cache in CACHES:
        size = sizes[cache]
        for client in range(NUM_CLIENTS):
            pendings.append(env.read(cache, client, size + client, expect_fixed=True))
            pendings.append(env.write(cache, client, (1 << 24) - 1 - client, 0xAA, expect_fixed=True))
            op = unsupported[(client + CACHES.index(cache)) % len(unsupported)]
            if cache == "qpc" and op == OP_READ_LOCK:
                op = OP_WRITE_UNLOCK
            pendings.append(env.submit(cache, client, op, client, expect_fixed=True))
            pendings.append(env.submit(cache, client, unsupported[-1 - client], size + 7, expect_fixed=True))
    for client in range(NUM_CLIENTS):
        pendings.append(env.submit("qpc", client, OP_READ_LOCK if client % 2 else 0, client, lane="unlock",
                                   expect_fixed=True))
    await env.wait_done(pendings, 400)
    assert not env.fill_log and not env.writeback_log, "an early status reached the host port"
    await env.final_check(evict=False)


@cocotb.test()
async def test_hit_and_miss(dut):
    """Read and write misses fetch once, later reads and writes hit at t+5, on every cache."""
    env = await bring_up(dut, "test_hit_and_miss", seed=13, watchdog=2000)
    rng = random.Random(13)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        read_line, write_line = cfg.line_from(3, 1), cfg.line_from(4, 2)
        read_index = read_line << cfg.offset_bits | 5 % cfg.entries_per_line
        write_index = write_line << cfg.offset_bits | 2 % cfg.entries_per_line

        first = [env.read(cache, 0, read_index),
                 env.write(cache, 1, write_index, random_entry(rng, cache), full_mask(cache) >> 1)]
        await env.wait_done(first, 2000, f"{cache} misses")
        assert all(p.latency > 5 for p in first), f"{cache}: a first access was answered as a hit"

        hits = [env.read(cache, 2, read_index, expect_fixed=True),
                env.write(cache, 3, read_index, random_entry(rng, cache), full_mask(cache), expect_fixed=True),
                env.read(cache, 4, read_index, expect_fixed=True),
                env.read(cache, 5, write_index, expect_fixed=True),
                env.write(cache, 0, write_index, random_entry(rng, cache), 0b101, expect_fixed=True)]
        if cfg.entries_per_line > 1:
            hits.append(env.read(cache, 1, read_index ^ 1, expect_fixed=True))
        await env.wait_done(hits, 200, f"{cache} hits")
        assert len(fills_of(env, cache, read_line)) == 1 and len(fills_of(env, cache, write_line)) == 1
    await env.final_check()


@cocotb.test()
async def test_hit_under_miss(dut):
    """Hits to resident lines keep their five cycles while a miss waits for the host."""
    env = await bring_up(dut, "test_hit_under_miss", seed=14, watchdog=2000)
    env.core.set_fixed_latency(500)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        resident = [cfg.line_from(8 + n, 0) << cfg.offset_bits for n in range(4)]
        await env.warm(cache, resident, client=1)
        start = env.cycle + 4
        miss = env.read(cache, 0, cfg.line_from(40, 3) << cfg.offset_bits, not_before=start)
        hits = []
        for number in range(60):
            client = 1 + number % (NUM_CLIENTS - 1)
            hits.append(env.read(cache, client, resident[number % 4], not_before=start + 1 + number,
                                 expect_fixed=True))
        await env.wait_done(hits + [miss], 2000, f"{cache} hit under miss")
        assert max(p.rsp_cycle for p in hits) < miss.rsp_cycle, f"{cache}: the hits did not all pass the miss"
    await env.final_check()


@cocotb.test()
async def test_merge_into_pending_fill(dut):
    """Six clients miss on one line within a few cycles: one host read answers all of them."""
    env = await bring_up(dut, "test_merge_into_pending_fill", seed=15, watchdog=2000)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        line = cfg.line_from(17, 5)
        start = env.cycle + 4
        pendings = [env.read(cache, client, line << cfg.offset_bits | client % cfg.entries_per_line,
                             not_before=start + client) for client in range(NUM_CLIENTS)]
        await env.wait_done(pendings, 2000, f"{cache} merged misses")
        assert len(fills_of(env, cache, line)) == 1, f"{cache}: {len(fills_of(env, cache, line))} host reads"
    await env.final_check()


@cocotb.test()
async def test_write_chain_order(dut):
    """Writes and reads chained behind a fill are applied in grant order and the line is installed dirty."""
    env = await bring_up(dut, "test_write_chain_order", seed=16, watchdog=2000)
    rng = random.Random(16)
    env.core.set_fixed_latency(300)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        line = cfg.line_from(21, 3)
        index = line << cfg.offset_bits
        start = env.cycle + 4
        pendings = [env.read(cache, 0, index, not_before=start)]
        for number in range(10):
            client = 1 + number % (NUM_CLIENTS - 1)
            when = start + 2 + 2 * number
            if number % 3 == 2:
                pendings.append(env.read(cache, client, index, not_before=when))
            else:
                pendings.append(env.write(cache, client, index, random_entry(rng, cache),
                                          rng.getrandbits(cfg.entry_bytes), not_before=when))
        await env.wait_done(pendings, 2000, f"{cache} chain")
        assert len(fills_of(env, cache, line)) == 1
        assert all(p.latency > 5 for p in pendings), f"{cache}: a chained request was answered as a hit"
    await env.final_check()
    for cache in CACHES:
        line = CONFIGS[cache].line_from(21, 3)
        assert writebacks_of(env, cache, line), f"{cache}: the chained writes left the line clean"


@cocotb.test()
async def test_dirty_eviction(dut):
    """A fifth line in a full set evicts way 0 and writes its dirty data back, then refetches it."""
    env = await bring_up(dut, "test_dirty_eviction", seed=17, watchdog=2000)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        set_index = 30
        await fill_set_dirty(env, cache, set_index, [1, 2, 3, 4])
        victim = cfg.line_from(set_index, 1)
        miss = env.read(cache, 5, env.index_of(cache, set_index, 9))
        await env.wait_done([miss], 2000)
        await env.wait_for(lambda: writebacks_of(env, cache, victim), 1500,
                           f"{cache}: write-back of way 0 (line {victim:#x}), the victim the replacement rule picks")
        again = env.read(cache, 4, env.index_of(cache, set_index, 1))
        await env.wait_done([again], 2000)
        assert len(fills_of(env, cache, victim)) == 2
    await env.final_check()


@cocotb.test()
async def test_read_from_writeback_buffer(dut):
    """A read of a line whose write-back awaits B is answered from the buffer at t+5."""
    env = await bring_up(dut, "test_read_from_writeback_buffer", seed=18, watchdog=3000)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        set_index = 33
        await fill_set_dirty(env, cache, set_index, [1, 2, 3, 4])
        victim = cfg.line_from(set_index, 1)
        hold = env.core.hold_writes(env.line_matcher(cache, victim))
        miss = env.read(cache, 5, env.index_of(cache, set_index, 9))
        await env.wait_for(lambda: (cache, victim) in env.axi.writes_by_line, 1500,
                           f"{cache}: write-back of way 0 (line {victim:#x}) starting")
        await env.wait_for(lambda: all(len(w.data) == cfg.line_beats for w in env.axi.writes_by_id.values()),
                           200, "write data")
        reads = [env.read(cache, client, env.index_of(cache, set_index, 1, client % cfg.entries_per_line),
                          expect_fixed=True) for client in range(3)]
        await env.wait_done(reads, 100, f"{cache} reads from the write-back buffer")
        assert (cache, victim) in env.axi.writes_by_line, "the B came back early"
        env.core.release(hold)
        await env.wait_done([miss], 2000)
        await env.wait_for(lambda: (cache, victim) not in env.axi.writes_by_line, 1500, "the held B")
    await env.final_check()


def plru_victim(tree):
    if tree[0] == 0:
        return 0 if tree[1] == 0 else 1
    return 2 if tree[2] == 0 else 3


def plru_touch(tree, way):
    if way < 2:
        tree[0], tree[1] = 1, int(way == 0)
    else:
        tree[0], tree[2] = 0, int(way == 2)


@cocotb.test()
async def test_plru_victim_order(dut):
    """With every way dirty, the tree PLRU picks the victim after hits in a known order."""
    env = await bring_up(dut, "test_plru_victim_order", seed=19, watchdog=2000)
    rng = random.Random(19)
    env.core.set_fixed_latency(60)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        for set_index in (60, 61, 62):
            # Misses after reset take ways 0 to 3 in turn, each allocation a touch
            tags = [1, 2, 3, 4]
            await fill_set_dirty(env, cache, set_index, tags)
            ways = [cfg.line_from(set_index, tag) for tag in tags]
            tree = [0, 0, 0]
            for way in range(cfg.ways):
                plru_touch(tree, way)

            next_tag = 5
            for round_number in range(4):
                order = [rng.randrange(cfg.ways) for _ in range(rng.randint(1, 4))]
                for way in order:
                    hit = env.read(cache, rng.randrange(NUM_CLIENTS), ways[way] << cfg.offset_bits,
                                   expect_fixed=True)
                    await env.wait_done([hit], 100, f"{cache} hit on way {way}")
                    plru_touch(tree, way)

                victim = plru_victim(tree)
                before = {line: len(writebacks_of(env, cache, line)) for line in ways}
                miss = env.write(cache, rng.randrange(NUM_CLIENTS), env.index_of(cache, set_index, next_tag),
                                 random_entry(rng, cache), full_mask(cache))
                await env.wait_for(lambda: len(writebacks_of(env, cache, ways[victim])) > before[ways[victim]],
                                   1500, f"{cache} set {set_index}: write-back of way {victim} (line "
                                   f"{ways[victim]:#x}) after hits on ways {order}")
                await env.wait_done([miss], 1500)
                moved = [way for way, line in enumerate(ways)
                         if way != victim and len(writebacks_of(env, cache, line)) != before[line]]
                assert not moved, (f"{cache} set {set_index}: after hits on ways {order} way {victim} was "
                                   f"the victim, but ways {moved} were written back too")
                ways[victim] = cfg.line_from(set_index, next_tag)
                plru_touch(tree, victim)
                next_tag += 1

            # The three lines that stayed still hit
            stay = [env.read(cache, 0, line << cfg.offset_bits, expect_fixed=True) for line in ways]
            await env.wait_done(stay, 200, f"{cache} set {set_index}: reads of the resident lines")
    await env.final_check()


@cocotb.test()
async def test_lock_opcodes_unsupported(dut):
    """Lock opcodes on every port that does not take them are unsupported, in range or not.

    That is both lock opcodes on CQC, SRQC, MPT and MTT, and write-unlock on
    the QPC request ports, which take it only on the unlock lane.
    """
    env = await bring_up(dut, "test_lock_opcodes_unsupported", seed=20, watchdog=600)
    for cache in CACHES:
        cfg = CONFIGS[cache]
        resident = cfg.line_from(70, 1) << cfg.offset_bits
        await env.warm(cache, [resident])
        fresh = [cfg.line_from(71 + client, 2) << cfg.offset_bits for client in range(NUM_CLIENTS)]
        ops = (OP_WRITE_UNLOCK,) if cache == "qpc" else (OP_READ_LOCK, OP_WRITE_UNLOCK)
        pendings = []
        for client in range(NUM_CLIENTS):
            for op in ops:
                pendings.append(env.submit(cache, client, op, resident | client % cfg.entries_per_line,
                                           mask=full_mask(cache), data=client + 1, expect_fixed=True))
                pendings.append(env.submit(cache, client, op, fresh[client], mask=full_mask(cache),
                                           data=client + 1, expect_fixed=True))
        await env.wait_done(pendings, 400, f"{cache} lock opcodes")
        statuses = sorted({p.status for p in pendings})
        assert statuses == [ST_UNSUPPORTED], f"{cache}: lock opcodes answered {statuses}"
        touched = [read for read in env.fill_log if read.cache == cache
                   and read.line in {cfg.line_of(index) for index in fresh}]
        assert not touched, f"{cache}: a lock opcode fetched line {touched[0].line:#x}"
    await env.final_check()


class QueueCandidates:
    """Checks the QPC write queue's drain candidate in the cycle before each idle S3 it asked for or took.

    Ages are counted here from the queue's port events, as cycles since the
    entry's last write or read back. Only the RAM membership, the entry keys
    and the candidate read are taken from inside the queue.
    """

    SET_BITS = 9
    WAY_BITS = 2
    DEPTH = 24
    # Age at which the queue takes or asks for an idle cycle (Architecture, RAMs)
    AGED = 48

    def __init__(self, env):
        self.env = env
        self.queue = env.dut.u_qpc.u_cache.u_dwq
        self.rams = self.queue.g_rams
        self.ages = {}
        self.requests = []
        self.pending = None
        self.checked = 0
        self.contested = 0
        self.failures = []

    @staticmethod
    def field(word, index, width):
        return (word >> (index * width)) & ((1 << width) - 1)

    def value(self, handle):
        return int(handle.value)

    async def run(self):
        clock = self.env.dut.clk_i
        while True:
            await FallingEdge(clock)
            await ReadOnly()
            self.sample()

    def entries(self):
        valid = self.value(self.queue.valid_q)
        sets = self.value(self.queue.set_q)
        ways = self.value(self.queue.way_q)
        second = self.value(self.rams.in_second_q)
        staged = self.value(self.rams.stage_valid_q)
        staged_index = self.value(self.rams.stage_index_q)
        found = {}
        for entry in range(self.DEPTH):
            if not (valid >> entry) & 1 or (staged and staged_index == entry):
                continue
            key = (self.field(sets, entry, self.SET_BITS), self.field(ways, entry, self.WAY_BITS))
            found[entry] = (key, (second >> entry) & 1)
        return found

    def sample(self):
        queue = self.queue
        cycle = self.env.cycle

        # Candidate read in the cycle before, against the ages seen then
        if self.pending is not None:
            held, expect = self.pending
            self.pending = None
            cand_valid = self.value(self.rams.cand_valid_q)
            cand_onehot = self.value(self.rams.cand_onehot_q)
            for ram in expect:
                bits = self.field(cand_onehot, ram, self.DEPTH)
                entry = bits.bit_length() - 1 if bits and not bits & (bits - 1) else None
                age = held[entry][1] if entry in held and held[entry][0] == ram else None
                if not (cand_valid >> ram) & 1 or age is None or age < self.AGED - 1:
                    self.failures.append(f"cycle {cycle - 1}: RAM {ram} read entry {entry} (age {age}) before "
                                         f"the idle S3, though it held entries aged {sorted(expect[ram])}")

        # The cycle before the idle S3 asked for two cycles ago
        probe_hit = self.value(queue.readback_valid_i) and self.value(queue.readback_hit_o)
        probe_key = (self.value(queue.readback_set_i), self.value(queue.readback_way_i))
        if self.requests and self.requests[0] == cycle - 2:
            self.requests.pop(0)
            entries = self.entries()
            held = {entry: (ram, self.ages.get(key, 0)) for entry, (key, ram) in entries.items()}
            read_back = {ram for key, ram in entries.values() if probe_hit and key == probe_key}
            expect = {}
            for ram in (0, 1):
                ages = [age for holder, age in held.values() if holder == ram]
                if ram in read_back or not any(age >= self.AGED + 1 for age in ages):
                    continue
                expect[ram] = [age for age in ages if age >= self.AGED + 1]
                self.checked += 1
                if any(age < self.AGED - 1 for age in ages):
                    self.contested += 1
            if expect:
                self.pending = (held, expect)
        if self.value(queue.drain_req_o) or self.value(queue.idle_take_o):
            self.requests.append(cycle)

        # Ages move at the edge that ends this cycle
        drained = set()
        drain_valid = self.value(queue.drain_valid)
        drain_sets = self.value(queue.drain_set)
        for bank in range(4):
            if (drain_valid >> bank) & 1:
                set_index = self.field(drain_sets, bank, self.SET_BITS)
                drained.add((set_index, (bank - set_index) % 4))
        for key in list(self.ages):
            if key in drained:
                del self.ages[key]
            else:
                self.ages[key] += 1
        if self.value(queue.push_valid_i):
            self.ages[(self.value(queue.push_set_i), self.value(queue.push_way_i))] = 0
        if self.value(queue.inst_valid_i):
            self.ages[(self.value(queue.inst_set_i), self.value(queue.inst_way_i))] = 0
        if probe_hit and probe_key in self.ages:
            self.ages[probe_key] = 0


@cocotb.test()
async def test_write_queue_idle_candidate(dut):
    """Reads hold one QPC bank while writes to it queue; each idle S3 the queue asks for drains an aged entry.

    Every line used sits in way 0 of a set that is a multiple of four, so in
    bank 0. In the cycle before the idle S3 each RAM that holds an entry
    queued 49 cycles or more, and is not read back at S3, must read an
    entry queued 47 cycles or more (the oldest, with a cycle's slack on
    the age count either side).
    """
    env = await bring_up(dut, "test_write_queue_idle_candidate", seed=47, watchdog=4000)
    rng = random.Random(47)
    cfg = CONFIGS["qpc"]
    hot = [env.index_of("qpc", 4 * n, 1) for n in range(1, 9)]
    written = [env.index_of("qpc", 4 * n, 1) for n in range(10, 26)]
    await env.warm("qpc", hot + written)
    assert {cfg.set_of_line(line) % 4 for line in hot + written} == {0}

    monitor = QueueCandidates(env)
    task = cocotb.start_soon(monitor.run())
    begin = env.cycle + 4
    span = 1500
    pendings = [env.read("qpc", 1 + n % 4, rng.choice(hot), not_before=begin + n) for n in range(span)]
    when = begin
    while when < begin + span:
        when += rng.randint(3, 9)
        pendings.append(env.write("qpc", 0, rng.choice(written), random_entry(rng, "qpc"), full_mask("qpc"),
                                  not_before=when))
    await env.wait_done(pendings, span + 3000, "the reads and writes on bank 0")
    task.cancel()
    dut._log.info(f"idle S3 candidates checked {monitor.checked}, with a young entry in the same RAM "
                  f"{monitor.contested}")
    assert not monitor.failures, monitor.failures[:5]
    assert monitor.checked >= 20 and monitor.contested >= 5, \
        f"only {monitor.checked} candidates checked, {monitor.contested} with a young entry beside the aged one"
    await env.final_check()


@cocotb.test()
async def test_weight_lowered_under_traffic(dut):
    """MTT misses from all six clients at full rate while WEIGHT0 goes between 0x11FF_FFFF and 0x1111_1111 every
    150 cycles.

    The weights may be written at any time, so a turn that has already had more grants than its new weight
    passes at its next grant. No assertion may fire, and every request must be answered as the model says.
    """
    env = await bring_up(dut, "test_weight_lowered_under_traffic", seed=19, watchdog=2000,
                         read_latency=(60, 120), write_latency=(60, 120))
    rng = random.Random(19)
    cache, cfg = "mtt", CONFIGS["mtt"]
    start = env.cycle + 4
    pendings = []
    for number in range(1200):
        client = number % NUM_CLIENTS
        target = (cfg.line_from(number % cfg.sets, 1 + number // cfg.sets) << cfg.offset_bits) \
            | rng.randrange(cfg.entries_per_line)
        if rng.random() < 0.3:
            pendings.append(env.write(cache, client, target, random_entry(rng, cache), full_mask(cache),
                                      not_before=start))
        else:
            pendings.append(env.read(cache, client, target, not_before=start))

    # Weight changes until the last request is granted
    for turn in range(40):
        await env.registers.write("SB_WEIGHT0", 0x11FF_FFFF if turn % 2 == 0 else 0x1111_1111)
        await env.cycles(150)
        if all(p.grant is not None for p in pendings):
            break
    await env.registers.write("SB_WEIGHT0", 0x1111_1111)
    await env.wait_done(pendings, 3000, "the MTT misses")
    assert all(p.status == ST_OK for p in pendings)
    await env.final_check(evict=False)
