===================================
Transept-LLC Design Review Findings
===================================

.. sectnum::

Findings
========

The architecture was reviewed before design work by reviewers who had no part in it.
Each finding below is a failing case that was worked through the plan, with the fix that the specification now carries and the test or run that covers it.
A test that fails is listed with its reason among the known issues of the README.

=====  ===========================================================  ========  ===========================================================  ======================================================================================
Row    Failing case                                                 Severity  Fix                                                          Test or run
=====  ===========================================================  ========  ===========================================================  ======================================================================================
1      A Data(M) from S is still crossing the mesh at COMMIT; D     high      SnpRename leaves S on its own DN channel behind every        top ``mig_rename_order``
       snoops the core under the new name, gets no data and serves            earlier response, and D opens only at RELEASE, after S
       stale data                                                             holds every rename answer
2      A replay waiting for page P issues after HOLD has drained    high      The page filter is checked when a request or replay          top ``mig_replay_filter``, slice ``mig_replay_drain``
       and installs a second copy under the old name                          issues, not only at ingress
3      A hit that needs a snoop leaves its way unmarked, a miss     high      A way owned by an active MSHR carries a busy bit; requests   slice ``busy_victim``, top ``busy_victim``
       evicts it, and two snoops race for one dirty copy                      to it wait
4      A replay needing an MSHR blocks the fills that would free    high      Fills and snoop completions form their own class that needs  slice ``mshr_full``, top ``mshr_full``
       MSHRs                                                                  no new resource
5      Two same-ID DMA writes to one line straddle COMMIT and land  high      D issues the requests forwarded by S before its own held     top ``dma`` (same-ID order without a move) and ``mig_dma_same_id``
       out of order                                                           requests
6      A mask change makes a WriteBack or RenameAck fail the        high      Only RdShared, RdUnique, Upgrade and I/O requests are        top ``part_viol`` (mask cleared with a dirty L1 line) and ``mig_mask_commit``
       partition check                                                        checked
7      After a TT victim move a core refills its TLB from a stale   high      Names come only from TtLookup or SnpRename, a rename also    top ``mig_stale_tlb_victim`` and ``mig_tt_full_victim``
       source and creates a second copy                                       applies to a pending TLB refill, and every completed move
                                                                              is reported
8      An uncorrectable word is written back and refilled with      medium    Poison per 64-bit word through arrays, writeback buffer,     top ``ecc``, slice ``poison``
       fresh check bits, and the error disappears                             AXI user bits and memory; a partial merge keeps it
9      A full hold buffer blocks REQ for the whole move             high      32-entry hold buffer; when full the request gets Retry       top ``mig_hold_full``, slice ``mig_hold_full``
10     A destination install with a dirty victim, or a partial I/O  medium    Per-bank write queues for tags and data; a set stays busy    slice ``dirty_victim`` and ``io_partial_write``, top ``dma``
       write, needs a read and a write of one data row                        until both writes reach the SRAM
11     Writeback back-invalidation completions took pipeline        high      Writeback snoop completions go to the writeback buffer       unit ``wbb_snoop``, formal ``tsp_wbb``, top ``mig_warm_dest``
       slots                                                                  without a pipeline pass
12     Sixteen writeback entries limit a stream with dirty victims  medium    32 writeback entries per slice                               slice ``wb_stream``, top ``mem_stream``
13     A hit that must snoop cannot meet 12 cycles, and silent E    medium    E evictions send Evict; the hit targets are defined on       slice ``measure``, top ``hit_rate``
       evictions leave stale owners                                           hits that need no snoop, and snooping hits are reported
14     A move between two colors of one slice costs two pipeline    medium    None; slice-to-slice moves carry the figures and the         top ``mig_one_slice`` (a known issue: a demand share of 0.77 during the move, target
       slots per line                                                         one-slice case is a known limit                              0.80, with the slice below saturation), unit ``mig_engine`` (``one_slice``)
15     A stuck bit fills the fault log with correctable records     medium    Correctable records are dropped once the log is half full    top ``ecc``, unit ``ctrl``
                                                                              and still counted
16     A core obtains the new name by TtLookup before S's           high      A TtLookup of a page whose TT entry is marked moving is      unit ``tt`` (Retry while moving), top ``mig_ttlookup_retry``
       SnpRename reaches it, and D serves a load from its array               answered with Retry
       while the core still holds the line in M
17     A full TT returns a victim page to an original color that    high      A return-permitted bit per TT entry, set by software;        unit ``tt`` (victim choice, NO_VICTIM), top ``mig_tt_full_victim``
       its partition may not use                                              victims only among permitted entries, else NO_VICTIM
