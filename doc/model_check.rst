Model checking of the ordering and replay rules
===============================================

We checked the slice NACK exchange and the write tracker pipeline in Murphi before the tracker and slice port RTL was written. Both models are in ``dv/murphi`` and run with ``make model``. The target is not part of CI. It generates each verifier with rumur, compiles it with ``gcc -O2 -mcx16`` in ``build/murphi`` and fails when a model reports an error or runs past 300 s. Idle fields (free entries, empty queue slots, ports with nothing valid) are undefined, so they do not multiply the state count.

Both models check the same properties:

- Every accepted write lands exactly once, in a slice (at its ACK) or in memory (at its AW handshake, because the memory controller completes writes in issue order).
- A write never lands before an older write with the same AXI ID or the same line, on any channel.
- The old bank is never free for software while a line of its epoch is in flight, so every decision reads one epoch's tables.
- No reachable state has work left and nothing able to move.

A response that the receiving side does not expect (nothing outstanding, wrong tag, an entry not issued on that port, a credit return to a zero count) is an error in both models.

Message model
-------------

``bss_nack_exchange.m`` has the SSU, two slices and memory as agents exchanging messages over ordered channels. Three writes are accepted in order, each with a free choice of AXI ID (two), line (two) and target (slice 0, slice 1 or memory). A slice answers its oldest request with ACK or NACK, keeps the go-back-N window and returns credits on its own port at any later time. The SSU keeps the three issue lists, parking, the one-deep port output stage, the pause after a NACK, the restart bit, credit accounting with a limit of two stashes per slice, NACK reissue to memory and one commit at any point, with or without a shrink of the partition.

Two extra invariants are checked here. The stash credits held by the SSU must equal the stashes that hold a credit plus the credits a slice has not yet returned. While the old bank is locked, no old-epoch stash may be parked. Deadlock freedom is checked as a liveness property, so from every reachable state the run can still finish with every write retired and every credit returned.

It has a single partition and leaves out donor mode, reads, B-response records and the error log. Slices always follow the protocol, so the SSU's tolerance of slice protocol errors is not checked.

Pipeline model
--------------

``bss_tracker_pipeline.m`` advances the tracker one clock at a time. Each cycle first fixes what the slices and memory do (answer, ready, B), then the ingress input, the C4 decision, the egress pick and a commit. It contains:

- the C0 handshake with the in-flight count of its epoch, and the C1 compare against per-entry ID and line tail bits, with retirements of the same cycle forwarded into the link
- the C2 to C5 stages, the decision at C4 and the join or park at C5 with the bypass pick to an empty list
- per-entry wait bits cleared by retire events, and a sticky bit that marks a predecessor leaving the list the entry is on
- three FIFO issue lists, one pick per cycle over eligible heads, and C6 and C7 port stages (request valid two cycles after the pick)
- in-order slice responses registered for one cycle before the tracker applies them, the go-back-N window and the port pause
- NACK reissue, the shrink and drain redirects (one redirect per cycle), retirement and the old-bank lock

The pick is a free choice among eligible channels, which covers round-robin and the old-epoch-first priority. Deadlock is checked as an invariant: while work remains, some stage, port, list or parked entry must be able to move when every slice and memory is ready and answering. It leaves out credits, donor mode, reads, B records and the outstanding limits, which three entries never reach. Memory is always ready. TCAM and tag-table lookups are reduced to the line's epoch bit.

The model is run at two sizes, because three entries with four writes did not finish within the budget (over 9 million states after 300 s). At three entries and three writes the DR1 and review case (a) situations fit (one write issued, one in the port stage, one queued), but no index is reused. At two entries the third write reuses an index, which the retirement forwarding needs.

Results
-------

The runs were made on an 8-thread machine with rumur v2025.02.02.

============================== ======= ======= ========= ========== ==========
model                          entries writes  states    time (s)   result
============================== ======= ======= ========= ========== ==========
bss_nack_exchange              3       3       955,468   30         no error
bss_tracker_pipeline           3       3       5,147,912 188        no error
bss_tracker_pipeline (e2)      2       3       523,924   20         no error
============================== ======= ======= ========= ========== ==========

The pipeline model at three entries takes most of the budget. On a machine with fewer cores it can run past 300 s, and then the size must be cut again.

