==============================================
Transept-LLC Interface Specification
==============================================

.. sectnum::

Overview
========

Transept-LLC is a 16 MB shared last-level cache for 16 cores, built from 16 slices of 1 MB.
Each slice holds 1,024 sets of 16 ways with 64-byte lines and keeps an inclusive MESI directory for the 16 cores.
Cores reach the slices over a mesh, memory sits behind four AXI4 master ports, I/O agents use one I/O-coherent AXI4 slave port, and software uses an APB4 register file.
All ports are synchronous to one clock, ``clk_i``, with a target frequency of 384 MHz.

This document specifies everything that is seen at the ports and in the registers.
The types and widths named here are those of the package ``tsp_pkg`` (``rtl/pkg/tsp_pkg.sv``).

Names and addresses
===================

Physical addresses (PA) are 48 bits.
Cores and the cache use a 56-bit on-chip name for every line.
A page's original color (OPC) is PA bits [19:12].
A name carries the OPC in its shadow bits [55:48] and the page's current color in bits [19:12].
The fields of a name are given in the following table.

============  ==========================================================
Name bits     Content
============  ==========================================================
[55:48]       shadow, the original color (PA[19:12])
[47:20]       PA[47:20]
[19:16]       slice that holds the line (upper half of the current color)
[15:12]       color within the slice (lower half of the current color)
[11:6]        line within the page
[5:0]         byte within the line, not used by the cache
============  ==========================================================

The PA of a name is ``{name[47:20], name[55:48], name[11:0]}``.
An unmoved page has its shadow equal to its color, so its name equals its PA with the color bits copied into the shadow.
Every message that carries a line carries the line name, name bits [55:6] (``tsp_line_t``, 50 bits).
The set index within a slice is name bits [15:6].
Memory only ever sees a PA, never a name.

Cores obtain the current color of a page only from a ``TtLookup`` answer or from a ``SnpRename`` snoop (section `Core agent obligations`_).
A page that has never moved has no translation-table entry, and its current color is its original color.

Clock, reset and initialization
===============================

The block has one clock domain.
APB, mesh, memory and I/O ports all run on ``clk_i``.

================  =====  ==============================================================
Signal            Dir    Description
================  =====  ==============================================================
``clk_i``         in     clock, 384 MHz target
``rst_ni``        in     asynchronous active-low reset, deasserted through a synchronizer
``irq_o``         out    interrupt, active high, level
================  =====  ==============================================================

Reset clears all control state: queues, MSHRs, the writeback buffer, the snoop engine, the replay queue, counters, registers and the fault log.
RAM contents are not reset.
Because there is a single clock domain, a reset always resets the whole block, including the APB register file.

After reset each slice writes every tag row as invalid, its four banks in parallel, and the translation table clears its sets.
Until initialization has ended, the mesh REQ, SRSP and DN ports, the memory ports and the I/O slave accept nothing (every ready is low and no valid is raised).
``STATUS.INIT_DONE`` shows the end of initialization.
APB is available during initialization.
The block leaves reset at the second rising edge of ``clk_i`` after ``rst_ni`` rises.
The APB port takes accesses into its input register from the second rising edge after that one.
An access set up earlier waits with ``pready_o`` low and then completes normally, so no write completes without taking effect.
A request presented in the first cycle after initialization ends is accepted and served normally.

Every agent on the mesh ports, the memory on the AXI master ports and every DMA agent on the AXI slave port must be reset together with the block.
At reset every L1 cache and TLB is emptied, and every transaction in flight on any port is dropped.
No request, snoop, AXI transfer or response issued before the reset is answered or completed after it.
An offer that reset withdraws (a valid/ready sender whose valid falls before its handshake) is not sent again.
The memory must therefore never return an R or B for a transfer issued before the reset, because after it the block reuses the same MSHR and writeback-entry IDs for other lines.
A core must not keep a line or a page color across the reset, because the directory and the translation table are cleared and every page is then named by its original color.

Mesh ports
==========

Each slice k has one REQ input, one SRSP input and one DN output, each a valid/ready channel carrying a packed struct.
A transfer takes place in a cycle in which valid and ready are both high.
A sender never withdraws or changes a message while it waits for ready.
The ports are arrays indexed by slice.

=======================  =====  ===================  ===============================================
Signal                   Dir    Type                 Description
=======================  =====  ===================  ===============================================
``mesh_req_valid_i``     in     [16]                 core-to-slice requests
``mesh_req_ready_o``     out    [16]
``mesh_req_i``           in     ``tsp_req_msg_t``    request message
``mesh_srsp_valid_i``    in     [16]                 snoop responses
``mesh_srsp_ready_o``    out    [16]                 high once initialization has ended
``mesh_srsp_i``          in     ``tsp_srsp_msg_t``   snoop response message
``mesh_dn_valid_o``      out    [16]                 slice-to-core responses and snoops
``mesh_dn_ready_i``      in     [16]
``mesh_dn_o``            out    ``tsp_dn_msg_t``     response or snoop message
=======================  =====  ===================  ===============================================

The mesh itself is outside the block.
It delivers messages in order for each (core, slice, channel) triple and copies a snoop to every core in its target vector.
Core k and slice k share mesh position (k mod 4, k div 4).

REQ messages
------------

The fields of ``tsp_req_msg_t`` are listed below.

=============  ========  ========================================================================
Field          Bits      Content
=============  ========  ========================================================================
``op``         3         ``tsp_req_op_e``
``src``        4         sending core
``txn_id``     8         the core's transaction ID, returned in the response
``part``       4         the core's partition ID
``line``       50        line name (for ``TtLookup``, the PA line address in the low 42 bits; not used for
                         ``RenameAck``)
``snp_tag``    7         for ``RenameAck``, the tag of the ``SnpRename`` it fences
``poison``     8         one bit per 64-bit word of ``data``
``data``       512       line data for ``WriteBack``
=============  ========  ========================================================================

The request operations are given in the following table.

====  ==================  ===========================================================================================
Code  Operation           Meaning
====  ==================  ===========================================================================================
0     ``RdShared``        read for a load, the line is absent in the L1
1     ``RdUnique``        read for a store, the line is absent in the L1
2     ``Upgrade``         store to a line held in S
3     ``WriteBack``       eviction of an M line, with data and poison
4     ``Evict``           eviction of an E line, no data
5     ``RenameAck``       fence after a ``SnpRename``: the core sends no more requests for the old name
6     ``TtLookup``        the current color of a page, sent to the slice at the core's own mesh position
====  ==================  ===========================================================================================

An S line is evicted silently.
The directory's sharer vector is therefore a superset of the L1 copies, while the owner (a core holding E or M) is exact.

SRSP messages
-------------

A core sends exactly one SRSP message to the snooping slice for every snoop it receives, echoing ``snp_tag``.
``SnpInv`` and ``SnpShr`` are answered with kind ``SNOOP``, and ``SnpRename`` with kind ``RENAME`` (a rename answer).
A rename answer has ``has_data``, ``poison`` and ``data`` at 0.
The fields of ``tsp_srsp_msg_t`` are listed below.

=============  ========  ===================================================================
Field          Bits      Content
=============  ========  ===================================================================
``kind``       1         ``tsp_srsp_kind_e``: ``SNOOP`` (0) or ``RENAME`` (1)
``src``        4         responding core
``snp_tag``    7         the snoop's tag
``has_data``   1         the core held the line dirty (M, or in its writeback buffer)
``poison``     8         per-word poison of ``data``
``data``       512       the dirty line
=============  ========  ===================================================================

SRSP is always accepted once initialization has ended.

DN messages
-----------

Responses and snoops of one slice share its DN channel.
A response has exactly one bit set in ``target``.
A snoop has one or more.
The fields of ``tsp_dn_msg_t`` are listed below.

=============  ========  ==========================================================================
Field          Bits      Content
=============  ========  ==========================================================================
``op``         3         ``tsp_dn_op_e``
``target``     16        destination cores
``txn_id``     8         the request's transaction ID (responses)
``snp_tag``    7         snoop tag (snoops), to be echoed in the SRSP message
``grant``      2         granted state for ``Data`` (``GRANT_S`` = 1 or ``GRANT_E`` = 2)
``line``       50        line name (snoops); for ``SnpRename``, any line of the page's old name
``color``      8         ``TtResp``: current color; ``SnpRename``: the page's new color
``poison``     8         per-word poison of ``data``; a set bit marks an uncorrectable word
``data``       512       line data (``Data``)
=============  ========  ==========================================================================

