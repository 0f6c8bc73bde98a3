// Prefetcher, requester 7 of the QPC and MTT caches. Each doorbell hint is
// queued and becomes an OP_PREFETCH of its QPC index, under the hint's
// function. For MTT we keep the last few distinct lines read, and a read that
// brings in line k while line k-1 is there queues a prefetch of line k+1,
// under the function of that read, unless k+1 was read or queued lately.
// Both queues drop when full.
module sb_prefetch
  import sb_pkg::*;
#(
    parameter int unsigned HintDepth   = 8,
    parameter int unsigned StreamLines = 4
) (
    input logic clk_i,
    // Doorbell ready and the request valids follow the synchronized reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Doorbell hints
    input  logic                  db_valid_i,
    output logic                  db_ready_o,
    input  logic [IndexWidth-1:0] db_qpn_i,
    input  logic [ FuncWidth-1:0] db_func_i,

    // MTT reads granted to the clients and the translation unit
    input logic                  mtt_read_valid_i,
    // Only the line matters, the entry within it does not
    // verilator lint_off UNUSEDSIGNAL
    input logic [IndexWidth-1:0] mtt_read_index_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [ FuncWidth-1:0] mtt_read_func_i,

    // Some client or the translation unit asks the MTT cache in this cycle
    input logic mtt_busy_i,

    // QPC cache, requester 7
    output logic     qpc_req_valid_o,
    input  logic     qpc_req_ready_i,
    output qpc_req_t qpc_req_o,

    // MTT cache, requester 7
    output logic     mtt_req_valid_o,
    input  logic     mtt_req_ready_i,
    output mtt_req_t mtt_req_o,

    // Drops for the event counters
    output logic hint_drop_o,
    output logic mtt_drop_o
);

  localparam int unsigned OffsetBits = line_offset_bits(CfgMtt);
  localparam int unsigned LineIdxBits = line_index_bits(CfgMtt);
  localparam int unsigned MttDepth = 4;
  localparam int unsigned RecentLines = MttDepth;
  localparam int unsigned HintCountBits = $clog2(HintDepth + 1);
  localparam int unsigned MttCountBits = $clog2(MttDepth + 1);

  typedef struct packed {
    logic [FuncWidth-1:0]  func;
    logic [IndexWidth-1:0] qpn;
  } hint_t;

  typedef struct packed {
    logic [FuncWidth-1:0]   func;
    logic [LineIdxBits-1:0] line;
  } line_t;

  // Doorbell hints
  logic                     hint_push;
  logic                     hint_pop;
  logic                     hint_drop;
  logic                     hint_empty;
  logic                     hint_full;
  hint_t                    hint_head;
  logic [HintCountBits-1:0] hint_count;

  // A flop reset by the synchronized reset would first rise in cycle r+1, so
  // ready is that reset itself and is high from cycle r, as for RREADY.
  assign db_ready_o = rst_ni;
  assign hint_push  = db_valid_i && db_ready_o && !hint_full;
  assign hint_drop  = db_valid_i && db_ready_o && hint_full;
  assign hint_pop   = qpc_req_valid_o && qpc_req_ready_i;

  sb_fifo #(
      .DEPTH (HintDepth),
      .data_t(hint_t)
  ) u_hint_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (hint_push),
      .push_data_i('{func: db_func_i, qpn: db_qpn_i}),
      .pop_i      (hint_pop),
      .pop_data_o (hint_head),
      .empty_o    (hint_empty),
      .full_o     (hint_full),
      .count_o    (hint_count)
  );

  // QPC request from the queue head. The valid is gated by the reset because
  // a simulation that starts in reset sees the queue flops unknown until the
  // first clock edge.
  assign qpc_req_valid_o = rst_ni && !hint_empty;

  always_comb begin
    qpc_req_o       = '0;
    qpc_req_o.func  = hint_head.func;
    qpc_req_o.op    = OP_PREFETCH;
    qpc_req_o.index = hint_head.qpn;
  end

  // MTT read register. The read comes from the grant late in the cycle, so it
  // is registered before anything looks at it.
  logic                   seen_valid_q;
  logic [LineIdxBits-1:0] seen_line_q;
  logic [  FuncWidth-1:0] seen_func_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_valid_q <= 1'b0;
    end else begin
      seen_valid_q <= mtt_read_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mtt_read_valid_i) begin
      seen_line_q <= mtt_read_index_i[IndexWidth-1:OffsetBits];
      seen_func_q <= mtt_read_func_i;
    end
  end

  // Stream table, most recent line first
  logic [StreamLines-1:0]                  stream_valid_q;
  logic [StreamLines-1:0][LineIdxBits-1:0] stream_line_q;
  logic [LineIdxBits-1:0]                  prev_line;
  logic [LineIdxBits-1:0]                  next_line;
  logic                                    has_prev;
  logic                                    has_next;
  logic [StreamLines-1:0]                  match_same;
  logic [StreamLines-1:0]                  match_prev;
  logic [StreamLines-1:0]                  match_next;
  logic [StreamLines-1:0]                  shift_in;
  logic                                    trigger;

  assign prev_line = seen_line_q - 1'b1;
  assign next_line = seen_line_q + 1'b1;
  assign has_prev  = seen_line_q != '0;
  assign has_next  = seen_line_q != '1;

  always_comb begin
    for (int i = 0; i < StreamLines; i++) begin
      match_same[i] = stream_valid_q[i] && stream_line_q[i] == seen_line_q;
      match_prev[i] = stream_valid_q[i] && stream_line_q[i] == prev_line;
      match_next[i] = stream_valid_q[i] && stream_line_q[i] == next_line;
    end
  end

  // A line seen again moves to the front, and the entries ahead of it move
  // down one place. A new line pushes every entry down and the last one out.
  always_comb begin
    logic ahead;
    ahead = 1'b0;
    for (int i = 0; i < StreamLines; i++) begin
      shift_in[i] = !ahead;
      ahead = ahead || match_same[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_valid_q <= '0;
    end else if (seen_valid_q) begin
      stream_valid_q[0] <= 1'b1;
      for (int i = 1; i < StreamLines; i++) begin
        if (shift_in[i]) stream_valid_q[i] <= stream_valid_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seen_valid_q) begin
      stream_line_q[0] <= seen_line_q;
      for (int i = 1; i < StreamLines; i++) begin
        if (shift_in[i]) stream_line_q[i] <= stream_line_q[i-1];
      end
    end
  end

  // Only the read that brings a line into the table can make a candidate, so
  // the eight reads of one line make one and a dropped prefetch drops once.
  assign trigger = seen_valid_q && has_prev && has_next && (match_same == '0) && (match_prev != '0)
      && (match_next == '0);

  // Candidate line, with the function of the read that made it
  logic                   cand_valid_q;
  logic [LineIdxBits-1:0] cand_line_q;
  logic [  FuncWidth-1:0] cand_func_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= trigger;
    end
  end

  always_ff @(posedge clk_i) begin
    if (trigger) begin
      cand_line_q <= next_line;
      cand_func_q <= seen_func_q;
    end
  end

  // Lines queued lately, newest first. The queue never holds more lines than
  // this list, so a line still queued is always found here.
  logic [RecentLines-1:0]                  recent_valid_q;
  logic [RecentLines-1:0][LineIdxBits-1:0] recent_line_q;
  logic                                    recent_hit;

  always_comb begin
    recent_hit = 1'b0;
    for (int i = 0; i < RecentLines; i++) begin
      if (recent_valid_q[i] && recent_line_q[i] == cand_line_q) recent_hit = 1'b1;
    end
  end

  // MTT prefetch queue
  logic                    mtt_push;
  logic                    mtt_pop;
  logic                    mtt_drop;
  logic                    mtt_empty;
  logic                    mtt_full;
  line_t                   mtt_head;
  logic [MttCountBits-1:0] mtt_count;

  assign mtt_push = cand_valid_q && !recent_hit && !mtt_full;
  assign mtt_drop = cand_valid_q && !recent_hit && mtt_full;
  assign mtt_pop  = mtt_req_valid_o && mtt_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
    end else if (mtt_push) begin
      recent_valid_q <= {recent_valid_q[RecentLines-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (mtt_push) recent_line_q <= {recent_line_q[RecentLines-2:0], cand_line_q};
  end

  sb_fifo #(
      .DEPTH (MttDepth),
      .data_t(line_t)
  ) u_mtt_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (mtt_push),
      .push_data_i('{func: cand_func_q, line: cand_line_q}),
      .pop_i      (mtt_pop),
      .pop_data_o (mtt_head),
      .empty_o    (mtt_empty),
      .full_o     (mtt_full),
      .count_o    (mtt_count)
  );

  // MTT issue. A prefetch is offered only after a cycle in which nobody else
  // asked for MTT, because MTT must take a client request every cycle at its
  // target load. Once offered it stays valid until granted.
  logic busy_q;
  logic offered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      offered_q <= 1'b0;
    end else begin
      busy_q    <= mtt_busy_i;
      offered_q <= mtt_req_valid_o && !mtt_req_ready_i;
    end
  end

  // MTT request from the queue head
  assign mtt_req_valid_o = rst_ni && !mtt_empty && (!busy_q || offered_q);

  always_comb begin
    mtt_req_o       = '0;
    mtt_req_o.func  = mtt_head.func;
    mtt_req_o.op    = OP_PREFETCH;
    mtt_req_o.index = {mtt_head.line, OffsetBits'(0)};
  end

  // Drops for the event counters
  assign hint_drop_o = hint_drop;
  assign mtt_drop_o  = mtt_drop;

  // Queue, handshake and reset checks
`ifndef SYNTHESIS
  a_db_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !db_ready_o);
  a_requests_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !qpc_req_valid_o && !mtt_req_valid_o);
  a_db_ready_out_of_reset :
  assert property (@(posedge clk_i) rst_ni |-> db_ready_o);
  a_hint_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hint_count <= HintCountBits'(HintDepth));
  a_mtt_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mtt_count <= MttCountBits'(MttDepth));
  a_hint_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hint_push |-> !hint_full);
  a_mtt_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mtt_push |-> !mtt_full);
  a_hint_drop_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hint_drop |-> hint_count == HintCountBits'(HintDepth) && !hint_push);
  a_mtt_drop_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mtt_drop |-> mtt_count == MttCountBits'(MttDepth) && !mtt_push);
  a_qpc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      qpc_req_valid_o && !qpc_req_ready_i |=> qpc_req_valid_o && $stable(
      qpc_req_o
  ));
  a_mtt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mtt_req_valid_o && !mtt_req_ready_i |=> mtt_req_valid_o && $stable(
      mtt_req_o
  ));
  a_qpc_is_prefetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      qpc_req_valid_o |-> qpc_req_o.op == OP_PREFETCH && qpc_req_o.tag == '0
      && qpc_req_o.mask == '0 && qpc_req_o.data == '0);
  a_mtt_is_prefetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mtt_req_valid_o |-> mtt_req_o.op == OP_PREFETCH && mtt_req_o.tag == '0
      && mtt_req_o.mask == '0 && mtt_req_o.data == '0 && mtt_req_o.index[OffsetBits-1:0] == '0);
  a_mtt_next_line_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trigger |-> next_line > seen_line_q);

  // Every line appears in the stream table at most once
  for (genvar i = 0; i < StreamLines; i++) begin : g_stream_distinct
    for (genvar j = i + 1; j < StreamLines; j++) begin : g_pair
      a_stream_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(stream_valid_q[i] && stream_valid_q[j] && stream_line_q[i] == stream_line_q[j]));
    end
  end

  // Valid entries sit at the front of the table
  for (genvar i = 1; i < StreamLines; i++) begin : g_stream_packed
    a_stream_packed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stream_valid_q[i] |-> stream_valid_q[i-1]);
  end
`endif

endmodule
