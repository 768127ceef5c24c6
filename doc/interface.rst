Raasay-PF interface specification
=================================

Raasay-PF sits between the eight L2 slices of the GPU and the coherent fabric of the SoC. It keeps an inclusive directory of the 2 KB regions that the slices hold, answers a fabric snoop from that directory when no slice can hold the granule, and otherwise forwards it to the one slice that can. It also runs system-scope atomics in a buffer of unique lines of its own, and completes release fences once the home has acknowledged the writes they cover.

This document fixes everything seen at the ports: signals and flit layouts, the slice and home protocols, the outcome wherever operations meet on one granule or resource, errors, reset and the register map. Types, encodings and hash functions are those of the package ``rpf_pkg``. The reference model and the top-level tests are written from this document alone. Where the RTL and this document disagree, this document decides which one is fixed.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Value
   * - L2 slices (slice ports)
     - 8
   * - Directory slices, sets per slice, ways per set
     - 4, 128, 8 (4,096 regions)
   * - Region, granule, L2 line
     - 2 KB, 64 B, 128 B
   * - Request trackers (home transactions)
     - 64
   * - Snoop trackers
     - 32
   * - Parallel recalls
     - 16
   * - Atomic unit lines
     - 64
   * - Fence streams
     - 16
   * - Line data buffer
     - 96 lines of 64 B
   * - Address, data channel
     - 48 bits, 256 bits (two beats per granule)

Conventions
-----------

One clock, ``i_clk``, drives the block. All inputs are sampled and all outputs change at its rising edge. A transfer on a valid/ready channel takes place in a cycle where valid and ready are both high. Once valid is high, the payload is held stable and valid stays high until the transfer, on both sides. Ready may depend on valid and on the payload.

Cycle counts between two events are the difference of their cycle numbers. "Within N cycles" means that the later event is at most N cycles after the earlier one.

State names are those of ``gstate_e``: I (invalid), S (shared, clean) and U (unique, clean or dirty). The owning slice of a granule is the one L2 slice that can cache it (see `Addresses`_). "The GPU holds a granule" means that its owning slice holds it, including in the slice's writeback buffer, or that the agent holds its data in a claim or an atomic line.

Clock, reset and initialisation
-------------------------------

``i_rst_n`` is synchronous and active low. A rising edge that samples it low resets every control register in the block, including the register file, the counters and the first-error capture. Reset may last any number of cycles, one or more.

The agent's reset must be applied together with:

- the invalidation of the coherent state of all eight slices, which drop every coherent granule without writing it back and forget their outstanding requests, snoops and recalls;
- a link reset of the home, which drops every transaction with the agent and every credit in both directions.

Dirty GPU data is lost by such a reset, and this is expected. A reset of the agent alone, with the slices and the home left running, is outside the supported use. The directory comes back empty while slices still hold granules, so snoops would be answered I for granules the GPU holds and the link credits would disagree. The agent has one clock domain, so no partial reset of it exists.

Let cycle 0 be the first cycle whose closing edge samples ``i_rst_n`` high. Each of the four directory slices then writes its 128 sets invalid with correct check bits, one set per cycle. Initialisation ends in cycle E, with E at most ``INIT_CYCLES`` = 130. From the first edge that samples ``i_rst_n`` low until the end of cycle E-1:

- ``o_sreq_ready``, ``o_ssnp_rsp_ready``, ``o_srsp_valid``, ``o_ssnp_valid`` are low on every port;
- ``o_txreq_valid``, ``o_txrsp_valid``, ``o_txdat_valid`` and the RX credit outputs ``o_rxsnp_lcrd``, ``o_rxrsp_lcrd``, ``o_rxdat_lcrd`` are low;
- ``o_pready``, ``o_pslverr`` and ``o_irq`` are low, so no APB transfer completes;
- every input other than ``i_rst_n`` is ignored, except that TX link credits received from cycle 0 on are counted.

A reset asserted again during initialisation restarts it.

In cycle E the agent is in service. ``o_sreq_ready`` is high on every port whose ingress queue has room, so a request held valid during initialisation transfers in cycle E. ``o_ssnp_rsp_ready`` is high. The first RX credit of each RX channel is given in cycle E+2 (see `Link credits`_), because the fabric port registers the end of initialisation and its credit outputs. An APB transfer whose access phase is in cycle E, or that has been waiting in its access phase, completes in cycle E. ``STATUS.INIT_DONE`` reads 1 from then on. A testbench finds E as the first cycle in which ``o_sreq_ready`` is high, or as two cycles before the first RX credit.

Addresses
---------

Addresses are 48-bit physical byte addresses. The fields below are the package functions ``granule_of``, ``region_of_granule``, ``gidx_of_granule``, ``set_of_region`` and ``tag_of_region``.

==================  =============================  =====================================================
Field               Bits of the byte address        Use
==================  =============================  =====================================================
granule             ``addr[47:6]`` (42 bits)        Unit of coherence, 64 B
L2 line             ``addr[47:7]`` (41 bits)        Two granules, always in one L2 slice
region              ``addr[47:11]`` (37 bits)       Directory entry, 32 granules
granule index       ``addr[10:6]`` (5 bits)         Position of the granule's 2-bit state in the entry
set                 ``addr[17:11]`` (7 bits)        Set within the directory slice
tag                 ``addr[47:18]`` (30 bits)       Region tag
==================  =============================  =====================================================

Within a granule, byte ``a`` (``a = addr[5:0]``) is in beat ``a[5]``, at bits ``8*a[4:0]+7 : 8*a[4:0]`` of the 256-bit data field (little endian). Word ``w`` of a beat is ``data[64w+63:64w]``, and poison bit ``w`` and data parity bit ``w`` cover that word.

The directory slice of a region is ``dslice_of_region``, an XOR fold of the 37 region bits in groups of two:

- ``dslice[0]`` is the XOR of ``addr`` bits 11, 13, 15, ... 47 (the odd bits from 11 to 47);
- ``dslice[1]`` is the XOR of ``addr`` bits 12, 14, 16, ... 46 (the even bits from 12 to 46).

Four consecutive aligned regions therefore fall in four different directory slices. Set and tag together name the region fully.

The owning L2 slice of a granule is ``l2_slice_of_granule``, an XOR fold of the 41 bits of the L2 line address in groups of three:

- ``slice[0]`` is the XOR of ``addr`` bits 7, 10, 13, ... 46;
- ``slice[1]`` is the XOR of ``addr`` bits 8, 11, 14, ... 47;
- ``slice[2]`` is the XOR of ``addr`` bits 9, 12, 15, ... 45.

Both granules of an L2 line have the same owning slice. The 16 lines of a region fall two on each of the eight slices, so every slice owns exactly four granules of every region. The hash must match the GPU's own slice selection.

A coherent request (ReadShared, ReadUnique, CleanUnique, WriteBackFull, Evict) for a granule must arrive on the port of the granule's owning slice. One that arrives on another port is a slice protocol error: it is logged, answered with ``SRSP_ERROR`` and changes no state. Atomics and fences may arrive on any port. Snoop and recall messages for a granule go to its owning slice only.

Top-level ports
---------------

The module is ``rpf_top``. Slice port signals are vectors with one bit or element per slice, element ``k`` belonging to slice ``k``. In the packed arrays, element ``k`` of ``i_sreq`` occupies bits ``331k+330 : 331k``, and likewise for the other flit arrays with their own widths.

=======================  =====  ===========  ================================================================
Signal                   Dir    Width        Meaning
=======================  =====  ===========  ================================================================
``i_clk``                in     1            Clock, 320 MHz target
``i_rst_n``              in     1            Synchronous reset, active low
``i_sreq_valid``         in     8            Request channel valid, slice to agent
``o_sreq_ready``         out    8            Request channel ready
``i_sreq``               in     8 x 331      Request flit (``sreq_t``)
``o_srsp_valid``         out    8            Response channel valid, agent to slice
``i_srsp_ready``         in     8            Response channel ready
``o_srsp``               out    8 x 275      Response flit (``srsp_t``)
``o_ssnp_valid``         out    8            Snoop channel valid, agent to slice
``i_ssnp_ready``         in     8            Snoop channel ready
``o_ssnp``               out    8 x 54       Snoop or recall message (``ssnp_t``)
``i_ssnp_rsp_valid``     in     8            Snoop response channel valid, slice to agent
``o_ssnp_rsp_ready``     out    8            Snoop response channel ready
``i_ssnp_rsp``           in     8 x 274      Snoop response flit (``ssnp_rsp_t``)
``o_txreq_valid``        out    1            TXREQ flit valid
``o_txreq``              out    194          TXREQ flit (``freq_t``)
``i_txreq_lcrd``         in     1            One TXREQ link credit per cycle high
``o_txrsp_valid``        out    1            TXRSP flit valid
``o_txrsp``              out    12           TXRSP flit (``ftxrsp_t``)
``i_txrsp_lcrd``         in     1            One TXRSP link credit per cycle high
``o_txdat_valid``        out    1            TXDAT flit valid
``o_txdat``              out    287          TXDAT flit (``fdat_t``)
``i_txdat_lcrd``         in     1            One TXDAT link credit per cycle high
``i_rxsnp_valid``        in     1            RXSNP flit valid
``i_rxsnp``              in     53           RXSNP flit (``fsnp_t``)
``o_rxsnp_lcrd``         out    1            One RXSNP link credit returned per cycle high
``i_rxrsp_valid``        in     1            RXRSP flit valid
``i_rxrsp``              in     87           RXRSP flit (``frxrsp_t``)
``o_rxrsp_lcrd``         out    1            One RXRSP link credit returned per cycle high
``i_rxdat_valid``        in     1            RXDAT flit valid
``i_rxdat``              in     287          RXDAT flit (``fdat_t``)
``o_rxdat_lcrd``         out    1            One RXDAT link credit returned per cycle high
``i_psel``               in     1            APB4 select
``i_penable``            in     1            APB4 enable
``i_pwrite``             in     1            APB4 write
``i_paddr``              in     12           APB4 byte address
``i_pwdata``             in     32           APB4 write data
``i_pstrb``              in     4            APB4 write strobes
``i_pprot``              in     3            APB4 protection, ignored
``o_pready``             out    1            APB4 ready
``o_prdata``             out    32           APB4 read data
``o_pslverr``            out    1            APB4 error
``o_irq``                out    1            Error interrupt, level, active high
=======================  =====  ===========  ================================================================

The slice request and response channels form the request virtual channel of a slice port, and the snoop and snoop response channels its snoop virtual channel. The request virtual channel never waits on the snoop virtual channel inside the agent. A snoop waits on the request virtual channel only for the slice's acceptance of a response for its granule (see `Slice rules`_).

Slice port
----------

Request channel
~~~~~~~~~~~~~~~

.. table:: ``sreq_t``, 331 bits

   ===============  =======  =====  =======
   Field            Bits     Width  Meaning
   ===============  =======  =====  =======
   ``op``           330:328  3      Opcode (``sreq_op_e``)
   ``txn``          327:320  8      Slice transaction ID, echoed in the response
   ``addr``         319:272  48     Byte address. Granule address for coherent requests, operand address for atomics, ignored for fences
   ``aop``          271:268  4      Atomic operation (``atomic_op_e``)
   ``asize``        267      1      Atomic size, 0 for 32 bits and 1 for 64 bits
   ``stream``       266:263  4      Fence stream. On a writeback or atomic, the stream whose epoch it joins
   ``fence_kind``   262      1      0 acquire, 1 release
   ``fence_scope``  261      1      0 device, 1 system
   ``beat``         260      1      Data beat of a writeback, 0 or 1. Zero for other opcodes
   ``poison``       259:256  4      Poison, one bit per 64-bit word of ``data``
   ``data``         255:0    256    Writeback data beat, or atomic operand and compare value
   ===============  =======  =====  =======

