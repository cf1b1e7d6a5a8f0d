# Galliard-SCL

Galliard-SCL is a 5G NR control-channel polar codec subsystem in SystemVerilog.
It contains a CRC-aided fast successive-cancellation list decoder for downlink
control information (L = 1, 2, 4 or 8, N = 32 to 512), a manager for DECODE and
blind-search jobs, and an uplink control encoder (N up to 1,024), behind
AXI4-Lite registers, four job rings and a 128-bit AXI4 manager. It runs on one
clock with a 600 MHz target on the ASAP7 slow corner.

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
records, ordering rules), `algorithm.rst` (the bit-true decoder), `encoder.rst`
(the bit-true uplink encoder) and `design_review.rst` (faults found in the
plan, their fixes and the tests that cover them). The register header for
software is `sw/gal_regs.h`.

## Features

- DECODE jobs: code parameters and rate-matching mode per TS 38.212, LLR
  gather, rate recovery with puncture and shortening fill and saturating
  repetition combining, frozen set and input-interleaver table, node schedule,
  list decoding at L = 1, 2, 4 and 8, distributed CRC24C with up to four RNTIs
  and sticky fail flags, early end when every path is flagged, and the 32-byte
  result record.
- Every node class is shipped: gal_cons emits and gal_node decodes leaf,
  rate-0, rate-1, REP, SPC and Type-I to Type-V nodes at sizes up to 32, at
  every list size (`ConsClassEnable` = 0x1FF in `rtl/gal_pkg.sv`).
- Metric abandonment: each path keeps a reliability sum of its frozen
  decisions, and a decode ends with no hit when the best unflagged path's
  absolute metric is too large for it. The descriptor's threshold sets the
  rule (zero disables it), and the specification gives the default for
  software (0x5600, `GAL_ABANDON_DEFAULT` in `sw/gal_regs.h`).
- The front end of the next hypothesis (gather, recovery, construction)
  overlaps the running decode through two buffer pairs that carry the whole
  hypothesis context. gal_tree starts each node after gal_crc has reported the
  previous node's bits and stop state.
- SEARCH jobs: candidate list fetch and check, duplicate merging, both
  payload sizes back to back, the better of two passing sizes, nested
  duplicate hits dropped, hits in candidate order.
- ENCODE jobs: CRC6 or CRC11, two-segment splitting, parity-check bits,
  masks requested with the payload read, polar transform 64 bits per cycle
  into two ping-pong codeword buffers, sub-block interleaving, bit selection
  for every mode and the channel interleaver, read through a banked codeword
  at 32 to 64 coded bits per cycle.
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
lacks it, and py3gpp and NumPy with pip, then runs `test` with `lint`,
`elab` and `mutants-eqy` beside it, then `coverage` on the test stage's data, and `mutants` after it. A stage that
fails fails the run, and the later stages still run.

