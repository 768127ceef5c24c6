Unit interfaces
===============

The units talk over point-to-point channels whose payloads are the structs of
``rpf_core_pkg``. Unless a channel is marked *always accepted*, it is a
valid/ready handshake: a transfer happens in a cycle where both are high, the
payload is stable while valid waits, and valid never depends on ready. An
always-accepted channel has no ready. Its receiver takes one transfer per cycle
in every state, including the cycle after reset ends.

Arrays indexed ``[NUM_DIR_SLICES]`` are per directory slice. A unit that issues
directory operations routes each one itself with ``dslice_of_granule``.

We keep every table in the unit that owns it. The directory slices read those
tables through combinational lookup ports. A lookup port takes a query driven
from a pipeline register of the asking unit and answers from the owner's
registered state in the same cycle, so the asking unit registers the answer.

Ordering point
--------------

P3 of the directory slice that owns a region is the ordering point for every
granule of that region. Each change of coherence state is decided there:
directory rows, recall entries and their claims, writeback claims, and the
outcome of every request check. P3 drives its side effects (``o_trk_cmd``,
``o_rcl_alloc``, ``o_rcl_cmd``) and its result combinationally from the P3
stage registers. The receiving unit applies them at the clock edge that ends
the P3 cycle. An operation that reaches P2 in the same cycle therefore reads
the other units' tables before that change, and the directory slice merges
the P3 change into the P2 lookup result itself (the bypass). No other unit
needs a bypass.

Changes that are not decided at P3 (a DBIDResp, a slice accepting a response,
a message leaving for a slice) are ordered by the protocol rules stated with
each flow in the specification, not by the pipeline.

Directory operations
--------------------

Each op carries a ``tag`` that its source uses to match the result (tracker
entry, snoop tracker or recall entry). Results come back at P3 on the
source's own result valid, one result per directory slice per cycle.

.. list-table::
   :header-rows: 1

   * - op
     - source and P0 class
     - decision at P3
   * - ``DOP_SNP_LOOKUP``
     - snoop engine, snoop lookup
     - ``DRES_ANSWER_DIR`` when the region misses or the granule is I, no
       recall entry holds it and no claim exists; ``DRES_TAKE_DATA`` with the
       line when a checked writeback before DBIDResp or a recall claim holds
       the data (side effect ``TCMD_WB_TAKEN`` or ``RCMD_TAKEN``);
       ``DRES_WAIT`` while the granule's recall message is issued or an
       orphan claim of it is on its way to the tracker;
       ``DRES_HOLD_RSP`` when the snoop would be forwarded while the tracker
       shows ``rsp_unaccepted`` for the granule; otherwise ``DRES_FORWARD``
       with the slice snoop opcode, plus
       ``TCMD_MARK_LOST`` when the snoop invalidates and the granule has an
       upgrade in the tracker. In a region under uncorrectable-error
       recovery the snoop waits only while the granule's recall message is
       issued and its outcome not yet applied, and is forwarded otherwise.
   * - ``DOP_SNP_OUTCOME``
     - snoop engine, state update
     - writes the state the slice kept (S or I), or, when a live recall
       entry holds the granule above that state, ``RCMD_GONE_CLEAN`` for I
       and ``RCMD_SET_SHARED`` for S;
       ``DRES_DONE``. When the slice kept I and the granule has an upgrade
       in the tracker, also ``TCMD_MARK_LOST``, even for an upgrade admitted
       after the snoop's lookup and even when the outcome replays. A dirty
       answer that meets a claimed writeback of the granule sends
       ``TCMD_WB_SUPERSEDED``, so that writeback's WriteData is marked
       invalid. No run reaches this since writeback checks wait while a
       snoop of their granule is forwarded
   * - ``DOP_CHECK``
     - tracker, request check
     - see the next table
   * - ``DOP_COMPLETE``
     - tracker, state update
     - sets the granted state, allocating the region on a miss. The victim
       is an invalid way, else the registered minimum-count way; a valid
       victim needs ``i_rcl_slot_avail`` and is sent on ``o_rcl_alloc``.
       A granule that a recall entry covers (any granule of a region under
       a region recall, or the granule of a granule recall) gives
       ``DRES_REPLAY``, except a CleanUnique's grant, which is applied with
       ``RCMD_SET_UNIQUE``. No recall slot
       also gives ``DRES_REPLAY``.
   * - ``DOP_RCL_OUTCOME``
     - recall engine, state update
     - ``RCMD_CLAIM`` for dirty data, ``RCMD_GONE_CLEAN`` for a clean
       answer, ``RCMD_DISCARD`` for dirty data of a granule that a
       writeback or snoop already took; ``DRES_DONE``
   * - ``DOP_RCL_RELEASE``
     - recall engine, recall op
     - ``RCMD_RELEASE``; an uncorrectable way is rewritten invalid
   * - ``DOP_SCRUB``
     - RAS unit (scrub walk and the reads around an injection), free slots
       only
     - reads the set, corrects and writes back single-bit errors

