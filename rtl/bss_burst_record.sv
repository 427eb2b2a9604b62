// Burst records that collect line retirements and send B responses in AW order per ID.
module bss_burst_record
  import bss_pkg::*;
#(
    parameter int RECORDS = NUM_RECORDS  // fewer only in the formal proof
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION AT A BURST'S FIRST BEAT
    input  logic                 alloc_valid,
    input  logic [ AXI_ID_W-1:0] alloc_awid,
    input  logic [AXI_LEN_W-1:0] alloc_awlen,
    output logic                 free_valid,
    output logic [ RECORD_W-1:0] free_index,

    // RETIREMENTS
    input retire_event_t [1:0] trk_ing_retire,

    // B CHANNEL
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [AXI_RESP_W-1:0] s_axi_bresp
);

  localparam int IndexW = $clog2(RECORDS);

  // RECORD STATE
  logic [RECORDS-1:0] pending_q;  // allocated, B not yet accepted
  logic [RECORDS-1:0] waiting_q;  // allocated, not yet picked for B
  logic [RECORDS-1:0] unpicked;
  logic [RECORDS-1:0] done_q;  // every line retired
  logic [RECORDS-1:0] id_tail_q;  // youngest pending record of its AWID
  logic [RECORDS-1:0] pred_valid_q;  // an older record of the AWID still owes its B
  logic [RECORDS-1:0][RECORD_W-1:0] pred_index_q;
  logic [RECORDS-1:0][AXI_ID_W-1:0] awid_q;
  logic [RECORDS-1:0][BEAT_COUNT_W-1:0] lines_left_q;  // lines to retire minus one
  axi_resp_e [RECORDS-1:0] resp_q;

  // LINE COUNT LOAD
  logic load_valid_q;
  logic [RECORD_W-1:0] load_record_q;
  logic [AXI_LEN_W-1:0] load_awlen_q;

  // FREE RECORD PICK
  logic [RECORDS-1:0] free_onehot_q;
  logic [RECORDS-1:0] free_others;
  logic other_found;
  logic [IndexW-1:0] other_index;
  logic [RECORD_W-1:0] other_record;
  logic [RECORDS-1:0] other_onehot;

  // PREDECESSOR LOOKUP
  logic [RECORDS-1:0] tail_match;
  logic [RECORDS-1:0] link_match;
  logic pred_found;
  logic [RECORD_W-1:0] pred_index;

  // B PICK AND OUTPUT
  typedef struct packed {
    logic [RECORD_W-1:0] record;
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
  } b_entry_t;

  logic next_valid_q;
  logic next_load;
  logic [RECORDS-1:0] next_one_hot_q;  // record picked for the next B
  logic [RECORD_W-1:0] next_index_q;
  logic [AXI_ID_W-1:0] next_id;
  logic [AXI_RESP_W-1:0] next_resp;
  b_entry_t next_entry;
  logic b_queue_ready;
  b_entry_t b_entry;
  logic [RECORD_W-1:0] b_record;
  logic b_handshake;
  logic [RECORDS-1:0] b_eligible;
  logic [RECORDS-1:0] b_after_q;  // records after the last winner
  logic b_after_found;
  logic [IndexW-1:0] b_after_index;
  logic [RECORDS-1:0] b_after_onehot;
  logic [RECORDS-1:0] b_after_above;  // above the first record after the last winner
  logic [RECORDS-1:0] b_any_above;  // above the first eligible record
  logic [IndexW-1:0] b_any_index;
  logic [RECORDS-1:0] b_any_onehot;
  logic [RECORDS-1:0] b_grant;
  logic b_grant_valid;
  logic [IndexW-1:0] b_grant_index;
  logic [RECORD_W-1:0] b_grant_record;

  assign next_load = !next_valid_q || b_queue_ready;
  assign b_handshake = s_axi_bvalid && s_axi_bready;
  assign b_record = b_entry.record;

  // FREE RECORD PICK
  // The offered record stays put until it is taken. The next one is searched
  // among the other free records, so the late W handshake only steers a mux.
  assign free_others = ~pending_q & ~free_onehot_q;

  bss_find_first #(
      .WIDTH(RECORDS)
  ) u_free_pick (
      .in_vector(free_others),
      .found    (other_found),
      .index    (other_index),
      .one_hot  (other_onehot)
  );

  always_comb begin
    other_record = '0;
    other_record[IndexW-1:0] = other_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      free_index <= '0;
      free_onehot_q <= '0;
    end else if (alloc_valid || !free_valid) begin
      free_valid <= other_found;
      free_index <= other_record;
      free_onehot_q <= other_onehot;
    end
  end

  // LINE COUNT LOAD
  // The count is loaded a cycle after the allocation from registered copies,
  // which keeps the AW port off the 128 count registers. A retirement in
  // that cycle counts down from the loaded value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= alloc_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_record_q <= '0;
      load_awlen_q  <= '0;
    end else if (alloc_valid) begin
      load_record_q <= free_index;
      load_awlen_q  <= alloc_awlen;
    end
  end

  // PREDECESSOR LOOKUP
  // A new record is linked only to a tail that still waits for its pick. A
  // tail already picked goes out first anyway, because the pick and output
  // stages keep their order, and its release may already have passed.
  always_comb begin
    pred_index = '0;
    for (int r = 0; r < RECORDS; r++) begin
      tail_match[r] = pending_q[r] && id_tail_q[r] && (awid_q[r] == alloc_awid);
      link_match[r] = tail_match[r] && unpicked[r];
      pred_index |= link_match[r] ? RECORD_W'($unsigned(r)) : '0;
    end
  end

  assign pred_found = |link_match;

  // PER-RECORD UPDATE
  for (genvar r = 0; r < RECORDS; r++) begin : g_record
    logic allocate;
    logic load;
    logic retire_first;
    logic retire_second;
    logic [BEAT_COUNT_W-1:0] lines_base;
    logic [BEAT_COUNT_W-1:0] lines_next;
    axi_resp_e resp_first;
    axi_resp_e resp_second;

    assign allocate = alloc_valid && free_onehot_q[r];
    assign load = load_valid_q && (load_record_q == RECORD_W'($unsigned(r)));
    assign retire_first = trk_ing_retire[0].valid && (trk_ing_retire[0].record == RECORD_W'($unsigned(
        r
    )));
    assign retire_second = trk_ing_retire[1].valid && (trk_ing_retire[1].record == RECORD_W'($unsigned(
        r
    )));
    assign resp_first = retire_first ? trk_ing_retire[0].resp : RESP_OKAY;
    assign resp_second = retire_second ? trk_ing_retire[1].resp : RESP_OKAY;
    assign lines_base = load ? BEAT_COUNT_W'(load_awlen_q) : lines_left_q[r];
    assign lines_next = lines_base - BEAT_COUNT_W'(retire_first) - BEAT_COUNT_W'(retire_second);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[r] <= 1'b0;
      end else if (allocate || (b_handshake && b_record == RECORD_W'($unsigned(r)))) begin
        pending_q[r] <= allocate;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q[r] <= 1'b0;
      end else if (allocate || next_one_hot_q[r]) begin
        waiting_q[r] <= allocate;
      end
    end

    // The count runs down to all ones rather than zero, because it starts
    // from AWLEN.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lines_left_q[r] <= '0;
      end else if (load || retire_first || retire_second) begin
        lines_left_q[r] <= lines_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_q[r] <= 1'b0;
        resp_q[r] <= RESP_OKAY;
      end else if (allocate) begin
        done_q[r] <= 1'b0;
        resp_q[r] <= RESP_OKAY;
      end else if (load || retire_first || retire_second) begin
        done_q[r] <= (lines_next == '1);
        resp_q[r] <= worse_resp(resp_q[r], worse_resp(resp_first, resp_second));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        awid_q[r] <= '0;
      end else if (allocate) begin
        awid_q[r] <= alloc_awid;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        id_tail_q[r] <= 1'b0;
      end else if (allocate || (alloc_valid && tail_match[r])) begin
        id_tail_q[r] <= allocate;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pred_valid_q[r] <= 1'b0;
        pred_index_q[r] <= '0;
      end else if (allocate) begin
        pred_valid_q[r] <= pred_found;
        pred_index_q[r] <= pred_index;
      end else if (next_valid_q && pred_index_q[r] == next_index_q) begin
        // Released when the predecessor reaches the pick register
        pred_valid_q[r] <= 1'b0;
      end
    end
  end

  // B PICK
  // The pick is made a cycle ahead of the output stage and held one-hot, so
  // the ID and response mux starts from flops.
  assign unpicked   = waiting_q & ~next_one_hot_q;
  assign b_eligible = unpicked & done_q & ~pred_valid_q;

  // Round robin from two searches, one over the records after the last
  // winner and one over all of them.
  bss_find_first #(
      .WIDTH(RECORDS)
  ) u_b_pick_after (
      .in_vector(b_eligible & b_after_q),
      .found    (b_after_found),
      .index    (b_after_index),
      .one_hot  (b_after_onehot)
  );

  bss_find_first #(
      .WIDTH(RECORDS)
  ) u_b_pick_any (
      .in_vector(b_eligible),
      .found    (b_grant_valid),
      .index    (b_any_index),
      .one_hot  (b_any_onehot)
  );

  assign b_grant = b_after_found ? b_after_onehot : b_any_onehot;
  assign b_grant_index = b_after_found ? b_after_index : b_any_index;

  always_comb begin
    b_grant_record = '0;
    b_grant_record[IndexW-1:0] = b_grant_index;
  end

  // The next round starts above the winner. Both masks come from prefix ORs
  // of the search vectors, in parallel with the searches, so the winner
  // index is not on the path to b_after_q.
  always_comb begin
    b_after_above = {(b_eligible[RECORDS-2:0] & b_after_q[RECORDS-2:0]), 1'b0};
    b_any_above   = {b_eligible[RECORDS-2:0], 1'b0};
    for (int span = 1; span < RECORDS; span = span * 2) begin
      b_after_above = b_after_above | (b_after_above << span);
      b_any_above   = b_any_above | (b_any_above << span);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_after_q <= '1;
    end else if (next_load && b_grant_valid) begin
      b_after_q <= b_after_found ? b_after_above : b_any_above;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q   <= 1'b0;
      next_one_hot_q <= '0;
    end else if (next_load) begin
      next_valid_q   <= b_grant_valid;
      next_one_hot_q <= b_grant;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index_q <= '0;
    end else if (next_load && b_grant_valid) begin
      next_index_q <= b_grant_record;
    end
  end

  // B OUTPUT
  // The picked record is done, so its ID and response no longer change. The
  // skid buffer gives the pick stage a registered ready, which keeps BREADY
  // off the search and the round-robin pointer.
  always_comb begin
    next_id   = '0;
    next_resp = '0;
    for (int r = 0; r < RECORDS; r++) begin
      next_id |= next_one_hot_q[r] ? awid_q[r] : '0;
      next_resp |= next_one_hot_q[r] ? resp_q[r] : '0;
    end
  end

  assign next_entry = '{record: next_index_q, id: next_id, resp: axi_resp_e'(next_resp)};

  bss_skid #(
      .WIDTH($bits(b_entry_t))
  ) u_b_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (next_valid_q),
      .in_ready (b_queue_ready),
      .in_data  (next_entry),
      .out_valid(s_axi_bvalid),
      .out_ready(s_axi_bready),
      .out_data (b_entry)
  );

  assign s_axi_bid   = b_entry.id;
  assign s_axi_bresp = b_entry.resp;

endmodule
