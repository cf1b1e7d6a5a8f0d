Layout
======

Each unit is laid out on its own by the stock OpenROAD flow on ASAP7 at one
clock of 1,667 ps, from the shared config ``syn/config.mk`` and the shared SDC
``syn/constraint.sdc``. Timing is checked at the slow (WC) and fast (BC)
corners. Port delays are referred to the clock pin of a register of the unit,
because the units on both sides of a port hang on one balanced clock tree.

A port between two units is budgeted once for both of them. The driving unit
meets a maximum output delay and the receiving unit a maximum input delay, and
the two add up to the period, so a path that uses the budget of both sides
still fits in one cycle. The receiving unit may count on a minimum input delay
of 50 ps, and the driving unit must provide it through a minimum output delay
of -50 ps. Most unit outputs leave a register, so by default the receiving
unit gets the larger share of the cycle.

Inside gal_cons and gal_enc the parts take the same budgets at their ports.
Some connections between two parts, or from gal_host to a part, pass through
the unit's own cells with no register on the way, and these cells are not
laid out. gal_enc_asm's ``idle`` reaches its own ``start_valid`` through
gal_enc's start logic, and gal_host's ``host_enc_abort`` reaches the start
inputs of gal_enc_load and gal_enc_asm through gal_enc's abort select.
gal_cons_rank's ``idle`` and gal_cons_pi's ``busy`` reach the start inputs
of all three parts of gal_cons through its build queue logic,
gal_cons_sched's ``info_ready`` reaches gal_cons_rank's ``beat_ready``
through a select, and gal_cons_rank's ``beat_valid`` and ``beat_frozen``
reach gal_cons_sched through a gate and inverters. Each of these connections
is split three ways (``own_cell_shares`` in the SDC). The maximum output
delay of the driving side and the maximum input delay of the receiving part
add up to more than the period, and the excess is the share of the own cells
between them. The shares were chosen from the port timing of the parts'
synthesized netlists and of the parts already laid out, so that these still
meet them (section Runs). A port that is on
more than one of these connections has one budget, and the SDC stops if two
rows give it different ones or if the shares of a row do not add up to the
period. The connections are timed whole only before placement, in ``make
synth SYNTH_TOP=gal_cons``, ``make synth SYNTH_TOP=gal_enc`` and ``make
synth-top``.

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum input delay
     - Maximum output delay
     - Reason
   * - every data port not named below
     - 600 ps
     - 1,067 ps
     - default split
   * - ``crc_tree_stop``, ``crc_tree_room`` (gal_crc to gal_tree)
     - 400 ps
     - 1,267 ps
     - gal_tree passes them on to ``tree_node_go`` in the same cycle
   * - ``tree_node_go`` (gal_tree to gal_node)
     - 800 ps
     - 867 ps
     - as above, which leaves gal_tree 400 ps for its own part
   * - ``rd_seg``, ``rd_index`` (gal_enc_asm to gal_enc_load)
     - 400 ps
     - 1,267 ps
     - gal_enc_load answers them on ``rd_data`` in the same cycle
   * - ``rd_data`` (gal_enc_load to gal_enc_asm)
     - 934 ps
     - 733 ps
     - as above, which leaves gal_enc_load 534 ps for its own part
   * - ``crc_srch_verdict`` (gal_crc to gal_srch), all bits but the buffer field
     - 1,000 ps
     - 667 ps
     - before placement the read select of gal_crc's verdict queue drives
       about 120 loads from one cell, and gal_srch stores most of these bits
       with little logic
   * - the buffer field of ``crc_srch_verdict`` (its top bit for each list
       engine)
     - 600 ps
     - 1,067 ps
     - gal_srch selects the pair from it
   * - ``host_enc_abort`` (gal_host) to ``start_valid`` of gal_enc_load and
       to ``start_valid`` and ``mask_open`` of gal_enc_asm
     - 967 ps
     - 1,267 ps
     - leaves 567 ps for gal_enc's abort select and start logic
   * - ``idle`` to ``start_valid`` (gal_enc_asm to itself)
     - 967 ps
     - 1,167 ps
     - leaves 467 ps for gal_enc's start logic
   * - ``idle`` to ``start_valid`` (gal_cons_rank to itself)
     - 867 ps
     - 1,267 ps
     - leaves 467 ps for gal_cons's start logic
   * - ``idle`` of gal_cons_rank to ``start_valid`` of gal_cons_pi and
       gal_cons_sched
     - 917 ps
     - 1,267 ps
     - leaves 517 ps for the start of a build
   * - ``busy`` of gal_cons_pi to ``start_valid`` of gal_cons_rank
     - 867 ps
     - 1,167 ps
     - leaves 367 ps for the build's claim on gal_cons_rank
   * - ``busy`` of gal_cons_pi to the start fields of gal_cons_rank
       (``start_n_log2``, ``start_mode``, ``start_e``, ``start_k``,
       ``start_pc_count``, ``start_pc_wm``)
     - 1,167 ps
     - 1,167 ps
     - leaves 667 ps for the select between an encoder request and a build,
       which drives every field
   * - ``busy`` of gal_cons_pi to ``start_valid`` of gal_cons_pi and
       gal_cons_sched
     - 917 ps
     - 1,167 ps
     - leaves 417 ps for the start of a build
   * - ``info_ready`` of gal_cons_sched to ``beat_ready`` of gal_cons_rank
     - 867 ps
     - 1,267 ps
     - leaves 467 ps for the select by the owner of gal_cons_rank
   * - ``beat_valid`` of gal_cons_rank to ``info_valid`` of gal_cons_sched
     - 867 ps
     - 1,267 ps
     - leaves 467 ps for the gate by the owner of gal_cons_rank
   * - ``beat_frozen`` of gal_cons_rank to ``info_word`` of gal_cons_sched
     - 1,067 ps
     - 1,067 ps
     - leaves 467 ps for the inverters between them

