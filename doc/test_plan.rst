Test plan
=========

The top-level testbench drives ``sb_top`` from cocotb on the simulator, with
all six clients of all five caches, the AXI host port and the APB registers
attached. Every response and every host transfer is checked against a
transaction-level reference model written from the Interface document. The
model never looks inside the RTL, and expected values come only from it or
from figures worked out by hand from the specification.

Tests start from random register and memory contents (the simulator's
two-state random mode, seed 1), with every RTL assertion on, and reset the
block before traffic. Each test states its own watchdog bound in cycles. A
test fails when no grant, response or host transfer happens within that bound
while work is outstanding.

Running
-------

``make test`` in dv/tests runs the suite, and the top-level ``make test``
calls it. The tests are split over two simulations that run in parallel. The
whole suite, with the known-issue run, took about a minute and a half here.

==========================  ====================================================================
Output (under build/dv)     Contents
==========================  ====================================================================
model_unit.log              plain-Python checks of the model, the host memory and the port rules
suite_a, suite_b            the two simulations, each with sim.log and results.xml
known                       the known-issue tests, run on their own
targets.rst                 the target figures of the last run, as a table
cover_points.txt            the cover points of the last run, with every bin never hit
==========================  ====================================================================

Tests listed in dv/tests/known_issues.txt run in a third simulation. Their
outcome is printed with the reason, and they do not fail ``make test``. A
known-issue test that starts passing is reported so that it can come off the
list.

Testbench
---------

=====================  =================================================================
File (dv/tb)           Role
=====================  =================================================================
sb_types.py            field widths of ``sb_pkg`` and the packing of the request and
                       response structs into the packed port vectors
sb_model.py            reference model of every cache, the lock rules and the translation
                       walk
hostmem.py             host memory on the cocotbext-axi memory classes, with latencies,
                       ordering, interleaving, error injection and reset
axi_monitor.py         the block's host port rules, and fills and write-backs as line
                       events for the model
env.py                 clock, reset, client drivers, response monitors, AXI channels on
                       cocotbext-axi, APB on cocotbext-apb, watchdog and end-of-test checks
registers.py           register access by the names of the C register header
sb_coverage.py         cover points (cocotb-coverage)
scenarios.py           stimulus shared by the tests
=====================  =================================================================

Clients
~~~~~~~

Each client holds a queue of requests. A request is presented as soon as the
client is free and its earliest cycle has come, and held until granted. The
grant is the cycle in which valid and ready are both high, sampled at the
clock edge that ends it. Tags are drawn at random from the client's free tags,
so that no two outstanding requests of one client share a tag. Response ready
is high or random per client, with a probability set by the test.

Host memory
~~~~~~~~~~~

Untouched host memory holds a fixed pseudo-random pattern, so every line of
every table has its own content without a preload. A read takes its data when
its AR is accepted and returns after a latency drawn from 100 to 600 cycles,
or after a fixed latency (333 cycles for the targets). Reads of different IDs
return in any order and their beats interleave at random. Reads of one ID
return in order. A write is applied when its B is sent, after its own
latency, and a write that gets an error response is not applied. AR, AW and
W ready and R and B valid can drop at random. SLVERR or DECERR is injected on
chosen reads or writes, B responses can be held back, and single reads can be
given a latency of their own. At reset everything in flight is dropped.

Reference model
---------------

The model keeps one image of every line a client has touched, taken from
host memory at the first request to it. Requests change the image in grant
order, as the Interface document requires (Per-line order). A read expects
the entry with every earlier write applied, and a write expects the entry
after its own write. MTT entries are placed in their 64-byte line.

The status of a request is known only when its response arrives, and it
decides whether a write takes effect. So the model resolves the requests of
each line in grant order, and a request is judged once every earlier request
to the line has been answered. The rules are these:

* ST_OK must carry the image at the request's place in grant order.
* ST_HOST_ERR is accepted only for a line whose fill failed no earlier than
  the grant (with a grace of 160 cycles for the chain walk), and the request
  changes nothing. Tests of single chains turn on a strict rule as well: a
  request granted while the failed read was in flight must get ST_HOST_ERR.
* ST_POISONED is accepted only after a failed write-back of the line. From the
  first poisoned response in grant order, every later request must be
  poisoned, and a request granted two cycles after the failed B must be
  answered at ``t+5``.
* ST_UNSUPPORTED, ST_RANGE_ERR and ST_LOCK_ERR are worked out at the grant,
  in the Interface document's order, and must come at ``t+5``.
