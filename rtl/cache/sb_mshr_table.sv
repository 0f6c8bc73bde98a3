// Chain table and target CAM of the outstanding manager. Every PID has an
// entry in flops with its request, line, links and the flags that keep it
// busy. Heads sit in the CAM by line, and the release engine's close, link,
// cut and relink events edit the chains. A PID goes back to the pool once it
// owes no apply, no response and no close.
module sb_mshr_table
  import sb_pkg::*;
#(
    parameter cfg_t CFG = CfgQpc,
    localparam int unsigned NumPids = CFG.pids,
    localparam int unsigned LineIdxBits = line_index_bits(CFG),
    localparam int unsigned WayBits = $clog2(CFG.ways)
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
    output logic                   lookup_lost_o,
    input  logic [    NumPids-1:0] parked_i,
    input  logic [    NumPids-1:0] lost_i,

    // Invalidate that hides a pending chain
    input logic                hide_valid_i,
    input logic [PidWidth-1:0] hide_pid_i,

    // Command from S3
    input logic                   cmd_new_head_i,
    input logic                   cmd_append_i,
    input logic                   cmd_new_entry_i,
    input logic                   cmd_unpark_i,
    input logic                   cmd_miss_i,
    input logic                   cmd_lock_i,
    input logic [   PidWidth-1:0] cmd_pid_i,
    input logic [   PidWidth-1:0] cmd_head_i,
    input logic [LineIdxBits-1:0] cmd_line_i,
    input logic [    WayBits-1:0] cmd_way_i,
    input ctl_t                   cmd_ctl_i,

    // Head states set by fills, poisoned write-backs and unlocks
    input logic                fill_done_i,
    input logic                fill_failed_i,
    input logic [PidWidth-1:0] fill_pid_i,
    input logic                poison_take_i,
    input logic [PidWidth-1:0] poison_pid_i,
    input logic                unlock_wr_i,
    input logic [PidWidth-1:0] unlock_wr_pid_i,
    input logic                unlock_wr_poison_i,

    // Release engine
    input  logic                   applied_valid_i,
    input  logic    [PidWidth-1:0] applied_pid_i,
    input  logic                   applied_done_i,
    input  status_e                applied_status_i,
    input  logic                   close_valid_i,
    input  logic    [PidWidth-1:0] close_head_i,
    output logic                   close_hidden_o,
    input  logic                   keep_valid_i,
    input  logic    [PidWidth-1:0] keep_pid_i,
    input  logic                   link_valid_i,
    input  logic    [PidWidth-1:0] link_from_i,
    input  logic    [PidWidth-1:0] link_to_i,
    input  logic                   cut_valid_i,
    input  logic    [PidWidth-1:0] cut_pid_i,
    input  logic                   relink_valid_i,
    input  logic    [PidWidth-1:0] relink_head_i,
    input  logic    [PidWidth-1:0] relink_tail_i,
    input  logic                   rsp_done_valid_i,
    input  logic    [PidWidth-1:0] rsp_done_pid_i,

    // Drained spilled response
    input logic                spill_done_i,
    input logic [PidWidth-1:0] spill_done_pid_i,

    // Entries
    output logic    [NumPids-1:0]                  busy_o,
    output logic    [NumPids-1:0]                  cam_o,
    output logic    [NumPids-1:0]                  hidden_o,
    output logic    [NumPids-1:0]                  apply_pend_o,
    output logic    [NumPids-1:0]                  rsp_pend_o,
    output logic    [NumPids-1:0]                  has_next_o,
    output logic    [NumPids-1:0]                  lock_chain_o,
    output logic    [NumPids-1:0][   PidWidth-1:0] next_o,
    output logic    [NumPids-1:0][   PidWidth-1:0] tail_o,
    output logic    [NumPids-1:0][LineIdxBits-1:0] line_o,
    output logic    [NumPids-1:0][    WayBits-1:0] way_o,
    output ctl_t    [NumPids-1:0]                  ctl_o,
    output status_e [NumPids-1:0]                  head_status_o,
    output status_e [NumPids-1:0]                  rsp_status_o,

    // PIDs returned to the pool
    output logic [NumPids-1:0] free_mask_o
);

  localparam int unsigned PidIndexBits = $clog2(NumPids);

  // Entry state
  logic    [     NumPids-1:0]                  busy_q;
  logic    [     NumPids-1:0]                  cam_q;
  logic    [     NumPids-1:0]                  hidden_q;
  logic    [     NumPids-1:0]                  apply_pend_q;
  logic    [     NumPids-1:0]                  rsp_pend_q;
  logic    [     NumPids-1:0]                  has_next_q;
  logic    [     NumPids-1:0]                  lock_chain_q;
  logic    [     NumPids-1:0][   PidWidth-1:0] next_q;
  logic    [     NumPids-1:0][   PidWidth-1:0] tail_q;
  logic    [     NumPids-1:0][LineIdxBits-1:0] line_q;
  logic    [     NumPids-1:0][    WayBits-1:0] way_q;
  ctl_t    [     NumPids-1:0]                  ctl_q;
  status_e [     NumPids-1:0]                  head_status_q;
  status_e [     NumPids-1:0]                  rsp_status_q;

  logic    [PidIndexBits-1:0]                  cmd_index;
  logic    [PidIndexBits-1:0]                  cmd_head_index;
  logic    [PidIndexBits-1:0]                  cmd_tail_index;

  assign cmd_index      = PidIndexBits'(pid_index(cmd_pid_i, NumPids));
  assign cmd_head_index = PidIndexBits'(pid_index(cmd_head_i, NumPids));
  assign cmd_tail_index = PidIndexBits'(pid_index(tail_q[cmd_head_index], NumPids));

  // Target CAM, heads only. A hidden head no longer matches.
  logic [NumPids-1:0] lookup_match;
  logic [NumPids-1:0] hidden_match;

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
  assign lookup_parked_o = |(lookup_match & parked_i);
  assign lookup_lost_o   = |(lookup_match & lost_i);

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
      if (cmd_new_entry_i) hidden_q[cmd_index] <= 1'b0;
      if (hide_valid_i) hidden_q[pid_index(hide_pid_i, NumPids)] <= 1'b1;
    end
  end

  // A hidden chain's close installs its line out of sight of later requests
  assign close_hidden_o = hidden_q[pid_index(close_head_i, NumPids)];

  // PID return
  logic [NumPids-1:0] apply_clear;
  logic [NumPids-1:0] rsp_clear;
  logic [NumPids-1:0] close_clear;
  logic [NumPids-1:0] walk_keep;

  always_comb begin
    walk_keep = '0;
    if (keep_valid_i) walk_keep[pid_index(keep_pid_i, NumPids)] = 1'b1;
  end

  always_comb begin
    apply_clear = '0;
    rsp_clear   = '0;
    close_clear = '0;
    if (applied_valid_i) begin
      apply_clear[pid_index(applied_pid_i, NumPids)] = 1'b1;
      if (applied_done_i) rsp_clear[pid_index(applied_pid_i, NumPids)] = 1'b1;
    end
    if (spill_done_i) rsp_clear[pid_index(spill_done_pid_i, NumPids)] = 1'b1;
    if (rsp_done_valid_i) rsp_clear[pid_index(rsp_done_pid_i, NumPids)] = 1'b1;
    if (close_valid_i) close_clear[pid_index(close_head_i, NumPids)] = 1'b1;
  end

  assign free_mask_o = busy_q & ~(apply_pend_q & ~apply_clear) & ~(rsp_pend_q & ~rsp_clear)
      & ~(cam_q & ~close_clear) & ~walk_keep;

  // Entry updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      cam_q        <= '0;
      apply_pend_q <= '0;
      rsp_pend_q   <= '0;
      has_next_q   <= '0;
      lock_chain_q <= '0;
    end else begin
      busy_q       <= busy_q & ~free_mask_o;
      apply_pend_q <= apply_pend_q & ~apply_clear;
      rsp_pend_q   <= rsp_pend_q & ~rsp_clear;
      cam_q        <= cam_q & ~close_clear;

      // Commands from S3
      if (cmd_new_entry_i) begin
        busy_q[cmd_index]       <= 1'b1;
        apply_pend_q[cmd_index] <= 1'b1;
        rsp_pend_q[cmd_index]   <= cmd_ctl_i.op != OP_PREFETCH;
        has_next_q[cmd_index]   <= 1'b0;
        lock_chain_q[cmd_index] <= cmd_lock_i;
        cam_q[cmd_index]        <= cmd_new_head_i;
      end
      if (cmd_append_i) has_next_q[cmd_tail_index] <= 1'b1;

      // Chain behind a lock taken by a walk
      if (link_valid_i) has_next_q[pid_index(link_from_i, NumPids)] <= 1'b1;
      if (cut_valid_i) has_next_q[pid_index(cut_pid_i, NumPids)] <= 1'b0;
      if (relink_valid_i) begin
        cam_q[pid_index(relink_head_i, NumPids)]        <= 1'b1;
        lock_chain_q[pid_index(relink_head_i, NumPids)] <= 1'b1;
      end
    end
  end

  // Entry payloads need no reset because each is written when its PID is taken
  always_ff @(posedge clk_i) begin
    if (cmd_new_entry_i) begin
      ctl_q[cmd_index]         <= cmd_ctl_i;
      line_q[cmd_index]        <= cmd_line_i;
      tail_q[cmd_index]        <= cmd_pid_i;
      head_status_q[cmd_index] <= ST_OK;
    end
    if (cmd_miss_i || cmd_lock_i) way_q[cmd_index] <= cmd_way_i;
    if (cmd_unpark_i) way_q[cmd_index] <= cmd_way_i;
    if (cmd_append_i) begin
      next_q[cmd_tail_index] <= cmd_pid_i;
      tail_q[cmd_head_index] <= cmd_pid_i;
    end
    if (link_valid_i) next_q[pid_index(link_from_i, NumPids)] <= link_to_i;
    if (relink_valid_i) begin
      tail_q[pid_index(relink_head_i, NumPids)] <= relink_tail_i;
      way_q[pid_index(relink_head_i, NumPids)]  <= way_q[pid_index(close_head_i, NumPids)];
    end
    if (fill_done_i)
      head_status_q[pid_index(fill_pid_i, NumPids)] <= fill_failed_i ? ST_HOST_ERR : ST_OK;
    if (poison_take_i) head_status_q[pid_index(poison_pid_i, NumPids)] <= ST_POISONED;
    if (unlock_wr_i)
      head_status_q[pid_index(
          unlock_wr_pid_i, NumPids
      )] <= unlock_wr_poison_i ? ST_POISONED : ST_OK;
    if (applied_valid_i) rsp_status_q[pid_index(applied_pid_i, NumPids)] <= applied_status_i;
  end

  assign busy_o        = busy_q;
  assign cam_o         = cam_q;
  assign hidden_o      = hidden_q;
  assign apply_pend_o  = apply_pend_q;
  assign rsp_pend_o    = rsp_pend_q;
  assign has_next_o    = has_next_q;
  assign lock_chain_o  = lock_chain_q;
  assign next_o        = next_q;
  assign tail_o        = tail_q;
  assign line_o        = line_q;
  assign way_o         = way_q;
  assign ctl_o         = ctl_q;
  assign head_status_o = head_status_q;
  assign rsp_status_o  = rsp_status_q;

  // Table invariants
