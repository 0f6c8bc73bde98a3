// Shared types, sizes and configurations of Shadbush-CC
package sb_pkg;

  // Requesters of one cache engine
  localparam int unsigned NumClients = 6;
  localparam int unsigned ReqXlate = 6;
  localparam int unsigned ReqPrefetch = 7;
  localparam int unsigned ReqMaint = 8;
  localparam int unsigned NumRequesters = 9;
  localparam int unsigned RequesterWidth = 4;

  // Field widths seen at the ports
  localparam int unsigned TagWidth = 8;
  localparam int unsigned IndexWidth = 24;
  localparam int unsigned PidWidth = 7;
  localparam int unsigned CacheIdWidth = 3;
  localparam int unsigned WeightWidth = 4;

  // PCIe functions of the NIC: 0 is the physical function
  localparam int unsigned NumFunctions = 64;
  localparam int unsigned FuncWidth = 6;

  // Host port
  localparam int unsigned AxiAddrWidth = 64;
  localparam int unsigned AxiDataWidth = 512;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = CacheIdWidth + PidWidth;
  localparam int unsigned AxiBeatBytes = AxiDataWidth / 8;

  // APB
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // Context types, also the cache field of every AXI ID
  typedef enum logic [CacheIdWidth-1:0] {
    CTX_QPC  = 3'd0,
    CTX_CQC  = 3'd1,
    CTX_SRQC = 3'd2,
    CTX_MPT  = 3'd3,
    CTX_MTT  = 3'd4
  } ctx_e;

  localparam int unsigned NumCaches = 5;

  typedef enum logic [3:0] {
    OP_READ         = 4'd0,
    OP_WRITE        = 4'd1,
    OP_READ_LOCK    = 4'd2,
    OP_WRITE_UNLOCK = 4'd3,
    OP_PREFETCH     = 4'd4,
    OP_INVALIDATE   = 4'd5,
    OP_WRITEBACK    = 4'd6,
    OP_FLUSH        = 4'd7,
    OP_FORCE_UNLOCK = 4'd8
  } op_e;

  typedef enum logic [3:0] {
    ST_OK          = 4'd0,
    ST_HOST_ERR    = 4'd1,
    ST_RANGE_ERR   = 4'd2,
    ST_LOCK_ERR    = 4'd3,
    ST_POISONED    = 4'd4,
    ST_UNSUPPORTED = 4'd5
  } status_e;

  // Line states kept per way
  typedef enum logic [2:0] {
    LINE_INVALID = 3'd0,
    LINE_CLEAN   = 3'd1,
    LINE_DIRTY   = 3'd2,
    LINE_PENDING = 3'd3,
    LINE_LOCKED  = 3'd4,
    LINE_POISONED = 3'd5
  } line_state_e;

  // Engine configuration
  typedef struct packed {
    ctx_e        ctx;
    int unsigned sets;
    int unsigned ways;
    int unsigned line_bytes;
    int unsigned entry_bytes;
    int unsigned pids;
    int unsigned retry_depth;
    int unsigned wb_slots;
    int unsigned rsp_fifo_depth;
    int unsigned dwq_depth;
    bit          lock_en;
  } cfg_t;

  // Entry offset in a line, and the line index above it. Only the sizes of
  // the configuration are read.
  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned line_offset_bits(cfg_t cfg);
    return $clog2(cfg.line_bytes / cfg.entry_bytes);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic int unsigned line_index_bits(cfg_t cfg);
    return IndexWidth - line_offset_bits(cfg);
  endfunction

  localparam cfg_t CfgQpc = '{
    ctx: CTX_QPC,
    sets: 512,
    ways: 4,
    line_bytes: 256,
    entry_bytes: 256,
    pids: 64,
    retry_depth: 40,
    wb_slots: 32,
    rsp_fifo_depth: 4,
    dwq_depth: 24,
    lock_en: 1'b1
  };

  localparam cfg_t CfgCqc = '{
    ctx: CTX_CQC,
    sets: 256,
    ways: 4,
    line_bytes: 64,
    entry_bytes: 64,
    pids: 32,
    retry_depth: 40,
    wb_slots: 16,
    rsp_fifo_depth: 4,
    dwq_depth: 24,
    lock_en: 1'b0
  };

  localparam cfg_t CfgSrqc = '{
    ctx: CTX_SRQC,
    sets: 128,
    ways: 4,
    line_bytes: 64,
    entry_bytes: 64,
    pids: 32,
    retry_depth: 40,
    wb_slots: 16,
    rsp_fifo_depth: 4,
    dwq_depth: 24,
    lock_en: 1'b0
  };

  localparam cfg_t CfgMpt = '{
    ctx: CTX_MPT,
    sets: 512,
    ways: 4,
    line_bytes: 64,
    entry_bytes: 64,
    pids: 64,
    retry_depth: 40,
    wb_slots: 32,
    rsp_fifo_depth: 4,
    dwq_depth: 24,
    lock_en: 1'b0
  };

  localparam cfg_t CfgMtt = '{
    ctx: CTX_MTT,
    sets: 1024,
    ways: 4,
    line_bytes: 64,
    entry_bytes: 8,
    pids: 128,
    retry_depth: 48,
    wb_slots: 64,
    rsp_fifo_depth: 4,
    dwq_depth: 24,
    lock_en: 1'b0
  };

  // QPC entry, 256 bytes
  typedef struct packed {
    logic [1871:0] reserved;
    logic [23:0]   srqn;
    logic [23:0]   recv_cqn;
    logic [23:0]   send_cqn;
    logic [23:0]   recv_psn;
    logic [23:0]   send_psn;
    logic [23:0]   dest_qpn;
    logic [23:0]   pd;
    logic [3:0]    qp_type;
    logic [3:0]    qp_state;
  } qpc_entry_t;

  // CQC entry, 64 bytes
  typedef struct packed {
    logic [319:0] reserved;
    logic [63:0]  ring_base;
    logic [31:0]  consumer_index;
    logic [31:0]  producer_index;
    logic [23:0]  eqn;
    logic [4:0]   log_size;
    logic [2:0]   cq_state;
    logic [31:0]  pd_and_flags;
  } cqc_entry_t;

  // SRQC entry, 64 bytes
  typedef struct packed {
    logic [351:0] reserved;
    logic [63:0]  ring_base;
    logic [31:0]  consumer_index;
    logic [31:0]  producer_index;
    logic [23:0]  pd;
    logic [4:0]   log_size;
    logic [2:0]   srq_state;
  } srqc_entry_t;

  // Access rights
  localparam int unsigned AccessWidth = 4;
  localparam int unsigned AccessLocalRead = 0;
  localparam int unsigned AccessLocalWrite = 1;
  localparam int unsigned AccessRemoteRead = 2;
  localparam int unsigned AccessRemoteWrite = 3;

  // MPT entry, 64 bytes
  typedef struct packed {
    logic [227:0]            reserved;
    logic [63:0]             phys_base;
    logic [23:0]             mtt_index;
    logic [63:0]             length;
    logic [63:0]             virt_base;
    logic [4:0]              page_shift;
    logic [1:0]              levels;
    logic [AccessWidth-1:0]  access;
    logic [23:0]             pd;
    logic [31:0]             key;
    logic                    valid;
  } mpt_entry_t;

  // MTT entry, 8 bytes: a page frame, or the MTT index of the next level
  typedef struct packed {
    logic [51:0] address;
    logic [10:0] reserved;
    logic        present;
  } mtt_entry_t;

  // Client requests and responses
  typedef struct packed {
    logic [FuncWidth-1:0]               func;
    op_e                                op;
    logic [IndexWidth-1:0]              index;
    logic [TagWidth-1:0]                tag;
    logic [$bits(qpc_entry_t)/8-1:0]    mask;
    qpc_entry_t                         data;
  } qpc_req_t;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    status_e             status;
    qpc_entry_t          data;
  } qpc_rsp_t;

  typedef struct packed {
    logic [FuncWidth-1:0]               func;
    op_e                                op;
    logic [IndexWidth-1:0]              index;
    logic [TagWidth-1:0]                tag;
    logic [$bits(cqc_entry_t)/8-1:0]    mask;
    cqc_entry_t                         data;
  } cqc_req_t;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    status_e             status;
    cqc_entry_t          data;
  } cqc_rsp_t;

  typedef struct packed {
    logic [FuncWidth-1:0]               func;
    op_e                                op;
    logic [IndexWidth-1:0]              index;
    logic [TagWidth-1:0]                tag;
    logic [$bits(srqc_entry_t)/8-1:0]   mask;
    srqc_entry_t                        data;
  } srqc_req_t;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    status_e             status;
    srqc_entry_t         data;
  } srqc_rsp_t;

  typedef struct packed {
    logic [FuncWidth-1:0]               func;
    op_e                                op;
    logic [IndexWidth-1:0]              index;
    logic [TagWidth-1:0]                tag;
    logic [$bits(mpt_entry_t)/8-1:0]    mask;
    mpt_entry_t                         data;
  } mpt_req_t;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    status_e             status;
    mpt_entry_t          data;
  } mpt_rsp_t;

  typedef struct packed {
    logic [FuncWidth-1:0]               func;
    op_e                                op;
    logic [IndexWidth-1:0]              index;
    logic [TagWidth-1:0]                tag;
    logic [$bits(mtt_entry_t)/8-1:0]    mask;
    mtt_entry_t                         data;
  } mtt_req_t;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    status_e             status;
    mtt_entry_t          data;
  } mtt_rsp_t;

  // Translation port
  typedef enum logic [3:0] {
    XL_OK            = 4'd0,
    XL_INVALID_KEY   = 4'd1,
    XL_PD_MISMATCH   = 4'd2,
    XL_ACCESS_DENIED = 4'd3,
    XL_OUT_OF_BOUNDS = 4'd4,
    XL_NOT_PRESENT   = 4'd5,
    XL_HOST_ERR      = 4'd6,
    XL_POISONED      = 4'd7
  } xl_status_e;

  typedef struct packed {
    logic [FuncWidth-1:0]   func;
    logic [TagWidth-1:0]    tag;
    logic [31:0]            key;
    logic [23:0]            pd;
    logic [AccessWidth-1:0] access;
    logic [63:0]            virt_addr;
    logic [31:0]            length;
  } xl_req_t;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    xl_status_e          status;
    logic [63:0]         phys_addr;
  } xl_rsp_t;

  // Request control as it travels the engine
  typedef struct packed {
    op_e                         op;
    logic [RequesterWidth-1:0]   requester;
    logic [FuncWidth-1:0]        func;
    logic [TagWidth-1:0]         tag;
    logic [IndexWidth-1:0]       index;
    logic                        replay;
    logic                        wake;
    logic [PidWidth-1:0]         pid;
    logic                        early_valid;
    status_e                     early_status;
  } ctl_t;

  function automatic logic is_write(op_e op);
    return op inside {OP_WRITE, OP_WRITE_UNLOCK};
  endfunction

  // A PID's index in an engine's tables. PID values at or above the engine's
  // PID count never occur, and every count is a power of two, so the index is
  // the PID's low bits.
  function automatic int unsigned pid_index(logic [PidWidth-1:0] pid, int unsigned pids);
    return int'(pid) & (pids - 1);
  endfunction

  function automatic logic pid_in_range(logic [PidWidth-1:0] pid, int unsigned pids);
    return 32'(pid) < pids;
  endfunction

  // S3 commands to the outstanding manager
  typedef enum logic [2:0] {
    CMD_MISS   = 3'd0,
    CMD_PARK   = 3'd1,
    CMD_APPEND = 3'd2,
    CMD_UNPARK = 3'd3,
    CMD_REPARK = 3'd4,
    CMD_LOCK   = 3'd5
  } mshr_cmd_e;

  // Error events
  typedef enum logic [2:0] {
    ERR_FILL_SLVERR = 3'd0,
    ERR_FILL_DECERR = 3'd1,
    ERR_WB_SLVERR   = 3'd2,
    ERR_WB_DECERR   = 3'd3,
    ERR_ECC_SINGLE  = 3'd4,
    ERR_ECC_DOUBLE  = 3'd5
  } err_kind_e;

  // Error sources of one engine
  localparam int unsigned NumErrSources = 6;
  localparam int unsigned ErrSourceFill = 0;
  localparam int unsigned ErrSourceWriteBack = 1;
  localparam int unsigned ErrSourceEccTag = 2;
  localparam int unsigned ErrSourceEccData = 3;
  localparam int unsigned ErrSourceScrubTag = 4;
  localparam int unsigned ErrSourceScrubData = 5;

  // Event counters and their increments
  localparam int unsigned NumCounters = 7;
  localparam int unsigned CntHit = 0;
  localparam int unsigned CntMiss = 1;
  localparam int unsigned CntMerge = 2;
  localparam int unsigned CntEviction = 3;
  localparam int unsigned CntEccCorrected = 4;
  localparam int unsigned CntEccUncorrected = 5;
  localparam int unsigned CntPrefetchDrop = 6;
  localparam int unsigned CountIncBits = 8;

  // Maintenance commands and status
  localparam int unsigned MaintQueueDepth = 4;
  localparam int unsigned MaintCountBits = 3;

  typedef enum logic [2:0] {
    MAINT_NONE             = 3'd0,
    MAINT_INVALIDATE       = 3'd1,
    MAINT_INVALIDATE_RANGE = 3'd2,
    MAINT_WRITE_BACK_ALL   = 3'd3,
    MAINT_FLUSH_ALL        = 3'd4,
    MAINT_FORCE_UNLOCK     = 3'd5
  } maint_op_e;

  typedef enum logic [1:0] {
    MAINT_OK             = 2'd0,
    MAINT_HOST_ERR       = 2'd1,
    MAINT_NOT_CONFIGURED = 2'd2
  } maint_status_e;

  // Mark of a cached way
  typedef enum logic [1:0] {
    MARK_NONE   = 2'd0,
    MARK_FLIGHT = 2'd1,  // write-back of the line awaits B
    MARK_LOST   = 2'd2,  // that write-back failed, its slot poisoned
    MARK_HIDDEN = 2'd3   // line of a hidden chain, awaits its invalidate
  } wb_mark_e;

  // Line source at S4
  typedef enum logic [2:0] {
    SRC_NONE = 3'd0,
    SRC_BANK = 3'd1,
    SRC_S5   = 3'd2,
    SRC_DWQ  = 3'd3,
    SRC_WB   = 3'd4
  } line_src_e;

  // AXI response codes
  localparam int unsigned AxiRespWidth = 2;
  localparam logic [AxiRespWidth-1:0] AxiRespOkay = 2'b00;
  localparam logic [AxiRespWidth-1:0] AxiRespSlvErr = 2'b10;
  localparam logic [AxiRespWidth-1:0] AxiRespDecErr = 2'b11;

  function automatic logic axi_resp_error(logic [AxiRespWidth-1:0] resp);
    return resp == AxiRespSlvErr || resp == AxiRespDecErr;
  endfunction

endpackage
