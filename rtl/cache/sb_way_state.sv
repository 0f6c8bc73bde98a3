// Way states, write-back marks and lost tags of one cache engine
//
// Every way has a line state and a mark, kept in flops because S3, the
// release engine's install and the ECC checks of S3, S5 and the scrubber may
// all change them in one cycle. S3 reads the row of its set. A fill-pending way whose tag
// is lost to a double-bit error is remembered here until its install, which
// then drops the line unless the walk locks it. A way installed for a set
// with parked misses is held for the one the wait queue woke, from the
// install until that miss's S3.
module sb_way_state
  import sb_pkg::*;
#(
    parameter  cfg_t        CFG         = CfgQpc,
    localparam int unsigned Ways        = CFG.ways,
    localparam int unsigned WayBits     = $clog2(CFG.ways),
    localparam int unsigned SetBits     = $clog2(CFG.sets),
    localparam int unsigned LineBits    = CFG.line_bytes * 8,
    localparam int unsigned LineIdxBits = line_index_bits(CFG)
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Row of the set at S2, for the bank reads that S2 picks
    input  logic        [SetBits-1:0] s2_set_i,
    output line_state_e [   Ways-1:0] s2_state_o,
    output wb_mark_e    [   Ways-1:0] s2_mark_o,
    output logic        [   Ways-1:0] s2_held_o,
    output logic        [   Ways-1:0] s2_inst_o,

    // The set at S3, its row and its updates
    input  logic        [SetBits-1:0] s3_set_i,
    output line_state_e [   Ways-1:0] s3_state_o,
    output wb_mark_e    [   Ways-1:0] s3_mark_o,
    output logic        [   Ways-1:0] s3_lost_o,
    output logic        [   Ways-1:0] s3_held_o,
    input  logic                      s3_hold_clear_i,
    input  logic        [WayBits-1:0] s3_hold_way_i,
    input  logic        [   Ways-1:0] s3_tag_double_i,
    input  logic        [   Ways-1:0] s3_tag_drop_i,
    input  logic                      s3_state_we_i,
    input  logic        [WayBits-1:0] s3_way_i,
    input  line_state_e               s3_new_state_i,
    input  logic                      s3_takes_way_i,
    input  logic        [WayBits-1:0] s3_victim_way_i,
    input  logic                      s3_mark_set_i,
    input  logic                      s3_mark_clear_i,

    // The request at S5: refetch, read-lock drop, data errors
    input logic               s5_valid_i,
    input logic [SetBits-1:0] s5_set_i,
    input logic [WayBits-1:0] s5_way_i,
    input logic               s5_hit_i,
    input logic               s5_double_i,
    input logic               s5_late_i,
    input logic               s5_lock_take_i,
    input logic               s5_lock_drop_i,
    input logic               s5_keep_i,

    // Scrub slot
    input  logic                      scrub_s3_i,
    input  logic                      scrub_s5_i,
    input  logic        [SetBits-1:0] scrub_set_i,
    output line_state_e [   Ways-1:0] scrub_state_o,
    input  logic        [   Ways-1:0] scrub_tag_drop_i,
    input  logic        [   Ways-1:0] scrub_tag_double_i,
    input  logic        [   Ways-1:0] scrub_double_i,

    // Install from the release engine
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
    input  logic                   dwq_inst_room_i,
    output logic                   dwq_inst_valid_o,
    output logic [    SetBits-1:0] dwq_inst_set_o,
    output logic [    WayBits-1:0] dwq_inst_way_o,
    output logic [LineIdxBits-1:0] dwq_inst_line_o,
    output logic [   LineBits-1:0] dwq_inst_data_o,

    // B response of a write-back that marked its way
    input logic                   mark_b_valid_i,
    input logic [LineIdxBits-1:0] mark_b_line_i,
    input logic [    WayBits-1:0] mark_b_way_i,
    input logic                   mark_b_err_i
);

  // The set of a line, whose tag bits are not needed here
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SetBits-1:0] set_of(logic [LineIdxBits-1:0] line);
    return line[SetBits-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Way states and write-back marks
  line_state_e [Ways-1:0] state_q[CFG.sets];
  wb_mark_e    [Ways-1:0] mark_q [CFG.sets];

  // Fill-pending ways whose tag was lost while their mark was taken by a
  // write-back in flight or failed (QPC only, after an unlock)
  logic        [Ways-1:0] lost_q [CFG.sets];

  // Ways held for a woken miss
  logic        [Ways-1:0] held_q [CFG.sets];

  // Rows of the S2, S3 and scrub sets
  assign s2_state_o    = state_q[s2_set_i];
  assign s2_mark_o     = mark_q[s2_set_i];
  assign s3_state_o    = state_q[s3_set_i];
  assign s3_mark_o     = mark_q[s3_set_i];
  assign s3_lost_o     = lost_q[s3_set_i];
  assign s2_held_o     = held_q[s2_set_i];
  assign s3_held_o     = held_q[s3_set_i];
  assign scrub_state_o = state_q[scrub_set_i];

  // A fill-pending way whose tag is lost keeps its state, and its install
  // drops the line instead. No pending way is marked hidden otherwise, so
  // the mark records the loss. A way whose mark waits for a B keeps that
  // mark, and the loss goes into lost_q.
  logic        [SetBits-1:0] tag_lost_set;
  logic        [   Ways-1:0] tag_double;
  line_state_e [   Ways-1:0] tag_state;
  wb_mark_e    [   Ways-1:0] tag_mark;
  logic        [   Ways-1:0] tag_lost;
  logic        [   Ways-1:0] tag_lost_flight;

  assign tag_lost_set = scrub_s3_i ? scrub_set_i : s3_set_i;
  assign tag_double   = scrub_s3_i ? scrub_tag_double_i : s3_tag_double_i;
  assign tag_state    = state_q[tag_lost_set];
  assign tag_mark     = mark_q[tag_lost_set];

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      tag_lost[w] = tag_double[w] && tag_state[w] == LINE_PENDING && tag_mark[w] == MARK_NONE;
      tag_lost_flight[w] = CFG.lock_en && tag_double[w] && tag_state[w] == LINE_PENDING
          && tag_mark[w] inside {MARK_FLIGHT, MARK_LOST};
    end
  end

  // Install from the release engine
  logic                      inst_take;
  logic        [SetBits-1:0] inst_set;
  line_state_e               inst_state;

  assign inst_ready_o = inst_fail_i || dwq_inst_room_i;
  assign inst_take    = inst_valid_i && inst_ready_o;
  assign inst_set     = set_of(inst_line_i);
  // A lock walk's read-lock holds its way, so only other installs drop a
  // line whose tag was lost, in an earlier cycle or in this one. Every
  // install clears the mark of the loss.
  logic inst_lost_mark;
  logic inst_lost_flight;
  logic inst_lost;

  assign inst_lost_mark = mark_q[inst_set][inst_way_i] == MARK_HIDDEN
      || (tag_lost[inst_way_i] && tag_lost_set == inst_set);
  assign inst_lost_flight = lost_q[inst_set][inst_way_i]
      || (tag_lost_flight[inst_way_i] && tag_lost_set == inst_set);
  assign inst_lost = (inst_lost_mark || inst_lost_flight) && !inst_lock_i;

  always_comb begin
    if (inst_fail_i || inst_lost) begin
      inst_state = LINE_INVALID;
    end else if (inst_lock_i) begin
      inst_state = LINE_LOCKED;
    end else begin
      inst_state = inst_dirty_i ? LINE_DIRTY : LINE_CLEAN;
    end
  end

  assign dwq_inst_valid_o = inst_take && !inst_fail_i && !inst_lost;
  assign dwq_inst_set_o   = inst_set;
  assign dwq_inst_way_o   = inst_way_i;
  assign dwq_inst_line_o  = inst_line_i;
  assign dwq_inst_data_o  = inst_data_i;

  // Ways of the S2 set that the install puts into the queue. When the
  // install's set is the S2 set, its loss is that of the S2 row, so the loss
  // is looked up by the registered S2 set and the install's line is only
  // compared with it. The lookup by the install's own set, a port, was too
  // slow for the bank pick's hold outputs.
  logic [Ways-1:0] s2_inst_drop;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      s2_inst_drop[w] = s2_mark_o[w] == MARK_HIDDEN || lost_q[s2_set_i][w]
          || ((tag_lost[w] || tag_lost_flight[w]) && tag_lost_set == s2_set_i);
      s2_inst_o[w] = inst_take && !inst_fail_i && inst_set == s2_set_i
          && inst_way_i == WayBits'(w) && (inst_lock_i || !s2_inst_drop[w]);
    end
  end

  // ECC state changes. A double-bit tag error drops its way at S3, and a
  // double-bit data error poisons a dirty line or drops a clean one, at S5
  // for a request and for the scrubber. The request at S3 and an
  // install write after them, so they win on the same way.
  logic [   Ways-1:0] ecc_drop;
  logic [SetBits-1:0] ecc_drop_set;
  logic               s5_bad;

  always_comb begin
    ecc_drop     = scrub_s3_i ? scrub_tag_drop_i : s3_tag_drop_i;
    ecc_drop_set = tag_lost_set;
  end

  assign s5_bad = s5_valid_i && s5_hit_i && s5_double_i && !s5_late_i;

  // A refetch drops its way, which its own or the hits' ahead writes and
  // read-locks may have left dirty or locked, since none of them took effect.
  // A read-lock that finds the error in a dirty line poisons it.
  line_state_e s5_state;

  assign s5_state = state_q[s5_set_i][s5_way_i];

  // Way state flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < CFG.sets; s++) begin
        for (int w = 0; w < Ways; w++) begin
          state_q[s][w] <= LINE_INVALID;
        end
      end
    end else begin
      for (int w = 0; w < Ways; w++) begin
        if (scrub_s5_i && scrub_double_i[w]) begin
          if (state_q[scrub_set_i][w] == LINE_DIRTY) state_q[scrub_set_i][w] <= LINE_POISONED;
          if (state_q[scrub_set_i][w] == LINE_CLEAN) state_q[scrub_set_i][w] <= LINE_INVALID;
        end
        if (ecc_drop[w]) state_q[ecc_drop_set][w] <= LINE_INVALID;
      end
      if (s5_bad) begin
        if (s5_state == LINE_DIRTY) state_q[s5_set_i][s5_way_i] <= LINE_POISONED;
        if (s5_state == LINE_CLEAN) state_q[s5_set_i][s5_way_i] <= LINE_INVALID;
      end
      if (s5_late_i && (s5_state inside {LINE_CLEAN, LINE_DIRTY}
          || (s5_lock_take_i && s5_state == LINE_LOCKED))) begin
        state_q[s5_set_i][s5_way_i] <= LINE_INVALID;
      end
      if (s5_lock_drop_i && !s5_late_i && s5_state == LINE_LOCKED) begin
        state_q[s5_set_i][s5_way_i] <= LINE_POISONED;
      end
      if (s3_state_we_i) begin
        state_q[s3_set_i][s3_way_i] <= s3_new_state_i;
      end
      if (inst_take) begin
        state_q[inst_set][inst_way_i] <= inst_state;
      end
    end
  end

  // Write-back marks. A write-back that leaves its line cached marks the
  // way until its B response, and a failed one leaves the mark until the
  // driver's invalidate or a flush drops the line. S3 touches only unmarked
  // or lost marks, and the B only marks in flight, so the two never meet.
  logic [SetBits-1:0] mark_b_set;

  assign mark_b_set = set_of(mark_b_line_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < CFG.sets; s++) begin
        for (int w = 0; w < Ways; w++) begin
          mark_q[s][w] <= MARK_NONE;
        end
      end
    end else begin
      if (mark_b_valid_i) begin
        mark_q[mark_b_set][mark_b_way_i] <= mark_b_err_i ? MARK_LOST : MARK_NONE;
      end
      for (int w = 0; w < Ways; w++) begin
        if (tag_lost[w]) mark_q[tag_lost_set][w] <= MARK_HIDDEN;
      end
      if (s3_takes_way_i) begin
        mark_q[s3_set_i][s3_victim_way_i] <= MARK_NONE;
      end
      if (inst_take && inst_lost_mark) begin
        mark_q[inst_set][inst_way_i] <= MARK_NONE;
      end else if (inst_take && inst_hidden_i && !inst_fail_i) begin
        mark_q[inst_set][inst_way_i] <= MARK_HIDDEN;
      end
      // A line that stays cached and whose write-back found a double-bit
      // error is never sent, so no B will clear its mark
      if (s5_valid_i && s5_keep_i && s5_double_i) begin
        mark_q[s5_set_i][s5_way_i] <= MARK_LOST;
      end
      if (s3_mark_set_i) begin
        mark_q[s3_set_i][s3_way_i] <= MARK_FLIGHT;
      end else if (s3_mark_clear_i) begin
        mark_q[s3_set_i][s3_way_i] <= MARK_NONE;
      end
    end
  end

  // Lost tags of marked pending ways. The mark stays for its B, and the
  // install clears the loss whether it drops the line or locks it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < CFG.sets; s++) begin
        lost_q[s] <= '0;
      end
    end else begin
      for (int w = 0; w < Ways; w++) begin
        if (tag_lost_flight[w]) lost_q[tag_lost_set][w] <= 1'b1;
      end
      if (inst_take) begin
        lost_q[inst_set][inst_way_i] <= 1'b0;
      end
    end
  end

  // Holds. The install sets one and the holder's S3 clears it. A held way
  // only becomes fill-pending again when its holder takes it, so the two
  // never meet on one way.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < CFG.sets; s++) begin
        held_q[s] <= '0;
      end
    end else begin
      if (s3_hold_clear_i) begin
        held_q[s3_set_i][s3_hold_way_i] <= 1'b0;
      end
      if (inst_take && inst_hold_i) begin
        held_q[inst_set][inst_way_i] <= 1'b1;
      end
    end
  end

  // Install and mark checks
`ifndef SYNTHESIS
  a_install_pending_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_take |-> state_q[inst_set][inst_way_i] == LINE_PENDING);
  a_s2_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_inst_o == ((dwq_inst_valid_o && inst_set == s2_set_i) ? Ways'(1) << inst_way_i : '0));
  a_install_apart_from_s3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_take && s3_state_we_i |-> !(inst_set == s3_set_i && inst_way_i == s3_way_i));
  a_lost_mark_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_take && inst_lost_mark |=> mark_q[$past(inst_set)][$past(inst_way_i)] == MARK_NONE);
  a_lost_tag_not_installed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_take && inst_lost |=> state_q[$past(inst_set)][$past(inst_way_i)] == LINE_INVALID);
  a_hold_on_free_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_take && inst_hold_i |-> !held_q[inst_set][inst_way_i]);
  a_hold_cleared_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_take && inst_hold_i && s3_hold_clear_i
      |-> !(inst_set == s3_set_i && inst_way_i == s3_hold_way_i));
  a_mark_b_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_b_valid_i |-> mark_q[mark_b_set][mark_b_way_i] == MARK_FLIGHT);
  a_mark_updates_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_b_valid_i && (s3_mark_set_i || s3_mark_clear_i)
      |-> !(mark_b_set == s3_set_i && mark_b_way_i == s3_way_i));
`endif

endmodule
