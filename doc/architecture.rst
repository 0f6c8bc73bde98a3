Architecture
============

Shadbush-CC is five instances of one cache engine (``sb_cache``), one per
context type, sharing an AXI4 host port (``sb_axi_master``) and an APB
register block (``sb_csr``). The translation unit, prefetcher and maintenance
engine attach to the engines as internal requesters. Everything runs on one
clock with one active-low asynchronous reset, released through
``sb_reset_sync``.

Naming
------

Modules carry the ``sb_`` prefix and live one per file. Ports end in ``_i``
or ``_o``, the clock is ``clk_i`` and the reset ``rst_ni``. Every engine
module takes ``parameter sb_pkg::cfg_t CFG`` and derives its widths from it
as the localparams below.

==================  =======================================================
Name                Definition
==================  =======================================================
``LineBits``        ``CFG.line_bytes * 8``
``LineBytes``       ``CFG.line_bytes``
``EntriesPerLine``  ``CFG.line_bytes / CFG.entry_bytes`` (8 for MTT, else 1)
``OffsetBits``      ``line_offset_bits(CFG)``, ``$clog2(EntriesPerLine)`` (3 for MTT,
                    else 0)
``LineIdxBits``     ``line_index_bits(CFG)``, ``IndexWidth - OffsetBits``, the line
                    index
``SetBits``         ``$clog2(CFG.sets)``
``TagBits``         ``LineIdxBits - SetBits``
``WayBits``         ``$clog2(CFG.ways)``
``SlotBits``        ``$clog2(CFG.wb_slots)``, at least 1
``LineBeats``       ``CFG.line_bytes / 64`` (4 for QPC, else 1)
==================  =======================================================

The line index is ``index >> OffsetBits``. Its low ``SetBits`` bits select
the set and the rest is the tag. PIDs and write-back slot numbers travel in
fields of ``PidWidth`` (7 bits, from ``sb_pkg``) in every engine, of which
only ``CFG.pids`` or ``CFG.wb_slots`` values are used.

Units and files
---------------

=============================  ==============================  =========================================
Unit                           Files                           Contents
=============================  ==============================  =========================================
Shared definitions             rtl/common/sb_pkg.sv            types, opcodes, status codes, configs
Primitives                     rtl/common/                     sb_fifo, sb_ram_1rw, sb_ram_1r1w,
                                                               sb_reset_sync, sb_first_one, sb_rr_pick
Engine                         rtl/cache/sb_cache.sv           wiring of the units below
Engine per context             rtl/top/sb_cache_qpc.sv,        ``sb_cache`` at one configuration with
                               sb_cache_cqc.sv,                its request and response types, one
                               sb_cache_srqc.sv,               module per context as ``sb_top``
                               sb_cache_mpt.sv,                instances it, each a few defines around
                               sb_cache_mtt.sv                 the shared body
                               rtl/top/sb_cache_engine.svh     shared body: the ports and the
                                                               ``sb_cache`` instance
Client front end               sb_frontend, sb_wrr_arbiter     grant, checks, parse, S1 registers
Tag and state pipeline         sb_tag_pipe                     S1 tag read, S2 and S3, commands,
                                                               state, tag and PLRU updates
                               sb_bank_pick                    S2 pick of the data banks to read
                               sb_s3_resolve                   S3 outcome
                               sb_pipe_tail                    S4 and S5 (merge, data check, refetch,
                                                               response)
                               sb_way_state                    way states, write-back marks, lost tags
                               sb_dwq                          data write queue
Replacement                    sb_replace                      PLRU and victim choice
Array wrapper                  sb_array                        tag RAM, data banks, SECDED
SECDED codec                   rtl/common/sb_secded_pkg,       code tables, encoder, decoder, line
                               sb_secded_enc, sb_secded_dec,   encoder of the data write queue
                               sb_secded_line_enc
Scrubber                       sb_scrubber                     interval, line walk, scrub checks
Outstanding manager            sb_mshr                         wiring, command decode, payload RAM,
                                                               line RAM port
                               sb_mshr_table                   entry table, target CAM, chains, PID return
                               sb_mshr_fill                    fetch issue, fill beats, unlock stage,
                                                               ready queue
                               sb_mshr_wait                    wait queue and wake offer
                               sb_mshr_offer                   round-robin offer register of the fetch
                                                               issue and of the wake offer
                               sb_release                      release engine
                               sb_line_ram                     line RAM banks
Retry queue                    sb_retry_queue                  whole requests, in-order replay,
                                                               owner entries, passing a stuck head
Lock table                     sb_lock_table                   QPC lock records, owner compares
PID pool                       sb_pid_pool                     free bitmap and reserve
Response router                sb_rsp_router                   FIFOs, credits, spill, port booking
Write-back buffer              sb_wb_buffer                    victims until B, read hits, poisoning
Context adapter                sb_ctx_adapter, sb_ctx_rsp,     request parse, response build,
                               sb_ctx_addr                     host address
AXI master                     rtl/top/sb_axi_master.sv        AR/AW/W arbitration, split, routing
CSR block                      rtl/top/sb_csr.sv               APB registers, error record, interrupt,
                                                               way masks, per-function hit counters
Prefetcher                     rtl/top/sb_prefetch.sv          hint queue, stream table, MTT prefetch
                                                               queue, requester 7 of QPC and MTT
Translation unit               rtl/xlate/sb_xlate.sv           walk slots, intake, credits, wiring
                               sb_xlate_check                  MPT check pipeline
                               sb_xlate_leaf                   MTT stage
                               sb_xlate_hold                   cache request and response registers
                               sb_xlate_pkg                    slot phases, slot update, wide add
Maintenance engine             rtl/top/sb_maint.sv             command queue, line cursor, "again"
                                                               queue, requester 8 of every cache
Top level                      rtl/top/sb_top.sv               five engines, master, CSR
=============================  ==============================  =========================================

The translation unit (``sb_xlate``) is requester 6 of MPT and MTT and the
prefetcher (``sb_prefetch``) requester 7 of QPC and MTT. Each has its own
section below. The maintenance engine (``sb_maint``) is requester 8 of all
five caches. Each internal requester reaches an engine only through its
requester port, like a client. The translation unit and the prefetcher need
no change in the engine, while the maintenance commands have S3 outcomes of
their own (see Maintenance engine below). ECC adds encoders and decoders (``sb_secded_enc``,
``sb_secded_dec``) inside ``sb_array`` and a scrubber (``sb_scrubber``) per
engine (see ECC below).

Pipeline
--------

Every request takes the same five stages after its grant, and nothing past
the grant stalls. A request granted in cycle ``t`` is in S1 in ``t+1`` and its
response register (S5) drives the client port in ``t+5``.

The S1 registers of a grant (valid, control word, data and mask) sit in the
front end (``sb_frontend``), which drives them to the tag pipeline as
``s1_valid_o``, ``s1_ctl_o``, ``s1_data_o`` and ``s1_mask_o``. The tag
pipeline holds S2 onward and reads the tag RAM from the S1 registers. In
QPC the data register is 2,048 bits and the mask register 256, one for
every data and mask bit of the line. The grant select in front of them
reaches all 2,304 bits, so with the registers in the front end that select
ends at a register instead of at the unit's outputs. Only the outputs that
a consumer needs in the grant cycle stay combinational: ``grant_valid_o``,
``grant_requester_o`` and ``grant_replay_o``, with which the response
router takes or keeps a credit in the cycle of the grant.

=====  ======  ================================================================
Cycle  Stage   Work
=====  ======  ================================================================
t      grant   arbitration, parse, credit, write-queue and retry-slot checks
t+1    S1      S1 registers of the front end, tag RAM read issued for the set
t+2    S2      tag words out, SECDED check and correction of every way,
               way compare against the corrected tags, data write queue
               probe, pick of the data banks that S3 reads
t+3    S3      tag forwarding from S4 and S5, resolution, state and PLRU update,
               data bank reads picked at S2, write queue read back, PID and
               slot allocation
t+4    S4      line of the bank that S3 names out and corrected per granule,
               forwarding from S5 and the data write queue, byte-masked merge,
               victim data into the write-back buffer, error flags of every
               granule registered
t+5    S5      response register at the port, decisions on the line's data
               errors, merged line into the write queue
=====  ======  ================================================================

No control decision waits at S4 on the SECDED decode of the line. The
decoders and the merge run at S4, and the corrected line and the single-bit
and double-bit flags of each granule are registered at its end. Everything
that depends on a data error is then taken at S5 from those registers: the
refetch of a clean line, a read-lock giving its lock back, the poisoned
status of a response and of a dirty victim's write-back slot, the corrected
line written back, hit counting and the data ECC events. In the QPC layout
the bank output crosses a row select, the decode and a reduction over 32
granules, which missed the clock by over a nanosecond when it fed control in
the cycle of the read (Timing, Place and route).

Tags live in a one-read one-write RAM. Tag writes made at S3 by the two
requests ahead of a request are not in the word it read at S1, so S3 takes
those from the S4 and S5 stage registers. The per-way line state (invalid,
clean, dirty, fill-pending, locked, poisoned) and the PLRU bits are flops,
read at S3 as they stand, because S3, the release engine and the unlock path
may all write them in one cycle. The MSHR CAM, write-back buffer CAM, retry queue and
lock table are compared at S3 against their current contents. The retry queue
applies a replay's outcome, a bind or a push from S5 one cycle after it is
decided and an S3 push two cycles after, once its payload is written from
S5, so its compare also counts the pushes still in its registers and leaves
out a head that has just left. Tags and line data are the only other
structures with forwarding. S2 picks the data banks that S3 reads, so it
takes the S4 tag register too, and reads more banks when the request at S3
is in the same set (RAMs, Bank reads).

S3 outcome order
~~~~~~~~~~~~~~~~

1. Early status (index beyond the table size, opcode the cache does not
   support): answered at S5 with no lookup.
2. Maintenance (requester 8 only): answered at S5, never queued, see
   Maintenance engine. Then the lock rules and lock owner (QPC only). A read-lock from a client whose
   record is set, and a write-unlock from a client that does not hold the
   line, are answered ST_LOCK_ERR at S5. A read, write or write-unlock of the
   client holding the line is applied to the locked way like a hit, unless
   older requests of that client to the line still wait in the retry queue,
   in which case it joins them there (see Locks).
   A request to a line whose write-back slot is poisoned (not a woken
   head), and a replay that the retry queue marked lost (hazard rule g), is
   answered ST_POISONED here, ahead of the retry-queue and CAM matches, so a
   request granted after a failed B never waits behind the chain that the B
   answers.
3. Retry-queue match (new requests only; a replay is either the queue's
   head or an owner entry resolved at step 2, so it never matches): pushed
   to the retry queue.
4. CAM match. A woken wait-queue head that matches its own entry proceeds as
   a miss (6). Anything else is a merge: it takes a PID and is appended to
   the chain, or goes to the retry queue when no PID that S3 may take is free.
   A match on a head marked lost (hazard rule g) goes to the retry queue too,
   since that chain ends ST_POISONED and the request came after the
   invalidate.
5. Tag hit on a clean or dirty way: a hit. Reads are answered with the line,
   writes are merged at S4 and the way becomes dirty at S3. A read-lock hit
   locks the way. A match on a way locked by another client opens the chain
   behind the lock (``CMD_LOCK``), which takes a PID and fetches nothing, or
   goes to the retry queue when no PID that S3 may take is free. A prefetch is dropped.
6. Write-back buffer match. Poisoned slot: answered with the poisoned status.
   A read with no chain open: served from the buffer at S4. Anything else is a
   miss whose fetch waits for that slot's B response.
7. Miss: takes a PID and a victim (PLRU, skipping fill-pending and locked
   ways, within the function's way mask or under the fallback, see Way
   partitioning). The way becomes fill-pending with the new tag. A dirty
   victim is read from its bank at S3 and moves to a write-back slot at S4.
   With no allowed victim the miss parks in its set's wait queue with its
   PID and the ways it waits for. With
   a dirty victim and no free write-back slot it goes to the retry queue.
   A new request (not a replay) with a victim, a write-back slot if the
   victim is dirty and no write-back buffer match, but no PID that S3 may
   take, claims: it does all of the above except the MSHR command and goes
   to the retry queue marked claimed with its way (rule f). It does not
   claim while the retry queue blocks claims (``claim_block_i``). Any other
   miss with no PID goes to the retry queue.

A write response carries the entry as it is after the write.

Hazard rules
~~~~~~~~~~~~

These rules close cases where two operations meet on one PID, line or lock.
They are binding on every unit.

a. A chain head's PID goes back to the pool only when its own response has
   left and its chain has closed, with the CAM entry cleared. A head that is
   answered early (its response in the FIFO while later entries are still
   being walked) would otherwise be reallocated while the CAM still names it.
b. A line whose write-back awaits its B response is neither evicted nor
   written back again until that B returns, so its way is not evictable. Two
   write-backs of one line are then never in flight together, since AXI does
   not order them. An evicted line leaves the cache, and its refetch waits
   for the B. A line that write back all leaves cached carries a way mark
   (``MARK_FLIGHT``) until its B, and a marked way is neither a victim nor
   written back again.
c. When a read-lock in a chain takes the lock, the release goes on through
   the chain and serves the new owner's own entries in order. Other clients'
   entries stay linked behind the lock. Stopping the walk at the read-lock
   would leave the owner's own later requests stuck behind it. The read-lock
   is answered when the walk closes, and later still if the owner has older
   requests to the line in the retry queue, so that the owner's unlock comes
   after all of them.
d. Each QPC client has a separate request lane for write-unlock, exempt from
   the retry-slot check. A client must not delay an unlock for another
   request's response. With every PID chained behind a lock, an unlock on the
   ordinary port would wait behind the very requests that wait for it.
e. Forced unlock, and an invalidate of an index whose write-back slot is
   poisoned, are exempt from the retry-slot check and are resolved at S3
   ahead of the lock owner's requests, the retry-queue and CAM matches (step
   2). Both exist to clear requests that would otherwise block them. Every
   maintenance request is in fact exempt, because none enters the retry
   queue.
f. A miss that lacks only a PID never takes a second grant slot. It claims
   its way at S3 (outcome 7) and waits in the retry queue. A claimed entry
   is never replayed through the pipeline. When a PID is free and the entry
   is the head, or passes an unclaimed head (Claims and the kept PID), it
   binds: the queue pops it, the pool gives it a PID and the MSHR takes a
   ``CMD_MISS`` for it with its line, way, control word and write payload.
   S3's command and PID allocation go first and the bind waits a cycle. The
   bind's CAM insert and the entry's removal from the queue take effect at
   the same edge, and until then every new request to the line matches the
   queue (outcome 3, ahead of the CAM and the tag), so no request sees the
   fill-pending way without an entry to follow. Later entries for the line
   replay and merge as before. A line whose write-back is in flight does
   not claim, so a request after a failed B still finds the poisoned slot
   at S3. Merges with no PID, misses with no evictable way, misses with no
   write-back slot and misses that may not claim still replay, and each
   such replay takes a grant slot. A replay lets one new request go first.
g. A request that waits outside the chain when its line's write-back fails,
   or its dirty line is poisoned by a double-bit error, ends ST_POISONED even
   if the driver's invalidate drops the poison before the request comes
   back, because it was granted before the invalidate.
   Without this it would miss on its replay or wake and fetch the stale host
   copy. There are two such places, and each keeps a mark (next section).

