#!/usr/bin/env python3
"""Writes ENCODE cases at the edges of the encoder's parameter grid.

Every pair (A, E_UCI) of a set is listed with the code that TS 38.212 section
6.3.1 gives it: segments, CRC length, n, rate-matching mode, parity-check
bits and minimum-weight parity-check bits. The script stops when nr_polar
plans another code, so that a set keeps reaching the edge it was written for,
and when enc_ref encodes a payload to other bits than nr_polar. Lines have the
format of gal_cases.py encode: a e_uci payload code.
"""

import argparse
import sys

import numpy as np

import enc_ref
import nr_polar
from gal_cases import ENCODE_CODE_BITS, ENCODE_PAYLOAD_BITS, to_hex

REP = nr_polar.REPETITION
PUN = nr_polar.PUNCTURING
SHO = nr_polar.SHORTENING

# a, e_uci, segments, crc length, n, mode, parity-check bits, minimum-weight bits
BOUNDS = [
    # crc6 and crc11, and the minimum-weight bit at E - K + 3 = 192 and 193
    (12, 21, 1, 6, 5, SHO, 3, 0),
    (12, 207, 1, 6, 8, PUN, 3, 0),
    (12, 208, 1, 6, 8, PUN, 3, 1),
    (19, 214, 1, 6, 8, PUN, 3, 0),
    (19, 215, 1, 6, 8, PUN, 3, 1),
    (20, 215, 1, 11, 8, PUN, 0, 0),
    (19, 28, 1, 6, 5, SHO, 3, 0),
    (20, 31, 1, 11, 5, SHO, 0, 0),
    (12, 8192, 1, 6, 8, REP, 3, 1),
    (19, 8192, 1, 6, 8, REP, 3, 1),
    (12, 32, 1, 6, 5, REP, 3, 0),
    (12, 36, 1, 6, 5, REP, 3, 0),
    (12, 37, 1, 6, 6, SHO, 3, 0),
    (12, 100, 1, 6, 7, PUN, 3, 0),

    # one or two segments
    (359, 8192, 1, 11, 10, REP, 0, 0),
    (360, 1087, 1, 11, 10, REP, 0, 0),
    (360, 1088, 2, 11, 9, REP, 0, 0),
    (361, 1089, 2, 11, 9, REP, 0, 0),
    (360, 1200, 2, 11, 10, PUN, 0, 0),
    (1012, 1023, 1, 11, 10, SHO, 0, 0),
    (1012, 1087, 1, 11, 10, REP, 0, 0),
    (1012, 1088, 2, 11, 10, SHO, 0, 0),
    (1013, 1037, 2, 11, 10, SHO, 0, 0),
    (1013, 1087, 2, 11, 10, SHO, 0, 0),
    (1706, 1729, 2, 11, 10, SHO, 0, 0),
    (1705, 16385, 2, 11, 10, REP, 0, 0),

    # puncturing against shortening at 16K = 7E, both forms of the puncturing bound
    (59, 160, 1, 11, 8, PUN, 0, 0),
    (59, 159, 1, 11, 8, SHO, 0, 0),
    (40, 192, 1, 11, 8, PUN, 0, 0),
    (40, 191, 1, 11, 8, PUN, 0, 0),
    (300, 768, 1, 11, 10, PUN, 0, 0),
    (300, 767, 1, 11, 10, PUN, 0, 0),

    # the lower mother code up to E = 9N/8 while 16K < 9E
    (300, 576, 1, 11, 9, REP, 0, 0),
    (300, 577, 1, 11, 10, SHO, 0, 0),
    (312, 576, 1, 11, 9, REP, 0, 0),
    (313, 576, 1, 11, 10, SHO, 0, 0),

    # E = N and E = N - 1 at N = 1,024, the least K at N = 1,024, heavy puncturing
    (300, 1024, 1, 11, 10, REP, 0, 0),
    (300, 1023, 1, 11, 10, PUN, 0, 0),
    (54, 1024, 1, 11, 10, REP, 0, 0),
    (100, 577, 1, 11, 10, PUN, 0, 0),
    (500, 1000, 1, 11, 10, SHO, 0, 0),
]

