from .e1 import E1Source, IngressScheduler, TtbModel, find_bits, match_stream
from .sdh import Geometry, bip2, bip8, bip24n, crc7, scrambler_sequence, trace_frame
from .stm import BitShifter, StmBuilder, StmParser
from .vc12 import c12_demap, c12_map, tpos, tpos_triple

__all__ = [
    "BitShifter", "E1Source", "Geometry", "IngressScheduler", "StmBuilder", "StmParser", "TtbModel",
    "bip2", "bip8", "bip24n", "c12_demap", "c12_map", "crc7", "find_bits", "match_stream", "scrambler_sequence",
    "tpos", "tpos_triple", "trace_frame",
]
