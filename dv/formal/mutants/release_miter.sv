// Release engine against its mutant copy, under one reset and shared inputs
module release_miter
  import sb_pkg::*;
#(
    // Clear to compare every output in every cycle, a check that must fail
    parameter bit Masked = 1'b1,
    localparam cfg_t CFG = '{
        ctx: CTX_CQC,
        sets: 4,
        ways: 2,
        line_bytes: 2,
        entry_bytes: 2,
        pids: 4,
        retry_depth: 2,
        wb_slots: 2,
        rsp_fifo_depth: 2,
        dwq_depth: 2,
        lock_en: 1'b1
    },
    localparam int unsigned NumPids = CFG.pids,
    localparam int unsigned LineBits = CFG.line_bytes * 8,
    localparam int unsigned LineBytes = CFG.line_bytes,
    localparam int unsigned LineIdxBits = line_index_bits(CFG),
    localparam int unsigned WayBits = $clog2(CFG.ways)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  ready_valid_i,
    input logic    [         PidWidth-1:0]       ready_pid_i,
    input logic    [          NumPids-1:0]       has_next_i,
    input logic    [          NumPids-1:0][PidWidth-1:0] next_pid_i,
    input ctl_t    [          NumPids-1:0]       ctl_i,
    input status_e [          NumPids-1:0]       head_status_i,
    input logic    [          NumPids-1:0][LineIdxBits-1:0] head_line_i,
    input logic    [          NumPids-1:0][WayBits-1:0] head_way_i,
    input logic    [          NumPids-1:0]       head_lock_i,
    input logic                                  append_valid_i,
    input logic    [         PidWidth-1:0]       append_head_i,
    input logic                                  beat_busy_i,
    input logic    [         LineBits-1:0]       line_rd_data_i,
    input logic    [         LineBits-1:0]       payload_data_i,
    input logic    [        LineBytes-1:0]       payload_mask_i,
    input logic                                  rel_accept_i,
    input logic                                  inst_room_i,
    input logic    [       NumClients-1:0]       own_wait_i,
    input logic    [       NumClients-1:0]       own_hold_i
);

  // Outputs of both copies
  typedef struct packed {
    logic                   ready_pop;
    logic                   line_rd_valid;
    logic [PidWidth-1:0]    line_rd_pid;
    logic                   line_wr_valid;
    logic [PidWidth-1:0]    line_wr_pid;
    logic [LineBits-1:0]    line_wr_data;
    logic                   payload_rd_valid;
    logic [PidWidth-1:0]    payload_rd_pid;
    logic                   rel_valid;
    logic [RequesterWidth-1:0] rel_requester;
    logic [PidWidth-1:0]    rel_pid;
    ctl_t                   rel_ctl;
    status_e                rel_status;
    logic [LineBits-1:0]    rel_line;
    logic                   applied_valid;
    logic [PidWidth-1:0]    applied_pid;
    logic                   applied_done;
    status_e                applied_status;
    logic                   inst_valid;
    logic                   inst_ready;
    logic [LineIdxBits-1:0] inst_line;
    logic [WayBits-1:0]     inst_way;
    logic                   inst_dirty;
    logic                   inst_fail;
    logic                   inst_lock;
    logic [RequesterWidth-1:0] inst_owner;
    logic [LineBits-1:0]    inst_data;
    logic                   close_valid;
    logic [PidWidth-1:0]    close_head;
    logic                   link_valid;
    logic [PidWidth-1:0]    link_from;
    logic [PidWidth-1:0]    link_to;
    logic                   cut_valid;
    logic [PidWidth-1:0]    cut_pid;
    logic                   relink_valid;
    logic [PidWidth-1:0]    relink_head;
    logic [PidWidth-1:0]    relink_tail;
    logic                   rsp_done_valid;
    logic [PidWidth-1:0]    rsp_done_pid;
    logic                   keep_valid;
    logic [PidWidth-1:0]    keep_pid;
  } side_t;

  side_t a, b;

  // The tag pipeline takes a failed install without room, so each copy sees
  // a ready made from its own fail flag.
  assign a.inst_ready = a.inst_fail || inst_room_i;
  assign b.inst_ready = b.inst_fail || inst_room_i;

  sb_release #(
      .CFG(CFG)
  ) u_original (
      .clk_i, .rst_ni, .ready_valid_i, .ready_pid_i,
      .ready_pop_o       (a.ready_pop),
      .has_next_i, .next_pid_i, .ctl_i, .head_status_i, .head_line_i, .head_way_i, .head_lock_i,
      .append_valid_i, .append_head_i, .beat_busy_i,
      .line_rd_valid_o   (a.line_rd_valid),
      .line_rd_pid_o     (a.line_rd_pid),
      .line_rd_data_i,
      .line_wr_valid_o   (a.line_wr_valid),
      .line_wr_pid_o     (a.line_wr_pid),
      .line_wr_data_o    (a.line_wr_data),
      .payload_rd_valid_o(a.payload_rd_valid),
      .payload_rd_pid_o  (a.payload_rd_pid),
      .payload_data_i, .payload_mask_i,
      .rel_valid_o       (a.rel_valid),
      .rel_requester_o   (a.rel_requester),
      .rel_pid_o         (a.rel_pid),
      .rel_ctl_o         (a.rel_ctl),
      .rel_status_o      (a.rel_status),
      .rel_line_o        (a.rel_line),
      .rel_accept_i,
      .applied_valid_o   (a.applied_valid),
      .applied_pid_o     (a.applied_pid),
      .applied_done_o    (a.applied_done),
      .applied_status_o  (a.applied_status),
      .inst_valid_o      (a.inst_valid),
      .inst_ready_i      (a.inst_ready),
      .inst_line_o       (a.inst_line),
      .inst_way_o        (a.inst_way),
      .inst_dirty_o      (a.inst_dirty),
      .inst_fail_o       (a.inst_fail),
      .inst_lock_o       (a.inst_lock),
      .inst_owner_o      (a.inst_owner),
      .inst_data_o       (a.inst_data),
      .close_valid_o     (a.close_valid),
      .close_head_o      (a.close_head),
      .link_valid_o      (a.link_valid),
      .link_from_o       (a.link_from),
      .link_to_o         (a.link_to),
      .cut_valid_o       (a.cut_valid),
      .cut_pid_o         (a.cut_pid),
      .relink_valid_o    (a.relink_valid),
      .relink_head_o     (a.relink_head),
      .relink_tail_o     (a.relink_tail),
      .own_wait_i, .own_hold_i,
      .rsp_done_valid_o  (a.rsp_done_valid),
      .rsp_done_pid_o    (a.rsp_done_pid),
      .keep_valid_o      (a.keep_valid),
      .keep_pid_o        (a.keep_pid)
  );

  sb_release_mutant #(
      .CFG(CFG)
  ) u_mutant (
      .clk_i, .rst_ni, .ready_valid_i, .ready_pid_i,
      .ready_pop_o       (b.ready_pop),
      .has_next_i, .next_pid_i, .ctl_i, .head_status_i, .head_line_i, .head_way_i, .head_lock_i,
      .append_valid_i, .append_head_i, .beat_busy_i,
      .line_rd_valid_o   (b.line_rd_valid),
      .line_rd_pid_o     (b.line_rd_pid),
      .line_rd_data_i,
      .line_wr_valid_o   (b.line_wr_valid),
      .line_wr_pid_o     (b.line_wr_pid),
      .line_wr_data_o    (b.line_wr_data),
      .payload_rd_valid_o(b.payload_rd_valid),
      .payload_rd_pid_o  (b.payload_rd_pid),
      .payload_data_i, .payload_mask_i,
      .rel_valid_o       (b.rel_valid),
      .rel_requester_o   (b.rel_requester),
      .rel_pid_o         (b.rel_pid),
      .rel_ctl_o         (b.rel_ctl),
      .rel_status_o      (b.rel_status),
      .rel_line_o        (b.rel_line),
      .rel_accept_i,
      .applied_valid_o   (b.applied_valid),
      .applied_pid_o     (b.applied_pid),
      .applied_done_o    (b.applied_done),
      .applied_status_o  (b.applied_status),
      .inst_valid_o      (b.inst_valid),
      .inst_ready_i      (b.inst_ready),
      .inst_line_o       (b.inst_line),
      .inst_way_o        (b.inst_way),
      .inst_dirty_o      (b.inst_dirty),
      .inst_fail_o       (b.inst_fail),
      .inst_lock_o       (b.inst_lock),
      .inst_owner_o      (b.inst_owner),
      .inst_data_o       (b.inst_data),
      .close_valid_o     (b.close_valid),
      .close_head_o      (b.close_head),
      .link_valid_o      (b.link_valid),
      .link_from_o       (b.link_from),
      .link_to_o         (b.link_to),
      .cut_valid_o       (b.cut_valid),
      .cut_pid_o         (b.cut_pid),
      .relink_valid_o    (b.relink_valid),
      .relink_head_o     (b.relink_head),
      .relink_tail_o     (b.relink_tail),
      .own_wait_i, .own_hold_i,
      .rsp_done_valid_o  (b.rsp_done_valid),
      .rsp_done_pid_o    (b.rsp_done_pid),
      .keep_valid_o      (b.keep_valid),
      .keep_pid_o        (b.keep_pid)
  );

  // Payloads count only while their valid is high
  function automatic side_t visible(side_t s);
    side_t v = s;
    if (!Masked) return v;
    if (!s.line_rd_valid) v.line_rd_pid = '0;
    if (!s.line_wr_valid) begin
      v.line_wr_pid  = '0;
      v.line_wr_data = '0;
    end
    if (!s.payload_rd_valid) v.payload_rd_pid = '0;
    if (!s.rel_valid) begin
      v.rel_requester = '0;
      v.rel_pid       = '0;
      v.rel_ctl       = '0;
      v.rel_status    = ST_OK;
      v.rel_line      = '0;
    end
    if (!s.applied_valid) begin
      v.applied_pid    = '0;
      v.applied_done   = 1'b0;
      v.applied_status = ST_OK;
    end
    if (!s.inst_valid) begin
      v.inst_ready = 1'b0;
      v.inst_line  = '0;
      v.inst_way   = '0;
      v.inst_dirty = 1'b0;
      v.inst_fail  = 1'b0;
      v.inst_lock  = 1'b0;
      v.inst_owner = '0;
      v.inst_data  = '0;
    end
    if (!s.close_valid) v.close_head = '0;
    if (!s.link_valid) begin
      v.link_from = '0;
      v.link_to   = '0;
    end
    if (!s.cut_valid) v.cut_pid = '0;
    if (!s.relink_valid) begin
      v.relink_head = '0;
      v.relink_tail = '0;
    end
    if (!s.rsp_done_valid) v.rsp_done_pid = '0;
    if (!s.keep_valid) v.keep_pid = '0;
    return v;
  endfunction

  // Reset in the first step only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  always_comb begin
    if (!first_q) assert (visible(a) == visible(b));
  end

endmodule
