// PID-indexed line RAM, one bank per host beat of the line
module sb_line_ram
  import sb_pkg::*;
#(
    parameter cfg_t CFG = CfgQpc,
    localparam int unsigned LineBits = CFG.line_bytes * 8,
    localparam int unsigned LineBeats = CFG.line_bytes / AxiBeatBytes,
    localparam int unsigned BeatBits = (LineBeats > 1) ? $clog2(LineBeats) : 1,
    localparam int unsigned AddrBits = $clog2(CFG.pids)
) (
    input logic clk_i,
    // Only the assertions use the reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Fill beat
    input logic                    beat_valid_i,
    input logic [    AddrBits-1:0] beat_pid_i,
    input logic [    BeatBits-1:0] beat_index_i,
    input logic [AxiDataWidth-1:0] beat_data_i,

    // Whole line
    input logic                line_valid_i,
    input logic [AddrBits-1:0] line_pid_i,
    input logic [LineBits-1:0] line_data_i,

    // Read, data one cycle later
    input  logic                rd_valid_i,
    input  logic [AddrBits-1:0] rd_pid_i,
    output logic [LineBits-1:0] rd_data_o
);

  logic [LineBeats-1:0][AxiDataWidth-1:0] line_beats;
  logic [LineBeats-1:0][AxiDataWidth-1:0] read_beats;

  assign line_beats = line_data_i;
  assign rd_data_o  = read_beats;

  for (genvar bank = 0; bank < LineBeats; bank++) begin : g_bank
    logic                    write_beat;
    logic                    write_enable;
    logic [    AddrBits-1:0] write_addr;
    logic [AxiDataWidth-1:0] write_data;

    assign write_beat   = beat_valid_i && (LineBeats == 1 || 32'(beat_index_i) == bank);
    assign write_enable = write_beat || line_valid_i;
    assign write_addr   = write_beat ? beat_pid_i : line_pid_i;
    assign write_data   = write_beat ? beat_data_i : line_beats[bank];

    sb_ram_1r1w #(
        .DEPTH(CFG.pids),
        .WIDTH(AxiDataWidth)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (write_enable),
        .wr_addr_i(write_addr),
        .wr_data_i(write_data),
        .rd_en_i  (rd_valid_i),
        .rd_addr_i(rd_pid_i),
        .rd_data_o(read_beats[bank])
    );
  end

  // Write port checks
`ifndef SYNTHESIS
  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(beat_valid_i && line_valid_i));
`endif

endmodule
