# Formal proofs

`make formal` runs one SymbiYosys task per row of the table below and prints
one `TEST formal_<unit>_<task>` line for each, with its wall-clock and
processor time. A task passes only on its own `DONE (PASS)` line, so a failed,
undecided, over-bound or crashed run fails. Each task is bounded by its depth
and by the `timeout` of its sby file (120 s to 1,500 s), which
`dv/formal/prove.sh` applies as a limit on the processor time of each process
of the task instead of on wall-clock time. A proof therefore decides the same
on a loaded machine as on an idle one. The script stops a run after 7,200 s of
wall-clock time only to catch a hang. Proofs listed in
`dv/formal/known_failures.txt` are reported but do not fail the target.

Each wrapper (`gal_<unit>_formal.sv`) holds the unit, resets it in the first
cycle, constrains its inputs and states the properties as immediate
assertions, because Yosys takes no SVA implications. The same properties are
concurrent assertions in the unit's bound checker in `dv/chk/`, so the unit
testbenches check them in simulation too. A helper invariant that a proof
needs for its induction step is asserted in the same way, in the wrapper and
in the checker. The lemmas of the gal_sort tasks at L = 4 are the exception.
They are stated in the wrapper only, and gal_sort_chk has no assertion for
them.

## Proofs

| task | mode, depth | engine | properties |
|---|---|---|---|
| `sort:rule` | k-induction, 5 | smtbmc yices | each stage holds the valid bits, metrics, list size and `node_last` of the candidate set taken one and two stages earlier, the first stage holds for every candidate the count of valid candidates ahead of it (lower metric, or equal metric and lower index) in each group of `BeatGroupSize`, the second stage keeps exactly the valid candidates with fewer than L valid candidates ahead along with their count in each group and ahead of each candidate within its group, and the output is valid exactly `SortLatency` cycles after its input with `node_last` passed through |
| `sort:slots_l2` | BMC, 5 | smtbmc yices | at the output of the small instance, every survivor is a valid candidate kept by the rule, the survivors are in ascending candidate order and packed from slot 0, each metric is its candidate metric minus `min_metric`, and the output is valid exactly `SortLatency` cycles after its input with `node_last` passed through |
| `sort:selection_l2` | BMC, 5 | smtbmc yices | at the output of the small instance, the survivor count is min(L, valid candidates), every survivor is ahead of every valid candidate left out, `min_metric` is the lowest survivor metric, and the output is valid exactly `SortLatency` cycles after its input with `node_last` passed through |
| `sort:rule_l4` | k-induction, 5 | smtbmc yices | the properties of `sort:rule` on the `_l4` instance |
| `sort:bridge_l4` | BMC, 4 | smtbmc bitwuzla | while stage 2 is valid, the list is at most L, the survivors carried by the wrapper are those of the rule applied again to the stage-2 set, and the core's `min_metric_s2` is the OR of the metrics of the valid candidates with none ahead, formed from the stage-2 set as the core forms it from stage 1 |
| `sort:witness_l4` | free stage 2, 1 | abc bmc3 | for any stage-2 set, every survivor is ahead of the last survivor (`last_keep_s2`) or is that one, every valid candidate left out is behind the first one left out (`first_out_s2`) or is that one, and every valid candidate is behind the first valid candidate (`first_valid_s2`) or is that one |
| `sort:bound_l4` | free stage 2, 1 | abc bmc3 | for any stage-2 set, there are at most L survivors |
| `sort:row_l4` | free stage 2, 1 | smtbmc bitwuzla | for any stage-2 set with a valid candidate left out, the survivors are exactly the valid candidates ahead of the first one left out |
| `sort:count_l4` | free stage 2, 1 | smtbmc bitwuzla | for any stage-2 set, the survivor count is min(L, valid candidates), every survivor is ahead of every valid candidate left out, and the OR of the metrics of the valid candidates with none ahead is the lowest survivor metric |
| `sort:slots_l4` | BMC, 5 | abc bmc3 | the properties of `sort:slots_l2` on the `_l4` instance |
| `sort:selection_l4` | BMC, 5 | abc bmc3 | the properties of `sort:selection_l2` on the `_l4` instance |
| `dma_rd:flight` | BMC, 12 | abc bmc3 | reads open on the bus, counted from the AR and R handshakes, plus a pending `arvalid`, never exceed 8 |
| `dma_rd:issue` | BMC, 11 | abc bmc3 | a read is issued only into pages no other read holds, and claims two distinct pages for a burst of more than 8 beats |
| `dma_rd:address` | BMC, 10 | abc bmc3 | each AR carries the first page of a claim of its own as its id, with `arlen` + 1 equal to the claimed beats, and goes out once |
| `dma_rd:release` | BMC, 10 | abc bmc3 | pages are released as they were claimed, by the read that holds them, and the busy pages are exactly the claimed ones |
| `dma_rd:data` | BMC, 10 | abc bmc3 | a read's pages are released only after its address was sent and its last data beat arrived |
| `dma_rd:cover` | cover, 12 | smtbmc yices | 8 reads in flight, every page busy, and a two-page read into a page used before are reached |
| `host:rings` | BMC, 16 | abc bmc3 | ring heads and tails stay below the ring size, a head moves only by one with wrap or to 0 on a RING_SIZE write, and never from an empty ring |
| `host:dispatch` | BMC, 16 | abc bmc3 | a fetch is granted only to an enabled, non-aborting, non-empty ring with no lower eligible ring, and each engine takes at most one job a cycle, only with RUN set and FATAL clear, from a ring holding a job for that engine with no lower ring holding one |
| `host:completion` | BMC, 16 | abc bmc3 | CPL_HEAD and CPL_TAIL stay below the ring size, CPL_TAIL moves only by one with wrap or to 0 on a CPL_SIZE write, and no record is requested while the completion ring is full |
| `host:cover` | cover, 16 | smtbmc yices | a dispatch, a ring head wrapping from 1 to 0, and the writer waiting on a full completion ring are reached |
| `srch:held` | BMC, 27 | abc bmc3 | every gal_srch output, each engine's start included, stays valid and unchanged until taken |
| `srch:buffers` | k-induction, 3 | smtbmc yices | an idle gal_srch holds no buffer pair, code request or engine start, a pair is filled or built only while neither its engine nor another fill or build holds it, each engine starts only on a filled and built pair of its own with the same tag and is aborted only while running, and a number is assigned only while the verdict store has room, with helper invariants that tie the fill, build, decode and refill state of each pair and engine in `gal_srch_front` to the handshakes the wrapper has seen, and each hypothesis in flight to a valid job |
| `srch:jobs` | k-induction, 3 | smtbmc yices | a done is given only for an open job, and at most `SrchJobSlots` + 1 jobs are open, with three helper invariants: the open jobs are `job_count_q` plus a pending done, `job_count_q` stays within `SrchJobSlots` and below it while `srch_host_job_ready` is set, and the valid job slots are exactly the `job_count_q` slots from `job_head_q`, which is `job_count_q` behind `job_tail_q` |
| `srch:writes` | BMC, 27 | abc bmc3 | no hit record is written for an aborted job, and no done overtakes a write response owed for that job |
| `srch:cover` | cover, 28 | smtbmc boolector | a job that completes with one hit is reached |
| `srch_store:order` | k-induction, 4 | smtbmc yices | every assigned number leaves the verdict store once, committed or discarded, in number order, a committed number has its verdict and is not dropped, aborted or of a job whose stop was seen, a discarded number has its verdict and is dropped, aborted or of a stopped job, a number with its verdict leaves within two cycles unless the hit logic holds the output register, the room flag is set exactly while fewer than 8 entries are in use, and the busy flag of a job is set exactly while the store holds one of its numbers, with helper invariants tying each entry to the number it holds |
| `srch_store:order_e1` | k-induction, 4 | smtbmc yices | the properties of `srch_store:order` with one engine (`GAL_ENGINE_COUNT=1`) |
| `srch_store:cover` | cover, 24 | smtbmc yices | a full store with a verdict held in the output register, a stop that discards the number about to be presented, and a commit with all 8 entries in use behind it are reached |
| `srch_store:cover_withdraw` | cover, 10 | smtbmc yices | a committed verdict offered to the hit logic and not taken is withdrawn from the output register by a stop of its job taken in the next cycle |
| `srch_store:cover_wait` | cover, 10 | smtbmc yices | a verdict that arrives while an older number in the store has none waits in its entry and is then taken by the hit logic |
| `srch_store:cover_both` | cover, 10 | smtbmc yices | verdicts of both engines, neither dropped nor aborted, are taken in one cycle and both are taken by the hit logic later |

