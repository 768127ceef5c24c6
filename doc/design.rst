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
     - 16 region recalls and the table of claimed dirty data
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

The atomic unit and the fence engine are specified but not built yet.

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
bits map to ASAP7 ``fakeregfile_128x64`` macros; smaller ones are flops.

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
the two. P2 also reads out the operation's granule state in every way and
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
several slices reporting together are all counted.

Flow control and forward progress
---------------------------------

- The snoop virtual channel never waits on the request virtual channel or
  on the home. A snoop waits only for a slice's answer or for a recall of
  the same granule to be answered.
- Of the 64 tracker entries, 60 can hold reads, upgrades and atomic-unit
  traffic, 3 writebacks and Evicts, and 1 only claimed recall and atomic-unit
  writebacks. Claimed writebacks never wait behind another request, so
  recalls always drain.
- The line buffer keeps 8 lines that only snoops can use and 4 that only
  recalls can use. Fill lines are reserved at admission and writeback lines
  at ingress, which only back-pressures the request channel.
- The recall engine keeps one slot free per directory slice. A slice that
  needs a victim and has no slot does not allocate, and the update replays.
- RX credits cover only buffer space that drains without waiting on anything
  else. The fabric port withholds one RXSNP credit for each TXRSP flit that
  is not a directory answer and is waiting, and one while any directory
  slice reports that a non-snoop source has waited past the starvation
  limit. Either one opens a P0 slot within a bounded time.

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
