#!/usr/bin/env python3
"""Writes UCI_DECODE cases for the top-level testbench of the build basestation.

Line: name a e_uci list_log2 seg_count status hit snr desc payload llr

status is the completion status in the build basestation (0 STATUS_OK, 1
STATUS_BAD_DESC). The handset build completes every line with
STATUS_BAD_DESC. hit is 1 when the result record must carry the payload
exactly, 0 when no result may be written, and -1 when the C model's verdict
decides. snr is Es/N0 in hundredths of a dB for a noisy frame, "-" otherwise.
desc is the 64-byte descriptor with byte j in bits 8j+7:8j. Its src_addr and
dst_addr hold offsets that the testbench adds to buffer bases aligned to 256
bytes, so upper address bits survive the addition. payload is a_0 ... a_A-1,
bit i of the field being a_i, over 2,048 bits: the payload to be returned, or
the one sent for a noisy frame. llr is the E_UCI bytes of the LLR buffer, byte
i in bits 8i+7:8i, with junk in bits 7:6, or "-" for a malformed descriptor,
whose buffer the testbench fills with poison.

The codewords come from dv/py/enc_ref.py. "check" reads case files back and
checks them without decoding (see check_case).
"""

import argparse
import math
import sys

import numpy as np

import enc_ref
import nr_polar

OP_UCI_DECODE = 4
PAYLOAD_BITS = 2048
LLR_MIN = -32
LLR_MAX = 31
LSB_PER_SIGMA = 6.0
E_SEG_MAX = 8192

# descriptor byte offsets
OPCODE = 0
LIST_LOG2 = 1
RNTI_COUNT = 2
TAG = 4
SRC_ADDR = 8
DST_ADDR = 16
CAND_ADDR = 24
E_LEN = 32
A_LEN = 34
SIZE1 = 36
CCE_COUNT = 38
CAND_COUNT = 40
THRESHOLD = 44
RNTI = 48
RESERVED = [3, 42, 43] + list(range(56, 64))

# one field of a good descriptor made bad: (name, byte offset, width in bytes, value)
MALFORMED_FIELDS = [
    ("list_log2_4", LIST_LOG2, 1, 4),
    ("rnti_count_1", RNTI_COUNT, 1, 1),
    ("src_bit40", SRC_ADDR, 8, 1 << 40),
    ("dst_bit63", DST_ADDR, 8, 1 << 63),
    ("dst_unaligned", DST_ADDR, 8, 8),
    ("cand_addr", CAND_ADDR, 8, 0x100),
    ("size1", SIZE1, 2, 40),
    ("cce_count", CCE_COUNT, 2, 1),
    ("cand_count", CAND_COUNT, 2, 1),
    ("threshold", THRESHOLD, 4, 0x55005600),
    ("rnti0", RNTI, 2, 0x1234),
    ("rnti3", RNTI + 6, 2, 1),
    ("reserved_3", 3, 1, 1),
    ("reserved_42", 42, 1, 0x80),
    ("reserved_63", 63, 1, 1),
]

# (name, a, e_uci) that break the length rules alone
MALFORMED_LENGTHS = [
    ("a_0", 0, 100), ("a_11", 11, 100), ("a_1707", 1707, 16385),
    ("dr19_a12_e20", 12, 20), ("dr19_a19_e27", 19, 27), ("a12_e18", 12, 18),
    ("k_over_e", 200, 210), ("k_over_e_two", 1706, 1727), ("e_over", 100, 8193),
    ("e_over_two", 1706, 16386), ("e_0", 100, 0), ("e_max", 100, 65535),
]


