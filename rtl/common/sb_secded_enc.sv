// SECDED check bits of one data word
module sb_secded_enc #(
    parameter  int unsigned DataBits  = 64,
    localparam int unsigned HamBits   = sb_secded_pkg::hamming_bits(DataBits),
    localparam int unsigned CheckBits = HamBits + 1
) (
    // Only the assertions use the clock
    // verilator lint_off UNUSEDSIGNAL
    input  logic                 clk_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [ DataBits-1:0] data_i,
    output logic [CheckBits-1:0] check_o
);

  localparam sb_secded_pkg::cover_table_t Cover = sb_secded_pkg::covers(DataBits);

  logic [HamBits-1:0] hamming;

  always_comb begin
    for (int i = 0; i < HamBits; i++) begin
      hamming[i] = ^(data_i & Cover[i][DataBits-1:0]);
    end
  end

  assign check_o = {^{data_i, hamming}, hamming};

  // Codeword checks, against the position table rather than the cover table
`ifndef SYNTHESIS
  localparam sb_secded_pkg::position_table_t Position = sb_secded_pkg::positions(DataBits);

  function automatic logic [HamBits-1:0] syndrome_of(logic [DataBits-1:0] data,
                                                     logic [HamBits-1:0] checks);
    logic [HamBits-1:0] syndrome;
    syndrome = checks;
    for (int d = 0; d < DataBits; d++) begin
      if (data[d]) syndrome ^= Position[d][HamBits-1:0];
    end
    return syndrome;
  endfunction

  a_zero_syndrome :
  assert property (@(posedge clk_i) !$isunknown(
      data_i
  ) |-> syndrome_of(
      data_i, check_o[HamBits-1:0]
  ) == '0);
  a_even_parity :
  assert property (@(posedge clk_i) !$isunknown(data_i) |-> !(^{data_i, check_o}));
`endif

endmodule
