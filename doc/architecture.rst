Bingley-SSU microarchitecture
=============================

Bingley-SSU takes posted writes from two upstream AXI4 ports and classifies every 64-byte line once, in a fixed-latency pipeline that does not stall after the line is accepted, and then sends it to one LLC slice as a stash or to the memory controller. A 128-entry write tracker holds each line from acceptance until it lands. It keeps the order per AXI ID and per line across the 17 downstream channels and releases the burst's B response. The steering tables are double-banked, so a commit flips the active bank at one cycle boundary while the old bank drains.

::

      port 0 AXI4 slave      port 1 AXI4 slave                          APB4
   (AWUSER = TPH, RID, PASID)        |                                    |
        |                            |                                    |
   +----v------+              +------v----+                         +-----v------+
   | ingress 0 |              | ingress 1 |                         | registers  |
   | bursts,   |              | bursts,   |                         | event log  |
   | B records |              | B records |                         +-----+------+
   | read gate |              | read gate |                               |
   +----+------+              +-----+-----+                         +-----v------+
        |  holding registers,       |                               | reconfig   |
   +----v---------------------------v---+   +------------+          | banks,     |
   | ingress arbiter, C0 select, C1 line |-->| classify   |         | epochs,    |
   +----+--------------------------------+   | TCAM, wins |         | lock       |
        |                                    | tag table  |         +-----^------+
        |                                    | credits,   |               |
        |                                    | regulators |               |
        |                                    +-----+------+               |
   +----v------------------------------------------v-----------+         |
   | write tracker, hazard CAM, channel lists, egress pick,    |<--------+
   | retirement                                                 |
   +----+---------------+---------------------------------------+
        | data buffer   |
   +----v-----+    +----v------+
   | slice    |    | memory    |  reads of both ports, round robin,
   | ports x16|    | master    |  R back by the port bit of RID
   +----------+    +-----------+

Units
-----

=============================== ==================================================================
unit                            modules
=============================== ==================================================================
Ingress                         ``bss_ingress`` (one per port), ``bss_ingress_arb``, ``bss_burst_record``, ``bss_read_gate`` (one per port)
Classify path                   ``bss_classify``, ``bss_classify_decide``, ``bss_rule_tcam``, ``bss_scope_match``, ``bss_window_match``, ``bss_tag_index``, ``bss_tag_table``, ``bss_slice_select``, ``bss_credit_tracker``, ``bss_bw_regulator``, ``bss_bw_bucket_next``, ``bss_scope_errors``
Write tracker and hazard CAM    ``bss_write_tracker``, ``bss_tracker_links``, ``bss_tracker_redirect``, ``bss_tracker_retire``, ``bss_hazard_cam``, ``bss_egress_sched``
Slice port engine               ``bss_slice_port`` (16 instances)
Memory fallback master          ``bss_mem_master``, ``bss_read_table``
Reconfiguration manager         ``bss_reconfig``
Registers and events            ``bss_regs``, ``bss_regs_bank``, ``bss_regs_counters``, ``bss_regs_event_counts``, ``bss_regs_count_bank``, ``bss_event_log``
Shared                          ``bss_pkg``, ``bss_data_buffer``, ``bss_ram_1rw``, ``bss_ram_1r1w``, ``bss_reset_sync``, ``bss_reset_stage``, ``bss_fifo``, ``bss_skid``, ``bss_rr_arbiter``, ``bss_find_first``, ``bss_top``
=============================== ==================================================================

Reset
-----

The block reset passes the two-flop synchronizer in ``bss_top``, whose output reaches only the ``bss_reset_stage`` flop of each unit instance. Every flop of a unit, and every checker bound into it, takes the output of that unit's stage. The stages are cleared with the synchronizer and released one clock after it, so every unit leaves reset on the same edge, the third after ``rst_n`` rises.

This keeps each step of the release timed. The net from the synchronizer to the 28 stage flops runs between units, and the full synthesis times it as a recovery path. Each unit's layout builds the tree from its own stage flop and times recovery and removal at every flop at both corners. ``bss_data_buffer`` has no flop with a reset, so it has no stage.

Write path
----------

Each port's ingress keeps a four-entry AW queue with a bypass, so the first W beat of a burst is taken in its AW's cycle. Every W beat becomes a line write with its own beat address. The ingress arbiter takes the beats of both ports into the one pipeline. Each port has a one-line holding register, and a port's WREADY is high only while its holding register is empty, so no ready depends on the other port and a port alone still moves one line per cycle. In C0 the arbiter picks one line: a held line before a new beat, the older of two held lines, and a round robin between two new beats. The rank is worked out from registers before the handshakes arrive, so the late W handshake only chooses between prepared selects. A line that loses, or finds no free tracker entry, waits in its holding register with the epoch of its handshake, and it counts toward the old bank's lock from there. The tracker offers a pre-selected free index every cycle, so C0 needs no search. The line register, the data buffer write and the tracker allocation all happen in C1.

The beat address keeps bits [47:12] of AWADDR, and only the 12-bit page offset steps from beat to beat, so a burst that would cross its page wraps to the start of the same page, as Write path in the interface specification gives. No carry leaves the page, so the ingress holds one offset register and no upper increment. The next offset is formed twice, once from the AW queue head and once from the AW port, and the queue's valid picks between the results. That valid selects the whole burst and reaches the adder late through its buffer tree, so we keep it behind the adder.

