// Write-back buffer for dirty victims. A victim takes a slot at S3 of its
// miss, its line is written at S4, and at S5, once the line's data check is
// known, the slot either sends AW and its W beats or is kept poisoned.
// The slot holds the line until the B response, so reads to it are served
// from here, and a B error keeps the line, poisoned, until a driver
// invalidate frees it.
module sb_wb_buffer #(
    parameter  sb_pkg::cfg_t CFG         = sb_pkg::CfgQpc,
    localparam int unsigned  Slots       = CFG.wb_slots,
    localparam int unsigned  SlotBits    = (CFG.wb_slots > 1) ? $clog2(CFG.wb_slots) : 1,
    localparam int unsigned  LineBits    = CFG.line_bytes * 8,
    localparam int unsigned  LineBeats   = CFG.line_bytes / sb_pkg::AxiBeatBytes,
    localparam int unsigned  LineIdxBits = sb_pkg::line_index_bits(CFG),
    localparam int unsigned  WayBits     = $clog2(CFG.ways)
) (
    input  logic                                             clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input  logic                                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Allocation at S3
    input  logic                                             alloc_valid_i,
    input  logic [         LineIdxBits-1:0]                  alloc_line_i,
    output logic [            SlotBits-1:0]                  alloc_slot_o,
    // Victim line at S4
    input  logic                                             vdata_valid_i,
    input  logic [            LineBits-1:0]                  vdata_i,
    // The victim written in the cycle before had a double-bit error, so its
    // slot is kept poisoned instead of written back
    input  logic                                             vdata_poison_i,
    // Lookup at S3
    input  logic [         LineIdxBits-1:0]                  lookup_line_i,
    output logic                                             lookup_hit_o,
    output logic [            SlotBits-1:0]                  lookup_slot_o,
    output logic                                             lookup_poisoned_o,
    output logic                                             lookup_fresh_o,
    // The slot found is poisoned by this cycle's S5 check and not yet in
    // its state
    output logic                                             lookup_due_o,
    output logic                                             lookup_maint_o,
    // Read at S3, line at S4
    input  logic                                             rd_valid_i,
    input  logic [            SlotBits-1:0]                  rd_slot_i,
    output logic [            LineBits-1:0]                  rd_data_o,
    // Host write
    output logic                                             aw_valid_o,
    input  logic                                             aw_ready_i,
    output logic [            SlotBits-1:0]                  aw_slot_o,
    output logic [         LineIdxBits-1:0]                  aw_line_o,
    output logic                                             w_valid_o,
    input  logic                                             w_ready_i,
    output logic [sb_pkg::AxiDataWidth-1:0]                  w_data_o,
    output logic                                             w_last_o,
    input  logic                                             b_valid_i,
    input  logic [            SlotBits-1:0]                  b_slot_i,
    input  logic                                             b_err_i,
    // Slot status
    output logic [               Slots-1:0]                  wb_busy_o,
    output logic [               Slots-1:0]                  wb_poisoned_o,
    output logic [               Slots-1:0][LineIdxBits-1:0] wb_line_o,
    output logic                                             free_o,
    // Maintenance: which slots the engine caused, the way of a line that
    // stays cached, and the poisoned slot an invalidate frees
    input  logic                                             alloc_maint_i,
    input  logic                                             alloc_keep_i,
    input  logic [             WayBits-1:0]                  alloc_way_i,
    input  logic                                             release_valid_i,
    input  logic [            SlotBits-1:0]                  release_slot_i,
    output logic                                             mark_b_valid_o,
    output logic [         LineIdxBits-1:0]                  mark_b_line_o,
    output logic [             WayBits-1:0]                  mark_b_way_o,
    output logic                                             maint_busy_o,
    output logic                                             maint_err_o
);

  localparam int unsigned BeatBits = (LineBeats > 1) ? $clog2(LineBeats) : 1;

  typedef enum logic [1:0] {
    SLOT_FREE     = 2'd0,
    SLOT_BUSY     = 2'd1,
    SLOT_POISONED = 2'd2
  } slot_state_e;

  slot_state_e [   Slots-1:0]                  state_q;
  logic        [   Slots-1:0][LineIdxBits-1:0] line_q;
  logic                                        vdata_due_q;
  logic        [SlotBits-1:0]                  vdata_slot_q;
  logic                                        poison_due_q;
  logic        [SlotBits-1:0]                  poison_slot_q;
  logic                                        poison_now;
  logic                                        aw_push;

  // The slot written at S4 learns at S5 whether its line is poisoned. A
  // request at S3 in that cycle already sees it poisoned, and an invalidate
  // that frees it then also stops its write-back.
  assign poison_now = poison_due_q && vdata_poison_i;
  assign aw_push    = poison_due_q && !vdata_poison_i;

  // Free slot
  logic [Slots-1:0] slot_free;

  always_comb begin
    alloc_slot_o = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      slot_free[s] = (state_q[s] == SLOT_FREE);
      if (slot_free[s]) alloc_slot_o = SlotBits'(s);
    end
  end

  assign free_o = |slot_free;

  // Lookup
  logic [Slots-1:0] lookup_match;

  always_comb begin
    lookup_slot_o = '0;
    for (int s = 0; s < Slots; s++) begin
      lookup_match[s] = (state_q[s] != SLOT_FREE) && (line_q[s] == lookup_line_i);
      if (lookup_match[s]) lookup_slot_o = SlotBits'(s);
    end
  end

  assign lookup_hit_o = |lookup_match;
  assign lookup_poisoned_o = lookup_hit_o && (state_q[lookup_slot_o] == SLOT_POISONED
      || (poison_now && lookup_slot_o == poison_slot_q));
  assign lookup_due_o = lookup_hit_o && poison_now && lookup_slot_o == poison_slot_q;

  // Slot states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= {Slots{SLOT_FREE}};
      line_q        <= '0;
      vdata_due_q   <= 1'b0;
      vdata_slot_q  <= '0;
      poison_due_q  <= 1'b0;
      poison_slot_q <= '0;
    end else begin
      if (b_valid_i) begin
        state_q[b_slot_i] <= b_err_i ? SLOT_POISONED : SLOT_FREE;
      end
      if (poison_now) begin
        state_q[poison_slot_q] <= SLOT_POISONED;
      end
      if (release_valid_i) begin
        state_q[release_slot_i] <= SLOT_FREE;
      end
      if (alloc_valid_i) begin
        state_q[alloc_slot_o] <= SLOT_BUSY;
        line_q[alloc_slot_o]  <= alloc_line_i;
      end
      vdata_due_q  <= alloc_valid_i;
      poison_due_q <= vdata_valid_i;
      if (alloc_valid_i) begin
        vdata_slot_q <= alloc_slot_o;
      end
      poison_slot_q <= vdata_slot_q;
    end
  end

  // Maintenance slots
  logic [Slots-1:0]              maint_q;
  logic [Slots-1:0]              keep_q;
  logic [Slots-1:0][WayBits-1:0] way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_q <= '0;
      keep_q  <= '0;
      way_q   <= '0;
    end else if (alloc_valid_i) begin
      maint_q[alloc_slot_o] <= alloc_maint_i;
      keep_q[alloc_slot_o]  <= alloc_keep_i;
      way_q[alloc_slot_o]   <= alloc_way_i;
    end
  end

  always_comb begin
    maint_busy_o = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      if (state_q[s] == SLOT_BUSY && maint_q[s]) maint_busy_o = 1'b1;
    end
  end

  assign maint_err_o    = b_valid_i && b_err_i && maint_q[b_slot_i];
  assign lookup_maint_o = maint_q[lookup_slot_o];
  assign mark_b_valid_o = b_valid_i && keep_q[b_slot_i];
  assign mark_b_line_o  = line_q[b_slot_i];
  assign mark_b_way_o   = way_q[b_slot_i];

  // Slot that S4 writes in this cycle, one-hot beside the lookup match
  logic [Slots-1:0] fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= alloc_valid_i ? Slots'(1) << alloc_slot_o : '0;
    end
  end

  assign lookup_fresh_o = |(lookup_match & fresh_q);

  // AW queue, then W queue in AW order
  localparam int unsigned QueueCountBits = $clog2(Slots + 1);

  logic                      aw_empty;
  logic                      aw_full;
  logic [QueueCountBits-1:0] aw_count;
  logic                      w_empty;
  logic                      w_full;
  logic [QueueCountBits-1:0] w_count;
  logic [      SlotBits-1:0] w_slot;
  logic                      aw_done;
  logic                      w_slot_done;

  assign aw_done = aw_valid_o && aw_ready_i;

  sb_fifo #(
      .DEPTH (Slots),
      .data_t(logic [SlotBits-1:0])
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (aw_push),
      .push_data_i(poison_slot_q),
      .pop_i      (aw_done),
      .pop_data_o (aw_slot_o),
      .empty_o    (aw_empty),
      .full_o     (aw_full),
      .count_o    (aw_count)
  );

  sb_fifo #(
      .DEPTH (Slots),
      .data_t(logic [SlotBits-1:0])
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (aw_done),
      .push_data_i(aw_slot_o),
      .pop_i      (w_slot_done),
      .pop_data_o (w_slot),
      .empty_o    (w_empty),
      .full_o     (w_full),
      .count_o    (w_count)
  );

  assign aw_valid_o = !aw_empty;
  assign aw_line_o  = line_q[aw_slot_o];

  // Line RAM, read by S3 first and by the W stream otherwise
  logic                w_fetch;
  logic [SlotBits-1:0] ram_rd_slot;
  logic [LineBits-1:0] ram_rd_line;

  assign ram_rd_slot = rd_valid_i ? rd_slot_i : w_slot;

  sb_ram_1r1w #(
      .DEPTH(Slots),
      .WIDTH(LineBits)
  ) u_data (
      .clk_i    (clk_i),
      .rd_en_i  (rd_valid_i || w_fetch),
      .rd_addr_i(ram_rd_slot),
      .rd_data_o(ram_rd_line),
      .wr_en_i  (vdata_valid_i),
      .wr_addr_i(vdata_slot_q),
      .wr_data_i(vdata_i)
  );

  assign rd_data_o = ram_rd_line;

  // Beat fetch
  localparam int unsigned BeatFifoDepth = 2;
  localparam int unsigned BeatCountBits = $clog2(BeatFifoDepth + 1);

  typedef struct packed {
    logic                            last;
    logic [sb_pkg::AxiDataWidth-1:0] data;
  } beat_t;

  logic [     BeatBits-1:0] fetch_beat_q;
  logic                     fetch_last;
  logic                     fetch_due_q;
  logic [     BeatBits-1:0] fetch_due_beat_q;
  logic                     fetch_due_last_q;
  logic                     beat_pop;
  logic                     beat_empty;
  logic                     beat_full;
  logic [BeatCountBits-1:0] beat_count;
  beat_t                    beat_in;
  beat_t                    beat_out;

  // A beat is fetched only when the FIFO is sure to have room a cycle later
  assign fetch_last = (32'(fetch_beat_q) == LineBeats - 1);
  assign w_fetch = !w_empty && !rd_valid_i
      && (32'(beat_count) + 32'(fetch_due_q) < BeatFifoDepth + 32'(beat_pop));
  assign w_slot_done = w_fetch && fetch_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_beat_q     <= '0;
      fetch_due_q      <= 1'b0;
      fetch_due_beat_q <= '0;
      fetch_due_last_q <= 1'b0;
    end else begin
      fetch_due_q <= w_fetch;
      if (w_fetch) begin
        fetch_beat_q     <= fetch_last ? '0 : fetch_beat_q + 1'b1;
        fetch_due_beat_q <= fetch_beat_q;
        fetch_due_last_q <= fetch_last;
      end
    end
  end

  if (LineBeats > 1) begin : g_beat_select
    assign beat_in.data = ram_rd_line[fetch_due_beat_q*sb_pkg::AxiDataWidth+:sb_pkg::AxiDataWidth];
  end else begin : g_one_beat
    // A one-beat line has no beat number
    // verilator lint_off UNUSEDSIGNAL
    logic unused_beat;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_beat  = ^fetch_due_beat_q;
    assign beat_in.data = ram_rd_line;
  end

  assign beat_in.last = fetch_due_last_q;
  assign beat_pop     = w_valid_o && w_ready_i;

  sb_fifo #(
      .DEPTH (BeatFifoDepth),
      .data_t(beat_t)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (fetch_due_q),
      .push_data_i(beat_in),
      .pop_i      (beat_pop),
      .pop_data_o (beat_out),
      .empty_o    (beat_empty),
      .full_o     (beat_full),
      .count_o    (beat_count)
  );

  assign w_valid_o = !beat_empty;
  assign w_data_o  = beat_out.data;
  assign w_last_o  = beat_out.last;

  // Slot status
  for (genvar s = 0; s < Slots; s++) begin : g_status
    assign wb_busy_o[s]     = (state_q[s] == SLOT_BUSY);
    assign wb_poisoned_o[s] = (state_q[s] == SLOT_POISONED);
    assign wb_line_o[s]     = line_q[s];
  end

  // Slot checks
`ifndef SYNTHESIS
  a_alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> free_o);
  a_vdata_follows_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vdata_valid_i == vdata_due_q);
  a_poison_follows_vdata :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vdata_poison_i |-> poison_due_q);
  a_poison_busy_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    poison_due_q |-> state_q[poison_slot_q] == SLOT_BUSY && !(b_valid_i && b_slot_i == poison_slot_q));
  a_one_slot_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lookup_match));
  a_b_for_busy_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_i |-> state_q[b_slot_i] == SLOT_BUSY);
  a_release_poisoned_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_valid_i |-> (state_q[release_slot_i] == SLOT_POISONED
    || (poison_now && release_slot_i == poison_slot_q)) && !(alloc_valid_i && alloc_slot_o == release_slot_i));
  // An invalidate frees a slot only once its state shows the poison, so that
  // a head waiting on it has seen the failure
  a_release_after_poison_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_valid_i |-> state_q[release_slot_i] == SLOT_POISONED);
  a_due_is_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_due_o |-> state_q[lookup_slot_o] == SLOT_BUSY);
  a_keep_is_maint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i && alloc_keep_i |-> alloc_maint_i);
  // The MSHR follows the slots' lines through the allocation port alone
  for (genvar s = 0; s < Slots; s++) begin : g_line_checks
    a_line_only_at_alloc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(alloc_valid_i && alloc_slot_o == SlotBits'(s)) |=> $stable(line_q[s]));
  end
  a_no_alloc_on_b_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i && b_valid_i |-> alloc_slot_o != b_slot_i);
  a_queues_hold_busy_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(aw_count) + 32'(w_count) <= ($countones(
      wb_busy_o
  )));
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(aw_push && aw_full) && !(aw_done && w_full) && !(fetch_due_q && beat_full && !beat_pop));
  a_fresh_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_fresh_o == (vdata_valid_i && lookup_hit_o && lookup_slot_o == vdata_slot_q));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_slot_o
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_data_o
  ) && $stable(
      w_last_o
  ));
`endif

endmodule
