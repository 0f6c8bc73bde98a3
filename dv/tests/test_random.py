"""Random mixes on fixed seeds over all five caches."""

import random

import cocotb
import xlate_scenarios

from counters import check_counters
import sb_coverage as coverage
from maint_driver import MaintDriver
from scenarios import bring_up, conflict_lines, live_traffic, lock_client, random_entry, random_mask, random_traffic
from sb_types import (
    AXI_DECERR, AXI_SLVERR, CONFIGS, NUM_CLIENTS, OP_FLUSH, OP_FORCE_UNLOCK, OP_WRITEBACK, ST_LOCK_ERR, ST_OK,
)

CACHES = list(CONFIGS)


async def random_mix(dut, name, seed, count, errors=False):
    env = await bring_up(dut, name, seed=seed, watchdog=3000)
    rng = random.Random(seed)
    env.host.set_backpressure(0.2)
    env.set_all_response_ready(0.7)
    if errors:
        # About one fill in thirty and one write-back in fifty fail
        env.core.inject("read", AXI_SLVERR, lambda burst: rng.random() < 0.02, count=1000)
        env.core.inject("read", AXI_DECERR, lambda burst: rng.random() < 0.015, count=1000)
        env.core.inject("write", AXI_SLVERR, lambda burst: rng.random() < 0.02, count=1000)
    for cache in CACHES:
        lines = conflict_lines(cache, 6, 7, first_set=rng.randrange(8)) + [CONFIGS[cache].line_from(90, 1)]
        random_traffic(env, cache, rng, count, lines, write_ratio=0.45, gap=(0, 4))
    await env.final_check()
    await check_counters(env)
    return env


@cocotb.test()
async def test_random_mix_seed1(dut):
    """Reads and writes from six clients per cache over a few crowded sets, with backpressure everywhere."""
    await random_mix(dut, "test_random_mix_seed1", 101, 250)


@cocotb.test()
async def test_random_mix_seed2(dut):
    """The same mix on another seed."""
    await random_mix(dut, "test_random_mix_seed2", 202, 250)


@cocotb.test()
async def test_random_mix_translation(dut):
    """The mix with translations and doorbell hints, while clients write the walked MPT and MTT entries."""
    env = await xlate_scenarios.translation_mix(dut, "test_random_mix_translation", 404, 200)
    await check_counters(env)


@cocotb.test()
async def test_random_mix_translation_errors(dut):
    """The translation mix on another seed with SLVERR and DECERR on some MPT and MTT fills."""
    env = await xlate_scenarios.translation_mix(dut, "test_random_mix_translation_errors", 505, 200, errors=True)
    await check_counters(env)
    failed = [p for p in env.xlate.port.completed if p.status == xlate_scenarios.XL_HOST_ERR]
    assert failed, "no translation ended with XL_HOST_ERR"


@cocotb.test()
async def test_random_mix_errors(dut):
    """The mix with SLVERR and DECERR on some fills and SLVERR on some write-backs."""
    await random_mix(dut, "test_random_mix_errors", 303, 200, errors=True)


async def random_lock_mix(dut, name, seed, count, rounds, errors=False):
    """The random mix with every QPC client also locking, changing and unlocking lines of the crowded sets."""
    env = await bring_up(dut, name, seed=seed, watchdog=3000)
    rng = random.Random(seed)
    env.host.set_backpressure(0.2)
    env.set_all_response_ready(0.7)
    if errors:
        env.core.inject("read", AXI_SLVERR, lambda burst: rng.random() < 0.03, count=1000)
        env.core.inject("write", AXI_SLVERR, lambda burst: rng.random() < 0.02, count=1000)
    lock_lines = []
    tasks = []
    for cache in CACHES:
        lines = conflict_lines(cache, 4, 7, first_set=rng.randrange(8))
        if cache == "qpc":
            lock_lines = lines[:10]
        tasks.append(cocotb.start_soon(live_traffic(env, cache, random.Random(rng.random()), count, lines,
                                                    write_ratio=0.45, gap=(0, 4))))
    tasks += [cocotb.start_soon(lock_client(env, client, lock_lines, random.Random(seed * 7 + client), rounds,
                                            gap=(0, 40), hold=(0, 15)))
              for client in range(NUM_CLIENTS)]
    for task in tasks:
        await task
    await env.final_check()
    await check_counters(env)
    return env


