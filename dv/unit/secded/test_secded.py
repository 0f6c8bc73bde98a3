"""SECDED codec against an extended Hamming code written here."""

import os
import random

import cocotb
from cocotb.triggers import Timer

DATA_BITS = int(os.environ.get("SECDED_BITS", "64"))


def hamming_bits(k):
    r = 1
    while (1 << r) < k + r + 1:
        r += 1
    return r


R = hamming_bits(DATA_BITS)
# Data bit d sits at the d-th position that is not a power of two
POSITIONS = [p for p in range(3, 4 * DATA_BITS) if p & (p - 1)][:DATA_BITS]


def encode(data):
    """Check field {overall parity, Hamming bits} from the codeword positions."""
    syndrome = 0
    for d, pos in enumerate(POSITIONS):
        if (data >> d) & 1:
            syndrome ^= pos
    parity = (bin(data).count("1") + bin(syndrome).count("1")) & 1
    return (parity << R) | syndrome


def codeword_position(data_flip, check_flip):
    """Codeword positions of the flipped bits (0 for the overall parity)."""
    out = [POSITIONS[d] for d in range(DATA_BITS) if (data_flip >> d) & 1]
    out += [1 << i for i in range(R) if (check_flip >> i) & 1]
    if (check_flip >> R) & 1:
        out.append(0)
    return out


async def apply(dut, data, data_flip, check_flip):
    """Drive one stored word, then clock the codec's assertions on it."""
    dut.clk_i.value = 0
    dut.data_i.value = data
    dut.data_flip_i.value = data_flip
    dut.check_flip_i.value = check_flip
    await Timer(1, unit="ns")
    dut.clk_i.value = 1
    await Timer(1, unit="ns")


@cocotb.test()
async def test_clean_words(dut):
    """Check bits match the model and clean words decode unchanged."""
    rng = random.Random(1)
    words = [0, (1 << DATA_BITS) - 1] + [rng.getrandbits(DATA_BITS) for _ in range(300)]
    for data in words:
        await apply(dut, data, 0, 0)
        assert int(dut.check_o.value) == encode(data), f"check bits of {data:#x}"
        assert int(dut.data_o.value) == data
        assert int(dut.single_o.value) == 0 and int(dut.double_o.value) == 0


@cocotb.test()
async def test_every_single_flip(dut):
    """Every one-bit flip of data or check bits is corrected and flagged single."""
    rng = random.Random(2)
    for data in [0, (1 << DATA_BITS) - 1] + [rng.getrandbits(DATA_BITS) for _ in range(8)]:
        for bit in range(DATA_BITS + R + 1):
            data_flip = (1 << bit) if bit < DATA_BITS else 0
            check_flip = (1 << (bit - DATA_BITS)) if bit >= DATA_BITS else 0
            await apply(dut, data, data_flip, check_flip)
            assert int(dut.data_o.value) == data, f"bit {bit} of {data:#x} not corrected"
            assert int(dut.single_o.value) == 1, f"bit {bit} not flagged single"
            assert int(dut.double_o.value) == 0, f"bit {bit} flagged double"


@cocotb.test()
async def test_sampled_double_flips(dut):
    """Two flips anywhere in the stored word are flagged double and never single."""
    rng = random.Random(3)
    width = DATA_BITS + R + 1
    pairs = [(a, b) for a in range(width) for b in range(a + 1, width)]
    if len(pairs) > 2000:
        pairs = rng.sample(pairs, 2000)
    for a, b in pairs:
        flip = (1 << a) | (1 << b)
        data_flip = flip & ((1 << DATA_BITS) - 1)
        check_flip = flip >> DATA_BITS
        assert len(codeword_position(data_flip, check_flip)) == 2
        data = rng.getrandbits(DATA_BITS)
        await apply(dut, data, data_flip, check_flip)
        assert int(dut.double_o.value) == 1, f"bits {a} and {b} not flagged double"
        assert int(dut.single_o.value) == 0, f"bits {a} and {b} flagged single"