The tasks run side by side, `FORMAL_JOBS` at a time (`JOBS` unless given),
and `.ci/run` runs two at a time beside the test stage, or one on fewer than
four jobs. Each task's bound is on the processor time of each of its
processes, so the load of the test stage leaves its verdict alone.
`make formal JOBS=4` on four cores of an otherwise idle six-core machine took
267 s of wall time. An earlier run of the tasks one after another, with the
machine's other cores busy, took 1,106 s. In that run the full-size gal_sort
slot and selection tasks, which the small-instance tasks have replaced, spent
their full bounds (244 s), and gal_sort's rule proof took 119 s. The gal_srch
tasks took 129 s (held), 180 s (buffers), 5 s (jobs), 133 s (writes) and 43 s
(cover). The gal_dma_rd release and data tasks took 59 s and 94 s, and every other
gal_dma_rd and gal_host task 7 s to 25 s. With the gal_sort tasks at L = 4
split into their lemma chain, `make formal FORMAL_JOBS=2` passed all 26 tasks
in 837 s of wall time and 1,256 s of processor time, on a machine whose other
cores were busy. In that run `sort:count_l4` took 72 s of processor time, the
most of the `_l4` tasks.

The gal_sort tasks were also run one at a time, each in its own run
(`make formal FORMAL_JOBS=1 FORMAL_PROOFS=sort:<task>` under `/usr/bin/time`),
on a machine whose other cores were busy with other jobs, so their wall times
are up to three times their processor times. The processor time below is
user and system time of the whole run, including elaboration.

