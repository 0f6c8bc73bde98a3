"""Translation unit: the walk's statuses, concurrency with client writes, limits and figures."""

import random
from statistics import mean

import cocotb

from sb_types import AXI_DECERR, AXI_SLVERR, NUM_CLIENTS
from xlate_model import (
    XL_ACCESS_DENIED, XL_HOST_ERR, XL_INVALID_KEY, XL_NOT_PRESENT, XL_OK, XL_OUT_OF_BOUNDS, XL_PD_MISMATCH,
    XL_POISONED, XL_STATUS_NAMES, mpt_entry, mtt_entry,
)
from xlate_scenarios import Region, poison, put_entry, start

HOST_LATENCY = 333


def name(status):
    return XL_STATUS_NAMES.get(status, str(status))


def mtt_base(number):
    """First entry of a sixteen-line MTT block of its own, one per region."""
    return (2048 + 16 * number) << 3


async def expect_all(env, cases, limit=8000):
    pendings = [pending for pending, _, _ in cases]
    await env.wait_done(pendings, limit, "the translations")
    wrong = []
    for pending, status, address in cases:
        if (pending.status, pending.phys_addr) != (status, address):
            wrong.append(f"{pending.describe()}: {name(pending.status)} {pending.phys_addr:#x}, "
                         f"expected {name(status)} {address:#x}")
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_xlate_interface_example(dut):
    """The Walk section's example: two levels, directory 66 holds 800, leaf 802 holds 0x12345."""
    env, xl = await start(dut, "test_xlate_interface_example", seed=401, watchdog=3000)
    key = (5 << 8) | 0x42
    put_entry(env, "mpt", 5, mpt_entry(valid=1, key=key, pd=9, access=0b1111, levels=2, page_shift=12,
                                       virt_base=0x7000_0000, length=0x10_0000, mtt_index=64))
    put_entry(env, "mtt", 66, mtt_entry(800))
    put_entry(env, "mtt", 802, mtt_entry(0x12345))
    first = xl.translate(0, key, 9, 0b0001, 0x7001_2340, 256)
    await expect_all(env, [(first, XL_OK, 0x1234_5340)])

    # Again with every line cached
    again = xl.translate(3, key, 9, 0b0001, 0x7001_2340, 256)
    await expect_all(env, [(again, XL_OK, 0x1234_5340)])
    assert again.latency < first.latency, f"cached walk took {again.latency} cycles, the first {first.latency}"
    await env.final_check()


@cocotb.test()
async def test_xlate_levels_and_length(dut):
    """Zero, one and two levels, length 0 taken as 1, and the last byte of a page."""
    env, xl = await start(dut, "test_xlate_levels_and_length", seed=402, watchdog=3000)
    flat = Region(env, 20, 0, phys_base=0x9_8765_0000, page_shift=16, pages=4)
    one = Region(env, 21, 1, mtt_index=mtt_base(1), pages=24)
    two = Region(env, 22, 2, mtt_index=mtt_base(2), pages=24, page_shift=13)
    cases = []
    for region in (flat, one, two):
        page = 1 << region.page_shift
        for number, (offset, length) in enumerate([(0, 1), (page - 1, 0), (page + 0x123, 16), (3 * page + 8, 8),
                                                   (page - 8, 8), (2 * page, page)]):
            cases.append((region.translate(number % NUM_CLIENTS, offset, length), XL_OK, region.expected(offset)))
    for offset in (9 * 0x1000 + 0x10, 17 * 0x1000, 23 * 0x1000 + 0xFFF):
        cases.append((one.translate(5, offset, 1), XL_OK, one.expected(offset)))
    for offset in (9 * 0x2000 + 0x10, 17 * 0x2000, 23 * 0x2000 + 0x1FFF):
        cases.append((two.translate(4, offset, 1), XL_OK, two.expected(offset)))
    await expect_all(env, cases)
    await env.final_check()


