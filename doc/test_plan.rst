=======================
Transept-LLC Test Plan
=======================

.. sectnum::

Testbenches
===========

``make test`` runs every bench of ``dv/benches.mk`` on its own test list.
Every bench runs under the team simulator.
The top bench also runs under Verilator, whose runs give the line, branch and cover point figures, and a unit bench is built for Verilator only by ``make mutants`` or on request (``make test-NAME-vl``).
The benches are listed below.

============  ==============================  ============================================  ============================================
Bench         Testbench                       Units under test                              Test list
============  ==============================  ============================================  ============================================
secded        ``tb_secded``                   ``tsp_secded_enc``, ``tsp_secded_dec``        ``dv/unit/default.list``
common        ``tb_common``                   ``tsp_fifo``, ``tsp_rr_arb``,                 ``dv/unit/default.list``
                                              ``tsp_rst_sync``, ``tsp_ram_1p``,
                                              ``tsp_ram_2p``
arrays        ``tb_arrays``                   ``tsp_tag_array``, ``tsp_data_array``         ``dv/unit/default.list``
wbb_snoop     ``tb_wbb_snoop``                ``tsp_wbb``, ``tsp_snoop_eng``                ``dv/unit/miss_side/tb_wbb_snoop.list``
color_mon     ``tb_color_mon``                ``tsp_color_mon``                             ``dv/unit/miss_side/tb_color_mon.list``
egress        ``tb_egress``                   ``tsp_slice_egress``                          ``dv/unit/miss_side/tb_egress.list``
page_filter   ``tb_page_filter``              ``tsp_page_filter``                           ``dv/unit/page_filter/tb_page_filter.list``
fault_merge   ``tb_fault_merge``              ``tsp_fault_merge``                           ``dv/unit/miss_side/tb_fault_merge.list``
hot_tracker   ``tb_hot_tracker``              ``tsp_hot_tracker``                           ``dv/unit/tracker/tb_hot_tracker.list``
io_bridge     ``tb`` (``tb_io_bridge.sv``)    ``tsp_io_bridge``                             ``dv/unit/default.list``
ctrl          ``tb`` (``tb_ctrl.sv``)         ``tsp_ctrl``                                  ``dv/unit/default.list``
mem_master    ``tb_mem_master``               ``tsp_mem_master``                            ``dv/unit/default.list``
tt            ``tb_tt``                       ``tsp_tt``                                    ``dv/unit/default.list``
slice_smoke   ``tb_slice_smoke``              ``tsp_slice``                                 ``dv/unit/default.list``
slice         ``tb_slice``                    ``tsp_slice``                                 ``dv/slice_tb/tests.list``
slice_layout  ``tb_slice``                    ``tsp_slice`` with ``TSP_LAYOUT_SLICE``       ``dv/slice_tb/tests_layout.list``
top           ``tb_top``                      ``tsp_llc_top``                               ``dv/tests/tests.list``
top_smoke     ``tb_llc_top_smoke``            ``tsp_llc_top``                               ``dv/unit/default.list``
advisor       ``tb_advisor``                  ``tsp_advisor``                               ``dv/unit/advisor/tb_advisor.list``
mig_engine    ``tb_mig_engine``               ``tsp_mig_engine``                            ``dv/unit/mig_engine/tb_mig_engine.list``
============  ==============================  ============================================  ============================================

``dv/unit/default.list`` holds the single case ``default`` with seed 1.
A list row may carry a known-issue reason, and such a case does not fail ``make test``.

Top-Level Testbench
-------------------

The top-level testbench (``dv/tb/tb_top.sv``) drives ``tsp_llc_top`` from 16 L1 agents on the mesh ports, a memory model on the four AXI master ports, a DMA agent on the AXI slave port and an APB driver.
The scoreboard and the data checker compare the design's answers with the reference model, and each test ends with its count of passed and failed checks.
The mesh model fails a test when a DN message that waits for ready is withdrawn or changes.
The testbench runs under the team simulator and under Verilator, and every test of ``dv/tests/tests.list`` runs under both in ``make test``.

The cover points are cover properties in the checker module ``tsp_tb_cover`` (``dv/tb/tsp_tb_cover.sv``), which is bound into ``tb_top``.
It reads the design's ports and, where a point needs it, internal signals of the slices and the migration engine by hierarchical name.
A point whose event only the testbench can tell, such as the MESI state of an L1 copy, reads a count that the testbench keeps in ``tsp_tb_if``.
The scoreboard's covergroups are kept, but Verilator does not count covergroups declared in classes, so the points below are the ones that ``make coverage`` checks.
Each point of the scoreboard's covergroups that can be told from the ports or the engine has a cover property of its own, and the crosses of request kind, hit and snoop state are not repeated.

Top-Level Tests
===============

Normal Operation
----------------

The tests of normal operation and the figures they measure are listed below.

=================  ===========  ==================================================================================
Test               Seeds        Checks
=================  ===========  ==================================================================================
smoke              1, 2         Register reset values, refused APB accesses, and misses and hits in every slice
                                with its hit and miss counters checked against the model
rand_coherence     1, 2, 3      16 cores on shared lines with backpressure, every grant and snoop against the model
hit_rate           1, 2, 3, 4   At least 0.9 lookups per cycle in every slice and first data within 12 cycles
                                for every plain read hit from 16 cores on independently drawn sets, unloaded
                                plain hits within 12 cycles, snooping hits reported only
hit_rate_perm      1, 2, 3, 4   The same on sets taken from a fresh permutation of each slice's sets per pass
hit_rate_pairs     1            The permuted case on set orders read from a file, with one set twice within a
                                few reads
mem_stream         1            At least 58 reads in flight on average per memory port, clean and with dirty
                                victims, with the read data rate reported
isolation          1            A victim's hits and misses do not depend on aggressors on their own colors, and
                                the counters of a color shared with an aggressor match the model
rand_hot           1, 2         Many cores on few lines, long mesh delays and heavy backpressure
dn_stall           1, 2         Loads, stores and evictions of 16 cores on 20 pages of one slice with DN ready
                                held low for 8 to 60 cycles at a time, every response and snoop checked, and a
                                side message entering egress at the last slot above the reserve while DN waits
