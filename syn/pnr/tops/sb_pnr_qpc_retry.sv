// Layout top of the QPC engine's sb_retry_queue at its release size, written by make_qpc_tops.py
module sb_pnr_qpc_retry
  import sb_pkg::*;
#(
    localparam cfg_t CFG = sb_pkg::CfgQpc,
    localparam int unsigned WayBits = $clog2(CFG.ways),
    localparam int unsigned LineBits = CFG.line_bytes * 8,
    localparam int unsigned LineBytes = CFG.line_bytes,
    localparam int unsigned LineIdxBits = line_index_bits(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic               stage_valid_i,
    input logic               push_valid_i,
    input logic               push_claim_i,
    input logic               push_own_i,
    input logic [WayBits-1:0] push_way_i,
    input ctl_t               push_ctl_i,
    input logic [ LineBits-1:0] s5_data_i,
    input logic [LineBytes-1:0] s5_mask_i,
    input logic                 late_stage_i,
    input logic                 late_valid_i,
    input logic                 late_own_i,
    input ctl_t                 late_ctl_i,
    input logic                 flight_leave_i,
    input  logic [LineIdxBits-1:0] lookup_line_i,
    output logic                   lookup_hit_o,
    output logic                 replay_valid_o,
    input  logic                 replay_ready_i,
    output ctl_t                 replay_ctl_o,
    output logic [ LineBits-1:0] replay_data_o,
    output logic [LineBytes-1:0] replay_mask_o,
    output logic               bind_valid_o,
    input  logic               bind_ready_i,
    output ctl_t               bind_ctl_o,
    output logic [WayBits-1:0] bind_way_o,
    input logic resolve_valid_i,
    input logic resolve_keep_i,
    input logic resolve_wb_i,
    input  logic                   lost_mark_i,
    input  logic [LineIdxBits-1:0] lost_line_i,
    output logic                   replay_lost_o,
    input logic                     pid_avail_i,
    input logic                     pid_free_i,
    input logic                     wb_free_i,
    input logic [NumRequesters-1:0] room_i,
    output logic                    claim_block_o,
    input  logic [NumClients-1:0] lock_held_i,
    output logic [NumClients-1:0] own_wait_o,
    input  logic [NumClients-1:0] own_clear_i,
    output logic [$clog2(CFG.retry_depth+1)-1:0] free_o
);

  sb_retry_queue #(
      .CFG(CFG)
  ) u_unit (.*);

endmodule
