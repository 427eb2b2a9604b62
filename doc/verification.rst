Bingley-SSU verification
========================

The block is verified at the top level by a C++ testbench around the generated model of ``bss_top``. The same sources build under the simulator's Verilator-compatible flow for ``make test`` and under Verilator for line and branch coverage. Expected values come from a transaction-level reference model that was written from the Bingley-SSU interface specification alone, without reading the RTL. Where the two disagree, the specification decides.

Testbench
---------

The testbench steps the clock one cycle at a time. In every cycle the agents drive their inputs, the model is evaluated, and every handshake of that cycle is sampled before the rising edge. The bench contains:

- an upstream AXI4 master with INCR, FIXED, WRAP and narrow bursts, burst type 3 and AWSIZE 7, random IDs and sideband, AW and W offered together or apart, random B and R backpressure, and BREADY stalls of random length,
- an APB4 master with random PSTRB and PPROT, whose every access is checked by the reference model,
- 16 slice models with random ready, in-order responses after a latency range, random NACKs that follow the go-back-N rule, credit returns after a random delay, and injected protocol errors,
- a memory model (AXI4 slave) with random ready, B in issue order about 96 cycles after the write, injected SLVERR and DECERR, and reads served from one memory image that slice ACKs and memory B responses both write,
- a watchdog in every test, which fails a test that makes no progress for 3,000 cycles while work is pending, and a hard cycle cap.

Flops start from random values. The reset falls before the first clock edge, and assertions and the reset checks start after two edges, because a derived reset that starts at a random 0 sees no falling edge in simulation. An APB transfer begun in reset must complete in the second cycle out of reset. A tag-table transfer begun in reset also waits for the sweep, so it must complete no earlier than that cycle and within 300 cycles of the release.

Every W beat carries a data signature derived from a serial number, so each slice request and memory write is matched to exactly one accepted line by its line address, strobe and strobed bytes.

A test is a function of the bench, registered with ``BSS_TEST(name)`` in a file under ``dv/tests``, and listed in ``dv/tests/list.txt`` as ``name seed``. The bench offers a small API: ``start``, ``configure`` and ``load_shadow`` for tables, ``commit``, ``send`` and ``read_lines`` for traffic, ``step``, ``wait_until`` and ``drain``, ``read`` and ``write`` for registers, and the slice and memory configurations with their fault injection. Flops start from random values seeded by the test seed. After the test function returns, the bench drains all traffic, pops the whole error log and reads every counter, so every test ends with these checks.

Reference model
---------------

The model holds both banks of every table and mirrors each APB access in the cycle of its access phase. A COMMIT in cycle t flips the active bank, so a line takes the old epoch when its W handshake is in cycle t or earlier. For every line the model computes the decision from its own epoch's tables: the tag index by mode, malformed sideband, the action and reserved action, the slice, the effective way mask, and the credit check with memory or donor fallback.

Credits are kept per (slice, partition) pair as a lower and an upper bound, because some returns are only known within a window. The model decides a line four cycles after its acceptance, when every return that the line may see has been observed:

- a credit-port return in cycle c counts for lines accepted in cycle c-2 or later,
- a NACK in cycle t counts for lines accepted in cycle t or later and may count for lines accepted in cycles t-4 to t-1,
- a stash that may be redirected holds its credit as uncertain from the commit until eight cycles after its memory write.

Where a bound leaves both outcomes possible, the decision allows both, and the model narrows the bound as soon as the line's first request shows what the block chose. The model also predicts the lock, PSLVERR with the lock sampled in the setup phase, every register read, and the multiset of error-log entries. A STATUS or IRQ_STATUS read may show the state of its setup or of its access cycle.

The lock holds until the cycle L in which the last old-epoch line becomes final, and reads show it clear from some cycle between L+2 and L+5. A stash is final at its ACK, which the ports show exactly. A memory write is final at its pick, which the ports do not show, so the model bounds each pick from the memory port:

