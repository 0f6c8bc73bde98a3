// Tag and state pipeline of one cache engine. Every granted request runs S1
// to S5 in five cycles and nothing stalls. S1 reads the tag word, S2 compares
// the tags, and S3 resolves the request and issues its command and its
// state, tag and PLRU updates, while sb_pipe_tail does the line work of S4
// and S5.
module sb_tag_pipe
  import sb_pkg::*;
#(
    parameter  cfg_t        CFG          = CfgQpc,
    localparam int unsigned Ways         = CFG.ways,
    localparam int unsigned WayBits      = $clog2(CFG.ways),
    localparam int unsigned SetBits      = $clog2(CFG.sets),
    localparam int unsigned LineBits     = CFG.line_bytes * 8,
    localparam int unsigned LineBytes    = CFG.line_bytes,
    localparam int unsigned OffsetBits   = line_offset_bits(CFG),
    localparam int unsigned LineIdxBits  = line_index_bits(CFG),
    localparam int unsigned TagBits      = LineIdxBits - SetBits,
    localparam int unsigned SlotBits     = (CFG.wb_slots > 1) ? $clog2(CFG.wb_slots) : 1,
    localparam int unsigned FlightStages = 5,
    localparam int unsigned Granules     = LineBits / 64
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // S1 registers, in the front end
    input logic                 s1_valid_i,
    input ctl_t                 s1_ctl_i,
    input logic [ LineBits-1:0] s1_data_i,
    input logic [LineBytes-1:0] s1_mask_i,

    // Way mask of every function
    input logic [NumFunctions-1:0][Ways-1:0] way_mask_i,

    // Tag RAM
    output logic                            tag_rd_en_o,
    output logic [SetBits-1:0]              tag_rd_set_o,
    input  logic [   Ways-1:0][TagBits-1:0] tag_rd_word_i,
    output logic                            tag_wr_en_o,
    output logic [SetBits-1:0]              tag_wr_set_o,
    output logic [   Ways-1:0][TagBits-1:0] tag_wr_word_o,
    output logic [   Ways-1:0]              tag_wr_take_o,
    output logic [TagBits-1:0]              tag_wr_tag_o,

    // Data banks: the reads of the next cycle, picked at S2, and the way
    // whose line S4 takes, named at S3
    output logic [    Ways-1:0] bank_rd_o,
    output logic [ SetBits-1:0] bank_rd_set_o,
    output logic [ SetBits-1:0] data_rd_set_o,
    output logic [ WayBits-1:0] data_rd_way_o,
    input  logic [LineBits-1:0] data_rd_line_i,

    // Data write queue
    output logic                                     dwq_push_valid_o,
    output logic [     SetBits-1:0]                  dwq_push_set_o,
    output logic [     WayBits-1:0]                  dwq_push_way_o,
    output logic [ LineIdxBits-1:0]                  dwq_push_line_o,
    output logic [    LineBits-1:0]                  dwq_push_data_o,
    output logic                                     dwq_inst_valid_o,
    output logic [     SetBits-1:0]                  dwq_inst_set_o,
    output logic [     WayBits-1:0]                  dwq_inst_way_o,
    output logic [ LineIdxBits-1:0]                  dwq_inst_line_o,
    output logic [    LineBits-1:0]                  dwq_inst_data_o,
    output logic                                     dwq_probe_valid_o,
    output logic [     SetBits-1:0]                  dwq_probe_set_o,
    input  logic [        Ways-1:0]                  dwq_probe_hit_i,
    output logic [        Ways-1:0]                  dwq_probe_hold_o,
    output logic                                     dwq_readback_valid_o,
    output logic [     SetBits-1:0]                  dwq_readback_set_o,
    output logic [     WayBits-1:0]                  dwq_readback_way_o,
    input  logic                                     dwq_readback_hit_i,
    output logic                                     dwq_evict_valid_o,
    output logic [     SetBits-1:0]                  dwq_evict_set_o,
    output logic [     WayBits-1:0]                  dwq_evict_way_o,
    output logic [     SetBits-1:0]                  dwq_fwd_set_o,
    output logic [     WayBits-1:0]                  dwq_fwd_way_o,
    input  logic                                     dwq_fwd_hit_i,
    input  logic [    LineBits-1:0]                  dwq_fwd_data_i,
    output logic [FlightStages-1:0]                  dwq_flight_valid_o,
    output logic [FlightStages-1:0][LineIdxBits-1:0] dwq_flight_line_o,
    input  logic                                     dwq_inst_room_i,

    // Replacement
    output logic [SetBits-1:0] repl_set_o,
    output logic [   Ways-1:0] repl_invalid_o,
    output logic [   Ways-1:0] repl_evictable_o,
    output logic [   Ways-1:0] repl_mask_o,
    output logic [   Ways-1:0] repl_held_o,
    input  logic               repl_victim_valid_i,
    input  logic [WayBits-1:0] repl_victim_way_i,
    input  logic               repl_fallback_valid_i,
    input  logic [WayBits-1:0] repl_fallback_way_i,
    output logic               repl_touch_valid_o,
    output logic [SetBits-1:0] repl_touch_set_o,
    output logic [WayBits-1:0] repl_touch_way_o,

    // Line compared at S3 by the CAM, the retry queue, the write-back buffer
    // and the lock records
    output logic [LineIdxBits-1:0] s3_line_o,
    output logic [RequesterWidth-1:0] s3_requester_o,

    // Outstanding manager
    input  logic                        mshr_hit_i,
    input  logic      [   PidWidth-1:0] mshr_pid_i,
    input  logic                        mshr_parked_i,
    input  logic                        mshr_lost_i,
    output logic                        cmd_valid_o,
    output mshr_cmd_e                   cmd_o,
    output logic      [   PidWidth-1:0] cmd_pid_o,
    output logic      [   PidWidth-1:0] cmd_head_o,
    output logic      [LineIdxBits-1:0] cmd_line_o,
    output logic      [    WayBits-1:0] cmd_way_o,
    output ctl_t                        cmd_ctl_o,
    output logic                        cmd_wb_wait_o,
    output logic      [   SlotBits-1:0] cmd_wb_slot_o,
    output logic                        cmd_keep_wake_o,
    output logic                        cmd_keep_hold_o,
    output logic      [       Ways-1:0] cmd_wait_ways_o,
    output logic      [   LineBits-1:0] cmd_data_o,
    output logic      [  LineBytes-1:0] cmd_mask_o,

    // Install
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

    // Hold of a woken miss, looked up at S2 and known at S3
    output logic                   hold_query_valid_o,
    output logic [   PidWidth-1:0] hold_query_pid_o,
    input  logic                   hold_s3_valid_i,
    input  logic [    WayBits-1:0] hold_s3_way_i,

    // Lock records of the S3 requester, and their updates
    input  logic                      lock_record_i,
    input  logic                      lock_line_record_i,
    input  logic                      lock_owner_i,
    input  logic                      lock_own_wait_i,
    output logic                      lock_pend_o,
    output logic                      lock_take_o,
    output logic [       WayBits-1:0] lock_take_way_o,
    output logic                      lock_clear_o,
    input  logic                      lock_line_held_i,
    output logic                      lock_force_clear_o,
    // A read-lock hit that finds a double-bit error gives its lock back at S5
    output logic [    NumClients-1:0] lock_young_o,
    output logic                      lock_drop_o,
    output logic                      lock_drop_keep_o,
    output logic [RequesterWidth-1:0] lock_drop_requester_o,

    // Every lock record, for the tags of locked ways
    input logic [NumClients-1:0]                  lock_held_i,
    input logic [NumClients-1:0][LineIdxBits-1:0] lock_lines_i,
    input logic [NumClients-1:0][    WayBits-1:0] lock_ways_i,

    // Write-unlock with waiters: the merged line at S4 starts their release
    output logic                unlock_rel_valid_o,
    output logic [PidWidth-1:0] unlock_rel_pid_o,
    output logic [LineBits-1:0] unlock_rel_line_o,
    output logic                unlock_poison_o,
    output logic                unlock_wake_valid_o,

    // Retry queue
    input  logic                 retry_hit_i,
    input  logic                 claim_block_i,
    output logic                 retry_stage_valid_o,
    output logic                 retry_push_valid_o,
    output logic                 retry_push_claim_o,
    output logic                 retry_push_own_o,
    output logic [  WayBits-1:0] retry_push_way_o,
    output ctl_t                 retry_push_ctl_o,
    output logic                 retry_resolve_valid_o,
    output logic                 retry_resolve_keep_o,
    output logic                 retry_resolve_wb_o,
    // S5: payload of the request there, and the push of a hit that found a
    // double-bit error in a clean line
    output logic [ LineBits-1:0] retry_s5_data_o,
    output logic [LineBytes-1:0] retry_s5_mask_o,
    output logic                 retry_late_stage_o,
    output logic                 retry_late_valid_o,
    output logic                 retry_late_own_o,
    output ctl_t                 retry_late_ctl_o,
    output logic                 retry_flight_leave_o,
    // A poisoned slot freed or a poisoned way dropped at S3, and the replay
    // in flight waited through that poison
    output logic                 retry_lost_valid_o,
    output logic [LineIdxBits-1:0] retry_lost_line_o,
    input  logic                 retry_replay_lost_i,

    // PID pool
    output logic                pid_alloc_o,
    input  logic [PidWidth-1:0] pid_i,
    input  logic                pid_avail_i,
    input  logic                pid_above_reserve_i,

    // Write-back buffer
    output logic                   wb_alloc_valid_o,
    output logic [LineIdxBits-1:0] wb_alloc_line_o,
    input  logic                   wb_free_i,
    output logic                   wb_vdata_valid_o,
    output logic [   LineBits-1:0] wb_vdata_o,
    output logic                   wb_vdata_poison_o,
    input  logic                   wb_fresh_i,
    input  logic                   wb_hit_i,
    input  logic [   SlotBits-1:0] wb_slot_i,
    input  logic                   wb_poisoned_i,
    input  logic                   wb_poison_due_i,
    input  logic                   wb_maint_i,
    output logic                   wb_rd_valid_o,
    output logic [   SlotBits-1:0] wb_rd_slot_o,
    input  logic [   LineBits-1:0] wb_rd_data_i,

    // Response register and credit return
    output logic                         s5_valid_o,
    output ctl_t                         s5_ctl_o,
    output status_e                      s5_status_o,
    output logic    [      LineBits-1:0] s5_line_o,
    output logic                         credit_ret_valid_o,
    output logic    [RequesterWidth-1:0] credit_ret_requester_o,
    output logic                         credit_hold_valid_o,
    output logic                         credit_late_hold_o,
    output logic    [RequesterWidth-1:0] credit_late_requester_o,

    // Maintenance: the "again" flag of the S5 response, write-backs that
    // leave their line cached, the poisoned slot an invalidate frees, and the
    // B response of a write-back that marked its way
    output logic                   s5_again_o,
    output logic                   wb_alloc_maint_o,
    output logic                   wb_alloc_keep_o,
    output logic [    WayBits-1:0] wb_alloc_way_o,
    output logic                   wb_release_valid_o,
    output logic [   SlotBits-1:0] wb_release_slot_o,
    input  logic                   mark_b_valid_i,
    input  logic [LineIdxBits-1:0] mark_b_line_i,
    input  logic [    WayBits-1:0] mark_b_way_i,
    input  logic                   mark_b_err_i,
    input  logic                   hidden_hit_i,
    output logic                   hide_valid_o,
    // Every write-back slot is poisoned, and a maintenance line that needed
    // one failed at S3
    input  logic                   wb_stuck_i,
    output logic                   maint_fail_o,

    // ECC flags of the tag word at S2 and of the bank line at S4, the latter
    // used only from S5 registers
    input logic [    Ways-1:0] tag_rd_single_i,
    input logic [    Ways-1:0] tag_rd_double_i,
    input logic [Granules-1:0] data_rd_single_i,
    input logic [Granules-1:0] data_rd_double_i,

    // Scrub slot: state of its set at S3, its tag and state updates and its
    // corrected line for the write queue
    input  logic                                       scrub_s2_i,
    input  logic                                       scrub_s3_i,
    input  logic                                       scrub_s5_i,
    input  logic        [    SetBits-1:0]              scrub_set_i,
    input  logic        [    WayBits-1:0]              scrub_way_i,
    output line_state_e [       Ways-1:0]              scrub_state_o,
    output logic                                       scrub_tag_fwd_o,
    output logic                                       scrub_dwq_busy_o,
    output logic                                       scrub_queued_o,
    input  logic                                       scrub_tag_wr_i,
    input  logic        [       Ways-1:0]              scrub_tag_drop_i,
    input  logic        [       Ways-1:0]              scrub_tag_double_i,
    input  logic        [       Ways-1:0][TagBits-1:0] scrub_tag_word_i,
    input  logic        [       Ways-1:0]              scrub_double_i,
    input  logic                                       scrub_push_valid_i,
    input  logic        [    WayBits-1:0]              scrub_push_way_i,
    input  logic        [LineIdxBits-1:0]              scrub_push_line_i,
    input  logic        [   LineBits-1:0]              scrub_push_data_i,

    // Events for the error record and the counters
    output logic                   ecc_tag_valid_o,
    output logic [       Ways-1:0] ecc_tag_single_o,
    output logic [       Ways-1:0] ecc_tag_double_o,
    output logic [    SetBits-1:0] ecc_tag_set_o,
    output logic                   ecc_data_valid_o,
    output logic [   Granules-1:0] ecc_data_single_o,
    output logic [   Granules-1:0] ecc_data_double_o,
    output logic [LineIdxBits-1:0] ecc_data_line_o,
    output logic                   count_hit_o,
    output logic                   count_miss_o,
    output logic                   count_merge_o,
    output logic                   count_eviction_o,
    output logic                   count_drop_o,
    output logic                   func_hit_valid_o,
    output logic [  FuncWidth-1:0] func_hit_func_o
);

  typedef logic [Ways-1:0][TagBits-1:0] tag_word_t;

  // Each helper takes a field out of a wider word
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [LineIdxBits-1:0] line_of(ctl_t ctl);
    return ctl.index[IndexWidth-1:OffsetBits];
  endfunction

  function automatic logic [SetBits-1:0] set_of(logic [LineIdxBits-1:0] line);
    return line[SetBits-1:0];
  endfunction

  function automatic logic [TagBits-1:0] tag_of(logic [LineIdxBits-1:0] line);
    return line[LineIdxBits-1:SetBits];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // S2 registers
  logic                        s2_valid_q;
  ctl_t                        s2_ctl_q;
  logic      [       Ways-1:0] s2_way_mask_q;
  logic      [   LineBits-1:0] s2_data_q;
  logic      [  LineBytes-1:0] s2_mask_q;

  // S3 registers
  logic                        s3_valid_q;
  ctl_t                        s3_ctl_q;
  logic      [       Ways-1:0] s3_way_mask_q;
  logic      [   LineBits-1:0] s3_data_q;
  logic      [  LineBytes-1:0] s3_mask_q;
  tag_word_t                   s3_ram_word_q;
  logic      [       Ways-1:0] s3_ram_match_q;
  logic      [       Ways-1:0] s3_tag_single_q;
  logic      [       Ways-1:0] s3_tag_double_q;
  logic                        s3_walk_q;
  logic                        s3_maint_q;

  // S4 and S5, from the tail of the pipeline
  logic                        s4_valid;
  logic                        s4_replay;
  logic      [    SetBits-1:0] s4_set;
  logic      [    WayBits-1:0] s4_way;
  logic      [LineIdxBits-1:0] s4_line;
  logic                        s4_hit;
  logic                        s4_write;
  logic                        s4_refetch;
  logic                        s4_lock_take;
  logic                        s4_tag_valid;
  logic      [    SetBits-1:0] s4_tag_set;
  tag_word_t                   s4_tag_word;
  logic                        s5_tag_valid;
  logic      [    SetBits-1:0] s5_tag_set;
  tag_word_t                   s5_tag_word;
  logic                        s5_pushes;
  logic      [    SetBits-1:0] s5_set;
  logic      [    WayBits-1:0] s5_way;
  logic      [LineIdxBits-1:0] s5_line_idx;
  logic                        s5_write;
  logic                        s5_fix;
  logic                        s5_request;
  logic                        s5_hit;
  logic                        s5_keep;
  logic                        s5_replay;
  logic                        s5_refetch;
  logic                        s5_lock_take;
  logic                        s5_late;
  logic                        s5_lock_drop;
  logic                        s5_double;

  // S1: tag read
  assign tag_rd_en_o  = s1_valid_i;
  assign tag_rd_set_o = set_of(line_of(s1_ctl_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_ctl_q   <= '0;
    end else begin
      s2_valid_q <= s1_valid_i;
      s2_ctl_q   <= s1_ctl_i;
    end
  end

  // S1: way mask of the request's function, looked up at every grant. The
  // masks are read only under the valids of S2 and S3, so like the data
  // stages they have no reset.
  always_ff @(posedge clk_i) begin
    s2_way_mask_q <= way_mask_i[s1_ctl_i.func];
    s3_way_mask_q <= s2_way_mask_q;
  end

  always_ff @(posedge clk_i) begin
    s2_data_q <= s1_data_i;
    s2_mask_q <= s1_mask_i;
  end

  // S2: tag compare against the RAM word
  logic [       Ways-1:0] s2_match;

  // Write back all and flush name their way above the set bits, so the walk
  // reaches every way without a tag
  logic                   s2_walk;
  logic                   s2_maint;
  logic [    WayBits-1:0] s2_walk_way;
  logic [LineIdxBits-1:0] s2_line;

  assign s2_line = line_of(s2_ctl_q);
  assign s2_walk = s2_ctl_q.op inside {OP_WRITEBACK, OP_FLUSH} && !s2_ctl_q.early_valid;
  assign s2_maint    = s2_ctl_q.op inside {OP_INVALIDATE, OP_WRITEBACK, OP_FLUSH}
      && !s2_ctl_q.early_valid;
  assign s2_walk_way = s2_line[SetBits+:WayBits];

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      s2_match[w] = s2_walk ? (s2_walk_way == WayBits'(w)) : (tag_rd_word_i[w] == tag_of(s2_line));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q     <= 1'b0;
      s3_ctl_q       <= '0;
      s3_ram_match_q <= '0;
    end else begin
      s3_valid_q     <= s2_valid_q;
      s3_ctl_q       <= s2_ctl_q;
      s3_ram_match_q <= s2_match;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_tag_single_q <= '0;
      s3_tag_double_q <= '0;
      s3_walk_q       <= 1'b0;
      s3_maint_q      <= 1'b0;
    end else begin
      s3_walk_q       <= s2_walk;
      s3_maint_q      <= s2_maint;
      s3_tag_single_q <= tag_rd_single_i;
      s3_tag_double_q <= tag_rd_double_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_data_q     <= s2_data_q;
    s3_mask_q     <= s2_mask_q;
    s3_ram_word_q <= tag_rd_word_i;
  end

  // S3: tag forwarding from S4 and S5
  logic      [LineIdxBits-1:0] s3_line;
  logic      [    SetBits-1:0] s3_set;
  logic      [    TagBits-1:0] s3_tag;
  logic                        s3_tag_from_s4;
  logic                        s3_tag_from_s5;
  tag_word_t                   s3_word_read;
  tag_word_t                   s3_word;
  logic      [       Ways-1:0] s3_match;
  logic      [       Ways-1:0] s3_tag_drop;
  logic      [       Ways-1:0] s3_tag_gone;

  assign s3_line        = line_of(s3_ctl_q);
  assign s3_set         = set_of(s3_line);
  assign s3_tag         = tag_of(s3_line);
  assign s3_tag_from_s4 = s4_tag_valid && (s4_tag_set == s3_set);
  assign s3_tag_from_s5 = s5_tag_valid && (s5_tag_set == s3_set);
  assign s3_line_o      = s3_line;
  assign s3_requester_o = s3_ctl_q.requester;

  // S3: way states and marks
  line_state_e [Ways-1:0] s3_state;
  wb_mark_e    [Ways-1:0] s3_mark;
  logic        [Ways-1:0] s3_lost;


  always_comb begin
    if (s3_tag_from_s4) begin
      s3_word_read = s4_tag_word;
    end else if (s3_tag_from_s5) begin
      s3_word_read = s5_tag_word;
    end else begin
      s3_word_read = s3_ram_word_q;
    end
  end

  // Locked ways by lock record. Every locked way has exactly one held record,
  // which names its whole line, so a locked way is matched and its tag
  // rewritten from the record. A double-bit error in its tag field then loses
  // nothing, and an install that locks a way whose tag was lost needs no tag.
  logic      [SetBits-1:0] rec_set_q;
  logic      [   Ways-1:0] rec_held;
  tag_word_t               rec_tag;

  // The set of the records is taken at S2 into a register of its own, to
  // keep the scrub slot's select and the S3 set's fan-out off the record
  // compares. A scrub keeps its set from S1 to S5.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_set_q <= '0;
    end else begin
      rec_set_q <= scrub_s2_i ? scrub_set_i : set_of(s2_line);
    end
  end

  always_comb begin
    rec_held = '0;
    rec_tag  = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (CFG.lock_en && lock_held_i[c] && set_of(lock_lines_i[c]) == rec_set_q) begin
        rec_held[lock_ways_i[c]] = 1'b1;
        rec_tag[lock_ways_i[c]]  = tag_of(lock_lines_i[c]);
      end
    end
  end

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      s3_word[w] = rec_held[w] ? rec_tag[w] : s3_word_read[w];
    end
  end

  // Records whose tag is that of the S3 line, by way, picked as rec_tag is.
  // Each record's tag is compared beside its set compare, and only the
  // outcome is picked, because the lock records come from ports late in the
  // cycle and the compare after the tag select made S3 too slow.
  logic [Ways-1:0] rec_match;

  always_comb begin
    rec_match = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (CFG.lock_en && lock_held_i[c] && set_of(lock_lines_i[c]) == rec_set_q) begin
        rec_match[lock_ways_i[c]] = tag_of(lock_lines_i[c]) == s3_tag;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      if (s3_walk_q) begin
        s3_match[w] = s3_ram_match_q[w] && !s3_tag_drop[w];
      end else if (CFG.lock_en && s3_state[w] == LINE_LOCKED) begin
        s3_match[w] = rec_match[w];
      end else if (s3_tag_from_s4 || s3_tag_from_s5) begin
        s3_match[w] = (rec_held[w] ? rec_match[w] : s3_word_read[w] == s3_tag) && !s3_tag_gone[w];
      end else begin
        s3_match[w] = s3_ram_match_q[w] && !s3_tag_gone[w];
      end
    end
  end

  // S3: tag errors. Only live ways of a word read from the RAM are checked,
  // since forwarded words are fresh and invalid ways may hold anything. A
  // clean or dirty way with a double-bit error is dropped, and the miss may
  // take it as an invalid way.
  logic            s3_tag_check;
  logic [Ways-1:0] s3_tag_single;
  logic [Ways-1:0] s3_tag_double;
  logic            s3_tag_fix;

  assign s3_tag_check = s3_valid_q && !s3_ctl_q.early_valid && !s3_tag_from_s4 && !s3_tag_from_s5;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      s3_tag_single[w] = s3_tag_check && s3_tag_single_q[w] && s3_state[w] != LINE_INVALID;
      s3_tag_double[w] = s3_tag_check && s3_tag_double_q[w] && s3_state[w] != LINE_INVALID;
      s3_tag_drop[w]   = s3_tag_double[w] && s3_state[w] inside {LINE_CLEAN, LINE_DIRTY};
    end
  end

  // A fill-pending way whose tag was lost, now or earlier, matches no
  // request. Its chain is reached through the CAM, the retry queue or the
  // hidden head, and the corrupted tag may name a line cached in another way.
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      s3_tag_gone[w] = s3_tag_drop[w] || (s3_state[w] == LINE_PENDING
          && (s3_tag_double[w] || s3_mark[w] == MARK_HIDDEN || s3_lost[w]));
    end
  end

  assign s3_tag_fix = |{s3_tag_single, s3_tag_double};

  // S3: victim. A way whose line has a write-back awaiting B, or lost in a
  // failed one, is not a victim, so two write-backs of one line are never in
  // flight. An error may drop a marked way. It then stays out of reach until
  // its B, which still names it, but a lost or hidden mark left on it means
  // nothing.
  logic [Ways-1:0] s3_invalid;
  logic [Ways-1:0] s3_evictable;
  logic            s3_victim_dirty;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      s3_invalid[w] = ((s3_state[w] == LINE_INVALID) || s3_tag_drop[w]) && s3_mark[w] != MARK_FLIGHT;
      s3_evictable[w] = s3_invalid[w]
          || (s3_state[w] inside {LINE_CLEAN, LINE_DIRTY} && s3_mark[w] == MARK_NONE);
    end
  end

  assign repl_set_o = s3_set;
  assign repl_invalid_o = s3_invalid;
  assign repl_evictable_o = s3_evictable;

  // S3: way mask and holds. A way held for a woken miss is a victim only
  // for that miss, which looked its hold up at S2. The victim in the mask
  // comes first, and the fallback outside it is taken only when no way of
  // the mask is evictable, fill-pending or held.
  logic [   Ways-1:0] s3_held;
  logic [   Ways-1:0] s3_own_hold;
  logic [   Ways-1:0] s3_held_other;
  logic [   Ways-1:0] s3_mask_pending;
  logic               s3_mask_wait;
  logic               s3_victim_valid;
  logic               s3_fallback;
  logic [WayBits-1:0] s3_victim_way;

  assign hold_query_valid_o = s2_valid_q && s2_ctl_q.wake;
  assign hold_query_pid_o   = s2_ctl_q.pid;

  always_comb begin
    s3_own_hold = '0;
    if (s3_ctl_q.wake && hold_s3_valid_i) s3_own_hold[hold_s3_way_i] = 1'b1;
    for (int w = 0; w < Ways; w++) begin
      s3_mask_pending[w] = s3_state[w] == LINE_PENDING && s3_way_mask_q[w];
    end
  end

  assign s3_held_other  = s3_held & ~s3_own_hold;
  assign s3_mask_wait   = |{s3_mask_pending, s3_held_other & s3_way_mask_q};
  assign repl_mask_o    = s3_way_mask_q;
  assign repl_held_o    = s3_held_other;
  assign s3_victim_way  = repl_victim_valid_i ? repl_victim_way_i : repl_fallback_way_i;

  // Dirty flags by way, picked by either victim, to keep the mask's select
  // off the state compare
  logic [Ways-1:0] s3_dirty;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      s3_dirty[w] = s3_state[w] == LINE_DIRTY && !s3_tag_drop[w];
    end
  end

  assign s3_victim_dirty = repl_victim_valid_i ? s3_dirty[repl_victim_way_i]
                                               : s3_dirty[repl_fallback_way_i];

  // S3: outcome
  logic                  out_early;
  logic                  out_hit;
  logic                  out_wb_read;
  logic                  out_poisoned;
  logic                  out_retry;
  logic                  out_retry_wb;
  logic                  out_claim;
  logic                  out_merge;
  logic                  out_miss;
  logic                  out_park;
  logic                  out_drop;
  logic                  out_lock_wait;
  logic                  out_lock_err;
  logic                  out_maint;
  logic                  out_maint_again;
  logic                  out_maint_wb;
  logic                  out_maint_inv;
  logic                  out_maint_clean;
  logic                  out_maint_unpoison;
  logic                  out_maint_mark_set;
  logic                  out_maint_mark_clear;
  status_e               early_status;
  logic    [WayBits-1:0] hit_way;

  // A read-lock at S4 or S5 may still give its lock back, so another
  // client's request to its way must not open a chain behind that lock
  logic                  s3_lock_young;

  assign s3_lock_young = (s4_valid && s4_lock_take && s4_set == s3_set && s3_match[s4_way])
      || (s5_lock_take && s5_set == s3_set && s3_match[s5_way]);

  // Lines at hand at S3, by way, from the bank reads picked at S2
  logic [Ways-1:0] s3_usable;
  logic [Ways-1:0] s3_ready;
  logic [Ways-1:0] s3_queued;
  logic [Ways-1:0] s3_read;
  logic            s3_line_ready;

  // A hit at S4 or S5 that may still refetch drops its way at S5, so the way
  // is neither written back nor taken as a victim from S3 yet. A dirty line
  // would leave the host copy current after the refetch, and a clean one
  // would let a later miss install the line ahead of the refetch. A miss
  // then waits in the retry queue, a woken head parks again, and
  // maintenance is answered "again", as when no slot is free.
  logic            s3_way_young;

  sb_s3_resolve #(
      .CFG(CFG)
  ) u_resolve (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .valid_i            (s3_valid_q),
      .ctl_i              (s3_ctl_q),
      .way_match_i        (s3_match),
      .way_state_i        (s3_state),
      .cam_hit_i          (mshr_hit_i),
      .cam_pid_i          (mshr_pid_i),
      .cam_parked_i       (mshr_parked_i),
      .cam_lost_i         (mshr_lost_i),
      .retry_hit_i        (retry_hit_i),
      .wb_hit_i           (wb_hit_i),
      .wb_poisoned_i      (wb_poisoned_i),
      .wb_poison_due_i    (wb_poison_due_i),
      .wb_maint_i         (wb_maint_i),
      .lost_i             (s3_ctl_q.replay && !s3_ctl_q.wake && retry_replay_lost_i),
      .pid_avail_i        (pid_avail_i),
      .pid_above_reserve_i(pid_above_reserve_i),
      .claim_block_i      (claim_block_i),
      .mask_victim_valid_i(repl_victim_valid_i),
      .fallback_valid_i   (repl_fallback_valid_i),
      .mask_wait_i        (s3_mask_wait),
      .victim_valid_o     (s3_victim_valid),
      .victim_fallback_o  (s3_fallback),
      .victim_dirty_i     (s3_victim_dirty),
      .victim_young_i     (s3_way_young),
      .wb_free_i          (wb_free_i && !s3_way_young && s3_line_ready),
      .lock_record_i      (lock_record_i),
      .lock_owner_i       (lock_owner_i),
      .lock_own_wait_i    (lock_own_wait_i),
      .lock_young_i       (s3_lock_young),
      .early_o            (out_early),
      .hit_o              (out_hit),
      .wb_read_o          (out_wb_read),
      .poisoned_o         (out_poisoned),
      .retry_o            (out_retry),
      .retry_wb_o         (out_retry_wb),
      .claim_o            (out_claim),
      .merge_o            (out_merge),
      .miss_o             (out_miss),
      .park_o             (out_park),
      .drop_o             (out_drop),
      .lock_wait_o        (out_lock_wait),
      .lock_err_o         (out_lock_err),
      .walk_i             (s3_walk_q),
      .hidden_hit_i       (hidden_hit_i),
      .maint_hide_o       (hide_valid_o),
      .wb_stuck_i         (wb_stuck_i),
      .maint_fail_o       (maint_fail_o),
      .way_mark_i         (s3_mark),
      .maint_o            (out_maint),
      .maint_again_o      (out_maint_again),
      .maint_wb_o         (out_maint_wb),
      .maint_inv_o        (out_maint_inv),
      .maint_clean_o      (out_maint_clean),
      .maint_unpoison_o   (out_maint_unpoison),
      .maint_mark_set_o   (out_maint_mark_set),
      .maint_mark_clear_o (out_maint_mark_clear),
      .early_status_o     (early_status),
      .hit_way_o          (hit_way)
  );

  // S3: line source for hits and dirty victims
  logic                    s3_write_hit;
  logic                    s3_victim;
  logic                    s3_needs_line;
  logic      [WayBits-1:0] s3_way;
  logic                    s3_from_s4;
  logic                    s3_from_s5;
  line_src_e               s3_src;

  assign s3_write_hit = out_hit && is_write(s3_ctl_q.op);
  assign s3_victim    = ((out_miss || out_claim) && s3_victim_dirty) || out_maint_wb;
  // A forced unlock of a held lock acts as its owner's write-unlock with an
  // empty mask, so the locked way's line goes to the chain behind the lock
  logic s3_force_hit;

  // A lock taken by a read-lock now at S4 or S5 may still be given back, so
  // a forced unlock leaves it alone and finds no lock, as if it had come
  // before the read-lock
  assign s3_force_hit = out_maint && CFG.lock_en && s3_ctl_q.op == OP_FORCE_UNLOCK
      && lock_line_held_i && !s3_lock_young;
  assign lock_force_clear_o = s3_force_hit;
  assign s3_needs_line = out_hit || s3_victim || s3_force_hit;

  // The banks were picked at S2, and S3 only says which one S4 takes. The
  // way picked here is the one the outcome uses, since a hit needs a usable
  // match and a miss has none.
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      s3_usable[w] = s3_match[w] && s3_state[w] inside {LINE_CLEAN, LINE_DIRTY, LINE_LOCKED};
    end
  end

  assign s3_way        = (|s3_usable || s3_maint_q) ? hit_way : s3_victim_way;
  assign s3_way_young  = (s4_valid && s4_refetch && s4_set == s3_set && s4_way == s3_way)
      || (s5_refetch && s5_set == s3_set && s5_way == s3_way);

  // A line still in S4 will be in S5 next cycle, and one written by S5 will
  // be in the data write queue, so neither needs its bank.
  assign s3_from_s4    = s4_hit && (s4_set == s3_set) && (s4_way == s3_way);
  assign s3_from_s5    = s5_pushes && (s5_set == s3_set) && (s5_way == s3_way);

  // A dirty victim whose line is not at hand makes the miss wait in the
  // retry queue, as when no write-back slot is free, and a maintenance
  // write-back is answered "again". A hit always finds its line.
  assign s3_line_ready = s3_ready[s3_way] || s3_from_s4 || s3_from_s5;

  line_src_e s3_src_base;

  always_comb begin
    if (out_wb_read) begin
      s3_src_base = SRC_WB;
    end else if (!s3_needs_line) begin
      s3_src_base = SRC_NONE;
    end else if (s3_from_s4) begin
      s3_src_base = SRC_S5;
    end else if (s3_from_s5 || s3_queued[s3_way]) begin
      s3_src_base = SRC_DWQ;
    end else begin
      s3_src_base = SRC_BANK;
    end
  end

  // The buffer's RAM is read at S3 for every read that finds its line there,
  // ahead of the outcome like the bank read. A victim that S4 writes into the slot in
  // this cycle is not in the RAM yet, so we take it from S5 instead, where it
  // will be next cycle. The RAM read still goes ahead and is ignored, which
  // keeps this compare off the RAM and bank enables.
  assign s3_src = (s3_src_base == SRC_WB && wb_fresh_i) ? SRC_S5 : s3_src_base;

  // A hit that may still be sent back for a refetch at S5: its line comes
  // from the bank of a clean way, from a hit at S4 that may refetch, or from
  // the bank of a way whose hit at S5 may refetch. That way still shows the
  // state that the hits ahead gave it at S3.
  logic s3_refetch;
  logic s3_behind_s5;

  assign s3_behind_s5 = s5_refetch && s5_set == s3_set && s5_way == s3_way;
  assign s3_refetch = out_hit && s3_ctl_q.op inside {OP_READ, OP_WRITE, OP_READ_LOCK}
      && ((s3_src == SRC_BANK && (s3_state[hit_way] == LINE_CLEAN || s3_behind_s5))
      || (s3_src == SRC_S5 && s4_refetch));

  assign dwq_readback_valid_o = s3_valid_q;
  assign dwq_readback_set_o = s3_set;
  assign dwq_readback_way_o = s3_way;
  assign wb_rd_valid_o = s3_valid_q && wb_hit_i && !wb_poisoned_i && s3_ctl_q.op == OP_READ;
  assign wb_rd_slot_o = wb_slot_i;
  assign data_rd_set_o = scrub_s3_i ? scrub_set_i : s3_set;
  assign data_rd_way_o = scrub_s3_i ? scrub_way_i : s3_way;

  // S2: bank reads of the next cycle, against the way states of the S2 set
  line_state_e [Ways-1:0] s2_state;
  wb_mark_e    [Ways-1:0] s2_mark;
  logic        [Ways-1:0] s2_held;
  logic        [Ways-1:0] s2_inst;

  logic s2_no_victim;
  logic scrub_in_queue;

  assign s2_no_victim = s2_maint || s2_ctl_q.op == OP_FORCE_UNLOCK;

  sb_bank_pick #(
      .CFG(CFG)
  ) u_bank_pick (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s2_valid_i     (s2_valid_q && !s2_ctl_q.early_valid),
      .s2_line_i      (s2_line),
      .s2_walk_i      (s2_walk),
      .s2_walk_way_i  (s2_walk_way),
      .s2_no_victim_i (s2_no_victim),
      .s2_ram_word_i  (tag_rd_word_i),
      .s2_ram_double_i(tag_rd_double_i),
      .s2_state_i     (s2_state),
      .s2_mark_i      (s2_mark),
      .s2_mask_i      (s2_way_mask_q),
      .s2_held_i      (s2_held),
      .s3_valid_i     (s3_valid_q),
      .s3_set_i       (s3_set),
      .s3_hit_i       (out_hit),
      .s3_way_i       (s3_way),
      .s4_tag_valid_i (s4_tag_valid),
      .s4_tag_set_i   (s4_tag_set),
      .s4_tag_word_i  (s4_tag_word),
      .s4_valid_i     (s4_valid),
      .s4_hit_i       (s4_hit),
      .s4_set_i       (s4_set),
      .s4_way_i       (s4_way),
      .lock_held_i    (lock_held_i),
      .lock_lines_i   (lock_lines_i),
      .lock_ways_i    (lock_ways_i),
      .s2_inst_i      (s2_inst),
      .scrub_s2_i     (scrub_s2_i),
      .scrub_s3_i     (scrub_s3_i),
      .scrub_s5_i     (scrub_s5_i),
      .scrub_set_i    (scrub_set_i),
      .scrub_way_i    (scrub_way_i),
      .probe_valid_o  (dwq_probe_valid_o),
      .probe_set_o    (dwq_probe_set_o),
      .probe_hit_i    (dwq_probe_hit_i),
      .probe_hold_o   (dwq_probe_hold_o),
      .scrub_queued_o (scrub_in_queue),
      .bank_rd_o      (bank_rd_o),
      .bank_rd_set_o  (bank_rd_set_o),
      .s3_ready_o     (s3_ready),
      .s3_queued_o    (s3_queued),
      .s3_read_o      (s3_read)
  );

  // S3: tag, state and PLRU updates
  logic        s3_lock_hit;
  logic        s3_unlock_hit;
  tag_word_t   s3_new_word;
  logic        s3_takes_way;
  logic        s3_state_we;
  line_state_e s3_new_state;
  tag_word_t   scrub_word;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      scrub_word[w] = rec_held[w] ? rec_tag[w] : scrub_tag_word_i[w];
    end
  end

  always_comb begin
    s3_new_word = s3_word;
    if (scrub_tag_wr_i) begin
      s3_new_word = scrub_word;
    end else if (s3_takes_way) begin
      s3_new_word[s3_victim_way] = s3_tag;
    end
  end

  // An unlock restores its tag when the RAM holds another one. A lock walk
  // may have locked a way whose tag was lost, and the way is matched by its
  // record only while it stays locked.
  logic s3_tag_restore;

  assign s3_tag_restore = s3_unlock_hit && s3_word_read[hit_way] != s3_tag;

  // A claim takes its way like a miss and binds its PID later
  assign s3_takes_way = out_miss || out_claim;
  assign tag_wr_en_o = s3_takes_way || s3_tag_fix || scrub_tag_wr_i || s3_tag_restore;
  assign tag_wr_set_o = scrub_s3_i ? scrub_set_i : s3_set;
  assign tag_wr_word_o = scrub_tag_wr_i ? scrub_word : s3_word;
  assign tag_wr_tag_o = s3_tag;

  always_comb begin
    tag_wr_take_o = '0;
    if (s3_takes_way && !scrub_tag_wr_i) tag_wr_take_o[s3_victim_way] = 1'b1;
  end
  assign dwq_evict_valid_o = s3_takes_way;
  assign dwq_evict_set_o = s3_set;
  assign dwq_evict_way_o = s3_victim_way;
  assign repl_touch_valid_o = out_hit || s3_takes_way;
  assign repl_touch_set_o = s3_set;
  assign repl_touch_way_o = s3_way;

  // Lock state. The owner's writes keep the line locked. A write-unlock
  // leaves it dirty, or fill-pending while the requests behind the lock are
  // released, so that no miss takes the way before that walk has closed.
  assign s3_lock_hit = out_hit && s3_ctl_q.op == OP_READ_LOCK;
  assign s3_unlock_hit = (out_hit && s3_ctl_q.op == OP_WRITE_UNLOCK) || s3_force_hit;
  assign s3_state_we   = s3_takes_way || s3_lock_hit || s3_unlock_hit
      || (s3_write_hit && s3_state[hit_way] != LINE_LOCKED) || out_maint_inv || out_maint_clean;

  always_comb begin
    if (out_maint_inv) begin
      s3_new_state = LINE_INVALID;
    end else if (out_maint_clean) begin
      s3_new_state = LINE_CLEAN;
    end else if (s3_takes_way) begin
      s3_new_state = LINE_PENDING;
    end else if (s3_lock_hit) begin
      s3_new_state = LINE_LOCKED;
    end else if (s3_unlock_hit && mshr_hit_i) begin
      s3_new_state = LINE_PENDING;
    end else begin
      s3_new_state = LINE_DIRTY;
    end
  end

  // Lock records
  logic s3_read_lock_new;

  assign s3_read_lock_new = s3_valid_q && s3_ctl_q.op == OP_READ_LOCK && !s3_ctl_q.replay
      && !s3_ctl_q.wake;
  assign lock_pend_o = s3_read_lock_new && !(out_early || out_hit || out_poisoned);
  assign lock_take_o = s3_lock_hit;
  assign lock_take_way_o = hit_way;
  assign lock_clear_o = (out_hit && s3_ctl_q.op == OP_WRITE_UNLOCK)
      || (out_poisoned && s3_ctl_q.op == OP_READ_LOCK && lock_record_i);
  // An invalidate that empties a way wakes its set like an unlock, since
  // the way may have been out of the victims' reach. So does a failed one
  // that gives a hidden way back.
  assign unlock_wake_valid_o = (s3_unlock_hit && !mshr_hit_i) || out_maint_inv
      || (maint_fail_o && out_maint_mark_clear);

  // S3: outstanding manager
  logic [PidWidth-1:0] s3_pid;

  assign s3_pid = s3_ctl_q.wake ? s3_ctl_q.pid : pid_i;

  always_comb begin
    // The entry keeps the request as granted, so a later wake of it is not
    // taken for a replay
    cmd_ctl_o        = s3_ctl_q;
    cmd_ctl_o.pid    = s3_pid;
    cmd_ctl_o.replay = 1'b0;
    cmd_ctl_o.wake   = 1'b0;
    if (out_merge) begin
      cmd_o = CMD_APPEND;
    end else if (out_miss) begin
      cmd_o = s3_ctl_q.wake ? CMD_UNPARK : CMD_MISS;
    end else if (out_lock_wait) begin
      cmd_o = CMD_LOCK;
    end else begin
      cmd_o = s3_ctl_q.wake ? CMD_REPARK : CMD_PARK;
    end
  end

  assign cmd_valid_o = out_merge || out_miss || out_park || out_lock_wait;
  assign cmd_pid_o = s3_pid;
  assign cmd_head_o = mshr_pid_i;
  assign cmd_line_o = s3_line;
  assign cmd_way_o = out_lock_wait ? hit_way : s3_victim_way;
  assign cmd_wb_wait_o = wb_hit_i && (out_miss || out_park);
  assign cmd_wb_slot_o = wb_slot_i;
  assign cmd_keep_wake_o = out_park && s3_ctl_q.wake && s3_victim_valid;

  // A holder that parks again only because a hit at S4 or S5 may still
  // refetch its held way keeps the hold and is offered again. Otherwise
  // another miss could take the way once the hit has passed.
  logic s3_keep_hold;

  assign s3_keep_hold    = out_park && s3_ctl_q.wake && s3_victim_valid && s3_way_young
      && s3_own_hold[s3_victim_way];
  assign cmd_keep_hold_o = s3_keep_hold;
  // A miss parked under the fallback waits for any way of its set
  assign cmd_wait_ways_o = (!repl_victim_valid_i && !s3_mask_wait) ? '1 : s3_way_mask_q;
  assign cmd_data_o = s3_data_q;
  assign cmd_mask_o = s3_mask_q;
  assign pid_alloc_o = !s3_ctl_q.wake && (out_merge || out_miss || out_park || out_lock_wait);

  // S3: retry queue, write-back slot and credit
  assign retry_stage_valid_o = s3_valid_q && !s3_ctl_q.replay;
  assign retry_push_valid_o = (out_retry || out_claim) && !s3_ctl_q.replay;
  assign retry_push_claim_o = out_claim;

  // A request of a QPC client to the line its read-lock names is an owner
  // entry, replayed once the lock is held
  assign retry_push_own_o = lock_line_record_i && s3_ctl_q.op inside {OP_READ, OP_WRITE};
  assign retry_push_way_o = s3_victim_way;
  assign retry_push_ctl_o = s3_ctl_q;
  // A replay that may refetch resolves from S5, where its keep is known. It
  // is out of the queue's lookup from S4 on, as a hit resolved at S3 would be.
  logic s3_replay;
  logic s3_resolve;
  logic s5_resolve;

  assign s3_replay = s3_valid_q && s3_ctl_q.replay && !s3_ctl_q.wake;
  assign s3_resolve = s3_replay && !s3_refetch;
  assign s5_resolve = s5_refetch && s5_replay;
  assign retry_resolve_valid_o = s3_resolve || s5_resolve;
  assign retry_resolve_keep_o = s3_resolve ? out_retry : s5_late;
  assign retry_flight_leave_o = (s4_valid && s4_refetch && s4_replay) || s5_resolve;
  assign retry_resolve_wb_o = s3_resolve && out_retry_wb;
  assign wb_alloc_valid_o = s3_victim;
  // A maintenance request always writes back the way it names, so the way
  // select waits for no outcome
  assign wb_alloc_line_o = {s3_word[s3_maint_q?hit_way : s3_victim_way], s3_set};
  assign wb_alloc_maint_o = out_maint_wb;
  assign wb_alloc_keep_o = out_maint_wb && !out_maint_inv;
  assign wb_alloc_way_o = hit_way;
  assign wb_release_valid_o = out_maint_unpoison;
  // A flush names a way, so its line is the one the tag names
  assign retry_lost_valid_o = out_maint_unpoison || (out_maint_inv && s3_state[hit_way] == LINE_POISONED);
  assign retry_lost_line_o = s3_walk_q ? wb_alloc_line_o : s3_line;
  assign wb_release_slot_o = wb_slot_i;
  // A claimed miss never passes S5 again, so it gives its credit back like any miss
  assign credit_ret_valid_o = out_merge || out_miss || out_park || out_drop || out_lock_wait || out_claim;
  assign credit_ret_requester_o = s3_ctl_q.requester;
  assign credit_hold_valid_o = out_retry;

  // S3 to S4
  logic    s3_rsp;
  status_e s3_status;

  assign s3_rsp = out_early || out_hit || out_wb_read || out_poisoned || out_maint;

  always_comb begin
    if (out_early) begin
      s3_status = early_status;
    end else if (out_poisoned) begin
      s3_status = ST_POISONED;
    end else begin
      s3_status = ST_OK;
    end
  end

  // Early statuses and the maintenance engine count in none of the events
  logic s3_counted;

  assign s3_counted = s3_valid_q && !s3_ctl_q.early_valid
      && s3_ctl_q.requester != RequesterWidth'(ReqMaint);

  sb_pipe_tail #(
      .CFG(CFG)
  ) u_tail (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .s3_valid_i             (s3_valid_q),
      .s3_ctl_i               (s3_ctl_q),
      .s3_set_i               (s3_set),
      .s3_way_i               (s3_way),
      .s3_line_i              (s3_line),
      .s3_hit_i               (out_hit),
      .s3_unlock_rel_i        (s3_unlock_hit && mshr_hit_i),
      .s3_unlock_pid_i        (mshr_pid_i),
      .s3_rel_poison_i        (wb_hit_i && wb_poisoned_i),
      .s3_write_i             (s3_write_hit),
      .s3_rsp_i               (s3_rsp),
      .s3_again_i             (out_maint_again),
      .s3_keep_i              (wb_alloc_keep_o),
      .s3_status_i            (s3_status),
      .s3_src_i               (s3_src),
      .s3_victim_i            (s3_victim),
      .s3_tag_valid_i         (tag_wr_en_o),
      .s3_tag_set_i           (tag_wr_set_o),
      .s3_tag_word_i          (s3_new_word),
      .s3_refetch_i           (s3_valid_q && s3_refetch),
      .s3_lock_take_i         (s3_lock_hit && s3_src inside {SRC_BANK, SRC_S5}),
      .s3_own_i               (retry_push_own_o),
      .s3_count_hit_i         (s3_counted && (out_hit || out_wb_read)),
      .s3_repeat_i            (s5_hit && s5_set == s3_set && s5_way == s3_way),
      .s3_data_i              (s3_data_q),
      .s3_mask_i              (s3_mask_q),
      .s3_victim_line_i       (wb_alloc_line_o),
      .s4_valid_o             (s4_valid),
      .s4_replay_o            (s4_replay),
      .s4_set_o               (s4_set),
      .s4_way_o               (s4_way),
      .s4_line_o              (s4_line),
      .s4_hit_o               (s4_hit),
      .s4_write_o             (s4_write),
      .s4_refetch_o           (s4_refetch),
      .s4_lock_take_o         (s4_lock_take),
      .s4_tag_valid_o         (s4_tag_valid),
      .s4_tag_set_o           (s4_tag_set),
      .s4_tag_word_o          (s4_tag_word),
      .s5_tag_valid_o         (s5_tag_valid),
      .s5_tag_set_o           (s5_tag_set),
      .s5_tag_word_o          (s5_tag_word),
      .s5_pushes_o            (s5_pushes),
      .s5_set_o               (s5_set),
      .s5_way_o               (s5_way),
      .s5_line_idx_o          (s5_line_idx),
      .s5_write_o             (s5_write),
      .s5_fix_o               (s5_fix),
      .s5_request_o           (s5_request),
      .s5_hit_o               (s5_hit),
      .s5_keep_o              (s5_keep),
      .s5_replay_o            (s5_replay),
      .s5_refetch_o           (s5_refetch),
      .s5_lock_take_o         (s5_lock_take),
      .s5_late_o              (s5_late),
      .s5_lock_drop_o         (s5_lock_drop),
      .s5_double_o            (s5_double),
      .data_rd_line_i         (data_rd_line_i),
      .data_rd_single_i       (data_rd_single_i),
      .data_rd_double_i       (data_rd_double_i),
      .dwq_fwd_set_o          (dwq_fwd_set_o),
      .dwq_fwd_way_o          (dwq_fwd_way_o),
      .dwq_fwd_hit_i          (dwq_fwd_hit_i),
      .dwq_fwd_data_i         (dwq_fwd_data_i),
      .wb_rd_data_i           (wb_rd_data_i),
      .unlock_rel_valid_o     (unlock_rel_valid_o),
      .unlock_rel_pid_o       (unlock_rel_pid_o),
      .unlock_rel_line_o      (unlock_rel_line_o),
      .unlock_poison_o        (unlock_poison_o),
      .retry_s5_data_o        (retry_s5_data_o),
      .retry_s5_mask_o        (retry_s5_mask_o),
      .retry_late_stage_o     (retry_late_stage_o),
      .retry_late_valid_o     (retry_late_valid_o),
      .retry_late_own_o       (retry_late_own_o),
      .retry_late_ctl_o       (retry_late_ctl_o),
      .credit_late_hold_o     (credit_late_hold_o),
      .credit_late_requester_o(credit_late_requester_o),
      .lock_young_o           (lock_young_o),
      .lock_drop_o            (lock_drop_o),
      .lock_drop_keep_o       (lock_drop_keep_o),
      .lock_drop_requester_o  (lock_drop_requester_o),
      .wb_vdata_valid_o       (wb_vdata_valid_o),
      .wb_vdata_o             (wb_vdata_o),
      .wb_vdata_poison_o      (wb_vdata_poison_o),
      .s5_valid_o             (s5_valid_o),
      .s5_again_o             (s5_again_o),
      .s5_ctl_o               (s5_ctl_o),
      .s5_status_o            (s5_status_o),
      .s5_line_o              (s5_line_o),
      .dwq_inst_room_i        (dwq_inst_room_i),
      .dwq_push_valid_o       (dwq_push_valid_o),
      .dwq_push_set_o         (dwq_push_set_o),
      .dwq_push_way_o         (dwq_push_way_o),
      .dwq_push_line_o        (dwq_push_line_o),
      .dwq_push_data_o        (dwq_push_data_o),
      .scrub_set_i            (scrub_set_i),
      .scrub_push_valid_i     (scrub_push_valid_i),
      .scrub_push_way_i       (scrub_push_way_i),
      .scrub_push_line_i      (scrub_push_line_i),
      .scrub_push_data_i      (scrub_push_data_i),
      .ecc_data_valid_o       (ecc_data_valid_o),
      .ecc_data_single_o      (ecc_data_single_o),
      .ecc_data_double_o      (ecc_data_double_o),
      .ecc_data_line_o        (ecc_data_line_o),
      .count_hit_o            (count_hit_o),
      .func_hit_valid_o       (func_hit_valid_o),
      .func_hit_func_o        (func_hit_func_o)
  );

  // Writes in flight for the queue's room
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic may_write(logic valid, ctl_t ctl);
    return valid && is_write(ctl.op) && !ctl.early_valid && !ctl.wake;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The queue's room count reaches the request ready ports in the same
  // cycle, and s3_ctl_q drives several hundred loads, so the count reads its
  // own copy of the S3 line. The copy loads only for writes, which keeps
  // synthesis from joining it with s3_ctl_q, and needs no reset because the
  // queue reads it only while S3 holds a write.
  logic [LineIdxBits-1:0] s3_flight_line_q;

  always_ff @(posedge clk_i) begin
    if (may_write(s2_valid_q, s2_ctl_q)) s3_flight_line_q <= line_of(s2_ctl_q);
  end

  assign dwq_flight_valid_o = {
    s5_write || s5_fix || scrub_push_valid_i,
    s4_valid && s4_write,
    may_write(s3_valid_q, s3_ctl_q),
    may_write(s2_valid_q, s2_ctl_q),
    may_write(s1_valid_i, s1_ctl_i)
  };
  assign dwq_flight_line_o = {
    scrub_push_valid_i ? scrub_push_line_i : s5_line_idx,
    s4_line,
    s3_flight_line_q,
    line_of(s2_ctl_q),
    line_of(s1_ctl_i)
  };

  // Way states, marks and installs
  sb_way_state #(
      .CFG(CFG)
  ) u_way_state (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s2_set_i          (set_of(s2_line)),
      .s2_state_o        (s2_state),
      .s2_mark_o         (s2_mark),
      .s2_held_o         (s2_held),
      .s2_inst_o         (s2_inst),
      .s3_set_i          (s3_set),
      .s3_state_o        (s3_state),
      .s3_mark_o         (s3_mark),
      .s3_lost_o         (s3_lost),
      .s3_held_o         (s3_held),
      .s3_hold_clear_i   (s3_valid_q && s3_ctl_q.wake && hold_s3_valid_i && !s3_keep_hold),
      .s3_hold_way_i     (hold_s3_way_i),
      .s3_tag_double_i   (s3_tag_double),
      .s3_tag_drop_i     (s3_tag_drop),
      .s3_state_we_i     (s3_state_we),
      .s3_way_i          (s3_way),
      .s3_new_state_i    (s3_new_state),
      .s3_takes_way_i    (s3_takes_way),
      .s3_victim_way_i   (s3_victim_way),
      .s3_mark_set_i     (out_maint_mark_set),
      .s3_mark_clear_i   (out_maint_mark_clear),
      .s5_valid_i        (s5_request),
      .s5_set_i          (s5_set),
      .s5_way_i          (s5_way),
      .s5_hit_i          (s5_hit),
      .s5_double_i       (s5_double),
      .s5_late_i         (s5_late),
      .s5_lock_take_i    (s5_lock_take),
      .s5_lock_drop_i    (s5_lock_drop),
      .s5_keep_i         (s5_keep),
      .scrub_s3_i        (scrub_s3_i),
      .scrub_s5_i        (scrub_s5_i),
      .scrub_set_i       (scrub_set_i),
      .scrub_state_o     (scrub_state_o),
      .scrub_tag_drop_i  (scrub_tag_drop_i),
      .scrub_tag_double_i(scrub_tag_double_i),
      .scrub_double_i    (scrub_double_i),
      .inst_valid_i      (inst_valid_i),
      .inst_ready_o      (inst_ready_o),
      .inst_line_i       (inst_line_i),
      .inst_way_i        (inst_way_i),
      .inst_dirty_i      (inst_dirty_i),
      .inst_fail_i       (inst_fail_i),
      .inst_lock_i       (inst_lock_i),
      .inst_hidden_i     (inst_hidden_i),
      .inst_hold_i       (inst_hold_i),
      .inst_data_i       (inst_data_i),
      .dwq_inst_room_i   (dwq_inst_room_i),
      .dwq_inst_valid_o  (dwq_inst_valid_o),
      .dwq_inst_set_o    (dwq_inst_set_o),
      .dwq_inst_way_o    (dwq_inst_way_o),
      .dwq_inst_line_o   (dwq_inst_line_o),
      .dwq_inst_data_o   (dwq_inst_data_o),
      .mark_b_valid_i    (mark_b_valid_i),
      .mark_b_line_i     (mark_b_line_i),
      .mark_b_way_i      (mark_b_way_i),
      .mark_b_err_i      (mark_b_err_i)
  );

  // Scrub slot
  assign scrub_tag_fwd_o  = (s4_tag_valid && s4_tag_set == scrub_set_i)
      || (s5_tag_valid && s5_tag_set == scrub_set_i);
  // A read hit at S4 holds the scrubber's write-back only in its own set,
  // where it may correct the same word a cycle earlier
  assign scrub_dwq_busy_o = (s4_valid && (s4_write || (s4_hit && s4_set == scrub_set_i)))
      || s5_write || s5_fix;
  // The scrubbed line is in the queue at the scrub's S3, or a request ahead
  // of the scrub queues it from S5 in the scrub's S3 or S4
  assign scrub_queued_o = scrub_in_queue
      || (s5_pushes && s5_set == scrub_set_i && s5_way == scrub_way_i);

  // Events
  assign count_miss_o = s3_counted && (((out_miss || out_park) && !s3_ctl_q.wake) || out_claim);
  assign count_merge_o = s3_counted && (out_merge || out_lock_wait);
  assign count_eviction_o  = s3_counted && s3_takes_way
      && s3_state[s3_victim_way] inside {LINE_CLEAN, LINE_DIRTY}
      && !s3_tag_drop[s3_victim_way];
  assign count_drop_o = s3_counted && out_drop;

  assign ecc_tag_valid_o = s3_tag_fix;
  assign ecc_tag_single_o = s3_tag_single;
  assign ecc_tag_double_o = s3_tag_double;
  assign ecc_tag_set_o = s3_set;
  // Pipeline checks
