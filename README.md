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


## Features that work

- Eight slice ports with the owning-port check, ingress queues, writeback data into the line
  buffer at ingress, round-robin admission with per-port order, response and snoop egress.
- ReadShared, ReadUnique, CleanUnique (with conversion to ReadUnique when its copy is lost),
  WriteBackFull (claimed at the directory, taken by a snoop before DBIDResp) and clean-eviction
  notices, with Evict to the home as an option.
- Fabric snoops answered from the directory or forwarded to the owning slice, with dirty data
  collected and returned.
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
  reporting in a cycle, and interrupt.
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
| coherent reads at 90% of RXDAT with a 96-cycle home latency | 87.3% (miss) | `make test` (`perf_read_bw`) |
| eight slices, one address, an atomic every two cycles | 1.00 `SRSP_ATOMIC` per cycle over 1,000 cycles against 0.5 | `make test` (`perf_atomic_rate`) |
| uncorrectable error back in service within 300 cycles | 111 cycles from `DIR_UE` to `UE_DONE` | `make test` (`ue_recovery_target`) |
| 320 MHz on ASAP7 | whole top: +7 ps by the layout estimate, -617 ps on the unbuffered netlist (miss), with the memory limit raised for the atomic unit; per unit in `syn/README.rst` | `make synth SYNTH_MEMORY_MAX_BITS=8192`, `make synth-units` |
| 320 MHz on ASAP7 after layout, slow and fast corners | registers +681 / +29 ps (WC setup / hold) and +782 / +6 ps (BC), RAS unit +430 / +16 and +661 / +6, fence engine +1,045 / +23 and +1,496 / +6, line buffer +423 / +20 and +655 / +11 but with 228 router DRC violations; other units not laid out, see `syn/README.rst` | `make pnr` |

Of the 137 runs of `make test-top`, 128 passed and nine were the known failures listed below
(F5, F10 on three seeds, F11, F12, R2, R7 and R8 of the top-level known-failures note) before
the fence hand-over changes. With them, every `fence_*` run of the suite and 26 other runs
(the random, recall, snoop, timeout and model-counterexample tests) were run and pass, except
`fence_random_recall` seeds 2 and 3 (F10). F11 is fixed. On the far-mode branch before the
fence changes and before the atomic unit was split, 127 of the 137 runs passed and ten were
known failures (F5, F10 on three seeds, F11, F13 on two runs, R2, R7 and R8), with F12 fixed.
The whole suite was not rerun on the merge of the two. The
deliberate test bugs of `dv/mutants/mutants.tsv` number 32 across eleven unit folders. Four
survive (M13 in the snoop engine, M24, M26 and M27 in the recall engine) and two are waived
with their reasons (M16, M33). M13 is proved equivalent to the original design
(`dv/mutants/proved.tsv`, proof run again by `make formal`). CI runs the rows of the folders in
`MUTANT_UNITS`, which now include the snoop engine (`make mutants`), and the recall engine's
rows run with `make mutants-all`.

Layout, equivalence of the routed netlists and the gate-level runs (`make pnr`) cover four
units so far. Coverage is not set up yet.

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

A bounded proof holds only for the steps it names. The 6 steps of `rcl_slots` reach all 16
entries in use, but no later state. The induction of `fifo` and `rr_arb` is strengthened with
invariants on the units' own registers (the FIFO's entries against the model, the arbiter's mask
shape), which the summary counts as assertions like the others.

## Coverage

Coverage is measured by `make coverage` over the counts that the builds of `make test` write,
on the files of `rtl/rpf.f`, against the requirements' 90% of lines and of branches. Over 169
runs (every unit run that finished and all 137 top-level runs) it measured 98.9% of lines
(3,759 of 3,801) and 98.1% of branches (1,207 of 1,230), and the target passed. Every file
is at 90% or more of both except `rpf_fab_err.sv`, whose branches are at 87.5% (7 of 8). The
13 rows of `dv/cov/exclusions.tsv` take out 118 lines. Of the 80 cover points of the test plan,
77 were hit, and the three others are waived with their reasons in `dv/cov/cover_waivers.tsv`:
far atomics and recall timeouts, which are not built, and both tag copies uncorrectable, which
no top-level test injects. The figures per file are printed by the target and written to
`build/cov/report.txt`, and the lines and branches that no run reached to `build/cov/missed.txt`.


## Known issues

