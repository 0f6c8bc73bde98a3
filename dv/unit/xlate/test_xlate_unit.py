"""Unit tests of the translation unit.

The testbench plays six translation clients and the MPT and MTT caches (as
requester 6, with random grants and latencies, hits at exactly five cycles
after the grant). Every response is checked against the walk of xlate_model,
and every request port and response port against the handshake rules. Each
cache read must be one the model's walks make, under the function of the
translation that makes it."""

import os
import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from xlate_model import (
    INDEX_LIMIT,
    MPT_REQ_FIELDS,
    MPT_RSP_FIELDS,
    MTT_REQ_FIELDS,
    MTT_RSP_FIELDS,
    ST_HOST_ERR,
    ST_OK,
    ST_POISONED,
    ST_RANGE_ERR,
    STATUS_NAMES,
    XL_OK,
    XL_REQ_FIELDS,
    XL_RSP_FIELDS,
    MptEntry,
    MttEntry,
    pack,
    unpack,
    walk,
    width,
)

NUM_CLIENTS = 6
SLOTS = 16
CLIENT_CREDITS = 4
HIT_LATENCY = 5
OP_READ = 0
MPT_SIZE = 2048
MTT_SIZE = INDEX_LIMIT - 4096
XL_REQ_BITS = width(XL_REQ_FIELDS)
XL_RSP_BITS = width(XL_RSP_FIELDS)


class CheckError(AssertionError):
    pass


def check(condition, message):
    if not condition:
        raise CheckError(message)


# Tables
class Tables:
    """MPT and MTT contents and the status each read of an index gets."""

    def __init__(self, rng):
        self.rng = rng
        self.mpt = {}
        self.mpt_status = {}
        self.mtt = {}
        self.mtt_status = {}

    def mpt_read(self, index):
        if index >= MPT_SIZE:
            return ST_RANGE_ERR, MptEntry()
        status = self.mpt_status.get(index, ST_OK)
        if status != ST_OK:
            return status, MptEntry()
        return ST_OK, self.mpt.get(index, MptEntry())

    def mtt_read(self, index):
        if index >= MTT_SIZE:
            return ST_RANGE_ERR, MttEntry()
        if index not in self.mtt:
            draw = self.rng.random()
            if draw < 0.01:
                self.mtt_status[index] = ST_HOST_ERR
            elif draw < 0.02:
                self.mtt_status[index] = ST_POISONED
            self.mtt[index] = MttEntry(int(self.rng.random() < 0.93), self.rng.getrandbits(52))
        status = self.mtt_status.get(index, ST_OK)
        if status != ST_OK:
            return status, MttEntry()
        return ST_OK, self.mtt[index]

    def random_entry(self, index):
        rng = self.rng
        levels = rng.choice([0, 1, 1, 2, 2, 2, 3] if rng.random() < 0.1 else [0, 1, 2])
        shift = rng.choice([12, 12, 12, 0, 1, 21, 30, 31, rng.randrange(32)])
        base_kind = rng.random()
        if base_kind < 0.5:
            virt_base = rng.getrandbits(48)
        elif base_kind < 0.75:
            virt_base = (1 << 64) - 1 - rng.getrandbits(40)
        else:
            virt_base = rng.getrandbits(64)
        length_kind = rng.random()
        if length_kind < 0.6:
            length = 1 << rng.randrange(10, 40)
        elif length_kind < 0.9:
            length = rng.getrandbits(64)
        else:
            length = rng.randrange(4)
        if rng.random() < 0.7:
            mtt_index = rng.getrandbits(20)
        else:
            mtt_index = INDEX_LIMIT - 1 - rng.randrange(8192)
        return MptEntry(
            valid=int(rng.random() < 0.95),
            key=(index << 8) | rng.getrandbits(8),
            pd=rng.getrandbits(24),
            access=rng.choice([0xF, 0xF, rng.getrandbits(4)]),
            levels=levels,
            page_shift=shift,
            virt_base=virt_base,
            length=length,
            mtt_index=mtt_index,
            phys_base=rng.getrandbits(64),
        )

    def fill(self, count):
        for _ in range(count):
            index = self.rng.randrange(MPT_SIZE)
            self.mpt[index] = self.random_entry(index)
            draw = self.rng.random()
            if draw < 0.03:
                self.mpt_status[index] = ST_HOST_ERR
            elif draw < 0.06:
                self.mpt_status[index] = ST_POISONED

    def random_request(self):
        rng = self.rng
        request = dict(
            func=rng.randrange(64), tag=0, key=rng.getrandbits(32), pd=rng.getrandbits(24), access=rng.getrandbits(4)
        )
        request["virt_addr"] = rng.getrandbits(64)
        request["length"] = rng.getrandbits(32)
        if self.mpt and rng.random() < 0.9:
            m = self.mpt[rng.choice(sorted(self.mpt))]
            request["key"] = m.key if rng.random() < 0.92 else (m.key ^ (1 << rng.randrange(8)))
            if rng.random() < 0.92:
                request["pd"] = m.pd
            if rng.random() < 0.92:
                request["access"] &= m.access
            span = max(1, min(m.length, 1 << 40))
            if rng.random() < 0.85:
                request["virt_addr"] = min(m.virt_base + rng.randrange(span), (1 << 64) - 1)
            else:
                request["virt_addr"] = (m.virt_base + rng.randrange(-64, 64)) % (1 << 64)
            length_kind = rng.random()
            if length_kind < 0.5:
                request["length"] = rng.randrange(65)
            elif length_kind < 0.6:
                request["length"] = 0
            elif length_kind < 0.9:
                request["length"] = rng.randrange(1, 1 << min(m.page_shift + 1, 32))
        return request


