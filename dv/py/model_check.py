#!/usr/bin/env python3
"""Cross-check of the C reference model against py3gpp and model_nr."""

import argparse
import ctypes
import sys

import numpy as np
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave

import model_nr

A_MAX = 140
K_MAX = 164
N_MAX = 512
E_MAX = 8192
CLASS_MASK_BASIC = 0x003
CLASS_MASK_FULL = 0x1FF


class Code(ctypes.Structure):
    _fields_ = [
        ("a", ctypes.c_int),
        ("k", ctypes.c_int),
        ("e", ctypes.c_int),
        ("n_log2", ctypes.c_int),
        ("n", ctypes.c_int),
        ("mode", ctypes.c_int),
        ("frozen", ctypes.c_uint8 * N_MAX),
        ("info_pos", ctypes.c_int16 * K_MAX),
        ("info_rank", ctypes.c_int16 * N_MAX),
        ("interleave", ctypes.c_int16 * K_MAX),
        ("subblock", ctypes.c_int16 * N_MAX),
    ]


class Checker:
    def __init__(self, library):
        self.lib = ctypes.CDLL(library)
        self.failures = 0
        self.checks = 0

    def check(self, condition, message):
        self.checks += 1
        if not condition:
            self.failures += 1
            if self.failures <= 20:
                print("FAIL:", message)

    def code(self, a, e):
        code = Code()
        result = self.lib.gal_code_build(a, e, ctypes.byref(code))
        return code if result == 0 else None

    def params(self, a, e):
        n_log2 = ctypes.c_int()
        mode = ctypes.c_int()
        result = self.lib.gal_model_code_params(a, e, ctypes.byref(n_log2), ctypes.byref(mode))
        return result, n_log2.value, mode.value

    def frozen(self, a, e):
        buffer = (ctypes.c_ubyte * N_MAX)()
        size = self.lib.gal_model_frozen(a, e, buffer)
        return np.array(buffer[:size], bool) if size > 0 else None

    def decode(self, a, e, list_size, rntis, class_mask, llr_bytes):
        llr = (ctypes.c_char * E_MAX)(*llr_bytes)
        rnti = [0, 0, 0, 0]
        rnti[: len(rntis)] = rntis
        rnti_index = ctypes.c_int()
        metric = ctypes.c_int()
        payload = (ctypes.c_uint32 * 5)()
        steps = ctypes.c_int()
        nodes = ctypes.c_int()
        decided = ctypes.c_int()
        early_end = ctypes.c_int()
        status = self.lib.gal_model_decode(
            a, e, list_size, len(rntis), *rnti, class_mask, 0, llr,
            ctypes.byref(rnti_index), ctypes.byref(metric), payload,
            ctypes.byref(steps), ctypes.byref(nodes), ctypes.byref(decided),
            ctypes.byref(early_end))
        bits = [(payload[i // 32] >> (i % 32)) & 1 for i in range(160)]
        return status, rnti_index.value, metric.value, bits, steps.value, nodes.value


def draw_e(rng, k, mode):
    for _ in range(1000):
        top = E_MAX if rng.integers(10) == 0 else 1100
        e = int(rng.integers(k, top + 1))
        if model_nr.mother_code(k, e)[1] == mode:
            return e
    return None


def edge_pairs():
    """(A, E) pairs at the boundaries of the n1 rule and the mode rule."""
    pairs = set()
    for a in (1, 2, 11, 12, 16, 40, 64, 100, 140):
        k = a + model_nr.CRC_LEN
        for e in (k, k + 1, 32, 33, 36, 37, 63, 64, 65, 72, 73, 127, 128, 129,
                  144, 145, 255, 256, 257, 288, 289, 383, 384, 432, 511, 512,
                  513, 576, 577, 1000, 8191, 8192):
            if k <= e <= E_MAX:
                pairs.add((a, e))
            for probe in (16 * k // 7, 16 * k // 7 + 1, 16 * k // 9, 16 * k // 9 + 1):
                if k <= probe <= E_MAX:
                    pairs.add((a, probe))
    return sorted(pairs)


def check_tables(ck):
    # reliability sequence via repetition-mode frozen sets
    for size_log2 in range(5, 10):
        size = 2**size_log2
        for a in (1, 8, 16, 40, 100, 140):
            k = a + model_nr.CRC_LEN
            if k > size:
                continue
            e = size
            n_log2 = ck.params(a, e)[1]
            if n_log2 != size_log2:
                continue
            _, info = generate_5g_ranking(k, size)
            model = ck.frozen(a, e)
            ck.check(model is not None and list(np.flatnonzero(~model)) == list(info),
                     f"information set a={a} n={size} against generate_5g_ranking")
    # input bit interleaver
    for a in range(1, A_MAX + 1):
        k = a + model_nr.CRC_LEN
        code = ck.code(a, max(k, 1000))
        ck.check(list(code.interleave[:k]) == list(polar_precode_interleave(k)),
                 f"interleaver k={k}")
    # sub-block interleaver
    for size_log2 in range(5, 10):
        size = 2**size_log2
        a = 1 if size <= 256 else 40
        e = size
        while e < E_MAX and ck.params(a, e)[1] != size_log2:
            e += 1
        code = ck.code(a, e)
        ck.check(code.n == size, f"no code of n={size} found for the sub-block check")
        ck.check(list(code.subblock[:size]) == list(model_nr.subblock_pattern(size)),
                 f"sub-block pattern n={size}")
    print("tables: reliability sequence, input interleaver and sub-block pattern checked")


def check_construction(ck, rng, count):
    pairs = edge_pairs()
    for _ in range(count):
        a = int(rng.integers(1, A_MAX + 1))
        k = a + model_nr.CRC_LEN
        pairs.append((a, int(rng.integers(k, (E_MAX if rng.integers(4) == 0 else 1200) + 1))))
    modes = [0, 0, 0]
    for a, e in pairs:
        k = a + model_nr.CRC_LEN
        n_log2, mode = model_nr.mother_code(k, e)
        result, model_n, model_mode = ck.params(a, e)
        ck.check(result == 0 and model_n == n_log2 and model_mode == mode,
                 f"code parameters a={a} e={e}: model ({model_n}, {model_mode}) "
                 f"test side ({n_log2}, {mode})")
        frozen = ck.frozen(a, e)
        ck.check(frozen is not None and np.array_equal(frozen, model_nr.frozen_set(k, e)),
                 f"frozen set a={a} e={e} mode={mode}")
        modes[mode] += 1
    for a, e in ((0, 100), (141, 1000), (40, 63), (40, 8193)):
        ck.check(ck.params(a, e)[0] == -1, f"invalid a={a} e={e} accepted")
    print(f"construction: {len(pairs)} codes ({modes[0]} repetition, {modes[1]} "
          f"puncturing, {modes[2]} shortening) against the test-side TS 38.212 rules")


def check_crc_and_encoder(ck, rng, count):
    lib = ck.lib
    for _ in range(count):
        a = int(rng.integers(1, A_MAX + 1))
        rnti = int(rng.integers(0, 65536))
        payload = rng.integers(0, 2, a)
        c = (ctypes.c_uint8 * K_MAX)()
        lib.gal_crc_attach((ctypes.c_uint8 * A_MAX)(*payload), a, ctypes.c_uint32(rnti), c)
        ck.check(list(c[: a + 24]) == list(model_nr.crc_attach(payload, rnti)),
                 f"crc a={a} rnti={rnti:#x}")
    modes = [0, 0, 0]
    for trial in range(count):
        mode = trial % 3
        a = int(rng.integers(1, A_MAX + 1))
        e = draw_e(rng, a + 24, mode)
        if e is None:
            continue
        rnti = int(rng.integers(0, 65536))
        payload = rng.integers(0, 2, a)
        expect = model_nr.encode(payload, rnti, e)
        if mode == model_nr.REPETITION:
            ck.check(np.array_equal(expect, model_nr.encode_repetition_py3gpp(payload, rnti, e)),
                     f"test-side encoder against nrPolarEncode a={a} e={e}")
        code = ck.code(a, e)
        coded = (ctypes.c_uint8 * E_MAX)()
        lib.gal_encode(ctypes.byref(code), (ctypes.c_uint8 * A_MAX)(*payload),
                       ctypes.c_uint32(rnti), coded)
        ck.check(list(coded[:e]) == list(expect), f"encoder a={a} e={e} mode={mode}")
        modes[mode] += 1
    print(f"crc: {count} payloads against nrCRCEncode; encoder: {sum(modes)} frames "
          f"({modes[0]} repetition, also against nrPolarEncode and nrRateMatchPolar)")


def check_rate_recovery(ck, rng, count):
    lib = ck.lib
    for trial in range(count):
        mode = trial % 3
        a = int(rng.integers(1, A_MAX + 1))
        e = draw_e(rng, a + 24, mode)
        if e is None:
            continue
        if mode == model_nr.REPETITION and trial % 2:
            llr = rng.choice([-32, -31, 31], e)  # drive the saturation
        else:
            llr = rng.integers(-32, 32, e)
        code = ck.code(a, e)
        root = (ctypes.c_int16 * N_MAX)()
        lib.gal_rate_recover(ctypes.byref(code), (ctypes.c_int8 * E_MAX)(*llr), root)
        expect = model_nr.rate_recover(llr, a + 24, e)
        ck.check(list(root[: code.n]) == list(expect), f"rate recovery a={a} e={e} mode={mode}")
    print(f"rate recovery: {count} frames against the test-side recovery")


def pack_llr(rng, llr):
    """6-bit two's complement in the low bits, random upper bits."""
    values = [(int(v) & 0x3F) | (int(rng.integers(0, 4)) << 6) for v in llr]
    return bytes(values) + bytes(E_MAX - len(values))


def check_clean_frames(ck, rng, count, case_file):
    modes = [0, 0, 0]
    written = False
    for frame in range(count):
        mode = frame % 3
        a = int(rng.integers(1, A_MAX + 1))
        e = draw_e(rng, a + 24, mode)
        if e is None:
            continue
        list_size = (1, 2, 4, 8)[frame % 4]
        class_mask = (CLASS_MASK_BASIC, CLASS_MASK_FULL)[(frame // 4) % 2]
        rntis = [int(r) for r in rng.integers(0, 65536, int(rng.integers(1, 5)))]
        sent = int(rng.integers(0, len(rntis)))
        expect_index = rntis.index(rntis[sent])
        payload = rng.integers(0, 2, a)
        coded = model_nr.encode(payload, rntis[sent], e)
        magnitude = rng.integers(1, 32, e)
        llr = np.where(coded == 1, -magnitude, magnitude)
        status, index, metric, bits, steps, nodes = ck.decode(
            a, e, list_size, rntis, class_mask, pack_llr(rng, llr))
        ck.check(status == 1 and bits[:a] == list(payload) and not any(bits[a:])
                 and index == expect_index and metric == 0,
                 f"clean frame {frame} a={a} e={e} mode={mode} list={list_size} "
                 f"mask={class_mask:#x}: status {status} rnti {index} metric {metric}")
        modes[mode] += 1
        if case_file and not written and a > 32:
            with open(case_file, "w") as out:
                out.write(f"{a} {e} {list_size} {len(rntis)} ")
                out.write(" ".join(str(r) for r in rntis + [0] * (4 - len(rntis))))
                out.write(f" {class_mask} {expect_index} {steps} {nodes}\n")
                out.write("".join(str(b) for b in payload) + "\n")
                out.write(" ".join(str(int(v) & 0x3F) for v in llr) + "\n")
            written = True
    print(f"clean frames: {sum(modes)} encoded on the test side ({modes[0]} repetition, "
          f"{modes[1]} puncturing, {modes[2]} shortening), L = 1, 2, 4, 8, both class masks")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=600)
    parser.add_argument("--case-file")
    args = parser.parse_args()

    ck = Checker(args.lib)
    rng = np.random.default_rng(args.seed)
    check_tables(ck)
    check_construction(ck, rng, args.count)
    check_crc_and_encoder(ck, rng, args.count)
    check_rate_recovery(ck, rng, args.count)
    check_clean_frames(ck, rng, args.count, args.case_file)
    print(f"model_check: {ck.checks} checks, {ck.failures} failures")
    return 1 if ck.failures else 0


if __name__ == "__main__":
    sys.exit(main())
