Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least often: order through the queues, fairness of the round-robin arbiter, exact credit counts, the error-log balance, the NACK pause of the slice port, ownership and order in the write tracker, the tag-table SECDED code at full width, the regulator's bank and token counts, the order in which the ingress arbiter lets the two ports' lines and the read gates' ARs into C0, the scope and rule applicability of the scope match at full width, and the order per memory ID of the memory master's read table.

Most properties sit in a formal checker (``rtl/checkers/<module>_formal_checker.sv``) as concurrent assertions. Its bind file (``rtl/checkers/<module>_formal_bind.sv``) is listed in ``rtl/bss_sim.f``, so every simulation runs these assertions as well. Three proofs bind the same checker through a file of their own in ``formal/``, which sets the proof's sizes and bounds: the burst record follows one record, the credit tracker watches one pair, and the write tracker takes the proof's response, landing and report bounds and its deep checks. The codec has no formal checker. Its properties sit in the harness, which also runs the simulation decode checker on each of its decoders.

Each proof has a harness in ``formal/``, which holds the assumptions. Five harnesses besides the codec's also hold assertions, which run only in the proof:

- Induction invariants that name the unit's internal registers, in the slice port, write tracker and ingress arbiter harnesses.
- Invariants that tie harness state to the unit, namely the lines each burst record still owes and the regulator's copies of its own bank, its registered next bank and its registered settings.
- The write tracker harness's check that its environment makes every cycle count.

Other induction invariants sit in the formal checker and run in simulation as well, because their bind hands the checker the unit's registers. These are the burst record's invariants, which tie the records to what the pins have shown, and the regulator's, which tie its registered settings and the empty flag it picks to its inputs and counts.

The proofs read the RTL through ``read_slang``, which takes a clocked ``assert property`` of a single expression. The checkers are therefore written with ``!a || b`` instead of implications, and they keep their own history in flops instead of using ``$past``. The scope match also has a simulation checker (``rtl/checkers/bss_scope_match_checker.sv``) that states the same properties with implications.

Running
-------

``make formal`` runs every ``formal/<name>.sby`` with all its tasks, ``JOBS`` files at a time, and fails on any task that does not end in PASS. A failed, undecided or timed-out proof fails the target. Every harness resets the design in the first cycle and states the assumptions about its neighbours. Steps count from that cycle, step 0. The event log, the slice port, the ingress arbiter and the write tracker (and the reconfiguration unit in the tracker harness) each leave reset on a reset flop of their own a cycle after ``rst_n`` rises, so with one reset cycle they are first out of reset at step 2. Their neighbours in the block leave reset on the same edge, so the ingress arbiter and write tracker harnesses run their own flops, assumptions and covers on the unit's reset (``u_dut.rst_unit_n``). Their assertions are checked whenever ``rst_n`` is high. The results and counterexample traces are left in ``build/formal/``.

Results
-------

Full proofs hold for every reachable state. Bounded proofs hold for every input sequence of the stated number of cycles from reset. Times are wall-clock times from one ``make formal FORMAL_JOBS=1`` run on a shared machine, in which the files run one after another and the tasks of one file side by side. That run took 4 minutes in all, with one other proof job running on the machine. The regulator rows come from ``make formal FORMAL_PROOFS=bss_bw_regulator FORMAL_JOBS=1`` on the unit with signed counts and takes of 1 to 64 lines, which took 157 s and 345 s of processor time in all with a load average near 7 on the eight cores, against the limit of 2,400 s per file in the Makefile. The ``prove`` task closes at depth 2 with the harness invariants on the registered next bank and settings. Without them it needed depth 3, at which the task alone took 291 s of processor time, and at depth 2 it failed on the counts. The scope match rows come from a run of that file alone (``make formal FORMAL_PROOFS=bss_scope_match FORMAL_JOBS=1``), which took 85 s in all with a load average near 13 on the eight cores while the top-level testbench was being built. The credit tracker rows come from a run of that file alone (``make formal FORMAL_PROOFS=bss_credit_tracker FORMAL_JOBS=1``) after its selects became one-hot, which took 2 minutes in all while a synthesis of the classify path ran on the same cores. The burst-record rows come from a run of that file alone, and so does the codec row (``make formal FORMAL_PROOFS=bss_ecc``). The read table rows come from a run of that file alone (``make formal FORMAL_PROOFS=bss_read_table FORMAL_JOBS=1``) on the table with a tail compare per port and the registered new-head flag, and with two ports offering reads in the harness. The run was held to one core, so its two tasks ran one after the other, with a load average near 4 on the eight cores. The rows give the solver time of each task, from the start of its engine to its result, and the PDR task took 260 s of processor time. The event log, slice port, ingress arbiter and write tracker rows come from one ``make formal FORMAL_JOBS=2`` run of every file, two files at a time, with a load average between 7 and 14 on the eight cores. They give the elapsed time of each task from its log. That run took 26 minutes in all, and its longest files were the read table (866 s) and the write tracker (539 s), against the limit of 2,400 s per file.

