Decoder algorithm
=================

The downlink decoder is a CRC-aided fast successive-cancellation list
decoder for the polar-coded downlink control information of 3GPP TS 38.212.
This chapter defines its arithmetic bit-exactly. The C reference model in
``dv/model`` implements it, and the RTL must produce the same survivors,
metrics, verdicts and payloads for every job. Where the model and this
chapter disagree, this chapter decides which one is fixed.

The source of the list decoders is the paper "Fast List Decoding of Polar
Codes: Decoders for Additional Nodes", sections II and III. Code construction, rate matching and the CRC follow
3GPP TS 38.212.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Mother code length N
     - 32 to 512 (nmin = 5, nmax = 9)
   * - List size L
     - 1, 2, 4 or 8, chosen per job
   * - Payload length A
     - 1 to 140 bits
   * - Code length K
     - A + 24
   * - Rate-matched length E
     - K to 8,192
   * - RNTIs per job
     - 1 to 4, 16 bits each
   * - Channel LLR
     - 6-bit two's complement, -32 to 31
   * - Internal LLR
     - 8-bit two's complement, kept in -127 to 127
   * - Path metric
     - 12-bit unsigned, saturating at 4,095
   * - Metric accumulator
     - 20-bit unsigned
   * - Reliability sum
     - 16-bit unsigned
   * - Abandonment threshold
     - 16-bit unsigned, 16 fraction bits
   * - Largest special node
     - 32 bits
   * - List engines (``EngineCount``)
     - 2, and 1 in the build ``engine1``
   * - Buffer pairs (``PairCount``)
     - 2 per list engine, 4 in the shipped build
   * - Hypotheses assigned and not committed
     - at most 8 (``VerdictSlots``)

A payload shorter than 12 bits is decoded as given. No zero padding is added,
so a host that wants the DCI padding of TS 38.212 section 7.3.1 pads the
payload itself. This keeps N = 32 codes reachable. A job with A outside 1 to
140, with E below K or above 8,192, or with an RNTI count outside 1 to 4 is
invalid.

Code construction
-----------------

Mother code length
~~~~~~~~~~~~~~~~~~

N = 2\ :sup:`n` follows 3GPP TS 38.212 section 5.3.1 with nmin = 5,
nmax = 9 and Rmin = 1/8:

* n1 = ceil(log2 E) - 1 when E <= (9/8) * 2\ :sup:`ceil(log2 E) - 1` and
  K/E < 9/16, otherwise n1 = ceil(log2 E);
* n2 = ceil(log2(8K));
* n = max(min(n1, n2, nmax), nmin).

All comparisons are exact. In integers, the two conditions of n1 are
8E <= 9 * 2\ :sup:`ceil(log2 E) - 1` and 16K < 9E.

Rate-matching mode
~~~~~~~~~~~~~~~~~~

The mode uses the codes of ``gal_rm_mode_e``:

.. list-table::
   :header-rows: 1

   * - Mode
     - Code
     - Condition
   * - Repetition
     - 0
     - E >= N
   * - Puncturing
     - 1
     - E < N and 16K <= 7E
   * - Shortening
     - 2
     - E < N and 16K > 7E

E = N is repetition with nothing repeated.

Sub-block interleaver
~~~~~~~~~~~~~~~~~~~~~

The sub-block interleaver of TS 38.212 section 5.4.1.1 maps the coded bits
d to y with y\ :sub:`m` = d\ :sub:`J(m)`, where
J(m) = P(i) * (N/32) + (m mod N/32) and i = floor(32m/N). P is the 32-entry
pattern of TS 38.212 Table 5.4.1.1-1.

Frozen set
~~~~~~~~~~

The frozen set follows TS 38.212 section 5.3.1.2 with the pre-frozen set of
section 5.4.1.1 and no parity-check bits (nPC = 0):

1. The pre-frozen set Q\ :sub:`F,tmp` is empty in repetition mode.
2. In puncturing mode it holds J(m) for m = 0 to N - E - 1, and also every
   index below T, where T = ceil(3N/4 - E/2) when 4E >= 3N and
   T = ceil(9N/16 - E/4) otherwise.
3. In shortening mode it holds J(m) for m = E to N - 1.
4. The reliability sequence of TS 38.212 Table 5.3.1.2-1 is restricted to
   indices below N. The K most reliable indices not in Q\ :sub:`F,tmp` are the
   information set. Every other index is frozen.

Every valid job leaves at least K indices outside the pre-frozen set. The
model self-test builds every code with E up to 1,024 to confirm it, and
every larger E is in repetition mode with no pre-frozen index.

Input bit interleaver
~~~~~~~~~~~~~~~~~~~~~

The K bits c\ :sub:`0` ... c\ :sub:`K-1` (payload followed by CRC) are
interleaved as c'\ :sub:`k` = c\ :sub:`Pi(k)` with the interleaver of TS
38.212 section 5.3.1.1 (iIL = 1, Kmax = 164). Pi is derived from the
164-entry pattern Pi\ :sub:`max` of Table 5.3.1.1-1 by keeping, in order,
every entry that is at least 164 - K and subtracting 164 - K from it.
c'\ :sub:`k` is placed in the k-th information index in ascending order.
Coded-bit interleaving is off, as it is for every DCI.

CRC attachment
~~~~~~~~~~~~~~

The CRC is CRC24C with the generator

  g(D) = D\ :sup:`24` + D\ :sup:`23` + D\ :sup:`21` + D\ :sup:`20` +
  D\ :sup:`17` + D\ :sup:`15` + D\ :sup:`13` + D\ :sup:`12` + D\ :sup:`8` +
  D\ :sup:`4` + D\ :sup:`2` + D + 1

computed over 24 ones followed by a\ :sub:`0` ... a\ :sub:`A-1` (TS 38.212
section 7.3.2). The parity bits p\ :sub:`0` ... p\ :sub:`23` are the
coefficients of D\ :sup:`23` down to D\ :sup:`0` of the remainder. The last
16 parity bits are XORed with the RNTI, most significant bit first, so
p\ :sub:`m` is XORed with bit 23 - m of the RNTI for m = 8 to 23. Then
c = (a\ :sub:`0` ... a\ :sub:`A-1`, p\ :sub:`0` ... p\ :sub:`23`).

Rate recovery
-------------

A positive LLR favours bit 0. A channel LLR is sign-extended from 6 to
8 bits. Rate recovery produces the N root LLRs y\ :sub:`m` in sub-block
interleaved order and then places y\ :sub:`m` at tree position J(m).

.. list-table::
   :header-rows: 1

   * - Mode
     - Root LLR y\ :sub:`m`
   * - Repetition
     - Saturating sum of every e\ :sub:`k` with k mod N = m
   * - Puncturing
     - 0 for m < N - E, otherwise e\ :sub:`m-N+E`
   * - Shortening
     - e\ :sub:`m` for m < E, otherwise +127

Repeated LLRs are added in ascending k, and every addition saturates to
-127 to 127. The first term is e\ :sub:`m` itself. Because the saturation is
applied after every addition, the order is part of the definition.

Root buffers
~~~~~~~~~~~~

gal_rrec keeps two root buffers of 8 rows of 64 LLRs in flip-flops for each
list engine, one in each of its buffer pairs, and 16 rows in the build
``basestation``, whose decoder N reaches 1,024. One is filled while the list
engine's gal_tree decodes from the other. Each list engine has a read port
of its own, which reads only its two buffers and returns two whole rows of
one buffer one cycle after the read enable, in tree position order.

For writing, a buffer is seen as segments of 16 tree positions (32 of them,
or 64 at a decoder N of 1,024), and every position belongs to one of 16 write
slots. Position 16g + (j XOR s(g)) is
slot j of segment g, where s is a 4-bit swizzle per segment. The swizzle is
printed by ``rtl/rrec/gal_rrec_slot_gen.py``, which searches for one under
which the 16 LLRs of an aligned beat land in 16 different slots for every
beat of every code length. Each slot has one saturating adder and its own
segment address, so no position has a selection network or an adder of its
own.

A gather beat is first aligned to sub-block interleaved order. In puncturing
mode it is rotated by (N - E) mod 16, and the lanes that pass the beat
boundary are carried into the next beat, with one flush beat after the last.
The aligned beat covers y\ :sub:`16b` to y\ :sub:`16b+15`. A table indexed
by the code length and b gives every slot its source lane and segment. At
N = 512 the beat is one sub-block and fills one segment, and at N = 1,024 it is
half a sub-block and also fills one segment. Below N = 512 a
sub-block has only N/32 positions, and the beat is spread over several
segments and rows:

.. list-table::
   :header-rows: 1

   * - N
     - Positions per sub-block
     - Segments written per beat
     - Rows written per beat
   * - 32
     - 1
     - 2
     - 1
   * - 64
     - 2
     - 1 or 2
     - 1
   * - 128
     - 4
     - 2
     - 1 or 2
   * - 256
     - 8
     - 1 or 2
     - 1 or 2
   * - 512
     - 16
     - 1
     - 1
   * - 1,024
     - 32
     - 1
     - 1

Because every slot has its own segment address, the whole beat is written in
one cycle at every N, and no beat is split. The recovery rate is 16 LLRs per
cycle.

Bit selection wraps at N, a multiple of 16, so in repetition mode every
repeated beat is aligned and uses the slot addresses of the first pass. A
beat reads its old sums in the cycle it is accepted, and in the next cycle
each slot adds the new LLR with saturation and writes the sum back while the
following beat is read. Consecutive beats of one code never share a position
when N is 32 or more, so a read never depends on the write of the beat before
it and there is no forwarding path. The first pass adds to the cleared
value 0. The reads use the two row selects of the buffer being filled, which
gal_tree does not read during a fill. During the stream they select the
lowest and highest row of the incoming beat, and each slot takes its position
from one of the two rows.

Positions that no beat writes are set before the stream reaches them. The
first cycle of a fill writes 0 to all 512 positions of the buffer through
every slot at once. In shortening mode the next cycle writes +127 to the N
positions of the code. The first beat reaches the write stage one cycle
later, so beats overwrite these values. A gapless stream of 108 beats takes
112 cycles from the fill request to the filled response (``make
test-rrec``).

The buffers are not behind the common RAM wrapper ``gal_ram_2r1w_flop``,
because the 16 slots of a beat can write two different rows in one cycle and
the wrapper writes one row.

Decoding tree
-------------

Notation
~~~~~~~~

The node (t, phi) of the code tree covers the 2\ :sup:`t` tree positions
phi * 2\ :sup:`t` to (phi + 1) * 2\ :sup:`t` - 1. The root is (n, 0) and the
leaves are (0, i). Node (t, phi) has the left child (t - 1, 2 phi) and the
right child (t - 1, 2 phi + 1). The LLR vector of a node has
2\ :sup:`t` entries and its codeword x has 2\ :sup:`t` bits. Within a node, k is the local index, so local
index k of node (t, phi) is u or x index phi * 2\ :sup:`t` + k.

Decoding order is the standard successive-cancellation order, left child
first. With h = 2\ :sup:`t-1` and the parent LLRs alpha, the children LLRs are

* left: f(alpha\ :sub:`k`, alpha\ :sub:`k+h`) for k < h;
* right: g(alpha\ :sub:`k`, alpha\ :sub:`k+h`, xl\ :sub:`k`) for k < h,
  where xl is the codeword decided for the left child by the same path.

.. list-table::
   :header-rows: 1

   * - Function
     - Definition
   * - f(a, b)
     - sign(a) * sign(b) * min(\|a\|, \|b\|), and 0 when a or b is 0
   * - g(a, b, u)
     - b + a when u = 0, b - a when u = 1, saturated to -127 to 127
   * - hard decision h(y)
     - 1 when y < 0, otherwise 0

