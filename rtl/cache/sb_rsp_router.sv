// Response ports of one cache engine. Each requester has a small FIFO behind
// its port, and a credit counter that covers every response that may still
// land in it: a grant takes a credit, and the credit comes back when the
// response leaves the port or when S3 finds that the request makes no S5
// response. A request sent to the retry queue keeps its credit, and its replay
// takes none. Released responses and spill drains look only at the credits
// outside the retry queue, because a client whose credits all wait there
// would otherwise hold the PIDs that those requests need. The S5 response always owns its port and falls into the FIFO when
// ready is low. Released responses from the outstanding manager take a free
// slot that no credit holds, or else their PID is queued per requester while
// the data waits in the line RAM, and the queue is drained as slots free up.
module sb_rsp_router
  import sb_pkg::*;
#(
    parameter cfg_t CFG   = CfgQpc,
    parameter type  rsp_t = qpc_rsp_t
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Credits
    input logic                      grant_valid_i,
    input logic [RequesterWidth-1:0] grant_requester_i,
    input logic                      grant_held_i,
    input logic                      credit_ret_valid_i,
    input logic [RequesterWidth-1:0] credit_ret_requester_i,
    input logic                      credit_hold_valid_i,
    // A claimed miss bound from the retry queue returns its kept credit
    input logic                      bind_valid_i,
    input logic [RequesterWidth-1:0] bind_requester_i,

    // S5 response
    input logic                      s5_valid_i,
    input logic [RequesterWidth-1:0] s5_requester_i,
    input rsp_t                      s5_rsp_i,

    // Released responses, accepted in the same cycle
    input  logic                      rel_valid_i,
    input  logic [RequesterWidth-1:0] rel_requester_i,
    input  logic [      PidWidth-1:0] rel_pid_i,
    input  rsp_t                      rel_rsp_i,
    output logic                      rel_accept_o,

    // Spill drain, response one cycle after the handshake
    output logic                spill_rd_valid_o,
    input  logic                spill_rd_ready_i,
    output logic [PidWidth-1:0] spill_rd_pid_o,
    input  rsp_t                spill_rd_rsp_i,
    output logic                spill_done_o,
    output logic [PidWidth-1:0] spill_done_pid_o,

    // Client ports
    output logic [NumRequesters-1:0] rsp_valid_o,
    input  logic [NumRequesters-1:0] rsp_ready_i,
    output rsp_t [NumRequesters-1:0] rsp_o,
    output logic [NumRequesters-1:0] credit_ok_o,
    output logic [NumRequesters-1:0] replay_room_o,
    output logic [NumRequesters-1:0] skip_grant_o
);

  localparam int unsigned Depth = CFG.rsp_fifo_depth;
  localparam int unsigned NumPids = CFG.pids;
  localparam int unsigned SlotBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned FillBits = $clog2(Depth + 1);
  // Wake-ups are granted without a credit check, and releases may use slots
  // kept for the retry queue, so the count can pass the FIFO depth.
  localparam int unsigned CreditBits = $clog2(2 * Depth + 8 + 1);
  localparam int unsigned SpillCountBits = $clog2(NumPids + 1);
  localparam int unsigned PidIndexBits = $clog2(NumPids);

  function automatic logic [SlotBits-1:0] next_slot(logic [SlotBits-1:0] slot);
    return (slot == SlotBits'(Depth - 1)) ? '0 : slot + 1'b1;
  endfunction

  // PID values at or above CFG.pids never occur
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [PidIndexBits-1:0] pid_index(logic [PidWidth-1:0] pid);
    return pid[PidIndexBits-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [NumRequesters-1:0] decode(logic valid,
                                                      logic [RequesterWidth-1:0] requester);
    logic [NumRequesters-1:0] onehot;
    onehot = '0;
    for (int r = 0; r < NumRequesters; r++) begin
      if (valid && requester == RequesterWidth'(r)) onehot[r] = 1'b1;
    end
    return onehot;
  endfunction

  // Per-requester events
  logic [NumRequesters-1:0] grant_hit;
  logic [NumRequesters-1:0] credit_ret_hit;
  logic [NumRequesters-1:0] s5_here;
  logic [NumRequesters-1:0] rel_here;
  logic [NumRequesters-1:0] rel_room;
  logic [NumRequesters-1:0] rel_take;
  logic [NumRequesters-1:0] rel_spill;
  logic [NumRequesters-1:0] drain_here;
  logic [NumRequesters-1:0] drain_take;
  logic [NumRequesters-1:0] drain_arrive;
  logic [NumRequesters-1:0] leave;
  logic [NumRequesters-1:0] fifo_pop;
  logic [NumRequesters-1:0] fifo_empty;
  logic [NumRequesters-1:0] spill_empty;

  assign grant_hit      = decode(grant_valid_i && !grant_held_i, grant_requester_i);
  assign credit_ret_hit = decode(credit_ret_valid_i, credit_ret_requester_i);
  assign s5_here        = decode(s5_valid_i, s5_requester_i);
  assign rel_here       = decode(rel_valid_i, rel_requester_i);

  // Drain in flight
  logic                      drain_valid_q;
  logic [RequesterWidth-1:0] drain_requester_q;
  logic [      PidWidth-1:0] drain_pid_q;

  assign drain_arrive = decode(drain_valid_q, drain_requester_q);

  // Credit counters, with the credits kept by requests in the retry queue
  logic [NumRequesters-1:0] held_grant;
  logic [NumRequesters-1:0] hold_hit;
  logic [NumRequesters-1:0] bind_hit;
  logic [   CreditBits-1:0] used_q     [NumRequesters];
  logic [   CreditBits-1:0] held_q     [NumRequesters];
  logic [   CreditBits-1:0] active     [NumRequesters];

  assign held_grant = decode(grant_valid_i && grant_held_i, grant_requester_i);
  assign hold_hit   = decode(credit_hold_valid_i, credit_ret_requester_i);
  assign bind_hit   = decode(bind_valid_i, bind_requester_i);

  for (genvar r = 0; r < NumRequesters; r++) begin : g_credit
    assign active[r] = used_q[r] - held_q[r];

    // One slot stays free for a grant in the same cycle.
    assign rel_room[r] = spill_empty[r] && !drain_arrive[r] && active[r] < CreditBits'(Depth - 1);
    assign credit_ok_o[r] = used_q[r] < CreditBits'(Depth);
    assign replay_room_o[r] = active[r] < CreditBits'(Depth);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        used_q[r] <= '0;
        held_q[r] <= '0;
      end else begin
        used_q[r] <= used_q[r] + CreditBits'(grant_hit[r]) + CreditBits'(rel_take[r])
            + CreditBits'(drain_take[r]) - CreditBits'(leave[r]) - CreditBits'(credit_ret_hit[r])
            - CreditBits'(bind_hit[r]);
        held_q[r] <= held_q[r] + CreditBits'(hold_hit[r]) - CreditBits'(held_grant[r])
            - CreditBits'(bind_hit[r]);
      end
    end
  end

  // Releases, selected by the one-hot requester so no index runs past the ninth
  // Accept does not look at rel_valid_i, which the release engine derives from it
  assign rel_accept_o = |(decode(1'b1, rel_requester_i) & rel_room);
  assign rel_take     = rel_here & rel_room;
  assign rel_spill    = rel_here & ~rel_room;

  // Response FIFOs with two push ports: the S5 response that found ready low,
  // and a released or drained response.
  rsp_t [NumRequesters-1:0] fifo_head;

  for (genvar r = 0; r < NumRequesters; r++) begin : g_fifo
    rsp_t                storage_q   [Depth];
    logic [SlotBits-1:0] read_ptr_q;
    logic [SlotBits-1:0] write_ptr_q;
    logic [FillBits-1:0] count_q;
    logic                push_s5;
    logic                push_other;
    rsp_t                other_rsp;

    assign push_s5    = s5_here[r] && !rsp_ready_i[r];
    assign push_other = rel_take[r] || drain_arrive[r];
    assign other_rsp  = drain_arrive[r] ? spill_rd_rsp_i : rel_rsp_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_ptr_q  <= '0;
        write_ptr_q <= '0;
        count_q     <= '0;
      end else begin
        if (fifo_pop[r]) read_ptr_q <= next_slot(read_ptr_q);
        if (push_s5 && push_other) begin
          write_ptr_q <= next_slot(next_slot(write_ptr_q));
        end else if (push_s5 || push_other) begin
          write_ptr_q <= next_slot(write_ptr_q);
        end
        count_q <= count_q + FillBits'(push_s5) + FillBits'(push_other) - FillBits'(fifo_pop[r]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_s5) storage_q[write_ptr_q] <= s5_rsp_i;
      if (push_other) storage_q[push_s5?next_slot(write_ptr_q) : write_ptr_q] <= other_rsp;
    end

    assign fifo_empty[r] = (count_q == '0);
    assign fifo_head[r]  = storage_q[read_ptr_q];

    // FIFO checks
`ifndef SYNTHESIS
    a_fifo_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(count_q) + 32'(push_s5) + 32'(push_other) - 32'(fifo_pop[r]) <= Depth);
    a_fifo_within_credits :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= 32'(used_q[r]));
`endif
  end

  // Ports
  for (genvar r = 0; r < NumRequesters; r++) begin : g_port
    assign rsp_valid_o[r]  = s5_here[r] || !fifo_empty[r];
    assign rsp_o[r]        = s5_here[r] ? s5_rsp_i : fifo_head[r];
    assign fifo_pop[r]     = !s5_here[r] && !fifo_empty[r] && rsp_ready_i[r];
    assign leave[r]        = rsp_valid_o[r] && rsp_ready_i[r];
    // A waiting response gets the port five cycles later because the
    // requester's next grant is skipped.
    assign skip_grant_o[r] = s5_here[r] && (!fifo_empty[r] || !spill_empty[r]);
  end

  // Spill queues, linked through a PID-indexed next array
  logic [      PidWidth-1:0] spill_next_q   [      NumPids];
  logic [      PidWidth-1:0] spill_head_q   [NumRequesters];
  logic [      PidWidth-1:0] spill_tail_q   [NumRequesters];
  logic [SpillCountBits-1:0] spill_count_q  [NumRequesters];

  logic [SpillCountBits-1:0] spill_remaining[NumRequesters];

  for (genvar r = 0; r < NumRequesters; r++) begin : g_spill
    assign spill_empty[r] = (spill_count_q[r] == '0);
    assign spill_remaining[r] = spill_count_q[r] - SpillCountBits'(drain_take[r]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        spill_head_q[r]  <= '0;
        spill_tail_q[r]  <= '0;
        spill_count_q[r] <= '0;
      end else begin
        spill_count_q[r] <= spill_remaining[r] + SpillCountBits'(rel_spill[r]);
        if (rel_spill[r]) begin
          spill_tail_q[r] <= rel_pid_i;
          if (spill_remaining[r] == '0) spill_head_q[r] <= rel_pid_i;
        end
        if (drain_take[r] && !(rel_spill[r] && spill_remaining[r] == '0)) begin
          spill_head_q[r] <= spill_next_q[pid_index(spill_head_q[r])];
        end
      end
    end
  end

  // Tail of the released requester's queue
  logic                      rel_link;
  logic [      PidWidth-1:0] rel_tail;

  always_comb begin
    rel_link = 1'b0;
    rel_tail = '0;
    for (int r = 0; r < NumRequesters; r++) begin
      if (rel_spill[r] && spill_remaining[r] != '0) begin
        rel_link = 1'b1;
        rel_tail = spill_tail_q[r];
      end
    end
  end

  // Links need no reset because a link is read only behind a counted entry
  always_ff @(posedge clk_i) begin
    if (rel_link) begin
      spill_next_q[pid_index(rel_tail)] <= rel_pid_i;
    end
  end

  // Drain pick, round-robin over requesters with room
  logic [ NumRequesters-1:0] drain_ready;
  logic [RequesterWidth-1:0] drain_pointer_q;
  logic [RequesterWidth-1:0] drain_pick;
  logic                      drain_any;

  for (genvar r = 0; r < NumRequesters; r++) begin : g_drain_ready
    assign drain_ready[r] = !spill_empty[r] && active[r] < CreditBits'(Depth - 1);
  end

  // The pointer never passes NumRequesters - 1, and the search runs over
  // requester numbers so that no index can pass the last requester.
  always_comb begin
    logic found_at_pointer;
    logic found_below;

    drain_any        = 1'b0;
    drain_pick       = '0;
    found_at_pointer = 1'b0;
    found_below      = 1'b0;
    for (int r = NumRequesters - 1; r >= 0; r--) begin
      if (drain_ready[r] && RequesterWidth'(r) >= drain_pointer_q) begin
        found_at_pointer = 1'b1;
        drain_pick       = RequesterWidth'(r);
      end
    end
    if (!found_at_pointer) begin
      for (int r = NumRequesters - 1; r >= 0; r--) begin
        if (drain_ready[r]) begin
          found_below = 1'b1;
          drain_pick  = RequesterWidth'(r);
        end
      end
    end
    drain_any = found_at_pointer || found_below;
  end

  assign drain_here = decode(drain_any, drain_pick);

  always_comb begin
    spill_rd_pid_o = '0;
    for (int r = 0; r < NumRequesters; r++) begin
      if (drain_here[r]) spill_rd_pid_o = spill_head_q[r];
    end
  end

  assign spill_rd_valid_o = drain_any;
  assign drain_take       = drain_here & {NumRequesters{spill_rd_ready_i}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_pointer_q   <= '0;
      drain_valid_q     <= 1'b0;
      drain_requester_q <= '0;
      drain_pid_q       <= '0;
    end else begin
      drain_valid_q <= spill_rd_valid_o && spill_rd_ready_i;
      if (spill_rd_valid_o && spill_rd_ready_i) begin
        drain_requester_q <= drain_pick;
        drain_pid_q <= spill_rd_pid_o;
        drain_pointer_q   <= (drain_pick == RequesterWidth'(NumRequesters - 1))
            ? '0 : drain_pick + 1'b1;
      end
    end
  end

  assign spill_done_o     = drain_valid_q;
  assign spill_done_pid_o = drain_pid_q;

  // Credit and spill checks
`ifndef SYNTHESIS
  logic [NumPids-1:0] spilled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spilled_q <= '0;
    end else begin
      if (rel_valid_i && !rel_accept_o) spilled_q[pid_index(rel_pid_i)] <= 1'b1;
      if (spill_rd_valid_o && spill_rd_ready_i) spilled_q[pid_index(spill_rd_pid_o)] <= 1'b0;
    end
  end

  // Credits held in the pipeline. A grant holds its credit through S1 to S3,
  // and past S3 only if it did not give it back, in which case it is either
  // kept for the retry queue or answered at S5.
  logic [NumRequesters-1:0] any_grant;
  logic [NumRequesters-1:0] in_s1_q;
  logic [NumRequesters-1:0] in_s2_q;
  logic [NumRequesters-1:0] in_s3_q;
  logic [NumRequesters-1:0] answer_s4_q;
  logic [NumRequesters-1:0] answer_s5_q;

  assign any_grant = decode(grant_valid_i, grant_requester_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_s1_q     <= '0;
      in_s2_q     <= '0;
      in_s3_q     <= '0;
      answer_s4_q <= '0;
      answer_s5_q <= '0;
    end else begin
      in_s1_q     <= any_grant;
      in_s2_q     <= in_s1_q;
      in_s3_q     <= in_s2_q;
      answer_s4_q <= in_s3_q & ~credit_ret_hit & ~hold_hit;
      answer_s5_q <= answer_s4_q;
    end
  end

  a_credit_return_at_s3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((credit_ret_hit | hold_hit) & ~in_s3_q) == '0);
  a_return_or_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(credit_ret_valid_i && credit_hold_valid_i));
  a_answer_at_s5 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s5_here == answer_s5_q);

  for (genvar r = 0; r < NumRequesters; r++) begin : g_checks
    a_credit_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(leave[r]) + 32'(credit_ret_hit[r]) + 32'(bind_hit[r]) <= 32'(used_q[r]) + 32'(grant_hit[r]));
    a_replay_holds_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_grant[r] |-> held_q[r] != '0);
    a_bind_holds_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bind_hit[r] |-> held_q[r] > CreditBits'(held_grant[r]));
    a_fifo_within_active :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(g_fifo[r].count_q) <= 32'(active[r]) && 32'(active[r]) <= Depth + 8);
    a_spill_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(spill_count_q[r]) <= NumPids);
    // Every credit in use belongs to a request in the pipeline, a response in
    // the FIFO or a drained response on its way in, so none can leak.
    a_credits_accounted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(used_q[r]) == 32'(g_fifo[r].count_q) + 32'(in_s1_q[r]) + 32'(in_s2_q[r])
        + 32'(in_s3_q[r]) + 32'(answer_s4_q[r]) + 32'(answer_s5_q[r]) + 32'(drain_arrive[r])
        + 32'(held_q[r]));
  end

  a_spill_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_valid_i && !rel_accept_o |-> !spilled_q[pid_index(
      rel_pid_i
  )]);
  a_drain_spilled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spill_rd_valid_o |-> spilled_q[pid_index(
      spill_rd_pid_o
  )]);
  a_rel_known_requester :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_valid_i |-> 32'(rel_requester_i) < NumRequesters);
`endif

endmodule