- at most AWVALID minus two, where AWVALID is the first cycle the write's AW is valid,
- at least the line's decision (four cycles after acceptance), its NACK, the pick of the write before it, and the cycle in which the write four places earlier completed its AW and W handshakes, because the block holds at most four writes between pick and handshake,
- exactly AWVALID minus two when that lower bound is later than two cycles before the previous write completed its handshakes.

While some old-epoch line has not yet shown its final path, the lock is certainly held if any such line must still reach a slice or is still in the lookup stages, if more than four writes would have to be held unseen, or if no write can have been picked unseen since the memory port last went quiet. Otherwise a read may show either. A read or an accepted shadow access, COMMIT or COMMIT_DONE interrupt that shows the lock clear ends the window, and every old-epoch line that had not shown its path must then be a memory write. ``OLD_INFLIGHT`` is checked against the lines that are certainly not final and those that may not be final in the last four cycles. Counters are checked as a range: an event counts from its cycle (the ACK, the decision, the NACK, or a redirect no later than the memory write) and must show within 8 cycles, and a line whose fallback partition is not yet known widens the upper bound.

Tag-table ECC
~~~~~~~~~~~~~

The model stores every tag word of both banks as a 39-bit codeword. A ``TAG_ENTRY`` write that takes effect stores the entry with check bits from its own encoder, built from the specification's mask table, XORed with the pending injection mask, which it then clears. A write refused by the lock leaves the mask pending. The decoder follows the specification's syndrome rule, so a word with any number of flipped bits gets the outcome the block must give. A line that uses an entry is decoded with its epoch's tables when it is accepted, because those words cannot change while the line is in flight. A corrected word gives the decision of the corrected entry, and an uncorrectable word sends the line to memory with no credit and no partition count.

A line accepted in cycle h updates ``ECC_STATUS`` at the end of cycle h+4, and APB reads and clearing writes update it at the end of their access cycle, with sets winning over clears and a lookup's bank and index over an APB read's. The order of updates is therefore fixed, and the model resolves each uncorrectable lookup's log check exactly, four cycles after the handshake, from the status left by the end of cycle h+3. Register reads and counter writes within 12 cycles after a handshake may see the line's error or not, so they are checked at once against every value that an allowed choice of shown lookups gives:

- ``ECC_CORRECTED`` and ``ECC_UNCORRECTABLE`` lie between the lookups that are certainly after the last write and certainly shown, and those that may be.
- Each ``ECC_STATUS`` flag (and bit 2 or 3 of ``IRQ_STATUS``) is 1 when a set after the last W1C of the flag is certainly shown, 0 when no such set can be, and either otherwise. The bank and index must be those of some error that may be the most recent shown.
- With only ECC causes enabled, ``irq`` must follow the enabled flags wherever they are known.

A tag read whose lock state is unknown may or may not have set the status. For that case the model keeps the held uncorrectable flag, bank and index as a small set of worlds, and the lookups whose log entry differs between worlds form a group whose number of entries is known as a range. ``ERRLOG_TAG`` is read with every popped entry and must match it, and it reads 0 for every other cause. An APB read of a tag word is checked against the corrected entry, or PSLVERR with PRDATA 0 for an uncorrectable word, and its error sets ``ECC_STATUS`` with the shadow bank and index.

Scoreboard
----------

The scoreboard checks every run as follows.

