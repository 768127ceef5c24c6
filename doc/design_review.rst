Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part in it and who had only the requirements and the plan. Each reviewer hunted one kind of fault: ordinary operation, limits with errors and mode changes, and budgets. They worked concrete cases through the plan and reported only faults they could show with a failing case. A second review of the revised plan added six cases, R2-1 to R2-6. Every fix below is now part of the architecture and of the interface specification. No requirement was eased.

The budget review found no fault against the atomic target or against the RAM and macro counts.

The proposed shorter read lifetime (microarchitecture note, Read lifetime, and the changes marked as proposed in the specification) was reviewed before its RTL by a reviewer who had no part in it. We worked the races through the proposal against the RTL it builds on (request tracker, snoop engine, recall engine, directory slice decision and merges, crossbar egress, line-buffer read arbitration and fabric TXRSP path): a snoop meeting the fill at each step, a recall meeting the fill, reset, the tracker timeout, a CleanUnique losing its copy, Retry with a banked grant, writeback and Evict completions, the atomic unit's acquisitions and the snoop answer bound. We recomputed the budget and the entry counts from the proposal's own figures. The entry counts and the reset, Retry and CleanUnique cases held. The acquisition case held as far as the specification describes it, because the atomic unit was not built then. The messages model was run again unchanged in its base and Retry configurations (``make model`` with two verifier threads) and found no error, with the state counts that the protocol model notes record. The region configuration and the top-level tests were not run, because neither the model nor the RTL changed. The review found the faults R3-1 to R3-5. Their fixes are written into the note and the specification. The response slots, CompAck at the hand-off, the snoop hold with its paused timer, the read timer stopping at the first beat and the recall engine's check at commit are now built (microarchitecture note, Read lifetime). The direct TXREQ load and the completion update from the first beat are not.

Severity is high for a loss of coherence, data or progress in ordinary operation, and medium for one that needs a rarer condition (an error, a full resource or an adversarial traffic pattern) or that misses a performance target. Low marks a fault of the documents alone.

The last column names the tests and runs that cover each finding, and says where one is still missing.

