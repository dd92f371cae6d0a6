==============================================
Transept-LLC Microarchitecture
==============================================

.. sectnum::

Block structure
===============

Transept-LLC is built from 16 identical slices, one per mesh position, and a set of shared units.
A slice is a 1 MB static-NUCA bank that holds 16 of the 256 page colors.
It keeps the inclusive MESI directory of its lines and owns their misses, writebacks and snoops.
The shared units are four AXI4 memory masters, the I/O bridge with the translation table (TT), the APB control block with the placement advisor, and the migration engine.

::

              16 x mesh port (REQ in, SRSP in, DN out)
     +----------------------------------------------------------+
     | tsp_slice x 16                                           |
     |  ingress -> arbiter -> tag pipe -> data pipe -> egress   |
     |  MSHR, writeback buffer, snoop engine, replay queue,     |
     |  page filter, SRRIP and partition check, color monitor,  |
     |  hot-page tracker                                        |
     +----+--------------+------------------------+-------------+
          | 4 slices     | TtLookup               | I/O line requests
     +----+---------+  +-+----------------+  +----+-------------+
     | tsp_mem_     |  | tsp_tt           |--| tsp_io_bridge    |-- AXI4 slave
     | master x 4   |  | 8,192 entries    |  +------------------+
     | AXI4 master  |  +--------+---------+  | tsp_ctrl         |-- APB4, irq
     +--------------+           |            +--------+---------+
                       +--------+-------------------+ | MIGRATE
                       | tsp_mig_engine, 4 contexts |-+
                       | migration class of slices  |
                       +----------------------------+

The design runs on one clock, ``clk_i``, with a 2.60 ns period (384 MHz).
The asynchronous active-low reset ``rst_ni`` is deasserted through the synchronizer wrapper ``tsp_rst_sync``.
RAMs are reached only through two wrappers.
With ``TSP_ASAP7_MACROS`` defined, as for synthesis and the gate-level runs, they keep arrays of up to 4,096 bits in flops and map larger ones onto ASAP7 macros, and without it they hold a behavioural array.
The one-port wrapper ``tsp_ram_1p`` uses the fakeram macros, and the one-read one-write wrapper ``tsp_ram_2p`` uses the fakeregfile register files.
Both choose a macro and its tiling by the same cost rule, from one table of macro sizes and areas in ``tsp_pkg``, and build the tiles in ``tsp_ram_tiles``.

Units
-----

The files of a slice are listed in ``rtl/tsp_slice.f`` and those of the top in ``rtl/tsp_llc.f``, beside the common units of ``rtl/tsp_common.f`` (FIFO, round-robin arbiter, reset synchronizer, RAM wrappers with their macro tiles and SECDED coder).
The units of a slice are given below.

========================  ========================================  ==================================================================
Unit                      Instantiated in                           Function
========================  ========================================  ==================================================================
``tsp_slice_ingress``     ``tsp_slice``                             REQ and I/O intake, partition check, candidate register
``tsp_slice_arb``         ``tsp_slice``                             class round robin, checks of the candidates, filter match
``tsp_arb_stage``         ``tsp_slice_arb``                         two-entry stage of the completion class and of the replays
``tsp_arb_held``          ``tsp_slice_arb``                         reservations held by the operations in flight
``tsp_arb_room``          ``tsp_slice_arb``                         credits and tag and data queue room for the next issue
``tsp_arb_set_hazard``    ``tsp_slice_arb``                         set hazard of one candidate, one per class candidate and form
``tsp_slice_pipe_tag``    ``tsp_slice``                             T1 to T3, tag lookup and directory decision
``tsp_slice_tag_decide``  ``tsp_slice_pipe_tag``                    T3 directory decision and skipped-write check
``tsp_slice_tag_row``     ``tsp_slice_tag_decide``                  T3 tag row update, resources and response
``tsp_rrip``              ``tsp_slice_pipe_tag``                    SRRIP victim choice and aging
``tsp_slice_pipe_data``   ``tsp_slice``                             D1 to E, data access, merge and responses
``tsp_tag_array``         ``tsp_slice``                             banked tag RAM with write queues, row forward and SECDED
``tsp_data_array``        ``tsp_slice``                             banked data RAM with write queues and SECDED
``tsp_mshr``              ``tsp_slice``                             miss and snoop status registers and fill buffer
``tsp_replay_q``          ``tsp_slice``                             waiting requests, set order and wakeups
``tsp_wbb``               ``tsp_slice``                             writeback buffer with back-invalidation
``tsp_snoop_eng``         ``tsp_slice``                             snoop issue, acknowledgement counting and data capture
``tsp_slice_egress``      ``tsp_slice``                             ordered DN FIFO for responses and snoops
``tsp_slice_io_rsp``      ``tsp_slice``                             I/O response FIFO toward the I/O bridge
``tsp_slice_link``        ``tsp_slice``                             I/O response select, SRSP split and registers between units
``tsp_page_filter``       ``tsp_slice``                             page filter entries and migration operations
``tsp_filter_check``      ``tsp_page_filter``                       filter check at stage A, hold write register and I/O Retry slot
``tsp_filter_exclude``    ``tsp_page_filter``                       victim exclusion of filtered pages at T3
``tsp_filter_drain``      ``tsp_page_filter``                       drain and retire poll
``tsp_filter_answers``    ``tsp_page_filter``                       answer FIFO and its reservations
``tsp_filter_issue``      ``tsp_page_filter``                       move queue, forward queue and migration-class candidate
``tsp_filter_dn``         ``tsp_page_filter``                       Retry and SnpRename queue
``tsp_hold_buf``          ``tsp_page_filter``                       requests held by the filter, line buffers and lists
``tsp_color_mon``         ``tsp_slice``                             per-color and per-partition counters
``tsp_hot_tracker``       ``tsp_slice``                             hot-page access counts
``tsp_fault_merge``       ``tsp_slice``                             fault records of the slice into one FIFO
========================  ========================================  ==================================================================

The shared units are given below.

========================  ========================================  ==================================================================
Unit                      Instantiated in                           Function
========================  ========================================  ==================================================================
``tsp_mem_master``        ``tsp_llc_top``                           AXI4 memory master for four slices
``tsp_tt``                ``tsp_llc_top``                           translation table
``tsp_tt_in``             ``tsp_tt``                                input registers of the requesters
``tsp_tt_arb``            ``tsp_tt``                                arbitration and set hazard
``tsp_tt_compare``        ``tsp_tt``                                tag compare, victim choice and new row of stage C
``tsp_tt_answer``         ``tsp_tt``                                answer FIFOs and credits of the slices
``tsp_io_bridge``         ``tsp_llc_top``                           I/O-coherent AXI4 slave to slice line requests
``tsp_io_rd_path``        ``tsp_io_bridge``                         read bursts, line request slots and R channel
``tsp_io_wr_path``        ``tsp_io_bridge``                         write bursts, line request slots and B channel
``tsp_io_accept``         ``tsp_io_rd_path``, ``tsp_io_wr_path``    burst acceptance, burst table and slot pointers
``tsp_io_burst_q``        ``tsp_io_accept``                         burst table with page lookup state
``tsp_io_burst_num``      ``tsp_io_accept``                         burst numbers of the line request slots
``tsp_io_relook``         ``tsp_io_rd_path``, ``tsp_io_wr_path``    Retry lookups and resend choice of the slots
``tsp_io_lookup``         ``tsp_io_bridge``                         page lookup port
``tsp_io_req_out``        ``tsp_io_bridge``                         line request ports to the slices
``tsp_io_notice``         ``tsp_io_bridge``                         rename notice answer
``tsp_rr_arb_flat``       ``tsp_io_bridge``, ``tsp_fault_log``      round-robin arbiter of ``tsp_rr_arb``'s order whose grant takes
                                                                    one AND-OR level after the requests