Each upstream port has its own ingress, and ``bss_ingress_arb`` puts at most one of their lines into C0 per cycle. It keeps a one-line holding register per port, a round-robin pointer for two lines accepted in one cycle and a flag naming the older of two held lines. The W handshakes arrive late, so we keep them off every wide enable:

- The held candidate (the older held line when both ports hold one) and its epoch are picked from flops only.
- The new candidate's port is the pointer's port when that port handshakes, else the other port, which is one 2:1 select behind the handshake.
- The C1 line register loads whenever an entry is offered and an empty holding register loads in every cycle. Only their valid flops take the handshake.
- The older-line flag, ``ing_cls_next_epoch`` and ``ing_rgt_take_held`` depend on no handshake.

A winning new beat is in the C1 register at the end of its handshake cycle, so the arbiter adds no cycle to the 8-cycle latency.

With read hints on, the two read gates also offer ARs for classification, and the arbiter still lets one AR or one line into C0 per cycle, as Read entry into C0 in the specification gives:

- A read pointer picks between two gates that offer in one cycle, and a turn flag records whether an AR or a write entered C0 last. They reset to port 0 and to a write first.
- The choice between an AR and the write candidate comes from flops: the gates' offer valids, the turn flag, the holding valids and the tracker's free valid. Only an AR against a new beat on the write's turn is left to the handshakes, and the AR then enters when neither port handshakes.
- A write that loses to an AR waits in its holding register with its own epoch, as it does behind the other port, and its port's WREADY drops through ``arb_ing_hold_empty``.
- An AR goes into the C1 line register with ``valid`` low and ``read`` high. It takes no tracker index and writes no data buffer entry, and its epoch is ``ing_cls_next_epoch``. The data buffer word has a register of its own that loads only when an entry is offered, so the AR fields add no select to the 576-bit word.
- The line register still drives C1 straight from flops, because the TCAM and scope compares behind it are the block's critical path.

Each kind waits at most one cycle for the other. A write candidate that keeps wanting C0 therefore enters within two cycles, and an AR within four, behind a write, the other gate's AR and a write again. A held line now enters no later than the second cycle in which an entry is free and no AR enters. With no AR offered the arbiter behaves exactly as before, cycle for cycle.

The classify pipeline runs from C1 to C4 and never stalls. Each stage holds a write line, an AR that is being classified for a read hint, or nothing:

- C1 compares the registered key against the 64 rules of the line's bank and its 16 windows, and the line's RID and PASID against the bank's 32 scopes. Each group of eight rules keeps its lowest hit among the rules that apply to the line, and that rule's tag index. The hazard CAM compares the line's port and AXI ID, and its line address, against every unretired entry.
- C2 picks the lowest group with a hit, finds the line's steering mode and sideband cause, picks the tag index for the mode and registers the tag-table address. The tracker sets the entry's chain links.
- C3 checks and corrects the tag word, chooses the slice and forms the effective way mask.
- C4 reads the (slice, partition) used count, compares it with the bank's limit, checks the partition's token bucket, falls back to the donor or to memory and consumes a credit and a token. For an AR it forms the hint instead. ``bss_classify_decide`` holds this step, its events, the scope filter and ``ECC_STATUS``, and registers all of them for C5.

The credit check reads one of 512 used counts for the primary and one for the donor, and the stash choice that follows writes one of them back, all in C4. To keep that select off a decoder behind a single flop, classify also registers the line's slice, entry partition and donor one-hot at the end of C3. Each pair select is then an AND of two of those flops, the two used counts are AND-OR selects over the pairs, and the counter update reuses the same pair selects, gated by the stash choice.

The decision is written to the tracker in C5 and the line joins its channel list. The egress pick looks only at registered list heads, so it can take the line from C6 on, in the cycle that also reads the data buffer. The line address, AWPROT, AWCACHE, partition and way mask that go with the pick are read from two payload RAMs in the same cycle, with the same index. The pick and the data reach the port in C7 and the slice request is valid in C8, which uses the whole 8-cycle latency budget.

A memory pick enters the memory master's four-entry write queue in C7. AW and W are driven from the queue head, and each channel has a sent flag, so the two handshakes can come in either order and the head leaves the queue once both have been seen. A handshake therefore moves only the read pointer and the sent flags and never reloads a wide register.

Ordering
--------

Every tracker entry keeps two predecessor bits, one for the youngest older line of the same port and AXI ID and one for the youngest older line of the same address, from either port. Each entry stores its port beside its AXI ID for the compare, and beside its burst record for the retire report. They are found by the hazard CAM in C1 and linked in C2. Events that land, free, NACK or redirect a predecessor during those two cycles are forwarded into the link, so an entry never waits on a freed or younger index.

Each of the 17 channels has an issue list, linked through one next pointer per entry. A parked entry joins its channel's list when every predecessor has landed or already sits on the same channel, and an event that clears the last one unparks it. A new decision joins its list in C5 without waiting for the predecessor check, which would not fit in that cycle. If the check fails, the entry is marked as held and goes back to parking when it reaches the head. The egress scheduler picks one list head per cycle by round robin over the channels whose port has room and whose outstanding count is under its limit (32 per slice, 64 for memory). Old-epoch heads go first while a commit drains. A head whose predecessor left the channel since it joined, through a NACK or a redirect, returns to parking.

