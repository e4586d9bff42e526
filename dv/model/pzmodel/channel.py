# =============================================================================
# channel.py : QPSK over AWGN and the 5-bit quantizer
# =============================================================================
"""Channel for stimulus and accuracy runs.

Every random draw comes from ``generator(name)``, a NumPy
``Generator(PCG64(seed))`` whose seed is fixed by its name, so a named run
gives the same blocks on every machine. QPSK carries two code bits per symbol
with Gray mapping, which is BPSK on each dimension: bit b is sent as
1 - 2b with unit energy per dimension. Eb/N0 counts information bits at the
product code's rate over the transmitted positions.

The quantizer gives the 5-bit R format of the Penzance-TPC specification,
section 2.3: ``R = clip(floor(y*Q + 1/2), -15, 15)`` with ``Q = QUANT_SCALE``.

Typical use::

    rng = channel.generator("smoke")
    info, codewords, y = channel.random_blocks(cfg, blocks, ebn0_db, rng)
    r = channel.quantize(y)
"""

import zlib

import numpy as np

from . import code, grid
from .config import R_MAX

QUANT_SCALE = 12.0


def seed(name):
    """Fixed 32-bit seed of a run name."""
    return zlib.crc32(name.encode("utf-8"))


def generator(name):
    return np.random.Generator(np.random.PCG64(seed(name)))


def noise_sigma(ebn0_db, rate):
    """Noise standard deviation per dimension at unit symbol amplitude."""
    return float(np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))))


def modulate(bits):
    return 1.0 - 2.0 * np.asarray(bits, dtype=np.float64)


def awgn(symbols, ebn0_db, rate, rng):
    return symbols + noise_sigma(ebn0_db, rate) * rng.standard_normal(np.shape(symbols))


def quantize(y, scale=QUANT_SCALE):
    return np.clip(np.floor(np.asarray(y) * scale + 0.5), -R_MAX, R_MAX).astype(np.int64)


def random_blocks(cfg, blocks, ebn0_db, rng):
    """Random information, code arrays and received grids of ``blocks`` blocks.

    Returns (info, code arrays n1 x n2, y on the grid). Positions outside the
    transmitted part of the grid hold the noiseless symbol +1.
    """
    info = rng.integers(0, 2, size=(blocks, cfg.k1 - cfg.s1, cfg.k2 - cfg.s2), dtype=np.uint8)
    arrays = code.product_encode(info, cfg)
    symbols = modulate(grid.code_to_grid(arrays, cfg))
    y = awgn(symbols, ebn0_db, cfg.rate, rng)
    y[:, grid.empty_mask(cfg)] = 1.0
    return info, arrays, y
