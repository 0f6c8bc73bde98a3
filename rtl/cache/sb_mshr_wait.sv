// Wait queue of the outstanding manager. A head that found no evictable way
// is parked here until an install, an unlock or an unmarked way in its set
// wakes it. Woken heads are offered back to the front end one at a time from
// a register, and a head counts as in flight from its grant until S3 unparks
// or reparks it.
module sb_mshr_wait
  import sb_pkg::*;
#(
    parameter cfg_t CFG = CfgQpc,
    localparam int unsigned NumPids = CFG.pids,
    localparam int unsigned LineIdxBits = line_index_bits(CFG),
    localparam int unsigned SetBits = $clog2(CFG.sets)
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Command from S3
    input logic                cmd_new_entry_i,
    input logic                cmd_unpark_i,
    input logic                cmd_repark_i,
    input logic                cmd_park_i,
    input logic [PidWidth-1:0] cmd_pid_i,
    input logic [ SetBits-1:0] cmd_set_i,
    input logic                cmd_keep_wake_i,

    // Events that free a way in a set
    input logic               close_valid_i,
    input logic [SetBits-1:0] close_set_i,
    input logic               unlock_wake_valid_i,
    input logic [SetBits-1:0] unlock_wake_set_i,
    input logic               mark_wake_valid_i,
    input logic [SetBits-1:0] mark_wake_set_i,
    input logic               wb_free_i,

    // Table
    input logic [NumPids-1:0][LineIdxBits-1:0] line_i,
    input ctl_t [NumPids-1:0]                  ctl_i,

    // Offer to the front end
    output logic                   wake_valid_o,
    input  logic                   wake_ready_i,
    output ctl_t                   wake_ctl_o,
    output logic [LineIdxBits-1:0] wake_line_o,

    // Parked heads
    output logic [NumPids-1:0] parked_o
);

  localparam int unsigned PidIndexBits = $clog2(NumPids);

  logic [     NumPids-1:0] parked_q;
  logic [     NumPids-1:0] wake_pend_q;
  logic [     NumPids-1:0] wake_flight_q;
  logic [     NumPids-1:0] wake_wb_q;
  logic [PidIndexBits-1:0] cmd_index;

  assign cmd_index = PidIndexBits'(pid_index(cmd_pid_i, NumPids));

  // Offer register. An install while a head waits in it needs no mark,
  // because the head's S3 comes later.
  logic                wake_valid_q;
  logic [PidWidth-1:0] wake_pid_q;
  logic                wake_blocked;
  logic                wake_load;
  logic [PidWidth-1:0] wake_pick_pid;

  logic [ NumPids-1:0] wake_offered;

  always_comb begin
    wake_offered = '0;
    if (wake_valid_q) wake_offered[pid_index(wake_pid_q, NumPids)] = 1'b1;
  end

  // A head that parked again for want of a write-back slot is offered only
  // while one is free. When it waits in the offer register it is put back
  // as pending, so it never holds up heads that need no slot.
  assign wake_blocked = wake_valid_q && wake_wb_q[pid_index(wake_pid_q, NumPids)] && !wb_free_i;

  sb_mshr_offer #(
      .NumPids(NumPids)
  ) u_wake_offer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (parked_q & wake_pend_q & ~wake_flight_q & ~(wake_wb_q &{NumPids{!wb_free_i}})),
      .ready_i   (wake_ready_i),
      .replace_i (wake_blocked),
      .load_o    (wake_load),
      .pick_pid_o(wake_pick_pid),
      .valid_o   (wake_valid_q),
      .pid_o     (wake_pid_q)
  );

  always_comb begin
    wake_ctl_o      = ctl_i[pid_index(wake_pid_q, NumPids)];
    wake_ctl_o.pid  = wake_pid_q;
    wake_ctl_o.wake = 1'b1;
  end

  assign wake_valid_o = wake_valid_q && !wake_blocked;
  assign wake_line_o  = line_i[pid_index(wake_pid_q, NumPids)];

  // Installs of a set wake every head parked on it, including one parking
  // or in flight at that edge.
  logic [NumPids-1:0] set_wake;
  logic               park_wake;

  always_comb begin
    for (int pid = 0; pid < NumPids; pid++) begin
      set_wake[pid] = (close_valid_i && line_i[pid][SetBits-1:0] == close_set_i)
          || (unlock_wake_valid_i && line_i[pid][SetBits-1:0] == unlock_wake_set_i)
          || (mark_wake_valid_i && line_i[pid][SetBits-1:0] == mark_wake_set_i);
    end
  end

  assign park_wake = (close_valid_i && cmd_set_i == close_set_i)
      || (mark_wake_valid_i && cmd_set_i == mark_wake_set_i);

  // Wait state of each entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q      <= '0;
      wake_pend_q   <= '0;
      wake_flight_q <= '0;
      wake_wb_q     <= '0;
    end else begin
      wake_pend_q <= wake_pend_q | (parked_q & ~wake_offered & set_wake);
      wake_wb_q   <= wake_wb_q & ~set_wake;

      // Wake offer taken
      if (wake_load && wake_blocked) wake_pend_q[pid_index(wake_pid_q, NumPids)] <= 1'b1;
      if (wake_load) wake_pend_q[pid_index(wake_pick_pid, NumPids)] <= 1'b0;
      if (wake_valid_o && wake_ready_i) wake_flight_q[pid_index(wake_pid_q, NumPids)] <= 1'b1;

      // Commands from S3
      if (cmd_new_entry_i) begin
        parked_q[cmd_index]      <= cmd_park_i;
        wake_flight_q[cmd_index] <= 1'b0;
        wake_wb_q[cmd_index]     <= 1'b0;
        wake_pend_q[cmd_index]   <= cmd_park_i && park_wake;
      end
      if (cmd_unpark_i) begin
        parked_q[cmd_index]      <= 1'b0;
        wake_flight_q[cmd_index] <= 1'b0;
        wake_pend_q[cmd_index]   <= 1'b0;
        wake_wb_q[cmd_index]     <= 1'b0;
      end
      if (cmd_repark_i) begin
        wake_flight_q[cmd_index] <= 1'b0;
        wake_pend_q[cmd_index] <= wake_pend_q[cmd_index] || cmd_keep_wake_i || set_wake[cmd_index];
        wake_wb_q[cmd_index] <= cmd_keep_wake_i && !set_wake[cmd_index];
      end
    end
  end

  assign parked_o = parked_q;

  // Offer checks
`ifndef SYNTHESIS
  a_wake_cmd_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_unpark_i || cmd_repark_i |-> parked_q[cmd_index] && wake_flight_q[cmd_index]);
  a_wake_offer_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_valid_q |-> parked_q[pid_index(
      wake_pid_q, NumPids
  )] && !wake_flight_q[pid_index(
      wake_pid_q, NumPids
  )] && !wake_pend_q[pid_index(
      wake_pid_q, NumPids
  )]);
  a_wake_flight_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wake_flight_q & ~parked_q) == '0);
`endif

endmodule
