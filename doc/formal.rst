=====================================
Transept-LLC Formal Property Proofs
=====================================

.. sectnum::

Method
======

The units whose correctness rests on order, ownership or counting are proved with SymbiYosys at small sizes.
Each unit has a property wrapper, ``formal/<unit>/<unit>_props.sv``, which instantiates the unit, drives its
inputs from free variables and rebuilds the unit's expected state from its ports alone.
The rebuilt state is a small reference model written from the interface rules (slots held, entries open,
messages ahead of a tracked one), never from the unit's internals.
Assumptions restrict the inputs to the interface rules: valid holds until ready with a stable payload, a
response answers a request that was made, a slot is reused only after it was released.
The first cycle of every trace is a reset, and later resets are allowed at any cycle.

Properties are written twice in each wrapper.
The proof form is an immediate or one-expression clocked ``assert property``, which is what the proof front end
reads.
The simulation form is a concurrent SVA with implication and ``disable iff``, counted by an action block.
A random testbench beside each wrapper, ``<unit>_props_tb.sv``, runs the simulation form in the team simulator
at the full package sizes, two seeds each, with resets in mid-traffic.
It reports one line per property and fails a property that fired an error or whose trigger never occurred,
and it ends with ``N passed, M failed``.
The unit's own assertions run in the same simulation.

Proofs that run by k-induction carry helper assertions (named ``Help*``) that tie the reference model to the
unit's registers.
They are proved together with the properties, so a wrong helper fails the proof.
The front end silently drops an assertion that it cannot read, so every proof script counts the property
assertions after elaboration and stops with an error if one is missing.

The slot counts of the MSHRs, the writeback buffer and the replay queue are package constants.
``make formal`` therefore derives copies of ``tsp_pkg`` and ``tsp_slice_pkg`` under the build folder with
``NUM_MSHR``, ``NUM_WBB`` and ``NUM_REPLAY`` set to 4, and the proofs of those units read the copies.
The make step fails if a constant is not found in the package.

Running
=======

