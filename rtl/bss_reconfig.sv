// Active bank, shadow lock and shrink mask of the double-banked tables.
module bss_reconfig
  import bss_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      rgs_rcf_commit,
    input  bank_cfg_t [     NUM_BANKS-1:0]            rgs_rcf_bank_cfg,
    input  logic      [     NUM_BANKS-1:0][INDEX_W:0] trk_rcf_inflight_count,
    input  logic      [     NUM_BANKS-1:0]            cls_rcf_read_inflight,
    output logic                                      rcf_all_active_bank,
    output logic                                      rcf_all_shadow_locked,
    output logic                                      rcf_trk_commit,
    output logic      [NUM_PARTITIONS-1:0]            rcf_all_shrink,
    output logic                                      rcf_rgs_commit_done
);

  // UNIT RESET
  logic rst_unit_n;

  bss_reset_stage u_reset_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_unit_n(rst_unit_n)
  );

  logic active_bank_q;
  logic locked_q;
  logic commit_q;
  logic [NUM_PARTITIONS-1:0] shrink_q;
  logic commit;
  logic release_lock;
  logic [NUM_PARTITIONS-1:0] shrink_at_commit;

  // COMMIT AND RELEASE
  // A commit while locked is refused by the registers, and is dropped here as
  // well so a stray pulse cannot flip the bank under old-epoch lines.
  assign commit = rgs_rcf_commit && !locked_q;
  // An old-epoch AR between C1 and its decision reads the old tables too.
  assign release_lock = locked_q && (trk_rcf_inflight_count[!active_bank_q] == '0)
      && !cls_rcf_read_inflight[!active_bank_q];

  // SHRINK MASK
  // The bank being committed is the shadow bank, !active_bank_q.
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_shrink
    assign shrink_at_commit[p] =
        |(rgs_rcf_bank_cfg[active_bank_q].partitions[p].way_mask
          & ~rgs_rcf_bank_cfg[!active_bank_q].partitions[p].way_mask);
  end

  // STATE
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      active_bank_q <= 1'b0;
    end else if (commit) begin
      active_bank_q <= !active_bank_q;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      locked_q <= 1'b0;
    end else if (commit || release_lock) begin
      locked_q <= commit;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      shrink_q <= '0;
    end else if (commit || release_lock) begin
      shrink_q <= commit ? shrink_at_commit : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      commit_q <= 1'b0;
    end else begin
      commit_q <= commit;
    end
  end

  // OUTPUTS
  assign rcf_all_active_bank = active_bank_q;
  assign rcf_all_shadow_locked = locked_q;
  assign rcf_trk_commit = commit_q;
  assign rcf_all_shrink = shrink_q;
  assign rcf_rgs_commit_done = release_lock;

endmodule
