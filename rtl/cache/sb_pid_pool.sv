// Free list of the PIDs of one cache engine
module sb_pid_pool
  import sb_pkg::*;
#(
    parameter cfg_t CFG = CfgQpc
) (
    input  logic                          clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input  logic                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                          alloc_i,
    output logic [          PidWidth-1:0] pid_o,
    output logic                          avail_o,
    output logic                          spare_o,
    output logic [$clog2(CFG.pids+1)-1:0] free_count_o,
    input  logic [                   7:0] pid_reserve_i,
    output logic                          above_reserve_o,
    input  logic [          CFG.pids-1:0] free_mask_i
);

  localparam int unsigned NumPids = CFG.pids;
  localparam int unsigned CountBits = $clog2(NumPids + 1);
  localparam int unsigned NumGroups = (NumPids + 7) / 8;
  localparam int unsigned IndexBits = $clog2(NumPids);
  localparam int unsigned CompareBits = 9;

  logic [  NumPids-1:0] free_q;
  logic [  NumPids-1:0] free_d;
  logic [  NumPids-1:0] taken;
  logic [ PidWidth-1:0] candidate_q;
  logic [ PidWidth-1:0] candidate_d;
  logic                 avail_q;
  logic [CountBits-1:0] count_q;
  logic [CountBits-1:0] count_d;
  logic [  NumPids-1:0] returned_q;

  // Freed PIDs return a cycle later, which keeps the release engine's close
  // decision off the first-one tree and the count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= '0;
    end else begin
      returned_q <= free_mask_i;
    end
  end

  // Next bitmap
  always_comb begin
    taken = '0;
    if (alloc_i) taken[IndexBits'(candidate_q)] = 1'b1;
    free_d = (free_q & ~taken) | returned_q;
  end

  // First free PID and count of the next bitmap
  logic                 candidate_valid;
  logic [IndexBits-1:0] candidate_index;

  sb_first_one #(
      .WIDTH(NumPids)
  ) u_candidate (
      .bits_i (free_d),
      .valid_o(candidate_valid),
      .index_o(candidate_index)
  );

  assign candidate_d = PidWidth'(candidate_index);

  // Count in groups of eight so the sum is a shallow tree
  always_comb begin
    logic [3:0] group_count;
    count_d = '0;
    for (int group = 0; group < NumGroups; group++) begin
      group_count = '0;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (group * 8 + bit_index < NumPids) begin
          group_count = group_count + 4'(free_d[group*8+bit_index]);
        end
      end
      count_d = count_d + CountBits'(group_count);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q      <= '1;
      candidate_q <= '0;
      avail_q     <= 1'b1;
      count_q     <= CountBits'(NumPids);
    end else begin
      free_q      <= free_d;
      candidate_q <= candidate_d;
      avail_q     <= candidate_valid;
      count_q     <= count_d;
    end
  end

  assign pid_o           = candidate_q;
  assign avail_o         = avail_q;
  assign spare_o         = count_q > CountBits'(1);
  assign free_count_o    = count_q;
  assign above_reserve_o = CompareBits'(count_q) > CompareBits'(pid_reserve_i);

  // Pool invariants
`ifndef SYNTHESIS
  a_alloc_when_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> avail_o);
  a_alloc_free_pid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> free_q[IndexBits'(candidate_q)]);
  a_free_only_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((free_mask_i | returned_q) & free_q) == '0);
  a_alloc_not_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !returned_q[IndexBits'(candidate_q)]);
  a_avail_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) avail_o == (free_q != '0));
  a_candidate_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) avail_o |-> free_q[IndexBits'(candidate_q)]);
  a_spare_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_o == ($countones(free_q) > 1));
`endif

endmodule
