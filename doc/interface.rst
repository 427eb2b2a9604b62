Bingley-SSU interface specification
===================================

Bingley-SSU takes 64-byte posted writes from two PCIe root ports' AXI4 bridges, on two identical upstream ports, and sends every line exactly once to one of 16 LLC slices as a stash, or to the memory controller as an ordinary write. Each line is classified on its own through a rule TCAM, address windows and a steering-tag table, all double-banked, so software can change them while traffic runs. This document is what is seen at the ports and registers. It is the reference for the testbench and the reference model. The last section fixes the interfaces between the units inside the block.

Clock and reset
---------------

There is one clock (``clk``, 480 MHz target) and one active-low reset (``rst_n``). The reset is asserted asynchronously and released through a two-flop synchronizer and then a reset flop in each unit, so every unit leaves reset on the third rising edge after ``rst_n`` rises. Because there is only one clock domain, a reset always resets the whole block. The APB port runs on the same clock.

While ``rst_n`` is low, and until the logic leaves reset, every valid and ready output is low and ``apb_pready`` is low. An APB transfer that is under way while the logic is still in reset waits with ``apb_pready`` low until the logic leaves reset. It completes, with ``apb_pready`` high, in the second cycle out of reset (the first being the cycle that starts with that third edge). A tag-table access waits longer, until the sweep below is done. A reset drops every write in flight. No B response is returned for them and no slice or memory request is made for them afterwards. The LLC slices and the memory controller are reset with the block, so the testbench resets its models at the same time.

After reset the block sweeps both banks of the tag table to the reset entry (action MEMORY, a valid codeword with zero check bits), which takes 128 cycles. Until the sweep is done:

- ``s0_axi_awready``, ``s0_axi_wready``, ``s0_axi_arready`` and the same readies of port 1 are low.
- ``STATUS.INIT_DONE`` reads 0, and an APB access to the tag table waits with ``apb_pready`` low until the sweep is done (see Registers for its timing after that). Every other register answers with zero wait states.
- A write to ``COMMIT`` gets PSLVERR and has no effect.

``INIT_DONE`` rises no later than 300 cycles after ``rst_n`` rises. From the cycle in which it reads 1, the AXI ready outputs may be high, and the readies of both ports can first rise in that same cycle. An AW, W or AR offered in that first cycle is accepted normally, on either port or on both. Every other register, table and counter has its reset value as soon as the logic leaves reset.

Upstream AXI4 slave ports
-------------------------

There are two upstream ports, port 0 (``s0_axi_*``) and port 1 (``s1_axi_*``). Each is an AXI4 slave with 512-bit data, 48-bit addresses and 8-bit IDs, and the two are identical: everything in this section holds for each port on its own, and the places where the two meet are listed at its end. Below, ``s_axi_*`` stands for the signals of either port. The classify pipeline, the write tracker and the data buffer are shared, one line per cycle. ``s_axi_awuser`` carries the PCIe TPH fields, and ``s_axi_aruser`` carries the same fields of a read (see Read hints):

============ ======= ==========================================
bits         field   meaning
============ ======= ==========================================
[54:35]      PASID   process address space ID
[34:19]      RID     requester ID
[18:3]       ST      steering tag
[2:1]        PH      processing hint
[0]          TPH     TPH present
============ ======= ==========================================

The classification key has no port field, so rules, windows and tag entries tell the ports apart only by the requester ID. The SoC gives the two ports disjoint requester IDs, as one PCIe segment does. A rule on AWID alone matches lines of both ports.

Write path
~~~~~~~~~~

Each port has its own AW queue of four. When the queue is empty, the first W beat of a burst can be accepted in the same cycle as its AW. ``s_axi_awready`` is high whenever the queue has room and the sweep is done.

Every W beat becomes one line write, whatever its size. The beat address follows the AXI rules for INCR, FIXED and WRAP bursts, and the line address is bits [47:6] of the beat address. A narrow beat (AWSIZE below 6) is its own line write, with the beat's WSTRB as its strobe. WSTRB is passed on as given. AWSIZE above 6 is treated as 6. Burst type 3, and a WRAP burst whose length is not 2, 4, 8 or 16 beats, are treated as INCR. The burst ends after AWLEN+1 beats, and WLAST is not checked. AWLOCK is ignored and EXOKAY is never returned.

A burst must not cross a 4 KB boundary, as AXI requires. Bits [47:12] of every beat address are those of AWADDR, and only bits [11:0] step. The beats of an INCR burst that would cross its page therefore wrap to the start of the same page: a 4-beat burst of full lines that starts at line 62 of page P writes lines 62, 63, 0 and 1 of page P, in that order. The lines are accepted, ordered, classified and answered as any others.

``s_axi_wready`` is high exactly when all of these hold:

- the sweep is done,
- an AW is queued, or is offered and accepted in the same cycle,
- the port's holding register is empty (see Ingress arbitration),
- for the first beat of a burst, one of the port's burst records is free (each port has 128 records, because one port may hold every tracker entry, and a record is held from the burst's first beat until its B is accepted, so a record whose B is accepted in cycle t can be taken by a first beat in cycle t+1).

No ready of a port depends on the other port's inputs, and a port alone moves one line per cycle. The cycle of the W handshake is the line's acceptance cycle. Its epoch (the bank it is classified with) is the active bank in that cycle.

Ingress arbitration
~~~~~~~~~~~~~~~~~~~

The block holds 128 writes in flight in its write tracker. A line enters the shared pipeline in cycle C0, when it takes a free tracker entry, and at most one line enters per cycle. Each port has a one-line holding register for a line that has been accepted but has not entered C0.

In each cycle every port offers at most one candidate: its held line, or else the line it accepts in this cycle (a port with a held line accepts none, because its WREADY is low). The candidates are ranked: a held line before a new one, the earlier of two held lines first, and of two lines accepted in the same cycle the one from the port that the round-robin pointer names. The first candidate enters C0 when a tracker entry is free and no AR takes C0 (see Read entry into C0). Every other candidate, and the first one when no entry is free, waits in its port's holding register, where a line keeps its epoch. The round-robin pointer names port 0 after reset and moves to the other port at the end of every cycle in which both ports accept a line.

Acceptance order across ports is the order of acceptance cycles, and of two lines accepted in one cycle the one the pointer names first. Lines enter C0 in acceptance order. A line that is first and finds a free entry enters C0 in its acceptance cycle, which is the only case with one port in use and a tracker that is not full. Two saturated ports alternate: a line that loses enters C0 in the next cycle and its port accepts again in the cycle after that, so each port takes half the lines.

A held line is accepted: it counts toward the old bank's lock from its acceptance, and an AR of either port waits for it. A held line enters C0 in the first cycle after its acceptance in which it is first and a tracker entry is free, and its port's WREADY can rise in the next cycle. Tracker entries are freed after their lines land, at times that the ports do not show, so the testbench knows the C0 cycle of a line that was held for a full tracker only within bounds: it is no earlier than the cycle the line would take with a free entry, no later than the cycle before its port's holding register is empty again (which WREADY shows whenever the port's other conditions hold), and at least 8 cycles before the line's first slice or memory request is valid. A check that depends on the entry cycle of such a line (its credits, its regulator decision, its ECC status update and log check) must allow every entry cycle within those bounds.

Below, a line's entry cycle is the cycle it enters C0. Classification timing (credits, regulators, ECC status) is counted from the entry cycle. The entry cycle equals the acceptance cycle for every line that is not held.

B responses
~~~~~~~~~~~

Each burst gets one B response on its own port, once every line of the burst has landed (see Ordering). The B response of a burst is never sent before the B responses of earlier bursts of the same port with the same AWID, counted in AW order. Responses for different IDs, and responses of the two ports, may come in any order. A burst's B waits only for its own lines and for earlier bursts of its own port with its AWID, so a burst of one port never waits for a burst of the other. At most one B is sent per cycle on each port.

BRESP is the worst response of the burst's lines, where DECERR is worse than SLVERR and SLVERR is worse than OKAY. A stashed line counts as OKAY. A line written to memory takes the memory B response. A line with malformed sideband is written to memory and counts with that memory response, normally OKAY. A memory error on an early line is kept in the record even while later beats of the burst are still to arrive.

Read path
~~~~~~~~~

Reads pass through to the memory port. Each port has its own AR queue of eight (``s_axi_arready`` is high while the queue has room and the sweep is done). Reads of a port leave its queue in AR order, and a round-robin arbiter passes the two ports' reads to the memory port, one per cycle. A read also needs a free entry of the memory master's read table (128 entries, see Read hints), and a hint-eligible AR waits for its classification. An AR is held until every write line that it must wait for has landed, whichever port wrote it:

- The AR waits for every unlanded line, of either port, accepted in an earlier cycle than the AR whose 4 KB page equals the AR's page and whose line index lies between the AR's lowest and highest line (inclusive). The AR's lines are the lines its beats touch (for WRAP bursts, the wrap container), cut at the end of its page. Size, burst type and WRAP length are taken as in the write path. An AR that crosses its page is passed to memory unchanged, and the lines it reads beyond the end of its page are not compared, because no write reaches them through the crossing (a crossing write wraps to the start of its own page). A line waiting in a holding register is unlanded and is waited for.
- A line accepted in the same cycle as the AR, on either port, may or may not be waited for. Lines accepted after the AR are never waited for.

All AR fields are passed to ``m_axi_ar*`` unchanged, except that ``m_axi_arid`` has the port number as its top bit above the 8-bit ARID, ARUSER is not passed on, and ``m_axi_aruser`` carries the read's hint (0 for an AR that is not hint-eligible). R beats go back to the port that the top bit of ``m_axi_rid`` names, unchanged and without delay, with ARID in ``s_axi_rid``. The other port's ``s_axi_rvalid`` stays low, and while ``m_axi_rvalid`` is high, ``m_axi_rready`` follows ``s_axi_rready`` of the named port. While it is low, ``m_axi_rready`` is low.

R backpressure. R beats pass through without a buffer, so a port that holds RREADY low with read data pending stalls the memory port's R channel, and with it the other port's read data. The other port's reads go on being issued while the memory port takes them, and its ARREADY drops once its AR queue is full. Both ports face PCIe bridges, which sink completions without limit, so such stalls are short. The block has no per-port R buffer.

Where the ports meet
~~~~~~~~~~~~~~~~~~~~

=========================================================== ====================================================================
case                                                        outcome
=========================================================== ====================================================================
both ports accept a line in one cycle                       the pointer's port is earlier, the other line waits in its holding register
W to one line on both ports in one cycle                    ordered in that acceptance order, land in it
W to one line on both ports in consecutive cycles           the earlier cycle's line lands first
the same AWID on both ports                                 not ordered by the ID, each port keeps its own B order per ID
the same ARID on both ports                                 each R beat returns to its own port by the port bit of RID
AR on one port, W to its line on the other in one cycle     free: the AR may or may not wait for the W
AR one cycle after a W to its line on the other port        the AR waits for that line to land, held or not
AR to a line held in the other port's holding register      the AR waits for the held line to land
both ports' reads ready for the memory port in one cycle    round robin, one per cycle
one port holds RREADY low                                   the other port's R beats wait (see R backpressure)
errors of both ports                                        every log entry with a requester ID names its port
=========================================================== ====================================================================

Steering decision
-----------------

Every line is classified with the tables of its epoch's bank. Nothing in a line's decision comes from the other bank.

Classification key
~~~~~~~~~~~~~~~~~~

The rule key has 112 bits:

============ ======= ================
key bits     width   field
============ ======= ================
[111:70]     42      line address
[69:54]      16      RID
[53:34]      20      PASID
[33]         1       TPH
[32:31]      2       PH
[30:15]      16      ST
[14:7]       8       AWID
[6:4]        3       AWPROT
[3:0]        4       AWCACHE
============ ======= ================

Scopes
~~~~~~

A scope gives one tenant of a device (a virtual function, named by its requester ID, or a process, named by its PASID) its own steering mode, its own rules and its own range of tag entries. Each bank holds 32 scope entries. Scope entry s has VALID, an RID value and mask, a PASID value and mask, a steering mode STEER, TAG_BASE and TAG_SIZE (see Scope registers). A mask bit of 1 means the bit is compared.

