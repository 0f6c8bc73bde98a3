// Tree pseudo-LRU per set and victim choice
//
// Each set keeps Ways-1 tree bits in flops, read and updated at S3. A bit
// points to the half holding the older ways. The victim is the lowest
// invalid way if there is one, otherwise we walk the tree and turn away from
// any half with no evictable way, so fill-pending and locked ways are never
// picked. With no evictable way at all victim_valid_o stays low.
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
    output logic               victim_valid_o,
    output logic [WayBits-1:0] victim_way_o,
    // Use of a way at S3
    input  logic               touch_valid_i,
    input  logic [SetBits-1:0] touch_set_i,
    input  logic [WayBits-1:0] touch_way_i
);

  localparam int unsigned TreeBits = Ways - 1;

  logic [TreeBits-1:0] tree_q      [CFG.sets];

  // Victim walk
  logic [TreeBits-1:0] query_tree;
  logic [    Ways-1:0] free_ways;
  logic [ WayBits-1:0] first_free;
  logic [ WayBits-1:0] tree_victim;

  assign query_tree = tree_q[query_set_i];
  assign free_ways  = invalid_i & evictable_i;

  always_comb begin
    first_free = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (free_ways[w]) first_free = WayBits'(w);
    end
  end

  always_comb begin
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
        if (w >= base && w < base + half) left_any = left_any | evictable_i[w];
        if (w >= base + half && w < base + 2 * half) right_any = right_any | evictable_i[w];
      end
      go_right = (query_tree[node] && right_any) || !left_any;
      node     = 2 * node + 1 + (go_right ? 1 : 0);
      base     = base + (go_right ? half : 0);
    end
    tree_victim = WayBits'(base);
  end

  assign victim_valid_o = |evictable_i;
  assign victim_way_o   = (|free_ways) ? first_free : tree_victim;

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
    victim_valid_o |-> evictable_i[victim_way_o]);
  a_ways_power_of_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (Ways & (Ways - 1)) == 0);
`endif

endmodule
