Protocol models
===============

The coherence protocol of Raasay-PF is checked with Rumur. The models were
written alongside the first RTL of the tracker, snoop engine and directory
slice, not ahead of it, and their findings were then folded into the
interface specification. The messages model
holds the agent, two L2 slices, the home and a CPU cache, with the agent
reduced to the rules the architecture states for each unit. The pipeline model
holds one directory slice, cycle by cycle, with its tables, and a small
companion model holds its arbiter and the RXSNP credit loop. All are run by
``make -f dv/model/model.mk model``, which
installs ``rumur`` if it is missing, compiles the generated C with
``cc -O2 -mcx16`` into ``build/model/`` and fails on any error, deadlock, cover
point not hit, or run longer than 300 s.

Every counterexample is also a top-level test of the same name. The first
six also have a written test description in
``dv/tests/cases/model_cex_<n>.txt``.

Results
-------

The pipeline and arbiter figures are from one run of
``make -f dv/model/model.mk model`` on a shared 8-core machine with other jobs
running, which took 4.5 minutes in all. Wall times vary with the load.
Earlier runs of the same region and pipeline models took 182 s and 142 s.

The messages model was changed for the shorter read lifetime (see the
microarchitecture note, Read lifetime), and its three configurations were
run again with ``make model MODELS="rpf_messages rpf_messages_retry
rpf_messages_region" RUMUR_FLAGS="--deadlock-detection stuck --threads 2"``,
which limits the verifier to two threads on the shared machine. The
region configuration then ran past the 300 s limit of the target, so it was
rerun to its end without the limit, and its figures below come from that
run. With the verifier's default thread count it took 65 s before the
change, but that was not measured after it. The pipeline and arbiter models
did not change and were not run again. Before the change the three
configurations had 419,392, 39,960 and 8,610,676 states. ``make model-stated``
was run with the same two-thread setting and passed: each of its three
copies fails with its recorded error.

.. list-table::
   :header-rows: 1

   * - run
     - content
     - states
     - rules fired
     - wall time
     - result
   * - ``rpf_messages``
     - granule 0 with stores, upgrades and the atomic line, region recall
     - 434,080
     - 1,595,708
     - 13 s, two threads
     - no error, every cover point hit
   * - ``rpf_messages_retry``
     - granule 0 with stores, upgrades and Retry, no atomics
     - 39,080
     - 122,060
     - 1 s, two threads
     - no error, every cover point hit
   * - ``rpf_messages_region``
     - both granules active, no atomics, no Retry
     - 8,609,480
     - 42,596,654
     - 323 s, two threads, over the limit
     - no error, every cover point hit
   * - ``rpf_pipeline``
     - one directory slice, P0 to P3, with a two-entry write history, one
       granule per region
     - 3,069,269
     - 54,771,960
     - 205 s
     - no error
   * - ``rpf_arbiter``
     - P0 arbitration and the RXSNP credit loop
     - 15,125
     - 96,276
     - below 1 s
     - no error

``make -f dv/model/model.mk model-stated`` builds copies of the pipeline and
arbiter models with our fixes taken out, as the architecture states them, and
a copy of the messages model without the snoop hold of the shorter read
lifetime, and passes only if each fails with its recorded error. These copies
are deliberate faults.

Messages model
--------------

The model is ``dv/model/rpf_messages.m``. One region holds two granules, and
granule ``g`` is owned by slice ``g``. Each channel between two parties is one
slot per granule, which is exact because the agent sends at most one fabric
transaction per granule (its chain head), the home sends at most one snoop per
granule, and a slice has at most one request, one snoop and one response per
granule. Every rule that takes a message checks that its state expects it and
otherwise stops with an error.

Contents:

- Slices: ReadShared, ReadUnique, CleanUnique, WriteBackFull with its data,
  clean-eviction notice, stores, a writeback buffer answered as still held.
- Agent: directory state per granule, region valid and under recall, recall
  state per granule (pending, sent, done), per-granule chain of up to four
  entries with the check at the head, claims, snoop lookup and outcome,
  completion updates, CleanUnique conversion. A slice response is held apart
  from its entry until the slice accepts it, so the entry goes on at once:
  CompAck of a read or upgrade may leave before the acceptance, and an Evict
  or writeback completion frees its entry. A snoop that would be forwarded
  waits while its granule has a response the slice has not accepted
  (``FILL_HOLDS_SNOOP``).