| task | wall time | processor time |
|---|---|---|
| `sort:rule` | 254 s | 110 s |
| `sort:slots_l2` | 3 s | 3 s |
| `sort:selection_l2` | 49 s | 48 s |
| `sort:rule_l4` | 18 s | 10 s |
| `sort:bridge_l4` | 54 s | 23 s |
| `sort:witness_l4` | 47 s | 26 s |
| `sort:bound_l4` | 71 s | 26 s |
| `sort:row_l4` | 21 s | 14 s |
| `sort:count_l4` | 61 s | 58 s |
| `sort:slots_l4` | 26 s | 25 s |
| `sort:selection_l4` | 58 s | 48 s |

The verdict store of gal_srch (`gal_srch_store`) is proved at its real size of
8 entries with two engines (`GAL_ENGINE_COUNT=2`). The wrapper keeps its own
queue of the open numbers, with the job, verdict, drop and stop seen for each
one, and compares the store with it. The payload, metric and RNTI index of a
verdict and the hypothesis fields other than the job and tag are tied to zero
in the wrapper, because no control path reads them. Their flops then become
constants, and the order task holds 73 assertions over about 540 bits of
state, those of the wrapper included. The front's side of the interface is
assumed: each assignment carries the next number and comes only with room, a
verdict or drop is given only for an assigned number that has none yet (at
most one per number in a cycle), and a stop is held while the store holds a
number of its job. `gal_srch_store_chk` asserts these rules in simulation,
along with every property and helper invariant of the task. The `order_e1`
task repeats the proof with one engine. With `FORMAL_JOBS=2` on a loaded
machine, the order task took 15 s of processor time, `order_e1` 9 s and the
cover task 6 s.

