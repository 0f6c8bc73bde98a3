// One-read one-write RAM wrapper for synthesis, tiled onto the ASAP7 fakeregfile macros
module sb_ram_1r1w #(
    parameter  int unsigned DEPTH    = 128,
    parameter  int unsigned WIDTH    = 64,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                clk_i,
    input  logic                rd_en_i,
    input  logic [AddrBits-1:0] rd_addr_i,
    output logic [   WIDTH-1:0] rd_data_o,
    input  logic                wr_en_i,
    input  logic [AddrBits-1:0] wr_addr_i,
    input  logic [   WIDTH-1:0] wr_data_i
);

  localparam int unsigned FlopBits = 4096;

  // An array of 32 words or more goes on the register files even when it is
  // small enough for flops, because one 32 x 46 file holds 1,472 bits in the
  // area of about 280 flops. Today this only moves the MTT response RAMs
  // (32 x 76) onto macros.
  localparam int unsigned MacroMinDepth = 32;
  localparam bit InFlops = DEPTH * WIDTH <= FlopBits && DEPTH < MacroMinDepth;

  if (InFlops) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rdata_q <= mem_q[rd_addr_i];
      end
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    assign rd_data_o = rdata_q;

  end else begin : g_macros
    // Only the register files have a separate read and write port, and the
    // largest is 128 x 64, so deep arrays are stacked in rows of 128 words.
    // Arrays of 32 words or fewer take the 32 x 46 file, which costs half the
    // area per bit of the 64 x 64 one even with the last column part empty.
    localparam int unsigned MacroDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
    localparam int unsigned WordBits = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedBits = Columns * MacroWidth;

    logic [PaddedBits-1:0]                 wdata_padded;
    logic [      Rows-1:0][PaddedBits-1:0] row_rdata;
    logic [  WordBits-1:0]                 rd_word;
    logic [  WordBits-1:0]                 wr_word;
    logic [   RowBits-1:0]                 rd_row;
    logic [   RowBits-1:0]                 wr_row;
    logic [   RowBits-1:0]                 rd_row_q;

    assign wdata_padded = PaddedBits'(wr_data_i);

    // Address split
    if (Rows > 1) begin : g_rows
      assign rd_word = rd_addr_i[WordBits-1:0];
      assign wr_word = wr_addr_i[WordBits-1:0];
      assign rd_row  = rd_addr_i[AddrBits-1:WordBits];
      assign wr_row  = wr_addr_i[AddrBits-1:WordBits];
    end else begin : g_one_row
      assign rd_word = WordBits'(rd_addr_i);
      assign wr_word = WordBits'(wr_addr_i);
      assign rd_row  = '0;
      assign wr_row  = '0;
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    // The files take a bit mask, which we tie high because the wrapper only
    // writes whole words. What the macro returns for a read of the word
    // written at the same edge is not modelled, so no caller may rely on the
    // old word coming back.
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic rd_select;
      logic wr_select;

      assign rd_select = rd_en_i && (Rows == 1 || 32'(rd_row) == r);
      assign wr_select = wr_en_i && (Rows == 1 || 32'(wr_row) == r);

      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (MacroDepth == 32) begin : g_32
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (rd_select),
              .raddr_in (rd_word),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wr_select),
              .waddr_in (wr_word),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end else if (MacroDepth == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (rd_select),
              .raddr_in (rd_word),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wr_select),
              .waddr_in (wr_word),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (rd_select),
              .raddr_in (rd_word),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wr_select),
              .waddr_in (wr_word),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end
      end
    end

    if (Rows > 1) begin : g_row_mux
      assign rd_data_o = row_rdata[rd_row_q][WIDTH-1:0];
    end else begin : g_no_mux
      assign rd_data_o = row_rdata[0][WIDTH-1:0];
    end
  end

endmodule
