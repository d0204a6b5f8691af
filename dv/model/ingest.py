# =============================================================================
# ingest.py : beat encoding and input framing rules
# =============================================================================

import numpy as np

from decoder import LLR_LANES, LLR_MAX, LLR_MIN

LLR_BITS = 5
LLR_MASK = (1 << LLR_BITS) - 1


def pack_beat(llr):
    """Eight signed LLRs to the 40-bit tdata value, lane b at bits 5b+4..5b."""
    value = 0
    for lane, item in enumerate(np.asarray(llr, dtype=np.int64)):
        if not LLR_MIN <= item <= LLR_MAX:
            raise ValueError(f"LLR {item} outside the 5-bit range")
        value |= (int(item) & LLR_MASK) << (LLR_BITS * lane)
    return value


def unpack_beat(value):
    lanes = []
    for lane in range(LLR_LANES):
        item = (value >> (LLR_BITS * lane)) & LLR_MASK
        lanes.append(item - (1 << LLR_BITS) if item & (1 << (LLR_BITS - 1)) else item)
    return np.array(lanes, dtype=np.int64)


def split_frames(beats, lengths):
    """Cut a beat stream into frames by the rules of the input stream.

    beats is a sequence of (llr, tlast) and lengths the N_s sampled at the
    first beat of each frame. Returns (llr of shape (N_s, 8), len_err) per
    frame. An early tlast is completed with all-zero LLRs, and a frame with no
    tlast at beat N_s-1 ends there while the beats up to and including the
    next tlast are dropped.
    """
    frames = []
    current = []
    dropping = False
    for llr, tlast in beats:
        if dropping:
            dropping = not tlast
            continue
        if len(frames) >= len(lengths):
            raise ValueError("more frames in the stream than lengths given")
        n_s = lengths[len(frames)]
        current.append(np.asarray(llr, dtype=np.int64))
        if tlast and len(current) < n_s:
            fill = np.zeros((n_s - len(current), LLR_LANES), dtype=np.int64)
            frames.append((np.concatenate([np.array(current), fill]), True))
            current = []
        elif len(current) == n_s:
            frames.append((np.array(current), not tlast))
            dropping = not tlast
            current = []
    if current or dropping:
        raise ValueError("stream ends inside a frame")
    return frames
