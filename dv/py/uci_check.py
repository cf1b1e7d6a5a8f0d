#!/usr/bin/env python3
"""Uplink decoding of the C reference model against the test-side encoder.

Clean UCI frames come from enc_ref.py, which takes the CRC, the reliability
order, the plain polar encoder and repetition from py3gpp and the other
TS 38.212 steps from its own code. The model must return every payload bit.
"""

import argparse
import ctypes
import sys

import numpy as np

import enc_ref

E_UCI_MAX = 16385
PAYLOAD_WORDS = (enc_ref.A_MAX + 31) // 32
CLASS_MASK_BASIC = 0x003
CLASS_MASK_FULL = 0x1FF


class Checker:
    def __init__(self, library):
        self.lib = ctypes.CDLL(library)
        self.checks = 0
        self.failures = 0

    def check(self, condition, what):
        self.checks += 1
        if not condition:
            self.failures += 1
            if self.failures <= 20:
                print("FAIL: " + what)

    def decode(self, a, e_uci, list_size, class_mask, llr_bytes):
        llr = (ctypes.c_char * E_UCI_MAX).from_buffer_copy(
            llr_bytes + bytes(E_UCI_MAX - len(llr_bytes)))
        payload = (ctypes.c_uint32 * PAYLOAD_WORDS)()
        passed = ctypes.c_int()
        metrics = (ctypes.c_int(), ctypes.c_int())
        steps = ctypes.c_int()
        nodes = ctypes.c_int()
        status = self.lib.gal_model_uci_decode(
            a, e_uci, list_size, class_mask, llr, payload, ctypes.byref(passed),
            ctypes.byref(metrics[0]), ctypes.byref(metrics[1]), ctypes.byref(steps),
            ctypes.byref(nodes))
        bits = [(payload[i // 32] >> (i % 32)) & 1 for i in range(enc_ref.A_MAX)]
        self.metrics = [m.value for m in metrics]
        return status, bits, passed.value, steps.value, nodes.value

    def code(self, a, e_uci):
        n_log2 = ctypes.c_int()
        mode = ctypes.c_int()
        frozen = (ctypes.c_ubyte * 1024)()
        parity = (ctypes.c_ubyte * 1024)()
        count = self.lib.gal_model_uci_code(a, e_uci, ctypes.byref(n_log2), ctypes.byref(mode),
                                            frozen, parity)
        return count, n_log2.value, mode.value, list(frozen), list(parity)

    def encode(self, payload, e_uci):
        coded = (ctypes.c_uint8 * E_UCI_MAX)()
        data = (ctypes.c_uint8 * enc_ref.A_MAX)(*[int(b) for b in payload])
        status = self.lib.gal_uci_encode(data, len(payload), e_uci, coded)
        return status, list(coded[:e_uci])


def pack_llr(rng, llr):
    """6-bit two's complement in the low bits, random upper bits."""
    return bytes((int(v) & 0x3F) | (int(rng.integers(0, 4)) << 6) for v in llr)


def clean_llr(rng, coded, style):
    if style == "saturate":
        magnitude = np.full(len(coded), 31)
    elif style == "zero":
        return np.zeros(len(coded), dtype=np.int64)
    else:
        magnitude = rng.integers(1, 32, len(coded))
    return np.where(np.asarray(coded) == 1, -magnitude, magnitude)


def run_case(ck, rng, name, a, e_uci, list_size, class_mask, style="random"):
    payload = rng.integers(0, 2, a) if style != "zero" else np.zeros(a, dtype=np.int64)
    result = enc_ref.encode(payload, e_uci)
    count, n_log2, mode, frozen, parity = ck.code(a, e_uci)
    if result is None:
        ck.check(count == -1, f"{name}: a={a} e_uci={e_uci} has no code, model gives {count}")
        status, _, _, _, _ = ck.decode(a, e_uci, list_size, class_mask, bytes(e_uci))
        ck.check(status == -1, f"{name}: a={a} e_uci={e_uci} invalid, decode status {status}")
        return None
    out, code, segments = result

    # construction and encoder against the test side
    ck.check(count == code["count"] and n_log2 == code["n"] and mode == code["mode"],
             f"{name}: a={a} e_uci={e_uci} segments/n/mode {count}/{n_log2}/{mode} "
             f"expected {code['count']}/{code['n']}/{code['mode']}")
    size = 1 << code["n"]
    expect_frozen, expect_pc = segments[0]
    ck.check(frozen[:size] == list(expect_frozen) and parity[:size] == list(expect_pc),
             f"{name}: a={a} e_uci={e_uci} frozen or parity-check positions")
    status, coded = ck.encode(payload, e_uci)
    ck.check(status == 0 and coded == list(out), f"{name}: a={a} e_uci={e_uci} model encoder")

    llr = clean_llr(rng, out, style)
    status, bits, passed, steps, nodes = ck.decode(a, e_uci, list_size, class_mask,
                                                   pack_llr(rng, llr))
    metrics = [0] * code["count"] + [-1] * (2 - code["count"])
    ck.check(status == 1 and passed == (1 << code["count"]) - 1 and bits[:a] == list(payload)
             and not any(bits[a:]) and ck.metrics == metrics,
             f"{name}: a={a} e_uci={e_uci} n={size} mode={code['mode']} pc={code['pc_count']} "
             f"wm={code['pc_wm']} segments={code['count']} list={list_size} "
             f"mask={class_mask:#x}: status {status} segments passed {passed} "
             f"metrics {ck.metrics}")
    combos.add((code["count"], code["mode"], code["pc_count"], code["pc_wm"], a % 2))
    stats_n.add(size)
    return payload, llr


combos = set()
stats_n = set()


def check_directed(ck, rng, case_file):
    cases = [
        ("repetition 32 copies at saturation", 12, 8192, 8, "saturate"),
        ("repetition 32 copies at saturation, L=1", 19, 8192, 1, "saturate"),
        ("a=12 e_uci=20 malformed", 12, 20, 8, "random"),
        ("a=12 e_uci=21 exact", 12, 21, 8, "random"),
        ("a=19 e_uci=27 malformed", 19, 27, 8, "random"),
        ("a=19 e_uci=28 exact", 19, 28, 8, "random"),
        ("largest a and e_uci", 1706, 16385, 8, "random"),
        ("largest a, smallest e_uci", 1706, 1728, 4, "random"),
        ("k equal to e_r, one segment", 100, 111, 8, "random"),
        ("k equal to e_r, two segments, odd a", 1013, 1037, 8, "random"),
        ("k equal to e_r, two segments, even a", 1014, 1036, 2, "random"),
        ("one segment, odd a", 201, 1024, 8, "random"),
        ("one segment, odd a at n=1024", 1011, 8192, 8, "random"),
        ("two segments, odd a, odd e_uci", 361, 1089, 8, "random"),
        ("root one spc node", 20, 32, 8, "random"),
        ("root one rate1 node", 21, 32, 4, "random"),
        ("all-zero llrs, one segment", 40, 200, 8, "zero"),
        ("all-zero llrs, two segments", 1013, 4001, 8, "zero"),
        ("all-zero llrs, parity-check code", 16, 240, 8, "zero"),
        ("list 1, parity-check code with n_pc_wm", 16, 240, 1, "random"),
        ("parity-check code with n_pc_wm, odd a", 17, 240, 8, "random"),
        ("parity-check code with n_pc_wm, repetition", 18, 256, 4, "random"),
        ("list 1, n=1024", 400, 1024, 1, "random"),
        ("a=1012 one segment, k=1023", 1012, 8192, 8, "random"),
        ("basic class mask at n=1024", 200, 1024, 8, "basic"),
    ]
    for name, a, e_uci, list_size, style in cases:
        class_mask = CLASS_MASK_BASIC if style == "basic" else CLASS_MASK_FULL
        frame = run_case(ck, rng, name, a, e_uci, list_size, class_mask,
                         "random" if style == "basic" else style)
        # a two-segment job with the filler bit for the DPI testbench
        if case_file and (a, e_uci) == (361, 1089):
            payload, llr = frame
            with open(case_file, "w") as out:
                out.write(f"{a} {e_uci} {list_size} {class_mask}\n")
                out.write("".join(str(int(b)) for b in payload) + "\n")
                out.write(" ".join(str(int(v) & 0x3F) for v in llr) + "\n")
    print(f"directed: {len(cases)} cases")

    # at saturation every root LLR of the 32-copy code has magnitude 127
    payload = rng.integers(0, 2, 12)
    out, code, _ = enc_ref.encode(payload, 8192)
    ck.check(code["n"] == 8 and 8192 // (1 << code["n"]) == 32,
             "a=12 e_uci=8192 gives n=256 with 32 copies")


def check_segment_fail(ck, rng):
    # segment 0 sent with the filler bit at 1: its CRC holds, the filler rule fails it
    a, e_uci = 1013, 4001
    payload = rng.integers(0, 2, a)
    code = enc_ref.plan(a, e_uci)
    padded = np.concatenate([np.ones(1, dtype=np.int64), payload])
    parts = [enc_ref.encode_segment(padded[r * code["seg_len"]:(r + 1) * code["seg_len"]],
                                    code)[0] for r in range(2)]
    coded = np.concatenate(parts + [np.zeros(1, dtype=np.int64)])
    llr = clean_llr(rng, coded, "random")
    status, bits, passed, _, _ = ck.decode(a, e_uci, 8, CLASS_MASK_FULL, pack_llr(rng, llr))
    ck.check(status == 0 and passed == 2 and not any(bits),
             f"filler bit 1: status {status} segments passed {passed}")

    # segment 1 replaced by noise: no payload although segment 0 passes
    out, code, _ = enc_ref.encode(payload, e_uci)
    llr = clean_llr(rng, out, "random")
    llr[code["e"]:2 * code["e"]] = rng.integers(-31, 32, code["e"])
    status, bits, passed, _, _ = ck.decode(a, e_uci, 8, CLASS_MASK_FULL, pack_llr(rng, llr))
    ck.check(status == 0 and passed == 1 and not any(bits),
             f"segment 1 noise: status {status} segments passed {passed}")
    print("segment failures: filler bit decided as 1, a segment of noise")


def check_grid(ck, rng, count):
    cases = enc_ref.grid(rng, count)
    for index, (a, e_uci) in enumerate(cases):
        list_size = (1, 2, 4, 8)[index % 4]
        class_mask = CLASS_MASK_BASIC if index % 7 == 3 else CLASS_MASK_FULL
        run_case(ck, rng, f"grid {index}", a, e_uci, list_size, class_mask)
    needed = {(c, m, p, w, o) for c in (1, 2) for m in (0, 1, 2) for (p, w) in ((0, 0),)
              for o in (0, 1)}
    needed |= {(1, m, 3, w, o) for m in (0, 1, 2) for w in (0, 1) for o in (0, 1)}
    missing = sorted(needed - combos)
    print(f"grid: {len(cases)} jobs; with the directed cases {len(combos)} "
          f"segment/mode/parity-check/wm/odd-a combinations, n from {min(stats_n)} "
          f"to {max(stats_n)}")
    # a shortened code has E below 16K / 7, so it never has n_pc_wm = 1
    missing = [m for m in missing if not (m[2] == 3 and m[3] == 1 and m[1] == 2)]
    ck.check(not missing, f"grid misses combinations {missing}")
    ck.check(min(stats_n) == 32 and max(stats_n) == 1024, "grid n range 32 to 1024")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=300)
    parser.add_argument("--case-file")
    args = parser.parse_args()

    ck = Checker(args.lib)
    rng = np.random.default_rng(args.seed)
    check_directed(ck, rng, args.case_file)
    check_segment_fail(ck, rng)
    check_grid(ck, rng, args.count)
    print(f"uci_check: {ck.checks} checks, {ck.failures} failures")
    return 1 if ck.failures else 0


if __name__ == "__main__":
    sys.exit(main())
