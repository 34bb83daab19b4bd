"""Sparse byte-addressed memory image and the packed 36-bit limb format."""

import numpy as np

BLOCK_BYTES = 1024
COEF_BITS = 36
COEF_MASK = (1 << COEF_BITS) - 1


def limb_bytes(log_n):
    return (9 << log_n) // 2


def pack_limb(coefs):
    """N coefficients to 4.5N bytes, coefficient k at bits 36k to 36k+35."""
    coefs = np.asarray(coefs, dtype=np.uint64)
    if np.any(coefs > COEF_MASK):
        raise ValueError("coefficient wider than 36 bits")
    even = coefs[0::2]
    odd = coefs[1::2]
    low_word = even | ((odd & np.uint64((1 << 28) - 1)) << np.uint64(36))
    high_byte = (odd >> np.uint64(28)).astype(np.uint8)
    packed = np.empty((len(even), 9), dtype=np.uint8)
    packed[:, :8] = low_word.astype("<u8").view(np.uint8).reshape(-1, 8)
    packed[:, 8] = high_byte
    return packed.tobytes()


def unpack_limb(data, size):
    """4.5N bytes back to N coefficients."""
    raw = np.frombuffer(bytes(data), dtype=np.uint8)
    if len(raw) != limb_bytes(size.bit_length() - 1):
        raise ValueError("limb byte count does not match N")
    pairs = raw.reshape(-1, 9)
    low_word = pairs[:, :8].copy().view("<u8")[:, 0].astype(np.uint64)
    high_byte = pairs[:, 8].astype(np.uint64)
    coefs = np.empty(size, dtype=np.uint64)
    coefs[0::2] = low_word & np.uint64(COEF_MASK)
    coefs[1::2] = (low_word >> np.uint64(36)) | (high_byte << np.uint64(28))
    return coefs


class Memory:
    """Sparse memory of 1 KiB blocks; unwritten bytes read as zero."""

    def __init__(self):
        self.blocks = {}

    def clear(self):
        self.blocks.clear()

    def read(self, address, length):
        data = bytearray()
        while length > 0:
            offset = address % BLOCK_BYTES
            base = address - offset
            chunk = min(BLOCK_BYTES - offset, length)
            block = self.blocks.get(base)
            data += block[offset:offset + chunk] if block is not None else bytes(chunk)
            address += chunk
            length -= chunk
        return bytes(data)

    def write(self, address, data):
        data = bytes(data)
        position = 0
        while position < len(data):
            offset = address % BLOCK_BYTES
            base = address - offset
            chunk = min(BLOCK_BYTES - offset, len(data) - position)
            block = self.blocks.setdefault(base, bytearray(BLOCK_BYTES))
            block[offset:offset + chunk] = data[position:position + chunk]
            address += chunk
            position += chunk

    def read_u64(self, address):
        return int.from_bytes(self.read(address, 8), "little")

    def write_u64(self, address, value):
        self.write(address, value.to_bytes(8, "little"))

    def read_limbs(self, address, log_n, count):
        size = 1 << log_n
        step = limb_bytes(log_n)
        return np.stack([unpack_limb(self.read(address + step * limb, step), size)
                         for limb in range(count)])

    def write_limbs(self, address, limbs):
        limbs = np.atleast_2d(limbs)
        step = limb_bytes(limbs.shape[1].bit_length() - 1)
        for index, coefs in enumerate(limbs):
            self.write(address + step * index, pack_limb(coefs))

    def copy(self):
        other = Memory()
        other.blocks = {base: bytearray(block) for base, block in self.blocks.items()}
        return other

    def differences(self, other, ignore=()):
        """Byte ranges (start, end) where two images differ, outside the ignored ranges."""
        zero = bytes(BLOCK_BYTES)
        found = []
        for base in sorted(set(self.blocks) | set(other.blocks)):
            mine = bytes(self.blocks.get(base, zero))
            theirs = bytes(other.blocks.get(base, zero))
            if mine == theirs:
                continue
            for offset in range(BLOCK_BYTES):
                if mine[offset] == theirs[offset]:
                    continue
                address = base + offset
                if any(start <= address < end for start, end in ignore):
                    continue
                if found and found[-1][1] == address:
                    found[-1] = (found[-1][0], address + 1)
                else:
                    found.append((address, address + 1))
        return found