The three path covers run at two engines, each in its own task with its own
define (`GAL_SRCH_STORE_COVER_WITHDRAW`, `_WAIT` and `_BOTH`), and the older
cover task takes `GAL_SRCH_STORE_COVER_FULL`. They are reached at steps 5, 6
and 6, so a depth of 10 leaves room, and a cover not reached by then fails its
task. Each was run alone by `dv/formal/prove.sh` pinned to one core, as in
the table below, and took 1 s (`cover_withdraw`), 2 s (`cover_wait`) and 1 s
(`cover_both`) of wall time and at most 1 s of the processor time that
SymbiYosys reports. A task whose cover is not reached runs to its depth of
10, within its timeout of 300 s. The withdrawal cover looks for a verdict
offered to the hit logic and not taken, a stop of its job in the next cycle,
and the number gone from the output register and from the wrapper's queue
one cycle later. No simulation runs the wrapper, so the same three
covers are `cover property` statements in `gal_srch_store_chk`, and `make
test-srch` fails a seed in which one of them is not hit (only the withdrawal
at one engine, where verdicts come in number order).

The gal_srch job count is unbounded. Its helper invariants tie the open jobs
to the job table, so the induction step closes at step 2 of 3.

The gal_srch buffer rules are unbounded too. As a BMC task of depth 27 with
abc bmc3, each step took about twice the processor time of the step before,
because the solver had to rule out every order of fills, builds, starts and
verdicts on both list engines anew at each depth. The fill and build rules of
list engine 0, which takes the first hypotheses, and the rule on an idle
gal_srch took most of it. The helper invariants of the task state, for each
pair, that a fill or build offered or outstanding carries the pair's tag and
comes only while the pair is busy and not yet filled or built, that a busy
pair that is not built has exactly one of an offered, an outstanding or a
parked build, and that a running pair is filled and built unless it is the
pair refilled ahead of its verdict. For each list engine they tie the
running decode, the offered start and the verdicts due to the pairs that
gal_srch marks as running and ended, and the refilled pair to its parked
build. Every hypothesis in flight and every busy pair belongs to a valid job,
and the job table invariants of `srch:jobs` are asserted again. With these
the induction step closes within depth 3. `make formal` runs the task with two
list engines, and a run of the same task with `GAL_ENGINE_COUNT=1` passed as
well. The same invariants are concurrent assertions in `gal_srch_chk`.

Each gal_srch and gal_srch_store task was run alone by `dv/formal/prove.sh`,
as `make formal` runs it, pinned to one core with `taskset` while other jobs
used the other cores of the machine. The processor time is the user and
system time of the whole run, elaboration included. With the buffer rules as
a BMC task of depth 27, `srch:buffers` took 1,533 s of processor time and
2,238 s of wall time against its bound of 3,000 s, and the eight tasks took
1,986 s of processor time. With the buffer rules by k-induction they took the
times below, 544 s in all. The other tasks did not change, and their times
differ between the two runs by up to 48 s with the load.

| task | wall time | processor time |
|---|---|---|
| `srch:held` | 224 s | 216 s |
| `srch:buffers` | 8 s | 8 s |
| `srch:jobs` | 7 s | 7 s |
| `srch:writes` | 196 s | 194 s |
| `srch:cover` | 71 s | 71 s |
| `srch_store:order` | 21 s | 21 s |
| `srch_store:order_e1` | 15 s | 15 s |
| `srch_store:cover` | 12 s | 12 s |

The gal_sort proofs hold `gal_sort_core`, which `gal_sort` wraps with the
package's struct ports. The core takes its sizes as parameters, with the
package values as defaults.

| parameter | default | meaning |
|---|---|---|
| `ListSize` | `ListMax` (8) | largest L, and the number of survivor slots |
| `CandCount` | `CandMax` (32) | candidates in a set |
| `MetricW` | `PmW` (12) | metric width |
| `BeatGroupSize` | 8 | candidates counted together in stage 1 |