.. list-table::
   :header-rows: 1
   :widths: 6 32 6 32 24

   * - ID
     - Failing case
     - Sev
     - Fix
     - Covering test or run
   * - DR-01
     - Requests were checked only at admission. A slice ReadUnique to A is in flight and an atomic to A chains behind it. When the atomic reaches the head it goes to the home unchecked, while slice 3 now holds A dirty, so there are two unique holders. The same happens to a slice read chained behind an atomic acquisition, and to a read that arrives after a recall has claimed A's dirty data.
     - high
     - Every request is checked when it reaches the head of its granule chain. The check chains it behind claims, makes the atomic unit write its line back, or starts the recall of the granule from its slice.
     - Directory slice unit test (every check result against its model) and tracker unit test (check at the chain head, a claimed writeback ahead of a waiting read). Top-level random tests with the order checker on slice traffic. The atomic orders: top-level ``atomic_after_read_unique``, ``atomic_read_behind_acquisition``, ``atomic_line_then_read`` and ``atomic_line_then_read_unique``, and the random mixes ``atomic_random_cpu`` and ``atomic_random_retry_snoop`` on three seeds.
   * - DR-02
     - A recall takes an S granule under an outstanding CleanUnique. The home saw no conflict and completes the upgrade without data, so the slice ends up U with no valid data. Holding the recall until the upgrade completes deadlocks against the completion update, which waits for the recall.
     - high
     - A recall holds the message for a granule whose upgrade is at the home. The upgrade's completion update applies inside the recall entry (granule U), and the granule is then recalled as U.
     - Recall engine unit test (message held while the upgrade is at the home, SET_UNIQUE into the entry), directory slice unit test (completion into a recall entry), Rumur message model, top-level ``recall_with_traffic`` and ``random_recall``, and for the UE recall ``ras_ue_upgrade_at_home`` and ``ras_ue_upgrade_held``. The atomic variant is ``atomic_upgrade_lost``, in which the acquisition recalls the one granule from its slice.
   * - DR-03
     - A timeout freed a writeback's ID. A late DBIDResp finds no data, so the home waits forever and serialises the granule behind it. A late CompData is never acknowledged. Requests held under Retry time out and leak IDs.
     - high
     - A timed-out entry keeps its line and its duties at the home. A late DBIDResp gets the data, and a late CompData gets CompAck followed by a WriteBackFull or Evict. Time under Retry does not count.
     - Tracker unit test (timeouts with late DBIDResp and CompData, a Retry hold longer than the timeout) and top-level ``tracker_timeout_shared``, ``tracker_timeout_unique`` and ``tracker_timeout_upgrade``.
   * - DR-04
     - A header parity error on RXSNP drops the snoop before a tracker exists, so nothing times out and the home hangs.
     - medium
     - An RX header parity error is fatal and contained. The flit is dropped, its credit returned, the error logged and the interrupt raised. Recovery is a reset with the link, and no timeout recovery is claimed.
     - Fabric port unit test (header errors dropped with the credit returned) and top-level ``parity_hdr_rxsnp``, ``parity_hdr_rxrsp`` and ``parity_hdr_rxdat``.
   * - DR-05
     - The agent reset alone in mid-traffic erases inclusion while slices still hold dirty lines and the home still holds old credits and transactions.
     - high
     - The agent's reset goes with the invalidation of the slices' coherent state and a link reset of the home. The specification states this and what a reset of the agent alone would break.
     - Top-level ``reset_mid_traffic``, ``random_reset``, ``access_first_cycle`` and ``apb_first_cycle``, and the reset tests of the fabric port, line buffer, tracker and crossbar unit tests.
   * - DR-06
     - A recall overtakes a fill response. The slice answers the recall I before it accepts the queued fill, the region is released, and the slice then installs the granule untracked. A CPU read gets stale data and the dirty writeback is dropped.
     - high
     - A recall message waits while its granule has a response that its slice has not yet accepted.
     - Recall engine unit test (each hold condition) and top-level ``recall_victim`` and ``random_recall`` with response backpressure.
   * - DR-07
     - A snoop reaches an atomic line that is still being acquired. The snoop waits on the line, the line on the home's ReadUnique, and the home on the snoop, which is a deadlock. Without the wait, an unfilled line is returned as dirty data.
     - high
     - A line counts as held only from its CompData until it is given up. A snoop during the acquisition is answered as for a read in flight and is no loss.
     - Top-level ``atomic_acquire_snoop`` and ``atomic_acquire_retry_snoop`` (a snoop during the acquisition, also under Retry, is no loss), and ``atomic_retry_snoop``.
   * - DR-08
     - A release overtakes an earlier write still queued on another port, because epochs were stamped at admission. A writeback whose data a recall took was counted done before the recall's writeback was acknowledged.
     - high
     - Writes are stamped and counted at the ingress handshake. A writeback that takes over a stamped write's data inherits the stamp. A write taken by a snoop is performed when the snoop's answer leaves.
     - Top-level ``fence_release`` (writebacks on seven ports, releases on the eighth two cycles later, with a slow home). Crossbar unit test: every write and fence stamp checked against a model of the handshakes. Fence engine unit test: releases checked against every covered write still outstanding. A writeback whose check finds its data in a recall claim, or in the claimed writeback the tracker holds, passes its stamp to that writeback (top-level ``fence_random_recall``, seeds 1 to 3). A writeback checked while the claimed writeback is between its DBIDResp and its Comp waits for that Comp. Only the unit tests reach that window, and ``fence_wb_after_claim_dbid`` and ``fence_wb_claim_timeout`` pass at the top without showing it.
   * - DR-09
     - No line-buffer class guaranteed recall data. With every recall slot busy and reads and queued writebacks holding every line, a recall cannot send its next message, which is a deadlock.
     - medium
     - A recall reserve of at least one line per directory slice that only recall data uses.
     - Line buffer unit test (the snoop and recall reserves are never taken by other classes) and top-level ``review_recall_slots``: recall answers 150 to 300 cycles late at a 400-cycle home, 15 regions with recall messages at the slices at once and all 60 read-class requests open, and everything completes. The ports do not show recall slots or lines, so the test counts regions with messages out and open requests. Reads and slice writebacks were seen holding at most 61 shared lines at once by that count, so a full line buffer together with full recall slots is not shown.
   * - DR-10
     - Victim choice (popcount and an 8-way minimum) and the P3 write and bypass do not fit one 3,125 ps stage (about 3.3 to 3.9 ns).
     - high
     - Popcount in P1 on the raw data, minimum in P2, and P3 applies a registered victim. The bypass substitutes the count of the way being written.
     - Against 3,125 ps, ``make synth-unit UNIT=rpf_dir_slice`` gives +5 ps by the layout estimate and -116 ps on the unbuffered netlist, on a path from an input that a register drives at the top. After layout (``make pnr``) the unit meets the clock at both corners (synthesis notes). The directory slice unit test covers back-to-back operations of every pair of kinds in one set.
   * - DR-11
     - Steady read streaming evicts a line for every fill. Clean Evicts sent to the home held trackers for the home latency, needing about 100 trackers against 64 and giving 58% of the data channel.
     - high
     - A clean eviction completes at the directory with no home transaction. The home may snoop the granule later and is answered I. ``CONFIG.EVICT_TO_HOME`` sends Evicts to the home instead.
     - Top-level ``perf_read_bw`` (0.943 of the RX data channel against 0.90 since the shorter read lifetime, ``make test``) and ``evict_to_home``.
   * - DR-12
     - UE recovery was gated on tracker entries for the recall writebacks. With reads holding the shared trackers, 32 dirty granules take about 330 cycles.
     - high
     - The region returns to service when every granule has answered and every dirty granule is claimed in a recall line. The writebacks follow as entries free. An injection is followed at once by a scrub read.
     - Recall engine unit test (a region of 32 dirty granules released 52 cycles after allocation), RAS unit test (injection reads before and after the corrupting write) and top-level ``ue_recovery_target`` (109 cycles from ``DIR_UE`` to ``UE_DONE`` under read load, ``make test``).
   * - DR-13
     - TXRSP has no slack at one snoop per cycle. A forwarded answer or a CompAck either pushes every later miss past 8 cycles or starves forever. Scrub pre-empting P0 has the same effect.
     - medium
     - Directory answers have top priority on TXRSP, and scrub only takes free arbiter slots. As settled in the specification, the agent withholds all RXSNP credit returns while a TXRSP flit other than a directory answer, or a non-snoop operation at a directory slice's arbiter, has waited ``STARVE_LIMIT`` cycles. The plan withheld one credit per waiting flit, which opens no slot when the credit loop with the home is shorter than eight cycles. The home grants TXRSP credits covering its round trip.
     - Fabric port unit test (TXRSP priority and withholding) and top-level ``perf_snoop_miss`` (7 cycles) and ``perf_snoop_miss_mixed`` (8 cycles with forwarded snoops and reads in flight, within the limit of 8).
   * - R2-1
     - A victim recall sends ``SSNP_RECALL`` for G to slice 2, which holds G S and has a CleanUnique for G not yet checked. The upgrade is checked after the message left and goes to the home as CleanUnique. The slice answers the recall I, then receives ``SRSP_COMP`` and holds G U with no data.
     - high
     - An upgrade whose check finds that a recall message for its granule has already gone to the slice is sent as ReadUnique. Its fill waits for that recall to end.
     - Directory slice unit test (a CleanUnique check meeting a recall entry converts, against its model) and top-level ``review_recall_then_upgrade`` (ReadUnique only, and the fill reaches the slice after its recall answer).
   * - R2-2
     - The atomic unit's acquisition of G is at the head of G's chain and a slice CleanUnique for G is chained behind it. The acquisition's check starts a recall of G from the slice. If that recall waited for every outstanding upgrade, it would wait for the CleanUnique, which waits for the acquisition, which waits for the recall. Waiting for a request held under Retry also ties the recall to the home's grant policy.
     - high
     - A recall may take a granule whose CleanUnique is still chained or held under Retry. The upgrade is marked lost and later sent as ReadUnique. A recall message waits only for an upgrade that is at the home.
     - Recall engine unit test (the lost mark for an unsent upgrade) and tracker unit test (an upgrade lost while held under Retry). The atomic variant is top-level ``atomic_upgrade_lost``.
   * - R2-3
     - Slice 4 holds G U and dirty when an atomic to G is in far mode. The home does not snoop the agent for the agent's own request, so it performs the atomic on the stale memory value, and slice 4's later writeback overwrites the result. The update is lost and two sides held G unique.
     - high
     - The check of a far atomic recalls the granule from its slice. The atomic goes to the home only after any dirty data has been written back, as for an acquisition.
     - Top-level ``atomic_far_dirty``, which passes in ``make test``.
   * - R2-4
     - A stream of slice writebacks keeps all four reserved tracker entries busy. Claimed recall writebacks never get an entry, the recall lines stay full, the next victim recall cannot send its messages for dirty granules, and reads that need its way replay forever.
     - medium
     - Of the four entries reserved for writebacks and Evicts, one is reserved further for claimed recall and atomic-unit writebacks. These never wait behind another request, so the entry always frees.
     - Tracker unit test (the last free entry is kept for claimed writebacks, checked by its assertions) and top-level ``review_saturation``: 60 read-class requests open at once, slice writebacks and dirty recall claims in the same run, and everything completes with memory correct.
   * - R2-5
     - Snoops arrive one per cycle for regions of one directory slice. Snoop lookups win its arbiter every cycle, a completion update never issues, the fill never reaches its slice and the read's CompAck is never sent.
     - medium
     - A state update, request check, recall operation, scrub or injection read that has waited ``STARVE_LIMIT`` (16) cycles at its arbiter makes the agent withhold all RXSNP credit returns until it has been served. Snoops then stop within eight more. Every snoop is answered within a bound when the slices answer within ``R``, now ``2R + 1032`` cycles (R3-2).
     - Directory slice unit test (starvation raises ``o_starve``), fabric port unit test (snoops stop within eight once a slice starves) and the Rumur arbiter model.
   * - R2-6
     - With one request per granule per slice, eight slices issuing atomics to one address have at most eight outstanding. With a round trip of about 16 cycles through ingress, admission, execution and the response, that is at most one atomic every two cycles, and any bubble misses the target.
     - medium
     - A slice may have several atomics to one granule outstanding, at most four per slice, and the agent executes them in port order.
     - Top-level ``atomic_port_order`` (four atomics per slice to one granule, port order kept) and ``perf_atomic_rate`` (1.00 results per cycle against 0.5, ``make test``).
   * - R3-1
     - Slice 0 reads A shared and then holds ``i_srsp_ready`` low for 5,000 cycles, which no slice rule forbids. CompAck has left at the hand-off, so the home sends SnpUnique A for a CPU store, and the agent holds it on the unaccepted fill. The snoop timer runs from the RXSNP flit and fires after about 4,096 cycles at its reset value. The agent answers SnpRespData I with every word poisoned and records A as I, and slice 0 then accepts the fill and holds A in S untracked. With CompAck after the acceptance, the same backpressure only kept the snoop at the home. The proposal also left the specification saying that the two virtual channels never wait on each other and that a snoop waits only on slice answers, atomic lines and arbitration.
     - medium
     - The snoop timer is paused while the snoop is held for an unaccepted response, in the way a recall timer starts only when its message is valid. The statements on the virtual channels and on the resources of the snoop path now name the wait on the slice's acceptance, and the snoop answer table points to the hold. Whether the requirement that every snoop is answered within a stated bound once the slices respond may count their acceptance of responses is for the requirements to settle.
     - Top-level ``review_held_fill_snoop_timer`` (a fill held 5,000 cycles while the home snoops its granule, no snoop timeout) and ``model_cex_9`` (the same for 300 cycles). Snoop engine unit test (forwards held three to eight times on ``DRES_HOLD_RSP`` under a timeout of three ticks, none timing out) and directory slice unit test (the hold result, directed and random).
   * - R3-2
     - The proposed term for a snoop held on a response is 128 cycles, from eight cycles per beat and one lookup retry. Take four data responses queued at the held snoop's port, every port busy and the fabric port reading the line buffer each cycle for TXDAT. Each of the eight reads up to the fill's last beat waits up to 16 cycles, because the crossbar's read port serves eight ports and loses every second bank conflict to the fabric port. A second beat can also wait for the free of the previous response's line. The four responses take up to 132 cycles, the done report up to 17 more in its two-deep queue, and the held snoop's next decision follows after the lookup in flight, the 16-cycle retry delay, up to 62 cycles in the lookup queue and the lookup. That is about 240 cycles, so the sum exceeds ``T`` = 384 + R and the bound ``2R + 776`` is not shown.
     - medium
     - The term is budgeted at 256 cycles, ``T`` becomes 512 + R and the bound ``2R + 1032``. The count assumes that every other queued snoop is looked up once before the held one. The snoop engine picks the lowest queued index, which does not ensure that, and this stays open.
     - The top-level tests check ``2R + 1032`` in the runs that keep the bound's assumptions. No test builds the worst case of the term.
   * - R3-3
     - Slice 0 owns A, sends an atomic to A and is slow to accept its ``SRSP_ATOMIC``. Meanwhile region R, which holds A, enters uncorrectable-error recovery, and its recall message for A goes to slice 0. The proposed slice rule forbids any snoop or recall message while "a response for that granule" waits at that slice, but the tracker field that holds recall messages, and now snoops, covers only tracker responses. A testbench written from the rule flags this run, and an agent built to the rule would hold snoops on atomic results that the answer bound does not count.
     - low
     - The rule names ``SRSP_DATA``, ``SRSP_COMP`` and ``SRSP_WB_COMP`` and states that one-flit atomic, fence and error responses hold no message.
     - Top-level ``review_atomic_result_recall``: the recall message goes out and ``UE_DONE`` rises while ``SRSP_ATOMIC`` waits at its port. The reference model holds snoop and recall messages on ``SRSP_DATA``, ``SRSP_COMP`` and ``SRSP_WB_COMP`` only. In the RTL only tracker responses take a response slot.
   * - R3-4
     - ``TRK_TIMEOUT`` is 7, so the timer fires 96 to 128 cycles after the TXREQ flit. The home answers ReadShared A after 96 cycles with beat 0 and sends beat 1 thirty cycles later, interleaved with other beats as the specification allows. The timer, which the proposal runs to the last beat, fires while the update started on beat 0 is in P1, or while it replays because A's region is under recall. The slice gets ``SRSP_DATA`` I poisoned, P3 then records A in S at slice 0, which the proposed timeout row allows only for a timeout after the update, and the update's done result loads a second ``SRSP_DATA`` for a request the slice has completed.
     - medium
     - The read's timer stops at its first CompData beat, where the completion update starts. The second beat can then be lost only to a fatal header parity error. The timeout row keeps its former wording.
     - Top-level ``review_timeout_first_beat``: beat 0 before the firing window and beat 1 after it. The RTL stops the timer when the fabric port writes the first beat into the fill line, and the completion update still starts after both beats. The fabric port unit test checks that the first-beat report comes once per fill and before the fill report.
   * - R3-5
     - Slice 0 reads A shared, the fill waits at port 0 and CompAck leaves. A scrub finds an uncorrectable state error in region R, which holds A, and the recall of R holds its message for A on the fill. The home sends SnpUnique A, which a region under recovery forwards, and the proposal holds it on the same fill. Slice 0 accepts the fill and both are released by the same done report. The recall engine samples the snoop engine one or more cycles before it commits, while the snoop is still being looked up, and the snoop's lookup reads the recall message as unsent, so ``SSNP_RECALL`` and ``SSNP_UNIQUE`` for A both go to slice 0. Two messages for one granule are then outstanding at the slice, against the agent's slice rule, and the slice's answers are unspecified. The same window exists in the present RTL whenever a snoop to a region under recovery meets the recall's commit of its granule, and it widens while the commit waits for the message register. The proposal makes it likely by parking both on one slot.
     - medium
     - The recall engine asks the snoop engine in the cycle it commits a message and counts a snoop of the granule that is still being looked up as well as one forwarded. A lookup that starts after the commit reads the message as sent. The note's claim that no hold condition of a recall arises anew once its entry exists is corrected for regions under recovery.
     - Top-level ``review_ue_held_fill_snoop``: an uncorrectable error injected while a fill waits at its slice, and a snoop of the same granule. The window of the earlier RTL shows in ``ras_ue_dirty`` (known failure R8). The recall engine unit test passes with the check moved to the commit cycle, but its snoop model does not time the check.

