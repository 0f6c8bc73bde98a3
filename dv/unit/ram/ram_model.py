"""Reference models of the two RAM wrappers, one rising edge at a time.

A word never written, or read at the edge that wrote it, reads as None,
which the tests take as a value they may not check.
"""


class SinglePortModel:
    """sb_ram_1rw: the access is named a cycle ahead, the write data comes with it."""

    def __init__(self, depth, width):
        self.depth = depth
        self.width = width
        self.words = {}
        self.pending = None
        self.rdata = None

    def reset(self):
        self.pending = None

    def edge(self, en, we, addr, wdata):
        """Apply one rising edge.

        en, we and addr name the access of the next cycle. wdata is the
        write data of the access named at the edge before, if it writes.
        """
        if self.pending is not None:
            write, address = self.pending
            if write:
                self.words[address] = wdata & ((1 << self.width) - 1)
            else:
                self.rdata = self.words.get(address)
        if en:
            if not 0 <= addr < self.depth:
                raise ValueError(f"address {addr} outside {self.depth} words")
            self.pending = (bool(we), addr)
        else:
            self.pending = None


class TwoPortModel:
    """sb_ram_1r1w: read and write at the edge, the read word from the next cycle."""

    def __init__(self, depth, width):
        self.depth = depth
        self.width = width
        self.words = {}
        self.rdata = None

    def edge(self, rd_en, rd_addr, wr_en, wr_addr, wr_data):
        for enable, address in ((rd_en, rd_addr), (wr_en, wr_addr)):
            if enable and not 0 <= address < self.depth:
                raise ValueError(f"address {address} outside {self.depth} words")
        if rd_en:
            collides = wr_en and wr_addr == rd_addr
            self.rdata = None if collides else self.words.get(rd_addr)
        if wr_en:
            self.words[wr_addr] = wr_data & ((1 << self.width) - 1)
