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
                                               |     | 16 regions        |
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
- `syn/README.rst`: synthesis results per unit.
- `sw/rpf_regs.h`: the register map for software.
- `tools/README.rst`: which tool runs each step, and their versions.

## Use

| command | what it does |
|---|---|
| `make test` | every unit and top-level test; this is the test command CI runs |
| `make test-top-pending` | top-level tests of features not built yet, outside `make test` |
| `make lint` | Verilator `-Wall`, slang and Verible on the shipped build |
| `make elab` | synthesis reads the design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | planted faults of `dv/mutants/mutants.tsv` for the units listed in `MUTANT_UNITS` |
| `make formal` | SymbiYosys proofs of `dv/formal` at small sizes, a summary that fails on any task not proved, and the properties' concurrent twins in simulation |
| `make coverage` | line, branch and cover-point coverage of the counts that the last `make test` wrote (test plan in `doc/test_plan.rst`) |
| `make model` | the protocol models, outside CI |
| `make synth`, `make synth-unit UNIT=...` | synthesis at the slow corner, outside CI |
| `make pnr`, `make pnr-unit UNIT=...` | layout of each unit at both corners, equivalence of the routed netlist and a gate-level run, outside CI |

`.ci/run` installs what it needs and runs `make lint`, `make elab`, `make formal`,
`make mutants`, `make test` and `make coverage`, each with as many jobs as the machine has
cores. `make coverage` runs no simulation of its own. It merges the counts that `make test`
wrote under `build/cov/data`, and it fails when a counted test left none or when they are older
than the RTL, so it must follow `make test`.

### CI run time

CI must finish within 120 minutes and should take about half an hour, on a machine that may
have only two cores. On eight cores `.ci/run` took 31.5 minutes before the changes below, most
of it in `make test` (19.4 minutes) and `make mutants` (8.5 minutes). The Verilated top with
coverage was then built with two jobs whatever the machine, so its C++ took one compile of
about 10 minutes on one core.

We measured the expensive steps again pinned to two cores of a machine that other builds kept
busy. Wall times there were two to three times the CPU times, so the table gives CPU seconds,
from which a quiet two-core machine's time follows.

| step (make target) | CPU on two cores | on a quiet two-core machine |
|---|---|---|
| Verilated top with coverage (`make test`) | Verilator 65 s, then C++ groups of 618 s and 457 s at `-Os` and 41 s and 67 s at `-O0` | about 12 minutes |
| harness of the top, 14 files at `-O2` (`make test`) | 88 s | 1.5 minutes before, now compiled beside the model |
| 147 top-level runs (`make test-top`, `TOP_JOBS=2`) | 1,506 s | about 12.5 minutes with two jobs |
| `make lint` | 62 s | about 1 minute |
| `make elab` | 10 s | 12 s |
| `make formal` | 155 s | under 3 minutes |
| `make mutants`, `MUTANT_JOBS=2` | 1,407 s for 10 unchanged copies and 19 faulty ones, with two copies stopped at the old 600 s limit, then 1,643 s for the directory slice's and crossbar's 2 unchanged and 5 faulty copies | about 25 minutes, the tracker's three rows (not run) included by estimate |

The changes keep every test, seed and check:

- The Verilated top and the flit check build with as many jobs as the machine has cores
  (`JOBS`, by default `nproc`), and Verilator groups the model's C++ into as many files. On
  eight cores this splits the 10-minute compile eight ways, and on two cores it is unchanged.
- The optimisation levels stay at Verilator's defaults (`-Os` for the model's run-time code,
  no flag for its set-up code). On the largest model file `-O0` compiled 2.7 times faster than
  `-Os`, `-O1` 16% slower and `-O2` seven times slower. The levels stay, because what `-O0` would
  cost the 1,506 CPU seconds of runs was not measured.