- Exactly once. Every accepted line must land once, by a slice ACK or a memory B. A second slice request, a memory write of a line that was not NACKed, a request that matches no line in flight, and a request for a line dropped by reset are errors. At the end every line must have landed.
- Order. Lines with the same AWID or the same line address must land in acceptance order. When two such lines land on one channel, the earlier line's final request must be sent first. Otherwise the later line's final request must not be valid until the cycle after the earlier line landed. Checking each line against its immediate predecessor in both orders is enough, because the rule is transitive.
- One epoch. A slice request must match one of the model's stash options (slice, partition and effective mask) for the line's epoch. A memory write of a line that the model stashes is accepted only where the model allows a credit fallback, or where a redirect is allowed: the line is an unsent old-epoch stash while the bank is locked, and its partition shrank, it waits for an ordered predecessor that may be on another channel, or its port has NACKed since two cycles before the commit. A predecessor that landed up to four cycles earlier still counts, because the block sees a landing a few cycles late. An old-epoch stash for a shrunk partition that first becomes valid after cycle t+2 must be one of the first six requests that its port makes valid after the commit.
- Release. No old-epoch line becomes valid on a slice port once the lock of its commit was seen clear. A memory write is never first valid sooner than two cycles after the write four places earlier completed its handshakes, or sooner than two cycles after its line's decision or NACK.
- B responses. Every burst gets one B, after all its lines have landed, in AW order per AWID, with the worst response of its lines. A B is matched to the oldest burst of its BID that has had no B, so a B that overtakes an earlier burst of the same ID shows as an early B or as a wrong BRESP.
- Reads. An AR must not reach the memory port before every line that it waits for has landed, and the AR fields and the R channel must pass through unchanged.
- Protocol. Payloads stay stable while valid and not ready, slice tags are unique among outstanding requests, at most 32 requests are outstanding per slice and 64 writes at memory, memory writes are single aligned 64-byte beats, and the go-back-N rule is kept. After a NACK at most six new requests without restart may follow, because a port holds at most six issued requests. The next one must carry restart, and it must wait until every earlier request is answered. Every valid and ready output is low during reset.

Test plan
---------

