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
| `pnr UNIT=<module>` | the OpenROAD flow on ASAP7 from `syn/config.mk` and `syn/constraint.sdc` |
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
| decode N=512, K=64, L=8, engine start to verdict | at most 1,300 cycles | 394 cycles (45 list steps) | `test-engine` |
| the same decode at the top level | at most 1,300 cycles from LLRs resident | 481 cycles from the last LLR beat to the result write, 532 in the completion record (from dispatch) | `test-top` (decode_latency) |
| list-step loop | 6 cycles budgeted | 4 cycles, 4.5 to 4.9 on average for SPC, TYPE3 and TYPE4 steps | `test-engine` |
| quantized AWGN DECODE frames, RTL against the bit-true model | exact match over 3,000 frames | 3,000 of 3,000 match (2,112 hits), 788 of them decoded with the default abandonment threshold | `test-top-3000` |
| every class at sizes 8, 16 and 32 | reached at L = 1, 2, 4 and 8 | all 27 cells at every L | `test-top` (decode_class_cover), `test-engine` (cover) |
| blind search of 40 hypotheses (A=40, L=8, 4 DCI, 36 noise, levels 4, 8, 16), threshold 0 | at most 36,000 cycles | 13,861 cycles with memory latency 1 and no backpressure, 14,049 with read latency 4 to 40, write latency 2 to 30, ready 70 to 80% and reordered data | `test-top` (search_bench) |
| noise-only mean decode time, model, default threshold, levels 4, 8 and 16 | at most 45% of a full decode | 40.1%, 35.7% and 35.6% | `model-noise MODEL_NOISE_FRAMES=20000` |
| noise-only mean decode time, RTL, default threshold, E = 432, 864, 1,728 | at most 45% of a full decode | 55.2%, 50.0% and 44.9%, from LLRs resident to the completion write | `test-top` (noise_time) |
| BLER at 1%, N=512/K=64, default threshold, against float CA-SCL L=8 | within 0.25 dB | 0.158 dB (level 4), 0.203 dB (level 8), 0.213 dB (level 16) | `model-bler` |
| BLER at 1%, N=128/K=40 | within 0.25 dB | 0.026 dB | `model-bler` |
| encode N=1,024 single block, last payload beat to last coded bit | at most 600 cycles | 283 cycles with gal_cons idle | `test-enc` |
| the same at the top level, E from 1,024 to 8,192, no memory latency | at most 600 cycles | 89 to 282 cycles | `test-top` (encode_latency) |
| encoder output at E = 8,192 | 32 coded bits per cycle (plan) | 39.3 bits per cycle on average | `test-enc` (enc_rate) |
| reads in flight on one large gather, memory latency 0, 40 and 100 | 8 | 8 | `test-dma` (in_flight), `test-top` (reads_in_flight) |
| CCE gather of an AL16 candidate (112 read beats) | front end within 600 cycles | 112 cycles at latency 40, 166 at latency 100 | `test-dma` |
| clock, units alone, inputs 500 ps after the clock | 600 MHz, ASAP7 slow corner | setup slack gal_host +465 ps, gal_srch +318 ps, gal_sort +379 ps, gal_rrec +651 ps, gal_crc +313 ps (gal_crc before the abandonment rule), gal_cons +816 ps, gal_dma +127 ps, gal_enc +514 ps. gal_node failed at -760 ps before its REP and parity stages were split, and has not been timed since | `synth SYNTH_TOP=<module>` |
| clock, whole design | 600 MHz, ASAP7 slow corner | not measured, see the known issues | `synth` |
| clock, gal_sort layout | 600 MHz at WC, no hold violation at BC | after global routing setup slack +223 ps (fmax 692 MHz) and no hold violation; stopped in detailed routing | `pnr UNIT=gal_sort CORE_UTILIZATION=30 PLACE_DENSITY=0.50` |
| cells of gal_enc | none | 81,314 (generic Yosys synthesis) | `cells-enc` |

The units below were synthesized alone for ASAP7 with `make synth
SYNTH_TOP=<module>`. Cells and area are the flow's synthesis statistics, and
the two largest parts are named with their own cell counts.

| unit | cells | area (um2) | largest parts |
|---|---|---|---|
| gal_node | 533,457 | 63,000 | gal_node_prep, 25,257 per path (202,056), and gal_node_rep, 16,350 per path (130,800) |
| gal_enc | 111,912 | 13,700 | gal_enc_out 44,853 and gal_enc_asm 27,678, of which 11,092 are its mask store in flip-flops |
| gal_cons | 65,090 | 10,900 | gal_cons_pi 26,775 and gal_cons_rank 24,017 |
| gal_dma | 27,658 | 4,240 | gal_dma_rd 18,065 and gal_dma_wr 3,314 |

The gal_node figures are from before its REP and parity stages were split.

## Known issues

Failing tests that stay in the suite are listed in `dv/known_failures.txt`.

- `top.noise_time` fails. With the default threshold the RTL's noise-only
  decodes take 55.2% and 50.0% of a full decode at E = 432 and 864, against
  45% (44.9% at E = 1,728). The model meets the target (40.1%, 35.7%, 35.6%), but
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
  list-step loop and gal_tree therefore have no timing figure.
- gal_node alone failed setup at -760 ps (`make synth SYNTH_TOP=gal_node`).
  The worst paths ran from the node command through the parity-class costs
  to the SPC candidate metrics (-760 ps), through the REP codeword metrics
  and their ranking (-516 ps), and from the LLR inputs through the
  negation and the 64-lane sums (-207 ps). The parity and REP classes now
  rank their codewords over two cycles, which adds one cycle to the start of
  each such node, and the sums add the ones' complement of negative LLRs
  with a count of them. The unit has not been synthesized since these
  changes, so its slack after them is unknown.
- gal_node is 533,457 cells, most of them repeated per path: every path has
  its own 32-by-32 magnitude comparison and rank counts (25,257 cells) and
  its own sixteen-codeword ranking for the REP classes (16,350 cells).
- gal_crc (91,479 cells before the abandonment rule added its multipliers),
  gal_rrec (117,994) and gal_enc (81,314) are past the 40,000-cell single
  layout run, and none has a reduced-size layout config. gal_crc copies the
  decided bits of every slot through survivor multiplexers at every list
  step, and gal_rrec has a saturating adder per root entry. A traceback store
  and per-lane adders would remove most of that, and neither is built.
- `make pnr UNIT=gal_sort` was stopped in detailed routing (7,212 open
  violations at 70% of the first pass, 11 GB), so its figures are from global
  routing. No other unit has a layout run.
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