The DN operations are given in the following table.

====  =================  ===================================================================================
Code  Operation          Meaning
====  =================  ===================================================================================
0     ``Data``           line data with the granted state
1     ``Ack``            completion without data (``Upgrade``, ``WriteBack``, ``Evict``)
2     ``Error``          the request was refused: partition violation, uncorrectable tag error, memory error
3     ``Retry``          the request was not accepted for service and changed nothing; send it again later
4     ``TtResp``         answer to ``TtLookup`` with the page's current color
5     ``SnpInv``         invalidate the line; return the data if it is dirty
6     ``SnpShr``         an owner goes to S; return the data if it is dirty
7     ``SnpRename``      rename the page: old name in ``line``, new color in ``color``
====  =================  ===================================================================================

Service rules of a slice
========================

The slice that holds a line's name is its home.
A request is served in the order of its lookup in the home slice.
Each lookup sees the directory state that every earlier lookup of its set left, also while that state is still on its way into the tag array.
The outcome of each request is given below, where "others" means every core other than the requester.

==========================  ===================================  ====================================================
Request                     Directory state                      Outcome
==========================  ===================================  ====================================================
``RdShared``                miss                                 memory read, ``Data`` E, requester becomes owner
``RdShared``                hit, no owner, no other sharer       ``Data`` E, requester becomes owner
``RdShared``                hit, no owner, other sharers         ``Data`` S, requester added to the sharers
``RdShared``                hit, other owner                     ``SnpShr`` to the owner, dirty data kept in the LLC,
                                                                 ``Data`` S, owner cleared
``RdUnique``                miss                                 memory read, ``Data`` E
``RdUnique``                hit                                  ``SnpInv`` to all other sharers, dirty data kept,
                                                                 ``Data`` E, requester sole sharer and owner
``Upgrade``                 requester is a sharer                ``SnpInv`` to all other sharers, ``Ack``,
                                                                 requester sole sharer and owner
``Upgrade``                 requester is not a sharer            served as ``RdUnique``
``WriteBack``               requester is the owner               data written, line dirty, owner and the
                                                                 requester's sharer bit cleared, ``Ack``
``WriteBack``               otherwise                            ``Ack``, data dropped, nothing changes
``Evict``                   requester is the owner               owner and the requester's sharer bit cleared, ``Ack``
``Evict``                   otherwise                            ``Ack``, nothing changes
I/O read                    hit, owner                           ``SnpShr`` to the owner, dirty data kept in the LLC,
                                                                 owner cleared (it stays a sharer)
==========================  ===================================  ====================================================

A ``Data`` response from a hit carries the LLC copy, or the dirty data that the snooped owner returned.
A granted E line may be written by the core without telling the slice.
A miss chooses a victim way.
A victim that is dirty or has sharers is moved to the writeback buffer, which sends ``SnpInv`` to every sharer (back-invalidation), takes the newest dirty data and writes memory if the line is dirty.
No memory read of a line is issued while a writeback of that line has not received its write response.
A ``WriteBack`` or ``Evict`` whose line still has a writeback entry waits until every target of that entry's back-invalidation has answered, and is then served by the table above, so the ``SnpInv`` reaches the core ahead of the ``Ack``.

Replacement and classification
------------------------------

Replacement is SRRIP with a 2-bit RRPV per way.
A filled line is inserted at 2, a hit promotes to 0, and the victim is the lowest-numbered way at 3, after aging every way of the set by one until a way reaches 3.
The choice ignores whether a way is busy, and it treats an invalid way like a valid one, with the RRPV that the way holds.
Initialization leaves every way invalid at RRPV 0.
A way that is invalidated, by a fill that ends in a memory error or by an uncorrectable tag error, is set to RRPV 3 in the same pass, so it is the next victim of its set unless a lower-numbered way also holds 3.
A way reserved for its MSHR after an uncorrectable tag error is also set to RRPV 3, until the MSHR's completion writes it again with the value given in section `Uncorrectable tag errors`_.
If the chosen way is busy, or the requested line still has a writeback entry, the request waits, and every later request to the same set waits behind it.
A request is classified as a hit when its tag matches a valid way (busy or not) at its first lookup, otherwise as a miss.
Replacement state and the hit and miss counters are updated at the first lookup only.
The first lookup is the pass that classifies the request.
The following table gives the RRPV update of the first lookup and of every other pass of a request, such as its replay after a wait, a fetch or a snoop.

==================================  ==============================================================================
Pass of a request                   RRPV update
==================================  ==============================================================================
first lookup, hit                   the hit way is set to 0, whether the request is then served, starts a snoop or
                                    waits for a busy way
first lookup, miss                  every way of the set is aged, whether the request then allocates or waits for
                                    a busy victim or for a writeback entry of its line, and an allocated way is set
                                    to 2
other pass, allocating miss         the victim is chosen as above from the RRPVs that the set then holds and is set
                                    to 2, and every other way keeps its RRPV
any other pass                      none
==================================  ==============================================================================

A partial I/O write that fetched its line therefore merges its data at another pass, which sets the line dirty and leaves its RRPV unchanged.
A line installed by a page move takes its victim and ages the set as the first lookup of a miss, in its one pass.
``WriteBack`` and ``Evict`` are not classified and change no counter, RRPV or touched bit.
A pass that waits for a way reserved after an uncorrectable tag error is not a lookup in this sense (section `Uncorrectable tag errors`_).
The sequence of hits and misses of a set therefore depends only on the order of the requests to that set.

Partition check
---------------

Every request carries a 4-bit partition ID.
For ``RdShared``, ``RdUnique``, ``Upgrade`` and every I/O request, the slice looks up bit c of ``PART_MASK[p]``, where p is the partition and c the name's current color.
A request whose bit is clear gets an ``Error`` response (an I/O request gets SLVERR), a fault record of kind ``PART_VIOL`` is logged, and no lookup or allocation takes place.
``WriteBack``, ``Evict``, ``RenameAck`` and ``TtLookup`` are never checked, so a mask change cannot lose dirty data or stop a move.

Core agent obligations
======================

A core, and the testbench's core agent, must obey the following rules.
The block's correctness depends on them.

#. DN and SRSP are never made to wait on REQ.
#. A core never sends a request for a line while an earlier request of its own for that line has no final response.
   ``Retry`` is not final: the retried request is sent again, under the name the core then holds, before any later request for that line.
#. Responses are matched by ``txn_id``, not by name.
#. A snoop that finds the line in the core's writeback buffer (a ``WriteBack`` sent but not yet acknowledged) is answered from that buffer with ``has_data`` set.
   The slice then acknowledges the ``WriteBack`` as stale.
#. A snoop for a line the core does not hold is answered without data.
#. ``SnpShr`` leaves an M or E line in S.
   ``SnpInv`` leaves the line invalid.
#. A core forms a name only from a TLB entry filled by ``TtLookup`` or renamed by ``SnpRename``.
   An unmoved page's ``TtResp`` gives its original color.
#. On ``SnpRename``, the core renames every structure that holds a name of the page: L1 lines, miss entries, writeback buffer, store buffer, TLB and a pending TLB refill.
   It then sends a rename answer on SRSP to the snooping slice, and after that a ``RenameAck`` on REQ to the same slice, behind every request it sent there earlier.
   The rename answer never waits for the ``RenameAck`` or for any REQ message.
   From the rename answer on, the core sends no request under the old name, and a retried old-name request is sent again under the new name.
#. Poison bits received with data are kept with the line and returned with it in ``WriteBack`` and SRSP data.
   A store that overwrites a whole 64-bit word clears that word's bit.

Ordering
========

The following table gives the outcome wherever requests can meet on one line or resource.

====================================================================  ====================================================
Case                                                                  Outcome
====================================================================  ====================================================
Two requests for one line in one slice, from cores or the I/O port    served in the order of their lookups, which is free,
                                                                      and every core sees one coherence order per line
A response and a later snoop of the same line to one core             the response arrives first (one ordered DN channel)
A ``WriteBack`` crossing a snoop of the same line                     the snoop is answered from the writeback buffer, the
                                                                      ``WriteBack`` is then stale and acknowledged
