# =============================================================================
# test_ingest.py : beat packing and framing rules
# =============================================================================

import numpy as np

from ingest import pack_beat, split_frames, unpack_beat


def test_lane_layout():
    llr = np.array([-1, 0, 0, 0, 0, 0, 0, -16])
    value = pack_beat(llr)
    assert value & 0x1F == 0x1F
    assert (value >> 35) & 0x1F == 0x10
    assert np.array_equal(unpack_beat(value), llr)


def test_round_trip():
    rng = np.random.default_rng(5)
    for _ in range(200):
        llr = rng.integers(-16, 16, 8)
        assert np.array_equal(unpack_beat(pack_beat(llr)), llr)


def _beats(count, last):
    return [(np.full(8, index % 15 + 1), index == last) for index in range(count)]


def test_exact_frame():
    frames = split_frames(_beats(20, 19), [20])
    assert len(frames) == 1
    assert frames[0][1] is False


def test_early_tlast_is_filled():
    frames = split_frames(_beats(12, 11), [20])
    llr, len_err = frames[0]
    assert len_err
    assert llr.shape == (20, 8)
    assert not llr[12:].any()
    assert llr[11, 0] == 12


def test_late_tlast_is_dropped():
    beats = _beats(20, -1) + _beats(3, 2) + _beats(20, 19)
    frames = split_frames(beats, [20, 20])
    assert len(frames) == 2
    assert frames[0][1] is True
    assert frames[1][1] is False
    assert frames[1][0][0, 0] == 1
