"""Stimulus shared by the top-level tests."""

import random

import sb_coverage as coverage
from env import Env
from sb_types import CONFIGS, NUM_CLIENTS, OP_READ, OP_WRITE, ST_OK


async def bring_up(dut, name, seed=1, bases=None, sizes=None, **options):
    env = Env(dut, seed=seed, name=name, **options)
    await env.start()
    await env.configure(bases, sizes)
    return env


def full_mask(cache):
    return (1 << CONFIGS[cache].entry_bytes) - 1


def random_entry(rng, cache):
    return rng.getrandbits(CONFIGS[cache].entry_bits)


def random_mask(rng, cache, zero_mask=0.05):
    width = CONFIGS[cache].entry_bytes
    draw = rng.random()
    if draw < zero_mask:
        return 0
    if draw < 0.4:
        return (1 << width) - 1
    return rng.getrandbits(width)


def conflict_lines(cache, sets, tags_per_set, first_set=0, first_tag=0):
    """Lines that share a few sets, so that misses evict each other."""
    cfg = CONFIGS[cache]
    return [cfg.line_from(first_set + s, first_tag + t) for s in range(sets) for t in range(tags_per_set)]


def random_traffic(env, cache, rng, count, lines, write_ratio=0.4, gap=(0, 3), start=None,
                   clients=range(NUM_CLIENTS), zero_mask=0.05, funcs=(0,)):
    """Queue count random reads and writes over the given lines, spread over the clients and functions."""
    cfg = CONFIGS[cache]
    start = env.cycle + 2 if start is None else start
    next_time = {client: start + rng.randrange(4) for client in clients}
    pendings = []
    for _ in range(count):
        client = rng.choice(list(clients))
        line = rng.choice(lines)
        index = (line << cfg.offset_bits) | rng.randrange(cfg.entries_per_line)
        not_before = next_time[client]
        next_time[client] += rng.randint(*gap) + 1
        func = rng.choice(funcs) if len(funcs) > 1 else funcs[0]
        if rng.random() < write_ratio:
            pendings.append(env.write(cache, client, index, random_entry(rng, cache),
                                      random_mask(rng, cache, zero_mask), not_before=not_before, func=func))
        else:
            pendings.append(env.read(cache, client, index, not_before=not_before, func=func))
    return pendings


async def live_traffic(env, cache, rng, count, lines, write_ratio=0.4, gap=(0, 3), clients=range(NUM_CLIENTS)):
    """Random reads and writes handed to the clients one at a time as their cycle comes.

    Unlike random_traffic nothing is queued ahead, so requests a test adds
    later, such as a read-lock, are not held behind the whole stream.
    """
    cfg = CONFIGS[cache]
    pendings = []
    for _ in range(count):
        await env.cycles(rng.randint(*gap) + 1)
        client = rng.choice(list(clients))
        index = (rng.choice(lines) << cfg.offset_bits) | rng.randrange(cfg.entries_per_line)
        if rng.random() < write_ratio:
            pendings.append(env.write(cache, client, index, random_entry(rng, cache), random_mask(rng, cache)))
        else:
            pendings.append(env.read(cache, client, index))
    return pendings


async def fill_set_dirty(env, cache, set_index, tags, client=0, limit=4000):
    """Write one line per tag into a set, one after the other, so that way w holds tags[w].

    After reset every way is invalid and each miss takes the lowest invalid
    way, so four misses in turn fill ways 0 to 3, and the tree PLRU then
    points at way 0.
    """
    rng = random.Random(set_index * 131 + len(tags))
    for tag in tags:
        pending = env.write(cache, client, env.index_of(cache, set_index, tag),
                            random_entry(rng, cache), full_mask(cache))
        await env.wait_done([pending], limit, f"filling {cache} set {set_index}")


def fresh_lines(cache, first_set, first_tag=1):
    """Lines never touched before, in the sets from first_set up, tag by tag."""
    cfg = CONFIGS[cache]
    tag = first_tag
    while True:
        for set_index in range(first_set, cfg.sets):
            yield cfg.line_from(set_index, tag)
        tag += 1


def offered_stream(env, cache, rng, count, period, miss_rate, hot_lines, fresh, start, write_ratio=0.3):
    """One request every period cycles from the clients in turn; misses go to fresh lines."""
    cfg = CONFIGS[cache]
    pendings = []
    for number in range(count):
        client = number % NUM_CLIENTS
        miss = rng.random() < miss_rate
        line = next(fresh) if miss else rng.choice(hot_lines)
        index = (line << cfg.offset_bits) | rng.randrange(cfg.entries_per_line)
        not_before = start + number * period
        if rng.random() < write_ratio:
            pending = env.write(cache, client, index, random_entry(rng, cache), random_mask(rng, cache, 0),
                                not_before=not_before)
        else:
            pending = env.read(cache, client, index, not_before=not_before)
        pending.offered = not_before
        pending.hot = not miss
        pendings.append(pending)
    return pendings


