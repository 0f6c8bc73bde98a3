"""QPC read-lock and write-unlock: owners, waiters, lock errors, unlocks sent too early and the unlock lanes."""

import random

import cocotb

from ecc_inject import DATA_LAYOUT, granules
from ecc_scenarios import at_falling_edge, clear_errors, ecc_bring_up
from scenarios import (
    bring_up,
    fill_set_dirty,
    full_mask,
    lock_client,
    lock_with_every_pid_waiting,
    random_entry,
    random_mask,
    unlock_on_response,
)
from sb_types import (
    AXI_DECERR, AXI_SLVERR, CONFIGS, NUM_CLIENTS, OP_READ_LOCK, OP_WRITE, OP_WRITE_UNLOCK,
    ST_HOST_ERR, ST_LOCK_ERR, ST_OK, ST_POISONED, ST_RANGE_ERR, ST_UNSUPPORTED,
)

QPC = CONFIGS["qpc"]
FULL = full_mask("qpc")
OTHER_CACHES = [name for name in CONFIGS if name != "qpc"]

# send_psn sits in bits 79:56 of a QPC entry, bytes 7 to 9
PSN_SHIFT = 56
PSN_BITS = 24
PSN_MASK = 0b111 << 7


def index(set_index, tag):
    return QPC.line_from(set_index, tag)


def fills_of(env, line):
    return [read for read in env.fill_log if read.cache == "qpc" and read.line == line]


async def start(dut, name, seed, **options):
    options.setdefault("watchdog", 3000)
    return await bring_up(dut, name, seed=seed, **options)


async def take_lock(env, client, target, limit=3000, **options):
    lock = env.read_lock(client, target, **options)
    await env.wait_done([lock], limit, f"client {client}'s read-lock of {target:#x}")
    assert lock.status == ST_OK, f"client {client}'s read-lock of {target:#x} answered {lock.status}"
    return lock


def unlock_after(env, lock, data, mask=FULL):
    """Queue the write-unlock once the read-lock's response has been seen."""
    return env.write_unlock(lock.client, lock.index, data, mask)


def release_slack(env, unlock):
    return env.model["qpc"].release_slack(unlock.txn)


