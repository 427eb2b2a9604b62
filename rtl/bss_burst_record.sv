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

  // Lowest set bit as {found, index}, from a binary tree of multiplexers
  function automatic logic [IndexW:0] lowest_set(input logic [RECORDS-1:0] vector);
    logic [RECORDS-1:0] found;
    logic [RECORDS-1:0][IndexW-1:0] index;
    found = vector;
    index = '0;
    for (int level = 0; level < IndexW; level++) begin
      for (int node = 0; node < (RECORDS >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : (index[2*node+1] | IndexW'(1 << level));
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  // RECORD STATE
  logic [RECORDS-1:0] pending_q;  // set up, B not yet accepted
  logic [RECORDS-1:0] waiting_q;  // set up, not yet picked for B
  logic [RECORDS-1:0] done_q;  // every line retired
  logic [RECORDS-1:0] id_tail_q;  // youngest pending record of its AWID
  logic [RECORDS-1:0] blocked_q;  // an older record of the AWID is not yet picked
  logic [RECORDS-1:0][RECORD_W-1:0] pred_index_q;
  logic [RECORDS-1:0][AXI_ID_W-1:0] awid_q;
  logic [RECORDS-1:0][BEAT_COUNT_W-1:0] lines_left_q;  // lines to retire minus one
  axi_resp_e [RECORDS-1:0] resp_q;

  // RECORD SETUP
  logic setup_valid_q;
  logic [RECORD_W-1:0] setup_record_q;
  logic [AXI_ID_W-1:0] setup_awid_q;
  logic [AXI_LEN_W-1:0] setup_awlen_q;

  // FREE RECORD PICK
  logic [RECORDS-1:0] free_others;
  logic other_found;
  logic [IndexW-1:0] other_index;
  logic [RECORD_W-1:0] other_record;

  // PREDECESSOR LOOKUP
  logic [RECORDS-1:0] tail_match;
  logic [RECORDS-1:0] link_match;
  logic pred_found;
  logic [RECORD_W-1:0] pred_index;
  logic pred_picked;  // the predecessor found is picked in the setup cycle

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
  logic [IndexW-1:0] b_any_index;
  logic [RECORDS-1:0] b_grant;
  logic b_grant_valid;
  logic [IndexW-1:0] b_grant_index;
  logic [RECORD_W-1:0] b_grant_record;

  assign next_load = !next_valid_q || b_queue_ready;
  assign b_handshake = s_axi_bvalid && s_axi_bready;
  assign b_record = b_entry.record;

  // FREE RECORD PICK
  // The offered record stays put until it is taken, so the late W handshake
  // only loads eight flops. The next one is searched among the free records
  // other than the offered one and the one being set up. When the search
  // finds none, the record of a B accepted in this cycle is offered directly,
  // so it can be taken in the next cycle as a free record must.
  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      free_others[r] = !pending_q[r] && !(free_valid && free_index == RECORD_W'($unsigned(r))) &&
          !(setup_valid_q && setup_record_q == RECORD_W'($unsigned(r)));
    end
  end

  assign {other_found, other_index} = lowest_set(free_others);

  always_comb begin
    other_record = '0;
    other_record[IndexW-1:0] = other_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      free_index <= '0;
    end else if (alloc_valid || !free_valid) begin
      free_valid <= other_found || b_handshake;
      free_index <= other_found ? other_record : b_record;
    end
  end

  // RECORD SETUP
  // A record is set up in the cycle after its allocation, from registered
  // copies, which keeps the W handshake and the AW port off the 128 records
  // and the ID compare. It is not done before that cycle ends, so it is never
  // picked without its link. A retirement in that cycle counts down from the
  // loaded value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid_q <= 1'b0;
    end else begin
      setup_valid_q <= alloc_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_record_q <= '0;
      setup_awid_q   <= '0;
      setup_awlen_q  <= '0;
    end else if (alloc_valid) begin
      setup_record_q <= free_index;
      setup_awid_q   <= alloc_awid;
      setup_awlen_q  <= alloc_awlen;
    end
  end

  // PREDECESSOR LOOKUP
  // A new record is linked only to a tail that still waits for its pick. A
  // tail already picked goes out first anyway, because the pick and output
  // stages keep their order, and its release may already have passed. The
  // record being set up is not pending yet, so it never matches itself.
  always_comb begin
    pred_index = '0;
    for (int r = 0; r < RECORDS; r++) begin
      tail_match[r] = pending_q[r] && id_tail_q[r] && (awid_q[r] == setup_awid_q);
      link_match[r] = tail_match[r] && waiting_q[r];
      pred_index |= link_match[r] ? RECORD_W'($unsigned(r)) : '0;
    end
  end

  assign pred_found  = |link_match;
  assign pred_picked = next_load && b_grant_valid && (pred_index == b_grant_record);

  // PER-RECORD UPDATE
  for (genvar r = 0; r < RECORDS; r++) begin : g_record
    logic setup;
    logic granted;
    logic released;
    logic retire_first;
    logic retire_second;
    logic [BEAT_COUNT_W-1:0] lines_base;
    logic [BEAT_COUNT_W-1:0] lines_next;
    axi_resp_e resp_base;
    axi_resp_e resp_first;
    axi_resp_e resp_second;

    assign setup = setup_valid_q && (setup_record_q == RECORD_W'($unsigned(r)));
    assign granted = next_load && b_grant[r];
    assign retire_first = trk_ing_retire[0].valid && (trk_ing_retire[0].record == RECORD_W'($unsigned(
        r
    )));
    assign retire_second = trk_ing_retire[1].valid && (trk_ing_retire[1].record == RECORD_W'($unsigned(
        r
    )));
    assign resp_first = retire_first ? trk_ing_retire[0].resp : RESP_OKAY;
    assign resp_second = retire_second ? trk_ing_retire[1].resp : RESP_OKAY;
    assign lines_base = setup ? BEAT_COUNT_W'(setup_awlen_q) : lines_left_q[r];
    assign lines_next = lines_base - BEAT_COUNT_W'(retire_first) - BEAT_COUNT_W'(retire_second);
    assign resp_base = setup ? RESP_OKAY : resp_q[r];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[r] <= 1'b0;
      end else if (setup || (b_handshake && b_record == RECORD_W'($unsigned(r)))) begin
        pending_q[r] <= setup;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q[r] <= 1'b0;
      end else if (setup || granted) begin
        waiting_q[r] <= setup;
      end
    end

    // The count runs down to all ones rather than zero, because it starts
    // from AWLEN.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lines_left_q[r] <= '0;
        done_q[r] <= 1'b0;
        resp_q[r] <= RESP_OKAY;
      end else if (setup || retire_first || retire_second) begin
        lines_left_q[r] <= lines_next;
        done_q[r] <= (lines_next == '1);
        resp_q[r] <= worse_resp(resp_base, worse_resp(resp_first, resp_second));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        awid_q[r] <= '0;
      end else if (setup) begin
        awid_q[r] <= setup_awid_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        id_tail_q[r] <= 1'b0;
      end else if (setup || (setup_valid_q && tail_match[r])) begin
        id_tail_q[r] <= setup;
      end
    end

    // The record is unblocked as its predecessor is picked, so it can be
    // picked in the next cycle, while the predecessor leaves the pick
    // register on the same edge that loads it.
    assign released = next_load && b_grant_valid && (pred_index_q[r] == b_grant_record);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        blocked_q[r] <= 1'b0;
      end else if (setup) begin
        blocked_q[r] <= pred_found && !pred_picked;
      end else if (released) begin
        blocked_q[r] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pred_index_q[r] <= '0;
      end else if (setup) begin
        pred_index_q[r] <= pred_index;
      end
    end
  end

  // B PICK
  // The pick is made a cycle ahead of the output stage and held one-hot, so
  // the ID and response mux starts from flops.
  assign b_eligible = waiting_q & done_q & ~blocked_q;

  // Round robin from two searches, one over the records after the last
  // winner and one over all of them. The grant, the next mask and the
  // successor's release are all decoded from the winner index, so every
  // record reads the pick through one broadcast.
  assign {b_after_found, b_after_index} = lowest_set(b_eligible & b_after_q);
  assign {b_grant_valid, b_any_index} = lowest_set(b_eligible);
  assign b_grant_index = b_after_found ? b_after_index : b_any_index;

  always_comb begin
    b_grant_record = '0;
    b_grant_record[IndexW-1:0] = b_grant_index;
    for (int r = 0; r < RECORDS; r++) begin
      b_grant[r] = b_grant_valid && (b_grant_index == IndexW'(r));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_after_q <= '1;
    end else if (next_load && b_grant_valid) begin
      for (int r = 0; r < RECORDS; r++) begin
        b_after_q[r] <= IndexW'(r) > b_grant_index;
      end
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
