// Outcome of a request at S3. Every request ends in exactly one outcome,
// taken in priority order from early status down to a miss. A prefetch from
// the prefetcher never answers and never waits, so every outcome that would
// answer it or hold it somewhere drops it instead.
module sb_s3_resolve
  import sb_pkg::*;
#(
    parameter  cfg_t        CFG     = CfgQpc,
    localparam int unsigned Ways    = CFG.ways,
    localparam int unsigned WayBits = $clog2(CFG.ways)
) (
    // Only the assertions use the clock and reset
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       valid_i,
    // Only the opcode, flags and PID are needed here
    // verilator lint_off UNUSEDSIGNAL
    input  ctl_t                       ctl_i,
    // verilator lint_on UNUSEDSIGNAL
    // Tag compare with forwarding and the line states
    input  logic        [    Ways-1:0] way_match_i,
    input  line_state_e [    Ways-1:0] way_state_i,
    // Structures compared at S3
    input  logic                       cam_hit_i,
    input  logic        [PidWidth-1:0] cam_pid_i,
    // The CAM head is parked, or lost its write-back and waits to close
    // after the invalidate that freed the slot
    input  logic                       cam_parked_i,
    input  logic                       cam_lost_i,
    input  logic                       retry_hit_i,
    input  logic                       wb_hit_i,
    input  logic                       wb_poisoned_i,
    // The slot is poisoned by this cycle's S5 check only
    input  logic                       wb_poison_due_i,
    input  logic                       wb_maint_i,
    // A replay that waited in the retry queue while its line's write-back
    // failed, and whose slot the driver's invalidate has freed since
    input  logic                       lost_i,
    // Resources. The PID is one that S3 may take, which leaves the pool's
    // last for a claim's bind.
    input  logic                       pid_avail_i,
    input  logic                       pid_above_reserve_i,
    input  logic                       claim_block_i,
    // Victims in the way mask and outside it, and whether a way of the mask
    // is fill-pending or held, so that its install or hold will wake a
    // parked miss
    input  logic                       mask_victim_valid_i,
    input  logic                       fallback_valid_i,
    input  logic                       mask_wait_i,
    output logic                       victim_valid_o,
    output logic                       victim_fallback_o,
    input  logic                       victim_dirty_i,
    // The victim way holds a hit at S4 or S5 that may still refetch
    input  logic                       victim_young_i,
    input  logic                       wb_free_i,
    // Lock records of the requester
    input  logic                       lock_record_i,
    input  logic                       lock_owner_i,
    input  logic                       lock_own_wait_i,
    // The lock of the line was taken by a read-lock now at S4 or S5, which
    // may still give it back
    input  logic                       lock_young_i,
    // Outcome, one-hot while valid_i
    output logic                       early_o,
    output logic                       hit_o,
    output logic                       wb_read_o,
    output logic                       poisoned_o,
    output logic                       retry_o,
    output logic                       retry_wb_o,
    output logic                       claim_o,
    output logic                       merge_o,
    output logic                       miss_o,
    output logic                       park_o,
    output logic                       drop_o,
    output logic                       lock_wait_o,
    output logic                       lock_err_o,
    output status_e                    early_status_o,
    output logic        [ WayBits-1:0] hit_way_o,

    // Maintenance: a walk names its way in way_match_i, and each way carries
    // the mark of a write-back that left it cached
    input  logic                       walk_i,
    input  logic                       hidden_hit_i,
    output logic                       maint_hide_o,
    // Every write-back slot is poisoned, so none frees without the driver
    input  logic                       wb_stuck_i,
    output logic                       maint_fail_o,
    input  wb_mark_e    [    Ways-1:0] way_mark_i,
    output logic                       maint_o,
    output logic                       maint_again_o,
    output logic                       maint_wb_o,
    output logic                       maint_inv_o,
    output logic                       maint_clean_o,
    output logic                       maint_unpoison_o,
    output logic                       maint_mark_set_o,
    output logic                       maint_mark_clear_o
);

  // Request kind
  logic is_read;
  logic is_plain_write;
  logic is_read_lock;
  logic is_unlock;
  logic is_prefetch;
  logic from_prefetcher;
  logic silent;
  logic supported;
  logic own_entry;
  logic is_maint;

  assign is_read         = (ctl_i.op == OP_READ);
  assign is_plain_write  = (ctl_i.op == OP_WRITE);
  assign is_read_lock    = CFG.lock_en && (ctl_i.op == OP_READ_LOCK);
  assign is_unlock       = CFG.lock_en && (ctl_i.op == OP_WRITE_UNLOCK);
  assign is_prefetch     = (ctl_i.op == OP_PREFETCH);
  assign from_prefetcher = (ctl_i.requester == RequesterWidth'(ReqPrefetch));
  assign silent          = is_prefetch && from_prefetcher;
  assign is_maint        = ctl_i.op inside {OP_INVALIDATE, OP_WRITEBACK, OP_FLUSH}
      || (CFG.lock_en && ctl_i.op == OP_FORCE_UNLOCK);
  assign supported       = is_read || is_plain_write || is_read_lock || is_unlock || is_prefetch
      || is_maint;
  assign own_entry       = ctl_i.wake && cam_hit_i && (cam_pid_i == ctl_i.pid);

  // Lock rules. A replayed or woken read-lock set its own record at its
  // first S3, so only a new one is checked against the record.
  logic lock_owner;
  logic lock_err;

  assign lock_owner = lock_owner_i && (is_read || is_plain_write || is_unlock);
  assign lock_err = (is_read_lock && lock_record_i && !ctl_i.replay && !ctl_i.wake)
      || (is_unlock && !lock_owner_i);

  always_comb begin
    if (ctl_i.early_valid) begin
      early_status_o = ctl_i.early_status;
    end else if (supported) begin
      early_status_o = ST_LOCK_ERR;
    end else begin
      early_status_o = ST_UNSUPPORTED;
    end
  end

  // Way match by state
  logic [Ways-1:0] usable_match;
  logic [Ways-1:0] locked_match;
  logic [Ways-1:0] blocked_match;
  logic [Ways-1:0] poisoned_match;
  logic [Ways-1:0] hidden_way;

  always_comb begin
    hit_way_o = '0;
    for (int w = 0; w < Ways; w++) begin
      // A line installed by a hidden chain waits for its invalidate
      hidden_way[w]    = way_mark_i[w] == MARK_HIDDEN;
      usable_match[w]  = way_match_i[w] && way_state_i[w] inside {LINE_CLEAN, LINE_DIRTY}
          && !hidden_way[w];
      locked_match[w]  = way_match_i[w] && way_state_i[w] == LINE_LOCKED && !hidden_way[w];
      blocked_match[w] = way_match_i[w] && (way_state_i[w] == LINE_PENDING
          || (hidden_way[w] && way_state_i[w] != LINE_INVALID));
      poisoned_match[w] = way_match_i[w] && way_state_i[w] == LINE_POISONED;
      if (way_match_i[w] && (way_state_i[w] != LINE_INVALID || walk_i)) hit_way_o = WayBits'(w);
    end
  end

  // Victim choice. The fallback is taken only when no way of the mask may
  // free without a driver action or the end of a lock, and never by a
  // prefetch.
  logic victim_valid;

  assign victim_fallback_o = !mask_victim_valid_i && !mask_wait_i && !is_prefetch;
  assign victim_valid      = mask_victim_valid_i || (victim_fallback_o && fallback_valid_i);
  assign victim_valid_o    = victim_valid;

  // Priority chain
  logic pid_ok;

  assign pid_ok = pid_avail_i && (!is_prefetch || pid_above_reserve_i);

  // A victim is not taken yet when its write-back has no slot, or when a
  // hit still at S4 or S5 may refetch its way. Such a hit's replay would
  // otherwise be installed behind a later miss to the same line.
  logic victim_wait;

  assign victim_wait = victim_young_i || (victim_dirty_i && !wb_free_i);

  always_comb begin
    early_o     = 1'b0;
    hit_o       = 1'b0;
    wb_read_o   = 1'b0;
    poisoned_o  = 1'b0;
    retry_o     = 1'b0;
    retry_wb_o  = 1'b0;
    claim_o     = 1'b0;
    merge_o     = 1'b0;
    miss_o      = 1'b0;
    park_o      = 1'b0;
    drop_o      = 1'b0;
    lock_wait_o = 1'b0;
    lock_err_o  = 1'b0;
    maint_o     = 1'b0;

    if (!valid_i) begin
      drop_o = 1'b0;
    end else if (ctl_i.early_valid || !supported) begin
      early_o = !silent;
      drop_o  = silent;
    end else if (is_maint) begin
      maint_o = 1'b1;
    end else if (lock_err) begin
      early_o    = 1'b1;
      lock_err_o = 1'b1;
    end else if (lock_owner) begin
      // The owner's older requests to the line still in the retry queue go
      // first, so a new one joins them there
      hit_o   = ctl_i.replay || !lock_own_wait_i || is_unlock;
      retry_o = !hit_o;
    end else if (((wb_hit_i && wb_poisoned_i) || |poisoned_match || lost_i) && !ctl_i.wake) begin
      // A line whose write-back failed answers every later request at once,
      // even while its chain is walked or older requests wait in the retry
      // queue, since all of them end ST_POISONED
      poisoned_o = !is_prefetch;
      drop_o     = is_prefetch;
    end else if (retry_hit_i && !ctl_i.replay && !ctl_i.wake) begin
      retry_o = !is_prefetch;
      drop_o  = is_prefetch;
    end else if (cam_hit_i && !own_entry) begin
      // A lost head ends ST_POISONED, and a request that gets this far came
      // after the invalidate that freed its slot, so it waits for a new chain
      merge_o = !is_prefetch && pid_ok && !cam_lost_i;
      retry_o = !is_prefetch && (!pid_ok || cam_lost_i);
      drop_o  = is_prefetch;
    end else if (ctl_i.wake) begin
      miss_o = victim_valid && !victim_wait;
      park_o = !miss_o;
    end else if (|usable_match) begin
      hit_o  = !is_prefetch;
      drop_o = is_prefetch;
    end else if (|locked_match) begin
      // Another client's lock: the first waiter opens the chain behind it
      lock_wait_o = !is_prefetch && pid_ok && !lock_young_i;
      retry_o     = !is_prefetch && (!pid_ok || lock_young_i);
      drop_o      = is_prefetch;
    end else if (|blocked_match || hidden_hit_i) begin
      // A pending way without a CAM entry or a claim cannot occur. A hidden
      // head holds its line even when a tag error hides its way.
      retry_o = !is_prefetch;
      drop_o  = is_prefetch;
    end else if (wb_hit_i && (wb_poisoned_i || is_prefetch || (is_read && !wb_maint_i))) begin
      // A read after an invalidate or flush that wrote its line back is a
      // miss whose fetch waits for the B, not a read of the buffer
      poisoned_o = wb_poisoned_i && !is_prefetch;
      wb_read_o  = !wb_poisoned_i && is_read;
      drop_o     = is_prefetch;
    end else if (!pid_ok) begin
      // A new miss that lacks only a PID claims its way and waits in the
      // retry queue for a PID without a second pass. A line whose write-back
      // is in flight may yet be poisoned, and its later requests must then
      // find the slot at S3, so it keeps the retry path. While an unclaimed
      // entry heads the retry queue and a write-back slot is free, the miss
      // queues unclaimed, so that claims do not pass that head for ever.
      claim_o = !is_prefetch && !ctl_i.replay && !wb_hit_i && victim_valid
          && !victim_wait && !claim_block_i;
      retry_o = !is_prefetch && !claim_o;
      drop_o = is_prefetch;
    end else if (!victim_valid) begin
      park_o = !is_prefetch;
      drop_o = is_prefetch;
    end else if (victim_wait) begin
      retry_o    = !is_prefetch;
      retry_wb_o = !is_prefetch;
      drop_o     = is_prefetch;
    end else begin
      miss_o = 1'b1;
    end
  end

  // Maintenance. An invalidate compares the line like any request, while
  // write back all and flush see only the named way. A line that cannot be
  // dropped or written back yet is answered "again", and the engine offers
  // it once more later, so no maintenance request ever waits in the engine.
  line_state_e maint_state;
  wb_mark_e    maint_mark;
  logic        maint_live;
  logic        maint_wb_need;
  logic        maint_fail;
  logic        maint_slot_wait;

  assign maint_state = way_state_i[hit_way_o];
  assign maint_mark  = way_mark_i[hit_way_o];
  assign maint_live  = way_match_i[hit_way_o] && maint_state != LINE_INVALID;

  always_comb begin
    maint_again_o      = 1'b0;
    maint_wb_need      = 1'b0;
    maint_fail         = 1'b0;
    maint_slot_wait    = 1'b0;
    maint_inv_o        = 1'b0;
    maint_clean_o      = 1'b0;
    maint_unpoison_o   = 1'b0;
    maint_mark_set_o   = 1'b0;
    maint_mark_clear_o = 1'b0;
    maint_hide_o       = 1'b0;
    case (ctl_i.op)
      OP_INVALIDATE: begin
        if (wb_hit_i && wb_poisoned_i && wb_poison_due_i) begin
          // A head that waits on the slot learns of the failure only once the
          // slot shows poisoned, so it is not freed in this cycle
          maint_again_o = 1'b1;
        end else if (wb_hit_i && wb_poisoned_i) begin
          // The failed write-back's slot goes first, with any copy still
          // cached, so the requests it blocks can resume
          maint_unpoison_o   = 1'b1;
          maint_inv_o        = maint_live && maint_state inside {LINE_CLEAN, LINE_DIRTY, LINE_POISONED};
          maint_mark_clear_o = maint_live && maint_state != LINE_PENDING;
        end else if (maint_live && maint_state == LINE_POISONED) begin
          maint_inv_o = 1'b1;
        end else if (maint_live && maint_mark == MARK_HIDDEN
                     && maint_state inside {LINE_CLEAN, LINE_DIRTY}) begin
          // The chain this invalidate hid has closed: drop its line now
          maint_wb_need      = (maint_state == LINE_DIRTY);
          maint_inv_o        = 1'b1;
          maint_mark_clear_o = 1'b1;
        end else if (cam_hit_i) begin
          // A fill-pending chain is hidden from later requests and closes
          // into a hidden way. Parked misses are waited for, and so is a lock
          // chain until its unlock has left S3 and names the chain's PID.
          maint_hide_o    = maint_live && maint_state == LINE_PENDING;
          maint_again_o   = 1'b1;
          maint_slot_wait = maint_hide_o || cam_parked_i;
        end else if (hidden_hit_i) begin
          maint_again_o = 1'b1;
        end else if (!maint_live) begin
          maint_again_o = 1'b0;
        end else if (maint_state inside {LINE_LOCKED, LINE_PENDING} || maint_mark != MARK_NONE) begin
          // A pending way with no CAM head is a claim's
          maint_again_o   = 1'b1;
          maint_slot_wait = maint_state == LINE_PENDING;
        end else begin
          maint_wb_need = (maint_state == LINE_DIRTY);
          maint_inv_o   = 1'b1;
        end
      end
      OP_FORCE_UNLOCK: begin
        // Resolved against the lock records in the pipeline, never again
        maint_again_o = 1'b0;
      end
      OP_WRITEBACK: begin
        if (!maint_live || !(maint_state inside {LINE_DIRTY, LINE_LOCKED})
            || maint_mark inside {MARK_LOST, MARK_HIDDEN}) begin
          maint_again_o = 1'b0;
        end else if (maint_mark == MARK_FLIGHT) begin
          maint_again_o = 1'b1;
        end else begin
          maint_wb_need    = 1'b1;
          maint_clean_o    = (maint_state == LINE_DIRTY);
          maint_mark_set_o = 1'b1;
        end
      end
      default: begin
        if (!maint_live) begin
          maint_mark_clear_o = (maint_mark == MARK_LOST);
        end else if (maint_state inside {LINE_LOCKED, LINE_PENDING} || maint_mark == MARK_FLIGHT) begin
          maint_again_o   = 1'b1;
          maint_slot_wait = maint_state == LINE_PENDING;
        end else begin
          maint_wb_need      = (maint_state == LINE_DIRTY) && maint_mark != MARK_LOST;
          maint_inv_o        = 1'b1;
          maint_mark_clear_o = maint_mark != MARK_NONE;
        end
      end
    endcase
    // A write-back needs a free slot, or the line comes back later. With
    // every slot poisoned none frees before a driver invalidate, which would
    // queue behind this command, so the line fails and stays as it is. Only
    // a hidden mark from the invalidate's first pass is cleared, so that the
    // requests that wait for the line can reach it.
    if (maint_wb_need && !wb_free_i) begin
      maint_again_o      = !wb_stuck_i;
      maint_fail         = wb_stuck_i;
      maint_inv_o        = 1'b0;
      maint_clean_o      = 1'b0;
      maint_mark_set_o   = 1'b0;
      maint_mark_clear_o = wb_stuck_i && maint_mark == MARK_HIDDEN;
    end
    // A parked miss may need a slot for its victim, and a claim a PID that
    // such misses hold, and a flush cannot tell a claimed way from a fill.
    // With every slot poisoned none of them ends while this command runs.
    if (maint_slot_wait && wb_stuck_i) begin
      maint_again_o = 1'b0;
      maint_hide_o  = 1'b0;
      maint_fail    = 1'b1;
    end
    if (!maint_o) begin
      maint_again_o      = 1'b0;
      maint_fail         = 1'b0;
      maint_inv_o        = 1'b0;
      maint_clean_o      = 1'b0;
      maint_unpoison_o   = 1'b0;
      maint_mark_set_o   = 1'b0;
      maint_mark_clear_o = 1'b0;
      maint_hide_o       = 1'b0;
    end
  end

  assign maint_wb_o   = maint_o && maint_wb_need && wb_free_i;
  assign maint_fail_o = maint_fail;

  // Outcome checks
`ifndef SYNTHESIS
  logic [Ways-1:0] live_match;
  logic [Ways-1:0] pending_match;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      live_match[w]    = way_match_i[w] && way_state_i[w] != LINE_INVALID;
      pending_match[w] = way_match_i[w] && way_state_i[w] == LINE_PENDING
          && way_mark_i[w] != MARK_HIDDEN;
    end
  end

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> $onehot(
      {
        early_o,
        hit_o,
        wb_read_o,
        poisoned_o,
        retry_o,
        claim_o,
        merge_o,
        miss_o,
        park_o,
        drop_o,
        lock_wait_o,
        maint_o
      }
  ));
  a_unlock_after_owner_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && is_unlock && lock_owner_i |-> !lock_own_wait_i);
  a_lock_err_is_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_err_o |-> early_o);
  a_unlock_answered_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && is_unlock && !ctl_i.early_valid |-> early_o || hit_o);
  a_retry_wb_is_retry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retry_wb_o |-> retry_o);
  a_no_outcome_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i |-> !(
      early_o || hit_o || wb_read_o || poisoned_o || retry_o || claim_o || merge_o || miss_o || park_o
      || drop_o || lock_wait_o || maint_o
  ));
  a_one_way_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> $onehot0(live_match));
  // A claimed way is pending before its CAM entry exists, and its claim sits
  // in the retry queue, where a new request matches it first
  a_pending_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && !ctl_i.wake && !ctl_i.early_valid && !walk_i && pending_match != '0
      |-> cam_hit_i || hidden_hit_i || (retry_hit_i && !ctl_i.replay));
  a_claim_is_new_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_o |-> !ctl_i.replay && !ctl_i.wake && !wb_hit_i && !pid_avail_i && victim_valid);
  a_claim_unblocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_o |-> !claim_block_i);
  a_prefetch_pid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      miss_o && is_prefetch |-> pid_avail_i && pid_above_reserve_i);
  a_prefetch_in_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      miss_o && is_prefetch |-> mask_victim_valid_i);
  a_fallback_only_when_mask_stuck :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (miss_o || claim_o) && !mask_victim_valid_i |-> !mask_wait_i && fallback_valid_i);
  c_prefetch_no_allowed_victim :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      drop_o && is_prefetch && !mask_victim_valid_i && fallback_valid_i);
  a_wake_owns_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && ctl_i.wake |-> own_entry);
  a_wake_not_cached :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && ctl_i.wake |-> live_match == '0);
  a_parsed_supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ctl_i.early_valid |-> supported);
  a_prefetch_from_prefetcher :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && is_prefetch && !ctl_i.early_valid |-> from_prefetcher);
  a_walk_is_maint :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && walk_i && !ctl_i.early_valid |-> maint_o && ctl_i.op inside {OP_WRITEBACK, OP_FLUSH});
  a_force_unlock_locks_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && !ctl_i.early_valid && ctl_i.op == OP_FORCE_UNLOCK |-> maint_o);
  a_maint_from_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_o |-> ctl_i.requester == RequesterWidth'(ReqMaint) && !ctl_i.replay && !ctl_i.wake);
  a_maint_again_changes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_again_o |-> !maint_wb_o && !maint_inv_o && !maint_clean_o && !maint_unpoison_o
      && !maint_mark_set_o);
  a_maint_fail_changes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_fail_o |-> !maint_again_o && !maint_wb_o && !maint_inv_o && !maint_clean_o
      && !maint_unpoison_o && !maint_mark_set_o && !maint_hide_o);
  a_maint_fail_when_stuck :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_fail_o |-> wb_stuck_i && maint_o && ctl_i.op inside {OP_INVALIDATE, OP_WRITEBACK, OP_FLUSH});
  a_lost_is_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && lost_i |-> ctl_i.replay && !ctl_i.wake);
  a_lost_answered_poisoned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && lost_i && !ctl_i.early_valid && !is_maint && !lock_err && !lock_owner |-> poisoned_o);
  a_maint_wb_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_wb_o |-> maint_live && maint_mark inside {MARK_NONE, MARK_HIDDEN}
      && maint_state inside {LINE_DIRTY, LINE_LOCKED});
`endif

endmodule
