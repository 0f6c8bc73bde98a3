"""The scrubber at short intervals beside one-bank QPC traffic and the write queue's own cycles."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import sb_coverage as coverage
from ecc_inject import DATA_LAYOUT, bank_of, granules, tag_layout
from counters import read_counters
from ecc_scenarios import (
    ERR_ECC_SINGLE, at_falling_edge, clear_errors, ecc_bring_up, expect_record, read_record, set_scrub_interval,
    settle_and_check,
)
from scenarios import random_entry, random_mask
from sb_types import CONFIGS, NUM_CLIENTS, OP_WRITE, ST_OK

QPC = CONFIGS["qpc"]

# Sets walked by the scrubber, each with a single-bit tag error in way 0
ERROR_SETS = 380

# Every request and written line sits in way 0 of a set that is a multiple of four, so in bank 0
HOT = [QPC.line_from(s, 0) for s in range(384, 448, 4)]
TARGETS = [QPC.line_from(s, 0) for s in range(448, 512, 4)]

# Stage offsets from the pipeline table: a slot in cycle t has its S3 in t + 3
S3 = 3
AGED = 48
MIN_SPACING = 6
# A scrub reads only the bank of its own line, and consecutive scrubs read consecutive banks, so queued
# bank 0 lines drain in most scrub slots. They reach 48 cycles only where scrub slots are about 50 cycles
# apart, and the runs of the last phase are longer than that, so the scrubber still asks in each period.
WIDE_INTERVAL = 56
WIDE_RUNS = 20


def index_of(line):
    return line << QPC.offset_bits


class Watch:
    """Cycles in which a scrub rewrote a corrected tag word, and in which bank 0 took a write of a target line.

    The scrubber walks the sets in order, so only the next few error sets are
    polled each cycle.
    """

    def __init__(self, env, inject):
        self.env = env
        self.inject = inject
        self.tag_ram = inject.tag_ram("qpc")
        self.bank = inject.data_bank("qpc", 0)
        self.tags = {}
        self.next_set = 0
        self.corrected = {}
        self.words = {}
        self.drains = []
        self.task = None

    def arm(self):
        self.tags = {s: self.inject._read(self.tag_ram, s) for s in range(ERROR_SETS)}
        self.words = {line: self.inject._read(self.bank, QPC.set_of_line(line)) for line in TARGETS}

    def start(self):
        self.task = cocotb.start_soon(self.run())

    def stop(self):
        self.task.cancel()

    async def run(self):
        clock = self.env.dut.clk_i
        while True:
            await RisingEdge(clock)
            await ReadOnly()
            cycle = self.env.cycle
            for set_index in range(self.next_set, min(self.next_set + 3, ERROR_SETS)):
                if set_index in self.corrected:
                    continue
                if self.inject._read(self.tag_ram, set_index) != self.tags[set_index]:
                    self.corrected[set_index] = cycle
            while self.next_set in self.corrected:
                self.next_set += 1
            for line, word in self.words.items():
                now = self.inject._read(self.bank, QPC.set_of_line(line))
                if now != word:
                    self.words[line] = now
                    self.drains.append((cycle, line))

    def reads_between(self, first, last):
        return sorted(cycle for cycle in self.corrected.values() if first <= cycle <= last)


async def offer_segments(env, rng, lengths, write_every):
    """Runs of one request per cycle, each started once the last is all granted, so a free cycle lies between runs."""
    stream = []
    number = 0
    for length in lengths:
        begin = env.cycle + 2
        batch = []
        for step in range(length):
            client = number % NUM_CLIENTS
            offered = begin + step
            if write_every and number % write_every == write_every - 1:
                line = TARGETS[(number // write_every) % len(TARGETS)]
                batch.append(env.write("qpc", client, index_of(line), random_entry(rng, "qpc"),
                                       random_mask(rng, "qpc", 0), not_before=offered, expect_fixed=True))
            else:
                line = HOT[rng.randrange(len(HOT))]
                batch.append(env.read("qpc", client, index_of(line), not_before=offered, expect_fixed=True))
            number += 1
        stream += batch
        await env.wait_for(lambda: all(p.grant is not None for p in batch), length + 400, "a run of requests")
    return stream


def cycle_sets(stream):
    granted = {p.grant for p in stream}
    valid = set()
    for p in stream:
        valid.update(range(p.presented, p.grant + 1))
    return granted, valid


def spacing_faults(reads):
    return [(earlier, later) for earlier, later in zip(reads, reads[1:]) if later - earlier < MIN_SPACING]


def queue_contests(stream, start, end, slots, drains, interval):
    """Free cycles that both a queued line of 48 cycles or more and the scrubber want, and what became of them.

    Free cycles come only between runs of one request per cycle, so the scrub
    read before one is an ask, and the scrubber wants the free cycle when it
    is six cycles or more after that read and before its next ask. The queue
    wants it when it holds a line 48 cycles old and has neither asked for nor
    taken a cycle in the five before.
    """
    granted, valid = cycle_sets(stream)
    writes = sorted((p for p in stream if p.op == OP_WRITE), key=lambda p: p.grant)
    write_grants = {p.grant for p in writes}
    landed = {}
    for cycle, line in drains:
        landed.setdefault(cycle, []).append(line)
    queued = {}
    upcoming = iter(writes)
    following = next(upcoming, None)
    found = {"contested": 0, "held_off": [], "undrained": [], "no_read": []}
    for cycle in range(start, end + 1):
        # A write is in the queue from the cycle after its S5, and a rewrite restarts its age
        while following is not None and following.grant + 5 < cycle:
            queued[QPC.line_of(following.index)] = following.grant + 5
            following = next(upcoming, None)
        for line in landed.get(cycle - 1, []):
            queued.pop(line, None)
        if cycle in valid:
            continue
        if not any(cycle - since >= AGED + 2 for since in queued.values()):
            continue
        last_slot = max((slot for slot in slots if slot < cycle), default=None)
        if last_slot is None or not MIN_SPACING <= cycle - last_slot < interval:
            continue

        # A take or ask of the queue holds off its next one for the five cycles after it. Its asks are the
        # refused cycles that no scrub read explains, and it may have taken any other cycle with no grant.
        asked = [c for c in range(cycle - 5, cycle) if c not in granted and c not in slots]
        if asked:
            continue
        found["contested"] += 1
        if cycle in slots:
            ages = sorted(cycle - since for since in queued.values())
            near = sorted(slot for slot in slots if abs(slot - cycle) <= 2 * interval)
            drained = [(later, hex(line)) for later in range(cycle, cycle + 8) for line in landed.get(later, [])]
            found["held_off"].append(f"free cycle {cycle} (queued ages {ages}, scrub slots {near}, "
                                     f"bank 0 writes {drained})")
        if not any(cycle < slot <= last_slot + interval + 1 for slot in slots):
            found["no_read"].append(cycle)

        # A write granted just before or after may probe or rewrite the candidate, which then stays queued
        if write_grants & set(range(cycle - 2, cycle + 2)):
            continue
        if not any(landed.get(later) for later in (cycle + S3, cycle + S3 + 1)):
            found["undrained"].append(cycle)
    return found


async def scrub_beside_bank_zero(dut, name, seed, interval):
    """QPC hits on bank 0 in runs with a free cycle between them, and a scrubber walking sets with tag errors.

    Each scrub read is timed by the cycle its corrected tag word is written,
    which is its S3. In the first phase the runs are short, so free cycles
    often come within six cycles after a read and must not be used. The
    reads must be six or more cycles apart, one per period, each in a cycle
    with no grant. The specification leaves open whether an ask at the end
    of a period lengthens the period by a cycle, so the count is allowed
    between one read per interval and one per interval plus one. In the
    later phases the runs are long and carry writes, so queued lines age and
    the queue wants some free cycles that the scrubber wants too. There the
    queue must drain a line and the scrubber must read no set in that slot,
    and it must still read one by the end of its period.
    """
    env, inject = await ecc_bring_up(dut, name, seed=seed)
    rng = random.Random(seed)
    error_lines = [QPC.line_from(s, 0) for s in range(ERROR_SETS)]
    await env.warm("qpc", [index_of(line) for line in error_lines + HOT + TARGETS], limit=10000)
    await env.cycles(40)

    await at_falling_edge(env)
    originals = {s: inject.tag_codeword("qpc", s, 0) for s in range(ERROR_SETS)}
    width = tag_layout("qpc").width
    for set_index in range(ERROR_SETS):
        inject.flip_tag("qpc", set_index, 0, [rng.randrange(width)])
    watch = Watch(env, inject)
    await RisingEdge(dut.clk_i)
    watch.arm()
    watch.start()

    # Reads only, with a free cycle after every run of 3 to 9
    await set_scrub_interval(env, interval)
    first_start = env.cycle + 2
    reads_only = await offer_segments(env, rng, [rng.randint(3, 9) for _ in range(60)], 0)
    first_end = max(p.grant for p in reads_only)

    # Runs of 50 to 60 with one write in eight, so the scrubber asks in almost every period and the queue
    # asks for its own cycles too
    second_start = first_end + 2
    with_writes = await offer_segments(env, rng, [rng.randint(50, 60) for _ in range(14)], 8)
    second_end = max(p.grant for p in with_writes)

    # The same at a longer interval, where a free cycle can come six cycles or more after a scrub read
    # and before the scrubber's own ask, and queued lines can age between scrub slots
    await set_scrub_interval(env, WIDE_INTERVAL)
    third_start = env.cycle + 2
    wider = await offer_segments(env, rng, [rng.randint(100, 120) for _ in range(WIDE_RUNS)], 8)
    third_end = max(p.grant for p in wider)
    await env.cycles(S3 + 4)
    await set_scrub_interval(env, 0)
    await env.cycles(100)
    watch.stop()

    # Scrub reads, placed at their slots
    granted, valid = cycle_sets(reads_only)
    first_reads = watch.reads_between(first_start + S3, first_end + S3)
    off_slot = [read for read in first_reads if read - S3 in granted]
    window = first_end - first_start + 1
    fewest, most = window // (interval + 1) - 1, -(-window // interval) + 1
    after_read = sum(1 for read in first_reads
                     if any(read - S3 + step not in valid for step in range(1, MIN_SPACING)))
    widest = max((later - earlier for earlier, later in zip(first_reads, first_reads[1:])), default=0)

    slots = {read - S3 for read in watch.corrected.values()}
    second_reads = watch.reads_between(second_start + S3, second_end + S3)
    third_reads = watch.reads_between(third_start + S3, third_end + S3)
    second = queue_contests(with_writes, second_start, second_end, slots, watch.drains, interval)
    third = queue_contests(wider, third_start, third_end, slots, watch.drains, WIDE_INTERVAL)
    contested = second["contested"] + third["contested"]
    # A scrub reads the bank of its own way only, way 0 of its set in this first part of the sweep
    bank_zero_slots = {read - S3 for set_index, read in watch.corrected.items() if bank_of(set_index, 0) == 0}
    both = sorted(bank_zero_slots & {cycle - S3 for cycle, _ in watch.drains})

    # Every set up to the last one read was corrected, in order, and to its old word
    walked = sorted(watch.corrected)
    gaps = [s for s in range(len(walked)) if s not in watch.corrected]
    wrong = [s for s in walked if inject.tag_codeword("qpc", s, 0) != originals[s]]

    # The sets not reached are corrected by a read, so every flip is counted once
    left = [env.read("qpc", number % NUM_CLIENTS, index_of(error_lines[s]))
            for number, s in enumerate(range(len(walked), ERROR_SETS))]
    await env.wait_done(left, 3000, "the reads of the sets the scrubber did not reach")
    await env.cycles(20)
    still = [s for s in range(ERROR_SETS) if inject.tag_codeword("qpc", s, 0) != originals[s]]
    stale = [line for line in TARGETS
             if inject.stored_line("qpc", QPC.set_of_line(line), 0) != env.model["qpc"].lines[line].value]
    env.model["qpc"].events.ecc_found("ecc_corrected", ERROR_SETS)
    coverage.ecc_event("qpc", "tag", "single", "scrubber", "clean")
    coverage.ecc_case_event("scrub beside one-bank traffic")
    if contested:
        coverage.ecc_case_event("free cycle wanted by the scrubber and the write queue")
    await clear_errors(env)
    late = [p for p in reads_only + with_writes + wider if p.latency != 5 or p.status != ST_OK]
    env.dut._log.info(f"interval {interval}: {len(first_reads)} reads in {window} cycles with free cycles, "
                      f"{after_read} of them with a free cycle in the five after, widest gap {widest}; "
                      f"{len(second_reads)} reads over cycles {second_start} to {second_end}, "
                      f"{second['contested']} free cycles wanted by the queue and the scrubber; "
                      f"{len(third_reads)} reads over cycles {third_start} to {third_end} at interval {WIDE_INTERVAL}, "
                      f"{third['contested']} free cycles wanted by both")
    await settle_and_check(env)

    assert all(bank_of(QPC.set_of_line(line), 0) == 0 for line in HOT + TARGETS)
    assert first_reads, "no scrub read seen while reads and free cycles alternated"
    assert not off_slot, f"scrub tag rewrites at {off_slot[:4]} are not three cycles after a cycle with no grant"
    assert fewest <= len(first_reads) <= most, \
        f"{len(first_reads)} scrub reads in {window} cycles at interval {interval}, expected {fewest} to {most}"
    assert widest <= 2 * interval, f"{widest} cycles between two scrub reads at interval {interval}"
    assert after_read, "no free cycle came within five cycles after a scrub read"
    for reads, stream in ((first_reads, reads_only), (second_reads, with_writes), (third_reads, wider)):
        _, offered = cycle_sets(stream)
        close = [(earlier - S3, later - S3, [c for c in range(earlier - S3 - 8, later - S3 + 2) if c not in offered])
                 for earlier, later in spacing_faults(reads)]
        assert not close, f"scrub slots less than six cycles apart, with the free cycles near them: {close[:3]}"
    second_window = second_end - second_start + 1
    assert second_window // (interval + 2) - 1 <= len(second_reads) <= -(-second_window // interval) + 1, \
        f"{len(second_reads)} scrub reads in {second_window} cycles at interval {interval}"
    assert contested, "no free cycle was wanted by both an aged queued line and the scrubber"
    for phase in (second, third):
        assert not phase["held_off"], f"the scrubber read in free cycles {phase['held_off'][:4]} the write queue wanted"
        assert not phase["undrained"], f"no bank 0 line drained three cycles after free cycles {phase['undrained'][:4]}"
        assert not phase["no_read"], f"no scrub read by the end of the period after free cycles {phase['no_read'][:4]}"
    assert not both, f"a bank 0 line drained in the S3 of scrub slots that read bank 0 {both[:4]}"
    assert len(walked) < ERROR_SETS, f"the scrubber walked past the {ERROR_SETS} sets watched"
    assert not gaps and not wrong, f"sets skipped {gaps[:4]} or corrected wrongly {wrong[:4]} by the walk"
    assert not still, f"tags of sets {still[:4]} still differ from the words before the flips"
    assert not stale, f"{len(stale)} written lines not in bank 0 after the pause, first {stale[0]:#x}"
    assert not late, f"{len(late)} hits not answered ST_OK at t+5"


@cocotb.test()
async def test_scrub_interval_six_busy(dut):
    """SCRUB_INTERVAL 6 beside one-bank QPC hits, with free cycles often right after a scrub read."""
    await scrub_beside_bank_zero(dut, "test_scrub_interval_six_busy", 231, 6)


@cocotb.test()
async def test_scrub_interval_seven_busy(dut):
    """SCRUB_INTERVAL 7 beside the same traffic."""
    await scrub_beside_bank_zero(dut, "test_scrub_interval_seven_busy", 232, 7)


@cocotb.test()
async def test_scrub_install_in_write_queue(dut):
    """SCRUB_INTERVAL 6 from reset, and misses in all five caches whose installs land in ways not written since
    power-up as the scrubber reaches them.

    The RAMs start from random contents. A scrub must find no error, and every line must stay cached with its
    data: no ECC count, no error record, one host read per line and a hit at t+5 when read again.
    """
    env, inject = await ecc_bring_up(dut, "test_scrub_install_in_write_queue", seed=941, watchdog=2000)
    rng = random.Random(941)

    # Earlier tests of the same simulation leave valid codewords in the banks, so the ways the installs go to
    # are given random contents, as after power-up
    await at_falling_edge(env)
    for cache, cfg in CONFIGS.items():
        for number in range(240):
            set_index, way = number % cfg.sets, number // cfg.sets
            bank = inject.data_bank(cache, bank_of(set_index, way))
            inject._write(bank, set_index, rng.getrandbits(len(bank[set_index].value)))
    await set_scrub_interval(env, 6)
    begin = env.cycle + 4

    # Way 0 of set s is scrubbed about 6 s cycles after the start, and way 1 one sweep of way 0 later. The miss
    # of each line goes out so that its fill, 100 to 600 cycles later, lands around that time.
    misses = {}
    for cache, cfg in CONFIGS.items():
        misses[cache] = []
        for number in range(240):
            set_index, tag = number % cfg.sets, 1 + number // cfg.sets
            due = begin + 6 * number - 350
            offered = max(begin + number // NUM_CLIENTS, due)
            target = cfg.line_from(set_index, tag) << cfg.offset_bits
            client = number % NUM_CLIENTS
            if rng.random() < 0.4:
                pending = env.write(cache, client, target, random_entry(rng, cache), random_mask(rng, cache, 0),
                                    not_before=offered)
            else:
                pending = env.read(cache, client, target, not_before=offered)
            misses[cache].append(pending)
    everything = [p for pendings in misses.values() for p in pendings]
    await env.wait_done(everything, 8000, "the misses into unwritten ways")
    await env.drain()
    await set_scrub_interval(env, 0)

    problems = []
    for cache, pendings in misses.items():
        counts = await read_counters(env, cache)
        errors = {name: counts[name] for name in ("ecc_corrected", "ecc_uncorrected") if counts[name]}
        if errors:
            problems.append(f"{cache}: ECC counts {errors} with no error in the array")
        cfg = CONFIGS[cache]
        again = [p.index for p in pendings if sum(1 for r in env.fill_log if r.cache == cache
                                                  and r.line == cfg.line_of(p.index)) != 1]
        if again:
            problems.append(f"{cache}: {len(again)} lines read from the host more than once, first index "
                            f"{again[0]:#x}")
        bad = [p for p in pendings if p.status != ST_OK]
        if bad:
            problems.append(f"{cache}: {len(bad)} misses answered with status {bad[0].status}, first index "
                            f"{bad[0].index:#x}")
    record = await read_record(env)
    if record.valid:
        problems.append(f"error record {record.describe()}")
    assert not problems, "; ".join(problems)

    # Still cached: every line hits again with its data
    hits = [env.read(cache, number % NUM_CLIENTS, p.index, expect_fixed=True, not_before=env.cycle + 2 + number)
            for cache, pendings in misses.items() for number, p in enumerate(pendings)]
    await env.wait_done(hits, 3000, "the reads of the installed lines")
    assert all(p.status == ST_OK and p.latency == 5 for p in hits)
    await settle_and_check(env)


async def tag_rewrite_cycle(env, inject, cache, set_index, limit):
    """The cycle in which the tag word of a set changes, which for a scrub's tag correction is its S3."""
    tag_ram = inject.tag_ram(cache)
    before = inject._read(tag_ram, set_index)
    start = env.cycle
    while True:
        await RisingEdge(env.dut.clk_i)
        await ReadOnly()
        if inject._read(tag_ram, set_index) != before:
            return env.cycle
        assert env.cycle - start < limit, f"the tag word of {cache} set {set_index} was not rewritten in {limit} cycles"