Several steps are arranged so that the late inputs of the cycle meet little logic:

- Classify has a fixed latency, so the tracker carries each line's index from the CAM link to C5 itself and reads the predecessor indexes of the C5 line in C4. Only the channel is taken from the decision. The checker asserts that the decision's own index matches. Whether a predecessor is placed is read from its entry state in C5, so a head that goes back to parking at the end of a cycle is seen as not placed by every decision from the next cycle on, and a decision in the parking cycle itself is marked by the late leave of that head.
- The parked entry to unpark and the stash to redirect are chosen a cycle ahead and applied only if the entry still qualifies. The search skips the entry chosen in the cycle before, so both keep one unpark and one redirect per cycle while candidates wait.
- Both choices run in two levels, over groups of 16 entries and then inside one group. The group is chosen a cycle before it is searched, so the entry state meets only a 16-entry search. The unpark search also reads a registered copy of the candidates. A parked entry that turns ready, and a stash that becomes a redirect candidate, are therefore applied two cycles after that, not one.
- The unpark is a round robin at both levels. A group with a candidate is chosen within 8 group choices, and a candidate within 16 searches of its group, so a ready entry is chosen within 128 choices of other entries. The redirect takes the lowest candidate of the lowest group. The group being searched stays open for the next choice only while it holds a second candidate, so a group is not searched again after its last candidate was taken.
- When the unpark search finds nothing, the unpark takes the parked ID successor of the entry that joins in this cycle, if that successor is bound for the same channel and waits for nothing else. A chain of parked lines of one AXI ID then joins one per cycle instead of one every three cycles, which the old bank release needs after a long chain has been redirected to memory. The successor is checked again when it is applied, as every unpark is, and it never takes a turn from a search candidate.
- The links see a head that goes back to parking a cycle late, which keeps the head decode off the hold bits. Its successors still look placed in that cycle, so the scheduler does not pick that list then and no parked entry joins it. A stopped unpark is kept and tried again in the next cycle, with both round-robin pointers held, so it keeps its turn.
- The unpark choice keeps its channel twice, as an index for the links and decoded to one bit per list. The stop reads the parked bit of the decoded list, and the scheduler forms the append of each list from its own decoded bit and parked bit and from the choice's live check without the stop, so neither a channel decode nor the stop lies between the 128-entry check and the held bits. The channel of a search winner is selected through the registered group index and decoded for every entry of that group before the search inside it ends.
- The pick starts from flops only. Each list registers whether its head is held, whether it can otherwise be picked (not blocked, not sent back to parking in the last cycle and under the outstanding limit), and the same for an old-epoch head. The bits are formed for the next head and count before the grant is known, and the grant only selects between the two outcomes. The hold bit has its own flop, because it comes late through two entry lookups. The slice ports and the memory master register their ready from their own next state, so it keeps its value and meaning.
- The round-robin arbiter's grant drives the list update, the counts and the port valids. The pick index that addresses the data buffer is found beside it, from its own copy of the round-robin pointer, by a tree of muxes over the head indexes for each of four request classes: old-epoch heads after the pointer, all old-epoch heads, heads after the pointer and all heads. The first class with a request gives the index, which is the arbiter's choice, so the grant's fanout stays off the buffer address. The checker asserts that both name the same head.
- Each list keeps the entry behind its head in a register, so a pop needs no pointer lookup after the grant.
- The unpark arrives late from the live check of the parked entry, so every next pointer is formed with and without the unpark, and the unpark only selects between them.
- A slice grant in the commit pulse cycle is dropped after the arbiter rather than masked before it, which costs at most one pick per commit.
- The in-flight count takes the epoch of a memory write from the head of the memory list, registered in every pick cycle, so neither the grant nor the pick index reaches the count.
- A line joins the in-flight count of the active bank in its acceptance cycle, before it takes an entry, so the count reaches 130 (128 entries and a held line per port). The accepts of both ports arrive late from the W handshakes, so the count is formed for zero, one and two accepts from registers and the accepts select one.

A stash lands at its ACK and a memory write at its B. Landed entries report to their burst record, two per cycle, and are then freed. The record sends the B once every line has landed, in AW order per ID.

A burst record is allocated at the burst's first beat and set up in the next cycle from registered copies of its AWID and AWLEN, so the AW pins and the W handshake reach only the free-record offer and a few setup flops. The setup links the record to the youngest pending record of its AWID that has not yet been picked for its B, and a predecessor picked in the setup cycle itself leaves the new record unblocked. The B pick is a round robin over the records that are done and not blocked by such a link, made a cycle ahead of a two-entry skid buffer on the B channel. Picking a record unblocks its successor on the same edge, so the successor can be picked in the next cycle, and one AWID gets one B per cycle while its lines keep landing.

Tag table and ECC
-----------------

Each bank of the tag table is held in eight ``fakeram7_128x64`` macros of 128 words, and the top three bits of the tag index pick the macro. A word is the 32-bit entry and its seven check bits, so 39 of the 64 columns are used and the spare write columns are tied low. A word never spans two macros, so a macro whose read data is stuck at 0 or at 1 reads each of its words as the all-zero or the all-one word, and both are uncorrectable. A lookup reads the macro of the line's bank in C2. APB reads and writes go to the shadow bank, which lookups never use while it is unlocked, so a macro sees at most one access per cycle. The sweep, the lookup and the APB access reach each macro's wrapper as three request inputs, ungated, and the wrapper's checker asserts that at most one is high in a cycle. The address mux gives the lookup priority, so two requests meeting on one macro would otherwise go unseen. The encoder inverts C0 and C1 on the way into the word. The reset sweep writes the reset entry's codeword 0x03_0000_0000 to one row of all sixteen macros per cycle.

