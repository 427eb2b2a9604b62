Model checking of the ordering and replay rules
===============================================

We checked the slice NACK exchange and the write tracker pipeline in Murphi before the tracker and slice port RTL was written. The pipeline model follows the tracker ordering of the microarchitecture notes (Ordering), including the two-level unpark and redirect choice and the late view of a head that goes back to parking, and the C0 select of the interface specification (Ingress arbitration, Read entry into C0) with both ports' holding registers and a hint-eligible AR. The message model also carries hinted reads through a shrinking commit (Read hints). Where the text leaves a choice open, the model takes the reading its words give, and the decisions are listed at the end of this note. The models are in ``dv/murphi`` and run with ``make model``. The target is not part of CI. It generates each verifier with rumur, compiles it with ``gcc -O2 -mcx16`` in ``build/murphi`` and fails when a model reports an error, leaves a cover property unhit or runs past 300 s. ``MODEL_THREADS`` sets the verifier's threads (0, the default, uses every core). Idle fields (free entries, empty queue slots, ports with nothing valid, reads not yet accepted or already done) are undefined, so they do not multiply the state count.

Both models check the same properties:

- Every accepted write lands exactly once, in a slice (at its ACK) or in memory (at its AW handshake, because the memory controller completes writes in issue order).
- A write never lands before an older write with the same AXI ID or the same line, on any channel.
- The old bank is never free for software while a line of its epoch is in flight, or in the pipeline model while an AR of its epoch is between C0 and its decision, so every decision reads one epoch's tables.
- No reachable state has work left and nothing able to move.

A response that the receiving side does not expect (nothing outstanding, wrong tag, an entry not issued on that port, a credit return to a zero count) is an error in both models.

Both models also carry two cover properties for the drain, which the read run and the two-port run drop, and a run fails if any cover property is never hit. One is an old-epoch stash parked behind another channel while the bank is locked, which the drain must redirect. The other is an old-epoch stash parked while locked whose predecessors are all bound for its own slice, which the drain must leave alone.

Neither model checks how long the drain takes. A redirect only moves a stash to a channel where it is still ordered, so it can never break a property above. A copy of the message model with no drain redirect at all, and without the cover that needs one, passes (1,034,024 states). The release time is the old bank release target of ``make test``, which these runs do not measure. The message model does not count go-back-N pauses either. That a drained port sends no further old-epoch stash follows from the pick rule, which the model states rather than checks.

Message model
-------------

``bss_nack_exchange.m`` has the SSU, two slices and memory as agents exchanging messages over ordered channels. Three writes are accepted in order, each with a free choice of AXI ID (two), line (two) and target (slice 0, slice 1 or memory). A slice answers its oldest request with ACK or NACK, keeps the go-back-N window and returns credits on its own port at any later time. The SSU keeps the three issue lists, parking, the one-deep port output stage, the pause after a NACK, the restart bit, credit accounting with a limit of two stashes per slice, NACK reissue to memory and one commit at any point, with or without a shrink of the partition.

A redirect of a parked stash is a rule of its own, enabled while the stash qualifies. It is shared by the shrink (a blocked stash) and the drain (an old-epoch stash, while the bank is locked, with a predecessor bound for another channel). Because the rule can fire at any later point, the model also covers a predecessor that lands, or is itself redirected, before the redirect reaches its successor.

The NACK drain follows the design. A NACK applied in the tracker while the bank is locked marks its port as drained until the lock clears. Every old-epoch stash bound for a drained port and not yet picked is then blocked, including one decided for the port later, which takes its credit at the decision and returns it at the redirect. The pick skips a blocked head. A parked one is redirected by the redirect rule, and a listed one when it reaches its list head, where the design sends it back to parking and redirects it from there. Nothing else can move it between those two steps, so the model does both in one. A stash in the port's output stage counts as issued and is not redirected. Two more cover properties show that the drain is reached: an old-epoch stash parked or listed for a drained port, and a stash decided for a port that is already drained.

The design drains nothing on a NACK in the commit cycle itself. In the model that NACK is applied either before the commit, where it drains nothing, or after it, where it drains, and both orders are explored.