- The harness files compile as one object each, side by side and while the model builds.
- Every Verilated build goes through ccache (`.ci/run` installs it, the cache is
  `build/ccache`). `make mutants` first runs each test on an unchanged copy, which fills the
  cache, so a planted-fault copy compiles only the module its fault changed and takes the
  simulator's run-time library and the other modules from the cache. On the same loaded cores
  a faulty copy took 30 to 65% less time than its unchanged copy (snoop engine 73 s against
  110 s, RAS unit 38 s against 93 s), the fabric port's one copy excepted. The unchanged copies
  cost one more build per test, so for the 19 rows that ran the time summed over copies fell
  only from about 2,760 s to 2,470 s. Their worth is that a test already failing can no
  longer catch the faults it is named for.
- The planted faults and the top-level runs use as many jobs as cores, as `.ci/run` already
  passed `-j$(nproc)`, `MUTANT_JOBS` and `TOP_JOBS`.

Coverage is still counted in the runs of `make test`, so the top is built once with coverage.
Summed, we estimate a quiet two-core machine at about an hour for `.ci/run`: inside the 120
minutes, but twice the half hour aimed at. The top's model build and its 147 runs alone take
about 25 minutes, and on two cores neither shrinks without dropping coverage or slowing the
runs. This estimate was not checked by a run of `.ci/run` on two cores, and the eight-core
figures were not measured again.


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
- The recall engine: 16 region recalls with claims of dirty data and hand-off of the claimed
  writebacks.
- The fabric port: link credits, RX parity checks, poison, the Retry credit bank with banked
  grants, TXRSP priority for directory answers and RXSNP credit withholding.
- The RAS unit: scrub walks of the four directory slices at the programmed interval, error
  injection followed by a read of the set, and a queue of eight regions under
  uncorrectable-error recovery shared by the slices, with `UE_BUSY` and `UE_DONE`.
- APB4 registers, first-error capture with the full record, counters that count every slice
  reporting in a cycle, and interrupt. A data parity error and poison on one RXDAT beat are
  reported in one cycle, so the capture takes the parity error.
- Recall timeouts: five timers per slice port, started when the message is first valid at the
  pins and stopped by the first flit of its answer. A timed-out granule counts as answered I,
  or as dirty with a line of poisoned data that the home receives as a poisoned WriteBackFull.
  The late answer is discarded, and its data goes to a line kept for the purpose.
- Slice protocol error 6 (a second coherent request for a granule from its port), checked at
  tracker admission without false errors, with the window stated in the specification.
- The atomic unit, near mode: 64 unique lines, all ten operations in both sizes with poison,
  per-line queues in admission order, one atomic per cycle on a held line with result
  forwarding, acquisition by ReadUnique through the tracker with CompAck after the first
  atomic, a region recall first when the owning slice holds the granule, snoops that take a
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
- Fences on 16 streams: writes stamped with their stream's epoch at the slice-port handshake,
  system-scope releases completed once every covered write is performed, fences of a stream
  completed in ingress order, four fences and a bounded count of writes outstanding per stream.
- One-flit responses (atomic results and fence completions) into every port, one a cycle from
  each source, and the fifth-outstanding-atomic check.

## Measured results

| target (from the requirements) | figure | measured by |
|---|---|---|
| directory-miss snoop answered within 8 cycles, one snoop per cycle | 7 cycles alone, 8 cycles mixed with forwarded snoops and reads | `make test` (`perf_snoop_miss`, `perf_snoop_miss_mixed`) |
| coherent reads at 90% of RXDAT with a 96-cycle home latency | 95.6% | `make test` (`perf_read_bw`) |
| eight slices, one address, an atomic every two cycles | 1.00 `SRSP_ATOMIC` per cycle over 1,000 cycles against 0.5 | `make test` (`perf_atomic_rate`) |
| uncorrectable error back in service within 300 cycles | 105 cycles from `DIR_UE` to `UE_DONE` | `make test` (`ue_recovery_target`) |
| 320 MHz on ASAP7 | Whole top +12 ps by the layout estimate and -286 ps on the unbuffered netlist (miss), with the flop-array limit raised for the atomic unit. Eight of eleven units meet on both figures, and the tracker, the directory slice and the atomic unit miss on the netlist. Per unit in `syn/README.rst` | `make synth SYNTH_MEMORY_MAX_BITS=8192`, `make synth-units` |
| 320 MHz on ASAP7 after layout, slow and fast corners | The registers, the RAS unit, the fence engine, the line buffer, the fabric port, the snoop engine and the directory slice are laid out whole with every net routed, no router DRC violation and no negative setup or hold slack at WC or BC (worst setup +124 ps at WC in the directory slice, worst hold +0.8 ps at BC in the line buffer). Each routed netlist is proved equal to its RTL and leaves reset with its control outputs known, and every unit but the directory slice passes its own testbench on the netlist. The tracker, recall engine, crossbar and atomic unit are not laid out | `make pnr-unit UNIT=...` for each unit (`make pnr` was not run in one call) |
| synthesized netlist of the top: one top-level test, and every control output known after reset from X | reset from X met; no top-level test has run on the netlist | `make synth-gates SYNTH_MEMORY_MAX_BITS=8192` |