@cocotb.test()
async def test_xlate_every_status(dut):
    """One directed translation for each check and each failing cache read of the walk table."""
    env, xl = await start(dut, "test_xlate_every_status", seed=403, watchdog=4000)
    cases = []
    regions = {}

    def region(number, levels, **options):
        options.setdefault("mtt_index", mtt_base(number))
        regions[number] = Region(env, 100 + number, levels, **options)
        return regions[number]

    # Checks on the MPT entry
    good = region(0, 0)
    put_entry(env, "mpt", 150, mpt_entry(valid=0, key=(150 << 8) | 0x5A, pd=0x1234, access=0xF, levels=0,
                                         virt_base=0x7000_0000, length=1 << 20, page_shift=12))
    put_entry(env, "mpt", 151, mpt_entry(valid=1, key=(151 << 8) | 0x5A, pd=0x1234, access=0xF, levels=3,
                                         virt_base=0x7000_0000, length=1 << 20, page_shift=12))
    put_entry(env, "mpt", 152, mpt_entry(valid=1, key=(152 << 8) | 0x5A, pd=0x1234, access=0b0101, levels=0,
                                         virt_base=0x7000_0000, length=1 << 20, page_shift=12))
    va = good.virt_base
    cases += [
        (xl.translate(0, (150 << 8) | 0x5A, 0x1234, 1, va, 8), XL_INVALID_KEY, 0),
        (xl.translate(1, good.key ^ 0x01, good.pd, 1, va, 8), XL_INVALID_KEY, 0),
        (xl.translate(2, (151 << 8) | 0x5A, 0x1234, 1, va, 8), XL_INVALID_KEY, 0),
        (xl.translate(3, (0x1_2345 << 8) | 0x5A, 0x1234, 1, va, 8), XL_INVALID_KEY, 0),
        (xl.translate(4, good.key, good.pd ^ 1, 1, va, 8), XL_PD_MISMATCH, 0),
        (xl.translate(5, (152 << 8) | 0x5A, 0x1234, 0b0010, va, 8), XL_ACCESS_DENIED, 0),
        (xl.translate(5, (152 << 8) | 0x5A, 0x1234, 0b1000, va, 8), XL_ACCESS_DENIED, 0),
        (xl.translate(0, good.key, good.pd, 1, va - 1, 8), XL_OUT_OF_BOUNDS, 0),
        (xl.translate(1, good.key, good.pd, 1, va + good.length - 4, 8), XL_OUT_OF_BOUNDS, 0),
        (xl.translate(2, good.key, good.pd, 1, va + 0x1FFC, 8), XL_OUT_OF_BOUNDS, 0),
        (xl.translate(3, good.key, good.pd, 1, va + 0x1FF8, 8), XL_OK, good.phys_base + 0x1FF8),
        (xl.translate(4, good.key, good.pd, 0b1111, va + good.length - 1, 0), XL_OK,
         good.phys_base + good.length - 1),
    ]

    # Not present in a leaf and in a directory entry, and MTT indices out of range
    leaf = region(1, 1, pages=24)
    put_entry(env, "mtt", leaf.mtt_index + 20, mtt_entry(0x777, present=0))
    directory = region(2, 2, pages=24)
    put_entry(env, "mtt", directory.mtt_index + 2, mtt_entry(0x555 << 3, present=0))
    ranged = region(4, 1, mtt_index=(1 << 20) - 4, pages=16)
    cases += [
        (leaf.translate(0, 20 << 12), XL_NOT_PRESENT, 0),
        (leaf.translate(1, 19 << 12), XL_OK, leaf.expected(19 << 12)),
        (directory.translate(2, 17 << 12), XL_NOT_PRESENT, 0),
        (directory.translate(3, 9 << 12), XL_OK, directory.expected(9 << 12)),
        (ranged.translate(5, 4 << 12), XL_NOT_PRESENT, 0),
        (ranged.translate(5, 3 << 12), XL_OK, ranged.expected(3 << 12)),
    ]
    await expect_all(env, cases)

    # Host errors from the MPT read and from each MTT read
    failing = [region(5, 0), region(6, 1), region(7, 2), region(8, 2)]
    env.core.inject("read", AXI_SLVERR, env.line_matcher("mpt", failing[0].mpt_index))
    env.core.inject("read", AXI_DECERR, env.line_matcher("mtt", (failing[1].mtt_index + 2) >> 3))
    env.core.inject("read", AXI_SLVERR, env.line_matcher("mtt", failing[2].mtt_index >> 3))
    env.core.inject("read", AXI_DECERR, env.line_matcher("mtt", (failing[3].mtt_index >> 3) + 1))
    cases = [(r.translate(n, 2 << 12), XL_HOST_ERR, 0) for n, r in enumerate(failing)]
    await expect_all(env, cases)

    # The lines are fetched again by the next walk
    cases = [(r.translate(n, 2 << 12), XL_OK, r.expected(2 << 12)) for n, r in enumerate(failing)]
    await expect_all(env, cases)

    # Poisoned from the MPT read and from each MTT read
    poisoned = [region(9, 0), region(10, 1), region(11, 2), region(12, 2)]
    await poison(env, "mpt", poisoned[0].mpt_index)
    await poison(env, "mtt", poisoned[1].mtt_index + 2)
    await poison(env, "mtt", poisoned[2].mtt_index)
    await poison(env, "mtt", ((poisoned[3].mtt_index >> 3) + 1) << 3)
    cases = [(r.translate(n, 2 << 12), XL_POISONED, 0) for n, r in enumerate(poisoned)]
    await expect_all(env, cases)
    await env.final_check(evict=False)


