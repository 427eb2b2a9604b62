// Handshake and write ordering assertions for bss_mem_master.
module bss_mem_master_checker
  import bss_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         trk_mm_pick_valid_c7,
    input logic                                         mm_trk_ready,
    input logic                                         mm_trk_b_valid,
    input logic [          INDEX_W-1:0]                 mm_trk_b_index,
    input logic                                         m_axi_awvalid,
    input logic                                         m_axi_awready,
    input logic [           ADDR_W-1:0]                 m_axi_awaddr,
    input logic [         MEM_ID_W-1:0]                 m_axi_awid,
    input logic [        AXI_LEN_W-1:0]                 m_axi_awlen,
    input logic [       AXI_SIZE_W-1:0]                 m_axi_awsize,
    input logic [      AXI_BURST_W-1:0]                 m_axi_awburst,
    input logic [      AXI_CACHE_W-1:0]                 m_axi_awcache,
    input logic [       AXI_PROT_W-1:0]                 m_axi_awprot,
    input logic                                         m_axi_wvalid,
    input logic                                         m_axi_wready,
    input logic [           DATA_W-1:0]                 m_axi_wdata,
    input logic [           STRB_W-1:0]                 m_axi_wstrb,
    input logic                                         m_axi_wlast,
    input logic                                         m_axi_bvalid,
    input logic                                         m_axi_bready,
    input logic                                         m_axi_arvalid,
    input logic                                         m_axi_arready,
    input logic [           ADDR_W-1:0]                 m_axi_araddr,
    input logic [         MEM_ID_W-1:0]                 m_axi_arid,
    input logic [        AXI_LEN_W-1:0]                 m_axi_arlen,
    input logic [        NUM_PORTS-1:0]                 rgt_mm_ar_valid,
    input logic [        NUM_PORTS-1:0]                 mm_rgt_ar_ready,
    input logic [        NUM_PORTS-1:0][  AXI_ID_W-1:0] rgt_mm_ar_id,
    input logic [        NUM_PORTS-1:0][    ADDR_W-1:0] rgt_mm_ar_addr,
    input logic [        NUM_PORTS-1:0][ AXI_LEN_W-1:0] rgt_mm_ar_len,
    input logic                                         m_axi_rvalid,
    input logic                                         m_axi_rready,
    input logic [         MEM_ID_W-1:0]                 m_axi_rid,
    input logic [           DATA_W-1:0]                 m_axi_rdata,
    input logic [       AXI_RESP_W-1:0]                 m_axi_rresp,
    input logic                                         m_axi_rlast,
    input logic [        NUM_PORTS-1:0]                 s_axi_rvalid,
    input logic [        NUM_PORTS-1:0]                 s_axi_rready,
    input logic [        NUM_PORTS-1:0][  AXI_ID_W-1:0] s_axi_rid,
    input logic [        NUM_PORTS-1:0][    DATA_W-1:0] s_axi_rdata,
    input logic [        NUM_PORTS-1:0][AXI_RESP_W-1:0] s_axi_rresp,
    input logic [        NUM_PORTS-1:0]                 s_axi_rlast,
    input logic                                         skid_in_ready,
    input logic [           PORT_W-1:0]                 read_grant,
    input logic                                         write_load,
    input logic                                         queue_valid,
    input logic                                         write_done,
    input logic [          INDEX_W-1:0]                 write_index,
    input logic [                  2:0]                 occupancy,
    input logic [MEM_OUTSTANDING_W-1:0]                 outstanding_count,
    input hint_t       [NUM_PORTS-1:0]                  rgt_mm_ar_hint,
    input line_range_t [NUM_PORTS-1:0]                  rgt_mm_ar_range,
    input logic        [ARUSER_MEM_W-1:0]               m_axi_aruser,
    input logic        [NUM_HINT_SLOTS-1:0]             mm_hgd_slot_busy,
    input line_range_t [NUM_HINT_SLOTS-1:0]             mm_hgd_slot_range,
    input logic                                         rcf_mm_commit,
    input logic        [NUM_PARTITIONS-1:0]             rcf_mm_shrink,
    input part_event_t                                  mm_rgs_read_hint,
    input logic                                         mm_rgs_hint_dropped,
    input logic                                         mm_rgs_hint_drain,
    input logic                                         table_free_valid,
    input logic        [READ_W-1:0]                     table_free_index,
    input logic                                         table_ended_valid,
    input logic        [READ_W-1:0]                     table_ended_index,
    input logic        [HINT_SLOT_W-1:0]                slot_taken,
    input logic        [NUM_HINT_SLOTS-1:0]             slot_release
);

  localparam int PointerWidth = $clog2(MEM_OUTSTANDING);
  localparam logic [2:0] Capacity = 3'd4;
  localparam logic [MEM_OUTSTANDING_W-1:0] OutstandingLimit = MEM_OUTSTANDING_W'(MEM_OUTSTANDING);
  localparam logic [AXI_SIZE_W-1:0] LineSize = AXI_SIZE_W'(LINE_SIZE_CODE);

  logic armed_q;
  logic ready_q;
  logic write_start_q;
  logic aw_stalled_q;
  logic w_stalled_q;
  logic ar_stalled_q;
  logic [ADDR_W+AXI_CACHE_W+AXI_PROT_W-1:0] aw_payload_q;
  logic [DATA_W+STRB_W-1:0] w_payload_q;
  logic [ADDR_W+MEM_ID_W+AXI_LEN_W+ARUSER_MEM_W-1:0] ar_payload_q;
  logic b_taken;

  assign b_taken = m_axi_bvalid && m_axi_bready;

  // PREVIOUS CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      ready_q <= 1'b0;
      write_start_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
      ready_q <= mm_trk_ready;
      write_start_q <= write_load && (queue_valid || trk_mm_pick_valid_c7);
    end
  end

  always_ff @(posedge clk) begin
    aw_stalled_q <= m_axi_awvalid && !m_axi_awready;
    w_stalled_q  <= m_axi_wvalid && !m_axi_wready;
    ar_stalled_q <= m_axi_arvalid && !m_axi_arready;
    aw_payload_q <= {m_axi_awaddr, m_axi_awcache, m_axi_awprot};
    w_payload_q  <= {m_axi_wdata, m_axi_wstrb};
    ar_payload_q <= {m_axi_araddr, m_axi_arid, m_axi_arlen, m_axi_aruser};
  end

  // WRITES IN ORDER
  logic [MEM_OUTSTANDING-1:0][INDEX_W-1:0] done_index_q;
  logic [PointerWidth-1:0] done_write_q;
  logic [PointerWidth-1:0] done_read_q;
  logic [MEM_OUTSTANDING_W-1:0] done_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_write_q <= '0;
      done_read_q  <= '0;
      done_count_q <= '0;
    end else begin
      if (write_done) begin
        done_write_q <= done_write_q + 1'b1;
      end
      if (mm_trk_b_valid) begin
        done_read_q <= done_read_q + 1'b1;
      end
      done_count_q <= done_count_q + MEM_OUTSTANDING_W'(write_done)
          - MEM_OUTSTANDING_W'(mm_trk_b_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (write_done) begin
      done_index_q[done_write_q] <= write_index;
    end
  end

  // PICKS
  pick_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && trk_mm_pick_valid_c7 |-> ready_q)
  else $error("memory pick delivered without ready");

  queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mm_pick_valid_c7 |-> occupancy < Capacity)
  else $error("memory pick arrived with %0d writes queued", $sampled(occupancy));

  // AW AND W
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && aw_stalled_q |-> m_axi_awvalid
      && {m_axi_awaddr, m_axi_awcache, m_axi_awprot} == aw_payload_q)
  else $error("AW changed while stalled");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && w_stalled_q |-> m_axi_wvalid && {m_axi_wdata, m_axi_wstrb} == w_payload_q)
  else $error("W changed while stalled");

  aw_and_w_offered_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_start_q |-> m_axi_awvalid && m_axi_wvalid)
  else $error("a new write did not offer AW and W together");

  write_attributes_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid == '0 && m_axi_awlen == '0
      && m_axi_awsize == LineSize && m_axi_awburst == BURST_INCR
      && m_axi_awaddr[LINE_OFFSET_W-1:0] == '0)
  else $error("AW attributes differ from a single full-line INCR write");

  w_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast)
  else $error("W beat without WLAST");

  // OUTSTANDING WRITES AND B
  outstanding_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_done |-> outstanding_count < OutstandingLimit)
  else $error("write completed with %0d outstanding", $sampled(outstanding_count));

  b_only_when_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) b_taken |-> outstanding_count != '0)
  else $error("B with no write outstanding");

  b_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mm_trk_b_valid |-> done_count_q != '0 && mm_trk_b_index == done_index_q[done_read_q])
  else $error("B reported for index %0d out of order", $sampled(mm_trk_b_index));

  bready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> m_axi_bready)
  else $error("BREADY low after reset");

  // AR
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && ar_stalled_q |-> m_axi_arvalid
      && {m_axi_araddr, m_axi_arid, m_axi_arlen, m_axi_aruser} == ar_payload_q)
  else $error("AR changed while stalled");

  // READS IN ORDER WITH THE PORT ON TOP
  // The reads taken from the gates are kept in order and each memory AR must
  // be the oldest of them, with its port above ARID.
  localparam int ReadDepth = 4;
  localparam int ReadPointerWidth = $clog2(ReadDepth);
  localparam int ReadW = ADDR_W + MEM_ID_W + AXI_LEN_W + ARUSER_MEM_W;

  logic [NUM_PORTS-1:0] read_taken;
  logic ar_taken;
  logic [ReadDepth-1:0][ReadW-1:0] read_expected_q;
  logic [ReadPointerWidth-1:0] read_write_q;
  logic [ReadPointerWidth-1:0] read_read_q;
  logic [ReadPointerWidth:0] read_count_q;
  logic [ReadW-1:0] read_taken_payload;
  logic [NUM_PORTS-1:0] read_owed_q;  // the other port was passed over once
  logic read_granted;
  logic grant_hint_valid;
  logic [PARTITION_W-1:0] grant_partition;
  line_range_t grant_range;
  logic [NUM_HINT_SLOTS-1:0] shadow_busy_q;
  logic [NUM_HINT_SLOTS-1:0] shadow_held;
  logic hint_expected;
  logic hint_dropped_expected;

  assign read_granted = (rgt_mm_ar_valid & mm_rgt_ar_ready) != '0;
  assign grant_hint_valid = rgt_mm_ar_hint[read_grant].valid;
  assign grant_partition = rgt_mm_ar_hint[read_grant].partition;
  assign grant_range = rgt_mm_ar_range[read_grant];
  assign hint_expected = read_granted && grant_hint_valid && shadow_held != '1;
  assign hint_dropped_expected = read_granted && grant_hint_valid && shadow_held == '1;
  logic [PORT_W-1:0] r_port;

  assign read_taken = rgt_mm_ar_valid & mm_rgt_ar_ready;
  assign ar_taken   = m_axi_arvalid && m_axi_arready;

  always_comb begin
    read_taken_payload = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (read_taken[p]) begin
        read_taken_payload = {
          rgt_mm_ar_addr[p],
          PORT_W'($unsigned(p)),
          rgt_mm_ar_id[p],
          rgt_mm_ar_len[p],
          hint_expected ? rgt_mm_ar_hint[p] : '0
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_write_q <= '0;
      read_read_q  <= '0;
      read_count_q <= '0;
    end else begin
      if (read_taken != '0) begin
        read_write_q <= read_write_q + 1'b1;
      end
      if (ar_taken) begin
        read_read_q <= read_read_q + 1'b1;
      end
      read_count_q <= read_count_q + (ReadPointerWidth + 1)'(read_taken != '0)
          - (ReadPointerWidth + 1)'(ar_taken);
    end
  end

  always_ff @(posedge clk) begin
    if (read_taken != '0) begin
      read_expected_q[read_write_q] <= read_taken_payload;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_owed_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (read_taken[p]) begin
          read_owed_q[p] <= 1'b0;
        end else if (rgt_mm_ar_valid[p] && read_taken != '0) begin
          read_owed_q[p] <= 1'b1;
        end
      end
    end
  end

  // The registered readies repeat the skid's room rule, so they must match it.
  read_ready_is_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      mm_rgt_ar_ready == (skid_in_ready && table_free_valid ? NUM_PORTS'(1) << read_grant : '0))
  else
    $error(
        "read readies %b with skid room %b, table room %b and grant %0d",
        mm_rgt_ar_ready,
        skid_in_ready,
        table_free_valid,
        read_grant
    );

  read_one_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_taken))
  else $error("reads taken from ports %b in one cycle", read_taken);

  read_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_owed_q & ~rgt_mm_ar_valid) == '0 && (read_taken & ~read_owed_q) == '0
      || read_owed_q == '0)
  else $error("read of ports %b taken while ports %b were owed a turn", read_taken, read_owed_q);

  ar_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_taken |-> read_count_q != '0 && {m_axi_araddr, m_axi_arid, m_axi_arlen, m_axi_aruser}
      == read_expected_q[read_read_q])
  else $error("memory AR id %h addr %h is not the oldest read taken", m_axi_arid, m_axi_araddr);

  // READ TABLE
  // The table ends a read in the cycle after its last beat.
  logic [READ_W:0] held_count_q;
  logic last_beat;
  logic last_beat_q;

  assign last_beat = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= '0;
      last_beat_q  <= 1'b0;
    end else begin
      held_count_q <= held_count_q + (READ_W + 1)'(read_granted)
          - (READ_W + 1)'(table_ended_valid);
      last_beat_q <= last_beat;
    end
  end

  read_grant_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !read_granted || table_free_valid)
  else $error("read left its gate with no read-table entry free");

  read_table_within_size :
  assert property (@(posedge clk) disable iff (!rst_n) held_count_q <= (READ_W + 1)'(NUM_READS))
  else $error("%0d reads held", held_count_q);

  read_ended_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) table_ended_valid == last_beat_q)
  else $error("read ended %0d in the cycle after last beat %0d", table_ended_valid, last_beat_q);

  // HINT SLOTS
  // The shadow keeps each held read's slot by table entry, and each slot's
  // range, partition and mark, from the grants and the ended entries. A slot
  // is free from the cycle after its read's last beat, which is the cycle in
  // which the table ends the read, so the ended entry's slot is taken out of
  // the shadow's busy and mark flops in that cycle.
  logic [NUM_READS-1:0] entry_hinted_q;
  logic [NUM_READS-1:0][HINT_SLOT_W-1:0] entry_slot_q;
  logic [NUM_HINT_SLOTS-1:0][PARTITION_W-1:0] shadow_partition_q;
  line_range_t [NUM_HINT_SLOTS-1:0] shadow_range_q;
  logic [NUM_HINT_SLOTS-1:0] shadow_mark_q;
  logic [NUM_HINT_SLOTS-1:0] shadow_ended;
  logic [NUM_HINT_SLOTS-1:0] shadow_marked;
  logic [NUM_HINT_SLOTS-1:0] shadow_busy_next;
  logic [NUM_HINT_SLOTS-1:0] shadow_mark_next;
  logic [NUM_HINT_SLOTS-1:0] shadow_range_mismatch;

  always_comb begin
    shadow_ended = '0;
    if (table_ended_valid && entry_hinted_q[table_ended_index]) begin
      shadow_ended[entry_slot_q[table_ended_index]] = 1'b1;
    end
  end

  assign shadow_held = shadow_busy_q & ~shadow_ended;
  assign shadow_marked = shadow_mark_q & ~shadow_ended;

  always_comb begin
    shadow_busy_next = shadow_held;
    if (hint_expected) begin
      shadow_busy_next[slot_taken] = 1'b1;
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_HINT_SLOTS; k++) begin
      logic [PARTITION_W-1:0] partition;
      partition = hint_expected && HINT_SLOT_W'(k) == slot_taken
          ? grant_partition : shadow_partition_q[k];
      shadow_mark_next[k] = shadow_busy_next[k]
          && (shadow_marked[k] || rcf_mm_commit && rcf_mm_shrink[partition]);
      shadow_range_mismatch[k] = shadow_held[k] && mm_hgd_slot_range[k] != shadow_range_q[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_busy_q <= '0;
      shadow_mark_q <= '0;
    end else begin
      shadow_busy_q <= shadow_busy_next;
      shadow_mark_q <= shadow_mark_next;
    end
  end

  always_ff @(posedge clk) begin
    if (read_granted) begin
      entry_hinted_q[table_free_index] <= hint_expected;
      entry_slot_q[table_free_index] <= slot_taken;
    end
    if (hint_expected) begin
      shadow_partition_q[slot_taken] <= grant_partition;
      shadow_range_q[slot_taken] <= grant_range;
    end
  end

  slot_never_held_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hint_expected || !shadow_held[slot_taken])
  else $error("hint slot %0d taken while held", slot_taken);

  slot_busy_matches :
  assert property (@(posedge clk) disable iff (!rst_n) mm_hgd_slot_busy == shadow_held)
  else $error("slot busy %h, expected %h", mm_hgd_slot_busy, shadow_held);

  // The drain flag relies on this.
  slot_released_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_release))
  else $error("hint slots %h released in one cycle", slot_release);

  slot_range_held :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_range_mismatch == '0)
  else $error("ranges of slots %h differ from their reads", shadow_range_mismatch);

  aruser_only_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_axi_arvalid || m_axi_aruser[ARUSER_MEM_W-1] || m_axi_aruser == '0)
  else $error("ARUSER %h without its hint bit", m_axi_aruser);

  hint_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      mm_rgs_read_hint.valid == hint_expected
      && (!hint_expected || mm_rgs_read_hint.partition == grant_partition)
      && mm_rgs_hint_dropped == hint_dropped_expected)
  else
    $error(
        "hint events %b %b, expected %b %b",
        mm_rgs_read_hint.valid,
        mm_rgs_hint_dropped,
        hint_expected,
        hint_dropped_expected
    );

  drain_is_or_of_marks :
  assert property (@(posedge clk) disable iff (!rst_n) mm_rgs_hint_drain == (shadow_marked != '0))
  else $error("HINT_DRAIN %b with marks %h", mm_rgs_hint_drain, shadow_marked);

  // READ DATA
  assign r_port = m_axi_rid[MEM_ID_W-1-:PORT_W];

  r_routed_by_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && m_axi_rvalid |-> s_axi_rvalid == NUM_PORTS'(1) << r_port
      && s_axi_rid[r_port] == m_axi_rid[AXI_ID_W-1:0] && s_axi_rdata[r_port] == m_axi_rdata
      && s_axi_rresp[r_port] == m_axi_rresp && s_axi_rlast[r_port] == m_axi_rlast)
  else $error("R beat with RID %h not routed to its port", m_axi_rid);

  r_only_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axi_rvalid |-> s_axi_rvalid == '0)
  else $error("RVALID %b on the ports with no beat from memory", s_axi_rvalid);

  rready_follows_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && m_axi_rvalid |-> m_axi_rready == s_axi_rready[r_port])
  else $error("RREADY does not follow port %0d", r_port);

  // KNOWN CONTROLS
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        trk_mm_pick_valid_c7,
        mm_trk_ready,
        mm_trk_b_valid,
        m_axi_awvalid,
        m_axi_awready,
        m_axi_wvalid,
        m_axi_wready,
        m_axi_bvalid,
        m_axi_bready,
        m_axi_arvalid,
        m_axi_arready,
        m_axi_rvalid,
        m_axi_rready,
        rgt_mm_ar_valid,
        mm_rgt_ar_ready,
        s_axi_rvalid,
        s_axi_rready
      }
  ))
  else $error("memory port handshake signal is unknown");

endmodule