An ``Upgrade`` whose S copy was invalidated on the way                served as ``RdUnique``
A core's requests to different lines                                  may complete in any order
I/O writes with the same AXI ID to one line                           take effect in issue order
I/O requests with different IDs                                       free order
A request to a set with an older request waiting in the replay queue  waits behind it, in the order of their first
                                                                      lookups, unless the filter check holds or retries
                                                                      one of them (section `Requests during a move`_)
Two requests for lines of one set in one slice                        looked up in order, each after the directory update
                                                                      of the one before; the later lookup starts at least
                                                                      two cycles after the earlier
Fault records from several slices in one cycle                        logged in a free order
====================================================================  ====================================================

Memory master ports
===================

Four AXI4 master ports connect memory.
Port p serves slices 4p to 4p+3.
Every transfer is one 64-byte beat: ``AxLEN`` = 0, ``AxSIZE`` = 6, ``AxBURST`` = INCR, full ``WSTRB``, ``WLAST`` = 1.
``AxCACHE`` is 0011 (normal, non-cacheable, bufferable), ``AxPROT`` is 000 and ``AxQOS`` is 0.
The ID is {slice within the port (2 bits), entry (5 bits)}, the entry being an MSHR for reads and a writeback-buffer entry for writes.
The address is the PA rebuilt from the line name.
``WUSER`` and ``RUSER`` carry one poison bit per 64-bit word (bit w for bytes [8w+7:8w]).
R and B are always accepted once initialization has ended.
An error response (SLVERR or DECERR) on a read completes the miss with ``Error`` (SLVERR on I/O), logs ``MEM_RD_ERR``, and the line is not allocated.
An error on a write logs ``MEM_WR_ERR``.

Each port's signals are arrays indexed by port.

===================  =====  =====  ======================  ===================  =====  =====
Signal               Dir    Bits   Signal                  Dir                  Bits
===================  =====  =====  ======================  ===================  =====  =====
``m_axi_awvalid_o``  out    1      ``m_axi_arvalid_o``     out                  1
``m_axi_awready_i``  in     1      ``m_axi_arready_i``     in                   1
``m_axi_awid_o``     out    7      ``m_axi_arid_o``        out                  7
``m_axi_awaddr_o``   out    48     ``m_axi_araddr_o``      out                  48
``m_axi_awlen_o``    out    8      ``m_axi_arlen_o``       out                  8
``m_axi_awsize_o``   out    3      ``m_axi_arsize_o``      out                  3
``m_axi_awburst_o``  out    2      ``m_axi_arburst_o``     out                  2
``m_axi_awcache_o``  out    4      ``m_axi_arcache_o``     out                  4
``m_axi_awprot_o``   out    3      ``m_axi_arprot_o``      out                  3
``m_axi_awqos_o``    out    4      ``m_axi_arqos_o``       out                  4
``m_axi_wvalid_o``   out    1      ``m_axi_rvalid_i``      in                   1
``m_axi_wready_i``   in     1      ``m_axi_rready_o``      out                  1
``m_axi_wdata_o``    out    512    ``m_axi_rid_i``         in                   7
``m_axi_wstrb_o``    out    64     ``m_axi_rdata_i``       in                   512
``m_axi_wlast_o``    out    1      ``m_axi_rresp_i``       in                   2
``m_axi_wuser_o``    out    8      ``m_axi_rlast_i``       in                   1
``m_axi_bvalid_i``   in     1      ``m_axi_ruser_i``       in                   8
``m_axi_bready_o``   out    1
``m_axi_bid_i``      in     7
``m_axi_bresp_i``    in     2
===================  =====  =====  ======================  ===================  =====  =====

Each port keeps up to 128 reads (four slices of 32 MSHRs) and 128 writes in flight.
W data is sent in the same order as AW addresses.

I/O slave port
==============

The I/O-coherent AXI4 slave port serves DMA agents.
It accepts INCR bursts of 64-byte beats (``AxSIZE`` = 6) that start on a 64-byte boundary and stay within one 4 KB page.
Any other size or burst type, or a burst that crosses a page, gets SLVERR on every beat (R) or on the single B response, with no access to the cache.
``AxUSER`` carries the 4-bit partition ID.
The port translates a burst's page through the translation table once, so every beat uses the name formed from the page's current color.
Each beat becomes one line request to the home slice.
A write merges the bytes enabled by ``WSTRB`` into the line, invalidates every L1 copy (taking dirty data) and leaves the line dirty in the cache.
A read returns the coherent data, and the port keeps no copy of the line.

=====================  =====  =====  ====================================================
Signal                 Dir    Bits   Description
=====================  =====  =====  ====================================================
``s_axi_aw*_i``        in            ``awvalid``, ``awid`` (8), ``awaddr`` (48), ``awlen`` (8),
                                     ``awsize`` (3), ``awburst`` (2), ``awuser`` (4)
``s_axi_awready_o``    out    1
``s_axi_wvalid_i``     in     1      with ``wdata`` (512), ``wstrb`` (64), ``wlast``
``s_axi_wready_o``     out    1
``s_axi_bvalid_o``     out    1      with ``bid`` (8), ``bresp`` (2)
``s_axi_bready_i``     in     1
``s_axi_ar*_i``        in            ``arvalid``, ``arid`` (8), ``araddr`` (48), ``arlen`` (8),
                                     ``arsize`` (3), ``arburst`` (2), ``aruser`` (4)
``s_axi_arready_o``    out    1
``s_axi_rvalid_o``     out    1      with ``rid`` (8), ``rdata`` (512), ``rresp`` (2), ``rlast``,
                                     ``ruser`` (8, poison per word)
``s_axi_rready_i``     in     1
=====================  =====  =====  ====================================================

Bursts are served in the order of their acceptance, reads and writes each in their own order, and responses are returned in that order.
A write burst's B response is OKAY only if every beat succeeded, otherwise SLVERR.
A read beat with any poisoned word has RRESP = SLVERR and its ``RUSER`` bits set.
A denied beat (partition violation) returns SLVERR and, for a read, zero data.

A line request answered with Retry is formed again from a fresh translation-table lookup before it is resent, and the lookup is repeated while the entry is moving.
If that lookup meets an uncorrectable set, the line request is not sent again and its beat fails with no access, so a read returns SLVERR with zero data on that beat and a write burst gets SLVERR.

At COMMIT the migration engine sends the I/O port a rename notice with the old slice and context.
The I/O port answers once every line request it sent to that slice before the notice has its response.
The notice also gives every burst bound for that slice that has beats left to split a fresh lookup for them.
If that lookup meets an uncorrectable set, the line requests already sent complete as usual and the remaining beats get no access.
A read burst then returns its first beats as usual, one for each line request sent, and SLVERR with zero data on every later beat, and a write burst gets SLVERR.
The bursts behind it are not affected.

Translation table
=================

The translation table (TT) maps a physical page to its current color.
It has 8,192 entries in 1,024 sets of 8 ways; the set is PA page bits [9:0] (PA[21:12]).
Outside a move, only pages whose current color differs from their original color have entries.
A move of a page without an entry creates one at the original color, marked moving, at HOLD.
A lookup of a page without an entry answers with the original color.
An entry is marked moving while its page is in a migration, until the move's RELEASE ends.
The mark is set at HOLD, or, for a victim move, when the entry is picked as a victim (section `Page migration`_).
A core's ``TtLookup`` of a moving page is answered with ``Retry``, and the I/O port waits and looks up again, so no agent obtains a new name before the old slice has every rename answer.
Each entry carries a return-permitted bit, set by software with the ``TT_PERMIT`` command.
A new entry takes the lowest-numbered free way of its set and starts with the bit clear.
When a new entry finds its set full, the victim is the lowest-numbered way among valid entries that are not moving and are return-permitted, and is first moved back to its original color.
If no entry qualifies, the ``MIGRATE`` command that needed the entry completes with status ``NO_VICTIM``.

Each entry is protected by its own SECDED code and corrected on every read.
A corrected entry logs a ``TT_CE`` record and is written back corrected with the next write of its set.
A lookup whose set holds an entry with an uncorrectable error never guesses a name.
A core's ``TtLookup`` is answered with ``Error``, an I/O burst gets SLVERR with no access, a command gets status ``TT_ERROR``, and each such lookup logs a ``TT_UE`` record (fatal).
The entry stays as it is until reset.

APB register file
=================

The APB4 port has the signals listed below.
Every access completes with ``pready_o``.
An access to an unmapped address, or a write to a read-only register, completes with ``pslverr_o`` and changes nothing.