wb_victim_race     1            An owner's WriteBack of an M line and another core's miss that evicts the line,
                                the miss accepted from 32 cycles before the WriteBack to 16 after it, with DN held
                                and up to 20 hits waiting in the slice: a victim SnpInv that crosses the WriteBack
                                reaches the owner before its Ack, memory holds the stored data once the line has
                                left the cache, and another core reads it back
dma                1, 2         I/O reads and writes coherent with L1 copies, partial writes, same-ID order, refused bursts
rand_dma           1, 2         I/O reads and writes among core traffic on the same lines
dma_rd_wr_pages    1, 2         150 I/O bursts with a read and a write open together on two pages of two slices,
                                so that a read's line request waits for one slice while write beats go to the
                                other, which must happen at both slices, with every read beat checked and every
                                waiting line request held unchanged
regs_cmd           1            Command queue, completions, SNAPSHOT and interrupts
epoch              1            Automatic snapshots under traffic lose and double no count
snapshot_edge      1, 2         Counters read exactly and under traffic while every slice counts nearly every cycle
adv_page           1            ADVISE on counts and usage that core traffic produced
adv_empty          1            ADVISE with no candidate and with no tracker entry
trk_window         1, 2         Tracker windows read under traffic and at rest
trk_snap_cycle     1            A tracker snapshot in the cycle of a count increment
io_miss_usage      1, 2         One-word I/O write misses, then I/O and core reads of their lines, with the hit,
                                miss, usage and occupancy counters read after each step and in the snapshot copy
rrpv_io_merge      1, 2         15 lines fill a set, a 16th line W enters its last way, the 15 are hit and a 17th
                                line takes the SRRIP victim. W enters by a one-word I/O write miss (four sets in
                                three slices), a core read, a full I/O write, a one-word I/O write hit, or a
                                one-word write miss and its own I/O read. Each way's tag, dirty bit, directory
                                state and RRPV is compared with the model after every step, with the memory
                                traffic, the data and the hit, miss and occupancy counters
=================  ===========  ==================================================================================

In ``hit_rate`` core c sends its i-th read to slice (c + i) mod 16, so that every slice is offered one read in every cycle.
The set of each read is drawn uniformly and independently over the slice's 1,024 sets, as under uniform traffic, and a line that the reading core has open is drawn again, because a core sends no second read of a line it has open.
Two reads of one set therefore meet now and then within a few cycles.
``hit_rate_perm`` takes each slice's sets from a fresh random permutation on every pass over them instead, so no set comes twice within a pass, and a set that comes twice within a few reads across two permutations makes the younger read wait until the older has left T1.
The two simulators shuffle differently, so one seed gives each simulator its own set orders, and a seed can pass under one and fail under the other.
``hit_rate_pairs`` reads the orders that Verilator drew for seed 1 of the permuted case from ``dv/tests/cases/hit_rate_pairs.sets``, so that both simulators run one stimulus.
The log gives, for every slice, the lookup rate, the count of reads by cycles from REQ acceptance to first data, and the slowest read of the window with its core, set and cycle.
The plusargs below serve the tracing of a late read.

==================  ======================================================================
Plusarg             Effect
==================  ======================================================================
``+LATE_READS``     Logs every read of the window whose first data takes over 12 cycles
``+SETS_OUT=file``  Writes the set orders of the permuted case to the file
``+SETS_IN=file``   Reads the set orders of the permuted case from the file
==================  ======================================================================

In ``dn_stall`` a stall of 8 to 60 cycles on ``mesh_dn_ready_i`` starts with a chance of 0.04 in every cycle of a slice without one.
The 16 cores keep up to six requests open each on 8 lines of each of 20 pages in one color of slice 6, so that each of the 8 sets holds more lines than ways.

Each case of ``wb_victim_race`` starts from a fresh set of slice 6 whose 16 ways are filled so that the next miss evicts the owner's line.
The owner's WriteBack and the miss are held on the mesh and let go at chosen cycles, and the log gives, for each group of cases, the offsets at which a case failed.
``+RACE_TRACE`` logs the port messages of every case whose miss is accepted first.
By default the test runs 226 cases: the 28 without a stall, DN held over two of the five windows, and 6, 10 or 15 hits waiting with DN let go 0 or 8 cycles after the WriteBack's release.
``+RACE_FULL`` runs the whole sweep of 835 cases (five windows, 4 to 20 hits, DN let go 0, 8 or 16 cycles after), which takes about 500,000 cycles.
Its cases do not depend on the seed, so one seed is listed.

Errors, Resources and Reset
---------------------------

The tests of errors, full resources and reset are listed below.

=================  ===========  ==================================================================================
Test               Seeds        Checks
=================  ===========  ==================================================================================
part_viol          1            Error response, fault record and no allocation on a partition violation, and a
                                mask change with dirty data
ecc                1            Single and double errors placed in the tag and data arrays, poison carried
                                through an L1 store, writeback, memory and refill, kept by a partial I/O write
                                and cleared by a full one, and 20 correctable errors of one word of which 16 are
                                logged and all are counted
ecc_snoop          1, 2         A poisoned word in a line that a core made M reaches a reader through the
                                owner's snoop answer, and memory through the line's later writeback
ecc_victim_ue      1, 2         A line returned by memory with every word poisoned, made dirty by a store to one
                                word and written back, then evicted by misses of other pages: no record at the
                                fill and writeback, exactly one DATA_UE at the eviction naming that line with its
                                slice, core 0 and its partition, and the writeback carries the poison of the
                                other seven words to memory, in three slices
mem_err            1            Memory read and write error responses
mshr_full          1, 2         More misses to one slice than it has MSHRs, on few sets
busy_victim        1            A miss chooses a way whose line is being snooped for a hit
reset_mid          1, 2         Reset under traffic with a memory read held unanswered, every port agent emptied
                                with the block, and an access from the first cycle after reset
reset_cmd          1            Reset with commands queued, just after a SNAPSHOT, and an APB access in the
                                first cycle after reset
tag_ue_fill        1, 2         An uncorrectable tag error on a way with a fill in flight, with and without a
                                second reader waiting for the kept way, and on a way no MSHR owns beside a hit,
                                with the rebuilt entry, the hit, miss and occupancy counters checked after each
                                error
