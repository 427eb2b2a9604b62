// Acceptance-order and AR turn shadow of the ingress arbiter, shared by its two checkers.
module bss_ingress_arb_shadow
  import bss_pkg::*;
#(
    parameter int SEQUENCE_W = 3
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           rcf_ing_active_bank,
    input  logic          [ NUM_PORTS-1:0]                 ing_arb_beat_valid,
    input  beat_t         [ NUM_PORTS-1:0]                 ing_arb_beat,
    input  buffer_word_t  [ NUM_PORTS-1:0]                 ing_arb_word,
    input  logic                                           trk_ing_free_valid,
    input  logic          [   INDEX_W-1:0]                 trk_ing_free_index,
    input  logic          [ NUM_PORTS-1:0]                 rgt_ing_read_valid,
    input  read_request_t [ NUM_PORTS-1:0]                 rgt_ing_read,
    output logic          [ NUM_PORTS-1:0]                 held_q,
    output logic          [ NUM_PORTS-1:0][SEQUENCE_W-1:0] held_sequence_q,
    output beat_t         [ NUM_PORTS-1:0]                 held_beat_q,
    output logic          [SEQUENCE_W-1:0]                 accept_sequence_q,
    output logic          [SEQUENCE_W-1:0]                 enter_sequence_q,
    output logic          [ NUM_PORTS-1:0]                 candidate_valid,
    output logic          [ NUM_PORTS-1:0]                 candidate_first,
    output logic                                           write_wants,
    output logic                                           enter_expected,
    output logic          [ NUM_PORTS-1:0]                 read_take_expected,
    output logic          [ NUM_PORTS-1:0]                 take_held_expected,
    output logic                                           next_epoch_expected,
    output logic                                           expect_valid_q,
    output logic                                           expect_read_q,
    output line_t                                          expect_line_q,
    output buffer_word_t                                   expect_word_q
);

  if (NUM_PORTS != 2) begin : g_two_ports
    $error("the arbiter shadow follows the two-port round-robin rule");
  end

  buffer_word_t [NUM_PORTS-1:0] held_word_q;
  logic [NUM_PORTS-1:0] held_epoch_q;
  logic pointer_q;
  logic read_pointer_q;  // gate that goes first when both offer
  logic read_last_q;  // an AR entered C0 more recently than a write

  // NEW LINES AND THEIR PLACE IN ACCEPTANCE ORDER
  // Of two lines accepted in one cycle, the pointer's port is earlier.
  logic [NUM_PORTS-1:0] accepted;
  logic [NUM_PORTS-1:0][SEQUENCE_W-1:0] new_sequence;
  logic [NUM_PORTS-1:0][SEQUENCE_W-1:0] candidate_sequence;
  logic [SEQUENCE_W-1:0] accepted_count;

  assign accepted = ing_arb_beat_valid & ~held_q;
  assign accepted_count = SEQUENCE_W'(accepted[0]) + SEQUENCE_W'(accepted[1]);

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      new_sequence[port] = accept_sequence_q;
      if (&accepted && pointer_q != PORT_W'(port)) begin
        new_sequence[port] = accept_sequence_q + 1'b1;
      end
      candidate_sequence[port] = held_q[port] ? held_sequence_q[port] : new_sequence[port];
    end
  end

  // CANDIDATES AND THE LINE THAT ENTERS C0
  // The next line to enter is the one whose sequence number is the count of
  // lines entered so far, which is acceptance order.
  beat_t [NUM_PORTS-1:0] candidate_beat;
  buffer_word_t [NUM_PORTS-1:0] candidate_word;
  logic [NUM_PORTS-1:0] candidate_epoch;
  logic [PORT_W-1:0] enter_port;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      candidate_valid[port] = held_q[port] || ing_arb_beat_valid[port];
      candidate_first[port] = candidate_valid[port] && candidate_sequence[port] == enter_sequence_q;
      candidate_beat[port] = held_q[port] ? held_beat_q[port] : ing_arb_beat[port];
      candidate_word[port] = held_q[port] ? held_word_q[port] : ing_arb_word[port];
      candidate_epoch[port] = held_q[port] ? held_epoch_q[port] : rcf_ing_active_bank;
    end
  end

  assign write_wants = trk_ing_free_valid && |candidate_valid;
  assign enter_port  = candidate_first[1];

  // AR AGAINST THE WRITE CANDIDATE
  // The kind that did not enter most recently goes first, and read_last_q
  // starts at 1 so that a write goes first after reset.
  logic read_offered;
  logic read_expected;
  logic [PORT_W-1:0] read_port;

  assign read_offered = |rgt_ing_read_valid;
  assign read_port = (&rgt_ing_read_valid) ? read_pointer_q : !rgt_ing_read_valid[0];
  assign read_expected = read_offered && (!write_wants || !read_last_q);
  assign enter_expected = write_wants && !read_expected;

  always_comb begin
    read_take_expected = '0;
    read_take_expected[read_port] = read_expected;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= 1'b0;
      read_last_q <= 1'b1;
    end else begin
      if (read_expected) begin
        read_pointer_q <= !read_port;
        read_last_q <= 1'b1;
      end else if (enter_expected) begin
        read_last_q <= 1'b0;
      end
    end
  end
  assign take_held_expected = enter_expected ? candidate_first & held_q : '0;

  // EPOCH FOR CLASSIFY
  always_comb begin
    next_epoch_expected = rcf_ing_active_bank;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (held_q[port] && held_sequence_q[port] == enter_sequence_q) begin
        next_epoch_expected = held_epoch_q[port];
      end
    end
  end

  // HOLDING REGISTERS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[port] <= 1'b0;
      end else begin
        held_q[port] <= candidate_valid[port] && !(enter_expected && candidate_first[port]);
      end
    end

    always_ff @(posedge clk) begin
      if (accepted[port]) begin
        held_sequence_q[port] <= new_sequence[port];
        held_beat_q[port] <= ing_arb_beat[port];
        held_word_q[port] <= ing_arb_word[port];
        held_epoch_q[port] <= rcf_ing_active_bank;
      end
    end
  end

  // ORDER COUNTERS AND POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_sequence_q <= '0;
      enter_sequence_q <= '0;
      pointer_q <= 1'b0;
    end else begin
      accept_sequence_q <= accept_sequence_q + accepted_count;
      enter_sequence_q  <= enter_sequence_q + SEQUENCE_W'(enter_expected);
      if (&ing_arb_beat_valid) begin
        pointer_q <= ~pointer_q;
      end
    end
  end

  // EXPECTED C1 LINE OR AR
  // An AR carries no index or record, so the checkers skip those fields.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= 1'b0;
      expect_read_q  <= 1'b0;
    end else begin
      expect_valid_q <= enter_expected;
      expect_read_q  <= read_expected;
    end
  end

  always_ff @(posedge clk) begin
    if (enter_expected) begin
      expect_line_q.valid <= 1'b1;
      expect_line_q.port <= enter_port;
      expect_line_q.index <= trk_ing_free_index;
      expect_line_q.record <= candidate_beat[enter_port].record;
      expect_line_q.epoch <= candidate_epoch[enter_port];
      expect_line_q.line_addr <= candidate_beat[enter_port].line_addr;
      expect_line_q.awid <= candidate_beat[enter_port].awid;
      expect_line_q.user <= candidate_beat[enter_port].user;
      expect_line_q.awprot <= candidate_beat[enter_port].awprot;
      expect_line_q.awcache <= candidate_beat[enter_port].awcache;
      expect_line_q.read <= 1'b0;
      expect_line_q.read_slot <= '0;
      expect_line_q.read_span <= '0;
      expect_word_q <= candidate_word[enter_port];
    end else if (read_expected) begin
      expect_line_q.valid <= 1'b0;
      expect_line_q.read <= 1'b1;
      expect_line_q.read_slot <= rgt_ing_read[read_port].slot;
      expect_line_q.read_span <= rgt_ing_read[read_port].span;
      expect_line_q.port <= read_port;
      expect_line_q.index <= '0;
      expect_line_q.record <= '0;
      expect_line_q.epoch <= next_epoch_expected;
      expect_line_q.line_addr <= rgt_ing_read[read_port].line_addr;
      expect_line_q.awid <= rgt_ing_read[read_port].arid;
      expect_line_q.user <= rgt_ing_read[read_port].user;
      expect_line_q.awprot <= rgt_ing_read[read_port].arprot;
      expect_line_q.awcache <= rgt_ing_read[read_port].arcache;
    end
  end

endmodule