================  =====  =====  ======================
Signal            Dir    Bits   Description
================  =====  =====  ======================
``psel_i``        in     1
``penable_i``     in     1
``pwrite_i``      in     1
``paddr_i``       in     16     byte address
``pwdata_i``      in     32
``pstrb_i``       in     4      ignored, full words only
``pprot_i``       in     3      ignored
``pready_o``      out    1
``prdata_o``      out    32
``pslverr_o``     out    1
================  =====  =====  ======================

The port takes its inputs into registers in the first cycle of the access phase, and the access completes from those registers, so no input reaches the register decode in the cycle it arrives.
The wait states of each kind of access are given below.

==================================================  ===========
Access                                              Wait states
==================================================  ===========
Write                                               1
Read, other than ``MON_DATA`` and ``TRK_DATA``      2
Read of ``MON_DATA`` or ``TRK_DATA``                3
==================================================  ===========

Register map
------------

The registers are listed below with their byte offsets.
RO is read-only, RW read-write, W1C write-one-to-clear, and WO write-only (reads return 0).

==========  ===================  ======  ===========  ==============================================================
Offset      Name                 Access  Reset        Description
==========  ===================  ======  ===========  ==============================================================
0x0000      ``ID``               RO      0x54535001   block identification and version
0x0004      ``STATUS``           RO      0            [0] INIT_DONE, [1] CMD_FULL, [2] CPL_VALID, [3] FAULT_VALID
0x0010      ``IRQ_STATUS``       W1C     0            interrupt causes, see below
0x0014      ``IRQ_MASK``         RW      0            1 enables the cause
0x0018      ``CE_COUNT``         RO      0            correctable ECC errors, saturating
0x001C      ``UE_COUNT``         RO      0            uncorrectable tag, data and translation-table errors, saturating
0x0020      ``VIOL_COUNT``       RO      0            partition violations, saturating
0x0024      ``FAULT_LOST``       RO      0            fault records not logged (log full, or dropped), saturating
0x0030      ``EPOCH_LEN``        RW      0            cycles per monitor epoch, 0 = no automatic snapshot
0x0034      ``TOKEN_RATE``       RW      0x2D         [8:0] migration line moves per 256 cycles
0x0038      ``TOKEN_DEPTH``      RW      0x10         [6:0] migration token bucket depth in line moves
0x003C      ``ADV_WEIGHTS``      RW      0x10001000   placement advisor weights, [31:16] alpha_A, [15:0] alpha_B,
                                                      unsigned with 12 fraction bits
0x0040      ``FAULT_REC0``       RO      0            oldest fault record, word 0
0x0044      ``FAULT_REC1``       RO      0            oldest fault record, word 1: line name bits [37:6]
0x0048      ``FAULT_REC2``       RO      0            oldest fault record, word 2: line name bits [55:38]
0x004C      ``FAULT_POP``        WO      n/a          write any value to remove the oldest record
0x0050      ``FAULT_COUNT``      RO      0            records in the log (0 to 32)
0x0060      ``CMD_ARG0``         RW      0            command argument 0
0x0064      ``CMD_ARG1``         RW      0            command argument 1
0x0068      ``CMD_ARG2``         RW      0            command argument 2
0x006C      ``CMD_PUSH``         WO      n/a          [3:0] opcode, [15:8] tag; queues the command with ARG0..2
0x0070      ``CPL0``             RO      0            oldest completion: [31] valid, [19:16] status, [11:8] opcode,
                                                      [7:0] tag
0x0074      ``CPL1``             RO      0            oldest completion result
0x0078      ``CPL_POP``          WO      n/a          write any value to remove the oldest completion
0x007C      ``CPL2``             RO      0            oldest completion, second result word
0x0080      ``MON_SEL``          RW      0            [19:16] slice, [8] snapshot copy, [6:4] counter kind,
                                                      [3:0] color or partition index
0x0084      ``MON_DATA``         RO      0            the selected counter
0x0088      ``TRK_SEL``          RW      0            [19:16] slice, [12:8] tracker entry, [2:0] word
0x008C      ``TRK_DATA``         RO      0            the selected tracker word
0x0100      ``ADV_MASK``         RW      all ones     8 words: advisor candidate colors [32w+31:32w] at 0x100 + 4w
0x0200      ``PART_MASK``        RW      all ones     16 x 8 words: partition p, colors [32w+31:32w] at 0x200 + 32p + 4w
==========  ===================  ======  ===========  ==============================================================

``TOKEN_RATE``, ``TOKEN_DEPTH`` and ``CMD_ARG0`` to ``CMD_ARG2`` keep all 32 bits as written, although only the fields given here take effect.
``IRQ_STATUS`` and ``IRQ_MASK`` keep bits [6:0], and ``MON_SEL`` and ``TRK_SEL`` keep only their fields.
Bits that are not kept read 0.
A write to ``FAULT_POP`` or ``CPL_POP`` while its queue is empty changes nothing and completes without an error.

A fault record's word 0 holds [31] valid, [27:24] kind, [20:16] unit (0 to 15 a slice, 16 the I/O port, 17 the translation table), [11:8] core and [3:0] partition.
A record that a slice raises for an I/O request (a partition violation, an ECC error or a memory read error) carries that slice's unit, so unit 16 appears only in ``IO_BURST`` records.
The fault log holds 32 records.
A record that finds the log full is not logged and ``FAULT_LOST`` counts it.
Each slice holds its records in a buffer of 8 until the log takes them.
A slice that raises more records in one cycle than its own buffer can take drops the rest, and ``FAULT_LOST`` counts each of them.
A correctable-error record that finds its slice's buffer half full or more, counting the records taken before it in the same cycle, is dropped there and counted in ``FAULT_LOST`` alone, so that a stuck bit in one slice cannot crowd out a later uncorrectable error of that slice either.
A correctable-error record that finds the log half full or more is not logged either, and is still counted in ``CE_COUNT`` and ``FAULT_LOST``, so repeated correctable errors cannot crowd out a later uncorrectable error.
Every record that reaches the log, logged or not, is counted in ``CE_COUNT``, ``UE_COUNT`` or ``VIOL_COUNT`` by its kind and sets its interrupt cause.
A record dropped in its slice is counted only in ``FAULT_LOST`` and sets only ``IRQ_STATUS.LOST``.

The fault kinds are given below.

=====  ================  ===========================================================
Kind   Name              Cause
=====  ================  ===========================================================
0      ``PART_VIOL``     partition violation
1      ``TAG_CE``        corrected tag error
2      ``TAG_UE``        uncorrectable tag error (fatal)
3      ``DATA_CE``       corrected data error
4      ``DATA_UE``       uncorrectable data word returned with poison
5      ``MEM_RD_ERR``    memory read error response
6      ``MEM_WR_ERR``    memory write error response
7      ``IO_BURST``      unsupported I/O burst
8      ``TT_CE``         corrected translation-table entry
9      ``TT_UE``         uncorrectable translation-table entry met by a lookup (fatal)
=====  ================  ===========================================================

Every read of the data array that finds a poisoned word logs one ``DATA_UE`` record naming the line read: a hit of a read or an I/O write, a line take and a dirty victim's read.
Data filled from memory logs none.
A corrected word logs ``DATA_CE`` in the same cases, and a read that finds both logs only the ``DATA_UE`` record.
The line, core and partition of these records are given below.

=====================================  ============================  ===================  ==================================
Read                                   Line                          Core                 Partition
=====================================  ============================  ===================  ==================================
hit of a core's request                the request's line            the requesting core  the request's
hit of an I/O read or write            the request's line            0                    the request's
``MIG_LINE_TAKE`` in S                 the taken line, its old name  0                    the line's allocating partition
dirty victim of a miss or an install   the victim's line             0                    the victim's allocating partition
=====================================  ============================  ===================  ==================================

The line field of a translation-table record holds the PA page number of the lookup in name bits [47:12], and its core is the requesting core for a core's ``TtLookup`` and 0 otherwise.
An ``IO_BURST`` record names the burst's first line in its unmoved form, with the PA color in both the shadow and the color bits, and has core 0 and the burst's partition.

``IRQ_STATUS`` bits are set by events and cleared by writing one.
An event in the cycle of a clearing write keeps its bit set.
``irq_o`` is the OR of ``IRQ_STATUS & IRQ_MASK``.