A line's scope is the lowest-numbered entry of its epoch's bank that is valid and for which ``(RID XOR RID value) AND RID mask`` and ``(PASID XOR PASID value) AND PASID mask`` are both zero. A line that matches no valid entry is unscoped. Both banks reset with every entry invalid, so every line is unscoped and decided as the sections below describe for unscoped lines until software writes a scope. The scope is found from the line's own RID and PASID fields of AWUSER, whatever its TPH fields are.

A scoped line is steered by STEER of its scope entry, and an unscoped line by ``MODE.STEER`` of its bank. This is the line's steering mode below. The fallback mode, the donor, the partitions, the cluster map, the windows and the regulators are shared by all scopes and unscoped lines of a bank.

Every rule has a scope class and a scope number in ``RULE_CTRL``. A rule applies to a line as follows:

============ ===================================================
class        applies to
============ ===================================================
UNSCOPED (0) unscoped lines only (the reset value)
ALL (1)      every line
SCOPE (2)    lines whose scope is the rule's scope number only
3            no line
============ ===================================================

A rule that does not apply to a line is skipped as if it were invalid, so rules of every class share one priority order. A host rule at its reset class never reaches a scoped line. Windows have no class and apply to every line whose steering mode is WINDOW.

Tag index
~~~~~~~~~

The line's steering mode selects how the tag index is found:

- TPH (0), unscoped line: when TPH is 1 the tag index is ST. ST at or above 1024 is malformed sideband (kind ST_RANGE). When TPH is 0, with PH and ST both zero, the line goes to memory.
- TPH (0), scoped line: when TPH is 1 and ST is below the scope's size, the tag index is ``(TAG_BASE + ST) mod 1024``. ST at or above the size is malformed sideband (kind SCOPE_RANGE). The size is TAG_SIZE, and a TAG_SIZE above 1024 acts as 1024 (the register reads back as written), so with TAG_SIZE 0 every line of the scope with TPH = 1 is malformed. When TPH is 0, with PH and ST both zero, the line goes to memory.
- RULE (1): the lowest-numbered valid rule of 64 that applies to the line and whose masked value equals the masked key gives the rule's tag index. A mask bit of 1 means the bit is compared. No match sends the line to memory.
- WINDOW (2): the lowest-numbered valid window of 16 with base <= line address <= limit gives the window's tag index. Base and limit are line addresses. No match sends the line to memory.
- OFF (3): every line goes to memory.

The ST checks of the TPH mode apply only to lines whose steering mode is TPH. In every mode, TPH = 0 with PH or ST nonzero is malformed sideband (kind NO_TPH), for scoped and unscoped lines alike. A line with malformed sideband is logged (a scoped line only as Scope errors allows) and goes to memory, and its B is the memory response. Lines that go to memory for these reasons touch no credit and count in no counter but ``SCOPE_ERROR_COUNT``.

Scope errors
~~~~~~~~~~~~

A guest can send bad sideband at line rate, so the errors that a scoped line's own sideband or tag entry raises are filtered before the error log. These are SIDEBAND_SCOPE_RANGE, and SIDEBAND_NO_TPH and RESERVED_ACTION of a scoped line, raised by a write line or by a read's classification. TAG_ECC_UNCORRECTABLE keeps its own once-per-clear rule (see Lookups) and is not filtered by scope, and errors of unscoped lines are not filtered.

``SCOPE_ERROR`` holds one sticky bit per scope. A filtered error of scope s is offered to the error log only while bit s is 0, and only an offered error sets bit s. Software clears bit s by writing 1 to it. An offered error that finds the log full, or loses to an error of a lower source in its cycle, counts in LOST as any error does, and bit s is set all the same. ``SCOPE_ERROR_COUNT[s]`` counts every filtered error of scope s, offered or not, and stops at 0xFFFFFFFF. The log entry of an offered error names its scope in ``ERRLOG_INFO.SCOPE`` with ``ERRLOG_INFO.SCOPED`` = 1.

A line or AR with entry cycle h (see Ingress arbitration and Read hints) and a filtered error of scope s is offered to the log in cycle h+4 exactly when bit s stood at 0 at the end of cycle h+3, and then sets bit s at the end of cycle h+4. A ``SCOPE_ERROR`` write whose access phase is in cycle a clears its bits at the end of cycle a. An error that is not offered sets nothing, so the clear always takes effect, and the first filtered error of scope s with entry cycle a-3 or later is offered. Under a bad line of one scope in every cycle the log therefore takes one entry of that scope per clear. A read of ``SCOPE_ERROR`` shows a line's set no later than 12 cycles after the line's entry cycle and a clear from the next transfer on. A read within those 12 cycles may see the set or not. ``SCOPE_ERROR_COUNT`` follows the timing of ``THROTTLE_COUNT`` (see Counters), with the line's decision cycle as the event.

Where scopes meet
~~~~~~~~~~~~~~~~~

=============================================================== ====================================================================
case                                                            outcome
=============================================================== ====================================================================
lines of one RID accepted in cycles t and t+1, COMMIT in t,     the line of t takes its scope, mode and rules from the old bank, the
and the commit moves the RID to another scope                   line of t+1 from the new bank, and they stay ordered by AWID and line
COMMIT in cycle t deletes scope s (VALID 0 in the new bank)     a line of scope s accepted in t is still scoped and uses the old
                                                                bank, one accepted in t+1 is unscoped or matches a higher entry
COMMIT in cycle t changes a rule's class or scope number        lines accepted in t see the old class, lines from t+1 the new one
COMMIT in cycle t deletes a rule that a line accepted in t hits the line hits the rule with the old bank's tag entry
two valid entries match a line                                  the lower-numbered entry is its scope, the higher one plays no part,
                                                                including its SCOPE rules and its SCOPE_ERROR bit
a lower-numbered matching entry is invalid                      it is skipped, the next valid match is the scope
an UNSCOPED rule of lower number than the scope's rule matches  the UNSCOPED rule is skipped for the scoped line, and it applies to
                                                                unscoped lines
filtered errors of two scopes in consecutive cycles             each is offered while its own bit is 0, so both can be logged
filtered error decided in the cycle of a SCOPE_ERROR clear of   offered only if the bit was 0 at the end of the previous cycle, and
its bit                                                         then the bit is set, otherwise the clear takes effect
a NO_TPH line and a SCOPE_RANGE line of one scope               both filtered by the one bit, both counted
=============================================================== ====================================================================

Tag entry and action
~~~~~~~~~~~~~~~~~~~~

A tag entry has 32 bits:

======== ============= ==============================================
bits     field         meaning
======== ============= ==============================================
[31:30]  ACTION        0 MEMORY, 1 STASH_NEAR, 2 STASH_HOME, 3 reserved
[29]     FORCED_VALID  use FORCED_SLICE
[28:25]  FORCED_SLICE  slice number
[24:21]  CLUSTER       target cluster
[20:16]  PARTITION     partition
[15:0]   WAY_MASK      ways the stash may use
======== ============= ==============================================

- MEMORY: the line is written to memory.
- STASH_NEAR: the slice is ``CLUSTER_MAP[CLUSTER]`` of the line's bank.
- STASH_HOME: the slice is the home slice of the line address, the XOR of the eleven 4-bit groups of the line address zero-extended to 44 bits (bits [3:0] XOR [7:4] XOR ... XOR [43:40]).
- FORCED_VALID = 1 overrides the slice of both stash actions with FORCED_SLICE.
- The reserved action is treated as MEMORY and logged (RESERVED_ACTION).

Every tag-table word also holds seven check bits, which are checked when a line uses the entry (see Tag-table ECC).

Credits and fallback
~~~~~~~~~~~~~~~~~~~~

For a stash to slice s in partition p, the effective way mask is ``WAY_MASK AND PART_WAYS[p]`` of the line's bank. The block keeps a used count for each of the 16 x 32 (slice, partition) pairs, 12 bits wide. A stash may take a credit when the pair's used count is below ``PART_LIMIT[p]`` of the line's bank. Taking a credit adds one to the count.

When the pair has no credit, or the effective mask is zero, the line falls back in its decision cycle, without stalling ingress:

- fallback mode MEMORY: the line goes to memory.
- fallback mode DONOR: the line is stashed on the same slice in partition ``MODE.DONOR`` with the way mask ``PART_WAYS[DONOR]``, taking a credit of the (slice, donor) pair, when that pair has credit and that mask is nonzero. Otherwise it goes to memory.

A credit comes back to a pair on the slice's credit port, when a stash to the pair is NACKed, and when a stash to the pair is redirected to memory (see Reconfiguration). A credit port return to a pair whose count is zero is a slice protocol error (CREDIT_UNDERFLOW). It is logged and ignored.

Credit timing is exact for the credit port. Lines are decided in acceptance order, in cycle h+4 for entry cycle h (see Ingress arbitration). A line with entry cycle h sees every credit taken by lines accepted before it, and every credit returned on a credit port in cycle h+2 or earlier, and no credit returned on a credit port later than that. A credit returned by a NACK seen on the slice port in cycle t is seen by lines with entry cycle t or later, and may or may not be seen by lines with entry cycles t-4 to t-1. A credit returned by a redirect is seen within 8 cycles of the redirect, which the ports cannot show exactly, so a check that depends on it must allow for either outcome while redirects are possible.

Bandwidth regulators
~~~~~~~~~~~~~~~~~~~~

Every partition has a token bucket that limits the rate of its stashes, so one tenant's I/O cannot take all of the slices' stash bandwidth. A token is one line, whatever its strobe. The settings are banked with the other partition registers: an enable, RATE and BURST per partition (``REGULATOR[p]``), and one ``REFILL_PERIOD`` for all partitions. The 32 token counts and a free-running period counter (16 bits) are shared by both banks. A count runs from -63 to 4,095, because a hinted read may take more tokens than are left (see Read hints). A reset clears the counts and the period counter, and every regulator resets to off.

The regulator's bank
^^^^^^^^^^^^^^^^^^^^

The regulator takes its settings from one bank at a time, which follows the decisions rather than the commit. In cycle c it is the epoch of the oldest line that was accepted before cycle c-1 and not yet decided by the end of cycle c-1. When there is no such line, it is the bank that a line accepted in cycle c-2 takes. With every line entering C0 in its acceptance cycle, the first case covers the lines accepted in cycles c-4 to c-3, as a line accepted in c-2 takes the bank of the second case anyway. Below, R(c) is the regulator's bank in cycle c, and EN, RATE, BURST and PERIOD are the settings of a bank named with them.

A line is decided in cycle h+4 when its entry cycle is h, and it is then the oldest undecided line, so R(h+4) is always the line's own epoch, also for a line that waited in a holding register. The regulator switches banks exactly once between the last old-epoch decision and the first new-epoch one. It is on the active bank whenever the shadow bank is unlocked, because an old-epoch line holds the lock at least until its decision, so shadow writes never reach the regulator's settings.

Decision
^^^^^^^^

A line decided in cycle c sees the token counts as they stand at the start of cycle c. A stash line (one whose entry action is STASH_NEAR or STASH_HOME, with a clean or corrected word) with entry partition p is throttled when EN[p] is 1 in its epoch's bank and the token count of p is zero or below. This is checked whatever its credit, way mask and shrink, so a throttled line of a shrunk partition also counts as throttled. A throttled line:

- goes to memory in both fallback modes, and takes no credit and no token,
- counts in ``THROTTLE_COUNT[p]`` and in ``FALLBACK_COUNT[p]``.

A line that is not throttled is decided by credit and way mask as in Credits and fallback, with one more condition on the donor. In fallback mode DONOR, the donor partition d must also pass its own regulator (EN[d] is 0, or the token count of d is above zero), otherwise the line goes to memory. A line refused by the donor's regulator counts in ``FALLBACK_COUNT`` of its entry partition and in no ``THROTTLE_COUNT``.

A line whose decision is a stash in partition q (the entry partition or the donor) takes one token of q when EN[q] is 1 in its epoch's bank. A line held back by a shrink (see Reconfiguration) is decided to memory and takes no token. Tokens are never returned. A NACK or a redirect returns the stash's credit, but not its token, because the regulator charges decisions.