tag_ue_snoop       1, 2         An uncorrectable tag error on a way with a SnpShr or SnpInv in flight, and with a
                                third reader waiting for the kept way, with the rebuilt entry, the hit, miss and
                                occupancy counters checked after each error
reset_wr_open      1, 2         Reset under traffic with at least two memory writes on every AXI master port
                                waiting for their B, which the memory then drops. The lines of those writes and
                                every other line written before the reset are read from memory, and the same
                                lines are written again, read while their new writes wait for B and after them
=================  ===========  ==================================================================================

Page Moves
----------

The tests of page migration are listed below.

=======================  =====  ====================================================================================
Test                     Seeds  Checks
=======================  =====  ====================================================================================
mig_random               1, 7   Random moves under traffic from every core and DMA, with TT victim moves and
                                two-move swaps among them
mig_bandwidth            1      A move of 64 resident lines, 16 dirty, slice to slice, under demand from 12 cores:
                                RELEASE in D within 400 cycles of the push, a demand share of at least 0.80,
                                and no memory access for the page
mig_bandwidth_sat        1, 2   The same move and figures, with every core but the probe loading one line in each
                                of 240 sets of S and of D, so that both slices are offered a request in every cycle
mig_one_slice            1      The same between two colors of one slice (known issue)
mig_dma                  1, 2   I/O reads and writes in every phase of a move
mig_dma_write_moving     1, 2   Full-page I/O write bursts across the ``MIGRATE`` push, whose beats reach S after
                                its filter entry is set, and writes queued through the move, in three moves. Every
                                line is then read through a core and through the I/O port
io_burst_bad_mid         1, 2   A 64-beat I/O read of a moving page whose lookup after RELEASE meets an
                                uncorrectable translation-table entry: the beats returned before stand with their
                                data, the rest answer SLVERR with no access, a read behind it gets its own data
                                with OKAY, and TT_UE records are logged
mig_late_old_name        1      An old-name request that reaches S after RELEASE meets the retiring entry, gets
                                Retry and is sent again to D, and its core's RenameAck behind it keeps the move open
mig_tt_full_victim       1      A full TT set gives up a permitted page that is dirty in an L1, whose line is
                                written back under the victim move's name, and NO_VICTIM, BUSY_PAGE and BAD_ARG
                                on the way
mig_swap                 1, 2   Two pages that swap colors in two moves at once
mig_ecc                  1      A single-bit error in a line being moved is corrected
mig_reset                1      Reset in mid-move, and an access in the first cycle after it
mig_rename_order         1      Data to the owner still crossing the mesh at COMMIT, long hops, DN held
mig_replay_filter        1      A request for the page in S's replay queue across the move
mig_dma_same_id          1      Two same-ID I/O writes to one line across COMMIT with S's hold buffer full
mig_stale_tlb_victim     1      TLB refills around a victim move
mig_hold_full            1      16 cores on a moving page fill the hold buffer, and demand to other pages of S
mig_warm_dest            1      Installs in D that evict dirty, shared victims
mig_ttlookup_retry       1      A TtLookup of a page in COMMIT
mig_ttresp_after_rename  1      An old TtResp that arrives after the SnpRename
mig_hold_wbb             1      HOLD waits for S's writeback entry of a page line
mig_stale_evict          1      A stale Evict retried across the move
mig_mask_commit          1      A partition mask cleared during COMMIT stops neither a rename answer, a RenameAck
                                nor a WriteBack
mig_hold_answer          1      Requests that reach S in MOVE stay unanswered until D issues them in RELEASE
mig_held_early           1, 2   Requests of each kind held across the MIGRATE push, each grant checked exactly
mig_fence_order          1      All MSHRs of S busy, an old-name WriteBack and RdShared queued behind the blocked
                                head when the last RenameAck arrives
mig_release_load         1      16 cores loading the page at full rate through RELEASE, move within its bound
mig_release_hold_full    1      A move with a full hold buffer, RELEASE time reported and bounded
mig_mask_after_cpl       1      The old color cleared from the mask at the completion while an old-name request
                                is still queued to S, and BUSY_PAGE while the old slice's entry retires
mig_victim_marked        1, 2   A victim picked while its previous move retires: until its own RELEASE ends a
                                MIGRATE of it gets BUSY_PAGE, a TtLookup gets Retry, TT_LOOKUP reports it moving and
                                a second MIGRATE that needs an entry of the full set gets NO_VICTIM
mig_cpl_order            1, 2   A MIGRATE with two victim moves, the freed entry taken by another MIGRATE in
                                between, among TT_LOOKUP commands: one completion per TT_LOOKUP in command order, two
                                VICTIM_MOVED with a TT_LOOKUP between them, then the MIGRATE's own completion
mig_bad_arg_full         1      MIGRATE of a page without an entry to its own color, its TT set full with one
                                permitted entry: one BAD_ARG, no VICTIM_MOVED, no entry left for the page and the
                                permitted page keeps its color
mig_io_moving            1, 2   An I/O read and write to a page moved back and forth 20 times, each next MIGRATE
                                queued while the other three contexts are busy, each burst complete within two
                                moves of the page after its issue
mig_victim_edge          1, 2   A MIGRATE that needs the only permitted entry of a full TT set as its victim, pushed
                                in every cycle from 12 before to 8 after the one in which the completion of that
                                page's previous move raises ``irq_o``: the model's victim is moved home after that
                                completion and before the MIGRATE's own completion, and a MIGRATE of the picked
                                victim gets BUSY_PAGE
mig_busy_edge            1, 2   A MIGRATE of a page pushed in every cycle from 12 before to 8 after the one in which
                                the completion of its previous move raises ``irq_o``: BUSY_PAGE only ahead of that
                                completion, and otherwise a move that completes after it
mig_io_moving_8          1, 2   The test ``mig_io_moving`` with 8-beat bursts, whose data is checked and whose wait
                                in moves of the page is reported, because the specification gives no bound for it
mig_same_color           1, 2   MIGRATE of a page to its current color, for pages with and without an entry, with a
                                TT_LOOKUP pushed 0 to 4 cycles after it and a TtLookup of the page from a core in
                                every cycle around it: one completion, BAD_ARG with result 0, TT_LOOKUP with the
                                page's color and no moving mark, and a TtResp with the page's color for every
                                TtLookup, with no Retry
=======================  =====  ====================================================================================

