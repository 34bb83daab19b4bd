"""Reference model of the block, written from the interface specification."""

from .block import BUILDS, FULL, SMALL, BlockModel, Build, ParamSet
from .desc import Descriptor, decode_status, encode_status
from .memory import Memory, limb_bytes, pack_limb, unpack_limb
from .ring import barrett_mu, intt, limb_constants, ntt, ntt_primes, primitive_root_2n

__all__ = [
    "BUILDS", "FULL", "SMALL", "BlockModel", "Build", "Descriptor", "Memory", "ParamSet",
    "barrett_mu", "decode_status", "encode_status", "intt", "limb_bytes", "limb_constants",
    "ntt", "ntt_primes", "pack_limb", "primitive_root_2n", "unpack_limb",
]
