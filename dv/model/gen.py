#!/usr/bin/env python3
# =============================================================================
# gen.py : stimulus and expected files from a case
# =============================================================================

import argparse
import json
import os
import sys

import numpy as np
import reedsolo

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from coding_gain import vector_errors  # noqa: E402
from decoder import Code, decode_llr  # noqa: E402
from ingest import pack_beat, split_frames  # noqa: E402
from words import KINDS, WordMaker  # noqa: E402

TAG_MODULO     = 256
COUNTER_MODULO = 1 << 32
REDRAW_LIMIT   = 20
GROUP_KEYS     = {"kind", "count", "eta", "n_s", "tuser_later"}
LATER_STREAM   = 1


class CaseError(Exception):
    pass


def _number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


# =============================================================================
# Word groups
# =============================================================================
def _frames_of(drafts, n_s):
    frames = [split_frames(draft.beats, [n_s]) for draft in drafts]
    if any(len(item) != 1 for item in frames):
        raise CaseError("a word does not form exactly one frame")
    llr = np.array([item[0][0] for item in frames])
    len_err = np.array([item[0][1] for item in frames])
    return llr, len_err


def _needs_redraw(draft, result, index):
    expect = draft.expect
    qualified = result.qualified[index]
    if expect.get("redraw_hard") and qualified[0]:
        return True
    if expect.get("none_qualified") and qualified.any():
        return True
    return False


def _check_intent(draft, result, index, label):
    expect = draft.expect
    problems = []
    if "success" in expect and bool(result.success[index]) != expect["success"]:
        problems.append(f"success {bool(result.success[index])}, expected {expect['success']}")
    if "selected" in expect and bool(result.selected[index]) != expect["selected"]:
        problems.append(f"selected {bool(result.selected[index])}, expected {expect['selected']}")
    if expect.get("exact") and not np.array_equal(result.output_tx()[index], draft.codeword):
        problems.append("output differs from the transmitted codeword")
    if "count" in expect and int(result.count[index]) != expect["count"]:
        problems.append(f"count {int(result.count[index])}, expected {expect['count']}")
    if "vector" in expect and int(result.vector[index]) != expect["vector"]:
        problems.append(f"vector {int(result.vector[index])}, expected {expect['vector']}")
    if "len_err" in expect and bool(result.len_err[index]) != expect["len_err"]:
        problems.append("length-error flag wrong")
    if "flip_rank" in expect:
        mask = int(result.vector[index]) ^ (int(result.vector[index]) >> 1)
        if result.qualified[index, 0] or not (mask >> expect["flip_rank"]) & 1:
            problems.append(f"selected vector {int(result.vector[index])} does not flip rank {expect['flip_rank']}")
    if expect.get("none_qualified") and result.qualified[index].any():
        problems.append("a vector qualified")
    if expect.get("rbar_first"):
        n_s = result.n_s
        ties = np.arange(n_s - 1, n_s - 1 - result.code.nsym, -1)
        if not np.array_equal(result.rbar_e[index], ties):
            problems.append("R-bar is not the first received symbols on all-equal reliability")
    if problems:
        raise CaseError(f"{label}: " + "; ".join(problems))


def draw_group(code, maker, group, group_index):
    kind = group["kind"]
    if kind not in KINDS:
        raise CaseError(f"unknown kind {kind}")
    count = int(group.get("count", 1))
    eta = int(group.get("eta", code.eta_max))
    n_s = int(group.get("n_s", 255))
    options = {key: value for key, value in group.items() if key not in GROUP_KEYS}
    make = KINDS[kind]

    drafts = [make(maker, n_s, eta, options) for _ in range(count)]
    for _ in range(REDRAW_LIMIT):
        llr, len_err = _frames_of(drafts, n_s)
        result = decode_llr(code, llr, n_s, eta, len_err)
        redraw = [index for index in range(count) if _needs_redraw(drafts[index], result, index)]
        if not redraw:
            break
        for index in redraw:
            drafts[index] = make(maker, n_s, eta, options)
    else:
        raise CaseError(f"group {group_index} ({kind}): no usable draw in {REDRAW_LIMIT} tries")

    for index, draft in enumerate(drafts):
        _check_intent(draft, result, index, f"group {group_index} ({kind}) word {index}")
    return n_s, eta, drafts, result


# =============================================================================
# Independent hard-decision check
# =============================================================================
def selected_vector_word(result, index):
    """The test vector of the selected flip mask, in transmission order."""
    word = result.hard[index].copy()
    vector = int(result.vector[index])
    mask = vector ^ (vector >> 1)
    for rank in range(result.eta):
        if (mask >> rank) & 1:
            word[result.n_s - 1 - result.rbar_e[index, rank]] ^= 1 << int(result.rbar_lrb[index, rank])
    return word