=================== ============================= ========================== ===============
unit                size                          method                     time
=================== ============================= ========================== ===============
bss_fifo            DEPTH 3, 4 and 8, WIDTH 2     full, PDR                  1 to 13 s
bss_rr_arbiter      NUM 4 and 17                  full, PDR                  1 to 5 s
bss_credit_tracker  three pairs, full size        full, k-induction (k = 3)  86 to 117 s
bss_event_log       full size                     full, k-induction (k = 6)  190 s
bss_slice_port      full size                     full, k-induction (k = 6)  23 s
bss_slice_port      full size                     bounded, 16 cycles, BMC    37 s
bss_slice_port      full size                     cover, 15 cycles           8 s
bss_burst_record    8 records, AWID 0 and 1       full, k-induction (k = 2)  88 to 122 s
bss_burst_record    the same, wait bound          bounded, 15 cycles, BMC    75 to 97 s
bss_write_tracker   4 entries, 2 slices           full, k-induction (k = 8)  329 s
bss_write_tracker   4 entries, 2 slices           cover, 22 cycles           134 s
bss_write_tracker   4 entries, 2 slices, 3 lines  bounded, 22 cycles, BMC    86 s
bss_write_tracker   4 entries, 2 slices           bounded, 46 cycles, BMC    538 s
bss_write_tracker   4 entries, 2 lines, NACKs     bounded, 25 cycles, BMC    164 s
bss_ecc_decode      39-bit word, with encoder     full, k-induction (k = 2)  24 s
bss_bw_regulator    full size, PERIOD 0 or 1      full, k-induction (k = 2)  156 s
bss_bw_regulator    full size, any settings       bounded, 6 cycles, BMC     105 s
bss_bw_regulator    the same, any take            bounded, 6 cycles, BMC     96 s
bss_ingress_arb     two ports, full width         full, k-induction (k = 3)  10 s
bss_ingress_arb     two ports, full width         cover, 7 cycles            3 s
bss_scope_match     full size, both banks         full, k-induction (k = 4)  84 s
bss_scope_match     full size, both banks         cover, 4 cycles            79 s
bss_read_table      4 entries, 2-bit IDs          full, PDR                  272 s
bss_read_table      8 entries, 2-bit IDs          bounded, 10 cycles, BMC    11 s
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


bss_write_tracker. The checker keeps its own record of every entry from the pins: the C1 line, the decision, the picks delivered to each port, the responses, and the unlanded older entries of the same port and AXI ID and of the same line address. It takes only the retire report and the redirect of an entry from the tracker, because neither names an entry at the pins. Simulation runs the checker on the full-size tracker.

- Nothing is lost or duplicated. At most one pick is delivered per cycle. A pick names an allocated, decided entry that is neither outstanding at a port nor landed, so an entry is on one channel at a time. A slice pick goes to the slice of the decision and never after a NACK or redirect, and a memory pick is a memory decision, a NACK or a redirect. A response names an entry outstanding on that channel, so every entry lands exactly once. The retire report comes only for a landed entry, once, on the port of that entry, with the events at the pins two per cycle at most, and within ``ENTRIES/2 + 2`` cycles of the landing in the proof. Simulation checks ``ENTRIES + 2`` cycles, because two entries are reported per cycle while at most one line enters C0, so at full size a landed entry can wait for about as many reports as there are entries. A line is allocated only into a free entry, and the free index names a free entry.
- Order. When a pick is delivered on a channel, every unlanded older entry of its ID or its line is already outstanding on that same channel. When an entry lands, no older entry of its ID or line is unlanded. Both hold through NACK reissue, redirects and shrink, because the memory channel is checked like the slices.
- Ownership. The state of every entry matches the events seen at the pins (free, waiting for its decision, parked or listed on its bound channel, issued, retired). Every channel list, walked from its head, is one chain that ends at its tail and holds exactly the listed entries of that channel, so no entry is on two lists.
- Epochs. No old-epoch stash of a shrunk partition, or of a port that NACKed while the bank is locked, reaches a slice port from the cycle after the commit pulse until the lock clears (``formal_no_drained_stash`` covers the port). The in-flight count of each bank equals the lines of that epoch accepted and not yet final, held lines included, a stash until its ACK and a memory write until it is delivered to the memory port, so the old bank is released only when no old-epoch line can still reach a slice or read a table.
- Every decision comes exactly four cycles after its C1 line.
- Progress. In the ``progress`` task, every line whose C1 comes by step 5 lands within 13 cycles of its C1 line (``formal_land_within_bound`` with ``LAND_BOUND`` 13). The checker counts the cycles after the C1 cycle, so the landing response comes at most 14 cycles after the C1 line. The ``traffic`` task, in which lines keep coming, checks a bound of 34 cycles for every line whose C1 comes by step 8. The ``nack_commit`` task, with NACKs and a commit, checks a bound of 17 cycles for every line whose C1 comes by step 4. The harness asserts that its environment makes every cycle count (``formal_progress_every_cycle``), so the bound is in plain cycles.