=====  ==============  ==================================================
Bit    Name            Set by
=====  ==============  ==================================================
0      ``UE``          an uncorrectable data error record
1      ``FATAL``       an uncorrectable tag or translation-table error record
2      ``VIOL``        a partition violation record
3      ``MEM_ERR``     a memory read or write error record
4      ``CPL``         a completion entering the completion queue
5      ``LOST``        a fault record not logged
6      ``CE``          a correctable error record (tag, data or translation table)
=====  ==============  ==================================================

Commands
--------

Software writes ``CMD_ARG0`` to ``CMD_ARG2`` and then ``CMD_PUSH``.
The command queue holds 8 commands; a push to a full queue is refused with ``pslverr_o``.
Every command other than ``MIGRATE`` produces exactly one completion, and these completions appear in the order of their commands.
A ``MIGRATE`` produces one ``VICTIM_MOVED`` completion for each victim move it caused and then one completion of its own, all with its tag, and these can appear between the completions of other commands.
The completion queue holds 8 entries, and a command other than ``MIGRATE`` is not started while it is full.
A started command keeps one entry reserved until its completion enters, so a completion is never dropped.
A completion from the migration engine waits while the queue has no entry that is free and not reserved.

======  ================  ===================================================  ==================================
Opcode  Command           Arguments                                            Result (``CPL1``)
======  ================  ===================================================  ==================================
1       ``MIGRATE``       page, ARG1 [7:0] destination color                   [7:0] the color the page left
2       ``TT_LOOKUP``     page                                                 [9] moving, [8] entry present,
                                                                               [7:0] color
3       ``ADVISE``        page, ARG1 [7:0] the page's current color,           [31:8] cost, [7:0] color
                          ARG1 [8] core query, ARG1 [15:12] core
4       ``SNAPSHOT``      none                                                 0
5       ``TT_PERMIT``     page, ARG1 [0] return permitted                      0
======  ================  ===================================================  ==================================

A page argument is a 36-bit PA page number (PA[47:12]), held in ``ARG0`` (bits [31:0]) and ``ARG2[3:0]`` (bits [35:32]).

The completion status codes are given below.

======  ==================  =========================================================
Status  Name                Meaning
======  ==================  =========================================================
0       ``OK``              done
1       ``NO_ENTRY``        ``TT_PERMIT`` of a page without an entry, or ``ADVISE``
                            of a page that the tracker does not hold
2       ``BUSY_PAGE``       ``MIGRATE`` of a page that is already moving, or whose
                            previous move has not completed (its old slice's entry
                            still retires)
3       ``BAD_CMD``         unknown opcode
4       ``NO_VICTIM``       the translation table set is full and no entry may return
5       ``UNSUPPORTED``     reserved
6       ``VICTIM_MOVED``    a translation-table victim page was moved back to its
                            original color on behalf of the ``MIGRATE`` with this tag
7       ``NO_CANDIDATE``    ``ADVISE`` with an empty candidate mask
8       ``BAD_ARG``         ``MIGRATE`` to the page's current color
9       ``TT_ERROR``        the command met an uncorrectable translation-table entry
======  ==================  =========================================================

``CPL2`` holds a second result word.
For ``VICTIM_MOVED``, ``CPL1`` holds bits [31:0] of the victim's page number, ``CPL2`` [3:0] its bits [35:32] and ``CPL2`` [15:8] the color it left.
For every other completion ``CPL2`` reads 0.
A completion with a status other than ``OK`` or ``VICTIM_MOVED`` has ``CPL1`` at 0, except a ``MIGRATE`` that ends with ``TT_ERROR`` after its move (section `Phases`_).

``MIGRATE`` commands are handed to the migration engine in order, and each completes when its move has ended (after RETIRE, section `Phases`_), so completions of two moves can appear in either order.
A ``MIGRATE`` waits at the head of the command queue while all four migration contexts are busy.
``SNAPSHOT`` copies every slice's epoch counters to their snapshot copies and clears them, in the same cycle in all slices.
A nonzero ``EPOCH_LEN`` does the same every ``EPOCH_LEN`` cycles.
A write of ``EPOCH_LEN`` restarts the count, so the next automatic snapshot follows ``EPOCH_LEN`` cycles after the write.

Monitor counters
----------------

``MON_SEL`` selects one counter of one slice, and ``MON_DATA`` returns it.
The counter kinds are hits (0), misses (1) and usage (2) of a color in the current epoch or its snapshot copy, occupancy of a color (3) and occupancy of a partition in that slice (4).
Usage counts the lines of a color hit for the first time in an epoch.
I/O line requests count in the hit, miss and usage counters like core reads, and a line request sent again after ``Retry`` is a new lookup.
A request that was looked up in S and is then held by a move (a replay that meets the filter entry) is looked up again in D and counted there as well.
A line is counted by the first lookup of the epoch that hits it, the lookup that also counts the hit (section `Replacement and classification`_), even when the request then waits for a busy line or a snoop.
Later passes of the same request, such as its replay after a fetch, a snoop or a wait, are not lookups and count nothing, so an epoch that begins while a request waits counts the line at the next hit.
A line installed by a page move counts in D at its first hit there.
Occupancy counts valid lines, and a way reserved for its MSHR stays counted as the line it was counted as.
Hit, miss and usage counters are 32 bits wide and occupancy counters 16 bits, and every counter saturates at its maximum.
Counter kinds 5 to 7 read 0.
The lowering of occupancy after an uncorrectable tag error is given in section `Uncorrectable tag errors`_.
An increment in the cycle of a snapshot is counted in the epoch that ends.

Page migration
==============

A ``MIGRATE`` command moves a page from its current color to a destination color.
The page's lines move from the slice of the old name (S) to the slice of the new name (D) with their data, dirty state, poison, sharers, owner, RRPV and partition.
Memory is never read or written for the move, and the page keeps its PA.
S and D may be the same slice when both colors belong to it.
The engine runs up to four moves at once, one per context.

Phases
------

Each move passes through the phases given below.

=========  ===============================================================  ====================================================
Phase      Action                                                           Ends when
=========  ===============================================================  ====================================================
HOLD       the translation-table entry is created or marked moving, filter  S holds no pipeline operation, queued write, MSHR,
           entries are set in S (old name) and D (new name), requests for   writeback entry, snoop or replay-queue entry of the
           the page are held                                                page
MOVE       one line move per resident line, paced by the token bucket       every line is installed in D or was absent from S
COMMIT     the entry takes the new color, S sends ``SnpRename`` to all      S has the rename answer from all 16 cores and the I/O
           cores, the I/O bridge is told                                    port has no request for S in flight
RELEASE    S forwards its held requests to D under the new name, then D     D has issued every request in its list; the moving
           issues the requests in its list                                  mark is cleared, and the entry freed if the page is
                                                                            back at its original color
RETIRE     S's entry for the old name retires: it holds nothing and         S has counted the ``RenameAck`` of all 16 cores
           answers every old-name request with ``Retry``
=========  ===============================================================  ====================================================

The move time is counted from the cycle the engine accepts ``MIGRATE`` to the end of RELEASE in D.
``MIGRATE`` completes with ``OK`` when RETIRE has ended, so no request under the old name remains anywhere when software sees the completion.
Software may then remove the old color from a partition mask, or give it to another partition, without an old-name request failing the partition check.
When every ``RenameAck`` is counted before S's part of RELEASE ends, S's entry is removed at that point and RETIRE takes no time.
The engine sees the end of RETIRE at its next poll of S, which follows the previous one by 8 to 16 cycles.
The context stays busy until its completion has been handed over to the engine's completion register, which holds one completion of any context.
A completed move can therefore wait there while the completion queue is full, and its context is meanwhile free for another ``MIGRATE``, or, after a victim move, goes on with the ``MIGRATE`` that needed the victim.
A ``MIGRATE`` completes at once with ``BUSY_PAGE`` when the page is already moving or its previous move has not completed, with ``BAD_ARG`` when the destination is the page's current color, with ``NO_VICTIM`` when the page needs an entry in a full translation-table set without a return-permitted entry that is not moving, and with ``TT_ERROR`` when its set holds an uncorrectable entry.
A move whose COMMIT, or whose clearing of the moving mark after RELEASE, meets an uncorrectable entry in its set still runs to its end, and the ``MIGRATE`` then completes with ``TT_ERROR`` and ``CPL1`` [7:0] the color the page left.
A victim move completes with ``VICTIM_MOVED`` in either case.
``BAD_ARG`` is decided without any change to the translation table.
It creates no entry, never marks the page moving and moves no victim, also when the page has no entry and its set is full, so a core's ``TtLookup`` of the page is answered with its color and ``TT_LOOKUP`` reports it not moving ([9] = 0) at every point of the command.
When a set is full and a victim qualifies, the victim page is first moved back to its original color in the same context, which frees its entry, and that move completes with ``VICTIM_MOVED``.
The victim's entry is marked moving when it is picked, and stays marked until the victim move's RELEASE ends.
In that time a ``MIGRATE`` of the victim page completes with ``BUSY_PAGE``, a core's ``TtLookup`` of it is answered with ``Retry``, ``TT_LOOKUP`` reports it moving ([9] = 1), and no other ``MIGRATE`` picks it as a victim.
The freed entry is not reserved for that ``MIGRATE``, whose context takes the set again only after the victim move has completed.
A ``MIGRATE`` accepted in between may take the entry, and the first ``MIGRATE`` then needs another victim move, which also completes with ``VICTIM_MOVED``, or completes with ``NO_VICTIM`` when no entry qualifies.
A victim can be a page whose own previous move has ended RELEASE but not yet RETIRE, because its moving mark is cleared at the end of RELEASE.
Its victim move then waits before HOLD, with the entry marked moving from the pick, until that previous move has completed.
The engine does not check partition masks.
Software must only move a page to a color that every partition using it may access.