@cocotb.test()
async def test_xlate_index_beyond_24_bits(dut):
    """An MTT index past 24 bits is not present, even where a wider index would be in the table."""
    sizes = {"qpc": 1 << 16, "cqc": 1 << 14, "srqc": 1 << 13, "mpt": 1 << 16, "mtt": 1 << 25}
    env, xl = await start(dut, "test_xlate_index_beyond_24_bits", seed=409, watchdog=3000, sizes=sizes)
    wide = Region(env, 70, 1, mtt_index=(1 << 24) - 4, pages=8)
    put_entry(env, "mtt", 0, mtt_entry(0xBAD))
    directory = Region(env, 71, 2, mtt_index=(1 << 24) - 64, pages=8, directory_line=((1 << 24) - 32) >> 3)
    put_entry(env, "mpt", 72, mpt_entry(valid=1, key=(72 << 8) | 0x5A, pd=0x1234, access=0xF, levels=2,
                                        page_shift=12, virt_base=0x7000_0000, length=1 << 40,
                                        mtt_index=(1 << 24) - 2))
    cases = [
        (wide.translate(0, 3 << 12), XL_OK, wide.expected(3 << 12)),
        (wide.translate(1, 4 << 12), XL_NOT_PRESENT, 0),
        (wide.translate(2, 7 << 12 | 0xFF8), XL_NOT_PRESENT, 0),
        (directory.translate(3, 7 << 12), XL_OK, directory.expected(7 << 12)),
        (xl.translate(4, (72 << 8) | 0x5A, 0x1234, 1, 0x7000_0000 + (16 << 12), 8), XL_NOT_PRESENT, 0),
    ]
    await expect_all(env, cases)
    await env.final_check()


@cocotb.test()
async def test_xlate_client_writes_during_walks(dut):
    """Client writes to the MPT entry and to a directory entry while walks of that region are in flight."""
    env, xl = await start(dut, "test_xlate_client_writes_during_walks", seed=404, watchdog=4000,
                          read_latency=(60, 200))
    rng = random.Random(404)
    region = Region(env, 30, 2, mtt_index=mtt_base(20), pages=16)
    other_leaf = (mtt_base(20) >> 3) + 8
    for slot in range(8):
        put_entry(env, "mtt", (other_leaf << 3) | slot, mtt_entry(0x6_6600 + slot))
    flat = mpt_entry(valid=1, key=region.key, pd=region.pd, access=0xF, levels=0, page_shift=12,
                     virt_base=region.virt_base, length=region.length, phys_base=0x3_0000_0000)
    variants = [("mpt", 30, flat), ("mpt", 30, region.entry), ("mtt", region.mtt_index, mtt_entry(other_leaf << 3)),
                ("mtt", region.mtt_index, mtt_entry((region.mtt_index >> 3) + 1 << 3)),
                ("mpt", 30, region.entry ^ 1)]
    writes = []
    start_cycle = env.cycle + 4
    walks = [region.translate(number % NUM_CLIENTS, rng.randrange(16) << 12 | rng.randrange(0x1000 - 8), 8,
                              not_before=start_cycle + 3 * number) for number in range(120)]
    for number in range(24):
        cache, index, value = variants[number % len(variants)] if number < 20 else variants[1]
        writes.append(env.write(cache, number % NUM_CLIENTS, index, value, not_before=start_cycle + 15 * number))
    # The last MPT write and a directory write put the region back
    writes.append(env.write("mtt", 0, region.mtt_index, mtt_entry((region.mtt_index >> 3) + 1 << 3),
                            not_before=start_cycle + 15 * 24))
    await env.wait_done(walks + writes, 20000, "the walks and the writes")
    overlapping = sum(1 for w in writes for p in walks if p.accepted <= w.grant <= p.rsp_cycle)
    statuses = {name(p.status) for p in walks}
    dut._log.info(f"{overlapping} write and walk pairs overlapped, {xl.model.ambiguous} walks had more than one "
                  f"allowed outcome, statuses {sorted(statuses)}")
    assert overlapping > 20, f"only {overlapping} writes were granted while a walk was in flight"
    assert xl.model.ambiguous > 0, "no walk had a write to one of its entries inside its window"
    assert {"OK", "INVALID_KEY"} <= statuses
    await env.final_check()


