// Tag RAM and data banks of one cache engine. The tag RAM holds one word per
// set with the tags of every way, read at S1 and rewritten whole at S3. The
// data sits in single-port banks, one per way, with the ways of each set
// rotated across the banks. Bank accesses are named a cycle ahead, so the
// bank pins hang on registers. Every tag field and every 64-bit data granule
// is stored with SECDED check bits and checked on read, tags at S2 and data
// at S4 on the one bank that S3 picks.
module sb_array #(
    parameter  sb_pkg::cfg_t CFG         = sb_pkg::CfgQpc,
    localparam int unsigned  Ways        = CFG.ways,
    localparam int unsigned  WayBits     = $clog2(CFG.ways),
    localparam int unsigned  SetBits     = $clog2(CFG.sets),
    localparam int unsigned  LineBits    = CFG.line_bytes * 8,
    localparam int unsigned  LineIdxBits = sb_pkg::line_index_bits(CFG),
    localparam int unsigned  TagBits     = LineIdxBits - SetBits,
    localparam int unsigned  Granules    = LineBits / sb_secded_pkg::GranuleBits,
    localparam int unsigned  Checks      = sb_secded_pkg::line_check_bits(LineBits)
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
    output logic [    Ways-1:0]               tag_rd_single_o,
    output logic [    Ways-1:0]               tag_rd_double_o,
    // Tag write at S3
    input  logic                              tag_wr_en_i,
    input  logic [ SetBits-1:0]               tag_wr_set_i,
    input  logic [    Ways-1:0][ TagBits-1:0] tag_wr_word_i,
    input  logic [    Ways-1:0]               tag_wr_take_i,
    input  logic [ TagBits-1:0]               tag_wr_tag_i,
    // Data bank accesses of the next cycle: reads of one set, and one drain
    // from the data write queue per bank that is not read
    input  logic [    Ways-1:0]               bank_rd_i,
    input  logic [ SetBits-1:0]               bank_rd_set_i,
    input  logic [    Ways-1:0]               bank_wr_i,
    input  logic [    Ways-1:0][ SetBits-1:0] bank_wr_set_i,
    // Drained lines, in the cycle of their write
    input  logic [    Ways-1:0][LineBits-1:0] data_wr_line_i,
    input  logic [    Ways-1:0][  Checks-1:0] data_wr_check_i,
    // Way whose bank S4 takes, named at S3, and its line at S4. Only the low
    // bits of the set pick the bank.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ SetBits-1:0]               data_rd_set_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [ WayBits-1:0]               data_rd_way_i,
    output logic [LineBits-1:0]               data_rd_line_o,
    output logic [Granules-1:0]               data_rd_single_o,
    output logic [Granules-1:0]               data_rd_double_o
);

  // Stored word layout
  localparam int unsigned TagCheckBits = sb_secded_pkg::check_bits(TagBits);
  localparam int unsigned TagFieldBits = TagBits + TagCheckBits;
  localparam int unsigned TagWordBits = Ways * TagFieldBits;
  localparam int unsigned DataGranuleBits = sb_secded_pkg::GranuleBits;
  localparam int unsigned DataCheckBits = sb_secded_pkg::check_bits(DataGranuleBits);
  localparam int unsigned DataFieldBits = DataGranuleBits + DataCheckBits;
  localparam int unsigned DataWordBits = Granules * DataFieldBits;

  // Tag RAM
  logic [ TagWordBits-1:0] tag_stored_rd;
  logic [ TagWordBits-1:0] tag_stored_wr;

  // The way that a miss takes gets the new tag. Both fields are encoded
  // ahead of that choice, which comes late from the S3 outcome.
  logic [TagCheckBits-1:0] tag_new_check;

  sb_secded_enc #(
      .DataBits(TagBits)
  ) u_tag_new_enc (
      .clk_i  (clk_i),
      .data_i (tag_wr_tag_i),
      .check_o(tag_new_check)
  );

  for (genvar w = 0; w < Ways; w++) begin : g_tag_field
    logic [TagCheckBits-1:0] check;

    sb_secded_enc #(
        .DataBits(TagBits)
    ) u_tag_enc (
        .clk_i  (clk_i),
        .data_i (tag_wr_word_i[w]),
        .check_o(check)
    );

    assign tag_stored_wr[w*TagFieldBits+:TagFieldBits] = tag_wr_take_i[w]
        ? {tag_new_check, tag_wr_tag_i} : {check, tag_wr_word_i[w]};

    sb_secded_dec #(
        .DataBits(TagBits)
    ) u_tag_dec (
        .clk_i(clk_i),
        .data_i(tag_stored_rd[w*TagFieldBits+:TagBits]),
        .check_i(tag_stored_rd[w*TagFieldBits+TagBits+:TagCheckBits]),
        .data_o(tag_rd_word_o[w]),
        .single_o(tag_rd_single_o[w]),
        .double_o(tag_rd_double_o[w])
    );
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
  logic [        Ways-1:0][DataWordBits-1:0] bank_rdata;
  logic [DataWordBits-1:0]                   rd_word;
  logic [     WayBits-1:0]                   rd_bank;

  for (genvar b = 0; b < Ways; b++) begin : g_bank
    logic [DataWordBits-1:0] wdata;

    for (genvar g = 0; g < Granules; g++) begin : g_field
      assign wdata[g*DataFieldBits+:DataGranuleBits] =
          data_wr_line_i[b][g*DataGranuleBits+:DataGranuleBits];
      assign wdata[g*DataFieldBits+DataGranuleBits+:DataCheckBits] =
          data_wr_check_i[b][g*DataCheckBits+:DataCheckBits];
    end

    // A read wins its bank, though the write queue never drains into a bank
    // that is read
    sb_ram_1rw #(
        .DEPTH(CFG.sets),
        .WIDTH(DataWordBits)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (bank_rd_i[b] || bank_wr_i[b]),
        .we_i   (!bank_rd_i[b]),
        .addr_i (bank_rd_i[b] ? bank_rd_set_i : bank_wr_set_i[b]),
        .wdata_i(wdata),
        .rdata_o(bank_rdata[b])
    );
  end

  // Way w of set s sits in bank (w + s) mod Ways. The bank is picked at S3
  // and registered, so S4 decodes one word. Every 256-bit column of the word
  // has its own copy of the bank register, kept apart in synthesis, so that
  // each column's select sits beside its macros and no one register fans out
  // across the die.
  localparam int unsigned ReadColumnBits = 256;
  localparam int unsigned ReadColumns = (DataWordBits + ReadColumnBits - 1) / ReadColumnBits;

  assign rd_bank = data_rd_way_i + data_rd_set_i[WayBits-1:0];

  for (genvar c = 0; c < ReadColumns; c++) begin : g_read_column
    localparam int unsigned First = c * ReadColumnBits;
    localparam int unsigned Width =
        (First + ReadColumnBits > DataWordBits) ? DataWordBits - First : ReadColumnBits;

    (* keep *)logic [WayBits-1:0] rd_bank_q;
    logic [Ways-1:0][Width-1:0] column_rdata;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_bank_q <= '0;
      end else begin
        rd_bank_q <= rd_bank;
      end
    end

    for (genvar b = 0; b < Ways; b++) begin : g_bank_slice
      assign column_rdata[b] = bank_rdata[b][First+:Width];
    end

    assign rd_word[First+:Width] = column_rdata[rd_bank_q];
  end

  for (genvar g = 0; g < Granules; g++) begin : g_granule
    sb_secded_dec #(
        .DataBits(DataGranuleBits)
    ) u_dec (
        .clk_i(clk_i),
        .data_i(rd_word[g*DataFieldBits+:DataGranuleBits]),
        .check_i(rd_word[g*DataFieldBits+DataGranuleBits+:DataCheckBits]),
        .data_o(data_rd_line_o[g*DataGranuleBits+:DataGranuleBits]),
        .single_o(data_rd_single_o[g]),
        .double_o(data_rd_double_o[g])
    );
  end

  // Bank conflicts
`ifndef SYNTHESIS
  a_no_drain_into_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_rd_i & bank_wr_i) == '0);
`endif

endmodule
