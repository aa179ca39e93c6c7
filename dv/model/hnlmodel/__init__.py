"""SC-PCC transaction-level model"""

from .channel import QUANT_GAIN, Channel, DecoderInput, front_end, front_end_float, harq_combine, seed_of
from .crc import CrcMatrix, crc_bits, crc_register
from .decoder import CallFlags, CallRecord, CallResult, Decoder, DecodeResult, Verdict, decode, run_call
from .encoder import Codeword, column_sources, encode, pack_bits, unpack_bits
from .permutation import check_permutation, make_permutation
from .profile import ChainLayout, Profile, buffer_rows, default_profile, validate
from .taps import DEFAULT_TAPS, build_taps, check_tap_set, check_taps, closest_taps, is_self_orthogonal

__all__ = [
    "QUANT_GAIN",
    "Channel",
    "DecoderInput",
    "front_end",
    "front_end_float",
    "harq_combine",
    "seed_of",
    "CrcMatrix",
    "crc_bits",
    "crc_register",
    "CallFlags",
    "CallRecord",
    "CallResult",
    "Decoder",
    "DecodeResult",
    "Verdict",
    "decode",
    "run_call",
    "Codeword",
    "column_sources",
    "encode",
    "pack_bits",
    "unpack_bits",
    "check_permutation",
    "make_permutation",
    "ChainLayout",
    "Profile",
    "buffer_rows",
    "default_profile",
    "validate",
    "DEFAULT_TAPS",
    "build_taps",
    "check_tap_set",
    "check_taps",
    "closest_taps",
    "is_self_orthogonal",
]
