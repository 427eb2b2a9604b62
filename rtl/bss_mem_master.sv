// AXI4 master to the memory controller for fallback writes and passed-through reads.
module bss_mem_master
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PICKS FROM THE TRACKER
    input  logic                       trk_mm_pick_valid_c7,
    input  pick_t                      trk_mm_pick_c7,
    input  buffer_word_t               dbuf_mm_word_c7,
    output logic                       mm_trk_ready,
    output logic                       mm_trk_b_valid,
    output logic         [INDEX_W-1:0] mm_trk_b_index,
    output axi_resp_e                  mm_trk_b_resp,

    // READS FROM THE READ GATES
    input  logic        [NUM_PORTS-1:0]                  rgt_mm_ar_valid,
    output logic        [NUM_PORTS-1:0]                  mm_rgt_ar_ready,
    input  logic        [NUM_PORTS-1:0][   AXI_ID_W-1:0] rgt_mm_ar_id,
    input  logic        [NUM_PORTS-1:0][     ADDR_W-1:0] rgt_mm_ar_addr,
    input  logic        [NUM_PORTS-1:0][  AXI_LEN_W-1:0] rgt_mm_ar_len,
    input  logic        [NUM_PORTS-1:0][ AXI_SIZE_W-1:0] rgt_mm_ar_size,
    input  logic        [NUM_PORTS-1:0][AXI_BURST_W-1:0] rgt_mm_ar_burst,
    input  logic        [NUM_PORTS-1:0]                  rgt_mm_ar_lock,
    input  logic        [NUM_PORTS-1:0][AXI_CACHE_W-1:0] rgt_mm_ar_cache,
    input  logic        [NUM_PORTS-1:0][ AXI_PROT_W-1:0] rgt_mm_ar_prot,
    input  hint_t       [NUM_PORTS-1:0]                  rgt_mm_ar_hint,
    input  line_range_t [NUM_PORTS-1:0]                  rgt_mm_ar_range,

    // HINT SLOTS AND MARKS
    output logic        [NUM_HINT_SLOTS-1:0] mm_hgd_slot_busy,
    output line_range_t [NUM_HINT_SLOTS-1:0] mm_hgd_slot_range,
    input  logic                             rcf_mm_commit,
    input  logic        [NUM_PARTITIONS-1:0] rcf_mm_shrink,
    output part_event_t                      mm_rgs_read_hint,
    output logic                             mm_rgs_hint_dropped,
    output logic                             mm_rgs_hint_drain,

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

    // All writes use ID 0, so BID carries nothing.
    /* verilator lint_off UNUSEDSIGNAL */
    (* unused *) input logic [MEM_ID_W-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic [  AXI_RESP_W-1:0] m_axi_bresp,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    output logic [    MEM_ID_W-1:0] m_axi_arid,
    output logic [      ADDR_W-1:0] m_axi_araddr,
    output logic [   AXI_LEN_W-1:0] m_axi_arlen,
    output logic [  AXI_SIZE_W-1:0] m_axi_arsize,
    output logic [ AXI_BURST_W-1:0] m_axi_arburst,
    output logic                    m_axi_arlock,
    output logic [ AXI_CACHE_W-1:0] m_axi_arcache,
    output logic [  AXI_PROT_W-1:0] m_axi_arprot,
    output logic [ARUSER_MEM_W-1:0] m_axi_aruser,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    input  logic [    MEM_ID_W-1:0] m_axi_rid,
    input  logic [      DATA_W-1:0] m_axi_rdata,
    input  logic [  AXI_RESP_W-1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,

    // UPSTREAM READ DATA
    output logic [NUM_PORTS-1:0]                 s_axi_rvalid,
    input  logic [NUM_PORTS-1:0]                 s_axi_rready,
    output logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] s_axi_rid,
    output logic [NUM_PORTS-1:0][    DATA_W-1:0] s_axi_rdata,
    output logic [NUM_PORTS-1:0][AXI_RESP_W-1:0] s_axi_rresp,
    output logic [NUM_PORTS-1:0]                 s_axi_rlast
);

  // UNIT RESET
  logic rst_unit_n;

  bss_reset_stage u_reset_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_unit_n(rst_unit_n)
  );

  localparam int QueueDepth = 4;
  localparam int QueueCountWidth = $clog2(QueueDepth + 1);
  localparam logic [2:0] ReadyLimit = 3'd2;

  typedef struct packed {
    pick_t        pick;
    buffer_word_t word;
  } mem_write_t;

  typedef struct packed {
    logic [MEM_ID_W-1:0]    id;
    hint_t                  user;
    logic [ADDR_W-1:0]      addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic                   lock;
    logic [AXI_CACHE_W-1:0] cache;
    logic [AXI_PROT_W-1:0]  prot;
  } memory_read_t;

  // Set on the first edge after reset. BREADY and the R path are held low
  // until then.
  logic active_q;

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // WRITE QUEUE
  // AW and W are driven from the queue head, so a handshake moves only the
  // read pointer and the sent flags, and never the stored writes.
  mem_write_t pick_write_c7;
  mem_write_t head_write;
  logic head_valid;
  logic aw_sent_q;  // the head's AW has handshaken
  logic w_sent_q;  // the head's W has handshaken
  logic write_done;
  logic [QueueCountWidth-1:0] queue_count;
  logic [2:0] occupancy;
  logic [2:0] occupancy_next;

  assign pick_write_c7.pick = trk_mm_pick_c7;
  assign pick_write_c7.word = dbuf_mm_word_c7;

  // AW and W of the head write complete independently, in either order.
  assign write_done = head_valid && (aw_sent_q || m_axi_awready) && (w_sent_q || m_axi_wready);

  // The tracker never delivers a pick without room, so the queue's own
  // in_ready is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  bss_fifo #(
      .WIDTH($bits(mem_write_t)),
      .DEPTH(QueueDepth)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_unit_n),
      .in_valid (trk_mm_pick_valid_c7),
      .in_ready (),
      .in_data  (pick_write_c7),
      .out_valid(head_valid),
      .out_ready(write_done),
      .out_data (head_write),
      .count    (queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign occupancy = queue_count;
  assign occupancy_next = occupancy + 3'(trk_mm_pick_valid_c7) - 3'(write_done);

  // SENT FLAGS
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      aw_sent_q <= 1'b0;
    end else if (write_done || m_axi_awready) begin
      aw_sent_q <= head_valid && !write_done;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      w_sent_q <= 1'b0;
    end else if (write_done || m_axi_wready) begin
      w_sent_q <= head_valid && !write_done;
    end
  end

  // AW AND W CHANNELS
  assign m_axi_awvalid = head_valid && !aw_sent_q;
  assign m_axi_awid = '0;
  assign m_axi_awaddr = {head_write.pick.line_addr, LINE_OFFSET_W'(0)};
  assign m_axi_awlen = '0;
  assign m_axi_awsize = AXI_SIZE_W'(LINE_SIZE_CODE);
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = head_write.pick.awcache;
  assign m_axi_awprot = head_write.pick.awprot;

  assign m_axi_wvalid = head_valid && !w_sent_q;
  assign m_axi_wdata = head_write.word.data;
  assign m_axi_wstrb = head_write.word.strobe;
  assign m_axi_wlast = 1'b1;

  // READY TO THE TRACKER
  // The ready is registered from the next occupancy, so the tracker's pick
  // starts from a flop and still sees the value of the current state. Every
  // pick is taken, so only the pick and the completed write move the count.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      mm_trk_ready <= 1'b1;
    end else begin
      mm_trk_ready <= (occupancy_next <= ReadyLimit);
    end
  end

  // OUTSTANDING WRITES
  logic b_taken;
  logic outstanding_valid;
  logic [INDEX_W-1:0] oldest_index;
  // Only the bound checker reads the count.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *) logic [MEM_OUTSTANDING_W-1:0] outstanding_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_axi_bready = active_q;
  assign b_taken = m_axi_bvalid && active_q && outstanding_valid;

  // The tracker holds at most MEM_OUTSTANDING picks from pick to B, so this
  // FIFO cannot fill while a write completes.
  /* verilator lint_off PINCONNECTEMPTY */
  bss_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(MEM_OUTSTANDING)
  ) u_outstanding (
      .clk      (clk),
      .rst_n    (rst_unit_n),
      .in_valid (write_done),
      .in_ready (),
      .in_data  (head_write.pick.tag),
      .out_valid(outstanding_valid),
      .out_ready(b_taken),
      .out_data (oldest_index),
      .count    (outstanding_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // B TO THE TRACKER
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      mm_trk_b_valid <= 1'b0;
      mm_trk_b_index <= '0;
      mm_trk_b_resp  <= RESP_OKAY;
    end else begin
      mm_trk_b_valid <= b_taken;
      if (b_taken) begin
        mm_trk_b_index <= oldest_index;
        mm_trk_b_resp  <= axi_resp_e'(m_axi_bresp);
      end
    end
  end

  // READ ARBITRATION
  if (NUM_PORTS != 2) begin : g_port_check
    $error("bss_mem_master arbitrates exactly two read gates");
  end

  // The grant is registered, and so is each gate's ready, which is the skid's
  // and the read table's next room ANDed with the next grant. A gate then sees
  // a flop as it did with one port, and the select's fanout stays off its
  // issue path. A port that becomes valid while the grant names an idle port
  // loses one cycle.
  logic [PORT_W-1:0] read_grant_q;
  logic [NUM_PORTS-1:0] read_ready_q;
  logic [PORT_W-1:0] read_other;
  logic [PORT_W-1:0] grant_next;
  logic skid_in_ready;
  logic skid_room_next;
  logic read_taken;
  logic grant_waiting;
  memory_read_t read_in;
  memory_read_t read_out;
  logic table_free_next;
  hint_t grant_hint;
  logic hint_placed;
  logic slot_found;
  // Only the bound checker reads the slot number.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *) logic [HINT_SLOT_W-1:0] slot_free_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mm_rgt_ar_ready = read_ready_q;
  assign read_other = ~read_grant_q;
  assign read_taken = |(rgt_mm_ar_valid & read_ready_q);
  assign grant_waiting = rgt_mm_ar_valid[read_grant_q] && !read_ready_q[read_grant_q];

  // The grant moves to the other port when that port is waiting and the
  // granted one was just served or has nothing to send.
  assign grant_next = (rgt_mm_ar_valid[read_other] && !grant_waiting) ? read_other : read_grant_q;

  // The skid has room next cycle when its output moves or its spare entry
  // stays empty, as in bss_skid.
  assign skid_room_next = !m_axi_arvalid || m_axi_arready || (skid_in_ready && !read_taken);

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      read_grant_q <= '0;
    end else begin
      read_grant_q <= grant_next;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      read_ready_q <= NUM_PORTS'(1);
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        read_ready_q[p] <= skid_room_next && table_free_next &&
            (grant_next == PORT_W'($unsigned(p)));
      end
    end
  end

  assign read_in.id = {read_grant_q, rgt_mm_ar_id[read_grant_q]};
  // The skid stores its input only for a taken read, so ARUSER leaves out
  // read_taken.
  assign read_in.user = (grant_hint.valid && slot_found) ? grant_hint : '0;
  assign read_in.addr = rgt_mm_ar_addr[read_grant_q];
  assign read_in.len = rgt_mm_ar_len[read_grant_q];
  assign read_in.size = rgt_mm_ar_size[read_grant_q];
  assign read_in.burst = rgt_mm_ar_burst[read_grant_q];
  assign read_in.lock = rgt_mm_ar_lock[read_grant_q];
  assign read_in.cache = rgt_mm_ar_cache[read_grant_q];
  assign read_in.prot = rgt_mm_ar_prot[read_grant_q];

  bss_skid #(
      .WIDTH($bits(memory_read_t))
  ) u_read_skid (
      .clk      (clk),
      .rst_n    (rst_unit_n),
      .in_valid (read_taken),
      .in_ready (skid_in_ready),
      .in_data  (read_in),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (read_out)
  );

  assign m_axi_arid = read_out.id;
  assign m_axi_araddr = read_out.addr;
  assign m_axi_arlen = read_out.len;
  assign m_axi_arsize = read_out.size;
  assign m_axi_arburst = read_out.burst;
  assign m_axi_arlock = read_out.lock;
  assign m_axi_arcache = read_out.cache;
  assign m_axi_arprot = read_out.prot;
  assign m_axi_aruser = read_out.user;

  // READ TABLE
  // Only the bound checker reads the ended entry.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *) logic table_free_valid;
  (* unused *) logic table_ended_valid;
  (* unused *) logic [READ_W-1:0] table_ended_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [READ_W-1:0] table_free_index;
  logic last_beat;
  logic last_beat_q;
  logic [MEM_ID_W-1:0] last_id_q;
  logic table_new_head;
  logic table_successor_valid;
  logic [READ_W-1:0] table_successor_index;

  assign last_beat = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  // The table ends a read in the cycle after its last beat. Comparing the RID
  // with the 128 head entries in its arrival cycle missed the clock, so the
  // beat is registered first. The hint slots still free in the beat's cycle.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      last_beat_q <= 1'b0;
    end else begin
      last_beat_q <= last_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (last_beat) begin
      last_id_q <= m_axi_rid;
    end
  end

  // Each gate's read is offered with its port above the ARID. The slots take
  // the new read's head flag a cycle late, from flops.
  logic [NUM_PORTS-1:0][MEM_ID_W-1:0] port_read_id;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_read_id
    assign port_read_id[p] = {PORT_W'($unsigned(p)), rgt_mm_ar_id[p]};
  end

  /* verilator lint_off PINCONNECTEMPTY */
  bss_read_table #(
      .ENTRIES(NUM_READS),
      .ID_W   (MEM_ID_W),
      .SOURCES(NUM_PORTS)
  ) u_read_table (
      .clk             (clk),
      .rst_n           (rst_unit_n),
      .free_valid      (table_free_valid),
      .free_index      (table_free_index),
      .free_next       (table_free_next),
      .alloc_valid     (read_taken),
      .alloc_source    (NUM_PORTS'(1) << read_grant_q),
      .alloc_ids       (port_read_id),
      .alloc_head      (),
      .new_head        (table_new_head),
      .end_valid       (last_beat_q),
      .end_id          (last_id_q),
      .ended_valid     (table_ended_valid),
      .ended_index     (table_ended_index),
      .ended_next_valid(table_successor_valid),
      .ended_next_index(table_successor_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // HINT SLOTS
  logic [NUM_HINT_SLOTS-1:0] slot_busy_q;
  logic [NUM_HINT_SLOTS-1:0] slot_mark_q;
  line_range_t [NUM_HINT_SLOTS-1:0] slot_range_q;
  logic [NUM_HINT_SLOTS-1:0][PARTITION_W-1:0] slot_partition_q;
  logic [NUM_HINT_SLOTS-1:0][MEM_ID_W-1:0] slot_id_q;
  logic [NUM_HINT_SLOTS-1:0][READ_W-1:0] slot_entry_q;  // the read's table entry
  logic [NUM_HINT_SLOTS-1:0] slot_head_q;  // oldest of its ID before the previous cycle's beat
  logic [NUM_HINT_SLOTS-1:0] slot_fresh_q;  // first free slot in the previous cycle
  logic [NUM_HINT_SLOTS-1:0] slot_head;
  logic [NUM_HINT_SLOTS-1:0] slot_take;
  logic [NUM_HINT_SLOTS-1:0] slot_release;
  logic [NUM_HINT_SLOTS-1:0] slot_busy_next;
  logic [NUM_HINT_SLOTS-1:0] slot_free_one_hot;
  line_range_t grant_range;
  logic hint_wanted;
  logic [NUM_PORTS-1:0] port_hinted;  // the port's read would take a slot
  logic [NUM_PORTS-1:0] port_marked;  // and mark it
  logic drain_q;

  assign grant_hint  = rgt_mm_ar_hint[read_grant_q];
  assign grant_range = rgt_mm_ar_range[read_grant_q];
  assign hint_wanted = read_taken && grant_hint.valid;

  // Taken from the busy flops, so a slot freed by a last beat is offered
  // from the next cycle and never in the cycle of the beat.
  bss_find_first #(
      .WIDTH(NUM_HINT_SLOTS)
  ) u_free_slot (
      .in_vector(~slot_busy_q),
      .found    (slot_found),
      .index    (slot_free_index),
      .one_hot  (slot_free_one_hot)
  );

  // Only the granted port has its ready high, so each port's hint is
  // qualified ahead of its valid, and the late valid meets only the last
  // gates of the placement and the drain flag.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_hint
    assign port_hinted[p] = read_ready_q[p] && rgt_mm_ar_hint[p].valid && slot_found;
    assign port_marked[p] = port_hinted[p] && rcf_mm_commit
        && rcf_mm_shrink[rgt_mm_ar_hint[p].partition];
  end

  assign hint_placed = (rgt_mm_ar_valid & port_hinted) != '0;
  assign slot_take   = hint_placed ? slot_free_one_hot : '0;

  // SLOT RELEASE
  // Each slot keeps its read's memory ID and head flag and compares the RID
  // itself, in the cycle of the beat. The table ends the previous cycle's
  // beat now, and the successor it names is the oldest of its ID from now on,
  // so two last beats of one ID in a row free their slots in order. A slot
  // taken in the previous cycle takes its head flag from the table's
  // new_head, which keeps the table's tail compare off the slot flops.
  logic [NUM_HINT_SLOTS-1:0] slot_head_held;  // head flag from flops
  logic [NUM_HINT_SLOTS-1:0] slot_successor;

  for (genvar k = 0; k < NUM_HINT_SLOTS; k++) begin : g_slot_release
    assign slot_head_held[k] = slot_fresh_q[k] ? table_new_head : slot_head_q[k];
    assign slot_successor[k] = table_successor_valid && table_successor_index == slot_entry_q[k];
    assign slot_head[k] = slot_head_held[k] || slot_successor[k];
    assign slot_release[k] = last_beat && slot_busy_q[k] && slot_head[k]
        && (slot_id_q[k] == m_axi_rid);
  end

  assign slot_busy_next = (slot_busy_q & ~slot_release) | slot_take;

  // MARKS
  // Marks are set on the slots held at the end of the commit's pulse cycle,
  // the slot taken in that cycle included. The taken slot's mark comes from
  // the gate's late hint, so it is held in one flop and read from there by
  // the slot taken in the previous cycle.
  logic [NUM_HINT_SLOTS-1:0] slot_mark;
  logic [NUM_HINT_SLOTS-1:0] held_marked;  // before this cycle's release
  logic [NUM_HINT_SLOTS-1:0] held_mark_next;
  logic take_marked;
  logic take_marked_q;

  always_comb begin
    for (int k = 0; k < NUM_HINT_SLOTS; k++) begin
      slot_mark[k] = slot_fresh_q[k] ? take_marked_q : slot_mark_q[k];
      held_marked[k] = slot_busy_q[k]
          && (slot_mark[k] || (rcf_mm_commit && rcf_mm_shrink[slot_partition_q[k]]));
    end
  end

  assign held_mark_next = held_marked & ~slot_release;
  assign take_marked = rcf_mm_commit && rcf_mm_shrink[grant_hint.partition];

  // DRAIN FLAG
  // A last beat ends exactly one read, so at most one slot is released in a
  // cycle. The flag therefore stays set while two held slots are marked, and
  // with one marked slot only that slot's release is formed again from its
  // fields, muxed by the marks. The successor index then meets one compare,
  // and not the release of every slot ahead of the OR. The marks are counted
  // up to two by a pair tree.
  localparam int CountLevels = $clog2(NUM_HINT_SLOTS);

  logic [CountLevels:0][NUM_HINT_SLOTS-1:0] level_any;
  logic [CountLevels:0][NUM_HINT_SLOTS-1:0] level_twice;
  logic marked_any;
  logic marked_twice;
  logic [READ_W-1:0] marked_entry;
  logic [MEM_ID_W-1:0] marked_id;
  logic marked_head;
  logic marked_release;

  assign level_any[0]   = held_marked;
  assign level_twice[0] = '0;

  for (genvar level = 0; level < CountLevels; level++) begin : g_mark_count
    localparam int Pairs = NUM_HINT_SLOTS >> (level + 1);

    for (genvar pair = 0; pair < NUM_HINT_SLOTS; pair++) begin : g_pair
      if (pair < Pairs) begin : g_used
        assign level_any[level+1][pair] = level_any[level][2*pair] || level_any[level][2*pair+1];
        assign level_twice[level+1][pair] = level_twice[level][2*pair]
            || level_twice[level][2*pair+1]
            || (level_any[level][2*pair] && level_any[level][2*pair+1]);
      end else begin : g_unused
        assign level_any[level+1][pair]   = 1'b0;
        assign level_twice[level+1][pair] = 1'b0;
      end
    end
  end

  assign marked_any   = level_any[CountLevels][0];
  assign marked_twice = level_twice[CountLevels][0];

  always_comb begin
    marked_entry = '0;
    marked_id = '0;
    marked_head = 1'b0;
    for (int k = 0; k < NUM_HINT_SLOTS; k++) begin
      if (held_marked[k]) begin
        marked_entry = marked_entry | slot_entry_q[k];
        marked_id = marked_id | slot_id_q[k];
        marked_head = marked_head | slot_head_held[k];
      end
    end
  end

  assign marked_release = last_beat && (marked_id == m_axi_rid)
      && (marked_head || (table_successor_valid && table_successor_index == marked_entry));

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      slot_busy_q <= '0;
      slot_mark_q <= '0;
      slot_head_q <= '0;
      slot_fresh_q <= '0;
      take_marked_q <= 1'b0;
      drain_q <= 1'b0;
    end else begin
      slot_busy_q <= slot_busy_next;
      slot_mark_q <= held_mark_next;
      slot_head_q <= slot_head;
      slot_fresh_q <= slot_free_one_hot;
      take_marked_q <= take_marked;
      drain_q <= marked_twice || (marked_any && !marked_release)
          || ((rgt_mm_ar_valid & port_marked) != '0);
    end
  end

  // SLOT FIELDS
  // The first free slot loads the granted read's fields in every cycle, taken
  // or not, so only the busy flags wait for the grant. A free slot's fields
  // and head flag are never read.
  for (genvar k = 0; k < NUM_HINT_SLOTS; k++) begin : g_slot_fields
    always_ff @(posedge clk) begin
      if (slot_free_one_hot[k]) begin
        slot_range_q[k] <= grant_range;
        slot_partition_q[k] <= grant_hint.partition;
        slot_id_q[k] <= read_in.id;
        slot_entry_q[k] <= table_free_index;
      end
    end
  end

  assign mm_hgd_slot_busy = slot_busy_q;
  assign mm_hgd_slot_range = slot_range_q;
  assign mm_rgs_hint_drain = drain_q;

  // HINT EVENTS
  assign mm_rgs_read_hint.valid = hint_placed;
  assign mm_rgs_read_hint.partition = hint_placed ? grant_hint.partition : '0;
  assign mm_rgs_hint_dropped = hint_wanted && !slot_found;

  // READ DATA BY PORT
  logic [PORT_W-1:0] read_port;

  assign read_port = m_axi_rid[MEM_ID_W-1-:PORT_W];
  // RREADY is gated by RVALID, so an unknown RID between beats cannot make it
  // unknown.
  assign m_axi_rready = m_axi_rvalid && s_axi_rready[read_port] && active_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_read_data
    assign s_axi_rvalid[p] = m_axi_rvalid && active_q && (read_port == PORT_W'($unsigned(p)));
    assign s_axi_rid[p] = m_axi_rid[AXI_ID_W-1:0];
    assign s_axi_rdata[p] = m_axi_rdata;
    assign s_axi_rresp[p] = m_axi_rresp;
    assign s_axi_rlast[p] = m_axi_rlast;
  end

endmodule
