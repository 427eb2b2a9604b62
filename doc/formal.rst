Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least often: order through the queues, fairness of the round-robin arbiter, exact credit counts, the error-log balance and the NACK pause of the slice port. Every property sits in a formal checker (``rtl/checkers/<module>_formal_checker.sv``) as a concurrent assertion. The same checker is bound into the design through ``rtl/bss_sim.f``, so every simulation runs these assertions as well.

The proofs read the RTL through ``read_slang``, which takes a clocked ``assert property`` of a single expression. The checkers are therefore written with ``!a || b`` instead of implications, and they keep their own history in flops instead of using ``$past``.

Running
-------

``make formal`` runs every ``formal/<name>.sby`` with all its tasks, eight at a time, and fails on any task that does not end in PASS. A failed, undecided or timed-out proof fails the target. Each proof has a harness in ``formal/`` that resets the design in the first cycle and states the assumptions about its neighbours. The results and counterexample traces are left in ``build/formal/``.

Results
-------

Full proofs hold for every reachable state. Bounded proofs hold for every input sequence of the stated number of cycles from reset. Times are wall-clock times of the tasks in one ``make formal`` run on 8 cores, which took 71 seconds in all.

=================== ============================= ========================== ===============
unit                size                          method                     time
=================== ============================= ========================== ===============
bss_fifo            DEPTH 3, 4 and 8, WIDTH 2     full, PDR                  1 to 25 s
bss_rr_arbiter      NUM 4 and 17                  full, PDR                  1 to 11 s
bss_credit_tracker  three pairs, full size        full, k-induction (k = 3)  54 to 69 s
bss_event_log       full size                     full, k-induction (k = 6)  61 s
bss_slice_port      full size                     bounded, 15 cycles, BMC    27 s
bss_burst_record    8 records, AWID 0 and 1       full, k-induction (k = 2)  88 to 122 s
bss_burst_record    the same, wait bound          bounded, 15 cycles, BMC    75 to 97 s
=================== ============================= ========================== ===============

Properties
----------

bss_fifo. The checker keeps its own shift-register copy of the queue.

- The head is the oldest entry not yet popped, so nothing is lost, repeated or overtaken.
- The count equals the model's count, no entry is taken while full, and the output is valid exactly while the model holds an entry.
- The write pointer leads the read pointer by the count. This holds the induction of the units around a FIFO.

bss_rr_arbiter.

- A requester that keeps its request up sees at most NUM-1 grants to others before its own.
- A grant is one-hot, is a subset of the requests, and is given whenever any request is up.

bss_credit_tracker.

- Every used count moves by exactly its consume and its returns of the cycle, with returns applied one cycle after they are offered. A consume and a return in one cycle both apply. Returns beyond the count are dropped, so a count never goes below zero.
- A consume never leaves a count above the limit it was checked against.
- A credit-port return to an empty pair raises exactly one underflow event, unless a consume meets it.

bss_event_log.

- Every cycle, the errors raised two cycles earlier equal the entries logged plus the growth of LOST, with LOST saturating at 0xFFFF and restarting from zero at a clear.
- One error is logged whenever any is raised and the log is not full, and an error that enters an empty log is the one of the lowest source.
- The level never exceeds 16.

bss_slice_port. The checker counts picks, sends and answers at the port's pins.

- After a NACK, no new request is valid until every request sent or picked before the NACK has been answered. A pick in the cycle after the NACK counts as picked before it, because the tracker chose it while ready was still high.
- ``restart`` is 1 on the first new request after a NACK and 0 on every other request.
- Every ACK and NACK event names the oldest unanswered request, in the order the requests were sent.
- At most four picks wait in the port, and at most 32 requests are outstanding.
- ``sp_trk_ready`` is high again three cycles after the port has emptied.

bss_burst_record. The checker keeps every pending record, its AWID and its age rank from the pins. It follows one record, which the proof picks as a free constant (a flop that is never reset or loaded). Simulation follows every record.

- A pending record is never allocated again.
- A record sends its B only while it is pending, so it sends at most one per allocation.
- The B comes only after every line of the burst has retired.
- No B of a record comes while an earlier record of the same AWID still waits for its B.
- BID is the burst's AWID and BRESP is the worst response of its lines.
- Once a record has retired every line and no earlier record of its AWID waits, its B is accepted within ``MAX_WAIT`` cycles in which BREADY is high or BVALID is low. This is 7 in the proof and 131 in simulation.

The induction rests on invariants in the same checker, which tie the state of the records to what the pins have shown. The proof task removes only the wait bound, and the bound task checks every property to 15 cycles.