# Caches
class Cache:
    """One cache seen from requester 6: grants, then a response per read."""

    def __init__(self, name, tables, rng, req_fields, rsp_fields, read, encode_bits):
        self.name = name
        self.tables = tables
        self.rng = rng
        self.req_fields = req_fields
        self.rsp_fields = rsp_fields
        self.read = read
        self.encode_bits = encode_bits
        self.grant_rate = 0.7
        self.hit_rate = 0.6
        self.max_miss = 60
        self.pending = []
        self.shown = None
        self.last = None
        self.reads = Counter()
        self.expected = Counter()
        self.grants = 0

    def reset(self):
        self.pending = []
        self.shown = None
        self.last = None

    def drive(self, cycle, ready_signal, valid_signal, rsp_signal):
        ready_signal.value = int(self.rng.random() < self.grant_rate)
        due = [entry for entry in self.pending if entry[0] <= cycle]
        if due:
            self.shown = min(due, key=lambda entry: (entry[0], entry[1]))
            valid_signal.value = 1
            rsp_signal.value = self.shown[2]
        else:
            self.shown = None
            valid_signal.value = 0
            rsp_signal.value = 0

    def sample(self, cycle, valid, ready, word, rsp_ready):
        if self.last is not None:
            check(valid and word == self.last, f"{self.name} request dropped or changed while not granted")
        self.last = None
        if valid:
            request = unpack(self.req_fields, word)
            check(request["op"] == OP_READ, f"{self.name} request is not a read")
            check(request["mask"] == 0 and request["data"] == 0, f"{self.name} read carries data")
            if ready:
                self.grants += 1
                index = request["index"]
                read = (request["func"], index)
                self.reads[read] += 1
                check(
                    self.reads[read] <= self.expected[read],
                    f"{self.name} read of index {index:#x} under function {request['func']}"
                    f" that no accepted translation of that function makes",
                )
                status, entry = self.read(index)
                latency = HIT_LATENCY
                if self.rng.random() >= self.hit_rate:
                    latency = self.rng.randrange(HIT_LATENCY + 1, self.max_miss + 1)
                rsp = pack(
                    self.rsp_fields,
                    dict(tag=request["tag"], status=status, data=entry.encode() if status == ST_OK else 0),
                )
                self.pending.append((cycle + latency, self.grants, rsp))
            else:
                self.last = word
        if self.shown is not None:
            check(rsp_ready, f"{self.name} response refused")
            self.pending.remove(self.shown)


# Clients
class Client:
    def __init__(self, index, rng):
        self.index = index
        self.rng = rng
        self.queue = []
        self.current = None
        self.outstanding = {}
        self.next_tag = 0
        self.rate = 0.5
        self.ready_rate = 0.7
        self.shown = None
        self.ready = 0

    def reset(self):
        self.current = None
        self.outstanding = {}
        self.shown = None

    def drive(self):
        if self.current is None and self.queue and self.rng.random() < self.rate:
            request = self.queue.pop(0)
            request["tag"] = self.next_tag
            self.next_tag = (self.next_tag + 1) % 256
            self.current = request
        self.ready = int(self.rng.random() < self.ready_rate)


