# =============================================================================
# test_model_encoder.py : product encoder checked against galois BCH
# =============================================================================
"""Every row and column of an encoded grid is compared with the galois BCH
encoder of its code, built on the specification's polynomial as in the
component code test: designed distance 3 for the t = 1 codes and 5 for the
t = 2 codes, with the overall even parity appended."""

import importlib.util
import json
import sys
from functools import lru_cache
from pathlib import Path

import galois
import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import channel, code, decoder, encoder, grid  # noqa: E402
from pzmodel.config import LANES, code_k, code_m, code_n, code_t, held_codes  # noqa: E402

galois.GF2.compile("python-calculate")

PAIRS = [(row, col) for row in encoder.ENC_CODES for col in encoder.ENC_CODES]

# pairs that only an encoder built at N_MAX = 256 takes
PAIRS_256 = [(row, col) for row in held_codes(256) for col in held_codes(256)
             if code_n(row) == 256 or code_n(col) == 256]


@lru_cache(maxsize=None)
def reference(code_index):
    m = code_m(code_index)
    field = galois.GF(2**m, irreducible_poly=code.FIELD_POLY[m], compile="python-calculate")
    return galois.BCH(code_n(code_index) - 1, d=2 * code_t(code_index) + 1,
                      extension_field=field)


def shortenings(code_index):
    """None, some (one below and one across a 32 boundary) and the most."""
    k = code_k(code_index)
    return sorted({0, 1, min(33, k - 2), k - 1})


