// Entry order, AR turn, holding register and C1 line assertions for bss_ingress_arb.
module bss_ingress_arb_checker
  import bss_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           rcf_ing_active_bank,
    input logic          [NUM_PORTS-1:0]                  ing_arb_beat_valid,
    input beat_t         [NUM_PORTS-1:0]                  ing_arb_beat,
    input buffer_word_t  [NUM_PORTS-1:0]                  ing_arb_word,
    input logic          [NUM_PORTS-1:0]                  arb_ing_hold_empty,
    input logic                                           trk_ing_free_valid,
    input logic          [  INDEX_W-1:0]                  trk_ing_free_index,
    input logic                                           ing_all_take_valid_c0,
    input logic          [  INDEX_W-1:0]                  ing_all_take_index_c0,
    input logic          [NUM_PORTS-1:0]                  ing_trk_accept_valid,
    input line_t                                          ing_all_line_c1,
    input logic                                           ing_dbuf_write_valid_c1,
    input logic          [  INDEX_W-1:0]                  ing_dbuf_write_index_c1,
    input buffer_word_t                                   ing_dbuf_write_word_c1,
    input logic          [NUM_PORTS-1:0]                  rgt_ing_read_valid,
    input read_request_t [NUM_PORTS-1:0]                  rgt_ing_read,
    input logic          [NUM_PORTS-1:0]                  ing_rgt_read_take,
    input logic          [NUM_PORTS-1:0]                  ing_rgt_held_valid,
    input logic          [NUM_PORTS-1:0][LINE_ADDR_W-1:0] ing_rgt_held_line_addr,
    input logic          [NUM_PORTS-1:0]                  ing_rgt_take_held,
    input logic                                           ing_cls_next_epoch
);

  localparam int SequenceW = 3;

  // SHADOW OF ACCEPTANCE ORDER
  logic [NUM_PORTS-1:0] held_q;
  logic [NUM_PORTS-1:0][SequenceW-1:0] held_sequence_q;
  beat_t [NUM_PORTS-1:0] held_beat_q;
  logic [SequenceW-1:0] accept_sequence_q;
  logic [SequenceW-1:0] enter_sequence_q;
  logic [NUM_PORTS-1:0] candidate_valid;
  logic [NUM_PORTS-1:0] candidate_first;
  logic write_wants;
  logic enter_expected;
  logic [NUM_PORTS-1:0] read_take_expected;
  logic [NUM_PORTS-1:0] take_held_expected;
  logic next_epoch_expected;
  logic expect_valid_q;
  logic expect_read_q;
  line_t expect_line_q;
  buffer_word_t expect_word_q;

  bss_ingress_arb_shadow #(
      .SEQUENCE_W(SequenceW)
  ) u_shadow (
      .clk                (clk),
      .rst_n              (rst_n),
      .rcf_ing_active_bank(rcf_ing_active_bank),
      .ing_arb_beat_valid (ing_arb_beat_valid),
      .ing_arb_beat       (ing_arb_beat),
      .ing_arb_word       (ing_arb_word),
      .trk_ing_free_valid (trk_ing_free_valid),
      .trk_ing_free_index (trk_ing_free_index),
      .rgt_ing_read_valid (rgt_ing_read_valid),
      .rgt_ing_read       (rgt_ing_read),
      .held_q             (held_q),
      .held_sequence_q    (held_sequence_q),
      .held_beat_q        (held_beat_q),
      .accept_sequence_q  (accept_sequence_q),
      .enter_sequence_q   (enter_sequence_q),
      .candidate_valid    (candidate_valid),
      .candidate_first    (candidate_first),
      .write_wants        (write_wants),
      .enter_expected     (enter_expected),
      .read_take_expected (read_take_expected),
      .take_held_expected (take_held_expected),
      .next_epoch_expected(next_epoch_expected),
      .expect_valid_q     (expect_valid_q),
      .expect_read_q      (expect_read_q),
      .expect_line_q      (expect_line_q),
      .expect_word_q      (expect_word_q)
  );

  // C0 ENTRY
  take_needs_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) ing_all_take_valid_c0 |-> trk_ing_free_valid)
  else $error("line entered C0 with no free tracker entry");

  take_when_line_waits :
  assert property (@(posedge clk) disable iff (!rst_n) ing_all_take_valid_c0 == enter_expected)
  else $error("C0 take %b, expected %b", $sampled(ing_all_take_valid_c0), $sampled(enter_expected));

  take_index_is_free_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_all_take_valid_c0 |-> ing_all_take_index_c0 == trk_ing_free_index)
  else $error("take index %0d is not the free index", $sampled(ing_all_take_index_c0));

  take_held_names_port :
  assert property (@(posedge clk) disable iff (!rst_n) ing_rgt_take_held == take_held_expected)
  else
    $error("take_held %b, expected %b", $sampled(ing_rgt_take_held), $sampled(take_held_expected));

  one_first_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) |candidate_valid |-> $onehot(
      candidate_first
  ))
  else $error("shadow first lines %b", $sampled(candidate_first));

  // Lines waiting for C0 hold the sequence numbers just past the entered ones.
  logic [SequenceW-1:0] held_count;
  logic held_sequences_in_range;

  always_comb begin
    held_count = '0;
    held_sequences_in_range = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      held_count += SequenceW'(held_q[port]);
      if (held_q[port] && held_sequence_q[port] - enter_sequence_q >= SequenceW'(NUM_PORTS)) begin
        held_sequences_in_range = 1'b0;
      end
    end
  end

  shadow_counts_held_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_sequence_q - enter_sequence_q == held_count && held_sequences_in_range
      && !(&held_q && held_sequence_q[0] == held_sequence_q[1]))
  else $error("shadow sequence numbers out of step");

  // C1 LINE AGAINST THE SHADOW
  line_c1_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ing_all_line_c1.valid == expect_valid_q)
  else $error("C1 line valid is %b", $sampled(ing_all_line_c1.valid));

  line_c1_in_acceptance_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid_q |-> ing_all_line_c1.port == expect_line_q.port)
  else $error("C1 line from port %0d out of acceptance order", $sampled(ing_all_line_c1.port));

  line_c1_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid_q |-> ing_all_line_c1.index == expect_line_q.index)
  else $error("C1 line index %0d is not the taken index", $sampled(ing_all_line_c1.index));

  line_c1_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid_q |-> ing_all_line_c1.epoch == expect_line_q.epoch)
  else $error("C1 line epoch %b is not its acceptance bank", $sampled(ing_all_line_c1.epoch));

  line_c1_beat_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid_q |-> ing_all_line_c1 == expect_line_q)
  else $error("C1 line %h, expected %h", $sampled(ing_all_line_c1), $sampled(expect_line_q));

  dbuf_write_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ing_dbuf_write_valid_c1 == expect_valid_q)
  else $error("data buffer write valid is %b", $sampled(ing_dbuf_write_valid_c1));

  dbuf_write_slot_and_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid_q |-> ing_dbuf_write_index_c1 == expect_line_q.index
      && ing_dbuf_write_word_c1 == expect_word_q)
  else $error("data buffer write at %0d is not the line's", $sampled(ing_dbuf_write_index_c1));

  // HOLDING REGISTERS
  hold_empty_matches :
  assert property (@(posedge clk) disable iff (!rst_n) arb_ing_hold_empty == ~held_q)
  else $error("hold_empty %b, shadow holds %b", $sampled(arb_ing_hold_empty), $sampled(held_q));

  held_valid_matches :
  assert property (@(posedge clk) disable iff (!rst_n) ing_rgt_held_valid == held_q)
  else $error("held_valid %b, shadow holds %b", $sampled(ing_rgt_held_valid), $sampled(held_q));

  no_beat_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ing_arb_beat_valid & ~arb_ing_hold_empty) == '0)
  else $error("W handshake on a port that holds a line, beats %b", $sampled(ing_arb_beat_valid));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    held_line_addr_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_q[port] |-> ing_rgt_held_line_addr[port] == held_beat_q[port].line_addr)
    else $error("port %0d held line address %h", port, $sampled(ing_rgt_held_line_addr[port]));

    // Count the cycles with a free entry, and no AR entering, that the held
    // line has let pass.
    logic [1:0] free_passed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_passed_q <= '0;
      end else if (!ing_rgt_held_valid[port] || ing_rgt_take_held[port]) begin
        free_passed_q <= '0;
      end else if (trk_ing_free_valid && ing_rgt_read_take == '0 && free_passed_q != 2'd2) begin
        free_passed_q <= free_passed_q + 1'b1;
      end
    end

    held_enters_by_second_free_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_rgt_held_valid[port] && trk_ing_free_valid && ing_rgt_read_take == '0
        && free_passed_q != '0 |-> ing_rgt_take_held[port])
    else $error("port %0d held line passed a second free entry", port);

    // AR ALTERNATION BOUND
    read_enters_by_fourth_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rgt_ing_read_valid[port] && !ing_rgt_read_take[port]) [* 3] ##1 rgt_ing_read_valid[port]
        |-> ing_rgt_read_take[port])
    else $error("gate %0d AR offered for a fourth cycle without entering", port);
  end

  // WRITE ALTERNATION BOUND
  write_enters_by_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_wants && !ing_all_take_valid_c0 ##1 write_wants |-> ing_all_take_valid_c0)
  else $error("write candidate passed over in two cycles in a row");

  // AR ENTRY
  read_take_only_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (ing_rgt_read_take & ~rgt_ing_read_valid) == '0)
  else $error("AR take %b without an offer", $sampled(ing_rgt_read_take));

  read_take_matches :
  assert property (@(posedge clk) disable iff (!rst_n) ing_rgt_read_take == read_take_expected)
  else $error("AR take %b, expected %b", $sampled(ing_rgt_read_take), $sampled(read_take_expected));

  read_takes_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n) ing_rgt_read_take != '0 |-> $onehot(
      ing_rgt_read_take
  ) && !ing_all_take_valid_c0)
  else $error("AR take %b beside a tracker take", $sampled(ing_rgt_read_take));

  line_c1_read :
  assert property (@(posedge clk) disable iff (!rst_n) ing_all_line_c1.read == expect_read_q)
  else $error("C1 read is %b", $sampled(ing_all_line_c1.read));

  line_c1_read_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_all_line_c1.read |-> !ing_all_line_c1.valid && !ing_dbuf_write_valid_c1)
  else $error("C1 AR marked as a write line");

  line_c1_read_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_read_q |-> {ing_all_line_c1.read_slot, ing_all_line_c1.read_span, ing_all_line_c1.port,
      ing_all_line_c1.epoch, ing_all_line_c1.line_addr, ing_all_line_c1.awid, ing_all_line_c1.user,
      ing_all_line_c1.awprot, ing_all_line_c1.awcache}
      == {expect_line_q.read_slot, expect_line_q.read_span, expect_line_q.port,
      expect_line_q.epoch, expect_line_q.line_addr, expect_line_q.awid, expect_line_q.user,
      expect_line_q.awprot, expect_line_q.awcache})
  else $error("C1 AR %p, expected %p", $sampled(ing_all_line_c1), $sampled(expect_line_q));

  // CLASSIFY AND TRACKER OUTPUTS
  next_epoch_matches :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cls_next_epoch == next_epoch_expected)
  else
    $error(
        "next epoch %b, expected %b", $sampled(ing_cls_next_epoch), $sampled(next_epoch_expected)
    );

  accept_valid_matches :
  assert property (@(posedge clk) disable iff (!rst_n) ing_trk_accept_valid == ing_arb_beat_valid)
  else
    $error(
        "accept_valid %b, beats %b", $sampled(ing_trk_accept_valid), $sampled(ing_arb_beat_valid)
    );

  // KNOWN CONTROLS
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        ing_arb_beat_valid,
        rgt_ing_read_valid,
        ing_rgt_read_take,
        trk_ing_free_valid,
        ing_all_take_valid_c0,
        ing_rgt_take_held,
        ing_rgt_held_valid,
        arb_ing_hold_empty,
        ing_all_line_c1.valid,
        ing_all_line_c1.read,
        ing_dbuf_write_valid_c1
      }
  ))
  else $error("arbiter control is unknown");

endmodule
