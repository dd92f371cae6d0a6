===============
Protocol Models
===============

The mesh coherence protocol, the page move and the slice pipeline that carries
them are checked with two Murphi models before the protocol RTL is final. The
message model (``model/msg.m``) follows every message between two cores, the
I/O bridge, two slices and memory while one page moves between the slices. The
pipeline model (``model/pipe.m``) follows one slice cycle by cycle, with its
arbitration, set hazards, write queues and the tag row forward, MSHRs,
writeback buffer, replay queue and page filter. Both are checked with rumur.

1 Running the models
====================

``make model`` builds each model into ``$(BUILD)/model/``, runs it, and fails
when rumur or the C compiler is missing, when a model reports an error or a
deadlock, or when a run passes the limit of 300 s. The generated C is compiled
with ``-O2 -mcx16``, and each verifier runs one thread unless
``MODEL_THREADS`` is set. Deadlock detection is in stuttering mode, and a
finished run toggles a flag so that its end state is not taken for a
deadlock.

Neither model has a liveness property. Rumur proves liveness after the search
in passes over the whole state set, and on the shared machine a trial with a
241,000-state configuration of the pipeline model (verifier at ``-O0``)
proved about 250 states per second, so the pass would have taken about a
quarter of an hour. A stuck move while agents keep sending and retrying
requests is a livelock, which the deadlock check does not see (section 6).

The figures below were measured with rumur 2025.02.02 on the shared 8-core
machine, whose load average was between 7 and 19 during the run. The times
are the wall seconds that ``make model`` reports, and they vary with that
load.

=====  =========  ===========  ========  ===============
Model  States     Rules fired  Wall (s)  Result
=====  =========  ===========  ========  ===============
msg    4,749,184  21,270,869   126       no error found
pipe   3,277,246  10,245,104   134       no error found
=====  =========  ===========  ========  ===============

``make model-mutants`` runs the deliberate model bugs of section 6.

2 Message model
===============

2.1 Contents
------------

The model follows the rename of section 7 of the architecture. A core
answers ``SnpRename`` with a rename answer on SRSP once it has renamed, and
sends ``RenameAck`` on REQ to S behind its earlier requests as a fence. COMMIT
ends when S has every rename answer and the I/O bridge has acknowledged the
rename. At RELEASE, S's filter entry becomes a retiring entry, which answers
old-name requests with Retry until every fence has been counted, and D's
entry issues the requests in its list at that moment and answers later ones
with Retry.

The model holds the agents and structures listed below.

================  ============================================================
Part              Content
================  ============================================================
Cores             Core 0 at the mesh position of slice S, core 1 at that of D.
                  An L1 line in I, S, E or M with its name and data. One miss,
                  WriteBack or Evict entry per line, whose data is the
                  writeback buffer. A TLB entry for the page and a TtLookup
                  state.
I/O bridge        Full-line writes, one in flight per line. A write is formed
                  from the TT in the step that sends it, and carries a
                  sequence bit. Both sequence bits of a line restart at 0
                  when its write has its final response. The rename notice
                  is acknowledged to the engine, with no fence.
Slices S and D    Per line a directory entry (valid, dirty, data, sharer
                  vector, owner), one MSHR that collects snoop responses and
                  one writeback buffer entry for a capacity eviction with
                  back-invalidation. A filter entry that holds, retires (S)
                  or releases (D), a hold buffer of one request, and the
                  rename answers and fences received, counted apart.
Channels          One in-order FIFO per sender, receiver and channel (REQ,
                  SRSP, DN), four messages deep. Responses and snoops of one
                  slice share its DN channel to each agent.
Memory and TT     One value per line. The TT holds the page's current name and
                  its moving mark.
Engine            One move of the page from S to D through HOLD, MOVE, COMMIT
                  and RELEASE, which may start in any state. The moving mark
                  is cleared when D has issued its list, and the move
                  completes when the retiring entry has ended as well.
================  ============================================================

Data is kept as an age per copy, 0 for the last value stored and 1 for any
older value. A store, and an I/O write when it lands, make every other copy of
the line older. No protocol decision depends on data, so two ages find every
stale read that values 0 to 2 with a write counter would find, and also one
that is three writes old.

2.2 Checks
----------

