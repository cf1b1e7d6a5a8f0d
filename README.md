# Galliard-SCL

Galliard-SCL is a 5G NR control-channel polar codec subsystem in SystemVerilog.
It contains a CRC-aided fast successive-cancellation list decoder for downlink
control information (L = 1, 2, 4 or 8, N = 32 to 512), a manager for DECODE and
blind-search jobs, and an uplink control encoder (N up to 1,024), behind
AXI4-Lite registers, four job rings and a 128-bit AXI4 manager. It runs on one
clock with a 600 MHz target on the ASAP7 slow corner.

Version 0.9. The release criteria are not met yet: no unit has a routed
layout, gal_tree and gal_node have no passing timing figure, and the
noise-only decode time misses its target (see the known issues).

```
                 AXI4-Lite                                    irq
                     |                                         ^
                +----v-----------------------------------------+---+
                |  gal_host   registers, 4 submission rings,        |
                |             descriptor check, dispatch,           |
                |             completion ring, coalescing           |
                +----+--------------------------+-------------------+
                     | DECODE / SEARCH          | ENCODE
                +----v------+             +-----v------+
                |  gal_srch |             |  gal_enc   |<----+
                +--+---+--+-+             +-----+------+     |
          fill     |   |  |  build              |   masks     |
          +--------+   |  +---------+           |             |
     +----v-----+      |      +-----v-----+     |             |
     | gal_rrec |      |      | gal_cons  |-----+-------------+
     +----+-----+      |      +-----+-----+
          | root LLRs  | start      | schedule, context
     +----v------------v------------v-----------------------+
     |  list engine: gal_tree -> gal_node -> gal_sort       |
     |               ^---------- survivors ----+            |
     |               gal_crc (per-path CRC, verdict)        |
     +------------------------------------------------------+
                gal_dma: AXI4 manager, 128-bit, 8 reads in flight
                (descriptors, candidate lists, LLR gather, payloads,
                 hit records, codewords, completions)
```

The specification is in `doc/`: `interface.rst` (ports, registers, descriptors,
records, ordering rules), `algorithm.rst` (the bit-true decoder and the list
engine), `encoder.rst` (the bit-true uplink encoder), `verification.rst`
(testbenches, coverage, proofs, mutants and CI) and `design_review.rst` (faults
found in the plan, their fixes and the tests that cover them). The register
header for software is `sw/gal_regs.h`.

## Features

- DECODE jobs: code parameters and rate-matching mode per TS 38.212, LLR
  gather, rate recovery into banked root buffers with puncture and shortening
  fill and saturating repetition combining (one adder per gather lane),
  frozen set and input-interleaver table, node schedule, list decoding at
  L = 1, 2, 4 and 8, distributed CRC24C with up to four RNTIs and sticky fail
  flags, and the 32-byte result record.
- Every node class: gal_cons emits and gal_node decodes leaf, rate-0, rate-1,
  REP, SPC and Type-I to Type-V nodes at sizes up to 32, at every list size.
- Early end: gal_crc checks each node's bits off the list-step loop and stops
  the decode, like an abort and within 9 cycles, when every path is flagged
  or the metric abandonment rule holds. The engine never waits for gal_crc
  except for room in its 8-entry report queue. The rule compares the best
  unflagged path's absolute metric with the reliability of its frozen
  decisions, the descriptor's threshold sets it (zero disables it), and the
  default for software is 0x5600 (`GAL_ABANDON_DEFAULT` in `sw/gal_regs.h`).
- The front end of the next hypothesis (gather, recovery, construction)
  overlaps the running decode through two buffer pairs that carry the whole
  hypothesis context.
- SEARCH jobs: candidate list fetch and check, duplicate merging, both
  payload sizes back to back, the better of two passing sizes, nested
  duplicate hits dropped, hits in candidate order.
- ENCODE jobs: CRC6 or CRC11, two-segment splitting, parity-check bits,
  masks requested with the payload read, polar transform 64 bits per cycle
  into two ping-pong codeword buffers, sub-block interleaving, bit selection
  for every mode and the channel interleaver.