``tsp_ctrl``              ``tsp_llc_top``                           APB control block
``tsp_ctrl_regs``         ``tsp_ctrl``                              register file, interrupts and epoch timer
``tsp_fault_log``         ``tsp_ctrl``                              fault record intake, log FIFO and error counters
``tsp_cmd_queue``         ``tsp_ctrl``                              command queue, executor and completion queue
``tsp_advisor``           ``tsp_ctrl``                              ADVISE cost scan
``tsp_mig_engine``        ``tsp_llc_top``                           page migration engine
``tsp_mig_ctx``           ``tsp_mig_engine``                        one move through its phases
``tsp_mig_op_stage``      ``tsp_mig_engine``                        operation choice and two-entry operation queue
``tsp_mig_line_buf``      ``tsp_mig_engine``                        line buffer of taken lines
``tsp_mig_fwd``           ``tsp_mig_engine``                        forward buffer, forward register and forward counts
``tsp_mig_tt_port``       ``tsp_mig_engine``                        TT update register and routing of the answers
``tsp_mig_out_reg``       ``tsp_mig_engine``, ``tsp_mig_tt_port``   arbitrated output register of the rename notice, the completion
                                                                    and the TT update
``tsp_token_bucket``      ``tsp_mig_engine``                        line move pacing
``tsp_rst_sync``          ``tsp_llc_top``                           reset synchronizer
========================  ========================================  ==================================================================

The common units are given below.

========================  ========================================  ==================================================================
Unit                      Instantiated in                           Function
========================  ========================================  ==================================================================
``tsp_fifo``              slice and shared units                    valid/ready FIFO
``tsp_rr_arb``            slice and shared units                    round-robin arbiter with one-hot grant and grant index
``tsp_ram_1p``            tag and data arrays, snoop engine, TT,    single-port RAM wrapper
                          I/O write path
``tsp_ram_2p``            MSHRs, writeback buffer, replay queue,    one-read one-write RAM wrapper
                          migration line buffer
``tsp_ram_tiles``         ``tsp_ram_1p``, ``tsp_ram_2p``            macro tiles and their pin flops, with ``TSP_ASAP7_MACROS`` only
``tsp_secded_enc``        tag and data arrays, TT                   Hsiao SECDED encoder with poison
``tsp_secded_dec``        tag and data arrays, TT                   Hsiao SECDED decoder and corrector
========================  ========================================  ==================================================================

The eight macro models of ``rtl/macros`` (``fakeram7_64x256``, ``fakeram7_256x256``, ``fakeram7_128x64``, ``fakeram7_256x32``, ``fakeram7_2048x39``, ``fakeregfile_32x46``, ``fakeregfile_64x64`` and ``fakeregfile_128x64``) are instantiated in ``tsp_ram_tiles``.
They are not in the design's file lists, and only the gate-level runs and the array unit bench read them.

The packages are given below.

====================  ==========================================================================
Package               Content
====================  ==========================================================================
``tsp_pkg``           geometry, names, mesh messages, tag entry, SECDED code and macro table
``tsp_slice_pkg``     types shared by the units of a slice, queue depths and read latencies
``tsp_arb_pkg``       flight record, reservations, room and set hazard types of the slice arbiter
``tsp_adv_pkg``       hot-page tracker and placement advisor types shared with the slices
``tsp_tt_pkg``        TT entry and pipeline types
``tsp_io_pkg``        I/O bridge burst and slot types
``tsp_ctrl_pkg``      register map and queue records of the control block
``tsp_mig_pkg``       migration engine phases, records and buffer sizes
====================  ==========================================================================

Geometry
========

The sizes below are the package parameters of the full configuration.
The layout configuration, selected by the ``TSP_LAYOUT_SLICE`` define, keeps 256 sets per slice and moves the two unused color bits into the tag.

==========================  ============  ============
Parameter                   Full          Layout
==========================  ============  ============
Slices                      16            16
Sets per slice              1,024         256
Ways                        16            16
Tag and data banks          4             4
Rows per bank               256           64
Tag bits per way            36            38
Tag entry bits with SECDED  75            77
MSHRs per slice             32            32
Writeback entries           32            32
==========================  ============  ============

The set index is name bits [15:6], and set bits [1:0] select the bank.

Slice
=====

Pipeline
--------

Every access to the arrays goes through one in-order pipeline, which issues at most one operation per cycle.
The stages are given below.

=====  ======================================================================================
Stage  Work
=====  ======================================================================================
I0     REQ or I/O request accepted into the ingress FIFO, partition check
A      round-robin arbitration among three classes, page filter, set hazard and credit check
T1     tag row request, one of four banks, into the flops at the macro pins
TP     tag macro read
T2     bank select and SECDED correction of the 16 ways, compares of the row with the read's tag and the filter's tags, MSHR, writeback and replay lookups
T3     hit ways and victim exclusion from registers, directory decision, SRRIP victim, MSHR, writeback and replay checks, tag row into the write register
D1     data row request, one of four banks, into the flops at the macro pins, tag row into its bank queue
DP     data macro read
D2     row and bank select, data SECDED correction
E      merge, response to DN or to the I/O bridge, data write of a read-modify-write
=====  ======================================================================================

A hit that needs no snoop reaches DN ten cycles after it is accepted on REQ, inside the 12-cycle budget.
The stages TP and DP are set by ``RAM_PIN_STAGES`` in ``tsp_slice_pkg``, from which the package derives the read latencies ``TAG_RD_LATENCY`` and ``DATA_RD_LATENCY`` (three cycles each, from the request to the corrected row).
I/O requests are registered once more at ingress, before the partition-mask lookup, and fault records are registered before the slice's fault FIFO (``tsp_fault_merge``).
That FIFO takes up to six records in a cycle and drops a correctable-error record once it is half full, as the fault log does, so that a stuck bit in one slice cannot crowd out a later uncorrectable error of that slice.
A correctable record is judged on the count of the records seen before it in the cycle, which is exact below half full, so the takes of one cycle form no chain through each other.

The three arbitration classes take turns round-robin, so no class waits more than two grants.
Every class offers its candidate from a register: the head of the two-entry stage of the completion class or of the replays, the ingress candidate register, and the migration class's offer register.
The completion class carries memory fills and MSHR snoop completions.
These need no new resource, so they always progress and free MSHRs.
The request class carries replays of waiting requests ahead of new mesh and I/O requests.
The migration class carries line moves, requests forwarded from S and D's held requests.
A class whose head cannot issue yields its turn.

A set is busy while an operation to it is in T1.
An operation that may write a data row keeps its set busy until that write has left the data queue.
No operation is issued to a busy set.
This holds for every issued operation, whether or not it writes its row, and a grant that the page filter holds or retries issues nothing and makes no set busy.
A younger operation of a set can therefore issue two cycles after the older one, and the older row write, held in the tag write register during its D1, comes no later than the younger read's T2.
The tag array hands the younger read that row, or the newest queued row of the set, in place of the SRAM's row (section `Arrays`_).
Data has no such forward, so a set with a queued data write stays busy.
A write that has left its bank queue is in the flops at the macro pins and reaches the SRAM one cycle later, ahead of any read that follows it through the same flops.
Two read hits of one set accepted one cycle apart give first data 10 and 11 cycles after their acceptance, and 10 and 10 from two cycles apart on (``make test``, slice bench ``fwd_pair``).

The younger operation reads at T2 the MSHR, writeback buffer, replay queue and epoch-valid state that the older one wrote at the end of its T3, and these lookups are combinational on those registers.
It reaches T3 while the older one is in DP, two cycles before the older response enters egress at E.
Its first DN message is a snoop, which takes two cycles from T3 to egress through the MSHR or writeback buffer FIFO and the snoop engine's FIFO.
Egress takes a snoop behind a response of the same cycle, so the older response still comes first.
This holds while ``DATA_RD_LATENCY`` is at most three, which nothing asserts.
The arbiter also holds credits, so that nothing after stage A ever stalls.
Every valid/ready offer into the arbiter (completions, replays, new requests, the migration class) and into egress holds its payload while it waits, and ``tsp_slice`` asserts this for each with ``TSP_ASSERT_HANDSHAKE``, beside the assertions of the units at their own ports.
Its counts of operations in flight are kept in flops (``tsp_arb_held``) and moved by the operation that enters T1 and the one that leaves the counted stages.
An operation issues only if the egress FIFO can take its response, and a request-class operation issues only if an MSHR, a writeback entry and a replay slot are free for it.