18     A busy way excluded from victim choice makes a tenant's      high      Victim choice ignores busy; the request and every later      slice ``victim_latency``, top ``isolation``
       hits and misses depend on memory latency                               request to the set wait until it can allocate
19     A retried request takes effect after a newer one, and a      high      Every Evict is acknowledged; no second request for a line    slice ``service_table`` (Evict acknowledged) and ``stale_wb_evict``, top
       retried Evict clears the owner of a live copy                          before the first has a final response                        ``mig_stale_evict`` (a stale Evict retried across a move leaves the new owner
                                                                                                                                           recorded), unit ``io_bridge`` (resend first)
20     A poisoned word passes through an L1 and returns with        medium    Eight poison bits travel with line data on REQ, SRSP and     top ``ecc`` (REQ and DN) and ``ecc_snoop`` (SRSP), slice ``poison``
       fresh check bits                                                       DN, and the L1 keeps them
=====  ===========================================================  ========  ===========================================================  ======================================================================================

Second round
============

The page move was reviewed again after COMMIT was changed to end on rename answers sent on SRSP, with RenameAck kept on REQ as a fence and S's filter entry kept as a retiring entry until every fence is in.
The rows below carry the numbers of the second round of the plan's review (rows 16 to 19), which restarts after that review's own first round of 15 rows; they are not rows 16 to 19 of the table above, which are this project's additions to the first round.
Each row is covered as listed: a top-level test, the unit benches of the page filter and the engine, and where one exists a proof of ``make formal`` or a Murphi model of ``make model``.

=====  ===========================================================  ========  ===========================================================  ======================================================================================
Row    Failing case                                                 Severity  Fix                                                          Test or run
=====  ===========================================================  ========  ===========================================================  ======================================================================================
16     A RenameAck counted at ingress ends S's retiring entry       high      S counts a RenameAck at the request-class filter check, in   top ``mig_fence_order`` (every MSHR of S busy, old-name WriteBack and RdShared queued
       while an older old-name WriteBack of the same core still               order behind every REQ message it received before, and       behind the blocked head with every RenameAck); unit ``page_filter`` ``retire`` (fences
       waits behind a blocked head. The WriteBack then misses in S            never at ingress; a fence takes no pipeline pass, and        before, between and after the rename answers, fence and answer counts checked apart);
       and is dropped while D records the core as owner, and an               fences and rename answers are counted apart                  formal ``tsp_page_filter`` ``fence_bmc``; Murphi message and pipeline models
       old-name RdShared in the same place installs a second copy
