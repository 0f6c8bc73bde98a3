// Maintenance engine, requester 8 of every cache. The driver's commands wait
// in a queue and run one at a time, walking their lines with a cursor and
// offering one line a cycle. A command completes once no line is left and
// every write-back it caused has had its B response.
module sb_maint
  import sb_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Command queue, written through the register block
    input  logic                                     cmd_valid_i,
    input  maint_op_e                                cmd_op_i,
    input  logic          [  CacheIdWidth-1:0]       cmd_cache_i,
    input  logic          [    IndexWidth-1:0]       cmd_first_i,
    input  logic          [    IndexWidth-1:0]       cmd_last_i,
    output logic                                     cmd_full_o,
    output logic          [MaintCountBits-1:0]       cmd_count_o,
    output logic                                     busy_o,
    output logic                                     done_valid_o,
    output maint_status_e                            done_status_o,
    input  logic          [     NumCaches-1:0][31:0] table_size_i,

    // Requester 8 of each cache
    output logic [ NumCaches-1:0]                 req_valid_o,
    input  logic [ NumCaches-1:0]                 req_ready_i,
    output op_e                                   req_op_o,
    output logic [IndexWidth-1:0]                 req_index_o,
    input  logic [ NumCaches-1:0]                 rsp_valid_i,
    input  logic [ NumCaches-1:0]                 rsp_again_i,
    input  logic [ NumCaches-1:0][IndexWidth-1:0] rsp_index_i,
    input  logic [ NumCaches-1:0]                 wb_busy_i,
    input  logic [ NumCaches-1:0]                 wb_err_i
);

  localparam int unsigned CacheBits = CacheIdWidth;
  localparam int unsigned AgainDepth = 16;
  localparam int unsigned AgainCountBits = $clog2(AgainDepth + 1);

  typedef struct packed {
    maint_op_e               op;
    logic [CacheIdWidth-1:0] cache;
    logic [IndexWidth-1:0]   first;
    logic [IndexWidth-1:0]   last;
  } cmd_t;

  typedef enum logic [1:0] {
    PHASE_IDLE  = 2'd0,
    PHASE_START = 2'd1,
    PHASE_ISSUE = 2'd2,
    PHASE_DRAIN = 2'd3
  } phase_e;

  // Shape of each cache: entries per line and ways x sets
  function automatic int unsigned offset_bits(logic [CacheIdWidth-1:0] cache);
    return (cache == CTX_MTT) ? line_offset_bits(CfgMtt) : 0;
  endfunction

  function automatic logic [IndexWidth-1:0] last_way_slot(logic [CacheIdWidth-1:0] cache);
    case (cache)
      CTX_QPC:  return IndexWidth'(CfgQpc.sets * CfgQpc.ways - 1);
      CTX_CQC:  return IndexWidth'(CfgCqc.sets * CfgCqc.ways - 1);
      CTX_SRQC: return IndexWidth'(CfgSrqc.sets * CfgSrqc.ways - 1);
      CTX_MPT:  return IndexWidth'(CfgMpt.sets * CfgMpt.ways - 1);
      default:  return IndexWidth'(CfgMtt.sets * CfgMtt.ways - 1);
    endcase
  endfunction

  // Command queue
  cmd_t                        push_cmd;
  cmd_t                        head_cmd;
  logic                        queue_empty;
  logic                        queue_full;
  logic   [MaintCountBits-1:0] queue_count;
  logic                        queue_pop;
  phase_e                      phase_q;

  assign push_cmd = '{op: cmd_op_i, cache: cmd_cache_i, first: cmd_first_i, last: cmd_last_i};

  sb_fifo #(
      .DEPTH (MaintQueueDepth),
      .data_t(cmd_t)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (cmd_valid_i),
      .push_data_i(push_cmd),
      .pop_i      (queue_pop),
      .pop_data_o (head_cmd),
      .empty_o    (queue_empty),
      .full_o     (queue_full),
      .count_o    (queue_count)
  );

  // The running command counts against the queue depth
  assign busy_o      = (phase_q != PHASE_IDLE);
  assign cmd_count_o = queue_count + MaintCountBits'(busy_o);
  assign cmd_full_o  = (32'(cmd_count_o) >= MaintQueueDepth);
  assign queue_pop   = (phase_q == PHASE_IDLE) && !queue_empty;

  // Running command
  cmd_t                  cmd_q;
  logic [IndexWidth-1:0] cursor_q;
  logic [IndexWidth-1:0] end_q;
  logic                  more_q;
  logic                  err_q;
  logic [          31:0] size;

  always_comb begin
    size = '0;
    for (int c = 0; c < NumCaches; c++) begin
      if (cmd_q.cache == CacheBits'(c)) size = table_size_i[c];
    end
  end

  // Range of lines, worked out in the cycle after the pop. Entries at or
  // above the table size are skipped.
  logic                  start_empty;
  logic [          31:0] start_last;
  logic [IndexWidth-1:0] start_first_line;
  logic [IndexWidth-1:0] start_last_line;
  logic                  start_walk;

  assign start_walk = cmd_q.op inside {MAINT_WRITE_BACK_ALL, MAINT_FLUSH_ALL};
  assign start_last = (cmd_q.op == MAINT_INVALIDATE_RANGE) ? 32'(cmd_q.last) : 32'(cmd_q.first);

  always_comb begin
    start_first_line = cmd_q.first >> offset_bits(cmd_q.cache);
    start_last_line  = (start_last >= size) ? IndexWidth'(size - 1) : IndexWidth'(start_last);
    start_last_line  = start_last_line >> offset_bits(cmd_q.cache);
    start_empty      = (32'(cmd_q.first) >= size) || (start_last < 32'(cmd_q.first));
    if (start_walk) begin
      start_first_line = '0;
      start_last_line  = last_way_slot(cmd_q.cache);
      start_empty      = 1'b0;
    end
  end

  // Line offered to the cache, held until granted
  logic                      offer_valid_q;
  logic [    IndexWidth-1:0] offer_index_q;
  logic                      granted;
  logic                      offer_load;
  logic                      take_again;
  logic                      take_cursor;
  logic                      again_empty;
  logic                      again_full;
  logic [AgainCountBits-1:0] again_count;
  logic [    IndexWidth-1:0] again_index;
  logic [AgainCountBits-1:0] outstanding_q;
  logic                      rsp_valid;
  logic                      rsp_again;
  logic [    IndexWidth-1:0] rsp_index;
  logic                      wb_busy;
  logic                      wb_err;

  always_comb begin
    granted   = 1'b0;
    rsp_valid = 1'b0;
    rsp_again = 1'b0;
    rsp_index = '0;
    wb_busy   = 1'b0;
    wb_err    = 1'b0;
    for (int c = 0; c < NumCaches; c++) begin
      if (cmd_q.cache == CacheBits'(c)) begin
        granted   = offer_valid_q && req_ready_i[c];
        rsp_valid = rsp_valid_i[c];
        rsp_again = rsp_again_i[c];
        rsp_index = rsp_index_i[c];
        wb_busy   = wb_busy_i[c];
        wb_err    = wb_err_i[c];
      end
    end
  end

  // A new line is taken only while every line in flight could still come
  // back "again" and find room
  logic cursor_room;

  assign cursor_room = 32'(outstanding_q) + 32'(again_count) + 2 <= AgainDepth;
  assign offer_load  = (phase_q == PHASE_ISSUE) && (!offer_valid_q || granted);
  assign take_again  = offer_load && !again_empty;
  assign take_cursor = offer_load && again_empty && more_q && cursor_room;

  sb_fifo #(
      .DEPTH (AgainDepth),
      .data_t(logic [IndexWidth-1:0])
  ) u_again (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rsp_valid && rsp_again),
      .push_data_i(rsp_index),
      .pop_i      (take_again),
      .pop_data_o (again_index),
      .empty_o    (again_empty),
      .full_o     (again_full),
      .count_o    (again_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_index_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (offer_load) begin
        offer_valid_q <= take_again || take_cursor;
        offer_index_q <= take_again ? again_index : cursor_q << offset_bits(cmd_q.cache);
      end
      outstanding_q <= outstanding_q + AgainCountBits'(granted) - AgainCountBits'(rsp_valid);
    end
  end

  // Command sequence
  logic issue_done;

  assign issue_done = !more_q && !offer_valid_q && again_empty && outstanding_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= PHASE_IDLE;
      cmd_q    <= '0;
      cursor_q <= '0;
      end_q    <= '0;
      more_q   <= 1'b0;
      err_q    <= 1'b0;
    end else begin
      case (phase_q)
        PHASE_IDLE: begin
          if (queue_pop) begin
            phase_q <= PHASE_START;
            cmd_q   <= head_cmd;
            err_q   <= 1'b0;
          end
        end
        PHASE_START: begin
          phase_q  <= (size == '0) ? PHASE_IDLE : PHASE_ISSUE;
          cursor_q <= start_first_line;
          end_q    <= start_last_line;
          more_q   <= !start_empty && size != '0;
        end
        PHASE_ISSUE: begin
          if (take_cursor) begin
            cursor_q <= cursor_q + 1'b1;
            more_q   <= (cursor_q != end_q);
          end
          if (issue_done) phase_q <= PHASE_DRAIN;
        end
        default: begin
          if (!wb_busy) phase_q <= PHASE_IDLE;
        end
      endcase
      if (phase_q != PHASE_IDLE && wb_err) err_q <= 1'b1;
    end
  end

  // Completion
  always_comb begin
    done_valid_o  = 1'b0;
    done_status_o = MAINT_OK;
    if (phase_q == PHASE_START && size == '0) begin
      done_valid_o  = 1'b1;
      done_status_o = MAINT_NOT_CONFIGURED;
    end else if (phase_q == PHASE_DRAIN && !wb_busy) begin
      done_valid_o  = 1'b1;
      done_status_o = (err_q || wb_err) ? MAINT_HOST_ERR : MAINT_OK;
    end
  end

  // Request to the cache
  always_comb begin
    req_valid_o = '0;
    for (int c = 0; c < NumCaches; c++) begin
      req_valid_o[c] = offer_valid_q && cmd_q.cache == CacheBits'(c);
    end
    case (cmd_q.op)
      MAINT_WRITE_BACK_ALL: req_op_o = OP_WRITEBACK;
      MAINT_FLUSH_ALL:      req_op_o = OP_FLUSH;
      MAINT_FORCE_UNLOCK:   req_op_o = OP_FORCE_UNLOCK;
      default:              req_op_o = OP_INVALIDATE;
    endcase
  end

  assign req_index_o = offer_index_q;

  // Queue and handshake checks
`ifndef SYNTHESIS
  a_push_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i |-> !cmd_full_o);
  a_queue_full_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_full |-> cmd_full_o);
  a_offer_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      offer_valid_q && !granted |=> offer_valid_q && $stable(
      offer_index_q
  ) && $stable(
      cmd_q
  ));
  a_again_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid && rsp_again |-> !again_full);
  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid |-> outstanding_q != '0);
  a_no_stray_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i != '0 |-> phase_q == PHASE_ISSUE);
  a_one_cache :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_valid_o));
  a_issue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(outstanding_q) + 32'(again_count) + 32'(offer_valid_q) <= AgainDepth);
`endif

endmodule
