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
gal_sort and gal_crc are tested together as the list engine
(``dv/unit/engine``), step for step against the model's trace. The checkers
in ``dv/chk/`` are bound into every testbench that compiles their unit, and
hold the handshake, FIFO and invariant assertions, among them the three
invariants of the decoder: the survivors are the L lowest metrics under the
tie rule, every surviving path has zero frozen bits and a re-encoded
codeword that agrees with its decisions, and no hit leaves without a full
CRC and RNTI match.

Every build uses ``--x-initial unique --x-assign unique`` and every run
``+verilator+rand+reset+2`` with a fixed seed, so state that the reset does
not set starts random. A test prints one ``TEST <name> PASS|FAIL`` line, and a
run that ends without one fails. Tests that fail and stay in the suite are
named in ``dv/known_failures.txt`` and reported without failing ``make
test``. A listed test that did not run fails it.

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
that holds no point fails the target. ``make COV=0`` builds the testbenches
without coverage, and ``make mutants`` builds its copies that way.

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
gal_host, and the hand-shake, buffer, job and write rules of gal_srch. The
gal_srch job count is proved by k-induction with helper invariants on the job
table, and the other gal_dma_rd, gal_host and gal_srch tasks are bounded at
the depths given there. Each property and each helper invariant is also a
concurrent assertion in the unit's bound checker. A task passes only on its
own ``DONE (PASS)`` line. Tasks named in ``dv/formal/known_failures.txt`` are
reported without failing the target. In the last run of ``make formal`` (267 s
of wall time, four jobs) 16 tasks passed, and the two listed ones, the
gal_sort slot and selection checks at full size, ran out of their 120 s
bounds. The small-instance tasks have replaced those two. At L = 2 both are
decided, by BMC runs of depth 5 that cover every input sequence because
gal_sort is a feed-forward pipeline, and at L = 4 both are listed.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line RTL faults, drawn with shuf by
``dv/mutants/draw.py`` across the units from a fixed list of operators,
about half in control logic. These are deliberate test bugs. ``make
mutants`` applies each row to a copy of the tree and runs the row's test
until its first failing line. A row that its test does not fail must be
proved equivalent by ``make mutants-eqy`` or carry a written waiver, and at
most two rows are waived. Each proved row has an eqy configuration in
``dv/mutants/eqy/``, or a Yosys equivalence script there when eqy's
partitions of the module take too long. M09's script gives every signal of
gal_crc_path that keeps its name an equivalence cell and proves them
together by induction over five cycles. The step that M09 adds reads
``winner`` and ``slot_q`` one slot past their end. Such a read returns x, so
the step's if statement never runs in simulation, and the proof shows the
two versions equivalent as Yosys reads them. A row leaves the table only when it does not build or its line is
gone, and new draws only append rows, for example ``draw.py --unit tree
--count 2 --since <commit>`` for two rows on the lines of gal_tree changed
since that commit.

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
     - at once, beside test, with half the jobs

``make test`` runs its targets side by side, each into its own file, and a
unit testbench build takes at most two jobs. The longest step is the build of
the top-level testbench, which every top-level target shares. Its test code
is one process of about 270,000 lines of generated C++, because Verilator
inlines every task into it, so the files holding testbench processes are
compiled without optimization (``dv/tb/tb_cxx.mk``). Verilator's gate pass
took 1,950 s of a 2,126 s verilation of this testbench, so it is turned off
(``-fno-gate``). Built both ways, the testbench gave the same result line and
the same coverage counts in every top-level test. The top-level tests run side
by side on the one binary, the longest first, and the 28 runs of the engine
testbench also run side by side. The gal_dma, gal_host, gal_srch and gal_enc
testbenches and their mutant copies are compiled at ``-O0``, because with
optimization they take minutes to compile and seconds to run.