Request checks at P3:

.. list-table::
   :header-rows: 1

   * - request
     - result
   * - ReadShared, ReadUnique
     - ``DRES_WAIT`` while a recall claim holds the granule's data or the
       recall message for the granule is issued and its outcome not yet
       applied, else ``DRES_DONE``
   * - CleanUnique
     - ``DRES_CONVERT`` when a recall entry holds the granule or the
       directory no longer shows it S, else ``DRES_DONE``
   * - WriteBackFull
     - ``DRES_WAIT`` while the snoop engine shows a snoop of the granule
       between its lookup and its outcome, else ``DRES_DONE`` and the granule
       set I when the directory shows it U, or ``RCMD_CLAIM_BY_WB`` when a
       recall entry holds it U unanswered (``DRES_WAIT`` under
       uncorrectable-error recovery); ``DRES_WB_TAKEN`` with
       ``RCMD_GONE_CLEAN`` when a live recall entry holds it S; ``DRES_WAIT``
       while a claimed writeback of the granule is between its DBIDResp and
       its Comp; otherwise ``DRES_WB_TAKEN``, with the granule set I when the
       directory shows it S, and ``TCMD_WB_INHERITED`` and the claim's line
       when a recall claim or a claimed writeback in the tracker holds the
       data
   * - Evict
     - ``DRES_WAIT`` as for WriteBackFull, else the granule set I (or
       ``RCMD_GONE_CLEAN``); ``DRES_EVICT_DONE``
   * - acquisition, far atomic
     - ``DRES_WAIT`` while a recall entry or claim covers the granule or the
       region is uncorrectable, and with a granule recall when the directory
       shows the granule present, else ``DRES_DONE``

A region whose last present granule leaves is invalidated at the same P3.

P0 priority: snoop lookups, then the three update sources in round robin,
then request checks, then recall ops, then scrub. A non-snoop source that has
waited ``cfg.starve_limit`` cycles (0 counts as 1) raises ``o_starve`` until it
is served, and the fabric port withholds an RXSNP credit for it. The count is
compared with the limit a cycle ahead, so a new limit applies from the second
cycle after its write. While any
source starves, the slots that snoops leave go to the starving sources only,
the one that has waited longest first. An age matrix of the six sources keeps
that order: a source whose wait counter is zero has just started to wait and
is younger than every source already waiting, and sources that start in the
same cycle are ordered by index. A request is then served within the limit
plus 13 cycles (eight snoops and the five other sources), which the ``dir_arb``
proof of ``make formal`` shows for every limit.

The slice is built from ``rpf_dir_arb`` (P0), ``rpf_dir_view`` (P1 and P2: row
merge, decode, victim and the table lookups with their P2 merge),
``rpf_dir_decide`` (the P3 decision), ``rpf_dir_write`` (the P3 row write,
injection and initialisation writes) and ``rpf_dir_ras`` (uncorrectable ways,
quarantine and error reports). ``rpf_dir_slice`` holds the RAM, the stage
registers and the side effects. Inside the view, ``rpf_dir_way_dec`` decodes
the three codewords of each way, ``rpf_plru`` keeps the 7-bit tree of every
set in flops, and two ``rpf_dir_victim`` instances choose the victim from
the row that P3 will leave and from the row as read. ``rpf_dir_write``
encodes each written way with ``rpf_dir_way_enc``.

Units
-----

``rpf_line_buffer``
   96 lines of two beats in two 1R1W banks, bank by beat. One allocation
   port per class (``o_alloc_ready``, ``o_alloc_line``, ``i_alloc``), with
   a distinct line offered to each class. Fill and writeback lines come from
   the shared pool; ``LB_SNOOP_RESERVE`` lines can only go to snoops and
   ``LB_RECALL_RESERVE`` only to recalls, beyond which those classes also
   use the pool. ``LB_FREE_PORTS`` free ports. Two write ports and two read
   ports (``LB_PORT_FABRIC``, ``LB_PORT_XBAR``), valid/ready, one beat
   each; read data arrives in the cycle after the accepted request, always
   accepted.