``mig_one_slice`` is listed as a known issue in ``dv/tests/tests.list`` and does not fail ``make test``.
Its two figures are checked only while the unloaded demand on the slice stays at or below 0.85 requests per cycle, above which 128 passes and an 80% share cannot both fit in 400 cycles.
The reason in the list gives the figures of its run in ``make test``: a demand of 0.627 requests per cycle, so both figures were checked, and a share of 0.77 during the move against its target of 0.80, with RELEASE ended after 386 cycles.
The cause of the lost share has not been traced.

``make mig-2000`` runs ``mig_random`` with seed 7 and 2,000 moves (``+MIGRATIONS=2000``) on the Verilator build of the top bench, and ``make mig-2000-team`` runs the same under the team simulator.
Neither is part of ``make test``.

Slice Tests
===========

The slice bench (``dv/slice_tb/tb_slice.sv``) drives one ``tsp_slice`` from core, memory, translation-table and I/O models and checks every answer against one slice of the reference model.
A shadow of the tag array is compared with every tag row the slice reads.
A DN message that waits for ready must stay valid and unchanged until it is taken.
The bench ``slice_layout`` runs the same cases on the layout slice, except ``ecc_tag_busy`` and ``ecc_tag_occ``, with the same seeds.

Service, Errors and Reset
-------------------------

The cases of normal service, errors and reset are listed below.

====================  ==========  ===================================================================================
Case                  Seeds       Checks
====================  ==========  ===================================================================================
miss_hit              1, 2        In each bank a miss, an Evict, a hit with no owner or sharer (Data E, no snoop) and
                                  a hit with an owner (SnpShr, Data S)
service_table         1, 2        Every row of the service table: RdShared on a miss, an owner and sharers, RdUnique
                                  with three sharers, Upgrade from a sharer and from a core that is not one,
                                  WriteBack and Evict from the owner
stale_wb_evict        1, 2        A WriteBack crossing a SnpInv or SnpShr is answered from the writeback buffer and
                                  then acknowledged as stale, and an Evict crossing a snoop changes nothing
lost_upgrade          1, 2        An Upgrade whose S copy a RdUnique invalidated on the way is served as RdUnique
busy_victim           1, 2, 3     A way held busy by a snoop for a hit is chosen as the victim, the miss waits, and
                                  the lines that miss afterwards are those of the reference model
mshr_full             1, 2        Misses to 48 sets, more than the slice has MSHRs, then a second request to every
                                  line and a hit with a snoop, one memory read per line
dirty_victim          1, 2        In each bank a miss whose victim is dirty writes memory once, and a dirty victim
                                  owned in an L1 is back-invalidated and its L1 data reaches memory
wb_read_order         1, 2        A line evicted dirty and asked for again at once is not read before its write
                                  response
io_partial_write      1, 2        Partial I/O writes to a dirty hit, to a line held in M (SnpInv first) and to a
                                  miss, full writes and reads, and the partition check of I/O
wb_stream             1           A miss stream from 16 cores in which every miss replaces a dirty line
victim_latency        1, 2, 3     The same 80 requests to one set miss on exactly the reference model's lines at 4 to
                                  6 and at 250 to 400 cycles of memory latency
part_viol             1, 2        Error, fault record and no allocation on a partition violation, and WriteBack and
                                  Evict never checked
mem_error             1, 2        Memory read and write error responses, including a write error on a dirty victim
poison                1, 2        Poison from memory kept in the cache and in memory, and a partial I/O write that
                                  clears the poison of a covered word and keeps that of a partly covered one
ecc_tag               1, 2, 3     A single tag error corrected and served as a hit, a double error answered with
                                  Error and the way invalidated
ecc_tag_busy          1, 2, 3     An uncorrectable way reserved for its MSHR, found by a miss to the set and by the
                                  fill's own pass, and a snoop in flight on a line dirty only in the slice, with the
                                  rebuilt entry and its RRPV checked against the model
ecc_tag_occ           1, 2, 3     Occupancy lowered from a lost way's entry as read, for one way and for two ways of
                                  one row in one pass
victim_color          1, 2        A miss of one color that evicts a line of another color lowers the occupancy of the
                                  evicted line's color, checked against the model and the tag array. In the layout
                                  slice one set holds lines of up to four colors
ecc_data              1, 2, 3     A single data error corrected, and a double error poisoned and still poisoned when
                                  read again
fault_names_line      1, 2        A line filled with every word poisoned logs nothing at its fill, a read hit names
                                  it with the reader's core and partition, and the miss that evicts it dirty names it
                                  with core 0 and its own partition. A dirty victim with a corrected word logs
                                  ``DATA_CE`` the same way
usage_first_hit       1, 2        Usage of a one-word I/O write miss rises only at the read after it, an I/O write
                                  that snoops an M line counts once, and a hit that waits for a busy line counts in
                                  its epoch, whose snapshot copy holds it, so the first hit after a snapshot during
                                  the wait counts again
reset_traffic         1, 2, 3     Reset asserted away from the clock edge in mid traffic, and a request presented
                                  through initialization and accepted in its first cycle
tt_lookup             1           32 TtLookup requests passed to the translation table and answered with TtResp, with
                                  backpressure on the table and on DN
random                1 to 6      Random MESI traffic on a crowded set and three others with backpressure and SRSP
                                  delays, the directory checked against the model, every line read back and no Error
random_stress         1, 2, 3, 4  The same on two crowded sets, with deep queues, memory latency from 10 to 200
                                  cycles and heavier backpressure
random_rd_err         1, 2, 3     ``random_stress`` with a memory read error planned for the next miss of the line
                                  on 5 in 1,000 operations, and one fault record for every failed read
measure               1           First-data latency of unloaded read hits (at most 12 cycles), the rate of uniform
                                  read hits (at least 0.9 per cycle) with one memory read per line, and read hits
                                  that snoop an owner, reported only
hit_stream_random     1, 2        10,000 RdShared offered in every cycle on lines of random sets, each shared by two
                                  cores with no owner: every hit gives first data within 12 cycles of acceptance,
                                  and requests accepted and responses per cycle are at least 0.9 past the first
                                  and before the last 500, with the latency histogram in the log
====================  ==========  ===================================================================================

Replacement State
-----------------