=======  ====================  =====  ===========================================  ============  ===================================
``op``   Request               Flits  Fields used                                  Port          Completion
=======  ====================  =====  ===========================================  ============  ===================================
0        ReadShared            1      ``addr``                                     owning slice  ``SRSP_DATA``, state S or U
1        ReadUnique            1      ``addr``                                     owning slice  ``SRSP_DATA``, state U
2        CleanUnique           1      ``addr``                                     owning slice  ``SRSP_COMP`` (U) or ``SRSP_DATA`` (U)
3        WriteBackFull         2      ``addr``, ``stream``, ``beat``, data         owning slice  ``SRSP_WB_COMP``
4        Evict                 1      ``addr``                                     owning slice  ``SRSP_COMP``, state I
5        Atomic                1      ``addr``, ``aop``, ``asize``, ``stream``,    any           ``SRSP_ATOMIC``
                                      ``poison[1:0]``, ``data[127:0]``
6        Fence                 1      ``stream``, ``fence_kind``, ``fence_scope``  any           ``SRSP_FENCE``
7        reserved              1                                                   any           ``SRSP_ERROR``
=======  ====================  =====  ===========================================  ============  ===================================

The agent ignores fields that an opcode does not use, and ``addr[5:0]`` of coherent requests. A slice uses the requests as follows:

- ReadShared when it holds the granule I, to obtain S (or U if the home grants it).
- ReadUnique when it holds I or S, to obtain U with data.
- CleanUnique when it holds S, to obtain U without data.
- WriteBackFull when it evicts a granule it holds U and dirty. Beat 0 then beat 1 follow each other on the port with the same header. Beat 1 must repeat ``op``, ``txn``, the whole ``addr`` (bits 5:0 included) and ``stream``, and its other header fields are ignored. The slice keeps the granule in its writeback buffer until ``SRSP_WB_COMP``.
- Evict when it drops a clean granule (S or U clean).
- Atomic and Fence as described in `Atomics`_ and `Fences`_.

Response channel
~~~~~~~~~~~~~~~~

.. table:: ``srsp_t``, 275 bits

   ==========  =======  =====  =======
   Field       Bits     Width  Meaning
   ==========  =======  =====  =======
   ``op``      274:272  3      Opcode (``srsp_op_e``)
   ``txn``     271:264  8      The request's ``txn``
   ``state``   263:262  2      Granted state (``gstate_e``)
   ``beat``    261      1      Data beat, 0 or 1
   ``last``    260      1      1 on the final flit of the response
   ``poison``  259:256  4      Poison, one bit per 64-bit word
   ``data``    255:0    256    Fill data beat, or atomic result in ``data[63:0]``
   ==========  =======  =====  =======

=======  =================  =====  =================================================================================
``op``   Response           Flits  Content
=======  =================  =====  =================================================================================
0        ``SRSP_DATA``      2      Beat 0 (``last`` 0) then beat 1 (``last`` 1), back to back on the port. ``state`` is S or U, or I after a tracker timeout
1        ``SRSP_COMP``      1      ``state`` U for a CleanUnique that kept its copy, I for an Evict
2        ``SRSP_WB_COMP``   1      ``state`` I
3        ``SRSP_ATOMIC``    1      Old value in ``data[63:0]``, zero extended for 32 bits. ``poison[0]`` marks it poisoned
4        ``SRSP_FENCE``     1      Fence complete
5        ``SRSP_ERROR``     1      Slice protocol error, no state changed
=======  =================  =====  =================================================================================

A one-flit response has ``beat`` 0 and ``last`` 1, and its unused ``data`` and ``poison`` bits are zero, as are ``data[255:64]`` and ``poison[3:1]`` of ``SRSP_ATOMIC``. The two beats of ``SRSP_DATA`` have the same header and nothing else is sent on the port between them. Responses to different requests leave in any order.

A response with state S or U grants the slice that state when the slice accepts its last flit. A response is sent:

- ``SRSP_DATA`` for a read once both CompData beats are in and the completion update has set the granule state in the directory;
- ``SRSP_COMP`` for a CleanUnique after the home's Comp and the completion update;
- ``SRSP_WB_COMP`` and the ``SRSP_COMP`` of an Evict after the request's check, without waiting for the home;
- ``SRSP_ATOMIC`` after the atomic has executed (near) or after the home's Comp (far);
- ``SRSP_FENCE`` when the fence completes;
- ``SRSP_ERROR`` once the whole request has been received (both beats of a writeback).

A slice must accept responses without waiting on requests it has still to send.

Snoop channel
~~~~~~~~~~~~~

.. table:: ``ssnp_t``, 54 bits

   ===========  =====  =====  =======
   Field        Bits   Width  Meaning
   ===========  =====  =====  =======
   ``op``       53:52  2      Opcode (``ssnp_op_e``)
   ``id``       51:42  10     Message ID, returned unchanged in the answer
   ``granule``  41:0   42     Granule address (``addr[47:6]``)
   ===========  =====  =====  =======

=======  ======================  ===========================================================
``op``   Message                 The slice keeps
=======  ======================  ===========================================================
0        ``SSNP_SHARED``         S or I, and gives up dirty data
1        ``SSNP_UNIQUE``         I
2        ``SSNP_CLEAN_INVALID``  I
3        ``SSNP_RECALL``         I
=======  ======================  ===========================================================

The three snoops are the fabric snoops forwarded (SnpShared, SnpUnique, SnpCleanInvalid). ``SSNP_RECALL`` takes a granule back for the directory or the atomic unit. The ``id`` is the agent's own. A forwarded snoop uses its snoop tracker index (0 to 31) and a recall message uses ``512 + 32 * recall entry + granule index``. A slice only returns it.

Snoop response channel
~~~~~~~~~~~~~~~~~~~~~~

.. table:: ``ssnp_rsp_t``, 274 bits

   ==========  =======  =====  =======
   Field       Bits     Width  Meaning
   ==========  =======  =====  =======
   ``id``      273:264  10     The message's ``id``
   ``state``   263:262  2      State the slice keeps, I or S
   ``dirty``   261      1      1 when the answer carries dirty data in two beats
   ``beat``    260      1      Data beat, 0 or 1
   ``poison``  259:256  4      Poison, one bit per 64-bit word
   ``data``    255:0    256    Dirty data beat
   ==========  =======  =====  =======

An answer without dirty data is one flit with ``dirty`` 0 and ``beat`` 0. An answer with dirty data is two flits, beat 0 then beat 1, back to back on the port with the same header and ``dirty`` 1. The state kept is S only for ``SSNP_SHARED``. After a dirty ``SSNP_SHARED`` answer with state S, the slice's copy is clean.

``o_ssnp_rsp_ready`` is high in every cycle after initialisation, because the agent reserves room for the data of a message before it sends the message.

Slice rules
~~~~~~~~~~~

The agent relies on the slices to keep these rules. A request is outstanding from its first flit's transfer until the slice accepts the last flit of its response.

- At most one request per granule is outstanding from a slice, with one exception. A slice may have several atomics to one granule outstanding, and the agent executes them in port order. At most four atomics are outstanding from a slice, whatever their granules. A slice never has an atomic and another request to the same granule outstanding together.
- A slice answers a snoop or recall for a granule in its writeback buffer, or one it has sent an Evict for, as if it still held the granule, with the data when it is dirty. It still expects its writeback or Evict to complete. A WriteBackFull or Evict that the slice had queued when a snoop or recall took the granule may still be sent. Its check finds the granule gone, and it completes as usual.
- A snoop or recall accepted after a response for the same granule sees that response.
- A slice accepts the snoop channel and answers every message without waiting on its own requests or on the response channel.
- A slice answers every message exactly once, in the forms given above.

The agent keeps these rules towards the slices:

- At most one snoop or recall message per granule is outstanding at a slice, from the message's transfer until the last flit of its answer.
- A snoop or recall message for a granule is not sent while an ``SRSP_DATA``, ``SRSP_COMP`` or ``SRSP_WB_COMP`` for that granule to the same slice is waiting to be accepted, and such a response is not made valid while a message for its granule is valid and not yet accepted. ``SRSP_ATOMIC``, ``SRSP_FENCE`` and ``SRSP_ERROR`` hold no message.
- Snoop messages to a slice have priority over recall messages to it, and recall messages to one slice are sent in the order the recall engine issues them.

The agent checks a subset of the slice rules and reports a violation as a slice protocol error (see `Errors`_). A violation it does not check leaves the agent's behaviour unspecified.

Atomics
-------

An atomic carries its operand in ``data[63:0]`` and, for compare-and-swap, the compare value in ``data[127:64]``. A 32-bit atomic uses ``data[31:0]`` and ``data[95:64]`` and the agent ignores the upper halves. ``poison[0]`` marks the operand and ``poison[1]`` the compare value poisoned. The address must be aligned to the size (``addr[1:0]`` zero for 32 bits, ``addr[2:0]`` zero for 64 bits), or the atomic is a protocol error. A 32-bit atomic addresses the low half of its 64-bit word when ``addr[2]`` is 0 and the high half when it is 1.

With ``old`` the memory value before the operation and ``op`` the operand, every operation returns ``old`` and writes:

============  =====  ==========================================================
``aop``       Code   New value
============  =====  ==========================================================
``AOP_ADD``   0      ``old + op``, modulo 2\ :sup:`32` or 2\ :sup:`64`
``AOP_SMIN``  1      the smaller of ``old`` and ``op`` as signed integers
``AOP_SMAX``  2      the larger as signed integers
``AOP_UMIN``  3      the smaller as unsigned integers
``AOP_UMAX``  4      the larger as unsigned integers
``AOP_AND``   5      ``old & op``
``AOP_OR``    6      ``old | op``
``AOP_XOR``   7      ``old ^ op``
``AOP_SWAP``  8      ``op``
``AOP_CAS``   9      ``op`` if ``old`` equals the compare value, else ``old``
``AOP_FADD``  10     ``old + op`` in binary32 or binary64
``AOP_FMIN``  11     minimumNumber of ``old`` and ``op``
``AOP_FMAX``  12     maximumNumber of ``old`` and ``op``
reserved      13-15  a protocol error
============  =====  ==========================================================

The three floating-point operations read ``old`` and ``op`` as IEEE 754 binary32 for ``ASIZE_32`` and binary64 for ``ASIZE_64``, and follow IEEE 754-2019 with these rules:

- ``AOP_FADD`` rounds to nearest, ties to even. There is no other rounding mode. Subnormal operands and results are kept and never flushed to zero. An exact zero sum of operands of opposite sign is +0, and the sum of two zeros of the same sign keeps that sign. A sum that overflows is infinity of its sign.
- A result that is a NaN is written as the format's canonical quiet NaN, ``0x7FC0_0000`` for binary32 and ``0x7FF8_0000_0000_0000`` for binary64. This covers a NaN operand and infinity minus infinity.
- ``AOP_FMIN`` and ``AOP_FMAX`` are minimumNumber and maximumNumber. -0 is below +0. When exactly one of ``old`` and ``op`` is a NaN, the result is the other one, unchanged. When both are NaNs, the result is the canonical quiet NaN. Any other result is one of the two inputs, bit for bit.
- Signaling and quiet NaNs are treated alike. No exception flag is kept or reported.

As for every operation, the slice gets ``old`` back, and a 32-bit operation changes only its half of the word.

