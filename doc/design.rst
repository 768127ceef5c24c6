Raasay-PF microarchitecture
===========================

Raasay-PF keeps an inclusive directory of the 2 KB regions that the eight
GPU L2 slices hold coherently, answers fabric snoops from it when no slice
can hold the granule, forwards them to the one slice that can, and carries
the slices' coherent misses, upgrades and writebacks to the home. One clock
(3,125 ps at the 320 MHz target) and one synchronous active-low reset drive
the whole block.

The ports and protocols are specified in the interface specification. The
channels between units and the decisions made at the ordering point are in
the unit interfaces note. This note covers the structure and the reasons
behind it.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - instances
     - job
   * - ``rpf_fabric_port``
     - 1
     - link credits, RX buffers, parity, poison, the Retry bank, TX
       arbitration
   * - ``rpf_slice_xbar``
     - 1
     - per-port ingress queues, the owning-port check, writeback data into
       the line buffer, admission in round robin, response and snoop egress,
       snoop-response ingress
   * - ``rpf_dir_slice``
     - 4
     - 128 sets of 8 ways under SECDED, the four-stage pipeline, victim
       choice, initialisation, scrub and injection
   * - ``rpf_req_tracker``
     - 1
     - 64 entries with per-granule chains, request checks, fabric
       transactions, slice responses, timeouts
   * - ``rpf_snoop_engine``
     - 1
     - 32 snoop trackers
   * - ``rpf_recall_engine``
     - 1
     - 16 recall entries (a region or one granule) and the table of claimed
       dirty data
   * - ``rpf_atomic_unit``
     - 1
     - 64 unique lines, per-line queues of atomics, the ALU and float adder
       with result forwarding, acquisitions through the tracker
   * - ``rpf_fence_engine``
     - 1
     - outstanding writes per stream and epoch, fences of 16 streams
       completed in stream order
   * - ``rpf_line_buffer``
     - 1
     - 96 lines of 64 bytes with poison, in two banks by beat
   * - ``rpf_ras``
     - 1
     - scrub walks of the four directory slices, injection sequencing, the
       queue of regions under uncorrectable-error recovery
   * - ``rpf_regs``
     - 1
     - APB4 registers, first-error capture, counters, interrupt


Addresses
---------

A granule is 64 bytes (``addr[47:6]``), an L2 line two granules, and a
region 32 granules (``addr[47:11]``). The region's low 7 bits pick the set
and the remaining 30 bits are the tag. The directory slice is an XOR fold of
the region address in 2-bit groups, so any four consecutive regions use all
four slices. The L2 slice is an XOR fold of the line address in 3-bit
groups, so the 16 lines of a region spread over all eight slices. Because
each granule can live in exactly one L2 slice, two bits per granule (I, S,
U) describe the GPU's hold on it completely.

RAMs
----

Every RAM is a ``rpf_ram_1r1w`` with a registered read. Arrays over 4,096
bits map to ASAP7 ``fakeregfile_128x64`` macros, and arrays of 4,096 bits or
fewer are flops inside the wrapper. The two 32 x 128 operand RAMs of the
atomic unit are of the second kind.

.. list-table::
   :header-rows: 1

   * - array
     - shape
     - macros
   * - directory, per slice
     - 128 x 1,184 (8 ways of 148 bits)
     - 19, so 76 in all
   * - line buffer
     - two banks of 96 x 256
     - 8
   * - atomic line data
     - 128 x 256 (64 lines of two beats)
     - 4

A way holds the 72-bit state codeword (64 state bits) and two copies of the
38-bit tag codeword (30-bit tag and valid bit). The second tag copy lets a
double-bit error in one copy still name the region, so recovery always knows
which region to recall. Pseudo-LRU bits and quarantine flags are flops.

Directory pipeline
------------------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - P0
     - arbitration among the sources, RAM read address
   * - P1
     - RAM data, present-granule count of every way from the raw data and
       the registered last write
   * - P2
     - SECDED decode, tag compare, bypass merge, counts of written ways,
       lookups of the tracker and recall tables, victim choice, granule
       states and the quarantine bit, all registered
   * - P3
     - decision, state update, masked row write, result and side effects

The pipeline never stalls after P0, and every source accepts its result, so
a source issues only when it can take the result. P0 serves snoop lookups
first, then state updates in round robin, then request checks, recall
operations and scrub. Scrub only uses free slots.