Issue cycle
-----------

The issue cycle holds only the class round robin and the one-hot select of T1's operation and of its flight record.
Every check that gates a candidate is taken in the cycle before, from flops, for the operation that the class will then offer.
That is the head if it stays, and, beside it, the entry that replaces the head if the head leaves now.
The replacing entry is the second entry of a two-entry stage, the next ingress message (which can be a message that reaches an empty FIFO in that cycle), or the next source of the migration class.
The grant of that cycle only picks one of the two results.
The room checks are made in ``tsp_arb_room``.
The set hazard is made by one ``tsp_arb_set_hazard`` for each form of each of the four candidates (completion stage, replay stage, ingress and migration class), so that the request class has one for its replay and one for its ingress candidate.
A ninth instance takes the hazard of the issued operation in the issue cycle itself and feeds only the simulation assertion ``IssuePassesDirectCheck_A``.
In the issue cycle each check is corrected for what changed at the clock edge before it, as listed below.

=======================  ==========================================================  ===================================================
Check                    Taken in the cycle before                                   Corrected in the issue cycle
=======================  ==========================================================  ===================================================
Set hazard               set against every data writer in T1 to E and against        set of the operation issued at that edge, which
                         queued data writes                                          will then be in T1
Filter match             page against the eight entries                              a page compare for each entry that was set, made
                                                                                     releasing or retiring, or ended at that edge
Credits                  egress, I/O response, MSHR, writeback and replay room,      form chosen by the record of the operation issued
                         for none and for one operation of that edge                 at that edge
Queue room               tag and data queue of each bank, in the same two forms      form chosen by the bank of that operation
Hold-buffer room         entries and line buffers, with the write still to come      form chosen by the hold write register
=======================  ==========================================================  ===================================================

The last stage that keeps a set busy for its tag row is one constant of ``tsp_arb_pkg`` (``TAG_BUSY_STAGE``), which is 0, the index of T1.
The flight term of the set hazard is taken for the stage each operation will be in during the issue cycle, so a read of a set issues as early as with a check taken in that cycle.
Credits freed and queued data writes drained at the edge are not counted, which can delay an issue by a cycle but never lets a stale check pass.
The egress credit and the free entries of the I/O response FIFO can also fall at the edge, by a message of another writer, and the room that those writers leave covers the issue that follows (sections `Snoop engine and egress`_ and `I/O responses`_).
The MSHRs, writeback entries, replay slots and tag and data write queues are taken only by operations in the pipeline, apart from the tag queues' initialization sweep, which ends before the first issue.
A pick that enters an empty completion or replay stage is checked in its first cycle there, because the pick itself comes late, and can issue in the cycle after.
A REQ message that reaches an empty ingress FIFO goes straight into the candidate register, so a request reaches the arbiter in the cycle after its acceptance and first data stays at ten cycles.
The choice between the mesh and the I/O stream is made from flops, so an I/O request goes ahead of a REQ message that reaches an empty FIFO in the same cycle.
A message that goes straight into the candidate register is also written into its FIFO and dropped from there in the next cycle, so the FIFO's write enables never wait for the partition check, and a denied message that wins the choice leaves the candidate empty for a cycle.
A head that is answered at ingress (an Error or a ``TtLookup``) waits while the candidate register holds an older message of its stream.
Simulation-only assertions in the arbiter compare every issued operation with the checks taken directly from the current state (``IssuePassesDirectCheck_A``, ``IssueNotFiltered_A``, ``HoldOnlyFiltered_A``, ``MatchIsDirect_A``).

REQ acceptance
--------------

A slice accepts a REQ message only while at most one REQ message waits in its ingress (``REQ_WAIT_MAX`` in ``tsp_slice_pkg``).
The waiting messages are the one in the candidate register, if it came from REQ, and the FIFO entries that have not gone into the candidate register.
The count is taken from flops, so ``req_ready_o`` has no path from the arbiter's grant or from the REQ port.
An I/O request in the candidate register is not counted, so that the two streams still take turns under load.

A read hit with nothing ahead of it gives first data ten cycles after its acceptance.
Every message ahead of it that does not issue in the cycle of its acceptance adds a cycle, and so does every issue cycle that the request class loses before the read issues.
With at most one message ahead, a read misses the 12-cycle budget only after three lost issue cycles between its acceptance and its issue.
A deeper queue would never drain under a read in every cycle, because arrivals then equal the issue rate, and each issue cycle lost to the set rule or to a full tag queue would delay every later read by one more cycle.

REQ ready is low only while two REQ messages wait, and the FIFO head then holds the next one.
The candidate register is therefore refilled in every cycle in which it issues, and the slice accepts REQ messages at the issue rate of the request class.
The REQ FIFO has two entries (``REQ_FIFO_DEPTH``), one more than the limit, because both waiting messages stand in it while the candidate register holds an I/O request or nothing.
The FIFO keeps the order of the REQ stream, so a ``RenameAck`` still reaches the filter check behind every earlier REQ message of its core, and no SRSP or DN transfer of the slice waits for REQ.

Arrays
------

Tag and data arrays are single-port SRAMs, split into four banks by set bits [1:0].
Every macro pin (chip enable, write enable, address and write data) is driven from a flop beside its macro row.
The row decode is done a cycle ahead into a chip-enable flop of each row, and the other pins are held in a copy per row.
A full-size data bank is two rows of fifteen 2048x39 macros, and a tag bank is one row of five 256x256 macros.
A tag row holds 16 way entries, each protected by its own SECDED code.
A way entry holds the tag, valid, dirty, busy, the 16-bit sharer vector, owner and owner-valid, RRPV, touched bit and allocating partition.
A data row holds one line as eight 64-bit words, each protected by a (72,64) SECDED code.
The macros have no write mask, so every write rewrites a whole row.

Writes enter a queue per bank and array.
Their depths are set in ``tsp_slice_pkg`` and given below.

=====================  =====  ==============================================================
Queue                  Depth  Writer
=====================  =====  ==============================================================
Tag, per bank          12     the tag write register, in the D1 of the writing operation
Data, per bank         3      stage E of a fill, writeback, snoop with data, I/O write or install
=====================  =====  ==============================================================

A queue drains in any cycle in which its bank is not read.
It shifts towards its first entry on every drain, so the head that drives the macro pins is always the same flops, and a write lands in the first free entry after the shift.
The tag row of T3 is registered once before it enters its queue, so that the directory decision and the page filter's way exclusion end at one register instead of at every queue entry.
A tag row is encoded as it enters its queue, so the queue holds code words.

A tag read takes the newest queued row of its set, if its bank queue holds one, in place of the SRAM's row.
In T1 every entry of the read's bank compares its set with the read's set, and the word of the newest matching entry is taken into a register in the same cycle.
The word follows the SRAM read through TP and replaces the bank's read word at T2, in front of the SECDED decoders, so the compare and select end at a flop.
The word is taken at T1 and not as an entry number, because a drain in TP shifts the queue and the number would then name the next younger row.
The SRAM is read for a forwarded read too, and its word is dropped, so the forward does not change when a queue drains.
A row that left its queue before the read's T1 is in the flops at the macro pins and reaches the SRAM ahead of the read.
A row write of the read's set that enters its queue in the read's T1, TP or T2 is missed by that compare.
Its row, as written, is kept beside the read, the newest such row replaces the corrected row in front of the T3 register, and its error flags read as clear.
The select is a compare of registered sets, so it adds one multiplexer after the decoders and stays off the T3 decision.
The row entering the T3 register is also compared in T2 with the tag of the read and with the page filter's entry tags (see the page filter), and the matches are registered beside the row.
A way matches the read's tag only when it is valid and has no uncorrectable error, so the hit ways reach the T3 decision from flops.
The corrected row and the late-written row are compared apart, and the match is picked by the same select as the row.
A forwarded row passes the same decoders as an SRAM row, so an error in a queued row is corrected, logged and handled exactly as it would be after the drain.
An SRAM row in error under a newer queued row of its set is never read, and the drain overwrites it.