`ifndef SYNTHESIS
  function automatic logic [NumPids-1:0] line_match(logic [LineIdxBits-1:0] line);
    logic [NumPids-1:0] match;
    for (int pid = 0; pid < NumPids; pid++) match[pid] = line_q[pid] == line;
    return match;
  endfunction

  a_new_pid_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_new_entry_i |-> !busy_q[cmd_index]);
  a_one_head_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lookup_match));
  a_new_head_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_new_head_i |-> (cam_q & line_match(
      cmd_line_i
  )) == '0);
  a_append_open_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_append_i |-> cam_q[cmd_head_index] && !has_next_q[cmd_tail_index]);
  a_free_only_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_mask_o & ~busy_q) == '0);
  a_close_open_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_valid_i |-> cam_q[pid_index(
      close_head_i, NumPids
  )] && !parked_i[pid_index(
      close_head_i, NumPids
  )]);
  a_apply_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      applied_valid_i |-> apply_pend_q[pid_index(
      applied_pid_i, NumPids
  )]);
  a_relink_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      relink_valid_i |-> close_valid_i && relink_head_i != close_head_i
      && apply_pend_q[pid_index(
      relink_head_i, NumPids
  )] && !has_next_q[pid_index(
      relink_tail_i, NumPids
  )]);
  a_link_apart_from_append :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_append_i && (link_valid_i || cut_valid_i)
      |-> cmd_tail_index != PidIndexBits'(pid_index(
      link_valid_i ? link_from_i : cut_pid_i, NumPids
  )));
  a_rsp_done_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_done_valid_i |-> rsp_pend_q[pid_index(
      rsp_done_pid_i, NumPids
  )] && !apply_pend_q[pid_index(
      rsp_done_pid_i, NumPids
  )]);
  a_spill_done_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spill_done_i |-> rsp_pend_q[pid_index(
      spill_done_pid_i, NumPids
  )] && !apply_pend_q[pid_index(
      spill_done_pid_i, NumPids
  )]);

  for (genvar pid = 0; pid < NumPids; pid++) begin : g_chain_checks
    a_chained_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        apply_pend_q[pid] && has_next_q[pid]
        |-> busy_q[pid_index(
        next_q[pid], NumPids
    )] && apply_pend_q[pid_index(
        next_q[pid], NumPids
    )]);
    a_head_has_tail :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cam_q[pid] |-> busy_q[pid] && busy_q[pid_index(
        tail_q[pid], NumPids
    )]);
  end
`endif

endmodule
