Model checking of the ordering and replay rules
===============================================

We checked the slice NACK exchange and the write tracker pipeline in Murphi before the tracker and slice port RTL was written, and have kept both models in step with the specification since. They are in ``dv/murphi`` and run with ``make model``. The target is not part of CI. It generates each verifier with rumur, compiles it with ``gcc -O2 -mcx16`` in ``build/murphi`` and fails when a model reports an error, leaves a cover property unhit or runs past 300 s. ``MODEL_THREADS`` sets the verifier's threads (0, the default, uses every core). Idle fields (free entries, empty queue slots, ports with nothing valid) are undefined, so they do not multiply the state count.

Both models check the same properties:

- Every accepted write lands exactly once, in a slice (at its ACK) or in memory (at its AW handshake, because the memory controller completes writes in issue order).
- A write never lands before an older write with the same AXI ID or the same line, on any channel.
- The old bank is never free for software while a line of its epoch is in flight, so every decision reads one epoch's tables.
- No reachable state has work left and nothing able to move.

A response that the receiving side does not expect (nothing outstanding, wrong tag, an entry not issued on that port, a credit return to a zero count) is an error in both models.

Both models also carry two cover properties for the drain, and a run fails if either is never hit. One is an old-epoch stash parked behind another channel while the bank is locked, which the drain must redirect. The other is an old-epoch stash parked while locked whose predecessors are all bound for its own slice, which the drain must leave alone.

Neither model checks how long the drain takes. A redirect only moves a stash to a channel where it is still ordered, so it can never break a property above. A copy of the message model with no drain redirect at all, and without the cover that needs one, passes (1,034,024 states). The release time is the old bank release target of ``make test``, which these runs do not measure.

Message model
-------------

``bss_nack_exchange.m`` has the SSU, two slices and memory as agents exchanging messages over ordered channels. Three writes are accepted in order, each with a free choice of AXI ID (two), line (two) and target (slice 0, slice 1 or memory). A slice answers its oldest request with ACK or NACK, keeps the go-back-N window and returns credits on its own port at any later time. The SSU keeps the three issue lists, parking, the one-deep port output stage, the pause after a NACK, the restart bit, credit accounting with a limit of two stashes per slice, NACK reissue to memory and one commit at any point, with or without a shrink of the partition.

A redirect of a parked stash is a rule of its own, enabled while the stash qualifies. It is shared by the shrink (a blocked stash) and the drain (an old-epoch stash, while the bank is locked, with a predecessor bound for another channel). Because the rule can fire at any later point, the model also covers a predecessor that lands, or is itself redirected, before the redirect reaches its successor.

One extra invariant is checked here. The stash credits held by the SSU must equal the stashes that hold a credit plus the credits a slice has not yet returned. Deadlock freedom is checked as a liveness property, so from every reachable state the run can still finish with every write retired and every credit returned.

It has a single partition and leaves out donor mode, reads, B-response records and the error log. Slices always follow the protocol, so the SSU's tolerance of slice protocol errors is not checked.

Pipeline model
--------------

``bss_tracker_pipeline.m`` advances the tracker one clock at a time. Each cycle first fixes what the slices and memory do (answer, ready, B), then the ingress input, the C4 decision, the egress pick and a commit. It contains:

- the C0 handshake with the in-flight count of its epoch, and the C1 compare against per-entry ID and line tail bits, with retirements of the same cycle forwarded into the link
- the C2 to C5 stages, the decision at C4, and the list join at C5 without the predecessor check, which marks the entry held when the check fails
- per-entry wait bits cleared by retire events, and a sticky held bit, set by that check or by a predecessor leaving the list, that sends the entry back to parking when it reaches the head
- three FIFO issue lists, one pick per cycle over the heads from C6 on, and C7 and C8 port stages (request valid two cycles after the pick)
- the unpark and redirect engines, each choosing the lowest qualifying entry a cycle ahead, skipping the entry it chose in the cycle before, and acting only if that entry still qualifies
- in-order slice responses registered for one cycle, an ACK applied in that cycle and a NACK in the next, the go-back-N window and the port pause
- NACK reissue, the shrink and drain redirects, retirement, the old-bank lock, and the slice grant dropped in the commit cycle

The pick is a free choice among eligible channels, which covers round-robin and the old-epoch-first priority. Deadlock is checked as an invariant: while work remains, some stage, port, list or engine must be able to move when every slice and memory is ready and answering. That invariant cannot see a loop that keeps moving, so the two-entry run also checks completion as a liveness property, from every reachable state.

It leaves out credits, donor mode, reads, B records and the outstanding limits, which three entries never reach. The port holds only its two stages, not the four-entry queue behind them. Memory is always ready. TCAM and tag-table lookups are reduced to the line's epoch bit. A NACK is always applied at the latest cycle that the specification allows.

The model is run at two sizes:

- Three entries, three writes and one slice that C4 may choose. The DR1 and review case (a) situations fit (one write issued, one in the port stage, one queued), and so does a chain of three with a stash parked behind its own parked predecessor, but no index is reused and the other channel is always memory.
- Two entries, three writes and both slices, with the liveness check. The third write reuses an index, which the retirement forwarding needs, and a predecessor can sit on the other slice.

