// One-read one-write RAM wrapper with its behavioural model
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

  // A read of the word written at the same edge returns the old word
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

  // Address range
`ifndef SYNTHESIS
  a_rd_addr_in_range :
  assert property (@(posedge clk_i) rd_en_i === 1'b1 && !$isunknown(
      rd_addr_i
  ) |-> (32'(rd_addr_i) < DEPTH));
  a_wr_addr_in_range :
  assert property (@(posedge clk_i) wr_en_i === 1'b1 && !$isunknown(
      wr_addr_i
  ) |-> (32'(wr_addr_i) < DEPTH));
`endif

endmodule