The codeword of a parent is (xl XOR xr, xr). The u bits of a node follow
from its codeword as u = x F\ :sup:`(x)t`, with F = [[1, 0], [1, 1]] and
the polar transform x = u F\ :sup:`(x)t` of TS 38.212 section 5.3.1.2.

Node classes
~~~~~~~~~~~~

A node is classified by the frozen pattern of its local u indices. The class
codes are those of ``gal_node_class_e``. A leaf is a level-0 node of class
RATE0 (frozen) or RATE1 (information).

.. list-table::
   :header-rows: 1

   * - Class
     - Code
     - Information set of a node of size R
     - Sizes
   * - RATE0
     - 0
     - none
     - 1 to N
   * - RATE1
     - 1
     - all
     - 1 to 32
   * - REP
     - 2
     - {R-1}
     - 2 to 32
   * - SPC
     - 3
     - all but {0}
     - 4 to 32
   * - TYPE1
     - 4
     - {R-2, R-1}
     - 4 to 32
   * - TYPE2
     - 5
     - {R-3, R-2, R-1}
     - 8 to 32
   * - TYPE3
     - 6
     - all but {0, 1}
     - 8 to 32
   * - TYPE4
     - 7
     - all but {0, 1, 2}
     - 8 to 32
   * - TYPE5
     - 8
     - {R-5, R-3, R-2, R-1}
     - 8 to 32

Within these size ranges no frozen pattern matches two classes.

A class-enable mask has bit c set when class code c may be emitted. Leaves
are always emitted, whatever the mask. The build described here implements
every class, so its mask is 0x1FF (``ConsClassEnable``). The reference model
takes the mask as a job input, and its self-test also decodes with the basic
mask 0x003 (RATE0 and RATE1 only), whose schedules descend much further.

Every class is emitted at sizes 8, 16 and 32 by some valid DECODE
descriptor. A one-node schedule is rare. Only RATE0 is emitted above size
32, and K >= 25, so the root is one node only at N = 32, which needs
E <= 32. There the frozen set must be one class's pattern, and exactly four
descriptors give one:

.. list-table::
   :header-rows: 1

   * - A
     - E
     - K
     - Root class
   * - 5
     - 32
     - 29
     - TYPE4
   * - 6
     - 32
     - 30
     - TYPE3
   * - 7
     - 32
     - 31
     - SPC
   * - 8
     - 32
     - 32
     - RATE1

``gal_model_cycles --survey`` (run by ``make model-test``) builds the
schedule of every descriptor with A from 1 to 140 and E from K to 1,024 and
reports both facts. A larger E gives the same frozen set as E = 1,024,
because n1 is then above nmax and the code is in repetition mode with no
pre-frozen index.

Schedule
~~~~~~~~

The schedule lists the nodes in decoding order. It is built by visiting the
tree from the root. A visited node that matches an enabled class within that
class's size range is emitted and its subtree is not visited further.
Otherwise its left and then its right child are visited. A node is therefore
emitted at the highest level at which it matches a class. An all-information
subtree larger than 32 bits is split into RATE1 nodes of 32 bits, and a
frozen root is a single RATE0 node. Any frozen pattern is accepted, so a
schedule can hold up to N records.

Each record carries the node's level t, its index phi and its class code
(``gal_sched_rec_t``).

List decoding
-------------

Path state
~~~~~~~~~~

The decoder has 8 path slots. A slot holds a valid bit, a 12-bit path
metric PM, the LLR vectors of the levels it has computed, its partial sums,
its decided u bits, its CRC state (see `Distributed CRC check`_), its fail
flag and the working state of the node in progress. At the start of a decode
only slot 0 is valid, with PM 0, and the metric accumulator ACC is 0.

Each node is entered by a descent that computes, for every valid path, the
LLR vector of the node from the lowest ancestor whose LLRs the path holds.
The node is then decoded in one or more list steps. After the last step the
node's codeword is stored as partial sums and its information bits go to the
CRC check.

List steps
~~~~~~~~~~

In a list step every valid slot s produces up to four candidates, numbered
j = 0 to 3 as each class defines them. The candidate index is c = 4s + j, and the candidate metric is
min(4095, PM\ :sub:`s` + increment), where the increment is computed
exactly. Each candidate names a codeword of the node for its path, which
replaces the path's working codeword.

The hardware metric of a codeword x over node LLRs y is

  M(x) = sum over k of \|y\ :sub:`k`\| for every k with
  x\ :sub:`k` != h(y\ :sub:`k`).

Every increment below is the change of M between the path's working
codeword before and after the step, and is never negative. Candidate 0 of
every class has the lowest increment of its path, so at L = 1 no candidate
with j >= 1 can survive and the hardware may omit them.

Selection
~~~~~~~~~

After a step the L candidates with the lowest metrics survive. Equal
metrics are ranked by lower candidate index. When fewer than L candidates
exist, all survive. The survivors take slots 0, 1, 2 and so on in ascending
candidate index, not in metric order, and the remaining slots become
invalid. A survivor inherits everything of its parent slot (LLR vectors,
partial sums, decided bits, CRC state, fail flag and node working state) and
takes its candidate's codeword and metric.

Then the minimum survivor metric is subtracted from every survivor and added
to ACC. ACC saturates at 2\ :sup:`20` - 1, which no valid job can reach. The
absolute metric of a path is PM + ACC.

Leaf and RATE0 decoding
~~~~~~~~~~~~~~~~~~~~~~~

A frozen leaf or a RATE0 node takes one step with one candidate, j = 0, the
all-zero codeword, with increment M(0), the sum of \|y\ :sub:`k`\| over
every y\ :sub:`k` < 0.

An information leaf takes one step. Candidate j = 0 is the bit h(y) with
increment 0, and j = 1 is the other bit with increment \|y\|.

RATE1 decoding
~~~~~~~~~~~~~~

A RATE1 node of size S >= 2 is decoded in the codeword domain in
T = max(1, min(L - 1, S)) steps. Before the first step each path takes
x\ :sub:`k` = h(y\ :sub:`k`) as its working codeword and orders its local
indices by ascending \|y\ :sub:`k`\|, ties to the lower index, as
p\ :sub:`0`, p\ :sub:`1`, and so on. In step t, j = 0 keeps the working
codeword with increment 0, and j = 1 flips bit p\ :sub:`t` with increment
\|y\ :sub:`p(t)`\|. Because a survivor inherits its parent's order, bit
p\ :sub:`t` still holds its hard decision at step t. The node's u bits are
u = x F\ :sup:`(x)t` of the final codeword. A single information leaf follows
the same rule with T = 1.

Distributed CRC check
---------------------

The check works on the information bits of a path in decoding order, which
is the interleaved order c'\ :sub:`0` ... c'\ :sub:`K-1`. Bit c'\ :sub:`k` is
c\ :sub:`i` with i = Pi(k). Each path holds a 24-bit parity state S, with
bit d standing for the coefficient of D\ :sup:`d`, and a 4-bit RNTI mask R.

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - Decode start
     - S = S0(A), the remainder of the 24 leading ones:
       the sum of D\ :sup:`A+24+j` mod g(D) for j = 0 to 23.
       R has bit r set for each r below the job's RNTI count.
   * - Payload bit a\ :sub:`i` decided as 1 (i < A)
     - S = S XOR col(i), where col(i) = D\ :sup:`A+23-i` mod g(D)
   * - Unmasked CRC bit p\ :sub:`m` decided (m = i - A < 8)
     - The path is flagged when the bit differs from bit 23 - m of S
   * - Masked CRC bit p\ :sub:`m` decided (m >= 8)
     - For each RNTI r in R, r is cleared from R when the bit differs from
       bit 23 - m of (S XOR RNTI\ :sub:`r`). The path is flagged when R
       becomes empty.

For every A from 1 to 140 the interleaver Pi places each CRC bit after every
payload bit whose column has a one in that CRC bit's position, so each
comparison sees the complete remainder bit. The model self-test checks this
property. A hardware implementation can hold, per interleaved position k, a
24-bit column for payload bits or the CRC bit number m, and S0 per A.

The information bits of a node are applied in ascending u index after the
node's last list step, to the survivors of that step. The fail flag is
sticky, and a survivor inherits it with the rest of its parent's state. A
flagged path keeps competing by metric and is never reported.

When, after the CRC update of a node, every valid path is flagged, the
decode ends at once with no hit.

Verdict
-------

After the last node, the valid unflagged path with the lowest PM is the
winner, ties to the lower slot. Its RNTI is the lowest-indexed RNTI left in
its mask, which matters only when the job lists one RNTI value twice. The
result is its RNTI index, its absolute metric PM + ACC, and its payload
a\ :sub:`i` = c\ :sub:`i` for i < A, recovered from c'\ :sub:`k` through Pi.
When no valid path is unflagged, the decode ends with no hit.

A hit therefore always has all 24 CRC bits matching for the reported RNTI.

Metric abandonment
------------------

Most hypotheses of a blind search carry no DCI, and the input interleaver
places their CRC bits late in the decode. The abandonment rule ends such a
decode once the best path's metric is too large for the reliability of what
that path has decided. The job sets the threshold theta, and zero disables
the rule.

Reliability sum
~~~~~~~~~~~~~~~

Every path slot holds a 16-bit reliability sum REL, 0 at the start of a
decode, which is copied with the rest of the slot state. On entering a node
of size 2\ :sup:`t`, each valid path forms the magnitude sum
S = sum of \|y\ :sub:`k`\| over its node LLRs and the node reliability

  rel = floor(F * S / 2\ :sup:`t`)

where F is the number of frozen u indices of the node. Each survivor of the
node's first list step takes REL + rel of its parent slot. The node
reliability is the magnitude mass of the node weighted by its frozen share,
so the positions that a noise-only path cannot choose freely count fully and
information positions not at all.

.. list-table::
   :header-rows: 1

   * - Class
     - F
     - rel
   * - RATE0, any size, and a frozen leaf
     - 2\ :sup:`t`
     - S
   * - RATE1 and an information leaf
     - 0
     - 0
   * - REP
     - 2\ :sup:`t` - 1
     - floor((2\ :sup:`t` - 1) * S / 2\ :sup:`t`)
   * - TYPE1
     - 2\ :sup:`t` - 2
     - floor((2\ :sup:`t` - 2) * S / 2\ :sup:`t`)
   * - TYPE2
     - 2\ :sup:`t` - 3
     - floor((2\ :sup:`t` - 3) * S / 2\ :sup:`t`)
   * - TYPE5
     - 2\ :sup:`t` - 4
     - floor((2\ :sup:`t` - 4) * S / 2\ :sup:`t`)
   * - SPC
     - 1
     - floor(S / 2\ :sup:`t`)
   * - TYPE3
     - 2
     - floor(2S / 2\ :sup:`t`)
   * - TYPE4
     - 3
     - floor(3S / 2\ :sup:`t`)

S of a node is at most 127 * 2\ :sup:`t`, and the node sizes of a decode add
up to N, so REL never exceeds 127 * 512 = 65,024. It needs no saturation.

Test
~~~~

After the CRC update of every node, the last one included, the decode ends
with no hit when theta is not zero and

  B * D * 2\ :sup:`16` > theta * REL\ :sub:`b` * N

Here b is the valid unflagged slot with the lowest PM, ties to the lower
slot, B = PM\ :sub:`b` + ACC is its absolute metric and REL\ :sub:`b` its
reliability sum. D is the number of tree positions decided so far,
(phi + 1) * 2\ :sup:`t` for the node (t, phi) just finished, and theta is the
16-bit unsigned fraction (16 fraction bits) that the descriptor's threshold
field gives the code: bits 31:16 for a code in puncturing or shortening mode
when they are not zero, and bits 15:0 otherwise. Flagged paths never take part. When every valid path is
flagged, the decode has already ended on its flags and the test is not
made.

