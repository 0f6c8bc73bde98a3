Design review
=============

Each row below is a failing case found by review or by test, with what was
done about it and the test or run that covers it. Rows 1 to 13 come from
a review of the plan before the design work, in which every fault was shown
on a concrete case. Rows a to f come from a second review of the contract,
and each of them is a design rule (Architecture, Hazard rules). Rows 14
to 20 come from a review of the RTL, the protocol models and the top-level
tests, rows 21 to 24 from the lock tests, row 25 from a review of client
isolation and row 26 from moving the response FIFOs into RAMs. Rows 27 to 32
come from directed tests of double-bit tag errors beside locks and of QPC
capacity, and rows 33 to 41 from a review of the retry queue and write queue
sizing against the specification. Row 52 comes from the pipeline model.
Rows p1 to p5 come from a review of the plan of way partitioning, and rows
q1 to q13 from a review of its specification before the RTL (Interface,
Way partitioning). That reviewer read the specification and the engine's
RTL as released, and worked each case step by step; none was simulated
before the RTL. Rows 42 to 51 come from a review of the
change that takes every data bank access from registers chosen at S2 and
moves the decisions on a line's data errors from S4 to S5 (Architecture,
Pipeline and RAMs). The reviewer read the requirements and the released
specification, not the RTL, and each row's test was written from its case
before the RTL of the change was run against it.

Rows 53 to 56 and q4 are faults of release 1.1 found at
the ports of ``sb_top``: a maintenance hang with every write-back slot
poisoned, a stale read after the invalidate of a poisoned slot, false scrub
errors beside the data write queue, the arbiter's budget assertion, and the
claimed-way hang. The specification of each mend was reviewed before its
RTL. Rows s1 to s10 come from the review of the poisoned-slot mends, rows
d1 to d4 from that of the scrubber's, and rows c1 to c6 from that of the
kept PID. That reviewer read the requirements, the specification drafts
and the released RTL, and simulated nothing. Rows m1 to m3 come from the
message model with the poisoned-slot rules (Protocol models). Each of the
faults of rows 53 to 56 and q4 has a top-level test that fails on the
release 1.1 RTL.

Rows 57 and 58 are timing figures that the mends of release 1.1 made
worse. Rows w1 to w6 come from the review of the write-back match flop that
mends row 57. That reviewer read the requirements, the specification draft
and the released RTL, and worked the cases by hand and on an abstract model
of the slots and waits written for the review, outside the repository.

Rows r1 to r5 come from the review of the change that moves the S1
registers of a grant from the tag pipeline into the front end, so that the
QPC front end's grant select ends at a register and not at its outputs
(Architecture, Pipeline). The specification of the change was reviewed
before its RTL.

Rows b1 to b8 come from an independent review of the tag pipeline's bank
read changes: the bank pick without the install, the copies of the S4 bank
register for each column of the bank word, the way states' ``s2_inst_o``
with the install's loss looked up in the row of the S2 set, and the lock
record compare beside the set compare (Architecture, Bank reads). The
review was made after the RTL of these changes had been written. It found
one fault, the assertion of row b3, which could not fail, and one weakness,
row b7. The proofs of rows b2 and b4 were run outside the repository and
are not part of ``make formal``. No flow collects the SVA cover points, so
whether ``c_install_in_s2_set`` of ``sb_bank_pick`` is ever reached is not
known.

Every case is closed in the RTL or the documents, except b7, whose fix was
not made (see the row). Rows 26 and 33 need no
RTL change, for the reasons given in the row, and neither do s5 and s6.
Row 32 is a stream that the Architecture (RAMs) places outside the
throughput target, and its test, test_qpc_one_bank_writes, is the one test
on the known-issue list.