The rst_n of a unit is core_rst_n, driven by the second flop of
gal_rst_sync in gal_top. It falls asynchronously and rises on a clock edge,
so its rise is timed like data. It has a maximum input delay of 500 ps
(``reset_max``) and a minimum input delay of 50 ps (``reset_min``), and ``make
pnr`` checks recovery and removal at every reset pin of the unit at both
corners. gal_top's own reset buffers must deliver the rise to each unit's
rst_n within these limits, which ``make synth-top`` checks in the whole design
(Synthesis chapter, section Reset release in the whole design). The parts of
gal_cons and gal_enc take the same input delay. Neither unit has a reset
buffer of its own, in its RTL or in its synthesized netlist, so the unit's
rst_n runs straight to the rst_n of each part and to the clear pins of the
unit's own registers. ``make synth-top`` checks the release at the unit's
rst_n, and before placement it reaches the parts' rst_n at the same time,
as no cell lies between. What the wire and buffers across the unit's own
cells add after placement has no share of the budget and is not checked,
because the whole design is not laid out. The only timing exception is a
false path from gal_top's rst_n port, which meets only the clear pins of
gal_rst_sync.

The trees before a70f4f7 had an earlier SDC, which gave every data port a
maximum delay of 500 ps and a minimum delay of 50 ps on inputs and outputs
alike and made ``rst_n`` a false path. Its budgets do not add up across a
port and leave the release of the reset untimed, so it signs off no layout.
The figures of this chapter that were timed with it say so, and they are kept
only where they explain the design or a setting.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Action
   * - ``make pnr UNIT=<module>``
     - the whole flow in ``build/pnr/<module>``, then the corner report and
       the table row
   * - ``make pnr-route UNIT=<module>``
     - detailed routing and the later stages from the global route already
       in ``build/pnr/<module>``, then the corner report and the table row
   * - ``make pnr-report UNIT=<module>``
     - the table row of a finished run
   * - ``make pnr-corners UNIT=<module>``
     - the corner report of a finished run again, against the tree's SDC,
       and the table row
   * - ``make gate-reset UNIT=<module>``
     - the gate-level reset check of a unit's netlist (Verification chapter,
       section Gate level)

After the flow, ``syn/pnr_corners.tcl`` loads the final database with the
flow's own extracted parasitics and writes the worst setup, hold, recovery and
removal slack at each corner, the nets of two or more pins with no wire, the
cells (fillers, decaps and taps excluded), the macros, the core area and the
utilization. It times the database against the tree's ``syn/constraint.sdc``
rather than the copy that the flow wrote, so ``make pnr-corners`` signs off a
finished layout again after a budget changes, without laying it out again. The
SDC is copied into the results folder as ``pnr_corners.sdc``, because the
flow's loader reads an SDC only from there. ``make pnr-corners`` removes the
earlier corner report before it starts, because that report is newer than the
final database and would pass for the new one if the step did not run.
``syn/pnr_report.py`` prints the row from that report, the router's DRC report
and the stage logs. Run time is the sum of the stage logs' elapsed times, and
memory is the largest peak of any stage. The script exits non-zero on a
missing report, an unparsed or repeated line, a router DRC violation, an
unrouted net, a corner with no recovery or removal path, a negative slack at
either corner, a corner report older than the final database, or a log of
stages 1 to 5 newer than it, which a run started again after the last finished
one leaves. The worst setup slack is taken over every maximum check, recovery
included, and the worst hold slack over every minimum check, removal included,
so a hold figure equal to the removal figure is that of a reset pin.

``make pnr-corners UNIT=gal_cons_sched``, run on the finished layout of
gal_cons_sched with the split budgets before the own-cell shares, gave
exactly the figures of that layout's own corner step. Timing against the
tree's SDC therefore refers the port delays to the same register clock pin as
the flow's copy does.

