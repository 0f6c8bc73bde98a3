// Output register of the translation unit that serves many walk slots over
// one valid/ready port. Whenever the register is empty or its transfer
// completes, it loads the next asking slot in round-robin order and tells that
// slot it was taken. When no slot asks, it can load a walk that only now
// enters the asking phase, which saves that walk a cycle.
module sb_xlate_hold
  import sb_xlate_pkg::*;
#(
    parameter type payload_t = logic
) (
    input logic clk_i,
    // The valid output is gated with the reset, and assertions are disabled by it
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Slots
    input  logic     [WalkSlots-1:0] want_i,
    input  payload_t [WalkSlots-1:0] payload_i,
    output logic     [WalkSlots-1:0] take_o,

    // Walk entering the asking phase in this cycle
    input  logic                    direct_valid_i,
    input  payload_t                direct_payload_i,
    input  logic     [SlotBits-1:0] direct_slot_i,
    output logic                    direct_take_o,

    // Port
    output logic                    valid_o,
    input  logic                    ready_i,
    output payload_t                payload_o,
    output logic     [SlotBits-1:0] slot_o
);

  logic                    valid_q;
  payload_t                payload_q;
  logic     [SlotBits-1:0] slot_q;
  logic     [SlotBits-1:0] start_q;

  // Round-robin pick
  logic                    load;
  logic                    pick_valid;
  logic     [SlotBits-1:0] pick;

  sb_rr_pick #(
      .WIDTH(WalkSlots)
  ) u_pick (
      .bits_i (want_i),
      .start_i(start_q),
      .valid_o(pick_valid),
      .index_o(pick)
  );

  assign load = !valid_q || ready_i;

  always_comb begin
    take_o = '0;
    if (load && pick_valid) take_o[pick] = 1'b1;
  end

  assign direct_take_o = load && !pick_valid && direct_valid_i;

  // Register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      payload_q <= '0;
      slot_q    <= '0;
      start_q   <= '0;
    end else if (load) begin
      valid_q <= pick_valid || direct_valid_i;
      if (pick_valid) begin
        payload_q <= payload_i[pick];
        slot_q    <= pick;
        start_q   <= pick + 1'b1;
      end else if (direct_valid_i) begin
        payload_q <= direct_payload_i;
        slot_q    <= direct_slot_i;
      end
    end
  end

  // The reset gates the output too, so that it is low in reset even before
  // the register has been cleared, as when a simulation starts in reset.
  assign valid_o   = valid_q && rst_ni;
  assign payload_o = payload_q;
  assign slot_o    = slot_q;

`ifndef SYNTHESIS
  a_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !ready_i |=> valid_o && $stable(
      payload_o
  ) && $stable(
      slot_o
  ));
  a_take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take_o));
  a_take_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take_o & ~want_i) == '0);
  a_direct_not_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) direct_valid_i |-> !want_i[direct_slot_i]);
  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !valid_o);
`endif

endmodule