Both sides are exact integers. B has 21 bits, D 10 bits, theta 16 bits and
REL 16 bits, so each side is below 2\ :sup:`47` and nothing saturates. With
N = 2\ :sup:`n`, the test can be computed as
B * (D * 2\ :sup:`16-n`) > theta * REL\ :sub:`b`, because n is at most 9.

A decode ended by the rule stops after the node at which the test holds. The
model starts no later node, its node counts include that node, and the
verdict is no hit. The RTL may have started later nodes by then and drops
their work (see `Engine implementation`_). At the last node the test can
turn a path that passes the CRC into no hit. Such a frame counts as a missed
detection in the figures below.

Ignoring the factor D/N, the test compares B / REL with theta. On noise a
path's metric grows by roughly half the reliability of its decisions, less
what the list gains by choosing among paths, and on a codeword by much less.
The positions decided first are the least reliable channels, where a
codeword looks much like noise, so the factor N/D raises the bar early in the
decode and relaxes it to theta at the end. Both B and REL scale with the LLR
magnitudes, so a threshold serves every LLR scale.

The default thresholds for software are 0x5600 (0.336) for codes in
repetition mode and 0x5500 (0.332) for punctured and shortened codes. The
RTL has no default and uses the descriptor's values.

The RTL forms both sides of the test for every slot, because a slot's metric,
reliability sum and the accumulator are settled by the node's survivor map,
before the node's bits arrive. Each product is formed in two halves in the
cycle after the map, and the halves are added in the next. In the cycle after
the node's last CRC update the RTL selects the best unflagged slot and
compares that slot's two sides. A threshold of zero disables the comparison,
and a decode with every valid path flagged stops without it.

Figures
~~~~~~~

The figures are for the benchmark payload (A = 40, K = 64, N = 512, L = 8,
class mask 0x1FF) at aggregation levels 4, 8 and 16, with the default
threshold field 0x55005600 and the quantization of `Error rate`_. Level 4
(E = 432) is punctured and takes theta 0x5500, and levels 8 and 16 are in
repetition mode and take 0x5600. The noise time is the mean
cycle count of a noise-only decode as a share of the full decode of the same
code (341 cycles). A missed detection is a frame that the rule ends and that
the same decoder without the rule decodes correctly. It is counted at the
last SNR point whose bit-true block error rate is above 1%. An abandoned
frame counts as a block error in the error rates, which are compared with
the floating-point decoder.

.. list-table::
   :header-rows: 1

   * - Level (E)
     - Noise time
     - False alarms
     - Bit-true 1% BLER
     - Float 1% BLER
     - Gap
     - Missed detections
   * - 4 (432)
     - 37.6%
     - 0 of 20,000
     - -7.083 dB
     - -7.278 dB
     - 0.195 dB
     - 0.68% at -7.25 dB
   * - 8 (864)
     - 35.7%
     - 0 of 20,000
     - -10.140 dB
     - -10.343 dB
     - 0.203 dB
     - 0.57% at -10.25 dB
   * - 16 (1,728)
     - 35.6%
     - 0 of 20,000
     - -13.184 dB
     - -13.397 dB
     - 0.213 dB
     - 0.42% at -13.25 dB
   * - Target
     - at most 45%
     -
     -
     -
     - within 0.25 dB
     -

The noise times and false alarms are from ``make model-noise
MODEL_NOISE_FRAMES=20000`` (20,000 noise-only frames per level). The same
run with ``MODEL_ABANDON=0`` ends every noise decode on its flags, after
80.6% of the full decode at level 4 and 80.8% at levels 8 and 16, and gives
no false alarm either. The error rates are from ``make model-bler`` (20,000
frames per point), whose ``model-bler-512``, ``model-bler-512-al8`` and
``model-bler-512-al16`` targets cover the three levels. The plain ``make
model-noise`` runs 2,000 frames per level and fails when a level misses the
45% target.

A clean frame decoded under an RNTI close in value to the sent one can pass
the CRC with absolute metric 127 (a listed known issue). The rule does not
reject these hits. Such a path has metric 0 until its CRC bits and 127 at
the end, far below theta * REL of a clean frame at any node.

A first form of the rule, tried with class mask 0x003, compared B with a
threshold proportional to the number of decided positions and the sum of the
root LLR magnitudes. It met no threshold for both targets. The likely reason
is that the first positions, the least reliable channels, charge a codeword
and noise alike, so a threshold growing with their count was either too
tight early or too loose late. The reliability sum replaces the position
count.

Additional node classes
-----------------------

The final design adds REP, SPC and TYPE1 to TYPE5 at sizes up to 32. They
follow the same step, selection and CRC rules as the classes above. Two
families cover them.

Repetition family
~~~~~~~~~~~~~~~~~

REP, TYPE1, TYPE2 and TYPE5 have all their information in the last P local
indices (P = 1, 2, 4 and 8). Their codewords are the P-bit codewords v of a
short code, repeated R/P times, so x\ :sub:`k` = v\ :sub:`k mod P`.

.. list-table::
   :header-rows: 1

   * - Class
     - P
     - Short code
     - Codewords
   * - REP
     - 1
     - {0, 1}
     - 2
   * - TYPE1
     - 2
     - every 2-bit word
     - 4
   * - TYPE2
     - 4
     - every 4-bit word of even weight
     - 8
   * - TYPE5
     - 8
     - first-order Reed-Muller code of length 8 (u indices 3, 5, 6, 7)
     - 16

The short code follows from u = x F\ :sup:`(x)t`. Only the last P u bits can
be non-zero, and their transform is repeated. TYPE2 has u index R-4 frozen,
which is the overall parity of v. TYPE5 has u indices R-8, R-7, R-6 and
R-4 frozen, which leaves the information indices 3, 5, 6 and 7 of a
length-8 code. TYPE1 is worked out in section III of the paper. TYPE2 and
TYPE5 are derived the same way here.

For each lane r < P let Z\ :sub:`r` be the sum of \|y\ :sub:`k`\| over the
lane's y\ :sub:`k` < 0 and O\ :sub:`r` the sum of \|y\ :sub:`k`\| over its
y\ :sub:`k` > 0, where the lane holds the k with k mod P = r. The metric of v
is M(v) = sum over r of O\ :sub:`r` when v\ :sub:`r` = 1 and Z\ :sub:`r`
when v\ :sub:`r` = 0. Each codeword has a label, its information bits read
in ascending u index with the first as the most significant bit.

The node takes one step. A path's codewords are ranked by ascending M, ties
to the lower label, and candidate j is the codeword of rank j, for j below
min(4, number of codewords). For REP and TYPE1 this is every codeword. For
TYPE2 and TYPE5 the codewords ranked 4 and above are dropped. This changes
the result only at L = 8, in a step where more than four of the eight best
candidates would come from one path.

Parity family
~~~~~~~~~~~~~

SPC, TYPE3 and TYPE4 have their frozen bits in the first F local indices
(F = 1, 2 and 3). Splitting the node into P lanes (P = 1, 2 and 4), lane r
holding the k with k mod P = r, the codewords are exactly those whose lanes
have the parities below.

.. list-table::
   :header-rows: 1

   * - Class
     - Lanes P
     - Parity rule
   * - SPC
     - 1
     - even
   * - TYPE3
     - 2
     - both lanes even
   * - TYPE4
     - 4
     - all four lanes equal, to a free parity q

The rule follows from u\ :sub:`i` being the XOR of the x\ :sub:`k` whose
index k has every bit of i set. u\ :sub:`0` is the parity of the whole node,
u\ :sub:`1` of the odd lane and u\ :sub:`2` of the lanes with bit 1 set, so
u\ :sub:`0` = u\ :sub:`1` = u\ :sub:`2` = 0 forces four equal lane parities
and leaves u\ :sub:`3` as their common value. Section III of the paper
starts the TYPE3 list decoder from the Wagner decoding of its two lanes.
The decoders here start every class of this family the same way, and TYPE4
takes one Wagner decoding for each value of q.

Every path first computes:

* the hard decisions h\ :sub:`k` and each lane's parity pi\ :sub:`r`;
* each lane's least reliable index m\ :sub:`r` (lowest \|y\|, ties to the
  lower index);
* each lane's flip list, which is every other index of the lane in ascending
  \|y\|, ties to the lower index;
* the Wagner codeword W(q), which is h with m\ :sub:`r` flipped in every
  lane whose parity differs from q, and its metric
  C(q) = sum of \|y\ :sub:`m(r)`\| over those lanes.

SPC and TYPE3 use q = 0. TYPE4 takes q* = 0 when C(0) <= C(1), otherwise
q* = 1.

The lanes are decoded one after another, each in
T\ :sub:`lane` = max(1, min(L - 1, R/P - 1)) steps, so the node takes
T = P * T\ :sub:`lane` steps. Step s works on lane r = floor(s / T\ :sub:`lane`)
and on entry i = s mod T\ :sub:`lane` of that lane's flip list. Its pair
flip F\ :sub:`s` flips that entry p and the lane's least reliable index m.
The increment of F\ :sub:`s` on a working codeword x is
\|y\ :sub:`p`\| + \|y\ :sub:`m`\| when x\ :sub:`m` = h\ :sub:`m`, and
\|y\ :sub:`p`\| - \|y\ :sub:`m`\| otherwise. It is never negative, because
\|y\ :sub:`p`\| >= \|y\ :sub:`m`\| and p is not flipped before step s.

.. list-table::
   :header-rows: 1

   * - Step
     - j
     - Candidate
     - Increment
   * - 0
     - 0
     - W(q*)
     - C(q*)
   * - 0
     - 1
     - F\ :sub:`0` of W(q*)
     - C(q*) + increment of F\ :sub:`0`
   * - 0 (TYPE4 only)
     - 2
     - W(1 - q*)
     - C(1 - q*)
   * - 0 (TYPE4 only)
     - 3
     - F\ :sub:`0` of W(1 - q*)
     - C(1 - q*) + increment of F\ :sub:`0`
   * - s >= 1
     - 0
     - the working codeword
     - 0
   * - s >= 1
     - 1
     - F\ :sub:`s` of the working codeword
     - increment of F\ :sub:`s`

Because the lanes of one parity value are independent codes whose metrics
add, decoding them lane after lane keeps exactly the L best codewords. A
single flip list over all lanes costs fewer steps but loses that property,
because the increment of a flip depends on its own lane's state.

The step counts of the full class set at L = 8 are:

.. list-table::
   :header-rows: 1

   * - Class
     - Size 8
     - Size 16
     - Size 32
   * - RATE1
     - 7
     - 7
     - 7
   * - SPC
     - 7
     - 7
     - 7
   * - TYPE3
     - 6
     - 14
     - 14
   * - TYPE4
     - 4
     - 12
     - 28
   * - Others
     - 1
     - 1
     - 1

Checks
~~~~~~

``gal_model_nodecheck`` (run by ``make model-test``) checks every class at
every size against enumeration of all u vectors with the class's frozen
pattern:

* every class matches its own pattern and no other;
* the codeword set equals the set that the short code or the lane parities
  define, both ways up to size 16;
* every survivor of a single starting path is a distinct codeword of the
  node, and its metric equals M of its codeword;
* the best survivor has the lowest M of the enumeration;
* in the repetition family the survivors are exactly the enumeration's best
  min(L, 4) in rank order;
* in every other class the survivors' metrics equal the enumeration's L
  best.

RATE1, SPC, TYPE3 and TYPE4 of size 32 have too many codewords to
enumerate, so at that size only membership, metrics and distinctness are
checked.

Decode cycle count
------------------

The RTL budgets each node as follows:

* a descent costs one cycle for every 64 LLRs computed at each level, plus
  one cycle of pipeline, and a node needing no new LLRs costs nothing;
* every list step costs 6 cycles, the loop from candidate metrics through
  selection to the updated slots.

