#!/usr/bin/env python3
"""Case file of the gal_rrec_deint unit test.

Each case is a segment of E random LLRs e_0 ... e_{E-1} in bit-selection
order and its received order, taken from the channel interleaver of
dv/py/enc_ref.py (TS 38.212 section 5.4.1.3 with I_BIL = 1). The testbench
feeds the received order and expects the bit-selection order back.

Lines: "case <E> <first lane> <reset cycle>", then the received LLRs and the
expected LLRs, one hexadecimal value a line. The read-out rate cases follow
the others as "rate <E> 0 0" in the same format, with the first LLR in lane 0.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))
from enc_ref import channel_interleave  # noqa: E402

E_MAX = 8192
LANES = 16
LLR_VALUES = 64
RATE_LENGTHS = [100, 500, 1024, 2000, 4096, 8192]


def triangle(side):
    return side * (side + 1) // 2


def lengths(rng, sampled):
    chosen = []
    side = 1
    while triangle(side - 1) + 1 <= E_MAX:
        chosen.append(triangle(side - 1) + 1)
        chosen.append(min(triangle(side), E_MAX))
        side += 1
    chosen += list(range(1, 41))
    chosen += [1024, 4096, E_MAX, E_MAX - 1, 4095, 1023]
    chosen += [int(value) for value in rng.integers(1, E_MAX + 1, sampled)]
    return chosen


def write_case(out, word, e, first, reset_at, llr):
    received = channel_interleave(llr)
    assert len(received) == e
    out.write(f"{word} {e} {first} {reset_at}\n")
    out.write("".join(f"{int(value):x}\n" for value in received))
    out.write("".join(f"{int(value):x}\n" for value in llr))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sampled", type=int, default=120)
    parser.add_argument("--resets", type=int, default=12)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    cases = lengths(rng, args.sampled)
    reset_cases = set(int(index) for index in rng.choice(len(cases), args.resets, replace=False))
    with open(args.out, "w") as out:
        for index, e in enumerate(cases):
            first = int(rng.integers(0, LANES))
            if index % 4 == 0:
                first = 0
            reset_at = 0
            if index in reset_cases:
                reset_at = int(rng.integers(2, 2 * ((e + LANES - 1) // LANES) + 60))
            write_case(out, "case", e, first, reset_at, rng.integers(0, LLR_VALUES, e))
        for e in RATE_LENGTHS:
            write_case(out, "rate", e, 0, 0, rng.integers(0, LLR_VALUES, e))
        out.write("end 0 0 0\n")
    print(f"{len(cases)} cases and {len(RATE_LENGTHS)} rate cases written to {args.out}")


if __name__ == "__main__":
    main()
