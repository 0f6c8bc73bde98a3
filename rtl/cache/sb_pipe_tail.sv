// S4 and S5 of the tag pipeline. S4 takes the line of a hit or a dirty victim
// from its bank, S5, the data write queue or the write-back buffer, and merges
// a write into it. The SECDED flags of each granule are registered with the
// line at the end of S4, and every decision that needs them (refetch, lock
// drop, poison, corrected-line push, counting) is taken at S5 from those
// registers. S5 is the response register and hands a merged or corrected line
// to the data write queue.
module sb_pipe_tail
  import sb_pkg::*;
#(
    parameter  cfg_t        CFG         = CfgQpc,
    localparam int unsigned Ways        = CFG.ways,
    localparam int unsigned WayBits     = $clog2(CFG.ways),
    localparam int unsigned SetBits     = $clog2(CFG.sets),
    localparam int unsigned LineBits    = CFG.line_bytes * 8,
    localparam int unsigned LineBytes   = CFG.line_bytes,
    localparam int unsigned LineIdxBits = line_index_bits(CFG),
    localparam int unsigned TagBits     = LineIdxBits - SetBits,
    localparam int unsigned Granules    = LineBits / 64
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // The request leaving S3
    input logic                                     s3_valid_i,
    input ctl_t                                     s3_ctl_i,
    input logic      [    SetBits-1:0]              s3_set_i,
    input logic      [    WayBits-1:0]              s3_way_i,
    input logic      [LineIdxBits-1:0]              s3_line_i,
    input logic                                     s3_hit_i,
    input logic                                     s3_unlock_rel_i,
    input logic      [   PidWidth-1:0]              s3_unlock_pid_i,
    input logic                                     s3_rel_poison_i,
    input logic                                     s3_write_i,
    input logic                                     s3_rsp_i,
    input logic                                     s3_again_i,
    input logic                                     s3_keep_i,
    input status_e                                  s3_status_i,
    input line_src_e                                s3_src_i,
    input logic                                     s3_victim_i,
    input logic                                     s3_tag_valid_i,
    input logic      [    SetBits-1:0]              s3_tag_set_i,
    input logic      [       Ways-1:0][TagBits-1:0] s3_tag_word_i,
    input logic                                     s3_refetch_i,
    input logic                                     s3_lock_take_i,
    input logic                                     s3_own_i,
    input logic                                     s3_count_hit_i,
    // The bank word was checked by the hit now at S5, which counts its errors
    input logic                                     s3_repeat_i,
    input logic      [   LineBits-1:0]              s3_data_i,
    input logic      [  LineBytes-1:0]              s3_mask_i,
    input logic      [LineIdxBits-1:0]              s3_victim_line_i,

    // S4 and S5 as S3 sees them, for its hazards, its forwarding and the way
    // updates
    output logic                                s4_valid_o,
    output logic                                s4_replay_o,
    output logic [    SetBits-1:0]              s4_set_o,
    output logic [    WayBits-1:0]              s4_way_o,
    output logic [LineIdxBits-1:0]              s4_line_o,
    output logic                                s4_hit_o,
    output logic                                s4_write_o,
    output logic                                s4_refetch_o,
    output logic                                s4_lock_take_o,
    output logic                                s4_tag_valid_o,
    output logic [    SetBits-1:0]              s4_tag_set_o,
    output logic [       Ways-1:0][TagBits-1:0] s4_tag_word_o,
    output logic                                s5_tag_valid_o,
    output logic [    SetBits-1:0]              s5_tag_set_o,
    output logic [       Ways-1:0][TagBits-1:0] s5_tag_word_o,
    output logic                                s5_pushes_o,
    output logic [    SetBits-1:0]              s5_set_o,
    output logic [    WayBits-1:0]              s5_way_o,
    output logic [LineIdxBits-1:0]              s5_line_idx_o,
    output logic                                s5_write_o,
    output logic                                s5_fix_o,
    output logic                                s5_request_o,
    output logic                                s5_hit_o,
    output logic                                s5_keep_o,
    output logic                                s5_replay_o,
    output logic                                s5_refetch_o,
    output logic                                s5_lock_take_o,
    output logic                                s5_late_o,
    output logic                                s5_lock_drop_o,
    output logic                                s5_double_o,

    // Line sources at S4
    input  logic [LineBits-1:0] data_rd_line_i,
    input  logic [Granules-1:0] data_rd_single_i,
    input  logic [Granules-1:0] data_rd_double_i,
    output logic [ SetBits-1:0] dwq_fwd_set_o,
    output logic [ WayBits-1:0] dwq_fwd_way_o,
    input  logic                dwq_fwd_hit_i,
    input  logic [LineBits-1:0] dwq_fwd_data_i,
    input  logic [LineBits-1:0] wb_rd_data_i,

    // Write-unlock with waiters
    output logic                unlock_rel_valid_o,
    output logic [PidWidth-1:0] unlock_rel_pid_o,
    output logic [LineBits-1:0] unlock_rel_line_o,
    output logic                unlock_poison_o,

    // Refetch of a hit on a clean line, and the read-lock it gives back
    output logic [      LineBits-1:0] retry_s5_data_o,
    output logic [     LineBytes-1:0] retry_s5_mask_o,
    output logic                      retry_late_stage_o,
    output logic                      retry_late_valid_o,
    output logic                      retry_late_own_o,
    output ctl_t                      retry_late_ctl_o,
    output logic                      credit_late_hold_o,
    output logic [RequesterWidth-1:0] credit_late_requester_o,
    output logic [    NumClients-1:0] lock_young_o,
    output logic                      lock_drop_o,
    output logic                      lock_drop_keep_o,
    output logic [RequesterWidth-1:0] lock_drop_requester_o,

    // Victim data into its write-back slot at S4, and its poison a cycle
    // later
    output logic                wb_vdata_valid_o,
    output logic [LineBits-1:0] wb_vdata_o,
    output logic                wb_vdata_poison_o,

    // Response register, and the lines it and the scrubber queue
    output logic                      s5_valid_o,
    output logic                      s5_again_o,
    output ctl_t                      s5_ctl_o,
    output status_e                   s5_status_o,
    output logic    [   LineBits-1:0] s5_line_o,
    input  logic                      dwq_inst_room_i,
    output logic                      dwq_push_valid_o,
    output logic    [    SetBits-1:0] dwq_push_set_o,
    output logic    [    WayBits-1:0] dwq_push_way_o,
    output logic    [LineIdxBits-1:0] dwq_push_line_o,
    output logic    [   LineBits-1:0] dwq_push_data_o,
    input  logic    [    SetBits-1:0] scrub_set_i,
    input  logic                      scrub_push_valid_i,
    input  logic    [    WayBits-1:0] scrub_push_way_i,
    input  logic    [LineIdxBits-1:0] scrub_push_line_i,
    input  logic    [   LineBits-1:0] scrub_push_data_i,

    // Events
    output logic                   ecc_data_valid_o,
    output logic [   Granules-1:0] ecc_data_single_o,
    output logic [   Granules-1:0] ecc_data_double_o,
    output logic [LineIdxBits-1:0] ecc_data_line_o,
    output logic                   count_hit_o,
    output logic                   func_hit_valid_o,
    output logic [  FuncWidth-1:0] func_hit_func_o
);

  typedef logic [Ways-1:0][TagBits-1:0] tag_word_t;

  // S4 registers
  logic                        s4_valid_q;
  ctl_t                        s4_ctl_q;
  logic      [   LineBits-1:0] s4_data_q;
  logic      [  LineBytes-1:0] s4_mask_q;
  logic      [    SetBits-1:0] s4_set_q;
  logic      [    WayBits-1:0] s4_way_q;
  logic      [LineIdxBits-1:0] s4_line_q;
  logic                        s4_hit_q;
  logic                        s4_unlock_rel_q;
  logic      [   PidWidth-1:0] s4_unlock_pid_q;
  logic                        s4_rel_poison_q;
  logic                        s4_write_q;
  logic                        s4_rsp_q;
  logic                        s4_again_q;
  logic                        s4_keep_q;
  status_e                     s4_status_q;
  line_src_e                   s4_src_q;
  logic                        s4_victim_q;
  logic                        s4_tag_valid_q;
  logic      [    SetBits-1:0] s4_tag_set_q;
  tag_word_t                   s4_tag_word_q;
  logic      [LineIdxBits-1:0] s4_victim_line_q;
  logic                        s4_refetch_q;
  logic                        s4_lock_take_q;
  logic                        s4_own_q;
  logic                        s4_repeat_q;

  // S5 registers
  logic                        s5_valid_q;
  logic                        s5_rsp_q;
  logic                        s5_again_q;
  ctl_t                        s5_ctl_q;
  status_e                     s5_status_q;
  logic      [   LineBits-1:0] s5_line_q;
  logic      [   LineBits-1:0] s5_data_q;
  logic      [  LineBytes-1:0] s5_mask_q;
  logic                        s5_write_q;
  logic      [    SetBits-1:0] s5_set_q;
  logic      [    WayBits-1:0] s5_way_q;
  logic      [LineIdxBits-1:0] s5_line_idx_q;
  logic                        s5_tag_valid_q;
  logic      [    SetBits-1:0] s5_tag_set_q;
  tag_word_t                   s5_tag_word_q;
  logic                        s5_hit_q;
  logic                        s5_keep_q;
  logic                        s5_victim_q;
  logic                        s5_refetch_q;
  logic                        s5_lock_take_q;
  logic                        s5_own_q;
  logic                        s5_check_q;
  logic                        s5_fix_want_q;
  logic                        s5_count_hit_q;
  logic                        s5_scrub_fixed_q;
  logic                        s5_repeat_q;
  logic      [LineIdxBits-1:0] s5_ecc_line_q;
  logic      [   Granules-1:0] s5_single_q;
  logic      [   Granules-1:0] s5_double_q;

  // S3 to S4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q      <= 1'b0;
      s4_ctl_q        <= '0;
      s4_set_q        <= '0;
      s4_way_q        <= '0;
      s4_line_q       <= '0;
      s4_hit_q        <= 1'b0;
      s4_unlock_rel_q <= 1'b0;
      s4_unlock_pid_q <= '0;
      s4_rel_poison_q <= 1'b0;
      s4_write_q      <= 1'b0;
      s4_rsp_q        <= 1'b0;
      s4_again_q      <= 1'b0;
      s4_keep_q       <= 1'b0;
      s4_status_q     <= ST_OK;
      s4_src_q        <= SRC_NONE;
      s4_victim_q     <= 1'b0;
      s4_tag_valid_q  <= 1'b0;
      s4_tag_set_q    <= '0;
      s4_refetch_q    <= 1'b0;
      s4_lock_take_q  <= 1'b0;
      s4_own_q        <= 1'b0;
      s4_repeat_q     <= 1'b0;
    end else begin
      s4_valid_q      <= s3_valid_i;
      s4_ctl_q        <= s3_ctl_i;
      s4_set_q        <= s3_set_i;
      s4_way_q        <= s3_way_i;
      s4_line_q       <= s3_line_i;
      s4_hit_q        <= s3_hit_i;
      s4_unlock_rel_q <= s3_unlock_rel_i;
      s4_unlock_pid_q <= s3_unlock_pid_i;
      s4_rel_poison_q <= s3_rel_poison_i;
      s4_write_q      <= s3_write_i;
      s4_rsp_q        <= s3_rsp_i;
      s4_again_q      <= s3_again_i;
      s4_keep_q       <= s3_keep_i;
      s4_status_q     <= s3_status_i;
      s4_src_q        <= s3_src_i;
      s4_victim_q     <= s3_victim_i;
      s4_tag_valid_q  <= s3_tag_valid_i;
      s4_tag_set_q    <= s3_tag_set_i;
      s4_refetch_q    <= s3_refetch_i;
      s4_lock_take_q  <= s3_lock_take_i;
      s4_own_q        <= s3_own_i;
      s4_repeat_q     <= s3_repeat_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_data_q        <= s3_data_i;
    s4_mask_q        <= s3_mask_i;
    s4_tag_word_q    <= s3_tag_word_i;
    s4_victim_line_q <= s3_victim_line_i;
  end

  // S4: which lines are checked. Nothing at S4 looks at the flags themselves,
  // which only go into the S5 registers. A line forwarded from S5 carries the
  // double-bit flags of the request ahead.
  logic                s4_data_check;
  logic [Granules-1:0] s4_single;
  logic [Granules-1:0] s4_double;

  assign s4_data_check = s4_valid_q && s4_src_q == SRC_BANK && (s4_hit_q || s4_victim_q);

  always_comb begin
    s4_single = '0;
    s4_double = '0;
    if (s4_data_check) begin
      s4_single = data_rd_single_i;
      s4_double = data_rd_double_i;
    end else if (s4_valid_q && s4_src_q == SRC_S5) begin
      s4_double = s5_double_q;
    end
  end

  // S4: line select and byte merge
  logic [LineBits-1:0] s4_base;
  logic [LineBits-1:0] s4_line;

  always_comb begin
    case (s4_src_q)
      SRC_BANK: s4_base = data_rd_line_i;
      SRC_S5:   s4_base = s5_line_q;
      SRC_DWQ:  s4_base = dwq_fwd_data_i;
      SRC_WB:   s4_base = wb_rd_data_i;
      default:  s4_base = '0;
    endcase
  end

  always_comb begin
    s4_line = s4_base;
    for (int b = 0; b < LineBytes; b++) begin
      if (s4_write_q && s4_mask_q[b]) s4_line[b*8+:8] = s4_data_q[b*8+:8];
    end
  end

  assign unlock_rel_valid_o = s4_valid_q && s4_unlock_rel_q;
  assign unlock_rel_pid_o   = s4_unlock_pid_q;
  assign unlock_rel_line_o  = s4_line;
  // The requests behind the lock are answered ST_POISONED if the line's
  // write-back failed before the unlock reached S3
  assign unlock_poison_o    = s4_rel_poison_q;

  assign dwq_fwd_set_o      = s4_set_q;
  assign dwq_fwd_way_o      = s4_way_q;
  assign wb_vdata_valid_o   = s4_victim_q;
  assign wb_vdata_o         = s4_base;

  // A request right behind the scrub slot reads a word from its bank before
  // the scrubber's correction of it has left S5, so we do not count its
  // single-bit errors again
  logic               scrub_fix_q;
  logic [SetBits-1:0] scrub_fix_set_q;
  logic [WayBits-1:0] scrub_fix_way_q;
  logic               s4_scrub_fixed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_fix_q     <= 1'b0;
      scrub_fix_set_q <= '0;
      scrub_fix_way_q <= '0;
    end else begin
      scrub_fix_q     <= scrub_push_valid_i;
      scrub_fix_set_q <= scrub_set_i;
      scrub_fix_way_q <= scrub_push_way_i;
    end
  end

  assign s4_scrub_fixed = (scrub_push_valid_i && scrub_set_i == s4_set_q
      && scrub_push_way_i == s4_way_q)
      || (scrub_fix_q && scrub_fix_set_q == s4_set_q && scrub_fix_way_q == s4_way_q);

  // Hits are counted at S5, where a hit that found a double-bit error is
  // answered ST_POISONED or refetched and is not counted
  logic s4_count_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_count_hit_q <= 1'b0;
    end else begin
      s4_count_hit_q <= s3_count_hit_i;
    end
  end

  // S4 to S5
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_rsp_q       <= 1'b0;
      s5_again_q     <= 1'b0;
      s5_ctl_q       <= '0;
      s5_status_q    <= ST_OK;
      s5_write_q     <= 1'b0;
      s5_set_q       <= '0;
      s5_way_q       <= '0;
      s5_line_idx_q  <= '0;
      s5_tag_valid_q <= 1'b0;
      s5_tag_set_q   <= '0;
    end else begin
      s5_rsp_q       <= s4_valid_q && s4_rsp_q;
      s5_again_q     <= s4_valid_q && s4_again_q;
      s5_ctl_q       <= s4_ctl_q;
      s5_status_q    <= s4_status_q;
      s5_write_q     <= s4_valid_q && s4_write_q;
      s5_set_q       <= s4_set_q;
      s5_way_q       <= s4_way_q;
      s5_line_idx_q  <= s4_line_q;
      s5_tag_valid_q <= s4_tag_valid_q;
      s5_tag_set_q   <= s4_tag_set_q;
    end
  end

  // S4 to S5: the request's state and the flags of its line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q       <= 1'b0;
      s5_hit_q         <= 1'b0;
      s5_keep_q        <= 1'b0;
      s5_victim_q      <= 1'b0;
      s5_refetch_q     <= 1'b0;
      s5_lock_take_q   <= 1'b0;
      s5_own_q         <= 1'b0;
      s5_check_q       <= 1'b0;
      s5_fix_want_q    <= 1'b0;
      s5_count_hit_q   <= 1'b0;
      s5_scrub_fixed_q <= 1'b0;
      s5_repeat_q      <= 1'b0;
      s5_ecc_line_q    <= '0;
      s5_single_q      <= '0;
      s5_double_q      <= '0;
    end else begin
      s5_valid_q       <= s4_valid_q;
      s5_hit_q         <= s4_valid_q && s4_hit_q;
      s5_keep_q        <= s4_valid_q && s4_keep_q;
      s5_victim_q      <= s4_valid_q && s4_victim_q;
      s5_refetch_q     <= s4_valid_q && s4_refetch_q;
      s5_lock_take_q   <= s4_valid_q && s4_lock_take_q;
      s5_own_q         <= s4_own_q;
      s5_check_q       <= s4_data_check;
      s5_fix_want_q    <= s4_data_check && s4_hit_q && !s4_write_q;
      s5_count_hit_q   <= s4_valid_q && s4_count_hit_q;
      s5_scrub_fixed_q <= s4_scrub_fixed;
      s5_repeat_q      <= s4_repeat_q;
      s5_ecc_line_q    <= s4_hit_q ? s4_line_q : s4_victim_line_q;
      s5_single_q      <= s4_single;
      s5_double_q      <= s4_double;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_line_q     <= s4_line;
    s5_data_q     <= s4_data_q;
    s5_mask_q     <= s4_mask_q;
    s5_tag_word_q <= s4_tag_word_q;
  end

  // S5: data errors, from the registered flags alone
  logic s5_double;
  logic s5_fix;
  logic s5_late;
  logic s5_lock_drop;
  logic s5_pushes;

  assign s5_double = |s5_double_q;
  assign s5_fix = s5_fix_want_q && |s5_single_q && !s5_double;

  // S5: refetch. The hit drops its way, keeps its credit and goes to the
  // retry queue instead of answering. A replay stays in its slot.
  assign s5_late = s5_valid_q && s5_refetch_q && s5_double;
  assign s5_lock_drop = s5_valid_q && s5_lock_take_q && s5_double;
  assign retry_s5_data_o = s5_data_q;
  assign retry_s5_mask_o = s5_mask_q;
  assign retry_late_stage_o = s5_valid_q && s5_refetch_q && !s5_ctl_q.replay;
  assign retry_late_valid_o = s5_late && !s5_ctl_q.replay;
  assign retry_late_own_o = s5_own_q;
  assign retry_late_ctl_o = s5_ctl_q;
  assign credit_late_hold_o = s5_late;
  assign credit_late_requester_o = s5_ctl_q.requester;
  assign lock_drop_o = s5_lock_drop;
  assign lock_drop_keep_o = s5_refetch_q;
  assign lock_drop_requester_o = s5_ctl_q.requester;

  // Clients whose read-lock hit is at S4 or S5 and may still give its lock
  // back
  always_comb begin
    lock_young_o = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (s4_valid_q && s4_lock_take_q && s4_ctl_q.requester == RequesterWidth'(c)) begin
        lock_young_o[c] = 1'b1;
      end
      if (s5_lock_take_q && s5_ctl_q.requester == RequesterWidth'(c)) lock_young_o[c] = 1'b1;
    end
  end

  // A dirty victim with a double-bit error keeps its slot poisoned
  assign wb_vdata_poison_o = s5_victim_q && s5_double;

  // S5: response and write into the queue
  assign s5_valid_o = s5_rsp_q && !s5_late;
  assign s5_again_o = s5_again_q;
  assign s5_ctl_o = s5_ctl_q;
  assign s5_status_o = (s5_rsp_q && s5_double) ? ST_POISONED : s5_status_q;
  assign s5_line_o = s5_line_q;
  // A write merged into a line with a double-bit error is not queued, and a
  // corrected line goes back only when the queue has room for it without the
  // install's spare entry.
  assign s5_pushes = (s5_write_q && !s5_double) || (s5_fix && dwq_inst_room_i);
  assign dwq_push_valid_o = s5_pushes || (scrub_push_valid_i && dwq_inst_room_i);
  assign dwq_push_set_o = scrub_push_valid_i ? scrub_set_i : s5_set_q;
  assign dwq_push_way_o = scrub_push_valid_i ? scrub_push_way_i : s5_way_q;
  assign dwq_push_line_o = scrub_push_valid_i ? scrub_push_line_i : s5_line_idx_q;
  assign dwq_push_data_o = scrub_push_valid_i ? scrub_push_data_i : s5_line_q;

  // Events. A request right behind a hit at S5 on its way reads the same
  // bank word, whose errors that hit has counted.
  logic s5_count_ecc;

  assign s5_count_ecc = s5_check_q && !s5_repeat_q;
  assign count_hit_o = s5_count_hit_q && !s5_double;

  // Hits by function, from the clients and the translation unit only
  assign func_hit_valid_o = count_hit_o && s5_ctl_q.requester <= RequesterWidth'(ReqXlate);
  assign func_hit_func_o = s5_ctl_q.func;
  assign ecc_data_valid_o = s5_count_ecc && |{s5_scrub_fixed_q ? '0 : s5_single_q, s5_double_q};
  assign ecc_data_single_o = s5_count_ecc && !s5_scrub_fixed_q ? s5_single_q : '0;
  assign ecc_data_double_o = s5_count_ecc ? s5_double_q : '0;
  assign ecc_data_line_o = s5_ecc_line_q;

  // S4 and S5 as S3 sees them
  assign s4_valid_o = s4_valid_q;
  assign s4_replay_o = s4_ctl_q.replay;
  assign s4_set_o = s4_set_q;
  assign s4_way_o = s4_way_q;
  assign s4_line_o = s4_line_q;
  assign s4_hit_o = s4_hit_q;
  assign s4_write_o = s4_write_q;
  assign s4_refetch_o = s4_refetch_q;
  assign s4_lock_take_o = s4_lock_take_q;
  assign s4_tag_valid_o = s4_tag_valid_q;
  assign s4_tag_set_o = s4_tag_set_q;
  assign s4_tag_word_o = s4_tag_word_q;
  assign s5_tag_valid_o = s5_tag_valid_q;
  assign s5_tag_set_o = s5_tag_set_q;
  assign s5_tag_word_o = s5_tag_word_q;
  assign s5_pushes_o = s5_pushes;
  assign s5_set_o = s5_set_q;
  assign s5_way_o = s5_way_q;
  assign s5_line_idx_o = s5_line_idx_q;
  assign s5_write_o = s5_write_q;
  assign s5_fix_o = s5_fix;
  assign s5_request_o = s5_valid_q;
  assign s5_hit_o = s5_hit_q;
  assign s5_keep_o = s5_keep_q;
  assign s5_replay_o = s5_ctl_q.replay;
  assign s5_refetch_o = s5_refetch_q;
  assign s5_lock_take_o = s5_lock_take_q;
  assign s5_late_o = s5_late;
  assign s5_lock_drop_o = s5_lock_drop;
  assign s5_double_o = s5_double;

  // Refetch and line checks
`ifndef SYNTHESIS
  a_refetch_from_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s5_late |-> s5_hit_q && s5_rsp_q && s5_status_q == ST_OK && !s5_ctl_q.wake);
  a_refetch_answers_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s5_late |-> !s5_valid_o && !s5_pushes);
  a_refetch_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s5_late |-> retry_late_valid_o || s5_ctl_q.replay);
  // The decisions that follow a data error are taken from S5 registers, and
  // the S4 bank flags reach only the S5 flag registers
  a_decisions_from_registers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retry_late_valid_o || credit_late_hold_o || lock_drop_o || wb_vdata_poison_o
      |-> s5_valid_q && s5_double_q != '0);
  a_flags_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_data_check |=> s5_single_q == $past(data_rd_single_i)
      && s5_double_q == $past(data_rd_double_i));
  a_young_covers_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_drop_o |-> lock_young_o[lock_drop_requester_o[$clog2(NumClients)-1:0]]);
  a_lock_drop_by_read_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_drop_o |-> s5_ctl_q.op == OP_READ_LOCK && s5_hit_q);
  a_queue_holds_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && s4_src_q == SRC_DWQ |-> dwq_fwd_hit_i);
  a_scrub_push_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_push_valid_i |-> !s5_write_q && !s5_fix);
`endif

endmodule
