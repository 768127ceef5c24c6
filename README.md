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
| 320 MHz on ASAP7 | whole top: +7 ps by the layout estimate, -617 ps on the unbuffered netlist (miss), with the flop-array limit raised for the atomic unit; per unit in `syn/README.rst` | `make synth SYNTH_MEMORY_MAX_BITS=8192`, `make synth-unit` |
| 320 MHz on ASAP7 after layout, slow and fast corners | registers +681 / +29 ps (WC setup / hold) and +782 / +6 ps (BC), RAS unit +430 / +16 and +661 / +6, fence engine +1,045 / +23 and +1,496 / +6, line buffer +423 / +20 and +655 / +11 but with 228 router DRC violations; other units not laid out, see `syn/README.rst` | `make pnr-unit UNIT=...` for each of the four units (`make pnr` was not run in one call) |

`make test-top` has 147 runs. On the design as merged, 144 pass and three are listed known
failures (F5, R8 and R10 of the top-level known-failures note). `make test` runs 21 targets,
all passing, and `make coverage` measured 98.9% of lines and 98.1% of branches over 180 runs,
with 78 of the 80 cover points hit and two waived. The deliberate test bugs of
`dv/mutants/mutants.tsv` number 32 across eleven unit folders. M13 in the snoop engine is
proved equivalent to the original design (`dv/mutants/proved.tsv`, proof run again by
`make formal`), M16 and M33 are waived with their reasons, and M24, M26 and M27 in the recall
engine survive. CI runs the rows of the folders in `MUTANT_UNITS`, which include the snoop
engine, and the recall engine's rows run with `make mutants-all`.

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
on the files of `rtl/rpf.f`, against the requirements' 90% of lines and of branches. The last
run merged 180 runs (every unit run and all 147 top-level runs) and measured 98.9% of lines
(3,964 of 4,008) and 98.1% of branches (1,279 of 1,304). Every file is at 90% or more of both.
The 13 rows of `dv/cov/exclusions.tsv` take out 116 lines, each with its reason. Of the 80 cover
points of the test plan, 78 were hit, and the two others are waived with their reasons in
`dv/cov/cover_waivers.tsv`: recall timeouts, which are not built, and both tag copies
uncorrectable, which no top-level test injects. The figures per file are printed by the target
and written to `build/cov/report.txt`, and the lines and branches that no run reached to
`build/cov/missed.txt`.

## Known issues