``make formal`` runs every task of every ``formal/*/*_props.sby`` file and every testbench.
It prints one line per proof with its result, mode, depth and run time, one line per simulation run, and a
closing ``N passed, M failed``.
A proof passes only if SymbiYosys ends with PASS.
A failed, erroneous, timed-out or undecided proof counts as failed, and so does a task that did not run.
The file lists, tops and commands are given below.

========================================  ==================================================================
Item                                      Value
========================================  ==================================================================
Include                                   ``formal/formal.mk`` (needs ``team_sim_cmd`` from ``tools/tools.mk``)
Proof runner                              ``formal/run_proof.sh SBY TASK PREFIX``
Proof work folders                        ``build/formal/<unit>_props_<task>``
Testbench file lists                      ``formal/<unit>/<unit>_props_tb.f``, top ``<unit>_props_tb``
Random start state                        the unit module (``--two-state-module <unit>``)
Parallel proofs                           ``FORMAL_JOBS`` (default: number of cores)
Proof order                               ``FORMAL_FIRST`` (the longest proofs), then the file order
Priority                                  the first ``FORMAL_LONG`` (default 2) at normal priority, the rest at
                                          ``nice`` ``FORMAL_NICE`` (default 5)
Seeds                                     ``FORMAL_SEEDS`` (default: 1 2)
Time limit                                600 s for each simulation run, none for a proof
========================================  ==================================================================

Proofs
======

The times below were measured by ``make formal`` on an 8-core machine with all proofs running in parallel,
3 minutes 27 seconds in all, so each proof shared the machine with the others.
The replay queue's time is from the check run of this revision, where the proofs also shared the machine with
the other steps.

Slice egress FIFO
-----------------

The wrapper models the pipeline as a shift register of ``PIPE_STAGES`` stages (T1 to E) and lets an op respond
or not at its last stage.
As in the arbiter, the room of an issue is taken in the cycle before, from the credit, the ops in flight and
the op issued in that cycle, so a message that another writer puts in at a clock edge is not seen by the issue
that follows it.
``RSP_RESERVE`` is ``PIPE_STAGES + 2``, the least that ``tsp_slice_egress`` accepts at elaboration.
The tasks named ``_slice`` take the slice's setting from the packages (``EGRESS_DEPTH``, ``NUM_STAGES`` and
``EGRESS_RSP_RESERVE``, that is 16 entries, 8 stages and a reserve of 10), and the others set smaller sizes.
One message, chosen freely as it enters, is tracked together with the number of messages ahead of it.
TT answers are assumed to carry no error flag, so the Error answer of an uncorrectable translation-table entry is not covered by these proofs, only by the TT and top-level benches.
The properties are listed below.

===================  ==================================================================================
Property             Meaning
===================  ==================================================================================
NoOverflow           the messages accepted never exceed ``DEPTH``
CreditCovered        every response in flight has a free slot
CreditHeld           the credit covers every response in flight (the arbiter's ``EgressNeverOver_A``)
IssueInCredit        an issue finds room for its response in the credit of its own cycle (the arbiter's
                     ``IssuePassesDirectCheck_A``)
ValidWhenHeld        DN is valid exactly while a message is held
InOrder              the tracked message is at the head when the messages ahead of it have left, with its
                     op, target and the fields of its kind (transaction ID, grant, poison and data for
                     responses, the color of a TT answer, the whole message for snoops)
StillHeld            the tracked message stays inside until it leaves
Snp/Tt/IngProgress   with DN always ready, a side writer waits less than ``WAIT_BOUND`` cycles
===================  ==================================================================================

The tasks are given below.
``credit_slice`` leaves out the tracked message (InOrder, StillHeld and its helper), and the progress tasks
hold DN ready, which leaves out the same properties.

==============  ===============================  ========================================  ========
Task            Size                             Mode and depth                            Time
==============  ===============================  ========================================  ========
order_d4        DEPTH 4, 1 stage, reserve 3      prove, k-induction, depth 3                28 s
order_d6        DEPTH 6, 2 stages, reserve 4     prove, k-induction, depth 3                49 s
credit_slice    slice setting                    prove, abc pdr, unbounded                  92 s
progress_d4     DEPTH 4, 1 stage, reserve 3      prove, abc pdr, unbounded                  14 s
progress_slice  slice setting                    prove, abc pdr, unbounded                 101 s
==============  ===============================  ========================================  ========

The egress tasks were timed with ``formal/run_proof.sh``, two at a time, while other work ran on the machine.
The wait bounds are tight: ``progress_d4`` passes with ``WAIT_BOUND`` 12 and ``progress_slice`` with 17, and
each fails with a bound one lower.
At the slice's setting a reserve of 9, one below the rule, fails IssueInCredit at step 12 of a bounded run from
reset.
Left out: the tracked-message properties at the slice's setting, whose k-induction at depth 3 takes about
17 minutes and which therefore run at that setting only in the testbench, and progress while DN stalls.

Replay queue
------------

The wrapper keeps, for every slot, whether it holds a request, whether the request is in the pipeline,
whether its dependency has retired, its set, its error flag and which slots entered before it.
The pipeline may finish an issued request or make it wait again at any later cycle, and a request that waits
again keeps its line.
As in the slice, every enqueue comes with the load of its op, a new request's op may be loaded without entering,
and a replay whose op is loaded waits again or finishes in that cycle.
The invariants read the slot bits with the last enqueue applied, as the queue's readers do.
The properties are listed below.

==============  =====================================================================================
Property        Meaning
==============  =====================================================================================
FreeSlotIsFree  a new request never takes a slot that holds one, so no request is lost
FreeCountExact  the free count equals the number of empty slots
IssueOnlyReady  only a woken request with no older request of its set held issues, and only once per wait
ValidWhenReady  the output is valid while a request has been ready for at least one cycle
OldestFirst     no younger request issues while an older one had been ready for at least one cycle when
                the younger one's offer was made
OfferHeld       an offer that waits stays on the output unchanged until it is taken
ContentKept     the issued op is the op that was queued, with the fetch error of its MSHR
SetCheck        the set check hits exactly when a held request has the set
==============  =====================================================================================

The task is given below.

==============  ===============================  ========================================  ========
Task            Size                             Mode and depth                            Time
==============  ===============================  ========================================  ========
slots_n4        4 slots                          prove, k-induction, depth 3                30 s
==============  ===============================  ========================================  ========

The payload of a slot is read from its RAM one cycle before it is offered, so a request that becomes ready
is offered from the next cycle, and ValidWhenReady and OldestFirst count from that cycle.
The offer is a valid/ready offer and holds until the arbiter takes it, so a request that wakes while an offer
waits goes after that offer; replays of one set still leave in age order, because a request is ready only
when no older request of its set is held.
The proof form of OfferHeld compares the fields kept in flops except the fetch error flag, because the proof
leaves the MSHR retire input free, so a retire may name the offered request as the waiter of a failed fetch a
second time; the testbench names as waiter only a request that waits for that MSHR, as the MSHR does, and its
simulation form compares the whole op.
IssueOnlyReady, ValidWhenReady and OldestFirst together mean that a woken request is passed only by older
requests and by the one request already on offer when it woke.
Left out: a bound in cycles, because an older request may wait and wake again without limit, and the
arbiter decides when the queue is served; 16 slots, which run only in the testbench; the line data, strobes
and poison, which are held in the RAM, whose words the proof front end does not reach, so the proof form of
ContentKept compares the other fields and the simulation form compares all of them.

Snoop engine
------------

Every MSHR and writeback entry is an owner that snoops again only after its previous completion.
Each core that received a snoop answers it once, and at most one answer carries data.
The properties are listed below.

================  ===================================================================================
Property          Meaning
================  ===================================================================================
SendOnce          a snoop leaves once, for an open entry, with the requested op, targets and line
DoneAfterLastAck  a completion comes exactly two cycles after the last acknowledgement, and never
                  otherwise
DoneEntry         the completion names the entry whose last acknowledgement came in
DoneOneOwner      the MSHR and writeback completions never come in one cycle
DoneHasData       the completion has data exactly when an acknowledgement of the snoop had data
================  ===================================================================================

The task is given below.

==============  ===============================  ========================================  ========
Task            Size                             Mode and depth                            Time
==============  ===============================  ========================================  ========
acks_e8         4 MSHRs, 4 writeback entries     prove, k-induction, depth 3                96 s
==============  ===============================  ========================================  ========

Left out: the value of the returned data (only its presence is proved), and 16 target cores are kept, so the
count width is that of the full design.

Writeback buffer
----------------

The pipeline allocates a victim in T3 only if its line missed the T2 lookup one cycle earlier, and two
allocations of one line never come in adjacent cycles, which the set busy rule ensures.
An entry that waits for its retire slot already has its write response and is not reported by the lookup,
so its line can be allocated again before it retires.
Victim data, snoop completions and write responses come once each, for an entry that waits for them.
The properties are listed below.

===============  ======================================================================================
Property         Meaning
===============  ======================================================================================
AllocFree        a new entry takes a free slot, at the earliest in the cycle its retirement is announced
LookupFinds      the lookup hits every entry of the line that can still change memory
LookupExact      a hit names a held entry of that line
SnoopOnce        the back-invalidation leaves once per entry, with its targets and line
WriteOnce        one memory write per dirty entry, after its snoops and its victim data
RetireSettled    an entry retires once, after its snoops, its data and, if dirty, its write response
OneEntryPerLine  no two entries of one line can change memory at the same time
AllocUniqueLine  the unit's own rule (``AllocUniqueLiveLine_A``): no live entry holds the line allocated
===============  ======================================================================================

The task is given below.

==============  ===============================  ========================================  ========
Task            Size                             Mode and depth                            Time
==============  ===============================  ========================================  ========
lines_n4        4 entries                        prove, k-induction, depth 3               613 s
==============  ===============================  ========================================  ========

Left out: the written data and poison, the write error record and progress.
A live entry is one that is neither free nor waiting for its retire slot.
The random testbench beside the wrapper and the unit testbench ``tb_wbb_snoop`` both allocate a line again
while its old entry waits to retire, and each counts that case and fails if it never occurs.

Round-robin arbiter
-------------------

A requester keeps its request until it is taken, and a grant is taken only while one is given.
The properties are listed below.

==================  ===================================================================================
Property            Meaning
==================  ===================================================================================
GrantOneHot         at most one grant
GrantRequested      only requesters are granted
GrantWhenRequested  a request gets a grant
GrantIndex          the index names the granted requester
Fair                a waiting requester is passed by at most N - 1 taken grants
==================  ===================================================================================

The tasks are given below.

==============  ===============================  ========================================  ========
Task            Size                             Mode and depth                            Time
==============  ===============================  ========================================  ========
fair_n3         N 3                              prove, abc pdr, unbounded                   6 s
fair_n4         N 4                              prove, abc pdr, unbounded                   5 s
==============  ===============================  ========================================  ========

The bound is tight: a bound of N - 2 fails with a counterexample.
Left out: fairness when a requester drops its request before it is taken.

FIFO
----

One entry, chosen freely as it enters, is tracked with the number of entries ahead of it.
The properties are listed below.

=============  ==========================================================================================
Property       Meaning
=============  ==========================================================================================
CountExact     the count equals entries pushed minus entries popped
ReadyWhenRoom  the input is ready exactly while the FIFO is not full
ValidWhenHeld  the output is valid exactly while an entry is held
InOrder        the tracked entry is at the head, with its data, when the entries ahead of it have left
StillHeld      the tracked entry stays inside until it leaves
=============  ==========================================================================================

The tasks are given below.

==============  ===============================  ========================================  ========
Task            Size                             Mode and depth                            Time
==============  ===============================  ========================================  ========
order_d2        DEPTH 2, 8-bit data              prove, abc pdr, unbounded                   6 s
order_d3        DEPTH 3, 8-bit data              prove, abc pdr, unbounded                  10 s
order_d4        DEPTH 4, 8-bit data              prove, abc pdr, unbounded                  26 s
==============  ===============================  ========================================  ========

Left out: data wider than 8 bits, which every bit of the storage handles alike.

Slice arbiter set busy rule
---------------------------

The wrapper rebuilds the sets in T1..E from the issue port, with whether each op may write a data row, and
takes the data write queue contents as inputs.
These are restricted by ``AsmQueuesFed``: a set in a queue entry was there in the cycle before, or is the set of the
op that left E with a data write in that cycle, because the checks taken a cycle ahead rely on it.
The wrapper's entries keep their places, which the real queues do not, but the arbiter reads a queue only as a
set of sets.
Queued tag writes do not hold a set, because a read takes the newest queued row of its set, so they are not
inputs of the arbiter.
The stages of the macro pins count among T1..E.
Credits are left fully open, so only the set check limits issue.
The properties are listed below.

===============  ======================================================================================
Property         Meaning
===============  ======================================================================================
NoIssueInFlight  no op issues to a set with an older op in T1, or in TP..E with a data write to queue
NoIssueQueued    no op issues to a set with a data write in a bank queue
===============  ======================================================================================

The task is given below.

==============  ===============================  ========================================  ========
Task            Size                             Mode and depth                            Time
==============  ===============================  ========================================  ========
sets_full       full package sizes               prove, k-induction, depth 2                3 s
==============  ===============================  ========================================  ========

Left out: the credit checks, the class order and which op is issued.

Page filter rename answers, fences and mutant M38
-------------------------------------------------

The wrapper drives every input of the page filter freely and rebuilds from its ports which SnpRename messages
are open.
A SnpRename is open from the cycle after it leaves on DN until each of the 16 cores has answered it once on
SRSP with its tag, which is the rule that the top-level scoreboard checks for every rename answer.
In ``rename_ack``, ``rename_cover`` and ``m38_equal`` no other input is restricted.
The task ``fence_bmc`` adds the fence rule at the ports: after a context's SnpRename has left, each core presents
one RenameAck for it at the filter check, a candidate is taken only when the filter hits and agrees, and the engine
neither sets nor renames the S entry of a context while its fences are out (no operation clears an entry, since
``MIG_FILTER_CLEAR`` has left the design).
The operation input is otherwise free, including the unused operation code 1, which the unit takes and never
answers, so the proofs also cover an engine that sends it.
Under these rules it proves that every fence finds its context's S entry, so a retiring entry is never removed
before all 16 fences are in, and that no fence is counted twice.
The proofs read the unit with ``SYNTHESIS`` defined, which leaves out its own assertions, because several of
them are rules on its inputs that these proofs do not assume.

The task ``m38_equal`` reads the product beside a copy with mutant M38 of ``dv/mutants/mutants.tsv`` applied,
written under the build folder by ``formal/mutant_copy.sh`` (a deliberate test bug, never in the product).
Both copies share every input and power up alike, including the flops without reset.
It assumes the product's own rule ``RenameAckExpected_A``, which ``rename_ack`` proves from the port rule, so
the two tasks together show that the copies cannot be told apart while the cores keep the RenameAck rule.
This wrapper has no random testbench, because ``RenameAckExpected_A`` and ``RenameAckOnce_A`` already run in
every slice and top-level simulation.
The properties are listed below.

==============  =====================================================================================
Property        Meaning
==============  =====================================================================================
AckExpected     a rename answer is taken only for a context whose SnpRename is out (``RenameAckExpected_A``)
AckOnce         no core's rename answer is counted twice (``RenameAckOnce_A``)
RenameNotOpen   a SnpRename leaves only for a context with none open, so the port model is exact
RenameAckTaken  cover: a rename answer for an open SnpRename is reached under the rule
FenceHasEntry   a fence is counted only while its context's S entry is valid and its SnpRename has left
                (``FenceExpected_A``)
FenceOnce       no core's fence is counted twice (``FenceOnce_A``)
SamePorts       every output of the product and of the M38 copy is equal in every cycle
SameState       every flop of the two copies is equal in every cycle
==============  =====================================================================================

The tasks are given below.

==============  ===============================  ========================================  ========
Task            Size                             Mode and depth                            Time
==============  ===============================  ========================================  ========
rename_ack      full package sizes               prove, abc pdr, unbounded                   1184 s
rename_cover    full package sizes               cover, depth 12                              129 s
m38_equal       full package sizes               prove, k-induction, depth 2                 3454 s
fence_bmc       full package sizes               bounded, depth 15 only                      1640 s
==============  ===============================  ========================================  ========

These times were measured on the revision without ``MIG_FILTER_CLEAR`` by running only this file's tasks
through the ``formal-proofs`` target of ``formal/formal.mk``, four at a time, on a machine shared with other
jobs at a load of 30 to 55 on 8 cores, so they are wall-clock times far above the processor time (an earlier
revision took 117 s of processor time for ``rename_ack``, 56 s for ``rename_cover`` and 499 s for
``m38_equal``, and 134 s of wall-clock time for ``fence_bmc`` run alone).
The fence rule is checked only to depth 15, which covers a filter set, a SnpRename and a few answers and
fences, but not a whole move with 16 answers and 16 fences, so it is a bounded check and not a proof.
Unbounded proofs of the fence rule with abc pdr, on the full unit and on a unit without line moves, forwards,
I/O and drain sources, had not ended after about 30 minutes, and a depth of 20 had not ended after 9 minutes,
so neither is part of ``make formal``.
In trial runs outside ``make formal``, ``m38_equal`` without its assumption failed SameState at step 3, and
``rename_ack`` without the port rule failed AckExpected at step 2.
A first version of the fence rule that let the engine send ``MIG_RENAME`` for a context without an S entry
failed FenceHasEntry at step 5.
Left out: the unit's other assertions, an unbounded proof of the fence rule, and the retiring and releasing
rules, which the unit's own assertions check in simulation.

Hot tracker mutant M73
----------------------

The task ``m73_equal`` reads the hot tracker beside a copy with mutant M73 of ``dv/mutants/mutants.tsv``
applied, written under the build folder by ``formal/mutant_copy.sh`` (a deliberate test bug, never in the
product).
M73 resets the registered snapshot to 1 instead of 0.
Both copies share every input, and no input is restricted.
Every flop of the tracker is reset, so no start state is assumed beyond the reset in the first cycle.
The two registered snapshots differ only while reset is asserted and in the first cycle after it, when every
entry is free and no update or free is registered, so the halving of that cycle leaves every entry at zero in
both copies.
The helper ``HelpFreeAfterReset`` states this for the induction, because at depth 2 without it the induction
failed ``SameState`` from a start state with a stale snapshot and valid entries.
The proof reads the unit with ``SYNTHESIS`` defined, which leaves out its own assertions, because several of
them are rules on its inputs.
This wrapper has no random testbench, because a simulation of the miter would repeat the mutant run, which
already runs ``hot_tracker:random`` on the M73 copy against the reference model, and the simulation runs of
``make formal`` do not build the mutant copies.
The properties are listed below.

==================  =================================================================================
Property            Meaning
==================  =================================================================================
HelpFreeAfterReset  in reset and in the first cycle after it, the product holds no valid entry, no count,
                    no half total, every pairwise order bit set, and no registered update, miss or free
SamePorts           every output of the product and of the M73 copy is equal in every cycle
SameState           every flop of the two copies except the registered snapshot is equal in every cycle
SameSnapshot        the registered snapshots are equal from the second cycle after reset
==================  =================================================================================

The task is given below.

==============  ===============================  ========================================  ========
Task            Size                             Mode and depth                            Time
==============  ===============================  ========================================  ========
m73_equal       full package sizes, 32 entries   prove, k-induction, depth 2                 592 s
==============  ===============================  ========================================  ========

The time was measured by running only this task through the ``formal-proofs`` target of ``formal/formal.mk``,
one job, beside other jobs on a shared machine under heavy load, so it is a wall-clock time.
Left out: the unit's own assertions, which run in the tracker's bench.

Not proved
==========

The MSHRs, the pipeline stages, the arrays, the translation table, the memory master and the migration
protocol have no property proofs here.
Progress of the replay queue and of the writeback buffer is not proved, and no proof covers a unit at its
full size except the slice arbiter's set rule, the egress credit and progress proofs, the page filter's
RenameAck proofs and the M73 miter of the hot tracker.
