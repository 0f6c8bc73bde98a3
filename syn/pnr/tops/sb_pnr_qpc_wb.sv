// Layout top of the QPC engine's sb_wb_buffer at its release size, written by make_qpc_tops.py
module sb_pnr_qpc_wb #(
    localparam  sb_pkg::cfg_t CFG         = sb_pkg::CfgQpc,
    localparam int unsigned  Slots       = CFG.wb_slots,
    localparam int unsigned  SlotBits    = (CFG.wb_slots > 1) ? $clog2(CFG.wb_slots) : 1,
    localparam int unsigned  LineBits    = CFG.line_bytes * 8,
    localparam int unsigned  LineBeats   = CFG.line_bytes / sb_pkg::AxiBeatBytes,
    localparam int unsigned  LineIdxBits = sb_pkg::line_index_bits(CFG),
    localparam int unsigned  WayBits     = $clog2(CFG.ways)
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             alloc_valid_i,
    input  logic [         LineIdxBits-1:0]                  alloc_line_i,
    output logic [            SlotBits-1:0]                  alloc_slot_o,
    input  logic                                             vdata_valid_i,
    input  logic [            LineBits-1:0]                  vdata_i,
    input  logic                                             vdata_poison_i,
    input  logic [         LineIdxBits-1:0]                  lookup_line_i,
    output logic                                             lookup_hit_o,
    output logic [            SlotBits-1:0]                  lookup_slot_o,
    output logic                                             lookup_poisoned_o,
    output logic                                             lookup_fresh_o,
    output logic                                             lookup_due_o,
    output logic                                             lookup_maint_o,
    input  logic                                             rd_valid_i,
    input  logic [            SlotBits-1:0]                  rd_slot_i,
    output logic [            LineBits-1:0]                  rd_data_o,
    output logic                                             aw_valid_o,
    input  logic                                             aw_ready_i,
    output logic [            SlotBits-1:0]                  aw_slot_o,
    output logic [         LineIdxBits-1:0]                  aw_line_o,
    output logic                                             w_valid_o,
    input  logic                                             w_ready_i,
    output logic [sb_pkg::AxiDataWidth-1:0]                  w_data_o,
    output logic                                             w_last_o,
    input  logic                                             b_valid_i,
    input  logic [            SlotBits-1:0]                  b_slot_i,
    input  logic                                             b_err_i,
    output logic [               Slots-1:0]                  wb_busy_o,
    output logic [               Slots-1:0]                  wb_poisoned_o,
    output logic [               Slots-1:0][LineIdxBits-1:0] wb_line_o,
    output logic                                             free_o,
    input  logic                                             alloc_maint_i,
    input  logic                                             alloc_keep_i,
    input  logic [             WayBits-1:0]                  alloc_way_i,
    input  logic                                             release_valid_i,
    input  logic [            SlotBits-1:0]                  release_slot_i,
    output logic                                             mark_b_valid_o,
    output logic [         LineIdxBits-1:0]                  mark_b_line_o,
    output logic [             WayBits-1:0]                  mark_b_way_o,
    output logic                                             maint_busy_o,
    output logic                                             maint_err_o
);

  sb_wb_buffer #(
      .CFG(CFG)
  ) u_unit (.*);

endmodule
