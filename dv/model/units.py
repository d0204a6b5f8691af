#!/usr/bin/env python3
# =============================================================================
# units.py : stage hand-off vectors for unit testbenches
# =============================================================================

import argparse
import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np  # noqa: E402

from decoder import Code  # noqa: E402
from gen import CaseError, _number, draw_group  # noqa: E402
from words import WordMaker  # noqa: E402


def _hex_list(values):
    return ",".join(f"{int(value):02X}" for value in values) or "-"


def _hex_string(values):
    return "".join(f"{int(value):02X}" for value in values)


def unit_lines(result, index, word_index):
    """The hand-offs of one word, one line per item."""
    trace = result.word(index)
    code = result.code
    lines = [
        f"U {word_index} {trace['n_s']} {trace['eta']}",
        f"S {_hex_list(trace['syndromes'])}",
        "R " + ",".join(f"{e:02X}:{lrb}" for e, lrb in zip(trace["rbar_e"], trace["rbar_lrb"])),
        "P " + ",".join(f"{x:02X}:{beta:02X}" for x, beta in trace["points"]),
        f"F {_hex_list(trace['beta_flip'])}",
        f"L {_hex_list(trace['w'])}",
        f"E {_hex_list(trace['ehat'])}",
    ]
    for v, vector in enumerate(trace["vectors"]):
        lines.append(
            f"V {v} {vector['mask']} {vector['weights'][0]} {vector['weights'][1]} {vector['output']} "
            f"{_hex_list(vector['q1'][0])} {_hex_list(vector['q0'][0])} "
            f"{_hex_list(vector['q1'][1])} {_hex_list(vector['q0'][1])} "
            f"{vector['degree']} {vector['roots']} {int(vector['qualified'])}")
    selected = trace["selected"]
    lines.append(f"Q {int(selected)} {trace['vector']} "
                 f"{_hex_list(trace['q1'])} {_hex_list(trace['q0'])}")
    r_by_e = trace["hard"][::-1]
    lines.append(f"X {_hex_string(trace['c'])} {_hex_string(r_by_e)} "
                 f"{''.join('ABCD'[case] for case in trace['cases'])}")
    lines.append(f"Z {int(trace['check_zero'])} {int(trace['success'])} {trace['count']} "
                 f"{trace['status']:04X}")
    if len(trace["syndromes"]) != code.nsym:
        raise CaseError("syndrome count differs from NSYM")
    return lines


def generate_units(case):
    code = Code(case["build"], _number(case.get("fcr", 0)), _number(case.get("field_poly", 0x11D)))
    maker = WordMaker(code, np.random.default_rng(_number(case["seed"])))
    lines = [f"# build {case['build']} fcr {code.fcr} field_poly 0x{code.field_poly:03X} seed {case['seed']}"]
    word_index = 0
    for group_index, group in enumerate(case["words"]):
        _, _, drafts, result = draw_group(code, maker, group, group_index)
        for index in range(len(drafts)):
            lines.extend(unit_lines(result, index, word_index))
            word_index += 1
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write stage hand-off vectors for a case.")
    parser.add_argument("--case", required=True, help="case JSON file")
    parser.add_argument("--out", required=True, help="output file")
    args = parser.parse_args(argv)
    with open(args.case) as handle:
        case = json.load(handle)
    try:
        lines = generate_units(case)
    except (CaseError, AssertionError, ValueError, ZeroDivisionError) as error:
        print(f"units: {args.case}: {error}", file=sys.stderr)
        return 1
    directory = os.path.dirname(args.out)
    if directory:
        os.makedirs(directory, exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