Poison works per 64-bit word. The result is poisoned when the memory word was poisoned before the operation. The operation is performed on the values in all cases, and the word is poisoned afterwards when it was poisoned before, or when the operand was poisoned, or, for compare-and-swap, when the compare value was poisoned. A poisoned word therefore stays poisoned.

The atomic unit executes atomics near, in a line it holds unique, or far, at the home:

- **Near.** An atomic to a granule that the unit does not hold allocates a line and acquires the granule with a ReadUnique through the request tracker. The line is held from the acquisition's CompData until it is given up. CompAck for the acquisition is sent once the first queued atomic has executed. Atomics queued for a held line execute back to back in admission order. The line is given up when a snoop takes it (after the operation in progress), when a slice request needs the granule, or when the unit needs the line for another granule. Only a line with no queued atomics is chosen for that, least recently used first. A line given up other than by a snoop is written back with WriteBackFull. Once an atomic has executed on a line, the line is dirty.
- **Far.** When a snoop takes a held line while atomics for it are still queued, that counts as a loss. Two losses in a row for one granule switch it to far mode. The queued atomics, and new ones for the granule, are then sent to the home one at a time as ``FREQ_ATOMIC`` in admission order, each after the previous one's Comp. When no atomic for the granule is left queued, the granule leaves far mode and its loss count returns to zero. The loss count also returns to zero whenever the queue of a granule drains in near mode.

The floating-point codes go far like the others, and the home applies the rules above to them. A far atomic carries ``aop``, ``asize`` and the byte address in TXREQ, the operand in ``operand`` and the compare value in ``compare`` (low 32 bits for 32-bit atomics, the rest zero, and ``compare`` zero for operations other than compare-and-swap). The home returns the old value in ``result`` of its Comp, zero extended for 32 bits, with ``result_poison``. TXREQ has no poison field, so an atomic whose operand or compare value is poisoned is never sent far. When such an atomic reaches the head of a far-mode queue it is answered ``SRSP_ATOMIC`` with data zero and ``poison[0]`` set, it changes no memory and the poison event is logged.

A far atomic holds no data in the agent, so a snoop that meets one in flight is answered from the directory, as for an atomic acquisition in flight, and it is no loss. A far atomic refused with RetryAck is sent again after a grant of ``PCRD_ATOMIC`` with the same fields, and the next atomic of its granule waits for its Comp. ``PERF_ATOMIC_FAR`` counts the first TXREQ flit of each far atomic, so neither a reissue nor a poisoned atomic answered at the head of the queue is counted.

Atomic lines are not recorded in the directory and are never recalled. Before an atomic or an acquisition goes to the home, its check looks at the owning slice. If the directory shows the slice holding the granule, the agent recalls that granule from the slice (one ``SSNP_RECALL``), writes back any dirty data that the recall returns, and only then sends the ReadUnique or the far atomic. This holds for far atomics too.

Admission takes one request per cycle from the ports in round-robin order and keeps the order of each port. Atomics from several ports to one address execute in admission order. The interleaving of different ports is free. Every atomic result is consistent with one sequential order of all atomics and home-ordered writes to the address.

Fences
------

A fence names a stream (0 to 15), a kind and a scope. Every write is stamped with the current epoch of its stream at its ingress handshake, which for a writeback is the transfer of beat 0. Writes are WriteBackFull requests and atomics. All eight ports see the same epoch in one cycle.

A system-scope release closes the current epoch of its stream at its own ingress handshake. It covers every write of its stream whose handshake was in the same cycle or earlier, on any port. It completes (``SRSP_FENCE``) when every covered write has been performed and every earlier fence of the stream has completed. A write is performed:

- when the home's Comp arrives for the WriteBackFull that carried its data;
- when the SnpRespData that carried its data has been sent, if a snoop took it;
- when the Comp arrives for the recall or atomic-unit writeback that took over its data, which inherits the write's stamp;
- at execution, for a near atomic, and at the home's Comp for a far atomic;
- at its check, for a writeback whose data a snoop response had taken before it was checked. The check waits until the last beat of that SnpRespData has been sent;
- at its timeout, for a writeback whose tracker entry timed out.

Acquires of either scope and device-scope releases complete when every earlier fence of their stream has completed. Fences of one stream complete in ingress order, but the ``SRSP_FENCE`` responses of fences on different ports leave in any order. Two fences of one stream accepted in the same cycle are ordered by port number, lower first. Fences of different streams are independent.

At most four fences are outstanding per stream. A fifth fence of that stream is not accepted (``o_sreq_ready`` low on its port) until one completes.

The agent counts the outstanding writes of each stream and epoch, and a count never wraps. Once more than 231 writes of one stream and epoch are outstanding, the ports stop accepting writes of that stream within three cycles (``o_sreq_ready`` low on their port). They take them again once every count of the stream is back to 231 or less. Writes of other streams, fences and other requests are not held by this, except behind a held write on the same port.

Home-node link
--------------

Channels and flits
~~~~~~~~~~~~~~~~~~

.. table:: ``freq_t`` (TXREQ), 194 bits

   ===============  =======  =====  =======
   Field            Bits     Width  Meaning
   ===============  =======  =====  =======
   ``op``           193:191  3      Opcode (``freq_op_e``)
   ``txn``          190:183  8      Tracker index, 0 to 63 (bits 7:6 zero)
   ``addr``         182:135  48     Byte address, granule aligned except for atomics
   ``allow_retry``  134      1      1 if the home may answer with RetryAck
   ``aop``          133:130  4      Far atomic operation
   ``asize``        129      1      Far atomic size
   ``operand``      128:65   64     Far atomic operand
   ``compare``      64:1     64     Far compare-and-swap compare value
   ``parity``       0        1      Even parity, XOR of bits 193 to 1
   ===============  =======  =====  =======

.. table:: ``ftxrsp_t`` (TXRSP), 12 bits

   ==========  ====  =====  =======
   Field       Bits  Width  Meaning
   ==========  ====  =====  =======
   ``op``      11    1      0 SnpResp, 1 CompAck
   ``txn``     10:3  8      SnpResp: the snoop's ``txn``. CompAck: the ``dbid`` of CompData or Comp
   ``state``   2:1   2      SnpResp: state the agent keeps, I or S. CompAck: I
   ``parity``  0     1      Even parity, XOR of bits 11 to 1
   ==========  ====  =====  =======

.. table:: ``fdat_t`` (TXDAT and RXDAT), 287 bits

   ===============  =======  =====  =======
   Field            Bits     Width  Meaning
   ===============  =======  =====  =======
   ``op``           286:285  2      Opcode (``fdat_op_e``)
   ``txn``          284:277  8      CompData: tracker index. WriteData: the ``dbid`` of DBIDResp. SnpRespData: the snoop's ``txn``
   ``dbid``         276:269  8      CompData: the home's ID for CompAck. Zero on TXDAT
   ``state``        268:267  2      CompData: granted state. SnpRespData: state the agent keeps. WriteData: I
   ``data_valid``   266      1      WriteData: 0 when the data is marked invalid. 1 otherwise
   ``beat``         265      1      Data beat, 0 or 1
   ``hdr_parity``   264      1      Even parity, XOR of bits 286 to 265 and 263 to 260
   ``poison``       263:260  4      Poison, one bit per 64-bit word
   ``data``         259:4    256    Data beat
   ``data_parity``  3:0      4      Even parity per word, bit ``w`` the XOR of ``data[64w+63:64w]``
   ===============  =======  =====  =======

.. table:: ``fsnp_t`` (RXSNP), 53 bits

   ===========  =====  =====  =======
   Field        Bits   Width  Meaning
   ===========  =====  =====  =======
   ``op``       52:51  2      Opcode (``fsnp_op_e``)
   ``txn``      50:43  8      The home's snoop ID, returned in the answer
   ``granule``  42:1   42     Granule address (``addr[47:6]``)
   ``parity``   0      1      Even parity, XOR of bits 52 to 1
   ===========  =====  =====  =======

.. table:: ``frxrsp_t`` (RXRSP), 87 bits

   =================  =====  =====  =======
   Field              Bits   Width  Meaning
   =================  =====  =====  =======
   ``op``             86:84  3      Opcode (``frxrsp_op_e``)
   ``txn``            83:76  8      Tracker index (ignored for PCrdGrant)
   ``dbid``           75:68  8      Comp of a CleanUnique: ID for CompAck. DBIDResp: ID for WriteData
   ``pcrd_type``      67:66  2      RetryAck and PCrdGrant: credit type
   ``result``         65:2   64     Comp of a far atomic: old value
   ``result_poison``  1      1      Comp of a far atomic: the old value is poisoned
   ``parity``         0      1      Even parity, XOR of bits 86 to 1
   =================  =====  =====  =======

The bit positions above were printed from the package by a simulator and checked against a hand calculation. "Even parity" means that the XOR of the covered bits and the parity bit is zero.

========  ===========================  ====  ===============================================================
Channel   Opcode                       Code  Use
========  ===========================  ====  ===============================================================
TXREQ     ``FREQ_READ_SHARED``         0     Read for S
TXREQ     ``FREQ_READ_UNIQUE``         1     Read for U, also a converted CleanUnique and an atomic acquisition
TXREQ     ``FREQ_CLEAN_UNIQUE``        2     Upgrade from S to U without data
TXREQ     ``FREQ_WRITEBACK``           3     WriteBackFull of a dirty granule
TXREQ     ``FREQ_EVICT``               4     Clean eviction, only with ``CONFIG.EVICT_TO_HOME`` or after a late fill
TXREQ     ``FREQ_ATOMIC``              5     Far atomic
TXRSP     ``FTXRSP_SNP_RESP``          0     Snoop answer without data
TXRSP     ``FTXRSP_COMP_ACK``          1     Completion acknowledge
TXDAT     ``FDAT_SNP_RESP_DATA``       0     Snoop answer with dirty data, two beats
TXDAT     ``FDAT_WRITE_DATA``          1     Writeback data, two beats
RXDAT     ``FDAT_COMP_DATA``           2     Read data, two beats
RXSNP     ``FSNP_SHARED``              0     SnpShared
RXSNP     ``FSNP_UNIQUE``              1     SnpUnique
RXSNP     ``FSNP_CLEAN_INVALID``       2     SnpCleanInvalid
RXRSP     ``FRXRSP_COMP``              0     Completion
RXRSP     ``FRXRSP_COMP_FAILED``       1     CleanUnique failed, the shared copy was lost
RXRSP     ``FRXRSP_DBID_RESP``         2     Writeback accepted, send the data
RXRSP     ``FRXRSP_RETRY_ACK``         3     Request refused, wait for a credit grant
RXRSP     ``FRXRSP_PCRD_GRANT``        4     Credit grant for one held request
========  ===========================  ====  ===============================================================

The agent drives fields that a flit does not use as zero, and covers them by parity. On TXREQ, ``addr[5:0]`` is zero except for a far atomic. On TXDAT, ``dbid`` is zero, and a WriteData marked invalid has zero data and poison.

Transaction IDs
~~~~~~~~~~~~~~~

The ``txn`` of every agent request is the index of its tracker entry, 0 to 63. An entry is reused only after its transaction has ended at the home: after CompAck for a read or upgrade, after Comp for a writeback, Evict or far atomic, or after a CompFailed that no ReadUnique follows (a timed-out upgrade). The snoop ``txn`` and every ``dbid`` are the home's, and the agent returns them unchanged. RXRSP and RXDAT responses name the agent's entry in ``txn``, except PCrdGrant, whose ``txn`` is ignored.

Transactions
~~~~~~~~~~~~

