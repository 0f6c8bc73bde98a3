// Outstanding manager of one cache engine. Every PID has an entry in flops.
// A miss becomes a chain head that holds its line in the target CAM, and later
// requests to that line are linked behind the head's tail, so one fetch serves
// them all. Fills are staged beat by beat in the PID-indexed line RAM, and a
// completed head goes to the release engine, which answers the chain in order
// and installs the line. Heads with no evictable way wait here until an install
// in their set wakes them. Requests behind a QPC lock form a chain of the same
// kind with no fetch, and the write-unlock hands it its line in place of a fill.
module sb_mshr
  import sb_pkg::*;
#(
    parameter cfg_t CFG = CfgQpc,
    localparam int unsigned NumPids = CFG.pids,
    localparam int unsigned LineBits = CFG.line_bytes * 8,
    localparam int unsigned LineBytes = CFG.line_bytes,
    localparam int unsigned LineIdxBits = IndexWidth - $clog2(CFG.line_bytes / CFG.entry_bytes),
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

    // An invalidate hides a pending chain from the CAM, so later requests
    // to its line wait for it to close and are never appended to it
    input  logic                   hide_valid_i,
    input  logic [   PidWidth-1:0] hide_pid_i,
    output logic                   inst_hidden_o,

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
    input logic      [   LineBits-1:0] cmd_data_i,
    input logic      [  LineBytes-1:0] cmd_mask_i,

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

    // Write-back buffer state
    input logic [CFG.wb_slots-1:0]                  wb_busy_i,
    input logic [CFG.wb_slots-1:0]                  wb_poisoned_i,
    input logic [CFG.wb_slots-1:0][LineIdxBits-1:0] wb_line_i,
    input logic                                     wb_free_i,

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

  // PID values at or above CFG.pids never occur
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [PidIndexBits-1:0] pid_index(logic [PidWidth-1:0] pid);
    return pid[PidIndexBits-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic is_write(op_e op);
    return op inside {OP_WRITE, OP_WRITE_UNLOCK};
  endfunction

  typedef struct packed {
    logic [LineBytes-1:0] mask;
    logic [LineBits-1:0]  data;
  } payload_t;

  // Entry state
  logic    [     NumPids-1:0]                   busy_q;
  logic    [     NumPids-1:0]                   cam_q;
  logic    [     NumPids-1:0]                   parked_q;
  logic    [     NumPids-1:0]                   wake_pend_q;
  logic    [     NumPids-1:0]                   wake_flight_q;
  logic    [     NumPids-1:0]                   wake_wb_q;
  logic    [     NumPids-1:0]                   fetch_pend_q;
  logic    [     NumPids-1:0]                   fetched_q;
  logic    [     NumPids-1:0]                   wb_wait_q;
  logic    [     NumPids-1:0][AxiRespWidth-1:0] fill_resp_q;
  logic    [     NumPids-1:0]                   apply_pend_q;
  logic    [     NumPids-1:0]                   rsp_pend_q;
  logic    [     NumPids-1:0]                   has_next_q;
  logic    [     NumPids-1:0]                   lock_chain_q;
  logic    [     NumPids-1:0][    PidWidth-1:0] next_q;
  logic    [     NumPids-1:0][    PidWidth-1:0] tail_q;
  logic    [     NumPids-1:0][ LineIdxBits-1:0] line_q;
  logic    [     NumPids-1:0][     WayBits-1:0] way_q;
  logic    [     NumPids-1:0][    SlotBits-1:0] wb_slot_q;
  logic    [     NumPids-1:0][    BeatBits-1:0] beat_q;
  ctl_t    [     NumPids-1:0]                   ctl_q;
  status_e [     NumPids-1:0]                   head_status_q;
  status_e [     NumPids-1:0]                   rsp_status_q;

  // Command decode
  logic                                         cmd_new_head;
  logic                                         cmd_new_entry;
  logic                                         cmd_append;
  logic                                         cmd_unpark;
  logic                                         cmd_repark;
  logic    [PidIndexBits-1:0]                   cmd_index;
  logic    [PidIndexBits-1:0]                   cmd_head_index;
  logic    [PidIndexBits-1:0]                   cmd_tail_index;

  assign cmd_new_head = cmd_valid_i && (cmd_i == CMD_MISS || cmd_i == CMD_PARK || cmd_i == CMD_LOCK);
  assign cmd_append = cmd_valid_i && cmd_i == CMD_APPEND;
  assign cmd_new_entry = cmd_new_head || cmd_append;
  assign cmd_unpark = cmd_valid_i && cmd_i == CMD_UNPARK;
  assign cmd_repark = cmd_valid_i && cmd_i == CMD_REPARK;
  assign cmd_index = pid_index(cmd_pid_i);
  assign cmd_head_index = pid_index(cmd_head_i);
  assign cmd_tail_index = pid_index(tail_q[cmd_head_index]);

  // Target CAM, heads only. A hidden head no longer matches.
  logic [NumPids-1:0] hidden_q;
  logic [NumPids-1:0] lookup_match;

  // At most one head matches, so the PID is an OR of the matching indices
  always_comb begin
    lookup_match = '0;
    lookup_pid_o = '0;
    for (int pid = 0; pid < NumPids; pid++) begin
      lookup_match[pid] = cam_q[pid] && !hidden_q[pid] && line_q[pid] == lookup_line_i;
      lookup_pid_o |= PidWidth'(pid) & {PidWidth{lookup_match[pid]}};
    end
  end

  assign lookup_hit_o    = |lookup_match;
  assign lookup_parked_o = |(lookup_match & parked_q);

  // Hidden chains
  logic [NumPids-1:0] hidden_match;

  always_comb begin
    for (int pid = 0; pid < NumPids; pid++) begin
      hidden_match[pid] = cam_q[pid] && hidden_q[pid] && line_q[pid] == lookup_line_i;
    end
  end

  assign lookup_hidden_o = |hidden_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hidden_q <= '0;
    end else begin
      if (cmd_new_entry) hidden_q[cmd_index] <= 1'b0;
      if (hide_valid_i) hidden_q[pid_index(hide_pid_i)] <= 1'b1;
    end
  end

  // Write-back level check
  logic [NumPids-1:0] wb_blocked;
  logic [NumPids-1:0] wb_poison;

  always_comb begin
    for (int pid = 0; pid < NumPids; pid++) begin
      wb_blocked[pid] = wb_wait_q[pid] && wb_busy_i[wb_slot_q[pid]]
          && wb_line_i[wb_slot_q[pid]] == line_q[pid];
      wb_poison[pid] = wb_wait_q[pid] && wb_poisoned_i[wb_slot_q[pid]]
          && wb_line_i[wb_slot_q[pid]] == line_q[pid];
    end
  end

  // Fetch issue, registered so the request holds still until taken
  logic                    fetch_valid_q;
  logic [    PidWidth-1:0] fetch_pid_q;
  logic [PidIndexBits-1:0] fetch_pointer_q;
  logic                    fetch_pick_valid;
  logic [PidIndexBits-1:0] fetch_pick_index;
  logic [      PidWidth:0] fetch_pick;
  logic                    fetch_load;

  sb_rr_pick #(
      .WIDTH(NumPids)
  ) u_fetch_pick (
      .bits_i (fetch_pend_q & ~wb_blocked & ~wb_poison),
      .start_i(fetch_pointer_q),
      .valid_o(fetch_pick_valid),
      .index_o(fetch_pick_index)
  );

  assign fetch_pick = {fetch_pick_valid, PidWidth'(fetch_pick_index)};
  assign fetch_load = fetch_pick[PidWidth] && (!fetch_valid_q || fetch_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q   <= 1'b0;
      fetch_pid_q     <= '0;
      fetch_pointer_q <= '0;
    end else begin
      if (fetch_load) begin
        fetch_valid_q   <= 1'b1;
        fetch_pid_q     <= fetch_pick[PidWidth-1:0];
        fetch_pointer_q <= pid_index(fetch_pick[PidWidth-1:0]) + 1'b1;
      end else if (fetch_ready_i) begin
        fetch_valid_q <= 1'b0;
      end
    end
  end

  assign fetch_valid_o = fetch_valid_q;
  assign fetch_pid_o   = fetch_pid_q;
  assign fetch_line_o  = line_q[pid_index(fetch_pid_q)];

  // Fill beats
  logic [PidIndexBits-1:0] beat_index;
  logic                    beat_last;
  logic                    fill_done;
  logic [AxiRespWidth-1:0] held_resp;
  logic [AxiRespWidth-1:0] fill_resp;
  logic                    fill_failed;

  // A fill keeps the response of its first failed beat
  assign beat_index  = pid_index(rbeat_pid_i);
  assign beat_last   = (LineBeats == 1) || beat_q[beat_index] == BeatBits'(LineBeats - 1);
  assign fill_done   = rbeat_valid_i && beat_last;
  assign held_resp   = fill_resp_q[beat_index];
  assign fill_resp   = axi_resp_error(held_resp) ? held_resp : rbeat_resp_i;
  assign fill_failed = axi_resp_error(fill_resp);

  // Failed fill event for the error record
  logic                    fill_err_valid_q;
  logic [AxiRespWidth-1:0] fill_err_resp_q;
  logic [ LineIdxBits-1:0] fill_err_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_err_valid_q <= 1'b0;
      fill_err_resp_q  <= AxiRespOkay;
      fill_err_line_q  <= '0;
    end else begin
      fill_err_valid_q <= fill_done && fill_failed;
      if (fill_done && fill_failed) begin
        fill_err_resp_q <= fill_resp;
        fill_err_line_q <= line_q[beat_index];
      end
    end
  end

  assign fill_err_valid_o = fill_err_valid_q;
  assign fill_err_resp_o  = fill_err_resp_q;
  assign fill_err_line_o  = fill_err_line_q;

  // Line RAM write of a write-unlock's line, below
  logic                    unlock_wr;

  // Poisoned write-back ends a waiting head, one a cycle, when no fill or
  // unlock completes in that cycle.
  logic                    poison_pick_valid;
  logic [PidIndexBits-1:0] poison_pick_index;
  logic [      PidWidth:0] poison_pick;
  logic                    poison_take;

  sb_first_one #(
      .WIDTH(NumPids)
  ) u_poison_pick (
      .bits_i (fetch_pend_q & wb_poison),
      .valid_o(poison_pick_valid),
      .index_o(poison_pick_index)
  );

  assign poison_pick = {poison_pick_valid, PidWidth'(poison_pick_index)};
  assign poison_take = poison_pick[PidWidth] && !fill_done && !unlock_wr;

  // Write-unlock release. The merged line is written to the head's line RAM
  // slot in a cycle with no fill beat, and the head then counts as filled. A
  // line that meets a beat waits in a two-entry stage, and the front end
  // grants an unlock only while the stage has room for every unlock in S1 to
  // S4. The chain of a line whose write-back has failed starts as poisoned,
  // because only the owner may reach the cached copy of such a line.
  localparam int unsigned StageDepth = 2;

  logic [StageDepth-1:0]               stage_valid_q;
  logic [StageDepth-1:0][PidWidth-1:0] stage_pid_q;
  logic [StageDepth-1:0][LineBits-1:0] stage_line_q;
  logic [StageDepth-1:0]               stage_poison_q;
  logic                                stage_pop;
  logic                                stage_push;
  logic [  PidWidth-1:0]               unlock_wr_pid;
  logic [  LineBits-1:0]               unlock_wr_line;
  logic                                unlock_wr_poison;

  assign unlock_wr        = !rbeat_valid_i && (stage_valid_q[0] || unlock_rel_valid_i);
  assign unlock_wr_pid    = stage_valid_q[0] ? stage_pid_q[0] : unlock_rel_pid_i;
  assign unlock_wr_line   = stage_valid_q[0] ? stage_line_q[0] : unlock_rel_line_i;
  assign unlock_wr_poison = stage_valid_q[0] ? stage_poison_q[0] : unlock_rel_poison_i;
  assign stage_pop        = !rbeat_valid_i && stage_valid_q[0];
  assign stage_push       = unlock_rel_valid_i && (rbeat_valid_i || stage_valid_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= '0;
      stage_poison_q <= '0;
    end else begin
      if (stage_pop) begin
        stage_valid_q  <= {1'b0, stage_valid_q[StageDepth-1:1]};
        stage_poison_q <= {1'b0, stage_poison_q[StageDepth-1:1]};
      end
      if (stage_push) begin
        if (stage_valid_q[1] || (stage_valid_q[0] && !stage_pop)) begin
          stage_valid_q[1]  <= 1'b1;
          stage_poison_q[1] <= unlock_rel_poison_i;
        end else begin
          stage_valid_q[0]  <= 1'b1;
          stage_poison_q[0] <= unlock_rel_poison_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_pop) begin
      stage_pid_q[0]  <= stage_pid_q[1];
      stage_line_q[0] <= stage_line_q[1];
    end
    if (stage_push) begin
      if (stage_valid_q[1] || (stage_valid_q[0] && !stage_pop)) begin
        stage_pid_q[1]  <= unlock_rel_pid_i;
        stage_line_q[1] <= unlock_rel_line_i;
      end else begin
        stage_pid_q[0]  <= unlock_rel_pid_i;
        stage_line_q[0] <= unlock_rel_line_i;
      end
    end
  end

  assign unlock_stage_free_o = 2'(StageDepth) - 2'(stage_valid_q[0]) - 2'(stage_valid_q[1]);

  // Completed heads
  logic                         ready_push;
  logic [         PidWidth-1:0] ready_push_pid;
  logic                         ready_pop;
  logic [         PidWidth-1:0] ready_pid;
  logic                         ready_empty;
  logic                         ready_full;
  logic [$clog2(NumPids+1)-1:0] ready_count;

  assign ready_push = fill_done || unlock_wr || poison_take;

  always_comb begin
    if (fill_done) begin
      ready_push_pid = rbeat_pid_i;
    end else if (unlock_wr) begin
      ready_push_pid = unlock_wr_pid;
    end else begin
      ready_push_pid = poison_pick[PidWidth-1:0];
    end
  end

  sb_fifo #(
      .DEPTH (NumPids),
      .data_t(logic [PidWidth-1:0])
  ) u_ready_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (ready_push),
      .push_data_i(ready_push_pid),
      .pop_i      (ready_pop),
      .pop_data_o (ready_pid),
      .empty_o    (ready_empty),
      .full_o     (ready_full),
      .count_o    (ready_count)
  );

  // Wake offer, registered. A head counts as in flight from its grant until
  // S3 decides, and an install while it waits in the offer register needs no
  // mark because its S3 comes later.
  logic                    wake_valid_q;
  logic [    PidWidth-1:0] wake_pid_q;
  logic [PidIndexBits-1:0] wake_pointer_q;
  logic                    wake_blocked;
  logic                    wake_pick_valid;
  logic [PidIndexBits-1:0] wake_pick_index;
  logic [      PidWidth:0] wake_pick;
  logic                    wake_load;

  logic [     NumPids-1:0] wake_offered;

  always_comb begin
    wake_offered = '0;
    if (wake_valid_q) wake_offered[pid_index(wake_pid_q)] = 1'b1;
  end

  // A head that parked again for want of a write-back slot is offered only
  // while one is free. When it waits in the offer register it is put back
  // as pending, so it never holds up heads that need no slot.
  assign wake_blocked = wake_valid_q && wake_wb_q[pid_index(wake_pid_q)] && !wb_free_i;

  sb_rr_pick #(
      .WIDTH(NumPids)
  ) u_wake_pick (
      .bits_i (parked_q & wake_pend_q & ~wake_flight_q & ~(wake_wb_q &{NumPids{!wb_free_i}})),
      .start_i(wake_pointer_q),
      .valid_o(wake_pick_valid),
      .index_o(wake_pick_index)
  );

  assign wake_pick = {wake_pick_valid, PidWidth'(wake_pick_index)};
  assign wake_load = wake_pick[PidWidth] && (!wake_valid_q || wake_ready_i || wake_blocked);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_valid_q   <= 1'b0;
      wake_pid_q     <= '0;
      wake_pointer_q <= '0;
    end else begin
      if (wake_load) begin
        wake_valid_q   <= 1'b1;
        wake_pid_q     <= wake_pick[PidWidth-1:0];
        wake_pointer_q <= pid_index(wake_pick[PidWidth-1:0]) + 1'b1;
      end else if (wake_ready_i) begin
        wake_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    wake_ctl_o      = ctl_q[pid_index(wake_pid_q)];
    wake_ctl_o.pid  = wake_pid_q;
    wake_ctl_o.wake = 1'b1;
  end

  assign wake_valid_o = wake_valid_q && !wake_blocked;
  assign wake_line_o  = line_q[pid_index(wake_pid_q)];

  // Release engine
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

  sb_release #(
      .CFG(CFG)
  ) u_release (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ready_valid_i     (!ready_empty),
      .ready_pid_i       (ready_pid),
      .ready_pop_o       (ready_pop),
      .has_next_i        (has_next_q),
      .next_pid_i        (next_q),
      .ctl_i             (ctl_q),
      .head_status_i     (head_status_q),
      .head_line_i       (line_q),
      .head_way_i        (way_q),
      .head_lock_i       (lock_chain_q),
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

  // Line RAM: fill beats, spilled responses, engine and drain reads
  logic                spill_rd_take;
  logic [PidWidth-1:0] spill_pid_q;

  assign spill_rd_ready_o = !engine_line_rd;
  assign spill_rd_take    = spill_rd_valid_i && spill_rd_ready_o;

  sb_line_ram #(
      .CFG(CFG)
  ) u_line_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(rbeat_valid_i),
      .beat_pid_i  (beat_index),
      .beat_index_i(beat_q[beat_index]),
      .beat_data_i (rbeat_data_i),
      .line_valid_i(spill_wr_valid || unlock_wr),
      .line_pid_i  (pid_index(unlock_wr ? unlock_wr_pid : spill_wr_pid)),
      .line_data_i (unlock_wr ? unlock_wr_line : spill_wr_data),
      .rd_valid_i  (engine_line_rd || spill_rd_take),
      .rd_pid_i    (pid_index(engine_line_rd ? engine_line_pid : spill_rd_pid_i)),
      .rd_data_o   (line_rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_pid_q <= '0;
    end else if (spill_rd_take) begin
      spill_pid_q <= spill_rd_pid_i;
    end
  end

  assign spill_rd_line_o   = line_rd_data;
  assign spill_rd_ctl_o    = ctl_q[pid_index(spill_pid_q)];
  assign spill_rd_status_o = rsp_status_q[pid_index(spill_pid_q)];

  // Payload RAM
  payload_t payload_wr_data;

  assign payload_wr_data.mask = cmd_mask_i;
  assign payload_wr_data.data = cmd_data_i;

  sb_ram_1r1w #(
      .DEPTH(NumPids),
      .WIDTH(PayloadBits)
  ) u_payload_ram (
      .clk_i    (clk_i),
      .wr_en_i  (cmd_new_entry && is_write(cmd_ctl_i.op)),
      .wr_addr_i(cmd_index),
      .wr_data_i(payload_wr_data),
      .rd_en_i  (payload_rd_valid),
      .rd_addr_i(pid_index(payload_rd_pid)),
      .rd_data_o(payload_rd_data)
  );

  // A hidden chain's close installs its line out of sight of later requests
  assign inst_hidden_o = hidden_q[pid_index(close_head)];

  // Installs of a set wake every head parked on it, including one parking
  // or in flight at that edge.
  logic [NumPids-1:0] set_wake;

  always_comb begin
    for (int pid = 0; pid < NumPids; pid++) begin
      set_wake[pid] = (close_valid && line_q[pid][SetBits-1:0] == inst_line_o[SetBits-1:0])
          || (unlock_wake_valid_i && line_q[pid][SetBits-1:0] == unlock_wake_set_i)
          || (mark_wake_valid_i && line_q[pid][SetBits-1:0] == mark_wake_set_i);
    end
  end

  logic park_wake;

  assign park_wake = (close_valid && cmd_line_i[SetBits-1:0] == inst_line_o[SetBits-1:0])
      || (mark_wake_valid_i && cmd_line_i[SetBits-1:0] == mark_wake_set_i);

  // PID return
  logic [NumPids-1:0] apply_clear;
  logic [NumPids-1:0] rsp_clear;
  logic [NumPids-1:0] close_clear;
  logic [NumPids-1:0] walk_keep;

  always_comb begin
    walk_keep = '0;
    if (keep_valid) walk_keep[pid_index(keep_pid)] = 1'b1;
  end

  always_comb begin
    apply_clear = '0;
    rsp_clear   = '0;
    close_clear = '0;
    if (applied_valid) begin
      apply_clear[pid_index(applied_pid)] = 1'b1;
      if (applied_done) rsp_clear[pid_index(applied_pid)] = 1'b1;
    end
    if (spill_done_i) rsp_clear[pid_index(spill_done_pid_i)] = 1'b1;
    if (rsp_done_valid) rsp_clear[pid_index(rsp_done_pid)] = 1'b1;
    if (close_valid) close_clear[pid_index(close_head)] = 1'b1;
  end

  assign free_mask_o = busy_q & ~(apply_pend_q & ~apply_clear) & ~(rsp_pend_q & ~rsp_clear)
      & ~(cam_q & ~close_clear) & ~walk_keep;

  // Entry updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= '0;
      cam_q         <= '0;
      parked_q      <= '0;
      wake_pend_q   <= '0;
      wake_flight_q <= '0;
      wake_wb_q     <= '0;
      fetch_pend_q  <= '0;
      fetched_q     <= '0;
      wb_wait_q     <= '0;
      fill_resp_q   <= '0;
      apply_pend_q  <= '0;
      rsp_pend_q    <= '0;
      has_next_q    <= '0;
      lock_chain_q  <= '0;
      beat_q        <= '0;
    end else begin
      busy_q       <= busy_q & ~free_mask_o;
      apply_pend_q <= apply_pend_q & ~apply_clear;
      rsp_pend_q   <= rsp_pend_q & ~rsp_clear;
      cam_q        <= cam_q & ~close_clear;
      wake_pend_q  <= wake_pend_q | (parked_q & ~wake_offered & set_wake);
      wake_wb_q    <= wake_wb_q & ~set_wake;

      // Fill beats and completion
      if (rbeat_valid_i) begin
        if (beat_last) begin
          beat_q[beat_index]      <= '0;
          fill_resp_q[beat_index] <= AxiRespOkay;
          fetched_q[beat_index]   <= 1'b0;
        end else begin
          beat_q[beat_index]      <= beat_q[beat_index] + 1'b1;
          fill_resp_q[beat_index] <= fill_resp;
        end
      end

      // Fetch taken into the issue register
      if (fetch_load) begin
        fetch_pend_q[pid_index(fetch_pick[PidWidth-1:0])] <= 1'b0;
        fetched_q[pid_index(fetch_pick[PidWidth-1:0])]    <= 1'b1;
      end
      if (poison_take) fetch_pend_q[pid_index(poison_pick[PidWidth-1:0])] <= 1'b0;

      // Wake offer taken
      if (wake_load && wake_blocked) wake_pend_q[pid_index(wake_pid_q)] <= 1'b1;
      if (wake_load) wake_pend_q[pid_index(wake_pick[PidWidth-1:0])] <= 1'b0;
      if (wake_valid_o && wake_ready_i) wake_flight_q[pid_index(wake_pid_q)] <= 1'b1;

      // Commands from S3
      if (cmd_new_entry) begin
        busy_q[cmd_index] <= 1'b1;
        apply_pend_q[cmd_index] <= 1'b1;
        rsp_pend_q[cmd_index] <= cmd_ctl_i.op != OP_PREFETCH;
        has_next_q[cmd_index] <= 1'b0;
        lock_chain_q[cmd_index] <= cmd_i == CMD_LOCK;
        cam_q[cmd_index] <= cmd_new_head;
        parked_q[cmd_index] <= cmd_i == CMD_PARK;
        wake_flight_q[cmd_index] <= 1'b0;
        wake_wb_q[cmd_index] <= 1'b0;
        wake_pend_q[cmd_index] <= cmd_i == CMD_PARK && park_wake;
        fetch_pend_q[cmd_index] <= cmd_i == CMD_MISS;
        wb_wait_q[cmd_index] <= cmd_i == CMD_MISS && cmd_wb_wait_i;
        fill_resp_q[cmd_index] <= AxiRespOkay;
        beat_q[cmd_index] <= '0;
      end
      if (cmd_append) has_next_q[cmd_tail_index] <= 1'b1;

      // Chain behind a lock taken by a walk
      if (link_valid) has_next_q[pid_index(link_from)] <= 1'b1;
      if (cut_valid) has_next_q[pid_index(cut_pid)] <= 1'b0;
      if (relink_valid) begin
        cam_q[pid_index(relink_head)]        <= 1'b1;
        lock_chain_q[pid_index(relink_head)] <= 1'b1;
      end
      if (cmd_unpark) begin
        parked_q[cmd_index]      <= 1'b0;
        wake_flight_q[cmd_index] <= 1'b0;
        wake_pend_q[cmd_index]   <= 1'b0;
        wake_wb_q[cmd_index]     <= 1'b0;
        fetch_pend_q[cmd_index]  <= 1'b1;
        wb_wait_q[cmd_index]     <= cmd_wb_wait_i;
      end
      if (cmd_repark) begin
        wake_flight_q[cmd_index] <= 1'b0;
        wake_pend_q[cmd_index] <= wake_pend_q[cmd_index] || cmd_keep_wake_i || set_wake[cmd_index];
        wake_wb_q[cmd_index] <= cmd_keep_wake_i && !set_wake[cmd_index];
      end
    end
  end

  // Entry payloads need no reset because each is written when its PID is taken
  always_ff @(posedge clk_i) begin
    if (cmd_new_entry) begin
      ctl_q[cmd_index]         <= cmd_ctl_i;
      line_q[cmd_index]        <= cmd_line_i;
      tail_q[cmd_index]        <= cmd_pid_i;
      head_status_q[cmd_index] <= ST_OK;
    end
    if ((cmd_i == CMD_MISS || cmd_i == CMD_LOCK) && cmd_new_head) way_q[cmd_index] <= cmd_way_i;
    if (cmd_new_head || cmd_unpark) wb_slot_q[cmd_index] <= cmd_wb_slot_i;
    if (cmd_unpark) way_q[cmd_index] <= cmd_way_i;
    if (cmd_append) begin
      next_q[cmd_tail_index] <= cmd_pid_i;
      tail_q[cmd_head_index] <= cmd_pid_i;
    end
    if (link_valid) next_q[pid_index(link_from)] <= link_to;
    if (relink_valid) begin
      tail_q[pid_index(relink_head)] <= relink_tail;
      way_q[pid_index(relink_head)]  <= way_q[pid_index(close_head)];
    end
    if (fill_done) head_status_q[beat_index] <= fill_failed ? ST_HOST_ERR : ST_OK;
    if (poison_take) head_status_q[pid_index(poison_pick[PidWidth-1:0])] <= ST_POISONED;
    if (unlock_wr)
      head_status_q[pid_index(unlock_wr_pid)] <= unlock_wr_poison ? ST_POISONED : ST_OK;
    if (applied_valid) rsp_status_q[pid_index(applied_pid)] <= applied_status;
  end

  // Table invariants
`ifndef SYNTHESIS
  function automatic logic [NumPids-1:0] line_match(logic [LineIdxBits-1:0] line);
    logic [NumPids-1:0] match;
    for (int pid = 0; pid < NumPids; pid++) match[pid] = line_q[pid] == line;
    return match;
  endfunction

  a_new_pid_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_new_entry |-> !busy_q[cmd_index]);
  a_ready_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_push |-> !ready_full && 32'(ready_count) < NumPids);
  a_one_head_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lookup_match));
  a_new_head_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_new_head |-> (cam_q & line_match(
      cmd_line_i
  )) == '0);
  a_append_open_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_append |-> cam_q[cmd_head_index] && !has_next_q[cmd_tail_index]);
  a_wake_cmd_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_unpark || cmd_repark |-> parked_q[cmd_index] && wake_flight_q[cmd_index]);
  a_beat_on_fetched_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rbeat_valid_i |-> cam_q[beat_index] && fetched_q[beat_index] && !fetch_pend_q[beat_index]);
  a_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_valid_o && !fetch_ready_i |=> fetch_valid_o && $stable(
      fetch_pid_o
  ));
  a_free_only_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_mask_o & ~busy_q) == '0);
  a_close_open_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_valid |-> cam_q[pid_index(
      close_head
  )] && !parked_q[pid_index(
      close_head
  )]);
  a_apply_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) applied_valid |-> apply_pend_q[pid_index(
      applied_pid
  )]);
  a_beat_pid_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rbeat_valid_i |-> 32'(rbeat_pid_i) < NumPids);
  a_spill_pid_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spill_wr_valid || spill_rd_take |-> 32'(spill_wr_valid ? spill_wr_pid : spill_rd_pid_i) < NumPids);
  a_fill_err_is_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_err_valid_o |-> axi_resp_error(
      fill_err_resp_o
  ));
  a_unlock_stage_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_push |-> !stage_valid_q[1] || stage_pop);
  a_unlock_rel_lock_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unlock_rel_valid_i |-> cam_q[pid_index(
      unlock_rel_pid_i
  )] && lock_chain_q[pid_index(
      unlock_rel_pid_i
  )] && !parked_q[pid_index(
      unlock_rel_pid_i
  )] && !fetch_pend_q[pid_index(
      unlock_rel_pid_i
  )] && !fetched_q[pid_index(
      unlock_rel_pid_i
  )]);
  a_relink_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      relink_valid |-> close_valid && relink_head != close_head
      && apply_pend_q[pid_index(
      relink_head
  )] && !has_next_q[pid_index(
      relink_tail
  )]);
  a_link_apart_from_append :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_append && (link_valid || cut_valid)
      |-> cmd_tail_index != pid_index(
      link_valid ? link_from : cut_pid
  ));
  a_rsp_done_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_done_valid |-> rsp_pend_q[pid_index(
      rsp_done_pid
  )] && !apply_pend_q[pid_index(
      rsp_done_pid
  )]);
  a_spill_done_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spill_done_i |-> rsp_pend_q[pid_index(
      spill_done_pid_i
  )] && !apply_pend_q[pid_index(
      spill_done_pid_i
  )]);

  for (genvar pid = 0; pid < NumPids; pid++) begin : g_chain_checks
    a_chained_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        apply_pend_q[pid] && has_next_q[pid] |-> busy_q[pid_index(
        next_q[pid]
    )] && apply_pend_q[pid_index(
        next_q[pid]
    )]);
    a_head_has_tail :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cam_q[pid] |-> busy_q[pid] && busy_q[pid_index(
        tail_q[pid]
    )]);
  end
`endif

  // Chain proofs, the same properties and invariants as the formal harness
`ifndef SYNTHESIS
  function automatic logic pid_in_range(logic [PidWidth-1:0] pid);
    return 32'(pid) < NumPids;
  endfunction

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
      owed_q           <= (owed_q & ~apply_clear) | new_pid;
      if (spill_rd_take) begin
        spilled_q[pid_index(spill_rd_pid_i)] <= 1'b0;
        drained_q[pid_index(spill_rd_pid_i)] <= 1'b1;
      end
      if (spill_wr_valid) spilled_q[pid_index(spill_wr_pid)] <= 1'b1;
      if (spill_done_i) drained_q[pid_index(spill_done_pid_i)] <= 1'b0;
      if (unlock_rel_valid_i) locked_q[pid_index(unlock_rel_pid_i)] <= 1'b0;
      if (cmd_new_head) locked_q[cmd_index] <= cmd_i == CMD_LOCK;
      if (relink_valid) locked_q[pid_index(relink_head)] <= 1'b1;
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
      if (32'(k) >= 32'(u_ready_queue.count_q)) break;
      slot  = u_ready_queue.read_ptr_q + PidIndexBits'(k);
      entry = u_ready_queue.storage_q[slot];
      if (!pid_in_range(entry)) ready_ranged = 1'b0;
      if (in_ready[pid_index(entry)]) ready_distinct = 1'b0;
      in_ready[pid_index(entry)] = 1'b1;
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
      follow[pid] = has_next_q[pid] &&
          (apply_pend_q[pid] || (walk_hold && pid_index(walk_last) == PidIndexBits'(pid)));
      at_stage[pid] = (stage_valid_q[0] && pid_index(stage_pid_q[0]) == PidIndexBits'(pid)) ||
          (stage_valid_q[1] && pid_index(stage_pid_q[1]) == PidIndexBits'(pid));
      at_squash[pid] = squash_valid && pid_index(squash_pid) == PidIndexBits'(pid);
      at_first[pid] = walk_first && pid_index(walk_pid) == PidIndexBits'(pid);
      at_walked[pid] = walk_on && pid_index(walk_head) == PidIndexBits'(pid);
      held_answer[pid] = (lock_pend && pid_index(lock_pid) == PidIndexBits'(pid)) ||
          (late_valid && pid_index(late_pid) == PidIndexBits'(pid));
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
      if (!cam_q[head]) continue;
      if (!at_walked[head]) current = PidIndexBits'(head);
      else if (walk_merge) current = pid_index(walk_pid);
      else current = pid_index(walk_last);
      on_some_chain[current] = 1'b1;
      if (line_q[current] != line_q[head]) chain_one_line[head] = 1'b0;
      for (int step = 1; step < NumPids; step++) begin
        if (current == pid_index(tail_q[head]) || !follow[current]) break;
        current = pid_index(next_q[current]);
        on_some_chain[current] = 1'b1;
        if (line_q[current] != line_q[head]) chain_one_line[head] = 1'b0;
      end
      chain_reaches_tail[head] = current == pid_index(tail_q[head]);
    end
  end

  always_comb begin
    logic [PidIndexBits-1:0] current;
    current           = pid_index(kept_first);
    on_kept           = '0;
    kept_reaches_tail = 1'b1;
    kept_one_line     = 1'b1;
    if (kept_valid) begin
      on_kept[current] = 1'b1;
      for (int step = 1; step < NumPids; step++) begin
        if (current == pid_index(kept_tail) || !follow[current]) break;
        current = pid_index(next_q[current]);
        on_kept[current] = 1'b1;
      end
      kept_reaches_tail = current == pid_index(kept_tail);
      for (int pid = 0; pid < NumPids; pid++) begin
        if (on_kept[pid] && line_q[pid] != line_q[pid_index(walk_head)]) kept_one_line = 1'b0;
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
      target = pid_index(next_q[pid]);
      if (follow[pid]) begin
        if (linked_into[target]) linked_twice[target] = 1'b1;
        linked_into[target] = 1'b1;
      end
      if (apply_pend_q[pid] && has_next_q[pid]) begin
        if (pending_into[target]) pending_twice[target] = 1'b1;
        pending_into[target] = 1'b1;
      end
    end
    for (int pid = 0; pid < NumPids; pid++) begin
      current = PidIndexBits'(pid);
      for (int step = 0; step < NumPids; step++) begin
        if (!(apply_pend_q[current] && has_next_q[current])) break;
        current = pid_index(next_q[current]);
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
      if (cam_q[pid] && line_q[pid] == cmd_line_i) cmd_line_open = 1'b1;
    end
  end

  always_comb begin
    head_shares_line = '0;
    for (int first = 0; first < NumPids; first++) begin
      if (!cam_q[first]) continue;
      for (int second = first + 1; second < NumPids; second++) begin
        if (cam_q[second] && line_q[first] == line_q[second]) head_shares_line[first] = 1'b1;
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
  logic [PidIndexBits-1:0]                   wake_index;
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
    fetch_pid_q,
    wake_pid_q,
    lock_pid,
    late_pid,
    kept_first,
    kept_tail
  };

  always_comb begin
    registers_in_range = 1'b1;
    for (int position = 0; position < 10; position++) begin
      if (!pid_in_range(register_pids[position])) registers_in_range = 1'b0;
    end
  end

  assign walk_index = pid_index(walk_pid);
  assign head_index = pid_index(walk_head);
  assign last_index = pid_index(walk_last);
  assign lock_index = pid_index(lock_pid);
  assign late_index = pid_index(late_pid);
  assign kept_tail_index = pid_index(kept_tail);
  assign fetch_index = pid_index(fetch_pid_q);
  assign wake_index = pid_index(wake_pid_q);
  assign applied_index = pid_index(applied_pid);
  assign spill_read_index = pid_index(spill_rd_pid_i);
  assign spill_done_index = pid_index(spill_done_pid_i);
  assign unlock_index = pid_index(unlock_rel_pid_i);
  assign hide_index = pid_index(hide_pid_i);

  always_comb begin
    for (int pid = 0; pid < NumPids; pid++) begin
      next_index[pid]    = pid_index(next_q[pid]);
      tail_index[pid]    = pid_index(tail_q[pid]);
      next_in_range[pid] = pid_in_range(next_q[pid]);
      tail_in_range[pid] = pid_in_range(tail_q[pid]);
    end
  end

  // Release engine registers
  a_registers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) registers_in_range);
  a_squash_during_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) squash_valid |-> walk_on);
  a_walk_merge_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_merge |-> busy_q[walk_index] && apply_pend_q[walk_index] && !cam_q[walk_index]);
  a_walk_hold_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_hold |-> busy_q[last_index]
      && (!apply_pend_q[last_index] || (kept_valid && last_index == kept_tail_index))
      && (!cam_q[last_index] || last_index == head_index));

  // Lock walk: the taken lock, its held answer and the kept entries
  a_lock_walk_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      owner_valid == lock_pend && (!owner_valid || walk_on) && (!kept_valid || owner_valid));
  a_lock_answer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_pend |-> busy_q[lock_index] && !apply_pend_q[lock_index] && rsp_pend_q[lock_index]
      && (!cam_q[lock_index] || lock_index == head_index));
  a_late_answer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      late_valid |-> !owner_valid && busy_q[late_index] && !apply_pend_q[late_index]
      && rsp_pend_q[late_index] && !cam_q[late_index]);
  a_kept_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kept_valid |-> kept_reaches_tail && kept_one_line && (on_kept & ~(busy_q & apply_pend_q & ~cam_q)) == '0
      && !(walk_merge && on_kept[walk_index]));
  a_kept_tail_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kept_valid && has_next_q[kept_tail_index] |-> (walk_merge && next_index[kept_tail_index]
      == walk_index) || (walk_hold && last_index == kept_tail_index));

  if (!CFG.lock_en) begin : g_no_lock_walk
    a_no_lock_walk :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage_valid_q == '0 && !owner_valid && !kept_valid && !late_valid
        && lock_chain_q == '0 && locked_q == '0);
  end

  // Ready queue, unlock stage, fetch issue and wake offer
  a_ready_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_ranged && ready_distinct && 32'(u_ready_queue.count_q) <= NumPids
      && u_ready_queue.write_ptr_q
      == PidIndexBits'(u_ready_queue.read_ptr_q + u_ready_queue.count_q));
  a_stage_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!stage_valid_q[1] || stage_valid_q[0]) && (!stage_valid_q[0] || pid_in_range(
      stage_pid_q[0]
  )) && (!stage_valid_q[1] || (pid_in_range(
      stage_pid_q[1]
  ) && stage_pid_q[1] != stage_pid_q[0])));
  a_fetch_issue_fetched :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_valid_q |-> fetched_q[fetch_index]);
  a_wake_offer_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_valid_q |-> parked_q[wake_index] && !wake_flight_q[wake_index] && !wake_pend_q[wake_index]);
  a_wake_flight_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wake_flight_q & ~parked_q) == '0);

  // Pool as the table sees it
  a_pid_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (model_free_q & model_returned_q) == '0 && (model_free_q & busy_q) == '0
      && (model_returned_q & busy_q) == '0 && (model_free_q | model_returned_q | busy_q) == '1);
  a_head_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cam_q & ~close_clear & free_mask_o) == '0 && (cam_q & ~busy_q) == '0);

  // What the formal harness assumes of S3, the host, the router and the unlock
  a_new_pid_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_new_entry |-> model_free_q[cmd_index]);
  a_beat_after_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rbeat_valid_i && fetch_valid_q |-> fetch_index != beat_index);
  a_spill_read_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spill_rd_take |-> spilled_q[spill_read_index]);
  a_spill_done_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spill_done_i |-> drained_q[spill_done_index]);
  a_unlock_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unlock_rel_valid_i |-> pid_in_range(
      unlock_rel_pid_i
  ) && locked_q[unlock_index]);
  // A hidden head still holds the line, so no new head opens beside it
  a_new_head_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_new_head |-> !cmd_line_open);
  a_hide_visible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hide_valid_i |-> cam_q[hide_index] && !hidden_q[hide_index]
      && !(cmd_valid_i && cmd_i != CMD_MISS));
  // A chain behind a lock may be hidden once its unlock has left S3, since
  // its way is then fill-pending like a fetch's, and the unlock at S4 names
  // its PID without a lookup. Hidden earlier, the unlock would miss it in
  // the CAM and never release it.
  a_hide_pending_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hide_valid_i |-> !parked_q[hide_index]
      && (!locked_q[hide_index] || (unlock_rel_valid_i && unlock_index == hide_index)));
  // Only the bind's miss names a line other than the one S3 looks up
  a_cmd_on_lookup_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_i != CMD_MISS |-> cmd_line_i == lookup_line_i);

  for (genvar pid = 0; pid < NumPids; pid++) begin : g_chain_proofs
    // Entry flags and head states
    a_flags_in_use :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cam_q[pid] || apply_pend_q[pid] || rsp_pend_q[pid] |-> busy_q[pid]);
    a_owed_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q[pid] == apply_pend_q[pid]);
    a_head_one_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cam_q[pid] |-> $onehot(
        {parked_q[pid], fetch_pend_q[pid], fetched_q[pid], locked_q[pid], at_stage[pid],
        in_ready[pid], at_squash[pid], at_first[pid], at_walked[pid]}
    ) && apply_pend_q[pid] == !at_walked[pid] && tail_in_range[pid] &&
        (!(locked_q[pid] || at_stage[pid]) || lock_chain_q[pid]));
    a_merge_no_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !cam_q[pid] |-> {parked_q[pid], fetch_pend_q[pid], fetched_q[pid], locked_q[pid],
        at_stage[pid], in_ready[pid], at_squash[pid], at_first[pid], at_walked[pid],
        wake_flight_q[pid]} == '0);
    a_beats_after_ar :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        beat_q[pid] != '0 |-> fetched_q[pid] && !(fetch_valid_q && fetch_index == PidIndexBits'(pid)));
    a_response_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        apply_pend_q[pid] |-> rsp_pend_q[pid] == (ctl_q[pid].op != OP_PREFETCH));
    a_spill_waits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(spilled_q[pid] && drained_q[pid])
        && (!(spilled_q[pid] || drained_q[pid])
            || (busy_q[pid] && rsp_pend_q[pid] && !apply_pend_q[pid] && !held_answer[pid]))
        && (!(rsp_pend_q[pid] && !apply_pend_q[pid]) || spilled_q[pid] || drained_q[pid]
            || held_answer[pid]));

    // Links and chains
    a_follow_open_merge :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        follow[pid] |-> next_in_range[pid] && busy_q[next_index[pid]]
        && apply_pend_q[next_index[pid]] && !cam_q[next_index[pid]]
        && (!(walk_merge && next_index[pid] == walk_index)
            || (kept_valid && kept_tail_index == PidIndexBits'(pid)))
        && !(kept_valid && next_index[pid] == pid_index(
        kept_first
    )));
    a_one_follow_in :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !linked_twice[pid]);
    a_one_pending_in :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !pending_twice[pid]);
    a_no_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !on_cycle[pid]);
    a_tail_open :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cam_q[pid] |-> busy_q[tail_index[pid]] && !has_next_q[tail_index[pid]]);
    a_chain_to_tail :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cam_q[pid] |-> chain_reaches_tail[pid] && chain_one_line[pid]);
    a_merge_on_chain :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        busy_q[pid] && apply_pend_q[pid] && !cam_q[pid] |-> on_some_chain[pid] || on_kept[pid]);
    a_line_one_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !head_shares_line[pid]);

    // Release of owed entries
    a_owed_in_table :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owed_q[pid] |-> busy_q[pid] && apply_pend_q[pid]);
    a_owed_merge_linked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owed_q[pid] && !cam_q[pid] |-> linked_into[pid]
        || (walk_merge && walk_index == PidIndexBits'(pid))
        || (kept_valid && pid_index(
        kept_first
    ) == PidIndexBits'(pid)));
    a_owed_head_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owed_q[pid] && cam_q[pid] |-> parked_q[pid] || fetch_pend_q[pid] || fetched_q[pid]
        || locked_q[pid] || at_stage[pid] || in_ready[pid] || at_squash[pid] || at_first[pid]);
  end

  a_release_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) applied_valid |-> owed_q[applied_index]);
`endif

endmodule