A descent to node (t, phi) starts at the root for the first node. Otherwise
it starts at the level z + 1, where z is the number of trailing zeros of
phi * 2\ :sup:`t`, and computes levels z down to t. The count excludes the
verdict and payload output. It also takes the metric sum of a RATE0 node of
more than 64 LLRs to fit in that node's list step, so the RTL must either
accumulate that sum while the descent runs or add the extra cycles to its
own count. ``gal_model_cycles`` prints the count of any code.

.. list-table:: Benchmark code N = 512, K = 64 (A = 40), E = 432 (puncturing), L = 8
   :header-rows: 1

   * - Class set
     - Nodes
     - List steps
     - Cycles
     - Target
   * - This build (0x1FF)
     - 21
     - 45
     - 341
     - 1,300
   * - Basic (0x003)
     - 80
     - 104
     - 872
     - 1,300

.. list-table:: Benchmark schedule of this build by class
   :header-rows: 1

   * - Class
     - Nodes
     - List steps
   * - RATE0
     - 5
     - 5
   * - RATE1
     - 1
     - 7
   * - REP
     - 6
     - 6
   * - SPC
     - 3
     - 21
   * - TYPE1
     - 1
     - 1
   * - TYPE2
     - 1
     - 1
   * - TYPE5
     - 4
     - 4

The figures are printed by ``gal_model_cycles`` under ``make model-test``.
The count is fixed by the schedule and L, and an early end only shortens it.
In the RTL an early end takes effect some cycles after the stopping node, as
`Stop`_ describes. The RTL figures are in `Engine implementation`_.

Engine implementation
---------------------

A list engine (``gal_engine``) is one gal_tree, gal_node, gal_sort and
gal_crc. The shipped build has two identical list engines, which share
gal_srch and the front end (gal_dma, gal_rrec and gal_cons). This section
describes one list engine, and each list engine follows it on its own.
`Hypothesis hand-off`_ gives the rules by which gal_srch shares the
hypotheses between them.

Node order
~~~~~~~~~~

The list evolution never depends on gal_crc, because flagged paths keep
their slots and compete by metric. gal_tree, gal_node and gal_sort therefore
go from node to node without waiting for the CRC check, and from one decode
to the next without waiting for the verdict (see `Hypothesis hand-off`_).
gal_crc takes the engine's events into a queue and checks each node's bits,
flags and stop test behind the engine.

The queue has 8 entries. Every event of a decode takes one entry: the start,
each node's reliabilities, the survivor map of each node and the node's bits,
and the end. The survivor maps of a node's list steps are merged at the
queue's input into one map. Each merged slot takes the parent slot of its
parent, and the minimum metrics add up with the saturation of ACC, so the
slots leave the node as they would after each step in turn. A node therefore
adds at most three entries.

gal_crc asserts ``crc_tree_room`` while at most 3 entries are occupied.
gal_tree holds a node's first list step (``tree_node_go``) and the
acceptance of a new decode while it is low. The flag is registered, and the
end of a decode is never held back, so 3 entries plus one node, the end and
one event during the flag's delay fit in 8. The ``crc_tree_room`` wait is
the only one between the engine and gal_crc, and the benchmark codes never
reach it (see `Measured figures`_).

Stop
~~~~

gal_crc makes the stop test after the CRC update of every node. A decode
stops when every valid path is flagged or when the rule of
`Metric abandonment`_ holds. gal_crc then sends a one-cycle pulse on
``crc_tree_stop``, ignores the remaining events of the decode in its queue
and drops those still arriving. The verdict is no hit, with the payload,
RNTI index and metric zero. The end event of a decode waits in gal_crc for
the stop test of the last node, so the last node's test decides the verdict
as in the model.

A node's reliabilities and survivor map reach gal_crc before its bits, so
the accumulator, the decided count and every slot's metric and reliability
sum are settled before the CRC update. gal_crc_abandon therefore forms both
sides of the rule for all slots behind each survivor map. The partial
products are registered in the cycle after the map and summed in the next.
The node's last group of bits must not reach the slots in the cycle right
after the map, and gal_crc holds it for one cycle when it would, which
happens only after the queue has backed up. In the cycle in which the slots
hold the node's bits, the best unflagged slot is selected and its two sides
are compared, and the result drives the registered stop pulse. The end event
of the decode is held in that cycle.

gal_tree treats the pulse as an abort without the abort flag. A node whose
first list step would issue in the cycle of the pulse is held back. When the
f/g pipeline is empty and gal_node is idle or still preparing the next
node, gal_tree flushes gal_node for one cycle and sends the end event in the
cycle after the pulse. Otherwise it flushes gal_node, lets the f/g pipeline
and the node in progress drain, and sends the end event from the last drain
cycle, at most 8 cycles after the pulse. The engine may have run list steps
of later nodes by the time of the pulse, and their results are dropped. The
verdict follows once gal_crc has passed the decode's remaining queue entries
and its output stage is free.

.. list-table:: Stop latency
   :header-rows: 1

   * - Step
     - Cycles
   * - Node's last survivors to its bits at gal_crc
     - 2
   * - Node bits from gal_node until the slots hold them
     - 3, plus one per further group of 8 u positions and any wait in the
       queue
   * - Slot selection and comparison, to the registered stop pulse
     - 1
   * - Stop pulse to the end event
     - 1 with nothing in flight, at most 8
   * - End event to the next start, with the next hypothesis loaded
     - 1

Hypothesis hand-off
~~~~~~~~~~~~~~~~~~~

Each list engine has two buffer pairs of its own. A buffer pair is one root
LLR buffer in gal_rrec and one schedule buffer with its hypothesis context
and interleaver table in gal_cons. Pair p belongs to list engine p / 2 as its
buffer p mod 2. The fill, filled, build and built handshakes carry the pair
number, while a start and a verdict name the buffer within the list engine,
so nothing inside a list engine depends on the engine count. The next
three paragraphs and the checks of ``gal_srch_chk`` hold for each list
engine on its own.

A decode that runs to its last node sends its end event in the cycle after
the last node's bits leave gal_node. gal_tree takes a new start in the cycle
after its end event. gal_srch offers the list engine's next loaded
hypothesis in the cycle in which that end event arrives, so when the front
end keeps up, the list engine accepts the next start 1 cycle after the end
event. gal_cons keeps the first schedule record of each buffer pair in a
register, so the list engine takes the first node with the start and
fetches the later records from the schedule memory.

gal_crc finishes the previous decode behind the new one. Its queue holds the
previous decode's remaining events and then the new start. It copies a
decode's context from the buffer named in that decode's start event when the
event leaves the queue, and its verdict stage reads the interleaver table of
the winner's own buffer. Only the stop test of the decode that the list
engine runs can raise ``crc_tree_stop``. A buffer pair is released when
gal_srch takes its verdict, and gal_crc sends a verdict only after the
decode's end event, so the list engine and its gal_crc are both done with
the pair by then. With two pairs, at most one verdict of a list engine is
due while it decodes, and a start is never accepted for the pair of that
verdict.

A list engine does not read a pair's LLR buffer after it has sent the
decode's end event, while gal_crc reads the pair's context and interleaver
table up to the verdict. gal_srch therefore issues the gather and fill of
the next hypothesis into a pair once that pair's end event has arrived, and
holds the pair's build request until the verdict. At the verdict the pair
passes to the new hypothesis without being released, and gal_srch keeps the
finished hypothesis apart so that the verdict is matched to it. When the
verdict arrives in the cycle of the refill itself, the build goes out with
the gather and fill.

The bound checkers check these rules. ``gal_srch_chk`` checks, for each
list engine, that a start is accepted only while no decode runs, with at
most one verdict due and never on the pair of that verdict, that verdicts
come in start order and after their decode's end event, that a pair is free
only when neither the list engine nor its gal_crc holds it, that every
verdict releases a held pair of that list engine, that a fill never goes to
the pair of a running or offered decode, and that a build never goes to a
pair whose verdict is due. ``gal_tree_chk`` checks that a start reads the
context of its own hypothesis, and ``gal_crc_chk`` that gal_crc's start and
its verdict do too. The checks of the verdict store are listed in the
Verification chapter, section Two list engines.

Assignment
   gal_srch generates, merges and checks the hypotheses of a job as with one
   list engine, in hypothesis order, and assigns each of them a pair in that
   order. A list engine can take a hypothesis while it has a free pair, or
   a pair whose decode has ended while none of its pairs is refilled ahead
   of a verdict and no build of a refill is parked. Of the list engines
   that can take it, the hypothesis goes to the one with fewer hypotheses
   loaded or running, list engine 0 on a tie. A hypothesis counts toward
   its list engine from its assignment until its decode's end event, or
   until its release without a decode, so a decode that has ended and waits
   for its verdict does not count. Within that list engine it takes the
   free pair whose built code (N, mode, K, E) equals its own, otherwise the
   lower-numbered free pair, and otherwise the ended pair built for its
   code or else the lower-numbered ended pair. A hypothesis therefore waits
   for a pair only while no list engine has one that it can take. With the
   pair it gets its number, the next value of the 8-bit hypothesis tag, and
   its gather, fill and build are issued, the build of an ended pair being
   parked until the pair's verdict. A hypothesis is assigned only while
   fewer than 8 hypotheses are assigned and not committed, and only once
   gal_dma, gal_rrec and gal_cons have taken the requests of the hypothesis
   before it and no parked build is due to go out. Each list engine starts
   its loaded pairs in number order. A DECODE job is one hypothesis and is
   assigned by the same rule. gal_srch runs the hypotheses of one decoder
   job at a time, and the first hypotheses of the next job can be assigned
   behind the last of the job before it.

Verdict store
   ``gal_srch_store`` holds 8 entries, entry n mod 8 for number n (the low 3
   bits of the tag). An entry takes the hypothesis record at assignment and
   the verdict (hit flag, RNTI index, absolute metric and payload) when
   gal_srch takes it from the list engine. The store takes a verdict or a
   drop from each list engine in the same cycle. A number is committed when
   its verdict leaves the entry for the store's output register, from which
   the hit logic takes it. The oldest number that is not committed is
   committed as soon as its verdict is in and the output register is free,
   so verdicts are committed in number order, whichever list engine returns
   them first. The verdict of the oldest number reaches the output register
   in the cycle after gal_srch takes it, and a verdict that arrives ahead of
   an older number waits in its entry. Committed verdicts go to the hit
   logic of the one-engine build, which finishes each candidate in candidate
   order, keeps the better of two passing sizes (the lower absolute metric,
   ties to the first size), drops nested duplicates (same start CCE, size
   and RNTI as a hit already written) and writes hits in candidate order.
   The hit logic takes the hypothesis record from the store, not from the
   pair. A number released without a decode, an aborted verdict and every
   verdict of a stopped job leave the store without reaching the hit logic.
   Numbers leave the store in number order only, a discarded one too, once
   it is the oldest and its verdict or release is in. An entry is therefore
   never given to a new number while an older number holds it, and room for
   an assignment is counted from the numbers that have not left.

Release
   A pair is released, or passed to the hypothesis refilled into it, at its
   verdict and not at its commit. A verdict that waits in the store behind
   an older number therefore holds no pair.

Stop
   An abort of the job's ring, a bus error of the job or a reset stops the
   job's decodes on both list engines. The commit point of that job freezes
   in the cycle the stop is taken, and the verdicts of other jobs are
   committed as before. From that cycle no verdict of the job is committed,
   its verdicts waiting in the store or arriving later are discarded, a
   verdict of the job in the output register is withdrawn and the hit logic
   drops the candidate of the job that it holds. No hit of the job is
   written after the stop, and no size is chosen without its partner. Every
   started decode still returns exactly one verdict, which is no hit when
   its own stop ends it. Every pair the job holds is released by tag: a
   running pair at its verdict, a loaded pair that has not started without a
   start, and a pair being filled once its fill and build have returned. A
   number released without a decode is marked done in the store. Only when
   the job holds no pair, no number in the store and no candidate in the hit
   logic is its one completion written, with the count of the hits written.

