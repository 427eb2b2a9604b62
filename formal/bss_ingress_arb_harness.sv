// Formal harness for bss_ingress_arb with free beats, ARs, entries and active bank.
module bss_ingress_arb_harness
  import bss_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          rcf_ing_active_bank,
    input logic          [NUM_PORTS-1:0] ing_arb_beat_valid,
    input beat_t         [NUM_PORTS-1:0] ing_arb_beat,
    input buffer_word_t  [NUM_PORTS-1:0] ing_arb_word,
    input logic                          trk_ing_free_valid,
    input logic          [  INDEX_W-1:0] trk_ing_free_index,
    input logic          [NUM_PORTS-1:0] rgt_ing_read_valid,
    input read_request_t [NUM_PORTS-1:0] rgt_ing_read
);

  logic [NUM_PORTS-1:0] arb_ing_hold_empty;
  logic ing_all_take_valid_c0;
  logic [INDEX_W-1:0] ing_all_take_index_c0;
  logic [NUM_PORTS-1:0] ing_trk_accept_valid;
  line_t ing_all_line_c1;
  logic ing_dbuf_write_valid_c1;
  logic [INDEX_W-1:0] ing_dbuf_write_index_c1;
  buffer_word_t ing_dbuf_write_word_c1;
  logic [NUM_PORTS-1:0] ing_rgt_held_valid;
  logic [NUM_PORTS-1:0][LINE_ADDR_W-1:0] ing_rgt_held_line_addr;
  logic [NUM_PORTS-1:0] ing_rgt_take_held;
  logic [NUM_PORTS-1:0] ing_rgt_read_take;
  logic ing_cls_next_epoch;
  logic started_q = 1'b0;

  // RESET AT THE START
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // UNIT RESET
  // The ingress, tracker and read gates leave reset on the same edge as the
  // arbiter, a cycle after rst_n rises, so none of them offers anything
  // before the arbiter's reset ends.
  logic rst_unit_n;

  assign rst_unit_n = u_dut.rst_unit_n;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (!rst_unit_n) begin
      assume (ing_arb_beat_valid == '0 && !trk_ing_free_valid && rgt_ing_read_valid == '0);
    end
  end

  // INGRESS
  // A port raises WREADY only while its holding register is empty.
  always_comb begin
    assume ((ing_arb_beat_valid & ~arb_ing_hold_empty) == '0);
  end

  // TRACKER
  // The free index changes after the arbiter takes it.
  logic take_q;
  logic [INDEX_W-1:0] take_index_q;

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      take_q <= 1'b0;
    end else begin
      take_q <= ing_all_take_valid_c0;
    end
  end

  always_ff @(posedge clk) begin
    take_index_q <= ing_all_take_index_c0;
  end

  always_comb begin
    if (take_q && trk_ing_free_valid) begin
      assume (trk_ing_free_index != take_index_q);
    end
  end

  // INDUCTION INVARIANTS
  // The holding registers, their age order, the round-robin pointer, the read
  // pointer and the turn flag agree with the checker's shadow.
  logic shadow_wrong;

  always_comb begin
    shadow_wrong = u_dut.pointer_q != u_dut.u_bss_ingress_arb_formal_checker.u_shadow.pointer_q;
    shadow_wrong |= u_dut.read_pointer_q
        != u_dut.u_bss_ingress_arb_formal_checker.u_shadow.read_pointer_q;
    shadow_wrong |= u_dut.write_first_q
        != u_dut.u_bss_ingress_arb_formal_checker.u_shadow.read_last_q;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (u_dut.hold_valid_q[port]) begin
        shadow_wrong |= u_dut.hold_beat_q[port]
            != u_dut.u_bss_ingress_arb_formal_checker.u_shadow.held_beat_q[port];
        shadow_wrong |= u_dut.hold_word_q[port]
            != u_dut.u_bss_ingress_arb_formal_checker.u_shadow.held_word_q[port];
        shadow_wrong |= u_dut.hold_epoch_q[port]
            != u_dut.u_bss_ingress_arb_formal_checker.u_shadow.held_epoch_q[port];
      end
    end
    if (&u_dut.hold_valid_q) begin
      shadow_wrong |= u_dut.u_bss_ingress_arb_formal_checker.u_shadow.held_sequence_q[u_dut.older_q]
          != u_dut.u_bss_ingress_arb_formal_checker.u_shadow.enter_sequence_q;
    end
  end

  formal_shadow_invariant :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_wrong);

  // An AR passed over once lost to a write, which hands the turn to the ARs,
  // or to the other gate, which moves the read pointer to it. Two losses in
  // a row take both, and a third leaves the AR the only choice.
  formal_write_wait_invariant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_dut.u_bss_ingress_arb_formal_checker.write_passed_q || u_dut.write_first_q);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_wait
    logic [1:0] waited;
    logic wrong;

    assign waited = u_dut.u_bss_ingress_arb_formal_checker.g_port[port].read_waited_q;

    always_comb begin
      case (waited)
        2'd1: wrong = u_dut.write_first_q && u_dut.read_pointer_q != PORT_W'(port);
        2'd2: wrong = u_dut.read_pointer_q != PORT_W'(port);
        2'd3: wrong = u_dut.write_first_q || u_dut.read_pointer_q != PORT_W'(port);
        default: wrong = 1'b0;
      endcase
    end

    formal_read_wait_invariant :
    assert property (@(posedge clk) disable iff (!rst_n) !wrong);
  end

  // REACHED SCENARIOS
  formal_cover_both_held_port_1_older :
  cover property (@(posedge clk) disable iff (!rst_unit_n)
      ing_rgt_held_valid == 2'b11 && ing_rgt_take_held == 2'b10);

  formal_cover_same_cycle_pointer_at_port_1 :
  cover property (@(posedge clk) disable iff (!rst_unit_n)
      &ing_arb_beat_valid && trk_ing_free_valid
      && u_dut.u_bss_ingress_arb_formal_checker.u_shadow.pointer_q);

  formal_cover_held_enters_on_second_free_cycle :
  cover property (@(posedge clk) disable iff (!rst_unit_n)
      u_dut.u_bss_ingress_arb_formal_checker.g_port[1].free_passed_q == 2'd1
      && ing_rgt_take_held[1]);

  formal_cover_held_epoch_differs :
  cover property (@(posedge clk) disable iff (!rst_unit_n)
      ing_rgt_held_valid != '0 && ing_cls_next_epoch != rcf_ing_active_bank);

  formal_cover_read_beats_waiting_write :
  cover property (@(posedge clk) disable iff (!rst_unit_n)
      ing_rgt_read_take != '0 && ing_arb_beat_valid != '0 && trk_ing_free_valid);

  formal_cover_both_gates_pointer_at_1 :
  cover property (@(posedge clk) disable iff (!rst_unit_n)
      &rgt_ing_read_valid && ing_rgt_read_take == 2'b10);

  formal_cover_read_enters_on_fourth_cycle :
  cover property (@(posedge clk) disable iff (!rst_unit_n)
      u_dut.u_bss_ingress_arb_formal_checker.g_port[1].read_waited_q == 2'd3
      && ing_rgt_read_take[1]);

  formal_cover_write_enters_after_losing :
  cover property (@(posedge clk) disable iff (!rst_unit_n)
      u_dut.u_bss_ingress_arb_formal_checker.write_passed_q && ing_rgt_take_held != '0);

  formal_cover_read_takes_held_epoch :
  cover property (@(posedge clk) disable iff (!rst_unit_n)
      ing_rgt_read_take != '0 && ing_cls_next_epoch != rcf_ing_active_bank);

  bss_ingress_arb u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rcf_ing_active_bank    (rcf_ing_active_bank),
      .ing_arb_beat_valid     (ing_arb_beat_valid),
      .ing_arb_beat           (ing_arb_beat),
      .ing_arb_word           (ing_arb_word),
      .arb_ing_hold_empty     (arb_ing_hold_empty),
      .trk_ing_free_valid     (trk_ing_free_valid),
      .trk_ing_free_index     (trk_ing_free_index),
      .ing_all_take_valid_c0  (ing_all_take_valid_c0),
      .ing_all_take_index_c0  (ing_all_take_index_c0),
      .ing_trk_accept_valid   (ing_trk_accept_valid),
      .ing_all_line_c1        (ing_all_line_c1),
      .ing_dbuf_write_valid_c1(ing_dbuf_write_valid_c1),
      .ing_dbuf_write_index_c1(ing_dbuf_write_index_c1),
      .ing_dbuf_write_word_c1 (ing_dbuf_write_word_c1),
      .rgt_ing_read_valid     (rgt_ing_read_valid),
      .rgt_ing_read           (rgt_ing_read),
      .ing_rgt_read_take      (ing_rgt_read_take),
      .ing_rgt_held_valid     (ing_rgt_held_valid),
      .ing_rgt_held_line_addr (ing_rgt_held_line_addr),
      .ing_rgt_take_held      (ing_rgt_take_held),
      .ing_cls_next_epoch     (ing_cls_next_epoch)
  );

endmodule
