# =============================================================================
# encoder.py : link-build product encoder and its input stream
# =============================================================================
"""Encoder of the link build, written from the Penzance-TPC specification
(encoder section) and interface.

A setting is a ``BlockConfig`` whose row and column codes and shortenings are
the encoder's own (decoder fields are unused). Information bits of a block
are its positions (rows s1 to k1-1, positions s2 to k2-1) in row-major order,
32 per beat with bit 0 first, which is the order of the decoder's frames.
The output is the block grid, one 32-bit beat per grid beat, lane i holding
grid position 32*(q mod Br) + i of grid row floor(q/Br).

``Encoder`` follows the input stream beat by beat in acceptance order::

    enc = Encoder()
    enc.beat(data, sob, setting)   # each accepted information beat
    enc.reset()                    # rst_n asserted
    enc.blocks                     # EncodedBlock of every block started

A start-of-block inside a block completes that block with zero information
bits and counts an error, a beat with no start-of-block outside a block is
discarded and counted, and a reset loses the block in progress.
"""

from dataclasses import dataclass, field

import numpy as np

from . import code, grid
from .config import LANES, BlockConfig, code_k, held_codes

# codes of either t with n <= 128, the link build's encoder
ENC_CODES = held_codes(128)
LAST_LANE_MASK = (1 << LANES) - 1


# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

def setting(row_code, row_short, col_code, col_short):
    return BlockConfig(row_code=row_code, row_short=row_short, col_code=col_code,
                       col_short=col_short)


def setting_word(cfg):
    """ENC_CODE register value of a setting (same layout as CODE)."""
    return cfg.row_code | cfg.s2 << 8 | cfg.col_code << 16 | cfg.s1 << 24


def word_setting(word):
    return setting(word & 7, word >> 8 & 0xFF, word >> 16 & 7, word >> 24 & 0xFF)


def word_valid(word):
    """ENC_COMMIT check of the link build: codes of either t up to n = 128,
    s <= k-1."""
    row, s2, col, s1 = word & 7, word >> 8 & 0xFF, word >> 16 & 7, word >> 24 & 0xFF
    return (row in ENC_CODES and col in ENC_CODES
            and s2 <= code_k(row) - 1 and s1 <= code_k(col) - 1)


def info_beats(cfg):
    return -(-cfg.info_bits // LANES)


# -----------------------------------------------------------------------------
# Block encoding
# -----------------------------------------------------------------------------

def encode_info(info, cfg):
    """Grid bits (32*Bc x 32*Br) of a block from its dense information bits."""
    info = np.asarray(info, dtype=np.uint8).reshape(-1)
    if info.size != cfg.info_bits:
        raise ValueError(f"expected {cfg.info_bits} information bits, got {info.size}")
    array = code.product_encode(info.reshape(cfg.k1 - cfg.s1, cfg.k2 - cfg.s2), cfg)
    return np.array(grid.code_to_grid(array, cfg), dtype=np.uint8)


def grid_info(grid_bits, cfg):
    """Dense information bits of a grid, the inverse of ``encode_info``."""
    array = grid.grid_to_code(grid_bits, cfg)
    return code.info_bits(array, cfg).reshape(-1)


def pack_words(bits):
    """32-bit words of a bit sequence, bit 0 first, the last one zero-padded."""
    bits = np.asarray(bits, dtype=np.uint8).reshape(-1)
    padded = np.zeros(-(-bits.size // LANES) * LANES, dtype=np.uint64)
    padded[: bits.size] = bits
    weights = np.uint64(1) << np.arange(LANES, dtype=np.uint64)
    return [int(value) for value in (padded.reshape(-1, LANES) * weights).sum(axis=1)]


def unpack_words(words, count):
    bits = [(int(word) >> i) & 1 for word in words for i in range(LANES)]
    return np.array(bits[:count], dtype=np.uint8)


def grid_words(grid_bits, cfg):
    """Output beats of a grid, in grid beat order."""
    return pack_words(grid.input_beats(grid_bits, cfg).reshape(-1))


def words_grid(words, cfg):
    bits = unpack_words(words, cfg.block_time * LANES)
    return grid.beats_to_grid(bits.reshape(cfg.block_time, LANES), cfg)


@dataclass
class CodeBeat:
    data: int
    first: bool
    last: bool


def code_beats(grid_bits, cfg):
    words = grid_words(grid_bits, cfg)
    return [CodeBeat(data=word, first=index == 0, last=index == len(words) - 1)
            for index, word in enumerate(words)]


# -----------------------------------------------------------------------------
# Input stream
# -----------------------------------------------------------------------------

@dataclass
class EncodedBlock:
    cfg: BlockConfig
    epoch: int                       # resets seen before its start
    words: list = field(default_factory=list)   # information beats taken
    truncated: bool = False          # ended by a start-of-block inside it
    lost: bool = False               # cut by a reset before its input completed
    closed: bool = False

    @property
    def needed(self):
        return info_beats(self.cfg)

    @property
    def info(self):
        """Information bits, zero beyond the beats taken."""
        bits = unpack_words(self.words, len(self.words) * LANES)
        out = np.zeros(self.cfg.info_bits, dtype=np.uint8)
        count = min(bits.size, out.size)
        out[:count] = bits[:count]
        return out

    @property
    def grid(self):
        return encode_info(self.info, self.cfg)

    @property
    def beats(self):
        return code_beats(self.grid, self.cfg)


class Encoder:
    """Transaction-level encoder: accepted beats and resets, in order."""

    def __init__(self):
        self.blocks = []
        self.epoch = 0
        self.starts = 0
        self.errors = 0
        self.discards = 0
        self.current = None

    def reset(self):
        if self.current is not None:
            self.current.lost = True
        self.current = None
        self.epoch += 1

    def beat(self, data, sob, cfg=None):
        """One accepted beat; ``cfg`` is the setting a block starting now takes."""
        if sob and self.current is not None:
            self.current.truncated = True
            self._close()
            self.errors += 1
        if sob:
            if cfg is None:
                raise ValueError("a start-of-block needs a setting")
            self.current = EncodedBlock(cfg=cfg, epoch=self.epoch)
            self.blocks.append(self.current)
            self.starts += 1
        elif self.current is None:
            self.discards += 1
            return
        self.current.words.append(int(data) & LAST_LANE_MASK)
        if len(self.current.words) == self.current.needed:
            self._close()

    def _close(self):
        self.current.closed = True
        self.current = None

    @property
    def in_block(self):
        return self.current is not None

    @property
    def remaining(self):
        """Information beats the open block still needs."""
        return 0 if self.current is None else self.current.needed - len(self.current.words)

    def output(self):
        """(block index, CodeBeat) of every closed block, in order."""
        out = []
        for index, block in enumerate(self.blocks):
            if block.closed:
                out.extend((index, beat) for beat in block.beats)
        return out