A hit writes its tag row only when the row changes.
A read hit (RdShared, RdUnique, Upgrade or I/O read) leaves the row as it is when its way already holds RRPV 0, a set touched bit and the directory state that the hit would write, and the row had no corrected error.
For a RdShared that leaves other sharers, that state is the reader's own sharer bit with no owner.
For a RdUnique or Upgrade, and a RdShared that leaves no other sharer, it is the reader as owner and only sharer.
An I/O read needs no directory change, and an I/O write needs the dirty bit already set.
A replay of a request that an earlier pass counted changes no RRPV or touched bit, so it needs only that directory state.

The arbiter does not issue an operation that could overflow a queue.
For data it counts the queued and in-flight writes of the bank, and refuses any operation of a bank whose queue would be full, so that a full queue always drains.
For tags, every operation in T1 to D1 may still queue a write, but the queue also drains.
The arbiter follows the bank's tag queue from its count up to the D1 of the new operation, with the reads and writes of the operations in flight and of the new operation, and a drain in each cycle without a read while the queue holds a write.
The operation issues only if no read or write on the way meets a full queue.
A later operation of the bank can take away one of these drains, but it passes the same check with the earlier one in flight.
The arbiter counts every operation as a tag writer, because it cannot know at issue whether a hit changes its row.
A bank is read in about one cycle of four under uniform traffic, but short runs of operations mostly to one bank still occur, such as 15 of 19 issues in one bank.
Each operation of such a run takes two cycles of its bank, one read and one write, so such a run can fill eight tag entries and refuse issues at one issue per cycle.
Twelve entries absorb these runs.
Any refused issue delays the reads that wait behind it at ingress, whose number is bounded by the REQ acceptance rule (section `REQ acceptance`_).
Each operation reads at most one tag row and one data row and queues at most one write of each, so a read-modify-write of one line takes a single pass.

At initialization every tag row is written invalid through the write queues, four banks in parallel.
Data rows are not written, because a data row is only read for a valid line, which was written by its fill.

Errors are corrected on every read and logged.
A correctable tag error is removed by the row rewrite.
Data is corrected on its way out, and the stored copy is corrected when the line is next written.
An uncorrectable data word is poisoned.
It travels with its poison bit on DN, in the writeback buffer and on the memory ports, and is stored again with check bits that still decode as uncorrectable.
A partial write that does not cover the whole word keeps it poisoned.
An uncorrectable tag error invalidates the way and reports a fatal fault.
A way in error that an active MSHR owns is written invalid too, but the MSHR keeps it reserved.
The T2 lookup of way owners tells T3 which ways are owned, and T3 treats an owned way that reads invalid or uncorrectable as reserved.
A reserved way is never a victim, and a request of its set that matches no way waits in the replay queue for the owning MSHR, so the MSHR's line never gets a second way.
The fill or snoop completion writes the whole entry again from the MSHR, which holds the line, the way, the partition of the line and the snoop's targets.
The occupancy of a lost way is lowered from its entry as read, without correction, through a two-stage count in the color monitor, so several lost ways of one row are lowered in one pass without a long path from the tag read.

Misses, writebacks and replays
------------------------------

Each slice has 32 MSHRs, which track misses and also hits that need snoops.
The line buffers of the MSHRs, the writeback buffer and the replay queue are register-file RAMs.
The MSHRs and the writeback buffer keep memory or victim data and snoop data in separate RAMs, because both can arrive in one cycle.
A line is read from them one cycle before it is offered to the arbiter or to the memory master.
The writeback buffer registers the entry it chooses for a memory write before it reads its line, so a slice starts at most one memory write every three cycles.
A miss chooses its victim in T3, writes the new tag with busy set, and reads the victim's data in its own D1 slot when the victim is dirty.
The victim's tag and partition are carried with the operation from T3 to E for the fault record of that read, which names the victim and not the missing line.
They are taken into D1 in every pass, whether or not a victim is read, so that no select is added behind the victim choice, which is the slice's slowest path.
A victim that is dirty or has sharers moves to the 32-entry writeback buffer.
The writeback buffer back-invalidates the victim's L1 copies through the snoop engine, takes the newest dirty data, writes memory and frees the entry on the write response, all without another pipeline pass.
The back-invalidation enters the snoop queue from a register one cycle after the allocation, so the T3 decision ends at that register.
A fill writes tag and data in one pass and answers the requester from the fill buffer.

A hit that must snoop, and an I/O request that must snoop or fetch, takes an MSHR that marks the way busy and waits in the replay queue.
When the snoop or the fetch completes, the request replays, so a snooping hit takes three pipeline passes.

A request that meets a busy way, an active MSHR or a writeback entry of its line waits in the replay queue.
It is replayed when that entry retires.
A ``WriteBack`` or ``Evict`` that meets a writeback entry of its line waits only until the entry's back-invalidation has all its answers (``DEP_WBB_SNOOP``), because its ``Ack`` must not reach the core ahead of the ``SnpInv``, while the memory write does not concern it.
The queue offers the oldest woken request from a register, and the offer holds until the arbiter's two-entry stage takes it, as every valid/ready offer in the design must.
A request that wakes while an offer waits goes after that offer, and requests of one set always leave in age order, because a request is eligible only when no older request of its set is held.
Every T3 pass writes its request, set and dependency into the queue's free slot, or into its own slot if it is a replay, before the decision to enqueue is known.
A free slot's fields are never read, and a replay in T3 still owns its slot and either waits again or ends in that pass.
The decision to enqueue loads only a register of the last enqueue, and the slot's valid, issued, woken and error bits take it at the next edge, ahead of that cycle's own events.
Every reader of those bits sees them with the last enqueue applied, so the queue answers exactly as if the bits had taken it at once.
The free count is kept the same way, as a register without the last new request and a flop that subtracts it.
Replacement state and the hit or miss classification are updated at the first lookup only.

Replacement
-----------

Replacement is SRRIP with a 2-bit RRPV: a fill is inserted at 2, a hit promotes to 0, and the victim is the first way at 3, after aging all ways until one reaches 3.
There is no global replacement state.
Ways that hold a line of a page with an active page-filter entry are never chosen.
The choice itself ignores the busy bit.
If the chosen way is busy, or the line has a writeback entry, the request waits, and every later request to the set waits behind it.
This keeps a set's replacement decisions a function of the order of its requests alone, independent of memory latency and so of other tenants' traffic.
The first lookup of a hit writes RRPV 0 to its way, and the first lookup of a miss writes the aged RRPVs of the set, also when the request then waits.
Both are selected by the pass's count of the lookup together with the hit or with its need to allocate, not by the victim or its busy bit, which keeps them off the victim choice.
A later pass writes no RRPV but that of the way that it allocates (``LaterPassKeepsRrpv_A``).

Partition check
---------------

Ingress looks up the 256-bit allowed-color mask of the request's partition with the name's color, for RdShared, RdUnique, Upgrade and I/O requests.
A violation gets an Error response, a fault record and no lookup.
WriteBack, Evict, RenameAck and TtLookup are never checked.

Snoop engine and egress
-----------------------

A snoop is tagged with the MSHR or writeback entry that owns it.
The snoop engine sends one DN message with the target vector, counts the acknowledgements of each entry and captures dirty data.
A complete MSHR snoop raises a completion operation, and a complete writeback snoop goes straight to the writeback buffer.
SRSP is always accepted.

Egress is one ordered FIFO of ``EGRESS_DEPTH`` (16) entries that feeds DN.
Responses, snoops and TT answers enter it in the order they are produced, so a core always sees a response before any later snoop of the same line from the same slice.
In one cycle it takes the pipeline's response from E and, behind it, one message of the other writers, which take turns round-robin.
The writers are given below.