- Atomic unit: one line for granule 0, a queue of up to two atomics (rule 6 is
  the queue count), acquisition by ReadUnique, CompAck after the head atomic,
  loss on a snoop, far mode after two consecutive losses, far atomics through
  the tracker (rule 3), writeback of the line for a slice request or when idle.
- Home: serialises per granule, keeps the agent state it has seen, snoops the
  agent for a CPU read when it sees U and for a CPU write or far atomic when it
  sees S or U, sends no snoop between CompData and CompAck or between DBIDResp
  and the data, answers CleanUnique with a failed completion when it sees the
  agent I, Retry with a credit grant per granule, far atomics at memory.
- CPU cache: one cache whose requests complete at the home in one step except
  for the snoop to the agent.
- A value bit per granule. Every store and atomic flips it, and a reference
  copy holds the latest value in the home's order.

Checks:

- At most one unique holder among the slice, the atomic line and the CPU, and
  no shared copy beside a unique one.
- Every valid copy holds the latest value, every fill and every CPU grant
  carries it, and every atomic (near or far) executes on it.
- Memory holds the latest value whenever no GPU dirty data is outstanding and
  the CPU does not hold the granule modified.
- Dirty data reaches the home exactly once. The home stops on dirty data when
  none is outstanding (a second copy) or when it is stale.
- Inclusion: a slice holding S or U is in a valid region whose directory state
  is at least that.
- Deadlock freedom. A ``draining`` bit, set once at any point, stops new work.
  From then on the run uses Rumur's stuck-state detection, and the only rule
  enabled in a quiescent state is a no-op, so every non-quiescent state that
  cannot move is reported. This finds deadlocks, not livelocks.
- Cover points for far mode, an upgrade sent as ReadUnique, an upgrade granted
  into a recall entry, writeback data taken by a snoop, a writeback completed
  unsent, a recall claim, a snoop during acquisition, a line loss, a line
  writeback for a slice request, a far atomic at the home, a recall of both
  granules, a request held under Retry, a CompAck sent before the slice
  accepted its fill, and a snoop held by such a fill. A point whose feature is left out of
  a configuration counts as hit there.

The settled rules appear as follows. Rule 1 is part of the upgrade's check.
Rule 2 is the recall message's guard, which waits only for an upgrade sent
and not yet completed, and marks a chained, checked or Retry-held upgrade
lost. Rule 3 is the far atomic's check. Rule 6 is the atomic queue. Rule 4 is
not modelled, and rule 5 is in the arbiter model.

The three runs are configurations of the one file, set by its constants
``ATOMICS``, ``RETRY`` and ``SECOND_GRANULE``. The make fragment generates the
two other configurations with sed into ``build/model/``.

Left out, to stay within the five-minute limit:

- The three configurations split the features. The atomic line and Retry are
  never run together, and the second granule runs without both.
- Granule 1 is only read shared and cleanly evicted by its slice, and the CPU
  does not store to it. Upgrades, stores, writebacks, Retry and atomics are on
  granule 0 only.
- One CPU cache instead of two. CPU-to-CPU sharing is done at the home in one
  step and is not part of the agent.
- Tracker and line-buffer capacity. Rule 4 (the entry reserved for claimed
  writebacks) and the line-buffer classes are not modelled, so their
  deadlock freedom is not shown here.
- The Evict-to-home configuration bit. The model has the path
  (``EVICT_TO_HOME``) but no run sets it.
- SnpCleanInvalid, poison, parity, timeouts, fences, atomic results to the
  slice, and Retry credit banking across granules (the home grants per
  granule).
- Victim choice. A region recall may start at any time while the region is
  valid, which covers victim recalls and UE recalls.
- The timing of the shorter read lifetime. CompData is one message, so the
  completion update started on the first beat, and a timeout between the
  beats, are not modelled. The response is handed to the slice port at the
  update and CompAck may leave at once, which allows more orders than the
  design, where CompAck waits for the hand-off. The response slots are
  unbounded (one per granule), so their fallback when full is not modelled.
  The snoop hold is a guard on the lookup, where the design retries the
  lookup.

