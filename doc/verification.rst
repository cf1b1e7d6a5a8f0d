Verification
============

The design is checked by self-checking simulation against one bit-true C
reference model, by line, branch and functional coverage of those runs, by
SymbiYosys proofs of the units whose ordering and ownership rules simulation
checks least well, and by a table of one-line RTL mutants. Every check runs
in CI through ``.ci/run``, which calls the make targets below.

Testbenches
-----------

The top-level testbench (``dv/tb/``) drives ``gal_top`` through a host model
that writes registers and descriptors and services the interrupt, an AXI4
memory model with random latency, backpressure and reordered read data, and
a demapper that fills control regions with quantized AWGN LLRs. Expected
values come from the C model (``dv/model/``, called through DPI) and from
py3gpp with the steps that py3gpp 0.6.0 lacks written from TS 38.212 in
``dv/py/``. gal_cons, gal_crc, gal_dma, gal_enc, gal_host, gal_rrec,
gal_sort and gal_srch have testbenches of their own, and gal_tree, gal_node,
gal_sort and gal_crc are tested together in gal_engine, the wrapper of one
list engine (``dv/unit/engine``), step for step against the model's trace. Each decode
must also end in gal_crc as it ends in the model: after its last node, on its
flags or on the abandonment rule.

The checkers in ``dv/chk/`` hold the handshake, FIFO and invariant
assertions, among them the three invariants of the decoder: the survivors
are the L lowest metrics under the tie rule, every surviving path has zero
frozen bits and a re-encoded codeword that agrees with its decisions, and no
hit leaves without a full CRC and RNTI match. Each unit's checker is bound
into the testbench of its unit and into the top-level testbench. The AXI4
and AXI4-Lite protocol checkers, gal_axi_chk and gal_axil_chk, are
instantiated in the top-level testbench on the ports of ``gal_top``, and
gal_axi_chk is also bound into gal_dma in its own testbench. gal_axil_chk
checks the testbench's register accesses as well as the block's responses.
``make gate-decode`` builds the top-level testbench against netlists with the
two port checkers only, because the bound checkers read signals inside the
units.

Every build uses ``--x-initial unique --x-assign unique`` and every run
``+verilator+rand+reset+2`` with a fixed seed, so state that the reset does
not set starts random. A test prints one ``TEST <name> PASS|FAIL`` line, and a
run that ends without one fails. Tests that fail and stay in the suite are
named in ``dv/known_failures.txt`` and reported without failing ``make
test``. A listed test that did not run fails it.

Corner cases
------------

The corner cases of the requirements are tested at the top level, where
every verdict is compared with the C model's and every hit record field by
field. The block has one clock and one reset, so the reset cases are those
of ``rst_n``. One test is selected with ``make test-top TB_TESTS=<name>``.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Case
     - Test
     - Asserts
   * - L = 1
     - ``decode_l1``, ``decode_full_l1``
     - clean and noisy frames at L = 1 give the model's verdict, metric and
       payload, and every class at node sizes 8, 16 and 32 is decoded as the
       model decodes it
   * - root that is one special node
     - ``decode_full_root``, ``corner_zero_rule``
     - the four N = 32 codes whose schedule is one node, at every list size
       with clean, noisy, erased and equal-magnitude LLRs, give the model's
       result. ``corner_zero_rule`` decodes them with the abandonment rule
       on, as it decodes the other codes of ``decode_class_cover``
   * - erased LLRs
     - ``decode_zero_llr``, ``decode_full_zero``, ``corner_zero_rule``
     - all-zero LLRs give the model's verdict, and a decode without a hit
       leaves the result buffer unwritten. ``corner_zero_rule`` adds erased
       LLRs under the default threshold, frames with a run of 10% to 35% of
       their LLRs erased at every list size, thresholds of 0x0001_0001 and
       0xFFFF_FFFF, and a two-size search of an erased control region with
       a candidate at every level. With every LLR erased, each of these
       decodes ends on its CRC flags without a hit, with the rule or
       without it, so only the frames with an erased run can show the rule
       at work
   * - repetition combining at saturation
     - ``decode_rep_sat``, ``decode_full_rep_sat``, ``corner_rep_order``
     - codes with two to nineteen copies of each bit (all but one of them
       four or more), with LLRs at +31 and -32 and some signs flipped, give
       the model's verdict and metric. ``corner_rep_order`` takes codes
       with seven to 32 copies whose sums saturate on one side and then
       turn, so that the recovered LLR is right only when every addition
       saturates in ascending order, and gives the model's verdict and
       metric at every list size
   * - abort during a search
     - ``search_abort``, ``search_abort_phases``, ``corner_abort_sizes``
     - an abort in the list fetch, gather, decode, hit write and completion
       write, and with jobs decoding, staged, held and unread, gives one
       completion per job, no hit write 16 cycles after the abort and none
       after the completion, and exact hits in the searches that follow.
       ``corner_abort_sizes`` aborts a two-size search with the default
       threshold at a random point, at every list size, and its hit
       records must be the first ones of the reference
   * - one CCE set under two sizes with a single hit
     - ``search_two_sizes``, ``search_size_repeat``, ``corner_two_sizes``
     - a DCI planted at one size gives one hit of that size at every level,
       including sizes 40 and 100 at AL1 where 100 does not fit, and a
       codeword that passes at both sizes, with equal metrics, gives one
       hit of the first size. ``search_two_sizes`` runs at L = 8 with one
       RNTI, and ``corner_two_sizes`` at L = 1, 2 and 4 with four RNTIs,
       with the default threshold and without
   * - reset with no traffic
     - ``reg_access``, ``reset_first_access``, ``corner_reset_async``
     - every register returns to its reset value, and the AXI4-Lite ready
       outputs rise no earlier than the third edge after ``rst_n`` rises.
       ``corner_reset_async`` also resets with a pulse shorter than a
       cycle between two clock edges
   * - reset in mid-traffic
     - ``reset_traffic``, ``search_reset``, ``reset_quiet``,
       ``reset_encode``, ``corner_reset_async``
     - a reset with decodes and searches running, and with a two-segment
       encode in its payload read, construction, first or last codeword
       write, leaves no read or write of a job from before it, and the jobs
       of every kind that follow complete exactly. ``reset_quiet`` and
       ``reset_encode`` also hold every valid and ready output of both AXI
       ports and ``irq`` low from the reset to the edge at which the block
       leaves it, with ``irq`` high before the reset in ``reset_quiet``.
       ``corner_reset_async`` lowers ``rst_n`` between clock edges, for less
       than a cycle or for several, and checks those outputs low before the
       next edge
   * - access in the first cycle after reset
     - ``reset_first_access``, ``reset_traffic``, ``search_reset``,
       ``reset_quiet``, ``reset_encode``, ``corner_reset_async``
     - a read presented as ``rst_n`` rises returns the reset value (ID,
       JOBS_DONE, IRQ_STATUS, STATUS), and a write presented then takes
       effect (COAL_TIMER). In ``corner_reset_async`` the AXI4-Lite ready
       outputs rise at exactly the third edge, and a read and a write
       presented at the release or after any of the first three edges,
       the second one being the edge at which the block leaves reset, are
       accepted at the fourth edge and take effect
   * - survivors are the L lowest metrics under the tie rule
     - ``gal_sort_chk`` (``a_lowest``, ``a_rule``), in every test
     - after each list step there are min(L, valid candidates) survivors,
       each ahead of every candidate left out by metric and then by
       candidate index, in slots from 0 in ascending candidate index
   * - no frozen bit, and a codeword that re-encodes from the decisions
     - ``gal_node_chk`` (``a_bits_consistent``), in every test
     - for every valid path at the end of a node, the u bits outside the
       class's information set are 0 and their polar transform equals the
       path's codeword of the node
   * - no hit without a full CRC and RNTI match
     - ``gal_crc_chk`` (``a_hit_crc``, ``a_hit_rnti_left``), in every
       test, and the hit comparison of every decode and search
     - the winner's 24 CRC bits equal the CRC24C of its payload masked with
       the reported RNTI, that RNTI is still in the winner's mask, and every
       hit record of a top-level test equals the model's

An assertion of a bound checker that fails stops the simulation, so the
test ends without its result line and fails.

The rules of the interface chapter on ordering, aborts, completions,
coalescing and requests that meet in one cycle are tested at the ports
alone, with expected values from the interface chapter and the C model.
Register writes that must meet an event of the block are swept over a range
of cycles around it, and the test fails unless the sweep reached the same
edge from both sides.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Case
     - Test
     - Asserts
   * - abort with a descriptor read in flight
     - ``abort_in_flight``
     - a good, a malformed and a failing descriptor whose read is in flight
       at the ABORT write complete with STATUS_ABORTED, STATUS_BAD_DESC and
       STATUS_DESC_FETCH and their tags, the descriptors behind them up to
       the abort tail complete unread with tag 0 and cycles 0 in ring order,
       the aborted DECODE reads no LLR, a write of 0 to ABORT and the
       clearing of ENABLE leave the abort running, and ring base and size
       writes answer SLVERR while it runs
   * - abort behind a full completion ring
     - ``abort_tail_moves``
     - a record queued before the ABORT keeps its status and ABORT reads 1
       until it is written, descriptors published past the abort tail are
       read only after the abort ends, and a second ABORT moves the abort
       tail over them
   * - completion write that fails again on its retry
     - ``cpl_retry``
     - no completion write is issued while STATUS.FATAL is 1, clearing
       IRQ_STATUS.FATAL alone starts no retry, a retry that fails sets both
       FATAL bits again and leaves CPL_TAIL and JOBS_DONE, the good retry
       writes the kept record with phase 0 first, and the records of a ring
       aborted meanwhile follow the ones queued before them
   * - interrupt timing
     - ``coal_exact``
     - ``irq`` rises exactly four edges after the write response that
       brings the pending count to COAL_COUNT, and exactly COAL_TIMER plus
       four edges after the response of a lone record, and a CPL_HEAD write
       that consumes nothing restarts the timer. CPL_TAIL advances at the
       edge after the response, which passes gal_dma's registered output
       (Interface chapter, section Completion ring)
   * - index writes as the block moves the other index
     - ``index_race``
     - a CPL_HEAD write swept across the edge at which a record's response
       advances CPL_TAIL, and a RING_TAIL write swept across the edge at
       which a descriptor's last beat advances RING_HEAD, both take effect
   * - RING_TAIL moved back over a descriptor
     - ``tail_back``
     - the descriptor being read still completes, RING_HEAD advances by one
       and the ring then fetches the (RING_TAIL - RING_HEAD) mod
       2\ :sup:`RING_SIZE` descriptors that this arithmetic gives, each once.
       Every assertion stays on. gal_host_chk lets RING_HEAD move by one for
       each descriptor whose read ends or whose abort completion is taken,
       and otherwise only to 0 on a RING_SIZE write. A read descriptor must
       have been published by the RING_TAIL of the cycle in which its read
       was chosen, a skipped one must lie before the abort tail, and an
       abort ends with RING_HEAD at the abort tail
   * - ENABLE cleared during a read
     - ``enable_clear``
     - the descriptor in flight is held, dispatched and decoded, nothing more
       is fetched until ENABLE is set again, and ring base and size writes
       while ACTIVE and completion ring writes while not IDLE answer SLVERR
       and change nothing
   * - fetch order
     - ``fetch_order``
     - rings are read lowest number first among those enabled, not empty and
       not holding a descriptor, one 64-byte read at a time, and STATUS is 0
       with jobs held and RUN 0
   * - slot reuse and the smallest rings
     - ``slot_reuse``
     - a slot overwritten as soon as RING_HEAD has passed it does not change
       its held job, on rings and a completion ring of two entries
   * - overlapping register accesses
     - ``lite_overlap``
     - a read completes while a write response waits and the reverse, and
       a read taken at the same edge as a write returns the value from
       before it
   * - engine busy flags
     - ``busy_flags``
     - STATUS.ENC_BUSY and STATUS.DEC_BUSY are each seen during their own
       engine's job and never during the other's, and neither is set by a
       held job
   * - malformed fields left out of ``bad_desc``
     - ``bad_desc_fields``
     - 35 more malformed descriptors (upper bits, alignments, reserved bytes
       and counts of each opcode), a candidate list that ends exactly at
       cce_count 256 runs, and a 64-candidate list whose last candidate is
       out of range writes no hit
   * - completion record fields
     - ``cpl_fields``
     - reserved bits are 0, cycles lies within the bounds set by the bus
       events of the job, a CPL_SIZE write in a phase-0 pass restarts the
       phase at 1 and keeps JOBS_DONE, and a RING_SIZE write sets a moved
       RING_HEAD back to 0
   * - reset asserted mid-cycle
     - ``reset_async``
     - every valid and ready output of both AXI ports and ``irq`` is low
       0.1 ns after ``rst_n`` falls in the middle of a cycle with a read
       address, a write or ``irq`` high, and every AXI4-Lite ready rises
       exactly at the third edge after ``rst_n`` rises
   * - ABORT at the offer and at the done of a DECODE
     - ``abort_sweep``
     - an ABORT 0 to 7 cycles after RUN gives STATUS_ABORTED and no hit, and
       an ABORT swept over the end of a DECODE gives one completion each,
       STATUS_ABORTED or STATUS_OK with its hit