Unit settings
-------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Setting
     - Reason
   * - gal_rrec, gal_tree, gal_node, gal_crc
     - their layout build (below)
     - past 40,000 cells at full size
   * - gal_cons
     - laid out as its three largest parts, each at ``enc-n128`` (section
       Parts of gal_cons)
     - past 40,000 cells at every build
   * - gal_enc
     - laid out as its four parts, each at full size (section Parts of
       gal_enc)
     - past 40,000 cells at every build that was tried
   * - gal_sort
     - ``CORE_UTILIZATION`` 50
     - the cells fill the core (see below)
   * - gal_cons_pi
     - ``CORE_UTILIZATION`` 16
     - its 5,262 ports (section Parts of gal_cons)
   * - all others
     - ``CORE_UTILIZATION`` 45, ``PLACE_DENSITY`` 0.60
     - shared default

Layout builds
-------------

A unit past 40,000 cells at full size is laid out at a smaller build of
``rtl/gal_pkg.sv``. Each base size of the package can be lowered by a define,
and every width and table that depends on it is derived from it. A layout
build is a named set of these defines in ``syn/builds.mk``, where each unit
is given its build. ``make pnr`` takes the unit's build, and ``make synth
SYNTH_TOP=<module> LAYOUT_BUILD=<build>`` synthesizes a unit at any build
into ``build/synth/<module>-<build>``.

.. list-table::
   :header-rows: 1

   * - Define
     - Package constant
     - Full size
   * - ``GAL_LIST_MAX``
     - ``ListMax``
     - 8
   * - ``GAL_DEC_LOG_N_MAX``
     - ``DecLogNMax``
     - 9
   * - ``GAL_ENC_LOG_N_MAX``
     - ``EncLogNMax``
     - 10
   * - ``GAL_NODE_MAX``
     - ``NodeMax``
     - 32
   * - ``GAL_FG_WIDTH``
     - ``FgWidth``
     - 64
   * - ``GAL_ENGINE_COUNT``
     - ``EngineCount``
     - 2
   * - ``GAL_UCI_DECODE``
     - ``UciDecode``
     - 0

gal_pkg stops elaboration with an error that names the define at any
combination outside these rules:

- ``EngineCount`` is 1 or 2.
- ``UciDecode`` is 0 or 1.
- ``DecLogNMax`` is 5 to 10.
- ``DecLogNMax`` is 10 exactly when ``UciDecode`` is 1, because no downlink
  code is longer than 512 and the uplink codes reach 1,024.
- ``DecLogNMax`` does not exceed ``EncLogNMax``, because gal_cons ranks the
  decoder's positions from the encoder's reliability table.

Downlink codes keep the nmax of 9 at every build. ``DciLogNMax`` is the
smaller of 9 and ``DecLogNMax``, and gal_cons_params clamps the code length
of a DECODE or SEARCH hypothesis to it.

The layout builds keep ``FgWidth`` at most half of the decoder's N and
``NodeMax`` at most ``FgWidth``, as the full build does, and no other shape
has been tested. A decoder N of 64 and an encoder N of 128 are the smallest sizes that have
been linted, and ``enc-n128`` takes both. An encoder N of 64 does not
elaborate, because it leaves gal_cons_rank's mask-beat index with no bits.
At a decoder N of 128 an f/g width of 64 leaves gal_tree_psum's
chunk select unused, which the lint rejects, so ``n128`` takes an f/g width
of 32.
A build clamps the code length to its own N, so it is not a product
configuration.

K is at most N, so the largest K of a build (``CrcKMax``) is the smaller of
164 and its N, and its largest A (``CrcAMax``) is 24 less. ``CrcKMax`` sets
the entries of gal_cons's interleaver table and the entries that gal_crc
reads from it, the rows of gal_crc's column table, and the number of its
eight-bit chunks, which in turn sets the decided-bit rows of each path.
``CrcAMax`` sets gal_crc's seed table and the payload positions of its output
stage. The per-path state of gal_crc follows ``ListMax``. The interleaver
table holds each entry in the bits of ``CrcKMax``, because an entry is below
K. At full size these are the product's figures: K up to 164 in 21 chunks,
entries of 8 bits, A up to 140 and the whole 160-bit payload.

gal_enc stores N / 128 beats of 128 bits for each segment of an uplink code,
and at least two (``EncSegBeats``), because a segment holds fewer payload
bits than its N. At full size that is the eight beats of the product.

The RAM wrappers ``gal_ram_1r1w`` and ``gal_ram_sp`` map an array of more than
4,096 bits to macros in the ASAP7 build and build a smaller one from flip-
flops. Both return the word read on the clock edge after the read and hold it
until the next read, and a write of ``gal_ram_sp`` leaves its read data
unchanged. A unit must not read a ``gal_ram_1r1w`` at the address that it
writes in the same cycle, because the register-file macros return undefined
data then, and the bound checker ``gal_ram_1r1w_chk`` asserts it. The define
``GAL_MACRO_BITS_MIN`` lowers that limit for a build whose memories shrink
below it. ``enc-n128`` sets it to 1,024, which keeps gal_cons's schedule RAM
(two buffers of 64 records of 14 bits) on a ``fakeregfile_128x64`` macro as at
full size. No other memory of gal_cons or gal_enc reaches 1,024 bits at this
build, and the two units map the same memories to macros as at full size.

