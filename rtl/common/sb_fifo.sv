// Flop FIFO, one push and one pop a cycle
module sb_fifo #(
  parameter int unsigned DEPTH = 4,
  parameter type data_t = logic [7:0]
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         push_i,
  input  data_t                        push_data_i,
  input  logic                         pop_i,
  output data_t                        pop_data_o,
  output logic                         empty_o,
  output logic                         full_o,
  output logic [$clog2(DEPTH+1)-1:0]   count_o
);

  localparam int unsigned PtrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountBits = $clog2(DEPTH + 1);

  data_t                 storage_q[DEPTH];
  logic [PtrBits-1:0]    read_ptr_q;
  logic [PtrBits-1:0]    write_ptr_q;
  logic [CountBits-1:0]  count_q;

  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    return (ptr == PtrBits'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) write_ptr_q <= next_ptr(write_ptr_q);
      if (pop_i) read_ptr_q <= next_ptr(read_ptr_q);
      count_q <= count_q + CountBits'(push_i) - CountBits'(pop_i);
    end
  end

  // Storage, no reset
  always_ff @(posedge clk_i) begin
    if (push_i) storage_q[write_ptr_q] <= push_data_i;
  end

  assign pop_data_o = storage_q[read_ptr_q];
  assign empty_o    = (count_q == '0);
  assign full_o     = (count_q == CountBits'(DEPTH));
  assign count_o    = count_q;

  // Handshake checks
  `ifndef SYNTHESIS
  a_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni) full_o |-> !push_i || pop_i);
  a_no_underflow : assert property (@(posedge clk_i) disable iff (!rst_ni) !pop_i || !empty_o);
  `endif

endmodule
