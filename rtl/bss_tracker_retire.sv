// Free index, retire report and response events of the write tracker.
module bss_tracker_retire
  import bss_pkg::*;
#(
    parameter  int ENTRIES  = NUM_ENTRIES,
    parameter  int SLICES   = NUM_SLICES,
    localparam int IndexW   = $clog2(ENTRIES),
    localparam int ChannelW = $clog2(SLICES + 1)
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION
    input  logic                take_valid_c0,
    input  logic                line_valid_c1,
    input  logic [  PORT_W-1:0] line_port_c1,
    input  logic [RECORD_W-1:0] line_record_c1,
    input  logic [   RID_W-1:0] line_rid_c1,
    input  logic [ ENTRIES-1:0] alloc_vector,    // entry written by the C1 line
    input  logic [ ENTRIES-1:0] free_vector,
    output logic                free_valid,
    output logic [  IndexW-1:0] free_index,

    // RETIREMENT
    input  logic          [ENTRIES-1:0] retired_vector,
    output logic          [ENTRIES-1:0] report_vector,   // reported and freed
    output retire_event_t [        1:0] retire,

    // ENTRY FIELDS FOR THE EVENTS
    input logic [ENTRIES-1:0][   ChannelW-1:0] entry_channel,
    input logic [ENTRIES-1:0][PARTITION_W-1:0] entry_partition,
    input logic [ENTRIES-1:0][LINE_ADDR_W-1:0] entry_line_addr,

    // RESPONSES AND REDIRECT
    input index_event_t [SLICES-1:0] sp_ack,
    input index_event_t [SLICES-1:0] sp_nack,
    input logic                      mm_b_valid,
    input logic         [IndexW-1:0] mm_b_index,
    input axi_resp_e                 mm_b_resp,
    input logic                      redirect_valid,
    input logic         [IndexW-1:0] redirect_index,

    // CREDITS, COUNTERS AND ERRORS
    output part_event_t   [SLICES-1:0] nack_credit,
    output credit_event_t              redirect_credit,
    output part_event_t   [SLICES-1:0] stash,
    output part_event_t   [SLICES-1:0] nack_fallback,
    output part_event_t                redirect_fallback,
    output err_event_t                 mem_error
);

  logic [ENTRIES-1:0][PORT_W-1:0] port_q;
  logic [ENTRIES-1:0][RECORD_W-1:0] record_q;
  logic [ENTRIES-1:0][RID_W-1:0] rid_q;
  axi_resp_e [ENTRIES-1:0] resp_q;  // B response of a memory write
  logic [ENTRIES-1:0] reserved_q;
  logic [ENTRIES-1:0] take_vector;
  logic [ENTRIES-1:0] free_onehot_q;
  logic [ENTRIES-1:0] free_available;
  logic [ENTRIES-1:0] free_available_taken;
  logic free_found;
  logic [IndexW-1:0] free_next;
  logic [ENTRIES-1:0] free_next_onehot;
  logic free_found_taken;
  logic [IndexW-1:0] free_next_taken;
  logic [ENTRIES-1:0] free_next_onehot_taken;
  logic [ENTRIES-1:0] retired_reversed;
  logic [ENTRIES-1:0] retire_low_onehot;
  logic [ENTRIES-1:0] retire_high_onehot;
  logic retire_low_found;
  logic [IndexW-1:0] retire_low_index;
  logic retire_high_found;
  logic [IndexW-1:0] retire_high_reversed;
  logic [IndexW-1:0] retire_high_index;

  // The retire report mirrors indexes by inversion.
  if ((ENTRIES < 4) || (ENTRIES != (1 << IndexW))) begin : g_entries_check
    $error("bss_tracker_retire needs ENTRIES to be a power of two, 4 or more");
  end

  // FREE INDEX
  // The index taken in this cycle stays reserved until its line is written,
  // so the next cycle always shows a different one.
  assign take_vector = take_valid_c0 ? free_onehot_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (take_valid_c0 || line_valid_c1) begin
      reserved_q <= (reserved_q | take_vector) & ~alloc_vector;
    end
  end

  // The take arrives late from the AXI handshake, so both outcomes are
  // searched and it only selects between them.
  assign free_available = free_vector & ~reserved_q;
  assign free_available_taken = free_available & ~free_onehot_q;

  bss_find_first #(
      .WIDTH(ENTRIES)
  ) u_free_select (
      .in_vector(free_available),
      .found    (free_found),
      .index    (free_next),
      .one_hot  (free_next_onehot)
  );

  bss_find_first #(
      .WIDTH(ENTRIES)
  ) u_free_select_taken (
      .in_vector(free_available_taken),
      .found    (free_found_taken),
      .index    (free_next_taken),
      .one_hot  (free_next_onehot_taken)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      free_index <= '0;
      free_onehot_q <= '0;
    end else if (take_valid_c0) begin
      free_valid <= free_found_taken;
      free_index <= free_next_taken;
      free_onehot_q <= free_next_onehot_taken;
    end else begin
      free_valid <= free_found;
      free_index <= free_next;
      free_onehot_q <= free_next_onehot;
    end
  end

  // BURST RECORD AND RESPONSE
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (alloc_vector[entry]) begin
        port_q[entry] <= line_port_c1;
        record_q[entry] <= line_record_c1;
        rid_q[entry] <= line_rid_c1;
        resp_q[entry] <= RESP_OKAY;
      end
      if (mm_b_valid && (mm_b_index == IndexW'(unsigned'(entry)))) begin
        resp_q[entry] <= mm_b_resp;
      end
    end
  end

  // RETIRE REPORT
  // The lowest and the highest retired entry are reported in one cycle.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      retired_reversed[entry] = retired_vector[ENTRIES-1-entry];
    end
  end

  bss_find_first #(
      .WIDTH(ENTRIES)
  ) u_retire_low (
      .in_vector(retired_vector),
      .found    (retire_low_found),
      .index    (retire_low_index),
      .one_hot  (retire_low_onehot)
  );

  bss_find_first #(
      .WIDTH(ENTRIES)
  ) u_retire_high (
      .in_vector(retired_reversed),
      .found    (retire_high_found),
      .index    (retire_high_reversed),
      .one_hot  (retire_high_onehot)
  );

  assign retire_high_index = ~retire_high_reversed;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      report_vector[entry] = retire_low_onehot[entry] || retire_high_onehot[ENTRIES-1-entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire <= '0;
    end else begin
      retire[0].valid  <= retire_low_found;
      retire[0].port   <= port_q[retire_low_index];
      retire[0].record <= record_q[retire_low_index];
      retire[0].resp   <= resp_q[retire_low_index];
      retire[1].valid  <= retire_high_found && (retire_high_index != retire_low_index);
      retire[1].port   <= port_q[retire_high_index];
      retire[1].record <= record_q[retire_high_index];
      retire[1].resp   <= resp_q[retire_high_index];
    end
  end

  // RESPONSE EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash <= '0;
      nack_credit <= '0;
      nack_fallback <= '0;
    end else begin
      for (int slice = 0; slice < SLICES; slice++) begin
        logic [IndexW-1:0] answered;
        answered = sp_ack[slice].valid ? sp_ack[slice].index[IndexW-1:0]
            : sp_nack[slice].index[IndexW-1:0];
        stash[slice].valid <= sp_ack[slice].valid;
        stash[slice].partition <= entry_partition[answered];
        nack_credit[slice].valid <= sp_nack[slice].valid;
        nack_credit[slice].partition <= entry_partition[answered];
        nack_fallback[slice].valid <= sp_nack[slice].valid;
        nack_fallback[slice].partition <= entry_partition[answered];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      redirect_credit   <= '0;
      redirect_fallback <= '0;
    end else begin
      redirect_credit.valid <= redirect_valid;
      redirect_credit.slice <= SLICE_W'(entry_channel[redirect_index]);
      redirect_credit.partition <= entry_partition[redirect_index];
      redirect_fallback.valid <= redirect_valid;
      redirect_fallback.partition <= entry_partition[redirect_index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_error <= '0;
    end else begin
      mem_error.valid <= mm_b_valid && ((mm_b_resp == RESP_SLVERR) || (mm_b_resp == RESP_DECERR));
      mem_error.cause <= ERR_MEM_WRITE;
      mem_error.port <= port_q[mm_b_index];
      mem_error.source <= rid_q[mm_b_index];
      mem_error.line_addr <= entry_line_addr[mm_b_index];
    end
  end

endmodule