The cases below each fill one set from the ports and, after every step, read the RRPV, the line and the dirty bit of its 16 ways through the backdoor.
They compare these with the test's own SRRIP model, which ages at a miss's first lookup, inserts at the pass that allocates and promotes a hit at its first lookup.
After each step other than the filling of the set, every tag row written to the set since the last readout must hold the RRPVs of that readout or of the new one.

====================  ==========  ===================================================================================
Case                  Seeds       Checks
====================  ==========  ===================================================================================
rrpv_busy_hit         1, 2        A hit on a way whose fill is held back is at RRPV 0 after its first lookup, before
                                  the fill returns, and neither the fill nor the hit's replays change an RRPV
rrpv_snoop_hit        1, 2        A RdShared hit that snoops the owner, with the answer held, is at 0 after its first
                                  lookup, and its replay changes nothing
rrpv_io_word          1, 2        A one-word I/O write miss to a full set ages it and inserts at 2 at its first
                                  lookup, and after the fill and the merge the line is still at 2 and dirty
rrpv_busy_victim      1, 2        A miss whose victim is a way with a fill held back ages the set at its first lookup,
                                  and its replay changes only the victim, to 2
rrpv_wb_wait          1, 2        A read of a line just evicted dirty, with its memory write held back, ages the set
                                  at its first lookup, and its replay after the write response inserts the line alone
rrpv_controls         1, 2        A plain miss and hit, a full-line I/O write miss inserted at 2 and dirty, and a
                                  WriteBack and two Evicts that change no RRPV
====================  ==========  ===================================================================================

Page Moves and the Issue Cycle
------------------------------

The cases of the migration class, the issue cycle and the tag row forward are listed below.

====================  ==========  ===================================================================================
Case                  Seeds       Checks
====================  ==========  ===================================================================================
mig_move              1, 2        A one-slice move with requests held in HOLD, an I/O request answered with Retry, 48
                                  of 64 lines moved without a memory read, a dirty victim of an install written back,
                                  one SnpRename with the new color, four forwards, and the moved lines hit under the
                                  new name
mig_hold_victim       1, 2        A miss of another page to a full set of the page's line 0 during HOLD evicts another
                                  way, and the TAKE that follows finds the page's line
mig_fault_line        1, 2        A move of a page in partition 5 whose dirty line 2 holds a poisoned word, into a D
                                  set full of poisoned dirty lines of partition 11. The take names line 2 with
                                  partition 5, the install's victim is named with partition 11, and both carry core 0
mig_hold_full         1, 2        Ten WriteBacks for eight line buffers and 40 reads for 32 entries during HOLD, with
                                  the surplus retried and every request served in D after the move
mig_replay_drain      1, 2        HOLD waits for a request of the page in the replay queue
mig_wbb_drain         1, 2        HOLD waits for the page's writeback entry
issue_hold_release    1, 2        A hold still in the write register when D takes MIG_RELEASE and at the last fence
                                  of a retiring entry is answered
issue_same_edge       1, 2        Filter entries set, made retiring and ended at one edge, with reads of their pages
                                  at that edge
issue_hold_last       1, 2        Two holds at the last free hold entry in adjacent cycles
issue_set_free        1, 2        A stale Evict and a read hit that write no tag row free their set, so a read of
                                  that set sent 0 to 12 cycles after each is answered
issue_pop_check       1, 2        Requests and completions of one set back to back, so that the head that replaces a
                                  popped one is checked against the popped operation's set
issue_hold_edge       1, 2        Holds granted in the last cycle of S's forward walk and in the cycle D takes
                                  MIG_RELEASE with an empty list, and a filtered head behind a pop
issue_retry_dn        1, 2        DN held for 200 cycles while reads of a retiring page are retried and a second
                                  context's SnpRename waits, after which the SnpRename leaves behind at most the
                                  Retries already queued and every read is answered
issue_credit_pop      1, 2        Read hits take every egress slot while DN is stopped and fills wait in the
                                  completion class, then DN opens at random, so credits return at edges where the
                                  other class issued. In every cycle the bench's count of core responses not yet on
                                  DN equals the arbiter's held count plus the credits given away and stays within the
                                  16 egress slots, no core response issues past the slots that the count at the edge
                                  before leaves, and a lone request head issues in the first cycle the count allows
issue_replay_pop      1, 2        Replays of four sets follow each other through the replay stage once their fills
                                  meet, checked against the reference model, then with an S entry set for the page of
                                  the waiting reads at offsets that reach a pop, so that the head that replaces a
                                  popped replay meets the change. No request of the page reaches T1 after the entry
                                  is answered as set, and every read is served after the move
issue_mig_pop         1, 2        Forwards of two reads per line queue in the migration class behind a full egress,
                                  so the second read of a line replaces the first at its pop and waits for its set,
                                  while a forward of another line issues at once. New-name reads then issue from D's
                                  list
order_margin          1, 2        A read hit and a younger RdUnique or Upgrade of its line that snoops the reader,
                                  accepted 0 to 5 cycles apart, with and without DN backpressure, and at least one
                                  snoop that enters egress in the cycle of the older response. In every slice case a
                                  snoop that leaves DN ahead of the response to an older request of its line for the
                                  same core fails the case, and the log gives the smallest margin at DN and at egress
                                  entry
dn_fill               1, 2        DN stopped for 100 cycles while read hits fill egress, offered in every cycle and
                                  in every third cycle, and in each run one side message: a TT answer presented at
                                  each cycle of the stop, or an ingress Error, the SnpInv of a RdUnique hit or the
                                  back-invalidation of a miss's victim from each place of the REQ stream. Every
                                  message leaves DN exactly once with the model's contents, each kind enters egress
                                  at the last slot above the reserve of 10 beside a response while DN is stopped in
                                  some run, and the log gives the cycle and the responses ahead of each side
                                  message at its entry
io_room               1, 2        300 rounds with the I/O response port held low, each with 0 to 4 I/O read hits,
                                  then 6 to 12 read misses in different sets whose fills return 40 cycles after their
                                  reads, and 1 to 4 reads of partition 7, whose mask is clear for every color of the
                                  slice, offered 30 to 70 cycles after the last miss, one cycle later in each round.
                                  Once the port opens every request has exactly one answer: OKAY with the line's data
                                  and one memory read for each miss, none for a hit, and the denied status (SLVERR)
                                  with a ``PART_VIOL`` record and no memory read for partition 7. Some round must
                                  offer a read of partition 7 before its last fill returns, with more answers than
                                  the FIFO holds, and the log gives the answers checked and the side answers that
                                  entered the FIFO with 6 or 7 answers ahead
