"""Unit tests of the prefetcher against prefetch_model, checked every cycle.

Hints and MTT reads carry random functions unless a test names them, and
the function of every request is checked against the model as well."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from prefetch_model import HINT_DEPTH, LINE_MAX, OFFSET_BITS, OP_PREFETCH, PrefetchModel


class Mismatch(Exception):
    pass


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = PrefetchModel()
        self.cycle = 0
        self.issued_qpc = []
        self.issued_mtt = []
        self.issued_qpc_funcs = []
        self.issued_mtt_funcs = []
        self.func_rng = random.Random(5)
        self.hint_drops = 0
        self.mtt_drops = 0
        self.in_reset = True

    async def start(self):
        dut = self.dut
        for name in ("db_valid_i", "db_qpn_i", "db_func_i", "mtt_read_valid_i", "mtt_read_index_i",
                     "mtt_read_func_i", "mtt_busy_i", "qpc_req_ready_i", "mtt_req_ready_i"):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        await self.reset()

    async def reset(self, cycles=3):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        self.in_reset = True
        for _ in range(cycles):
            await ReadOnly()
            for name in ("db_ready_o", "qpc_req_valid_o", "mtt_req_valid_o"):
                if int(getattr(dut, name).value) != 0:
                    raise Mismatch(f"{name} high in reset")
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.in_reset = False
        self.model.reset()

    async def cycle_with(self, db=None, read=None, qpc_ready=1, mtt_ready=1, busy=None, db_func=None,
                         read_func=None):
        """Drive one cycle's inputs at the falling edge and check the outputs.

        A granted read comes from a valid request, so MTT is busy in its cycle
        unless the test says otherwise.
        """
        dut = self.dut
        if busy is None:
            busy = int(read is not None)
        if db_func is None:
            db_func = self.func_rng.randrange(64)
        if read_func is None:
            read_func = self.func_rng.randrange(64)
        dut.db_valid_i.value = int(db is not None)
        dut.db_qpn_i.value = db if db is not None else 0
        dut.db_func_i.value = db_func
        dut.mtt_read_valid_i.value = int(read is not None)
        dut.mtt_read_index_i.value = read if read is not None else 0
        dut.mtt_read_func_i.value = read_func
        dut.qpc_req_ready_i.value = qpc_ready
        dut.mtt_req_ready_i.value = mtt_ready
        dut.mtt_busy_i.value = busy
        await ReadOnly()
        self.check(db is not None)
        self.model.step(db is not None, db or 0, read is not None, read or 0, qpc_ready, mtt_ready, busy,
                        db_func=db_func, read_func=read_func)
        self.cycle += 1
        await FallingEdge(dut.clk_i)

    def check(self, db_valid):
        dut = self.dut
        model = self.model
        where = f"cycle {self.cycle}"
        if int(dut.db_ready_o.value) != 1:
            raise Mismatch(f"{where}: db_ready_o low out of reset")

        want = model.qpc_request()
        valid = int(dut.qpc_req_valid_o.value)
        if valid != (want is not None):
            raise Mismatch(f"{where}: QPC valid {valid}, model expects {want}")
        if valid:
            index = int(dut.qpc_index_o.value)
            if index != want or int(dut.qpc_op_o.value) != OP_PREFETCH or not int(dut.qpc_rest_zero_o.value):
                raise Mismatch(f"{where}: QPC request index {index:#x}, model expects {want:#x}")
            func = int(dut.qpc_func_o.value)
            if func != model.qpc_func():
                raise Mismatch(f"{where}: QPC request function {func}, model expects {model.qpc_func()}")
            if int(dut.qpc_req_ready_i.value):
                self.issued_qpc.append(index)
                self.issued_qpc_funcs.append(func)

        want = model.mtt_request()
        valid = int(dut.mtt_req_valid_o.value)
        if valid != (want is not None):
            raise Mismatch(f"{where}: MTT valid {valid}, model expects {want}")
        if valid:
            index = int(dut.mtt_index_o.value)
            if index != want or int(dut.mtt_op_o.value) != OP_PREFETCH or not int(dut.mtt_rest_zero_o.value):
                raise Mismatch(f"{where}: MTT request index {index:#x}, model expects {want:#x}")
            func = int(dut.mtt_func_o.value)
            if func != model.mtt_func():
                raise Mismatch(f"{where}: MTT request function {func}, model expects {model.mtt_func()}")
            if int(dut.mtt_req_ready_i.value):
                self.issued_mtt.append(index)
                self.issued_mtt_funcs.append(func)

        drop = int(dut.hint_drop_o.value)
        if drop != model.hint_drop(db_valid):
            raise Mismatch(f"{where}: hint drop {drop}, model expects {int(model.hint_drop(db_valid))}")
        self.hint_drops += drop
        drop = int(dut.mtt_drop_o.value)
        if drop != model.mtt_drop():
            raise Mismatch(f"{where}: MTT drop {drop}, model expects {int(model.mtt_drop())}")
        self.mtt_drops += drop

    async def idle(self, cycles, **ready):
        for _ in range(cycles):
            await self.cycle_with(**ready)


@cocotb.test()
async def test_hint_queue(dut):
    """Ten hints against a stalled port: eight queue, two drop, then leave in order."""
    bench = Bench(dut)
    await bench.start()
    qpns = [0x10 + 3 * n for n in range(10)]
    for qpn in qpns:
        await bench.cycle_with(db=qpn, qpc_ready=0)
    assert bench.hint_drops == 2, f"{bench.hint_drops} hints dropped, expected 2"
    # A stalled port keeps offering the same head
    await bench.idle(5, qpc_ready=0)
    await bench.idle(12)
    assert bench.issued_qpc == qpns[:HINT_DEPTH], f"issued {bench.issued_qpc}"

    # One hint a cycle while the port takes one a cycle never drops
    bench.issued_qpc.clear()
    for qpn in range(100, 140):
        await bench.cycle_with(db=qpn)
    await bench.idle(4)
    assert bench.issued_qpc == list(range(100, 140))
    assert bench.hint_drops == 2


@cocotb.test()
async def test_sequential_scan(dut):
    """Reads of MTT entries 0 to 63 with gaps prefetch lines 2 to 8, each once."""
    bench = Bench(dut)
    await bench.start()
    for index in range(64):
        await bench.cycle_with(read=index)
        await bench.cycle_with()
    await bench.idle(10)
    lines = [index >> OFFSET_BITS for index in bench.issued_mtt]
    assert lines == list(range(2, 9)), f"prefetched lines {lines}"
    assert all(index % 8 == 0 for index in bench.issued_mtt)
    assert bench.mtt_drops == 0

    # Every other entry with two quiet cycles between reads gives the same lines
    bench.issued_mtt.clear()
    for index in range(800, 864, 2):
        await bench.cycle_with(read=index)
        await bench.idle(2)
    await bench.idle(10)
    lines = [index >> OFFSET_BITS for index in bench.issued_mtt]
    assert lines == list(range(102, 109)), f"prefetched lines {lines}"

    # A scan at one read a cycle leaves no quiet cycle, so four lines wait in
    # the queue until it ends and the other three are dropped, once each
    bench.issued_mtt.clear()
    for index in range(1600, 1664):
        await bench.cycle_with(read=index)
    assert bench.issued_mtt == []
    await bench.idle(10)
    lines = [index >> OFFSET_BITS for index in bench.issued_mtt]
    assert lines == list(range(202, 206)), f"prefetched lines {lines}"
    assert bench.mtt_drops == 3, f"{bench.mtt_drops} MTT prefetches dropped, expected 3"


@cocotb.test()
async def test_stream_edges(dut):
    """No prefetch past the last line, of a line already seen, or from a stale line."""
    bench = Bench(dut)
    await bench.start()
    top = LINE_MAX << OFFSET_BITS
    await bench.cycle_with(read=top - 8)
    await bench.cycle_with(read=top)
    # Line 6 is in the table when 5 follows 4
    for line in (6, 4, 5):
        await bench.cycle_with(read=line << OFFSET_BITS)
    # Line 20 leaves the table after four other lines, so 21 finds no stream
    for line in (20, 40, 50, 60, 70, 21):
        await bench.cycle_with(read=line << OFFSET_BITS)
    await bench.idle(10)
    assert bench.issued_mtt == [], f"prefetched {bench.issued_mtt}"

    # A line read again moves to the front and keeps its stream alive
    for line in (30, 80, 81, 82, 30, 83, 31):
        await bench.cycle_with(read=line << OFFSET_BITS)
    await bench.idle(10)
    lines = [index >> OFFSET_BITS for index in bench.issued_mtt]
    assert lines == [82, 83, 84, 32], f"prefetched lines {lines}"


@cocotb.test()
async def test_mtt_queue_full(dut):
    """With the MTT port stalled, four prefetches queue and the next drops."""
    bench = Bench(dut)
    await bench.start()
    # Six streams of two lines each, each stream queueing one prefetch
    for base in (100, 200, 300, 400, 500, 600):
        await bench.cycle_with(read=base << OFFSET_BITS, mtt_ready=0)
        await bench.cycle_with(read=(base + 1) << OFFSET_BITS, mtt_ready=0)
    await bench.idle(6, mtt_ready=0)
    assert bench.mtt_drops == 2, f"{bench.mtt_drops} MTT prefetches dropped, expected 2"
    await bench.idle(8)
    lines = [index >> OFFSET_BITS for index in bench.issued_mtt]
    assert lines == [102, 202, 302, 402], f"prefetched lines {lines}"

    # A later read of a line already in the table does not try again
    bench.issued_mtt.clear()
    await bench.cycle_with(read=(501 << OFFSET_BITS) + 1)
    await bench.idle(8)
    assert bench.issued_mtt == [] and bench.mtt_drops == 2

    # A stream that starts again finds line 202 among the lines queued
    # lately and skips it, while line 203 is queued as usual
    for line in (700, 710, 720, 730, 200, 201, 202):
        await bench.cycle_with(read=line << OFFSET_BITS)
        await bench.cycle_with()
    await bench.idle(8)
    lines = [index >> OFFSET_BITS for index in bench.issued_mtt]
    assert lines == [203], f"prefetched lines {lines}"


@cocotb.test()
async def test_random_mix(dut):
    """Hints, scans and random reads under random back-pressure and resets."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(int(cocotb.RANDOM_SEED) if hasattr(cocotb, "RANDOM_SEED") else 11)
    scanners = [rng.randrange(0, 1 << 20) << OFFSET_BITS for _ in range(3)]
    # Every pairing of load and back-pressure, so both queues fill and drain
    settings = [(hint_p, qpc_p, mtt_p) for hint_p in (0.05, 0.4, 0.9) for qpc_p in (0.1, 0.5, 1.0)
                for mtt_p in (0.05, 0.5, 1.0)]
    rng.shuffle(settings)
    for phase, (hint_p, qpc_p, mtt_p) in enumerate(settings):
        read_p = rng.choice([0.3, 0.7, 1.0])
        busy_p = rng.choice([0.0, 0.2, 0.5])
        for _ in range(1000):
            db = rng.randrange(1 << 24) if rng.random() < hint_p else None
            read = None
            if rng.random() < read_p:
                pick = rng.randrange(5)
                if pick < 3:
                    read = scanners[pick]
                    scanners[pick] = (scanners[pick] + rng.choice([1, 1, 2, 8])) % (1 << 24)
                elif pick == 3:
                    read = rng.randrange(1 << 24)
                else:
                    read = rng.choice([0, 8, 16, (1 << 24) - 1, (1 << 24) - 9])
            busy = int(read is not None or rng.random() < busy_p)
            await bench.cycle_with(db=db, read=read, qpc_ready=int(rng.random() < qpc_p),
                                   mtt_ready=int(rng.random() < mtt_p), busy=busy)
        if phase % 2 == 1:
            await bench.reset(cycles=rng.randrange(1, 4))
    dut._log.info("random mix: %d QPC and %d MTT prefetches issued, %d hint and %d MTT drops",
                  len(bench.issued_qpc), len(bench.issued_mtt), bench.hint_drops, bench.mtt_drops)
    assert bench.issued_qpc and bench.issued_mtt and bench.hint_drops and bench.mtt_drops