async def lock_client(env, client, lines, rng, rounds, update=None, gap=(0, 20), hold=(0, 10), owner_ops=0.5,
                      protect=0, limit=20000):
    """A QPC client that locks a line, changes it and unlocks it, rounds times, as the client obligations ask.

    The unlock goes out a few cycles after the lock's response and never waits
    for another response, the owner's own requests included. update(lock)
    gives the unlock's data and mask, random by default, and the owner's own
    writes leave the bytes in protect alone. A read-lock answered with an
    error takes no lock and is not unlocked. A reset ends the client.
    """
    done = []
    epoch = env.ready_from
    for _ in range(rounds):
        await env.cycles(rng.randint(*gap))
        if env.ready_from != epoch:
            break
        target = rng.choice(lines)
        lock = env.read_lock(client, target)
        await env.wait_for(lambda: lock.done or env.ready_from != epoch, limit,
                           f"qpc client {client}'s read-lock of {target:#x}")
        done.append(lock)
        if env.ready_from != epoch:
            break
        if lock.status != ST_OK:
            continue
        if rng.random() < owner_ops:
            if rng.random() < 0.5:
                done.append(env.read("qpc", client, target))
            else:
                done.append(env.write("qpc", client, target, random_entry(rng, "qpc"),
                                      random_mask(rng, "qpc") & ~protect))
        await env.cycles(rng.randint(*hold))
        data, mask = update(lock) if update else (random_entry(rng, "qpc"), random_mask(rng, "qpc"))
        unlock = env.write_unlock(client, target, data, mask)
        done.append(unlock)

        # The next read-lock would be refused while this unlock is still waiting for its grant
        await env.wait_for(lambda: unlock.grant is not None or env.ready_from != epoch, limit,
                           f"qpc client {client}'s write-unlock grant")
    return done


def unlock_on_response(env, lock, data, mask=None):
    """Hand the write-unlock to the client in the cycle its read-lock's response arrives, so it is valid in the next.

    Returns a list that receives the unlock, or stays empty if the read-lock
    is answered with an error.
    """
    unlocks = []

    def listener(cache, pending):
        if pending is lock:
            env.response_listeners.remove(listener)
            if pending.status == ST_OK:
                unlocks.append(env.write_unlock(lock.client, lock.index, data, mask))

    env.response_listeners.append(listener)
    return unlocks


async def lock_with_every_pid_waiting(env, rng, target):
    """Client 0 read-locks a QPC line and the other clients queue reads and writes of it until every PID and retry
    slot is taken. Returns the read-lock and the waiting requests, after checking that none of them was answered
    and that request ready dropped.
    """
    cfg = CONFIGS["qpc"]
    lock = env.read_lock(0, target)
    begin = env.cycle + 6
    waiting = []
    for n in range(cfg.pids + cfg.retry_depth + 30):
        client = 1 + n % (NUM_CLIENTS - 1)
        if n % 4 == 1:
            waiting.append(env.write("qpc", client, target, random_entry(rng, "qpc"), random_mask(rng, "qpc"),
                                     not_before=begin + n))
        else:
            waiting.append(env.read("qpc", client, target, not_before=begin + n))
    await env.wait_done([lock], 2000, "the read-lock")
    assert lock.status == ST_OK
    port = env.requests["qpc"]
    stalled = port.refused_cycles
    await env.cycles(40)
    assert port.refused_cycles > stalled, "request ready never dropped behind the lock"
    assert not any(p.done for p in waiting), "a request was answered while the lock was held"
    return lock, waiting


async def set_way_masks(env, func, masks):
    """Give a function the 4-bit masks by cache of masks, and every way in the other caches."""
    await env.registers.set_way_masks(func, masks)
    coverage.way_mask_event({cache: masks.get(cache, 0xF) for cache in CONFIGS})
    for cache, mask in masks.items():
        if mask & 0xF != 0xF:
            env.model[cache].events.split_masks = True


def hold_fills(env, cache, lines):
    """Keep the host reads of these lines from answering until release_fills names them."""
    for line in lines:
        env.core.delay_reads(env.line_matcher(cache, line), 1 << 30)


def release_fills(env, cache, lines, ready):
    """Let every held host read of these lines start its R beats from the given cycle."""
    matches = [env.line_matcher(cache, line) for line in lines]
    for queue in env.core.read_queues.values():
        for read in queue:
            if any(match(read) for match in matches):
                read.ready_at = min(read.ready_at, ready)


async def hold_reads_of_lines(env, cache, lines):
    """Reads of these lines from clients 2 to 4 whose host reads are held, each taking a PID."""
    cfg = CONFIGS[cache]
    hold_fills(env, cache, lines)
    holders = [env.read(cache, 2 + n % 3, line << cfg.offset_bits, not_before=env.cycle + n)
               for n, line in enumerate(lines)]
    await env.cycles(cfg.pids + 40)
    return holders