Each property below is checked in every reachable state or at the step named.

=================================  ===========================================
Property                           Form
=================================  ===========================================
Single writer                      At most one L1 holds the line in E or M,
                                   and no other L1 holds it at all then.
Data value                         Every valid L1 copy holds the last value
                                   stored in coherence order.
Directory covers the L1s           A valid L1 copy has its sharer bit set (or
                                   a writeback entry still snooping it), and
                                   an E or M copy is the recorded owner.
One name per line                  S (old name) and D (new name) never hold
                                   the line, in the LLC or a writeback entry,
                                   at the same time.
Names                              No structure holds the new name before
                                   COMMIT. From RELEASE on, no core structure
                                   holds the old name, S holds nothing of the
                                   page, and no I/O request is on its way to
                                   S. Once the retiring entry has ended, no
                                   request under the old name is on its way
                                   to S.
Retiring entry                     An old-name request reaches S only in IDLE
                                   or while S has a filter entry. A counted
                                   fence has no request of its core ahead of
                                   it on REQ to S.
RELEASE bound                      D never holds or issues more requests
                                   than its list held when it took RELEASE.
Completion                         Once the move has completed, S has no
                                   filter entry and no message other than
                                   TtLookup is on REQ to S.
I/O rename answer                  No I/O request reaches S after the bridge
                                   has acknowledged the rename.
Answer phases                      S answers a request for the page only in
                                   IDLE and HOLD, D only in RELEASE and later.
I/O write order                    Two I/O writes to one line land in the
                                   order the bridge sent them, and every
                                   write has landed when its line goes idle.
Unexpected messages                Every handler asserts the state it expects
                                   (for example Data with no request, a second
                                   rename answer or fence, a fence outside
                                   COMMIT and the retiring entry, a snoop
                                   under a name the core does not hold, a
                                   filter entry that ends with requests in
                                   its list).
Deadlock                           No reachable state without progress.
=================================  ===========================================

2.3 Modelling decisions
-----------------------

The following points were open before the model was written. The model fixes
them as listed, and the specification must state them.

1. A snoop that finds the line in the writeback buffer is answered with the
   buffer's data, and the buffer keeps the data until the WriteBack is
   acknowledged. A later snoop of the line in that time is answered with the
   same data.
2. The owner answers SnpShr from M (data, to S), from E (no data, to S), with
   its WriteBack in flight (data from the buffer) or with its Evict in flight
   (no data). A SnpShr in any other state is a protocol error, because the
   owner is exact.
3. A SnpInv to a core that holds nothing, or only has a request in flight, is
   answered without data. This is a stale sharer bit.
4. An Ack answers an Upgrade only while the core still holds the line in S.
   A core whose S copy was invalidated while its Upgrade was in flight gets
   Data(E) and takes it as a fill.
5. A slice never receives RdShared, RdUnique or Upgrade from the line's
   recorded owner. The owner must first have its WriteBack or Evict
   acknowledged, which clears the owner.
6. A WriteBack or Evict for a line that is no longer in the LLC is
   acknowledged and dropped. The back-invalidation of the writeback buffer has
   already taken the data.
7. A slice serves one transaction per line at a time. A request for a line
   with an open MSHR or writeback entry waits.
8. TtLookup goes to the slice at the core's own position, so its TtResp can
   reach the core before or after the SnpRename sent by S. SnpRename marks a
   pending TtLookup, and its answer is then taken under the new name.
9. The I/O bridge neither looks up the TT nor sends a retried request again
   while the page is marked moving. It acknowledges the rename once none of
   the requests it sent has its response outstanding. An I/O request that
   meets a filter entry is answered with Retry and never held.
10. The filter entries in S and D and the TT's moving mark are set in one step
    at the start of HOLD. At RELEASE, S's entry becomes a retiring entry and
    D's a releasing entry in one step.
11. D's list at RELEASE is the requests it holds then, behind those forwarded
    by S. A request that reaches a releasing or retiring entry is answered
    with Retry. The moving mark is cleared when D has issued its list, which
    may be before or after the retiring entry ends.
12. A core sends its rename answer on SRSP and its fence on REQ in the same
    step. A fence is counted only at the head of its REQ channel, which stands
    for the filter check, and it may be counted before the rename answer of
    its core, during COMMIT.
