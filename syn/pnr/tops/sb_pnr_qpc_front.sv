// Layout top of the QPC engine's sb_frontend at its release size, written by make_qpc_tops.py
module sb_pnr_qpc_front
  import sb_pkg::*;
#(
    localparam cfg_t CFG   = sb_pkg::CfgQpc,
    localparam type  req_t = qpc_req_t
) (
    input logic clk_i,
    input logic rst_ni,
    input  logic [NumRequesters-1:0] req_valid_i,
    output logic [NumRequesters-1:0] req_ready_o,
    input  req_t [NumRequesters-1:0] req_i,
    input  logic [NumClients-1:0] unlock_valid_i,
    output logic [NumClients-1:0] unlock_ready_o,
    input  req_t [NumClients-1:0] unlock_i,
    input  logic                        replay_valid_i,
    output logic                        replay_ready_o,
    input  ctl_t                        replay_ctl_i,
    input  logic [CFG.line_bytes*8-1:0] replay_data_i,
    input  logic [  CFG.line_bytes-1:0] replay_mask_i,
    input  logic wake_valid_i,
    output logic wake_ready_o,
    input  ctl_t wake_ctl_i,
    input logic [            NumRequesters-1:0][WeightWidth-1:0] weight_i,
    input logic [                         31:0]                  table_size_i,
    input logic [            NumRequesters-1:0]                  credit_ok_i,
    input logic [            NumRequesters-1:0]                  replay_room_i,
    input logic [            NumRequesters-1:0]                  skip_grant_i,
    input logic [$clog2(CFG.retry_depth+1)-1:0]                  retry_free_i,
    input logic [  $clog2(CFG.dwq_depth+1)-1:0]                  dwq_free_i,
    input logic                                                  dwq_drain_i,
    input logic [                          1:0]                  unlock_stage_free_i,
    input logic [               NumClients-1:0]                  unlock_wait_i,
    input logic [NumRequesters-1:0] lock_owner_req_i,
    input logic [   NumClients-1:0] lock_owner_unlock_i,
    input logic [   NumClients-1:0] lock_owner_line_i,
    input logic                      s5_lock_answer_i,
    input logic [RequesterWidth-1:0] s5_lock_client_i,
    input logic                      rel_lock_answer_i,
    input logic [RequesterWidth-1:0] rel_lock_client_i,
    output logic                      grant_valid_o,
    output logic [RequesterWidth-1:0] grant_requester_o,
    output logic                      grant_replay_o,
    output logic                        s1_valid_o,
    output ctl_t                        s1_ctl_o,
    output logic [CFG.line_bytes*8-1:0] s1_data_o,
    output logic [  CFG.line_bytes-1:0] s1_mask_o,
    output logic idle_o
);

  sb_frontend #(
      .CFG(CFG),
      .req_t(req_t)
  ) u_unit (.*);

endmodule