Two list engines
----------------

The shipped build has two list engines, and ``make test-top`` runs at that
build. The build ``engine1`` (``LAYOUT_BUILD=engine1``) has one list engine
and must lint, pass the unit and top-level tests and give the figures of the
one-engine design. This section gives the checks and targets, and the
README gives the measured figures and the known issues.

Bound checkers
~~~~~~~~~~~~~~

``gal_srch_chk`` checks the hand-off rules of the Decoder algorithm chapter
(section Hypothesis hand-off) for each list engine on its own, on that list
engine's start, end, abort and verdict handshakes and its two buffer pairs.
It also checks the assignment rule of that section. The checker keeps its own
record of which pairs are free, ended, refilled ahead of a verdict or waiting
for a parked build, the code each pair was built for and the hypotheses each
list engine has loaded or running, all taken from the fill, build, built,
start, end, verdict and drop events. From it the checker asserts that each
assignment goes to a list engine that can take the hypothesis, to the one with
fewer hypotheses loaded or running (list engine 0 on a tie), and to the pair
that the order of the rule gives, which is read from the fill request of the
next cycle. It also asserts that a hypothesis in the issue stage with a valid
code and a job that is not stopped is assigned in any cycle in which a list
engine can take it, the store has room, the gather, fill and build requests of
the previous assignment have been taken, and no parked build takes the build
port. An event changes this record from the next cycle, as it changes the pair
state of gal_srch. A one-line fault that ignores the code in the choice
between two ended pairs, and one that lets a list engine take an ended pair
while a parked build waits for the build port, both pass ``make test-srch``,
so these two parts of the rule are asserted but not exercised by its runs.

``gal_srch_store_chk`` is bound into ``gal_srch_store`` and checks the
verdict store:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Rule
     - Assertion
   * - nothing lost
     - no entry is overwritten before its number has left the store, a
       number is discarded only when it was dropped, its verdict was aborted
       or its job is stopped, and a job's busy flag is set exactly while the
       store holds one of its numbers
   * - nothing duplicated
     - no number is committed twice, and the record passed to the hit logic
       carries the tag and job of the number committed
   * - commit order
     - a number is committed only when every older number has been
       committed or discarded
   * - stopped job
     - from the cycle in which a job's stop is taken, no number of that job
       is committed or taken by the hit logic
   * - no overflow
     - never more than 8 numbers are assigned and not committed or
       discarded, and an assignment in a cycle with ``store_front_room``
       set never exceeds that
   * - progress
     - once the oldest number has its verdict, the hit logic takes it or the
       store discards it within two cycles, unless the hit logic is not
       ready

The checker also asserts the rules of the store's inputs: an assignment
only with room and always with the next number, a verdict or drop only for
a number that is assigned and has no verdict yet, and a stop flag that stays
set while the store holds a number of its job. Neither the checker nor the
proof looks at the contents of a verdict (hit flag, RNTI index, metric and
payload). Those are checked end to end by the top-level tests, which compare
every hit record with the C model's.

The checker also covers three paths of the store: a committed verdict in the
output register withdrawn by a stop (``committed_verdict_withdrawn``), a
verdict that waits in its entry behind an older number and is then committed
(``younger_verdict_waits_then_commits``), and verdicts of both list engines
taken in one cycle and both committed (``both_engines_in_one_cycle``). The
gal_srch unit test counts their hits over each seed and fails the seed in
``srch_store_covers`` when one is not hit. With one list engine the verdicts
arrive in number order, so only the withdrawal is required at the build
``engine1``. Verilator runs the action of a cover only in a build with user
coverage (``COV=1``, the default), and a build without it fails this test.

Unit test
~~~~~~~~~

The list engine models of ``make test-srch`` send a decode's end event and
return its verdict some cycles later, as gal_crc does, so a pair whose decode
has ended can take the next hypothesis before its verdict. A monitor in the
testbench checks every such refill in every test, from the ports of gal_srch
and of its verdict store and from the pair state of gal_srch:

* the gather and fill of the next hypothesis are offered only after the
  pair's end event,
* no build is offered to the pair until its verdict has been taken,
* the verdict goes to the verdict store in the cycle it is taken, under the
  number of the decode that ended and with its hit flag, metric and payload,
  and is committed with that number's own hypothesis record,
* the pair is still busy and holds the new hypothesis in the cycle after the
  verdict, so it is passed on without a release.

The test ``srch_search_refill`` holds each verdict for 60 to 200 cycles,
counted once the verdicts before it on its list engine have gone, during
three searches of 12 hypotheses each. It also requires
every refilled hypothesis to start on its own pair before any other fill
goes there, and fails when no pair is refilled ahead of its verdict. The
test ``srch_store_withdraw`` holds the hit writes with a write response of
300 cycles and aborts a search while a committed verdict waits in the output
register of the store, then requires a prefix of the hits, their count in
the done and the withdrawal cover.

.. list-table:: Refills ahead of a verdict per seed (``make test-srch``, seeds 1 to 8)
   :header-rows: 1

   * - Build
     - In ``srch_search_refill``
     - Over the whole seed
   * - two list engines
     - 24
     - 777 to 1,087
   * - ``engine1`` (``LAYOUT_BUILD=engine1``)
     - 30
     - 991 to 1,110

Top-level tests
~~~~~~~~~~~~~~~

These tests are part of ``make test-top`` at the shipped build, and every
hit record and completion is compared with the C model's as in the other
search tests.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Asserts
   * - ``engine2_hit_order``
     - hits are written in candidate order with verdicts that return out of
       order, with a DCI whose hit waits in the store behind a long decode on
       the other list engine, and with a full store. A probe bound into
       ``gal_srch_store`` records every run of cycles in which all 8 entries
       hold a number. At least one run must hold 8 numbers of the job with a
       ninth hypothesis of the same job still to come, and the first number
       assigned after the run must be that ninth one
   * - ``engine2_two_sizes``
     - both sizes of one candidate pass in one job and are decoded on
       different list engines, in up to three jobs for each twin pair of
       codewords. The twin codeword at 20 dB gives both sizes the same
       metric, so the first size is written. The twin blended with a codeword
       that passes at only one size (the differing LLRs weak, most of them
       favouring that codeword) gives that size the strictly lower absolute
       metric in the model, once for the second size and once for the first,
       and a blend that finds no such draw in 48 is left out. Each of the
       three cases must be reached on different list engines, and the size
       and metric of the record written must be those of the model's lower
       metric. One size passing gives the hit of that size, and nested
       duplicates decoded out of order are dropped as with one list engine
   * - ``engine2_stop``
     - an abort and a gather bus error with both list engines running, with a
       later hit waiting in the store and with a pair loaded (filled by
       gal_rrec and built by gal_cons) and not started, give no hit record
       after the stop, records that are a prefix of the reference in
       candidate order, exactly one completion with the count of records
       written, and no stale hit in the next job. After a gather error every
       record written belongs to a candidate before the first one whose
       gather reads the failing block
   * - ``engine2_stop_random``
     - 26 searches of mixed levels, one or two sizes, nested candidates and
       random memory latency, each run clean, then stopped at a random point
       by an abort, a gather bus error or both (three of them not stopped),
       then run again. The stopped run gets exactly one completion with the
       status of the stop that reached it, hit records that are a prefix of
       the reference with its hit_count, no hit of the failing candidate or
       a later one after a bus error, no hit write or decode start more than
       16 cycles after the abort write, and nothing written after its
       completion. The run after it matches the reference exactly. A job
       that hangs fails after 60,000 cycles
   * - ``engine2_reset``
     - a reset during a two-engine search leaves no read or write of the job
       after it, and an access in the first cycle after the reset behaves as
       in ``reset_first_access``
   * - ``engine2_mixed_jobs``
     - a DECODE job after a SEARCH and L changing between jobs complete
       exactly and in order. Six ENCODE jobs on two rings run beside a
       search whose hypotheses need builds of their own. With an ideal bus,
       the memory model holds the search's candidate list and the
       descriptor of the first encode, which has the longest E of the grid,
       and returns them an offset apart, so that the encode's mask request
       reaches gal_cons after the search's first build is taken and before
       the second. The other encodes follow that mask request. In each of
       the two rounds a cycle must be seen in which an encode holds gal_cons
       (from its mask request to its last mask beat) while both list
       engines are idle with a build of one of their pairs offered or taken
       and not answered. A round that misses it is tried
       again, at most four times, with the offset corrected by the latencies
       measured in the try before. Every job's output must be exact

Measurements
~~~~~~~~~~~~

The search benchmark is the 40-hypothesis search of ``search_bench`` (A =
40, L = 8, 4 DCIs and 36 noise hypotheses at aggregation levels 4, 8 and
16). Each measurement below fails its test when it misses its target,
except ``search_schedule_reuse``, which sets no bound.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Measurement
     - Target
     - Make target
   * - search benchmark at threshold 0, shipped build against ``engine1``,
       with the same levels and memory model in both
     - at most 60% of the cycles of ``engine1``, every DCI found with its
       size and RNTI
     - ``test-top-search-engines`` (``search_bench``)
   * - front end of each hypothesis, from the cycle gal_dma takes its
       gather request to its pair loaded (filled and built), per level,
       memory latency 1
     - at most the beats of its gather plus 40 cycles, with the wait from
       its assignment to the gather taken reported beside it. The same run
       with the random memory model is reported only
     - ``test-top`` (``front_end_time``)
   * - noise-only mean decode time at the default threshold, for each list
       engine, from a start to the cycle in which the list engine can take
       its next start, per level (4, 8 and 16), split by cause as in
       `Search noise time`_
     - at most 45% of the mean full decode of the same code over both list
       engines, with the cycles in which each list engine waits for the
       front end reported beside it, and no list engine waiting for a
       schedule behind a decode
     - ``test-top`` (``search_noise_time``)
   * - schedule rebuilds and schedule waits in a two-size search
     - counted and reported
     - ``test-top`` (``search_schedule_reuse``)
   * - DECODE frames of the 3,000-frame run decoded by each list engine,
       counted from the starts at each gal_engine
     - at least a third of the frames on each list engine
     - ``test-top-3000`` (``decode_3000``)

The targets of one list engine also hold at two: a decode of the benchmark
code in at most 1,300 cycles, the search benchmark in at most 36,000
cycles, an encode in at most 600 cycles and the error-rate targets of the
Decoder algorithm chapter.

Proof
~~~~~

``make formal`` proves the rules of the table above on ``gal_srch_store``
alone by k-induction, with the rules of its inputs assumed, in the task
``srch_store:order`` at two list engines and ``srch_store:order_e1`` at one.
The task ``srch_store:cover`` reaches a full store with a verdict held in
the output register, a stop that discards the number about to be committed
and a commit with all 8 entries in use behind it. The tasks
``srch_store:cover_withdraw``, ``srch_store:cover_wait`` and
``srch_store:cover_both`` reach the three paths of the checker's covers
above, at two list engines and a depth of 10 cycles, and fail when their
cover is not reached. Each took at most 2 s when run alone as ``make
formal`` runs it. Each
property is also a concurrent assertion in ``gal_srch_store_chk``, and each
task passes only on its own ``DONE (PASS)`` line.

Search noise time
~~~~~~~~~~~~~~~~~

``search_noise_time`` runs, at each of the levels 4, 8 and 16, search jobs
of noise-only candidates and then as many DCI candidates of the same code
(A = 40, L = 8, one RNTI, default threshold). ``make test-top`` runs 160
hypotheses of each kind per level, and ``make test-top-search-noise`` runs
200. Each job reseeds the test's random stream from its level, its kind and
its place before it draws its LLR blocks. The shorter run therefore decodes
the first hypotheses of the longer one, and every build decodes the same
hypotheses whatever its timing. Which list engine takes a hypothesis still
follows the timing.

A decode is timed on its list engine from its accepted start to the first
cycle in which the list engine can take its next start. ``gal_tb_engine_probe``
is bound into every gal_engine and gives each of these cycles one cause,
from signals of gal_tree, gal_sort and gal_crc. The first cause that
applies is taken:

.. list-table::
   :header-rows: 1

   * - Cause
     - Cycles
   * - verdict hand-off
     - gal_crc has no room for events while gal_srch does not take its
       verdict
   * - report queue
     - gal_crc has no room for events otherwise
   * - stop to ready
     - from gal_crc's stop condition to the ready cycle
   * - last node to ready
     - from the last node's survivors of a decode that runs to its end to
       the ready cycle
   * - list steps
     - from a node's first candidates to its last survivors
   * - schedule read
     - gal_tree waits for the next schedule record
   * - descent
     - the start cycle, the f/g steps and gal_node's preparation of a node
   * - other
     - any other cycle
   * - stop test
     - the cycles after the stopping node's last survivors and before the
       stop condition, taken back from list steps, schedule reads and
       descent, because their results are dropped

