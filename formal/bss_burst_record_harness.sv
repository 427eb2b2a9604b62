// Formal harness for bss_burst_record with a W channel and a tracker that retire only taken lines.
module bss_burst_record_harness
  import bss_pkg::*;
#(
    parameter int RECORDS = 8,
    parameter int MAX_PENDING = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          alloc_valid,
    input logic          [ AXI_ID_W-1:0] alloc_awid,
    input logic          [AXI_LEN_W-1:0] alloc_awlen,
    input logic                          beat_valid,
    input retire_event_t [          1:0] trk_ing_retire,
    input logic                          s_axi_bready
);

  localparam int CountW = 4;

  logic free_valid;
  logic [RECORD_W-1:0] free_index;
  logic s_axi_bvalid;
  logic [AXI_ID_W-1:0] s_axi_bid;
  logic [AXI_RESP_W-1:0] s_axi_bresp;
  logic started_q = 1'b0;

  // RESET AT THE START
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // SMALL BURSTS
  // Two IDs, one or two lines a burst, and at most MAX_PENDING records
  // waiting for their B.
  logic [CountW-1:0] pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + CountW'(alloc_valid) - CountW'(s_axi_bvalid && s_axi_bready);
    end
  end

  always_comb begin
    if (alloc_valid) begin
      assume (free_valid && int'(free_index) < RECORDS && alloc_awid < 2 && alloc_awlen < 2 && int'(pending_q) < MAX_PENDING);
    end
  end

  // W CHANNEL
  // A burst's first beat allocates its record, and its other beats follow
  // before the next burst starts.
  logic [AXI_LEN_W-1:0] beats_left_q;
  logic [ RECORD_W-1:0] open_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left_q  <= '0;
      open_record_q <= '0;
    end else if (alloc_valid) begin
      beats_left_q  <= alloc_awlen;
      open_record_q <= free_index;
    end else if (beat_valid) begin
      beats_left_q <= beats_left_q - 1'b1;
    end
  end

  always_comb begin
    if (alloc_valid) begin
      assume (beats_left_q == '0 && !beat_valid);
    end
    if (beat_valid) begin
      assume (beats_left_q != '0);
    end
  end

  // TRACKER
  // A line retires once, at the earliest in the cycle after its beat.
  logic [RECORDS-1:0][1:0] unretired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unretired_q <= '0;
    end else begin
      for (int r = 0; r < RECORDS; r++) begin
        unretired_q[r] <= unretired_q[r]
            + 2'((alloc_valid && free_index == RECORD_W'(r))
            || (beat_valid && open_record_q == RECORD_W'(r)))
            - 2'(trk_ing_retire[0].valid && trk_ing_retire[0].record == RECORD_W'(r))
            - 2'(trk_ing_retire[1].valid && trk_ing_retire[1].record == RECORD_W'(r));
      end
    end
  end

  always_comb begin
    if (trk_ing_retire[0].valid) begin
      assume (int'(trk_ing_retire[0].record) < RECORDS);
      assume (unretired_q[trk_ing_retire[0].record] != '0);
    end
    if (trk_ing_retire[1].valid) begin
      assume (int'(trk_ing_retire[1].record) < RECORDS);
      assume (unretired_q[trk_ing_retire[1].record] > 2'(trk_ing_retire[0].valid
          && trk_ing_retire[0].record == trk_ing_retire[1].record));
    end
    for (int e = 0; e < 2; e++) begin
      if (trk_ing_retire[e].valid) begin
        assume (trk_ing_retire[e].resp != RESP_EXOKAY);
      end
    end
  end

  // LINES OWED
  // Every record's count equals the lines still to retire, taken or not, so
  // a done record gets no retirement. This carries the induction.
  logic lines_wrong;

  always_comb begin
    lines_wrong = beats_left_q != '0 && (int'(open_record_q) >= RECORDS
        || !(u_dut.pending_q[open_record_q] || (u_dut.setup_valid_q
        && u_dut.setup_record_q == open_record_q)));
    for (int r = 0; r < RECORDS; r++) begin
      logic [BEAT_COUNT_W-1:0] owed;
      owed = BEAT_COUNT_W'(unretired_q[r])
          + ((beats_left_q != '0 && open_record_q == RECORD_W'(r)) ? BEAT_COUNT_W'(beats_left_q) : '0);
      lines_wrong |= owed > 2;
      if (u_dut.pending_q[r]) begin
        lines_wrong |= u_dut.lines_left_q[r] + 1'b1 != owed;
      end else if (u_dut.setup_valid_q && u_dut.setup_record_q == RECORD_W'(r)) begin
        lines_wrong |= BEAT_COUNT_W'(u_dut.setup_awlen_q) + 1'b1 != owed;
      end else begin
        lines_wrong |= owed != '0;
      end
    end
  end

  lines_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !lines_wrong);

  bss_burst_record #(
      .RECORDS(RECORDS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (alloc_valid),
      .alloc_awid    (alloc_awid),
      .alloc_awlen   (alloc_awlen),
      .free_valid    (free_valid),
      .free_index    (free_index),
      .trk_ing_retire(trk_ing_retire),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp)
  );

endmodule
