// Outstanding manager of one cache engine. A miss becomes a chain head in the
// target CAM, and later requests to its line are linked behind it, so one
// fetch serves them all. This module decodes the S3 command and joins the
// table, the fill tracking, the wait queue and the release engine to the two
// PID-indexed RAMs.
module sb_mshr
  import sb_pkg::*;
#(
    parameter cfg_t CFG = CfgQpc,
    localparam int unsigned NumPids = CFG.pids,
    localparam int unsigned LineBits = CFG.line_bytes * 8,
    localparam int unsigned LineBytes = CFG.line_bytes,
    localparam int unsigned LineIdxBits = line_index_bits(CFG),
    localparam int unsigned WayBits = $clog2(CFG.ways),
    localparam int unsigned SlotBits = $clog2(CFG.wb_slots)
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Lookup at S3
    input  logic [LineIdxBits-1:0] lookup_line_i,
    output logic                   lookup_hit_o,
    output logic [   PidWidth-1:0] lookup_pid_o,
    output logic                   lookup_parked_o,
    output logic                   lookup_hidden_o,
    // The head found has seen its write-back slot poisoned
    output logic                   lookup_lost_o,

    // An invalidate hides a pending chain from the CAM, so later requests
    // to its line wait for it to close and are never appended to it
    input  logic                hide_valid_i,
    input  logic [PidWidth-1:0] hide_pid_i,
    output logic                inst_hidden_o,

    // Command from S3
    input logic                        cmd_valid_i,
    input mshr_cmd_e                   cmd_i,
    input logic      [   PidWidth-1:0] cmd_pid_i,
    input logic      [   PidWidth-1:0] cmd_head_i,
    input logic      [LineIdxBits-1:0] cmd_line_i,
    input logic      [    WayBits-1:0] cmd_way_i,
    input ctl_t                        cmd_ctl_i,
    input logic                        cmd_wb_wait_i,
    input logic      [   SlotBits-1:0] cmd_wb_slot_i,
    input logic                        cmd_keep_wake_i,
    input logic                        cmd_keep_hold_i,
    input logic      [   CFG.ways-1:0] cmd_wait_ways_i,
    input logic      [   LineBits-1:0] cmd_data_i,
    input logic      [  LineBytes-1:0] cmd_mask_i,

    // Payload write, made ahead of the command's decode. It also writes the
    // word of a free PID, or of a read taking one, which is never read.
    input logic                        pay_wr_valid_i,
    input logic      [   PidWidth-1:0] pay_wr_pid_i,

    // Install
    output logic                      inst_valid_o,
    input  logic                      inst_ready_i,
    output logic [   LineIdxBits-1:0] inst_line_o,
    output logic [       WayBits-1:0] inst_way_o,
    output logic                      inst_dirty_o,
    output logic                      inst_fail_o,
    output logic                      inst_lock_o,
    output logic [RequesterWidth-1:0] inst_owner_o,
    output logic [      LineBits-1:0] inst_data_o,
    output logic                      inst_hold_o,

    // Hold of the woken head at S2, for its S3
    input  logic                hold_query_valid_i,
    input  logic [PidWidth-1:0] hold_query_pid_i,
    output logic                hold_s3_valid_o,
    output logic [ WayBits-1:0] hold_s3_way_o,

    // Write-unlock with a chain behind its lock, and one without
    input  logic                        unlock_rel_valid_i,
    input  logic [        PidWidth-1:0] unlock_rel_pid_i,
    input  logic [        LineBits-1:0] unlock_rel_line_i,
    input  logic                        unlock_rel_poison_i,
    output logic [                 1:0] unlock_stage_free_o,
    input  logic [      NumClients-1:0] own_wait_i,
    input  logic [      NumClients-1:0] own_hold_i,
    input  logic                        unlock_wake_valid_i,
    input  logic [$clog2(CFG.sets)-1:0] unlock_wake_set_i,
    // A B response that unmarks a way makes it a victim again
    input  logic                        mark_wake_valid_i,
    input  logic [$clog2(CFG.sets)-1:0] mark_wake_set_i,

    // Write-back buffer state and its S3 allocation
    input logic [CFG.wb_slots-1:0] wb_busy_i,
    input logic [CFG.wb_slots-1:0] wb_poisoned_i,
    input logic                    wb_free_i,
    input logic                    wb_alloc_valid_i,
    input logic [    SlotBits-1:0] wb_alloc_slot_i,
    input logic [ LineIdxBits-1:0] wb_alloc_line_i,

    // Fetch and fill
    output logic                    fetch_valid_o,
    input  logic                    fetch_ready_i,
    output logic [    PidWidth-1:0] fetch_pid_o,
    output logic [ LineIdxBits-1:0] fetch_line_o,
    input  logic                    rbeat_valid_i,
    input  logic [    PidWidth-1:0] rbeat_pid_i,
    input  logic [AxiDataWidth-1:0] rbeat_data_i,
    input  logic [AxiRespWidth-1:0] rbeat_resp_i,

    // Failed fill, one cycle after its last beat
    output logic                    fill_err_valid_o,
    output logic [AxiRespWidth-1:0] fill_err_resp_o,
    output logic [ LineIdxBits-1:0] fill_err_line_o,

    // Released responses
    output logic                         rel_valid_o,
    output logic    [RequesterWidth-1:0] rel_requester_o,
    output logic    [      PidWidth-1:0] rel_pid_o,
    output ctl_t                         rel_ctl_o,
    output status_e                      rel_status_o,
    output logic    [      LineBits-1:0] rel_line_o,
    input  logic                         rel_accept_i,

    // Spill drain, line, ctl and status one cycle after the handshake
    input  logic                   spill_rd_valid_i,
    output logic                   spill_rd_ready_o,
    input  logic    [PidWidth-1:0] spill_rd_pid_i,
    output logic    [LineBits-1:0] spill_rd_line_o,
    output ctl_t                   spill_rd_ctl_o,
    output status_e                spill_rd_status_o,
    input  logic                   spill_done_i,
    input  logic    [PidWidth-1:0] spill_done_pid_i,

    // Wait queue
    output logic                   wake_valid_o,
    input  logic                   wake_ready_i,
    output ctl_t                   wake_ctl_o,
    output logic [LineIdxBits-1:0] wake_line_o,

    // PIDs returned to the pool
    output logic [NumPids-1:0] free_mask_o
);

  localparam int unsigned PidIndexBits = $clog2(NumPids);
  localparam int unsigned SetBits = $clog2(CFG.sets);
  localparam int unsigned LineBeats = CFG.line_bytes / AxiBeatBytes;
  localparam int unsigned BeatBits = (LineBeats > 1) ? $clog2(LineBeats) : 1;
  localparam int unsigned PayloadBits = LineBits + LineBytes;

  typedef struct packed {
    logic [LineBytes-1:0] mask;
    logic [LineBits-1:0]  data;
  } payload_t;

  // Table
  logic    [NumPids-1:0]                  busy;
  logic    [NumPids-1:0]                  cam;
  logic    [NumPids-1:0]                  hidden;
  logic    [NumPids-1:0]                  apply_pend;
  logic    [NumPids-1:0]                  rsp_pend;
  logic    [NumPids-1:0]                  has_next;
  logic    [NumPids-1:0]                  lock_chain;
  logic    [NumPids-1:0][   PidWidth-1:0] next_pid;
  logic    [NumPids-1:0][   PidWidth-1:0] tail_pid;
  logic    [NumPids-1:0][LineIdxBits-1:0] entry_line;
  logic    [NumPids-1:0][    WayBits-1:0] entry_way;
  ctl_t    [NumPids-1:0]                  entry_ctl;
  status_e [NumPids-1:0]                  head_status;
  status_e [NumPids-1:0]                  rsp_status;
  logic    [NumPids-1:0]                  parked;
  logic    [NumPids-1:0]                  lost;

  // Command decode
  logic                                   cmd_miss;
  logic                                   cmd_park;
  logic                                   cmd_lock;
  logic                                   cmd_new_head;
  logic                                   cmd_append;
  logic                                   cmd_new_entry;
  logic                                   cmd_unpark;
  logic                                   cmd_repark;

  assign cmd_miss = cmd_valid_i && cmd_i == CMD_MISS;
  assign cmd_park = cmd_valid_i && cmd_i == CMD_PARK;
  assign cmd_lock = cmd_valid_i && cmd_i == CMD_LOCK;
  assign cmd_new_head = cmd_miss || cmd_park || cmd_lock;
  assign cmd_append = cmd_valid_i && cmd_i == CMD_APPEND;
  assign cmd_new_entry = cmd_new_head || cmd_append;
  assign cmd_unpark = cmd_valid_i && cmd_i == CMD_UNPARK;
  assign cmd_repark = cmd_valid_i && cmd_i == CMD_REPARK;

  // Release engine events
  logic                    applied_valid;
  logic     [PidWidth-1:0] applied_pid;
  logic                    applied_done;
  status_e                 applied_status;
  logic                    close_valid;
  logic                    keep_valid;
  logic     [PidWidth-1:0] keep_pid;
  logic     [PidWidth-1:0] close_head;
  logic                    engine_line_rd;
  logic     [PidWidth-1:0] engine_line_pid;
  logic     [LineBits-1:0] line_rd_data;
  logic                    spill_wr_valid;
  logic     [PidWidth-1:0] spill_wr_pid;
  logic     [LineBits-1:0] spill_wr_data;
  logic                    payload_rd_valid;
  logic     [PidWidth-1:0] payload_rd_pid;
  payload_t                payload_rd_data;
  logic                    link_valid;
  logic     [PidWidth-1:0] link_from;
  logic     [PidWidth-1:0] link_to;
  logic                    cut_valid;
  logic     [PidWidth-1:0] cut_pid;
  logic                    relink_valid;
  logic     [PidWidth-1:0] relink_head;
  logic     [PidWidth-1:0] relink_tail;
  logic                    rsp_done_valid;
  logic     [PidWidth-1:0] rsp_done_pid;

  // Fill tracking
  logic                    fill_done;
  logic                    fill_failed;
  logic     [BeatBits-1:0] rbeat_index;
  logic                    poison_take;
  logic     [PidWidth-1:0] poison_pid;
  logic                    unlock_wr;
  logic     [PidWidth-1:0] unlock_wr_pid;
  logic     [LineBits-1:0] unlock_wr_line;
  logic                    unlock_wr_poison;
  logic                    ready_valid;
  logic     [PidWidth-1:0] ready_pid;
  logic                    ready_pop;

  sb_mshr_fill #(
      .CFG(CFG)
  ) u_fill (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cmd_new_head_i     (cmd_new_head),
      .cmd_new_entry_i    (cmd_new_entry),
      .cmd_unpark_i       (cmd_unpark),
      .cmd_miss_i         (cmd_miss),
      .cmd_pid_i          (cmd_pid_i),
      .cmd_wb_wait_i      (cmd_wb_wait_i),
      .cmd_wb_slot_i      (cmd_wb_slot_i),
      .line_i             (entry_line),
      .wb_busy_i          (wb_busy_i),
      .wb_poisoned_i      (wb_poisoned_i),
      .wb_alloc_valid_i   (wb_alloc_valid_i),
      .wb_alloc_slot_i    (wb_alloc_slot_i),
      .wb_alloc_line_i    (wb_alloc_line_i),
      .fetch_valid_o      (fetch_valid_o),
      .fetch_ready_i      (fetch_ready_i),
      .fetch_pid_o        (fetch_pid_o),
      .fetch_line_o       (fetch_line_o),
      .rbeat_valid_i      (rbeat_valid_i),
      .rbeat_pid_i        (rbeat_pid_i),
      .rbeat_resp_i       (rbeat_resp_i),
      .rbeat_index_o      (rbeat_index),
      .fill_err_valid_o   (fill_err_valid_o),
      .fill_err_resp_o    (fill_err_resp_o),
      .fill_err_line_o    (fill_err_line_o),
      .unlock_rel_valid_i (unlock_rel_valid_i),
      .unlock_rel_pid_i   (unlock_rel_pid_i),
      .unlock_rel_line_i  (unlock_rel_line_i),
      .unlock_rel_poison_i(unlock_rel_poison_i),
      .unlock_stage_free_o(unlock_stage_free_o),
      .fill_done_o        (fill_done),
      .fill_failed_o      (fill_failed),
      .poison_take_o      (poison_take),
      .poison_pid_o       (poison_pid),
      .unlock_wr_o        (unlock_wr),
      .unlock_wr_pid_o    (unlock_wr_pid),
      .unlock_wr_line_o   (unlock_wr_line),
      .unlock_wr_poison_o (unlock_wr_poison),
      .ready_valid_o      (ready_valid),
      .ready_pid_o        (ready_pid),
      .ready_pop_i        (ready_pop),
      .lost_o             (lost)
  );

  // Wait queue
  sb_mshr_wait #(
      .CFG(CFG)
  ) u_wait (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cmd_new_entry_i    (cmd_new_entry),
      .cmd_unpark_i       (cmd_unpark),
      .cmd_repark_i       (cmd_repark),
      .cmd_park_i         (cmd_park),
      .cmd_pid_i          (cmd_pid_i),
      .cmd_set_i          (cmd_line_i[SetBits-1:0]),
      .cmd_way_i          (cmd_way_i),
      .cmd_wait_ways_i    (cmd_wait_ways_i),
      .cmd_keep_wake_i    (cmd_keep_wake_i),
      .cmd_keep_hold_i    (cmd_keep_hold_i),
      .close_valid_i      (close_valid),
      .close_set_i        (inst_line_o[SetBits-1:0]),
      .close_way_i        (inst_way_o),
      .close_hold_o       (inst_hold_o),
      .unlock_wake_valid_i(unlock_wake_valid_i),
      .unlock_wake_set_i  (unlock_wake_set_i),
      .mark_wake_valid_i  (mark_wake_valid_i),
      .mark_wake_set_i    (mark_wake_set_i),
      .wb_free_i          (wb_free_i),
      .line_i             (entry_line),
      .ctl_i              (entry_ctl),
      .wake_valid_o       (wake_valid_o),
      .wake_ready_i       (wake_ready_i),
      .wake_ctl_o         (wake_ctl_o),
      .wake_line_o        (wake_line_o),
      .hold_query_valid_i (hold_query_valid_i),
      .hold_query_pid_i   (hold_query_pid_i),
      .hold_s3_valid_o    (hold_s3_valid_o),
      .hold_s3_way_o      (hold_s3_way_o),
      .parked_o           (parked)
  );

  logic [PidIndexBits-1:0] cmd_index;
  logic [PidIndexBits-1:0] beat_index;

  assign cmd_index  = PidIndexBits'(pid_index(cmd_pid_i, NumPids));
  assign beat_index = PidIndexBits'(pid_index(rbeat_pid_i, NumPids));

  // Chain table and target CAM
  sb_mshr_table #(
      .CFG(CFG)
  ) u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_line_i     (lookup_line_i),
      .lookup_hit_o      (lookup_hit_o),
      .lookup_pid_o      (lookup_pid_o),
      .lookup_parked_o   (lookup_parked_o),
      .lookup_hidden_o   (lookup_hidden_o),
      .lookup_lost_o     (lookup_lost_o),
      .parked_i          (parked),
      .lost_i            (lost),
      .hide_valid_i      (hide_valid_i),
      .hide_pid_i        (hide_pid_i),
      .cmd_new_head_i    (cmd_new_head),
      .cmd_append_i      (cmd_append),
      .cmd_new_entry_i   (cmd_new_entry),
      .cmd_unpark_i      (cmd_unpark),
      .cmd_miss_i        (cmd_miss),
      .cmd_lock_i        (cmd_lock),
      .cmd_pid_i         (cmd_pid_i),
      .cmd_head_i        (cmd_head_i),
      .cmd_line_i        (cmd_line_i),
      .cmd_way_i         (cmd_way_i),
      .cmd_ctl_i         (cmd_ctl_i),
      .fill_done_i       (fill_done),
      .fill_failed_i     (fill_failed),
      .fill_pid_i        (rbeat_pid_i),
      .poison_take_i     (poison_take),
      .poison_pid_i      (poison_pid),
      .unlock_wr_i       (unlock_wr),
      .unlock_wr_pid_i   (unlock_wr_pid),
      .unlock_wr_poison_i(unlock_wr_poison),
      .applied_valid_i   (applied_valid),
      .applied_pid_i     (applied_pid),
      .applied_done_i    (applied_done),
      .applied_status_i  (applied_status),
      .close_valid_i     (close_valid),
      .close_head_i      (close_head),
      .close_hidden_o    (inst_hidden_o),
      .keep_valid_i      (keep_valid),
      .keep_pid_i        (keep_pid),
      .link_valid_i      (link_valid),
      .link_from_i       (link_from),
      .link_to_i         (link_to),
      .cut_valid_i       (cut_valid),
      .cut_pid_i         (cut_pid),
      .relink_valid_i    (relink_valid),
      .relink_head_i     (relink_head),
      .relink_tail_i     (relink_tail),
      .rsp_done_valid_i  (rsp_done_valid),
      .rsp_done_pid_i    (rsp_done_pid),
      .spill_done_i      (spill_done_i),
      .spill_done_pid_i  (spill_done_pid_i),
      .busy_o            (busy),
      .cam_o             (cam),
      .hidden_o          (hidden),
      .apply_pend_o      (apply_pend),
      .rsp_pend_o        (rsp_pend),
      .has_next_o        (has_next),
      .lock_chain_o      (lock_chain),
      .next_o            (next_pid),
      .tail_o            (tail_pid),
      .line_o            (entry_line),
      .way_o             (entry_way),
      .ctl_o             (entry_ctl),
      .head_status_o     (head_status),
      .rsp_status_o      (rsp_status),
      .free_mask_o       (free_mask_o)
  );

  // Release engine
  sb_release #(
      .CFG(CFG)
  ) u_release (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ready_valid_i     (ready_valid),
      .ready_pid_i       (ready_pid),
      .ready_pop_o       (ready_pop),
      .has_next_i        (has_next),
      .next_pid_i        (next_pid),
      .ctl_i             (entry_ctl),
      .head_status_i     (head_status),
      .head_line_i       (entry_line),
      .head_way_i        (entry_way),
      .head_lock_i       (lock_chain),
      .append_valid_i    (cmd_append),
      .append_head_i     (cmd_head_i),
      .beat_busy_i       (rbeat_valid_i || unlock_wr),
      .line_rd_valid_o   (engine_line_rd),
      .line_rd_pid_o     (engine_line_pid),
      .line_rd_data_i    (line_rd_data),
      .line_wr_valid_o   (spill_wr_valid),
      .line_wr_pid_o     (spill_wr_pid),
      .line_wr_data_o    (spill_wr_data),
      .payload_rd_valid_o(payload_rd_valid),
      .payload_rd_pid_o  (payload_rd_pid),
      .payload_data_i    (payload_rd_data.data),
      .payload_mask_i    (payload_rd_data.mask),
      .rel_valid_o       (rel_valid_o),
      .rel_requester_o   (rel_requester_o),
      .rel_pid_o         (rel_pid_o),
      .rel_ctl_o         (rel_ctl_o),
      .rel_status_o      (rel_status_o),
      .rel_line_o        (rel_line_o),
      .rel_accept_i      (rel_accept_i),
      .applied_valid_o   (applied_valid),
      .applied_pid_o     (applied_pid),
      .applied_done_o    (applied_done),
      .applied_status_o  (applied_status),
      .inst_valid_o      (inst_valid_o),
      .inst_ready_i      (inst_ready_i),
      .inst_line_o       (inst_line_o),
      .inst_way_o        (inst_way_o),
      .inst_dirty_o      (inst_dirty_o),
      .inst_fail_o       (inst_fail_o),
      .inst_lock_o       (inst_lock_o),
      .inst_owner_o      (inst_owner_o),
      .inst_data_o       (inst_data_o),
      .close_valid_o     (close_valid),
      .close_head_o      (close_head),
      .link_valid_o      (link_valid),
      .link_from_o       (link_from),
      .link_to_o         (link_to),
      .cut_valid_o       (cut_valid),
      .cut_pid_o         (cut_pid),
      .relink_valid_o    (relink_valid),
      .relink_head_o     (relink_head),
      .relink_tail_o     (relink_tail),
      .own_wait_i        (own_wait_i),
      .own_hold_i        (own_hold_i),
      .rsp_done_valid_o  (rsp_done_valid),
      .rsp_done_pid_o    (rsp_done_pid),
      .keep_valid_o      (keep_valid),
      .keep_pid_o        (keep_pid)
  );

  // Line RAM: fill beats, spilled responses, engine and drain reads. Both
  // RAMs read in every cycle, since a read that nobody takes is harmless,
  // so that the release engine's select reaches only their addresses.
  logic                spill_rd_take;
  logic [PidWidth-1:0] spill_pid_q;

  assign spill_rd_ready_o = !engine_line_rd;
  assign spill_rd_take    = spill_rd_valid_i && spill_rd_ready_o;

  sb_line_ram #(
      .CFG(CFG)
  ) u_line_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .beat_valid_i(rbeat_valid_i),
      .beat_pid_i(beat_index),
      .beat_index_i(rbeat_index),
      .beat_data_i(rbeat_data_i),
      .line_valid_i(spill_wr_valid || unlock_wr),
      .line_pid_i(PidIndexBits'(pid_index(unlock_wr ? unlock_wr_pid : spill_wr_pid, NumPids))),
      .line_data_i(unlock_wr ? unlock_wr_line : spill_wr_data),
      .rd_valid_i(1'b1),
      .rd_pid_i(PidIndexBits'(pid_index(
          engine_line_rd ? engine_line_pid : spill_rd_pid_i, NumPids
      ))),
      .rd_data_o(line_rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_pid_q <= '0;
    end else if (spill_rd_take) begin
      spill_pid_q <= spill_rd_pid_i;
    end
  end

  assign spill_rd_line_o   = line_rd_data;
  assign spill_rd_ctl_o    = entry_ctl[pid_index(spill_pid_q, NumPids)];
  assign spill_rd_status_o = rsp_status[pid_index(spill_pid_q, NumPids)];

  // Payload RAM
  payload_t                payload_wr_data;
  logic [PidIndexBits-1:0] pay_wr_index;

  assign payload_wr_data.mask = cmd_mask_i;
  assign payload_wr_data.data = cmd_data_i;
  assign pay_wr_index         = PidIndexBits'(pid_index(pay_wr_pid_i, NumPids));

  sb_ram_1r1w #(
      .DEPTH(NumPids),
      .WIDTH(PayloadBits)
  ) u_payload_ram (
      .clk_i    (clk_i),
      .wr_en_i  (pay_wr_valid_i),
      .wr_addr_i(pay_wr_index),
      .wr_data_i(payload_wr_data),
      .rd_en_i  (1'b1),
      .rd_addr_i(PidIndexBits'(pid_index(payload_rd_pid, NumPids))),
      .rd_data_o(payload_rd_data)
  );

  // Chain proofs, the same properties and invariants as the formal harness
`ifndef SYNTHESIS
  // Release engine state
  logic                walk_hold;
  logic                walk_valid;
  logic                walk_first;
  logic                walk_merge;
  logic                walk_on;
  logic [PidWidth-1:0] walk_pid;
  logic [PidWidth-1:0] walk_head;
  logic [PidWidth-1:0] walk_last;
  logic                squash_valid;
  logic [PidWidth-1:0] squash_pid;
  logic                owner_valid;
  logic                lock_pend;
  logic [PidWidth-1:0] lock_pid;
  logic                late_valid;
  logic [PidWidth-1:0] late_pid;
  logic                kept_valid;
  logic [PidWidth-1:0] kept_first;
  logic [PidWidth-1:0] kept_tail;

  assign walk_hold    = u_release.hold_q;
  assign walk_valid   = u_release.w1_valid_q;
  assign walk_first   = walk_valid && u_release.w1_first_q;
  assign walk_merge   = walk_valid && !u_release.w1_first_q;
  assign walk_on      = walk_merge || walk_hold;
  assign walk_pid     = u_release.w1_pid_q;
  assign walk_head    = u_release.chain_head_q;
  assign walk_last    = u_release.last_q;
  assign squash_valid = u_release.squash_valid_q;
  assign squash_pid   = u_release.squash_pid_q;
  assign owner_valid  = u_release.owner_valid_q;
  assign lock_pend    = u_release.lock_pend_q;
  assign lock_pid     = u_release.lock_pid_q;
  assign late_valid   = u_release.late_valid_q;
  assign late_pid     = u_release.late_pid_q;
  assign kept_valid   = u_release.kept_valid_q;
  assign kept_first   = u_release.kept_first_q;
  assign kept_tail    = u_release.kept_tail_q;

  // Pool as the table sees it, entries owed a release, refused responses,
  // chains behind a lock that wait for the unlock
  logic [NumPids-1:0] model_free_q;
  logic [NumPids-1:0] model_returned_q;
  logic [NumPids-1:0] owed_q;
  logic [NumPids-1:0] spilled_q;
  logic [NumPids-1:0] drained_q;
  logic [NumPids-1:0] locked_q;
  logic [NumPids-1:0] new_pid;

  always_comb begin
    new_pid = '0;
    if (cmd_new_entry) new_pid[cmd_index] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_free_q     <= '1;
      model_returned_q <= '0;
      owed_q           <= '0;
      spilled_q        <= '0;
      drained_q        <= '0;
      locked_q         <= '0;
    end else begin
      model_free_q     <= (model_free_q & ~new_pid) | model_returned_q;
      model_returned_q <= free_mask_o;
      owed_q           <= (owed_q & ~u_table.apply_clear) | new_pid;
      if (spill_rd_take) begin
        spilled_q[pid_index(spill_rd_pid_i, NumPids)] <= 1'b0;
        drained_q[pid_index(spill_rd_pid_i, NumPids)] <= 1'b1;
      end
      if (spill_wr_valid) spilled_q[pid_index(spill_wr_pid, NumPids)] <= 1'b1;
      if (spill_done_i) drained_q[pid_index(spill_done_pid_i, NumPids)] <= 1'b0;
      if (unlock_rel_valid_i) locked_q[pid_index(unlock_rel_pid_i, NumPids)] <= 1'b0;
      if (cmd_new_head) locked_q[cmd_index] <= cmd_lock;
      if (relink_valid) locked_q[pid_index(relink_head, NumPids)] <= 1'b1;
    end
  end

  // Completed heads in the ready queue
  logic [NumPids-1:0] in_ready;
  logic               ready_ranged;
  logic               ready_distinct;

  always_comb begin
    logic [PidIndexBits-1:0] slot;
    logic [    PidWidth-1:0] entry;
    slot           = '0;
    entry          = '0;
    in_ready       = '0;
    ready_ranged   = 1'b1;
    ready_distinct = 1'b1;
    for (int k = 0; k < NumPids; k++) begin
      if (32'(k) >= 32'(u_fill.u_ready_queue.count_q)) break;
      slot  = u_fill.u_ready_queue.read_ptr_q + PidIndexBits'(k);
      entry = u_fill.u_ready_queue.storage_q[slot];
      if (!pid_in_range(entry, NumPids)) ready_ranged = 1'b0;
      if (in_ready[pid_index(entry, NumPids)]) ready_distinct = 1'b0;
      in_ready[pid_index(entry, NumPids)] = 1'b1;
    end
  end

  // Links the walk will still follow, and where each head is
  logic [NumPids-1:0] follow;
  logic [NumPids-1:0] at_stage;
  logic [NumPids-1:0] at_squash;
  logic [NumPids-1:0] at_first;
  logic [NumPids-1:0] at_walked;
  logic [NumPids-1:0] held_answer;

  always_comb begin
    for (int pid = 0; pid < NumPids; pid++) begin
      follow[pid] = has_next[pid] &&
          (apply_pend[pid] ||
           (walk_hold && PidIndexBits'(pid_index(walk_last, NumPids)) == PidIndexBits'(pid)));
      at_stage[pid] = (u_fill.stage_valid_q[0] && PidIndexBits
                       '(pid_index(u_fill.stage_pid_q[0], NumPids)) == PidIndexBits'(pid)) ||
          (u_fill.stage_valid_q[1] &&
           PidIndexBits'(pid_index(u_fill.stage_pid_q[1], NumPids)) == PidIndexBits'(pid));
      at_squash[pid] = squash_valid &&
          PidIndexBits'(pid_index(squash_pid, NumPids)) == PidIndexBits'(pid);
      at_first[pid] = walk_first &&
          PidIndexBits'(pid_index(walk_pid, NumPids)) == PidIndexBits'(pid);
      at_walked[pid] = walk_on &&
          PidIndexBits'(pid_index(walk_head, NumPids)) == PidIndexBits'(pid);
      held_answer[pid] =
          (lock_pend && PidIndexBits'(pid_index(lock_pid, NumPids)) == PidIndexBits'(pid)) ||
          (late_valid && PidIndexBits'(pid_index(late_pid, NumPids)) == PidIndexBits'(pid));
    end
  end

  // Each open head's chain from where the walk next reads it to its tail,
  // and the entries a lock walk keeps, from the first to the last kept
  logic [NumPids-1:0] chain_reaches_tail;
  logic [NumPids-1:0] chain_one_line;
  logic [NumPids-1:0] on_some_chain;
  logic [NumPids-1:0] on_kept;
  logic               kept_reaches_tail;
  logic               kept_one_line;

  always_comb begin
    logic [PidIndexBits-1:0] current;
    current            = '0;
    chain_reaches_tail = '0;
    chain_one_line     = '1;
    on_some_chain      = '0;
    for (int head = 0; head < NumPids; head++) begin
      if (!cam[head]) continue;
      if (!at_walked[head]) current = PidIndexBits'(head);
      else if (walk_merge) current = PidIndexBits'(pid_index(walk_pid, NumPids));
      else current = PidIndexBits'(pid_index(walk_last, NumPids));
      on_some_chain[current] = 1'b1;
      if (entry_line[current] != entry_line[head]) chain_one_line[head] = 1'b0;
      for (int step = 1; step < NumPids; step++) begin
        if (current == PidIndexBits'(pid_index(tail_pid[head], NumPids)) || !follow[current]) break;
        current = PidIndexBits'(pid_index(next_pid[current], NumPids));
        on_some_chain[current] = 1'b1;
        if (entry_line[current] != entry_line[head]) chain_one_line[head] = 1'b0;
      end
      chain_reaches_tail[head] = current == PidIndexBits'(pid_index(tail_pid[head], NumPids));
    end
  end

  always_comb begin
    logic [PidIndexBits-1:0] current;
    current           = PidIndexBits'(pid_index(kept_first, NumPids));
    on_kept           = '0;
    kept_reaches_tail = 1'b1;
    kept_one_line     = 1'b1;
    if (kept_valid) begin
      on_kept[current] = 1'b1;
      for (int step = 1; step < NumPids; step++) begin
        if (current == PidIndexBits'(pid_index(kept_tail, NumPids)) || !follow[current]) break;
        current = PidIndexBits'(pid_index(next_pid[current], NumPids));
        on_kept[current] = 1'b1;
      end
      kept_reaches_tail = current == PidIndexBits'(pid_index(kept_tail, NumPids));
      for (int pid = 0; pid < NumPids; pid++) begin
        if (on_kept[pid] && entry_line[pid] != entry_line[pid_index(walk_head, NumPids)])
          kept_one_line = 1'b0;
      end
    end
  end

  // Followed links into each entry, and cycles of pending links
  logic [NumPids-1:0] linked_into;
  logic [NumPids-1:0] linked_twice;
  logic [NumPids-1:0] pending_into;
  logic [NumPids-1:0] pending_twice;
  logic [NumPids-1:0] on_cycle;

  always_comb begin
    logic [PidIndexBits-1:0] target;
    logic [PidIndexBits-1:0] current;
    target        = '0;
    current       = '0;
    linked_into   = '0;
    linked_twice  = '0;
    pending_into  = '0;
    pending_twice = '0;
    on_cycle      = '0;
    for (int pid = 0; pid < NumPids; pid++) begin
      target = PidIndexBits'(pid_index(next_pid[pid], NumPids));
      if (follow[pid]) begin
        if (linked_into[target]) linked_twice[target] = 1'b1;
        linked_into[target] = 1'b1;
      end
      if (apply_pend[pid] && has_next[pid]) begin
        if (pending_into[target]) pending_twice[target] = 1'b1;
        pending_into[target] = 1'b1;
      end
    end
    for (int pid = 0; pid < NumPids; pid++) begin
      current = PidIndexBits'(pid);
      for (int step = 0; step < NumPids; step++) begin
        if (!(apply_pend[current] && has_next[current])) break;
        current = PidIndexBits'(pid_index(next_pid[current], NumPids));
        if (current == PidIndexBits'(pid)) begin
          on_cycle[pid] = 1'b1;
          break;
        end
      end
    end
  end

  // Two open heads on one line, and a head on the command's line
  logic [NumPids-1:0] head_shares_line;
  logic               cmd_line_open;

  always_comb begin
    cmd_line_open = 1'b0;
    for (int pid = 0; pid < NumPids; pid++) begin
      if (cam[pid] && entry_line[pid] == cmd_line_i) cmd_line_open = 1'b1;
    end
  end

  always_comb begin
    head_shares_line = '0;
    for (int first = 0; first < NumPids; first++) begin
      if (!cam[first]) continue;
      for (int second = first + 1; second < NumPids; second++) begin
        if (cam[second] && entry_line[first] == entry_line[second]) head_shares_line[first] = 1'b1;
      end
    end
  end

  // Indices named by the registers under check
  logic [             9:0][    PidWidth-1:0] register_pids;
  logic                                      registers_in_range;
  logic [PidIndexBits-1:0]                   walk_index;
  logic [PidIndexBits-1:0]                   head_index;
  logic [PidIndexBits-1:0]                   last_index;
  logic [PidIndexBits-1:0]                   lock_index;
  logic [PidIndexBits-1:0]                   late_index;
  logic [PidIndexBits-1:0]                   kept_tail_index;
  logic [PidIndexBits-1:0]                   fetch_index;
  logic [PidIndexBits-1:0]                   applied_index;
  logic [PidIndexBits-1:0]                   spill_read_index;
  logic [PidIndexBits-1:0]                   spill_done_index;
  logic [PidIndexBits-1:0]                   unlock_index;
  logic [PidIndexBits-1:0]                   hide_index;
  logic [     NumPids-1:0][PidIndexBits-1:0] next_index;
  logic [     NumPids-1:0][PidIndexBits-1:0] tail_index;
  logic [     NumPids-1:0]                   next_in_range;
  logic [     NumPids-1:0]                   tail_in_range;

  assign register_pids = {
    walk_pid,
    walk_head,
    walk_last,
    squash_pid,
    u_fill.fetch_pid_q,
    u_wait.wake_pid_q,
    lock_pid,
    late_pid,
    kept_first,
    kept_tail
  };

  always_comb begin
    registers_in_range = 1'b1;
    for (int position = 0; position < 10; position++) begin
      if (!pid_in_range(register_pids[position], NumPids)) registers_in_range = 1'b0;
    end
  end

  assign walk_index = PidIndexBits'(pid_index(walk_pid, NumPids));
  assign head_index = PidIndexBits'(pid_index(walk_head, NumPids));
  assign last_index = PidIndexBits'(pid_index(walk_last, NumPids));
  assign lock_index = PidIndexBits'(pid_index(lock_pid, NumPids));
  assign late_index = PidIndexBits'(pid_index(late_pid, NumPids));
  assign kept_tail_index = PidIndexBits'(pid_index(kept_tail, NumPids));
  assign fetch_index = PidIndexBits'(pid_index(u_fill.fetch_pid_q, NumPids));
  assign applied_index = PidIndexBits'(pid_index(applied_pid, NumPids));
  assign spill_read_index = PidIndexBits'(pid_index(spill_rd_pid_i, NumPids));
  assign spill_done_index = PidIndexBits'(pid_index(spill_done_pid_i, NumPids));
  assign unlock_index = PidIndexBits'(pid_index(unlock_rel_pid_i, NumPids));
  assign hide_index = PidIndexBits'(pid_index(hide_pid_i, NumPids));

  always_comb begin
    for (int pid = 0; pid < NumPids; pid++) begin
      next_index[pid]    = PidIndexBits'(pid_index(next_pid[pid], NumPids));
      tail_index[pid]    = PidIndexBits'(pid_index(tail_pid[pid], NumPids));
      next_in_range[pid] = pid_in_range(next_pid[pid], NumPids);
      tail_in_range[pid] = pid_in_range(tail_pid[pid], NumPids);
    end
  end

  // Release engine registers
  a_registers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) registers_in_range);
  a_squash_during_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) squash_valid |-> walk_on);
  a_walk_merge_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_merge |-> busy[walk_index] && apply_pend[walk_index] && !cam[walk_index]);
  a_walk_hold_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_hold |-> busy[last_index]
      && (!apply_pend[last_index] || (kept_valid && last_index == kept_tail_index))
      && (!cam[last_index] || last_index == head_index));

  // Lock walk: the taken lock, its held answer and the kept entries
  a_lock_walk_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      owner_valid == lock_pend && (!owner_valid || walk_on) && (!kept_valid || owner_valid));
  a_lock_answer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_pend |-> busy[lock_index] && !apply_pend[lock_index] && rsp_pend[lock_index]
      && (!cam[lock_index] || lock_index == head_index));
  a_late_answer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      late_valid |-> !owner_valid && busy[late_index] && !apply_pend[late_index]
      && rsp_pend[late_index] && !cam[late_index]);
  a_kept_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kept_valid |-> kept_reaches_tail && kept_one_line && (on_kept & ~(busy & apply_pend & ~cam)) == '0
      && !(walk_merge && on_kept[walk_index]));
  a_kept_tail_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kept_valid && has_next[kept_tail_index] |-> (walk_merge && next_index[kept_tail_index]
      == walk_index) || (walk_hold && last_index == kept_tail_index));

  if (!CFG.lock_en) begin : g_no_lock_walk
    a_no_lock_walk :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_fill.stage_valid_q == '0 && !owner_valid && !kept_valid && !late_valid
        && lock_chain == '0 && locked_q == '0);
  end

  // Ready queue, unlock stage, fetch issue and wake offer
  a_ready_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_ranged && ready_distinct && 32'(u_fill.u_ready_queue.count_q) <= NumPids
      && u_fill.u_ready_queue.write_ptr_q
      == PidIndexBits'(u_fill.u_ready_queue.read_ptr_q + u_fill.u_ready_queue.count_q));

  // Pool as the table sees it
  a_pid_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (model_free_q & model_returned_q) == '0 && (model_free_q & busy) == '0
      && (model_returned_q & busy) == '0 && (model_free_q | model_returned_q | busy) == '1);
  a_head_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cam & ~u_table.close_clear & free_mask_o) == '0 && (cam & ~busy) == '0);

  // What the formal harness assumes of S3, the host, the router and the unlock
  a_new_pid_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_new_entry |-> model_free_q[cmd_index]);
  a_spill_read_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spill_rd_take |-> spilled_q[spill_read_index]);
  a_spill_done_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spill_done_i |-> drained_q[spill_done_index]);
  a_unlock_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unlock_rel_valid_i |-> pid_in_range(
      unlock_rel_pid_i, NumPids
  ) && locked_q[unlock_index]);
  // A hidden head still holds the line, so no new head opens beside it
  a_new_head_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_new_head |-> !cmd_line_open);
  a_hide_visible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hide_valid_i |-> cam[hide_index] && !hidden[hide_index]
      && !(cmd_valid_i && cmd_i != CMD_MISS));
  // A chain behind a lock may be hidden once its unlock has left S3, since
  // its way is then fill-pending like a fetch's, and the unlock at S4 names
  // its PID without a lookup. Hidden earlier, the unlock would miss it in
  // the CAM and never release it.
  a_hide_pending_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hide_valid_i |-> !parked[hide_index]
      && (!locked_q[hide_index] || (unlock_rel_valid_i && unlock_index == hide_index)));
  // Only the bind's miss names a line other than the one S3 looks up
  a_cmd_on_lookup_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_i != CMD_MISS |-> cmd_line_i == lookup_line_i);

  for (genvar pid = 0; pid < NumPids; pid++) begin : g_chain_proofs
    // Entry flags and head states
    a_flags_in_use :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cam[pid] || apply_pend[pid] || rsp_pend[pid] |-> busy[pid]);
    a_owed_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q[pid] == apply_pend[pid]);
    a_head_one_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cam[pid] |-> $onehot(
        {parked[pid], u_fill.fetch_pend_q[pid], u_fill.fetched_q[pid], locked_q[pid], at_stage[pid],
        in_ready[pid], at_squash[pid], at_first[pid], at_walked[pid]}
    ) && apply_pend[pid] == !at_walked[pid] && tail_in_range[pid] &&
        (!(locked_q[pid] || at_stage[pid]) || lock_chain[pid]));
    a_merge_no_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !cam[pid] |-> {parked[pid], u_fill.fetch_pend_q[pid], u_fill.fetched_q[pid], locked_q[pid],
        at_stage[pid], in_ready[pid], at_squash[pid], at_first[pid], at_walked[pid],
        u_wait.wake_flight_q[pid]} == '0);
    a_beats_after_ar :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_fill.beat_q[pid] != '0 |-> u_fill.fetched_q[pid] && !(u_fill.fetch_valid_q && fetch_index == PidIndexBits'(pid)));
    a_response_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        apply_pend[pid] |-> rsp_pend[pid] == (entry_ctl[pid].op != OP_PREFETCH));
    a_spill_waits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(spilled_q[pid] && drained_q[pid])
        && (!(spilled_q[pid] || drained_q[pid])
            || (busy[pid] && rsp_pend[pid] && !apply_pend[pid] && !held_answer[pid]))
        && (!(rsp_pend[pid] && !apply_pend[pid]) || spilled_q[pid] || drained_q[pid]
            || held_answer[pid]));

    // Links and chains
    a_follow_open_merge :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        follow[pid] |-> next_in_range[pid] && busy[next_index[pid]]
        && apply_pend[next_index[pid]] && !cam[next_index[pid]]
        && (!(walk_merge && next_index[pid] == walk_index)
            || (kept_valid && kept_tail_index == PidIndexBits'(pid)))
        && !(kept_valid && next_index[pid] == PidIndexBits'(pid_index(
        kept_first, NumPids
    ))));
    a_one_follow_in :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !linked_twice[pid]);
    a_one_pending_in :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !pending_twice[pid]);
    a_no_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !on_cycle[pid]);
    a_tail_open :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cam[pid] |-> busy[tail_index[pid]] && !has_next[tail_index[pid]]);
    a_chain_to_tail :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cam[pid] |-> chain_reaches_tail[pid] && chain_one_line[pid]);
    a_merge_on_chain :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        busy[pid] && apply_pend[pid] && !cam[pid] |-> on_some_chain[pid] || on_kept[pid]);
    a_line_one_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !head_shares_line[pid]);

    // Release of owed entries
    a_owed_in_table :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owed_q[pid] |-> busy[pid] && apply_pend[pid]);
    a_owed_merge_linked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owed_q[pid] && !cam[pid] |-> linked_into[pid]
        || (walk_merge && walk_index == PidIndexBits'(pid))
        || (kept_valid && PidIndexBits'(pid_index(
        kept_first, NumPids
    )) == PidIndexBits'(pid)));
    a_owed_head_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owed_q[pid] && cam[pid] |-> parked[pid] || u_fill.fetch_pend_q[pid] || u_fill.fetched_q[pid]
        || locked_q[pid] || at_stage[pid] || in_ready[pid] || at_squash[pid] || at_first[pid]);
  end

  // Payload reads the release engine takes
  a_payload_read_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      payload_rd_valid |-> 32'(payload_rd_pid) < NumPids);

  // Payload writes: every new write entry is written, and any other write
  // lands on a PID that is free or is being taken by this command
  a_payload_write_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_new_entry && is_write(cmd_ctl_i.op) |-> pay_wr_valid_i && pay_wr_pid_i == cmd_pid_i);
  a_payload_write_spare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pay_wr_valid_i |-> 32'(pay_wr_pid_i) < NumPids
      && (!busy[pay_wr_index] || (cmd_new_entry && cmd_index == pay_wr_index)));

  // Fill tracking and unlocks against the table
  a_beat_on_fetched_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rbeat_valid_i |-> cam[beat_index] && u_fill.fetched_q[beat_index] && !u_fill.fetch_pend_q[beat_index]);
  a_spill_pid_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spill_wr_valid || spill_rd_take |-> 32'(spill_wr_valid ? spill_wr_pid : spill_rd_pid_i) < NumPids);
  a_unlock_rel_lock_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unlock_rel_valid_i |-> cam[unlock_index] && lock_chain[unlock_index] && !parked[unlock_index]
      && !u_fill.fetch_pend_q[unlock_index] && !u_fill.fetched_q[unlock_index]);
  a_release_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) applied_valid |-> owed_q[applied_index]);
`endif

endmodule