The test fails when a decode's causes do not add up to its cycles, and
when a list engine waits for a schedule behind a decode (idle after a
decode, its next hypothesis filled and its build not answered). A job's
first hypothesis on each list engine is not counted for the schedule wait.
The mean cycles of a noise decode over 200 hypotheses of each kind per
level (``make test-top-search-noise``, and for ``engine1`` the same target
with ``LAYOUT_BUILD=engine1 BUILD=build/builds/engine1``) are:

.. list-table::
   :header-rows: 1

   * - Build, list engine
     - Level
     - Decodes
     - List steps
     - Descent
     - Stop test
     - Stop to ready
     - Total
     - Share
   * - shipped, 0
     - 4
     - 100
     - 60.0
     - 90.4
     - 4.0
     - 3.4
     - 157.8
     - 44.8%
   * - shipped, 1
     - 4
     - 100
     - 59.8
     - 91.2
     - 4.0
     - 3.2
     - 158.3
     - 45.0%
   * - ``engine1``
     - 4
     - 200
     - 59.9
     - 90.8
     - 4.0
     - 3.3
     - 158.0
     - 44.9%
   * - shipped, 0
     - 8
     - 98
     - 57.6
     - 90.7
     - 4.0
     - 3.3
     - 155.5
     - 44.2%
   * - shipped, 1
     - 8
     - 102
     - 52.9
     - 85.7
     - 4.0
     - 3.2
     - 145.8
     - 41.4%
   * - ``engine1``
     - 8
     - 200
     - 55.2
     - 88.1
     - 4.0
     - 3.2
     - 150.5
     - 42.8%
   * - shipped, 0
     - 16
     - 110
     - 54.4
     - 87.4
     - 4.0
     - 3.1
     - 148.9
     - 42.3%
   * - shipped, 1
     - 16
     - 90
     - 53.7
     - 87.6
     - 4.0
     - 3.2
     - 148.5
     - 42.2%
   * - ``engine1``
     - 16
     - 200
     - 54.1
     - 87.5
     - 4.0
     - 3.1
     - 148.7
     - 42.2%

These figures are of the tree before the overlapped schedule build of
gal_cons. A noise decode takes the same cycles at the same stopping node,
so the split per decode is unchanged, but the faster build moves
hypotheses between the list engines. On this tree the 200-hypothesis run
gives 44.6% and 45.2% on list engines 0 and 1 at level 4, 44.0% and 41.6%
at level 8 and 42.3% and 42.2% at level 16, and the CI form 43.5% and
45.3%, 42.3% and 41.8%, and 42.7% and 43.0%, within 1.1 points of the long
run. No list engine waits for a schedule behind a decode in either run.
The test fails on list engine 1 at level 4.

Schedule read, report queue, verdict hand-off and other took no cycle in
any noise decode. Every full decode took 198 cycles of list steps, 151 of
descent and 3 from the last node to ready, 352 in all, in both builds, on
both list engines and at every level. Each of the 1,200 hypotheses took the
same cycles in both builds, and a noise decode's cycles follow from the
node at which it stops, so the figures of the two list engines differ only
in the hypotheses each drew. At level 4 a noise decode has a standard
deviation of 64 cycles, 18% of a full decode.

The run of ``make test-top`` must give each list engine's figure within 2
points of the 200-hypothesis run at every level. With 160 hypotheses of each
kind it gives 43.9%, 42.5% and 42.7% on list engine 0 and 44.9%, 41.6% and
43.0% on list engine 1 at levels 4, 8 and 16, and 44.4%, 42.0% and 42.9% in
``engine1``, at most 1.7 points from the figures above. Runs of 16, 48 and
64 hypotheses were up to 6.4, 5.1 and 2.3 points away. A run of 96 came
within 1.3 points, but its expected spread around the 200-hypothesis figure
at level 4 is 1.9 points, against 0.9 points at 160. The 160-hypothesis run
takes 64 to 89 s of one core, where the earlier run of 16 took 7 s, so it
starts with the longest tests of ``make test-top``.

Uplink channel deinterleaver
----------------------------

``make test-rrec-deint`` tests ``gal_rrec_deint`` on its own, on seeds 1 to
3. ``dv/unit/rrec/gal_rrec_deint_cases.py`` draws each seed's segments of
random 6-bit LLRs and puts them in received order with the channel
interleaver of ``dv/py/enc_ref.py``, the encoder reference, which is
written from TS 38.212 and shares no code with the RTL. The testbench feeds
the received order and compares every LLR that comes out with the segment
in bit-selection order, and the error flag with the flag it set on the
second beat of every seventh segment that has more than one beat.

A seed has 422 segments: both ends of every triangle side T from 1 to 128
(E = T(T - 1)/2 + 1 and T(T + 1)/2, the last cut at 8,192), every E from 1 to
40, E of 1,023, 1,024, 4,095, 4,096, 8,191 and 8,192, and 120 E drawn from 1
to 8,192. Three segments in four take a random lane (0 to 15) for their
first LLR in the first beat, and the others lane 0. Each segment runs twice.
The first run has no gaps and no backpressure and must end within the
front-end budget of the Decoder algorithm chapter (section Deinterleaver
staging memory), counted from its first received beat, with no more than 2T
boundary stalls. The second has input gaps of up to 50% and output stalls of up to
60%. In 12 segments the second run is cut by a reset at a random cycle, the
block must be idle after it, and the segment then runs again in full.

Each seed ends with 153 rate cases, measured at the ports against the rules
of the Decoder algorithm chapter (section Uplink rate recovery). In 118 of
them a received beat is offered in every cycle and the output is always
ready: six from lane 0 at E of 100, 500, 1,024, 2,000, 4,096 and 8,192, and
one from each first lane 0 to 15 at E of 40, 136, 300, 1,000, 2,345, 5,051
and 8,192. In the other 35 each of these seven lengths starts from a random
lane with one of five ``out_ready`` patterns, low in 25% or 60% of single
cycles, or low in 50% of runs of up to 16 or 64 cycles or 30% of runs of up
to 200. A pattern starts in the first cycle with ``out_valid`` high and has
a seed of its own in the case file, so a case can be run again from its
line alone.

The read-out runs from the first returned beat to the last, and only its
cycles with ``out_ready`` high are counted. Every such cycle without a beat
is a read stall, and the read stalls must not exceed the row starts that
fall inside an aligned group of 16 read positions (a row start k with
k mod 16 not 0, below E). The counted cycles must not exceed the bound of
that section. On the input side the stalls are counted from the first beat
taken after the first stall, because the stalls before it wait for the two
searches. They must not exceed the column starts that fall inside a received
beat (a column start r with (first lane + r) mod 16 not 0). Each case
prints its figures on one line, and a miss fails the seed's
``rrec_deint_rate`` result, not its ``rrec_deint`` result. The figures of
the six lane 0 cases are the same on every seed and are given in the table
of the front end of one segment in the Decoder algorithm chapter (section
Deinterleaver staging memory).

``gal_rrec_deint_chk`` is bound into the block. It checks the three
handshakes with ``gal_stream_chk``, one segment at a time, the lengths of
the request, that the received and returned LLRs each end with the last beat
at exactly E, that every returned beat but the last is whole, that the write
and read walks never run in the same cycle, and that neither window holds
more than its slots. The test's coverage data goes to ``make coverage``
under the rrec unit, where the three seeds alone cover every line and branch
of ``gal_rrec_deint`` but for the constant tables and the default state arm.
Three faults, each applied to a copy as a deliberate test bug and not kept
in the tree, were each caught on seed 1: a read rotation off by one lane
(data mismatch), a request ready that stays high during a segment
(``seg_one_at_a_time``) and an input ready that lets the input window take
one LLR too many (``windows_bounded``).

.. list-table:: ``make test-rrec-deint``
   :header-rows: 1

   * - Seed
     - ``rrec_deint``
     - ``rrec_deint_rate``
     - Segments (first beat mid-beat)
     - Checks
   * - 1
     - pass
     - pass
     - 422 (289)
     - 3,036,494
   * - 2
     - pass
     - pass
     - 422 (296)
     - 3,054,028
   * - 3
     - pass
     - pass
     - 422 (298)
     - 2,998,928

Uplink decoding
---------------

This section is the plan for verifying UCI_DECODE in the build
``basestation`` (``LAYOUT_BUILD=basestation``), which decodes the uplink
codes of the Decoder algorithm chapter (section Uplink decoding) at decoder N
up to 1,024. The RTL and the uplink decoding of the C model are not written
yet. Of this section only the case generator and its check exist and run.
The testbenches, tests, checker assertions, cover points, proofs and make
targets below are not written, and none of their figures has been measured.

Expected values come from two sources. The payload that a clean frame must
return, and the codeword its LLRs carry, come from the project's TS 38.212
chain in ``dv/py/``, where ``enc_ref.py`` encodes and ``nr_polar.py``
encodes again as an independent check. The verdict, metrics and payload of a
noisy or erased frame come from the C model over DPI, which will decode
uplink codes by the rules of the Decoder algorithm chapter. The model must
also decode every clean frame of the grid to the chain's payload before its
results are used.

Case generator
~~~~~~~~~~~~~~

``dv/py/uci_cases.py`` writes the UCI_DECODE cases into
``build/uci/cases``. A line holds the whole descriptor, the LLR buffer, the
payload and the expected completion, in the format given at the head of the
generator. The LLRs of a clean frame are the codeword of ``enc_ref.py`` at
a magnitude of 1, 4, 10 or 31 with junk in bits 7:6. A noisy frame adds
white Gaussian noise to the BPSK symbols at an Es/N0 drawn from the code
rate and an Eb/N0 of 0 to 5 dB, and quantizes to 6 LSBs per noise sigma with
saturation to -31 and +31, as the model's error-rate runs do. The descriptor's
src_addr is a byte offset of 0 to 255, which the testbench adds to a base
aligned to 256 bytes, so the buffer and the second segment start at any byte
of a beat. With C = 2 and an odd E_UCI the last byte, which no segment uses,
holds a random LLR.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - File
     - Seed
     - Cases
   * - ``uci_grid.txt``
     - 61
     - 120 clean frames: 36 fixed jobs that reach N of 32 to 1,024, every
       rate-matching mode with one segment and with two, codes with three
       parity-check bits with and without n\ :sub:`PC`\ :sup:`wm`, and odd and
       even A in one and two segments, then jobs of the encoder test's
       random grid. L cycles through 1, 2, 4 and 8
   * - ``uci_directed.txt``
     - 62
     - the directed cases and the 27 malformed descriptors of the tables
       below
   * - ``uci_awgn.txt``
     - 63
     - the first 40 frames of ``uci_awgn_3000.txt``
   * - ``uci_awgn_3000.txt``
     - 63
     - 3,000 noisy frames of the random grid. Each frame draws from its own
       stream, so the shorter file is the start of the longer one

The check reads the files back and decodes nothing. For every line it
applies the validity rule of the Interface chapter, written into the check
from that chapter alone, and requires the line's status to agree. For a
good line it also requires a code from ``enc_ref.py`` with the same segment
count, and it re-encodes the expected payload with ``enc_ref.py`` and with
``nr_polar.py``, which must agree. The LLRs of a clean frame must then be
non-zero and carry that codeword as their hard decisions, segment by
segment. The other kinds are checked as follows:

* a 32-copy frame must give the codeword from saturating sums in
  ascending rate-matched order and a different word from plain sums,
* a frame with a filler bit of 1 must carry the code of that segment 0 and
  the payload's own segment 1,
* a failing frame must carry one segment with every LLR inverted, in
  repetition mode, and the other segment unchanged,
* a noisy frame must carry the codeword under a count of sign errors within
  six standard deviations of the count that its Es/N0 gives.

The check also compares the validity rule with the construction of
``enc_ref.py`` at 3,000 random lengths, a third of them close to the
boundaries of the rule, and with ``--require-grid`` it fails unless the
clean frames reach every N, mode, segment count, parity-check code, list
size and parity of A, a second segment that starts inside a beat and each
kind of frame above. A line that does not parse fails it.

``make test-uci-cases`` (part of ``make test``) writes the first three files
and checks them. It passes with 149 clean, 40 noisy, 3 erased, 2 saturating,
1 filler, 3 failing and 27 malformed cases, in about 25 s of processor time
(``taskset -c 2-3 make test-uci-cases``). ``make uci-cases-3000`` writes
the 3,000-frame file (21 MB) and checks it, and passes in about 300 s of
processor time. It is not part of CI.

Top-level tests
~~~~~~~~~~~~~~~