``bss_regs`` registers an APB access to the tag table in its setup cycle. The register holds the index, the direction and, for a write, the codeword with the pending injection mask XORed in, which the encoder forms in front of the register. The access is issued from the register in the next cycle, or in the first cycle with ``init_done`` high, so no APB input reaches a macro pin in the cycle it is sampled. A write completes in its issue cycle and a read in the cycle after, when its data arrives, so after INIT_DONE a tag-table read has one wait state and a write none. A new transfer drops an access that is still pending.

Every macro has its own decoder on its read data, ahead of the read mux. The mux after the macros and its select fan-out take a large part of the C3 path, and decoding before the mux lets the syndrome run beside them instead of after them. Each decoder inverts C0 and C1 back as a constant inside its parity trees, so the stored inversion adds no gate to the C3 path. Because a macro serves one access per cycle, the same decoders serve lookups and APB reads. The lookup mux gives the corrected entry with its corrected and uncorrectable flags in C3, and an APB read gives the corrected entry and its uncorrectable flag in the cycle after its issue.

Classify takes the flags only for a line that uses an entry (a valid TPH tag, a rule hit or a window hit):

- A corrected word is decided with the corrected entry, as a clean one would be.
- An uncorrectable word clears the line's stash and reserved bits at the end of C3, so the line goes to memory with no credit, no fallback count and no reserved-action event. The slice and mask logic never see this late flag.
- The line's bank and tag index travel with it to C4, where its ECC event is formed and registered with the decision.

``ECC_STATUS`` is held in classify. Lookups update it at the end of C4, and APB reads at the end of their data cycle with the shadow bank of the access. The log check of a line reads the UNCORRECTABLE flag of the status register in its own C4, which already holds the update of the line before it. The flag alone decides, whatever bank and index it holds, so back-to-back lines need no bypass and only the first uncorrectable line after a clear is logged. When an APB read and a lookup find errors of one kind in the same cycle, the lookup's bank and index are kept. A new error in the cycle of a W1C clear leaves its flag set.

Bandwidth regulators
--------------------

``bss_bw_regulator`` sits in classify beside the credit tracker. It holds 32 signed token counts of 13 bits, a 16-bit period counter and the regulator's bank, and registers the regulator settings of both banks, which keeps the wide bank tables off the count logic. The lock and the APB timing keep a bank's settings still for at least a cycle before the regulator moves to it.

The bank for the next cycle is the epoch of the line in C3, else in C2, else ``next_bank`` of the previous cycle. The ingress arbiter drives ``next_bank`` from registers with the epoch of the oldest held line, or else the active bank. That is the epoch of the line in C1 in the next cycle, or of the oldest line still held then, or of a line accepted in this cycle, so the registered copy stands in for all of them and neither the C1 line nor the holding registers, which arrive late from ingress, reach the counts. The line in C4 is always the oldest in the classify stages, so its decision sees its own epoch's settings.

A write line takes one token and a hinted read takes one for every line it covers, up to 64 (``take_lines``). A take needs a count above zero, so a read can leave a count as low as -63, and refills repay it. The C4 check stays a 32-to-1 select of one registered empty flag per partition (EN and a count of zero or below), whatever the size of the take.

The take comes late, after the credit compare, so it never reaches an adder. Every bucket registers two results in each cycle, one from the count as it stands and one from the count less the take's lines, each through the switch limit and the refill, with its empty flag. The take sets a registered bit that picks one of the two in the next cycle, so the late take drives one flop per bucket. We first picked between the two results in the take's own cycle, and synthesis merged that select into a single subtract with the take ahead of it, about 140 ps over the cycle in a synthesis of the regulator alone. The refill limit compares the count with BURST minus RATE, which is formed for both banks from the settings flops, so the bank select is not ahead of that subtract either. The longest path left runs from the bank select through the take's subtract and the refill add into the result registers. A take of a bucket whose count is zero or below is dropped.

We synthesized classify alone (``make synth TOPS=bss_classify``, every input 625 ps after the clock) with ``take_lines`` driven from a C4 register. The regulator there has 14,446 cells (2,283 um2) and +96.1 ps at its worst endpoint. The same synthesis of the design before the read charge gave 10,981 cells and +137.9 ps. A synthesis of the regulator alone misses by 189 ps from ``stage_valid`` through the bank select into the taken flags, because it also takes ``stage_valid`` 625 ps after the clock, where classify drives it from a register.

Scopes
------

A scope gives one tenant of a device its own steering mode, its own rules and its own range of tag entries. The 32 scope entries are flop tables banked with the rest, so a line finds its scope in its epoch's bank and the pipeline keeps its eight cycles and one line per cycle.

