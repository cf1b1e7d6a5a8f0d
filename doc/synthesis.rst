Synthesis
=========

Each unit is synthesized alone by ``make synth SYNTH_TOP=<module>`` at the slow
corner with a 1,667 ps clock and the port budgets of ``syn/constraint.sdc``
(Layout chapter). Area is the cell area, and the two largest parts are the
instances one level below the unit. The unit rows of this chapter, but for
the channel deinterleaver, were timed with an earlier SDC that gave every
data port 500 ps of the cycle outside the unit, on inputs and on outputs
alike. Of the later runs with the split budgets, this chapter gives only the
whole-design figures at ``top-small`` (section Whole design at top-small).
The Layout chapter (section Runs) says which tree and SDC each layout was
timed with.

``make synth-top`` signs off the whole design from these netlists. It runs
``make synth`` for every unit whose netlist is missing or older than its
sources, one unit at a time, and synthesizes gal_top's own cells (the reset
synchronizer) with the ten units as black boxes. gal_engine is flattened into
that netlist, so the units of list engine e are named
``g_engine[e].u_engine.u_tree`` and so on, and the report gives each engine's
units a row of their own. A unit named in ``SYNTH_KEEP`` is timed from the
netlist it has, and the target stops if that netlist is missing. OpenSTA then
reads all eleven netlists with the slow-corner libraries and the macro
libraries, links them at gal_top and applies ``syn/constraint.sdc`` at
gal_top's ports, so a path between two units is timed register to register.
``syn/top_report.py`` prints the worst setup slack, the cells and area of
every unit and of its parts as linked, the 20 worst endpoints of paths that
cross a unit boundary (one search through all unit pins rather than one for
each side of each unit, to keep the run short), the 20 worst endpoints of the
design, the release of ``rst_n`` at every unit (section Reset release in the
whole design), and the RTL commit of every netlist with the sources that
differ from it in the tree that runs the report. The slack of each unit alone
is taken from its own ``make synth`` report, and a unit whose report is
missing is listed as not timed alone. The target fails on a missing netlist or
report section, an unparsed line, a linked cell count that differs from the
sum of the parts or from a unit's own report, a negative setup slack or a
reset release outside its budget.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup slack alone
     - Worst path
     - Cells
     - Area (um^2)
     - Two largest parts
     - Netlist
   * - gal_host
     - +465 ps
     - write response valid to the 32-bit jobs-done count of gal_host_cpl
     - 35,090
     - 5,239
     - gal_host_cpl 7,752 cells (1,116 um^2), gal_host_disp of the decoder 4,935 cells (756 um^2)
     - ``synth SYNTH_TOP=gal_host``, RTL of 4a00c5d
   * - gal_dma
     - +176 ps
     - gal_dma_rd's held request through its issue arbiter to a beat address of the gather split
     - 28,087
     - 4,283
     - gal_dma_rd 18,138 cells (2,967 um^2), gal_dma_wr 4,843 cells (655 um^2)
     - ``synth SYNTH_TOP=gal_dma``, RTL of 4a00c5d
   * - gal_srch
     - +219 ps
     - through the verdict store, where gal_srch_store has its worst slack at its own boundary
     - 47,305
     - 6,703
     - gal_srch_store 14,248 cells (1,914 um^2), gal_srch_hit 13,750 cells (2,136 um^2)
     - ``synth SYNTH_TOP=gal_srch``, RTL of 03c8d12
   * - gal_rrec
     - +426 ps
     - inside gal_rrec, which has no parts below it
     - 127,666
     - 17,265
     - one module with no parts below it (four root buffers' flip-flops with their enables, a 16-way read selection per pair)
     - ``synth SYNTH_TOP=gal_rrec``, RTL of 4a00c5d
   * - gal_cons
     - +462 ps
     - inside gal_cons_sched
     - 137,839
     - 22,175
     - gal_cons_pi 64,441 cells (8,046 um^2) with the four pairs' interleaver tables and the working table, gal_cons_rank 55,227 cells (7,195 um^2)
     - ``synth SYNTH_TOP=gal_cons``, RTL of 3544e26
   * - gal_tree
     - +262 ps
     - partial-sum read level register of gal_tree_fg to a word of LLR stage memory 0
     - 790,004
     - 89,488
     - gal_tree_fg 706,637 cells (80,332 um^2) with the eight LLR stage memories, gal_tree_psum 78,184 cells (8,546 um^2)
     - ``synth SYNTH_TOP=gal_tree``, RTL of 4a00c5d, in each of the two list engines
   * - gal_node
     - +19 ps
     - magnitude registers of gal_node_prep through the 32-lane compare, its popcount and the flip-list selection to the flip magnitudes of gal_node_spc
     - 588,137
     - 68,611
     - gal_node's own logic 103,826 cells (11,407 um^2), eight gal_node_prep of 30,349 cells (3,557 um^2) each
     - ``synth SYNTH_TOP=gal_node``, RTL of 4a00c5d, in each of the two list engines
   * - gal_sort
     - +363 ps
     - candidate input to the stage-1 beat counts
     - 37,080
     - 4,580
     - gal_sort_core, which holds every cell
     - ``synth SYNTH_TOP=gal_sort``, RTL of 4a00c5d, in each of the two list engines
   * - gal_crc
     - +235 ps
     - to a chunk register of gal_crc_col
     - 124,001
     - 15,017
     - gal_crc_path 68,648 cells (8,290 um^2) with both sides of the abandonment rule for every slot, the event queue 15,915 cells (2,357 um^2)
     - ``synth SYNTH_TOP=gal_crc``, RTL of 4a00c5d, in each of the two list engines
   * - gal_enc
     - +538 ps
     - inside gal_enc_out
     - 97,154
     - 11,889
     - gal_enc_out 37,589 cells (4,261 um^2), gal_enc_load 23,433 cells (2,914 um^2)
     - ``synth SYNTH_TOP=gal_enc``, RTL of 4a00c5d
   * - gal_top
     -  
     -  
     - 5
     - 1
     - the reset synchronizer and its ties
     - ``synth-top``, RTL of 4a00c5d
   * - total
     - +19 ps (``synth-top``)
     - the gal_node path above, in either list engine
     - 3,507,970
     - 417,263
     -  
     - ``synth-top SYNTH_KEEP=<all ten units>``, release 1.1 RTL, with the gal_cons netlist of 4a00c5d

Every unit row but gal_cons is of the release 1.1 RTL at two list engines,
and the RTL column names the last commit that changed each unit's sources.
The gal_cons row is of the overlapped build pipeline (3544e26), synthesized
alone. The total row is of the release 1.1 run below, which linked the
release 1.1 gal_cons netlist of 94,219 cells and 16,491 um^2, so it is not
the sum of the rows above. gal_tree and gal_node were synthesized
with ``SYNTH_STAGES=0``, which leaves the list-step stage searches out of
their timing step, and so were gal_srch, gal_rrec, gal_cons, gal_crc,
gal_sort, gal_dma, gal_host and gal_enc. The list engine units are
synthesized once and linked twice, as ``g_engine[0]`` and ``g_engine[1]``.

In the release 1.1 run, ``make synth-top SYNTH_KEEP=<all ten units>``
linked 3,507,970 cells, the sum of the units' own reports with each list
engine unit counted twice and gal_top's 5 cells, and reported that none of
their sources differ in that tree. It took 387 s of OpenSTA with 11.5 GB at
most. The worst setup slack is +19 ps with no negative slack, at the
gal_node path above in either list engine, so no path between units is
worse than the units alone. The worst path that crosses a unit boundary is
+292 ps, from the current schedule record register of gal_tree_exec through
the node command to the flip-count registers of gal_node_prep, in both list
engines.
The timing is before placement, with no wire load, an ideal clock and no
hold check. The units were synthesized one or two at a time beside other
work, and gal_tree took 73 minutes in Yosys with 4.9 GB at most.

``make synth-top`` on the tree of 4b0d4b3, with every unit synthesized from
that tree, linked 3,551,912 cells and 422,970 um^2 with a worst setup slack
of +19 ps and no negative slack, at the same gal_node path, and +292 ps on
the worst path between units, with 308 s of OpenSTA and 11.6 GB at most.
That tree has the overlapped build pipeline of gal_cons and the buffer index
widths taken from ``gal_pkg``, and its gal_cons netlist has the cells of the
gal_cons row above. It does not have the walk row and the reset of the beat
number and last flag of gal_cons_rank, the downlink clamp of gal_cons_params,
the slot routing of gal_rrec for the build ``basestation`` or the channel
deinterleaver, which no unit instantiates.

The modules of gal_node's eight paths are synthesized once and instanced
eight times (``syn/share_paths.tcl``), which takes its synthesis from 68 to
about 12 minutes without changing what is timed (24 minutes beside other
work at two list engines). The list-step stage searches of ``syn/timing.tcl`` take more than an hour for
gal_node, so the port rows of gal_tree and gal_node below (earlier run) come
from ``make synth SYNTH_TOP=gal_tree`` on the one-engine RTL of 6387869 and
``make synth SYNTH_TOP=gal_node`` on that of ebaaed6 or earlier, with the
stage searches on.

The list-step loop, stage by stage, as ``syn/timing.tcl`` prints it for each
unit timed alone (a port stage includes the 500 ps port delay of the earlier
SDC):

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Slack
   * - node LLR ports to the first register (earlier run)
     - gal_node
     - +96 ps
   * - register to register (the unit's worst path in the table above)
     - gal_node
     - +19 ps
   * - registers to the candidate ports (earlier run)
     - gal_node
     - +924 ps
   * - candidate ports to the stage-1 registers
     - gal_sort
     - +363 ps
   * - stage 1 to stage 2
     - gal_sort
     - +778 ps
   * - stage 2 to the survivor registers
     - gal_sort
     - +778 ps
   * - survivor registers to the ports
     - gal_sort
     - +1,062 ps
   * - ports to the first register (earlier run)
     - gal_tree
     - +528 ps
   * - register to register (f/g stages, pointers and partial sums), the unit's worst path in the table above
     - gal_tree
     - +262 ps
   * - registers to the node LLR ports (earlier run)
     - gal_tree
     - +876 ps
   * - ports to the first register
     - gal_crc
     - +284 ps
   * - registers to the ports
     - gal_crc
     - +866 ps

Reset release in the whole design
---------------------------------

Each unit is laid out with the rise of its ``rst_n`` (``core_rst_n`` from
gal_rst_sync) as an input delay between ``reset_min`` and ``reset_max`` of
``syn/constraint.sdc`` (Layout chapter). ``make synth-top`` checks that
gal_top delivers the rise within these limits. The check runs after the setup
report, which it leaves unchanged.

Before placement the reset nets inside the units are not buffered, so
``core_rst_n`` drives every reset pin of the design from one inverter. At
``top-small`` that is 10,218 pins and 7.2 pF, and a plain recovery check
gives -19,073 ps, which no layout would have. No make target gives that
figure. It comes from a copy of ``syn/top_timing.tcl`` with the checks
turned on before the edit below, on the netlists of ``make synth-top
LAYOUT_BUILD=top-small``. On a small test
netlist, OpenSTA 3.1.0 accepted ``set_ideal_network`` and
``set_ideal_transition`` on such a net and changed no delay or slew.
``syn/top_timing.tcl`` therefore edits the linked netlist in memory. The
``rst_n`` pin of every unit instance is moved behind one buffer of the
flow's minimum buffer cell
(``MIN_BUF_CELL_AND_PORTS``, BUFx2_ASAP7_75t_R), which stands for the buffer
that the layout puts at each input port of a unit. The arrival of the rise
at each buffer's input is then compared with the budget, as the table
shows. The slow-corner libraries time the latest rise, and the fast-corner
libraries, read as minimum libraries with ``bc_wc`` analysis, the earliest.

.. list-table::
   :header-rows: 1

   * - Check
     - Corner
     - Limit
   * - latest rise at each unit's ``rst_n``
     - slow (WC)
     - at most ``reset_max``
   * - earliest rise at each unit's ``rst_n``
     - fast (BC)
     - at least ``reset_min``
   * - launch of the rise
     - slow (WC)
     - a register of gal_top's own netlist
   * - recovery and removal at gal_top's own registers, from those registers
     - WC and BC
     - no negative slack

The target fails on a value outside these limits. It also fails when the SDC
sets no ``reset_max`` or ``reset_min``, the flow's port buffer cell or
fast-corner libraries cannot be found, a unit instance has no ``rst_n`` pin,
the pin is open in gal_top, no rise launched by the clock reaches the pin, no
path leads from a register of gal_top through it, or the report has no reset
section. gal_top's own registers are the two flops of the synchronizer. Their
clear is the board reset, which is a false path in ``syn/constraint.sdc``, so
the last row of the table has no path at this RTL and applies only to a
register that ``core_rst_n`` resets.

The check does not cover the following:

- The clock is ideal. The units refer the reset delay to the clock pin of
  one of their registers, so the limits hold after clock tree synthesis only
  if the synchronizer and the unit registers hang on one balanced tree. Skew
  between them shifts both limits by its size.
- gal_top has no wires and no reset buffers before placement. Both add
  delay, which uses up the margin of the latest rise and adds to that of
  the earliest.
- The port buffer is the flow's minimum cell. The cell that a routed unit
  has at its ``rst_n`` was not read for this check, and a larger one
  presents a larger input load, which delays the rise at every unit.
- The reset pins inside a unit are not timed here. Each unit's layout times
  them from its own ``rst_n`` (Layout chapter).
- The fall of ``core_rst_n`` is asynchronous and is not timed.
- Data paths are still timed at the slow corner only, with no hold check.

When the fast-corner libraries are read, OpenSTA warns (1111) that their
XOR2, XNOR2 and HAxp5 cells have arcs that the slow-corner cells lack. None
of these cells is on the reset path.

Parts of gal_enc
----------------

gal_enc is laid out as its four parts (Layout chapter, section Parts of
gal_enc), so each part was synthesized alone by ``make synth
SYNTH_TOP=<part> NUM_CORES=2``, two runs at a time, and gal_enc whole by
``make synth SYNTH_TOP=gal_enc NUM_CORES=2``, all from the RTL of 32d9fc2.
These runs were timed with the earlier SDC, which gave every data port of a
part 500 ps in and out, as it did for a unit. ``syn/constraint.sdc`` now gives
a part the split budgets of a unit (Layout chapter), and this chapter gives
no synthesis of the parts with them.

.. list-table::
   :header-rows: 1

   * - Part
     - Worst setup slack alone, earlier SDC
     - Cells alone
     - Area alone (um^2)
     - Cells in gal_enc
     - Make target
   * - gal_enc_load
     - +328 ps, from the read index ports to the read data ports
     - 23,195
     - 2,913
     - 23,433
     - ``synth SYNTH_TOP=gal_enc_load``
   * - gal_enc_asm
     - +602 ps
     - 20,025, of which 5,615 are the mask store
     - 2,507
     - 19,941
     - ``synth SYNTH_TOP=gal_enc_asm``
   * - gal_enc_xform
     - +595 ps
     - 12,323
     - 1,715
     - 12,335
     - ``synth SYNTH_TOP=gal_enc_xform``
   * - gal_enc_out
     - +550 ps
     - 37,352
     - 4,228
     - 37,586
     - ``synth SYNTH_TOP=gal_enc_out``

The parts alone come to 92,895 cells and 11,363 um^2. gal_enc whole gave
96,947 cells (11,923 um^2, +538 ps), of which 3,652 cells (466 um^2) are its
own front end and queues and 93,295 are its parts. Each part alone is within
238 cells of its instance in gal_enc, and the four together are 400 cells
(0.4%) fewer. The full-size cells of gal_enc in the Layout chapter (section
Layout builds) are from ``make synth SYNTH_TOP=gal_enc`` on the RTL of
8a9da34, and those in the table at the top of this chapter from the RTL of
4a00c5d.


Channel deinterleaver
---------------------

``gal_rrec_deint``, the channel deinterleaver of uplink segments (Decoder
algorithm chapter, section Deinterleaver staging memory), was synthesized
alone by ``SYNTH_STAGES=0 make synth SYNTH_TOP=gal_rrec_deint NUM_CORES=2``
from the RTL of f94975c, at the full size of 8,192 LLRs. Unlike the other
units of this chapter it was timed with the split port budgets that
``syn/constraint.sdc`` now gives. It is not yet instantiated in gal_rrec,
so the gal_rrec rows of this chapter do not contain it.

.. list-table::
   :header-rows: 1

   * - Part
     - Worst setup slack
     - Cells
     - Area (um^2)
   * - gal_rrec_deint whole
     - +115 ps, at the output ports
     - 339,267
     - 45,441
   * - its own control, searches and walks
     - +406 ps
     - 3,787
     - 437
   * - gal_rrec_deint_banks (the 16 staging banks and their address and lane routing)
     - +526 ps
     - 320,809
     - 43,350
   * - input window
     - +231 ps
     - 5,216
     - 596
   * - output window
     - +297 ps
     - 9,455
     - 1,058

To meet these budgets ``out_ready`` selects the read count of the row walk
between two counts formed from registers, and in the output window it
selects the kept count and the kept slots after the subtraction and the
shift. The kept count still places the LLRs of a read behind the kept
slots. ``in_ready`` is formed from the register of the rows left in the
column and from registers of the held count beyond one beat, updated from
the next count of the input window.

Each bank is 576 words of 6 bits (3,456 bits), under the 4,096 bits above
which the RAM wrapper maps an array to macros, so the banks are flip-flops,
19,377 cells each. They hold 55,296 bits for the 8,192 LLRs of a segment.

Whole design at top-small
-------------------------

At full size the whole design is too large for a gate-level run of the
top-level testbench (Verification chapter, section Gate level). The build
``top-small`` lowers every base size of the package that the layout builds
lower: decoder and encoder N of 128, L = 2, an f/g width of 16, nodes of at
most 16 and a macro limit of 1,024 bits (Layout chapter, section Layout
builds). It is synthesized into a build folder of its own, and its netlists
are named after it:

.. code-block:: none

   SYNTH_STAGES=0 make synth SYNTH_TOP=<module> LAYOUT_BUILD=top-small BUILD=build/top-small
   make synth-top LAYOUT_BUILD=top-small BUILD=build/top-small

The first writes ``build/top-small/synth/<module>-top-small``, and the second
synthesizes gal_top's own cells at the same build into
``build/top-small/synth-top/gal_top-top-small`` and times the whole design
from the eleven netlists. ``SYNTH_STAGES=0`` leaves the list-step stage
searches out of ``syn/timing.tcl``, so the list-step table above has no rows
for this build.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at top-small
     - Area (um^2)
     - Worst setup slack alone
     - Cells at full size
   * - gal_host
     - 34,967
     - 5,226
     - +465 ps
     - 35,090
   * - gal_dma
     - 28,087
     - 4,283
     - +176 ps
     - 28,087
   * - gal_srch
     - 47,224
     - 6,701
     - +213 ps
     - 47,305
   * - gal_rrec
     - 36,525
     - 4,812
     - +571 ps
     - 127,666
   * - gal_cons
     - 135,964
     - 17,943
     - -23 ps
     - 137,839
   * - gal_tree
     - 39,081 in each list engine
     - 4,731
     - +431 ps
     - 790,004
   * - gal_node
     - 62,774 in each list engine
     - 7,725
     - +273 ps
     - 588,137
   * - gal_sort
     - 3,249 in each list engine
     - 431
     - +531 ps
     - 37,080
   * - gal_crc
     - 52,126 in each list engine
     - 6,267
     - +354 ps
     - 124,001
   * - gal_enc
     - 56,822
     - 6,891
     - +512 ps
     - 97,154
   * - gal_top
     - 5
     - 1
     -  
     - 5
   * - total
     - 654,054
     - 84,165
     - -23 ps (``synth-top``)
     - 3,551,912 (``synth-top`` of 4b0d4b3)

The cells, area and slack at ``top-small`` are from ``make synth-top
LAYOUT_BUILD=top-small BUILD=build/top-small``, which takes each unit's slack
from its own ``make synth`` report, and the cells at full size are those of
the table at the top of this chapter. The area of a list engine unit is that
of one instance, and the totals count both list engines.

All eleven netlists are of the RTL of 5977f15 at two list engines. The last
commit that changed the sources is 491396e for gal_cons, 3db82f3 for gal_srch
and gal_rrec, and c682bb1 for the other units and gal_top, and ``make
synth-top`` reports that none of them differ in that tree. Each unit took
26 s (gal_sort) to 228 s (gal_cons) and at most 1.1 GB, one at a time with
``NUM_CORES=2`` beside two layout runs. gal_top's own netlist took 20 s and
0.2 GB. ``make synth-top`` took 55 s, of which OpenSTA took 52 s with 2.3 GB,
and linked 654,054 cells.

The target fails on negative slack at this build. Its worst setup slack is
-23 ps, with a total of -1,982 ps, all on paths inside gal_cons from the walk
row register of gal_cons_rank to the index registers of the walk's first
stage, the same paths as in gal_cons alone. The worst path between units is
+424 ps, from the ``m_axi_arready`` port to a beat address of gal_dma's gather
split, and the worst path from a list engine is +558 ps, from the verdict FIFO
of gal_crc in list engine 0 to the verdict store of gal_srch. gal_host, gal_dma
and gal_srch are within 1% of their full-size cell counts, as no base size of
this build sets their shapes.

The reset check was run by ``make synth-top LAYOUT_BUILD=top-small
BUILD=build/top-small`` on the RTL of a70f4f7, with the split port budgets
and the reset input delay of ``syn/constraint.sdc``. Every unit was
first synthesized from that tree by ``SYNTH_STAGES=0 nice -n 10 make synth
SYNTH_TOP=<module> LAYOUT_BUILD=top-small BUILD=build/top-small
NUM_CORES=1``, one at a time. The last commit that changed the sources is
3cb8b9a for gal_cons, cd86824 for gal_rrec and ea5d797 for the other units
and gal_top, and the target reports that none of them differ in that tree.
It linked 652,566 cells. Its setup figures are those of the gal_cons paths
above, -23 ps worst and -1,982 ps in total, so the target fails on setup
alone. The reset figures are the same at all 14 unit instances:

.. list-table::
   :header-rows: 1

   * - Check
     - Value
     - Limit
     - Slack
   * - latest rise of ``rst_n`` (WC)
     - 124.8 ps
     - 500 ps
     - +375.2 ps
   * - earliest rise of ``rst_n`` (BC)
     - 52.3 ps
     - 50 ps
     - +2.3 ps
   * - recovery and removal at gal_top's two registers
     - no path
     -  
     -  

Every rise is launched by ``u_rst_sync.sync_q[1]``. The path is the clock
to QN delay of its DFFASRHQNx1 (89.8 ps at WC, 39.0 ps at BC) and the INVx3
that drives the 14 port buffers (35.0 ps and 13.3 ps). ``make synth-top``
does not print these four delays, which were read with a modified copy of
``syn/top_timing.tcl``. The earliest rise has only 2.3 ps of
margin. Reset buffers or wire at the top add to it, and a clock at the unit
registers that is later than the synchronizer's takes from it. OpenSTA took
101 s to 141 s a run beside layout runs, with 2.3 GB at most. The check has
not been run at full size.