The uplink tests will be part of ``make test-top`` at the build
``basestation``, run as ``make test-basestation``, and each one but
``uci_handset`` prints ``TEST <name> SKIP`` in a build whose BUILD.UCI_DEC is
0. Every test
compares each completion record field by field (tag, status, hit_count,
reserved bits, cycles within the bounds of ``cpl_fields``) and, for a
written result, the header (abs_metric0, abs_metric1, a_len, seg_count,
reserved bytes 0) and every other byte of the 16 (1 + ceil(A / 128)) of the
record. It
also requires every strobe of the result set, nothing written outside the
record, and no write of a job without a result.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Asserts
     - Expected from
   * - ``uci_clean``
     - every frame of ``uci_grid.txt`` completes with STATUS_OK and
       hit_count 1, and its payload equals the line's payload bit for bit
     - the TS 38.212 chain, and the model for the metrics
   * - ``uci_awgn``
     - the frames of ``uci_awgn.txt`` give the model's status, hit_count,
       metrics and payload
     - the model
   * - ``uci_awgn_3000``
     - the same over the 3,000 frames of ``uci_awgn_3000.txt``, with the
       frames that pass, those with a failing segment and the segments each
       list engine decoded counted and printed. Not part of CI
     - the model
   * - ``uci_directed``
     - each directed case below
     - the chain, or the model where the table says so
   * - ``uci_bad_desc``
     - each malformed line completes with STATUS_BAD_DESC, its tag and
       hit_count 0, and no LLR is read and nothing written for it
     - the Interface chapter, section Validity rules
   * - ``uci_handset``
     - in the shipped build BUILD reads 0x0002_48A9 and every line of the
       three CI files completes with STATUS_BAD_DESC and reads nothing, and
       in ``basestation`` BUILD reads 0x0012_48AA
     - the Interface chapter, section Field details
   * - ``uci_stop``
     - an abort, and a gather bus error on the LLR buffer, each taken with
       one segment's verdict in and the other segment gathered, loaded or
       decoding, and during segment 0's gather. No result is written, the job
       gets exactly one completion with STATUS_ABORTED or STATUS_BUS_ERR
       and hit_count 0 once both list engines have let go of it, and the
       next job completes exactly
     - the Interface chapter, sections Uplink decode jobs and Concurrent
       events
   * - ``uci_stop_commit``
     - an abort swept over the cycle in which the second verdict is
       committed and the cycle in which the result write is issued. Before
       the issue no result is written and hit_count is 0, and after it the
       result is written whole and the job completes with STATUS_ABORTED
       and hit_count 1. The sweep must reach both sides
     - the Interface chapter, section Concurrent events
   * - ``uci_write_error``
     - an error response on the result write gives STATUS_BUS_ERR and one
       completion. hit_count is not checked until the Interface chapter
       gives it for this case
     - the Interface chapter, section Error handling
   * - ``uci_reset``
     - a reset during a two-segment job, in its descriptor read, gather,
       decode, join and result write, leaves no read or write of the job
       after it, and an access in the first cycle after it behaves as in
       ``reset_first_access``
     - the Interface chapter, section Reset
   * - ``uci_mixed``
     - UCI_DECODE jobs between two SEARCH jobs and beside ENCODE jobs on
       other rings. Decoder jobs complete in dispatch order, a segment
       decodes on one list engine while a search hypothesis decodes on the
       other at least once, and every output is exact
     - the chain and the model
   * - ``uci_two_engines``
     - both segments of each two-segment frame of ``uci_grid.txt`` decode at
       once, one on each list engine, with the verdicts arriving in either
       order and in one cycle at least once each (a probe on the verdict
       store, as in ``engine2_hit_order``)
     - the Interface chapter, section Uplink decode jobs

Directed cases
~~~~~~~~~~~~~~

These are lines of ``uci_directed.txt``, run by ``uci_directed``. A
payload-exact case must complete with STATUS_OK, hit_count 1 and the line's
payload.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Case
     - Job (A, E\ :sub:`UCI`, L)
     - Asserts
   * - ``dr20_rep32_sat``
     - 12, 8,192, 8
     - 32 copies of every root LLR at +31 and -32, payload exact
   * - ``dr20_rep32_turn``, ``rep32_turn_l1``
     - 12, 8,192, 8 and 1
     - in every root position 17 copies of the wrong sign and then 15 of
       the right one, in rate-matched order, so that only saturation after
       each addition in that order gives the right sign. Payload exact
   * - ``dr19_a12_e21``, ``dr19_a19_e28``
     - 12, 21 and 19, 28
     - the smallest valid E\ :sub:`UCI` of a code with parity-check bits
       (K + n\ :sub:`PC` = E\ :sub:`r`), payload exact. Their neighbours
       at 20 and 27 are malformed lines
   * - ``largest_a_e``, ``l1_two_seg``
     - 1,706, 16,385, 8 and 1
     - the largest A and E\ :sub:`UCI`, E\ :sub:`r` = 8,192 with an unused
       last byte, payload exact
   * - ``k_equals_er``, ``k_equals_er_two``
     - 200, 211 and 1,706, 1,728
     - K equal to E\ :sub:`r`, in one and in two segments, payload exact
   * - ``seg1_mid_beat``, ``seg1_mid_beat_odd_e``
     - 1,013, 4,011 and 1,200, 2,421
     - segment 1 starts inside a beat of the gather (src_addr offsets 7
       and 13), payload exact
   * - ``dr16_odd_one_seg``, ``dr16_even_one_seg``
     - 201, 1,024 and 200, 1,024
     - one segment with odd and even A, no filler bit, payload exact
   * - ``dr16_odd_two_seg``, ``dr16_even_two_seg``,
       ``dr16_odd_two_seg_small``
     - 1,013, 4,011, 1,014, 4,000 and 361, 1,089
     - two segments with odd and even A, segment 1 from payload bit
       (A - 1) / 2 or A / 2, payload exact
   * - ``root_spc``, ``root_rate1``
     - 20, 32 and 21, 32
     - the two jobs whose root is one node, payload exact
   * - ``zero_llr``, ``zero_llr_pc``, ``zero_llr_two``
     - 200, 1,024, 16, 240 and 1,013, 4,000
     - every LLR 0. Status, hit_count and any result as the model gives
   * - ``l1_n1024``, ``l1_pc_wm``
     - 400, 1,024 and 16, 240 at L = 1
     - payload exact at L = 1
   * - ``pc_wm_rep``, ``pc_wm_punct``, ``pc_short``
     - 12, 8,192, 16, 240 and 12, 24
     - parity-check codes with n\ :sub:`PC`\ :sup:`wm` = 1 in repetition and
       puncturing and with n\ :sub:`PC`\ :sup:`wm` = 0 in shortening,
       payload exact
   * - ``filler_one``
     - 1,013, 4,011
     - segment 0 is the code of a filler bit of 1 with a CRC that holds
       over it, so segment 0 is flagged and no result is written.
       STATUS_OK and hit_count 0, also compared with the model
   * - ``seg0_fails``, ``seg1_fails``, ``one_seg_fails``
     - 1,013, 4,000, 1,706, 16,385 and 200, 1,024
     - one segment's LLRs inverted, which in repetition mode is the
       codeword with its last CRC bit flipped. The other segment decodes to
       its verdict, no result is written, and the job completes with
       STATUS_OK and hit_count 0 after the later verdict. Also compared
       with the model
   * - ``decode_time_n1024``, ``dr18_*``
     - see `Uplink measurements`_
     - payload exact

The malformed lines are A of 0 and 11 (E\ :sub:`UCI` = 100) and 1,707
(16,385), E\ :sub:`UCI` of 18 and 20 (A = 12), 27 (A = 19), 210 (A = 200),
1,727 and 16,386 (A = 1,706), and 0, 8,193 and 65,535 (A = 100), and a good
job with one field made bad:
list_log2 of 4 or more, rnti_count 1, src_addr bit 40, dst_addr bit 63,
dst_addr not 16-byte aligned, cand_addr, size1, cce_count, cand_count,
threshold, rnti[0] or rnti[3] not 0, and reserved bytes 3, 42 and 63.

Uplink measurements
~~~~~~~~~~~~~~~~~~~

Each measurement fails its test when it misses its target, with memory
latency 1 unless said otherwise.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Measurement
     - Target
     - Make target (test)
   * - decode of N = 1,024, A = 200 (K = 211), E\ :sub:`UCI` = 1,024,
       L = 8 (``decode_time_n1024``), from the start with the LLRs resident
       to the verdict
     - at most 2,600 cycles, and the count of the Decoder algorithm chapter
       (section Uplink decode cycle count) printed beside it
     - ``test-basestation`` (``uci_decode_time``)
   * - front end of each segment, from the cycle its gather takes the LLR
       stream to its pair loaded, at E\ :sub:`r` of 1,024, 4,096 and 8,192
       in one- and two-segment jobs (the ``dr18_*`` lines)
     - at most the front-end budget of the Decoder algorithm chapter
       (section Deinterleaver staging memory), with the wait from
       assignment and the boundary stalls of the staging memory printed
       beside it. The same run with the random memory model is
       reported only
     - ``test-basestation`` (``uci_front_end_time``)
   * - a two-segment job against one of its segments alone (``dr18_*_two``
       lines)
     - both segments decoding at once on the two list engines, and the job
       cycles printed beside the segment's
     - ``test-basestation`` (``uci_two_seg_time``)
   * - model error rate against float CA-SCL at L = 8 with the same
       parity-check rule, 20,000 frames a point
     - 1% BLER within 0.25 dB, for A = 400, E\ :sub:`UCI` = 1,024 (N =
       1,024) and A = 16, E\ :sub:`UCI` = 240 (N = 256,
       n\ :sub:`PC`\ :sup:`wm` = 1)
     - ``model-bler-uci-1024``, ``model-bler-uci-256``

Design review findings
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Finding
     - Test or run
   * - DR16
     - ``uci_clean`` and the ``dr16_*`` lines of ``uci_directed``: odd and
       even A in one and two segments from the TS 38.212 chain, payload
       compared bit for bit. The model runs the same lines in ``make
       model-test`` (``model-uci``), so a model written from a wrong text
       cannot agree with the RTL unnoticed
   * - DR18
     - ``uci_front_end_time`` at E\ :sub:`r` of 1,024, 4,096 and 8,192 in
       one- and two-segment jobs, with the front-end budget of the Decoder
       algorithm chapter (section Deinterleaver staging memory)
   * - DR19
     - ``uci_bad_desc`` (A = 12 with E\ :sub:`UCI` 20, A = 19 with 27) and
       ``uci_directed`` (A = 12 with 21, A = 19 with 28). ENCODE keeps its
       cases in ``make test-host``
   * - DR20
     - ``dr20_rep32_sat`` and ``dr20_rep32_turn`` at the top level, and
       ``rrec_rep32`` in ``make test-rrec``

Unit tests
~~~~~~~~~~

Each unit test below runs at the build ``basestation`` and prints SKIP in a
build without uplink decoding.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Target
     - Test
     - Asserts
   * - ``test-rrec``
     - ``rrec_chan_deint``
     - the root LLRs of every E\ :sub:`r` from 18 to 300, of 1,000 random
       E\ :sub:`r` up to 8,192 and of E\ :sub:`r` = T(T + 1)/2 and one past
       it for T of 2 to 128, in every mode, equal the model's rate recovery.
       Writing and reading a segment each stay within the bound of the
       Decoder algorithm chapter (section Uplink rate recovery). A
       segment's writes start no earlier than the last read of the one
       before, and back-to-back segments of different E\ :sub:`r` follow
       each other
   * - ``test-rrec``
     - ``rrec_rep32``
     - 32 copies a root position (E\ :sub:`r` = 8,192, N = 256) with sums
       that saturate and turn, equal to the model
   * - ``test-cons``
     - ``cons_uplink_sched``
     - the schedules of 400 random uplink codes at each N from 32 to 1,024
       in every mode, and of every parity-check code with E\ :sub:`r` up to
       300, equal the model's record for record. Every parity-check position is a PCHECK leaf of one
       position, the data and parity-check positions equal those of
       ``enc_ref.py``, and the build rate of the shipped schedule test is
       kept at N = 512 and printed at N = 1,024
   * - ``test-engine``
     - ``engine_uplink``
     - decodes at N = 1,024 and of every parity-check code (A of 12 to 19
       over E\ :sub:`r` from K + 3 to 8,192, both values of
       n\ :sub:`PC`\ :sup:`wm`), clean and noisy, at every L, step for step
       against the model's trace, including each path's parity-check
       register after each node
   * - ``test-crc``
     - ``crc_uplink``
     - CRC6 and CRC11 in natural order, the flag raised only at the last
       CRC bit, no end on the abandonment rule, the filler bit decided as 1
       flagged, and the payload beats of a hit (ceil(P/64) of them, the bits
       past P zero) ahead of its verdict, for P up to 1,012
   * - ``test-srch``
     - ``srch_uci_join``
     - one and two segments through the hand-off and the store, verdicts in
       either order and in one cycle, a failing segment, a stop in each
       phase, and each segment's payload placed at bit 0 or A - A' of the
       result buffer
   * - ``test-dma``
     - ``dma_gather_byte``
     - gathers that start at every byte of a beat and end at every byte,
       with the units read as the Interface chapter (section Memory
       layouts) gives, and result writes of 2 to 15 beats split at 256-byte
       boundaries
   * - ``test-host``
     - ``host_uci_desc``
     - every malformed field and length of the UCI_DECODE rule, and opcode
       4 malformed in a build without uplink decoding

Assertions
~~~~~~~~~~