The harness proves with these a set of invariants that let the induction close: the predecessor links name the youngest unlanded older entry of their kind and their placement flags are right, a listed entry that is not held has its nearest predecessors ahead of it on its channel, the port queues follow the issued entries in go-back-N order, and the scheduler's held and pickable bits of every list head, its copy of the round-robin pointer, the outstanding counts, the free index and the decision pipeline agree with the entries. The acceptance order kept by the checker is itself checked (``DEEP_CHECKS``) only in the proof, because it costs a cube of the entry count per cycle. The cover task shows that the proof reaches two lines accepted in one cycle (step 3), a held old-epoch line entering C0 after a commit (step 4), a full tracker (step 9), a restart request that is ACKed (step 16), a redirected stash written to memory (step 19), and two NACKed lines of one chain written to memory in order (step 19). The induction proof holds in every reachable state, so these steps only show that the harness allows the cases.

bss_ecc_encode and bss_ecc_decode. The harness encodes a free entry, flips one or two bits of its word at free positions, and decodes the clean and the flipped words. A fourth decoder takes a free word of its own, and two more take the all-zero and the all-one word, which a macro stuck at 0 or at 1 reads. Every input is free in every step, so each property below holds for all 2^32 entries, all 39 positions and all 741 pairs of distinct positions.

- The word of entry 0 is 0x03_0000_0000, the word that the reset sweep stores.
- A clean word decodes to its entry with neither ``corrected`` nor ``uncorrectable``.
- A word with one bit flipped, data or check, decodes to the entry with ``corrected`` set and ``uncorrectable`` clear.
- A word with two distinct bits flipped has ``uncorrectable`` set and ``corrected`` clear.
- The all-zero and the all-one words have ``uncorrectable`` set and ``corrected`` clear, and pass their stored entry through.

These properties sit in the harness, because they need the free entry and flips or a fixed word.

The decode checker (``rtl/checkers/bss_ecc_decode_checker.sv``) runs on all four decoders. It holds the masks of C0 to C6 and the inversion of C0 and C1 typed from the specification, not the package constants that the encoder and decoder share, and recomputes the syndrome. A zero syndrome must give the stored entry and no flag, a syndrome equal to one column must give the stored word with that bit flipped and ``corrected`` alone, and any other syndrome must give ``uncorrectable`` alone. The all-zero word must give syndrome 0x03 and the all-one word 0x75, both uncorrectable. On the free word this proves the decode rule of the specification for every 39-bit word, three or more flips included. On the encoder's word it proves that every encoded word is a codeword under the specification's masks, so a fault in the shared table that keeps the code consistent still fails. Simulation binds the same checker to every macro decoder of the tag table, clocked by the table, and the codec's unit testbench runs it as well.

bss_ingress_arb. The checker keeps a shadow of acceptance order (``rtl/checkers/bss_ingress_arb_shadow.sv``), which the simulation checker shares. Every accepted line gets a sequence number from a count of accepted lines, and of two lines accepted in one cycle the one of the shadow's own round-robin pointer gets the lower number. A second count holds the number of lines that have entered C0, so the next line to enter is the one whose sequence number equals it. The shadow keeps each held line's beat, word and epoch, and the line it expects in C1. For the ARs it keeps its own read pointer and a flag that records whether an AR entered C0 more recently than a write, and it expects the offered AR of the pointer's gate, or of the only gate offering, to enter when no write candidate wants C0 or a write entered last.

- ``ing_all_take_valid_c0`` is high exactly when ``trk_ing_free_valid`` is high, a line waits or is accepted and no AR enters, and the take index is the free index.
- ``ing_rgt_read_take`` is the shadow's expected AR take. An AR enters only when its gate offers, at most one enters per cycle, and never with a tracker take.
- The C1 register carries ``read`` exactly one cycle after each AR take, never with ``valid`` or the data buffer write, with the AR's slot, span, port, address, ARID, ARUSER, ARPROT and ARCACHE and the epoch that ``ing_cls_next_epoch`` gave in the take cycle. Each take therefore enters its AR exactly once.
- A write candidate that wants C0 and does not enter enters in the next cycle if it still wants C0. An AR offered for three cycles without entering enters in the fourth if still offered.
- The C1 line and the data buffer write come exactly one cycle after the take, with the port that acceptance order names, the taken index, the beat's own fields, the epoch of the acceptance cycle and the beat's own word. Each accepted line therefore enters C0 once, in acceptance order.
- ``arb_ing_hold_empty`` and ``ing_rgt_held_valid`` equal the shadow's held lines, and ``ing_rgt_held_line_addr`` is the held line's address.
- ``ing_rgt_take_held`` names the port whose held line enters, and is zero when a new line enters.
- A held line enters C0 no later than the second cycle with ``trk_ing_free_valid`` high and no AR entering, counted from its first held cycle. A held line that has let one such cycle pass is the oldest line left.
- No port has a held line and a W handshake in one cycle.
- ``ing_cls_next_epoch`` is the epoch of the older held line, else the active bank, and ``ing_trk_accept_valid`` equals the beat valids.
- The shadow's two counts differ by the number of held lines, and exactly one candidate is next whenever any line waits.

