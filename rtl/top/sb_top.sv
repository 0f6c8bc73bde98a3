// Top level of Shadbush-CC: five cache engines, the translation unit, the
// prefetcher, the maintenance engine, the shared AXI master and the register
// block, on one clock and one synchronized reset
module sb_top
  import sb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // QPC clients
    input logic [NumClients-1:0] qpc_req_valid_i,
    output logic [NumClients-1:0] qpc_req_ready_o,
    input qpc_req_t [NumClients-1:0] qpc_req_i,
    input logic [NumClients-1:0] qpc_unlock_valid_i,
    output logic [NumClients-1:0] qpc_unlock_ready_o,
    input qpc_req_t [NumClients-1:0] qpc_unlock_i,
    output logic [NumClients-1:0] qpc_rsp_valid_o,
    input logic [NumClients-1:0] qpc_rsp_ready_i,
    output qpc_rsp_t [NumClients-1:0] qpc_rsp_o,

    // CQC clients
    input logic [NumClients-1:0] cqc_req_valid_i,
    output logic [NumClients-1:0] cqc_req_ready_o,
    input cqc_req_t [NumClients-1:0] cqc_req_i,
    output logic [NumClients-1:0] cqc_rsp_valid_o,
    input logic [NumClients-1:0] cqc_rsp_ready_i,
    output cqc_rsp_t [NumClients-1:0] cqc_rsp_o,

    // SRQC clients
    input logic [NumClients-1:0] srqc_req_valid_i,
    output logic [NumClients-1:0] srqc_req_ready_o,
    input srqc_req_t [NumClients-1:0] srqc_req_i,
    output logic [NumClients-1:0] srqc_rsp_valid_o,
    input logic [NumClients-1:0] srqc_rsp_ready_i,
    output srqc_rsp_t [NumClients-1:0] srqc_rsp_o,

    // MPT clients
    input logic [NumClients-1:0] mpt_req_valid_i,
    output logic [NumClients-1:0] mpt_req_ready_o,
    input mpt_req_t [NumClients-1:0] mpt_req_i,
    output logic [NumClients-1:0] mpt_rsp_valid_o,
    input logic [NumClients-1:0] mpt_rsp_ready_i,
    output mpt_rsp_t [NumClients-1:0] mpt_rsp_o,

    // MTT clients
    input logic [NumClients-1:0] mtt_req_valid_i,
    output logic [NumClients-1:0] mtt_req_ready_o,
    input mtt_req_t [NumClients-1:0] mtt_req_i,
    output logic [NumClients-1:0] mtt_rsp_valid_o,
    input logic [NumClients-1:0] mtt_rsp_ready_i,
    output mtt_rsp_t [NumClients-1:0] mtt_rsp_o,

    // Translation
    input logic [NumClients-1:0] xl_req_valid_i,
    output logic [NumClients-1:0] xl_req_ready_o,
    input xl_req_t [NumClients-1:0] xl_req_i,
    output logic [NumClients-1:0] xl_rsp_valid_o,
    input logic [NumClients-1:0] xl_rsp_ready_i,
    output xl_rsp_t [NumClients-1:0] xl_rsp_o,

    // Doorbell hint
    input logic db_valid_i,
    // Driven by the synchronized reset itself
    // verilator lint_off SYNCASYNCNET
    output logic db_ready_o,
    // verilator lint_on SYNCASYNCNET
    input logic [IndexWidth-1:0] db_qpn_i,
    input logic [FuncWidth-1:0] db_func_i,

    // AXI4 master
    output logic [AxiIdWidth-1:0] m_axi_awid,
    output logic [AxiAddrWidth-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AxiDataWidth-1:0] m_axi_wdata,
    output logic [AxiStrbWidth-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [AxiIdWidth-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    // Driven by the synchronized reset itself
    // verilator lint_off SYNCASYNCNET
    output logic m_axi_bready,
    // verilator lint_on SYNCASYNCNET
    output logic [AxiIdWidth-1:0] m_axi_arid,
    output logic [AxiAddrWidth-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AxiIdWidth-1:0] m_axi_rid,
    input logic [AxiDataWidth-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    // Driven by the synchronized reset itself
    // verilator lint_off SYNCASYNCNET
    output logic m_axi_rready,
    // verilator lint_on SYNCASYNCNET

    // APB
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [ApbAddrWidth-1:0] s_apb_paddr,
    input logic [ApbDataWidth-1:0] s_apb_pwdata,
    output logic [ApbDataWidth-1:0] s_apb_prdata,
    // Driven by the synchronized reset itself
    // verilator lint_off SYNCASYNCNET
    output logic s_apb_pready,
    // verilator lint_on SYNCASYNCNET
    output logic s_apb_pslverr,

    // Interrupt
    output logic irq_o
);

  localparam int unsigned NumInternal = NumRequesters - NumClients;

  // Reset
  logic rst_sync_n;

  sb_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // Engine to AXI master
  logic      [    NumCaches-1:0]                                    ar_valid;
  logic      [    NumCaches-1:0]                                    ar_ready;
  logic      [    NumCaches-1:0][ AxiAddrWidth-1:0]                 ar_addr;
  logic      [    NumCaches-1:0][     PidWidth-1:0]                 ar_pid;
  logic      [    NumCaches-1:0]                                    r_valid;
  logic      [     PidWidth-1:0]                                    r_pid;
  logic      [ AxiDataWidth-1:0]                                    r_data;
  logic      [ AxiRespWidth-1:0]                                    r_resp;
  logic      [    NumCaches-1:0]                                    aw_valid;
  logic      [    NumCaches-1:0]                                    aw_ready;
  logic      [    NumCaches-1:0][ AxiAddrWidth-1:0]                 aw_addr;
  logic      [    NumCaches-1:0][     PidWidth-1:0]                 aw_slot;
  logic      [    NumCaches-1:0]                                    w_valid;
  logic      [    NumCaches-1:0]                                    w_ready;
  logic      [    NumCaches-1:0][ AxiDataWidth-1:0]                 w_data;
  logic      [    NumCaches-1:0]                                    w_last;
  logic      [    NumCaches-1:0]                                    b_valid;
  logic      [     PidWidth-1:0]                                    b_slot;
  logic      [ AxiRespWidth-1:0]                                    b_resp;

  // Engine to CSR
  logic      [    NumCaches-1:0][ AxiAddrWidth-1:0]                 table_base;
  logic      [    NumCaches-1:0][             31:0]                 table_size;
  logic      [NumRequesters-1:0][  WeightWidth-1:0]                 weight;
  logic      [              7:0]                                    pid_reserve;
  logic      [    NumCaches-1:0][NumErrSources-1:0]                 err_valid;
  err_kind_e [    NumCaches-1:0][NumErrSources-1:0]                 err_kind;
  logic      [    NumCaches-1:0][NumErrSources-1:0][IndexWidth-1:0] err_index;

  // Scrubber interval and counter increments
  logic [           15:0]                                    scrub_interval;
  logic [  NumCaches-1:0][NumCounters-1:0][CountIncBits-1:0] count_inc;
  logic                                                      pf_hint_drop;
  logic                                                      pf_mtt_drop;

  // Way masks to the engines and their hits by function
  logic [NumCaches-1:0][NumFunctions-1:0][CfgQpc.ways-1:0] way_mask;
  logic [NumCaches-1:0]                                    func_hit_valid;
  logic [NumCaches-1:0][   FuncWidth-1:0]                  func_hit_func;

  // Translation unit and prefetcher to the engines
  logic     xl_mpt_req_valid;
  mpt_req_t xl_mpt_req;
  logic     xl_mpt_rsp_ready;
  logic     xl_mtt_req_valid;
  mtt_req_t xl_mtt_req;
  logic     xl_mtt_rsp_ready;
  logic     pf_qpc_req_valid;
  qpc_req_t pf_qpc_req;
  logic     pf_mtt_req_valid;
  mtt_req_t pf_mtt_req;

  // Maintenance engine, requester 8 of every cache
  logic                                     maint_push;
  maint_op_e                                maint_op;
  logic          [        CacheIdWidth-1:0] maint_cache;
  logic          [          IndexWidth-1:0] maint_first;
  logic          [          IndexWidth-1:0] maint_last;
  logic                                     maint_full;
  logic          [      MaintCountBits-1:0] maint_count;
  logic                                     maint_busy;
  logic                                     maint_done;
  maint_status_e                            maint_status;
  logic          [           NumCaches-1:0] maint_req_valid;
  logic          [           NumCaches-1:0] maint_req_ready;
  op_e                                      maint_req_op;
  logic          [          IndexWidth-1:0] maint_req_index;
  logic          [           NumCaches-1:0] maint_rsp_valid;
  logic          [           NumCaches-1:0] maint_rsp_again;
  logic          [           NumCaches-1:0][IndexWidth-1:0] maint_rsp_index;
  logic          [           NumCaches-1:0] maint_wb_busy;
  logic          [           NumCaches-1:0] maint_wb_err;
  qpc_req_t                                 maint_qpc_req;
  cqc_req_t                                 maint_cqc_req;
  srqc_req_t                                maint_srqc_req;
  mpt_req_t                                 maint_mpt_req;
  mtt_req_t                                 maint_mtt_req;

  sb_maint u_maint (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .cmd_valid_i  (maint_push),
      .cmd_op_i     (maint_op),
      .cmd_cache_i  (maint_cache),
      .cmd_first_i  (maint_first),
      .cmd_last_i   (maint_last),
      .cmd_full_o   (maint_full),
      .cmd_count_o  (maint_count),
      .busy_o       (maint_busy),
      .done_valid_o (maint_done),
      .done_status_o(maint_status),
      .table_size_i (table_size),
      .req_valid_o  (maint_req_valid),
      .req_ready_i  (maint_req_ready),
      .req_op_o     (maint_req_op),
      .req_index_o  (maint_req_index),
      .rsp_valid_i  (maint_rsp_valid),
      .rsp_again_i  (maint_rsp_again),
      .rsp_index_i  (maint_rsp_index),
      .wb_busy_i    (maint_wb_busy),
      .wb_err_i     (maint_wb_err)
  );

  // Maintenance has no function, and its func field stays 0
  always_comb begin
    maint_qpc_req        = '0;
    maint_qpc_req.op     = maint_req_op;
    maint_qpc_req.index  = maint_req_index;
    maint_cqc_req        = '0;
    maint_cqc_req.op     = maint_req_op;
    maint_cqc_req.index  = maint_req_index;
    maint_srqc_req       = '0;
    maint_srqc_req.op    = maint_req_op;
    maint_srqc_req.index = maint_req_index;
    maint_mpt_req        = '0;
    maint_mpt_req.op     = maint_req_op;
    maint_mpt_req.index  = maint_req_index;
    maint_mtt_req        = '0;
    maint_mtt_req.op     = maint_req_op;
    maint_mtt_req.index  = maint_req_index;
  end

  // QPC engine

  // Some of these bits go unread, such as the internal requesters' responses
  // verilator lint_off UNUSEDSIGNAL
  logic      [NumRequesters-1:0]                                    qpc_req_valid;
  logic      [NumRequesters-1:0]                                    qpc_req_ready;
  qpc_req_t  [NumRequesters-1:0]                                    qpc_req;
  logic      [NumRequesters-1:0]                                    qpc_rsp_valid;
  logic      [NumRequesters-1:0]                                    qpc_rsp_ready;
  qpc_rsp_t  [NumRequesters-1:0]                                    qpc_rsp;
  // verilator lint_on UNUSEDSIGNAL

  // Prefetcher on requester 7, maintenance on 8
  assign qpc_req_valid = {maint_req_valid[CTX_QPC], pf_qpc_req_valid, 1'b0, qpc_req_valid_i};
  assign qpc_req = {maint_qpc_req, pf_qpc_req, qpc_req_t'(0), qpc_req_i};
  assign qpc_rsp_ready = {{NumInternal{1'b1}}, qpc_rsp_ready_i};
  assign qpc_req_ready_o = qpc_req_ready[NumClients-1:0];
  assign qpc_rsp_valid_o = qpc_rsp_valid[NumClients-1:0];
  assign qpc_rsp_o = qpc_rsp[NumClients-1:0];

  sb_cache_qpc u_qpc (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .req_valid_i   (qpc_req_valid),
      .req_ready_o   (qpc_req_ready),
      .req_i         (qpc_req),
      .rsp_valid_o   (qpc_rsp_valid),
      .rsp_ready_i   (qpc_rsp_ready),
      .rsp_o         (qpc_rsp),
      .unlock_valid_i(qpc_unlock_valid_i),
      .unlock_ready_o(qpc_unlock_ready_o),
      .unlock_i      (qpc_unlock_i),
      .ar_valid_o    (ar_valid[CTX_QPC]),
      .ar_ready_i    (ar_ready[CTX_QPC]),
      .ar_addr_o     (ar_addr[CTX_QPC]),
      .ar_pid_o      (ar_pid[CTX_QPC]),
      .r_valid_i     (r_valid[CTX_QPC]),
      .r_pid_i       (r_pid),
      .r_data_i      (r_data),
      .r_resp_i      (r_resp),
      .aw_valid_o    (aw_valid[CTX_QPC]),
      .aw_ready_i    (aw_ready[CTX_QPC]),
      .aw_addr_o     (aw_addr[CTX_QPC]),
      .aw_slot_o     (aw_slot[CTX_QPC]),
      .w_valid_o     (w_valid[CTX_QPC]),
      .w_ready_i     (w_ready[CTX_QPC]),
      .w_data_o      (w_data[CTX_QPC]),
      .w_last_o      (w_last[CTX_QPC]),
      .b_valid_i     (b_valid[CTX_QPC]),
      .b_slot_i      (b_slot),
      .b_resp_i      (b_resp),
      .table_base_i  (table_base[CTX_QPC]),
      .table_size_i  (table_size[CTX_QPC]),
      .weight_i      (weight),
      .pid_reserve_i (pid_reserve),
      .err_valid_o   (err_valid[CTX_QPC]),
      .err_kind_o    (err_kind[CTX_QPC]),
      .err_index_o   (err_index[CTX_QPC]),
      .scrub_interval_i(scrub_interval),
      .count_o       (count_inc[CTX_QPC]),
      .maint_rsp_valid_o(maint_rsp_valid[CTX_QPC]),
      .maint_rsp_again_o(maint_rsp_again[CTX_QPC]),
      .maint_rsp_index_o(maint_rsp_index[CTX_QPC]),
      .maint_wb_busy_o(maint_wb_busy[CTX_QPC]),
      .maint_wb_err_o(maint_wb_err[CTX_QPC]),
      .way_mask_i    (way_mask[CTX_QPC]),
      .func_hit_valid_o(func_hit_valid[CTX_QPC]),
      .func_hit_func_o(func_hit_func[CTX_QPC])
  );

  // CQC engine

  // Some of these bits go unread, such as the internal requesters' responses
  // verilator lint_off UNUSEDSIGNAL
  logic     [NumRequesters-1:0] cqc_req_valid;
  logic     [NumRequesters-1:0] cqc_req_ready;
  cqc_req_t [NumRequesters-1:0] cqc_req;
  logic     [NumRequesters-1:0] cqc_rsp_valid;
  logic     [NumRequesters-1:0] cqc_rsp_ready;
  cqc_rsp_t [NumRequesters-1:0] cqc_rsp;
  logic     [   NumClients-1:0] cqc_unlock_ready;
  // verilator lint_on UNUSEDSIGNAL

  // Maintenance on requester 8, nothing on 6 and 7
  assign cqc_req_valid = {maint_req_valid[CTX_CQC], 2'b00, cqc_req_valid_i};
  assign cqc_req = {maint_cqc_req, {2{cqc_req_t'(0)}}, cqc_req_i};
  assign cqc_rsp_ready = {{NumInternal{1'b1}}, cqc_rsp_ready_i};
  assign cqc_req_ready_o = cqc_req_ready[NumClients-1:0];
  assign cqc_rsp_valid_o = cqc_rsp_valid[NumClients-1:0];
  assign cqc_rsp_o = cqc_rsp[NumClients-1:0];

  sb_cache_cqc u_cqc (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .req_valid_i   (cqc_req_valid),
      .req_ready_o   (cqc_req_ready),
      .req_i         (cqc_req),
      .rsp_valid_o   (cqc_rsp_valid),
      .rsp_ready_i   (cqc_rsp_ready),
      .rsp_o         (cqc_rsp),
      .unlock_valid_i('0),
      .unlock_ready_o(cqc_unlock_ready),
      .unlock_i      ('0),
      .ar_valid_o    (ar_valid[CTX_CQC]),
      .ar_ready_i    (ar_ready[CTX_CQC]),
      .ar_addr_o     (ar_addr[CTX_CQC]),
      .ar_pid_o      (ar_pid[CTX_CQC]),
      .r_valid_i     (r_valid[CTX_CQC]),
      .r_pid_i       (r_pid),
      .r_data_i      (r_data),
      .r_resp_i      (r_resp),
      .aw_valid_o    (aw_valid[CTX_CQC]),
      .aw_ready_i    (aw_ready[CTX_CQC]),
      .aw_addr_o     (aw_addr[CTX_CQC]),
      .aw_slot_o     (aw_slot[CTX_CQC]),
      .w_valid_o     (w_valid[CTX_CQC]),
      .w_ready_i     (w_ready[CTX_CQC]),
      .w_data_o      (w_data[CTX_CQC]),
      .w_last_o      (w_last[CTX_CQC]),
      .b_valid_i     (b_valid[CTX_CQC]),
      .b_slot_i      (b_slot),
      .b_resp_i      (b_resp),
      .table_base_i  (table_base[CTX_CQC]),
      .table_size_i  (table_size[CTX_CQC]),
      .weight_i      (weight),
      .pid_reserve_i (pid_reserve),
      .err_valid_o   (err_valid[CTX_CQC]),
      .err_kind_o    (err_kind[CTX_CQC]),
      .err_index_o   (err_index[CTX_CQC]),
      .scrub_interval_i(scrub_interval),
      .count_o       (count_inc[CTX_CQC]),
      .maint_rsp_valid_o(maint_rsp_valid[CTX_CQC]),
      .maint_rsp_again_o(maint_rsp_again[CTX_CQC]),
      .maint_rsp_index_o(maint_rsp_index[CTX_CQC]),
      .maint_wb_busy_o(maint_wb_busy[CTX_CQC]),
      .maint_wb_err_o(maint_wb_err[CTX_CQC]),
      .way_mask_i    (way_mask[CTX_CQC]),
      .func_hit_valid_o(func_hit_valid[CTX_CQC]),
      .func_hit_func_o(func_hit_func[CTX_CQC])
  );

  // SRQC engine

  // Some of these bits go unread, such as the internal requesters' responses
  // verilator lint_off UNUSEDSIGNAL
  logic      [NumRequesters-1:0] srqc_req_valid;
  logic      [NumRequesters-1:0] srqc_req_ready;
  srqc_req_t [NumRequesters-1:0] srqc_req;
  logic      [NumRequesters-1:0] srqc_rsp_valid;
  logic      [NumRequesters-1:0] srqc_rsp_ready;
  srqc_rsp_t [NumRequesters-1:0] srqc_rsp;
  logic      [   NumClients-1:0] srqc_unlock_ready;
  // verilator lint_on UNUSEDSIGNAL

  // Maintenance on requester 8, nothing on 6 and 7
  assign srqc_req_valid = {maint_req_valid[CTX_SRQC], 2'b00, srqc_req_valid_i};
  assign srqc_req = {maint_srqc_req, {2{srqc_req_t'(0)}}, srqc_req_i};
  assign srqc_rsp_ready = {{NumInternal{1'b1}}, srqc_rsp_ready_i};
  assign srqc_req_ready_o = srqc_req_ready[NumClients-1:0];
  assign srqc_rsp_valid_o = srqc_rsp_valid[NumClients-1:0];
  assign srqc_rsp_o = srqc_rsp[NumClients-1:0];

  sb_cache_srqc u_srqc (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .req_valid_i   (srqc_req_valid),
      .req_ready_o   (srqc_req_ready),
      .req_i         (srqc_req),
      .rsp_valid_o   (srqc_rsp_valid),
      .rsp_ready_i   (srqc_rsp_ready),
      .rsp_o         (srqc_rsp),
      .unlock_valid_i('0),
      .unlock_ready_o(srqc_unlock_ready),
      .unlock_i      ('0),
      .ar_valid_o    (ar_valid[CTX_SRQC]),
      .ar_ready_i    (ar_ready[CTX_SRQC]),
      .ar_addr_o     (ar_addr[CTX_SRQC]),
      .ar_pid_o      (ar_pid[CTX_SRQC]),
      .r_valid_i     (r_valid[CTX_SRQC]),
      .r_pid_i       (r_pid),
      .r_data_i      (r_data),
      .r_resp_i      (r_resp),
      .aw_valid_o    (aw_valid[CTX_SRQC]),
      .aw_ready_i    (aw_ready[CTX_SRQC]),
      .aw_addr_o     (aw_addr[CTX_SRQC]),
      .aw_slot_o     (aw_slot[CTX_SRQC]),
      .w_valid_o     (w_valid[CTX_SRQC]),
      .w_ready_i     (w_ready[CTX_SRQC]),
      .w_data_o      (w_data[CTX_SRQC]),
      .w_last_o      (w_last[CTX_SRQC]),
      .b_valid_i     (b_valid[CTX_SRQC]),
      .b_slot_i      (b_slot),
      .b_resp_i      (b_resp),
      .table_base_i  (table_base[CTX_SRQC]),
      .table_size_i  (table_size[CTX_SRQC]),
      .weight_i      (weight),
      .pid_reserve_i (pid_reserve),
      .err_valid_o   (err_valid[CTX_SRQC]),
      .err_kind_o    (err_kind[CTX_SRQC]),
      .err_index_o   (err_index[CTX_SRQC]),
      .scrub_interval_i(scrub_interval),
      .count_o       (count_inc[CTX_SRQC]),
      .maint_rsp_valid_o(maint_rsp_valid[CTX_SRQC]),
      .maint_rsp_again_o(maint_rsp_again[CTX_SRQC]),
      .maint_rsp_index_o(maint_rsp_index[CTX_SRQC]),
      .maint_wb_busy_o(maint_wb_busy[CTX_SRQC]),
      .maint_wb_err_o(maint_wb_err[CTX_SRQC]),
      .way_mask_i    (way_mask[CTX_SRQC]),
      .func_hit_valid_o(func_hit_valid[CTX_SRQC]),
      .func_hit_func_o(func_hit_func[CTX_SRQC])
  );

  // MPT engine

  // Some of these bits go unread, such as the internal requesters' responses
  // verilator lint_off UNUSEDSIGNAL
  logic     [NumRequesters-1:0] mpt_req_valid;
  logic     [NumRequesters-1:0] mpt_req_ready;
  mpt_req_t [NumRequesters-1:0] mpt_req;
  logic     [NumRequesters-1:0] mpt_rsp_valid;
  logic     [NumRequesters-1:0] mpt_rsp_ready;
  mpt_rsp_t [NumRequesters-1:0] mpt_rsp;
  logic     [   NumClients-1:0] mpt_unlock_ready;
  // verilator lint_on UNUSEDSIGNAL

  // Translation unit on requester 6, maintenance on 8, nothing on 7
  assign mpt_req_valid = {maint_req_valid[CTX_MPT], 1'b0, xl_mpt_req_valid, mpt_req_valid_i};
  assign mpt_req = {maint_mpt_req, mpt_req_t'(0), xl_mpt_req, mpt_req_i};
  assign mpt_rsp_ready = {2'b11, xl_mpt_rsp_ready, mpt_rsp_ready_i};
  assign mpt_req_ready_o = mpt_req_ready[NumClients-1:0];
  assign mpt_rsp_valid_o = mpt_rsp_valid[NumClients-1:0];
  assign mpt_rsp_o = mpt_rsp[NumClients-1:0];

  sb_cache_mpt u_mpt (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .req_valid_i   (mpt_req_valid),
      .req_ready_o   (mpt_req_ready),
      .req_i         (mpt_req),
      .rsp_valid_o   (mpt_rsp_valid),
      .rsp_ready_i   (mpt_rsp_ready),
      .rsp_o         (mpt_rsp),
      .unlock_valid_i('0),
      .unlock_ready_o(mpt_unlock_ready),
      .unlock_i      ('0),
      .ar_valid_o    (ar_valid[CTX_MPT]),
      .ar_ready_i    (ar_ready[CTX_MPT]),
      .ar_addr_o     (ar_addr[CTX_MPT]),
      .ar_pid_o      (ar_pid[CTX_MPT]),
      .r_valid_i     (r_valid[CTX_MPT]),
      .r_pid_i       (r_pid),
      .r_data_i      (r_data),
      .r_resp_i      (r_resp),
      .aw_valid_o    (aw_valid[CTX_MPT]),
      .aw_ready_i    (aw_ready[CTX_MPT]),
      .aw_addr_o     (aw_addr[CTX_MPT]),
      .aw_slot_o     (aw_slot[CTX_MPT]),
      .w_valid_o     (w_valid[CTX_MPT]),
      .w_ready_i     (w_ready[CTX_MPT]),
      .w_data_o      (w_data[CTX_MPT]),
      .w_last_o      (w_last[CTX_MPT]),
      .b_valid_i     (b_valid[CTX_MPT]),
      .b_slot_i      (b_slot),
      .b_resp_i      (b_resp),
      .table_base_i  (table_base[CTX_MPT]),
      .table_size_i  (table_size[CTX_MPT]),
      .weight_i      (weight),
      .pid_reserve_i (pid_reserve),
      .err_valid_o   (err_valid[CTX_MPT]),
      .err_kind_o    (err_kind[CTX_MPT]),
      .err_index_o   (err_index[CTX_MPT]),
      .scrub_interval_i(scrub_interval),
      .count_o       (count_inc[CTX_MPT]),
      .maint_rsp_valid_o(maint_rsp_valid[CTX_MPT]),
      .maint_rsp_again_o(maint_rsp_again[CTX_MPT]),
      .maint_rsp_index_o(maint_rsp_index[CTX_MPT]),
      .maint_wb_busy_o(maint_wb_busy[CTX_MPT]),
      .maint_wb_err_o(maint_wb_err[CTX_MPT]),
      .way_mask_i    (way_mask[CTX_MPT]),
      .func_hit_valid_o(func_hit_valid[CTX_MPT]),
      .func_hit_func_o(func_hit_func[CTX_MPT])
  );

  // MTT engine

  // Some of these bits go unread, such as the internal requesters' responses
  // verilator lint_off UNUSEDSIGNAL
  logic     [NumRequesters-1:0] mtt_req_valid;
  logic     [NumRequesters-1:0] mtt_req_ready;
  mtt_req_t [NumRequesters-1:0] mtt_req;
  logic     [NumRequesters-1:0] mtt_rsp_valid;
  logic     [NumRequesters-1:0] mtt_rsp_ready;
  mtt_rsp_t [NumRequesters-1:0] mtt_rsp;
  logic     [   NumClients-1:0] mtt_unlock_ready;
  // verilator lint_on UNUSEDSIGNAL

  // Translation unit on requester 6, prefetcher on 7, maintenance on 8
  assign mtt_req_valid = {maint_req_valid[CTX_MTT], pf_mtt_req_valid, xl_mtt_req_valid, mtt_req_valid_i};
  assign mtt_req = {maint_mtt_req, pf_mtt_req, xl_mtt_req, mtt_req_i};
  assign mtt_rsp_ready = {2'b11, xl_mtt_rsp_ready, mtt_rsp_ready_i};
  assign mtt_req_ready_o = mtt_req_ready[NumClients-1:0];
  assign mtt_rsp_valid_o = mtt_rsp_valid[NumClients-1:0];
  assign mtt_rsp_o = mtt_rsp[NumClients-1:0];

  sb_cache_mtt u_mtt (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .req_valid_i   (mtt_req_valid),
      .req_ready_o   (mtt_req_ready),
      .req_i         (mtt_req),
      .rsp_valid_o   (mtt_rsp_valid),
      .rsp_ready_i   (mtt_rsp_ready),
      .rsp_o         (mtt_rsp),
      .unlock_valid_i('0),
      .unlock_ready_o(mtt_unlock_ready),
      .unlock_i      ('0),
      .ar_valid_o    (ar_valid[CTX_MTT]),
      .ar_ready_i    (ar_ready[CTX_MTT]),
      .ar_addr_o     (ar_addr[CTX_MTT]),
      .ar_pid_o      (ar_pid[CTX_MTT]),
      .r_valid_i     (r_valid[CTX_MTT]),
      .r_pid_i       (r_pid),
      .r_data_i      (r_data),
      .r_resp_i      (r_resp),
      .aw_valid_o    (aw_valid[CTX_MTT]),
      .aw_ready_i    (aw_ready[CTX_MTT]),
      .aw_addr_o     (aw_addr[CTX_MTT]),
      .aw_slot_o     (aw_slot[CTX_MTT]),
      .w_valid_o     (w_valid[CTX_MTT]),
      .w_ready_i     (w_ready[CTX_MTT]),
      .w_data_o      (w_data[CTX_MTT]),
      .w_last_o      (w_last[CTX_MTT]),
      .b_valid_i     (b_valid[CTX_MTT]),
      .b_slot_i      (b_slot),
      .b_resp_i      (b_resp),
      .table_base_i  (table_base[CTX_MTT]),
      .table_size_i  (table_size[CTX_MTT]),
      .weight_i      (weight),
      .pid_reserve_i (pid_reserve),
      .err_valid_o   (err_valid[CTX_MTT]),
      .err_kind_o    (err_kind[CTX_MTT]),
      .err_index_o   (err_index[CTX_MTT]),
      .scrub_interval_i(scrub_interval),
      .count_o       (count_inc[CTX_MTT]),
      .maint_rsp_valid_o(maint_rsp_valid[CTX_MTT]),
      .maint_rsp_again_o(maint_rsp_again[CTX_MTT]),
      .maint_rsp_index_o(maint_rsp_index[CTX_MTT]),
      .maint_wb_busy_o(maint_wb_busy[CTX_MTT]),
      .maint_wb_err_o(maint_wb_err[CTX_MTT]),
      .way_mask_i    (way_mask[CTX_MTT]),
      .func_hit_valid_o(func_hit_valid[CTX_MTT]),
      .func_hit_func_o(func_hit_func[CTX_MTT])
  );

  // Host port
  sb_axi_master u_axi_master (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .ar_valid_i   (ar_valid),
      .ar_ready_o   (ar_ready),
      .ar_addr_i    (ar_addr),
      .ar_pid_i     (ar_pid),
      .r_valid_o    (r_valid),
      .r_pid_o      (r_pid),
      .r_data_o     (r_data),
      .r_resp_o     (r_resp),
      .aw_valid_i   (aw_valid),
      .aw_ready_o   (aw_ready),
      .aw_addr_i    (aw_addr),
      .aw_slot_i    (aw_slot),
      .w_valid_i    (w_valid),
      .w_ready_o    (w_ready),
      .w_data_i     (w_data),
      .w_last_i     (w_last),
      .b_valid_o    (b_valid),
      .b_slot_o     (b_slot),
      .b_resp_o     (b_resp),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // Grants of requester 8
  assign maint_req_ready = {
    mtt_req_ready[ReqMaint],
    mpt_req_ready[ReqMaint],
    srqc_req_ready[ReqMaint],
    cqc_req_ready[ReqMaint],
    qpc_req_ready[ReqMaint]
  };

  // Registers
  sb_csr u_csr (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .psel_i       (s_apb_psel),
      .penable_i    (s_apb_penable),
      .pwrite_i     (s_apb_pwrite),
      .paddr_i      (s_apb_paddr),
      .pwdata_i     (s_apb_pwdata),
      .prdata_o     (s_apb_prdata),
      .pready_o     (s_apb_pready),
      .pslverr_o    (s_apb_pslverr),
      .table_base_o (table_base),
      .table_size_o (table_size),
      .weight_o     (weight),
      .pid_reserve_o(pid_reserve),
      .err_valid_i  (err_valid),
      .err_kind_i   (err_kind),
      .err_index_i  (err_index),
      .count_inc_i  (count_inc),
      .hint_drop_i  (pf_hint_drop),
      .mtt_drop_i   (pf_mtt_drop),
      .scrub_interval_o(scrub_interval),
      .way_mask_o    (way_mask),
      .func_hit_valid_i(func_hit_valid),
      .func_hit_func_i(func_hit_func),
      .maint_push_o  (maint_push),
      .maint_op_o    (maint_op),
      .maint_cache_o (maint_cache),
      .maint_first_o (maint_first),
      .maint_last_o  (maint_last),
      .maint_full_i  (maint_full),
      .maint_count_i (maint_count),
      .maint_busy_i  (maint_busy),
      .maint_done_i  (maint_done),
      .maint_status_i(maint_status),
      .irq_o        (irq_o)
  );

  // Translation unit
  sb_xlate u_xlate (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .req_valid_i    (xl_req_valid_i),
      .req_ready_o    (xl_req_ready_o),
      .req_i          (xl_req_i),
      .rsp_valid_o    (xl_rsp_valid_o),
      .rsp_ready_i    (xl_rsp_ready_i),
      .rsp_o          (xl_rsp_o),
      .mpt_req_valid_o(xl_mpt_req_valid),
      .mpt_req_ready_i(mpt_req_ready[ReqXlate]),
      .mpt_req_o      (xl_mpt_req),
      .mpt_rsp_valid_i(mpt_rsp_valid[ReqXlate]),
      .mpt_rsp_ready_o(xl_mpt_rsp_ready),
      .mpt_rsp_i      (mpt_rsp[ReqXlate]),
      .mtt_req_valid_o(xl_mtt_req_valid),
      .mtt_req_ready_i(mtt_req_ready[ReqXlate]),
      .mtt_req_o      (xl_mtt_req),
      .mtt_rsp_valid_i(mtt_rsp_valid[ReqXlate]),
      .mtt_rsp_ready_o(xl_mtt_rsp_ready),
      .mtt_rsp_i      (mtt_rsp[ReqXlate])
  );

  // MTT reads granted to the clients and the translation unit, at most one a cycle
  logic                  mtt_read_valid;
  logic [IndexWidth-1:0] mtt_read_index;
  logic [ FuncWidth-1:0] mtt_read_func;

  always_comb begin
    mtt_read_valid = 1'b0;
    mtt_read_index = '0;
    mtt_read_func  = '0;
    for (int r = 0; r <= ReqXlate; r++) begin
      if (mtt_req_valid[r] && mtt_req_ready[r] && mtt_req[r].op == OP_READ) begin
        mtt_read_valid = 1'b1;
        mtt_read_index = mtt_req[r].index;
        mtt_read_func  = mtt_req[r].func;
      end
    end
  end

  // Clients or the translation unit asking for MTT
  logic mtt_busy;

  assign mtt_busy = |mtt_req_valid[ReqXlate:0];

  // Prefetcher
  sb_prefetch u_prefetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .db_valid_i      (db_valid_i),
      .db_ready_o      (db_ready_o),
      .db_qpn_i        (db_qpn_i),
      .db_func_i       (db_func_i),
      .mtt_read_valid_i(mtt_read_valid),
      .mtt_read_index_i(mtt_read_index),
      .mtt_read_func_i (mtt_read_func),
      .mtt_busy_i      (mtt_busy),
      .qpc_req_valid_o (pf_qpc_req_valid),
      .qpc_req_ready_i (qpc_req_ready[ReqPrefetch]),
      .qpc_req_o       (pf_qpc_req),
      .mtt_req_valid_o (pf_mtt_req_valid),
      .mtt_req_ready_i (mtt_req_ready[ReqPrefetch]),
      .mtt_req_o       (pf_mtt_req),
      .hint_drop_o     (pf_hint_drop),
      .mtt_drop_o      (pf_mtt_drop)
  );

endmodule
