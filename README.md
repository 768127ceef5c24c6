# Raasay-PF

Raasay-PF is a region-granularity probe filter and system-coherence agent between the eight L2
slices of a GPU and the coherent fabric of a CPU-GPU SoC. It keeps an inclusive, SECDED-protected
directory of 4,096 regions of 2 KB, answers fabric snoops from it when no slice can hold the
granule, forwards them to the one slice that can, and carries the slices' coherent misses,
upgrades, writebacks and clean evictions to the home. It runs system-scope atomics in unique
lines of its own, completes release fences once the home has acknowledged the writes they cover,
and recovers from uncorrectable directory errors by recalling the region. One clock (320 MHz
target on ASAP7) and one synchronous active-low reset drive the block.

```
             8 L2 slice ports (request, response, snoop, snoop response)
                                     |
        +---------------------------------------------------------+
        |  rpf_slice_xbar: ingress, fence stamps, admission,      |
        |  response and snoop egress                              |
        +---------------------------------------------------------+
          | atomics      | fences       | coherent         ^ snoops, recalls
          v              v              v                  |
   +--------------+ +--------------+ +------------------+  |  +----------------+
   | rpf_atomic_  | | rpf_fence_   | | rpf_req_tracker  |  +--| rpf_snoop_eng. |
   | unit, 64     | | engine, 16   | | 64 entries       |  |  | 32 trackers    |
   | lines, ALU   | | streams      | +------------------+  |  +----------------+
   +--------------+ +--------------+    ^      |           |        ^
          | acquisitions, writebacks    |      |     +-------------------+
          +-----------------------------+      |     | rpf_recall_engine |
                                               |     | 16 recalls        |
   +----------------+  lookups, checks, updates|     +-------------------+
   | rpf_dir_slice  |<-------------------------+-------------+
   | x4, P0..P3,    |<-- rpf_ras: scrub, injection, UE queue
   | SECDED, victim |
   +----------------+        rpf_line_buffer: 96 x 64 B, poison
        +---------------------------------------------------------+
        |  rpf_fabric_port: credits, Retry bank, parity, poison   |
        +---------------------------------------------------------+
                                     |
                  fabric TXREQ, TXRSP, TXDAT / RXSNP, RXRSP, RXDAT
   rpf_regs: APB4 registers, first-error capture, counters, injection, interrupt
```

## Documents

- `doc/interface.rst`: ports, protocols, ordering rules, invariants, errors, registers and
  performance targets. Verification works from this document.
- `doc/design.rst` and `doc/units.rst`: the microarchitecture and the channels between units.
- `doc/design_review.rst`: the plan's review findings with their fixes and covering tests.
- `doc/test_plan.rst`: the features and rules that tests must exercise, with their cover points.
- `doc/protocol_model.rst`: the Rumur models and what they found.
- `dv/top/README.rst` and `dv/top/FAILURES.rst`: the top-level testbench and its known failures.
- `syn/README.rst`: synthesis results per unit.
- `sw/rpf_regs.h`: the register map for software.
- `tools/README.rst`: which tool runs each step, and their versions.

## Use

| command | what it does |
|---|---|
| `make test` | every unit and top-level test; this is the test command CI runs |
| `make test-top-pending` | top-level tests of features not built yet, outside `make test` (none at present) |
| `make lint` | Verilator `-Wall`, slang and Verible on the shipped build |
| `make elab` | synthesis reads the design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | planted faults of `dv/mutants/mutants.tsv` for the units listed in `MUTANT_UNITS`, and the equivalence proofs of the survivors listed in `dv/mutants/proved.tsv` |
| `make formal` | SymbiYosys proofs of `dv/formal` at small sizes, a summary that fails on any task not proved, and the properties' concurrent twins in simulation |
| `make coverage` | line, branch and cover-point coverage of the counts that the last `make test` wrote (test plan in `doc/test_plan.rst`) |
| `make model` | the protocol models, outside CI |
| `make synth`, `make synth-unit UNIT=...` | synthesis at the slow corner, outside CI |
| `make pnr`, `make pnr-unit UNIT=...` | layout of each unit at both corners, equivalence of the routed netlist and a gate-level run, outside CI |
| `make synth-gates`, `make test-top-gates` | the synthesized top from X through reset, and top-level tests on the synthesized top, outside CI |

