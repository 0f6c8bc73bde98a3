// Layout top of the QPC engine's tag pipeline with its arrays, replacement and scrubber
module sb_pnr_qpc_tag
  import sb_pkg::*;
#(
    localparam cfg_t        CFG          = CfgQpc,
    localparam int unsigned Ways         = CFG.ways,
    localparam int unsigned WayBits      = $clog2(CFG.ways),
    localparam int unsigned SetBits      = $clog2(CFG.sets),
    localparam int unsigned LineBits     = CFG.line_bytes * 8,
    localparam int unsigned LineBytes    = CFG.line_bytes,
    localparam int unsigned LineIdxBits  = line_index_bits(CFG),
    localparam int unsigned TagBits      = LineIdxBits - SetBits,
    localparam int unsigned SlotBits     = (CFG.wb_slots > 1) ? $clog2(CFG.wb_slots) : 1,
    localparam int unsigned FlightStages = 5,
    localparam int unsigned Granules     = LineBits / 64,
    localparam int unsigned Checks       = sb_secded_pkg::line_check_bits(LineBits),
    localparam int unsigned DwqCountBits = $clog2(CFG.dwq_depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // S1 registers, in the front end
    input logic                 s1_valid_i,
    input ctl_t                 s1_ctl_i,
    input logic [ LineBits-1:0] s1_data_i,
    input logic [LineBytes-1:0] s1_mask_i,

    // Way masks
    input logic [NumFunctions-1:0][Ways-1:0] way_mask_i,

    // Data write queue
    output logic                                     dwq_push_valid_o,
    output logic [     SetBits-1:0]                  dwq_push_set_o,
    output logic [     WayBits-1:0]                  dwq_push_way_o,
    output logic [ LineIdxBits-1:0]                  dwq_push_line_o,
    output logic [    LineBits-1:0]                  dwq_push_data_o,
    output logic                                     dwq_inst_valid_o,
    output logic [     SetBits-1:0]                  dwq_inst_set_o,
    output logic [     WayBits-1:0]                  dwq_inst_way_o,
    output logic [ LineIdxBits-1:0]                  dwq_inst_line_o,
    output logic [    LineBits-1:0]                  dwq_inst_data_o,
    output logic                                     dwq_probe_valid_o,
    output logic [     SetBits-1:0]                  dwq_probe_set_o,
    input  logic [        Ways-1:0]                  dwq_probe_hit_i,
    output logic [        Ways-1:0]                  dwq_probe_hold_o,
    output logic                                     dwq_readback_valid_o,
    output logic [     SetBits-1:0]                  dwq_readback_set_o,
    output logic [     WayBits-1:0]                  dwq_readback_way_o,
    input  logic                                     dwq_readback_hit_i,
    output logic                                     dwq_evict_valid_o,
    output logic [     SetBits-1:0]                  dwq_evict_set_o,
    output logic [     WayBits-1:0]                  dwq_evict_way_o,
    output logic [     SetBits-1:0]                  dwq_fwd_set_o,
    output logic [     WayBits-1:0]                  dwq_fwd_way_o,
    input  logic                                     dwq_fwd_hit_i,
    input  logic [    LineBits-1:0]                  dwq_fwd_data_i,
    output logic [        Ways-1:0]                  bank_rd_o,
    output logic [FlightStages-1:0]                  dwq_flight_valid_o,
    output logic [FlightStages-1:0][LineIdxBits-1:0] dwq_flight_line_o,
    input  logic                                     dwq_inst_room_i,
    input  logic [DwqCountBits-1:0]                  dwq_count_i,

    // Bank writes drained from the write queue, named a cycle ahead
    input logic [Ways-1:0]               dwq_drain_next_i,
    input logic [Ways-1:0][ SetBits-1:0] dwq_drain_next_set_i,
    input logic [Ways-1:0][LineBits-1:0] data_wr_line_i,
    input logic [Ways-1:0][  Checks-1:0] data_wr_check_i,

    // Line at S3
    output logic [   LineIdxBits-1:0] s3_line_o,
    output logic [RequesterWidth-1:0] s3_requester_o,

    // Outstanding manager
    input  logic                        mshr_hit_i,
    input  logic      [   PidWidth-1:0] mshr_pid_i,
    input  logic                        mshr_parked_i,
    input  logic                        mshr_lost_i,
    output logic                        cmd_valid_o,
    output mshr_cmd_e                   cmd_o,
    output logic      [   PidWidth-1:0] cmd_pid_o,
    output logic      [   PidWidth-1:0] cmd_head_o,
    output logic      [LineIdxBits-1:0] cmd_line_o,
    output logic      [    WayBits-1:0] cmd_way_o,
    output ctl_t                        cmd_ctl_o,
    output logic                        cmd_wb_wait_o,
    output logic      [   SlotBits-1:0] cmd_wb_slot_o,
    output logic                        cmd_keep_wake_o,
    output logic                        cmd_keep_hold_o,
    output logic      [       Ways-1:0] cmd_wait_ways_o,
    output logic      [   LineBits-1:0] cmd_data_o,
    output logic      [  LineBytes-1:0] cmd_mask_o,

    // Install
    input  logic                   inst_valid_i,
    output logic                   inst_ready_o,
    input  logic [LineIdxBits-1:0] inst_line_i,
    input  logic [    WayBits-1:0] inst_way_i,
    input  logic                   inst_dirty_i,
    input  logic                   inst_fail_i,
    input  logic                   inst_lock_i,
    input  logic                   inst_hidden_i,
    input  logic                   inst_hold_i,
    input  logic [   LineBits-1:0] inst_data_i,

    // Hold of a woken miss
    output logic                   hold_query_valid_o,
    output logic [   PidWidth-1:0] hold_query_pid_o,
    input  logic                   hold_s3_valid_i,
    input  logic [    WayBits-1:0] hold_s3_way_i,

    // Lock records
    input  logic                                       lock_record_i,
    input  logic                                       lock_line_record_i,
    input  logic                                       lock_owner_i,
    input  logic                                       lock_own_wait_i,
    output logic                                       lock_pend_o,
    output logic                                       lock_take_o,
    output logic [       WayBits-1:0]                  lock_take_way_o,
    output logic                                       lock_clear_o,
    input  logic                                       lock_line_held_i,
    output logic                                       lock_force_clear_o,
    output logic [    NumClients-1:0]                  lock_young_o,
    output logic                                       lock_drop_o,
    output logic                                       lock_drop_keep_o,
    output logic [RequesterWidth-1:0]                  lock_drop_requester_o,
    input  logic [    NumClients-1:0]                  lock_held_i,
    input  logic [    NumClients-1:0][LineIdxBits-1:0] lock_lines_i,
    input  logic [    NumClients-1:0][    WayBits-1:0] lock_ways_i,

    // Write-unlock release
    output logic                unlock_rel_valid_o,
    output logic [PidWidth-1:0] unlock_rel_pid_o,
    output logic [LineBits-1:0] unlock_rel_line_o,
    output logic                unlock_poison_o,
    output logic                unlock_wake_valid_o,

    // Retry queue
    input  logic                 retry_hit_i,
    input  logic                 claim_block_i,
    output logic                 retry_stage_valid_o,
    output logic                 retry_push_valid_o,
    output logic                 retry_push_claim_o,
    output logic                 retry_push_own_o,
    output logic [  WayBits-1:0] retry_push_way_o,
    output ctl_t                 retry_push_ctl_o,
    output logic                 retry_resolve_valid_o,
    output logic                 retry_resolve_keep_o,
    output logic                 retry_resolve_wb_o,
    output logic [ LineBits-1:0] retry_s5_data_o,
    output logic [LineBytes-1:0] retry_s5_mask_o,
    output logic                 retry_late_stage_o,
    output logic                 retry_late_valid_o,
    output logic                 retry_late_own_o,
    output ctl_t                 retry_late_ctl_o,
    output logic                 retry_flight_leave_o,
    // A poisoned slot freed or a poisoned way dropped at S3, and the replay
    // in flight waited through that poison
    output logic                 retry_lost_valid_o,
    output logic [LineIdxBits-1:0] retry_lost_line_o,
    input  logic                 retry_replay_lost_i,

    // PID pool
    output logic                pid_alloc_o,
    input  logic [PidWidth-1:0] pid_i,
    input  logic                pid_avail_i,
    input  logic                pid_above_reserve_i,

    // Write-back buffer
    output logic                   wb_alloc_valid_o,
    output logic [LineIdxBits-1:0] wb_alloc_line_o,
    input  logic                   wb_free_i,
    output logic                   wb_vdata_valid_o,
    output logic [   LineBits-1:0] wb_vdata_o,
    output logic                   wb_vdata_poison_o,
    input  logic                   wb_fresh_i,
    input  logic                   wb_hit_i,
    input  logic [   SlotBits-1:0] wb_slot_i,
    input  logic                   wb_poisoned_i,
    input  logic                   wb_poison_due_i,
    input  logic                   wb_maint_i,
    output logic                   wb_rd_valid_o,
    output logic [   SlotBits-1:0] wb_rd_slot_o,
    input  logic [   LineBits-1:0] wb_rd_data_i,

    // Response register and credit return
    output logic                         s5_valid_o,
    output ctl_t                         s5_ctl_o,
    output status_e                      s5_status_o,
    output logic    [      LineBits-1:0] s5_line_o,
    output logic                         credit_ret_valid_o,
    output logic    [RequesterWidth-1:0] credit_ret_requester_o,
    output logic                         credit_hold_valid_o,
    output logic                         credit_late_hold_o,
    output logic    [RequesterWidth-1:0] credit_late_requester_o,

    // Maintenance
    output logic                   s5_again_o,
    output logic                   wb_alloc_maint_o,
    output logic                   wb_alloc_keep_o,
    output logic [    WayBits-1:0] wb_alloc_way_o,
    output logic                   wb_release_valid_o,
    output logic [   SlotBits-1:0] wb_release_slot_o,
    input  logic                   mark_b_valid_i,
    input  logic [LineIdxBits-1:0] mark_b_line_i,
    input  logic [    WayBits-1:0] mark_b_way_i,
    input  logic                   mark_b_err_i,
    input  logic                   hidden_hit_i,
    output logic                   hide_valid_o,
    // Every write-back slot is poisoned, and a maintenance line that needed
    // one failed at S3
    input  logic                   wb_stuck_i,
    output logic                   maint_fail_o,

    // Scrub slot
    input  logic [            15:0] scrub_interval_i,
    input  logic                    scrub_slot_block_i,
    output logic                    scrub_slot_req_o,
    input  logic                    scrub_idle_i,
    input  logic                    scrub_take_block_i,
    output logic                    scrub_tag_err_valid_o,
    output logic                    scrub_tag_err_double_o,
    output logic [     SetBits-1:0] scrub_tag_err_set_o,
    output logic                    scrub_data_err_valid_o,
    output logic                    scrub_data_err_double_o,
    output logic [ LineIdxBits-1:0] scrub_data_err_line_o,
    output logic [CountIncBits-1:0] scrub_corrected_o,
    output logic [CountIncBits-1:0] scrub_uncorrected_o,

    // Error and counter events
    output logic                   ecc_tag_valid_o,
    output logic [       Ways-1:0] ecc_tag_single_o,
    output logic [       Ways-1:0] ecc_tag_double_o,
    output logic [    SetBits-1:0] ecc_tag_set_o,
    output logic                   ecc_data_valid_o,
    output logic [   Granules-1:0] ecc_data_single_o,
    output logic [   Granules-1:0] ecc_data_double_o,
    output logic [LineIdxBits-1:0] ecc_data_line_o,
    output logic                   count_hit_o,
    output logic                   count_miss_o,
    output logic                   count_merge_o,
    output logic                   count_eviction_o,
    output logic                   count_drop_o,
    output logic                   func_hit_valid_o,
    output logic [  FuncWidth-1:0] func_hit_func_o
);

  // Tag and data arrays
  logic                                         tag_rd_en;
  logic        [     SetBits-1:0]               tag_rd_set;
  logic        [        Ways-1:0][ TagBits-1:0] tag_rd_word;
  logic        [        Ways-1:0]               tag_rd_single;
  logic        [        Ways-1:0]               tag_rd_double;
  logic                                         tag_wr_en;
  logic        [     SetBits-1:0]               tag_wr_set;
  logic        [        Ways-1:0][ TagBits-1:0] tag_wr_word;
  logic        [        Ways-1:0]               tag_wr_take;
  logic        [     TagBits-1:0]               tag_wr_tag;
  logic        [     SetBits-1:0]               bank_rd_set;
  logic        [     SetBits-1:0]               data_rd_set;
  logic        [     WayBits-1:0]               data_rd_way;
  logic        [    LineBits-1:0]               data_rd_line;
  logic        [    Granules-1:0]               data_rd_single;
  logic        [    Granules-1:0]               data_rd_double;

  // Replacement
  logic        [     SetBits-1:0]               repl_set;
  logic        [        Ways-1:0]               repl_invalid;
  logic        [        Ways-1:0]               repl_evictable;
  logic        [        Ways-1:0]               repl_mask;
  logic        [        Ways-1:0]               repl_held;
  logic                                         repl_victim_valid;
  logic        [     WayBits-1:0]               repl_victim_way;
  logic                                         repl_fallback_valid;
  logic        [     WayBits-1:0]               repl_fallback_way;
  logic                                         repl_touch_valid;
  logic        [     SetBits-1:0]               repl_touch_set;
  logic        [     WayBits-1:0]               repl_touch_way;

  // Scrub slot
  logic                                         scrub_s1;
  logic                                         scrub_s2;
  logic                                         scrub_s3;
  logic                                         scrub_s5;
  logic        [     SetBits-1:0]               scrub_set;
  logic        [     WayBits-1:0]               scrub_way;
  line_state_e [        Ways-1:0]               scrub_state;
  logic                                         scrub_tag_fwd;
  logic                                         scrub_pipe_busy;
  logic                                         scrub_queued;
  logic                                         scrub_tag_wr;
  logic        [        Ways-1:0]               scrub_tag_drop;
  logic        [        Ways-1:0]               scrub_tag_double;
  logic        [        Ways-1:0][ TagBits-1:0] scrub_tag_word;
  logic        [        Ways-1:0]               scrub_double;
  logic                                         scrub_push_valid;
  logic        [     WayBits-1:0]               scrub_push_way;
  logic        [ LineIdxBits-1:0]               scrub_push_line;
  logic        [    LineBits-1:0]               scrub_push_data;

  sb_tag_pipe #(
      .CFG(CFG)
  ) u_tag_pipe (
      .tag_rd_en_o        (tag_rd_en),
      .tag_rd_set_o       (tag_rd_set),
      .tag_rd_word_i      (tag_rd_word),
      .tag_wr_en_o        (tag_wr_en),
      .tag_wr_set_o       (tag_wr_set),
      .tag_wr_word_o      (tag_wr_word),
      .tag_wr_take_o      (tag_wr_take),
      .tag_wr_tag_o       (tag_wr_tag),
      .bank_rd_set_o      (bank_rd_set),
      .data_rd_set_o      (data_rd_set),
      .data_rd_way_o      (data_rd_way),
      .data_rd_line_i     (data_rd_line),
      .repl_set_o         (repl_set),
      .repl_invalid_o     (repl_invalid),
      .repl_evictable_o   (repl_evictable),
      .repl_mask_o        (repl_mask),
      .repl_held_o        (repl_held),
      .repl_victim_valid_i(repl_victim_valid),
      .repl_victim_way_i  (repl_victim_way),
      .repl_fallback_valid_i(repl_fallback_valid),
      .repl_fallback_way_i(repl_fallback_way),
      .repl_touch_valid_o (repl_touch_valid),
      .repl_touch_set_o   (repl_touch_set),
      .repl_touch_way_o   (repl_touch_way),
      .tag_rd_single_i    (tag_rd_single),
      .tag_rd_double_i    (tag_rd_double),
      .data_rd_single_i   (data_rd_single),
      .data_rd_double_i   (data_rd_double),
      .scrub_s2_i         (scrub_s2),
      .scrub_s3_i         (scrub_s3),
      .scrub_s5_i         (scrub_s5),
      .scrub_set_i        (scrub_set),
      .scrub_way_i        (scrub_way),
      .scrub_state_o      (scrub_state),
      .scrub_tag_fwd_o    (scrub_tag_fwd),
      .scrub_dwq_busy_o   (scrub_pipe_busy),
      .scrub_queued_o     (scrub_queued),
      .scrub_tag_wr_i     (scrub_tag_wr),
      .scrub_tag_drop_i   (scrub_tag_drop),
      .scrub_tag_double_i (scrub_tag_double),
      .scrub_tag_word_i   (scrub_tag_word),
      .scrub_double_i     (scrub_double),
      .scrub_push_valid_i (scrub_push_valid),
      .scrub_push_way_i   (scrub_push_way),
      .scrub_push_line_i  (scrub_push_line),
      .scrub_push_data_i  (scrub_push_data),
      .*
  );

  sb_replace #(
      .CFG(CFG)
  ) u_replace (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .query_set_i     (repl_set),
      .invalid_i       (repl_invalid),
      .evictable_i     (repl_evictable),
      .mask_i          (repl_mask),
      .held_i          (repl_held),
      .victim_valid_o  (repl_victim_valid),
      .victim_way_o    (repl_victim_way),
      .fallback_valid_o(repl_fallback_valid),
      .fallback_way_o  (repl_fallback_way),
      .touch_valid_i   (repl_touch_valid),
      .touch_set_i     (repl_touch_set),
      .touch_way_i     (repl_touch_way)
  );

  // The scrub slot reads the tag RAM at S1 in a cycle that has no grant
  sb_array #(
      .CFG(CFG)
  ) u_array (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tag_rd_en_i     (tag_rd_en || scrub_s1),
      .tag_rd_set_i    (scrub_s1 ? scrub_set : tag_rd_set),
      .tag_rd_word_o   (tag_rd_word),
      .tag_rd_single_o (tag_rd_single),
      .tag_rd_double_o (tag_rd_double),
      .tag_wr_en_i     (tag_wr_en),
      .tag_wr_set_i    (tag_wr_set),
      .tag_wr_word_i   (tag_wr_word),
      .tag_wr_take_i   (tag_wr_take),
      .tag_wr_tag_i    (tag_wr_tag),
      .data_rd_set_i   (data_rd_set),
      .data_rd_way_i   (data_rd_way),
      .data_rd_line_o  (data_rd_line),
      .data_rd_single_o(data_rd_single),
      .data_rd_double_o(data_rd_double),
      .bank_rd_i       (bank_rd_o),
      .bank_rd_set_i   (bank_rd_set),
      .bank_wr_i       (dwq_drain_next_i),
      .bank_wr_set_i   (dwq_drain_next_set_i),
      .data_wr_line_i  (data_wr_line_i),
      .data_wr_check_i (data_wr_check_i)
  );

  sb_scrubber #(
      .CFG(CFG)
  ) u_scrubber (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .interval_i       (scrub_interval_i),
      .slot_block_i     (scrub_slot_block_i),
      .slot_req_o       (scrub_slot_req_o),
      .idle_i           (scrub_idle_i),
      .take_block_i     (scrub_take_block_i),
      .s1_o             (scrub_s1),
      .s2_o             (scrub_s2),
      .s3_o             (scrub_s3),
      .s5_o             (scrub_s5),
      .set_o            (scrub_set),
      .way_o            (scrub_way),
      .tag_word_i       (tag_rd_word),
      .tag_single_i     (tag_rd_single),
      .tag_double_i     (tag_rd_double),
      .state_i          (scrub_state),
      .tag_fwd_i        (scrub_tag_fwd),
      .dwq_busy_i       (scrub_pipe_busy || dwq_count_i != '0),
      .queued_i         (scrub_queued),
      .tag_wr_o         (scrub_tag_wr),
      .tag_drop_o       (scrub_tag_drop),
      .tag_double_o     (scrub_tag_double),
      .tag_word_o       (scrub_tag_word),
      .line_i           (data_rd_line),
      .single_i         (data_rd_single),
      .double_i         (data_rd_double),
      .double_o         (scrub_double),
      .push_valid_o     (scrub_push_valid),
      .push_way_o       (scrub_push_way),
      .push_line_o      (scrub_push_line),
      .push_data_o      (scrub_push_data),
      .tag_err_valid_o  (scrub_tag_err_valid_o),
      .tag_err_double_o (scrub_tag_err_double_o),
      .tag_err_set_o    (scrub_tag_err_set_o),
      .data_err_valid_o (scrub_data_err_valid_o),
      .data_err_double_o(scrub_data_err_double_o),
      .data_err_line_o  (scrub_data_err_line_o),
      .corrected_o      (scrub_corrected_o),
      .uncorrected_o    (scrub_uncorrected_o)
  );

endmodule