@cocotb.test()
async def test_xlate_sixteen_missing_walks(dut):
    """Sixteen two-level walks that all miss at a 333-cycle host latency, and a seventeenth that waits."""
    env, xl = await start(dut, "test_xlate_sixteen_missing_walks", seed=405, watchdog=4000)
    env.core.set_fixed_latency(HOST_LATENCY)
    regions = [Region(env, 200 + 7 * number, 2, mtt_index=mtt_base(30 + number), pages=8) for number in range(17)]
    start_cycle = env.cycle + 4
    cases = [(region.translate(number % NUM_CLIENTS, 5 << 12 | 0x10, 8, not_before=start_cycle), XL_OK,
              region.expected(5 << 12 | 0x10)) for number, region in enumerate(regions[:16])]
    late = regions[16].translate(4, 0x40, 8, not_before=start_cycle + 20)
    cases.append((late, XL_OK, regions[16].expected(0x40)))

    # A client read of an MPT entry whose walk read is in flight joins that fill
    await env.wait_for(lambda: ("mpt", 200) in env.axi.reads_by_line, 200, "the first walk's MPT read")
    joined = env.read("mpt", 5, 200)
    await expect_all(env, cases, limit=6000)
    await env.wait_done([joined], 100)
    assert len([r for r in env.fill_log if r.cache == "mpt" and r.line == 200]) == 1

    pendings = [case[0] for case in cases[:16]]
    accepts = sorted(p.accepted for p in pendings)
    first_response = min(p.rsp_valid for p in pendings)
    latencies = [p.rsp_valid - p.accepted for p in pendings]
    env.record_figure("translation latency, every walk missing (two levels, host 333 cycles)",
                      f"{mean(latencies):.0f} mean, {min(latencies)} to {max(latencies)}", "not fixed", "cycles",
                      True, note="three host reads per walk")
    env.record_figure("translations accepted per cycle, every walk missing",
                      f"{16 / (accepts[-1] - accepts[0] + 1):.2f} over the first sixteen",
                      "1 while a slot is free", "per cycle", accepts[-1] - accepts[0] == 15,
                      note=f"the seventeenth accepted {late.accepted - first_response} cycles after the first response")
    assert accepts[-1] - accepts[0] == 15, f"sixteen translations accepted over cycles {accepts[0]} to {accepts[-1]}"
    assert xl.port.peak_walks >= 16, f"peak of {xl.port.peak_walks} walks in flight"
    assert late.accepted >= accepts[0] + 3 * HOST_LATENCY, (
        f"a seventeenth walk was accepted in cycle {late.accepted}, before any of the sixteen could end "
        f"(first answered in cycle {first_response})")
    assert min(latencies) >= 3 * HOST_LATENCY, f"a missing walk answered in {min(latencies)} cycles"
    await env.final_check()


