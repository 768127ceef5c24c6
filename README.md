# Raasay-PF

Raasay-PF is a region-granularity probe filter and system-coherence agent between the eight L2
slices of a GPU and the coherent fabric of a CPU-GPU SoC. It keeps an inclusive, SECDED-protected
directory of 4,096 regions of 2 KB, answers fabric snoops from it when no slice can hold the
granule, forwards them to the one slice that can, and carries the slices' coherent misses,
upgrades, writebacks and clean evictions to the home. It runs system-scope atomics in unique
lines of its own, completes release fences once the home has acknowledged the writes they cover,
and recovers from uncorrectable directory errors by recalling the region. One clock (320 MHz
target on ASAP7) and one synchronous active-low reset drive the block. This is release 1.1,
which adds IEEE 754 binary32 and binary64 atomic add, minimum and maximum to release 1.0.
Release 1.0 is commit 90e303f, whose RTL is that of 2554879, and release 1.1 is commit 485ce67.
The tree holds release 1.1 with the faults found in it since mended (known failures S10 to S14
of the top-level testbench). No release tag is carried in the repository.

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
- `doc/verification.rst`: CI run times, planted faults, formal proofs and coverage.
- `syn/README.rst`: synthesis and layout results per unit.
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
`make test`, `make coverage` and `make mutants`, with job counts set from the cores and the free
memory (verification notes, CI run time). On 4d1f58f, pinned to two cores, it passed in
2,603 s, and on 61b97b5 on eight cores in 1,022 s. `make coverage` runs no simulation of its own. It merges the counts that `make test`
wrote under `build/cov/data`, and it fails when a counted test left none or when they are older
than the RTL, so it must follow `make test`. `make mutants` takes the unchanged design's passes
from that `make test` when they are newer than the tree.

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
  issued until its outcome is applied, so a snoop meeting a dirty answer takes its data. A
  recall message waits from a snoop's lookup of its granule until the snoop's outcome is
  applied, and is dropped when the slice is left with I. A snoop that meets a recall before its
  message is issued is forwarded to the slice, also when an upgrade at the home holds the
  message.
- At each directory slice a snoop lookup that retries gives every other P0 slot to a waiting
  operation, so recall outcomes progress while many snoops wait.
- The fabric port: link credits, RX parity checks, poison, the Retry credit bank with banked
  grants, TXRSP priority for directory answers and RXSNP credit withholding.
- The RAS unit: scrub walks of the four directory slices at the programmed interval, error
  injection into the state codeword, either tag copy or both, followed by a read of the set, and a queue of eight regions under
  uncorrectable-error recovery shared by the slices, with `UE_BUSY` and `UE_DONE`.
- APB4 registers, first-error capture with the full record, counters that count every slice
  reporting in a cycle, and interrupt. A data parity error and poison on one RXDAT beat are
  reported in one cycle, so the capture takes the parity error. Error events of the slice ports
  leave the crossbar oldest first, then by type and port, so the capture takes the one the
  specification names.
- Unexpected flits from the home: an RXSNP flit with the reserved opcode is logged and answered
  as SnpCleanInvalid, a PCrdGrant or RetryAck of credit type 3 and RXRSP or RXDAT flits with
  reserved opcodes are dropped with their credit returned and logged, poison on RXRSP is counted
  and logged, and a header parity error names its channel in the syndrome.
- Recall timeouts: five timers per slice port, started when the message is first valid at the
  pins and stopped by the first flit of its answer. A timed-out granule counts as answered I,
  or as dirty with a line of poisoned data that the home receives as a poisoned WriteBackFull.
  The late answer is discarded, and its data goes to a line kept for the purpose.
- Slice protocol error 6 (a second coherent request for a granule from its port), checked at
  tracker admission against every earlier response of the port that its slice has not yet
  accepted, without false errors.
- Slice protocol error 10, a dirty answer to a snoop or recall message for which no line was
  reserved, reported by the snoop engine or the recall engine. The answer is taken as clean and
  its beats are dropped at the port. A line is reserved wherever the slice may hold the granule
  dirty, a granule held by a single-granule recall beside other present granules included.