# SIM_SEED moves every test to other random streams
SEED_OFFSET = 1000 * (int(os.environ.get("COCOTB_RANDOM_SEED", "1")) - 1)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        seed += SEED_OFFSET
        self.rng = random.Random(seed)
        self.tables = Tables(random.Random(seed + 1))
        self.clients = [Client(c, random.Random(seed * 10 + c)) for c in range(NUM_CLIENTS)]
        self.mpt = Cache(
            "MPT", self.tables, random.Random(seed + 2), MPT_REQ_FIELDS, MPT_RSP_FIELDS, self.tables.mpt_read, 512
        )
        self.mtt = Cache(
            "MTT", self.tables, random.Random(seed + 3), MTT_REQ_FIELDS, MTT_RSP_FIELDS, self.tables.mtt_read, 64
        )
        self.cycle = 0
        self.start = 0
        self.in_reset = True
        self.expected_mpt = self.mpt.expected
        self.expected_mtt = self.mtt.expected
        self.statuses = Counter()
        self.ok_levels = Counter()
        self.accepted = 0
        self.completed = 0
        self.latencies = []

    async def start_clock(self, clock):
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        for name in ["req_valid_i", "req_i", "rsp_ready_i", "mpt_req_ready_i", "mpt_rsp_valid_i", "mpt_rsp_i"]:
            getattr(dut, name).value = 0
        for name in ["mtt_req_ready_i", "mtt_rsp_valid_i", "mtt_rsp_i"]:
            getattr(dut, name).value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)

    def expect(self, request):
        mpt_reads = []
        mtt_reads = []

        def mpt_read(index):
            mpt_reads.append(index)
            return self.tables.mpt_read(index)

        def mtt_read(index):
            mtt_reads.append(index)
            return self.tables.mtt_read(index)

        result = walk(request, mpt_read, mtt_read)
        func = request.get("func", 0)
        self.expected_mpt.update((func, index) for index in mpt_reads)
        self.expected_mtt.update((func, index) for index in mtt_reads)
        levels = None
        if request["key"] >> 8 in self.tables.mpt:
            levels = self.tables.mpt[request["key"] >> 8].levels
        return result, levels

    async def run(self, cycles=None, until_idle=False, limit=200000, reset_at=None, reset_hook=None):
        """Run the cycle loop for a number of cycles, or until every queue is empty."""
        dut = self.dut
        end = self.cycle + cycles if cycles is not None else None
        rsp_ready_prev = [0] * NUM_CLIENTS
        rsp_valid_prev = [0] * NUM_CLIENTS
        rsp_prev = [0] * NUM_CLIENTS
        start_pointer = 0
        while True:
            if end is not None and self.cycle >= end:
                break
            if until_idle and self.idle():
                break
            check(self.cycle < limit, "walks did not complete in time")
            await FallingEdge(dut.clk_i)
            if reset_at is not None and self.cycle == reset_at[0]:
                dut.rst_ni.value = 0
                self.in_reset = True
            if reset_at is not None and self.cycle == reset_at[1]:
                dut.rst_ni.value = 1
                self.in_reset = False
                if reset_hook is not None:
                    reset_hook(self)
                rsp_valid_prev = [0] * NUM_CLIENTS
                start_pointer = 0

            # Drive
            valid = 0
            req_word = 0
            ready = 0
            for client in self.clients:
                client.drive()
                if client.current is not None:
                    valid |= 1 << client.index
                    req_word |= pack(XL_REQ_FIELDS, client.current) << (client.index * XL_REQ_BITS)
                ready |= client.ready << client.index
            dut.req_valid_i.value = valid
            dut.req_i.value = req_word
            dut.rsp_ready_i.value = ready
            self.mpt.drive(self.cycle, dut.mpt_req_ready_i, dut.mpt_rsp_valid_i, dut.mpt_rsp_i)
            self.mtt.drive(self.cycle, dut.mtt_req_ready_i, dut.mtt_rsp_valid_i, dut.mtt_rsp_i)

            await ReadOnly()
            req_ready = int(dut.req_ready_o.value)
            rsp_valid = int(dut.rsp_valid_o.value)
            rsp_word = int(dut.rsp_o.value)
            mpt_valid = int(dut.mpt_req_valid_o.value)
            mtt_valid = int(dut.mtt_req_valid_o.value)
            mpt_rsp_ready = int(dut.mpt_rsp_ready_o.value)
            mtt_rsp_ready = int(dut.mtt_rsp_ready_o.value)

            if self.in_reset:
                check(req_ready == 0 and rsp_valid == 0, "translation port active in reset")
                check(mpt_valid == 0 and mtt_valid == 0, "cache request valid in reset")
                check(mpt_rsp_ready == 0 and mtt_rsp_ready == 0, "cache response ready in reset")
                for client in self.clients:
                    client.reset()
                self.mpt.reset()
                self.mtt.reset()
                self.cycle += 1
                continue

            # Intake, exactly round-robin over the clients that may be served
            busy = sum(len(client.outstanding) for client in self.clients)
            eligible = [
                c
                for c in range(NUM_CLIENTS)
                if (valid >> c) & 1 and len(self.clients[c].outstanding) < CLIENT_CREDITS and busy < SLOTS
            ]
            expected_pick = None
            if eligible:
                expected_pick = min(eligible, key=lambda c: (c - start_pointer) % NUM_CLIENTS)
                start_pointer = (expected_pick + 1) % NUM_CLIENTS
            check(
                req_ready == (0 if expected_pick is None else 1 << expected_pick),
                f"cycle {self.cycle}: ready {req_ready:06b}, expected client {expected_pick}"
                f" (valid {valid:06b}, busy {busy})",
            )
            if expected_pick is not None:
                client = self.clients[expected_pick]
                request = client.current
                check(request["tag"] not in client.outstanding, "testbench reused a tag")
                result, levels = self.expect(request)
                client.outstanding[request["tag"]] = (result, levels, self.cycle)
                client.current = None
                self.accepted += 1

            # Responses
            for c, client in enumerate(self.clients):
                shown = (rsp_valid >> c) & 1
                word = (rsp_word >> (c * XL_RSP_BITS)) & ((1 << XL_RSP_BITS) - 1)
                if rsp_valid_prev[c] and not rsp_ready_prev[c]:
                    check(shown and word == rsp_prev[c], f"client {c} response dropped or changed while not taken")
                rsp_valid_prev[c] = shown
                rsp_ready_prev[c] = client.ready
                rsp_prev[c] = word
                if shown and client.ready:
                    rsp = unpack(XL_RSP_FIELDS, word)
                    check(rsp["tag"] in client.outstanding, f"client {c} response with unknown tag {rsp['tag']}")
                    result, levels, accepted_at = client.outstanding.pop(rsp["tag"])
                    got = (STATUS_NAMES[rsp["status"]] if rsp["status"] < 8 else rsp["status"], hex(rsp["phys_addr"]))
                    want = (STATUS_NAMES[result.status], hex(result.phys_addr))
                    check(got == want, f"client {c} tag {rsp['tag']}: got {got}, expected {want}")
                    self.statuses[STATUS_NAMES[result.status]] += 1
                    if result.status == XL_OK:
                        self.ok_levels[levels] += 1
                    self.completed += 1
                    self.latencies.append(self.cycle - accepted_at)

            # Caches
            self.mpt.sample(self.cycle, mpt_valid, int(dut.mpt_req_ready_i.value), int(dut.mpt_req_o.value), mpt_rsp_ready)
            self.mtt.sample(self.cycle, mtt_valid, int(dut.mtt_req_ready_i.value), int(dut.mtt_req_o.value), mtt_rsp_ready)
            self.cycle += 1

    def idle(self):
        return all(not client.queue and client.current is None and not client.outstanding for client in self.clients)

    def load(self, count):
        for _ in range(count):
            self.clients[self.rng.randrange(NUM_CLIENTS)].queue.append(self.tables.random_request())

    def check_reads(self):
        check(self.mpt.reads == self.expected_mpt, "MPT reads differ from the walks'")
        check(self.mtt.reads == self.expected_mtt, "MTT reads differ from the walks'")


