// Burst records that collect line retirements and send B responses in AW order per ID.
module bss_burst_record
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ALLOCATION AT A BURST'S FIRST BEAT
    input  logic                    alloc_valid,
    input  logic [    AXI_ID_W-1:0] alloc_awid,
    input  logic [BEAT_COUNT_W-1:0] alloc_line_count,
    output logic                    free_valid,
    output logic [    RECORD_W-1:0] free_index,

    // RETIREMENTS
    input retire_event_t [1:0] trk_ing_retire,

    // B CHANNEL
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [AXI_RESP_W-1:0] s_axi_bresp
);

  // RECORD STATE
  logic [NUM_RECORDS-1:0] pending_q;  // allocated, B not yet accepted
  logic [NUM_RECORDS-1:0] done_q;  // every line retired
  logic [NUM_RECORDS-1:0] id_tail_q;  // youngest pending record of its AWID
  logic [NUM_RECORDS-1:0] pred_valid_q;  // an older record of the AWID still owes its B
  logic [NUM_RECORDS-1:0][RECORD_W-1:0] pred_index_q;
  logic [NUM_RECORDS-1:0][AXI_ID_W-1:0] awid_q;
  logic [NUM_RECORDS-1:0][BEAT_COUNT_W-1:0] lines_left_q;
  axi_resp_e [NUM_RECORDS-1:0] resp_q;

  // FREE RECORD PICK
  logic [NUM_RECORDS-1:0] free_onehot_q;
  logic [NUM_RECORDS-1:0] free_others;
  logic other_found;
  logic [RECORD_W-1:0] other_index;
  logic [NUM_RECORDS-1:0] other_onehot;

  // PREDECESSOR LOOKUP
  logic [NUM_RECORDS-1:0] id_match;
  logic pred_found;
  logic [RECORD_W-1:0] pred_index;

  // B OUTPUT
  logic b_valid_q;
  logic [RECORD_W-1:0] b_record_q;
  logic [AXI_ID_W-1:0] b_id_q;
  axi_resp_e b_resp_q;
  logic b_handshake;
  logic b_load;
  logic [NUM_RECORDS-1:0] b_release;  // record whose B is accepted this cycle
  logic [NUM_RECORDS-1:0] b_holding_q;  // record in the B output stage, one-hot
  logic [NUM_RECORDS-1:0] b_eligible;
  logic [NUM_RECORDS-1:0] b_after_q;  // records after the last winner
  logic b_after_found;
  logic [RECORD_W-1:0] b_after_index;
  logic [NUM_RECORDS-1:0] b_after_onehot;
  logic [NUM_RECORDS-1:0] b_after_above;  // above the first record after the last winner
  logic [NUM_RECORDS-1:0] b_any_above;  // above the first eligible record
  logic [RECORD_W-1:0] b_any_index;
  logic [NUM_RECORDS-1:0] b_any_onehot;
  logic [NUM_RECORDS-1:0] b_grant;
  logic b_grant_valid;
  logic [RECORD_W-1:0] b_grant_index;
  logic [AXI_ID_W-1:0] b_grant_id;
  logic [AXI_RESP_W-1:0] b_grant_resp;

  assign b_handshake = b_valid_q && s_axi_bready;
  assign b_load = !b_valid_q || s_axi_bready;

  assign b_release = b_holding_q & {NUM_RECORDS{s_axi_bready}};

  // FREE RECORD PICK
  // The offered record stays put until it is taken. The next one is searched
  // among the other free records, so the late W handshake only steers a mux.
  assign free_others = ~pending_q & ~free_onehot_q;

  bss_find_first #(
      .WIDTH(NUM_RECORDS)
  ) u_free_pick (
      .in_vector(free_others),
      .found    (other_found),
      .index    (other_index),
      .one_hot  (other_onehot)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      free_index <= '0;
      free_onehot_q <= '0;
    end else if (alloc_valid || !free_valid) begin
      free_valid <= other_found;
      free_index <= other_index;
      free_onehot_q <= other_onehot;
    end
  end

  // PREDECESSOR LOOKUP
  // A tail whose B is accepted in the allocation cycle is not linked, because
  // its release would never reach the new record.
  always_comb begin
    pred_index = '0;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      id_match[r] = pending_q[r] && id_tail_q[r] && !b_release[r] && (awid_q[r] == alloc_awid);
      pred_index |= id_match[r] ? RECORD_W'($unsigned(r)) : '0;
    end
  end

  assign pred_found = |id_match;

  // PER-RECORD UPDATE
  for (genvar r = 0; r < NUM_RECORDS; r++) begin : g_record
    logic allocate;
    logic retire_first;
    logic retire_second;
    logic [BEAT_COUNT_W-1:0] lines_next;
    axi_resp_e resp_first;
    axi_resp_e resp_second;

    assign allocate = alloc_valid && free_onehot_q[r];
    assign retire_first = trk_ing_retire[0].valid && (trk_ing_retire[0].record == RECORD_W'($unsigned(
        r
    )));
    assign retire_second = trk_ing_retire[1].valid && (trk_ing_retire[1].record == RECORD_W'($unsigned(
        r
    )));
    assign resp_first = retire_first ? trk_ing_retire[0].resp : RESP_OKAY;
    assign resp_second = retire_second ? trk_ing_retire[1].resp : RESP_OKAY;
    assign lines_next = lines_left_q[r] - BEAT_COUNT_W'(retire_first) - BEAT_COUNT_W'(retire_second);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[r] <= 1'b0;
      end else if (allocate || b_release[r]) begin
        pending_q[r] <= allocate;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lines_left_q[r] <= '0;
        done_q[r] <= 1'b0;
        resp_q[r] <= RESP_OKAY;
      end else if (allocate) begin
        lines_left_q[r] <= alloc_line_count;
        done_q[r] <= 1'b0;
        resp_q[r] <= RESP_OKAY;
      end else if (retire_first || retire_second) begin
        lines_left_q[r] <= lines_next;
        done_q[r] <= (lines_next == '0);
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
      end else if (allocate || (alloc_valid && id_match[r])) begin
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
      end else if (b_handshake && pred_index_q[r] == b_record_q) begin
        pred_valid_q[r] <= 1'b0;
      end
    end
  end

  // B PICK
  assign b_eligible = pending_q & done_q & ~pred_valid_q & ~b_holding_q;

  // Round robin from two searches, one over the records after the last
  // winner and one over all of them.
  bss_find_first #(
      .WIDTH(NUM_RECORDS)
  ) u_b_pick_after (
      .in_vector(b_eligible & b_after_q),
      .found    (b_after_found),
      .index    (b_after_index),
      .one_hot  (b_after_onehot)
  );

  bss_find_first #(
      .WIDTH(NUM_RECORDS)
  ) u_b_pick_any (
      .in_vector(b_eligible),
      .found    (b_grant_valid),
      .index    (b_any_index),
      .one_hot  (b_any_onehot)
  );

  assign b_grant = b_after_found ? b_after_onehot : b_any_onehot;
  assign b_grant_index = b_after_found ? b_after_index : b_any_index;

  // The next round starts above the winner. Both masks come from prefix ORs
  // of the search vectors, in parallel with the searches, so the winner
  // index is not on the path to b_after_q.
  always_comb begin
    b_after_above = {(b_eligible[NUM_RECORDS-2:0] & b_after_q[NUM_RECORDS-2:0]), 1'b0};
    b_any_above   = {b_eligible[NUM_RECORDS-2:0], 1'b0};
    for (int span = 1; span < NUM_RECORDS; span = span * 2) begin
      b_after_above = b_after_above | (b_after_above << span);
      b_any_above   = b_any_above | (b_any_above << span);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_after_q <= '1;
    end else if (b_load && b_grant_valid) begin
      b_after_q <= b_after_found ? b_after_above : b_any_above;
    end
  end

  always_comb begin
    b_grant_id   = '0;
    b_grant_resp = '0;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      b_grant_id |= b_grant[r] ? awid_q[r] : '0;
      b_grant_resp |= b_grant[r] ? resp_q[r] : '0;
    end
  end

  // B OUTPUT STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q   <= 1'b0;
      b_holding_q <= '0;
    end else if (b_load) begin
      b_valid_q   <= b_grant_valid;
      b_holding_q <= b_grant;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_record_q <= '0;
      b_id_q <= '0;
      b_resp_q <= RESP_OKAY;
    end else if (b_load && b_grant_valid) begin
      b_record_q <= b_grant_index;
      b_id_q <= b_grant_id;
      b_resp_q <= axi_resp_e'(b_grant_resp);
    end
  end

  assign s_axi_bvalid = b_valid_q;
  assign s_axi_bid = b_id_q;
  assign s_axi_bresp = b_resp_q;

endmodule
