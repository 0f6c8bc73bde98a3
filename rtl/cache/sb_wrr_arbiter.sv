// Weighted round-robin arbiter. The requester holding the turn keeps the
// grant for up to its weight in consecutive grants while it keeps asking, and
// then the turn passes to the next asking requester above it, wrapping around.
// A weight of zero counts as one, so every asking requester is granted within
// the sum of the other requesters' weights.
module sb_wrr_arbiter #(
    parameter int unsigned NUM_INPUTS  = 9,
    parameter int unsigned WEIGHT_BITS = 4
) (
    input  logic                                           clk_i,
    // Assertions are disabled by the raw reset
    // verilator lint_off SYNCASYNCNET
    input  logic                                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [        NUM_INPUTS-1:0]                  req_i,
    input  logic [        NUM_INPUTS-1:0][WEIGHT_BITS-1:0] weight_i,
    input  logic                                           enable_i,
    output logic [        NUM_INPUTS-1:0]                  grant_o,
    output logic [$clog2(NUM_INPUTS)-1:0]                  grant_index_o,
    output logic                                           grant_valid_o
);

  localparam int unsigned IndexBits = $clog2(NUM_INPUTS);

  logic [  IndexBits-1:0] turn_q;
  logic [WEIGHT_BITS-1:0] used_q;

  logic [WEIGHT_BITS-1:0] turn_weight;
  logic                   keep_turn;
  logic [ NUM_INPUTS-1:0] above_turn;
  logic [ NUM_INPUTS-1:0] req_above;
  logic [  IndexBits-1:0] next_index;
  logic                   any_req;

  // Inputs padded to a power of two, so the turn never indexes past the end
  localparam int unsigned Slots = 1 << IndexBits;

  logic [Slots-1:0]                  req_padded;
  logic [Slots-1:0][WEIGHT_BITS-1:0] weight_padded;

  always_comb begin
    req_padded                    = '0;
    weight_padded                 = '0;
    req_padded[NUM_INPUTS-1:0]    = req_i;
    weight_padded[NUM_INPUTS-1:0] = weight_i;
  end

  // Turn holder's budget
  assign turn_weight = (weight_padded[turn_q] == '0) ? WEIGHT_BITS'(1) : weight_padded[turn_q];
  assign keep_turn   = req_padded[turn_q] && (used_q < turn_weight);

  // Next requester above the turn, else the lowest one
  always_comb begin
    for (int i = 0; i < NUM_INPUTS; i++) begin
      above_turn[i] = (IndexBits'(i) > turn_q);
    end
  end

  assign req_above = req_i & above_turn;
  assign any_req   = |req_i;

  always_comb begin
    next_index = '0;
    if (|req_above) begin
      for (int i = NUM_INPUTS - 1; i >= 0; i--) begin
        if (req_above[i]) next_index = IndexBits'(i);
      end
    end else begin
      for (int i = NUM_INPUTS - 1; i >= 0; i--) begin
        if (req_i[i]) next_index = IndexBits'(i);
      end
    end
  end

  // Grant
  assign grant_valid_o = enable_i && any_req;
  assign grant_index_o = keep_turn ? turn_q : next_index;

  always_comb begin
    grant_o = '0;
    if (grant_valid_o) grant_o[grant_index_o] = 1'b1;
  end

  // Turn state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
      used_q <= '0;
    end else if (grant_valid_o) begin
      if (keep_turn) begin
        used_q <= used_q + 1'b1;
      end else begin
        turn_q <= next_index;
        used_q <= WEIGHT_BITS'(1);
      end
    end
  end

  // Grant checks
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  a_grant_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i |-> grant_o == '0);
  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_i && any_req |-> grant_valid_o);
  a_turn_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) turn_q < IndexBits'(NUM_INPUTS));
  // A weight lowered during a turn can leave the count above it, and the
  // next grant then starts a new turn
  a_budget_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o && used_q >= turn_weight |=> used_q == WEIGHT_BITS'(1));
  a_turn_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o && req_padded[turn_q] && used_q < turn_weight |->
      grant_index_o == turn_q ##1 used_q == $past(used_q) + 1'b1);
  c_weight_lowered :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o && used_q > turn_weight);
`endif

endmodule
