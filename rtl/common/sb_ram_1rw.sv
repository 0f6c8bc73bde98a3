// Single-port RAM wrapper with its behavioural model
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

  // The macros have no write mask and hold their output between reads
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

  // Address range
`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge clk_i) en_i === 1'b1 && !$isunknown(addr_i) |-> (32'(addr_i) < DEPTH));
`endif

endmodule