The token bucket gains ``TOKEN_RATE`` / 256 line moves per cycle, up to ``TOKEN_DEPTH``, and each line move takes one.
A bucket of depth 0 or a rate of 0 stops all line moves.
The bucket is full after reset.

Requests during a move
----------------------

Every request for the page is checked against the slice's filter entries at the filter check, where the request class (new requests and replays) is chosen for issue, in the order the slice received the requests.
A filter entry holds every ``RdShared``, ``RdUnique``, ``Upgrade``, ``WriteBack`` and ``Evict`` that meets it there, as follows.

=====================================  ==========================================================================
Entry                                  Outcome of a request for its page at the filter check
=====================================  ==========================================================================
S, from HOLD until S's RELEASE ends    held, later forwarded to D
D, from HOLD to the cycle in which D   held, later issued in D
takes ``MIG_RELEASE``
D, releasing, from the next cycle      ``Retry``, nothing held or changed
S, retiring                            ``Retry``, nothing held or changed
=====================================  ==========================================================================

Each slice has a hold buffer of 32 requests, 8 of which may carry ``WriteBack`` data.
A request that finds the hold buffer full, or a ``WriteBack`` that finds all 8 data entries in use, is answered with ``Retry`` and changes nothing.
A request held in the cycle before counts as already in the buffer.
A held request is answered once RELEASE issues it, by D and under the new name, with the ``txn_id`` it was sent with.
Held requests of one core keep their order.
D issues exactly the requests held up to the cycle in which it takes ``MIG_RELEASE``, S's forwarded requests first, and then its own held requests.
A request that reaches D's entry later is answered with ``Retry``, so traffic to the page cannot keep RELEASE open.
A request for the page answered before HOLD ended keeps its answer.
An I/O request for a page with a filter entry, retiring or not, is retried by the I/O port after the page's translation-table entry stops moving, so I/O bursts to a moving page are delayed and never refused.
``RenameAck`` and ``TtLookup`` are never held.

``SnpRename`` is a snoop on S's DN channel with all 16 target bits set.
It carries a line of the old name in ``line`` and the new color in ``color``, and ``snp_tag`` holds owner ``RENAME`` with the context number in its low two bits of ``entry``.
Each core answers it twice, as section `Core agent obligations`_ requires: one rename answer on SRSP to S, and then one ``RenameAck`` on REQ to S, both carrying that ``snp_tag``.
S counts the rename answers for the end of COMMIT, and the I/O port's answer to the engine's notice completes COMMIT (the I/O port sends no ``RenameAck``).
A ``RenameAck`` is a fence for its core's old-name requests.
S counts it at the filter check, behind every REQ message that S received before it, and never when it enters S.
It takes no pipeline pass and gets no response.
Rename answers and fences are counted apart, so a fence counted before the same core's rename answer is kept.
A ``SnpRename`` waiting to be sent goes ahead of every ``Retry`` of S, so requests retried at the full rate of all 16 cores cannot delay COMMIT without bound.
Until RELEASE ends, a core's ``TtLookup`` of the page is answered with ``Retry``.

After S's part of RELEASE, S's entry retires until the ``RenameAck`` of all 16 cores is counted, and is then removed.
A retiring entry holds nothing and never keeps a line from being chosen as a victim.
An old-name request, new or replayed, that meets it at the filter check is answered with ``Retry`` and changes nothing, and the core sends it again under the new name to D.
Old-name requests cannot be waiting in S's replay queue at that point, because HOLD drained them.
Each context therefore has at most one S entry and one D entry, and eight filter entries per slice suffice.

A line of a page that has a filter entry in a slice is never chosen as a victim there, so no slice snoops a line of a moving page.
A line move that finds its line absent from S does nothing in D.
A correctable error found while a line is read for its move is corrected, and the line reaches D corrected, with a ``DATA_CE`` record from S.

The ordering rules of a move are given below.

==============================================================  ============================================================
Case                                                            Outcome
==============================================================  ============================================================
Old-name request that reaches S's filter check after COMMIT     held in S, forwarded and answered by D
began and before S's RELEASE ended
Old-name request that reaches S's filter check while S's entry  ``Retry``, sent again under the new name to D
retires
Old-name request and the same core's ``RenameAck``              the request meets S's filter check first, so it is held
                                                                (forwarded to D) or retried, and never served in S
Core's ``RenameAck`` counted before its rename answer           both are counted, COMMIT waits for the rename answer
Request that reaches D's filter check after D took              ``Retry``, sent again to D
``MIG_RELEASE`` and before D's entry is removed
New-name request that reaches D after D's entry is removed      served normally, after every request of D's list
Request answered with ``Retry`` during a move                   sent again under the name the core then holds
``MIGRATE`` for a page whose previous move has not completed    completes at once with ``BUSY_PAGE``
Two I/O writes with one AXI ID to one line across a move        take effect in issue order
Two moves that swap two pages' colors at once                   independent, each page keeps exactly one copy of each line
Snapshot, fault or command during a move                        served normally
==============================================================  ============================================================

Hot-page tracker and placement advisor
======================================

Hot-page tracker
----------------

Each slice tracks 32 pages by name (name bits [55:12]), each with 16 access counts, one per core, that saturate at 255.
A core's ``RdShared``, ``RdUnique`` or ``Upgrade`` is counted at its first lookup in the slice, the one that counts it as a hit or a miss.
Requests refused by the partition check, held requests until they issue, replays of a request already counted and I/O requests are not counted.
A counted request updates the tracker as follows.

#. If the page has an entry, the count of the requesting core is incremented.
#. Otherwise, if an entry is free, the lowest-numbered free entry takes the page with every count 0, and the requesting core's count becomes 1.
#. Otherwise the entry with the smallest total of its 16 counts, the lowest-numbered among equals, is replaced in the same way.

At every snapshot each count is halved (shifted right by one), after the increments of the snapshot cycle, and an entry whose counts all become 0 is freed.
When a move sets its filter entry in S, the tracker entry of the page's old name in S is freed.
A free that meets a request for the same page in the same cycle is applied after the request, so the page ends without an entry.
A freed entry has every count 0 and keeps the name it last held.
The page is counted again under its new name in D once its requests reach D.

``TRK_SEL`` selects one word of one entry of one slice, and ``TRK_DATA`` returns it.
Word 0 holds name bits [43:12], word 1 holds [31] valid and [11:0] name bits [55:44], and words 2 to 5 hold the counts of cores 4(w-2) to 4(w-2)+3, with the lowest core in bits [7:0].
Words 6 and 7 read 0.
A ``TRK_DATA`` read inserts wait states like ``MON_DATA``.

Placement advisor
-----------------

``ADVISE`` returns the candidate color of least cost for a page or for one core, and its cost.
The per-core counts a[k] are those of the page's entry in the tracker of slice ARG1 [7:4], read once when the command starts, where the page's name is formed from its PA page number and its current color ARG1 [7:0].
For a core query (ARG1 [8] set) a[k] is 1 for the core in ARG1 [15:12] and 0 for every other core, and the page is ignored.
The cost of color c is computed exactly as follows, with k running over the 16 cores and s over the 16 slices.