| target | what it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on `gal_top` |
| `test` | every unit testbench, the model self-test and the top-level tests, on fixed seeds from random initial state with assertions on; a listed known failure is reported but does not fail the run, and a listed one that did not run fails it |
| `coverage` | merges the line, branch and cover-point data that `test` left in `build/cov/data` and fails when a unit of `rtl/` has under 90% of its lines or branches, a run left no data, a line of the data is not understood or a cover point of `dv/tb/gal_tb_cover.sv` was never hit; lines left out are listed with their reasons in `dv/cov/exclusions.txt` |
| `elab` | Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net |
| `mutants` | the rows of `dv/mutants/mutants.tsv` of the units listed in `dv/mutants/units.txt`, each applied to a copy and run against its unit's test until the first failing test line, and the proof of every row waived as equivalent |
| `mutants-eqy` | the eqy proofs of the rows waived as equivalent, each stopped after 30 minutes (`EQY_TIMEOUT`); a proof that does not pass fails |
| `formal` | the SymbiYosys proofs of gal_sort, gal_dma_rd, gal_host and gal_srch in `dv/formal/README.md`, each with its mode, depth, engine and time bound; an undecided or timed-out proof fails, and one listed in `dv/formal/known_failures.txt` is reported but does not fail the run |
| `model-bler`, `model-noise` | long error-rate and noise decode-time runs of the C model |
| `test-top-3000` | 3,000 quantized AWGN DECODE frames, RTL against the model, about a quarter of them with the default abandonment threshold |
| `test-top-noise [NOISE_FRAMES=<n>]` | the top-level noise-time test with 200 noise frames per level unless given |
| `synth [SYNTH_TOP=<module>]` | synthesis and pre-placement timing at the slow corner of the whole design or of one unit, with slack, cells and area per unit |
| `pnr UNIT=<module>` | the OpenROAD flow on ASAP7 from `syn/config.mk` and `syn/constraint.sdc`, then the layout report below |
| `pnr-report UNIT=<module>` | the layout table row of a finished `pnr` run |
| `cells-enc` | the cell count of gal_enc from a generic Yosys synthesis |

In CI, `mutants` reads the verdicts that `mutants-eqy` left in
`build/mutants-eqy` (`MUTANT_EQY=read`). Run alone, it proves them itself.
New mutant rows are drawn with `dv/mutants/draw.py`, for example
`--unit tree --count 2 --since <commit>` for two rows on the lines of
gal_tree changed since that commit. Rows are only ever appended.

### CI time

Builds, test targets, proofs and mutant rows take their job count from
`JOBS`, which defaults to `nproc`, so a run under `taskset -c 0,1` uses two.
A unit testbench build takes at most two jobs, because the test stage runs
several side by side. The top-level testbench is built once and shared by
every top-level target. Its test code is one process of about 270,000 lines
of generated C++, because Verilator inlines every task into it, so the
files holding testbench processes are compiled without optimization
(`dv/tb/tb_cxx.mk`). Verilating it takes about 650 s on one core, which is
the longest serial step of the run.

The gal_dma, gal_host, gal_srch and gal_enc testbenches and their mutant
copies are compiled at `-O0`, because with optimization they take minutes
to compile and seconds to run. The others keep Verilator's `-Os`, where the
slower runs would cost more than the compile saves. Generated C++ goes
through ccache (`build/ccache`), so a mutant copy recompiles only the files
its changed line alters. Most of a unit's code is one file whose
declarations change with the mutant, so the saving is small except for the
engine testbench, whose code is split into many files.

The table gives processor time (user and system) per stage, measured with
`JOBS=2` on a loaded machine, before and after the build and scheduling
changes above. Builds start from an empty cache, and mutant rows from the
cache that the unit builds left. A mutant row is one copy's build and its
test up to the first failing line.

| stage | before (s) | after (s) | measured with |
|---|---|---|---|
| `lint` | 51 | 51 | `make lint` |
| `elab` | 172 | 172 | `make elab` |
| `test` | 2,334 | 2,059 | each binary and each `test-*` target alone; the top level is 648 s of Verilator, 405 s of C++ and 152 s of cases and runs |
| `mutants-eqy` | not in CI | 1,224 | `make mutants-eqy [MUTANT_ROWS=<row>]` (M05 549, M06 548, M13 68, M15 59) |
| `mutants` | 3,317 | 2,323 | `make mutants MUTANT_ROWS=<row>` for one row of every unit, times three rows, six for the engine; after: gal_dma 47, gal_crc 62, gal_sort 38, gal_host 12, gal_srch 28, gal_enc 40, gal_rrec 39, gal_cons 28 and engine 240 (M22, with the engine objects in the cache, as the test stage leaves them); before: gal_dma 199, gal_host, gal_srch and gal_enc estimated from their unit's build and run, the others as after |