====================  ========================  =====================================================================
Agent request         Home answers              Agent then sends
====================  ========================  =====================================================================
ReadShared            CompData x2 (S or U)      CompAck (``txn`` = ``dbid``) after both beats and the completion update
ReadUnique            CompData x2 (U)           CompAck after both beats and the completion update, or for an acquisition after the first atomic executed
CleanUnique           Comp (``dbid``)           CompAck after the completion update
CleanUnique           CompFailed                ReadUnique on the same entry, then as above
WriteBackFull         DBIDResp (``dbid``)       WriteData x2 (``txn`` = ``dbid``), then waits for Comp
Evict                 Comp                      nothing
Atomic                Comp (``result``)         nothing
any, AllowRetry 1     RetryAck (``pcrd_type``)  the same request again after a PCrdGrant of that type, AllowRetry 0
====================  ========================  =====================================================================

CompAck of a read or upgrade does not wait for the slice to accept ``SRSP_DATA`` or ``SRSP_COMP``, and may leave before or after that acceptance. The home may snoop the granule once CompAck has left, so the agent itself holds a snoop that meets such a response (see `Snoop and slice requests`_).

The home answers ReadShared with CompData of state S or U, and ReadUnique with state U. The two CompData beats of one transaction may arrive in either order and interleaved with beats of other transactions. The agent sends the two beats of a TXDAT granule in order, beat 0 then beat 1, with no other TXDAT flit between them. A converted CleanUnique is sent as a new ReadUnique flit with AllowRetry 1 (or 0 when it spends a banked grant).

The agent has at most one transaction per granule at the home at a time, counting from its TXREQ flit to the end of the transaction as listed above, and including requests held under Retry. Requests for one granule are sent in the order of its tracker chain (see `Ordering where operations meet`_).

Link credits
~~~~~~~~~~~~

Each channel flows under link credits. A cycle with a credit signal high passes one credit.

- **TX channels.** The agent sends a flit on TXREQ, TXRSP or TXDAT only while it holds a credit for that channel, and each flit spends one. A credit received in cycle ``t`` can be spent from cycle ``t+1``. The agent holds at most ``TX_CREDIT_MAX`` (15) credits per TX channel and the home must not give more.
- **RX channels.** After initialisation the agent gives ``RXSNP_CREDITS`` (8), ``RXRSP_CREDITS`` (16) and ``RXDAT_CREDITS`` (16) credits, one per cycle on each channel starting in cycle E+2 (so ``o_rxsnp_lcrd`` is high in cycles E+2 to E+9 and the other two in cycles E+2 to E+17). It returns one credit for each flit drained from its RX buffer, no earlier than the cycle after the flit. RX credits are advertised only for buffer space that drains without waiting on anything else. The home must not send an RX flit without a credit. The agent's behaviour is then unspecified.
- **RXSNP withholding.** The agent returns no RXSNP credit while a withholding condition holds (see `Forward progress`_). Credits held back are returned, one per cycle, once it clears.

Both sides start with zero credits after reset, since the home's link is reset with the agent. The home starts giving TX credits when it likes. The measurement conditions in `Performance targets`_ assume that it gives 15 per channel and returns each within four cycles.

Retry and credit grants
~~~~~~~~~~~~~~~~~~~~~~~

Credit types are ``PCRD_READ`` (ReadShared, ReadUnique, CleanUnique), ``PCRD_WRITE`` (WriteBackFull, Evict) and ``PCRD_ATOMIC`` (far atomic). The home names the type of the refused request in RetryAck.

- The first send of a request carries AllowRetry 1, unless a banked grant of its type is spent on it.
- RetryAck holds the request. Held requests of one type form a queue in the order of their RetryAcks.
- A PCrdGrant of a type reissues the oldest held request of that type with AllowRetry 0. Grants are fungible within their type.
- A grant that finds no held request of its type is banked. The next new request of that type spends it and goes with AllowRetry 0. A bank holds up to 63 grants per type.
- The home must not answer a request sent with AllowRetry 0 with RetryAck.
- A held request keeps its tracker entry and its data. Time held under Retry does not count towards the tracker timeout.
- A held CleanUnique that loses its shared copy is reissued as ReadUnique. A held WriteBackFull whose data a snoop takes is still reissued and sends its WriteData marked invalid.

Parity and poison
~~~~~~~~~~~~~~~~~

The agent generates even parity on every TX flit and checks every RX flit. On ``fdat_t`` the header parity covers ``op`` to ``beat`` and ``poison``, and each data word has its own parity bit. ``data_parity`` does not cover the poison bits.

- A header parity error on RXSNP, RXRSP or RXDAT drops the whole flit and returns its credit. It is fatal: it is logged, sets ``STATUS.FATAL`` and raises the interrupt. The transaction it carried is lost and only a reset of the agent with its link recovers. No timeout recovery is claimed for it.
- A data parity error on an RXDAT word poisons that word, which then travels on as poisoned data, and is logged.

Poison travels per 64-bit word through the agent unchanged: from CompData to ``SRSP_DATA``, from slice writeback data to WriteData, from slice snoop answers to SnpRespData, through recall and atomic-unit lines, and from ``result_poison`` to ``poison[0]`` of ``SRSP_ATOMIC``. Poison arriving at any port is counted and logged, once per flit. The ``result_poison`` bit of an RXRSP flit is counted and logged whatever the flit's ``op``. Poison that the agent sets itself, after a data parity error or a timeout, is not counted as poison received.

Home rules
~~~~~~~~~~

The agent relies on the home to keep these rules.

- The home serialises transactions per granule.
- After it completes a read or an upgrade to the agent (CompData, or Comp for a CleanUnique), it sends no snoop for that granule until it receives CompAck.
- After DBIDResp for a writeback, it sends no snoop for that granule until both WriteData beats have arrived. It sends Comp for a writeback only after both beats.
- It sends at most one snoop per granule to the agent at a time.
- Clean granules may leave the agent silently. The home may still snoop them and gets the answer I.
- The home sends the agent no snoop on behalf of the agent's own request. This is why an acquisition or far atomic recalls the granule from its slice first.
- A CleanUnique ordered after a snoop that invalidated the agent's copy is answered CompFailed.
- Retry credits follow `Retry and credit grants`_.
- The home sends the PCrdGrant for a refused request after its RetryAck. A grant that comes first finds no held request and is banked, so the refused request waits for a further grant.
- The home's link is reset with the agent.

Directory, snoops and recalls
-----------------------------

Request flow
~~~~~~~~~~~~

A coherent request is admitted into a tracker entry, which for a read or upgrade comes with a reserved fill line, and joins the chain of its granule (see `Tracker chains`_). When it reaches the head of the chain it is checked against the directory, the recall entries, the claims on dirty data and the atomic lines, and then:

- a ReadShared or ReadUnique goes to the home. Its CompData lands in the fill line, and the completion update sets the granule's state at the slice (allocating the region if it misses) before ``SRSP_DATA`` is sent. CompAck follows both CompData beats and the completion update, without waiting for the slice to accept the response;
- a CleanUnique that finds the granule S at the slice goes to the home as CleanUnique. One that finds it I, because a snoop or recall has taken the copy, goes as ReadUnique;
- a WriteBackFull that finds the granule U at the slice claims its data, which was written to a line at ingress. The granule becomes I, ``SRSP_WB_COMP`` goes to the slice, and WriteBackFull goes to the home. One that finds the granule S or I has lost its data to a snoop or recall. The granule becomes I, the slice gets ``SRSP_WB_COMP``, and nothing goes to the home;
- an Evict makes the granule I and completes with ``SRSP_COMP``. With ``CONFIG.EVICT_TO_HOME`` set, and the granule S or U at the slice before the update, an Evict also goes to the home on a writeback-class entry.

A region whose last present granule becomes I is invalidated.

Snoop answers
~~~~~~~~~~~~~

A snoop is answered from the directory alone, with SnpResp I, only when no slice can hold the granule. That is the case when the region misses or the granule is I, no recall entry holds it, no atomic line is held for it and no claim on its data is in flight. Otherwise:

=========================================================  =================================================================================================
Situation at the snoop's lookup                            Action and answer
=========================================================  =================================================================================================
Granule S or U at the owning slice                         Forward the snoop to the slice. Answer with the state the slice keeps, and with SnpRespData if it returned dirty data
Region under uncorrectable-error recovery                  Forward to the owning slice, whatever the recorded state
Recall message for the granule issued                      Wait for the slice's answer to the recall, then answer from its outcome
Recall entry holds the granule, message not yet issued     Forward the snoop. The recall sends its message later only if the slice still holds the granule
Claimed writeback before DBIDResp                          Take the data: SnpRespData with state I
Atomic line held                                           Take the line after the operation in progress: SnpRespData with state I
Atomic acquisition or slice read in flight                 Answer from the directory as it stands, as the home ordered the snoop first
=========================================================  =================================================================================================

A snoop that the table forwards is first held while its owning slice has a response for the granule not yet accepted (see `Slice rules`_).

SnpShared leaves the agent with at most S, SnpUnique and SnpCleanInvalid with I. The outcome updates the directory before the answer leaves. A granule whose owning slice answers S becomes S, and every other outcome makes it I. Snoops map to slice messages one to one (SnpShared to ``SSNP_SHARED`` and so on).

Allocation and victims
~~~~~~~~~~~~~~~~~~~~~~

A read or upgrade allocates its region, if the region misses, at its completion update. Every valid way therefore holds at least one present granule. The victim in the set is:

#. the lowest-numbered invalid way, if there is one;
#. otherwise the valid way with the fewest present granules (S or U);
#. among several such ways, the one named by the set's tree pseudo-LRU, walked from the root towards each subtree that holds a candidate.

The pseudo-LRU has seven bits per set, for a tree over ways 0 to 7. Every completion update that writes a way points the bits on its path away from that way. A valid victim is recalled. A completion update that needs a valid victim while its directory slice has no free recall slot does not allocate and is replayed.

Completion updates of requests that meet in one set are applied in the order they reach the set's directory slice, which the ports do not show. A testbench predicts the victim exactly only when the updates to a set are serialised. Otherwise it accepts any recall of a region that the rules allow.

Recalls
~~~~~~~

A recall takes every present granule of a region back from the slices. Recalls start for a valid victim, for a region with an uncorrectable state error, and, for a single granule, for an atomic or acquisition whose owning slice holds the granule.

- Each present granule gets one ``SSNP_RECALL`` to its owning slice. A region under uncorrectable-error recovery is treated as fully present and dirty, so all 32 granules get a message, four to each slice. The exceptions are a granule that a granule recall of its own holds, one whose forwarded snoop leaves the slice with I before its message is issued (see below), and one whose Evict, or WriteBackFull outside uncorrectable-error recovery or after a snoop left it S, is checked before its message is issued (see `Recall, fills, writebacks and Evicts`_).
- A recall message is held while its granule has a response to the slice still waiting to be accepted.
- A recall message is held from the lookup of a snoop of its granule until that snoop's outcome is applied. An outcome that leaves the slice with I ends the granule's recall without a message. After SnpShared answered S the recall holds the granule S, and its message follows the outcome without a line, unless a WriteBackFull of the granule is checked first. That writeback completes and is never sent, because any dirty data went to the home in SnpRespData, and the granule gets no message, also under uncorrectable-error recovery.
- A recall message is held while the granule has an upgrade at the home (see `Recall and upgrade`_). It waits for nothing else of the request channel.
- A message for a granule that may be dirty (U) is sent only with a line reserved for its data.
- Dirty data in an answer is claimed by the recall and kept in its line. A clean answer needs nothing more.
- The region returns to service once every granule has answered and every dirty granule is claimed. The claimed writebacks then go to the home as tracker entries allow, and requests to those granules chain behind them.
- A completion update into a region under recall waits until the recall ends, except for an upgrade that is at the home, whose update applies inside the recall entry. Under a single-granule recall only updates of that granule wait, and the rest of the region stays in service.
- At most 16 recalls are in progress. One free slot is kept per directory slice for victims.

