// Tag RAM and per-way data banks of one cache engine
//
// The tag RAM holds one word per set with the tags of every way, read at S1
// and rewritten whole at S3. The data sits in one single-port bank per way,
// read by the pipeline and written by the data write queue, which only
// drains into a bank that the pipeline leaves idle. Way w of set s lives in
// bank (w + s) mod Ways at address s, so lines that fill the same way of
// neighbouring sets land in different banks. Stored words keep a
// field per tag and per 64-bit data granule, so check bits can be added
// inside this module without touching its ports.
module sb_array #(
    parameter  sb_pkg::cfg_t CFG         = sb_pkg::CfgQpc,
    localparam int unsigned  Ways        = CFG.ways,
    localparam int unsigned  WayBits     = $clog2(CFG.ways),
    localparam int unsigned  SetBits     = $clog2(CFG.sets),
    localparam int unsigned  LineBits    = CFG.line_bytes * 8,
    localparam int unsigned  OffsetBits  = $clog2(CFG.line_bytes / CFG.entry_bytes),
    localparam int unsigned  LineIdxBits = sb_pkg::IndexWidth - OffsetBits,
    localparam int unsigned  TagBits     = LineIdxBits - SetBits
) (
    input  logic                              clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input  logic                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Tag read at S1, word out at S2
    input  logic                              tag_rd_en_i,
    input  logic [ SetBits-1:0]               tag_rd_set_i,
    output logic [    Ways-1:0][ TagBits-1:0] tag_rd_word_o,
    // Tag write at S3
    input  logic                              tag_wr_en_i,
    input  logic [ SetBits-1:0]               tag_wr_set_i,
    input  logic [    Ways-1:0][ TagBits-1:0] tag_wr_word_i,
    // Data read at S3, line out at S4
    input  logic                              data_rd_valid_i,
    input  logic [ SetBits-1:0]               data_rd_set_i,
    input  logic [ WayBits-1:0]               data_rd_way_i,
    output logic [LineBits-1:0]               data_rd_line_o,
    // Writes from the data write queue, one per bank
    input  logic [    Ways-1:0]               data_wr_valid_i,
    input  logic [    Ways-1:0][ SetBits-1:0] data_wr_set_i,
    input  logic [    Ways-1:0][LineBits-1:0] data_wr_line_i
);

  // Stored word layout
  localparam int unsigned TagCheckBits = 0;
  localparam int unsigned TagFieldBits = TagBits + TagCheckBits;
  localparam int unsigned TagWordBits = Ways * TagFieldBits;
  localparam int unsigned DataGranuleBits = 64;
  localparam int unsigned DataCheckBits = 0;
  localparam int unsigned DataFieldBits = DataGranuleBits + DataCheckBits;
  localparam int unsigned Granules = LineBits / DataGranuleBits;
  localparam int unsigned DataWordBits = Granules * DataFieldBits;

  // Tag RAM
  logic [TagWordBits-1:0] tag_stored_rd;
  logic [TagWordBits-1:0] tag_stored_wr;

  for (genvar w = 0; w < Ways; w++) begin : g_tag_field
    assign tag_stored_wr[w*TagFieldBits+:TagBits] = tag_wr_word_i[w];
    assign tag_rd_word_o[w] = tag_stored_rd[w*TagFieldBits+:TagBits];
  end

  sb_ram_1r1w #(
      .DEPTH(CFG.sets),
      .WIDTH(TagWordBits)
  ) u_tag_ram (
      .clk_i(clk_i),
      .rd_en_i(tag_rd_en_i),
      .rd_addr_i(tag_rd_set_i),
      .rd_data_o(tag_stored_rd),
      .wr_en_i(tag_wr_en_i),
      .wr_addr_i(tag_wr_set_i),
      .wr_data_i(tag_stored_wr)
  );

  // Data banks
  logic [   Ways-1:0][DataWordBits-1:0] bank_rdata;
  logic [   Ways-1:0][    LineBits-1:0] bank_line;
  logic [WayBits-1:0]                   rd_bank;
  logic [WayBits-1:0]                   rd_bank_q;

  assign rd_bank = data_rd_way_i + data_rd_set_i[WayBits-1:0];

  for (genvar w = 0; w < Ways; w++) begin : g_bank
    logic                    read;
    logic [     SetBits-1:0] addr;
    logic [DataWordBits-1:0] wdata;

    assign read = data_rd_valid_i && (rd_bank == WayBits'(w));
    assign addr = read ? data_rd_set_i : data_wr_set_i[w];

    for (genvar g = 0; g < Granules; g++) begin : g_granule
      assign wdata[g*DataFieldBits+:DataGranuleBits] =
          data_wr_line_i[w][g*DataGranuleBits+:DataGranuleBits];
      assign bank_line[w][g*DataGranuleBits+:DataGranuleBits] =
          bank_rdata[w][g*DataFieldBits+:DataGranuleBits];
    end

    sb_ram_1rw #(
        .DEPTH(CFG.sets),
        .WIDTH(DataWordBits)
    ) u_bank (
        .clk_i  (clk_i),
        .en_i   (read || data_wr_valid_i[w]),
        .we_i   (!read),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(bank_rdata[w])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
    end else if (data_rd_valid_i) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign data_rd_line_o = bank_line[rd_bank_q];

  // Bank conflicts
`ifndef SYNTHESIS
  a_read_wins_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_rd_valid_i |-> !data_wr_valid_i[rd_bank]);
`endif

endmodule