io_room_retry         1, 2        The rounds of ``io_room`` with reads of a page whose S filter entry is set in place
                                  of the reads of partition 7, each answered with Retry and no memory read
fwd_pair              1, 2        Two read hits of one set at every gap: first data within 12 cycles, with the older
                                  row taken as written, from the queue and after its drain
fwd_drain_read        1, 2        A read in the cycle its set's row leaves the queue for the SRAM
fwd_two_rows          1, 2        A read that meets two queued rows of its set takes the newer
fwd_full              1, 2        A full tag queue stops issue to its bank until it drains, and a later read takes
                                  its row from behind the rows of the burst
fwd_slot_shift        1, 2        A forward from a queue slot followed by a drain that shifts the slot, with exactly
                                  one row forwarded
fwd_owner_snoop       1, 2        A RdShared right behind a RdUnique of the same line takes the new owner from the
                                  queued row and snoops it
fwd_ecc               1, 2, 3     Single and double errors in an SRAM row and in a queued row end alike, and an SRAM
                                  row in error under a newer queued row is never seen
fwd_ue_twice          1, 2        An uncorrectable way read twice in a row is logged and lowered once
====================  ==========  ===================================================================================

Unit Tests
==========

Each unit bench drives one unit, or a small group of units, at its ports and compares its outputs with a model or with expected values written from the specification.
The unit benches are listed below with their seeds.

==============  ===========  ======================================================================================
Bench           Seeds        Checks
==============  ===========  ======================================================================================
secded          1            The encoder and decoder of the data words and the tag ways against an independent
                             Hsiao code: every single error corrected and every double error detected, in a data
                             word and in a tag way
common          1            The FIFO and the round-robin arbiter against models, the reset synchronizer released
                             on the second edge and asserted without a clock, and every macro choice and flop shape
                             of the two RAM wrappers
arrays          1            Tag and data arrays against a model of the SRAM and its queues, at the product's queue
                             depths and with two-entry queues, with single and double errors and the directed
                             forward cases of the tag row
wbb_snoop       1, 2, 3      Writeback buffer and snoop engine: back-invalidation, snoop data ahead of late victim
                             data, victims with nothing to do, reallocation of a line whose old entry waits, write
                             errors, a full buffer and reset in traffic
color_mon       1, 2, 3      Counting rules of the color monitor against a model: the snapshot cycle, epoch-valid
                             flops, allocation and eviction in one event, lost ways of three partitions, saturation
                             and reset in traffic
egress          1, 2, 3      DN order and fields of responses, snoops, TT answers (with Retry and Error), ingress
                             Errors and the page filter's Retry and SnpRename, at least 0.9 responses per cycle,
                             backpressure and reset with messages queued, with the credit taken a cycle ahead for
                             8 stages from T1 to E, and DN stalls under an issue in every cycle with side writes
                             of each writer and of all four at each cycle of the fill, which must reach a side
                             write at the last slot above a reserve of 10 followed by an issue that takes the last
                             free slot
page_filter     see below    Holds, Retry answers, forwards, drains, victim exclusion and retirement of the page
                             filter against a model
fault_merge     1, 2, 3      Records of every source in source order, drops counted once the FIFO is full,
                             correctable records dropped once it is half full while other kinds are still taken,
                             and reset with records held
hot_tracker     see below    Tracker counts, replacement, halving at snapshots, frees and lookups against a model
io_bridge       1            Burst splitting, names and home slices, strobes, the current color and repeated
                             lookups of a moving page, unsupported bursts, TT errors, response order, same-ID
                             order, Retry resends, SLVERR, poison, rename notices, bursts cut by a failed lookup,
                             and a read held off by one slice while writes to others proceed, with every offer
                             checked to keep all its fields while it waits
ctrl            1            Register reset values and access types, unmapped addresses, partition masks, fault
                             records, counters and interrupt causes, the log's full and half-full rules, every
                             command and completion rule, the epoch timer and the monitor and tracker windows
mem_master      1            ID routing, addresses rebuilt from names, errors and poison under random backpressure,
                             and round-robin fairness of reads and writes when every slice always requests
tt              1            The reset sweep, lookups, victim choice and SET_MOVING answers against a model, with
                             SET_MOVING to the current color changing no row and leaving TT_LOOKUP, a TtLookup and
                             an I/O lookup without a moving mark, one lookup per cycle, single and double errors
                             in stored entries and random traffic from every port
slice_smoke     1            A directed sequence from a miss to a writeback through the slice, I/O reads and
                             writes, a memory error, a partition violation, a busy victim, ECC, hit latency and
                             rate, and usage, with every control output known after reset
top_smoke       1            The top's wiring: initialization, the table's clear sweep, a miss on every memory
                             port, a TtLookup through a slice and a TT_LOOKUP command, with every control output
                             known after reset
advisor         1, 2, 3      ADVISE against a model of the cost, which is first checked against hand-worked values:
                             directed masks and counts, ties, random counter sets with random handshake delays, and
                             a command right after a reset
mig_engine      see below    The migration engine against slice, table and I/O bridge models
==============  ===========  ======================================================================================

The ``slice_smoke`` sequence ends with 24 I/O read misses sent while the I/O response port is held, so the slice's response FIFO fills, and every answer is checked against the memory model once the port opens.

The cases of the page filter bench are listed below.

==============  ===========  ======================================================================================
Case            Seeds        Checks
==============  ===========  ======================================================================================
default         1, 2, 3, 4   A short move with free flow, one that fills the hold buffer, and random moves with
                             backpressure on every output
exclude         1, 2         A way of the row in T3, four cycles after its op is offered at issue, is excluded
                             from victim choice exactly when it holds a line of a page with an entry
drain_pipe      1, 2         The drain holds exactly when no operation of the page is in T1 to E, with the page
                             alone in each of the eight stages in turn
retire          1, 2, 3      A retiring S entry retries new and replayed requests and excludes no way, D's
                             releasing entry retries what reaches it, and the entry goes with the last fence
