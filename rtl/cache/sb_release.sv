// Release engine of the outstanding manager. A completed head is taken from
// the ready queue, its line is read from the line RAM into a working register,
// and the chain is walked one entry per cycle, answering each entry and
// merging its write. The line is installed and the chain closed when the walk
// finds no next entry.
module sb_release
  import sb_pkg::*;
#(
    parameter cfg_t CFG = CfgQpc,
    localparam int unsigned NumPids = CFG.pids,
    localparam int unsigned LineBits = CFG.line_bytes * 8,
    localparam int unsigned LineBytes = CFG.line_bytes,
    localparam int unsigned LineIdxBits = line_index_bits(CFG),
    localparam int unsigned WayBits = $clog2(CFG.ways)
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Completed heads
    input  logic                ready_valid_i,
    input  logic [PidWidth-1:0] ready_pid_i,
    output logic                ready_pop_o,

    // Table
    input logic    [NumPids-1:0]                  has_next_i,
    input logic    [NumPids-1:0][   PidWidth-1:0] next_pid_i,
    input ctl_t    [NumPids-1:0]                  ctl_i,
    input status_e [NumPids-1:0]                  head_status_i,
    input logic    [NumPids-1:0][LineIdxBits-1:0] head_line_i,
    input logic    [NumPids-1:0][    WayBits-1:0] head_way_i,
    input logic    [NumPids-1:0]                  head_lock_i,

    // Append from S3 in this cycle
    input logic                append_valid_i,
    input logic [PidWidth-1:0] append_head_i,

    // Line RAM, shared write port with the fill beats
    input  logic                beat_busy_i,
    output logic                line_rd_valid_o,
    output logic [PidWidth-1:0] line_rd_pid_o,
    input  logic [LineBits-1:0] line_rd_data_i,
    output logic                line_wr_valid_o,
    output logic [PidWidth-1:0] line_wr_pid_o,
    output logic [LineBits-1:0] line_wr_data_o,

    // Payload RAM
    output logic                 payload_rd_valid_o,
    output logic [ PidWidth-1:0] payload_rd_pid_o,
    input  logic [ LineBits-1:0] payload_data_i,
    input  logic [LineBytes-1:0] payload_mask_i,

    // Released responses
    output logic                         rel_valid_o,
    output logic    [RequesterWidth-1:0] rel_requester_o,
    output logic    [      PidWidth-1:0] rel_pid_o,
    output ctl_t                         rel_ctl_o,
    output status_e                      rel_status_o,
    output logic    [      LineBits-1:0] rel_line_o,
    input  logic                         rel_accept_i,

    // Entry applied this cycle
    output logic                   applied_valid_o,
    output logic    [PidWidth-1:0] applied_pid_o,
    output logic                   applied_done_o,
    output status_e                applied_status_o,

    // Install and close
    output logic                      inst_valid_o,
    input  logic                      inst_ready_i,
    output logic [   LineIdxBits-1:0] inst_line_o,
    output logic [       WayBits-1:0] inst_way_o,
    output logic                      inst_dirty_o,
    output logic                      inst_fail_o,
    output logic                      inst_lock_o,
    output logic [RequesterWidth-1:0] inst_owner_o,
    output logic [      LineBits-1:0] inst_data_o,
    output logic                      close_valid_o,
    output logic [      PidWidth-1:0] close_head_o,

    // Chain behind a lock taken by the walk
    output logic                link_valid_o,
    output logic [PidWidth-1:0] link_from_o,
    output logic [PidWidth-1:0] link_to_o,
    output logic                cut_valid_o,
    output logic [PidWidth-1:0] cut_pid_o,
    output logic                relink_valid_o,
    output logic [PidWidth-1:0] relink_head_o,
    output logic [PidWidth-1:0] relink_tail_o,

    // Owner entries in the retry queue, and those or a request at S3
    input logic [NumClients-1:0] own_wait_i,
    input logic [NumClients-1:0] own_hold_i,

    // Held read-lock response that left for its client
    output logic                rsp_done_valid_o,
    output logic [PidWidth-1:0] rsp_done_pid_o,

    // Applied tail the walk still reads while the close waits
    output logic                keep_valid_o,
    output logic [PidWidth-1:0] keep_pid_o
);

  localparam bit LockEn = CFG.lock_en;

  // Apply stage
  logic                         w1_valid_q;
  logic    [      PidWidth-1:0] w1_pid_q;
  logic                         w1_first_q;

  // Chain being walked
  logic                         hold_q;
  logic    [      PidWidth-1:0] chain_head_q;
  status_e                      chain_status_q;
  logic                         chain_dirty_q;
  logic    [      PidWidth-1:0] last_q;
  logic    [      LineBits-1:0] work_q;
  logic                         first_held_q;

  // A new head whose start was cancelled by a failed close
  logic                         squash_valid_q;
  logic    [      PidWidth-1:0] squash_pid_q;

  // Lock taken in this walk, its held response, and the other clients'
  // entries kept for the chain behind the lock
  logic                         owner_valid_q;
  logic    [RequesterWidth-1:0] owner_q;
  logic                         lock_pend_q;
  logic    [      PidWidth-1:0] lock_pid_q;
  logic    [      LineBits-1:0] lock_line_q;
  logic                         kept_valid_q;
  logic    [      PidWidth-1:0] kept_first_q;
  logic    [      PidWidth-1:0] kept_tail_q;
  logic                         late_valid_q;
  logic    [RequesterWidth-1:0] late_owner_q;
  logic    [      PidWidth-1:0] late_pid_q;

  // Requester flags padded so that any requester number indexes them
  localparam int unsigned RequesterSlots = 1 << RequesterWidth;

  logic [RequesterSlots-1:0] wait_padded;
  logic [RequesterSlots-1:0] hold_padded;

  always_comb begin
    wait_padded                 = '0;
    hold_padded                 = '0;
    wait_padded[NumClients-1:0] = own_wait_i;
    hold_padded[NumClients-1:0] = own_hold_i;
  end

  // Apply
  ctl_t                   w1_ctl;
  logic    [PidWidth-1:0] w1_head;
  status_e                w1_status;
  logic                   w1_ok;
  logic                   w1_write;
  logic                   w1_response;
  logic                   w1_keep;
  logic                   w1_take;
  logic                   w1_merge;
  logic    [LineBits-1:0] base_line;
  logic    [LineBits-1:0] merged_line;
  logic                   apply;
  logic                   stall;

  assign w1_ctl = ctl_i[pid_index(w1_pid_q, NumPids)];
  assign w1_head = w1_first_q ? w1_pid_q : chain_head_q;
  assign w1_status = w1_first_q ? head_status_i[pid_index(w1_pid_q, NumPids)] : chain_status_q;
  assign w1_ok = (w1_status == ST_OK);
  assign w1_write = is_write(w1_ctl.op);
  assign w1_keep = LockEn && w1_ok && !w1_first_q && owner_valid_q && w1_ctl.requester != owner_q;
  assign w1_take = LockEn && w1_ok && !(!w1_first_q && owner_valid_q) && w1_ctl.op == OP_READ_LOCK;
  assign w1_response = (w1_ctl.op != OP_PREFETCH) && !w1_keep && !w1_take;
  assign w1_merge = w1_write && w1_ok && !w1_keep;
  assign base_line = (w1_first_q && !first_held_q) ? line_rd_data_i : work_q;

  always_comb begin
    merged_line = base_line;
    if (w1_merge) begin
      for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
        if (payload_mask_i[byte_index]) begin
          merged_line[byte_index*8+:8] = payload_data_i[byte_index*8+:8];
        end
      end
    end
  end

  // A response that the router refuses is written to the line RAM, whose
  // write port a fill beat owns, so the entry waits a cycle in that case. The
  // held read-lock response uses the port in the hold cycle before the close,
  // when no entry is applied. A response held past the close (late) goes out
  // ahead of the walk, which meanwhile takes no new lock, because lock_line_q
  // still holds the late response's line.
  logic lock_sel;
  logic lock_emit;
  logic owner_hold;
  logic late_set;
  logic late_go;
  logic late_emit;
  logic take_blocked;
  logic side_sel;
  ctl_t lock_ctl;
  ctl_t late_ctl;

  assign lock_sel = LockEn && hold_q && lock_pend_q;
  assign lock_ctl = ctl_i[pid_index(lock_pid_q, NumPids)];
  assign late_ctl = ctl_i[pid_index(late_pid_q, NumPids)];
  assign owner_hold = hold_padded[owner_q];
  assign late_go = LockEn && late_valid_q && !wait_padded[late_owner_q];
  assign late_emit = late_go && (!beat_busy_i || rel_accept_i);
  assign take_blocked = late_valid_q && w1_ctl.op == OP_READ_LOCK;
  assign side_sel = late_go || lock_sel;

  // The lock choices stay off this condition, which the select stage waits
  // for, so a kept entry or a read-lock may wait a cycle like a response.
  assign apply = w1_valid_q && !late_go && !take_blocked
      && (w1_ctl.op == OP_PREFETCH || !beat_busy_i || rel_accept_i);
  assign stall = w1_valid_q && !apply;

  assign rel_valid_o = (apply && w1_response) || lock_emit || late_emit;
  // The held answer's requester is its owner, kept in a register so that the
  // router's accept does not wait for the table read
  assign rel_requester_o = side_sel ? (late_go ? late_owner_q : owner_q) : w1_ctl.requester;
  assign rel_pid_o = late_go ? late_pid_q : (lock_sel ? lock_pid_q : w1_pid_q);
  assign rel_ctl_o = late_go ? late_ctl : (lock_sel ? lock_ctl : w1_ctl);
  assign rel_status_o = side_sel ? ST_OK : w1_status;
  assign rel_line_o = side_sel ? lock_line_q : merged_line;

  assign line_wr_valid_o = rel_valid_o && !rel_accept_i;
  assign line_wr_pid_o = rel_pid_o;
  assign line_wr_data_o = rel_line_o;

  // A kept entry stays pending for the chain behind the lock, and the
  // read-lock that took the lock keeps its response pending until the close
  assign applied_valid_o = apply && !w1_keep;
  assign applied_pid_o = w1_pid_q;
  assign applied_done_o = w1_response ? rel_accept_i : !w1_take;
  assign applied_status_o = w1_status;

  assign rsp_done_valid_o = (lock_emit || late_emit) && rel_accept_i;
  assign rsp_done_pid_o = late_go ? late_pid_q : lock_pid_q;

  // Close
  logic                at_chain;
  logic [PidWidth-1:0] current_head;
  logic [PidWidth-1:0] after_pid;
  logic                tail_now;
  logic                append_now;
  logic                dirty_now;
  logic                owner_now;
  logic                lock_pend_now;

  // The close fields pick the entry by w1_valid_q, not by apply, so that the
  // router's accept stays off the table reads behind them. They differ only
  // in a stall, where at_chain is low (no entry waits in a hold) and nothing
  // reads them.
  assign current_head = w1_valid_q ? w1_head : chain_head_q;
  assign after_pid = w1_valid_q ? w1_pid_q : last_q;
  assign at_chain = apply || hold_q;
  assign tail_now = at_chain && !has_next_i[pid_index(after_pid, NumPids)];
  // An append that lands as the walk reaches the tail keeps the chain open,
  // so we hold the working line and go on walking
  assign append_now = append_valid_i && append_head_i == current_head;
  assign dirty_now = w1_valid_q ? ((w1_first_q ? head_lock_i[pid_index(
      w1_pid_q, NumPids
  )] : chain_dirty_q) || w1_merge) : chain_dirty_q;
  assign owner_now = w1_valid_q ? (w1_take || (!w1_first_q && owner_valid_q)) : owner_valid_q;
  assign lock_pend_now = w1_valid_q ? (w1_take || (!w1_first_q && lock_pend_q)) : lock_pend_q;

  // A walk that took a lock closes only from the hold cycle, where its
  // read-lock response is sent in the same cycle as the close
  assign inst_valid_o = tail_now && !append_now
      && (!lock_pend_now || (hold_q && !late_go && (owner_hold || !beat_busy_i || rel_accept_i)));
  assign lock_emit = lock_sel && close_valid_o && !owner_hold;
  assign late_set = lock_sel && close_valid_o && owner_hold;
  assign inst_lock_o = LockEn && owner_now;
  assign inst_owner_o = owner_q;
  assign inst_line_o = head_line_i[pid_index(current_head, NumPids)];
  assign inst_way_o = head_way_i[pid_index(current_head, NumPids)];
  assign inst_dirty_o = dirty_now;
  // A lock chain released as poisoned installs the unlock's line dirty, as
  // it stood, and only a failed fill gives its way back
  assign inst_fail_o = (w1_valid_q ? !w1_ok : (chain_status_q != ST_OK)) && !dirty_now;
  assign inst_data_o = w1_valid_q ? merged_line : work_q;
  assign close_valid_o = inst_valid_o && inst_ready_i;
  assign close_head_o = current_head;

  // Select
  logic                continue_valid;
  logic [PidWidth-1:0] continue_pid;
  logic                start_ok;
  logic                sel_valid;
  logic [PidWidth-1:0] sel_pid;
  logic                sel_first;
  logic                sel_from_queue;
  logic                close_failed;

  assign continue_valid = at_chain && has_next_i[pid_index(after_pid, NumPids)];
  assign continue_pid = next_pid_i[pid_index(after_pid, NumPids)];
  assign start_ok = tail_now || (!w1_valid_q && !hold_q);
  assign close_failed = tail_now && !close_valid_o;

  // The tail's next link is read again next cycle, so its PID must not go
  // back to the pool yet even if its response is done.
  assign keep_valid_o = close_failed;
  assign keep_pid_o = after_pid;

  always_comb begin
    sel_valid      = 1'b0;
    sel_pid        = w1_pid_q;
    sel_first      = 1'b0;
    sel_from_queue = 1'b0;
    if (stall) begin
      // Read the payload again because the RAM outputs are not held
      sel_valid = 1'b1;
      sel_first = w1_first_q;
    end else if (continue_valid) begin
      sel_valid = 1'b1;
      sel_pid   = continue_pid;
    end else if (start_ok && squash_valid_q) begin
      sel_valid = 1'b1;
      sel_pid   = squash_pid_q;
      sel_first = 1'b1;
    end else if (start_ok && ready_valid_i) begin
      sel_valid      = 1'b1;
      sel_pid        = ready_pid_i;
      sel_first      = 1'b1;
      sel_from_queue = 1'b1;
    end
  end

  assign ready_pop_o        = sel_from_queue;
  assign line_rd_valid_o    = sel_valid && sel_first;
  assign payload_rd_valid_o = sel_valid;
  assign payload_rd_pid_o   = sel_pid;

  // The line RAM is read only for a head that starts, so its address comes
  // from registers and the ready queue and never waits for the select. A
  // head that stalls is not read again, and its line waits in the working
  // register, which no chain needs while a head is in the apply stage.
  assign line_rd_pid_o      = squash_valid_q ? squash_pid_q : ready_pid_i;

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q     <= 1'b0;
      w1_pid_q       <= '0;
      w1_first_q     <= 1'b0;
      hold_q         <= 1'b0;
      chain_head_q   <= '0;
      chain_status_q <= ST_OK;
      chain_dirty_q  <= 1'b0;
      last_q         <= '0;
      squash_valid_q <= 1'b0;
      squash_pid_q   <= '0;
    end else if (!stall) begin
      // A head selected in the cycle of a failed close is parked in the
      // squash register and started again once the chain closes.
      w1_valid_q <= sel_valid && !(close_failed && sel_first);
      w1_pid_q   <= sel_pid;
      w1_first_q <= sel_first;

      if (apply) begin
        chain_head_q   <= w1_head;
        chain_status_q <= w1_status;
        chain_dirty_q  <= dirty_now;
        last_q         <= w1_pid_q;
      end

      if (close_failed) begin
        hold_q <= 1'b1;
      end else if (continue_valid || close_valid_o) begin
        hold_q <= 1'b0;
      end

      if (close_failed && sel_first) begin
        squash_valid_q <= 1'b1;
        squash_pid_q   <= sel_pid;
      end else if (sel_first) begin
        squash_valid_q <= 1'b0;
      end
    end
  end

  // Working line
  always_ff @(posedge clk_i) begin
    if (apply) begin
      work_q <= merged_line;
    end else if (stall && w1_first_q && !first_held_q) begin
      work_q <= line_rd_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_held_q <= 1'b0;
    end else begin
      first_held_q <= stall && w1_first_q;
    end
  end

  // Relinking. Each kept entry is linked behind the kept one before it, and
  // a served entry behind a kept one cuts that link, so the kept entries
  // always form a proper chain. No append can touch these links, because
  // appends go to the tail, which the walk has not passed.
  assign link_valid_o   = apply && w1_keep && kept_valid_q;
  assign link_from_o    = kept_tail_q;
  assign link_to_o      = w1_pid_q;
  assign cut_valid_o    = apply && !w1_keep && !w1_first_q && kept_valid_q;
  assign cut_pid_o      = kept_tail_q;
  assign relink_valid_o = close_valid_o && kept_valid_q;
  assign relink_head_o  = kept_first_q;
  assign relink_tail_o  = kept_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= 1'b0;
      owner_q       <= '0;
      lock_pend_q   <= 1'b0;
      lock_pid_q    <= '0;
      kept_valid_q  <= 1'b0;
      kept_first_q  <= '0;
      kept_tail_q   <= '0;
    end else if (close_valid_o) begin
      owner_valid_q <= 1'b0;
      lock_pend_q   <= 1'b0;
      kept_valid_q  <= 1'b0;
    end else if (apply && LockEn) begin
      if (w1_first_q) begin
        owner_valid_q <= 1'b0;
        lock_pend_q   <= 1'b0;
        kept_valid_q  <= 1'b0;
      end
      if (w1_take) begin
        owner_valid_q <= 1'b1;
        owner_q       <= w1_ctl.requester;
        lock_pend_q   <= 1'b1;
        lock_pid_q    <= w1_pid_q;
      end
      if (w1_keep) begin
        kept_valid_q <= 1'b1;
        kept_tail_q  <= w1_pid_q;
        if (!kept_valid_q) kept_first_q <= w1_pid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (apply && w1_take) lock_line_q <= merged_line;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q <= 1'b0;
      late_pid_q   <= '0;
      late_owner_q <= '0;
    end else if (late_set) begin
      late_valid_q <= 1'b1;
      late_pid_q   <= lock_pid_q;
      late_owner_q <= owner_q;
    end else if (late_emit) begin
      late_valid_q <= 1'b0;
    end
  end

  // Walk checks