Requests that wait through a failed write-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A failed B (or a double-bit error in a dirty victim) poisons the slot, and
while it stays poisoned every request to its line finds it at S3. The chain
that waits on the slot fails when the MSHR sees the poisoned slot, and a
replay or a new request is answered at S3. The hazard is the driver's
invalidate, which frees the slot at its own S3 ahead of everything that
waits for the line. A dirty line poisoned in its way by a double-bit error
has the same hazard when an invalidate or a flush drops the way. We keep
two marks for the requests that may still be waiting then.

Parked misses. A miss that parks records the slot of its line's
write-back (``cmd_wb_wait_i``, ``cmd_wb_slot_i``) as a miss does, although
it fetches nothing yet. ``sb_mshr_fill`` keeps a sticky bit per PID
(``lost_q``), set in every cycle in which the PID's recorded slot is
poisoned and still holds its line, and cleared when the PID is taken
again. A marked head is treated as poisoned from then on, whatever the slot
does. A woken parked head takes a way at its S3 as usual, its fill fails at
once without a fetch, the chain is released with ST_POISONED and the close
leaves the way invalid. The bit also covers a fetch-pending head that the
poisoned pick has not reached when the invalidate frees the slot. It costs
one flop per PID and reuses the per-PID slot check that the fetch already
has.

The marked head stays in the CAM until it closes, and a parked one can wait
long for its wake. A request that matches it after the invalidate
(``lookup_lost_o`` of ``sb_mshr``, the CAM match against ``lost_q``) goes to
the retry queue instead of joining, and replays once the chain has closed.
Before the invalidate no request gets that far, since the poisoned slot
answers it at step 2.

A lost woken head takes a way and, for a dirty victim, a write-back slot,
like any woken miss, so with every slot poisoned it waits for the driver to
free one. We accept that rather than add a close without a way to the
release engine and the install, because a line with a failed write-back is
already a case for the driver, and the wait holds only the head's PID.

The level check needs the slot to show SLOT_POISONED for at least one
cycle. A dirty victim with a double-bit error is poisoned by the S5 check
(``poison_now``), and an invalidate at S3 in that very cycle would free it
before the state shows it, while a miss of the line that found the slot
busy a cycle earlier waits on it. So an invalidate that finds its slot
poisoned only by that check (``lookup_due_o`` of ``sb_wb_buffer``) is
answered again.

Retry queue. The invalidate marks the entries itself. At its S3, when it
frees a poisoned slot (``maint_unpoison``) or drops a way poisoned by a
double-bit error (``retry_lost_valid_o`` of ``sb_tag_pipe``, ``lost_mark_i``
of ``sb_retry_queue``), every entry of its line, the pushes still in the
queue's registers included, gets a bit (``lost_q``). A flush drops
poisoned ways too, and names a way rather than a line, so the line
(``lost_line_i``) is the S3 line for an invalidate and the tag's line for a
flush, and the mark has a line compare of its own beside the one that gives
``lookup_hit_o``. Unlike that one it keeps a replay at S4 or S5 that may
still be sent back for a refetch (``flight_leave_i``). A push from S5 in
that cycle or the next is marked when its line is the invalidate's, and the
replay in flight, or one granted in that cycle, takes the mark into
``flight_lost_q``, since its control word has already left.
That register goes to S3 as ``replay_lost_o`` and makes the replay's
outcome ST_POISONED at step 2. The check comes after the owner check, so an
owner entry of a line whose lock is still held is applied to the locked
copy, which is current.

With the invalidate's S3 in cycle ``i``:

================  ============================================================
Request           Mark
================  ============================================================
queued            ``lost_q`` at the edge after ``i``, also on the slot that a
                  pending push shifts into
pushed from S5    with its control word, when pushed in ``i`` or ``i+1``
replay            in ``flight_lost_q`` when in flight in ``i`` or granted in
                  ``i``; a later replay takes ``lost_q`` of its slot there
refetch           ``lost_q`` of its slot when the replay is at S4 or S5 in
                  ``i``, which its next replay reads if it is sent back
granted later     none, since it is placed after the invalidate
================  ============================================================

We mark at the invalidate and not at the B. Until the invalidate the slot
(or the way) is poisoned and every replay finds it at S3, so only the
entries still waiting at the invalidate need the mark. At most one
maintenance request reaches S3 per cycle, while a failed B, a double-bit
victim and a double-bit error found in a way can poison three lines in one
cycle, and a mark at the poisoning would have needed as many compares over
every slot and the same tracking of pushes and of the replay in flight. The
mark's compare ends in the mark flops and feeds no outcome, so it stays off
the S3 outcome paths. Holding the invalidate "again" while the queue holds
an entry of its line would deadlock: the queue head can wait for a
write-back slot that only such an invalidate frees. The parked misses use
the level check instead of a CAM lookup at the invalidate, because a
hidden head is not in the CAM.

Locks
-----

Only the QPC engine has locks (``CFG.lock_en``). A lock is kept in two places
that always agree: the way of the locked line is in the state ``LINE_LOCKED``,
and the lock table ``sb_lock_table`` has a record for the owning client that
names the line and the way. A locked way is never a victim, because the PLRU
walk in ``sb_replace`` skips every way that is not invalid, clean or dirty.

Lock table
~~~~~~~~~~

The table holds one record per client: a valid bit, a held bit, the line and
the way. The record is set at the S3 of the client's read-lock. It is held
once the line is locked in a way, which happens at that same S3 when the
read-lock hits, or when the release engine closes the walk in which the
read-lock took the lock. Every compare runs against the registered records,
and every update lands at the edge after its event, so nothing in the table
needs forwarding.

==========================================  ===  ====================================================
Port                                        Dir  Meaning
==========================================  ===  ====================================================
``req_line_i`` [6]                          in   line of the request on each client's port
``req_owner_o`` [6]                         out  the client holds a lock on that line
``s3_requester_i``, ``s3_line_i``           in   the request at S3
``s3_record_o``                             out  the S3 requester has a record
``s3_line_record_o``                        out  that record names the S3 line
``s3_owner_o``                              out  that record holds the lock on the S3 line
``s3_line_held_o``                          out  some client's record holds the lock on the S3 line
                                                 (for the forced unlock)
``s3_pend_i``                               in   set the record, lock not yet taken (a new read-lock
                                                 at S3 that does not hit)
``s3_take_i``, ``s3_take_way_i``            in   set the record as held in that way (read-lock hit)
``s3_clear_i``                              in   clear the record (write-unlock of the owner, or a
                                                 replayed read-lock answered ST_POISONED at S3)
``s3_force_clear_i``                        in   clear the record that holds the S3 line (forced
                                                 unlock from requester 8)
``close_take_i``                            in   a walk closed with the line locked
``close_requester_i``, ``close_line_i``     in   the new owner and the locked line
``close_way_i``                             in   the way of that line
``fail_i``, ``fail_requester_i``            in   a read-lock answered with an error at release
``record_o``, ``held_o``                    out  valid and held bits, for the engine's checks
``line_o``, ``way_o``                       out  line and way of each record
==========================================  ===  ====================================================

The table keeps these invariants, each a concurrent assertion in
``sb_lock_table`` or ``sb_cache``. They are what the formal proof of lock
exclusion rests on.

* A held record is a valid record.
* No two held records name one line, and no two name one set and way.
* The way named by a held record is ``LINE_LOCKED``, and the number of locked
  ways equals the number of held records, so every locked way has exactly one
  record (``a_held_way_locked``, ``a_locked_ways_held``).
* A record is set only when it is free, is held at S3 only when it is not
  held already, is held at a close only from a valid record of the same line,
  and is failed only while valid and not held. An S3 update and a release
  update never touch the same client in one cycle.

Reset clears every record and every way state.

Owner requests and lock errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sb_s3_resolve`` takes ``s3_record_o`` and ``s3_owner_o`` at step 2. A new
read-lock (not a replay or a wake-up, which set their own record at their
first S3) from a client with a record, and a write-unlock that is not from
the holder of that line, are early outcomes with ST_LOCK_ERR, answered at
``t+5`` with nothing changed. The holder's read, write and write-unlock are
hits on the locked way: the bank read and the queue probe go ahead on the tag
match as for any hit, because ``LINE_LOCKED`` counts as usable there. The
owner's writes leave the way locked. A read-lock hit on a clean or dirty way
sets the way to ``LINE_LOCKED`` and the record to held, and is answered at
``t+5`` like a read.

A request of another client that matches the locked way, with no chain open
for the line, takes a PID and becomes a chain head with ``CMD_LOCK``. The
MSHR keeps it in the CAM like a miss, with the locked way and no fetch, and
marks the head as a lock chain. Later requests to the line match the CAM and
are appended as usual. A read-lock ending ST_POISONED at S3 takes no lock.

Write-unlock and the unlock walk
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The holder's write-unlock merges its data at S4 like a write hit and is
answered at S5. At S3 it clears the record. With no chain behind the lock the
way becomes dirty and the MSHR wakes the set's parked misses
(``unlock_wake_valid_i``). With a chain behind the lock the way becomes
fill-pending, and at S4 the merged line goes to the line RAM slot of the
chain's head (``unlock_rel_valid_i``, ``unlock_rel_pid_i``,
``unlock_rel_line_i``) and the head joins the ready queue, exactly as if the
last beat of its fill had arrived in ``t+4``. The release engine then walks
the chain one entry per cycle. A lock chain's walk starts dirty, and its close
installs the line dirty, which is the first moment the way can be a victim
again (Design review, row 8). Requests that arrive during the walk see the
fill-pending way and the open CAM entry and are appended, so the walk serves
them too.

The line RAM write port is shared with the fill beats, which always win. A
merged line that meets a beat waits in a two-entry stage in ``sb_mshr_fill`` and
is written in the next cycle without a beat, older first, and its head joins
the ready queue then. The front end grants an unlock lane only while the
stage has a free entry for every unlock in S1 to S4 and this one
(``unlock_stage_free_o``). In a measured run the walk after an unlock
answered its ``n``\ th waiter one cycle before the bound of ``(t+4)+n+3``,
because the line reaches the line RAM at S4, a cycle earlier than a fill's
last beat would (``test_release_after_unlock_bound``, ``make test``).

A walk that takes a lock
~~~~~~~~~~~~~~~~~~~~~~~~

When the walk meets a read-lock with status ST_OK and no owner yet, that
read-lock's client becomes the walk's owner. The read-lock gets no response
yet: its answer line is kept in a working register (``lock_line_q``) and its
PID keeps its response pending. From then on the walk serves the owner's
entries as usual and keeps every other entry, which is neither answered nor
applied, so a kept write changes nothing. The kept entries are linked into a
new chain as the walk goes. Each kept entry is linked behind the previous
kept one (``link``), and a served entry right behind a kept one cuts that
kept entry's link (``cut``), so the kept entries form a proper chain at every
edge and the invariant that a pending entry's successor is pending holds
throughout. Appends never meet these links, because they go to the tail,
which the walk has not yet passed.

When the walk reaches its tail it does not close in that cycle. It holds for
one cycle, and in that hold cycle sends the read-lock's answer on the release
port and closes: the line is installed ``LINE_LOCKED`` (``inst_lock_o``), the
owner's record becomes held (``close_take_i``), and, if entries were kept,
the first kept entry becomes the CAM head of the chain behind the new lock
(``relink``: CAM bit, tail, way and lock-chain mark), with the last kept
entry as its tail. The old head leaves the CAM at the same edge, so the line
has exactly one CAM entry throughout. An append in the hold cycle cancels the
close and the walk goes on, as for any chain. Answering the read-lock only at
the close (protocol-model rule 1) means the owner's unlock can never reach S3
while the line is still fill-pending.

Example. Client 0 read-locks line X, which misses. Client 1 reads X, client 0
writes X, and client 2 writes X, all before the fill. The walk answers nothing
for client 0's read-lock, keeps client 1's read, applies client 0's write to
the working line and cuts client 1's link, and keeps client 2's write,
linking it behind client 1's read. At the close client 0 gets the line as it
was before its own write, the way is locked, and client 1's read heads the
chain behind the lock with client 2's write as its tail. Client 0's unlock
later hands that chain the line with both of client 0's writes in it.

Owner entries in the retry queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A client may go on sending requests to a line while its read-lock of that line
still waits. Those that find a PID are appended to the read-lock's chain and
the walk serves them. Those that go to the retry queue (no PID, or an older
entry of the line there) are marked as owner entries when their client's
record names the line. Replayed from the head they would need a PID and might
come out after the owner's unlock, so we treat them apart.

* Once the record is held, the oldest owner entry of that client leaves the
  queue from wherever it is, with no PID, ahead of the head. It is read from
  the queue RAM in one cycle and offered in the next. Its slot becomes a hole,
  which the head pops when it gets there. Passing other clients' entries of
  the line is correct, because any such entry was granted after the
  read-lock and so waits behind the lock anyway.
* A walk holds the read-lock's answer back, past the close, while the owner
  has owner entries or a request to the line at S3 (``own_hold_i``). The
  close goes ahead and the answer leaves as soon as the entries are gone
  (``own_wait_i``), ahead of the walk, which meanwhile takes no other lock.
* An owner request that reaches S3 while owner entries of its client wait
  joins them in the retry queue, and the front end grants the client's unlock
  lane only when none are left (``unlock_wait_i``). A walk's answer waits for
  the entries, but a read-lock that hits on its replay is answered at S5
  while its owner entries may still be on their way out, which takes a few
  cycles more. So the front end also holds the client's requests to the line
  it holds locked (``lock_owner_line_i``) while it has owner entries. A
  request sent after the read-lock's answer therefore never joins them, and
  no new owner entry appears once they are gone.
* If the read-lock ends with an error instead, its client's owner entries
  become ordinary entries (``own_clear_i``).

Passing a stuck head
~~~~~~~~~~~~~~~~~~~~

A replay that may answer at S5 needs room in its client's FIFO
(``replay_room_o`` of the router), because released responses can take the
slot that its kept credit stands for. A client that holds ready low can
therefore leave its own entry at the head of the retry queue unable to go,
and in a queue that replays only its head every entry behind it, other
clients' included, would wait too. So the head counts as stuck when it is
valid, not claimed, not a held owner entry, and its client has no room.
While it is stuck, the queue serves a later entry through the path that
owner entries use. Claimed entries use the same path past any unclaimed
head that cannot replay (Claims and the kept PID).

* An unclaimed entry may pass a stuck head when it is valid, not an owner
  entry, a PID that S3 may take is free (``pid_free_i``), its client has
  room and a write-back slot is free. A claimed entry needs only a free PID
  (``pid_avail_i``). Either must have no older entry of its line left in
  the queue.
* Each slot keeps a row of older entries of its line (``older_q``), written
  at the push from the S3 line compare that already feeds ``lookup_hit_o``,
  registered once and masked with the slots that leave in between. A slot
  that leaves is cleared from every row, so a reused slot is never taken for
  an older entry. This costs ``R`` x ``R`` flops for ``R`` slots (1,600, or
  2,304 in MTT) and no compare at replay time.
