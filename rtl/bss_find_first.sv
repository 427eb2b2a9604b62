// Lowest set bit of a vector, found by a binary tree.
module bss_find_first #(
    parameter int WIDTH = 128
) (
    input  logic [        WIDTH-1:0] in_vector,
    output logic                     found,
    output logic [$clog2(WIDTH)-1:0] index,
    output logic [        WIDTH-1:0] one_hot
);

  localparam int Levels = $clog2(WIDTH);
  localparam int Leaves = 1 << Levels;
  localparam int Nodes = 2 * Leaves - 1;

  if (WIDTH < 2) begin : g_width_check
    $error("bss_find_first needs WIDTH of at least 2");
  end

  // Nodes are stored heap order, root at 0 and the children of node k at
  // 2k+1 (lower bits) and 2k+2.
  logic [Nodes-1:0] node_found;
  logic [Nodes-1:0][Levels-1:0] node_index;
  logic [Levels:0][WIDTH-1:0] below_prefix;

  // LEAVES
  for (genvar leaf = 0; leaf < Leaves; leaf++) begin : g_leaf
    if (leaf < WIDTH) begin : g_used
      assign node_found[Leaves-1+leaf] = in_vector[leaf];
    end else begin : g_pad
      assign node_found[Leaves-1+leaf] = 1'b0;
    end
    assign node_index[Leaves-1+leaf] = '0;
  end

  // INDEX TREE
  for (genvar depth = 0; depth < Levels; depth++) begin : g_depth
    for (genvar position = 0; position < (1 << depth); position++) begin : g_node
      localparam int Node = (1 << depth) - 1 + position;
      localparam int Left = 2 * Node + 1;
      localparam int Right = 2 * Node + 2;
      localparam int HalfBit = Levels - depth - 1;

      localparam logic [Levels-1:0] RightBit = Levels'(1) << HalfBit;

      assign node_found[Node] = node_found[Left] || node_found[Right];
      assign node_index[Node] = node_found[Left] ? node_index[Left] : (node_index[Right] | RightBit);
    end
  end

  assign found = node_found[0];
  assign index = node_index[0];

  // ONE-HOT BY PREFIX OR
  // below_prefix[Levels][i] is set when any bit under i is set.
  assign below_prefix[0] = {in_vector[WIDTH-2:0], 1'b0};
  for (genvar step = 0; step < Levels; step++) begin : g_prefix
    assign below_prefix[step+1] = below_prefix[step] | (below_prefix[step] << (1 << step));
  end

  assign one_hot = in_vector & ~below_prefix[Levels];

endmodule