@cocotb.test()
async def test_xlate_out_of_order_backpressure(dut):
    """Hits overtake misses, and every client holds response ready low at random."""
    env, xl = await start(dut, "test_xlate_out_of_order_backpressure", seed=406, watchdog=4000,
                          read_latency=(100, 400))
    rng = random.Random(406)
    warm = Region(env, 40, 1, mtt_index=mtt_base(60), pages=8)
    cold = [Region(env, 41 + number, 2, mtt_index=mtt_base(61 + number), pages=16) for number in range(6)]
    await expect_all(env, [(warm.translate(0, page << 12), XL_OK, warm.expected(page << 12)) for page in range(8)])
    for client in range(NUM_CLIENTS):
        xl.set_response_ready(client, 0.3)
    cases = []
    start_cycle = env.cycle + 4
    for number in range(90):
        client = number % NUM_CLIENTS
        region = cold[rng.randrange(6)] if number % 3 == 0 else warm
        offset = rng.randrange(region.length - 8)
        cases.append((region.translate(client, offset, 8, not_before=start_cycle + number), XL_OK,
                      region.expected(offset)))
    await expect_all(env, cases, limit=10000)
    overtaken = sum(1 for a, _, _ in cases for b, _, _ in cases
                    if a.client == b.client and a.accepted < b.accepted and a.rsp_cycle > b.rsp_cycle)
    held = sum(1 for p, _, _ in cases if p.rsp_cycle > p.rsp_valid)
    dut._log.info(f"{overtaken} pairs answered out of order, {held} responses held before they were taken")
    assert overtaken > 0 and held > 0
    await env.final_check()


@cocotb.test()
async def test_xlate_four_per_client(dut):
    """A client that takes no responses has four translations accepted and no more."""
    env, xl = await start(dut, "test_xlate_four_per_client", seed=407, watchdog=4000)
    region = Region(env, 50, 1, mtt_index=mtt_base(80), pages=8)
    xl.set_response_ready(2, 0.0)
    blocked = [region.translate(2, page << 12, 8) for page in range(8)]
    others = [region.translate(client, page << 12, 8) for client in (0, 1, 3) for page in range(6)]
    await env.wait_done(others, 4000, "the other clients' translations")
    await env.cycles(300)
    accepted = [p for p in blocked if p.accepted is not None]
    offered = [p for p in accepted if p.rsp_valid is not None]
    assert len(accepted) == 4, f"{len(accepted)} translations of a client taking no responses were accepted"
    assert offered, "none of its four responses is on offer"
    xl.set_response_ready(2, 1.0)
    await expect_all(env, [(p, XL_OK, region.expected(page << 12)) for page, p in enumerate(blocked)])
    await env.final_check()


async def measure_hits(env, xl, region, label, count=96):
    """Translations of cached pages presented together from every client."""
    pages = min(8, region.length >> region.page_shift)
    warm = [(region.translate(page % NUM_CLIENTS, page << region.page_shift), XL_OK,
             region.expected(page << region.page_shift)) for page in range(pages)]
    await expect_all(env, warm)
    await env.cycles(20)
    start_cycle = env.cycle + 3
    cases = []
    for number in range(count):
        offset = ((number % pages) << region.page_shift) | (number * 40 % 0x800)
        cases.append((region.translate(number % NUM_CLIENTS, offset, 8, not_before=start_cycle), XL_OK,
                      region.expected(offset)))
    await expect_all(env, cases)
    pendings = [case[0] for case in cases]
    accepts = [p.accepted for p in pendings]
    span = max(accepts) - min(accepts) + 1
    rate = count / span
    latencies = [p.rsp_valid - p.accepted for p in pendings]
    # One a cycle while a walk slot is free, so the sixteen slots bound it by 16 / latency,
    # and the MTT cache takes one walk read a cycle
    bound = min(1.0, 16 / mean(latencies), 1 / max(1, region.levels))
    env.record_figure(f"translations accepted per cycle, every read hits, {label}", f"{rate:.2f}",
                      f"1 while a slot is free ({bound:.2f} here)", "per cycle", rate >= 0.95 * bound,
                      note=f"{count} translations from six clients")
    env.record_figure(f"translation latency, every read hits, {label}",
                      f"{mean(latencies):.1f} mean, {min(latencies)} to {max(latencies)}", "not fixed", "cycles",
                      True)
    return rate


@cocotb.test()
async def test_xlate_hit_figures(dut):
    """Acceptance rate and latency with every cache read a hit, for zero, one and two levels."""
    env, xl = await start(dut, "test_xlate_hit_figures", seed=408, watchdog=4000)
    regions = [Region(env, 60, 0, page_shift=16, pages=8), Region(env, 61, 1, mtt_index=mtt_base(90), pages=8),
               Region(env, 62, 2, mtt_index=mtt_base(91), pages=8)]
    for region, label in zip(regions, ("zero levels", "one level", "two levels")):
        await measure_hits(env, xl, region, label)
    await env.final_check()
    missed = [f["figure"] for f in env.figures if f["result"] != "pass"]
    assert not missed, f"below target: {missed}"