=======================  ===========================================================
Writer                   Messages
=======================  ===========================================================
pipeline, stage E        core responses (``Data``, ``Ack`` and ``Error``)
snoop engine             ``SnpInv`` and ``SnpShr``
translation table        ``TtResp``, ``Retry`` and ``Error`` answers to ``TtLookup``
ingress                  ``Error`` responses of partition violations
page filter              ``Retry`` responses and ``SnpRename``
=======================  ===========================================================

A pipeline response never waits.
The arbiter issues an operation with a core response only while the egress credit, a registered count of free entries, covers every such operation in T1 to E and the new one.
The room checks are taken ``ROOM_LEAD`` (one) cycle ahead of the issue, so a message that another writer puts in at a clock edge is not seen by the operation in A at that edge, nor by the operation issued in the next cycle.
``tsp_arb_pkg`` counts these two issues as ``ROOM_LEAD_ISSUES`` and derives from it the room that the other writers of egress and of the I/O response FIFO must leave.
The other writers of egress enter only while more entries are free than ``EGRESS_RSP_RESERVE``, which is ``NUM_STAGES + ROOM_LEAD_ISSUES`` (10 with the eight stages from T1 to E).
``tsp_slice_egress`` stops elaboration if its reserve is smaller than its stage count plus ``ROOM_LEAD_ISSUES``, and ``tsp_arb_room`` stops it if ``ROOM_LEAD`` differs from the one register of its checks.
While another writer waits for room, the credit only shrinks, so the pipeline drains and a steady stream of responses under DN backpressure cannot starve the other writers.

I/O responses
-------------

The I/O response FIFO (``tsp_slice_io_rsp``) holds ``IO_RSP_FIFO_DEPTH`` (8) responses toward the I/O bridge and takes one write per cycle.
The bridge takes responses from one slice at a time and holds the others' ready low, so the FIFO can fill.
Its writers are given below.

=======================  ====================================================================
Writer                   Responses
=======================  ====================================================================
pipeline, stage E        the response of an I/O operation (data, write completion or error)
ingress                  SLVERR of a partition violation (``IO_RSP_DENIED``)
page filter              ``IO_RSP_RETRY`` of a request for a filtered page
=======================  ====================================================================

The arbiter issues an I/O operation only while the free entries cover every I/O operation in T1 to E and the new one, a check that is taken a cycle ahead as for egress.
The ingress and the page filter write only in a cycle without a pipeline write, the ingress first, through the select of ``tsp_slice_link``.
Such a side answer enters only while the free entries are at least the I/O operations in T1 to E plus ``IO_SIDE_MARGIN`` in ``tsp_arb_pkg``, which is ``ROOM_LEAD_ISSUES + 1`` (3).
It thereby leaves room for the operation in A, the operation issued in the next cycle on room taken before the answer, and the answer itself.
The assertion ``IoSideLeavesRoom_A`` in ``tsp_slice`` checks every side answer against the responses still owed.

Color monitor
-------------

Each slice counts, for each of its 16 colors, hits, misses and usage in the current epoch, and keeps the occupancy of each color and of each partition.
Usage counts the lines hit for the first time in the epoch.
It is derived from the touched bit of each way, which is valid only while its set's epoch-valid flop is set.
The touched bit is set by the pass that counts the way's first hit of the epoch and by no other pass (``TouchedOnlyAtFirstHit_A``).
That pass is the request's first lookup, and it writes the row even when the hit then waits for a busy way.
Replays of a counted request, I/O writes merging after their fetch, fill and snoop completions and line takes and installs leave the bit as read or write it clear.
A snapshot clears the 1,024 epoch-valid flops at once, and the next row write of a set clears its stale touched bits, so no sweep is needed.
A snapshot reaches all slices in the same cycle.
An increment in the snapshot cycle belongs to the epoch that ends.

Memory master
=============

Each memory master serves four slices.
It arbitrates round-robin among their MSHR reads and, separately, among their writeback writes, and issues single-beat 64-byte AXI4 bursts.
An ID is {slice within the port, entry}.
The address is always rebuilt from the line name, so memory never sees a name.
Read data and write responses are routed back by ID and always accepted.

I/O bridge and translation table
================================

The I/O bridge splits each AXI4 burst into line requests.
One TT lookup per burst gives the page's current color, and so the names of its lines.
Line requests enter the home slice's request class on an ordered path per slice, and responses are returned in acceptance order.
A line request answered with Retry keeps its slot and is named again from a new TT lookup before it is resent, and the lookup is repeated every 16 cycles while the page is moving.
If that lookup meets an uncorrectable set, the slot completes as a failed beat and is not resent.
Retried requests, read bursts and write bursts take turns at the one lookup port (``tsp_io_lookup``).
A read and a write bound for one slice take turns at its request port (``tsp_io_req_out``).
A request offered to a slice keeps all its fields, data and strobes included, until the slice takes it, and a read request carries zero data and strobes, because the write path's data moves on to other slices while a read waits.

At COMMIT the migration engine sends a rename notice with the old slice and the context.
The bridge answers it (``tsp_io_notice``) once every line request that was sent to that slice before the notice has its response, counting a request that waits in the output stage as sent.
The notice also sends back for a new lookup every burst bound for that slice that has lines left to split, and every retried request for that slice that waits to be resent.
Without this, a name looked up before the move began could reach S after S has let the page go.
A burst whose new lookup meets an uncorrectable set stops splitting at that beat.
Each slot keeps the number of its burst, so the R side still returns and frees the slots of the lines such a burst sent and answers its later beats with SLVERR, and the B side frees them before it answers SLVERR.
Both sides clear their beat counts whenever a burst leaves.
An I/O write invalidates all L1 copies, merges its strobed bytes and leaves the line dirty in the cache.
A partial write that misses fetches the line first.

The TT holds 8,192 entries in 1,024 sets of 8 ways in single-port SRAM.
An entry maps a physical page to its current color and marks a page that is moving.
Each 37-bit entry is stored with its own 7 check bits of the Hsiao SECDED code used for the tags, and a row holds 352 bits.
The reset sweep writes zeros, which is the code of an empty entry.
Lookups from the I/O bridge, the cores' TtLookup requests, software and the migration engine share one access per cycle.
A full set gives up a victim only among entries that software has marked return-permitted and that are not moving.

The TT pipeline has the stages given below.

=====  ======================================================================================
Stage  Action
=====  ======================================================================================
I      request taken into the requester's input register, answer credit of a slice
A      round-robin arbitration among slices and then among the four requesters, set hazard
       and fault-record room
R      row read
D      SECDED correction of the 8 entries, registered
C      tag compare, victim choice, new row, answers and fault record
W      answers leave, a changed row is written with new check bits
=====  ======================================================================================

Each slice, the I/O bridge, the command port and the migration engine has its own input register (``tsp_tt_in``), one entry deep and two for the I/O bridge, and its ready is driven from that register's count alone.
Arbitration starts from these registers, so no requester's late valid or payload reaches the arbiter, and no requester sees a ready that depends on the arbitration.
A slice's lookup is taken only while the slice has a credit, and a credit covers one entry of its answer FIFO (``tsp_tt_answer``) from stage I until the answer leaves the FIFO.
An answer leaves W five cycles after its request was taken in I when nothing waits at arbitration, one cycle later than without the input registers, and answers keep the order in which the table port read the rows.
Each slice can have one lookup taken every other cycle, and the I/O bridge one in every cycle.
The set hazard of every input register is compared beside the arbitration, and the winner's result only selects whether anything issues.
A writer in C owns the port in the next cycle, and nothing issues in that cycle.
An operation whose set has a writer in R or D waits at arbitration, so no row is read before an older write has reached the SRAM.
The tag compare, victim choice and new row of stage C are built in ``tsp_tt_compare``.
The migration engine's ``SET_MOVING`` carries the destination color, which stage C compares with the page's current color (its original color when it has no entry) in the same access.
It is answered with ``busy`` when the page is already moving, and every answer carries the page's current color.

A corrected entry is used at its corrected value, and the whole row goes back corrected with the next write of its set.
A set that holds an uncorrectable entry is never written.
Every operation that reads such a set answers with an error and changes nothing, and the entry stays as found until reset.
Each operation that meets a damaged set logs one record, ``TT_UE`` if any entry of the set is uncorrectable and ``TT_CE`` otherwise.
Records wait in a five-entry FIFO for the fault log.
An operation issues only while that FIFO has room for every operation in flight, to avoid losing a record while the log is busy.

