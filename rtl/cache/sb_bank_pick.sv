// Data bank reads of the tag pipeline, picked at S2 for the S3 of the same
// request. We read a superset of the banks that the S3 outcome may need: the
// bank of every way whose tag or lock record matches, and, when neither a hit
// nor a free way is certain, the banks of the ways that may be dirty victims.
// The tag word is taken as S3 will see it, with the S4 tag register
// forwarded. The request now at S3 is left out of the pick, so that its
// resolution never reaches a bank pin. When it is in the same set, we read
// every way it could leave dirty as well. A way whose line S3 will certainly
// take from the data write queue is not read, and the queue holds that line
// until S3 has read it back. A scrub slot probes the queue too, so that the
// scrubber knows when its bank word is not the line's latest.
module sb_bank_pick
  import sb_pkg::*;
#(
    parameter  cfg_t        CFG         = CfgQpc,
    localparam int unsigned Ways        = CFG.ways,
    localparam int unsigned WayBits     = $clog2(CFG.ways),
    localparam int unsigned SetBits     = $clog2(CFG.sets),
    localparam int unsigned LineIdxBits = line_index_bits(CFG),
    localparam int unsigned TagBits     = LineIdxBits - SetBits
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Request at S2: the line, or the way that a walk names, and whether it
    // can take a victim
    input logic                                       s2_valid_i,
    input logic        [LineIdxBits-1:0]              s2_line_i,
    input logic                                       s2_walk_i,
    input logic        [    WayBits-1:0]              s2_walk_way_i,
    input logic                                       s2_no_victim_i,
    input logic        [       Ways-1:0][TagBits-1:0] s2_ram_word_i,
    input logic        [       Ways-1:0]              s2_ram_double_i,
    input line_state_e [       Ways-1:0]              s2_state_i,
    input wb_mark_e    [       Ways-1:0]              s2_mark_i,
    input logic        [       Ways-1:0]              s2_mask_i,
    input logic        [       Ways-1:0]              s2_held_i,

    // The request or scrub slot at S3 in this cycle, and a hit there
    input logic               s3_valid_i,
    input logic [SetBits-1:0] s3_set_i,
    input logic               s3_hit_i,
    input logic [WayBits-1:0] s3_way_i,

    // The request at S4: its tag word, and the way it may still drop
    input logic                            s4_tag_valid_i,
    input logic [SetBits-1:0]              s4_tag_set_i,
    input logic [   Ways-1:0][TagBits-1:0] s4_tag_word_i,
    input logic                            s4_valid_i,
    input logic                            s4_hit_i,
    input logic [SetBits-1:0]              s4_set_i,
    input logic [WayBits-1:0]              s4_way_i,

    // Held lock records
    input logic [NumClients-1:0]                  lock_held_i,
    input logic [NumClients-1:0][LineIdxBits-1:0] lock_lines_i,
    input logic [NumClients-1:0][    WayBits-1:0] lock_ways_i,

    // Ways of the S2 set that the install puts into the write queue in this
    // cycle
    input logic [Ways-1:0] s2_inst_i,

    // Scrub slot at S2 and S3, and the way it may drop at S5
    input logic               scrub_s2_i,
    input logic               scrub_s3_i,
    input logic               scrub_s5_i,
    input logic [SetBits-1:0] scrub_set_i,
    input logic [WayBits-1:0] scrub_way_i,

    // Write queue probe of the S2 set, and the lines it holds for S3
    output logic               probe_valid_o,
    output logic [SetBits-1:0] probe_set_o,
    input  logic [   Ways-1:0] probe_hit_i,
    output logic [   Ways-1:0] probe_hold_o,

    // At the scrub's S3: the queue holds the scrubbed way's line
    output logic scrub_queued_o,

    // Bank reads of the next cycle
    output logic [   Ways-1:0] bank_rd_o,
    output logic [SetBits-1:0] bank_rd_set_o,

    // At S3, by way: the line is certain from S4, the queue or its bank, and
    // the queue holds it
    output logic [Ways-1:0] s3_ready_o,
    output logic [Ways-1:0] s3_queued_o,
    output logic [Ways-1:0] s3_read_o
);

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SetBits-1:0] set_of(logic [LineIdxBits-1:0] line);
    return line[SetBits-1:0];
  endfunction

  function automatic logic [TagBits-1:0] tag_of(logic [LineIdxBits-1:0] line);
    return line[LineIdxBits-1:SetBits];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [SetBits-1:0] set;
  logic [TagBits-1:0] tag;
  logic               s3_here;

  assign set     = set_of(s2_line_i);
  assign tag     = tag_of(s2_line_i);
  assign s3_here = (s3_valid_i && s3_set_i == set) || (scrub_s3_i && scrub_set_i == set);

  // Tag compare. A word forwarded from S4 is not checked at S3, and a
  // double-bit error in a word from the RAM drops or hides its way there,
  // so such a way cannot hit.
  logic                         from_s4;
  logic [Ways-1:0][TagBits-1:0] word;
  logic [Ways-1:0]              tag_match;

  assign from_s4 = s4_tag_valid_i && s4_tag_set_i == set;
  assign word    = from_s4 ? s4_tag_word_i : s2_ram_word_i;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      if (s2_walk_i) begin
        tag_match[w] = s2_walk_way_i == WayBits'(w);
      end else begin
        tag_match[w] = word[w] == tag && (from_s4 || !s2_ram_double_i[w]);
      end
    end
  end

  // Locked ways match by their record
  logic [Ways-1:0] record_match;

  always_comb begin
    record_match = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (CFG.lock_en && lock_held_i[c] && lock_lines_i[c] == s2_line_i) begin
        record_match[lock_ways_i[c]] = 1'b1;
      end
    end
  end

  // Way states. Only the request at S3 and an install can make a way live
  // by the next edge. A hit there merges at S4, a forced unlock leaves a
  // locked line dirty in its bank, and an installed line is in the queue.
  logic [Ways-1:0] installed;
  logic [Ways-1:0] live;
  logic [Ways-1:0] in_s4;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      installed[w] = s2_inst_i[w];
      live[w]      = s2_state_i[w] inside {LINE_CLEAN, LINE_DIRTY, LINE_LOCKED};
      in_s4[w]     = s3_hit_i && s3_set_i == set && s3_way_i == WayBits'(w);
    end
  end

  // A hit is certain on a matched live way that nothing but the request at
  // S3 can drop by then: not the hit at S4 on that way, which may refetch,
  // nor the scrub at S5, which may drop its line. A free way is certain when
  // it is invalid, in the request's way mask, and neither a write-back nor a
  // woken miss holds it. Both need the set free of the request at S3.
  logic [Ways-1:0] sure_hit;
  logic [Ways-1:0] sure_free;
  logic            victims;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      sure_hit[w] = ((tag_match[w] && s2_state_i[w] inside {LINE_CLEAN, LINE_DIRTY}
          && s2_mark_i[w] != MARK_HIDDEN) || (record_match[w] && s2_state_i[w] == LINE_LOCKED))
          && !(s4_valid_i && s4_hit_i && s4_set_i == set && s4_way_i == WayBits'(w))
          && !(scrub_s5_i && scrub_set_i == set && scrub_way_i == WayBits'(w));
      sure_free[w] = s2_state_i[w] == LINE_INVALID && s2_mark_i[w] != MARK_FLIGHT
          && s2_mask_i[w] && !s2_held_i[w];
    end
  end

  assign victims = !s2_no_victim_i && (s3_here || (sure_hit == '0 && sure_free == '0));

  // Ways whose line S3 may need, and where it will come from. The way being
  // installed is wanted only for the queue's hold. It is fill-pending until
  // the edge, so it is never live, and its read is picked without the
  // install to keep the install port off the bank pins.
  logic [Ways-1:0] found;
  logic [Ways-1:0] wanted;
  logic [Ways-1:0] hold;
  logic [Ways-1:0] read;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      found[w] = s2_valid_i && (tag_match[w] || record_match[w]
          || (victims && (s2_state_i[w] == LINE_DIRTY || (s3_here && s2_state_i[w] == LINE_LOCKED))));
      wanted[w] = found[w] || (s2_valid_i && installed[w]);
      hold[w] = wanted[w] && probe_hit_i[w];
      read[w] = found[w] && !probe_hit_i[w] && live[w];
    end
  end

  // A scrub takes nothing from the queue, so it holds no entry
  assign probe_valid_o = s2_valid_i || scrub_s2_i;
  assign probe_set_o   = scrub_s2_i ? scrub_set_i : set;
  assign probe_hold_o  = hold;

  // Way w of set s sits in bank (w + s) mod Ways. A scrub slot has no
  // request, and reads the bank of its own way.
  always_comb begin
    bank_rd_o = '0;
    for (int w = 0; w < Ways; w++) begin
      if (read[w]) bank_rd_o[WayBits'(w)+set[WayBits-1:0]] = 1'b1;
    end
    if (scrub_s2_i) bank_rd_o[scrub_way_i+scrub_set_i[WayBits-1:0]] = 1'b1;
  end

  assign bank_rd_set_o = scrub_s2_i ? scrub_set_i : set;

  // S2 to S3. Only the ready flags hear of the hit at S3, after the bank pins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_ready_o     <= '0;
      s3_queued_o    <= '0;
      s3_read_o      <= '0;
      scrub_queued_o <= 1'b0;
    end else begin
      s3_ready_o     <= in_s4 | hold | read;
      s3_queued_o    <= hold;
      s3_read_o      <= read;
      scrub_queued_o <= scrub_s2_i && probe_hit_i[scrub_way_i];
    end
  end

  // Bank pick checks
`ifndef SYNTHESIS
  a_scrub_slot_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_s2_i |-> !s2_valid_i);
  a_no_read_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !s2_valid_i && !scrub_s2_i |-> bank_rd_o == '0);
  a_install_not_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_i |-> (installed & live) == '0);
  a_scrub_holds_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_s2_i |-> probe_hold_o == '0);
  a_scrub_probes_own_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_s2_i |-> probe_valid_o && probe_set_o == bank_rd_set_o);
  c_victims_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) victims && read != '0 && !s2_walk_i);
  c_install_in_s2_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_i && installed != '0);
  c_line_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold != '0);
  c_same_set_behind :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_i && s3_here && read != '0);
  c_scrub_line_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_s2_i && probe_hit_i[scrub_way_i]);
`endif

endmodule
