// Tree pseudo-LRU per set and victim choice
//
// Each set keeps Ways-1 tree bits in flops, read and updated at S3. A bit
// points to the half holding the older ways. We give two victims from the
// same bits: one among the evictable ways in the request's way mask, and a
// fallback among every evictable way. Each is the lowest invalid way of its
// group if there is one, otherwise the tree walk that turns away from any
// half with none of the group's ways. Ways held for another request's wake
// are in neither group.
module sb_replace #(
    parameter  sb_pkg::cfg_t CFG     = sb_pkg::CfgQpc,
    localparam int unsigned  Ways    = CFG.ways,
    localparam int unsigned  WayBits = $clog2(CFG.ways),
    localparam int unsigned  SetBits = $clog2(CFG.sets)
) (
    input  logic               clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Victim choice at S3
    input  logic [SetBits-1:0] query_set_i,
    input  logic [   Ways-1:0] invalid_i,
    input  logic [   Ways-1:0] evictable_i,
    input  logic [   Ways-1:0] mask_i,
    input  logic [   Ways-1:0] held_i,
    output logic               victim_valid_o,
    output logic [WayBits-1:0] victim_way_o,
    output logic               fallback_valid_o,
    output logic [WayBits-1:0] fallback_way_o,
    // Use of a way at S3
    input  logic               touch_valid_i,
    input  logic [SetBits-1:0] touch_set_i,
    input  logic [WayBits-1:0] touch_way_i
);

  localparam int unsigned TreeBits = Ways - 1;

  logic [TreeBits-1:0] tree_q      [CFG.sets];

  // Victim walks
  logic [TreeBits-1:0] query_tree;
  logic [    Ways-1:0] open_ways;
  logic [    Ways-1:0] mask_ways;

  assign query_tree = tree_q[query_set_i];
  assign open_ways  = evictable_i & ~held_i;
  assign mask_ways  = open_ways & mask_i;

  function automatic logic [WayBits-1:0] first_way(logic [Ways-1:0] ways);
    first_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (ways[w]) first_way = WayBits'(w);
    end
  endfunction

  function automatic logic [WayBits-1:0] tree_walk(logic [TreeBits-1:0] tree,
                                                   logic [Ways-1:0] ways);
    int unsigned node;
    int unsigned base;
    int unsigned half;
    logic        left_any;
    logic        right_any;
    logic        go_right;

    node = 0;
    base = 0;
    for (int level = 0; level < WayBits; level++) begin
      half      = Ways >> (level + 1);
      left_any  = 1'b0;
      right_any = 1'b0;
      for (int w = 0; w < Ways; w++) begin
        if (w >= base && w < base + half) left_any = left_any | ways[w];
        if (w >= base + half && w < base + 2 * half) right_any = right_any | ways[w];
      end
      go_right = (tree[node] && right_any) || !left_any;
      node     = 2 * node + 1 + (go_right ? 1 : 0);
      base     = base + (go_right ? half : 0);
    end
    return WayBits'(base);
  endfunction

  logic [Ways-1:0] mask_free;
  logic [Ways-1:0] open_free;

  assign mask_free = invalid_i & mask_ways;
  assign open_free = invalid_i & open_ways;

  assign victim_valid_o   = |mask_ways;
  assign victim_way_o     = (|mask_free) ? first_way(mask_free) : tree_walk(query_tree, mask_ways);
  assign fallback_valid_o = |open_ways;
  assign fallback_way_o   = (|open_free) ? first_way(open_free) : tree_walk(query_tree, open_ways);

  // Tree update, pointing every node on the path away from the used way
  logic [TreeBits-1:0] touch_tree;

  always_comb begin
    int unsigned node;
    logic        way_right;

    touch_tree = tree_q[touch_set_i];
    node = 0;
    for (int level = 0; level < WayBits; level++) begin
      way_right        = touch_way_i[WayBits-1-level];
      touch_tree[node] = !way_right;
      node             = 2 * node + 1 + (way_right ? 1 : 0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < CFG.sets; s++) begin
        tree_q[s] <= '0;
      end
    end else if (touch_valid_i) begin
      tree_q[touch_set_i] <= touch_tree;
    end
  end

  // Victim checks
`ifndef SYNTHESIS
  a_victim_evictable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    victim_valid_o |-> mask_ways[victim_way_o]);
  a_fallback_evictable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fallback_valid_o |-> open_ways[fallback_way_o]);
  a_ways_power_of_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (Ways & (Ways - 1)) == 0);
`endif

endmodule
