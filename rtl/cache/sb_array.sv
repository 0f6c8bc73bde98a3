// Tag RAM and data banks of one cache engine. The tag RAM holds one word per
// set with the tags of every way, read at S1 and rewritten whole at S3. The
// data sits in single-port banks, one per way, with the ways of each set
// rotated across the banks. Every tag field and every 64-bit data granule is
// stored with SECDED check bits and checked on read, tags at S2 and data at S4.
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
    // Data read at S3, line out at S4
    input  logic                              data_rd_valid_i,
    input  logic [ SetBits-1:0]               data_rd_set_i,
    input  logic [ WayBits-1:0]               data_rd_way_i,
    output logic [LineBits-1:0]               data_rd_line_o,
    output logic [Granules-1:0]               data_rd_single_o,
    output logic [Granules-1:0]               data_rd_double_o,
    // Scrub read of every bank at S3, lines out at S4 by way
    input  logic                              scrub_rd_valid_i,
    input  logic [ SetBits-1:0]               scrub_rd_set_i,
    output logic [    Ways-1:0][LineBits-1:0] scrub_line_o,
    output logic [    Ways-1:0][Granules-1:0] scrub_single_o,
    output logic [    Ways-1:0][Granules-1:0] scrub_double_o,
    // Writes from the data write queue, one per bank
    input  logic [    Ways-1:0]               data_wr_valid_i,
    input  logic [    Ways-1:0][ SetBits-1:0] data_wr_set_i,
    input  logic [    Ways-1:0][LineBits-1:0] data_wr_line_i,
    input  logic [    Ways-1:0][  Checks-1:0] data_wr_check_i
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
  logic [   Ways-1:0][DataWordBits-1:0] bank_rdata;
  logic [   Ways-1:0][    LineBits-1:0] bank_line;
  logic [   Ways-1:0][    Granules-1:0] bank_single;
  logic [   Ways-1:0][    Granules-1:0] bank_double;
  logic [WayBits-1:0]                   rd_bank;
  logic [WayBits-1:0]                   rd_bank_q;
  logic [WayBits-1:0]                   scrub_set_q;

  // Way w of set s sits in bank (w + s) mod Ways
  assign rd_bank = data_rd_way_i + data_rd_set_i[WayBits-1:0];

  for (genvar w = 0; w < Ways; w++) begin : g_bank
    logic                    read;
    logic [     SetBits-1:0] addr;
    logic [DataWordBits-1:0] wdata;

    assign read = scrub_rd_valid_i || (data_rd_valid_i && (rd_bank == WayBits'(w)));
    always_comb begin
      if (scrub_rd_valid_i) begin
        addr = scrub_rd_set_i;
      end else if (read) begin
        addr = data_rd_set_i;
      end else begin
        addr = data_wr_set_i[w];
      end
    end

    for (genvar g = 0; g < Granules; g++) begin : g_granule
      assign wdata[g*DataFieldBits+:DataGranuleBits] =
          data_wr_line_i[w][g*DataGranuleBits+:DataGranuleBits];
      assign wdata[g*DataFieldBits+DataGranuleBits+:DataCheckBits] =
          data_wr_check_i[w][g*DataCheckBits+:DataCheckBits];

      sb_secded_dec #(
          .DataBits(DataGranuleBits)
      ) u_dec (
          .clk_i(clk_i),
          .data_i(bank_rdata[w][g*DataFieldBits+:DataGranuleBits]),
          .check_i(bank_rdata[w][g*DataFieldBits+DataGranuleBits+:DataCheckBits]),
          .data_o(bank_line[w][g*DataGranuleBits+:DataGranuleBits]),
          .single_o(bank_single[w][g]),
          .double_o(bank_double[w][g])
      );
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
      rd_bank_q   <= '0;
      scrub_set_q <= '0;
    end else begin
      if (data_rd_valid_i) rd_bank_q <= rd_bank;
      if (scrub_rd_valid_i) scrub_set_q <= scrub_rd_set_i[WayBits-1:0];
    end
  end

  assign data_rd_line_o   = bank_line[rd_bank_q];
  assign data_rd_single_o = bank_single[rd_bank_q];
  assign data_rd_double_o = bank_double[rd_bank_q];

  // Scrub lines back in way order
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      scrub_line_o[w]   = bank_line[WayBits'(w)+scrub_set_q];
      scrub_single_o[w] = bank_single[WayBits'(w)+scrub_set_q];
      scrub_double_o[w] = bank_double[WayBits'(w)+scrub_set_q];
    end
  end

  // Bank conflicts
`ifndef SYNTHESIS
  a_read_wins_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_rd_valid_i |-> !data_wr_valid_i[rd_bank]);
  a_scrub_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_rd_valid_i |-> !data_rd_valid_i && data_wr_valid_i == '0);
`endif

endmodule