A snoop that waits on a recall looks up again every 22 cycles, so 21 or
more such snoops at one slice would take every slot and hold back the
recall outcomes they wait for. The snoop engine therefore marks a lookup
that follows a wait, and the arbiter lets a marked lookup give its slot to
an update, check or recall operation that has waited since the cycle before,
or to a starving source, but never in two cycles running. A first lookup is
never marked and keeps top priority, which the directory-miss latency needs.
The choice reads the wait counters rather than the request valids, and the
grant for a free slot is formed apart from the snoop, whose valid and mark
only select at the end. With the valids in the choice, ``make synth-unit
UNIT=rpf_dir_slice`` gave -238 ps on the unbuffered netlist from the lookup
port to P1.

Back-to-back operations on one set see each other through the bypass,
victim counts included. We moved the popcount to P1 and the minimum to P2
because the count, the 8-way minimum and the P3 write did not fit one
3,125 ps stage at the slow corner. The victim choice may use counts from
uncorrected data, but a recall always starts from corrected state.

A read of the RAM in the cycle of a write to the same row returns the old
row, so two writes can be missing from the data that reaches P1:

- The write of the previous cycle is held in a register. P1 merges it
  into the row before counting.
- The write that P3 makes in the P1 cycle is merged into the row for
  decoding only, which keeps the P3 decision off the popcount. P2 counts
  the ways of that write from the registered write instead.
- The way that P3 writes in the P2 cycle takes its count from the
  decision, and ways that P3 corrects keep the counts of their lookup.

P2 chooses the victim twice: once with the row and pseudo-LRU bits that
P3 will leave, and once with the row as read, for the case where P3 waits
for a recall slot and writes nothing. The slot input only selects between
the two. Each choice takes the lowest-numbered invalid way when there is
one, and walks the pseudo-LRU tree only over valid ways.

A planned allocation that waits for its slot can still see its victim way
written by the same P3, when that way is corrected or takes an injection.
The way then keeps its own entry. P3 encodes both the kept entries and the
target entry ahead, so the slot input only steers the last mux before the
RAM. P2 also reads out the operation's granule state in every way and
the quarantine bit of the set, so that P3 needs neither the granule select
nor the flag array.

Ordering point
--------------

P3 of the directory slice that owns a region orders everything that happens
to the region's granules: directory rows, the creation and release of recall
entries, claims on dirty data, and the check of each request when it reaches
the head of its granule chain. The other units keep their own tables, and
the slice reads them at P2 through lookup ports. Side effects leave P3
combinationally and land at the clock edge that ends P3, and the slice
merges them into the next operation's lookup results itself.

A victim region's way is reused by the allocating update at once. From that
P3 on, the recall entry is the record of the old region, and every later
operation on one of its granules is applied to the recall entry instead.

A recall message counts as issued in the recall lookup from its commit until
its outcome is applied at P3, and so through the slice's answer. A dirty
answer sits in a recall line in between and is not yet claimed. A read of
the granule waits for the outcome, and so does a snoop in a region under
uncorrectable-error recovery, which would otherwise be forwarded to a slice
that already holds I. The snoop then takes the claimed data from the line
(SnpRespData I), and the read goes to the home behind the claimed writeback.
A snoop of a victim region or of a granule entry waits only once the
message for its granule is issued. Before that it is forwarded like a snoop
of a present granule, and its outcome is applied to the recall entry. The
recall engine holds the message from the snoop's lookup until that outcome,
so an invalidating snoop ends the granule without a message, and after
SnpShared kept S the entry holds the granule S and the message follows
without a line. A writeback checked before that message then finds the
granule S and is never sent, because the snoop carried its data. The first slice made such a snoop wait
for any granule still S or U, because the recall engine did not yet ask the
snoop engine before committing a message. That wait deadlocked with a
message held behind an upgrade at the home whose completion the home gave
only after the snoop's answer.

An atomic acquisition or far atomic that finds the owning slice holding its
granule recalls that granule alone. The check writes the granule I in its
way and hands a granule entry to the recall engine, which sends one
``SSNP_RECALL`` and treats the answer, claim and writeback as for a region
entry. The rest of the region stays in the directory and in service. From
then on the granule entry is the record of that granule. The way still
shows the granule I, so a result reports the higher of the way's state and
the recall entry's, and an uncorrectable way reports U. A snoop forwarded
under the recall thus gets a data line whenever the slice may hold the
granule dirty.

A region can thus hold one region entry and, for different granules, any
number of granule entries. A granule entry is only created while no entry
or claim covers its granule, so a region entry that comes later (a victim or
an uncorrectable region) finds the granule already taken. A victim's row
shows it I, and the recall engine keeps it out of an uncorrectable region's
entry. The recall lookup reports the two entries that can cover a granule
side by side, and the slice's merge of a P3 release removes only the entry
released.

Atomic unit
-----------