From these figures, a run takes an estimated 49 minutes on two cores and
19 minutes on eight, against 51 and 23 minutes before. The proofs, new in
CI, take 10 of the 49 minutes. On two cores the time is the processor
total of each group of stages that run together, over two, because no step
is longer than the rest of its group. On eight, the test stage waits for
the top-level Verilator step and the mutant stage for its longest row.
Neither estimate was checked by a timed `.ci/run` on an idle machine. A
clean `.ci/run` on 8 cores before these changes took 27 minutes (lint 65 s,
test 903 s, elab 222 s and mutants 431 s).

### Coverage

Every testbench is built with Verilator line coverage and user cover points,
and each run writes its own data file to `build/cov/data`, named after the
testbench, the test and the seed. `make coverage` merges these files with
`verilator_coverage` and checks each unit, a unit being one directory of
`rtl/` (`rtl/gal_pkg.sv` counts with `rtl/top/`). Points are counted without
their instance path, so a line is covered when any instance reached it in any
run. The line figure counts the source lines of Verilator's line points. The
branch figure counts branch arms: each `if`, `else if`, `else` and case item,
the missing `else` of an `if`, and both sides of every `?:`. Verilator 5.052
reports the first four as line points of kind `if`, `elsif`, `else` and
`case`, and the others as branch points. Every line and arm that no run
reached is listed in `build/cov/uncovered.txt`. `gal_top` and `gal_pkg` hold
instances, wiring and types only, so they have no points. `make COV=0` builds
the testbenches without coverage, and `make mutants` builds its copies that
way.

The cover points of the top-level tests are in `dv/tb/gal_tb_cover.sv`. Each
bin is reported by name with its hit count, and a bin that was never hit
fails `make coverage`.

| group | sampled at | bins |
|---|---|---|
| `node_cg` | every node start of the list engine | node class x size 8, 16, 32 x L = 1, 2, 4, 8 (108) |
| `search_cg` | every aggregation level in the candidate list of a SEARCH job that completed with STATUS_OK | level x a duplicate entry at that level x one or two payload sizes x a hit at that level x abandonment threshold zero or not (80) |
| `abort_cg` | every job that completed with STATUS_ABORTED | phase of the job when its ring's abort started (16) |
| `encode_cg` | every construction request of an ENCODE job | rate-matching mode x code (11) |
| `host_cpl_cg` | every completion record that the host model collects | ring (4), status (5) |
| `host_priority_cg` | every dispatch | ring r dispatched ahead of an older job of a ring s > r for the same engine (6) |
| `host_irq_cg` | every rising edge of `irq` | COAL_COUNT of 1 reached, COAL_COUNT above 1 reached, COAL_TIMER reached with fewer completions pending |

The abort phases of DECODE and SEARCH are queued (completed with tag 0, so
the descriptor was never read), held (read but never dispatched), staged (the
second job at the decoder), front end (no decode of the job has started),
decoding and result write (after a verdict). The ENCODE phases are queued,
held, construction (up to the last mask beat) and output. The encoder
requests its masks as it starts the payload read, so an abort during that
read cannot be told apart from one during construction and counts as
construction. The ENCODE code is CRC6 with three parity-check
bits, the same with the minimum-weight parity-check bit, CRC11 with one
segment or CRC11 with two segments. CRC6 always has the parity-check bits and
is never segmented, so these are not crossed. Shortening with the
minimum-weight bit is left out because it needs K/E above 7/16 and
E - K + 3 above 192 with K at most 25.

The figures below come from one run of every unit test target and of
`test-top` on the current tree, followed by `make coverage`.