================  ==========================================================================
Term              Definition
================  ==========================================================================
hop(k, s)         \|k mod 4 - s mod 4\| + \|k div 4 - s div 4\|
D(s)              sum over k of a[k] x hop(k, s), at most 12,240
U(c)              the snapshot usage counter of color c, saturated to 65,535
S(c)              alpha_A x D(c div 16) + alpha_B x U(c), exact to 33 bits
================  ==========================================================================

alpha_A is ``ADV_WEIGHTS`` [31:16] and alpha_B is ``ADV_WEIGHTS`` [15:0], unsigned with 12 fraction bits.
The result is the color c with bit c set in ``ADV_MASK`` and the least S(c), the lowest such color among equals.
``CPL1`` returns that color in [7:0] and S(c) shifted right by 12 in [31:8], which always fits.
An empty ``ADV_MASK`` completes with ``NO_CANDIDATE`` and a page without a tracker entry with ``NO_ENTRY``, both with result 0.
The mask is checked first, so an empty mask gives ``NO_CANDIDATE`` without a tracker lookup.
``ADV_MASK`` and ``ADV_WEIGHTS`` are read when the command starts, and a later write does not change a running ``ADVISE``.
An automatic snapshot during an ``ADVISE`` can give it usage from two epochs; software that needs one epoch sets ``EPOCH_LEN`` to 0 and uses ``SNAPSHOT``.

Errors
======

The outcome of each error seen at the ports is given below.

====================================  ============================================================
Error                                 Outcome
====================================  ============================================================
Partition violation                   ``Error`` or SLVERR, ``PART_VIOL`` record, no allocation
Correctable tag or data ECC error     corrected, counted, ``TAG_CE`` or ``DATA_CE`` record
Uncorrectable data word               data returned with its poison bit, ``DATA_UE`` record,
                                      ``IRQ_STATUS.UE``; the word stays poisoned in the cache and in
                                      memory until a write covers the whole word
Uncorrectable tag error               way invalidated or reserved for its MSHR, ``Error`` response
                                      to a request that needed it, ``TAG_UE`` record,
                                      ``IRQ_STATUS.FATAL``, see below
Memory read error                     ``Error`` or SLVERR, ``MEM_RD_ERR`` record, no allocation
Memory write error                    ``MEM_WR_ERR`` record
Unsupported I/O burst                 SLVERR, ``IO_BURST`` record, no access
Bad command                           completion with status ``BAD_CMD``
Hold buffer full during a move        ``Retry``, nothing held or changed
Correctable translation-table entry   corrected, counted, ``TT_CE`` record
Uncorrectable translation-table       ``Error`` or SLVERR, ``TT_ERROR`` for a command, ``TT_UE``
entry                                 record, ``IRQ_STATUS.FATAL``
====================================  ============================================================

Uncorrectable tag errors
------------------------

Every pipeline pass reads the whole tag row of its set and checks each way's SECDED code.
A pass that finds one or more uncorrectable ways raises one ``TAG_UE`` record, as in section `Register map`_.
The record carries the pass's line, core and partition: those of the request for a request, and for a fill or snoop completion the line and core of its MSHR's request and the partition of the line.
The pass writes the row back, so a later pass finds no error in it.

An uncorrectable way is treated according to whether an active MSHR owns it, as given below.
An MSHR owns its way from the pass that allocates it, for a miss or for a hit that must snoop, until its fill or snoop completion has passed T3.

=============================  ==================================================================
Uncorrectable way              Outcome of the pass that finds it
=============================  ==================================================================
no active MSHR owns it         the way is invalidated (lost), the line's data is not written
                               back and its L1 copies are not snooped
an active MSHR owns it         the way is written invalid but stays reserved for that MSHR, which
                               completes as below
=============================  ==================================================================

A reserved way is never chosen for another line.
Until its MSHR retires, every request to the set that matches no valid way waits in the replay queue for that MSHR and is replayed after it.
Requests that hit another valid way of the set are served normally.

The outcome for the request whose lookup found the error is given below.

====================================================  ===========================================================
Lookup                                                Outcome
====================================================  ===========================================================
hits a valid, correct way                             served normally
matches no way, a lost way in the row                 ``Error`` (SLVERR for I/O), no allocation, no memory read
matches no way, only reserved ways in error           waits for the owning MSHR of the lowest such way, then is
                                                      replayed
====================================================  ===========================================================

A request that waits for a reserved way is not classified at that pass, so it changes neither the hit and miss counters nor the hot-page tracker, and it ages or promotes no way.
It is classified at its first lookup after the MSHR has retired, as a hit when the rebuilt way holds its line and as a miss otherwise.
This is because the tag of a reserved way is unknown until its MSHR writes it again, and only the later lookup can tell a request that would have merged with the MSHR, which counts as a hit, from one that would have missed.

The completion of an MSHR whose way is reserved, or whose own pass finds its way in error, writes the way again from what the MSHR holds, as given below.
A fill's request is answered as it would be without the error.

==================  ===================================================================================
Completion          Line state afterwards
==================  ===================================================================================
fill                as after any fill: valid, clean, the MSHR's line and partition, owner and sole
                    sharer the requesting core (no sharer for an I/O request), RRPV 2
fill with a memory  as after any failed fill: invalidated at RRPV 3, ``Error`` (SLVERR for I/O) to the
read error          requester, ``MEM_RD_ERR`` record
snoop               valid, dirty, the MSHR's line, the partition the line had when the MSHR was
                    allocated, no owner, RRPV 0; the sharers are the snoop's targets for ``SnpShr``
                    and none for ``SnpInv``
==================  ===================================================================================

The RRPV is 2 after a fill, the value at which a miss inserts its line, and 0 after a snoop, the value that a hit takes at its first lookup.
This places the line in the replacement order as if the error had not occurred, except that every RRPV change since the MSHR's pass is lost with the entry.
A snoop started at a later pass of its request left the way's RRPV as it was, so its line can be rebuilt at a lower RRPV than it held.

The dirty bit of a snooped line is lost with its entry, so the line is kept dirty to avoid losing its data, and its next eviction writes memory even if the data is clean.
The request that waited for the snoop is then replayed and served by the service rules from that state.
A ``RdShared`` gets ``Data`` S and an ``Upgrade`` gets ``Data`` E, because the upgrading core is no longer listed as a sharer.
A line is never held in two ways, a dirty line is never dropped without a ``TAG_UE`` record, and the MSHR always completes.

A lost way lowers the occupancy counters once, in the slice that holds it.
Its color is the color of its set (name bits [15:12]).
Its valid bit and partition are unknown, so the slice takes them from the way's entry as read, without correction.
If that entry reads valid, the occupancy of the set's color and of the partition in the entry are each lowered by one, and a counter at 0 stays at 0.
Several lost ways of one pass are lowered together.
A reserved way is not lowered, and its completion neither raises nor lowers a counter, except that a failed fill lowers the counters of its line's color and the MSHR's partition, as every failed fill does.
The counters are therefore exact after every uncorrectable error whose flipped bits leave the way's valid bit and partition field (entry bits [66] and [3:0]) intact.

Internal interfaces
===================

The interfaces below connect units inside the block.
They are not seen at the ports, but the units are built and tested against them.

Migration class
---------------

The engine drives one ``tsp_mig_op_t`` operation channel and one ``tsp_mig_fwd_t`` forward channel into each slice's migration class, and takes one ``tsp_mig_rsp_t`` channel from each slice, all three valid/ready.
``page`` always names the page as the receiving slice knows it, the old name for the S role and the new name for the D role.
Every operation is answered by exactly one response with the same ``op`` and ``ctx``, and a slice answers the operations of one context in the order it received them.
The operation code 1 is not used: the engine never sends it, and the slice asserts that it never receives it.
The codes of ``tsp_mig_op_e`` are 0 for ``MIG_FILTER_SET``, 2 to 6 for the other operations in the order of the table below, and 7 for the ``MIG_FORWARD`` response.
A filter entry is removed only by the end of its own move (D's at the end of its release, S's at the end of its retirement), so no operation clears an entry early and no held request is ever dropped or retried by a clear.
``MIG_RELEASE`` to S is preceded by one ``MIG_FORWARD`` response per held request, which the engine passes to D on the forward channel.