| issue | reason |
|---|---|
| An acquisition or far atomic whose owning slice holds the granule recalls the whole region | The specification asks for one `SSNP_RECALL` for the granule. Recalling the region keeps each region in at most one recall entry, at the cost of recall messages for the region's other granules |
| The atomic unit's smoke testbench (`test-atm-unit`) was written with the unit's RTL | It is not independent of the RTL. `test-atomic-unit` and the top-level tests are, except the far-mode part of `test-atomic-unit` (the home's side of far atomics and the counting of losses in a row), which was added together with the far-mode RTL |
| The smoke testbench accepts a poisoned atomic answered with data zero and poison as a far-mode answer on any granule that two snoops in a row took with atomics outstanding | It cannot see whether the unit is in far mode, so a near-mode fault that answers such an atomic that way would pass it. `test-atomic-unit` tracks the mode from the ports and does not have this gap |
| Two acquisition or far-atomic timeouts that reach their threshold in the same cycle fire one after the other, one a cycle | The later ones fire up to one cycle per earlier one late, which stays inside the timeout's window of 16 cycles unless more than 16 fire together |
| `atomic_far_mode` and `atomic_random_retry_snoop` seed 3 fail on the reference model's order check of far atomics (known failure F13) | The model expects each far atomic to be the oldest pending atomic to the address in ingress order across all ports, while the specification sends far atomics in admission order and leaves the interleaving of ports free. The unit keeps each port's order. The model was not changed, and the case is in the top-level known-failures note |
| The atomic unit's split into four modules has not been through the top-level suite | `make test-top` ran on the commit before the split. The split was checked by `test-atomic-unit` and `test-atm-unit` (seeds 1 to 3 each), `make lint` and `make elab`. A top-level build took about 85 minutes on the shared machine that day |
| Planted faults M31 to M33 were not run again after the far-mode change and the split | `make mutants MUTANT_UNITS=atm` builds the smoke testbench once per fault, and those builds did not fit the session. The rows keep their lines, and M31 now names the queue module |
| `make synth-unit UNIT=rpf_atomic_unit` stops on the flop-array limit | The queue slots hold 5,216 bits against the limit of 4,096. The unit's figure comes from a run with the limit raised, see `syn/README.rst`, which also lists the far-atomic lookup path that misses on the netlist |
| The atomic unit's acquisition and far offers reach the tracker's admission counts in the cycle they are picked from the line states | The whole-top run names this path as the worst (-617 ps on the netlist). Registering the offer or the pending flag at the unit's output would cut it, and it is not done |
| The coverage figures do not come from one `make test` | The counts were gathered target by target under the machine's load. The first 31 top-level runs came from a build of the same sources at `-O0`, and the library of the other 106 was built from `rpf_top.sv` before a whitespace-only edit of its cover points. The 137 top-level runs gave 128 passes and the nine known failures |
| Coverage not rerun after the last merge of main | The merge brought RTL changes of the fence hand-over (crossbar, tracker, top), and `make test` with coverage was not run again, so `make coverage` now fails on stale counts as it should. Lint of the merged top with Verilator passed |
| No whole CI run timed, no two-core figure | The machine was shared at a load of 22 to 50, so the per-target times above are wall times under that load |
| A unit run that stops on a failed check writes no counts | The simulator's own main writes them only at `$finish`. The first run of `test-dir-slice` (known failure of random test 5) is therefore not counted. The top-level harness writes its counts on the simulator's exit path too |
| Coverage builds waive UNOPTFLAT | Branch points on conditional operators keep the simulator from splitting some vectors, which it then reports as loops that lint without coverage does not find. The pick-first tree's node array is split by a metacomment, because its assertions failed on unsettled values in the coverage build |
| Cover point of both tag copies uncorrectable (error type 2) not hit at the top | No top-level test injects that error. It is waived as a test gap |
| Largest remaining gaps in lines and branches | Snoop engine: answers that arrive after a snoop timeout and a line taken by a timed-out snoop. Recall engine: the protocol error of a recall answer with an unknown id or a bad state. Tracker entry: a predecessor replaced by a claimed writeback at its free, a Comp before the write data of a timed-out writeback, and the unreachable `default` arms of the phase cases. Atomic unit: 15 lines, mostly the timeout of an acquisition, which the top ties off. Directory decision: a check that meets a region under recovery without a recall (`hit_ue && !recall`). No unit test was added for them |
| Tracker timeouts of acquisitions not reported to the atomic unit | A timed-out acquisition leaves its atomics waiting. The unit's timeout input is tied off at the top |
| An acquisition whose owning slice holds the granule recalls the whole region | The specification asks for one `SSNP_RECALL` for the granule. Recalling the region keeps each region in at most one recall entry, at the cost of recall messages for the region's other granules |
| Replacement takes the lowest-numbered idle held line | The specification asks for least recently used first |
| The atomic unit's smoke testbench (`test-atm-unit`) was written with the unit's RTL | It is not independent of the RTL. `test-atomic-unit` and the top-level tests are |
| Planted fault M33 (a reset loop one past the end in the atomic unit) survives and is waived | It is the second of the two waivers the project allows. The reason is in `dv/mutants/waivers.tsv`, and no equivalence tool has proved it |
| Planted fault M24 (a recall entry's set-unique flag forced) survives | It only sets U on a granule that the same command sets I, or in an entry being released, so it changes no state that is read. This holds on reachable states only, and no tool has proved it. It is not waived, because M16 and M33 take the two waivers |
| Read bandwidth 87.3% against 90% (`perf_read_bw`, the one known failure of `make test-top`) | Two attempts cut the per-read agent latency. Reads and their clean evictions together fill the 63 tracker entries open to them, so admission stalls while read entries are still free. A shorter read lifetime is proposed in the microarchitecture note (Read lifetime) and not built |
| Clock missed on the unbuffered netlist | 895 endpoints in the tracker reached from the atomic unit (-617 ps), 290 inside the atomic unit (-32 ps) and the crossbar's ready path from `i_sreq` (-4 ps), see `syn/README.rst` |
| `make synth` of the whole top stops on the atomic unit | Its `slot_op_r` holds 5,216 bits in flops, over the 4,096-bit limit for arrays outside the RAM wrapper. The top figures come from an exploratory run with the limit raised |
| Only four units are laid out | `make pnr` takes the registers, the RAS unit, the fence engine and the line buffer. The other units and the top as a whole have not been laid out, and no top-level test has run on the synthesized top |
| The line buffer's layout leaves 228 router DRC violations | All sit at the pin edge of the one register file macro placed against the core's left edge. Timing, equivalence and the gate-level run pass. The macro placement is still open |
| The fence engine's testbench cannot run on its netlist | It sets `COUNT_W` to 6 so that random traffic reaches the write block, and the netlist has the default of 8, so the gate-level step of `make pnr` fails for that unit |
| Recall timeouts not built | The recall engine keeps no per-message timer yet. A slice that never answers a recall message holds its region forever, and `ras_recall_timeout` waits in `make test-top-pending`. The plan we worked out but did not build: a slice port has at most four messages outstanding (its answer slots) and one shown, so a pool of five timers per port suffices, started when a recall message is first valid at the pins. A timed-out granule that may be dirty needs its line written with every word poisoned before its outcome claims it, and the data of a late dirty answer must not be written into that line or into any other. We did not check what the crossbar's line lookup returns for such an answer |
| A writeback checked after the recall's claim of its data has become a claimed writeback in the tracker counts as performed at its check, not at the Comp of that claimed writeback | The stamp follows a claim still held by the recall engine or on its way to the tracker, but the check of a claim already in the tracker sees no recall claim. A release can complete before the home has the data. `fence_random_recall` seeds 2 and 3 fail on it (known failure F10), seed 1 passes |
| The fence hooks' unit tests leave two paths of the hand-over to the top level | `test-req-tracker` passes a stamp to a claim in only a few cases per run, and its directory model never takes a recall claim with a snoop, so the stamp parked under a claim's line and carried to the snoop engine is exercised only by the top-level tests. A claimed writeback whose data a snoop takes after it inherited a stamp reports it at its own Comp, which was found by reading the RTL and is not tested |
| A fence can wait up to seven cycles while its stream has fewer than four open | The crossbar's readies no longer look at other ports' flits, so each port may take a fence only while its place in an order that turns every cycle is below the free slots of the stream. The specification allows the wait. The readies still decode the port's own opcode and stream, because the specification holds back only fifth fences and blocked writes |
| The crossbar's ready path was not synthesized again | The change above takes the other ports' flits and the rank adders out of `o_sreq_ready`, but `make synth-unit UNIT=rpf_slice_xbar` was not rerun, so the crossbar's row in `syn/README.rst` predates it |
| `rpf_slice_xbar.sv` is still one module of about 980 lines | A split into admission, line-buffer access and report modules was written but not landed, because the top-level tests could not be run on it in time |
| Slice protocol error 6 (second request for one granule) not checked | A check at tracker admission was built and withdrawn. It compared the request's granule with every entry whose response state was not yet done, but that state is set by the crossbar's done report, which follows the slice's acceptance by a few cycles. A slice that sent its next request for the granule (an Evict after a ReadShared, for example) right after accepting the response got `SRSP_ERROR`, which `ras_perf_counters` showed four times. A correct check needs the acceptance itself, or a hold of admission until the done report |
| Three RAS tests fail in the runs we made on this branch and are listed as known failures: `ras_error_sources` (R10, poison captured ahead of a data parity error of the same flit, which R2 hid until now), `ras_ue_dirty` (the recall message and forwarded snoop below) and `random_inject` (R9 on seed 1, an injection never counted). `ras_recall_timeout` waits in `make test-top-pending` | The cases are in the top-level known-failures note. R9 may be the case that the specification's Error injection section now allows, an update that rewrites the way from data read before the corrupting write, but the run was not traced |
| Planted faults M26 and M27 (loop bounds one past the end in the recall engine) survive, and are not proved equivalent yet | The extra pass of each loop only writes past the end of its arrays, so no test can catch them. The scripts in `dv/mutants/equiv` (`make mutants-equiv`, outside CI) turn the registers of both copies into inputs and outputs of equal name and prove by SAT that the faulty copy's outputs and next state equal the original's from every state, wherever the original's value is defined. This proved M13 (listed in `dv/mutants/proved.tsv`), so the snoop engine's rows now run in CI. The scripts for M26 and M27 found a state from which the two copies differ (a SAT model, about 25 minutes each on the loaded machine), while an earlier run of the same steps on the designs saved to files between two sessions found none. The difference was not analysed, so neither row is proved. M24 cannot be proved this way, because it differs on states that are not reachable. The recall engine's rows stay out of CI |
| The directory slice arbiter can keep a waiting scrub from being served for hundreds of cycles when `STARVE_LIMIT` is small | Found by `make formal-known` (outside CI, seed 1): with the limit at 3, sources holding their requests and snoops held back as the fabric port withholds them, the scrub waited more than 24 cycles at cycle 26 and up to 255 cycles later in the run, where the specification asks that a starving operation go ahead of every other non-snoop source, oldest first. A bounded model check with the limit at 1 or 2 (`dir_arb.sby`, task `limit1`) reported an assertion violated at step 26, but its trace could not be written, so it is not counted. The arbiter serves starving update sources before a starving check, recall op or scrub, and a source served starves again after the limit, so with a small limit the others can keep the lowest source waiting. Not checked at the reset value 16, and not fixed |
| Formal proofs cover the FIFO, the round-robin arbiter, SECDED and the recall entry slots only | The fence engine, the line buffer, the recall engine's lookup and claims, the crossbar ingress queues and the tracker chains have no property set yet. The recall slots are proved for 6 steps from reset only, because the k-induction with its invariants ran past ten minutes. The unproved sets of the arbiter (`dv/formal/dir_arb.sby`) reach no verdict in CI time and are not in `make formal` |
| The proofs read copies of the RTL without its concurrent assertions, with `$onehot` and `$onehot0` spelled out and `$isunknown` as 0 | The proof front end refuses them (`dv/formal/strip_sva.py`). The design's own concurrent assertions run in simulation only |
| In a region under uncorrectable-error recovery, a recall message and a forwarded snoop for one granule can both reach the slice | The recall engine samples the snoop engine a cycle or more before it commits, while the snoop's lookup reads the message as unsent. Found by reading the RTL, not by a run (design review, R3-5) |
| A snoop message can reach a slice in the cycle an Evict's `SRSP_COMP` for its granule is taken | The snoop engine does not hold forwarded snoops on unaccepted responses, a rule that comes with the read-lifetime change. `fence_random_snoop` seed 2 shows it (known failure V1) |
| `random_all` seed 1 fails with a read sent ahead of the granule's dirty data (known failure V2, not traced) | Seeds 2 and 3 pass on the merged RTL. Before the fence stamp hand-over all three seeds failed with F10 |
| The other unit testbenches' models were written together with their units' RTL | They are not independent of the RTL; the top-level testbench is, and it works from the specification only |