`.ci/run` installs what it needs and runs `make lint`, `make elab`, `make formal`,
`make mutants`, `make test` and `make coverage`, each with as many jobs as the machine has
cores. `make coverage` runs no simulation of its own. It merges the counts that `make test`
wrote under `build/cov/data`, and it fails when a counted test left none or when they are older
than the RTL, so it must follow `make test`.

### CI run time

CI must finish within 120 minutes and should take about half an hour, on a machine that may
have only two cores. The builds take their job count from the machine (`JOBS`, by default
`nproc`), Verilator splits the top's C++ into as many groups, the harness files compile one
object each beside the model, and every Verilated build goes through ccache (`build/ccache`,
installed by `.ci/run`). No test, seed or check was dropped to save time, and coverage is still
counted in the runs of `make test`.

We measured the expensive steps pinned to two cores of a machine that other builds kept busy, so
the table gives CPU seconds. The top-level suite was then 147 runs.

| step (make target) | CPU on two cores | on a quiet two-core machine |
|---|---|---|
| Verilated top with coverage (`make test`) | Verilator 65 s, then C++ of 1,183 s | about 12 minutes |
| top-level runs (`make test-top`, `TOP_JOBS=2`) | 1,506 s | about 12.5 minutes |
| `make lint` and `make elab` | 62 s and 10 s | about 1 minute |
| `make formal` | 155 s | under 3 minutes |
| `make mutants`, `MUTANT_JOBS=2` | about 3,050 s, unchanged copies included | about 25 minutes |

Summed, a quiet two-core machine should have taken about an hour for `.ci/run` at the time of
that table. A `.ci/run` on eight cores, on a fresh clone of commit ef42b95 with other builds on
the machine, took 45.5 minutes (lint 61 s, elab 8 s, formal 234 s, mutants 1,430 s, test 923 s,
coverage 68 s) and 130 minutes of user CPU time plus 9 of system time. The last one, on
8d43a22, took 50 s, 6 s, 221 s, 2,412 s and 751 s for lint, elab, formal, mutants and test on a
machine that layout and synthesis jobs shared. Its mutants step now holds six equivalence
proofs, run one at a time, and the proof of M24 alone took 974 s. The table predates those
proofs, three formal sets and the top-level tests added since. On two cores the CPU time of the
ef42b95 run needs at least 70 minutes, and the proofs added since add about 25 minutes of one
core, which is inside the 120 minutes but far more than the half hour aimed at. That figure is
an estimate, and `.ci/run` was not run on two cores.


## Features that work

- Eight slice ports with the owning-port check, ingress queues, writeback data into the line
  buffer at ingress, round-robin admission with per-port order, response and snoop egress.
- ReadShared, ReadUnique, CleanUnique (with conversion to ReadUnique when its copy is lost),
  WriteBackFull (claimed at the directory, taken by a snoop before DBIDResp) and clean-eviction
  notices, with Evict to the home as an option.
- Fabric snoops answered from the directory or forwarded to the owning slice, with dirty data
  collected and returned.
- The shorter read lifetime: 32 response slots, CompAck at the hand-off of the response to the
  crossbar, forwarded snoops held while their slice has an unaccepted response for the granule
  (timer paused), the read's tracker timer stopped at the first CompData beat, the recall
  engine's snoop check at the commit of its message, and writeback and Evict checks that wait
  while a forwarded snoop of their granule is open.
- Four directory slices with a four-stage pipeline, hazard bypass, SECDED on every codeword,
  two tag copies, victim choice by the lowest invalid way, else by fewest present granules with a
  pseudo-LRU tie break, scrub,
  injection and initialisation.
- The recall engine: 16 recalls, each of a whole region or of one granule that an atomic
  needs, with claims of dirty data and hand-off of the claimed writebacks. The recall lookup
  reports a region entry and a granule entry side by side, and shows a recall message as
  issued until its outcome is applied, so a snoop meeting a dirty answer takes its data.
- The fabric port: link credits, RX parity checks, poison, the Retry credit bank with banked
  grants, TXRSP priority for directory answers and RXSNP credit withholding.
- The RAS unit: scrub walks of the four directory slices at the programmed interval, error
  injection into the state codeword, either tag copy or both, followed by a read of the set, and a queue of eight regions under
  uncorrectable-error recovery shared by the slices, with `UE_BUSY` and `UE_DONE`.
- APB4 registers, first-error capture with the full record, counters that count every slice
  reporting in a cycle, and interrupt. A data parity error and poison on one RXDAT beat are
  reported in one cycle, so the capture takes the parity error.