The mutant rows need nothing from the test stage, so they start with it. They
get half the jobs (one on two cores) because the test stage asks for all of
them, and a row builds with at most two. A row copies ``rtl/``, ``dv/`` and
the Makefile, applies its line, builds only its unit's testbench without
coverage and runs only that unit's test, which is stopped at its first
failing line. The copies compile through the object cache of the tree
(``build/ccache``). Rows that start together find nothing of one another in
it, so the first row of each test runs alone, and the other rows of that test
start when it has ended and recompile only the groups of generated files that
their line changes.
The verdicts of the equivalence proofs are read once
``mutants-eqy`` has ended, which ``.ci/run`` marks with the file named in
``MUTANT_EQY_DONE``.

The figures below were measured on two cores (``taskset -c``) of a six-core
machine that other jobs were loading, with an empty private ccache unless a
warm one is named, so the processor times compare better than the wall times.

.. list-table::
   :header-rows: 1

   * - Step
     - Command
     - Before
     - After
   * - verilating the top-level testbench
     - ``make build/tb/obj/Vgal_tb``
     - 880 s processor, 2,126 s wall
     - 127 s processor, 431 s wall
   * - building the top-level testbench
     - ``make build/tb/obj/Vgal_tb``
     - 1,445 s processor, 3,695 s wall
     - 675 s processor, 2,471 s wall
   * - the 54 top-level tests, two at a time
     - the runs of ``make JOBS=2 test-top``
     - 477 s processor, 1,608 s wall
     - 416 s processor, 1,017 s wall
   * - the engine tests without coverage
     - ``make COV=0 test-engine``
     - 46 s processor, 134 s wall
     - 41 s processor, 56 s wall
   * - an engine mutant row after another engine row
     - ``COV=0 MUTANT_JOBS=2 dv/mutants/run.py M22 M24 M30``
     - 406 s processor (M22, first)
     - 247 s processor (M24, second)

The top-level runs were started as ``make test-top`` starts them, without its
two Python checks. Building the engine testbench without coverage
(``make COV=0 build/engine/obj/Vgal_engine_tb``) took 454 and 485 s of
processor time in two builds. Its 195 generated files are compiled in four
groups, and the row M19 changed one of these files, so its copy recompiled
one group and took 155 s of processor time after an unchanged build. At
``-O0`` the engine testbench builds in 301 s but its tests take 385 s instead
of 41 s, so it keeps the default optimization.

Before these changes two full runs of ``.ci/run`` were made side by side on
one 8-core machine, each with an empty HOME and a cold build folder, with
the mutant rows after the test stage. On six cores it took 52 minutes: test
1,839 s (5,117 s user), formal 1,700 s beside it, and mutants 1,289 s
(4,433 s user) after it. On two cores (``taskset -c 0,1``) it took 68
minutes: test 2,162 s (4,746 s user), formal 1,800 s and mutants-eqy 945 s
beside it, and mutants 1,905 s (3,383 s user). That run reports more user
time than two cores can give in its wall time, so some of its processes ran
on other cores, and the figure understates a run held to two cores. Neither
machine was idle.

After the changes above, one full run was made on four cores of a six-core
machine (``taskset -c 0-3``, ``JOBS=4``, empty HOME, cold build folder),
with a synthesis and, for its first quarter hour, a layout run on the other
two cores. It passed in 2,151 s. Its stages took, in wall and user time:
test 1,910 s and 6,364 s, formal 2,149 s and 656 s, mutants 1,775 s and
3,036 s, mutants-eqy 1,435 s and 1,344 s, elab 1,077 s and 149 s, lint 511 s
and 62 s, and coverage 2 s. The proofs then ran one after another, so formal
was the longest chain. ``make formal`` can run them side by side
(``FORMAL_JOBS``, which defaults to ``JOBS``), each through
``dv/formal/prove.sh``, and a proof that leaves no result line fails.
``make formal JOBS=4`` alone on the same four cores took 267 s with the same
verdicts. A second full run, on all six cores with the proofs side by side,
took 1,379 s and failed only in formal: gal_sort's rule proof and the
gal_dma_rd release and data proofs ran out of their 600 s wall-clock bounds
while the test stage held the cores (the rule proof takes 78 s alone). Its
test stage passed in 1,372 s. ``.ci/run`` now sets ``FORMAL_JOBS=1``, as in
the passing run, and those three bounds are 1,500 s. No full run has been
made of that change, and none on two cores since the mutant rows were moved
beside the test stage.