The unit keeps 64 lines, each one granule, with data in a RAM of two rows a
line and tags, states and poison bits in flops. Up to 32 atomics wait in
slots, four for each slice port, linked into one queue per line in admission
order. Admission is registered before the line search, so the 64-entry
compare starts from a register.

A slot keeps its control fields (port, txn, line, word, operation, size,
poison bits and fence stamp, 35 bits) in flops. Operand and compare value
are written once and read late, so they sit in two 32 x 128 RAMs written
together at the enqueue. One is read at issue and delivers its word in S1,
where the ALU needs it. The other serves the far lookup. With both fields in
flops the slots took 5,216 bits, over the 4,096-bit limit for arrays outside
the RAM wrapper. Far results have a 64-bit register per slot of their own,
so a Comp never competes with an enqueue for a RAM write port.

Execution takes four stages. S0 picks a held line with a queued atomic in
round robin and reads its row. S1 selects the word and runs the ALU. S2 forms
the new word, and S3 writes it back with a word mask. Every operation writes
in S3, so the RAM keeps its one write port. A row read in the cycle of a
write returns the old row, so S1 takes the word from S2 when the atomic just
ahead changed it, from S3 when the atomic two ahead did, and from the
register of the last write when the atomic three ahead did. With these
forwards a line runs one integer atomic every cycle.

Float minimum and maximum run in the ALU in S1, like the integer operations.
A float add runs in the two-stage adder ``rpf_atm_fpadd``. Its first stage
starts in S1 from the same word as the ALU, and its second stage ends at the
register of S3. For a float add S2 keeps the old word and puts the sum into
the whole word or, for binary32, into the half the address names. Every
stage from S2 on holds a whole 64-bit word, so a binary32 atomic and a 64-bit
atomic on the halves and the whole of one word forward to each other in any
order. The sum passes one multiplexer into the S3 register, because the merge
selects are registered in S1, and the forwarded word is chosen among the stage
registers before it meets the RAM data. On f6a7058 ``make synth-unit
UNIT=rpf_atomic_unit`` gives +19 ps on the unbuffered netlist for the
adder's first stage and +23 ps for its second, the unit's latest register
paths, and +7 ps by the layout estimate on the port-to-port lookup path.

The sum of a float add is complete only at the end of S2, too late to be
forwarded into S1, so the atomic behind it on the same 64-bit word waits one
cycle. Each slot records at its enqueue whether the atomic queued behind it
is on the same word, and the pipeline reads that flag of the issued slot.
When it is set, the line is masked from the issue choice for the next cycle,
and other lines take that cycle. Reading the successor's word after the issue
choice instead would have put two more slot multiplexers behind the arbiter.
With every result taken at once, ``make test-atm-unit`` measures 0.500
results per cycle for float adds to one word, of either size, and 0.996 to
1.000 for integer adds and float maximum, against the specification's limit
of 0.5. The top-level tests ``perf_atomic_rate_fadd32`` and
``perf_atomic_rate_fadd64`` of ``make test-top`` measure 0.500 as well, so the
float add meets the limit with no cycle to spare.

Results go from S2 into a four-entry queue toward the crossbar, so a result
leaves in the cycle of its write at the earliest. The fence stamp and the
near event are reported in that cycle too, for the far results and timeouts
as well. S0 issues only while the queue and the atomics in S1 and S2 leave
room.

Fill beats are taken from the fabric port's writes into the line buffer. The
unit maps the fill line of each acquisition back to its own line and writes
the beats into its RAM through a queue of six entries. Issue stops while the
queue holds a beat, and the beat is written once the atomics already issued
have left S3, so an operation's write never meets a fill's write and a
stream of back-to-back atomics cannot starve a fill. The queue then holds at
most four beats. A line becomes held in the cycle after its second beat is in
the RAM. The tracker frees the fill line at the fill, and sends CompAck once
the unit reports the first atomic on the line.

A line that is given up drains its atomics from S1 to S3, and a copy engine
then reads both rows into a line-buffer line, one line at a time. Issue stops
in the cycles of the copy's two reads.

When no line is free, the unit writes back the least recently used held line
with nothing queued. Each line carries a rank from 0 (used last) to 63, the
ranks stay a permutation, and an executed atomic moves its line to rank 0 a
cycle later. A tree over the idle held lines keeps the higher rank at each
node. The tree is cut by a register at half depth and its pick is registered,
and the pick is used only while its line is still idle, so a write-back for
room starts up to two cycles after the line could have been chosen. With the
tree feeding the line states in the same cycle it missed the clock at the top.

