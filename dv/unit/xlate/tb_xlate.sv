// Translation unit with its struct ports flattened for the testbench
module tb_xlate
  import sb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [                NumClients-1:0] req_valid_i,
    output logic [                NumClients-1:0] req_ready_o,
    input  logic [NumClients*$bits(xl_req_t)-1:0] req_i,
    output logic [                NumClients-1:0] rsp_valid_o,
    input  logic [                NumClients-1:0] rsp_ready_i,
    output logic [NumClients*$bits(xl_rsp_t)-1:0] rsp_o,

    output logic                        mpt_req_valid_o,
    input  logic                        mpt_req_ready_i,
    output logic [$bits(mpt_req_t)-1:0] mpt_req_o,
    input  logic                        mpt_rsp_valid_i,
    output logic                        mpt_rsp_ready_o,
    input  logic [$bits(mpt_rsp_t)-1:0] mpt_rsp_i,

    output logic                        mtt_req_valid_o,
    input  logic                        mtt_req_ready_i,
    output logic [$bits(mtt_req_t)-1:0] mtt_req_o,
    input  logic                        mtt_rsp_valid_i,
    output logic                        mtt_rsp_ready_o,
    input  logic [$bits(mtt_rsp_t)-1:0] mtt_rsp_i
);

  sb_xlate u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready_o),
      .req_i          (req_i),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_ready_i    (rsp_ready_i),
      .rsp_o          (rsp_o),
      .mpt_req_valid_o(mpt_req_valid_o),
      .mpt_req_ready_i(mpt_req_ready_i),
      .mpt_req_o      (mpt_req_o),
      .mpt_rsp_valid_i(mpt_rsp_valid_i),
      .mpt_rsp_ready_o(mpt_rsp_ready_o),
      .mpt_rsp_i      (mpt_rsp_i),
      .mtt_req_valid_o(mtt_req_valid_o),
      .mtt_req_ready_i(mtt_req_ready_i),
      .mtt_req_o      (mtt_req_o),
      .mtt_rsp_valid_i(mtt_rsp_valid_i),
      .mtt_rsp_ready_o(mtt_rsp_ready_o),
      .mtt_rsp_i      (mtt_rsp_i)
  );

endmodule
