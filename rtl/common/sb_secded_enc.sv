// SECDED check bits of one data word
module sb_secded_enc #(
    parameter  int unsigned DataBits  = 64,
    localparam int unsigned HamBits   = sb_secded_pkg::hamming_bits(DataBits),
    localparam int unsigned CheckBits = HamBits + 1
) (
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

endmodule
