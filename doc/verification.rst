Bingley-SSU verification
========================

The block is verified at the top level by a C++ testbench around the generated model of ``bss_top``. The same sources build under the simulator's Verilator-compatible flow for ``make test`` and under Verilator for line and branch coverage. Expected values come from a transaction-level reference model that was written from the Bingley-SSU interface specification alone, without reading the RTL. Where the two disagree, the specification decides.

Testbench
---------

The testbench steps the clock one cycle at a time. In every cycle the agents drive their inputs, the model is evaluated, and every handshake of that cycle is sampled before the rising edge. The bench contains:

- two upstream AXI4 masters, one on each port, each with its own configuration and statistics, with INCR, FIXED, WRAP and narrow bursts, burst type 3 and AWSIZE 7, random IDs and sideband, AW and W offered together or apart, random B and R backpressure, and BREADY stalls of random length. A burst or AR that crosses its 4 KB page is an error unless the test allows it, because AXI forbids it, so the random streams draw only bursts that stay in their page,
- an APB4 master with random PSTRB and PPROT that holds every transfer through PREADY wait states, whose every access and the cycle it completes in are checked by the reference model,
- 16 slice models with random ready, in-order responses after a latency range, random NACKs that follow the go-back-N rule, credit returns after a random delay, and injected protocol errors,
- a memory model (AXI4 slave) with 9-bit IDs, random ready, B in issue order about 96 cycles after the write, injected SLVERR and DECERR, and reads served in AR order, or with another ID's ready read first when a test asks for it, from one memory image that slice ACKs and memory B responses both write, each R beat carrying the RID of its AR,
- a watchdog in every test, which fails a test that makes no progress for 3,000 cycles while work is pending, and a hard cycle cap.

Flops start from random values. The reset falls before the first clock edge, and assertions and the reset checks start after two edges, because a derived reset that starts at a random 0 sees no falling edge in simulation. The unit reset flops behind the synchronizer are a second derived reset, and the first edge clears every flop behind them as well, which leaves the two edges a margin of one. With the checks started after one edge, 12 seeds of ``first_access`` passed, and with no edge all 12 failed.

The number of rising edges from the release of ``rst_n`` to the first cycle out of reset is one constant of the testbench (``kResetReleaseEdges``), as Clock and reset in the specification gives it. Every valid and ready output and ``apb_pready`` must be low up to and including the last cycle in reset. An APB transfer begun in reset must complete in the second cycle out of reset. A tag-table transfer begun in reset also waits for the sweep, so it must complete no earlier than that cycle and within 300 cycles of the release.

Every W beat carries a data signature derived from a serial number, so each slice request and memory write is matched to exactly one accepted line by its line address, strobe and strobed bytes.

A test is a function of the bench, registered with ``BSS_TEST(name)`` in a file under ``dv/tests``, and listed in ``dv/tests/list.txt`` as ``name seed``. The bench offers a small API: ``start``, ``configure`` and ``load_shadow`` for tables, ``commit``, ``send`` and ``read_lines`` for traffic, ``step``, ``wait_until`` and ``drain``, ``read`` and ``write`` for registers, and the slice and memory configurations with their fault injection. Flops start from random values seeded by the test seed. After the test function returns, the bench drains all traffic, pops the whole error log and reads every counter, so every test ends with these checks.

A single-port test drives ``upstream()`` and reads ``pins()``, which name port 0 unless the run gives another port. A list line ``name seed port=1`` runs the test on port 1 with port 0 idle (``+port=1`` on the command line, and ``name_port1.seed`` in the results). A test of both ports drives ``axi[0]`` and ``axi[1]`` directly, or ``stream_ports`` with a traffic profile for each port, and gives the ports disjoint requester IDs with ``rid_base``. Both masters draw line serials from one counter, so every line of a run keeps its own signature. ``stats(port)`` returns the running counts of a port, and the difference of two snapshots covers a window:

====================== ================================================================================
count                  counted in every cycle with
====================== ================================================================================
``w_handshakes``       a W handshake
``w_stall_cycles``     WVALID high and WREADY low
``aw_handshakes``      an AW handshake
``b_handshakes``       a B handshake
``ar_handshakes``      an AR handshake
``r_beats``            an R handshake
``r_stall_cycles``     RVALID high and RREADY low
``r_blocked_cycles``   an R beat of this port ready in the memory model behind a beat of the other port that its RREADY holds
====================== ================================================================================

Reference model
---------------

The model holds both banks of every table and mirrors each APB access in the cycle of its access phase. A COMMIT in cycle t flips the active bank, so a line takes the old epoch when its W handshake is in cycle t or earlier, on either port. For every line the model records its port and computes the decision from its own epoch's tables: the tag index by mode, malformed sideband, the action and reserved action, the slice, the effective way mask, and the credit check with memory or donor fallback.

Credits are kept per (slice, partition) pair as a lower and an upper bound, because some returns are only known within a window. The model decides a line four cycles after its entry cycle (see Entry cycles), when every return that the line may see has been observed:

- a credit-port return in cycle c counts for lines with entry cycle c-2 or later,
- a NACK in cycle t counts for lines with entry cycle t or later and may count for lines with entry cycles t-4 to t-1,
- a stash that may be redirected holds its credit as uncertain from the commit until eight cycles after its memory write.

Where a bound leaves both outcomes possible, the decision allows both, and the model narrows the bound as soon as the line's first request shows what the block chose. The model also predicts the lock, PSLVERR with the lock sampled in the setup phase, every register read, and the multiset of error-log entries. It checks the completion cycle of every APB transfer. Every access has zero wait states except one to the tag table, whose RAM access comes in the first cycle after the setup phase in which the sweep is done. A tag-table write completes in that cycle and a read in the cycle after it, and an access that the lock refuses completes without a wait state. A transfer set up in reset counts from the first cycle out of reset. INIT_DONE must read 0 until the sweep can have run its full length from that cycle. A tag-table access that waited for the sweep also tells the model that INIT_DONE is set from the cycle after its RAM access. A STATUS or IRQ_STATUS read may show the state of its setup or of its access cycle.

The lock holds until the cycle L in which the last old-epoch line becomes final, and reads show it clear from some cycle between L+2 and L+5. A stash is final at its ACK, which the ports show exactly. A memory write is final at its pick, which the ports do not show, so the model bounds each pick from the memory port:

- at most AWVALID minus two, where AWVALID is the first cycle the write's AW is valid,
- at least the line's decision (four cycles after acceptance), its NACK, the pick of the write before it, and the cycle in which the write four places earlier completed its AW and W handshakes, because the block holds at most four writes between pick and handshake,
- exactly AWVALID minus two when that lower bound is later than two cycles before the previous write completed its handshakes.

While some old-epoch line has not yet shown its final path, the lock is certainly held if any such line must still reach a slice or is still in the lookup stages, if more than four writes would have to be held unseen, or if no write can have been picked unseen since the memory port last went quiet. Otherwise a read may show either. A read or an accepted shadow access, COMMIT or COMMIT_DONE interrupt that shows the lock clear ends the window, and every old-epoch line that had not shown its path must then be a memory write. ``OLD_INFLIGHT`` is checked against the lines that are certainly not final and those that may not be final in the last four cycles. Counters are checked as a range: an event counts from its cycle (the ACK, the decision, the NACK, or a redirect no later than the memory write) and must show within 8 cycles, and a line whose fallback partition is not yet known widens the upper bound.

Entry cycles
~~~~~~~~~~~~

Acceptance order across the ports follows the acceptance cycles, and the testbench samples the two ports' W handshakes of a cycle with the port that the round-robin pointer names first. The model keeps the pointer, which names port 0 after reset and moves after every cycle in which both ports accept a line, and the scoreboard's ordering checks see the lines in that order.

Classification timing counts from a line's entry cycle, so the model keeps a window for it. The low end comes from the arbitration rule with a free tracker entry: the acceptance cycle, or the cycle after the low end of the line before, whichever is later. While the tracker surely has a free entry, the line enters exactly there, and the high end follows from the line before in the same way. The specification does not say when an entry is freed after its line lands. The model therefore assumes that an entry is free again within 56 cycles of its line's landing, and takes the tracker to have a free entry when fewer than 128 lines are in flight, counting a landed line for 56 cycles after its landing. This is an assumption of the model and not a rule of the specification. A line that the model takes to enter at once is checked with an exact entry cycle, so a tracker that frees entries later could fail a correct design or hide a wrong one. The tracker's checker therefore asserts in every run (``retire_report_wait``) that a landed entry waits at most 48 cycles in its retired state for its report, which leaves it free again inside the 56 cycles, so every run confirms the assumption. The bound was first 24 and 32 cycles. The write tracker's unit testbench, which lands many lines in one cycle, broke that with a wait of 40 cycles, so both were raised. The top-level tests had stayed inside 24 cycles. Every run ends with a log line that gives the number of lines decided with a window of two cycles or more, the widest window and the number of ECC log checks resolved over such a window.

Where the tracker may be full, the window stays open until the ports close it:

- WREADY of the line's port high in a later cycle c puts the entry no later than c-1, and so does another acceptance on that port,
- the line's first slice or memory request in cycle f puts it no later than f-8,
- the next line's high end, less one, bounds it too,
- WREADY low in cycle c while the port offers a W beat whose AW was taken earlier, with a burst record free for a first beat, puts it no earlier than c. A record counts as held for four cycles after its B handshake, because the specification does not say when the block frees it.

