// APB register block of the subsystem. It holds the engines' settings, the
// way masks of every function, the error record, the interrupt status, the
// maintenance command registers, the event counters and the per-function hit
// counters. Transfers complete with no wait states, and an access to an
// address outside the map answers PSLVERR. The way masks and the hit
// counters are read through a select registered in the setup phase.
module sb_csr
  import sb_pkg::*;
#(
    parameter int unsigned Ways = CfgQpc.ways
) (
    input logic clk_i,
    // Assertions are disabled by the raw reset, and PREADY follows it
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // APB
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // Settings for the engines
    output logic [    NumCaches-1:0][AxiAddrWidth-1:0] table_base_o,
    output logic [    NumCaches-1:0][            31:0] table_size_o,
    output logic [NumRequesters-1:0][ WeightWidth-1:0] weight_o,
    output logic [              7:0]                   pid_reserve_o,

    // Error events from the engines
    input logic      [NumCaches-1:0][NumErrSources-1:0]                 err_valid_i,
    input err_kind_e [NumCaches-1:0][NumErrSources-1:0]                 err_kind_i,
    input logic      [NumCaches-1:0][NumErrSources-1:0][IndexWidth-1:0] err_index_i,

    // Counter increments from the engines and the prefetcher's drops
    input  logic [NumCaches-1:0][NumCounters-1:0][CountIncBits-1:0] count_inc_i,
    input  logic                                                    hint_drop_i,
    input  logic                                                    mtt_drop_i,
    output logic [         15:0]                                    scrub_interval_o,

    // Way masks of every function, and the hits of each cache by function
    output logic [NumCaches-1:0][NumFunctions-1:0][Ways-1:0] way_mask_o,
    input  logic [NumCaches-1:0]                             func_hit_valid_i,
    input  logic [NumCaches-1:0][   FuncWidth-1:0]           func_hit_func_i,

    // Maintenance command queue
    output logic                          maint_push_o,
    output maint_op_e                     maint_op_o,
    output logic      [CacheIdWidth-1:0]  maint_cache_o,
    output logic      [  IndexWidth-1:0]  maint_first_o,
    output logic      [  IndexWidth-1:0]  maint_last_o,
    input  logic                          maint_full_i,
    input  logic      [MaintCountBits-1:0] maint_count_i,
    input  logic                          maint_busy_i,
    input  logic                          maint_done_i,
    input  maint_status_e                 maint_status_i,

    output logic irq_o
);

  // Register offsets
  localparam logic [ApbAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrIrqStatus = 12'h010;
  localparam logic [ApbAddrWidth-1:0] AddrIrqEnable = 12'h014;
  localparam logic [ApbAddrWidth-1:0] AddrErrEnable = 12'h020;
  localparam logic [ApbAddrWidth-1:0] AddrErrRecord = 12'h024;
  localparam logic [ApbAddrWidth-1:0] AddrErrIndex = 12'h028;
  localparam logic [ApbAddrWidth-1:0] AddrWeight0 = 12'h040;
  localparam logic [ApbAddrWidth-1:0] AddrWeight1 = 12'h044;
  localparam logic [ApbAddrWidth-1:0] AddrPidReserve = 12'h048;
  localparam logic [ApbAddrWidth-1:0] AddrTableFirst = 12'h100;
  localparam int unsigned TableStride = 16;
  localparam int unsigned TableBaseLo = 0;
  localparam int unsigned TableBaseHi = 4;
  localparam int unsigned TableSize = 8;
  localparam logic [ApbAddrWidth-1:0] AddrScrubInterval = 12'h300;
  localparam logic [ApbAddrWidth-1:0] AddrCounterFirst = 12'h400;
  localparam int unsigned CounterStride = 32;
  localparam logic [ApbAddrWidth-1:0] AddrMaintCmd = 12'h200;
  localparam logic [ApbAddrWidth-1:0] AddrMaintFirst = 12'h204;
  localparam logic [ApbAddrWidth-1:0] AddrMaintLast = 12'h208;
  localparam logic [ApbAddrWidth-1:0] AddrMaintStatus = 12'h20C;
  localparam logic [ApbAddrWidth-1:0] AddrMaintError = 12'h210;
  localparam logic [3:0] PageWayMask = 4'h8;
  localparam logic [3:0] PageFuncHit = 4'hA;

  // ID register: "SB", version 1.1
  localparam logic [ApbDataWidth-1:0] IdValue = 32'h5342_0101;

  // Every cache has as many ways as a mask field has bits
  if (CfgCqc.ways != Ways || CfgSrqc.ways != Ways || CfgMpt.ways != Ways || CfgMtt.ways != Ways
      || Ways != 4) begin : g_ways
    $error("sb_csr: every cache must have four ways, one per bit of a WAY_MASK field");
  end

  // Error classes, the bit positions of IRQ_STATUS, IRQ_ENABLE and ERR_ENABLE
  localparam int unsigned NumClasses = 4;
  localparam int unsigned ClassFill = 0;
  localparam int unsigned ClassWriteBack = 1;
  localparam int unsigned ClassEccSingle = 2;
  localparam int unsigned ClassEccDouble = 3;

  // The maintenance completion has an interrupt bit but no error class
  localparam int unsigned NumIrqBits = NumClasses + 1;
  localparam int unsigned IrqMaint = NumClasses;

  localparam int unsigned WeightsPerWord = ApbDataWidth / WeightWidth;
  localparam logic [WeightWidth-1:0] WeightReset = WeightWidth'(1);
  localparam logic [7:0] PidReserveReset = 8'd8;
  localparam int unsigned BaseAlignBits = 6;
  localparam int unsigned CacheIndexBits = $clog2(NumCaches);

  function automatic int unsigned error_class(err_kind_e kind);
    case (kind)
      ERR_FILL_SLVERR, ERR_FILL_DECERR: return ClassFill;
      ERR_WB_SLVERR, ERR_WB_DECERR: return ClassWriteBack;
      ERR_ECC_SINGLE: return ClassEccSingle;
      default: return ClassEccDouble;
    endcase
  endfunction

  // Access decode
  logic access;
  logic write;
  logic read;
  logic mapped;
  logic table_hit;
  logic [CacheIndexBits-1:0] table_cache;
  logic [3:0] table_offset;
  logic [ApbAddrWidth-1:0] table_rel;

  assign access = psel_i && penable_i && pready_o;
  assign write = access && pwrite_i && mapped;
  assign read = access && !pwrite_i;

  assign table_rel = paddr_i - AddrTableFirst;
  assign table_cache = CacheIndexBits'(table_rel >> $clog2(TableStride));
  assign table_offset = table_rel[3:0];
  assign table_hit    = paddr_i >= AddrTableFirst
      && paddr_i < AddrTableFirst + ApbAddrWidth'(NumCaches * TableStride)
      && table_offset inside {4'(TableBaseLo), 4'(TableBaseHi), 4'(TableSize)};

  // Counter decode
  logic [ApbAddrWidth-1:0] counter_rel;
  logic [CacheIndexBits-1:0] counter_cache;
  logic [2:0] counter_word;
  logic counter_hit;

  assign counter_rel = paddr_i - AddrCounterFirst;
  assign counter_cache = CacheIndexBits'(counter_rel >> $clog2(CounterStride));
  assign counter_word = counter_rel[4:2];
  assign counter_hit   = paddr_i >= AddrCounterFirst
      && paddr_i < AddrCounterFirst + ApbAddrWidth'(NumCaches * CounterStride)
      && counter_rel[1:0] == 2'b00 && 32'(counter_word) < NumCounters;

  // Way mask and hit counter decode, registered in the setup phase. The
  // access phase that follows has the same address, so it uses these flops
  // and keeps the 64-to-1 and 320-to-1 selects off the APB input paths.
  logic                           setup;
  logic                           mask_area;
  logic                           hit_area;
  logic      [CacheIndexBits-1:0] hit_cache;
  logic      [   FuncWidth-1:0]   area_func;
  logic                           mask_zero_field;
  logic      [ApbDataWidth-1:0]   area_data;
  logic                           mask_area_q;
  logic                           hit_area_q;
  logic      [CacheIndexBits-1:0] hit_cache_q;
  logic      [   FuncWidth-1:0]   area_func_q;
  logic                           mask_zero_field_q;
  logic      [ApbDataWidth-1:0]   area_data_q;

  assign setup     = psel_i && !penable_i;
  assign area_func = paddr_i[2+:FuncWidth];
  assign hit_cache = CacheIndexBits'(paddr_i[11:8] - PageFuncHit);
  assign mask_area = paddr_i[11:8] == PageWayMask && paddr_i[1:0] == 2'b00;
  assign hit_area  = paddr_i[11:8] >= PageFuncHit
      && paddr_i[11:8] < PageFuncHit + 4'(NumCaches) && paddr_i[1:0] == 2'b00;

  always_comb begin
    mask_zero_field = 1'b0;
    for (int c = 0; c < NumCaches; c++) begin
      if (pwdata_i[c*Ways+:Ways] == '0) mask_zero_field = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_area_q       <= 1'b0;
      hit_area_q        <= 1'b0;
      hit_cache_q       <= '0;
      area_func_q       <= '0;
      mask_zero_field_q <= 1'b0;
      area_data_q       <= '0;
    end else if (setup) begin
      mask_area_q       <= mask_area;
      hit_area_q        <= hit_area;
      hit_cache_q       <= hit_cache;
      area_func_q       <= area_func;
      mask_zero_field_q <= mask_zero_field;
      area_data_q       <= area_data;
    end
  end

  always_comb begin
    case (paddr_i)
      AddrId, AddrIrqStatus, AddrIrqEnable, AddrErrEnable, AddrErrRecord, AddrErrIndex,
      AddrWeight0, AddrWeight1, AddrPidReserve, AddrScrubInterval, AddrMaintCmd, AddrMaintFirst,
      AddrMaintLast, AddrMaintStatus, AddrMaintError:
      mapped = 1'b1;
      default: mapped = table_hit || counter_hit || mask_area_q || hit_area_q;
    endcase
  end

  // Settings
  logic [    NumCaches-1:0][AxiAddrWidth-1:0] table_base_q;
  logic [    NumCaches-1:0][            31:0] table_size_q;
  logic [NumRequesters-1:0][ WeightWidth-1:0] weight_q;
  logic [              7:0]                   pid_reserve_q;
  logic [   NumIrqBits-1:0]                   irq_enable_q;
  logic [   NumClasses-1:0]                   err_enable_q;
  logic [             15:0]                   scrub_interval_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_base_q  <= '0;
      table_size_q  <= '0;
      weight_q      <= {NumRequesters{WeightReset}};
      pid_reserve_q <= PidReserveReset;
      irq_enable_q  <= '0;
      err_enable_q  <= '1;
    end else if (write) begin
      case (paddr_i)
        AddrIrqEnable: irq_enable_q <= pwdata_i[NumIrqBits-1:0];
        AddrErrEnable: err_enable_q <= pwdata_i[NumClasses-1:0];
        AddrWeight0: begin
          for (int r = 0; r < WeightsPerWord; r++) begin
            weight_q[r] <= pwdata_i[r*WeightWidth+:WeightWidth];
          end
        end
        AddrWeight1: weight_q[WeightsPerWord] <= pwdata_i[WeightWidth-1:0];
        AddrPidReserve: pid_reserve_q <= pwdata_i[7:0];
        default: begin
          if (table_hit) begin
            case (table_offset)
              4'(TableBaseLo): begin
                table_base_q[table_cache][31:BaseAlignBits] <= pwdata_i[31:BaseAlignBits];
              end
              4'(TableBaseHi): table_base_q[table_cache][63:32] <= pwdata_i;
              4'(TableSize): table_size_q[table_cache] <= pwdata_i;
              default: ;
            endcase
          end
        end
      endcase
    end
  end

  // Error events. Several in one cycle are recorded in the order of cache and
  // then source, and set OVERFLOW.
  logic      [     NumCaches-1:0][NumErrSources-1:0] event_valid;
  logic      [    NumClasses-1:0]                    event_classes;
  err_kind_e                                         first_kind;
  logic      [    IndexWidth-1:0]                    first_index;
  logic      [CacheIndexBits-1:0]                    first_cache;
  logic                                              several_events;

  always_comb begin
    event_classes = '0;
    for (int c = 0; c < NumCaches; c++) begin
      for (int s = 0; s < NumErrSources; s++) begin
        event_valid[c][s] = err_valid_i[c][s] && err_enable_q[error_class(err_kind_i[c][s])];
        if (event_valid[c][s]) event_classes[error_class(err_kind_i[c][s])] = 1'b1;
      end
    end
  end

  always_comb begin
    first_cache = '0;
    first_kind  = ERR_FILL_SLVERR;
    first_index = '0;
    for (int c = NumCaches - 1; c >= 0; c--) begin
      for (int s = NumErrSources - 1; s >= 0; s--) begin
        if (event_valid[c][s]) begin
          first_cache = CacheIndexBits'(c);
          first_kind  = err_kind_i[c][s];
          first_index = err_index_i[c][s];
        end
      end
    end
  end

  assign several_events = !$onehot0(event_valid);

  // Error record keeps the first error until software clears it
  logic                           record_valid_q;
  logic                           record_overflow_q;
  logic      [CacheIndexBits-1:0] record_cache_q;
  err_kind_e                      record_kind_q;
  logic      [    IndexWidth-1:0] record_index_q;
  logic                           record_clear;
  logic                           record_held;

  assign record_clear = write && paddr_i == AddrErrRecord && pwdata_i[0];
  assign record_held  = record_valid_q && !record_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q    <= 1'b0;
      record_overflow_q <= 1'b0;
      record_cache_q    <= '0;
      record_kind_q     <= ERR_FILL_SLVERR;
      record_index_q    <= '0;
    end else begin
      if (record_clear) begin
        record_valid_q    <= 1'b0;
        record_overflow_q <= 1'b0;
      end
      if (|event_valid) begin
        if (record_held) begin
          record_overflow_q <= 1'b1;
        end else begin
          record_valid_q    <= 1'b1;
          record_overflow_q <= several_events;
          record_cache_q    <= first_cache;
          record_kind_q     <= first_kind;
          record_index_q    <= first_index;
        end
      end
    end
  end

  // Interrupt status, write one to clear. A new event wins over the clear.
  logic [NumIrqBits-1:0] irq_status_q;
  logic [NumIrqBits-1:0] irq_clear;
  logic [NumIrqBits-1:0] irq_events;

  assign irq_clear  = (write && paddr_i == AddrIrqStatus) ? pwdata_i[NumIrqBits-1:0] : '0;
  assign irq_events = {maint_done_i, event_classes};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // Scrubber interval
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_interval_q <= '0;
    end else if (write && paddr_i == AddrScrubInterval) begin
      scrub_interval_q <= pwdata_i[15:0];
    end
  end

  assign scrub_interval_o = scrub_interval_q;

  // Event counters. The increments are registered once here, and a write of
  // a counter takes the written value over the events of that cycle.
  logic [NumCaches-1:0][NumCounters-1:0][CountIncBits-1:0] count_inc_q;
  logic [NumCaches-1:0][NumCounters-1:0][            31:0] counter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_inc_q <= '0;
      counter_q   <= '0;
    end else begin
      count_inc_q <= count_inc_i;
      count_inc_q[CTX_QPC][CntPrefetchDrop] <= count_inc_i[CTX_QPC][CntPrefetchDrop]
          + CountIncBits'(hint_drop_i);
      count_inc_q[CTX_MTT][CntPrefetchDrop] <= count_inc_i[CTX_MTT][CntPrefetchDrop]
          + CountIncBits'(mtt_drop_i);
      for (int c = 0; c < NumCaches; c++) begin
        for (int k = 0; k < NumCounters; k++) begin
          if (write && counter_hit && counter_cache == CacheIndexBits'(c)
              && counter_word == 3'(k)) begin
            counter_q[c][k] <= pwdata_i;
          end else begin
            counter_q[c][k] <= counter_q[c][k] + 32'(count_inc_q[c][k]);
          end
        end
      end
    end
  end

  // Way masks. A write that would leave a cache's field zero is refused.
  logic                                             mask_write;
  logic                                             mask_refused;
  logic [NumFunctions-1:0][NumCaches-1:0][Ways-1:0] way_mask_q;

  assign mask_write   = access && pwrite_i && mask_area_q && !mask_zero_field_q;
  assign mask_refused = access && pwrite_i && mask_area_q && mask_zero_field_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_mask_q <= '1;
    end else if (mask_write) begin
      way_mask_q[area_func_q] <= pwdata_i[NumCaches*Ways-1:0];
    end
  end

  always_comb begin
    for (int c = 0; c < NumCaches; c++) begin
      for (int f = 0; f < NumFunctions; f++) way_mask_o[c][f] = way_mask_q[f][c];
    end
  end

  // Per-function hit counters. Each cache's hit is registered here, and one
  // incrementer per cache adds it to its function's counter in the next
  // cycle. A write of a counter wins over its increment in that cycle.
  logic                                            hit_write;
  logic [NumCaches-1:0]                            hit_valid_q;
  logic [NumCaches-1:0][   FuncWidth-1:0]          hit_func_q;
  logic [NumCaches-1:0][              31:0]        hit_sum;
  logic [NumCaches-1:0][NumFunctions-1:0][31:0]    func_hit_q;

  assign hit_write = access && pwrite_i && hit_area_q;

  always_comb begin
    for (int c = 0; c < NumCaches; c++) hit_sum[c] = func_hit_q[c][hit_func_q[c]] + 32'd1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_valid_q <= '0;
      hit_func_q  <= '0;
      for (int c = 0; c < NumCaches; c++) func_hit_q[c] <= '0;
    end else begin
      hit_valid_q <= func_hit_valid_i;
      hit_func_q  <= func_hit_func_i;
      for (int c = 0; c < NumCaches; c++) begin
        for (int f = 0; f < NumFunctions; f++) begin
          if (hit_write && hit_cache_q == CacheIndexBits'(c) && area_func_q == FuncWidth'(f)) begin
            func_hit_q[c][f] <= pwdata_i;
          end else if (hit_valid_q[c] && hit_func_q[c] == FuncWidth'(f)) begin
            func_hit_q[c][f] <= hit_sum[c];
          end
        end
      end
    end
  end

  // Setup-phase read of the two areas, by compare for the cache so that no
  // index passes the last one
  always_comb begin
    area_data = '0;
    if (mask_area) area_data = ApbDataWidth'(way_mask_q[area_func]);
    for (int c = 0; c < NumCaches; c++) begin
      if (hit_area && hit_cache == CacheIndexBits'(c)) area_data = func_hit_q[c][area_func];
    end
  end

  // Maintenance command queue. A command the engine cannot take is refused
  // with PSLVERR and queues nothing.
  localparam int unsigned IndexBits = IndexWidth;

  logic                  maint_cmd_write;
  logic                  maint_refused;
  logic                  maint_cmd_ok;
  maint_op_e             maint_cmd_op;
  logic [CacheIdWidth-1:0] maint_cmd_cache;
  logic [ IndexBits-1:0] maint_first_q;
  logic [ IndexBits-1:0] maint_last_q;
  maint_status_e         maint_last_status_q;
  logic [           7:0] maint_done_count_q;
  logic [           1:0] maint_error_q;
  logic [           1:0] maint_error_clear;

  assign maint_cmd_write = access && pwrite_i && paddr_i == AddrMaintCmd;
  assign maint_cmd_op    = maint_op_e'(pwdata_i[2:0]);
  assign maint_cmd_cache = pwdata_i[10:8];
  assign maint_cmd_ok    = !maint_full_i && 32'(maint_cmd_cache) < NumCaches
      && maint_cmd_op inside {MAINT_INVALIDATE, MAINT_INVALIDATE_RANGE, MAINT_WRITE_BACK_ALL,
                              MAINT_FLUSH_ALL, MAINT_FORCE_UNLOCK}
      && (maint_cmd_op != MAINT_FORCE_UNLOCK || maint_cmd_cache == CTX_QPC);
  assign maint_refused   = maint_cmd_write && !maint_cmd_ok;
  assign maint_push_o    = maint_cmd_write && maint_cmd_ok;
  assign maint_op_o      = maint_cmd_op;
  assign maint_cache_o   = maint_cmd_cache;
  assign maint_first_o   = maint_first_q;
  assign maint_last_o    = maint_last_q;
  assign maint_error_clear = (write && paddr_i == AddrMaintError) ? pwdata_i[1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_first_q       <= '0;
      maint_last_q        <= '0;
      maint_last_status_q <= MAINT_OK;
      maint_done_count_q  <= '0;
      maint_error_q       <= '0;
    end else begin
      if (write && paddr_i == AddrMaintFirst) maint_first_q <= pwdata_i[IndexBits-1:0];
      if (write && paddr_i == AddrMaintLast) maint_last_q <= pwdata_i[IndexBits-1:0];
      if (maint_done_i) begin
        maint_last_status_q <= maint_status_i;
        maint_done_count_q  <= maint_done_count_q + 1'b1;
      end
      maint_error_q <= (maint_error_q & ~maint_error_clear)
          | {maint_done_i && maint_status_i == MAINT_NOT_CONFIGURED,
             maint_done_i && maint_status_i == MAINT_HOST_ERR};
    end
  end

  // Counter read, by compare so that no index passes the last counter
  logic [31:0] selected_counter;

  always_comb begin
    selected_counter = '0;
    for (int c = 0; c < NumCaches; c++) begin
      for (int k = 0; k < NumCounters; k++) begin
        if (counter_cache == CacheIndexBits'(c) && counter_word == 3'(k)) begin
          selected_counter = counter_q[c][k];
        end
      end
    end
  end

  // Read data
  logic [AxiAddrWidth-1:0] selected_base;
  logic [            31:0] selected_size;

  always_comb begin
    selected_base = '0;
    selected_size = '0;
    for (int c = 0; c < NumCaches; c++) begin
      if (table_cache == CacheIndexBits'(c)) begin
        selected_base = table_base_q[c];
        selected_size = table_size_q[c];
      end
    end
  end

  always_comb begin
    prdata_o = '0;
    if (read) begin
      case (paddr_i)
        AddrId:         prdata_o = IdValue;
        AddrIrqStatus:  prdata_o = ApbDataWidth'(irq_status_q);
        AddrIrqEnable:  prdata_o = ApbDataWidth'(irq_enable_q);
        AddrErrEnable:  prdata_o = ApbDataWidth'(err_enable_q);
        AddrErrRecord: begin
          prdata_o[0]    = record_valid_q;
          prdata_o[1]    = record_overflow_q;
          prdata_o[6:4]  = record_kind_q;
          prdata_o[10:8] = record_cache_q;
        end
        AddrErrIndex:   prdata_o = ApbDataWidth'(record_index_q);
        AddrWeight0: begin
          for (int r = 0; r < WeightsPerWord; r++) begin
            prdata_o[r*WeightWidth+:WeightWidth] = weight_q[r];
          end
        end
        AddrWeight1:    prdata_o = ApbDataWidth'(weight_q[WeightsPerWord]);
        AddrPidReserve: prdata_o = ApbDataWidth'(pid_reserve_q);
        AddrMaintFirst: prdata_o = ApbDataWidth'(maint_first_q);
        AddrMaintLast: prdata_o = ApbDataWidth'(maint_last_q);
        AddrMaintStatus: begin
          prdata_o[0]     = maint_busy_i;
          prdata_o[1]     = maint_full_i;
          prdata_o[10:8]  = maint_count_i;
          prdata_o[17:16] = maint_last_status_q;
          prdata_o[31:24] = maint_done_count_q;
        end
        AddrMaintError: prdata_o = ApbDataWidth'(maint_error_q);
        default: begin
          if (paddr_i == AddrScrubInterval) prdata_o = ApbDataWidth'(scrub_interval_q);
          if (counter_hit) prdata_o = selected_counter;
          if (mask_area_q || hit_area_q) prdata_o = area_data_q;
          if (table_hit) begin
            case (table_offset)
              4'(TableBaseLo): prdata_o = selected_base[31:0];
              4'(TableBaseHi): prdata_o = selected_base[63:32];
              4'(TableSize): prdata_o = selected_size;
              default: ;
            endcase
          end
        end
      endcase
    end
  end

  assign pready_o      = rst_ni;
  assign pslverr_o     = access && (!mapped || maint_refused || mask_refused);

  assign table_base_o  = table_base_q;
  assign table_size_o  = table_size_q;
  assign weight_o      = weight_q;
  assign pid_reserve_o = pid_reserve_q;

  // APB and register checks
`ifndef SYNTHESIS
  a_setup_before_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> $past(psel_i));
  a_stable_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i |=> penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && (!pwrite_i || $stable(
      pwdata_i
  )));
  a_slverr_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> psel_i && penable_i);
  for (genvar c = 0; c < NumCaches; c++) begin : g_base_aligned
    a_base_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) table_base_q[c][BaseAlignBits-1:0] == '0);
  end
  a_record_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_q && !record_clear |=> record_valid_q && $stable(
      record_index_q
  ) && $stable(
      record_cache_q
  ) && $stable(
      record_kind_q
  ));
  a_event_sets_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |event_valid |=> irq_status_q != '0);
  a_maint_push_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) maint_push_o |-> !maint_full_i && !pslverr_o);
  a_mask_fields_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_write |-> !mask_zero_field_q);
  a_setup_areas_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mask_area_q && hit_area_q));
  for (genvar f = 0; f < NumFunctions; f++) begin : g_mask_kept
    for (genvar c = 0; c < NumCaches; c++) begin : g_cache
      a_mask_never_empty :
      assert property (@(posedge clk_i) disable iff (!rst_ni) way_mask_q[f][c] != '0);
    end
  end
  a_maint_done_raises_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) maint_done_i |=> irq_status_q[IrqMaint]);
`endif

endmodule