* The pick is round-robin from the head, shared with the owner entries. It
  is read from the queue RAM in one cycle and offered in the next, as a bind
  if it is claimed (the bind takes its write data from the RAM as well) and
  as a replay otherwise. It is dropped again if it loses its room or its PID
  before it is taken, so it never becomes a second stuck entry.
* A pass that leaves, by a replay that is not sent back or by a bind, leaves
  a hole that the head pops when it gets there, as for owner entries. A
  replay sent back stays where it is.

Heads that wait for a PID, a write-back slot or the write queue are not
stuck in this sense, since those are shared, and the queue stays in order
behind them, but for claimed entries (below). The number of replays is
unchanged, because an entry still replays once for each time it is sent
back.

Claims and the kept PID
~~~~~~~~~~~~~~~~~~~~~~~

A claimed way is fill-pending, so misses whose mask holds only that way
park on it with their PIDs. If S3 could take every PID that frees, a stream
of such misses would park the whole pool on the way, and the claim would
never bind. Three rules keep every claim binding.

* The pool's last free PID goes only to a bind. ``sb_pid_pool`` raises
  ``spare_o`` while ``count_q`` is two or more, decoded from the register
  with no lag. ``sb_cache`` gives S3 and the retry queue's replays
  ``pid_free`` (``spare_o`` and not ``bind_refused_q``), and gives the bind
  ``pid_avail`` (``avail_o``). A prefetch needs ``pid_free`` as well as
  ``above_reserve_o``, so it leaves the last PID also when PID_RESERVE is
  zero. S3 takes at most one PID a cycle, so after any S3 allocation one PID
  is left, and the PIDs held by S3's requests never number more than the
  pool less one.
* A claimed entry passes an unclaimed head that cannot replay
  (``head_waits``): ``pid_free_i`` is low, or the head waits for a
  write-back slot (``head_wb_q``) and ``wb_free_i`` is low, or the head is
  stuck. It uses the side select of the owner entries and stuck-head passes
  (``pass_claim``), needs only ``pid_avail_i`` and no older entry of its
  line, and is picked round-robin from the head, so claims bind in queue
  order. With two PIDs free the head replays first, so the claims take only
  the PID that the head could not. Only a replay in flight or an entry
  already selected from the side hold a pass back. The replay resolves at
  its S3, and the selected entry is taken, as a replay that the front end
  serves first or as a bind, or is dropped when it loses its room or its
  PID.
* A bind that S3 turns away has the pool to itself in the next cycle.
  ``bind_refused_q`` is set when ``bind_valid`` meets ``s3_cmd_valid`` and
  clears ``pid_free`` for one cycle, so S3 issues no command that takes a
  PID and the retry queue offers no replay. Only a woken miss can then
  still take the command port.

The passes could starve an unclaimed head if misses kept claiming behind it
and took every PID as it came back one at a time. The retry queue therefore
blocks claims (``claim_block_o``) while its head is valid and unclaimed and
a write-back slot is free. The flag is registered from the head's registers
and ``wb_free_i``, so it rises the cycle after a new head and falls the
cycle after the head leaves. A miss that S3 would have let claim goes to the
queue unclaimed instead, and keeps its credit. With the claims ahead of the
head bound and no new ones, the head replays once two PIDs are free. While
no slot is free the block is lifted, because the PIDs that the head waits
for may be held by misses parked for want of a slot, and then only a claim
can use the last PID. Such a head can be passed for as long as no slot
frees.

Behind an unclaimed head, claims form only in the cycle or two before
``claim_block_o`` rises, or while no slot is free. For
example, with every PID taken, a claim heads the queue, a merge with no PID
is pushed behind it and two more misses claim behind the merge. When the
first claim binds, the merge heads the queue, and each PID that comes back
alone goes to the next claim, while the merge replays once two are free.

Cycle timing, for a claim at the head with the pool empty: a PID freed by
the MSHR in cycle ``c`` is in ``count_q`` at ``c+2``, so ``avail_o`` rises
and ``spare_o`` stays low. S3 in ``c+2`` sees no PID it may take, so the
bind is offered and taken at ``c+2`` unless a woken miss is at S3 then, and
each woken miss at S3 delays it by one cycle. A claim that passes an
unclaimed head is read from the queue RAM at ``c+2`` and offered as a bind
from ``c+3``.

The bound above is for the claim, not for other requests. A replay may
still lose the PID it was offered for to a request granted before it, or
find ``pid_free`` low at its S3 in the cycle after a refused bind, and it is
then sent back and offered again.

The miss capacity of the Budgets is unchanged: a miss that finds only the
last PID claims and holds a retry slot until it binds that PID. What the
kept PID and the block cost is replays, of merges, parks and lock waits
that find one PID free and of misses kept from claiming. ``make targets``
reports the misses kept from claiming and the largest retry queue
occupancy in each run.

Front end
~~~~~~~~~

An owner's request to its line is exempt from the retry-slot check when its
record is held on that line at the grant (``req_owner_o``), no unlock of that
client is in S1 to S3, no read-lock hit of that client is at S4 or S5
(``lock_young_o`` of ``sb_tag_pipe``, one bit per client) and no owner entry
of that client waits. Unlock lanes
are always exempt, because an unlock is either the holder's (applied at S3) or
a lock error. Unlock lanes go ahead of the round-robin, lowest client first.
While a client's unlock lane holds an unlock that cannot be granted yet, that
client's request port is not granted either, so a read-lock sent after an
unlock never passes it.

The front end also counts each client's unanswered read-locks. A read-lock
grant adds one, and its answer takes one away, at S5 or when the release
engine sends it (``s5_lock_answer_i``, ``rel_lock_answer_i``). A read-lock
sent on an unlock lane is answered ST_UNSUPPORTED and counts neither way. An
unlock granted while its client's count is not zero is parsed with the early
status ST_LOCK_ERR and an empty mask, so it reaches S3 as an early answer and
never meets the lock table. Without this, an unlock one or two cycles behind
its own read-lock hit would clear the record at S3 before the read-lock
gives its lock back at S5 after a double-bit error. Grants and released answers
are counted one cycle late to keep the adder off the arbiter and the release
engine. The registered read-lock grant is checked on its own as well, so an
unlock in the very next cycle is refused too. A released answer cannot be
taken at the port before the next cycle, so the late count still lets a
client that waited for the answer unlock at once.

Forced unlock
~~~~~~~~~~~~~

The forced unlock (OP_FORCE_UNLOCK from requester 8) is resolved at the top
of S3 with the other maintenance requests. The lock table compares the S3
line with every held record (``s3_line_held_o``), and when one names it the
request acts as that owner's write-unlock with an empty mask
(``s3_force_hit`` in ``sb_tag_pipe``). With no chain the way becomes dirty
and the set is woken, with a chain the way becomes fill-pending and the bank
line goes to the release engine at S4, and the record is cleared
(``s3_force_clear_i``), so the owner's later unlock gets ST_LOCK_ERR. It
finds no lock and changes nothing when the line is not locked, including
when a read-lock of it still waits in a chain, and when the lock was taken
by a read-lock hit that is now at S4 or S5 (``s3_lock_young``), which may
still give it back. So a forced unlock releases only a lock whose read-lock
has been answered, and otherwise acts as if it had come before the
read-lock.

Two grant checks follow from using the unlock path. A forced unlock is
granted only while the MSHR's unlock stage has room, and it is counted with
the unlock lanes in S1 to S4. While one is in S1 to S3, no owner request is
exempt from the retry-slot check (``force_flight`` in ``sb_cache``), since it
may find its lock gone at S3. The S1 term of ``force_flight`` is decoded
from the front end's S1 registers (valid, requester 8 and
OP_FORCE_UNLOCK in ``s1_ctl_o``), and two flops carry it on to S2 and S3.
The requester field of ``s1_ctl_o`` is the ``grant_requester_o`` of the
grant cycle, because the front end drives that output from the same
control word that it registers.

RAMs
----

Every array sits behind ``sb_ram_1rw`` (single port, no write mask) or
``sb_ram_1r1w`` (one read and one write port). Arrays over 4,096 bits map to
the reference PDK's macros in the layout flow: single-port SRAM macros for
``sb_ram_1rw`` and register-file macros, at most 128 words of 64 bits each,
tiled for ``sb_ram_1r1w``. Smaller arrays, queues and tables stay in flops.
The sizes below include SECDED check bits where ECC applies (tags 6 check
bits per way, 5 for MTT, data 8 per 64-bit granule).

==================  ======  =========  =================  ==============  =============================
Array               Cache   Kind       Words x bits       Bits            Use
==================  ======  =========  =================  ==============  =============================
Tag RAM             QPC     1R1W       512 x 84           43,008          read at S1, whole word
                    CQC                256 x 88           22,528          written at S3, one word
                    SRQC               128 x 92           11,776          per set holding all four
                    MPT                512 x 84           43,008          ways
                    MTT                1,024 x 64         65,536
Data bank, x4       QPC     1RW        512 x 2,304        1,179,648       way w of set s in
(rotated)           CQC                256 x 576          147,456
                    SRQC               128 x 576          73,728
                    MPT                512 x 576          294,912
                    MTT                1,024 x 576        589,824
Line RAM            QPC     1R1W x4    64 x 512 per bank  131,072         PID-indexed, one bank per
                    CQC     1R1W       32 x 512           16,384          host beat
                    SRQC    1R1W       32 x 512           16,384
                    MPT     1R1W       64 x 512           32,768
                    MTT     1R1W       128 x 512          65,536
Payload RAM         QPC     1R1W       64 x 2,304         147,456         PID-indexed write data and
                    CQC                32 x 576           18,432          mask
                    SRQC               32 x 576           18,432
                    MPT                64 x 576           36,864
                    MTT                128 x 576          73,728
Retry queue data    QPC     1R1W       64 x 2,304         147,456         always reading the head,
                    others             64 x 576           36,864          40 words used (48 in MTT)
Write-back data     QPC     1R1W       32 x 2,048         65,536          slot-indexed, victims
                    CQC                16 x 512           8,192           until B
                    SRQC               16 x 512           8,192
                    MPT                32 x 512           16,384
                    MTT                64 x 512           32,768
Response FIFOs      QPC     1R1W x3    32 x 2,060         197,760         slot-indexed, one RAM per
                    CQC                32 x 524           50,304          writer (S5, release, drain),
                    SRQC               32 x 524           50,304          24 words used (28 in MPT
                    MPT                32 x 524           50,304          and MTT)
                    MTT                32 x 76            7,296
Data write queue    QPC     1R1W x2    32 x 2,048         131,072         entry-indexed, lines waiting
                    others  1R1W x2    32 x 512           32,768          for their bank, 24 words used
==================  ======  =========  =================  ==============  =============================

The data banks are the only single-port arrays. Way ``w`` of set ``s`` is
stored in bank ``(w + s) mod 4`` at address ``s``, so the four ways of a set
still sit in four banks, and lines that all filled way 0 (the lowest
invalid way) of different sets spread over every bank. Every write (hit
merges, installs, scrub corrections) waits in the 24-entry data write queue
until its bank is idle. The queue keeps one entry per set and way, so a
second write to a queued line merges into it, and a read that finds its
line in S4, S5 or the queue takes it from there and leaves the bank free.

Every bank access is named a cycle ahead. ``sb_ram_1rw`` registers the
enable, write enable and address it is given and drives the macros from
those registers in the next cycle, with the write data of that cycle. In
the layout wrapper each column of macros has its own copy of these
registers and of the row select of its read data, so no register reaches
the whole 2,304-bit word of a QPC bank.

A grant of a write needs room for itself and one entry more, and that entry
is kept for an install, so client writes never hold an install back. An
entry that has waited 48 cycles for its bank without being rewritten or read
back makes the queue take the next cycle in which the front end grants
nothing. Every bank is idle at S3 three cycles after such a cycle. While an
entry has waited 64 cycles or more, or the queue is full, the queue asks
the front end for one cycle with no grant (``dwq_drain_i``), whatever free
cycles came before. It takes or asks for such a cycle at most once in five
cycles. At the target loads neither happens (Budgets, Data write queue), so
the queue costs no grant slot there.

Hits every cycle to lines that all sit in one bank, on the other hand,
leave that bank idle only in the cycles the queue takes or asks for, and
each such cycle drains at most one line of that bank. Up to about one write
to that bank in eight cycles, a write drains some 70 cycles after it was
queued and costs about one grant slot. Faster writes to one bank fill the
queue, and from then on the queue asks once in five cycles and the room
check refuses writes, so the cache grants about two requests in three
cycles. This case is outside the throughput target.

The line RAM is split into one bank per host beat, so a whole QPC line can
be read in one cycle for the release engine while fill beats land one per
cycle. Its write port is shared by fill beats and by whole-line writes of
released responses that found their client's FIFO full. A fill beat always
wins, because R is never refused, and the release engine offers such a
response only in a cycle with no fill beat for that cache. Its read port is
shared by the release engine, which wins, and the router's spill drain.
The release engine reads a line only for a head that starts, so the read
address is the squashed head or the front of the ready queue, both from
registers, and does not wait for the select of the next entry. A head that
stalls in the apply stage is not read again. Its line is kept in the working
register, which no chain needs while a head is in that stage. The line RAM
and the payload RAM read in every cycle, and a word that nobody takes is
dropped, so that the select reaches only their addresses and not their
enables. The spill drain is refused in exactly the cycles it was before.

The payload RAM is written for every chained write, at S3 of the request or
at the bind of a claimed miss (one command a cycle, S3 first), and read
once, by the release engine's select stage one cycle ahead of the merge.
Both take the pool's next PID, so the engine writes the word of that PID
whenever a PID is free and the request at S3 or the offered bind is a
write, before S3 has resolved. A write that no command takes lands on a
free PID, or on a read that takes the PID, and neither word is read before
the PID is written again by a write that takes it. The retry queue writes the control word of every new request at S3
into its next free slot before the outcome is known, so a push needs no
write of its own, writes the payload RAM only from S5, and keeps its read
port on the head slot. The write-back lines are in a
one-read one-write RAM. A read hit takes the read port at S3 and the W
stream fetches beats in the other cycles.

Bank reads
~~~~~~~~~~

The banks that a request reads at S3 are picked at S2 (``sb_bank_pick``),
so no S3 compare reaches a bank pin. S2 cannot know the outcome, so it reads
every bank that the outcome may need:

* the bank of each way whose tag matches, or whose lock record names the
  line, when the way is clean, dirty or locked,
* when neither a hit nor a free way is certain, the bank of each dirty way,
  since any of them may be the victim. A free way is an invalid way in the
  request's way mask that no write-back and no woken miss holds.

S2 compares against the tag word that S3 will see, from the S4 tag register
(which S3 finds in S5) or else from the RAM, and against the registered way
states. The request now at S3 is left out of the compare, so that its
resolution never reaches a bank pin. When it is in the same set (or the
scrub slot is), S2 takes no hit or free way as certain and also reads the
ways that the request at S3 may leave dirty: every dirty way and every
locked one, since a forced unlock leaves its line dirty in its bank. A hit
of that request on the way S2 wants needs no read, because S4 holds the
merged line, but we read the bank anyway and let S3 take the line from S4.
Only an install can make a way usable otherwise, and an installed line is
in the write queue. S2 wants the way that an install fills in the same
cycle, so that the queue holds the installed line for S3, but never reads
its bank. The way is fill-pending until the edge, and a fill-pending way is
never read, so the read of each way is picked without the install.
``a_install_not_read`` of ``sb_bank_pick`` checks that an installed way is
never live. Note that inside the engine the install still reaches the bank
reads through the write queue's probe, which holds the install in the same
cycle. Only the QPC tag unit laid out alone loses that path. Whether
the install reaches the queue depends on the loss of its way's tag, which
the way states keep by set. For the hold we look that loss up in the row of
the S2 set, which is the install's row whenever the install matters here,
so the install's own set is only compared with the S2 set
(``a_s2_install`` of ``sb_way_state``). A hit is taken as certain only when no ECC check in
flight can still drop its way, that is when the hit at S4 is on another way
and the scrub slot at S5 scrubs another line.

