// PORT SKELETON (development branch only): the body is written by the
// prefetcher's designer and replaces everything below the port list.
module sb_prefetch
  import sb_pkg::*;
#(
    parameter int unsigned HintDepth   = 8,
    parameter int unsigned StreamLines = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Doorbell hints
    input  logic                  db_valid_i,
    output logic                  db_ready_o,
    input  logic [IndexWidth-1:0] db_qpn_i,

    // MTT reads granted to the clients and the translation unit
    input logic                  mtt_read_valid_i,
    input logic [IndexWidth-1:0] mtt_read_index_i,

    // QPC cache, requester 7
    output logic     qpc_req_valid_o,
    input  logic     qpc_req_ready_i,
    output qpc_req_t qpc_req_o,

    // MTT cache, requester 7
    output logic     mtt_req_valid_o,
    input  logic     mtt_req_ready_i,
    output mtt_req_t mtt_req_o
);

  assign db_ready_o      = 1'b0;
  assign qpc_req_valid_o = 1'b0;
  assign qpc_req_o       = '0;
  assign mtt_req_valid_o = 1'b0;
  assign mtt_req_o       = '0;

endmodule
