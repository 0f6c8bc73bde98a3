"""Stimulus shared by the translation and prefetch tests."""

import random
from collections import Counter

from scenarios import bring_up, conflict_lines, random_traffic
from sb_types import AXI_DECERR, AXI_SLVERR, CONFIGS, NUM_CLIENTS
from xlate_model import XL_HOST_ERR, XL_STATUS_NAMES, mpt_entry, mtt_entry

ALL_RIGHTS = 0b1111


async def start(dut, name, seed=1, **options):
    env = await bring_up(dut, name, seed=seed, **options)
    return env, env.translation()


def put_entry(env, cache, index, value):
    """Place an entry in host memory before any request has touched its line."""
    model = env.model[cache]
    cfg = CONFIGS[cache]
    if cfg.line_of(index) in model.lines:
        raise AssertionError(f"{cache} entry {index:#x} is preloaded after its line was touched")
    address = model.table_base + index * cfg.entry_bytes
    env.core.memory.write(address, value.to_bytes(cfg.entry_bytes, "little"))


class Region:
    """One memory region: an MPT entry and, for one or two levels, its MTT entries."""

    def __init__(self, env, mpt_index, levels, mtt_index=0, pd=0x1234, access=ALL_RIGHTS, page_shift=12,
                 virt_base=0x7000_0000, pages=16, phys_base=0x5_0000_0000, frames=None, low_byte=0x5A,
                 directory_line=None):
        self.env = env
        self.key = (mpt_index << 8) | low_byte
        self.mpt_index = mpt_index
        self.pd = pd
        self.levels = levels
        self.page_shift = page_shift
        self.virt_base = virt_base
        self.length = pages << page_shift
        self.mtt_index = mtt_index
        self.phys_base = phys_base
        self.frames = frames or [0x40000 + 3 * page for page in range(pages)]
        self.entry = mpt_entry(valid=1, key=self.key, pd=pd, access=access, levels=levels, page_shift=page_shift,
                               virt_base=virt_base, length=self.length, mtt_index=mtt_index, phys_base=phys_base)
        put_entry(env, "mpt", mpt_index, self.entry)
        if levels == 1:
            for page, frame in enumerate(self.frames):
                put_entry(env, "mtt", mtt_index + page, mtt_entry(frame))
        elif levels == 2:
            # Leaf lines start at directory_line, one per eight pages
            first_leaf = directory_line if directory_line is not None else (mtt_index >> 3) + 1
            for group in range((pages + 7) // 8):
                leaf_line = first_leaf + group
                put_entry(env, "mtt", mtt_index + group, mtt_entry(leaf_line << 3))
                for slot in range(8):
                    page = group * 8 + slot
                    if page < pages:
                        put_entry(env, "mtt", (leaf_line << 3) | slot, mtt_entry(self.frames[page]))

    def expected(self, offset):
        """Physical address of virt_base + offset, worked out from the region's own layout."""
        if self.levels == 0:
            return self.phys_base + offset
        page = offset >> self.page_shift
        return (self.frames[page] << 12) + (offset & ((1 << self.page_shift) - 1))

    def translate(self, client, offset, length=8, access=0b0001, **options):
        return self.env.xlate.translate(client, self.key, self.pd, access, self.virt_base + offset, length,
                                        **options)


def random_translations(env, rng, regions, count, gap=(0, 6), start=None, hint_ratio=0.2, wild_keys=()):
    """Translations over the regions from every client, a few with other keys, and doorbell hints."""
    xl = env.xlate
    start = env.cycle + 2 if start is None else start
    next_time = {client: start + rng.randrange(4) for client in range(NUM_CLIENTS)}
    pendings = []
    for _ in range(count):
        client = rng.randrange(NUM_CLIENTS)
        not_before = next_time[client]
        next_time[client] += rng.randint(*gap) + 1
        if rng.random() < hint_ratio:
            xl.hint(rng.randrange(env.model["qpc"].table_size), not_before=not_before)
            continue
        if wild_keys and rng.random() < 0.1:
            key = rng.choice(wild_keys)
            pendings.append(xl.translate(client, key, rng.getrandbits(24), rng.getrandbits(4),
                                         rng.getrandbits(40), rng.randrange(64), not_before=not_before))
            continue
        region = rng.choice(regions)
        length = rng.choice([0, 1, 8, 64, 4096])
        offset = rng.randrange(region.length + 64) - 32
        pendings.append(xl.translate(client, region.key, region.pd if rng.random() < 0.95 else region.pd ^ 4,
                                     rng.choice([1, 2, 3, 4, 8]), (region.virt_base + offset) % (1 << 64), length,
                                     not_before=not_before))
    return pendings


async def poison(env, cache, index, client=0, limit=6000):
    """Dirty a line with a zero-mask write, then evict it with a failing write-back."""
    cfg = CONFIGS[cache]
    line = cfg.line_of(index)
    set_index, tag = cfg.set_of_line(line), cfg.tag_of_line(line)
    env.core.inject("write", AXI_SLVERR, env.line_matcher(cache, line))
    dirty = env.write(cache, client, index, 0, mask=0)
    await env.wait_done([dirty], limit, f"dirtying {cache} line {line:#x}")
    for step in range(1, 9):
        other = env.read(cache, (client + step) % NUM_CLIENTS, env.index_of(cache, set_index, tag + step))
        await env.wait_done([other], limit, f"evicting {cache} line {line:#x}")
        if any(w.cache == cache and w.line == line for w in env.writeback_log):
            break
    await env.wait_for(lambda: any(w.cache == cache and w.line == line and w.error for w in env.writeback_log),
                       limit, f"the failed write-back of {cache} line {line:#x}")


async def translation_mix(dut, name, seed, count, errors=False):
    env = await bring_up(dut, name, seed=seed, watchdog=3000)
    xl = env.translation()
    rng = random.Random(seed)
    env.host.set_backpressure(0.2)
    if errors:
        # A quarter of the fills of the regions' MPT and MTT lines fail, so walks see every read fail
        def walked(burst):
            for cache, first, last in (("mpt", 300, 320), ("mtt", 640, 740)):
                line = env.model[cache].line_of_address(burst.address)
                if burst.axi_id >> 7 == CONFIGS[cache].ctx and line is not None and first <= line < last:
                    return True
            return False

        env.core.inject("read", AXI_SLVERR, lambda burst: walked(burst) and rng.random() < 0.15, count=1000)
        env.core.inject("read", AXI_DECERR, lambda burst: walked(burst) and rng.random() < 0.1, count=1000)
    env.set_all_response_ready(0.7)
    for client in range(NUM_CLIENTS):
        xl.set_response_ready(client, 0.6)

    # Regions of every level, their entries also rewritten by clients with the same or moved layouts
    regions = [Region(env, 300 + 3 * number, number % 3, mtt_index=(640 + 16 * number) << 3, pages=24,
                      frames=[rng.getrandbits(36) for _ in range(24)]) for number in range(6)]
    for cache in CONFIGS:
        lines = conflict_lines(cache, 6, 7, first_set=rng.randrange(8)) + [CONFIGS[cache].line_from(90, 1)]
        random_traffic(env, cache, rng, count, lines, write_ratio=0.45, gap=(0, 4))
    start = env.cycle + 2
    for number in range(count // 5):
        region = rng.choice(regions)
        when = start + rng.randrange(4 * count)
        if rng.random() < 0.5:
            env.write("mpt", rng.randrange(NUM_CLIENTS), region.mpt_index, region.entry ^ rng.choice([0, 0, 1 << 200]),
                      not_before=when)
        elif region.levels:
            page = rng.randrange(24)
            index = region.mtt_index + (page if region.levels == 1 else page >> 3)
            env.write("mtt", rng.randrange(NUM_CLIENTS), index, rng.getrandbits(64) | 1, mask=rng.getrandbits(8),
                      not_before=when)
    wild = [(line << 8) | rng.getrandbits(8) for line in conflict_lines("mpt", 2, 3)]
    walks = random_translations(env, rng, regions, 3 * count, gap=(0, 4), start=start, wild_keys=wild)
    await env.final_check()
    statuses = Counter(XL_STATUS_NAMES[p.status] for p in walks)
    dut._log.info(f"translation statuses: {dict(statuses)}, {xl.model.ambiguous} with more than one allowed outcome")
    assert statuses["OK"] > len(walks) // 4, f"too few translations succeeded to exercise the walk: {dict(statuses)}"
    return env