Control
=======

The APB block holds identification, status, interrupt status, mask and clear, error counters, the fault log, the epoch timer, the advisor and token-bucket settings, the partition masks, the command and completion queues and the monitor read window.
Correctable-error records are dropped once the fault log is half full, and are still counted, so a stuck bit cannot crowd out a later uncorrectable or partition fault.

Placement advisor
-----------------

The advisor (``tsp_advisor``) reads the page's counts from the tracker of the home slice, unless the command is a core query, and forms the distance term D(s) of every slice in three setup cycles.
It then scans one slice per cycle, with all 16 colors of the slice at once, through the stages given below.

=====  ======================================================================================
Stage  Work
=====  ======================================================================================
S      the slice's candidate bits, D(s) and usage row selected
Q      16 x 4 quarter products of alpha_A x D(s) and of alpha_B x U(c) for each color
H      quarters added in pairs into 16 x 8 halves
P      the two halves of each term added
C      the two terms added into the cost of each color, in four chunks, each above the lowest for either carry
M      least cost among the slice's candidate colors, the lowest color among equals
B      running best, replaced only by a strictly smaller cost
=====  ======================================================================================

Each multiply is split into quarters, because a 16 x 8 multiply in one stage missed the clock at the slow corner in synthesis of the full top, and the halves and terms are added in stages of their own, because a sum of all four halves in one stage missed the clock.
The result of a core query is valid 27 cycles after the command is taken, and a page query adds the tracker lookup.

Page migration
==============

Migration moves a page from source slice S (old name) to destination slice D (new name) without copying it in memory.
The engine drives each phase through the migration-class operations of the two slices.
The phases are given below.

=========  ===================================================================  =============================================
Phase      Action                                                               Ends when
=========  ===================================================================  =============================================
HOLD       filters installed in S and D, TT entry marked moving,                no operation, queued write, MSHR, writeback
           requests for the page under either name held, S drains               entry, replay-queue entry or snoop of the
                                                                                page remains in S
MOVE       64 line moves, one operation in S and one in D each, paced by a      every line is installed in D or was absent
           token bucket
COMMIT     TT updated, S sends SnpRename to all cores on its DN channel, the    S has the rename answer on SRSP from all 16
           I/O bridge is told                                                   cores, and the I/O bridge has answered
RELEASE    S forwards its held requests to D under the new name, then D issues  D has issued every request of its list
           the requests of its list; D's filter removed, moving mark cleared
RETIRE     S's filter entry retires and answers old-name requests with Retry    S has counted the RenameAck fence of all
                                                                                16 cores; ``MIGRATE`` completes
=========  ===================================================================  =============================================

HOLD waits for the page's replay-queue entries too.
A request for the page that waits behind another line's MSHR or writeback entry, or behind an older request of its set, is not in the pipeline and holds no MSHR of its own, so without that term it could wake after RELEASE and bring the line back to S under the old name.
The pipeline model found this case (Protocol Models, finding F1).

A core's TtLookup of a moving page is answered with Retry.
No core can therefore learn the new name before S holds every rename answer, which is the point after which D may snoop and serve the page.

A core answers SnpRename twice.
The rename answer on SRSP is never queued behind demand, and ends COMMIT.
The RenameAck that follows on REQ is a fence behind every old-name request the core sent to S.
RenameAcks on REQ waited behind demand at S's acceptance rate, about 250 cycles under use case 4, which is why COMMIT no longer waits for them.
S counts a fence at the filter check in stage A, in order behind every earlier REQ message, and never at ingress, because an older old-name WriteBack or RdShared can still wait in the ingress FIFO behind a blocked head.
Counted there, a fence could free S's entry ahead of that WriteBack, which would then miss in S and be dropped while D lists the core as owner.
After S's part of RELEASE, S's entry retires until all 16 fences are in.
A retiring entry holds nothing, never keeps a way from victim choice, and answers every old-name request with Retry, which the core sends again to D under the new name.
The context stays busy until the entry has gone and only then completes the ``MIGRATE``, so no old-name request is left anywhere when software sees the completion.

D issues exactly the requests of its list in the cycle it takes ``MIG_RELEASE``, S's forwarded requests first, and answers any later request that meets its entry with Retry.
Without that bound, cores that keep loading the page would keep D's list from emptying and RELEASE from ending.
A request that finds the hold buffer full gets Retry, which changes nothing.
A core or the I/O bridge never sends a second request for a line before the first has a final response, so a retried request cannot take effect after a newer one.

Migration engine
----------------

The migration engine (``tsp_mig_engine``) runs up to four moves at once, one in each context (``tsp_mig_ctx``).
The command queue hands a ``MIGRATE`` to the engine while a context is free, and the lowest free context takes it.
The contexts share one operation port to the 16 slices, the TT update port, the rename notice to the I/O bridge and the completion port.
The steps of a context in each phase are given below.

=========  ==========================================================================================================
Phase      Steps of a context
=========  ==========================================================================================================
HOLD       ``TT_UPD_SET_MOVING`` with the destination, which returns the current color; ``MIG_FILTER_SET`` to S and
           to D, and the wait for both answers; ``MIG_DRAIN_POLL`` to S, repeated 8 cycles after each answer with
           ``done`` = 0. A victim move sends its first ``MIG_FILTER_SET`` only once no other context still holds
           filter entries of the page
MOVE       ``MIG_LINE_TAKE`` of lines 0 to 63 in S, paced by the token bucket; ``MIG_LINE_INSTALL`` in D of every line
           taken with valid state, issued again after ``done`` = 0
COMMIT     ``TT_UPD_COMMIT`` with the new color, ``MIG_RENAME`` to S and the rename notice, issued together, and the wait
           for all three answers
RELEASE    ``MIG_RELEASE`` to S, each ``MIG_FORWARD`` response passed to D on the forward channel, ``MIG_RELEASE`` to D
           once D has taken the last forward, and ``TT_UPD_CLEAR_MOVING``
RETIRE     ``MIG_DRAIN_POLL`` to S, repeated 8 cycles after each answer with ``done`` = 0 until the retiring entry has
           gone, then the completion
=========  ==========================================================================================================

The TT answers ``TT_UPD_SET_MOVING`` with ``ok`` = 0, ``busy`` = 0 and ``err`` = 0, and changes nothing, when the page is already at the destination or needs a new entry in a full set.
When the answered color is the destination, the command completes with ``BAD_ARG``, so a full set picks no victim for it.
Otherwise the context sends ``TT_UPD_PICK_VICTIM``, which marks the chosen victim moving.
The context moves the victim back to its original color through the same phases, completes it with ``VICTIM_MOVED`` and sends ``TT_UPD_SET_MOVING`` for its own page again.
The table clears a page's moving mark at the end of RELEASE, while the context of that move still holds S's retiring entry, so the page can be picked as a victim before its move has completed.
The victim move then waits before HOLD until that context has left RETIRE, because two filter entries of one page in a slice would both match its requests; the engine asserts that two contexts share a page only in that case or while one of them hands over its completion.
The completions that end a ``MIGRATE`` early are given below.

==================================================  ==============  ============================================
Condition                                           Status          Context action before the completion
==================================================  ==============  ============================================
page held by another busy context, also while       ``BUSY_PAGE``   none
its S entry retires
``TT_UPD_SET_MOVING`` answers ``busy``              ``BUSY_PAGE``   none
current color equals the destination                ``BAD_ARG``     none
``TT_UPD_PICK_VICTIM`` finds no victim              ``NO_VICTIM``   none
``SET_MOVING`` or ``PICK_VICTIM`` answers ``err``   ``TT_ERROR``    none
==================================================  ==============  ============================================

