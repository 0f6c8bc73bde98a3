// SECDED check and correction of one stored word
//
// A non-zero syndrome with odd overall parity names the flipped bit, which we
// correct when it is a data bit. Even parity with a non-zero syndrome, or a
// syndrome that names no codeword position, is an uncorrectable error.
module sb_secded_dec #(
    parameter  int unsigned DataBits  = 64,
    localparam int unsigned HamBits   = sb_secded_pkg::hamming_bits(DataBits),
    localparam int unsigned CheckBits = HamBits + 1
) (
    // Only the assertions use the clock
    // verilator lint_off UNUSEDSIGNAL
    input  logic                 clk_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [ DataBits-1:0] data_i,
    input  logic [CheckBits-1:0] check_i,
    output logic [ DataBits-1:0] data_o,
    output logic                 single_o,
    output logic                 double_o
);

  localparam int unsigned CodeBits = DataBits + HamBits;
  localparam sb_secded_pkg::cover_table_t Cover = sb_secded_pkg::covers(DataBits);
  localparam sb_secded_pkg::position_table_t Position = sb_secded_pkg::positions(DataBits);

  logic [HamBits-1:0] syndrome;
  logic               parity;
  logic               known_position;

  always_comb begin
    for (int i = 0; i < HamBits; i++) begin
      syndrome[i] = check_i[i] ^ (^(data_i & Cover[i][DataBits-1:0]));
    end
  end

  assign parity         = ^{data_i, check_i};
  assign known_position = (32'(syndrome) <= CodeBits);

  // Correction
  always_comb begin
    for (int d = 0; d < DataBits; d++) begin
      data_o[d] = data_i[d] ^ (parity && syndrome == Position[d][HamBits-1:0]);
    end
  end

  assign single_o = parity && known_position;
  assign double_o = (!parity && syndrome != '0) || (parity && !known_position);

  // Decode checks. Without a double-bit flag the corrected word re-encodes to
  // a codeword at distance zero or one from the stored word, one exactly when
  // the single-bit flag is set.
`ifndef SYNTHESIS
  function automatic logic [CheckBits-1:0] encode(logic [DataBits-1:0] data);
    logic [HamBits-1:0] hamming;
    for (int i = 0; i < HamBits; i++) begin
      hamming[i] = 1'b0;
      for (int d = 0; d < DataBits; d++) begin
        if (Position[d][i]) hamming[i] ^= data[d];
      end
    end
    return {^{data, hamming}, hamming};
  endfunction

  logic known_input;
  int   distance;

  assign known_input = !$isunknown({data_i, check_i});
  assign distance    = $countones({data_o ^ data_i, encode(data_o) ^ check_i});

  a_one_flag :
  assert property (@(posedge clk_i) known_input |-> !(single_o && double_o));
  a_clean_unchanged :
  assert property (@(posedge clk_i) known_input && !single_o && !double_o
      |-> data_o == data_i && distance == 0);
  a_single_one_bit :
  assert property (@(posedge clk_i) known_input && single_o |-> distance == 1);
`endif

endmodule