17     Requests that reach a releasing D entry join its list, so a  medium    D issues exactly the requests in its list when it takes      top ``mig_release_load`` (16 cores on the page at the full rate, completion within
       page in constant use keeps RELEASE open, and TtLookup and              MIG_RELEASE, S's forwarded requests first, and a later       1,000 cycles of the push); unit ``page_filter`` ``default`` and ``retire`` (requests
       I/O bursts to the page wait for as long as the traffic                 request that meets the releasing entry gets Retry            sent to a releasing D entry get Retry, D's list never grows while it releases)
       lasts
18     The move budget had no RELEASE term, and the engine took     medium    Forwards cross the engine at one per cycle through a         top ``mig_bandwidth`` (reset token settings, move to the end of RELEASE in D, demand
       about one forward per three cycles, so 32 held requests                three-entry forward buffer taken while it has room;          share) and ``mig_release_hold_full`` (full hold buffer in S, RELEASE within one cycle
       alone added about 96 cycles                                            RELEASE is a term of the budget, and the reset token         per forward and three per issue of D's list, plus 32, after the last rename answer);
                                                                              settings meet both use-case-4 figures                        unit ``mig_engine`` ``fwd_rate`` (24 forwards in 24 cycles) and ``budget`` (a known
                                                                                                                                           issue, because the bench's slice models answer later than the slices)
19     MIGRATE completed at the end of RELEASE while old-name       low       MIGRATE completes only when S's retiring entry has ended,    top ``mig_mask_after_cpl`` (mask cleared at the completion, an old-name store queued
       requests could still be on REQ to S, so software that then             and the context stays busy until then; a MIGRATE of a        to S until then, BUSY_PAGE while the page retires); unit ``mig_engine``
       removed the old color from the partition's mask made a                 page that still retires completes with BUSY_PAGE, and a      ``busy_retire`` and ``victim_retire`` (a victim picked while its previous move retires
       legal old-name store fail with Error and a fault record                victim move of such a page waits until it has completed      waits for it)
=====  ===========================================================  ========  ===========================================================  ======================================================================================

Third round
===========

The issue cycle was reviewed again when its checks moved one cycle ahead of the grant and held requests began to enter the hold buffer from a register, and the tag row forward was added.
Rows 20 to 22 carry the numbers of that round of the plan's review.

=====  ===========================================================  ========  ===========================================================  ======================================================================================
Row    Failing case                                                 Severity  Fix                                                          Test or run
=====  ===========================================================  ========  ===========================================================  ======================================================================================
20     A request granted as held waits in the hold write register   high      A list stays open while the write register, the release      slice ``issue_hold_release``, ``issue_hold_edge`` and ``issue_hold_last``, top ``mig_random``
       while D takes MIG_RELEASE from a list that lacks it, or                register or the offer register holds one of its requests,
       while the last fence ends S's entry, so it is never                    and a release or retirement ends only then and only in a
       answered and its entry leaks                                           cycle in which no hold joins it
21     The engine sets one entry while a fence ends another, and a  high      The issue cycle corrects the filter match for every entry    slice ``issue_same_edge`` and ``issue_hold_edge``, the arbiter's direct-check assertions
       check taken before the set lets a request of the new page              that was set, made releasing or retiring, or ended at the
       issue in S during HOLD                                                 last edge
22     An operation that queues no tag row keeps its set busy for   low       A set is busy while its operation is in T1, whether or not   slice ``issue_set_free`` (operations that write no tag row)
       good when busy lasts until its row enters the queue                    it writes, and a held or retried grant makes no set busy
=====  ===========================================================  ========  ===========================================================  ======================================================================================

A reviewer who had no part in the change worked cases through the changed issue cycle and the tag row forward from the requirements, the plan and the specification, and found the faults of rows 23 to 27.
Each was fixed in the specification and the RTL as listed.

=====  ===========================================================  ========  ===========================================================  ======================================================================================
Row    Failing case                                                 Severity  Fix                                                          Test or run
=====  ===========================================================  ========  ===========================================================  ======================================================================================
23     A request granted as held in the same cycle as a list        high      As row 20, extended to the grant cycle itself: a list stays  slice ``issue_hold_release`` and ``issue_hold_edge`` (a hold at S's walk end, at D's
       reader's last decision (S's forward walk ending on an empty            open while a hold granted in its last cycle is still on its  take with an empty list and before the last fence), the hold buffer's list assertions
       list, D taking MIG_RELEASE with an empty list, the last                way into the buffer, and a release or retirement ends only
       fence of a retiring entry) is written into a list that is              in a cycle in which no hold joins it. D's list holds every
       never walked again, so it is never answered and its entry              request held up to the cycle in which it takes MIG_RELEASE
       leaks
24     After a pop, the next candidate of a class uses the checks   medium    Every check is taken for the head and for the entry that     slice ``issue_pop_check`` and ``issue_hold_edge``, the arbiter's
       taken for the operation that left, so a request of a moving            replaces it, and the issue cycle corrects for the operation  ``IssuePassesDirectCheck_A`` and ``MatchIsDirect_A`` in every slice and top test
       page or of a busy set issues past the filter or the set                issued at the last edge. A simulation assertion compares
       rule                                                                   every issued operation with the checks taken from the
                                                                              current state
25     The specification freed a set at D1 or E while its writes    medium    A set is busy while an operation to it is in T1 and while a  slice ``fwd_pair``, ``fwd_drain_read``, ``fwd_two_rows``, ``fwd_slot_shift``,
       were still queued and described no forward, so a younger               data write to it is in flight or queued. A tag read takes    ``fwd_owner_snoop``, ``fwd_ue_twice`` and ``fwd_ecc``, the slice bench's tag shadow on
       read of the set could take a stale tag row (two owners of              the row written to its set during its T1 to T2, or the       every run, unit ``arrays``, Murphi pipeline model
       one line) or a stale data row                                          newest queued row of the set (Arrays). Data has no forward
26     A request that meets a retiring entry while DN is held back  medium    A Retry outcome needs room in the filter's Retry queue,      slice ``issue_retry_dn`` (DN ready low while agents resend to a retiring entry)
       gets a Retry that has no room in the Retry queue                       taken with the other checks, and a SnpRename leaves behind
                                                                              exactly the Retries granted before its rename was taken
27     The specification did not say that the agents on the ports   low       Every agent on the mesh, memory and DMA ports shares the     top ``reset_mid`` (a memory read held across the reset, every agent checked empty
       share the block's reset, so a read response from before a              block's reset, every transaction in flight at the reset is   after it)
       reset could fill a reused MSHR and a core could keep a                 dropped, and memory returns no response of a transfer
       moved page's name                                                      issued before it