`ifndef SYNTHESIS
  a_no_apply_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |-> !w1_valid_q);
  a_rel_only_applied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_valid_o |-> apply || lock_emit || late_emit);
  a_lock_answer_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_sel |-> lock_ctl.requester == owner_q);
  a_late_answer_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      late_valid_q |-> late_ctl.requester == late_owner_q);
  a_one_held_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(late_valid_q && lock_sel));
  a_spill_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_wr_valid_o |-> !beat_busy_i);
  a_line_read_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_rd_valid_o && !stall |-> line_rd_pid_o == sel_pid);
  a_line_held_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_held_q |-> w1_valid_q && w1_first_q);
  a_pop_only_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_pop_o |-> ready_valid_i);
  a_squash_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_from_queue |-> !squash_valid_q);
  a_keep_needs_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply && w1_keep |-> owner_valid_q);
  a_owner_one_read_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply && owner_valid_q && !w1_first_q && w1_ctl.op == OP_READ_LOCK |-> w1_keep);
  a_lock_walk_closes_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_valid_o && owner_now |-> hold_q && (lock_emit || late_set));
  a_failed_entry_changes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply && !w1_ok |-> !w1_merge && !w1_take && !w1_keep);
  a_lock_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inst_valid_o && owner_now |-> !inst_fail_o);
  a_inst_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_valid_o && !inst_fail_o |-> !$isunknown(
      inst_data_o
  ));
`endif

endmodule
