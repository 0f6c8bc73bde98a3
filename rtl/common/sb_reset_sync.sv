// Reset synchronizer, asynchronous assert and synchronous release
module sb_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    // Assertions are disabled by the raw reset, and the output is gated by it
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic rst_no
);

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  // The raw reset also gates the output, so the output is low from the first
  // instant of reset even in a simulation that starts with reset already low
  assign rst_no = sync_q[STAGES-1] && rst_ni;

  // Release timing
`ifndef SYNTHESIS
  a_release_after_stages :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_no |-> $past(rst_ni, STAGES));
`endif

endmodule