bss_bw_regulator. The checker keeps its own regulator's bank, 32 signed token counts and period counter, updated from the pins in the order of the specification (take, switch, refill), in three bits more than the unit's counts so that a wrap in the unit cannot match it. It reads the unit's count as it stands at the start of the cycle (the result with or without the last take, as its registered take bit picks), so the counts are compared directly.

- ``bank`` follows the bank rule: the epoch of the line in C3, else C2, else ``next_bank`` of the previous cycle, a cycle later.
- The unit's registered settings and ``next_bank`` are last cycle's inputs, and the empty flag follows the count and the enables of the registered settings. These close the induction.
- Every count equals the specified count, for disabled partitions as well, never exceeds BURST of the regulator's bank and never falls below -63.
- ``empty``, ``primary_allowed`` and ``donor_allowed`` follow the specified counts (zero or below is empty) and the enables of the regulator's bank.
- In a cycle with no switch and no refill, only the taken partition's count moves, and it moves down by exactly the take's lines. No count rises in such a cycle, so a count never wraps and at most one partition is charged per cycle. The same holds for the empty flags.

bss_scope_match. The checker finds the specified scope by walking the 32 entries of the line's bank from the top down, so the last match it keeps is the lowest-numbered one. It derives each rule's applicability from the rule's class and scope number and that scope, and keeps the scope of the previous cycle's lookup in a flop.

- ``rule_applies_c1`` equals the specified applicability in every cycle, whether or not a lookup is valid. An UNSCOPED rule applies exactly to unscoped lines, an ALL rule to every line, a SCOPE rule to lines whose scope is its number, and a rule of class 3 to none.
- In the cycle after a lookup, ``scope_c2`` names the lowest-numbered valid entry whose masked RID and PASID equal the line's, with that entry's STEER, TAG_BASE and TAG_SIZE. For a line that matches no valid entry it is all zero.
- In the cycle after a cycle without a lookup, ``scope_c2`` has not changed.

Both banks' entries, the line's epoch, RID and PASID, and every rule's class and scope number are free in every cycle, so the proof holds for all of them at full size. No induction invariant is needed, because the checker's history is one cycle of the unit's own inputs. The cover task shows that 4 cycles reach a scope of entry 31 with STEER = WINDOW, a lookup that matches two or more valid entries other than entry 0, an UNSCOPED rule skipped beside SCOPE rules that do and do not apply, and an unscoped line with entries 0 and 31 valid.

bss_read_table. The checker keeps its own record of the held reads from the table's ports: which entries are held, the ID of each, and for every pair of held entries which one was taken first. Its bind covers every read table, so simulation runs it at 128 entries and 9-bit IDs, and the memory master's own checker adds the hint slots, events and drain flag against a shadow of its own. In the memory master the table ends a read in the cycle after its last R beat, and that checker asserts that every registered last beat ends exactly one read.

- A last beat of an ID with a read held ends exactly one entry, and that entry holds the oldest held read of the ID.
- With an end, the table names a successor exactly when another read of the ID stays held, and the successor is the oldest of those. The memory master's hint slots take their head flags from it.
- A new read is made head exactly when no other read of its ID stays held after the cycle's end, and ``new_head`` gives the same answer in the next cycle. A hint slot taken in the previous cycle takes its head flag from ``new_head``.
- The offered free entry is not held, an entry is offered exactly while fewer reads than entries are held, and the room flag for the next cycle agrees with the held entries after the cycle's take and end. With the first property, nothing is lost or duplicated and the table never holds more reads than it has entries.
- Simulation asserts that no last beat comes for an ID with no read held, which the memory side never does. The proof assumes it.

Assumptions
-----------