- gal_dma: eight reads in flight, with a read buffer reserved in pages so
  that a client that stops taking data cannot block the others.
- Host control: strict ring priority with one holding slot per ring, full
  descriptor checking, completions in finishing order after the job's data
  writes, a kept-and-retried record after a completion write error, abort,
  interrupt coalescing by count and timer.

The per-path LLR stage memories of gal_tree are flip-flop arrays behind the
common wrapper `rtl/common/gal_ram_2r1w_flop.sv`, because each path reads 128
and writes 64 LLRs per cycle, a shape that no ASAP7 macro has.

## Build and test

The CI command is `.ci/run`. It installs ccache with apt where the machine
lacks it, and py3gpp 0.6.0 and NumPy with pip. It runs `test` with `lint`,
`elab`, `formal` and `mutants-eqy` beside it, then `coverage` on the data of
the test runs, then `mutants`. A stage that fails fails the run, and the
later stages still run.

| target | what it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on `gal_top` |
| `test` | every unit testbench, the model self-test and the top-level tests, on fixed seeds from random initial state with assertions on; a test listed in `dv/known_failures.txt` is reported but does not fail the run, and a listed one that did not run fails it |
| `coverage` | line and branch figures per unit of `rtl/` and the top-level cover points, from the data that `test` left; fails under 90% or on a cover point never hit |
| `elab` | Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net |
| `formal` | the SymbiYosys proofs of `dv/formal/README.md`; a proof listed in `dv/formal/known_failures.txt` is reported but does not fail the run |
| `mutants`, `mutants-eqy` | the rows of `dv/mutants/mutants.tsv`, each applied to a copy and run against its unit's test, and the equivalence proofs of the rows that survive |
| `model-bler`, `model-noise` | long error-rate and noise decode-time runs of the C model |
| `test-top-3000` | 3,000 quantized AWGN DECODE frames, RTL against the model, about a quarter of them with the default abandonment threshold |
| `test-top-noise [NOISE_FRAMES=<n>]` | the top-level noise-time test with 200 noise frames per level unless given |
| `synth [SYNTH_TOP=<module>]` | synthesis and pre-placement timing at the slow corner of the whole design or of one unit, with slack, cells and area per unit and the list-step loop stage by stage |
| `pnr UNIT=<module>`, `pnr-report UNIT=<module>` | the OpenROAD flow on ASAP7 from `syn/config.mk` and `syn/constraint.sdc`, and the table row of a finished run |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and eqy,
ccache, Python 3 with NumPy and py3gpp 0.6.0. py3gpp 0.6.0 lacks N selection,
pre-freezing, puncturing and shortening, rate recovery, parity-check bits,
UCI segmentation and the channel interleaver, so the test side implements
those from TS 38.212 in `dv/py/model_nr.py`, `dv/py/nr_polar.py` and
`dv/py/enc_ref.py`. Test inputs that the project writes itself are in
`dv/tests/cases/`, as the deliverable layout places them under `dv/`.

A clean `.ci/run` of this tree, before its last two top-level tests
(search_cover and search_abort_phases) and the last coverage-exclusion and
engine-testbench changes, took 68 minutes on two cores (`taskset -c 0,1`,
empty HOME): test 2,162 s with lint, elab, formal and mutants-eqy beside it,
and mutants 1,905 s. The machine's other six cores were busy with other work
during the run. A run of the tree with those two tests on the other six
cores (`taskset -c 2-7`) beside it took 52 minutes, so the aim of 30 minutes
on eight cores is not shown. Both runs passed test (475 and 477 tests, with
`top.noise_time` listed), formal (15 proofs, three listed) and mutants-eqy
(4 proofs), and failed coverage on exclusions that pointed at moved lines.
`make coverage` on the six-core run's data with the corrected exclusions
passes. In the two-core run every mutant row was killed or proved equivalent
but M09 (waived). In the six-core run M37, which stalls the list engine, gave
no test result within the 1,200 s allowed a row. The engine testbench's only
bound on a stalled decode was then its 4,000,000-cycle simulation limit, and
it now also fails a decode that gives no verdict within 20,000 cycles. With
that, M37 is killed in 236 s (`make mutants MUTANT_ROWS=M37`).