The hand-off cannot deadlock. A number stays in the store until it is
committed or discarded, and a decode keeps its number there until its
verdict. Every list engine starts its hypotheses in number order, so the
hypothesis of the oldest number in the store is in one of these states:

* it has its verdict, and leaves the store once the hit logic takes it or
  at once when it is discarded;
* it is running, and its verdict comes without waiting for any other
  hypothesis;
* it is loaded, and its list engine runs no other decode, because an older
  decode would still hold its number and a younger one cannot start before
  it, so it starts as soon as the list engine takes a start;
* it is being filled, and its gather, fill and build wait only for those of
  older hypotheses and for the verdict of the older decode that last held
  its pair.

None of these waits for a younger hypothesis, so the oldest number always
leaves the store and its entry is then free for the next assignment.

gal_cons keeps, for each buffer pair, the N, K, E and rate-matching mode of
the schedule and interleaver table that it holds. Each list engine has a
schedule memory of its own, which holds the pairs of that list engine only
in four banks by record address mod 4. The bank select of a read is
registered beside the banks' output registers, so the list engine reads a
record in one cycle as before and never waits for a build. A build for the
code that its pair already holds keeps the schedule, the table and the node
count, writes the rest of the context (tag, RNTIs, list size and threshold)
and is answered 2 cycles after it is taken when no build is ahead of it. In
a search of one aggregation level and one payload size every hypothesis
after the first one in each pair keeps its pair's schedule.

Any other build passes through two stages. In stage R gal_cons_rank walks
the code's positions and then passes over them one 64-position beat a
cycle, as described below, and gal_cons_pi builds the interleaver table
beside it. In stage S gal_cons_sched takes each beat into a queue of four
beats, classifies its chunks of NodeMax positions in three pipeline stages,
and writes the beat's records in node order, up to four a cycle (one to
each bank). The rate-0 nodes above the chunk size come from
the walk's map of the chunks that hold information bits, which is ready
before the first beat. A beat with more than four records holds the
classification for a cycle or more, while the queue lets the pass run on.
The build port opens with the last beat of the rank engine's job, so the
next build enters stage R as the engine goes idle while stage S and the
table finish the one before, and the builds are answered in the order they
were taken. The encoder's mask requests keep their priority over a waiting
build, which is passed over at most once. gal_srch builds only into pairs
whose list engine does not read them, and ``gal_cons_chk`` asserts that no
schedule write meets a read of its pair.

``make test-cons`` builds every code of N = 512 with a frozen set of its
own (29,928 codes) back to back, checks each against the C model and
measures the figures below. A repetition code with E above N has the
frozen set of E = N, so it is built once for each K. The target also prints
the longest build at each N and rate-matching mode.

.. list-table::
   :header-rows: 1

   * - Figure
     - Limit
     - Measured
   * - Build taken to built, benchmark code (A = 40, E = 432)
     -
     - 23 cycles
   * - Build taken to built, any code of N = 512
     - 40 cycles
     - 33 cycles
   * - Take to next take of back-to-back builds at N = 512
     - 24 cycles
     - 17 to 22 cycles
   * - Build of the held code taken to built
     - 2 cycles
     - 2 cycles

gal_cons finds the frozen set of a code with a walk and a pass. The walk
reads the positions below N in reliability order, 64 a cycle, from a table
that holds one such list for each N from 32 to 1,024, so a code takes N/64
rows (one row for N = 32). Each entry also holds the sub-block interleaver
index of its position for that N, and a position is eligible when both lie
inside the limits set by the rate-matching mode. A count of the eligible
positions up to each lane finds the K-th eligible position and the last low
parity-check position, and a lookup in the pass table turns both into their
places in the reliability sequence. The walk also marks each chunk of
NodeMax positions that holds an information or parity-check bit, for the
schedule's rate-0 nodes above the chunk size. The pass reads the places of
64 positions a cycle and compares them with the thresholds in its third
stage. It starts in the cycle after the row that holds the K-th eligible
position has been counted, or 2 cycles after the walk reads its last row (3
when the code has a lowest-weight parity-check bit) if that is sooner, so
the rows that the walk reads behind the K-th eligible position cost no time.
gal_cons_pi builds the input interleaver table 16 pattern entries a cycle
into one working table and copies it into the pair's table in a single
cycle, so the pair keeps its previous table whole until then. Both tables
are generated from TS 38.212 by ``gal_cons_rom_gen.py``, which is committed
beside them.

LLR stage memories
~~~~~~~~~~~~~~~~~~

Each path slot has its own LLR stage memory of 8 rows of 64 LLRs (4,096
bits). An f/g step reads two rows and writes up to 64 LLRs of one row of the
same path in one cycle, which is 1,024 bits read and 512 bits written per
cycle. The ASAP7 macros (the fakeram7 and fakeregfile LEFs of the platform)
have one port of at most 256 bits, or one read and one write port of at most
64 bits, and are at least 32 rows deep. Matching the width alone would take
16 register-file macros per path, or 6 single-port macros with the two read
rows and the written row always in different macros, each macro holding
four times or more the rows that the memory needs. The memories are
therefore flip-flop arrays behind the common wrapper ``gal_ram_2r1w_flop``,
with asynchronous reads.

An f/g step passes through two stages of ``gal_tree_fg``. The first selects
the parent rows and their lanes, and the second applies f or g, writes the
child row and passes it to the next step or to gal_node. ``gal_tree_exec``
registers every step with its parent level and row addresses, so the first
stage starts from registers. The root rows of a step from the root are read
one cycle ahead. ``gal_tree_exec`` sends the read in the cycle before the
step issues and gal_rrec registers the rows, so f and g always start from
registers. The first root read of a decode goes out with the start, and the
read for a node that starts at the root goes out while the node before it
runs its list steps.

The first step of a node issues in the cycle of the previous node's last
survivors. The previous node's codeword is merged into the partial sums in
the next cycle, so the second stage reads the partial sums, not the first.
The second stage forms both sums of g, and the partial-sum bit selects one
of them. No step is issued once the decode is aborted or stopped.

Node preparation
~~~~~~~~~~~~~~~~

gal_node prepares each path's node LLRs in two or three cycles before the
node's first list step. In the cycle of an LLR beat, only the magnitudes, the
lane sums of the repetition classes and eight partial sums of the LLR sums
are formed from the node LLR ports, and all of them are registered. In the
next cycle the LLR sums are finished and the 32 magnitudes are ranked from
their registers. The parity classes load their lane tables from the ranks in
that cycle, and the ranks are registered for the RATE1 flip order. The
repetition and parity classes rank or build their codewords in a third
cycle. The first candidates therefore reach gal_sort as follows, counted
from the cycle of the node's last LLR beat with ``tree_node_go`` asserted.

.. list-table:: First candidates of a node
   :header-rows: 1

   * - Classes
     - Cycles after the last LLR beat
   * - RATE0 and RATE1
     - 3
   * - REP, TYPE1, TYPE2, TYPE5, SPC, TYPE3 and TYPE4
     - 4

Decided bits
~~~~~~~~~~~~

gal_crc keeps the decided information bits of each path in decoding order,
in 21 chunks of 8 bits. A path slot holds the chunk being filled and, for
each completed chunk, the number of the row that holds it. Every path
decides the same positions, so one group of node bits completes a chunk in
all slots at once, and each valid slot then writes its own row of that
chunk. A survivor map therefore copies 63 bits of row numbers and the 8 bits
of the open chunk from the parent slot, not 168 decided bits. At the end of
a decode the winner's rows and open chunk are read into the verdict stage,
and the positions past the open chunk read as zero.

Measured figures
~~~~~~~~~~~~~~~~

.. list-table:: ``make test-engine``, full class set
   :header-rows: 1

   * - Figure
     - Measured
     - Budget or target
   * - Benchmark decode (N = 512, K = 64, E = 432, L = 8), start to verdict
     - 367 cycles, 45 list steps
     - at most 1,300 cycles
   * - List-step loop
     - 4 to 5 cycles
     - 6 cycles
   * - Accepted start to the first candidates, benchmark code
     - 12 cycles
     - none
   * - Last survivors of a node to the first candidates of the next
     - 7.7 to 8.1 cycles mean per test, 16 at most
     - none
   * - Last survivors of the stopping node to the stop pulse, benchmark code
     - 6 cycles
     - none
   * - Queue occupancy, benchmark test
     - 2 entries at most
     - below 8
   * - Queue occupancy, every test
     - 3 entries at most
     - below 8
   * - Stop pulse to the end event
     - 7 cycles at most
     - 8 cycles
   * - Stop pulse to the verdict
     - 13 cycles at most
     - none
   * - Stop pulse to the next start, starts back to back
     - 2.5 and 2.6 cycles mean (seeds 1 and 2), 2 to 14 cycles
     - none
   * - List steps started after the stopping node
     - 2 at most
     - none
   * - Noise-only decode at the default threshold as a share of the full
       decode of the same code, engine period (start to the next start,
       the last decode to its verdict), 40 frames back to back per level,
       E = 432, 864 and 1,728
     - 45.9%, 45.0% and 37.5% (seed 1), 48.0%, 43.8% and 38.8% (seed 2)
     - at most 45%
   * - The same, each decode alone from start to verdict
     - 47.8%, 42.3% and 39.1% (seed 1), 46.0%, 47.1% and 40.4% (seed 2)
     - none

The queue figures cover every test of ``make test-engine``, including the
``abandon`` test, which decodes the benchmark code at E = 432, 864 and 1,728
with the default threshold, and the tests of random codes from N = 32 to 512.
``gal_crc_chk`` fails a run on a queue overflow, and ``gal_tree_chk`` on an
end later than 8 cycles after a stop.

The two figures of the benchmark code that name no test were read from the
event log of the ``noise`` test (seed 1, ``+EVENTLOG=1``) and hold for all
243 of its decodes and all 240 of its stops.

The ``noise`` test measures the engine alone. Its testbench holds the next
hypothesis ready, as a front end that keeps up would, and the full decode in
the denominator is measured from start to verdict. It gives every code the
repetition-mode default 0x5600, so its E = 432 decodes run at a higher
threshold than the punctured default 0x5500. The engine period at
E = 432 misses the target with both seeds. The remaining fixed cost of a
stopped decode is the 12 cycles from a start to the first candidates, about
8 cycles between nodes where the cycle count of `Decode cycle count`_
budgets the descent alone (2 cycles for a descent of one step), and 8 cycles
from the stopping node's last survivors to the next start (6 to the stop
pulse and 2 more). Most of the time between nodes is gal_node's preparation
and the two f/g stages. The 40 frames per level are a small sample, and the
frames drawn depend on the engine's timing, because the testbench draws from
one random stream every cycle, so a change of timing also changes the
sample.

Cycles per list step, from a node's first candidates to its last survivors,
over the ``cover`` test (seed 1):

.. list-table::
   :header-rows: 1

   * - Class
     - Nodes
     - List steps
     - Cycles per list step
   * - RATE0
     - 100
     - 100
     - 4.00
   * - RATE1
     - 46
     - 116
     - 4.00
   * - REP
     - 166
     - 166
     - 4.00
   * - SPC
     - 103
     - 343
     - 4.70
   * - TYPE1
     - 34
     - 34
     - 4.00
   * - TYPE2
     - 27
     - 27
     - 4.00
   * - TYPE3
     - 25
     - 158
     - 4.84
   * - TYPE4
     - 27
     - 188
     - 4.86
   * - TYPE5
     - 107
     - 107
     - 4.00

A single-step node costs 4 cycles in the loop. The parity classes take a
fifth cycle on every step after the first, in which the next pair flip is
chosen. The benchmark decode takes 367 cycles against the model's count of
341, which leaves out the verdict output.

