"""RAM wrappers against ram_model at every shape of sb_top and a few more, all shapes at once."""

import json
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from ram_model import SinglePortModel, TwoPortModel

SHAPES = json.loads(Path(os.environ["RAM_SHAPES"]).read_text())
MIX_CYCLES = int(os.environ.get("RAM_MIX_CYCLES", "2000"))
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def address_bits(depth):
    return max(1, (depth - 1).bit_length())


def known(handle):
    """The integer on a port, or None while any bit is X or Z."""
    try:
        return int(handle.value)
    except ValueError:
        return None


def gray_order(depth):
    """Every address once, each one bit away from the one before."""
    order = [index ^ (index >> 1) for index in range(1 << address_bits(depth))]
    return [address for address in order if address < depth]


def reversed_order(depth):
    """Every address once, the top address bits changing fastest."""
    bits = address_bits(depth)
    order = [int(f"{index:0{bits}b}"[::-1], 2) for index in range(1 << bits)]
    return [address for address in order if address < depth]


def pattern_words(depth, width, rng):
    """A word per address, apart from every other word in any run of address_bits(depth) bits.

    Bit j of the word at address a is bit (j mod B) of a, for B address
    bits, so every bit takes both values over the words. All words are then
    inverted under one random mask, which keeps them apart and gives each
    column of macros a pattern of its own.
    """
    bits = address_bits(depth)
    mask = rng.getrandbits(width)
    words = []
    for address in range(depth):
        word = 0
        for position in range(width):
            word |= ((address >> (position % bits)) & 1) << position
        words.append(word ^ mask)
    return words


def near(address, depth, rng):
    """An address one bit away from the given one, or a random one."""
    if rng.random() < 0.5:
        return rng.randrange(depth)
    return (address ^ (1 << rng.randrange(address_bits(depth)))) % depth


class Port:
    """Common part of the two drivers: the check of the read word every cycle."""

    def __init__(self, kind, block, clock, depth, width, seed):
        self.block = block
        self.clock = clock
        self.depth = depth
        self.width = width
        self.name = f"{kind} {depth} x {width}"
        self.rng = random.Random(seed)
        self.cycle = 0
        self.reads = 0
        self.holds = 0
        self.error = None
        data, addr = (block.rdata, block.addr) if kind == "sb_ram_1rw" else (block.rd_data, block.rd_addr)
        if len(data) != width or len(addr) != address_bits(depth):
            raise AssertionError(f"{self.name}: the harness instance has another shape")

    def check(self, port, expected, fresh, what):
        if expected is None:
            return
        got = known(port)
        if got != expected:
            self.error = f"{self.name}: cycle {self.cycle}, {what}: {self.describe(got, expected)}"
            return
        if fresh:
            self.reads += 1
        else:
            self.holds += 1

    def describe(self, got, expected):
        """Which bits differ, and whose word came back if it is another address's."""
        if got is None:
            return "read X"
        wrong = got ^ expected
        positions = [bit for bit in range(self.width) if (wrong >> bit) & 1]
        text = f"{len(positions)} bits wrong, from bit {positions[0]} to {positions[-1]}"
        owners = [address for address, word in self.model.words.items() if word == got]
        if owners:
            text += f", read the word of address {owners[0]}"
        return text


class SinglePort(Port):
    """Drives one sb_ram_1rw of the harness.

    A script yields ("read", address), ("write", address, value) or
    ("idle",) for each cycle, as the access named in that cycle. The driver
    gives the write data a cycle later, as the wrapper takes it, and drives
    random values on every input the access does not use.
    """

    def __init__(self, block, clock, depth, width, seed):
        super().__init__("sb_ram_1rw", block, clock, depth, width, seed)
        self.model = SinglePortModel(depth, width)
        self.write_value = None
        self.last_read = None
        self.read_due = False

    async def run(self, script):
        block, rng = self.block, self.rng
        for step in list(script) + [("idle",), ("idle",)]:
            op = step[0]
            en = op != "idle"
            we = op == "write" if en else rng.getrandbits(1)
            addr = step[1] if en else rng.randrange(1 << address_bits(self.depth))
            wdata = self.write_value if self.write_value is not None else rng.getrandbits(self.width)
            block.en.value = int(en)
            block.we.value = int(we)
            block.addr.value = addr
            block.wdata.value = wdata
            self.model.edge(en, we, addr, wdata)

            await FallingEdge(self.clock)
            self.cycle += 1
            what = f"read of {self.last_read}" if self.read_due else f"word of the last read ({self.last_read}) held"
            self.check(block.rdata, self.model.rdata, self.read_due, what)
            if self.error:
                return
            self.read_due = self.model.pending is not None and not self.model.pending[0]
            if self.read_due:
                self.last_read = addr
            self.write_value = step[2] if op == "write" else None


