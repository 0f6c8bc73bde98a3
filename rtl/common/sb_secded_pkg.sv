// SECDED code shared by the encoder and the decoder
//
// An extended Hamming code: data bit d sits at the d-th codeword position
// that is not a power of two, check bit i covers the positions with bit i
// set, and one more bit holds the parity of the whole word. The stored check
// field is {parity, check bits}.
package sb_secded_pkg;

  // Largest word the tables below describe
  localparam int unsigned MaxDataBits = 128;
  localparam int unsigned MaxHamBits = 8;

  typedef logic [MaxDataBits-1:0][MaxHamBits-1:0] position_table_t;
  typedef logic [MaxHamBits-1:0][MaxDataBits-1:0] cover_table_t;

  function automatic int unsigned hamming_bits(int unsigned data_bits);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_bits + r + 1) r++;
    return r;
  endfunction

  function automatic int unsigned check_bits(int unsigned data_bits);
    return hamming_bits(data_bits) + 1;
  endfunction

  // Cache lines are protected per data granule
  localparam int unsigned GranuleBits = 64;

  function automatic int unsigned line_check_bits(int unsigned line_bits);
    return line_bits / GranuleBits * check_bits(GranuleBits);
  endfunction

  // Codeword position of every data bit
  function automatic position_table_t positions(int unsigned data_bits);
    position_table_t table_out;
    int unsigned     d;
    table_out = '0;
    d = 0;
    for (int unsigned p = 3; p < 2 * MaxDataBits; p++) begin
      if ((p & (p - 1)) != 0 && d < data_bits) begin
        table_out[d] = MaxHamBits'(p);
        d++;
      end
    end
    return table_out;
  endfunction

  // Data bits that each check bit covers
  function automatic cover_table_t covers(int unsigned data_bits);
    position_table_t pos;
    cover_table_t    table_out;
    pos = positions(data_bits);
    table_out = '0;
    for (int unsigned d = 0; d < data_bits; d++) begin
      for (int unsigned i = 0; i < MaxHamBits; i++) begin
        table_out[i][d] = pos[d][i];
      end
    end
    return table_out;
  endfunction

endpackage