release_stall   1, 2         A held request waiting in the release register keeps its offer while WriteBacks of
                             another context take the line buffers
==============  ===========  ======================================================================================

The cases of the hot-page tracker bench are listed below.

==============  ===========  ======================================================================================
Case            Seeds        Checks
==============  ===========  ======================================================================================
directed        1            The lowest free entry, replacement of the least total, saturation at 255, halving with
                             an increment in the snapshot cycle, and frees by halving and by a move in the same
                             cycle as a request
random          1, 2, 3, 4   Random traffic with snapshots and frees against the model, then reset in traffic and a
                             request in the first cycle after it
default         5            Both of the above
==============  ===========  ======================================================================================

The cases of the migration engine bench are listed below.
In ``budget`` the slice models answer every operation after 10 cycles and ``MIG_RENAME`` after 40 to 50 cycles, later than the slices do.
The move then ends RELEASE in D 415 cycles after MIGRATE is accepted (``make test``, as the reason in the list gives it), over the 400-cycle bound, so ``budget`` is listed as a known issue, and the bound itself is measured by the top-level tests.

==============  ===========  ======================================================================================
Case            Seeds        Checks
==============  ===========  ======================================================================================
basic           1, 2         A move and the move back, which frees the table entry
concurrent      1, 2, 3      Six rounds of four moves at once with random lines resident and dirty
held_outputs    1, 2         Four moves with the table update and completion ports held until every context
                             waits at them, then every completion OK and every move ended
swap            1, 2         Two pages that swap colors at once
one_slice       1, 2         A move between two colors of one slice
victim          1, 2         A full set gives up its return-permitted entry with VICTIM_MOVED and its result words,
                             then NO_VICTIM
bad_arg_full    1, 2         A page without an entry moved to its own color in a full set completes BAD_ARG before
                             any victim is picked
bad_arg_color   1, 2         A page without an entry and one with an entry, each moved to its current color,
                             complete BAD_ARG after one SET_MOVING each that carries the destination, with no entry
                             created, marked or changed
errors          1            BAD_ARG, BUSY_PAGE for a page moving in the engine or in the table, and TT_ERROR
rate            1            Line moves at a rate of 20 per 256 cycles after the bucket is spent
rate_reset      1            Line moves at the reset rate and depth
stop            1            A rate of 0 or a depth of 0 stops line moves
budget          1            A page of 64 resident lines, 16 dirty, at the reset settings: RELEASE in D within 400
                             cycles of MIGRATE, and at most 20% of the S and D pipelines taken by the move (known
                             issue)
reset_mid       1, 2         Reset in mid-move, with every output idle after it
drain_gap       1, 2         Refused drain polls repeated no sooner than 8 and no later than 16 cycles after their
                             answer
busy_retire     1, 2         A MIGRATE of a page that still retires completes BUSY_PAGE, and one after the
                             completion moves the page
fwd_rate        1, 2         24 forwards reach D in 24 cycles
victim_retire   1, 2         A victim picked while its previous move retires waits before HOLD until that move has
                             completed
==============  ===========  ======================================================================================

Gate-Level and Assertion Runs
=============================

Gate-Level Runs
---------------

The gate-level runs are not part of ``make test``.
Each runs a bench on a netlist from unknown values, with cell models without their delays, and fails on any cycle after reset in which a valid, ready or handshake output is unknown.
Each has a twin that runs the same bench on the RTL from unknown values (``make gl-slice-rtl``, ``make gl-top-rtl`` and ``make gl-rtl-unit-<module>``).
The runs are listed below.

==========================  ====================  ==================================  =========================================
Target                      Testbench             Netlist                             Cases and seeds
==========================  ====================  ==================================  =========================================
``gl-slice``                ``tb_slice_smoke``    Layout slice, from synthesis        One run, seed 1
``gl-top``                  ``tb_llc_top_smoke``  Top, from synthesis                 One run, seed 1
``gl-unit-tsp_mig_engine``  ``tb_mig_engine``     ``tsp_mig_engine``, from synthesis  ``dv/unit/mig_engine/tb_mig_engine.list``
``gl-unit-tsp_tt``          ``tb_tt``             ``tsp_tt``, from synthesis          ``dv/unit/default.list``
==========================  ====================  ==================================  =========================================

The gate-level slice bench leaves out its backdoor error injection and its count of replay paths (``dv/gl/tb_slice_gl.f``).
The translation table bench plants no ECC errors at gate level, and it reads the order of service from the flops of its R stage, so its check of one access per cycle cannot fail there.
The engine bench does not count how long a victim move waits for a retiring move, and ``budget`` keeps its known issue.

Assertion Runs
--------------

``make formal`` runs, beside the proofs of ``doc/formal.rst``, a random testbench for each property wrapper that has one, with seeds 1 and 2, at the full package sizes and with resets in mid-traffic.
Each run reports one line per property and fails a property that fired or whose trigger never occurred.
The wrappers of ``tsp_page_filter`` and ``tsp_hot_tracker`` have no testbench.
The runs are listed below.

==================  ==============================  ===========
Unit                Testbench                       Seeds
==================  ==============================  ===========
tsp_fifo            ``tsp_fifo_props_tb``           1, 2
tsp_replay_q        ``tsp_replay_q_props_tb``       1, 2
tsp_rr_arb          ``tsp_rr_arb_props_tb``         1, 2
tsp_slice_arb       ``tsp_slice_arb_props_tb``      1, 2
tsp_slice_egress    ``tsp_slice_egress_props_tb``   1, 2
tsp_snoop_eng       ``tsp_snoop_eng_props_tb``      1, 2
tsp_wbb             ``tsp_wbb_props_tb``            1, 2
==================  ==============================  ===========

Cover Points
============

Mesh Messages
-------------

A point on a mesh channel is hit in a cycle in which a message of its kind is accepted on any slice's port.
The mesh points are listed below with the test written to reach each.

