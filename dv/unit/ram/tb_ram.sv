// Unit harness: one instance of each RAM wrapper at every shape of ram_shapes.py
module tb_ram (
    input logic clk_i,
    input logic rst_ni
);

  // Shapes, written by ram_shapes.py into the build folder
  `include "ram_shapes.svh"

  // Single port
  for (genvar s = 0; s < Shapes1rw; s++) begin : g_1rw
    localparam int unsigned Depth = Depth1rw[s];
    localparam int unsigned Width = Width1rw[s];
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1;

    logic                en;
    logic                we;
    logic [AddrBits-1:0] addr;
    logic [   Width-1:0] wdata;
    logic [   Width-1:0] rdata;

    sb_ram_1rw #(
        .DEPTH(Depth),
        .WIDTH(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (en),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end

  // One read, one write
  for (genvar s = 0; s < Shapes1r1w; s++) begin : g_1r1w
    localparam int unsigned Depth = Depth1r1w[s];
    localparam int unsigned Width = Width1r1w[s];
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1;

    logic                rd_en;
    logic [AddrBits-1:0] rd_addr;
    logic [   Width-1:0] rd_data;
    logic                wr_en;
    logic [AddrBits-1:0] wr_addr;
    logic [   Width-1:0] wr_data;

    sb_ram_1r1w #(
        .DEPTH(Depth),
        .WIDTH(Width)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data)
    );
  end

endmodule