A way whose line S3 will certainly take from the write queue is not read.
S2 probes the queue against the entries it will have after the clock edge,
and the queue holds each probed line that S2 may take (``probe_hold_i`` of
``sb_dwq``) for the next cycle, so it cannot drain before S3 has read it
back. A line that S5 may or may not queue (a write of the request at S4,
which can still find a double-bit error) is read from its bank as well, and
S3 takes whichever holds the latest copy.

At S3 the resolution only names the way whose line S4 takes, and the array
registers its bank for S4. A hit always finds its line at hand, which
``a_line_at_hand`` of ``sb_tag_pipe`` checks. A miss whose dirty victim's
line is not at hand would go to the retry queue exactly as a miss with a
dirty victim and no free write-back slot, a woken miss would park again, and
a maintenance write-back would be answered "again". This cannot happen,
because S2 skips the dirty ways only when a hit or a free way is certain,
and ``a_victim_line_at_hand`` checks it. The path is kept, and the cover
point ``c_dirty_victim_not_read`` would show it taken. A read that the
outcome does not use only keeps its bank from draining for a cycle. The
write-back buffer's RAM is likewise read for every read request that finds
its line there, at the cost of a W beat fetch.

Response FIFOs
~~~~~~~~~~~~~~

Each requester's response FIFO is a ring of four slots. Its pointers, count
and the bank number of every slot are flops, and the responses themselves are
in three one-read one-write RAMs, one per writer: the S5 response, the
released response and the drained spill. Slot ``s`` of the ``k``\ th requester
with data is word ``4k + s`` of each RAM, which is rounded up to 32 words so
that no address can pass its end. Each writer has its own RAM, so all three
can land in one cycle, two of them for the same requester. When both land for
one requester, the release or drain takes the first slot and the S5 response
the second, so the address of a release never waits for response ready. For
the same reason the S5 response is written into its slot whenever the slot is
free, and response ready only decides whether the pointer moves past it.
The release RAM is written in the same way whenever the requester that the
release engine names has room, which is the router's accept. The release's
valid, and so the close and the held read-lock answer behind it, only decide
whether the slot is counted. A word written without a release lies in a slot
that is not counted and is written again before it is read.

The head of each FIFO is kept in an output register per port. A response that
enters an empty FIFO, or one whose head leaves in that cycle, goes straight
into the register, so a chain released to a ready client never waits for a RAM
read. Every other head is read from its RAM. Each RAM reads one word a cycle,
round-robin over the requesters, a missing head first and otherwise the entry
behind a head. The read is picked in the cycle before from the state the FIFOs
take at the clock edge, and its address and enable come from registers. The
word is on the port in the cycle after the read and is copied into the
register if it is not taken. One port therefore drains a response a cycle from
the RAMs, but when two ports want the same RAM in one cycle, one of them is a
cycle late. That extra cycle is not among the delays the chain release rule of
the interface allows for, and it can only happen to a client whose FIFO holds
two or more responses, which takes a port held by hits or by a low response
ready.

Only the six clients, and the translation unit in MPT and MTT, have RAM words
(``DataMask`` of ``sb_rsp_router``). The prefetcher, the maintenance engine,
and the translation unit in QPC, CQC and SRQC keep tag and status in flops,
and their responses carry no entry. In QPC the FIFOs hold 12,360 bits of
output registers in flops in place of 74,160 bits of FIFO storage.

Data write queue
~~~~~~~~~~~~~~~~

The queue keeps its keys, ages and flags in flops and its lines in two
one-read one-write RAMs, addressed by entry, in every cache (24 lines of 512
bits are over the flop limit too). Each RAM has 32 words, so that no entry
number, not even a random one before reset, addresses past its end. The
retry queue's payload RAM is rounded up to 64 words in the same way.
The S5 write and an install each go to the RAM that holds fewer lines, or one
to each when both write in the same cycle, so the lines spread over both read
ports. An install takes its entry at once but reaches its RAM a cycle later
from a stage register, which keeps the release engine's paths off the RAM
pins.

S2 probes the queue for every way of its set, against the entries as they
will be after the clock edge (an S5 write or an install in that cycle
included, a drain of that cycle left out), and registers each way's entry
and RAM. At S3 the way that the outcome uses only selects among them, and
the entry's RAM is read if S2 held that way, so the line is there for S4 in
the next cycle. A line that is not in the RAM yet (written into the entry
at the edge after S3 by the S5 write two requests ahead or by an install,
or still in the stage register) is copied into a register for S4 instead.

A RAM that is not read back for S3 reads a drain candidate, and the read
back counts as a candidate too. Whether a candidate drains is decided in
the cycle it is read, for the next cycle, and registered, so the banks'
enables and addresses come from registers. It drains if its entry is still
queued then and was not written at this edge, S2 does not hold it, and S2
does not read its bank in the next cycle. The candidate is
the entry that has waited longest. The entry read in the cycle before is
skipped, because it may just have drained, and the second RAM skips entries in
the bank of the first RAM's choice, so that both can drain. Neither rule
applies in the cycle before the idle S3 that the queue asked for or took, so
an aged entry is its RAM's candidate then, unless S3 reads that RAM back in
the same cycle. If both candidates then sit in one bank, the first RAM's
drains and the other stays queued, because a bank takes one line a cycle.
An entry that is rewritten in the cycle of its drain still drains its old
line, because the new line stays queued. The queue therefore drains up to two lines a cycle, and a line
waits at least two cycles from its write to its drain (three for an install). Two lines a cycle is several times
the rate at which lines arrive at the target loads (Budgets, Data write
queue), so we keep two RAMs rather than one per bank.

The PID-indexed RAMs total 262,144 bits of line RAM and 294,912 bits of
payload RAM, 68 KB over the five caches. MTT's payload holds a whole line
with one entry placed in it, and storing only the 8-byte entry would save
8 KB. None of the PID-indexed arrays, the retry queue or the write-back data
carry ECC.

ECC
---

Every tag field and every 64-bit data granule is stored with SECDED check
bits, an extended Hamming code (``sb_secded_pkg``): data bit ``d`` takes the
``d``\ th codeword position that is not a power of two, check bit ``i``
covers the positions with bit ``i`` set, and a last bit holds the parity of
the whole word. The check field is stored above its data, so the tag RAM
word holds way ``w`` at bits ``[w*F +: F]`` with the tag in the low bits of
the field, and a bank word holds granule ``g`` at ``[g*72 +: 72]`` with the
data in the low 64 bits. ``sb_array`` encodes the tag word on every write,
and the data write queue encodes every line it queues (``sb_secded_line_enc``),
so installs and hit merges reach the banks with their check bits.
``sb_array`` decodes on every read. Tags are decoded on the RAM output at S2, before the compare.
Data is decoded at S4 on the output of the one bank that S3 names, for a
request and a scrub alike.

A single-bit error is corrected in the word that the pipeline uses, and the
word goes back to the array: the tag word is rewritten at S3 by the request
that found it (the tag write port is free unless the request takes a way,
and then the word it writes is the corrected one), and a read hit's line
goes into the data write queue at S5 when the queue has room without the
install's spare. A write hit needs nothing extra, because its merged line is
queued anyway.

The tag RAM's write word is encoded field by field before the S3 outcome
is known: the new tag of a miss and the fields of the word as read are
encoded side by side, and the outcome only picks between them for the way
that the miss takes. Double-bit errors change the way state. A tag error drops a clean or dirty
way at S3, and the same request may take that way as an invalid one.

A tag error in a fill-pending or locked way keeps the way, and we make sure
the way is never found under the corrupted tag. A fill-pending way whose tag
is lost is marked, with ``MARK_HIDDEN`` when it has no mark, or in
``lost_q`` when its mark waits for a write-back's B (this only happens in
QPC, after an unlock). From the S3 that finds the error until its install,
the way matches no request. Its chain is still reached through the CAM, the
retry queue or the hidden head, and the install drops the line, unless the
walk hands the lock to a read-lock and installs it locked.

Locked ways are matched against the lock records instead of the tag RAM.
Every held record names its whole line and its way (``lock_held_i``,
``lock_lines_i`` and ``lock_ways_i`` of ``sb_tag_pipe``), and a locked way of
the S3 set matches when its record names the S3 line. Every tag word that S3
or the scrubber writes takes the tags of locked ways from the records, so
the write that follows a tag error already restores a locked way's tag. A
walk that locks a way whose tag was lost leaves the corrupted tag in the
RAM, and the write-unlock rewrites it (``s3_tag_restore``). ``lost_q`` has a
bit per way (2,048 flops in QPC). The other engines never set it, so
synthesis removes it there.

A data error is acted on at S5, from the flags registered at the end of S4
(``s5_single_q`` and ``s5_double_q`` of ``sb_pipe_tail``, one bit per
granule, which S5 reduces). A double-bit error found by a hit makes a dirty way
``LINE_POISONED`` and the hit is answered ST_POISONED. Both changes are
written before the S3 request's own state write and the install, so those
win on the same way. A poisoned way is neither usable nor evictable, and S3
answers every request that matches it with ST_POISONED at the same
priority as a poisoned write-back slot. A line with a double-bit error is
never queued for its bank. A dirty victim with a double-bit error is
written into its write-back slot at S4 as usual, and at S5 the slot is
marked poisoned instead of joining the AW queue, so the line is never
written to the host and later requests find the poisoned slot. In that S5
cycle the slot is still busy, so the buffer's lookup reports it poisoned
from the S5 flag, and an invalidate at S3 then frees it as it would any
poisoned slot. The flags of a line taken from S5 go with it, so a request
right behind, which takes the line from S5, finds the error at its own S5
too.

A request that reads the bank of a way while a hit on that way is at S5
reads the word that hit has just checked. Its errors are acted on as its
own, but they are not counted or recorded again (``s3_repeat_i``), just as
a line taken from S5 is not.

A hit on a clean line refetches it instead. S3 marks a hit as a refetch
candidate (``s4_refetch_q``) when it reads a clean way's bank, takes its
line from S5 behind a candidate at S4, or reads the bank of a way whose hit
at S5 is a candidate. The way of a candidate at S5 still shows the dirty or
locked state that the hits ahead gave it at S3, so the last case does not
look at the state. A candidate that finds the error at S5 invalidates its
way, even if its own write or read-lock or those of the hits ahead of it
made the way dirty or locked at S3, because none of them took effect. It
cancels its response, turns its credit into one held for the retry queue
(``late_hold_valid_i`` of ``sb_rsp_router``) and is pushed into the retry
queue from S5 (``late_valid_i``).

The queue writes the control word of an S3 push at once and its payload
from S5, two cycles later, and only then counts it as an entry. A push from
S5 was granted before the S3 pushes of its own cycle and of the cycle
before, so it takes the slot of the S3 push of the cycle before, if there
was one, and that push and the S3 push of the cycle move one slot on. The
moved push has written only its control word (flops), and its payload goes
to the new slot a cycle later. The candidate's payload is written from S5
into the slot it would take, whether or not it is pushed, so the RAM
address and enable come from registers. For example, with every PID taken,
a clean read hit A is granted in cycle 100 and a miss B to another set in
101. B claims its way at its S3 (104) and writes its control word into slot
7. A finds a double-bit error at its S5 (105) and takes slot 7, and B's
control word moves to slot 8, where its payload lands in 106. The grant
reserves a retry slot for every request in S1 to S5, which covers the push
from S5.

A replay that is a candidate resolves from S5 rather than S3
(``s5_resolve``), so if it refetches it keeps its slot ahead of later
entries of its line, and it is left out of the queue's lookup from its S4.
A read-lock candidate gives its lock back at S5 (``s5_drop_i`` of
``sb_lock_table``), keeping a pending record on a clean line and dropping
it on a dirty one.

While a candidate is at S4 or S5, its way may be dirty or locked only
through writes and read-locks that have not taken effect, so S3 does not
write it back (``s3_way_young``). S3 does not take it as a victim either,
clean or dirty (``victim_young_i`` of ``sb_s3_resolve``), because a later
miss of the candidate's line would then fetch and install the line ahead of
the candidate's replay, which would merge behind it and return newer data
(model_refetch_victim). A miss or claim whose victim it is goes to the retry
queue, a woken miss parks again, and a maintenance request is answered
"again". In the same way, while a
read-lock hit is at S4 or S5 another client's request to its way goes to
the retry queue instead of opening a lock chain behind a lock that may be
given back (``lock_young_i`` of ``sb_s3_resolve``), and a forced unlock
leaves that lock alone (see Forced unlock). These use only the S4 and S5
stage registers and leave the data check out of S3.

Scrubber
~~~~~~~~

``sb_scrubber`` scrubs one line, one way of one set, in every period of
``SCRUB_INTERVAL`` cycles. It takes the first cycle of the period in which
the front end grants nothing and the data write queue neither asks for nor
takes the cycle (``idle_o`` of ``sb_frontend``). Only when the period ends
without such a cycle does it ask the front end for one, on the input that
the data write queue uses for its drain, and never in a cycle in which the
queue asks. At one request per cycle it therefore asks once per period, and
at lower loads it costs no grant slot at all. The empty slot walks down the
pipeline as a scrub of one line:

=====  ============================================================
Stage  Scrub work
=====  ============================================================
S1     tag RAM read of the set (the port is idle in the empty slot)
S2     tag check, pick of the line's bank for S3, probe of the data
       write queue
S3     way states, tag rewrite or way drop, read of the line's bank
       (the write queue drains to other banks in that cycle)
S4     data check of the line if its way is clean, dirty or locked and
       its bank holds the latest copy, granule flags and corrected line
       registered
S5     poison or drop, corrected line into the data write queue,
       counts and error record
=====  ============================================================

Every scrub checks the tag fields of all four ways of its set, while the
data of a way is checked at most once per sweep (not while its line waits
in the write queue, below). The walk takes way 0 of every set in increasing
order from set 0, then way 1 of every set, and so on, so a sweep of QPC's
2,048 lines takes 2,048 periods and a set's tag word is checked four times
in it. The scrub reads its line through the array's ordinary read port, as
a request does, and its decisions at S5 use only registered flags and the
registered line. A line found with a double-bit error is poisoned (dirty)
or dropped (clean) at S5 only if its way is still in the state it had at
the scrub's S3, since a request behind the scrub that changed the way reads
the same line and handles the error itself.

