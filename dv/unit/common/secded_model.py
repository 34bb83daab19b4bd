"""Reference extended Hamming code: 144 data bits, 8 Hamming bits, overall parity.

Hamming positions run from 1. Powers of two hold the check bits, the other
positions hold data bits 0, 1, 2, ... in order. The stored codeword is
{parity, check[7:0], data[143:0]} with data in the low bits.
"""

DATA_W = 144
HAMMING_W = 8
CODE_W = DATA_W + HAMMING_W + 1


def _data_positions():
    positions = []
    position = 1
    while len(positions) < DATA_W:
        if position & (position - 1):
            positions.append(position)
        position += 1
    return positions


DATA_POSITIONS = _data_positions()


def encode(data):
    syndrome = 0
    for index, position in enumerate(DATA_POSITIONS):
        if (data >> index) & 1:
            syndrome ^= position
    code = data | (syndrome << DATA_W)
    parity = bin(code).count("1") & 1
    return code | (parity << (DATA_W + HAMMING_W))


def decode(code):
    """Return (data, corrected, uncorrected)."""
    data = code & ((1 << DATA_W) - 1)
    stored = (code >> DATA_W) & ((1 << HAMMING_W) - 1)
    syndrome = (encode(data) >> DATA_W) & ((1 << HAMMING_W) - 1)
    syndrome ^= stored
    odd = bin(code).count("1") & 1
    if not odd:
        return data, False, syndrome != 0
    if syndrome > DATA_W + HAMMING_W:
        return data, False, True
    if syndrome in DATA_POSITIONS:
        data ^= 1 << DATA_POSITIONS.index(syndrome)
    return data, True, False