- Credit tracker: a consume is made only on a pair whose available output is high, as classify does. The harness decodes free binary selects into the one-hot slice, partition and donor inputs, so each has exactly one bit set, as the classify registers have.
- Ingress arbiter: a port hands over a beat only while its ``arb_ing_hold_empty`` is high, and no beat, AR offer or free entry comes while the arbiter is in reset. After a take the tracker offers a different index or none in the next cycle. Beats, words, valids, the AR offers and their fields, the free entry and the active bank are otherwise free in every cycle, and reset may come at any time after the first cycle. A gate may therefore withdraw or change an AR that has not entered, which the read gate never does, so the bounds are proved for more inputs than the block sees.
- Bandwidth regulator: the settings are zero during reset, because the registers reset with the block. The settings of the regulator's bank do not change while it is the regulator's bank, nor in the cycle before the regulator moves to a bank. The harness follows the bank rule itself for this, so the assumption does not rest on the unit's ``bank`` output. A take is made only when the allowed output of its partition is high, except in the ``free_takes`` task, and it charges from 1 to 64 lines. Lines, epochs, ``next_bank``, partitions and the other bank's settings are free. The settings assumption names the bank that the harness's own bank rule gives, so it covers the bank that ``next_bank`` names whenever the regulator moves to it, and it needs nothing more of ``next_bank``.
- Slice port: a pick arrives only in the cycle after ``sp_trk_ready`` was high, and the tracker holds at most 32 picks per port until their responses are resolved. The slice side is free, protocol errors included.
- Event log: every raised error carries a cause.
- Scope match: none. Every input is free from the first cycle after reset.
- Read table: a read is offered only while a free entry is, as the memory master's registered gate ready ensures, and exactly one of the two sources is picked in every cycle, as the read grant does. A last beat comes only for an ID with a read held. The IDs of both sources and the timing of reads and last beats are otherwise free.
- Codec: both flip positions are below 39. They may be equal, and the two-flip property then holds vacuously.
- Burst record: a burst is allocated only while a free record is offered, with AWID 0 or 1 and one or two lines, and while fewer than four records wait for their B. Its other beat follows before the next burst starts. A line retires once, no earlier than the cycle after its beat, with a response other than EXOKAY. BREADY is free.
- Write tracker: each of two ports accepts a line only while it holds none. Accepted lines wait in acceptance order, each in the active bank of its acceptance cycle, and the oldest enters C0 whenever a free index is offered. The C1 line has either port, AXI ID 0 or 1 and line address 0 or 1, whatever port accepted it. Classify decides every line four cycles after C1 for any slice or memory and partition 0 or 1. The reconfiguration unit is the real one, with commits at any time and two partitions whose way masks differ between banks. No line is accepted while the tracker is in reset. Each port answers its delivered picks in order, from the cycle after delivery, and memory with any response but EXOKAY. A slice that NACKs NACKs every later request until the first request sent after its pause, and its ready is low from the NACK event until it is empty and a cycle without a NACK event has passed. Ready is otherwise free.
- Write tracker, ``progress`` task: the ports are always ready outside a NACK pause, and every slice ACK and memory B comes in order, one or two cycles after its pick is delivered. No slice NACKs and no commit is requested. Ingress accepts lines only in the first four cycles after the tracker leaves reset (steps 2 to 5), one per cycle and only when it enters C0 at once. No index is offered in the first of them, so at most three lines are in flight, with their C1 at steps 4 to 6. Lines, IDs, addresses and decisions are otherwise free as in the other tasks. The ``traffic`` task is the same, except that both ports accept lines at any time.
- Write tracker, ``nack_commit`` task: the same ports, except that a slice may NACK any answer, and one commit may be requested at any time, with any way masks, so a partition can shrink. Later commit requests are assumed away. Ingress accepts lines only in the first three cycles after the tracker leaves reset, as in ``progress``, so at most two lines are in flight, with their C1 at steps 4 and 5. The harness logic for this task is a block of its own (``PROGRESS_EVENTS``).

Limits
------