Pipeline model
--------------

The model is ``dv/model/rpf_pipeline.m``. One firing is one clock cycle. A set
has two ways and three regions map to it. Each region has one granule, so a
valid way holds a count of one and an invalid way a count of zero. The regions
are a scalarset, so states that differ only in region names are counted once.
The tables are the directory row (in the RAM), the pseudo-LRU bit, one recall
entry and a claim per region. P0 may issue any of these operations in any
cycle, so every order the arbiter can give is covered:

- completion update, which allocates on a miss, moves a valid victim to the
  recall entry and replays when the region is under recall or no recall slot
  is free;
- snoop or recall outcome, which sets the granule I in the row or in the
  recall entry, and claims it when the recall entry held it U;
- writeback check, which claims a U granule and sets it I;
- claim release, recall end and scrub (which rewrites the row it read).

Timing follows the architecture and the macro:

- The RAM read address is registered at the end of P0, and the row reaches P1.
  A read in the same cycle as a write of the row returns the old row.
- P3 writes the way it changes at the end of its cycle, and the flop tables
  (recall entry, claims, pseudo-LRU) at the same edge.
- P2 merges the way written by P3 in the same cycle (the stated bypass) and
  the ways written in the two cycles before (the write history, see below).
  The flop tables are read at P2 with the P3 result bypassed.

Checks, made on the view each operation registers at the end of P2:

- The merged row equals the row P3 will hold.
- The victim chosen from the merged row (minimum count, invalid ways counting
  zero, pseudo-LRU on a tie) equals the victim of the true row.
- The recall entry and the claim seen equal the true ones.
- Update slots are never exceeded. A replayed update (region under recall, no
  recall slot) returns to its source, so no operation is lost.

Left out, to stay within the five-minute limit:

- Regions of two or more granules. The victim choice is checked between
  invalid and valid ways and on the pseudo-LRU tie, but never between two
  valid ways of different counts. An earlier run with two granules per
  region, without the symmetry reduction and with lookups and idle cycles,
  reached 7.68 million states without an error before it was stopped at
  300 s, so it is not a result.
- Snoop lookups and idle cycles. A lookup makes the same P2 check as any other
  operation and writes nothing, and operations that write nothing (a release,
  a check of a granule that is not U) stand in for idle cycles.
- More than one set, ECC, and the other three directory slices.

Arbiter model
-------------

