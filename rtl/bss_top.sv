// Stash steering unit top level, with two upstream ports.
module bss_top
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // UPSTREAM AXI4 SLAVE, PORT 0
    input  logic                   s0_axi_awvalid,
    output logic                   s0_axi_awready,
    input  logic [   AXI_ID_W-1:0] s0_axi_awid,
    input  logic [     ADDR_W-1:0] s0_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] s0_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] s0_axi_awsize,
    input  logic [AXI_BURST_W-1:0] s0_axi_awburst,
    input  logic                   s0_axi_awlock,
    input  logic [AXI_CACHE_W-1:0] s0_axi_awcache,
    input  logic [ AXI_PROT_W-1:0] s0_axi_awprot,
    input  logic [   AWUSER_W-1:0] s0_axi_awuser,
    input  logic                   s0_axi_wvalid,
    output logic                   s0_axi_wready,
    input  logic [     DATA_W-1:0] s0_axi_wdata,
    input  logic [     STRB_W-1:0] s0_axi_wstrb,
    input  logic                   s0_axi_wlast,
    output logic                   s0_axi_bvalid,
    input  logic                   s0_axi_bready,
    output logic [   AXI_ID_W-1:0] s0_axi_bid,
    output logic [ AXI_RESP_W-1:0] s0_axi_bresp,
    input  logic                   s0_axi_arvalid,
    output logic                   s0_axi_arready,
    input  logic [   AXI_ID_W-1:0] s0_axi_arid,
    input  logic [     ADDR_W-1:0] s0_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] s0_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] s0_axi_arsize,
    input  logic [AXI_BURST_W-1:0] s0_axi_arburst,
    input  logic                   s0_axi_arlock,
    input  logic [AXI_CACHE_W-1:0] s0_axi_arcache,
    input  logic [ AXI_PROT_W-1:0] s0_axi_arprot,
    input  logic [   AWUSER_W-1:0] s0_axi_aruser,
    output logic                   s0_axi_rvalid,
    input  logic                   s0_axi_rready,
    output logic [   AXI_ID_W-1:0] s0_axi_rid,
    output logic [     DATA_W-1:0] s0_axi_rdata,
    output logic [ AXI_RESP_W-1:0] s0_axi_rresp,
    output logic                   s0_axi_rlast,

    // UPSTREAM AXI4 SLAVE, PORT 1
    input  logic                   s1_axi_awvalid,
    output logic                   s1_axi_awready,
    input  logic [   AXI_ID_W-1:0] s1_axi_awid,
    input  logic [     ADDR_W-1:0] s1_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] s1_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] s1_axi_awsize,
    input  logic [AXI_BURST_W-1:0] s1_axi_awburst,
    input  logic                   s1_axi_awlock,
    input  logic [AXI_CACHE_W-1:0] s1_axi_awcache,
    input  logic [ AXI_PROT_W-1:0] s1_axi_awprot,
    input  logic [   AWUSER_W-1:0] s1_axi_awuser,
    input  logic                   s1_axi_wvalid,
    output logic                   s1_axi_wready,
    input  logic [     DATA_W-1:0] s1_axi_wdata,
    input  logic [     STRB_W-1:0] s1_axi_wstrb,
    input  logic                   s1_axi_wlast,
    output logic                   s1_axi_bvalid,
    input  logic                   s1_axi_bready,
    output logic [   AXI_ID_W-1:0] s1_axi_bid,
    output logic [ AXI_RESP_W-1:0] s1_axi_bresp,
    input  logic                   s1_axi_arvalid,
    output logic                   s1_axi_arready,
    input  logic [   AXI_ID_W-1:0] s1_axi_arid,
    input  logic [     ADDR_W-1:0] s1_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] s1_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] s1_axi_arsize,
    input  logic [AXI_BURST_W-1:0] s1_axi_arburst,
    input  logic                   s1_axi_arlock,
    input  logic [AXI_CACHE_W-1:0] s1_axi_arcache,
    input  logic [ AXI_PROT_W-1:0] s1_axi_arprot,
    input  logic [   AWUSER_W-1:0] s1_axi_aruser,
    output logic                   s1_axi_rvalid,
    input  logic                   s1_axi_rready,
    output logic [   AXI_ID_W-1:0] s1_axi_rid,
    output logic [     DATA_W-1:0] s1_axi_rdata,
    output logic [ AXI_RESP_W-1:0] s1_axi_rresp,
    output logic                   s1_axi_rlast,

    // SLICE PORTS
    output logic [NUM_SLICES-1:0]                  slice_req_valid,
    input  logic [NUM_SLICES-1:0]                  slice_req_ready,
    output logic [NUM_SLICES-1:0][    INDEX_W-1:0] slice_req_tag,
    output logic [NUM_SLICES-1:0][LINE_ADDR_W-1:0] slice_req_line_addr,
    output logic [NUM_SLICES-1:0][     DATA_W-1:0] slice_req_data,
    output logic [NUM_SLICES-1:0][     STRB_W-1:0] slice_req_strobe,
    output logic [NUM_SLICES-1:0][PARTITION_W-1:0] slice_req_partition,
    output logic [NUM_SLICES-1:0][      WAY_W-1:0] slice_req_way_mask,
    output logic [NUM_SLICES-1:0]                  slice_req_restart,
    input  logic [NUM_SLICES-1:0]                  slice_rsp_valid,
    input  logic [NUM_SLICES-1:0][    INDEX_W-1:0] slice_rsp_tag,
    input  logic [NUM_SLICES-1:0]                  slice_rsp_nack,
    input  logic [NUM_SLICES-1:0]                  slice_credit_valid,
    input  logic [NUM_SLICES-1:0][PARTITION_W-1:0] slice_credit_partition,

    // MEMORY AXI4 MASTER
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [   MEM_ID_W-1:0] m_axi_awid,
    output logic [     ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [AXI_BURST_W-1:0] m_axi_awburst,
    output logic                   m_axi_awlock,
    output logic [AXI_CACHE_W-1:0] m_axi_awcache,
    output logic [ AXI_PROT_W-1:0] m_axi_awprot,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    output logic [     DATA_W-1:0] m_axi_wdata,
    output logic [     STRB_W-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    input  logic [   MEM_ID_W-1:0] m_axi_bid,
    input  logic [ AXI_RESP_W-1:0] m_axi_bresp,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    output logic [   MEM_ID_W-1:0] m_axi_arid,
    output logic [     ADDR_W-1:0] m_axi_araddr,
    output logic [  AXI_LEN_W-1:0] m_axi_arlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_arsize,
    output logic [AXI_BURST_W-1:0] m_axi_arburst,
    output logic                   m_axi_arlock,
    output logic [AXI_CACHE_W-1:0] m_axi_arcache,
    output logic [ AXI_PROT_W-1:0] m_axi_arprot,
    output logic [ARUSER_MEM_W-1:0] m_axi_aruser,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,
    input  logic [   MEM_ID_W-1:0] m_axi_rid,
    input  logic [     DATA_W-1:0] m_axi_rdata,
    input  logic [ AXI_RESP_W-1:0] m_axi_rresp,
    input  logic                   m_axi_rlast,

    // APB4 REGISTER PORT
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    output logic irq
);

  // RESET
  logic rst_sync_n;

  bss_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_sync_n)
  );

  // INTERNAL NETS
  logic init_done;
  logic rcf_all_active_bank;
  logic rcf_all_shadow_locked;
  logic rcf_trk_commit;
  logic [NUM_PARTITIONS-1:0] rcf_all_shrink;
  logic rcf_rgs_commit_done;
  logic rgs_rcf_commit;
  bank_cfg_t [NUM_BANKS-1:0] rgs_all_bank_cfg;

  logic [NUM_PORTS-1:0] ing_arb_beat_valid;
  beat_t [NUM_PORTS-1:0] ing_arb_beat;
  buffer_word_t [NUM_PORTS-1:0] ing_arb_word;
  logic [NUM_PORTS-1:0] arb_ing_hold_empty;
  logic [NUM_PORTS-1:0] ing_trk_accept_valid;
  logic [NUM_PORTS-1:0] ing_rgt_held_valid;
  logic [NUM_PORTS-1:0][LINE_ADDR_W-1:0] ing_rgt_held_line_addr;
  logic [NUM_PORTS-1:0] ing_rgt_take_held;
  logic ing_cls_next_epoch;
  logic ing_all_take_valid_c0;
  logic [INDEX_W-1:0] ing_all_take_index_c0;
  line_t ing_all_line_c1;
  logic ing_dbuf_write_valid_c1;
  logic [INDEX_W-1:0] ing_dbuf_write_index_c1;
  buffer_word_t ing_dbuf_write_word_c1;

  logic trk_ing_free_valid;
  logic [INDEX_W-1:0] trk_ing_free_index;
  retire_event_t [1:0] trk_ing_retire;

  decision_t cls_trk_decision_c5;
  part_event_t cls_rgs_fallback;
  part_event_t cls_rgs_throttle;
  logic [NUM_PARTITIONS-1:0] cls_rgs_regulator_empty;
  err_event_t cls_evt_sideband;
  err_event_t cls_evt_entry;
  err_event_t [NUM_SLICES-1:0] cls_evt_credit;
  tcam_access_t rgs_cls_tcam_access;
  logic [APB_DATA_W-1:0] cls_rgs_tcam_rdata;
  tag_access_t rgs_cls_tag_access;
  logic [APB_DATA_W-1:0] cls_rgs_tag_rdata;
  logic cls_rgs_tag_uncorrectable;
  ecc_event_t cls_rgs_ecc;
  ecc_status_t cls_rgs_ecc_status;
  logic [1:0] rgs_cls_ecc_clear;
  logic [NUM_SCOPES-1:0] cls_rgs_scope_error;
  logic [NUM_SCOPES-1:0] rgs_cls_scope_error_clear;
  scope_event_t cls_rgs_scope_count;

  part_event_t [NUM_SLICES-1:0] trk_cls_nack_credit;
  credit_event_t trk_cls_redirect_credit;
  part_event_t [NUM_SLICES-1:0] trk_rgs_stash;
  part_event_t [NUM_SLICES-1:0] trk_rgs_nack_fallback;
  part_event_t trk_rgs_redirect_fallback;
  err_event_t trk_evt_mem;
  logic [NUM_BANKS-1:0][INDEX_W:0] trk_rcf_inflight_count;
  logic [NUM_ENTRIES-1:0] trk_rgt_pending;
  logic [NUM_ENTRIES-1:0] trk_rgt_retire;
  logic [NUM_ENTRIES-1:0][LINE_ADDR_W-1:0] trk_rgt_line_addr;

  logic trk_dbuf_read_valid_c6;
  logic [INDEX_W-1:0] trk_dbuf_read_index_c6;
  buffer_word_t dbuf_all_read_word_c7;
  logic [NUM_SLICES-1:0] trk_sp_pick_valid_c7;
  logic trk_mm_pick_valid_c7;
  pick_t trk_all_pick_c7;
  logic [NUM_SLICES-1:0] sp_trk_ready;
  logic mm_trk_ready;
  index_event_t [NUM_SLICES-1:0] sp_trk_ack;
  index_event_t [NUM_SLICES-1:0] sp_trk_nack;
  err_event_t [NUM_SLICES-1:0] sp_evt_error;
  logic mm_trk_b_valid;
  logic [INDEX_W-1:0] mm_trk_b_index;
  axi_resp_e mm_trk_b_resp;

  logic [NUM_PORTS-1:0] rgt_mm_ar_valid;
  logic [NUM_PORTS-1:0] mm_rgt_ar_ready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] rgt_mm_ar_id;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] rgt_mm_ar_addr;
  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0] rgt_mm_ar_len;
  logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0] rgt_mm_ar_size;
  logic [NUM_PORTS-1:0][AXI_BURST_W-1:0] rgt_mm_ar_burst;
  logic [NUM_PORTS-1:0] rgt_mm_ar_lock;
  logic [NUM_PORTS-1:0][AXI_CACHE_W-1:0] rgt_mm_ar_cache;
  logic [NUM_PORTS-1:0][AXI_PROT_W-1:0] rgt_mm_ar_prot;

  logic [NUM_PORTS-1:0] mm_s_axi_rvalid;
  logic [NUM_PORTS-1:0] mm_s_axi_rready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] mm_s_axi_rid;
  logic [NUM_PORTS-1:0][DATA_W-1:0] mm_s_axi_rdata;
  logic [NUM_PORTS-1:0][AXI_RESP_W-1:0] mm_s_axi_rresp;
  logic [NUM_PORTS-1:0] mm_s_axi_rlast;

  logic rgs_rgt_read_hint;
  logic [NUM_PORTS-1:0] rgt_ing_read_valid;
  read_request_t [NUM_PORTS-1:0] rgt_ing_read;
  logic [NUM_PORTS-1:0] ing_rgt_read_take;
  read_decision_t cls_rgt_decision_c5;
  logic [NUM_BANKS-1:0] cls_rcf_read_inflight;
  logic [NUM_PORTS-1:0][AR_QUEUE_DEPTH-1:0] rgt_hgd_watch;
  line_range_t [NUM_PORTS-1:0][AR_QUEUE_DEPTH-1:0] rgt_hgd_range;
  hint_t [NUM_PORTS-1:0] rgt_mm_ar_hint;
  line_range_t [NUM_PORTS-1:0] rgt_mm_ar_range;
  logic [NUM_HINT_SLOTS-1:0] mm_hgd_slot_busy;
  line_range_t [NUM_HINT_SLOTS-1:0] mm_hgd_slot_range;
  logic hgd_cls_match_c2;
  part_event_t mm_rgs_read_hint;
  logic mm_rgs_hint_dropped;
  logic mm_rgs_hint_drain;

  err_event_t [NUM_ERR_SOURCES-1:0] all_evt_error;
  logic rgs_evt_pop;
  logic rgs_evt_clear_lost;
  err_event_t evt_rgs_head;
  logic [$clog2(ERRLOG_DEPTH+1)-1:0] evt_rgs_level;
  logic [15:0] evt_rgs_lost;

  // INGRESS, ONE PER PORT
  bss_ingress #(
      .PORT(0)
  ) u_ingress_0 (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .init_done         (init_done),
      .s_axi_awvalid     (s0_axi_awvalid),
      .s_axi_awready     (s0_axi_awready),
      .s_axi_awid        (s0_axi_awid),
      .s_axi_awaddr      (s0_axi_awaddr),
      .s_axi_awlen       (s0_axi_awlen),
      .s_axi_awsize      (s0_axi_awsize),
      .s_axi_awburst     (s0_axi_awburst),
      .s_axi_awlock      (s0_axi_awlock),
      .s_axi_awcache     (s0_axi_awcache),
      .s_axi_awprot      (s0_axi_awprot),
      .s_axi_awuser      (s0_axi_awuser),
      .s_axi_wvalid      (s0_axi_wvalid),
      .s_axi_wready      (s0_axi_wready),
      .s_axi_wdata       (s0_axi_wdata),
      .s_axi_wstrb       (s0_axi_wstrb),
      .s_axi_wlast       (s0_axi_wlast),
      .s_axi_bvalid      (s0_axi_bvalid),
      .s_axi_bready      (s0_axi_bready),
      .s_axi_bid         (s0_axi_bid),
      .s_axi_bresp       (s0_axi_bresp),
      .arb_ing_hold_empty(arb_ing_hold_empty[0]),
      .trk_ing_retire    (trk_ing_retire),
      .ing_arb_beat_valid(ing_arb_beat_valid[0]),
      .ing_arb_beat      (ing_arb_beat[0]),
      .ing_arb_word      (ing_arb_word[0])
  );

  bss_ingress #(
      .PORT(1)
  ) u_ingress_1 (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .init_done         (init_done),
      .s_axi_awvalid     (s1_axi_awvalid),
      .s_axi_awready     (s1_axi_awready),
      .s_axi_awid        (s1_axi_awid),
      .s_axi_awaddr      (s1_axi_awaddr),
      .s_axi_awlen       (s1_axi_awlen),
      .s_axi_awsize      (s1_axi_awsize),
      .s_axi_awburst     (s1_axi_awburst),
      .s_axi_awlock      (s1_axi_awlock),
      .s_axi_awcache     (s1_axi_awcache),
      .s_axi_awprot      (s1_axi_awprot),
      .s_axi_awuser      (s1_axi_awuser),
      .s_axi_wvalid      (s1_axi_wvalid),
      .s_axi_wready      (s1_axi_wready),
      .s_axi_wdata       (s1_axi_wdata),
      .s_axi_wstrb       (s1_axi_wstrb),
      .s_axi_wlast       (s1_axi_wlast),
      .s_axi_bvalid      (s1_axi_bvalid),
      .s_axi_bready      (s1_axi_bready),
      .s_axi_bid         (s1_axi_bid),
      .s_axi_bresp       (s1_axi_bresp),
      .arb_ing_hold_empty(arb_ing_hold_empty[1]),
      .trk_ing_retire    (trk_ing_retire),
      .ing_arb_beat_valid(ing_arb_beat_valid[1]),
      .ing_arb_beat      (ing_arb_beat[1]),
      .ing_arb_word      (ing_arb_word[1])
  );

  // INGRESS ARBITER
  bss_ingress_arb u_ingress_arb (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .rcf_ing_active_bank    (rcf_all_active_bank),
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
      .ing_rgt_held_valid     (ing_rgt_held_valid),
      .ing_rgt_held_line_addr (ing_rgt_held_line_addr),
      .ing_rgt_take_held      (ing_rgt_take_held),
      .ing_cls_next_epoch     (ing_cls_next_epoch),
      .rgt_ing_read_valid     (rgt_ing_read_valid),
      .rgt_ing_read           (rgt_ing_read),
      .ing_rgt_read_take      (ing_rgt_read_take)
  );

  // READ GATES, ONE PER PORT
  assign rgs_rgt_read_hint = rgs_all_bank_cfg[rcf_all_active_bank].mode.read_hint;

  bss_read_gate #(
      .PORT(0)
  ) u_read_gate_0 (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .init_done             (init_done),
      .s_axi_arvalid         (s0_axi_arvalid),
      .s_axi_arready         (s0_axi_arready),
      .s_axi_arid            (s0_axi_arid),
      .s_axi_araddr          (s0_axi_araddr),
      .s_axi_arlen           (s0_axi_arlen),
      .s_axi_arsize          (s0_axi_arsize),
      .s_axi_arburst         (s0_axi_arburst),
      .s_axi_arlock          (s0_axi_arlock),
      .s_axi_arcache         (s0_axi_arcache),
      .s_axi_arprot          (s0_axi_arprot),
      .s_axi_aruser          (s0_axi_aruser),
      .rgs_rgt_read_hint     (rgs_rgt_read_hint),
      .rcf_rgt_active_bank   (rcf_all_active_bank),
      .rcf_rgt_shrink        (rcf_all_shrink),
      .rgt_ing_read_valid    (rgt_ing_read_valid[0]),
      .rgt_ing_read          (rgt_ing_read[0]),
      .ing_rgt_read_take     (ing_rgt_read_take[0]),
      .cls_rgt_decision_c5   (cls_rgt_decision_c5),
      .rgt_hgd_watch         (rgt_hgd_watch[0]),
      .rgt_hgd_range         (rgt_hgd_range[0]),
      .rgt_mm_ar_hint        (rgt_mm_ar_hint[0]),
      .rgt_mm_ar_range       (rgt_mm_ar_range[0]),
      .ing_all_take_index_c0 (ing_all_take_index_c0),
      .ing_rgt_take_held     (ing_rgt_take_held),
      .ing_rgt_held_valid    (ing_rgt_held_valid),
      .ing_rgt_held_line_addr(ing_rgt_held_line_addr),
      .ing_all_line_c1       (ing_all_line_c1),
      .trk_rgt_pending       (trk_rgt_pending),
      .trk_rgt_retire        (trk_rgt_retire),
      .trk_rgt_line_addr     (trk_rgt_line_addr),
      .rgt_mm_ar_valid       (rgt_mm_ar_valid[0]),
      .mm_rgt_ar_ready       (mm_rgt_ar_ready[0]),
      .rgt_mm_ar_id          (rgt_mm_ar_id[0]),
      .rgt_mm_ar_addr        (rgt_mm_ar_addr[0]),
      .rgt_mm_ar_len         (rgt_mm_ar_len[0]),
      .rgt_mm_ar_size        (rgt_mm_ar_size[0]),
      .rgt_mm_ar_burst       (rgt_mm_ar_burst[0]),
      .rgt_mm_ar_lock        (rgt_mm_ar_lock[0]),
      .rgt_mm_ar_cache       (rgt_mm_ar_cache[0]),
      .rgt_mm_ar_prot        (rgt_mm_ar_prot[0])
  );

  bss_read_gate #(
      .PORT(1)
  ) u_read_gate_1 (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .init_done             (init_done),
      .s_axi_arvalid         (s1_axi_arvalid),
      .s_axi_arready         (s1_axi_arready),
      .s_axi_arid            (s1_axi_arid),
      .s_axi_araddr          (s1_axi_araddr),
      .s_axi_arlen           (s1_axi_arlen),
      .s_axi_arsize          (s1_axi_arsize),
      .s_axi_arburst         (s1_axi_arburst),
      .s_axi_arlock          (s1_axi_arlock),
      .s_axi_arcache         (s1_axi_arcache),
      .s_axi_arprot          (s1_axi_arprot),
      .s_axi_aruser          (s1_axi_aruser),
      .rgs_rgt_read_hint     (rgs_rgt_read_hint),
      .rcf_rgt_active_bank   (rcf_all_active_bank),
      .rcf_rgt_shrink        (rcf_all_shrink),
      .rgt_ing_read_valid    (rgt_ing_read_valid[1]),
      .rgt_ing_read          (rgt_ing_read[1]),
      .ing_rgt_read_take     (ing_rgt_read_take[1]),
      .cls_rgt_decision_c5   (cls_rgt_decision_c5),
      .rgt_hgd_watch         (rgt_hgd_watch[1]),
      .rgt_hgd_range         (rgt_hgd_range[1]),
      .rgt_mm_ar_hint        (rgt_mm_ar_hint[1]),
      .rgt_mm_ar_range       (rgt_mm_ar_range[1]),
      .ing_all_take_index_c0 (ing_all_take_index_c0),
      .ing_rgt_take_held     (ing_rgt_take_held),
      .ing_rgt_held_valid    (ing_rgt_held_valid),
      .ing_rgt_held_line_addr(ing_rgt_held_line_addr),
      .ing_all_line_c1       (ing_all_line_c1),
      .trk_rgt_pending       (trk_rgt_pending),
      .trk_rgt_retire        (trk_rgt_retire),
      .trk_rgt_line_addr     (trk_rgt_line_addr),
      .rgt_mm_ar_valid       (rgt_mm_ar_valid[1]),
      .mm_rgt_ar_ready       (mm_rgt_ar_ready[1]),
      .rgt_mm_ar_id          (rgt_mm_ar_id[1]),
      .rgt_mm_ar_addr        (rgt_mm_ar_addr[1]),
      .rgt_mm_ar_len         (rgt_mm_ar_len[1]),
      .rgt_mm_ar_size        (rgt_mm_ar_size[1]),
      .rgt_mm_ar_burst       (rgt_mm_ar_burst[1]),
      .rgt_mm_ar_lock        (rgt_mm_ar_lock[1]),
      .rgt_mm_ar_cache       (rgt_mm_ar_cache[1]),
      .rgt_mm_ar_prot        (rgt_mm_ar_prot[1])
  );

  // CLASSIFY PATH
  /* verilator lint_off PINCONNECTEMPTY */
  bss_classify u_classify (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .ing_cls_line_c1          (ing_all_line_c1),
      .rgs_cls_bank_cfg         (rgs_all_bank_cfg),
      .rcf_cls_active_bank      (rcf_all_active_bank),
      .ing_cls_next_epoch       (ing_cls_next_epoch),
      .rcf_cls_shadow_locked    (rcf_all_shadow_locked),
      .rcf_cls_shrink           (rcf_all_shrink),
      .rgs_cls_tcam_access      (rgs_cls_tcam_access),
      .cls_rgs_tcam_rdata       (cls_rgs_tcam_rdata),
      .rgs_cls_tag_access       (rgs_cls_tag_access),
      .cls_rgs_tag_rdata        (cls_rgs_tag_rdata),
      .cls_rgs_tag_uncorrectable(cls_rgs_tag_uncorrectable),
      .slice_credit_valid       (slice_credit_valid),
      .slice_credit_partition   (slice_credit_partition),
      .trk_cls_nack_credit      (trk_cls_nack_credit),
      .trk_cls_redirect_credit  (trk_cls_redirect_credit),
      .cls_all_init_done        (init_done),
      .cls_trk_decision_c5      (cls_trk_decision_c5),
      .cls_rgs_fallback         (cls_rgs_fallback),
      .cls_rgs_throttle         (cls_rgs_throttle),
      .cls_rgs_regulator_empty  (cls_rgs_regulator_empty),
      .cls_evt_sideband         (cls_evt_sideband),
      .cls_evt_entry            (cls_evt_entry),
      .cls_evt_credit           (cls_evt_credit),
      .cls_rgs_ecc              (cls_rgs_ecc),
      .cls_rgs_ecc_status       (cls_rgs_ecc_status),
      .rgs_cls_ecc_clear        (rgs_cls_ecc_clear),
      .cls_rgs_scope_error      (cls_rgs_scope_error),
      .rgs_cls_scope_error_clear(rgs_cls_scope_error_clear),
      .cls_rgs_scope_count      (cls_rgs_scope_count),
      .hgd_cls_match_c2         (hgd_cls_match_c2),
      .cls_rgt_decision_c5      (cls_rgt_decision_c5),
      .cls_rcf_read_inflight    (cls_rcf_read_inflight)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // WRITES AFTER HINTED READS
  bss_hint_guard u_hint_guard (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .ing_hgd_line_c1  (ing_all_line_c1),
      .rgt_hgd_watch    (rgt_hgd_watch),
      .rgt_hgd_range    (rgt_hgd_range),
      .mm_hgd_slot_busy (mm_hgd_slot_busy),
      .mm_hgd_slot_range(mm_hgd_slot_range),
      .hgd_cls_match_c2 (hgd_cls_match_c2)
  );

  // WRITE TRACKER
  bss_write_tracker u_write_tracker (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .ing_trk_take_valid_c0    (ing_all_take_valid_c0),
      .ing_trk_accept_valid     (ing_trk_accept_valid),
      .ing_trk_line_c1          (ing_all_line_c1),
      .trk_ing_free_valid       (trk_ing_free_valid),
      .trk_ing_free_index       (trk_ing_free_index),
      .trk_ing_retire           (trk_ing_retire),
      .cls_trk_decision_c5      (cls_trk_decision_c5),
      .rcf_trk_active_bank      (rcf_all_active_bank),
      .rcf_trk_shadow_locked    (rcf_all_shadow_locked),
      .rcf_trk_commit           (rcf_trk_commit),
      .rcf_trk_shrink           (rcf_all_shrink),
      .trk_rcf_inflight_count   (trk_rcf_inflight_count),
      .sp_trk_ready             (sp_trk_ready),
      .mm_trk_ready             (mm_trk_ready),
      .trk_dbuf_read_valid_c6   (trk_dbuf_read_valid_c6),
      .trk_dbuf_read_index_c6   (trk_dbuf_read_index_c6),
      .trk_sp_pick_valid_c7     (trk_sp_pick_valid_c7),
      .trk_mm_pick_valid_c7     (trk_mm_pick_valid_c7),
      .trk_all_pick_c7          (trk_all_pick_c7),
      .sp_trk_ack               (sp_trk_ack),
      .sp_trk_nack              (sp_trk_nack),
      .mm_trk_b_valid           (mm_trk_b_valid),
      .mm_trk_b_index           (mm_trk_b_index),
      .mm_trk_b_resp            (mm_trk_b_resp),
      .trk_cls_nack_credit      (trk_cls_nack_credit),
      .trk_cls_redirect_credit  (trk_cls_redirect_credit),
      .trk_rgs_stash            (trk_rgs_stash),
      .trk_rgs_nack_fallback    (trk_rgs_nack_fallback),
      .trk_rgs_redirect_fallback(trk_rgs_redirect_fallback),
      .trk_evt_mem              (trk_evt_mem),
      .trk_rgt_pending          (trk_rgt_pending),
      .trk_rgt_retire           (trk_rgt_retire),
      .trk_rgt_line_addr        (trk_rgt_line_addr)
  );

  // DATA BUFFER
  bss_data_buffer u_data_buffer (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ing_dbuf_write_valid (ing_dbuf_write_valid_c1),
      .ing_dbuf_write_index (ing_dbuf_write_index_c1),
      .ing_dbuf_write_word  (ing_dbuf_write_word_c1),
      .trk_dbuf_read_valid  (trk_dbuf_read_valid_c6),
      .trk_dbuf_read_index  (trk_dbuf_read_index_c6),
      .dbuf_all_read_word_c7(dbuf_all_read_word_c7)
  );

  // SLICE PORTS
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    bss_slice_port #(
        .SLICE(s)
    ) u_slice_port (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .trk_sp_pick_valid_c7(trk_sp_pick_valid_c7[s]),
        .trk_sp_pick_c7      (trk_all_pick_c7),
        .dbuf_sp_word_c7     (dbuf_all_read_word_c7),
        .sp_trk_ready        (sp_trk_ready[s]),
        .slice_req_valid     (slice_req_valid[s]),
        .slice_req_ready     (slice_req_ready[s]),
        .slice_req_tag       (slice_req_tag[s]),
        .slice_req_line_addr (slice_req_line_addr[s]),
        .slice_req_data      (slice_req_data[s]),
        .slice_req_strobe    (slice_req_strobe[s]),
        .slice_req_partition (slice_req_partition[s]),
        .slice_req_way_mask  (slice_req_way_mask[s]),
        .slice_req_restart   (slice_req_restart[s]),
        .slice_rsp_valid     (slice_rsp_valid[s]),
        .slice_rsp_tag       (slice_rsp_tag[s]),
        .slice_rsp_nack      (slice_rsp_nack[s]),
        .sp_trk_ack          (sp_trk_ack[s]),
        .sp_trk_nack         (sp_trk_nack[s]),
        .sp_evt_error        (sp_evt_error[s])
    );
  end

  // MEMORY MASTER
  bss_mem_master u_mem_master (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .trk_mm_pick_valid_c7(trk_mm_pick_valid_c7),
      .trk_mm_pick_c7      (trk_all_pick_c7),
      .dbuf_mm_word_c7     (dbuf_all_read_word_c7),
      .mm_trk_ready        (mm_trk_ready),
      .mm_trk_b_valid      (mm_trk_b_valid),
      .mm_trk_b_index      (mm_trk_b_index),
      .mm_trk_b_resp       (mm_trk_b_resp),
      .rgt_mm_ar_valid     (rgt_mm_ar_valid),
      .mm_rgt_ar_ready     (mm_rgt_ar_ready),
      .rgt_mm_ar_id        (rgt_mm_ar_id),
      .rgt_mm_ar_addr      (rgt_mm_ar_addr),
      .rgt_mm_ar_len       (rgt_mm_ar_len),
      .rgt_mm_ar_size      (rgt_mm_ar_size),
      .rgt_mm_ar_burst     (rgt_mm_ar_burst),
      .rgt_mm_ar_lock      (rgt_mm_ar_lock),
      .rgt_mm_ar_cache     (rgt_mm_ar_cache),
      .rgt_mm_ar_prot      (rgt_mm_ar_prot),
      .rgt_mm_ar_hint      (rgt_mm_ar_hint),
      .rgt_mm_ar_range     (rgt_mm_ar_range),
      .mm_hgd_slot_busy    (mm_hgd_slot_busy),
      .mm_hgd_slot_range   (mm_hgd_slot_range),
      .rcf_mm_commit       (rcf_trk_commit),
      .rcf_mm_shrink       (rcf_all_shrink),
      .mm_rgs_read_hint    (mm_rgs_read_hint),
      .mm_rgs_hint_dropped (mm_rgs_hint_dropped),
      .mm_rgs_hint_drain   (mm_rgs_hint_drain),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awlock        (m_axi_awlock),
      .m_axi_awcache       (m_axi_awcache),
      .m_axi_awprot        (m_axi_awprot),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arlock        (m_axi_arlock),
      .m_axi_arcache       (m_axi_arcache),
      .m_axi_arprot        (m_axi_arprot),
      .m_axi_aruser        (m_axi_aruser),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .s_axi_rvalid        (mm_s_axi_rvalid),
      .s_axi_rready        (mm_s_axi_rready),
      .s_axi_rid           (mm_s_axi_rid),
      .s_axi_rdata         (mm_s_axi_rdata),
      .s_axi_rresp         (mm_s_axi_rresp),
      .s_axi_rlast         (mm_s_axi_rlast)
  );

  // READ DATA BY PORT
  assign mm_s_axi_rready = {s1_axi_rready, s0_axi_rready};
  assign s0_axi_rvalid = mm_s_axi_rvalid[0];
  assign s0_axi_rid = mm_s_axi_rid[0];
  assign s0_axi_rdata = mm_s_axi_rdata[0];
  assign s0_axi_rresp = mm_s_axi_rresp[0];
  assign s0_axi_rlast = mm_s_axi_rlast[0];
  assign s1_axi_rvalid = mm_s_axi_rvalid[1];
  assign s1_axi_rid = mm_s_axi_rid[1];
  assign s1_axi_rdata = mm_s_axi_rdata[1];
  assign s1_axi_rresp = mm_s_axi_rresp[1];
  assign s1_axi_rlast = mm_s_axi_rlast[1];

  // RECONFIGURATION
  bss_reconfig u_reconfig (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .rgs_rcf_commit        (rgs_rcf_commit),
      .rgs_rcf_bank_cfg      (rgs_all_bank_cfg),
      .trk_rcf_inflight_count(trk_rcf_inflight_count),
      .cls_rcf_read_inflight (cls_rcf_read_inflight),
      .rcf_all_active_bank   (rcf_all_active_bank),
      .rcf_all_shadow_locked (rcf_all_shadow_locked),
      .rcf_trk_commit        (rcf_trk_commit),
      .rcf_all_shrink        (rcf_all_shrink),
      .rcf_rgs_commit_done   (rcf_rgs_commit_done)
  );

  // REGISTERS AND EVENTS
  always_comb begin
    all_evt_error = '0;
    all_evt_error[ERR_SRC_SIDEBAND] = cls_evt_sideband;
    all_evt_error[ERR_SRC_RESERVED] = cls_evt_entry;
    all_evt_error[ERR_SRC_MEM] = trk_evt_mem;
    for (int s = 0; s < NUM_SLICES; s++) begin
      all_evt_error[ERR_SRC_SLICE_RSP+s] = sp_evt_error[s];
      all_evt_error[ERR_SRC_CREDIT+s] = cls_evt_credit[s];
    end
  end

  bss_event_log u_event_log (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .all_evt_error     (all_evt_error),
      .rgs_evt_pop       (rgs_evt_pop),
      .rgs_evt_clear_lost(rgs_evt_clear_lost),
      .evt_rgs_head      (evt_rgs_head),
      .evt_rgs_level     (evt_rgs_level),
      .evt_rgs_lost      (evt_rgs_lost)
  );

  bss_regs u_regs (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .apb_psel                 (apb_psel),
      .apb_penable              (apb_penable),
      .apb_pwrite               (apb_pwrite),
      .apb_paddr                (apb_paddr),
      .apb_pwdata               (apb_pwdata),
      .apb_pstrb                (apb_pstrb),
      .apb_pprot                (apb_pprot),
      .apb_prdata               (apb_prdata),
      .apb_pready               (apb_pready),
      .apb_pslverr              (apb_pslverr),
      .init_done                (init_done),
      .rcf_rgs_active_bank      (rcf_all_active_bank),
      .rcf_rgs_shadow_locked    (rcf_all_shadow_locked),
      .rcf_rgs_commit_done      (rcf_rgs_commit_done),
      .rgs_rcf_commit           (rgs_rcf_commit),
      .rgs_all_bank_cfg         (rgs_all_bank_cfg),
      .rgs_cls_tcam_access      (rgs_cls_tcam_access),
      .cls_rgs_tcam_rdata       (cls_rgs_tcam_rdata),
      .rgs_cls_tag_access       (rgs_cls_tag_access),
      .cls_rgs_tag_rdata        (cls_rgs_tag_rdata),
      .cls_rgs_tag_uncorrectable(cls_rgs_tag_uncorrectable),
      .cls_rgs_ecc              (cls_rgs_ecc),
      .cls_rgs_ecc_status       (cls_rgs_ecc_status),
      .rgs_cls_ecc_clear        (rgs_cls_ecc_clear),
      .cls_rgs_scope_error      (cls_rgs_scope_error),
      .rgs_cls_scope_error_clear(rgs_cls_scope_error_clear),
      .cls_rgs_scope_count      (cls_rgs_scope_count),
      .trk_rgs_stash            (trk_rgs_stash),
      .trk_rgs_nack_fallback    (trk_rgs_nack_fallback),
      .trk_rgs_redirect_fallback(trk_rgs_redirect_fallback),
      .cls_rgs_fallback         (cls_rgs_fallback),
      .cls_rgs_throttle         (cls_rgs_throttle),
      .trk_rgs_inflight_count   (trk_rcf_inflight_count),
      .cls_rgs_regulator_empty  (cls_rgs_regulator_empty),
      .mm_rgs_read_hint         (mm_rgs_read_hint),
      .mm_rgs_hint_dropped      (mm_rgs_hint_dropped),
      .mm_rgs_hint_drain        (mm_rgs_hint_drain),
      .rgs_evt_pop              (rgs_evt_pop),
      .rgs_evt_clear_lost       (rgs_evt_clear_lost),
      .evt_rgs_head             (evt_rgs_head),
      .evt_rgs_level            (evt_rgs_level),
      .evt_rgs_lost             (evt_rgs_lost),
      .irq                      (irq)
  );

endmodule
