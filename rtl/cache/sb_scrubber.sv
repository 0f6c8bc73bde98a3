// Background scrubber of one cache engine. We read one set in every period
// of the programmed interval, in a slot the front end leaves free, and the
// slot walks down the pipeline as a read of every way of that set. Errors are
// handled as a request would handle them, except that no one is answered.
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

    // Stage valids and the set being read
    output logic               s1_o,
    output logic               s2_o,
    output logic               s3_o,
    output logic               s4_o,
    output logic [SetBits-1:0] set_o,

    // S2: tag word and its flags
    input logic [Ways-1:0][TagBits-1:0] tag_word_i,
    input logic [Ways-1:0]              tag_single_i,
    input logic [Ways-1:0]              tag_double_i,

    // S3: way states, a fresher tag word in the pipeline, writes still
    // heading for the queue
    input  sb_pkg::line_state_e [Ways-1:0]              state_i,
    input  logic                                        tag_fwd_i,
    input  logic                                        dwq_busy_i,
    output logic                                        tag_wr_o,
    output logic                [Ways-1:0]              tag_drop_o,
    output logic                [Ways-1:0]              tag_double_o,
    output logic                [Ways-1:0][TagBits-1:0] tag_word_o,

    // S4: lines and flags of every way
    input  logic [Ways-1:0][LineBits-1:0] line_i,
    input  logic [Ways-1:0][Granules-1:0] single_i,
    input  logic [Ways-1:0][Granules-1:0] double_i,
    output logic [Ways-1:0]               double_o,

    // S5: corrected line for the write queue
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

  // Period and slot. A set read asked for at the end of a period starts the
  // next one, which may then take a free cycle of its own as early as six
  // cycles later.
  logic [       15:0] wait_q;
  logic [ Stages-1:0] stage_q;
  logic [SetBits-1:0] set_q;
  logic               done_q;
  logic               busy;
  logic               due;
  logic               take;

  assign busy       = |stage_q;
  assign due        = interval_i != '0 && wait_q >= interval_i - 16'd1;
  assign slot_req_o = due && !done_q && !busy && !slot_block_i;
  assign take       = interval_i != '0 && !done_q && !busy && idle_i && !take_block_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q  <= '0;
      stage_q <= '0;
      set_q   <= '0;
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
      if (stage_q[Stages-1]) set_q <= set_q + SetBits'(1);
    end
  end

  assign s1_o  = stage_q[0];
  assign s2_o  = stage_q[1];
  assign s3_o  = stage_q[2];
  assign s4_o  = stage_q[3];
  assign set_o = set_q;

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

  // S3: tag errors of live ways, and the ways whose data we check
  logic [Ways-1:0] tag_single;
  logic [Ways-1:0] tag_double;
  logic [Ways-1:0] check_way;
  logic [Ways-1:0] droppable;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      tag_single[w] = stage_q[2] && !tag_fwd_i && single_q[w] && state_i[w] != LINE_INVALID;
      tag_double[w] = stage_q[2] && !tag_fwd_i && double_q[w] && state_i[w] != LINE_INVALID;
      droppable[w]  = state_i[w] inside {LINE_CLEAN, LINE_DIRTY};
      tag_drop_o[w] = tag_double[w] && droppable[w];
      check_way[w]  = state_i[w] inside {LINE_CLEAN, LINE_DIRTY, LINE_LOCKED} && !tag_drop_o[w];
    end
  end

  assign tag_wr_o     = |{tag_single, tag_double};
  assign tag_double_o = tag_double;
  assign tag_word_o   = word_q;

  // S3 to S4
  logic [Ways-1:0] check_q;
  logic [Ways-1:0] droppable_q;
  logic            dwq_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q     <= '0;
      droppable_q <= '0;
      dwq_busy_q  <= 1'b0;
    end else if (stage_q[2]) begin
      check_q     <= check_way;
      droppable_q <= droppable & ~tag_drop_o;
      dwq_busy_q  <= dwq_busy_i;
    end
  end

  // S4: data errors by way
  logic [   Ways-1:0] way_single;
  logic [   Ways-1:0] way_double;
  logic               fix;
  logic [WayBits-1:0] fix_way;
  logic [WayBits-1:0] err_way;

  always_comb begin
    fix     = 1'b0;
    fix_way = '0;
    err_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      way_single[w] = stage_q[3] && check_q[w] && |single_i[w];
      way_double[w] = stage_q[3] && check_q[w] && |double_i[w];
      if (way_single[w] && !way_double[w]) begin
        fix     = 1'b1;
        fix_way = WayBits'(w);
      end
      if (way_single[w] || way_double[w]) err_way = WayBits'(w);
    end
  end

  // S5: counts from registered flags. Only the granules of the way that goes
  // back are counted as corrected, and the other ways are counted on the
  // pass that corrects them.
  logic [Granules-1:0]               count_single_q;
  logic [    Ways-1:0][Granules-1:0] count_double_q;
  logic                              count_fix_q;
  logic [ IncBits-1:0]               data_single_count;
  logic [ IncBits-1:0]               data_double_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_single_q <= '0;
      count_double_q <= '0;
      count_fix_q    <= 1'b0;
    end else begin
      count_single_q <= single_i[fix_way];
      count_fix_q    <= fix && !dwq_busy_q;
      for (int w = 0; w < Ways; w++) begin
        count_double_q[w] <= (stage_q[3] && check_q[w]) ? double_i[w] : '0;
      end
    end
  end

  always_comb begin
    data_single_count = '0;
    data_double_count = '0;
    for (int g = 0; g < Granules; g++) begin
      data_single_count = data_single_count + IncBits'(count_fix_q && count_single_q[g]);
    end
    for (int w = 0; w < Ways; w++) begin
      for (int g = 0; g < Granules; g++) begin
        data_double_count = data_double_count + IncBits'(count_double_q[w][g]);
      end
    end
  end

  assign double_o = way_double & droppable_q;

  // S5: one corrected line a pass, and only when no newer write to the set
  // can be on its way to the queue, so the bank line is the latest
  logic [LineIdxBits-1:0] fix_line;

  assign fix_line = {word_q[fix_way], set_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid_o <= 1'b0;
      push_way_o   <= '0;
      push_line_o  <= '0;
    end else begin
      push_valid_o <= fix && !dwq_busy_q;
      push_way_o   <= fix_way;
      push_line_o  <= fix_line;
    end
  end

  always_ff @(posedge clk_i) begin
    push_data_o <= line_i[fix_way];
  end

  // Events
  logic [IncBits-1:0] tag_single_count;
  logic [IncBits-1:0] tag_double_count;

  always_comb begin
    tag_single_count = '0;
    tag_double_count = '0;
    for (int w = 0; w < Ways; w++) begin
      tag_single_count = tag_single_count + IncBits'(tag_single[w]);
      tag_double_count = tag_double_count + IncBits'(tag_double[w]);
    end
  end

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
      data_err_valid_o  <= |{way_single, way_double};
      data_err_double_o <= |way_double;
      data_err_line_o   <= {word_q[err_way], set_q};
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fix |-> way_single[fix_way] && !way_double[fix_way]);
`endif

endmodule