========================= ================================================================================ =======================================
test                      what it covers                                                                   specification section
========================= ================================================================================ =======================================
smoke                     reset, sweep, identity registers, a few writes in every steering mode            Clock and reset, Steering decision
random_stream             random tables, every burst kind, reads, backpressure, NACKs, commits             Ordering, Reconfiguration
random_nack               frequent NACKs, few credits, eight IDs on a small set of lines                   Slice ports, Credits and fallback
random_commit             a commit every 60 to 200 cycles with shrinking partitions, each release printed  Reconfiguration
random_rule               rule mode with AWID, RID, page and tag rules                                     Tag index
random_window             window mode with reads to the written pages                                      Tag index, Read path
random_deep               slow slices, many IDs, the tracker near 128 lines                                Write path, Ordering
random_bready_few_ids     2 to 4 IDs, BREADY stalls of random length, memory errors, NACKs                 B responses, Ordering
fallback_full             full partitions, zero effective mask, zero limit, returns by credit port         Credits and fallback, Counters
donor_fallback            donor stash, donor exhaustion, NACKed donor stashes, donor without ways          Credits and fallback, Counters
burst_types               narrow, FIXED and WRAP bursts, burst type 3, AWSIZE 7, reads                     Write path, Read path
read_range_every_size     reads of every ARSIZE and burst type, a write at each end of the range           Read path
order_parked_head         one ID across a parked head, memory and slice both ways, gaps 1 to 6             Ordering
b_pick_successor_setup    a held B taken around the first beat of the next burst of its ID                 B responses
sideband                  malformed sideband and reserved action in every mode, error log drained          Tag index, Error log
memory_errors             SLVERR and DECERR, an error on the first line with late later beats              B responses, Memory port
errlog_counters           each error cause in order, LOST, irq, counters read under traffic                Error log, Counters, Control and status
reset_traffic             reset in mid-traffic with both banks half-written, then traffic again            Clock and reset
first_access              APB access in the first cycle after reset, AXI offered through the sweep         Clock and reset
apb_across_reset          TCAM, tag-table, register and unmapped APB transfers set up in reset             Clock and reset
perf_latency              AW handshake to slice request valid on an idle block                             Performance targets
perf_acceptance           acceptance over 20,000 cycles of the 95% stream                                  Performance targets
perf_acceptance_16id      the 16-ID stream, reported without a target                                      Performance targets
perf_acceptance_one_id    acceptance over 20,000 cycles of the one-ID stream                               Performance targets
perf_commit_stall         stalled W cycles in the 256 cycles after a commit                                Performance targets
perf_release              last old-epoch acceptance to the lock clearing after a drain chain               Performance targets
perf_release_chain_80     release after a one-ID chain over two slices, 80 lines in flight                 Performance targets
perf_release_chain_126    the same chain with 126 lines in flight                                          Performance targets
perf_release_full_memory  128 old-epoch memory lines in flight at the commit, memory B near 96             Reconfiguration, Performance targets
perf_release_nack         128 old-epoch stashes to one slice answering in 24 cycles, four NACKs            Reconfiguration, Performance targets
dr3_commit_in_w_cycle     commit in a W cycle, shadow accesses and COMMIT while a memory line is looked up Reconfiguration
ecc_single_bit_all        a one-bit flip at each of the 39 codeword bits in both banks, each corrected     Tag-table ECC
ecc_multi_bit             3 to 39 flipped bits decoded by the syndrome rule, a mask kept through writes    Tag-table ECC, APB reads and error injection
ecc_double_bit            two-bit flips of every kind sent to memory, counted, logged by the filter        Lookups
ecc_miss_no_event         flipped words that misses, TPH = 0, malformed lines and STEER OFF would address  Lookups
ecc_status_window         clears and reads three to five and nine cycles around a line's log check         Lookups, Control and status
ecc_log_priority          an uncorrectable error against a slice error in one cycle and a full log         Error log
ecc_repair                the three-step repair across two commits, and the bad word back without it       Repair and a bad hot entry
ecc_hot_entry_slice_error one log entry for a hot uncorrectable entry, a slice error logged during it      Repair and a bad hot entry
ecc_hot_entry_long        a bad hot entry hit every cycle for thousands of cycles, a clear re-arms the log Repair and a bad hot entry
ecc_apb_read              APB reads of clean, one-bit and two-bit words, PSLVERR and ECC_STATUS            APB reads and error injection
ecc_inject_commit_traffic an injected word made active by a commit while traffic hits it                   APB reads and error injection
ecc_inject_locked         a TAG_ENTRY write refused by the lock keeps the mask for the next write          APB reads and error injection
ecc_reset_traffic         reset in mid-traffic with flipped words in both banks, clean after the sweep     Clock and reset
random_ecc                random stream with commits and one-, two- and multi-bit injections               Tag-table ECC
perf_latency_ecc          the latency test with a corrected flip in every used entry                       Performance targets
perf_acceptance_ecc       the 95% stream with a corrected flip in every used entry                         Performance targets
========================= ================================================================================ =======================================

A missed performance target fails its test and is listed as a known issue. It is never rewritten.

Codec unit testbench
--------------------

The tag-table encoder and decoder have a unit testbench of their own (``dv/unit/ecc/tb_bss_ecc.sv``), because the top-level tests flip only the few bits that they plant. It drives the encoder with an entry and the decoder with the encoded word XOR a flip mask, one word per cycle. For every entry it checks the encoded word, the clean word, each of the 39 one-bit flips and all 741 two-bit flips. The entries are 0, all ones, every entry with a single bit set or a single bit clear, and 200 random entries. It then decodes 3,000 words with three random flips and 3,000 random words against a decode of its own, which sums the check bits column by column and searches for the codeword one flip away. The decode checker samples every word on the testbench clock.

One run at seed 1 in the four-state simulator checked 266 entries (10,374 one-bit and 197,106 two-bit flips) with 223,015 checks passed and none failed. Of the three-flip words, 1,839 were miscorrected to a neighbouring codeword and 1,161 were uncorrectable, both as the specification's rule gives. Built under Verilator as ``make coverage`` builds it, the testbench passed at seed 1 with 223,018 checks, because its random words differ there.

Three one-line faults, each applied to a copy of ``rtl/`` outside the repository, fail the testbench, the checker and the codec proof (Formal proofs, Planted faults):

