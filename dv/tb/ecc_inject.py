"""Bit flips in the stored tag words and data granules, through the RAM wrappers' simulation models."""

from dataclasses import dataclass

from cocotb.utils import get_sim_time

from secded import check_bits, classify
from sb_types import CONFIGS, INDEX_WIDTH

GRANULE_BITS = 64
WAYS = 4

# Instance paths below sb_top of each cache's tag RAM and data banks
ENGINE_PATH = {cache: f"u_{cache}.u_cache" for cache in ("qpc", "cqc", "srqc", "mpt", "mtt")}
TAG_RAM_PATH = "{engine}.u_array.u_tag_ram.mem_q"
DATA_BANK_PATH = "{engine}.u_array.g_bank[{bank}].u_bank.mem_q"


def tag_bits(cache):
    cfg = CONFIGS[cache]
    line_bits = INDEX_WIDTH - cfg.offset_bits
    return line_bits - (cfg.sets - 1).bit_length()


@dataclass(frozen=True)
class Layout:
    """Where one codeword sits in a RAM word: payload bits first, then its check bits."""

    payload_bits: int

    @property
    def check(self):
        return check_bits(self.payload_bits)

    @property
    def width(self):
        return self.payload_bits + self.check


def tag_layout(cache):
    return Layout(tag_bits(cache))


DATA_LAYOUT = Layout(GRANULE_BITS)


def granules(cache):
    return CONFIGS[cache].line_bytes * 8 // GRANULE_BITS


def bank_of(set_index, way):
    return (way + set_index) % WAYS


def _resolve(dut, path):
    # A generate block is looked up by its whole name, with the index, since
    # a Verilator model that makes signals public for reading only has no
    # array handle for the block
    handle = dut
    for part in path.split("."):
        handle = handle[part]
    return handle


class Injector:
    """Reads and flips stored bits of one testbench's design."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.deposited = {}

    def tag_ram(self, cache):
        return _resolve(self.dut, TAG_RAM_PATH.format(engine=ENGINE_PATH[cache]))

    def data_bank(self, cache, bank):
        return _resolve(self.dut, DATA_BANK_PATH.format(engine=ENGINE_PATH[cache], bank=bank))

    def _read(self, array, address):
        # A deposit is not visible to a read in the same time step, so a second flip of one word builds on the first
        now = get_sim_time("step")
        held = self.deposited.get((array._path, address))
        if held is not None and held[0] == now:
            return held[1]
        value = array[address].value
        if not value.is_resolvable:
            raise AssertionError(f"stored word {address} of {array._path} holds unknown bits")
        return int(value)

    def _write(self, array, address, word):
        array[address].value = word
        self.deposited[(array._path, address)] = (get_sim_time("step"), word)

    # tags
    def tag_codeword(self, cache, set_index, way):
        layout = tag_layout(cache)
        word = self._read(self.tag_ram(cache), set_index)
        return (word >> (way * layout.width)) & ((1 << layout.width) - 1)

    def stored_tag(self, cache, set_index, way):
        layout = tag_layout(cache)
        return self.tag_codeword(cache, set_index, way) & ((1 << layout.payload_bits) - 1)

    def flip_tag(self, cache, set_index, way, bits):
        """Flip bits (positions within the way's codeword, payload from 0, then check bits) of one tag."""
        layout = tag_layout(cache)
        flips = 0
        for bit in bits:
            if not 0 <= bit < layout.width:
                raise ValueError(f"tag bit {bit} is outside the {layout.width}-bit codeword")
            flips |= 1 << (way * layout.width + bit)
        array = self.tag_ram(cache)
        self._write(array, set_index, self._read(array, set_index) ^ flips)
        return classify(bits)

    # data
    def granule_codeword(self, cache, set_index, way, granule):
        word = self._read(self.data_bank(cache, bank_of(set_index, way)), set_index)
        return (word >> (granule * DATA_LAYOUT.width)) & ((1 << DATA_LAYOUT.width) - 1)

    def stored_line(self, cache, set_index, way):
        """The payload bits of every granule of a way, as line bytes."""
        value = 0
        for granule in range(granules(cache)):
            payload = self.granule_codeword(cache, set_index, way, granule) & ((1 << GRANULE_BITS) - 1)
            value |= payload << (granule * GRANULE_BITS)
        return value.to_bytes(CONFIGS[cache].line_bytes, "little")

    def flip_data(self, cache, set_index, way, granule, bits):
        """Flip bits (positions within the granule's 72-bit codeword) of one data granule."""
        if not 0 <= granule < granules(cache):
            raise ValueError(f"{cache} has {granules(cache)} granules per line")
        flips = 0
        for bit in bits:
            if not 0 <= bit < DATA_LAYOUT.width:
                raise ValueError(f"data bit {bit} is outside the {DATA_LAYOUT.width}-bit codeword")
            flips |= 1 << (granule * DATA_LAYOUT.width + bit)
        array = self.data_bank(cache, bank_of(set_index, way))
        self._write(array, set_index, self._read(array, set_index) ^ flips)
        return classify(bits)