def reedsolo_check(code, result, log):
    codec = reedsolo.RSCodec(code.nsym, fcr=code.fcr, prim=code.field_poly, generator=2, c_exp=8)
    output = result.output_tx()
    disagreements = 0
    for index in range(result.frames):
        hard = result.hard[index]
        if result.success[index] and result.vector[index] != 0:
            flipped = selected_vector_word(result, index)
            try:
                _, decoded, _ = codec.decode(bytearray(flipped.tolist()))
                agree = np.array_equal(np.array(list(decoded)), output[index])
            except reedsolo.ReedSolomonError:
                agree = False
            if not agree:
                disagreements += 1
                log(f"word {index}: reedsolo does not decode vector {int(result.vector[index])} to the model's word")
        try:
            _, decoded, _ = codec.decode(bytearray(hard.tolist()))
        except reedsolo.ReedSolomonError:
            continue
        decoded = np.array(list(decoded), dtype=np.int64)
        if np.count_nonzero(decoded != hard) > code.t:
            continue
        if not result.success[index] or not np.array_equal(decoded, output[index]):
            disagreements += 1
            log(f"word {index}: reedsolo decodes the hard decisions, model success "
                f"{bool(result.success[index])}, words {'agree' if np.array_equal(decoded, output[index]) else 'differ'}")
    return disagreements


# =============================================================================
# Case to files
# =============================================================================
def generate(case, log=lambda text: print(text, file=sys.stderr), correctable=None):
    build = case["build"]
    fcr = _number(case.get("fcr", 0))
    field_poly = _number(case.get("field_poly", 0x11D))
    seed = _number(case["seed"])
    code = Code(build, fcr, field_poly)
    maker = WordMaker(code, np.random.default_rng(seed))

    # Tags after the first beat have their own stream, so the words draw the
    # same with or without the option.
    later_rng = np.random.default_rng([seed, LATER_STREAM])

    stim = [f"# build {build} fcr {fcr} field_poly 0x{field_poly:03X} seed {seed}"]
    expected = []
    counters = np.zeros(6, dtype=np.int64)
    stream = []
    lengths = []
    frames = []
    index = 0
    setting = None
    disagreements = 0

    for group_index, group in enumerate(case["words"]):
        later = group.get("tuser_later")
        if later not in (None, "random"):
            raise CaseError(f"group {group_index}: unknown tuser_later {later}")
        n_s, eta, drafts, result = draw_group(code, maker, group, group_index)
        disagreements += reedsolo_check(code, result, lambda text: log(f"group {group_index} {text}"))
        if (eta, n_s) != setting:
            stim.append(f"C {eta} {n_s}")
            setting = (eta, n_s)
        output = result.output_tx()
        sent = np.array([draft.codeword for draft in drafts])
        best = vector_errors(code, result, sent, eta).min(axis=1)

        for word, draft in enumerate(drafts):
            tag = index % TAG_MODULO
            stim.append(f"# word {index} {group['kind']}")
            for position, (llr, tlast) in enumerate(draft.beats):
                user = tag
                if later and position > 0:
                    user = (tag + int(later_rng.integers(1, TAG_MODULO))) % TAG_MODULO
                stim.append(f"B {pack_beat(llr):010X} {user:02X} {int(tlast)}")
            stream.extend(draft.beats)
            lengths.append(n_s)
            frames.append(split_frames(draft.beats, [n_s])[0])

            hard = "".join(f"{symbol:02X}" for symbol in result.hard[word])
            rbar = ",".join(f"{e:02X}" for e in result.rbar_e[word])
            q1 = ",".join(f"{value:02X}" for value in result.q1[word]) if result.selected[word] else "-"
            expected.append(f"W {index} {n_s} {int(result.success[word])} {int(result.selected[word])} "
                            f"{int(result.vector[word])} {hard} {rbar} {q1}")
            for symbol in output[word]:
                expected.append(f"O {symbol:04X} {tag:02X} 0")
            expected.append(f"O {int(result.status[word]):04X} {tag:02X} 1")

            if correctable is not None and best[word] <= code.t:
                correctable.append(f"{index} {int(best[word])}")

            counters += [1, 1, int(result.success[word]), int(not result.success[word]),
                         int(result.count[word]), int(result.len_err[word])]
            index += 1

    # Re-frame the whole stream to confirm the words stand alone
    framed = split_frames(stream, lengths)
    if len(framed) != index or any(not np.array_equal(left[0], right[0]) or left[1] != right[1]
                                   for left, right in zip(framed, frames)):
        raise CaseError("stream frames differ from the words drawn")

    counters %= COUNTER_MODULO
    expected.append("K " + " ".join(str(int(value)) for value in counters))
    if disagreements:
        raise CaseError(f"{disagreements} words disagree with reedsolo")
    return stim, expected


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write .stim and .exp files for a case.")
    parser.add_argument("--case", required=True, help="case JSON file")
    parser.add_argument("--out", required=True, help="output path without extension")
    args = parser.parse_args(argv)

    with open(args.case) as handle:
        case = json.load(handle)
    correctable = []
    try:
        stim, expected = generate(case, correctable=correctable)
    except (CaseError, AssertionError, ValueError, ZeroDivisionError) as error:
        print(f"gen: {args.case}: {error}", file=sys.stderr)
        return 1

    write_outputs(args.out, {".stim": stim, ".exp": expected, ".cor": correctable})
    return 0


def write_outputs(out, outputs):
    """Each list of lines to the file out + its extension."""
    directory = os.path.dirname(out)
    if directory:
        os.makedirs(directory, exist_ok=True)
    for extension, lines in outputs.items():
        with open(out + extension, "w") as handle:
            handle.write("".join(line + "\n" for line in lines))


if __name__ == "__main__":
    sys.exit(main())