- A record is pending in the design exactly when the pins have allocated it and not yet accepted its B, except in the cycle after its allocation, when it is set up. The offered free record is not pending, and every pending record is older than the one being set up.
- A pending record holds its burst's AWID, and it is done exactly when its count has run out. The followed record's count and response match the lines and responses seen at the pins.
- A pending record that no longer waits for its pick sits in exactly one of the pick register, the skid entry and the B output. A record there is done and carries its own ID and response.
- The tail flag marks the youngest pending record of each AWID. Pending records have distinct age ranks, each below their number.
- An older record of the same AWID sits in a slot that goes out earlier. A waiting record that is not blocked has no older record of its AWID still waiting. A blocked record's predecessor waits, has the same AWID and is older, and no pending record of that AWID lies between the two.
- In the harness, a record's count equals the lines it still owes, taken or not, so a done record gets no retirement.

Simulation checks the pairwise invariants for one record a cycle, in turn, against all others, which keeps the 128-record checker fast.


- Credit tracker: a consume is made only on a pair whose available output is high, as classify does.
- Slice port: a pick arrives only in the cycle after ``sp_trk_ready`` was high, and the tracker holds at most 32 picks per port until their responses are resolved. The slice side is free, protocol errors included.
- Event log: every raised error carries a cause.
- Burst record: a burst is allocated only while a free record is offered, with AWID 0 or 1 and one or two lines, and while fewer than four records wait for their B. Its other beat follows before the next burst starts. A line retires once, no earlier than the cycle after its beat, with a response other than EXOKAY. BREADY is free.

Limits
------

- The FIFO order is proved at depths 3, 4 and 8. The event log's 16-entry FIFO and the 32-entry and 64-entry outstanding FIFOs are not proved at their own size, because a PDR run at depth 16 took 3.5 minutes.
- The arbiter is not proved at NUM 128 (write tracker). PDR did not finish in 10 minutes.
- A proof over all 512 credit pairs at once took 9 minutes, so each task checks one fixed pair (slice 0 partition 0, slice 6 partition 19, slice 15 partition 31). The pairs are built by one generate loop, and simulation checks all of them.
- In the event log proof the FIFO's model checks are removed, because the shift-register model does not hold under induction. The FIFO's own proof covers them.
- The slice port proof is bounded at 15 cycles, which reaches a NACK with several requests in the port, the drain and the restart, but not 32 outstanding requests. k-induction at depth 6 found unreachable states and does not prove it.
- The burst record is proved with 8 records instead of 128 (``RECORDS``). The wait bound is checked only to 15 cycles from reset. Its induction would need the checker to rank every record against the round-robin pointer, which it does not do, and PDR on the wait bound alone, with the other properties taken as assumptions, did not finish in 7 minutes. The depth is enough for the longest wait that the harness allows: with at most four records pending, the followed record can be ready behind three others and a full B path, which four allocations and their retirements set up within the first 8 cycles, and its 7-cycle wait then ends by step 15. The depth does not reach every placement of four pending records among the eight, because a record is freed only about five cycles after it is taken. Simulation checks the bound, at 131 cycles, on every record of every test.
- The record does not see the W beats, so the rule that a B waits for the burst's last beat rests on the harness, which retires a line only after its beat.

Planted faults
--------------

Each proof was run on a copy of the RTL with one fault, using its own ``.sby`` file. Every fault made the proof fail.

=================== ====================================================================== =======================================
unit                fault                                                                  result
=================== ====================================================================== =======================================
bss_fifo            ``in_ready`` high when full                                            head check fails at step 7
bss_fifo            read data taken at the write pointer                                   head check fails at step 5
bss_fifo            read pointer wraps to the last slot                                    head check fails at step 7
bss_rr_arbiter      pointer set above the winner only                                      fairness fails at step 6
bss_credit_tracker  returns ignored in a consume cycle                                     induction fails, BMC fails at step 4
bss_event_log       lost count takes ``fifo_ready`` instead of the push                    balance fails at step 3
bss_event_log       pick of every source but the lowest                                    logged check fails at step 4
bss_slice_port      pause ends without waiting for outstanding answers                     pause check fails at step 10
bss_slice_port      ``restart`` set on a pick during the pause                             restart check fails at step 7
bss_slice_port      NACK event names the response tag instead of the oldest                order check fails at step 6
bss_burst_record    B pick ignores whether every line has retired                          slot check fails at step 6
bss_burst_record    B pick ignores the predecessor link                                    order check fails at step 7
bss_burst_record    second retirement of a cycle left out of BRESP                         lane check fails at step 5
bss_burst_record    successor released by any pick, not only its predecessor's             order check fails at step 8
bss_burst_record    free search does not skip the record being set up                      free offer check fails at step 5
bss_burst_record    setup blocks on a predecessor picked in the setup cycle                order check fails at step 6
bss_burst_record    ``MAX_WAIT`` of 2 instead of 7, on the unchanged RTL                   bound check fails at step 9
=================== ====================================================================== =======================================

The burst-record steps are those of the bound task, where an invariant fails first. The induction of the proof task fails on each of its six RTL faults as well. The ``MAX_WAIT`` change leaves the proof task passing, because that task does not check the wait bound.