## Measured results

| target | requirement | measured | make target |
|---|---|---|---|
| decode N=512, K=64, L=8, engine start to verdict | at most 1,300 cycles | 390 cycles, 45 list steps | `test-engine` (bench) |
| the same decode at the top level, LLRs resident to verdict | at most 1,300 cycles | 463 cycles from gal_rrec's filled handshake to gal_crc's verdict handshake, 477 from the last LLR beat to the result write, 528 in the completion record (from dispatch) | `test-top` (decode_latency) |
| list-step loop | 6 cycles budgeted | 4 cycles, 4.67 on average for SPC and 4.8 for TYPE3 steps | `test-engine` |
| quantized AWGN DECODE frames, RTL against the bit-true model | exact match over 3,000 frames | 3,000 of 3,000 match (2,149 hits, 851 misses, 35,194 checks), a quarter of them decoded with the default abandonment threshold | `test-top-3000` |
| every class at sizes 8, 16 and 32 | reached at L = 1, 2, 4 and 8 | all 108 cells of class x size x L | `coverage` (node_cg) |
| blind search of 40 hypotheses (A=40, L=8, 4 DCI, 36 noise, levels 4, 8, 16) | at most 36,000 cycles, every DCI found | threshold 0: 13,919 cycles with memory latency 1, 14,010 with read latency 4 to 40, write latency 2 to 30, ready 70 to 80% and reordered data. Default threshold: 7,671 and 7,976. Every planted DCI found with its size and RNTI | `test-top` (search_bench, search_bench_default) |
| noise-only mean decode time, RTL, A=40, L=8, default threshold for noise and full decodes, LLRs resident to verdict | at most 45% of a full decode | 54.7%, 50.2% and 43.9% at E = 432, 864 and 1,728 over 200 noise frames per level (58.6%, 57.2% and 57.4% by completion-record cycles), no false hit | `test-top-noise` |
| the same, short run in CI | at most 45% | 56.2%, 51.3% and 45.1% at E = 432, 864 and 1,728 over 24 frames | `test-top` (noise_time) |
| the same, list engine alone, engine start to verdict | at most 45% | 48.2%, 43.8% and 43.5% (seed 1), 53.1%, 43.7% and 42.3% (seed 2), 40 frames each | `test-engine` (noise) |
| noise-only mean decode time, model, levels 4, 8 and 16 | at most 45% | 40.1%, 35.7% and 35.6%, counted in list steps | `model-noise MODEL_NOISE_FRAMES=20000` |
| BLER at 1%, N=512/K=64, default threshold, against float CA-SCL L=8 | within 0.25 dB | 0.158 dB (level 4), 0.203 dB (level 8), 0.213 dB (level 16) | `model-bler` |
| BLER at 1%, N=128/K=40 | within 0.25 dB | 0.026 dB | `model-bler` |
| encode N=1,024 single block, last payload beat to last coded bit | at most 600 cycles | 283 cycles with gal_cons, 315 with a stand-in that answers after 80 cycles | `test-enc` |
| the same at the top level, E from 1,024 to 8,192, no memory latency | at most 600 cycles | 89 to 282 cycles | `test-top` (encode_latency) |
| encoder output at E = 8,192 | 32 coded bits per cycle (plan) | 39.3 bits per cycle on average | `test-enc` (enc_rate) |
| reads in flight on one large gather | 8 | 8 at memory latency 0, 40 and 100 | `test-dma` (in_flight), `test-top` (reads_in_flight) |
| line and branch coverage per unit | at least 90% | lines 98.9% to 100%, branch arms 97.2% to 100% in every unit, every cover point hit | `coverage` |

### Timing and area of units alone

Each unit is synthesized alone by `make synth SYNTH_TOP=<module>` at the slow
corner with a 1,667 ps clock and the ports of `syn/constraint.sdc`. The whole
design has not been synthesized (see the known issues).

