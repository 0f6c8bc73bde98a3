// Requests that found no PID or write-back slot, replayed from the head in order.
// Control words stay in flops for the line compare at S3, and the line data and
// mask sit in a RAM that is always reading the head slot. Only the head is
// replayed, one at a time, and it leaves only when its replay resolves without
// being sent back, so two requests to one line never swap. The S3 push and
// resolve are registered here and take effect a cycle later, and the lookup
// counts a registered push so that the request right behind it sees it. A
// claimed entry (a miss that took its way at S3 and lacked only a PID) is
// never replayed: at the head it binds a PID and leaves without the pipeline.
module sb_retry_queue
  import sb_pkg::*;
#(
    parameter cfg_t CFG = CfgQpc,
    localparam int unsigned WayBits = $clog2(CFG.ways),
    localparam int unsigned LineBits = CFG.line_bytes * 8,
    localparam int unsigned LineBytes = CFG.line_bytes,
    localparam int unsigned LineIdxBits = IndexWidth - $clog2(CFG.line_bytes / CFG.entry_bytes)
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Request at S3 that may be pushed, written to the free slot
    input logic                 stage_valid_i,
    input logic                 push_valid_i,
    input logic                 push_claim_i,
    input logic [  WayBits-1:0] push_way_i,
    input ctl_t                 push_ctl_i,
    input logic [ LineBits-1:0] push_data_i,
    input logic [LineBytes-1:0] push_mask_i,

    // Line compare at S3
    input  logic [LineIdxBits-1:0] lookup_line_i,
    output logic                   lookup_hit_o,

    // Replay of the head
    output logic                 replay_valid_o,
    input  logic                 replay_ready_i,
    output ctl_t                 replay_ctl_o,
    output logic [ LineBits-1:0] replay_data_o,
    output logic [LineBytes-1:0] replay_mask_o,

    // Bind of a claimed head, taken when S3 issues no command
    output logic               bind_valid_o,
    input  logic               bind_ready_i,
    output ctl_t               bind_ctl_o,
    output logic [WayBits-1:0] bind_way_o,

    // Outcome of the replay at its S3
    input logic resolve_valid_i,
    input logic resolve_keep_i,
    input logic resolve_wb_i,

    // Resources the replay may need
    input logic pid_avail_i,
    input logic wb_free_i,

    output logic [$clog2(CFG.retry_depth+1)-1:0] free_o
);

  localparam int unsigned Depth = CFG.retry_depth;
  localparam int unsigned OffsetBits = $clog2(CFG.line_bytes / CFG.entry_bytes);
  localparam int unsigned QueueBits = $clog2(Depth);
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned PayloadBits = LineBits + LineBytes;

  typedef struct packed {
    logic [LineBytes-1:0] mask;
    logic [LineBits-1:0]  data;
  } payload_t;

  ctl_t                     ctl_q          [Depth];
  logic     [    Depth-1:0] valid_q;
  logic     [QueueBits-1:0] head_q;
  logic     [QueueBits-1:0] head_d;
  logic     [QueueBits-1:0] tail_q;
  logic     [QueueBits-1:0] write_slot_q;
  logic     [CountBits-1:0] count_q;
  logic     [CountBits-1:0] count_d;
  logic                     in_flight_q;
  logic                     head_ready_q;
  logic                     head_wb_q;
  logic                     push_q;
  logic                     resolve_q;
  logic                     resolve_keep_q;
  logic                     resolve_wb_q;
  logic                     bind_take;
  logic                     bind_q;
  logic     [    Depth-1:0] claimed_q;
  logic     [  WayBits-1:0] way_q          [Depth];
  logic                     pop;
  logic                     room;
  logic                     stage_write;
  logic     [    Depth-1:0] pending;
  logic     [    Depth-1:0] leaving;
  payload_t                 push_payload;
  payload_t                 head_payload;

  function automatic logic [QueueBits-1:0] next_slot(logic [QueueBits-1:0] slot);
    return (slot == QueueBits'(Depth - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Registered push and resolve
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q         <= 1'b0;
      resolve_q      <= 1'b0;
      resolve_keep_q <= 1'b0;
      resolve_wb_q   <= 1'b0;
      bind_q         <= 1'b0;
    end else begin
      push_q         <= push_valid_i;
      resolve_q      <= resolve_valid_i;
      resolve_keep_q <= resolve_keep_i;
      resolve_wb_q   <= resolve_wb_i;
      bind_q         <= bind_take;
    end
  end

  // A bind leaves at the edge after its command, like a resolved replay, so
  // the CAM entry and the queue entry overlap and the line is never unmatched
  assign pop     = (resolve_q && !resolve_keep_q) || bind_q;
  assign head_d  = pop ? next_slot(head_q) : head_q;
  assign count_d = count_q + CountBits'(push_q) - CountBits'(pop);

  // The request at S3 is written to the slot behind the registered push
  // before its outcome is known. That slot is free, or is the head leaving at
  // this edge, unless the queue is full, and the front end grants nothing that
  // could push into a full queue. The slot and the full flag are kept in
  // registers so that the write enables hang off flops alone.
  logic write_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
      write_full_q <= 1'b0;
    end else begin
      if (push_valid_i) write_slot_q <= next_slot(write_slot_q);
      write_full_q <= (count_d == CountBits'(Depth)) ||
          (push_valid_i && count_d == CountBits'(Depth - 1));
    end
  end

  assign room        = !write_full_q || pop;
  assign stage_write = stage_valid_i && room;

  // Pointers, valid bits and replay state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      in_flight_q  <= 1'b0;
      head_ready_q <= 1'b0;
      head_wb_q    <= 1'b0;
    end else begin
      if (push_q) tail_q <= next_slot(tail_q);
      head_q  <= head_d;
      count_q <= count_d;

      if (pop) valid_q[head_q] <= 1'b0;
      if (push_q) valid_q[tail_q] <= 1'b1;

      if (resolve_q) begin
        in_flight_q <= 1'b0;
      end else if (replay_valid_o && replay_ready_i) begin
        in_flight_q <= 1'b1;
      end

      // A head sent back for want of a write-back slot waits for one. Other
      // heads need only a PID, so slots that never free stop only them.
      if (resolve_q) head_wb_q <= resolve_keep_q && resolve_wb_q;

      // The RAM returns undefined data when its read meets a write to the same
      // slot, so the head is offered only after a read that saw no write.
      head_ready_q <= count_d != '0 && !(stage_write && write_slot_q == head_d);
    end
  end

  // Control words
  always_ff @(posedge clk_i) begin
    if (stage_write) begin
      ctl_q[write_slot_q] <= push_ctl_i;
      way_q[write_slot_q] <= push_way_i;
    end
  end

  // Claim flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= '0;
    end else if (stage_write) begin
      claimed_q[write_slot_q] <= push_claim_i;
    end
  end

  // Line data and mask
  assign push_payload.mask = push_mask_i;
  assign push_payload.data = push_data_i;

  sb_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(PayloadBits)
  ) u_payload_ram (
      .clk_i    (clk_i),
      .wr_en_i  (stage_write),
      .wr_addr_i(write_slot_q),
      .wr_data_i(push_payload),
      .rd_en_i  (1'b1),
      .rd_addr_i(head_d),
      .rd_data_o(head_payload)
  );

  // Line compare for new requests, with the registered push counted and a
  // head that has just left not
  always_comb begin
    pending = '0;
    leaving = '0;
    if (push_q) pending[tail_q] = 1'b1;
    if (pop) leaving[head_q] = 1'b1;
  end

  always_comb begin
    lookup_hit_o = 1'b0;
    for (int slot = 0; slot < Depth; slot++) begin
      if ((valid_q[slot] || pending[slot]) && !leaving[slot] &&
          ctl_q[slot].index[IndexWidth-1:OffsetBits] == lookup_line_i)
        lookup_hit_o = 1'b1;
    end
  end

  // Head replay
  always_comb begin
    replay_ctl_o        = ctl_q[head_q];
    replay_ctl_o.replay = 1'b1;
  end

  assign replay_valid_o = count_q != '0 && head_ready_q && !in_flight_q && pid_avail_i
      && (!head_wb_q || wb_free_i) && !claimed_q[head_q];
  assign replay_data_o = head_payload.data;
  assign replay_mask_o = head_payload.mask;

  // Bind of a claimed head. A bind leaving at this edge holds off the next.
  assign bind_valid_o   = count_q != '0 && head_ready_q && !in_flight_q && pid_avail_i
      && claimed_q[head_q] && !bind_q;
  assign bind_take = bind_valid_o && bind_ready_i;
  assign bind_ctl_o = ctl_q[head_q];
  assign bind_way_o = way_q[head_q];

  // The free count already counts the registered push and resolve
  assign free_o = CountBits'(Depth) - count_d;

  // Queue checks
`ifndef SYNTHESIS
  a_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> stage_write);
  a_write_slot_behind_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_slot_q == (push_q ? next_slot(
      tail_q
  ) : tail_q));
  a_resolve_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resolve_valid_i |-> in_flight_q);
  a_one_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q |-> !replay_valid_o);
  a_replay_has_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_valid_o |-> valid_q[head_q]);
  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(valid_q) == 32'(count_q));
  a_replay_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_valid_o && !replay_ready_i |=> replay_valid_o || !pid_avail_i || !wb_free_i);
  a_claim_never_replayed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_valid_o |-> !claimed_q[head_q]);
  a_bind_not_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bind_take |-> !in_flight_q && !resolve_q && valid_q[head_q]);
  a_claim_is_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_claim_i |-> push_valid_i);
  a_wb_only_when_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resolve_wb_i |-> resolve_keep_i);
`endif

endmodule