A line that a snoop takes twice in a row with atomics queued goes to far
mode. It then holds no data, and its queue is sent to the home one atomic at
a time through the tracker, on the same channel and offer register as the
acquisitions. The tracker keeps no operands and reads them from the unit by
line, so a reissue after Retry sends the same flit. The lookup is registered
in the unit, and the tracker names the line of the flit in its TXREQ
register and holds a far flit there for one cycle after it loads. Naming the
line of the flit the register would load next put the unit's line states,
the tracker's TXREQ choice and the operand RAM on one path, 557 ps over the
clock on the netlist of the top. The Comp's old value goes into the head
slot's result register, and the head then passes through S1 and S2 without
touching the RAM, so far results leave in order with the near ones. Float
atomics go far with their own codes. The tracker and the fabric port copy
``aop`` from the lookup into the flit and decode none of it.

The offers leave from registers, the claimed writebacks' included. The
offer register keeps the granule it was loaded with, and ``o_acq_pending``
is set a cycle ahead from the next line states. The tracker decodes both in
the cycle it admits them, and the decode from the line states was the worst
path of the whole top. The flag is
set from the moves into a wait rather than from the next line states
themselves, and none of those moves reads the issue choice or the
eviction pick. An assertion holds the two equal.

When the head of a far line issues, the line waits a cycle (``LS_FAR_NEXT``)
and then offers its next head or, when the queue is empty, is freed, so the
next atomic for the granule acquires it near. Both are decided from the
registered queue count, which keeps the issue choice off the line states.
The next far atomic of a granule therefore leaves a cycle later than it
could, which no performance target counts.

The unit is split into ``rpf_atm_queue`` (admission register, line tags,
slots and per-line queues), ``rpf_atm_pipe`` (issue, the pipeline, the RAM,
results and the copy engine, with the ALU in ``rpf_atm_alu`` and the float
adder in ``rpf_atm_fpadd``),
``rpf_atm_acq`` (acquisition and far offers, fill capture and claimed
writebacks) and ``rpf_atomic_unit`` itself, which keeps the line states, the
lookups and commands of the directory slices and the choice of a line to
write back (``rpf_atm_lru``).

RAS unit
--------

The RAS unit paces scrub and sequences injections, and it holds the regions
under uncorrectable-error recovery. The directory slices keep doing the
checking and correcting at P2 and P3, and the register file keeps the
first-error capture and the counters.

- One interval timer serves all four slices. It restarts whenever scrub is
  enabled, so the first read comes one interval after ``SCRUB_EN`` is set.
  Each slice has its own walk pointer and one pending read, offered to its
  arbiter below every other source.
- An injection goes to every slice and the named one arms. The RAS unit
  asks that slice to read the set at once. While armed, the first operation
  of any kind that reaches P3 in the set writes the chosen way back from
  its corrected view with the mask applied, and the slice reports the write.
  The RAS unit then asks for a second read of the set, and the register
  file clears ``ARM``. We skip a way that is already uncorrectable, because
  rewriting it from a bad decode would end its recovery without a recall.
- The request carries one bit per tag copy, taken straight from
  ``CODEWORD``, and none for the state codeword. With both bits set the
  same mask goes into both copies in the one write, which is the only way
  to reach a fatal tag error from the registers. Two separate injections
  do not add up, because the read after each repairs the copy from the
  other one.
- The queue has eight entries shared by the slices. Slice ``d`` inserts
  into the ``(d+1)``-th free entry counted from entry 0 and is full when
  fewer are free. This is worked out from the registers alone, so all four
  slices can insert in one cycle without a carry chain between them. Each
  slice reads back the ways of its P3 set that are queued, and hands off its
  lowest queued region in a P3 cycle that allocates nothing. An entry frees
  when its way is rewritten invalid at the recall's release, which raises
  ``UE_DONE`` one cycle later.

The register file registers every error record before the first-error pick.
The pick then compares each source with every other in parallel and selects
the record with an AND-OR mux, instead of the serial search that missed the
clock. Error counters add the events of a cycle as a registered step, so
several slices reporting together are all counted. A clear zeroes the step
with the counts, so only events after the clear's cycle are counted.

A data parity error and poison on one RXDAT beat are one cycle's events. The
fabric port's error queue keeps the poison record of such a beat beside its
parity record, and both leave in the same cycle, the poison record on a
second output that the register file takes as a tenth source. The capture
then takes the parity error by the lowest-type rule.

Recall timers
~~~~~~~~~~~~~

The recall engine keeps five timers per slice port (``rpf_rcl_timers``). A
timer is taken when the issue stage commits a message, so a port never holds
more than five recall messages between commit and the first flit of their
answer. A sixth message for the port waits at S2 like any other hold, and
the issue stage picks another granule meanwhile.

