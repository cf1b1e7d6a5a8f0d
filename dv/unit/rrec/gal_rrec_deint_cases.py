#!/usr/bin/env python3
"""Case file of the gal_rrec_deint unit test.

Each case is a segment of E random LLRs e_0 ... e_{E-1} in bit-selection
order and its received order, taken from the channel interleaver of
dv/py/enc_ref.py (TS 38.212 section 5.4.1.3 with I_BIL = 1). The testbench
feeds the received order and expects the bit-selection order back.

Lines: "case <E> <first lane> <reset cycle>", then the received LLRs and the
expected LLRs, one hexadecimal value a line. The rate cases follow the others
as "rate <E> <first lane> <low percent> <longest run> <ready seed>" in the
same format. From the first cycle in which out_valid is high, the testbench
drives out_ready in runs of 1 to <longest run> cycles, each low with the
given chance, from a generator seeded with <ready seed>, so a case's ready
pattern does not depend on the rest of the file.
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
LANE_LENGTHS = [40, 136, 300, 1000, 2345, 5051, 8192]
# out_ready low chance in percent and longest run in cycles
READY_PATTERNS = [(25, 1), (60, 1), (50, 16), (50, 64), (30, 200)]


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


def write_case(out, header, e, llr):
    received = channel_interleave(llr)
    assert len(received) == e
    out.write(header + "\n")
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
            llr = rng.integers(0, LLR_VALUES, e)
            write_case(out, f"case {e} {first} {reset_at}", e, llr)

        rates = [(e, 0, 0, 1) for e in RATE_LENGTHS]
        rates += [(e, first, 0, 1) for e in LANE_LENGTHS for first in range(LANES)]
        for e in LANE_LENGTHS:
            for low, run in READY_PATTERNS:
                rates.append((e, int(rng.integers(0, LANES)), low, run))
        for e, first, low, run in rates:
            ready_seed = int(rng.integers(1, 1 << 31))
            llr = rng.integers(0, LLR_VALUES, e)
            write_case(out, f"rate {e} {first} {low} {run} {ready_seed}", e, llr)
        out.write("end 0 0 0\n")
    print(f"{len(cases)} cases and {len(rates)} rate cases written to {args.out}")


if __name__ == "__main__":
    main()
