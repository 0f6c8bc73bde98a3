"""Short throughput cases on one cache: a QPC miss burst and a write stream on one data bank."""

import random

import cocotb

import sb_coverage as coverage
from ecc_inject import Injector, bank_of
from scenarios import bring_up, random_entry, random_mask
from sb_types import CONFIGS, NUM_CLIENTS, ST_OK

HOST_LATENCY = 333
QPC = CONFIGS["qpc"]


def index_of(line):
    return line << QPC.offset_bits


def fills_of(env, line):
    return [read for read in env.fill_log if read.cache == "qpc" and read.line == line]


def is_miss(number, rate):
    # Exactly rate of the stream, spread evenly
    return int((number + 1) * rate) != int(number * rate)


def late_grant(late, start):
    if not late:
        return "no request granted after the cycle it was presented"
    first = min(late, key=lambda p: p.presented)
    return (f"{len(late)} granted late, the first index {first.index:#x} presented in cycle {first.presented} "
            f"(stream cycle {first.presented - start}) and granted in cycle {first.grant}")


async def refused_during(env, stream, limit, what):
    port = env.requests["qpc"]
    before = port.refused_cycles
    await env.wait_done(stream, limit, what)
    return port.refused_cycles - before


@cocotb.test()
async def test_qpc_miss_burst(dut):
    """Eighty QPC misses to distinct lines at one request per cycle, well inside one host round trip, then 240 hits.

    Every offered request must be granted in the cycle it is offered, every hit
    answered at t+5, every miss fetched once, and every response must match
    the model.
    """
    env = await bring_up(dut, "test_qpc_miss_burst", seed=1701, watchdog=3000)
    rng = random.Random(1701)
    env.core.set_fixed_latency(HOST_LATENCY)
    env.core.interleave = False

    # Resident lines in sets 0 to 15, misses one per set from set 16
    hot = [QPC.line_from(s, 0) for s in range(16)]
    await env.warm("qpc", [index_of(line) for line in hot])
    await env.cycles(20)
    misses = [QPC.line_from(16 + n, 1) for n in range(80)]

    start = env.cycle + 4
    stream = []
    for number, line in enumerate(misses):
        client = number % NUM_CLIENTS
        if number % 4 == 3:
            stream.append(env.write("qpc", client, index_of(line), random_entry(rng, "qpc"),
                                    random_mask(rng, "qpc", 0), not_before=start + number))
        else:
            stream.append(env.read("qpc", client, index_of(line), not_before=start + number))
    hits = []
    for number in range(240):
        client = (len(misses) + number) % NUM_CLIENTS
        line = hot[number % len(hot)]
        offered = start + len(misses) + number
        if number % 3 == 2:
            hits.append(env.write("qpc", client, index_of(line), random_entry(rng, "qpc"),
                                  random_mask(rng, "qpc", 0), not_before=offered, expect_fixed=True))
        else:
            hits.append(env.read("qpc", client, index_of(line), not_before=offered, expect_fixed=True))

    refused = await refused_during(env, stream + hits, 4000, "the miss burst and the hits behind it")
    coverage.throughput_case_event("qpc miss burst")
    late = [p for p in hits if p.latency != 5]
    env.record_figure("qpc refused request cycles, 80 misses then 240 hits", refused, 0, "cycles", refused == 0,
                      note=f"1 request per cycle, host latency {HOST_LATENCY}")
    offered_late = [p for p in stream + hits if p.grant != p.presented]
    refetched = [line for line in misses if len(fills_of(env, line)) != 1]
    await env.final_check()

    assert refused == 0, f"{refused} cycles with a request refused, {late_grant(offered_late, start)}"
    assert not late, f"{len(late)} hits not answered at t+5, first {late[0].index:#x} at t+{late[0].latency}"
    assert all(p.status == ST_OK for p in stream + hits)
    assert not refetched, f"lines not read exactly once: {[hex(line) for line in refetched[:4]]}"


def bank_zero_lines():
    """Resident lines, misses into invalid ways and the warm-up the misses need, all in data bank 0.

    Way w of set s is in bank (w + s) mod 4 and a miss takes the lowest invalid
    way. So a first line in a set with s mod 4 = 0 lands in way 0 of bank 0,
    and a second line in a set with s mod 4 = 3 lands in way 1, also bank 0.
    """
    hot = [QPC.line_from(s, 0) for s in range(0, 64, 4)]
    first = [QPC.line_from(s, 0) for s in range(64, QPC.sets, 4)]
    second = [QPC.line_from(s, 1) for s in range(3, QPC.sets, 4)]
    warm = [QPC.line_from(s, 0) for s in range(3, QPC.sets, 4)]
    return hot, first + second, warm


