// AXI4 master shared by the five cache engines. Fetches and write-backs are
// taken round-robin into small issue queues and go out as bursts, split at
// 4 KB boundaries into pieces under one ID. R beats and B responses are routed
// back by the cache field of their ID, and a split write-back reports one B
// once all its pieces have answered.
module sb_axi_master
  import sb_pkg::*;
(
    input logic clk_i,
    // Assertions are disabled by the raw reset, and RREADY and BREADY follow it
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Fetches from the engines
    input  logic [NumCaches-1:0]                   ar_valid_i,
    output logic [NumCaches-1:0]                   ar_ready_o,
    input  logic [NumCaches-1:0][AxiAddrWidth-1:0] ar_addr_i,
    input  logic [NumCaches-1:0][    PidWidth-1:0] ar_pid_i,

    // Fill beats, never refused
    output logic [   NumCaches-1:0] r_valid_o,
    output logic [    PidWidth-1:0] r_pid_o,
    output logic [AxiDataWidth-1:0] r_data_o,
    output logic [AxiRespWidth-1:0] r_resp_o,

    // Write-backs from the engines
    input  logic [   NumCaches-1:0]                   aw_valid_i,
    output logic [   NumCaches-1:0]                   aw_ready_o,
    input  logic [   NumCaches-1:0][AxiAddrWidth-1:0] aw_addr_i,
    input  logic [   NumCaches-1:0][    PidWidth-1:0] aw_slot_i,
    input  logic [   NumCaches-1:0]                   w_valid_i,
    output logic [   NumCaches-1:0]                   w_ready_o,
    input  logic [   NumCaches-1:0][AxiDataWidth-1:0] w_data_i,
    input  logic [   NumCaches-1:0]                   w_last_i,
    output logic [   NumCaches-1:0]                   b_valid_o,
    output logic [    PidWidth-1:0]                   b_slot_o,
    output logic [AxiRespWidth-1:0]                   b_resp_o,

    // AXI4 master
    output logic [  AxiIdWidth-1:0] m_axi_awid,
    output logic [AxiAddrWidth-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [AxiDataWidth-1:0] m_axi_wdata,
    output logic [AxiStrbWidth-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [  AxiIdWidth-1:0] m_axi_bid,
    input  logic [AxiRespWidth-1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    output logic [  AxiIdWidth-1:0] m_axi_arid,
    output logic [AxiAddrWidth-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    input  logic [  AxiIdWidth-1:0] m_axi_rid,
    input  logic [AxiDataWidth-1:0] m_axi_rdata,
    input  logic [AxiRespWidth-1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready
);

  localparam int unsigned CacheIndexBits = $clog2(NumCaches);
  localparam int unsigned BeatShift = $clog2(AxiBeatBytes);
  localparam int unsigned PageShift = 12;
  localparam int unsigned PageBeats = (1 << PageShift) / AxiBeatBytes;
  localparam int unsigned LenBits = 8;
  localparam int unsigned IssueDepth = 2;
  localparam int unsigned WriteOrderDepth = 4;
  localparam logic [2:0] BeatSize = 3'(BeatShift);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int unsigned NumChannels = 2;
  localparam int unsigned ChannelRead = 0;
  localparam int unsigned ChannelWrite = 1;

  localparam cfg_t CacheCfg[NumCaches] = '{CfgQpc, CfgCqc, CfgSrqc, CfgMpt, CfgMtt};

  localparam int unsigned LineBeats[NumCaches] = '{
      CfgQpc.line_bytes / AxiBeatBytes,
      CfgCqc.line_bytes / AxiBeatBytes,
      CfgSrqc.line_bytes / AxiBeatBytes,
      CfgMpt.line_bytes / AxiBeatBytes,
      CfgMtt.line_bytes / AxiBeatBytes
  };

  // A line in flight as one or two pieces
  typedef struct packed {
    logic [AxiIdWidth-1:0]             id;
    logic [AxiAddrWidth-1:0]           addr;
    logic [AxiAddrWidth-PageShift-1:0] next_page;
    logic                              split;
    logic [LenBits-1:0]                first_len;
    logic [LenBits-1:0]                last_beat;
  } burst_t;

  typedef struct packed {
    logic [CacheIndexBits-1:0] cache;
    logic [LenBits-1:0]        first_len;
    logic [LenBits-1:0]        last_beat;
  } write_order_t;

  // Pieces of a line. A piece ends at the line's last beat or at the page end.
  function automatic burst_t make_burst(logic [AxiIdWidth-1:0] id, logic [AxiAddrWidth-1:0] addr,
                                        logic [LenBits-1:0] beats);
    logic [LenBits-1:0] page_beat;
    logic [LenBits-1:0] beats_to_page;
    burst_t burst;
    page_beat = LenBits'(addr[PageShift-1:BeatShift]);
    beats_to_page = LenBits'(PageBeats) - page_beat;
    burst.id = id;
    burst.addr = addr;
    burst.next_page = addr[AxiAddrWidth-1:PageShift] + 1'b1;
    burst.split = beats > beats_to_page;
    burst.first_len = burst.split ? beats_to_page - 1'b1 : beats - 1'b1;
    burst.last_beat = beats - 1'b1;
    return burst;
  endfunction

  // Address channels: round-robin over the caches into an issue queue
  logic   [NumChannels-1:0][NumCaches-1:0]                   chan_valid;
  logic   [NumChannels-1:0][NumCaches-1:0]                   chan_ready;
  logic   [NumChannels-1:0][NumCaches-1:0][AxiAddrWidth-1:0] chan_addr;
  logic   [NumChannels-1:0][NumCaches-1:0][    PidWidth-1:0] chan_low_id;
  logic   [NumChannels-1:0]                                  chan_out_ready;
  logic   [NumChannels-1:0]                                  chan_out_valid;
  burst_t [NumChannels-1:0]                                  chan_head;
  logic   [NumChannels-1:0]                                  chan_second_q;
  logic   [NumChannels-1:0]                                  chan_out_hold;

  assign chan_valid[ChannelRead]   = ar_valid_i;
  assign chan_addr[ChannelRead]    = ar_addr_i;
  assign chan_low_id[ChannelRead]  = ar_pid_i;
  assign chan_valid[ChannelWrite]  = aw_valid_i;
  assign chan_addr[ChannelWrite]   = aw_addr_i;
  assign chan_low_id[ChannelWrite] = aw_slot_i;
  assign ar_ready_o                = chan_ready[ChannelRead];
  assign aw_ready_o                = chan_ready[ChannelWrite];

  // The write queue for W order must have room before an AW goes out, and a
  // split write's second piece needs none. Room cannot shrink while AWVALID
  // waits, because only the AW handshake pushes that queue.
  logic write_order_full;

  assign chan_out_hold[ChannelRead]  = 1'b0;
  assign chan_out_hold[ChannelWrite] = write_order_full && !chan_second_q[ChannelWrite];

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    logic   [           NumCaches-1:0] grant;
    logic   [      CacheIndexBits-1:0] grant_index;
    logic                              grant_valid;
    logic                              queue_full;
    logic                              queue_empty;
    logic                              push;
    logic                              pop;
    logic                              piece_done;
    burst_t                            pushed;
    // Full and empty are all the issue queue needs
    // verilator lint_off UNUSEDSIGNAL
    logic   [$clog2(IssueDepth+1)-1:0] issue_count;
    // verilator lint_on UNUSEDSIGNAL

    sb_wrr_arbiter #(
        .NUM_INPUTS (NumCaches),
        .WEIGHT_BITS(1)
    ) u_arbiter (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (chan_valid[ch]),
        .weight_i     ('1),
        .enable_i     (rst_ni && !queue_full),
        .grant_o      (grant),
        .grant_index_o(grant_index),
        .grant_valid_o(grant_valid)
    );

    assign chan_ready[ch] = grant;
    assign push = grant_valid;

    // Selected request, one-hot so that no index reads past the five caches
    logic [AxiAddrWidth-1:0] selected_addr;
    logic [    PidWidth-1:0] selected_low_id;
    logic [     LenBits-1:0] selected_beats;

    always_comb begin
      selected_addr   = '0;
      selected_low_id = '0;
      selected_beats  = '0;
      for (int c = 0; c < NumCaches; c++) begin
        if (grant[c]) begin
          selected_addr |= chan_addr[ch][c];
          selected_low_id |= chan_low_id[ch][c];
          selected_beats |= LenBits'(LineBeats[c]);
        end
      end
    end

    assign pushed = make_burst({grant_index, selected_low_id}, selected_addr, selected_beats);

    sb_fifo #(
        .DEPTH (IssueDepth),
        .data_t(burst_t)
    ) u_issue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .push_i     (push),
        .push_data_i(pushed),
        .pop_i      (pop),
        .pop_data_o (chan_head[ch]),
        .empty_o    (queue_empty),
        .full_o     (queue_full),
        .count_o    (issue_count)
    );

    assign chan_out_valid[ch] = !queue_empty && !chan_out_hold[ch];
    assign piece_done = chan_out_valid[ch] && chan_out_ready[ch];
    assign pop = piece_done && (chan_second_q[ch] || !chan_head[ch].split);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chan_second_q[ch] <= 1'b0;
      end else if (piece_done) begin
        chan_second_q[ch] <= !chan_second_q[ch] && chan_head[ch].split;
      end
    end
  end

  // AR
  assign chan_out_ready[ChannelRead] = m_axi_arready;
  assign m_axi_arvalid = chan_out_valid[ChannelRead];
  assign m_axi_arid = chan_head[ChannelRead].id;
  assign m_axi_araddr  = chan_second_q[ChannelRead]
      ? {chan_head[ChannelRead].next_page, PageShift'(0)} : chan_head[ChannelRead].addr;
  assign m_axi_arlen   = chan_second_q[ChannelRead]
      ? chan_head[ChannelRead].last_beat - chan_head[ChannelRead].first_len - 1'b1
      : chan_head[ChannelRead].first_len;
  assign m_axi_arsize = BeatSize;
  assign m_axi_arburst = BurstIncr;

  // AW
  assign chan_out_ready[ChannelWrite] = m_axi_awready;
  assign m_axi_awvalid = chan_out_valid[ChannelWrite];
  assign m_axi_awid = chan_head[ChannelWrite].id;
  assign m_axi_awaddr  = chan_second_q[ChannelWrite]
      ? {chan_head[ChannelWrite].next_page, PageShift'(0)} : chan_head[ChannelWrite].addr;
  assign m_axi_awlen   = chan_second_q[ChannelWrite]
      ? chan_head[ChannelWrite].last_beat - chan_head[ChannelWrite].first_len - 1'b1
      : chan_head[ChannelWrite].first_len;
  assign m_axi_awsize = BeatSize;
  assign m_axi_awburst = BurstIncr;

  // W follows AW order
  logic                                         aw_first_piece;
  logic                                         write_order_empty;
  logic                                         write_order_pop;
  write_order_t                                 write_order_head;
  write_order_t                                 write_order_push;
  logic         [                  LenBits-1:0] w_beat_q;
  logic                                         w_handshake;
  // Full and empty are all the order queue needs
  // verilator lint_off UNUSEDSIGNAL
  logic         [$clog2(WriteOrderDepth+1)-1:0] write_order_count;
  // verilator lint_on UNUSEDSIGNAL

  assign aw_first_piece = m_axi_awvalid && m_axi_awready && !chan_second_q[ChannelWrite];

  assign write_order_push.cache = chan_head[ChannelWrite].id[AxiIdWidth-1-:CacheIndexBits];
  assign write_order_push.first_len = chan_head[ChannelWrite].first_len;
  assign write_order_push.last_beat = chan_head[ChannelWrite].last_beat;

  sb_fifo #(
      .DEPTH (WriteOrderDepth),
      .data_t(write_order_t)
  ) u_write_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (aw_first_piece),
      .push_data_i(write_order_push),
      .pop_i      (write_order_pop),
      .pop_data_o (write_order_head),
      .empty_o    (write_order_empty),
      .full_o     (write_order_full),
      .count_o    (write_order_count)
  );

  always_comb begin
    w_ready_o    = '0;
    m_axi_wvalid = 1'b0;
    m_axi_wdata  = '0;
    for (int c = 0; c < NumCaches; c++) begin
      if (write_order_head.cache == CacheIndexBits'(c)) begin
        m_axi_wdata = w_data_i[c];
        if (!write_order_empty) begin
          m_axi_wvalid = w_valid_i[c];
          w_ready_o[c] = m_axi_wready;
        end
      end
    end
  end

  assign m_axi_wstrb = '1;
  assign m_axi_wlast     = (w_beat_q == write_order_head.first_len)
      || (w_beat_q == write_order_head.last_beat);
  assign w_handshake = m_axi_wvalid && m_axi_wready;
  assign write_order_pop = w_handshake && (w_beat_q == write_order_head.last_beat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_handshake) begin
      w_beat_q <= write_order_pop ? '0 : w_beat_q + 1'b1;
    end
  end

  // R routed by cache. The beat is registered here so that the engines see
  // it from a flop, because its decode drives their line RAM, fill tracking
  // and release engine in the same cycle.
  logic [CacheIndexBits-1:0] r_cache;
  logic [     NumCaches-1:0] r_route;
  logic [     NumCaches-1:0] r_valid_q;
  logic [      PidWidth-1:0] r_pid_q;
  logic [  AxiDataWidth-1:0] r_data_q;
  logic [  AxiRespWidth-1:0] r_resp_q;

  assign m_axi_rready = rst_ni;
  assign r_cache      = m_axi_rid[AxiIdWidth-1-:CacheIndexBits];

  always_comb begin
    r_route = '0;
    if (m_axi_rvalid && m_axi_rready) r_route[r_cache] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= '0;
    end else begin
      r_valid_q <= r_route;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid) begin
      r_pid_q  <= m_axi_rid[PidWidth-1:0];
      r_data_q <= m_axi_rdata;
      r_resp_q <= m_axi_rresp;
    end
  end

  assign r_valid_o = r_valid_q;
  assign r_pid_o   = r_pid_q;
  assign r_data_o  = r_data_q;
  assign r_resp_o  = r_resp_q;

  // B routed by cache. The first B of a split write-back is held back with its
  // response, and the second one reports for the line with the first error of
  // the two.
  localparam int unsigned MaxSlots = 1 << PidWidth;

  // One row per value of the ID's cache field, so a B with a bad ID reads zero
  localparam int unsigned CacheSlots = 1 << CacheIndexBits;

  logic [    CacheSlots-1:0][MaxSlots-1:0]                   split_wait_q;
  logic [    CacheSlots-1:0][MaxSlots-1:0][AxiRespWidth-1:0] split_resp_q;
  logic [  AxiRespWidth-1:0]                                 held_resp;
  logic [CacheIndexBits-1:0]                                 b_cache;
  logic [CacheIndexBits-1:0]                                 aw_cache;
  logic [      PidWidth-1:0]                                 aw_slot;
  logic                                                      b_accept;
  logic                                                      b_absorb;

  logic [      PidWidth-1:0]                                 b_slot;
  logic [     NumCaches-1:0]                                 b_route;
  logic [     NumCaches-1:0]                                 b_valid_q;
  logic [      PidWidth-1:0]                                 b_slot_q;
  logic [  AxiRespWidth-1:0]                                 b_resp_q;

  assign m_axi_bready = rst_ni;
  assign b_cache      = m_axi_bid[AxiIdWidth-1-:CacheIndexBits];
  assign b_slot       = m_axi_bid[PidWidth-1:0];
  assign aw_cache     = m_axi_awid[AxiIdWidth-1-:CacheIndexBits];
  assign aw_slot      = m_axi_awid[PidWidth-1:0];
  assign b_accept     = m_axi_bvalid && m_axi_bready;
  assign b_absorb     = split_wait_q[b_cache][b_slot];
  assign held_resp    = split_resp_q[b_cache][b_slot];

  always_comb begin
    b_route = '0;
    if (b_accept && !b_absorb) b_route[b_cache] = 1'b1;
  end

  // B registered on its way to the engines, like R
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= '0;
    end else begin
      b_valid_q <= b_route;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_accept) begin
      b_slot_q <= b_slot;
      b_resp_q <= axi_resp_error(held_resp) ? held_resp : m_axi_bresp;
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_slot_o  = b_slot_q;
  assign b_resp_o  = b_resp_q;

  for (genvar c = 0; c < CacheSlots; c++) begin : g_split_b
    if (c < NumCaches && LineBeats[c%NumCaches] > 1) begin : g_tracked
      localparam int unsigned Slots = CacheCfg[c%NumCaches].wb_slots;

      for (genvar s = 0; s < MaxSlots; s++) begin : g_slot
        if (s < Slots) begin : g_used
          logic start;
          logic answer;

          assign start  = aw_first_piece && chan_head[ChannelWrite].split
              && aw_cache == CacheIndexBits'(c) && aw_slot == PidWidth'(s);
          assign answer = b_accept && b_cache == CacheIndexBits'(c) && b_slot == PidWidth'(s);

          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              split_wait_q[c][s] <= 1'b0;
              split_resp_q[c][s] <= AxiRespOkay;
            end else if (start) begin
              split_wait_q[c][s] <= 1'b1;
              split_resp_q[c][s] <= AxiRespOkay;
            end else if (answer) begin
              split_wait_q[c][s] <= 1'b0;
              split_resp_q[c][s] <= split_wait_q[c][s] ? m_axi_bresp : AxiRespOkay;
            end
          end
        end else begin : g_unused
          assign split_wait_q[c][s] = 1'b0;
          assign split_resp_q[c][s] = AxiRespOkay;
        end
      end
    end else begin : g_whole
      // 64-byte lines never cross a page, and the other rows are not caches
      assign split_wait_q[c] = '0;
      assign split_resp_q[c] = '0;
    end
  end

  // Channel checks
`ifndef SYNTHESIS
  localparam int unsigned NumIds = 1 << AxiIdWidth;

  // Pieces of each ID in flight, for the ID, RLAST and B checks
  logic [        1:0] read_pieces_q    [           NumIds];
  logic [LenBits-1:0] read_len_q       [           NumIds] [2];
  logic [LenBits-1:0] read_beat_q      [           NumIds];
  logic [        1:0] write_pieces_q   [           NumIds];
  logic [LenBits-1:0] write_len_q      [WriteOrderDepth*2];
  logic [        2:0] write_len_head_q;
  logic [        2:0] write_len_tail_q;
  logic [LenBits-1:0] write_beat_q;
  logic               ar_first_piece;

  logic               r_beat;
  logic               b_beat;
  logic               ar_piece;
  logic               aw_piece;
  logic [        1:0] r_pieces_next;
  logic [        1:0] ar_pieces_now;

  assign ar_first_piece = !chan_second_q[ChannelRead];
  assign r_beat = m_axi_rvalid && m_axi_rready;
  assign b_beat = m_axi_bvalid && m_axi_bready;
  assign ar_piece = m_axi_arvalid && m_axi_arready;
  assign aw_piece = m_axi_awvalid && m_axi_awready;

  // A piece that ends in this cycle frees its place before a new one of the same ID
  assign r_pieces_next = read_pieces_q[m_axi_rid] - 2'(m_axi_rlast);
  assign ar_pieces_now = (r_beat && m_axi_rid == m_axi_arid) ? r_pieces_next
                                                              : read_pieces_q[m_axi_arid];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumIds; i++) begin
        read_pieces_q[i]  <= '0;
        read_beat_q[i]    <= '0;
        write_pieces_q[i] <= '0;
      end
      write_len_head_q <= '0;
      write_len_tail_q <= '0;
      write_beat_q     <= '0;
    end else begin
      if (r_beat) begin
        if (m_axi_rlast) begin
          read_pieces_q[m_axi_rid] <= r_pieces_next;
          read_beat_q[m_axi_rid]   <= '0;
          read_len_q[m_axi_rid][0] <= read_len_q[m_axi_rid][1];
        end else begin
          read_beat_q[m_axi_rid] <= read_beat_q[m_axi_rid] + 1'b1;
        end
      end
      if (ar_piece) begin
        read_pieces_q[m_axi_arid] <= ar_pieces_now + 1'b1;
        read_len_q[m_axi_arid][(ar_pieces_now=='0)?0 : 1] <= m_axi_arlen;
      end
      if (aw_piece) begin
        write_pieces_q[m_axi_awid] <= write_pieces_q[m_axi_awid] + 1'b1
            - 2'(b_beat && m_axi_bid == m_axi_awid);
        write_len_q[write_len_tail_q] <= m_axi_awlen;
        write_len_tail_q <= write_len_tail_q + 1'b1;
      end
      if (b_beat && !(aw_piece && m_axi_bid == m_axi_awid)) begin
        write_pieces_q[m_axi_bid] <= write_pieces_q[m_axi_bid] - 1'b1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        write_beat_q <= m_axi_wlast ? '0 : write_beat_q + 1'b1;
        if (m_axi_wlast) write_len_head_q <= write_len_head_q + 1'b1;
      end
    end
  end

  // Handshake stability
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid && !m_axi_arready
      |=> m_axi_arvalid && $stable({m_axi_arid, m_axi_araddr, m_axi_arlen}));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid && !m_axi_awready
      |=> m_axi_awvalid && $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen}));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable({m_axi_wdata, m_axi_wlast}));
  a_r_never_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid |-> m_axi_rready);
  a_b_never_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_bvalid |-> m_axi_bready);

  // Pieces stay inside one 4 KB page
  a_ar_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid |-> 32'(m_axi_araddr[PageShift-1:BeatShift]) + 32'(m_axi_arlen) < PageBeats);
  a_aw_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid |-> 32'(m_axi_awaddr[PageShift-1:BeatShift]) + 32'(m_axi_awlen) < PageBeats);

  // IDs and beat counts
  a_read_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid && ar_first_piece |-> read_pieces_q[m_axi_arid] == '0);
  a_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_rvalid |-> read_pieces_q[m_axi_rid] != '0);
  a_rlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_rvalid |-> m_axi_rlast == (read_beat_q[m_axi_rid] == read_len_q[m_axi_rid][0]));
  a_write_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid && !chan_second_q[ChannelWrite] |-> write_pieces_q[m_axi_awid] == '0);
  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_bvalid |-> write_pieces_q[m_axi_bid] != '0 || (m_axi_awvalid && m_axi_awready
      && m_axi_awid == m_axi_bid));
  a_wlast_matches_awlen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid && write_len_head_q != write_len_tail_q
      |-> m_axi_wlast == (write_beat_q == write_len_q[write_len_head_q]));
  a_engine_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid
      |-> w_last_i[write_order_head.cache] == (w_beat_q == write_order_head.last_beat));

  // Engine side
  for (genvar c = 0; c < NumCaches; c++) begin : g_engine_checks
    a_fetch_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ar_valid_i[c] |-> ar_addr_i[c][BeatShift-1:0] == '0);
    a_write_back_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        aw_valid_i[c] |-> aw_addr_i[c][BeatShift-1:0] == '0);
  end
  a_pieces_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid |-> read_pieces_q[m_axi_arid] != 2'd3);
`endif

endmodule
