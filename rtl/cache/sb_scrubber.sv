// Background scrubber of one cache engine. We scrub one line in every period
// of the programmed interval, in a slot the front end leaves free, and the
// slot walks down the pipeline as a check of the whole tag word of its set and
// a read of the one bank that holds its way. The line's data flags are
// registered at S4 and acted on at S5, where a corrected line is queued from
// its register. Errors are handled as a request would handle them, except
// that no one is answered. A line whose bank word the data write queue is
// about to replace is not checked at all.
module sb_scrubber #(
    parameter  sb_pkg::cfg_t CFG         = sb_pkg::CfgQpc,
    localparam int unsigned  Ways        = CFG.ways,
    localparam int unsigned  WayBits     = $clog2(CFG.ways),
    localparam int unsigned  SetBits     = $clog2(CFG.sets),
    localparam int unsigned  LineBits    = CFG.line_bytes * 8,
    localparam int unsigned  LineIdxBits = sb_pkg::line_index_bits(CFG),
    localparam int unsigned  TagBits     = LineIdxBits - SetBits,
    localparam int unsigned  Granules    = LineBits / 64,
    localparam int unsigned  IncBits     = sb_pkg::CountIncBits
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic [15:0] interval_i,

    // Slot request, held off while the write queue asks for its own, and
    // cycles with no grant, which the write queue may take first
    input  logic slot_block_i,
    output logic slot_req_o,
    input  logic idle_i,
    input  logic take_block_i,

    // Stage valids and the line being scrubbed
    output logic               s1_o,
    output logic               s2_o,
    output logic               s3_o,
    output logic               s5_o,
    output logic [SetBits-1:0] set_o,
    output logic [WayBits-1:0] way_o,

    // S2: tag word and its flags
    input logic [Ways-1:0][TagBits-1:0] tag_word_i,
    input logic [Ways-1:0]              tag_single_i,
    input logic [Ways-1:0]              tag_double_i,

    // Way states of the set, a fresher tag word in the pipeline at S3,
    // writes still heading for the queue, and the line in the queue at S3 or
    // entering it at S3 or S4
    input  sb_pkg::line_state_e [Ways-1:0]              state_i,
    input  logic                                        tag_fwd_i,
    input  logic                                        dwq_busy_i,
    input  logic                                        queued_i,
    output logic                                        tag_wr_o,
    output logic                [Ways-1:0]              tag_drop_o,
    output logic                [Ways-1:0]              tag_double_o,
    output logic                [Ways-1:0][TagBits-1:0] tag_word_o,

    // S4: the bank line and its flags, from the array's read port
    input logic [LineBits-1:0] line_i,
    input logic [Granules-1:0] single_i,
    input logic [Granules-1:0] double_i,

    // S5: the way to poison or drop, and the corrected line for the queue
    output logic [       Ways-1:0] double_o,
    output logic                   push_valid_o,
    output logic [    WayBits-1:0] push_way_o,
    output logic [LineIdxBits-1:0] push_line_o,
    output logic [   LineBits-1:0] push_data_o,

    // Events, registered
    output logic                   tag_err_valid_o,
    output logic                   tag_err_double_o,
    output logic [    SetBits-1:0] tag_err_set_o,
    output logic                   data_err_valid_o,
    output logic                   data_err_double_o,
    output logic [LineIdxBits-1:0] data_err_line_o,
    output logic [    IncBits-1:0] corrected_o,
    output logic [    IncBits-1:0] uncorrected_o
);

  import sb_pkg::*;

  localparam int unsigned Stages = 5;
  localparam int unsigned LastSet = CFG.sets - 1;

  // Period and slot. A scrub asked for at the end of a period starts the
  // next one, which may then take a free cycle of its own as early as six
  // cycles later.
  logic [       15:0] wait_q;
  logic [ Stages-1:0] stage_q;
  logic [SetBits-1:0] set_q;
  logic [WayBits-1:0] way_q;
  logic               done_q;
  logic               busy;
  logic               due;
  logic               take;

  assign busy       = |stage_q;
  assign due        = interval_i != '0 && wait_q >= interval_i - 16'd1;
  assign slot_req_o = due && !done_q && !busy && !slot_block_i;
  assign take       = interval_i != '0 && !done_q && !busy && idle_i && !take_block_i;

  // The walk takes way 0 of every set in order, then way 1, and so on, so
  // each pass checks the tag word of the next set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q  <= '0;
      stage_q <= '0;
      set_q   <= '0;
      way_q   <= '0;
      done_q  <= 1'b0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], slot_req_o || take};
      if (slot_req_o || (due && done_q)) begin
        wait_q <= '0;
        done_q <= 1'b0;
      end else begin
        if (!due) wait_q <= wait_q + 16'd1;
        if (take) done_q <= 1'b1;
      end
      if (stage_q[Stages-1]) begin
        set_q <= set_q + SetBits'(1);
        if (32'(set_q) == LastSet) way_q <= way_q + WayBits'(1);
      end
    end
  end

  assign s1_o  = stage_q[0];
  assign s2_o  = stage_q[1];
  assign s3_o  = stage_q[2];
  assign s5_o  = stage_q[4];
  assign set_o = set_q;
  assign way_o = way_q;

  // S2 to S3
  logic [Ways-1:0][TagBits-1:0] word_q;
  logic [Ways-1:0]              single_q;
  logic [Ways-1:0]              double_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_q <= '0;
      double_q <= '0;
    end else if (stage_q[1]) begin
      single_q <= tag_single_i;
      double_q <= tag_double_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) word_q <= tag_word_i;
  end

  // S3: tag errors of live ways, and whether the scrubbed way's data counts
  logic [Ways-1:0] tag_single;
  logic [Ways-1:0] tag_double;
  logic            check;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      tag_single[w] = stage_q[2] && !tag_fwd_i && single_q[w] && state_i[w] != LINE_INVALID;
      tag_double[w] = stage_q[2] && !tag_fwd_i && double_q[w] && state_i[w] != LINE_INVALID;
      tag_drop_o[w] = tag_double[w] && state_i[w] inside {LINE_CLEAN, LINE_DIRTY};
    end
  end

  assign check = state_i[way_q] inside {LINE_CLEAN, LINE_DIRTY, LINE_LOCKED} && !tag_drop_o[way_q]
      && !queued_i;
  assign tag_wr_o = |{tag_single, tag_double};
  assign tag_double_o = tag_double;
  assign tag_word_o = word_q;

  // S3 to S5. The state class is kept so that S5 acts only on a way that
  // no request has turned into something else in between.
  logic check_q;
  logic clean_q;
  logic dirty_q;
  logic dwq_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q    <= 1'b0;
      clean_q    <= 1'b0;
      dirty_q    <= 1'b0;
      dwq_busy_q <= 1'b0;
    end else if (stage_q[2]) begin
      check_q    <= check;
      clean_q    <= check && state_i[way_q] == LINE_CLEAN;
      dirty_q    <= check && state_i[way_q] == LINE_DIRTY;
      dwq_busy_q <= dwq_busy_i;
    end
  end

  // S4: per-granule flags and the corrected line, registered. A line that
  // a request queues in this cycle leaves no flags.
  logic [Granules-1:0] line_single_q;
  logic [Granules-1:0] line_double_q;
  logic [LineBits-1:0] line_q;
  logic                judge;

  assign judge = check_q && !queued_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_single_q <= '0;
      line_double_q <= '0;
    end else if (stage_q[3]) begin
      line_single_q <= judge ? single_i : '0;
      line_double_q <= judge ? double_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[3]) line_q <= line_i;
  end

  // S5: the line's outcome. A line with single-bit errors only goes back to
  // its bank when no newer write to the cache can be on its way to the
  // queue, so the bank line is the latest.
  logic line_single;
  logic line_double;
  logic fix;

  assign line_single = stage_q[4] && |line_single_q;
  assign line_double = stage_q[4] && |line_double_q;
  assign fix         = line_single && !line_double && !dwq_busy_q;

  always_comb begin
    double_o = '0;
    if (line_double && ((clean_q && state_i[way_q] == LINE_CLEAN)
        || (dirty_q && state_i[way_q] == LINE_DIRTY))) begin
      double_o[way_q] = 1'b1;
    end
  end

  assign push_valid_o = fix;
  assign push_way_o   = way_q;
  assign push_line_o  = {word_q[way_q], set_q};
  assign push_data_o  = line_q;

  // Counts. The corrected granules count only when the line goes back, so an
  // error left in the bank is counted by the pass that corrects it.
  logic [IncBits-1:0] tag_single_count;
  logic [IncBits-1:0] tag_double_count;
  logic [IncBits-1:0] data_single_count;
  logic [IncBits-1:0] data_double_count;

  always_comb begin
    tag_single_count = '0;
    tag_double_count = '0;
    for (int w = 0; w < Ways; w++) begin
      tag_single_count = tag_single_count + IncBits'(tag_single[w]);
      tag_double_count = tag_double_count + IncBits'(tag_double[w]);
    end
  end

  always_comb begin
    data_single_count = '0;
    data_double_count = '0;
    for (int g = 0; g < Granules; g++) begin
      data_single_count = data_single_count + IncBits'(fix && line_single_q[g]);
      data_double_count = data_double_count + IncBits'(stage_q[4] && line_double_q[g]);
    end
  end

  // Events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_err_valid_o   <= 1'b0;
      tag_err_double_o  <= 1'b0;
      tag_err_set_o     <= '0;
      data_err_valid_o  <= 1'b0;
      data_err_double_o <= 1'b0;
      data_err_line_o   <= '0;
      corrected_o       <= '0;
      uncorrected_o     <= '0;
    end else begin
      tag_err_valid_o   <= tag_wr_o;
      tag_err_double_o  <= |tag_double;
      tag_err_set_o     <= set_q;
      data_err_valid_o  <= line_single || line_double;
      data_err_double_o <= line_double;
      data_err_line_o   <= push_line_o;
      corrected_o       <= data_single_count + tag_single_count;
      uncorrected_o     <= data_double_count + tag_double_count;
    end
  end

  // Slot checks
`ifndef SYNTHESIS
  a_one_slot_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_req_o |-> !busy);
  a_stopped_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) interval_i == '0 |-> !slot_req_o);
  a_take_or_ask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(slot_req_o && take));
  a_no_slot_in_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_req_o |-> !slot_block_i);
  a_fix_single_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fix |-> check_q && !line_double);
  a_line_stays_put :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy |=> $stable(
      set_q
  ) && $stable(
      way_q
  ) || $past(
      stage_q[Stages-1]
  ));
  a_flags_of_checked_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[4] && !check_q |-> line_single_q == '0 && line_double_q == '0);
  a_queued_line_not_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (stage_q[2] && queued_i |=> !check_q) and
      (stage_q[3] && queued_i |=> line_single_q == '0 && line_double_q == '0));
  a_queued_line_no_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[3] && !judge |=> double_o == '0 && !fix ##1 !data_err_valid_o);
  c_queued_at_s3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[2] && queued_i && state_i[way_q] inside {LINE_CLEAN, LINE_DIRTY, LINE_LOCKED});
  c_queued_at_s4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stage_q[3] && queued_i && check_q);
  c_walk_wraps_to_next_way :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[Stages-1] && 32'(set_q) == LastSet);
`endif

endmodule