| unit | lines | branch arms |
|---|---|---|
| host | 253 of 253 (100%) | 238 of 238 (100%) |
| dma | 173 of 173 (100%) | 158 of 159 (99.4%) |
| srch | 147 of 147 (100%) | 174 of 174 (100%) |
| rrec | 65 of 65 (100%) | 42 of 42 (100%) |
| cons | 307 of 307 (100%) | 209 of 211 (99.1%) |
| tree | 186 of 189 (98.4%) | 142 of 147 (96.6%) |
| node | 384 of 384 (100%) | 180 of 184 (97.8%) |
| sort | 53 of 53 (100%) | 17 of 17 (100%) |
| crc | 255 of 255 (100%) | 141 of 142 (99.3%) |
| enc | 369 of 373 (98.9%) | 329 of 336 (97.9%) |
| common | 25 of 25 (100%) | 58 of 59 (98.3%) |
| top | no points | no points |

Coverage costs processor time in the test stage, measured in user plus
system seconds with JOBS=2 and ccache off. The engine testbench builds in
600 s with coverage and 411 s without, and its runs take 59.5 s and 22.7 s.
The top-level testbench builds in 1,205 s with coverage, of which Verilator
itself takes 623 s, and its 48 tests run in 285 s. Its build and runs
without coverage have not been measured. The unit targets other than
`test-engine` take 805 s with coverage, builds included, and `make coverage`
takes 3 s. Because the data come from the test runs, CI simulates once.
Where the test stage becomes too slow, the cheapest split is to keep
coverage in the CI builds only and build with `COV=0` everywhere else, as the
mutant copies already do.

Tools: Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with NumPy
and py3gpp 0.6.0 (installed by `.ci/run`). py3gpp 0.6.0 lacks N selection,
pre-freezing, puncturing and shortening, rate recovery, parity-check bits,
UCI segmentation and the channel interleaver, so the test side implements
those from TS 38.212 in `dv/py/model_nr.py`, `dv/py/nr_polar.py` and
`dv/py/enc_ref.py`.

## Measured results

| target | requirement | measured | make target |
|---|---|---|---|
| decode N=512, K=64, L=8, engine start to verdict | at most 1,300 cycles | 384 cycles (45 list steps) | `test-engine` |
| the same decode at the top level | at most 1,300 cycles from LLRs resident | 457 cycles from the filled handshake of gal_rrec to the verdict handshake of gal_crc, 471 from the last LLR beat to the result write, 522 in the completion record (from dispatch) | `test-top` (decode_latency) |
| list-step loop | 6 cycles budgeted | 4 cycles, 4.5 to 4.9 on average for SPC, TYPE3 and TYPE4 steps | `test-engine` |
| quantized AWGN DECODE frames, RTL against the bit-true model | exact match over 3,000 frames | 3,000 of 3,000 match (2,112 hits), 788 of them decoded with the default abandonment threshold | `test-top-3000` |
| every class at sizes 8, 16 and 32 | reached at L = 1, 2, 4 and 8 | all 27 cells at every L | `test-top` (decode_class_cover), `test-engine` (cover) |
| blind search of 40 hypotheses (A=40, L=8, 4 DCI, 36 noise, levels 4, 8, 16), threshold 0 | at most 36,000 cycles | 13,471 cycles with memory latency 1 and no backpressure, 13,421 with read latency 4 to 40, write latency 2 to 30, ready 70 to 80% and reordered data | `test-top` (search_bench) |
| the same search at the default threshold | at most 36,000 cycles | 8,298 cycles with memory latency 1 and no backpressure, 9,714 with the random memory above | `test-top` (search_bench_default) |
| noise-only mean decode time, model, default threshold, levels 4, 8 and 16 | at most 45% of a full decode | 40.1%, 35.7% and 35.6% | `model-noise MODEL_NOISE_FRAMES=20000` |
| noise-only mean decode time, RTL, default threshold for noise and full decodes, E = 432, 864, 1,728, from the filled handshake to the verdict handshake | at most 45% of a full decode | 53.4%, 48.2% and 42.8% over 200 noise frames per level (57.3%, 55.1% and 56.0% by completion record cycles) | `test-top-noise` |
| the same, short run | at most 45% of a full decode | 58.9%, 46.1% and 44.6% over 24 noise frames per level | `test-top` (noise_time) |
| BLER at 1%, N=512/K=64, default threshold, against float CA-SCL L=8 | within 0.25 dB | 0.158 dB (level 4), 0.203 dB (level 8), 0.213 dB (level 16) | `model-bler` |
| BLER at 1%, N=128/K=40 | within 0.25 dB | 0.026 dB | `model-bler` |
| encode N=1,024 single block, last payload beat to last coded bit | at most 600 cycles | 283 cycles with gal_cons idle | `test-enc` |
| the same at the top level, E from 1,024 to 8,192, no memory latency | at most 600 cycles | 89 to 282 cycles | `test-top` (encode_latency) |
| encoder output at E = 8,192 | 32 coded bits per cycle (plan) | 39.3 bits per cycle on average | `test-enc` (enc_rate) |
| reads in flight on one large gather, memory latency 0, 40 and 100 | 8 | 8 | `test-dma` (in_flight), `test-top` (reads_in_flight) |
| CCE gather of an AL16 candidate (112 read beats) | front end within 600 cycles | 112 cycles at latency 40, 166 at latency 100 | `test-dma` |
| clock, units alone, inputs 500 ps after the clock | 600 MHz, ASAP7 slow corner | setup slack gal_host +465 ps, gal_srch +318 ps, gal_sort +379 ps, gal_rrec +651 ps, gal_crc +313 ps (gal_crc before the abandonment rule), gal_dma +127 ps, gal_cons +816 ps | `synth SYNTH_TOP=<module>` |
| clock, whole design | 600 MHz, ASAP7 slow corner | not measured, see the known issues | `synth` |
| clock, gal_sort layout | 600 MHz at WC, no hold violation at BC | after global routing setup slack +223 ps (fmax 692 MHz) and no hold violation, detailed routing not finished | `pnr UNIT=gal_sort` |
| cells of gal_enc | none | 81,314 (generic Yosys synthesis) | `cells-enc` |

