Design review
=============

The plan was reviewed before design work with only the requirements and the plan at hand. Each finding below was shown with a failing case, and the architecture carries its fix. A second reading of the plan later added the rows R1 to R4, and a reading of the timing restructure of the tracker choices and the burst records added R5 to R10. A reading of the release changes to the old bank's lock added R11 and R12. The same reading covered the tag-table ECC and gave R13 to R15, and a reading of the ECC plan and its specification, with budgets recomputed from the tool notes' figures, gave R16 to R23. A reading of the bandwidth regulators and the ECC hardening gave R24 to R29. A reading of the second upstream port gave R30 to R33, and a reading of the PASID scopes gave R34 and R35. A reading of the read completion stash hints gave R36 to R40, and a reading of the widened scope error filter gave R41 to R45. A reading of the timing closure changes, which keep the beat address inside its 4 KB page and register the APB accesses to the tag table, gave R46 to R48. Where a row of that reading found the design already right, the fix column says so and the plan was reworded. The last column names the test or run that covers the row. Tests are top-level tests in ``dv/tests/list.txt`` unless a unit testbench is named, and the known-issues list in the README says which of them do not pass yet.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - Slice s has A then B outstanding and C, to B's line, queued. A is NACKed. C sees B as issued on s and goes next with ``restart``. The go-back-N window NACKs B, which reaches memory after C was ACKed, so per-line order breaks.
     - high
     - After a NACK the port sends nothing until every earlier request is answered, then the next request carries ``restart``.
     - ``dr1_nack_same_line_queued``; Murphi cycle model (``make model``); ``tb_slice_port``
   * - DR2
     - X's hazard compare finds Y, and Y retires and frees its index before X's link is set. A new write takes the index and chains behind X, so X and W wait on each other, or X misses Y's NACK.
     - high
     - Retire, free, NACK and redirect events of the compare and link cycles are forwarded into the link. Waits are state bits cleared by events.
     - ``dr2_retire_in_compare_cycle``; ``tb_write_tracker``; Murphi cycle model
   * - DR3
     - A W handshake in the COMMIT access cycle takes the old epoch before it is counted, so the lock clears while the line still reads the old bank. An AR one cycle after a W to the same line misses it.
     - high
     - The epoch count runs from the W handshake, and the read gate compares against lines in C0 and C1 as well.
     - ``dr3_commit_in_w_cycle``, ``dr3_ar_after_w``
   * - DR4
     - Just after a commit, old-epoch lines read the old bank's one-port tag macros while APB reads the same bank as the new shadow.
     - high
     - Every APB access to the shadow bank gets PSLVERR while it is locked, and the lock covers lines from their handshake.
     - ``dr4_shadow_access_after_commit``; tag-table checker assertion on one access per macro per cycle
   * - DR5
     - Beat 0 of a four-beat burst gets SLVERR and frees its entry. Later beats arrive late and the B says OKAY.
     - medium
     - A burst record from the first beat to the B holds the accumulated response.
     - ``dr5_slverr_early_beat``
   * - DR6
     - A one-stage decision and a flat 128-entry egress round robin miss the 2,083 ps period, and W accepted a cycle after AW puts the slice request past cycle 8.
     - high
     - TCAM compare in C1, slice select in C3, credit decision in C4, per-channel lists with a 17-way pick, AW bypass. Slice request at cycle 7.
     - ``perf_latency``; ``make synth`` timing
   * - DR7
     - One AXI ID whose lines change channel waits a round trip per change, and acceptance falls far below 95%.
     - high
     - No hardware fix, because these interfaces give no earlier ordering point than ACK or B. The 95% stream is defined with 256 IDs, and a 16-ID stream is reported without a target.
     - ``perf_acceptance``, ``perf_acceptance_16id``
   * - DR8
     - The last old-epoch write is a STASH_HOME burst behind a memory write of its ID. It waits for the B and then one slice round trip per line, so the old bank is freed after about 283 cycles.
     - high
     - While the old bank is locked, an old-epoch stash that waits for a predecessor on another channel is redirected to memory.
     - ``dr8_drain_chain`` (old bank release)
   * - DR9
     - A slice slot is held for about R + 3 cycles, so 32 outstanding sustain one line per cycle only to R = 29, and memory sustains 0.65 lines per cycle.
     - medium
     - Budgets corrected. The outstanding limits stay.
     - ``perf_slice_latency_29``
   * - R1
     - A is outstanding on slice 3, and B (same line) is already valid with ready low when A's NACK arrives. If the pause ends at once, B is sent and NACKed while C goes with ``restart`` and is ACKed before B lands.
     - high
     - Requests already picked or valid at the NACK count as sent and go out with ``restart`` = 0. The pause ends only after they are answered and their NACKs are applied, so C parks behind B.
     - ``rv1_nack_with_picked_request``; ``tb_slice_port``; Murphi cycle model
   * - R2
     - A stash to line X is ACKed, and a later read or fallback write of X goes to memory while slice 3 still holds the stash.
     - medium
     - The interface specification now states that the slices and the memory controller form one coherent memory, and the testbench models one memory image. The block does not move copies.
     - ``rv2_coherent_downstream``
   * - R3
     - With BREADY held low, single-line bursts free their tracker entries but keep their burst records, and a burst is accepted with no record free.
     - high
     - 128 burst records. The first W beat of a burst is accepted only when a record is free.
     - ``rv3_bready_low_records``
   * - R4
     - Old-epoch stashes parked before the commit keep their slice decisions, so an alternating chain holds the old bank for about 488 cycles.
     - high
     - The drain redirect covers every old-epoch stash that waits for a predecessor on another channel while the bank is locked, including those parked before the commit.
     - ``rv4_drain_parked``; Murphi message model
   * - R5
     - With the group chosen a cycle ahead and no skip of the last choice, the drain redirect was worked to one stash every two cycles, and a one-ID chain of 80 stashes alternating between two slices then holds the old bank about 266 cycles. Measured on the design, the redirected chain also rejoined the memory list only one line every three cycles, for 356 cycles.
     - high
     - The redirect search already skipped the last choice, which the notes now say again. An unpark that finds no candidate takes the parked ID successor of the line being unparked in that cycle, so a redirected chain reaches memory one line a cycle (242 cycles). By an estimate from the interface figures, a chain of more than about 90 memory lines cannot meet 256 cycles with 64 memory writes outstanding, and the 126-line chain is listed as a known issue.
     - ``perf_release_chain_80``, ``perf_release_chain_126`` (known); ``tb_write_tracker`` redirect-rate and chain-rate phases
   * - R6
     - A head goes back to parking and the links see it a cycle late. A line of its ID whose C4 read falls in that cycle sees the head as placed, joins its list unmarked and lands ahead of the head, which waits for a memory B.
     - medium
     - The design reads the predecessor's state at the C5 join, so the line joins held. The microarchitecture notes now say so, and the pipeline model takes the same reading. With the other reading the model finds the case.
     - ``order_parked_head`` (gaps 1 to 6 and the mirror case); ``tb_write_tracker`` parked-head phase; Murphi cycle model
   * - R7
     - An unpark choice that is stopped because its list just parked a head is dropped after the round-robin pointers have moved past it, so the entry waits a full round again, and this can repeat.
     - medium
     - A stopped choice is kept and tried again in the next cycle with both pointers held. The checker bounds the wait in choices of other entries.
     - ``tb_write_tracker`` (bounded-wait assertion); ``unpark_bounded_wait`` in every simulation
   * - R8
     - An APB write to a TCAM word begun while the block is held in reset would be lost if the table access were issued only in the setup cycle.
     - medium
     - None needed. The registers issue the access in the first cycle of the transfer with PSEL high after reset, which the specification now states.
     - ``apb_across_reset``; ``tb_regs``
   * - R9
     - A burst's predecessor of the same AWID is picked for its B in the setup cycle of the new record, so the new record links to a record that was already picked and its ID hangs.
     - low
     - None needed. The setup treats a pick in its own cycle as done, which the notes now say.
     - ``b_pick_successor_setup``; burst-record proof (order property)
   * - R10
     - The known-issue list still gave the one-ID stream at 50.59%.
     - low
     - The list was updated from the run after one B per cycle per ID landed.
     - ``perf_acceptance_one_id``
   * - R11
     - A one-ID chain over two slices drains through 124 memory writes. With the lock held until every old-epoch B, those writes need two memory round trips with 64 outstanding, and the old bank is released 292 cycles after the last old-epoch acceptance.
     - high
     - A memory write holds the old bank only until it is picked for the memory port, because after that it reads no table and can be neither NACKed nor redirected. Its tracker entry still lives until its B.
     - ``perf_release_chain_126``; ``perf_release_full_memory`` (128 old-epoch memory lines in flight at the commit); ``tb_write_tracker`` in-flight count cases; write tracker proof (in-flight count)
   * - R12
     - 128 old-epoch stashes go to one slice that answers in 24 cycles, with no channel change and no lost way. Each of four NACKs costs a go-back-N pause of about 27 cycles, and the old bank is released about 263 cycles after the last acceptance.
     - high
     - While the old bank is locked, a NACK on a port also redirects to memory every old-epoch stash bound for that port and not yet issued. The release bound is stated for ready ports, slice answers within 29 cycles and memory within about 96 cycles, at any NACK rate. Under ready backpressure the release time is measured and printed, not bounded.
     - ``perf_release_nack``; release times printed by ``random_commit``; ``tb_write_tracker`` NACK drain cases
   * - R13
     - A double-bit error in a hot tag entry logs TAG_ECC_UNCORRECTABLE for every line. The 16-entry log fills in about 17 cycles, and later slice and memory errors are only counted as lost.
     - medium
     - An uncorrectable error is logged with its bank and index (ERRLOG_TAG), and ECC_UNCORRECTABLE counts every occurrence. The first fix held back only a repeat of the bank and index in ECC_STATUS. Since R28 an error is logged only while ECC_STATUS.UNCORRECTABLE is clear.
     - ``ecc_hot_entry_slice_error``; ``ecc_hot_entry_long``
   * - R14
     - A rule or window miss, or a malformed TPH tag, still reads some tag word. A flipped bit there changes counters, status or the log for a line that used no entry, which the reference model cannot predict.
     - medium
     - Only decisions that use a tag entry check the word and raise ECC events.
     - ``ecc_miss_no_event``
   * - R15
     - Software repairs A[7] by writing B[7] and committing. A[7] keeps its bad bit and becomes active again at a later commit.
     - medium
     - The specification gives the repair as a write in the shadow bank, a commit, and after COMMIT_DONE the same write in the new shadow bank.
     - ``ecc_repair``
   * - R16
     - Decoding after the 16-to-1 read select puts the syndrome, the column match and the correction in series with the partition and cluster muxes of C3, an estimated 2.17 ns against 2,083 ps.
     - high
     - Each macro's word is decoded by its own decoder ahead of the read select, so the syndrome runs beside the select fan-out. An uncorrectable word only clears the stash and reserved bits of the C4 register, which keeps the late flag off the slice and mask logic.
     - ``make pnr-layout`` of the classify path (worst WC setup slack +64.3 ps, on the window match; a timing report of the same routed unit gives the macro to ``stage_c4_q`` path +168.2 ps); ``make synth`` (a timing report of its netlist gives that path +424.6 ps); ``perf_latency_ecc`` (8 cycles)
   * - R17
     - A zero-wait TAG_ENTRY read puts the decoder between the macro and ``apb_prdata`` and ``apb_pslverr``, an estimated 2.02 ns with the port's output budget.
     - high
     - None needed. The per-macro decoders of R16 serve the APB read too, and the path meets timing with the port budgets, so the read keeps zero wait states. It is the latest path of the design in the synthesis layout estimate, so a later change that lengthens it must register the read data and add a wait state. The registered tag access of R46 and R47 gave reads one wait state for the address side only, so this path from the macro to ``apb_prdata`` stands as described.
     - ``make synth`` (its layout estimate gives the macro to ``apb_prdata`` path +56.7 ps); ``make pnr-layout`` of the classify path (its final report gives the macro to the read-error port +84.7 ps at WC); ``ecc_apb_read``
   * - R18
     - In RULE mode a line with TPH = 0 and PH = 1 hits a rule whose word has a flipped bit. The plan counted it as a lookup, while malformed lines count in no counter.
     - medium
     - The specification says a line uses a tag entry only when it has no malformed sideband. The design already reads no entry for such a line in any mode.
     - ``ecc_miss_no_event`` (malformed lines that hit a rule and a window on a flipped word)
   * - R19
     - Two uncorrectable entries hit in turn differ from the bank and index held each time, so every line is logged and the log fills.
     - medium
     - Fixed by R28: one entry per clear of UNCORRECTABLE, whatever the bank and index. ECC_STATUS and the counter show the rest.
     - ``ecc_alternating_entries``; ``ecc_double_bit``; ``ecc_log_priority`` (an uncorrectable error that finds the log full)
   * - R20
     - A clear of UNCORRECTABLE while a hot entry is hit every cycle may or may not re-arm the log, and the effect reaches past the plan's 8-cycle window. An APB read and a lookup that find errors in one cycle leave the bank and index open.
     - medium
     - The specification fixes the timing: a lookup updates ECC_STATUS at the end of C4 and its log check sees the status left by the end of C3, APB reads and clears update at the end of their access cycle, a set wins over a clear, and a lookup's bank and index win over an APB read's.
     - ``ecc_status_window`` (clears and reads three, four and five cycles after a handshake); ``ecc_hot_entry_long``
   * - R21
     - Free outcomes were allowed within 8 cycles of a line, while the registers could show its error up to 12 cycles after it.
     - low
     - One 12-cycle window for register reads and counter writes, and the exact rule of R20 for the log check.
     - ``ecc_status_window``
   * - R22
     - The 32-bit ECC counters saturate only after about 4.3e9 lookups, so a top-level test cannot reach the limit.
     - low
     - None at the port, where any write clears a counter. The saturating counter is tested at a narrow width and at 32 bits from a preset value set by the testbench.
     - ``tb_sat_counter``; ``tb_regs``
   * - R23
     - The all-zero word is a valid codeword, so a macro whose output is stuck at zero reads as clean MEMORY entries and raises no ECC event.
     - low
     - Fixed by R29: check bits C0 and C1 are stored inverted, so the all-zero and the all-one words are uncorrectable, and the reset sweep writes the reset entry's codeword.
     - ``make formal`` (``bss_ecc``); ``ecc_stuck_zero_bank0``, ``ecc_stuck_zero_bank1``; ``ecc_reset_sweep``
   * - R24
     - A commit shortens REFILL_PERIOD from 1000 to 100 with the period counter at 500. The refill in the next cycle uses the new settings while old-epoch lines still reach C4, so an old-epoch line stashes on a token that its own bank never granted.
     - high
     - The regulator runs on its own bank, which switches exactly between the last old-epoch decision and the first new-epoch one. The specification takes it from the oldest line accepted three or four cycles earlier, or else from the bank of a line accepted two cycles earlier, which is exact at the ports and keeps the C1 line off the token counts. With the second port the rule reads as the oldest line accepted before the last cycle and not yet decided, so a line that waits in a holding register keeps the regulator on its bank. The switch loads and limits the counts before the first new-epoch decision, and a refill in the switch cycle uses the new settings.
     - ``reg_commit_switch``; ``random_regulator``; ``tb_bss_bw_regulator``; ``make formal`` (``bss_bw_regulator``, bank rule by induction)
   * - R25
     - Fallback mode DONOR with an unregulated donor lets every line of a throttled partition stash in the donor on the same slice, so the regulator has no effect.
     - high
     - A line refused by its own regulator goes to memory in both fallback modes. Only lines refused for credit or mask use the donor, which must pass its own regulator and takes its own token.
     - ``reg_donor_unregulated``; ``reg_donor_regulated``
   * - R26
     - A commit lowers BURST from 4,095 to 16 with REFILL_PERIOD 65,535 and a full bucket, and the partition stashes 4,095 lines back to back before the next refill.
     - medium
     - At the regulator's bank switch every count is limited to the new BURST, and a partition turned on is loaded to it.
     - ``reg_lower_burst``; ``reg_turn_on``
   * - R27
     - Every partition regulated with RATE 1 and BURST 1 per 40 cycles, above its share. The first line of each burst takes the only token, the memory share reaches 72% and acceptance falls near 90%.
     - medium
     - The specification fixes the regulated 95% stream: RATE at least 1.25 times the partition's share of the lines per period, and BURST at least 16 and at least RATE. The 95% target stands.
     - ``perf_acceptance_regulated``; ``perf_latency_regulated``
   * - R28
     - With the check bits stored inverted, a tag macro stuck at 0 or 1 makes every one of its words uncorrectable. Consecutive errors differ in index, so the bank and index filter passes each one and the log fills within about 64 cycles.
     - medium
     - TAG_ECC_UNCORRECTABLE is offered to the log only for the first uncorrectable error after software last cleared ECC_STATUS.UNCORRECTABLE, or after reset. The status and the counter record the rest.
     - ``ecc_stuck_zero_bank0``, ``ecc_stuck_zero_bank1``, ``ecc_stuck_one_bank0``, ``ecc_stuck_one_bank1`` (each with a slice protocol error that must be logged); ``ecc_alternating_entries``
   * - R29
     - A 39-bit word split over two 32-bit macros, with the data macro stuck at 0, reads as a clean MEMORY entry for about one entry in 128 and as corrected for about 39 in 128.
     - medium
     - Every word lies in one 128 x 64 macro, so a stuck macro turns a whole word to all zeros or all ones, and the codec proof covers both words.
     - ``make formal`` (``bss_ecc``); the four stuck-macro tests
   * - R30
     - A port's W to line X is held because the tracker is full. The other port's AR to X matches the held line, which has no tracker index yet, so the AR leaves at once and reads the old X.
     - high
     - Each read gate compares its AR with both holding registers as well as the pending entries and the C1 line. A queued AR keeps one wait bit per holding register, and in the cycle the held line enters C0 the bit moves to the line's take index (set directly for an AR captured in that cycle).
     - ``dual_read_held``; ``tb_read_gate`` (held lines in both holding registers, and a planted copy without the move)
   * - R31
     - A port holds RREADY low for 10,000 cycles with read data pending. The other port's reads queue behind it on the shared R channel and its ARREADY drops.
     - medium
     - None built. Both ports face PCIe bridges, which sink completions without limit, so such stalls are short. The specification states the dependency, and a per-port R buffer with reserved space, at about 1 KB per port and a cycle of read latency, is recorded as not built.
     - ``dual_rready_stall`` (the other port's stall, measured and printed); the README's known issues
   * - R32
     - The memory port is integrated with 8-bit IDs, drops the port bit of ARID and returns the second port's read data to the first.
     - low
     - Memory IDs are 9 bits in the port table and the specification: ARID with the port on top, AWID 0, and R beats return by the top bit of RID.
     - ``dual_equal_arid``; ``random_dual``; ``tb_mem_master``
   * - R33
     - Both ports use AWID 2. A rule on AWID 2 meant for one port's NIC also stashes the other port's bulk writes, and a memory error entry cannot tell the ports apart.
     - low
     - The specification states that rules tell the ports apart by requester ID only and that the SoC gives the ports disjoint requester IDs. Every error-log entry with a requester ID names its port in ERRLOG_INFO.PORT.
     - ``dual_errlog_ports``; ``tb_regs``
   * - R34
     - The host keeps rule 10 (ST 5 to tag 5, partition 0) and a catch-all rule 63 at the reset scope field, then adds scope 4 for a VF with two scoped rules. The guest sets ST 5, or writes a buffer that no scoped rule covers. Rule 10 or 63 applies to the scoped line, and the tenant stashes into the host's partition 0 and takes its credits.
     - high
     - Every rule has a scope class. UNSCOPED, the reset value, applies to unscoped lines only, ALL to every line, and SCOPE s to lines of scope s only. Applicability is ANDed into the hit vector before the priority encode, so all classes share one priority order.
     - ``scope_rule_classes``; ``scope_random``; ``make formal`` (``bss_scope_match``, applicability of each class)
   * - R35
     - A guest sends ST 40 with TAG_SIZE 16 at line rate. About 0.8 log offers per cycle fill the 16-entry log in about 20 cycles, and a slice protocol error meanwhile only counts as lost. Entries carry one RID, shared by every PASID tenant of the device.
     - medium
     - A sticky SCOPE_ERROR bit per scope gates the log, so each scope logs one entry per clear. The entry carries the scope number, and a saturating SCOPE_ERROR_COUNT per scope counts every occurrence.
     - ``scope_error_filter`` (both ports), ``scope_error_timing``; ``tb_regs``
   * - R36
     - A hinted AR to line L goes to memory. A write to L from another ID, accepted two cycles later, is stashed and ACKed near cycle 30. Near cycle 105 the memory side fills the read's older data into the LLC and hides the write.
     - high
     - Every write line is compared in C1, by a unit of its own beside the hazard CAM, with the line ranges of the ARs in both gates that wait for or hold a hint and of the 32 hint slots. A match goes to memory as a fallback, and the memory side orders it after the fill.
     - ``read_hint_r36``; ``read_hint_random`` (seeds 1 to 3); ``tb_hint_guard``
   * - R37
     - A commit in cycle T. Port 1's old-epoch line is held at T, and at T+1 a queued AR wins C0 with the new epoch. C4 sees old, new, old, and the regulator switches banks twice, loading or clamping the held line's old-epoch bucket with the new bank's settings.
     - high
     - An AR takes the epoch that a write line would take in C0: the oldest held line's epoch while a holding register is full, else the active bank. Decisions reach C4 in epoch order.
     - ``read_hint_r37``; ``make formal`` (``bss_ingress_arb``); ``tb_ingress_arb``
   * - R38
     - Partition 5 is regulated at RATE 1 per 64 cycles with BURST 16, and its device sends 4 KB hinted reads. Each is classified once and takes one token, so 64 lines are filled per 64 cycles and a full bucket lets 1,024 lines through.
     - high
     - A hinted read needs a count above zero and takes one token for every line it covers. The count may go down to -63, and refills repay it.
     - ``read_hint_r38``; ``tb_bss_bw_regulator``
   * - R39
     - Read A of partition 3 is decided in C4 in the commit cycle and written into its gate a cycle after the gate's clear, or A has left the gate and waits for ARREADY or a table entry. It is in no gate and not in the table, so it is never marked, HINT_DRAIN stays 0, software reuses the ways and A's fill lands in another partition's ways.
     - high
     - The clear also covers a decision written into a gate in the flip cycle. A read holds its table entry from the cycle it leaves the gate, and marking covers reads whose AR handshake is still pending, so a hinted read is always in a gate or in the table.
     - ``read_hint_r39``; ``tb_read_gate``; ``tb_mem_master``
   * - R40
     - A 64-entry read table caps every read, hints off included, at 0.65 per cycle against a NIC's 0.8 single-line reads per cycle. With hints on, a 4-entry AR queue held about 7 cycles per AR caps a port at 0.57.
     - medium
     - 128 read-table entries, and AR queues of 8 per port.
     - ``perf_read_rate`` (measured with hints off and on, reported beside the write targets); ``read_hint_capacity``
   * - R41
     - LOST written back as a subtract: at saturation, losses between the read and the write vanish. Saturating before subtracting drops increments of the same cycle, and a write of 5 in the first cycle after reset wraps LOST to near its maximum.
     - medium
     - The subtract was dropped (see R42).
     - The exact LOST check under traffic of R42.
   * - R42
     - A driver of the released block writes 0 to clear LOST. With the subtract, LOST stays at 7 and climbs to saturation.
     - medium
     - LOST keeps "any write clears it". The model counts LOST exactly outside the two cycles that the specification leaves free around a clear, and accepts either side for errors inside them, so a read and clear under traffic can give neither a false mismatch nor an unchecked gap.
     - ``scope_random`` and ``random_dual``, which read and clear LOST under traffic; ``errlog_lost_clear_timing`` (one lost error at each offset from 7 cycles before to 7 cycles after a clear)
   * - R43
     - A guest streams to an address that the memory side answers with DECERR, and every line logs a memory write error, unfiltered.
     - medium
     - None built. The block sees translated host physical addresses, so a guest cannot aim its lines at addresses that the memory side rejects. Memory write errors stay global.
     - None.
   * - R44
     - A guest's NO_TPH lines take the scope's arm bit after every clear, so a reserved action in the guest's tag range, which is a host error, is never logged.
     - low
     - None built. The host sees one entry per clear with its cause and the full count, and reads the tag entries of the guest's range.
     - None.
   * - R45
     - A commit renumbers scopes. Old-epoch errors in flight are counted and logged under the old number, which read-back now shows as another tenant.
     - low
     - None built. Every log entry carries the requester ID, which attributes it, and the window is the few cycles of lines in flight.
     - None.
   * - R46
     - A tag-table write set up in the first cycle after reset waits for the init sweep and is issued in the access cycle that ends it. Registered, it reaches the one-port macro a cycle later, in the setup cycle of a back-to-back read of the same entry, so the macro sees two accesses and the read returns an old or mixed word, possibly with PSLVERR and a held UNCORRECTABLE flag.
     - medium
     - A tag-table write completes no earlier than the cycle of its RAM write, and a read one cycle after its RAM read, so the next setup phase never meets a pending access. The RAM wrapper's checker asserts one access per macro per cycle.
     - ``tag_write_after_reset``; ``tb_regs``
   * - R47
     - Registering only the write leaves tag reads driving the macro address from PADDR in their setup cycle, which is the path the change was meant to remove.
     - low
     - Tag reads are registered too and take one wait state, as the APB timing of the specification says.
     - ``make synth``; ``tb_regs`` and ``tag_write_after_reset`` with the wait state
   * - R48
     - The specification still says that a burst crossing its 4 KB page gets no special treatment, so a model written from it sends lines 0 and 1 of a burst that starts at line 62 of page P to page P+1, while the RTL wraps them to page P.
     - medium
     - The write path states the wrap (bits [47:12] of every beat from AWADDR), the table of requests that meet says it, and an AR is passed on unchanged with its line range cut at the page end. The model follows. Legal traffic in the random streams does not cross.
     - ``page_cross_write_read``; ``tb_ingress``
   * - R49
     - The synchronized reset leaves one flop and reaches the reset pin of every flop in every unit. The full synthesis cuts every path to an asynchronous pin and each unit's layout gives its reset input an assumed budget, so the release across the block is timed by no step. Where it arrives late at some units, a tracker entry, FIFO pointer or credit count leaves reset a cycle after its neighbours, and a reset under traffic can then lose or duplicate a write or hang.
     - high
     - Each unit has a reset flop of its own, cleared with the block reset and released from the synchronizer's output, so every unit leaves reset on the third rising edge after ``rst_n`` rises. The synthesis times the release from the synchronizer to the 28 stage flops, each unit's layout times the tree from its own stage flop at both corners, A negative or missing recovery slack fails ``make synth``, and a negative or missing recovery or removal slack fails ``make pnr-layout``.
     - ``make synth`` (reset release line); ``make pnr-layout`` (recovery and removal columns); the reset tests
