# =============================================================================
# test_gen.py : generator files, determinism and failure exit
# =============================================================================

import json
import os
import subprocess
import sys

import numpy as np
import pytest

from decoder import (STATUS_COUNT_LSB, STATUS_FALLBACK_BIT, STATUS_LEN_ERR_BIT, STATUS_SELECTED_BIT, STATUS_VEC_LSB,
                     Code, decode_llr)
from gen import CaseError, _check_intent, generate
from ingest import unpack_beat
from words import WordMaker, kind_subcode, kind_undecodable

GEN = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "gen.py")

CASE = {
    "build": "255_239",
    "fcr": 0,
    "field_poly": "0x11D",
    "seed": 31,
    "words": [
        {"kind": "clean", "count": 2},
        {"kind": "errors", "count": 3, "eta": 1, "n_s": 60},
        {"kind": "len_early", "count": 1, "short_by": 5},
        {"kind": "len_late", "count": 1, "extra": 2},
        {"kind": "undecodable", "count": 1},
    ],
}


def test_same_seed_same_files():
    assert generate(CASE) == generate(CASE)
    other = dict(CASE, seed=32)
    assert generate(other) != generate(CASE)


def test_expected_file_is_consistent():
    stim, expected = generate(CASE)
    assert [line for line in stim if line.startswith("C")] == ["C 3 255", "C 1 60", "C 3 255"]
    beats = [line.split() for line in stim if line.startswith("B")]
    assert all(len(fields[1]) == 10 and len(fields[2]) == 2 for fields in beats)
    assert sum(int(fields[3]) for fields in beats) == 8

    words = []
    for line in expected:
        fields = line.split()
        if fields[0] == "W":
            words.append({"fields": fields, "beats": []})
        elif fields[0] == "O":
            words[-1]["beats"].append(fields)
    assert len(words) == 8
    successes = fallbacks = corrected = length_errors = 0
    for index, word in enumerate(words):
        fields = word["fields"]
        n_s = int(fields[2])
        assert int(fields[1]) == index
        assert len(fields[6]) == 2 * n_s
        assert len(fields[7].split(",")) == 16
        assert len(word["beats"]) == n_s + 1
        assert all(beat[2] == f"{index:02X}" for beat in word["beats"])
        assert [beat[3] for beat in word["beats"]] == ["0"] * n_s + ["1"]
        status = int(word["beats"][-1][1], 16)
        assert status & 1 == int(fields[3])
        assert (status >> 1) & 1 == 1 - int(fields[3])
        assert (status >> 3) & 1 == int(fields[4])
        assert (status >> STATUS_VEC_LSB) & 0xF == int(fields[5])
        symbols = [int(beat[1], 16) for beat in word["beats"][:-1]]
        hard = [int(fields[6][2 * k:2 * k + 2], 16) for k in range(n_s)]
        assert (status >> STATUS_COUNT_LSB) == sum(a != b for a, b in zip(symbols, hard))
        assert (fields[8] == "-") == (fields[4] == "0")
        successes += status & 1
        fallbacks += (status >> 1) & 1
        corrected += status >> STATUS_COUNT_LSB
        length_errors += (status >> 2) & 1
    assert length_errors == 2
    assert expected[-1] == f"K 8 8 {successes} {fallbacks} {corrected} {length_errors}"


def test_impossible_case_exits_nonzero(tmp_path):
    case = dict(CASE, words=[{"kind": "flip_only", "count": 1, "eta": 0}])
    path = tmp_path / "bad.json"
    path.write_text(json.dumps(case))
    run = subprocess.run([sys.executable, GEN, "--case", str(path), "--out", str(tmp_path / "bad")],
                         capture_output=True, text=True)
    assert run.returncode != 0
    assert not (tmp_path / "bad.exp").exists()


def test_cli_writes_both_files(tmp_path):
    path = tmp_path / "case.json"
    path.write_text(json.dumps(CASE))
    run = subprocess.run([sys.executable, GEN, "--case", str(path), "--out", str(tmp_path / "out" / "case")],
                         capture_output=True, text=True)
    assert run.returncode == 0, run.stderr
    stim = (tmp_path / "out" / "case.stim").read_text().splitlines()
    expected = (tmp_path / "out" / "case.exp").read_text().splitlines()
    assert (stim, expected) == generate(CASE)


