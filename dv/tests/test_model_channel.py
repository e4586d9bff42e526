# =============================================================================
# test_model_channel.py : channel, quantizer and accuracy helpers
# =============================================================================

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import accuracy  # noqa: E402
from pzmodel import channel, code, decoder, floatmodel, grid  # noqa: E402
from pzmodel.config import HI_TUNED, BlockConfig  # noqa: E402


def test_named_generators_repeat():
    first = channel.generator("test/seed").standard_normal(5)
    again = channel.generator("test/seed").standard_normal(5)
    other = channel.generator("test/other").standard_normal(5)
    assert (first == again).all() and not (first == other).any()


def test_noise_level_follows_rate_and_ebn0():
    cfg = BlockConfig(row_code=1, col_code=1)
    assert math.isclose(cfg.rate, 57 * 57 / (64 * 64))
    sigma = channel.noise_sigma(3.0, cfg.rate)
    assert math.isclose(sigma**2, 1 / (2 * cfg.rate * 10**0.3))
    rng = channel.generator("test/noise")
    y = channel.awgn(np.ones(200000), 3.0, cfg.rate, rng)
    assert abs(np.std(y) - sigma) < 0.01


def test_quantizer_rounds_half_up_and_clips():
    scale = channel.QUANT_SCALE
    values = np.array([0.5, -0.5, 1.49, 100, -100]) / scale
    assert channel.quantize(values).tolist() == [1, 0, 1, 15, -15]


def test_random_blocks_are_codewords_on_the_grid():
    cfg = BlockConfig(row_code=2, col_code=1, row_short=40, col_short=10)
    info, arrays, y = channel.random_blocks(cfg, 3, 20.0, channel.generator("test/blocks"))
    assert code.product_check(arrays, cfg).all()
    assert (code.info_bits(arrays, cfg) == info).all()
    assert y.shape == (3,) + grid.shape(cfg)
    assert (y[:, grid.empty_mask(cfg)] == 1.0).all()
    assert ((y < 0) == (grid.code_to_grid(arrays, cfg) == 1)).all()


def test_tuned_decoders_clean_up_a_noisy_channel():
    cfg = BlockConfig(row_code=1, col_code=1, hi=HI_TUNED)
    info, _, y = channel.random_blocks(cfg, 20, 3.75, channel.generator("test/clean-up"))
    raw = np.count_nonzero(code.info_bits(grid.grid_to_code(y < 0, cfg), cfg) != info)
    assert raw > 1000
    fixed = decoder.decode_blocks(channel.quantize(y), cfg)
    floating = floatmodel.decode_blocks(y, cfg)
    for decisions in (fixed, floating):
        assert (code.info_bits(grid.grid_to_code(decisions, cfg), cfg) == info).all()


def test_crossing_interpolates_log_ber():
    bits = 10**6
    points = [(2.0, 10000, bits), (2.5, 1000 * 10, bits), (3.0, 100, bits)]
    assert math.isclose(accuracy.crossing(points), 2.75)
    assert accuracy.crossing(points, 1e-5) is None
    assert accuracy.crossing([(2.0, 5000, bits), (2.5, 0, bits)]) is None
