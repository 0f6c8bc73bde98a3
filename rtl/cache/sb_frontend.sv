// Client front end of one cache engine. Each cycle it grants at most one of
// the retry replay, a wake-up, an unlock lane or a requester, in that order,
// with the requesters picked by weighted round-robin. A grant is made only
// when every resource the request may need later is sure to be free. The
// client request is parsed into the engine's control word with its entry
// placed in the line, and the grant is registered into S1 here, ahead of the
// tag pipeline.
module sb_frontend
  import sb_pkg::*;
#(
    parameter cfg_t CFG   = CfgQpc,
    parameter type  req_t = qpc_req_t
) (
    input logic clk_i,
    // Assertions are disabled by the raw reset, and no grant is made in reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Requesters
    input  logic [NumRequesters-1:0] req_valid_i,
    output logic [NumRequesters-1:0] req_ready_o,
    input  req_t [NumRequesters-1:0] req_i,

    // Unlock lanes
    input  logic [NumClients-1:0] unlock_valid_i,
    output logic [NumClients-1:0] unlock_ready_o,
    input  req_t [NumClients-1:0] unlock_i,

    // Retry replay
    input  logic                        replay_valid_i,
    output logic                        replay_ready_o,
    input  ctl_t                        replay_ctl_i,
    input  logic [CFG.line_bytes*8-1:0] replay_data_i,
    input  logic [  CFG.line_bytes-1:0] replay_mask_i,

    // Wake-up of a parked miss
    input  logic wake_valid_i,
    output logic wake_ready_o,
    input  ctl_t wake_ctl_i,

    // Settings and resources
    input logic [            NumRequesters-1:0][WeightWidth-1:0] weight_i,
    input logic [                         31:0]                  table_size_i,
    input logic [            NumRequesters-1:0]                  credit_ok_i,
    input logic [            NumRequesters-1:0]                  replay_room_i,
    input logic [            NumRequesters-1:0]                  skip_grant_i,
    input logic [$clog2(CFG.retry_depth+1)-1:0]                  retry_free_i,
    input logic [  $clog2(CFG.dwq_depth+1)-1:0]                  dwq_free_i,
    input logic                                                  dwq_drain_i,
    input logic [                          1:0]                  unlock_stage_free_i,
    input logic [               NumClients-1:0]                  unlock_wait_i,

    // Lock owner exemption from the retry-slot check, and the clients whose
    // request is to the line they hold locked
    input logic [NumRequesters-1:0] lock_owner_req_i,
    input logic [   NumClients-1:0] lock_owner_unlock_i,
    input logic [   NumClients-1:0] lock_owner_line_i,

    // Read-lock answers, at S5 and from the release engine
    input logic                      s5_lock_answer_i,
    input logic [RequesterWidth-1:0] s5_lock_client_i,
    input logic                      rel_lock_answer_i,
    input logic [RequesterWidth-1:0] rel_lock_client_i,

    // Grant, for the credits of the router in the grant cycle
    output logic                      grant_valid_o,
    output logic [RequesterWidth-1:0] grant_requester_o,
    output logic                      grant_replay_o,

    // S1 registers of the grant
    output logic                        s1_valid_o,
    output ctl_t                        s1_ctl_o,
    output logic [CFG.line_bytes*8-1:0] s1_data_o,
    output logic [  CFG.line_bytes-1:0] s1_mask_o,

    // A cycle open to grants in which nothing was granted
    output logic idle_o
);

  localparam int unsigned LineBits = CFG.line_bytes * 8;
  localparam int unsigned LineBytes = CFG.line_bytes;
  localparam int unsigned PushStages = 5;
  localparam int unsigned UnlockStages = 4;
  localparam int unsigned WriteStages = 5;
  localparam int unsigned CountBits = 3;
  localparam int unsigned ReqBits = $bits(req_t);
  localparam int unsigned RequesterIndexBits = $clog2(NumRequesters);
  localparam int unsigned ClientIndexBits = $clog2(NumClients);

  function automatic logic is_force(op_e op);
    return CFG.lock_en && op == OP_FORCE_UNLOCK;
  endfunction

  // Requests in flight that may still need a resource
  logic [  PushStages-1:0] push_stages_q;
  logic [ WriteStages-1:0] write_stages_q;
  logic [UnlockStages-1:0] unlock_stages_q;
  logic [   CountBits-1:0] push_count;
  logic [   CountBits-1:0] write_count;
  logic [   CountBits-1:0] unlock_count;
  logic                    retry_room;
  logic                    dwq_room;
  logic                    unlock_room;

  always_comb begin
    push_count   = '0;
    write_count  = '0;
    unlock_count = '0;
    for (int i = 0; i < PushStages; i++) push_count += CountBits'(push_stages_q[i]);
    for (int i = 0; i < WriteStages; i++) write_count += CountBits'(write_stages_q[i]);
    for (int i = 0; i < UnlockStages; i++) unlock_count += CountBits'(unlock_stages_q[i]);
  end

  // One free slot for each request in S1 to S5 that may still push, plus
  // this one. A hit that finds a double-bit error is pushed from S5.
  assign retry_room = 32'(retry_free_i) > 32'(push_count);
  assign dwq_room = 32'(dwq_free_i) > 32'(write_count);

  // An unlock with waiters may need the outstanding manager's stage at S4
  assign unlock_room = 32'(unlock_stage_free_i) > 32'(unlock_count);

  // Per-requester flags padded to a power of two for lookups by index
  localparam int unsigned RequesterSlots = 1 << RequesterWidth;
  localparam int unsigned ClientSlots = 1 << ClientIndexBits;

  logic [RequesterSlots-1:0] credit_padded;
  logic [RequesterSlots-1:0] owner_req_padded;
  logic [   ClientSlots-1:0] owner_unlock_padded;
  logic [RequesterSlots-1:0] owner_hold;

  // A read-lock that hits on its replay is answered at S5 while requests of
  // its client to the line, granted before that answer, may still wait in
  // the retry queue as owner entries. A later request of the client to its
  // locked line must come after them and would join them, so it is not
  // granted until they have left, and is then a hit answered at t+5.
  always_comb begin
    credit_padded                       = '0;
    owner_req_padded                    = '0;
    owner_unlock_padded                 = '0;
    owner_hold                          = '0;
    credit_padded[NumRequesters-1:0]    = credit_ok_i;
    owner_req_padded[NumRequesters-1:0] = lock_owner_req_i;
    owner_unlock_padded[NumClients-1:0] = lock_owner_unlock_i;
    owner_hold[NumClients-1:0]          = lock_owner_line_i & unlock_wait_i;
  end

  // Eligibility
  logic [ NumRequesters-1:0] req_ok;
  logic [    NumClients-1:0] unlock_ok;
  logic                      replay_ok;
  logic                      wake_ok;

  // A client's request port waits while its unlock lane holds an unlock that
  // cannot be granted yet, so a request sent after the unlock (a new
  // read-lock, say) never passes it.
  logic [RequesterSlots-1:0] unlock_held;

  always_comb begin
    unlock_held = '0;
    for (int c = 0; c < NumClients; c++) begin
      unlock_ok[c] = CFG.lock_en && unlock_valid_i[c] && credit_ok_i[c] && !skip_grant_i[c]
          && unlock_room && !unlock_wait_i[c] && (lock_owner_unlock_i[c] || retry_room)
          && (!is_write(unlock_i[c].op) || dwq_room);
      unlock_held[c] = CFG.lock_en && unlock_valid_i[c] && !unlock_ok[c];
    end
    for (int r = 0; r < NumRequesters; r++) begin
      req_ok[r] = req_valid_i[r] && credit_ok_i[r] && !skip_grant_i[r] && !unlock_held[r]
          && !owner_hold[r] && (lock_owner_req_i[r] || retry_room)
          && (!is_write(req_i[r].op) || dwq_room)
          && (r != ReqMaint || !is_force(req_i[r].op) || unlock_room);
    end
  end

  // A request in the retry queue still holds the credit of its first grant.
  // Its replay waits only while its own client's FIFO and pipeline are full,
  // since released responses may have used the slot it kept.
  logic [RequesterSlots-1:0] replay_room_padded;

  always_comb begin
    replay_room_padded                    = '0;
    replay_room_padded[NumRequesters-1:0] = replay_room_i;
  end

  assign replay_ok = replay_valid_i && replay_room_padded[replay_ctl_i.requester] && (!is_write(
      replay_ctl_i.op
  ) || dwq_room);

  // A woken head still owns its line in the outstanding manager, so it resolves
  // as a miss or parks again and never writes the data write queue
  assign wake_ok = wake_valid_i;

  // Priority: replay, wake, unlock lanes, then the requesters
  logic                          new_ok;
  logic                          replay_yield;
  logic                          replay_go;
  logic                          replay_waited_q;
  logic                          take_replay;
  logic                          take_wake;
  logic                          take_unlock;
  logic [   ClientIndexBits-1:0] unlock_index;
  logic                          arb_enable;
  logic                          arb_valid;
  logic [RequesterIndexBits-1:0] arb_index;
  logic [     NumRequesters-1:0] arb_grant;

  // The data write queue asks for an idle cycle when an entry has waited too
  // long for its bank, so we grant nothing in that cycle.
  logic                          open;

  assign open         = rst_ni && !dwq_drain_i;

  // A replay gives way to a new request once, and then goes ahead of every
  // new request until it is granted. Replays come at most once in five cycles,
  // so at one request per two cycles the replay finds a free cycle right
  // after the one it gave up, and no new request is refused for it.
  assign new_ok       = (|req_ok) || (|unlock_ok);
  assign replay_yield = replay_ok && new_ok && !wake_ok && !replay_waited_q;
  assign replay_go    = replay_ok && !replay_yield;

  assign take_replay  = open && replay_go;
  assign take_wake    = open && wake_ok && !replay_ok;
  assign take_unlock  = open && (|unlock_ok) && !replay_go && !wake_ok;
  assign arb_enable   = open && !replay_go && !wake_ok && !(|unlock_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_waited_q <= 1'b0;
    end else if (take_replay) begin
      replay_waited_q <= 1'b0;
    end else if (open && replay_yield) begin
      replay_waited_q <= 1'b1;
    end
  end

  always_comb begin
    unlock_index = '0;
    for (int c = NumClients - 1; c >= 0; c--) begin
      if (unlock_ok[c]) unlock_index = ClientIndexBits'(c);
    end
  end

  sb_wrr_arbiter #(
      .NUM_INPUTS (NumRequesters),
      .WEIGHT_BITS(WeightWidth)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_ok),
      .weight_i     (weight_i),
      .enable_i     (arb_enable),
      .grant_o      (arb_grant),
      .grant_index_o(arb_index),
      .grant_valid_o(arb_valid)
  );

  // Handshakes
  always_comb begin
    unlock_ready_o = '0;
    if (take_unlock) unlock_ready_o[unlock_index] = 1'b1;
  end

  assign req_ready_o    = arb_grant;
  assign replay_ready_o = take_replay;
  assign wake_ready_o   = take_wake;

  // Read-locks not yet answered, per client. An unlock granted while its
  // client has one is answered ST_LOCK_ERR and changes nothing, because the
  // read-lock may still give its lock back at S5 or take it in a walk. Grants
  // and released answers are counted a cycle late to keep the adder off the
  // arbiter and the release engine. That is still in time, because a released
  // answer reaches the port a cycle after the release at the earliest.
  localparam int unsigned LockCountBits = $clog2(
      CFG.rsp_fifo_depth + CFG.retry_depth + CFG.pids + 1
  );

  logic [NumClients-1:0] lock_open;

  if (CFG.lock_en) begin : g_lock_open
    logic [NumClients-1:0]                    lock_grant;
    logic [NumClients-1:0]                    lock_grant_q;
    logic [NumClients-1:0]                    s5_answer;
    logic [NumClients-1:0]                    rel_answer;
    logic [NumClients-1:0]                    rel_answer_q;
    logic [NumClients-1:0][LockCountBits-1:0] lock_count_q;
    logic [NumClients-1:0][LockCountBits-1:0] lock_count_d;
    logic [NumClients-1:0]                    lock_open_q;

    always_comb begin
      for (int client = 0; client < NumClients; client++) begin
        lock_grant[client] = arb_grant[client] && req_i[client].op == OP_READ_LOCK;
        s5_answer[client] = s5_lock_answer_i && s5_lock_client_i == RequesterWidth'(client);
        rel_answer[client] = rel_lock_answer_i && rel_lock_client_i == RequesterWidth'(client);
        lock_count_d[client] = lock_count_q[client] + LockCountBits'(lock_grant_q[client])
            - LockCountBits'(s5_answer[client]) - LockCountBits'(rel_answer_q[client]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lock_grant_q <= '0;
        rel_answer_q <= '0;
        lock_count_q <= '0;
        lock_open_q  <= '0;
      end else begin
        lock_grant_q <= lock_grant;
        rel_answer_q <= rel_answer;
        lock_count_q <= lock_count_d;
        for (int client = 0; client < NumClients; client++) begin
          lock_open_q[client] <= lock_count_d[client] != '0;
        end
      end
    end

    assign lock_open = lock_open_q | lock_grant_q;

`ifndef SYNTHESIS
    // No read-lock is answered within a cycle of its grant
    for (genvar c = 0; c < NumClients; c++) begin : g_lock_count_checks
      a_answer_counted :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(s5_answer[c]) + 32'(rel_answer_q[c]) <= 32'(lock_count_q[c]));
      a_count_room :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          lock_grant_q[c] |-> lock_count_q[c] != '1);
    end
`endif
  end else begin : g_no_lock_open
    // The answers are tied off outside QPC
    // verilator lint_off UNUSEDSIGNAL
    logic unused_answers;
    assign unused_answers = ^{
      s5_lock_answer_i, s5_lock_client_i, rel_lock_answer_i, rel_lock_client_i
    };
    // verilator lint_on UNUSEDSIGNAL

    assign lock_open = '0;
  end

  // Selected client request
  logic [       ReqBits-1:0] selected_bits;
  req_t                      selected_req;
  logic [RequesterWidth-1:0] selected_requester;
  logic                      selected_owner;

  always_comb begin
    selected_bits = '0;
    for (int r = 0; r < NumRequesters; r++) begin
      selected_bits |= req_i[r] & {ReqBits{arb_grant[r]}};
    end
    for (int c = 0; c < NumClients; c++) begin
      selected_bits |= unlock_i[c] & {ReqBits{unlock_ready_o[c]}};
    end
  end

  assign selected_req = req_t'(selected_bits);
  assign selected_requester = take_unlock ? RequesterWidth'(unlock_index) : arb_index;
  assign selected_owner = take_unlock ? owner_unlock_padded[unlock_index]
                                      : owner_req_padded[arb_index];

  logic selected_lock_open;

  assign selected_lock_open = |(unlock_ready_o & lock_open);

  // Parse
  ctl_t                 parsed_ctl;
  logic [ LineBits-1:0] parsed_data;
  logic [LineBytes-1:0] parsed_mask;

  sb_ctx_adapter #(
      .CFG  (CFG),
      .req_t(req_t)
  ) u_adapter (
      .req_i        (selected_req),
      .requester_i  (selected_requester),
      .unlock_lane_i(take_unlock),
      .table_size_i (table_size_i),
      .ctl_o        (parsed_ctl),
      .data_o       (parsed_data),
      .mask_o       (parsed_mask)
  );

  // Grant
  ctl_t                 grant_ctl;
  logic [ LineBits-1:0] grant_data;
  logic [LineBytes-1:0] grant_mask;

  always_comb begin
    grant_ctl  = parsed_ctl;
    grant_data = parsed_data;
    grant_mask = parsed_mask;
    if (take_replay) begin
      grant_ctl        = replay_ctl_i;
      grant_ctl.replay = 1'b1;
      grant_data       = replay_data_i;
      grant_mask       = replay_mask_i;
    end else if (take_wake) begin
      grant_ctl      = wake_ctl_i;
      grant_ctl.wake = 1'b1;
      grant_data     = '0;
      grant_mask     = '0;
    end else if (selected_lock_open && !parsed_ctl.early_valid) begin
      grant_ctl.early_valid  = 1'b1;
      grant_ctl.early_status = ST_LOCK_ERR;
      grant_mask             = '0;
    end
  end

  assign grant_valid_o     = take_replay || take_wake || take_unlock || arb_valid;
  assign grant_requester_o = grant_ctl.requester;
  assign grant_replay_o    = grant_ctl.replay;
  assign idle_o            = open && !grant_valid_o;

  // S1 registers. The data and mask are read only under the valid, so like
  // the later data stages they have no reset.
  logic                 s1_valid_q;
  ctl_t                 s1_ctl_q;
  logic [ LineBits-1:0] s1_data_q;
  logic [LineBytes-1:0] s1_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_ctl_q   <= '0;
    end else begin
      s1_valid_q <= grant_valid_o;
      s1_ctl_q   <= grant_ctl;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_data_q <= grant_data;
    s1_mask_q <= grant_mask;
  end

  assign s1_valid_o = s1_valid_q;
  assign s1_ctl_o   = s1_ctl_q;
  assign s1_data_o  = s1_data_q;
  assign s1_mask_o  = s1_mask_q;

  // Stage records
  logic new_grant;
  logic grant_may_push;
  logic grant_writes;

  assign new_grant = take_unlock || arb_valid;

  // A forced unlock may use the unlock stage at S4 like a write-unlock
  logic force_grant;

  assign force_grant = arb_grant[ReqMaint] && is_force(req_i[ReqMaint].op);

  assign grant_may_push = new_grant && !selected_owner && !parsed_ctl.early_valid;
  assign grant_writes = grant_valid_o && !take_wake && is_write(
      grant_ctl.op
  ) && !grant_ctl.early_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_stages_q   <= '0;
      write_stages_q  <= '0;
      unlock_stages_q <= '0;
    end else begin
      push_stages_q   <= {push_stages_q[PushStages-2:0], grant_may_push};
      write_stages_q  <= {write_stages_q[WriteStages-2:0], grant_writes};
      unlock_stages_q <= {unlock_stages_q[UnlockStages-2:0], take_unlock || force_grant};
    end
  end

  // Grant checks