- C1. ``bss_scope_match`` compares the line's RID and PASID with the 32 entries beside the TCAM compare and keeps the lowest valid match. Each rule's class and scope number come from the TCAM's flops, so their decode is ready early and only a masked compare of the match vector is on the late path. The TCAM ANDs the resulting applicability into its match vector ahead of the group encode, so a rule that does not apply is skipped like an invalid one and every class shares one priority order. The scope number and the entry's STEER, TAG_BASE and TAG_SIZE are registered for C2, all zero for an unscoped line.
- C1 also registers the NO_TPH check and whether ST is 1,024 or more. The ST_RANGE check itself is made in C2, because a scoped line must not get it and its scope is known only there.
- C2. ``bss_tag_index`` takes the scope's STEER for a scoped line and MODE.STEER of the bank otherwise, adds TAG_BASE to the low ten bits of ST and checks ST against the scope's size beside the add. The add feeds the tag-table macro pins, so it has no select in front of it. An unscoped line carries a TAG_BASE of zero and its index is ST unchanged. The size check reads bit 10 of TAG_SIZE for a size of 1,024 or more and compares the low ten bits otherwise. A line with a sideband cause of any kind reads no tag entry.
- C4. The scope number and the scoped bit travel with the line. The filtered errors are SCOPE_RANGE, and NO_TPH and a reserved action of a scoped line or AR. ``bss_scope_errors`` holds the 32 sticky SCOPE_ERROR bits. A filtered error raises its event only when its scope's bit is 0 in the register, which already holds the update of the line before it, so back-to-back lines need no bypass. Only an offered error sets the bit, at the end of C4. A W1C clear in the same cycle loses to that set, but an error that is held back sets nothing, so the clear always takes effect. Every filtered error, offered or not, raises the count event with its decision. An uncorrectable tag word is not filtered by scope and keeps its own once-per-clear rule.

A SCOPE_RANGE line goes to memory as any malformed sideband line does. It takes no credit and no token and counts in no partition counter. With every scope invalid and every rule at its reset class, each line is unscoped and is decided exactly as before.

Scope match
-----------

``bss_scope_match`` finds the scope of the line in C1, beside the TCAM compare, and tells the TCAM which rules apply to it. It compares the line's RID and PASID with the 32 entries of both banks under their masks, and the line's epoch then picks one bank's 32 match bits. The epoch therefore drives 32 selects instead of every compared bit of the entries. A SCOPE rule of scope n applies when entry n matches and no entry below it does. The TCAM exports the class and scope number of every rule of the line's bank from its flops, so each rule's mask of entry n and the entries below it is decoded long before the match, and the rule needs only one masked compare of the match vector. An UNSCOPED rule applies when no entry matches, an ALL rule always and a rule of class 3 never.

The applicability is the last signal to arrive in C1. The TCAM ANDs it into its hit vector, and each group of eight rules picks its first hit with a tree of two-way muxes that keeps the lower half whenever it has a hit, which leaves three mux levels behind the AND. The scope number is encoded from a one-hot of the lowest match. Each bank picks the STEER, TAG_BASE and TAG_SIZE of its lowest match with a mux tree of the same kind over its 32 entries, and the epoch picks a bank at the end. With no match the tree reaches the top entry, whose fields are gated by its match, so an unscoped line reads zero fields. The scope and its fields are registered for C2 in every cycle with a lookup and held otherwise.

We timed the scope path in three places. Before the two-bank compare, the masked compare per rule and the field trees, the synthesis of classify alone in ``make pnr-layout``, which takes every input 625 ps after the clock, missed by 47.9 ps from a PASID bit of the C1 line through the scope compare and the TCAM into the group registers. With them it has +84.0 ps, and the routed classify has +99.2 ps at WC, on the path from an RID bit of the C1 line to the registered TAG_BASE. ``make synth`` of the whole design then missed by 20.4 ps at four TCAM group registers, from RID bit 0 of the C1 line register, which the synthesis drove through two inverters of the smallest size with 42 and then 33 loads. The constraints of the full synthesis now hold every net to 24 loads, and with that limit the same RTL has +136.4 ps at its worst classify endpoint, a TCAM group register behind the scope compare, and the design as a whole +14.6 ps, in the ingress.

Read and write enables
----------------------

Every rule and window has a WRITE and a READ enable, and the C1 line's ``read`` bit picks which one applies. The TCAM keeps both enables of every rule in flops beside the valid bit and writes them as word 9 of its access. For each rule the line's epoch selects the two bank flops and the kind selects one of them, so the enable is ready long before the key compare ends. It is ANDed with the valid bit and the scope applicability ahead of the group encode, and the compare path is the same as before. The window match does the same with the two enables of ``window_t``. Both reset to WRITE 1 and READ 0, so lookups of writes see no change. In the classify synthesis of Bandwidth regulators the worst TCAM group register missed by 124.5 ps, and by 203.6 ps in the same synthesis of the design before the enables, so the enables leave the compare path as it was within the spread of synthesis.

Hint guard
----------

``bss_hint_guard`` compares every C1 write line with 48 line ranges, the eight gate entries of each port that wait for a decision or hold a hint and the 32 hint slots of the memory master. A range is a 4 KB page and a first and a last line. For every range the 36-bit page equality and the two 6-bit bounds of the line index are checked side by side, and the 48 results meet in one OR tree ahead of the registered ``hgd_cls_match_c2``. Every input comes from a register, so the path is the fan-out of the line address and about a dozen gate levels. A synthesis of the guard alone, which takes every input 625 ps after the clock, has 3,134 cells and +607.8 ps of slack.

Read hints in classify
----------------------