=============================================================== ================ ======================================================
fault                                                           checks failed    checker failures
=============================================================== ================ ======================================================
``uncorrectable`` raised for every nonzero syndrome             13,156           13,156 one-flip
column match stops before entry bit 31                          213,754          13,156 one-flip, 200,308 other, 291 clean, 3 zero word
bit 0 left out of the C3 mask in the package                    12,354           58,873 one-flip, 11,470 other, 167 clean
=============================================================== ================ ======================================================

With the package fault, the C++ testbench stops the ``smoke`` test at its first clock edge, where the checker bound to the decoder of tag-table macro 2 finds that a random start word of that macro is not decoded by the specification's rule.

Coverage
--------

``make coverage`` builds the unit testbenches and the C++ testbench under Verilator with line coverage, which also counts every if, case and ternary arm as a branch. It runs every unit testbench and every line of ``dv/tests/list.txt``, merges the data with ``verilator_coverage`` and reports lines and branches for each ``rtl/bss_*.sv`` file and in total. Macro models and checkers are not counted. The target fails when either total is below 90% or when a cover point has no hit. Test failures are reported there but are left to ``make test``.

Verilator places one line point on each statement block, so the line figure counts blocks rather than source lines. A module that a unit testbench instantiates carries its own branch points from that testbench, and each one counts as a separate point in the merged data.

An exclusion is one line of ``dv/coverage/exclusions.txt`` that names the file, the trimmed source line and the reason. It removes every point on that line. Only a line that cannot be reached in the block, such as a defensive default, is excluded, and a line that the tests merely miss is not. The report fails when an exclusion no longer matches exactly one source line.

The testbench counts the cover points below from the ports, with the model's decision for each accepted line. Each test writes its counts with ``+coverpoints+file+<path>``, and the report adds them over all tests.

=========================== =====================================================================================
cover point                 counted when
=========================== =====================================================================================
nack_successor_queued       a NACK arrives while the same slice holds a later request, outstanding or valid
nack_same_line_queued       the later request is for the NACKed line address
nack_request_valid          a NACK arrives while a request is valid on the same slice
slice_outstanding_32        32 requests are outstanding on one slice
commit_in_w_cycle           a COMMIT completes in the cycle of a W handshake
shrink_redirect             a queued stash whose partition shrank is written to memory without a NACK
shrink_at_decision          an old-epoch stash decided after a commit that shrank its partition goes to memory
drain_redirect              any other queued old-epoch stash is written to memory without a NACK
steer_<mode>                a line is decided in that mode (tph, rule, window, off)
donor_fallback              a slice request takes the donor partition
credit_fallback             a stash with ways is written to memory because credit may be exhausted
zero_mask_fallback          a stash with a zero effective mask is written to memory
nack_reissue                a NACKed stash is written to memory
burst_<type>                an AW of that burst type is accepted (fixed, incr, wrap, type_3)
narrow_beat, awsize_7       an AW with AWSIZE below 6, or 7, is accepted
records_full_bready_low     128 bursts hold a record while BVALID is high and BREADY low
b_same_id_back_to_back      B handshakes with the same BID in two consecutive cycles
b_held_same_id_complete     a later burst of the held B's ID lands its last line while BVALID is high and BREADY low
b_after_same_id_first_beat  a held B is taken in the cycle after the first beat of a burst with its ID
ar_held_by_write            an AR is accepted while a write to one of its lines has not landed
tracker_full                128 accepted lines have not landed
error_<cause>               an ERRLOG_INFO read returns a valid entry of that cause, for each of the nine causes
errlog_lost                 an ERRLOG_STATUS read returns LOST above 0
memory_slverr, _decerr      a memory B carries that response
memory_outstanding_64       64 memory writes are outstanding
reset_under_traffic         reset is asserted while lines are in flight
ecc_corrected_bank_<b>      a line that uses an entry finds a corrected word in bank b (0, 1)
ecc_uncorrectable_bank_<b>  a line that uses an entry finds an uncorrectable word in bank b (0, 1)
ecc_check_bit_corrected     a lookup corrects a flipped check bit
ecc_uncorrectable_filtered  an uncorrectable lookup is not logged, because ECC_STATUS already holds its bank and index
ecc_apb_read_corrected      an APB read of a tag word returns a corrected entry
ecc_apb_read_uncorrectable  an APB read of a tag word finds an uncorrectable word
ecc_inject_applied          a TAG_ENTRY write takes effect with a nonzero injection mask
ecc_inject_left_pending     a TAG_ENTRY write is refused by the lock while a mask is pending
ecc_clear_<flag>            a W1C write clears a set ECC_STATUS flag (corrected, uncorrectable)
ecc_counter_clear_<flag>    a write clears a nonzero ECC counter (corrected, uncorrectable)
ecc_irq_<flag>              irq rises while that ECC cause is set and enabled (corrected, uncorrectable)
=========================== =====================================================================================