## Layout

`make pnr UNIT=<module>` takes one unit through the stock OpenROAD flow on
ASAP7 at 1,667 ps, from the one config `syn/config.mk` and the one SDC
`syn/constraint.sdc`. The SDC gives every data port a maximum delay of 500 ps
and a minimum delay of 50 ps, and the flow times the slow (WC) and fast (BC)
corners. After the flow, `syn/pnr_corners.tcl` loads the final database with
its extracted parasitics and writes the worst setup and hold slack at each
corner, the nets left without a wire, the cells, the core area and the
utilization. `syn/pnr_report.py` then prints one table row for the unit
from that report, the router's DRC report and the stage logs, with the
columns unit, setup slack at WC, hold slack at BC, router DRC violations,
unrouted nets, cells, core area, utilization, wall time, peak memory and make
target. The same row comes from `make pnr-report UNIT=<module>` on a
finished run. The script exits non-zero when a report or a stage summary is
missing, a line does not parse, or the run has a DRC violation, an unrouted
net or a negative slack. No unit has finished the flow yet (see the known
issues).

Cells exclude fillers, decaps and tap cells. Utilization is the area of every
other instance over the core area. Wall time is the sum of the flow's stage
times, and peak memory the largest of them.

| unit | cells after synthesis | make target |
|---|---|---|
| gal_dma | 27,658 | `synth SYNTH_TOP=gal_dma` |
| gal_srch | 29,862 | `synth SYNTH_TOP=gal_srch` |
| gal_host | 35,167 | `synth SYNTH_TOP=gal_host` |
| gal_cons | 65,090 | `synth SYNTH_TOP=gal_cons` |

Most units use the config's defaults (45% core utilization, placement
density 0.60). gal_sort is placed at 30% and 0.50, because its 582 ports and
the hold buffers on its inputs crowd the edges of a small die, and because
the compare of every pair of its 32 metrics sends each metric to 31
comparators.

