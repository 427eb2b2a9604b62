// Read address queue that holds each AR until the earlier writes to its lines have landed
// and, for a hint-eligible AR, its classification is back.
module bss_read_gate
  import bss_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // AXI4 READ ADDRESS SLAVE
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    input  logic [   AXI_ID_W-1:0] s_axi_arid,
    input  logic [     ADDR_W-1:0] s_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic [AXI_BURST_W-1:0] s_axi_arburst,
    input  logic                   s_axi_arlock,
    input  logic [AXI_CACHE_W-1:0] s_axi_arcache,
    input  logic [ AXI_PROT_W-1:0] s_axi_arprot,
    input  logic [   AWUSER_W-1:0] s_axi_aruser,

    // READ HINTS
    input  logic                                rgs_rgt_read_hint,
    input  logic                                rcf_rgt_active_bank,
    input  logic           [NUM_PARTITIONS-1:0] rcf_rgt_shrink,
    output logic                                rgt_ing_read_valid,
    output read_request_t                       rgt_ing_read,
    input  logic                                ing_rgt_read_take,
    input  read_decision_t                      cls_rgt_decision_c5,
    output logic           [AR_QUEUE_DEPTH-1:0] rgt_hgd_watch,
    output line_range_t    [AR_QUEUE_DEPTH-1:0] rgt_hgd_range,

    // C0 TAKE AND HOLDING REGISTERS
    input logic [NUM_PORTS-1:0]                  ing_rgt_take_held,
    input logic [  INDEX_W-1:0]                  ing_all_take_index_c0,
    input logic [NUM_PORTS-1:0]                  ing_rgt_held_valid,
    input logic [NUM_PORTS-1:0][LINE_ADDR_W-1:0] ing_rgt_held_line_addr,

    // WRITE LINES IN FLIGHT
    // Of the C1 line only its valid bit, index and address are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input line_t                                    ing_all_line_c1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [NUM_ENTRIES-1:0]                  trk_rgt_pending,
    input logic  [NUM_ENTRIES-1:0]                  trk_rgt_retire,
    input logic  [NUM_ENTRIES-1:0][LINE_ADDR_W-1:0] trk_rgt_line_addr,

    // MEMORY MASTER READ ADDRESS
    output logic                          rgt_mm_ar_valid,
    input  logic                          mm_rgt_ar_ready,
    output logic        [   AXI_ID_W-1:0] rgt_mm_ar_id,
    output logic        [     ADDR_W-1:0] rgt_mm_ar_addr,
    output logic        [  AXI_LEN_W-1:0] rgt_mm_ar_len,
    output logic        [ AXI_SIZE_W-1:0] rgt_mm_ar_size,
    output logic        [AXI_BURST_W-1:0] rgt_mm_ar_burst,
    output logic                          rgt_mm_ar_lock,
    output logic        [AXI_CACHE_W-1:0] rgt_mm_ar_cache,
    output logic        [ AXI_PROT_W-1:0] rgt_mm_ar_prot,
    output hint_t                         rgt_mm_ar_hint,
    output line_range_t                   rgt_mm_ar_range
);

  // UNIT RESET
  logic rst_unit_n;

  bss_reset_stage u_reset_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_unit_n(rst_unit_n)
  );

  localparam int SlotW = $clog2(AR_QUEUE_DEPTH);
  localparam logic [PORT_W-1:0] PortNumber = PORT_W'(PORT);
  localparam int CountW = $clog2(AR_QUEUE_DEPTH + 1);
  localparam int PageOffsetW = PAGE_LINE_W + LINE_OFFSET_W;
  localparam int SpanW = PageOffsetW + 3;  // page offset plus up to 255 beats of 64 bytes
  localparam logic [CountW-1:0] FullCount = CountW'(AR_QUEUE_DEPTH);
  localparam logic [SlotW-1:0] LastSlot = SlotW'(AR_QUEUE_DEPTH - 1);

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [ADDR_W-1:0]      addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic                   lock;
    logic [AXI_CACHE_W-1:0] cache;
    logic [AXI_PROT_W-1:0]  prot;
    awuser_t                user;
  } ar_request_t;

  typedef struct packed {
    logic [AR_SLOT_W-1:0]   slot;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [AXI_ID_W-1:0]    arid;
    awuser_t                user;
    logic [AXI_PROT_W-1:0]  arprot;
    logic [AXI_CACHE_W-1:0] arcache;
  } offer_t;

  // QUEUE STATE
  ar_request_t [AR_QUEUE_DEPTH-1:0] slot_request_q;
  logic [AR_QUEUE_DEPTH-1:0] slot_valid_q;
  logic [AR_QUEUE_DEPTH-1:0] slot_armed_q;  // wait vector captured
  logic [AR_QUEUE_DEPTH-1:0] slot_clear_q;  // armed and waiting for nothing
  logic [AR_QUEUE_DEPTH-1:0][NUM_ENTRIES-1:0] slot_wait_q;
  logic [AR_QUEUE_DEPTH-1:0][NUM_PORTS-1:0] slot_hold_q;  // waits on a holding register
  logic [SlotW-1:0] write_slot_q;
  logic [SlotW-1:0] read_slot_q;
  logic [CountW-1:0] count_q;
  logic capture_valid_q;
  logic [SlotW-1:0] capture_slot_q;

  // HINT STATE
  logic [AR_QUEUE_DEPTH-1:0] slot_eligible_q;
  logic [AR_QUEUE_DEPTH-1:0] slot_sent_q;  // entered C0
  logic [AR_QUEUE_DEPTH-1:0] slot_decided_q;
  logic [AR_QUEUE_DEPTH-1:0] slot_epoch_q;
  hint_t [AR_QUEUE_DEPTH-1:0] slot_hint_q;
  line_range_t [AR_QUEUE_DEPTH-1:0] slot_range_q;
  line_range_t [AR_QUEUE_DEPTH-1:0] slot_range;
  logic [AR_QUEUE_DEPTH-1:0] slot_ready;  // decision back, or not eligible
  logic [AR_QUEUE_DEPTH-1:0] watch_q;
  logic offer_valid_q;
  offer_t offer_q;
  logic decision_for_port;

  // OFFER PICK
  logic [AR_QUEUE_DEPTH-1:0] offer_candidate;
  logic [AR_QUEUE_DEPTH-1:0] offer_rotated;  // candidates from the head on
  logic offer_found;
  logic [SlotW-1:0] offer_distance;
  logic [SlotW:0] offer_pick_sum;
  logic [SlotW-1:0] offer_pick;
  logic offer_load;
  offer_t offer_next;
  logic offer_capturing;
  logic [PAGE_LINE_W-1:0] offer_first;
  logic [PAGE_LINE_W-1:0] offer_last;
  hint_t head_hint;
  logic head_hint_cleared;

  logic ar_handshake;
  logic issue;
  ar_request_t incoming;
  line_range_t capture_range;

  // CAPTURE
  logic [ADDR_W-1:PageOffsetW] incoming_page;
  logic [PAGE_LINE_W-1:0] incoming_lowest;
  logic [PAGE_LINE_W-1:0] incoming_highest;
  logic [2**AXI_SIZE_W-1:0][PAGE_LINE_W-1:0] size_highest;  // INCR, by beat size
  logic [2**AXI_SIZE_W-1:0][PAGE_LINE_W-1:0] size_wrap_lines;
  logic [2**AXI_SIZE_W-1:0] size_onehot;
  logic [PAGE_LINE_W-1:0] size_highest_pick;
  logic [ADDR_W-1:PageOffsetW] capture_page_q;
  logic [PAGE_LINE_W-1:0] lowest_line_q;
  logic [PAGE_LINE_W-1:0] highest_line_q;
  logic [NUM_ENTRIES-1:0] line_match;
  logic [NUM_ENTRIES-1:0] c1_hit;
  logic [NUM_ENTRIES-1:0] capture_wait;
  logic [NUM_PORTS-1:0] held_in_range;
  logic [NUM_PORTS-1:0] capture_hold;
  logic [NUM_ENTRIES-1:0] take_onehot;

  // HANDSHAKES
  assign s_axi_arready = init_done && (count_q != FullCount);
  assign ar_handshake = s_axi_arvalid && s_axi_arready;
  assign rgt_mm_ar_valid = slot_valid_q[read_slot_q] && slot_clear_q[read_slot_q]
      && slot_ready[read_slot_q];
  assign issue = rgt_mm_ar_valid && mm_rgt_ar_ready;

  assign incoming = '{
          id: s_axi_arid,
          addr: s_axi_araddr,
          len: s_axi_arlen,
          size: s_axi_arsize,
          burst: s_axi_arburst,
          lock: s_axi_arlock,
          cache: s_axi_arcache,
          prot: s_axi_arprot,
          user: s_axi_aruser
      };

  // POINTERS AND COUNT
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      write_slot_q <= '0;
    end else if (ar_handshake) begin
      write_slot_q <= (write_slot_q == LastSlot) ? '0 : write_slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      read_slot_q <= '0;
    end else if (issue) begin
      read_slot_q <= (read_slot_q == LastSlot) ? '0 : read_slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      count_q <= '0;
    end else if (ar_handshake != issue) begin
      count_q <= ar_handshake ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      capture_valid_q <= 1'b0;
      capture_slot_q  <= '0;
    end else begin
      capture_valid_q <= ar_handshake;
      capture_slot_q  <= write_slot_q;
    end
  end

  // LINE RANGE OF THE INCOMING AR
  // The range is worked out in the handshake cycle and registered, so the
  // capture cycle only has the compares against the tracker entries. A WRAP
  // burst covers its wrap container. An INCR burst that runs past its page is
  // cut at the page end, since the line match only looks inside the AR's own
  // page.
  assign incoming_page = incoming.addr[ADDR_W-1:PageOffsetW];

  // The last line is summed for every beat size at once and the size picks
  // the result, so the late ARSIZE is not in front of the adder.
  for (genvar s = 0; s <= LINE_SIZE_CODE; s++) begin : g_size
    localparam logic [PageOffsetW-1:0] StepMask = PageOffsetW'((1 << s) - 1);
    logic [PageOffsetW-1:0] aligned_offset;
    logic [SpanW-LINE_OFFSET_W-1:0] last_line;

    assign aligned_offset = incoming.addr[PageOffsetW-1:0] & ~StepMask;
    assign last_line = (SpanW - LINE_OFFSET_W)'((SpanW'(aligned_offset) + (SpanW'(incoming.len) << s))
        >> LINE_OFFSET_W);
    assign size_highest[s] = (last_line[SpanW-LINE_OFFSET_W-1:PAGE_LINE_W] != '0) ? '1
        : last_line[PAGE_LINE_W-1:0];
    assign size_wrap_lines[s] = PAGE_LINE_W'((PageOffsetW'(incoming.len[3:0]) << s) >> LINE_OFFSET_W);
  end

  // The size is decoded and each row is gated by its own bit, so the sums
  // stay apart and are not merged into one adder behind the size.
  always_comb begin
    size_onehot = '0;
    size_onehot[incoming.size] = 1'b1;
    size_highest_pick = '0;
    for (int s = 0; s < 2 ** AXI_SIZE_W; s++) begin
      size_highest_pick |= size_onehot[s] ? size_highest[s] : '0;
    end
  end

  always_comb begin
    logic [PAGE_LINE_W-1:0] offset_line;
    logic [PAGE_LINE_W-1:0] wrap_lines;
    logic wraps;

    offset_line = incoming.addr[PageOffsetW-1:LINE_OFFSET_W];
    wrap_lines = size_wrap_lines[incoming.size];
    wraps = (incoming.burst == BURST_WRAP) && (incoming.len == AXI_LEN_W'(1'b1)
        || incoming.len == AXI_LEN_W'(2'd3) || incoming.len == AXI_LEN_W'(3'd7)
        || incoming.len == AXI_LEN_W'(4'd15));

    if (incoming.burst == BURST_FIXED) begin
      incoming_lowest  = offset_line;
      incoming_highest = offset_line;
    end else if (wraps) begin
      incoming_lowest  = offset_line & ~wrap_lines;
      incoming_highest = offset_line | wrap_lines;
    end else begin
      incoming_lowest  = offset_line;
      incoming_highest = size_highest_pick;
    end
  end

  // A beat size past the line size counts as the line size, so its rows
  // repeat that row and ARSIZE picks a row without a clamp in front.
  for (genvar s = LINE_SIZE_CODE + 1; s < 2 ** AXI_SIZE_W; s++) begin : g_size_past_line
    assign size_highest[s] = size_highest[LINE_SIZE_CODE];
    assign size_wrap_lines[s] = size_wrap_lines[LINE_SIZE_CODE];
  end

  // The range is registered in every cycle and read only in the cycle after a
  // handshake, so ARVALID does not reach the enables of these flops.
  always_ff @(posedge clk) begin
    capture_page_q <= incoming_page;
    lowest_line_q  <= incoming_lowest;
    highest_line_q <= incoming_highest;
  end

  assign capture_range = '{page: capture_page_q, first: lowest_line_q, last: highest_line_q};

  // WAIT VECTOR CAPTURE
  // Tracker entries are pending from C2, so in the cycle after the AR they
  // cover every line that entered C0 before it. The C1 line entered with the
  // AR and is waited for too, which the ordering rules allow. A line in C0 now
  // that was not held was accepted after the AR and is left out.
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_entry
    logic [LINE_ADDR_W-1:0] entry_line;

    assign entry_line = trk_rgt_line_addr[i];
    assign line_match[i] = (entry_line[LINE_ADDR_W-1:PAGE_LINE_W] == capture_page_q)
        && (entry_line[PAGE_LINE_W-1:0] >= lowest_line_q)
        && (entry_line[PAGE_LINE_W-1:0] <= highest_line_q);
    assign c1_hit[i] = ing_all_line_c1.valid && (ing_all_line_c1.index == INDEX_W'($unsigned(i)));
    assign take_onehot[i] = (ing_all_take_index_c0 == INDEX_W'($unsigned(i)));
  end

  // Held lines have no tracker index yet. One that enters C0 in the capture
  // cycle is waited for at its take index, any other by its holding register.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_held
    logic [LINE_ADDR_W-1:0] held_line;

    assign held_line = ing_rgt_held_line_addr[p];
    assign held_in_range[p] = ing_rgt_held_valid[p]
        && (held_line[LINE_ADDR_W-1:PAGE_LINE_W] == capture_page_q)
        && (held_line[PAGE_LINE_W-1:0] >= lowest_line_q)
        && (held_line[PAGE_LINE_W-1:0] <= highest_line_q);
    assign capture_hold[p] = held_in_range[p] && !ing_rgt_take_held[p];
  end

  always_comb begin
    logic c1_in_range;
    logic take_in_range;

    c1_in_range = (ing_all_line_c1.line_addr[LINE_ADDR_W-1:PAGE_LINE_W] == capture_page_q)
        && (ing_all_line_c1.line_addr[PAGE_LINE_W-1:0] >= lowest_line_q)
        && (ing_all_line_c1.line_addr[PAGE_LINE_W-1:0] <= highest_line_q);
    take_in_range = |(held_in_range & ing_rgt_take_held);
    capture_wait = (((trk_rgt_pending & line_match) | (c1_in_range ? c1_hit : '0)) & ~trk_rgt_retire)
        | (take_in_range ? take_onehot : '0);
  end

  // SLOTS
  for (genvar s = 0; s < AR_QUEUE_DEPTH; s++) begin : g_slot
    logic  fill;
    logic  capture_here;
    logic  leave;
    logic  hold_moves;
    logic  offered_here;
    logic  take_here;
    logic  decision_here;
    hint_t hint_in;
    logic  epoch_in;
    logic  hint_clears;
    hint_t hint_next;
    logic  decided_next;

    assign fill = ar_handshake && (write_slot_q == SlotW'($unsigned(s)));
    assign capture_here = capture_valid_q && (capture_slot_q == SlotW'($unsigned(s)));
    assign leave = issue && (read_slot_q == SlotW'($unsigned(s)));
    assign hold_moves = |(slot_hold_q[s] & ing_rgt_take_held);
    assign offered_here = offer_valid_q && (offer_q.slot == SlotW'($unsigned(s)));
    assign take_here = ing_rgt_read_take && offered_here;
    assign decision_here = decision_for_port && (cls_rgt_decision_c5.slot == SlotW'($unsigned(s)));

    always_ff @(posedge clk) begin
      if (fill) begin
        slot_request_q[s] <= incoming;
      end
    end

    always_ff @(posedge clk or negedge rst_unit_n) begin
      if (!rst_unit_n) begin
        slot_valid_q[s] <= 1'b0;
      end else if (fill || leave) begin
        slot_valid_q[s] <= fill;
      end
    end

    always_ff @(posedge clk or negedge rst_unit_n) begin
      if (!rst_unit_n) begin
        slot_armed_q[s] <= 1'b0;
      end else if (capture_here || leave) begin
        slot_armed_q[s] <= capture_here;
      end
    end

    // A held line that enters C0 hands its wait over to its new index. The
    // index was free, so a retire pulse on it belongs to the old line and must
    // not clear the new bit.
    always_ff @(posedge clk or negedge rst_unit_n) begin
      if (!rst_unit_n) begin
        slot_wait_q[s] <= '0;
      end else if (capture_here) begin
        slot_wait_q[s] <= capture_wait;
      end else if (slot_armed_q[s]) begin
        slot_wait_q[s] <= (slot_wait_q[s] & ~trk_rgt_retire) | (hold_moves ? take_onehot : '0);
      end
    end

    always_ff @(posedge clk or negedge rst_unit_n) begin
      if (!rst_unit_n) begin
        slot_hold_q[s] <= '0;
      end else if (capture_here) begin
        slot_hold_q[s] <= capture_hold;
      end else if (slot_armed_q[s]) begin
        slot_hold_q[s] <= slot_hold_q[s] & ~ing_rgt_take_held;
      end
    end

    always_ff @(posedge clk or negedge rst_unit_n) begin
      if (!rst_unit_n) begin
        slot_clear_q[s] <= 1'b0;
      end else begin
        slot_clear_q[s] <= slot_armed_q[s] && !leave && (slot_hold_q[s] == '0)
            && ((slot_wait_q[s] & ~trk_rgt_retire) == '0);
      end
    end

    // Line range
    // The capture registers hold the range in the cycle after the handshake,
    // and the entry keeps its own copy from then on.
    assign slot_range[s] = capture_here ? capture_range : slot_range_q[s];

    always_ff @(posedge clk) begin
      if (capture_here) begin
        slot_range_q[s] <= capture_range;
      end
    end

    // Eligibility, C0 entry and decision
    always_ff @(posedge clk or negedge rst_unit_n) begin
      if (!rst_unit_n) begin
        slot_eligible_q[s] <= 1'b0;
      end else if (fill) begin
        slot_eligible_q[s] <= rgs_rgt_read_hint;
      end
    end

    always_ff @(posedge clk or negedge rst_unit_n) begin
      if (!rst_unit_n) begin
        slot_sent_q[s] <= 1'b0;
      end else if (fill || take_here) begin
        slot_sent_q[s] <= !fill;
      end
    end

    always_ff @(posedge clk or negedge rst_unit_n) begin
      if (!rst_unit_n) begin
        slot_decided_q[s] <= 1'b0;
      end else if (fill || decision_here) begin
        slot_decided_q[s] <= !fill;
      end
    end

    always_ff @(posedge clk or negedge rst_unit_n) begin
      if (!rst_unit_n) begin
        slot_epoch_q[s] <= 1'b0;
      end else if (decision_here) begin
        slot_epoch_q[s] <= cls_rgt_decision_c5.epoch;
      end
    end

    // Shrink clear
    // A decision written in this cycle is checked on its way in, so a hint
    // decided in the commit cycle is gone once the shrink bit is seen.
    assign hint_in = decision_here ? cls_rgt_decision_c5.hint : slot_hint_q[s];
    assign epoch_in = decision_here ? cls_rgt_decision_c5.epoch : slot_epoch_q[s];
    assign hint_clears = rcf_rgt_shrink[hint_in.partition] && (epoch_in != rcf_rgt_active_bank);
    assign hint_next = hint_clears ? '0 : hint_in;

    always_ff @(posedge clk or negedge rst_unit_n) begin
      if (!rst_unit_n) begin
        slot_hint_q[s] <= '0;
      end else if (fill || decision_here || hint_clears) begin
        slot_hint_q[s] <= fill ? '0 : hint_next;
      end
    end

    assign slot_ready[s] = !slot_eligible_q[s] || slot_decided_q[s];
    assign offer_candidate[s] = slot_valid_q[s] && slot_eligible_q[s] && !slot_sent_q[s]
        && !offered_here;

    // Hint guard watch
    assign decided_next = slot_decided_q[s] || decision_here;

    always_ff @(posedge clk or negedge rst_unit_n) begin
      if (!rst_unit_n) begin
        watch_q[s] <= 1'b0;
      end else begin
        watch_q[s] <= fill ? rgs_rgt_read_hint : slot_valid_q[s] && !leave && slot_eligible_q[s]
            && (!decided_next || hint_next.valid);
      end
    end
  end

  // OFFER TO C0
  // The offer is always the oldest eligible entry not yet sent, so it stays
  // until it is taken, and the pick only searches the other entries. A new AR
  // is younger than every entry and is offered only when none is left.
  assign decision_for_port = cls_rgt_decision_c5.valid && (cls_rgt_decision_c5.port == PortNumber);

  always_comb begin
    for (int i = 0; i < AR_QUEUE_DEPTH; i++) begin
      logic [SlotW:0] position;

      position = {1'b0, read_slot_q} + (SlotW + 1)'(i);
      if (position >= (SlotW + 1)'(AR_QUEUE_DEPTH)) begin
        position -= (SlotW + 1)'(AR_QUEUE_DEPTH);
      end
      offer_rotated[i] = offer_candidate[position[SlotW-1:0]];
    end
  end

  always_comb begin
    offer_found = 1'b0;
    offer_distance = '0;
    for (int i = AR_QUEUE_DEPTH - 1; i >= 0; i--) begin
      if (offer_rotated[i]) begin
        offer_found = 1'b1;
        offer_distance = SlotW'($unsigned(i));
      end
    end
  end

  assign offer_pick_sum = {1'b0, read_slot_q} + {1'b0, offer_distance};
  assign offer_pick = (offer_pick_sum >= (SlotW + 1)'(AR_QUEUE_DEPTH))
      ? SlotW'(offer_pick_sum - (SlotW + 1)'(AR_QUEUE_DEPTH)) : offer_pick_sum[SlotW-1:0];
  assign offer_load = !offer_valid_q || ing_rgt_read_take;

  always_comb begin
    if (offer_found) begin
      offer_next = '{
          slot: offer_pick,
          line_addr: slot_request_q[offer_pick].addr[ADDR_W-1:LINE_OFFSET_W],
          arid: slot_request_q[offer_pick].id,
          user: slot_request_q[offer_pick].user,
          arprot: slot_request_q[offer_pick].prot,
          arcache: slot_request_q[offer_pick].cache
      };
    end else begin
      offer_next = '{
          slot: write_slot_q,
          line_addr: incoming.addr[ADDR_W-1:LINE_OFFSET_W],
          arid: incoming.id,
          user: incoming.user,
          arprot: incoming.prot,
          arcache: incoming.cache
      };
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      offer_valid_q <= 1'b0;
    end else if (offer_load) begin
      offer_valid_q <= offer_found || (ar_handshake && rgs_rgt_read_hint);
    end
  end

  always_ff @(posedge clk) begin
    if (offer_load) begin
      offer_q <= offer_next;
    end
  end

  // The span is taken from the offered entry's range behind the offer
  // register, to keep the ARADDR and ARSIZE logic out of the subtract. The
  // capture range is picked after the entry mux, not in front of each entry,
  // to keep the capture decode off the path.
  assign offer_capturing = capture_valid_q && (capture_slot_q == offer_q.slot);
  assign offer_first = offer_capturing ? lowest_line_q : slot_range_q[offer_q.slot].first;
  assign offer_last = offer_capturing ? highest_line_q : slot_range_q[offer_q.slot].last;

  assign rgt_ing_read_valid = offer_valid_q;
  assign rgt_ing_read = '{
          slot: offer_q.slot,
          line_addr: offer_q.line_addr,
          span: offer_last - offer_first,
          arid: offer_q.arid,
          user: offer_q.user,
          arprot: offer_q.arprot,
          arcache: offer_q.arcache
      };

  // HINT GUARD OUTPUTS
  assign rgt_hgd_watch = watch_q;
  assign rgt_hgd_range = slot_range;

  // MEMORY MASTER OUTPUTS
  assign rgt_mm_ar_id = slot_request_q[read_slot_q].id;
  assign rgt_mm_ar_addr = slot_request_q[read_slot_q].addr;
  assign rgt_mm_ar_len = slot_request_q[read_slot_q].len;
  assign rgt_mm_ar_size = slot_request_q[read_slot_q].size;
  assign rgt_mm_ar_burst = slot_request_q[read_slot_q].burst;
  assign rgt_mm_ar_lock = slot_request_q[read_slot_q].lock;
  assign rgt_mm_ar_cache = slot_request_q[read_slot_q].cache;
  assign rgt_mm_ar_prot = slot_request_q[read_slot_q].prot;

  // The stored hint is cleared a cycle after the shrink bit rises, so the
  // head's hint is masked here as well.
  assign head_hint = slot_hint_q[read_slot_q];
  assign head_hint_cleared = rcf_rgt_shrink[head_hint.partition]
      && (slot_epoch_q[read_slot_q] != rcf_rgt_active_bank);
  assign rgt_mm_ar_hint = head_hint_cleared ? '0 : head_hint;
  assign rgt_mm_ar_range = slot_range[read_slot_q];

endmodule