Line moves overlap, within a move and across contexts.
A take claims one of 16 entries of a shared line buffer (``tsp_mig_line_buf``) when it is issued, so that its answer always finds room.
A taken line with valid state waits in its entry for the install and leaves when D answers ``done`` = 1, and an absent line frees its entry at once.
An entry keeps the line's state and poison in flops and its 512 data bits in a register-file RAM of 16 words.
A waiting entry is read from the RAM one cycle before its install leaves, and the operation queue takes it from the RAM output.
The entry read in the previous cycle is not read again, so a stalled install costs one more cycle but the slice's ready stays out of the read address.
With take and install answers about 10 cycles after issue, 16 entries carry about 0.7 line moves per cycle, above a token rate of 0.5.

One operation leaves the engine per cycle, from the head of a two-entry operation queue (``tsp_mig_op_stage``) that drives all 16 ports with valid raised for the target slice only.
The head and the valid of each port are registers of their own, loaded from the queue's next state, so the operation and its valids reach the slices straight from flops and the target slice's ready only picks the next head.
The queue takes an install chosen round-robin among the waiting buffer entries, or else an operation or take of a context, chosen round-robin among the contexts.
Installs go before takes because they free buffer entries.
The choice is made whenever the queue has room, which its own count gives, so it never waits for the target slice's ready, which depends on the operation and reaches the engine late.
An operation still leaves in the cycle after it was chosen when the queue was empty.
A slice that holds its ready low keeps the head, and delays the operations of other slices meanwhile.
Forwarded requests leave through a second register with its own valid and ready per slice, the forward channel, which is loaded from the three-entry forward buffer whenever it is free.
The forward buffer, that register and the count of forwards per context form the engine's forward path (``tsp_mig_fwd``).
A forward therefore never waits for the operation queue.
This breaks a loop that a shared register would close: an operation waiting for answer room in slice X, X's answer FIFO headed by a forward, and the forward buffer waiting for the register.
Responses are taken round-robin from the 16 slices, one per cycle, into an answer register, and are acted on from that register in the next cycle.
A forward is taken while the forward buffer has room for it beside a forward the answer register may hold, and every other response is always taken, so D's answers never wait behind a forward.
With three entries the buffer takes one forward per cycle while D takes them, where a buffer that had to be empty took one per three cycles.
A count of forwards per context, from the answer register to D's handshake, holds back ``MIG_RELEASE`` to D.
The rename notice, the completion and the TT update each leave through an instance of one arbitrated output register (``tsp_mig_out_reg``), which chooses round-robin among the contexts and holds its payload until it is taken.
TT updates have at most one in flight per context.
The TT update port (``tsp_mig_tt_port``) takes the granted context from the register's grant index and keeps the context of every update that the TT takes in a FIFO, which routes the in-order answers.
Its register resets only the valid (``RESET_DATA`` = 0), and the TT reads the payload only while it is valid.

Token bucket
------------

The bucket holds its level in units of 1/256 line move.
The level is set to all ones by reset and clipped to ``TOKEN_DEPTH`` x 256 before use, so the bucket is full after reset.
Each cycle adds ``TOKEN_RATE`` to the level, and each take removes 256.
A take needs a level of at least 256, a nonzero rate and a nonzero depth.
Every take uses a token, of a resident or an absent line, because each uses a pipeline pass in S.
An install sent again after ``done`` = 0 uses none.
The bucket registers ``TOKEN_RATE`` and ``TOKEN_DEPTH`` before use, so a write takes effect one cycle later than the register.

``TOKEN_RATE`` resets to 0x2D, which is 0.176 line moves per cycle, and ``TOKEN_DEPTH`` to 16; the move budget below gives the reasons.
A line move uses one issue slot in S for the take and one in D for the install.
A move between two colors of one slice uses two slots per line move there and leaves demand 60% of that slice, and software lowers ``TOKEN_RATE`` during such moves where that matters.

Move budget
-----------

The 400-cycle move of use case 4 runs from ``MIGRATE`` accepted to the end of RELEASE in D, with demand to other pages of S and D running.
Its four terms are given below, for a page with 64 resident lines, 16 of them dirty, and the figures of ``mig_bandwidth`` at the reset settings.

=========  =================================================================================  =================
Term       Cost                                                                               At reset settings
=========  =================================================================================  =================
HOLD       ``TT_UPD_SET_MOVING``, ``MIG_FILTER_SET`` to S and D, one drain poll, and 8 to 16  about 30 cycles
           cycles more for each poll refused because S still holds the page
MOVE       (64 - ``TOKEN_DEPTH``) x 256 / ``TOKEN_RATE`` cycles once the full bucket is       273 cycles
           spent, each line one slot in S (take) and one in D (install), and the answer of
           the last install
COMMIT     ``TT_UPD_COMMIT``, one DN trip for SnpRename and one SRSP trip back for the        about 20 cycles
           rename answers, beside the I/O bridge's answer
RELEASE    one cycle per forwarded request through the engine, and one migration-class        none held in use
           turn in D per forwarded or held request, up to three cycles each when demand       case 4; a few
           fills the other classes                                                            cycles per held
                                                                                              request
=========  =================================================================================  =================

The fences do not count against the budget.
They queue behind demand on REQ to S, and the completion follows them: in ``mig_bandwidth`` at the reset settings the last RenameAck was counted 539 cycles after the push and the completion left at 575 cycles, while RELEASE in D had ended at 381.