A list size of 1 leaves the engine one path. gal_node then keeps a flip list
of one entry, as at L = 2, although no candidate of a one-path decode takes a
flip, and gal_sort ranks its four candidates as one group. A candidate number
holds its path above its number within the path (``CandIdxW``), and at L = 1
the path is a single zero bit, so that gal_node, gal_tree and gal_crc read a
survivor's parent from the same field at every list size.

.. list-table::
   :header-rows: 1

   * - Build
     - Defines
     - Units
   * - ``list2-n128``
     - ``GAL_LIST_MAX=2 GAL_DEC_LOG_N_MAX=7 GAL_FG_WIDTH=16 GAL_NODE_MAX=16``
     - none
   * - ``list2-n64``
     - ``GAL_LIST_MAX=2 GAL_DEC_LOG_N_MAX=6 GAL_FG_WIDTH=16 GAL_NODE_MAX=16``
     - none
   * - ``list1-n128``
     - ``GAL_LIST_MAX=1 GAL_DEC_LOG_N_MAX=7 GAL_FG_WIDTH=16 GAL_NODE_MAX=16``
     - gal_tree, gal_node
   * - ``list1-n64``
     - ``GAL_LIST_MAX=1 GAL_DEC_LOG_N_MAX=6 GAL_FG_WIDTH=16 GAL_NODE_MAX=16``
     - gal_crc, gal_rrec
   * - ``n128``
     - ``GAL_DEC_LOG_N_MAX=7 GAL_FG_WIDTH=32``
     - none (gal_rrec at one list engine)
   * - ``enc-n128``
     - ``GAL_ENC_LOG_N_MAX=7 GAL_DEC_LOG_N_MAX=6 GAL_FG_WIDTH=16
       GAL_NODE_MAX=16 GAL_MACRO_BITS_MIN=1024``
     - gal_cons, gal_enc
   * - ``top-small``
     - ``GAL_LIST_MAX=2 GAL_DEC_LOG_N_MAX=7 GAL_ENC_LOG_N_MAX=7
       GAL_FG_WIDTH=16 GAL_NODE_MAX=16 GAL_MACRO_BITS_MIN=1024``
     - none
   * - ``engine1``
     - ``GAL_ENGINE_COUNT=1``
     - none (the one-engine design)
   * - ``basestation``
     - ``GAL_DEC_LOG_N_MAX=10 GAL_UCI_DECODE=1``
     - none (the base-station design)

``engine1`` is the whole design with one list engine, as in release 1.0.
``basestation`` is a product build, the whole design with decoder N up to
1,024 for uplink decoding. It is the only build with ``UciDecode`` at 1, and
uplink decoding logic is placed only in generate blocks conditioned on that
constant, so that the other builds keep their cells.
``top-small`` is the build of the whole design for its gate-level test
(Synthesis chapter, section Whole design at top-small). No unit is laid out
at it, and ``make test-builds`` runs no unit test at it.

``list2-n128`` and ``list2-n64`` are no unit's build. They are kept in
``LAYOUT_BUILDS`` so that ``make lint`` and ``make test-builds`` cover a
list size of 2.

No test of ``make test-builds`` fails at any build. ``make test-engine``
passes 22 of its 28 runs at ``list1-n128`` and at ``list2-n128``, and bench,
noise and roots print SKIP on both seeds, as their codes need N = 512, L = 8
or nodes of 32 (Verification chapter, section Layout builds). Two of the
directed cases are left out at ``list1-n128`` and four at ``list2-n128``, and
none of the other tests' cases. The abandon test draws its codes at the
build's N and ends 15 to 19 of its 50 decodes a seed on the abandonment rule.

``make test-crc`` passes 18 of its 24 runs at ``list1-n64``. abandon and
accsat print SKIP on both seeds, as every one of their decodes is left out,
and close prints SKIP on both seeds for the reason given there for
``list2-n64``. The passing runs leave out 1 to 39 decodes each, 348 of 1,676
in all. At ``list1-n128``, which ``make test-builds`` does not run for
gal_crc, ``make test-crc LAYOUT_BUILD=list1-n128`` passes 22 runs and prints
SKIP for abandon on both seeds.