* Every status other than ST_OK carries zero data, and no response comes
  before ``t+5``.

Locks follow the Interface document (Locks): a line has an owner and a queue
of deferred requests, the owner's requests take effect at once, and a
write-unlock replays the queue. Until locks are built the model answers both
lock opcodes ST_UNSUPPORTED. The translation walk of the Interface document
(Translation) is in the model as a function and is checked against the
document's example in plain Python.

Checks in every test
--------------------

* Every request gets exactly one response, matched by tag per client and
  cache, and no response comes without a request.
* The response status and data agree with the model.
* At most one host read of a line is in flight, from its first AR to its
  last R beat, and no read of a line is issued while its write-back awaits B.
* An ID is reused only after every beat or B of its previous use, a read is
  issued only for a line that some request waits on, bursts are INCR with
  64-byte beats, never cross 4 KB, and split only at a 4 KB boundary, write
  strobes are all ones and WLAST ends each piece.
* Every write-back carries a version of the line that the clients wrote, newer
  than the last one written back. A write-back of a line that was never
  written is an error.
* While in reset and until cycle ``r``, every ready and valid output and
  ``irq_o`` are low.
* At the end, every touched entry is read back through the client ports and
  compared with the model. Then the sets of every line whose host copy still
  differs from the model are evicted with reads of untouched lines, up to
  four rounds, and host memory must then equal the model for every touched
  line that is not poisoned.

Tests
-----

===================  =================================  ============================================================
Module               Test                               What it checks
===================  =================================  ============================================================
test_basic           test_unconfigured_range_error      requests before configuration get ST_RANGE_ERR at ``t+5``
test_basic           test_early_status                  index at the table size, every opcode a port does not take,
                                                        both on the unlock lane, and their precedence
test_basic           test_hit_and_miss                  read and write misses fetch once, later reads and writes hit
                                                        at ``t+5``, on every cache and across the entries of an MTT
                                                        line
test_basic           test_hit_under_miss                60 hits at ``t+5`` while a miss waits for the host
test_basic           test_merge_into_pending_fill       six clients miss on one line, one host read
test_basic           test_write_chain_order             ten writes and reads chained on a fill, applied in grant
                                                        order, line installed dirty
test_basic           test_dirty_eviction                fifth line of a full set evicts way 0, which is written back
                                                        and refetched
test_basic           test_read_from_writeback_buffer    reads of a line awaiting B answered at ``t+5``
test_hazards         test_write_to_pending_fill         writes granted from 12 cycles before to 12 after the fill
                                                        ends
test_hazards         test_miss_to_writeback_line        writes and reads to a line awaiting B wait for B, then one
                                                        fetch
test_hazards         test_pid_exhaustion_one_target     PIDs plus 24 requests to one line, every cache
test_hazards         test_fill_error_with_waiters       SLVERR on a fill with five waiters, chain answered
                                                        ST_HOST_ERR
test_hazards         test_rsp_backpressure_isolation    one client stops taking responses, the others complete
test_hazards         test_release_no_starvation         a client with a hit every cycle still gets its released
                                                        responses
test_hazards         test_evict_then_read_back_to_back  read of dirty victim V granted 0 to 3 cycles after the miss
                                                        that evicts it
test_hazards         test_b_between_s1_and_s3           write-back B released at every cycle from four before to six
                                                        after a chained write's grant
test_hazards         test_retry_same_line_pair          with every PID in use, a write and a read to one line
                                                        retried in order
test_hazards         test_wait_queue_wake               fifth miss to a set with four pending ways parks, takes
                                                        merges, wakes
test_hazards         test_pid_exhaustion_full_rate      misses at one per cycle on every cache until ready drops
test_hazards         test_hot_line_write_stream         300 writes and reads to one QPC line, one per cycle, none
                                                        refused
test_hazards         test_chain_head_pid_reuse          twelve-entry chain with every other PID taken and followers
                                                        retried
test_reset           test_reset_mid_traffic             reset with fills and write-backs in flight, then traffic
                                                        again
test_reset           test_request_in_first_cycle        requests and an APB read held through reset, granted in
                                                        ``r``
test_host_port       test_split_line_4k                 QPC table 64 bytes past a 4 KB boundary, split reads and
                                                        writes
test_host_port       test_fill_error_split_burst        SLVERR on the first piece, second piece 300 cycles later, a
                                                        miss waiting for the PID
test_host_port       test_interleaved_beats             120 requests per cache, interleaved beats, every channel
                                                        stalled at random
