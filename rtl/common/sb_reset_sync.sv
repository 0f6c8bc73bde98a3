// Reset synchronizer, asynchronous assert and synchronous release
module sb_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    // The check below samples the raw reset, which is harmless in simulation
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

  assign rst_no = sync_q[STAGES-1];

  // Release timing
`ifndef SYNTHESIS
  a_release_after_stages :
  assert property (@(posedge clk_i) rst_no |-> $past(rst_ni, STAGES));
`endif

endmodule