class TwoPort(Port):
    """Drives one sb_ram_1r1w of the harness.

    A script yields (read, write) for each cycle, where read is an address
    or None and write is (address, value) or None.
    """

    def __init__(self, block, clock, depth, width, seed):
        super().__init__("sb_ram_1r1w", block, clock, depth, width, seed)
        self.model = TwoPortModel(depth, width)
        self.last_read = None

    async def run(self, script):
        block, rng = self.block, self.rng
        span = 1 << address_bits(self.depth)
        for read, write in list(script) + [(None, None)]:
            block.rd_en.value = int(read is not None)
            block.rd_addr.value = read if read is not None else rng.randrange(span)
            block.wr_en.value = int(write is not None)
            block.wr_addr.value = write[0] if write else rng.randrange(span)
            block.wr_data.value = write[1] if write else rng.getrandbits(self.width)
            self.model.edge(read is not None, read, write is not None, *(write or (0, 0)))

            await FallingEdge(self.clock)
            self.cycle += 1
            if read is not None:
                self.last_read = read
            what = f"read of {read}" if read is not None else f"word of the last read ({self.last_read}) held"
            self.check(block.rd_data, self.model.rdata, read is not None, what)
            if self.error:
                return


async def start(dut):
    """Clock, reset, and a driver for every instance of the harness."""
    single = [SinglePort(dut.g_1rw[index], dut.clk_i, depth, width, SEED * 1000 + index)
              for index, (depth, width, _) in enumerate(SHAPES["sb_ram_1rw"])]
    double = [TwoPort(dut.g_1r1w[index], dut.clk_i, depth, width, SEED * 1000 + 500 + index)
              for index, (depth, width, _) in enumerate(SHAPES["sb_ram_1r1w"])]
    for port in single:
        port.block.en.value = 0
    for port in double:
        port.block.rd_en.value = 0
        port.block.wr_en.value = 0

    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    return single, double


async def run_all(ports, scripts):
    tasks = [cocotb.start_soon(port.run(script)) for port, script in zip(ports, scripts)]
    for task in tasks:
        await task
    errors = [port.error for port in ports if port.error]
    assert not errors, "\n".join(errors)
    for port in ports:
        assert port.reads > 0, f"{port.name}: no read was checked"


# Scripts of the single-port wrapper

def fill_single(port, words, order):
    for address in order:
        yield ("write", address, words[address])


def every_word_single(port):
    words = pattern_words(port.depth, port.width, port.rng)
    yield from fill_single(port, words, gray_order(port.depth))
    for address in reversed_order(port.depth):
        yield ("read", address)


def hold_single(port):
    """Reads followed by writes and idles, the last one to the word just read."""
    rng, depth = port.rng, port.depth
    words = [rng.getrandbits(port.width) for _ in range(depth)]
    yield from fill_single(port, words, range(depth))
    top = 1 << (address_bits(depth) - 1)
    for _ in range(8):
        address = rng.randrange(depth)
        yield ("read", address)
        yield ("idle",)
        yield ("write", (address ^ top) % depth, rng.getrandbits(port.width))
        yield ("write", (address ^ 1) % depth, rng.getrandbits(port.width))
        yield ("idle",)
        yield ("idle",)
        yield ("write", address, rng.getrandbits(port.width))
        yield ("idle",)
        yield ("write", rng.randrange(depth), rng.getrandbits(port.width))
        yield ("read", address)


def mix_single(port):
    rng, depth = port.rng, port.depth
    yield from fill_single(port, [rng.getrandbits(port.width) for _ in range(depth)], range(depth))
    address = 0
    for _ in range(MIX_CYCLES):
        address = near(address, depth, rng)
        pick = rng.random()
        if pick < 0.4:
            yield ("read", address)
        elif pick < 0.75:
            yield ("write", address, rng.getrandbits(port.width))
        else:
            yield ("idle",)
    for address in reversed_order(depth):
        yield ("read", address)


# Scripts of the one-read one-write wrapper

def every_word_double(port):
    words = pattern_words(port.depth, port.width, port.rng)
    for address in gray_order(port.depth):
        yield (None, (address, words[address]))
    for address in reversed_order(port.depth):
        yield (address, None)