`ifndef SYNTHESIS
  a_no_grant_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !grant_valid_o);
  a_idle_no_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !grant_valid_o && !dwq_drain_i);
  a_no_grant_in_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dwq_drain_i |-> !grant_valid_o);
  a_replay_yields_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_waited_q && replay_ok && open |-> take_replay);
  a_yield_grants_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open && replay_yield |-> take_unlock || arb_valid);
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {take_replay, take_wake, take_unlock, arb_valid}
  ));
  a_unlock_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(unlock_ready_o));
  a_ready_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (req_ready_o & ~req_valid_i) == '0 && (unlock_ready_o & ~unlock_valid_i) == '0
      && (!replay_ready_o || replay_valid_i) && (!wake_ready_o || wake_valid_i));
  a_credit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o && !take_wake && !take_replay |-> credit_padded[grant_requester_o]);
  a_retry_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      new_grant && !selected_owner |-> 32'(retry_free_i) >= 32'(push_count) + 1);
  a_owner_after_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (arb_grant & owner_hold[NumRequesters-1:0]) == '0);
  a_dwq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_writes |-> 32'(dwq_free_i) >= 32'(write_count) + 1);
  a_grant_index_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(grant_valid_o && $isunknown(
      grant_ctl.index
  )));
  if (!CFG.lock_en) begin : g_no_unlock_lanes
    a_never_ready :
    assert property (@(posedge clk_i) unlock_ready_o == '0);
  end

  for (genvar r = 0; r < NumRequesters; r++) begin : g_req_protocol
    a_valid_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[r] && !req_ready_o[r] |=> req_valid_i[r] && $stable(
        req_i[r]
    ));
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_unlock_protocol
    a_valid_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        unlock_valid_i[c] && !unlock_ready_o[c] |=> unlock_valid_i[c] && $stable(
        unlock_i[c]
    ));
  end
`endif

endmodule