- The engine watches the slice pins, registered. A timer starts counting in
  the cycle after its message is first valid at ``o_ssnp``, and stops when
  the first flit of an answer with its ID reaches ``i_ssnp_rsp``. Matching is
  a compare of the five timers of one port, never a search of a RAM.
- Each timer counts 16-cycle ticks with a 4-bit prescaler of its own, so an
  expired timer is exactly ``16 * SNP_TIMEOUT`` cycles old. One expired timer
  fires a cycle, chosen round robin. An answer registered in the same cycle
  wins, so the crossbar's line lookup for an answer, two cycles after the
  pins at the earliest, always finds the timer either stopped or fired.
- A clean granule (state S) counts as answered I when its timer fires.
- A possibly dirty granule already has its reserved line. A small writer
  fills it with zero data and every poison bit set, one granule at a time,
  on the crossbar's line-buffer write port. It takes the port when the
  crossbar and the atomic unit leave it idle, and ahead of them once a beat
  has waited 8 cycles and no stalled transfer of theirs holds the port, so
  steady writeback and atomic traffic cannot delay the region's return to
  service without bound. The granule stays
  ``GR_SLICE`` until beat 1 is written, then turns ``GR_DIRTY`` with that
  line, and the outcome, claim and writeback go on as for a dirty answer.
  If a command ended the granule meanwhile, the line is freed instead.
- A fired timer is kept until its late answer has passed the crossbar. The
  line lookup for a fired ID returns the bucket line, one recall-class line
  taken at the first expiry and kept until reset, which nobody reads, so a
  late dirty answer never writes the poisoned line. The report of the late
  answer is dropped by the engine without an error.
- While a fired timer holds an ID, a new message with that ID waits, because
  the crossbar would then hold two answer slots with one ID and the engine
  could not tell their reports apart. If the slice never answers, the recall
  entry that next wants that granule position never finishes. The
  specification accepts this, since a reset follows any recall timeout.

The timeout record (type 6, the region address, entry and granule index)
waits in a register of its own while an answer's protocol error takes the
engine's error output, and firing pauses while both are full.

Second request check
~~~~~~~~~~~~~~~~~~~~

Slice protocol error 6 is checked at tracker admission, against the entries
of the granule (slice requests only) whose response has not yet been handed
to the crossbar. Such a request cannot have been answered, so the check
never flags a request that the slice sent after accepting the earlier
response. A hit puts the request in an entry that joins the granule's
chain, answers ``SRSP_ERROR`` at once, returns its line, reports the error
as the crossbar's with the port in the way field, and leaves when it reaches
the head. The ``SRSP_ERROR`` takes a response slot, which is marked as
holding no message.

Once the earlier response is handed over, only its slot knows the granule.
The crossbar reports the slice's acceptance a few cycles late, and a request
can wait at its port for many cycles, so the slots are ordered with the
requests by counts:

- each crossbar port counts the tracked responses its slice has accepted
  (modulo 256), and every request carries that count from its handshake to
  admission;
- the tracker numbers each slot in its port's hand-off order, which is the
  order the port accepts them, so a slot whose number is below the request's
  count was accepted before the request was sent and does not flag it;
- each port also gives the tracker the count of its oldest request not yet
  admitted, and a slot whose done report has arrived is freed only once its
  number is below that count, so no request sent before the acceptance can
  miss it.

A slot hit also keeps the request from the direct check, because the
request has no chain to join. Snoops and recall messages stop waiting for a
slot at its done report, as before. When all 32 slots are in use, slots with
a done report free at once, so a port whose admission stalls cannot hold up
responses to other ports. A repeat of such a response can then go
unflagged.

Fences
------

We stamp writes where the specification orders them, at the slice-port
handshake. A small block in the crossbar holds each stream's current epoch,
the sequence number of its next fence and its count of open fences. In the
cycle of the handshake it gives each writeback beat 0 and each atomic the
current epoch of its stream, and each fence its sequence number. A
system-scope release closes the epoch, so writes on any port in the same
cycle are covered by it. A fence that would be the fifth of its stream, or a
write of a stream whose counter is near full, is refused at the pins. The
stamp rides in the pin buffer and the request queue and reaches the tracker,
the atomic unit and the fence engine with the admitted request.

The ready of a port depends on registers and on the opcode and stream of its
own flit, never on the flits of other ports. A fence is taken only while the
port's place in an order that turns every cycle is below the free slots of
its stream, so the fences taken in one cycle on all ports never exceed the
free slots. A fence can therefore wait up to seven cycles while its stream
has fewer than four open, which the specification allows. The registered
table of allowed ports per stream is computed from the next counts.