@cocotb.test()
async def test_random_mix_locks(dut):
    """Six QPC clients lock, change and unlock crowded lines in the middle of the random mix."""
    await random_lock_mix(dut, "test_random_mix_locks", 404, 200, 10)


@cocotb.test()
async def test_random_mix_locks_errors(dut):
    """The lock mix with SLVERR on some fills and write-backs, so some read-locks fail or find poisoned lines."""
    await random_lock_mix(dut, "test_random_mix_locks_errors", 505, 150, 8, errors=True)


async def hot_lock_mix(dut, name, seed, errors):
    """Locks, owner requests and plain traffic crowded on twelve QPC lines of two sets, with slow response ports."""
    env = await bring_up(dut, name, seed=seed, watchdog=4000)
    rng = random.Random(seed)
    env.host.set_backpressure(0.3)
    env.set_all_response_ready(0.3 + 0.1 * (seed % 4))
    if errors:
        env.core.inject("read", AXI_SLVERR, lambda burst: rng.random() < 0.05, count=1000)
        env.core.inject("write", AXI_SLVERR, lambda burst: rng.random() < 0.03, count=1000)
    lines = conflict_lines("qpc", 2, 6, first_set=rng.randrange(8))
    tasks = [cocotb.start_soon(live_traffic(env, "qpc", random.Random(seed + 99), 400, lines, write_ratio=0.5,
                                            gap=(0, 1)))]
    tasks += [cocotb.start_soon(lock_client(env, client, lines[:3 + seed % 3], random.Random(seed * 7 + client), 15,
                                            gap=(0, 8), hold=(0, 30), owner_ops=0.8))
              for client in range(NUM_CLIENTS)]
    for task in tasks:
        await task
    await env.final_check()
    await check_counters(env)


@cocotb.test()
async def test_random_mix_locks_hot(dut):
    """Every QPC client locking three hot lines among plain traffic to the same two sets, no host errors."""
    await hot_lock_mix(dut, "test_random_mix_locks_hot", 24, errors=False)


@cocotb.test()
async def test_random_mix_locks_hot_errors(dut):
    """The hot lock mix with SLVERR on some fills and write-backs, so read-locks wait on failed write-backs."""
    await hot_lock_mix(dut, "test_random_mix_locks_hot_errors", 31, errors=True)


