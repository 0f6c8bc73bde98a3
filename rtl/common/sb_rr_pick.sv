// Round-robin pick: the lowest set bit at or above a start index, wrapping
// around. Two first-one trees run side by side, one over the bits at or above
// the start and one over all of them, so the depth stays logarithmic.
module sb_rr_pick #(
    parameter  int unsigned WIDTH     = 8,
    localparam int unsigned IndexBits = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [    WIDTH-1:0] bits_i,
    input  logic [IndexBits-1:0] start_i,
    output logic                 valid_o,
    output logic [IndexBits-1:0] index_o
);

  // Bits at or above the start
  logic [WIDTH-1:0] upper_mask;
  logic [WIDTH-1:0] upper_bits;

  assign upper_mask = {WIDTH{1'b1}} << start_i;
  assign upper_bits = bits_i & upper_mask;

  // Both trees
  logic                 upper_valid;
  logic [IndexBits-1:0] upper_index;
  logic                 any_valid;
  logic [IndexBits-1:0] any_index;

  sb_first_one #(
      .WIDTH(WIDTH)
  ) u_upper (
      .bits_i (upper_bits),
      .valid_o(upper_valid),
      .index_o(upper_index)
  );

  sb_first_one #(
      .WIDTH(WIDTH)
  ) u_any (
      .bits_i (bits_i),
      .valid_o(any_valid),
      .index_o(any_index)
  );

  assign valid_o = any_valid;
  assign index_o = upper_valid ? upper_index : any_index;

endmodule