def to_hex(bits, width):
    value = 0
    for index, bit in enumerate(bits):
        if bit:
            value |= 1 << index
    return "%0*x" % (width // 4, value)


def bytes_hex(data):
    return "".join("%02x" % int(b) for b in reversed(list(data)))


def hex_bytes(text, count):
    value = int(text, 16)
    return [(value >> (8 * i)) & 0xFF for i in range(count)]


def put(desc, offset, width, value):
    for i in range(width):
        desc[offset + i] = (value >> (8 * i)) & 0xFF


def get(desc, offset, width):
    return sum(desc[offset + i] << (8 * i) for i in range(width))


def descriptor(rng, a, e_uci, list_log2, src_offset, dst_offset=0):
    desc = [0] * 64
    put(desc, OPCODE, 1, OP_UCI_DECODE)
    put(desc, LIST_LOG2, 1, list_log2)
    put(desc, TAG, 4, int(rng.integers(0, 1 << 32)))
    put(desc, SRC_ADDR, 8, src_offset)
    put(desc, DST_ADDR, 8, dst_offset)
    put(desc, E_LEN, 2, e_uci)
    put(desc, A_LEN, 2, a)
    return desc


def quantize(values):
    return np.clip(np.floor(values + 0.5), -LLR_MAX, LLR_MAX).astype(int)


def with_junk(rng, llr):
    return [(int(v) & 0x3F) | (int(rng.integers(0, 4)) << 6) for v in llr]


def clean_llr(rng, code_bits, magnitude):
    return np.where(np.asarray(code_bits) == 1, -magnitude, magnitude).astype(int)


def awgn_llr(rng, code_bits, snr_centi_db):
    sigma = math.sqrt(1.0 / (2.0 * 10.0 ** (snr_centi_db / 1000.0)))
    symbol = np.where(np.asarray(code_bits) == 1, -1.0, 1.0)
    received = symbol + sigma * rng.standard_normal(len(symbol))
    return quantize(received / sigma * LSB_PER_SIGMA)


def channel_order(e):
    """received index of each rate-matched index k of a segment of e LLRs"""
    received = enc_ref.channel_interleave(np.arange(e))
    order = np.zeros(e, dtype=int)
    order[received] = np.arange(e)
    return order


def saturating_turn(rng, code_bits, code):
    """LLRs whose repetition sums come out right only when every addition saturates
    in ascending rate-matched order. Each root position takes 17 wrong copies and then
    15 right ones, so an unsaturated or reordered sum has the wrong sign."""
    e, size = code["e"], 1 << code["n"]
    llr = np.zeros(len(code_bits), dtype=int)
    for segment in range(code["count"]):
        base = segment * e
        order = channel_order(e)
        for k in range(e):
            bit = code_bits[base + order[k]]
            right, wrong = (-32, 31) if bit else (31, -32)
            llr[base + order[k]] = wrong if k // size < 17 else right
    return llr


def line(name, a, e_uci, list_log2, count, status, hit, snr, desc, payload, llr):
    snr_text = "-" if snr is None else "%d" % snr
    llr_text = "-" if llr is None else bytes_hex(llr)
    return "%s %d %d %d %d %d %d %s %s %s %s" % (
        name, a, e_uci, list_log2, count, status, hit, snr_text, bytes_hex(desc),
        to_hex(payload, PAYLOAD_BITS), llr_text)


def good_case(rng, name, a, e_uci, kind="clean", list_log2=None, src_offset=None, snr=None):
    code = enc_ref.plan(a, e_uci)
    if code is None:
        raise ValueError("no valid code for A=%d E_UCI=%d" % (a, e_uci))
    if list_log2 is None:
        list_log2 = int(rng.integers(0, 4))
    if src_offset is None:
        src_offset = int(rng.integers(0, 256))
    payload = rng.integers(0, 2, a)
    sent = payload
    if kind == "filler_one":
        sent = np.concatenate([[1], payload])
        bits = np.concatenate([enc_ref.encode_segment(sent[:code["seg_len"]], code)[0],
                               enc_ref.encode(payload, e_uci)[0][code["e"]:]])
    else:
        bits = enc_ref.encode(payload, e_uci)[0]
    hit = 1
    if kind == "clean":
        llr = clean_llr(rng, bits, int(rng.choice([1, 4, 10, 31])))
    elif kind == "sat":
        llr = clean_llr(rng, bits, 31) - bits  # +31 and -32
    elif kind == "turn":
        llr = saturating_turn(rng, bits, code)
    elif kind == "filler_one":
        llr = clean_llr(rng, bits, 10)
        hit = 0
    elif kind in ("invert0", "invert1"):
        # every LLR of one segment inverted: in repetition mode that is the codeword with its
        # last u bit, the last CRC bit, flipped, as the last row of the polar matrix is all ones
        llr = clean_llr(rng, bits, 10)
        segment = int(kind[-1])
        llr[segment * code["e"]:(segment + 1) * code["e"]] *= -1
        hit = 0
    elif kind == "zero":
        llr = np.zeros(e_uci, dtype=int)
        hit = -1
    elif kind == "awgn":
        llr = awgn_llr(rng, bits, snr)
        hit = -1
    else:
        raise ValueError(kind)
    llr = np.asarray(llr, dtype=int)
    if e_uci > code["count"] * code["e"]:
        llr[-1] = int(rng.integers(LLR_MIN, LLR_MAX + 1))
    desc = descriptor(rng, a, e_uci, list_log2, src_offset, 16 * int(rng.integers(0, 16)))
    return line(name, a, e_uci, list_log2, code["count"], 0, hit, snr, desc, payload,
                with_junk(rng, llr))


def bad_case(rng, name, a, e_uci, field=None):
    desc = descriptor(rng, a, e_uci, int(rng.integers(0, 4)), int(rng.integers(0, 256)))
    if field is not None:
        _, offset, width, value = field
        put(desc, offset, width, get(desc, offset, width) | value)
    count = enc_ref.segments_of(a, e_uci) if 12 <= a <= 1706 else 0
    payload = np.zeros(max(a, 0), dtype=int)
    return line(name, a, e_uci, get(desc, LIST_LOG2, 1), count, 1, 0, None, desc, payload,
                None)


def grid_pairs(rng, count):
    """(A, E_UCI) over every N, mode, segment count and parity-check code, then at random"""
    fixed = [
        (12, 21), (12, 24), (13, 40), (19, 100), (14, 200), (19, 220), (16, 240), (12, 1000),
        (20, 32), (21, 32), (30, 50), (40, 100), (60, 130), (100, 150), (100, 240),
        (150, 520), (137, 700), (300, 600), (200, 1024), (201, 1024), (359, 2000),
        (359, 8192), (360, 1087), (360, 2000), (360, 1088), (361, 1089), (500, 2000), (501, 1300),
        (1012, 1087), (1012, 8192), (1013, 4000), (1013, 4011), (1200, 2500),
        (1705, 16384), (1706, 16385), (1706, 1728),
    ]
    pairs = list(fixed)
    for a, e_uci in enc_ref.grid(rng, max(count - len(fixed), 0)):
        pairs.append((a, e_uci))
    return pairs[:max(count, len(fixed))]


def grid_cases(args):
    rng = np.random.default_rng(args.seed)
    lines = []
    for index, (a, e_uci) in enumerate(grid_pairs(rng, args.count)):
        lines.append(good_case(rng, "grid_%d" % index, a, e_uci, list_log2=index % 4))
    return lines


def awgn_cases(args):
    """each frame draws from a stream of its own, so a shorter run is a prefix of a longer one"""
    lines = []
    for index in range(args.count):
        rng = np.random.default_rng([args.seed, index])
        a, e_uci = enc_ref.grid(rng, 1)[0]
        code = enc_ref.plan(a, e_uci)
        rate_db = 10.0 * math.log10(code["k"] / code["e"])
        snr = int(round(100 * (rate_db + rng.uniform(args.ebn0_min, args.ebn0_max))))
        lines.append(good_case(rng, "awgn_%d" % index, a, e_uci, "awgn", list_log2=index % 4,
                               snr=snr))
    return lines


def directed_cases(args):
    rng = np.random.default_rng(args.seed)
    good = [
        ("dr16_odd_one_seg", 201, 1024, "clean", 3, 0),
        ("dr16_even_one_seg", 200, 1024, "clean", 3, 0),
        ("dr16_odd_two_seg", 1013, 4011, "clean", 3, 0),
        ("dr16_even_two_seg", 1014, 4000, "clean", 3, 0),
        ("dr16_odd_two_seg_small", 361, 1089, "clean", 2, 9),
        ("dr18_er1024_one", 200, 1024, "clean", 3, 0),
        ("dr18_er4096_one", 300, 4096, "clean", 3, 0),
        ("dr18_er8192_one", 300, 8192, "clean", 3, 0),
        ("dr18_er1024_two", 400, 2048, "clean", 3, 0),
        ("dr18_er4096_two", 1013, 8192, "clean", 3, 0),
        ("dr18_er8192_two", 1706, 16384, "clean", 3, 0),
        ("dr19_a12_e21", 12, 21, "clean", 3, 0),
        ("dr19_a19_e28", 19, 28, "clean", 3, 0),
        ("dr20_rep32_sat", 12, 8192, "sat", 3, 0),
        ("dr20_rep32_turn", 12, 8192, "turn", 3, 0),
        ("rep32_turn_l1", 12, 8192, "turn", 0, 5),
        ("largest_a_e", 1706, 16385, "clean", 3, 255),
        ("k_equals_er", 200, 211, "clean", 3, 0),
        ("k_equals_er_two", 1706, 1728, "clean", 3, 0),
        ("k_pc_equals_er", 19, 28, "clean", 1, 0),
        ("seg1_mid_beat", 1013, 4011, "clean", 3, 7),
        ("seg1_mid_beat_odd_e", 1200, 2421, "clean", 2, 13),
        ("root_spc", 20, 32, "clean", 3, 0),
        ("root_rate1", 21, 32, "clean", 2, 0),
        ("zero_llr", 200, 1024, "zero", 3, 0),
        ("zero_llr_pc", 16, 240, "zero", 3, 0),
        ("zero_llr_two", 1013, 4000, "zero", 3, 0),
        ("l1_n1024", 400, 1024, "clean", 0, 0),
        ("l1_pc_wm", 16, 240, "clean", 0, 0),
        ("l1_two_seg", 1706, 16385, "clean", 0, 3),
        ("decode_time_n1024", 200, 1024, "clean", 3, 0),
        ("pc_wm_rep", 12, 8192, "clean", 3, 0),
        ("pc_wm_punct", 16, 240, "clean", 3, 0),
        ("pc_short", 12, 24, "clean", 3, 0),
        ("filler_one", 1013, 4011, "filler_one", 3, 0),
        ("seg0_fails", 1013, 4000, "invert0", 3, 0),
        ("seg1_fails", 1706, 16385, "invert1", 3, 0),
        ("one_seg_fails", 200, 1024, "invert0", 2, 0),
    ]
    lines = []
    for name, a, e_uci, kind, list_log2, src_offset in good:
        lines.append(good_case(rng, name, a, e_uci, kind, list_log2, src_offset))
    for name, a, e_uci in MALFORMED_LENGTHS:
        lines.append(bad_case(rng, "bad_" + name, a, e_uci))
    for field in MALFORMED_FIELDS:
        lines.append(bad_case(rng, "bad_" + field[0], 200, 1024, field))
    return lines


def interface_valid(desc):
    """The validity rules of the Interface chapter for a UCI_DECODE descriptor,
    written from the chapter alone, with the low address bits taken as the offsets"""
    if get(desc, OPCODE, 1) != OP_UCI_DECODE or get(desc, LIST_LOG2, 1) > 3:
        return False
    if any(desc[i] for i in RESERVED):
        return False
    if get(desc, RNTI_COUNT, 1) or get(desc, CAND_ADDR, 8) or get(desc, SIZE1, 2):
        return False
    if get(desc, CCE_COUNT, 2) or get(desc, CAND_COUNT, 2) or get(desc, THRESHOLD, 4):
        return False
    if get(desc, RNTI, 8):
        return False
    if get(desc, SRC_ADDR, 8) >> 40 or get(desc, DST_ADDR, 8) >> 40:
        return False
    if get(desc, DST_ADDR, 8) & 15:
        return False
    a = get(desc, A_LEN, 2)
    e = get(desc, E_LEN, 2)
    if not 12 <= a <= 1706:
        return False
    crc_len = 6 if a <= 19 else 11
    pc_count = 3 if a <= 19 else 0
    two = a >= 1013 or (a >= 360 and e >= 1088)
    k = ((a + 1) >> 1 if two else a) + crc_len
    e_r = e >> 1 if two else e
    return not (k + pc_count > e_r or e_r > E_SEG_MAX)


def hard_bits(llr):
    signed = [(v & 0x3F) - 64 if v & 0x20 else v & 0x3F for v in llr]
    return np.asarray(signed, dtype=int)


def saturated_roots(values, code):
    """root sums of one segment in repetition mode, added in ascending rate-matched order"""
    size = 1 << code["n"]
    rate_matched = values[channel_order(code["e"])]
    roots = np.zeros(size, dtype=int)
    plain = np.zeros(size, dtype=int)
    for k, value in enumerate(rate_matched):
        roots[k % size] = min(max(roots[k % size] + value, -127), 127)
        plain[k % size] += value
    return roots, plain, rate_matched


def check_case(text, stats):
    """Checks one line without decoding it. Every line must parse and meet the
    validity rule exactly as its status says. A good line's expected payload must
    re-encode, through dv/py/enc_ref.py and again through dv/py/nr_polar.py, to the
    codeword whose hard decisions its clean LLRs carry. A noisy line must carry that
    codeword under a count of sign errors that its SNR allows."""
    fields = text.split()
    if len(fields) != 11:
        raise AssertionError("unparsed line: %s" % text[:60])
    name = fields[0]
    a, e_uci, list_log2, count, status, hit = (int(x) for x in fields[1:7])
    desc = hex_bytes(fields[8], 64)
    payload_bits = int(fields[9], 16)
    valid = interface_valid(desc)
    if valid != (status == 0):
        raise AssertionError("%s: status %d against the validity rule" % (name, status))
    if get(desc, A_LEN, 2) != a or get(desc, E_LEN, 2) != e_uci:
        raise AssertionError("%s: descriptor lengths differ from the line" % name)
    if get(desc, LIST_LOG2, 1) != list_log2:
        raise AssertionError("%s: list_log2 differs from the line" % name)
    if not valid:
        if fields[10] != "-" or hit != 0:
            raise AssertionError("%s: malformed line with LLRs or a result" % name)
        stats["bad"] += 1
        return
    code = enc_ref.plan(a, e_uci)
    if code is None or code["count"] != count:
        raise AssertionError("%s: valid by the rule but no code in enc_ref" % name)
    if payload_bits >> a:
        raise AssertionError("%s: payload bits at or above A" % name)
    if len(fields[10]) != 2 * e_uci:
        raise AssertionError("%s: %d LLR bytes for E_UCI %d" % (name, len(fields[10]) // 2, e_uci))
    payload = np.array([(payload_bits >> i) & 1 for i in range(a)], dtype=int)
    llr = hard_bits(hex_bytes(fields[10], e_uci))
    codeword = enc_ref.encode(payload, e_uci)[0]
    if not np.array_equal(codeword, nr_polar.uci_encode(payload, e_uci)):
        raise AssertionError("%s: enc_ref and nr_polar disagree" % name)
    used = code["count"] * code["e"]
    llr, codeword = llr[:used], codeword[:used]
    sign = (llr < 0).astype(int)
    if name.endswith("filler_one"):
        if hit != 0 or count != 2 or a % 2 == 0:
            raise AssertionError("%s: a filler case needs two segments, odd A and no result"
                                 % name)
        if not np.array_equal(sign[code["e"]:], codeword[code["e"]:]) or not llr.all():
            raise AssertionError("%s: segment 1 does not carry the payload" % name)
        filler = np.concatenate([[1], payload[:code["seg_len"] - 1]])
        if not np.array_equal(sign[:code["e"]], enc_ref.encode_segment(filler, code)[0]):
            raise AssertionError("%s: segment 0 is not the code of a filler bit of 1" % name)
        if np.array_equal(sign[:code["e"]], codeword[:code["e"]]):
            raise AssertionError("%s: segment 0 is the payload's own codeword" % name)
        stats["filler"] += 1
    elif hit == 0:
        inverted = [segment for segment in range(count)
                    if np.array_equal(sign[segment * code["e"]:(segment + 1) * code["e"]],
                                      1 - codeword[segment * code["e"]:(segment + 1) * code["e"]])]
        if code["mode"] != enc_ref.REPETITION or len(inverted) != 1 or not llr.all():
            raise AssertionError("%s: no result expected, but no segment is inverted" % name)
        if count == 2 and not np.array_equal(sign[(1 - inverted[0]) * code["e"]:][:code["e"]],
                                             codeword[(1 - inverted[0]) * code["e"]:][:code["e"]]):
            raise AssertionError("%s: the other segment does not carry the payload" % name)
        stats["failing"] += 1
    elif fields[7] != "-":
        if hit != -1:
            raise AssertionError("%s: a noisy frame is decided by the model" % name)
        # a wrong sign needs the scaled noise past the symbol and half an LSB beyond it
        sigma = math.sqrt(1.0 / (2.0 * 10.0 ** (int(fields[7]) / 1000.0)))
        p = 0.5 * math.erfc((0.5 + LSB_PER_SIGMA / sigma) / (LSB_PER_SIGMA * math.sqrt(2.0)))
        errors = int(np.sum((llr != 0) & (sign != codeword)))
        expected = p * used
        if abs(errors - expected) > 6.0 * math.sqrt(expected * (1 - p)) + 3:
            raise AssertionError("%s: %d sign errors where the SNR gives %.1f"
                                 % (name, errors, expected))
        stats["awgn"] += 1
    elif not llr.any():
        if hit != -1:
            raise AssertionError("%s: an erased frame is decided by the model" % name)
        stats["zero"] += 1
    elif code["mode"] == enc_ref.REPETITION and not np.array_equal(sign, codeword):
        if hit != 1 or (code["e"] >> code["n"]) < 32:
            raise AssertionError("%s: flipped copies outside a 32-copy code" % name)
        for segment in range(count):
            part = slice(segment * code["e"], (segment + 1) * code["e"])
            roots, plain, rate_matched = saturated_roots(llr[part], code)
            bits = codeword[part][channel_order(code["e"])][: 1 << code["n"]]
            if not np.array_equal((roots < 0).astype(int), bits) or not roots.all():
                raise AssertionError("%s: saturated sums do not give the codeword" % name)
            if np.array_equal((plain < 0).astype(int), bits):
                raise AssertionError("%s: unsaturated sums give the codeword as well" % name)
        stats["turn"] += 1
    else:
        if hit != 1 or not llr.all() or not np.array_equal(sign, codeword):
            raise AssertionError("%s: clean LLRs do not carry the payload's codeword" % name)
        stats["clean"] += 1
        stats["n"].add(code["n"])
        stats["modes"].add((code["mode"], code["count"]))
        stats["pc"].add((code["pc_count"], code["pc_wm"]))
        stats["parity"].add((code["count"], a % 2))
        stats["list"].add(list_log2)
        if count == 2 and (code["e"] + get(desc, SRC_ADDR, 8)) % 16:
            stats["mid_beat"] += 1


def check_files(paths, require_grid):
    stats = {"bad": 0, "clean": 0, "awgn": 0, "zero": 0, "turn": 0, "filler": 0, "failing": 0,
             "mid_beat": 0, "n": set(), "modes": set(), "pc": set(), "parity": set(),
             "list": set()}
    names = set()
    for path in paths:
        with open(path) as handle:
            for text in handle:
                name = text.split(" ", 1)[0]
                if name in names:
                    raise AssertionError("%s: repeated case name" % name)
                names.add(name)
                check_case(text, stats)
    if require_grid:
        missing = []
        if stats["n"] != set(range(5, 11)):
            missing.append("N of 32 to 1,024 (got %s)" % sorted(1 << n for n in stats["n"]))
        if len(stats["modes"]) != 6:
            missing.append("every rate-matching mode in one and two segments (got %s)"
                           % sorted(stats["modes"]))
        if stats["pc"] != {(0, 0), (3, 0), (3, 1)}:
            missing.append("codes with and without parity-check bits and n_PC_wm")
        if stats["parity"] != {(1, 0), (1, 1), (2, 0), (2, 1)}:
            missing.append("odd and even A in one and two segments")
        if stats["list"] != {0, 1, 2, 3}:
            missing.append("every list size")
        if not all(stats[key] for key in ("mid_beat", "turn", "filler", "failing")):
            missing.append("a second segment mid-beat, a 32-copy turn, a filler bit of 1 and a "
                           "failing segment")
        if stats["bad"] < len(MALFORMED_FIELDS) + len(MALFORMED_LENGTHS):
            missing.append("every malformed case")
        if missing:
            raise AssertionError("not reached: " + "; ".join(missing))
    return stats


def rule_agrees(rng, count):
    """The Interface chapter's rule against enc_ref's construction, at random lengths"""
    for _ in range(count):
        a = int(rng.integers(8, 1711))
        style = rng.integers(0, 3)
        if style == 0:
            e_uci = int(rng.integers(0, 17000))
        elif style == 1:
            e_uci = int(rng.integers(0, 2100))
        else:
            # near the smallest E_UCI of one segment, of two, and of the largest E_r
            k = a + (6 if a <= 19 else 11) + (3 if a <= 19 else 0)
            edge = [k, 2 * ((a + 1) // 2 + 11), 8192, 16384, 1088][int(rng.integers(0, 5))]
            e_uci = max(edge + int(rng.integers(-3, 4)), 0)
        desc = descriptor(rng, a, e_uci, 0, 0)
        if interface_valid(desc) != (enc_ref.plan(a, e_uci) is not None):
            raise AssertionError("rule and construction differ at A=%d E_UCI=%d" % (a, e_uci))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["grid", "awgn", "directed", "check"])
    parser.add_argument("--count", type=int, default=60)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ebn0-min", type=float, default=0.0)
    parser.add_argument("--ebn0-max", type=float, default=5.0)
    parser.add_argument("--out", default="-")
    parser.add_argument("--require-grid", action="store_true")
    parser.add_argument("files", nargs="*")
    args = parser.parse_intermixed_args()

    if args.kind == "check":
        try:
            rule_agrees(np.random.default_rng(args.seed), 3000)
            stats = check_files(args.files, args.require_grid)
        except AssertionError as error:
            print("uci_cases check: %s" % error)
            return 1
        print("uci_cases check: %d clean, %d noisy, %d erased, %d saturating, %d filler, "
              "%d failing, %d malformed, N %s" % (
                  stats["clean"], stats["awgn"], stats["zero"], stats["turn"], stats["filler"],
                  stats["failing"], stats["bad"], sorted(1 << n for n in stats["n"])))
        return 0

    lines = {"grid": grid_cases, "awgn": awgn_cases, "directed": directed_cases}[args.kind](args)
    text = "\n".join(lines) + "\n"
    if args.out == "-":
        sys.stdout.write(text)
    else:
        with open(args.out, "w") as handle:
            handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