- The atomic unit, near mode: 64 unique lines, all thirteen operations in both sizes with
  poison, per-line queues in admission order, one atomic per cycle on a held line with result
  forwarding (a float add on one word every second cycle), acquisition by ReadUnique through the tracker with CompAck after the first
  atomic, a recall of that granule alone first when the owning slice holds it, snoops that take a
  held line with its data, slice requests that wait behind the line's writeback, and
  writeback of the least recently used idle line when all 64 are in use. Results reach the
  slices as one-flit `SRSP_ATOMIC` responses through the crossbar.
- Far mode: a granule whose line two snoops in a row take with atomics queued sends its
  atomics to the home one at a time as far atomics through the tracker, with the slice's copy
  recalled and its dirty data written back first, reissue after Retry, poisoned operands
  answered without a send, and `PERF_ATOMIC_FAR`. The granule returns to near mode once its
  queue is empty.
- Floating-point atomics: add, minimumNumber and maximumNumber in binary32 and binary64
  (`AOP_FADD`, `AOP_FMIN`, `AOP_FMAX`), near and far, with round to nearest even, subnormals
  kept, canonical quiet NaNs and no flags. A two-stage dual-path adder (`rpf_atm_fpadd`) and a
  one-stage compare in the ALU. Every operation writes the line RAM in the same stage, the
  operation after a float add on the same word waits one cycle, and fills and copies keep
  priority over issue. `HWCFG.FP_ATOMICS` is set and `VERSION` reads 1.1.
- Tracker timeouts of atomic acquisitions and far atomics, reported to the atomic unit, which
  answers the atomics concerned with data zero and poison.
- Both tag copies of a way uncorrectable: a fatal error with interrupt, and the set is
  quarantined until reset (no allocation, every snoop forwarded, misses checked as held U).
- A writeback's check waits while a claimed writeback of its granule is between DBIDResp and
  Comp, so the write counts as performed only once the home has acknowledged the data, and while
  a snoop's data answer for its granule has not yet left on TXDAT, so a write whose data the
  snoop took counts as performed only once that data is on the link. The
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
| coherent reads at 90% of RXDAT with a 96-cycle home latency | 94.3% | `make test` (`perf_read_bw`) |
| eight slices, one address, an atomic every two cycles | 1.000 `SRSP_ATOMIC` per cycle for 64-bit integer add, 0.500 for binary32 and for binary64 float add, 1.000 for binary64 float minimum and binary32 float maximum, against 0.5 | `make test` (`perf_atomic_rate`, `perf_atomic_rate_fadd32`, `perf_atomic_rate_fadd64`, `perf_atomic_rate_fmin`, `perf_atomic_rate_fmax`) |
| uncorrectable error back in service within 300 cycles | 109 cycles from `DIR_UE` to `UE_DONE` | `make test` (`ue_recovery_target`) |
| 320 MHz on ASAP7, whole top | +9 ps by the layout estimate and -397 ps on the unbuffered netlist (miss, 68 endpoints, total negative slack -21,943 ps), on 22dee4a. The worst endpoints are the atomic unit's write register `s3_word` (64 endpoints), fed from the float adder's far-path register, then one of the adder's stage registers and three of the tracker's TXREQ payload registers. Per unit in `syn/README.rst` | `make synth`, `make synth-unit UNIT=...` |
| 320 MHz on ASAP7 after layout, slow and fast corners, every net routed, no DRC violation, each routed netlist equal to its RTL | Every unit is laid out whole, the recall engine on its RTL of 22dee4a and the other ten on 54711cf, whose RTL of those units is unchanged. Every net is routed, with no router DRC violation, no pin over its max slew or max capacitance limit at WC or BC, and no negative setup or hold slack at WC or BC (worst setup +40.1 ps at WC in the tracker, worst hold +2.6 ps at BC in the atomic unit). Every routed netlist is proved equal to its RTL, every unit's testbench passes on its netlist, and each netlist leaves reset with its control outputs known. The RAMs are the kit's `fakeregfile_128x64` stand-ins, which have no layout of their own, so the merged GDS holds these macros empty and paths through the RAMs are timed from the stand-in's model. Per unit in `syn/README.rst` | `make pnr PNR_UNITS=rpf_recall_engine` on 22dee4a, and one `make pnr PNR_JOBS=2` over all eleven units on 54711cf |
| synthesized netlist of the top: one top-level test, and every control output known after reset from X | `read_flow`, `snoop_miss`, `writeback_flow`, `atomic_near_add`, `atomic_fadd64_near`, `atomic_float_halves` and `fence_release` pass on the synthesized top of aa74df3, whose netlist `make synth` on 22dee4a reproduces byte for byte, and every control output is known after reset from X | `make test-top-gates`, `make synth-gates` |