=====  ===========================================================  ========  ===========================================================  ======================================================================================

Fourth round
============

The rules decided while building migration were reviewed from the requirements and ``doc/interface.rst`` alone by a reviewer who had not written them: the Retry of I/O requests to a moving page, the Retry at a releasing D entry, the victim-move outcomes of ``MIGRATE``, the uncorrectable tag rules of owned ways and the rename answer with its fence.
The rules held for a DMA burst across COMMIT (top ``mig_dma_write_moving`` and ``mig_dma_same_id``), the Retry at a releasing D entry (slice ``issue_hold_release``, unit ``page_filter``), ``BUSY_PAGE``, ``NO_VICTIM`` and second victim moves (top ``mig_tt_full_victim`` and ``mig_cpl_order``), a victim dirty in an L1 (top ``mig_tt_full_victim``), an uncorrectable tag error on a way that an MSHR owns (top ``tag_ue_fill`` and ``tag_ue_snoop``, slice ``ecc_tag_busy``) and a fence counted before its rename answer (unit ``page_filter`` ``retire``).
The faults found are listed below.

=====  ===========================================================  ========  ===========================================================  ======================================================================================
Row    Failing case                                                 Severity  Fix                                                          Test or run
=====  ===========================================================  ========  ===========================================================  ======================================================================================
28     A page picked as the victim of one MIGRATE while its own     medium    A victim's entry is moving from its pick until its own       top ``mig_victim_marked``
       previous move still retires was not yet moving by the                  RELEASE ends: MIGRATE of it completes with BUSY_PAGE,
       specification, so a second MIGRATE could pick it again and             TtLookup gets Retry, TT_LOOKUP reports it moving and no
       a TtLookup could be answered with its color                            other MIGRATE picks it. The engine already did so
