// Generic cache engine, instanced once per context type
//
// The front end grants one request a cycle into the five-stage tag pipeline,
// which answers hits at S5 and hands misses and merges to the outstanding
// manager. Fills come back through the line RAM and the release engine, and
// dirty victims leave through the write-back buffer. Only the adapter
// modules know the entry format, so this module is the same for every cache.
module sb_cache
  import sb_pkg::*;
#(
    parameter  cfg_t        CFG         = CfgQpc,
    parameter  type         req_t       = qpc_req_t,
    parameter  type         rsp_t       = qpc_rsp_t,
    localparam int unsigned OffsetBits  = line_offset_bits(CFG),
    localparam int unsigned LineIdxBits = line_index_bits(CFG)
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Requesters
    input  logic [NumRequesters-1:0] req_valid_i,
    output logic [NumRequesters-1:0] req_ready_o,
    input  req_t [NumRequesters-1:0] req_i,
    output logic [NumRequesters-1:0] rsp_valid_o,
    input  logic [NumRequesters-1:0] rsp_ready_i,
    output rsp_t [NumRequesters-1:0] rsp_o,

    // Unlock lanes
    input  logic [NumClients-1:0] unlock_valid_i,
    output logic [NumClients-1:0] unlock_ready_o,
    input  req_t [NumClients-1:0] unlock_i,

    // Fetch and fill
    output logic                    ar_valid_o,
    input  logic                    ar_ready_i,
    output logic [AxiAddrWidth-1:0] ar_addr_o,
    output logic [    PidWidth-1:0] ar_pid_o,
    input  logic                    r_valid_i,
    input  logic [    PidWidth-1:0] r_pid_i,
    input  logic [AxiDataWidth-1:0] r_data_i,
    input  logic [AxiRespWidth-1:0] r_resp_i,

    // Write-back
    output logic                    aw_valid_o,
    input  logic                    aw_ready_i,
    output logic [AxiAddrWidth-1:0] aw_addr_o,
    output logic [    PidWidth-1:0] aw_slot_o,
    output logic                    w_valid_o,
    input  logic                    w_ready_i,
    output logic [AxiDataWidth-1:0] w_data_o,
    output logic                    w_last_o,
    input  logic                    b_valid_i,
    // Write-back IDs use only the low bits for the slot
    // verilator lint_off UNUSEDSIGNAL
    input  logic [    PidWidth-1:0] b_slot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [AxiRespWidth-1:0] b_resp_i,

    // Settings and error events
    input  logic      [ AxiAddrWidth-1:0]                  table_base_i,
    input  logic      [             31:0]                  table_size_i,
    input  logic      [NumRequesters-1:0][WeightWidth-1:0] weight_i,
    input  logic      [              7:0]                  pid_reserve_i,
    output logic      [NumErrSources-1:0]                  err_valid_o,
    output err_kind_e [NumErrSources-1:0]                  err_kind_o,
    output logic      [NumErrSources-1:0][ IndexWidth-1:0] err_index_o,

    // Maintenance engine: its answers leave at S5 apart from the response
    // router, with the "again" flag, and its write-backs report apart
    output logic                  maint_rsp_valid_o,
    output logic                  maint_rsp_again_o,
    output logic [IndexWidth-1:0] maint_rsp_index_o,
    output logic                  maint_wb_busy_o,
    output logic                  maint_wb_err_o,

    // Scrubber interval and event counter increments
    input  logic [           15:0]                   scrub_interval_i,
    output logic [NumCounters-1:0][CountIncBits-1:0] count_o,

    // Way masks of every function, and the hits counted by function
    input  logic [NumFunctions-1:0][CFG.ways-1:0] way_mask_i,
    output logic                                  func_hit_valid_o,
    output logic [   FuncWidth-1:0]               func_hit_func_o
);

  localparam int unsigned Ways = CFG.ways;
  localparam int unsigned WayBits = $clog2(CFG.ways);
  localparam int unsigned SetBits = $clog2(CFG.sets);
  localparam int unsigned LineBits = CFG.line_bytes * 8;
  localparam int unsigned LineBytes = CFG.line_bytes;
  localparam int unsigned TagBits = LineIdxBits - SetBits;
  localparam int unsigned Slots = CFG.wb_slots;
  localparam int unsigned SlotBits = (CFG.wb_slots > 1) ? $clog2(CFG.wb_slots) : 1;
  localparam int unsigned NumPids = CFG.pids;
  localparam int unsigned FlightStages = 5;
  localparam int unsigned RetryFreeBits = $clog2(CFG.retry_depth + 1);
  localparam int unsigned DwqFreeBits = $clog2(CFG.dwq_depth + 1);
  localparam int unsigned DwqCountBits = $clog2(CFG.dwq_depth + 1);
  localparam int unsigned PidCountBits = $clog2(CFG.pids + 1);
  localparam int unsigned LineChecks = sb_secded_pkg::line_check_bits(LineBits);

  // Lock owner flags for the retry-slot check. An owner's read or write to its
  // locked line never enters the retry queue, so it needs no slot. We do not
  // count on that while an unlock in S1 to S3, older owner requests in the
  // retry queue, or a read-lock at S4 or S5 may still change the lock. Unlocks never
  // enter the retry queue, and an unlock waits while its client has requests
  // there.
  logic [ NumRequesters-1:0]                  lock_owner_req;
  logic                                       force_s1;
  logic [               1:0]                  force_stage_q;
  logic                                       force_flight;
  logic [    NumClients-1:0]                  lock_owner_unlock;
  logic [    NumClients-1:0]                  lock_req_owner;
  logic [    NumClients-1:0][LineIdxBits-1:0] lock_req_line;
  logic [    NumClients-1:0]                  unlock_flight;
  logic [               2:0][ NumClients-1:0] unlock_stage_q;
  logic [               1:0]                  unlock_stage_free;
  logic [    NumClients-1:0]                  own_wait;
  logic [    NumClients-1:0]                  own_hold;
  logic [    NumClients-1:0]                  own_clear;
  logic                                       own_wait_s3;
  logic [    NumClients-1:0]                  lock_young;
  logic                                       lock_drop;
  logic                                       lock_drop_keep;
  logic [RequesterWidth-1:0]                  lock_drop_requester;
  logic                                       lock_close;
  logic                                       lock_fail;
  logic [    NumClients-1:0]                  lock_records;
  logic [    NumClients-1:0]                  lock_held;
  logic [    NumClients-1:0][LineIdxBits-1:0] lock_lines;
  logic [    NumClients-1:0][    WayBits-1:0] lock_ways;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      lock_req_line[c] = req_i[c].index[IndexWidth-1:OffsetBits];
      unlock_flight[c] = unlock_stage_q[0][c] || unlock_stage_q[1][c] || unlock_stage_q[2][c];
    end
    lock_owner_req = '0;
    for (int c = 0; c < NumClients; c++) begin
      lock_owner_req[c] = CFG.lock_en && lock_req_owner[c] && !unlock_flight[c] && !own_wait[c]
          && !force_flight && !lock_young[c]
          && req_i[c].op inside {OP_READ, OP_WRITE};
    end
    // Maintenance requests are answered at S5 and never enter the retry
    // queue, so they need no retry slot. This also keeps an invalidate of a
    // poisoned slot from waiting behind the misses that the slot blocks.
    lock_owner_req[ReqMaint] = 1'b1;
  end

  assign lock_owner_unlock = {NumClients{CFG.lock_en}};

  // A forced unlock in S1 to S3 may release any client's lock
  assign force_flight = force_s1 || (|force_stage_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlock_stage_q <= '0;
    end else begin
      unlock_stage_q[2] <= unlock_stage_q[1];
      unlock_stage_q[1] <= unlock_stage_q[0];
      unlock_stage_q[0] <= unlock_ready_o & unlock_valid_i;
    end
  end

  // Read-lock answers, for the front end's count of unanswered read-locks
  logic                      s5_lock_answer;
  logic [RequesterWidth-1:0] s5_lock_client;
  logic                      rel_lock_answer;
  logic [RequesterWidth-1:0] rel_lock_client;

  // Scrub slot
  logic                      scrub_slot_req;

  // Front end
  logic                      grant_valid;
  logic [RequesterWidth-1:0] grant_requester;
  logic                      grant_replay;
  logic                      s1_valid;
  ctl_t                      s1_ctl;
  logic [      LineBits-1:0] s1_data;
  logic [     LineBytes-1:0] s1_mask;
  logic                      replay_valid;
  logic                      replay_ready;
  ctl_t                      replay_ctl;
  logic [      LineBits-1:0] replay_data;
  logic [     LineBytes-1:0] replay_mask;
  logic                      wake_valid;
  logic                      wake_ready;
  ctl_t                      wake_ctl;
  logic [ NumRequesters-1:0] credit_ok;
  logic [ NumRequesters-1:0] replay_room;
  logic [ NumRequesters-1:0] skip_grant;
  logic [ RetryFreeBits-1:0] retry_free;
  logic [   DwqFreeBits-1:0] dwq_free;
  logic                      dwq_drain;
  logic                      grant_idle;
  logic                      dwq_idle_take;
  logic                      wb_free;

  sb_frontend #(
      .CFG  (CFG),
      .req_t(req_t)
  ) u_frontend (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (req_valid_i),
      .req_ready_o        (req_ready_o),
      .req_i              (req_i),
      .unlock_valid_i     (unlock_valid_i),
      .unlock_ready_o     (unlock_ready_o),
      .unlock_i           (unlock_i),
      .replay_valid_i     (replay_valid),
      .replay_ready_o     (replay_ready),
      .replay_ctl_i       (replay_ctl),
      .replay_data_i      (replay_data),
      .replay_mask_i      (replay_mask),
      .wake_valid_i       (wake_valid),
      .wake_ready_o       (wake_ready),
      .wake_ctl_i         (wake_ctl),
      .weight_i           (weight_i),
      .table_size_i       (table_size_i),
      .credit_ok_i        (credit_ok),
      .replay_room_i      (replay_room),
      .skip_grant_i       (skip_grant),
      .retry_free_i       (retry_free),
      .dwq_free_i         (dwq_free),
      .dwq_drain_i        (dwq_drain || scrub_slot_req),
      .unlock_stage_free_i(unlock_stage_free),
      .unlock_wait_i      (own_wait),
      .lock_owner_req_i   (lock_owner_req),
      .lock_owner_unlock_i(lock_owner_unlock),
      .lock_owner_line_i  (lock_req_owner),
      .s5_lock_answer_i   (s5_lock_answer),
      .s5_lock_client_i   (s5_lock_client),
      .rel_lock_answer_i  (rel_lock_answer),
      .rel_lock_client_i  (rel_lock_client),
      .grant_valid_o      (grant_valid),
      .grant_requester_o  (grant_requester),
      .grant_replay_o     (grant_replay),
      .s1_valid_o         (s1_valid),
      .s1_ctl_o           (s1_ctl),
      .s1_data_o          (s1_data),
      .s1_mask_o          (s1_mask),
      .idle_o             (grant_idle)
  );

  // Forced unlocks in flight, S1 from the front end's registers
  assign force_s1 = CFG.lock_en && s1_valid && s1_ctl.requester == RequesterWidth'(ReqMaint)
      && s1_ctl.op == OP_FORCE_UNLOCK;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_stage_q <= '0;
    end else begin
      force_stage_q <= {force_stage_q[0], force_s1};
    end
  end

  // Tag pipeline
  logic                                            tag_rd_en;
  logic      [       SetBits-1:0]                  tag_rd_set;
  logic      [          Ways-1:0][    TagBits-1:0] tag_rd_word;
  logic                                            tag_wr_en;
  logic      [       SetBits-1:0]                  tag_wr_set;
  logic      [          Ways-1:0][    TagBits-1:0] tag_wr_word;
  logic      [          Ways-1:0]                  bank_rd;
  logic      [       SetBits-1:0]                  bank_rd_set;
  logic      [       SetBits-1:0]                  data_rd_set;
  logic      [       WayBits-1:0]                  data_rd_way;
  logic      [      LineBits-1:0]                  data_rd_line;
  logic                                            dwq_push_valid;
  logic      [       SetBits-1:0]                  dwq_push_set;
  logic      [       WayBits-1:0]                  dwq_push_way;
  logic      [   LineIdxBits-1:0]                  dwq_push_line;
  logic      [      LineBits-1:0]                  dwq_push_data;
  logic                                            dwq_inst_valid;
  logic      [       SetBits-1:0]                  dwq_inst_set;
  logic      [       WayBits-1:0]                  dwq_inst_way;
  logic      [   LineIdxBits-1:0]                  dwq_inst_line;
  logic      [      LineBits-1:0]                  dwq_inst_data;
  logic                                            dwq_probe_valid;
  logic      [       SetBits-1:0]                  dwq_probe_set;
  logic      [          Ways-1:0]                  dwq_probe_hit;
  logic      [          Ways-1:0]                  dwq_probe_hold;
  logic                                            dwq_readback_valid;
  logic      [       SetBits-1:0]                  dwq_readback_set;
  logic      [       WayBits-1:0]                  dwq_readback_way;
  logic                                            dwq_readback_hit;
  logic                                            dwq_evict_valid;
  logic      [       SetBits-1:0]                  dwq_evict_set;
  logic      [       WayBits-1:0]                  dwq_evict_way;
  logic      [       SetBits-1:0]                  dwq_fwd_set;
  logic      [       WayBits-1:0]                  dwq_fwd_way;
  logic                                            dwq_fwd_hit;
  logic      [      LineBits-1:0]                  dwq_fwd_data;
  logic      [  FlightStages-1:0]                  dwq_flight_valid;
  logic      [  FlightStages-1:0][LineIdxBits-1:0] dwq_flight_line;
  logic                                            dwq_room;
  logic                                            dwq_inst_room;
  logic      [  DwqCountBits-1:0]                  dwq_count;
  logic      [          Ways-1:0]                  dwq_drain_next;
  logic      [          Ways-1:0][    SetBits-1:0] dwq_drain_next_set;
  logic      [          Ways-1:0][   LineBits-1:0] dwq_drain_data;
  logic      [          Ways-1:0][ LineChecks-1:0] dwq_drain_check;
  logic      [       SetBits-1:0]                  repl_set;
  logic      [          Ways-1:0]                  repl_invalid;
  logic      [          Ways-1:0]                  repl_evictable;
  logic      [          Ways-1:0]                  repl_mask;
  logic      [          Ways-1:0]                  repl_held;
  logic                                            repl_victim_valid;
  logic      [       WayBits-1:0]                  repl_victim_way;
  logic                                            repl_fallback_valid;
  logic      [       WayBits-1:0]                  repl_fallback_way;
  logic                                            repl_touch_valid;
  logic      [       SetBits-1:0]                  repl_touch_set;
  logic      [       WayBits-1:0]                  repl_touch_way;
  logic      [   LineIdxBits-1:0]                  s3_line;
  logic      [RequesterWidth-1:0]                  s3_requester;
  logic                                            mshr_hit;
  logic      [      PidWidth-1:0]                  mshr_pid;
  logic                                            mshr_parked;
  logic                                            mshr_lost;
  logic                                            s3_cmd_valid;
  mshr_cmd_e                                       s3_cmd;
  logic      [      PidWidth-1:0]                  s3_cmd_pid;
  logic      [      PidWidth-1:0]                  s3_cmd_head;
  logic      [   LineIdxBits-1:0]                  s3_cmd_line;
  logic      [       WayBits-1:0]                  s3_cmd_way;
  ctl_t                                            s3_cmd_ctl;
  logic                                            s3_cmd_wb_wait;
  logic      [      SlotBits-1:0]                  s3_cmd_wb_slot;
  logic                                            s3_cmd_keep_wake;
  logic                                            s3_cmd_keep_hold;
  logic      [          Ways-1:0]                  s3_cmd_wait_ways;
  logic      [      LineBits-1:0]                  s3_cmd_data;
  logic      [     LineBytes-1:0]                  s3_cmd_mask;
  logic                                            s3_pid_alloc;
  logic                                            cmd_valid;
  mshr_cmd_e                                       cmd;
  logic      [      PidWidth-1:0]                  cmd_pid;
  logic      [      PidWidth-1:0]                  cmd_head;
  logic      [   LineIdxBits-1:0]                  cmd_line;
  logic      [       WayBits-1:0]                  cmd_way;
  ctl_t                                            cmd_ctl;
  logic                                            cmd_wb_wait;
  logic      [      SlotBits-1:0]                  cmd_wb_slot;
  logic                                            cmd_keep_wake;
  logic                                            cmd_keep_hold;
  logic      [          Ways-1:0]                  cmd_wait_ways;
  logic      [      LineBits-1:0]                  cmd_data;
  logic      [     LineBytes-1:0]                  cmd_mask;
  logic                                            inst_valid;
  logic                                            inst_ready;
  logic      [   LineIdxBits-1:0]                  inst_line;
  logic      [       WayBits-1:0]                  inst_way;
  logic                                            inst_dirty;
  logic                                            inst_fail;
  logic      [      LineBits-1:0]                  inst_data;
  logic                                            inst_lock;
  logic      [RequesterWidth-1:0]                  inst_owner;
  logic                                            lock_record;
  logic                                            lock_line_record;
  logic                                            retry_push_own;
  logic                                            lock_owner;
  logic                                            lock_pend;
  logic                                            lock_take;
  logic      [       WayBits-1:0]                  lock_take_way;
  logic                                            lock_clear;
  logic                                            lock_line_held;
  logic                                            lock_force_clear;
  logic                                            unlock_rel_valid;
  logic      [      PidWidth-1:0]                  unlock_rel_pid;
  logic      [      LineBits-1:0]                  unlock_rel_line;
  logic                                            unlock_rel_poison;
  logic                                            unlock_wake_valid;
  logic                                            retry_hit;
  logic                                            retry_stage_valid;
  logic                                            retry_push_valid;
  logic                                            retry_push_claim;
  logic      [       WayBits-1:0]                  retry_push_way;
  logic                                            bind_valid;
  logic                                            bind_ready;
  logic                                            bind_take;
  ctl_t                                            bind_ctl;
  logic      [       WayBits-1:0]                  bind_way;
  ctl_t                                            retry_push_ctl;
  logic      [      LineBits-1:0]                  retry_s5_data;
  logic      [     LineBytes-1:0]                  retry_s5_mask;
  logic                                            retry_late_stage;
  logic                                            retry_late_valid;
  logic                                            retry_late_own;
  ctl_t                                            retry_late_ctl;
  logic                                            retry_flight_leave;
  logic                                            retry_replay_lost;
  logic                                            retry_lost_valid;
  logic      [   LineIdxBits-1:0]                  retry_lost_line;
  logic                                            retry_resolve_valid;
  logic                                            retry_resolve_keep;
  logic                                            retry_resolve_wb;
  logic                                            pid_alloc;
  logic      [      PidWidth-1:0]                  pid_next;
  logic                                            pid_avail;
  logic                                            pid_spare;
  logic                                            pid_free;
  logic                                            pid_above_reserve;
  logic                                            bind_refused_q;
  logic                                            claim_block;
  logic      [  PidCountBits-1:0]                  pid_free_count;
  logic      [       NumPids-1:0]                  pid_free_mask;
  logic                                            wb_alloc_valid;
  logic      [   LineIdxBits-1:0]                  wb_alloc_line;
  logic      [      SlotBits-1:0]                  wb_alloc_slot;
  logic                                            wb_vdata_valid;
  logic      [      LineBits-1:0]                  wb_vdata;
  logic                                            wb_vdata_poison;
  logic                                            wb_hit;
  logic      [      SlotBits-1:0]                  wb_slot;
  logic                                            wb_poisoned;
  logic                                            wb_fresh;
  logic                                            wb_poison_due;
  logic                                            wb_rd_valid;
  logic      [      SlotBits-1:0]                  wb_rd_slot;
  logic      [      LineBits-1:0]                  wb_rd_data;
  logic      [         Slots-1:0]                  wb_busy;
  logic      [         Slots-1:0]                  wb_poisoned_slots;
  logic      [         Slots-1:0][LineIdxBits-1:0] wb_lines;
  logic                                            s5_valid;
  logic                                            s5_again;
  logic                                            mshr_hidden;
  logic                                            wb_maint;
  logic                                            hide_valid;
  logic                                            inst_hidden;
  logic                                            inst_hold;
  logic                                            hold_query_valid;
  logic      [      PidWidth-1:0]                  hold_query_pid;
  logic                                            hold_s3_valid;
  logic      [       WayBits-1:0]                  hold_s3_way;
  logic                                            b_error;
  logic                                            wb_alloc_maint;
  logic                                            wb_alloc_keep;
  logic      [       WayBits-1:0]                  wb_alloc_way;
  logic                                            wb_release_valid;
  logic                                            wb_stuck;
  logic                                            wb_maint_err;
  logic                                            maint_fail;
  logic      [      SlotBits-1:0]                  wb_release_slot;
  logic                                            mark_b_valid;
  logic      [   LineIdxBits-1:0]                  mark_b_line;
  logic      [       WayBits-1:0]                  mark_b_way;
  ctl_t                                            s5_ctl;
  status_e                                         s5_status;
  logic      [      LineBits-1:0]                  s5_line;
  logic                                            credit_ret_valid;
  logic      [RequesterWidth-1:0]                  credit_ret_requester;
  logic                                            credit_hold_valid;
  logic                                            credit_late_hold;
  logic      [RequesterWidth-1:0]                  credit_late_requester;

  // ECC flags, scrub slot and events
  logic      [          Ways-1:0]                  tag_wr_take;
  logic      [       TagBits-1:0]                  tag_wr_tag;
  localparam int unsigned Granules = LineBits / 64;

  logic        [        Ways-1:0]              tag_rd_single;
  logic        [        Ways-1:0]              tag_rd_double;
  logic        [    Granules-1:0]              data_rd_single;
  logic        [    Granules-1:0]              data_rd_double;
  logic                                        scrub_s1;
  logic                                        scrub_s2;
  logic                                        scrub_s3;
  logic                                        scrub_s5;
  logic        [     WayBits-1:0]              scrub_way;
  logic        [     SetBits-1:0]              scrub_set;
  line_state_e [        Ways-1:0]              scrub_state;
  logic                                        scrub_tag_fwd;
  logic                                        scrub_pipe_busy;
  logic                                        scrub_queued;
  logic                                        scrub_tag_wr;
  logic        [        Ways-1:0]              scrub_tag_drop;
  logic        [        Ways-1:0]              scrub_tag_double;
  logic        [        Ways-1:0][TagBits-1:0] scrub_tag_word;
  logic        [        Ways-1:0]              scrub_double;
  logic                                        scrub_push_valid;
  logic        [     WayBits-1:0]              scrub_push_way;
  logic        [ LineIdxBits-1:0]              scrub_push_line;
  logic        [    LineBits-1:0]              scrub_push_data;
  logic                                        scrub_tag_err_valid;
  logic                                        scrub_tag_err_double;
  logic        [     SetBits-1:0]              scrub_tag_err_set;
  logic                                        scrub_data_err_valid;
  logic                                        scrub_data_err_double;
  logic        [ LineIdxBits-1:0]              scrub_data_err_line;
  logic        [CountIncBits-1:0]              scrub_corrected;
  logic        [CountIncBits-1:0]              scrub_uncorrected;
  logic                                        ecc_tag_valid;
  logic        [        Ways-1:0]              ecc_tag_single;
  logic        [        Ways-1:0]              ecc_tag_double;
  logic        [     SetBits-1:0]              ecc_tag_set;
  logic                                        ecc_data_valid;
  logic        [    Granules-1:0]              ecc_data_single;
  logic        [    Granules-1:0]              ecc_data_double;
  logic        [ LineIdxBits-1:0]              ecc_data_line;
  logic                                        count_hit;
  logic                                        count_miss;
  logic                                        count_merge;
  logic                                        count_eviction;
  logic                                        count_drop;
  logic                                        func_hit_valid;
  logic        [   FuncWidth-1:0]              func_hit_func;

  sb_tag_pipe #(
      .CFG(CFG)
  ) u_tag_pipe (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .s1_valid_i             (s1_valid),
      .s1_ctl_i               (s1_ctl),
      .s1_data_i              (s1_data),
      .s1_mask_i              (s1_mask),
      .way_mask_i             (way_mask_i),
      .tag_rd_en_o            (tag_rd_en),
      .tag_rd_set_o           (tag_rd_set),
      .tag_rd_word_i          (tag_rd_word),
      .tag_wr_en_o            (tag_wr_en),
      .tag_wr_set_o           (tag_wr_set),
      .tag_wr_word_o          (tag_wr_word),
      .tag_wr_take_o          (tag_wr_take),
      .tag_wr_tag_o           (tag_wr_tag),
      .bank_rd_o              (bank_rd),
      .bank_rd_set_o          (bank_rd_set),
      .data_rd_set_o          (data_rd_set),
      .data_rd_way_o          (data_rd_way),
      .data_rd_line_i         (data_rd_line),
      .dwq_push_valid_o       (dwq_push_valid),
      .dwq_push_set_o         (dwq_push_set),
      .dwq_push_way_o         (dwq_push_way),
      .dwq_push_line_o        (dwq_push_line),
      .dwq_push_data_o        (dwq_push_data),
      .dwq_inst_valid_o       (dwq_inst_valid),
      .dwq_inst_set_o         (dwq_inst_set),
      .dwq_inst_way_o         (dwq_inst_way),
      .dwq_inst_line_o        (dwq_inst_line),
      .dwq_inst_data_o        (dwq_inst_data),
      .dwq_probe_valid_o      (dwq_probe_valid),
      .dwq_probe_set_o        (dwq_probe_set),
      .dwq_probe_hit_i        (dwq_probe_hit),
      .dwq_probe_hold_o       (dwq_probe_hold),
      .dwq_readback_valid_o   (dwq_readback_valid),
      .dwq_readback_set_o     (dwq_readback_set),
      .dwq_readback_way_o     (dwq_readback_way),
      .dwq_readback_hit_i     (dwq_readback_hit),
      .dwq_evict_valid_o      (dwq_evict_valid),
      .dwq_evict_set_o        (dwq_evict_set),
      .dwq_evict_way_o        (dwq_evict_way),
      .dwq_fwd_set_o          (dwq_fwd_set),
      .dwq_fwd_way_o          (dwq_fwd_way),
      .dwq_fwd_hit_i          (dwq_fwd_hit),
      .dwq_fwd_data_i         (dwq_fwd_data),
      .dwq_flight_valid_o     (dwq_flight_valid),
      .dwq_flight_line_o      (dwq_flight_line),
      .dwq_inst_room_i        (dwq_inst_room),
      .repl_set_o             (repl_set),
      .repl_invalid_o         (repl_invalid),
      .repl_evictable_o       (repl_evictable),
      .repl_mask_o            (repl_mask),
      .repl_held_o            (repl_held),
      .repl_victim_valid_i    (repl_victim_valid),
      .repl_victim_way_i      (repl_victim_way),
      .repl_fallback_valid_i  (repl_fallback_valid),
      .repl_fallback_way_i    (repl_fallback_way),
      .repl_touch_valid_o     (repl_touch_valid),
      .repl_touch_set_o       (repl_touch_set),
      .repl_touch_way_o       (repl_touch_way),
      .s3_line_o              (s3_line),
      .s3_requester_o         (s3_requester),
      .mshr_hit_i             (mshr_hit),
      .mshr_pid_i             (mshr_pid),
      .mshr_parked_i          (mshr_parked),
      .mshr_lost_i            (mshr_lost),
      .cmd_valid_o            (s3_cmd_valid),
      .cmd_o                  (s3_cmd),
      .cmd_pid_o              (s3_cmd_pid),
      .cmd_head_o             (s3_cmd_head),
      .cmd_line_o             (s3_cmd_line),
      .cmd_way_o              (s3_cmd_way),
      .cmd_ctl_o              (s3_cmd_ctl),
      .cmd_wb_wait_o          (s3_cmd_wb_wait),
      .cmd_wb_slot_o          (s3_cmd_wb_slot),
      .cmd_keep_wake_o        (s3_cmd_keep_wake),
      .cmd_keep_hold_o        (s3_cmd_keep_hold),
      .cmd_wait_ways_o        (s3_cmd_wait_ways),
      .cmd_data_o             (s3_cmd_data),
      .cmd_mask_o             (s3_cmd_mask),
      .inst_valid_i           (inst_valid),
      .inst_ready_o           (inst_ready),
      .inst_line_i            (inst_line),
      .inst_way_i             (inst_way),
      .inst_dirty_i           (inst_dirty),
      .inst_fail_i            (inst_fail),
      .inst_lock_i            (inst_lock),
      .inst_hidden_i          (inst_hidden),
      .inst_hold_i            (inst_hold),
      .hold_query_valid_o     (hold_query_valid),
      .hold_query_pid_o       (hold_query_pid),
      .hold_s3_valid_i        (hold_s3_valid),
      .hold_s3_way_i          (hold_s3_way),
      .inst_data_i            (inst_data),
      .lock_record_i          (lock_record),
      .lock_line_record_i     (lock_line_record),
      .lock_owner_i           (lock_owner),
      .lock_own_wait_i        (own_wait_s3),
      .lock_pend_o            (lock_pend),
      .lock_take_o            (lock_take),
      .lock_take_way_o        (lock_take_way),
      .lock_clear_o           (lock_clear),
      .lock_line_held_i       (lock_line_held),
      .lock_force_clear_o     (lock_force_clear),
      .lock_held_i            (lock_held),
      .lock_lines_i           (lock_lines),
      .lock_ways_i            (lock_ways),
      .lock_young_o           (lock_young),
      .lock_drop_o            (lock_drop),
      .lock_drop_keep_o       (lock_drop_keep),
      .lock_drop_requester_o  (lock_drop_requester),
      .unlock_rel_valid_o     (unlock_rel_valid),
      .unlock_rel_pid_o       (unlock_rel_pid),
      .unlock_rel_line_o      (unlock_rel_line),
      .unlock_poison_o        (unlock_rel_poison),
      .unlock_wake_valid_o    (unlock_wake_valid),
      .retry_hit_i            (retry_hit),
      .claim_block_i          (claim_block),
      .retry_stage_valid_o    (retry_stage_valid),
      .retry_push_valid_o     (retry_push_valid),
      .retry_push_claim_o     (retry_push_claim),
      .retry_push_own_o       (retry_push_own),
      .retry_push_way_o       (retry_push_way),
      .retry_push_ctl_o       (retry_push_ctl),
      .retry_resolve_valid_o  (retry_resolve_valid),
      .retry_resolve_keep_o   (retry_resolve_keep),
      .retry_resolve_wb_o     (retry_resolve_wb),
      .retry_s5_data_o        (retry_s5_data),
      .retry_s5_mask_o        (retry_s5_mask),
      .retry_late_stage_o     (retry_late_stage),
      .retry_late_valid_o     (retry_late_valid),
      .retry_late_own_o       (retry_late_own),
      .retry_late_ctl_o       (retry_late_ctl),
      .retry_flight_leave_o   (retry_flight_leave),
      .retry_lost_valid_o     (retry_lost_valid),
      .retry_lost_line_o      (retry_lost_line),
      .retry_replay_lost_i    (retry_replay_lost),
      .pid_alloc_o            (s3_pid_alloc),
      .pid_i                  (pid_next),
      .pid_avail_i            (pid_free),
      .pid_above_reserve_i    (pid_above_reserve),
      .wb_alloc_valid_o       (wb_alloc_valid),
      .wb_alloc_line_o        (wb_alloc_line),
      .wb_free_i              (wb_free),
      .wb_vdata_valid_o       (wb_vdata_valid),
      .wb_vdata_o             (wb_vdata),
      .wb_vdata_poison_o      (wb_vdata_poison),
      .wb_hit_i               (wb_hit),
      .wb_slot_i              (wb_slot),
      .wb_poisoned_i          (wb_poisoned),
      .wb_poison_due_i        (wb_poison_due),
      .wb_maint_i             (wb_maint),
      .wb_fresh_i             (wb_fresh),
      .wb_rd_valid_o          (wb_rd_valid),
      .wb_rd_slot_o           (wb_rd_slot),
      .wb_rd_data_i           (wb_rd_data),
      .s5_valid_o             (s5_valid),
      .s5_ctl_o               (s5_ctl),
      .s5_status_o            (s5_status),
      .s5_line_o              (s5_line),
      .credit_ret_valid_o     (credit_ret_valid),
      .credit_ret_requester_o (credit_ret_requester),
      .credit_hold_valid_o    (credit_hold_valid),
      .credit_late_hold_o     (credit_late_hold),
      .credit_late_requester_o(credit_late_requester),
      .tag_rd_single_i        (tag_rd_single),
      .tag_rd_double_i        (tag_rd_double),
      .data_rd_single_i       (data_rd_single),
      .data_rd_double_i       (data_rd_double),
      .scrub_s2_i             (scrub_s2),
      .scrub_s3_i             (scrub_s3),
      .scrub_s5_i             (scrub_s5),
      .scrub_set_i            (scrub_set),
      .scrub_way_i            (scrub_way),
      .scrub_state_o          (scrub_state),
      .scrub_tag_fwd_o        (scrub_tag_fwd),
      .scrub_dwq_busy_o       (scrub_pipe_busy),
      .scrub_queued_o         (scrub_queued),
      .scrub_tag_wr_i         (scrub_tag_wr),
      .scrub_tag_drop_i       (scrub_tag_drop),
      .scrub_tag_double_i     (scrub_tag_double),
      .scrub_tag_word_i       (scrub_tag_word),
      .scrub_double_i         (scrub_double),
      .scrub_push_valid_i     (scrub_push_valid),
      .scrub_push_way_i       (scrub_push_way),
      .scrub_push_line_i      (scrub_push_line),
      .scrub_push_data_i      (scrub_push_data),
      .ecc_tag_valid_o        (ecc_tag_valid),
      .ecc_tag_single_o       (ecc_tag_single),
      .ecc_tag_double_o       (ecc_tag_double),
      .ecc_tag_set_o          (ecc_tag_set),
      .ecc_data_valid_o       (ecc_data_valid),
      .ecc_data_single_o      (ecc_data_single),
      .ecc_data_double_o      (ecc_data_double),
      .ecc_data_line_o        (ecc_data_line),
      .count_hit_o            (count_hit),
      .count_miss_o           (count_miss),
      .count_merge_o          (count_merge),
      .count_eviction_o       (count_eviction),
      .count_drop_o           (count_drop),
      .func_hit_valid_o       (func_hit_valid),
      .func_hit_func_o        (func_hit_func),
      .s5_again_o             (s5_again),
      .wb_alloc_maint_o       (wb_alloc_maint),
      .wb_alloc_keep_o        (wb_alloc_keep),
      .wb_alloc_way_o         (wb_alloc_way),
      .wb_release_valid_o     (wb_release_valid),
      .wb_release_slot_o      (wb_release_slot),
      .mark_b_valid_i         (mark_b_valid),
      .mark_b_line_i          (mark_b_line),
      .mark_b_way_i           (mark_b_way),
      .mark_b_err_i           (b_error),
      .hidden_hit_i           (mshr_hidden),
      .hide_valid_o           (hide_valid),
      .wb_stuck_i             (wb_stuck),
      .maint_fail_o           (maint_fail)
  );

  // The front end compares this with its own count of writes in flight, so
  // we give it all ones when a write fits and zero when it does not, because
  // writes to a line already queued need no entry of their own.
  assign dwq_free = dwq_room ? '1 : '0;

  // Data write queue
  sb_dwq #(
      .CFG(CFG)
  ) u_dwq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_valid_i    (dwq_push_valid),
      .push_set_i      (dwq_push_set),
      .push_way_i      (dwq_push_way),
      .push_line_i     (dwq_push_line),
      .push_data_i     (dwq_push_data),
      .inst_valid_i    (dwq_inst_valid),
      .inst_set_i      (dwq_inst_set),
      .inst_way_i      (dwq_inst_way),
      .inst_line_i     (dwq_inst_line),
      .inst_data_i     (dwq_inst_data),
      .probe_valid_i   (dwq_probe_valid),
      .probe_set_i     (dwq_probe_set),
      .probe_hit_o     (dwq_probe_hit),
      .probe_hold_i    (dwq_probe_hold),
      .readback_valid_i(dwq_readback_valid),
      .readback_set_i  (dwq_readback_set),
      .readback_way_i  (dwq_readback_way),
      .readback_hit_o  (dwq_readback_hit),
      .evict_valid_i   (dwq_evict_valid),
      .evict_set_i     (dwq_evict_set),
      .evict_way_i     (dwq_evict_way),
      .fwd_set_i       (dwq_fwd_set),
      .fwd_way_i       (dwq_fwd_way),
      .fwd_hit_o       (dwq_fwd_hit),
      .fwd_data_o      (dwq_fwd_data),
      .bank_read_i     (bank_rd),
      .drain_next_o    (dwq_drain_next),
      .drain_next_set_o(dwq_drain_next_set),
      .drain_data_o    (dwq_drain_data),
      .drain_check_o   (dwq_drain_check),
      .flight_valid_i  (dwq_flight_valid),
      .flight_line_i   (dwq_flight_line),
      .room_o          (dwq_room),
      .inst_room_o     (dwq_inst_room),
      .idle_i          (grant_idle),
      .idle_take_o     (dwq_idle_take),
      .drain_req_o     (dwq_drain),
      .count_o         (dwq_count)
  );

  // Replacement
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

  // Arrays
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
      .bank_rd_i       (bank_rd),
      .bank_rd_set_i   (bank_rd_set),
      .bank_wr_i       (dwq_drain_next),
      .bank_wr_set_i   (dwq_drain_next_set),
      .data_wr_line_i  (dwq_drain_data),
      .data_wr_check_i (dwq_drain_check)
  );

  // Scrubber
  sb_scrubber #(
      .CFG(CFG)
  ) u_scrubber (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .interval_i       (scrub_interval_i),
      .slot_block_i     (dwq_drain),
      .slot_req_o       (scrub_slot_req),
      .idle_i           (grant_idle),
      .take_block_i     (dwq_idle_take),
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
      .dwq_busy_i       (scrub_pipe_busy || dwq_count != '0),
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
      .tag_err_valid_o  (scrub_tag_err_valid),
      .tag_err_double_o (scrub_tag_err_double),
      .tag_err_set_o    (scrub_tag_err_set),
      .data_err_valid_o (scrub_data_err_valid),
      .data_err_double_o(scrub_data_err_double),
      .data_err_line_o  (scrub_data_err_line),
      .corrected_o      (scrub_corrected),
      .uncorrected_o    (scrub_uncorrected)
  );

  // Write-back buffer
  logic [   SlotBits-1:0] wb_aw_slot;
  logic [LineIdxBits-1:0] wb_aw_line;

  assign b_error = axi_resp_error(b_resp_i);

  sb_wb_buffer #(
      .CFG(CFG)
  ) u_wb_buffer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (wb_alloc_valid),
      .alloc_line_i     (wb_alloc_line),
      .alloc_slot_o     (wb_alloc_slot),
      .vdata_valid_i    (wb_vdata_valid),
      .vdata_i          (wb_vdata),
      .vdata_poison_i   (wb_vdata_poison),
      .lookup_line_i    (s3_line),
      .lookup_hit_o     (wb_hit),
      .lookup_slot_o    (wb_slot),
      .lookup_poisoned_o(wb_poisoned),
      .lookup_fresh_o   (wb_fresh),
      .lookup_due_o     (wb_poison_due),
      .lookup_maint_o   (wb_maint),
      .rd_valid_i       (wb_rd_valid),
      .rd_slot_i        (wb_rd_slot),
      .rd_data_o        (wb_rd_data),
      .aw_valid_o       (aw_valid_o),
      .aw_ready_i       (aw_ready_i),
      .aw_slot_o        (wb_aw_slot),
      .aw_line_o        (wb_aw_line),
      .w_valid_o        (w_valid_o),
      .w_ready_i        (w_ready_i),
      .w_data_o         (w_data_o),
      .w_last_o         (w_last_o),
      .b_valid_i        (b_valid_i),
      .b_slot_i         (SlotBits'(b_slot_i)),
      .b_err_i          (b_error),
      .wb_busy_o        (wb_busy),
      .wb_poisoned_o    (wb_poisoned_slots),
      .wb_line_o        (wb_lines),
      .free_o           (wb_free),
      .alloc_maint_i    (wb_alloc_maint),
      .alloc_keep_i     (wb_alloc_keep),
      .alloc_way_i      (wb_alloc_way),
      .release_valid_i  (wb_release_valid),
      .release_slot_i   (wb_release_slot),
      .mark_b_valid_o   (mark_b_valid),
      .mark_b_line_o    (mark_b_line),
      .mark_b_way_o     (mark_b_way),
      .maint_busy_o     (maint_wb_busy_o),
      .maint_err_o      (wb_maint_err)
  );

  // A maintenance line that found every slot poisoned counts as a failed
  // write-back of its command. The S3 outcome is registered on its way to
  // the engine, and still arrives a cycle ahead of the line's answer.
  logic maint_fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_fail_q <= 1'b0;
    end else begin
      maint_fail_q <= maint_fail;
    end
  end

  assign wb_stuck       = &wb_poisoned_slots;
  assign maint_wb_err_o = wb_maint_err || maint_fail_q;

  assign aw_slot_o = PidWidth'(wb_aw_slot);

  sb_ctx_addr #(
      .CFG(CFG)
  ) u_aw_addr (
      .table_base_i(table_base_i),
      .line_i      (wb_aw_line),
      .addr_o      (aw_addr_o)
  );

  // Outstanding manager
  logic    [   LineIdxBits-1:0] fetch_line;
  logic                         rel_valid;
  logic    [RequesterWidth-1:0] rel_requester;
  logic    [      PidWidth-1:0] rel_pid;
  ctl_t                         rel_ctl;
  status_e                      rel_status;
  logic    [      LineBits-1:0] rel_line;
  logic                         rel_accept;
  rsp_t                         rel_rsp;
  logic                         spill_rd_valid;
  logic                         spill_rd_ready;
  logic    [      PidWidth-1:0] spill_rd_pid;
  logic    [      LineBits-1:0] spill_rd_line;
  ctl_t                         spill_rd_ctl;
  status_e                      spill_rd_status;
  rsp_t                         spill_rd_rsp;
  logic                         spill_done;
  logic    [      PidWidth-1:0] spill_done_pid;
  logic    [   LineIdxBits-1:0] wake_line;
  logic                         fill_err_valid;
  logic    [  AxiRespWidth-1:0] fill_err_resp;
  logic    [   LineIdxBits-1:0] fill_err_line;

  // Command to the outstanding manager: S3 first, else the bind of a claimed
  // retry entry, which then waits a cycle. Only S3 or the bind takes a PID.
  assign bind_ready = !s3_cmd_valid;
  assign bind_take  = bind_valid && bind_ready;
  assign cmd_valid  = s3_cmd_valid || bind_valid;
  assign pid_alloc  = s3_pid_alloc || bind_take;

  // PIDs that S3 and replays may take. The pool's last one is kept for a
  // bind, because misses parked on a claimed way hold theirs until the claim
  // binds. After a bind that S3 turned away, S3 takes none for a cycle, so
  // the bind cannot be put off by a stream of misses.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_refused_q <= 1'b0;
    end else begin
      bind_refused_q <= bind_valid && !bind_ready;
    end
  end

  assign pid_free = pid_spare && !bind_refused_q;

  always_comb begin
    if (s3_cmd_valid) begin
      cmd           = s3_cmd;
      cmd_pid       = s3_cmd_pid;
      cmd_head      = s3_cmd_head;
      cmd_line      = s3_cmd_line;
      cmd_way       = s3_cmd_way;
      cmd_ctl       = s3_cmd_ctl;
      cmd_wb_wait   = s3_cmd_wb_wait;
      cmd_wb_slot   = s3_cmd_wb_slot;
      cmd_keep_wake = s3_cmd_keep_wake;
      cmd_keep_hold = s3_cmd_keep_hold;
      cmd_wait_ways = s3_cmd_wait_ways;
      cmd_data      = s3_cmd_data;
      cmd_mask      = s3_cmd_mask;
    end else begin
      cmd            = CMD_MISS;
      cmd_pid        = pid_next;
      cmd_head       = '0;
      cmd_line       = bind_ctl.index[IndexWidth-1:OffsetBits];
      cmd_way        = bind_way;
      cmd_ctl        = bind_ctl;
      cmd_ctl.pid    = pid_next;
      cmd_ctl.replay = 1'b0;
      cmd_ctl.wake   = 1'b0;
      cmd_wb_wait    = 1'b0;
      cmd_wb_slot    = '0;
      cmd_keep_wake  = 1'b0;
      cmd_keep_hold  = 1'b0;
      cmd_wait_ways  = '1;
      cmd_data       = replay_data;
      cmd_mask       = replay_mask;
    end
  end

  // Payload RAM write. S3 and the bind both take the pool's next PID, so the
  // write goes there whenever a PID is free and the request at S3 or the bind
  // is a write, without waiting for S3 to resolve. We do this for timing,
  // since the enable drives every macro of the RAM. A write that no command
  // takes fills the word of a free PID, or of a read taking the PID, and
  // neither word is ever read.
  logic s3_pay_write;
  logic pay_wr_valid;

  assign s3_pay_write = (retry_stage_valid || retry_push_ctl.replay) && is_write(retry_push_ctl.op);
  assign pay_wr_valid = pid_avail && (s3_pay_write || (bind_valid && is_write(bind_ctl.op)));

  sb_mshr #(
      .CFG(CFG)
  ) u_mshr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lookup_line_i      (s3_line),
      .lookup_hit_o       (mshr_hit),
      .lookup_pid_o       (mshr_pid),
      .lookup_parked_o    (mshr_parked),
      .lookup_hidden_o    (mshr_hidden),
      .lookup_lost_o      (mshr_lost),
      .hide_valid_i       (hide_valid),
      .hide_pid_i         (mshr_pid),
      .inst_hidden_o      (inst_hidden),
      .cmd_valid_i        (cmd_valid),
      .cmd_i              (cmd),
      .cmd_pid_i          (cmd_pid),
      .cmd_head_i         (cmd_head),
      .cmd_line_i         (cmd_line),
      .cmd_way_i          (cmd_way),
      .cmd_ctl_i          (cmd_ctl),
      .cmd_wb_wait_i      (cmd_wb_wait),
      .cmd_wb_slot_i      (cmd_wb_slot),
      .cmd_keep_wake_i    (cmd_keep_wake),
      .cmd_keep_hold_i    (cmd_keep_hold),
      .cmd_wait_ways_i    (cmd_wait_ways),
      .cmd_data_i         (cmd_data),
      .cmd_mask_i         (cmd_mask),
      .pay_wr_valid_i     (pay_wr_valid),
      .pay_wr_pid_i       (pid_next),
      .inst_valid_o       (inst_valid),
      .inst_ready_i       (inst_ready),
      .inst_line_o        (inst_line),
      .inst_way_o         (inst_way),
      .inst_dirty_o       (inst_dirty),
      .inst_fail_o        (inst_fail),
      .inst_lock_o        (inst_lock),
      .inst_owner_o       (inst_owner),
      .inst_data_o        (inst_data),
      .inst_hold_o        (inst_hold),
      .hold_query_valid_i (hold_query_valid),
      .hold_query_pid_i   (hold_query_pid),
      .hold_s3_valid_o    (hold_s3_valid),
      .hold_s3_way_o      (hold_s3_way),
      .unlock_rel_valid_i (unlock_rel_valid),
      .unlock_rel_pid_i   (unlock_rel_pid),
      .unlock_rel_line_i  (unlock_rel_line),
      .unlock_rel_poison_i(unlock_rel_poison),
      .unlock_stage_free_o(unlock_stage_free),
      .own_wait_i         (own_wait),
      .own_hold_i         (own_hold),
      .unlock_wake_valid_i(unlock_wake_valid),
      .unlock_wake_set_i  (s3_line[SetBits-1:0]),
      .mark_wake_valid_i  (mark_b_valid),
      .mark_wake_set_i    (mark_b_line[SetBits-1:0]),
      .wb_busy_i          (wb_busy),
      .wb_poisoned_i      (wb_poisoned_slots),
      .wb_free_i          (wb_free),
      .wb_alloc_valid_i   (wb_alloc_valid),
      .wb_alloc_slot_i    (wb_alloc_slot),
      .wb_alloc_line_i    (wb_alloc_line),
      .fetch_valid_o      (ar_valid_o),
      .fetch_ready_i      (ar_ready_i),
      .fetch_pid_o        (ar_pid_o),
      .fetch_line_o       (fetch_line),
      .rbeat_valid_i      (r_valid_i),
      .rbeat_pid_i        (r_pid_i),
      .rbeat_data_i       (r_data_i),
      .rbeat_resp_i       (r_resp_i),
      .fill_err_valid_o   (fill_err_valid),
      .fill_err_resp_o    (fill_err_resp),
      .fill_err_line_o    (fill_err_line),
      .rel_valid_o        (rel_valid),
      .rel_requester_o    (rel_requester),
      .rel_pid_o          (rel_pid),
      .rel_ctl_o          (rel_ctl),
      .rel_status_o       (rel_status),
      .rel_line_o         (rel_line),
      .rel_accept_i       (rel_accept),
      .spill_rd_valid_i   (spill_rd_valid),
      .spill_rd_ready_o   (spill_rd_ready),
      .spill_rd_pid_i     (spill_rd_pid),
      .spill_rd_line_o    (spill_rd_line),
      .spill_rd_ctl_o     (spill_rd_ctl),
      .spill_rd_status_o  (spill_rd_status),
      .spill_done_i       (spill_done),
      .spill_done_pid_i   (spill_done_pid),
      .wake_valid_o       (wake_valid),
      .wake_ready_i       (wake_ready),
      .wake_ctl_o         (wake_ctl),
      .wake_line_o        (wake_line),
      .free_mask_o        (pid_free_mask)
  );

  sb_ctx_addr #(
      .CFG(CFG)
  ) u_ar_addr (
      .table_base_i(table_base_i),
      .line_i      (fetch_line),
      .addr_o      (ar_addr_o)
  );

  // Retry queue
  sb_retry_queue #(
      .CFG(CFG)
  ) u_retry_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stage_valid_i  (retry_stage_valid),
      .push_valid_i   (retry_push_valid),
      .push_claim_i   (retry_push_claim),
      .push_own_i     (retry_push_own),
      .push_way_i     (retry_push_way),
      .push_ctl_i     (retry_push_ctl),
      .s5_data_i      (retry_s5_data),
      .s5_mask_i      (retry_s5_mask),
      .late_stage_i   (retry_late_stage),
      .late_valid_i   (retry_late_valid),
      .late_own_i     (retry_late_own),
      .late_ctl_i     (retry_late_ctl),
      .flight_leave_i (retry_flight_leave),
      .lookup_line_i  (s3_line),
      .lookup_hit_o   (retry_hit),
      .replay_valid_o (replay_valid),
      .replay_ready_i (replay_ready),
      .replay_ctl_o   (replay_ctl),
      .replay_data_o  (replay_data),
      .replay_mask_o  (replay_mask),
      .bind_valid_o   (bind_valid),
      .bind_ready_i   (bind_ready),
      .bind_ctl_o     (bind_ctl),
      .bind_way_o     (bind_way),
      .resolve_valid_i(retry_resolve_valid),
      .resolve_keep_i (retry_resolve_keep),
      .resolve_wb_i   (retry_resolve_wb),
      .lost_mark_i    (retry_lost_valid),
      .lost_line_i    (retry_lost_line),
      .replay_lost_o  (retry_replay_lost),
      .pid_avail_i    (pid_avail),
      .pid_free_i     (pid_free),
      .wb_free_i      (wb_free),
      .room_i         (replay_room),
      .lock_held_i    (lock_held),
      .own_wait_o     (own_wait),
      .own_clear_i    (own_clear),
      .claim_block_o  (claim_block),
      .free_o         (retry_free)
  );

  // Lock records

  // A read-lock answered with an error at release takes no lock
  assign lock_close = inst_valid && inst_ready && inst_lock;
  assign lock_fail  = rel_valid && rel_ctl.op == OP_READ_LOCK && rel_status != ST_OK;

  // Owner entries of a client whose record is cleared without a lock become
  // ordinary entries. The walk holds a read-lock answer back while its
  // client has owner entries, or has a request to the line at S3 that may
  // become one.
  always_comb begin
    own_wait_s3 = 1'b0;
    for (int c = 0; c < NumClients; c++) begin
      if (s3_requester == RequesterWidth'(c)) own_wait_s3 = own_wait[c];
      own_clear[c] = (lock_fail && rel_requester == RequesterWidth'(c))
          || (lock_clear && s3_requester == RequesterWidth'(c))
          || (lock_drop && !lock_drop_keep && lock_drop_requester == RequesterWidth'(c));
      own_hold[c] = own_wait[c] || (s3_requester == RequesterWidth'(c) && s3_line == inst_line);
    end
  end

  if (CFG.lock_en) begin : g_lock_table
    sb_lock_table #(
        .CFG(CFG)
    ) u_lock_table (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .req_line_i         (lock_req_line),
        .req_owner_o        (lock_req_owner),
        .s3_requester_i     (s3_requester),
        .s3_line_i          (s3_line),
        .s3_record_o        (lock_record),
        .s3_line_record_o   (lock_line_record),
        .s3_owner_o         (lock_owner),
        .s3_line_held_o     (lock_line_held),
        .s3_pend_i          (lock_pend),
        .s3_take_i          (lock_take),
        .s3_take_way_i      (lock_take_way),
        .s3_clear_i         (lock_clear),
        .s3_force_clear_i   (lock_force_clear),
        .s5_drop_i          (lock_drop),
        .s5_drop_keep_i     (lock_drop_keep),
        .s5_drop_requester_i(lock_drop_requester),
        .close_take_i       (lock_close),
        .close_requester_i  (inst_owner),
        .close_line_i       (inst_line),
        .close_way_i        (inst_way),
        .fail_i             (lock_fail),
        .fail_requester_i   (rel_requester),
        .record_o           (lock_records),
        .held_o             (lock_held),
        .line_o             (lock_lines),
        .way_o              (lock_ways)
    );
  end else begin : g_no_lock_table
    assign lock_req_owner   = '0;
    assign lock_record      = 1'b0;
    assign lock_line_record = 1'b0;
    assign lock_owner       = 1'b0;
    assign lock_line_held   = 1'b0;
    assign lock_records     = '0;
    assign lock_held        = '0;
    assign lock_lines       = '0;
    assign lock_ways        = '0;

    // Without locks the S3 lock updates and the install owner go nowhere
    // verilator lint_off UNUSEDSIGNAL
    logic unused_lock;
    assign unused_lock = ^{lock_pend, lock_take, lock_take_way, lock_clear, lock_close, lock_fail,
        lock_force_clear,
        inst_owner, s3_requester, lock_req_line, lock_held, lock_lines, lock_ways};
    // verilator lint_on UNUSEDSIGNAL
  end

  // PID pool
  sb_pid_pool #(
      .CFG(CFG)
  ) u_pid_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (pid_alloc),
      .pid_o          (pid_next),
      .avail_o        (pid_avail),
      .spare_o        (pid_spare),
      .free_count_o   (pid_free_count),
      .pid_reserve_i  (pid_reserve_i),
      .above_reserve_o(pid_above_reserve),
      .free_mask_i    (pid_free_mask)
  );

  // Read-lock answers to the front end. One sent on an unlock lane is
  // answered ST_UNSUPPORTED and was never counted as a read-lock.
  assign s5_lock_answer = CFG.lock_en && s5_valid && s5_ctl.op == OP_READ_LOCK
      && s5_status != ST_UNSUPPORTED;
  assign s5_lock_client = s5_ctl.requester;
  assign rel_lock_answer = CFG.lock_en && rel_valid && rel_ctl.op == OP_READ_LOCK;
  assign rel_lock_client = rel_requester;

  // Responses
  rsp_t s5_rsp;

  sb_ctx_rsp #(
      .CFG  (CFG),
      .rsp_t(rsp_t)
  ) u_s5_rsp (
      .ctl_i   (s5_ctl),
      .status_i(s5_status),
      .line_i  (s5_line),
      .rsp_o   (s5_rsp)
  );

  sb_ctx_rsp #(
      .CFG  (CFG),
      .rsp_t(rsp_t)
  ) u_rel_rsp (
      .ctl_i   (rel_ctl),
      .status_i(rel_status),
      .line_i  (rel_line),
      .rsp_o   (rel_rsp)
  );

  sb_ctx_rsp #(
      .CFG  (CFG),
      .rsp_t(rsp_t)
  ) u_spill_rsp (
      .ctl_i   (spill_rd_ctl),
      .status_i(spill_rd_status),
      .line_i  (spill_rd_line),
      .rsp_o   (spill_rd_rsp)
  );

  // Maintenance answers bypass the router, so that requester's credits stay full
  logic router_grant_valid;
  logic router_s5_valid;
  logic s5_maint;

  assign s5_maint           = s5_ctl.requester == RequesterWidth'(ReqMaint);
  assign router_grant_valid = grant_valid && grant_requester != RequesterWidth'(ReqMaint);
  assign router_s5_valid    = s5_valid && !s5_maint;
  assign maint_rsp_valid_o  = s5_valid && s5_maint;
  assign maint_rsp_again_o  = s5_again;
  assign maint_rsp_index_o  = s5_ctl.index;

  // Only the clients, and the translation unit in MPT and MTT, receive entries
  localparam logic [NumRequesters-1:0] RspDataMask =
      (CFG.ctx == CTX_MPT || CFG.ctx == CTX_MTT) ? NumRequesters'(1 << (ReqXlate + 1)) - 1'b1
                                                 : NumRequesters'(1 << ReqXlate) - 1'b1;

  sb_rsp_router #(
      .CFG     (CFG),
      .rsp_t   (rsp_t),
      .DataMask(RspDataMask)
  ) u_rsp_router (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .grant_valid_i         (router_grant_valid),
      .grant_requester_i     (grant_requester),
      .grant_held_i          (grant_replay),
      .credit_ret_valid_i    (credit_ret_valid),
      .credit_ret_requester_i(credit_ret_requester),
      .credit_hold_valid_i   (credit_hold_valid),
      .late_hold_valid_i     (credit_late_hold),
      .late_hold_requester_i (credit_late_requester),
      .s5_valid_i            (router_s5_valid),
      .s5_requester_i        (s5_ctl.requester),
      .s5_rsp_i              (s5_rsp),
      .s5_queue_i            (s5_ctl.replay),
      .rel_valid_i           (rel_valid),
      .rel_requester_i       (rel_requester),
      .rel_pid_i             (rel_pid),
      .rel_rsp_i             (rel_rsp),
      .rel_accept_o          (rel_accept),
      .spill_rd_valid_o      (spill_rd_valid),
      .spill_rd_ready_i      (spill_rd_ready),
      .spill_rd_pid_o        (spill_rd_pid),
      .spill_rd_rsp_i        (spill_rd_rsp),
      .spill_done_o          (spill_done),
      .spill_done_pid_o      (spill_done_pid),
      .rsp_valid_o           (rsp_valid_o),
      .rsp_ready_i           (rsp_ready_i),
      .rsp_o                 (rsp_o),
      .credit_ok_o           (credit_ok),
      .replay_room_o         (replay_room),
      .skip_grant_o          (skip_grant)
  );

  // Error events. A failed fill and a failed B of the same cycle leave on
  // separate ports, so the register block sees both.
  assign err_valid_o[ErrSourceFill] = fill_err_valid;
  assign err_kind_o[ErrSourceFill] = (fill_err_resp == AxiRespDecErr) ? ERR_FILL_DECERR
                                                                      : ERR_FILL_SLVERR;
  assign err_index_o[ErrSourceFill] = {fill_err_line, {OffsetBits{1'b0}}};

  assign err_valid_o[ErrSourceWriteBack] = b_valid_i && b_error;
  assign err_kind_o[ErrSourceWriteBack] = (b_resp_i == AxiRespDecErr) ? ERR_WB_DECERR
                                                                      : ERR_WB_SLVERR;
  assign err_index_o[ErrSourceWriteBack] = {wb_lines[SlotBits'(b_slot_i)], {OffsetBits{1'b0}}};

  // ECC events, registered on their way to the record and the counters. A
  // tag error found at S3 waits two cycles more, so that it reaches the
  // record after the data errors of the two requests ahead, which are
  // reported from S5.
  logic                    ecc_tag_valid_s4_q;
  logic                    ecc_tag_double_s4_q;
  logic [     SetBits-1:0] ecc_tag_set_s4_q;
  logic                    ecc_tag_valid_s5_q;
  logic                    ecc_tag_double_s5_q;
  logic [     SetBits-1:0] ecc_tag_set_s5_q;
  logic                    ecc_tag_valid_q;
  logic                    ecc_tag_double_q;
  logic [     SetBits-1:0] ecc_tag_set_q;
  logic                    ecc_data_valid_q;
  logic                    ecc_data_double_q;
  logic [ LineIdxBits-1:0] ecc_data_line_q;
  logic [CountIncBits-1:0] ecc_corrected;
  logic [CountIncBits-1:0] ecc_uncorrected;
  logic [        Ways-1:0] count_tag_single_q;
  logic [        Ways-1:0] count_tag_double_q;
  logic [    Granules-1:0] count_data_single_q;
  logic [    Granules-1:0] count_data_double_q;
  logic [CountIncBits-1:0] scrub_corrected_q;
  logic [CountIncBits-1:0] scrub_uncorrected_q;

  // The flags are registered before they are counted, to keep the decoders
  // off the adders
  always_comb begin
    ecc_corrected   = scrub_corrected_q;
    ecc_uncorrected = scrub_uncorrected_q;
    for (int w = 0; w < Ways; w++) begin
      ecc_corrected   = ecc_corrected + CountIncBits'(count_tag_single_q[w]);
      ecc_uncorrected = ecc_uncorrected + CountIncBits'(count_tag_double_q[w]);
    end
    for (int g = 0; g < Granules; g++) begin
      ecc_corrected   = ecc_corrected + CountIncBits'(count_data_single_q[g]);
      ecc_uncorrected = ecc_uncorrected + CountIncBits'(count_data_double_q[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_tag_valid_s4_q  <= 1'b0;
      ecc_tag_double_s4_q <= 1'b0;
      ecc_tag_set_s4_q    <= '0;
      ecc_tag_valid_s5_q  <= 1'b0;
      ecc_tag_double_s5_q <= 1'b0;
      ecc_tag_set_s5_q    <= '0;
      count_tag_single_q  <= '0;
      count_tag_double_q  <= '0;
      count_data_single_q <= '0;
      count_data_double_q <= '0;
      scrub_corrected_q   <= '0;
      scrub_uncorrected_q <= '0;
      ecc_tag_valid_q     <= 1'b0;
      ecc_tag_double_q    <= 1'b0;
      ecc_tag_set_q       <= '0;
      ecc_data_valid_q    <= 1'b0;
      ecc_data_double_q   <= 1'b0;
      ecc_data_line_q     <= '0;
      count_o             <= '0;
      func_hit_valid_o    <= 1'b0;
      func_hit_func_o     <= '0;
    end else begin
      count_tag_single_q         <= ecc_tag_single;
      count_tag_double_q         <= ecc_tag_double;
      count_data_single_q        <= ecc_data_single;
      count_data_double_q        <= ecc_data_double;
      scrub_corrected_q          <= scrub_corrected;
      scrub_uncorrected_q        <= scrub_uncorrected;
      ecc_tag_valid_s4_q         <= ecc_tag_valid;
      ecc_tag_double_s4_q        <= |ecc_tag_double;
      ecc_tag_set_s4_q           <= ecc_tag_set;
      ecc_tag_valid_s5_q         <= ecc_tag_valid_s4_q;
      ecc_tag_double_s5_q        <= ecc_tag_double_s4_q;
      ecc_tag_set_s5_q           <= ecc_tag_set_s4_q;
      ecc_tag_valid_q            <= ecc_tag_valid_s5_q;
      ecc_tag_double_q           <= ecc_tag_double_s5_q;
      ecc_tag_set_q              <= ecc_tag_set_s5_q;
      ecc_data_valid_q           <= ecc_data_valid;
      ecc_data_double_q          <= |ecc_data_double;
      ecc_data_line_q            <= ecc_data_line;
      count_o[CntHit]            <= CountIncBits'(count_hit);
      count_o[CntMiss]           <= CountIncBits'(count_miss);
      count_o[CntMerge]          <= CountIncBits'(count_merge);
      count_o[CntEviction]       <= CountIncBits'(count_eviction);
      count_o[CntEccCorrected]   <= ecc_corrected;
      count_o[CntEccUncorrected] <= ecc_uncorrected;
      count_o[CntPrefetchDrop]   <= CountIncBits'(count_drop);
      func_hit_valid_o           <= func_hit_valid;
      func_hit_func_o            <= func_hit_func;
    end
  end

  assign err_valid_o[ErrSourceEccTag]    = ecc_tag_valid_q;
  assign err_kind_o[ErrSourceEccTag]     = ecc_tag_double_q ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE;
  assign err_index_o[ErrSourceEccTag]    = IndexWidth'(ecc_tag_set_q);
  assign err_valid_o[ErrSourceEccData]   = ecc_data_valid_q;
  assign err_kind_o[ErrSourceEccData]    = ecc_data_double_q ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE;
  assign err_index_o[ErrSourceEccData]   = {ecc_data_line_q, {OffsetBits{1'b0}}};
  assign err_valid_o[ErrSourceScrubTag]  = scrub_tag_err_valid;
  assign err_kind_o[ErrSourceScrubTag]   = scrub_tag_err_double ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE;
  assign err_index_o[ErrSourceScrubTag]  = IndexWidth'(scrub_tag_err_set);
  assign err_valid_o[ErrSourceScrubData] = scrub_data_err_valid;
  assign err_kind_o[ErrSourceScrubData]  = scrub_data_err_double ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE;
  assign err_index_o[ErrSourceScrubData] = {scrub_data_err_line, {OffsetBits{1'b0}}};

  // Engine checks
`ifndef SYNTHESIS
  // The grant's answer leaves S5 five cycles later, through the front end's
  // S1 registers and the tag pipeline
  a_answer_five_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s5_valid |-> $past(
      grant_valid, 5
  ) && s5_ctl == $past(
      u_frontend.grant_ctl, 5
  ));
  // The S1 register holds the grant of the cycle before, with the requester
  // and replay flag that the router saw then
  a_s1_from_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid == $past(
      grant_valid
  ) && (!s1_valid || (s1_ctl.requester == $past(
      grant_requester
  ) && s1_ctl.replay == $past(
      grant_replay
  ))));
  a_queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(dwq_count) <= CFG.dwq_depth);
  a_wake_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_valid |-> (wake_line == wake_ctl.index[IndexWidth-1:OffsetBits]));
  a_pid_count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pid_free_count) <= NumPids);
  a_wb_alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_alloc_valid |-> !wb_busy[wb_alloc_slot] && !wb_poisoned_slots[wb_alloc_slot]);
  // The MSHR sets its slot match flop on the slot a command records, so that
  // slot must hold the command's line and must not be allocated at this edge
  a_wb_wait_slot_holds_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid && cmd_wb_wait |-> (wb_busy[cmd_wb_slot] || wb_poisoned_slots[cmd_wb_slot])
      && wb_lines[cmd_wb_slot] == cmd_line && !(wb_alloc_valid && wb_alloc_slot == cmd_wb_slot));
  a_bind_apart_from_s3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bind_take |-> !s3_cmd_valid && !s3_pid_alloc);
  a_bind_has_pid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bind_take |-> pid_avail);
  // S3 never takes the last free PID, and never one after a bind it turned away
  a_s3_leaves_last_pid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_pid_alloc |-> 32'(pid_free_count) >= 2);
  a_refused_bind_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bind_refused_q |-> !s3_pid_alloc);

  // A claimed way stays fill-pending until its bind
  for (genvar slot = 0; slot < CFG.retry_depth; slot++) begin : g_claim_checks
    logic [SetBits-1:0] claim_set;

    assign claim_set = u_retry_queue.ctl_q[slot].index[OffsetBits+:SetBits];

    a_claimed_way_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_retry_queue.valid_q[slot] && u_retry_queue.claimed_q[slot]
        |-> u_tag_pipe.u_way_state.state_q[claim_set][u_retry_queue.way_q[slot]] == LINE_PENDING);
  end
  a_lookup_parked_is_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_parked |-> mshr_hit);

  // Lock exclusion: every lock held has its way locked, and the locked ways
  // are exactly as many as the locks held, so each has one record
  if (CFG.lock_en) begin : g_lock_checks
    int unsigned locked_ways;

    always_comb begin
      locked_ways = 0;
      for (int set = 0; set < CFG.sets; set++) begin
        for (int way = 0; way < Ways; way++) begin
          if (u_tag_pipe.u_way_state.state_q[set][way] == LINE_LOCKED) locked_ways++;
        end
      end
    end

    a_held_has_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (lock_held & ~lock_records) == '0);
    a_locked_ways_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) locked_ways == $countones(lock_held));

    for (genvar c = 0; c < NumClients; c++) begin : g_client
      a_held_way_locked :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          lock_held[c] |-> u_tag_pipe.u_way_state.state_q[lock_lines[c][SetBits-1:0]][lock_ways[c]]
          == LINE_LOCKED);
    end
  end else begin : g_no_locks
    a_no_lock_records :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lock_records == '0);
  end

  // Slot match flop against the compare of the slot's line it stands for
  for (genvar pid = 0; pid < NumPids; pid++) begin : g_wb_match_checks
    a_wb_match_is_compare :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_mshr.u_fill.wb_wait_q[pid] |-> u_mshr.u_fill.wb_match_q[pid]
        == (wb_lines[u_mshr.u_fill.wb_slot_q[pid]] == u_mshr.entry_line[pid]));
  end
`endif

endmodule