- The FIFO order is proved at depths 3, 4 and 8. The event log's 16-entry FIFO and the 32-entry and 64-entry outstanding FIFOs are not proved at their own size, because a PDR run at depth 16 took 3.5 minutes.
- The arbiter is not proved at NUM 128 (write tracker). PDR did not finish in 10 minutes.
- A proof over all 512 credit pairs at once took 9 minutes, so each task checks one fixed pair (slice 0 partition 0, slice 6 partition 19, slice 15 partition 31). The pairs are built by one generate loop, and simulation checks all of them.
- In the event log proof the FIFO's model checks are removed, because the shift-register model does not hold under induction. The FIFO's own proof covers them.
- The slice port is proved by k-induction at depth 6 with the bitwuzla solver. The induction closes with invariants proved in the harness: the checker's counts and its copy of the sent tags match the request queue, the output register and the 32-entry outstanding FIFO, every request left in the port during a pause is owed, the restart mark only sits in the output register, and the tracker holds at most 32 picks. Without them, PDR had not finished after 15 minutes and k-induction at depths 6 and 12 failed. The bounded run to 16 cycles, 14 of them with the port out of reset, is kept, because the planted faults below were found with it, and a cover task shows that 15 cycles reach a NACK while four picks wait in the port and more than one request is outstanding, and the answer to a restart request, both ACK and NACK. The invariants name the port's registers, so they sit in the harness and run only in the proof.
- The burst record is proved with 8 records instead of 128 (``RECORDS``). The wait bound is checked only to 15 cycles from reset. Its induction would need the checker to rank every record against the round-robin pointer, which it does not do, and PDR on the wait bound alone, with the other properties taken as assumptions, did not finish in 7 minutes. The depth is enough for the longest wait that the harness allows: with at most four records pending, the followed record can be ready behind three others and a full B path, which four allocations and their retirements set up within the first 8 cycles, and its 7-cycle wait then ends by step 15. The depth does not reach every placement of four pending records among the eight, because a record is freed only about five cycles after it is taken. Simulation checks the bound, at 131 cycles, on every record of every test.
- The record does not see the W beats, so the rule that a B waits for the burst's last beat rests on the harness, which retires a line only after its beat.
- The scope match proof runs at depth 4. The assertions are clocked and so checked one step after their inputs, and the base case needs four steps to reach a check of a held scope after reset. At depth 2 the induction passes as well, but its base case then checks no cycle after reset, so the planted faults below gave an undecided result there instead of a trace.
- The codec has no state, so the induction closes at once. The assertions are clocked, which checks them one step after their inputs, so the proof runs to depth 2. With the yices solver the base case at step 1 took 8 minutes, and with bitwuzla the whole proof takes 6 s.
- The regulator's period counter is not at its pins. A counter that differs from the checker's stays hidden while no bucket can take a refill, so the induction with a free period failed at depth 2, and a deeper one would fail the same way. The ``prove`` task therefore holds ``REFILL_PERIOD`` at 0 or 1 in both banks, where a refill comes at the end of every cycle whatever the counter holds. The ``bounded`` task leaves every setting free and checks every property for 6 cycles from reset. A bucket is first enabled by a switch and its count is checked a cycle after a take, so a take of several lines reaches a check only at step 5, and the first planted regulator fault below passed at depth 5. On the unit with one-token takes, step 4 alone once took about 12 minutes on a loaded machine. Refills at longer periods, up to 65,535 cycles, rest on the unit testbench, which checks the flags in every cycle (Bingley-SSU verification, Bandwidth regulator unit testbench).
- The ``free_takes`` task drops the assumption that classify takes only when allowed, with the settings free as in ``bounded``. The specification drops a take of an enabled partition whose count is zero or below, so such a count does not move. The task failed at step 4 on the unit before that rule, where such a take wrapped the count to 4,095, and passes since.
- The write tracker is proved with 4 entries, 2 slices and outstanding limits of 2, with k-induction at depth 8 using the bitwuzla solver. The same task with 8 entries and limits of 4 had not finished after 20 minutes, when it was stopped, and with yices the induction step at depth 8 had not finished after 5 minutes. The full-size tracker runs the same checker in every simulation.
- The landing bound is checked only by BMC. The checker counts from the cycle after C1, and the clocked assertion fails a step after the count passes the bound, so a line with its C1 at step K that misses a bound of L cycles fails at step K + L + 3, and a run to D = K + L + 4 steps covers every line with its C1 by step K. In the ``progress`` environment, every line whose C1 comes by step 5 (K) lands within 13 cycles (L), checked to 22 steps (D). We found L from counterexamples: with a bound of 12 the run fails at step 20 on a line whose C1 came at step 5. The run covers the first two lines but not a third, whose C1 comes at step 6. A run to 23 steps fails at step 22 on such a line, so a third line can take longer than 13 cycles. The task keeps only the landing bound and ``formal_progress_every_cycle``, because the ``prove`` task already proves every other property in every reachable state. With the harness invariants kept, the run took 2.5 minutes to reach step 17 instead of 5 s.
- Lines that keep coming make the bound larger, and the ``traffic`` task checks them with a bound of 34 cycles (L) for lines with C1 up to step 8 (K), to 46 steps (D). A bound of 28 fails at step 38 on a line whose C1 came at step 7. Bounds from 29 to 33 were not tried, so 34 is a bound that holds and not the smallest one. Lines with C1 after step 8 are not checked, because the last steps of this run already take up to a minute each.
- The ``nack_commit`` task adds NACK reissue, a commit, and the shrink and drain redirects to the landing bound. Every line whose C1 comes by step 4 (K) lands within 17 cycles (L), checked to 25 steps (D). A bound of 16 fails at step 23 on a line whose C1 came at step 4. Its slice pick waits out the commit cycle and the pick of the other line, and the slice then NACKs it, so it returns to parking and is written to memory. The run covers the first of its two lines but not the second, whose C1 comes at step 5. A run to 26 steps fails at step 25 on such a line, so the second line can take longer than 17 cycles.
- With three lines (ingress in the first four cycles, K = 5), every line lands within 33 cycles (L), checked to 41 steps (D). Bounds of 13, 18, 21, 22, 26 and 32 cycles fail at steps 19, 24, 28, 29, 33 and 39, each on a line with its C1 at cycle 5 that has not landed by the last step, so 33 is the smallest bound that holds. In the trace for 22 cycles the three lines form one chain and the first two are NACKed in turn. Each NACK costs a pause, a return to parking and a memory round trip before the next line can move. The run for 33 cycles took 442 s by itself on the loaded machine, and the one for 32 cycles took 580 s, of which its last step took 4.5 minutes. This three-line run is not part of ``make formal``. It is the ``nack_commit`` task with ``TAKE_CYCLES`` 4, ``LAND_BOUND`` 33 and depth 41. Added as a task of its own, it ran beside the other tracker tasks, and the tracker file was stopped by the limit of 600 s per file then in force, with that task at step 40, ``traffic`` at step 43 and ``prove`` not finished. These runs were made before the tracker had a reset flop of its own, when it left reset a step earlier, and were not repeated.
- More than three lines with NACKs or a commit, and such lines that keep coming, rest on simulation, where the checker's ``LAND_BOUND`` assertion runs in every test, counting cycles in which the ports are ready and answers come within 128 cycles. Earlier, PDR with a bound of 24 cycles and NACKs and commits allowed had not finished after 15 minutes, nor after 22 minutes with the proved properties and invariants taken as assumptions.
- The simulation bound is ``ENTRIES * (128 + ENTRIES + 18)`` cycles, 35,072 at full size. It comes from an argument, not a proof. A line waits only for older lines of its AXI ID or line address, at most ``ENTRIES - 1`` of them, and a chain that changes channel on every line lands one link at a time. Each link costs the predecessor's answer (128 cycles at most), the unpark choice (at most ``ENTRIES + 2`` choices of other entries, which the tracker's own checker asserts) and 16 cycles of pipeline from the landing back to delivery. The argument leaves out picks held back by the outstanding limits of a port, so the bound catches a hang and a grossly slow path, but not a path that is a few links slow. The earlier bound of 2,048 cycles failed in ``random_bready_few_ids`` (seed 2), which has two AXI IDs and memory B responses about 96 cycles after the write, because a chain of about 64 lines of one ID that changes channel on every line waits about 100 cycles per link.
- The write tracker harness keeps lines to two ports, two AXI IDs and two line addresses, and decisions to partitions 0 and 1. The tracker compares ports, IDs and addresses only for equality, so two values of each give pairs of lines that are ordered by port and ID, by address, by both or by neither. Three lines with three different IDs are not covered.
- At four entries the tracker's payload RAMs are flops inside the RAM wrapper, which read like the macro model. The harness proves that the partition in the decision payload RAM equals the entry's for every decided entry, and so does the partition delivered with a pick. The line payload RAM and the way mask are not checked by the proof, because no property reads them. The unit testbench compares the line address, AWPROT and AWCACHE of every pick, and the partition and way mask of every slice pick, with its own record of each line.
- The ingress arbiter is proved at full size, with both 576-bit words and every beat field free, so no data abstraction is used. The induction closes with invariants in the harness. The first names the arbiter's holding registers, its older-line flag, its round-robin pointer, its read pointer and its turn flag, and ties them to the shadow. Without it the induction at depth 3 fails on the take-held check. The others tie the checker's wait counts to the read pointer and the turn flag. A write passed over leaves the turn with the writes. An AR passed over once lost to a write or to the other gate, an AR passed over twice has the read pointer on its gate, and after three times it has the turn as well. Without them the induction at depth 3 fails on the AR bound. With them the induction passes at depth 2, and the task runs at depth 3. The cover task shows that 7 cycles reach these cases:

