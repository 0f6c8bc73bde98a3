// Unit harness: the prefetcher with its requests split into fields
module tb_prefetch
  import sb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                  db_valid_i,
    output logic                  db_ready_o,
    input  logic [IndexWidth-1:0] db_qpn_i,
    input  logic [ FuncWidth-1:0] db_func_i,

    input logic                  mtt_read_valid_i,
    input logic [IndexWidth-1:0] mtt_read_index_i,
    input logic [ FuncWidth-1:0] mtt_read_func_i,
    input logic                  mtt_busy_i,

    output logic                  qpc_req_valid_o,
    input  logic                  qpc_req_ready_i,
    output logic [           3:0] qpc_op_o,
    output logic [IndexWidth-1:0] qpc_index_o,
    output logic [ FuncWidth-1:0] qpc_func_o,
    output logic                  qpc_rest_zero_o,

    output logic                  mtt_req_valid_o,
    input  logic                  mtt_req_ready_i,
    output logic [           3:0] mtt_op_o,
    output logic [IndexWidth-1:0] mtt_index_o,
    output logic [ FuncWidth-1:0] mtt_func_o,
    output logic                  mtt_rest_zero_o,

    output logic hint_drop_o,
    output logic mtt_drop_o
);

  qpc_req_t qpc_req;
  mtt_req_t mtt_req;

  sb_prefetch u_prefetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .db_valid_i      (db_valid_i),
      .db_ready_o      (db_ready_o),
      .db_qpn_i        (db_qpn_i),
      .db_func_i       (db_func_i),
      .mtt_read_valid_i(mtt_read_valid_i),
      .mtt_read_index_i(mtt_read_index_i),
      .mtt_read_func_i (mtt_read_func_i),
      .mtt_busy_i      (mtt_busy_i),
      .qpc_req_valid_o (qpc_req_valid_o),
      .qpc_req_ready_i (qpc_req_ready_i),
      .qpc_req_o       (qpc_req),
      .mtt_req_valid_o (mtt_req_valid_o),
      .mtt_req_ready_i (mtt_req_ready_i),
      .mtt_req_o       (mtt_req)
  );

  assign qpc_op_o        = qpc_req.op;
  assign qpc_index_o     = qpc_req.index;
  assign qpc_func_o      = qpc_req.func;
  assign qpc_rest_zero_o = qpc_req.tag == '0 && qpc_req.mask == '0 && qpc_req.data == '0;
  assign mtt_op_o        = mtt_req.op;
  assign mtt_index_o     = mtt_req.index;
  assign mtt_func_o      = mtt_req.func;
  assign mtt_rest_zero_o = mtt_req.tag == '0 && mtt_req.mask == '0 && mtt_req.data == '0;

  // Drop events are internal to the prefetcher until the counters exist
  assign hint_drop_o     = u_prefetch.hint_drop;
  assign mtt_drop_o      = u_prefetch.mtt_drop;

endmodule