Counterexamples found
---------------------

The first run of the message model failed. Write A (ID 0, line 0) went to memory and write B (ID 0, line 0) was decided for slice 0 and parked behind it. A's B response came back, a commit shrank the partition, and B then joined the slice 0 list and was issued with its old way mask. The shrink had only blocked listed stashes. The fix, now in both models, blocks parked stashes and the decision that leaves C4 in the commit cycle as well.

We also planted faults in copies of the models outside the repository. Each was found:

==================================================== =================== ======================================================
planted fault                                        model               outcome
==================================================== =================== ======================================================
no pause after a NACK                                both                same-ID write ACKed ahead of two NACKed older writes
pause waits only for requests already sent           pipeline            case (a): queued write overtakes the one held in C7
drain redirect skips stashes parked before commit    message             old-epoch stash parked while the old bank is locked
no forwarding of a retirement in the compare cycle   pipeline (e2)       deadlock, entry waits on a freed index
old-epoch count started at C1 instead of C0          pipeline (e2)       old bank unlocked with an old-epoch line in C1
==================================================== =================== ======================================================

The traces give these directed tests:

- Case (a). Three writes with one ID and one line are stashed to slice 0. Slice 0 NACKs the first while the second is valid in C7 with ready low. Expected: the second goes out with restart 0 and is NACKed, nothing else is picked for slice 0 until its NACK has been applied, and the first two land in memory in order before the third reaches any channel.
- No pause. Writes A (ID 0, line 0) and B (ID 0, line 1) are stashed to slice 1 and both NACKed. C (ID 0, line 1) is decided for slice 1 after A's NACK is applied but before B's. Expected: C is not sent until B's NACK has been applied, and A, B and C land in order.
- Drain. Write A is stashed to slice 1 and write B (other ID, same line) is decided for slice 0 and parks. A commit without a shrink follows. Expected: B is redirected to memory at the commit, with its credit returned and the fallback counter incremented.
- Forwarding. With two free entries, the ACK of the youngest write of an ID is applied in the cycle that the next write of that ID is in C1. Expected: the new write does not wait, and the freed index is reused by the following write with no hang.
- Lock. A W handshake falls in the commit cycle, then software writes the shadow bank at once. Expected: PSLVERR, because the line counts in the old epoch from C0.
- Shrink of a parked stash. A stash parks behind a memory write to its line, and a shrinking commit arrives while it is parked. Expected: it is written to memory.

Rules the specification must state
----------------------------------

Building the models forced these decisions:

- A request in C6 or C7 counts as issued. A shrink does not recall it, and after a NACK it stays valid with restart 0. The restart bit is set only at the pick.
- After a NACK the port picks nothing until every request sent or picked before the NACK has been answered and the last response has been applied in the tracker. The next pick carries restart = 1.
- A slice returns a credit only for a stash it ACKed. The SSU returns the credit of a NACKed or redirected stash itself.
- A shrink blocks every old-epoch stash of the partition not yet picked: parked, listed, and the one leaving C4 in the commit cycle. A line picked in the commit cycle counts as issued.
- While the old bank is locked, every old-epoch stash that waits for a predecessor bound for another channel is redirected to memory, including one parked before the commit. A stash whose predecessors are all bound for its own slice is left to join its list, even while one of them is still parked. The message model redirects every parked old-epoch stash, which is stricter.
- The bit that marks a predecessor leaving is sticky and is set by a NACK, a redirect or a head going back to parking. Going back to parking must count as leaving. A lookup of the predecessor's channel at pick time is not enough, because a re-parked predecessor can rejoin the same list behind its successor.
- A join at C5, a NACK reissue or a redirect reads each predecessor's state through its index, which is valid while the wait bit is set. A predecessor that leaves in the same cycle marks the joining entry.
- A parked entry joins its list only when all its wait bits have cleared.
- Several entries can join the memory list in one cycle (NACK reissues, a redirect, unparked entries and the C5 line). No two of them are ever ordered against each other, so the append order among them is free.
- A write whose W handshake is in the commit cycle takes the old epoch, and it is counted in that epoch from C0.
- A slice response is applied in the tracker one cycle after it arrives.
- Two writes of one chain never land in the same cycle on different channels. The models count that as an order violation.