def settings(*pair):
    for row, col in [pair] if pair else PAIRS:
        for s2 in shortenings(row):
            for s1 in (0, code_k(col) // 2, code_k(col) - 1):
                yield encoder.setting(row, s2, col, s1)


def galois_line(info, code_index, short):
    """Full line of length n: shortened zeros, galois codeword, overall parity."""
    n = code_n(code_index)
    word = np.asarray(reference(code_index).encode(np.asarray(info, dtype=np.uint8)),
                      dtype=np.uint8)
    line = np.zeros(word.shape[:-1] + (n,), dtype=np.uint8)
    line[..., short:n - 1] = word
    line[..., n - 1] = word.sum(axis=-1) % 2
    return line


# -----------------------------------------------------------------------------
# Block encoding
# -----------------------------------------------------------------------------

def check_grid(bits, info, cfg):
    """A block grid against galois codewords of its dense information."""
    assert bits.shape == (LANES * cfg.bc, LANES * cfg.br)
    array = grid.grid_to_code(bits, cfg)

    # information rows: galois row codewords of the dense information
    rows = info.reshape(cfg.k1 - cfg.s1, cfg.k2 - cfg.s2)
    assert (array[cfg.s1:cfg.k1] == galois_line(rows, cfg.row_code, cfg.s2)).all()

    # every column, parity positions included, a galois column codeword
    columns = array[cfg.s1:cfg.k1].T
    assert (array.T == galois_line(columns, cfg.col_code, cfg.s1)).all()

    # parity rows are row codewords too
    parity_rows = array[cfg.k1:, cfg.s2:cfg.k2]
    assert len(parity_rows) == code_t(cfg.col_code) * code_m(cfg.col_code) + 1
    assert (array[cfg.k1:] == galois_line(parity_rows, cfg.row_code, cfg.s2)).all()

    # shortened rows and positions go out as zero
    assert not array[:cfg.s1].any() and not array[:, :cfg.s2].any()
    assert not bits[grid.empty_mask(cfg)].any()


@pytest.mark.parametrize("row,col", PAIRS + PAIRS_256)
def test_grid_against_galois(row, col):
    rng = np.random.default_rng(500 + 3 * row + col)
    for cfg in (c for c in settings(row, col)):
        info = rng.integers(0, 2, cfg.info_bits, dtype=np.uint8)
        check_grid(encoder.encode_info(info, cfg), info, cfg)


def load_gen_enc():
    path = Path(__file__).resolve().parent / "gen_enc.py"
    spec = importlib.util.spec_from_file_location("gen_enc", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module, path.parent / "cases" / "enc_256.json"


@pytest.mark.parametrize("name", ["b2b", "stalls"])
def test_bench_vectors_at_256_against_galois(name):
    """Expected beats of the N_MAX = 256 bench cases, every block with (256,247)."""
    gen_enc, cases = load_gen_enc()
    spec = json.loads(cases.read_text())[name]
    plan = gen_enc.CASES[name](spec, channel.generator(spec["seed"]), (0, 1, 2, 3))
    lines = gen_enc.expected(plan)
    checked = 0
    for index, block in enumerate(plan.model.blocks):
        cfg = block.cfg
        words = [data for data, _, _, _, number in lines if number == index]
        assert len(words) == cfg.block_time
        if 3 in (cfg.row_code, cfg.col_code):
            check_grid(encoder.words_grid(words, cfg), block.info, cfg)
            checked += 1
    assert checked > 0


@pytest.mark.parametrize("cfg", list(settings())[::7], ids=str)
def test_information_order_is_the_decoder_frame_order(cfg):
    rng = np.random.default_rng(cfg.info_bits)
    info = rng.integers(0, 2, cfg.info_bits, dtype=np.uint8)
    bits = encoder.encode_info(info, cfg)
    assert (encoder.grid_info(bits, cfg) == info).all()
    words = encoder.pack_words(info)
    assert len(words) == encoder.info_beats(cfg) == cfg.frame_beats
    assert words == decoder.pack_frame(code.info_bits(grid.grid_to_code(bits, cfg), cfg))
    assert grid.info_mask(cfg).sum() == cfg.info_bits


def test_grid_beat_order():
    cfg = encoder.setting(2, 33, 1, 9)
    rng = np.random.default_rng(7)
    bits = encoder.encode_info(rng.integers(0, 2, cfg.info_bits, dtype=np.uint8), cfg)
    beats = encoder.code_beats(bits, cfg)
    assert len(beats) == cfg.block_time == LANES * cfg.br * cfg.bc
    assert beats[0].first and not any(beat.first for beat in beats[1:])
    assert beats[-1].last and not any(beat.last for beat in beats[:-1])
    for q in (0, 1, cfg.br, len(beats) - 1, int(rng.integers(0, len(beats)))):
        row, part = divmod(q, cfg.br)
        for lane in range(LANES):
            assert (beats[q].data >> lane) & 1 == bits[row, LANES * part + lane]
    assert (encoder.words_grid([beat.data for beat in beats], cfg) == bits).all()


def test_product_code_is_checked_by_the_model_decoder_check():
    rng = np.random.default_rng(11)
    for cfg in list(settings())[::5]:
        bits = encoder.encode_info(rng.integers(0, 2, cfg.info_bits, dtype=np.uint8), cfg)
        assert decoder.final_check(bits, cfg)
        flipped = bits.copy()
        flipped[~grid.empty_mask(cfg)] ^= np.eye(1, int((~grid.empty_mask(cfg)).sum()),
                                                 int(rng.integers(0, 30)), dtype=np.uint8)[0]
        assert not decoder.final_check(flipped, cfg)


def test_setting_words():
    assert encoder.word_valid(encoder.setting_word(encoder.setting(2, 119, 0, 25)))
    assert not encoder.word_valid(2 | 120 << 8)
    assert not encoder.word_valid(0 | 26 << 24)
    assert not encoder.word_valid(3)
    assert not encoder.word_valid(3 << 16)
    assert not encoder.word_valid(7) and not encoder.word_valid(7 << 16)
    assert encoder.word_valid(6 | 112 << 8 | 4 << 16 | 20 << 24)
    assert not encoder.word_valid(6 | 113 << 8) and not encoder.word_valid(4 << 16 | 21 << 24)
    cfg = encoder.setting(6, 112, 4, 20)
    assert encoder.word_setting(encoder.setting_word(cfg)) == cfg
    cfg = encoder.setting(1, 56, 2, 64)
    assert encoder.word_setting(encoder.setting_word(cfg)) == cfg


# -----------------------------------------------------------------------------
# Input stream
# -----------------------------------------------------------------------------

def words_of(rng, cfg, junk=True):
    """Information beats of a block with junk in the unused bits of the last one."""
    info = rng.integers(0, 2, cfg.info_bits, dtype=np.uint8)
    words = encoder.pack_words(info)
    spare = len(words) * LANES - cfg.info_bits
    if junk and spare:
        words[-1] |= int(rng.integers(1, 1 << spare)) << (LANES - spare)
    return info, words


def feed(enc, words, cfg):
    for index, word in enumerate(words):
        enc.beat(word, index == 0, cfg)


def test_back_to_back_blocks_and_unused_bits():
    rng = np.random.default_rng(21)
    enc = encoder.Encoder()
    infos = []
    for cfg in (encoder.setting(0, 0, 0, 0), encoder.setting(2, 119, 1, 3),
                encoder.setting(1, 17, 2, 0)):
        info, words = words_of(rng, cfg)
        feed(enc, words, cfg)
        infos.append((cfg, info))
    assert (enc.starts, enc.errors, enc.discards) == (3, 0, 0)
    out = enc.output()
    assert len(out) == sum(cfg.block_time for cfg, _ in infos)
    for block, (cfg, info) in zip(enc.blocks, infos):
        assert block.closed and not block.truncated and not block.lost
        assert (block.grid == encoder.encode_info(info, cfg)).all()


def test_start_inside_a_block_completes_it_with_zeros():
    rng = np.random.default_rng(22)
    cfg = encoder.setting(1, 0, 1, 9)
    next_cfg = encoder.setting(0, 25, 0, 0)
    for taken in (1, 5, encoder.info_beats(cfg) - 1):
        enc = encoder.Encoder()
        info, words = words_of(rng, cfg)
        feed(enc, words[:taken], cfg)
        assert enc.remaining == encoder.info_beats(cfg) - taken
        info2, words2 = words_of(rng, next_cfg)
        feed(enc, words2, next_cfg)
        assert (enc.starts, enc.errors, enc.discards) == (2, 1, 0)
        first, second = enc.blocks
        assert first.truncated and first.closed and second.closed
        expected = np.zeros(cfg.info_bits, dtype=np.uint8)
        expected[: taken * LANES] = info[: taken * LANES]
        assert (encoder.grid_info(first.grid, cfg) == expected).all()
        assert decoder.final_check(first.grid, cfg)
        assert (encoder.grid_info(second.grid, next_cfg) == info2).all()


def test_beats_without_a_start_are_discarded():
    rng = np.random.default_rng(23)
    cfg = encoder.setting(0, 3, 1, 50)
    enc = encoder.Encoder()
    enc.beat(1, False)
    info, words = words_of(rng, cfg)
    feed(enc, words, cfg)
    enc.beat(2, False)
    enc.beat(3, False)
    assert (enc.starts, enc.errors, enc.discards) == (1, 0, 3)
    assert len(enc.output()) == cfg.block_time
    assert (encoder.grid_info(enc.blocks[0].grid, cfg) == info).all()


def test_reset_loses_the_block_in_progress():
    rng = np.random.default_rng(24)
    cfg = encoder.setting(2, 0, 2, 0)
    enc = encoder.Encoder()
    _, words = words_of(rng, cfg)
    feed(enc, words[:40], cfg)
    enc.reset()
    assert not enc.in_block and enc.blocks[0].lost and not enc.blocks[0].closed
    enc.beat(words[40], False)
    small = encoder.setting(0, 0, 0, 0)
    info, words = words_of(rng, small)
    feed(enc, words, small)
    assert (enc.starts, enc.errors, enc.discards) == (2, 0, 1)
    assert [index for index, _ in enc.output()] == [1] * small.block_time
    assert enc.blocks[1].epoch == 1
    assert (encoder.grid_info(enc.blocks[1].grid, small) == info).all()