test_host_port       test_decerr_one_beat_fill          DECERR on a one-beat fill with three chained writes
test_host_port       test_writeback_error_poisons       SLVERR on a B with a chained write and read, and later
                                                        requests
test_host_port       test_writeback_split_b_error       DECERR on the second piece of a split write-back, with a
                                                        chained write
test_host_port       test_error_record_and_irq          ID, PSLVERR on unmapped words, error record, overflow,
                                                        interrupt status and ``irq_o``, and their clearing
test_random          test_random_mix_seed1, _seed2      250 requests per cache over crowded sets, backpressure
                                                        everywhere
test_random          test_random_mix_errors             the same with fill and write-back errors at random
test_targets         (three tests)                      the targets, below
test_protocol_cases  (two tests)                        the protocol models' counterexamples, below
test_checkers        (four tests)                       faults planted in the testbench's own host memory and
                                                        monitor (flipped fill data, lost write data, a B that never
                                                        comes, a forgotten request), each test marked as expected to
                                                        fail
===================  =================================  ============================================================

The requirements' corner cases map as follows: a write to a line whose fill is
pending (test_write_to_pending_fill, test_write_chain_order), a miss to a line
in the write-back buffer (test_miss_to_writeback_line), PID exhaustion with
every miss chained to one target (test_pid_exhaustion_one_target), and SLVERR
on a fill with waiters (test_fill_error_with_waiters). The invalidate with a
five-deep chain is planned with the maintenance engine.

Design review
~~~~~~~~~~~~~

=====  =========================================================================  =========================
Row    Test                                                                       Status
=====  =========================================================================  =========================
2      test_rsp_backpressure_isolation                                            fails, see Known issues
3      test_hit_latency_under_misses, test_chain_release_bound,                   pass
       test_release_no_starvation
4      test_chain_release_bound, test_throughput_per_cache (release after the     chain bound passes,
       last fill beat is reported)                                                throughput see below
5      test_fill_error_split_burst                                                pass
6      test_writeback_error_poisons                                               pass
9      test_evict_then_read_back_to_back, test_b_between_s1_and_s3                pass
10     test_retry_same_line_pair, test_wait_queue_wake                            pass
11     test_pid_exhaustion_full_rate                                              pass
11     test_ecc_double_clean_full_pipe                                            planned (ECC)
12     test_throughput_per_cache                                                  see Targets
13     test_hot_line_write_stream                                                 pass
a      test_chain_head_pid_reuse                                                  pass
=====  =========================================================================  =========================

Protocol-model counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample of the Protocol models document (Counterexamples and
their tests) is a directed test in test_protocol_cases, once its features are
built.

=====================  ==============================================================  ======================
Counterexample         Test                                                            Status
=====================  ==============================================================  ======================
model_wb_read_b        test_model_wb_read_b: B released from three cycles before to    pass
                       eight after the read's grant, on CQC and QPC
model_dwq_full         test_model_dwq_full: two chained writes install while 40 write  pass
                       and read hits to two other lines of the set pass, QPC, MPT, MTT
model_lock_resp        test_model_lock_resp                                            planned (locks)
model_fill_err_lock    test_model_fill_err_lock                                        planned (locks)
model_wb_read_inv      test_model_wb_read_inv                                          planned (maintenance)
model_inv_locked       test_model_inv_locked                                           planned (locks,
                                                                                       maintenance)
model_poison_waiter    test_model_poison_waiter                                        planned (maintenance)
model_dbe_replay       test_model_dbe_replay                                           planned (ECC)
model_dbe_s3           test_model_dbe_s3                                               planned (ECC)
=====================  ==============================================================  ======================

Targets
-------

The figures are written to build/dv/targets.rst by ``make test``. These are
from the run of the suite at the time of writing.

===============================================  =======================  ==========  ======
Target (the Interface document)                  Measured                 Target      Result
===============================================  =======================  ==========  ======
Hits at ``t+5`` over a 50% miss mix, every PID   all hits, every cache    all         pass
in use (test_hit_latency_under_misses)           (245 to 260 per cache)
Chain of nine, response by ``f+n+3``             ``f+n+2`` for every n,   ``f+n+3``   pass
(test_chain_release_bound)                       every cache
Refused request cycles at the target load,       0 on every cache         0           pass
reads only (test_throughput_per_cache)
Refused request cycles at the target load,       QPC 1,496, CQC 16,       0           miss
30% writes (test_throughput_per_cache)           SRQC 5, MPT 1,514,
                                                 MTT 1,450