| unit | worst setup slack | cells | area (um2) | largest parts |
|---|---|---|---|---|
| gal_host | +465 ps | 35,167 | not recorded | |
| gal_dma | +127 ps | 27,658 | 4,240 | gal_dma_rd 18,065, gal_dma_wr 3,314 |
| gal_srch | +318 ps | 29,862 | not recorded | |
| gal_rrec | +474 ps | 67,947 | 9,083 | root buffer flip-flops with their enables, 16-way read selection |
| gal_cons | +816 ps | 65,090 | 10,900 | gal_cons_pi 26,775, gal_cons_rank 24,017 |
| gal_tree | -55 ps (ports to gal_tree_fg), run stopped before the register paths | 776,047 | 88,100 | gal_tree_fg 467,730, eight LLR stage memories of 28,153 |
| gal_node | -760 ps before its REP and parity stages were split, not timed since | 533,457 before the split | 63,000 | gal_node_prep 25,257 per path, gal_node_rep 16,350 per path |
| gal_sort | +379 ps | 38,026 | not recorded | |
| gal_crc | +313 ps before the abandonment rule and the report queue | 91,479 before them | not recorded | |
| gal_enc | +514 ps | 111,912 | 13,700 | gal_enc_out 44,853, gal_enc_asm 27,678 |

## Layout

`make pnr UNIT=<module>` takes one unit through the stock OpenROAD flow on
ASAP7 at 1,667 ps from the one config `syn/config.mk` and the one SDC
`syn/constraint.sdc`, at the slow (WC) and fast (BC) corners. The SDC gives
every data port a maximum delay of 500 ps and a minimum delay of 50 ps,
referred to the clock pin of a register of the unit, because the units on
both sides of a port hang on the same clock tree. After the flow,
`syn/pnr_corners.tcl` writes the worst setup and hold slack at each corner,
the unrouted nets, the cells, the core area and the utilization, and
`syn/pnr_report.py` prints the unit's table row from that report, the
router's DRC report and the stage logs. It exits non-zero on a missing
report, an unparsed line, a DRC violation, an unrouted net or a negative
slack.

Units past 40,000 cells at full size (gal_tree, gal_crc, gal_enc and gal_rrec)
are laid out at a reduced build. `syn/config.mk` defines `GAL_PNR_REDUCED` for
them in layout runs only, which lowers `DecLogNMax` in `rtl/gal_pkg.sv` from
9 to 8 (N up to 256) and keeps `ListMax` = 8, `NodeMax` = 32 and
`FgWidth` = 64. gal_sort is placed at 30% utilization and density 0.50
because of its 582 ports.

No unit has a routed layout yet.

| unit | stage reached | figures | make target |
|---|---|---|---|
| gal_sort | detailed routing, first pass | after global routing setup slack +223 ps at WC, no hold violation, no overflow. The router's memory grew by about 0.35 GB per percent of its first pass with no violation open, and the run was stopped by the system at 9.4 GB | `pnr UNIT=gal_sort` |
| gal_srch | detailed routing, second pass | clock tree with no hold violation, setup slack +105 ps after global routing, 6,565 violations after the first pass and 5,132 halfway through the second, stopped at 8.9 GB to free memory for CI runs | `pnr UNIT=gal_srch` |
| gal_dma | clock tree synthesis, before the port delays were referred to a register clock pin | hold repair reached the buffer limit with -89 ps left | `pnr UNIT=gal_dma` |

## Known issues

Failing tests that stay in the suite are listed in `dv/known_failures.txt`
and `dv/formal/known_failures.txt`.

- `top.noise_time` fails. With the default threshold and time counted from
  LLRs resident to the verdict, noise-only decodes take 54.7% and 50.2% of a
  full decode at E = 432 and 864 over 200 frames (`test-top-noise`), against
  45%, and 43.9% at E = 1,728. No noise frame gave a hit. The list engine
  alone comes closer (42% to 53%). A full decode at E = 432 takes 463 cycles
  from LLRs resident to the verdict and 390 from the engine's start, so 73
  cycles of schedule build and start hand-off come first, a fixed cost that
  weighs more in a short decode. The model's figures (40.1%, 35.7%, 35.6%)
  count list steps, while the RTL also spends about 8 cycles between nodes.
  The rule was changed twice and the engine was made to run ahead of
  gal_crc, and the target is still missed.
