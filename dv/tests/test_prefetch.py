"""Prefetcher: doorbell hints, MTT next-line prefetch, the PID reserve, errors and merges."""

import cocotb
from cocotb.triggers import FallingEdge

from scenarios import fill_set_dirty
from sb_types import AXI_SLVERR, CONFIGS, NUM_CLIENTS, ST_OK
from xlate_model import XL_OK
from xlate_scenarios import Region, start


def fills(env, cache, line):
    return [read for read in env.fill_log if read.cache == cache and read.line == line]


def prefetch_reads(env, cache):
    return [read for read in env.axi.internal_reads if read[0] == cache and read[3] == "prefetch"]


async def scan_mtt(env, first_line, count, host_latency, limit=400):
    """Read one entry of each line in turn, waiting after each for the next line's fill."""
    cfg = CONFIGS["mtt"]
    latencies = []
    for number in range(count):
        line = first_line + number
        read = env.read("mtt", number % NUM_CLIENTS, (line << cfg.offset_bits) | number % 8)
        await env.wait_done([read], 4 * host_latency, f"the scan's read of MTT line {line:#x}")
        latencies.append(read.latency)
        if number >= 1:
            await env.wait_for(lambda: fills(env, "mtt", line + 1), limit,
                               f"a prefetch of MTT line {line + 1:#x} after reads of lines {line - 1:#x} and {line:#x}")
    return latencies


@cocotb.test()
async def test_doorbell_turns_read_into_hit(dut):
    """A doorbell hint fetches its QPC line, and the client's later read hits at t+5."""
    env, xl = await start(dut, "test_doorbell_turns_read_into_hit", seed=501, watchdog=3000)
    env.core.set_fixed_latency(100)
    qpns = [40, 41, 1000, 5000, 65535]
    for qpn in qpns:
        xl.hint(qpn)
    await env.wait_for(lambda: all(fills(env, "qpc", qpn) for qpn in qpns), 1500, "the hinted QPC fills")
    reads = [env.read("qpc", number % NUM_CLIENTS, qpn, expect_fixed=True) for number, qpn in enumerate(qpns)]
    await env.wait_done(reads, 200)
    slow = [f"index {p.index} in {p.latency} cycles" for p in reads if p.latency != 5 or p.status != ST_OK]
    assert not slow, f"hinted lines not hit at t+5: {', '.join(slow)}"
    assert len(prefetch_reads(env, "qpc")) == len(qpns)
    await env.final_check()


@cocotb.test()
async def test_mtt_scan_by_client(dut):
    """A client reading MTT lines in order causes next-line reads, and its later reads hit."""
    env, xl = await start(dut, "test_mtt_scan_by_client", seed=502, watchdog=3000)
    env.core.set_fixed_latency(60)
    latencies = await scan_mtt(env, 300, 16, 60)
    misses = [number for number, latency in enumerate(latencies) if number >= 2 and latency != 5]
    assert not misses, f"scan reads {misses} were not hits after their line was prefetched: {latencies}"
    assert len(prefetch_reads(env, "mtt")) >= 14
    await env.final_check()


@cocotb.test()
async def test_mtt_scan_by_walks(dut):
    """Walks through consecutive MTT lines cause next-line reads, and later walks find their leaf cached."""
    env, xl = await start(dut, "test_mtt_scan_by_walks", seed=503, watchdog=3000)
    host_latency = 80
    env.core.set_fixed_latency(host_latency)
    region = Region(env, 80, 1, mtt_index=500 << 3, pages=8 * 16)
    latencies = []
    for number in range(16):
        offset = (8 * number + number % 8) << 12 | 0x100
        walk = region.translate(number % NUM_CLIENTS, offset, 16)
        await env.wait_done([walk], 6 * host_latency, f"walk {number}")
        assert (walk.status, walk.phys_addr) == (XL_OK, region.expected(offset))
        latencies.append(walk.latency)
        if number >= 1:
            await env.wait_for(lambda: fills(env, "mtt", 500 + number + 1), 400,
                               f"a prefetch of MTT line {500 + number + 1:#x} after walks through the two before")
    slow = [number for number, latency in enumerate(latencies) if number >= 2 and latency >= host_latency]
    assert not slow, f"walks {slow} waited for the host though their leaf line was prefetched: {latencies}"
    await env.final_check()