`ifndef SYNTHESIS
  logic [Ways-1:0] s3_pending;
  logic [Ways-1:0] s3_locked;
  logic [Ways-1:0] rec_equal;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      s3_pending[w] = s3_state[w] == LINE_PENDING;
      s3_locked[w]  = s3_state[w] == LINE_LOCKED;
      rec_equal[w]  = rec_held[w] && rec_tag[w] == s3_tag;
    end
  end

  a_answered_at_s5 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && s3_rsp |=> ##1 s5_late || s5_valid_o);
  a_one_resolve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s3_resolve && s5_resolve));
  a_young_way_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_way_young |-> !wb_alloc_valid_o);
  a_young_lock_no_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_lock_young |-> !out_lock_wait);
  a_young_lock_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_lock_young |-> !lock_force_clear_o);
  a_hit_reads_live_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_hit |-> s3_state[hit_way] inside {LINE_CLEAN, LINE_DIRTY, LINE_LOCKED});
  a_miss_takes_evictable_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_takes_way |-> s3_victim_valid && s3_evictable[s3_victim_way]);
  a_victim_in_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_takes_way |-> s3_way_mask_q[s3_victim_way] || s3_fallback);
  c_hold_kept_young :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s3_keep_hold);
  a_held_way_for_holder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_takes_way && s3_held[s3_victim_way] |-> s3_own_hold[s3_victim_way]);
  a_hold_only_when_woken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && hold_s3_valid_i |-> s3_ctl_q.wake && s3_held[hold_s3_way_i]);
  c_fallback_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      s3_takes_way && !s3_way_mask_q[s3_victim_way]);
  c_held_taken_by_holder :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      s3_takes_way && s3_own_hold[s3_victim_way]);
  c_mask_one_way :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      s3_takes_way && $countones(s3_way_mask_q) == 1);
  c_mask_two_ways :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      s3_takes_way && $countones(s3_way_mask_q) == 2);
  c_mask_three_ways :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      s3_takes_way && $countones(s3_way_mask_q) == 3);
  a_claim_no_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_claim |-> !cmd_valid_o && !pid_alloc_o);
  a_pid_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pid_alloc_o |-> pid_avail_i);
  a_wb_slot_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_alloc_valid_o |-> wb_free_i);
  a_record_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_set_q == (scrub_s3_i ? scrub_set_i : s3_set));
  a_bank_read_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && s3_src == SRC_BANK |-> s3_read[s3_way]);
  a_line_at_hand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_needs_line |-> s3_line_ready);
  a_queued_line_read_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && s3_src == SRC_DWQ && !s3_from_s5 |-> s3_queued[s3_way] && dwq_readback_hit_i);
  // A miss sent to the retry queue for want of a write-back slot while one
  // is free: its dirty victim's line was not at hand. S2 reads every dirty
  // way unless a hit or a free way is certain, so this is never reached.
  c_dirty_victim_not_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      out_retry_wb && wb_free_i && !s3_way_young);
  a_victim_line_at_hand :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && !s3_ctl_q.early_valid && !s3_maint_q && s3_ctl_q.op != OP_FORCE_UNLOCK
      && !(|s3_usable) && s3_victim_valid && s3_victim_dirty |-> s3_line_ready);
  a_buffer_read_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && s3_src_base == SRC_WB |-> wb_rd_valid_o);
  a_miss_has_no_usable_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_takes_way |-> s3_usable == '0);
  a_lost_flight_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q |-> (s3_lost & ~s3_pending) == '0);
  a_locked_way_recorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && CFG.lock_en |-> (s3_locked & ~rec_held) == '0);
  a_record_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_match == rec_equal);
  a_record_on_locked_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q |-> (rec_held & ~s3_locked) == '0);
  a_lost_not_matched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && !s3_walk_q |-> (s3_match & s3_tag_gone) == '0);
  a_maint_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_maint |-> s3_rsp && !cmd_valid_o
      && !pid_alloc_o && !retry_push_valid_o && !s3_takes_way);
  a_lock_err_changes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_lock_err |-> !lock_pend_o && !lock_take_o && !lock_clear_o && !s3_state_we);
  a_lock_wait_on_locked_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_lock_wait |-> s3_state[hit_way] == LINE_LOCKED && !mshr_hit_i);
  a_unlock_hit_on_locked_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_unlock_hit |-> s3_state[hit_way] == LINE_LOCKED);
  a_lock_hit_on_live_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_lock_hit |-> s3_state[hit_way] inside {LINE_CLEAN, LINE_DIRTY});
  a_no_retry_push_for_wake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retry_push_valid_o |-> !s3_ctl_q.wake && !s3_ctl_q.early_valid);
  a_scrub_slot_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (scrub_s3_i |-> !s3_valid_q) and (scrub_s5_i |-> !s5_valid_o));
  // An install after the scrub's probe fills a way that the scrub finds
  // fill-pending at S3 and does not check
  a_scrub_install_unchecked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_s3_i && scrub_state_o[scrub_way_i] inside {LINE_CLEAN, LINE_DIRTY, LINE_LOCKED}
      |-> !(dwq_inst_valid_o && dwq_inst_set_o == scrub_set_i && dwq_inst_way_o == scrub_way_i)
      ##1 !(dwq_inst_valid_o && dwq_inst_set_o == scrub_set_i && dwq_inst_way_o == scrub_way_i));
  a_scrub_queued_from_probe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_in_queue |-> scrub_s3_i);
  c_scrub_line_pushed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_s3_i && s5_pushes && s5_set == scrub_set_i && s5_way == scrub_way_i);
  a_poisoned_not_evicted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_takes_way |-> s3_state[s3_victim_way] != LINE_POISONED);
  a_flight_line_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      may_write(s3_valid_q, s3_ctl_q) |-> s3_flight_line_q == s3_line);
`endif

endmodule
