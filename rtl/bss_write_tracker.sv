// Write tracker that holds every line from acceptance until it has landed, in order.
module bss_write_tracker
  import bss_pkg::*;
#(
    parameter int ENTRIES = NUM_ENTRIES,
    parameter int SLICES = NUM_SLICES,
    parameter int SLICE_LIMIT = SLICE_OUTSTANDING,  // picks outstanding per slice port
    parameter int MEM_LIMIT = MEM_OUTSTANDING,  // picks outstanding on memory
    localparam int IndexW = $clog2(ENTRIES),
    localparam int Channels = SLICES + 1,
    localparam int ChannelW = $clog2(Channels)
) (
    input logic clk,
    input logic rst_n,

    // INGRESS
    input  logic                          ing_trk_take_valid_c0,
    input  logic          [NUM_PORTS-1:0] ing_trk_accept_valid,
    // The read fields of the C1 line belong to classify.
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_t                         ing_trk_line_c1,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          trk_ing_free_valid,
    output logic          [   IndexW-1:0] trk_ing_free_index,
    output retire_event_t [          1:0] trk_ing_retire,

    // CLASSIFY
    input decision_t cls_trk_decision_c5,

    // RECONFIGURATION
    input  logic                                rcf_trk_active_bank,
    input  logic                                rcf_trk_shadow_locked,
    input  logic                                rcf_trk_commit,
    input  logic [NUM_PARTITIONS-1:0]           rcf_trk_shrink,
    output logic [     NUM_BANKS-1:0][IndexW:0] trk_rcf_inflight_count,

    // EGRESS
    input  logic  [SLICES-1:0] sp_trk_ready,
    input  logic               mm_trk_ready,
    output logic               trk_dbuf_read_valid_c6,
    output logic  [IndexW-1:0] trk_dbuf_read_index_c6,
    output logic  [SLICES-1:0] trk_sp_pick_valid_c7,
    output logic               trk_mm_pick_valid_c7,
    output pick_t              trk_all_pick_c7,

    // RESPONSES
    input index_event_t [SLICES-1:0] sp_trk_ack,
    input index_event_t [SLICES-1:0] sp_trk_nack,
    input logic                      mm_trk_b_valid,
    input logic         [IndexW-1:0] mm_trk_b_index,
    input axi_resp_e                 mm_trk_b_resp,

    // CREDITS, COUNTERS AND ERRORS
    output part_event_t   [SLICES-1:0] trk_cls_nack_credit,
    output credit_event_t              trk_cls_redirect_credit,
    output part_event_t   [SLICES-1:0] trk_rgs_stash,
    output part_event_t   [SLICES-1:0] trk_rgs_nack_fallback,
    output part_event_t                trk_rgs_redirect_fallback,
    output err_event_t                 trk_evt_mem,

    // READ GATE
    output logic [ENTRIES-1:0]                  trk_rgt_pending,
    output logic [ENTRIES-1:0]                  trk_rgt_retire,
    output logic [ENTRIES-1:0][LINE_ADDR_W-1:0] trk_rgt_line_addr
);

  // UNIT RESET
  logic rst_unit_n;

  bss_reset_stage u_reset_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_unit_n(rst_unit_n)
  );

  localparam logic [ChannelW-1:0] MemChannel = ChannelW'(SLICES);
  localparam int FinalLevels = $clog2(SLICES);
  localparam int FinalW = $clog2(SLICES + 2);
  localparam int AcceptW = $clog2(NUM_PORTS + 1);

  // The retire report mirrors indexes by inversion, so ENTRIES must be a
  // power of two.
  if ((ENTRIES < 4) || (ENTRIES != (1 << IndexW))) begin : g_entries_check
    $error("bss_write_tracker needs ENTRIES to be a power of two, 4 or more");
  end
  if (SLICES < 2) begin : g_slices_check
    $error("bss_write_tracker needs SLICES of at least 2");
  end

  // Held lines count before they take an entry, so the count must reach
  // every entry plus one held line per port.
  if ((ENTRIES + NUM_PORTS) >= (1 << (IndexW + 1))) begin : g_count_check
    $error("bss_write_tracker in-flight count is too narrow for the held lines");
  end

  typedef struct packed {
    logic                   epoch;
    logic [PARTITION_W-1:0] partition;
  } entry_info_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [AXI_PROT_W-1:0]  awprot;
    logic [AXI_CACHE_W-1:0] awcache;
  } line_payload_t;

  typedef struct packed {
    logic [PARTITION_W-1:0] partition;
    logic [WAY_W-1:0]       way_mask;
  } decision_payload_t;

  // ENTRY STATE
  entry_state_e [ENTRIES-1:0] state_q;
  entry_state_e [ENTRIES-1:0] state_d;
  logic [ENTRIES-1:0][ChannelW-1:0] channel_q;
  logic [ENTRIES-1:0][ChannelW-1:0] channel_d;
  entry_info_t [ENTRIES-1:0] info_q;
  logic [ENTRIES-1:0] old_q;  // old epoch while the old bank is locked
  logic [ENTRIES-1:0] old_d;
  logic [ENTRIES-1:0] blocked_q;  // old-epoch stash of a shrunk partition or drained port
  logic [ENTRIES-1:0] blocked_d;
  logic [ENTRIES-1:0] blocked_seen_q;  // blocked_q of the last cycle

  // ENTRY VECTORS
  logic [ENTRIES-1:0] free_vector;
  logic [ENTRIES-1:0] pending_vector;
  logic [ENTRIES-1:0] parked_vector;
  logic [ENTRIES-1:0] listed_vector;
  logic [ENTRIES-1:0] placed_vector;
  logic [ENTRIES-1:0] placed_mem_vector;
  logic [ENTRIES-1:0] retired_vector;
  logic [ENTRIES-1:0] stash_vector;
  logic [ENTRIES-1:0] ready_vector;
  logic [ENTRIES-1:0] follow_vector;
  logic [ENTRIES-1:0] elsewhere_vector;
  logic [ENTRIES-1:0] hold_vector;
  logic [ENTRIES-1:0] park_hold;  // held, or blocked by a shrink or a drain
  logic [ENTRIES-1:0] park_hold_next;
  logic [ENTRIES-1:0] pred_left_next;
  logic decision_hold;
  logic settle_hold;
  logic [IndexW-1:0] settle_index;
  logic [ENTRIES-1:0][LINE_ADDR_W-1:0] line_addr;

  // EVENT VECTORS
  logic [ENTRIES-1:0] ack_vector;
  logic [ENTRIES-1:0] nack_vector;
  logic [ENTRIES-1:0] nack_next;
  logic [ENTRIES-1:0] b_vector;
  logic [ENTRIES-1:0] land_vector;
  logic [NUM_BANKS-1:0][SLICES:0] final_bank;  // paths made final per bank, memory last
  logic [NUM_BANKS-1:0][IndexW:0] final_count;
  logic [NUM_BANKS-1:0][IndexW:0] final_count_q;
  logic [AcceptW-1:0] accept_count;
  logic [NUM_BANKS-1:0][NUM_PORTS:0][IndexW:0] count_next;  // by number of lines accepted
  logic [ENTRIES-1:0] epoch_vector;
  logic mem_head_epoch;
  logic mem_pick_epoch_q;  // epoch of the memory write delivered in this cycle
  logic [SLICES-1:0] drained_q;  // port NACKed while the old bank is locked
  logic [(1<<ChannelW)-1:0] drained_channel;
  logic decision_drained;
  logic [ENTRIES-1:0] leave_vector;
  logic [Channels-1:0] parked_lists;  // head went back to parking in the last cycle
  logic [ENTRIES-1:0] park_q;
  logic [ENTRIES-1:0] memory_vector;
  logic [ENTRIES-1:0] alloc_vector;
  logic [ENTRIES-1:0] report_vector;
  logic [ENTRIES-1:0] unpark_vector;
  logic [ENTRIES-1:0] redirect_vector;
  logic [ENTRIES-1:0] issue_vector;
  logic [ENTRIES-1:0] join_mem_vector;
  logic unpark_join_mem;
  logic [ENTRIES-1:0] head_vector;
  logic [ENTRIES-1:0] park_vector;
  logic [IndexW-1:0] line_index_c1;
  logic [SLICES-1:0][IndexW-1:0] ack_index;
  logic [SLICES-1:0][IndexW-1:0] nack_index;

  // LINK FROM THE CAM
  logic link_valid_c2;
  logic [IndexW-1:0] link_index_c2;
  logic [1:0] link_pred_valid_c2;
  logic [1:0][IndexW-1:0] link_pred_index_c2;
  logic [1:0] link_pred_mem_c2;

  // DECISION
  // Classify has a fixed latency, so the entry of every decision is known
  // from C2 on. Its index is carried here from the CAM link, and the index
  // in the decision is left to the checker, which compares the two.
  /* verilator lint_off UNUSEDSIGNAL */
  decision_t decision;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ChannelW-1:0] decision_channel;
  logic [IndexW-1:0] index_c3_q;
  logic [IndexW-1:0] index_c4_q;
  logic [IndexW-1:0] decision_index_q;
  logic [ENTRIES-1:0] decision_onehot_q;
  logic [ENTRIES-1:0] decision_onehot_d;
  logic decision_shrunk;

  // JOINS, PICK AND REDIRECT
  logic unpark_valid;
  logic unpark_ready;
  logic [IndexW-1:0] unpark_index;
  logic [ChannelW-1:0] unpark_channel;
  logic [Channels-1:0] unpark_lists;
  logic redirect_valid;
  logic [IndexW-1:0] redirect_index;
  logic pick_valid;
  logic [IndexW-1:0] pick_index;
  logic [Channels-1:0] pick_grant;
  logic [IndexW-1:0] pick_index_q;
  logic [SLICES-1:0] slice_done;

  // PICK PAYLOAD
  line_payload_t line_payload_c1;
  line_payload_t line_payload_c7;
  decision_payload_t decision_payload_c5;
  decision_payload_t decision_payload_c7;

  // ENTRY FIELDS
  logic [ENTRIES-1:0][PARTITION_W-1:0] entry_partition;

  // ENTRY VECTORS
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      free_vector[entry] = state_q[entry] == ENTRY_FREE;
      parked_vector[entry] = state_q[entry] == ENTRY_PARKED;
      listed_vector[entry] = state_q[entry] == ENTRY_LISTED;
      retired_vector[entry] = state_q[entry] == ENTRY_RETIRED;
      placed_vector[entry] = (state_q[entry] == ENTRY_LISTED) || (state_q[entry] == ENTRY_ISSUED);
      pending_vector[entry] = !free_vector[entry] && !retired_vector[entry];
      placed_mem_vector[entry] = placed_vector[entry] && (channel_q[entry] == MemChannel);
      stash_vector[entry] = channel_q[entry] != MemChannel;
    end
  end

  // RESPONSE EVENTS
  // NACKs are applied a cycle after the port reports them. The port stays
  // paused for two cycles after its last NACK event, so its next pick still
  // sees every NACK applied. They are decoded before the register, which
  // keeps the decode off the hold bits of the next cycle.
  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      ack_index[slice]  = sp_trk_ack[slice].index[IndexW-1:0];
      nack_index[slice] = sp_trk_nack[slice].index[IndexW-1:0];
    end
  end

  always_comb begin
    nack_next = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      if (sp_trk_nack[slice].valid) begin
        nack_next[nack_index[slice]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      nack_vector <= '0;
    end else begin
      nack_vector <= nack_next;
    end
  end

  always_comb begin
    ack_vector = '0;
    b_vector   = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      if (sp_trk_ack[slice].valid) begin
        ack_vector[ack_index[slice]] = 1'b1;
      end
      slice_done[slice] = sp_trk_ack[slice].valid || sp_trk_nack[slice].valid;
    end
    if (mm_trk_b_valid) begin
      b_vector[mm_trk_b_index] = 1'b1;
    end
  end

  assign land_vector = ack_vector | b_vector;

  // A head that goes back to parking leaves its channel as a NACKed entry
  // does, and its listed successors must not issue ahead of it.
  // Parking is seen a cycle late, which keeps the head decode off the links.
  // Its successors still look placed in that cycle, so the scheduler skips
  // the next pick of that list and no parked entry joins it then.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      park_q <= '0;
    end else begin
      park_q <= park_vector;
    end
  end

  assign leave_vector = nack_vector | park_q;
  assign memory_vector = nack_vector | redirect_vector;

  // HAZARD CAM
  assign decision = cls_trk_decision_c5;
  assign decision_channel = decision.stash ? ChannelW'(decision.slice) : MemChannel;

  assign join_mem_vector = (decision.valid && (decision_channel == MemChannel))
      ? decision_onehot_q : '0;
  assign unpark_join_mem = unpark_valid && (unpark_channel == MemChannel);

  assign line_index_c1 = ing_trk_line_c1.index[IndexW-1:0];

  bss_hazard_cam #(
      .ENTRIES(ENTRIES)
  ) u_hazard_cam (
      .clk               (clk),
      .rst_n             (rst_unit_n),
      .line_valid_c1     (ing_trk_line_c1.valid),
      .line_index_c1     (line_index_c1),
      .line_port_c1      (ing_trk_line_c1.port),
      .line_awid_c1      (ing_trk_line_c1.awid),
      .line_addr_c1      (ing_trk_line_c1.line_addr),
      .entry_pending     (pending_vector),
      .entry_land        (land_vector),
      .entry_placed_mem  (placed_mem_vector),
      .entry_join_mem    (join_mem_vector),
      .unpark_join_mem   (unpark_join_mem),
      .unpark_index      (unpark_index),
      .entry_line_addr   (line_addr),
      .link_valid_c2     (link_valid_c2),
      .link_index_c2     (link_index_c2),
      .link_pred_valid_c2(link_pred_valid_c2),
      .link_pred_index_c2(link_pred_index_c2),
      .link_pred_mem_c2  (link_pred_mem_c2)
  );

  // DECISION INDEX
  always_comb begin
    decision_onehot_d = '0;
    decision_onehot_d[index_c4_q] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      index_c3_q <= '0;
      index_c4_q <= '0;
      decision_index_q <= '0;
      decision_onehot_q <= '0;
    end else begin
      index_c3_q <= link_index_c2;
      index_c4_q <= index_c3_q;
      decision_index_q <= index_c4_q;
      decision_onehot_q <= decision_onehot_d;
    end
  end

  assign decision_shrunk = rcf_trk_shrink[decision.partition];

  // PREDECESSOR LINKS
  bss_tracker_links #(
      .ENTRIES(ENTRIES),
      .SLICES (SLICES)
  ) u_links (
      .clk               (clk),
      .rst_n             (rst_unit_n),
      .link_valid_c2     (link_valid_c2),
      .link_index_c2     (link_index_c2),
      .link_pred_valid_c2(link_pred_valid_c2),
      .link_pred_index_c2(link_pred_index_c2),
      .link_pred_mem_c2  (link_pred_mem_c2),
      .decision_valid    (decision.valid),
      .decision_channel  (decision_channel),
      .decision_index    (decision_index_q),
      .decision_onehot   (decision_onehot_q),
      .index_c4          (index_c4_q),
      .parked_vector     (parked_vector),
      .listed_vector     (listed_vector),
      .placed_vector     (placed_vector),
      .channel_q         (channel_q),
      .channel_d         (channel_d),
      .land_vector       (land_vector),
      .leave_vector      (leave_vector),
      .memory_vector     (memory_vector),
      .unpark_valid      (unpark_valid),
      .unpark_index      (unpark_index),
      .unpark_channel    (unpark_channel),
      .ready_vector      (ready_vector),
      .follow_vector     (follow_vector),
      .elsewhere_vector  (elsewhere_vector),
      .hold_vector       (hold_vector),
      .pred_left_next    (pred_left_next),
      .decision_hold     (decision_hold),
      .settle_hold       (settle_hold),
      .settle_index      (settle_index)
  );

  // UNPARK AND REDIRECT
  bss_tracker_redirect #(
      .ENTRIES(ENTRIES),
      .SLICES (SLICES)
  ) u_redirect (
      .clk             (clk),
      .rst_n           (rst_unit_n),
      .parked_vector   (parked_vector),
      .stash_vector    (stash_vector),
      .channel_d       (channel_d),
      .ready_vector    (ready_vector),
      .follow_vector   (follow_vector),
      .elsewhere_vector(elsewhere_vector),
      .old_vector      (old_q),
      .blocked_vector  (blocked_q),
      .parked_lists    (parked_lists),
      .unpark_valid    (unpark_valid),
      .unpark_index    (unpark_index),
      .unpark_channel  (unpark_channel),
      .unpark_vector   (unpark_vector),
      .unpark_ready    (unpark_ready),
      .unpark_lists    (unpark_lists),
      .redirect_valid  (redirect_valid),
      .redirect_index  (redirect_index),
      .redirect_vector (redirect_vector)
  );
  // EGRESS
  // The shrink flags are registered, so they are first seen the cycle after
  // the commit pulse. Slices get no pick in the pulse cycle itself. The
  // scheduler registers the flags of its list heads from their next values.
  // A blocked head is sent back to parking as a held one is, and is
  // redirected from there. The blocked part of its hold is taken a cycle
  // late, which keeps the late blocked_d off the head flags, and the blocked
  // flag itself stops the pick in the meantime.
  assign park_hold = hold_vector | blocked_seen_q;
  assign park_hold_next = pred_left_next | blocked_q;

  bss_egress_sched #(
      .ENTRIES    (ENTRIES),
      .SLICES     (SLICES),
      .SLICE_LIMIT(SLICE_LIMIT),
      .MEM_LIMIT  (MEM_LIMIT)
  ) u_egress_sched (
      .clk               (clk),
      .rst_n             (rst_unit_n),
      .entry_hold        (park_hold),
      .entry_hold_next   (park_hold_next),
      .join_hold_next    (decision_hold),
      .settle_hold_next  (settle_hold),
      .settle_index      (settle_index),
      .entry_blocked_next(blocked_d),
      .entry_old_next    (old_d),
      .unpark_valid      (unpark_valid),
      .unpark_ready      (unpark_ready),
      .unpark_index      (unpark_index),
      .unpark_channel    (unpark_channel),
      .unpark_lists      (unpark_lists),
      .join_valid        (decision.valid),
      .join_index        (decision_index_q),
      .join_channel      (decision_channel),
      .sp_ready          (sp_trk_ready),
      .mm_ready          (mm_trk_ready),
      .slice_stop        (rcf_trk_commit),
      .slice_done        (slice_done),
      .mem_done          (mm_trk_b_valid),
      .pick_valid        (pick_valid),
      .pick_index        (pick_index),
      .pick_grant        (pick_grant),
      .head_vector       (head_vector),
      .park_vector       (park_vector),
      .parked_lists      (parked_lists)
  );

  // A picked entry turns ISSUED in the delivery cycle, from the registered
  // pick, which keeps the grant off the entry state. It has left its list
  // head by then and cannot be answered before the port has it.
  always_comb begin
    issue_vector = '0;
    issue_vector[pick_index_q] = |trk_sp_pick_valid_c7 || trk_mm_pick_valid_c7;
  end

  // ALLOCATION VECTOR
  always_comb begin
    alloc_vector = '0;
    alloc_vector[line_index_c1] = ing_trk_line_c1.valid;
  end

  // STATE UPDATE
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic is_decision;

      state_d[entry] = state_q[entry];
      channel_d[entry] = channel_q[entry];
      is_decision = decision.valid && decision_onehot_q[entry];

      case (state_q[entry])
        ENTRY_FREE: begin
          if (alloc_vector[entry]) begin
            state_d[entry] = ENTRY_CLASSIFY;
          end
        end
        ENTRY_CLASSIFY: begin
          if (is_decision) begin
            channel_d[entry] = decision_channel;
            state_d[entry]   = ENTRY_LISTED;
          end
        end
        ENTRY_PARKED: begin
          if (unpark_vector[entry]) begin
            state_d[entry] = ENTRY_LISTED;
          end
        end
        ENTRY_LISTED: begin
          if (issue_vector[entry]) begin
            state_d[entry] = ENTRY_ISSUED;
          end else if (park_vector[entry] || redirect_vector[entry]) begin
            state_d[entry] = ENTRY_PARKED;
          end
        end
        ENTRY_ISSUED: begin
          if (land_vector[entry]) begin
            state_d[entry] = ENTRY_RETIRED;
          end else if (nack_vector[entry]) begin
            state_d[entry] = ENTRY_PARKED;
          end
        end
        ENTRY_RETIRED: begin
          if (report_vector[entry]) begin
            state_d[entry] = ENTRY_FREE;
          end
        end
        default: state_d[entry] = ENTRY_FREE;
      endcase

      if (memory_vector[entry]) begin
        channel_d[entry] = MemChannel;
      end

      // Lock flags for the next cycle. An entry in classify keeps the channel
      // and partition of the line before it, so it is never blocked, and its
      // decision then joins its list without a blocked hold.
      old_d[entry] = rcf_trk_shadow_locked
          && ((is_decision ? decision.epoch : info_q[entry].epoch) != rcf_trk_active_bank);
      blocked_d[entry] = old_d[entry] && (channel_d[entry] != MemChannel)
          && (is_decision || (state_q[entry] != ENTRY_CLASSIFY))
          && (is_decision ? (decision_shrunk || decision_drained)
          : (rcf_trk_shrink[info_q[entry].partition] || drained_channel[channel_q[entry]]));
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        state_q[entry] <= ENTRY_FREE;
      end
      channel_q <= '0;
      old_q <= '0;
      blocked_q <= '0;
      blocked_seen_q <= '0;
    end else begin
      state_q <= state_d;
      channel_q <= channel_d;
      old_q <= old_d;
      blocked_q <= blocked_d;
      blocked_seen_q <= blocked_q;
    end
  end

  // ENTRY PAYLOAD
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (alloc_vector[entry]) begin
        info_q[entry].epoch <= ing_trk_line_c1.epoch;
      end
      if (decision.valid && decision_onehot_q[entry]) begin
        info_q[entry].partition <= decision.partition;
      end
    end
  end

  // FREE INDEX, RETIRE REPORT AND RESPONSE EVENTS
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_partition[entry] = info_q[entry].partition;
    end
  end

  bss_tracker_retire #(
      .ENTRIES(ENTRIES),
      .SLICES (SLICES)
  ) u_retire (
      .clk              (clk),
      .rst_n            (rst_unit_n),
      .take_valid_c0    (ing_trk_take_valid_c0),
      .line_valid_c1    (ing_trk_line_c1.valid),
      .line_port_c1     (ing_trk_line_c1.port),
      .line_record_c1   (ing_trk_line_c1.record),
      .line_rid_c1      (ing_trk_line_c1.user.rid),
      .alloc_vector     (alloc_vector),
      .free_vector      (free_vector),
      .free_valid       (trk_ing_free_valid),
      .free_index       (trk_ing_free_index),
      .retired_vector   (retired_vector),
      .report_vector    (report_vector),
      .retire           (trk_ing_retire),
      .entry_channel    (channel_q),
      .entry_partition  (entry_partition),
      .entry_line_addr  (line_addr),
      .sp_ack           (sp_trk_ack),
      .sp_nack          (sp_trk_nack),
      .mm_b_valid       (mm_trk_b_valid),
      .mm_b_index       (mm_trk_b_index),
      .mm_b_resp        (mm_trk_b_resp),
      .redirect_valid   (redirect_valid),
      .redirect_index   (redirect_index),
      .nack_credit      (trk_cls_nack_credit),
      .redirect_credit  (trk_cls_redirect_credit),
      .stash            (trk_rgs_stash),
      .nack_fallback    (trk_rgs_nack_fallback),
      .redirect_fallback(trk_rgs_redirect_fallback),
      .mem_error        (trk_evt_mem)
  );

  // PICK OUTPUTS
  // The data buffer and both payload RAMs are read in the pick cycle, so the
  // picked line arrives from the macro outputs in the delivery cycle and is
  // registered by the port. An entry is written at allocation and at its
  // decision, and is picked only from the cycle after it joins a list, so a
  // payload row is never read and written in one cycle.
  assign trk_dbuf_read_valid_c6 = pick_valid;
  assign trk_dbuf_read_index_c6 = pick_index;

  always_comb begin
    line_payload_c1.line_addr = ing_trk_line_c1.line_addr;
    line_payload_c1.awprot = ing_trk_line_c1.awprot;
    line_payload_c1.awcache = ing_trk_line_c1.awcache;
    decision_payload_c5.partition = decision.partition;
    decision_payload_c5.way_mask = decision.way_mask;
  end

  bss_ram_1r1w #(
      .ADDR_WIDTH(IndexW),
      .DATA_WIDTH($bits(line_payload_t))
  ) u_line_payload (
      .clk          (clk),
      .write_enable (ing_trk_line_c1.valid),
      .write_address(line_index_c1),
      .write_data   (line_payload_c1),
      .read_enable  (pick_valid),
      .read_address (pick_index),
      .read_data    (line_payload_c7)
  );

  bss_ram_1r1w #(
      .ADDR_WIDTH(IndexW),
      .DATA_WIDTH($bits(decision_payload_t))
  ) u_decision_payload (
      .clk          (clk),
      .write_enable (decision.valid),
      .write_address(decision_index_q),
      .write_data   (decision_payload_c5),
      .read_enable  (pick_valid),
      .read_address (pick_index),
      .read_data    (decision_payload_c7)
  );

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      trk_sp_pick_valid_c7 <= '0;
      trk_mm_pick_valid_c7 <= 1'b0;
    end else begin
      for (int slice = 0; slice < SLICES; slice++) begin
        trk_sp_pick_valid_c7[slice] <= pick_grant[slice];
      end
      trk_mm_pick_valid_c7 <= pick_grant[MemChannel];
    end
  end

  // The index is loaded every cycle, because it is used only with a
  // delivery valid, and an enable would put the pick valid on a large fanout.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      pick_index_q <= '0;
    end else begin
      pick_index_q <= pick_index;
    end
  end

  always_comb begin
    trk_all_pick_c7.tag = '0;
    trk_all_pick_c7.tag[IndexW-1:0] = pick_index_q;
    trk_all_pick_c7.line_addr = line_payload_c7.line_addr;
    trk_all_pick_c7.partition = decision_payload_c7.partition;
    trk_all_pick_c7.way_mask = decision_payload_c7.way_mask;
    trk_all_pick_c7.awprot = line_payload_c7.awprot;
    trk_all_pick_c7.awcache = line_payload_c7.awcache;
  end

  // DRAINED PORTS
  // A NACK event in the commit pulse cycle answers a request made before the
  // lock, so it drains nothing.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      drained_q <= '0;
    end else begin
      for (int slice = 0; slice < SLICES; slice++) begin
        drained_q[slice] <= rcf_trk_shadow_locked
            && (drained_q[slice] || (sp_trk_nack[slice].valid && !rcf_trk_commit));
      end
    end
  end

  assign drained_channel  = (1 << ChannelW)'(drained_q);

  // The flag is taken from the slice alone, which keeps the stash bit off
  // it. A memory decision is never blocked, so its slice does not matter.
  assign decision_drained = drained_channel[ChannelW'(decision.slice)];

  // MEMORY PICK EPOCH
  // The memory list head is the one placed memory entry among the heads. Its
  // epoch is registered every cycle, which keeps the grant and the pick index
  // off the count.
  assign mem_head_epoch   = |(head_vector & placed_mem_vector & epoch_vector);

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      mem_pick_epoch_q <= 1'b0;
    end else begin
      mem_pick_epoch_q <= mem_head_epoch;
    end
  end

  // IN-FLIGHT COUNTS
  // A line counts from its W handshake, in the bank active in that cycle,
  // until its path is final: a stash at its ACK event, a memory write when it
  // is delivered to the memory port. A line that waits in a holding register
  // is already counted.
  // The sum of the final paths is registered before it is taken off the
  // count, because the ACK index lookup and the sum take most of a cycle.
  // The lock then clears at the end of the third cycle after the last path
  // became final.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      epoch_vector[entry] = info_q[entry].epoch;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        final_bank[bank][slice] = sp_trk_ack[slice].valid
            && (epoch_vector[ack_index[slice]] == bank[0]);
      end
      final_bank[bank][SLICES] = trk_mm_pick_valid_c7 && (mem_pick_epoch_q == bank[0]);
    end
  end

  // The terms are summed as a tree of pairs, with the memory term in the
  // first pair, because a running sum of 17 terms becomes one long adder
  // chain behind the epoch lookup.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic [FinalLevels:0][(1<<FinalLevels)-1:0][FinalW-1:0] sums;
      sums = '0;
      for (int slice = 0; slice < SLICES; slice++) begin
        sums[0][slice] = FinalW'(final_bank[bank][slice]);
      end
      sums[0][0] += FinalW'(final_bank[bank][SLICES]);
      for (int level = 0; level < FinalLevels; level++) begin
        for (int node = 0; node < ((1 << FinalLevels) >> (level + 1)); node++) begin
          sums[level+1][node] = sums[level][2*node] + sums[level][2*node+1];
        end
      end
      final_count[bank] = (IndexW + 1)'(sums[FinalLevels][0]);
    end
  end

  // The accepts come late from the W handshakes, so every outcome is summed
  // from registers first and the accepts only select one.
  always_comb begin
    accept_count = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      accept_count += AcceptW'(ing_trk_accept_valid[port]);
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int accepted = 0; accepted <= NUM_PORTS; accepted++) begin
        count_next[bank][accepted] = trk_rcf_inflight_count[bank] - final_count_q[bank]
            + (IndexW + 1)'(accepted);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      final_count_q <= '0;
      trk_rcf_inflight_count <= '0;
    end else begin
      final_count_q <= final_count;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        trk_rcf_inflight_count[bank] <= (rcf_trk_active_bank == bank[0])
            ? count_next[bank][accept_count] : count_next[bank][0];
      end
    end
  end

  // READ GATE
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      trk_rgt_retire <= '0;
    end else begin
      trk_rgt_retire <= land_vector;
    end
  end

  assign trk_rgt_pending   = pending_vector;
  assign trk_rgt_line_addr = line_addr;

endmodule