An AR that is hint-eligible takes one C0 slot and runs through the classify stages as the line of its start address, with ``read`` set and ``valid`` clear in the C1 register, so the tracker, the data buffer and the read gates' wait capture never see it. The scope match, the TCAM and the windows look it up as they do a line, and the TCAM and the windows apply the READ enable of each rule and window while ``lookup_read_c1`` is high, and the WRITE enable otherwise. The AR's gate slot and span travel with it, and C3 turns the span into the token charge (span plus one, 1 for a line), so the regulator's take has no adder behind the decision.

- An AR whose epoch's bank has READ_HINT clear is marked in C1 and is not live from C2 on. It reads no tag entry and its sideband cause is dropped, so it raises no event, no ECC count, no scope count and no token. It still gets its empty decision in C5.
- C3 forms the hint fields beside the write's slice. The slice is the one the write path would choose for the start line, and HOME is set only for STASH_HOME without a valid forced slice, which ``bss_slice_select`` reports.
- In C4 a candidate hint (a clean or corrected STASH_NEAR or STASH_HOME entry) is checked against the regulator first, then the effective mask, then the shrink of an old-epoch partition while the bank is locked. A hint takes span plus one tokens when its partition is enabled. The check reads the same registered allowed flag as a write, and the count may go down to -63, so the take stays off the check path.
- An AR never consumes a credit, has no donor and raises no fallback count. ``cls_trk_decision_c5`` stays low for it and ``cls_rgt_decision_c5`` carries its port, slot, epoch and hint back to the gate.
- Error events of an AR carry ``read`` with its port, RID and start line. ECC counting and the UNCORRECTABLE log rule treat its lookup as a line's.

The hint guard compares each write line with the hinted ranges in C1 and registers the result as ``hgd_cls_match_c2``. Classify carries the bit to C4, where it removes the stash as a shrink does, after the regulator check. A matched stash line therefore goes to memory, counts a fallback of its entry partition, takes no credit and no token, and a throttled one still counts as throttled.

``cls_rcf_read_inflight`` keeps an AR's bank locked while it is in C1 to C4. A flop per bank covers C2 to C4, and the C1 register's read bit and epoch add C1, so reconfiguration sees a decode of flops only.

NACK and restart
----------------

A slice that NACKs a request NACKs every later one until it sees a request with ``restart``. The port therefore stops sending after a NACK, waits until every request it had sent or had already been given has been answered and the tracker has applied the NACKs, and then marks the next request with ``restart``. Each NACKed entry becomes a memory write in its old order position, returns its credit and counts a fallback. Its successors see a predecessor that left their channel and wait for its B.

Reconfiguration
---------------

Both banks hold every steering input: rules and their scope classes, scopes, windows, tag table, partitions, modes and the cluster map. A line carries the bank of its acceptance cycle through every stage. The reconfiguration manager flips the active bank at the end of the COMMIT access cycle and locks the old bank until the tracker's count of old-epoch lines reaches zero.

A line counts from its W handshake until its path is final. A stash is final at its ACK event. A memory write, whether decided, NACKed or redirected, is final when it is delivered to the memory port, because it can no longer be NACKed or redirected and reads no table. Its entry still lives until the B, for ordering, the read gate and the burst's response. The final paths of each cycle are summed and registered, and the sum is taken off the count in the next cycle, because the ACK index lookup and the sum of 17 terms leave no room for the count update in the same cycle. The lock therefore clears at the end of the third cycle after the last old-epoch line became final (its slice response or its memory pick). When every old-epoch line became final in cycle t-2 or earlier, where t is the COMMIT access cycle, it clears at the end of cycle t+1. While the bank is locked:

- APB cannot reach the shadow bank, so a tag-table macro never sees an APB access and a lookup in one cycle.
- Old-epoch stashes for partitions that lost a way are redirected to memory.
- Old-epoch stashes parked behind a predecessor on another channel are redirected to memory, so a chain that changes channel costs about one memory round trip. The redirects are made one at a time, and a stash whose predecessor lands before its redirect is sent to its slice instead. A stash whose predecessors are all bound for its own slice waits for them to join the list, even while they are parked, and a redirect further up its chain reaches it a few cycles later.
- A NACK event on a slice port drains that port. Every old-epoch stash bound for it and not yet issued, including those decided for it later, is redirected to memory, so a port spends at most one go-back-N pause on old-epoch stashes. A NACK event in the commit pulse cycle answers a request made before the lock and drains nothing.

The tracker keeps an old-epoch flag and a blocked flag of every entry in registers. An entry is blocked while it is an old-epoch stash for a partition that lost a way or for a drained port. Each port has a registered drained flag, set by a NACK event while the bank is locked and cleared with the lock. A blocked stash is never picked for a slice. A listed one goes back to parking when it reaches its list head, as a held head does, and the redirect then takes it from parking. A list of blocked stashes therefore empties at one entry a cycle. Redirecting a listed head in place would cost about three cycles per entry, because the next head is seen only after the pop, and a drained port with a long list would then miss the release target.

The egress scheduler keeps registered held, pickable and old-epoch pickable bits of every list head, formed from the entry's next flags whenever the head or its flags change, so the pick reads no table in its own cycle. Its held bit also covers a blocked head, from the cycle after the head is blocked, which keeps the late blocked flag of the next cycle off the hold. The blocked flag alone keeps the head from being picked in between. The flags first show a commit in the cycle after the commit pulse, and no slice port gets a pick in the pulse cycle itself. A drain shows in the head bits two cycles after the NACK event, and the port is still paused then.