Each new interface gets the valid and ready rules of ``gal_stream_chk``
(valid held until ready, data stable while held, no valid in reset), bound
on the interface by the checker of the unit that drives it. The checkers
also assert:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Checker
     - Assertions
   * - ``gal_host_chk``
     - a UCI_DECODE reaches the decoder only when UciDecode is 1 and the
       rule of the Interface chapter holds, recomputed in the checker, and
       its segment count and E\ :sub:`r` equal the rule's
   * - ``gal_dma_chk``
     - a segment's gather reads from the unit that holds its first byte to
       the unit that holds its last and passes exactly E\ :sub:`r` LLRs,
       and a result write has 1 + ceil(A / 128) beats with every strobe set
   * - ``gal_rrec_chk``
     - no staging memory address is written again before it is read, each
       address is read once for each segment, and a segment takes at most
       one stall per column or row boundary
   * - ``gal_cons_chk``
     - every parity-check position of an uplink schedule is a PCHECK leaf
       of one position and no other node holds one, and the records cover
       positions 0 to N - 1 in order
   * - ``gal_tree_chk``
     - each path's register after a node equals the register recomputed
       from its parent's by the S-step rule of the Decoder algorithm chapter
       (section Parity-check register), and a survivor takes its parent's
       register
   * - ``gal_node_chk``
     - a PCHECK leaf has one candidate whose bit is the path's register bit,
       and ``a_bits_consistent`` holds for uplink codes with every
       parity-check bit equal to the unrolled register rule
   * - ``gal_crc_chk``
     - no flag before the last CRC bit, no hit with a CRC mismatch or a
       filler bit of 1, no end on the abandonment rule for an uplink code,
       and payload beats only for a hit and before its verdict
   * - ``gal_srch_chk``
     - a result write is issued only after every segment of the job is
       committed as a hit and before any stop of the job, at most once a
       job, and every pair of the job is released before its completion

Cover points
~~~~~~~~~~~~

A cover group ``uci_cg`` in ``dv/tb/gal_tb_cover.sv`` is sampled at every
UCI_DECODE completion with STATUS_OK, and ``uci_stop_cg`` at every one with
STATUS_ABORTED or STATUS_BUS_ERR. ``make coverage`` fails on a bin never
hit in the ``basestation`` runs.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Group
     - Bins
   * - ``uci_cg``
     - segment count (1, 2) x result written or not, parity-check code
       (none, n\ :sub:`PC`\ :sup:`wm` = 0, n\ :sub:`PC`\ :sup:`wm` = 1), N
       (32 to 1,024, 6 bins), rate-matching mode x segment count, 32 copies
       a root position, a second segment that starts inside a beat, both
       segments decoding at once
   * - ``uci_stop_cg``
     - stop (abort, bus error) x phase (queued, held, segment 0 front end,
       one verdict in and the other running, result write issued)

Line and branch coverage of the new logic must reach 90% at the build
``basestation``.

Proof
~~~~~

``make formal`` will prove the segment join of gal_srch (the store's two
verdicts of a job, the result buffer and the result write) by k-induction at
a small size, one or two segments of at most 2 payload beats and two list
engines, with the inputs' rules assumed. The properties are those of
``gal_srch_chk`` above, and also: a segment's payload is written into the
buffer once, at its offset, and a stop in any cycle leaves no result write.
Cover tasks reach verdicts in either order, both in one cycle, and a stop in
the cycle of the second commit. The task names are to be given in
``dv/formal/README.md`` with the RTL.

Make targets
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Make target
     - Runs
     - In CI
   * - ``test-uci-cases``
     - the case files and their check. Exists and passes
     - yes, in ``make test``
   * - ``uci-cases-3000``
     - the 3,000-frame case file and its check. Exists
     - no
   * - ``test-basestation``
     - lint and the unit and top-level uplink tests at the build
       ``basestation``, in ``build/builds/basestation``, within 30 minutes
       on 8 cores and 100 on 2
     - yes
   * - ``test-top-uci-3000``
     - ``uci_awgn_3000`` at the build ``basestation``
     - no
   * - ``model-bler-uci-1024``, ``model-bler-uci-256``
     - the two error-rate points above
     - no

Layout builds
-------------

The units laid out at a smaller build of the package are tested at that
build by ``make test-builds``, which is not part of ``make test`` or CI. It
runs each unit's own test at the unit's layout build, each build in its own
folder ``build/builds/<build>`` (the builds are listed in the Layout
chapter, section Layout builds). gal_tree and gal_node are tested through
the list engine testbench. Any unit test runs at any build with
``LAYOUT_BUILD=<build>``, or with the defines given whole in
``BUILD_DEFINES``. ``make lint`` lints every layout build with Verilator
``-Wall`` and slang.

A case that the build cannot hold, a code above its N or a decode above its
list size, is left out by the test and counted in the test's output. The
gal_crc case generator draws its decodes for the build from the same random
stream as at full size: it scales A into the build's range, caps the list
and node sizes at the build's and sets N to the build's. It leaves out a
decode that still has a fixed N or node above the build's, or more positions
than its N, and it keeps or leaves out a held pair of the close test whole.
At full size the case files are the same as before. A test whose every case
is left out, or whose subject needs a larger build, prints ``TEST <name>
SKIP`` with its reason instead of a pass.

The engine's abandon test draws its codes for any build below N = 512. Its
30 benchmark decodes (A = 40 at E = 432, 864 and 1,728) become codes of the
build's largest N at E of 27/32, 1 and 9/8 of that N (108, 128 and 144 at
N = 128), each with an A drawn so that the code takes that N. Where the full
size gives a decode the default threshold 0x5600, the build gives it half or
a quarter of the default, chosen at random. At N = 128 the model ends few
noise decodes on the default before every path is flagged. An earlier trial
of ``make test-engine LAYOUT_BUILD=list1-n128`` that drew the benchmark codes
at E = 108 and kept the thresholds had only 1 to 4 of about 40 decodes a
seed abandoned. The 20 decodes of random codes and thresholds are kept, and
a draw that finds no code is drawn again, so 50 decodes run at the build,
against 45 and 46 at full size. The check that at least 5 decodes end on the
rule and at least 5 do not is the same at every size. At full size the test
runs the same decodes as before.

.. list-table::
   :header-rows: 1

   * - Build
     - Test
     - Left out
   * - ``list2-n128``
     - ``test-engine``
     - decodes above N = 128 or L = 2. bench and noise print SKIP, as their
       codes are N = 512 at L = 8, and roots prints SKIP, as its root nodes
       are of size 32. The C model is compiled with ``GAL_NODE_MAX`` = 16,
       so that its schedules stop at nodes of 16. abandon leaves nothing
       out, as it draws its codes for the build
   * - ``list2-n64``
     - ``test-crc``
     - decodes with more positions than N = 64, and the abandon cases, whose
       boundaries are set at N = 512. abandon prints SKIP, and so does
       accsat where all three of its decodes are left out. close prints
       SKIP, because its pairs overlap only while the first verdict is
       deinterleaved, and a K of at most 64 takes 8 cycles, fewer than the
       second decode takes to end
   * - ``list1-n128``
     - ``test-engine``, ``test-crc``
     - as at ``list2-n128``, and decodes above L = 1. For gal_crc at this
       build, the abandon cases, whose boundaries are set at N = 512
   * - ``list1-n64``
     - ``test-crc``
     - as at ``list2-n64``, and decodes above L = 1
   * - ``n128``
     - ``test-rrec``
     - nothing, as the test draws every code length up to the build's N
   * - ``enc-n128``
     - ``test-cons``, ``test-enc``
     - encoder cases above N = 128, and code requests and builds above the
       build's N. The gal_enc test leaves out its two-segment, event-queue
       and rate tests (SKIP), because two segments take N = 512 at least and
       every code of an encoder N of 128 has E of at most 144, and it leaves
       out and counts the write aborts, whose jobs write too few beats
   * - ``basestation``
     - ``test-rrec``, ``test-cons``, ``test-crc``, ``test-engine``,
       ``test-host``, ``test-enc``
     - nothing. Downlink codes keep N up to 512 at this build, so the
       engine, gal_cons and gal_crc tests decode and build no code above
       N = 512, and test-rrec fills codes up to N = 1,024

Every row below is of one ``make test-builds JOBS=2``, except
``test-crc`` at ``list1-n128``, which ``make test-builds`` does not run and
which was run on its own as ``make test-crc LAYOUT_BUILD=list1-n128
BUILD=build/builds/list1-n128``, and the rows of ``basestation``, each run
on its own as ``make <target> LAYOUT_BUILD=basestation
BUILD=build/builds/basestation``. The rows of the other builds were not run
again after gal_rrec's slot routing was split into one block per slot and
the package gained its build checks.

Ten top-level tests were run at ``basestation`` (``make tb-ready
LAYOUT_BUILD=basestation BUILD=build/builds/basestation``, then each test on
seed 1). decode_latency, decode_clean, decode_awgn, search_bench,
search_random, search_schedule_reuse, encode_latency, encode_two_seg and
reg_access pass, and front_end_time fails on the same hypotheses as at the
shipped build. Every figure that these tests print is the same as at the
shipped build, among them 369 cycles from LLRs resident to the verdict in
decode_latency and 6,307 and 6,591 cycles in search_bench.

.. list-table::
   :header-rows: 1

   * - Target
     - Build
     - Result
     - Left out per run
   * - ``test-engine``
     - ``list2-n128``
     - 22 pass, 6 SKIP (bench, noise and roots on both seeds)
     - 4 of the directed cases, none of the others
   * - ``test-engine``
     - ``list1-n128``
     - 22 pass, 6 SKIP (bench, noise and roots on both seeds)
     - 2 of the directed cases, none of the others
   * - ``test-crc``
     - ``list2-n64``
     - 19 pass, 5 SKIP (abandon on both seeds, close on both seeds, accsat
       on seed 2)
     - 1 to 32 decodes of the 3 to 150 of a test, all 11 of abandon and all
       3 of accsat on seed 2
   * - ``test-crc``
     - ``list1-n64``
     - 18 pass, 6 SKIP (abandon, accsat and close on both seeds)
     - 1 to 39 decodes a test, 348 of 1,676 in all
   * - ``test-crc``
     - ``list1-n128``
     - 22 pass, 2 SKIP (abandon on both seeds)
     - 0 to 32 decodes a test, 292 in all, and the 11 abandon cases
   * - ``test-rrec``
     - ``n128``
     - 3 of 3 pass
     - nothing
   * - ``test-cons``
     - ``enc-n128``
     - 12 of 12 pass
     - 308 encoder cases, 17,824 to 17,879 code checks and 420 to 442 builds
   * - ``test-enc``
     - ``enc-n128``
     - 21 pass, 9 SKIP (the two-segment, event-queue and rate tests in each
       of the three runs)
     - 130 of the 146 encoder cases and all 9 write aborts
   * - ``test-rrec``
     - ``basestation``
     - 3 of 3 pass
     - nothing
   * - ``test-cons``
     - ``basestation``
     - 12 of 12 pass, with the longest build of N = 512 at 33 cycles
     - nothing
   * - ``test-crc``
     - ``basestation``
     - 24 of 24 pass
     - nothing
   * - ``test-engine``
     - ``basestation``
     - 28 of 28 pass, with the benchmark decode at 367 cycles
     - nothing
   * - ``test-host``
     - ``basestation``
     - 15 of 15 pass
     - nothing
   * - ``test-enc``
     - ``basestation``
     - 30 of 30 pass
     - nothing
   * - ``test-srch``
     - ``basestation``
     - 240 of 240 pass (run on its own, not part of ``make test-builds``)
     - nothing

The engine's abandon test ends these decodes:

.. list-table::
   :header-rows: 1

   * - Build
     - Seed
     - Decodes
     - On the rule
     - On the flags
     - After the last node
   * - full size
     - 1
     - 45
     - 18
     - 17
     - 10
   * - full size
     - 2
     - 46
     - 21
     - 15
     - 10
   * - ``list2-n128``
     - 1
     - 50
     - 15
     - 33
     - 2
   * - ``list2-n128``
     - 2
     - 50
     - 19
     - 28
     - 3
   * - ``list1-n128``
     - 1
     - 50
     - 15
     - 30
     - 5
   * - ``list1-n128``
     - 2
     - 50
     - 16
     - 29
     - 5

The full-size rows are of ``make test-engine JOBS=2``, which passes all 28
runs. At N = 128 few noisy codewords are decoded, so fewer decodes run to
their last node than at full size.

A code with K of 121 to 128 at N = 128, or of 57 to 64 at N = 64, fills
every chunk of gal_crc, so gal_crc's chunk counters hold the chunk count
itself (``CrcChunkW`` in ``gal_pkg``). gal_tree_exec
marks the end it reports as aborted when an abort comes while it drains
after the last node.

Coverage
--------