13. No operation clears a filter entry. S's entry ends when it has counted
    every fence and D's when it has issued its list, and each end asserts
    that the entry holds no request, so no held request is ever answered
    with Retry.
14. A request for the page that reaches S under the old name after the
    retiring entry has ended, or D under the new name before COMMIT, is a
    protocol error. The model shows that neither occurs.

2.4 Left out
------------

The checked configuration leaves out the following. The sequence bits of the
I/O bridge restart at 0 on an idle line (section 2.1), which halves the states
and leaves out no interleaving, because no message carries the bit of a write
that has its final response.

* Liveness (section 1).
* I/O reads (constant ``IO_READS``). An earlier revision of the model with
  I/O reads explored 18.25 million states with no error, but its liveness
  pass had not finished when the run was stopped at 500 s. Reads have not
  been tried since the liveness property was taken out. With reads, an I/O
  read of an owned line sends SnpShr to the owner, which keeps an S copy while
  the LLC takes the dirty data.
* The time between S's part of RELEASE and D's ``MIG_RELEASE``. Both take
  one step (decision 10), so a request that reaches D in between, which D
  holds and issues after the forwarded requests, is not modelled. Every
  request that reaches D after that step meets the releasing entry.
* A page of two lines. Order between the lines of one page is not checked.
* TLB refills by core 0. Its TtLookup goes to S, whose DN channel also carries
  the SnpRename, so it adds no order that core 1's refills through D lack.
* New requests after the move has ended. Requests in flight at that point
  complete.
* A second move, TT victim moves, moves between two colors of one slice,
  partial I/O writes, partition checks, Error responses, ECC and poison.
* The slice's replay queue. A request for a busy line stays at the head of
  its REQ channel. This allows every order among senders that the set-ordered
  replay queue allows, and makes a later message of the same sender wait.
  While S has a filter entry, no request of the page waits at a head, so a
  fence can still be held back behind older requests only by the order of
  its channel. Finding F1 (section 4) comes from the replay queue, and the
  pipeline model covers it.
* Memory writes in flight. A writeback buffer entry writes memory in the
  step that takes its last snoop answer (section 6).
* The pipeline timing of the slices, and the engine's line move, which takes
  one step. Both slices hold the page during MOVE, so nothing can observe the
  line in between.

3 Pipeline model
================

3.1 Contents
------------

The slice issues at most one operation per cycle at stage A. An operation then
passes T1 (tag read), T2, T3 (decision), D1 (row write queued, data read), D2
and E (response, data write queued). The tag read at T1 takes the newest
queued row of its set, or the SRAM row when none is queued. A row of the set
that is queued while the read is in T1 or T2 replaces the row read (the
bypass), and T3 decides on the result. The stages of the macro pins, TP
after T1 and DP after D1, are left out (section 3.4). The model's contents are
listed below.

==================  ==========================================================
Part                Content
==================  ==========================================================
Arrays              Two sets of two ways, both in one tag bank and one data
                    bank. Each way holds a line, valid, dirty (dirty or
                    shared, so its eviction needs the writeback buffer), busy
                    and the owning MSHR. The tag array is the SRAM rows and
                    the rows in the write queue. Data values are not
                    modelled.
Write queues        Two entries per bank for tags and two for data. A tag
                    entry holds its set and the whole row, a data entry only
                    its set. A queue drains one entry in a cycle in which its
                    bank is not read, and a drained row is written to the
                    SRAM.
Check state         The row of the last tag write to each set, which only
                    the checks read.
Classes             Completion (fills and snoop completions), request
                    (replays ahead of the ingress FIFO) and migration (engine
                    operations and held requests at RELEASE), round robin.
Resources           2 MSHRs, 2 writeback buffer entries, a replay queue of 2,
                    a hold buffer of 1 with its write register, an ingress
                    FIFO that takes one request and the fence behind it.
Lines               Set 0 holds A0 (dirty) and the page line P under its old
                    name, B0 misses. Set 1 holds A1 (dirty) and B1, and takes
                    P under its new name. The page moves between two colors
                    of this slice, so the slice is both source and
                    destination.