Counts and refills
^^^^^^^^^^^^^^^^^^

At the end of every cycle c the counts are updated in this order:

1. Take. The line decided in cycle c takes its token, if it takes one. A hinted read takes one token for every line it covers.
2. Switch. When R(c+1) differs from R(c), every partition with EN = 1 in R(c+1) and EN = 0 in R(c) is loaded to its BURST of R(c+1), and every other count is limited to its BURST of R(c+1) (a negative count stays as it is).
3. Refill. The period counter is compared with PERIOD of R(c+1). When the counter plus one is at least PERIOD, the counter restarts at 0 and every partition with EN = 1 in R(c+1) adds its RATE of R(c+1) to its count, limited to its BURST of R(c+1). Otherwise the counter counts up by one.

A count with EN = 0 changes only by the limit of a switch. PERIOD 0 acts as 1, which refills at the end of every cycle. The period counter is not restarted by a commit, so commits cannot starve refills, and a counter that is already past a new, shorter period refills at the end of the switch cycle. Because both banks reset with PERIOD 0, the counter stays at 0 until the regulator's bank first has a nonzero PERIOD.

A line with entry cycle h therefore sees every token taken by lines accepted before it, and every switch and refill at the end of cycle h+3 or earlier. One decision per cycle takes at most one token per cycle. A count never exceeds BURST of the regulator's bank.

The regulator raises no error and no interrupt. ``REGULATOR_EMPTY`` shows the partitions that are enabled in the regulator's bank and whose count is zero or below. ARs in the classify pipeline count as lines for the regulator's bank, because they are decided in C4 in epoch order with the lines.

Slice ports
-----------

There are 16 slice ports. Each has a request channel with valid and ready, a response input without ready, and a credit-return input.

========================== ===== ====== =============================================
signal                     width dir    meaning
========================== ===== ====== =============================================
``slice_req_valid[s]``     1     out    request valid
``slice_req_ready[s]``     1     in     slice takes the request
``slice_req_tag[s]``       7     out    tag, unique among the port's outstanding requests
``slice_req_line_addr[s]`` 42    out    line address
``slice_req_data[s]``      512   out    line data
``slice_req_strobe[s]``    64    out    byte strobe
``slice_req_partition[s]`` 5     out    partition charged
``slice_req_way_mask[s]``  16    out    effective way mask
``slice_req_restart[s]``   1     out    first request after a NACK pause
``slice_rsp_valid[s]``     1     in     response, one per request, in request order
``slice_rsp_tag[s]``       7     in     tag of the request answered
``slice_rsp_nack[s]``      1     in     1 = NACK, 0 = ACK
``slice_credit_valid[s]``  1     in     one credit returned
``slice_credit_partition`` 5     in     partition of the returned credit
========================== ===== ====== =============================================

A request keeps its payload stable while valid is high and ready is low. A slice answers every request exactly once, in request order, no earlier than the cycle after the request handshake. ACK means the line is in the LLC. NACK means it was not taken. An ACKed stash holds a credit of its (slice, partition) pair until the slice returns it on the credit port. A slice returns a credit only for a stash it ACKed. The block itself returns the credit of a NACKed or redirected stash.

Go-back-N. Once a slice NACKs a request, it must NACK every later request on the port until a request with ``restart`` = 1 arrives. The restart request is handled normally and may itself be ACKed or NACKed.

The block's side of the rule:

- After it sees a NACK, the port sends no new request until every request sent before the NACK has been answered. A request that is already valid when the NACK arrives, or that was already issued to the port, counts as sent. It stays valid, unchanged, with ``restart`` = 0, and its answer is waited for too. Because a port holds at most six issued requests that the slice has not accepted, at most six requests with ``restart`` = 0 follow a NACK before the restart request.
- The first request sent after that carries ``restart`` = 1. Every other request carries 0.
- Every NACKed request is turned into a memory write in its original order position (see Ordering). Its credit is returned, and it counts in ``FALLBACK_COUNT`` of its partition.

Slice protocol errors. Each of these is logged with the slice number and handled so the block stays live:

- SLICE_RSP_IDLE: a response with nothing outstanding. It is dropped.
- SLICE_RSP_TAG: a response whose tag is not the oldest outstanding tag. It is taken, with its ACK or NACK, as the response to the oldest outstanding request.
- SLICE_ACK_IN_WINDOW: an ACK to a request that comes after a NACKed request on the port and before the next restart request. It is taken as an ACK, and the window stays open until a restart request is answered.

A response that has the wrong tag and is also an ACK inside a window is logged once, as SLICE_RSP_TAG.

Memory port
-----------

The memory port (``m_axi_*``) is an AXI4 master with 512-bit data and 9-bit IDs (``m_axi_awid``, ``m_axi_bid``, ``m_axi_arid``, ``m_axi_rid``). Every write uses AWID 0, AWLEN 0, AWSIZE 6 and AWBURST INCR, with the line-aligned address, the line's strobe, and the AWCACHE and AWPROT of the line's burst. AW and W of a write are offered in the same cycle, and the block does not wait for one handshake before offering the other. At most 64 writes are outstanding. Because all writes use one ID, the memory controller completes them in issue order, and the block takes every B as the response to its oldest outstanding write. A line written to memory lands at its B. SLVERR or DECERR is logged (MEM_WRITE) with the line's RID and address and merged into the burst's BRESP on the line's own port. The line is not retried. ``m_axi_bready`` is always high after reset, and BID is not checked. Reads carry the port number above their 8-bit ARID, and R beats return by it (see Read path). ``m_axi_aruser`` (27 bits) carries a read's hint, and at most 128 reads are outstanding (see Read hints).

Ordering
--------

There are 17 ordered channels: the 16 slice ports and the memory write port. A line lands when its slice ACKs it or when its memory write gets its B. Two lines are ordered when they come from the same port with the same AWID, or have the same line address, whichever port they came from. Ordered lines land in acceptance order (across ports as Ingress arbitration defines it), and more than that:

- If the earlier line lands on the same channel as the later one, its final request (the one that landed) is sent before the later line's final request.
- Otherwise the later line's final request is sent only after the earlier line has landed.

A request is sent in the first cycle in which it is valid on its channel (AWVALID for a memory write). Lines that are not ordered may land in any order. This includes lines that move to the memory channel in the same cycle (NACKed, redirected or unparked lines), which are never ordered against each other. Every accepted line lands exactly once. A line never lands both on a slice and in memory, and a NACKed request is not a landing.

Where requests meet on one address or resource, the outcome is:

============================================= ====================================================================
case                                          outcome
============================================= ====================================================================
W and AR to one line in one cycle             free: the AR may or may not wait for the W, on either port
AR one cycle after a W to the same line       the AR waits for that line to land, on either port
COMMIT access phase in a W handshake cycle    the line takes the old epoch and holds the old bank locked, held or not
INCR write burst that crosses its 4 KB page   its beats wrap to the start of the same page (see Write path)
AR that crosses its 4 KB page, and a write    the AR goes to memory unchanged and waits only for the write's lines
crossing the same page                        in its own page from its start line to the page end
TAG_ENTRY write, then a read of that entry    the read returns the written entry, also when the write was set up
in the next transfer                          in the first cycle after reset and waited for the sweep
credit taken and returned on one pair         both apply in the same cycle, none is lost
several slices ACK one partition in one cycle every ACK is counted
APB access to the shadow bank while locked    PSLVERR, no effect, PRDATA 0
COMMIT while locked or before INIT_DONE       PSLVERR, no effect
several errors that meet in one cycle         the lowest source is logged, the others count as lost
an error within two cycles of ERRLOG_POP      free: the error may find the log full or not
an error within two cycles of a LOST clear    free: the error may count in LOST before or after the clear
commit done in the cycle of a COMMIT_DONE W1C COMMIT_DONE stays set
ECC register read or write near a tag error   free within 12 cycles after the line's entry cycle, see below
============================================= ====================================================================

Downstream coherence. The LLC slices and the memory controller form one coherent memory behind the block. A line that landed on a slice or in memory is what every later read through the memory port returns and what every later write to the line, on any path, overwrites. The block relies on this and does not move or clean copies itself. The testbench models the downstream as one memory image.

Reconfiguration
---------------

Every banked table and register has two banks. One is active and is used by new lines. Software writes the other, the shadow bank, and then writes 1 to ``COMMIT``.

If the COMMIT write's access phase (``apb_psel``, ``apb_penable`` and ``apb_pready`` high) is in cycle t, lines accepted in cycle t or earlier keep the old epoch and lines accepted in cycle t+1 or later take the new one. Ingress never stalls for a commit. From cycle t+1 ``STATUS.ACTIVE_BANK`` shows the new bank and ``STATUS.SHADOW_LOCKED`` is 1. After a commit the shadow bank holds the configuration that was active before it.

The old bank stays locked while any old-epoch line is in flight, from its acceptance until its path is final, and while an old-epoch AR is between its entry cycle and its decision (see Read hints). A stash is final when it lands, in the cycle of its ACK on the slice response port. A write to memory (a line decided to memory, a NACKed stash or a redirected one) is final when the block picks it for the memory port, because after that it can no longer be NACKed or redirected and reads no table. Its tracker entry still lives until its B, for ordering, the read gate and the burst's response. The pick is not seen at the ports. It comes at least two cycles before the write's AW is first valid on the memory port, and exactly two cycles before it when every earlier memory write has completed both its AW and W handshakes by the end of the cycle after the pick. The block holds at most four memory writes between their pick and the end of their AW and W handshakes. While the old bank is locked, every APB access to a shadow register or table, read or write, and every COMMIT write get PSLVERR and have no effect. The lock is sampled in the setup phase of the access. When the last old-epoch line becomes final in cycle L, the lock clears and ``IRQ_STATUS.COMMIT_DONE`` is set at the end of a cycle no earlier than L+1 and no later than L+4. When every old-epoch line became final in cycle t-2 or earlier, that cycle is t+1. STATUS and IRQ_STATUS show the change to a read set up in the next cycle, and ``irq`` rises a cycle after that. Once COMMIT_DONE is set, no old-epoch line is sent to a slice, but up to 64 old-epoch memory writes may still be outstanding on the memory port, and up to four of them may not yet have been offered there.

Shrink. At a commit the block finds every partition whose new way mask lacks a way that its old mask had. From cycle t+1 until the lock clears, no old-epoch stash for such a partition (the partition on the request, donor included) is issued to a slice port. Those that were decided but not yet issued are redirected to memory. Old-epoch lines decided after cycle t that would be stashed with such a partition on the request go to memory. The shrink is checked after the fallback choice, so a line whose own pair has credit goes to memory, and one that falls back may stash in a donor that kept its ways. A slice port holds at most six issued requests that the slice has not yet accepted (four queued at the port and two in the pipeline to it), and it sends them in issue order. A slice request for such a stash that first becomes valid after cycle t+2 is therefore always one of the first six requests that the port makes valid after cycle t. Stashes already issued complete with their old mask, so software must wait for COMMIT_DONE before it gives the freed ways to another partition.

Drain. While the old bank is locked, every old-epoch stash that is waiting for an ordered predecessor on another channel is redirected to memory. This covers stashes that were already waiting at the commit. The redirects are made one at a time, and a stash whose predecessor lands before its redirect is sent to its slice instead. A chain that changes channel then holds the old bank for about one memory round trip, because each of its memory writes is final at its pick.

NACK drain. While the old bank is locked, a NACK on a slice port also redirects to memory every old-epoch stash that is bound for that port and not yet issued to it, including those that are decided for the port later while the bank is still locked. Requests already issued to the port go on as the go-back-N rule says. A port therefore spends at most one go-back-N pause on old-epoch stashes.

Release bound. The old bank is released within 256 cycles of the last old-epoch acceptance while every slice port and the memory port are ready, slices answer within 29 cycles and memory within about 96 cycles, at any NACK rate. A slice that holds its ready low can hold the old bank for as long as it does so, so under ready backpressure the release time is measured and reported, not bounded.

A redirected stash returns its credit, counts in ``FALLBACK_COUNT`` of its partition, and is written to memory in its original order position.