@cocotb.test()
async def test_qpc_one_bank_writes(dut):
    """1,200 QPC requests at one per cycle, 30% writes and 15% misses, every line in data bank 0.

    The hits go to 16 resident lines in way 0 of sets 0, 4 and on, and every
    miss installs into bank 0 too. The stream must be granted with no refused
    cycle, and every response must match the model.
    """
    env = await bring_up(dut, "test_qpc_one_bank_writes", seed=1702, watchdog=3000)
    rng = random.Random(1702)
    env.core.set_fixed_latency(HOST_LATENCY)
    env.core.interleave = False
    inject = Injector(env)
    hot, fresh, warm = bank_zero_lines()

    count = 1200
    miss_rate = 0.15
    needed = sum(1 for number in range(count) if is_miss(number, miss_rate))
    first_count = len(fresh) - len(warm)
    await env.warm("qpc", [index_of(line) for line in hot + warm[:max(0, needed - first_count)]], limit=8000)
    await env.cycles(20)

    start = env.cycle + 4
    stream = []
    placed = []
    misses = iter(fresh)
    for number in range(count):
        client = number % NUM_CLIENTS
        miss = is_miss(number, miss_rate)
        line = next(misses) if miss else hot[rng.randrange(len(hot))]
        if miss:
            placed.append(line)
        offered = start + number
        if rng.random() < 0.3:
            stream.append(env.write("qpc", client, index_of(line), random_entry(rng, "qpc"),
                                    random_mask(rng, "qpc", 0), not_before=offered, expect_fixed=not miss))
        else:
            stream.append(env.read("qpc", client, index_of(line), not_before=offered, expect_fixed=not miss))

    refused = await refused_during(env, stream, count + 4000, "the one-bank stream")
    coverage.throughput_case_event("qpc one data bank")
    env.record_figure("qpc refused request cycles, 30% writes and 15% misses on one data bank", refused, 0,
                      "cycles", refused == 0, note=f"{count} requests, 1 per cycle, host latency {HOST_LATENCY}")

    # The lines must sit where the replacement rules put them, or the stream
    # did not load one bank
    await env.cycles(20)
    astray = []
    for line in hot + placed:
        set_index, tag = QPC.set_of_line(line), QPC.tag_of_line(line)
        way = 0 if tag == 0 else 1
        if bank_of(set_index, way) != 0 or inject.stored_tag("qpc", set_index, way) != tag:
            astray.append(line)
    offered_late = [p for p in stream if p.grant != p.presented]
    await env.final_check()

    assert not astray, f"{len(astray)} lines not in their bank-0 way, first {astray[0]:#x}"
    assert refused == 0, f"{refused} cycles with a request refused, {late_grant(offered_late, start)}"
    assert all(p.status == ST_OK for p in stream)


async def bank_zero_resident(env, count):
    """The 16 hot lines and count more, all resident in bank 0 and settled there."""
    hot, fresh, _ = bank_zero_lines()
    written = fresh[:count]
    await env.warm("qpc", [index_of(line) for line in hot + written], limit=8000)
    await env.cycles(20)
    return hot, written


def stored_value(inject, line):
    set_index, tag = QPC.set_of_line(line), QPC.tag_of_line(line)
    return inject.stored_line("qpc", set_index, 0 if tag == 0 else 1)


def undrained(env, inject, lines):
    return [line for line in lines if stored_value(inject, line) != env.model["qpc"].lines[line].value]