``rpf_fabric_port``
   Fabric pins, link credits, RX buffers with parity checks, TX arbitration
   and parity generation, the Retry bank. Toward the tracker: request
   (``trk_txreq_t``), CompAck (dbid and entry, with a report of the entry in the cycle
   the flit is on TXRSP, after which the tracker frees the entry), write data (``fab_wdata_t``; the port
   reads both beats and frees the line when asked), RXRSP (always accepted,
   ``trk_rxrsp_t``, RetryAck included so the tracker marks the entry held),
   fill done (always accepted, ``trk_rxdat_t``, after both beats are in the
   line), the first beat of each fill in its line (always accepted, the
   entry), a combinational lookup of the fill line by entry, and the reissue
   channel (always accepted: a PCrdGrant named this held entry, which the
   tracker must send again with ``reissue`` set). Toward the snoop engine:
   snoop requests, responses without data (``from_dir`` selects the top
   TXRSP priority) and responses with data (``snp_txdat_t``). Toward the
   line buffer: RXDAT writes, TXDAT reads, one free port. Inputs
   ``i_dir_starve`` and ``i_init_done``. ``rpf_fab_rx`` holds the RXSNP and
   RXRSP buffers and ``rpf_fab_rxdat`` the RXDAT buffer, each giving its
   credits through an ``rpf_fab_rx_credit``. ``rpf_fab_txreq``,
   ``rpf_fab_txrsp`` and ``rpf_fab_txdat`` drive the TX channels, each
   spending the home's credits through an ``rpf_fab_tx_credit``.
   ``rpf_retry_bank`` holds the requests under Retry and the banked grants,
   and ``rpf_fab_err`` reports the port's error records one a cycle.

``rpf_slice_xbar``
   Slice pins. Ingress queues per port, the owning-port check, writeback
   data written to writeback-class lines at ingress, admission of one
   request per cycle in round robin with per-port order kept, response
   egress (``trk_rsp_t``, with fill beats read from the line buffer), the
   ``rsp_done`` report when a slice accepts the last beat (it returns the
   ``entry`` field of the response, which the tracker fills with a response
   slot), snoop egress for
   the snoop and recall engines (snoops first), and snoop-response ingress
   with dirty beats written to the line that the message's owner names
   through a combinational lookup by message id. Admission offers coherent
   requests only when the tracker shows a free entry of the request's class
   (``i_trk_adm_ready_read`` or ``i_trk_adm_ready_wb``). Each port has its
   ``rpf_xbar_ingress``, ``rpf_xbar_egress`` and ``rpf_xbar_snp_port``.
   The ingress tests an atomic's operation code with one package function
   (``aop_is_known``), for the port's count of outstanding atomics and for
   the reserved-code error alike.
   ``rpf_xbar_stamp`` gives the fence stamps, ``rpf_xbar_admit`` admits the
   queue heads, ``rpf_xbar_lb`` arbitrates the line-buffer allocation, write,
   read and free ports, and ``rpf_xbar_report`` the done reports, error
   events, line lookups and engine reports. The error events of the eight
   ingress ports and the eight snoop-response ports wait in their ports and
   leave for the register file one a cycle, oldest first. An age matrix
   orders the events that arrive in one cycle by type code, then slice port,
   with the ingress port ahead of the snoop port of the same slice, so the
   first event to reach the first-error capture is the one that the
   specification names.

``rpf_req_tracker``
   64 entries, per-granule chains, request checks and completion updates
   toward the directory slices, the fabric transactions, the slice
   responses, timeouts, and lookup ports (``trk_cam_t``) for the directory
   slices and the recall engine. It takes claimed recall writebacks
   (``rcl_wb_t``) into the writeback class and puts each at the head of its
   granule's chain. ``i_rcl_lost`` marks a CleanUnique that a recall is
   about to take. Each slice response takes one of 32 response slots until
   the crossbar reports it accepted, and ``rsp_unaccepted`` covers the
   slots. Each entry is an ``rpf_trk_entry``, and every output register is
   an ``rpf_trk_issue``, which chooses in round robin and takes the next
   requester when its first choice is dropped late. The TXREQ register
   drops an entry whose granule a claimed writeback joins in that cycle.
   ``rpf_trk_admit`` admits slice requests and
   claimed writebacks into free entries and granule chains, ``rpf_trk_rx``
   decodes fabric responses and directory results for the entries and
   raises the atomic timeouts and error events, and ``rpf_trk_dirop`` holds
   the check and update registers of each directory slice with the fill
   bypass. ``rpf_trk_txreq`` holds the TXREQ register with the direct send
   of clean reads and the far atomics, ``rpf_trk_rsp`` the slice responses
   with their slots and the CompAck register, ``rpf_trk_fence`` the fence
   stamps and ``rpf_trk_cam`` the granule lookups. The top keeps the entry
   array, the chain links, the write data and line frees, and the lookup
   ports.

