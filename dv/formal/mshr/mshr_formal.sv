// Outstanding manager and PID pool at 4 PIDs, inputs free but legal.
// LOCKS builds the QPC lock walk and drives lock chains and unlocks.
module mshr_formal
  import sb_pkg::*;
#(
`ifdef LOCKS
    localparam bit Locks = 1'b1,
`else
    localparam bit Locks = 1'b0,
`endif
    localparam cfg_t CFG = '{
        ctx: CTX_CQC,
        sets: 2,
        ways: 2,
        line_bytes: 128,
        entry_bytes: 128,
        pids: 4,
        retry_depth: 2,
        wb_slots: 2,
        rsp_fifo_depth: 2,
        dwq_depth: 2,
        lock_en: Locks
    },
    localparam int unsigned NumPids = CFG.pids,
    localparam int unsigned LineBits = CFG.line_bytes * 8,
    localparam int unsigned LineBytes = CFG.line_bytes,
    localparam int unsigned LineIdxBits = line_index_bits(CFG),
    localparam int unsigned WayBits = $clog2(CFG.ways),
    localparam int unsigned SlotBits = $clog2(CFG.wb_slots),
    localparam int unsigned PidIndexBits = $clog2(NumPids),
    // Lines drawn from 8 values (2 sets x 4 tags); the MSHR only compares
    // lines and takes their set bits
    localparam int unsigned LineSel = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // S3 line and the maintenance hide of its chain
    input logic [     LineSel-1:0] s3_line_i,
    input logic                    hide_valid_i,

    // S3 command, or the bind of a claimed retry head
    input logic                    cmd_valid_i,
    input logic [             2:0] cmd_i,
    input logic [    PidWidth-1:0] cmd_pid_i,
    input logic [    PidWidth-1:0] cmd_head_i,
    input logic [     LineSel-1:0] cmd_line_i,
    input logic [     WayBits-1:0] cmd_way_i,
    input logic [$bits(ctl_t)-1:0] cmd_ctl_i,
    input logic                    cmd_wb_wait_i,
    input logic [    SlotBits-1:0] cmd_wb_slot_i,
    input logic                    cmd_keep_wake_i,
    input logic                    cmd_keep_hold_i,
    input logic [    LineBits-1:0] cmd_data_i,
    input logic [   LineBytes-1:0] cmd_mask_i,

    // Pipeline, write-back buffer, host
    input logic                    inst_ready_i,
    input logic [CFG.wb_slots-1:0] wb_busy_i,
    input logic [CFG.wb_slots-1:0] wb_poisoned_i,
    input logic                    wb_free_i,
    input logic                    wb_alloc_valid_i,
    input logic [    SlotBits-1:0] wb_alloc_slot_i,
    input logic [     LineSel-1:0] wb_alloc_line_i,
    input logic                    fetch_ready_i,
    input logic                    rbeat_valid_i,
    input logic [    PidWidth-1:0] rbeat_pid_i,
    input logic [AxiDataWidth-1:0] rbeat_data_i,
    input logic [AxiRespWidth-1:0] rbeat_resp_i,

    // Router, front end
    input logic                rel_accept_i,
    input logic                spill_rd_valid_i,
    input logic [PidWidth-1:0] spill_rd_pid_i,
    input logic                spill_done_i,
    input logic [PidWidth-1:0] spill_done_pid_i,
    input logic                wake_ready_i,

    // Lock walk and unlock release
    input logic                  unlock_rel_valid_i,
    input logic [PidWidth-1:0]   unlock_rel_pid_i,
    input logic                  unlock_rel_poison_i,
    input logic [NumClients-1:0] own_wait_i,
    input logic [NumClients-1:0] own_hold_i,
    input logic                  unlock_wake_valid_i,
    input logic                  unlock_wake_set_i,
    input logic                  mark_wake_valid_i,
    input logic                  mark_wake_set_i
);

  // DUT
  mshr_cmd_e                   cmd;
  ctl_t                        cmd_ctl;
  logic                        lookup_hit;
  logic      [   PidWidth-1:0] lookup_pid;
  logic                        lookup_parked;
  logic                        inst_valid;
  logic                        fetch_valid;
  logic      [   PidWidth-1:0] fetch_pid;
  logic                        rel_valid;
  logic      [   PidWidth-1:0] rel_pid;
  logic                        spill_rd_ready;
  logic                        wake_valid;
  ctl_t                        wake_ctl;
  logic      [    NumPids-1:0] free_mask;
  logic                        alloc;
  logic      [   PidWidth-1:0] pool_pid;
  logic                        pool_avail;

  logic [LineIdxBits-1:0] s3_line;
  logic [LineIdxBits-1:0] cmd_line;
  logic [LineIdxBits-1:0] wb_alloc_line;

  assign s3_line       = LineIdxBits'(s3_line_i);
  assign cmd_line      = LineIdxBits'(cmd_line_i);
  assign wb_alloc_line = LineIdxBits'(wb_alloc_line_i);

  assign cmd     = mshr_cmd_e'(cmd_i);
  assign cmd_ctl = ctl_t'(cmd_ctl_i);

  // S3 and the bind take the pool's PID with every new entry
  assign alloc   = cmd_valid_i && cmd inside {CMD_MISS, CMD_PARK, CMD_APPEND, CMD_LOCK};

  // Payload written for the write entries alone
  logic pay_wr_valid;

  assign pay_wr_valid = alloc && is_write(cmd_ctl.op);

  sb_pid_pool #(
      .CFG(CFG)
  ) u_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (alloc),
      .pid_o          (pool_pid),
      .avail_o        (pool_avail),
      .free_count_o   (),
      .pid_reserve_i  (8'd0),
      .above_reserve_o(),
      .free_mask_i    (free_mask)
  );

  // S3 looks up its own line, which a bind in the same cycle does not share
  sb_mshr #(
      .CFG(CFG)
  ) u_mshr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_line_i    (s3_line),
      .lookup_hit_o     (lookup_hit),
      .lookup_pid_o     (lookup_pid),
      .lookup_parked_o  (lookup_parked),
      .lookup_hidden_o  (),
      .hide_valid_i     (hide_valid_i),
      .hide_pid_i       (lookup_pid),
      .inst_hidden_o    (),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_i            (cmd),
      .cmd_pid_i        (cmd_pid_i),
      .cmd_head_i       (cmd_head_i),
      .cmd_line_i       (cmd_line),
      .cmd_way_i        (cmd_way_i),
      .cmd_ctl_i        (cmd_ctl),
      .cmd_wb_wait_i    (cmd_wb_wait_i),
      .cmd_wb_slot_i    (cmd_wb_slot_i),
      .cmd_keep_wake_i  (cmd_keep_wake_i),
      .cmd_keep_hold_i  (cmd_keep_hold_i),
      .cmd_wait_ways_i  ('1),
      .cmd_data_i       (cmd_data_i),
      .cmd_mask_i       (cmd_mask_i),
      .pay_wr_valid_i   (pay_wr_valid),
      .pay_wr_pid_i     (cmd_pid_i),
      .inst_valid_o     (inst_valid),
      .inst_ready_i     (inst_ready_i),
      .inst_line_o      (),
      .inst_way_o       (),
      .inst_dirty_o     (),
      .inst_fail_o      (),
      .inst_lock_o      (),
      .inst_owner_o     (),
      .inst_data_o      (),
      .inst_hold_o      (),
      .hold_query_valid_i(1'b0),
      .hold_query_pid_i ('0),
      .hold_s3_valid_o  (),
      .hold_s3_way_o    (),
      .unlock_rel_valid_i(unlock_rel_valid_i),
      .unlock_rel_pid_i (unlock_rel_pid_i),
      .unlock_rel_line_i('0),
      .unlock_rel_poison_i(unlock_rel_poison_i),
      .unlock_stage_free_o(),
      .own_wait_i       (own_wait_i),
      .own_hold_i       (own_hold_i),
      .unlock_wake_valid_i(unlock_wake_valid_i),
      .unlock_wake_set_i(unlock_wake_set_i),
      .mark_wake_valid_i(mark_wake_valid_i),
      .mark_wake_set_i  (mark_wake_set_i),
      .wb_busy_i        (wb_busy_i),
      .wb_poisoned_i    (wb_poisoned_i),
      .wb_free_i        (wb_free_i),
      .wb_alloc_valid_i (wb_alloc_valid_i),
      .wb_alloc_slot_i  (wb_alloc_slot_i),
      .wb_alloc_line_i  (wb_alloc_line),
      .fetch_valid_o    (fetch_valid),
      .fetch_ready_i    (fetch_ready_i),
      .fetch_pid_o      (fetch_pid),
      .fetch_line_o     (),
      .rbeat_valid_i    (rbeat_valid_i),
      .rbeat_pid_i      (rbeat_pid_i),
      .rbeat_data_i     (rbeat_data_i),
      .rbeat_resp_i     (rbeat_resp_i),
      .fill_err_valid_o (),
      .fill_err_resp_o  (),
      .fill_err_line_o  (),
      .rel_valid_o      (rel_valid),
      .rel_requester_o  (),
      .rel_pid_o        (rel_pid),
      .rel_ctl_o        (),
      .rel_status_o     (),
      .rel_line_o       (),
      .rel_accept_i     (rel_accept_i),
      .spill_rd_valid_i (spill_rd_valid_i),
      .spill_rd_ready_o (spill_rd_ready),
      .spill_rd_pid_i   (spill_rd_pid_i),
      .spill_rd_line_o  (),
      .spill_rd_ctl_o   (),
      .spill_rd_status_o(),
      .spill_done_i     (spill_done_i),
      .spill_done_pid_i (spill_done_pid_i),
      .wake_valid_o     (wake_valid),
      .wake_ready_i     (wake_ready_i),
      .wake_ctl_o       (wake_ctl),
      .wake_line_o      (),
      .free_mask_o      (free_mask)
  );

  // Internal state under check
  logic [NumPids-1:0]                  busy;
  logic [NumPids-1:0]                  cam;
  logic [NumPids-1:0]                  apply_pend;
  logic [NumPids-1:0]                  rsp_pend;
  logic [NumPids-1:0]                  parked;
  logic [NumPids-1:0]                  fetch_pend;
  logic [NumPids-1:0]                  fetched;
  logic [NumPids-1:0]                  wake_flight;
  logic [NumPids-1:0]                  has_next;
  logic [NumPids-1:0][PidWidth-1:0]    next;
  logic [NumPids-1:0][PidWidth-1:0]    tail;
  logic [NumPids-1:0][LineIdxBits-1:0] line;
  logic [NumPids-1:0]                  prefetch;
  logic [NumPids-1:0]                  pool_free;
  logic [NumPids-1:0]                  pool_ret;
  logic                                close_valid;
  logic [PidWidth-1:0]                 close_head;
  logic                                applied_valid;
  logic [PidWidth-1:0]                 applied_pid;
  logic                                hold;
  logic [PidWidth-1:0]                 last;
  logic [PidWidth-1:0]                 chain_head;
  logic                                w1_valid;
  logic                                w1_first;
  logic [PidWidth-1:0]                 w1_pid;
  logic                                squash_valid;
  logic [PidWidth-1:0]                 squash_pid;
  logic [NumPids-1:0]                  lock_chain;
  logic                                owner_valid;
  logic                                lock_pend;
  logic [PidWidth-1:0]                 lock_pid;
  logic                                kept_valid;
  logic [PidWidth-1:0]                 kept_first;
  logic [PidWidth-1:0]                 kept_tail;
  logic                                late_valid;
  logic [PidWidth-1:0]                 late_pid;
  logic [1:0]                          stage_valid;
  logic [1:0][PidWidth-1:0]            stage_pid;

  assign busy          = u_mshr.u_table.busy_q;
  assign cam           = u_mshr.u_table.cam_q;
  assign apply_pend    = u_mshr.u_table.apply_pend_q;
  assign rsp_pend      = u_mshr.u_table.rsp_pend_q;
  assign parked        = u_mshr.u_wait.parked_q;
  assign fetch_pend    = u_mshr.u_fill.fetch_pend_q;
  assign fetched       = u_mshr.u_fill.fetched_q;
  assign wake_flight   = u_mshr.u_wait.wake_flight_q;
  assign has_next      = u_mshr.u_table.has_next_q;
  assign next          = u_mshr.u_table.next_q;
  assign tail          = u_mshr.u_table.tail_q;
  assign line          = u_mshr.u_table.line_q;
  assign pool_free     = u_pool.free_q;
  assign pool_ret      = u_pool.returned_q;
  assign close_valid   = u_mshr.close_valid;
  assign close_head    = u_mshr.close_head;
  assign applied_valid = u_mshr.applied_valid;
  assign applied_pid   = u_mshr.applied_pid;
  assign hold          = u_mshr.u_release.hold_q;
  assign last          = u_mshr.u_release.last_q;
  assign chain_head    = u_mshr.u_release.chain_head_q;
  assign w1_valid      = u_mshr.u_release.w1_valid_q;
  assign w1_first      = u_mshr.u_release.w1_first_q;
  assign w1_pid        = u_mshr.u_release.w1_pid_q;
  assign squash_valid  = u_mshr.u_release.squash_valid_q;
  assign squash_pid    = u_mshr.u_release.squash_pid_q;
  assign lock_chain    = u_mshr.u_table.lock_chain_q;
  assign owner_valid   = u_mshr.u_release.owner_valid_q;
  assign lock_pend     = u_mshr.u_release.lock_pend_q;
  assign lock_pid      = u_mshr.u_release.lock_pid_q;
  assign kept_valid    = u_mshr.u_release.kept_valid_q;
  assign kept_first    = u_mshr.u_release.kept_first_q;
  assign kept_tail     = u_mshr.u_release.kept_tail_q;
  assign late_valid    = u_mshr.u_release.late_valid_q;
  assign late_pid      = u_mshr.u_release.late_pid_q;
  assign stage_valid   = u_mshr.u_fill.stage_valid_q;
  assign stage_pid     = u_mshr.u_fill.stage_pid_q;

  for (genvar p = 0; p < NumPids; p++) begin : g_prefetch
    assign prefetch[p] = u_mshr.u_table.ctl_q[p].op == OP_PREFETCH;
  end

  function automatic logic [PidIndexBits-1:0] idx(logic [PidWidth-1:0] pid);
    return pid[PidIndexBits-1:0];
  endfunction

  function automatic logic in_range(logic [PidWidth-1:0] pid);
    return 32'(pid) < NumPids;
  endfunction

  // Tracking model
  logic                    new_entry;
  logic                    new_head;
  logic                    append;
  logic                    wake_resolve;
  logic [NumPids-1:0]      fetched_t;  // AR taken, beat not yet back
  logic [NumPids-1:0]      woken_t;    // wake granted, S3 not yet decided
  logic [NumPids-1:0]      spilled_t;  // refused, queued in the router
  logic [NumPids-1:0]      drained_t;  // spill read taken, not yet done
  logic [NumPids-1:0]      owed_t;     // entry taken, not yet released
  logic [NumPids-1:0]      locked_t;   // chain behind a lock, no unlock yet

  assign new_head     = cmd_valid_i && cmd inside {CMD_MISS, CMD_PARK, CMD_LOCK};
  assign append       = cmd_valid_i && cmd == CMD_APPEND;
  assign new_entry    = new_head || append;
  assign wake_resolve = cmd_valid_i && cmd inside {CMD_UNPARK, CMD_REPARK};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_t <= '0;
      woken_t   <= '0;
      spilled_t <= '0;
      drained_t <= '0;
      owed_t    <= '0;
      locked_t  <= '0;
    end else begin
      if (u_mshr.fill_done) fetched_t[idx(rbeat_pid_i)] <= 1'b0;
      if (fetch_valid && fetch_ready_i) fetched_t[idx(fetch_pid)] <= 1'b1;
      if (wake_resolve) woken_t[idx(cmd_pid_i)] <= 1'b0;
      if (wake_valid && wake_ready_i) woken_t[idx(wake_ctl.pid)] <= 1'b1;
      if (spill_rd_valid_i && spill_rd_ready) begin
        spilled_t[idx(spill_rd_pid_i)] <= 1'b0;
        drained_t[idx(spill_rd_pid_i)] <= 1'b1;
      end
      if (rel_valid && !rel_accept_i) spilled_t[idx(rel_pid)] <= 1'b1;
      if (spill_done_i) drained_t[idx(spill_done_pid_i)] <= 1'b0;
      if (applied_valid) owed_t[idx(applied_pid)] <= 1'b0;
      if (new_entry) owed_t[idx(cmd_pid_i)] <= 1'b1;
      if (unlock_rel_valid_i) locked_t[idx(unlock_rel_pid_i)] <= 1'b0;
      if (new_head) locked_t[idx(cmd_pid_i)] <= cmd == CMD_LOCK;
      if (u_mshr.relink_valid) locked_t[idx(u_mshr.relink_head)] <= 1'b1;
    end
  end

  // Lines of the write-back slots, written only by an allocation. The slot
  // states stay free inputs.
  logic [CFG.wb_slots-1:0][LineIdxBits-1:0] slot_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_line_q <= '0;
    end else if (wb_alloc_valid_i) begin
      slot_line_q[wb_alloc_slot_i] <= wb_alloc_line;
    end
  end

  // Ready queue contents
  logic [NumPids-1:0] in_ready;
  logic               ready_ranged;
  logic [2:0]         ready_ones;

  always_comb begin
    logic [PidIndexBits-1:0] slot;
    in_ready     = '0;
    ready_ranged = 1'b1;
    for (int k = 0; k < NumPids; k++) begin
      slot = u_mshr.u_fill.u_ready_queue.read_ptr_q + PidIndexBits'(k);
      if (32'(k) < 32'(u_mshr.u_fill.u_ready_queue.count_q)) begin
        in_ready[idx(u_mshr.u_fill.u_ready_queue.storage_q[slot])] = 1'b1;
        if (!in_range(u_mshr.u_fill.u_ready_queue.storage_q[slot])) ready_ranged = 1'b0;
      end
    end
    ready_ones = '0;
    for (int k = 0; k < NumPids; k++) ready_ones = ready_ones + 3'(in_ready[k]);
  end

  // Walk state. The walk is on a chain whose head has been applied while a
  // merge waits in the apply stage or the closing tail is held.
  logic               walk_first;
  logic               walk_merge;
  logic               walk_on;
  logic [NumPids-1:0] elink;  // link the walk will still follow

  assign walk_first = w1_valid && w1_first;
  assign walk_merge = w1_valid && !w1_first;
  assign walk_on    = walk_merge || hold;

  always_comb begin
    for (int q = 0; q < NumPids; q++) begin
      elink[q] = has_next[q] && (apply_pend[q] || (hold && idx(last) == PidIndexBits'(q)));
    end
  end

  // Where each head is on its way to release
  logic [NumPids-1:0] st_ready;
  logic [NumPids-1:0] st_squash;
  logic [NumPids-1:0] st_first;
  logic [NumPids-1:0] st_walked;
  logic [NumPids-1:0] st_stage;
  logic [NumPids-1:0] st_locked;

  always_comb begin
    for (int h = 0; h < NumPids; h++) begin
      st_locked[h] = locked_t[h];
      st_stage[h]  = (stage_valid[0] && idx(stage_pid[0]) == PidIndexBits'(h))
          || (stage_valid[1] && idx(stage_pid[1]) == PidIndexBits'(h));
      st_ready[h]  = in_ready[h];
      st_squash[h] = squash_valid && idx(squash_pid) == PidIndexBits'(h);
      st_first[h]  = walk_first && idx(w1_pid) == PidIndexBits'(h);
      st_walked[h] = walk_on && idx(chain_head) == PidIndexBits'(h);
    end
  end

  // Each open head's chain, followed from where the walk will next read it
  logic [NumPids-1:0]              chain_ok;     // reaches the head's tail
  logic [NumPids-1:0][NumPids-1:0] on_chain;     // [head][entry]

  always_comb begin
    logic [PidIndexBits-1:0] cur;
    logic                    found;
    logic                    live;
    for (int h = 0; h < NumPids; h++) begin
      on_chain[h] = '0;
      if (!st_walked[h]) cur = PidIndexBits'(h);
      else if (walk_merge) cur = idx(w1_pid);
      else cur = idx(last);
      on_chain[h][cur] = 1'b1;
      found = cur == idx(tail[h]);
      live  = 1'b1;
      for (int k = 1; k < NumPids; k++) begin
        live = live && !found && elink[cur];
        if (live) begin
          cur = idx(next[cur]);
          on_chain[h][cur] = 1'b1;
          found = cur == idx(tail[h]);
        end
      end
      chain_ok[h] = found;
    end
  end

  // Entries a lock walk keeps for the chain behind the lock
  logic               kept_ok;
  logic [NumPids-1:0] on_kept;

  always_comb begin
    logic [PidIndexBits-1:0] cur;
    logic                    found;
    logic                    live;
    on_kept = '0;
    cur = idx(kept_first);
    on_kept[cur] = 1'b1;
    found = cur == idx(kept_tail);
    live  = 1'b1;
    for (int k = 1; k < NumPids; k++) begin
      live = live && !found && elink[cur];
      if (live) begin
        cur = idx(next[cur]);
        on_kept[cur] = 1'b1;
        found = cur == idx(kept_tail);
      end
    end
    kept_ok = found;
    if (!kept_valid) on_kept = '0;
  end

  // Property terms, one bit per PID or pair
  logic [NumPids-1:0] p1_owner;      // pool or MSHR, exactly one
  logic [NumPids-1:0] p2_link_used;  // open link names an open entry
  logic [NumPids-1:0] p2_acyclic;    // no walk from p returns to p
  logic [NumPids-1:0] p2_one_pred;   // at most one open link into p
  logic [NumPids-1:0] p2_tail;       // open head's tail is in use, last
  logic [NumPids-1:0] p3_one_head;   // no other head on p's line
  logic [NumPids-1:0] p4_head_kept;  // open head not returned
  logic               p5_once;       // release only of an owed entry
  logic [NumPids-1:0] p5_kept;       // owed entry stays in the table
  logic [NumPids-1:0] p5_linked;     // owed merge reachable by the walk
  logic [NumPids-1:0] p5_head_live;  // owed head on its way to release
  logic [NumPids-1:0] p6_wb_match;   // a waiting PID's match flop is the slot line compare

  function automatic logic link(int unsigned p, logic [NumPids-1:0] ap, logic [NumPids-1:0] hn);
    return ap[p] && hn[p];
  endfunction

  always_comb begin
    logic [PidIndexBits-1:0] cur;
    logic                    live;
    logic                    back;
    logic [2:0]              preds;
    logic                    reach;
    for (int p = 0; p < NumPids; p++) begin
      p1_owner[p] = 2'(pool_free[p]) + 2'(pool_ret[p]) + 2'(busy[p]) == 2'd1;

      p2_link_used[p] = !link(p, apply_pend, has_next)
          || (busy[idx(next[p])] && apply_pend[idx(next[p])]);

      cur  = PidIndexBits'(p);
      live = 1'b1;
      back = 1'b0;
      for (int k = 0; k < NumPids; k++) begin
        live = live && link(cur, apply_pend, has_next);
        if (live) cur = idx(next[cur]);
        if (live && cur == PidIndexBits'(p)) back = 1'b1;
      end
      p2_acyclic[p] = !back;

      preds = '0;
      reach = 1'b0;
      for (int q = 0; q < NumPids; q++) begin
        if (link(q, apply_pend, has_next) && idx(next[q]) == PidIndexBits'(p)) preds = preds + 1'b1;
        if (elink[q] && idx(next[q]) == PidIndexBits'(p)) reach = 1'b1;
      end
      p2_one_pred[p] = preds <= 3'd1;
      p2_tail[p] = !cam[p] || (busy[idx(tail[p])] && !has_next[idx(tail[p])]);

      p3_one_head[p] = 1'b1;
      for (int q = p + 1; q < NumPids; q++) begin
        if (cam[p] && cam[q] && line[p] == line[q]) p3_one_head[p] = 1'b0;
      end

      p4_head_kept[p] = !cam[p] || (busy[p] && !pool_free[p] && !pool_ret[p]
          && (!free_mask[p] || (close_valid && idx(close_head) == PidIndexBits'(p))));

      p5_kept[p] = !owed_t[p] || (busy[p] && apply_pend[p]);
      p5_linked[p] = !owed_t[p] || cam[p] || reach
          || (walk_merge && idx(w1_pid) == PidIndexBits'(p))
          || (kept_valid && idx(kept_first) == PidIndexBits'(p));
      p5_head_live[p] = !owed_t[p] || !cam[p] || parked[p] || fetch_pend[p]
          || fetched[p] || st_locked[p] || st_stage[p] || in_ready[p] || st_squash[p]
          || st_first[p];

      p6_wb_match[p] = !u_mshr.u_fill.wb_wait_q[p] || u_mshr.u_fill.wb_match_q[p]
          == (slot_line_q[u_mshr.u_fill.wb_slot_q[p]] == line[p]);
    end
    p5_once = !applied_valid || owed_t[idx(applied_pid)];
  end

  // Strengthening invariants, proved with the properties
  logic               i_ranges;       // stored PIDs name a PID of the table
  logic               i_pool;         // pool offers a free PID when it has one
  logic               i_ready_queue;  // distinct completed heads, pointers agree
  logic               i_fetch_issue;  // issue register holds a fetched head
  logic               i_wake_offer;   // offer register holds a parked head
  logic               i_walk;         // walk registers name entries in use
  logic               i_owed;         // owed is exactly apply pending
  logic               i_lock_idle;    // no lock walk or unlock stage without locks
  logic               i_lock_walk;    // taken lock, held answer and kept entries
  logic               i_stage;        // unlock stage holds distinct PIDs in order
  logic [NumPids-1:0] i_entry;        // flags only on entries in use
  logic [NumPids-1:0] i_head_state;   // an open head is in exactly one state
  logic [NumPids-1:0] i_merge_state;  // a merge carries no head state
  logic [NumPids-1:0] i_link;         // a followed link names an open merge
  logic [NumPids-1:0] i_one_pred;     // at most one followed link into p
  logic [NumPids-1:0] i_chain;        // open head's chain reaches its tail
  logic [NumPids-1:0] i_member;       // open merge lies on some head's chain
  logic [NumPids-1:0] i_response;     // response owed matches the opcode
  logic [NumPids-1:0] i_spill;        // refused responses wait in the table
  logic [NumPids-1:0] i_line;         // a chain's entries are on its head's line

  always_comb begin
    logic [2:0] preds;
    logic [3:0] states;
    logic       member;
    logic       held_answer;
    i_ranges = in_range(w1_pid) && in_range(chain_head) && in_range(last) && in_range(squash_pid)
        && in_range(u_mshr.u_fill.fetch_pid_q) && in_range(u_mshr.u_wait.wake_pid_q) && in_range(pool_pid)
        && ready_ranged;
    i_pool = pool_avail == (pool_free != '0) && (!pool_avail || pool_free[idx(pool_pid)]);
    i_ready_queue = u_mshr.u_fill.u_ready_queue.count_q <= 3'(NumPids)
        && ready_ones == u_mshr.u_fill.u_ready_queue.count_q
        && u_mshr.u_fill.u_ready_queue.write_ptr_q
           == PidIndexBits'(u_mshr.u_fill.u_ready_queue.read_ptr_q + u_mshr.u_fill.u_ready_queue.count_q);
    i_fetch_issue = !u_mshr.u_fill.fetch_valid_q || fetched[idx(u_mshr.u_fill.fetch_pid_q)];
    i_wake_offer = !u_mshr.u_wait.wake_valid_q
        || (parked[idx(u_mshr.u_wait.wake_pid_q)] && !wake_flight[idx(u_mshr.u_wait.wake_pid_q)]
            && !u_mshr.u_wait.wake_pend_q[idx(u_mshr.u_wait.wake_pid_q)]);
    i_walk = !(hold && w1_valid) && (!squash_valid || walk_on)
        && (!walk_merge || (busy[idx(w1_pid)] && apply_pend[idx(w1_pid)] && !cam[idx(w1_pid)]))
        && (!hold || (busy[idx(last)]
                      && (!apply_pend[idx(last)] || (kept_valid && idx(last) == idx(kept_tail)))
                      && (!cam[idx(last)] || idx(last) == idx(chain_head))));
    i_lock_walk = owner_valid == lock_pend && (!owner_valid || walk_on)
        && (!kept_valid || owner_valid)
        && (!lock_pend || (in_range(lock_pid) && busy[idx(lock_pid)] && !apply_pend[idx(lock_pid)]
                           && rsp_pend[idx(lock_pid)]
                           && (!cam[idx(lock_pid)] || idx(lock_pid) == idx(chain_head))))
        && (!late_valid || (!owner_valid && in_range(late_pid) && busy[idx(late_pid)]
                            && !apply_pend[idx(late_pid)] && rsp_pend[idx(late_pid)]
                            && !cam[idx(late_pid)]))
        && (!kept_valid || (in_range(kept_first) && in_range(kept_tail) && kept_ok
                            && !(walk_merge && on_kept[idx(w1_pid)])
                            && (!has_next[idx(kept_tail)]
                                || (walk_merge && idx(next[idx(kept_tail)]) == idx(w1_pid))
                                || (hold && idx(last) == idx(kept_tail)))));
    i_stage = (!stage_valid[1] || stage_valid[0])
        && (!stage_valid[0] || in_range(stage_pid[0]))
        && (!stage_valid[1] || (in_range(stage_pid[1]) && idx(stage_pid[1]) != idx(stage_pid[0])));
    i_owed = owed_t == apply_pend;
    i_lock_idle = Locks || (stage_valid == '0 && !owner_valid && !lock_pend && !kept_valid
        && !late_valid && lock_chain == '0 && locked_t == '0);

    for (int p = 0; p < NumPids; p++) begin
      i_entry[p] = busy[p] || !(cam[p] || apply_pend[p] || rsp_pend[p]);

      states = 4'(parked[p]) + 4'(fetch_pend[p]) + 4'(fetched[p]) + 4'(st_locked[p])
          + 4'(st_stage[p]) + 4'(st_ready[p]) + 4'(st_squash[p]) + 4'(st_first[p])
          + 4'(st_walked[p]);
      i_head_state[p] = !cam[p] || (states == 4'd1 && apply_pend[p] == !st_walked[p]
          && in_range(tail[p]) && (!(st_locked[p] || st_stage[p]) || lock_chain[p]));
      i_merge_state[p] = cam[p] || {parked[p], fetch_pend[p], fetched[p], st_locked[p],
          st_stage[p], st_ready[p], st_squash[p], st_first[p], st_walked[p], wake_flight[p]}
          == '0;

      i_link[p] = !elink[p] || (in_range(next[p]) && busy[idx(next[p])]
          && apply_pend[idx(next[p])] && !cam[idx(next[p])]
          && (!(walk_merge && idx(next[p]) == idx(w1_pid))
              || (kept_valid && idx(kept_tail) == PidIndexBits'(p)))
          && !(kept_valid && idx(next[p]) == idx(kept_first)));

      preds = '0;
      for (int q = 0; q < NumPids; q++) begin
        if (elink[q] && idx(next[q]) == PidIndexBits'(p)) preds = preds + 1'b1;
      end
      i_one_pred[p] = preds <= 3'd1;

      i_chain[p] = !cam[p] || chain_ok[p];

      member = on_kept[p];
      i_line[p] = !on_kept[p] || (line[p] == line[idx(chain_head)] && busy[p] && apply_pend[p]
          && !cam[p]);
      for (int h = 0; h < NumPids; h++) begin
        if (cam[h] && on_chain[h][p]) begin
          member = 1'b1;
          if (line[p] != line[h]) i_line[p] = 1'b0;
        end
      end
      i_member[p] = !(busy[p] && apply_pend[p] && !cam[p]) || member;

      i_response[p] = !apply_pend[p] || rsp_pend[p] == !prefetch[p];
      held_answer = (lock_pend && idx(lock_pid) == PidIndexBits'(p))
          || (late_valid && idx(late_pid) == PidIndexBits'(p));
      i_spill[p] = !(spilled_t[p] && drained_t[p])
          && (!(spilled_t[p] || drained_t[p])
              || (busy[p] && rsp_pend[p] && !apply_pend[p] && !held_answer))
          && (!(rsp_pend[p] && !apply_pend[p]) || spilled_t[p] || drained_t[p] || held_answer)
          && !(lock_pend && late_valid && idx(lock_pid) == idx(late_pid));
    end
  end

  // Input rules, one term each
  logic a_cmd_legal;    // opcode in range; reads, writes, prefetches
  logic a_new_pid;      // new entry takes the pool's free PID
  logic a_s3_line;      // S3 commands name the S3 line
  logic a_new_head;     // miss, park or lock only for a line with no head
  logic a_hide;         // hide only the visible head of the S3 line
  logic a_append;       // append to the head the CAM names now
  logic a_wake;         // unpark or repark only a woken head in flight
  logic a_beat;         // beat only for a PID whose AR was taken
  logic a_spill_rd;     // drain only a refused PID
  logic a_spill_done;   // done only after its drain read
  logic a_unlock;       // unlock line only for a chain behind a lock, once
  logic a_stage_room;   // unlock granted only with room in the stage
  logic a_wb_alloc;     // only a free slot is allocated
  logic a_wb_wait;      // a wait names a slot in use that holds the line
  logic line_open;      // a head, hidden or not, holds the command's line
  logic [LineIdxBits-1:0] wait_line;

  always_comb begin
    line_open = 1'b0;
    for (int p = 0; p < NumPids; p++) begin
      if (cam[p] && line[p] == cmd_line) line_open = 1'b1;
    end
  end

  assign a_cmd_legal = !cmd_valid_i || (Locks ? (cmd_i <= 3'd5
      && cmd_ctl.op inside {OP_READ, OP_WRITE, OP_PREFETCH, OP_READ_LOCK, OP_WRITE_UNLOCK})
      : (cmd_i <= 3'd4 && cmd_ctl.op inside {OP_READ, OP_WRITE, OP_PREFETCH}));
  assign a_new_pid = !new_entry || (pool_avail && cmd_pid_i == pool_pid);
  assign a_s3_line = !(cmd_valid_i && cmd != CMD_MISS) || cmd_line == s3_line;
  assign a_new_head = !new_head || !line_open;
  assign a_append = !append || (lookup_hit && cmd_head_i == lookup_pid);
  assign a_hide = !hide_valid_i || (lookup_hit && !(cmd_valid_i && cmd != CMD_MISS));
  assign a_wake = !wake_resolve || (in_range(cmd_pid_i) && woken_t[idx(cmd_pid_i)]);
  assign a_beat = !rbeat_valid_i || (in_range(rbeat_pid_i) && fetched_t[idx(rbeat_pid_i)]);
  assign a_spill_rd = !spill_rd_valid_i
      || (in_range(spill_rd_pid_i) && spilled_t[idx(spill_rd_pid_i)]);
  assign a_spill_done = !spill_done_i
      || (in_range(spill_done_pid_i) && drained_t[idx(spill_done_pid_i)]);
  assign a_unlock = !unlock_rel_valid_i
      || (Locks && in_range(unlock_rel_pid_i) && locked_t[idx(unlock_rel_pid_i)]);
  assign a_stage_room = !u_mshr.u_fill.stage_push || !stage_valid[1] || u_mshr.u_fill.stage_pop;
  assign a_wb_alloc = !wb_alloc_valid_i
      || (!wb_busy_i[wb_alloc_slot_i] && !wb_poisoned_i[wb_alloc_slot_i]);
  assign wait_line = wake_resolve ? line[idx(cmd_pid_i)] : cmd_line;
  assign a_wb_wait = !(cmd_valid_i && cmd_wb_wait_i)
      || ((wb_busy_i[cmd_wb_slot_i] || wb_poisoned_i[cmd_wb_slot_i])
          && slot_line_q[cmd_wb_slot_i] == wait_line);

  // Environment models against the table
  logic [NumPids-1:0] issue_pid;
  logic               i_env;  // tracked AR and wake grants agree with the table,
                              // and a fill has beats only after its AR

  always_comb begin
    issue_pid = '0;
    if (u_mshr.u_fill.fetch_valid_q) issue_pid[idx(u_mshr.u_fill.fetch_pid_q)] = 1'b1;
  end

  always_comb begin
    i_env = fetched_t == (fetched & ~issue_pid) && woken_t == wake_flight
        && (wake_flight & ~parked) == '0;
    for (int p = 0; p < NumPids; p++) begin
      if (u_mshr.u_fill.beat_q[p] != '0 && !fetched_t[p]) i_env = 1'b0;
    end
  end

  // Reachability terms
  logic c_chain3;        // head with two linked entries, all open
  logic c_append_close;  // append lands as the tail would close
  logic c_fill;          // fill completes
  logic c_close_chain;   // chain of two or more closes
  logic c_all_busy;      // every PID in use
  logic c_reuse;         // a freed PID taken again
  logic c_spill;         // refused response drained
  logic c_unpark;        // parked head woken and given a way
  logic c_hold_append;   // append lands on a held tail
  logic c_squash;        // head started while a close waits
  logic c_hide;          // an invalidate hides a fetched chain
  logic c_hidden_close;  // a hidden chain closes
  logic c_reopen;        // a new head for the line of a hidden chain still in use
  logic c_take;          // the walk takes a lock
  logic c_link;          // a kept entry linked behind another
  logic c_cut;           // a served entry cuts a kept entry's link
  logic c_relink;        // kept entries become the chain behind the lock
  logic c_late;          // the lock answer held past the close
  logic c_unlock_stage;  // an unlock line meets a fill beat
  logic c_unlock_walk;   // the chain behind a lock is walked
  logic c_hide_unlock;   // an invalidate hides a chain its unlock released
  logic c_wb_other;      // a waiting head's slot is allocated to another line
  logic c_wb_same;       // a waiting head's slot is allocated to its line again

  always_comb begin
    c_chain3 = 1'b0;
    for (int h = 0; h < NumPids; h++) begin
      if (cam[h] && link(h, apply_pend, has_next)
          && link(idx(next[h]), apply_pend, has_next)) c_chain3 = 1'b1;
    end
  end

  assign c_append_close = append && u_mshr.u_release.tail_now && u_mshr.u_release.append_now;
  assign c_fill         = u_mshr.fill_done;
  assign c_close_chain  = close_valid && has_next[idx(close_head)];
  assign c_all_busy     = &busy;
  assign c_spill        = spill_done_i;
  assign c_unpark       = cmd_valid_i && cmd == CMD_UNPARK;
  assign c_hold_append  = hold && append && u_mshr.u_release.append_now;
  assign c_squash       = squash_valid && hold;
  assign c_take         = u_mshr.u_release.apply && u_mshr.u_release.w1_take;
  assign c_link         = u_mshr.link_valid;
  assign c_cut          = u_mshr.cut_valid;
  assign c_relink       = u_mshr.relink_valid;
  assign c_late         = u_mshr.u_release.late_set;
  assign c_hide         = hide_valid_i && fetched[idx(lookup_pid)];
  assign c_hidden_close = close_valid && u_mshr.u_table.hidden_q[idx(close_head)];
  assign c_unlock_stage = u_mshr.u_fill.stage_push;
  assign c_unlock_walk  = walk_first && lock_chain[idx(w1_pid)];
  assign c_hide_unlock  = hide_valid_i && lock_chain[idx(lookup_pid)] && !locked_t[idx(lookup_pid)];

  always_comb begin
    c_reopen = 1'b0;
    for (int p = 0; p < NumPids; p++) begin
      if (new_head && busy[p] && !cam[p] && u_mshr.u_table.hidden_q[p] && line[p] == cmd_line) begin
        c_reopen = 1'b1;
      end
    end
  end

  always_comb begin
    c_wb_other = 1'b0;
    c_wb_same  = 1'b0;
    for (int p = 0; p < NumPids; p++) begin
      if (wb_alloc_valid_i && cam[p] && u_mshr.u_fill.wb_wait_q[p]
          && u_mshr.u_fill.wb_slot_q[p] == wb_alloc_slot_i) begin
        if (wb_alloc_line == line[p]) c_wb_same = 1'b1;
        else c_wb_other = 1'b1;
      end
    end
  end

  logic [NumPids-1:0] freed_once;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) freed_once <= '0;
    else freed_once <= freed_once | free_mask;
  end
  assign c_reuse = new_entry && freed_once[idx(cmd_pid_i)];

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Legal environment: what the pipeline, host port and router guarantee
  always_comb begin
    if (rst_ni) begin
      // S3 issues only the five commands, for the opcodes this harness covers
      assume (a_cmd_legal);
      // S3 and the bind allocate from the pool, which names a free PID
      assume (a_new_pid);
      // Every command but the bind's miss comes from S3 for its own line
      // (sb_tag_pipe, cmd_line_o = s3_line; sb_cache, the bind's command)
      assume (a_s3_line);
      // S3 opens a head only when the CAM lookup of its line misses. A
      // hidden head still holds its way fill-pending, and S3 sends every
      // request that matches a pending way to the retry queue
      // (sb_s3_resolve, blocked_match), so no head opens beside it either.
      // The bind opens a head for a claimed way, which S3 took only with no
      // head on the line (sb_s3_resolve, claim after the CAM and blocked
      // branches). The refetch at S5 issues no command and drops only a
      // clean, dirty or just-locked way (sb_way_state, s5_late_i), never the
      // fill-pending way of a head, and S3 opens no lock chain behind a lock
      // that S4 or S5 may still drop (sb_s3_resolve, lock_young_i).
      assume (a_new_head);
      // S3 appends to the head that the CAM names for the line
      assume (a_append);
      // An invalidate hides the head that the CAM names for its line, and
      // is a maintenance request, which issues no command (sb_s3_resolve,
      // maint_hide_o; sb_cache, hide_pid_i is the lookup PID)
      assume (a_hide);
      // Only a wake that the front end took comes back from S3
      assume (a_wake);
      // The host answers only ARs that it took, one beat each
      assume (a_beat);
      // The router drains only responses it refused
      assume (a_spill_rd);
      // The router reports a drain done only after taking its read
      assume (a_spill_done);
      // The holder's write-unlock hands its line once to the chain behind
      // the lock, and only QPC has locks
      assume (a_unlock);
      // The front end grants an unlock only with stage room for it
      assume (a_stage_room);
      // The buffer allocates only a free slot (sb_wb_buffer, alloc_slot_o)
      assume (a_wb_alloc);
      // S3 waits only on a slot that its lookup found in use and holding
      // its line. A woken head looks up its own line, which the table holds.
      assume (a_wb_wait);
    end
  end

  always_comb begin
    if (rst_ni) begin
      p1 : assert (&p1_owner);
      p2_used : assert (&p2_link_used);
      p2_nocycle : assert (&p2_acyclic);
      p2_pred : assert (&p2_one_pred);
      p2_tail_ok : assert (&p2_tail);
      p3 : assert (&p3_one_head);
      p4 : assert (&p4_head_kept);
      p5_at_most_once : assert (p5_once);
      p5_in_table : assert (&p5_kept);
      p5_merge_reachable : assert (&p5_linked);
      p5_head_reachable : assert (&p5_head_live);
      p6_wb_match_ok : assert (&p6_wb_match);

      i_ranges_ok : assert (i_ranges);
      i_pool_ok : assert (i_pool);
      i_ready_ok : assert (i_ready_queue);
      i_fetch_ok : assert (i_fetch_issue);
      i_wake_ok : assert (i_wake_offer);
      i_walk_ok : assert (i_walk);
      i_owed_ok : assert (i_owed);
      i_lock_idle_ok : assert (i_lock_idle);
      i_lock_walk_ok : assert (i_lock_walk);
      i_stage_ok : assert (i_stage);
      i_line_ok : assert (&i_line);
      i_env_ok : assert (i_env);
      i_entry_ok : assert (&i_entry);
      i_head_ok : assert (&i_head_state);
      i_merge_ok : assert (&i_merge_state);
      i_link_ok : assert (&i_link);
      i_pred_ok : assert (&i_one_pred);
      i_chain_ok : assert (&i_chain);
      i_member_ok : assert (&i_member);
      i_response_ok : assert (&i_response);
      i_spill_ok : assert (&i_spill);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cv_chain3 : cover (c_chain3);
      cv_append_close : cover (c_append_close);
      cv_fill : cover (c_fill);
      cv_close_chain : cover (c_close_chain);
      cv_all_busy : cover (c_all_busy);
      cv_reuse : cover (c_reuse);
      cv_spill : cover (c_spill);
      cv_unpark : cover (c_unpark);
      cv_hold_append : cover (c_hold_append);
      cv_squash : cover (c_squash);
      cv_hide : cover (c_hide);
      cv_hidden_close : cover (c_hidden_close);
      cv_reopen : cover (c_reopen);
      cv_wb_other : cover (c_wb_other);
      cv_wb_same : cover (c_wb_same);
      if (Locks) begin
        cv_take : cover (c_take);
        cv_link : cover (c_link);
        cv_cut : cover (c_cut);
        cv_relink : cover (c_relink);
        cv_late : cover (c_late);
        cv_unlock_stage : cover (c_unlock_stage);
        cv_unlock_walk : cover (c_unlock_walk);
        cv_hide_unlock : cover (c_hide_unlock);
      end
    end
  end

endmodule
