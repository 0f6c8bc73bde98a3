// Offer register of the outstanding manager, used for the fetch issue and for
// the wait queue's wake offer. A round-robin pick among the requesting PIDs is
// loaded when the register is empty, taken or to be replaced, and holds still
// until then. The pick starts one past the last PID loaded.
module sb_mshr_offer
  import sb_pkg::*;
#(
    parameter  int unsigned NumPids      = 4,
    localparam int unsigned PidIndexBits = $clog2(NumPids)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [ NumPids-1:0] request_i,
    input  logic                ready_i,
    // The held PID may be replaced although it was not taken
    input  logic                replace_i,
    output logic                load_o,
    output logic [PidWidth-1:0] pick_pid_o,

    output logic                valid_o,
    output logic [PidWidth-1:0] pid_o
);

  logic                    valid_q;
  logic [    PidWidth-1:0] pid_q;
  logic [PidIndexBits-1:0] pointer_q;
  logic                    pick_valid;
  logic [PidIndexBits-1:0] pick_index;

  sb_rr_pick #(
      .WIDTH(NumPids)
  ) u_pick (
      .bits_i (request_i),
      .start_i(pointer_q),
      .valid_o(pick_valid),
      .index_o(pick_index)
  );

  assign pick_pid_o = PidWidth'(pick_index);
  assign load_o     = pick_valid && (!valid_q || ready_i || replace_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      pid_q     <= '0;
      pointer_q <= '0;
    end else begin
      if (load_o) begin
        valid_q   <= 1'b1;
        pid_q     <= pick_pid_o;
        pointer_q <= pick_index + 1'b1;
      end else if (ready_i) begin
        valid_q <= 1'b0;
      end
    end
  end

  assign valid_o = valid_q;
  assign pid_o   = pid_q;

endmodule