Mutants
-------

Every row of ``dv/mutants/mutants.tsv`` is a deliberate test bug: a one-line fault that is applied only to a copy of ``rtl/`` under ``build/mutants/<id>/`` and never to the design itself. The table is committed before any run. A row leaves it only if its copy does not build or its line is gone, and later draws only add rows. Where a later change rewrote a drawn line and the same fault still applies to the new text, the row's text follows the line, and its number is kept. M12 left the table when the burst record's B pick was rebuilt and its line was removed, and M31 was drawn from the same unit in its place. M17 left it when the tracker's list update was rebuilt for timing, and M32 was drawn from the write tracker in its place. M21 left it when the event log's LOST update was rebuilt for timing, and M33 was drawn from the registers and events in its place. M11 left it when the burst record's allocation moved to a setup cycle and its line was removed, and M50 was drawn from the ingress in its place. M14 left it when the egress scheduler's room check was rewritten and its line was removed, and M40 was drawn from the write tracker in its place. M33 was run once before its row was committed, by mistake. It survived, and it is waived as equivalent with its reason in the table. An equivalence run of the register block with it (eqy, SAT strategy) proved 7,366 of 11,477 partitions equal and was stopped by its 20-minute limit, so it is not counted as a proof.

``dv/mutants/draw.sh`` draws the lines with ``shuf`` from a fixed key stream, so the same files and table give the same draw. A line qualifies when one of these operators can change it:

- invert an ``if`` condition,
- swap ``==`` and ``!=``,
- swap ``&&`` and ``||``, or ``&`` and ``|``,
- replace a constant 0 by 1 or 1 by 0,
- drop the last term of an enable,
- add one to the right side of a compare,
- swap ``<`` and ``<=``, or ``>`` and ``>=``.

Where several operators apply, the line number picks one. Conditions and lines that drive valid, ready, count, pointer and similar signals are counted as control, the rest as data, and each draw keeps the table at half control and half data lines. Reset values of data registers are not drawn, because they are mostly equivalent faults.

The 30 rows are shared out by unit. A unit is drawn from only once its files exist and its own tests pass, and its rows join ``make mutants`` in CI from then on.

=============================== ===== =============================================================
unit                            rows  drawn from
=============================== ===== =============================================================
Shared primitives               4     ``bss_fifo``, ``bss_rr_arbiter``
Ingress                         4     ``bss_ingress``, ``bss_burst_record``, ``bss_read_gate``
Classify path                   5     ``bss_rule_tcam`` and ``bss_credit_tracker`` (3), the rest (2)
Write tracker and hazard CAM    5     ``bss_write_tracker``, ``bss_hazard_cam``, ``bss_egress_sched``
Slice port engine               3     ``bss_slice_port``
Memory fallback master          3     ``bss_mem_master``
Reconfiguration manager         3     ``bss_reconfig``
Registers and events            3     ``bss_regs``, ``bss_event_log`` and their parts
=============================== ===== =============================================================