Read hints
----------

A device read that carries TPH can ask for the data it reads to be kept in the LLC, in the slice near the core that will use it next and in its tenant's ways. With ``MODE.READ_HINT`` set, the block classifies each such AR once, through the tables that steer writes, and sends the result to the memory side as a hint on the read (``m_axi_aruser``). The memory side fills the read's lines into the LLC as it returns the data. The block never writes read data into a slice itself.

``MODE.READ_HINT`` is banked and resets to 0 in both banks. An AR is hint-eligible when ``READ_HINT`` is 1 in the active bank in its AR handshake cycle. Every other AR passes through as the Read path section describes, with no added latency, and carries ``m_axi_aruser`` = 0.

Memory side
~~~~~~~~~~~

``m_axi_aruser`` has 27 bits:

======== ============= ================================================================
bits     field         meaning
======== ============= ================================================================
[26]     HINT          1 = fill the read's lines into the LLC as below
[25]     HOME          1 = each line goes to its own home slice, 0 = every line to SLICE
[24:21]  SLICE         slice of every line when HOME is 0, the home slice of the first line when HOME is 1
[20:16]  PARTITION     partition of the fill
[15:0]   WAY_MASK      ways the fill may use, never zero with HINT = 1
======== ============= ================================================================

With HINT = 0 every other field is 0. The memory side must apply a hint coherently, as one memory with the slices, before it returns the read's last R beat, and must never fill outside WAY_MASK. A read without a hint is not allocated. A write to memory that arrives while a hinted read of its line is outstanding is ordered after the fill, as the memory side orders core writes. The home slice is the XOR-fold of the line address given in Tag entry and action. The lines of a read are those its beats touch.

Classification
~~~~~~~~~~~~~~

A hint-eligible AR is classified as one line: the line of its start address (ARADDR[47:6]), with ARID, ARPROT, ARCACHE and ARUSER in the key positions of AWID, AWPROT, AWCACHE and AWUSER. ``s_axi_aruser`` has the layout of ``s_axi_awuser``. Its scope and steering mode are found as for a write line. A rule applies to a read only when ``RULE_DIR.READ`` is 1, and to a write only when ``RULE_DIR.WRITE`` is 1, besides its scope class. A window applies likewise by ``WIN_DIR``. Both registers reset to WRITE = 1 and READ = 0, so an existing configuration never hints a read.

The AR's epoch, timing and lock are given in Read entry into C0 below. In its decision cycle (C4) the AR gets a hint or none, from its epoch's bank only:

1. ``READ_HINT`` of its epoch's bank is 0: no hint, no event, no token.
2. Malformed sideband (any of the three kinds): no hint. The error is logged and counted as for a write line, with ``ERRLOG_INFO.READ`` = 1.
3. A tag entry is used (as in Lookups) and its word is uncorrectable: no hint. It counts and is logged as for a write line, under the same once-per-clear rule, with READ = 1. A corrected word counts as for a write line and the corrected entry is used.
4. No entry used (a rule or window miss, TPH = 0, steering mode OFF), or action MEMORY: no hint.
5. Reserved action: no hint, logged with READ = 1 (RESERVED_ACTION).
6. STASH_NEAR or STASH_HOME: a candidate hint with the entry's partition p and effective way mask ``WAY_MASK AND PART_WAYS[p]``. SLICE and HOME follow the action: a valid forced slice gives HOME = 0 and SLICE = FORCED_SLICE, STASH_NEAR gives HOME = 0 and ``CLUSTER_MAP[CLUSTER]``, STASH_HOME gives HOME = 1 and the home slice of the first line. The candidate is then checked in this order:

   a. Throttled: ``EN[p]`` is 1 in the epoch's bank and the token count of p is zero or below. No hint, and the AR counts once in ``THROTTLE_COUNT[p]``.
   b. The effective way mask is zero: no hint.
   c. The old bank is locked, the AR has the old epoch and p lost a way at the commit (see Reconfiguration): no hint.
   d. Otherwise the hint is given, and when ``EN[p]`` is 1 the AR takes one token for every line it covers.

A read takes no credit, has no donor and counts in no ``FALLBACK_COUNT``. The lines an AR covers are its line range below, at most 64, so a token count that was above zero stays at -63 or above. A refill adds RATE to a negative count as to any other, limited to BURST, so reads repay their excess from later refills.

The line range of an AR is its 4 KB page with a first and a last line: for FIXED the start line alone, for WRAP (length 2, 4, 8 or 16) its wrap container, otherwise from the start line to the line of its last beat, cut at the end of the page. Size and burst type are taken as in the write path. This is the range the read gate already compares against earlier writes.

Read entry into C0
~~~~~~~~~~~~~~~~~~

An AR and the write lines share the classify pipeline, one entry per cycle. Each read gate offers its oldest hint-eligible AR that has not entered C0 yet, from the cycle after that AR's handshake on. A write candidate (the held line or the new W beat that Ingress arbitration ranks first) wants C0 when a tracker entry is free.

- When both gates offer an AR, the one that the read pointer names is offered to C0. The read pointer names port 0 after reset and, at the end of every cycle in which an AR enters C0, names the other port than that AR's.
- When an AR is offered and no write candidate wants C0, the AR enters. When a write candidate wants C0 and no AR is offered, the write enters.
- When both want C0, the kind that did not enter C0 most recently enters. After reset a write goes first. Each kind therefore waits at most one cycle for the other.
- A write candidate that does not enter waits in its port's holding register, as a line that loses to the other port does. An AR that does not enter is offered again in the next cycle.

The AR takes the epoch that a write line would take there: the epoch of the oldest held line when a holding register is full at the start of the cycle, else the active bank. Decisions therefore reach C4 in epoch order. An AR with entry cycle c is decided in cycle c+4, and its decision is written into its gate entry at the end of cycle c+5. From its entry cycle until its decision it counts toward its epoch's lock as a line does, so the old bank's lock holds while an old-epoch AR is between C0 and C4. A write accepted in the cycle an AR enters C0 and that loses to it enters C0 in a later cycle, with a higher entry cycle. The regulator's bank follows the ARs as it follows lines.

Leaving the gate
~~~~~~~~~~~~~~~~

An AR leaves its read gate in AR order once the earlier writes to its lines have landed (as in Read path), its decision is back when it is hint-eligible, and the memory master has a free read-table entry. So a hint-eligible AR gains the classify latency, about six cycles. Each port's AR queue holds 8. The two gates' ARs are passed round robin, one per cycle, as before.

Shrink. If a commit with its access phase in cycle t takes ways from partition p, then from cycle t+1 until the old bank's lock clears no AR leaves a gate with an old-epoch hint for p: the hint of every such AR still in a gate is cleared, including a decision written into the gate at the end of cycle t, and an old-epoch AR decided after cycle t for p gets no hint (rule 6c). Such an AR leaves with HINT = 0, counts in no ``READ_HINT_COUNT`` and in no ``HINT_DROPPED``.

Read table and hint slots
~~~~~~~~~~~~~~~~~~~~~~~~~

The memory master keeps a table of 128 outstanding reads, in order per memory ID, so that every last R beat ends the oldest outstanding read of its RID. A read holds its entry from the cycle it leaves its gate, while its AR may still wait for ARREADY, until its last R beat's handshake. At most 128 reads are therefore outstanding on the memory port, and with 128 held the next AR leaves its gate no earlier than the cycle after a last R beat.

A read that leaves its gate with a hint also takes one of 32 hint slots in that cycle. A slot holds the read's line range, its partition and a shrink mark until the read's last R beat, and is free for a read leaving in the next cycle. When no slot is free, the read goes out with ``m_axi_aruser`` = 0 and counts once in ``HINT_DROPPED``. A read that goes out with HINT = 1 counts once in ``READ_HINT_COUNT`` of its partition.

A read that leaves its gate in cycle g is offered on the memory port from cycle g+1 when the memory port's AR channel was empty or handshaking in cycle g. At most two reads wait between their gate and the AR handshake, one of them valid on the memory port, and the other waits for as many cycles as the first one does. The ports therefore show the gate cycle within these bounds: a read first valid on the memory port in cycle v left its gate in cycle v-1, unless the read before it on the memory port handshook in cycle v-1, and then it left its gate in a cycle from the first cycle in which that read was valid to v-1. A check that depends on the gate cycle (the shrink clear of Leaving the gate, the slots held, the counters) must allow every cycle within those bounds. A check of ``HINT_DROPPED`` counts the slots held at the read's gate cycle: those of hinted reads that left before it and whose last R beat is in that cycle or later.

Shrink mark and HINT_DRAIN. At a commit whose access phase is in cycle t, every slot that holds a read of a partition that lost a way at the end of cycle t+1 is marked. A hinted read that has left its gate fills with the mask it carries. ``STATUS.HINT_DRAIN`` reads 1 from cycle t+2 through the cycle of the last marked read's last R beat, and 0 from the cycle after it. The old bank's lock does not wait for these reads, so the release bound stands. Software that gives taken ways to another partition waits for ``COMMIT_DONE`` and then for ``HINT_DRAIN`` = 0:

1. write the shadow bank with the smaller mask and commit,
2. wait for ``IRQ_STATUS.COMMIT_DONE``,
3. poll ``STATUS`` until ``HINT_DRAIN`` is 0,
4. write the freed ways into the other partition's mask and commit.

Writes after a hinted read
~~~~~~~~~~~~~~~~~~~~~~~~~~

A write accepted after a hinted AR is free to pass it, so its stash could reach the LLC before the fill of the read's older data, and the fill would then hide it. Every write line is therefore compared in C1 with the line ranges of the hint-eligible ARs in both gates that are waiting for their decision or hold a hint, and with the line ranges of the 32 hint slots. A line whose address lies in one of these ranges (same 4 KB page, line index from first to last inclusive) is not stashed:

- it goes to memory in both fallback modes, takes no credit and no token, and counts in ``FALLBACK_COUNT`` of its entry partition when its entry action is a stash,
- a throttled line is still counted as throttled, because the regulator check comes first (as for a shrink).

The match is exact in these terms. Let an AR's handshake be in cycle a, its last R beat in cycle r, and let a write line have entry cycle h (see Ingress arbitration).

- A hinted read (HINT = 1 on the memory port) redirects every write line with a ≤ h ≤ r-1. A write with h ≥ r is stashed as usual.
- A hint-eligible AR that goes out with HINT = 0 (no hint decided, a cleared hint, or no slot) may redirect a write line with a ≤ h < v, where v is the first cycle its AR is valid on the memory port, and redirects none with h ≥ v.
- A write line accepted in cycle a itself, on either port, may or may not be redirected. A line held in a holding register is compared at its entry cycle, so a held line accepted before the AR but entering C0 at or after a is redirected like a later line.

Where reads and writes meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============================================================== ====================================================================
case                                                            outcome
=============================================================== ====================================================================
a hint-eligible AR and a W to one of its lines in one cycle     free: the AR may or may not wait for the write, and the write may or
                                                                may not go to memory
a hinted read, then a write to a line of its range, any ID or   the write goes to memory and counts as a fallback, the memory side
port, entry cycle before the read's last R beat                 orders it after the fill, so the fill never hides it
the same write with its entry cycle at or after the last beat   decided as usual, it may stash
an AR and a write line both want C0                             the kind that did not enter C0 most recently enters, the other waits
                                                                one cycle
both gates offer an AR                                          the read pointer's port goes first
an AR enters C0 while an old-epoch line is held, COMMIT earlier the AR takes the held line's old epoch and holds the old bank's lock
                                                                until its decision
an AR enters C0 in the COMMIT cycle t, no line held             old epoch, decided with the old bank
an AR enters C0 in cycle t+1, no line held                      new epoch
hinted AR of partition p still in its gate, the commit in t     hint cleared from cycle t+1, the AR goes out with HINT = 0
takes a way from p
hinted AR of p decided in cycle t-1 and written into its gate   hint cleared, as above
at the end of cycle t
hinted AR of p decided in the commit cycle t and written into   hint cleared, as above, and no slot is marked for it
its gate at the end of cycle t+1
old-epoch AR of p decided after cycle t while locked            no hint (rule 6c)
hinted read of p left its gate at or before t+1, the commit in  slot marked, it fills with its old mask, and HINT_DRAIN reads 1 from
t takes a way from p                                            cycle t+2 through the cycle of its last R beat, and 0 from the cycle
                                                                after it