The fence engine learns of every handshake one cycle later and counts the
outstanding writes per stream and epoch (16 streams, 8 epoch numbers, 8-bit
counters). Performed writes come back as stamps from five sources, and each
source sends at most one a cycle:

- the tracker, at a writeback's Comp, at a check that finds its data already
  gone, or at its timeout;
- the fabric port, when the last beat of the SnpRespData that took a
  writeback's data goes to the TXDAT pins. The tracker hands the stamp to the
  snoop engine with the directory's command, and the stamp travels beside the
  answer through the snoop engine's TXDAT register and the fabric port's TXDAT
  queue, so a flit held for a link credit holds the fence too;
- the snoop engine, at once, for a stamp whose snoop has already timed out;
- the atomic unit, for atomics it has performed;
- the crossbar, for a counted write that ended in a slice protocol error.

A writeback whose check finds its data in a recall claim passes its stamp on
(the directory sends ``TCMD_WB_INHERITED`` with the claim's line in the
result). The tracker keeps the stamp under that line until the recall engine
hands the claim over as a claimed writeback, and the stamp then moves into
that entry, which reports it at its own Comp or timeout. A claim already in
an entry gets the stamp at once. The directory no longer sees such a claim
in the recall engine, so it names the line of the claimed writeback that its
tracker lookup shows. A snoop that takes the claim carries the stamp to the
snoop engine as above. The tracker sees the snoop results of every slice
beside its own results for this, because a claim still in the recall engine
is taken without a tracker command.

The tracker lookup shows a claimed writeback as a claim only until its
DBIDResp, because a snoop no longer takes the data after that. From the
DBIDResp to its Comp the lookup marks it as unacknowledged instead, and a
slice writeback of the granule checked in that time gets ``DRES_WAIT``. It
is checked again once the claimed writeback has left, finds the data gone
and is performed at that check, so the write never counts as performed
before the home has acknowledged the data.

Each stream keeps its open fences in a ring of four indexed by sequence
number, so fences admitted from different ports in any order still complete
in ingress order. The fence at the head of a ring completes once it is
admitted and, for a release, once the count of the epoch it closed is zero.
Earlier epochs are already empty, because their releases completed first.
A fence keeps its ring slot until its slice accepts ``SRSP_FENCE``, which
is when the crossbar may take another fence of the stream.

Flow control and forward progress
---------------------------------

- The snoop virtual channel never waits on the request virtual channel or
  on the home. A snoop waits only for a slice's answer or for the outcome
  of a recall of the same granule.
- Of the 64 tracker entries, 60 can hold reads, upgrades and atomic-unit
  traffic, 3 writebacks and Evicts, and 1 only claimed recall and atomic-unit
  writebacks. Claimed writebacks never wait behind another request, so
  recalls always drain.
- Every output register of the tracker chooses among the entries in round
  robin, so at most 63 other entries are loaded ahead of an entry that
  keeps asking and is neither vetoed nor dropped. The choice is made twice
  from the requests, the second time as if the first winner had not asked,
  so the late drop of the TXREQ register picks the second winner and stays
  off both choices. The shared arbiter ``rpf_rr_arb`` would need the drop
  in front of its choice, on the TXREQ path, so the tracker keeps its own
  choice and ``make formal`` proves it (task ``trk_issue``).
- The line buffer keeps 8 lines that only snoops can use and 4 that only
  recalls can use. Fill lines are reserved at admission and writeback lines
  at ingress, which only back-pressures the request channel.
- The recall engine keeps one slot free per directory slice. A slice that
  needs a victim and has no slot does not allocate, and the update replays.
- RX credits cover only buffer space that drains without waiting on anything
  else. The fabric port holds back every RXSNP credit return while a TXRSP
  flit that is not a directory answer has waited ``STARVE_LIMIT`` cycles, or
  while any directory slice reports that a non-snoop source has waited that
  long at its arbiter. New snoops then stop within eight, which opens a P0
  slot and a TXRSP slot within a bounded time. Holding back a single credit
  per waiting flit, as first planned, opens no slot when the credit loop
  with the home is shorter than eight cycles.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - target
     - path
   * - directory-miss snoop answered within 8 cycles, one snoop per cycle
     - RXSNP register (cycle 0), snoop tracker and routing (1), P0 to P3
       (2 to 5), response register (6), TXRSP flit (7)
   * - coherent reads at 90% of the RX data channel, 96-cycle home latency
     - 0.45 granules per cycle; with about 25 cycles of agent latency around
       the home's 96, about 55 of the 60 read entries and 55 fill lines are
       busy, so every stage runs one per cycle without bubbles
   * - uncorrectable region back in service within 300 cycles
     - injection, immediate scrub read, hand-off to the recall engine, 32
       recall messages at one per cycle over eight slices, 64 data beats
       into recall lines, claims at P3