The last column names tests of dv/tests unless it names a unit testbench.
The message model and the pipeline model are the two protocol models of
``make model``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 12 32 20

   * - #
     - Failing case
     - Severity
     - Fix, or why none
     - Covering test or run
   * - 1
     - Client A locks QPC line L and client B's read chains behind the lock.
       A's write-unlock matches L in the CAM, is appended behind B and waits
       for itself. The same happens through the retry queue, and with every
       PID chained behind the lock.
     - hang
     - The lock owner is checked first at S3. Its requests to the locked line
       are applied at once, need no PID or retry slot, and the unlock comes on
       its own lane exempt from the retry-slot check.
     - message model (``make model``); test_lock_unlock_with_waiters,
       test_lock_pid_exhaustion
   * - 2
     - A client stops taking CQC responses. The release engine waits on its
       waiter, every other CQC chain waits behind it, fills back up, RREADY
       drops and all five caches stop.
     - hang
     - Fills are staged in a PID-indexed line RAM, so R is never refused. A
       released response that finds its FIFO full is parked in the line RAM
       and queued for its client, so the engine never waits for a client.
     - test_rsp_backpressure_isolation
   * - 3
     - A client's hit granted at ``f-1`` and the first waiter of a chain filled
       at ``f`` both need its port at ``f+4``. A client that hits every cycle
       can starve its released responses.
     - requirement missed
     - Hits own the port five cycles after grant. A waiting response makes the
       arbiter skip that client's next grant. The ``n+3`` bound is stated for
       free ports, and each cycle taken by another response adds one.
     - test_hit_latency_under_misses, test_chain_release_bound,
       test_release_no_starvation
   * - 4
     - MTT fill P with five waiters ends at ``f`` and fill Q with one waiter at
       ``f+1``. Q's waiter is answered at ``f+9``, and without staging R
       stalls meanwhile.
     - requirement missed
     - Fills are staged and consecutive chains start without a bubble. The
       bound is stated for a release that finds the engine idle, and queueing
       behind another chain is measured by the throughput test.
     - test_chain_release_bound, test_throughput_per_cache
   * - 5
     - A split QPC fill gets SLVERR on its first piece. The PID is freed and
       reused for line M while beats of the old fill still arrive under the
       same ID, and M is installed with L's bytes.
     - data corruption
     - A fill is complete only when every beat of every piece is in, with the
       error kept until then. Only then is the PID freed.
     - test_fill_error_split_burst
   * - 6
     - Dirty line L is written back and a write to L waits for the B. B
       returns SLVERR, the slot is freed and the chain fetches stale host
       data, losing data that earlier reads had seen.
     - data corruption
     - After a B error the slot keeps the line, poisoned. Waiting and later
       requests get ST_POISONED until a driver invalidate frees it.
     - test_writeback_error_poisons
   * - 7
     - An invalidate meets a pending MPT fill with a chained write. A read
       granted after the invalidate fetches when the old fill returns, before
       the old chain's dirty line is written back, and misses the write.
     - data corruption
     - The chain of requests granted after an invalidate fetches only after
       the old chain has closed and, if it wrote back, after that B.
     - message model; test_invalidate_five_deep_chain,
       test_requests_after_invalidate
   * - 8
     - A holds L with B's write chained behind it and the set's other ways
       pending. The unlock makes L evictable while B's write is being merged,
       a miss takes L's way and B's write is lost.
     - data corruption
     - The line stays fill-pending, and so no victim, until the walk started
       by the unlock or fill has closed.
     - message model; test_unlock_chained_write_set_full
   * - 9
     - Miss M evicts dirty V at S3. Read R of V, granted a cycle later,
       compared the write-back buffer at S1 before V was there, misses and
       fetches V ahead of its write-back. A B that frees a slot between a
       request's S1 and S3 leaves a chain waiting for a B already gone.
     - data corruption, hang
     - Every structure S3 consults is compared at S3 or has its changes
       forwarded. A slot is not reused while a request in S1 to S4 matched
       it, and a head checks its slot's B as a level every cycle.
     - test_evict_then_read_back_to_back, test_b_between_s1_and_s3, pipeline
       model
   * - 10
     - With no PIDs, a write and a read of L sit in the retry queue. The write
       replays, matches the read behind it and goes back, forever. A woken
       wait-queue head matches its own CAM entry and appends to itself.
     - hang
     - Only the retry queue's head replays and it compares against nothing
       older. A woken head that matches its own entry proceeds as its own
       miss.
     - test_retry_same_line_pair, test_wait_queue_wake
   * - 11
     - The grant counted free retry slots against S1 to S3 only. With three
       free slots a fourth push (the new grant, or a double-bit error found at
       S4) overflows the queue and a request is lost.
     - lost response
     - The grant needs a free slot for every request in S1 to S4 plus the one
       granted. Since the double-bit error is acted on at S5 (rows 42 to 51),
       the count covers S1 to S5.
     - test_pid_exhaustion_full_rate, test_ecc_double_clean_full_pipe
   * - 12
     - QPC at one request per cycle and 15% misses holds 53 PIDs on average,
       standard deviation 6.7 to 7.3, so the pool is empty a few percent of
       the time and an eight-entry retry queue fills in tens of cycles.
     - requirement at risk
     - The loads stay those the PID sizing assumed, and the retry queue has
       40 entries (48 in MTT), sized in the Architecture (Budgets). The
       target is measured with client traffic only, as a count of refused
       cycles, and none is refused.
     - test_throughput_per_cache (``make test``), test_throughput_long
       (``make targets``)
   * - 13
     - Back-to-back writes to one QP keep reading the same single-port bank,
       the write queue never drains and throughput halves at 0% misses.
     - requirement missed
     - A read whose line is in S4, S5 or the write queue takes it from there
       and leaves the bank free, and writes to a queued line merge into it.
     - test_hot_line_write_stream
   * - a
     - A chain head's response leaves while later entries are still being
       walked. Its PID returns to the pool and is taken by a new miss while
       the CAM still names it as head of the old line.
     - data corruption
     - The head's PID returns only when its response has left and its chain
       has closed with the CAM entry cleared.
     - test_chain_head_pid_reuse, dv/unit/mshr test_append_races_close
   * - b
     - Write-back-all writes back dirty L. L is written again and evicted
       before the B returns, so two write-backs of L are in flight, which AXI
       does not order, and the host can end with the older data.
     - data corruption
     - A line whose write-back awaits B is not evictable and is not written
       back again until the B returns.
     - message model; test_writeback_all_then_evict
   * - c
     - A read-lock in a chain takes the lock and the walk stops there. The
       owner's own later entries in that chain stay behind its own lock, and
       an owner that waits for them before unlocking hangs.
     - hang
     - The release goes on through the chain serving the new owner's entries
       in order, and leaves other clients' entries linked behind the lock.
     - message model; test_lock_in_chain_owner_entries,
       test_lock_write_before_unlock
   * - d
     - With the retry queue full of requests waiting behind a lock, a
       write-unlock on the ordinary port fails the retry-slot check forever.
       A client that waits for another response before unlocking hangs the
       same way.
     - hang
     - Each QPC client has a separate unlock lane exempt from the retry-slot
       check, and a client must not delay an unlock for another response.
     - message model; test_lock_pid_exhaustion,
       test_unlock_lane_with_retry_full
   * - e
     - A forced unlock, or an invalidate of an index whose write-back slot is
       poisoned, matches the CAM or the retry queue and waits behind the
       requests it exists to clear.
     - hang
     - Both are exempt from the retry-slot check and are resolved at S3 ahead
       of the retry-queue and CAM matches.
     - message model; test_force_unlock_with_waiters,
       test_invalidate_poisoned_slot
   * - f
     - Replays from the retry queue take grant slots. At one request per cycle
       with the PID pool empty each replay refuses a new request, about one
       in 75 cycles for QPC and MPT at the target load.
     - requirement at risk
     - A miss that lacks only a PID claims its way at S3 and waits in the
       retry queue marked claimed. At the head it binds a PID and issues its
       MSHR command without a second pipeline pass, behind S3's command.
       Until the bind, new requests to the line match the retry queue ahead
       of the CAM and the tag.
     - test_throughput_per_cache
   * - 14
     - Every write-back slot of a cache gets a B error and stays poisoned. The
       retry head and the wake-up were offered only while a slot was free,
       so misses that need no slot waited for ever and retry room closed the
       request ports.
     - hang
     - A replay or wake waits for a free slot only when S3 sent it back for
       want of one. A poisoned slot stays until a driver invalidate of its
       index frees it.
     - test_all_writeback_slots_poisoned, test_invalidate_poisoned_slot
   * - 15
     - Every line of a small working set sits in way 0, so hits read bank 0
       every cycle. Queued writes and installs for bank 0 never drain, the
       write queue fills and a release holds its install while the hits last.
     - hang, requirement missed
     - Banks rotate by set, and the queue holds 24 entries and keeps one of
       them for installs. An entry that has waited 48 cycles takes the next
       cycle without a grant, and at 64 cycles the queue asks for one
       (Architecture, RAMs).
     - test_writes_drain_under_way0_hits, test_hot_line_write_stream
   * - 16
     - A client holding response ready low keeps its credits at zero. The
       retry head belonged to it and waited for a credit, so every other
       client's retried request waited too.
     - hang
     - A request sent to the retry queue keeps the credit of its grant, and
       released responses count only credits outside the queue, so a replay
       never waits for its client's port.
     - test_rsp_backpressure_isolation
   * - 17
     - A host error on a fill answered the waiters but set no error record
       and raised no interrupt, and SLVERR and DECERR could not be told
       apart.
     - specification missed
     - The 2-bit response travels to the engines, a failed fill raises an
       event of its own and the CSR block records every source.
     - test_error_record_and_irq, test_decerr_one_beat_fill
   * - 18
     - A poisoned or failed response carried the bytes of the PID's line RAM
       slot, which can hold another line's entry.
     - data leak
     - Response data is zero for every status other than ST_OK.
     - test_fill_error_with_waiters, test_writeback_error_poisons
   * - 19
     - A tail PID whose chain was waiting to close (install held, or an
       append racing the close) went back to the pool, and an append then
       wrote the next link of a reused PID.
     - data corruption
     - The release engine keeps the applied tail until the close or the next
       apply.
     - dv/unit/mshr test_append_races_close, test_random
   * - 20
     - The S3 decision, the AXI R input and the release close drove RAM
       address and enable pins in the same cycle, deeper than 3.0 ns.
     - timing
     - R and B are registered in the AXI master, the retry push and resolve
       are registered, and the bank, write-queue and write-back reads start
       ahead of the S3 outcome. The remaining paths are listed in the Timing
       document.
     - ``make synth``, ``make synth-engines``
   * - 21
     - Client A holds QPC line L, and B's read-lock of L waits behind it with
       other clients' requests. A unlocks, and B's read of L, granted while
       the walk hands B the lock, finds no PID and waits in the retry queue.
       B's write-unlock, resolved at S3 ahead of the retry queue, passes it,
       and the replayed read returns the unlock's data.
     - data corruption
     - Requests of the new owner granted while its read-lock waits are marked
       as owner entries in the retry queue and leave it ahead of the head once
       the lock is held. The read-lock's answer, and the owner's unlock lane,
       wait until none is left.
     - test_owner_request_during_lock_walk, test_random_mix_locks_errors
   * - 22
     - A read-lock takes the lock in the middle of a walk, and its answer goes
       out when the walk reaches it. The owner's unlock then reaches S3 while
       the rest of the walk is still serving the line, finds it fill-pending
       and gets ST_LOCK_ERR, or passes the owner's own entries later in the
       chain.
     - protocol violation
     - The read-lock is answered in a hold cycle at the walk's close, with the
       line locked (protocol-model rule 1). The Interface (Chain release)
       exempts it from ``f+n+3`` and counts the entries kept behind the new lock as
       walk cycles with no response.
     - test_lock_in_chain_owner_entries, test_model_lock_resp
   * - 23
     - A client's unlock waits on its lane (no stage room, or owner entries
       still queued) while its next read-lock on the request port passes the
       checks. The read-lock is granted first and gets ST_LOCK_ERR although
       the client sent it after the unlock.
     - requirement missed
     - A client's request port is not granted while its unlock lane holds an
       unlock that cannot be granted yet. The unlock lane itself waits for
       room in the two-entry stage through which a write-unlock with
       requests behind its lock hands its line to the release engine when a
       fill beat takes the line RAM. Both are listed in the Interface
       (Arbitration, and Freedom from deadlock).
     - test_lock_contention_stream
   * - 24
     - A read-lock waits on its line's write-back with other requests behind
       it, and the B fails. A request granted after the B meets the chain that
       the B answers, still walking or waiting in the retry queue, and queues
       behind it, so it is answered late or, behind the failed read-lock,
       never.
     - hang
     - S3 answers ST_POISONED for a line whose write-back slot is poisoned,
       ahead of the retry-queue and CAM matches. Woken heads are left to the
       walk that answers their chain.
     - test_lock_waiting_on_failed_writeback,
       test_random_mix_locks_hot_errors
   * - 25
     - A client holds response ready low with two reads in the retry queue,
       two hits in its FIFO and a release of its own. The release takes the
       FIFO slot kept for the second read, the first read replays as a hit
       into the last slot, and the second read sits at the head with no room.
       Every other client's retried request behind it waits until that client
       takes a response.
     - requirement missed
     - While the head waits only for its own client's room, a later entry
       whose client has room, with a PID free and no older entry of its line
       in the queue, replays or binds ahead of it and leaves a hole. The rule
       is in the Interface (Isolation).
     - test_slow_client_replays, test_retry_pass_stuck_head
   * - 26
     - The response FIFOs move into RAMs with one read port each. Two client
       ports whose FIFOs both hold two or more responses need a head from the
       same RAM in one cycle, so one of them shows its next response a cycle
       late, and a released response queued there misses the ``f+n+3``
       bound.
     - requirement at risk
     - None in the RTL. The Interface (Chain release) counts the bound only
       for responses that reach a port holding at most one queued response,
       which already excludes ports that carry other responses. The router's
       unit testbench logs the late port-cycles (32 in 3,000 cycles under
       heavy back-pressure) and fails on any with ready clients.
     - test_router_ready_clients and test_router_backpressure
       (dv/unit/rsp_router), test_chain_release_bound
   * - 27
     - Client 0 holds the lock of a dirty QPC line, and a hit on another way
       of the set finds two flipped bits in the locked way's tag. The
       owner's next read, write and read are answered at ``t+5`` with data
       that is not the locked line's. Three other clients' requests to the
       line are answered ST_OK a host round trip later while the lock is
       held, from a second copy read from the host. At the unlock
       ``a_unlock_hit_on_locked_way`` and ``a_locked_ways_held`` fire, and a
       read of the index the corrupted tag names is never answered. All but
       the first symptom were seen with the testbench set to go on past its
       first error.
     - wrong data, hang
     - Locked ways are matched against the lock records, which name the
       whole line and the way, not against the tag RAM, and every tag word
       that S3 or the scrubber writes takes a locked way's tag from its
       record. The write that follows the error restores the tag. This also
       keeps write back all from sending a locked line to the address the
       corrupted tag names.
     - test_tag_error_locked_way, test_tag_double_locked_way
   * - 28
     - The same after a fill-pending way's chain hands the lock to a waiting
       read-lock at its close, the error found while the fill is pending.
       The new owner's read is answered with data that is not the locked
       line's, ``a_bank_read_ahead`` fires, and, past the first error, the
       read of the named index is never answered.
     - wrong data, hang
     - From the error until its install the pending way matches no request.
       The walk's close installs it locked and the lock record then names
       it, as in row 27. The write-unlock rewrites the tag, which the RAM
       still holds corrupted (``s3_tag_restore``).
     - test_tag_error_lock_handoff_chain, test_tag_double_pending_lock_walk
   * - 29
     - A locked, dirty QPC line is sent by write back all and its B held. The
       write-unlock releases four waiters, and a hit presented 2 to 5 cycles
       after the unlock's grant finds two flipped bits in the line's tag.
       After the B fails, a read of the index that the corrupted tag names
       returns data that is not its own, so the line was installed under the
       corrupted tag. With the hit presented 6 to 13 cycles after the
       unlock, or after the waiters have their answers, the outcome is
       correct. Presented 1 cycle after it, the hit
       also trips ``a_install_pending_way``, ``a_bank_read_ahead`` and
       ``a_locked_ways_held``. The cycle sweep was run with a copy of the
       test that takes one offset per run.
     - wrong data
     - A pending way whose mark waits for a B keeps that mark, and the loss
       of its tag is kept in ``lost_q`` (one bit per way, QPC only) until the
       install, which drops the line. An error found while the way is still
       locked is restored from the record before the unlock, as in row 27.
     - test_tag_error_released_way_failed_b,
       test_tag_double_released_way_b_ok,
       test_tag_double_released_way_handoff
   * - 30
     - The first request to find two flipped bits in a fill-pending way's
       tag is a read of the index the corrupted tag names. Uncached, the read
       is answered correctly but only after the pending line's fill, 752
       cycles after its grant with a 150-cycle host, and
       ``a_pending_has_entry`` fires. Cached and dirty in another way, the
       read is answered ST_POISONED at ``t+5``, and ``a_one_way_matches``,
       ``a_hit_reads_live_way`` and ``a_pending_has_entry`` fire.
     - wrong status, assertion
     - A pending way whose tag is lost matches no request, from the S3 that
       finds the error on. Its chain is reached through the CAM, the retry
       queue or the hidden head. Before, a later request to the named index
       also matched the way, so ``a_one_way_matches`` could fire after the
       first one too.
     - test_tag_error_found_by_named_index, test_tag_double_pending_named_first
   * - 31
     - Eighty QPC misses to different lines at one request per cycle inside
       one host round trip. The 80th is refused, and every request behind it
       waits, 517 refused cycles in all.
     - requirement missed
     - The retry queue has 40 slots (48 in MTT), so QPC takes 99 misses
       before a refusal for retry slots (Interface, Throughput). The test
       passes with no refused cycle.
     - test_qpc_miss_burst
   * - 32
     - QPC requests at one per cycle with 30% writes and 15% misses, every
       line in data bank 0. The first request is refused in cycle 17 of the
       stream, 1,310 refused cycles over 1,200 requests. With the hits
       spread over all four banks and the misses as before, a copy of the
       test had none.
     - requirement missed
     - The write queue has 24 entries, and the Architecture (RAMs) states
       the one-bank case as outside the throughput target (row 33). That
       bank is idle only in the cycles the queue asks for, one in five, so
       30% writes fill the queue. The test sees 692 refused cycles, the
       first in stream cycle 546, because its target of zero asks more than
       the specification gives for this stream.
     - test_qpc_one_bank_writes (known issue, ``make known-issues``)
   * - 33
     - QPC at one request per cycle, every request a hit to a different line
       of bank 0, 30% writes. Each asked cycle drains one bank 0 line and the
       queue asks at most once in five cycles, so 0.2 lines drain per cycle
       while 0.3 arrive. The room check refuses writes from about cycle 70,
       a third of all cycles grant nothing, and lines wait about 110 cycles,
       where the text promised about 70 cycles and one slot per line.
     - requirement at risk
     - None in the RTL. The Architecture (RAMs) states the one-bank
       case: up to about one write to the bank in eight cycles a line waits
       some 70 cycles and costs about one grant slot, and faster writes fill
       the queue and leave about two grants in three cycles. The case is
       outside the throughput target, which spreads lines over the banks.
     - test_qpc_one_bank_write_burst (a burst the 24 entries hold) and
       test_qpc_one_bank_slow_writes (one write in eight, cycles without a
       grant at most the writes); not run as a 10, 20 and 30% sweep
   * - 34
     - Entries X and Y of one bank, oldest of the two RAMs, at an asked
       cycle. Both RAMs drop the skip rules, read their oldest, and both meet
       the drain condition, but the bank takes one write.
     - data corruption, if both were freed
     - The RTL drains one line per bank a cycle and keeps the other entry
       queued (``drain_valid_o`` of its bank is taken), as the Architecture
       (Data write queue) says.
     - ``a_drain_line`` and ``a_one_entry_per_way`` in ``sb_dwq``;
       test_write_queue_idle_candidate (two RAMs with bank 0 lines)
   * - 35
     - X reaches 48 cycles and a free cycle comes, but S3 reads X's RAM back
       in the cycle before the idle S3. The text then forbade the ask at 64
       because a free cycle had come, so with bank 0 read every cycle X could
       stay queued for ever.
     - requirement at risk
     - The RTL asks at 64 cycles whatever came before, once in five cycles
       while the entry waits, as the Architecture (RAMs) and the Interface
       say.
     - test_write_queue_idle_candidate
   * - 36
     - The install's spare entry was stated twice with two values: the
       Interface and the front end inputs read as ``Q + F + 1 <= D``, the
       data bank text as ``Q + F + 2 <= D``. With the first, a client write
       could take the entry an install needs.
     - requirement at risk
     - The RTL checks ``Q + F + 2 <= D`` and gives the front end all ones or
       zero. The Interface counts the install, and the Architecture (Ports
       between units, Front end inputs) describes ``dwq_free_i`` as the
       result of that check.
     - test_model_dwq_full
   * - 37
     - Two PIDs return in one cycle. The claimed head binds one in the next
       cycle and the other a cycle later, so for a cycle the cache holds
       ``C - 1`` misses by the count of PIDs in use and still refuses.
     - documentation
     - A miss counts until its PID is taken again (Interface, Throughput,
       and Architecture, Budgets).
     - no test of the one-cycle case; test_throughput_long (``make
       targets``) reports the largest number of misses in flight
   * - 38
     - The tail figure at ``C`` was the binomial's and optimistic, because a
       miss that waits for a PID lives longer. A queue model gives about
       3e-8 of the cycles for QPC, 8e-9 for MPT and 7e-8 for CQC and SRQC,
       and the claim that 29 slots would do for CQC and SRQC fails under it.
     - documentation
     - The Architecture (Budgets) quotes the queue model and makes no claim
       for 29 slots. ``R`` = 40 leaves 22 or more above the measured peaks.
     - test_throughput_long (``make targets``), largest misses in flight per
       cache and mix
   * - 39
     - The PID hold time was stated as 353 cycles beside the measured 352 and
       347, and the older-entry matrix as 256 flops beside ``R`` x ``R``.
     - documentation
     - The Architecture (Budgets) gives the measured lifetimes and ``R`` x
       ``R`` bits.
     - test_throughput_long (``make targets``) for the lifetimes; the matrix
       is ``older_q`` in ``sb_retry_queue``
   * - 40
     - The ports list gave the scrubber only ``idle_o``. Wired that way, a
       free cycle that the queue takes at 48 cycles would also be taken by
       the scrubber, whose S3 reads all four banks where the queue drains.
     - documentation
     - The scrubber also takes the queue's ``idle_take_o`` as
       ``take_block_i``, as the Architecture (Ports between units) says.
     - test_scrub_interval_six_busy, test_scrub_interval_seven_busy (free
       cycles wanted by both at SCRUB_INTERVAL 12)
   * - 41
     - ``SCRUB_INTERVAL`` = 6 at one request per cycle: the read of a period
       is asked in its last cycle, and the next cycle is free, but the
       six-cycle rule forbids a read there. When the queue asks in a
       period's last cycle, the scrubber's ask moves into the next period.
       No rule settled when the read comes.
     - documentation
     - The Architecture (Scrubber) and Registers say that a free cycle is
       taken only six or more cycles after the last read, that a deferred
       ask is made as soon as it may, and that the next period starts in
       the cycle after an ask.
     - test_scrub_interval_six_busy, test_scrub_interval_seven_busy (free
       cycles within six cycles after a read, read spacing and count); the
       cycle of an ask within its period is not checked
   * - 42
     - A hit on a clean line with a double-bit error drops its way at S5. A
       second hit on the line, at S3 in that cycle, still sees the way clean,
       reads the bank and finds the error too. One cycle later a miss of the
       set takes the now invalid way for line B, and the second hit's drop
       at S5 would then clear B's fill-pending way, so B's fill would later
       land in a way that names another line. A scrub drop, and the poison
       of a dirty line with a double-bit error, meet a miss the same way.
     - data corruption
     - A drop, poison or lock give-back at S5 applies only to a way still in
       the state that its request saw (clean, dirty or locked), and the
       scrubber's only to a way that keeps its S3 state. A way that a miss
       has taken since is fill-pending and is left alone.
     - test_refetch_then_miss_in_set, test_scrub_drop_beside_miss,
       test_poisoned_hit_then_miss_in_set
   * - 43
     - Reads X and Y, write D and read E of one clean line with a
       double-bit error, one per cycle. X pushes into the retry queue at S5
       while D is at S3 and takes its line from Y, so D pushes at S5 two
       cycles later, after E, which matched X's entry at S3. E's replay would
       then miss D's earlier write.
     - data corruption
     - A push from S5 takes the slot of the S3 push of the cycle before,
       which moves one slot on, so the queue keeps the pipeline's order.
     - test_refetch_reads_then_write
   * - 44
     - The retry queue staged a new request's payload in its next free slot
       at S3. With the late push at S5, the slot of a hit that may still
       refetch is still free when the next request is staged, and the
       second payload overwrites the first.
     - data corruption
     - Every payload is written from S5, in the cycle of the push.
     - test_refetch_writes_with_payloads
   * - 45
     - A read at S2 finds its line fill-pending and picks no bank. The
       install is accepted in that cycle, so the read hits at S3 with no
       bank read and no entry in the write queue at its probe.
     - data corruption
     - The S2 pick counts the install accepted in its own cycle as a line
       that S3 takes from the write queue, and the queue holds it.
     - test_read_beside_fill_end
   * - 46
     - A write three requests ahead queues its line at the edge after the
       read's S2 probe. The read picks the bank, which still holds the old
       line, and the write has left S4 and S5 by the read's S3.
     - data corruption
     - S2 probes the write queue as it will be after the edge, with the S5
       write and the install of its own cycle.
     - test_read_after_clean_write_hit
   * - 47
     - A miss evicts a dirty line with a double-bit error, and the victim's
       poison is known only at its S5. A read of the line at S3 in that
       cycle finds the write-back slot neither poisoned nor fresh and would
       be answered ST_OK from the buffer's RAM, which has no check bits.
     - data corruption
     - The buffer's lookup reports the slot poisoned in the cycle the poison
       arrives from S5, and a read one cycle earlier takes the line from S5
       and its error with it.
     - test_read_of_poisoned_victim
   * - 48
     - A forced unlock meets a read-lock of its line that is at S4 or S5 and
       may still give the lock back. Acting on it clears a record that the
       give-back then keeps, and the owner's unlock would find no lock.
     - hang
     - A forced unlock whose S3 comes while the read-lock is at S4 or S5
       leaves the lock alone, as if it had come before the read-lock. The
       Interface (Forced unlock) now says so, as it did for a read-lock
       still waiting in a chain, which the command never affected.
     - test_forced_unlock_beside_lock_refetch
   * - 49
     - The owner's write two behind its read-lock on a clean line with a
       double-bit error reaches S3 in the read-lock's S5 cycle, sees the line
       locked and reads the bank. It would be answered ST_POISONED and its
       write lost, where it should follow the read-lock into the refetch.
     - data corruption
     - A hit that reads the bank of a way whose hit at S5 may refetch is a
       refetch candidate itself, and the owner's requests right behind a
       read-lock share its outcome.
     - test_owner_request_behind_lock_refetch
   * - 50
     - With the retry queue at its limit, the owner's requests granted four
       and five cycles after its read-lock are exempt from the slot check
       and push behind the refetched read-lock, one more than the free
       slots.
     - lost response
     - None yet. In the test both requests were refused at the port until
       the queue had drained, so the case was not reached there. Whether
       another timing reaches it was not worked out, and the README lists
       it among the known issues.
     - test_lock_refetch_retry_queue_full
   * - 51
     - A drain chosen one cycle ahead writes an entry to its bank and frees
       it in the cycle in which a read's S2 probe finds it, and the read
       would read the freed entry back.
     - data corruption
     - Each drain is chosen against the next cycle's bank reads and the
       entries that S2's probe holds, and a held entry stays in the queue
       until S3 has read it back.
     - test_read_beside_write_queue_drain
   * - 52
     - A read on a clean line with a double-bit error is at S4 when a miss of
       another line takes its way, the set's only evictable one, as a clean
       victim. A write of the read's line then misses and fetches, and the
       read's replay merges behind it and returns the write's data although
       it was granted first. Found by the pipeline model (model_refetch_victim).
     - data corruption
     - A way with a refetch candidate at S4 or S5 is not taken as a victim,
       clean or dirty. The miss goes to the retry queue and a woken miss
       parks again.
     - test_model_refetch_victim, pipeline model ``pipe_warm``
   * - p1
     - QPC at one request per cycle and 15% misses, with two functions on
       masks 0x3 and 0xC sharing the load. A function's ways of a set are
       sometimes all fill-pending, its misses park, and every wake-up takes
       a grant slot, so refused cycles appear.
     - target at risk
     - The throughput target is stated for the reset masks. Split masks are
       measured and reported, and a close wakes only misses that may use
       its way.
     - test_partition_refused_cycles_short, ``make targets`` split-mask runs
   * - p2
     - A function's only QPC way in a set holds a line whose lock two
       clients hand on to each other, so the way never becomes evictable and
       the function's misses to the set park for good.
     - hang
     - When no way of the mask is evictable, fill-pending or held, a miss
       takes an evictable way outside its mask (the fallback).
     - test_partition_lock_fallback
   * - p3
     - A function's only way in a set holds a poisoned line, and its misses
       to the set park until a driver invalidate.
     - hang
     - Poisoned, marked and lost ways count like locked ways for the
       fallback.
     - test_partition_poisoned_way_fallback
   * - p4
     - Two functions share one way. The one streaming misses retakes the way
       at every install before the other's woken miss reaches S3.
     - starvation
     - A close holds its way for one parked miss that waits for it, until
       that miss's S3. The bound on the wait is stated in closes.
     - test_partition_shared_way_wait
   * - p5
     - Any way in the mask that is not fill-pending or locked could be a
       victim, so a line marked by write back all could be evicted and two
       write-backs of it be in flight, and a poisoned line could be dropped.
     - data corruption
     - The allowed victims are the evictable ways of release 1.0 within the
       mask.
     - test_partition_writeback_all_one_way, test_partition_poisoned_way_fallback
   * - q1
     - A hold goes to a miss that never reaches S3 again (two closes of its
       set one cycle apart, or a pick in the cycle the miss leaves the wait
       queue), so the held bit is never cleared.
     - hang
     - A hold goes only to a miss that is parked, not woken or in flight, and
       holds no other way. Assertions check each of these in every test.
     - test_review_q1_two_closes
   * - q2
     - A miss parks at the clock edge of the close it waits for, misses the
       pick, and nothing wakes it.
     - hang
     - Such a miss is woken by that close as in release 1.0, without a hold.
     - test_review_q2_park_at_close
   * - q3
     - The holder had parked for want of a write-back slot and is offered
       only while one is free. With every slot poisoned the hold never ends.
     - hang
     - The wake-up of a hold clears that condition, so the holder is offered
       whatever the write-back slots.
     - test_review_q3_holder_without_slot (does not reach the review's exact path, see the Test plan)
   * - q4
     - With one-way masks, misses park on a way claimed by a miss that
       waits for a PID, until every PID is parked there and the claim never
       binds.
     - hang
     - The pool's last free PID is kept for binds: S3 and replays take a PID
       only while two are free (``spare_o``, ``pid_free``), so a bound claim
       always holds one PID when the pool is empty. Claimed entries bind past
       an unclaimed head that cannot replay, and a bind that S3 turned away
       has the pool to itself in the next cycle (Interface, Freedom from
       deadlock, C1 to C3).
     - test_claimed_way_pid_drain, test_claims_pass_merge_head,
       test_claim_past_slot_wait_head, test_prefetch_leaves_last_pid,
       unit test_retry_claims_pass_head
   * - q5
     - A hit on the line just installed makes the held way young at the
       holder's S3, the hold ends, and another function's next miss takes
       the way.
     - starvation
     - A holder that parks again only because its held way is young keeps
       the hold and is offered again.
     - test_review_q5_young_held_way
   * - q6
     - The stated bound on a parked miss's wait is false even in one set,
       and there is none across sets.
     - starvation, untrue bound
     - The bound is restated as the cache's PID count of closes while no
       other set has parked misses, and the Interface says that no bound is
       given otherwise. The longest wait is measured by ``make targets``.
     - test_partition_shared_way_wait, ``make targets``
   * - q7
     - It was not said whether the holder's own hold makes it park, or
       whether its held way competes with the other ways of its mask.
     - ambiguity, hang
     - The holder's held way counts as an ordinary way of its mask.
     - test_review_q7_held_way_locked
   * - q8
     - S2 counts a held invalid way as a certain free way, skips the bank of
       a dirty way that S3 then takes as the victim, and the miss is sent to
       the retry queue with an assertion failing.
     - ambiguity, assertion
     - A free way is certain only when it is invalid, in the mask and not
       held, and S2 otherwise reads every dirty way of the set.
     - test_review_q8_failed_close_dirty_way
   * - q9
     - "Install" did not cover a close that installs nothing, such as a
       failed fill, so its waiters would not be woken.
     - ambiguity, hang
     - Every close of a chain on a way wakes and holds as an install does.
     - test_review_q9_failed_close_wakes
   * - q10
     - The fallback's cases were loosely worded (lost ways, ways awaiting B,
       young ways, dirty ways without a slot, claims).
     - ambiguity
     - The Interface lists the three cases and that claims follow the miss
       rule.
     - test_partition_lock_fallback, test_partition_poisoned_way_fallback
   * - q11
     - The per-function counters' events were loosely defined (prefetch
       hits, refused unlocks, their sum).
     - wrong count
     - The Interface defines them as the hit counter's events, states that
       they add up to it and that no ST_LOCK_ERR answer counts.
     - test_partition_func_hit_counters
   * - q12
     - Reserved bits of a WAY_MASK write, and the cycle from which a new mask
       applies, were not stated.
     - ambiguity
     - Reserved bits are ignored, and the two cycles count from the access
       phase.
     - test_partition_registers, test_partition_mask_two_cycles
   * - q13
     - The split-mask throughput, the wait of a parked miss and the reset-mask
       target on the new RTL had no measurement behind them.
     - target at risk
     - The long runs of ``make targets`` report them.
     - ``make targets``
   * - 53
     - With every write-back slot of a cache poisoned (a host that fails every
       write), a flush all, write back all, invalidate or invalidate range of
       a dirty line is answered "again" for ever, and the invalidates that
       would free a slot queue behind it, so maintenance hangs until reset.
     - hang
     - A line that needs a slot while every slot is poisoned fails: it is
       left cached and dirty with its data, and the command completes with
       HOST_ERR (Interface, Maintenance). While a slot is busy the line still
       waits.
     - test_flush_all_slots_poisoned, test_range_every_slot_poisoned
   * - 54
     - A read of line V waits in the retry queue for a PID while V's
       write-back fails, and the driver's invalidate of V frees the poisoned
       slot before the read replays. The read misses and gets the host copy,
       older than the data it should see. A write parked in V's set wait
       queue does the same when woken.
     - data corruption
     - The invalidate marks the retry entries of its line, the S5 pushes
       beside it and the replay in flight, and a marked replay answers
       ST_POISONED. MSHR heads that have seen their slot poisoned stay
       poisoned, parked heads included (Architecture, Requests that wait
       through a failed write-back).
     - test_retried_read_after_failed_writeback_invalidate,
       test_parked_write_after_failed_writeback_invalidate,
       test_retried_read_invalidate_sweep, test_retry_lost_marks
   * - s1
     - Every slot poisoned, a miss parked in a full set woken and parked again
       for want of a slot for its dirty victim, and an invalidate (or range)
       of its line: the invalidate waits for the parked miss, which waits for
       a slot that only a later invalidate frees.
     - hang
     - With every slot poisoned a maintenance line fails instead of waiting
       for a parked miss, a claim or a fetch it has not hidden. Freedom from
       deadlock says what a line of a command may still wait for.
     - test_range_parked_miss_slots_poisoned
   * - s2
     - A replay of V at S4 or S5, a refetch candidate, in the cycle the
       invalidate frees V's slot is left out of the lookup compare, so it
       gets no mark, and if it is sent back its next replay fetches the host
       copy.
     - data corruption
     - The mark uses the line compare without leaving out that replay, so
       its slot keeps the mark for the next replay.
     - none directed; argued from the RTL (the case needs a double-bit error
       in a clean line under write back all's B in the same cycle)
   * - s3
     - A dirty victim with a double-bit error is poisoned by the S5 check,
       and an invalidate at S3 in that very cycle frees the slot before it
       shows poisoned, while a miss of the line waits on the slot. The miss
       then fetches the stale host copy.
     - data corruption
     - An invalidate that finds its slot poisoned only by this cycle's S5
       check is answered again, so the slot shows poisoned for a cycle and
       the MSHR's level check sees it.
     - none directed (exact cycle placement); the assertion
       a_release_after_poison_shown of sb_wb_buffer checks the rule in every
       simulation
   * - s4
     - After the invalidate, a request of the line matches a parked head
       whose write-back failed and joins its chain, which ends ST_POISONED,
       although the request came after the invalidate.
     - wrong response
     - A request that matches such a head in the CAM goes to the retry queue
       and replays once the chain has closed.
     - test_read_beside_lost_parked_write
   * - s5
     - A parked miss whose line's write-back failed is woken, takes a way
       and, for a dirty victim, a write-back slot before its chain fails, so
       with every slot poisoned it holds its PID until the driver frees one.
     - starvation
     - None. Such a line is already a case for the driver, and the wait holds
       only the head's PID (Architecture, Requests that wait through a failed
       write-back).
     - none
   * - s6
     - With 15 of 16 slots poisoned, a maintenance line that needs a slot can
       lose every freed slot to client misses, with no bound.
     - ambiguity
     - The Interface states that no bound is given on that wait.
     - none
   * - s7
     - "Requests granted after the invalidate see the host copy" did not say
       which requests, since the invalidate's S3 is internal.
     - ambiguity
     - Requests granted after the invalidate completed see the host copy,
       those granted while it runs may be answered either way.
     - none
   * - s8
     - The driver learns only the first poisoned index from the error record.
     - ambiguity
     - The Interface says to free the slots with an invalidate range over the
       whole table, once the host accepts writes again.
     - none
   * - s9
     - Waiters behind a lock of a line whose write-back failed are served with
       the unlock's line once the driver's invalidate has freed the slot,
       while the Interface said ST_POISONED.
     - ambiguity
     - Interface, Locks states both cases.
     - none
   * - s10
     - After a command that completed with HOST_ERR the model could not tell
       the dirty lines left from those written back.
     - ambiguity
     - A dirty line of a failed command was left exactly when no write-back
       of it was issued while the command ran.
     - none
   * - m1
     - A read of a line waits in the retry queue (merged with no PID) while
       the line is installed dirty and then poisoned in its way by a
       double-bit error. The driver's invalidate drops the way with no slot
       to free, so no mark was set, and the read's replay fetched the stale
       host copy. A flush dropping the way did the same.
     - data corruption
     - An invalidate or flush that drops a poisoned way marks the retry
       entries of the line like one that frees a poisoned slot, with its own
       line compare (the tag's line for a flush).
     - test_poisoned_way_retry_waiter
   * - m2
     - Interface, Locks said requests waiting when a locked line's write-back
       failed are answered at the unlock, while one waiting in the retry queue
       is answered ST_POISONED at its replay.
     - ambiguity
     - Interface, Locks says which waiters wait for the unlock.
     - none
   * - m3
     - A read-lock waits in the retry queue for a slot while the only slot
       holds its line's failed write-back. Driver rule 7 forbade the
       invalidate that alone frees the slot.
     - hang
     - Interface, Maintenance allows the invalidate of an index whose slot is
       poisoned while a read-lock of the line waits. It meets no chain, and
       the read-lock is answered ST_POISONED.
     - none directed
   * - 55
     - A scrub read its way's bank at S3 without looking at the data write
       queue. With the line still queued (an install into a way not written
       since power-up, or a write), it judged stale or power-up content, so a
       clean line was dropped and fetched again and a dirty line was
       poisoned.
     - false error, data loss
     - The scrub slot probes the queue at S2 like a request, and the push
       from S5 of a request granted one or two cycles ahead is found as
       ``s3_from_s5`` is. Either clears the scrub's data check, so nothing
       is counted, recorded, corrected, poisoned or dropped for that line.
     - test_scrub_install_in_write_queue, test_scrub_beside_queued_correction
   * - 56
     - ``a_budget_kept`` of the arbiter fired when WEIGHT was lowered during
       a turn that had already had more grants than the new weight, although
       the arbiter passed the turn at the next grant as specified.
     - false assertion
     - The assertion checks that a grant with the turn's budget spent starts
       a new turn, and ``a_turn_kept`` checks that a holder with budget
       left keeps it.
     - test_weight_lowered_under_traffic
   * - d1
     - The skip condition named "a request granted before the slot", which
       also covers writes that reached the bank before the scrub's read and
       are checked.
     - ambiguity
     - The Interface names the cycles: a line queued at the scrub's S3, or
       queued from S5 by a request granted one or two cycles before the
       slot.
     - test_scrub_beside_queued_correction
   * - d2
     - The Interface and the Architecture still said that every sweep checks
       the data of every line, while a line written more often than the
       queue drains it is skipped at every scrub.
     - ambiguity
     - Both say the data of a way is checked at most once per sweep, and the
       Interface says such a line may go unchecked by the scrubber.
     - none (wording)
   * - d3
     - A test that flips bits of a bank word whose line is still queued
       expects an error that is never reported, because the drain rewrites
       the word.
     - ambiguity
     - The Interface says a test flips bits only once the line has reached
       its bank.
     - none (wording)
   * - d4
     - The change had no test plan rows and no directed test that places a
       hit one and two cycles before a scrub of the same way.
     - coverage gap
     - Test plan rows for the three new tests, and
       test_scrub_beside_queued_correction with the hit one to four cycles
       ahead.
     - test_scrub_beside_queued_correction
   * - c1
     - Every write-back slot poisoned, misses parked for a slot hold all but
       the kept PID, and a merge with no PID heads the retry queue. A claim
       block held whatever the slots would send every later miss with a
       clean victim to the queue unclaimed, behind the merge, until the
       driver's invalidate.
     - hang until a driver action
     - Claims are blocked only while a write-back slot is free, so misses
       that need no slot still claim and complete (Interface, Isolation and
       Errors). An unclaimed head can be passed for as long as no slot
       frees.
     - test_claim_past_slot_wait_head, unit test_retry_claim_block_slot_wait
   * - c2
     - Misses kept from claiming replay later and take grant slots, and S3
       sees one PID fewer, which the throughput target and the sizing of
       the Budgets did not account for.
     - target at risk
     - The miss capacity is unchanged, since a miss that finds only the last
       PID claims and binds it (Architecture, Claims and the kept PID).
       ``make targets`` reports the misses kept from claiming and the largest
       retry queue occupancy. No estimate of their rate was made before the
       RTL. At 6814af3 every reset-mask run had 0 refused cycles, with 0
       misses kept from claiming but 3 in SRQC at 30% writes, and the
       split-mask runs in 64 sets had 20,312 and 21,153 refused cycles (78
       and 282 misses kept from claiming), against 20,221 and 20,884 at
       5485c5c.
     - ``make targets``
   * - c3
     - Claimed entries passed any unclaimed head, so with two PIDs free a
       claim could take a PID that the head would have replayed with.
     - starvation
     - A claimed entry passes only a head that cannot replay: fewer than two
       PIDs free, a slot it waits for with none free, or no room.
     - unit test_retry_claims_pass_head, test_claims_pass_merge_head
   * - c4
     - Passing a stuck head, Response credits and the Isolation example
       still described the queue before claims passed and were blocked.
     - ambiguity
     - Each is restated: the two PID inputs of a pass, the credits that
       misses kept from claiming hold, and the premise of the example (at
       most one PID free at the miss's S3).
     - none, documents only
   * - c5
     - C3 said that no request takes a PID while the bind is turned away,
       which holds only for consecutive refusals.
     - ambiguity
     - C3 also bounds the cycles in which the bind is not offered (a replay
       in flight, an entry already selected from the side).
     - none, documents only
   * - c6
     - The directed test of claims behind a merge needs claims that form
       behind an unclaimed head, which the block allows only in the cycles
       before it rises.
     - ambiguity
     - The Architecture states when claims form behind an unclaimed head,
       and the test builds its case with a claim at the head while the
       merge and the later claims are pushed.
     - test_claims_pass_merge_head
   * - 57
     - MTT's outstanding manager, laid out after the mends of release 1.1,
       left 2,098 router violations and -251.8 ps of setup after global
       routing, where it had 445 violations and +113.6 ps before them, on
       paths from ``wb_line_i`` into the head status. The sticky ``lost_q``
       mark made each PID's compare of its slot's line a net of its own, so
       synthesis no longer folded it into the fetch offer and the poisoned
       pick, and those paths lost 33 to 147 ps in the unit's netlist.
     - timing miss
     - The MSHR no longer compares the slot's line. A flop per PID
       (``wb_match_q``) follows whether the recorded slot still holds the
       PID's line, set when the slot is recorded and updated at each S3
       allocation (Architecture, MSHR and the write-back buffer). That
       removes the 64-to-1 select of the slot's line per PID and 1,316
       input pins of MTT's outstanding manager.
     - ``make pnr-unit UNIT=mtt_mshr``
   * - 58
     - The QPC engine's netlist slack fell from -832.1 ps to -1,653.7 ps with
       the mends, on paths from the retry queue's ``late_slot_q`` into the
       release engine's ``w1_pid_q``. Their logic did not change. Each of
       them crosses a net that drives some 40 macro pins from one small gate
       (the response router's release bank write enable and the payload
       RAM's read address). At the commits of the mends in between, the
       worst path changed among such nets, and the figure ranged from
       -1,327.4 ps (the scrubber's mend alone) to -3,833.3 ps.
     - timing figure
     - Synthesis builds buffer trees for signals that reach 8 or more data
       pins of registers and macros in ``make synth`` and ``make
       synth-engine`` (tools/, Buffer trees in the netlist), as the layout
       does. With them the RTL before the mends gives -776.9 ps and the
       mended RTL -653.1 ps.
     - ``make synth-engine ENGINE=qpc``
   * - w1
     - PID 5 is reused for line B, which waits on slot 7, at the same edge
       at which its old slot 2 (line A) is allocated to victim V. If the
       allocation's update won, the flop took V == A, which is 0, and B's
       fetch went out while B's write-back was still in slot 7.
     - data corruption, if built that way
     - The new record wins over an allocation of the old slot at the same
       edge.
     - ``make formal`` property 6, ``a_wb_match_is_compare``, unit
       test_write_back_slot_reused
   * - w2
     - A woken head that takes a way records its slot again (``CMD_UNPARK``).
       A flop set only when the head is made would keep an older value,
       which is right only because no write-back of a line starts while its
       head is parked.
     - ambiguity
     - The flop is written whenever the PID records a slot.
     - ``make formal`` property 6
   * - w3
     - The draft said that the flop equals the compare in every cycle, which
       fails for PIDs with no wait (after reset, or an append) and missed
       the reset of the slots' lines.
     - ambiguity
     - The equality is stated for PIDs whose wait is set, and the flop is
       reset with the wait bits.
     - ``a_wb_match_is_compare``
   * - w4
     - The buffer has later copies of an allocation (its S4 data write). A
       flop updated from one of them would keep a head blocked for a cycle
       after its slot was taken by another line.
     - cycle changed at the ports
     - The ports are the buffer's S3 allocation, in the same cycle as the
       buffer takes it.
     - test_fetching_head_slot_reused, ``a_wb_match_is_compare``
   * - w5
     - The MSHR no longer sees the slots' lines, and the equivalence check of
       a routed netlist against its own RTL cannot show a change of state
       encoding, so nothing checked the claim that the ports are unchanged.
     - check missing
     - ``a_line_only_at_alloc`` in the buffer, ``a_wb_wait_slot_holds_line``
       and ``a_wb_match_is_compare`` in ``sb_cache``, property 6 in ``make
       formal`` and the unit and top-level tests of a slot taken again.
     - test_parked_head_slot_reused, test_fetching_head_slot_reused,
       test_slot_reuse_b_sweep
   * - w6
     - The allocation's valid and line are late S3 signals, and they now
       feed a compare with every PID's line and slot.
     - timing risk
     - They end in the flops. The layouts of both outstanding managers pass
       (Timing, Place and route).
     - ``make pnr-unit UNIT=mtt_mshr``, ``make pnr-unit UNIT=qpc_mshr``
   * - r1
     - The owner check's record of forced unlocks in S1 to S3
       (``force_flight`` in ``sb_cache``) was loaded from the grant's
       control word, which the front end no longer drives out. Decoded from
       the S1 registers, it is right only if the S1 requester is the one
       the grant named. Otherwise an owner request could skip the retry-slot
       check while a forced unlock is in flight, find its lock gone at S3
       and have no slot to go to.
     - retry queue overflow, if built that way
     - The S1 term is decoded from ``s1_valid_o`` and ``s1_ctl_o``
       (requester 8, OP_FORCE_UNLOCK), and two flops carry it to S2 and
       S3. The front end drives ``grant_requester_o`` from the control word
       that it registers, so ``s1_ctl_o.requester`` is the grant cycle's
       ``grant_requester_o``, which ``a_s1_from_grant`` in ``sb_cache``
       checks.
     - test_force_unlock_with_waiters, test_force_unlock_read_lock_on_fill,
       test_lock_unlock_with_waiters
   * - r2
     - Every reader of the moved registers must move with them. The
       assertions ``a_answer_five_after_grant`` and ``a_grant_index_known``
       read the grant inputs of ``sb_tag_pipe``, the layout top of the QPC
       tag unit takes them, and the front end's pin script names its grant
       data and mask outputs.
     - check missing
     - ``a_answer_five_after_grant`` moves to ``sb_cache`` and compares the
       S5 control word with the front end's grant word five cycles before,
       across both units. ``a_grant_index_known`` moves to the front end's
       grant. ``sb_pnr_qpc_tag`` takes the S1 ports, the front end's layout
       top is written again by ``make_qpc_tops.py``, and
       ``qpc_front_pins.tcl`` names ``s1_data_o`` and ``s1_mask_o``. No
       hierarchical reference in dv/tb, dv/tests, dv/gate or dv/formal, no
       row of dv/coverage/rtl_exclusions.txt and no row of the mutant table
       names the moved lines.
     - ``make lint``, ``make elab``, test_basic, test_locks
   * - r3
     - Every S1 consumer must keep its cycle: the tag RAM read
       (``tag_rd_en_o`` and ``tag_rd_set_o``), the way-mask lookup into S2,
       the S1 entry of the writes in flight that the data write queue
       counts, and the S2 registers. A register added on either side of the
       new port would issue the tag read at S2, and S3 would compare a word
       a cycle old.
     - data corruption, if built that way
     - The front end's registers load the same grant word as before, with
       the same resets. The pipeline reads ``s1_valid_i``, ``s1_ctl_i``,
       ``s1_data_i`` and ``s1_mask_i`` where it read its own registers and
       adds none, so every consumer sees the same value in the same cycle.
     - ``a_answer_five_after_grant``, test_hit_and_miss,
       test_hit_latency_under_misses
   * - r4
     - The scrubber's slot enters at S1, at the tag RAM's read port, in a
       cycle after one in which the front end granted nothing.
     - ambiguity
     - The slot is unaffected. The array still reads for
       ``tag_rd_en_o || scrub_s1``, and ``tag_rd_en_o`` is the same S1 valid
       in the same cycle, which is low in the scrub's S1.
       ``a_scrub_slot_empty`` checks the slot at S3 and S5.
     - test_scrub_interval, test_scrub_and_request_race,
       test_scrub_interval_six_busy
   * - r5
     - The draft said that the front end's S1 data register drives every
       data and mask bit of the line, 2,304 bits of data in QPC. The mask
       has a register of its own, and a QPC line is 256 bytes (``sb_pkg``).
     - ambiguity
     - The Architecture (Pipeline) gives 2,048 bits for the data register
       and 256 for the mask register, 2,304 in all.
     - none, documents only
   * - b1
     - An install and a request at S2 meet on the same set and way in the
       same cycle, and the read of that way is now picked without the
       install.
     - none found
     - None needed. The installed way is fill-pending until the edge, so it
       is never live for the request and its bank is not read.
     - ``a_install_not_read``, the top-level tests
   * - b2
     - The bank pick without the install must pick the same reads as the
       earlier form with it.
     - none found
     - None needed. A miter of the two forms was proved equal by
       k-induction in SymbiYosys under either of the engine's facts about
       the install (a fill-pending way is never live). Without those facts
       the proof fails, so the pick depends on them.
     - miter proof outside the repository, not part of ``make formal``;
       ``a_install_not_read`` in simulation
   * - b3
     - ``a_install_not_read`` in its first form,
       ``(installed & ~probe_hit_i & live) == '0``, left out every way that
       hits in the write queue's probe. An installed way is in the queue,
       so the assertion could never fail.
     - check that could not fail
     - The assertion now checks ``s2_valid_i |-> (installed & live) == '0``
       (211fbcc).
     - ``a_install_not_read``
   * - b4
     - ``s2_inst_o`` of the way states looks the install's loss up in the
       row of the S2 set, not in the install's own row, and must equal the
       earlier install term in every way state.
     - none found
     - None needed. The two were proved equal for every way state in a
       SymbiYosys run outside the repository (231 s), and a copy with a
       planted fault fails the proof.
     - that proof, not part of ``make formal``; ``a_s2_install`` in
       simulation
   * - b5
     - Each lock record's tag is compared with the S3 line beside its set
       compare, and only the outcome is picked by way. The result must
       equal the earlier compare of the record picked by way.
     - none found
     - None needed. Read from the RTL.
     - ``a_record_match`` in simulation
   * - b6
     - Each 256-bit column of the bank word selects its bank from its own
       copy of the S4 bank register (``g_read_column[c].rd_bank_q``). Copies
       that disagreed after reset or during a scrub would mix two banks in
       one line.
     - none found
     - None needed. Read from the RTL: every copy has the same reset and
       loads the same bank in every cycle.
     - none, read only
   * - b7
     - Inside the engine the install still reaches ``bank_rd_o`` and
       ``dwq_probe_hold_o`` through the write queue's probe, which sees the
       install in the same cycle. The bank pick without the install removes
       that path only from the QPC tag unit laid out alone.
     - timing, claim too wide
     - Not made. A second probe vector that leaves out the install would
       take it off those outputs. The Architecture (Bank reads) and the
       timing notes now say that the path stays inside the engine, and the
       README lists it under Known issues.
     - none
   * - b8
     - The first cycle after reset, with the registers of these changes at
       their reset values.
     - none found
     - None needed. Read from the RTL.
     - none, read only
