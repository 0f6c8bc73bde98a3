// Requests that found no PID or write-back slot, replayed from the head in
// order. Control words stay in flops for the line compare at S3, and the line
// data and mask sit in a RAM that always reads the head slot and is written
// from S5. The head leaves only when its replay resolves without being sent
// back, so two requests to one line never swap. A hit sent back from S5 takes
// its place ahead of the requests that S3 pushed behind it. Claimed misses
// bind past an unclaimed head, and while such a head waits no new miss may
// claim, so neither starves the other.
module sb_retry_queue
  import sb_pkg::*;
#(
    parameter cfg_t CFG = CfgQpc,
    localparam int unsigned WayBits = $clog2(CFG.ways),
    localparam int unsigned LineBits = CFG.line_bytes * 8,
    localparam int unsigned LineBytes = CFG.line_bytes,
    localparam int unsigned LineIdxBits = line_index_bits(CFG)
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Request at S3 that may be pushed, written to the free slot
    input logic               stage_valid_i,
    input logic               push_valid_i,
    input logic               push_claim_i,
    input logic               push_own_i,
    input logic [WayBits-1:0] push_way_i,
    input ctl_t               push_ctl_i,

    // S5: payload of the request there, which a push at S3 left behind, and
    // the push of a hit that found a double-bit error in a clean line
    input logic [ LineBits-1:0] s5_data_i,
    input logic [LineBytes-1:0] s5_mask_i,
    input logic                 late_stage_i,
    input logic                 late_valid_i,
    input logic                 late_own_i,
    input ctl_t                 late_ctl_i,
    // The replay in flight resolved as such a hit, so it leaves unless kept
    input logic                 flight_leave_i,

    // Line compare at S3, for the request that push_ctl_i carries
    input  logic [LineIdxBits-1:0] lookup_line_i,
    output logic                   lookup_hit_o,

    // Replay of the head
    output logic                 replay_valid_o,
    input  logic                 replay_ready_i,
    output ctl_t                 replay_ctl_o,
    output logic [ LineBits-1:0] replay_data_o,
    output logic [LineBytes-1:0] replay_mask_o,

    // Bind of a claimed head, or of a claimed entry passing an unclaimed one,
    // taken when S3 issues no command
    output logic               bind_valid_o,
    input  logic               bind_ready_i,
    output ctl_t               bind_ctl_o,
    output logic [WayBits-1:0] bind_way_o,

    // Outcome of the replay at its S3
    input logic resolve_valid_i,
    input logic resolve_keep_i,
    input logic resolve_wb_i,

    // A maintenance request at S3 frees the poisoned write-back slot of a
    // line, or drops its poisoned way, and the replay in flight is to be
    // answered ST_POISONED
    input  logic                   lost_mark_i,
    input  logic [LineIdxBits-1:0] lost_line_i,
    output logic                   replay_lost_o,

    // Resources the replay may need. A bind may take the pool's last PID,
    // a replay only a PID that S3 may take.
    input logic                     pid_avail_i,
    input logic                     pid_free_i,
    input logic                     wb_free_i,
    input logic [NumRequesters-1:0] room_i,

    // No new miss may claim, since the head waits unclaimed
    output logic                    claim_block_o,

    // Lock records: locks held, owner entries waiting, and a record cleared
    // without its lock, whose entries become ordinary ones
    input  logic [NumClients-1:0] lock_held_i,
    output logic [NumClients-1:0] own_wait_o,
    input  logic [NumClients-1:0] own_clear_i,

    output logic [$clog2(CFG.retry_depth+1)-1:0] free_o
);

  localparam int unsigned Depth = CFG.retry_depth;
  localparam int unsigned OffsetBits = line_offset_bits(CFG);
  localparam int unsigned QueueBits = $clog2(Depth);
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned PayloadBits = LineBits + LineBytes;
  // Rounded up to a power of two so that no slot number, even out of reset,
  // addresses past the RAM's end
  localparam int unsigned RamWords = 1 << QueueBits;
  localparam int unsigned ClientSlots = 1 << RequesterWidth;

  typedef struct packed {
    logic [LineBytes-1:0] mask;
    logic [LineBits-1:0]  data;
  } payload_t;

  ctl_t                     ctl_q          [Depth];
  logic     [    Depth-1:0] valid_q;
  logic     [QueueBits-1:0] head_q;
  logic     [QueueBits-1:0] head_d;
  logic     [QueueBits-1:0] tail_q;
  logic     [QueueBits-1:0] write_slot_q;
  logic     [CountBits-1:0] count_q;
  logic     [CountBits-1:0] count_d;
  logic                     in_flight_q;
  logic                     head_ready_q;
  logic                     head_wb_q;
  logic                     claim_block_q;
  logic                     push_q;
  logic     [QueueBits-1:0] push_slot_q;
  logic                     push2_q;
  logic     [QueueBits-1:0] push2_slot_q;
  logic     [QueueBits-1:0] late_slot;
  logic                     late_q;
  logic     [QueueBits-1:0] late_slot_q;
  logic     [QueueBits-1:0] stage_slot;
  logic                     room_next;
  logic                     pay_write;
  logic     [QueueBits-1:0] pay_slot;
  logic     [    Depth-1:0] pending_own;
  logic     [    Depth-1:0] late_bit;
  logic                     resolve_q;
  logic                     resolve_keep_q;
  logic                     resolve_wb_q;
  logic                     bind_take;
  logic                     bind_q;
  logic                     bind_hole_q;
  logic     [QueueBits-1:0] bind_slot_q;
  logic                     head_bind;
  logic                     pass_bind;
  logic     [QueueBits-1:0] bind_slot;
  logic     [    Depth-1:0] claimed_q;
  logic     [    Depth-1:0] own_q;
  logic     [  WayBits-1:0] way_q          [Depth];
  logic                     pop;
  logic                     room;
  logic                     stage_write;
  logic     [    Depth-1:0] pending;
  payload_t                 push_payload;
  payload_t                 head_payload;

  function automatic logic [QueueBits-1:0] next_slot(logic [QueueBits-1:0] slot);
    return (slot == QueueBits'(Depth - 1)) ? '0 : slot + 1'b1;
  endfunction

  // A pointer moved past up to two pushes of one cycle
  function automatic logic [QueueBits-1:0] advance(logic [QueueBits-1:0] slot, logic first,
                                                   logic second);
    if (first && second) return next_slot(next_slot(slot));
    if (first || second) return next_slot(slot);
    return slot;
  endfunction

  // Registered pushes and resolve. An S3 push writes its control word at once
  // and its payload from S5, two cycles later, and only then does it count as
  // an entry. A push from S5 takes the slot of the S3 push of the cycle
  // before, if there was one, which moves one on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q         <= 1'b0;
      push_slot_q    <= '0;
      push2_q        <= 1'b0;
      push2_slot_q   <= '0;
      late_q         <= 1'b0;
      late_slot_q    <= '0;
      resolve_q      <= 1'b0;
      resolve_keep_q <= 1'b0;
      resolve_wb_q   <= 1'b0;
      bind_q         <= 1'b0;
      bind_hole_q    <= 1'b0;
      bind_slot_q    <= '0;
    end else begin
      push_q         <= push_valid_i;
      push_slot_q    <= stage_slot;
      push2_q        <= push_q;
      push2_slot_q   <= (push_q && late_valid_i) ? next_slot(push_slot_q) : push_slot_q;
      late_q         <= late_valid_i;
      late_slot_q    <= late_slot;
      resolve_q      <= resolve_valid_i;
      resolve_keep_q <= resolve_keep_i;
      resolve_wb_q   <= resolve_wb_i;
      bind_q         <= bind_take;
      bind_hole_q    <= bind_take && bind_slot != head_q;
      bind_slot_q    <= bind_slot;
    end
  end

  // Entries that may leave from behind the head: owner entries, and while the
  // head waits for its client's room, entries whose line has no older entry
  logic                   side_pick_valid;
  logic [  QueueBits-1:0] side_pick;
  logic [      Depth-1:0] own_ready;
  logic [      Depth-1:0] pass_claim;
  logic [      Depth-1:0] pass_plain;
  logic [      Depth-1:0] pass_ready;
  logic [      Depth-1:0] side_keep;
  logic [      Depth-1:0] side_ready;
  logic                   head_open;
  logic                   head_waits;
  logic                   head_stuck;
  logic                   side_sel_q;
  logic [  QueueBits-1:0] side_slot_q;
  logic                   side_start;
  logic                   flight_side_q;
  logic [  QueueBits-1:0] flight_slot_q;
  logic                   side_leave;
  logic                   hole_pop;
  logic                   side_reading;
  logic [  QueueBits-1:0] read_slot;
  logic [      Depth-1:0] older_q          [Depth];
  logic [      Depth-1:0] match_q;
  logic [      Depth-1:0] line_match;
  logic [      Depth-1:0] gone;
  logic [ClientSlots-1:0] held_padded;
  logic [ClientSlots-1:0] room_padded;

  logic [ClientSlots-1:0] own_clear_padded;

  always_comb begin
    held_padded                      = '0;
    held_padded[NumClients-1:0]      = lock_held_i;
    room_padded                      = '0;
    room_padded[NumRequesters-1:0]   = room_i;
    own_clear_padded                 = '0;
    own_clear_padded[NumClients-1:0] = own_clear_i;
  end

  // A head that needs only its own client's room to replay. Heads that wait
  // for a PID, a write-back slot or the write queue wait for shared resources
  // and keep unclaimed entries in order. Claimed entries pass an unclaimed
  // head that cannot replay, since misses parked on a claimed way hold PIDs
  // until it binds, and take only the PID that such a head may not.
  assign head_open  = count_q != '0 && valid_q[head_q] && !claimed_q[head_q];
  assign head_waits = head_open && (!pid_free_i || (head_wb_q && !wb_free_i));
  assign head_stuck = head_open && !own_ready[head_q] && !room_padded[ctl_q[head_q].requester];

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      own_ready[slot]  = valid_q[slot] && own_q[slot] && held_padded[ctl_q[slot].requester];
      pass_claim[slot] = valid_q[slot] && !own_q[slot] && QueueBits'(slot) != head_q
          && (older_q[slot] & valid_q) == '0 && claimed_q[slot] && pid_avail_i;
      pass_plain[slot] = valid_q[slot] && !own_q[slot] && QueueBits'(slot) != head_q
          && (older_q[slot] & valid_q) == '0 && !claimed_q[slot] && pid_free_i && wb_free_i
          && room_padded[ctl_q[slot].requester];
    end
  end

  assign pass_ready = pass_claim | pass_plain;
  assign side_keep  = own_ready | pass_ready;
  assign side_ready = own_ready | (pass_claim & {Depth{head_waits || head_stuck}})
      | (pass_plain & {Depth{head_stuck}});

  sb_rr_pick #(
      .WIDTH(Depth)
  ) u_side_pick (
      .bits_i (side_ready),
      .start_i(head_q),
      .valid_o(side_pick_valid),
      .index_o(side_pick)
  );

  // A replay that leaves from behind the head leaves a hole, which is popped
  // when it reaches the head. So does a bind from behind the head.
  assign side_leave = resolve_q && !resolve_keep_q && flight_side_q && flight_slot_q != head_q;
  assign hole_pop = count_q != '0 && !valid_q[head_q] && !(resolve_q && !resolve_keep_q) && !bind_q;

  // A bind leaves at the edge after its command, like a resolved replay, so
  // the CAM entry and the queue entry overlap and the line is never unmatched
  assign pop = (resolve_q && !resolve_keep_q && !side_leave) || (bind_q && !bind_hole_q) || hole_pop;
  assign head_d = pop ? next_slot(head_q) : head_q;
  assign count_d = count_q + CountBits'(push2_q) + CountBits'(late_q) - CountBits'(pop);

  // The control word of the request at S3 is written to the slot behind
  // every slot taken before its outcome is known, and its payload from S5 if
  // it was pushed. That slot is free, or is the head leaving at this edge,
  // unless the queue is full, and the front end grants nothing that could
  // push into a full queue. A push from S5 goes ahead of the S3 pushes of
  // this cycle and the one before, which were granted after it. The slots
  // and the full flags are kept in registers so that the payload RAM's pins
  // hang off flops alone.
  logic                 write_full_q;
  logic                 write_near_q;
  logic [  CountBits:0] fill_next;
  logic [CountBits-1:0] free_q;

  assign fill_next = (CountBits + 1)'(count_d) + (CountBits + 1)'(push_q)
      + (CountBits + 1)'(push_valid_i) + (CountBits + 1)'(late_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
      write_full_q <= 1'b0;
      write_near_q <= 1'b0;
      free_q       <= CountBits'(Depth);
    end else begin
      write_slot_q <= advance(write_slot_q, push_valid_i, late_valid_i);
      write_full_q <= fill_next >= (CountBits + 1)'(Depth);
      write_near_q <= fill_next >= (CountBits + 1)'(Depth - 1);
      free_q       <= CountBits'((CountBits + 1)'(Depth) - fill_next);
    end
  end

  assign room        = !write_full_q || pop;
  assign room_next   = !write_near_q || (!write_full_q && pop);
  assign late_slot   = push_q ? push_slot_q : write_slot_q;
  assign stage_slot  = late_valid_i ? next_slot(write_slot_q) : write_slot_q;
  assign stage_write = stage_valid_i && (late_valid_i ? room_next : room);

  // Payload of an S3 push, or of a hit at S5 that may be pushed from there,
  // written into the slot it would take whether or not it is pushed
  assign pay_write   = push2_q || (late_stage_i && (push_q || room));
  assign pay_slot    = push2_q ? push2_slot_q : late_slot;

  // Pointers, valid bits and replay state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      in_flight_q  <= 1'b0;
      head_ready_q <= 1'b0;
      head_wb_q    <= 1'b0;
      claim_block_q <= 1'b0;
    end else begin
      tail_q  <= advance(tail_q, late_q, push2_q);
      head_q  <= head_d;
      count_q <= count_d;

      if (pop) valid_q[head_q] <= 1'b0;
      if (side_leave) valid_q[flight_slot_q] <= 1'b0;
      if (bind_q && bind_hole_q) valid_q[bind_slot_q] <= 1'b0;
      if (push2_q) valid_q[push2_slot_q] <= 1'b1;
      if (late_q) valid_q[late_slot_q] <= 1'b1;

      if (resolve_q) begin
        in_flight_q <= 1'b0;
      end else if (replay_valid_o && replay_ready_i) begin
        in_flight_q <= 1'b1;
      end

      // A head sent back for want of a write-back slot waits for one. Other
      // heads need only a PID, so slots that never free stop only them.
      if (resolve_q && !flight_side_q) head_wb_q <= resolve_keep_q && resolve_wb_q;

      // Claims stop behind an unclaimed head while a write-back slot is free,
      // so the claims already queued bind and the head then finds two PIDs
      // free. With no slot free the PIDs it waits for may be parked on one.
      claim_block_q <= head_open && wb_free_i;

      // The RAM returns undefined data when its read meets a write to the same
      // slot, so the head is offered only after a read that saw no write, and
      // not after a cycle in which the RAM read an owner entry.
      head_ready_q <= count_d != '0 && !(pay_write && pay_slot == head_d) && !side_reading;
    end
  end

  // Control words. A push from S5 beside the S3 push of the cycle before
  // moves that one into the next slot, where nothing was written yet.
  logic                 shift;
  logic [QueueBits-1:0] shift_slot;

  assign shift      = late_valid_i && push_q;
  assign shift_slot = next_slot(push_slot_q);

  always_ff @(posedge clk_i) begin
    if (stage_write) begin
      ctl_q[stage_slot] <= push_ctl_i;
      way_q[stage_slot] <= push_way_i;
    end
    if (shift) begin
      ctl_q[shift_slot] <= ctl_q[push_slot_q];
      way_q[shift_slot] <= way_q[push_slot_q];
    end
    if (late_valid_i) begin
      ctl_q[late_slot] <= late_ctl_i;
      way_q[late_slot] <= '0;
    end
  end

  // Claim and owner flags. The clear goes first, so the writes below check
  // the requester that they write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= '0;
      own_q     <= '0;
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (own_clear_padded[ctl_q[slot].requester]) own_q[slot] <= 1'b0;
      end
      if (stage_write) begin
        claimed_q[stage_slot] <= push_claim_i;
        own_q[stage_slot]     <= push_own_i && !own_clear_padded[push_ctl_i.requester];
      end
      if (shift) begin
        claimed_q[shift_slot] <= claimed_q[push_slot_q];
        own_q[shift_slot]     <= own_q[push_slot_q]
            && !own_clear_padded[ctl_q[push_slot_q].requester];
      end
      if (late_valid_i) begin
        claimed_q[late_slot] <= 1'b0;
        own_q[late_slot]     <= late_own_i && !own_clear_padded[late_ctl_i.requester];
      end
    end
  end

  // Owner waits, with the slots taken and not yet counted
  always_comb begin
    own_wait_o = '0;
    for (int c = 0; c < NumClients; c++) begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (((valid_q[slot] && own_q[slot]) || pending_own[slot])
            && ctl_q[slot].requester == RequesterWidth'(c)) begin
          own_wait_o[c] = 1'b1;
        end
      end
    end
  end

  // Side select. The pick is read from the RAM in the cycle it is made and
  // offered from the next, ahead of the head, as a bind if it is claimed
  // (the bind takes its write data from the RAM too). A passing entry is
  // dropped again if it loses its room or its PID before it is taken, so that
  // it never holds up the queue in turn.
  assign side_start = !in_flight_q && !side_sel_q && side_pick_valid && !resolve_q && !bind_q;
  assign side_reading = side_start || side_sel_q;
  assign read_slot = side_sel_q ? side_slot_q : (side_start ? side_pick : head_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_sel_q    <= 1'b0;
      side_slot_q   <= '0;
      flight_side_q <= 1'b0;
      flight_slot_q <= '0;
    end else begin
      if (side_start) begin
        side_sel_q  <= 1'b1;
        side_slot_q <= side_pick;
      end else if ((replay_valid_o && replay_ready_i) || bind_take || !side_keep[side_slot_q]) begin
        side_sel_q <= 1'b0;
      end
      if (replay_valid_o && replay_ready_i) begin
        flight_side_q <= side_sel_q;
        flight_slot_q <= side_sel_q ? side_slot_q : head_q;
      end
    end
  end

  // Older entries of the same line, from the lookup of each push. A slot that
  // leaves is cleared from every row, so a reused slot is never taken for an
  // older entry.
  always_comb begin
    gone = '0;
    if (pop) gone[head_q] = 1'b1;
    if (side_leave) gone[flight_slot_q] = 1'b1;
    if (bind_q && bind_hole_q) gone[bind_slot_q] = 1'b1;
  end

  // A push from S5 is older than the S3 pushes beside it and behind it, whose
  // lookups did not see it
  logic [Depth-1:0] match2_q;
  logic             late_line_s3;
  logic             late_line_s4;

  always_comb begin
    late_bit = '0;
    if (late_valid_i) late_bit[late_slot] = 1'b1;
  end

  assign late_line_s3 = late_ctl_i.index[IndexWidth-1:OffsetBits] == lookup_line_i;
  assign late_line_s4 = late_ctl_i.index[IndexWidth-1:OffsetBits]
      == ctl_q[push_slot_q].index[IndexWidth-1:OffsetBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q  <= '0;
      match2_q <= '0;
      for (int slot = 0; slot < Depth; slot++) older_q[slot] <= '0;
    end else begin
      match_q  <= line_match | (late_line_s3 ? late_bit : '0);
      match2_q <= (match_q & ~gone) | (late_line_s4 ? late_bit : '0);
      for (int slot = 0; slot < Depth; slot++) older_q[slot] <= older_q[slot] & ~gone;
      if (push2_q) older_q[push2_slot_q] <= match2_q & ~gone;
      // A push from S5 has no lookup of its own, so it takes every entry
      // already in the queue as older and never passes one
      if (late_q) older_q[late_slot_q] <= valid_q & ~gone;
    end
  end

  // Line data and mask
  assign push_payload.mask = s5_mask_i;
  assign push_payload.data = s5_data_i;

  sb_ram_1r1w #(
      .DEPTH(RamWords),
      .WIDTH(PayloadBits)
  ) u_payload_ram (
      .clk_i    (clk_i),
      .wr_en_i  (pay_write),
      .wr_addr_i(pay_slot),
      .wr_data_i(push_payload),
      .rd_en_i  (1'b1),
      .rd_addr_i(read_slot),
      .rd_data_o(head_payload)
  );

  // Line compare for new requests, with the registered push counted and an
  // entry that has just left not, wherever it was
  always_comb begin
    pending = '0;
    if (push_q) pending[push_slot_q] = 1'b1;
    if (push2_q) pending[push2_slot_q] = 1'b1;
    if (late_q) pending[late_slot_q] = 1'b1;
    pending_own = pending & own_q;
  end

  // The replay in flight that resolved as a hit is out of the lookup in the
  // cycle before its resolve lands, as it was when hits resolved at S3
  logic [Depth-1:0] leaving;

  always_comb begin
    leaving = '0;
    if (flight_leave_i) leaving[flight_slot_q] = 1'b1;
  end

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      line_match[slot] = (valid_q[slot] || pending[slot]) && !gone[slot] && !leaving[slot] &&
          ctl_q[slot].index[IndexWidth-1:OffsetBits] == lookup_line_i;
    end
  end

  assign lookup_hit_o = |line_match;

  // Entries that waited through a failed write-back or a double-bit error
  // in their dirty line. They were granted before the driver's invalidate,
  // so the host copy is stale for them and they must answer ST_POISONED
  // after it has dropped the poison. The invalidate marks every entry of
  // its line, a replay that may still refetch included, a push from S5 in
  // its cycle or the next, and the replay in flight, whose control word has
  // already left the queue. A flush names a way, so its line comes from the
  // tag, and the mark has its own compare, which ends in these flops.
  logic [      Depth-1:0] lost_live;
  logic [      Depth-1:0] lost_q;
  logic [      Depth-1:0] lost_set;
  logic                   lost_late;
  logic                   mark_q;
  logic [LineIdxBits-1:0] mark_line_q;
  logic                   flight_lost_q;
  logic [  QueueBits-1:0] replay_slot;

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      lost_live[slot] = (valid_q[slot] || pending[slot]) && !gone[slot] &&
          ctl_q[slot].index[IndexWidth-1:OffsetBits] == lost_line_i;
    end
  end

  assign lost_set    = lost_mark_i ? lost_live : '0;
  assign lost_late   = (lost_mark_i && late_ctl_i.index[IndexWidth-1:OffsetBits] == lost_line_i)
      || (mark_q && late_ctl_i.index[IndexWidth-1:OffsetBits] == mark_line_q);
  assign replay_slot = side_sel_q ? side_slot_q : head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q        <= '0;
      mark_q        <= 1'b0;
      mark_line_q   <= '0;
      flight_lost_q <= 1'b0;
    end else begin
      lost_q <= lost_q | lost_set;
      if (stage_write) lost_q[stage_slot] <= 1'b0;
      if (shift) lost_q[shift_slot] <= lost_q[push_slot_q] || lost_set[push_slot_q];
      if (late_valid_i) lost_q[late_slot] <= lost_late;
      mark_q      <= lost_mark_i;
      mark_line_q <= lost_line_i;
      if (replay_valid_o && replay_ready_i) begin
        flight_lost_q <= lost_q[replay_slot] || lost_set[replay_slot];
      end else if (in_flight_q && lost_set[flight_slot_q]) begin
        flight_lost_q <= 1'b1;
      end
    end
  end

  assign replay_lost_o = flight_lost_q;

  // Replay of a side entry, else of the head. An owner entry of a lock
  // already held never replays from the head, since it needs no PID.
  logic head_replay;

  always_comb begin
    replay_ctl_o        = ctl_q[side_sel_q?side_slot_q : head_q];
    replay_ctl_o.replay = 1'b1;
  end

  assign head_replay = count_q != '0 && valid_q[head_q] && head_ready_q && !in_flight_q && pid_free_i
      && (!head_wb_q || wb_free_i) && !claimed_q[head_q] && !own_ready[head_q] && !side_reading;
  assign replay_valid_o = (side_sel_q && !in_flight_q && side_keep[side_slot_q] && !claimed_q[side_slot_q])
      || head_replay;
  assign replay_data_o = head_payload.data;
  assign replay_mask_o = head_payload.mask;

  // Bind of a claimed head, or of a claimed entry passing an unclaimed head. A
  // bind leaving at this edge holds off the next.
  //
  // A claimed head is never stuck, so beside it only an owner entry can start
  // a side read. The head's bind therefore tests the owner entries directly
  // rather than the round-robin pick, which sits behind the head pointer and
  // otherwise reaches the payload RAM's write enable through this bind.
  logic own_any;

  assign own_any = |own_ready;
  assign head_bind = count_q != '0 && valid_q[head_q] && head_ready_q && !in_flight_q && pid_avail_i
      && claimed_q[head_q] && !bind_q && !side_sel_q && !(own_any && !resolve_q);
  assign pass_bind = side_sel_q && claimed_q[side_slot_q] && side_keep[side_slot_q] && !in_flight_q
      && !bind_q;

  // The side select register chooses the bind's slot, so the control word
  // and the write flag of the bind are read by registers alone
  assign bind_slot = side_sel_q ? side_slot_q : head_q;
  assign bind_valid_o = head_bind || pass_bind;
  assign bind_take = bind_valid_o && bind_ready_i;
  assign bind_ctl_o = ctl_q[bind_slot];
  assign bind_way_o = way_q[bind_slot];

  // The free count is a register for the grant's sake. It counts every push
  // already made and sees an entry leave a cycle late.
  assign free_o = free_q;

  assign claim_block_o = claim_block_q;

  // Queue checks
`ifndef SYNTHESIS
  // Slot pointers stay inside the queue, which is not a power of two deep
  a_slots_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(head_q) < Depth && 32'(tail_q) < Depth && 32'(write_slot_q) < Depth
      && 32'(push_slot_q) < Depth && 32'(push2_slot_q) < Depth && 32'(late_slot_q) < Depth
      && 32'(bind_slot_q) < Depth
      && 32'(side_slot_q) < Depth && 32'(flight_slot_q) < Depth);
  a_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> stage_write);
  a_write_slot_behind_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_slot_q == advance(advance(tail_q, late_q, push2_q), push_q, 1'b0));
  a_late_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_valid_i |-> room);
  a_late_at_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_q |-> late_slot_q == tail_q);
  a_push_behind_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push2_q |-> push2_slot_q == (late_q ? next_slot(
      tail_q
  ) : tail_q));
  a_shift_into_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift |-> shift_slot == write_slot_q);
  // Every slot taken, counted or not, fits in the queue, which the grant's
  // reservation for S1 to S5 ensures
  a_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count_q) + 32'(late_q) + 32'(push2_q) + 32'(push_q) <= Depth);
  a_late_is_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_valid_i |-> late_stage_i);
  a_payload_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push2_q && late_stage_i));
  a_late_not_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_valid_i |-> !late_ctl_i.replay);
  a_leave_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flight_leave_i |-> in_flight_q && !resolve_q);
  a_resolve_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resolve_valid_i |-> in_flight_q);
  a_one_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q |-> !replay_valid_o);
  a_replay_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_valid_o |-> valid_q[side_sel_q ? side_slot_q : head_q]);
  a_count_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(valid_q) <= 32'(count_q));
  a_replay_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_valid_o && !replay_ready_i |=> replay_valid_o || !pid_free_i || !wb_free_i || side_reading);
  a_own_replay_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      side_sel_q && own_q[side_slot_q] |-> own_ready[side_slot_q]);
  a_hole_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) side_leave |-> valid_q[flight_slot_q]);
  a_bind_hole_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bind_q && bind_hole_q |-> valid_q[bind_slot_q] && bind_slot_q != head_q);
  a_claim_never_replayed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_valid_o |-> !claimed_q[side_sel_q ? side_slot_q : head_q]);
  a_head_bind_side_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_bind == (count_q != '0 && valid_q[head_q] && head_ready_q && !in_flight_q && pid_avail_i
      && claimed_q[head_q] && !bind_q && !side_reading));
  a_bind_slot_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bind_valid_o |-> bind_slot == (head_bind ? head_q : side_slot_q));
  a_bind_not_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bind_take |-> !in_flight_q && !resolve_q && valid_q[bind_slot]);

  // Passing entries: only past a head that waits for its client's room, never
  // past an older entry of their own line, checked here by queue position
  // rather than through the older-entry rows
  function automatic logic older_of_line(logic [QueueBits-1:0] slot);
    int age;
    int other_age;
    age = (32'(slot) >= 32'(head_q)) ? 32'(slot) - 32'(head_q) : 32'(slot) + Depth - 32'(head_q);
    older_of_line = 1'b0;
    for (int other = 0; other < Depth; other++) begin
      other_age = (other >= 32'(head_q)) ? other - 32'(head_q) : other + Depth - 32'(head_q);
      if (valid_q[other] && other_age < age && ctl_q[other].index[IndexWidth-1:OffsetBits]
          == ctl_q[slot].index[IndexWidth-1:OffsetBits])
        older_of_line = 1'b1;
    end
  endfunction

  a_pass_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      side_start && !own_q[side_pick]
      |-> (head_stuck || (claimed_q[side_pick] && head_waits)) && !older_of_line(side_pick));
  a_pass_bind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_bind |-> !own_q[side_slot_q] && !older_of_line(
      side_slot_q
  ));
  a_pass_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      side_sel_q && replay_valid_o && !own_q[side_slot_q] |-> !older_of_line(
      side_slot_q
  ));
  a_lookup_is_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> push_ctl_i.index[IndexWidth-1:OffsetBits] == lookup_line_i);
  a_claim_is_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_claim_i |-> push_valid_i);
  a_free_counts_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(free_o) + 32'(count_q) + 32'(late_q) + 32'(push2_q) + 32'(push_q) == Depth);
  // A claim never waits on a write-back, so no invalidate marks it
  a_lost_not_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lost_q & claimed_q & valid_q) == '0);
  a_lost_mark_not_pushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lost_mark_i |-> !push_valid_i);
  a_lost_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> ($past(lost_q & valid_q & ~gone) & ~lost_q) == '0);
  a_lost_replayed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_valid_o && replay_ready_i && lost_q[replay_slot] |=> replay_lost_o);
  a_wb_only_when_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resolve_wb_i |-> resolve_keep_i);

  // The two PIDs: a bind needs any, a replay one that S3 may take
  a_free_is_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pid_free_i |-> pid_avail_i);
  a_replay_free_pid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_valid_o && !own_ready[side_sel_q ? side_slot_q : head_q] |-> pid_free_i);
  a_bind_any_pid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bind_valid_o |-> pid_avail_i);
  // A claimed entry may pass only an unclaimed head
  a_claim_pass_open_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_bind && side_slot_q != head_q |-> !claimed_q[head_q] || !valid_q[head_q]);
  a_claim_block_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_block_o == $past(head_open && wb_free_i));
`endif

endmodule