Read lifetime
-------------

A read holds its tracker entry from admission until its CompAck is on the
TXRSP pins, and an Evict until its ``SRSP_COMP`` is handed to the crossbar.
Reads, upgrades and clean evictions together may hold 63 entries, and reads
alone 60. At the target of 0.45 granules per cycle, and with an Evict after
every fill in the streaming case, a read and its Evict together must average
under 140 cycles.

The lifetime was shortened in three ways. The slice's acceptance of the
response no longer holds the entry, the Evict frees its entry when its
response is handed over, and the read's timer stops at the first CompData
beat.

Response slots
~~~~~~~~~~~~~~

Every tracker response (``SRSP_DATA``, ``SRSP_COMP``, ``SRSP_WB_COMP``)
takes one of 32 response slots when it enters the tracker's response
register, and a response waits in its entry while no slot is free. The slot
keeps the granule. The response leaves its entry at the hand-off to the
crossbar, so a read offers CompAck in that cycle and an Evict that does not
go to the home is freed. The crossbar reports the slice's acceptance of the
last flit with the slot number in place of the entry number, and the slot is
freed then. The one-flit responses of the atomic unit and the fence engine
take no slot.

The granule match that recall messages already used (``rsp_unaccepted`` of
the tracker lookup) covers the slots as well as the entries. A slot is taken
while the entry still shows its response, so the granule is covered without
a gap.

Snoop hold
~~~~~~~~~~

The home may snoop a granule once CompAck has left, which can now be before
the slice has the response. A snoop lookup that would be forwarded while the
tracker reports ``rsp_unaccepted`` for its granule gets ``DRES_HOLD_RSP``.
The snoop engine looks it up again after its retry delay, as for a recall's
``DRES_WAIT``, and pauses the snoop's timer until the next result. A snoop
that the directory answers is never held, because a pending Evict or
writeback completion leaves the granule I.

The hold covers only responses that exist at the lookup. A writeback or
Evict checked after a snoop of its granule was forwarded would queue its
completion ahead of the snoop message, and the slice would then answer
without the data the writeback had just claimed. The snoop engine therefore
answers a second granule lookup for each directory slice at P2, and a
writeback or Evict check gets ``DRES_WAIT`` while a snoop of its granule is
being looked up, waits for a line or the snoop channel, is at the slice, or
waits for its outcome. The check runs again once the outcome is applied.
It also waits while a data answer of a snoop of the granule has not yet had
its last beat on the link, in the snoop engine or in the fabric port's TXDAT
queue, because the writeback is performed at that check and its release
must not complete before the data has left. The snoop engine keeps the
granule of each data answer it loads, up to eight, until the link shows
the last beat of that SnpRespData, and loads no answer while eight are held.
A writeback then finds the granule S or I, writes it I and completes
without going to the home, because its data left in the slice's
SnpRespData. When a live recall entry holds the granule S, the check ends
that granule's recall instead, and the recall sends the slice no message,
as after an Evict. Such a
writeback is admitted but never sent, so ``PERF_WRITEBACK`` counts the
first send of the TXREQ flit rather than the admission. A lookup that
is only queued behind the check in the pipeline also makes it wait, which
costs a retry and nothing else.

The recall engine asks the snoop engine about a granule in the cycle it
commits the recall message, and a snoop that is being looked up counts as
well as one at the slice. A lookup that starts after the commit reads the
message as sent. Before this change the snoop engine was asked a cycle or
more ahead of the commit, and in a region under uncorrectable-error recovery
a recall message and a forwarded snoop could both reach the slice.

A snoop also counts after the slice's answer, until its outcome is applied
at P3. The outcome of a snoop that leaves the slice with I ends the
granule in the recall entry, so the recall sends no message for it. Without
this, the message could be committed in those few cycles and reach a slice
that had just given the granule up, and the slice's clean answer was then
discarded. The hold is bounded, because a snoop outcome waits only for its
directory slice's arbiter and never for the recall engine. A held granule
goes back to the issue choice, so other granules' messages go on meanwhile.