The starvation bound of the settled rule 5 is checked in
``dv/model/rpf_arbiter.m``, which holds the P0 sources without their data:
snoop lookups from the RX buffer, state updates, request checks, recall engine
operations and scrub, in that priority order. The RXSNP credit loop has three
credits and a two-cycle return, so the home can send one snoop per cycle. Each
lookup may produce a state update (a forwarded snoop's outcome), and the other
sources raise requests at will. An operation that has waited four cycles
makes the agent withhold one credit until it is served. The check is that no
operation waits longer than seven cycles, which is the smallest bound the
model passes with these numbers (a bound of six fails).

Counterexamples
---------------

Each was found by a run, fixed in the model by the rule given, and rerun.

.. list-table::
   :header-rows: 1

   * - test
     - failing case
     - rule that fixed it
   * - ``model_cex_1``
     - A recall claims dirty data of a granule whose ReadUnique has been
       accepted by the slice but still owes CompAck. Put at the head of the
       chain, the claimed writeback would go to the home before CompAck.
     - A claim enters the chain behind every entry that has passed its check
       and ahead of every entry that has not.
   * - ``model_cex_2``
     - The slice answers SnpShared with dirty data and keeps S, then its
       clean-eviction notice is checked before the snoop outcome. The outcome
       finds the granule I and found no claim for the data.
     - A snoop outcome never raises a granule's state. Dirty data in a snoop
       answer always goes to the home, and a writeback that claimed the same
       data then sends it marked invalid.
   * - ``model_cex_3``
     - A CleanUnique is admitted after the lookup of an invalidating snoop and
       checked before its outcome, so it is sent unmarked and the home fails
       it.
     - A failed completion converts the upgrade to ReadUnique whether or not
       it was marked lost, and a snoop outcome that leaves the slice I also
       marks a CleanUnique of that granule lost.
   * - ``model_cex_4``
     - A recall takes a shared granule and finishes before the slice's
       CleanUnique is admitted. The home still sees the agent S (clean
       granules leave silently) and grants the upgrade without data.
     - The check sends a CleanUnique as ReadUnique when the granule is I in
       the directory, as well as when a recall message for it has gone
       (rule 1).
   * - ``model_cex_5``
     - The slice answers a recall with dirty data and then sends ReadShared,
       which is checked before the recall outcome and reads stale memory.
     - A read whose check finds a recall message for its granule unanswered
       waits for the outcome. The claimed writeback then chains ahead of it.
   * - ``model_cex_6``
     - A CleanUnique chained behind an atomic acquisition is lost to the
       acquisition's recall and later sent as ReadUnique while the atomic unit
       holds the line dirty, so it reads stale memory.
     - The check of a CleanUnique, like that of a read, makes the atomic unit
       write back a line it holds.
   * - ``model_cex_7``
     - With only the P3 to P2 bypass, an operation issued two or three cycles
       after a row write reads the RAM before the write lands and reaches P3
       with a stale row. The run found a writeback check two cycles after
       another that reached P3 with the claimed granule still U. A one-entry
       history still fails, at three cycles after an allocation.
     - P2 also merges the ways written by P3 in the two previous cycles, held
       in a two-entry write history.
   * - ``model_cex_8``
     - A recall-engine operation passes the starvation threshold and a credit
       is withheld, but each free P0 slot goes to a new request check, which
       has higher priority, so the operation waits without bound.
     - An operation past the threshold goes ahead of every other non-snoop
       source, oldest first. Snoops keep their priority.
   * - ``model_cex_9``
     - With CompAck sent before the slice accepts its fill, the home sends
       SnpUnique for a CPU write. The snoop is forwarded ahead of the fill,
       the slice answers I, the outcome sets the granule I, and the slice
       then installs the fill untracked, which breaks inclusion. Found by the
       copy without the hold, before any RTL of the change.
     - A snoop that would be forwarded waits while the slice has not
       accepted a response for its granule.

Decisions
---------

These were made while writing the models and must be stated in the
specification. The fixes of the counterexamples above are not repeated here.

- The home answers a CleanUnique from an agent it sees as I with a failed
  completion that needs no CompAck, and a far atomic with a Comp that needs
  none.
- A writeback's check claims the data only when the directory shows U at the
  owning slice, and sets the granule I at that point. Snoops then take the data
  from the claim until DBIDResp.
- A recall outcome claims dirty data only while the directory shows U.
  Otherwise a writeback has claimed it and the recall's copy is dropped.
- A slice answers a snoop or recall that hits its writeback buffer with the
  data once and keeps I. Later snoops to that granule get I without data.
- Only U is granted to a CleanUnique. ReadShared is always granted S.
- The check of an atomic acquisition that finds the granule at its slice
  starts a recall of that granule and holds the acquisition until the recall
  ends. A claimed writeback from that recall goes ahead of the acquisition,
  which is then checked again. The same holds for a far atomic (rule 3).
- A request is checked again whenever it becomes the head of its chain after
  a claim has been placed ahead of it.
- A snoop lookup waits while a recall message for its granule is outstanding
  and then uses the recall's outcome.
- A snoop that the directory answers is not held by a pending response. An
  Evict or writeback completion still waiting for the slice leaves the
  granule I, so such a snoop is answered from the directory at once.
- A recall message also waits while a forwarded snoop for its granule is
  outstanding, because a slice has at most one snoop or recall per granule.
- A snoop taking a held atomic line counts as a loss only if atomics are still
  queued. The loss count clears when the queue drains, and so does far mode.
- The atomic unit may give up an idle held line with a writeback at any time.
- A region recall that meets a granule recall of the same granule keeps the
  granule recall's state, and the region is released only when both are done.
- The RAM read of the directory row is registered at the end of P0, and a read
  of a row in the cycle of its write returns the old row.
