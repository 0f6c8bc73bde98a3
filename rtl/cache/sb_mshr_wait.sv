// Wait queue of the outstanding manager. A head that found no evictable way
// is parked here with the ways it waits for, until an install of one of
// those ways, an unlock or an unmarked way in its set wakes it. An install
// holds its way for one parked head, picked round-robin, and wakes only that
// one. Woken heads are offered back to the front end one at a time from a
// register, and a head counts as in flight from its grant until S3 unparks
// or reparks it.
module sb_mshr_wait
  import sb_pkg::*;
#(
    parameter cfg_t CFG = CfgQpc,
    localparam int unsigned NumPids = CFG.pids,
    localparam int unsigned Ways = CFG.ways,
    localparam int unsigned WayBits = $clog2(CFG.ways),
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
    input logic [ WayBits-1:0] cmd_way_i,
    input logic [    Ways-1:0] cmd_wait_ways_i,
    input logic                cmd_keep_wake_i,
    input logic                cmd_keep_hold_i,

    // Events that free a way in a set. An install holds its way when a head
    // parked on the set waits for it.
    input  logic               close_valid_i,
    input  logic [SetBits-1:0] close_set_i,
    input  logic [WayBits-1:0] close_way_i,
    output logic               close_hold_o,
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

    // Hold of the woken head at S2, for its S3
    input  logic                hold_query_valid_i,
    input  logic [PidWidth-1:0] hold_query_pid_i,
    output logic                hold_s3_valid_o,
    output logic [ WayBits-1:0] hold_s3_way_o,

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

  // Ways each parked head waits for, and the way it holds
  logic [NumPids-1:0][   Ways-1:0] wait_ways_q;
  logic [NumPids-1:0]              hold_valid_q;
  logic [NumPids-1:0][WayBits-1:0] hold_way_q;

  // End of a hold whose way the holder did not take, a cycle after its S3
  logic                            end_valid_q;
  logic [ SetBits-1:0]             end_set_q;
  logic [ WayBits-1:0]             end_way_q;
  logic [PidWidth-1:0]             end_pid_q;

  // Heads that wait for the installed way, and those of them that may take
  // its hold: parked, not in flight and holding no other way
  logic [NumPids-1:0] close_wake;
  logic [NumPids-1:0] hold_candidate;
  logic [NumPids-1:0] end_wake;

  always_comb begin
    for (int pid = 0; pid < NumPids; pid++) begin
      close_wake[pid] = close_valid_i && line_i[pid][SetBits-1:0] == close_set_i
          && wait_ways_q[pid][close_way_i];
      end_wake[pid] = end_valid_q && line_i[pid][SetBits-1:0] == end_set_q
          && wait_ways_q[pid][end_way_q] && PidWidth'(pid) != end_pid_q;
    end
  end

  assign hold_candidate = close_wake & parked_q & ~wake_flight_q & ~hold_valid_q;

  // Hold pick, round-robin from one past the last PID picked
  logic [PidIndexBits-1:0] hold_pointer_q;
  logic                    hold_pick_valid;
  logic [PidIndexBits-1:0] hold_pick_index;
  logic [     NumPids-1:0] hold_pick;

  sb_rr_pick #(
      .WIDTH(NumPids)
  ) u_hold_pick (
      .bits_i (hold_candidate),
      .start_i(hold_pointer_q),
      .valid_o(hold_pick_valid),
      .index_o(hold_pick_index)
  );

  always_comb begin
    hold_pick = '0;
    if (hold_pick_valid) hold_pick[hold_pick_index] = 1'b1;
  end

  assign close_hold_o = hold_pick_valid;

  // Wake-ups. An install with a holder wakes only the holder. Without one,
  // the heads that wait for its way are in flight or hold another way, and
  // it wakes them all, so one whose S3 read the set before the install
  // comes back. Unlocks and unmarked ways wake every head of the set.
  logic [NumPids-1:0] set_wake;
  logic               park_wake;

  always_comb begin
    for (int pid = 0; pid < NumPids; pid++) begin
      set_wake[pid] = hold_pick[pid] || (!hold_pick_valid && close_wake[pid]) || end_wake[pid]
          || (unlock_wake_valid_i && line_i[pid][SetBits-1:0] == unlock_wake_set_i)
          || (mark_wake_valid_i && line_i[pid][SetBits-1:0] == mark_wake_set_i);
    end
  end

  // A head parking at this edge read its set before the event. One that
  // parks again also hears an unlock.
  logic repark_wake;

  assign park_wake = (close_valid_i && cmd_set_i == close_set_i && cmd_wait_ways_i[close_way_i])
      || (end_valid_q && cmd_set_i == end_set_q && cmd_wait_ways_i[end_way_q])
      || (mark_wake_valid_i && cmd_set_i == mark_wake_set_i);
  assign repark_wake = park_wake || (unlock_wake_valid_i && cmd_set_i == unlock_wake_set_i);

  // Hold of the S3 head, registered from its S2
  logic [PidIndexBits-1:0] query_index;

  assign query_index = PidIndexBits'(pid_index(hold_query_pid_i, NumPids));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_s3_valid_o <= 1'b0;
      hold_s3_way_o   <= '0;
    end else begin
      hold_s3_valid_o <= hold_query_valid_i && hold_valid_q[query_index];
      hold_s3_way_o   <= hold_way_q[query_index];
    end
  end

  // Holds. The holder's S3 ends its hold, and when it did not take the way
  // the heads that wait for it are woken a cycle later.
  logic hold_end;
  logic hold_taken;

  assign hold_end   = (cmd_unpark_i || (cmd_repark_i && !cmd_keep_hold_i)) && hold_valid_q[cmd_index];
  assign hold_taken = cmd_unpark_i && cmd_way_i == hold_way_q[cmd_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q   <= '0;
      hold_way_q     <= '0;
      hold_pointer_q <= '0;
      end_valid_q    <= 1'b0;
      end_set_q      <= '0;
      end_way_q      <= '0;
      end_pid_q      <= '0;
    end else begin
      if (hold_end) hold_valid_q[cmd_index] <= 1'b0;
      if (hold_pick_valid) begin
        hold_valid_q[hold_pick_index] <= 1'b1;
        hold_way_q[hold_pick_index]   <= close_way_i;
        hold_pointer_q                <= hold_pick_index + 1'b1;
      end
      end_valid_q <= hold_end && !hold_taken;
      end_set_q   <= cmd_set_i;
      end_way_q   <= hold_way_q[cmd_index];
      end_pid_q   <= cmd_pid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_ways_q <= '0;
    end else if ((cmd_new_entry_i && cmd_park_i) || cmd_repark_i) begin
      wait_ways_q[cmd_index] <= cmd_wait_ways_i;
    end
  end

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
        wake_pend_q[cmd_index] <= wake_pend_q[cmd_index] || cmd_keep_wake_i || repark_wake;
        wake_wb_q[cmd_index] <= cmd_keep_wake_i && !repark_wake && !cmd_keep_hold_i;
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
  a_wait_ways_named :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cmd_new_entry_i && cmd_park_i) || cmd_repark_i |-> cmd_wait_ways_i != '0);
  a_hold_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hold_valid_q & ~parked_q) == '0);
  a_one_hold_per_pid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_pick_valid |-> !hold_valid_q[hold_pick_index]);
  a_hold_not_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_pick_valid |-> !wake_flight_q[hold_pick_index]);
  c_hold_ended_untaken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_end && !hold_taken);
  c_hold_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_end && hold_taken);
  c_install_wakes_all :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      close_valid_i && !hold_pick_valid && close_wake != '0);

  // Every parked head names a way it waits for
  for (genvar pid = 0; pid < NumPids; pid++) begin : g_wait_checks
    a_parked_waits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        parked_q[pid] |-> wait_ways_q[pid] != '0);
  end
`endif

endmodule