Every testbench is built with Verilator line coverage and user cover points,
and each run writes its own data file to ``build/cov/data``, named after the
testbench, the test and the seed. ``make coverage`` merges these files with
``verilator_coverage`` and checks each unit, a unit being one directory of
``rtl/`` (``rtl/gal_pkg.sv`` counts with ``rtl/top/``). Points are counted
without their instance path, so a line is covered when any instance reached
it in any run. The line figure counts the source lines of Verilator's line
points. The branch figure counts branch arms: each ``if``, ``else if``,
``else`` and case item, the missing ``else`` of an ``if``, and both sides of
every ``?:``. Verilator 5.052 reports the first four as line points of kind
``if``, ``elsif``, ``else`` and ``case``, and the others as branch points.
Every line and arm that no run reached is listed in
``build/cov/uncovered.txt``. ``gal_top`` and ``gal_pkg`` hold instances,
wiring and types only, so they have no points. Lines left out of the figures
are listed with their reasons in ``dv/cov/exclusions.txt``, and an exclusion
that holds no point fails the target. Among them are the two arms in which
the front end of gal_enc waits for room in the segment-event queue, which
the timing given in the Uplink encoder chapter, section Status and abort,
rules out. The assertion ``event_queue_room`` of gal_enc_chk fails when an
event is pushed while the queue is full, in every run of the gal_enc and
top-level testbenches. ``make COV=0`` builds the testbenches without coverage.

The cover points of the top-level tests are in ``dv/tb/gal_tb_cover.sv``.
Each bin is reported by name with its hit count, and a bin that was never
hit fails ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 18 36 46

   * - Group
     - Sampled at
     - Bins
   * - node_cg
     - every node of the list engine
     - node class x size 8, 16, 32 x L = 1, 2, 4, 8 (108)
   * - search_cg
     - every aggregation level in the candidate list of a SEARCH job that
       completed with STATUS_OK
     - level x a duplicate entry at that level x one or two payload sizes x
       a hit at that level x abandonment threshold zero or not (80)
   * - abort_cg
     - every job that completed with STATUS_ABORTED
     - phase of the job when its ring's abort started (16)
   * - encode_cg
     - every construction request of an ENCODE job
     - rate-matching mode x code (11)
   * - host_cpl_cg
     - every completion record that the host model collects
     - ring (4), status (5)
   * - host_priority_cg
     - every dispatch
     - ring r dispatched ahead of an older job of a ring s > r for the same
       engine (6)
   * - host_irq_cg
     - every rising edge of ``irq``
     - COAL_COUNT of 1 reached, COAL_COUNT above 1 reached, COAL_TIMER
       reached with fewer completions pending
   * - engine_cg
     - every start that a list engine takes
     - the list engine (2), with the other list engine idle or decoding (2),
       not crossed

Line and branch figures merge the generate copies of the two list engines,
so engine_cg is what shows that list engine 1 ran. Its two coverpoints are
not crossed, because a start on list engine 1 while list engine 0 is idle
depends on the timing of a test.

The abort phases of DECODE and SEARCH are queued (completed with tag 0, so
the descriptor was never read), held (read but never dispatched), staged
(the second job at the decoder), front end (no decode of the job has
started), decoding and result write (after a verdict). The ENCODE phases are
queued, held, construction and output. The encoder asks for its masks as it
starts the payload read, so the read is counted with construction. The
ENCODE code is CRC6 with three parity-check bits, the same with the
minimum-weight parity-check bit, CRC11 with one segment or CRC11 with two
segments. CRC6 always has the parity-check bits and is never segmented, so
these are not crossed. Shortening with the minimum-weight bit is left out
because it needs K/E above 7/16 and E - K + 3 above 192 with K at most 25.

Coverage of the suite on the current tree, from one ``.ci/run`` test stage
followed by ``make coverage``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branch arms
   * - host
     - 253 of 253 (100%)
     - 238 of 238 (100%)
   * - dma
     - 173 of 173 (100%)
     - 158 of 159 (99.4%)
   * - srch
     - 147 of 147 (100%)
     - 174 of 174 (100%)
   * - rrec
     - 97 of 97 (100%)
     - 42 of 42 (100%)
   * - cons
     - 307 of 307 (100%)
     - 209 of 211 (99.1%)
   * - tree
     - 206 of 206 (100%)
     - 142 of 146 (97.3%)
   * - node
     - 397 of 397 (100%)
     - 188 of 192 (97.9%)
   * - sort
     - 53 of 53 (100%)
     - 17 of 17 (100%)
   * - crc
     - 275 of 275 (100%)
     - 174 of 177 (98.3%)
   * - enc
     - 386 of 388 (99.5%)
     - 328 of 332 (98.8%)
   * - common
     - 25 of 25 (100%)
     - 58 of 59 (98.3%)

Every bin of every cover group was hit in that run.

Proofs
------

``make formal`` runs the SymbiYosys tasks described in
``dv/formal/README.md``: the selection rule of gal_sort at full size by
k-induction, its slot and selection properties on two small instances of its
core (L = 2 with 8 candidates and L = 4 with 16), the read-buffer page and
in-flight rules of gal_dma_rd, the ring, dispatch and completion-ring rules of
gal_host, the hand-shake, buffer, job and write rules of gal_srch, and the
rules of the verdict store ``gal_srch_store`` (section Two list engines). The
gal_srch job count is proved by k-induction with helper invariants on the job
table, the gal_srch buffer rules by k-induction with helper invariants on the
pair and engine state, and the other gal_dma_rd, gal_host and gal_srch tasks
are bounded at the depths given there. Each property and each helper invariant is also a
concurrent assertion in the unit's bound checker. A task passes only on its
own ``DONE (PASS)`` line. Tasks named in ``dv/formal/known_failures.txt`` are
reported without failing the target, and the file lists none today. At L = 2
the slot and selection tasks are BMC runs of depth 5, which cover every input
sequence because gal_sort is a feed-forward pipeline. At L = 4 they rest on a
chain of lemma tasks, each proved alone and assumed only by the tasks after
it. The lemmas are properties of the formal wrapper and have no concurrent
assertions in gal_sort_chk. The last run of ``make formal`` (``FORMAL_JOBS=2``)
passed all 26 tasks in 837 s of wall time and 1,256 s of processor time.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line RTL faults, drawn with shuf by
``dv/mutants/draw.py`` across the units from a fixed list of operators,
about half in control logic. These are deliberate test bugs. ``make
mutants`` applies each row to a copy of the tree, builds the row's unit
testbench there, and runs only the runs of the row's test whose coverage data
in ``build/cov/data`` shows the row's line executed, the run that executed it
most often first, until the first failing test line. A row runs its whole
test when its line has no coverage point (a continuous assignment, for
example), when no run executed the line or when its test left no data. A line
that no run executes can still change the design, as M36 does in a function
that Verilator evaluates for a constant table. A failure that comes from the ``timeout`` of a unit target, a build
error or a crash without a test line is no kill, and the row is reported as
an error. A row that its test does not fail must be
proved equivalent by ``make mutants-eqy`` or carry a written waiver, and at
most two rows are waived. Each proved row has a Yosys equivalence script in
``dv/mutants/eqy/``, or an eqy configuration there where the proof needs
eqy's own matching. A script gives every signal of the mutated module that
keeps its name an equivalence cell and proves them together by induction over
five cycles, in one process, where eqy would prove some 12,000 partitions of
gal_sort one process each. M13 keeps eqy, because its proof starts from the
state after one reset cycle and leaves four signals unmatched. The step that M09 adds reads
``winner`` and ``slot_q`` one slot past their end. Such a read returns x, so
the step's if statement never runs in simulation, and the proof shows the
two versions equivalent as Yosys reads them. A row leaves the table only when it does not build or its line is
gone, and new draws only append rows, for example ``draw.py --unit tree
--count 2 --since <commit>`` for two rows on the lines of gal_tree changed
since that commit.

Gate level
----------

``make gate-reset UNIT=<module>`` runs a unit's ASAP7 netlist in Icarus
Verilog from X through reset. It takes the final netlist of the unit's layout
(``6_final.v`` in ``build/pnr/<module>``), else the synthesized netlist of that
run, else that of ``make synth SYNTH_TOP=<module>``. With
``LAYOUT_BUILD=<build>`` the last is the netlist of ``make synth
SYNTH_TOP=<module> LAYOUT_BUILD=<build>`` (``build/synth/<module>-<build>``).
``GATE_NETLIST=<file>`` names another netlist, and ``GATE_SOURCE=<folder>``
takes the netlists from the build folder of another tree. A missing netlist
fails the target, and so do a compile error and a simulation that does not
finish.

``dv/gate/gate_reset.py`` reads the unit's port list from the netlist and
writes a testbench that holds ``rst_n`` low for four clock cycles with every
other input at 0, releases it, and samples the outputs in the middle of each
of the next 64 cycles. The cells are the platform's RVT models and
``empty.v``. The RAM macros are the wrappers in ``rtl/common/macros`` over
plain Verilog copies of their two behavioural models
(``dv/gate/gal_gate_macros.v``), because Icarus cannot parse the instance
count that the project's models keep in a package. The copies return X after
a cycle without a read, as those do. Icarus warns that it ignores three
``ifnone`` paths in the specify block of DFFASRHQNx1. No SDF is loaded, so
the warning does not affect the function.

The check fails when a control bit is X or Z in any sampled cycle, and names
the output or struct field, its port bits and the value. Data bits are
counted but not checked. A bit is a control bit when it belongs to one of
these:

- a one-bit output
- a vector output whose name holds a control word
- a field of a packed-struct output whose own name holds a control word

