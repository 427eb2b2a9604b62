// Entry order, AR turn and holding-register bounds of bss_ingress_arb, proved formally.
module bss_ingress_arb_formal_checker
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

  // SHADOW CONSISTENCY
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

  formal_shadow_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_sequence_q - enter_sequence_q == held_count && held_sequences_in_range
      && !(&held_q && held_sequence_q[0] == held_sequence_q[1])
      && (candidate_valid == '0 || candidate_first == 2'b01 || candidate_first == 2'b10));

  // C0 ENTRY
  formal_take_needs_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ing_all_take_valid_c0 || trk_ing_free_valid);

  formal_take_when_line_waits :
  assert property (@(posedge clk) disable iff (!rst_n) ing_all_take_valid_c0 == enter_expected);

  formal_take_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ing_all_take_valid_c0 || ing_all_take_index_c0 == trk_ing_free_index);

  formal_take_held :
  assert property (@(posedge clk) disable iff (!rst_n) ing_rgt_take_held == take_held_expected);

  // ACCEPTANCE ORDER, EXACTLY ONCE, OWN FIELDS AND WORD
  formal_line_c1_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_all_line_c1.valid == expect_valid_q && ing_dbuf_write_valid_c1 == expect_valid_q);

  formal_line_c1_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !expect_valid_q || ing_all_line_c1.port == expect_line_q.port);

  formal_line_c1_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      !expect_valid_q || ing_all_line_c1 == expect_line_q);

  formal_dbuf_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !expect_valid_q || (ing_dbuf_write_index_c1 == expect_line_q.index
      && ing_dbuf_write_word_c1 == expect_word_q));

  // HOLDING REGISTERS
  formal_hold_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_ing_hold_empty == ~held_q && ing_rgt_held_valid == held_q);

  formal_no_beat_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) (ing_arb_beat_valid & held_q) == '0);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    formal_held_line_addr :
    assert property (@(posedge clk) disable iff (!rst_n)
        !held_q[port] || ing_rgt_held_line_addr[port] == held_beat_q[port].line_addr);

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

    formal_held_enters_by_second_free_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(ing_rgt_held_valid[port] && trk_ing_free_valid && ing_rgt_read_take == '0
        && free_passed_q != '0) || ing_rgt_take_held[port]);

    // A held line that has let a free entry pass is the oldest one left.
    formal_passed_line_is_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_passed_q == '0
        || (free_passed_q == 2'd1 && held_q[port] && held_sequence_q[port] == enter_sequence_q));

    // Count the cycles that this gate's AR has been offered without entering.
    logic [1:0] read_waited_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_waited_q <= '0;
      end else if (!rgt_ing_read_valid[port] || ing_rgt_read_take[port]) begin
        read_waited_q <= '0;
      end else if (read_waited_q != 2'd3) begin
        read_waited_q <= read_waited_q + 1'b1;
      end
    end

    formal_read_enters_by_fourth_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rgt_ing_read_valid[port] && read_waited_q == 2'd3) || ing_rgt_read_take[port]);
  end

  // WRITE ALTERNATION BOUND
  logic write_passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_passed_q <= 1'b0;
    end else begin
      write_passed_q <= write_wants && !ing_all_take_valid_c0;
    end
  end

  formal_write_enters_by_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_passed_q && write_wants) || ing_all_take_valid_c0);

  // AR ENTRY, ONCE PER TAKE AND WITHOUT A TRACKER ENTRY
  formal_read_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (ing_rgt_read_take & ~rgt_ing_read_valid) == '0);

  formal_read_take :
  assert property (@(posedge clk) disable iff (!rst_n) ing_rgt_read_take == read_take_expected);

  formal_read_takes_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_rgt_read_take == '0 || (ing_rgt_read_take != '1 && !ing_all_take_valid_c0));

  formal_line_c1_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_all_line_c1.read == expect_read_q
      && !(ing_all_line_c1.read && (ing_all_line_c1.valid || ing_dbuf_write_valid_c1)));

  formal_line_c1_read_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      !expect_read_q || {ing_all_line_c1.read_slot, ing_all_line_c1.read_span, ing_all_line_c1.port,
      ing_all_line_c1.epoch, ing_all_line_c1.line_addr, ing_all_line_c1.awid, ing_all_line_c1.user,
      ing_all_line_c1.awprot, ing_all_line_c1.awcache}
      == {expect_line_q.read_slot, expect_line_q.read_span, expect_line_q.port,
      expect_line_q.epoch, expect_line_q.line_addr, expect_line_q.awid, expect_line_q.user,
      expect_line_q.awprot, expect_line_q.awcache});

  // CLASSIFY AND TRACKER OUTPUTS
  formal_next_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cls_next_epoch == next_epoch_expected);

  formal_accept_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ing_trk_accept_valid == ing_arb_beat_valid);

endmodule
