// Host address of a line: table base plus the line index times the line size
module sb_ctx_addr
  import sb_pkg::*;
#(
    parameter cfg_t CFG = CfgQpc
) (
    input logic [AxiAddrWidth-1:0] table_base_i,
    input logic [IndexWidth-$clog2(CFG.line_bytes/CFG.entry_bytes)-1:0] line_i,
    output logic [AxiAddrWidth-1:0] addr_o
);

  localparam int unsigned LineShift = $clog2(CFG.line_bytes);

  // Line size of each context type
  if (CFG.ctx == CTX_QPC) begin : g_qpc
    if (CFG.line_bytes != 256) begin : g_bad_format
      $error("QPC lines are 256 bytes");
    end
  end else if (CFG.ctx == CTX_CQC || CFG.ctx == CTX_SRQC || CFG.ctx == CTX_MPT
      || CFG.ctx == CTX_MTT) begin : g_line64
    if (CFG.line_bytes != 64) begin : g_bad_format
      $error("CQC, SRQC, MPT and MTT lines are 64 bytes");
    end
  end else begin : g_bad_ctx
    $error("unknown context type");
  end

  assign addr_o = table_base_i + (AxiAddrWidth'(line_i) << LineShift);

endmodule