Each unit was synthesized at the build it had then by ``make synth
SYNTH_TOP=<module> LAYOUT_BUILD=<build>`` with ``NUM_CORES=2``, one run at a
time, on the RTL named in the table and with the earlier SDC. Cells and area
are those of the synthesis report (``synth_stat.txt``), and the slack is the
worst setup slack at the slow corner before placement (``timing.txt``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells at full size
     - Cells at the build
     - Area
     - Worst setup slack
     - RTL
   * - gal_rrec
     - ``n128``
     - 67,947
     - 23,258
     - 3,079 um^2
     - +683 ps
     - 9324cd9
   * - gal_cons
     - ``enc-n128``
     - 66,202
     - 34,492 and 1 macro
     - 4,974 um^2
     - +546 ps
     - 6605082
   * - gal_tree
     - ``list1-n128``
     - 764,650
     - 20,766
     - 2,538 um^2
     - +503 ps
     - 9b78466
   * - gal_node
     - ``list1-n128``
     - 577,025
     - 32,997
     - 4,048 um^2
     - +326 ps
     - 9b78466
   * - gal_crc
     - ``list1-n64``
     - 98,820
     - 35,139
     - 4,298 um^2
     - +399 ps
     - 9b78466
   * - gal_enc
     - ``enc-n128``
     - 95,830
     - 56,527
     - 6,888 um^2
     - +635 ps
     - 6605082

The area of gal_cons includes its schedule RAM macro (275 um^2).
``make gate-reset UNIT=<module> LAYOUT_BUILD=<build>`` passes on the netlists
of gal_tree and gal_node at ``list1-n128``, of gal_crc at ``list1-n64`` and of
gal_cons and gal_enc at ``enc-n128`` from these runs.

gal_cons spends 16,726 cells at ``enc-n128`` in its reliability ranking and
10,331 in its interleaver table, which holds K up to 64 in entries of 6 bits.
Its schedule RAM is one ``fakeregfile_128x64`` macro. The ranking walks 16
positions a cycle and passes 64, whatever the N, so it shrinks little with
the encoder's N (20,277 cells at ``enc-n256``, below).

gal_enc stays past 40,000 cells at its build, and none of the smaller builds
that were tried brings it under it. It spends 21,949 cells at ``enc-n128`` in
its output stage, 14,894 in its assembly stage and 14,760 in its load stage.
The output stage writes 32 coded bits a cycle, the assembly stage fills 64
mask lanes a cycle and the load stage computes both segment CRCs over 128-bit
beats. These widths are set by the output rate, the mask beat and the bus,
not by a base size, and an encoder N of 64 does not elaborate (see above).
gal_enc is therefore laid out as its parts (section Parts of gal_enc).

``make synth SYNTH_TOP=<module> LAYOUT_BUILD=<build>`` gave these figures at
builds that are not the unit's own, also with the earlier SDC. ``enc-n256``
(encoder and decoder N of 256) is defined in ``syn/builds.mk`` but is not in
``LAYOUT_BUILDS``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells
     - Area
     - Worst setup slack
     - Largest parts
     - RTL
   * - gal_node
     - ``list2-n128``
     - 64,406
     - 7,902 um^2
     - +319 ps
     - 27,721 cells in each of its two paths
     - 9324cd9
   * - gal_crc
     - ``list1-n128``
     - 45,515
     - 5,344 um^2
     - +382 ps
     -  
     - 9b78466
   * - gal_crc
     - ``list2-n64``
     - 41,436
     - 5,163 um^2
     - +399 ps
     -  
     - 9b78466
   * - gal_cons
     - ``enc-n256``
     - 56,990
     - 8,653 um^2
     - +626 ps
     - interleaver table 27,131 cells (K up to 164), ranking 20,277
     - 1a37162
   * - gal_enc
     - ``enc-n256``
     - 70,845
     - 8,681 um^2
     - +612 ps
     - output stage 25,141 cells, load stage 23,184, assembly stage 16,063
     - 2b9943f

Of each gal_node path at ``list2-n128``, 15,637 cells rank the codewords of
the repetition classes, 9,168 prepare the lane sums and 2,729 decode SPC
nodes. The node classes set these (16 codewords over 8 lanes), not a base
size, so gal_node is laid out with one path, where they come to 16,167, 8,929
and 3,088 cells (``list1-n128``, RTL of 9b78466, above).

Two list engines
----------------

The second list engine changed gal_srch, gal_rrec and gal_cons. At two list
engines gal_rrec has four root buffers and 127,666 cells at full size. At
``n128``, its build at one list engine, ``make synth SYNTH_TOP=gal_rrec
LAYOUT_BUILD=n128`` gave 40,369 cells on an earlier two-engine tree with the
earlier SDC, so gal_rrec is laid out at ``list1-n64``. gal_srch does not
shrink at any build, as its widths follow the DCI payload, and it is laid out
at full size. gal_cons is laid out as its parts (section Parts of gal_cons).

Parts of gal_cons
-----------------

gal_cons with its overlapped schedule build is past 40,000 cells at every
build. At ``enc-n128`` it synthesizes to 87,445 cells, against 45,561 for
the release 1.1 RTL, because the 64 walk lanes of gal_cons_rank and the
working interleaver table of gal_cons_pi do not shrink with N, and its banked
schedule memory falls under the macro limit there and is built from
flip-flops. It is therefore laid out as its three largest parts, each at
``enc-n128`` and each as a layout unit of its own from ``syn/config.mk`` and
``syn/constraint.sdc``, as gal_enc's parts are. Each part is the top module,
so its ports take the delays of a unit's ports. ``make pnr``, ``make
pnr-route``, ``make pnr-report`` and ``make gate-reset`` take a part as
``UNIT``. The cells of gal_cons itself (the build queue, the pair split, the
banked schedule memories with their read multiplexers, about 26,500 cells at
``enc-n128``) and gal_cons_params (about 1,100 cells) belong to no part and
are not laid out.

.. list-table::
   :header-rows: 1

   * - Part
     - Function
     - Cells at ``enc-n128``
     - Cells at full size
     - Make target
   * - gal_cons_rank
     - the walk of the per-N reliability table 64 entries a cycle, and the
       pass of 64 positions a cycle into frozen and parity-check masks
     - 32,048
     - 55,227
     - ``pnr UNIT=gal_cons_rank``
   * - gal_cons_pi
     - the interleaver tables of the four pairs and the working table, 16
       entries a cycle
     - 22,868
     - 64,441
     - ``pnr UNIT=gal_cons_pi``
   * - gal_cons_sched
     - node classification of one mask beat a cycle and up to four schedule
       records a cycle
     - 4,932
     - 10,066
     - ``pnr UNIT=gal_cons_sched``

The cells at ``enc-n128`` are those of each part's synthesis in its layout
run with the earlier SDC, on the RTL of d510be2 for gal_cons_rank and of
18578d2 for the other two. Those at full size come from ``make synth
SYNTH_TOP=gal_cons`` (Synthesis chapter). gal_cons_pi drives the four pairs'
tables out on 5,262 ports, which need about 505 um of die perimeter, so it is
laid out at ``CORE_UTILIZATION`` 16. The other two parts take the shared
settings.

The pipeline registers of gal_cons_rank's beat number and last flag
(``beat_index``, ``beat_last``) are reset with the valid flags, because they
are control outputs of a part and must be known after reset, although
gal_cons_sched uses them only with ``beat_valid``. Section Runs gives the
result of ``make gate-reset UNIT=<part>`` on the final netlist of each part.

Parts of gal_enc
----------------

gal_enc is laid out as its four parts, each as a layout unit of its own from
``syn/config.mk`` and ``syn/constraint.sdc``. Every part is under 40,000 cells
at full size, so each is laid out at full size and none has a layout build.
A part's sources are those of its unit (``rtl/enc/enc.f``), and the part is
the top module, so its ports take the delays of a unit's ports, referred to
the clock pin of a register of the part. ``make pnr``, ``make pnr-route``,
``make pnr-report`` and ``make gate-reset`` take a part as ``UNIT``, and
``make synth`` takes it as ``SYNTH_TOP``. The cells of gal_enc itself (its
front end and its job and event queues, 3,652 cells) belong to no part and
are not laid out.

.. list-table::
   :header-rows: 1

   * - Part
     - Function
     - Cells at full size
     - Port bits
     - Make target
   * - gal_enc_load
     - payload read, both segment CRCs and the segment store
     - 23,195
     - 326
     - ``pnr UNIT=gal_enc_load``
   * - gal_enc_asm
     - mask store, u vector 64 positions a cycle with its parity-check bits
     - 20,025
     - 380
     - ``pnr UNIT=gal_enc_asm``
   * - gal_enc_xform
     - polar transform into the two codeword buffers
     - 12,323
     - 2,122
     - ``pnr UNIT=gal_enc_xform``
   * - gal_enc_out
     - bit selection, channel interleaving, codeword writes and done
     - 37,352
     - 2,388
     - ``pnr UNIT=gal_enc_out``

The cells are those of each part synthesized alone (Synthesis chapter,
section Parts of gal_enc). The runs of the parts are in section Runs.

Not every path between the parts starts and ends at a register. gal_enc_load
selects its read data (``rd_data``) from the segment store by gal_enc_asm's
read index (``rd_seg``, ``rd_index``) in the same cycle, so one path runs from
a register of gal_enc_asm through gal_enc_load and back into gal_enc_asm. Each
layout times its own share of that path against the port delays of the table
at the top of this chapter. That share is the worst setup path of
gal_enc_load's layout (section Runs). No run times the whole path after
layout, because the parts are not linked. With the earlier SDC, which left
667 ps between the ports, ``make synth SYNTH_TOP=gal_enc_load`` gave +328 ps
on it, gal_enc_load's worst slack, and ``make synth SYNTH_TOP=gal_enc`` no
path into gal_enc_asm's registers under +690 ps, both on the RTL of 32d9fc2
(Synthesis chapter, section Parts of gal_enc). ``make synth`` now applies the
split budgets, so no target of this tree gives these two figures.

gal_enc_xform drives both codeword buffers (2,048 bits) to its ports and
gal_enc_out reads them, so each of the two has more than 2,100 ports. At the
shared 45% utilization the core of gal_enc_xform is about 62 um on a side,
about 250 um of edge, and gal_sort's 582 ports took about 60 um of edge. The
ports of gal_enc_xform may then fill most of its edge. It routes at the
shared settings. In its layout with the earlier SDC (``make pnr
UNIT=gal_enc_xform`` on the RTL of 32d9fc2) the first detailed-routing pass
left 3,028 violations, fewer than that of any other unit then, so no setting
was made for it.

The register of gal_enc_asm's one-bit output ``chunk_buffer`` is reset with
the valid flag, because the output selects a codeword buffer and ``make
gate-reset`` requires it to be known after reset, although gal_enc_xform
uses it only with ``chunk_valid``. Section Runs gives the result of ``make
gate-reset UNIT=<part>`` on the final netlist of each part.

Runs
----

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Setup slack WC / BC
     - Hold slack WC / BC
     - Recovery slack WC / BC
     - Removal slack WC / BC
     - DRC
     - Unrouted nets
     - Cells
     - Core
     - Utilization
     - Time
     - Memory
     - Make target
   * - gal_host
     - full size
     - +247 / +333 ps
     - +42 / +12 ps
     - +691 / +927 ps
     - +58 / +51 ps
     - 0
     - 0
     - 36,789
     - 11,612 um^2
     - 47.8%
     - 66 min
     - 11.9 GB
     - ``pnr UNIT=gal_host``, ``pnr-corners UNIT=gal_host``
   * - gal_dma
     - full size
     - +95 / +350 ps
     - +44 / +4 ps
     - +741 / +938 ps
     - +44 / +49 ps
     - 0
     - 0
     - 28,604 and 2 macros
     - 9,307 um^2
     - 47.6%
     - 63 min
     - 9.0 GB
     - ``pnr UNIT=gal_dma``, ``pnr-corners UNIT=gal_dma``
   * - gal_rrec
     - ``list1-n64``
     - +228 / +484 ps
     - +32 / +14 ps
     - +984 / +1088 ps
     - +32 / +39 ps
     - 0
     - 0
     - 22,232
     - 6,658 um^2
     - 47.0%
     - 42 min
     - 7.6 GB
     - ``pnr UNIT=gal_rrec``, ``pnr-corners UNIT=gal_rrec``
   * - gal_cons_rank
     - ``enc-n128``
     - +105 / +313 ps
     - +36 / +18 ps
     - +929 / +1027 ps
     - +36 / +48 ps
     - 0
     - 0
     - 29,453
     - 9,675 um^2
     - 45.2%
     - 50 min
     - 10.5 GB
     - ``pnr UNIT=gal_cons_rank``, ``pnr-route UNIT=gal_cons_rank``, ``pnr-corners UNIT=gal_cons_rank``
   * - gal_cons_pi
     - ``enc-n128``
     - +111 / +322 ps
     - +40 / +8 ps
     - +1010 / +1094 ps
     - +40 / +43 ps
     - 0
     - 0
     - 23,612
     - 16,873 um^2
     - 16.6%
     - 52 min
     - 11.0 GB
     - ``pnr UNIT=gal_cons_pi``, ``pnr-corners UNIT=gal_cons_pi``
   * - gal_cons_sched
     - ``enc-n128``
     - +157 / +290 ps
     - +36 / +20 ps
     - +1006 / +1101 ps
     - +36 / +40 ps
     - 0
     - 0
     - 5,091
     - 1,522 um^2
     - 47.8%
     - 9 min
     - 2.9 GB
     - ``pnr UNIT=gal_cons_sched``, ``pnr-corners UNIT=gal_cons_sched``
   * - gal_tree
     - ``list1-n128``
     - +51 / +311 ps
     - +40 / +18 ps
     - +969 / +1072 ps
     - +40 / +40 ps
     - 0
     - 0
     - 20,085
     - 5,525 um^2
     - 45.8%
     - 44 min
     - 6.8 GB
     - ``pnr UNIT=gal_tree``, ``pnr-corners UNIT=gal_tree``
   * - gal_node
     - ``list1-n128``
     - +106 / +461 ps
     - +47 / +19 ps
     - +862 / +1029 ps
     - +47 / +40 ps
     - 0
     - 0
     - 31,801
     - 8,956 um^2
     - 45.1%
     - 55 min
     - 9.9 GB
     - ``pnr UNIT=gal_node``, ``pnr-corners UNIT=gal_node``
   * - gal_crc
     - ``list1-n64``
     - +58 / +320 ps
     - +45 / +20 ps
     - +732 / +945 ps
     - +45 / +50 ps
     - 0
     - 0
     - 34,917
     - 9,522 um^2
     - 46.2%
     - 79 min
     - 10.4 GB
     - ``pnr UNIT=gal_crc``, ``pnr-corners UNIT=gal_crc``
   * - gal_sort
     - full size
     - +28 / +514 ps
     - +34 / +15 ps
     - +969 / +1062 ps
     - +34 / +35 ps
     - 0
     - 0
     - 36,293
     - 9,141 um^2
     - 50.9%
     - 78 min
     - 11.7 GB
     - ``pnr UNIT=gal_sort``, ``pnr-corners UNIT=gal_sort``
   * - gal_srch
     - full size
     - +17 / +345 ps
     - +40 / +11 ps
     - +610 / +874 ps
     - +40 / +47 ps
     - 0
     - 0
     - 48,125
     - 14,313 um^2
     - 47.8%
     - 79 min
     - 14.2 GB
     - ``pnr UNIT=gal_srch``, ``pnr-corners UNIT=gal_srch``
   * - gal_enc_load
     - full size
     - +34 / +262 ps
     - +40 / +23 ps
     - +906 / +1018 ps
     - +40 / +48 ps
     - 0
     - 0
     - 22,084
     - 6,448 um^2
     - 45.6%
     - 42 min
     - 7.3 GB
     - ``pnr UNIT=gal_enc_load``, ``pnr-corners UNIT=gal_enc_load``
   * - gal_enc_asm
     - full size
     - +132 / +312 ps
     - +28 / +14 ps
     - +750 / +978 ps
     - +28 / +35 ps
     - 0
     - 0
     - 19,282
     - 5,533 um^2
     - 46.0%
     - 33 min
     - 6.5 GB
     - ``pnr UNIT=gal_enc_asm``, ``pnr-corners UNIT=gal_enc_asm``
   * - gal_enc_xform
     - full size
     - +97 / +514 ps
     - +22 / +15 ps
     - +1162 / +1161 ps
     - +22 / +34 ps
     - 0
     - 0
     - 15,899
     - 3,796 um^2
     - 54.3%
     - 30 min
     - 5.2 GB
     - ``pnr UNIT=gal_enc_xform``, ``pnr-corners UNIT=gal_enc_xform``
   * - gal_enc_out
     - full size
     - +102 / +350 ps
     - +38 / +14 ps
     - +707 / +928 ps
     - +38 / +42 ps
     - 0
     - 0
     - 37,794
     - 9,364 um^2
     - 46.6%
     - 77 min
     - 10.9 GB
     - ``pnr UNIT=gal_enc_out``, ``pnr-corners UNIT=gal_enc_out``

Each layout was made by ``make pnr UNIT=<module> NUM_CORES=4`` on a clone
of the tree at a70f4f7 or later, two layouts at a time on the eight cores of
the machine. The RTL of every laid-out unit is that of this tree, as only
the channel deinterleaver, which no unit instantiates, has changed since
a70f4f7. gal_tree, gal_node and the parts of gal_cons and gal_enc but
gal_cons_rank and gal_enc_out were laid out from a70f4f7, with testbench
builds, simulations and syntheses of other work beside them, before the SDC
gave the own cells their shares. gal_cons_rank was placed and globally
routed from a70f4f7 as well, and ``make pnr-route UNIT=gal_cons_rank``
routed it in detail from that global route with the final SDC. gal_sort,
gal_crc, gal_host and gal_enc_out were laid out with the final SDC.
gal_srch, gal_rrec and gal_dma were laid out from 2f01994 and 8d1e041,
whose SDC lacks the own-cell shares, which touch none of their ports. To keep the two routers from reaching their
memory peaks together, the detailed routing of gal_dma, gal_crc and
gal_enc_out was stopped for 17, 19 and 18 minutes while another unit routed,
and their times include these stops. The time of gal_cons_rank includes the
stages of its run from a70f4f7.

Every row was then timed again by ``make pnr-corners UNIT=<module>`` against
the SDC at the top of this chapter, and the figures are those of that corner
step. The time and memory columns are those of the layout. The worst setup path of
gal_cons_pi is the one to its ``busy`` output, and that of gal_cons_sched
the one to its ``info_ready`` output, whose own-cell shares take 100 ps and
200 ps of the driving side. The worst setup path of gal_srch runs from the
``aborted`` bit of list engine 1's verdict to the hit flags of its verdict
store. ``make gate-reset UNIT=<module>`` passes on the final netlist of every
unit and part in the table.

gal_sort detailed routing
-------------------------

gal_sort compares every pair of its 32 candidate metrics in its first stage,
straight from its input ports, so each of the 384 metric bits drives 31
comparators spread over the compare matrix. In its layout with the earlier
SDC (``make pnr UNIT=gal_sort`` on the RTL of 32d9fc2) the global route had
359,568 um of wire, about 2.2 times the 162,118 um of a gal_srch layout of an
earlier tree on about the same cell area, and the first detailed-routing pass
left 18,614 violations, the most of any unit then. The count fell in every
later pass, so the compare was kept as it is. The detailed router of that
layout reached 12.9 GB.

``syn/config.mk`` places gal_sort at 50% utilization, against 45% for the
other units. At 30% and a density of 0.50 the placer left a corner of about
47 um square and most of the top row empty, and the nets from the ports
along them crossed it.
