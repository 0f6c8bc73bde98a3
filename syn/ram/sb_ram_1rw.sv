// Single-port RAM wrapper for synthesis, tiled onto the ASAP7 fakeram macros
module sb_ram_1rw #(
    parameter  int unsigned DEPTH    = 512,
    parameter  int unsigned WIDTH    = 64,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                clk_i,
    input  logic                en_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   WIDTH-1:0] wdata_i,
    output logic [   WIDTH-1:0] rdata_o
);

  localparam int unsigned FlopBits = 4096;

  if (DEPTH * WIDTH <= FlopBits) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    // Every array here is a multiple of 256 bits wide, so we tile with the
    // 256-bit macros: 64 words deep for shallow arrays, else 256 words. The
    // macros have no write mask, which is fine because the wrapper only ever
    // writes whole words.
    localparam int unsigned MacroDepth = (DEPTH <= 64) ? 64 : 256;
    localparam int unsigned MacroWidth = 256;
    localparam int unsigned WordBits = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedBits = Columns * MacroWidth;

    logic [  PaddedBits-1:0]                 wdata_padded;
    logic [        Rows-1:0][PaddedBits-1:0] row_rdata;
    logic [    WordBits-1:0]                 word;
    logic [     RowBits-1:0]                 row;
    logic [     RowBits-1:0]                 rd_row_q;

    assign wdata_padded = PaddedBits'(wdata_i);

    // Address split
    if (Rows > 1) begin : g_rows
      assign word = addr_i[WordBits-1:0];
      assign row  = addr_i[AddrBits-1:WordBits];
    end else begin : g_one_row
      assign word = WordBits'(addr_i);
      assign row  = '0;
    end

    // Read row select, kept from the last read like the model's output
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rd_row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic select;

      assign select = en_i && (Rows == 1 || 32'(row) == r);

      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (MacroDepth == 64) begin : g_64
          fakeram7_64x256 u_macro (
              .clk   (clk_i),
              .ce_in (select),
              .we_in (we_i),
              .addr_in(word),
              .wd_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out(row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_256
          fakeram7_256x256 u_macro (
              .clk   (clk_i),
              .ce_in (select),
              .we_in (we_i),
              .addr_in(word),
              .wd_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out(row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    if (Rows > 1) begin : g_row_mux
      assign rdata_o = row_rdata[rd_row_q][WIDTH-1:0];
    end else begin : g_no_mux
      assign rdata_o = row_rdata[0][WIDTH-1:0];
    end
  end

endmodule