The ``cover`` test fails unless every class at sizes 8, 16 and 32 is
decoded at every list size. The ``roots`` test decodes the four one-node
roots at every list size, and the ``ties`` and ``zero`` tests give many
candidates equal metrics.

Error rate
----------

The bit-true decoder (class mask 0x1FF, L = 8, default abandonment
threshold) is compared with a floating-point CRC-aided list decoder (L = 8, bit by bit, exact f function
and exact path metric, whole CRC checked at the end) on the same frames. The
frames carry random payloads and a random RNTI over BPSK with AWGN. The SNR
is Es/N0 of the coded bits. The float decoder takes the LLR 2r/sigma\ :sup:`2`
of each received sample r. The bit-true decoder takes
clamp(round(6r/sigma), -31, 31), so one noise standard deviation is 6 LSBs.
That scale was chosen before these runs from 3,000 frames of the N = 512
code at -7.5 and -7 dB with 3, 4, 6, 8 and 12 LSBs per sigma, where every
scale from 4 upwards gave nearly the same block error rate. The 1% point is interpolated log-linearly between the two
bracketing SNR points.

.. list-table:: ``make model-bler``, 20,000 frames per point, 0.25 dB steps
   :header-rows: 1

   * - Code
     - Bit-true 1% BLER
     - Float 1% BLER
     - Gap
     - Target
   * - N = 512, K = 64 (A = 40, E = 432)
     - -7.083 dB
     - -7.278 dB
     - 0.195 dB
     - within 0.25 dB
   * - N = 512, K = 64 (A = 40, E = 864)
     - -10.140 dB
     - -10.343 dB
     - 0.203 dB
     - within 0.25 dB
   * - N = 512, K = 64 (A = 40, E = 1,728)
     - -13.184 dB
     - -13.397 dB
     - 0.213 dB
     - within 0.25 dB
   * - N = 128, K = 40 (A = 16, E = 128)
     - -3.684 dB
     - -3.710 dB
     - 0.026 dB
     - within 0.25 dB

``make model-bler-512 MODEL_ABANDON=0`` runs the first code without the
abandonment rule. It gave -7.229 dB against the same float point, a gap of
0.049 dB, so the rule at theta 0x5500 costs 0.15 dB at aggregation level 4.
The first code is punctured and the others are in repetition mode, so only
the first depends on bits 31:16 of the threshold field. The noise-only
decode times are given in `Metric abandonment`_.

Uplink codes are compared in the same way by ``make model-bler-uci``, both
decoders at L = 8. The float decoder decodes each parity-check leaf as a
frozen bit whose value is the register bit of its own path, as the
bit-true decoder does, and checks the whole CRC of a segment at the end. The
frames carry random payloads through the model's uplink encoder, and a frame
is in error unless every payload bit of the job is returned.

.. list-table:: ``make model-bler-uci``, 20,000 frames per point, 0.25 dB steps
   :header-rows: 1

   * - Code
     - Bit-true 1% BLER
     - Float 1% BLER
     - Gap
     - Target
   * - A = 400, E\ :sub:`UCI` = 1,024 (N = 1,024, K = 411, repetition)
     - -2.653 dB
     - -2.697 dB
     - 0.044 dB
     - within 0.25 dB
   * - A = 16, E\ :sub:`UCI` = 240 (N = 256, K = 22, puncturing,
       n\ :sub:`PC`\ :sup:`wm` = 1)
     - -9.298 dB
     - -9.312 dB
     - 0.013 dB
     - within 0.25 dB

Near 1% BLER about a fifth of the bit-true errors of the A = 16 code are
wrong payloads that pass CRC6 and the parity checks (34 of 176 at -9.25 dB).
With CRC11 the A = 400 code has 1 such frame among its 81 errors at
-2.5 dB and none among its 355 at -2.75 dB.

Reference model
---------------

The reference model is plain C99 in ``dv/model``. ``gal_model.h`` declares
the bit-true decoder, and ``gal_model_dpi.svh`` holds its DPI imports.

.. list-table::
   :header-rows: 1

   * - Function
     - Result
   * - ``gal_model_decode``
     - 1 for a hit, 0 for no hit, -1 for an invalid job
   * - ``gal_model_code_params``
     - n and the rate-matching mode of (A, E), 0 or -1 for an invalid job
   * - ``gal_model_schedule``
     - the number of nodes, and up to ``max`` records (level, index, class)
       in decoding order, or -1 for an invalid job
   * - ``gal_model_frozen``
     - N, and the frozen flag of each tree position, or -1 for an invalid
       job
   * - ``gal_model_uci_decode``
     - 1 when every segment of a UCI_DECODE job is a hit, 0 when a segment
       is no hit, -1 for an invalid job
   * - ``gal_model_uci_code``
     - the segment count C, n, the rate-matching mode, and the frozen and
       parity-check flag of each tree position of the code that the
       segments share, or -1 for an invalid job

``gal_model_decode`` takes the channel LLR e\ :sub:`i` in the low 6 bits of
byte i, and the job's threshold field as the descriptor carries it, so a
value with any of bits 31:16 set is an invalid job. ``decided`` returns D
when the decode ends, and ``early_end`` is 0 for a decode that ran to its
end, 1 when every path was flagged and 2 when the abandonment rule ended it.
Payload bit i is a\ :sub:`i`. On no hit the RNTI index and the absolute
metric are -1 and the payload is 0. ``list_steps`` and ``nodes``
count the list steps and nodes executed, up to an early end. The
``class_mask`` argument is the class-enable mask of `Node classes`_, so the
RTL of this build is matched with 0x1FF.

``gal_model_uci_decode`` takes A, E\ :sub:`UCI`, L, the class-enable mask
and the job's LLR buffer, one LLR in the low 6 bits of each byte as for
``gal_model_decode``. Payload bit i is a\ :sub:`i` of the job, and the
payload is 0 unless every segment is a hit. Bit r of ``segment_pass`` is set
when segment r is a hit. ``metric0`` and ``metric1`` are the absolute
metrics of the segments' winners, and -1 for a segment without a hit or one
that the job does not have. ``list_steps`` and ``nodes`` are summed over the
segments.

``make model-test`` checks the uplink decoding of the model in two parts.
``gal_model_ucitest`` decodes codes of N = 16 and 32 with three
parity-check positions against every codeword that meets the parity-check
rule, compares the root LLRs of the 32-copy code (A = 12,
E\ :sub:`UCI` = 8,192) with saturating sums formed in the test, builds every
segment code that the ENCODE validity rule admits with E\ :sub:`r` up to
1,024, and checks the schedule counts given for uplink codes. ``uci_check.py``
decodes clean frames of the test-side encoder ``dv/py/enc_ref.py`` (py3gpp
where it has the step) for 300 random jobs with A of 12 to 1,706, every
mode, one and two segments and L = 1, 2, 4 and 8, and for the directed jobs
(32 copies at saturation, A = 12 with E\ :sub:`UCI` of 20 and 21, A = 19
with 27 and 28, the largest A and E\ :sub:`UCI`, K = E\ :sub:`r`, odd A in
one and two segments, the two one-node roots, all-zero LLRs and L = 1). A
valid job must return the exact payload with metric 0, the jobs A = 12 with
E\ :sub:`UCI` = 20 and A = 19 with 27 must be invalid, and the model's
construction and encoder must match the test side. A segment whose filler bit is sent as
1, or whose LLRs are noise, must fail the job.

With the environment variable ``GAL_MODEL_TRACE`` set to a file name, the
model appends to that file one line when a decode starts, one line per list
step and one line when it ends:

.. code-block:: text

   begin a <A> e <E> n <N> list <L> class_mask <mask> nodes <count>
   node <i> class <c> level <t> index <phi> step <s> acc <ACC> surv <slot>:<PM>:<candidate>:<flag> ...
   end hit slot <slot> rnti <r> metric <PM + ACC>
   end miss <flagged | abandoned | no_path>

An uplink decode writes the same lines for each segment, with this begin
line, and its end line names RNTI 0:

.. code-block:: text

   begin uci a <A'> e <Er> n <N> pc <nPC> wm <nPCwm> list <L> class_mask <mask> nodes <count>

``<candidate>`` is the survivor's candidate index (4 times its parent slot
plus j). ``<flag>`` is its fail flag after the step, so on the last step of a
node it includes that node's CRC update. ``ACC`` is the accumulator after the
step's minimum subtraction.

Uplink decoding
---------------

The build ``basestation`` also decodes the polar-coded uplink control
information of TS 38.212 section 6.3.1 (UCI_DECODE jobs). It is built with
``GAL_DEC_LOG_N_MAX=10`` and ``GAL_UCI_DECODE=1``, which set ``DecLogNMax``
to 10 and the package constant ``UciDecode`` to 1. Every other build has
``UciDecode`` = 0 and none of the logic of this section.

An uplink code is decoded by the list decoder of the sections above. The
f and g functions, the node classes and their list steps, the metric, the
selection and the verdict's choice of the winner are unchanged. The
uplink code differs in its construction (nmax = 10, no input interleaver,
parity-check bits), in its CRC (CRC6 or CRC11 in natural order with no RNTI),
in its rate recovery (the channel interleaver) and in having no metric
abandonment. A job of two segments is decoded as two hypotheses, one per
segment.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Mother code length N
     - 32 to 1,024 (nmin = 5, nmax = 10)
   * - Payload length A of the job
     - 12 to 1,706 bits
   * - Segments C
     - 1 or 2
   * - Segment length A'
     - ceil(A / C), at most 1,012 bits with C = 1 and 853 with C = 2
   * - CRC length L\ :sub:`CRC`
     - 6 for A of 12 to 19, 11 for A of 20 or more
   * - Code length K of a segment
     - A' + L\ :sub:`CRC`, 18 to 1,023
   * - Parity-check bits n\ :sub:`PC`
     - 3 for A of 12 to 19, otherwise 0
   * - Rate-matched length E\ :sub:`r` of a segment
     - floor(E\ :sub:`UCI` / C), K + n\ :sub:`PC` to 8,192
   * - List size L
     - 1, 2, 4 or 8, chosen per job
   * - Channel and internal LLRs, path metric, accumulator
     - as for downlink codes

A job must meet the ENCODE validity rule of the interface specification,
which admits a segment only when K + n\ :sub:`PC` <= E\ :sub:`r`. That is
enough for the construction below. In shortening mode the pre-frozen set
leaves exactly E\ :sub:`r` positions and in repetition mode all N, and in
puncturing mode, where the indices below the puncturing bound of `Frozen set`_
are frozen as well, it leaves at
least K + n\ :sub:`PC` positions for every E\ :sub:`r` from 18 to 8,192 and
every K that the rule admits.

Segmentation and filler bit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A job has C = 2 segments when A >= 1,013, or when A >= 360 and
E\ :sub:`UCI` >= 1,088, and C = 1 otherwise (TS 38.212 section
6.3.1.2.1). Both segments of a job have the same A', K and E\ :sub:`r`, so
they share one code.

Segment r takes the E\ :sub:`r` LLRs at bytes r * E\ :sub:`r` to
(r + 1) * E\ :sub:`r` - 1 of the job's LLR buffer. With C = 2 and an odd
E\ :sub:`UCI` the last byte of the buffer belongs to no segment and is not
used.

The filler bit exists only when C = 2 and A is odd. Segment 0 then carries
it as its first bit c\ :sub:`0`, with the value 0, and its payload bits
c\ :sub:`1` ... c\ :sub:`A'-1` are a\ :sub:`0` ... a\ :sub:`A'-2`. In every
other case f = 0, and segment 0 carries a\ :sub:`0` ... a\ :sub:`A'-1`. In
both cases segment 1 carries a\ :sub:`A-A'` ... a\ :sub:`A-1`, so with A odd
its payload starts at payload bit (A - 1) / 2. A one-segment job has no
filler bit, whatever its A. The filler bit is decided like any other
information bit and takes part in the CRC check (see `Uplink CRC check`_).