def same_edge_double(port):
    """A read and a write of another word at each edge, then every word read back.

    One edge in eight reads and writes the same word. What that read returns
    is not defined, so it is not checked, but the read-back at the end
    shows that no other word changed.
    """
    rng, depth = port.rng, port.depth
    for address in range(depth):
        yield (None, (address, rng.getrandbits(port.width)))
    address = 0
    for _ in range(max(depth, 64)):
        address = rng.randrange(depth)
        if rng.random() < 0.125:
            other = address
        else:
            other = (address ^ (1 << rng.randrange(address_bits(depth)))) % depth
        yield (address, (other, rng.getrandbits(port.width)))
    for address in reversed_order(depth):
        yield (address, None)


def mix_double(port):
    rng, depth = port.rng, port.depth
    for address in range(depth):
        yield (None, (address, rng.getrandbits(port.width)))
    read_address = write_address = 0
    for _ in range(MIX_CYCLES):
        read_address = near(read_address, depth, rng)
        write_address = near(write_address, depth, rng)
        read = read_address if rng.random() < 0.6 else None
        write = (write_address, rng.getrandbits(port.width)) if rng.random() < 0.5 else None
        yield (read, write)
    for address in reversed_order(depth):
        yield (address, None)


# Tests

@cocotb.test()
async def test_1rw_every_word(dut):
    """Every word of every single-port shape written with its own pattern and read back."""
    single, _ = await start(dut)
    await run_all(single, [every_word_single(port) for port in single])
    for port in single:
        assert port.reads == port.depth, f"{port.name}: {port.reads} reads checked"


@cocotb.test()
async def test_1rw_hold(dut):
    """The word of the last read held through writes, to the same word too, and idle cycles."""
    single, _ = await start(dut)
    await run_all(single, [hold_single(port) for port in single])
    for port in single:
        assert port.holds >= 8 * 8, f"{port.name}: {port.holds} held words checked"


@cocotb.test()
async def test_1rw_random(dut):
    """A random mix of reads, writes and idles, then every word read back."""
    single, _ = await start(dut)
    await run_all(single, [mix_single(port) for port in single])


@cocotb.test()
async def test_1rw_reset_drops_access(dut):
    """A reset drops the write named before it, and no access takes place while it lasts."""
    single, _ = await start(dut)
    scripts = []
    for port in single:
        words = [port.rng.getrandbits(port.width) for _ in range(port.depth)]
        scripts.append(list(fill_single(port, words, range(port.depth))) + [("read", port.rng.randrange(port.depth))])
    await run_all(single, scripts)

    # A write of a new word is named, and the reset falls before its cycle
    for port in single:
        port.block.en.value = 1
        port.block.we.value = 1
        port.block.addr.value = port.rng.randrange(port.depth)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for port in single:
        port.model.reset()

    # Accesses named during the reset, with random write data
    for _ in range(4):
        for port in single:
            port.block.en.value = 1
            port.block.we.value = port.rng.getrandbits(1)
            port.block.addr.value = port.rng.randrange(port.depth)
            port.block.wdata.value = port.rng.getrandbits(port.width)
        await FallingEdge(dut.clk_i)
        for port in single:
            port.cycle += 1
            port.check(port.block.rdata, port.model.rdata, False, "word of the last read held in reset")
    for port in single:
        port.block.en.value = 0
        port.block.wdata.value = port.rng.getrandbits(port.width)
    dut.rst_ni.value = 1

    await run_all(single, [[("read", address) for address in reversed_order(port.depth)] for port in single])
    for port in single:
        assert port.reads == port.depth + 1, f"{port.name}: {port.reads} reads checked"


@cocotb.test()
async def test_1r1w_every_word(dut):
    """Every word of every one-read one-write shape written with its own pattern and read back."""
    _, double = await start(dut)
    await run_all(double, [every_word_double(port) for port in double])
    for port in double:
        assert port.reads == port.depth, f"{port.name}: {port.reads} reads checked"


@cocotb.test()
async def test_1r1w_same_edge(dut):
    """A read and a write of different words at one edge, the read taking the old word."""
    _, double = await start(dut)
    await run_all(double, [same_edge_double(port) for port in double])


@cocotb.test()
async def test_1r1w_random(dut):
    """A random mix of reads and writes, often at one edge, then every word read back."""
    _, double = await start(dut)
    await run_all(double, [mix_double(port) for port in double])
