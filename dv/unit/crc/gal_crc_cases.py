#!/usr/bin/env python3
"""Decode scenarios for the gal_crc testbench.

Each scenario plays the list engine's side of one decode: node
reliabilities, survivor maps, node bits with their information masks, and
the end. The expected fail flags, RNTI masks, stop level and verdict are
computed here from the CRC of py3gpp (nrCRCEncode, through
nr_polar.dci_crc) and the input interleaver of py3gpp
(helper.polar_precode_interleave). The abandonment rule is computed here
from its definition in the decoder chapter.

Usage: gal_crc_cases.py <test> <seed> <output file>
       [<list max> <log2 of N max> [<node max>]]

A smaller build of the package is given by its list size, N and node size. The
scenarios are drawn from the same random stream as for the full build, with A
scaled into the build's range (K at most N), the list size and nodes no larger
than the build's, and N set to the build's. A decode that the build still
cannot hold (a fixed N or node above the build's, or more positions than its
N) is left out and counted in the first line of the file.
"""

import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))

from nr_polar import dci_crc  # noqa: E402
from py3gpp.helper import polar_precode_interleave  # noqa: E402

LIST_MAX = 8
CAND_PER_PATH = 4
PM_MAX = 4095
ACC_MAX = (1 << 20) - 1
NODE_MAX = 32
DCI_A_MAX = 140
DCI_CRC_W = 24
RNTI_MAX = 4
REL_MAX = (1 << 16) - 1
FRAC_BITS = 16

# the build the decodes are drawn for, full size unless main() is given a smaller one
build = {"list_log2": 3, "log_n": 9, "node": NODE_MAX, "a": DCI_A_MAX}


def set_build(list_max, log_n, node):
    build["list_log2"] = list_max.bit_length() - 1
    build["log_n"] = log_n
    build["node"] = node
    build["a"] = min(DCI_A_MAX, (1 << log_n) - DCI_CRC_W)


def build_a(a):
    """A drawn for the full build, scaled into the build's range."""
    return 1 + (a - 1) * (build["a"] - 1) // (DCI_A_MAX - 1)