- The error-rate gap with the default threshold is 0.203 dB and 0.213 dB at
  levels 8 and 16, within 0.05 dB of the 0.25 dB limit.
- A clean frame decoded under an RNTI close in value to the sent one (within
  1 to 101) hits in 5 of 3,000 model trials, always with absolute metric 127.
  The abandonment rule does not reject these hits. A per-hit reliability
  metric is planned work.
- Timing: gal_tree fails alone at -55 ps on a path from its ports into
  gal_tree_fg (the root LLR read data through the lane selection and the
  f and g functions), and its run was stopped before the register paths were
  reported. gal_node failed at -760 ps (from the command register through the
  parity-class lane mask and cost adds) and -516 ps (the REP codeword
  metrics and their ranking). Both ranking paths now take a second cycle,
  which adds one cycle to REP and parity-class nodes, and gal_node has not
  been synthesized since. gal_crc was last timed before the abandonment rule
  and the report queue. The list-step loop therefore has no stage-by-stage
  figure.
- `make synth` of the whole design has not completed. Earlier runs stopped
  on the flow's memory-size check (fixed in `syn/config.mk`), on lack of
  memory at 7.9 GB before technology mapping, and after an hour in Yosys's
  generic optimization. The synthesis of single units runs ABC once per
  path instance, so gal_node took 68 minutes and gal_tree about 40.
- Area: gal_rrec is 67,947 cells, most of them its 8,192 root-buffer flip-flops
  with their enable multiplexers (ASAP7 has no enable flip-flop) and the two
  512-bit read selections, and the project has no clock-gate wrapper.
  gal_node repeats its 32-lane compare and its REP ranking in each of the 8
  paths. gal_crc copies the decided bits of every slot through survivor
  multiplexers at every list step. gal_enc's output stage selects and
  rotates all 1,024 codeword bits on every read. None of these is
  restructured.
- Layout: no unit is routed (see the layout table). gal_sort's detailed
  router runs out of memory, for a reason not found. gal_dma has not been
  run again since the port delays were referred to a register clock pin.
  The reduced build shrinks only gal_tree and gal_rrec. `FgWidth` cannot be
  reduced, because `FgLogWidth`, `FgChunkW`, `LlrRows`, `LlrRowW` and
  `RootRowW` are fixed in the package and gal_tree_fg maps rows for a width
  of 64. N = 128 leaves gal_tree_psum's chunk select with no bits. gal_crc
  and gal_enc do not depend on `DecLogNMax`, and lowering `EncLogNMax` breaks
  port widths in gal_enc_asm and gal_cons_rank, so they have no layout
  config under 40,000 cells, nor has gal_cons (65,090 cells). At the
  reduced build Verilator `-Wall` warns on gal_tree_exec's `cur_base`, and
  gal_rrec's unit test has a directed N = 512 fill that fails.
- Proofs: the gal_sort slot and selection checks (`formal_sort_slots`,
  `formal_sort_selection`) are not decided by k-induction in 120 s, and the
  gal_srch job-count check (`formal_srch_jobs`) reaches step 22 of 24 in its
  600 s. The same properties are checked in simulation by the bound checkers.
  The gal_dma_rd release and data proofs are bounded at depth 8, short of the
  buffer being full.
- Mutants: M09 (the winner loop of gal_crc_path) survives and is waived
  without a proof, because its eqy proof no longer finishes. On two jobs it
  cleared about 600 of its 3,892 partitions in 15 minutes.
- Lines and branch arms that no test reaches are listed in
  `build/cov/uncovered.txt` by `make coverage`: 4 lines and 22 branch arms,
  among them gal_enc_out's abort during the pad state, stalls of gal_enc's
  event queue, and not-taken arms of comparisons in gal_node_rep and
  gal_cons_rank.
- gal_enc gives fewer than 32 coded bits in a cycle at the end of a segment,
  where the last two columns hold fewer than 32 cells between them.
- `make elab` passes with two slang warnings on block-local temporaries in
  gal_dma_rd's bookkeeping block.
