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
in the checker.

## Proofs

| task | mode, depth | engine | properties |
|---|---|---|---|
| `sort:rule` | k-induction, 5 | smtbmc yices | each stage holds the valid bits, metrics, list size and `node_last` of the candidate set taken one and two stages earlier, the first stage holds for every candidate the count of valid candidates ahead of it (lower metric, or equal metric and lower index) in each group of eight, the second stage keeps exactly the valid candidates with fewer than L valid candidates ahead along with their count in each group and ahead of each candidate within its group, and the output is valid exactly `SortLatency` cycles after its input with `node_last` passed through |
| `sort:slots` | k-induction, 5 | smtbmc yices | at the output, every survivor is a valid candidate kept by the rule, the survivors are in ascending candidate order and packed from slot 0, and each metric is its candidate metric minus `min_metric` |
| `sort:selection` | k-induction, 5 | smtbmc yices | the survivor count is min(L, valid candidates), every survivor is ahead of every valid candidate left out, and `min_metric` is the lowest survivor metric |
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
| `srch:held` | BMC, 24 | abc bmc3 | every gal_srch output stays valid and unchanged until taken |
| `srch:buffers` | BMC, 24 | abc bmc3 | an idle gal_srch holds no buffer pair, code request or engine start, a buffer is filled or built only while neither the engine nor another fill or build holds it, and the engine starts only on a filled and built buffer of the same tag and is aborted only while running |
| `srch:jobs` | k-induction, 3 | smtbmc yices | a done is given only for an open job, and at most `SrchJobSlots` + 1 jobs are open, with three helper invariants: the open jobs are `job_count_q` plus a pending done, `job_count_q` stays within `SrchJobSlots` and below it while `srch_host_job_ready` is set, and the valid job slots are exactly the `job_count_q` slots from `job_head_q`, which is `job_count_q` behind `job_tail_q` |
| `srch:writes` | BMC, 24 | abc bmc3 | no hit record is written for an aborted job, and no done overtakes a write response owed for that job |
| `srch:cover` | cover, 24 | smtbmc boolector | a job that completes with one hit is reached |

The tasks run side by side, `FORMAL_JOBS` at a time (`JOBS` unless given),
and `.ci/run` runs two at a time beside the test stage, or one on fewer than
four jobs. `make formal JOBS=4` on four cores
of the otherwise idle six-core machine took 267 s of wall time. An earlier run of the tasks one after another, with the machine's
other cores busy, took 1,106 s. The two known failures spend their full
bounds (244 s) and gal_sort's rule proof took 119 s. The gal_srch tasks took
129 s (held), 180 s (buffers), 5 s (jobs), 133 s (writes) and 43 s (cover).
The gal_dma_rd release and data tasks took 59 s and 94 s, and every other
gal_dma_rd and gal_host task 7 s to 25 s.

The gal_srch job count is unbounded. Its helper invariants tie the open jobs
to the job table, so the induction step closes at step 2 of 3.

The gal_sort proofs are at full size (32 candidates, 12-bit metrics, L up to
8), because the candidate count and metric width are package constants
rather than parameters of `gal_sort`. The wrapper carries the rule's own
results for each input set through registers with the stage enables of
`gal_sort`, so that each stage is compared with the rule one step at a time.

The slot and selection tasks are known failures. Both rest on the survivor
count being min(L, valid candidates), a counting argument over 32 candidates.
Lemmas on the second stage that take the last survivor and the first valid
candidate left out as witnesses, and bound the count ahead of each one in
every group of eight, were not decided either. Bitwuzla left the whole set
open after six minutes, and yices left the first witness lemma alone open
after 400 s. A bounded run of both tasks with 16 candidates and 4-bit
metrics, in a copy of the package, was still open after 300 s with bitwuzla.

## Bounds

A BMC depth counts cycles from reset. The cover tasks show what the depth
reaches. In gal_dma_rd, a released page is claimed again at cycle 6, every
page is busy at cycle 9, and 8 reads are open at cycle 10, so the release
and data tasks at depth 10 see pages released and claimed again and the
buffer full, but not 8 reads open at once. At depth 11 neither task finished
in 420 s, and abc pdr left the release task undecided after 500 s, so both
stay bounded. In gal_host, a descriptor is dispatched at cycle 15, after the
register writes that enable a ring, set its tail and set RUN, and the
completion writer waits on a full ring at cycle 12.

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