Floating-point atomics
----------------------

The plan's section on floating-point atomics was reviewed before its RTL by a reviewer who had no part in it and who had the requirements and the whole plan. The reviewer traced forwarding on one word across float and integer operations and both halves, the IEEE corner rules, the fence point, the atomic rate (one float add on a word every second cycle, met with no margin) and the adder's two stages, and found them sound. Three faults were shown. FP-1 and FP-3 were already handled by the RTL of release 1.0 but missing from the plan. FP-2 is new with the later write stage. No requirement was eased.

.. list-table::
   :header-rows: 1
   :widths: 6 32 6 32 24

   * - ID
     - Failing case
     - Sev
     - Fix
     - Covering test or run
   * - FP-1
     - Word X of granule G has gone far. Slice 2 reads G shared between two far adds, the second add is sent while slice 2 keeps its copy, and its later load returns the value before the add. With slice 2 holding G dirty, the home adds to stale memory and the sum is lost at the writeback.
     - high
     - The check of a far atomic recalls the granule from its owning slice, as the check of an acquisition does. This was built in release 1.0 and is now stated for the float codes too.
     - Top-level ``atomic_float_far_shared`` and ``atomic_float_far_dirty``: far float add, minimum and maximum to a granule that a slice holds shared and one it holds dirty, checked by the reference model and the final-memory compare.
   * - FP-2
     - Three held lines keep issue busy every cycle, so a fill of a fourth line never gets its two writes, CompAck is withheld, and a snoop waiting for a copy out of a held line waits on request work. If the fill wins instead, an issued operation loses its write.
     - medium
     - Fills and copies keep priority over issue at the line RAM. Issue stops early enough that no operation's write meets a fill's write, and the snoop answer bound counts those cycles.
     - Atomic unit testbench (``test-atomic-unit``), its fill and copy case: a fill and a snoop copy while three other held lines issue every cycle with float adds in flight, the filled line held within 16 cycles of its second beat and the copy done within 32 cycles of the snoop. Top level: the snoop answer bound checked in ``atomic_random_cpu``, ``atomic_random_retry_snoop``, ``atomic_retry_snoop`` and the float tests.
   * - FP-3
     - A write that ends in a slice protocol error (an atomic with an unused code, a writeback on the wrong port) is never performed, so the next release of its stream hangs.
     - medium
     - Such a write leaves its epoch when the error is reported. This was built in release 1.0 and is now stated in the plan.
     - Top-level ``atomic_reserved_release``: atomics with codes 13, 14 and 15 and a wrong-port writeback on one stream, then a system-scope release on that stream completes.
