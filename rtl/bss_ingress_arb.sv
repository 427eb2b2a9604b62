// Line and AR arbiter between the two ingress ports in front of the shared C0 entry.
module bss_ingress_arb
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rcf_ing_active_bank,

    // BEATS FROM THE PORTS
    input  beat_t        [NUM_PORTS-1:0] ing_arb_beat,
    input  logic         [NUM_PORTS-1:0] ing_arb_beat_valid,
    input  buffer_word_t [NUM_PORTS-1:0] ing_arb_word,
    output logic         [NUM_PORTS-1:0] arb_ing_hold_empty,

    // TRACKER AND PIPELINE
    input  logic                         trk_ing_free_valid,
    input  logic         [  INDEX_W-1:0] trk_ing_free_index,
    output logic                         ing_all_take_valid_c0,
    output logic         [  INDEX_W-1:0] ing_all_take_index_c0,
    output logic         [NUM_PORTS-1:0] ing_trk_accept_valid,
    output line_t                        ing_all_line_c1,
    output logic                         ing_dbuf_write_valid_c1,
    output logic         [  INDEX_W-1:0] ing_dbuf_write_index_c1,
    output buffer_word_t                 ing_dbuf_write_word_c1,

    // READ GATES AND CLASSIFY
    input  logic          [NUM_PORTS-1:0]                  rgt_ing_read_valid,
    input  read_request_t [NUM_PORTS-1:0]                  rgt_ing_read,
    output logic          [NUM_PORTS-1:0]                  ing_rgt_read_take,
    output logic          [NUM_PORTS-1:0]                  ing_rgt_held_valid,
    output logic          [NUM_PORTS-1:0][LINE_ADDR_W-1:0] ing_rgt_held_line_addr,
    output logic          [NUM_PORTS-1:0]                  ing_rgt_take_held,
    output logic                                           ing_cls_next_epoch
);

  // UNIT RESET
  logic rst_unit_n;

  bss_reset_stage u_reset_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_unit_n(rst_unit_n)
  );

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic              epoch;
    beat_t             beat;
    buffer_word_t      word;
  } candidate_t;

  // C1 fields of a write line or an AR, all but the valid bits and the index
  typedef struct packed {
    logic [AR_SLOT_W-1:0]   read_slot;
    logic [PAGE_LINE_W-1:0] read_span;
    logic [PORT_W-1:0]      port;
    logic                   epoch;
    beat_t                  beat;
  } entry_t;

  logic [NUM_PORTS-1:0] hold_valid_q;
  logic [NUM_PORTS-1:0] hold_epoch_q;
  beat_t [NUM_PORTS-1:0] hold_beat_q;
  buffer_word_t [NUM_PORTS-1:0] hold_word_q;
  logic [PORT_W-1:0] pointer_q;  // round-robin pointer, the port that goes first
  logic [PORT_W-1:0] older_q;  // older held line while both ports hold one
  logic [NUM_PORTS-1:0] hold_load;
  logic [NUM_PORTS-1:0] hold_take;

  logic held_any;
  logic [PORT_W-1:0] held_port;  // port of the first held line
  logic [PORT_W-1:0] new_port;  // port of the first new beat
  logic take_new;
  candidate_t held_candidate;
  candidate_t new_candidate;

  logic [PORT_W-1:0] read_pointer_q;  // gate whose AR goes first when both offer
  logic write_first_q;  // a write entered C0 less recently than an AR
  logic read_any;
  logic [PORT_W-1:0] read_port;
  logic write_blocked;
  logic read_wins;  // the AR enters whatever the W handshakes do
  logic read_enter;
  entry_t read_entry;

  logic line_valid_q;
  logic line_read_q;
  entry_t line_q;
  buffer_word_t word_q;
  logic [INDEX_W-1:0] line_index_q;

  // HELD PRIORITY
  assign held_any = |hold_valid_q;
  assign held_port = (hold_valid_q[0] && hold_valid_q[1]) ? older_q : hold_valid_q[1];
  assign held_candidate = '{
          port: held_port,
          epoch: hold_epoch_q[held_port],
          beat: hold_beat_q[held_port],
          word: hold_word_q[held_port]
      };

  // NEW BEAT PRIORITY
  // Only the two W handshakes arrive late. They pick the new beat's port and
  // gate the take, and everything they choose between comes from flops or
  // from the ports' beat fields.
  assign new_port = ing_arb_beat_valid[pointer_q] ? pointer_q : ~pointer_q;
  assign new_candidate = '{
          port: new_port,
          epoch: rcf_ing_active_bank,
          beat: ing_arb_beat[new_port],
          word: ing_arb_word[new_port]
      };

  // READ PRIORITY
  // The gates' offers, the turn flag, the holding valids and the free entry
  // are all registered, so every case but one is settled before the W
  // handshakes arrive. They decide only an AR against a new beat on the
  // write's turn.
  assign read_any = |rgt_ing_read_valid;
  assign read_port = (&rgt_ing_read_valid) ? read_pointer_q : rgt_ing_read_valid[1];
  assign write_blocked = read_any && !write_first_q;
  assign read_wins = read_any && (!write_first_q || !trk_ing_free_valid);
  assign read_enter = read_wins || (read_any && !held_any && !(|ing_arb_beat_valid));

  assign read_entry = '{
          read_slot: rgt_ing_read[read_port].slot,
          read_span: rgt_ing_read[read_port].span,
          port: read_port,
          epoch: ing_cls_next_epoch,
          beat: '{
              record: '0,
              line_addr: rgt_ing_read[read_port].line_addr,
              awid: rgt_ing_read[read_port].arid,
              user: rgt_ing_read[read_port].user,
              awprot: rgt_ing_read[read_port].arprot,
              awcache: rgt_ing_read[read_port].arcache
          }
      };

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      ing_rgt_read_take[p] = read_enter && read_port == PORT_W'(p);
    end
  end

  // C0 TAKE
  assign take_new = !held_any && (|ing_arb_beat_valid);
  assign ing_all_take_valid_c0 = trk_ing_free_valid && !write_blocked && (held_any || take_new);
  assign ing_all_take_index_c0 = trk_ing_free_index;
  assign ing_trk_accept_valid = ing_arb_beat_valid;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      hold_take[p] = trk_ing_free_valid && !write_blocked && held_any && held_port == PORT_W'(p);
      hold_load[p] = ing_arb_beat_valid[p]
          && !(trk_ing_free_valid && !write_blocked && take_new && new_port == PORT_W'(p));
    end
  end

  assign ing_rgt_take_held = hold_take;

  // HOLDING REGISTERS
  // A port accepts no beat while its register is full, so a load and a take
  // of the same register never meet.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      hold_valid_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (hold_load[p] || hold_take[p]) begin
          hold_valid_q[p] <= hold_load[p];
        end
      end
    end
  end

  // An empty register captures its port's beat fields in every cycle, so the
  // late W handshake sets only the valid bit and never enables the wide flops.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      hold_epoch_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!hold_valid_q[p]) begin
          hold_epoch_q[p] <= rcf_ing_active_bank;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!hold_valid_q[p]) begin
        hold_beat_q[p] <= ing_arb_beat[p];
        hold_word_q[p] <= ing_arb_word[p];
      end
    end
  end

  // AGE AND ROUND ROBIN
  // While both registers are full the older one keeps its place. Otherwise a
  // line held now is older than any beat accepted now, and of two beats
  // accepted together the pointer's goes first.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      older_q <= '0;
    end else if (!(hold_valid_q[0] && hold_valid_q[1])) begin
      older_q <= held_any ? held_port : pointer_q;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      pointer_q <= '0;
    end else if (&ing_arb_beat_valid) begin
      pointer_q <= ~pointer_q;
    end
  end

  // READ POINTER AND TURN
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      read_pointer_q <= '0;
    end else if (read_enter) begin
      read_pointer_q <= ~read_port;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      write_first_q <= 1'b1;
    end else if (read_enter || ing_all_take_valid_c0) begin
      write_first_q <= read_enter;
    end
  end

  // C1 LINE
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      line_valid_q <= 1'b0;
      line_read_q  <= 1'b0;
    end else begin
      line_valid_q <= ing_all_take_valid_c0;
      line_read_q  <= read_enter;
    end
  end

  // Loaded whenever an entry or an AR is offered, taken or not, to keep the
  // handshakes off the enables. The valid flops above mark the cycles that
  // carry a line or an AR.
  always_ff @(posedge clk) begin
    if (trk_ing_free_valid || read_any) begin
      if (read_enter) begin
        line_q <= read_entry;
      end else if (held_any) begin
        line_q <= '{
            read_slot: '0,
            read_span: '0,
            port: held_candidate.port,
            epoch: held_candidate.epoch,
            beat: held_candidate.beat
        };
      end else begin
        line_q <= '{
            read_slot: '0,
            read_span: '0,
            port: new_candidate.port,
            epoch: new_candidate.epoch,
            beat: new_candidate.beat
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trk_ing_free_valid) begin
      word_q <= held_any ? held_candidate.word : new_candidate.word;
      line_index_q <= trk_ing_free_index;
    end
  end

  assign ing_all_line_c1 = '{
          valid: line_valid_q,
          read: line_read_q,
          read_slot: line_q.read_slot,
          read_span: line_q.read_span,
          port: line_q.port,
          index: line_index_q,
          record: line_q.beat.record,
          epoch: line_q.epoch,
          line_addr: line_q.beat.line_addr,
          awid: line_q.beat.awid,
          user: line_q.beat.user,
          awprot: line_q.beat.awprot,
          awcache: line_q.beat.awcache
      };

  assign ing_dbuf_write_valid_c1 = line_valid_q;
  assign ing_dbuf_write_index_c1 = line_index_q;
  assign ing_dbuf_write_word_c1 = word_q;

  // PORTS AND CLASSIFY
  assign arb_ing_hold_empty = ~hold_valid_q;
  assign ing_rgt_held_valid = hold_valid_q;
  assign ing_cls_next_epoch = held_any ? hold_epoch_q[held_port] : rcf_ing_active_bank;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      ing_rgt_held_line_addr[p] = hold_beat_q[p].line_addr;
    end
  end

endmodule