32 hint slots held when a hinted AR leaves its gate             the read goes with HINT = 0 and counts in HINT_DROPPED
128 reads held                                                  the next AR waits in its gate until a last R beat
a hinted AR of a regulated partition with a token count of 1    hinted, the count goes to 1 minus the lines it covers (down to -63)
a hinted AR whose partition's count is 0 or below               no hint, THROTTLE_COUNT counts it once
=============================================================== ====================================================================

Tag-table ECC
-------------

Every tag-table word is a 39-bit codeword of a (39,32) SECDED code: bits [31:0] hold the tag entry and bits [38:32] its check bits C0 to C6, where C0 and C1 are stored inverted. A write through APB stores the entry with its check bits, C0 and C1 inverted, XORed with the injection mask when one is pending. The reset sweep stores the reset entry (all zero) in the same way, which is the word 0x03_0000_0000.

The inverted check bits keep the code's distance and make both the all-zero word and the all-one word uncorrectable (syndromes 0x03 and 0x75). Every word lies in one RAM macro, so a macro whose read data is stuck at 0 or at 1 turns each of its words into one of these two, and no such word reads as a clean MEMORY entry.

Check bit Ck is the XOR of the entry bits whose bit is set in its data mask:

===== ============
check data mask
===== ============
C0    0x00001FFF
C1    0x007FE00F
C2    0x1F81E0F0
C3    0x638E2311
C4    0xACB24D22
C5    0xD5549644
C6    0xFA691888
===== ============

Every column of the code has odd weight (three for an entry bit, one for a check bit), and no two columns are equal. The syndrome of a word is its stored check bits, with C0 and C1 inverted back, XOR the check bits recomputed from its stored entry, with Ck in syndrome bit k. A word is decoded as follows:

- syndrome zero: clean, the stored entry is used.
- syndrome equal to the column of exactly one bit (the seven-bit pattern of the masks' bit j for entry bit j, or the single bit k for check bit Ck): that bit is flipped and the word is corrected. A flipped check bit leaves the entry as stored.
- any other syndrome: uncorrectable.

A single flipped bit is therefore always corrected and two flipped bits are always uncorrectable. Three or more flipped bits give whatever the rule above gives.

Lookups
~~~~~~~

A line uses a tag entry when it has no malformed sideband and its decision reads one: TPH as its steering mode (see Scopes) with TPH = 1, a rule hit in RULE mode, or a window hit in WINDOW mode. The word of its epoch's bank at its tag index is decoded. Lines that use no entry raise no ECC event, whatever is stored in any word.

- Clean: the line is decided as before.
- Corrected: the line is decided with the corrected entry. ``ECC_CORRECTED`` counts it, and ``ECC_STATUS`` sets CORRECTED with the line's bank and tag index.
- Uncorrectable: the line goes to memory as a reserved action does, takes no credit and counts in no partition counter. ``ECC_UNCORRECTABLE`` counts it. The error is logged (TAG_ECC_UNCORRECTABLE, with the line's RID and address and the bank and tag index in ``ERRLOG_TAG``) only when ``ECC_STATUS`` holds UNCORRECTABLE = 0 in the status that the line's log check sees. That is the first uncorrectable error after reset or after software last cleared the flag, whatever bank and index it has. An APB read that finds an uncorrectable word sets the flag too, and so holds back the next lookup's entry. A logged entry that finds the log full counts in LOST as any error does. ``ECC_STATUS`` then sets UNCORRECTABLE with the line's bank and tag index. The log entry is raised in the decision cycle and takes the log priority of a reserved action, which the same line cannot raise.

Lines are checked in acceptance order. A line with entry cycle h (see Ingress arbitration) updates ``ECC_STATUS`` at the end of cycle h+4, and its log check in that cycle sees the status left by the end of cycle h+3. An APB read that finds an error updates ``ECC_STATUS`` at the end of the cycle in which it completes (its second access cycle, see Registers), and a clearing write at the end of its access cycle. When updates meet in one cycle, a set wins over a clear, and a lookup's bank and index win over an APB read's.

The check and correction add no cycle: the latency target and one line per cycle stand.

APB reads and error injection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read of ``TAG_ENTRY[i]`` decodes word i of the shadow bank. A clean word returns its entry. A corrected word returns the corrected entry and sets CORRECTED in ``ECC_STATUS`` with the shadow bank and i. An uncorrectable word gets PSLVERR with PRDATA 0 and sets UNCORRECTABLE in ``ECC_STATUS`` with the shadow bank and i. Errors found by APB reads are neither counted nor logged.

``ECC_INJECT_LO`` and ``ECC_INJECT_HI`` hold a 39-bit flip mask (codeword bits [31:0] and [38:32]). The next ``TAG_ENTRY`` write that takes effect stores its codeword XOR the mask, and both registers read 0 from the next transfer on. A write refused by the lock leaves the mask pending. The sweep after reset ignores the mask, which resets to 0.

Repair and a bad hot entry
~~~~~~~~~~~~~~~~~~~~~~~~~~

A corrected word is not written back, because the active bank belongs to lookups. Software repairs entry i of the active bank in three steps: it writes entry i in the shadow bank, commits, and after ``COMMIT_DONE`` writes entry i again in the new shadow bank, which is the bank that held the bad word. Without the third step the bad word becomes active again at the next commit.

A bad entry that every line hits is counted once per line, and the counter stops at 0xFFFFFFFF. ``ECC_STATUS`` keeps its flag with that bank and index. An uncorrectable hot entry puts one entry in the error log, and puts in another only after software clears UNCORRECTABLE, so the log keeps room for slice and memory errors. Note that a clear in cycle t is seen by no log check when an uncorrectable lookup also updates the status in cycle t, because the set wins, so under back-to-back uncorrectable lines the log re-arms only after the first cycle without such an update. The one-entry rule holds for a stuck macro, whose every word is uncorrectable, and for lines that alternate between several bad entries. ``ECC_STATUS`` keeps the bank and index of the most recent error and ``ECC_UNCORRECTABLE`` counts every one, so software finds the rest there.

Registers
---------

The APB4 port has a 16-bit byte address, 32-bit data and zero wait states, except for reads of the tag table and for tag-table accesses before INIT_DONE. A ``TAG_ENTRY`` access is registered in its setup phase (the index, and for a write the entry with its check bits and the pending injection mask), and the RAM is accessed from that register, never from the APB inputs in the same cycle. The RAM access comes in the first cycle after the setup phase in which the sweep is done. A write completes in the cycle of its RAM write, so after INIT_DONE it has no wait state. A read completes in the cycle after its RAM read, so after INIT_DONE it has one wait state. The next transfer's setup phase therefore never meets a pending RAM access. A tag-table access refused by the lock completes without a wait state, with PSLVERR. A transfer must hold PSEL high until PREADY, as APB requires. One whose PSEL falls before that is abandoned and changes no register or counter, except that a ``TAG_ENTRY`` access it set up may or may not reach the RAM, with the effects it would have had, and a rule write (``RULE_VALUE``, ``RULE_MASK``, ``RULE_CTRL`` or ``RULE_DIR``) may or may not take effect, because the rule TCAM takes its access in the setup cycle. PSTRB and PPROT are ignored and every write writes the whole register. An access to an address that is not in the map gets PSLVERR, a write there has no effect and a read returns 0. An address whose two low bits are not zero is not in the map. Reserved bits read 0. Writes to read-only registers are ignored without an error.

Control and status
~~~~~~~~~~~~~~~~~~

======== ================= ====== ============= =====================================================
address  name              access reset         fields
======== ================= ====== ============= =====================================================
0x0000   ID                RO     0x42535355    block identifier
0x0004   VERSION           RO     0x00010500    [31:16] major 1, [15:8] minor 5, [7:0] 0
0x0008   STATUS            RO     0             [0] INIT_DONE, [1] ACTIVE_BANK, [2] SHADOW_LOCKED, [3] HINT_DRAIN
0x000C   COMMIT            WO     0             [0] write 1 to commit the shadow bank, reads 0
0x0010   IRQ_STATUS        RW1C   0             [0] ERRLOG_NOT_EMPTY (RO level), [1] COMMIT_DONE (W1C), [2] ECC_CORRECTED (RO level), [3] ECC_UNCORRECTABLE (RO level)
0x0014   IRQ_ENABLE        RW     0             [3:0] enables for IRQ_STATUS bits
0x0018   OLD_INFLIGHT      RO     0             [7:0] old-epoch lines not yet final while locked, else 0. A read set up in cycle s counts the old-epoch lines accepted before s that had not become final before s-2.
0x001C   REGULATOR_EMPTY   RO     0             bit p: partition p enabled in the regulator's bank with a token count of zero or below
0x0020   ERRLOG_STATUS     RW     0             [4:0] LEVEL (0 to 16), [31:16] LOST; any write clears LOST
0x0024   ERRLOG_INFO       RO     0             head entry: [31] VALID, [27:24] CAUSE, [23] SCOPED, [22:18] SCOPE, [17] READ, [16] PORT, [15:0] SOURCE
0x0028   ERRLOG_ADDR_LO    RO     0             head entry line address [31:0]
0x002C   ERRLOG_ADDR_HI    RO     0             head entry line address [41:32] in [9:0]
0x0030   ERRLOG_POP        WO     0             any write removes the head entry, no effect when empty
0x0034   ERRLOG_TAG        RO     0             head entry of cause TAG_ECC_UNCORRECTABLE: [9:0] INDEX, [16] BANK, else 0
0x0038   SCOPE_ERROR       RW1C   0             bit s: scope s has offered a filtered error to the log since the bit was cleared (W1C)
0x0060   ECC_STATUS        RW1C   0             [0] CORRECTED (W1C), [1] UNCORRECTABLE (W1C), [13:4] CORR_INDEX, [15] CORR_BANK, [29:20] UNC_INDEX, [31] UNC_BANK
0x0064   ECC_CORRECTED     RW     0             corrected words found by lookups, stops at 0xFFFFFFFF, any write clears
0x0068   ECC_UNCORRECTABLE RW     0             uncorrectable words found by lookups, stops at 0xFFFFFFFF, any write clears
0x0070   ECC_INJECT_LO     RW     0             flip mask for codeword bits [31:0] of the next TAG_ENTRY write
0x0074   ECC_INJECT_HI     RW     0             [6:0] flip mask for codeword bits [38:32]
0x0078   HINT_DROPPED      RW     0             hinted reads sent without a hint for want of a slot, stops at 0xFFFFFFFF, any write clears
======== ================= ====== ============= =====================================================

A read of ``STATUS`` or ``IRQ_STATUS`` shows every field but HINT_DRAIN as it stood at the start of its setup cycle. A read of ``STATUS`` whose access phase is in cycle a shows HINT_DRAIN as it stood at the start of cycle a.

``irq`` is high while any IRQ_STATUS bit and its enable are both 1. It is a flop output, so it follows a change one cycle later.

``VERSION`` names the register map. Minor version 0 is the map of the first release, 1 added the tag-table ECC registers (0x0034 and 0x0060 to 0x0074), 2 added the bandwidth regulator registers (0x001C, 0x004C, 0x005C, 0x0300 to 0x03FC and 0x0500 to 0x057C) and the hardened check-bit storage, 3 added the second upstream port, with the PORT field of ``ERRLOG_INFO``, 4 added the scopes (0x0038, 0x0600 to 0x067C, 0x0C00 to 0x0FFC, the CLASS and SCOPE fields of ``RULE_CTRL`` and the SCOPE field of ``ERRLOG_INFO``), and 5 adds the read hints (``MODE.READ_HINT``, ``STATUS.HINT_DRAIN``, 0x0078, 0x0700 to 0x077C, ``WIN_DIR`` and ``RULE_DIR``, and the READ field of ``ERRLOG_INFO``) and the scope filter of NO_TPH and RESERVED_ACTION with its SCOPED field.

A read of ``REGULATOR_EMPTY`` whose access phase is in cycle a shows the regulator's bank and the token counts as they stood at the start of one of the cycles a-3 to a.

The two ECC interrupt causes are the CORRECTED and UNCORRECTABLE flags of ``ECC_STATUS``. A flag is cleared by writing 1 to it in ``ECC_STATUS``, and a new error in the cycle of the clearing write leaves it set. The bank and index fields hold the most recent error of their kind and are kept when the flag is cleared. ``HINT_DROPPED`` and ``READ_HINT_COUNT`` follow the timing of ``THROTTLE_COUNT``, with the cycle the read leaves its gate as the event.

``ECC_STATUS``, ``ECC_CORRECTED`` and ``ECC_UNCORRECTABLE`` show a lookup's error no later than 12 cycles after the line's entry cycle, and an APB read's error from the next transfer on. A read of them, or a write to a counter, within those 12 cycles may see the error or not, and a counter cleared then may count it before or after the clear. The log check itself follows the exact timing of the Lookups section.

Shadow and active registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Shadow registers are RW, read the shadow bank, and are locked while SHADOW_LOCKED is 1. Active registers are RO copies of the active bank and are never locked. Both banks reset to the values shown.

================== ====================== ====== =========== ===============================================
address            name                   access reset       fields
================== ====================== ====== =========== ===============================================
0x0040             MODE                   shadow 0           [1:0] STEER, [4] FALLBACK (0 MEMORY, 1 DONOR), [12:8] DONOR, [16] READ_HINT
0x0044             CLUSTER_MAP_LO         shadow 0x76543210  slice of cluster c at [4c+3:4c], clusters 0 to 7
0x0048             CLUSTER_MAP_HI         shadow 0xFEDCBA98  clusters 8 to 15
0x004C             REFILL_PERIOD          shadow 0           [15:0] regulator refill period in cycles, 0 acts as 1
0x0050             ACTIVE_MODE            RO                 as MODE
0x0054             ACTIVE_CLUSTER_MAP_LO  RO                 as CLUSTER_MAP_LO
0x0058             ACTIVE_CLUSTER_MAP_HI  RO                 as CLUSTER_MAP_HI
0x005C             ACTIVE_REFILL_PERIOD   RO                 as REFILL_PERIOD
0x0100 + 8p        PART_WAYS[p]           shadow 0xFFFF      [15:0] way mask of partition p (0 to 31)
0x0104 + 8p        PART_LIMIT[p]          shadow 0           [11:0] credit limit per slice
0x0200 + 8p        ACTIVE_PART_WAYS[p]    RO                 as PART_WAYS
0x0204 + 8p        ACTIVE_PART_LIMIT[p]   RO                 as PART_LIMIT
0x0300 + 4p        REGULATOR[p]           shadow 0           [11:0] RATE, [27:16] BURST, [31] ENABLE
0x0380 + 4p        ACTIVE_REGULATOR[p]    RO                 as REGULATOR
0x0800 + 32w       WIN_BASE_LO[w]         shadow 0           base line address [31:0] of window w (0 to 15)
0x0804 + 32w       WIN_BASE_HI[w]         shadow 0           [9:0] base line address [41:32]
0x0808 + 32w       WIN_LIMIT_LO[w]        shadow 0           limit line address [31:0]
0x080C + 32w       WIN_LIMIT_HI[w]        shadow 0           [9:0] limit line address [41:32]
0x0810 + 32w       WIN_CTRL[w]            shadow 0           [31] VALID, [9:0] TAG_INDEX
0x0814 + 32w       WIN_DIR[w]             shadow 0x1         [0] WRITE, [1] READ: the window applies to writes, to reads
0x0C00 + 16s       SCOPE_RID[s]           shadow 0           [15:0] RID value, [31:16] RID mask, scope s (0 to 31)
0x0C04 + 16s       SCOPE_PASID[s]         shadow 0           [19:0] PASID value
0x0C08 + 16s       SCOPE_PASID_MASK[s]    shadow 0           [19:0] PASID mask
0x0C0C + 16s       SCOPE_CTRL[s]          shadow 0           [31] VALID, [29:28] STEER (as MODE.STEER), [26:16] TAG_SIZE, [9:0] TAG_BASE
0x0E00 + 16s       ACTIVE_SCOPE_RID[s]    RO                 as SCOPE_RID, and likewise 0x0E04, 0x0E08 and 0x0E0C
0x1000 + 64r       RULE_VALUE0..3[r]      shadow 0           key bits [31:0], [63:32], [95:64], [111:96] in [15:0]
0x1010 + 64r       RULE_MASK0..3[r]       shadow 0           mask bits, same layout, 1 = compared
0x1020 + 64r       RULE_CTRL[r]           shadow 0           [31] VALID, [24:20] SCOPE, [17:16] CLASS (0 UNSCOPED, 1 ALL, 2 SCOPE, 3 none), [9:0] TAG_INDEX, rule r (0 to 63)
0x1024 + 64r       RULE_DIR[r]            shadow 0x1         [0] WRITE, [1] READ: the rule applies to writes, to reads
0x4000 + 4i        TAG_ENTRY[i]           shadow 0           tag entry i (0 to 1023)
================== ====================== ====== =========== ===============================================

Counters
~~~~~~~~

============= ===================== ====== ===== ================================================
address       name                  access reset fields
============= ===================== ====== ===== ================================================
0x0400 + 4p   STASH_COUNT[p]        RO     0     ACKed stashes with partition p, wraps at 2^32
0x0480 + 4p   FALLBACK_COUNT[p]     RO     0     stash lines of partition p that went to memory, wraps at 2^32
0x0500 + 4p   THROTTLE_COUNT[p]     RW     0     lines of partition p throttled, stops at 0xFFFFFFFF, any write clears
0x0600 + 4s   SCOPE_ERROR_COUNT[s]  RW     0     filtered errors of scope s, stops at 0xFFFFFFFF, any write clears
0x0700 + 4p   READ_HINT_COUNT[p]    RW     0     reads sent with a hint for partition p, stops at 0xFFFFFFFF, any write clears
============= ===================== ====== ===== ================================================

A line whose tag entry action is STASH_NEAR or STASH_HOME is counted exactly once:

- in STASH_COUNT of the partition on its request, when the slice ACKs it, or
- in FALLBACK_COUNT of the partition it was last given, when it is sent to memory instead (at its decision, its NACK or its redirect). That is the donor partition for a donor stash that was later NACKed or redirected, and the entry's partition otherwise.

A throttled line (see Bandwidth regulators) counts in THROTTLE_COUNT of its entry partition in its decision cycle, as well as in FALLBACK_COUNT.

A hinted AR that is throttled counts once in THROTTLE_COUNT of its partition and in no FALLBACK_COUNT.

A counter shows an event no later than 8 cycles after it. Counters read after the block is idle are exact. A write to ``THROTTLE_COUNT[p]``, ``SCOPE_ERROR_COUNT[s]``, ``READ_HINT_COUNT[p]`` or ``HINT_DROPPED`` whose access phase is in cycle a clears it. An event in cycles a-8 to a may be counted before or after the clear, an earlier event is counted before it and a later one after it.

Error log
~~~~~~~~~

The error log is a FIFO of 16 entries. One error is logged per cycle. A read of ``ERRLOG_STATUS`` shows an error no later than 8 cycles after the error's cycle. A line's error has its decision cycle, and a slice or memory error its response or B cycle. Errors meet in the log one cycle after a line's decision or a slice response, and two cycles after a memory B or a credit return. When several errors meet in one cycle, the one from the lowest-numbered source below is logged and the others add to LOST. An error that finds the log full also adds to LOST. LOST saturates at 0xFFFF. While the log is empty, ERRLOG_INFO, ERRLOG_ADDR_LO and ERRLOG_ADDR_HI read 0.

===== ====================== ====================================== ============================= ============
cause name                   raised when                            SOURCE                        line address
===== ====================== ====================================== ============================= ============
1     SIDEBAND_ST_RANGE      unscoped TPH line, TPH = 1, ST >= 1024 RID                           the line's
2     SIDEBAND_NO_TPH        TPH = 0 with PH or ST nonzero, see     RID                           the line's
                             Scope errors for a scoped line
3     RESERVED_ACTION        tag entry action 3, see Scope errors   RID                           the line's
                             for a scoped line
4     SLICE_RSP_IDLE         response with nothing outstanding      [3:0] slice, [14:8] tag       0
5     SLICE_RSP_TAG          response tag not the oldest            [3:0] slice, [14:8] tag       0
6     SLICE_ACK_IN_WINDOW    ACK inside a go-back-N window          [3:0] slice, [14:8] tag       0
7     CREDIT_UNDERFLOW       credit return to a zero count          [3:0] slice, [12:8] partition 0
8     MEM_WRITE              memory B with SLVERR or DECERR         RID                           the line's
9     TAG_ECC_UNCORRECTABLE  uncorrectable tag word, see Lookups    RID                           the line's
10    SIDEBAND_SCOPE_RANGE   scoped TPH line, ST at or above its    RID                           the line's
                             scope's size, see Scope errors
===== ====================== ====================================== ============================= ============

Every entry whose SOURCE is a RID (causes 1, 2, 3, 8, 9 and 10) names the upstream port of its line in PORT. The other causes have PORT 0. An entry of causes 1, 2, 3, 9 or 10 raised by a read's classification (see Read hints) has READ = 1, with the AR's RID and the line of its start address, and every other entry has READ = 0. An entry of cause 10, and of cause 2 or 3 for a scoped line, has SCOPED = 1 and names the line's scope in ``ERRLOG_INFO.SCOPE``. Both fields read 0 for every other entry. Sources in priority order: sideband errors (causes 1, 2 and 10), the tag entry (reserved action or TAG_ECC_UNCORRECTABLE), memory write error, slice responses of slices 0 to 15, credit underflow of slices 0 to 15. The tag in SOURCE is the tag on the response. ``ERRLOG_TAG`` reads 0 for every cause but TAG_ECC_UNCORRECTABLE.

Performance targets
-------------------

The targets are measured by ``make test`` and printed by it.

================================ ============================================================ ========
target                           definition                                                   limit
================================ ============================================================ ========
acceptance                       W handshakes / cycles over 20,000 cycles of the 95% stream   >= 95%
one-ID acceptance                W handshakes / cycles over 20,000 cycles, one-ID stream      >= 95%
latency                          AW handshake to the line's first slice request valid, idle   <= 8
commit stall                     cycles with WVALID high and WREADY low caused by a commit    0
old bank release                 last old-epoch acceptance to SHADOW_LOCKED clearing, bound   <= 256
                                 conditions of the Reconfiguration section
regulated acceptance             W handshakes / cycles over 20,000 cycles of the regulated    >= 95%
                                 95% stream
two-port acceptance              W handshakes of both ports / cycles over 20,000 cycles, both >= 95%
                                 ports saturated with the 95% stream
two-port share                   W handshakes of one port / W handshakes of both, same run    48% to 52%
================================ ============================================================ ========

The acceptance, one-ID acceptance, latency, commit stall, release and regulated acceptance targets hold on each port alone, with the other port idle. The latency, acceptance and commit stall targets also hold with ``MODE.READ_HINT`` = 1 in both banks and no reads, and the release bound with hinted reads in flight. The latency, one decision per cycle, the commit stall and the release bound also hold with regulators on, and the latency, acceptance, commit stall and release bound with every line scoped.

Both ports saturated: each port runs its own 95% stream (AWIDs, bursts and addresses drawn independently, with disjoint requester IDs), and together they offer two lines per cycle, so the block takes one line per cycle while the tracker has room and the ports share it.

The 95% stream: AWID uniform over all 256 IDs, INCR bursts of 1 to 4 full lines, random line addresses, AW and W always offered, BREADY always high, a configuration that sends about 30% of lines to memory and the rest to slices with ample credit, slices always ready and answering in 4 to 24 cycles without NACK, credits returned within 32 cycles of the ACK, memory always ready with B about 96 cycles after the write. The 16-ID stream is the same with AWID uniform over 16 IDs. It is reported beside the 95% stream without a target.

The regulated 95% stream is the 95% stream with the regulator of every partition on. For each partition, RATE is at least 1.25 times the partition's share of the stream's lines times PERIOD, counted at one line per cycle, and BURST is at least 16 lines and at least RATE. A smaller bucket would throttle the later lines of every burst and push the memory share past what the memory port sustains.

The one-ID stream: every burst has the same AWID and is one full line (INCR) to a random line address, every line is stashed to the same slice with ample credit, the slice is always ready and answers every request 4 cycles after it, without NACK, credits come back 8 cycles after the ACK, AW and W are always offered and BREADY is always high. Nothing in it waits on another channel, so it has the same 95% acceptance limit as the 95% stream, measured over 20,000 cycles. B responses of one AWID are sent back to back, one per cycle, once their lines have landed, so the B path never limits this stream.

Reads share the classify pipeline with writes while ``READ_HINT`` is set, so a stream that mixes reads and writes loses write acceptance by its AR rate. It is measured and reported without a target, and so is the rate of single-line reads of one port (ARs accepted per cycle over 20,000 cycles, ARVALID always high, RREADY always high, memory answering in about 96 cycles) with read hints off and on.

The latency is measured on an idle block with the AW and its first W beat offered in the same cycle on one port and a stash decision. AW accepted in cycle 0 gives a slice request valid in cycle 8, on either port.

The commit stall is measured on one port with a stream that keeps WREADY high without a commit, by committing under it and counting stalled cycles from the commit to 256 cycles after it. With both ports saturated, WREADY of each port is low in every other cycle by the arbitration, so there a stalled cycle is one in which both ports offer W and neither is accepted, and the count from the commit to 256 cycles after it must equal the count over the same cycles of a run with the same stimulus in which the COMMIT write is replaced by an APB write of no effect in the same cycle, with both banks holding the same configuration.

Unit interfaces
---------------

The nets of ``bss_top`` connect the units as below. A name starts with its source and destination unit (``ing`` ingress and its arbiter, ``arb`` the ingress arbiter where both ends are ingress, ``rgt`` read gate, ``cls`` classify, ``trk`` write tracker, ``dbuf`` data buffer, ``sp`` slice port, ``mm`` memory master, ``rcf`` reconfiguration, ``rgs`` registers, ``evt`` event log, ``all`` several). A suffix ``_cN`` names the pipeline cycle, counted from the entry cycle C0. Types are in ``bss_pkg``. Per-port nets are arrays indexed by the port number, and a unit that exists once per port and uses its port number has a ``PORT`` parameter.

Pipeline
~~~~~~~~

===== ======================================================================================
cycle work
===== ======================================================================================
C0    entry: an AR, the held line or the W handshake's beat is selected, pre-selected tracker index taken by a write
C1    line register valid, scope compare and rule applicability, TCAM and window compare, hazard compare, hinted read compare, tracker allocate, data buffer write
C2    TCAM priority encode, scoped TPH index and range check, tag index select, tag-table read address, chain links set
C3    tag word check and correction, slice select, effective mask
C4    credit check and consume, fallback, decision
C5    decision written to the tracker, list join
C6    egress pick from the list heads, data buffer read address
C7    data buffer read data and pick to the port
C8    slice request valid
===== ======================================================================================

Ingress, arbiter and tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bss_ingress`` is instantiated once per port (``PORT`` 0 and 1). It keeps the port's AW queue, beat address, burst records and B channel, and hands each accepted beat to ``bss_ingress_arb``, which holds the two holding registers, the round-robin pointer, the C0 select and the C1 line register.

- ``ing_arb_beat_valid[p]``: combinational, the W handshake of port p. ``ing_arb_beat[p]`` (``beat_t``: burst record, line address, AWID, AWUSER, AWPROT, AWCACHE) and ``ing_arb_word[p]`` (``buffer_word_t``, WSTRB and WDATA) are valid with it.
- ``arb_ing_hold_empty[p]``: registered, port p's holding register is empty. Port p raises WREADY only while it is high, with the sweep, AW and burst-record conditions.
- ``trk_ing_free_valid``, ``trk_ing_free_index``: registered. The index names a free entry. When the arbiter takes it (``ing_all_take_valid_c0``), the tracker shows a different free index, or none, in the next cycle. The arbiter enters a line into C0 only while ``trk_ing_free_valid`` is high.
- ``ing_all_take_valid_c0``, ``ing_all_take_index_c0``: combinational, high in the entry cycle of a line, with the free index it takes.
- ``ing_trk_accept_valid[p]``: combinational, port p accepts a line in this cycle (equal to ``ing_arb_beat_valid[p]``). The tracker counts each accepted line in flight for the active bank of this cycle from here, so a held line holds the old bank's lock.
- ``ing_all_line_c1`` (``line_t``): registered line, valid exactly one cycle after the entry cycle, with its port, its epoch (the active bank of its acceptance cycle) and its index. ``ing_dbuf_write_*_c1`` write the line's data and strobe at its index in the same cycle.
- ``ing_rgt_held_valid[p]``, ``ing_rgt_held_line_addr[p]``: registered, the holding register of port p and its line address. The fields of ``ing_all_line_c1`` and of a holding register may change while their valid bit is low, and no unit reads them then.
- ``ing_rgt_take_held[p]``: combinational, the line held by port p enters C0 in this cycle, at ``ing_all_take_index_c0``.
- ``ing_cls_next_epoch``: combinational from registers, the epoch of the oldest held line when a holding register is full, else ``rcf_all_active_bank``.
- ``trk_ing_retire[1:0]`` (``retire_event_t``): up to two landed lines per cycle, each with its port, burst record and response. Both may name the same record, of one port, or a record of each port. Each ingress takes the events of its own port and sends the B of a record once the record has seen its last beat and every line has retired.

Arbiter bounds, checked by the arbiter's checker and proved at full width: lines enter C0 in acceptance order, every accepted line enters C0 exactly once, a held line enters C0 no later than the second cycle in which ``trk_ing_free_valid`` is high and no AR enters C0, counting from the cycle after its acceptance, and a port never has a held line and a W handshake in one cycle.

Read gate, tracker and memory master
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``trk_rgt_pending[i]``, ``trk_rgt_line_addr[i]``: registered. Entry i is pending from C2 of its line until the line lands, and its line address is valid while it is pending. Pending may fall before the retire pulse or with it.
- ``trk_rgt_retire[i]``: a one-cycle pulse when the line of entry i lands. Pending is low from the next cycle until the entry is taken again.
- ``bss_read_gate`` is instantiated once per port. It captures an AR's wait vector in the cycle after the AR handshake, from the pending entries, the C1 line and both holding registers. A held line that enters C0 in the capture cycle sets the bit of its take index directly. A line that enters C0 in the capture cycle without being held was accepted after the AR and is not waited for. Each queued AR keeps one wait bit per holding register besides its 128 entry bits, and in the cycle a held line enters C0 every set bit of that holding register moves to the line's take index.
- ``rgt_mm_ar_valid[p]``, ``mm_rgt_ar_ready[p]`` and ``rgt_mm_ar_*[p]``: port p's next read, with its 8-bit ARID. The memory master takes at most one per cycle, round robin between the ports, and puts the port above the ARID on ``m_axi_arid``.
- ``s_axi_r*`` of the memory master are per-port arrays. The memory master routes each R beat by the top bit of ``m_axi_rid``.
Classify and tracker
~~~~~~~~~~~~~~~~~~~~

- ``cls_trk_decision_c5`` (``decision_t``): registered. Every line gets exactly one decision, valid exactly five cycles after its entry cycle (four after ``ing_all_line_c1``). ``partition`` is the partition charged (the donor for a donor stash).
- ``cls_rgs_fallback``, ``cls_evt_sideband`` and ``cls_evt_entry``: registered, in the cycle of the line's decision, with the line's port in the event's ``port`` field. ``cls_evt_entry`` carries RESERVED_ACTION or TAG_ECC_UNCORRECTABLE, already filtered against the held UNCORRECTABLE flag. ``cls_rgs_throttle`` (``part_event_t``) is registered in the same cycle and names the entry partition of a throttled line, which also raises ``cls_rgs_fallback``.
- ``cls_rgs_ecc`` (``ecc_event_t``): registered, in the cycle of the line's decision, one bit for a corrected and one for an uncorrectable word of a line that uses an entry. It feeds the two ECC counters.
- ``cls_rgs_ecc_status`` (``ecc_status_t``): registered, the fields of ``ECC_STATUS``. Classify holds them, because the log check of a line needs the status left by the line just before it. Lookups update them at the end of C4, APB reads at the end of the cycle in which the read completes. ``rgs_cls_ecc_clear[1:0]`` (CORRECTED, UNCORRECTABLE) are the W1C pulses, in the access cycle of the ``ECC_STATUS`` write, and a set in the same cycle wins.
- ``trk_cls_nack_credit[s]``: a NACKed stash on slice s returns the credit of its partition. It must come no later than the cycle after ``sp_trk_nack``.
- ``trk_cls_redirect_credit``: a redirected stash returns the credit of its slice and partition. At most one per cycle.
- The credit tracker registers every return, so a return offered in cycle c is seen by lines whose C4 is in cycle c+2 or later. ``cls_evt_credit[s]`` comes in cycle c+2 for a credit-port return in cycle c.
- ``cls_all_init_done``: registered, high from the end of the tag-table sweep until reset.
- ``cls_rgs_regulator_empty[p]``: registered, EN[p] of the regulator's bank and a token count of zero or below, as they stood at the start of the previous cycle or of this one. ``bss_regs`` may register it once more before ``apb_prdata``.

Scope match
~~~~~~~~~~~

``bss_scope_match`` sits in classify beside the rule TCAM. In C1 it compares the line with the 32 scope entries of its epoch's bank, finds its scope, and tells the TCAM which rules apply to the line, so the TCAM masks its hits before its priority encode. Its ports:

========================== ============================== ===== ==========================================================================
port                       type                           dir   meaning
========================== ============================== ===== ==========================================================================
``scopes``                 ``scope_t [1:0][31:0]``        in    scope entries of both banks
``lookup_valid_c1``        1                              in    a line is in C1
``lookup_epoch_c1``        1                              in    its epoch
``lookup_rid_c1``          16                             in    its RID
``lookup_pasid_c1``        20                             in    its PASID
``rule_class_c1``          ``rule_class_e [63:0]``        in    class of each rule in the line's epoch bank, from the TCAM
``rule_scope_c1``          ``[63:0][4:0]``                in    scope number of each rule in that bank, from the TCAM
``rule_applies_c1``        64                             out   combinational, rule r applies to the line (see Scopes)
``scope_c2``               ``scope_sel_t``                out   registered, valid in the cycle after ``lookup_valid_c1``: the line's scope
                                                                and its entry's STEER, TAG_BASE and TAG_SIZE, all zero when unscoped
========================== ============================== ===== ==========================================================================

``rule_applies_c1`` and ``scope_c2`` are exact for every input, valid or not, because the proof covers them at full width. The TCAM ANDs ``rule_applies_c1`` into its match vector before the first level of its priority encode, and exports the class and scope number of each rule of ``lookup_epoch_c1`` from its control flops. Its ``RULE_CTRL`` read returns both fields.

Classify finds the line's steering mode in C2 from ``scope_c2`` and the bank's ``MODE.STEER``, adds TAG_BASE to ST for a scoped TPH line, and checks ST against the size. A SCOPE_RANGE line gets its sideband cause in C2, in place of the ST_RANGE check of C1, which classify makes only for unscoped lines. The scope number travels with the line to C4, where the error is filtered and counted.

- ``cls_rgs_scope_error`` (32): registered, the bits of ``SCOPE_ERROR``. Classify holds them, because the filter of a line needs the bits left by the line just before it. ``rgs_cls_scope_error_clear`` (32) is the W1C pulse in the access cycle of the ``SCOPE_ERROR`` write. A set in the same cycle wins.
- ``cls_rgs_scope_count`` (``scope_event_t``): registered, in the cycle of the line's decision event (with ``cls_evt_sideband``), one pulse for every SCOPE_RANGE line, filtered or not. It feeds ``SCOPE_ERROR_COUNT``.
- ``cls_evt_sideband`` carries a SCOPE_RANGE error only when it is offered, with the scope number in its ``scope`` field. The ``scope`` field of every other event is 0. The error log keeps it for ``ERRLOG_INFO.SCOPE``.

Bandwidth regulator
~~~~~~~~~~~~~~~~~~~

``bss_bw_regulator`` sits in classify beside the credit tracker and holds the token counts, the period counter and the regulator's bank. Its ports:

========================== ============================== ===== ==========================================================================
port                       type                           dir   meaning
========================== ============================== ===== ==========================================================================
``cfg``                    ``regulator_cfg_t [1:0]``      in    settings of both banks
``next_bank``              1                              in    ``ing_cls_next_epoch``
``stage_valid``            2                              in    a line or an AR is in C2, C3 (bits 0, 1) in this cycle
``stage_epoch``            2                              in    the epoch of each of those lines
``primary_partition``      5                              in    entry partition of the line in C4
``donor_partition``        5                              in    donor of the line in C4
``primary_allowed``        1                              out   EN of the primary is 0 in the regulator's bank, or its count is above zero
``donor_allowed``          1                              out   the same for the donor
``take_valid``             1                              in    the line in C4 is stashed, or the AR in C4 is hinted, in this cycle
``take_lines``             7                              in    tokens taken by ``take_valid``, 1 for a write line, 1 to 64 for an AR
``take_donor``             1                              in    the stash is in the donor partition
``bank``                   1                              out   R, the regulator's bank in this cycle, registered
``empty``                  32                             out   EN and a count of zero or below at the start of this cycle, from flops
========================== ============================== ===== ==========================================================================

The bank for the next cycle is the epoch of the line in C3, else in C2, else ``next_bank`` of the previous cycle, which the regulator registers. ``next_bank`` of cycle c-1 is the epoch of the line in C1 in cycle c, or of the oldest line held in cycle c, or else the epoch a line accepted in c-1 takes, so that gives the bank rule of Bandwidth regulators without reading the C1 line. ``primary_allowed`` and ``donor_allowed`` are combinational from registered flags, and a take applies only when EN of its partition is 1 in the regulator's bank. Classify takes only where the allowed output was high, and a take of an enabled partition whose count is zero or below is dropped, so a count never falls below -63. Take, switch and refill apply at the end of the cycle in the order of Counts and refills. The settings of the regulator's bank do not change while it is the regulator's bank, because the lock rule keeps software off it. A bank's settings also do not change in the cycle before the regulator moves to it, because a COMMIT comes at least two cycles after the last shadow write, so the regulator may register the settings.

Egress and ports
~~~~~~~~~~~~~~~~

- ``sp_trk_ready[s]``, ``mm_trk_ready``: registered. When high in cycle t, the port can take a pick delivered in cycle t+1 as well as one already delivered in cycle t. A slice port keeps it low during a NACK pause.
- ``trk_dbuf_read_valid_c6``, ``trk_dbuf_read_index_c6``: data buffer read for the pick made in C6. ``dbuf_all_read_word_c7`` is the data a cycle later.
- ``trk_sp_pick_valid_c7[s]``, ``trk_mm_pick_valid_c7``, ``trk_all_pick_c7`` (``pick_t``): at most one pick per cycle, delivered with the data. The valid bits are registered. ``trk_all_pick_c7`` is read from the tracker entry in the delivery cycle, as the data is read from the buffer, so the port registers both. A pick to port s in cycle t+1 is made only if ``sp_trk_ready[s]`` was high in cycle t. The tracker keeps the outstanding limits (32 per slice port, 64 for memory) from pick to response.
- ``sp_trk_ack[s]``, ``sp_trk_nack[s]`` (``index_event_t``): the port's resolved response, registered, one cycle after the slice response, naming the tracker index of the oldest outstanding request. The tracker applies an ACK by the end of that cycle and a NACK by the end of the next cycle. The port ends a NACK pause no earlier than two cycles after its last NACK event, so the egress pick sees the NACK applied.
- ``mm_trk_b_valid``, ``mm_trk_b_index``, ``mm_trk_b_resp``: a memory B for the oldest outstanding write, registered, one cycle after the B handshake.
- ``sp_evt_error[s]``: a slice protocol error, registered, one cycle after the slice response.

Reconfiguration
~~~~~~~~~~~~~~~

- ``rgs_rcf_commit``: a legal COMMIT write, high in its access-phase cycle t.
- ``rcf_all_active_bank``: flips at the end of cycle t.
- ``rcf_all_shadow_locked``: set at the end of cycle t, cleared at the end of the first cycle after t in which ``trk_rcf_inflight_count`` of the old bank is zero. ``rcf_rgs_commit_done`` pulses in that cycle.
- ``rcf_trk_commit``: pulse in cycle t+1.
- ``rcf_all_shrink[p]``: registered at the end of cycle t, high while locked for every partition that lost a way, zero otherwise.
- ``trk_rcf_inflight_count[b]``: registered count of lines of bank b in flight, counted from the handshake (visible the cycle after it) until the path is final: a stash at its ACK event, a memory write at its pick. Each line leaves the count exactly once. The count reaches at most 130, every tracker entry and one held line per port, which ``OLD_INFLIGHT[7:0]`` holds.

Registers and tables
~~~~~~~~~~~~~~~~~~~~

- ``rgs_all_bank_cfg[b]`` (``bank_cfg_t``): the flop tables of bank b (mode, cluster map, partitions, windows, regulator settings, scope entries).
- ``rgs_cls_tcam_access``, ``rgs_cls_tag_access``: one-cycle accesses to the shadow bank of the TCAM and the tag table. Read data (``cls_rgs_tcam_rdata``, ``cls_rgs_tag_rdata``) is valid in the next cycle. ``cls_rgs_tag_rdata`` is the corrected entry, and ``cls_rgs_tag_uncorrectable`` is valid with it. ``bss_regs`` issues a TCAM access in the first cycle of the transfer with PSEL high, which is the setup cycle unless the setup phase fell in reset, so TCAM reads have zero wait states. A tag-table access is registered in ``bss_regs`` in that same cycle, with the codeword of a write (entry, check bits, and the pending injection mask XORed in) formed before the register, and ``rgs_cls_tag_access`` is driven from that register in the next cycle, or later in the first cycle with ``init_done`` high. ``bss_regs`` clears its injection mask when it issues the write. No APB input reaches a tag-table macro pin in the cycle it is sampled. A tag-table write completes in its issue cycle and a read in the cycle after, with ``cls_rgs_tag_rdata``.
- A tag-table write takes effect at the end of its issue cycle. The TCAM registers its write, which takes effect at the end of the cycle after the access. A read issued in that next cycle already returns the new value, and a lookup sees it from the second cycle after the access. This is not visible at the APB port, because the next transfer's setup cycle is at least two cycles after this one's and lookups never use the shadow bank.
- Counter events (``part_event_t``): ``trk_rgs_stash[s]`` for an ACKed stash, ``trk_rgs_nack_fallback[s]`` for a NACKed stash, ``trk_rgs_redirect_fallback`` for a redirect, ``cls_rgs_fallback`` for a stash line decided to memory, ``cls_rgs_throttle`` for a throttled line. Each is a one-cycle pulse and all may arrive in one cycle.
- Error events (``err_event_t``): one-cycle pulses, gathered in ``all_evt_error`` in source priority order. The ``tag`` field (bank and index) is nonzero only for TAG_ECC_UNCORRECTABLE, and the log keeps it with the entry for ``ERRLOG_TAG``. The ``port`` field names the line's upstream port for causes whose SOURCE is a RID and is 0 otherwise. The log keeps it for ``ERRLOG_INFO.PORT``.

Read hints
~~~~~~~~~~

``bss_hint_guard`` is the unit of its own in C1 beside the hazard CAM that compares each write line with the ranges of hinted reads (see Writes after a hinted read). The nets of the read hints:

- ``rgs_rgt_read_hint``: ``MODE.READ_HINT`` of the active bank. An AR is hint-eligible when it is high in the AR's handshake cycle. The gate keeps an eligible bit per entry.
- ``rgt_ing_read_valid[p]``, ``rgt_ing_read[p]`` (``read_request_t``): registered. Gate p offers its oldest hint-eligible AR that has not entered C0, from the cycle after its handshake. ``slot`` names the gate entry, ``span`` is the last line minus the first line of the AR's line range, and ``user`` is its ARUSER.
- ``ing_rgt_read_take[p]``: combinational, the AR offered by gate p enters C0 in this cycle. The gate may offer its next eligible AR in the next cycle.
- ``ing_all_line_c1`` carries an AR with ``valid`` = 0 and ``read`` = 1, its port, ``read_slot``, ``read_span``, its epoch, the line of its start address, ARID in ``awid``, ARUSER in ``user``, ARPROT in ``awprot`` and ARCACHE in ``awcache``. ``index`` and ``record`` are unused. The tracker, the data buffer and the gates' wait capture look at ``valid`` only. ``read`` is never high with ``valid``.
- ``cls_rgt_decision_c5`` (``read_decision_t``): registered, valid exactly five cycles after the AR's entry cycle, with its port, slot, epoch and hint. Every AR that enters C0 gets exactly one decision. The hint is already cleared for rule 6c of Read hints.
- ``cls_rcf_read_inflight[b]``: from flops (the C1 line register and one flop per bank), an AR of epoch b is in C1, C2, C3 or C4 in this cycle. ``bss_reconfig`` keeps the old bank locked while it is high for the old bank, as it does for a nonzero ``trk_rcf_inflight_count``.
- ``rgt_hgd_watch[p][k]``, ``rgt_hgd_range[p][k]`` (``line_range_t``): registered. Entry k of gate p holds a hint-eligible AR that is waiting for its decision or holds a hint that has not been cleared, and its line range. An entry filled at the end of cycle a is watched from cycle a+1 and stops being watched in the cycle after it leaves.
- ``rgt_mm_ar_hint[p]`` (``hint_t``) and ``rgt_mm_ar_range[p]`` (``line_range_t``): valid with ``rgt_mm_ar_valid[p]``, the hint the AR leaves with, after the shrink clear, and its range.
- ``mm_hgd_slot_busy``, ``mm_hgd_slot_range`` (32 each): registered, hint slot k is held, and its range. A slot taken in cycle g is busy from g+1, and a slot whose read's last R beat is in cycle r is free from r+1.
- ``hgd_cls_match_c2``: registered, the write line now in C2 matched a watched entry or a busy slot in its C1 cycle. It is low for ARs and in cycles without a write line.
- ``mm_rgs_read_hint`` (``part_event_t``): a read left its gate in this cycle with a hint and took a slot, for ``READ_HINT_COUNT``. ``mm_rgs_hint_dropped``: a read left with a hint and found no slot. ``mm_rgs_hint_drain``: registered, ``STATUS.HINT_DRAIN``.
- The read gates take ``rcf_all_active_bank`` and ``rcf_all_shrink``, and clear the hint of an entry whose epoch differs from the active bank while the shrink bit of its partition is set, including a decision written in that cycle. The memory master takes ``rcf_trk_commit`` and ``rcf_all_shrink`` for the marks.
- ``mm_rgt_ar_ready[p]`` also waits for a free read-table entry. ``m_axi_aruser`` is the hint of the read, 0 when it found no slot.
- The rule TCAM and the window match take ``lookup_read_c1`` with the C1 line and apply the READ or WRITE enable of each rule and window. The TCAM stores ``RULE_DIR`` as word 9 of its access and reads it back.
- The regulator takes ``take_lines`` (7 bits, 1 to 64) with ``take_valid``: the number of tokens taken, 1 for a write line. ``primary_allowed`` and ``donor_allowed`` mean EN is 0 or the count is above zero.

Read table bounds, checked by the memory master's checker and proved: the read ended by a last R beat is the oldest outstanding read of its RID, every read that leaves a gate is ended exactly once, and no more than 128 are held. The C0 alternation bound, checked by the arbiter's checker and proved: a write candidate that wants C0 in cycle c and in every cycle after it enters no later than cycle c+1, and an AR first offered by its gate in cycle c enters no later than cycle c+3 (behind a write, the other gate's AR and a write again).

