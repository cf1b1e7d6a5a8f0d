#!/usr/bin/env python3
"""Writes DECODE and ENCODE test cases for the top-level testbench.

Decode line: a e list_log2 rnti_count rnti0 rnti1 rnti2 rnti3 rnti_index
payload code, with rnti_index -1 for a frame that carries no DCI. With
--threshold-share a twelfth field is 1 for a frame that the testbench decodes
with the abandonment threshold, otherwise 0.
Twin lines come in pairs of the decode format, one codeword that passes the
CRC at both payload sizes of the pair, each line under its own RNTI.
Encode line: a e_uci payload code. Bit i of a hex field is bit i of the
vector (payload a_i, code bit i in output order).
"""

import argparse
import sys

import numpy as np

import nr_polar

DECODE_CODE_BITS = 8192
ENCODE_PAYLOAD_BITS = 2048
ENCODE_CODE_BITS = 16512


def to_hex(bits, width):
    value = 0
    for index, bit in enumerate(bits):
        if bit:
            value |= 1 << index
    return "%0*x" % (width // 4, value)


def pick_e(rng, a, mode, n_log2=None):
    k = a + 24
    for _ in range(2000):
        if n_log2 == 5:
            e = int(rng.integers(k, 41))
        elif mode == nr_polar.REPETITION and rng.random() < 0.5:
            e = int(rng.integers(k, 8193))
        else:
            e = int(round(np.exp(rng.uniform(np.log(k), np.log(1100)))))
            e = max(k, min(e, 8192))
        code = nr_polar.dci_code(a, e)
        if code is None:
            continue
        if mode is not None and code[1] != mode:
            continue
        if n_log2 is not None and code[0] != n_log2:
            continue
        return e
    return None


def decode_cases(args):
    rng = np.random.default_rng(args.seed)
    share_rng = np.random.default_rng(args.seed + 1000)
    modes = [nr_polar.REPETITION, nr_polar.PUNCTURING, nr_polar.SHORTENING]
    lines = []
    pairs = list(zip(args.pairs[0::2], args.pairs[1::2])) if args.pairs else []
    count = len(pairs) if pairs else args.count
    while len(lines) < count:
        index = len(lines)
        if pairs:
            a = pairs[index][0]
        elif args.a is not None:
            a = args.a
        elif args.n32:
            a = int(rng.integers(1, 9))
        else:
            a = int(rng.integers(args.a_min, args.a_max + 1))
        if pairs:
            e = pairs[index][1]
        elif args.e is not None:
            e = args.e
        else:
            mode = modes[index % 3] if args.cycle_modes else None
            e = pick_e(rng, a, mode, 5 if args.n32 else None)
            if e is None:
                continue
        list_log2 = args.list_log2 if args.list_log2 is not None else index % 4
        if args.rnti:
            rnti_count = len(args.rnti)
            rnti = list(args.rnti) + [0] * (4 - rnti_count)
        else:
            rnti_count = int(rng.integers(1, 5))
            rnti = [int(x) for x in rng.integers(0, 65536, 4)]
        for slot in range(rnti_count, 4):
            rnti[slot] = 0
        if args.no_dci:
            rnti_index = -1
            code = np.zeros(e, dtype=np.uint8)
            payload = np.zeros(a, dtype=np.uint8)
        else:
            rnti_index = int(rng.integers(0, rnti_count))
            payload = rng.integers(0, 2, a).astype(np.uint8)
            code = nr_polar.dci_encode(payload, rnti[rnti_index], e)
            rnti_index = rnti[:rnti_count].index(rnti[rnti_index])
        lines.append("%d %d %d %d %d %d %d %d %d %s %s" % (
            a, e, list_log2, rnti_count, rnti[0], rnti[1], rnti[2], rnti[3], rnti_index,
            to_hex(payload, 160), to_hex(code, DECODE_CODE_BITS)))
        if args.threshold_share is not None:
            lines[-1] += " %d" % int(share_rng.random() < args.threshold_share)
    return lines


def gf2_solve(matrix, rhs, rng):
    """A random solution of matrix x = rhs over GF(2), or None."""
    m = matrix.copy() & 1
    b = rhs.copy() & 1
    rows, cols = m.shape
    pivots = []
    row = 0
    for col in range(cols):
        if row == rows:
            break
        nonzero = np.nonzero(m[row:, col])[0]
        if len(nonzero) == 0:
            continue
        pick = row + nonzero[0]
        m[[row, pick]] = m[[pick, row]]
        b[[row, pick]] = b[[pick, row]]
        for other in np.nonzero(m[:, col])[0]:
            if other != row:
                m[other] ^= m[row]
                b[other] ^= b[row]
        pivots.append(col)
        row += 1
    if b[row:].any():
        return None
    x = np.zeros(cols, dtype=np.uint8)
    free = [c for c in range(cols) if c not in pivots]
    x[free] = rng.integers(0, 2, len(free))
    for index, col in enumerate(pivots):
        x[col] = b[index] ^ (int(np.dot(m[index, free], x[free])) & 1)
    return x


def dci_affine(a, rnti, e):
    """Codeword of payload p as x0 + M p over GF(2)."""
    x0 = nr_polar.dci_encode(np.zeros(a, dtype=np.uint8), rnti, e).astype(np.uint8)
    columns = []
    for i in range(a):
        unit = np.zeros(a, dtype=np.uint8)
        unit[i] = 1
        columns.append(nr_polar.dci_encode(unit, rnti, e).astype(np.uint8) ^ x0)
    return x0, np.array(columns, dtype=np.uint8).T


def twin_cases(args):
    """With one mother code for both sizes, the smaller code is a subcode of the larger one,
    so a payload of each size can be chosen whose codewords are the same."""
    rng = np.random.default_rng(args.seed)
    rnti = list(args.rnti) + [0] * (4 - len(args.rnti))
    rnti_count = len(args.rnti)
    lines = []
    for first, second in zip(args.pairs[0::2], args.pairs[1::2]):
        if nr_polar.dci_code(first, args.e)[0] != nr_polar.dci_code(second, args.e)[0]:
            raise SystemExit("sizes %d and %d have different mother codes at E=%d"
                             % (first, second, args.e))
        x0_first, m_first = dci_affine(first, rnti[0], args.e)
        x0_second, m_second = dci_affine(second, rnti[rnti_count - 1], args.e)
        for _ in range(100):
            x = gf2_solve(np.concatenate([m_first, m_second], axis=1), x0_first ^ x0_second, rng)
            if x is None:
                raise SystemExit("no common codeword for sizes %d and %d" % (first, second))
            if x[:first].any() and x[first:].any():
                break
        payloads = (x[:first], x[first:])
        code = nr_polar.dci_encode(payloads[0], rnti[0], args.e)
        if not np.array_equal(code, nr_polar.dci_encode(payloads[1], rnti[rnti_count - 1],
                                                        args.e)):
            raise SystemExit("codewords of sizes %d and %d differ" % (first, second))
        for size, payload, index in ((first, payloads[0], 0),
                                     (second, payloads[1], rnti_count - 1)):
            lines.append("%d %d %d %d %d %d %d %d %d %s %s" % (
                size, args.e, 3, rnti_count, rnti[0], rnti[1], rnti[2], rnti[3], index,
                to_hex(payload, 160), to_hex(code, DECODE_CODE_BITS)))
    return lines


def encode_grid(rng, count):
    """(A, E_UCI) pairs that reach every construction and rate-matching branch."""
    fixed = [
        (12, 30), (19, 300), (17, 40), (19, 220), (12, 196), (20, 40), (21, 64),
        (40, 432), (100, 150), (100, 1024), (137, 700), (359, 2000), (360, 1088),
        (361, 1100), (1012, 1200), (1013, 4000), (1013, 16384), (1706, 16384),
        (1705, 9000), (500, 600), (500, 1500), (700, 1500), (1000, 1100),
        (240, 520), (333, 8192), (64, 8192), (31, 33), (55, 70),
    ]
    pairs = [p for p in fixed if nr_polar.uci_plan(*p) is not None]
    while len(pairs) < count:
        a = int(rng.integers(12, 1707))
        if rng.random() < 0.3:
            a = int(rng.integers(12, 40))
        e = int(round(np.exp(rng.uniform(np.log(a + 11), np.log(16384)))))
        plan = nr_polar.uci_plan(a, e)
        if plan is not None and not (len(plan) == 2 and e % 2):
            pairs.append((a, e))
    return pairs[:count]


def encode_cases(args):
    rng = np.random.default_rng(args.seed)
    if args.pairs:
        pairs = list(zip(args.pairs[0::2], args.pairs[1::2]))
    elif args.a is not None:
        pairs = [(args.a, e) for e in args.e_list] if args.e_list else [(args.a, args.e)] * args.count
    else:
        pairs = encode_grid(rng, args.count)
    lines = []
    for a, e in pairs:
        payload = rng.integers(0, 2, a).astype(np.uint8)
        code = nr_polar.uci_encode(payload, e)
        lines.append("%d %d %s %s" % (a, e, to_hex(payload, ENCODE_PAYLOAD_BITS),
                                      to_hex(code, ENCODE_CODE_BITS)))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["decode", "encode", "twin"])
    parser.add_argument("--count", type=int, default=20)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="-")
    parser.add_argument("--a", type=int)
    parser.add_argument("--e", type=int)
    parser.add_argument("--e-list", type=int, nargs="*")
    parser.add_argument("--pairs", type=int, nargs="*")
    parser.add_argument("--a-min", type=int, default=1)
    parser.add_argument("--a-max", type=int, default=140)
    parser.add_argument("--list-log2", type=int)
    parser.add_argument("--cycle-modes", action="store_true")
    parser.add_argument("--n32", action="store_true")
    parser.add_argument("--no-dci", action="store_true")
    parser.add_argument("--threshold-share", type=float)
    parser.add_argument("--rnti", type=int, nargs="*", help="fixed RNTI list, one to four")
    args = parser.parse_args()

    if args.kind == "decode":
        lines = decode_cases(args)
    elif args.kind == "twin":
        lines = twin_cases(args)
    else:
        lines = encode_cases(args)
    text = "\n".join(lines) + "\n"
    if args.out == "-":
        sys.stdout.write(text)
    else:
        with open(args.out, "w") as handle:
            handle.write(text)


if __name__ == "__main__":
    main()