- Recall timeouts: five timers per slice port, started when the message is first valid at the
  pins and stopped by the first flit of its answer. A timed-out granule counts as answered I,
  or as dirty with a line of poisoned data that the home receives as a poisoned WriteBackFull.
  The late answer is discarded, and its data goes to a line kept for the purpose.
- Slice protocol error 6 (a second coherent request for a granule from its port), checked at
  tracker admission against every earlier response of the port that its slice has not yet
  accepted, without false errors.
- The atomic unit, near mode: 64 unique lines, all ten operations in both sizes with poison,
  per-line queues in admission order, one atomic per cycle on a held line with result
  forwarding, acquisition by ReadUnique through the tracker with CompAck after the first
  atomic, a recall of that granule alone first when the owning slice holds it, snoops that take a
  held line with its data, slice requests that wait behind the line's writeback, and
  writeback of the least recently used idle line when all 64 are in use. Results reach the
  slices as one-flit `SRSP_ATOMIC` responses through the crossbar.
- Far mode: a granule whose line two snoops in a row take with atomics queued sends its
  atomics to the home one at a time as far atomics through the tracker, with the slice's copy
  recalled and its dirty data written back first, reissue after Retry, poisoned operands
  answered without a send, and `PERF_ATOMIC_FAR`. The granule returns to near mode once its
  queue is empty.
- Tracker timeouts of atomic acquisitions and far atomics, reported to the atomic unit, which
  answers the atomics concerned with data zero and poison.
- Both tag copies of a way uncorrectable: a fatal error with interrupt, and the set is
  quarantined until reset (no allocation, every snoop forwarded, misses checked as held U).
- A writeback's check waits while a claimed writeback of its granule is between DBIDResp and
  Comp, so the write counts as performed only once the home has acknowledged the data. The
  poisoned data of a timed-out recall goes first at the line-buffer write port after 8 cycles.
- Fences on 16 streams: writes stamped with their stream's epoch at the slice-port handshake,
  system-scope releases completed once every covered write is performed, fences of a stream
  completed in ingress order, four fences and a bounded count of writes outstanding per stream.
- One-flit responses (atomic results and fence completions) into every port, one a cycle from
  each source, and the fifth-outstanding-atomic check.

## Measured results

