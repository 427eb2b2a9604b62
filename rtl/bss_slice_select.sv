// Target slice and effective way mask of a tag entry.
module bss_slice_select
  import bss_pkg::*;
(
    input tag_entry_t                                       entry,
    input logic           [   LINE_ADDR_W-1:0]              line_addr,
    input logic           [  NUM_CLUSTERS-1:0][SLICE_W-1:0] cluster_map,
    input partition_cfg_t [NUM_PARTITIONS-1:0]              partitions,

    output logic [SLICE_W-1:0] slice,
    output logic               home,     // each line of a read to its own home slice
    output logic [  WAY_W-1:0] way_mask
);

  always_comb begin
    if (entry.forced_valid) begin
      slice = entry.forced_slice;
    end else if (entry.action == ACTION_STASH_NEAR) begin
      slice = cluster_map[entry.cluster];
    end else begin
      slice = home_slice(line_addr);
    end
  end

  assign home = (entry.action == ACTION_STASH_HOME) && !entry.forced_valid;

  assign way_mask = entry.way_mask & partitions[entry.partition].way_mask;

endmodule
