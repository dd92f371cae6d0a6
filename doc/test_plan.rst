=================================
Transept-LLC Top-Level Test Plan
=================================

.. sectnum::

Testbench
=========

The top-level testbench (``dv/tb/tb_top.sv``) drives ``tsp_llc_top`` from 16 L1 agents on the mesh ports, a memory model on the four AXI master ports, a DMA agent on the AXI slave port and an APB driver.
The scoreboard and the data checker compare the design's answers with the reference model, and each test ends with its count of passed and failed checks.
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
smoke              1, 2         Register reset values, and one miss and one hit in every slice
rand_coherence     1, 2, 3      16 cores on shared lines with backpressure, every grant and snoop against the model
hit_rate           1, 2, 3, 4   Lookups per cycle and first-data latency of plain read hits, 16 cores
hit_rate_pairs     1            The same, on set orders read from a file, with one set twice within a few reads
mem_stream         1            Reads in flight and data rate per memory port, clean and with dirty victims
isolation          1            A victim's hits and misses do not depend on aggressors on their own colors
rand_hot           1, 2         Many cores on few lines, long mesh delays and heavy backpressure
dma                1, 2         I/O reads and writes coherent with L1 copies, partial writes, same-ID order, refused bursts
rand_dma           1, 2         I/O reads and writes among core traffic on the same lines
regs_cmd           1            Command queue, completions, SNAPSHOT and interrupts
epoch              1            Automatic snapshots under traffic lose and double no count
snapshot_edge      1, 2         Counters read exactly and under traffic while every slice counts nearly every cycle
adv_page           1            ADVISE on counts and usage that core traffic produced
adv_empty          1            ADVISE with no candidate and with no tracker entry
trk_window         1, 2         Tracker windows read under traffic and at rest
trk_snap_cycle     1            A tracker snapshot in the cycle of a count increment
=================  ===========  ==================================================================================

Each slice of ``hit_rate`` takes its sets from a fresh random permutation on every pass over them, and a set that comes twice within a few reads across two permutations makes the younger read wait for the older's tag row write.
The two simulators shuffle differently, so one seed gives each simulator its own set orders, and a seed can pass under one and fail under the other.
``hit_rate_pairs`` reads the orders that Verilator drew for seed 1 from ``dv/tests/cases/hit_rate_pairs.sets``, so that both simulators run one stimulus.
The log gives, for every slice, the slowest first data of the window with its core, set and cycle, and the count of reads over 12 cycles.
The plusargs below serve the tracing of a late read.

==================  ======================================================================
Plusarg             Effect
==================  ======================================================================
``+LATE_READS``     Logs every read of the window whose first data takes over 12 cycles
``+SETS_OUT=file``  Writes the set orders of the uniform stream to the file
``+SETS_IN=file``   Reads the set orders of the uniform stream from the file
==================  ======================================================================

Errors, Resources and Reset
---------------------------

The tests of errors, full resources and reset are listed below.

=================  ===========  ==================================================================================
Test               Seeds        Checks
=================  ===========  ==================================================================================
part_viol          1            Error response, fault record and no allocation on a partition violation, and a
                                mask change with dirty data
ecc                1            Single and double errors placed in the tag and data arrays, and poison carried
                                through writeback, memory and refill
ecc_snoop          1, 2         A poisoned word in a line that a core made M reaches a reader through the
                                owner's snoop answer, and memory through the line's later writeback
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
=================  ===========  ==================================================================================

Page Moves
----------

The tests of page migration are listed below.

=======================  =====  ====================================================================================
Test                     Seeds  Checks
=======================  =====  ====================================================================================
mig_random               1 7    Random moves under traffic from every core and DMA
mig_bandwidth            1      Time of a move of 64 resident lines, 16 dirty, slice to slice, and demand during it
mig_bandwidth_sat        1, 2   The same move and figures, with every core but the probe loading one line in each
                                of 240 sets of S and of D, so that both slices are offered a request in every cycle
mig_one_slice            1      Time of a move between two colors of one slice
mig_dma                  1, 2   I/O reads and writes in every phase of a move
mig_dma_write_moving     1, 2   Full-page I/O write bursts across the ``MIGRATE`` push, whose beats reach S after
                                its filter entry is set, and writes queued through the move, in three moves. Every
                                line is then read through a core and through the I/O port
io_burst_bad_mid         1, 2   A 64-beat I/O read of a moving page whose lookup after RELEASE meets an
                                uncorrectable translation-table entry: the beats returned before stand with their
                                data, the rest answer SLVERR with no access, a read behind it gets its own data
                                with OKAY, and TT_UE records are logged
mig_late_old_name        1      An old-name request that reaches S after COMMIT began gets Retry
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
mig_mask_commit          1      A partition mask cleared during COMMIT stops neither a RenameAck nor a WriteBack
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
=======================  =====  ====================================================================================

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
A figure under its goal, a missing coverage file, a merge error or a line of the data that cannot be read fails the target.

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

A point that the test named for it does not reach is not waived, and it fails ``make coverage`` until a test reaches it.