``rpf_snoop_engine``
   32 trackers. Lookups and outcomes toward the directory slices, messages
   to the owning slice, snoop-class lines, the response to the home, a
   lookup port telling the recall engine that a snoop for a granule is open,
   from its lookup until its outcome is applied, a lookup port per directory
   slice that shows a snoop of a granule from its lookup to its outcome, or
   until the last beat of its data answer is on the link, and
   the combinational line lookup for the xbar. The tracker table, its
   timers, the lookup and outcome registers and the recall and directory
   slice lookups stay in the unit. ``rpf_snp_send`` picks the snoop lines,
   returns them to the line buffer and sends the slice messages,
   ``rpf_snp_answer`` sends the answers on TXRSP and TXDAT and raises the
   error and event reports, and ``rpf_snp_fence`` carries the fence stamps
   of taken writebacks beside the TXDAT answer.

``rpf_recall_engine``
   16 entries with one slot kept free per directory slice. Allocation from
   P3 (always accepted while ``o_slot_avail`` of that slice is high),
   commands from P3, outcome updates and releases toward the directory
   slices, recall messages, recall-class lines, claims handed to the
   tracker, and lookup ports (``rcl_cam_t``) for the directory slices. The
   lookup shows a granule's message as sent from its commit until the
   outcome's command is applied at P3. A dirty answer waits in its line
   over that time without showing as claimed, so reads, and snoops of a
   region under uncorrectable-error recovery, wait on the flag. For recall
   timeouts it watches the slice snoop and snoop-response pins, and
   writes poisoned data into the reserved line of a timed-out granule on the
   crossbar's line-buffer write port, behind the crossbar and the atomic
   unit until a beat has waited 8 cycles and ahead of them after that.
   The unit's top decodes the slice answers and frees the lines whose data
   is no longer wanted. ``rpf_rcl_entries`` holds the entry table and the
   next state of every granule, ``rpf_rcl_commands`` decodes the slices'
   commands per slice and per entry, and ``rpf_rcl_slots`` keeps the slot
   reserve and a ring of the free entries, handed out in the order of their
   release. An allocation that the slot reserve did not allow is outside
   the contract, and with the ring empty it would take a live entry
   (``a_alloc_avail`` checks it in simulation). ``rpf_rcl_issue`` sends the recall
   messages after the tracker and snoop lookups, ``rpf_rcl_outcome`` and
   ``rpf_rcl_release`` queue the outcome and release ops, ``rpf_rcl_lines``
   keeps the recall-class lines, the claims and their hand-off to the
   tracker, ``rpf_rcl_cam`` answers the slices' lookups, ``rpf_rcl_timers``
   runs the recall timeouts and writes their poisoned data, and
   ``rpf_rcl_errors`` records bad answers and timeouts.

Both engines check each slice answer again behind the crossbar. The
crossbar drops an answer with an unknown ID and turns a kept state that the
message does not allow into I, so those two checks of the engines do not fire
in practice. What remains is a dirty answer to a message sent without a line
(a snoop of a granule the directory shows S, or a recall message for a
granule that its entry holds S). The engine reports it as slice protocol
error 10 with its own unit code (4 or 5), instance 0 and the granule's
address, and takes the answer as clean. Its line lookup answers a line
beyond the line buffer for such a message, and the crossbar's snoop port
then takes the two beats without writing them.

``rpf_atomic_unit``
   64 lines of one granule each, held unique. Admission of atomics from the
   crossbar, per-line queues in admission order, the ALU with result
   forwarding, acquisitions and far atomics through the tracker, the copy of
   a given-up line into the line buffer, claimed writebacks, a lookup port
   (``atm_cam_t``) for the directory slices and commands from P3. See
   `Atomic unit channels`_.