Ordering where operations meet
------------------------------

Every change of coherence state is applied at one point per region, in a fixed order. The order of operations that reach that point in the same few cycles is internal, so each table gives every outcome the ports may show. A request's check takes place when it reaches the head of its granule's tracker chain (at admission when the chain is empty), and the request goes to the home only after it.

Tracker chains
~~~~~~~~~~~~~~

Requests for one granule (slice requests, atomic acquisitions, far atomics and writebacks) form a chain in admission order and are checked and sent one at a time. A claimed writeback of a recall or the atomic unit joins the chain ahead of every request that has not yet been sent, so it never waits behind another request. Requests that arrive after a claim chain behind it. The check:

- chains a slice request for a granule the atomic unit holds behind the unit's writeback of that line;
- starts a granule recall when an atomic acquisition or far atomic finds the owning slice holding the granule, and waits for the recall and for the writeback of any dirty data;
- confirms that a writeback's granule is still U at the slice;
- turns an upgrade into a ReadUnique when its shared copy is gone (see `Recall and upgrade`_).

Snoop and slice requests
~~~~~~~~~~~~~~~~~~~~~~~~

======================================================================  ============================================================
Snoop meets                                                             Outcome
======================================================================  ============================================================
Read in flight (before CompData)                                        The home ordered the snoop first. It is answered from the current state without waiting for the read, which completes as usual
Read or upgrade after its completion, before CompAck                    Cannot happen (see `Home rules`_)
Read or upgrade after CompAck, response not yet accepted by the slice   The snoop waits in the agent until the slice has accepted the last flit of the response, and is then forwarded. The slice answers from the state it was granted
CleanUnique, SnpShared                                                  Forwarded. The slice keeps S and the upgrade is unaffected
CleanUnique not sent or held under Retry, SnpUnique or SnpCleanInvalid  Forwarded. The upgrade is marked lost and is sent (or reissued) as ReadUnique. The slice gets ``SRSP_DATA`` U
CleanUnique at the home, SnpUnique or SnpCleanInvalid                   Forwarded. The home answers the upgrade CompFailed, and the agent sends ReadUnique on the same entry. The slice gets ``SRSP_DATA`` U
WriteBackFull before its check                                          Forwarded. The slice answers with the dirty data, which goes in SnpRespData. The writeback's check then finds the data gone, and it completes (``SRSP_WB_COMP``) and is never sent
WriteBackFull checked, before DBIDResp                                  The snoop takes the data from the line (SnpRespData, I). The writeback is either never sent, or sent with its WriteData marked invalid. Which one is free
WriteBackFull after DBIDResp                                            No snoop until the data has arrived. A later snoop sees I and is answered from the directory
Evict before its check                                                  Forwarded. The slice answers without data. The Evict then completes as usual
Evict after its check                                                   Answered from the directory (I). With ``EVICT_TO_HOME`` the Evict still goes to the home
======================================================================  ============================================================

The same rules apply to claimed writebacks of recalls and of the atomic unit, and to the WriteBackFull sent after a late fill. The SnpRespData that takes a writeback's data always precedes that writeback's invalid WriteData on TXDAT.

Snoop, recall and atomic line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================================  ============================================================
Snoop meets                         Outcome
==================================  ============================================================
Recall message issued               The snoop waits for the recall answer. Dirty data claimed by the recall goes in SnpRespData (I) and the recall's writeback of it is dropped or sent invalid, as above. A clean answer gives SnpResp I
Recall entry, message not issued    The snoop is forwarded. The recall message follows only if the slice still holds the granule afterwards (S after SnpShared)
Recall answered, data claimed       SnpRespData (I) from the recall line
Atomic line held                    After the operation in progress the line is given up to the snoop (SnpRespData, I). It counts as a loss if atomics are still queued
Atomic acquisition in flight        Answered as for a read in flight. It is no loss and the acquisition goes on
==================================  ============================================================

Recall and upgrade
~~~~~~~~~~~~~~~~~~

==================================================================================  ============================================================
Case                                                                                Outcome
==================================================================================  ============================================================
CleanUnique at the home when the recall reaches the granule                         The recall message for that granule waits. The home's Comp applies inside the recall entry (granule U), the slice gets ``SRSP_COMP``, and once it has accepted it the recall message is sent and the granule is recalled as U
CleanUnique at the home, home answers CompFailed                                    The granule is already I. The ReadUnique that follows is a read into a region under recall, and its fill waits for the recall to end
CleanUnique still chained or held under Retry                                       The recall takes the granule without waiting. The upgrade is marked lost and later sent as ReadUnique. Its fill waits for the recall to end
CleanUnique checked after the recall message for its granule has gone to the slice  Sent as ReadUnique. Its fill waits for that recall to end
==================================================================================  ============================================================

"At the home" means that the CleanUnique flit has been sent on TXREQ and neither RetryAck nor a completion has come back for it. At the ports: if the CleanUnique flit was sent before the recall message, the recall message follows the slice's acceptance of the upgrade's ``SRSP_COMP`` (or the upgrade fails at the home). Otherwise the upgrade goes to the home as ReadUnique and its ``SRSP_DATA`` follows the slice's answers to every recall message of the region.

Recall, fills, writebacks and Evicts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==========================================  ============================================================
Case                                        Outcome
==========================================  ============================================================
Recall against a queued fill response       The recall message waits until the slice has accepted the last flit of the response, so the slice answers from the state it was granted
Read completing into a region under recall  The completion update, and so the fill and CompAck, waits for the recall to end. The region is then allocated again
Recall against a slice writeback            The first of the two to reach the region's ordering point claims the data. If the recall's answer is first, the writeback completes (``SRSP_WB_COMP``) and is never sent, and the recall's writeback inherits its fence stamp. If the writeback's check is first, the recall sends no message for the granule, or drops the duplicate data of an answer already in flight. Under uncorrectable-error recovery the recorded state is lost, and a snoop may have taken the data before the error, so the writeback's check waits for the slice's answer to the recall message and always finds the data gone, unless a snoop's answer of S came first (see `Recalls`_)
Recall against a slice Evict                Either order. If the recall message is issued first, the slice answers clean. If the Evict's check is first, the recall sends no message for the granule. The Evict completes as usual
==========================================  ============================================================

Atomics and slice requests
~~~~~~~~~~~~~~~~~~~~~~~~~~

=================================================  ============================================================
Case                                               Outcome
=================================================  ============================================================
Slice request for a granule the atomic unit holds  The unit finishes the operation in progress, writes the line back (WriteBackFull), and the request chains behind that writeback. Queued atomics acquire the granule again after the request
Atomic for a granule the owning slice holds        The slice's copy is recalled, dirty data is written back, then the acquisition (near) or the atomic (far) goes to the home
Atomic and slice request to one granule            Checked in chain order. Each sees the state the other left
Atomics from several ports to one address          Executed in admission order, each port's order kept. The interleaving of ports is free
=================================================  ============================================================

Fences and writes
~~~~~~~~~~~~~~~~~

A write and a release on different ports are ordered by their ingress handshakes, never by admission. A write accepted in the same cycle as the release, or earlier, is covered even when it is still queued behind other requests at its port. A write accepted later is not covered. A writeback whose data a recall took is performed when the recall's writeback completes. If the writeback is checked after that claimed writeback's DBIDResp, its check waits until the claimed writeback's Comp has arrived, and the write is performed at the check that follows.

Rules settled by the protocol model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The protocol models (see the protocol model notes) found the cases below. Each rule binds the agent, and each case is a directed test of the top level.

- A claimed writeback of a recall joins its granule's chain behind every entry that has passed its check and ahead of every entry that has not. It never goes to the home while a read of the same granule still owes CompAck.
- A snoop outcome never raises a granule's state. Dirty data returned to a snoop always goes to the home in SnpRespData, and a writeback that had claimed the same data then sends its WriteData marked invalid.
- A snoop outcome that leaves the owning slice with I marks an upgrade of that granule lost, even when the upgrade was admitted after the snoop's lookup. A CompFailed always turns the upgrade into a ReadUnique.
- A CleanUnique whose check finds the granule I at the slice goes as ReadUnique, whatever took the copy.
- A ReadShared or ReadUnique whose check finds a recall message for its granule sent and its outcome not yet applied, whether the slice has answered or not, waits for the recall's outcome, and goes to the home only after any dirty data of that outcome has been written back.
- A CompFailed and the Comp of a far atomic need no CompAck.
- A snoop that would be forwarded to the owning slice waits while that slice has a response for the granule not yet accepted. CompAck no longer waits for that acceptance, so the home's rule on snoops after a completion does not cover it.
- An operation that has waited past ``CONFIG.STARVE_LIMIT`` at a directory slice's arbiter goes ahead of every other non-snoop source, oldest first.

Free orders
~~~~~~~~~~~

The following orders are free, and a testbench must accept any of them:

- responses to different requests on one slice port, and messages for different granules on one snoop channel;
- answers to snoops for different granules on TXRSP and TXDAT;
- requests for different granules on TXREQ;
- the interleaving of atomics from different ports;
- whether a writeback whose data a snoop took after its check is dropped or sent with invalid data;
- whether CompAck of a read or upgrade leaves before or after the slice accepts its response;
- whether a snoop to a granule under recall is forwarded ahead of the recall message or answered from the recall's outcome (a recall message counts as issued once the recall engine has committed to it, which the ports do not show);
- the completion order of fences of different streams.

Forward progress
----------------

Tracker classes
~~~~~~~~~~~~~~~

The 64 tracker entries are shared by class:

- reads, upgrades, atomic acquisitions and far atomics use at most 60;
- slice writebacks and Evicts (including Evicts sent with ``EVICT_TO_HOME``) use at most 63;
- claimed writebacks of recalls and of the atomic unit may use all 64, so one entry is always left for them.

These limits show at TXREQ as the number of transactions of each class outstanding at the home.

Resources of the snoop path
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The snoop virtual channel never waits on the home, apart from TX link credits, and waits on the request virtual channel only for a slice's acceptance of a response for the snoop's granule. Otherwise a snoop waits only on slice answers, on the operation in progress in an atomic line, and on arbitration. The first lookup of a snoop has top priority at its directory slice, and a repeated lookup of a waiting snoop gives every other slot to a waiting operation. Directory-answered SnpResp flits have top priority on TXRSP. Other TXRSP flits leave oldest first. TXDAT alternates granule by granule between snoop data and write data when both wait.

Withholding RXSNP credits
~~~~~~~~~~~~~~~~~~~~~~~~~

The agent withholds RXSNP credit returns while either of these holds:

- a state update, request check, recall operation, scrub or injection read has waited at its directory slice's arbiter for ``CONFIG.STARVE_LIMIT`` cycles (16 after reset) and has not yet been served;
- a TXRSP flit other than a directory-answered SnpResp (a forwarded snoop's answer or a CompAck) has waited ``CONFIG.STARVE_LIMIT`` cycles and has not yet been sent.

Withholding stops new snoops after at most eight more, so snoops alone cannot keep an operation or a flit waiting. Snoops already accepted keep their priority, so withholding never delays their answers. All returns are held, rather than one credit per waiting item, because the credit loop between the agent and the home is shorter than eight cycles, and one credit fewer would not open a slot.

Snoop answer bound
~~~~~~~~~~~~~~~~~~

Assume that:

- every slice holds ``i_ssnp_ready`` and ``i_srsp_ready`` high and answers every message with the first flit of its answer valid within ``R`` cycles of the message's transfer;
- the home keeps the agent supplied with TXRSP and TXDAT credits (15 per channel, each returned within four cycles);
- ``STARVE_LIMIT`` has its reset value 16, no error event occurs, and no recall covers the snoop's granule.

Then every snoop is answered (first flit valid on TXRSP or TXDAT) within ``2R + 1032`` cycles of its RXSNP flit. The terms are:

=====================================================  =========  ============================================================
Term                                                   Cycles     Reason
=====================================================  =========  ============================================================
Lookup, RXSNP flit to the decision                     5          Top priority at the directory slice
Wait for a response to the slice to be accepted        256        Four data responses at the port, each beat waiting up to 16 cycles for the line-buffer read, the done report, the retry delay and a lookup behind 31 others
Wait to send to the slice                              40         At most 31 other snoops and 4 queued recall messages ahead
Slice answer                                           R          Assumption
Outcome update                                         36         Withholding, at most 8 more snoops, pipeline
Answer on TXRSP or TXDAT                               128        At most 32 snoop granules alternating with write data
Tracker lifetime ``T``, rounded up                     512 + R    Sum of the above with margin
Wait for a free snoop tracker in the RX buffer         T + 8      Every tracker held then frees within ``T``
Bound                                                  2T + 8     ``2R + 1032``
=====================================================  =========  ============================================================

The atomic unit writes a line in the fourth stage of its pipeline. A snoop that finds a held line waits for it to drain and be copied out, which takes at least 8 cycles once the line's last atomic has written, and looks up again after its retry delay (22 cycles from one lookup result to the next). The later write adds a cycle to the drain, which costs at most one retry more. Two retries (44 cycles) fit in the 47 cycles by which ``T`` exceeds the sum of its terms, so the bound stands. Lines given up together are copied one at a time, lowest line first, and that wait is not counted.

Recalls and error events
^^^^^^^^^^^^^^^^^^^^^^^^

A snoop whose granule is recalled waits for the outcome of its granule's recall, so the bound above does not hold for it. The table below gives the longer lifetimes for a correctable directory error, a victim recall and an uncorrectable-error recall, with the region's other 31 granules recalled too. They hold under the first two assumptions above, with ``STARVE_LIMIT`` 16, and these:

- no other recall has messages still to send, or outcomes waiting at the snoop's directory slice;
- at most 8 snoops wait at one directory slice at a time for a recall, an atomic line or a slice's acceptance of a response. More waiting snoops can no longer keep an update from being served, because their retries give every other slot to a waiting operation, but the terms below are not derived for them.

A snoop looked up before the recall message for its granule is issued is forwarded, so a message held by an upgrade at the home or waiting for a recall-class line does not hold the snoop.

A snoop that waits retries its lookup every 22 cycles (16 cycles of retry delay, the queued lookup and P0 to P3). At most 8 such lookups take P0 slots, so one update of a directory slice waits at most the 36 cycles of the outcome update plus 8, 44 cycles in all.

=====================================================  =============  ============================================================
Term                                                   Cycles         Reason
=====================================================  =============  ============================================================
Correctable error (lookup, update or scrub)            0              The operation that reads the error writes the corrected codeword in its own P3 slot and decides as for a sound row. A scrub read is one of the non-snoop sources already counted in the outcome update
Recall message to the slice                            40             As a snoop message: at most 31 snoops and 4 recall messages ahead at the port
Slice answer to the recall                             R              Assumption
Answer to the recall engine                            72             At most 31 other answers of the region reported first, one a cycle, the two line-buffer beats of each dirty one, and the crossbar's answer registers
Recall outcomes at the directory slice                 1408           The granule's outcome and up to 31 others of the region, each 44 cycles
Next lookup                                            22             Retry delay, queued lookup, P0 to P3
Wait for the recall outcome ``W``                      1542 + R       Sum of the five terms above
Uncorrectable-error recall, tracker lifetime ``T_UE``  2064 + 2R      ``T + W`` and 8 more for the retries in the outcome update of ``T``, rounded up. A snoop that finds the message issued waits ``W`` and then takes the claimed data or is forwarded as usual. One looked up before the message is issued is forwarded, and the message waits for its outcome
Response to the slice not yet accepted                 256            As in the first table. The recall message waits for it, and the snoop waits for the message
Commit of the granule's message                        72             At most 31 other granules of the entry ahead, one a cycle, and 40 cycles for the ports to take the messages ahead
Victim recall, tracker lifetime ``T_V``                2016 + R       First lookup (5), the two terms above, ``W``, and the answer on TXRSP or TXDAT (128), rounded up. A snoop that finds the message issued waits ``W`` and then takes the claimed data or is answered I from the directory. One looked up before the message is issued is forwarded, and the message waits for its outcome
Bound with an uncorrectable-error recall in progress   2T_UE + 8      ``4R + 4136``
Bound with victim recalls and corrections only         2T_V + 8       ``2R + 4040``
=====================================================  =============  ============================================================

With correctable errors alone the first bound holds. RX data parity errors, poison, unexpected home responses, slice protocol errors on requests and an uncorrectable way that waits for room in the RAS unit's queue (its snoops are forwarded as usual) change no term of either table. A snoop answer that breaks the slice rules (codes 7 to 10) takes the slice outside the assumption on ``R``.

The bound covers neither the error events that the specification marks as breaking coherence nor those after which it expects a reset:

- RX header parity errors. A dropped RXSNP flit is never answered. A dropped Comp, or both dropped CompData beats of a read, leave the entry to the tracker timeout, and a read that loses only one beat waits until reset;
- both tag copies of a way uncorrectable, which is fatal and quarantines the set until reset;
- tracker timeouts, after which late responses still use their entries;
- snoop timeouts, whose answer time is set by the threshold rather than by the terms above;
- recall timeouts, after which a later recall message that would reuse the timed-out message's ID waits for the slice's late answer, which may never come;
- errors of three or more bits in one codeword, which are outside the fault model.


Invariants
----------

Each invariant is stated as the harness checks it at the ports. The harness keeps a shadow of the state each slice holds, from the responses the slice accepts (``SRSP_DATA`` and the ``SRSP_COMP`` of an upgrade grant their state), from the slice's answers to snoops and recalls (the state kept), and from ``SRSP_WB_COMP`` and the Evict's ``SRSP_COMP`` (I). It keeps a shadow of the agent's state at the home from CompData, Comp, snoop answers and completed writebacks and Evicts. The invariants hold in the absence of the error events marked as breaking coherence in `Errors`_.

#. **Inclusion.** While the shadow shows the owning slice holding a granule in state X, the agent treats the granule as held in state X or higher. Every snoop for the granule reaches that slice, as a forwarded snoop or as a recall message whose answer it waits for. Every recall of the granule's region sends that slice a recall message for the granule.
#. **Directory-only answers.** Consider a snoop for which no message to the owning slice for its granule was answered between the snoop's acceptance and its answer. It is answered either SnpResp I, while the shadow shows the slice holding I, or SnpRespData with data the agent holds in a claim or an atomic line.
#. **Single unique holder.** The agent grants a slice U, and the atomic unit executes on a line, only while the agent's home shadow is U for the granule. At no cycle do the home shadow and a CPU cache model both hold the granule U.
#. **Dirty data leaves once.** Between two grants of U to the agent for a granule, the agent sends the granule's data with ``data_valid`` 1 at most once, in a SnpRespData or a WriteData. It sends it exactly once if the GPU dirtied it in that time (a slice's dirty answer or writeback, or an executed atomic). Every other WriteData for the granule in that time is marked invalid.
#. **Release.** A system-scope release on stream ``s`` accepted in cycle ``t`` completes only after every write of stream ``s`` accepted on any port in cycle ``t`` or earlier has been performed as defined in `Fences`_. For writes that went to the home that means their Comp has arrived, and for writes taken by a snoop that their SnpRespData has been sent.
#. **Snoop answer bound.** Every snoop is answered within ``2R + 1032`` cycles of its acceptance under the assumptions of `Snoop answer bound`_.

Errors
------

Every error event is logged: it sets its bit in ``IRQ_RAW``, increments its counter (saturating), and is captured in the first-error registers when they are free. The interrupt follows ``IRQ_STATUS``.

===============================  ================================================================================================  ==========  =========  ===========  ====
Event                            Seen at the ports                                                                                 IRQ bit     Counter    Type (unit)  Breaks coherence
===============================  ================================================================================================  ==========  =========  ===========  ====
RX header parity                 Flit dropped, its credit returned. ``STATUS.FATAL`` set. The transaction is lost                  FATAL       PARITY     1 (0)        yes
Both tag copies uncorrectable    ``STATUS.FATAL`` set. Snoops to every region of the set are forwarded and the way is not used     FATAL       DIR_UE     2 (2)        yes
Directory state uncorrectable    The region is recalled (up to 32 recall messages). Its snoops are forwarded meanwhile             DIR_UE      DIR_UE     3 (2)        no
Tracker timeout                  The requester gets a poisoned completion. The entry keeps its fabric duties                        TRK_TMO     TIMEOUT    4 (3)        yes
Snoop timeout                    The home gets SnpRespData I with every word poisoned                                               SNP_TMO     TIMEOUT    5 (4)        yes
Recall timeout                   Unanswered granules count as answered I, and possibly dirty ones as dirty with poisoned data      SNP_TMO     TIMEOUT    6 (5)        yes
Unexpected home response         Flit dropped, credit returned                                                                      UNEXP       PROTOCOL   7 (0)        no
Slice protocol error             ``SRSP_ERROR``, or the snoop answer handled as described below                                    PROTOCOL    PROTOCOL   8 (1, 4, 5)  no
RX data parity                   The word is poisoned and travels on                                                               DATA_PAR    PARITY     9 (0)        no
Poison received                  Carried on per word                                                                               POISON      POISON     10 (1 or 0)  no
Directory correctable            Nothing. Corrected and written back                                                               DIR_CE      DIR_CE     11 (2)       no
===============================  ================================================================================================  ==========  =========  ===========  ====

Fabric parity
~~~~~~~~~~~~~

A header parity error is checked on every RXSNP, RXRSP and RXDAT flit, whatever its ``op``. The captured syndrome holds the channel. A dropped Comp, or both dropped CompData beats of a read, leave the entry to the tracker timeout. A read that loses only one of its beats waits until the reset that the error needs anyway, because its timer stopped at the first beat (see `Timeouts`_). A dropped snoop leaves the home waiting. Recovery is a reset of the agent with the slices and the link. A data parity error is counted once per flit, and the syndrome holds the mask of the failing words.

Directory errors
~~~~~~~~~~~~~~~~

Each directory way holds a 72-bit state codeword (64 state bits under SECDED) and two copies of a 38-bit tag codeword (30-bit tag and a valid bit under SECDED). Any lookup, update or scrub read checks the codewords of the whole set.

- A single-bit error is corrected, and the corrected codeword is written back by the same operation. A double-bit error in one tag copy while the other copy decodes is repaired from that copy. Both count as correctable.
- A double-bit error in the state codeword of a valid way starts uncorrectable-error recovery. The region is treated as fully present and dirty, its snoops are forwarded, and a recall of all 32 granules starts. Possibly dirty granules need lines, so every message carries a line reservation. When every granule has answered and every dirty one is claimed, the way is invalidated with correct check bits, ``IRQ_RAW.UE_DONE`` is set, and the region is back in service. Completion updates into the region wait until then, as under any recall (see `Recalls`_), and so do the checks of atomic acquisitions and far atomics. A writeback is checked as `Recall, fills, writebacks and Evicts`_ describes. An Evict completes without waiting for the recovery, and its granule then gets no recall message unless that message has already been issued. A double-bit error in the state codeword of an invalid way is logged as a correctable error (``DIR_CE``, type 11), and the way is rewritten invalid.
- Both tag copies uncorrectable is outside the fault model. It is fatal, and the set is quarantined until reset. No way of the set is allocated again: a read or upgrade to a region that misses in the set completes without allocating, and a writeback or Evict that misses there is checked as for a granule held U, so its data goes to the home. Every snoop to a region of that set is forwarded to its owning slice. The captured address is zero.
- Errors of three or more bits in one codeword are outside the fault model.

The RAS unit holds up to eight regions under recovery, shared by the four directory slices. Directory slice ``d`` (0 to 3) queues a new region only while at least ``d + 1`` entries are free, so slices that detect errors in the same cycle never compete for one entry. When a slice finds no room, the uncorrectable way is neither reported, counted nor captured, and nothing is queued. The way keeps its uncorrectable codeword, so the region is still treated as fully present and dirty: its snoops are forwarded, and writebacks, Evicts and completions to it wait. The first lookup, update or scrub read of the set after room is free queues the region and reports the error then. An entry frees when its way is rewritten invalid, so ``STATUS.UE_BUSY`` reads 1 from the first queued region until the last one is back in service.

Scrub reads one set of each directory slice every ``SCRUB_INTERVAL`` cycles while ``CONFIG.SCRUB_EN`` is set, walking sets 0 to 127 in turn. Scrub takes only free arbiter slots and is covered by the withholding rule.

Error injection
~~~~~~~~~~~~~~~

Writing 1 to ``INJ_CTRL.ARM`` makes the RAS unit read the chosen set of the chosen directory slice and write the chosen codeword of the chosen way back with ``INJ_MASK`` XORed into its stored bits. This write is the next write of that codeword: the first operation of any kind that reaches the set after ``ARM`` is written makes it, which is normally the RAS unit's own read. A way whose state codeword is already uncorrectable, or whose tag copies are both uncorrectable, is not rewritten this way, and the corruption waits for that way's next regular write. ``ARM`` reads 1 until the corrupting write has been made. A scrub read of the set follows at once, whether or not scrub is enabled, and reports what it finds as for any other error. An operation in the set between the corrupting write and that read reads the error first and reports it, unless it rewrites the chosen way from data read before the corrupting write, in which case the error is gone and nothing is reported. One mask bit gives a correctable error and two give an uncorrectable one. The mask bits are numbered over the stored codeword. Only bits 71 to 0 (state) or 37 to 0 (tag) are used. With ``CODEWORD`` 3 the same mask is XORed into both tag copies in one write, so a two-bit mask leaves both copies uncorrectable.

Timeouts
~~~~~~~~

Timeout thresholds are counted in units of 16 cycles, and a threshold of ``N`` fires between ``16N - 16`` and ``16N + 16`` cycles after its start. A threshold of zero disables the timeout.

The tracker timer of an entry runs while the entry waits for the home. That is from its TXREQ flit to its last expected response, paused from a RetryAck to the reissue. For a read the timer stops at the first CompData beat, because the home has answered by then. The completion update still starts after the second beat, so a timeout never meets an update in flight. When it fires, the requester gets its completion at once, and the entry keeps its line and its duties at the home:

==========================  =====================================================================  ============================================================================================
Request                     Completion at the timeout                                              Late response from the home
==========================  =====================================================================  ============================================================================================
ReadShared or ReadUnique    ``SRSP_DATA`` with state I and every word poisoned. The slice must     CompData: CompAck at once, then WriteBackFull of the data if granted U, or Evict if granted S
                            not install the granule, and the directory does not record it
CleanUnique                 As above. The slice drops its S copy. The directory keeps S, which      Comp: CompAck, then Evict. CompFailed: nothing
                            only costs a forwarded snoop later
Atomic acquisition          Every queued atomic of the line gets ``SRSP_ATOMIC`` with data zero    CompData: CompAck, then WriteBackFull of the data
                            and ``poison[0]`` set
Far atomic                  ``SRSP_ATOMIC`` with data zero and ``poison[0]`` set                    Comp: dropped
WriteBackFull               Nothing at the slice (``SRSP_WB_COMP`` went at the check). The write   DBIDResp: WriteData. Comp: entry freed
                            counts as performed for fences
Evict                       Nothing at the slice                                                   Comp: entry freed
==========================  =====================================================================  ============================================================================================

The Evict and WriteBackFull sent after a late response are sent whatever ``CONFIG.EVICT_TO_HOME`` holds, and are claimed writebacks for the ordering rules.

The snoop timer runs from the RXSNP flit, paused while the snoop is held for a response to its owning slice not yet accepted. When it fires, the agent answers SnpRespData with state I, data zero, ``data_valid`` 1 and every poison bit set, and records the granule as I. A recall message's timer runs from the cycle its message is first valid. When it fires, the granule counts as answered I, and if it may be dirty, as dirty with all words poisoned, so the home later receives a poisoned WriteBackFull. The poisoned data is written into a line through the crossbar's line-buffer write port, where each beat goes ahead of writeback and atomic-unit data once it has waited 8 cycles. A late answer from the slice is discarded, and the message stays outstanding until it arrives, so no other message for that granule goes to the slice until then. Its ID stays in use as well, so a later recall message that would carry the same ID waits for that answer.

After a tracker, snoop or recall timeout the invariants no longer hold for the granule concerned, and software is expected to reset the agent.

Unexpected home responses
~~~~~~~~~~~~~~~~~~~~~~~~~

An RXRSP or RXDAT flit is unexpected when its ``txn`` is 64 or more, names an idle entry, or names an entry that does not wait for that opcode. Reserved opcodes and a PCrdGrant or RetryAck with ``pcrd_type`` 3 are unexpected too. The flit is dropped, its credit returned, and the event logged with ``txn``, opcode and channel in the syndrome. An RXSNP flit with the reserved opcode 3 is logged the same way and answered as SnpCleanInvalid.

Slice protocol errors
~~~~~~~~~~~~~~~~~~~~~

==========  ==================================================================================  =============================================================
Code        Violation                                                                           Handling
==========  ==================================================================================  =============================================================
1           Coherent request on a port other than the granule's owning slice                     ``SRSP_ERROR`` (after both beats of a writeback), no state change
2           Reserved ``op`` (7) or reserved ``aop`` (13 to 15)                                   ``SRSP_ERROR``
3           Atomic address not aligned to its size                                               ``SRSP_ERROR``
4           Writeback beat sequence broken: a beat 1 without its beat 0, or a beat 0 not         ``SRSP_ERROR`` for the broken writeback. The next flit is taken as a new request
            followed at once by its beat 1 with the same header
5           Fifth atomic outstanding from a slice                                                ``SRSP_ERROR``, not executed
6           Coherent request for a granule while the same port has a coherent request for it    ``SRSP_ERROR``, no state change
            outstanding
7           Snoop answer with an ``id`` that has no message outstanding at that port             Answer dropped (both beats if dirty)
8           Snoop answer keeping U, or keeping S after a message other than ``SSNP_SHARED``      Treated as keeping I
9           Snoop answer beat sequence broken                                                    The answer is taken as clean, and its data discarded
10          Snoop answer with dirty data to a message for which the agent reserved no line       The answer is taken as clean, and its data discarded
==========  ==================================================================================  =============================================================

The syndrome holds the code. The captured unit is the slice crossbar and the instance the slice port, except for code 10, which the snoop engine or the recall engine reports with instance 0 and the granule's address. The agent reserves a line for every message whose granule may be dirty at the slice (recorded U, held U by a recall entry, or in a region whose state an uncorrectable error lost). A slice that keeps S holds the granule clean, so only a slice that answers dirty for a granule recorded S reaches code 10. An atomic and another request to one granule from one slice is not checked.

Code 6 is checked when the request is admitted to a request tracker. The request is flagged when it was sent before the slice accepted the last flit of the earlier request's response, and a request sent in the same cycle as that acceptance counts as sent before it. A request sent after the slice has accepted the last flit of the earlier response is never flagged. Requests answered ``SRSP_ERROR`` for codes 1 to 5 do not count as earlier requests.

Registers
---------

The APB4 completer decodes a 12-bit byte address. Registers are 32 bits wide and word aligned. Every transfer takes exactly two cycles after initialisation: ``o_pready`` is high in the first cycle of the access phase. A read returns the register's value in the previous cycle (the setup phase, or the last cycle of a transfer stalled by initialisation). A write takes effect at the end of the access cycle, for the byte lanes whose ``i_pstrb`` bit is set. ``o_pslverr`` is high with ``o_pready`` for an address that is not in the map, including any address with ``i_paddr[1:0]`` not zero. Such a read returns zero and such a write changes nothing. Writes to read-only registers and bits are ignored without error. Reserved bits read zero.

Access types: RO read only, RW read and write, W1C write 1 to clear, W1S write 1 to set. Counters are 32 bits, saturate at ``0xFFFF_FFFF``, and are cleared by ``CNT_CTRL``.

=========  ====================  ======  ===============  ==================================================
Offset     Name                  Access  Reset            Description
=========  ====================  ======  ===============  ==================================================
``0x000``  ``ID``                RO      ``0x0052_5046``  Block identifier, ASCII "RPF"
``0x004``  ``VERSION``           RO      ``0x0001_0001``  Major version in 31:16, minor in 15:0
``0x008``  ``HWCFG``             RO      ``0x9020_4048``  Sizes
``0x010``  ``STATUS``            RO      ``0x0000_0001``  Status
``0x020``  ``CONFIG``            RW      ``0x0000_1000``  Configuration
``0x024``  ``SCRUB_INTERVAL``    RW      ``0x0000_0400``  Cycles between scrub reads
``0x028``  ``TRK_TIMEOUT``       RW      ``0x0000_0100``  Tracker timeout threshold
``0x02C``  ``SNP_TIMEOUT``       RW      ``0x0000_0100``  Snoop and recall timeout threshold
``0x040``  ``IRQ_STATUS``        W1C     ``0x0000_0000``  Enabled pending events
``0x044``  ``IRQ_ENABLE``        RW      ``0x0000_03DA``  Interrupt enables
``0x048``  ``IRQ_RAW``           RO      ``0x0000_0000``  Pending events before enabling
``0x050``  ``ERR_INFO``          RO/W1C  ``0x0000_0000``  First error
``0x054``  ``ERR_ADDR_LO``       RO      ``0x0000_0000``  First error address, bits 31:0
``0x058``  ``ERR_ADDR_HI``       RO      ``0x0000_0000``  First error address, bits 47:32 in 15:0
``0x05C``  ``ERR_SYNDROME``      RO      ``0x0000_0000``  First error syndrome
``0x080``  ``CNT_DIR_CE``        RO      ``0x0000_0000``  Correctable directory errors
``0x084``  ``CNT_DIR_UE``        RO      ``0x0000_0000``  Uncorrectable directory errors, fatal tag errors included
``0x088``  ``CNT_PARITY``        RO      ``0x0000_0000``  Fabric header and data parity errors
``0x08C``  ``CNT_POISON``        RO      ``0x0000_0000``  Flits received with poison
``0x090``  ``CNT_TIMEOUT``       RO      ``0x0000_0000``  Tracker, snoop and recall timeouts
``0x094``  ``CNT_PROTOCOL``      RO      ``0x0000_0000``  Slice protocol errors and unexpected home responses
``0x0A0``  ``PERF_SNP_DIR``      RO      ``0x0000_0000``  Snoops answered without a message to a slice
``0x0A4``  ``PERF_SNP_FWD``      RO      ``0x0000_0000``  Snoops forwarded to a slice
``0x0A8``  ``PERF_RECALL``       RO      ``0x0000_0000``  Recall messages sent
``0x0AC``  ``PERF_READ``         RO      ``0x0000_0000``  ReadShared and ReadUnique requests accepted from slices
``0x0B0``  ``PERF_WRITEBACK``    RO      ``0x0000_0000``  WriteBackFull requests sent to the home, reissues excluded
``0x0B4``  ``PERF_ATOMIC_NEAR``  RO      ``0x0000_0000``  Atomics executed in the atomic unit
``0x0B8``  ``PERF_ATOMIC_FAR``   RO      ``0x0000_0000``  Far atomics sent to the home, reissues excluded
``0x0C0``  ``INJ_CTRL``          RW/W1S  ``0x0000_0000``  Injection target and arm
``0x0C4``  ``INJ_MASK0``         RW      ``0x0000_0000``  Injection mask, codeword bits 31:0
``0x0C8``  ``INJ_MASK1``         RW      ``0x0000_0000``  Injection mask, codeword bits 63:32
``0x0CC``  ``INJ_MASK2``         RW      ``0x0000_0000``  Injection mask, codeword bits 71:64 in 7:0
``0x0FC``  ``CNT_CTRL``          W1S     ``0x0000_0000``  Counter clear
=========  ====================  ======  ===============  ==================================================

Every other address is unmapped.

Register fields
~~~~~~~~~~~~~~~

.. list-table:: ``HWCFG`` (0x008)
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 3:0
     - ``SLICES``
     - 8
     - L2 slice ports
   * - 7:4
     - ``DIR_SLICES``
     - 4
     - Directory slices
   * - 15:8
     - ``TRACKERS``
     - 64
     - Request trackers
   * - 23:16
     - ``SNP_TRACKERS``
     - 32
     - Snoop trackers
   * - 30:24
     - ``RECALLS``
     - 16
     - Recall entries
   * - 31
     - ``FP_ATOMICS``
     - 1
     - The floating-point atomics ``AOP_FADD``, ``AOP_FMIN`` and ``AOP_FMAX`` are present

.. list-table:: ``STATUS`` (0x010), read only
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - ``INIT_DONE``
     - 1
     - Directory initialisation finished. Every read that completes returns 1, one stalled by initialisation included
   * - 1
     - ``FATAL``
     - 0
     - A fatal error has occurred. Cleared only by reset
   * - 2
     - ``UE_BUSY``
     - 0
     - An uncorrectable-error recovery is in progress
   * - 3
     - ``QUARANTINE``
     - 0
     - A set is quarantined after a fatal tag error

.. list-table:: ``CONFIG`` (0x020)
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - ``EVICT_TO_HOME``
     - 0
     - Send every slice Evict to the home as ``FREQ_EVICT``. Takes effect for Evicts checked after the write
   * - 1
     - ``SCRUB_EN``
     - 0
     - Background scrub enabled
   * - 15:8
     - ``STARVE_LIMIT``
     - 16
     - Cycles an arbiter source or a TXRSP flit waits before RXSNP credits are withheld. 0 acts as 1

.. list-table:: ``SCRUB_INTERVAL``, ``TRK_TIMEOUT``, ``SNP_TIMEOUT`` (0x024 to 0x02C)
   :header-rows: 1
   :widths: 20 10 10 60

   * - Register
     - Bits
     - Reset
     - Meaning
   * - ``SCRUB_INTERVAL``
     - 23:0
     - 1024
     - Cycles between successive scrub reads in each directory slice. 0 acts as 1
   * - ``TRK_TIMEOUT``
     - 15:0
     - 256
     - Tracker timeout in units of 16 cycles (4,096 cycles after reset). 0 disables
   * - ``SNP_TIMEOUT``
     - 15:0
     - 256
     - Snoop and recall timeout in units of 16 cycles. 0 disables

``IRQ_RAW``, ``IRQ_ENABLE`` and ``IRQ_STATUS`` share one bit layout. An event sets its bit in ``IRQ_RAW``. ``IRQ_STATUS`` reads ``IRQ_RAW & IRQ_ENABLE``, and writing 1 to one of its bits clears that bit in ``IRQ_RAW``, whatever the enable. An event in the same cycle as the clear wins. ``o_irq`` is driven from a register and is high one cycle after any bit of ``IRQ_STATUS`` is set. ``IRQ_ENABLE.FATAL`` is read only and always 1.

.. list-table:: Interrupt bits
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bit
     - Field
     - Enable reset
     - Event
   * - 0
     - ``DIR_CE``
     - 0
     - Correctable directory error
   * - 1
     - ``DIR_UE``
     - 1
     - Uncorrectable directory state error, recovery started
   * - 2
     - ``UE_DONE``
     - 0
     - A region under recovery is back in service
   * - 3
     - ``FATAL``
     - 1
     - RX header parity error, or both tag copies uncorrectable
   * - 4
     - ``DATA_PAR``
     - 1
     - RX data parity error
   * - 5
     - ``POISON``
     - 0
     - Poison received at a port
   * - 6
     - ``TRK_TMO``
     - 1
     - Tracker timeout
   * - 7
     - ``SNP_TMO``
     - 1
     - Snoop or recall timeout
   * - 8
     - ``PROTOCOL``
     - 1
     - Slice protocol error
   * - 9
     - ``UNEXP``
     - 1
     - Unexpected home response or snoop opcode

The first-error registers capture the first event after reset or after ``ERR_INFO.VALID`` is cleared. Of several events in one cycle, the one with the lowest type code is captured, and among equal types the lowest unit and instance. A later event while ``VALID`` is set only sets ``OVERFLOW``. Writing 1 to ``VALID`` clears every capture register and rearms the capture.

.. list-table:: ``ERR_INFO`` (0x050)
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - ``VALID``
     - W1C
     - An error has been captured
   * - 1
     - ``OVERFLOW``
     - RO
     - Another error occurred after the capture
   * - 7:4
     - ``TYPE``
     - RO
     - Type code from the error table (1 to 11)
   * - 11:8
     - ``UNIT``
     - RO
     - 0 fabric port, 1 slice crossbar, 2 directory slice, 3 request tracker, 4 snoop engine, 5 recall engine, 6 atomic unit, 7 fence engine, 8 RAS unit
   * - 14:12
     - ``INSTANCE``
     - RO
     - Directory slice or slice port, else 0
   * - 22:16
     - ``SET``
     - RO
     - Directory set (directory errors only)
   * - 26:24
     - ``WAY``
     - RO
     - Directory way (directory errors only)
   * - 29:28
     - ``CODEWORD``
     - RO
     - 0 state, 1 tag copy 0, 2 tag copy 1 (directory errors only)

``ERR_ADDR_LO`` and ``ERR_ADDR_HI`` hold the byte address of the region (directory errors and recall timeouts) or the granule (other events), or zero where none is known (header parity, fatal tag errors, unexpected responses and snoop opcodes, poison on RXRSP, whose flit carries no address, and slice protocol error 7). For a slice protocol error the granule is that of the request flit, that of the open WriteBackFull when another flit breaks it (code 4), and that of the message answered for codes 8 and 9 (for a broken answer, the message whose answer was left open).

.. list-table:: ``ERR_SYNDROME`` (0x05C) by type
   :header-rows: 1
   :widths: 30 70

   * - Type
     - Content
   * - 1 RX header parity
     - 1:0 channel (0 RXSNP, 1 RXRSP, 2 RXDAT)
   * - 2 both tag copies uncorrectable
     - 7:0 syndrome of copy 0, 15:8 syndrome of copy 1
   * - 3, 11 directory errors
     - 7:0 SECDED syndrome of the codeword
   * - 4 tracker timeout
     - 5:0 tracker index
   * - 5 snoop timeout
     - 7:0 the home's snoop ``txn``
   * - 6 recall timeout
     - 3:0 recall entry, 8:4 granule index
   * - 7 unexpected home response
     - 7:0 ``txn``, 10:8 opcode, 13:12 channel (0 RXSNP, 1 RXRSP, 2 RXDAT)
   * - 8 slice protocol error
     - 3:0 violation code
   * - 9 RX data parity
     - 3:0 mask of failing words
   * - 10 poison
     - 3:0 mask of poisoned words (bit 0 for RXRSP), 5:4 source (0 RXDAT, 1 RXRSP, 2 slice request, 3 slice snoop answer)

.. list-table:: ``INJ_CTRL`` (0x0C0)
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - ``ARM``
     - W1S
     - Start an injection. Reads 1 until the corrupting write is made. Writes to the injection registers while it reads 1 are ignored
   * - 5:4
     - ``DSLICE``
     - RW
     - Directory slice
   * - 14:8
     - ``SET``
     - RW
     - Set
   * - 18:16
     - ``WAY``
     - RW
     - Way
   * - 21:20
     - ``CODEWORD``
     - RW
     - 0 state, 1 tag copy 0, 2 tag copy 1, 3 both tag copies

``CNT_CTRL`` bit 0 clears the six error counters and bit 1 the seven performance counters. Both read zero. A counter event in the cycle of the clear is lost.

Performance counters count at these points:

- ``PERF_SNP_DIR`` and ``PERF_SNP_FWD`` when a snoop is answered, according to whether a snoop message went to a slice for it. Their sum is the number of snoops answered.
- ``PERF_RECALL`` for each ``SSNP_RECALL`` transfer.
- ``PERF_READ`` for each ReadShared or ReadUnique accepted from a slice without a protocol error.
- ``PERF_WRITEBACK`` and ``PERF_ATOMIC_FAR`` for each first send of their TXREQ flit.
- ``PERF_ATOMIC_NEAR`` for each atomic executed in the atomic unit.

Performance targets
-------------------

These are the requirements' targets with the conditions under which each is measured. They are the specification's limits and are never rewritten from results.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Target
     - Conditions
     - Measure
   * - A snoop that misses the directory is answered within 8 cycles of acceptance
     - Snoops to granules whose regions no slice request, recall or atomic has touched, arriving one per cycle while the home holds a credit. Also mixed with forwarded snoops and with reads in flight. At its acceptance fewer than 31 other snoops are outstanding. TXRSP credits as in `Link credits`_, no error event
     - For every such snoop, the cycle of its TXRSP flit minus the cycle of its RXSNP flit is at most 8. The planned path takes 7
   * - Coherent reads sustain at least 90% of the 256-bit RX data channel
     - All eight slices issue ReadShared to distinct granules they own, with no snoops and no Retry. Each fill is followed by an Evict of the slice's oldest clean granule once its capacity of 32 granules is reached. The home answers 96 cycles after the TXREQ flit, one RXDAT beat per cycle, and returns credits within four cycles. Slices accept responses at once
     - Cycles with ``i_rxdat_valid`` high, divided by the cycles of a 10,000-cycle window starting 2,000 cycles after the first request, is at least 0.90
   * - With all eight slices issuing system-scope atomics to one 64-bit address, at least one atomic completes every two cycles
     - Each slice keeps four 64-bit ``AOP_ADD`` atomics to the address outstanding and accepts results at once. No snoop to the granule
     - ``SRSP_ATOMIC`` flits on all ports over a 1,000-cycle window starting at the first result, divided by the window, is at least 0.5
   * - After an injected uncorrectable directory error, the region returns to service within 300 cycles
     - Two-bit injection into the state codeword of a way whose region has all 32 granules U and dirty at the slices, while the read load above runs on other regions. Slices accept recall messages at once and answer within 8 cycles. A recall slot is free
     - With only ``DIR_UE`` enabled, ``o_irq`` rises in cycle ``t0``. The testbench then enables only ``UE_DONE``, and ``o_irq`` rises again in cycle ``t1``. ``t1 - t0`` is at most 300