- two held lines of which port 1's is older,
- two lines accepted in one cycle with the pointer on port 1,
- a held line that enters on its second free cycle,
- a held epoch that differs from the active bank,
- an AR that takes C0 from a W handshake,
- both gates offering, with gate 1 entering,
- an AR entering on its fourth offered cycle (step 6),
- a write that lost to an AR entering from its holding register,
- an AR entering with a held epoch that differs from the active bank.
- The read table is proved with 4 entries, 2-bit IDs and two sources (``ENTRIES``, ``ID_W``, ``SOURCES``), where PDR finds the invariants itself. At 8 entries PDR had not finished after 11 minutes on an earlier version of the table, so the 8-entry task is a BMC run to 10 cycles, enough to fill the table from reset and end its first reads. A run to 12 cycles, with a load average near 26 on the eight cores, took almost 4 minutes to reach step 11 and was stopped there. The full-size table runs the same checker in every simulation that lists its bind.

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
bss_slice_port      pause ends without waiting for outstanding answers                     pause check fails at step 10 (b)
bss_slice_port      ``restart`` set on a pick during the pause                             restart check fails at step 7
bss_slice_port      NACK event names the response tag instead of the oldest                order check fails at step 6
bss_burst_record    B pick ignores whether every line has retired                          slot check fails at step 6
bss_burst_record    B pick ignores the predecessor link                                    order check fails at step 7
bss_burst_record    second retirement of a cycle left out of BRESP                         lane check fails at step 5
bss_burst_record    successor released by any pick, not only its predecessor's             order check fails at step 8
bss_burst_record    free search does not skip the record being set up                      free offer check fails at step 5
bss_burst_record    setup blocks on a predecessor picked in the setup cycle                order check fails at step 6
bss_burst_record    ``MAX_WAIT`` of 2 instead of 7, on the unchanged RTL                   bound check fails at step 9
bss_write_tracker   egress pick ignores the hold flag of a list head                       induction fails, BMC fails at step 11
bss_write_tracker   a NACK does not move the entry to the memory channel                   induction fails, BMC fails at step 13
bss_write_tracker   hazard CAM matches line predecessors against the ID tails              link check fails at step 7 (a)
bss_write_tracker   memory B counted in the wrong bank (earlier count, at the B)           in-flight check fails at step 12
bss_write_tracker   ``unpark_valid`` held low, so no parked entry joins a list             landing bound fails at step 20 (c)
bss_ecc_decode      ``uncorrectable`` raised for every nonzero syndrome                    one-flip check fails at step 1
bss_ecc_decode      column match stops before entry bit 31                                 checker fails at step 1 (d)
bss_pkg             bit 0 left out of the C3 mask that the encoder and decoder share       checker fails at step 1 (e)
bss_ecc_encode      C0 and C1 left uninverted in both the encoder and the decoder          reset word and checker fail at step 1
bss_ingress_arb     round-robin pointer never moves                                        harness invariant fails at step 2 (f)
bss_ingress_arb     the younger of two held lines goes first                               take-held check fails at step 3 (g)
bss_ingress_arb     a held line enters and clears the other port's holding register        hold check fails at step 4 (g)
bss_ingress_arb     read pointer never moves                                               harness invariant fails at step 2
bss_ingress_arb     turn flag resets to an AR first                                        harness invariant fails at step 2
bss_ingress_arb     an AR on the write's turn enters beside a W handshake                  AR take check fails at step 2
bss_scope_match     PASID mask left out of the entry compare                               applicability check fails at step 2
bss_scope_match     a SCOPE rule applies for any matching entry, not only the lowest       applicability check fails at step 2
bss_scope_match     ``scope_c2`` loaded without the lookup enable                          held check fails at step 3
bss_bw_regulator    a take lowers the count by one, whatever its lines                     count check fails at step 5 (bounded)
bss_bw_regulator    the switch limit also lifts a count below BURST to BURST               count check fails at step 4 (bounded)
bss_scope_match     TAG_SIZE taken from the other bank                                     scope check fails at step 3
bss_read_table      new read made head unless a tail matches, even a tail ending now       end check fails at step 5
bss_read_table      last beat compared with the head flops, not the pending promotion      end check fails at step 5
bss_read_table      old tail of the ID kept when a new read links behind it                end check fails at step 5
bss_read_table      room for the next cycle taken from the valid flops                     room check fails at step 5
bss_read_table      last beat matched with every held entry of its ID, not the head        oldest check fails at step 4
bss_read_table      successor flagged on every end, not only with a younger read held      successor check fails at step 3 (bounded)
=================== ====================================================================== =======================================

