# =============================================================================
# test_gain.py : LLR quantizer and scaling sweep rule
# =============================================================================

import numpy as np

from coding_gain import COMPARE_SEED, SCALE_GRID, SCALE_SEED, quantize_at, scale_pick
from decoder import LLR_MAX, LLR_MIN
from words import LLR_SCALE, quantize_llr


def test_sweep_quantizer_matches_model():
    rng = np.random.default_rng(11)
    llr = np.concatenate([rng.normal(0.0, 20.0, 5000), np.arange(-80, 81) / (2 * LLR_SCALE)])
    assert np.array_equal(quantize_at(llr, LLR_SCALE), quantize_llr(llr))


def test_quantizer_steps_and_saturation():
    steps = np.arange(LLR_MIN, LLR_MAX + 1)
    assert np.array_equal(quantize_llr(steps / LLR_SCALE), steps)
    assert np.array_equal(quantize_llr((steps + 0.49) / LLR_SCALE), steps)
    assert np.array_equal(quantize_llr(np.array([-1e3, -17.0, 16.0, 1e3]) / LLR_SCALE),
                          [LLR_MIN, LLR_MIN, LLR_MAX, LLR_MAX])


def test_scale_pick_rule():
    assert scale_pick({0.5: 12, 1.0: 9, 2.0: 15}) == 1.0
    assert scale_pick({0.5: 9, 1.0: 9, 2.0: 15}) == 1.0
    assert scale_pick({0.25: 3, 0.5: 4}) == 0.25


def test_committed_scale_is_a_candidate():
    assert LLR_SCALE in SCALE_GRID
    assert SCALE_SEED != COMPARE_SEED
