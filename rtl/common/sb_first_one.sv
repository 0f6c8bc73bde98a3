// Index of the lowest set bit, found by a balanced tree of two-input nodes
module sb_first_one #(
    parameter  int unsigned WIDTH     = 8,
    localparam int unsigned IndexBits = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [    WIDTH-1:0] bits_i,
    output logic                 valid_o,
    output logic [IndexBits-1:0] index_o
);

  localparam int unsigned Levels = (WIDTH > 1) ? $clog2(WIDTH) : 0;
  localparam int unsigned Leaves = 1 << Levels;

  // Each node keeps the lower half's answer when it has one
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Nodes = Leaves >> level;

    logic [Nodes-1:0]                valid;
    logic [Nodes-1:0][IndexBits-1:0] index;

    if (level == 0) begin : g_leaf
      for (genvar leaf = 0; leaf < Nodes; leaf++) begin : g_node
        if (leaf < WIDTH) begin : g_used
          assign valid[leaf] = bits_i[leaf];
        end else begin : g_pad
          assign valid[leaf] = 1'b0;
        end
        assign index[leaf] = '0;
      end
    end else begin : g_inner
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        logic                 low_valid;
        logic                 high_valid;
        logic [IndexBits-1:0] low_index;
        logic [IndexBits-1:0] high_index;

        assign low_valid   = g_level[level-1].valid[2*node];
        assign high_valid  = g_level[level-1].valid[2*node+1];
        assign low_index   = g_level[level-1].index[2*node];
        assign high_index  = g_level[level-1].index[2*node+1];
        assign valid[node] = low_valid || high_valid;
        assign index[node] = low_valid ? low_index : (high_index | IndexBits'(1 << (level - 1)));
      end
    end
  end

  assign valid_o = g_level[Levels].valid[0];
  assign index_o = g_level[Levels].index[0];

endmodule