Units past 40,000 cells at full size (gal_tree, gal_crc, gal_enc and
gal_rrec) are laid out at a reduced build. `syn/config.mk` defines
`GAL_PNR_REDUCED` for them in layout runs only, and `make synth` stays at full
size. The reduced build in `rtl/gal_pkg.sv` lowers `DecLogNMax` from 9 to 8
(N up to 256) and keeps `ListMax` = 8, `NodeMax` = 32 and `FgWidth` = 64.
At that size gal_tree, gal_rrec, gal_crc and gal_enc pass slang with no
warning, and Verilator `-Wall` passes on all but gal_tree (see the known
issues).

## Known issues

Failing tests that stay in the suite are listed in `dv/known_failures.txt`.

- `top.noise_time` fails. With the default threshold on both the noise-only
  and the full decodes, and time counted from gal_rrec's filled handshake to
  gal_crc's verdict handshake, the RTL's noise-only decodes take 53.4% and
  48.2% of a full decode at E = 432 and 864 over 200 frames, against 45%.
  E = 1,728 passes with 42.8%. No noise frame gave a hit. The model meets the
  target (40.1%, 35.7%, 35.6%), but its cycle estimate counts list steps,
  while the RTL also spends fixed cycles per node, which weigh more in a
  short decode.
- The error-rate gap with the default threshold is 0.203 dB and 0.213 dB at
  levels 8 and 16, within 0.05 dB of the 0.25 dB limit.
- The specification does not say whether a hit whose decode is still running
  when a later candidate's gather gets an error response is written and
  counted. `top.search_gather_error` therefore places no hit in the three
  candidates ahead of the failing one.
- A clean frame decoded under an RNTI close in value to the sent one (within
  1 to 101) hits in 5 of 3,000 model trials, always with absolute metric 127.
  The abandonment rule does not reject these hits. A per-hit reliability
  metric is planned work.
- `make synth` of the whole design has not completed. One run stopped on the
  flow's memory-size check for the constant tables (fixed in
  `syn/config.mk`), one was killed for lack of memory at 7.9 GB before
  technology mapping, and a third was stopped after an hour, still in
  Yosys's generic optimization, to leave the machine to the CI run. The
  list-step loop and the units not timed alone (gal_tree, gal_node and
  gal_enc) therefore have no timing figure.
- gal_crc (91,479 cells before the abandonment rule added its multipliers),
  gal_rrec (117,994) and gal_enc (81,314) are past the 40,000-cell single
  layout run. gal_crc copies the decided bits of every slot through survivor
  multiplexers at every list step, and gal_rrec has a saturating adder per
  root entry. A traceback store and per-lane adders would remove most of
  that, and neither is built.
- The reduced layout build leaves gal_crc and gal_enc at full size, because
  neither depends on `DecLogNMax`. Lowering `EncLogNMax` to 9 breaks the port
  widths of gal_enc_asm's mask RAM (`EncChunkW` is fixed at 4) and of
  gal_cons_rank's ROM. gal_crc and gal_enc therefore have no layout config
  under 40,000 cells, and the cell counts of gal_rrec and gal_tree at the
  reduced build have not been measured.
- `FgWidth` cannot be reduced. `FgLogWidth`, `FgChunkW`, `LlrRows`,
  `LlrRowW` and `RootRowW` are fixed numbers in the package, and gal_tree_fg
  maps the stage rows of levels 8, 7 and 6 for 64-wide rows. N = 128 is not
  possible either, because gal_tree_psum's chunk select is left with no bits
  (slang reports a reversed range at gal_tree's `exec_psum_read_chunk`
  connection).
- At the reduced build Verilator `-Wall` warns on gal_tree_exec, where the
  4-bit level indexes the node's 8-bit first bit position (`cur_base`).
- gal_rrec's unit test fails at the reduced build in its directed N = 512
  fill, which the checker's `fill_mode_fits` property rejects. With that one
  fill at N = 256 in a copy of the testbench, seeds 1 to 3 pass.
