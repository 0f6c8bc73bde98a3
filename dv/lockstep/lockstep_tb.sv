// Lockstep run of two revisions of one engine on the same random port traffic

// The build defines LS_NEW and LS_OLD (the two engine modules), LS_CFG (the
// configuration of the new one), LS_REQ, LS_RSP and LS_MTT for the MTT engine.
module lockstep_tb
  import sb_pkg::*;
();

  localparam cfg_t Cfg = `LS_CFG;
  localparam int unsigned SetBits = $clog2(Cfg.sets);
  localparam int unsigned WayBits = $clog2(Cfg.ways);
  localparam int unsigned LineBeats = Cfg.line_bytes / 64;
`ifdef LS_MTT
  localparam int unsigned OffsetBits = 3;
  localparam bit Locks = 1'b0;
`else
  localparam int unsigned OffsetBits = 0;
  localparam bit Locks = 1'b1;
`endif
  localparam int unsigned ReqBits = $bits(`LS_REQ);
  localparam int unsigned RspBits = $bits(`LS_RSP);
  localparam int unsigned UsedSets = 4;
  localparam int unsigned TagsPerSet = 6;
  localparam int unsigned PhaseCycles = 2000;

  typedef `LS_REQ req_t;
  typedef `LS_RSP rsp_t;

  // Clock, seed and run length
  logic clk = 1'b0;
  always #5 clk = ~clk;

  longint unsigned seed = 1;
  longint unsigned max_cycles = 10000;
  bit trace = 1'b0;
  longint unsigned cycle = 0;
  bit [63:0] rng;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", max_cycles));
    trace = $test$plusargs("trace");
    rng = 64'h9e37_79b9_7f4a_7c15 ^ (seed * 64'hbf58_476d_1ce4_e5b9);
    if (rng == 0) rng = 1;
  end

  function automatic bit [31:0] rnd();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng[63:32];
  endfunction

  function automatic int unsigned below(int unsigned n);
    return (n == 0) ? 0 : rnd() % n;
  endfunction

  // Chance of p in 1024
  function automatic bit chance(int unsigned p);
    return (rnd() & 32'h3ff) < p;
  endfunction

  function automatic logic [ReqBits-1:0] random_bits();
    logic [ReqBits-1:0] v;
    for (int i = 0; i + 32 <= ReqBits; i += 32) v[i+:32] = rnd();
    for (int i = (ReqBits / 32) * 32; i < ReqBits; i++) begin
      bit [31:0] x = rnd();
      v[i] = x[0];
    end
    return v;
  endfunction

  // Inputs, shared by both engines
  logic rst_ni;
  logic [NumRequesters-1:0] req_valid;
  req_t [NumRequesters-1:0] req;
  logic [NumRequesters-1:0] rsp_ready;
  logic [NumClients-1:0] unlock_valid;
  req_t [NumClients-1:0] unlock;
  logic ar_ready, r_valid, aw_ready, w_ready, b_valid;
  logic [PidWidth-1:0] r_pid, b_slot;
  logic [AxiDataWidth-1:0] r_data;
  logic [AxiRespWidth-1:0] r_resp, b_resp;
  logic [AxiAddrWidth-1:0] table_base;
  logic [31:0] table_size;
  logic [NumRequesters-1:0][WeightWidth-1:0] weight;
  logic [7:0] pid_reserve;
  logic [15:0] scrub_interval;
  logic [NumFunctions-1:0][Cfg.ways-1:0] way_mask;

  // Outputs of each engine
  `define LS_OUTPUTS(p) \
    logic [NumRequesters-1:0] p``req_ready; \
    logic [NumRequesters-1:0] p``rsp_valid; \
    logic [NumRequesters-1:0][RspBits-1:0] p``rsp; \
    logic [NumClients-1:0] p``unlock_ready; \
    logic p``ar_valid; \
    logic [AxiAddrWidth-1:0] p``ar_addr; \
    logic [PidWidth-1:0] p``ar_pid; \
    logic p``aw_valid; \
    logic [AxiAddrWidth-1:0] p``aw_addr; \
    logic [PidWidth-1:0] p``aw_slot; \
    logic p``w_valid; \
    logic [AxiDataWidth-1:0] p``w_data; \
    logic p``w_last; \
    logic [NumErrSources-1:0] p``err_valid; \
    logic [NumErrSources-1:0][2:0] p``err_kind; \
    logic [NumErrSources-1:0][IndexWidth-1:0] p``err_index; \
    logic p``maint_rsp_valid; \
    logic p``maint_rsp_again; \
    logic [IndexWidth-1:0] p``maint_rsp_index; \
    logic p``maint_wb_busy; \
    logic p``maint_wb_err; \
    logic [NumCounters-1:0][CountIncBits-1:0] p``count; \
    logic p``func_hit_valid; \
    logic [FuncWidth-1:0] p``func_hit_func;

  `LS_OUTPUTS(n_)
  `LS_OUTPUTS(o_)

  `define LS_PORTS(p) \
      .clk_i(clk), .rst_ni(rst_ni), \
      .req_valid_i(req_valid), .req_ready_o(p``req_ready), .req_i(req), \
      .rsp_valid_o(p``rsp_valid), .rsp_ready_i(rsp_ready), .rsp_o(p``rsp), \
      .unlock_valid_i(unlock_valid), .unlock_ready_o(p``unlock_ready), .unlock_i(unlock), \
      .ar_valid_o(p``ar_valid), .ar_ready_i(ar_ready), .ar_addr_o(p``ar_addr), .ar_pid_o(p``ar_pid), \
      .r_valid_i(r_valid), .r_pid_i(r_pid), .r_data_i(r_data), .r_resp_i(r_resp), \
      .aw_valid_o(p``aw_valid), .aw_ready_i(aw_ready), .aw_addr_o(p``aw_addr), .aw_slot_o(p``aw_slot), \
      .w_valid_o(p``w_valid), .w_ready_i(w_ready), .w_data_o(p``w_data), .w_last_o(p``w_last), \
      .b_valid_i(b_valid), .b_slot_i(b_slot), .b_resp_i(b_resp), \
      .table_base_i(table_base), .table_size_i(table_size), .weight_i(weight), \
      .pid_reserve_i(pid_reserve), .err_valid_o(p``err_valid), .err_kind_o(p``err_kind), \
      .err_index_o(p``err_index), .maint_rsp_valid_o(p``maint_rsp_valid), \
      .maint_rsp_again_o(p``maint_rsp_again), .maint_rsp_index_o(p``maint_rsp_index), \
      .maint_wb_busy_o(p``maint_wb_busy), .maint_wb_err_o(p``maint_wb_err), \
      .scrub_interval_i(scrub_interval), .count_o(p``count), .way_mask_i(way_mask), \
      .func_hit_valid_o(p``func_hit_valid), .func_hit_func_o(p``func_hit_func)

  `LS_NEW u_new (`LS_PORTS(n_));
  `LS_OLD u_old (`LS_PORTS(o_));

  // Port comparison
  // Every output is compared in every cycle, payloads included, whatever
  // their valid says.
  int unsigned mismatches = 0;

  `define LS_CHECK(name) \
    if (n_``name !== o_``name) begin \
      mismatches++; \
      $display("LOCKSTEP MISMATCH cycle %0d port %s", cycle, `"name`"); \
      $display("  old (expected) %h", o_``name); \
      $display("  new (seen)     %h", n_``name); \
    end

  task automatic compare_ports();
    `LS_CHECK(req_ready)
    `LS_CHECK(rsp_valid)
    for (int c = 0; c < NumRequesters; c++)
      if (n_rsp[c] !== o_rsp[c]) begin
        mismatches++;
        $display("LOCKSTEP MISMATCH cycle %0d port rsp_o[%0d] (rsp_valid %b)", cycle, c, o_rsp_valid[c]);
        $display("  old (expected) tag %h status %0d data %h", o_rsp[c][RspBits-1-:8], o_rsp[c][RspBits-9-:4], o_rsp[c][RspBits-13:0]);
        $display("  new (seen)     tag %h status %0d data %h", n_rsp[c][RspBits-1-:8], n_rsp[c][RspBits-9-:4], n_rsp[c][RspBits-13:0]);
      end
    `LS_CHECK(unlock_ready)
    `LS_CHECK(ar_valid)
    `LS_CHECK(ar_addr)
    `LS_CHECK(ar_pid)
    `LS_CHECK(aw_valid)
    `LS_CHECK(aw_addr)
    `LS_CHECK(aw_slot)
    `LS_CHECK(w_valid)
    `LS_CHECK(w_data)
    `LS_CHECK(w_last)
    `LS_CHECK(err_valid)
    `LS_CHECK(err_kind)
    `LS_CHECK(err_index)
    `LS_CHECK(maint_rsp_valid)
    `LS_CHECK(maint_rsp_again)
    `LS_CHECK(maint_rsp_index)
    `LS_CHECK(maint_wb_busy)
    `LS_CHECK(maint_wb_err)
    `LS_CHECK(count)
    `LS_CHECK(func_hit_valid)
    `LS_CHECK(func_hit_func)
  endtask

  // Address plan
  // Four sets of the cache with six lines each, so that hits, misses,
  // evictions and parked misses all occur. Locks go to the first two sets
  // only, and invalidates and flushes to the other two, because the driver
  // must not invalidate a QPC line that may be locked.
  logic [SetBits-1:0] sets [UsedSets];
  logic [IndexWidth-1:0] line_limit;

  function automatic logic [IndexWidth-1:0] line_of(int unsigned set_pick, int unsigned tag);
    return IndexWidth'((tag << SetBits) | sets[set_pick]);
  endfunction

  function automatic logic [IndexWidth-1:0] index_of(logic [IndexWidth-1:0] line);
    return (line << OffsetBits) | IndexWidth'(below(1 << OffsetBits));
  endfunction

  function automatic logic [IndexWidth-1:0] any_index(bit lock_sets_only);
    int unsigned set_pick = lock_sets_only ? below(2) : below(UsedSets);
    if (chance(20)) return index_of(line_of(set_pick, TagsPerSet + below(2)));
    return index_of(line_of(set_pick, below(TagsPerSet)));
  endfunction

  // Traffic rates of the current phase, in 1024ths
  int unsigned p_new, p_rsp_ready, p_ar, p_aw, p_w, p_r, p_b, p_maint, p_prefetch;
  int unsigned latency_max, r_err, b_err;

  task automatic new_phase();
    p_new = 20 + below(600);
    p_rsp_ready = chance(200) ? 60 + below(100) : 400 + below(625);
    p_ar = 200 + below(825);
    p_aw = 200 + below(825);
    p_w = 200 + below(825);
    p_r = 300 + below(725);
    p_b = 300 + below(725);
    p_maint = below(60);
    p_prefetch = below(200);
    latency_max = chance(300) ? 60 + below(200) : 4 + below(30);
  endtask

  // Client state
  bit tag_busy [NumRequesters][256];
  logic [3:0] tag_op [NumRequesters][256];
  logic [IndexWidth-1:0] tag_index [NumRequesters][256];
  bit lock_owned [NumClients];
  logic [IndexWidth-1:0] lock_index [NumClients];
  longint unsigned unlock_due [NumClients];
  int unsigned lock_reads_out [NumClients];

  function automatic logic [7:0] take_tag(int unsigned r);
    int unsigned start = below(256);
    for (int i = 0; i < 256; i++) begin
      int unsigned t = (start + i) % 256;
      if (!tag_busy[r][t]) begin
        tag_busy[r][t] = 1'b1;
        return 8'(t);
      end
    end
    return 8'(start);
  endfunction

  function automatic req_t client_request(int unsigned c, logic [3:0] op, logic [IndexWidth-1:0] index);
    req_t r;
    logic [7:0] t = take_tag(c);
    r = req_t'(random_bits());
    r.func = FuncWidth'(below(4));
    r.op = op_e'(op);
    r.index = index;
    r.tag = t;
    case (below(4))
      0: r.mask = '1;
      1: r.mask = '0;
      default: ;
    endcase
    return r;
  endfunction

  // Maintenance driver state
  typedef struct packed {
    logic [3:0] op;
    logic [IndexWidth-1:0] index;
  } maint_t;
  maint_t maint_again [$];
  maint_t maint_errors [$];
  maint_t maint_flight [$];

  function automatic maint_t maint_pick();
    maint_t m;
    logic [WayBits-1:0] way = WayBits'(below(Cfg.ways));
    int unsigned set_pick;
    case (below(Locks ? 4 : 3))
      0: begin
        m.op = OP_INVALIDATE;
        m.index = index_of(line_of(Locks ? 2 + below(2) : below(UsedSets), below(TagsPerSet)));
      end
      1: begin
        set_pick = below(UsedSets);
        m.op = OP_WRITEBACK;
        m.index = IndexWidth'({way, sets[set_pick]}) << OffsetBits;
      end
      2: begin
        set_pick = Locks ? 2 + below(2) : below(UsedSets);
        m.op = OP_FLUSH;
        m.index = IndexWidth'({way, sets[set_pick]}) << OffsetBits;
      end
      default: begin
        m.op = OP_FORCE_UNLOCK;
        m.index = line_of(below(2), below(TagsPerSet));
      end
    endcase
    return m;
  endfunction

  // Host memory
  typedef struct packed {
    logic [PidWidth-1:0] pid;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0] beat;
    logic [63:0] due;
  } fill_t;
  typedef struct packed {
    logic [PidWidth-1:0] slot;
    logic [AxiAddrWidth-1:0] addr;
  } write_t;
  typedef struct packed {
    logic [PidWidth-1:0] slot;
    logic [AxiRespWidth-1:0] resp;
    logic [63:0] due;
  } bresp_t;
  fill_t fills [$];
  write_t writes [$];
  logic [AxiDataWidth-1:0] wbeats [$];
  bit wlasts [$];
  bresp_t bresps [$];
  logic [AxiDataWidth-1:0] memory [logic [AxiAddrWidth-1:0]];

  function automatic logic [AxiDataWidth-1:0] host_beat(logic [AxiAddrWidth-1:0] addr);
    if (memory.exists(addr)) return memory[addr];
    return {16{addr[31:0] ^ 32'h5bd1_e995}};
  endfunction

  function automatic int unsigned latency();
    return 1 + below(latency_max);
  endfunction

  // Activity counts
  longint unsigned n_port_grants, n_unlock_grants, n_grant_cycles, n_replay_wake;
  longint unsigned n_force_flight, n_force_locked, n_force_clear, n_force_granted;
  longint unsigned n_installs, n_install_s2_set, n_bank_s4, n_bank_s4_multi;
  longint unsigned n_fills, n_writebacks, n_resets, n_maint_again;
  longint unsigned n_status [8];
  longint unsigned n_hits, n_misses, n_merges, n_evictions, n_lock_ok;
  logic s2_valid_q;
  logic [SetBits-1:0] s2_set_q;
  logic [Cfg.ways-1:0] bank_rd_q;
  longint unsigned reset_at;

  // Counting taps of the new engine, never compared
  wire tap_grant = u_new.u_cache.u_frontend.grant_valid_o;
  wire tap_s1_valid = u_new.u_cache.u_tag_pipe.tag_rd_en_o;
  wire [SetBits-1:0] tap_s1_set = u_new.u_cache.u_tag_pipe.tag_rd_set_o;
  wire tap_install = u_new.u_cache.u_tag_pipe.inst_valid_i && u_new.u_cache.u_tag_pipe.inst_ready_o;
  wire [SetBits-1:0] tap_install_set = u_new.u_cache.u_tag_pipe.inst_line_i[SetBits-1:0];
  wire [Cfg.ways-1:0] tap_bank_rd = u_new.u_cache.u_tag_pipe.bank_rd_o;
  wire tap_force_clear = u_new.u_cache.u_tag_pipe.lock_force_clear_o;

  function automatic bit line_locked(logic [IndexWidth-1:0] index);
    for (int c = 0; c < NumClients; c++)
      if (lock_owned[c] && lock_index[c] == index) return 1'b1;
    return 1'b0;
  endfunction

  task automatic clear_traffic();
    req_valid <= '0;
    unlock_valid <= '0;
    r_valid <= 1'b0;
    b_valid <= 1'b0;
    for (int r = 0; r < NumRequesters; r++)
      for (int t = 0; t < 256; t++) tag_busy[r][t] = 1'b0;
    for (int c = 0; c < NumClients; c++) begin
      lock_owned[c] = 1'b0;
      lock_reads_out[c] = 0;
    end
    maint_again.delete();
    maint_errors.delete();
    maint_flight.delete();
    fills.delete();
    writes.delete();
    wbeats.delete();
    wlasts.delete();
    bresps.delete();
  endtask

  // Configuration of the run
  initial begin
    #1;
    for (int s = 0; s < UsedSets; s++) begin
      bit fresh;
      do begin
        sets[s] = SetBits'(below(Cfg.sets));
        fresh = 1'b1;
        for (int k = 0; k < s; k++) if (sets[k] == sets[s]) fresh = 1'b0;
      end while (!fresh);
    end
    line_limit = IndexWidth'(TagsPerSet << SetBits);
    table_base = 64'h0000_0040_0000_0000;
    table_size = 32'(line_limit << OffsetBits);
    for (int r = 0; r < NumRequesters; r++) weight[r] = WeightWidth'(1 + below(15));
    pid_reserve = 8'(below(3));
    scrub_interval = chance(512) ? 16'(8 + below(200)) : 16'd0;
    for (int f = 0; f < NumFunctions; f++) way_mask[f] = '1;
    for (int f = 0; f < 4; f++) way_mask[f] = Cfg.ways'(1 + below((1 << Cfg.ways) - 1));
    r_err = chance(600) ? 2 + below(6) : 0;
    b_err = chance(600) ? 2 + below(8) : 0;
    new_phase();
    reset_at = 20000 + below(40000);
    rst_ni = 1'b0;
    req_valid = '0;
    req = '0;
    unlock_valid = '0;
    unlock = '0;
    rsp_ready = '0;
    ar_ready = 1'b0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    r_valid = 1'b0;
    r_pid = '0;
    r_data = '0;
    r_resp = '0;
    b_valid = 1'b0;
    b_slot = '0;
    b_resp = '0;
    $display("lockstep: seed %0d, %0d cycles, sets %0d %0d %0d %0d, scrub %0d, reserve %0d, host errors r %0d b %0d",
             seed, max_cycles, sets[0], sets[1], sets[2], sets[3], scrub_interval, pid_reserve, r_err, b_err);
  end

  always @(posedge clk) begin
    cycle++;
    compare_ports();
    if (mismatches != 0) begin
      $display("LOCKSTEP FAIL seed %0d at cycle %0d, %0d differing ports", seed, cycle, mismatches);
      $finish;
    end

    if (rst_ni) begin
      // Handshakes of this cycle, seen on the reference engine
      for (int r = 0; r < NumRequesters; r++)
        if (req_valid[r] && o_req_ready[r]) begin
          if (trace) $display("%0d grant r%0d op %0d index %h tag %h", cycle, r, req[r].op, req[r].index, req[r].tag);
          if (r == ReqMaint) begin
            maint_flight.push_back('{op: req[r].op, index: req[r].index});
            if (req[r].op == OP_FORCE_UNLOCK) n_force_granted++;
          end else if (r != ReqPrefetch) begin
            tag_busy[r][req[r].tag] = 1'b1;
            tag_op[r][req[r].tag] = req[r].op;
            tag_index[r][req[r].tag] = req[r].index;
            if (r < NumClients && req[r].op == OP_READ_LOCK) lock_reads_out[r]++;
          end
          n_port_grants++;
          req_valid[r] <= 1'b0;
        end
      for (int c = 0; c < NumClients; c++)
        if (unlock_valid[c] && o_unlock_ready[c]) begin
          if (trace) $display("%0d unlock c%0d index %h tag %h", cycle, c, unlock[c].index, unlock[c].tag);
          tag_busy[c][unlock[c].tag] = 1'b1;
          tag_op[c][unlock[c].tag] = unlock[c].op;
          tag_index[c][unlock[c].tag] = unlock[c].index;
          lock_owned[c] = 1'b0;
          n_unlock_grants++;
          unlock_valid[c] <= 1'b0;
        end
      for (int r = 0; r < NumRequesters; r++)
        if (o_rsp_valid[r] && rsp_ready[r]) begin
          automatic logic [7:0] t = o_rsp[r][RspBits-1-:8];
          automatic logic [3:0] status = o_rsp[r][RspBits-9-:4];
          if (trace) $display("%0d response r%0d tag %h status %0d", cycle, r, t, status);
          n_status[status[2:0]]++;
          if (r < NumClients && tag_busy[r][t] && tag_op[r][t] == OP_READ_LOCK) begin
            if (lock_reads_out[r] != 0) lock_reads_out[r]--;
            if (status == ST_OK) begin
              lock_owned[r] = 1'b1;
              lock_index[r] = tag_index[r][t];
              unlock_due[r] = cycle + 1 + below(chance(100) ? 200 : 40);
              n_lock_ok++;
            end
          end
          tag_busy[r][t] = 1'b0;
        end
      if (o_maint_rsp_valid) begin
        automatic maint_t m = maint_flight.size() != 0 ? maint_flight.pop_front() : '0;
        if (o_maint_rsp_again) begin
          maint_again.push_back(m);
          n_maint_again++;
        end
      end
      for (int e = 0; e < NumErrSources; e++)
        if (o_err_valid[e] && e == ErrSourceWriteBack && maint_errors.size() < 8)
          maint_errors.push_back('{op: OP_INVALIDATE, index: o_err_index[e]});

      // Host side
      if (o_ar_valid && ar_ready) begin
        fills.push_back('{pid: o_ar_pid, addr: o_ar_addr, beat: 0, due: cycle + latency()});
        n_fills++;
      end
      if (o_aw_valid && aw_ready) begin
        writes.push_back('{slot: o_aw_slot, addr: o_aw_addr});
        n_writebacks++;
      end
      if (o_w_valid && w_ready) begin
        wbeats.push_back(o_w_data);
        wlasts.push_back(o_w_last);
      end
      if (writes.size() != 0) begin
        automatic int last = -1;
        foreach (wlasts[i]) if (last < 0 && wlasts[i]) last = i;
        if (last >= 0) begin
          automatic write_t w = writes.pop_front();
          for (int i = 0; i <= last; i++) begin
            memory[w.addr + AxiAddrWidth'(64 * i)] = wbeats.pop_front();
            void'(wlasts.pop_front());
          end
          bresps.push_back('{slot: w.slot, resp: chance(b_err) ? AxiRespSlvErr : AxiRespOkay,
                             due: cycle + latency()});
        end
      end

      // Counts
      if (tap_grant) n_grant_cycles++;
      if (tap_install) begin
        n_installs++;
        if (s2_valid_q && s2_set_q == tap_install_set) n_install_s2_set++;
      end
      if (|bank_rd_q) n_bank_s4++;
      if ($countones(bank_rd_q) > 1) n_bank_s4_multi++;
      if (tap_force_clear) n_force_clear++;
      foreach (maint_flight[i])
        if (maint_flight[i].op == OP_FORCE_UNLOCK) begin
          n_force_flight++;
          if (line_locked(maint_flight[i].index)) n_force_locked++;
          break;
        end
      n_hits += o_count[CntHit];
      n_misses += o_count[CntMiss];
      n_merges += o_count[CntMerge];
      n_evictions += o_count[CntEviction];
    end
    s2_valid_q <= tap_s1_valid;
    s2_set_q <= tap_s1_set;
    bank_rd_q <= tap_bank_rd;

    // Reset, at the start and once in the middle of traffic
    if (cycle < 4 || (cycle >= reset_at && cycle < reset_at + 3)) begin
      if (rst_ni) n_resets++;
      rst_ni <= 1'b0;
      clear_traffic();
      if (cycle == reset_at + 2) reset_at += 30000 + below(60000);
    end else begin
      rst_ni <= 1'b1;
      if (cycle % PhaseCycles == 0) new_phase();
      if (cycle % 7919 == 0 && chance(300)) way_mask[below(4)] <= Cfg.ways'(1 + below((1 << Cfg.ways) - 1));

      // Clients
      for (int c = 0; c < NumClients; c++) begin
        automatic bit taken = req_valid[c] && o_req_ready[c];
        if ((!req_valid[c] || taken) && chance(p_new)) begin
          automatic int unsigned roll = below(100);
          automatic logic [3:0] op;
          automatic logic [IndexWidth-1:0] index = any_index(1'b0);
          if (roll < 45) op = OP_READ;
          else if (roll < 85) op = OP_WRITE;
          else if (roll < 97) begin
            op = OP_READ_LOCK;
            index = any_index(1'b1);
            if ((lock_owned[c] || lock_reads_out[c] != 0) && !chance(40)) op = OP_READ;
          end else op = 4'(below(16));
          req[c] <= client_request(c, op, index);
          req_valid[c] <= 1'b1;
        end
        if (unlock_valid[c] && o_unlock_ready[c]) ;
        else if (!unlock_valid[c]) begin
          if (Locks && lock_owned[c] && cycle >= unlock_due[c]) begin
            unlock[c] <= client_request(c, OP_WRITE_UNLOCK, lock_index[c]);
            unlock_valid[c] <= 1'b1;
            unlock_due[c] = '1;
          end else if (Locks && !lock_owned[c] && lock_reads_out[c] == 0 && chance(2)) begin
            unlock[c] <= client_request(c, chance(900) ? OP_WRITE_UNLOCK : OP_WRITE, any_index(1'b1));
            unlock_valid[c] <= 1'b1;
          end
        end
      end

      // Translation requester of MTT
`ifdef LS_MTT
      if ((!req_valid[ReqXlate] || o_req_ready[ReqXlate]) && chance(p_new / 2)) begin
        req[ReqXlate] <= client_request(ReqXlate, OP_READ, any_index(1'b0));
        req_valid[ReqXlate] <= 1'b1;
      end
`endif

      // Prefetcher
      if ((!req_valid[ReqPrefetch] || o_req_ready[ReqPrefetch]) && chance(p_prefetch)) begin
        automatic req_t p = client_request(ReqPrefetch, OP_PREFETCH, any_index(1'b0));
        p.mask = '0;
        req[ReqPrefetch] <= p;
        req_valid[ReqPrefetch] <= 1'b1;
      end

      // Maintenance: error records first, then the lines answered again
      if (!req_valid[ReqMaint] || o_req_ready[ReqMaint]) begin
        automatic maint_t m;
        automatic bit offer = 1'b1;
        if (maint_errors.size() != 0) m = maint_errors.pop_front();
        else if (maint_again.size() != 0 && chance(500)) m = maint_again.pop_front();
        else if (chance(p_maint)) m = maint_pick();
        else offer = 1'b0;
        if (offer) begin
          automatic req_t q = '0;
          q.op = op_e'(m.op);
          q.index = m.index;
          req[ReqMaint] <= q;
          req_valid[ReqMaint] <= 1'b1;
        end
      end

      for (int r = 0; r < NumRequesters; r++)
        rsp_ready[r] <= (r < NumClients || r == ReqXlate) ? chance(p_rsp_ready) : 1'b1;

      // Host responses
      ar_ready <= chance(p_ar);
      aw_ready <= chance(p_aw);
      w_ready <= chance(p_w);
      r_valid <= 1'b0;
      if (chance(p_r)) begin
        automatic int pick = -1;
        automatic int seen = 0;
        foreach (fills[i])
          if (fills[i].due <= cycle && seen < 4) begin
            if (pick < 0 || chance(300)) pick = i;
            seen++;
          end
        if (pick >= 0) begin
          automatic fill_t f = fills[pick];
          r_valid <= 1'b1;
          r_pid <= f.pid;
          r_data <= host_beat(f.addr + AxiAddrWidth'(64 * f.beat));
          r_resp <= chance(r_err) ? (chance(512) ? AxiRespSlvErr : AxiRespDecErr) : AxiRespOkay;
          if (32'(f.beat) + 1 == LineBeats) fills.delete(pick);
          else fills[pick].beat = f.beat + 1;
        end
      end
      b_valid <= 1'b0;
      if (bresps.size() != 0 && bresps[0].due <= cycle && chance(p_b)) begin
        automatic bresp_t b = bresps.pop_front();
        b_valid <= 1'b1;
        b_slot <= b.slot;
        b_resp <= b.resp;
      end
    end

    if (cycle >= max_cycles) begin
      $display("LOCKSTEP PASS seed %0d cycles %0d", seed, cycle);
      $display("counts port_grants %0d unlock_grants %0d grant_cycles %0d resets %0d", n_port_grants,
               n_unlock_grants, n_grant_cycles, n_resets);
      $display("counts force_granted %0d force_flight_cycles %0d force_flight_locked_cycles %0d force_clear_cycles %0d",
               n_force_granted, n_force_flight, n_force_locked, n_force_clear);
      $display("counts installs %0d install_in_s2_set %0d bank_read_s4_cycles %0d bank_read_s4_multi %0d",
               n_installs, n_install_s2_set, n_bank_s4, n_bank_s4_multi);
      $display("counts fills %0d writebacks %0d maint_again %0d lock_ok %0d hits %0d misses %0d merges %0d evictions %0d",
               n_fills, n_writebacks, n_maint_again, n_lock_ok, n_hits, n_misses, n_merges, n_evictions);
      $display("counts status ok %0d host_err %0d range_err %0d lock_err %0d poisoned %0d unsupported %0d",
               n_status[0], n_status[1], n_status[2], n_status[3], n_status[4], n_status[5]);
      $finish;
    end
  end

endmodule