@cocotb.test()
async def test_scrub_beside_queued_correction(dut):
    """A hit corrects a single-bit error one to four cycles before the scrubber reads the same line.

    An idle SRQC at SCRUB_INTERVAL 8 scrubs way 0 of set s exactly 8 cycles after set s - 1 once the first few
    periods after the write of the interval are past, and a flipped tag bit in set 12 places those slots. Each
    target line, in way 0 of sets 20 to 60, holds one flipped data bit, and a read or a write hit on it is
    granted d cycles before its scrub slot. Its corrected line is in the data write queue at the scrub's S3
    (d = 3 or 4) or enters it from S5 in the scrub's S3 (d = 2) or S4 (d = 1), so the scrub skips the line's
    data: the error record holds only the request's error, with no overflow, and ECC corrected counts the
    request alone. A flipped tag bit in set 68 checks that the slots kept their phase.
    """
    env, inject = await ecc_bring_up(dut, "test_scrub_beside_queued_correction", seed=233)
    rng = random.Random(233)
    cache = "srqc"
    cfg = CONFIGS[cache]
    interval = 8
    first, last = 12, 68
    cases = [(20, 4, "read"), (28, 3, "read"), (36, 2, "read"), (44, 1, "read"), (52, 2, "write"), (60, 1, "write")]

    # Lines in way 0 of every set used, installed and drained to their banks
    def index_in(set_index):
        return cfg.line_from(set_index, 1) << cfg.offset_bits

    for set_index in [first, last] + [case[0] for case in cases]:
        bring = env.read(cache, 0, index_in(set_index))
        await env.wait_done([bring], 3000, f"bringing in set {set_index}")
        assert bring.status == ST_OK
    await env.cycles(40)

    await at_falling_edge(env)
    clean = {}
    for set_index, _, _ in cases:
        granule = rng.randrange(granules(cache))
        clean[set_index] = (granule, inject.granule_codeword(cache, set_index, 0, granule))
        inject.flip_data(cache, set_index, 0, granule, [rng.randrange(DATA_LAYOUT.width)])
    for set_index in (first, last):
        inject.flip_tag(cache, set_index, 0, [rng.randrange(tag_layout(cache).width)])

    # The walk starts at set 0. A scrub is at least six cycles after the one before, so the first slots after
    # the write may come early in their periods, and from set 12 on each slot is its period's first cycle.
    await set_scrub_interval(env, interval)
    slot_first = await tag_rewrite_cycle(env, inject, cache, first, 20 * interval) - S3
    requests = []
    for number, (set_index, ahead, op) in enumerate(cases):
        slot = slot_first + (set_index - first) * interval
        if op == "read":
            pending = env.read(cache, number, index_in(set_index), not_before=slot - ahead, expect_fixed=True)
        else:
            pending = env.write(cache, number, index_in(set_index), random_entry(rng, cache),
                                random_mask(rng, cache, 0), not_before=slot - ahead, expect_fixed=True)
        requests.append((slot, ahead, pending))
    await env.cycles(S3 + 4)
    await expect_record(env, cache, ERR_ECC_SINGLE, first, overflow=0, what=f"scrub of set {first}")
    await clear_errors(env)

    # The scrub's record would come three cycles after the request's, so each is read well after both
    outcomes = []
    for (slot, ahead, pending), (set_index, _, op) in zip(requests, cases):
        await env.cycles(max(0, slot + 12 - env.cycle))
        record = await read_record(env)
        outcomes.append((set_index, op, ahead, pending.grant - slot, record.overflow))
        assert pending.grant == slot - ahead, \
            f"{op} of set {set_index} granted in {pending.grant}, {slot - pending.grant} cycles before the slot"
        assert (pending.status, pending.latency) == (ST_OK, 5), \
            f"{op} of set {set_index}: {pending.status} at t+{pending.latency}"
        await expect_record(env, cache, ERR_ECC_SINGLE, index_in(set_index), overflow=0,
                            what=f"{op} {ahead} cycles before the scrub of set {set_index}")
        await clear_errors(env)
        assert env.cycle < slot + interval * 8 - 8, "the record checks ran into the next case"
    env.dut._log.info(f"set, op, cycles ahead, grant less slot, overflow: {outcomes}")

    slot_last = await tag_rewrite_cycle(env, inject, cache, last, 60 * interval) - S3
    assert slot_last == slot_first + (last - first) * interval, \
        f"scrub of set {last} in {slot_last}, expected {slot_first + (last - first) * interval}"
    await env.cycles(S3 + 4)
    await expect_record(env, cache, ERR_ECC_SINGLE, last, overflow=0, what=f"scrub of set {last}")
    await clear_errors(env)
    await set_scrub_interval(env, 0)
    await env.cycles(40)

    # The read hits' corrected lines reached their banks through the queue
    for set_index, _, op in cases:
        granule, word = clean[set_index]
        if op == "read":
            assert inject.granule_codeword(cache, set_index, 0, granule) == word, \
                f"granule {granule} of set {set_index} still differs from its word before the flip"
    env.model[cache].events.ecc_found("ecc_corrected", len(cases) + 2)
    coverage.ecc_case_event("scrub beside a queued correction")
    await settle_and_check(env)