async def bring_up(dut, seed, clock=True):
    bench = Bench(dut, seed)
    await bench.start_clock(clock)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    bench.in_reset = False
    return bench


@cocotb.test()
async def test_example(dut):
    """The worked example of the specification, then one walk per level count."""
    bench = await bring_up(dut, 11)
    tables = bench.tables
    tables.mpt[5] = MptEntry(
        valid=1,
        key=0x0501,
        pd=7,
        access=0xF,
        levels=2,
        page_shift=12,
        virt_base=0x7000_0000,
        length=0x10_0000,
        mtt_index=64,
        phys_base=0,
    )
    tables.mtt[66] = MttEntry(1, 800)
    tables.mtt[802] = MttEntry(1, 0x12345)
    request = dict(func=42, tag=0, key=0x0501, pd=7, access=1, virt_addr=0x7001_2340, length=256)
    result, _ = bench.expect(dict(request))
    check(result.status == XL_OK and result.phys_addr == 0x1234_5340, "model disagrees with the worked example")
    bench.expected_mpt.clear()
    bench.expected_mtt.clear()
    bench.clients[0].queue.append(request)
    bench.clients[0].rate = 1.0
    await bench.run(until_idle=True, limit=2000)
    check(bench.statuses["XL_OK"] == 1, "the example did not complete")
    bench.check_reads()
    check(bench.mpt.reads == Counter({(42, 5): 1}), f"MPT reads {dict(bench.mpt.reads)}, expected index 5 of function 42")
    check(
        bench.mtt.reads == Counter({(42, 66): 1, (42, 802): 1}),
        f"MTT reads {dict(bench.mtt.reads)}, expected the directory entry 66 and the leaf 802 of function 42",
    )