@cocotb.test()
async def test_qpc_one_bank_write_burst(dut):
    """Sixty QPC hits at one per cycle, 18 of them writes to distinct lines, every line in data bank 0, then a pause.

    Every request reads bank 0 at S3, so no queued line can drain during the
    burst. A write is granted while Q + F + 2 <= 24 (queued lines, new writes
    in S1 to S5, the write itself and the install's spare entry), so 23
    writes to new lines pass with nothing drained and the burst has 18. The
    first write is granted in cycle 3 of the burst and queued at its S5, so it
    is 48 cycles old only from about cycle 56, and a free cycle the queue
    would take costs nothing. It reaches the 64-cycle ask at about cycle 72,
    after the last grant in cycle 59. The specification therefore promises
    no refused cycle. With the earlier 8-entry queue the same check lets
    only 7 writes to new lines through, so the 8th, in cycle 26 of the
    burst, would have been refused.
    """
    env = await bring_up(dut, "test_qpc_one_bank_write_burst", seed=1703, watchdog=3000)
    rng = random.Random(1703)
    env.core.set_fixed_latency(HOST_LATENCY)
    env.core.interleave = False
    inject = Injector(env)
    count, writes = 60, 18
    hot, targets = await bank_zero_resident(env, writes)

    # Writes spread evenly over the burst, each to its own line
    start = env.cycle + 4
    stream = []
    pending_targets = iter(targets)
    for number in range(count):
        client = number % NUM_CLIENTS
        offered = start + number
        if is_miss(number, writes / count):
            line = next(pending_targets)
            stream.append(env.write("qpc", client, index_of(line), random_entry(rng, "qpc"),
                                    random_mask(rng, "qpc", 0), not_before=offered, expect_fixed=True))
        else:
            line = hot[rng.randrange(len(hot))]
            stream.append(env.read("qpc", client, index_of(line), not_before=offered, expect_fixed=True))

    refused = await refused_during(env, stream, 1000, "the one-bank write burst")
    coverage.throughput_case_event("qpc one data bank write burst")
    env.record_figure("qpc refused request cycles, 18 writes in 60 hits on one data bank", refused, 0,
                      "cycles", refused == 0, note="1 request per cycle, then a pause")
    offered_late = [p for p in stream if p.grant != p.presented]
    late = [p for p in stream if p.latency != 5]

    # In the pause every queued line must reach its bank
    await env.cycles(100)
    stale = undrained(env, inject, targets)
    await env.final_check()

    assert refused == 0, f"{refused} cycles with a request refused, {late_grant(offered_late, start)}"
    assert not late, f"{len(late)} hits not answered at t+5, first {late[0].index:#x} at t+{late[0].latency}"
    assert all(p.status == ST_OK for p in stream)
    assert not stale, f"{len(stale)} of {writes} written lines not in bank 0 after the pause, first {stale[0]:#x}"


@cocotb.test()
async def test_qpc_one_bank_slow_writes(dut):
    """1,600 QPC hits at one per cycle on data bank 0, one write in eight, each write to a line not queued.

    The reads go to 16 lines that are never written, so every request reads
    bank 0 and a queued line drains only in a cycle the queue asks for or
    takes. The spec puts this rate at the edge of the slow case, where each
    write drains some 70 cycles after it is queued and costs about one grant
    slot. At one request per cycle a lost slot leaves a request behind for
    the rest of the stream, so the refused cycles count that backlog over and
    over. We bound the cycles with requests offered and none granted instead,
    by the number of writes.
    """
    env = await bring_up(dut, "test_qpc_one_bank_slow_writes", seed=1704, watchdog=3000)
    rng = random.Random(1704)
    env.core.set_fixed_latency(HOST_LATENCY)
    env.core.interleave = False
    inject = Injector(env)
    count, spacing, rotation = 1600, 8, 32
    hot, targets = await bank_zero_resident(env, rotation)

    # A line comes round again 256 cycles after its last write, long after it drained
    start = env.cycle + 4
    stream = []
    writes = 0
    for number in range(count):
        client = number % NUM_CLIENTS
        offered = start + number
        if number % spacing == spacing - 1:
            line = targets[writes % rotation]
            writes += 1
            stream.append(env.write("qpc", client, index_of(line), random_entry(rng, "qpc"),
                                    random_mask(rng, "qpc", 0), not_before=offered, expect_fixed=True))
        else:
            line = hot[rng.randrange(len(hot))]
            stream.append(env.read("qpc", client, index_of(line), not_before=offered, expect_fixed=True))

    port = env.requests["qpc"]
    idle_before = port.idle_cycles
    refused = await refused_during(env, stream, count + 2000, "the slow one-bank write stream")
    lost = port.idle_cycles - idle_before
    coverage.throughput_case_event("qpc one data bank slow writes")
    env.record_figure("qpc cycles without a grant, one write in eight on one data bank", lost, writes,
                      "cycles", lost <= writes, note=f"{count} requests, 1 per cycle, {refused} refused cycles")
    late = [p for p in stream if p.latency != 5]

    await env.cycles(100)
    stale = undrained(env, inject, targets)
    await env.final_check()

    assert lost <= writes, (f"{lost} cycles with requests offered and none granted, more than the {writes} "
                            f"writes to bank 0 ({refused} refused cycles)")
    assert not late, f"{len(late)} hits not answered at t+5, first {late[0].index:#x} at t+{late[0].latency}"
    assert all(p.status == ST_OK for p in stream)
    assert not stale, f"{len(stale)} of {rotation} written lines not in bank 0 after the pause, first {stale[0]:#x}"


