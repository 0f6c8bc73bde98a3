// Response build for one context type: entry taken from its line
module sb_ctx_rsp
  import sb_pkg::*;
#(
    parameter cfg_t CFG   = CfgQpc,
    parameter type  rsp_t = qpc_rsp_t
) (
    // Only the tag and the entry offset of the index are needed here
    // verilator lint_off UNUSEDSIGNAL
    input  ctl_t                           ctl_i,
    // verilator lint_on UNUSEDSIGNAL
    input  status_e                        status_i,
    input  logic    [CFG.line_bytes*8-1:0] line_i,
    output rsp_t                           rsp_o
);

  localparam int unsigned EntryBits = CFG.entry_bytes * 8;
  localparam int unsigned EntriesPerLine = CFG.line_bytes / CFG.entry_bytes;

  logic [EntryBits-1:0] entry;

  // Format of each context type
  if (CFG.ctx == CTX_QPC) begin : g_qpc
    assign entry = line_i;

    if ($bits(rsp_o.data) != $bits(qpc_entry_t) || EntriesPerLine != 1) begin : g_bad_format
      $error("QPC entries fill a line of their own");
    end
  end else if (CFG.ctx == CTX_CQC || CFG.ctx == CTX_SRQC || CFG.ctx == CTX_MPT) begin : g_whole_line
    assign entry = line_i;

    if ($bits(rsp_o.data) != 512 || EntriesPerLine != 1) begin : g_bad_format
      $error("CQC, SRQC and MPT entries fill a 64-byte line");
    end
  end else if (CFG.ctx == CTX_MTT) begin : g_mtt
    localparam int unsigned OffsetBits = $clog2(EntriesPerLine);

    logic [EntriesPerLine-1:0][EntryBits-1:0] slots;

    assign slots = line_i;
    assign entry = slots[ctl_i.index[OffsetBits-1:0]];

    if ($bits(rsp_o.data) != $bits(mtt_entry_t) || EntriesPerLine != 8) begin : g_bad_format
      $error("MTT lines hold eight 8-byte entries");
    end
  end else begin : g_bad_ctx
    $error("unknown context type");
  end

  // Only an ST_OK response carries the entry
  always_comb begin
    rsp_o        = '0;
    rsp_o.tag    = ctl_i.tag;
    rsp_o.status = status_i;
    if (status_i == ST_OK) rsp_o.data = entry;
  end

endmodule
