#!/usr/bin/env python3
# =============================================================================
# interp_steps.py : model weights of every interpolation step
# =============================================================================

import argparse
import filecmp
import os
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

import decoder  # noqa: E402
import gen_interp_vectors  # noqa: E402


# =============================================================================
# Step recorder
# =============================================================================
class StepRecorder:
    def __init__(self):
        self.words = []
        self.in_unified = False

    def new_word(self):
        self.words.append({"forward_tops": [], "forward_ties": 0, "unified_ties": 0,
                           "backward_ties": 0})

    @staticmethod
    def _tie(nonzero, weights):
        return bool(nonzero[0, 0] and nonzero[0, 1] and weights[0, 0] == weights[0, 1])

    def forward(self, weights, evaluations):
        word = self.words[-1]
        tie = self._tie(evaluations != 0, weights)
        if self.in_unified:
            word["unified_ties"] += tie
        else:
            word["forward_tops"].append(int(weights[0].max()))
            word["forward_ties"] += tie

    def backward(self, gf, q1, weights, a):
        self.words[-1]["backward_ties"] += self._tie(gf.poly_eval(q1, a[:, None]) != 0, weights)


def install(recorder):
    """Wrap the model's step functions so that every call is recorded."""
    decode = decoder.decode
    forward = decoder._forward
    unified = decoder._unified

    def decode_recorded(code, hard, *args, **kwargs):
        if np.atleast_2d(hard).shape[0] != 1:
            raise ValueError("the step recorder takes one word per decode")
        recorder.new_word()
        return decode(code, hard, *args, **kwargs)

    def forward_recorded(gf, q1, q0, weights, a, evaluations):
        recorder.forward(weights, evaluations)
        return forward(gf, q1, q0, weights, a, evaluations)

    def unified_recorded(gf, q1, q0, weights, a, beta_new):
        recorder.backward(gf, q1, weights, a)
        recorder.in_unified = True
        try:
            return unified(gf, q1, q0, weights, a, beta_new)
        finally:
            recorder.in_unified = False

    decoder.decode = decode_recorded
    decoder._forward = forward_recorded
    decoder._unified = unified_recorded


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="Write the model weights of every step.")
    parser.add_argument("--build", choices=sorted(decoder.BUILDS), default="255_239")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--words", type=int, default=200)
    parser.add_argument("--vectors", required=True, help="vector file of the same words")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    recorder = StepRecorder()
    install(recorder)

    # The vectors are drawn again and must match the file, so line i of both
    # files describes the same word.
    with tempfile.TemporaryDirectory() as scratch:
        again = os.path.join(scratch, "vectors.txt")
        sys.argv = [sys.argv[0], "--build", args.build, "--seed", str(args.seed),
                    "--words", str(args.words), "--out", again]
        gen_interp_vectors.main()
        if not filecmp.cmp(again, args.vectors, shallow=False):
            print(f"interp_steps: {args.vectors} differs from the words drawn again",
                  file=sys.stderr)
            return 1

    nsym = decoder.Code(args.build).nsym
    with open(args.out, "w") as out:
        for word in recorder.words:
            if len(word["forward_tops"]) != nsym:
                print("interp_steps: a word without NSYM forward steps", file=sys.stderr)
                return 1
            values = word["forward_tops"] + [word["forward_ties"], word["unified_ties"],
                                              word["backward_ties"]]
            out.write(" ".join(str(value) for value in values) + "\n")

    totals = [sum(word[key] for word in recorder.words)
              for key in ("forward_ties", "unified_ties", "backward_ties")]
    print(f"{len(recorder.words)} words, weight ties in forward steps {totals[0]}, "
          f"in the forward half of unified iterations {totals[1]}, in backward steps {totals[2]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