A scrub judges its line only by a bank word that the data write queue is
not about to replace. The bank holds stale data, or after reset whatever
the RAM powered up with, while an install or a write for the way waits in
the queue. The scrub slot probes the queue at S2 for its set as a request
does (``probe_valid_o`` of ``sb_bank_pick``), and the hit of its own way is
registered for S3 (``scrub_queued_o`` of ``sb_bank_pick``). The probe holds
no entry, because the scrub takes no line from the queue. A request granted
one or two cycles before the slot is still at S4 or S5 then, and may queue
a merged or corrected line for the way in the scrub's S3 or S4 cycle. The
tag pipeline finds that push as it finds ``s3_from_s5`` for a request, from
``s5_pushes`` and the S5 set and way, and ``queued_i`` of ``sb_scrubber``
carries both cases. A queued way at S3 clears ``check``, and a push at S4
clears the granule flags as they are registered, so the scrub counts,
records, poisons, drops and queues nothing for that line's data. An install
after the probe needs nothing, because it fills a way that was fill-pending
at the scrub's S3, which the scrub does not check. The tag word has no such
hazard, because tag writes go straight to the tag RAM at S3 and the S4 and
S5 tag registers cover every write that a scrub's S1 read can miss
(``tag_fwd_i``).

The tag pipeline takes the scrubber's tag write into its S4 and S5
forwarding registers like its own. A corrected line is queued only when,
at the scrub's S3, the queue is empty, no write or corrected line of a
request sits in S4 or S5, and no hit on the scrub's set sits in S4, because
then the bank held the latest copy of the line. Lines that are
not corrected that way stay as they are until the next pass or the next
read. The scrubber reads one line at most every six cycles, so it takes a
free cycle only six or more cycles after its last read, and an ask that has
to wait for that or for the queue's own ask is made as soon as it may. The
next period starts in the cycle after an ask, and otherwise periods follow
one another without a gap, so the rate is one line per period.

Counters
~~~~~~~~

The tag pipeline flags the S3 outcomes that count (miss, merge, eviction,
prefetch drop), the hits at S5, and the words in error at S3 (tags) and S5
(data), and the scrubber adds its own. A tag error waits two cycles before
it reaches the error record, so that it arrives after the data errors of
the two requests ahead. ``sb_cache`` registers the flags, counts
them in the next cycle and registers one vector of seven 8-bit increments, and ``sb_csr`` registers it again and
adds it into the 32-bit counters, with the prefetcher's hint drops on the
QPC counter and its MTT drops on the MTT counter. The error record takes
four ECC sources per cache (request tag and data, scrub tag and data) next
to the fill and write-back sources.

Way partitioning
~~~~~~~~~~~~~~~~

Every request carries its function in ``ctl_t.func``, so the retry queue
and the outstanding manager's table keep it with the rest of the request.
The CSR block holds the 64 WAY_MASK registers in flops and sends each
engine the 64 four-bit masks of its cache (``way_mask_i`` of ``sb_cache``).
The front end's grant carries no mask. S1 reads the mask of the granted
request's function, a 64-to-1 select of four bits, and registers it into S2
and then S3 beside the control word, so S3 and the bank pick at S2 see it
from a register. A replay or a woken miss goes through the same S1, which
is what makes the mask current at every grant.

``sb_replace`` takes the mask and the ways held for other misses and gives
two victims from the same PLRU bits: one among the evictable ways in the
mask, and the fallback among every evictable way that is not held. Each is
the lowest invalid way of its group, or else the tree walk restricted to
the group. ``sb_s3_resolve`` takes the first, or the fallback when no way
of the mask is evictable, fill-pending or held, and parks when neither
exists. A prefetch takes the first only and is dropped and counted
otherwise. A claim makes the same choice as a miss. ``sb_tag_pipe`` picks
the dirty flag of both victims before the select, so the mask adds one 2:1
select to the S3 victim path and nothing ahead of the PLRU walk. The S2 bank pick counts a free way as
certain only when it is an invalid way in the mask that is not held, and
otherwise reads every dirty way of the set, in the mask or not, since the
fallback may take one outside it.

The held ways are one bit per way in ``sb_way_state``, beside the line
state, so S3 reads them with its set's row. An install sets the bit in the
same cycle as the line state, so a miss one cycle behind already sees the
way held. The wait queue (``sb_mshr_wait``) keeps for every PID the ways
its parked miss waits for, written at the S3 that parks it (the mask, or
all four ways under the fallback), and the way it holds. An install
(``close_valid_i`` with its set and way) picks the first parked PID after
the last one picked that waits for that way in that set, is not in flight
and holds no other way, holds the way for it and wakes only that PID. A
PID in flight is left out because its S3 may have read the set before the
hold, and a PID that parks at the edge of the install is woken without a
hold for the same reason. If no PID qualifies, the install wakes every
parked PID of the set that waits for the way, as before.

S2 reads the hold of a woken miss by its PID and registers it, so S3 knows
from a flop which held way is its own (``hold_s3_valid_o``). That S3 clears
the held bit whatever its outcome, with one exception: a holder that parks
again only because a hit at S4 or S5 may still refetch its held way
(``cmd_keep_hold_o``) keeps the bit and its hold, and is offered again
whatever the write-back slots. Without this, another function's miss
could take the way once the hit has passed. If the miss did not take the way, the
wait queue registers the end of the hold and wakes, in the next cycle, the
PIDs of the set that wait for that way, the holder excepted. A miss that
parked at the holder's S3 because the way was still held is parked by then,
so it is woken too.

For example, functions A and C both have mask 0x1. A's miss to set 9 parks
with wait ways 0x1 while way 0 is fill-pending for C. C's install of way 0
holds it for A and wakes A. C's next miss to set 9 reaches S3 a cycle later,
sees way 0 held, and parks with wait ways 0x1. A's S3 takes way 0, so no
wake follows, and C's miss is woken by A's install.

Maintenance never allocates and ignores the mask. A way that is poisoned,
locked, lost or awaiting a B is not a reason to park, so a miss whose mask
holds only such ways takes the fallback at once.

The RTL differs from Interface, Way partitioning, in three details, each to
keep the wake-up argument simple:

* an install whose set has no qualifying PID (all of them in flight or
  holding another way) wakes every parked miss that waits for its way and
  holds nothing, where the specification would hold the way for one of
  them,
* a held way counts like a fill-pending way for the choice between parking
  and the fallback only for other misses. The holder's own held way is
  simply a victim for it, because its hold ends at that same S3,
* the end of a hold does not wake the holder itself, which has just
  resolved against the set.

Each engine sends the CSR block at most one counted hit per cycle, with its
function. ``sb_pipe_tail`` flags a counted hit at S5 of a client, a
write-unlock or the translation unit, and ``sb_cache`` registers it with
the other counter flags (``func_hit_valid_o``, ``func_hit_func_o``). The
CSR block registers it and adds one to the counter of that function in the next
cycle, one incrementer per cache, so the counters lag the hit by three
cycles. The 320 counters are flops. The read select over them and the masks
is registered in the APB setup phase, so the access phase reads a flop.

The setup phase registers more than the read data. It also keeps which of
the two areas the address falls in, the function and cache numbers, and
whether the write data leaves a mask field zero. The access phase then
takes PSLVERR and the write enables of the 384 words from those flops, and
only the write data comes straight from the APB port. We rely on APB
keeping the address and write data stable from setup to access, which the
CSR block's assertions check. The other registers keep their decode in the
access phase. A write to a FUNC_HIT counter wins over the increment of that
counter in the same cycle. Because a read of the two areas returns the
value captured in the setup phase, a hit counter is read at most one cycle
older than the other registers, well within the eight cycles the counters
may lag.

``sb_top`` connects the masks and the hits of every engine through
``sb_cache_engine.svh`` and adds ``db_func_i`` beside ``db_qpn_i``. The
maintenance engine's requests keep ``func`` at zero, which the engines
ignore since maintenance never allocates.

Budgets
-------

The figures below are targets and planning estimates from arithmetic. The
miss lifetimes and occupancies that the retry queue is sized from are
measurements and name the make target that produced them.

Clock
   3.0 ns (333 MHz) at the ASAP7 slow corner. A 32-bit add takes about
   1.1 ns there, so the 64-bit host address add has an adapter stage to
   itself, and the S3 resolution (CAM compare over up to 128 PIDs, the
   outcome order and PID allocation from a registered candidate) is the
   stage to watch.

Hit latency
   Exactly five cycles from grant to response valid, one per stage (grant in
   ``t``, S1 to S5 in ``t+1`` to ``t+5``). No stage stalls, so the figure
   holds under any load.

Chain release
   With ``f`` the cycle of the last R beat, the head is marked complete and
   queued in ``f+1``, the release engine selects it and reads its line and
   payload in ``f+2``, answers it into the client FIFO in ``f+3``, and the
   response is at the port in ``f+4``. Each later entry follows one cycle
   behind, so the ``n``\ th entry is at its port by ``f+n+3``. This assumes
   the engine idle in ``f`` and the clients' ports free. Each cycle one of
   those ports carries a hit or another chain's response delays that
   client's later entries by one.

PID hold time
   A head holds its PID from S3 (``t+3``) to the departure of its response.
   That is about 3 cycles to the AR handshake, 333 cycles of host latency,
   3 more beats for QPC, 4 cycles from the last beat to the port, and a
   cycle or two for the tail and the PID return, about 347 cycles for QPC.
   Measured from the grant, the lifetime of a miss is 352 cycles in QPC and
   347 in the other caches (see Misses in flight), and those are the
   figures the budgets below use. A merged request holds its PID for less,
   from its S3 to its release.

Offered load
   One request per cycle for QPC, MPT and MTT and one per two cycles for
   CQC and SRQC, at miss rates of 15% (30% for MTT). These are the rates the
   PID counts were sized for. A miss here is any request that needs a PID,
   merges included.

Misses in flight
   A miss holds a PID, or a retry slot while it waits for one, from its
   grant until its response has left and the PID is back in the pool. We
   call that its lifetime ``T``. In shortened throughput runs of
   ``make targets`` at cc8d88b (6,000 requests per cache after the warm-up,
   30% writes) the grant-to-response time of a miss averaged 351.3
   cycles in QPC (four beats) and 345.9 in MPT (one beat), with an SD of
   under four cycles. Adding the cycle in which the PID returns, we size
   with ``T`` = 352 for QPC and 347 for the other caches. Each request is a
   miss with probability ``q``, so the misses in flight ``N`` are the misses
   among the last ``T`` requests, binomial with mean ``q T`` and standard
   deviation ``sqrt(T q (1-q))``.

   =========  =====  =====  ===  ======  =====  ================  ===========
   Cache      q      PIDs   T    Mean N  SD     Mean + 6 SD       P(N > PIDs)
   =========  =====  =====  ===  ======  =====  ================  ===========
   QPC        0.15   64     352  52.8    6.70   93.0              4.3%
   MPT        0.15   64     347  52.1    6.65   92.0              3.3%
   CQC, SRQC  0.075  32     347  26.0    4.91   55.5              9.6%
   MTT        0.30   128    347  104.1   8.54   155.3             0.25%
   =========  =====  =====  ===  ======  =====  ================  ===========

   The same runs sampled ``N`` every cycle: QPC mean 50.7, SD 7.5, MPT mean
   54.2, SD 6.1, and SRQC mean 26.4, SD 4.9. QPC's SD is larger than the
   binomial figure, so for QPC we size with 7.5.

   So the pool is empty a few percent of the time at these loads, and the
   misses that arrive then, or while only the last PID is left, wait in the
   retry queue.

Retry queue
   A miss that finds no PID it may take takes a retry slot, so a cache holds up
   to ``PIDs + R`` misses with ``R`` retry slots. The grant keeps a slot free
   for each of the five requests in S1 to S5 that may push (a hit that
   finds a double-bit error is pushed from S5), and the free count it
   compares is a register that does not yet see an entry leaving in that
   cycle, so request ready can drop once ``N`` reaches
   ``C = PIDs + R - 6``. A returned PID counts as held until a waiting miss
   binds it, which takes one or two cycles per PID. We size ``R`` so that
   ``C`` is at least six standard deviations above the mean.

   =========  =====  ==  ===  ======================================
   Cache      PIDs   R   C    C against the mean
   =========  =====  ==  ===  ======================================
   QPC        64     40  98   6.0 SD of 7.5 (6.7 of the binomial SD)
   MPT        64     40  98   6.9 SD
   CQC, SRQC  32     40  66   8.1 SD
   MTT        128    48  170  7.7 SD
   =========  =====  ==  ===  ======================================

   CQC and SRQC get 40 like QPC and MPT, because their payloads are small.
   The binomial leaves out that a miss waiting for a PID
   lives longer. A queue model that carries the wait over one lifetime
   put ``N >= C`` at about 3e-8 of the cycles for QPC, 8e-9 for MPT and
   7e-8 for CQC and SRQC, with ``C`` one higher than now (the grant then
   kept slots for S1 to S4 only). That model was not run again. One slot
   less raises these figures by about the factor that one step down the
   normal tail is worth at these distances, ``exp(z / SD)`` with ``z`` the
   distance in SD at the old ``C``, which is 2.3 for QPC, 2.9 for MPT, 5.5
   for CQC and SRQC and 2.5 for MTT. A run of 22,000 cycles then reaches
   ``C`` with a chance between about 5e-4 (MPT) and 8e-3 (CQC, SRQC) per
   cache and mix, an estimate from arithmetic. The
   long runs report the largest ``N`` they saw.

   The control words, ways and flags (about 60 bits a slot) and the older
   entry matrix (``R`` x ``R`` bits) stay in flops, under 2,900 and 2,304
   bits in MTT, and the payload is in the queue's RAM. The free count is
   registered (``free_o``), so the grant compares a register with the count
   of five stage flags.

   A miss that finds no PID it may take claims its way and binds a PID
   later without a replay (rule f), so it takes no second grant slot. Only merges
   that find no PID, requests behind a waiting entry of their line and
   misses with no write-back slot are replayed, and at one request per
   cycle each such replay is a refused request. The target mix has no
   merges, since every miss is to a new line. CQC and SRQC are offered one
   request per two cycles, and a replay that meets a new request waits for
   the idle cycle after it, so at that load a replay refuses no request.