Three entries with both slices did not finish within the budget (6.96 million states after 288 s on two threads, with the queue still growing), and neither did three entries with four writes before the engines were added (over 9 million states after 300 s). The liveness pass raised the two-entry run from 28 s to 113 s, so the three-entry run leaves it off (``COMPLETION_CHECK``).

Results
-------

These figures are from ``make model MODEL_THREADS=2`` with rumur v2025.02.02 (Debian package 2025.02.02-1). Both cover properties were hit in every run.

=========================== ======= ====== ====== ========= =========== ======== ==========
model                       entries writes slices states    rules fired time (s) result
=========================== ======= ====== ====== ========= =========== ======== ==========
bss_nack_exchange           3       3      2      1,034,720 3,408,598   33       no error
bss_tracker_pipeline        3       3      1      2,460,018 3,921,200   123      no error
bss_tracker_pipeline_e2     2       3      2      706,056   1,093,104   113      no error
=========================== ======= ====== ====== ========= =========== ======== ==========

Counterexamples found
---------------------

The first run of the message model failed. Write A (ID 0, line 0) went to memory and write B (ID 0, line 0) was decided for slice 0 and parked behind it. A's B response came back, a commit shrank the partition, and B then joined the slice 0 list and was issued with its old way mask. The shrink had only blocked listed stashes. The fix, now in both models, blocks parked stashes and the decision that leaves C4 in the commit cycle as well.

The narrower drain rule, which leaves a stash parked behind a predecessor bound for its own slice, gave no counterexample in either model, so it added no test.

We also planted faults in copies of the current models outside the repository. In the table, e3 is the three-entry pipeline run and e2 the two-entry one. Each of these faults was found:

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

The counterexample and the planted faults of the first runs gave these directed tests:

- Case (a). Three writes with one ID and one line are stashed to slice 0. Slice 0 NACKs the first while the second is valid in C8 with ready low. Expected: the second goes out with restart 0 and is NACKed, nothing else is picked for slice 0 until its NACK has been applied, and the first two land in memory in order before the third reaches any channel.
- No pause. Writes A (ID 0, line 0) and B (ID 0, line 1) are stashed to slice 1 and both NACKed. C (ID 0, line 1) is decided for slice 1 after A's NACK is applied but before B's. Expected: C is not sent until B's NACK has been applied, and A, B and C land in order.
- Drain. Write A is stashed to slice 1 and write B (other ID, same line) is decided for slice 0 and parks. A commit without a shrink follows. Expected: B is redirected to memory a few cycles after the commit, with its credit returned and the fallback counter incremented, unless A has landed first, in which case B may go to slice 0.
- Forwarding. With two free entries, the ACK of the youngest write of an ID is applied in the cycle that the next write of that ID is in C1. Expected: the new write does not wait, and the freed index is reused by the following write with no hang.
- Lock. A W handshake falls in the commit cycle, then software writes the shadow bank at once. Expected: PSLVERR, because the line counts in the old epoch from C0.
- Shrink of a parked stash. A stash parks behind a memory write to its line, and a shrinking commit arrives while it is parked. Expected: it is written to memory.

Rules the specification must state
----------------------------------

Building the models forced these decisions:

- A request in C7 or C8 counts as issued. A shrink does not recall it, and after a NACK it stays valid with restart 0. The restart bit is set only at the pick.
- After a NACK the port picks nothing until every request sent or picked before the NACK has been answered and the last response has been applied in the tracker. The next pick carries restart = 1.
- A slice returns a credit only for a stash it ACKed. The SSU returns the credit of a NACKed or redirected stash itself.
- A shrink blocks every old-epoch stash of the partition not yet picked: parked, listed, and the one leaving C4 in the commit cycle. No slice is picked in the commit cycle, and a memory pick in that cycle counts as issued.
- While the old bank is locked, every old-epoch stash that waits for a predecessor bound for another channel is redirected to memory, including one parked before the commit. A stash whose predecessors are all bound for its own slice is left to join its list, even while one of them is still parked. The redirect is decided when it is applied, not at the commit, so a stash whose predecessor lands first joins its own slice instead. Either outcome is correct.
- The held bit is sticky and is set by a failed check at the C5 join, a NACK, a redirect or a head going back to parking. Going back to parking must count as leaving. A lookup of the predecessor's channel at pick time is not enough, because a re-parked predecessor can rejoin the same list behind its successor.
- A join at C5, a NACK reissue or a redirect reads each predecessor's state through its index, which is valid while the wait bit is set. A predecessor that leaves in the same cycle marks the joining entry.
- A parked entry joins its list when each predecessor has landed or is listed or issued on the same channel. A predecessor parked for the same channel does not count, because it would join behind its successor.
- Several entries can join the memory list in one cycle (NACK reissues, a redirect, an unparked entry and the C5 line). No two of them are ever ordered against each other, so the append order among them is free.
- A write whose W handshake is in the commit cycle takes the old epoch, and it is counted in that epoch from C0.
- A slice ACK is applied in the tracker one cycle after it arrives and a NACK one cycle later.
- Two writes of one chain never land in the same cycle on different channels. The models count that as an order violation.
