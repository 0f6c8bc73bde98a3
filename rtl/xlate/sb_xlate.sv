// Translation unit. Each accepted translation takes one of sixteen walk
// slots and moves through its phases there: MPT read, the check pipeline,
// up to two MTT reads, then a wait for its client's response port. Slots
// share one request register per cache and one per client port, each loaded
// round-robin from the slots that ask, and a slot is freed when its response
// is taken. Every cache read of a walk carries the function of its
// translation, which the slot keeps with the request.
module sb_xlate
  import sb_pkg::*;
  import sb_xlate_pkg::*;
#(
    parameter int unsigned Walks         = 16,
    parameter int unsigned ClientCredits = 4
) (
    input logic clk_i,
    // Ready outputs are gated with the reset, and assertions are disabled by it
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Translation clients
    input  logic    [NumClients-1:0] req_valid_i,
    output logic    [NumClients-1:0] req_ready_o,
    input  xl_req_t [NumClients-1:0] req_i,
    output logic    [NumClients-1:0] rsp_valid_o,
    input  logic    [NumClients-1:0] rsp_ready_i,
    output xl_rsp_t [NumClients-1:0] rsp_o,

    // MPT cache, requester 6
    output logic     mpt_req_valid_o,
    input  logic     mpt_req_ready_i,
    output mpt_req_t mpt_req_o,
    input  logic     mpt_rsp_valid_i,
    output logic     mpt_rsp_ready_o,
    input  mpt_rsp_t mpt_rsp_i,

    // MTT cache, requester 6
    output logic     mtt_req_valid_o,
    input  logic     mtt_req_ready_i,
    output mtt_req_t mtt_req_o,
    input  logic     mtt_rsp_valid_i,
    output logic     mtt_rsp_ready_o,
    input  mtt_rsp_t mtt_rsp_i
);

  localparam int unsigned CreditBits = $clog2(ClientCredits + 1);

  // The slot count is fixed by the package
  if (Walks != WalkSlots) begin : g_walks
    $error("sb_xlate: Walks must equal WalkSlots of sb_xlate_pkg");
  end

  // Slot state
  walk_phase_e [ WalkSlots-1:0]                 phase_q;
  logic        [ WalkSlots-1:0][ClientBits-1:0] client_q;
  xl_req_t     [ WalkSlots-1:0]                 walk_req_q;
  xl_status_e  [ WalkSlots-1:0]                 status_q;
  logic        [ WalkSlots-1:0][          63:0] phys_addr_q;
  logic        [ WalkSlots-1:0][IndexWidth-1:0] mtt_index_q;
  walk_leaf_t  [ WalkSlots-1:0]                 leaf_q;
  logic        [NumClients-1:0][CreditBits-1:0] credit_q;

  // Intake
  logic        [NumClients-1:0]                 intake_ok;
  logic                                         intake_valid;
  logic        [ClientBits-1:0]                 intake_client;
  logic        [ClientBits-1:0]                 intake_start_q;
  logic        [ WalkSlots-1:0]                 slot_free;
  logic                                         free_valid;
  logic        [  SlotBits-1:0]                 free_slot;

  always_comb begin
    for (int s = 0; s < WalkSlots; s++) slot_free[s] = phase_q[s] == WALK_FREE;
  end

  sb_first_one #(
      .WIDTH(WalkSlots)
  ) u_free (
      .bits_i (slot_free),
      .valid_o(free_valid),
      .index_o(free_slot)
  );

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      intake_ok[c] = rst_ni && free_valid && req_valid_i[c] && 32'(credit_q[c]) < ClientCredits;
    end
  end

  sb_rr_pick #(
      .WIDTH(NumClients)
  ) u_intake (
      .bits_i (intake_ok),
      .start_i(intake_start_q),
      .valid_o(intake_valid),
      .index_o(intake_client)
  );

  xl_req_t intake_req;

  always_comb begin
    intake_req = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (32'(intake_client) == c) intake_req = req_i[c];
    end
    // A length of 0 is stored as 1, which keeps the zero test out of the
    // check pipeline's first add
    if (intake_req.length == '0) intake_req.length = 32'd1;
  end

  always_comb begin
    req_ready_o = '0;
    if (intake_valid) req_ready_o[intake_client] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_start_q <= '0;
    end else if (intake_valid) begin
      intake_start_q <= (32'(intake_client) == NumClients - 1) ? '0 : intake_client + 1'b1;
    end
  end

  // MPT reads
  logic       [WalkSlots-1:0] mpt_want;
  walk_read_t [WalkSlots-1:0] mpt_read;
  logic       [WalkSlots-1:0] mpt_take;
  logic                       mpt_direct;
  walk_read_t                 mpt_req_read;
  logic       [ SlotBits-1:0] mpt_req_slot;

  always_comb begin
    for (int s = 0; s < WalkSlots; s++) begin
      mpt_want[s] = phase_q[s] == WALK_MPT_REQ;
      mpt_read[s] = '{func: walk_req_q[s].func, index: walk_req_q[s].key[31:8]};
    end
  end

  sb_xlate_hold #(
      .payload_t(walk_read_t)
  ) u_mpt_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .want_i          (mpt_want),
      .payload_i       (mpt_read),
      .take_o          (mpt_take),
      .direct_valid_i  (intake_valid),
      .direct_payload_i('{func: intake_req.func, index: intake_req.key[31:8]}),
      .direct_slot_i   (free_slot),
      .direct_take_o   (mpt_direct),
      .valid_o         (mpt_req_valid_o),
      .ready_i         (mpt_req_ready_i),
      .payload_o       (mpt_req_read),
      .slot_o          (mpt_req_slot)
  );

  always_comb begin
    mpt_req_o       = '0;
    mpt_req_o.func  = mpt_req_read.func;
    mpt_req_o.op    = OP_READ;
    mpt_req_o.index = mpt_req_read.index;
    mpt_req_o.tag   = TagWidth'(mpt_req_slot);
  end

  // Check pipeline and MTT stage
  logic                        check_valid;
  logic         [SlotBits-1:0] check_slot;
  walk_update_t                check_update;
  logic                        leaf_valid;
  logic         [SlotBits-1:0] leaf_slot;
  walk_update_t                leaf_update;

  sb_xlate_check u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rsp_valid_i   (mpt_rsp_valid_i && mpt_rsp_ready_o),
      .rsp_i         (mpt_rsp_i),
      .walk_req_i    (walk_req_q),
      .update_valid_o(check_valid),
      .update_slot_o (check_slot),
      .update_o      (check_update)
  );

  sb_xlate_leaf u_leaf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rsp_valid_i   (mtt_rsp_valid_i && mtt_rsp_ready_o),
      .rsp_i         (mtt_rsp_i),
      .walk_leaf_i   (leaf_q),
      .update_valid_o(leaf_valid),
      .update_slot_o (leaf_slot),
      .update_o      (leaf_update)
  );

  // MTT reads, directory lines included
  logic       [WalkSlots-1:0] mtt_want;
  walk_read_t [WalkSlots-1:0] mtt_read;
  logic       [WalkSlots-1:0] mtt_take;
  logic                       mtt_direct;
  walk_read_t                 mtt_direct_read;
  logic       [ SlotBits-1:0] mtt_direct_slot;
  walk_read_t                 mtt_req_read;
  logic       [ SlotBits-1:0] mtt_req_slot;
  logic                       leaf_more;
  logic                       check_more;

  // A walk that needs another MTT read can go straight to the register,
  // the MTT stage's walk first
  assign leaf_more  = leaf_valid && !leaf_update.done;
  assign check_more = check_valid && !check_update.done;

  always_comb begin
    for (int s = 0; s < WalkSlots; s++) begin
      mtt_want[s] = phase_q[s] == WALK_MTT_REQ;
      mtt_read[s] = '{func: walk_req_q[s].func, index: mtt_index_q[s]};
    end
  end

  assign mtt_direct_slot = leaf_more ? leaf_slot : check_slot;
  assign mtt_direct_read = '{
      func: walk_req_q[mtt_direct_slot].func,
      index: leaf_more ? leaf_update.mtt_index : check_update.mtt_index
  };

  sb_xlate_hold #(
      .payload_t(walk_read_t)
  ) u_mtt_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .want_i          (mtt_want),
      .payload_i       (mtt_read),
      .take_o          (mtt_take),
      .direct_valid_i  (leaf_more || check_more),
      .direct_payload_i(mtt_direct_read),
      .direct_slot_i   (mtt_direct_slot),
      .direct_take_o   (mtt_direct),
      .valid_o         (mtt_req_valid_o),
      .ready_i         (mtt_req_ready_i),
      .payload_o       (mtt_req_read),
      .slot_o          (mtt_req_slot)
  );

  always_comb begin
    mtt_req_o       = '0;
    mtt_req_o.func  = mtt_req_read.func;
    mtt_req_o.op    = OP_READ;
    mtt_req_o.index = mtt_req_read.index;
    mtt_req_o.tag   = TagWidth'(mtt_req_slot);
  end

  // Every read has a slot waiting for its response
  assign mpt_rsp_ready_o = rst_ni;
  assign mtt_rsp_ready_o = rst_ni;

  // Response ports
  xl_rsp_t [ WalkSlots-1:0]                result;
  logic    [NumClients-1:0][WalkSlots-1:0] rsp_want;
  logic    [NumClients-1:0][WalkSlots-1:0] rsp_take;
  logic    [NumClients-1:0][ SlotBits-1:0] rsp_slot;
  logic    [NumClients-1:0]                rsp_done;
  logic    [NumClients-1:0]                rsp_direct_take;
  logic    [ WalkSlots-1:0]                out_take;
  logic    [ WalkSlots-1:0]                out_free;

  always_comb begin
    for (int s = 0; s < WalkSlots; s++) begin
      result[s].tag       = walk_req_q[s].tag;
      result[s].status    = status_q[s];
      result[s].phys_addr = phys_addr_q[s];
    end
    for (int c = 0; c < NumClients; c++) begin
      for (int s = 0; s < WalkSlots; s++) begin
        rsp_want[c][s] = phase_q[s] == WALK_DONE && 32'(client_q[s]) == c;
      end
    end
  end

  // A finished walk always waits a cycle in its slot, because loading the
  // port straight from the update misses the clock after the status logic
  for (genvar c = 0; c < NumClients; c++) begin : g_port
    sb_xlate_hold #(
        .payload_t(xl_rsp_t)
    ) u_port (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .want_i          (rsp_want[c]),
        .payload_i       (result),
        .take_o          (rsp_take[c]),
        .direct_valid_i  (1'b0),
        .direct_payload_i('0),
        .direct_slot_i   ('0),
        .direct_take_o   (rsp_direct_take[c]),
        .valid_o         (rsp_valid_o[c]),
        .ready_i         (rsp_ready_i[c]),
        .payload_o       (rsp_o[c]),
        .slot_o          (rsp_slot[c])
    );

    assign rsp_done[c] = rsp_valid_o[c] && rsp_ready_i[c];
  end

  always_comb begin
    out_take = '0;
    out_free = '0;
    for (int c = 0; c < NumClients; c++) begin
      out_take |= rsp_take[c];
      if (rsp_done[c]) out_free[rsp_slot[c]] = 1'b1;
    end
  end

  // Slot updates. A slot is in exactly one phase, and each source below moves
  // it out of its own phase only, so no two of them meet on one slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= {WalkSlots{WALK_FREE}};
    end else begin
      for (int s = 0; s < WalkSlots; s++) begin
        if (intake_valid && free_slot == SlotBits'(s)) begin
          phase_q[s] <= mpt_direct ? WALK_MPT_WAIT : WALK_MPT_REQ;
        end
        if (mpt_take[s]) phase_q[s] <= WALK_MPT_WAIT;
        if (check_valid && check_slot == SlotBits'(s)) begin
          if (check_update.done) phase_q[s] <= WALK_DONE;
          else phase_q[s] <= mtt_direct && !leaf_more ? WALK_MTT_WAIT : WALK_MTT_REQ;
        end
        if (mtt_take[s]) phase_q[s] <= WALK_MTT_WAIT;
        if (leaf_valid && leaf_slot == SlotBits'(s)) begin
          if (leaf_update.done) phase_q[s] <= WALK_DONE;
          else phase_q[s] <= mtt_direct ? WALK_MTT_WAIT : WALK_MTT_REQ;
        end
        if (out_take[s]) phase_q[s] <= WALK_OUT;
        if (out_free[s]) phase_q[s] <= WALK_FREE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < WalkSlots; s++) begin
      if (intake_valid && free_slot == SlotBits'(s)) begin
        client_q[s]   <= intake_client;
        walk_req_q[s] <= intake_req;
      end
      if (check_valid && check_slot == SlotBits'(s)) begin
        status_q[s] <= check_update.status;
        phys_addr_q[s] <= check_update.phys_addr;
        mtt_index_q[s] <= check_update.mtt_index;
        leaf_q[s] <= '{
            directory: check_update.directory,
            page_low: check_update.page_low,
            page_offset: check_update.page_offset
        };
      end
      if (leaf_valid && leaf_slot == SlotBits'(s)) begin
        status_q[s] <= leaf_update.status;
        phys_addr_q[s] <= leaf_update.phys_addr;
        mtt_index_q[s] <= leaf_update.mtt_index;
        leaf_q[s] <= '{
            directory: leaf_update.directory,
            page_low: leaf_update.page_low,
            page_offset: leaf_update.page_offset
        };
      end
    end
  end

  // Credits, one per translation from acceptance until its response is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        credit_q[c] <= credit_q[c] + CreditBits'(req_ready_o[c]) - CreditBits'(rsp_done[c]);
      end
    end
  end

`ifndef SYNTHESIS
  logic        [NumClients-1:0][WalkSlots-1:0] held;
  int unsigned                                 credit_sum;
  int unsigned                                 busy_count;

  always_comb begin
    credit_sum = 0;
    busy_count = 0;
    for (int c = 0; c < NumClients; c++) credit_sum += 32'(credit_q[c]);
    for (int s = 0; s < WalkSlots; s++) busy_count += 32'(phase_q[s] != WALK_FREE);
    for (int c = 0; c < NumClients; c++) begin
      for (int s = 0; s < WalkSlots; s++)
      held[c][s] = phase_q[s] != WALK_FREE && 32'(client_q[s]) == c;
    end
  end

  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> req_ready_o == '0 && !mpt_rsp_ready_o && !mtt_rsp_ready_o);
  a_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> rsp_valid_o == '0 && !mpt_req_valid_o && !mtt_req_valid_o);
  a_intake_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_ready_o));
  a_ready_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_ready_o & ~req_valid_i) == '0);
  a_intake_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) intake_valid |-> phase_q[free_slot] == WALK_FREE);
  a_slots_match_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_sum == busy_count && busy_count <= WalkSlots);
  a_port_from_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_direct_take == '0);
  a_cache_picks_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (mpt_take & mtt_take) == '0);
  a_updates_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_valid && leaf_valid |-> check_slot != leaf_slot);
  a_check_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_valid |-> phase_q[check_slot] == WALK_MPT_WAIT);
  a_leaf_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_valid |-> phase_q[leaf_slot] == WALK_MTT_WAIT);
  a_mpt_rsp_waited :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mpt_rsp_valid_i |-> phase_q[mpt_rsp_i.tag[SlotBits-1:0]] == WALK_MPT_WAIT);
  a_mtt_rsp_waited :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mtt_rsp_valid_i |-> phase_q[mtt_rsp_i.tag[SlotBits-1:0]] == WALK_MTT_WAIT);
  a_mpt_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mpt_req_valid_o && !mpt_req_ready_i |=> mpt_req_valid_o && $stable(
      mpt_req_o
  ));
  a_mtt_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mtt_req_valid_o && !mtt_req_ready_i |=> mtt_req_valid_o && $stable(
      mtt_req_o
  ));
  a_mpt_req_func :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mpt_req_valid_o |-> mpt_req_o.func == walk_req_q[mpt_req_slot].func);
  a_mtt_req_func :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mtt_req_valid_o |-> mtt_req_o.func == walk_req_q[mtt_req_slot].func);
  a_mpt_req_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mpt_req_valid_o |-> phase_q[mpt_req_slot] == WALK_MPT_WAIT);
  a_mtt_req_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mtt_req_valid_o |-> phase_q[mtt_req_slot] == WALK_MTT_WAIT);

  for (genvar c = 0; c < NumClients; c++) begin : g_client_checks
    a_credit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(credit_q[c]) <= ClientCredits && 32'(credit_q[c]) == $countones(
        held[c]
    ));
    a_rsp_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_valid_o[c] && !rsp_ready_i[c] |=> rsp_valid_o[c] && $stable(
        rsp_o[c]
    ));
    a_rsp_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_valid_o[c] |-> phase_q[rsp_slot[c]] == WALK_OUT && 32'(client_q[rsp_slot[c]]) == c
        && rsp_o[c].tag == walk_req_q[rsp_slot[c]].tag);
    a_rsp_status :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_valid_o[c] |-> rsp_o[c].status <= XL_POISONED
        && (rsp_o[c].status == XL_OK || rsp_o[c].phys_addr == '0));
  end
`endif

endmodule
