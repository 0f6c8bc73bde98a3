// PORT SKELETON (development branch only): the body is written by the
// translation unit's designer and replaces everything below the port list.
module sb_xlate
  import sb_pkg::*;
#(
    parameter int unsigned Walks         = 16,
    parameter int unsigned ClientCredits = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Translation clients
    input  logic    [NumClients-1:0] req_valid_i,
    output logic    [NumClients-1:0] req_ready_o,
    input  xl_req_t [NumClients-1:0] req_i,
    output logic    [NumClients-1:0] rsp_valid_o,
    input  logic    [NumClients-1:0] rsp_ready_i,
    output xl_rsp_t [NumClients-1:0] rsp_o,

    // MPT cache, requester 6
    output logic     mpt_req_valid_o,
    input  logic     mpt_req_ready_i,
    output mpt_req_t mpt_req_o,
    input  logic     mpt_rsp_valid_i,
    output logic     mpt_rsp_ready_o,
    input  mpt_rsp_t mpt_rsp_i,

    // MTT cache, requester 6
    output logic     mtt_req_valid_o,
    input  logic     mtt_req_ready_i,
    output mtt_req_t mtt_req_o,
    input  logic     mtt_rsp_valid_i,
    output logic     mtt_rsp_ready_o,
    input  mtt_rsp_t mtt_rsp_i
);

  assign req_ready_o     = '0;
  assign rsp_valid_o     = '0;
  assign rsp_o           = '0;
  assign mpt_req_valid_o = 1'b0;
  assign mpt_req_o       = '0;
  assign mpt_rsp_ready_o = 1'b1;
  assign mtt_req_valid_o = 1'b0;
  assign mtt_req_o       = '0;
  assign mtt_rsp_ready_o = 1'b1;

endmodule