@cocotb.test()
async def test_mtt_yields_to_clients(dut):
    """An MTT prefetch waits while others ask for MTT every cycle, and once offered stays offered."""
    bench = Bench(dut)
    await bench.start()
    for line in (40, 41, 42):
        await bench.cycle_with(read=line << OFFSET_BITS)
    # Clients keep asking, with writes that the read tap does not see
    for _ in range(30):
        await bench.cycle_with(busy=1)
    assert bench.issued_mtt == [] and not int(dut.mtt_req_valid_o.value)
    # One quiet cycle, then the head is offered and held against a stalled port
    await bench.cycle_with(busy=0, mtt_ready=0)
    for _ in range(5):
        await bench.cycle_with(busy=1, mtt_ready=0)
        assert int(dut.mtt_req_valid_o.value), "offered prefetch withdrawn"
    await bench.cycle_with(busy=1)
    await bench.idle(3, busy=1)
    lines = [index >> OFFSET_BITS for index in bench.issued_mtt]
    assert lines == [42], f"prefetched lines {lines}"
    await bench.idle(3, busy=0)
    lines = [index >> OFFSET_BITS for index in bench.issued_mtt]
    assert lines == [42, 43], f"prefetched lines {lines}"


@cocotb.test()
async def test_functions_carried(dut):
    """A QPC prefetch carries its hint's function, an MTT prefetch that of the read that brought in line k."""
    bench = Bench(dut)
    await bench.start()
    hints = [(0x40, 5), (0x41, 63), (0x42, 0), (0x40, 17)]
    for qpn, func in hints:
        await bench.cycle_with(db=qpn, db_func=func, qpc_ready=0)
    await bench.idle(6)
    assert list(zip(bench.issued_qpc, bench.issued_qpc_funcs)) == hints, (
        f"QPC prefetches {list(zip(bench.issued_qpc, bench.issued_qpc_funcs))}")

    # Line 10 under function 3, then line 11 under 9 queues line 12 under 9.
    # The second read of line 21 (function 60) finds it in the table, so line
    # 22 keeps the function of the first (44).
    await bench.cycle_with(read=10 << OFFSET_BITS, read_func=3)
    await bench.cycle_with(read=(11 << OFFSET_BITS) + 4, read_func=9)
    await bench.idle(8)
    await bench.cycle_with(read=20 << OFFSET_BITS, read_func=1)
    await bench.cycle_with(read=21 << OFFSET_BITS, read_func=44)
    await bench.cycle_with(read=(21 << OFFSET_BITS) + 1, read_func=60)
    await bench.idle(8)
    issued = [(index >> OFFSET_BITS, func) for index, func in zip(bench.issued_mtt, bench.issued_mtt_funcs)]
    assert issued == [(12, 9), (22, 44)], f"MTT prefetches (line, function) {issued}"
