// Request parse for one context type: entry placed in its line, early status
module sb_ctx_adapter
  import sb_pkg::*;
#(
    parameter cfg_t CFG   = CfgQpc,
    parameter type  req_t = qpc_req_t
) (
    input  req_t                        req_i,
    input  logic [  RequesterWidth-1:0] requester_i,
    input  logic                        unlock_lane_i,
    input  logic [                31:0] table_size_i,
    output ctl_t                        ctl_o,
    output logic [CFG.line_bytes*8-1:0] data_o,
    output logic [  CFG.line_bytes-1:0] mask_o
);

  localparam int unsigned LineBits = CFG.line_bytes * 8;
  localparam int unsigned LineBytes = CFG.line_bytes;
  localparam int unsigned EntryBits = CFG.entry_bytes * 8;
  localparam int unsigned EntryBytes = CFG.entry_bytes;
  localparam int unsigned EntriesPerLine = CFG.line_bytes / CFG.entry_bytes;

  logic lock_ops;
  logic [LineBits-1:0] line_data;
  logic [LineBytes-1:0] line_mask;

  // Format of each context type
  if (CFG.ctx == CTX_QPC) begin : g_qpc
    assign lock_ops  = CFG.lock_en;
    assign line_data = req_i.data;
    assign line_mask = req_i.mask;

    if ($bits(req_i.data) != $bits(qpc_entry_t) || LineBytes != EntryBytes) begin : g_bad_format
      $error("QPC entries fill a line of their own");
    end
  end else if (CFG.ctx == CTX_CQC || CFG.ctx == CTX_SRQC || CFG.ctx == CTX_MPT) begin : g_whole_line
    assign lock_ops  = 1'b0;
    assign line_data = req_i.data;
    assign line_mask = req_i.mask;

    if ($bits(req_i.data) != 512 || LineBytes != EntryBytes) begin : g_bad_format
      $error("CQC, SRQC and MPT entries fill a 64-byte line");
    end
  end else if (CFG.ctx == CTX_MTT) begin : g_mtt
    localparam int unsigned OffsetBits = $clog2(EntriesPerLine);

    logic [OffsetBits-1:0] offset;

    assign lock_ops = 1'b0;
    assign offset   = req_i.index[OffsetBits-1:0];

    // Entry j of a line sits at bytes 8j to 8j+7
    for (genvar j = 0; j < EntriesPerLine; j++) begin : g_slot
      assign line_data[j*EntryBits+:EntryBits]   = (offset == OffsetBits'(j)) ? req_i.data : '0;
      assign line_mask[j*EntryBytes+:EntryBytes] = (offset == OffsetBits'(j)) ? req_i.mask : '0;
    end

    if ($bits(req_i.data) != $bits(mtt_entry_t) || EntriesPerLine != 8) begin : g_bad_format
      $error("MTT lines hold eight 8-byte entries");
    end
  end else begin : g_bad_ctx
    $error("unknown context type");
  end

  // Opcode support
  logic from_client;
  logic supported;
  logic writes;

  assign from_client = requester_i < RequesterWidth'(NumClients);

  always_comb begin
    supported = 1'b0;
    case (req_i.op)
      OP_READ, OP_WRITE: supported = !unlock_lane_i;
      OP_READ_LOCK: supported = lock_ops && from_client && !unlock_lane_i;
      OP_WRITE_UNLOCK: supported = lock_ops && from_client && unlock_lane_i;
      OP_PREFETCH: supported = requester_i == RequesterWidth'(ReqPrefetch);
      OP_INVALIDATE, OP_WRITEBACK, OP_FLUSH: begin
        supported = requester_i == RequesterWidth'(ReqMaint);
      end
      OP_FORCE_UNLOCK: begin
        supported = lock_ops && requester_i == RequesterWidth'(ReqMaint);
      end
      default: supported = 1'b0;
    endcase
  end

  assign writes = is_write(req_i.op);

  // Write back all and flush name a way and a set in the index, not an entry
  logic walk;

  assign walk = req_i.op inside {OP_WRITEBACK, OP_FLUSH};

  // Engine control word. The opcode is refused ahead of the range check,
  // because ST_UNSUPPORTED takes precedence over ST_RANGE_ERR.
  always_comb begin
    ctl_o              = '0;
    ctl_o.op           = req_i.op;
    ctl_o.requester    = requester_i;
    ctl_o.func         = req_i.func;
    ctl_o.tag          = req_i.tag;
    ctl_o.index        = req_i.index;
    ctl_o.early_valid  = 1'b0;
    ctl_o.early_status = ST_OK;
    if (!supported) begin
      ctl_o.early_valid  = 1'b1;
      ctl_o.early_status = ST_UNSUPPORTED;
    end else if (32'(req_i.index) >= table_size_i && !walk) begin
      ctl_o.early_valid  = 1'b1;
      ctl_o.early_status = ST_RANGE_ERR;
    end
  end

  // A request that writes nothing carries an empty mask
  assign data_o = line_data;
  assign mask_o = (writes && !ctl_o.early_valid) ? line_mask : '0;

endmodule