Mesh                Three requests of one core, each RdShared, RdUnique
                    (whose hit must snoop the L1s) or WriteBack, to P, A0
                    or B0. A request answered with Retry is sent again,
                    under the new name once the core has renamed.
Environment         Memory fills, snoop completions and writeback buffer
                    retirement happen in any cycle after they are due.
Engine              HOLD in any cycle, MOVE once the page is drained, a
                    move-out of P from set 0 and an install in set 1, COMMIT,
                    then in one step the core's rename, its fence into the
                    ingress FIFO and RELEASE. The held requests then issue,
                    and the old-name entry retires until the fence is
                    counted.
==================  ==========================================================

3.2 Checks
----------

Each property below is checked in every reachable state or at the step named.

==================================  ==========================================
Property                            Form
==================================  ==========================================
No issue to a busy set              Two operations of one set in flight are
                                    at least two stages apart, and the older
                                    one writes no data. No data read at D1 of
                                    a row with a queued write.
Tag row                             The row that T3 decides on equals the row
                                    of the last tag write to its set.
Queues                              No write enters a full queue, and no bank
                                    is read while its queue is full.
Credits                             An MSHR, writeback entry or replay slot
                                    is free whenever T3 needs one.
One copy                            No line twice in a set. P never valid
                                    under both names, in the arrays or held by
                                    the engine.
No copy after the filter            P is allocated under its old name only in
                                    IDLE and HOLD, and under its new name only
                                    from RELEASE on. An old-name request
                                    passes the filter only in IDLE.
Fence order                         Once the fence is counted, no old-name
                                    request is at ingress or in the pipeline.
RELEASE bound                       The held requests never outnumber those
                                    left of the list taken at RELEASE.
Held grant                          A request granted as held is in the
                                    write register, outside the list, only
                                    while the filter entries hold.
Completion                          Once the move has completed, the old-name
                                    entry has ended, no fence is at ingress
                                    and no old-name request is at ingress,
                                    in the pipeline or held.
Busy ways                           Every busy way belongs to an active MSHR.
Deadlock                            No reachable state without progress.
==================================  ==========================================

3.3 Modelling decisions
-----------------------

The model fixes the following points, which the specification must state.

1. A row write is decided at T3 and queued at D1, and a data write is queued
   at E. An entry can drain from the cycle after it was queued. A tag read
   takes the newest queued row of its set, and a row of the set queued while
   the read is in T1 or T2 replaces it. Data reads have no forward.
2. At A, a set is busy while an operation to it is in T1, while an operation
   to it in T2 to D2 will write data, and while a data write to it is queued.
   A younger operation of a set can therefore issue two cycles after the
   older one, and a queued row write does not make its set busy. The tag
   credit follows the bank's queue to the D1 of the new operation, with the
   read of the new operation and the row writes of the operations in T1 to
   T3, and assumes no later read. The data credit counts operations in T1 to
   D2 that will write data.
3. A request operation issues only when a free MSHR, a free writeback buffer
   entry and a free replay slot exist for it and for every request operation
   in T1 and T2. An install claims a writeback buffer entry in the same way.
   A completion operation needs only the set and the write credits.
4. A replay keeps its replay-queue entry while it is in the pipeline. An entry
   is woken by the retirement it waits for and may issue once it is the
   oldest entry of its set. The request class head is the oldest woken entry,
   else the ingress head, and a newer request never passes a head that cannot
   issue.
5. The filter check at A takes the issue slot and grants a request for the
   page as held, or answers it with Retry when the hold buffer is full,
   without a pipeline pass and regardless of hazards and credits. A held
   request is placed in a write register and enters the hold buffer in the
   next cycle. The room check counts the request in the register as written.
6. From RELEASE on the filter takes only requests from ingress. A replay of a
   released request passes, because holding it again would undo its release.
   An ingress request of the page meets the retiring entry (old name) or the
   releasing entry (new name) and is answered with Retry.
7. An install whose victim is busy returns to the engine, which issues it
   again.
8. HOLD ends only when no pipeline operation, MSHR, writeback buffer entry or
   replay-queue entry of the page remains (finding F1).
9. A snooping hit marks its way busy, and its completion writes the snoop
   data and marks the line dirty.
10. The fence is counted when it heads the request class, that is at the
    ingress head with no woken replay ahead. It takes the issue slot and no
    pipeline pass, regardless of hazards and credits.