Uplink construction
~~~~~~~~~~~~~~~~~~~

The mother code length, the rate-matching mode, the sub-block interleaver J
and the pre-frozen set Q\ :sub:`F,tmp` are those of `Code construction`_,
with K and E\ :sub:`r` of the segment in place of K and E and with
nmax = 10 in place of 9. Then:

1. The reliability sequence of TS 38.212 Table 5.3.1.2-1, restricted to
   indices below N and with Q\ :sub:`F,tmp` removed, gives the information
   set Q\ :sub:`I` as its K + n\ :sub:`PC` most reliable indices. Every other
   index is frozen.
2. n\ :sub:`PC`\ :sup:`wm` = 1 when n\ :sub:`PC` = 3 and
   E\ :sub:`r` - K + 3 > 192, and 0 otherwise.
3. The n\ :sub:`PC` - n\ :sub:`PC`\ :sup:`wm` least reliable indices of
   Q\ :sub:`I` are parity-check positions.
4. When n\ :sub:`PC`\ :sup:`wm` = 1, one more parity-check position is taken
   from the K most reliable indices of Q\ :sub:`I`. It is the index i with
   the fewest ones in its binary form (the lowest row weight
   2\ :sup:`w(i)`), and among equal weights the most reliable one.
5. The remaining K indices of Q\ :sub:`I` are the data positions.

With n\ :sub:`PC`\ :sup:`wm` = 1 the third least reliable index of
Q\ :sub:`I` is therefore a data position, and the weight-chosen
parity-check position can lie between any two data positions.

No input interleaver is applied (iIL = 0), so c\ :sub:`k` is placed at the
k-th data position in ascending order and the decoding order of the
information bits is their natural order. These are the rules by which the
encoder places its bits (Uplink encoder, sections Frozen set and u vector),
and gal_cons builds the same positions for both.

Parity-check register
~~~~~~~~~~~~~~~~~~~~~

The parity-check bits follow the five-bit cyclic register y\ :sub:`0` ...
y\ :sub:`4` of TS 38.212 section 5.3.1.2. It starts at zero. At each
position i from 0 to N - 1, frozen positions included, it is first rotated
(y\ :sub:`0` takes y\ :sub:`1`, y\ :sub:`1` takes y\ :sub:`2` and so on, and
y\ :sub:`4` takes the old y\ :sub:`0`). Then a parity-check position has
u\ :sub:`i` = y\ :sub:`0`, a data position XORs its bit into y\ :sub:`0`,
and a frozen position leaves the register as it is. A parity-check bit is
never folded into the register. Unrolled, the parity-check bit at position
i is the XOR of the data bits at the positions j < i with j mod 5 = i mod 5.

Each path slot holds its own register, which is part of the path state. At
the start of a decode the register of slot 0 is zero, and a survivor
inherits its parent's register with the rest of the slot state.

The register is advanced once per node, after the node's last list step,
from the u bits that each survivor decided for the node. Over a node of S
positions starting at position b, the register first rotates by S mod 5,
and then each data bit at local index k (position b + k) is XORed into one
register bit:

  y'\ :sub:`i` = y\ :sub:`(i + S) mod 5` XOR (XOR of u\ :sub:`b+k` over the
  data positions b + k of the node with (k + 1 - S) mod 5 = i)

Here and below, x mod 5 is the remainder from 0 to 4, also for a negative
x.

This is exactly S single-position steps, because a data bit folded at
position b + k has been rotated S - 1 - k more times by the end of the node.
Every class obeys it, whatever its size. The u bits of a node are those of
its final codeword (u = x F\ :sup:`(x)t`), and every codeword that a class
decides has zero u bits at the node's frozen positions, so folding every u
bit of a node other than a parity-check leaf gives the same register as
folding only its data bits. A RATE0 node only rotates the register.

A parity-check leaf at position b rotates the register by one and folds
nothing. Its bit is the y\ :sub:`0` that results.

Take the code A = 12, E\ :sub:`UCI` = 24 (N = 32, K = 18, shortening,
n\ :sub:`PC` = 3, n\ :sub:`PC`\ :sup:`wm` = 0). Its data positions are 3, 5
to 7, 9 to 15 and 17 to 23, and its parity-check positions are 4, 8 and 16.
Its schedule starts with a REP node of 4 positions at 0, a parity-check leaf
at 4, an information leaf at 5, a RATE1 node of 2 positions at 6 and a
parity-check leaf at 8. For a path that decides u\ :sub:`3` = 1,
u\ :sub:`5` = 0, u\ :sub:`6` = 1 and u\ :sub:`7` = 1:

.. list-table::
   :header-rows: 1

   * - Node
     - S
     - Rotation
     - Folded bits
     - y\ :sub:`0` ... y\ :sub:`4` after the node
   * - REP at 0
     - 4
     - 4
     - u\ :sub:`3` into y\ :sub:`0`
     - 1 0 0 0 0
   * - parity-check leaf at 4
     - 1
     - 1
     - none, u\ :sub:`4` = y\ :sub:`0` = 0
     - 0 0 0 0 1
   * - information leaf at 5
     - 1
     - 1
     - u\ :sub:`5` into y\ :sub:`0`
     - 0 0 0 1 0
   * - RATE1 at 6
     - 2
     - 2
     - u\ :sub:`6` into y\ :sub:`4`, u\ :sub:`7` into y\ :sub:`0`
     - 1 1 0 0 1
   * - parity-check leaf at 8
     - 1
     - 1
     - none, u\ :sub:`8` = y\ :sub:`0` = 1
     - 1 0 0 1 1

Both parity-check bits agree with the unrolled form (u\ :sub:`4` has no data
bit below it at a position of 4 mod 5, and u\ :sub:`8` = u\ :sub:`3`). For a
node of 8 positions the rotation is 3 and the data bit at local index k goes
into y\ :sub:`(k + 3) mod 5`. The register 1 0 1 1 0 ahead of a node at
positions 16 to 23 with u\ :sub:`19` = 1, u\ :sub:`21` = 1, u\ :sub:`22` = 0
and u\ :sub:`23` = 1 becomes 0 1 1 1 1.

Uplink schedule
~~~~~~~~~~~~~~~

The schedule is built as in `Schedule`_, with one more class. A parity-check
position is a leaf of class PCHECK (code 9 of ``gal_node_class_e``), which
is emitted whatever the class-enable mask. A node that holds a parity-check
position is never emitted at a level above 0, so the visit descends to every
parity-check position, and the nodes beside that path are classified by the
usual rules from their frozen and data positions. Each parity-check bit is
therefore a single-bit leaf of its own, and every other node holds only
frozen and data positions. A schedule holds up to N = 1,024 records.

The root of an uplink code is one node only at N = 32, which needs
K <= 32, and never in a code with parity-check bits, whose PCHECK leaves are
nodes of their own. Exactly two jobs give one. A = 20 with
E\ :sub:`UCI` = 32 (K = 31, repetition) has an SPC root, and A = 21 with
E\ :sub:`UCI` = 32 (K = 32) a RATE1 root.

Parity-check leaf
~~~~~~~~~~~~~~~~~

A PCHECK leaf is decoded as a frozen bit whose value is the path's register
bit. It takes one list step with one candidate, j = 0, per path. The
candidate's bit is v = y\ :sub:`0` of the path's register after the leaf's
rotation, and its increment is M(v) over the leaf LLR y, which is \|y\| when
v != h(y) and 0 otherwise. With y = 0 the increment is 0 for either value.
The leaf's codeword bit and u bit are both v, and v enters the partial sums
like any decided bit. Its bit is not an information bit, so it is neither
sent to the CRC check nor kept among the decided bits. For the reliability
sum the leaf counts as a frozen leaf, although uplink codes make no use of
it.

The leaf's list step needs the register advanced over the node just before
it, and that node's survivors can settle in the cycle before the step.
gal_tree therefore keeps the registers beside the partial sums and moves
them with each survivor map, because gal_crc runs behind the engine and
cannot supply them in time.

Uplink CRC check
~~~~~~~~~~~~~~~~

The information bits of a path are checked in decoding order, which for an
uplink code is the natural order c\ :sub:`0` ... c\ :sub:`K-1`. The CRC
generators are those of TS 38.212 section 5.1:

* g\ :sub:`CRC6`\ (D) = D\ :sup:`6` + D\ :sup:`5` + 1
* g\ :sub:`CRC11`\ (D) = D\ :sup:`11` + D\ :sup:`10` + D\ :sup:`9` +
  D\ :sup:`5` + 1

