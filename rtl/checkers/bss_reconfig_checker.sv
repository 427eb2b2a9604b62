// Commit, lock and shrink assertions for bss_reconfig.
module bss_reconfig_checker
  import bss_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 rgs_rcf_commit,
    input logic [     NUM_BANKS-1:0][INDEX_W:0] trk_rcf_inflight_count,
    input logic [     NUM_BANKS-1:0]            cls_rcf_read_inflight,
    input logic                                 rcf_all_active_bank,
    input logic                                 rcf_all_shadow_locked,
    input logic                                 rcf_trk_commit,
    input logic [NUM_PARTITIONS-1:0]            rcf_all_shrink,
    input logic                                 rcf_rgs_commit_done
);

  logic armed_q;
  logic commit_q;
  logic done_q;
  logic locked_q;
  logic active_bank_q;
  logic [NUM_PARTITIONS-1:0] shrink_q;
  logic old_bank_empty;

  assign old_bank_empty = (trk_rcf_inflight_count[!rcf_all_active_bank] == '0)
      && !cls_rcf_read_inflight[!rcf_all_active_bank];

  // PREVIOUS CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    commit_q <= rgs_rcf_commit;
    done_q <= rcf_rgs_commit_done;
    locked_q <= rcf_all_shadow_locked;
    active_bank_q <= rcf_all_active_bank;
    shrink_q <= rcf_all_shrink;
  end

  // COMMIT
  commit_only_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) rgs_rcf_commit |-> !rcf_all_shadow_locked)
  else $error("commit while the shadow bank is locked");

  bank_flips_only_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q |-> (rcf_all_active_bank != active_bank_q) == commit_q)
  else $error("active bank changed without a commit, or a commit did not flip it");

  locked_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && commit_q |-> rcf_all_shadow_locked)
  else $error("shadow bank not locked after a commit");

  tracker_commit_follows :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> rcf_trk_commit == commit_q)
  else $error("rcf_trk_commit is not the commit delayed by one cycle");

  // RELEASE
  done_when_old_bank_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcf_rgs_commit_done == (rcf_all_shadow_locked && old_bank_empty))
  else $error("commit done disagrees with the lock, the old-bank count and the old-epoch reads");

  lock_clears_only_on_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && locked_q && !rcf_all_shadow_locked |-> done_q)
  else $error("lock cleared without commit done");

  // SHRINK
  shrink_only_while_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rcf_all_shadow_locked |-> rcf_all_shrink == '0)
  else $error("shrink mask set while unlocked");

  shrink_held_while_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && locked_q && rcf_all_shadow_locked |-> rcf_all_shrink == shrink_q)
  else $error("shrink mask changed while locked");

  // KNOWN OUTPUTS
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        rcf_all_active_bank,
        rcf_all_shadow_locked,
        rcf_trk_commit,
        rcf_all_shrink,
        rcf_rgs_commit_done
      }
  ))
  else $error("reconfiguration output is unknown");

endmodule