11. No operation clears a filter entry. The releasing entry ends when it
    has issued its list, and asserts then that the hold buffer is empty.
12. An answered request keeps no kind or line in the model state.
13. RELEASE, which forwards S's list and takes D's, waits while a held
    request is in the write register. The other readers of the list, the
    releasing entry's issue and the fence that ends the retiring entry, never
    act in that cycle, because no request is held from RELEASE on. The held
    grant check shows this.

3.4 Left out
------------

The checked configuration leaves out the following.

* SRRIP state. The victim is the first way not excluded by the filter, which
  is SRRIP's choice when every way is at RRPV 3. Because P sits in way 1 and
  misses evict way 0, victim exclusion is never exercised.
* Requests to B1 (constant ``B1_REQUESTS``). With them and without
  WriteBack requests the model had about 2.9 million states. P under its new
  name is still requested in set 1. Without them no request ever needs a
  third MSHR, because two MSHRs in set 0 keep both of its ways busy and set 1
  is requested only after the move. The MSHR credit is therefore not
  exercised by ``make model``. Without B1 requests ``pipe_no_mshr_credit``
  survived a full search of 2,358,857 states, so its edit turns them on in
  its copy (section 6).
* I/O requests. Their Retry at a filter entry is checked by the message
  model.
* Liveness (section 1).
* Requests under the new name during COMMIT. The core's rename, its fence
  and RELEASE are one step, so a new-name request first meets the releasing
  entry. The message model covers the hold of such requests in D.
* More than one core. Every request comes from one core, and its fence
  follows all of them. The message model has two cores with a fence each.
* TT lookups, partition checks, ECC, egress backpressure, and the internals
  of the snoop engine and the writeback buffer, which appear as single
  events.
* Data queue pressure. Without the data credit the model explores exactly
  the states of ``make model`` with no error, so that credit never refuses
  an operation here. The tag credit is needed, because without it a tag read
  meets a full queue (mutant ``pipe_no_tag_credit``). The tag row forward is
  exercised, because a read of the other set can hold back the drain, so
  that a read meets a queued row of its own set (mutant
  ``pipe_read_misses_queue``), and so is the bypass (mutant
  ``pipe_no_bypass``).
* The stages of the macro pins (TP and DP), which the design has after T1
  and D1. The model's T2 follows T1 at once, so a younger operation issued
  two cycles after an older one of its set is in T2 when the older row write
  is queued at D1, as in the design, where TP delays both by one cycle. A
  unit of the design that follows the operations in flight, such as the
  drain or the victim exclusion of the page filter, must count these stages,
  and the model cannot show one that does not.
* The precompute of the issue checks. The design computes every check that
  gates a candidate (filter match, set hazard, credits, hold buffer room) in
  the cycle before from registered state and corrects it at issue for the
  changes made at the last clock edge. The model computes each check from the
  state at the start of the cycle, which gives the same answer. It keeps only
  the part that changes the protocol, the held request's cycle in the write
  register (decisions 5 and 13).

4 Findings
==========

The models found one fault in the HOLD rule and three points that the
specification and the tests must take into account.

**F1 A replay of a page line outlives the move.** The original rule ends HOLD
when no pipeline operation, queued write, MSHR, writeback buffer entry or snoop
of the page remains in S. A request for the page that is already in S's replay
queue, waiting for an MSHR or a writeback entry of another line or behind an
older request of its set, is none of these. The move can then pass COMMIT and
RELEASE before the request wakes. It then issues with the filter gone, misses
and allocates the line under the old name while the cores and D use the new
one. The filter check at issue does not help, because by then the filter is
gone, or S has already forwarded its held requests and a request held now is
never forwarded. The pipeline model found this with the original rule (mutant
``pipe_drain_without_replay`` reproduces it). The fix, which the model checks,
adds replay-queue entries of the page to the HOLD drain. An entry that wakes
during HOLD issues into the filter and is held, so the drain always ends.

**F2 The filter check at replay issue is redundant once F1 is fixed.** With
the drain of F1, no replay of the page is left after HOLD, and the model still
passes when replays skip the filter. Both rules are kept.