``rpf_fence_engine``
   Outstanding writes per stream and epoch (16 streams, 8 epochs, 8-bit
   counters) and a ring of four open fences per stream. From the crossbar it
   takes the writes and fences of each port's handshake one cycle late, and the
   fence requests at admission (``o_adm_ready`` is always high). It raises
   ``o_write_block`` for a stream while one of its counts is above 231.
   Performed writes arrive as stamps on five always-accepted inputs, one a
   cycle each: the crossbar (writes withdrawn by a protocol error), the
   tracker, the snoop engine, the atomic unit and the fabric port's TXDAT.
   Completions leave as one-flit ``SRSP_FENCE`` responses (``srsp_short_t``)
   toward the crossbar. An eight-deep queue per port keeps the stream of each
   ``SRSP_FENCE`` until its slice accepts it (``i_taken``), and
   ``o_done_valid`` with ``o_done_stream`` then tells the crossbar that the
   stream has a free slot again.

``rpf_ras``
   Per directory slice a ``dir_ras_t`` from the slice and a ``ras_dir_t``
   back. The slice takes a scrub read (``scrub_valid``, ``scrub_set``,
   always from a register) with ``scrub_ready`` at P0, reports the
   corrupting write of an injection with ``inj_land``, and at P3 looks up
   the queued ways of its set (``ue_lookup_set`` to ``ue_known``, answered
   combinationally from registers), inserts a new uncorrectable way unless
   ``ue_full``, hands off ``ue_pending`` to the recall engine and reports
   every way rewritten invalid with ``ue_release``. Toward the register
   file: the injection request and its completion, ``UE_BUSY`` and the
   ``UE_DONE`` pulse. Each directory slice has its own ``rpf_ras_scrub``
   (walk pointer, pending scrub read and injection reads), and
   ``rpf_ras_ue_queue`` holds the eight regions under recovery.

``rpf_regs``
   APB4 completer, configuration, interrupt, first-error capture and
   counters. It takes one ``err_event_t`` per reporting unit and directory
   slice, an ``err_ext_t`` per slice with the codeword and the second tag
   syndrome, and counter pulses, with one pulse per slice for the
   directory counters. The fabric port's poison record that goes with a data
   parity error of the same beat arrives as a tenth ``err_event_t``.

Directory slice details
-----------------------

These rules refine the tables above and bind the units that read the
directory's results.

- A way is laid out as the state codeword in bits 71:0, tag copy 0 in
  109:72 and tag copy 1 in 147:110. The tag codeword's data is the valid
  bit above the tag.
- The victim is the way with the lowest valid bit and present count. Ties
  go down the pseudo-LRU tree. Only a completion that writes a way moves
  the pseudo-LRU.
- An allocation replays while its set holds a way with a corrected or
  uncorrectable error, or when the operation just ahead corrected that set,
  so the victim never comes from data still being repaired.
- An uncorrectable way waits in the RAS unit's queue until a recall slot
  takes it, in a cycle whose P3 allocates nothing. Until then its
  region forwards snoops, makes writeback and Evict checks wait, and
  replays completions.
- When the P3 just ahead has handed a region to the recall engine, the
  new entry's number is not yet known at P2. Checks of that region get
  ``DRES_WAIT`` and updates, snoop outcomes included, get ``DRES_REPLAY``.
  Every source must therefore accept a replay on any update.
- A WriteBackFull check carries its writeback line in ``op.line``, which the
  bypass needs. A CleanUnique that went as ReadUnique completes with
  ``DREQ_READ_UNIQUE``.
- Every snoop to a quarantined set forwards, a hit in a sound way
  included. A miss in such a set is treated as all granules unique:
  writebacks are done, CleanUnique converts, completions are done without
  allocating. The fatal report carries address zero.
- A result's ``state`` is the granule's state before the operation, the
  higher of the hit way's state and the state that the recall lookup gives.
  A granule entry's state therefore shows beside a way that holds the
  granule I. An uncorrectable way and a miss in a quarantined set give U.
  The snoop engine reserves a data line for a forwarded snoop whose result
  shows U or ``ue``, and under ``EVICT_TO_HOME`` the tracker sends an Evict
  to the home when its result shows S or U.
- A dirty recall outcome is claimed only when the recall entry still holds
  the granule unique and unclaimed and the tracker holds no writeback claim
  for it. A snoop outcome writes the kept state only while the directory
  still shows the granule present.
- A claim can outlive the release of its recall entry until a snoop takes
  it or the tracker takes its writeback. The lookup then still hits, but
  ``live`` is low and ``entry`` names nothing. Only a hit with ``live`` high
  may lead to a command that names an entry (``RCMD_GONE_CLEAN`` from a
  snoop outcome, a writeback or an Evict, ``RCMD_SET_SHARED`` from a snoop
  outcome, ``RCMD_CLAIM_BY_WB``, ``RCMD_SET_UNIQUE``). A
  completion that meets a claim without a live entry replays, and a snoop
  takes such a claim with ``RCMD_TAKEN``, which the recall engine finds by
  granule.
