// Encoder into decoder with a flip mask on the stored word
module tb_secded #(
    parameter  int unsigned DATA_BITS = 64,
    localparam int unsigned CheckBits = sb_secded_pkg::check_bits(DATA_BITS)
) (
    input  logic                 clk_i,
    input  logic [DATA_BITS-1:0] data_i,
    input  logic [DATA_BITS-1:0] data_flip_i,
    input  logic [CheckBits-1:0] check_flip_i,
    output logic [CheckBits-1:0] check_o,
    output logic [DATA_BITS-1:0] data_o,
    output logic                 single_o,
    output logic                 double_o
);

  sb_secded_enc #(
      .DataBits(DATA_BITS)
  ) u_enc (
      .clk_i  (clk_i),
      .data_i (data_i),
      .check_o(check_o)
  );

  sb_secded_dec #(
      .DataBits(DATA_BITS)
  ) u_dec (
      .clk_i   (clk_i),
      .data_i  (data_i ^ data_flip_i),
      .check_i (check_o ^ check_flip_i),
      .data_o  (data_o),
      .single_o(single_o),
      .double_o(double_o)
  );

endmodule