Bounds that cross are reported as errors, and so is WREADY low under those conditions after the port's last line must have entered. A line is decided once its window is closed and four cycles have passed since its high end. Where the outcome depends on where the entry lies in the window, it stays open through the existing mechanisms:

- Credits. The line may see every return that becomes visible up to the high end, and surely sees those visible by the low end, so the used count lies between the lower bound at the high end and the upper bound at the low end.
- Shrink. An old-epoch stash whose high end plus four is after the commit cycle may go to memory.
- Regulators. The regulator is held at the low end plus four until the line can be decided. A refill in the window may fill an empty bucket, so an empty bucket does not rule out a stash there. The low end of the count of the line's partition (and of its donor) stays at zero until the end of the latest cycle in which the decision may come, because a later take can lose a refill clipped at BURST. Counter events count from the high end plus four.
- Counters. While the regulator is held, ``REGULATOR_EMPTY`` reads are not checked, and every undecided stash line that may already be decided raises the upper bounds of ``FALLBACK_COUNT`` (entry and donor partition) and ``THROTTLE_COUNT``.

The lock and the memory pick bounds count the decision from the low end plus four. An ECC lookup may show in ``ECC_STATUS``, the ECC counters and ``irq`` from the low end of its window and must show 12 cycles after the high end. Its log check waits until the line is decided and then uses the line's final window, as described in Tag-table ECC.

Tag-table ECC
~~~~~~~~~~~~~

The model stores every tag word of both banks as a 39-bit codeword, with C0 and C1 inverted as the block stores them, and a reset leaves every word at 0x03_0000_0000. A ``TAG_ENTRY`` write that takes effect stores the entry with check bits from its own encoder, built from the specification's mask table, XORed with the pending injection mask, which it then clears. A write refused by the lock leaves the mask pending. The decoder follows the specification's syndrome rule, so a word with any number of flipped bits gets the outcome the block must give. A line that uses an entry is decoded with its epoch's tables when it is accepted, because those words cannot change while the line is in flight. A corrected word gives the decision of the corrected entry, and an uncorrectable word sends the line to memory with no credit and no partition count.

A line with entry cycle h updates ``ECC_STATUS`` at the end of cycle h+4, and APB reads and clearing writes update it at the end of their access cycle, with sets winning over clears and a lookup's bank and index over an APB read's. The order of updates is therefore fixed. The lookup is logged only when UNCORRECTABLE is 0 at the end of cycle h+3, whatever bank and index the status holds. When the line's window is a single cycle at acceptance, the model resolves the log check exactly at h+4. Register reads and counter writes within 12 cycles after a handshake may see the line's error or not, so they are checked at once against every value that an allowed choice of shown lookups gives:

- ``ECC_CORRECTED`` and ``ECC_UNCORRECTABLE`` lie between the lookups that are certainly after the last write and certainly shown, and those that may be.
- Each ``ECC_STATUS`` flag (and bit 2 or 3 of ``IRQ_STATUS``) is 1 when a set after the last W1C of the flag is certainly shown, 0 when no such set can be, and either otherwise. The bank and index must be those of some error that may be the most recent shown.
- With only ECC causes enabled, ``irq`` must follow the enabled flags wherever they are known.

The log check of a line held for a full tracker is resolved once the line is decided, over its final window and not the low end known at acceptance. The model tries every entry cycle in that window against the clears and APB tag reads around it. When they all give one outcome, the log entry is certain or excluded, so a window that is closed to one cycle gives an exact check. When a clear or a tag read falls inside the window, both outcomes remain, and the entry joins an uncertain group that widens the bounds on the number of log entries (see the next paragraph). Until its check is resolved, the entry may or may not appear, and a popped entry that matches it counts as logged. A line that is never held and follows no held line keeps the exact check.

A tag read whose lock state is unknown may or may not have set the status. For that case the model keeps the UNCORRECTABLE flag that log checks see as a small set of worlds, and the lookups whose log entry differs between worlds form a group whose number of entries is known as a range. ``ERRLOG_TAG`` is read with every popped entry and must match it, and it reads 0 for every other cause. An APB read of a tag word is checked against the corrected entry, or PSLVERR with PRDATA 0 for an uncorrectable word, and its error sets ``ECC_STATUS`` with the shadow bank and index.

A stuck macro is planted from the C++ testbench, because no APB access can reach a macro's read data. ``set_tag_macro_stuck(bank, macro, mode)`` in ``dv/tb/ram_faults.h`` makes the read data of one of the eight tag-table macros of a bank all zeros or all ones from the next rising clock edge (``StuckMode::zero`` or ``StuckMode::one``), and ``StuckMode::none`` or ``release_tag_macros()`` releases it. The stored words are kept, and ``tag_macro_indices(bank, macro)`` lists the 128 tag indices that the macro holds, whose words the reference model must then decode as the all-zero or the all-one word. Tests call ``Bench::stick_tag_macro``, which sets the hook and marks those words in the model in one step. The model keeps the mark through a reset, as the RAM model keeps its mode.

Bandwidth regulators
~~~~~~~~~~~~~~~~~~~~

``REGULATOR[p]`` and ``REFILL_PERIOD`` are held in both of the model's banks with the other shadow registers, so they follow APB writes, the lock and commits like every banked word, and ``ACTIVE_REGULATOR`` and ``ACTIVE_REFILL_PERIOD`` read the active bank. A test sets them in the ``Bank`` that it loads, with ``set_regulator`` and ``set_refill_period``.

The model steps the token counts and the period counter once per cycle, in the specification's order: the line decided in the cycle takes its token, then the regulator's bank switches, then the refill is applied. The regulator's bank R(c) is the epoch of the oldest line accepted before cycle c-1 and not decided by the end of c-1, else the bank that a line accepted in c-2 takes, found from the commit cycles. With every entry window closed the switch cycle is exact. Where a window that covers c-1 leaves R(c) open between the two banks, every count enabled in either bank is widened to the range from zero to the larger BURST, and when the two banks' periods differ the period counter is taken as unknown for the rest of the run, so every later cycle may or may not refill. A line with entry cycle h is decided against the counts at the start of cycle h+4, before that cycle's take.

Where the credit bounds leave a decision open, its token is open too. We keep the counts as a set of up to 64 worlds. Each world holds a range for every count and, for each line whose outcome differs between worlds, the outcome it assumed: a stash that took a token of partition q, no token, or throttled. A decision splits a world when the range that it checks holds both zero and nonzero values, so every branch gives one answer. The first request of a line then removes the worlds that assumed another outcome:

- a slice request in partition q keeps the worlds that assumed a token of q, or no token when q has no regulator in the line's epoch,
- a memory write keeps the worlds that assumed no token, or every world while a redirect of the line is allowed, because a redirected stash has already taken its token.

When there are more than 64 worlds, those that assume the same outcomes are merged into ranges, and if that is still too many, all of them are merged into one and the open outcomes are dropped. The checks stay sound and only become looser. With every regulator off, each decision has a single outcome and the model decides as it did before the regulators.

The registers are checked as follows:

- ``REGULATOR_EMPTY`` must match the state at the start of one of the cycles a-3 to a for a read in access cycle a. A partition whose state differs between worlds may read either.
- ``THROTTLE_COUNT[p]`` is a range, as the other counters are. A throttled line counts in its decision cycle and must show within 8 cycles. An event in the 8 cycles before a write may or may not be cleared by it, and a line that may be throttled raises only the upper bound until its first request settles it.
- A throttled line and a line refused by the donor's regulator count in ``FALLBACK_COUNT`` of the entry partition, by the same rule as a credit fallback.

To see that these checks catch a count that is one off, we planted two faults in a copy of the model outside the repository and ran ``random_regulator`` at seed 1 against the RTL with each. A refill that adds RATE plus one gave 39 errors, the first at cycle 2,917 (a line written to memory that the model stashes). A refill one cycle late (the counter compared with PERIOD instead of PERIOD minus one) gave 40 errors, the first at cycle 2,887 (a stash that the model throttles). The model as committed passes the same run.

Scopes
~~~~~~

The 32 scope entries of each bank and the CLASS and SCOPE fields of ``RULE_CTRL`` are held with the other shadow words, so they follow APB writes, the lock and commits, and the ``ACTIVE_SCOPE_*`` registers read the active bank. A test sets them in the ``Bank`` that it loads, with ``set_scope`` and ``set_rule_class``. The model finds a line's scope from its RID and PASID in its epoch's bank when the line is accepted, and the scope then gives the steering mode, the scoped TPH index with its size check, and the rules that apply. Windows and every other table stay shared by the bank's scopes.

The filtered errors are SIDEBAND_SCOPE_RANGE, and SIDEBAND_NO_TPH and RESERVED_ACTION of a scoped line. Such an error with entry cycle h is offered to the log when the bit of its scope stood at 0 at the end of h+3. Only an offered error sets the bit, at the end of h+4, and the set wins over a clear in that cycle. An error that is held back sets nothing, so a clear always takes effect. Only offers set the bit and only ``SCOPE_ERROR`` writes clear it, at known cycles, so the filter is exact for every line with a known entry cycle. A line held for a full tracker is resolved once its window is final, by the same method as the ECC log check: every entry cycle in the window whose h+3 or h+4 reaches a clear is tried, and an outcome that differs between them puts the entry in a group with a count range. Reads are checked as follows:

