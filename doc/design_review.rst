Design review
=============

The architecture was reviewed before design work by engineers who had only the
requirements and the plan. Each finding below came with a concrete failing
case, and the plan was changed before any RTL was written. A second reading of
the plan added the findings marked SR, and the findings marked E were raised
on the plan for the second list engine. DR17 was raised on the plan for the
schedule build rate, and DR16 and DR18 to DR20 on the plan for uplink
decoding in the build ``basestation``, which is not yet built. The last column names the test or
run that covers the finding, or says plainly that none exists yet or that it
has not been run.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Noise-only hypothesis at L=8: killing paths whose CRC bits fail and
       refilling their slots lets each parent keep its CRC-consistent child,
       so CRC bits act as parity bits. For N=512, K=64 every CRC bit lies in
       the last 45% of the decode, so noise decodes run nearly to the end.
     - high
     - A failing path gets a sticky fail flag, keeps competing by metric and
       passes the flag to its children. The decode ends when every valid path
       is flagged. A metric abandonment rule with a per-job threshold ends
       noise decodes early.
     - Sticky flags and the early end: ``make test-crc`` (crc_flips,
       crc_rnti) and ``make test-engine``, where ``gal_crc_chk`` asserts that
       no hit or payload leaves a stopped decode and that a decode with
       threshold 0 never ends on the rule, and ``gal_tree_chk`` that a stop
       flushes gal_node at once and ends the decode within 8 cycles. The
       abandonment rule: ``make test-crc`` (crc_abandon,
       crc_abandon_random), ``make test-engine`` (engine_abandon, the RTL's
       verdict and the way gal_crc ends each decode equal to the model's) and ``make test-top``
       (corner_zero_rule, with thresholds of 0x0001_0001 and 0xFFFF_FFFF).
       ``make model-noise`` measures the noise-only decode time at aggregation
       levels 4, 8 and 16 against the 45% target. ``make test-engine``
       (engine_noise) measures the engine period of noise-only decodes started
       back to back, with gal_crc's verdict behind the next decode, and prints
       the cycles from each stop pulse to the next start. It sets no bound on
       either, so the 1-cycle hand-off after a stopped decode is measured there
       but not checked. ``make test-srch`` and ``make test-cons`` cover that
       hand-off and the kept schedule of a repeated code, and every search test
       of ``make test-top`` runs both. At E = 432 the engine period misses the
       target (45.9% and 48.0% over two seeds of 40 frames), at E = 864 it is
       45.0% and 43.8%, and at E = 1,728 it is met in both seeds. ``make test-top-noise`` and ``make test-top``
       (noise_time) measure the share on the RTL from LLRs resident to the
       verdict at E = 432, 864 and 1,728 with the default threshold. The
       200 frames per level of ``make test-top-noise`` and the 24 of
       ``make test-top`` meet the target. ``make test-top-search-noise``
       measures it in a blind search for each list engine, without the waits
       for the front end, at 44.6% and 45.2% at level 4 and at most 44.0%
       elsewhere over 200 hypotheses per level. ``make test-top``
       (search_noise_time) runs the first 160 of them, within 1.1 points of
       those figures. A list engine's figure moves by about 2 points with the
       hypotheses it draws, so level 4 sits at the target and list engine 1
       misses it by 0.2 to 0.3 points (listed as a known issue).
   * - DR2
     - ENCODE with A=1,013 and E_UCI=4,000 gives two N=1,024 segments. The
       channel interleaver still reads segment 1 while segment 2's transform
       overwrites the single codeword buffer.
     - high
     - Two 1,024-bit codeword buffers in ping-pong.
     - ``make test-enc`` (enc_two_seg: two-segment N=1,024 jobs back to
       back, E up to 8,192 per segment) and ``make test-top``
       (encode_two_seg).
   * - DR3
     - A clean DECODE with A=40 has no place to return its 140-bit payload,
       because the completion record is 16 bytes.
     - high
     - DECODE carries a result address and writes the 32-byte hit record, or
       none, before its completion.
     - ``make test-top`` (decode_clean, decode_l1, decode_n32).
   * - DR4
     - One candidate decoded at A=40 and then A=44. The front end rebuilds the
       input-interleaver table for K=68 while K=64 still decodes, so gal_crc
       maps CRC bits wrongly.
     - high
     - The whole hypothesis context travels with the double-buffered schedule
       and is released with it.
     - ``make test-top`` (decode_b2b: back-to-back jobs of different sizes,
       the DCI in the first and in the second).
   * - DR5
     - Both sizes of one candidate pass. After minimum subtraction both best
       metrics read 0, so the choice depends on decode order.
     - medium
     - Compare absolute metrics, ties to the first size.
     - ``make test-srch`` with a stand-in engine (best of two sizes, with
       ties) and ``make test-top`` (search_two_sizes: one CCE set under two
       sizes with a single hit, checked against the search reference, and
       search_size_repeat: codewords that pass at both sizes, whose hit must
       carry the first size). Both sizes gave the same absolute metric in
       every case of search_size_repeat, so a second size with the lower
       metric is tested only with the stand-in engine.
   * - DR6
     - Sizes 40 and 100 with an AL1 candidate give K=124 > E=108, for which no
       frozen set exists. Candidates with a bad aggregation level or past the
       CCE count were never checked.
     - high
     - gal_srch checks the candidate list before the first decode and skips
       hypotheses with K > E. gal_cons asserts K <= E.
     - ``make test-srch`` (sizes that do not fit, bad lists), the K <= E
       assertion of gal_cons_chk in ``make test-cons``, and ``make
       test-top`` (search_two_sizes with sizes 40 and 100 at AL1, where the
       hit of size 40 must still be written, and search_random, whose lists
       hold bad levels and candidates past the CCE count). ``make
       test-top`` (corner_two_sizes) repeats sizes 40 and 100 at AL1 at
       L = 1, 2 and 4.
   * - DR7
     - An abort or a read error while one buffer pair decodes and the other is
       staged leaves both pairs held, so every later decoder job waits.
     - high
     - Every way a hypothesis ends releases by tag every buffer its job holds
       or has filled, before the completion. An assertion checks both pairs
       free at every job boundary.
     - ``make test-top`` (decode_abort at five phases, each followed by
       decodes that must complete, and decode_bus_error) and ``make
       test-srch`` with the pairs-free assertion of gal_srch_chk, and
       ``make test-top`` (search_abort at five phases of a SEARCH job, and
       search_abort_phases with jobs decoding, staged, held, unread and
       waiting on a hit write, each followed by clean searches with no stale
       hit). ``make test-top`` (corner_abort_sizes) aborts a two-size search
       with the default threshold at a random point at every list size, and
       its hit records must be the first ones of the reference.
   * - DR8
     - Candidates AL8 and AL16 at CCE 0 with the DCI sent at AL16. Both are
       N=512 repetition codes and both pass, so one DCI is reported twice.
     - medium
     - A hit whose start CCE, size and RNTI equal those of a hit already
       written is dropped.
     - ``make test-srch`` with a stand-in engine (duplicate and nested
       candidates) and ``make test-top`` (search_nested: AL8 and AL16 at CCE
       0 with the DCI at AL16 gives exactly one hit).
   * - DR9
     - A 3-cycle list-step loop crossing gal_node, gal_sort and gal_tree cannot
       close at 600 MHz with an 8-of-32 selection.
     - high
     - The loop is budgeted at 6 cycles per list step.
     - ``make test-engine`` measures 4 to 5 cycles per list step and 412
       cycles for the benchmark decode on the full class set, prints the
       cycles per list step of every class and fails any run whose list-step
       loop takes more than 6 cycles. ``make synth SYNTH_TOP=gal_sort``
       times gal_sort alone at +363 ps of setup slack at the slow corner, with
       its inputs arriving 500 ps after the clock. ``make synth
       SYNTH_TOP=gal_tree`` times gal_tree at +262 ps at its worst, register
       to register. ``make synth SYNTH_TOP=gal_node`` times gal_node at +19 ps
       at its worst, with the 32-lane compare of gal_node_prep taken from
       registered magnitudes. ``make synth-top`` times the loop across the
       units of one tree with no path worse than those.
   * - DR10
     - A full decode is much shorter than planned, so the front end never hides
       behind it, and the search budget was miscounted.
     - medium
     - The front end of one hypothesis must finish within 600 cycles at the
       benchmark's memory latency.
     - ``make test-cons`` fails any build over 600 cycles (168 for the
       benchmark code) and ``make test-rrec`` measures 112 cycles for an
       AL16 fill. ``make test-top`` (search_bench, search_bench_default)
       measures the 40-hypothesis search at 12,494 cycles at threshold 0 and
       7,985 at the default threshold with the random memory (seed 1),
       against 36,000. ``make test-top`` (front_end_time) fails a DECODE of
       the benchmark code at E = 432, 864 or 1,728 whose front end, from its
       first LLR read to the decode's start request on an idle engine, takes
       more than 600 cycles with ideal or random memory. With seed 1 it
       measured 108 to 235 cycles.
   * - DR11
     - The whole design is far past what the layout flow routes in one run.
     - medium
     - make synth times the full design, make pnr runs unit by unit, with
       reduced sizes past 40,000 cells and gal_sort at full size.
     - Timed before placement. ``make synth-top`` times the whole design
       (3,507,970 cells at two list engines) from the units' own netlists and gal_top's, all of
       one tree, at +19 ps worst setup slack with no negative slack. Every
       unit synthesized alone with ``make synth SYNTH_TOP=<module>`` has
       positive setup slack, gal_node the least. ``make pnr`` routes gal_host,
       gal_dma, gal_srch and gal_sort at full size, gal_rrec, gal_cons,
       gal_tree, gal_node and gal_crc at their layout builds and gal_enc as
       its four parts, with no DRC violation and no negative slack at either
       corner, gal_srch, gal_rrec and gal_cons at two list engines and the
       others with the release 1.0 RTL.
   * - SR1
     - One abandonment threshold serves AL4 and AL16 hypotheses, but metrics
       scale with the combined LLR magnitudes, so a threshold that stops AL4
       noise early also abandons weak AL16 DCIs.
     - high
     - The best unflagged path's absolute metric is compared with the
       threshold times the reliability of that path's own decisions (its
       node LLR magnitudes weighted by each node's frozen share), scaled by
       the share of decided positions. Metric and reliability both grow with
       the LLR magnitudes, so one threshold serves every level. Punctured
       and shortened codes take a second threshold from bits 31:16 of the
       field, because at the same value they end noise-only decodes later.
     - ``make model-bler`` at levels 4, 8 and 16 with the default threshold,
       counting missed detections, and ``make model-noise`` at the same
       levels. ``make test-top`` (noise_time) measures the RTL at E = 432,
       864 and 1,728 against the 45% target and passes.
   * - SR2
     - ENCODE with A=200 and E_UCI=100 (or A=19 and E_UCI=26) passes a check
       that limits only A and the largest E, so construction is asked for
       more information bits than the code has.
     - high
     - gal_host rejects an ENCODE descriptor when K plus the parity-check bits
       exceeds E for any segment.
     - ``make test-top`` (bad_desc, both cases) and ``make test-host``
       (validity).
   * - SR3
     - A completion write gets an error response. Nothing keeps the record,
       so after the fatal status is cleared the next job's record takes the
       next slot and the failed job never gets its completion.
     - high
     - The failed record and its slot are kept, later completions wait
       behind it, and it is written again when the host clears the fatal
       status.
     - ``make test-top`` (cpl_fatal) and ``make test-host`` (completion
       fatal).
   * - E1
     - Hypothesis h2 on list engine 0 is aborted while the hit of h3 from
       list engine 1 waits in the verdict store. The no-hit verdict of the
       stopped h2 lets h3 commit, so the hit of candidate 3 is written after
       the abort. With a bus error where h2 and h3 are the two sizes of one
       candidate, size 2 is written without its comparison with size 1. A
       pair that is loaded and not started, or still being filled, returns
       no verdict, so the job's completion never comes.
     - high
     - The commit point freezes in the cycle the stop is taken, and no later
       verdict of the job is committed. Every pair the job holds, whether
       running, loaded or part-filled, is released by tag before the store
       is cleared and the completion written.
     - ``make test-top`` (engine2_stop and engine2_stop_random), and
       ``make formal`` (srch_store:order at two list engines and
       srch_store:order_e1 at one) with the stopped-job rule of
       gal_srch_store_chk. All pass.
   * - E2
     - The 60% target for a two-engine search does not follow from a front
       end of 600 cycles per hypothesis. At 600 cycles the single front end
       bounds the 40-hypothesis benchmark at 24,000 cycles in both builds, a
       ratio of 100%.
     - medium
     - The front end of a hypothesis must take at most its gather's beats
       plus 40 cycles from assignment to loaded, and its gather starts as
       soon as its pair is assigned. The benchmark keeps the level mix and
       memory model of the one-engine search_bench.
     - ``make test-top-search-engines`` (search_bench in both builds) and
       ``make test-top`` (front_end_time per level). The benchmark takes
       51.1% of the one-engine cycles with memory latency 1 and 52.2% with
       the random memory model. front_end_time fails and is listed as a
       known issue (see E7).
   * - E3
     - In a two-size search with pairs per list engine, h4 of code C1 lands
       in a pair that holds C2 and h5 of C2 in one that holds C1, so most
       hypotheses rebuild their schedule through the one gal_cons.
     - low
     - Within the chosen list engine a hypothesis takes the free pair whose
       built code matches its own.
     - ``make test-top`` (search_schedule_reuse, which counts rebuilds and
       schedule waits). Its two-size job of 16 hypotheses has 6 rebuilds and
       10 reuses at two engines, against 1 and 15 at one.
   * - E4
     - The noise-only share measured per list engine often has no full
       decode of the same code on that list engine, because the four DCIs of
       two codes fall on the two list engines as timing decides.
     - low
     - The full-decode mean of each code is taken over both list engines,
       which are identical.
     - ``make test-top`` (search_noise_time at levels 4, 8 and 16). It fails
       at levels 4 and 8 and is listed as a known issue.
   * - E5
     - The 1.5 million cells that the second list engine adds were doubted
       from a count of its flip-flops.
     - none
     - Not taken. The figure is the sum of the one-engine syntheses of
       gal_tree, gal_node, gal_sort and gal_crc (1,539,222 cells in the
       Synthesis chapter). The largest part is gal_tree_fg (706,637 cells),
       where the selection of the 128 LLRs that each path reads per cycle
       from its LLR stage memory outweighs the memories' 32,768 flip-flops.
     - ``make synth SYNTH_TOP=<module>`` for each of the four units
   * - E6
     - Job A is stopped while its oldest number (16) still decodes on list
       engine 0 and later numbers (17, 19 and 20) wait in the store. If the
       discarded numbers gave up their entries at once, the next job would
       be given number 24, whose entry is still that of 16, and the aborted
       verdict of 16 would be committed as that of 24.
     - high
     - Numbers leave the store in number order only, a discarded one once
       it is the oldest and its verdict or release is in, and room is
       counted from the numbers that have not left.
     - ``make formal`` (srch_store:order, whose invariant
       entries_hold_open_numbers says that the entries hold exactly the
       numbers from the commit pointer on), the same assertion in every
       simulation, and ``make test-top`` (engine2_stop_random). All pass.
   * - E7
     - The front-end budget (the gather's beats plus 40 cycles from
       assignment to loaded) cannot hold for a hypothesis whose pair must
       rebuild its schedule at levels 4 and 8. A full build of these codes
       takes about 109 cycles against budgets near 68 and 96, builds are
       made one at a time, and in the benchmark's shuffled mix of three
       codes about two of three hypotheses rebuild.
     - medium
     - gal_cons overlaps its builds, so the next build enters the rank
       engine while the last one finishes, and a full build of any code of
       N = 512 is answered within 40 cycles of being taken and builds are
       taken at least once every 24 cycles. The measured figures are in the
       Hypothesis hand-off section of the Algorithm chapter.
     - ``make test-cons`` (cons_build, every code of N = 512 back to back).
       ``make test-top`` (front_end_time, seed 1, ideal memory) now misses
       with 1 of 18, 0 of 13 and 1 of 9 hypotheses at levels 4, 8 and 16,
       both late on their fill (148 and 174 cycles) and built after 32 and
       35 cycles. It is still listed as failing.
   * - E8
     - A stop meets another event of its job in one cycle: a start being
       accepted, a verdict on a list engine that also has a loaded pair of
       the job to release, the commit of one of its numbers, or an
       assignment. Read loosely, a pair whose start is taken is also
       released without a decode, the release is lost behind the verdict so
       the completion never comes, or a committed verdict reaches the hit
       logic after the stop.
     - high
     - No start of a stopped job is offered from the stop cycle on. A
       release without a decode waits a cycle when the list engine's verdict
       takes the store's port. A verdict of the job in the store's output
       register is withdrawn in the stop cycle, and a hypothesis of a
       stopped job is dropped at the issue stage and never assigned.
     - ``make formal`` (srch:held, srch:buffers, srch:writes and
       srch_store:order, whose harnesses take an abort in any cycle), and
       ``make test-top`` (engine2_stop_random). All pass.
   * - DR16
     - A one-segment UCI_DECODE job with odd A (A = 201, E_UCI = 1,024, one
       segment with K = 212) loses payload bit a\ :sub:`0` and shifts the
       rest by one place, because the plan dropped a filler bit whenever A
       was odd. A model written from the same text agrees with the RTL.
     - high
     - The filler bit exists only when the job has two segments and A is
       odd. Segment 1's payload then starts at payload bit (A - 1) / 2.
     - Not yet written: clean frames from the TS 38.212 chain with odd and
       even A in one- and two-segment jobs, payload compared bit for bit, in
       the model and at the top level of ``basestation``.
   * - DR17
     - At the start of a search all four buffer pairs are free, so four
       hypotheses are assigned within a few cycles. The third waits for two
       whole gathers on the one gather stream before its own starts (at
       least 56 cycles at level 4), so a budget of the gather's beats plus
       40 cycles timed from assignment cannot hold at any build rate.
     - medium
     - The front-end budget is timed from the cycle gal_dma takes the
       hypothesis's gather, and the wait from assignment to that cycle is
       reported per level beside it. gal_cons answers a build within 40
       cycles of taking it and takes one at least every 24 cycles (E7).
     - ``make test-top`` (front_end_time in both builds, with the wait
       from assignment reported per level) and ``make test-cons``.
   * - DR18
     - E_UCI = 1,024 gives a triangle side T = 45 and 64 gather beats, and
       the channel deinterleaver's staging memory stalls at most once per
       column or row boundary, up to 88 cycles, so a segment misses a
       front-end budget of twice its beats plus 40. Segment 1 of a
       two-segment job also waits for segment 0's read-out before its gather
       starts.
     - medium
     - The budget of an uplink segment is twice its gather's beats plus 2T
       + 40 cycles from the cycle its gather takes the stream, and the wait
       from assignment is reported beside it.
     - Not yet written: the front-end time of each segment at E_r of 1,024,
       4,096 and 8,192 in one- and two-segment jobs at the top level of
       ``basestation``.
   * - DR19
     - A = 12, E_UCI = 20 gives K = 18, N = 32 and 12 shortened positions,
       which leaves 20 positions for 21 information and parity-check bits,
       so the construction runs out of positions.
     - medium
     - A descriptor is malformed when a segment's K plus its parity-check
       bits exceeds its E_r, for UCI_DECODE and ENCODE alike.
     - ENCODE: ``make test-host`` (the descriptor cases A = 12 with E_UCI
       20 and 21, A = 19 with 27 and 28, against the rule of the Interface
       chapter). UCI_DECODE: not yet written.
   * - DR20
     - A = 12 with E_UCI = 8,192 has N = 256, so 32 copies meet in each
       root position, against a repetition limit of eight copies in the
       plan.
     - low
     - gal_rrec combines up to 32 copies with saturation.
     - Not yet written: a directed test of 32 copies at saturation in the
       model and at the top level of ``basestation``.