The perf figures above come from seed 1 of each test in a `make test-top` on commit 22dee4a, in
which all 222 top-level runs passed. `make test-top` has 222 runs: 167 directed tests, 15 random tests on
seeds 1 to 3, and ten fixed seeds from sweeps and directed tests (top-level testbench notes). The
verification notes (`doc/verification.rst`) give the CI run times, the planted faults, the
formal proofs and the coverage figures.

## Known issues

None of these is known to corrupt data or to hang the block.

| issue | reason |
|---|---|
| Clock missed on the unbuffered netlist of the whole top | `make synth` on 22dee4a gives +9 ps by the layout estimate and -397 ps on the unbuffered netlist (total negative slack -21,943 ps, 68 endpoints). The worst are the atomic unit's write register `s3_word` fed from the float adder's far-path register (64 endpoints, to -397 ps), where one register drives the select of every bit without buffers. One of the adder's stage registers (-33 ps) and three of the tracker's TXREQ payload registers (to -19 ps) follow. Synthesis closes the clock on the layout estimate, so the netlist figure of the adder's path moves with changes elsewhere in the top, while the atomic unit's RTL is that of release 1.1. The atomic unit meets +74.9 ps and the tracker +40.1 ps at WC after layout, and every unit meets after layout. See `syn/README.rst` |
| Unit runs that miss | The float adder alone (`make synth-unit UNIT=rpf_atm_fpadd` on aa74df3) gives +28 ps by the estimate and -96 ps on the netlist from `i_double`, which drives 184 loads from an input buffer. In the atomic unit it comes from a register, and that unit meets. The adder meets setup after layout inside the atomic unit |
| The tracker's routed netlist needs a longer equivalence budget, and some layout margins are small | The proof took about 650 s in the last layout, but one earlier run whose checker lost a worker to the machine's memory limit gave no answer at 2,486 s, so the tracker is laid out with `PNR_EQUIV_WALL_rpf_req_tracker=2700` against the default of 1,800 s. Hold slack at BC is under 7 ps in six units (atomic unit +2.6 ps). The layout check counts max fanout violators but does not judge them, because the libraries set no fanout limit. The directory slice is laid out at its default `DSLICE` of 0 only, and the crossbar's netlist run checks the order of error events at its output only |
| A writeback's check waits for a claimed writeback's Comp | While a claimed writeback of the granule is between its DBIDResp and its Comp, a slice writeback's check waits, so its `SRSP_WB_COMP` can be held for the home's latency. Only the unit testbenches reach the case. `fence_wb_after_claim_dbid` passes at the top, but its writeback is checked after the Comp, because the granule's chain holds it until then, and no stimulus at the ports that reaches the window is known |
| Writeback and Evict checks wait for any data answer of their granule | A check waits while a snoop of its granule has a data answer that has not yet left on TXDAT, even when the writeback's data is not the one the snoop took. This costs latency only. The snoop engine keeps eight such answers, sized by reading the fabric port's TXDAT queue of four and its two stages, and stops loading answers while all eight are in flight. No cover point shows how often a check waits on it |
| Parked fence stamps are checked in simulation only | A stamp handed to a recall claim that the tracker has not yet allocated waits under the claim's line, and it leaves only when a snoop takes the claim or the claim is allocated. By reading the recall engine, a claim's line leaves its claim states in no other way, and `a_parked_stamp_claimed` checks that in every simulation. No run was measured for how often a stamp parks |
| The snoop answer bound under recalls is derived by reading, for at most 8 waiting snoops per directory slice | The specification (Snoop answer bound) now gives `2R + 4040` cycles with victim recalls and correctable errors and `4R + 4136` with an uncorrectable-error recall, derived from the RTL by reading, and the harness checks them in the recall, RAS and atomic tests. The terms assume at most 8 snoops waiting at one directory slice. Retrying snoops now leave every other P0 slot to waiting operations, so more waiting snoops cannot starve a recall outcome (`snoop_retry_storm_recall` passes with 32 waiting, slowest answer 1,241 cycles), but no bound is derived for them. Header parity errors, tracker, snoop and recall timeouts and both tag copies uncorrectable are outside the bound, and the harness switches the check off from such an event |
| An allocation outside the recall slot reserve would take a live entry | With its free-entry ring empty, the recall engine hands an allocation that the slot reserve did not allow the entry at the ring's head, which is in use, where the former search handed out none. The directory slices allocate only while `o_slot_avail` is high, and `a_alloc_avail` checks that in simulation only |
| The granule recall's lookup is reached by few unit cases | An uncorrectable region beside a granule entry is reached only by random traffic in the directory slice testbench, and the recall engine testbench's timeout phase has no granule recalls. The recall engine testbench reaches an orphan claim beside a live granule recall by random traffic only. Seeds 1 to 40 reach it, seeds 31, 36 and 38 with one orphan each |
| `test-atomic-unit` accepts either outcome in two windows | Leaving far mode after a queue of poisoned heads, and the loss count across a timeout, are left open by the specification's ports, so the testbench accepts both outcomes there |
| Two steps of the reviewed read lifetime are not built | The load of the fabric port's TXREQ pin register straight from a check result, and the completion update from the first CompData beat (microarchitecture note, Read lifetime, Not built) |
| Slice protocol error 6 can miss a repeat while all 32 response slots are in use | A slot stays for the check until no request of its port sent before the slice accepted the response waits for admission. When every slot is taken, accepted slots free at once so that a port whose admission stalls cannot hold up the others. Not reached by any run |
| A recall message waits while a timed-out message with the same ID is still unanswered | The crossbar could not tell the two answers apart. If the slice never answers, the recall that next uses that entry and granule position never finishes. The specification states the rule, and a reset is expected after any recall timeout |
| After the first recall timeout one recall-class line is kept until reset | Late dirty answers are written into it, so the recall reserve is one line smaller until the reset that the specification expects after a timeout |
| The tracker's hand-over of a fence stamp to a claimed writeback freed in the same cycle is not reached by a test | The tracker unit test moves no stamp into a claimed writeback in its runs, and no top-level run was checked for the case. The assertion `handover_at_free_performed` covers it where it occurs |
| The orphan flag of the recall lookup is shown by a directed case for a held orphan claim only | The directory slice testbench has no model of a claim on its way to the tracker, so the rules for such a claim beside a live entry are checked only by the recall engine testbench's view of the flag and by the top-level runs |
| The splits of the snoop engine, the tracker and the recall engine are not proved equivalent | `make equiv-rev` gave no verdict on any of the three splits (exit 2 at its wall budget of 1,200 s to 2,400 s). Each split gave output identical to the unsplit unit on the seeds of its unit test, and the top-level suite passes on it. Later changes were proved where the check could run: the recall engine's lookup and issue timing change against the engine before it (`make equiv-rev`, with its eight untouched modules as black boxes). The tracker's own TXREQ choice is proved by `make formal` (`trk_issue`: one load, only of an eligible requester, a held requester served before others are served N times) by k-induction at depth 3 for N of 4, 5 and 8 requesters with 3-bit payloads, not at the tracker's 64 entries (a 16-entry run did not finish in 15 minutes) |
| Error events of the slice ports reach the first-error registers a cycle after those of other units | Events of one cycle from the slice ports go out oldest first, then by type and port, but they pass through the crossbar's report register, so against another unit's event of the same cycle the port event counts as a cycle later. A dropped RXDAT beat that carries poison or a data parity error is counted and logged with address zero, on which the specification is silent |
| The slice ready depends on the request flit (`i_sreq` to `o_sreq_ready`) | The specification holds a fifth fence of a stream, and a write of a blocked stream, with the ready low while other requests pass. `make synth` gives the path +155 ps by the estimate at the top |
| The unit testbenches other than `test-atomic-unit` were written with their units' RTL | They are not independent of the RTL. The top-level testbench is, and it works from the specification only |
| The recall engine's planted-fault proofs take undefined values as 0, and one fault is waived | M26 and M27 compare the two copies bit for bit with every undefined value taken as 0 in both. The proofs run beside the fault runs, placed by their measured memory peaks. M37 (the reset value of the atomic unit's word-hazard hold) is waived as equivalent by reading the RTL, with no proof run. See the verification notes |
| The float add rate has no margin | With eight slices adding to one 64-bit word, `perf_atomic_rate_fadd32` and `perf_atomic_rate_fadd64` give 0.500 completions per cycle against the limit of 0.5, because the operation after a float add on the same word waits one cycle. Any bubble added to issue, the result queue or the RAM write would miss it |
| The float adder is checked by simulation only | `test-atm-fpu` compares the adder and the ALU's minimum and maximum with the host's binary32 and binary64 arithmetic on about 1,100 directed and 1,000,000 biased random pairs per format, with a cover point per operand class, on one seed. No formal proof or exhaustive run covers the adder. In `test-atm-unit` about 43% of float results have a NaN or infinite old value, because a word stays NaN or infinite under further adds |
| The slice model's recall-message check accepts a recovery by its size | A message for a granule that a slice holds I with nothing in flight is accepted when an injection is armed and its recall reaches at least 17 of the region's 32 granules, because a recovery can send fewer than 32 messages. A victim recall that reached 17 or more granules would hide such a message. A recall cut short by a reset leaves its messages undecided |
| The atomic unit's files are lint-clean but not exactly in the formatter's layout | `make lint` passes on them, but the Verible formatter would still realign some declaration blocks of the changed atomic unit files, which were not in its exact layout before this release either. Reformatting changes no logic but would need the unit laid out again |
| The float tests at the top have no cover points, and one of them goes far early | The top-level float tests check their results through the reference model, but the test plan's cover points for the float operations are in the float unit and atomic unit testbenches only. `atomic_float_retry_snoop` switches its word to far mode early and gets about 45 float results, against its own floor of 30 |
| A few top-level tests still run without the snoop answer bound | `atomic_granule_recall`, `atomic_far_retry_storm`, `reset_held_state` and the poison and RX data parity tests in `dv/top/tests.cpp` keep the check off without an error event that the specification leaves out of the bound. The specification's tables do not exclude them, so the check could be turned on there |
| `snoop_victim_recall_upgrade_retry` does not reach the forwarded case | In its three rounds the recall message for the granule leaves before the snoop's answer, so the snoop waits for the recall's answer. It checks the outcome but does not reproduce the hang that the other two variants reached before the fix |
| The tracker's chains are proved at four entries, apart from the tracker | `trk_chains` proves the admission unit and the entries' chain links with the other entry inputs free. The tracker's own wiring of those strobes is restated in the proof's wrapper and not proved, and 64 entries are not proved |
| A writeback's check that ends a recall entry's hold on a granule left S has no test that fails without it | When a live recall entry holds the granule S, the writeback's check ends that granule's recall without a message, as an Evict's check does. The recall rounds of `writeback_shared_after_snoop` reach that check (17 times on seed 1, by line coverage), but on the design before it they did not fail, because in the rounds that met the check the recall message had already been committed, which the specification allows |
| `CNT_POISON` counts fabric poison when the flit arrives, ahead of its log | The fabric port counts a poisoned RXRSP flit one cycle, and a poisoned RXDAT flit two or more cycles, before its record sets `IRQ_RAW.POISON` (longer while the RXDAT flit waits for its line). A `CNT_CTRL` clear in between drops an event that `IRQ_RAW` shows after the clear, while the specification ties the count to the logged event. The count also takes home poison on a word whose data parity failed, which the record leaves out. Found by reading the RTL, with no test |
| No check ties a dirty answer's reserved line to its line lookup | When the dirty beats of an answer to a message with a reserved line reach the crossbar, the engine's line lookup must name that line. A lookup that named no line would drop the beats while the engine takes the answer as dirty. No assertion checks this (a crossbar assertion that restated its own request was taken out), and by reading no path to it is known |
| `slice_dirty_answer_no_line` tells the reference model how the agent takes the bad answer | The test's slice fault gives the reference model its dirty answer as clean, because the slice holds the granule S and the specification then takes it as clean. The model does not work out line reservations itself |