A recall message is checked against responses only when it is committed,
and an Evict or writeback may be checked against a recall in either order,
so its completion can reach the slice port while the message still waits
in the crossbar. Each port of the crossbar therefore orders the two at its
pins. Every ``SRSP_DATA``, ``SRSP_COMP`` and ``SRSP_WB_COMP`` beat carries
its granule, which the tracker registers beside its response register
(``o_rsp_granule``). The egress does not make such a response valid while a
snoop or recall message for the same granule is valid at the port, and the
snoop port does not make a message valid while a response for its granule
has been shown and its last beat not taken. A data response stays open
between its two beats, because its first beat may be taken before the
second is ready. Whichever was shown first keeps the port, and the message
goes first when both would appear in the same cycle. A shown message never
waits for the response channel, so the slice's rule of taking messages
without waiting on responses rules out a deadlock. Each port compares the
message at its pins with the head of the egress's output queue and with a
register that holds the open response's granule, so both 42-bit compares
start from flops. Each port also carries 42 bits more in each of its eight
response entries.

Read timer
~~~~~~~~~~

The fabric port reports the first beat of each fill as it is written into
the line, and the entry's timer stops there. The completion update still
starts from the fill report after the second beat, so a timeout cannot meet
an update in flight.

Admission counts
~~~~~~~~~~~~~~~~

The admission counts leave an entry one cycle after its free, so that they
are built from registers only. The free itself is decoded from the events
that can end an entry, not from the entry's whole next state. Both changes
were made for the clock (see the synthesis notes). The direct check from
admission and the direct TXREQ load from a check result are skipped in the
rare cycles where a granule's tail leaves or a claimed writeback arrives.

Measured
~~~~~~~~

``perf_read_bw`` (``make test``) prints the segments of a read that the
ports show. Before and after the change, over 10,000 cycles:

.. list-table::
   :header-rows: 1

   * - segment, mean cycles
     - before
     - after
   * - request handshake to TXREQ flit
     - 59.2
     - 54.4
   * - TXREQ flit to first CompData beat
     - 98.6
     - 99.1
   * - first CompData beat to first ``SRSP_DATA`` beat
     - 14.3
     - 15.1
   * - first ``SRSP_DATA`` beat to acceptance of the last
     - 2.5
     - 3.4
   * - acceptance to CompAck on TXRSP
     - 5.0
     - none, CompAck now leaves first
   * - TXREQ flit to CompAck
     - 120.4
     - 112.4
   * - fraction of the RX data channel
     - 0.873
     - 0.956

The test's own line for the last segment prints an overflowed mean, because
CompAck now comes before the acceptance. The slot occupancy has not been
recorded. A response slot is now kept until the slice accepts the response,
and the share of the RX data channel that ``make test`` measures since then
is given in the README (Measured results).

Not built
~~~~~~~~~

Two steps of the reviewed plan are not built:

- the load of the fabric port's TXREQ pin register straight from a check
  result, which would save a cycle per read,
- the completion update from the first CompData beat, which would save
  about two.

Races
~~~~~

Snoop meeting the fill. Slice 0 owns A and reads it shared.

#. CompData A arrives. The update sets A to S at slice 0 at P3, the response
   takes a slot, is handed to port 0, and CompAck leaves.
#. The home now sends SnpUnique A. Its lookup finds A S at slice 0 and the
   response for A in its slot, so P3 answers ``DRES_HOLD_RSP``.
#. Slice 0 accepts the last beat of ``SRSP_DATA``. The crossbar reports it
   and the slot is freed.
#. The next lookup forwards the snoop. Slice 0 received the fill before the
   snoop, so it answers from S, keeps I, and the outcome sets A to I.

Without step 2 the snoop reaches slice 0 before the fill, slice 0 answers I,
A becomes I, and slice 0 then installs the fill untracked. The messages model
finds this case when the hold is taken out (``model_cex_9``). A snoop that
the home ordered before the read is answered from the state before the read,
because the home holds the read's CompData until then.

Recall meeting the fill. If the update of A reaches P3 while A's region is
under recall, it replays, and no response or CompAck is produced until the
recall ends. If the recall entry is created after the update, the recall
message for A finds the slot busy and waits, as before the change (design
review, DR-06). The only update into a region under recall is an upgrade's,
whose hold passes from the upgrade at the home to its response in the entry
and then to the slot.

CleanUnique that loses its copy. After the Comp, the update sets A to U,
``SRSP_COMP`` takes a slot and CompAck leaves. A SnpUnique for A waits for
the slot as in the first race, and slice 0 then gives up U with any data.

Reset. The tracker with its slots, the crossbar's egress queues and done
reports, and the fabric port are reset at the same edge, together with the
slices and the home, so the first access after reset finds every slot free.

Open points
~~~~~~~~~~~

- The snoop answer bound is ``2R + 1032`` and needs ``i_srsp_ready`` held
  high. A wake-up of the held snoop on the done report would save the retry
  delay and the queued lookup, about 80 cycles of the term.
- The crossbar's one line-buffer read port serves 0.9 beats per cycle at the
  target, and a full egress queue delays the hand-off, and so CompAck and the
  entry.