``make mutants`` builds each copy and runs the row's test, a unit testbench (``group/tb_name``) or a top-level test (``name:seed``). A failing test, which includes the testbench's cycle watchdog, an assertion and a scoreboard mismatch, kills the mutant. A copy that does not build, a line that is gone and a run stopped by the wall-clock limit (``MUTANT_WALL_SECONDS``, 600 by default) kill nothing. The target fails unless every mutant is killed or waived. A survivor gets a new test or is proved equivalent, and at most two rows may carry a waiver, each with its reason in the table.

Planted faults in the tracker unit cases
----------------------------------------

Two faults in the tracker's unpark and redirect choice (``bss_tracker_redirect``) and one in the egress pick (``bss_egress_sched``) passed the tracker's unit testbench when they were first tried, so we added a case for each at the end of its case list. Like the mutants, they are deliberate test bugs, each applied to a copy of ``rtl/`` outside the repository, and they are not rows of the mutant table. Each copy was run with the unit testbench at seed 1.

- Both round-robin pointers of the unpark frozen (copy ``/tmp/planted_unpark_frozen``). The group pointer update ``if (group_found) begin`` and the pointer update inside the group ``if (group_q[group] && unpark_found && !unpark_hold) begin`` were both changed to ``if (1'b0) begin``, so the search always takes the lowest candidate. Every earlier case passes on this copy. In the ``unpark-wait`` case, 64 parked entries turn ready within a few cycles and chains of 24 AXI IDs keep more turning ready while they drain. On the copy the checker's bounded-wait assertion fires 315 times and the case's own count reaches 288 choices against the limit of 130 (``ENTRIES + 2``). The RTL passes with a longest wait of 65 choices (63 at seed 2). That is about half the limit, because every waiting entry here holds a predecessor in another entry. The case also fails when no entry waits 56 choices, so it cannot pass without building the backlog.
- The redirect group being searched stays open like any other group (copy ``/tmp/planted_redirect_one_group``). The line ``redirect_group_open[group] = redirect_group_q[group] ? twice : seen;`` was changed to ``redirect_group_open[group] = seen;``. The earlier redirect-rate case passes on this copy, because its groups hold several candidates each. In the ``redirect-groups`` case each of the eight groups holds one parked stash behind a memory write when a commit starts the drain. The copy takes 15 cycles for the eight redirects, against a limit of 9, and the RTL takes 8.
- The egress pick's class select reads the wrong class (copy ``build/planted/class_found``). The line ``assign pick_index = class_found[1] ? old_pick_index : any_pick_index;`` was changed to read ``class_found[0]``, so while every eligible old-epoch head sits below the round-robin pointer, the data buffer and payload are read for the first eligible head above the pointer, which can be a new-epoch head, and the grant still goes to the old-epoch channel. In the ``old-below-pointer`` case an old-epoch stash X waits at the head of slice 1 and a new-epoch stash Y at the head of slice 5, and a pick on slice 3 leaves the pointer past slice 3. Slices 1 and 5 then turn ready in the same cycle, and because old-epoch heads go first while the old bank is locked, X must be picked before Y. On the copy the pick on slice 1 carries Y's entry, and the checker's assertion that the pick index names the granted head fails in the same cycle. It survived the testbench when it was tried during the egress rework. On the current RTL the full testbench already fails on the copy in the ``commits`` case (cycle 30,650), so we also ran the new case alone, in a copy of the testbench without the earlier cases and the final coverage check. The faulty copy fails it (39,968 of 3,731,995 checks failed, the first in cycle 66) and the RTL passes it (16,085 checks).

Known issues
------------

A test marked ``known`` in ``dv/tests/list.txt`` still runs in ``make test`` and is reported as KNOWN, but does not fail the target. It is reported as FIXED once it passes, and the marker is then removed.

No test is marked known. ``perf_release_chain_126`` was, at 292 cycles, while the old bank stayed locked until the B of every old-epoch memory write. Now that a memory write is final at its pick, it measures 190 cycles.