@cocotb.test()
async def test_random(dut):
    """Random translations from six clients with random grants, latencies and back-pressure."""
    bench = await bring_up(dut, 21)
    bench.tables.fill(40)
    bench.load(2500)
    await bench.run(until_idle=True)
    bench.check_reads()
    dut._log.info(f"statuses {dict(bench.statuses)}, OK by levels {dict(bench.ok_levels)}")
    for name in STATUS_NAMES:
        check(bench.statuses[name] > 0, f"no {name} in the random run")
    for levels in (0, 1, 2):
        check(bench.ok_levels[levels] > 0, f"no successful walk of {levels} levels")


@cocotb.test()
async def test_full(dut):
    """Slow caches and slow clients, so that every slot and every credit is used."""
    bench = await bring_up(dut, 31)
    bench.tables.fill(40)
    for client in bench.clients:
        client.rate = 1.0
        client.ready_rate = 0.15
    for cache in (bench.mpt, bench.mtt):
        cache.hit_rate = 0.1
        cache.max_miss = 333
    bench.load(300)
    await bench.run(until_idle=True)
    bench.check_reads()


@cocotb.test()
async def test_reset(dut):
    """A reset while walks are in flight, and a translation in the first cycle after it."""
    bench = await bring_up(dut, 41)
    bench.tables.fill(40)
    for cache in (bench.mpt, bench.mtt):
        cache.max_miss = 40
    bench.load(300)
    first = {}

    def after_reset(bench):
        for client in bench.clients:
            client.queue.clear()
        client = bench.clients[3]
        client.current = dict(tag=200, key=0, pd=0, access=0, virt_addr=0, length=0)
        first["tag"] = 200

    await bench.run(cycles=200, reset_at=(150, 153), reset_hook=after_reset)
    check(bench.cycle > 153, "reset window not reached")
    await bench.run(until_idle=True, limit=bench.cycle + 2000)
    check(bench.accepted > 0, "nothing accepted")


@cocotb.test()
async def test_hits(dut):
    """Every read a hit and every port ready: accepted translations per cycle, for the log."""
    for levels in (0, 1, 2):
        bench = await bring_up(dut, 51 + levels, clock=levels == 0)
        tables = bench.tables
        for index in range(8):
            tables.mpt[index] = MptEntry(
                valid=1,
                key=index << 8,
                pd=1,
                access=0xF,
                levels=levels,
                page_shift=12,
                virt_base=0,
                length=1 << 30,
                mtt_index=0,
                phys_base=0x1000,
            )
        for index in range(1 << 12):
            tables.mtt[index] = MttEntry(1, index)
        for client in bench.clients:
            client.rate = 1.0
            client.ready_rate = 1.0
            for n in range(100):
                client.queue.append(
                    dict(
                        func=(client.index * 11 + n) % 64,
                        tag=0,
                        key=(n % 8) << 8,
                        pd=1,
                        access=1,
                        virt_addr=(n * 4096 + 8) % (1 << 24),
                        length=8,
                    )
                )
        for cache in (bench.mpt, bench.mtt):
            cache.grant_rate = 1.0
            cache.hit_rate = 1.0
        start = bench.cycle
        await bench.run(until_idle=True, limit=20000)
        cycles = bench.cycle - start
        bench.check_reads()
        check(bench.statuses["XL_OK"] == 600, "not every walk succeeded")
        dut._log.info(
            f"{levels} levels, all hits: {600 / cycles:.2f} translations per cycle,"
            f" latency {min(bench.latencies)} to {max(bench.latencies)} cycles"
        )
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