======================  ==============================================================  ====================
Point                   Event                                                           Test
======================  ==============================================================  ====================
cover_req_rd_shared     RdShared accepted on REQ                                        smoke
cover_req_rd_unique     RdUnique accepted on REQ                                        smoke
cover_req_upgrade       Upgrade accepted on REQ                                         rand_coherence
cover_req_writeback     WriteBack accepted on REQ                                       rand_coherence
cover_req_evict         Evict accepted on REQ                                           rand_coherence
cover_req_rename_ack    RenameAck accepted on REQ                                       mig_swap
cover_req_tt_lookup     TtLookup accepted on REQ                                        mig_ttlookup_retry
cover_dn_data           Data sent on DN                                                 smoke
cover_dn_ack            Ack sent on DN                                                  smoke
cover_dn_error          Error sent on DN                                                part_viol
cover_dn_retry          Retry sent on DN                                                mig_hold_full
cover_dn_tt_resp        TtResp sent on DN                                               mig_ttlookup_retry
cover_dn_snp_inv        SnpInv sent on DN                                               rand_coherence
cover_dn_snp_shr        SnpShr sent on DN                                               rand_coherence
cover_dn_snp_rename     SnpRename sent on DN                                            mig_swap
cover_data_grant_s      Data with grant S                                               rand_coherence
cover_data_grant_e      Data with grant E                                               smoke
cover_data_grant_m      Data with grant M                                               none (waived)
cover_snoop_one         Snoop with one target                                           rand_coherence
cover_snoop_few         Snoop with 2 to 4 targets                                       rand_coherence
cover_snoop_many        Snoop with 5 or more targets                                    rand_hot
cover_srsp_data         Snoop response with data                                        rand_coherence
cover_srsp_no_data      Snoop response without data                                     rand_coherence
cover_srsp_poison       Snoop response with poisoned data                               ecc_snoop
======================  ==============================================================  ====================

Errors, Resources and Reset
---------------------------

The points of errors, full resources, reset and snapshots are listed below.
A fault point is hit when a slice hands a fault record of its kind to the fault log.

===========================  ===========================================================  ====================
Point                        Event                                                        Test
===========================  ===========================================================  ====================
cover_part_viol_core         Partition violation of a core request                        part_viol
cover_part_viol_io           Partition violation of an I/O request                        part_viol
cover_tag_ce                 Corrected tag error                                          ecc
cover_data_ce                Corrected data error                                         ecc
cover_data_ue                Uncorrectable data error                                     ecc
cover_mem_rd_err             Memory read error response                                   mem_err
cover_dn_data_poison         Data on DN with a poisoned word                              ecc
cover_mshr_all_busy          Every MSHR of a slice in use                                 mshr_full
cover_victim_back_inv        Dirty data answering a back-invalidation of a dirty victim   busy_victim
cover_io_rd_wait             An I/O read line request waiting at its slice while another  dma_rd_wr_pages
                             slice takes an I/O write line request
cover_egress_edge            A side message entering egress at the last slot above the    dn_stall
                             reserve beside a response while DN is stopped
cover_reset_mid_traffic      Reset asserted in the cycle after a request was accepted     reset_mid
cover_reset_mid_move         Reset asserted while a move is open                          mig_reset
cover_mon_count_at_snapshot  Epoch snapshot in the cycle of a color monitor count         epoch
cover_trk_count_at_snapshot  Tracker snapshot in the cycle of a tracker count             trk_snap_cycle
===========================  ===========================================================  ====================

Page Moves
----------

The points of page migration are listed below.
A move is open from the engine's first phase for it until its completion.
For ``cover_victim_l1_data`` the testbench follows every line that a core holds in M when the SnpRename of a victim move leaves S.
The line's WriteBack under the new name is counted, and its data must be the line's newest version.
A request of that core for the line, or a snoop of the line to that core, ends the watch first.

=========================  ==============================================================  ====================
Point                      Event                                                           Test
=========================  ==============================================================  ====================
cover_move_two_slice       A move between two slices in its line move phase                mig_bandwidth
cover_move_one_slice       A move between two colors of one slice in its line move phase   mig_one_slice
cover_move_victim          A victim move, after a full TT set, in its line move phase      mig_tt_full_victim
cover_victim_l1_data       WriteBack under the new name of a line that a core held in M    mig_tt_full_victim
                           when the SnpRename of a victim move reached it
cover_move_swap            Two open moves whose source and destination colors are swapped  mig_swap
cover_old_name_late        A request on the page's old name accepted from COMMIT to the    mig_late_old_name
                           release of S
cover_held_forwarded       A held request forwarded from S to D                            mig_hold_full
cover_hold_full_retry      Retry of a request because the hold buffer is full              mig_hold_full
cover_tt_lookup_retry      A TT answer with retry                                          mig_ttlookup_retry
cover_dma_write_moving     An I/O write to a page from the filter set to the release of D  mig_dma_write_moving
cover_ce_on_moving_line    A corrected data error on a line of a page before COMMIT ends   mig_ecc
=========================  ==============================================================  ====================

Coverage Goals
==============

``make coverage`` merges the coverage files of the Verilator runs of the top bench in ``make test`` and checks the goals below.
A missing coverage file, a merge error or a line of the data that cannot be read fails the target.
A line or branch figure under its goal fails it as well, unless ``COVERAGE_KNOWN_ISSUE`` gives a reason, in which case the figure is reported as a known issue.
Nothing sets ``COVERAGE_KNOWN_ISSUE`` on this revision.

===============================  ============================================================
Figure                           Goal
===============================  ============================================================
Line coverage of the RTL         at least 90%
Branch coverage of the RTL       at least 90%
Cover points                     every point of ``dv/coverage/cover_points.tsv`` hit, or waived
===============================  ============================================================

The list of points in ``dv/coverage/cover_points.tsv`` and the labels of ``tsp_tb_cover`` must match, and a point in the data that is not listed fails as well.
A point that no test can reach is waived in ``dv/coverage/cover_waivers.tsv`` with its reason, and the waived points are given below.

==================  ==================================================================================
Point               Reason
==================  ==================================================================================
cover_data_grant_m  The slice never grants M with Data, because a core makes an E line M by writing it.
                    The point stands for the grant bin of the scoreboard's DN covergroup.
==================  ==================================================================================

A point counts as hit when any run of the top bench hits it, and the test named for it in ``dv/coverage/cover_points.tsv`` is the one written to reach it.
A point that no run reaches is not waived, and it fails ``make coverage`` until a test reaches it.
Such a point can be listed in ``dv/coverage/cover_known_issues.tsv`` with what is known of it, and it is then reported as a known issue that does not fail the target.
That list is empty on this revision.