One extra invariant is checked here. The stash credits held by the SSU must equal the stashes that hold a credit plus the credits a slice has not yet returned. Deadlock freedom is checked as a liveness property, so from every reachable state the run can still finish with every write retired, every credit returned and every read ended.

Hinted reads run beside the writes. An AR enters C0 with the epoch of that moment and counts toward its epoch's lock until its decision. The decision gives a hint or none, and no hint for an old-epoch AR decided after a shrinking commit while the bank is locked (rule 6c). The decision then travels to the gate and is written into it, the AR leaves the gate and takes a hint slot (there is one, so a second hinted read goes without a hint, as with ``HINT_DROPPED``), and the read ends with its last R beat, which frees the slot. A shrinking commit clears the hint of every AR whose decision is in the gate or on its way there (the decision written in the flip cycle), and marks the slot of every hinted read that has left. ``HINT_DRAIN`` is 1 while a marked read has not had its last R beat. Software gives the taken ways to another partition once the lock is clear (``COMMIT_DONE``) and ``HINT_DRAIN`` is 0. The memory side may fill at any time before the last R beat, and the model checks the fill at the last R beat, the latest moment, so it finds every reuse that an earlier fill would meet. A fill that carries the old mask after the ways were reused is an error. A second liveness property checks that ``HINT_DRAIN`` can always clear, and five cover properties show a hint cleared in the gate, a hint cleared on its way there, a marked read outliving the lock, the ways reused, and a read sent without a slot.

It has a single partition, so every hint is one of the shrinking partition, and leaves out donor mode, B-response records and the error log. The read gate's wait for earlier writes, the read table's limit, the regulator and the comparison of later writes with hinted reads (Writes after a hinted read) are left out. The read run has one write, and the write run no reads. Slices always follow the protocol, so the SSU's tolerance of slice protocol errors is not checked.

Pipeline model
--------------

``bss_tracker_pipeline.m`` advances the tracker one clock at a time. Each cycle first fixes a COMMIT access phase and an AR handshake, if there are any, then what the slices and memory do (answer, ready, B), then the W handshakes, the C4 decision and the egress pick. It contains:

- both ports' W handshakes, each counted in the in-flight count of its epoch from the handshake, the holding registers with the epoch of the handshake cycle, and the C0 select (a held line first, the older of two held lines first, the round-robin pointer between two lines accepted in one cycle, a loser or a line without a free entry held)
- a hint-eligible AR offered from the cycle after its handshake, the read pointer between the gates, the alternation between an AR and a write that both want C0, and the AR's epoch (the oldest held line's while a holding register is full, else the active bank), with the AR in C1 to C4 holding its epoch's lock
- the C1 compare against per-entry ID and line tail bits, with retirements of the same cycle forwarded into the link
- the C2 to C5 stages, the decision at C4, the predecessor read for the C5 line in C4, and the list join at C5 without the predecessor check, which marks the entry held when the check fails
- per-entry wait bits cleared by retire events, and a sticky held bit, set by that check or by a predecessor leaving the list, that sends the entry back to parking when it reaches the head
- the late link view of a head going back to parking, which still counts as placed on its channel for one cycle and only then marks its listed successors and the lines in C3 to C5 that wait on it, and the stop of that list for the same cycle (no pick and no unpark into it)
- three FIFO issue lists, one pick per cycle over the heads from C6 on, and C7 and C8 port stages (request valid two cycles after the pick)
- the unpark and redirect engines in two levels, with the group chosen a cycle before it is searched and the chosen entry applied in the cycle after the search, only if it still qualifies
- a round robin at both levels for the unpark, whose search reads a registered copy of the candidates, and the lowest candidate of the lowest group for the redirect, whose search reads the live state
- an unpark choice whose list is stopped, kept with its group and both round-robin pointers and tried again in the next cycle
- both searches skipping the entry chosen in the cycle before, and the redirect group being searched staying open only while it holds a second candidate
- in-order slice responses registered for one cycle, an ACK applied in that cycle and a NACK in the next, the go-back-N window and the port pause
- NACK reissue, the shrink and drain redirects, retirement, the old-bank lock, and the slice grant dropped in the commit cycle

