// SECDED check bits of a cache line, one code word per data granule
module sb_secded_line_enc #(
    parameter  int unsigned LineBits    = 512,
    localparam int unsigned GranuleBits = sb_secded_pkg::GranuleBits,
    localparam int unsigned Granules    = LineBits / GranuleBits,
    localparam int unsigned CheckBits   = sb_secded_pkg::check_bits(GranuleBits)
) (
    // Only the encoders' assertions use the clock
    // verilator lint_off UNUSEDSIGNAL
    input  logic                          clk_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [          LineBits-1:0] line_i,
    output logic [Granules*CheckBits-1:0] check_o
);

  for (genvar g = 0; g < Granules; g++) begin : g_granule
    sb_secded_enc #(
        .DataBits(GranuleBits)
    ) u_enc (
        .clk_i  (clk_i),
        .data_i (line_i[g*GranuleBits+:GranuleBits]),
        .check_o(check_o[g*CheckBits+:CheckBits])
    );
  end

endmodule