- gal_sort has no routed layout, because the detailed router runs out of
  memory in its first pass. Global routing ends with no overflow and 24% of
  the routing resource used, after 1,981 hold buffers were added on the
  inputs. One run was stopped at 70% of the first pass with 7,212 open
  violations at 11 GB. In the next, at 4 threads, memory rose from 1.5 GB at
  the start of the pass to 5.3 GB at 10% and 8.6 GB at 20%, with no
  violation yet, and the run was killed for lack of memory at 9.4 GB. At 2
  threads it reached 4.9 GB at 10% and was stopped at 7.1 GB, so the growth
  does not come from the thread count. Its cause within the router has not
  been found.
- `make pnr UNIT=gal_dma` and `make pnr UNIT=gal_srch` stop in clock tree
  synthesis. Hold repair finds 1,529 endpoints with hold violations in
  gal_dma (the worst at -233 ps) and 2,305 in gal_srch (-221 ps), and reaches
  the resizer's buffer limit after 5,819 and 6,173 buffers with -89 ps and
  -101 ps left. Judging by their names, the worst endpoints are registers
  loaded from the unit's ports (in gal_dma the read-address valid, the
  request splitters' address registers and the read data register). The SDC
  measures the 50 ps minimum input delay from the ideal clock edge, while the
  capturing registers see the propagated clock's insertion delay, so every
  short path from a port needs hold buffers. gal_sort took 1,981 of them for
  the same reason. A minimum input delay that accounts for the launching
  unit's own clock insertion delay has not been chosen.
- gal_cons has 65,090 cells after synthesis, past the 40,000-cell single
  layout run, and has no reduced layout config. The reduced build was not
  checked on it.
- gal_node's cell count has not been measured. Its synthesis for the count
  was stopped for lack of memory on the shared machine.
- gal_enc gives fewer than 32 coded bits in a cycle at the end of a segment,
  where the last two columns hold fewer than 32 cells between them.
- `make elab` passes with two slang warnings on block-local temporaries in
  gal_dma_rd's bookkeeping block.
- The one-read-one-write RAM checker is compiled by the top-level, gal_dma
  and RAM testbenches, not by gal_cons's own testbench.
- Mutants: in the last full `make mutants` run, 24 of the 30 rows were
  killed by their tests. M05, M06, M13 and M15 survive and are proved
  equivalent by `make mutants-eqy`, which runs in CI. M13 is proved through
  a harness (`dv/mutants/eqy/M13_read.sv`) that compares the list error
  flag as gal_srch reads it, together with the list done flag, from the
  state after reset. M09 and M19 are waived without a proof, which is the
  limit of two. M09's proof no longer finishes in CI time since gal_crc
  gained the abandonment rule. On two jobs of a loaded machine it cleared
  594 of its 3,892 partitions in about 15 minutes with pdr first, and 420
  in about 10 minutes with sat first, and both runs were stopped. With
  every signal collected into one partition, pdr was still undecided when
  it was stopped after 25 minutes. M19 is
  gal_tree's drain-state busy term, which only matters for an f/g operation
  left by an abort. M10 left the table because the encoder's banked read
  removed its line, and M32 replaced it.
- Lines and branch arms that no test reaches: gal_enc_out's abort during the
  pad state and a failed job's kept status (lines 416 to 417 and 471 to
  472), gal_tree_exec's stop after every path was flagged during the
  descent (342 to 344), an abort at the start of a decode and in the last
  node, stalls of gal_enc's event queue and of its assembly stage, the
  not-taken arms of four comparisons in gal_node_rep, two in gal_cons_rank's
  tie break, and one each in gal_fifo, gal_crc_out, gal_dma_gather_split and
  gal_tree_fg. `build/cov/uncovered.txt` lists them by line and column.
- gal_srch has a bounded proof at depth 24 (`make formal-srch`) that is not
  part of CI.