@cocotb.test()
async def test_pid_reserve_drops_prefetches(dut):
    """With the PID reserve above every cache's PID count, prefetches are dropped and client misses go on."""
    env, xl = await start(dut, "test_pid_reserve_drops_prefetches", seed=504, watchdog=3000)
    env.core.set_fixed_latency(100)
    await env.registers.write("SB_PID_RESERVE", 255)
    hinted = list(range(2000, 2020))
    for qpn in hinted:
        xl.hint(qpn)
    cfg = CONFIGS["mtt"]
    scan = [env.read("mtt", number % NUM_CLIENTS, (700 + number) << cfg.offset_bits) for number in range(8)]
    misses = [env.read("qpc", number % NUM_CLIENTS, 3000 + number) for number in range(48)]
    await env.wait_done(scan + misses, 3000, "the client misses")
    await env.cycles(400)
    assert all(p.status == ST_OK for p in scan + misses)
    assert not env.axi.internal_reads, f"prefetches issued with every PID reserved: {env.axi.internal_reads[:4]}"

    # The hinted lines were not fetched, so reading them misses
    reads = [env.read("qpc", number % NUM_CLIENTS, qpn) for number, qpn in enumerate(hinted)]
    await env.wait_done(reads, 2000, "reads of the hinted lines")
    assert all(p.latency >= 100 for p in reads), "a hinted line was present with every PID reserved"

    # The reset value lets a hint through again
    await env.registers.write("SB_PID_RESERVE", 8)
    xl.hint(4000)
    await env.wait_for(lambda: fills(env, "qpc", 4000), 1000, "a prefetch with the reserve back at 8")

    # Reserve 40 of the 64 QPC PIDs: with 40 client misses in flight no hint may take a PID
    await env.registers.write("SB_PID_RESERVE", 40)
    env.core.set_fixed_latency(400)
    busy = [env.read("qpc", number % NUM_CLIENTS, 5000 + number) for number in range(40)]
    await env.wait_for(lambda: sum(1 for r in env.axi.reads_by_id.values() if r.cache == "qpc") == 40, 300,
                       "forty QPC misses in flight")
    before = len(prefetch_reads(env, "qpc"))
    for qpn in range(4100, 4110):
        xl.hint(qpn)
    await env.wait_done(busy, 2000, "the forty misses")
    assert len(prefetch_reads(env, "qpc")) == before, "a hint took a PID with 24 free and 40 reserved"
    xl.hint(4200)
    await env.wait_for(lambda: fills(env, "qpc", 4200), 1000, "a prefetch with every PID free again")
    await env.final_check()


@cocotb.test()
async def test_prefetch_fill_error_recorded(dut):
    """A prefetch fill answered SLVERR sets the error record, and the line is fetched again on demand."""
    env, xl = await start(dut, "test_prefetch_fill_error_recorded", seed=505, watchdog=3000)
    env.core.set_fixed_latency(80)
    regs = env.registers
    assert await regs.read("SB_ERR_RECORD") == 0
    env.core.inject("read", AXI_SLVERR, env.line_matcher("qpc", 77))
    xl.hint(77)
    await env.wait_for(lambda: fills(env, "qpc", 77), 1000, "the hinted fill")
    await env.cycles(10)
    record = await regs.read("SB_ERR_RECORD")
    index = await regs.read("SB_ERR_INDEX")
    status = await regs.read("SB_IRQ_STATUS")
    kind = (record & regs.address("SB_ERR_RECORD_KIND_MASK")) >> regs.address("SB_ERR_RECORD_KIND_SHIFT")
    cache = (record & regs.address("SB_ERR_RECORD_CACHE_MASK")) >> regs.address("SB_ERR_RECORD_CACHE_SHIFT")
    assert record & 1, f"ERR_RECORD {record:#x} holds no error after a failed prefetch fill"
    assert (kind, cache, index) == (regs.address("SB_ERR_FILL_SLVERR"), CONFIGS["qpc"].ctx, 77), (
        f"ERR_RECORD {record:#x}, ERR_INDEX {index:#x}")
    assert status & regs.address("SB_CLASS_FILL")

    read = env.read("qpc", 3, 77)
    await env.wait_done([read], 1000)
    assert read.status == ST_OK and len(fills(env, "qpc", 77)) == 2
    await env.final_check()