29     An I/O burst to a page that software keeps moving is         medium    None in this revision. The wait has no bound in the          top ``mig_io_moving`` (a 4-beat I/O read and write to a page moved 20 times, each
       retried through several moves, and the specification gives             specification and is listed among the known issues           complete within two moves of the page after its issue, the test's own bound)
       no bound
30     A request checked in the cycle in which D takes MIG_RELEASE  high      The same fault as row 23 at the ports. D's list holds every  slice ``issue_hold_release`` and ``issue_hold_edge``, top ``mig_release_load``
       is neither in D's list nor retried                                     request held up to the cycle in which it takes MIG_RELEASE,
                                                                              and a request that reaches D's entry after it gets Retry
31     The rule of one completion per command in command order is   low       Every command other than MIGRATE gives one completion in     top ``mig_cpl_order``, unit ``ctrl``
       wrong for MIGRATE, whose victim moves complete with                    command order among those commands. A MIGRATE gives one
       VICTIM_MOVED and whose completions come between those of               VICTIM_MOVED per victim move and then its own completion,
       later commands                                                         all with its tag
32     A MIGRATE of a page without an entry to its own color, in a  low       The engine completes BAD_ARG as soon as the color that       top ``mig_bad_arg_full``, unit ``mig_engine`` ``bad_arg_full``
       full translation-table set, moved a permitted victim back              SET_MOVING answers equals the destination, before any
       before completing with BAD_ARG                                         victim is picked, and the table is left as it was
=====  ===========================================================  ========  ===========================================================  ======================================================================================

Fifth round
===========

Before the release the RTL was read against ``doc/architecture.rst`` and ``doc/interface.rst``, unit by unit, and the faults below were found and fixed.

=====  ===========================================================  ========  ===========================================================  ======================================================================================
Row    Failing case                                                 Severity  Fix                                                          Test or run
=====  ===========================================================  ========  ===========================================================  ======================================================================================
33     The victim exclusion marks had no stage for TP and reached   high      The marks follow the op through T1, TP and T2 and are read   slice ``mig_hold_victim``, unit ``page_filter`` ``exclude`` (the row in T3 four cycles
       T2, so in T3 a way was compared with the marks of the next             in T3 beside the row they belong to                          after issue)
       op. A miss in S during HOLD could evict a line of the page
       being moved
34     The drain poll compared the page with six stages, T1 to E    medium    The poll compares every stage from T1 to E, TAG_RD_LATENCY   unit ``page_filter`` ``drain_pipe`` (a poll with the page in exactly one stage, for
       as counted before the macro pin stages, so an op of the                + DATA_RD_LATENCY + 2 of them. No run showed a loss,         each of the eight stages)
       page in D2 or E was not seen                                           because the pipeline is in order and a TAKE reaches D1
                                                                              after those ops have left E
35     A slice's fault buffer took correctable records until it     medium    A correctable record stops at half of the slice's buffer,    unit ``fault_merge`` ``default`` (records dropped at half full and other kinds taken
       was full, so a stuck bit that raised one on nearly every               as it does at the log, so the other half is kept for the     past it, against the bench's model)
       access could crowd out a later uncorrectable record of that            other kinds
       slice, which was then only counted in FAULT_LOST
=====  ===========================================================  ========  ===========================================================  ======================================================================================

Sixth round
===========

The plan was reviewed again for the stride prefetcher and for moving the victim exclusion compare into T2, with the engine's operations registered at the slice boundary.
The prefetcher is later work, so its fixes below are the plan's and not yet the specification's.
This revision compares in T2, on the corrected row that enters the T3 register rather than on the tags as read, so a corrected way is excluded only when its corrected tag matches, exactly as the earlier compare in T3 did.
The engine's operations leave the engine from registers instead of passing a register at the slice boundary, so they reach the slices in the same cycle as before.
The rows carry the numbers P1 to P4 of that round, and the last column gives what covers each case in this revision.

=====  ===========================================================  ========  ===========================================================  ======================================================================================
Row    Failing case                                                 Severity  Fix                                                          Test or run
=====  ===========================================================  ========  ===========================================================  ======================================================================================
P1     A victim partition prefetches a stride stream while 15       high      Two stream entries per partition. The push is decided when   None. The prefetcher is not built in this revision, so there is no unit to test. The
       aggressors saturate the slice. Its prefetch waits in a                 the read is granted, and the prefetch is the request         plan's run, a top ``isolation`` run with the victim and the aggressors all prefetching
       shared queue, is pushed out of it, is dropped for want of              class's next candidate, ahead of replays and new requests.   and the victim's sequence identical access for access, is left for that work
       free MSHRs or loses its stream entry to an aggressor read,             It waits for credits, victims and WBB lines like any miss
       so a read that hit alone now misses and use case 2 fails               and is dropped only at a filter entry of its page. No
       with prefetching on                                                    prefetch decision depends on another partition
P2     An operation of page Q in T2 when S's entry for P is set     medium    An operation issued before the set may still pick a line of  None. This revision excludes with marks taken at issue, so an operation issued
       picks a line of P in T3 from a registered exclusion that               the page. The drain starts only after every such operation   up to the cycle in which S takes ``MIG_FILTER_SET`` may still evict a line of the
       predates the entry. A drain polled at once would end before            has passed the stage at which its victim enters the WBB, a   page, and that victim is in the WBB five cycles after the take. S's first drain poll
       that victim reaches the WBB, and D could later read memory             gap derived from the stage count and checked by an           follows D's ``MIG_FILTER_SET`` answer through the engine and compares eight cycles
       ahead of S's writeback                                                 assertion                                                    after the take at the earliest (counted from the RTL), but no bound derived from the
                                                                                                                                           stages or assertion ties the two. No test sets the entry with such an operation in T1
                                                                                                                                           to T3: slice ``mig_hold_victim`` misses after the set, unit ``page_filter``
                                                                                                                                           ``exclude`` sets its entries before its ops and ``drain_pipe`` has no victims. The
                                                                                                                                           plan's slice bench case is not written
P3     The queue head of the first prefetch plan changed without    medium    No queue. The prefetch waits in a one-entry register that    None. The prefetcher is not built in this revision, so there is no unit to test. The
       being issued (an invalidation on a filter set, a push into             an invalidation clears, and its checks are taken from        plan's slice bench case (a filter set of the waiting prefetch's page in the cycle of
       a full queue), and its checks from the cycle before                    registered state as for any candidate that enters an empty   its check) and the direct-check assertion on every prefetch issue are left for that
       belonged to the entry that left. A hazard missed that way              stage                                                        work
       erases a sharer bit with a full-row write
P4     A stuck bit in a way's RRPV or sharer field is corrected on  low       A corrected way is excluded only when the corrected bit      None. This revision excludes no corrected way: the tag array compares the filter
       every read. If every corrected way were excluded, that way             lies in its tag or valid field, and the pass writes the      entries with the corrected row in T2, SRRIP reads the corrected RRPV, and a pass that
       would never be a victim again                                          corrected row back                                           corrects a way writes its row back, so the case cannot arise. No test makes a
                                                                                                                                           corrected way a victim. Slice ``ecc_tag`` and ``fwd_ecc`` correct one bit of a way
                                                                                                                                           that then hits, and the bench flips a bit once instead of holding it stuck. The plan's
                                                                                                                                           case, a stuck RRPV bit on the only RRPV-3 way evicted by a miss, is not written
=====  ===========================================================  ========  ===========================================================  ======================================================================================
