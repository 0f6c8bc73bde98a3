// Outstanding manager and PID pool at 4 PIDs, inputs free but legal.
// FORMAL: immediate asserts, assumes and covers for SymbiYosys.
// Otherwise: the same rules as concurrent SVA for the simulator.
module mshr_formal
  import sb_pkg::*;
#(
    localparam cfg_t CFG = '{
        ctx: CTX_CQC,
        sets: 2,
        ways: 2,
        line_bytes: 64,
        entry_bytes: 64,
        pids: 4,
        retry_depth: 2,
        wb_slots: 2,
        rsp_fifo_depth: 2,
        dwq_depth: 2,
        lock_en: 1'b0
    },
    localparam int unsigned NumPids = CFG.pids,
    localparam int unsigned LineBits = CFG.line_bytes * 8,
    localparam int unsigned LineBytes = CFG.line_bytes,
    localparam int unsigned LineIdxBits = IndexWidth - $clog2(CFG.line_bytes / CFG.entry_bytes),
    localparam int unsigned WayBits = $clog2(CFG.ways),
    localparam int unsigned SlotBits = $clog2(CFG.wb_slots),
    localparam int unsigned PidIndexBits = $clog2(NumPids),
    // Lines drawn from 8 values (2 sets x 4 tags); the MSHR only compares
    // lines and takes their set bits
    localparam int unsigned LineSel = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // S3 command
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
    input logic [    LineBits-1:0] cmd_data_i,
    input logic [   LineBytes-1:0] cmd_mask_i,

    // Pipeline, write-back buffer, host
    input logic                                     inst_ready_i,
    input logic [CFG.wb_slots-1:0]                  wb_busy_i,
    input logic [CFG.wb_slots-1:0]                  wb_poisoned_i,
    input logic [CFG.wb_slots-1:0][    LineSel-1:0] wb_line_i,
    input logic                                     wb_free_i,
    input logic                                     fetch_ready_i,
    input logic                                     rbeat_valid_i,
    input logic [                     PidWidth-1:0] rbeat_pid_i,
    input logic [                 AxiDataWidth-1:0] rbeat_data_i,
    input logic [                 AxiRespWidth-1:0] rbeat_resp_i,

    // Router, front end
    input logic                rel_accept_i,
    input logic                spill_rd_valid_i,
    input logic [PidWidth-1:0] spill_rd_pid_i,
    input logic                spill_done_i,
    input logic [PidWidth-1:0] spill_done_pid_i,
    input logic                wake_ready_i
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

  logic [LineIdxBits-1:0] cmd_line;
  logic [CFG.wb_slots-1:0][LineIdxBits-1:0] wb_line;

  assign cmd_line = LineIdxBits'(cmd_line_i);
  for (genvar s = 0; s < CFG.wb_slots; s++) begin : g_wb_line
    assign wb_line[s] = LineIdxBits'(wb_line_i[s]);
  end

  assign cmd     = mshr_cmd_e'(cmd_i);
  assign cmd_ctl = ctl_t'(cmd_ctl_i);

  // S3 and the bind take the pool's PID with every new entry
  assign alloc   = cmd_valid_i && cmd inside {CMD_MISS, CMD_PARK, CMD_APPEND};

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

  // S3 looks up the line of the request it commands
  sb_mshr #(
      .CFG(CFG)
  ) u_mshr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_line_i    (cmd_line),
      .lookup_hit_o     (lookup_hit),
      .lookup_pid_o     (lookup_pid),
      .lookup_parked_o  (lookup_parked),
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
      .cmd_data_i       (cmd_data_i),
      .cmd_mask_i       (cmd_mask_i),
      .inst_valid_o     (inst_valid),
      .inst_ready_i     (inst_ready_i),
      .inst_line_o      (),
      .inst_way_o       (),
      .inst_dirty_o     (),
      .inst_fail_o      (),
      .inst_data_o      (),
      .wb_busy_i        (wb_busy_i),
      .wb_poisoned_i    (wb_poisoned_i),
      .wb_line_i        (wb_line),
      .wb_free_i        (wb_free_i),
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
  logic [NumPids-1:0]                busy;
  logic [NumPids-1:0]                cam;
  logic [NumPids-1:0]                apply_pend;
  logic [NumPids-1:0]                has_next;
  logic [NumPids-1:0][PidWidth-1:0]  next;
  logic [NumPids-1:0][PidWidth-1:0]  tail;
  logic [NumPids-1:0][LineIdxBits-1:0] line;
  logic [NumPids-1:0]                pool_free;
  logic [NumPids-1:0]                pool_ret;
  logic                              close_valid;
  logic [PidWidth-1:0]               close_head;
  logic                              applied_valid;
  logic [PidWidth-1:0]               applied_pid;
  logic                              hold;
  logic [PidWidth-1:0]               last;
  logic                              w1_valid;
  logic                              w1_first;
  logic [PidWidth-1:0]               w1_pid;
  logic                              squash_valid;
  logic [PidWidth-1:0]               squash_pid;

  assign busy          = u_mshr.busy_q;
  assign cam           = u_mshr.cam_q;
  assign apply_pend    = u_mshr.apply_pend_q;
  assign has_next      = u_mshr.has_next_q;
  assign next          = u_mshr.next_q;
  assign tail          = u_mshr.tail_q;
  assign line          = u_mshr.line_q;
  assign pool_free     = u_pool.free_q;
  assign pool_ret      = u_pool.returned_q;
  assign close_valid   = u_mshr.close_valid;
  assign close_head    = u_mshr.close_head;
  assign applied_valid = u_mshr.applied_valid;
  assign applied_pid   = u_mshr.applied_pid;
  assign hold          = u_mshr.u_release.hold_q;
  assign last          = u_mshr.u_release.last_q;
  assign w1_valid      = u_mshr.u_release.w1_valid_q;
  assign w1_first      = u_mshr.u_release.w1_first_q;
  assign w1_pid        = u_mshr.u_release.w1_pid_q;
  assign squash_valid  = u_mshr.u_release.squash_valid_q;
  assign squash_pid    = u_mshr.u_release.squash_pid_q;

  function automatic logic [PidIndexBits-1:0] idx(logic [PidWidth-1:0] pid);
    return pid[PidIndexBits-1:0];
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

  assign new_head     = cmd_valid_i && cmd inside {CMD_MISS, CMD_PARK};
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
    end else begin
      if (rbeat_valid_i) fetched_t[idx(rbeat_pid_i)] <= 1'b0;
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
    end
  end

  // Ready queue contents
  logic [NumPids-1:0] in_ready;

  always_comb begin
    logic [PidIndexBits-1:0] slot;
    in_ready = '0;
    for (int k = 0; k < NumPids; k++) begin
      slot = u_mshr.u_ready_queue.read_ptr_q + PidIndexBits'(k);
      if (32'(k) < 32'(u_mshr.u_ready_queue.count_q)) begin
        in_ready[idx(u_mshr.u_ready_queue.storage_q[slot])] = 1'b1;
      end
    end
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
        if (has_next[q] && idx(next[q]) == PidIndexBits'(p)
            && (apply_pend[q] || (hold && idx(last) == PidIndexBits'(q)))) reach = 1'b1;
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
          || (w1_valid && !w1_first && idx(w1_pid) == PidIndexBits'(p));
      p5_head_live[p] = !owed_t[p] || !cam[p] || u_mshr.parked_q[p] || u_mshr.fetch_pend_q[p]
          || u_mshr.fetched_q[p] || in_ready[p]
          || (squash_valid && idx(squash_pid) == PidIndexBits'(p))
          || (w1_valid && w1_first && idx(w1_pid) == PidIndexBits'(p));
    end
    p5_once = !applied_valid || owed_t[idx(applied_pid)];
  end

  // Input rules, one term each
  logic a_cmd_legal;    // opcode in range; reads, writes, prefetches
  logic a_new_pid;      // new entry takes the pool's free PID
  logic a_new_head;     // miss or park only when the CAM misses
  logic a_append;       // append to the head the CAM names now
  logic a_wake;         // unpark or repark only a woken head in flight
  logic a_beat;         // beat only for a PID whose AR was taken
  logic a_spill_rd;     // drain only a refused PID
  logic a_spill_done;   // done only after its drain read

  assign a_cmd_legal = !cmd_valid_i || (cmd_i <= 3'd4
      && cmd_ctl.op inside {OP_READ, OP_WRITE, OP_PREFETCH});
  assign a_new_pid = !new_entry || (pool_avail && cmd_pid_i == pool_pid);
  assign a_new_head = !new_head || !lookup_hit;
  assign a_append = !append || (lookup_hit && cmd_head_i == lookup_pid);
  assign a_wake = !wake_resolve || (32'(cmd_pid_i) < NumPids && woken_t[idx(cmd_pid_i)]);
  assign a_beat = !rbeat_valid_i || (32'(rbeat_pid_i) < NumPids && fetched_t[idx(rbeat_pid_i)]);
  assign a_spill_rd = !spill_rd_valid_i
      || (32'(spill_rd_pid_i) < NumPids && spilled_t[idx(spill_rd_pid_i)]);
  assign a_spill_done = !spill_done_i
      || (32'(spill_done_pid_i) < NumPids && drained_t[idx(spill_done_pid_i)]);

  // Reachability terms
  logic c_chain3;        // head with two linked entries, all open
  logic c_append_close;  // append lands as the tail would close
  logic c_fill;          // fill completes
  logic c_close_chain;   // chain of two or more closes
  logic c_all_busy;      // every PID in use
  logic c_reuse;         // a freed PID taken again
  logic c_spill;         // refused response drained
  logic c_unpark;        // parked head woken and given a way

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

  logic [NumPids-1:0] freed_once;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) freed_once <= '0;
    else freed_once <= freed_once | free_mask;
  end
  assign c_reuse = new_entry && freed_once[idx(cmd_pid_i)];

`ifdef FORMAL
  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  always_comb begin
    if (rst_ni) begin
      assume (a_cmd_legal);
      assume (a_new_pid);
      assume (a_new_head);
      assume (a_append);
      assume (a_wake);
      assume (a_beat);
      assume (a_spill_rd);
      assume (a_spill_done);
    end
  end

  always_comb begin
    if (rst_ni) begin
`ifdef CHECK_P1
      p1 : assert (&p1_owner);
`endif
`ifdef CHECK_P2
      p2_used : assert (&p2_link_used);
      p2_nocycle : assert (&p2_acyclic);
      p2_pred : assert (&p2_one_pred);
      p2_tail_ok : assert (&p2_tail);
`endif
`ifdef CHECK_P3
      p3 : assert (&p3_one_head);
`endif
`ifdef CHECK_P4
      p4 : assert (&p4_head_kept);
`endif
`ifdef CHECK_P5
      p5_at_most_once : assert (p5_once);
      p5_in_table : assert (&p5_kept);
      p5_merge_reachable : assert (&p5_linked);
      p5_head_reachable : assert (&p5_head_live);
`endif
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
    end
  end
`else
  // Same rules for the simulator
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  m_cmd_legal : assume property (cmd_valid_i |-> cmd_i <= 3'd4
      && cmd_ctl.op inside {OP_READ, OP_WRITE, OP_PREFETCH});
  m_new_pid : assume property (new_entry |-> pool_avail && cmd_pid_i == pool_pid);
  m_new_head : assume property (new_head |-> !lookup_hit);
  m_append : assume property (append |-> lookup_hit && cmd_head_i == lookup_pid);
  m_wake : assume property (wake_resolve |-> woken_t[idx(cmd_pid_i)]);
  m_beat : assume property (rbeat_valid_i |-> fetched_t[idx(rbeat_pid_i)]);
  m_spill_rd : assume property (spill_rd_valid_i |-> spilled_t[idx(spill_rd_pid_i)]);
  m_spill_done : assume property (spill_done_i |-> drained_t[idx(spill_done_pid_i)]);

  for (genvar p = 0; p < NumPids; p++) begin : g_sva
    s_p1 : assert property ($onehot({pool_free[p], pool_ret[p], busy[p]}));
    s_p2_used : assert property (apply_pend[p] && has_next[p]
        |-> busy[idx(next[p])] && apply_pend[idx(next[p])]);
    s_p2_nocycle : assert property (p2_acyclic[p]);
    s_p2_pred : assert property (p2_one_pred[p]);
    s_p2_tail : assert property (cam[p] |-> busy[idx(tail[p])] && !has_next[idx(tail[p])]);
    s_p3 : assert property (p3_one_head[p]);
    s_p4 : assert property (cam[p] && !(close_valid && idx(close_head) == p)
        |-> busy[p] && !pool_free[p] && !pool_ret[p] && !free_mask[p]);
    s_p5_in_table : assert property (owed_t[p] |-> busy[p] && apply_pend[p]);
    s_p5_merge : assert property (owed_t[p] && !cam[p] |-> p5_linked[p]);
    s_p5_head : assert property (owed_t[p] && cam[p] |-> p5_head_live[p]);
  end
  s_p5_once : assert property (applied_valid |-> owed_t[idx(applied_pid)]);

  v_chain3 : cover property (c_chain3);
  v_append_close : cover property (c_append_close);
  v_fill : cover property (c_fill);
  v_close_chain : cover property (c_close_chain);
  v_all_busy : cover property (c_all_busy);
  v_reuse : cover property (c_reuse);
  v_spill : cover property (c_spill);
  v_unpark : cover property (c_unpark);
`endif

endmodule