===============================================  =======================  ==========  ======

The throughput streams offer one request per cycle for QPC, MPT and MTT and
one per two cycles for CQC and SRQC, from the six clients in turn, 1,500
cycles each, with 15% misses (30% for MTT) to lines never used before and
hits to 16 resident lines. The specification does not fix the share of
writes, so each cache is measured with reads only and with 30% writes. At a
load of one request per cycle a single lost grant leaves a request waiting in
every later cycle, so the refused-cycle figure grows to the length of the
stream. The run also reports the cycles in which a request was offered and
none was granted (QPC 44, CQC 14, SRQC 5, MPT 27 and MTT 19 with 30% writes)
and the response time after the last fill beat, which is 3 to 9 cycles.

Cover points
------------

=============================  ==============================================================
Cover point                    Bins
=============================  ==============================================================
top.request                    cache, opcode (read, write, other), context at the grant (plain,
                               fill of the line in flight, write-back of the line in flight),
                               and the crosses cache x opcode and opcode x context
top.response                   status, latency (``t+5``, under 100 cycles, host), crosses
                               opcode x status and cache x latency
top.mtt                        entry offset 0 to 7 x read and write
top.fill                       cache, response (OKAY, SLVERR, DECERR), requests waiting on the
                               line (1, 2 to 4, 5 to 8, 9 or more), split, response x waiting
top.writeback                  cache, response, split
top.host.interleaved_beats     beats of different IDs interleaved
top.reset.mid_traffic          reset with host transfers in flight
top.request.refused            a request refused at least once, per cache
=============================  ==============================================================

Combinations that cannot happen (an unsupported opcode with any status but
ST_UNSUPPORTED, a read or write answered ST_UNSUPPORTED) are excluded. The
last run hit 97.9% of the bins. The bins never hit are DECERR fills with five
or more waiters and SLVERR fills with nine or more.

Line and branch coverage come from the same tests on Verilator, with ``make
coverage`` in dv/tests, which is not part of ``make test``. Its build takes
about six minutes. One run over every test, the known issues included, gave
the same outcome as the simulator (two failures, the known issues) and
reached 1,138 of 1,165 line points and 5,581 of 6,025 branch points, as
counted in the output of ``verilator_coverage -write-info``. No exclusions
are applied yet.

Planned
-------

These tests wait for their features (Interface document, Build status).

==========================================  ===============================================
Feature                                     Tests
==========================================  ===============================================
Locks                                       test_lock_unlock_with_waiters,
                                            test_lock_pid_exhaustion,
                                            test_lock_in_chain_owner_entries,
                                            test_unlock_chained_write_set_full,
                                            lock rules and the locks example
Maintenance engine                          test_invalidate_five_deep_chain,
                                            test_writeback_all_then_evict,
                                            test_force_unlock_with_waiters,
                                            test_invalidate_poisoned_slot, flush-all
Translation unit                            walk of zero, one and two levels, each check
                                            of the walk, host errors and poisoned entries
Prefetcher                                  doorbell hints, next-line MTT prefetch, drops
ECC and scrubber                            test_ecc_double_clean_full_pipe, single and
                                            double-bit errors on clean and dirty lines
Event counters                              hit, miss, merge and eviction counts
==========================================  ===============================================

When the prefetcher lands, the rule that a host read needs a waiting request
must allow prefetch reads of QPC and MTT lines.

Known issues
------------

==========================================  =============================================================
Test                                        Reason
==========================================  =============================================================
test_rsp_backpressure_isolation             While CQC client 0 holds its response ready low with twelve
                                            reads outstanding, client 5's write to index 0x177 (granted in
                                            cycle 86) gets no host read and no response until client 0
                                            takes its responses again, about 3,400 cycles later.
test_throughput_per_cache                   With 30% writes at the target load every cache loses grant
                                            slots (QPC 44 cycles with no grant in 1,500), so the target
                                            is missed. With reads only no request is refused.
==========================================  =============================================================

Known weaknesses of the testbench:

* In random tests the model accepts ST_HOST_ERR for any request granted up to
  160 cycles after a failed fill of its line, so a request that wrongly joins
  a failed chain in that window is not caught there. The directed error tests
  use the strict rule.
* The order of one chain's responses to one client is checked only in
  test_chain_release_bound.
* Hit latency is checked exactly where the test knows a request hits (lines
  kept resident in sets no miss touches) and for every early status.
  Elsewhere only the five-cycle minimum is checked.
* The throughput figures depend on the share of writes, which the
  specification leaves open.