**F3 The RELEASE order is not observable at these sizes.** The model still
passes when D issues its own held requests before those forwarded by S. Decision
2 keeps the bridge to one write per line in flight, and decision 3 keeps it
from forming a new-name request before RELEASE ends, so two writes to one line
are never held in S and D at once. When the bridge may send a second write to
a line before the first has its final response, the order check fails (see
section 6 and T12), which is why decision 2 is needed. The forwarding order is
kept for different lines of one page, which these models do not cover.

**F4 The data write queue cannot fill in a small model.** See section 3.4.
Data queue overflow and a data read of a full queue must be covered at full
size by the testbench and by assertions in the arrays. The tag queue of two
does fill once a younger operation of a set can issue two cycles after the
older one, and the tag credit keeps every read and write off a full queue.

**F5 The rename answer, fence and retiring entry rules.** With the rules of
section 2.3 (decisions 9 to 14) and 3.3 (decisions 6, 10 and 11), without a
filter clear, the pipeline model and the message model pass ``make model``.
Neither model found a case against these rules. Both runs check safety and
deadlock only, so a livelock against these rules would not have been found
(section 1).

5 Directed tests from counterexamples
=====================================

Each counterexample becomes a directed test below. F1 came from the original
HOLD rule, the others from the deliberate model bugs of section 6, and each
test shows that the rule which the bug removed holds in the design.

**T1 Page request in the replay queue across a move (F1).** Stimulus: in S, a
request to line X of set s misses and its memory read is held back by the
memory model. A request to another line Y of set s follows it into the replay
queue, and then a RdShared to line P0 of page P, also in set s, waits behind Y
(set order). MIGRATE P. Keep X's memory read back until the move would
otherwise have reached RELEASE, then return it. Expected: HOLD does not end
while the P0 request is in S's replay queue. The request is held, forwarded
and answered by D. S never allocates P0 under the old name, and a later read
of P0 by another core returns the last value written.

**T2 RELEASE waits for every rename answer.** Stimulus: cores hold copies of
page P. Back-pressure S's DN channel to one core during COMMIT so that its
SnpRename is late. Expected: D answers no request for P and the move does not
reach RELEASE until that core's rename answer has reached S on SRSP. S serves
no request under the old name afterwards.

**T3 TtLookup while the page moves.** Stimulus: a core at the destination
slice's position holds a line of P in E under the old name. Back-pressure S's
DN channel to it so that its SnpRename is late. It drops its TLB entry and
sends TtLookup during COMMIT. Expected: the lookup is answered with Retry until
RELEASE has ended, and the core never stores through a TLB entry that names the
page differently from its L1 line.

**T4 TtResp after SnpRename.** Stimulus: the same core sends TtLookup just
before MIGRATE starts. Back-pressure the destination slice's DN channel to it
so that the TtResp (old name) arrives after the SnpRename from S. Expected: the
core's TLB holds the new name, and every later request of the core uses the
new name.

**T5 HOLD drains S's writeback buffer.** Stimulus: a line of P is in E in a
core and is evicted from S, so that a writeback buffer entry back-invalidates
the core. Delay that core's SRSP. MIGRATE P and have the core read the line
again. Expected: HOLD does not end until the writeback entry has retired, and
the core's read is answered by D with the last value written.

**T6 Stale Evict held across a move.** Stimulus: core 1 holds a line of P in E
and evicts it while S's capacity eviction back-invalidates it. Core 0 reads the
line. MIGRATE P with a full hold buffer, so that core 1's Evict gets Retry and
is sent again to D under the new name, while core 0's RdShared is held in S.
Expected: at RELEASE, core 0 gets the line in E and stays the recorded owner
after D acknowledges core 1's stale Evict.

**T7 Lost Upgrade.** Stimulus: core 0 and core 1 hold a line in S and both
send Upgrade. Expected: the first is acknowledged after the other copy is
invalidated. The second, from a core that is no longer a sharer, is served as
RdUnique with Data(E) after a SnpInv of the first core, and carries the first
core's stores.

**T8 Snoop hits the writeback buffer.** Stimulus: core 1 holds a line in E,
stores to it and evicts it. Core 0 sends RdShared while core 1's WriteBack is
in flight. Expected: the SnpShr is answered with the writeback buffer's data,
core 0 reads core 1's store, and the late WriteBack is acknowledged and
dropped.