The burst-record steps are those of the bound task, where an invariant fails first. The induction of the proof task fails on each of its six RTL faults as well. The ``MAX_WAIT`` change leaves the proof task passing, because that task does not check the wait bound.

(a) With the harness invariants removed, the order check fails at step 12.

(b) With the pause cleared while requests are still outstanding, the induction of the ``prove`` task fails as well.

Every write tracker fault but the last was run with the same harness as a bounded run to 18 cycles, which gives the step. The first two were also run with the ``prove`` task, where the induction fails.

(c) Run with the ``progress`` task. Step 20 is the last step of the run and the first at which a line with its C1 at cycle 5 can exceed the bound.

(d) The loop leaves the flip of bit 31 undriven, which the proof takes as a free value. The checker's clean-word and one-flip checks fail at step 1, and the harness's one-flip check fails in the induction step.

(e) The encoder and decoder still agree, so clean words and single flips pass the harness checks. A double flip of C0 and C1 now matches the column of entry bit 0 and is miscorrected, and so is the all-zero word, whose syndrome is 0x03. The checker, with its own masks, fails on the encoder's words, and the harness's all-zero word check fails as well.

(f) In the ``prove`` task. Without the harness invariant, a BMC run fails the hold, take and take-held checks at step 3.

(g) In a BMC run to 12 steps with the same harness. The ``prove`` task fails its induction on both copies, while its base case of 3 steps passes. In the third row the take and take-held checks fail at step 4 as well.

The event log, slice port, write tracker and ingress arbiter faults were run before these units had a reset flop of their own, when they left reset a step earlier, and were not run again.

The four codec rows were run on the codec with C0 and C1 stored inverted. The same four copies also fail the codec's unit testbench and its checker (Bingley-SSU verification, Codec unit testbench).

Two faults in the tracker's unpark and redirect choice, planted for the tracker's unit testbench rather than for a proof, are described in the verification notes (Bingley-SSU verification, Planted faults in the tracker unit cases).

The read table faults were run with the ``entries4`` task, whose PDR engine gives the trace, except the successor fault, which was run with the ``entries8`` task. They were planted in the table before its tail compare per port, its registered new-head flag, its late link and its pair tree for the free count, and were not run again on the present table.