async def room_boundary(dut, name, seed, pattern):
    """Offer 30 writes to new lines in bank 0 in the repeated pattern of reads and writes, then read them back."""
    env = await bring_up(dut, name, seed=seed, watchdog=3000)
    rng = random.Random(seed)
    env.core.set_fixed_latency(HOST_LATENCY)
    env.core.interleave = False
    inject = Injector(env)
    writes, depth = 30, 24
    count = writes * len(pattern)
    passed = depth - 1
    hot, targets = await bank_zero_resident(env, writes)

    # Reads rotate over the hot lines. A read to the line of a request in S4
    # or S5 takes it from there and leaves bank 0 free, so one line drains.
    start = env.cycle + 4
    stream = []
    written = 0
    for number in range(count):
        client = number % NUM_CLIENTS
        offered = start + number
        if pattern[number % len(pattern)] == "W":
            if written == passed:
                boundary = number
            line = targets[written]
            written += 1
            stream.append(env.write("qpc", client, index_of(line), random_entry(rng, "qpc"),
                                    random_mask(rng, "qpc", 0), not_before=offered, expect_fixed=True))
        else:
            line = hot[(number - written) % len(hot)]
            stream.append(env.read("qpc", client, index_of(line), not_before=offered, expect_fixed=True))

    await env.wait_done(stream, 2000, "the one-bank stream past the room boundary")
    coverage.throughput_case_event("qpc one data bank room boundary")
    before = stream[:boundary]
    first = stream[boundary]
    offered_late = [p for p in before if p.presented != p.not_before or p.grant != p.presented]
    late = [p for p in stream if p.latency != 5]
    dut._log.info(f"write {passed} offered in stream cycle {first.presented - start} and granted in "
                  f"{first.grant - start}, {sum(p.grant != p.presented for p in stream)} requests refused at first")

    # Every written line, back from the queue or its bank
    await env.cycles(100)
    stale = undrained(env, inject, targets)
    readback = [env.read("qpc", number % NUM_CLIENTS, index_of(line), not_before=env.cycle + 4 + number,
                         expect_fixed=True) for number, line in enumerate(targets)]
    await env.wait_done(readback, 1000, "the read back of the written lines")
    await env.final_check()

    assert not offered_late, f"before write {passed}: {late_grant(offered_late, start)}"
    assert first.presented == start + boundary, (f"write {passed} presented in stream cycle "
                                                 f"{first.presented - start}, not {boundary}")
    assert first.grant > first.presented, (f"write {passed} granted in stream cycle {first.grant - start}, "
                                           f"the cycle it was offered, so the room check let {passed + 1} "
                                           f"writes through")
    assert not late, f"{len(late)} hits not answered at t+5, first {late[0].index:#x} at t+{late[0].latency}"
    assert all(p.status == ST_OK for p in stream + readback)
    assert not stale, f"{len(stale)} of {writes} written lines not in bank 0 after the pause, first {stale[0]:#x}"


@cocotb.test()
async def test_qpc_one_bank_room_boundary(dut):
    """Sixty QPC hits at one per cycle on data bank 0, a read then a write to a new line in turn, then a pause.

    Write k is offered in stream cycle 2k + 1. Every request reads bank 0 at
    S3, so nothing drains, and at the grant of write k the k writes before it
    are all queued or in S1 to S5. A write is granted while Q + F + 2 <= 24,
    so writes 0 to 22 pass and write 23, the 24th, is refused in cycle 47,
    the cycle it is offered. The read in cycle 46 needs room for the 23
    writes and one install, exactly 24, so it passes. Write 0 is queued at its
    S5 in cycle 6 and has waited 41 cycles at cycle 47, short of the 48-cycle
    take and the 64-cycle ask, so here the room check alone refuses write 23.
    """
    await room_boundary(dut, "test_qpc_one_bank_room_boundary", 1705, "RW")


@cocotb.test()
async def test_qpc_one_bank_room_boundary_two_reads(dut):
    """Ninety QPC hits at one per cycle on data bank 0, two reads then a write to a new line in turn, then a pause.

    The same edge with a read, not a write, four stages ahead of each write.
    Write k is offered in stream cycle 3k + 2, so write 22 comes in cycle 68
    and write 23 in cycle 71. Write 0 is queued at its S5 in cycle 7 and has
    waited 61 cycles at write 22 and 63 at the read in cycle 70, below the
    64-cycle ask. It passes 48 cycles in cycle 55, but the take needs a cycle
    with no grant and there is none, so every request up to cycle 70 must be
    granted when offered. At cycle 71 write 0 has waited 64 cycles and the
    queue asks for a cycle with no grant, which may by itself refuse write
    23. The room check refuses it anyway (23 + 2 > 24), so either way the
    spec requires the refusal, and we only check that it comes.
    """
    await room_boundary(dut, "test_qpc_one_bank_room_boundary_two_reads", 1706, "RRW")