The rule task runs at the default sizes, and `rule_l4` runs it again on the
`_l4` instance below. The wrapper carries the rule's own results for each
input set through registers with the stage enables of the core, so that each
stage is compared with the rule one step at a time.

The slot and selection tasks run on two small instances, each with four
groups of candidates as at full size.

| task suffix | L | candidates | `BeatGroupSize` | `MetricW` |
|---|---|---|---|---|
| `_l2` | 2 | 8 | 2 | 12 |
| `_l4` | 4 | 16 | 4 | 4 |

Every width and loop bound of the core is derived from its parameters, so a
small instance has the logic of the full-size build at smaller sizes. It is
checked for every list size up to its own L, every order of the candidates
and every pattern of equal metrics. Metrics of at least log2(candidates)
bits can put the candidates in any order, so the 4-bit metrics of `_l4`
reach every order too, but check the metric subtraction at 4 bits only. It
does not check what only the package sizes contain: L = 8, 32 candidates,
4-bit group counts and slot numbers, 5-bit ranks and candidate numbers, and
the struct ports of `gal_sort`. An error in a width or constant that shows
only at the package sizes would pass these tasks. At the package sizes
gal_sort is covered by the rule task and by gal_sort_chk in simulation
(`test-sort` and `test-engine`) only. The wrapper assumes that `list_log2`
gives a list of at most `ListSize`, which always holds at the package sizes, and
gal_sort_chk asserts it.

BMC of the whole pipeline does not decide the `_l4` slot and selection
tasks, because both need the survivor count to stay within L, a counting
argument over 16 candidates. At depth 5 the slot task was still open after
19 minutes of processor time with yices, and after 300 s each with boolector,
abc bmc3 and abc pdr, and the selection task after 17 minutes with yices and
9 minutes with bitwuzla. With 12-bit metrics the slot task was still open
after 12 minutes with yices.

The `_l4` tasks therefore split the proof into groups of lemmas. Each group
is asserted by exactly one task and assumed by the tasks that rest on it. A
define per group selects this in the wrapper: `GAL_SORT_<GROUP>` asserts the
group and `GAL_SORT_<GROUP>_ASSUMED` assumes it.

| task | asserts | assumes |
|---|---|---|
| `sort:rule_l4` | `RULE`: the stage contents of `sort:rule` | nothing |
| `sort:bridge_l4` | `BRIDGE`: the list size, survivors and minimum at stage 2 | `RULE` |
| `sort:witness_l4` | `WITNESS`: the three witnesses | `BRIDGE` |
| `sort:bound_l4` | `BOUND`: at most L survivors | `BRIDGE`, `WITNESS` |
| `sort:row_l4` | `ROW`: the survivors are those ahead of the first candidate left out | `BRIDGE`, `WITNESS`, `BOUND` |
| `sort:count_l4` | `COUNT`: the count, the order and the minimum of the survivors | `BRIDGE`, `WITNESS`, `BOUND`, `ROW` |
| `sort:slots_l4` | the slot properties | `RULE`, `BRIDGE`, `COUNT` |
| `sort:selection_l4` | the selection properties | `RULE`, `BRIDGE`, `COUNT` |

No group rests on itself or on a later one. `RULE` and `BRIDGE` are assumed
under the same stage valid bits under which they are proved. The other
groups are proved for every stage-2 state that meets `BRIDGE` (below), so
for every reachable state with stage 2 valid, and the pipeline tasks assume
them only while stage 2 is valid. A lemma thus holds wherever it is assumed
once its task passes, and no assumption leaves out an input sequence. The
slot and selection statements at L = 4 with 16 candidates are proved when
all eight tasks pass, and every one of them is in `make formal`, which fails
if any does not pass. The output properties of `slots_l4` and `selection_l4`
are those of the `_l2` tasks, and none is weakened. The abc engines do not
check that the assumptions of a task can be met, but every assumed lemma
holds in the reachable states, so no assumption rules out every run.