def test_reedsolo_check_catches_a_wrong_word():
    from gen import reedsolo_check
    from words import kind_errors, kind_flip_only

    code = Code("255_239", 0)
    maker = WordMaker(code, np.random.default_rng(41))
    drafts = [kind_errors(maker, 255, 3, {"errors": 4}), kind_flip_only(maker, 255, 3, {"target_rank": 0})]
    result = decode_llr(code, np.array([draft.llr for draft in drafts]), 255, 3)
    assert result.vector[1] != 0
    assert reedsolo_check(code, result, lambda text: None) == 0
    result.output[:, 100] ^= 1
    assert reedsolo_check(code, result, lambda text: None) == 2


def test_tuser_later_changes_only_later_tags():
    plain = dict(CASE, words=[dict(group) for group in CASE["words"]])
    later = dict(CASE, words=[dict(group, tuser_later="random") for group in CASE["words"]])
    plain_stim, plain_expected = generate(plain)
    later_stim, later_expected = generate(later)
    assert later_expected == plain_expected

    frame_tag = None
    for plain_line, later_line in zip(plain_stim, later_stim, strict=True):
        if not plain_line.startswith("B"):
            assert later_line == plain_line
            frame_tag = None
            continue
        plain_fields, later_fields = plain_line.split(), later_line.split()
        assert later_fields[1] == plain_fields[1] and later_fields[3] == plain_fields[3]
        if frame_tag is None:
            frame_tag = plain_fields[2]
            assert later_fields[2] == frame_tag
        else:
            assert later_fields[2] != frame_tag


@pytest.mark.parametrize("build", ["255_239", "255_223"])
def test_subcode_words_are_selected_and_fall_back(build):
    code = Code(build, 0)
    maker = WordMaker(code, np.random.default_rng(53))
    shapes = [(degree, flip) for degree in range(3) for flip in (False, True)]
    drafts = [kind_subcode(maker, 255, code.eta_max, {"degree": degree, "flip": flip}) for degree, flip in shapes]
    result = decode_llr(code, np.array([draft.llr for draft in drafts]), 255, code.eta_max)
    for index, (degree, flip) in enumerate(shapes):
        vector = int(result.vector[index])
        status = int(result.status[index])
        assert result.selected[index] and not result.success[index]
        assert (vector != 0) == flip
        assert result.q1_degree[index, vector] == degree
        assert status & ((1 << STATUS_VEC_LSB) - 1) == (1 << STATUS_FALLBACK_BIT) | (1 << STATUS_SELECTED_BIT)
        assert (status >> STATUS_VEC_LSB) & 0xF == vector
        assert status >> STATUS_COUNT_LSB == 0


def test_selected_intent_is_checked():
    case = dict(CASE, words=[{"kind": "subcode", "count": 2, "degree": 1, "flip": True, "target_rank": 2}])
    stim, expected = generate(case)
    headers = [line.split() for line in expected if line.startswith("W")]
    assert [fields[3:5] for fields in headers] == [["0", "1"], ["0", "1"]]
    assert all(int(fields[5]) >= 4 for fields in headers)

    code = Code("255_239", 0)
    draft = kind_undecodable(WordMaker(code, np.random.default_rng(59)), 255, 3, {})
    result = decode_llr(code, draft.llr[None, :, :], 255, 3)
    draft.expect = {"selected": True}
    with pytest.raises(CaseError, match="selected False"):
        _check_intent(draft, result, 0, "word")


@pytest.mark.parametrize("build", ["255_239", "255_223"])
def test_one_beat_frame_is_filled(build):
    case = dict(CASE, build=build, words=[{"kind": "len_early", "count": 1, "short_by": 254, "errors": 0}])
    stim, expected = generate(case)
    code = Code(build, 0)
    assert [line for line in stim if line.startswith("C")] == [f"C {code.eta_max} 255"]
    beats = [line.split() for line in stim if line.startswith("B")]
    assert len(beats) == 1 and beats[0][3] == "1"

    # The beat followed by 254 symbols of zero LLRs, decoded at the reset settings
    llr = np.zeros((1, 255, 8), dtype=np.int64)
    llr[0, 0] = unpack_beat(int(beats[0][1], 16))
    result = decode_llr(code, llr, 255, code.eta_max, [True])
    header = next(line.split() for line in expected if line.startswith("W"))
    assert header[2] == "255"
    assert header[6] == f"{int(result.hard[0][0]):02X}" + "00" * 254

    # Fill symbols tie at reliability zero, so R-bar is the first of them
    assert header[7] == ",".join(f"{253 - rank:02X}" for rank in range(code.nsym))

    output = [int(line.split()[1], 16) for line in expected if line.startswith("O")]
    assert output[:-1] == result.output_tx()[0].tolist()
    assert output[-1] == int(result.status[0])
    assert (output[-1] >> STATUS_LEN_ERR_BIT) & 1
    assert expected[-1].split()[1:3] == ["1", "1"] and expected[-1].split()[6] == "1"