Every term but MOVE is fixed by the protocol and the mesh, and together they came to 105 or 106 cycles in every run of ``mig_bandwidth`` on an earlier design, whatever the token settings.
A move of length T therefore ends RELEASE at T = 105 + (64 - ``TOKEN_DEPTH``) x 256 / ``TOKEN_RATE`` cycles, which the runs below confirm (team simulator, the test's own demand).
On this design, with the translation table's input registers, the fixed terms come to 108 cycles at the reset settings.

==============  ===============  =========  ===========  ==========
``TOKEN_RATE``  ``TOKEN_DEPTH``  MOVE term  T predicted  T measured
==============  ===============  =========  ===========  ==========
44              16               279        384          384
45 (0x2D)       16               273        378          381
48              16               256        361          361
51              16               241        346          347, 346
56              8                256        361          361
64              16               192        297          298
==============  ===============  =========  ===========  ==========

The reset settings must meet two bounds at once.
T may be at most 400 cycles, the move time of use case 4.
The move takes 64 issue slots in each of S and D, so demand that alone would fill every slot keeps 80% of its unloaded rate only if T is at least 320 cycles (64 / 320 = 20%).
The MOVE term must therefore lie between 215 and 295 cycles; a rate of 64 with a depth of 16 ends the move in 298 cycles, too fast for a saturating load.
The slots are not the whole cost, however.
``mig_bandwidth_sat`` offers S and D a request in every cycle. On the design before the translation table's input registers, at rates of 48 and 51 its demand kept only 79.6% and 79.9% of its unloaded rate on seed 1, below the 81.6% that the slots alone leave, and a rate of 56 with a depth of 8, which spreads the first takes, gave 79.8%, so the burst of 16 takes after HOLD is not the cause of the loss.
A rate of 45 lengthens the move to 381 cycles, 19 under the bound, and the same test then keeps 85.6% (seed 1) and 86.7% (seed 2) on this design.
The demand of ``mig_bandwidth`` (0.67 requests per cycle to S and D together) does not saturate the slices, so its share, 101.5% at the reset settings, is above the bound that a saturating load gives.

The budget test of ``make test-mig_engine-team`` moves a page with 64 resident lines, 16 of them dirty, at the reset rate and depth.
Its slice models answer every operation after 10 cycles and ``MIG_RENAME`` after 40 to 50 cycles, and the bridge model answers the notice within 10 cycles.
At the reset rate of 45 it measures 415 cycles from ``MIGRATE`` accepted to the end of RELEASE in D, over the 400-cycle bound, because its slice models answer later than the slices do, and migration operations in 16.4% of the cycles of S and 15.9% of D.
These figures come from the testbench's slice models, not from the slices, and depend on their answer latencies, so the bound of use case 4 is measured by ``mig_bandwidth`` and ``mig_bandwidth_sat`` at the top level.

Page filter
-----------

The page filter (``tsp_page_filter``) holds eight entries, one per context and role, indexed by {context, role}.
An entry holds the page name as the slice knows it, the new color for the rename, and its release and retire flags.
Each context also has a vector of rename answers, a separate vector of fences, a drained flag and a released flag.
The filter is split into the entry logic (``tsp_page_filter``), the check at stage A with the hold write register and the I/O Retry slot (``tsp_filter_check``), the victim exclusion (``tsp_filter_exclude``), the drain and retire poll (``tsp_filter_drain``), the answer FIFO with its reservations (``tsp_filter_answers``), the migration-class candidate (``tsp_filter_issue``) and the Retry and SnpRename queue (``tsp_filter_dn``).

The filter is checked at stage A on the request-class candidate, whether it is a new request from ingress or a replay.
A RdShared, RdUnique, Upgrade, WriteBack or Evict for a page with an entry takes the issue slot without a pipeline pass.
It needs no set, credit or queue check, only room in the hold buffer or, for a Retry, in the Retry and SnpRename queue, which a pending SnpRename takes first.
It enters the hold buffer, or is answered with Retry when the buffer has no free entry, or no free line buffer for a WriteBack, or the entry is a retiring S entry or a releasing D entry.
A RenameAck takes the slot in the same way and sets its core's bit in the fence vector of the context named by its tag.
The rename answers come from SRSP through one register and set the answer vector.
A replay taken this way leaves the replay queue.
An I/O request for such a page is answered with the I/O status Retry.
Requests issued by a release (forwarded from S, or held in D) carry a released mark, which they keep through their replays, and pass the filter.

The hold buffer (``tsp_hold_buf``) has the resources listed below.

==================  =====  ==================================================================
Resource            Count  Use
==================  =====  ==================================================================
Entries             32     request, source core, transaction ID, partition, line in the page
Line buffers        8      data and poison of a held WriteBack
Lists               8      one per filter entry, in arrival order
Write register      1      a request granted as held, written into its list in the next cycle
Release register    1      D's next held request, taken from its list when it is empty or when
                           its request enters the offer register without waiting for a grant
==================  =====  ==================================================================

A request in the release register keeps its entry and line buffer until the offer register takes it with its data.
Only a WriteBack owns a line buffer. A held or forwarded request of another kind carries zero data and poison, because the buffer number left in its entry may name a buffer that a later WriteBack takes.

A request granted as held enters its list one cycle after the grant, from the write register in ``tsp_filter_check``, so the grant reaches only that register's enable.
The room check counts the write still in the register as made, so two holds in adjacent cycles cannot both take the last free entry or line buffer.
A list stays open while it has an entry, or while the write register, the release register or the migration class's offer register holds one of its requests.
A release ends only in a cycle in which its list is not open and no hold joins it, because S's entry still holds while it walks, and a retiring entry ends only while the write register holds none of its requests.
So D's release issues a request granted as held in the cycle it takes ``MIG_RELEASE`` or the cycle before, and S's walk forwards a request granted in its last cycle.
Assertions check that the write register only writes to an entry that still holds (``HoldJoinsOpenList_A``) and that a free or retiring entry has no open list (``ClosedListEmpty_A``).

The slice carries out the engine's operations as listed below.

====================  ======================================================================================
Operation             Slice behaviour
====================  ======================================================================================
``MIG_FILTER_SET``    sets the entry and answers ``done`` = 1 in the next cycle
``MIG_DRAIN_POLL``    compares the S page, in one cycle, with the ops in T1 to E, the MSHRs, the writeback
                      entries, the replay queue and the queued tag and data writes, and answers two cycles
                      later; after S's release it answers ``done`` = 1 once the retiring entry has gone
``MIG_LINE_TAKE``     one migration-class pass, with the set and credit rules of any op: T3 reads the
                      way's state and writes the way invalid at RRPV 3, E answers with the corrected data
``MIG_LINE_INSTALL``  one pass that takes a writeback credit at A: T3 chooses the victim as a miss does,
                      moves a dirty or shared victim to the writeback buffer and writes the moved state,
                      E writes the data and poison
``MIG_RENAME``        puts one SnpRename into egress and answers when all 16 rename answers are in
``MIG_RELEASE`` (S)   streams the held requests of the entry as ``MIG_FORWARD`` answers, then lets the entry
                      retire, or clears it if all 16 fences are already in
forward channel (D)   queues the request under D's page name for the migration class
``MIG_RELEASE`` (D)   issues the requests of the entry's list through the migration class, then clears it
====================  ======================================================================================

The migration class takes its op round robin from three sources: the head of the move queue, the forwarded requests and D's held requests.
The chosen op enters the offer register, which holds it until the slice arbiter takes it and then takes the next source's head in the same cycle, so an offer never changes while it waits.
A forwarded or held request is an ordinary core request from there on, and may miss, snoop and replay.

The interface leaves the following rules to the slice.

#. Line moves of one or several contexts are taken while the move queue (4 entries) has room and their context awaits no other answer.
   They issue from the queue in order, and every line move answers at E, so the answers of a context keep their order.
#. Every other operation is taken only when its context awaits no answer, line moves included.
   Forwards arrive on their own channel and are taken whenever the forward queue has room, because S and D can be one slice and S's ``MIG_RELEASE`` can wait for the engine to take its forwards.
#. Every operation that answers holds a place in the answer FIFO (6 entries) from acceptance, so a line move always finds room at E.
#. ``MIG_RELEASE`` to D is taken only when no forwarded request waits in the slice, so forwarded requests issue before D's own.
#. Requests that reach a releasing S entry join its list and leave with it, so new requests stay behind the held ones.
   Requests that reach a releasing D entry, or a retiring S entry, get Retry, so D's list only shrinks.
#. No operation clears an entry: D's entry goes at the end of its release and S's at the end of its retirement, each with an empty list, so ``MIG_FILTER_SET`` always finds the list of a free entry empty (``SetListEmpty_A``).
#. A queued write names only its set, so the drain counts a queued write to any set of the page's color.
#. A snoop belongs to an MSHR or a writeback entry that stays until the snoop completes, so the drain covers snoops through those entries.
#. An install answers ``done`` = 0 when its victim is busy or its row holds an uncorrectable way, and changes nothing but the rewrite that drops that way.

Victim exclusion uses two steps.
At issue, the entries whose page has lines in the op's set are marked, by comparing the page's color bits with the set's, and the marks follow the op through T1, TP and T2.
In T2, the tag array compares the tag of every valid way of the row entering its T3 register with the tag of each filter entry, and registers the matches beside the row.
In T3, a way is excluded from SRRIP when it matched a marked entry that is not retiring, which is two gates behind flops.
The entry tags for the compare are copied every cycle into flops that feed nothing else, which is exact because an entry stays valid from its mark to T3 and a page is only written into a free entry.
The row compared is the corrected row or the late-written row that enters the T3 register, so the exclusion is the same as a compare in T3 and no corrected way is excluded unless its corrected tag matches.
A retiring entry is never marked.
The filter match of the request-class candidate is taken by the arbiter a cycle ahead, beside the set hazard, from the filter's entries and change flags.

The slice keeps two groups of signals for the hot-page tracker: ``first_lookup_valid`` and ``first_lookup_op`` for the first lookup of a core RdShared, RdUnique or Upgrade, and ``filter_set_s_valid`` and ``filter_set_s_page`` for a ``MIG_FILTER_SET`` in the S role.

Budgets
=======

Each target is met by the mechanism named beside it.
The hit targets are defined on read hits that need no snoop.

====================================  ========================================================================
Target                                Mechanism
====================================  ========================================================================
0.9 lookups per cycle per slice       one issue per cycle, writes absorbed by twelve-entry tag queues, rare set conflicts
First data within 12 cycles           the ten stages above plus one egress cycle, at most one REQ message waiting ahead of a read
58 reads in flight per AXI port       four slices of 32 MSHRs, 32 writeback entries per slice, three-entry data queues
384 MHz in ASAP7                      macro pins driven from flops, SRAM read, SECDED and compare in separate stages
====================================  ========================================================================