Data write queue
   Lines enter the queue from S5 (a write hit to a line not queued), from
   the release engine (every install of a fill) and from the scrubber (at
   most one corrected line per ``SCRUB_INTERVAL``, none at reset). With a
   share ``w`` of writes, ``h`` of hits and ``p`` requests per cycle, new
   entries arrive at no more than ``lambda = p (w h + q)`` per cycle, and a
   write to a queued line merges into its entry. At 30% writes that is
   0.405 for QPC and MPT, 0.51 for MTT and 0.20 for CQC and SRQC.

   A hit reads one bank. A miss reads one bank per dirty way of its set
   when the set has no free way, about 1.6 of four at 30% writes (0.4 of
   the lines dirty), and so does a request right behind another in the same
   set, which is rare at these loads except in runs on one line. With lines spread over the banks, a bank is read in
   about ``h/4 + 0.4 m`` of the cycles at one request a cycle, with ``m``
   the miss share: 0.27 for QPC and 0.30 for MTT. Each RAM offers one
   candidate a cycle, the oldest of its entries, and the entry read in the
   cycle before is skipped, so the oldest entry of a RAM is tried at least
   every other cycle. A try fails when its bank is read in the next cycle
   or when the RAM is taken by an S3 read back (at most 1/4), so with
   probability of about 0.55 at most. The two RAMs drain more than one
   line per cycle on average, twice ``lambda`` in MTT, so two candidates
   per cycle are not the limit.

   Age. An entry that reaches 48 cycles has failed about 22 tries in a row,
   with a chance of about ``0.55^22``, 2e-6, per entry. A full-length run
   queues about 10,000 entries per cache and mix, so the queue takes a free
   cycle (which costs nothing) in about one run in 50, and asks for one at
   64 cycles (30 tries, ``0.55^30``, 1.6e-8 per entry) in about one run in
   6,000.

   Depth. A grant of a write needs ``Q + F + 2 <= D``, with ``Q`` the
   queued entries, ``F`` the new writes in S1 to S5 and ``D`` the depth. An
   entry waits two cycles (three for an install) and then about two tries
   of two cycles, so ``W`` is about 6 cycles and ``Q`` is near Poisson with
   mean ``lambda W``. ``F`` is binomial over five stages with the write
   share. For MTT, the worst case, ``Q`` has mean 3.1 and ``F`` mean 1.5
   (SD 1.0), so ``Q + F`` has mean 4.6 and SD 2.0, and ``Q + F + 2`` is
   18.7 at six SD. QPC and MPT give 17.1 and CQC and SRQC 12.1. We use
   ``D`` = 24 in every cache, which puts the room check at 8.6 SD or more.
   The estimate is pessimistic, because a write to a line already queued
   or in flight needs no entry of its own. With the earlier eight entries,
   which it puts under one SD, a QPC run of 10,000 cycles refused one grant
   for room (``Q`` = 4 with three new writes in flight).

   Twenty-four lines are over the flop limit in every cache, so every queue
   keeps its lines in two RAMs (see RAMs).

Write-back slots
   A dirty victim holds its slot from S3 of its miss to the B response. That
   is about 333 cycles of host write latency plus the AW and W handshakes
   (one beat, or four for QPC), the B register and a few cycles of
   arbitration, and we plan with 353 cycles, a little above the lifetime of
   a miss (see Misses in flight). With 30% of the
   requests writes, about 0.4 of the victims are dirty, so the slots are
   taken at ``0.4 q`` per cycle and Little's law gives the mean in use.

   =========  ======  =====  =====================  ============  ===========
   Cache      0.4 q   Slots  Mean                   SD (Poisson)  P(N > slots)
   =========  ======  =====  =====================  ============  ===========
   QPC, MPT   0.06    32     0.06 x 353 = 21.2      4.6           1.0%
   CQC, SRQC  0.03    16     0.03 x 353 = 10.6      3.3           4.2%
   MTT        0.12    64     0.12 x 353 = 42.4      6.5           0.07%
   =========  ======  =====  =====================  ============  ===========

   A miss that finds no free slot goes to the retry queue and costs a grant
   slot when it is replayed, so the slots are sized near two
   standard deviations above the mean or better. Slot numbers go out in the
   PID field of the AXI ID, so at most 128 slots fit.

AXI read bandwidth
   One 64-byte beat per cycle at 333 MHz is 21.3 GB/s. At the offered loads
   QPC needs 0.15 x 4 = 0.60 beats per cycle, MPT 0.15, MTT 0.30, CQC and
   SRQC 0.075 each. One cache at a time fits, and all five together need 1.20
   beats per cycle, more than the port carries. That mix is reported but is
   not the target. Write-backs use AW and W, which are separate channels.

Ports between units
-------------------

The engine's units are connected in ``sb_cache`` by these signals. ``ctl_t``
is defined in ``sb_pkg``. Data and masks are whole lines, with the entry
already placed at its offset by the adapter.

Front end to pipeline (``sb_frontend`` to ``sb_tag_pipe``)
   ``s1_valid_o``, ``s1_ctl_o`` (ctl_t), ``s1_data_o`` [LineBits],
   ``s1_mask_o`` [LineBytes], the S1 registers of the grant made in the
   cycle before. ``s1_valid_o`` and ``s1_ctl_o`` are reset, the data and
   mask are not. The pipeline issues the tag RAM read from them
   (``tag_rd_en_o`` is ``s1_valid_i``, ``tag_rd_set_o`` the set of
   ``s1_ctl_i``), looks up the function's way mask and counts a write in
   flight for the data write queue.

Front end to router and engine (grant cycle)
   ``grant_valid_o``, ``grant_requester_o`` and ``grant_replay_o`` (the
   grant is a replay, which keeps the credit of its first grant).
   Combinational in the grant cycle, because the router takes a credit
   in that cycle. ``sb_cache`` takes the forced-unlock record of its owner
   check from ``s1_valid_o`` and ``s1_ctl_o`` (see Locks, Forced unlock).