The control words are valid, ready, last, err, error, abort, aborted, done,
busy, fail and resp, also after an AXI channel prefix (``bresp``), and the
state-like words state, status and phase. A word is matched whole between
underscores, so ``node_last``, ``valid_code`` and ``status`` are control
fields, while mode, class, opcode, buffer and hit fields are data. The field
layout of a struct port comes from slang, which elaborates the unit from
``rtl/gal.f`` (or the file list of the netlists' own tree, ``GATE_RTL``) at
the netlist's build of ``gal_pkg``. That build is the one of
``LAYOUT_BUILD`` or ``BUILD_DEFINES`` when given, else the unit's layout
build for a netlist of ``build/pnr``, else full size. A netlist port whose
width differs from its RTL port fails the target.

``GATE_TIMEOUT`` (seconds, 1,800 unless given) and ``GATE_MEMORY`` (GiB of
address space, none unless given) limit each of ``iverilog`` and ``vvp``, and
the script prints the compile and simulation times and the peak memory.

The table lists the runs with the struct fields counted. The control outputs
column gives the control fields and outputs with their bits.

.. list-table::
   :header-rows: 1

   * - Unit
     - Netlist
     - Control fields of outputs (bits)
     - Result
   * - gal_host
     - ``make synth SYNTH_TOP=gal_host``, RTL of 97c0f8b
     - 20 of 20 (28)
     - passes (compile 9 s, simulation 10 s, 0.4 GB)
   * - gal_host
     - synthesis of ``make pnr UNIT=gal_host``, RTL of 264b2a6
     - 20 of 20 (28)
     - passes (compile 7 s, simulation 7 s, 0.4 GB)
   * - gal_srch
     - ``make synth SYNTH_TOP=gal_srch``, RTL of 627edb6
     - 19 of 19 (26)
     - passes (compile 9 s, simulation 12 s, 0.4 GB)
   * - gal_dma
     - ``make synth SYNTH_TOP=gal_dma``, RTL of 7d7b7ee
     - 34 of 30 (34)
     - passes (compile 4 s, simulation 5 s, 0.3 GB)
   * - gal_rrec
     - ``make synth SYNTH_TOP=gal_rrec``, RTL of 97c0f8b
     - 4 of 4 (4)
     - passes (compile 11 s, simulation 11 s, 0.7 GB)
   * - gal_crc
     - ``make synth SYNTH_TOP=gal_crc``, RTL of 9c0f126
     - 4 of 4 (4)
     - passes (compile 30 s, simulation 33 s, 1.2 GB)
   * - gal_cons
     - ``make synth SYNTH_TOP=gal_cons``, RTL of 471c376
     - 8 of 8 (8)
     - passes (compile 44 s, simulation 14 s, 0.7 GB)
   * - gal_enc
     - ``make synth SYNTH_TOP=gal_enc``, RTL of cc13170
     - 11 of 11 (18)
     - passes (compile 17 s, simulation 15 s, 1.0 GB)
   * - gal_sort
     - ``make synth SYNTH_TOP=gal_sort``, RTL of ffce205
     - 3 of 2 (10)
     - passes (compile 6 s, simulation 5 s, 0.4 GB)
   * - gal_tree
     - ``make synth SYNTH_TOP=gal_tree``, RTL of 49e6989
     - 16 of 16 (16)
     - fails, ``tree_node_llr_first`` and ``tree_node_llr_last`` are X in
       all 64 cycles (compile 315 s, simulation 121 s, 7.3 GB)
   * - gal_tree
     - ``make synth SYNTH_TOP=gal_tree LAYOUT_BUILD=list2-n128``, RTL of
       5c0a4fa
     - 16 of 16 (16)
     - passes (compile 6 s, simulation 5 s, 0.4 GB)
   * - gal_node
     - ``make synth SYNTH_TOP=gal_node``, RTL of 14a356a
     - 40 of 8 (40)
     - fails, ``node_crc_bits.decode_last`` (port bit 0) is X in all 64
       cycles (compile 75 s, simulation 79 s, 5.1 GB)
   * - gal_node
     - synthesis of ``make pnr UNIT=gal_node`` at ``list2-n128``, RTL of
       14a356a
     - 16 of 8 (16)
     - fails, ``node_crc_bits.decode_last`` (port bit 0) is X in all 64
       cycles (compile 9 s, simulation 9 s, 0.6 GB)
   * - gal_node
     - ``make synth SYNTH_TOP=gal_node LAYOUT_BUILD=list2-n128``, RTL of
       b105f43
     - 16 of 8 (16)
     - passes (compile 10 s, simulation 9 s, 0.6 GB)

Six units failed on flags that leave with the data of a port through a
store without reset, so they were X until the first transfer while the
port's valid was reset. Each of these flags is now 0 after reset. A flag
that comes from a plain register has that register reset. A flag that comes
from a FIFO data store or a register slice, which keep no reset, leaves as
the AND of the stored bit and the port's valid, as gal_dma_wr does for
``m_axi_wlast``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Output bits
     - Source
     - Change
   * - gal_dma
     - ``last`` and ``err`` of ``dma_host_rd_beat``, ``dma_srch_rd_beat``
       and ``dma_enc_rd_beat``
     - output FIFO of each channel in gal_dma_rd
     - AND with the valid in gal_dma
   * - gal_dma
     - ``last`` and ``err`` of ``dma_rrec_llr``
     - register slice of gal_dma_pack
     - AND with the valid in gal_dma_pack
   * - gal_crc
     - ``crc_srch_verdict.aborted``
     - verdict FIFO of gal_crc_out
     - AND with the valid in gal_crc_out
   * - gal_cons
     - ``cons_srch_code_rsp.valid_code``
     - last pipeline register of gal_cons_params
     - register reset
   * - gal_cons
     - ``cons_enc_mask.last``
     - mask register slice of gal_cons
     - AND with the valid in gal_cons
   * - gal_enc
     - ``enc_dma_wr_beat.last``
     - beat FIFO of gal_enc_out
     - AND with the valid in gal_enc_out
   * - gal_tree
     - ``tree_node_llr_first`` and ``tree_node_llr_last``
     - second-stage registers of gal_tree_fg
     - registers reset
   * - gal_node
     - ``node_crc_bits.decode_last``
     - node-bits register of gal_node
     - bit held in a register of its own with reset, the data fields
       stay without reset

Each AND adds one gate between a flip-flop and an output port. The
synthesized units keep this setup slack on their output paths: 743 ps in
gal_dma, 866 ps in gal_crc, 757 ps in gal_cons and 772 ps in gal_enc
(``make synth SYNTH_TOP=<module>``). A transfer carries the same flags as
before, and ``make test-dma``, ``make test-crc``, ``make test-cons``,
``make test-enc`` and ``make test-engine`` pass.

gal_tree and gal_node were checked after the change at ``list2-n128`` only
(``make synth SYNTH_TOP=<module> LAYOUT_BUILD=list2-n128``, then ``make
gate-reset UNIT=<module> LAYOUT_BUILD=list2-n128``), because their
full-size synthesis takes an hour or more. Their full-size rows and the row
of gal_node's layout are of the RTL before the change.

The earlier gal_tree and gal_node netlists were made from the tree before the
package's second abandonment threshold, which changed only
``gal_srch_job_t``, and their port layouts are the same in both trees.

Before struct fields were counted, a control output was every one-bit output
and every output named ``*_abort``. The synthesized netlists of gal_dma,
gal_host, gal_sort, gal_enc, gal_rrec, gal_cons, gal_crc and gal_srch of
earlier trees passed under that rule.

gal_dma's ``m_axi_wlast`` is the ``last`` bit of the W channel's register
slice, and each ``*_wr_rsp_err`` is the head of a client's response FIFO.
Neither store is reset, so gal_dma_wr drives each of these outputs as the
AND of its valid and the stored bit, which is 0 after reset while the data
stores stay without reset. The gal_dma row of the Layout chapter (section
Runs) is of RTL with these ANDs, and that section gives the result of ``make
gate-reset UNIT=gal_dma`` on its final netlist.

Whole design
~~~~~~~~~~~~

``make gate-reset UNIT=gal_top`` runs the same check on the ten unit netlists
and gal_top's own netlist from ``make synth-top``. ``make gate-decode`` builds
the top-level testbench in Verilator around the same netlists with the
platform's RVT cell models and the macro models of ``rtl/common/macros``, and
runs one test (``GATE_TEST``, ``decode_latency`` unless given) against the C
model. ``dv/gate/gate_top.py`` wraps gal_top's netlist in a gal_top that
copies out the internal nets the testbench reads, rebuilt from their bits
where the flattened netlist split them. gal_engine is flattened into gal_top's
netlist, which keeps some nets between gal_srch and the list engines only
under the names of each engine's ports (``g_engine[e].u_engine.crc_srch_verdict``).
The script joins those with the last engine's bits first, as gal_top's packed
arrays are laid out, and the wrapper stops the run at time 0 if the width of
a net in the netlist differs from its declaration in gal_top. The script also
replaces the testbench's cover module with an empty one, because its cover
points name RTL nets. The bound checkers of ``dv/chk`` are left out for the
same reason, and so are the engine and verdict store probes, which bind into
gal_engine and gal_srch_store. The tests that read the probes
(``decode_3000``, ``search_noise_time``, ``search_schedule_reuse`` and the six
``engine2`` tests) fail at their start when a probe is not bound, so they
cannot pass at gate level. With
``LAYOUT_BUILD=<build>`` both targets take the netlists of ``make synth-top
LAYOUT_BUILD=<build>``, and ``gate-decode`` builds the testbench and the C
model at that build, as ``make test-top LAYOUT_BUILD=<build>`` does.

Verilator's inlining pass counts the instances of a module once for each of
them, so its time grows with the square of the instances of a cell. The
script therefore spreads the instances of each cell over 32 copies of the
cell's model. Without the copies, the verilation at ``top-small`` was still
in that pass when it was stopped after 20 minutes.

At two list engines the netlists of ``top-small`` hold 654,054 cells. A
verilation of the whole design in one process was killed by the kernel's
out-of-memory handler at 11.6 GB after 211 s. The script therefore names
every unit netlist as a hierarchical block (``units.vlt``), and Verilator
verilates each unit once in a process of its own, so the units of the two list
engines are verilated once for both. Verilator's wrapper of a hierarchical
block updates the block's outputs with nonblocking assignments, so every block
samples its inputs at a clock edge before any block's outputs change. Note
that the first Verilator process keeps all parsed sources (5.9 GB) while two
units are verilated beside it (about 4.2 GB each), so the build needs some
14 GB of memory at its peak.

At full size only the reset check has run. ``make gate-reset UNIT=gal_top
GATE_MEMORY=20`` passes on the netlists of ``make synth-top`` with 18.3 GB in
Icarus. ``make gate-decode-build`` ran out of its 8 GiB limit after 178 s of
verilation, before any C++ was written, and at about 30 KB per cell the 1.85
million cells would need some 55 GB, more than the machine has. Icarus
cannot run the test instead of Verilator, because Icarus 13 rejects
``import "DPI-C"``, by which the testbench calls the C model, and the
unpacked structs of ``dv/tb/gal_tb_pkg.sv``.

The whole design is therefore tested at gate level at ``top-small``
(Synthesis chapter, section Whole design at top-small), with the test
``gate_smoke``. The host model sets up the four rings and the completion
ring, and services the interrupt, with a memory that answers at once. It
writes three DECODE descriptors at L = 2 with clean LLRs of N = 128 codes,
one in each rate-matching mode, and three ENCODE descriptors of N = 128, each
into a ring drawn at random:

.. list-table::
   :header-rows: 1

   * - Job
     - A
     - E
     - Rate matching
   * - DECODE
     - 16
     - 144
     - repetition
   * - DECODE
     - 16
     - 108
     - puncturing
   * - DECODE
     - 40
     - 120
     - shortening
   * - ENCODE
     - 19
     - 144
     - repetition, CRC6 with parity-check bits
   * - ENCODE
     - 20
     - 100
     - puncturing, CRC11
   * - ENCODE
     - 60
     - 120
     - shortening, CRC11

Each DECODE runs through the LLR gather, rate recovery, construction and
the list engine to its result record, whose payload, RNTI, RNTI index,
metric and A must equal the C model's, and the model must decode each clean
frame to the payload of ``dv/py``. Each ENCODE's codeword must equal the one
of ``dv/py`` bit for bit, with the pad bits of its last byte at 0 and nothing
written past it. Every completion record is checked for its tag, status, hit
count and phase, and for following the job's data writes. The test then
requires all six completions, three model hits and at least one interrupt
serviced. It is part of ``make test-top`` at full size, where the same codes
are also N = 128.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make test-top TB_TESTS=gate_smoke COV=0``
     - passes, 78 checks in 842 cycles
   * - ``make test-top TB_TESTS=gate_smoke LAYOUT_BUILD=top-small
       BUILD=build/top-small``
     - passes, 78 checks in 836 cycles, and in 818 to 851 cycles with
       ``+SEED`` and ``+verilator+seed`` of 2 to 9. The testbench build took
       863 s with 8.7 GB at most
   * - ``make gate-reset UNIT=gal_top LAYOUT_BUILD=top-small
       BUILD=build/top-small GATE_MEMORY=12``
     - passes, 14 control fields of 14 outputs (16 bits) checked for 64
       cycles after reset, compile 49 s, simulation 53 s, 6.3 GB at most
   * - ``make gate-decode-build GATE_TEST=gate_smoke LAYOUT_BUILD=top-small
       BUILD=build/top-small GATE_MEMORY=12 TB_JOBS=2``
     - verilation 655 s, 5.9 GB at most in one process and some 14 GB in
       all, C++ compile 468 s with 8.7 GB at most
   * - ``make gate-decode GATE_TEST=gate_smoke LAYOUT_BUILD=top-small
       BUILD=build/top-small GATE_MEMORY=12``
     - passes, 78 checks in 732 cycles, 1.3 s with 50 MB

The last three rows are of the netlists of 5977f15 at two list engines
(Synthesis chapter, section Whole design at top-small), with gal_cons at
-23 ps before placement. ``gate-decode`` ran the build of the row above it,
and the build's binary fails ``+TEST=engine2_stop`` at cycle 0 because no
probe is bound. The two ``test-top`` rows were not run again on this tree.

The platform's models of the two flip-flops in the netlists (DFFHQx4 and
DFFASRHQNx1, the one with asynchronous set and reset that holds every reset
register) are built on sequential UDPs, which update their outputs in
Verilator's active region. A flip-flop that reads another's output at the
same clock edge can then take the new value. In a check of two chained
DFFASRHQNx1, a 1 passed through both at one edge. With the platform's
models ``gate_smoke`` completed no job, and with only DFFASRHQNx1 replaced
it wrote all six completions with tag 0 and status 1. ``make gate-decode`` therefore takes both cells from
``dv/gate/gal_gate_cells.v``, models written from the cells' functions with
nonblocking updates, as the RTL and the macro models have. The reset check
still runs the platform's models in Icarus.

CI time
-------

``.ci/run`` checks the tools, installs ccache and the Python packages where
they are missing, and runs the stages below. Builds, test targets, proofs and
mutant rows take their job count from ``JOBS``, which defaults to ``nproc``,
so a run under ``taskset -c 0,1`` uses two.

.. list-table::
   :header-rows: 1

   * - Stage
     - Command
     - Starts
   * - test
     - ``make test``
     - at once
   * - coverage
     - ``make coverage``
     - after test
   * - lint
     - ``make lint``
     - at once, beside test
   * - elab
     - ``make elab``
     - at once, beside test
   * - formal
     - ``make formal``
     - at once, beside test
   * - mutants-eqy
     - ``make mutants-eqy``
     - at once, beside test
   * - mutants
     - ``MUTANT_EQY=read make mutants``
     - for each test target once test has run it, with half the jobs until test ends

``make test`` runs its targets side by side, each into its own file, and a
unit testbench build takes at most two jobs. The longest step is the build of
the top-level testbench, which every top-level target shares. Its test code
is one process of about 270,000 lines of generated C++, because Verilator
inlines every task into it, so the files holding testbench processes are
compiled without optimization (``dv/tb/tb_cxx.mk``). The engine testbench is compiled
one generated file at a time with the same flags. Verilator's gate pass
took 1,950 s of a 2,126 s verilation of this testbench, so it is turned off
(``-fno-gate``). Built both ways, the testbench gave the same result line and
the same coverage counts in every top-level test. The top-level tests run side
by side on the one binary, the longest first, and the 28 runs of the engine
testbench also run side by side. The gal_dma, gal_host, gal_srch and gal_enc
testbenches and their mutant copies are compiled at ``-O0``, because with
optimization they take minutes to compile and seconds to run.

The rows of a test target start once ``make test`` has run that target,
because they take its coverage data to choose their runs. They get half the
jobs (one on two cores) while the test stage runs and every job once it has
ended (``MUTANT_JOBS_AFTER_TEST``), and a row builds with at most two. A row
copies ``rtl/``, ``dv/`` and the Makefile, applies its line and builds only
its unit's testbench, with coverage as ``make test`` builds it, so the copy
compiles through the object cache of the tree (``build/ccache``) and
recompiles only the generated files that its line changes. For the same
reason the coverage data folder and ``dv/cov/gal_cov_file.sv`` are named
relative to the tree, because the generated code holds both names, and every
testbench with mutant rows is built one object per generated file
(``--output-groups 0``). The first row of each test still runs alone, which
fills the cache for the other rows when ``make mutants`` runs without a test
stage before it. The verdicts of the equivalence proofs are read once
``mutants-eqy`` has ended, which ``.ci/run`` marks with the file named in
``MUTANT_EQY_DONE``. Two proofs run at a time on two cores or more
(``FORMAL_JOBS``).

