// Body of the per-engine modules, which define the module name, configuration
// and types first
module `SB_ENGINE_MODULE
  import sb_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic [NumRequesters-1:0] req_valid_i,
    output logic [NumRequesters-1:0] req_ready_o,
    input  `SB_ENGINE_REQ [NumRequesters-1:0] req_i,
    output logic [NumRequesters-1:0] rsp_valid_o,
    input  logic [NumRequesters-1:0] rsp_ready_i,
    output `SB_ENGINE_RSP [NumRequesters-1:0] rsp_o,

    input  logic [NumClients-1:0] unlock_valid_i,
    output logic [NumClients-1:0] unlock_ready_o,
    input  `SB_ENGINE_REQ [NumClients-1:0] unlock_i,

    output logic                    ar_valid_o,
    input  logic                    ar_ready_i,
    output logic [AxiAddrWidth-1:0] ar_addr_o,
    output logic [    PidWidth-1:0] ar_pid_o,
    input  logic                    r_valid_i,
    input  logic [    PidWidth-1:0] r_pid_i,
    input  logic [AxiDataWidth-1:0] r_data_i,
    input  logic [AxiRespWidth-1:0] r_resp_i,

    output logic                    aw_valid_o,
    input  logic                    aw_ready_i,
    output logic [AxiAddrWidth-1:0] aw_addr_o,
    output logic [    PidWidth-1:0] aw_slot_o,
    output logic                    w_valid_o,
    input  logic                    w_ready_i,
    output logic [AxiDataWidth-1:0] w_data_o,
    output logic                    w_last_o,
    input  logic                    b_valid_i,
    input  logic [    PidWidth-1:0] b_slot_i,
    input  logic [AxiRespWidth-1:0] b_resp_i,

    input  logic      [ AxiAddrWidth-1:0]                  table_base_i,
    input  logic      [             31:0]                  table_size_i,
    input  logic      [NumRequesters-1:0][WeightWidth-1:0] weight_i,
    input  logic      [              7:0]                  pid_reserve_i,
    output logic      [NumErrSources-1:0]                  err_valid_o,
    output err_kind_e [NumErrSources-1:0]                  err_kind_o,
    output logic      [NumErrSources-1:0][ IndexWidth-1:0] err_index_o,

    output logic                  maint_rsp_valid_o,
    output logic                  maint_rsp_again_o,
    output logic [IndexWidth-1:0] maint_rsp_index_o,
    output logic                  maint_wb_busy_o,
    output logic                  maint_wb_err_o,

    input  logic [           15:0]                   scrub_interval_i,
    output logic [NumCounters-1:0][CountIncBits-1:0] count_o,

    input  logic [NumFunctions-1:0][`SB_ENGINE_CFG.ways-1:0] way_mask_i,
    output logic                                          func_hit_valid_o,
    output logic [   FuncWidth-1:0]                       func_hit_func_o
);

  sb_cache #(
      .CFG  (`SB_ENGINE_CFG),
      .req_t(`SB_ENGINE_REQ),
      .rsp_t(`SB_ENGINE_RSP)
  ) u_cache (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready_o),
      .req_i            (req_i),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_ready_i      (rsp_ready_i),
      .rsp_o            (rsp_o),
      .unlock_valid_i   (unlock_valid_i),
      .unlock_ready_o   (unlock_ready_o),
      .unlock_i         (unlock_i),
      .ar_valid_o       (ar_valid_o),
      .ar_ready_i       (ar_ready_i),
      .ar_addr_o        (ar_addr_o),
      .ar_pid_o         (ar_pid_o),
      .r_valid_i        (r_valid_i),
      .r_pid_i          (r_pid_i),
      .r_data_i         (r_data_i),
      .r_resp_i         (r_resp_i),
      .aw_valid_o       (aw_valid_o),
      .aw_ready_i       (aw_ready_i),
      .aw_addr_o        (aw_addr_o),
      .aw_slot_o        (aw_slot_o),
      .w_valid_o        (w_valid_o),
      .w_ready_i        (w_ready_i),
      .w_data_o         (w_data_o),
      .w_last_o         (w_last_o),
      .b_valid_i        (b_valid_i),
      .b_slot_i         (b_slot_i),
      .b_resp_i         (b_resp_i),
      .table_base_i     (table_base_i),
      .table_size_i     (table_size_i),
      .weight_i         (weight_i),
      .pid_reserve_i    (pid_reserve_i),
      .err_valid_o      (err_valid_o),
      .err_kind_o       (err_kind_o),
      .err_index_o      (err_index_o),
      .maint_rsp_valid_o(maint_rsp_valid_o),
      .maint_rsp_again_o(maint_rsp_again_o),
      .maint_rsp_index_o(maint_rsp_index_o),
      .maint_wb_busy_o  (maint_wb_busy_o),
      .maint_wb_err_o   (maint_wb_err_o),
      .scrub_interval_i (scrub_interval_i),
      .count_o          (count_o),
      .way_mask_i       (way_mask_i),
      .func_hit_valid_o (func_hit_valid_o),
      .func_hit_func_o  (func_hit_func_o)
  );

endmodule

`undef SB_ENGINE_MODULE
`undef SB_ENGINE_CFG
`undef SB_ENGINE_REQ
`undef SB_ENGINE_RSP
