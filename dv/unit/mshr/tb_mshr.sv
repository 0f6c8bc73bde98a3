
// Unit harness: outstanding manager with its PID pool and response router
module tb_mshr
  import sb_pkg::*;
#(
    parameter int unsigned CFG_SEL = 0,
    localparam cfg_t CFG = (CFG_SEL == 4) ? CfgMtt : CfgQpc,
    localparam int unsigned NumPids = CFG.pids,
    localparam int unsigned LineBits = CFG.line_bytes * 8,
    localparam int unsigned LineBytes = CFG.line_bytes,
    localparam int unsigned LineIdxBits = line_index_bits(CFG),
    localparam int unsigned WayBits = $clog2(CFG.ways),
    localparam int unsigned SlotBits = $clog2(CFG.wb_slots)
) (
    input logic clk_i,
    input logic rst_ni,

    // PID pool
    input  logic                          alloc_i,
    output logic [          PidWidth-1:0] pid_o,
    output logic                          avail_o,
    output logic [$clog2(CFG.pids+1)-1:0] free_count_o,
    output logic [           NumPids-1:0] free_mask_o,

    // S3 side
    input  logic [ LineIdxBits-1:0] lookup_line_i,
    output logic                    lookup_hit_o,
    output logic [    PidWidth-1:0] lookup_pid_o,
    output logic                    lookup_parked_o,
    input  logic                    cmd_valid_i,
    input  logic [             2:0] cmd_i,
    input  logic [    PidWidth-1:0] cmd_pid_i,
    input  logic [    PidWidth-1:0] cmd_head_i,
    input  logic [ LineIdxBits-1:0] cmd_line_i,
    input  logic [     WayBits-1:0] cmd_way_i,
    input  logic [$bits(ctl_t)-1:0] cmd_ctl_i,
    input  logic                    cmd_wb_wait_i,
    input  logic [    SlotBits-1:0] cmd_wb_slot_i,
    input  logic                    cmd_keep_wake_i,
    input  logic                    cmd_keep_hold_i,
    input  logic [    LineBits-1:0] cmd_data_i,
    input  logic [   LineBytes-1:0] cmd_mask_i,

    // Install
    output logic                   inst_valid_o,
    input  logic                   inst_ready_i,
    output logic [LineIdxBits-1:0] inst_line_o,
    output logic [    WayBits-1:0] inst_way_o,
    output logic                   inst_dirty_o,
    output logic                   inst_fail_o,
    output logic [   LineBits-1:0] inst_data_o,

    // Write-back buffer
    input logic [CFG.wb_slots-1:0] wb_busy_i,
    input logic [CFG.wb_slots-1:0] wb_poisoned_i,
    input logic                    wb_alloc_valid_i,
    input logic [    SlotBits-1:0] wb_alloc_slot_i,
    input logic [ LineIdxBits-1:0] wb_alloc_line_i,

    // Host
    output logic                    fetch_valid_o,
    input  logic                    fetch_ready_i,
    output logic [    PidWidth-1:0] fetch_pid_o,
    output logic [ LineIdxBits-1:0] fetch_line_o,
    input  logic                    rbeat_valid_i,
    input  logic [    PidWidth-1:0] rbeat_pid_i,
    input  logic [AxiDataWidth-1:0] rbeat_data_i,
    input  logic                    rbeat_err_i,
    output logic                    fill_err_valid_o,
    output logic [AxiRespWidth-1:0] fill_err_resp_o,
    output logic [ LineIdxBits-1:0] fill_err_line_o,

    // Wait queue
    output logic                    wake_valid_o,
    input  logic                    wake_ready_i,
    output logic [$bits(ctl_t)-1:0] wake_ctl_o,
    output logic [ LineIdxBits-1:0] wake_line_o,

    // Router side
    input  logic                                    grant_valid_i,
    input  logic [RequesterWidth-1:0]               grant_requester_i,
    input  logic                                    credit_ret_valid_i,
    input  logic [RequesterWidth-1:0]               credit_ret_requester_i,
    input  logic                                    s5_valid_i,
    input  logic [RequesterWidth-1:0]               s5_requester_i,
    input  logic [      PidWidth-1:0]               s5_pid_i,
    output logic                                    rel_valid_o,
    output logic                                    rel_accept_o,
    output logic [      PidWidth-1:0]               rel_pid_o,
    output logic [               3:0]               rel_status_o,
    output logic [      LineBits-1:0]               rel_line_o,
    output logic                                    spill_done_o,
    output logic [      PidWidth-1:0]               spill_done_pid_o,
    output logic [ NumRequesters-1:0]               rsp_valid_o,
    input  logic [ NumRequesters-1:0]               rsp_ready_i,
    output logic [ NumRequesters-1:0][PidWidth-1:0] rsp_pid_o,
    output logic [ NumRequesters-1:0][         3:0] rsp_status_o,
    output logic [ NumRequesters-1:0][LineBits-1:0] rsp_line_o,
    output logic [ NumRequesters-1:0]               credit_ok_o,
    output logic [ NumRequesters-1:0]               skip_grant_o
);

  typedef struct packed {
    logic [PidWidth-1:0] pid;
    status_e             status;
    logic [LineBits-1:0] line;
  } rsp_t;

  logic    [RequesterWidth-1:0] rel_requester;
  ctl_t                         rel_ctl;
  status_e                      rel_status;
  logic    [      LineBits-1:0] rel_line;
  logic                         spill_rd_valid;
  logic                         spill_rd_ready;
  logic    [      PidWidth-1:0] spill_rd_pid;
  logic    [      LineBits-1:0] spill_rd_line;
  ctl_t                         spill_rd_ctl;
  status_e                      spill_rd_status;
  ctl_t                         wake_ctl;
  rsp_t                         rel_rsp;
  rsp_t                         spill_rsp;
  rsp_t                         s5_rsp;
  rsp_t    [ NumRequesters-1:0] rsp;

  sb_pid_pool #(
      .CFG(CFG)
  ) u_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (alloc_i),
      .pid_o          (pid_o),
      .avail_o        (avail_o),
      .free_count_o   (free_count_o),
      .pid_reserve_i  (8'd8),
      .above_reserve_o(),
      .free_mask_i    (free_mask_o)
  );

  // Payload written for the write entries alone
  ctl_t pay_ctl;
  logic pay_wr_valid;

  assign pay_ctl      = ctl_t'(cmd_ctl_i);
  assign pay_wr_valid = cmd_valid_i && mshr_cmd_e'(cmd_i) inside {CMD_MISS, CMD_PARK, CMD_LOCK, CMD_APPEND}
      && is_write(pay_ctl.op);

  sb_mshr #(
      .CFG(CFG)
  ) u_mshr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_line_i    (lookup_line_i),
      .lookup_hit_o     (lookup_hit_o),
      .lookup_pid_o     (lookup_pid_o),
      .lookup_parked_o  (lookup_parked_o),
      .lookup_hidden_o  (),
      .hide_valid_i     (1'b0),
      .hide_pid_i       ('0),
      .inst_hidden_o    (),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_i            (mshr_cmd_e'(cmd_i)),
      .cmd_pid_i        (cmd_pid_i),
      .cmd_head_i       (cmd_head_i),
      .cmd_line_i       (cmd_line_i),
      .cmd_way_i        (cmd_way_i),
      .cmd_ctl_i        (ctl_t'(cmd_ctl_i)),
      .cmd_wb_wait_i    (cmd_wb_wait_i),
      .cmd_wb_slot_i    (cmd_wb_slot_i),
      .cmd_keep_wake_i  (cmd_keep_wake_i),
      .cmd_keep_hold_i  (cmd_keep_hold_i),
      .cmd_wait_ways_i  ('1),
      .cmd_data_i       (cmd_data_i),
      .cmd_mask_i       (cmd_mask_i),
      .pay_wr_valid_i   (pay_wr_valid),
      .pay_wr_pid_i     (cmd_pid_i),
      .inst_valid_o     (inst_valid_o),
      .inst_ready_i     (inst_ready_i),
      .inst_line_o      (inst_line_o),
      .inst_way_o       (inst_way_o),
      .inst_dirty_o     (inst_dirty_o),
      .inst_fail_o      (inst_fail_o),
      .inst_lock_o      (),
      .inst_owner_o     (),
      .inst_data_o      (inst_data_o),
      .inst_hold_o      (),
      .hold_query_valid_i(1'b0),
      .hold_query_pid_i ('0),
      .hold_s3_valid_o  (),
      .hold_s3_way_o    (),
      .unlock_rel_valid_i(1'b0),
      .unlock_rel_pid_i ('0),
      .unlock_rel_line_i('0),
      .unlock_rel_poison_i(1'b0),
      .unlock_stage_free_o(),
      .own_wait_i       ('0),
      .own_hold_i       ('0),
      .unlock_wake_valid_i(1'b0),
      .unlock_wake_set_i('0),
      .mark_wake_valid_i(1'b0),
      .mark_wake_set_i('0),
      .wb_busy_i        (wb_busy_i),
      .wb_poisoned_i    (wb_poisoned_i),
      .wb_free_i        (1'b1),
      .wb_alloc_valid_i (wb_alloc_valid_i),
      .wb_alloc_slot_i  (wb_alloc_slot_i),
      .wb_alloc_line_i  (wb_alloc_line_i),
      .fetch_valid_o    (fetch_valid_o),
      .fetch_ready_i    (fetch_ready_i),
      .fetch_pid_o      (fetch_pid_o),
      .fetch_line_o     (fetch_line_o),
      .rbeat_valid_i    (rbeat_valid_i),
      .rbeat_pid_i      (rbeat_pid_i),
      .rbeat_data_i     (rbeat_data_i),
      .rbeat_resp_i     (rbeat_err_i ? AxiRespSlvErr : AxiRespOkay),
      .fill_err_valid_o (fill_err_valid_o),
      .fill_err_resp_o  (fill_err_resp_o),
      .fill_err_line_o  (fill_err_line_o),
      .rel_valid_o      (rel_valid_o),
      .rel_requester_o  (rel_requester),
      .rel_pid_o        (rel_pid_o),
      .rel_ctl_o        (rel_ctl),
      .rel_status_o     (rel_status),
      .rel_line_o       (rel_line),
      .rel_accept_i     (rel_accept_o),
      .spill_rd_valid_i (spill_rd_valid),
      .spill_rd_ready_o (spill_rd_ready),
      .spill_rd_pid_i   (spill_rd_pid),
      .spill_rd_line_o  (spill_rd_line),
      .spill_rd_ctl_o   (spill_rd_ctl),
      .spill_rd_status_o(spill_rd_status),
      .spill_done_i     (spill_done_o),
      .spill_done_pid_i (spill_done_pid_o),
      .wake_valid_o     (wake_valid_o),
      .wake_ready_i     (wake_ready_i),
      .wake_ctl_o       (wake_ctl),
      .wake_line_o      (wake_line_o),
      .free_mask_o      (free_mask_o)
  );

  assign wake_ctl_o   = wake_ctl;
  assign rel_status_o = rel_status;
  assign rel_line_o   = rel_line;

  // Responses carry the PID so the testbench can match them
  always_comb begin
    rel_rsp.pid      = rel_pid_o;
    rel_rsp.status   = rel_status;
    rel_rsp.line     = rel_line;
    spill_rsp.pid    = spill_rd_ctl.pid;
    spill_rsp.status = spill_rd_status;
    spill_rsp.line   = spill_rd_line;
    s5_rsp.pid       = s5_pid_i;
    s5_rsp.status    = ST_OK;
    s5_rsp.line      = '0;
  end

  sb_rsp_router #(
      .CFG  (CFG),
      .rsp_t(rsp_t)
  ) u_router (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .grant_valid_i         (grant_valid_i),
      .grant_requester_i     (grant_requester_i),
      .credit_ret_valid_i    (credit_ret_valid_i),
      .credit_ret_requester_i(credit_ret_requester_i),
      .s5_valid_i            (s5_valid_i),
      .s5_requester_i        (s5_requester_i),
      .s5_rsp_i              (s5_rsp),
      .rel_valid_i           (rel_valid_o),
      .rel_requester_i       (rel_requester),
      .rel_pid_i             (rel_pid_o),
      .rel_rsp_i             (rel_rsp),
      .rel_accept_o          (rel_accept_o),
      .spill_rd_valid_o      (spill_rd_valid),
      .spill_rd_ready_i      (spill_rd_ready),
      .spill_rd_pid_o        (spill_rd_pid),
      .spill_rd_rsp_i        (spill_rsp),
      .spill_done_o          (spill_done_o),
      .spill_done_pid_o      (spill_done_pid_o),
      .rsp_valid_o           (rsp_valid_o),
      .rsp_ready_i           (rsp_ready_i),
      .rsp_o                 (rsp),
      .credit_ok_o           (credit_ok_o),
      .skip_grant_o          (skip_grant_o)
  );

  for (genvar r = 0; r < NumRequesters; r++) begin : g_ports
    assign rsp_pid_o[r]    = rsp[r].pid;
    assign rsp_status_o[r] = rsp[r].status;
    assign rsp_line_o[r]   = rsp[r].line;
  end

endmodule