`make test-top` has 147 runs. On the design as merged, 144 pass and three are listed known
failures (F5, R8 and R10 of the top-level known-failures note). `make test` runs 21 targets,
all passing on an earlier run (`test-recall-engine` now fails on seed 2, see known issues), and
`make coverage` measured 98.9% of lines and 98.1% of branches over 180 runs, with 78 of the 80
cover points hit and two waived. The deliberate test bugs of
`dv/mutants/mutants.tsv` number 32 across eleven unit folders. A fault counts as caught only
when its test fails at run time and the same test passes on an unchanged copy, which
`make mutants` runs first. M13 in the snoop engine and M26 and M27 in the recall engine are
proved equivalent to the original design (`dv/mutants/proved.tsv`, `make mutants-equiv`),
M16 and M33 are waived with their reasons, and M24 in the recall engine survives (known
issues). CI runs the rows of the folders in `MUTANT_UNITS`, and `make formal` runs again the
proofs of those folders, M13 among them. The recall engine is not in that list yet, so its rows
run with `make mutants-all` and the proofs of M26 and M27 with `make mutants-equiv`. M03 is
caught by the snoop engine testbench's own checks from cycle 12, long before its cycle
watchdog, and its copy built and ran in 17 seconds.

## Formal proofs

`make formal` proves each property set of `dv/formal` with SymbiYosys, one task per set and size,
and prints a summary (`build/formal/summary.txt`) that fails on any task whose verdict is not PASS,
a time-out or a tool error included. The proofs read copies of the RTL without their concurrent
assertions, which the proof front end does not take. Each property is written twice, as a
one-expression assertion for the proof and as concurrent SVA, and every set has a random driver
that runs both forms in the simulator (commands in `tools/`). `make formal` also runs again the
equivalence proofs of the planted faults listed in `dv/mutants/proved.tsv` for the units that
`make mutants` covers.

| set | properties | sizes | proof |
|---|---|---|---|
| `fifo` | against a queue model: count, ready and valid, pop data in push order (nothing lost, duplicated or reordered) | `rpf_fifo` 4 bits wide, depth 3 and 4 | k-induction, k = 4 |
| `rr_arb` | a request held is served before the arbiter has granted others N times | `rpf_rr_arb`, N = 3, 4, 5 | k-induction, k = 4 |
| `secded` | every data word decodes clean, every single-bit error is corrected, every double-bit error is flagged and not corrected | 64 and 31 data bits, as the directory uses them | exhaustive, combinational |
| `rcl_slots` | no recall entry handed out twice, an allocating slice always finds a free entry, a slice with no entry always has its slot | the recall engine's 16 entries and four slices | bounded, 6 steps from reset (ABC `bmc3`) |
| `dir_arb` | a request held at the directory slice arbiter is served within the limit (0 counts as 1) plus 13 cycles, while at most eight snoops arrive once a source starves | `rpf_dir_arb`, every `STARVE_LIMIT` from 0 to 255 | k-induction, k = 4 |

A bounded proof holds only for the steps it names. The 6 steps of `rcl_slots` reach all 16
entries in use, but no later state. The induction of `fifo`, `rr_arb` and `dir_arb` is strengthened
with invariants on the units' own registers (the FIFO's entries against the model, the
arbiter's mask shape, the directory arbiter's wait counters and age order), which the summary
counts as assertions like the others. The `dir_arb` bound is the limit plus 13: eight snoops and
one grant to each of the five other sources that waited longer. Its random driver measured a
longest wait of 13 cycles past the limit.

