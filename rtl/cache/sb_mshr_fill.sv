// Fill tracking of the outstanding manager. A head that misses is fetched
// through a registered issue once no write-back of its line is left in the
// buffer, its beats are counted per PID, and a failed beat marks the whole
// fill. A head whose write-back was poisoned ends without a fetch, and a
// write-unlock's merged line fills a lock chain in place of one. Every
// completed head joins the ready queue for the release engine.
module sb_mshr_fill
  import sb_pkg::*;
#(
    parameter cfg_t CFG = CfgQpc,
    localparam int unsigned NumPids = CFG.pids,
    localparam int unsigned LineBits = CFG.line_bytes * 8,
    localparam int unsigned LineIdxBits = line_index_bits(CFG),
    localparam int unsigned SlotBits = $clog2(CFG.wb_slots),
    localparam int unsigned LineBeats = CFG.line_bytes / AxiBeatBytes,
    localparam int unsigned BeatBits = (LineBeats > 1) ? $clog2(LineBeats) : 1
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Command from S3
    input logic                cmd_new_head_i,
    input logic                cmd_new_entry_i,
    input logic                cmd_unpark_i,
    input logic                cmd_miss_i,
    input logic [PidWidth-1:0] cmd_pid_i,
    input logic                cmd_wb_wait_i,
    input logic [SlotBits-1:0] cmd_wb_slot_i,

    // Table
    input logic [NumPids-1:0][LineIdxBits-1:0] line_i,

    // Write-back buffer state and its S3 allocation
    input logic [CFG.wb_slots-1:0] wb_busy_i,
    input logic [CFG.wb_slots-1:0] wb_poisoned_i,
    input logic                    wb_alloc_valid_i,
    input logic [    SlotBits-1:0] wb_alloc_slot_i,
    input logic [ LineIdxBits-1:0] wb_alloc_line_i,

    // Fetch and fill beats
    output logic                    fetch_valid_o,
    input  logic                    fetch_ready_i,
    output logic [    PidWidth-1:0] fetch_pid_o,
    output logic [ LineIdxBits-1:0] fetch_line_o,
    input  logic                    rbeat_valid_i,
    input  logic [    PidWidth-1:0] rbeat_pid_i,
    input  logic [AxiRespWidth-1:0] rbeat_resp_i,
    output logic [    BeatBits-1:0] rbeat_index_o,

    // Failed fill, one cycle after its last beat
    output logic                    fill_err_valid_o,
    output logic [AxiRespWidth-1:0] fill_err_resp_o,
    output logic [ LineIdxBits-1:0] fill_err_line_o,

    // Write-unlock with a chain behind its lock
    input  logic                unlock_rel_valid_i,
    input  logic [PidWidth-1:0] unlock_rel_pid_i,
    input  logic [LineBits-1:0] unlock_rel_line_i,
    input  logic                unlock_rel_poison_i,
    output logic [         1:0] unlock_stage_free_o,

    // Completed heads, with the event that completed each
    output logic                fill_done_o,
    output logic                fill_failed_o,
    output logic                poison_take_o,
    output logic [PidWidth-1:0] poison_pid_o,
    output logic                unlock_wr_o,
    output logic [PidWidth-1:0] unlock_wr_pid_o,
    output logic [LineBits-1:0] unlock_wr_line_o,
    output logic                unlock_wr_poison_o,
    output logic                ready_valid_o,
    output logic [PidWidth-1:0] ready_pid_o,
    input  logic                ready_pop_i,

    // Heads that have seen their write-back slot poisoned
    output logic [ NumPids-1:0] lost_o
);

  localparam int unsigned PidIndexBits = $clog2(NumPids);

  logic [     NumPids-1:0]                   fetch_pend_q;
  logic [     NumPids-1:0]                   fetched_q;
  logic [     NumPids-1:0]                   wb_wait_q;
  logic [     NumPids-1:0][    SlotBits-1:0] wb_slot_q;
  logic [     NumPids-1:0]                   wb_match_q;
  logic [     NumPids-1:0][AxiRespWidth-1:0] fill_resp_q;
  logic [     NumPids-1:0][    BeatBits-1:0] beat_q;
  logic [PidIndexBits-1:0]                   cmd_index;

  assign cmd_index = PidIndexBits'(pid_index(cmd_pid_i, NumPids));

  // Write-back level check. wb_match_q says that the recorded slot still
  // holds the PID's line, so no slot's line is selected here. A head that has
  // seen its slot poisoned stays poisoned (lost_q) after the driver's
  // invalidate frees the slot, because it was granted before that
  // invalidate. Parked heads keep their slot for this, though they fetch
  // nothing until they are woken.
  logic [NumPids-1:0] wb_blocked;
  logic [NumPids-1:0] wb_seen;
  logic [NumPids-1:0] wb_poison;
  logic [NumPids-1:0] lost_q;

  always_comb begin
    for (int pid = 0; pid < NumPids; pid++) begin
      wb_blocked[pid] = wb_wait_q[pid] && wb_match_q[pid] && wb_busy_i[wb_slot_q[pid]];
      wb_seen[pid]    = wb_wait_q[pid] && wb_match_q[pid] && wb_poisoned_i[wb_slot_q[pid]];
      wb_poison[pid]  = wb_seen[pid] || lost_q[pid];
    end
  end

  // Fetch issue, registered so the request holds still until taken
  logic                fetch_valid_q;
  logic [PidWidth-1:0] fetch_pid_q;
  logic                fetch_load;
  logic [PidWidth-1:0] fetch_pick_pid;

  sb_mshr_offer #(
      .NumPids(NumPids)
  ) u_fetch_offer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (fetch_pend_q & ~wb_blocked & ~wb_poison),
      .ready_i   (fetch_ready_i),
      .replace_i (1'b0),
      .load_o    (fetch_load),
      .pick_pid_o(fetch_pick_pid),
      .valid_o   (fetch_valid_q),
      .pid_o     (fetch_pid_q)
  );

  assign fetch_valid_o = fetch_valid_q;
  assign fetch_pid_o   = fetch_pid_q;
  assign fetch_line_o  = line_i[pid_index(fetch_pid_q, NumPids)];

  // Fill beats
  logic [PidIndexBits-1:0] beat_index;
  logic                    beat_last;
  logic                    fill_done;
  logic [AxiRespWidth-1:0] held_resp;
  logic [AxiRespWidth-1:0] fill_resp;
  logic                    fill_failed;

  // A fill keeps the response of its first failed beat
  assign beat_index    = PidIndexBits'(pid_index(rbeat_pid_i, NumPids));
  assign beat_last     = (LineBeats == 1) || beat_q[beat_index] == BeatBits'(LineBeats - 1);
  assign fill_done     = rbeat_valid_i && beat_last;
  assign held_resp     = fill_resp_q[beat_index];
  assign fill_resp     = axi_resp_error(held_resp) ? held_resp : rbeat_resp_i;
  assign fill_failed   = axi_resp_error(fill_resp);
  assign rbeat_index_o = beat_q[beat_index];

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
        fill_err_line_q <= line_i[beat_index];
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
      .pop_i      (ready_pop_i),
      .pop_data_o (ready_pid_o),
      .empty_o    (ready_empty),
      .full_o     (ready_full),
      .count_o    (ready_count)
  );

  assign ready_valid_o = !ready_empty;

  // Fill state of each entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_pend_q <= '0;
      fetched_q    <= '0;
      wb_wait_q    <= '0;
      wb_match_q   <= '0;
      lost_q       <= '0;
      fill_resp_q  <= '0;
      beat_q       <= '0;
    end else begin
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
        fetch_pend_q[pid_index(fetch_pick_pid, NumPids)] <= 1'b0;
        fetched_q[pid_index(fetch_pick_pid, NumPids)]    <= 1'b1;
      end
      if (poison_take) fetch_pend_q[pid_index(poison_pick[PidWidth-1:0], NumPids)] <= 1'b0;

      lost_q <= lost_q | wb_seen;

      // Slot line match at each allocation of a recorded slot
      for (int pid = 0; pid < NumPids; pid++) begin
        if (wb_alloc_valid_i && wb_alloc_slot_i == wb_slot_q[pid]) begin
          wb_match_q[pid] <= wb_alloc_line_i == line_i[pid];
        end
      end

      // Commands from S3
      if (cmd_new_entry_i) begin
        fetch_pend_q[cmd_index] <= cmd_miss_i;
        wb_wait_q[cmd_index]    <= cmd_new_head_i && cmd_wb_wait_i;
        lost_q[cmd_index]       <= 1'b0;
        fill_resp_q[cmd_index]  <= AxiRespOkay;
        beat_q[cmd_index]       <= '0;
      end
      if (cmd_unpark_i) begin
        fetch_pend_q[cmd_index] <= 1'b1;
        wb_wait_q[cmd_index]    <= cmd_wb_wait_i;
      end

      // S3 found the line in the slot it records, and that slot is not free,
      // so it is not allocated at this edge. An allocation at this edge can
      // only be of the slot recorded before, so the new record wins.
      if (cmd_new_head_i || cmd_unpark_i) wb_match_q[cmd_index] <= 1'b1;
    end
  end

  // The slot is written when its PID is taken or unparked
  always_ff @(posedge clk_i) begin
    if (cmd_new_head_i || cmd_unpark_i) wb_slot_q[cmd_index] <= cmd_wb_slot_i;
  end

  assign fill_done_o        = fill_done;
  assign fill_failed_o      = fill_failed;
  assign poison_take_o      = poison_take;
  assign lost_o             = lost_q;
  assign poison_pid_o       = poison_pick[PidWidth-1:0];
  assign unlock_wr_o        = unlock_wr;
  assign unlock_wr_pid_o    = unlock_wr_pid;
  assign unlock_wr_line_o   = unlock_wr_line;
  assign unlock_wr_poison_o = unlock_wr_poison;

  // Issue, beat and stage checks