@cocotb.test()
async def test_random_mix_locks_long_hold(dut):
    """Locks held for 20 to 300 cycles on four hot lines while plain QPC traffic, 80% misses, keeps every PID busy."""
    env = await bring_up(dut, "test_random_mix_locks_long_hold", seed=61, watchdog=5000)
    rng = random.Random(61)
    env.host.set_backpressure(0.2)
    env.set_all_response_ready(0.6)
    env.core.inject("read", AXI_SLVERR, lambda burst: rng.random() < 0.04, count=1000)
    env.core.inject("write", AXI_SLVERR, lambda burst: rng.random() < 0.04, count=1000)
    hot = conflict_lines("qpc", 2, 5, first_set=rng.randrange(8))
    fresh = [CONFIGS["qpc"].line_from(100 + n % 300, 1 + n // 300) for n in range(1200)]
    tasks = [cocotb.start_soon(live_traffic(env, "qpc", random.Random(66), 700, hot * 30 + fresh, write_ratio=0.4,
                                            gap=(0, 0)))]
    tasks += [cocotb.start_soon(lock_client(env, client, hot[:4], random.Random(183 + client), 6, gap=(0, 60),
                                            hold=(20, 300), owner_ops=0.9))
              for client in range(NUM_CLIENTS)]
    for task in tasks:
        await task
    await env.final_check()
    await check_counters(env)


async def maintenance_mix(dut, name, seed, count, commands, errors=False):
    """The random mix on every cache while the driver queues invalidates, write back all and flush all."""
    # A flush of every MTT line takes a few thousand cycles with no grant seen at the ports
    env = await bring_up(dut, name, seed=seed, watchdog=12000)
    maint = MaintDriver(env)
    rng = random.Random(seed)
    env.host.set_backpressure(0.2)
    env.set_all_response_ready(0.7)
    env.core.write_order = "random"
    if errors:
        env.core.inject("write", AXI_SLVERR, lambda burst: rng.random() < 0.03, count=1000)
    crowded = {}
    tasks = []
    for cache in CACHES:
        crowded[cache] = conflict_lines(cache, 4, 7, first_set=rng.randrange(8))
        tasks.append(cocotb.start_soon(live_traffic(env, cache, random.Random(rng.random()), count, crowded[cache],
                                                    write_ratio=0.45, gap=(0, 4))))

    # One command at a time, each checked as it completes
    for _ in range(commands):
        await env.cycles(rng.randrange(20, 300))
        cache = rng.choice(CACHES)
        cfg = CONFIGS[cache]
        kind = rng.random()
        dut._log.info(f"cycle {env.cycle}: queueing a command to {cache}, draw {kind:.2f}")
        if kind < 0.4:
            command = await maint.invalidate(cache, rng.choice(crowded[cache]) << cfg.offset_bits)
        elif kind < 0.6:
            lines = sorted(rng.sample(crowded[cache], 2))
            command = await maint.invalidate(cache, lines[0] << cfg.offset_bits,
                                             (lines[1] << cfg.offset_bits) + cfg.entries_per_line - 1)
        elif kind < 0.8:
            command = await maint.writeback_all(cache)
        else:
            command = await maint.flush_all(cache)
        coverage.maint_case_event("under random traffic")
        dut._log.info(f"{command.command.describe()}, {len(command.command.lines)} lines known to the model")
        status = await maint.wait(command, limit=30000, poll=8)
        dut._log.info(f"{command.command.describe()}: completion {status} seen in cycle {command.done_cycle}")
        if not errors:
            assert status == ST_OK, f"{command.command.describe()}: status {status}"
        problems = maint.host_problems(command) if command.op in (OP_WRITEBACK, OP_FLUSH) else []
        assert not problems, problems[0]
    for task in tasks:
        await task

    # Quiet, then a flush of every cache must leave the host equal to the model
    await env.drain(30000)
    for cache in CACHES:
        command = await maint.flush_all(cache)
        await maint.wait(command, limit=30000)
        problems = maint.host_problems(command)
        assert not problems, problems[0]
    await env.final_check()
    return env


@cocotb.test()
async def test_random_mix_maintenance(dut):
    """Random traffic on every cache with invalidates, ranges, write back all and flush all in between."""
    await maintenance_mix(dut, "test_random_mix_maintenance", 606, 300, 25)


@cocotb.test()
async def test_random_mix_maintenance_errors(dut):
    """The maintenance mix with SLVERR on some write-backs, so commands complete HOST_ERR and drop poisoned lines."""
    await maintenance_mix(dut, "test_random_mix_maintenance_errors", 707, 250, 25, errors=True)


class LockBoard:
    """Locks the clients hold and the forced unlock the driver has in flight, shared so that neither races the other.

    A forced unlock is placed in the model when it is queued, so the owner
    must send nothing to its line until the command has completed, and no
    read-lock may reach a line whose forced unlock finds it unlocked.
    """

    def __init__(self):
        self.held = {}
        self.locking = {}
        self.forcing = None
        self.forced = {}
        self.stale_unlocks = []
        self.releases = 0
        self.quiet = set()
        self.stop = False

    def describe(self, env, line):
        qpc = env.model["qpc"]
        state = qpc.lines.get(line)
        text = f"held {self.held}, locking {self.locking}, forcing {self.forcing}"
        if state is not None:
            text += (f"; model owner {state.owner}, holder {state.holder}, lock "
                     f"{state.lock_txn.describe() if state.lock_txn else None}, "
                     f"{len(state.deferred)} deferred, {len(state.effect)} unresolved")
        unlocks = [(client, pending.index, pending.grant) for client in range(NUM_CLIENTS)
                   for pending in list(env.unlocks.queues[client]) + [env.unlocks.current[client]]
                   if pending is not None]
        stuck = sorted((txn for tags in qpc.outstanding for txn in tags.values()), key=lambda txn: txn.grant)
        return text + (f"; unlocks waiting {unlocks}, lock records {qpc.lock_record}; {len(stuck)} qpc requests "
                       f"unanswered, the oldest {[txn.describe() for txn in stuck[:6]]}")

    def frozen(self, client, line):
        return self.forcing is not None and self.forcing[0] == line and self.forcing[1] in (client, None)


async def guarded_traffic(env, board, cache, rng, lines, write_ratio=0.45, gap=(0, 4)):
    """Live random reads and writes, until the driver is done, that leave alone a line being forced from its owner.

    A client with two requests already waiting for their grant skips its
    turn, so that a read-lock handed to it later is not held behind a backlog
    while the locks slow the cache down.
    """
    cfg = CONFIGS[cache]
    port = env.requests[cache]
    pendings = []
    while not board.stop:
        await env.cycles(rng.randint(*gap) + 1)
        client = rng.randrange(NUM_CLIENTS)
        line = rng.choice(lines)
        if len(port.queues[client]) >= 2:
            continue
        if cache == "qpc" and board.forcing is not None and board.forcing[0] == line and board.forcing[1] == client:
            continue
        index = (line << cfg.offset_bits) | rng.randrange(cfg.entries_per_line)
        if rng.random() < write_ratio:
            pendings.append(env.write(cache, client, index, random_entry(rng, cache), random_mask(rng, cache)))
        else:
            pendings.append(env.read(cache, client, index))
    return pendings


async def board_lock_client(env, board, client, lines, rng, gap=(0, 40), hold=(5, 50), owner_ops=0.5, limit=20000):
    """A QPC client that locks, changes and unlocks lines until the driver is done, and sees its lock taken away."""
    done = []
    while not board.stop:
        await env.cycles(rng.randint(*gap))
        choices = [line for line in lines if line not in board.quiet
                   and (board.forcing is None or board.forcing[0] != line)]
        if not choices:
            await env.cycles(1)
            continue
        target = rng.choice(choices)
        board.locking[client] = target
        lock = env.read_lock(client, target)
        start = env.cycle
        while not lock.done:
            await env.cycles(1)
            if env.cycle - start > limit:
                env.fail(f"qpc client {client}'s read-lock of {target:#x} granted in cycle {lock.grant} was not "
                         f"answered within {limit} cycles; {board.describe(env, target)}")
        del board.locking[client]
        done.append(lock)
        if lock.status != ST_OK:
            continue
        assert target not in board.held, f"qpc client {client} took the lock of line {target:#x} in cycle " \
            f"{lock.rsp_cycle} while client {board.held.get(target)} held it"
        board.held[target] = client
        if rng.random() < owner_ops:
            if rng.random() < 0.5:
                done.append(env.read("qpc", client, target))
            else:
                done.append(env.write("qpc", client, target, random_entry(rng, "qpc"), random_mask(rng, "qpc")))
        await env.cycles(rng.randint(*hold))
        await env.wait_for(lambda: not board.frozen(client, target), limit,
                           f"the forced unlock of qpc line {target:#x} held by client {client}")

        # A lock the driver took away: the write-unlock must be refused
        if board.forced.get(client) == target:
            del board.forced[client]
            stale = env.write_unlock(client, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
            await env.wait_done([stale], limit, f"qpc client {client}'s unlock after a forced unlock")
            # The response port checks the t+5 timing itself, counting the cycles the client's ready was low
            assert stale.status == ST_LOCK_ERR, f"qpc client {client}: write-unlock of line {target:#x} after " \
                f"its forced unlock answered {stale.status}"
            board.stale_unlocks.append(stale)
            done.append(stale)
            continue
        del board.held[target]
        unlock = env.write_unlock(client, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"))
        done.append(unlock)
        await env.wait_for(lambda: unlock.grant is not None, limit, f"qpc client {client}'s write-unlock grant")
    return done


def owner_idle(env, client, line):
    """The client has no request of the line in flight or waiting for its grant, and no unlock waiting."""
    qpc = env.model["qpc"]
    port, lane = env.requests["qpc"], env.unlocks
    if any(txn.early is None and txn.line == line for txn in qpc.outstanding[client].values()):
        return False
    waiting = list(port.queues[client]) + [port.current[client]] + list(lane.queues[client])
    if any(pending is not None and pending.index >> qpc.cfg.offset_bits == line for pending in waiting):
        return False
    return lane.current[client] is None


def pick_force_target(env, board, rng, lines, free_line):
    """A held lock whose owner has nothing of its line in flight, or a line nobody holds or asks for."""
    qpc = env.model["qpc"]
    held = [(line, client) for line, client in sorted(board.held.items())
            if line in lines and owner_idle(env, client, line)]
    if held and not free_line:
        line, client = rng.choice(held)
        del board.held[line]
        board.forcing = (line, client)
        return line
    if not free_line:
        return None
    free = [line for line in lines if line not in board.held and line not in board.locking.values()
            and (line not in qpc.lines or qpc.lines[line].owner is None)]
    if not free:
        return None
    line = rng.choice(free)
    board.forcing = (line, None)
    return line


async def force_unlock(env, maint, board, rng, lines, free_line=False, limit=400):
    """Take a held lock away, waiting a while for one whose owner is idle, or force a line nobody holds."""
    target = pick_force_target(env, board, rng, lines, free_line)
    for _ in range(limit):
        if target is not None:
            break
        await env.cycles(1)
        target = pick_force_target(env, board, rng, lines, free_line)
    if target is None:
        return None
    owner = board.forcing[1]
    command = await maint.force_unlock(target)
    coverage.maint_case_event("under random traffic")
    await maint.wait(command, limit=30000, poll=8)
    if owner is not None:
        board.forced[owner] = target
        board.releases += 1
    board.forcing = None
    return command


async def quiesce(env, maint, board, rng, lines, limit=20000):
    """Keep the lock clients off the lines and release every lock on them, mostly by forced unlocks."""
    qpc = env.model["qpc"]
    board.quiet |= set(lines)
    start = env.cycle
    while True:
        busy = [line for line in lines if line in board.locking.values() or line in board.held
                or (line in qpc.lines and qpc.lines[line].owner is not None)]
        if not busy:
            return
        if env.cycle - start > limit:
            env.fail(f"qpc lines {[hex(line) for line in busy]} still locked {limit} cycles after the driver "
                     f"stopped locking them; {board.describe(env, busy[0])}")
        held = [line for line in busy if line in board.held and owner_idle(env, board.held[line], line)]
        if held and rng.random() < 0.7:
            await force_unlock(env, maint, board, rng, held)
        else:
            await env.cycles(1)


async def maintenance_lock_mix(dut, name, seed, commands, errors=False):
    """The maintenance mix with QPC clients locking crowded lines and the driver forcing some locks open.

    The driver must force the unlocks and quiesce the lock traffic of a QPC
    line before it invalidates the line or flushes QPC (Interface,
    Maintenance), so it makes the lock lines quiet first. Plain reads and
    writes to them go on.
    """
    env = await bring_up(dut, name, seed=seed, watchdog=12000)
    maint = MaintDriver(env)
    rng = random.Random(seed)
    board = LockBoard()
    env.host.set_backpressure(0.2)
    env.set_all_response_ready(0.7)
    env.core.write_order = "random"
    if errors:
        env.core.inject("write", AXI_SLVERR, lambda burst: rng.random() < 0.02, count=1000)
    crowded = {}
    tasks = []
    for cache in CACHES:
        crowded[cache] = conflict_lines(cache, 4, 7, first_set=rng.randrange(8))
        tasks.append(cocotb.start_soon(guarded_traffic(env, board, cache, random.Random(rng.random()),
                                                       crowded[cache])))
    lock_lines = crowded["qpc"][:10]
    tasks += [cocotb.start_soon(board_lock_client(env, board, client, lock_lines, random.Random(seed * 7 + client)))
              for client in range(NUM_CLIENTS)]

    for _ in range(commands):
        await env.cycles(rng.randrange(20, 200))
        kind = rng.random()
        if kind < 0.35:
            await force_unlock(env, maint, board, rng, lock_lines, free_line=rng.random() < 0.15)
            continue
        cache = "qpc" if kind < 0.6 else rng.choice(CACHES)
        cfg = CONFIGS[cache]
        if kind < 0.7:
            lines = [rng.choice(crowded[cache])]
        elif kind < 0.8:
            lines = sorted(rng.sample(crowded[cache], 2))
            lines = [line for line in crowded[cache] if lines[0] <= line <= lines[1]]
        else:
            lines = None
        # Write back all leaves locks alone, an invalidate or a flush of a lock line needs it quiet
        quiet = []
        if cache == "qpc" and (lines is not None or kind >= 0.9):
            quiet = [line for line in lock_lines if lines is None or line in lines]
        if quiet:
            await quiesce(env, maint, board, rng, quiet)
        if lines is not None:
            command = await maint.invalidate(cache, lines[0] << cfg.offset_bits,
                                             (lines[-1] << cfg.offset_bits) + cfg.entries_per_line - 1)
        elif kind < 0.9:
            command = await maint.writeback_all(cache)
        else:
            command = await maint.flush_all(cache)
        coverage.maint_case_event("under random traffic")
        dut._log.info(f"{command.command.describe()}, {len(command.command.lines)} lines known to the model, "
                      f"{len(quiet)} lock lines quiesced")
        status = await maint.wait(command, limit=30000, poll=8)
        board.quiet.clear()
        if not errors:
            assert status == ST_OK, f"{command.command.describe()}: status {status}"
        problems = maint.host_problems(command) if command.op in (OP_WRITEBACK, OP_FLUSH) else []
        assert not problems, problems[0]
    board.stop = True
    for task in tasks:
        await task
    assert board.releases and board.stale_unlocks, \
        f"{board.releases} forced unlocks took a lock away and {len(board.stale_unlocks)} stale unlocks followed"
    dut._log.info(f"{board.releases} locks forced open, {len(board.stale_unlocks)} stale unlocks refused")

    # Quiet, then a flush of every cache must leave the host equal to the model, line by line
    await env.drain(30000)
    for cache in CACHES:
        model = env.model[cache]
        command = await maint.flush_all(cache)
        await maint.wait(command, limit=30000)
        problems = maint.host_problems(command)
        assert not problems, problems[0]
        for line in sorted(model.lines):
            expected = model.expected_host(line)
            if expected is None:
                continue
            held = bytes(env.core.memory.read(model.line_address(line), model.cfg.line_bytes))
            assert held == expected, f"{cache} line {line:#x}: the host differs from the model after the last flush"
    await env.final_check()
    await check_counters(env)
    return env


@cocotb.test()
async def test_random_mix_forced_unlocks(dut):
    """Random traffic, six QPC clients locking crowded lines, and the driver's commands with forced unlocks among them."""
    await maintenance_lock_mix(dut, "test_random_mix_forced_unlocks", 808, 15)


@cocotb.test()
async def test_random_mix_forced_unlocks_errors(dut):
    """The same on another seed with SLVERR on 2% of write-backs, so some commands complete HOST_ERR."""
    await maintenance_lock_mix(dut, "test_random_mix_forced_unlocks_errors", 909, 15, errors=True)