@cocotb.test()
async def test_hints_to_resident_lines(dut):
    """Hints of a present line and of a line whose write-back awaits B read nothing from the host."""
    env, xl = await start(dut, "test_hints_to_resident_lines", seed=509, watchdog=3000)
    env.core.set_fixed_latency(60)
    cfg = CONFIGS["qpc"]
    present = env.read("qpc", 0, 300)
    await env.wait_done([present], 500)
    xl.hint(300)

    # Line 301 dirty in way 0 of its set, then evicted with its B held
    set_index = cfg.set_of_line(301)
    await fill_set_dirty(env, "qpc", set_index, [0, 1, 2, 3])
    victim = cfg.line_from(set_index, 0)
    hold = env.core.hold_writes(env.line_matcher("qpc", victim))
    miss = env.read("qpc", 5, env.index_of("qpc", set_index, 9))
    await env.wait_for(lambda: ("qpc", victim) in env.axi.writes_by_line, 1500, "the write-back of line 301")
    xl.hint(victim)
    await env.cycles(300)
    assert ("qpc", victim) in env.axi.writes_by_line, "the held B came back"
    env.core.release(hold)
    await env.wait_done([miss], 2000)
    await env.cycles(200)
    assert len(fills(env, "qpc", 300)) == 1, "a hint of a present line read it again"
    assert len(fills(env, "qpc", victim)) == 1, "a hint of a line in the write-back buffer read it"
    assert not prefetch_reads(env, "qpc")
    await env.final_check()


@cocotb.test()
async def test_client_requests_merge_onto_prefetch(dut):
    """Reads and a write that arrive while a prefetch's fill is pending join its chain: one host read."""
    env, xl = await start(dut, "test_client_requests_merge_onto_prefetch", seed=506, watchdog=3000)
    env.core.set_fixed_latency(300)
    xl.hint(123)
    await env.wait_for(lambda: ("qpc", 123) in env.axi.reads_by_line, 200, "the prefetch's host read")
    issued = env.cycle
    pendings = [env.read("qpc", client, 123) for client in range(4)]
    pendings.append(env.write("qpc", 4, 123, 0x1234_5678 << 64, mask=0xFFFF_0000))
    pendings.append(env.read("qpc", 5, 123))
    await env.wait_done(pendings, 1000)
    assert len(fills(env, "qpc", 123)) == 1, "the line was read from the host more than once"
    assert all(p.status == ST_OK for p in pendings)
    assert all(p.rsp_cycle < issued + 500 for p in pendings), "a merged request waited for a second fill"
    await env.final_check()


@cocotb.test()
async def test_hints_while_queue_full(dut):
    """A hint every cycle while the clients keep QPC busy: every hint is taken and some are dropped."""
    env, xl = await start(dut, "test_hints_while_queue_full", seed=507, watchdog=3000)
    env.core.set_fixed_latency(200)
    warm = list(range(24))
    await env.warm("qpc", warm)
    start_cycle = env.cycle + 4
    for number in range(360):
        env.read("qpc", number % NUM_CLIENTS, warm[number % 24], not_before=start_cycle)
    for number in range(48):
        xl.hint(6000 + 3 * number, not_before=start_cycle + 10)
    await env.drain(4000)
    cycles = [cycle for _, cycle in xl.doorbell.accepted]
    assert len(cycles) == 48 and cycles[-1] - cycles[0] == 47, f"hints taken over cycles {cycles[0]} to {cycles[-1]}"
    issued = len(prefetch_reads(env, "qpc"))
    dut._log.info(f"{issued} of 48 hints became host reads")
    assert issued < 48, "every hint was fetched, though the queue holds eight"
    await env.final_check()


@cocotb.test()
async def test_doorbell_reset(dut):
    """db_ready is low in reset, a hint in the first cycle is taken, and it is dropped with the table size at 0."""
    env, xl = await start(dut, "test_doorbell_reset", seed=508, watchdog=3000)
    env.core.set_fixed_latency(50)
    xl.hint(10)
    await env.wait_for(lambda: fills(env, "qpc", 10), 500, "the first hint's fill")

    # The environment fails the test on db_ready_o high in any cycle before r
    reset = cocotb.start_soon(env.reset(cycles=5))
    await FallingEdge(dut.clk_i)
    xl.hint(11)
    await reset
    await env.cycles(3)
    assert xl.doorbell.accepted[-1] == (11, env.ready_from), (
        f"the hint held through reset was taken as {xl.doorbell.accepted[-1]}, first cycle {env.ready_from}")
    await env.cycles(200)
    assert not fills(env, "qpc", 11), "a hint was fetched with the QPC table size at 0"

    await env.configure()
    xl.hint(12)
    await env.wait_for(lambda: fills(env, "qpc", 12), 500, "a hint after the tables are set again")
    await env.final_check()