- A bit of ``SCOPE_ERROR`` is 1 when a certain offer after its last clear is certainly shown (12 cycles after the high end of the line's window), 0 when no offer can be, and either otherwise. A clear shows from the next transfer on.
- ``SCOPE_ERROR_COUNT[s]`` counts every filtered error of scope s in its decision cycle, offered or not, with the show lag and clear window of ``THROTTLE_COUNT``. An event in the 8 cycles up to a clearing write may count before or after it.
- ``ERRLOG_INFO.SCOPED`` must be 1 and ``ERRLOG_INFO.SCOPE`` must name the line's scope for a filtered error, and both read 0 for every other entry. ``ERRLOG_INFO.READ`` must be 0 for every entry of a write.

The ``scope_`` tests also expect their results from their own reading of the specification. Each tag index that a test can reach holds a stash entry with a slice and partition of its own, so a line's landing names the index it found, and the tests count the log entries, ``SCOPE_ERROR`` bits and ``SCOPE_ERROR_COUNT`` values that their lines must give. The cover points for scopes (``scope_steer_<mode>``, ``scope_range_offered``, ``scope_range_filtered``, ``rule_skipped_by_class`` and ``rule_class_<class>_hit``) are listed under Coverage.

Under a guest's bad lines at line rate the log takes one entry of the scope per clear, because the lines that are held back no longer set the bit. ``scope_no_tph_line_rate`` and ``scope_reserved_line_rate`` saturate both ports with bad lines of one scope, NO_TPH lines in the first and lines that hit a reserved entry of the scope's own tag range in the second, and clear ``SCOPE_ERROR`` eight times, 150 cycles apart. Each must log exactly nine entries of the scope, with SCOPED 1, and ``SCOPE_ERROR_COUNT`` must count every line. Memory answers in 16 cycles there, so the 64 outstanding memory writes keep up with one line per cycle, and the tests fail when a window between two clears takes fewer than 0.9 lines per cycle. ``scope_error_held_lines`` expects two entries for its 24 held lines, the second from a line after the clear.

These tests were run under Verilator against two designs. The design before the widened filter fails ``scope_no_tph_line_rate``, ``scope_reserved_line_rate``, ``scope_error_held_lines`` (one entry, the clear lost), ``scope_random`` and ``random_dual`` at seed 1, as it must. The design with the widened filter and the read hints connected passes all five at seed 1, and ``scope_error_timing``, ``scope_error_filter``, ``scope_error_log_full``, ``scope_two_ports``, ``errlog_lost_clear_timing``, ``err_log_causes``, ``errlog_counters``, ``sideband``, ``smoke``, seeds 2 and 3 of ``scope_random`` and ``random_dual``, seed 3 of ``scope_random`` on port 1, and ``perf_dual_acceptance_scoped`` and ``perf_dual_commit_stall_scoped`` at seed 1. The scoped two-port acceptance measured 99.59% with a port share of 50.00%, and the scoped two-port commit stall 0 cycles with a worst release of 117 cycles. The whole list then ran under Verilator against the merged design, and 166 of its 172 runs passed. The six failures were read hint runs then marked known (``read_hint_r37``, ``read_hint_r39``, ``read_hint_reset`` and three seeds of ``read_hint_random``), none of them with an error log mismatch. They pass since the read hint model's slips were fixed (see Read hints), and the whole list passed in ``make test`` on the merged design. The list was not run in the four-state simulator against the merged design.

Error log
~~~~~~~~~

The model keeps ``ERRLOG_STATUS`` as a set of states, each a level and a LOST, and steps them one cycle at a time once every error that can arise in the cycle is known. An error with one possible cycle and a known filter outcome moves every state the same way: it is logged while the level is below 16 and adds to LOST otherwise, and every further error of its cycle adds to LOST. A line raises at most one error, in its decision cycle, and lines are decided in acceptance order, so the line errors of the states are always a prefix of the model's list. The states branch only where the specification leaves the outcome open:

- a pop takes effect in one of the cycles from two before its access phase to two after it,
- a loss within two cycles of a clear of LOST may count before or after the clear, and every loss before that window is wiped,
- a line held for a full tracker raises its error in one cycle of its entry window plus four, and an error whose scope or ECC filter outcome is open may be offered or not,
- a slice, credit or memory error reaches the log from one cycle before its port cycle to three cycles after it. This window is wider than the times at which errors meet in the log (see Error log in the specification), and a collision with a line error inside it may cost one more loss or not.

A read of ``ERRLOG_STATUS`` with its access phase in cycle a must show a level and a LOST within the range of the states at the end of the cycles a-8 to a+2. The specification gives no lag for this read, so the model allows the counters' show lag of 8 cycles, and the block was seen to need more than two: a line error decided in cycle 350 of ``err_log_causes`` was not yet in the LEVEL read in cycle 353. Outside these windows there is one state, so LOST and LEVEL are checked exactly, and ``Bench::errlog_lost`` can read and clear LOST under traffic. The errors that arise between its read and its clear are not lost to the check, because the model counts them into the states that the next read is checked against. The end of every test still compares the popped entries and the LOST values read with the model's count of expected errors. Where a loss fell within the free window of a clear, that comparison keeps only its upper bound, because such a loss may have been wiped unseen.

``scope_random`` and ``random_dual`` read and clear LOST under traffic and fail unless LOST read above zero at least once. ``errlog_lost_clear_timing`` fills the log and then puts one lost error at each offset from seven cycles before a clear of LOST to seven after it. It expects the error wiped when it was decided three or more cycles before the clear and counted when three or more after, and either within two. At seed 1 the errors decided three or more cycles before the clear were wiped, and those decided two cycles before it or later were counted.

Read hints
~~~~~~~~~~

The upstream masters drive ARUSER in the AWUSER layout, and the memory model records ``m_axi_aruser`` of every read with its AR handshake and its last R beat. At a hinted read's last R beat the memory model fills each line of the read into one way of WAY_MASK in its slice (the home slice of the line for HOME = 1, SLICE otherwise), and keeps the fills for the tests. A read takes its data from the image at its AR handshake, so a slice ACK of one of its lines after that handshake and before the fill would be hidden by the fill, and the memory model reports it. A memory write in that time is ordered after the fill, as the specification has the memory side do, and is not an error. The one-image coherence check is unchanged.

The model takes an AR as hint-eligible when ``READ_HINT`` of the active bank is set in its handshake cycle. Its entry cycle is bounded by the C0 rules: no earlier than the cycle after its handshake and after its port's previous eligible AR, and no later than three cycles after its first offer. The model classifies the AR in every epoch that the window allows (the active bank in each cycle of the window, and the old epoch of a line that may still be held after a commit) and accepts any of the outcomes, so a decision with an open window is counted, as for held lines. Within one epoch the hint is exact: the tables, the effective mask, rule 6c, and the regulator, which keeps the read's token charge of one token per line in its worlds and lets the count go to -63. Rule 6c needs no lock estimate, because the AR holds its own epoch's lock until its decision, so an old-epoch AR decided after a commit that took a way from its partition never gets a hint. When the memory port shows the AR, the model also allows HINT = 0 where the 32 hint slots may all be held in the window of its gate cycle. The gate cycle window ends in the cycle before the read's first ARVALID and reaches back over every cycle of the memory port's AR stall just before that, because a read can wait behind a stalled read for as long as the stall lasts. A hint that is still in its gate in cycle t+1 of such a commit is cleared there and stays cleared, however long the AR then waits, so the model expects HINT = 0 when the AR left its gate after t+1 and allows either value when the gate cycle window covers t+1. From what was seen it counts ``READ_HINT_COUNT``, ``HINT_DROPPED`` and ``THROTTLE_COUNT`` with the show lag and clear window of ``THROTTLE_COUNT``, and ``STATUS.HINT_DRAIN`` from the slots held at the end of t+1 and their last beats, either value being allowed where a gate cycle or a last beat falls on a boundary. Log entries of an AR's classification carry ``READ`` = 1.

A stash line is redirected for certain when its entry window lies between the handshake of a hinted read of its line and the cycle before that read's last beat, and may be redirected where the rules leave it free: a write accepted in the AR's own cycle, an unhinted eligible AR before its first ARVALID, and an AR still in its gate. A line judged while its AR is in the gate is kept on a list, and if the AR then goes out hinted the line must go to memory. Because reads and writes take turns at C0, an eligible AR that may enter C0 within a write line's entry window delays that line, and every later one, by at most one cycle, so the model widens those windows by one cycle for each such AR, also when the AR is seen after the line. An AR takes the old epoch of a commit while any old-epoch line may still be held, which a full tracker can stretch far past the commit. The old bank's lock also covers an old-epoch AR until its decision.

The memory model can return a later ready read of another ID first (``reorder``), whole reads at a time, so a last beat ends the oldest read of its port and ARID. ``read_hint_capacity`` and ``read_hint_random`` use it, and both the model's slots and the block's must then end the right read. A read that may take two epochs does not narrow the regulator of its partition, and a scoped read error with an open entry window is counted as an open log entry.

Scoreboard
----------

The scoreboard checks every run as follows.

- Exactly once. Every accepted line must land once, by a slice ACK or a memory B. A second slice request, a memory write of a line that was not NACKed, a request that matches no line in flight, and a request for a line dropped by reset are errors. At the end every line must have landed.
- Order. Lines from the same port with the same AWID, or with the same line address from either port, must land in acceptance order. When two such lines land on one channel, the earlier line's final request must be sent first. Otherwise the later line's final request must not be valid until the cycle after the earlier line landed. Checking each line against its immediate predecessor in both orders is enough, because the rule is transitive.
- One epoch. A slice request must match one of the model's stash options (slice, partition and effective mask) for the line's epoch. A memory write of a line that the model stashes is accepted only where the model allows a credit fallback, or where a redirect is allowed: the line is an unsent old-epoch stash while the bank is locked, and its partition shrank, it waits for an ordered predecessor that may be on another channel, or its port has NACKed since two cycles before the commit. A predecessor that landed up to four cycles earlier still counts, because the block sees a landing a few cycles late. An old-epoch stash for a shrunk partition that first becomes valid after cycle t+2 must be one of the first six requests that its port makes valid after the commit.
- Release. No old-epoch line becomes valid on a slice port once the lock of its commit was seen clear. A memory write is never first valid sooner than two cycles after the write four places earlier completed its handshakes, or sooner than two cycles after its line's decision or NACK.
- B responses. Every burst gets one B on its own port, after all its lines have landed, in AW order per AWID of that port, with the worst response of its lines. A B is matched to the oldest burst of its port and BID that has had no B, so a B that overtakes an earlier burst of the same ID shows as an early B or as a wrong BRESP. A first beat must not be accepted while the port's 128 burst records are held, each from its burst's first beat until its B handshake.
- Reads. An AR of either port must not reach the memory port before every line of either port that it waits for has landed. Its lines are cut at the end of its page. A write's beat addresses keep bits [47:12] of AWADDR, so the lines of a crossing write wrap to the start of its page, while the memory model serves a crossing read on into the next page. Each port's reads reach the memory port in its AR order, with the port above the ARID and the other AR fields unchanged. Every R beat must appear unchanged, in its cycle, on the port that the top bit of its RID names, with the 8-bit ARID, while the other port's RVALID stays low and ``m_axi_rready`` follows the named port's RREADY.
- Protocol. Payloads stay stable while valid and not ready, slice tags are unique among outstanding requests, at most 32 requests are outstanding per slice and 64 writes at memory, memory writes are single aligned 64-byte beats, and the go-back-N rule is kept. After a NACK at most six new requests without restart may follow, because a port holds at most six issued requests. The next one must carry restart, and it must wait until every earlier request is answered. Every valid and ready output is low during reset.

Test plan
---------

=============================== ================================================================================ =======================================
test                            what it covers                                                                   specification section
=============================== ================================================================================ =======================================
smoke                           reset, sweep, identity registers, a few writes in every steering mode            Clock and reset, Steering decision
random_stream                   random tables, every burst kind, reads, backpressure, NACKs, commits             Ordering, Reconfiguration
random_nack                     frequent NACKs, few credits, eight IDs on a small set of lines                   Slice ports, Credits and fallback
random_commit                   a commit every 60 to 200 cycles with shrinking partitions, each release printed  Reconfiguration
random_rule                     rule mode with AWID, RID, page and tag rules                                     Tag index
random_window                   window mode with reads to the written pages                                      Tag index, Read path
random_deep                     slow slices, many IDs, the tracker near 128 lines                                Write path, Ordering
random_bready_few_ids           2 to 4 IDs, BREADY stalls of random length, memory errors, NACKs                 B responses, Ordering
fallback_full                   full partitions, zero effective mask, zero limit, returns by credit port         Credits and fallback, Counters
donor_fallback                  donor stash, donor exhaustion, NACKed donor stashes, donor without ways          Credits and fallback, Counters
burst_types                     narrow, FIXED and WRAP bursts, burst type 3, AWSIZE 7, reads                     Write path, Read path
read_range_every_size           reads of every ARSIZE and burst type, a write at each end of the range           Read path
page_cross_write_read           INCR writes of full lines and narrow beats that cross their page, and reads of   Write path, Read path, Ordering
                                the same range on either port, with lines held at the page start, inside the
                                page and at the start of the next page
order_parked_head               one ID across a parked head, memory and slice both ways, gaps 1 to 6             Ordering
b_pick_successor_setup          a held B taken around the first beat of the next burst of its ID                 B responses
sideband                        malformed sideband and reserved action in every mode, error log drained          Tag index, Error log
memory_errors                   SLVERR and DECERR, an error on the first line with late later beats              B responses, Memory port
errlog_counters                 each error cause in order, LOST, irq, counters read under traffic                Error log, Counters, Control and status
reset_traffic                   reset in mid-traffic with both banks half-written, then traffic again            Clock and reset
first_access                    APB access in the first cycle after reset, AXI offered through the sweep         Clock and reset
tag_write_after_reset           TAG_ENTRY write set up in the first cycle after reset and read back at once,     Registers, Ordering
                                write and read back to back after INIT_DONE, accesses refused by the lock
apb_across_reset                TCAM, tag-table, register and unmapped APB transfers set up in reset             Clock and reset
perf_latency                    AW handshake to slice request valid on an idle block                             Performance targets
perf_acceptance                 acceptance over 20,000 cycles of the 95% stream                                  Performance targets
perf_acceptance_16id            the 16-ID stream, reported without a target                                      Performance targets
perf_acceptance_one_id          acceptance over 20,000 cycles of the one-ID stream                               Performance targets
perf_commit_stall               stalled W cycles in the 256 cycles after a commit                                Performance targets
perf_release                    last old-epoch acceptance to the lock clearing after a drain chain               Performance targets
perf_release_chain_80           release after a one-ID chain over two slices, 80 lines in flight                 Performance targets
perf_release_chain_126          the same chain with 126 lines in flight                                          Performance targets
perf_release_full_memory        128 old-epoch memory lines in flight at the commit, memory B near 96             Reconfiguration, Performance targets
perf_release_nack               128 old-epoch stashes to one slice answering in 24 cycles, four NACKs            Reconfiguration, Performance targets
dr3_commit_in_w_cycle           commit in a W cycle, shadow accesses and COMMIT while a memory line is looked up Reconfiguration
ecc_single_bit_all              a one-bit flip at each of the 39 codeword bits in both banks, each corrected     Tag-table ECC
ecc_multi_bit                   3 to 39 flipped bits decoded by the syndrome rule, a mask kept through writes    Tag-table ECC, APB reads and error injection
ecc_double_bit                  two-bit flips of every kind sent to memory, counted, only the first logged       Lookups
ecc_miss_no_event               flipped words that misses, TPH = 0, malformed lines and STEER OFF would address  Lookups
ecc_status_window               clears and reads three to five and nine cycles around a line's log check         Lookups, Control and status
ecc_log_priority                an uncorrectable error against a slice error in one cycle and a full log         Error log
ecc_repair                      the three-step repair across two commits, and the bad word back without it       Repair and a bad hot entry
ecc_hot_entry_slice_error       one log entry for a hot uncorrectable entry, a slice error logged during it      Repair and a bad hot entry
ecc_hot_entry_long              a bad hot entry hit every cycle for thousands of cycles, a clear re-arms the log Repair and a bad hot entry
ecc_apb_read                    APB reads of clean, one-bit and two-bit words, PSLVERR and ECC_STATUS            APB reads and error injection
ecc_inject_commit_traffic       an injected word made active by a commit while traffic hits it                   APB reads and error injection
ecc_inject_locked               a TAG_ENTRY write refused by the lock keeps the mask for the next write          APB reads and error injection
ecc_reset_traffic               reset in mid-traffic with flipped words in both banks, clean after the sweep     Clock and reset
ecc_reset_sweep                 every word of both banks read and used by a line after reset, twice              Tag-table ECC, Clock and reset
read_hint_header                the register header and reset values of the read hint registers                  Registers
read_hint_actions               each action hinted, every reason for no hint, READ = 1 log entries, counters      Read hints
read_hint_directions            RULE_DIR and WIN_DIR for reads and writes, a scoped TPH read and its TAG_SIZE     Read hints, Scopes
read_hint_r36                   writes to an outstanding hinted read's lines, another ID and port, and after     Writes after a hinted read
read_hint_r37                   commits with both ports saturated, a held line, an AR waiting, new regulators    Read entry into C0
read_hint_r38                   64-line hinted reads of a regulated partition, fill rate over many periods       Bandwidth regulators, Read hints
read_hint_r39                   a commit near a read's decision, with ARREADY low, and with reads outstanding    Shrink, Read table and hint slots
read_hint_capacity              read order per ARID, 128 reads outstanding, 32 hint slots and HINT_DROPPED        Read table and hint slots
read_hint_disabled_epoch        a commit turning READ_HINT off while accepted ARs wait for C0 (rule 1)           Read hints
read_hint_reset                 reset under hinted read traffic, a write and a read on each port after the sweep Clock and reset, Read hints
read_hint_random                both ports, shared lines, hinted reads, commits and shrinks under backpressure   Read hints, Ordering
read_hint_random_off            the same with a quarter of the commits turning READ_HINT off                     Read hints
read_hint_commit_sweep          a commit swept across an AR's C0, decision and gate cycles, behind an AR stall   Read entry into C0, Shrink
perf_latency_read_hint          latency with READ_HINT on and no reads                                           Performance targets
perf_acceptance_read_hint       the 95% stream with READ_HINT on and no reads                                    Performance targets
perf_stall_read_hint            the commit stall with READ_HINT on and no reads                                  Performance targets
perf_release_read_hint          the release bound with hinted reads in flight                                    Performance targets
perf_mixed_read_hint            the 95% stream with one hinted read for four bursts, reported without a target   Performance targets
perf_read_rate                  single-line reads of one port with hints off and on, reported without a target   Performance targets
ecc_alternating_entries         two bad entries hit in turn, one log entry before and one after a clear          Repair and a bad hot entry
ecc_stuck_zero_bank0            a tag macro stuck at 0 in bank 0 under a stream with a slice error               Tag-table ECC, Repair and a bad hot entry
ecc_stuck_zero_bank1            the same in bank 1                                                               Tag-table ECC, Repair and a bad hot entry
ecc_stuck_one_bank0             a tag macro stuck at 1 in bank 0                                                 Tag-table ECC, Repair and a bad hot entry
ecc_stuck_one_bank1             a tag macro stuck at 1 in bank 1                                                 Tag-table ECC, Repair and a bad hot entry
random_ecc                      random stream with commits and one-, two- and multi-bit injections               Tag-table ECC
perf_latency_ecc                the latency test with a corrected flip in every used entry                       Performance targets
perf_acceptance_ecc             the 95% stream with a corrected flip in every used entry                         Performance targets
perf_acceptance_regulated       acceptance over 20,000 cycles of the regulated 95% stream                        Performance targets
perf_latency_regulated          the latency test with every regulator on and a bucket of 16 lines                Performance targets
random_regulator                random regulator settings changed by commits, NACKs, backpressure everywhere      Bandwidth regulators
reg_one_partition               a regulated partition over 20,000 cycles of stashes, bucket bound, others free   Bandwidth regulators, Counters
reg_donor_unregulated           DONOR mode, throttled lines to memory and never to an unregulated donor          Bandwidth regulators
reg_donor_regulated             credit-refused lines stash in a regulated donor only while it has tokens         Bandwidth regulators
reg_commit_switch               commits under traffic that change the period, RATE, BURST and enables            Bandwidth regulators
reg_lower_burst                 BURST lowered from 4095 to 16 on a full bucket, PERIOD 65535, idle and loaded    Bandwidth regulators
reg_turn_on                     a partition turned on by a commit starts full, each time, also under traffic     Bandwidth regulators
reg_period_edges                PERIOD 0, 1, 2, 3 and 65535, RATE 0, BURST 0, a take and a refill in one cycle   Bandwidth regulators
reg_registers                   regulator read-back, active copies, lock, THROTTLE_COUNT clear, REGULATOR_EMPTY  Registers
reg_reset_traffic               reset under regulated traffic, a read and a write at once after it, all off      Clock and reset
random_two_ports                both ports with commits, NACKs, reads and backpressure on one line pool          Upstream AXI4 slave ports, Where the ports meet
random_two_ports_deep           both ports with the tracker full, so lines wait in the holding registers         Ingress arbitration
random_ports_regulator          regulators changed by commits under the traffic of both ports                    Bandwidth regulators, Ingress arbitration
dual_same_line_same_cycle       one line written by both ports in one cycle, eight times, and a cycle apart      Where the ports meet
dual_same_awid                  one AWID on both ports with one port's lines slow, B order kept per port only    B responses, Where the ports meet
dual_read_held                  an AR to a line held in the other port's holding register behind a full tracker  Read path, Ingress arbitration
dual_release_held               a held line as the last old-epoch acceptance, release measured, both ports busy  Reconfiguration, Ingress arbitration
dual_equal_arid                 equal ARIDs on both ports under R backpressure, every beat to its own port       Read path, Memory port
dual_errlog_ports               sideband, memory and slice errors of both ports, PORT, a rule on AWID alone      Error log, Classification key
dual_rready_stall               one port holds RREADY low for 200 cycles, the other port's read stall measured   Read path
dual_reset_mid_traffic          reset with both ports busy, AW, W and AR of both taken when INIT_DONE reads 1    Clock and reset
dual_first_access               AXI offered on each port and on both in the first cycle out of reset             Clock and reset
perf_dual_acceptance            both ports saturated by their own 95% streams, total and each port's share       Ingress arbitration, Performance targets
perf_latency_port1              ``perf_latency`` with ``port=1`` in the list, so port 0 stays idle               Performance targets
perf_acceptance_port1           ``perf_acceptance`` with ``port=1`` in the list, so port 0 stays idle            Performance targets
perf_dual_commit_stall          stalls after a commit under both saturated ports against a run without it        Performance targets
perf_dual_acceptance_scoped     ``perf_dual_acceptance`` with every line scoped, see below                       Performance targets
perf_dual_commit_stall_scoped   ``perf_dual_commit_stall`` with every line scoped, see below                     Performance targets
dual_nack_shrink_ecc            NACKs, shrinking commits and flips in the entries in use, with both ports busy   Reconfiguration, Tag-table ECC
random_dual                     random streams on both ports, commits, NACKs, regulators, backpressure           Ingress arbitration, Ordering
scope_rule_classes              R34: scoped lines skip UNSCOPED, class-3 and other scopes' rules, ALL hits all   Scopes
scope_error_filter              R35: bad STs of one scope at line rate and a slice error, one entry, exact count Scope errors
scope_error_timing              a bad line against a SCOPE_ERROR clear from h-2 to h+7, the bit set or clear     Scope errors
scope_error_log_full            an offer to a full log counts in LOST and sets the bit, held back until cleared  Scope errors
scope_error_held_lines          bad lines held behind a full tracker, a clear among them re-arms the log         Scope errors
scope_no_tph_line_rate          scoped NO_TPH lines on both ports at line rate, one entry per clear, full count  Scope errors
scope_reserved_line_rate        a reserved entry in a guest's tag range hit at line rate, one entry per clear    Scope errors
errlog_lost_clear_timing        a lost error decided 7 cycles before to 7 after a LOST clear, each side checked  Error log, Ordering
scope_tag_size                  ST at TAG_SIZE-1 and TAG_SIZE, TAG_SIZE 0, 1024, 1025 and 2047, wrap past 1023   Tag index
scope_overlap                   overlapping entries, the lowest valid match, invalid lower entries skipped       Scopes, Where scopes meet
scope_masks                     one VF by RID, VFs by an RID mask, PASID tenants under one RID, PASID masks      Scopes
scope_modes                     TPH, RULE, WINDOW and OFF scopes in a TPH bank and in a RULE bank                Tag index
scope_commit_race               commits that delete a scope or a scoped rule or change a class, k from -3 to 6   Where scopes meet
scope_ecc                       corrected and uncorrectable words at a scoped index, none read past the size     Lookups
scope_two_ports                 scoped lines of both ports, two scopes' errors in one cycle, a scope on both     Scope errors, Error log
scope_reset_traffic             scoped traffic reset, AW, W and an APB read in the first cycle out of reset      Clock and reset
scope_registers                 shadow and active scope words across a commit, the lock, W1C, RULE_CTRL, header  Registers
=============================== ================================================================================ =======================================

The lines ``smoke 1 port=1`` and ``random_stream 1 port=1`` run those tests on port 1 with port 0 idle.

The regulated stream uses a refill period of 128 cycles. Each partition gets RATE of 1.25 times its share of the stream's tags, times 128 lines, rounded up and at least 1, and BURST of 16 or RATE if that is larger. A partition's share of tags is its share of lines, because bursts pick their tag uniformly and their length independently, and counting one line per cycle gives a RATE above the specification's minimum at any acceptance. BURST is kept at or above RATE, because a smaller bucket caps the rate at BURST lines per period.

``random_regulator`` draws a period of 0 or 1, 2 to 8, 9 to 200, 1,000 to 4,000 or near 65,535, and RATE and BURST of 0, 1, small, medium, large and near 4,095. At each commit it changes up to eight partitions, toggling the enable of some, and it reads ``REGULATOR_EMPTY`` and some ``THROTTLE_COUNT`` registers under traffic and clears some of them.

The directed ``reg_`` tests check the regulators against a bound of their own as well as against the model. Between two stashes of one bucket whose lines were accepted n cycles apart, the bucket can have given at most BURST tokens plus RATE for each of the n / PERIOD + 1 refills that fit, so no run of stashes may exceed that. Where a test knows the bucket exactly (a turn-on loads BURST, and PERIOD 65535 or RATE 0 adds nothing within the test), it expects the exact number of stashes, and every other line must count in both ``THROTTLE_COUNT`` and ``FALLBACK_COUNT``. A line of an unregulated partition is expected on a slice only if it landed before the next commit, because the drain of that commit may redirect it to memory.

The ``dual_`` tests drive both upstream ports. A held line is not seen at the ports, so they mark a line as held only where the ports prove it:

- two lines are accepted in one cycle, and the line is the one the round-robin pointer does not name,
- 128 lines accepted in earlier cycles have not landed when the line is accepted, because every such line holds a tracker entry or a holding register,
- the other port took a W in the cycle before and, in the line's cycle, holds WREADY low on a beat that does not open a burst, so its line is still held and ranks first.

The tests follow the pointer themselves from the W handshakes (port 0 after reset, the other port after every cycle in which both ports accept), and expect landing order, the image and the order of log entries from it. ``dual_read_held`` holds memory B back with a write latency of 600 cycles while 128 memory writes of one port fill the tracker, so nothing lands until the other port's W has been held and the AR, one or three cycles after it, has been taken. It then reads a line that lost the pointer, zero to three cycles after its W, from the winning port. A read in the W cycle may find either image, so there the data is checked against the image of the cycle in which the read reached memory. ``dual_release_held`` commits under both ports saturated, four rounds with mixed lines and four with memory lines only, which keeps the tracker full. It fails unless the last old-epoch acceptance is shown held in at least one round of each kind. ``dual_same_awid`` gives one port's slice a response latency of 400 cycles and expects the other port's B responses of the same AWID before that port's, because lines of different ports are not ordered by the ID. ``dual_rready_stall`` holds RREADY low for 200 cycles on one port with four reads pending and expects every read of the other port done within 400 cycles after the stall ends.

At seed 1 all nine ``dual_`` tests pass, and seeds 2 and 3 pass as well. ``dual_release_held`` measured 34 to 42 cycles from the last old-epoch acceptance to the lock clearing in the mixed rounds and 126 to 140 cycles with the tracker full, against the limit of 256. In ``dual_rready_stall`` the other port's first R beat came 216 cycles after the 200-cycle stall began, a beat of it waited behind the stalled port in 167 and 169 cycles, and its twelve reads were done 39 cycles after the stall ended.
In the two-port tests each port draws its stream from a generator of its own, so AWIDs, bursts and addresses are independent between the ports, and the requester IDs of the two ports never overlap. The performance streams give port 1 the IDs from 0x200 up. ``random_dual`` and ``dual_nack_shrink_ecc`` give port 0 the IDs 0x100 to 0x103 and port 1 the IDs 0x104 to 0x107, so every RID rule of the random tables matches lines of one port, and both ports draw from one line pool, so lines of the two ports meet on one address.

``random_dual`` runs 12,000 cycles with 4, 16, 64 or 256 AXI IDs on each port, drawn by the seed, and commits every 150 to 500 cycles with 24 changed words and new settings for up to eight regulators, drawn from the same ranges as in ``random_regulator``. Backpressure is on every channel: slice ready 70%, memory AW, W and AR ready 80%, a gap before 20% of memory R beats, BREADY and RREADY 80% on both ports, and BREADY stalls of up to 40 cycles. The block's memory BREADY is always high, so the memory B channel varies only in latency, drawn from 60 to 130 cycles. ``dual_nack_shrink_ecc`` commits 20 times, and each commit shrinks or restores one to three partitions that the stream stashes into and plants one to three words with one or two flipped bits at tags that the stream uses. Both tests fail when a port takes fewer than 1,000 lines or when the NACKs, throttles, shrinks, redirects or ECC errors they are meant to cause do not occur.

``perf_dual_commit_stall`` runs each of its four rounds twice from reset, with the same seed, the same tables in both banks and the same APB transfers. The first run commits under both saturated ports and the second writes the unchanged ``IRQ_ENABLE`` in the same cycle instead. A stalled cycle is one in which both ports offer W and neither is accepted, and the test fails when the count from the COMMIT's access cycle to 256 cycles after it differs between the two runs. The release is taken from ``irq``, with COMMIT_DONE as its only enabled cause, because polling ``STATUS`` would change the APB transfers of one run only. ``irq`` rises two cycles after the lock clears, so the lock is counted as seen clear one cycle before the rise, as a ``STATUS`` read would show it. The streams keep every port ready, so the release must be within 256 cycles.

``perf_dual_acceptance_scoped`` and ``perf_dual_commit_stall_scoped`` run the same streams with every line scoped. Scopes 2 to 5 take the requester IDs 0x100 to 0x103 of port 0, scopes 6 to 9 take 0x200 to 0x203 of port 1, and scope 20 takes the other four IDs of both ports by an RID mask, so one scope is shared by the ports. Each scope holds a copy of the stream's tags in a range of its own, the first of which wraps past entry 1023, and ``MODE.STEER`` is OFF, so a line left unscoped would go to memory. Both tests fail unless every burst of both ports was drawn in a scope, the shared scope was reached from both ports and, for the acceptance, fewer than half of the lines went to memory.

A missed performance target fails its test and is listed as a known issue. It is never rewritten.

Codec unit testbench
--------------------

The tag-table encoder and decoder have a unit testbench of their own (``dv/unit/ecc/tb_bss_ecc.sv``), because the top-level tests flip only the few bits that they plant. It drives the encoder with an entry and the decoder with the encoded word XOR a flip mask, one word per cycle. For every entry it checks the encoded word, the clean word, each of the 39 one-bit flips and all 741 two-bit flips. The entries are 0, all ones, every entry with a single bit set or a single bit clear, and 200 random entries. The encoded word of entry 0 must be 0x03_0000_0000, and the all-zero and the all-one words must decode as uncorrectable, in the design and in the testbench's own decode. It then decodes 3,000 words with three random flips and 3,000 random words against a decode of its own, which sums the check bits column by column and searches for the codeword one flip away. The decode checker samples every word on the testbench clock.

One run at seed 1 in the four-state simulator checked 266 entries (10,374 one-bit and 197,106 two-bit flips) with 223,022 checks passed and none failed. Of the three-flip words, 1,839 were miscorrected to a neighbouring codeword and 1,161 were uncorrectable, both as the specification's rule gives. Built under Verilator as ``make coverage`` builds it, the testbench passed at seed 1 with 223,025 checks, because its random words differ there.

Four faults, each applied to a copy of ``rtl/`` outside the repository, fail the testbench, the checker and the codec proof (Formal proofs, Planted faults):

=============================================================== ============= =================================================================
fault                                                           checks failed checker failures
=============================================================== ============= =================================================================
``uncorrectable`` raised for every nonzero syndrome             13,156        13,156 one-flip
column match stops before entry bit 31                          213,755       13,156 one-flip, 200,310 other, 291 clean, 6 all-zero, 1 all-one
bit 0 left out of the C3 mask in the package                    12,356        58,873 one-flip, 11,471 other, 167 clean, 6 all-zero
C0 and C1 left uninverted in both the encoder and the decoder   3,709         9,487 one-flip, 4,034 other, 3,752 clean, 3 all-zero
=============================================================== ============= =================================================================

With the package fault, the C++ testbench stops the ``smoke`` test at its first clock edge, where the checker bound to the decoder of tag-table macro 2 finds that a random start word of that macro is not decoded by the specification's rule.

Bandwidth regulator unit testbench
----------------------------------

The regulator has a unit testbench of its own (``dv/unit/regulator/tb_bss_bw_regulator.sv``), because the top-level tests see its counts only through the few lines they throttle. Its model was written from the specification alone. It holds the 32 token counts, the period counter and the regulator's bank, and it takes the bank from the acceptance cycle and epoch of every undecided line rather than from the stage inputs. Up to two lines are accepted per cycle, one per port, and a cycle may have no free tracker entry. A line that is not first, or finds no entry, waits in a holding register, and a port with a held line accepts none, as in Ingress arbitration. Lines move from C0 to C4 one stage per cycle in a shift register, which drives ``stage_valid`` and ``stage_epoch``. ``next_bank`` is driven as the arbiter drives it, with the epoch of the oldest held line, or else the active bank.

Inputs change at the rising edge. At the falling edge the testbench checks ``bank``, all 32 ``empty`` flags and both allowed outputs against the model, and checks that ``bank`` is the epoch of the line in C4. It then raises ``take_valid`` for the line in C4 only when the allowed output of the chosen partition is high, as classify does. The model applies the take, the switch and the refill at the end of the cycle. Settings are written only into the bank that is not the regulator's bank in that cycle, and the testbench stops if a case would break this rule. Random writes go only to the shadow bank while no line of it is in flight, and never in a commit cycle, because the unit registers its settings and relies on the lock and the APB timing for that. The settings are zero during reset, because the registers reset with the block. The formal checker is bound into the unit as well, so the counts are also compared directly.

The directed cases are:

- lines from the first cycle after reset, on a partition that no bank regulates
- a partition turned on with BURST 5, then eight back-to-back lines, of which five take a token
- donor takes that empty a donor with BURST 2
- PERIOD 0 and PERIOD 1, where a take and a refill meet on every line
- RATE 0, which never refills, and BURST 0, which is empty from the switch on
- BURST lowered from 4,095 to 16 with a full bucket, after which 16 lines empty it
- PERIOD shortened from 65,535 to 10 with the counter already past 10, which refills in the switch cycle
- PERIOD 65,535, with the refill checked to the cycle
- a commit with lines of both epochs in flight, whose new bank turns one partition on and another off
- two old-epoch lines held for a full tracker across a commit that turns their partition off, which still take its last two tokens on the old bank, while the new-epoch lines behind them are not regulated
- a reset in mid-traffic, with lines accepted from the first cycle out of reset

The random part runs 24 phases of 5,000 cycles. Each phase draws its acceptance, take and settings-write rates, and two phases in three also draw a rate for the second port and for cycles without a free tracker entry. Every third phase commits in 10% of cycles, the others in 1%. Even phases commit only when no old-epoch line is left in C0 to C4 or in a holding register and the regulator is on the active bank, as the lock allows, and odd phases commit at any time, so the bank can switch several times within a few cycles. Settings cycle through four ranges: small buckets (BURST up to 4, RATE up to 2, PERIOD up to 8), medium ones (20, 6 and 40), tiny buckets with long periods (3, 1 and 300), and any value. Three partitions carry three quarters of the lines, and ``take_donor`` is random. The run fails unless every case below occurs a minimum number of times.

================================================ ======= ======
case                                             minimum seed 1
================================================ ======= ======
takes of a regulated partition                   1,000   31,326
donor takes of a regulated partition             200     15,578
take and refill of one partition in one cycle    100     4,200
takes that empty a partition                     200     4,298
lines in C4 whose primary partition is empty     500     22,499
bank switches                                    100     3,879
partitions turned on by a switch                 100     25,725
enabled counts lowered by a switch               20      11,564
switches to a period that the counter had passed 2       619
line-cycles in a holding register                1,000   68,871
cycles in which next_bank names an old held line 100     3,936
================================================ ======= ======

One run at seed 1 in the four-state simulator (``make test-unit``) passed 6,622,095 checks with none failed, with 17,058 refills. Seeds 2 to 7 passed as well. When the testbench drives ``next_bank`` with the active bank instead, the same run fails 7,374 checks, from the held-line case on. Built under Verilator as ``make coverage`` builds it, the testbench as it stood before held lines were added passed at seed 1 with 6,619,262 checks and covered 418 of 420 line points and 156 of 159 branch points of ``bss_bw_regulator``. That build has not been repeated since.

A take whose allowed output is low is never made here, because the specification gives it no outcome. The regulator proof covers it (Formal proofs, Limits).

Read gate unit testbench
------------------------

The read gate has a unit testbench of its own (``dv/unit/read_gate/tb_read_gate.sv``), because at the top level a write is held only while the tracker is full, and the ports do not show when a held line enters C0. The testbench stands in for the ingress arbiter and the write tracker. It accepts writes on both ports at random and ranks them as Ingress arbitration says: held lines first, the older first, and two new lines by the round-robin pointer. The first enters C0 when an entry is free, and every other one waits in its port's holding register. The number of entries in use is limited to 6 and to 128 in turns of 1,500 cycles, and in about one cycle of eight no entry is offered, so lines are held often. A line is pending from C2 and lands 0 to 300 cycles later with its retire pulse. In about 30% of landings pending falls in the retire cycle, otherwise in the next one.

Lines are drawn from three pages, two of which differ only in the top address bit, and mostly from the first eight lines of a page. ARs use every burst type, size and length that stays inside its page, including sizes above 6, burst type 3 and WRAP lengths that count as INCR.

For every AR the scoreboard lists the writes that it must wait for (accepted in an earlier cycle, not landed, in the AR's page and line range) and the writes that it may wait for (accepted in the AR's cycle). The range is worked out beat by beat from the AXI burst formulas. The checks are:

- The AR is not offered to the memory master before every write it must wait for has landed.
- Once every write of both lists has landed, the AR is offered within two cycles. The count starts no earlier than three cycles after its handshake and one cycle after the previous AR left. These are the gate's own latencies, because the specification gives none for reads.
- ARs leave in order with every field unchanged, and ARREADY follows the number of queued ARs.

The memory master's ready is high in about 70% of cycles, and a reset falls in mid-traffic at cycle 14,000. At the end, eight directed cases each take an AR to a line that is held with no entry free, once for each port, with the held line entering C0 in the AR's handshake cycle, in the capture cycle, two cycles after the handshake and 20 cycles after it. The line lands 40 cycles after its entry, and the AR must leave after that.

One run at seed 1 in the four-state simulator (``make test-unit``) gave:

=============================================== =======
count                                           seed 1
=============================================== =======
checks passed                                   66,365
checks failed                                   0
ARs sent                                        1,149
ARs with a write to wait for                    491
ARs with a held write to wait for               64
held lines that entered C0 in a capture cycle   18
held lines that entered C0                      7,675
=============================================== =======

Seeds 2 to 8 passed as well. Built under Verilator as ``make coverage`` builds it, the testbench passed at seed 1 with 66,349 checks, because its random stream differs there, and it covered all 92 line points and 48 branch points of ``bss_read_gate``. Mutant M53 is run against this testbench.

Four faults, each applied to a copy of ``bss_read_gate.sv`` outside the repository, fail the testbench at seed 1:

=========================================================================== ============= ================ ================
fault                                                                       checks failed first failure    checker failures
=========================================================================== ============= ================ ================
wait bit not moved to the take index when the held line enters C0           40            cycle 2,625      97
held line entering C0 in the capture cycle not waited for                   5             cycle 5,803      0
holding registers not read at capture                                       43            cycle 2,614      0
every line entering C0 in the capture cycle waited for                      23,635        cycle 28         0
=========================================================================== ============= ================ ================

With the first fault, the directed cases whose held line enters C0 two and 20 cycles after the handshake fail on both ports, and the checker's rule that a holding-register bit moves to the take index fails. The testbench alone, without the checker bound, gives the same 40 failures.

Memory master unit testbench
----------------------------

The memory master's read side has a unit testbench of its own (``dv/unit/mem_master/tb_mem_master.sv``). It drives both read gate channels with random ARs, which stay valid and unchanged until taken, the memory AR ready, and R beats with random 9-bit RIDs, random data and each port's RREADY. The write path is left idle, because the top-level tests cover it. The traffic changes every 500 cycles between four patterns: both ports at random with memory ready at random, port 0 alone with memory always ready, both ports always valid with memory always ready, and port 1 holding RREADY low for 50 cycles at a time. A reset falls at cycle 9,000. The checks are:

- At most one read is taken from the gates per cycle, and a port whose read waited while the other port was served is served before that port again.
- Memory ARs come in the order the reads were taken, with the port above ARID and every other field unchanged, and stay unchanged while stalled.
- While memory takes every AR, a read is taken in every cycle in which a port offers one.
- An R beat goes only to the port that the top bit of RID names, with ARID and the beat's data, response and last bit, and beats reach each port in the order memory sent them. ``m_axi_rready`` follows RREADY of the named port.

One run at seed 1 in the four-state simulator passed 133,124 checks with none failed. It took 12,411 reads from port 0 and 6,502 from port 1 and delivered 6,147 and 6,041 R beats, and 6,527 beats waited on their own port's RREADY. Seeds 2 to 5 passed as well. Built under Verilator, it passed at seed 1 with 133,236 checks and covered 47 of 50 line points and 23 of 33 branch points of ``bss_mem_master``, the misses being on the idle write path.

Five faults, each applied to a copy of ``bss_mem_master.sv`` outside the repository, fail the testbench at seed 1:

=================================================================== =============
fault                                                               checks failed
=================================================================== =============
R beats routed by RID bit 7                                         25,671
ARID sent without the port bit                                      6,501
grant moved only while the granted port has no read                 10,752
``m_axi_rready`` taken from port 0 whatever the RID                 9,902
gate readies raised whatever the skid's room                        18,154
=================================================================== =============

The first four were run without the memory master checker bound. The last one was run with it, and its rule that the readies match the skid's room fails as well.

Scope match and rule TCAM unit testbenches
------------------------------------------

The scope match and the rule TCAM share a testbench group (``dv/unit/rule_tcam``), because classify joins them in C1. Each testbench has a model of its own, written from the specification.

``tb_bss_rule_tcam.sv`` programs both banks through the APB access port and checks every hit, tag index and read-back against a rule list. Control words carry a random class and scope number, and random values in the bits that are not stored. The testbench drives ``rule_applies_c1`` itself, mostly as the classes of its own rule list give it for a random line scope (unscoped, or scope 0 to 3), sometimes as a random vector and sometimes as all ones. A rule that does not apply is passed over in the model as if it were invalid. In every cycle the exported classes and scope numbers must equal those of the lookup bank. Directed cases mask each rule off its own key and let it apply alone, skip a lower rule that matches every key, and read back every class and a spread of scope numbers.

``tb_bss_scope_match.sv`` drives both banks' scope tables, the line and the rule classes directly. Its model compares every RID and PASID bit under its mask, takes the smallest valid match and derives each rule's applicability from the class table of the specification. Applicability is checked in every cycle, lookup or not, and ``scope_c2`` in the cycle after each lookup. The directed cases cover every entry invalid, invalid matching entries passed over, two valid matches, partial masks, each entry alone in both banks with a SCOPE rule for every number, and every single-bit miss of an exact entry. Random tables then draw RIDs and PASIDs from small sets, so lines often match several entries.

At seed 1 the TCAM testbench passed 42,512 checks. In it 4,729 lookups passed over a matching rule that did not apply, and rules of classes 0, 1 and 2 gave 1,780, 2,601 and 2,425 hits. The scope testbench passed 37,874 checks, with 11,283 lookups that matched several entries and 3,251 that passed over a lower invalid match. Seven faults, each applied to a copy of ``rtl/`` outside the repository, were run at seed 1 with the checkers bound:

=================================================================== ============= ================
fault                                                               checks failed checker failures
=================================================================== ============= ================
TCAM match ignores ``rule_applies_c1``                              4,723         7,009
class stored from bits 19:18 of the control word                    11,280        0
scope numbers exported from the other bank                          10,325        0
PASID mask left out of the scope compare                            21,599        46,000
a SCOPE rule applies for any matching entry, not only the lowest    4,436         8,872
``scope_c2`` loaded without the lookup enable                       0             3,722
TAG_SIZE taken from the other bank                                  15,611        31,222
=================================================================== ============= ================

The specification says nothing of ``scope_c2`` in a cycle that follows no lookup, so the testbench does not check it there. The unit holds it, which only the checkers assert.

Ingress unit testbenches
------------------------

The ingress testbench (``dv/unit/ingress/tb_ingress.sv``) runs one port's ingress, with ``PORT`` 0, through the arbiter to a read gate, with the arbiter's port 1 idle. It checks the beat address, record and word of every beat on ``ing_arb_*`` at its W handshake, and then the C0 take and the C1 line of the same line once an entry is offered. WREADY must follow the AW, record and holding-register conditions. The tracker offers no entry in short random gaps, so lines wait in the holding register (255 at seed 1) and the read gate sees them held. About 30% of the retire slots that no line of port 0 uses carry an event of port 1 with SLVERR and a record that port 0 has in use, and the B responses of port 0 must not change.

The arbiter has a testbench of its own (``dv/unit/ingress/tb_ingress_arb.sv``), because at the top level both holding registers are full only while the tracker is. Its scoreboard keeps the accepted lines in acceptance order. The lines of one cycle are queued with the round-robin pointer's port first, and the pointer moves after every cycle in which both ports accept. Lines must enter C0 in that order, so the scoreboard never ranks candidates itself.

Inputs change at the falling edge, and a port offers a beat only while its ``arb_ing_hold_empty`` is high. At the rising edge the testbench checks:

- a take in exactly the cycles with ``trk_ing_free_valid`` high and a line waiting, at the offered index, and then the C1 line and the data buffer write of the oldest waiting line with its own beat fields, word, port and acceptance-cycle epoch,
- ``arb_ing_hold_empty``, ``ing_rgt_held_valid`` and ``ing_rgt_held_line_addr`` against the lines waiting from earlier cycles, at most one per port,
- ``ing_rgt_take_held`` for the take of a line accepted in an earlier cycle,
- ``ing_cls_next_epoch`` against the epoch of the oldest waiting line, or the active bank when none waits,
- ``ing_trk_accept_valid`` against the beat valids,
- that no line is still waiting after two cycles with an entry offered, and none at the end.

The tracker offers a random free index while fewer than 24 entries are in use, and an entry in use frees up with a chance of 15% per cycle. The active bank flips in 5% of cycles. Phases of 2,500 cycles offer beats on each port in 55% of cycles and an entry in 75%, except three: both ports saturated with an entry in every cycle, both saturated with an entry in 10% of cycles, and port 0 saturated with port 1 idle. A reset falls at cycle 21,000 after 50 cycles without beats, and the phases start again after it. In the first saturated phase of each run a line must enter C0 in all but at most four cycles, and each port must take 48% to 52% of the lines.

One run at seed 1 in the four-state simulator (``make test-unit``) passed 657,562 checks with none failed, with the arbiter's checkers bound. Seeds 2 to 5 passed as well.

=================================================== ============= ================
count                                               minimum       seed 1
=================================================== ============= ================
lines accepted on port 0 and port 1                                16,355, 11,289
lines of port 0 and port 1 in the saturated phases  48% to 52%    2,500, 2,501
takes in the 5,000 saturated cycles                 4,996         4,999
cycles in which both ports accept                   100           2,894
cycles with both holding registers full             100           7,869
held lines that entered C0                          1,000         17,132
of them beside a beat of the other port             100           10,152
=================================================== ============= ================

Three faults, each applied to a copy of ``bss_ingress_arb.sv`` outside the repository, fail the testbench at seed 1, and the arbiter's checkers fail with each of them:

=================================================== ============= ==============
fault                                               checks failed first failure
=================================================== ============= ==============
round-robin pointer never moves                     14,670        cycle 14
older of two held lines taken second                41,556        cycle 18
``ing_cls_next_epoch`` always the active bank       3,179         cycle 61
=================================================== ============= ==============

Ingress arbiter checker
-----------------------

``bss_ingress_arb_checker`` is bound into the arbiter wherever it is simulated, through ``rtl/bss_sim.f`` and the ingress unit file list, beside the arbiter's formal checker. Both keep the same shadow of acceptance order and check the properties listed with the proof (Formal proofs, bss_ingress_arb), and the simulation checker's messages name the values seen. Neither checker failed in the ingress and arbiter testbenches at seed 1.

Three faults, each applied to a copy of ``bss_ingress_arb.sv`` in the build folder, were run in the arbiter testbench at seed 1. Each fails the testbench and both checkers, and the checkers fail first in the same cycle as the testbench. The same copies fail the proof (Formal proofs, Planted faults). The first two faults are also rows of the arbiter testbench's own table above.

=============================================================== ============= ============= ================
fault                                                           checks failed first failure checker failures
=============================================================== ============= ============= ================
round-robin pointer never moves                                 14,670        cycle 14      37,349
the younger of two held lines goes first                        41,556        cycle 18      46,217
a held line enters and clears the other port's holding register 28,291,382    cycle 19      30,397
=============================================================== ============= ============= ================

The checker failures count the messages of the simulation checker.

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
error_<cause>               an ERRLOG_INFO read returns a valid entry of that cause, for each of the ten causes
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
regulator_throttled         a stash line that the model throttles for certain is written to memory
regulator_load              the regulator's bank switches and loads the bucket of a newly enabled partition
both_ports_w                both ports take a W in one cycle
held_line_port_<p>          a line of port p is shown held, by the rules of the ``dual_`` tests (0, 1)
ar_waits_held_line          an AR is taken while a line of the other port to one of its lines is shown held
r_beat_port_1               an R beat is taken on port 1
random_same_line_other_port a line is accepted while a line of the other port to the same address has not landed
random_nack_port_1          a request for a line of port 1 is NACKed
random_redirect_port_1      a stash of port 1 that its decision sent to a slice is written to memory without a NACK
random_ecc_<kind>_port_1    a line of port 1 finds a corrected or an uncorrectable word (corrected, uncorrectable)
random_throttled_port_1     the model throttles a line of port 1 for certain
perf_commit_held_line       a line accepted in the cycle of a COMMIT enters C0 in a later cycle
perf_ports_alternate_1000   the two ports take one line each in turn for 1,000 cycles in a row
scope_steer_<mode>          a scoped line is decided in that mode (tph, rule, window, off)
scope_range_offered         a filtered error is offered to the error log
scope_range_filtered        a filtered error is not offered, because its scope's bit stood at 1
scope_no_tph_filtered       a NO_TPH line of a scope is not offered, because its scope's bit stood at 1
scope_reserved_filtered     a reserved action of a scoped line is not offered, because its scope's bit stood at 1
scope_clear_rearm           a filtered error is offered after errors of its scope that the bit held back
rule_skipped_by_class       a valid rule matches a line's key ahead of its hit, or without one, and does not apply to the line
rule_class_<class>_hit      a line takes its tag index from a rule of that class (unscoped, all, scope)
read_hint_<action>          an AR goes out with the hint of that action (forced_slice, stash_near, stash_home)
read_no_hint_<reason>       an eligible AR goes out without a hint for that reason alone, counting only the epochs
                            that can give no hint (disabled, sideband, uncorrectable, no_entry, memory, reserved,
                            throttled, zero_mask, shrink, dropped, cleared)
read_hint_write_redirect    a stash line is redirected to memory by a hinted read of its line for certain
read_hint_dropped           a hinted decision goes out without a hint because every slot is held
read_hint_slot_marked       a commit marks the slot of an outstanding hinted read of a shrunk partition
read_hint_c0_contention     a write line is accepted while an eligible AR may take C0 within its entry window
read_hint_negative_count    a hinted read surely leaves its partition's token count below zero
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

Later features add rows drawn only from the lines they added or changed (``DRAW_SINCE`` set to the commit before the feature). The tag-table ECC added M54 to M59, and the bandwidth regulators, the ECC hardening, the register changes and the tracker's unpark restructure added M60 to M67 (three from the regulator, one from the codec, two from the registers and two from the tracker), committed before their first run. The second upstream port added M68 to M75 (two from the ingress and its arbiter, two from the read gate, two from the write tracker and two from classify), with the regulator and shrink lines of classify given to ``random_dual`` seed 1. M74 (the donor's shrink check ORed instead of ANDed, so every donor stash counts as shrunk) survived ``random_dual`` seed 1, whose banks gave no old-epoch donor stash of an unshrunk donor while the old bank was locked. ``random_commit`` seed 1, which commits random banks with donor fallback under traffic, kills it through the fallback counters, so the row names that test. The gap in ``random_dual`` is listed among the known issues. The read hints and the scope filter added M84 to M94 (two from the read gate, one from the ingress arbiter, four from classify, two from the memory master and its read table, and two from the counter bank and its registers). M92 left the table when the read table's end moved a cycle after the last beat and its line went, and M95 was drawn from the memory master's new lines in its place. M89, the corrected flag of an APB read's ECC status set to 0, survived ``read_hint_actions``, which makes no APB read of a corrected word, and ``ecc_apb_read`` kills it, so the row names that test. Five rows left the table because their lines are gone: M60 to M62 with the regulator's signed counts, and M64 and M77 with the throttle and scope error counter files, which one counter bank replaced. The timing closure of the page-offset beat address, the registered tag-table access, the read gate's span, the memory master and the saturating counter took out M28, M31 and M59, whose lines are gone, and added M96 to M103 (two from the ingress, one from the read gate, three from the registers and two from the memory master's read table). The tag-table and RAM wrapper changes had no line that an operator can change. M99 survived the register testbench, because under legal APB it changes nothing, and the testbench gained the abandoned transfers of the Registers section, which kill it. The unit reset stages added M104 from their one flop. The other lines that they changed only renamed the reset, and were not drawn.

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

``read_hint_random_off`` seed 1 was known. A read that waited behind a read stalled for three cycles on the memory port went out hinted, with a commit that took a way from its partition in the first cycle of the stall. The model had let the read leave its gate no more than two stalled cycles before its first ARVALID, and so expected the hint to be cleared, while the specification lets it leave in any cycle of the stall and so allows the hint. With the model fixed, seeds 1 to 6 pass. ``read_hint_commit_sweep`` repeats the case and sweeps the commit over the read's C0, decision and gate cycles, with stalls of 0 to 5 cycles, the block idle or both ports writing, and a commit that shrinks the partition, turns READ_HINT off or does both. Where the block is idle the test also expects the hint from its own reading of the specification. It fails on the earlier model with 8 errors and passes on the fixed one.

``perf_release_chain_126`` was, at 292 cycles, while the old bank stayed locked until the B of every old-epoch memory write. Now that a memory write is final at its pick, it measures 190 cycles.