====================  ======  ========================================================  ==============================================
Operation             Role    Action in the slice                                       Response
====================  ======  ========================================================  ==============================================
``MIG_FILTER_SET``    S, D    set the filter entry of ``ctx`` for ``page`` and keep     ``done`` = 1 once set
                              ``new_color`` for the rename; S frees the page's tracker
                              entry
``MIG_DRAIN_POLL``    S       none                                                      before S's ``MIG_RELEASE``: ``done`` = 1 when the
                                                                                        HOLD drain condition holds; after it: ``done`` = 1
                                                                                        when S's retiring entry has been removed
``MIG_LINE_TAKE``     S       one pipeline pass: read line ``line_index`` of ``page``,  ``state`` (``valid`` = 0 when absent), ``data``,
                              correct it, invalidate the way                            ``poison``
``MIG_LINE_INSTALL``  D       one pipeline pass: choose a victim as for a miss, evict   ``done`` = 1 when installed, 0 when the chosen
                              it, write the line with ``state``, ``data``, ``poison``   victim was busy and nothing changed
``MIG_RENAME``        S       send ``SnpRename`` with ``new_color``, count rename       ``done`` = 1 when all 16 cores have sent their
                              answers and ``RenameAck`` fences apart                    rename answer
``MIG_RELEASE``       S       forward every held request of ``ctx`` as a response       ``done`` = 1 after the last forward; the filter
                              ``MIG_FORWARD`` carrying ``line_index``, ``req``,         entry retires, and is removed once all 16
                              ``state.part``, ``data`` and ``poison``                   fences are counted
``MIG_RELEASE``       D       issue the requests in D's list of ``ctx`` in order, then  ``done`` = 1 when every request of the list has
                              clear the filter entry; later requests get ``Retry``      issued
====================  ======  ========================================================  ==============================================

After S's ``MIG_RELEASE`` has been answered and D's has been answered, the engine clears the moving mark and then polls S with ``MIG_DRAIN_POLL`` until the retiring entry has been removed, with the same spacing as the drain polls.

A slice never refuses an operation for lack of room after it has taken it, and keeps every response until the engine takes it.
The engine acts on a response one cycle after it takes it.
The engine keeps a taken line until D answers its install with ``done`` = 1, and issues the install again after ``done`` = 0.
An install never meets a line of the page already present in D.
A context whose ``MIG_DRAIN_POLL`` is answered with ``done`` = 0 offers its next poll no sooner than 8 cycles after the engine took that answer, so a slice that has not drained is not polled in every cycle.
While no other context uses the operation port, the next poll is offered no later than 16 cycles after the answer.

Forward channel
---------------

A request that S held is carried to D on the forward channel, separate from the operation channel.
The engine has one forward register with a valid per slice and one payload shared by all slices, as listed below.

======================  ======  ==================  ==========================================================
Signal (engine)         Dir     Type                Description
======================  ======  ==================  ==========================================================
``mig_fwd_valid_o``     out     logic [15:0]        a forward for slice s, held until ``mig_fwd_ready_i[s]``
``mig_fwd_ready_i``     in      logic [15:0]        slice s has room in its forward queue
``mig_fwd_o``           out     ``tsp_mig_fwd_t``   ``ctx``, ``line_index``, ``req``, ``part``, ``poison``,
                                                    ``data``
======================  ======  ==================  ==========================================================

D names the line from its own filter entry of ``ctx`` in the D role, which stays set until D's ``MIG_RELEASE`` has been answered.
A forward has no response.
The engine takes a ``MIG_FORWARD`` response from S whenever its forward buffer (three entries) has room for it beside the one its answer register may hold, so forwards cross the engine at one per cycle while D takes them.
D takes a forward whenever its forward queue (2 entries) has room, without waiting for answer room or for other operations of the context.
The queue drains into D's own pipeline, where each forward issues under the new name ahead of D's held requests.
D takes ``MIG_RELEASE`` in the D role only while its forward queue is empty.
The engine issues ``MIG_RELEASE`` to D only when no forward of the context is left in its answer register, its forward buffer or its forward register.
S's ``MIG_RELEASE`` response follows its last forward in S's response queue, so every forward of the context has reached D's queue before D's ``MIG_RELEASE`` is taken.

Progress
--------

The operation queue, the forward path and each slice's response queue wait on one another, and the rules below keep every such wait from closing into a loop.

========================================================  ===================================================================
Wait                                                      Rule that ends it
========================================================  ===================================================================
an operation waits for answer room in its slice           the engine takes every response other than ``MIG_FORWARD`` without
                                                          condition, and takes ``MIG_FORWARD`` whenever its forward buffer has
                                                          room beside the forward its answer register may hold
the forward buffer waits for the forward register         the register is loaded whenever it is empty or its forward is
                                                          taken, and never waits for the operation queue
the forward register waits for room in D's forward queue  the queue drains into D's pipeline and never waits for the engine
``MIG_RELEASE`` to D waits for D's forward queue to       the engine holds no forward of the context by then, and the queue
empty                                                     drains as above
a line install waits for answer room in D                 the slot is reserved when the install is taken, so its answer at E
                                                          always finds room
========================================================  ===================================================================

Forwards of other contexts to the same slice can delay ``MIG_RELEASE`` in D, but they drain by the same rules.
Two moves that swap colors, where each slice is S of one move and D of the other, therefore make progress on both.

Engine, command queue and I/O port
----------------------------------

The command queue hands each ``MIGRATE`` to the engine as a ``tsp_mig_cmd_t`` on a valid/ready channel, and the engine is ready only while a context is free.
The engine returns completions (``tsp_cpl_t``) on a valid/ready channel into the completion queue, which takes them between the completions of other commands.

Placement advisor
-----------------

The advisor (``tsp_advisor``) takes one ``ADVISE`` at a time from the command queue and returns one result.
It reads the page's counts from the tracker of the home slice and the snapshot usage of every slice.
Its ports are listed below, with the types of ``tsp_adv_pkg``.

======================  ======  ====================  ==============================================================
Signal                  Dir     Type                  Description
======================  ======  ====================  ==============================================================
``cmd_valid_i``         in      logic                 command, taken when ``cmd_ready_o`` is high
``cmd_ready_o``         out     logic                 high while no command runs
``cmd_page_i``          in      ``tsp_pa_page_t``     PA page number
``cmd_color_i``         in      ``tsp_color_t``       the page's current color, whose slice holds the tracker entry
``cmd_core_query_i``    in      logic                 core query
``cmd_core_i``          in      ``tsp_core_id_t``     core of a core query
``cmd_mask_i``          in      logic [255:0]         candidate colors
``cmd_alpha_a_i``       in      ``tsp_adv_weight_t``  alpha_A
``cmd_alpha_b_i``       in      ``tsp_adv_weight_t``  alpha_B
``trk_req_valid_o``     out     logic                 tracker lookup, held until ``trk_req_ready_i``
``trk_req_ready_i``     in      logic
``trk_req_slice_o``     out     ``tsp_slice_id_t``    home slice
``trk_req_page_o``      out     ``tsp_page_t``        page name, name bits [55:12]
``trk_rsp_valid_i``     in      logic                 the lookup's answer, one cycle or more after it is taken
``trk_rsp_found_i``     in      logic                 the page has an entry
``trk_rsp_counts_i``    in      ``tsp_trk_counts_t``  the entry's 16 counts, core k in element k
``usage_i``             in      ``tsp_usage_row_t``   16 rows, one per slice, and element i of row s is U(16s + i)
``res_valid_o``         out     logic                 result, held until ``res_ready_i``
``res_ready_i``         in      logic
``res_status_o``        out     ``tsp_cpl_status_e``  ``OK``, ``NO_ENTRY`` or ``NO_CANDIDATE``
``res_color_o``         out     ``tsp_color_t``       the chosen color, 0 unless ``OK``
``res_cost_o``          out     ``tsp_adv_cost_t``    S of the chosen color, all 33 bits, 0 unless ``OK``
======================  ======  ====================  ==============================================================

The command's inputs are sampled in the cycle it is taken.
The advisor forms D(s) for every slice from the counts, then takes one slice per cycle and its 16 colors together.

The tracker of each slice answers a lookup two cycles after ``lookup_valid_i`` with ``lookup_rsp_valid_o``, ``lookup_found_o`` and ``lookup_counts_o``.
A lookup sees every counted request that reached the tracker at least one cycle before it.
