// MTT request parse against its mutant copy, every output compared
module ctx_adapter_miter
  import sb_pkg::*;
#(
    // Unused, the adapter has no state and no payload to mask
    parameter bit Masked = 1'b1,
    localparam cfg_t CFG = CfgMtt
) (
    input mtt_req_t                  req_i,
    input logic [RequesterWidth-1:0] requester_i,
    input logic                      unlock_lane_i,
    input logic [              31:0] table_size_i
);

  ctl_t a_ctl, b_ctl;
  logic [CFG.line_bytes*8-1:0] a_data, b_data;
  logic [CFG.line_bytes-1:0] a_mask, b_mask;

  sb_ctx_adapter #(
      .CFG  (CFG),
      .req_t(mtt_req_t)
  ) u_original (
      .req_i, .requester_i, .unlock_lane_i, .table_size_i,
      .ctl_o (a_ctl),
      .data_o(a_data),
      .mask_o(a_mask)
  );

  sb_ctx_adapter_mutant #(
      .CFG  (CFG),
      .req_t(mtt_req_t)
  ) u_mutant (
      .req_i, .requester_i, .unlock_lane_i, .table_size_i,
      .ctl_o (b_ctl),
      .data_o(b_data),
      .mask_o(b_mask)
  );

  always_comb begin
    assert ({a_ctl, a_data, a_mask} == {b_ctl, b_data, b_mask});
  end

endmodule