**T9 Fills progress while a replay waits for an MSHR.** Stimulus: occupy every
MSHR of a slice with misses and snooping hits whose memory reads and snoop
responses are held back. A request for a line whose dirty eviction is in the
writeback buffer waits in the replay queue, and that entry retires while the
MSHRs are still full. Then return the memory data and snoop responses.
Expected: the fills and snoop completions issue, MSHRs free, and the replay
then issues and is answered, with no cycle watchdog.

**T10 MSHR credit at issue.** Stimulus: with one MSHR left, send back to back
two RdUnique hits that must snoop, to lines of different sets. Expected: the
second does not issue before the first has taken its MSHR and one is free
again. No MSHR is allocated twice, and both are answered.

**T11 Set hazard and bypass.** Stimulus: send two requests to one set in
consecutive cycles, the first a miss. Expected: the second issues two cycles
after the first. The first's row reaches it through the bypass while it is in
T2, so it finds the way busy and waits in the replay queue.

**T12 Two I/O writes to one line across a move.** Stimulus: the I/O bridge
receives two writes with one AXI ID to one line of page P, and MIGRATE P
starts with S's hold buffer full. Expected: the bridge sends the second write
only after the first has its final response (an Ack, not a Retry), and the
line ends with the second write's data. The counterexample with two writes in
flight had both answered with Retry in HOLD and the second sent again first.

**T13 Fence behind a blocked head.** Stimulus: occupy every MSHR of S, so
that the head of S's request class cannot issue, and queue behind it an
old-name WriteBack and RdShared of page P from one core, then that core's
RenameAck. Expected: the fence is counted only after both requests have met
the filter and been held or answered with Retry. S never answers either one
after its retiring entry has ended, and the WriteBack's data reaches D.

**T14 Retiring entry waits for every fence.** Stimulus: delay one core's
RenameAck on REQ behind its own old-name requests, while its rename answer on
SRSP arrives at once. Expected: RELEASE proceeds, S answers the old-name
requests with Retry and changes nothing, and ``MIGRATE`` completes only after
the fence has been counted.

**T15 Late request at a releasing D entry.** Stimulus: keep cores loading
page P through RELEASE. Expected: D issues exactly the requests in its list
when it takes ``MIG_RELEASE``, answers later ones with Retry, and RELEASE
ends within its bound.

**T16 I/O request in flight at COMMIT.** Stimulus: an I/O write to page P is
on its way to S when COMMIT starts. Expected: S answers it with Retry, the
bridge acknowledges the rename only after that response, and the write is
sent again to D once the page has stopped moving.

**T17 Tag row forward.** Stimulus: a RdUnique hit that must snoop the L1s,
to set s, whose snoop answers return at once, with requests to another set of
the same tag bank around it. Expected: the snoop completion's tag read takes
the RdUnique's row from the write queue, whose drain the other reads held
back, and finds the way busy and owned by the RdUnique's MSHR.

**T18 Held request at RELEASE.** Stimulus: a request for page P meets S's
filter entry in the last cycle of COMMIT, with room in the hold buffer, so
that it is granted as held just before RELEASE. Expected: S forwards it with
its list and D issues it during its RELEASE. The request is never left out of
both lists, and D issues no more than its list.

6 Deliberate model bugs
=======================

The rows below are deliberate test bugs. Each applies one edit to a copy of a
model in ``build/model/mutants/`` and shows that the named check can fail.
``make model-mutants`` runs every row with a mutant name, and fails if any of
them survives. It therefore fails while ``msg_io_held`` and
``msg_drain_ignores_wbb`` are not caught (see the end of this section).

The rows with a mutant name were run by the rules of ``make model-mutants``
on the models of this revision, single-threaded, with the compiler flags of
``make model`` and two or three verifiers at a time. The ``msg`` rows come
from one full run of the target, and the ``pipe`` rows from runs of their own
targets on the final rules of ``model/pipe.m``. The rows without a mutant
name were run by hand and are kept to record what the models cannot see at
their size. The ``pipe`` data credit row was run on this revision, the others
on earlier ones. The edit of ``pipe_no_mshr_credit`` also turns on requests
to B1 (section 3.4).

The deliberate bugs and their results are listed below.

