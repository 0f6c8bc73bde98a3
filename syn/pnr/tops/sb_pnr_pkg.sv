// Reduced engine configurations for place and route
package sb_pnr_pkg;
  import sb_pkg::*;

  // Each engine keeps its line and entry sizes, its ways, its ports and the
  // 512-bit AXI datapath. Sets, PIDs and slots are cut so that one engine
  // stays near 40,000 cells in the router.
  localparam int unsigned PnrSets = 64;
  localparam int unsigned PnrPids = 8;
  localparam int unsigned PnrRetryDepth = 4;
  localparam int unsigned PnrWbSlots = 4;
  localparam int unsigned PnrDwqDepth = 4;

  localparam cfg_t CfgQpc = '{
    ctx: CTX_QPC,
    sets: PnrSets,
    ways: 4,
    line_bytes: 256,
    entry_bytes: 256,
    pids: PnrPids,
    retry_depth: PnrRetryDepth,
    wb_slots: PnrWbSlots,
    rsp_fifo_depth: 4,
    dwq_depth: PnrDwqDepth,
    lock_en: 1'b1
  };

  localparam cfg_t CfgCqc = '{
    ctx: CTX_CQC,
    sets: PnrSets,
    ways: 4,
    line_bytes: 64,
    entry_bytes: 64,
    pids: PnrPids,
    retry_depth: PnrRetryDepth,
    wb_slots: PnrWbSlots,
    rsp_fifo_depth: 4,
    dwq_depth: PnrDwqDepth,
    lock_en: 1'b0
  };

  localparam cfg_t CfgSrqc = '{
    ctx: CTX_SRQC,
    sets: PnrSets,
    ways: 4,
    line_bytes: 64,
    entry_bytes: 64,
    pids: PnrPids,
    retry_depth: PnrRetryDepth,
    wb_slots: PnrWbSlots,
    rsp_fifo_depth: 4,
    dwq_depth: PnrDwqDepth,
    lock_en: 1'b0
  };

  localparam cfg_t CfgMpt = '{
    ctx: CTX_MPT,
    sets: PnrSets,
    ways: 4,
    line_bytes: 64,
    entry_bytes: 64,
    pids: PnrPids,
    retry_depth: PnrRetryDepth,
    wb_slots: PnrWbSlots,
    rsp_fifo_depth: 4,
    dwq_depth: PnrDwqDepth,
    lock_en: 1'b0
  };

  localparam cfg_t CfgMtt = '{
    ctx: CTX_MTT,
    sets: PnrSets,
    ways: 4,
    line_bytes: 64,
    entry_bytes: 8,
    pids: PnrPids,
    retry_depth: PnrRetryDepth,
    wb_slots: PnrWbSlots,
    rsp_fifo_depth: 4,
    dwq_depth: PnrDwqDepth,
    lock_en: 1'b0
  };

endpackage