Front end inputs
   Requesters ``req_valid_i`` / ``req_ready_o`` / ``req_i`` (9, req_t),
   unlock lanes ``unlock_valid_i`` / ``unlock_ready_o`` / ``unlock_i`` (6,
   req_t), retry replay ``replay_valid_i`` / ``replay_ready_o`` /
   ``replay_ctl_i`` / ``replay_data_i`` / ``replay_mask_i``, wake
   ``wake_valid_i`` / ``wake_ready_o`` / ``wake_ctl_i`` (the pid field holds
   the parked PID), ``weight_i`` [9][WeightWidth], ``table_size_i`` [32],
   ``credit_ok_i`` [9], ``replay_room_i`` [9] (the requester's FIFO and
   pipeline have a slot outside the retry queue's credits), ``skip_grant_i``
   [9], ``retry_free_i`` (free retry slots, a register that counts the
   pushes in flight and not the entry leaving this cycle, reset to the
   depth), ``dwq_free_i`` (all ones when the queue's own room check passes
   and zero when it does not, see below), ``dwq_drain_i`` (grant nothing
   this cycle).
   Its output ``idle_o`` is high in a cycle in which it could grant and
   granted nothing, and the data write queue and the scrubber take such a
   cycle in place of asking for one. The queue takes it first
   (``idle_take_o`` of ``sb_dwq``), and the scrubber's ``take_block_i``
   keeps the scrubber off a cycle the queue took. Priority: replay, wake, unlock lanes, then WRR
   over the nine requesters, except that an offered replay gives way once
   to a new request (unlock lane or requester) when no wake is offered. The
   replay then goes ahead of every new request until it is granted, so new
   requests pass each replay at most once. The front end keeps its own
   five-deep record of granted requests that may push the retry queue (S1
   to S5) and its own five-deep record of granted writes, and grants a new
   request only if ``retry_free_i`` exceeds the first count and
   ``dwq_free_i`` exceeds the second. The write queue's room check is the rule of the data banks
   above, ``Q + F + 2 <= D``, with ``F`` the writes in S1 to S5 to lines
   that have no entry yet, so it keeps the install's entry. A replay or wake needs no retry slot. A replay also needs no
   credit and ignores ``skip_grant_i``, because the request kept the credit
   of its first grant while it waited. It waits only for ``replay_room_i``
   of its own requester. The outstanding manager offers a
   wake that parked again for want of a write-back slot only while one is
   free. The front end checks no slot for a wake.

S3 to MSHR (``sb_tag_pipe`` to ``sb_mshr``)
   Lookup, combinational: ``lookup_line_i`` [LineIdxBits] gives
   ``lookup_hit_o``, ``lookup_pid_o`` (the head) and ``lookup_parked_o``.
   Command, taking effect at the clock edge: ``cmd_valid_i``, ``cmd_i``
   (``mshr_cmd_e``: ``CMD_MISS`` new head with a way, ``CMD_PARK`` new head
   with no way, ``CMD_APPEND``, ``CMD_UNPARK`` woken head gets a way,
   ``CMD_REPARK`` woken head parks again), ``cmd_pid_i`` (new PID, or the
   woken head's), ``cmd_head_i`` (for appends), ``cmd_line_i``,
   ``cmd_way_i``, ``cmd_ctl_i``, ``cmd_wb_wait_i`` / ``cmd_wb_slot_i`` (the
   fetch waits for that slot), ``cmd_keep_wake_i`` (a repark for want of a
   write-back slot keeps its wake pending), ``cmd_data_i`` / ``cmd_mask_i``
   (write payload, stored in the payload RAM at ``pay_wr_pid_i`` when
   ``pay_wr_valid_i`` is high, which every new write entry raises with its
   own PID). A second source, the bind
   of a claimed retry head, issues a ``CMD_MISS`` (new PID from the pool,
   line, way, control word and payload from the queue, no write-back
   wait) in a cycle where S3 issues no command, and S3 may take no PID in
   the cycle after a bind it turned away (Claims and the kept PID). The
   claim gave its credit back at its own S3, as any miss does, so the bind
   returns none.

MSHR to pipeline
   Install ``inst_valid_o`` / ``inst_ready_i`` with ``inst_line_o``,
   ``inst_way_o``, ``inst_dirty_o``, ``inst_fail_o`` (way returns to
   invalid, no data), ``inst_data_o`` [LineBits]. The pipeline accepts a
   good install only when the data write queue has room for it beyond the
   writes already granted, and a failed one at once. Grants always leave
   that entry free. The state change and the queue
   push happen at the same edge as the CAM entry is cleared.

MSHR and the write-back buffer
   ``wb_busy_i`` [slots] (slot holds a line whose B has not returned),
   ``wb_poisoned_i`` [slots], ``wb_free_i`` (a slot is free), and the
   allocation that the buffer takes at S3 in the same cycle,
   ``wb_alloc_valid_i``, ``wb_alloc_slot_i`` [SlotBits] and
   ``wb_alloc_line_i`` [LineIdxBits] (the buffer's ``alloc_valid_i``,
   ``alloc_slot_o`` and ``alloc_line_i``). A head waiting on slot ``s``
   issues its fetch once ``!(wb_busy_i[s] && same)``, and fails its chain
   with the poisoned status when ``wb_poisoned_i[s] && same``, where
   ``same`` says that the slot still holds the head's line. The check is a
   level each cycle, so a B that arrives between S1 and S3 of the request is
   never missed. A parked head records its slot too, and a head that has
   seen its slot poisoned stays marked after the slot is freed (hazard rule
   g). The wait queue offers a wake that parked for want of a slot only
   while ``wb_free_i`` is high.

   ``same`` is a flop per PID (``wb_match_q``), not a compare of the slot's
   line, and the MSHR does not take the slots' lines. A slot's line
   register changes only at reset and when the slot is allocated, and only
   a free slot is allocated. The flop is set whenever the PID records a
   slot (a new head, or a woken head that takes a way), because S3 found
   the PID's line in that slot in the same cycle: the lookup matches only
   a slot that is not free, and such a slot is not allocated in that
   cycle. At each allocation of the PID's recorded slot the flop takes the
   compare of the allocated line with the PID's line. When a PID records a
   new slot at the same edge as its old slot is allocated, the new record
   wins. So for every PID whose wait is set the flop equals, in every
   cycle, the compare of the slot's line with the PID's line, and the
   fetch and the poisoned pick see the same values as with that compare.
   The flop is reset with the wait bits.

   The compare of the slot's line needed a select of one slot's line out
   of every slot for each PID, in series with the fetch offer and the
   poisoned pick. At MTT's 128 PIDs and 64 slots that was the longest path
   of the outstanding manager and the most of its wiring. The flop instead
   takes a compare of the S3 allocation's line with every PID's line and a
   compare of the allocated slot with every recorded slot, both of which
   end in the flops.

MSHR fetch and fill
   ``fetch_valid_o`` / ``fetch_ready_i`` / ``fetch_pid_o`` /
   ``fetch_line_o``. Fill beats ``rbeat_valid_i``, ``rbeat_pid_i``,
   ``rbeat_data_i`` [512], ``rbeat_resp_i`` (the beat's AXI RRESP); never
   refused. Beats of one PID arrive in line order. A fill is complete after
   ``LineBeats`` beats. It fails if any beat is SLVERR or DECERR, and it
   keeps the response of its first failed beat. One cycle after the last
   beat of a failed fill the MSHR raises ``fill_err_valid_o`` for a cycle
   with ``fill_err_resp_o`` (that first failed response) and
   ``fill_err_line_o`` (the line index).

MSHR to router (released responses)
   ``rel_valid_o``, ``rel_requester_o``, ``rel_pid_o``, ``rel_ctl_o``,
   ``rel_status_o``, ``rel_line_o``; the router answers in the same cycle
   with ``rel_accept_i``. Accepted responses enter the client FIFO.
   Otherwise the MSHR writes the line to the PID's line RAM slot in that
   cycle and the router queues the PID. The MSHR raises ``rel_valid_o`` only
   in a cycle where that write is possible. The router drains a spilled PID
   with ``spill_rd_valid_o`` / ``spill_rd_ready_i`` / ``spill_rd_pid_o``,
   the line, ctl and status returning one cycle after the handshake on the
   MSHR's ``spill_rd_line_o`` / ``spill_rd_ctl_o`` / ``spill_rd_status_o``
   (one response word ``spill_rd_rsp_i`` at the router), and reports
   ``spill_done_o`` / ``spill_done_pid_o`` once the response is in the FIFO.

MSHR wait queue
   ``wake_valid_o`` / ``wake_ready_i`` / ``wake_ctl_o`` / ``wake_line_o``.
   Every parked head keeps the ways it waits for (``cmd_wait_ways_i``). An
   install or failed install of way W in set S holds W for one parked head
   of S that waits for W and is neither in flight nor holding another way,
   and marks only that head wake-pending (``inst_hold_o`` to the way
   states). With no such head it marks every parked head of S that waits
   for W, which are then in flight or holding. A head parking in that same
   cycle is marked if it waits for W. The holder is picked round-robin from
   the PID after the last one picked. An unlock, an unmarked way or an
   invalidate in S marks every parked head of S. A pending head not in
   flight is offered. Pending heads
   are offered round-robin, starting from the PID after the last one
   offered, so that no pending head waits behind another head offered
   twice. A head that
   parked again for want of a write-back slot (``cmd_keep_wake_i``) is
   offered only while ``wb_free_i`` is high, and a wake of it clears that
   condition. The hold of the head at S2 is read by its PID
   (``hold_query_pid_i``) and registered for its S3 (``hold_s3_valid_o``,
   ``hold_s3_way_o``). The head's unpark or repark ends the hold, and when
   the unpark did not take the held way, the heads of S that wait for it,
   other than the holder, are marked in the next cycle.

PID pool
   ``alloc_i`` (S3 or a bind takes ``pid_o`` this cycle, never both),
   ``pid_o`` (registered), ``avail_o``, ``spare_o`` (two or more free, the
   PIDs that S3 may take), ``free_count_o``, ``free_mask_i``
   [pids] (any number freed in one cycle, all from the MSHR), and
   ``above_reserve_o``, high while more PIDs are free than ``pid_reserve_i``
   asks to keep. The bitmap resets to all free. A head's PID is freed only when its chain has closed and its own response has left
   for the client FIFO. A chained PID is freed when its response has entered
   the FIFO, or at release for an entry with no response. A freed PID is
   registered in the pool and can be taken again from the second cycle
   after the MSHR frees it.

Retry queue
   ``stage_valid_i`` (a new request is at S3; its control word and line
   are written into the next free slot), ``push_valid_i`` / ``push_ctl_i``
   from S3 with the payload two cycles later from S5 (``s5_data_i`` /
   ``s5_mask_i``), ``late_stage_i`` / ``late_valid_i`` / ``late_ctl_i`` /
   ``late_own_i`` (a candidate at S5 and its push, see ECC),
   ``flight_leave_i`` (the replay in flight is a candidate at S4 or S5),
   ``push_claim_i`` /
   ``push_way_i`` (a claimed miss and its way), ``lookup_line_i`` /
   ``lookup_hit_o`` at S3, ``replay_*`` to the front end, ``bind_valid_o``
   / ``bind_ready_i`` / ``bind_ctl_o`` / ``bind_way_o`` (a claimed head,
   or a claimed entry passing an unclaimed head, with a PID free, taken
   when S3 issues no command; its payload is on ``replay_data_o`` /
   ``replay_mask_o``), ``pid_avail_i`` (a PID is free, for binds),
   ``pid_free_i`` (a PID that S3 may take, for replays), ``claim_block_o``
   (S3 must not let a miss claim), ``resolve_valid_i`` /
   ``resolve_keep_i`` at the replay's S3 (keep: back to the queue, the
   entry stays at the head), ``resolve_wb_i`` (sent back for want of a
   write-back slot), ``lost_mark_i`` / ``lost_line_i`` (a maintenance
   request at S3 frees a poisoned slot of that line or drops its poisoned
   way) and ``replay_lost_o`` (the replay in flight is to be answered
   ST_POISONED, hazard rule g), ``free_o``. The resolve, the bind and a push from S5
   are registered and take effect one cycle later, and an S3 push two
   cycles later. ``free_o`` is a register that already counts every slot
   taken but sees an entry leave a cycle late. One replay is in flight at a time, and the next is offered
   at the earliest two cycles after the S3 of the last. The head is offered
   as a bind if it is claimed and ``pid_avail_i`` is high, and as a replay
   if it is not and ``pid_free_i`` is high, so a claimed entry never passes
   through the pipeline again.
   A head that was sent back for want of a write-back slot also waits for
   ``wb_free_i``, so slots that stay poisoned hold up only the requests
   that need one. ``room_i`` (the router's ``replay_room_o``) tells the
   queue which clients have room for a replay's response, so that entries
   can pass a head that lacks it (see Passing a stuck head).

Router
   S5 response ``s5_valid_i`` / ``s5_requester_i`` / ``s5_rsp_i`` (rsp_t),
   credit return at S3 for requests that leave no S5 response
   ``credit_ret_valid_i`` / ``credit_ret_requester_i``, grant
   ``grant_valid_i`` / ``grant_requester_i`` / ``grant_held_i``, ports ``rsp_valid_o`` /
   ``rsp_ready_i`` / ``rsp_o`` (9), ``credit_ok_o``, ``skip_grant_o``. The
   S5 response of client c owns c's port in its cycle and falls into the
   FIFO when ready is low. A replay's S5 response (``s5_queue_i``) falls into
   the FIFO too, and leaves the port idle in that cycle, when responses of c
   already wait in the FIFO or the line RAM. A request that waited in the
   retry queue behind a lock or a fill may hit on its replay just after the
   walk has closed, while the walk's responses to c still wait, and must not
   pass them. ``skip_grant_o[c]`` is high when c's FIFO is not
   empty and an S5 response took c's port this cycle. A request that S3
   sends to the retry queue keeps its credit (``credit_hold_valid_i``), and
   its replay is granted with ``grant_held_i`` high and takes no new one.
   The credit comes back when its response leaves the port, or at the S3
   of the replay that leaves no S5 response. A request that claims a way
   with no PID free waits in the retry queue for its bind, but returns its
   credit at its S3 like any miss and is answered at release. Released responses and spill
   drains count only the credits outside the retry queue, because a client
   whose credits all wait there would otherwise keep the released responses,
   and so the PIDs, that those requests need.

Write-back buffer
   Allocation at S3 ``alloc_valid_i`` / ``alloc_slot_o`` / ``alloc_line_i``,
   victim data at S4 ``vdata_valid_i`` / ``vdata_i`` (into the slot
   allocated at S3), ``vdata_poison_i`` at S5 (the victim has a double-bit
   error, so the slot is kept poisoned instead of written back),
   lookup at S3 ``lookup_line_i`` / ``lookup_hit_o`` / ``lookup_slot_o`` /
   ``lookup_poisoned_o``, read issued at S3 ``rd_valid_i`` / ``rd_slot_i``
   with the line at S4 on ``rd_data_o``, host side
   ``lookup_due_o`` (the slot is poisoned by this cycle's S5 check only),
   ``aw_valid_o`` / ``aw_ready_i`` / ``aw_slot_o`` / ``aw_line_o``,
   ``w_valid_o`` / ``w_ready_i`` / ``w_data_o`` / ``w_last_o``,
   ``b_valid_i`` / ``b_slot_i`` / ``b_err_i``, and ``wb_busy_o``,
   ``wb_poisoned_o``, ``wb_line_o``, ``free_o``. For maintenance it also
   takes ``alloc_maint_i``, ``alloc_keep_i`` and ``alloc_way_i`` with an
   allocation and ``release_valid_i`` / ``release_slot_i`` (an invalidate
   that frees a poisoned slot), and gives ``lookup_maint_o``,
   ``mark_b_valid_o`` / ``mark_b_line_o`` / ``mark_b_way_o`` (the B of a
   line that write back all left cached), ``maint_busy_o`` and
   ``maint_err_o`` (see Maintenance engine). The lines are kept in a
   one-read one-write RAM. A read hit takes its read port at S3, and the W
   stream reads one beat at a time in the other cycles into a two-entry beat
   FIFO, so W waits a cycle whenever S3 reads. A read hit on the slot that
   S4 is filling in the same cycle is not in the RAM yet
   (``lookup_fresh_o``), so the pipeline takes that line from S5 instead.

Lock ports (QPC)
   The lock table is described under Locks. The MSHR takes the unlock's line
   at S4 (``unlock_rel_valid_i``, ``unlock_rel_pid_i``,
   ``unlock_rel_line_i``), reports its stage room (``unlock_stage_free_o``),
   wakes a set on an unlock with no chain (``unlock_wake_valid_i``,
   ``unlock_wake_set_i``), marks an install as locked for a client
   (``inst_lock_o``, ``inst_owner_o``) and holds a read-lock's answer on
   ``own_wait_i`` and ``own_hold_i``. The retry queue takes ``push_own_i``
   with each push and ``lock_held_i`` and ``own_clear_i`` from the lock
   table, and gives ``own_wait_o`` per client. The front end takes
   ``lock_owner_req_i``, ``lock_owner_unlock_i``, ``unlock_stage_free_i``
   and ``unlock_wait_i``. In the other engines these are tied off and the
   lock table is not built.

Engine to AXI master (one set per cache)
   Fetch ``ar_valid`` / ``ar_ready`` / ``ar_addr`` [64] / ``ar_pid``; fill
   beats ``r_valid`` / ``r_pid`` / ``r_data`` / ``r_resp`` (never refused);
   write-back ``aw_valid`` / ``aw_ready`` / ``aw_addr`` / ``aw_slot``,
   ``w_valid`` / ``w_ready`` / ``w_data`` / ``w_last``, ``b_valid`` /
   ``b_slot`` / ``b_resp``. The responses are the 2-bit AXI codes, so the
   engine can tell SLVERR from DECERR. The engine gives whole lines
   (``LineBeats`` beats at the line's host address). The master splits at
   4 KB, keeps every piece under one ID, counts the beats of a read across
   its pieces and reports one B per write-back. A split write-back reports
   the first failed response of its pieces, or OKAY if none failed.

Engine to CSR
   ``table_base_i`` [64], ``table_size_i`` [32], ``weight_i``,
   ``pid_reserve_i`` [8], ``scrub_interval_i`` [16], the event outputs
   ``err_valid_o``, ``err_kind_o`` (``err_kind_e``) and ``err_index_o``, one
   of each per error source (``NumErrSources``, six), and the counter
   increments ``count_o`` (see Counters). Source ``ErrSourceFill`` carries
   the MSHR's failed fills and source ``ErrSourceWriteBack`` the failed B
   responses, in the cycle of the B, and the index of both is that of the
   line's first entry (the line index shifted left by ``OffsetBits``). The
   four ECC sources follow them (``ErrSourceEccTag``, ``ErrSourceEccData``,
   ``ErrSourceScrubTag``, ``ErrSourceScrubData``), where a tag error gives
   the set number and a data error the line's first entry. Several sources can fire in
   one cycle, and the CSR block takes every source of every engine in that
   cycle. It records the lowest-numbered cache and, within it, the
   lowest-numbered source, so the fill goes before the write-back, and sets
   OVERFLOW when more than one enabled error arrives.

Engine ports
------------

``sb_cache`` has these parameters and ports. Each per-context module has
the same ports with its context's request and response types.

==========  ==========  ====================
Parameter   Kind        Default
==========  ==========  ====================
``CFG``     ``cfg_t``   ``CfgQpc``
``req_t``   type        ``qpc_req_t``
``rsp_t``   type        ``qpc_rsp_t``
==========  ==========  ====================

=====================  =====  ================================================
Port                   Dir    Type
=====================  =====  ================================================
``clk_i``              in     ``logic``
``rst_ni``             in     ``logic``
``req_valid_i``        in     ``logic [NumRequesters-1:0]``
``req_ready_o``        out    ``logic [NumRequesters-1:0]``
``req_i``              in     ``req_t [NumRequesters-1:0]``
``rsp_valid_o``        out    ``logic [NumRequesters-1:0]``
``rsp_ready_i``        in     ``logic [NumRequesters-1:0]``
``rsp_o``              out    ``rsp_t [NumRequesters-1:0]``
``unlock_valid_i``     in     ``logic [NumClients-1:0]``
``unlock_ready_o``     out    ``logic [NumClients-1:0]``
``unlock_i``           in     ``req_t [NumClients-1:0]``
``ar_valid_o``         out    ``logic``
``ar_ready_i``         in     ``logic``
``ar_addr_o``          out    ``logic [AxiAddrWidth-1:0]``
``ar_pid_o``           out    ``logic [PidWidth-1:0]``
``r_valid_i``          in     ``logic``
``r_pid_i``            in     ``logic [PidWidth-1:0]``
``r_data_i``           in     ``logic [AxiDataWidth-1:0]``
``r_resp_i``           in     ``logic [AxiRespWidth-1:0]``
``aw_valid_o``         out    ``logic``
``aw_ready_i``         in     ``logic``
``aw_addr_o``          out    ``logic [AxiAddrWidth-1:0]``
``aw_slot_o``          out    ``logic [PidWidth-1:0]``
``w_valid_o``          out    ``logic``
``w_ready_i``          in     ``logic``
``w_data_o``           out    ``logic [AxiDataWidth-1:0]``
``w_last_o``           out    ``logic``
``b_valid_i``          in     ``logic``
``b_slot_i``           in     ``logic [PidWidth-1:0]``
``b_resp_i``           in     ``logic [AxiRespWidth-1:0]``
``table_base_i``       in     ``logic [AxiAddrWidth-1:0]``
``table_size_i``       in     ``logic [31:0]``
``weight_i``           in     ``logic [NumRequesters-1:0][WeightWidth-1:0]``
``pid_reserve_i``      in     ``logic [7:0]``
``err_valid_o``        out    ``logic [NumErrSources-1:0]``
``err_kind_o``         out    ``err_kind_e [NumErrSources-1:0]``
``err_index_o``        out    ``logic [NumErrSources-1:0][IndexWidth-1:0]``
``maint_rsp_valid_o``  out    ``logic``
``maint_rsp_again_o``  out    ``logic``
``maint_rsp_index_o``  out    ``logic [IndexWidth-1:0]``
``maint_wb_busy_o``    out    ``logic``
``maint_wb_err_o``     out    ``logic``
``scrub_interval_i``   in     ``logic [15:0]``
``count_o``            out    ``logic [NumCounters-1:0][CountIncBits-1:0]``
=====================  =====  ================================================

Maintenance engine
------------------

``sb_maint`` takes the driver's commands from the register block into a
four-entry queue and runs them one at a time. A command becomes a run of
line requests to one cache on requester 8: one for an invalidate, one per
line for a range, and one per way of the cache for write back all and flush
(2,048 for QPC). The engine offers a new line in every cycle that the
arbiter grants the previous one, so a whole-cache command runs at the
arbiter's rate, not at the round trip of a line.

Naming a way
~~~~~~~~~~~~

Write back all and flush must reach every cached line without knowing its
tag. Their requests carry the way and set in the index, as the line index
``{way, set}``, and skip the range check. S2 turns the way bits into a
one-hot match in place of the tag compare (``s2_walk`` in ``sb_tag_pipe``),
so S3 sees the named way as the hit way, reads its bank like a hit, and takes
its tag from the tag word for the write-back address. A walk request never
uses the CAM, retry-queue or write-back buffer compares, whose line is
meaningless for it. An invalidate names its index and compares tags as
usual.

Outcomes
~~~~~~~~

Every maintenance request is answered at S5 and never waits in the engine.
When the line cannot be finished yet, the answer carries an "again" flag, and
``sb_maint`` offers the line once more from its "again" queue, ahead of the
cursor. The answers leave the engine beside the response router
(``maint_rsp_valid_o``), so requester 8 needs no credits, and the engine
takes a line only while every line in flight could come back and still find
room in that queue.

========================================  =====================================  ======================
Line at S3                                Invalidate                             Write back all / flush
========================================  =====================================  ======================
write-back slot poisoned (CAM line)       slot freed, cached copy dropped        (not compared)
poisoned by ECC                           dropped                                skipped / dropped
installed by a hidden chain               written back if dirty, dropped         skipped / the same
fill-pending with a CAM head              chain hidden, again                    skipped / again
other CAM head (lock chain, parked)       again                                  (not compared)
locked                                    again                                  written back / again
write-back mark in flight                 again                                  again
dirty                                     written back, dropped                  written back, clean /
                                                                                 written back, dropped
clean                                     dropped                                skipped / dropped
not cached                                nothing                                nothing
========================================  =====================================  ======================

Every write-back needs a free slot. Without one the answer is again while
some slot is busy, because that slot will free or be poisoned. When every
slot is poisoned (``wb_stuck_i``, the AND of the buffer's ``wb_poisoned_o``)
no slot frees before a driver invalidate, which would queue behind the
command, so the line fails instead (``maint_fail_o`` of ``sb_s3_resolve``).
It keeps its state and data, and a hidden mark left by the invalidate's
first pass is cleared, with a wake of the set, so that the requests waiting
for it find an ordinary line. The failure reaches the engine on
``maint_wb_err_o`` of the cache at S4, registered, where it counts like a
failed B of the command. An invalidate or flush that empties a way wakes its set, like
an unlock.

With every slot poisoned the line also fails, with nothing changed, where
the table says again for a wait that a slot may hold up:

* an invalidate that finds a parked CAM head (``lookup_parked_o`` of the
  MSHR), whose wake may need a slot for a dirty victim,
* an invalidate or flush that finds a fill-pending way it has not hidden.
  Without a CAM head that way is claimed, and the claim waits for a PID
  behind a retry head that may wait for a slot. A flush cannot tell a
  claimed way from a chain's, and an invalidate does not hide the chain
  either, so that it leaves nothing to come back for.

Locks, hidden chains and lock chains are still waited for, since their end
needs no slot.

Way marks
~~~~~~~~~

Beside the line state each way has a two-bit mark (``wb_mark_e``), held in
flops like the states. Write back all leaves its line cached, so its slot
records the way (``keep_q`` and ``way_q`` in ``sb_wb_buffer``) and the way is
marked ``MARK_FLIGHT`` until the B. The B clears the mark, or turns it into
``MARK_LOST`` when it failed, and wakes the set in the MSHR. A line whose data
shows a double-bit error at S5 is kept poisoned in its slot and never sent,
so its mark becomes ``MARK_LOST`` at once. A marked way is
never a victim (hazard rule b). A lost line stays in its way and is answered
ST_POISONED through its poisoned slot until the driver's invalidate frees
both.

A double-bit tag error can drop a marked way. A way dropped with
``MARK_FLIGHT`` stays out of the victims until its B, which still names the
way. A lost or hidden mark left on a dropped way means nothing, and the miss
that takes the way clears it. A fill-pending way whose tag shows a
double-bit error keeps its state and is marked ``MARK_HIDDEN``, a mark that
no pending way carries otherwise. Its install then leaves the way invalid
instead of caching the line under the corrupted tag. A lock walk is the
exception, since its read-lock already holds the way.

Example. Write back all writes X=1 back and leaves X clean and marked. A
client writes X=2 before the B, so X is dirty and still marked. A miss in the
same set cannot take X's way and takes another, or parks if there is none.
When the B returns the mark clears, the parked miss is woken, and the next
eviction of X writes X=2 with no other write-back of X in flight.

Hidden chains
~~~~~~~~~~~~~

An invalidate that meets a fill-pending chain hides it: the MSHR drops the
head from the CAM compare (``hidden_q``), so later requests are neither
appended to it nor answered from its fill. They see the pending way with no
CAM entry, or the hidden head itself (``lookup_hidden_o``) when a tag error
has hidden the way, and wait in the retry queue. The walk still serves every entry of
the chain. At the close the line is installed as usual but marked
``MARK_HIDDEN``, which keeps it out of every other request's reach and out of
the victims. The invalidate, still being offered again, then finds the hidden
way, writes it back if the chain dirtied it and drops it. The waiting
requests replay, find the line in the write-back buffer, and open a new
chain whose fetch waits for the B.

A read never takes its data from a slot that maintenance filled
(``lookup_maint_o``), because requests after an invalidate must form a new
chain. Only the slots of evictions serve reads.

Completion
~~~~~~~~~~

The write-back buffer marks the slots that maintenance filled and reports
whether any of them still awaits its B (``maint_wb_busy_o``) and a failed B on
one (``maint_wb_err_o``, which also carries a line that failed for want of
a slot). A command completes once its last line has been answered without
again and no such slot is busy. The completion status is HOST_ERR if any of
its B responses failed or any of its lines failed, and a command to a cache with a
zero table size completes at once as NOT_CONFIGURED. Reset empties the
queue and abandons the running command with everything else.

Translation unit
----------------

The translation unit (``sb_xlate``) keeps sixteen walks in flight, each in
its own slot. A slot is taken when a translation is accepted and freed when
its response is taken, so the number of busy slots always equals the sum of
the six clients' credits. The walks share one request register per cache and
one response register per client port, and every response coming back from
MPT or MTT is taken in the cycle it arrives and steered to its slot by the
tag. Nothing in the unit waits for one walk to finish before serving
another.

Slots
~~~~~

A slot holds the client number, the request as accepted (its function
included), and the walk's progress. Its phase says what it waits for.

=============  ===============================================  =================================
Phase          Slot waits for                                   Left when
=============  ===============================================  =================================
WALK_FREE      a translation                                    a request is accepted into it
WALK_MPT_REQ   the MPT request register                         the register loads it
WALK_MPT_WAIT  its MPT read, then the check pipeline            the check pipeline writes it
WALK_MTT_REQ   the MTT request register (index in the slot)     the register loads it
WALK_MTT_WAIT  its MTT read, then the MTT stage                 the MTT stage writes it
WALK_DONE      its client's response register                   the register loads it
WALK_OUT       the client to take the response                  the handshake
=============  ===============================================  =================================

Every source of a phase change moves a slot out of one phase only, so two
sources never meet on one slot in a cycle. After the check pipeline a slot
keeps the next MTT index, whether that read is a directory read, the low
three bits of the page number and the page offset (at most 31 bits, since
``page_shift`` is at most 31), or the final status and address.

A port's ready is high when its request is valid, a slot is free, its client
holds fewer than four credits, and the round-robin over the six ports picks
it. The pointer starts at client 0 and moves past each client served. The
new walk goes to the lowest free slot. The unit stores a zero length as 1, so
that the check pipeline never tests for zero. The ready is gated with the
reset, so it is low in reset and can be high in the first cycle after it.

Cache ports
~~~~~~~~~~~

Each cache has one request register (``sb_xlate_hold``). Whenever it is
empty or its request is granted, it loads the next slot in its request
phase, round-robin from the slot after the last one loaded, and moves that
slot to its wait phase. A request therefore stays stable while valid is high
and ready low, and a new one can follow every cycle. When no slot is in the
request phase, the register loads a walk that is only entering it in that
cycle (a translation being accepted for MPT, a slot being written by the
check pipeline or the MTT stage for MTT, the MTT stage first), and the walk
goes straight to its wait phase. This saves a cycle on every cache read of
a walk that finds the register free. The register holds the index and the
function of the slot's request, so every MPT and MTT read of a walk,
directory lines included, carries the function of its translation. A walk
loaded on the direct path takes its function from the request being
accepted (MPT) or from its slot (MTT). The tag is the slot
number with its upper four bits zero. The response ready is high in every
cycle out of reset, because every read has a slot waiting for its answer.
The register's valid output is gated with the reset as well as cleared by
it, so it is low in reset even in a simulation that starts in reset from a
random state.
Each cache returns at most one response a cycle to requester 6, which is all
the check pipeline and the MTT stage take, so neither ever stalls.

Note that requester 6 has four response credits in each engine like any
client, and a hit holds its credit for five cycles. With every read hitting,
the MPT cache grants the unit at most four reads in five cycles.

Check pipeline
~~~~~~~~~~~~~~

An MPT response enters ``sb_xlate_check`` together with the request of the
slot its tag names. Three cycles of arithmetic follow, and in the fourth
cycle after the response the slot is written. No stage holds more than one
64-bit add or compare in series. Each such add is built as two 32-bit
halves with the upper half computed for both carries (``wide_add``),
because synthesis otherwise builds a carry chain that misses 3.0 ns after
the slot multiplexer.

=====  ==================================================================
Stage  Work
=====  ==================================================================
S1     Registered in the cycle of the response: the MPT status and entry
       and the slot's request. Then the cache status is mapped, and the
       valid and key, level count, PD and access checks are made in that
       order. In parallel, ``virt_addr - virt_base`` with its borrow,
       ``virt_addr + L``, ``virt_base + length`` (65 bits each), ``L - 1``
       and the page offset mask are formed.
S2     Lower bound from the borrow, upper bound by a 65-bit compare, the
       offset of the last byte, the level-0 address ``phys_base + off``,
       the page number by a 64-bit shift (kept as 27 bits and two flags
       for the bits above 24 and 27) and the page offset.
S3     Page crossing, found as a difference between the offsets of the
       first and last byte at or above ``page_shift``. The first MTT index
       (``mtt_index + p`` or ``mtt_index + (p >> 3)``, 25 bits) and its
       24-bit check. The first failure in the specification's order is
       kept, and the slot is written as done or as waiting for MTT.
=====  ==================================================================

MTT stage
~~~~~~~~~

``sb_xlate_leaf`` registers each MTT response with the slot's directory
flag, page bits and page offset. In the next cycle it maps the cache
status, checks ``present``, and writes the slot. A directory entry gives the
leaf index ``{address[23:3], p[2:0]}`` and sends the slot back to
WALK_MTT_REQ. A leaf gives ``(address << 12) + o`` and finishes the walk.

Response side
~~~~~~~~~~~~~

Each client port has its own ``sb_xlate_hold`` register. It loads one of
that client's finished slots, round-robin, copies the tag, status and
address, and holds them until the client takes them. A finished walk always
spends one cycle in WALK_DONE first, because loading the port straight from
the slot update would put the port register behind the status logic of S3
and miss the clock. The slot is freed and
the credit returned in the cycle of that handshake. Finished walks of one
client leave in the order the register finds them, not in order of
acceptance.

Latency and rate
~~~~~~~~~~~~~~~~

With every cache read hitting at five cycles after its grant and every port
ready, a translation is answered 11 cycles after acceptance with no MTT
level, 18 with one and 25 with two. Sixteen slots over those latencies
allow about 0.98, 0.82 and 0.45 translations a cycle, which is what the
unit testbench measures with a behavioural cache that has no credit limit
(``make test``, ``dv/unit/xlate``). Two MTT reads per walk cap a two-level
walk at half a translation a cycle in any case.

Synthesis of the unit alone (``make synth-xlate``, at commit 8346782) meets
3.0 ns at the slow corner with 108 ps to spare on the netlist before repair
and 143 ps by the layout estimate. The worst path is the region end add in
S1. The S3 status logic into the slot phases and into the MTT request
register follows with 214 and 260 ps, and the round-robin intake from
``req_valid_i`` to ``req_ready_o`` with 235 ps.

Prefetcher
----------

The prefetcher (``sb_prefetch``) is requester 7 of the QPC and MTT caches. It
has two independent paths, one per cache, and each ends in a small queue
whose head drives the request port. Both queues drop a new entry when they
are full, so a prefetch never holds anything up, and every request is an
OP_PREFETCH with tag, mask and data zero. The engines resolve it at S3 as the
interface describes. It takes a response credit at its grant and gives it
back at S3 whatever the outcome, so requester 7 can be granted every cycle.

Doorbell hints
~~~~~~~~~~~~~~

``db_ready_o`` is the synchronized reset itself, as ``m_axi_rready`` is. A
flop reset by that signal would first rise in cycle ``r+1``, one cycle late.
A hint taken in cycle ``t`` enters the eight-entry hint queue and is offered
to QPC from ``t+1`` as an OP_PREFETCH of index ``db_qpn_i``, with
``db_func_i`` in its ``func`` field. A hint that
arrives while the queue holds eight entries is dropped, even if the head
leaves in that cycle, which keeps the QPC grant off the queue's write path.
Hints are offered whenever the queue holds one, so at full client load each
granted hint takes a grant slot from a client. The throughput target counts
client traffic only, and a doorbell says the line is needed soon.

MTT next-line prefetch
~~~~~~~~~~~~~~~~~~~~~~

``sb_top`` passes the prefetcher every OP_READ granted at the MTT cache to
requesters 0 to 6, at most one a cycle, with its index and function. Replays from the retry queue are not
passed on, because their first grant already was. It also passes a busy
flag, high in every cycle in which a client or the translation unit has an
MTT request valid. The MTT path has three stages ahead of its queue:

======================  ===========  =====================================================
Stage                   Cycle        Work
======================  ===========  =====================================================
Read register           ``t+1``      the line (``index >> 3``) of the read granted in ``t``
Table stage             ``t+1``      stream table compare and update, candidate line
Filter stage            ``t+2``      compare with the recent list, push to the MTT queue
MTT queue head          ``t+3``      request offered to MTT if the cache was quiet in ``t+2``
======================  ===========  =====================================================

The read is registered before anything looks at it, because it comes from
the arbiter's grant late in the cycle.

The stream table holds the last four distinct lines read, most recent first.
A read of a line already in the table moves it to the front, and a new line
goes to the front and pushes the oldest out. A read that brings line ``k``
into the table makes ``k+1`` a candidate when ``k-1`` is in the table and
``k+1`` is not. Later reads of ``k`` make no candidate, so the eight reads of
one line give one candidate, and a dropped prefetch is dropped once. The
candidate and its queue entry keep the function of that read, and the
prefetch carries it. For example, a read of line 10 by function 3 followed
by a read of line 11 by function 9 queues line 12 under function 9. Line 0
has no ``k-1``, and the last line (``0x1F_FFFF``) has no ``k+1`` that fits
in the 24-bit index. The table is compared as it was before the read's own
update.

The recent list holds the last four lines pushed to the MTT queue. A
candidate that is in the list is not queued again, and one that is not goes
into the four-entry MTT queue, or is dropped if the queue is full. The queue
never holds more lines than the list, so a line still waiting in the queue
is always found there. The list catches a stream that leaves the table and
comes back, for example line ``k`` pushed out by four other lines and read
again while ``k-1`` is still there.

MTT must take a client request every cycle at its target load, and every
grant to a prefetch is a slot the clients lose. So the head of the MTT queue
is offered only after a cycle in which the busy flag was low, and once
offered it stays valid until it is granted, as the handshake requires. The
flag is registered, so the arbiter never waits on it. Under a steady load
of one request a cycle no MTT prefetch is issued, the queue fills and later
candidates drop. A prefetch offered just as the clients start again can
still win one grant from them.

Take a client that reads MTT entries 0 to 63, one every other cycle. The
eight reads of line 0 find no line before them. The first read of line 1
finds line 0 in the table and makes line 2 a candidate, and the first read
of each later line does the same for the line after it. So the scan queues
lines 2 to 8, each once. Line 2 enters the queue three cycles after the
grant of index 8, and its request (MTT index 16) is offered a cycle later,
because the read of index 9 made the cache busy in between. The same scan at one read a cycle
issues lines 2 to 5 when it ends and drops lines 6 to 8.

A translation walk reads a directory line and then a leaf line that is
usually far away, so walks start streams only where their leaf lines are
consecutive, for example walks on neighbouring pages. Since the table holds
distinct lines, a directory line that many walks read takes only one place
in it.

Storage and checks
~~~~~~~~~~~~~~~~~~

===============  =============  ==========================================
Structure        Size           Kind
===============  =============  ==========================================
Hint queue       8 x 30 bits    ``sb_fifo``, QP number and function,
                                head drives the QPC request
Stream table     4 x 21 bits    flops with a valid bit each
Recent list      4 x 21 bits    flops with a valid bit each
MTT queue        4 x 27 bits    ``sb_fifo``, line and function, head
                                drives the MTT request
===============  =============  ==========================================

All control state resets, and both request valids are also gated by the
reset, because a simulation that starts in reset sees the queue flops
unknown until the first clock edge. The hint and MTT drops are internal
signals (``hint_drop``, ``mtt_drop``), and leave the unit as
``hint_drop_o`` and ``mtt_drop_o`` for the event counters. The table stage holds the longest path of the unit, from
the read register through the 21-bit increment and decrement and the table
compares to the candidate register. Synthesized alone at the slow corner
(``make synth-prefetch``, sources at fa9332e) that path has 1,314 ps of
slack in the netlist before buffering, and the layout estimate meets
3.0 ns with 1,341 ps to spare. The unit then has 515 registers. The
assertions at the end of the module cover the queue bounds, the drops (only
when full), the stability of both request ports while they wait,
``db_ready_o`` and the request valids in reset, the request fields, and the
stream table (distinct lines, valid entries first). The unit testbench in
``dv/unit/prefetch`` checks every output and drop each cycle against a
Python model of these rules.