`ifndef SYNTHESIS
  a_ready_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_push |-> !ready_full && 32'(ready_count) < NumPids);
  a_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_valid_o && !fetch_ready_i |=> fetch_valid_o && $stable(
      fetch_pid_o
  ));
  a_beat_pid_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rbeat_valid_i |-> 32'(rbeat_pid_i) < NumPids);
  a_fill_err_is_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_err_valid_o |-> axi_resp_error(
      fill_err_resp_o
  ));
  a_unlock_stage_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_push |-> !stage_valid_q[1] || stage_pop);
  a_stage_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!stage_valid_q[1] || stage_valid_q[0])
      && (!stage_valid_q[0] || pid_in_range(
      stage_pid_q[0], NumPids
  )) && (!stage_valid_q[1] || (pid_in_range(
      stage_pid_q[1], NumPids
  ) && stage_pid_q[1] != stage_pid_q[0])));
  a_fetch_issue_fetched :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_valid_q |-> fetched_q[pid_index(
      fetch_pid_q, NumPids
  )]);
  a_lost_not_fetched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_valid_q |-> !lost_q[pid_index(fetch_pid_q, NumPids)]);
  a_beat_after_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rbeat_valid_i && fetch_valid_q |-> PidIndexBits'(pid_index(
      fetch_pid_q, NumPids
  )) != beat_index);
`endif

endmodule