- The lookup's ``orphan`` flag marks such a claim, held or on its way to the
  tracker, also when a new recall entry holds the region again. The state
  and message flag are then the new entry's own, so a command that names the
  new entry follows that entry alone. Beside a live entry, an orphan claim
  makes snoops and reads wait while it is on its way, a writeback inherit its
  stamp, a dirty recall answer be discarded, and a completion replay.
- The recall lookup must follow these rules after a command, and the slice
  applies the same rules in its P2 merge:

  .. list-table::
     :header-rows: 1

     * - command
       - effect on the granule's lookup fields
     * - ``RCMD_GONE_CLEAN``
       - state I, and the message flag cleared when it came from a recall
         outcome
     * - ``RCMD_CLAIM``
       - claimed with the line, state I, message flag cleared
     * - ``RCMD_CLAIM_BY_WB``
       - state I
     * - ``RCMD_DISCARD``
       - message flag cleared
     * - ``RCMD_SET_UNIQUE``
       - state U
     * - ``RCMD_SET_SHARED``
       - state S
     * - ``RCMD_TAKEN``
       - claim and ``orphan`` cleared. A claim without a live entry still
         hits for the op right behind, and a writeback checked there passes
         its stamp to no claim, because the snoop's data carries the write
     * - ``RCMD_RELEASE``
       - the released entry's hit cleared, and ``live`` low unless the other
         entry still covers the granule. A claim not yet taken still shows
         as hit and claimed with its line until its ``RCMD_TAKEN`` or its
         hand-off to the tracker
     * - allocation at P3
       - hit and ``live``, with the state the allocation carries