The old bank's lock is a register. It is set by the commit and cleared at the end of a cycle in which no old-epoch line is in flight and no old-epoch AR is in C1 to C4. Every decision in C4, of a line or an AR, asserts that its epoch is the active bank or the locked one, and that its epoch is not older than the one decided before it. An invariant checks that no held line, C1 line, tracker entry or AR of the old epoch exists while the bank is unlocked, and the C0 select asserts that lines enter C0 in acceptance order. Three cover properties show a line held for a full tracker, both holding registers full, and an AR that took the old epoch of a held line.

The pick is a free choice among eligible channels, which covers round-robin and the old-epoch-first priority. Two more cover properties show that the late view is reached: a list stopped while a successor of its returning head is listed, and a C5 line whose C4 read saw a predecessor returning to parking. Deadlock is checked as an invariant: while work remains, some stage, port, list or engine must be able to move when every slice and memory is ready and answering. That invariant cannot see a loop that keeps moving. The model therefore also states completion as a liveness property (``COMPLETION_CHECK``). It holds when from every reachable state the run can still reach one with every write retired, every AR decided and every entry free. It asks only that such a state can be reached, so it needs no fairness assumption about the slices, memory or the pick. Rumur proves it in a single-threaded pass after the search, which went at about 250 constraints a second in the two-entry run with its 850,000 of them, so only the three smallest runs check it.

It leaves out credits, donor mode, the read gate, B records and the outstanding limits, which three entries never reach. The ARs end at their decision, and the regulator's bank is not modelled. The epoch order of decisions, which the regulator's bank rule rests on, is checked instead. It also leaves out the unpark of the parked ID successor of the entry that joins in the same cycle, which the design takes when its search finds nothing. That successor is checked again when it is applied, as every unpark is, so it adds speed and no new order. The port holds only its two stages, not the four-entry queue behind them. Memory is always ready. TCAM and tag-table lookups are reduced to the line's epoch bit. A NACK is always applied at the latest cycle that the specification allows.

Groups hold two entries in the three-entry runs (entries 0 and 1, and entry 2 alone) and one entry in the others. That is enough to show a group chosen a cycle ahead and a search inside it, but not the 16-entry groups themselves. No run checks how many cycles an unpark or a redirect takes. The round robin bound, the redirect rate and the number of times a stop can push back the same entry are left to simulation.

A line's ID and line address are first read in C1, so the model chooses them when the line enters C0 rather than at its handshake. IDs and lines are only compared, so the first line to enter is taken as ID 0 and line 0 without loss. The downstream side, a COMMIT access phase and an AR handshake are chosen in steps of their own before the clock, to keep the number of rules small, because rumur evaluates every rule's guard in every state.

The model is run at six sizes. The first three leave the completion property off:

- Three entries, three writes and one slice that C4 may choose, on one port without reads. A line is accepted only with a free entry here, so the holding register is left to the third run. The DR1 and review case (a) situations fit (one write issued, one in the port stage, one queued), and so does a chain of three with a stash parked behind its own parked predecessor or behind a head that goes back to parking, but no index is reused and the other channel is always memory. The constant ``LATE_MARKS_PIPE`` selects whether the late event also marks lines in C3 to C5. It is true, which is what the design does (a C5 join reads its predecessor's state in C5, so a head that went back to parking in the cycle before is seen as parked).
- Two entries, three writes and both slices, on one port without reads. The third write reuses an index, which the retirement forwarding needs, and a predecessor can sit on the other slice. A head can go back to parking, but no line can then wait on it in C4 or be listed behind it, because that takes three live entries. The two readings of the late view are therefore the same here, and this run drops the two cover properties that need three entries.
- One entry, three writes, one slice that C4 may choose, both ports and one AR (``bss_tracker_pipeline_ports``). Lines wait in the holding registers for the one entry, so both can be full, and the AR meets held lines of either epoch. The egress carries one line at a time, so no line waits on another in the tracker, the ordering checks rest on the assertion that lines enter C0 in acceptance order, and the drain and late-view covers are dropped here.

The other three check completion and are cut down further, so that its pass fits the budget:

- Three entries, three writes and one slice, on one port without reads and without a commit (``bss_tracker_pipeline_completion``). Every line has the one epoch, so the lock, the shrink, the drain and the redirect engine are never used and the two drain covers are dropped. The held returns, the late view with its two cover properties, the unpark engine and NACK reissue are all present, and those are where a loop that keeps moving could form.
- Two entries, three writes and one slice, on one port without reads, with one commit (``bss_tracker_pipeline_completion_e2``). This is the two-entry run with one slice in place of two, so a predecessor on another channel is always on memory. The commit, the shrink and drain redirects and the two drain covers are kept.
- One entry, two writes, one slice, both ports and one AR (``bss_tracker_pipeline_completion_ports``). This is the two-port run with one write fewer, so the two holding registers are never full together and that cover is dropped. A line is still held for the full tracker, and the AR can still take the old epoch of a held line.

Three entries with both slices did not finish within the budget before the two-level choice was added (6.96 million states after 288 s on two threads, with the queue still growing), and neither did three entries with four writes before the engines were added (over 9 million states after 300 s). Neither size was tried again with the current model. The liveness pass once raised the two-entry run from 28 s to 113 s, but it has not finished within the budget since the two-level choice was added. To choose the completion runs we timed the whole run with the pass on, on one thread with the load average near 15. Two entries with two writes and a commit took 12 s on one slice (26,592 states) and 24 s on two (63,332 states). The three completion runs above took 67 s, 95 s and 73 s. Three entries on one slice with a commit but without NACKs had 512,548 states before any pass, so that size was not tried with it.

Results
-------

These figures are from ``make model MODEL_THREADS=2`` with rumur v2025.02.02 (Debian package 2025.02.02-1), on a shared machine whose one-minute load average was between 10.6 and 14.9 on its eight cores at the end of each run. The whole target took 6 minutes 22 s, compile steps included, and passed. Every run found no error and hit all of its cover properties.

===================================== ======= ====== ====== ===== ===== ======= ========== ========= =========== ========
run                                   entries writes slices ports reads commits completion states    rules fired time (s)
===================================== ======= ====== ====== ===== ===== ======= ========== ========= =========== ========
bss_nack_exchange                     3       3      2      1     0     1       yes        1,291,072 4,103,802   46
bss_nack_exchange_reads               1       1      2      1     2     1       yes        191,910   1,002,430   5
bss_tracker_pipeline                  3       3      1      1     0     1       no         1,370,601 1,958,531   67
bss_tracker_pipeline_e2               2       3      2      1     0     1       no         865,028   1,226,131   39
bss_tracker_pipeline_ports            1       3      1      2     1     1       no         421,918   679,541     35
bss_tracker_pipeline_completion       3       3      1      1     0     0       yes        131,335   177,111     27
bss_tracker_pipeline_completion_e2    2       3      1      1     0     1       yes        254,688   355,980     54
bss_tracker_pipeline_completion_ports 1       2      1      2     1     1       yes        110,394   155,495     38
===================================== ======= ====== ====== ===== ===== ======= ========== ========= =========== ========

In the tracker runs, slices counts the slices that C4 may choose, and entries in the message runs counts the writes, which have no tracker entries there. Completion is the deadlock liveness property in the message runs and ``COMPLETION_CHECK`` in the tracker runs. The search took 6 s to 12 s of each tracker completion run and the single-threaded liveness pass the rest. An earlier pass of the same models, with the load average between 13 and 19, took 146 s for the three-entry run and 111 s for the two-port run, so the margin to the budget is about half of it on a busy machine.

Before this change neither tracker run fitted. With the load average near 20, the three-entry run stopped at 1.64 million states after 300 s, and the two-entry run finished its state search but not its liveness pass. Three things brought them back. The first line is taken as ID 0 and line 0, which cuts the content choices by four. The downstream side's eligible channels are computed once with its choice, and the commit and the AR handshake are steps of their own, so the clock rule has 120 choices in a one-port run and 240 in the two-port run, against 180 before and 2,700 in our first two-port draft, which explored under 1,000 states a second. The liveness pass was dropped from these runs, as described above.

An earlier version of the pipeline model dropped a stopped unpark choice and let both searches find their last choice again. With the kept choice and the skip, which the design has, neither tracker run found an error, so the change gave no new test. The state count fell by about 4 % in both runs. To show that the runs pass through a kept choice, we ran a copy of the three-entry model that stops with an error when it keeps one. It stopped after 93,067 states and 6 s.

Counterexamples found
---------------------

The first run of the message model failed. Write A (ID 0, line 0) went to memory and write B (ID 0, line 0) was decided for slice 0 and parked behind it. A's B response came back, a commit shrank the partition, and B then joined the slice 0 list and was issued with its old way mask. The shrink had only blocked listed stashes. The fix, now in both models, blocks parked stashes and the decision that leaves C4 in the commit cycle as well.

The narrower drain rule, which leaves a stash parked behind a predecessor bound for its own slice, gave no counterexample in either model, so it added no test.

With ``LATE_MARKS_PIPE`` false, which was one reading of the microarchitecture notes before they stated the C5 read, the three-entry run fails. Writes Q, H and N have their W handshakes in cycles 0, 1 and 4. H shares an AXI ID or a line with Q, and N shares both with H. Q is decided for memory and H and N for slice 0.

===== ==================================================================================
cycle seen in the trace
===== ==================================================================================
5     Q joins the memory list at C5
6     H joins the slice 0 list at C5 and is marked held, because Q is on memory. Q is picked.
7     H is the head of slice 0 with its held bit set and goes back to parking
8     The links still see H on slice 0, so slice 0 is stopped. N reads its predecessors in C4 and sees H listed. The late leave of H marks only listed entries.
9     N joins the slice 0 list at C5 without the held mark
10    N is picked, and its request is valid and accepted in cycle 12
13    Slice 0 ACKs N, so N lands while H is still parked behind Q
===== ==================================================================================

N must land after H, which cannot land before Q's B. The mirror case (Q to slice 0, H and N to memory) fails the same way, with N written to memory in cycle 12. Which of the two traces a run gives depends on thread timing, and in some of them a commit in cycle 0 is what sends Q to memory. When the late event also marks lines in C3 to C5 that wait on the returning head, N joins held in cycle 9 and goes back to parking at the head, and the three-entry run finds no error. By the model's rules only a W gap of 3 cycles between H and N breaks. With gaps of 1 and 2, N is listed or joining at C5 when the late event comes, and from a gap of 4 its C4 read sees H parked. This was reasoned from the model and not run gap by gap.

We also planted faults in copies of the models outside the repository. In the table, e3 is the three-entry pipeline run and e2 the two-entry one. These faults were planted in the pipeline model before the two-level choice was added, and each was found:

========================================================== =========== ==================================================
planted fault                                              model       outcome
========================================================== =========== ==================================================
no pause after a NACK                                      message, e2 write lands ahead of an older NACKed write
pause waits only for requests already sent                 e2, e3      write lands ahead of an older write
pause ends before the NACK is applied                      e2          write lands ahead of an older write
C5 join never marked held                                  e2          write lands ahead of an older write
going back to parking does not count as leaving            e3          write lands ahead of an older write
a parked predecessor on the same channel lets a stash join message, e3 write lands ahead of an older write
no forwarding of a retirement in the compare cycle         e2          deadlock
old-epoch count started at C1 instead of C0                e2          old bank unlocked with an old-epoch line in flight
========================================================== =========== ==================================================

The held-head fault passes at two entries, because a chain that needs it takes three. Two weaker drains in the message model also pass, as they should: one that ignores predecessors parked on another channel, and one with no drain at all.

The pipeline model was then checked the same way, before the kept unpark choice and the skip of the last choice were added, with each fault planted in a copy of the three-entry run that marks lines in C3 to C5 (and the first also in the two-entry run). These faults were not planted again in the current model.

==================================================== ======================================================== ========
planted fault                                        outcome                                                  time (s)
==================================================== ======================================================== ========
C5 join never marked held                            write lands ahead of an older write (e3 and e2)          1
a stopped list can still be picked                   write lands ahead of an older write                      3
the late return to parking does not count as leaving write lands ahead of an older write                      21
the unpark is applied without checking it again      a head is moved while the links still see it placed      3
the redirect is applied without checking it again    an entry no longer listed is popped from its list        6
parked entries can still join a stopped list         no error (3,339,298 states)                              131
==================================================== ======================================================== ========

The last fault passes because an entry that joins in the stop cycle behind the returning head, or behind one of its successors, is marked by the late event or by the next one. The model lets a leave mark an entry that joins in the same cycle, so it needs the stop of picks for order but not the stop of unparks. The stop of unparks matters only in a design that does not mark such a join.

For the NACK drain we planted one fault in a copy of the message model outside the repository. A listed stash of a drained port is redirected wherever it stands in its list, without marking the entries listed behind it. The run stopped after 272,589 states and 9 s with a write landing ahead of an older write of its AXI ID. In the trace, write 0 is NACKed on slice 1 after the commit and drains the port, and old-epoch write 1 is taken out of the slice 1 list while new-epoch write 2, with the same ID, is listed behind it. Write 2 is then picked and ACKed before write 1 reaches memory.

The first run of the read part of the message model failed, on a slip in the model rather than in the design. Rule 6c was read after the AR had left C4, so the AR no longer held the lock, and an old-epoch AR decided after a shrinking commit, with nothing else in flight, got a hint with the old mask. It left its gate after the lock had cleared, so its slot was never marked, software reused the ways and the fill landed in them. That is the case the AR's share of the lock exists for. With the rule read in C4, the run passes.

For the second port and the read hints we planted faults in copies of the models outside the repository. Each was found:

=============================================================== ============ =============================================== =========
planted fault                                                   run          outcome                                         states
=============================================================== ============ =============================================== =========
an AR always takes the active bank in C0                        ports        decision out of epoch order                     102,934
the lock does not wait for an old-epoch AR in C1 to C4          ports        old bank unlocked with an old-epoch AR in C2    1,463
a shrinking commit does not clear a hint in the gate            reads        fill with the old mask in reused ways           9,668
the clear misses a decision on its way to the gate              reads        fill with the old mask in reused ways           9,693
a shrinking commit does not mark the slots of reads that left   reads        fill with the old mask in reused ways           9,709
an old-epoch AR does not hold the lock until its decision       reads        fill with the old mask in reused ways           9,851
=============================================================== ============ =============================================== =========

In the first trace, port 1 accepts a line in the commit cycle while the one entry is taken, so the line waits in its holding register with the old epoch. Port 0's AR, whose handshake was in the same cycle, enters C0 in the next cycle while the held line still has no free entry, and takes the new epoch. The held line enters a cycle later, so C4 sees new and then old. In the second, an AR enters C0 in the commit cycle with no line in flight and takes the old epoch. The lock clears at the end of the next cycle while the AR is in C2. The four message model traces are the same steps in other orders. The AR is decided with a hint and its decision is written into the gate before the commit (the first), or written after it (the second), or the AR has left the gate before the commit (the third), or it is decided after the commit (the fourth). Then it leaves, software reuses the ways and the read ends.

To show that the completion check can fail, we planted two faults in copies of the completion runs outside the repository, on two threads. Each lets work move for ever without finishing, so the deadlock invariant does not see it, and each copy passes with the completion property off and fails with it on:

================================================================ ============== =========== ======================== ========================
planted fault                                                    run            states      completion off           completion on
================================================================ ============== =========== ======================== ========================
an unparked entry always joins its list held                     completion     124,179     no error (9 s)           violated (65 s)
the redirect engine never applies its choice                     completion_e2  260,337     no error (18 s)          violated (86 s)
================================================================ ============== =========== ======================== ========================

In the first, a parked entry goes back to parking at its list head and is unparked again without end. In the second, a stash blocked by the shrink or taken by the drain stays parked while the redirect engine keeps choosing it. The completion runs of the unchanged model found no counterexample, so they gave no new test.

The counterexamples and the planted faults gave these directed tests:

- Case (a). Three writes with one ID and one line are stashed to slice 0. Slice 0 NACKs the first while the second is valid in C8 with ready low. Expected: the second goes out with restart 0 and is NACKed, nothing else is picked for slice 0 until its NACK has been applied, and the first two land in memory in order before the third reaches any channel.
- No pause. Writes A (ID 0, line 0) and B (ID 0, line 1) are stashed to slice 1 and both NACKed. C (ID 0, line 1) is decided for slice 1 after A's NACK is applied but before B's. Expected: C is not sent until B's NACK has been applied, and A, B and C land in order.
- Drain. Write A is stashed to slice 1 and write B (other ID, same line) is decided for slice 0 and parks. A commit without a shrink follows. Expected: B is redirected to memory a few cycles after the commit, with its credit returned and the fallback counter incremented, unless A has landed first, in which case B may go to slice 0.
- Forwarding. With two free entries, the ACK of the youngest write of an ID is applied in the cycle that the next write of that ID is in C1. Expected: the new write does not wait, and the freed index is reused by the following write with no hang.
- Lock. A W handshake falls in the commit cycle, then software writes the shadow bank at once. Expected: PSLVERR, because the line counts in the old epoch from C0.
- Shrink of a parked stash. A stash parks behind a memory write to its line, and a shrinking commit arrives while it is parked. Expected: it is written to memory.
- Late return to parking (top-level test ``order_parked_head``). The case above and its mirror, with N's W gap after H swept from 1 to 6 cycles. Expected: N lands after H in every case.
- AR behind a held old-epoch line (the first trace above). With one port saturated so that its line waits for a tracker entry, a commit lands in the cycle of that line's handshake and an AR on the other port reaches C0 while the line is held. Expected: the AR takes the old epoch, the old bank stays locked until the AR's decision, and both decisions use the old bank's regulator settings.
- Hinted AR in C4 in the commit cycle. A hint-eligible AR of partition p is decided in the commit cycle t of a commit that takes a way from p, with no other old-epoch traffic. Expected: the AR leaves its gate with ``m_axi_aruser`` = 0, ``HINT_DRAIN`` stays 0, and ``COMMIT_DONE`` is set no earlier than the end of cycle t+1.
- Hinted read held by ARREADY at a shrink. A hinted read of p has left its gate and waits for ARREADY when the commit comes. Expected: ``HINT_DRAIN`` reads 1 from t+2 through the cycle of its last R beat, and 0 from the cycle after it, and the fill uses the mask it left with.

Rules the specification must state
----------------------------------

Building the models forced these decisions:

- A request in C7 or C8 counts as issued. A shrink does not recall it, and after a NACK it stays valid with restart 0. The restart bit is set only at the pick.
- After a NACK the port picks nothing until every request sent or picked before the NACK has been answered and the last response has been applied in the tracker. The next pick carries restart = 1.
- A slice returns a credit only for a stash it ACKed. The SSU returns the credit of a NACKed or redirected stash itself.
- A shrink blocks every old-epoch stash of the partition not yet picked: parked, listed, and the one leaving C4 in the commit cycle. No slice is picked in the commit cycle, and a memory pick in that cycle counts as issued.
- While the old bank is locked, every old-epoch stash that waits for a predecessor bound for another channel is redirected to memory, including one parked before the commit. A stash whose predecessors are all bound for its own slice is left to join its list, even while one of them is still parked. The redirect is decided when it is applied, not at the commit, so a stash whose predecessor lands first joins its own slice instead. Either outcome is correct.
- A NACK applied while the bank is locked drains its port until the lock clears. A stash decided for a drained port is blocked as one that waited at the NACK is, and a request already in the port's output stage counts as issued, so the go-back-N rule answers it.
- The held bit is sticky and is set by a failed check at the C5 join, a NACK, a redirect or a head going back to parking. Going back to parking must count as leaving. A lookup of the predecessor's channel at pick time is not enough, because a re-parked predecessor can rejoin the same list behind its successor.
- A join at C5, a NACK reissue or a redirect reads each predecessor's state through its index, which is valid while the wait bit is set. A predecessor that leaves in the same cycle marks the joining entry.
- The C5 line's predecessor read is made in C4. The model reads at the start of C5, which stands for the C4 read with the NACKs, redirects, joins and retirements of that cycle forwarded into it. The late event of a head going back to parking must reach it too. Without that, a line in C4 in the late cycle sees the head as placed, the late event marks only listed entries and the line joining at C5, and the counterexample above follows. The model therefore lets the late event mark lines in C3 to C5 that wait on the head and keeps that mark into the C5 join. The design reaches the same result by reading the predecessor's state in C5.
- A head that goes back to parking is seen as placed by the links for exactly one cycle, and nothing can move it in that cycle or the next (the model asserts the first). Its list is stopped in that cycle for picks and unparks. A NACK reissue, a redirect and the C5 line may still join the stopped list. They read the head as placed and are marked by its late event in the same cycle.
- Both groups are chosen from the live candidates in the cycle before the search. The unpark searches a registered copy of that same cycle's candidates, and the redirect searches the live state of its group. The choice is applied in the cycle after the search if it still qualifies, two cycles after an entry first qualifies. With the group registered from the copy instead, the unpark would take three cycles, not the two the plan gives.
- The unpark round-robin pointers move when a group or an entry is chosen, not when the choice is applied, so a choice that no longer qualifies is dropped. A choice whose list is stopped is kept instead and tried again in the next cycle, with the group and both pointers held and the search of that cycle dropped, so the stop does not cost the entry its turn. The registered copy is then taken again without the kept entry.
- Both searches skip the entry chosen in the cycle before, because that entry still shows as a candidate until it is applied. A group whose last candidate that was can therefore be searched and come up empty. The redirect keeps the group being searched open for the next choice only while it holds a second candidate, so one redirect is applied every cycle while candidates wait, also when every group holds one.
- A parked entry joins its list when each predecessor has landed or is listed or issued on the same channel. A predecessor parked for the same channel does not count, because it would join behind its successor.
- Several entries can join the memory list in one cycle (NACK reissues, a redirect, an unparked entry and the C5 line). No two of them are ever ordered against each other, so the append order among them is free.
- A write whose W handshake is in the commit cycle takes the old epoch, and it is counted in that epoch from C0.
- A slice ACK is applied in the tracker one cycle after it arrives and a NACK one cycle later.
- Two writes of one chain never land in the same cycle on different channels. The models count that as an order violation.
- A line's ID and line address are first read at its C1 compare, so the model picks them when the line enters C0. Nothing in the pipeline reads them earlier. The read gate compares AR ranges with the holding registers, but this model leaves the gate out.
- The old bank's lock clears at the end of a cycle in which no old-epoch line is in flight and no old-epoch AR is in C1 to C4. An old-epoch AR in C0 needs no term of its own, because it took the old epoch from a held line, which is in flight in that cycle.
- An AR takes its epoch from the holding registers as they stand at the start of its C0 cycle. Both decisions of a held line and of an AR that entered ahead of it then use the same bank, and decisions reach C4 in epoch order.
- The hint of an AR whose decision is on its way to the gate at a shrinking commit is cleared as one in the gate. The specification lists the decision of cycle t-1 (written at the end of t) and the decisions after t, but not a decision made in C4 in the commit cycle t itself, which is written at the end of t+1. It is cleared because the shrink bit is set in t+1 and the lock clears at the end of t+1 at the earliest. The table of Where reads and writes meet should give that row.
- The memory side may fill a hinted read at any time before its last R beat. The model checks the fill at the last R beat, the latest time, so it finds every reuse that an earlier fill would meet.
- Software waits for ``COMMIT_DONE`` and then for ``HINT_DRAIN`` = 0. The lock covers old-epoch stashes and the ARs in C0 to C4, and ``HINT_DRAIN`` the hinted reads that have left their gates, which the lock does not wait for. The planted fault that leaves every slot unmarked is the same as software that skips the second wait, and it lets a fill land in reused ways.
