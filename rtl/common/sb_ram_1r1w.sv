// One-read one-write RAM wrapper with its behavioural model
module sb_ram_1r1w #(
  parameter  int unsigned DEPTH    = 128,
  parameter  int unsigned WIDTH    = 64,
  localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                clk_i,
  input  logic                re_i,
  input  logic [AddrBits-1:0] raddr_i,
  output logic [   WIDTH-1:0] rdata_o,
  input  logic                we_i,
  input  logic [AddrBits-1:0] waddr_i,
  input  logic [   WIDTH-1:0] wdata_i
);

  // A read of the word written at the same edge returns the old word
  logic [WIDTH-1:0] mem_q  [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  assign rdata_o = rdata_q;

  // Address range
  `ifndef SYNTHESIS
  a_raddr_in_range :
  assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < DEPTH));
  a_waddr_in_range :
  assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < DEPTH));
  `endif

endmodule