The CRC of a segment is computed over its A' bits, the filler bit included,
with no leading ones and no RNTI mask. Its parity bits p\ :sub:`0`,
p\ :sub:`1` and so on are the coefficients of the remainder from its highest
power down (p\ :sub:`0` stands for D\ :sup:`5` in CRC6 and D\ :sup:`10` in
CRC11), and c\ :sub:`A'+m` = p\ :sub:`m`. Each path
holds an L\ :sub:`CRC`-bit state S, with bit d standing for the coefficient
of D\ :sup:`d`, and a mismatch bit X.

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - Decode start
     - S = 0 and X = 0
   * - Payload bit c\ :sub:`i` decided as 1 (i < A')
     - S = S XOR col(i), where col(i) = D\ :sup:`K-1-i` mod g(D)
   * - Filler bit c\ :sub:`0` decided as 1 (segment 0 with f = 1)
     - X = 1, in addition to the update above
   * - CRC bit c\ :sub:`A'+m` decided (m < L\ :sub:`CRC`)
     - X = 1 when the bit differs from bit L\ :sub:`CRC` - 1 - m of S
   * - Last CRC bit c\ :sub:`K-1` applied
     - the path is flagged when X = 1

In natural order every CRC bit follows every payload bit, so S is complete
when the first CRC bit arrives. A path is flagged only at the last CRC bit,
never earlier, so the flag and the early end depend only on the node that
holds c\ :sub:`K-1`. That node is the one holding the highest data
position. The flag is sticky and a survivor inherits it, as for downlink
codes.

The bits of a node are applied in ascending u index after the node's last
list step, to its survivors, and only the bits of data positions are
applied. When, after that update, every valid path is flagged, the decode
ends at once with no hit, as in `Distributed CRC check`_. The metric
abandonment rule is off for uplink codes. A UCI_DECODE job carries no
threshold, gal_crc takes theta = 0, and a decode ends early only on its
flags.

Uplink rate recovery
~~~~~~~~~~~~~~~~~~~~

The E\ :sub:`r` LLRs of a segment reach the decoder in received order as
f\ :sub:`0` ... f\ :sub:`Er-1`, each in the byte format of the DECODE LLR
buffer and sign-extended from 6 to 8 bits. The channel deinterleaver turns
them into the rate-matched LLRs e\ :sub:`0` ... e\ :sub:`Er-1`, which then
go through bit selection and sub-block deinterleaving as in `Rate
recovery`_, at N up to 1,024.

The channel interleaver of TS 38.212 section 5.4.1.3 (iBIL = 1) uses the
smallest T with T(T + 1)/2 >= E\ :sub:`r`, which is at most 128. Its
triangle has T rows, and row i has the T - i cells (i, 0) to
(i, T - 1 - i). Cell (i, j) holds e\ :sub:`k` with
k = iT - i(i - 1)/2 + j when k < E\ :sub:`r` and is empty otherwise, so the
rows hold e\ :sub:`0`, e\ :sub:`1` and so on in order. The cells are sent
column by column, j from 0 to T - 1 and within a column i from 0 up, and
the empty cells are skipped. In a column k grows with i, so the filled
cells of column j are its rows 0 to h\ :sub:`j` - 1. The deinterleaver
therefore takes

  e\ :sub:`k` = f\ :sub:`r`, with r = h\ :sub:`0` + ... + h\ :sub:`j-1` + i,

for the cell (i, j) of k. For E\ :sub:`r` = 8, T = 4 and the rows hold
e\ :sub:`0` to e\ :sub:`3`, e\ :sub:`4` to e\ :sub:`6` and e\ :sub:`7`. The
columns have 3, 2, 2 and 1 filled cells, and the received order is
e\ :sub:`0`, e\ :sub:`4`, e\ :sub:`7`, e\ :sub:`1`, e\ :sub:`5`,
e\ :sub:`2`, e\ :sub:`6`, e\ :sub:`3`.

gal_rrec stages one segment of up to 8,192 LLRs in a memory that is written
in received order and read in row order, that is in ascending k. Both sides
move 16 LLRs a cycle. A write cycle takes up to 16 consecutive received
LLRs, and a read cycle returns e\ :sub:`16b` ... e\ :sub:`16b+15`, the
aligned group that a DECODE gather beat of the same bytes would carry (the
last group holds fewer when 16 does not divide E\ :sub:`r`). Each column
boundary that a write group crosses, and each row boundary that a read group
crosses, may cost one more cycle, and no other stall is allowed. A group near
the end of the triangle can cross several, because the last columns and rows
are short. There are fewer than T boundaries of each kind, so writing a
segment takes at most ceil(E\ :sub:`r`/16) + T cycles and reading it as
many. The memory holds one segment, so the writes of the next segment
wait until the last group of the one before has been read.

The groups read out feed the bit selection of `Rate recovery`_ unchanged.
In repetition mode e\ :sub:`k` is added into y\ :sub:`k mod N` in ascending
k, with saturation to -127 to 127 after every addition. A root position can
take up to 32 copies (A = 12 with E\ :sub:`UCI` = 8,192 gives N = 256 and
E\ :sub:`r` = 8,192). The order of the additions is that of the
deinterleaved sequence, not the received order, and because of the
saturation it is part of the definition. Puncturing gives y\ :sub:`m` = 0
for m < N - E\ :sub:`r`, shortening gives y\ :sub:`m` = +127 for
m >= E\ :sub:`r`, and y\ :sub:`m` is placed at tree position J(m), whose
formula holds at N = 1,024 with N/32 = 32 positions per sub-block.

Deinterleaver staging memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``gal_rrec_deint`` implements the channel deinterleaver of `Uplink rate
recovery`_ for one segment at a time. In this section E is the segment's
E\ :sub:`r`, and cell (i, j) is a cell of that section's triangle.

The staging memory is 16 banks of one channel LLR per word, each behind
``gal_ram_1r1w`` with 576 words for E up to 8,192 (T up to 128). Cell (i, j)
is placed in bank (i + j) mod 16 at address S(T - i - 1) + floor(j / 16),
where S(v) is the sum of ceil(x / 16) over x = 1 to v, which is
(q + 1)(8q + r) for v = 16q + r. A row of length x then takes the addresses
S(x - 1) to S(x) - 1 of every bank. Any 16 consecutive cells of a column or
of a row lie in 16 different banks, so a cycle writes or reads up to 16
cells with no bank conflict. A write cycle stops at the end of a column and
a read cycle at the end of a row.

T and the last row come from two binary searches of 7 steps each over a
constant table of t(t + 1)/2. T - 1 is the largest t with t(t + 1)/2 < E.
With d = T(T + 1)/2 - E empty cells and p the largest t with
t(t + 1)/2 <= d, the last row that holds an LLR is i\ :sub:`0` = T - 1 - p,
and it holds j\ :sub:`0` = p + 1 - (d - p(p + 1)/2) of them. The column
heights are then h\ :sub:`j` = min(T - j, i\ :sub:`0` + 1) when
j < j\ :sub:`0`, and min(T - j, i\ :sub:`0`) otherwise.

.. list-table:: Ports of ``gal_rrec_deint``
   :header-rows: 1

   * - Port
     - Meaning
   * - ``seg_valid``, ``seg_ready``, ``seg_e``, ``seg_first``
     - segment request: E (1 to 8,192) and the lane of its first LLR in the
       first beat, which is the byte address of that LLR modulo 16
   * - ``in_valid``, ``in_ready``, ``in_llr``, ``in_count``, ``in_last``,
       ``in_err``
     - received stream: the first beat has its LLRs in lanes ``seg_first``
       to ``in_count`` - 1, every later beat in lanes 0 to ``in_count`` - 1,
       and the beat that completes E is flagged last
   * - ``out_valid``, ``out_ready``, ``out_llr``, ``out_count``,
       ``out_last``, ``out_err``
     - deinterleaved stream in the format of the gather stream, 16 LLRs a
       beat but for the last. ``out_err`` is 1 on every beat of a segment
       whose received beats include one with ``in_err``.

The walk of the columns starts once both searches are done, and up to two
received beats wait in the meantime. The read-out starts 4 cycles after the
last column is written. A read takes up to 16 LLRs of one row and reaches
the output window 4 cycles later. The window has 64 slots, and a read is
issued only for the LLRs that fit in the slots not yet held or in flight,
counting the beat that leaves in the same cycle. Four whole reads in flight
fill the window, so the read-out returns 16 LLRs a cycle between row ends
while the output is taken. A row that ends off a multiple of 16 leaves part
of a beat in the window, and the read that follows is then cut short to the
room beside it, which puts the reads back in step with the output beats.
The memory holds one segment, and the next request is taken after the last
beat of the read-out.

.. list-table:: Front end of one segment with its first LLR in lane 0, no input gaps and no backpressure (``make test-rrec-deint``)
   :header-rows: 1

   * - E
     - T
     - Beats
     - Received (cycles)
     - Received stalls
     - Column boundaries
     - Read-out (cycles)
     - Read-out limit
     - Read-out stalls
     - Row boundaries
     - Front end (cycles)
     - Budget
   * - 100
     - 14
     - 7
     - 24
     - 3
     - 12
     - 11
     - 21
     - 4
     - 11
     - 48
     - 82
   * - 500
     - 32
     - 32
     - 58
     - 13
     - 29
     - 45
     - 64
     - 13
     - 23
     - 115
     - 168
   * - 1,024
     - 45
     - 64
     - 95
     - 18
     - 42
     - 86
     - 109
     - 22
     - 38
     - 195
     - 258
   * - 2,000
     - 63
     - 125
     - 164
     - 26
     - 60
     - 164
     - 188
     - 39
     - 55
     - 342
     - 416
   * - 4,096
     - 91
     - 256
     - 303
     - 34
     - 86
     - 317
     - 347
     - 61
     - 74
     - 634
     - 734
   * - 8,192
     - 128
     - 512
     - 584
     - 59
     - 120
     - 609
     - 640
     - 97
     - 110
     - 1,207
     - 1,320

The received span runs from the first received beat taken to the last, and
its stalls are the cycles in it in which ``in_ready`` is low, leaving out
the wait for the two searches. The read-out runs from the first beat out to
the last, and its stalls are the cycles in it without a beat. Its limit is
the bound of `Uplink rate recovery`_. A boundary is counted when a column or
row starts strictly inside an aligned group of 16 LLRs, in received order
for the columns and in row order for the rows. The front end runs from the
first received beat taken to the last beat out, and its budget is
2 x beats + 2T + 40. The budget also covers the rest of gal_rrec's fill
behind the deinterleaver, which the table leaves out. A first beat that
starts mid-beat can add one beat to the budget and adds no cycle. Over the 422
segments of each of seeds 1 to 3 the smallest margin is 20 cycles, at E = 1.

Uplink verdict and payload
~~~~~~~~~~~~~~~~~~~~~~~~~~

After the last node the winner is the valid unflagged path with the lowest
PM, ties to the lower slot, as in `Verdict`_. The verdict of a segment
carries the hit flag and the winner's absolute metric PM + ACC. It names no
RNTI, and its RNTI index and DCI payload fields are 0. A segment whose
decode ends with every path flagged, or with no valid unflagged path, is no
hit.

The payload of a segment is the winner's c\ :sub:`f` ... c\ :sub:`A'-1`,
P = A' - f bits (at most 1,012), where f = 1 for segment 0 of a job with a
filler bit and f = 0 otherwise. It does not travel in the verdict. For a hit
gal_crc sends it ahead of the segment's verdict in B = ceil(P/64) beats of
64 bits, in ascending beat order and at most one beat a cycle. Bit q of beat
b is c\ :sub:`f+64b+q`, and the bits past the payload in the last beat are
0. A no-hit segment sends no beat. For A = 200 in one segment, P = 200 and
B = 4.

Bit q of segment r's payload is payload bit a\ :sub:`o+q` of the job, with
o = 0 for segment 0 and o = A - A' for segment 1 (A/2 for even A and
(A - 1)/2 for odd A). The job's payload is returned only when every segment
is a hit. The result record and the statuses are given in the interface
specification.

Uplink decode cycle count
~~~~~~~~~~~~~~~~~~~~~~~~~

The count of `Decode cycle count`_ applies unchanged. A PCHECK leaf counts
as a leaf of one list step, and a descent from the root of N = 1,024 starts
with level 9, which takes 8 cycles for its 512 LLRs. The count runs from the
start of a decode with the root LLRs resident to its last list step, and
excludes the verdict and the payload beats. The counts below were made from
the schedules of the uplink construction by these rules. None of them has
been measured on the RTL.

.. list-table:: Uplink code N = 1,024, K = 211 (A = 200), E\ :sub:`UCI` = 1,024 (repetition, nothing repeated)
   :header-rows: 1

   * - L
     - Nodes
     - List steps
     - Cycles
     - Target, start to verdict
   * - 8
     - 45
     - 120
     - 887
     - 2,600
   * - 4
     - 45
     - 76
     - 623
     -
   * - 1 and 2
     - 45
     - 50
     - 467
     -

.. list-table:: Schedule of that code by class (L = 8)
   :header-rows: 1

   * - Class
     - Nodes
     - List steps
   * - RATE0
     - 10
     - 10
   * - RATE1
     - 4
     - 28
   * - REP
     - 11
     - 11
   * - SPC
     - 5
     - 35
   * - TYPE1
     - 1
     - 1
   * - TYPE2
     - 2
     - 2
   * - TYPE3
     - 2
     - 20
   * - TYPE4
     - 1
     - 4
   * - TYPE5
     - 9
     - 9

The descents take the remaining 167 cycles. The other codes that the
targets and tests name count as follows at L = 8:

.. list-table::
   :header-rows: 1

   * - A
     - E\ :sub:`UCI`
     - N
     - K
     - Mode
     - n\ :sub:`PC`\ :sup:`wm`
     - Nodes
     - List steps
     - Cycles
   * - 400
     - 1,024
     - 1,024
     - 411
     - repetition
     - 0
     - 53
     - 207
     - 1,433
   * - 1,012
     - 1,087
     - 1,024
     - 1,023
     - repetition
     - 0
     - 32
     - 224
     - 1,472
   * - 1,706
     - 16,385
     - 1,024
     - 864
     - repetition
     - 0
     - 49
     - 279
     - 1,853 per segment
   * - 16
     - 240
     - 256
     - 22
     - puncturing
     - 1
     - 21
     - 27
     - 225
   * - 12
     - 8,192
     - 256
     - 18
     - repetition
     - 1
     - 22
     - 26
     - 222
   * - 12
     - 21
     - 32
     - 18
     - shortening
     - 0
     - 13
     - 24
     - 181

The codes with parity-check bits have 3 PCHECK leaves each. The first node
of the A = 200 code is a RATE0 node of 128 positions, so the note of `Decode
cycle count`_ on the metric sum of a RATE0 node of more than 64 LLRs applies
to uplink codes too.

Uplink encoding
---------------

Uplink control encoding is defined bit-exactly in the uplink encoder chapter
(``doc/encoder.rst``).