class Decode:
    """One decode: the job, its true frame and the state of every path slot."""

    def __init__(self, rng, a, list_log2, rntis, rnti_tx, buffer, tag, threshold=0, n_log2=None):
        self.rng = rng
        self.a = a
        self.k = a + 24
        self.list_size = 1 << list_log2
        self.list_log2 = list_log2
        self.rntis = rntis
        self.buffer = buffer
        self.tag = tag
        self.pi = [int(v) for v in polar_precode_interleave(self.k)]
        self.payload = [rng.randrange(2) for _ in range(a)]
        c = dci_crc(np.array(self.payload, dtype=int), rnti_tx)
        self.truth = [int(c[self.pi[k]]) for k in range(self.k)]
        self.valid = [s == 0 for s in range(LIST_MAX)]
        self.metric = [0] * LIST_MAX
        self.bits = [[] for _ in range(LIST_MAX)]
        self.acc = 0
        self.lines = []
        self.crc_cache = {}
        self.threshold = threshold
        self.n_log2 = build["log_n"] if n_log2 is None else n_log2
        self.rel = [0] * LIST_MAX
        self.rel_node = None
        self.positions = 0
        self.abandons = 0

    def emit(self, line):
        self.lines.append(line)

    def header(self):
        rnti_words = self.rntis + [0] * (RNTI_MAX - len(self.rntis))
        self.emit("case %d %d %d %d %s %d %d %d %d" % (
            self.a, self.k, self.list_log2, len(self.rntis),
            " ".join("%d" % r for r in rnti_words), self.buffer, self.tag, self.threshold,
            self.n_log2))
        self.emit("pi " + " ".join("%d" % p for p in self.pi))
        self.emit("start")

    # node reliabilities, taken by each slot at the node's first survivor map

    def node_rel(self, size, rel_max):
        self.positions += size
        self.rel_node = [self.rng.randint(0, rel_max) for _ in range(LIST_MAX)]
        self.emit("rel %d %s" % (self.positions, " ".join("%d" % r for r in self.rel_node)))

    # survivor maps

    def map(self, count=None, metric_max=PM_MAX, min_metric=None):
        rng = self.rng
        cands = [CAND_PER_PATH * s + j for s in range(LIST_MAX) if self.valid[s]
                 for j in range(CAND_PER_PATH)]
        if count is None:
            count = rng.randint(1, min(self.list_size, len(cands)))
        chosen = sorted(rng.sample(cands, count))
        metrics = [rng.randint(0, metric_max) for _ in chosen]
        if rng.randrange(4) == 0:
            metrics = [0] * len(chosen)
        if min_metric is None:
            min_metric = rng.randint(0, PM_MAX) if rng.randrange(3) else 0
        new_bits = []
        new_rel = []
        valid = 0
        sources = [0] * LIST_MAX
        new_metrics = [0] * LIST_MAX
        for i, c in enumerate(chosen):
            valid |= 1 << i
            sources[i] = c
            new_metrics[i] = metrics[i]
            new_bits.append(list(self.bits[c // CAND_PER_PATH]))
            parent = c // CAND_PER_PATH
            extra = self.rel_node[parent] if self.rel_node is not None else 0
            new_rel.append((self.rel[parent] + extra) & REL_MAX)
        for i in range(LIST_MAX):
            self.valid[i] = i < len(chosen)
            self.metric[i] = new_metrics[i]
            self.bits[i] = new_bits[i] if i < len(chosen) else []
            self.rel[i] = new_rel[i] if i < len(chosen) else 0
        self.rel_node = None
        self.acc = min(ACC_MAX, self.acc + min_metric)
        self.emit("map %02x %s %s %d" % (
            valid, " ".join("%d" % s for s in sources),
            " ".join("%d" % m for m in new_metrics), min_metric))

    def map_fixed(self, sources, metrics, min_metric):
        """A survivor map with chosen candidates, in ascending candidate order."""
        valid = 0
        padded = [0] * LIST_MAX
        new_metrics = [0] * LIST_MAX
        parents = [c // CAND_PER_PATH for c in sources]
        new_bits = [list(self.bits[p]) for p in parents]
        new_rel = [(self.rel[p] + (self.rel_node[p] if self.rel_node else 0)) & REL_MAX
                   for p in parents]
        for i, c in enumerate(sources):
            valid |= 1 << i
            padded[i] = c
            new_metrics[i] = metrics[i]
        for i in range(LIST_MAX):
            self.valid[i] = i < len(sources)
            self.metric[i] = new_metrics[i]
            self.bits[i] = new_bits[i] if i < len(sources) else []
            self.rel[i] = new_rel[i] if i < len(sources) else 0
        self.rel_node = None
        self.acc = min(ACC_MAX, self.acc + min_metric)
        self.emit("map %02x %s %s %d" % (
            valid, " ".join("%d" % c for c in padded),
            " ".join("%d" % m for m in new_metrics), min_metric))

    def node_rel_fixed(self, size, rels):
        self.positions += size
        self.rel_node = rels + [0] * (LIST_MAX - len(rels))
        self.emit("rel %d %s" % (self.positions, " ".join("%d" % r for r in self.rel_node)))

    # node bits

    def node(self, count, size=None, flips=None):
        """Decide the next count information bits. flips[s] lists local bits to invert."""
        rng = self.rng
        if size is None:
            size = max(count, 1)
            size = 1 << (size - 1).bit_length()
        size = min(size, NODE_MAX)
        positions = sorted(rng.sample(range(size), count))
        mask = 0
        for p in positions:
            mask |= 1 << p
        first = len(self.bits[0]) if self.valid[0] else self.decided()
        words = []
        for s in range(LIST_MAX):
            word = 0
            for p in range(NODE_MAX):
                if not (mask >> p) & 1:
                    word |= rng.randrange(2) << p
            if self.valid[s]:
                local = [self.truth[first + i] for i in range(count)]
                for i in (flips or {}).get(s, []):
                    local[i] ^= 1
                for i, p in enumerate(positions):
                    word |= local[i] << p
                self.bits[s].extend(local)
            words.append(word)
        self.emit("bits %d %08x %s" % (size, mask, " ".join("%08x" % w for w in words)))
        self.expect_flags()

    def decided(self):
        for s in range(LIST_MAX):
            if self.valid[s]:
                return len(self.bits[s])
        return 0

    def crc_of(self, payload, rnti):
        key = (tuple(payload), rnti)
        if key not in self.crc_cache:
            self.crc_cache[key] = [int(v) for v in dci_crc(np.array(payload, dtype=int), rnti)[self.a:]]
        return self.crc_cache[key]

    def slot_state(self, s):
        """RNTI mask and fail flag of a slot from its decided bits."""
        bits = self.bits[s]
        payload = [0] * self.a
        for k, b in enumerate(bits):
            if self.pi[k] < self.a:
                payload[self.pi[k]] = b
        mask = (1 << len(self.rntis)) - 1
        fail = False
        plain = self.crc_of(payload, 0)
        for k, b in enumerate(bits):
            m = self.pi[k] - self.a
            if 0 <= m < 8 and b != plain[m]:
                fail = True
        for r, rnti in enumerate(self.rntis):
            crc = self.crc_of(payload, rnti)
            for k, b in enumerate(bits):
                m = self.pi[k] - self.a
                if m >= 8 and b != crc[m]:
                    mask &= ~(1 << r)
        if mask == 0:
            fail = True
        return mask, fail, payload

    def all_flagged(self):
        return all(self.slot_state(s)[1] for s in range(LIST_MAX) if self.valid[s])

    def best_unflagged(self):
        best = None
        for s in range(LIST_MAX):
            if self.valid[s] and not self.slot_state(s)[1]:
                if best is None or self.metric[s] < self.metric[best]:
                    best = s
        return best

    def abandoned(self):
        """The rule after a node: metric * D * 2^16 > threshold * R * N for the best unflagged path."""
        if not self.threshold:
            return False
        best = self.best_unflagged()
        if best is None:
            return False
        metric = self.metric[best] + self.acc
        return (metric * self.positions << FRAC_BITS) > (self.threshold * self.rel[best] << self.n_log2)

    def stopped(self):
        return self.all_flagged() or self.abandoned()

    def expect_flags(self):
        valid = 0
        fail = 0
        masks = []
        for s in range(LIST_MAX):
            mask, flag = 0, False
            if self.valid[s]:
                valid |= 1 << s
                mask, flag, _ = self.slot_state(s)
                fail |= int(flag) << s
            masks.append(mask)
        stop = self.stopped()
        if stop and not self.all_flagged():
            self.abandons += 1
        self.emit("flags %02x %02x %s %d" % (valid, fail, " ".join("%x" % m for m in masks),
                                              int(stop)))

    # end and verdict

    def end(self, aborted=False):
        self.emit("end %d" % int(aborted))
        best = None
        if not aborted and not self.abandoned():
            for s in range(LIST_MAX):
                if not self.valid[s]:
                    continue
                mask, flag, payload = self.slot_state(s)
                if flag:
                    continue
                if best is None or self.metric[s] < self.metric[best[0]]:
                    best = (s, mask, payload)
        if best is None:
            self.emit("verdict %d %d 0 %d 0 0 0" % (self.buffer, self.tag, int(aborted)))
            return
        s, mask, payload = best
        rnti_index = (mask & -mask).bit_length() - 1
        word = 0
        for i, b in enumerate(payload):
            word |= b << i
        self.emit("verdict %d %d 1 0 %d %d %x" % (
            self.buffer, self.tag, rnti_index, min(ACC_MAX, self.acc + self.metric[s]), word))


def plan_nodes(rng, k, large=False):
    """Information counts per node, with frozen-only nodes in between."""
    counts = []
    left = k
    while left > 0:
        if rng.randrange(5) == 0:
            counts.append(0)
            continue
        top = NODE_MAX if large else rng.choice([1, 2, 4, 8, 16, 32])
        top = min(top, build["node"])
        n = rng.randint(1, min(top, left))
        counts.append(n)
        left -= n
    return counts


def random_rntis(rng, count):
    return [rng.randrange(1 << 16) for _ in range(count)]


def node_size(count):
    return min(build["node"], 1 << (max(count, 1) - 1).bit_length())


def run_decode(d, counts, flip_rate, steps_max=3, stop_early=True, flips_at=None, abort_at=None,
               rel_max=4064, metric_max=PM_MAX, min_max=None, flip_first=False):
    d.header()
    if abort_at == -1:
        d.emit("abort")
        d.end(aborted=True)
        return
    # reliability sums stay within 16 bits, as they do in any valid decode
    rel_max = min(rel_max, REL_MAX // max(1, len(counts)))
    for index, count in enumerate(counts):
        size = node_size(count)
        d.node_rel(size, rel_max)
        for _ in range(d.rng.randint(1, steps_max)):
            low = None if min_max is None else d.rng.randint(0, min_max)
            d.map(metric_max=metric_max, min_metric=low)
        if abort_at is not None and index == abort_at:
            d.emit("abort")
            d.end(aborted=True)
            return
        flips = {}
        base = d.decided()
        for s in range(LIST_MAX):
            local = []
            for i in range(count):
                if flips_at is not None:
                    if base + i in flips_at:
                        local.append(i)
                elif (s != 0 or flip_first) and d.rng.random() < flip_rate:
                    local.append(i)
            flips[s] = local
        d.node(count, size=size, flips=flips)
        if stop_early and d.stopped():
            break
    d.end()


def two_node_case(d, metrics, rels, flip_first):
    """Two slots whose metrics, reliabilities and fail flags are chosen.

    The first node is frozen and splits slot 0 into two slots with reliability
    100 each. The second holds all K bits, adds rels to the two slots, and
    flips a CRC bit on slot 0 when flip_first is set.
    """
    d.header()
    d.node_rel_fixed(32, [100])
    d.map_fixed([0, 1], [0, 0], 0)
    d.node(0, size=32)
    d.node_rel_fixed(32, rels)
    d.map_fixed([0, 4], metrics, 0)
    flips = {0: [d.pi.index(d.a)]} if flip_first else {}
    d.node(d.k, size=32, flips=flips)
    d.end()


def generate(test, seed):
    rng = random.Random(seed * 7919 + sum(map(ord, test)))
    out = []
    tag = 0

    def new(a, list_log2, rntis, rnti_tx):
        nonlocal tag
        d = Decode(rng, build_a(a), min(list_log2, build["list_log2"]), rntis, rnti_tx, tag & 1,
                   tag & 0xFF)
        tag += 1
        return d

    if test in ("clean", "reset"):
        for n in range(60):
            a = rng.choice([1, 2, 12, 40, 64, 100, 140, rng.randint(1, 140)])
            rntis = random_rntis(rng, rng.randint(1, 4))
            r = rng.randrange(len(rntis))
            d = new(a, rng.randrange(4), rntis, rntis[r])
            run_decode(d, plan_nodes(rng, d.k, large=(n % 3 == 0)), flip_rate=0.0)
            out += d.lines
    elif test in ("flips", "dense"):
        for n in range(120):
            a = rng.randint(1, 140)
            rntis = random_rntis(rng, rng.randint(1, 4))
            d = new(a, rng.randrange(4), rntis, rntis[rng.randrange(len(rntis))])
            run_decode(d, plan_nodes(rng, d.k), flip_rate=rng.choice([0.01, 0.05, 0.3]))
            out += d.lines
    elif test == "lineage":
        # slot 0 takes wrong bits too, so a winner that reads another slot's bits is caught
        for n in range(120):
            a = rng.randint(1, 140)
            rntis = random_rntis(rng, rng.randint(1, 4))
            d = new(a, 3, rntis, rntis[rng.randrange(len(rntis))])
            run_decode(d, plan_nodes(rng, d.k), flip_rate=rng.choice([0.005, 0.01, 0.02]),
                       flip_first=True)
            out += d.lines
    elif test == "crcpos":
        # every path takes one wrong CRC bit, at each CRC position in turn
        for a in (1, 40, 140, rng.randint(2, 139)):
            for m in range(24):
                rntis = random_rntis(rng, rng.randint(1, 4))
                d = new(a, rng.randrange(4), rntis, rntis[0])
                k_wrong = d.pi.index(d.a + m)
                run_decode(d, plan_nodes(rng, d.k), flip_rate=0.0, flips_at={k_wrong})
                out += d.lines
    elif test == "rnti":
        # a masked bit that fails the sent RNTI but matches another one in the list
        for n in range(48):
            a = rng.randint(1, 140)
            m = 8 + n % 16
            rnti_tx = rng.randrange(1 << 16)
            alias = rnti_tx ^ (1 << (23 - m))
            rntis = random_rntis(rng, rng.randint(0, 2)) + [alias]
            if n % 4 == 0:
                rntis = [alias, alias]
            rng.shuffle(rntis)
            d = new(a, rng.randrange(4), rntis, rnti_tx)
            k_wrong = d.pi.index(d.a + m)
            run_decode(d, plan_nodes(rng, d.k), flip_rate=0.0, flips_at={k_wrong})
            out += d.lines
        # the sent RNTI is not in the list
        for n in range(24):
            a = rng.randint(1, 140)
            rnti_tx = rng.randrange(1 << 16)
            rntis = [r for r in random_rntis(rng, rng.randint(1, 4)) if r != rnti_tx]
            if not rntis:
                rntis = [rnti_tx ^ 1]
            d = new(a, rng.randrange(4), rntis, rnti_tx)
            run_decode(d, plan_nodes(rng, d.k), flip_rate=0.0)
            out += d.lines
    elif test == "abort":
        for n in range(40):
            a = rng.randint(1, 140)
            rntis = random_rntis(rng, rng.randint(1, 4))
            d = new(a, rng.randrange(4), rntis, rntis[0])
            counts = plan_nodes(rng, d.k)
            run_decode(d, counts, flip_rate=0.05, abort_at=rng.randrange(-1, len(counts)))
            out += d.lines
    elif test == "close":
        # a long hit, then a short decode whose end follows while that verdict is deinterleaved
        for n in range(24):
            out.append("hold")
            a = rng.randint(100, 140)
            rntis = random_rntis(rng, rng.randint(1, 4))
            d = new(a, rng.randrange(4), rntis, rntis[rng.randrange(len(rntis))])
            counts = plan_nodes(rng, d.k, large=True)
            if build["a"] < DCI_A_MAX:
                # the first verdict's deinterleave must outlast the second decode, so a smaller
                # build plays its largest K in full nodes, which fill its N exactly
                d = new(DCI_A_MAX, d.list_log2, rntis, d.rntis[0])
                counts = [build["node"]] * (d.k // build["node"])
            run_decode(d, counts, flip_rate=0.0, steps_max=1)
            out += d.lines
            a = rng.randint(1, NODE_MAX - 24)
            rntis = random_rntis(rng, rng.randint(1, 4))
            d = new(a, rng.randrange(4), rntis, rntis[0])
            counts = [min(build["node"], d.k - i) for i in range(0, d.k, build["node"])]
            if n % 3 == 0:
                run_decode(d, counts, flip_rate=0.0, steps_max=1)
            elif n % 3 == 1:
                run_decode(d, counts, flip_rate=0.0, abort_at=-1)
            else:
                run_decode(d, counts, flip_rate=0.3, steps_max=1)
            out += d.lines
            out.append("release")
    elif test == "accsat":
        # enough minimum subtraction to saturate the 20-bit accumulator
        for n in range(3):
            a = rng.randint(1, 140)
            rntis = random_rntis(rng, 1)
            d = new(a, 3, rntis, rntis[0])
            d.header()
            counts = plan_nodes(rng, d.k)
            for count in counts:
                d.node_rel(node_size(count), 100)
                for _ in range(300 // len(counts) + 1):
                    d.map(min_metric=PM_MAX)
                d.node(count, size=node_size(count))
            d.end()
            out += d.lines
    elif test == "abandon":
        # exact boundary: metric 5, D = 64, R = 4096 and N = 512 meet at threshold 10
        for threshold, rnti_count in ((10, 1), (9, 1), (10, 3), (9, 2)):
            rntis = random_rntis(rng, rnti_count)
            d = new(1, 0, rntis, rntis[0])
            d.threshold, d.n_log2 = threshold, 9
            d.header()
            d.node_rel_fixed(32, [2048])
            d.map_fixed([0], [0], 0)
            d.node(0, size=32)
            d.node_rel_fixed(32, [2048])
            d.map_fixed([0], [3], 2)
            d.node(d.k, size=32)
            d.end()
            out += d.lines
        # the best unflagged slot decides: slot 0 would end the decode at threshold 400, slot 1
        # would not; ties go to the lower slot; the last node's test can drop a passing path
        for metrics, rels, flip, threshold in (
                ([10, 50], [10, 5000], True, 400),
                ([10, 50], [10, 5000], False, 400),
                ([10, 50], [10, 5000], False, 800),
                ([10, 50], [10, 5000], False, 0),
                ([20, 20], [10, 5000], False, 400),
                ([20, 20], [5000, 10], False, 400),
                ([20, 20], [5000, 10], True, 400)):
            rntis = random_rntis(rng, rng.randint(1, 4))
            d = new(1, 1, rntis, rntis[0])
            d.threshold, d.n_log2 = threshold, 9
            two_node_case(d, metrics, rels, flip)
            out += d.lines
    elif test == "abandon_random":
        abandons = 0
        for n in range(150):
            a = rng.randint(1, 140)
            rntis = random_rntis(rng, rng.randint(1, 4))
            d = new(a, rng.randrange(4), rntis, rntis[rng.randrange(len(rntis))])
            counts = plan_nodes(rng, d.k)
            total = sum(node_size(c) for c in counts)
            d.n_log2 = max(5, min(build["log_n"], (total - 1).bit_length() + rng.randrange(2)))
            d.threshold = int(2 ** rng.uniform(4, 16)) if n % 10 else (1 << 16) - 1
            run_decode(d, counts, flip_rate=rng.choice([0.0, 0.01, 0.05]),
                       rel_max=rng.choice([200, 1000, 4064]), metric_max=rng.choice([50, 400]),
                       min_max=rng.choice([0, 20, 100]))
            abandons += d.abandons
            out += d.lines
        if abandons < 20 or abandons > 130:
            raise SystemExit("abandon_random: %d of 150 decodes abandoned, want a mix" % abandons)
    else:
        raise SystemExit("unknown test " + test)
    out.append("done")
    return out


# lines with one entry per path slot: the position of the first slot entry and the groups of
# LIST_MAX entries from there
SLOT_FIELDS = {"rel": (2, 1), "map": (2, 2), "bits": (3, 1), "flags": (3, 1)}


def fits(decode, list_max, log_n_max, node_max):
    """Whether the build holds a decode: its list size, N, node sizes and positions."""
    words = decode[0].split()
    list_log2, k, n_log2 = int(words[3]), int(words[2]), int(words[12])
    if (1 << list_log2) > list_max or n_log2 > log_n_max or k > (1 << n_log2):
        return False
    for line in decode:
        words = line.split()
        if words[0] == "rel" and int(words[1]) > (1 << n_log2):
            return False
        if words[0] == "bits" and int(words[1]) > node_max:
            return False
    return True


def cut_slots(line, list_max):
    """A line with one entry per path slot, cut down to the build's list size."""
    words = line.split()
    if words[0] not in SLOT_FIELDS or list_max == LIST_MAX:
        return line
    first, groups = SLOT_FIELDS[words[0]]
    kept = words[:first]
    for group in range(groups):
        start = first + group * LIST_MAX
        kept += words[start:start + list_max]
    kept += words[first + groups * LIST_MAX:]
    return " ".join(kept)


def fit_build(lines, list_max, log_n_max, node_max):
    """Drops the decodes above the build and cuts the slot entries down to its list size.

    A held pair (hold, two decodes, release) is kept or dropped whole, because the testbench
    expects both verdicts at the release.
    """
    items = []
    for line in lines:
        if line.split()[0] in ("case", "hold", "release", "done"):
            items.append([line])
        else:
            items[-1].append(line)

    out = []
    skipped = 0
    pair = None
    for item in items:
        word = item[0].split()[0]
        if word == "hold":
            pair = []
        elif word == "release":
            if all(fits(d, list_max, log_n_max, node_max) for d in pair):
                out += ["hold"] + [cut_slots(x, list_max) for d in pair for x in d] + ["release"]
            else:
                skipped += len(pair)
            pair = None
        elif word == "case" and pair is not None:
            pair.append(item)
        elif word == "case":
            if fits(item, list_max, log_n_max, node_max):
                out += [cut_slots(x, list_max) for x in item]
            else:
                skipped += 1
        else:
            out += item
    return ["skipped %d" % skipped] + out


def main():
    if len(sys.argv) not in (4, 6, 7):
        raise SystemExit(__doc__)
    list_max, log_n_max, node_max = LIST_MAX, 9, NODE_MAX
    if len(sys.argv) >= 6:
        list_max, log_n_max = int(sys.argv[4]), int(sys.argv[5])
    if len(sys.argv) == 7:
        node_max = int(sys.argv[6])
    set_build(list_max, log_n_max, node_max)
    lines = generate(sys.argv[1], int(sys.argv[2]))
    lines = fit_build(lines, list_max, log_n_max, node_max)
    with open(sys.argv[3], "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