The witness, bound, row and count tasks check the rule alone, applied again
to the stage-2 set (`set_keep_s2` and the other `set_` signals).
`GAL_SORT_FREE_STAGE2` checks their lemmas at step 0 of a run of one step,
where the stage-2 registers of the wrapper are not yet loaded and hold any
value, so such a task proves its lemmas for every stage-2 set that meets its
assumptions. The bridge task ties this to the survivors carried through the
pipeline and to the core's own minimum.

The witnesses turn the counting argument into subset arguments that the
solvers settle. The survivors other than the last survivor are all ahead of
it, and fewer than L valid candidates are ahead of a survivor, so there are
at most L survivors. Every valid candidate ahead of the first candidate left
out is a survivor, and at least L are ahead of it, so with at most L
survivors they are exactly the survivors. The survivor count and the order
of survivors before the candidates left out follow from these two lemmas,
and the minimum from the first valid candidate, the only one with none
ahead.

The slot and selection properties are not proved at the package sizes.
Both rest on the survivor count being min(L, valid candidates), a counting
argument over 32 candidates that k-induction with yices did not settle in
120 s. Lemmas on the second stage that take the last survivor and the first
valid candidate left out as witnesses, and bound the count ahead of each one
in every group of eight, were not decided either. Bitwuzla left the whole set
open after six minutes, and yices left the first witness lemma alone open
after 400 s. The split of the `_l4` tasks, with the lemmas checked on a free
stage 2, has not been tried at the package sizes.

## Bounds

A BMC depth counts cycles from reset. The gal_sort BMC tasks at depth 5 are
complete proofs, because gal_sort_core is a feed-forward pipeline. A set
taken in cycle t is loaded into stage 1, stage 2 and the output registers
with the valid bit of the stage before as enable, and leaves in cycle t + 3.
While the output is valid in cycle t + 3, every asserted value there depends
only on the input in cycle t, and the valid bits in every cycle depend only
on the inputs of the three cycles before. The wrapper's own registers follow
the same enables. An assertion in any cycle n of 4 or more is thus evaluated
as in step 4 of a run that is reset in step 0 and given, in steps 1 to 3,
the inputs of the three cycles before n. Steps 0 to 4 are exactly the steps
that depth 5 checks. The bridge task asserts only on stage 2, which holds the
set taken two cycles earlier, so depth 4 covers it by the same argument. The
tasks with a free stage 2 need no reset and check one step.

The cover tasks show what the depth reaches. In gal_dma_rd, a released page
is claimed again at cycle 6, every page is busy at cycle 9, and 8 reads are
open at cycle 10, so the release and data tasks at depth 10 see pages
released and claimed again and the buffer full, but not 8 reads open at
once. At depth 11 neither task finished in 420 s, and abc pdr left the
release task undecided after 500 s, so both stay bounded. In gal_host, a
descriptor is dispatched at cycle 15, after the register writes that enable
a ring, set its tail and set RUN, and the completion writer waits on a full
ring at cycle 12. In gal_srch, a job completes with one hit at step 26,
because its verdict passes the two registers of the verdict store, so the
cover task looks 28 steps deep and the BMC tasks 27.

## Environment

The memory side answers only accepted requests. A read data beat carries the
id of an accepted read with beats still owed, a descriptor read returns its
beats with `last` on the final one, and a completion write gets its response
after its request and beat. An engine returns a done only for a ring with a
job open at that engine. Software never moves RING_TAIL back over a
descriptor, and it advances CPL_HEAD only over records in memory, including
a record whose write response has not yet arrived.

Two wrappers replace a module with a free version. `gal_ram_1r1w_free.sv`
returns unconstrained read data from the read buffer of gal_dma_rd, and
`gal_host_check_free.sv` gives an unconstrained descriptor verdict with the
checker's latency. No property depends on buffer data or on which
descriptors are malformed, and the free versions allow every behavior of the
real ones.