Registers
---------

``bss_regs`` decodes an APB transfer in its setup cycle and registers the target, the read source and one-hot selects, so the wide read muxes in the access phase start from flops and not from the late APB address. Each bank's flop tables sit in a ``bss_regs_bank`` of their own. The stash and fallback counters wrap and are read through a register sampled in the setup cycle.

The register actions of a transfer (writes, clears, pops and the commit) take effect in the last cycle of its access phase. They are qualified by the pending tag-table access rather than by the tag-table wait, which depends on ``init_done`` in the same cycle. Only a TAG_ENTRY transfer waits, and it has no register action.

The counters that any write clears (``THROTTLE_COUNT``, ``SCOPE_ERROR_COUNT``, ``READ_HINT_COUNT`` and ``HINT_DROPPED``) are kept in ``bss_regs_event_counts``. The three per-index groups are instances of one ``bss_regs_count_bank``, with the number of counters and the index width as parameters. Every event is registered once on its way in and counted at the end of the next cycle, and an event in the cycle of a clear counts after it, so the clear rule of the Counters section holds for all four. Each ``bss_sat_counter``, in these groups and in the two ECC counts, stops on a flag that is set at the event before the maximum, because the carry out of the increment, fanned out to every bit, was the slowest path of the register block.

``STATUS.HINT_DRAIN`` is the one control field taken in the access phase rather than the setup cycle, because a read must show it as it stood at the start of its access phase. The memory master registers it, so it reaches ``apb_prdata`` from a flop.

``ERRLOG_INFO`` shows SCOPED and SCOPE only for causes 2, 3 and 10, and READ only for causes 1, 2, 3, 9 and 10. The log keeps both marks with each entry, and the register gates them by cause, so a mark carried by any other event never reaches software.

Reads
-----

Each port has its own read gate with a queue of eight ARs, filled in turn from entry 0 after reset. In the cycle after an AR handshake the gate captures a wait vector from the pending tracker entries, the C1 line and both holding registers. A held line has no tracker index yet, so each queued AR keeps one wait bit per holding register, and in the cycle the held line enters C0 the bit moves to its take index (set directly for an AR captured in that cycle). A round-robin arbiter in the memory master passes the two gates' reads to the memory port, one per cycle, with the port as the top bit of the 9-bit ARID. R beats pass through unbuffered to the port that the RID names, so a port that holds RREADY low also stalls the other port's read data. Both ports face PCIe bridges, which sink completions without limit, so we accept that rather than spend about 1 KB per port on an R buffer.

An AR is hint-eligible when ``READ_HINT`` of the active bank is high in its handshake cycle. Its entry then also keeps a sent bit, a decision bit, the epoch and the hint. We offer the oldest eligible entry that has not entered C0 from a register, so the C0 select in the ingress arbiter sees no queue logic. The offer stays until C0 takes it. In the cycle of the take the next one is picked from the other entries, oldest first from the head, and a new AR goes straight into the register when no older entry waits. The decision is written into its entry at the end of C5. An eligible AR leaves in AR order once its hazards have cleared and its decision is back, and the ARs behind it wait for it. A non-eligible AR leaves exactly as it did before read hints, with no added cycle.

Each entry keeps its line range from the cycle after the handshake. In that cycle the range still sits in the capture registers and is taken from there, so the hint guard sees it at once and ARVALID still drives no enable of a range flop. The offer register holds the entry's slot, and the span that classify charges (last line less first line) is formed behind it from that entry's range flops, or from the capture registers while the offered entry is the one just captured. The capture registers are picked after the entry mux rather than in front of every entry, so neither ARADDR and ARSIZE nor the capture decode reach the 6-bit subtract.

The shrink clear is applied in two places:

- An entry's hint is cleared at the end of every cycle in which the shrink bit of its partition is set and its epoch differs from the active bank. A decision is checked on its way in, so one written in such a cycle is never stored.
- The head's hint is masked the same way on its way to the memory master. A hint decided in the commit cycle is only cleared from the store at the end of the first shrink cycle, and an AR leaving in that cycle must not carry it.

The watch bits for the hint guard are registered from each entry's next state. An entry is watched while it is valid and eligible and either waits for its decision or holds an uncleared hint, and the bit drops in the cycle after the AR leaves. The watch shows a shrink clear one cycle late. The interface specification allows this (Writes after a hinted read), because an AR that leaves without its hint may redirect writes until it is valid on the memory port.

The memory master keeps every read that has left its gate in ``bss_read_table`` until the read's last R beat. The table has 128 entries in flops. Each entry holds the read's 9-bit memory ID, a head flag for the oldest held read of that ID, a tail flag for the youngest, and a pointer to the next read of the ID. The reads of one ID thus form a list in the order they left their gates.

- A new read is linked behind the tail of its ID. The granted port comes from a flop, but the IDs arrive late from the gates, so every tail is compared with the next ID of each port and the grant picks one result after the compare. The matched tail is registered and takes the new entry as its next in the following cycle. Until then the end logic reads the registered new index in place of that tail's next pointer.
- A new read is the head of its ID when no other read of the ID stays held. The tail matches are reduced to one flag per group of 16 entries and registered, and the head flag is formed from these flags in the next cycle. It is ORed into the head flags ahead of the end compare in that cycle, so a last beat then already finds the new read.
- A last R beat is registered with its RID, and in the next cycle it ends the head entry whose ID equals the registered RID. That ID is compared with every head entry, and the one-hot match selects the entry and its next pointer.
- A new read whose ID has one held read, ended in the same cycle, becomes the head itself.

