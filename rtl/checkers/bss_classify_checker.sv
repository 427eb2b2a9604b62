// Pipeline and decision assertions for bss_classify.
module bss_classify_checker
  import bss_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            line_valid_c1,
    input logic       [       INDEX_W-1:0] line_index_c1,
    input logic                            line_epoch_c1,
    input logic                            rcf_cls_shadow_locked,
    input logic                            rcf_cls_active_bank,
    input logic       [NUM_PARTITIONS-1:0] rcf_cls_shrink,
    input logic                            stash_c4,
    input logic                            epoch_c4,
    input logic       [   PARTITION_W-1:0] partition_c4,
    input decision_t                       cls_trk_decision_c5,
    input logic                            fallback_valid,
    input logic                            sideband_valid,
    input err_cause_e                      sideband_cause,
    input logic                            reserved_valid,
    input err_cause_e                      reserved_cause
);

  localparam int Depth = 4;  // C1 to C5

  logic [Depth-1:0] valid_q;
  logic [Depth-1:0][INDEX_W-1:0] index_q;
  logic [Depth-1:0] epoch_q;

  // LINE HISTORY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Depth-2:0], line_valid_c1};
    end
  end

  always_ff @(posedge clk) begin
    index_q <= {index_q[Depth-2:0], line_index_c1};
    epoch_q <= {epoch_q[Depth-2:0], line_epoch_c1};
  end

  // DECISION TIMING
  decision_five_cycles_after_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_trk_decision_c5.valid == valid_q[Depth-1])
  else
    $error(
        "decision valid %0b, line register valid four cycles earlier %0b",
        cls_trk_decision_c5.valid,
        valid_q[Depth-1]
    );

  decision_names_its_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_trk_decision_c5.valid |-> cls_trk_decision_c5.index == index_q[Depth-1]
      && cls_trk_decision_c5.epoch == epoch_q[Depth-1])
  else $error("decision for index %0d, expected %0d", cls_trk_decision_c5.index, index_q[Depth-1]);

  // DECISION CONTENT
  stash_has_ways :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_trk_decision_c5.valid && cls_trk_decision_c5.stash |-> cls_trk_decision_c5.way_mask != '0)
  else $error("stash decided with an empty way mask");

  no_stash_to_shrunk_partition :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_c4 && rcf_cls_shadow_locked && epoch_c4 != rcf_cls_active_bank
      |-> !rcf_cls_shrink[partition_c4])
  else $error("old-epoch stash decided for shrinking partition %0d", partition_c4);

  // EVENTS
  fallback_goes_to_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      fallback_valid |-> cls_trk_decision_c5.valid && !cls_trk_decision_c5.stash)
  else $error("fallback counted for a line that was stashed");

  errors_go_to_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      sideband_valid || reserved_valid
      |-> cls_trk_decision_c5.valid && !cls_trk_decision_c5.stash && !fallback_valid)
  else $error("error event on a line that was stashed or counted");

  one_error_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !(sideband_valid && reserved_valid))
  else $error("sideband and reserved-action events in one cycle");

  sideband_cause_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      sideband_valid |->
      sideband_cause inside {ERR_SIDEBAND_ST_RANGE, ERR_SIDEBAND_NO_TPH})
  else $error("sideband event with cause %0d", sideband_cause);

  reserved_cause_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved_valid |-> reserved_cause == ERR_RESERVED_ACTION)
  else $error("reserved-action event with cause %0d", reserved_cause);

  // KNOWN CONTROLS
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cls_trk_decision_c5.valid, fallback_valid, sideband_valid, reserved_valid}
  ))
  else $error("classify output valid is unknown");

  decision_known :
  assert property (@(posedge clk) disable iff (!rst_n) cls_trk_decision_c5.valid |-> !$isunknown(
      cls_trk_decision_c5
  ))
  else $error("decision has unknown fields");

endmodule