=============================  =============================================  =================================================================
Mutant                         Edit                                           Result
=============================  =============================================  =================================================================
msg_release_early              RELEASE without every rename answer            caught: no old name after RELEASE (T2)
msg_fence_at_ingress           Fence counted ahead of older requests          caught: no old-name request behind a counted fence (T13)
msg_retiring_ends_early        Retiring entry ends without every fence        caught: no old name after RELEASE (T14)
msg_complete_early             Move completes while S still retires           caught: no old-name request after completion (T14)
msg_releasing_holds            Releasing D entry holds late requests          caught: D's list is bounded at RELEASE (T15)
msg_io_held                    I/O request held by the filter                 survived, full search of 5,028,936 states (livelock)
msg_io_ack_early               Bridge acknowledges with a request out         caught: I/O request to S after its rename answer (T16)
msg_tt_no_retry                TT answers TtLookup while moving               caught: TLB and L1 disagree on the name (T3)
msg_refill_not_renamed         SnpRename leaves a pending TtLookup            caught: no old-name request behind a counted fence (T4)
msg_no_drain                   HOLD ends at once                              caught: source line in a transaction during MOVE
msg_drain_ignores_wbb          HOLD ignores the writeback buffer              survived, full search of 6,725,060 states (T5)
msg_stale_writeback            WriteBack or Evict from a non-owner taken      caught: directory covers the L1s (T6)
msg_upgrade_ack_nonsharer      Upgrade from a non-sharer acknowledged         caught: owner beside a sharer (T7)
msg_snoop_misses_wbuf          Snoop ignores the writeback buffer             caught: SnpShr to a core that holds nothing (T8)
pipe_drain_without_replay      Original HOLD drain rule                       caught: no old-name request behind a counted fence (T1)
pipe_fill_behind_replay        Fills wait behind a woken replay               caught: deadlock (T9)
pipe_no_mshr_credit            No MSHR credit at issue                        caught with B1 requests: no MSHR despite the credit (T10)
pipe_busy_ignores_pipe         Busy rule ignores operations in flight         caught: set hazard (T11)
pipe_fence_at_ingress          Fence counted as it enters ingress             caught: no old-name request behind a counted fence (T13)
pipe_retiring_ends_early       Retiring entry ends without the fence          caught: no old-name request after completion (T14)
pipe_complete_early            Move completes while the old entry retires     caught: no old-name request after completion (T14)
pipe_releasing_holds           Releasing entry holds late requests            caught: held grant in the write register only while holding (T15)
pipe_read_misses_queue         Tag read takes the SRAM row over a queued row  caught: tag decision on a stale row (T17)
pipe_no_bypass                 No bypass to reads in T1 and T2                caught: tag decision on a stale row (T11)
pipe_no_tag_credit             No tag write-queue credit                      caught: tag read of a bank with a full write queue (F4)
pipe_release_skips_hold_write  RELEASE with a held grant in the register      caught: held grant in the write register only while holding (T18)
msg, IO_WINDOW 2               Bridge sends a second write to a line          caught by hand: I/O write order (T12)
msg, D's held never issued     D never issues its own held requests           caught by hand: liveness, not deadlock
msg, D's held first            D issues its own held requests first           survived (F3), not rerun
pipe, replay skips filter      Replays bypass the filter                      survived (F2)
pipe, no data credit           No data write-queue credit                     survived, same states as ``make model`` (F4)
pipe, no victim exclusion      Filter does not exclude victims                survived (section 3.4)
=============================  =============================================  =================================================================

Without a liveness property, a bug that leaves the move stuck while the
agents keep sending and retrying requests is not caught. ``msg_io_held`` is
such a bug: the held I/O request keeps the bridge from acknowledging the
rename, so COMMIT never ends, and the cores keep retrying. It has never been
run with a liveness property. The hand run in
which D never issues its own held requests is of the same kind, and was
caught by the liveness pass of an earlier revision.

``msg_drain_ignores_wbb`` also survived a full search. The likely reason is
that the model writes memory in the step that takes a writeback buffer
entry's last snoop answer (section 2.4), so no writeback of S is still on its
way to memory when D reads the line, and the overtaking that the drain
prevents cannot occur. This reason has not been checked, and T5 must cover
the rule in the design.