Both compares are flat across the 128 entries, so nothing searches the table. The last beat is registered because the RID arrives late in its cycle, and comparing it with the 128 head entries there and updating the head flags missed the clock in the full design. The successor of an ended head gets its head flag one cycle after the end, which keeps the next-pointer decode out of the compare cycle. In that cycle the pending promotion is ORed into the head flags before the compare, so a second last beat of the same ID in the cycle after the first still ends the right read.

The first free entry is found from the valid flops. It loads the granted port's read ID and is made a tail in every cycle, whether the read is taken or not. A free entry's ID and tail flag are never read, so only the valid flags and the clear of the old tail wait for the take. The gate ready, which also needs a free entry, is registered from a room flag for the next cycle. An entry is free then when a read ends, when a second entry is free now, or when the first free entry is not taken, so the take meets only the last gate. A pair tree counts the free entries up to two, apart from the find-first prefix, which synthesis had built as a chain. With 128 reads held, a last beat in cycle r frees its entry in r+1 and the next read can leave in r+2, which the specification allows.

Hinted reads also take one of 32 hint slots, which hold the read's line range, partition and shrink mark for the hint guard. The free slot is found from the busy flops, so a slot freed by a last beat in cycle r is first offered in r+1, and a slot is never freed and taken in one cycle. The first free slot loads the granted read's fields in every cycle, and only the busy flags wait for the grant. Only the granted port has its ready high, so the placement is qualified for each port by its ready and hint ahead of its AR valid, and the late valid meets only the last gates of the placement and of the drain flag.

Each slot also keeps its read's memory ID, its table entry and a head flag, and compares the RID itself, so a slot is freed in the cycle of its last beat although the table ends the read a cycle later. The table's ended entry would have to pass a 128-way select and a decode before reaching the marks, which missed the clock. A slot taken in the previous cycle reads its head flag from the table's new-head result, which comes from flops, and keeps it in its own flop from then on. This keeps the table's tail compare off the slot flops. In the cycle after a last beat the table names the successor of the read it ends, and the slot whose entry equals it counts as head from that cycle on. Two last beats of one ID in consecutive cycles thus free the slots of the two oldest reads in order. The hint, or zero when no slot was free, travels through the AR skid with the rest of the read and leaves on ``m_axi_aruser``.

In the cycle of the commit pulse, every slot that is busy at the end of the cycle and whose partition has its shrink bit set is marked, including a slot taken in that cycle. The taken slot's mark depends on the gate's late hint, so it is kept in one flop and read from there by that slot in the next cycle. A mark clears with its slot. HINT_DRAIN is 1 from the cycle after the pulse through the cycle of the last marked read's last R beat, and 0 from the cycle after it. The flag is registered, and it is set for the next cycle when two marked slots are held, when one is held and not released in this cycle, or when a read with a marked hint is placed. A last beat ends exactly one read, so at most one slot is released per cycle, and only the release of a lone marked slot matters. That release is formed again from the slot's fields, selected by the marks, so the successor index meets one compare and not the release of every slot ahead of an OR. A pair tree counts the marks up to two.

Synthesized alone at the slow corner (``make synth TOPS=bss_mem_master``), the memory master meets 2,083 ps with 318.8 ps of slack in 37,814 cells, of which the read table has 8,120. The worst path runs from the shrink bits, with the 625 ps input delay of the constraints, to the drain flag. In the full design (``make synth``) the memory master has 130.7 ps of slack, on the path from the read gate's head pointer through the hint of its head entry and the shrink select to the taken slot's mark flop.

RAMs
----

================= ================================== ==========================================================
array             size                               implementation
================= ================================== ==========================================================
data buffer       128 x 576 (data and strobe)        nine ``fakeregfile_128x64`` macros behind ``bss_ram_1r1w``
line payload      128 x 49 (line address, AWPROT,    one ``fakeregfile_128x64`` macro behind ``bss_ram_1r1w``
                  AWCACHE), written in C1
decision payload  128 x 21 (partition, way mask),    one ``fakeregfile_128x64`` macro behind ``bss_ram_1r1w``
                  written in C5
tag table         2 banks x 1,024 x 39 (entry and    eight ``fakeram7_128x64`` macros per bank behind ``bss_ram_1rw``
                  check bits)
TCAM              2 banks x 64 rules                 flops
read table        128 x 20 (ID, next, flags, link)   flops in ``bss_read_table``
================= ================================== ==========================================================

The tag-table macros come out of reset with unknown contents, so a sweep writes every word of both banks with the codeword of the all-zero entry (action MEMORY, with C0 and C1 set by the inversion) in 128 cycles before the AXI ports open. We use 128-word macros because the platform's only 39-bit RAM is 2,048 deep. One of those per bank would need a 1,024-cycle sweep, past the specification's limit of 300 cycles to INIT_DONE. The RAM wrappers carry our own simulation models of the macros. An array narrower than its macros leaves the spare columns unused, and an array shallower than the macro, as in the reduced sizes of the proofs, is held in flops that read like the macro.