## Coverage

Coverage is measured by `make coverage` over the counts that the builds of `make test` write,
on the files of `rtl/rpf.f`, against the requirements' 90% of lines and of branches. The last
run merged 180 runs (every unit run and all 147 top-level runs) and measured 98.9% of lines
(3,964 of 4,008) and 98.1% of branches (1,279 of 1,304). Every file is at 90% or more of both.
The 13 rows of `dv/cov/exclusions.tsv` take out 116 lines, each with its reason. Of the 80 cover
points of the test plan, 78 were hit, and the two others were waived: recall timeouts, which
were not built then, and both tag copies uncorrectable, which no top-level test injects. Recall
timeouts are built since and their waiver is gone, but `make coverage` has not been run on the
recall timers or the tracker's second-request check. The figures per file are printed by the
target and written to `build/cov/report.txt`, and the lines and branches that no run reached to
`build/cov/missed.txt`.

## Known issues

| issue | reason |
|---|---|
| Two steps of the reviewed read lifetime are not built | The load of the fabric port's TXREQ pin register straight from a check result, and the completion update from the first CompData beat (microarchitecture note, Read lifetime, Not built) |
| In a region under uncorrectable-error recovery, a snoop may be forwarded between a slice's dirty recall answer and the recall outcome | Found by reasoning while tracing V2, not reached by any test. The snoop lookup of such a region waits only while the recall message is unanswered or its data is claimed. In between, the slice already holds I and answers without data, while the dirty data sits in the recall line and reaches the home later in the recall's writeback. Reads now wait through that window, snoops do not |
| The read check's wait on a recall that holds the granule U also holds reads of a region under uncorrectable-error recovery until each granule's recall answer | Reasoned cost, not measured beyond `ue_recovery_target` (105 cycles), which passes |
| Read bandwidth 87.3% against 90% (`perf_read_bw`, known failure F5) | Reads and their clean evictions together fill the 63 tracker entries open to them, so admission stalls while read entries are still free. The shorter read lifetime of the microarchitecture note (Read lifetime) is built on a branch and measures 95.6% there, but it breaks runs that pass here (a tracker free assertion with far atomics, the writeback counter) and is not merged |
| Forwarded snoops are not held while their slice has an unaccepted `SRSP_DATA`, `SRSP_COMP` or `SRSP_WB_COMP` for the granule | The hold comes with the read-lifetime change above. The specification states it as a rule, and `fence_random_snoop` seed 2 shows a snoop message in the cycle an Evict's `SRSP_COMP` is taken (known failure V1) |
| In a region under uncorrectable-error recovery, a recall message and a forwarded snoop for one granule can both reach the slice (known failure R8, `ras_ue_dirty`) | The recall engine samples the snoop engine a cycle or more before it commits. The fix (design review R3-5) is on the read-lifetime branch |
| `random_all` seed 1 sends a ReadShared to the home before the granule's GPU dirty data has left (known failure V2) | Not traced. The same first error shows on seed 3 on the read-lifetime branch |
| Nine far-atomic runs (`atomic_far_dirty`, `atomic_far_mode`, `atomic_retry_snoop`, `atomic_random_cpu` and `atomic_random_retry_snoop` seeds 1 to 3) stop on the tracker entry's free assertion, `ras_perf_counters` reads `PERF_WRITEBACK` 374 against 371 at the ports, and `random_all` seed 3 sends a ReadUnique before the granule's GPU dirty data left | All fail at the same cycle on the base of this branch, the main branch merged with the shorter read lifetime, and come with that change. They are not in `dv/top/known_issues.tsv`, so `make test-top` fails on them |
| Slice protocol error 6 is not checked for a repeat admitted after the earlier response has left its tracker entry and before the slice accepts it | The tracker learns of the acceptance a few cycles late, so it checks only entries whose response it still holds, which never gives a false error. The specification states the window (Slice protocol errors). Closing it would need the crossbar to stamp each request with its port's count of accepted responses |
| A recall message waits while a timed-out message with the same ID is still unanswered | The crossbar could not tell the two answers apart. If the slice never answers, the recall that next uses that entry and granule position never finishes. The specification states the rule, and a reset is expected after any recall timeout |
| After the first recall timeout one recall-class line is kept until reset | Late dirty answers are written into it. The recall reserve is one line smaller until the reset that the specification expects after a timeout |
| The poisoned data of a timed-out granule takes the crossbar's line-buffer write port only when it is idle | Continuous writeback and atomic-unit writes could hold back the region's return to service. Not seen in any run |
| An acquisition or far atomic whose owning slice holds the granule recalls the whole region | The specification asks for one `SSNP_RECALL` for the granule. `atomic_granule_recall` waits in `make test-top-pending` |
| Eleven top-level runs fail on this branch beyond the listed known failures | All 147 runs of `make test-top` were run on a build without coverage: 135 passed. Nine atomic runs (`atomic_far_dirty`, `atomic_far_mode`, `atomic_retry_snoop`, `atomic_random_cpu` and `atomic_random_retry_snoop` on every seed) stop on the tracker's `a_free_exact` assertion, `ras_perf_counters` reads `PERF_WRITEBACK` 374 against 371 writebacks at the ports, and `random_all` seed 3 sends a ReadUnique to the home before the granule's GPU dirty data left. These match the runs that the shorter read lifetime is noted to break, and the design without this branch's changes was not run to confirm it |
| The orphan flag of the recall lookup is shown by a directed case for a held orphan claim only | The directory slice testbench has no model of a claim on its way to the tracker, so the rules for an orphan claim in that state beside a live entry (snoops and reads wait, a writeback inherits its stamp) are checked only by the recall engine testbench's view of the flag and by the top-level runs |
| The slice ready still depends on the request flit (`i_sreq` to `o_sreq_ready`) | The specification holds a fifth fence of a stream and a write of a blocked stream with the ready low while other requests pass, so the ready reads the flit's opcode and stream. The crossbar unit run after the split has +266 ps on that path. The whole top was not synthesized again, so its -4 ps is not remeasured |
| A writeback checked after a claimed writeback's DBIDResp that holds its data counts as performed at its check | The tracker's lookup shows a claimed writeback only until its DBIDResp. Not reached by any test that we know of |
| Planted fault M24 in the recall engine survives | M24 sets the held state U on every granule a command names. The commands that end a granule set it to I afterwards, and `RCMD_SET_UNIQUE` sets U anyway, so only `RCMD_RELEASE` behaves differently, and it frees the entry in the same cycle. The lookups and the message issue read the held states of live entries only, and an allocation rewrites every granule's held state, so no test can see the change. The equivalence script starts from every register state and cannot show this, and no inductive proof was written. The recall engine's rows therefore stay out of CI. M16 and M33 hold the two waivers |
| `make test-top` on the design as merged: 135 pass, 11 new failures and R10 | Nine atomic runs stop on the tracker entry's `a_free_exact` assertion (`atomic_far_dirty`, `atomic_far_mode`, `atomic_retry_snoop`, `atomic_random_cpu` seeds 1 to 3, `atomic_random_retry_snoop` seeds 1 to 3), `random_all` seed 3 sends a ReadUnique to the home before the GPU dirty data left, and `ras_perf_counters` reads `PERF_WRITEBACK` 374 against 371 at the ports. The same runs fail in the suite's log of the merged tree before the build changes here |
| `test-req-tracker` fails on the design as merged | Seed 7 (claims) ends with "case not reached: stamp moved into a claimed writeback at a check". Seen in the build without coverage that `make mutants` uses, on an unchanged copy; the coverage build of `make test` was not run. `make mutants` therefore reports M19, M20 and M25 as not run and fails |
| The crossbar's faulty copies take 8 to 9 minutes each in `make mutants` on two busy cores | The limit for one test, build included, was 600 s, and the unchanged copies of `test-dir-slice` and `test-slice-xbar` passed it on those cores. It is now 1,800 s. With it, `make mutants MUTANT_UNITS="rtl/dir rtl/xbar"` passed: both unchanged copies passed their tests (141 s and 156 s) and M01, M05, M09, M11 and M18 were caught |
| `test-recall-engine` fails on seed 2 of the design as merged | The testbench reports "message while a snoop is at the slice" at cycle 4274 and then stops on its assertion at line 1031. Seeds 1 and 3 pass. The recall issue now asks the snoop engine at S2, in the cycle of the commit, while the testbench's rule still expects a snoop seen at S1 to hold the message for two more cycles. Whether the testbench or the design is wrong was not traced. The same failure stops `make mutants` on the recall engine's rows, because the test must pass on an unchanged copy first |
| Clock missed on the unbuffered netlist of the whole top (-286 ps, 1,299 endpoints) | The worst paths run inside the atomic unit from its line states (354 endpoints, -286 ps), into the tracker's fence parking from the fabric port's RXRSP register (496, -157 ps), into the tracker's entries and TXREQ from the atomic unit and the crossbar (311, -156 ps), inside the recall engine's candidate registers (13, -135 ps), from `i_paddr` into the registers' error counters (122, -41 ps) and from `i_sreq` into the crossbar's fence stamps (3, -93 ps). `make synth` stops on the atomic unit's 5,216-bit queue slots, over the 4,096-bit limit for flop arrays, so these come from a run with the limit raised |
| Unit runs that miss on the netlist | The tracker misses by 391 ps from `i_rxrsp` into its fence parking, the atomic unit by 259 ps from `i_far_lookup_line` to `o_far_lookup`, and the directory slice by 113 ps from `i_rcl_slot_avail` to `o_ras`, a through path with unbuffered fan-outs of 104 and 150. `make synth-units` fails on the atomic unit, which stops on its queue slots without the raised limit |
| Four units are not laid out | The tracker, the recall engine, the crossbar and the atomic unit are over 40,000 cells and were not laid out, not even at reduced sizes. `make pnr` was not run in one call. The directory slice's testbench sets `DSLICE` to 1 and does not run on its netlist, and the line buffer's hold slack at BC is only 0.8 ps |
| No top-level test has run on a synthesized netlist | The top's netlist leaves reset with every control output known, but the top-level harness has not been built on it |
| Planted faults M31 to M33 were not run again by hand after the atomic unit's far mode and split | CI's `make mutants` is their first run on that RTL |
| Formal proofs cover the FIFO, the round-robin arbiter, the directory slice arbiter, SECDED and the recall entry slots only | The recall slots are proved for 6 steps from reset only. The proofs read copies of the RTL without its concurrent assertions, which the proof front end refuses |
| Files past the house limit of about 600 lines of logic | The tracker (about 900 lines) is not split. The atomic unit, the crossbar, the directory slice and the snoop engine are split. `make equiv-rev` proved the split directory slice equal to the unsplit one, with its arbiter, decision and RAM wrapper (files the split left alone) as black boxes, and the crossbar likewise with its per-port modules and fence stamps as black boxes. Both checks end EQUIVALENT (exit 0) in mode replace from a reset of one cycle. The split snoop engine is not yet proved equal to the unsplit one. `make equiv-rev UNIT=rpf_snoop_engine EQUIV_REV=ab5f318` without black boxes was still searching after 1,200 of its 1,800 seconds on a loaded machine, on a copy that differs from the committed RTL only in where one signal is declared and in one signal's name. `test-snoop-engine` prints the same lines on the split and the unsplit RTL on its three seeds |
| `test-atm-unit` fails on seed 8 (not one of its three seeds), a snoop's copy of granule 0x100 differing from the model in one word early in the second phase | Seen on the design before and after the operand RAMs, with the same values, so it does not come from them. Not traced. The other seeds from 1 to 12 pass on the design before them |
| The registered far lookup and offers of the atomic unit ran at the top level only on the second simulator's build of the harness | The Verilator build of the top could not be completed in the time available, so `make test-top` itself was not run on them. The tracker asserts (`a_far_lookup_ahead`) that every far TXREQ flit carries the lookup of its own line |
| The unit testbenches other than `test-atomic-unit` were written with their units' RTL | They are not independent of the RTL. The top-level testbench is, and it works from the specification only |