| target (from the requirements) | figure | measured by |
|---|---|---|
| directory-miss snoop answered within 8 cycles, one snoop per cycle | 7 cycles alone, 8 cycles mixed with forwarded snoops and reads | `make test` (`perf_snoop_miss`, `perf_snoop_miss_mixed`) |
| coherent reads at 90% of RXDAT with a 96-cycle home latency | 94.3% (95.6% on commit db22ee7, before response slots were kept until the slice accepts) | `make test` (`perf_read_bw`) |
| eight slices, one address, an atomic every two cycles | 1.00 `SRSP_ATOMIC` per cycle over 1,000 cycles against 0.5 | `make test` (`perf_atomic_rate`) |
| uncorrectable error back in service within 300 cycles | 109 cycles from `DIR_UE` to `UE_DONE` | `make test` (`ue_recovery_target`) |
| 320 MHz on ASAP7 | Whole top +14 ps by the layout estimate and -85 ps on the unbuffered netlist (miss, 65 endpoints in the tracker entries fed by the recall engine's hand-off, the recall engine's issue and the atomic unit's ALU), on commit 8d43a22, which holds this release's RTL. Nine of eleven units meet on both figures, the directory slice misses by 116 ps on the netlist and the atomic unit by 10 ps by the estimate, each on a path from an input that a register drives at the top. Per unit, with the commit of each run, in `syn/README.rst` | `make synth`, `make synth-unit UNIT=...` |
| 320 MHz on ASAP7 after layout, slow and fast corners | Every unit is laid out whole with every net routed and no router DRC violation, every routed netlist is proved equal to its RTL, and each unit's testbench passes on its routed netlist. Ten units have no negative setup or hold slack at WC or BC (worst setup +17.6 ps at WC in the tracker, worst hold +3.0 ps at BC in the register file). The recall engine misses setup at WC by 6.9 ps (TNS -16.1 ps) on its port-to-port lookup paths `i_cam_*` to `o_cam` (miss). The crossbar and directory slice ran on a07bbf3, the merge of this release's RTL, the atomic unit again on 9a2045a, the tracker on 0cbd0e4 (the RTL of 48bebdf, before the tracker's stamp hand-over of S2 and response granule of S3), and the other units on RTL that did not change after their run. Per unit in `syn/README.rst` | `make pnr PNR_JOBS=2 PNR_THREADS=3 PNR_EQUIV_WALL_rpf_req_tracker=2700` over all eleven units in one call (seven reused by their stamps), then `make pnr PNR_UNITS="rpf_slice_xbar rpf_dir_slice"` on a07bbf3 and `make pnr PNR_UNITS=rpf_atomic_unit` on 9a2045a |
| synthesized netlist of the top: one top-level test, and every control output known after reset from X | `read_flow`, `snoop_miss`, `writeback_flow`, `atomic_near_add` and `fence_release` pass on the synthesized top, and every control output is known after reset from X, on a07bbf3 (this release's RTL) | `make test-top-gates`, `make synth-gates` |

`make test-top` has 176 runs: 124 directed tests, 15 random tests on seeds 1 to 3, and seven
fixed seeds, six from sweeps of the random tests and one of a directed test (see the top-level
testbench notes). The sweep of seeds 24 to 60 passed 550 of 555 runs and found four faults of
the design (S1 to S4 of the known-failures note). All four are fixed since. A run of
`.ci/run` on a fresh clone of commit 8d43a22 with an empty `HOME`, on eight cores shared with
other jobs, passed lint (50 s), elab (6 s), formal (221 s) and mutants (2,412 s, 42 of 42
including the unchanged copies and six proofs), and 20 of the 21 test targets in 751 s, with all
176 top-level runs passing. `test-snoop-engine` failed on seed 1 in its coverage build: two
timed-out snoops took writeback stamps in one cycle, and the snoop engine could report only one
of them to the fence engine, so a release could wait forever. The stamps of timed-out snoops
now wait in one slot per directory slice (4b8e8af). The snoop engine's testbench, lint and five
top-level fence and snoop-timeout tests pass on that commit. On a fresh clone of 77b34d0, which
holds that fix, `make test` passed all 21 targets (all 176 top-level runs) and `make coverage`
counted 99.1% of lines and 98.7% of branches, with 82 of 83 cover points hit and one waived.
Lint, elab, formal and mutants were not run again after the fix, which changes one file of the
snoop engine and no row of the planted-fault table. The deliberate test
bugs of `dv/mutants/mutants.tsv` now number 31 across eleven unit folders. A fault counts as
caught only when its test fails at run time and the same test passes on an unchanged copy,
which `make mutants` runs first. Six faults survive their tests and are listed as equivalent to
the original design in `dv/mutants/proved.tsv`, each with its reason and its proof script in
`dv/mutants/equiv`: M13 in the snoop engine, M16 in the line buffer, M24, M26 and M27 in the
recall engine and M33 in the atomic unit. All but M24 give a loop one pass past the end of its
array. The proof of M16 covers reads of existing lines only, because every line id a unit holds
comes from an allocation. M24 makes every command to a recall entry set the held state of its
granules to U. Only a release differs, and it frees the entry, so the proof is an induction over
the relation that every register of the two copies is equal but the held states of free
entries, with the unused command code 7 given as `RCMD_TAKEN`. No fault is waived.

The recall engine's proofs read the module that holds the row's line (the entry table for M26
and M27, the engine for M24, whose command decode and entry table sit in two of its modules).
They take every undefined value as 0 in both copies and hand the miter to ABC, while M13, M16
and M33 use the sat of Yosys with undefined values. `make mutants` proves the listed survivors
of the folders in `MUTANT_UNITS` again, one at a time, so a proof older than the RTL is never
accepted. A row names the line its fault was drawn at. When edits move the code, the fault goes
to the nearest line with the same text, and the report gives that line.

`make mutants MUTANT_UNITS=rtl/rcl MUTANT_JOBS=3` on commit 163ee81, which holds the split
recall engine, found M22 and M23 caught, M24, M26 and M27 proved and the unchanged copy passing,
in 25 minutes (1,650 s of CPU). The recall engine is therefore in `MUTANT_UNITS`, so every row
of the table runs in CI. `make mutants` on commit 83cccae found all 26 rows of the other folders
caught, or proved again (M13, M16 and M33), with every unchanged copy passing, in 18 minutes
with six jobs.
M03 is caught by the snoop engine testbench's own checks from cycle 12, long
before its cycle watchdog.

## Formal proofs

`make formal` proves each property set of `dv/formal` with SymbiYosys, one task per set and size,
and prints a summary (`build/formal/summary.txt`) that fails on any task whose verdict is not PASS,
a time-out or a tool error included. The proofs read copies of the RTL without their concurrent
assertions, which the proof front end does not take. Each property is written twice, as a
one-expression assertion for the proof and as concurrent SVA, and every set has a random driver
that runs both forms in the simulator (commands in `tools/`). The equivalence proofs of the
planted faults run in `make mutants` (see Measured results).

| set | properties | sizes | proof |
|---|---|---|---|
| `fifo` | against a queue model: count, ready and valid, pop data in push order (nothing lost, duplicated or reordered) | `rpf_fifo` 4 bits wide, depth 3 and 4 | k-induction, k = 4 |
| `rr_arb` | a request held is served before the arbiter has granted others N times | `rpf_rr_arb`, N = 3, 4, 5 | k-induction, k = 4 |
| `secded` | every data word decodes clean, every single-bit error is corrected, every double-bit error is flagged and not corrected | 64 and 31 data bits, as the directory uses them | exhaustive, combinational |
| `rcl_slots` | no recall entry handed out twice, an allocating slice always finds a free entry, a slice with no entry always has its slot | the recall engine's 16 entries and four slices | bounded, 6 steps from reset (ABC `bmc3`) |
| `dir_arb` | a request held at the directory slice arbiter is served within the limit (0 counts as 1) plus 13 cycles, while at most eight snoops arrive once a source starves | `rpf_dir_arb`, every `STARVE_LIMIT` from 0 to 255 | k-induction, k = 4 |
| `dir_decide` | a snoop is answered from the directory, and answered I, only when no slice can hold the granule and no atomic line or claim holds its data; a forwarded snoop goes to the slice as the snoop the fabric sent (SnpShared, SnpUnique or SnpCleanInvalid); a snoop lookup writes nothing; a snoop outcome writes what the slice keeps and never raises the state; a granule's row state drops only at a snoop outcome, a writeback or Evict check of that granule, a recall release, or when the whole way goes to a recall entry with its states; a completion writes the granted state; recall commands that clear a granule of a recall entry come only from snoop and recall outcomes and writeback and Evict checks | `rpf_dir_decide` as built (8 ways, 32 granules a region), every input | exhaustive, combinational |
| `fence` | a completing fence is the oldest open fence of its stream and was admitted; a release completes only when no epoch of its stream up to the one it closed has a write outstanding | `rpf_fence_engine` with 5-bit counters and two sources of performed writes (16 streams, 8 epochs, rings of four and eight ports as built) | k-induction, k = 1 |
| `trk_chains` | every granule in use has exactly one head, each link points to a busy entry of its granule and every entry reaches the head, no two entries share a predecessor and the tail flag marks the entry without a successor; an admission finds its entry free and a free leaves from the head of an entry that was admitted (each request leaves once, none lost or duplicated); a slice request leaves with no older slice request of its granule in the tracker | the admission unit and four `rpf_trk_entry` instances, linked as the tracker links them, the entries' other inputs free | k-induction, k = 2, and a cover run of 12 steps |

A bounded proof holds only for the steps it names. The 6 steps of `rcl_slots` reach all 16
entries in use, but no later state. The induction of `fifo`, `rr_arb` and `dir_arb` is strengthened
with invariants on the units' own registers (the FIFO's entries against the model, the
arbiter's mask shape, the directory arbiter's wait counters and age order), which the summary
counts as assertions like the others. The `dir_arb` bound is the limit plus 13: eight snoops and
one grant to each of the five other sources that waited longer. Its random driver measured a
longest wait of 13 cycles past the limit.

The `dir_decide` proof takes the lookup as the view builds it: at most one hit way, which is
valid, and each way's state of the granule and other-granule flag read from the way's own
states. A slice answers a snoop with I or S. The decision does not see which snoop an outcome
belongs to, so that the granule is I after SnpUnique or SnpCleanInvalid rests on the slice
answering those with I, which this proof does not cover. A completion writes the granted state
over the row, so a slice asking for less than it holds would lower it. The proof leaves that case
to the slices. The unit's own immediate assertions are taken out of this proof, because they hold
only in the slice's context: on free inputs, a writeback check of a granule that the atomic unit
holds and whose writeback is already claimed gives an atomic and a tracker command together.
They still run in the simulator, where the random driver keeps to that context.

The `fence` proof models the crossbar's stamps: a write takes its stream's current epoch, a fence
the next sequence number, a release closes the current epoch, at most one fence of a stream opens
in a cycle and at most four are open. A fence is admitted once after it opens, a performed write
was counted, and the counters stay in range, which the write block keeps in the design but this
proof assumes. The induction is strengthened with the engine's counters, ring heads and slots
against the model, the open fences filling the ring from its head, the open releases having
closed the epochs just below the current one, and only those epochs and the current one holding
writes.

The `trk_chains` proof takes the chain logic out of the tracker: the admission unit and four
entries, with the predecessor and replacement strobes wired as in the tracker. Every other input
of an entry is free, so an entry can reach its free in any order and cycle, and the proof rests
only on the free being taken at the head. Claimed writebacks go ahead of the head by design, so
the order property covers slice requests only, read from an age matrix that the wrapper keeps.
The induction is strengthened with the admission unit's busy count against the entries, the age
matrix following the chain, and the tail being the youngest slice request of its granule. The
`cover` task reaches a slice request leaving ahead of two younger ones and a writeback taking the
place of a head that leaves in the same cycle. The random driver turns off the entries' own
assertions and the admission's duplicate check, which the free inputs break.

Six deliberate test bugs, each applied to a scratch copy and never committed, made the
`trk_chains-n4` induction fail, and a bounded run from reset found a counterexample for each:
the order property reading the age matrix the wrong way round, an admission linking behind a
tail that leaves in the same cycle, a claimed writeback never marked as the tail, an entry
dropping the replacement of its leaving predecessor, an entry leaving when it is not the head,
and slice requests admitted into the entry kept for claimed writebacks. The random driver's
concurrent twins caught the second, fourth and fifth as well.

The two new tasks took these process times in `make formal`, on an eight-core machine that other
builds kept busy. The whole of `make -j3 formal` took 365 s and 393 s of CPU there in two runs,
with all eleven tasks proved and every random driver passing. With the two `trk_chains` tasks
added, one run of `make -j3 formal` on a shared machine took 438 s of CPU and 258 s of wall time,
with all thirteen tasks proved and every random driver passing. The `trk_chains` rows come from
that run.

| task | process time |
|---|---|
| `dir_decide-all` | 3 s |
| `fence-small` | 156 s to 189 s in three runs |
| `trk_chains-n4` | 5 s |
| `trk_chains-cover` | 6 s |

## Coverage

Coverage is measured by `make coverage` over the counts that the builds of `make test` write,
on the files of `rtl/rpf.f`, against the requirements' 90% of lines and of branches. The last
run (`make test` and `make coverage` on a fresh clone of commit 77b34d0) merged 212 runs (every
unit run and all 176 top-level runs) and measured 99.1% of lines (4,538 of 4,577) and 98.7% of
branches (1,447 of 1,466). The 12 rows of `dv/cov/exclusions.tsv` take out 110 lines, each with
its reason. Of the 83 cover points of the test plan, 82 were hit, the fatal tag error among them,
and the last is waived with its reason in `dv/cov/cover_waivers.tsv`.
`c_snoop_supersedes_writeback` is no longer reached since writeback checks wait behind a
forwarded snoop of their granule, and we believe it unreachable, which is not proved. The
figures per file are printed by the target and written to `build/cov/report.txt`, and the lines
and branches that no run reached to `build/cov/missed.txt`.

## Known issues

| issue | reason |
|---|---|
| Clock missed on the unbuffered netlist of the whole top | `make synth` on commit 8d43a22, this release's RTL, gives +14 ps by the layout estimate and -85 ps on the unbuffered netlist (total negative slack -1,565 ps). The failing endpoints are the tracker's entries reached from the recall engine's claimed-writeback hand-off (31, to -85 ps), the recall engine's next granule index of its issue (32, to -23 ps) and two of the atomic unit's ALU forwarding registers (-42 ps). The atomic unit's bookkeeping paths, the worst before this release (-314 ps), no longer fail. Figures move by tens of ps between runs of unchanged logic, and an earlier run on 48bebdf put one directory slice's bypass at -329 ps over nets the netlist leaves unbuffered, while the three other slices and the unit run passed there. See `syn/README.rst` |
| Unit runs that miss | The directory slice misses by 116 ps on the netlist from `i_snp_update_valid` into its P1 register (`make synth-unit` on 48bebdf, +5 ps by the estimate), an input that a register of the snoop engine drives at the top. The atomic unit misses by 10 ps by the estimate on its port-to-port lookup path `i_cam_granule` to `o_cam` (on 914065c, +95 ps on the netlist), whose input comes from a register of the directory slice at the top. The tracker (+23 ps, +39 ps on 580daf2) and the recall engine (+21 ps, +34 ps on 81a782f) now meet on both figures |
| The tracker's routed netlist needs a longer equivalence budget | It is proved equal to its RTL in about 1,950 s, past the 1,800 s default, so `make pnr` must be given `PNR_EQUIV_WALL_rpf_req_tracker=2700` |
| Not every layout is of this release's RTL, and the recall engine misses setup after layout | The tracker was laid out on the RTL of 48bebdf, before the stamp hand-over (S2) and the response granule (S3) changed it, because its layout takes about an hour. The recall engine misses setup at WC by 6.9 ps on its lookup paths from `i_cam_*` to `o_cam`, which at the top start from registers of the directory slices. Of that, 17.9 ps comes from the port-timing rule, which times every port with the reference pin's late clock latency at launch and its early latency at capture (Other findings in `syn/README.rst`). The hold slack at BC is under 7 ps in six units |
| A writeback's check waits for a claimed writeback's Comp | While a claimed writeback of the granule is between its DBIDResp and its Comp, a slice writeback's check waits, so its `SRSP_WB_COMP` can be held for the home's latency. Only the unit testbenches reach the case. `fence_wb_after_claim_dbid` passes at the top, but its writeback is checked after the Comp, because the granule's chain holds it until then, and no stimulus at the ports that reaches the window is known. `fence_wb_claim_timeout` admits the slice's writeback after the claimed writeback's tracker timeout and before its Comp, and passes, but its `SRSP_WB_COMP` again comes 12 cycles after the Comp, so the ports do not show whether the check ran in the window |
| A recall message can reach a slice for a granule it has just given up to a forwarded snoop | The recall engine holds its message while a snoop of the granule is at the slice, but not from the slice's answer until the snoop's outcome is applied, so in those few cycles the message can still go. The outcome then marks the granule I in the recall entry, and the slice's clean answer is discarded, so no data leaves twice (known failure S4, fixed). `recall_snoop_held_fill_writeback` still sends the granule both a snoop and a recall message in 9 of its 50 cases. The specification sends the message only if the slice still holds the granule (Ordering where operations meet, Snoop, recall and atomic line) |
| A slice writeback whose data a snoop took may count as performed before that snoop's SnpRespData leaves | Found by reasoning, with no test that reaches it. When the snoop takes the data before the writeback's check but its SnpRespData leaves after the check, the check performs the write, a few cycles early, so a release of the stream could complete just before the data reaches the home. In every traced run the SnpRespData left first. The specification (Fences) does not yet say which event performs such a write |
| A parked fence stamp is cleared only by a snoop's take or by its claim reaching the tracker | Found by reading the RTL. No other way to drop a claim is known, but if one exists the stamp would stay parked under its line and could be performed by an unrelated claim that reuses the line |
| The slice-port order of responses and messages for one granule is not synthesized | Each crossbar port now holds a response while a snoop or recall message for its granule is valid, and the reverse (known failure S3, fixed). The two added 42-bit compares per port start from flops and feed the slice-port valid signals, but no synthesis run has measured the crossbar since, and each port carries 42 more bits in its eight response entries |
| The snoop answer bound was not derived again for snoops of a region under uncorrectable-error recovery | Such a snoop now waits for the recall's outcome when the message is issued, as a snoop under a victim recall already did. `ue_recovery_target` and the window tests pass, and no run exceeded the bound, but the bound of the specification was not recomputed for this path |
| The granule recall's lookup is reached by few unit cases | The recall engine's unit run on 81a782f and the directory slice's on 48bebdf include it. An uncorrectable region beside a granule entry is reached only by random traffic in the directory slice testbench, and the recall engine testbench's timeout phase has no granule recalls |
| `test-atomic-unit` accepts either outcome in two windows | Leaving far mode after a queue of poisoned heads, and the loss count across a timeout, are left open by the specification's ports, so the testbench accepts both outcomes there |
| The recall engine's planted-fault proofs take undefined values as 0 | M24, M26 and M27 compare the two copies bit for bit, with every undefined value of the RTL, the faulty copy's reads past the end of an array included, taken as 0 in both. The older proofs let an undefined bit of the original match anything instead. With undefined values the sat of Yosys needed about 6 GB on the whole engine and was killed twice when the shared machine ran out of memory, and so was an M26 run on the unsplit engine, at 3.4 GB. M26 and M27 have no verdict on the unsplit engine |
| The tracker's chains are proved at four entries, apart from the tracker | `trk_chains` proves the admission unit and the entries' chain links with the other entry inputs free. The tracker's own wiring of those strobes is restated in the wrapper and not proved, and 64 entries are not proved. The tracker's chain assertion in simulation does not rule out two entries that name each other beside a lone head, although its comment says so. The proof's check that every entry reaches the head does |
| `make mutants` now carries the equivalence proofs | They run one at a time after the tests, six of them (M13, M16, M24, M26, M27, M33). On a busy eight-core machine M16 took 159 s of CPU (5.4 GB), M33 225 s (6.4 GB), M24 about 1,200 s (2.5 GB, half of it in ABC) and M26 and M27 about 150 s each (0.8 GB). M24 runs in one job, so it adds about 20 minutes to the step on any machine, against a limit of 3,600 s a proof in `dv/mutants/run.py`. None was timed on two cores |
| Two steps of the reviewed read lifetime are not built | The load of the fabric port's TXREQ pin register straight from a check result, and the completion update from the first CompData beat (microarchitecture note, Read lifetime, Not built) |
| Slice protocol error 6 can miss a repeat while all 32 response slots are in use | A slot stays for the check until no request of its port sent before the slice accepted the response waits for admission. When every slot is taken, accepted slots free at once so that a port whose admission stalls cannot hold up the others. Not reached by any run |
| A recall message waits while a timed-out message with the same ID is still unanswered | The crossbar could not tell the two answers apart. If the slice never answers, the recall that next uses that entry and granule position never finishes. The specification states the rule, and a reset is expected after any recall timeout |
| After the first recall timeout one recall-class line is kept until reset | Late dirty answers are written into it, so the recall reserve is one line smaller until the reset that the specification expects after a timeout |
| The tracker's new hand-over of a fence stamp to a claimed writeback freed in the same cycle is not reached by a test | The tracker unit test moves no stamp into a claimed writeback in its runs, and no top-level run was checked for the case. The assertion `handover_at_free_performed` covers it where it occurs |
| The orphan flag of the recall lookup is shown by a directed case for a held orphan claim only | The directory slice testbench has no model of a claim on its way to the tracker, so the rules for such a claim beside a live entry are checked only by the recall engine testbench's view of the flag and by the top-level runs |
| The splits of the snoop engine, the tracker and the recall engine are not proved equivalent | `make equiv-rev` gave no verdict on any of the three (exit 2 at its wall budget of 1,200 s to 2,400 s, on a machine with other jobs). With the reference's x taken as a don't-care the tracker's check came much further (753 compare points left undecided instead of 14,317) but still ran out of time. The moved registers carry new instance names, which the checker has to pair by behaviour. Each split gave output identical to the unsplit unit on the seeds of its unit test, and the top-level suite passes on it. The crossbar and directory slice splits are proved (`make equiv-rev`, with the modules they left alone as black boxes) |
| The slice ready depends on the request flit (`i_sreq` to `o_sreq_ready`) | The specification holds a fifth fence of a stream, and a write of a blocked stream, with the ready low while other requests pass. The path met the clock by +266 ps in a timing query of an earlier unit run, and `make synth` on c9b6706 gives it +151 ps by the estimate at the top |
| The unit testbenches other than `test-atomic-unit` were written with their units' RTL | They are not independent of the RTL. The top-level testbench is, and it works from the specification only |
| A release can complete before a recall's claimed writeback that carries one of its writes (known failure S5) | `random_all` seed 111 fails in `make test-top`. The slice's writeback of the granule is checked after the recall has ended and before the claimed writeback has a tracker entry, and the write counts as performed at that check. No directed test reaches the window yet |
| A directory-slice assertion fails on some random initial states, before any reset (known failure S6) | `random_all` seed 158 stops at time 0 on `rpf_dir_decide.sv` line 460 in directory slice 2, and so does every test run with `+verilator+seed+158` or `+verilator+seed+191`. No effect is seen at the ports, but the run ends before any check |
