"""Descriptor and status word encoding."""

from dataclasses import dataclass, field

DESC_BYTES = 64
STATUS_OFFSET = 56

OP_NTT = 0x01
OP_INTT = 0x02
OP_ADD = 0x03
OP_SUB = 0x04
OP_MUL = 0x05
OP_MAC = 0x06
OP_AUTOMORPHISM = 0x07
OP_RESCALE = 0x08
OP_MODSWITCH = 0x09
OP_BCONV = 0x0A
OP_KEYSWITCH = 0x0B
SUPPORTED_OPCODES = (OP_NTT, OP_INTT, OP_ADD, OP_SUB, OP_MUL, OP_MAC, OP_AUTOMORPHISM, OP_RESCALE,
                     OP_MODSWITCH, OP_BCONV)
ELEMENTWISE_OPCODES = (OP_ADD, OP_SUB, OP_MUL, OP_MAC)
OPCODE_NAMES = {OP_NTT: "NTT", OP_INTT: "INTT", OP_ADD: "ADD", OP_SUB: "SUB", OP_MUL: "MUL",
                OP_MAC: "MAC", OP_AUTOMORPHISM: "AUTOMORPHISM", OP_RESCALE: "RESCALE",
                OP_MODSWITCH: "MODSWITCH", OP_BCONV: "BCONV", OP_KEYSWITCH: "KEYSWITCH"}

FLAG_EVAL = 1 << 0

CODE_DONE = 1
CODE_FAULT = 2
CODE_KILLED = 3

CAUSE_NONE = 0x00
CAUSE_OPCODE = 0x01
CAUSE_FIELD = 0x02
CAUSE_ALIGN = 0x03
CAUSE_SLOT = 0x04
CAUSE_CAPACITY = 0x05
CAUSE_READ = 0x06
CAUSE_WRITE = 0x07
CAUSE_ECC = 0x08
CAUSE_BOUNDS = 0x09
CAUSE_FETCH = 0x0A
CAUSE_STATUS = 0x0B
CAUSE_KILL = 0x0C
CAUSE_DOORBELL = 0x0D


@dataclass
class Descriptor:
    opcode: int = OP_NTT
    limbs: int = 1
    alpha: int = 0
    flags: int = 0
    galois: int = 0
    addr: list = field(default_factory=lambda: [0] * 6)
    status: int = 0

    def encode(self):
        word0 = (self.opcode & 0xFF) | (self.limbs & 0xFF) << 8 | (self.alpha & 0xFF) << 16
        word0 |= (self.flags & 0xFF) << 24 | (self.galois & 0xFFFFFFFF) << 32
        words = [word0] + [value & (2**64 - 1) for value in self.addr] + [self.status]
        return b"".join(word.to_bytes(8, "little") for word in words)

    @classmethod
    def decode(cls, data):
        words = [int.from_bytes(data[8 * i:8 * i + 8], "little") for i in range(8)]
        return cls(opcode=words[0] & 0xFF,
                   limbs=(words[0] >> 8) & 0xFF,
                   alpha=(words[0] >> 16) & 0xFF,
                   flags=(words[0] >> 24) & 0xFF,
                   galois=words[0] >> 32,
                   addr=words[1:7],
                   status=words[7])


def bconv_galois(first_source, first_destination):
    """GALOIS field of a BCONV descriptor: s in bits 7:0, d in bits 15:8."""
    return (first_source & 0xFF) | (first_destination & 0xFF) << 8


def encode_status(code, cause, epoch):
    return (code & 0xFF) | (cause & 0xFF) << 8 | (epoch & 0xFFFF) << 16


def decode_status(word):
    return {"code": word & 0xFF, "cause": (word >> 8) & 0xFF, "epoch": (word >> 16) & 0xFFFF,
            "reserved": word >> 32}