@cocotb.test()
async def test_lock_unlock_hit(dut):
    """A read-lock of a resident line, owner reads and writes and the unlock all answer at t+5."""
    env = await start(dut, "test_lock_unlock_hit", 401)
    rng = random.Random(401)
    lines = [index(20 + client, 1) for client in range(NUM_CLIENTS)]
    await env.warm("qpc", lines)
    for client in range(NUM_CLIENTS):
        target = lines[client]
        lock = await take_lock(env, client, target, expect_fixed=True)
        owner = [env.write("qpc", client, target, random_entry(rng, "qpc"), random_mask(rng, "qpc")),
                 env.read("qpc", client, target)]
        await env.wait_done(owner, 100, "the owner's requests")
        unlock = env.write_unlock(client, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
        await env.wait_done([unlock], 100, "the write-unlock")
        after = env.read("qpc", (client + 1) % NUM_CLIENTS, target, expect_fixed=True)
        await env.wait_done([after], 100)
        assert all(p.txn.owner_request for p in owner), "the owner's requests were not judged owner requests"
        assert [p.latency for p in owner + [unlock, after]] == [5] * 4 and lock.latency == 5
        assert all(p.status == ST_OK for p in owner + [lock, unlock, after])
        assert after.rsp_data == unlock.rsp_data
    await env.final_check()


@cocotb.test()
async def test_lock_unlock_with_waiters(dut):
    """A read-lock that misses, five clients behind it; they answer after the unlock, in order, with its data."""
    env = await start(dut, "test_lock_unlock_with_waiters", 402)
    rng = random.Random(402)
    env.core.set_fixed_latency(300)
    for variant, set_index in (("behind the fill", 30), ("behind the held lock", 31)):
        target = index(set_index, 2)
        lock = env.read_lock(0, target, not_before=env.cycle + 3)
        if variant == "behind the held lock":
            await env.wait_done([lock], 1000)
        await env.cycles(4)
        waiters = []
        for client in range(1, NUM_CLIENTS):
            if client % 2:
                waiters.append(env.write("qpc", client, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"),
                                         not_before=env.cycle + client))
            else:
                waiters.append(env.read("qpc", client, target, not_before=env.cycle + client))
        await env.wait_done([lock], 1000, "the read-lock")
        assert lock.status == ST_OK and lock.latency > 5
        await env.cycles(20)
        assert not any(p.done for p in waiters), f"{variant}: a waiter was answered while the lock was held"
        unlock = env.write_unlock(0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
        await env.wait_done(waiters + [unlock], 500, f"{variant}: the waiters after the unlock")
        assert all(p.status == ST_OK for p in waiters)
        assert all(p.rsp_cycle > unlock.grant for p in waiters)
        released = unlock.txn.released
        assert [txn.client for txn in released] == [p.client for p in sorted(waiters, key=lambda p: p.grant)]
        slack = release_slack(env, unlock)
        env.record_figure(f"release after unlock, five waiters {variant}, worst (response - (t+4+n+3))",
                          max(slack), "<= 0", "cycles", max(slack) <= 0,
                          note="per n: " + " ".join(str(s) for s in slack))
        assert len(fills_of(env, target)) == 1
    await env.final_check()
    misses = [f["figure"] for f in env.figures if f["result"] != "pass"]
    assert not misses, f"targets missed: {misses}"


@cocotb.test()
async def test_lock_set_all_ways_locked(dut):
    """Four clients lock the four ways of a set; the next misses park while hits elsewhere stay at t+5."""
    env = await start(dut, "test_lock_set_all_ways_locked", 403)
    rng = random.Random(403)
    env.core.set_fixed_latency(150)
    set_index = 40
    resident = [index(41 + n, 0) for n in range(4)]
    await env.warm("qpc", resident)
    locks = [env.read_lock(client, index(set_index, 1 + client), not_before=env.cycle + 2 + client)
             for client in range(4)]
    await env.wait_done(locks, 1000, "the four locks")
    assert all(p.status == ST_OK for p in locks)

    parked = [env.read_lock(4, index(set_index, 5)), env.read_lock(5, index(set_index, 6))]
    first = env.cycle + 10
    hits = [env.read("qpc", n % NUM_CLIENTS, resident[n % 4], not_before=first + n, expect_fixed=True)
            for n in range(120)]
    hits += [env.write("qpc", n % NUM_CLIENTS, resident[n % 4], random_entry(rng, "qpc"), random_mask(rng, "qpc"),
                       not_before=first + 2 * n, expect_fixed=True) for n in range(30)]
    await env.wait_done(hits, 600, "the hits to other sets")
    await env.cycles(200)
    assert not any(p.done for p in parked), "a miss to a set with every way locked was answered"

    # Unlocking frees the ways one by one, and the parked read-locks take them
    unlocks = [env.write_unlock(lock.client, lock.index, random_entry(rng, "qpc"), random_mask(rng, "qpc"),
                                not_before=env.cycle + 40 * number) for number, lock in enumerate(locks)]
    await env.wait_done(unlocks + parked, 2000, "the unlocks and the parked read-locks")
    assert all(p.status == ST_OK for p in unlocks + parked)
    assert min(p.rsp_cycle for p in parked) > unlocks[0].grant
    more = [env.write_unlock(lock.client, lock.index, random_entry(rng, "qpc")) for lock in parked]
    await env.wait_done(more, 200)
    await env.final_check()


@cocotb.test()
async def test_lock_errors(dut):
    """Every lock rule broken gives ST_LOCK_ERR at t+5 and changes nothing; out-of-range locks give ST_RANGE_ERR."""
    env = await start(dut, "test_lock_errors", 404)
    rng = random.Random(404)
    env.core.set_fixed_latency(200)
    size = env.model["qpc"].table_size
    held, other, free = index(50, 1), index(51, 1), index(52, 1)
    await env.warm("qpc", [held, other, free])
    lock = await take_lock(env, 0, held, expect_fixed=True)

    errors = [env.read_lock(0, held), env.read_lock(0, other),
              env.write_unlock(1, held, random_entry(rng, "qpc")),
              env.write_unlock(2, free, random_entry(rng, "qpc")),
              env.write_unlock(0, other, random_entry(rng, "qpc"))]
    waiter = env.read("qpc", 3, held, not_before=env.cycle + 2)
    ranges = [env.read_lock(4, size), env.read_lock(4, (1 << 24) - 1),
              env.write_unlock(4, size + 5, random_entry(rng, "qpc")),
              env.write_unlock(0, size, random_entry(rng, "qpc"))]
    await env.wait_done(errors + ranges, 200, "the early statuses")
    assert [p.status for p in errors] == [ST_LOCK_ERR] * len(errors), [p.status for p in errors]
    assert [p.status for p in ranges] == [ST_RANGE_ERR] * len(ranges), [p.status for p in ranges]
    assert all(p.latency == 5 for p in errors + ranges)
    await env.cycles(30)
    assert not waiter.done, "client 0's lock was dropped by a failed unlock"

    # The lock and its record are intact, and a range error left client 4 without one
    unlock = env.write_unlock(0, held, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
    await env.wait_done([unlock, waiter], 200)
    assert unlock.status == ST_OK and waiter.status == ST_OK and waiter.rsp_data == unlock.rsp_data
    lock = await take_lock(env, 4, free, expect_fixed=True)
    unlock = env.write_unlock(4, free, random_entry(rng, "qpc"))
    await env.wait_done([unlock], 100)

    # The record counts from the grant, so a second read-lock behind a pending fill is refused
    pending = env.read_lock(5, index(53, 2))
    second = env.read_lock(5, index(54, 2), not_before=env.cycle + 4)
    await env.wait_done([pending, second], 1000)
    assert pending.status == ST_OK and pending.latency > 5
    assert second.status == ST_LOCK_ERR and second.latency == 5 and second.rsp_cycle < pending.rsp_cycle
    unlock = unlock_after(env, pending, random_entry(rng, "qpc"))
    await env.wait_done([unlock], 100)
    await env.final_check()


@cocotb.test()
async def test_lock_fill_error(dut):
    """A read-lock whose fill fails (SLVERR, then DECERR) and its waiters get ST_HOST_ERR and nobody holds the line."""
    env = await start(dut, "test_lock_fill_error", 405, strict_chains=True)
    rng = random.Random(405)
    env.core.set_fixed_latency(300)
    for number, resp in enumerate((AXI_SLVERR, AXI_DECERR)):
        target = index(60 + number, 3)
        env.core.inject("read", resp, env.line_matcher("qpc", target))
        begin = env.cycle + 3
        chain = [env.read_lock(0, target, not_before=begin),
                 env.read_lock(1, target, not_before=begin + 2),
                 env.read("qpc", 2, target, not_before=begin + 3),
                 env.write("qpc", 3, target, random_entry(rng, "qpc"), FULL, not_before=begin + 4),
                 env.write("qpc", 0, target, random_entry(rng, "qpc"), FULL, not_before=begin + 5)]
        await env.wait_done(chain, 1500, "the failed chain")
        assert [p.status for p in chain] == [ST_HOST_ERR] * len(chain), [p.status for p in chain]

        # Neither client holds a lock: both can lock again, and the line is fetched anew
        again = [env.read_lock(1, target), env.read_lock(0, index(62 + number, 3))]
        await env.wait_done(again, 1500)
        assert [p.status for p in again] == [ST_OK, ST_OK]
        assert len(fills_of(env, target)) == 2
        unlocks = [unlock_after(env, lock, random_entry(rng, "qpc")) for lock in again]
        await env.wait_done(unlocks, 200)
    await env.final_check()


@cocotb.test()
async def test_lock_poisoned_line(dut):
    """A read-lock of a line whose write-back failed gets ST_POISONED at t+5 and takes no lock."""
    env = await start(dut, "test_lock_poisoned_line", 406)
    rng = random.Random(406)
    env.core.set_fixed_latency(100)
    set_index = 70
    await fill_set_dirty(env, "qpc", set_index, [1, 2, 3, 4])
    victim = index(set_index, 1)
    env.core.inject("write", AXI_SLVERR, env.line_matcher("qpc", victim))
    miss = env.read("qpc", 5, index(set_index, 9))
    await env.wait_done([miss], 1000)
    await env.wait_for(lambda: any(w.line == victim and w.error for w in env.writeback_log if w.cache == "qpc"),
                       1000, "the failed write-back")
    await env.cycles(2)
    poisoned = [env.read_lock(2, victim, expect_fixed=True),
                env.read("qpc", 3, victim, expect_fixed=True)]
    await env.wait_done(poisoned, 100)
    assert [p.status for p in poisoned] == [ST_POISONED, ST_POISONED]
    lock = await take_lock(env, 2, index(71, 1))
    unlock = unlock_after(env, lock, random_entry(rng, "qpc"))
    stray = env.write_unlock(3, victim, random_entry(rng, "qpc"), expect_fixed=True)
    await env.wait_done([unlock, stray], 200)
    assert stray.status == ST_LOCK_ERR
    await env.final_check()


@cocotb.test()
async def test_lock_opcodes_other_ports(dut):
    """Lock opcodes on CQC, SRQC, MPT and MTT, write-unlock on a request port, others on the lanes: ST_UNSUPPORTED."""
    env = await start(dut, "test_lock_opcodes_other_ports", 407, watchdog=600)
    pendings = []
    for cache in OTHER_CACHES:
        cfg = CONFIGS[cache]
        for client in range(NUM_CLIENTS):
            target = cfg.line_from(80 + client, 1) << cfg.offset_bits
            for op in (OP_READ_LOCK, OP_WRITE_UNLOCK):
                pendings.append(env.submit(cache, client, op, target, mask=full_mask(cache), data=client + 1,
                                           expect_fixed=True))
    for client in range(NUM_CLIENTS):
        pendings.append(env.submit("qpc", client, OP_WRITE_UNLOCK, index(80 + client, 1), mask=FULL, data=client,
                                   expect_fixed=True))
        for op in (OP_READ_LOCK, OP_WRITE, 0, 9):
            pendings.append(env.submit("qpc", client, op, index(90 + client, 1), mask=FULL, data=client,
                                       lane="unlock", expect_fixed=True))
    await env.wait_done(pendings, 400, "the unsupported opcodes")
    assert {p.status for p in pendings} == {ST_UNSUPPORTED}
    assert not env.fill_log, "an unsupported opcode fetched a line"
    await env.final_check()


@cocotb.test()
async def test_lock_write_before_unlock(dut):
    """A read-lock that misses, the owner's write right behind it, then the unlock: the line ends with the unlock data."""
    env = await start(dut, "test_lock_write_before_unlock", 408)
    env.core.set_fixed_latency(250)
    for number, gap in enumerate((1, 2, 5, 40)):
        target = index(100 + number, 2)
        begin = env.cycle + 3
        lock = env.read_lock(0, target, not_before=begin)
        write = env.write("qpc", 0, target, 1, FULL, not_before=begin + gap)
        other = env.read("qpc", 1, target, not_before=begin + gap + 1)
        await env.wait_done([lock, write], 1000)
        assert lock.status == ST_OK and write.status == ST_OK and write.rsp_data == 1
        unlock = unlock_after(env, lock, 2)
        await env.wait_done([unlock, other], 300)
        assert unlock.rsp_data == 2 and other.rsp_data == 2, (unlock.rsp_data, other.rsp_data)
        later = env.read("qpc", 2, target)
        await env.wait_done([later], 100)
        assert later.rsp_data == 2
    await env.final_check()
    for number in range(4):
        line = index(100 + number, 2)
        held = env.core.memory.read(env.model["qpc"].line_address(line), QPC.line_bytes)
        assert int.from_bytes(held, "little") == 2, f"line {line:#x} ends as {int.from_bytes(held, 'little'):#x}"


@cocotb.test()
async def test_unlock_lane_with_retry_full(dut):
    """The owner's unlock is taken while every PID and retry slot waits on its lock and its request port is held."""
    env = await start(dut, "test_unlock_lane_with_retry_full", 409, watchdog=4000)
    rng = random.Random(409)
    env.core.set_fixed_latency(200)
    target, elsewhere = index(110, 1), index(111, 4)
    await take_lock(env, 0, target)
    begin = env.cycle + 2
    waiting = [env.read("qpc", 1 + n % 5, target, not_before=begin + n) for n in range(QPC.pids + QPC.retry_depth + 20)]
    await env.wait_for(lambda: any(p.grant for p in waiting) and env.cycle - max(p.grant or 0 for p in waiting) > 40,
                       800, "the grants to stop")
    granted = sum(p.grant is not None for p in waiting)
    dut._log.info(f"{granted} of {len(waiting)} requests behind the lock granted when the port stalled")
    assert granted >= QPC.pids and granted < len(waiting), "the PIDs and retry slots never ran out"

    blocked = env.read("qpc", 0, elsewhere, not_before=env.cycle + 2)
    unlock = env.write_unlock(0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"),
                              not_before=env.cycle + 2)
    await env.wait_done([unlock], 200, "the write-unlock with the retry queue full")
    assert unlock.status == ST_OK and unlock.latency == 5
    dut._log.info(f"unlock presented {unlock.presented}, granted {unlock.grant}; the read of another line "
                  f"{'granted ' + str(blocked.grant) if blocked.grant is not None else 'not yet granted'}")
    await env.wait_done(waiting + [blocked], 6000, "every request after the unlock")
    assert all(p.status == ST_OK for p in waiting + [blocked])
    await env.final_check()


@cocotb.test()
async def test_unlock_chained_write_set_full(dut):
    """An unlock with a chained write while the set's other ways are fill-pending, then a miss to the set."""
    env = await start(dut, "test_unlock_chained_write_set_full", 410, watchdog=4000)
    rng = random.Random(410)
    env.core.set_fixed_latency(100)
    distances = []
    for delay in range(6):
        set_index = 120 + delay
        target = index(set_index, 1)
        lock = await take_lock(env, 0, target)
        for tag in (2, 3, 4):
            env.core.delay_reads(env.line_matcher("qpc", index(set_index, tag)), 1200)
        pending = [env.read("qpc", tag - 1, index(set_index, tag)) for tag in (2, 3, 4)]
        await env.wait_for(lambda: all(("qpc", index(set_index, tag)) in env.axi.reads_by_line for tag in (2, 3, 4)),
                           200, "the other ways pending")
        chained = env.write("qpc", 4, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
        await env.cycles(10)
        when = env.cycle + 2
        unlock = env.write_unlock(0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"), not_before=when)
        miss = env.write("qpc", 5, index(set_index, 9), random_entry(rng, "qpc"), FULL, not_before=when + delay)
        await env.wait_done([chained, unlock, miss] + pending, 3000, f"the set with the miss {delay} cycles behind")
        distances.append(miss.grant - unlock.grant)
        check = env.read("qpc", 1, target)
        await env.wait_done([check], 2000)
        assert all(p.status == ST_OK for p in [chained, unlock, miss, check])
    dut._log.info(f"miss grant minus unlock grant: {distances}")
    assert {1, 2, 3} <= set(distances), f"the miss did not land in the unlock's walk: {distances}"
    await env.final_check()


@cocotb.test()
async def test_lock_pid_exhaustion(dut):
    """Every PID and retry slot taken by requests chained behind one lock on a miss, then the unlock."""
    env = await start(dut, "test_lock_pid_exhaustion", 411, watchdog=4000)
    rng = random.Random(411)
    env.core.set_fixed_latency(600)
    target = index(130, 5)
    lock, waiting = await lock_with_every_pid_waiting(env, rng, target)
    unlock = env.write_unlock(0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
    await env.wait_done(waiting + [unlock], 6000, "the requests behind the lock")
    assert unlock.latency == 5 and all(p.status == ST_OK for p in waiting)
    assert len(fills_of(env, target)) == 1
    await env.final_check()


@cocotb.test()
async def test_lock_in_chain_owner_entries(dut):
    """A read-lock chained behind a fill takes the lock; its owner's later entries are served, others stay behind it."""
    env = await start(dut, "test_lock_in_chain_owner_entries", 412)
    rng = random.Random(412)
    env.core.set_fixed_latency(300)
    for number, behind in enumerate(("fill", "lock")):
        target = index(140 + number, 2)
        begin = env.cycle + 3
        if behind == "fill":
            head = env.read("qpc", 0, target, not_before=begin)
        else:
            head = await take_lock(env, 0, target)
            begin = env.cycle + 3
        owner = env.read_lock(1, target, not_before=begin + 2)
        others = [env.write("qpc", 2, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"), not_before=begin + 3),
                  env.read("qpc", 3, target, not_before=begin + 6)]
        own = [env.write("qpc", 1, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"), not_before=begin + 4),
               env.read("qpc", 1, target, not_before=begin + 5)]
        if behind == "lock":
            await env.cycles(20)
            first_unlock = env.write_unlock(0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
            await env.wait_done([first_unlock], 100)

        # The owner waits for its own entries before it unlocks
        await env.wait_done([head, owner] + own, 1500, f"behind the {behind}: the new owner's entries")
        assert all(p.status == ST_OK for p in [head, owner] + own)
        await env.cycles(20)
        assert not any(p.done for p in others), f"behind the {behind}: another client passed the new lock"
        unlock = env.write_unlock(1, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
        await env.wait_done(others + [unlock], 300)
        assert all(p.rsp_cycle > unlock.grant for p in others)
    await env.final_check()


@cocotb.test()
async def test_release_after_unlock_bound(dut):
    """With the release engine idle, the nth request behind a lock is at its port by t+4+n+3, for one to five and ten."""
    env = await start(dut, "test_release_after_unlock_bound", 413)
    rng = random.Random(413)
    lines = [index(150 + n, 1) for n in range(1, 6)] + [index(156, 1)]
    await env.warm("qpc", lines)
    for count, target in zip((1, 2, 3, 4, 5, 10), lines):
        for kind in ("reads", "writes"):
            await take_lock(env, 0, target, expect_fixed=True)
            begin = env.cycle + 2
            clients = [1 + n % 5 for n in range(count)]
            if kind == "reads":
                waiters = [env.read("qpc", client, target, not_before=begin + n) for n, client in enumerate(clients)]
            else:
                waiters = [env.write("qpc", client, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"),
                                     not_before=begin + n) for n, client in enumerate(clients)]
            await env.cycles(count + 20)
            unlock = env.write_unlock(0, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
            await env.wait_done(waiters + [unlock], 200, f"{count} {kind} behind the lock")
            slack = release_slack(env, unlock)
            env.record_figure(f"release after unlock, {count} {kind}, worst (response - (t+4+n+3))", max(slack),
                              "<= 0", "cycles", max(slack) <= 0, note="per n: " + " ".join(str(s) for s in slack))
            await env.cycles(10)
    await env.final_check()
    misses = [f["figure"] for f in env.figures if f["result"] != "pass"]
    assert not misses, f"targets missed: {misses}"


@cocotb.test()
async def test_lock_contention_stream(dut):
    """Every client locks, increments send_psn and unlocks hot lines under back-pressure and a 50% miss background."""
    env = await start(dut, "test_lock_contention_stream", 414, watchdog=4000)
    rng = random.Random(414)
    env.host.set_backpressure(0.1)
    env.set_all_response_ready(0.6)
    hot = [index(160, 1), index(160, 2), index(161, 1)]
    initial = {line: (int.from_bytes(env.core.memory.read(env.model["qpc"].line_address(line), QPC.line_bytes),
                                     "little") >> PSN_SHIFT) & ((1 << PSN_BITS) - 1) for line in hot}
    increments = {line: 0 for line in hot}

    def increment(lock):
        # The new send_psn goes in its three bytes and nothing else
        line = lock.index
        increments[line] += 1
        psn = ((lock.rsp_data >> PSN_SHIFT) + 1) & ((1 << PSN_BITS) - 1)
        return psn << PSN_SHIFT, PSN_MASK

    warm = [index(170 + n, 0) for n in range(8)]
    await env.warm("qpc", warm)
    rounds = 25
    background = []

    async def misses_and_hits():
        # Half the background misses on lines never used before, half hits the warm lines
        for n in range(800):
            await env.cycles(1 + rng.randrange(2))
            client = n % NUM_CLIENTS
            target = index(200 + n % 200, 3 + n // 200) if rng.random() < 0.5 else rng.choice(warm)
            if rng.random() < 0.4:
                background.append(env.write("qpc", client, target, random_entry(rng, "qpc"),
                                            random_mask(rng, "qpc")))
            else:
                background.append(env.read("qpc", client, target))

    tasks = [cocotb.start_soon(lock_client(env, client, hot, random.Random(414 + client), rounds, update=increment,
                                           gap=(0, 12), hold=(0, 6), protect=PSN_MASK))
             for client in range(NUM_CLIENTS)]
    tasks.append(cocotb.start_soon(misses_and_hits()))
    for task in tasks:
        await task
    assert sum(increments.values()) == rounds * NUM_CLIENTS, increments

    env.set_all_response_ready(1.0)
    finals = [env.read("qpc", 0, line) for line in hot]
    await env.wait_done(finals + background, 8000, "the final reads")
    for line, final in zip(hot, finals):
        psn = (final.rsp_data >> PSN_SHIFT) & ((1 << PSN_BITS) - 1)
        expected = (initial[line] + increments[line]) & ((1 << PSN_BITS) - 1)
        assert psn == expected, f"line {line:#x}: send_psn {psn:#x}, expected {expected:#x} after {increments[line]}"
    dut._log.info(f"increments per hot line: {increments}")
    await env.final_check()


@cocotb.test()
async def test_lock_interface_example(dut):
    """The Locks example of the Interface document, with cycles counted from the read-lock's grant."""
    env = await start(dut, "test_lock_interface_example", 417)
    rng = random.Random(417)
    target = 5
    await env.warm("qpc", [target])
    begin = env.cycle + 4
    lock = env.read_lock(0, target, not_before=begin, expect_fixed=True)
    waiter = env.write("qpc", 1, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"), not_before=begin + 2)
    owner = env.write("qpc", 0, target, random_entry(rng, "qpc"), FULL, not_before=begin + 4)
    unlock = env.write_unlock(0, target, random_entry(rng, "qpc"), FULL, not_before=begin + 10)
    await env.wait_done([lock, waiter, owner, unlock], 200)
    grants = [p.grant - lock.grant for p in (waiter, owner, unlock)]
    assert grants == [2, 4, 10], f"grants at {grants} after the read-lock's, the example has 2, 4 and 10"
    assert lock.latency == 5 and owner.latency == 5 and unlock.latency == 5
    assert waiter.rsp_cycle <= unlock.grant + 8, f"the waiting write answered {waiter.rsp_cycle - unlock.grant} " \
        f"cycles after the unlock's grant, the example has 8 at most"
    await env.final_check()


@cocotb.test()
async def test_owner_request_during_lock_walk(dut):
    """A read-lock handed the lock by an unlock's walk: its owner's read granted during the walk sees no later write.

    The queued requests join while the first lock is held on a resident line,
    or while the first read-lock still waits for its fill, and the first owner
    unlocks 20 cycles after its lock's response or in the next cycle.
    """
    env = await start(dut, "test_owner_request_during_lock_walk", 418)
    rng = random.Random(418)
    env.core.set_fixed_latency(150)
    seen = {}
    variants = [("lock held", 20), ("fill pending", 20), ("lock held", 1), ("fill pending", 1), ("no PID", 20)]
    for number, (joined, hold) in enumerate(variants):
        for delay in range(1, 13):
            target = index(200 + delay, 1 + number)
            if joined != "fill pending":
                await env.warm("qpc", [target])
                first = await take_lock(env, 0, target, expect_fixed=True)
                begin = env.cycle + 2
            else:
                begin = env.cycle + 2
                first = env.read_lock(0, target, not_before=begin)
                begin += 3
            queued = [env.read_lock(5, target, not_before=begin),
                      env.read("qpc", 2, target, not_before=begin + 1),
                      env.write("qpc", 4, target, random_entry(rng, "qpc"), FULL, not_before=begin + 2)]
            data = random_entry(rng, "qpc")
            if hold == 1 and not first.done:
                unlocks = unlock_on_response(env, first, data, FULL)
                await env.wait_done([first], 500, "the first read-lock")
                unlock = unlocks[0]
                when = first.rsp_cycle + 1
            else:
                await env.wait_done([first], 500, "the first read-lock")
                if joined == "no PID":
                    # Misses to other lines take every PID for 400 cycles, so the owner's read waits for one
                    lines = [index(300 + n % 150, 5 + delay + 20 * (n // 150)) for n in range(QPC.pids)]
                    env.core.delay_reads(lambda burst: True, 400, count=QPC.pids)
                    blockers = [env.read("qpc", 1 + 2 * (n % 2), line) for n, line in enumerate(lines)]
                    await env.wait_for(lambda: sum(p.grant is not None for p in blockers) == QPC.pids, 400,
                                       "the misses that take every PID")
                    queued += blockers
                when = env.cycle + hold
                unlock = env.write_unlock(0, target, data, FULL, not_before=when)
            owner_read = env.read("qpc", 5, target, not_before=when + delay)
            queued.append(env.read("qpc", 0, target, not_before=when + delay + 1))
            await env.wait_done([unlock, queued[0]], 200, "the unlock and the new owner's read-lock")
            second = env.write_unlock(5, target, random_entry(rng, "qpc"), FULL)
            await env.wait_done(queued + [owner_read, second], 1500,
                                f"{joined}, unlock {hold} after the lock: the owner's read {delay} cycles after it")
            seen.setdefault(f"{joined}, {hold}", []).append((owner_read.grant - unlock.grant, owner_read.latency))
            assert owner_read.status == ST_OK
    dut._log.info(f"owner read: grant after the unlock's, latency: {seen}")
    await env.final_check()


@cocotb.test()
async def test_lock_waiting_on_failed_writeback(dut):
    """A read-lock that waits for its line's write-back, with requests behind it, and the B fails: all are poisoned."""
    env = await start(dut, "test_lock_waiting_on_failed_writeback", 419, strict_chains=True)
    rng = random.Random(419)
    env.core.set_fixed_latency(100)
    for number, head in enumerate(("write", "read-lock")):
        set_index = 240 + number
        await fill_set_dirty(env, "qpc", set_index, [1, 2, 3, 4])
        victim = index(set_index, 1)
        hold = env.core.hold_writes(env.line_matcher("qpc", victim))
        env.core.inject("write", AXI_SLVERR, env.line_matcher("qpc", victim))
        miss = env.read("qpc", 3, index(set_index, 9))
        await env.wait_for(lambda: ("qpc", victim) in env.axi.writes_by_line, 1500, "the write-back")
        await env.cycles(10)
        waiting = [env.write("qpc", 1, victim, random_entry(rng, "qpc"), FULL)] if head == "write" else []
        waiting += [env.read_lock(5, victim, not_before=env.cycle + 2),
                    env.read("qpc", 0, victim, not_before=env.cycle + 4),
                    env.read("qpc", 5, victim, not_before=env.cycle + 6)]
        await env.cycles(30)
        env.core.release(hold)
        await env.wait_for(lambda: ("qpc", victim) not in env.axi.writes_by_line, 1500, "the failed B")
        await env.cycles(2)
        later = [env.read("qpc", 2, victim, expect_fixed=True), env.read_lock(4, victim, expect_fixed=True)]
        await env.wait_done(waiting + [miss] + later, 1500, f"{head} first: the requests waiting on the failed B")
        assert [p.status for p in waiting + later] == [ST_POISONED] * len(waiting + later), \
            [p.status for p in waiting + later]
        lock = await take_lock(env, 5, index(set_index + 5, 1))
        unlock = unlock_after(env, lock, random_entry(rng, "qpc"))
        await env.wait_done([unlock], 100)
    await env.final_check()


@cocotb.test()
async def test_lock_walk_owner_fifo_full(dut):
    """A read-lock taken by a walk while its client's FIFO is full; another client's miss is answered meanwhile.

    Client 0 holds its QPC response ready low and has three hits waiting, so
    the release engine finds no room for the read-lock's answer. The walk
    must park it in the line RAM and close, because the engine never waits
    for a client, and client 1's later miss is then released while client 0
    still takes nothing.
    """
    env = await start(dut, "test_lock_walk_owner_fifo_full", 420)
    rng = random.Random(420)
    env.core.set_fixed_latency(100)
    warm = [index(250 + n, 0) for n in range(3)]
    await env.warm("qpc", warm)
    for number in range(3):
        target, other = index(253 + number, 1), index(253 + number, 2)
        env.set_response_ready("qpc", 0, 0.0)
        begin = env.cycle + 2
        lock = env.read_lock(0, target, not_before=begin)
        hits = [env.read("qpc", 0, line, not_before=begin + 2 + n) for n, line in enumerate(warm)]
        miss = env.read("qpc", 1, other, not_before=begin + 20 + 10 * number)

        # Client 1's fill lands about 20 cycles after the read-lock's
        await env.wait_done([miss], 600, "client 1's miss while client 0 takes nothing")
        assert miss.status == ST_OK
        assert not lock.done and not any(p.done for p in hits), "client 0 took a response with its ready low"
        await env.cycles(20)

        env.set_response_ready("qpc", 0, 1.0)
        await env.wait_done([lock] + hits, 200, "client 0's responses once it takes them again")
        assert lock.status == ST_OK and all(p.status == ST_OK for p in hits)
        unlock = unlock_after(env, lock, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
        await env.wait_done([unlock], 100)
        assert unlock.status == ST_OK
    await env.final_check()


# Write-unlocks sent before the client's read-lock is answered

ECC_SETTLE = 40


def background(env, rng, lines, begin, count=12):
    """Hits of the other clients on their own resident lines from the cycle after the read-lock, each due at t+5."""
    clients = (1, 2, 4)
    return [env.read("qpc", clients[n % len(clients)], lines[n % len(lines)], not_before=begin + 1 + n,
                     expect_fixed=True) for n in range(count)]


async def check_still_locked(env, rng, lock, early, waiter, others, what):
    """The early unlock wrote nothing and the lock holds until a proper unlock, which the waiter then sees."""
    assert early.status == ST_LOCK_ERR and early.latency == 5, \
        f"{what}: early unlock {early.status} at t+{early.latency}, expected ST_LOCK_ERR at t+5"
    assert lock.status == ST_OK, f"{what}: read-lock answered {lock.status}"
    assert all(p.status == ST_OK and p.latency == 5 for p in others), \
        f"{what}: other clients' hits {[(p.status, p.latency) for p in others]}"
    await env.cycles(30)
    assert not waiter.done, f"{what}: client {waiter.client}'s read was answered while the lock should be held"
    unlock = env.write_unlock(lock.client, lock.index, random_entry(rng, "qpc"), FULL)
    await env.wait_done([unlock, waiter], 300, f"{what}: the proper unlock and the waiter")
    assert unlock.status == ST_OK and unlock.latency == 5, f"{what}: proper unlock {unlock.status}"
    assert waiter.status == ST_OK and waiter.rsp_data == unlock.rsp_data == unlock.data, \
        f"{what}: the waiter did not see the proper unlock's data"
    assert waiter.rsp_cycle > unlock.grant


@cocotb.test()
async def test_early_unlock_hit(dut):
    """A read-lock that hits and its client's write-unlock granted one, two, three and five cycles later."""
    env = await start(dut, "test_early_unlock_hit", 431)
    rng = random.Random(431)
    targets = [index(140 + n, 1) for n in range(4)]
    others = [index(150 + n, 1) for n in range(4)]
    await env.warm("qpc", targets + others)
    for number, gap in enumerate((1, 2, 3, 5)):
        target = targets[number]
        client = number % 2 * 5
        what = f"unlock {gap} cycles after the read-lock"
        begin = env.cycle + 3
        lock = env.read_lock(client, target, not_before=begin, expect_fixed=True)
        early = env.write_unlock(client, target, random_entry(rng, "qpc"), FULL, not_before=begin + gap)
        hits = background(env, rng, others, begin)
        waiter = env.read("qpc", 3, target, not_before=begin + 6)
        await env.wait_done([lock, early] + hits, 200, what)
        assert early.grant - lock.grant == gap, f"{what}: granted {early.grant - lock.grant} cycles apart"
        assert lock.latency == 5 and early.grant <= lock.rsp_cycle
        await check_still_locked(env, rng, lock, early, waiter, hits, what)
    await env.final_check()


@cocotb.test()
async def test_early_unlock_miss(dut):
    """A read-lock that misses and its client's write-unlock granted before the fill, at t+2 and at t+20."""
    env = await start(dut, "test_early_unlock_miss", 432)
    rng = random.Random(432)
    env.core.set_fixed_latency(200)
    others = [index(160 + n, 1) for n in range(4)]
    await env.warm("qpc", others)
    for number, gap in enumerate((2, 20)):
        target = index(170 + number, 2)
        client = number * 5
        what = f"unlock {gap} cycles after a read-lock that misses"
        begin = env.cycle + 3
        lock = env.read_lock(client, target, not_before=begin)
        early = env.write_unlock(client, target, random_entry(rng, "qpc"), FULL, not_before=begin + gap)
        hits = background(env, rng, others, begin)
        waiter = env.read("qpc", 3, target, not_before=begin + gap + 2)
        await env.wait_done([early] + hits, 200, what)
        assert early.grant - lock.grant == gap, f"{what}: granted {early.grant - lock.grant} cycles apart"
        assert not any(read.line == target for read in env.fill_log if read.cache == "qpc"), \
            f"{what}: the fill ended before the unlock"
        await env.wait_done([lock], 1000, f"{what}: the read-lock")
        assert lock.latency > 5 and lock.rsp_cycle > early.rsp_cycle
        await check_still_locked(env, rng, lock, early, waiter, hits, what)
    await env.final_check()


@cocotb.test()
async def test_early_unlock_double_bit(dut):
    """A read-lock hit that finds a double-bit error in a clean line, and its client's unlock one cycle later.

    The read-lock gives its lock back at S4, in the cycle the unlock is at S3,
    and is answered ST_OK after a refetch. The unlock gets ST_LOCK_ERR.
    """
    env, inject = await ecc_bring_up(dut, "test_early_unlock_double_bit", seed=433)
    rng = random.Random(433)
    set_index = 180
    line = index(set_index, 1)
    warm = env.read("qpc", 0, line)
    await env.wait_done([warm], 3000, "bringing the line in")
    await env.cycles(ECC_SETTLE)
    await at_falling_edge(env)
    inject.flip_data("qpc", set_index, 0, rng.randrange(granules("qpc")), rng.sample(range(DATA_LAYOUT.width), 2))
    env.model["qpc"].ecc_refetch(line)
    begin = env.cycle + 3
    lock = env.read_lock(4, line, not_before=begin)
    early = env.write_unlock(4, line, random_entry(rng, "qpc"), FULL, not_before=begin + 1)
    waiter = env.read("qpc", 3, line, not_before=begin + 6)
    await env.wait_done([lock, early], 3000, "the read-lock and the early unlock")
    assert early.grant - lock.grant == 1, f"granted {early.grant - lock.grant} cycles apart"
    assert lock.latency > 5, "the read-lock was not refetched"
    await clear_errors(env)
    await check_still_locked(env, rng, lock, early, waiter, [], "unlock one cycle after a read-lock that refetches")
    await env.final_check()
