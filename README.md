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

The CI command is

```
make lint test elab mutants
```

| target | what it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on `gal_top` |
| `test` | every unit testbench, the model self-test and the top-level tests, on fixed seeds from random initial state with assertions on; a listed known failure is reported but does not fail the run, and a listed one that did not run fails it |
| `elab` | Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net |
| `mutants` | the rows of `dv/mutants/mutants.tsv` of the units listed in `dv/mutants/units.txt`, each applied to a copy and run against its test |
| `model-bler`, `model-noise` | long error-rate and noise decode-time runs of the C model |
| `test-top-3000` | 3,000 quantized AWGN DECODE frames, RTL against the model, about a quarter of them with the default abandonment threshold |
| `synth [SYNTH_TOP=<module>]` | synthesis and pre-placement timing at the slow corner of the whole design or of one unit, with slack, cells and area per unit |
| `pnr UNIT=<module>` | the OpenROAD flow on ASAP7 from `syn/config.mk` and `syn/constraint.sdc`, then the layout report below |
| `pnr-report UNIT=<module>` | the layout table row of a finished `pnr` run |
| `cells-enc` | the cell count of gal_enc from a generic Yosys synthesis |

A clean `.ci/run` on 8 cores took 27 minutes: lint 65 s, test 903 s,
elab 222 s and mutants 431 s.

Builds, test targets and mutant rows use every core (`JOBS`, default
`nproc`). The top-level testbench is built once and shared by every
top-level target. Its test code is one process of about 270,000 lines of
generated C++, because Verilator inlines every task into it, so the files
holding testbench processes are compiled without optimization
(`dv/tb/tb_cxx.mk`).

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
| the same decode at the top level | at most 1,300 cycles from LLRs resident | 471 cycles from the last LLR beat to the result write, 522 in the completion record (from dispatch) | `test-top` (decode_latency) |
| list-step loop | 6 cycles budgeted | 4 cycles, 4.5 to 4.9 on average for SPC, TYPE3 and TYPE4 steps | `test-engine` |
| quantized AWGN DECODE frames, RTL against the bit-true model | exact match over 3,000 frames | 3,000 of 3,000 match (2,112 hits), 788 of them decoded with the default abandonment threshold | `test-top-3000` |
| every class at sizes 8, 16 and 32 | reached at L = 1, 2, 4 and 8 | all 27 cells at every L | `test-top` (decode_class_cover), `test-engine` (cover) |
| blind search of 40 hypotheses (A=40, L=8, 4 DCI, 36 noise, levels 4, 8, 16), threshold 0 | at most 36,000 cycles | 13,471 cycles with memory latency 1 and no backpressure, 13,421 with read latency 4 to 40, write latency 2 to 30, ready 70 to 80% and reordered data | `test-top` (search_bench) |
| noise-only mean decode time, model, default threshold, levels 4, 8 and 16 | at most 45% of a full decode | 40.1%, 35.7% and 35.6% | `model-noise MODEL_NOISE_FRAMES=20000` |
| noise-only mean decode time, RTL, default threshold, E = 432, 864, 1,728 | at most 45% of a full decode | 58.2%, 56.5% and 48.6%, from LLRs resident to the completion write | `test-top` (noise_time) |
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

- `top.noise_time` fails. With the default threshold the RTL's noise-only
  decodes take 58.2%, 56.5% and 48.6% of a full decode at E = 432, 864 and
  1,728, against 45%. The model meets the target (40.1%, 35.7%, 35.6%), but
  its cycle estimate counts list steps, while the RTL also spends fixed
  cycles per node and about 100 cycles on the verdict and the completion
  write, which weigh more in a short decode.
- The error-rate gap with the default threshold is 0.203 dB and 0.213 dB at
  levels 8 and 16, within 0.05 dB of the 0.25 dB limit.
- The SEARCH tests run with the abandonment rule off. The benchmark with the
  default threshold, and a SEARCH job that meets a bus error, have no test.
- When the preferred size of a candidate repeats an earlier hit, the
  testbench's search reference drops the candidate's hit rather than falling
  back to its other size. No run has exercised the difference.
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
- Mutants: 24 of the 30 rows are killed by their tests. M05, M06, M09 and
  M15 survive and are proved equivalent by `make mutants-eqy`, which is not
  part of CI. M09's line moved when gal_crc gained the abandonment rule, and
  its proof was not run again. M13 (a reset value that every list fetch
  overwrites before it is read) and M19 (gal_tree's drain-state busy term,
  which only matters for an f/g operation left by an abort) are waived
  without a proof. M10 left the table because the encoder's banked read
  removed its line, and M32 replaced it.
- No coverage or formal targets run in CI yet. gal_srch has a bounded proof
  at depth 24 (`make formal-srch`) that is not part of CI.