``.ci/run`` times every stage in a subshell of its own. Bash's ``time`` adds
the processor time of every child that the shell reaps while it runs, and the
side stages are children of the same shell, so without the subshells a side
stage that ends during the test stage is counted in the test stage as well.
The runs below of trees whose ``.ci/run`` had no subshells print test
figures with this error, and the share of the test stage itself is given
beside them where it is known.

The figures below are processor times (user and system, from
``/usr/bin/time``) of single steps with an empty ccache in ``build/ccache``.
The six cores they ran on carried a load of about 40 from other jobs, so their
wall times say little and are left out. A unit testbench is built with
``--binary``, so its figure holds verilation and compilation together.

.. list-table::
   :header-rows: 1

   * - Step
     - Command
     - Processor time
   * - gal_crc testbench build, and its target
     - ``make test-crc``
     - 72 s, 154 s
   * - gal_enc testbench builds (stand-in, shipped gal_cons), and the target
     - ``make test-enc``
     - 69 s and 59 s, 189 s
   * - gal_dma testbench build, and its target
     - ``make test-dma``
     - 100 s, 128 s
   * - RAM wrapper testbenches, and their target
     - ``make test-dma-ram``
     - 6 s each, 12 s
   * - gal_cons testbench build, and its target
     - ``make test-cons``
     - 80 s, 84 s
   * - gal_host, gal_sort, gal_srch and gal_rrec targets with their builds
     - ``make test-host``, ``test-sort``, ``test-srch``, ``test-rrec``
     - 93 s, 103 s, 72 s, 194 s
   * - C model checks
     - ``make model-test``
     - 84 s
   * - the three gal_dma mutant rows
     - ``make mutants MUTANT_ROWS="M01 M02 M03" JOBS=2``
     - 17 s to 29 s a row, 64 s in all
   * - the eight gal_crc and gal_cons rows
     - ``make mutants MUTANT_ROWS="crc cons" JOBS=2``
     - 13 s to 38 s a killed row, 64 s for M09, 203 s in all
   * - the gal_sort, gal_srch, gal_host, gal_enc and gal_rrec rows but M36
     - ``make mutants MUTANT_ROWS="sort srch host enc rrec" JOBS=2``
     - 17 s to 174 s a row, 980 s in all
   * - M36, whose line only a constant function runs
     - ``make mutants MUTANT_ROWS=M36 JOBS=2``
     - 132 s

The unit targets together take about 1,100 s. The test stage of the last full
run of ``.ci/run`` on eight cores before these changes printed 7,950 s
(7,250 s user and 696 s system), a figure that also holds the side stages that
ended during it, which were not recorded. The table below gives the top-level
and engine testbenches step by step, measured on four of six loaded cores with
an empty ccache. The top-level testbench was verilated alone, its test process file
(``Vgal_tb___024root__1.cpp``) was compiled alone and its other files with
``make -j 4``. The top-level tests and the engine runs were started as ``make
test-top`` and ``make test-engine`` start them, three and two at a time. Every
step ran under ``/usr/bin/time``.

.. list-table::
   :header-rows: 1

   * - Step
     - Command
     - User time
     - System time
   * - verilating the top-level testbench
     - ``make build/tb/obj/Vgal_tb``
     - 143 s
     - 29 s
   * - compiling its test process file (4.6 GB peak)
     - ``make build/tb/obj/Vgal_tb``
     - 179 s
     - 267 s
   * - compiling its other files and linking
     - ``make build/tb/obj/Vgal_tb``
     - 313 s
     - 39 s
   * - the 54 top-level tests
     - the runs of ``make test-top``
     - 293 s
     - 1 s
   * - building the engine testbench in four groups at ``-Os``
     - ``make build/engine/obj/Vgal_engine_tb``
     - 450 s
     - 545 s
   * - its 28 runs
     - the runs of ``make test-engine``
     - 50 s
     - 0 s
   * - building the engine testbench one file at a time
     - ``make build/engine/obj/Vgal_engine_tb``
     - 406 s
     - 43 s
   * - its 28 runs
     - the runs of ``make test-engine``
     - 73 s
     - 0 s

The engine testbench is now compiled one generated file at a time with
``dv/tb/tb_cxx.mk``, so its test process is built at ``-O0`` and the design
at ``-O1``. Its build took 44 s less user time and its runs 23 s more, and its
peak memory fell from 1.3 GB to 1.0 GB. The 28 runs gave the same result lines
and the same count at every coverage point. A mutant row of gal_tree or
gal_node now recompiles only the files its line changes instead of one of
four groups, which was not measured.

The system times follow the memory left on the machine more than the build.
While other jobs held the memory, the kernel reclaimed pages at the
compiler's allocations (some 5.7 million allocation stalls in
``/proc/vmstat``), so the test process file took 267 s of system time in this
measurement and 9 s in a later one with memory free. The system time of a run
falls with the peak memory of its compiles, not with its process count.

Testbench and checker code was also tried out of line coverage
(``coverage_off`` in a Verilator control file). No report reads those points,
and the top-level test process carries 2,722 points of ``dv/tb`` and 564 of
``dv/chk`` at every inlined call, some 63,000 counter updates in a 40 MB
file. Without them the file was 36 MB and compiled in 171 s instead of 179 s
with a peak of 3.9 GB instead of 4.6 GB, and the RTL points were the same.
The tests drew different random stimulus from the same seed in that build,
however, and gal_enc lost 3 lines and 1 branch arm in the data of the
top-level and engine runs, so the change was left out.

The tests themselves are not where the processor time goes. The longest
top-level tests are ``decode_full_clean`` (24 s), ``search_random`` (23 s),
``decode_full_ties`` (20 s) and ``decode_class_cover`` (18 s), and every
other test takes 13 s or less, so shortening their random counts can save
tens of seconds at most. The steps in this table and the unit targets add up
to about 2,500 s. The test stages of the later eight-core and six-core runs
used about 2,900 s each once the side stages are taken out of their figures.

A mutant row builds its copy with coverage, as ``make test`` does, so ccache
serves it the objects of the test stage, and it runs only the runs whose
coverage data shows its line executed. In the run of ``make mutants
MUTANT_ROWS="M01 M02 M03" JOBS=2`` in the table of single steps above, the
gal_dma rows stopped after 1 to 7 of the 24 to 45 runs that executed their
lines. A full run of ``.ci/run`` on eight cores of an earlier tree, whose
rows built their testbench without coverage and ran the unit's whole test,
took 3,900 s of processor time in ``make mutants`` and 1,740 s in ``make
mutants-eqy``. No target of this tree reproduces that run.

eqy split gal_sort into 12,456 partitions for M05 and M06 and proved each in a
process of its own. After 683 s of processor time it had proved 3,101 of them
for M05, when it was stopped. The Yosys scripts that replace these
configurations prove M05 in 50 s, M06 in 47 s, M15 in 7 s and M42 in 30 s. The
same scripts applied to the killed rows M04 (gal_sort) and M43 (gal_enc_out)
leave equivalence cells unproven, so they can fail.

The proofs are bounded by processor time instead of wall-clock time. In a run
of ``make formal FORMAL_JOBS=2`` on the loaded cores, the gal_dma_rd release
proof took 1,155 s of wall time for 80 s of processor time, close to its
former wall-clock bound of 1,500 s, and gal_srch's write proof took 1,325 s of
wall time for 100 s. Their bounds no longer depend on the load. The proofs
took these processor times: 9 s to 87 s for the gal_dma_rd tasks (206 s in
all), 10 s to 29 s for the gal_host tasks (64 s), 6 s to 147 s for the
gal_srch tasks (425 s), and 104 s for gal_sort's rule proof. The two listed
gal_sort failures spend their 120 s bound in each of their processes, 131 s
and 145 s in all.

The rows of the engine test (gal_tree and gal_node) were not run in this
measurement, because the engine testbench build was held with the top-level
one. Rows on continuous assignments (M07, M08, M14, M25, M33 and M42) run their
whole test. The gal_rrec rows were the dearest, because at two build jobs
Verilator concatenated the generated files of the gal_rrec, gal_srch and
gal_host testbenches into two groups, so a row recompiled half of the gal_rrec
testbench at ``-Os``. A copy built with one job, as on two cores, had no
groups and reused none of the tree's objects.

The figures below are processor times of single steps on two jobs (user and
system, from ``/usr/bin/time``), on a machine where two layout runs held most
of the other cores. The builds ran without ccache and each target ran after
its build. The rows ran after ``make test-<unit>`` had built the tree and left
its coverage data, with ``MUTANT_EQY=read``. Before is the build in two
groups, and after is the build with ``--output-groups 0``.

.. list-table::
   :header-rows: 1

   * - Step
     - Command
     - Before
     - After
   * - gal_rrec testbench build
     - ``make build/rrec/obj/Vgal_rrec_tb``
     - 77 s
     - 131 s
   * - gal_srch testbench build
     - ``make build/srch/obj/Vgal_srch_tb``
     - 33 s
     - 50 s
   * - gal_host testbench build
     - ``make build/host/Vgal_host_tb``
     - 37 s
     - 52 s
   * - the five gal_rrec rows
     - ``make mutants MUTANT_ROWS=rrec JOBS=2``
     - 295 s
     - 159 s
   * - the three gal_srch rows
     - ``make mutants MUTANT_ROWS=srch JOBS=2``
     - 94 s
     - 70 s
   * - the three gal_host rows
     - ``make mutants MUTANT_ROWS=host JOBS=2``
     - 53 s
     - 38 s

With the absolute names of the coverage folder and file, a copy of the tree
with no line changed generated two files that differed from the tree's build
(19 of 21 ccache hits for the gal_crc testbench, 21 of 21 with relative
names). In the engine testbench these two files take 4.5 s to compile, which
every gal_tree and gal_node row saved. The verilation of the engine
testbench, about 63 s, is repeated by each of its rows, and ``-fno-gate`` cut
it by about 5 s only, so the gate pass stays on there.

The unit testbenches outside ``QUICK_BUILDS`` were built and run at each
optimization level, without ccache. The build and target columns are
processor times.

.. list-table::
   :header-rows: 1

   * - Testbench
     - ``-Os`` build, target
     - ``-O1`` build, target
     - ``-O0`` build, target
   * - gal_crc
     - 44 s, 48 s
     - 38 s, 49 s
     - 27 s, 69 s
   * - gal_cons
     - 58 s, 3 s
     - 53 s, 3 s
     - 36 s, 22 s
   * - gal_sort
     - 52 s, 3 s
     - 55 s, 2 s
     - 35 s, 34 s
   * - gal_rrec
     - 77 s, 3 s
     - 73 s, 4 s
     - 50 s, 28 s

For each of the four, the build and target together at ``-O1`` come within
6 s of ``-Os``, and ``-O0`` saves at most 3 s or costs up to 15 s, so they keep
Verilator's default. The gal_dma, gal_host, gal_srch and gal_enc testbenches
took 257 s, 99 s, 82 s and 51 s to build at ``-O1`` against 56 s, 37 s, 33 s
and 33 s at ``-O0``, and their targets ran about 10 s longer at most at ``-O0``,
so they stay at ``-O0``. Most of the gal_crc target is its case generator,
which starts Python once for each of its 24 runs.

The README gives the last run of ``.ci/run`` on two cores, with the wall and
processor time of each stage. On two cores the side stages share the cores
with the test stage, so their wall times are several times their processor
times. The test stage ends with test-top (the top-level testbench build and
its tests), and the mutant rows of the top-level targets follow it, so these
two set the wall time of the run. The one-engine release tree (2f0be07)
took 2,623 s on two cores, with test 2,297 s and mutants 2,621 s of wall
time.

Two full runs of ``.ci/run`` of trees before the one-engine release, whose
``.ci/run`` had no subshells, were made on an 8-core machine that other
builds shared, each with an empty HOME and a cold build folder. No target of
this tree reproduces them. On six cores (``taskset -c 2-7``, ``JOBS=6``) the
run took 1,583 s of wall time and printed about 12,600 s of processor time:
test 7,160 s (about 2,910 s of its own), mutants 3,393 s, formal 1,218 s,
mutants-eqy 306 s, lint 294 s and elab 256 s, about 8,400 s once counted
once. It failed only in gal_srch's cover task (``srch:cover``). The run on
two cores (``taskset -c 0,1``, ``JOBS=2``), of an older tree, did not finish
its mutant rows and gives no total, and its elab stage ran out of memory.
Its test stage took 4,768 s of wall time and printed 3,875 s of processor
time (about 3,300 s of its own), and formal took 4,994 s and 1,521 s beside
it. The printed test figure on six cores is nearly twice the one on two,
because the mutants stage ended during the test stage on six cores and not
on two.