# single-segment codes of N = 1,024 in every mode
LATENCY = [
    (1012, 1087, 1, 11, 10, REP, 0, 0),
    (1012, 1023, 1, 11, 10, SHO, 0, 0),
    (500, 1000, 1, 11, 10, SHO, 0, 0),
    (300, 1023, 1, 11, 10, PUN, 0, 0),
    (100, 577, 1, 11, 10, PUN, 0, 0),
    (300, 577, 1, 11, 10, SHO, 0, 0),
    (54, 1024, 1, 11, 10, REP, 0, 0),
    (300, 768, 1, 11, 10, PUN, 0, 0),
    (359, 8192, 1, 11, 10, REP, 0, 0),
]

# the last beat of the codeword holds 1 to 16 bytes
STROBES = [
    (20, 33, 1, 11, 6, SHO, 0, 0),
    (20, 47, 1, 11, 6, SHO, 0, 0),
    (20, 60, 1, 11, 6, SHO, 0, 0),
    (20, 90, 1, 11, 7, PUN, 0, 0),
    (100, 128, 1, 11, 7, REP, 0, 0),
    (100, 129, 1, 11, 8, SHO, 0, 0),
    (100, 200, 1, 11, 8, SHO, 0, 0),
    (100, 255, 1, 11, 8, PUN, 0, 0),
    (100, 257, 1, 11, 8, REP, 0, 0),
    (100, 1001, 1, 11, 10, PUN, 0, 0),
    (100, 8191, 1, 11, 10, REP, 0, 0),
    (359, 2047, 1, 11, 10, REP, 0, 0),
    (1013, 4001, 2, 11, 10, REP, 0, 0),
    (1706, 16385, 2, 11, 10, REP, 0, 0),
]

SETS = {"bounds": BOUNDS, "latency": LATENCY, "strobes": STROBES}


def check_plan(entry):
    a, e_uci, segments, crc_len, n, mode, pc_count, pc_wm = entry
    plan = nr_polar.uci_plan(a, e_uci)
    if plan is None:
        raise SystemExit("A=%d E_UCI=%d has no code" % (a, e_uci))
    a_seg, k, _, plan_n, plan_mode, plan_pc, plan_wm = plan[0]
    seen = (len(plan), k - a_seg, plan_n, plan_mode, plan_pc, plan_wm)
    if seen != (segments, crc_len, n, mode, pc_count, pc_wm):
        raise SystemExit("A=%d E_UCI=%d plans %s, listed as %s" % (
            a, e_uci, seen, (segments, crc_len, n, mode, pc_count, pc_wm)))
    other = enc_ref.plan(a, e_uci)
    if (other["count"], other["crc_len"], other["n"], other["mode"], other["pc_count"],
            other["pc_wm"]) != seen:
        raise SystemExit("enc_ref plans A=%d E_UCI=%d otherwise" % (a, e_uci))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("set", choices=sorted(SETS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    lines = []
    for entry in SETS[args.set]:
        check_plan(entry)
        a, e_uci = entry[0], entry[1]
        payload = rng.integers(0, 2, a).astype(np.uint8)
        code = nr_polar.uci_encode(payload, e_uci)
        other = enc_ref.encode(payload, e_uci)[0]
        if not np.array_equal(np.asarray(code, dtype=np.int64), np.asarray(other, dtype=np.int64)):
            raise SystemExit("enc_ref and nr_polar encode A=%d E_UCI=%d differently" % (a, e_uci))
        lines.append("%d %d %s %s" % (a, e_uci, to_hex(payload, ENCODE_PAYLOAD_BITS),
                                      to_hex(code, ENCODE_CODE_BITS)))
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