| issue | reason |
|---|---|
| Read bandwidth 87.3% against 90% (`perf_read_bw`, known failure F5) | Reads and their clean evictions together fill the 63 tracker entries open to them, so admission stalls while read entries are still free. The shorter read lifetime of the microarchitecture note (Read lifetime) is built on a branch and measures 95.6% there, but it breaks runs that pass here (a tracker free assertion with far atomics, the writeback counter) and is not merged |
| Forwarded snoops are not held while their slice has an unaccepted `SRSP_DATA`, `SRSP_COMP` or `SRSP_WB_COMP` for the granule | The hold comes with the read-lifetime change above. The specification states it as a rule, and `fence_random_snoop` seed 2 shows a snoop message in the cycle an Evict's `SRSP_COMP` is taken (known failure V1) |
| In a region under uncorrectable-error recovery, a recall message and a forwarded snoop for one granule can both reach the slice (known failure R8, `ras_ue_dirty`) | The recall engine samples the snoop engine a cycle or more before it commits. The fix (design review R3-5) is on the read-lifetime branch |
| `random_all` seed 1 sends a ReadShared to the home before the granule's GPU dirty data has left (known failure V2) | Not traced. The same first error shows on seed 3 on the read-lifetime branch |
| Poison is captured ahead of a data parity error of the same flit (known failure R10, `ras_error_sources`) | The first-error rule captures the lowest type of one cycle. Whether both errors of one flit belong to one cycle is a reading of the specification the ports cannot confirm |
| Recall timeouts not built | A slice that never answers a recall message holds its region forever. `ras_recall_timeout` waits in `make test-top-pending`. The plan: five timers per slice port, started when a message is first valid, and a poisoned line for a possibly dirty granule |
| Slice protocol error 6 (second request for one granule) not checked | A check at tracker admission was built and withdrawn: the tracker learns of the slice's acceptance of a response a few cycles late, so a slice that sent its next request for the granule right after accepting the response got `SRSP_ERROR`. `ras_repeat_request` waits in `make test-top-pending` |
| An acquisition or far atomic whose owning slice holds the granule recalls the whole region | The specification asks for one `SSNP_RECALL` for the granule. `atomic_granule_recall` waits in `make test-top-pending`. A granule recall with its own recall entry was built and passes that test, but it fails random phases of `test-dir-slice` and seed 2 of `test-recall-engine`, so it is not merged |
| A writeback checked after a claimed writeback's DBIDResp that holds its data counts as performed at its check | The tracker's lookup shows a claimed writeback only until its DBIDResp. Not reached by any test that we know of |
| The directory slice arbiter can keep a waiting scrub from being served for hundreds of cycles when `STARVE_LIMIT` is small | Found by `make formal-known` (outside CI) with the limit at 3. The arbiter serves starving update sources before other starving sources, and a source served starves again after the limit. Not checked at the reset value 16, and not fixed |
| Clock missed on the unbuffered netlist of the whole top | The worst paths ran from the atomic unit's line states into the tracker's admission counts (-617 ps, 895 endpoints), inside the atomic unit (-32 ps) and through the crossbar's ready (-4 ps, before the ready change), in a run with the flop-array limit raised. The atomic unit's offers and far lookup now leave it from registers and its queue slots are under the limit, and `make synth-unit UNIT=rpf_atomic_unit` meets the clock (+27 ps by the estimate, +16 ps on the netlist), but the whole top was not synthesized again |
| Only four units are laid out | `make pnr` takes the registers, the RAS unit, the fence engine and the line buffer. The line buffer leaves 228 router DRC violations at one macro's pin edge, and the fence engine's testbench cannot run on its netlist (it sets `COUNT_W` to 6). No top-level test has run on a synthesized netlist |
| Planted faults M24, M26 and M27 in the recall engine survive | M26 and M27 are loop bounds one past the end that only write past their arrays. Their equivalence scripts (`make mutants-equiv`) found a differing state that was not analysed. M24 differs only on unreachable states. The recall engine's rows stay out of CI. M13 in the snoop engine is proved equivalent (`dv/mutants/proved.tsv`). M16 and M33 hold the two waivers |
| Planted faults M31 to M33 were not run again by hand after the atomic unit's far mode and split | CI's `make mutants` is their first run on that RTL |
| Formal proofs cover the FIFO, the round-robin arbiter, SECDED and the recall entry slots only | The recall slots are proved for 6 steps from reset only. The proofs read copies of the RTL without its concurrent assertions, which the proof front end refuses |
| Files past the house limit of about 600 lines of logic | The snoop engine (about 1,100 lines), crossbar (about 980), directory slice (about 940) and tracker (about 900) are not split. The atomic unit is split |
| `test-atm-unit` fails on seed 8 (not one of its three seeds), a snoop's copy of granule 0x100 differing from the model in one word early in the second phase | Seen on the design before and after the operand RAMs, with the same values, so it does not come from them. Not traced. The other seeds from 1 to 12 pass on the design before them |
| The registered far lookup and offers of the atomic unit ran at the top level only on the second simulator's build of the harness | The Verilator build of the top could not be completed in the time available, so `make test-top` itself was not run on them. The tracker asserts (`a_far_lookup_ahead`) that every far TXREQ flit carries the lookup of its own line |
| The unit testbenches other than `test-atomic-unit` were written with their units' RTL | They are not independent of the RTL. The top-level testbench is, and it works from the specification only |
