"""Extended Hamming SECDED code, used to plan bit flips and to judge what a decoder must do with them."""

from dataclasses import dataclass

ERR_NONE = "none"
ERR_SINGLE = "single"
ERR_DOUBLE = "double"


def check_bits(data_bits):
    """Hamming check bits for data_bits, plus one for the overall parity."""
    count = 0
    while (1 << count) < data_bits + count + 1:
        count += 1
    return count + 1


@dataclass(frozen=True)
class Code:
    data_bits: int

    @property
    def hamming_bits(self):
        return check_bits(self.data_bits) - 1

    @property
    def width(self):
        return self.data_bits + self.hamming_bits + 1

    def data_positions(self):
        # Codeword positions 1..n that are not powers of two carry the data, in order
        positions = []
        position = 1
        while len(positions) < self.data_bits:
            if position & (position - 1):
                positions.append(position)
            position += 1
        return positions

    def encode(self, data):
        """Codeword as an integer, bit p at position p, bit 0 the overall parity."""
        word = 0
        for number, position in enumerate(self.data_positions()):
            if (data >> number) & 1:
                word |= 1 << position
        syndrome = self._syndrome(word)
        for bit in range(self.hamming_bits):
            if (syndrome >> bit) & 1:
                word |= 1 << (1 << bit)
        if bin(word).count("1") & 1:
            word |= 1
        return word

    def _syndrome(self, word):
        syndrome = 0
        for position in range(1, self.width):
            if (word >> position) & 1:
                syndrome ^= position
        return syndrome

    def decode(self, word):
        """Return (kind, data), with the data corrected for a single error and None for a double."""
        syndrome = self._syndrome(word)
        odd = bin(word).count("1") & 1
        if syndrome == 0 and not odd:
            kind = ERR_NONE
        elif odd:
            kind = ERR_SINGLE
            if syndrome < self.width:
                word ^= 1 << syndrome
        else:
            return ERR_DOUBLE, None
        data = 0
        for number, position in enumerate(self.data_positions()):
            if (word >> position) & 1:
                data |= 1 << number
        return kind, data


def classify(flips):
    """What a SECDED decoder must report for a set of distinct flipped bits of one codeword."""
    count = len(set(flips))
    if count == 0:
        return ERR_NONE
    if count == 1:
        return ERR_SINGLE
    if count == 2:
        return ERR_DOUBLE
    raise ValueError("more than two flips in one codeword are beyond SECDED")