- The check of an atomic acquisition or far atomic waits while any recall
  entry or claim covers its granule, or the region is under
  uncorrectable-error recovery. When the directory shows the owning slice
  holding the granule, the check writes the granule I and allocates a
  granule entry (``single`` set in ``rcl_alloc_t``, ``gidx`` the granule,
  ``gstates`` holding that granule's state alone). This needs
  ``i_rcl_slot_avail``, and the check waits without it. The acquisition
  gets ``DRES_WAIT`` and checks again later, behind any claimed writeback
  the recall hands to the tracker. Other granules of the region keep their
  state and are checked and completed as usual.
- The recall lookup carries two hits, ``region`` for the region entry and
  ``single`` for a granule entry of the granule looked up, each with its
  entry, state, message flag and ``ue``, and the claim fields. At most one
  of each can match. The recall engine leaves the combined fields
  (``hit``, ``entry``, ``gstate``, ``msg_sent``, ``ue``, ``live``) zero. The
  P2 merge works on the two hits and forms the combined fields afterwards
  (``rcl_cam_combine``), from the granule entry when it hits and from the
  region entry otherwise, which holds such a granule I and idle: a P3 release clears the hit
  whose entry it names, and turns the claim into an orphan only when that
  entry was the one describing the granule. A P3 allocation of a region
  entry beside a granule entry of the granule shows I and is not fresh.
- The atomic unit's lookup comes first at P3. A snoop lookup that finds a
  held line gets ``DRES_WAIT`` with ``ACMD_SNOOP``, or ``DRES_TAKE_DATA``
  with the line's ``data_line`` and ``ACMD_TAKEN`` once the line is
  surrendered. A slice request's check that finds a held line gets
  ``DRES_WAIT`` with ``ACMD_WRITEBACK``. An ``ACMD_TAKEN`` at P3 clears the
  lookup of the operation at P2 behind it.

Atomic unit channels
--------------------

The unit keeps up to 64 lines, each one granule, and up to 32 queued atomics
(four per slice port, which the crossbar enforces). Line data sits in a
64-line RAM, tags and line states in flops. An atomic that hits a line joins
that line's queue. One that misses takes a free line, which the unit then
acquires with a ReadUnique through the tracker. A line is held from the
cycle its second fill beat is in the RAM until it is given up. Queued
atomics of held lines execute one per cycle over all lines, each line in
admission order, and the result of one atomic is forwarded to the next on
the same word, so a line can run an atomic every cycle. The exception is an
atomic on the 64-bit word of a float add issued in the cycle before, which
waits one cycle while other words and lines go on issuing. A float add on one
word therefore runs every second cycle at best.

The ports below are grouped by the unit they face. "Always accepted" means
the unit has no ready for the channel and takes one transfer per cycle in
every state. On every valid/ready output, valid does not depend on ready.

.. list-table::
   :header-rows: 1
   :widths: 22 6 22 16 34

   * - port
     - dir
     - type
     - handshake
     - timing and rules
   * - ``i_adm_valid``, ``o_adm_ready``, ``i_adm``
     - in
     - ``rpf_xbar_pkg::xbar_adm_t``
     - valid/ready
     - ``o_adm_ready`` is high when an atomic slot and a free line are both
       available, and depends on neither ``i_adm_valid`` nor ``i_adm``. Low
       in the cycle after reset
   * - ``o_rsp_valid``, ``i_rsp_ready``, ``o_rsp``
     - out
     - ``srsp_short_t``
     - valid/ready
     - one ``SRSP_ATOMIC`` per atomic. Results of one granule leave in
       admission order. Results of different granules leave in any order.
       A result leaves no earlier than the cycle of its atomic's RAM write.
       The earliest result is five cycles after the admission handshake of
       an atomic whose line is held and idle (``make test-atm-unit``)
   * - ``o_acq_valid``, ``i_acq_ready``, ``o_acq``
     - out
     - ``atm_acq_t``
     - valid/ready
     - a ReadUnique for ``o_acq.granule`` on behalf of line ``o_acq.line``.
       At most one per line outstanding
   * - ``o_acq_pending``
     - out
     - level
     -
     - high from the cycle after an atomic's admission until its
       acquisition, if any, has been offered on ``o_acq``, and while any
       line waits to acquire. The crossbar admits no slice request to the
       tracker while it is high, so an acquisition joins its granule's chain
       ahead of every slice request admitted after its atomic. Driven from a
       register that is set a cycle ahead from the next line states
   * - ``i_acq_fill_line``
     - in
     - ``line_id_t``
     - with the ``o_acq`` transfer
     - the fill line the tracker reserved for the acquisition
   * - ``i_fill_valid``, ``i_fill``
     - in
     - ``lb_wr_t``
     - always accepted
     - every beat that the fabric port writes into the line buffer. The unit
       keeps the beats whose line is the fill line of an outstanding
       acquisition, in either order
   * - ``o_exec_valid``, ``o_exec_line``
     - out
     - ``atm_line_t``
     - always accepted
     - once per acquisition, in the cycle after the first atomic on the
       line has executed. The tracker then sends the acquisition's CompAck
   * - ``o_far_valid``, ``i_far_ready``, ``o_far``
     - out
     - ``atm_far_t``
     - valid/ready
     - a far atomic for line ``o_far.line``, entering the tracker on the
       acquisitions' channel. At most one per line outstanding, and never in
       the same cycle as ``o_acq_valid``. Only ``line`` and the granule of
       ``addr`` are driven, the other fields are zero
   * - ``i_far_lookup_line``, ``o_far_lookup``
     - in, out
     - ``atm_line_t``, ``atm_far_t``
     - lookup
     - registered. ``o_far_lookup`` holds the fields of the far atomic at
       the head of the line's queue in the cycle after the line is given.
       The tracker gives the line of the flit in its TXREQ register, holds
       a far flit there for one cycle after it loads, and puts the fields in
       every TXREQ flit it sends for the far atomic, reissues included
   * - ``i_far_comp_valid``, ``i_far_comp``
     - in
     - ``atm_far_comp_t``
     - always accepted
     - the home's Comp of the far atomic of ``i_far_comp.line``, with the
       old value. Never sent for a far atomic whose tracker entry timed out
   * - ``i_tmo_valid``, ``i_tmo_line``
     - in
     - ``atm_line_t``
     - always accepted
     - the tracker entry of the line's acquisition or far atomic timed out
   * - ``i_cam_granule[D]``, ``o_cam[D]``
     - in, out
     - ``granule_t``, ``atm_cam_t``
     - lookup
     - combinational from registered state. ``held`` while the granule's
       line is held, ``surrendered`` once its data waits in ``data_line``
       for a snoop
   * - ``i_cmd_valid[D]``, ``i_cmd[D]``
     - in
     - ``atm_cmd_t``
     - always accepted
     - P3 side effects, applied at the edge that ends P3. A command for a
       granule whose line is not held is ignored
   * - ``i_lb_snp_ready``, ``i_lb_snp_line``, ``o_lb_snp_alloc``
     - in, in, out
     - ``line_id_t``
     - allocation
     - snoop-class line for a line given up to a snoop
   * - ``i_lb_wb_ready``, ``i_lb_wb_line``, ``o_lb_wb_alloc``
     - in, in, out
     - ``line_id_t``
     - allocation
     - writeback-class line for a line written back
   * - ``o_lb_wr_valid``, ``i_lb_wr_ready``, ``o_lb_wr``
     - out
     - ``lb_wr_t``
     - valid/ready
     - beat 0 then beat 1 of a line given up
   * - ``o_wb_valid``, ``i_wb_ready``, ``o_wb``
     - out
     - ``rcl_wb_t``
     - valid/ready
     - a claimed writeback for the tracker, from a register. The line
       leaves the unit at the transfer
   * - ``o_fence_perf_valid``, ``o_fence_perf``
     - out
     - ``fence_stamp_t``
     - always accepted
     - the stamp of an atomic once it is performed: in the cycle of its RAM
       write for a near atomic, and in the same pipeline stage for an atomic
       answered by its far Comp, a timeout or a poisoned operand. Never
       later than the first cycle in which its ``SRSP_ATOMIC`` can leave
   * - ``o_evt_near``
     - out
     - pulse
     -
     - one cycle per atomic executed in the unit, with its stamp on
       ``o_fence_perf``. The tracker reports the
       first send of each far atomic's TXREQ flit for ``PERF_ATOMIC_FAR``

Giving up a line
~~~~~~~~~~~~~~~~

A line is given up to a snoop, to a slice request, or to make room. In each
case the unit stops issuing atomics on the line, waits until the ones
already in its pipeline have written the RAM, allocates a line-buffer line
and writes the two beats into it.

- **Snoop.** A snoop lookup that finds the line held gets ``DRES_WAIT`` and
  sends ``ACMD_SNOOP``. Once the beats are written, ``o_cam`` shows the line
  ``surrendered`` with ``data_line``, and the snoop's next lookup gets
  ``DRES_TAKE_DATA`` with that line and sends ``ACMD_TAKEN``. The line then
  leaves the store, or goes back to acquisition when atomics are still
  queued. That counts as a loss. A snoop that finds the line still being
  acquired is answered from the directory as it stands.
- **Slice request.** A request check that finds the line held gets
  ``DRES_WAIT`` and sends ``ACMD_WRITEBACK``. The unit offers ``o_wb`` with
  the granule and the line-buffer line, and the tracker puts that claimed
  writeback ahead of the waiting request. Queued atomics acquire the granule
  again behind the request.
- **Room.** When no line is free, the unit writes back a held line whose
  queue is empty, through ``o_wb`` as above.

Far mode
~~~~~~~~

A line keeps one loss flag. A snoop that takes the line while atomics are
queued sets it, and a second such take with the flag set puts the line in
far mode instead of acquiring again. The flag clears when the line's queue
drains in near mode and when the line is freed.

In far mode the line holds no data and shows nothing on ``o_cam``. The head
of its queue is picked like an acquisition and offered on ``o_far``. An
atomic admitted for the granule joins the same queue, so far atomics leave in
admission order, each after the ``i_far_comp`` of the one before. The Comp's
old value and poison are written over the operand in the head's slot, and
the head then goes through the execution pipeline without reading or
writing the RAM, so its ``SRSP_ATOMIC`` leaves in order with the others. A
head whose operand or compare value is poisoned is answered with data zero
and ``poison`` set when it is picked, and is never offered. Once the last
queued atomic has been answered the line is freed, so the next atomic for
the granule acquires it near again.

The tracker keeps the far atomic on an entry of the read class, with the
kind ``KIND_ATOMIC_FAR`` and no fill line. Its check is that of an
acquisition (``DREQ_ATOMIC_FAR``), so a slice that holds the granule has it
recalled and its dirty data written back before the flit is sent. The flit's
operands are read from ``o_far_lookup`` after the TXREQ register, because the
entry does not store them.

Timeouts
~~~~~~~~

The tracker reports a timed-out acquisition or far atomic on ``i_tmo_valid``
with the line, one a cycle and one cycle after the entry's timer fires.
When two such timers reach their threshold in one cycle, the entry with the
higher number fires a cycle later, which stays inside the timeout's window.
An acquisition's fill completes in the tracker only after both beats are in
the line buffer, and the unit needs at least three cycles from a beat to a
held line, so the report always reaches the unit while the line is still
being acquired.

``i_tmo_valid`` for a line being acquired answers every atomic queued on the
line at that time with data zero and ``poison`` set, frees the line or, if
atomics arrived after the timeout, acquires again for them. Fill beats that
arrive later for that acquisition are not kept, and the tracker writes the
late fill back to the home. For a line in far mode it answers the far atomic
in flight the same way, and the tracker drops the late Comp.
