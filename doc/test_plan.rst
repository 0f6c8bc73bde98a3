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
block before traffic. One module, test_x_start, runs in a four-state
simulation that starts from X instead, so that an output left unknown by
reset shows up. Each test states its own watchdog bound in cycles. A
test fails when no grant, response or host transfer happens within that bound
while work is outstanding.

Running
-------

``make test`` in dv/tests runs the suite, and the top-level ``make test``
calls it and then the unit testbenches of dv/unit. The top-level suite has
286 tests in 30 modules. One of them is on the known-issue list. Of the
rest, 274 run split over five two-state simulations (``SUITE_A`` to
``SUITE_E`` in dv/tests/Makefile) and a short four-state one, and the 11
tests of test_ram_wrappers run only in the simulation on the synthesis RAM
wrappers described below. The simulations run as many at once as the
machine has cores (up to six). The unit testbenches have their own counts
in Unit testbenches below.
``make targets`` runs the four tests of test_targets_long, which no other
target runs.

One more two-state simulation (``make suite-syn``, ``SUITE_SYN``) builds
``sb_top`` with the synthesis versions of the RAM wrappers from syn/ram/ in
place of those of rtl/common/, and with our models of the PDK's RAM and
register file macros from dv/gate/. The synthesis wrappers tile every array
over 4,096 bits onto macros, so a word address is split into a word within a
macro and a macro row, and a wide word into columns of macros. The other
simulations never see that mapping. This run takes test_basic and
test_ram_wrappers, which aims at the address bits, rows and columns of every
array. Tests that deposit into the arrays of the simulation wrappers, which
is how the ECC tests inject errors, cannot run on it, because those arrays
do not exist there.

==========================  ====================================================================
Output (under build/dv)     Contents
==========================  ====================================================================
model_unit.log              plain-Python checks of the model, the host memory and the port rules
suite_a to suite_e          the five two-state simulations, each with sim.log and results.xml
suite_x                     the four-state simulation of test_x_start
suite_syn                   the simulation on the synthesis RAM wrappers and the macro models
known                       the known-issue tests, run on their own
targets.rst                 the target figures of the last run, as a table
cover_points.txt            the cover points of the last run, with every bin never hit
==========================  ====================================================================

Tests listed in dv/tests/known_issues.txt run in a simulation of their own.
Their outcome is printed with the reason, and they do not fail ``make test``. A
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
maint_driver.py        the maintenance command queue seen from the driver, and the probe
                       that dates an invalidate's grant (Maintenance)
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
* ST_HOST_ERR is accepted for the request that opened a failed chain and for
  the requests that joined it, and the request changes nothing. The head must
  be granted no later than the failed read's first AR and answered after its
  last R beat, and each failed read explains one head. A later request joins
  only if the request before it in the line's grant order got ST_HOST_ERR
  and it was granted no later than two cycles after that response (see
  Failed chains below). Tests of single chains turn on a strict rule as well:
  a request granted while the failed read was in flight must get
  ST_HOST_ERR.
* ST_POISONED is accepted only after a failed write-back of the line, never
  in a cycle before its B. From the first poisoned response in grant order,
  every later request must be poisoned, and a request granted in any cycle
  after the failed B must get ST_POISONED at ``t+5``, because the line is
  then already poisoned. Requests granted up to the cycle of the B may get
  ST_OK (a hit, or a read from the write-back buffer) or ST_POISONED (a chain
  that waited for the B, answered at release). The owner of a locked line is
  the exception. Its own requests and its write-unlock are still answered
  ST_OK with the line's data after the failed B (Interface, Locks). A
  request still waiting when the B failed keeps its place before the
  driver's invalidate that drops the line, so it must not get ST_OK even
  when it is answered after that invalidate (a hit at ``t+5`` and a request
  that waited behind the owner's lock excepted).
* A maintenance command may complete with HOST_ERR without a failed
  write-back of its own lines once as many of the cache's lines as it has
  write-back slots hold an unfreed failed write-back or double-bit poison,
  because the lines it could not write back then stay cached and dirty. After
  a write back all or flush that ends so, host memory is checked only for the
  lines written back while the command ran.
* ST_UNSUPPORTED, ST_RANGE_ERR and ST_LOCK_ERR are worked out at the grant,
  in the Interface document's order, and must come at ``t+5``.
* Every status other than ST_OK carries zero data, and no response comes
  before ``t+5``.

Failed chains
~~~~~~~~~~~~~

The Interface document (Errors) answers every entry of a failed chain with
ST_HOST_ERR and lets a later request open a new chain, but the cycle in
which a chain stops taking requests is not visible at the ports. It closes
when the release walk passes its tail, and the walk can start late, behind
other chains, and can be kept going by requests that keep joining. So no
fixed window is right. What the ports do show is that the walk reaches an
entry no later than that entry's response, and a request joins at S3, three
cycles after its grant. A request granted more than two cycles after the
response of the previous entry therefore cannot have joined, and the model
rejects ST_HOST_ERR for it. The bound is loose when the previous response
waited for its client's ready, and the directed tests add the strict rule
for requests granted while the read was in flight.

The translation walk of the Interface document (Translation) is in the model
as a function and is checked against the document's example in plain Python.

Locks
~~~~~

The model follows a QPC line's lock the way the Interface document (Locks)
suggests. Each line has an owner and a queue of deferred requests. At its
grant a read-lock sets its client's lock record, and if the line has no
owner it takes effect and its client becomes the owner. A request from
another client to an owned line goes to the queue, and a request from the
owner takes effect at once. A write-unlock takes effect like a write, clears
the owner and the record, and replays the queue in order under the same
rule, so a read-lock met in the queue makes its client the owner and the
other clients' entries behind it stay queued. A read-lock answered with
ST_HOST_ERR or ST_POISONED clears its record when the response arrives, and
when it is judged the queue behind it is replayed as though it had never
been issued. Every test runs with locks on.

The lock checks are these:

* ST_LOCK_ERR is worked out at the grant. A read-lock while the client's
  record is set, a write-unlock from a client that does not own the line, and
  a write-unlock of another index than the one locked each expect it at
  ``t+5``. ST_UNSUPPORTED and ST_RANGE_ERR come first.
* A write-unlock that holds the lock must be answered ST_OK at ``t+5``.
* A write-unlock granted while a read-lock of its client is surely
  unanswered expects ST_LOCK_ERR at ``t+5``. The model counts a read-lock as
  surely unanswered up to ``t+5`` of its grant, while it waits in the
  deferred queue, and while a host read of its line that started after its
  grant is in flight. Otherwise an unlock granted before the client has taken
  the read-lock's response may get either answer, and the model stops the
  test.
* A request of the owner to its locked line, granted after the read-lock's
  ST_OK response, must be answered at ``t+5``. Owner requests granted
  before that response may be served by a chain walk (Protocol models, rule
  1), so only the five-cycle minimum is checked for them.
* A client holds a line from its read-lock's ST_OK response to the grant of
  its write-unlock. A read-lock answered ST_OK while another client holds the
  line, or while its own client holds another, is an error, so no two
  clients ever hold one line. So is a read-lock answered ST_OK before the
  requests ahead of it in the line's order have let it take the lock.
* A request answered ST_OK while it is still in the deferred queue is an
  error, since it has passed the lock.
* At the end of a test no line may still be locked, and the responses of one
  unlock's release to one client must have left in release order. Read-locks
  are left out of the order check, because one that takes the lock during a
  walk answers when the walk closes (Protocol models, rule 1).
* A write-unlock granted before its client has taken the read-lock's ST_OK
  response breaks the client obligations and stops the test as a testbench
  fault, because the specification leaves its outcome open.

Every write-unlock keeps the list of requests its replay applied, in order.
An entry at place ``n`` of the queue gets the bound ``t+4+n+3`` of the
Interface document (Chain release), moved out by one cycle for each other
response on the same client's port. Entries left queued behind a new owner
still count as places, since the walk passes them. A read-lock that takes
the lock in the walk has no bound, because it answers when the walk closes
(Protocol models, rule 1) and the Chain release section does not say how
much later that is. The directed tests check the bound where the release
engine is idle, and record the worst case as a figure.

Checks in every test
--------------------

* Every request gets exactly one response, matched by tag per client and
  cache, and no response comes without a request.
* The response status and data agree with the model.
* Every piece of a split read or write-back starts where the previous
  pieces end, counted from the line address, on a 4 KB boundary.
* At most one host read of a line is in flight, from its first AR to its
  last R beat, and no read of a line is issued while its write-back awaits B.
* An ID is reused only after every beat or B of its previous use, a read is
  issued only for a line that some request waits on (or that a prefetch or a
  walk may read, see Translation and prefetch), bursts are INCR with
  64-byte beats, never cross 4 KB, and split only at a 4 KB boundary, write
  strobes are all ones and WLAST ends each piece.
* Every write-back carries a version of the line that the clients wrote, newer
  than the last one written back. A write-back of a line that was never
  written is an error.
* While in reset and until cycle ``r``, every ready and valid output and
  ``irq_o`` are low.
* In test_x_start, from cycle ``r`` on, every ready, valid and interrupt
  output is 0 or 1 in every cycle, and so are the AXI address, ID, length,
  size, burst and write data while their valid is high, each response lane
  while its valid is high, and PRDATA and PSLVERR of an APB read.
* At the end, every touched entry is read back through the client ports and
  compared with the model. Then the sets of every line whose host copy still
  differs from the model are evicted with reads of untouched lines, up to
  four rounds, and host memory must then equal the model for every touched
  line that is not poisoned.

Tests
-----

===================  ======================================  ============================================================
Module               Test                                    What it checks
===================  ======================================  ============================================================
test_basic           test_unconfigured_range_error           requests before configuration get ST_RANGE_ERR at ``t+5``
test_basic           test_early_status                       index at the table size, every opcode a port does not take,
                                                             both on the unlock lane, and their precedence
test_basic           test_hit_and_miss                       read and write misses fetch once, later reads and writes hit
                                                             at ``t+5``, on every cache and across the entries of an MTT
                                                             line
test_basic           test_hit_under_miss                     60 hits at ``t+5`` while a miss waits for the host
test_basic           test_merge_into_pending_fill            six clients miss on one line, one host read
test_basic           test_write_chain_order                  ten writes and reads chained on a fill, applied in grant
                                                             order, line installed dirty
test_basic           test_dirty_eviction                     fifth line of a full set evicts way 0, which is written back
                                                             and refetched
test_basic           test_read_from_writeback_buffer         reads of a line awaiting B answered at ``t+5``
test_basic           test_plru_victim_order                  every way dirty, hits in random orders, the next miss writes
                                                             back the way the tree PLRU names and no other, three sets
                                                             per cache, four rounds each
test_basic           test_lock_opcodes_unsupported           both lock opcodes on every client of CQC, SRQC, MPT and MTT
                                                             and write-unlock on the QPC request ports, resident and
                                                             absent lines, all ST_UNSUPPORTED at ``t+5`` with no host
                                                             read
test_basic           test_write_queue_idle_candidate         reads hold QPC bank 0 while writes to it queue, and in the
                                                             cycle before each idle S3 the queue asks for, each RAM
                                                             reads back an entry aged 47 cycles or more, which drains
test_basic           test_weight_lowered_under_traffic       MTT misses to distinct lines from all six clients at full
                                                             rate while WEIGHT0 goes between 0x11FF_FFFF and 0x1111_1111
                                                             every 150 cycles: no assertion fails, every request is
                                                             answered with the model's data
test_ram_wrappers    test_qpc_sets                           tag RAM and data banks of QPC: four dirty lines in each of
                                                             31 sets (0 and 511, each with one bit flipped, and every
                                                             32nd set), every entry read back at ``t+5`` from the arrays
                                                             once the write queue is empty, then four misses at once per
                                                             set, and every line written back exactly once
test_ram_wrappers    test_cqc_sets                           the same on CQC, 22 sets (0 and 255 and their one-bit
                                                             neighbours, every 32nd set)
test_ram_wrappers    test_srqc_sets                          the same on SRQC, 17 sets (0 and 127 and their one-bit
                                                             neighbours, every 32nd set)
test_ram_wrappers    test_mpt_sets                           the same on MPT, 31 sets
test_ram_wrappers    test_mtt_sets                           the same on MTT, 48 sets (0 and 1023 and their one-bit
                                                             neighbours, every 32nd set), all eight entries of every
                                                             line read back
test_ram_wrappers    test_qpc_pids_and_slots                 line, payload, retry, write-back and response RAMs of QPC:
                                                             a write miss on each of the 64 PIDs at once with its fill
                                                             held, 34 claimed write misses queued, four write hits per
                                                             client with response ready low, then the fills released so
                                                             that every released response waits in the line RAM, the
                                                             rest drained at 30% ready, and 32 dirty victims with AW and
                                                             W stalled, read from the write-back buffer at ``t+5`` and
                                                             then written back on all 32 slots
test_ram_wrappers    test_cqc_pids_and_slots                 the same on CQC, 32 PIDs, 34 claims, 16 slots
test_ram_wrappers    test_srqc_pids_and_slots                the same on SRQC, 32 PIDs, 34 claims, 16 slots
test_ram_wrappers    test_mpt_pids_and_slots                 the same on MPT, 64 PIDs, 34 claims, 32 slots
test_ram_wrappers    test_mtt_pids_and_slots                 the same on MTT, 128 PIDs, 42 claims, 64 slots
test_ram_wrappers    test_write_queue_entries                on all five caches at once, three clients read bank 0 in
                                                             every cycle while the other three write 24 lines of bank 0
                                                             and read them back from the queue: more than 16 entries
                                                             are held at once, and the lines read back right from the
                                                             bank afterwards
test_hazards         test_write_to_pending_fill              writes granted from 12 cycles before to 12 after the fill
                                                             ends
test_hazards         test_miss_to_writeback_line             writes and reads to a line awaiting B wait for B, then one
                                                             fetch
test_hazards         test_pid_exhaustion_one_target          PIDs plus 24 requests to one line, every cache
test_hazards         test_fill_error_with_waiters            SLVERR on a fill with five waiters, chain answered
                                                             ST_HOST_ERR
test_hazards         test_rsp_backpressure_isolation         one client stops taking responses, the others complete
test_isolation       test_slow_client_replays                CQC client 0 holds ready low with two replays at the retry
                                                             queue's head and a full FIFO, client 1's claimed miss and
                                                             merge behind them are answered within three host round
                                                             trips (Isolation in the Interface document)
test_hazards         test_release_no_starvation              a client with a hit every cycle still gets its released
                                                             responses
test_hazards         test_evict_then_read_back_to_back       read of dirty victim V granted 0 to 3 cycles after the miss
                                                             that evicts it
test_hazards         test_b_between_s1_and_s3                write-back B released at every cycle from four before to six
                                                             after a chained write's grant
test_hazards         test_retry_same_line_pair               with every PID in use, a write and a read to one line
                                                             retried in order
test_hazards         test_wait_queue_wake                    fifth miss to a set with four pending ways parks, takes
                                                             merges, wakes
test_hazards         test_pid_exhaustion_full_rate           misses at one per cycle on every cache until ready drops
test_hazards         test_hot_line_write_stream              300 writes and reads to one QPC line, one per cycle, none
                                                             refused
test_hazards         test_chain_head_pid_reuse               twelve-entry chain with every other PID taken and followers
                                                             retried
test_hazards         test_all_writeback_slots_poisoned       every MPT write-back slot poisoned, then 100 misses to
                                                             invalid ways and a parked miss all complete
test_hazards         test_writes_drain_under_way0_hits       hits every cycle to way 0 of every MPT set, while writes and
                                                             two misses finish within 1,000 cycles
test_hazards         test_retried_read_invalidate_sweep      an SRQC read waiting in the retry queue for a PID through
                                                             its line's failed B, the PID freed 0 to 9, 20 and 40 cycles
                                                             after the driver starts the invalidate: ST_POISONED every
                                                             time, one replay in flight at the invalidate's S3
test_hazards         test_read_beside_lost_parked_write      a write parked through its line's failed B and a read
                                                             granted after the invalidate completed: the write
                                                             ST_POISONED, the read waits for the write's chain to close
                                                             and gets the host copy
test_bank_decisions  test_hit_evicted_by_miss_ahead          a read, a write or a miss granted one or two cycles behind a
                                                             miss that evicts way 0 of a full QPC or MPT set, clean and
                                                             dirty: a request to way 0's old line misses and is answered
                                                             after one read of it, issued after the write-back's B when
                                                             the line was dirty, but a read of a dirty line is answered
                                                             from the write-back buffer at ``t+5``, the second miss takes
                                                             way 2 as the PLRU says, each victim is written back once
                                                             with its last version, and a hit on way 1 right behind is
                                                             answered at ``t+5``
test_bank_decisions  test_dirty_victim_beside_drain          a miss whose only victim is a dirty or just written line in
                                                             bank 0, in a stream of one request a cycle that reads QPC or
                                                             MPT bank 0 at every S3 but the miss's, with writes to 12
                                                             other bank 0 lines: some of them still queued at the miss's
                                                             S3, every request up to the miss granted in the cycle
                                                             offered, every hit at ``t+5``, the victim written back once
                                                             with every write granted before the miss (one to twelve
                                                             grants ahead included), and the written lines read back
test_bank_decisions  test_double_bit_chain_behind            two flips in a QPC or MPT line, then a read or write and
                                                             seven reads and writes of six clients to the line on
                                                             consecutive cycles (the first six granted back to back) and
                                                             a hit on way 1 at ``t+5``. A clean line answers each request
                                                             once, ST_OK after one refetch with the writes applied in
                                                             grant order, and records ERR_ECC_DOUBLE once. A dirty line
                                                             answers all ST_POISONED at ``t+5`` and is never read or
                                                             written back
test_bank_decisions  test_scrub_beside_same_set_hits         one flipped bit in way 0 of each of 36 QPC and 9 MPT sets,
                                                             the line that the scrubber's first pass reads there (clean
                                                             in every other set, dirty in the rest), and a read or write
                                                             of way 0 or of another way one to five cycles before or
                                                             after the scrubber's slot for the set, or a hit in each of
                                                             those cycles, at SCRUB_INTERVAL 16: every hit ST_OK at
                                                             ``t+5``, ECC corrected as the hold rules give it by the end
                                                             of the scrub and one in all after a read of way 0, and the
                                                             record of that line (limits below)
test_review_cases    test_refetch_then_miss_in_set           review case F1: reads X and Y of a clean line with two flips
                                                             in a full QPC or MPT set, Y one or two grants behind X with
                                                             hits between, and a miss M of the set one or two grants
                                                             behind Y. X and Y get the host's entry after one refetch, M
                                                             is answered after one read of its line, M's line and X's hit
                                                             at ``t+5`` afterwards with the two lines the PLRU keeps, the
                                                             refetch's victim is read again, and later misses and reads
                                                             of every line of the set agree with the model
test_review_cases    test_scrub_drop_beside_miss             review case F1 with the scrubber: way 0 of six full SRQC
                                                             sets, the line that the scrubber's first pass reads there,
                                                             holds a clean line with two flips, and a miss of each set is
                                                             granted one to six cycles after the scrubber's slot for it
                                                             (SCRUB_INTERVAL 16, slots placed as in
                                                             test_scrub_beside_same_set_hits). Each miss takes way 0 and
                                                             is answered after one read of its line, which then hits at
                                                             ``t+5``, every old line of the sets reads back as the model
                                                             has it, ECC uncorrected rises by exactly one a set, and the
                                                             record holds the first set's error with OVERFLOW set
test_review_cases    test_poisoned_hit_then_miss_in_set      review case F1 with a dirty line: a read of a dirty line
                                                             with two flips in a full QPC or MPT set gets ST_POISONED at
                                                             ``t+5``, a miss of the set follows one or two grants later
                                                             and two more misses after it. The misses get ST_OK, the
                                                             first one's line hits at ``t+5``, the poisoned line answers
                                                             ST_POISONED at ``t+5`` after each miss and is never written
                                                             back
test_review_cases    test_refetch_reads_then_write           review case F2: reads X and Y, a write D and a read E of a
                                                             clean line with two flips, one grant a cycle or with a hit
                                                             after X, on QPC, MPT and MTT. X and Y get the host's entry,
                                                             D the host's entry under its write and E the same as D, all
                                                             once and after one refetch, and the line then hits at
                                                             ``t+5`` with D's write
test_review_cases    test_refetch_writes_with_payloads       review case F3: four or five writes with their own data and
                                                             masks, and in two patterns a read among them, to a clean
                                                             line with two flips within six grants, on QPC, CQC and MTT.
                                                             Every answer and the line afterwards hold the writes in
                                                             grant order, after one refetch
test_review_cases    test_read_beside_fill_end               review case F4: a miss with a write chained on it, then a
                                                             read R of the line, a write and a read behind R, with R
                                                             granted from four cycles before to six after the fill's last
                                                             R beat (timed by the host's read latency), on QPC and MPT. R
                                                             returns the filled entry under the chained write, and the
                                                             two behind it see the write ahead of them
test_review_cases    test_read_after_clean_write_hit         review case F5: a write hit W on a clean line with nothing
                                                             queued for it, zero to six hits or writes of other lines (in
                                                             W's bank or in others), then a read R of W's entry, on QPC,
                                                             MPT and MTT. Every request is answered at ``t+5``, R returns
                                                             W's answer, and over the runs W's line reached its bank both
                                                             before and after R's S3
test_review_cases    test_read_of_poisoned_victim            review case F6: a miss evicts a dirty QPC or MPT line with
                                                             two flips (the way the PLRU names), and a read of that line
                                                             is granted one, two or three cycles after the miss. The read
                                                             gets ST_POISONED, a later read ST_POISONED at ``t+5``, the
                                                             miss and the set's other lines hit at ``t+5`` afterwards,
                                                             and the line is never written back
test_review_cases    test_forced_unlock_beside_lock_refetch  review case F7: a forced unlock of a QPC line, written to
                                                             the command queue so that it is granted from two cycles
                                                             before to three after a read-lock hit that finds two flips
                                                             in the clean line. The command completes OK, the read-lock
                                                             gets the host's entry after one refetch and holds the lock,
                                                             another client's read waits behind it, and the owner's
                                                             unlock gets ST_OK at ``t+5`` and the waiter the unlock's
                                                             entry
test_review_cases    test_owner_request_behind_lock_refetch  review case F7b: a read-lock hit that finds two flips in a
                                                             clean QPC line and its owner's write one, two or three
                                                             grants behind it, or read two behind. The owner's request is
                                                             answered after the refetch with its place in grant order,
                                                             the unlock sent on the read-lock's answer gets ST_OK at
                                                             ``t+5``, and another client's read then returns the unlock's
                                                             entry
test_review_cases    test_lock_refetch_retry_queue_full      review case F8: every QPC PID held by a delayed fill and 39
                                                             claimed misses in the retry queue, then a read-lock hit that
                                                             finds two flips in a clean line, its owner's write and read
                                                             offered four and five cycles after it and another client's
                                                             hit six after. The read-lock is granted when offered, the
                                                             hit is refused while the queue is full, and every request,
                                                             the unlock included, is answered once with its place in
                                                             grant order
test_review_cases    test_read_beside_write_queue_drain      review case F9: two writes to a clean line and a read of the
                                                             first write's entry one to seven grants after the second,
                                                             the cycles between idle, hits on the line's bank in every or
                                                             every other cycle, or writes queued for other banks, on QPC,
                                                             MPT and MTT. Every request is answered at ``t+5``, the read
                                                             returns both writes, and over the runs the line reached its
                                                             bank both before and after the read's S3
test_reset           test_register_reset_values              every register reads its reset value after the first reset
                                                             and after being written (error record and status included)
test_reset           test_reset_mid_traffic                  reset with fills and write-backs in flight, then traffic
                                                             again
test_reset           test_request_in_first_cycle             requests and an APB read held through reset, granted in
                                                             ``r``
test_reset           test_first_requests_after_reset         reset under one grant a cycle, four times, then the first
                                                             request to every line used before must read the host
test_reset           test_sets_usable_after_reset            reset during a stream of misses, then four new lines fit in
                                                             every set used and all four hit, five times
test_reset           test_reset_with_locks_held              reset with four locks held, requests behind them and fills
                                                             in flight, then the old owners' unlocks get ST_LOCK_ERR and
                                                             other clients lock the lines, which miss
test_reset           test_read_lock_in_first_cycle           a write-unlock and a read-lock held through reset, with a
                                                             lock held before it, granted in ``r`` and ``r+1`` (the lane
                                                             goes first) and answered ST_RANGE_ERR, then the first
                                                             read-lock after configuration succeeds
test_reset           test_reset_mid_lock_mix                 reset at a random point of a mix of plain traffic and six
                                                             clients locking six crowded lines, three times, with locks
                                                             held at the resets, then the mix again to the end
test_x_start         test_outputs_known_after_reset          four-state start, registers, traffic with host errors and a
                                                             reset, outputs known throughout
test_host_port       test_split_line_4k                      QPC table 64 bytes past a 4 KB boundary, split reads and
                                                             writes
test_host_port       test_fill_error_split_burst             SLVERR on the first piece, second piece 300 cycles later, a
                                                             miss waiting for the PID
test_host_port       test_interleaved_beats                  120 requests per cache, interleaved beats, every channel
                                                             stalled at random
test_host_port       test_decerr_one_beat_fill               DECERR on a one-beat fill with three chained writes
test_host_port       test_decerr_fill_long_chain             DECERR on an MPT fill with ten entries chained from
                                                             every client, then a read that fetches the line again
test_host_port       test_writeback_error_poisons            SLVERR on a B with a chained write and read, and later
                                                             requests
test_host_port       test_writeback_split_b_error            DECERR on the second piece of a split write-back, with a
                                                             chained write
test_host_port       test_error_record_and_irq               ID, PSLVERR on unmapped words, error record, overflow,
                                                             interrupt status and ``irq_o``, and their clearing
test_random          test_random_mix_seed1, _seed2           250 requests per cache over crowded sets, backpressure
                                                             everywhere
test_random          test_random_mix_errors                  the same with fill and write-back errors at random
test_random          test_random_mix_locks, _errors          the random mix with every QPC client locking, changing and
                                                             unlocking ten crowded lines, the second with fill and
                                                             write-back errors
test_random          test_random_mix_locks_hot, _errors      every QPC client locks three hot lines 15 times with owner
                                                             requests and holds of up to 30 cycles, among 400 plain
                                                             requests to the same two sets, response ready 30% to 60%,
                                                             the second with fill and write-back errors
test_random          test_random_mix_locks_long_hold         locks held 20 to 300 cycles on four hot lines, with owner
                                                             requests, while plain QPC traffic at one request a cycle,
                                                             80% misses, keeps every PID busy, with fill and write-back
                                                             errors
test_targets         (five tests)                            the targets, below
test_targets_long    (four tests)                            the targets at full length, ``make targets`` only, below
test_capacity        (six tests)                             short QPC capacity cases, under Targets below
test_protocol_cases  (twelve tests)                          the protocol models' counterexamples, below
test_checkers        (four tests)                            faults planted in the testbench's own host memory and
                                                             monitor (flipped fill data, lost write data, a B that never
                                                             comes, a forgotten request), each test marked as expected to
                                                             fail
test_locks           test_lock_unlock_hit                    a read-lock of a resident line, then an owner write and
                                                             read, the write-unlock and another client's read, all at
                                                             ``t+5``, on every client
test_locks           test_lock_unlock_with_waiters           a read-lock that misses with the five other clients' reads
                                                             and writes behind it, during the fill and after the lock is
                                                             taken, all answered after the unlock in grant order with its
                                                             data, within ``t+4+n+3``
test_locks           test_lock_set_all_ways_locked           four clients lock the four ways of one set, the read-locks
                                                             of two more lines of that set stay unanswered while 150 hits
                                                             and writes to other sets answer at ``t+5``, then the unlocks
                                                             let them in
test_locks           test_lock_errors                        a second read-lock on the same and another line,
                                                             write-unlocks from a non-owner, of an unlocked line and of
                                                             another index, read-locks and write-unlocks past the table
                                                             size, and a second read-lock while the first waits on its
                                                             fill, with the held lock and its waiter unaffected
test_locks           test_lock_fill_error                    SLVERR, then DECERR, on the fill of a read-lock with another
                                                             read-lock, a read and two writes behind it, all answered
                                                             ST_HOST_ERR, after which both clients lock again
test_locks           test_lock_poisoned_line                 a read-lock and a read of a line whose write-back failed get
                                                             ST_POISONED at ``t+5``, the client then locks another line
test_locks           test_lock_opcodes_other_ports           both lock opcodes on every CQC, SRQC, MPT and MTT client,
                                                             write-unlock on the QPC request ports, four other opcodes on
                                                             the unlock lanes: ST_UNSUPPORTED at ``t+5`` with no host
                                                             read
test_locks           test_lock_write_before_unlock           a read-lock that misses, the owner's write of 1 one to 40
                                                             cycles behind it and the unlock of 2 after the lock's
                                                             response, so the line reads 2 and host memory holds 2 after
                                                             eviction
test_locks           test_unlock_lane_with_retry_full        every PID and retry slot held by reads behind a lock, then
                                                             the owner's read of another line and its unlock together,
                                                             the unlock answered at ``t+5`` and nothing hung
test_locks           test_unlock_chained_write_set_full      an unlock with another client's write behind it while the
                                                             other three ways of the set are fill-pending, and a miss to
                                                             the set granted one to five cycles after it, with the write
                                                             surviving the eviction
test_locks           test_lock_pid_exhaustion                a read-lock that misses with 110 reads and writes behind it,
                                                             more than the PIDs and retry slots, so request ready drops,
                                                             and everything answered after the unlock
test_locks           test_lock_in_chain_owner_entries        a read-lock behind a fill and behind another lock takes it,
                                                             its owner's later write and read are served in the same
                                                             walk, other clients' entries wait for its unlock
test_locks           test_release_after_unlock_bound         one to five reads, then writes, behind a lock on an idle
                                                             engine are answered by ``t+4+n+3``, and ten from five
                                                             clients
test_locks           test_lock_contention_stream             every client locks, increments send_psn and unlocks three
                                                             hot lines 25 times, with response ready at 60%, host stalls
                                                             and 800 background requests of which half miss, and each
                                                             send_psn ends at its start plus its increments
test_locks           test_lock_interface_example             the example of the Interface document (Locks) at its cycles
test_locks           test_owner_request_during_lock_walk     a read-lock handed the lock by an unlock's walk, with other
                                                             clients' requests queued beside it, and its owner's read
                                                             granted 1 to 12 cycles after the unlock, also with every PID
                                                             taken, returns the line of its place in grant order
test_locks           test_lock_waiting_on_failed_writeback   a read-lock, with a write and reads behind it, waits for its
                                                             line's write-back whose B fails, and all are answered
                                                             ST_POISONED, and a read and a read-lock granted after the B
                                                             get ST_POISONED at ``t+5``
test_locks           test_early_unlock_hit                   a read-lock hit and its client's unlock granted one, two,
                                                             three and five cycles later, among other clients' hits: the
                                                             unlock gets ST_LOCK_ERR, the lock stays held for a waiter
                                                             until a proper unlock
test_locks           test_early_unlock_miss                  the same for a read-lock that misses, the unlock granted two
                                                             and 20 cycles after it and before the fill
test_locks           test_early_unlock_double_bit            the unlock one cycle after a read-lock hit that finds a
                                                             double-bit error in a clean line and gives its lock back at
                                                             S5
test_locks           test_lock_walk_owner_fifo_full          a read-lock taken by a walk while its client holds ready low
                                                             with three hits queued: the answer is parked in the line RAM,
                                                             the walk closes, and another client's miss is answered
                                                             meanwhile
test_lock_design     test_lock_hit_owner_requests            a read-lock hit, the owner's read and write at ``t+5``, a
                                                             waiter behind the lock, the unlock at ``t+5``
test_lock_design     test_lock_miss_five_waiters             a read-lock that misses with the five other clients chained
                                                             behind it, all released by the unlock
test_lock_design     test_lock_miss_owner_write_then_unlock  a read-lock that misses, the owner's write of 1 sent
                                                             without waiting, then the unlock of 2: the line ends as 2
test_lock_design     test_lock_pid_exhaustion_unlock_lane    every PID and retry slot waits behind a lock, and the
                                                             owner's unlock on its lane still gets through
test_lock_design     test_lock_errors                        each lock rule broken is answered ST_LOCK_ERR at ``t+5``,
                                                             an index past the table ST_RANGE_ERR
test_lock_design     test_lock_in_lock_chain                 a read-lock waiting behind another lock takes it at the
                                                             unlock, and the other entries stay behind it
test_lock_design     test_lock_fill_error                    a read-lock whose fill fails gets ST_HOST_ERR and takes no
                                                             lock, and its client can lock again
test_lock_design     test_owner_write_in_retry_queue         the owner's write waits in the retry queue for a PID when
                                                             its read-lock takes the lock, and leaves it first
===================  ======================================  ============================================================

The requirements' corner cases map as follows: a write to a line whose fill is
pending (test_write_to_pending_fill, test_write_chain_order), a miss to a line
in the write-back buffer (test_miss_to_writeback_line), PID exhaustion with
every miss chained to one target (test_pid_exhaustion_one_target), and SLVERR
on a fill with waiters (test_fill_error_with_waiters), and an invalidate of a
line with a five-deep chain pending (test_invalidate_five_deep_chain, under
Maintenance).

Addresses of the arrays
~~~~~~~~~~~~~~~~~~~~~~~

test_ram_wrappers is written for the run on the synthesis RAM wrappers. There
a word address is split into a word within a macro and a macro row, and a
wide word into columns of macros. A fault in that mapping lets two words share
storage or garbles the bits of a column, and it shows at the ports only when
both words hold live data before either is read. So each test first writes
every word it aims at, each with its own random data, and reads them back
only afterwards. The expected data comes from the model, as everywhere.

* Tag RAM and data banks. Way ``w`` of set ``s`` sits in bank ``(w + s) mod
  4`` at word ``s``, so four lines in a set write word ``s`` of all four banks
  and of the tag RAM. The sets are 0 and the last set, each with every single
  bit flipped, and every multiple of 32. Every set-index bit is thus toggled
  from both ends, and since no macro is shallower than 32 words, every macro
  row is reached whatever depth an array is tiled on. The tables are 2\ :sup:`24`
  entries long, so that the tags can be drawn at random over every tag bit,
  and no two lines used are consecutive, which keeps the MTT next-line
  prefetcher out of the probed sets. The read-back waits until the data write
  queue is empty, so every read takes its line from the banks, and every read
  must be a hit at ``t+5``. The order is shuffled to hop between macro rows.
  Each dirty line must then be written back exactly once, which compares all
  its bits with the model.
* Line RAM and payload RAM. A write miss is put on every PID with its fill
  held, and the ARIDs show every PID in flight at once. Four hits per client
  fill the response FIFOs while response ready is low, so once the fills are
  released every released response waits in the line RAM. Every PID's line
  and payload word is therefore written before any of them is read.
* Retry queue data. While every PID is taken, 34 claimed write misses (42 in
  MTT) wait in the queue with their data. The other six slots stay free,
  because a request is granted only while the queue has room for every
  request in S1 to S5 and for itself, and the hits after the claims must still
  be granted.
* Write-back data. AW and W are stalled while a dirty victim goes into every
  slot, and every victim is read from the write-back buffer at ``t+5`` before
  the stall ends. The AWIDs show every slot in use.
* Response FIFOs. The four hits per client hold all 24 words of the S5
  response RAM at once. Client ``c`` first takes ``c`` hits, so the heads, which
  are read from the output register and not from the RAM, sit in different
  slots. The RAMs of the release engine and of the line RAM drain fill only as
  far as response ready at 30% lets them.
* Data write queue. Three clients read bank 0 of every cache in every cycle
  while the other three write 24 lines of bank 0 and read them back from the
  queue. More than 16 entries must be valid at once, so that entries above 15
  are in use whatever order the queue takes them in. The test reads the
  queue's valid bits for this, since the ports do not show it.

Each test ends with the final check and requires IRQ_STATUS and the error
record to be empty, because with no error injected a corrected ECC error
means that a stored bit came back wrong. Some words are never all live at
once. The data write queue held at most 23 of its 24 entries (``make
suite-syn``), since client writes leave one entry for an install. Retry slots
above 33 (41 in MTT) are not filled together, and the release and drain
response RAMs hold only the words that the random response ready leaves in
them.

Failed write-backs and the driver's invalidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request of a line that still waits when the line's write-back fails is
placed before the driver's invalidate of the line, even when it is taken up
only after the invalidate has freed the slot. The model rejects ST_OK for
it, and the two tests also check the status themselves. Both use SRQC with
the victim's B held and then answered SLVERR.

============  ===================================================  ==================================================
Module        Test                                                 What it checks
============  ===================================================  ==================================================
test_hazards  test_retried_read_after_failed_writeback_invalidate  a read granted behind a write chained on the B
                                                                   waits in the retry queue because every PID is on a
                                                                   held fill, and is answered ST_POISONED after the B
                                                                   fails and the invalidate completes; a read after
                                                                   the invalidate gets the host copy
test_hazards  test_parked_write_after_failed_writeback_invalidate  the same with a write of a function whose mask
                                                                   allows only way 0, parked in the set's wait queue
                                                                   while way 0 is fill-pending
============  ===================================================  ==================================================

Write-back slot taken again while a head waits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A miss head of line L that waits for L's write-back in slot ``s`` can still
be waiting when the B returns OKAY and the write-back of another line M
takes the freed slot. The head must then neither wait for M's B nor fail
when M's B fails. These tests use SRQC, whose 16 slots are few enough to
fill. A function whose mask allows only way 0 writes a dirty line into way 0
of fifteen sets and evicts it, and the host holds those fifteen B responses
until the end of the test. The Interface does not say which free slot a
write-back takes, so this leaves exactly one free, and the tests check from
the AW IDs that every write-back of L and M comes from that slot. Every
request of L's chain must be answered ST_OK with the model's data. A read
of M after its failed B must be answered ST_POISONED, and a read after the
driver's invalidate gets the host copy.

============  ==============================  =============================================================
Module        Test                            What it checks
============  ==============================  =============================================================
test_hazards  test_parked_head_slot_reused    a write of L parks on a fill-pending way 0 while L's B is held,
                                              the B returns OKAY and M takes the slot before way 0 is
                                              installed, M's B failing in one run and held in the other:
                                              L's chain ST_OK, L fetched only after way 0's fill, and in the
                                              second run while M's B is still held
test_hazards  test_fetching_head_slot_reused  a write of L takes an invalid way and waits for L's B, then M
                                              takes the slot while L's host read is issued and its data held
                                              (M's B fails), while AR ready is low with eight fetches offered
                                              ahead of L's (M's B fails), and the same with M's B held: L's
                                              chain ST_OK, and no AR of L before AR ready rises
test_hazards  test_slot_reuse_b_sweep         the parked head of test_parked_head_slot_reused with L's B one
                                              cycle before to eleven after the head's grant and the read
                                              that evicts M granted one cycle behind the head, M's B failed
                                              and held at each distance: L's chain ST_OK, and one run in
                                              which that read takes the slot at the S3 right after the head's
============  ==============================  =============================================================

Whether a head's fetch has left the outstanding manager cannot be seen at
the ports. In the AR runs of test_fetching_head_slot_reused no AR of L
appears until AR ready rises, but the head may already have handed its fetch
to the AXI master. The parked runs do not depend on this, because a parked
head fetches nothing before its wake. The sweep tells from M's AW which S3
took the slot. With L's B three cycles after the head's grant, the read
behind the head reached S3 one cycle after the B and was sent back, so an S3
one cycle after a B still finds the slot busy. With the B two cycles after
the grant, the read took the slot at its own S3, and the head's S3, one
cycle before it and one after the B, found L in the slot. The three tests
pass on the release RTL (``make -C dv/tests suite-a SIM_ONLY=test_hazards``
at seeds 1, 2 and 3). Each was also run once with one of its expected values
changed, in a copy outside the repository, and failed.

Design review
~~~~~~~~~~~~~

The Design review document names the test or run that covers each of its
rows. Every test named there runs in ``make test``, or for
test_throughput_long in ``make targets``, and passes except
test_qpc_one_bank_writes (row 32), the one known issue below.

Pipeline change review
~~~~~~~~~~~~~~~~~~~~~~

A change to the engine pipeline is planned that leaves the ports as they
are. The data banks to read are chosen at S2 and the write queue's drain a
cycle ahead, the decisions that use a line's SECDED summary move from S4 to
S5, and the scrubber reads one way a pass. A review of that plan named the
cases F1 to F9 (F7b a second form of F7) in which it would break a rule of
the Interface document, and test_review_cases holds a directed test for
each, with F1's scrub and dirty-line forms as tests of their own. They pass
on the release RTL (``make -C dv/tests suite-b SIM_ONLY=test_review_cases``
at seeds 1, 2 and 3) and are there to be run on the changed RTL. Each of
them was also run once with one of its expected values changed, in a copy
outside the repository, and failed.

The tests use the ports and, like the ECC tests, the RAM models. Their
limits:

* The forced unlock's grant is internal. test_forced_unlock_beside_lock_refetch
  dates it from two probe clients that present a hit in every cycle (clients
  0 and 2): a cycle in which both are refused and no client is granted went
  to an internal requester. A replay of the read-lock can take such a cycle
  from its push on, so the first one less than five cycles after the
  read-lock's grant is taken as the forced unlock's. The round-robin order
  decides which distances a read-lock can reach, so the read-lock comes from
  client 3 for distances of one and three cycles and from client 1 for two
  and minus two.
* The Interface says what a forced unlock does when its S3 falls in the S4
  cycle of a read-lock hit that refetches. For the other distances the test
  expects the same, because the read-lock holds no lock while it refetches
  and a forced unlock of a line that is not locked does nothing. The model is
  not told of the command.
* On the release RTL the owner's requests of test_lock_refetch_retry_queue_full
  are refused until the claimed misses leave the retry queue, so the queue
  never has to take them beside the read-lock's refetch there. The Interface
  does not say whether a line counts as locked, for the retry-slot check, in
  the cycle in which its read-lock gives the lock back, so the test requires
  only that every request is answered once and in grant order.
* A read of a dirty victim with two flips, granted one to three cycles after
  its miss, is held to ST_POISONED but not to ``t+5``, since the Interface
  does not say whether the line is already poisoned at that read's grant.
* test_scrub_drop_beside_miss places the scrubber's slots from the tag
  rewrites of marker sets in way 0, so it relies on the first pass taking
  way 0 of set ``s`` in period ``s``. Its misses at one and two cycles
  take way 0 by the PLRU before the scrub's S5, and the later ones find it
  dropped.
* test_read_beside_fill_end sweeps the read from four cycles before to six
  after the last R beat, because when the fill's line is installed is
  internal. On the release RTL a read granted one cycle after the last beat
  still merges (answered at ``t+6``) and one granted two cycles after hits.

Protocol-model counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample of the Protocol models document (Counterexamples and
their tests) is a directed test, in test_protocol_cases unless the table
names another module, except model_dbe_replay, which has no test. The
invalidate in these tests is the second line of a range whose first
line is resident and clean (Maintenance, below), so the test knows that it
has been granted.

In model_lock_resp the other client's write waits behind the lock
(Interface, Locks), so it is answered after the write-unlock, and a later
read returns the unlock's data with the write's bytes over it.

In model_refetch_victim client 0 reads a clean QPC line whose data holds a
double-bit error (X), then writes another line of the set (W), and client 1
writes the first line (Y), in back-to-back grants. The fills of the other
three ways of the set are held, so W reaches S3 in X's S4 cycle with X's way
as its only possible victim. The test reads the tag pipeline's S3 and S4
signals to show that it reached this cycle. On the RTL from before a
candidate's clean way was kept from being a victim, W took the way and X was
answered with Y's entry.

=========================  ==============================================================  ======================
Counterexample             Test                                                            Status
=========================  ==============================================================  ======================
model_wb_read_b            test_model_wb_read_b: B released from three cycles before to    pass
                           eight after the read's grant, on CQC and QPC
model_dwq_full             test_model_dwq_full: two chained writes install while 40 write  pass
                           and read hits to two other lines of the set pass (QPC, MPT
                           and MTT)
model_lock_resp            test_model_lock_resp: the write granted behind a missing          pass
                           read-lock, the unlock presented in the cycle after the lock's
                           response, three spacings of the write
model_fill_err_lock        test_model_fill_err_lock                                        pass
model_wb_read_inv          test_model_wb_read_inv: the write waits for the eviction's B,   pass
                           the read after the invalidate for the chain's B (CQC, QPC,
                           MTT)
model_inv_locked           test_model_inv_locked: forced unlock once the read-lock is      pass
                           answered, then the invalidate
model_poison_waiter        test_model_poison_waiter: the second invalidate queued as       pass
                           soon as the failed B is seen (CQC, MPT, QPC)
model_poison_lock_waiter   test_model_poison_lock_waiter: B's read is checked unanswered   pass
                           200 cycles after the failed B of write back all, then must be
                           answered after the unlock's grant with ST_POISONED
model_poison_lock_waiter   test_model_poison_lock_write_waiter: the same with a write      pass
                           behind the lock, which is ST_POISONED and whose bytes are in
                           no way of the set, while one way holds the unlock's line
model_poison_lock_waiter   test_model_poison_lock_two_waiters: a read, a read-lock and a   pass
                           write of two clients, all ST_POISONED within the release
                           bound, and the read-lock's client locks another line after
model_inv_wb_open          test_model_inv_wb_open: the invalidate checked incomplete       pass
                           while the B is held and until the second write-back's B, both
                           write-backs' data and the host checked (QPC, CQC)
model_dbe_replay           none                                                            no test
model_dbe_s3               test_ecc.test_double_bit_clean_request_behind                   pass
model_refetch_victim       test_model_refetch_victim: X, W and Y granted back to back on   pass
                           a QPC set whose other three ways wait for held fills, W's S3
                           seen by probe in X's S4 with X's way the only evictable one,
                           X answered the host's entry and Y and a later read Y's
=========================  ==============================================================  ======================

Unit testbenches
----------------

Each unit testbench in dv/unit drives one unit from cocotb and checks every
output against a Python reference of the unit's rules. ``make test`` at the
top runs them after the top-level suite.

==================  ==============================  =====  ==================================================
Testbench           Runs                            Tests  What they check
==================  ==============================  =====  ==================================================
dv/unit/mshr        outstanding manager with its    12     chains, release bound, write order, appends that
                    PID pool and response router,          race the close, fill errors, interleaved fills,
                    at the QPC and MTT sizes               spills and their drain during a walk, write-back
                                                           waits, the wait queue and its round-robin, and a
                                                           random mix (test_mshr)
dv/unit/mshr        retry queue alone               8      in-order replay, pushes from S5, a full queue,
                                                           the marks of an invalidate that frees a poisoned
                                                           slot (test_retry), entries passing a stuck head,
                                                           claims passing an unclaimed head and the claim
                                                           block (test_retry_pass)
dv/unit/rsp_router  response router                 3      FIFOs, credits, spills and RAM reads under
                                                           back-pressure, mixed clients and ready clients
dv/unit/secded      SECDED codec at 64, 15, 11 and  3      check bits, every single flip corrected, sampled
                    17 data bits                           double flips flagged
dv/unit/xlate       translation unit with a         5      the Walk example, random translations, every
                    behavioural cache                      slot and credit in use, reset, and the hit rate
dv/unit/prefetch    prefetcher                      6      hint queue, sequential scans and their edges, a
                                                           full MTT queue, yielding to clients, a random mix
dv/unit/ram         sb_ram_1rw and sb_ram_1r1w at   7      every word written with a pattern of its own and
                    every shape of sb_top and six          read back, the read word held through writes and
                    more, the simulation versions          idle cycles, a reset that drops the access named
                    and the synthesis versions on          before it, a read and a write of other words at
                    the macro models                       one edge, random mixes (test_ram)
==================  ==============================  =====  ==================================================

RAM wrappers
~~~~~~~~~~~~

The RAM testbench takes its shapes from the design. Its Makefile elaborates
``sb_top`` with slang, and ``ram_shapes.py`` reads the DEPTH and WIDTH of
every instance of the two wrappers from the AST and writes them into an
include of the harness (``tb_ram.sv``). A shape that the design gains is
therefore tested from the next run on. A design that does not elaborate, a
wrapper with no instance or a parameter value that cannot be read fails the
run. Today there are 5 single-port shapes and 16 one-read one-write shapes,
the ones in the RAMs table of the architecture document. No shape of the
design puts a synthesis wrapper's array in flops, or a single-port array on
the 64-word macros, and every depth is a power of two, so ``ram_shapes.py``
adds three shapes of each wrapper that do (single-port 16 x 100, 48 x 300
and 300 x 266, one-read one-write 16 x 64, 24 x 200 and 200 x 72). The
harness holds one instance of each shape, and every test drives all of
them at once, in one simulation of the versions in rtl/common and one of
the synthesis versions in syn/ram with the macro models of dv/gate.

The read word is compared with ``ram_model.py`` in every cycle after the
first read. Inputs that an access does not use (the address of an idle
cycle, write data outside a write) carry random values. The pattern words
differ from each other in every run of as many bits as the address has, so
each column of macros sees a different value for every word, and the
read-back goes in bit-reversed address order, so consecutive reads change
rows. The reset test names a write of a new word, takes the reset low
before the write's cycle and names random accesses while it is low. The
write and those accesses must not happen, which every word read back after
the reset shows, and the word of the last read must hold.

The one-read one-write wrapper does not promise to hold its read word until
the next read, but both versions do, and the tests check it, so the two
cannot part where a caller relies on it. A read of the word written at the
same edge is not checked, but the read-back that ends the same-edge and
random tests shows that no other word changed.

Translation and prefetch
------------------------

The translation unit and the prefetcher are requesters 6 and 7 inside the
block, so their cache reads are never seen at the ports. What the testbench
sees is the translation ports, the doorbell port, the extra host reads, and
hits where a miss was due. A test attaches the two ports with
``env.translation()``, which adds them to the per-cycle work of the
environment. Tests that do not call it leave the ports idle.

=====================  =================================================================
File (dv/tb)           Role
=====================  =================================================================
xlate_model.py         the walk of the Interface document (Translation, Walk) over the
                       MPT and MTT images, with every grant time a walk read may have
xlate_port.py          translation and doorbell drivers, response ready, port rules, and
                       the rules that let walks and prefetches read the host
xlate_scenarios.py     regions (an MPT entry and its MTT entries placed in host memory),
                       random translations, poisoning of a line
=====================  =================================================================

Translation model
~~~~~~~~~~~~~~~~~

The model keeps every client write to an MPT or MTT entry with its grant
cycle. A walk read granted in cycle ``t`` sees the entry's first image (host
memory, or the cache model's image at the first client request) with every
write granted before ``t`` applied, and a write that ended with another
status than ST_OK skipped. A walk's reads are granted one after the other
between the request's acceptance and its response, so the model follows
every value the MPT entry can have in that window, then every value the
directory entry can have after it, and so on, and accepts the response if it
is one of the outcomes. With no client write in the window the set has one
element. A response is judged once every client write granted before it has
its own response, so a write of unknown outcome is rarely left. At a reset
the pending judgements are made with both outcomes of such a write.

A cache read of a walk may also end with a cache status, mapped as the Walk
table says. The model allows ST_HOST_ERR when a fill of the line failed with
its read in flight during the window, and ST_POISONED once the line's
write-back has failed (only ST_POISONED when the failure is older than the
window). Indices at or above a table size are range errors, and an MTT index
past 24 bits is not present.

Host reads without a waiting request
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host port check accepts a read of a line no client waits on in these
cases, and still rejects any other:

* a QPC line whose QP number was taken on the doorbell port since reset,
* an MTT line ``k+1`` where lines ``k`` and ``k-1`` were read by clients or
  may have been read by walks,
* an MPT line that a translation in flight reads, and an MTT line that a
  translation in flight may read by the model.

Every line must be inside its table. A client request that finds such a read
in flight joins its chain, so when that fill fails, ST_HOST_ERR is accepted
for a client request granted from the read's AR up to three cycles after its
last beat. Every other check of the host port and of the model is unchanged.

These rules are looser than the Prefetcher section in one respect. It
prefetches line ``k+1`` only while ``k-1`` is among the last four lines
read, but the walks' MTT reads are not seen, so the check accepts ``k+1``
once ``k`` and ``k-1`` have been read at any time since reset. A read of a
line the prefetcher should have found present is not caught by this check
either, only by test_hints_to_resident_lines for hints. It would cost a host
read, and if it replaced newer data the data check of a later read would
fail.

Translation port checks
~~~~~~~~~~~~~~~~~~~~~~~

* At most one request is accepted per cycle over the six ports, and a
  client's request only while it has fewer than four accepted translations
  whose responses it has not taken.
* A client that asks while under its limit is passed over by at most five
  acceptances of other clients, as the round-robin over six ports allows.
* A response stays on the port with the same tag, status and address until
  taken.
* Every response carries the tag of an accepted request of its client, every
  accepted request is answered once, and the status is never 8 to 15.
* The status and address agree with the translation model.
* ``db_ready_o`` is high in every cycle out of reset, from the first hint of
  a test on.

One rule of the Translation section is not checked in every cycle. The
limit of sixteen walks is seen only by test_xlate_sixteen_missing_walks (the
seventeenth translation waits for a response), because a walk slot may be
freed before its response shows at the port.

Translation and prefetch tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===============  ==========================================  ======================================================
Module           Test                                        What it checks
===============  ==========================================  ======================================================
test_xlate       test_xlate_interface_example                the Walk section's example, first with every read
                                                             missing, then with every line cached
test_xlate       test_xlate_levels_and_length                zero, one and two levels, length 0, the last byte of a
                                                             page, a whole page
test_xlate       test_xlate_every_status                     valid clear, key mismatch, levels 3, MPT index past the
                                                             table, PD mismatch, access denied (two rights), each
                                                             bounds check, not present in a leaf and in a directory
                                                             entry, an MTT index past the table, SLVERR or DECERR on
                                                             the MPT read and each MTT read (refetched after), and
                                                             poisoned MPT, level-1 leaf, directory and leaf lines
test_xlate       test_xlate_index_beyond_24_bits             MTT table of 2\ :sup:`25` entries: a level-1 index and
                                                             a directory index past 24 bits are not present
test_xlate       test_xlate_client_writes_during_walks       120 walks of one two-level region while clients
                                                             rewrite its MPT entry and a directory entry 25 times
test_xlate       test_xlate_sixteen_missing_walks            sixteen two-level walks that all miss, host latency
                                                             333: accepted in sixteen cycles, a seventeenth waits,
                                                             and a client read of a walked MPT line joins its fill
test_xlate       test_xlate_out_of_order_backpressure        hits overtake misses, response ready 30% on every
                                                             client
test_xlate       test_xlate_four_per_client                  a client that takes no responses has four accepted
test_xlate       test_xlate_hit_figures                      the figures below
test_prefetch    test_doorbell_turns_read_into_hit           five hints, then reads of those lines hit at ``t+5``
test_prefetch    test_mtt_scan_by_client                     a client reads sixteen MTT lines in order, each line
                                                             from the third on is prefetched and hits
test_prefetch    test_mtt_scan_by_walks                      level-1 walks through sixteen MTT lines in order, walks
                                                             from the third on find their leaf line cached
test_prefetch    test_pid_reserve_drops_prefetches           PID_RESERVE 255: no prefetch read, 48 client misses
                                                             complete, hinted lines miss, reserve 8 lets one through.
                                                             Reserve 40 with 40 QPC misses in flight: no hint is
                                                             fetched until they complete
test_prefetch    test_prefetch_fill_error_recorded           SLVERR on a hinted fill sets ERR_RECORD, ERR_INDEX and
                                                             the fill class, the next read fetches again
test_prefetch    test_hints_to_resident_lines                a hint of a present line and one of a line whose
                                                             write-back awaits B cause no host read
test_prefetch    test_client_requests_merge_onto_prefetch    five reads and a write that arrive during a prefetch's
                                                             fill join it, one host read
test_prefetch    test_hints_while_queue_full                 48 hints on consecutive cycles while six clients keep
                                                             QPC busy: all taken, fewer than 48 fetched
test_prefetch    test_doorbell_reset                         a hint held through reset is taken in ``r`` and dropped
                                                             (table size 0), hints work after configuring
test_reset       test_reset_mid_walks                        reset with at least eight walks in flight and client
                                                             traffic on MPT and MTT, then walks of every level again
test_reset       test_translation_in_first_cycle             a translation held through reset, accepted in ``r``,
                                                             XL_INVALID_KEY (MPT table size 0)
test_random      test_random_mix_translation                 the random mix on every cache with about 480
                                                             translations and 120 doorbell hints, while clients
                                                             rewrite walked MPT and MTT entries
test_random      test_random_mix_translation_errors          the same on another seed, with SLVERR or DECERR on a
                                                             quarter of the fills of the walked lines
===============  ==========================================  ======================================================

Translation figures
~~~~~~~~~~~~~~~~~~~

The specification fixes no latency for a translation. It accepts one
translation a cycle while a walk slot is free and the client is under its
limit, so with every read a hit the rate is bounded by 16 slots over the
walk latency, and for two levels by the MTT cache's one walk read a cycle
shared by two reads per walk. The test compares the rate with that bound.
Each figure is measured by ``make test`` (test_xlate_hit_figures and
test_xlate_sixteen_missing_walks), 96 translations from the six clients for
the hit figures.

==================================  ========================  ====================  ========
Figure                              Measured                  Target                Result
==================================  ========================  ====================  ========
Accepted per cycle, hits, 0 levels  0.74                      one while a slot is   pass
                                                              free (0.75 here)
Accepted per cycle, hits, 1 level   0.70                      (0.71 here)           pass
Accepted per cycle, hits, 2 levels  0.37                      (0.34 here)           pass
Latency, hits, 0 / 1 / 2 levels     21.2 / 22.7 / 46.7 mean   not fixed             reported
                                    cycles, 11 to 64
Every walk missing, two levels,     sixteen accepted in       one while a slot is   pass
host latency 333                    sixteen cycles, latency   free, latency not
                                    1,053 mean (1,046 to      fixed
                                    1,065)
==================================  ========================  ====================  ========

The bound uses the mean latency of the same run, so a rate can sit slightly
above it. With every walk missing, the seventeenth translation was accepted
one cycle after the first response.

Translation and prefetch cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================  ===========================================================
Cover point                       Bins
================================  ===========================================================
top.xlate.client_outstanding      accepted translations of the client after an acceptance, 1
                                  to 4
top.xlate.walks                   walks without a response after an acceptance (1, 2 to 8, 9
                                  to 15, 16)
top.xlate.status                  each of the eight statuses
top.xlate.levels                  level count of a walk that passed the MPT checks, 0 to 2
top.xlate.outcomes                one outcome allowed, or several (a client write inside the
                                  walk's window)
top.xlate.response_held           a response kept on its port for a cycle with ready low
top.prefetch.hint                 a hint taken
top.prefetch.read                 a prefetch host read, QPC and MTT
top.internal.merge                a client request granted while a prefetch's or a walk's
                                  host read of its line is in flight (QPC, MPT, MTT)
================================  ===========================================================

Targets
-------

The figures are written to build/dv/targets.rst by ``make test``. These are
from the run of ``make test`` at the commit of this release.

===============================================  =======================  ============  ======
Target (the Interface document)                  Measured                 Target        Result
===============================================  =======================  ============  ======
Hits at ``t+5`` over a 50% miss mix, every PID   all hits, every cache    all           pass
in use (test_hit_latency_under_misses)           (245 to 260 per cache)
Chain of nine, response by ``f+n+3``             ``f+n+3`` for every n,   ``f+n+3``     pass
(test_chain_release_bound)                       every cache
Refused request cycles at the target load,       0 on every cache         0             pass
reads only (test_throughput_per_cache)
Refused request cycles at the target load,       0 on every cache         0             pass
30% writes (test_throughput_per_cache)
Release behind a write-unlock granted in ``t``,  ``t+4+n+2`` for every n  ``t+4+n+3``   pass
one to five and ten waiters, response by         (reads, writes, behind
``t+4+n+3`` (test_release_after_unlock_bound,    a fill or a held lock)
test_lock_unlock_with_waiters)
===============================================  =======================  ============  ======

The release figures behind a write-unlock were measured with ``make
suite-a`` in dv/tests, the others with ``make test``.

test_hit_latency_split_masks checks the hit latency with the ways split.
Functions 5 and 9 get the masks 0x3 and 0xC in every cache, and then 0x1
and 0xE. Each split has 16 sets of its own, warmed at the reset masks so
that way ``w`` holds tag ``w``. Function 5 misses in the first eight and
function 9 in the other eight, 200 requests per cache with 25% misses, so
about three misses meet in each set within one host round trip and some
park. Hits go to the untouched sets 0 to 7 and to the lines in the ways
outside the missing function's mask, which no miss may evict because no
way is locked, poisoned or marked. Whether a request hits is therefore
known from the stream itself. The run at 6d84660 (``make suite-d`` in
dv/tests with the test picked by ``COCOTB_TEST_FILTER``) answered all 740
hits of the first split and all 741 of the second at ``t+5``, about half
of them in the sets of the misses, with 5 to 28 misses parked per cache.

``make targets`` measures the same targets at full length and writes them
to build/dv/targets_long.rst. It takes about 25 minutes and is run before a
release rather than in CI. These are from its run at 6d84660, which gave the
same figures as the run at de07507.

===============================================  ========================  ============  ======
Target (the Interface document)                  Measured                  Target        Result
===============================================  ========================  ============  ======
Hits at ``t+5`` over a 50% miss mix, at least    all 27,326 hits, 5,411    all           pass
5,000 per cache, every PID in use                to 5,517 per cache
(test_hit_latency_long)
Chain of 1 to PID-count entries, clients ready,  ``f+n+3`` for every n,    ``f+n+3``     pass
response by ``f+n+3`` (test_chain_release_long)  every cache
The same over a 50%-miss background, each        within the bound for      ``f+n+3``     pass
bound moved out by the cycles in which its       every n, every cache      plus those
client's port carried another response                                     cycles
Refused request cycles at the target load,       0 on every cache          0             pass
20,000 requests after 2,000 of warm-up, reads
only (test_throughput_long)
The same with 30% writes                         0 on every cache          0             pass
===============================================  ========================  ============  ======

The specification sets no target for split masks, so test_throughput_split_masks
only measures them. QPC runs at its target load (one request per cycle, 15%
misses, host latency 333, 30% writes) with functions 5 and 9 taking the
requests at random, first with the masks 0x3 and 0xC and then with 0x1 and
0xE. Each split runs twice. In the first run the misses walk sets 68 to 511
in turn, as the throughput target walks its sets, so two misses to a set
come about 3,000 cycles apart and none parks. In the second they go to sets
4 to 67, each set picked at random, where a function's misses meet often
enough to park. The test fails only on a correctness check: every request
answered, the reference model, the end-of-test read-back and the counters
(with the eviction count held to a bound of our own, see the README's known
issues). The wait of a parked miss cannot
be seen at the ports, so it is read from ``parked_q`` of sb_mshr_wait, from
the PID's park to its unpark, and the port shows it only as a longer miss
lifetime. These are from ``make targets`` at 6d84660, 20,000 requests after
2,000 of warm-up.

===========  =============  =======  ==================  =====  ============  ============
Masks        Misses         Refused  Lost grant slots    Parks  Longest wait  Longest miss
                            cycles                                            lifetime
===========  =============  =======  ==================  =====  ============  ============
0x3 / 0xC    walk the sets  0        none                0      no park       446
0x3 / 0xC    64 sets        20,221   204 wake-ups,       205    586           941
                                     19 replays
0x1 / 0xE    walk the sets  0        none                0      no park       408
0x1 / 0xE    64 sets        20,884   649 wake-ups,       654    2,306         2,657
                                     240 replays,
                                     2 credit
===========  =============  =======  ==================  =====  ============  ============

All figures are in cycles. Lost slots and parks are counted from the first
offer, and refused cycles from the end of the warm-up. At one request per
cycle every lost grant slot leaves a request behind for the rest of the run,
so a few hundred lost slots show as a refused request in nearly every
measured cycle. At the reset masks the same load lost no slot, and the
longest miss lifetime was 414 cycles with 30% writes.

The background of the long chain test starts once the chain holds every
PID, so its misses wait in the retry queue and no other fill completes near
``f``, and its hits and replays take the chain's ports.

Each long throughput run traces the front end from the first offer and puts
every cycle in which a client request was offered and none granted under
one cause: the retry-slot check, the write queue's room check, an idle
cycle asked for by the write queue or the scrubber, a replay, a wake-up, a
response credit, the port rule, an unlock lane or another reason. It also
reports the lifetime of each measured miss from grant to response and the
number of misses between those two points in every cycle (mean, SD and
largest), which the retry queue's sizing in the Architecture (Budgets)
rests on. At de07507 no slot was lost to any cause, the lifetimes averaged
346 to 352 cycles and the largest number of misses in flight was QPC 77,
CQC 44, SRQC 42, MPT 75 and MTT 134.

The throughput streams offer one request per cycle for QPC, MPT and MTT and
one per two cycles for CQC and SRQC, from the six clients in turn, 1,500
cycles each, with 15% misses (30% for MTT) to lines never used before and
hits to 16 resident lines. The specification does not fix the share of
writes, so each cache is measured with reads only and with 30% writes. At a
load of one request per cycle a single lost grant leaves a request waiting in
every later cycle, so the refused-cycle figure grows to the length of the
stream. The run also reports the cycles in which a request was offered and
none was granted (none on any cache) and the response time after the last
fill beat (a mean of 4.0 to 4.1 cycles, at most 5).

Capacity cases
~~~~~~~~~~~~~~

test_capacity runs six short QPC streams at one request per cycle with a
fixed host latency of 333 cycles and no other traffic. Every response is
checked against the model, and the figure is the number of cycles in which
an offered request was refused.

test_qpc_miss_burst offers 80 misses to lines of 80 different sets in 80
cycles, a quarter of them writes, and then 240 hits to 16 resident lines,
all inside one host round trip. Every hit must be answered at ``t+5`` and
every missed line read once. The Interface (Throughput) asks for no refused
cycle at miss rates up to 15%, and a burst like this one is more than 64
PIDs and a 16-entry retry queue can take, so the case holds the QPC engine
to the larger sizing it needs (a miss capacity of 98, Interface,
Throughput).

test_qpc_one_bank_writes offers 1,200 requests with 30% writes and exactly
15% misses, all on data bank 0. Way ``w`` of set ``s`` is in bank
``(w + s) mod 4`` (Architecture document, RAMs) and a miss takes the lowest
invalid way (Interface document, Replacement). So the hits go to the first
line of sets 0, 4, up to 60, which sits in way 0, and the misses to the
first line of sets 64, 68 and on (way 0) and to the second line of sets 3,
7 and on (way 1), after a first line has been put in way 0. The test checks
the stored tags afterwards, so a stream that did not load one bank fails.

The other two tests keep every line resident before the stream starts, so
every request is a hit that reads bank 0 at S3. A queued line then drains
only in a cycle that the write queue takes or asks for. After the stream
both tests wait 100 cycles and compare the bank 0 copy of every written
line with the model's line, so a write that never drained fails.

test_qpc_one_bank_write_burst offers 60 hits with 18 writes to 18 different
lines, spread evenly from cycle 3. A write is granted while
``Q + F + 2 <= 24`` (Architecture document, Budgets), so 23 writes to new
lines pass before anything has to drain. The first write is 48 cycles old
in the queue at about cycle 56 and 64 cycles old at about cycle 72, after
the last grant, so neither the take nor the ask costs a slot, and the
specification promises no refused cycle.

test_qpc_one_bank_slow_writes offers 1,600 hits with a write in every
eighth cycle, the rate up to which the Architecture (RAMs) says a write to
one bank drains some 70 cycles after it was queued and costs about one
grant slot. The writes rotate over 32 lines, so a line is written again
only 256 cycles later, and the reads go to 16 other lines. At one request
per cycle a lost slot leaves a request refused in every later cycle, so
the refused cycles measure the backlog rather than the cost. The test
counts instead the cycles in which a request was offered and none was
granted, and holds them to the number of writes (200). "About one grant
slot" gives no tighter bound.

test_qpc_one_bank_room_boundary finds the room check's exact edge. It
offers 60 hits that alternate a read and a write, each write to its own
line, so write ``k`` comes in stream cycle ``2k + 1``. Nothing drains while
every request reads bank 0, so at the grant of write ``k`` the ``k`` writes
before it are queued or in S1 to S5, and ``Q + F + 2 <= 24`` lets writes 0
to 22 through. Every request before the 24th write must be granted in the
cycle it is offered (the read just before it needs room for 23 writes and
an install, exactly 24), and the 24th write must be refused in cycle 47,
the cycle it is offered. The first write has then waited 41 cycles in the
queue, short of the 48-cycle take. After a pause the test reads every
written line back and compares its bank 0 copy with the model's line. The
reads rotate over the 16 hot lines, because a read to the line of a request
in S4 or S5 takes it from there and leaves bank 0 free for a drain.

test_qpc_one_bank_room_boundary_two_reads checks the same edge with two
reads before each write, so a read rather than a write sits four stages
ahead of every write. Write ``k`` then comes in cycle ``3k + 2``, and when
write 22 is offered in cycle 68 the first write has waited 61 cycles (63 at
the read in cycle 70). So every request up to cycle 70 must be granted when
offered, and no free cycle exists for the 48-cycle take. In cycle 71 the
room check refuses the 24th write, and the first write reaches the 64-cycle
ask in that cycle and can refuse it too, so the refusal is required either
way.

===========================================  ==============  ======  ======  =====================
Case                                         Refused cycles  Target  Result  Make target
===========================================  ==============  ======  ======  =====================
QPC, 80 misses then 240 hits                 0               0       pass    ``make test``
(test_qpc_miss_burst)
QPC, 1,200 requests, 30% writes, 15%         692             0       miss    ``make known-issues``
misses, one data bank
(test_qpc_one_bank_writes)
QPC, 60 hits with 18 writes, one data        0               0       pass    ``make test``
bank (test_qpc_one_bank_write_burst)
QPC, 1,600 hits, one write in eight, one     123 cycles      200     pass    ``make test``
data bank                                    with no grant
(test_qpc_one_bank_slow_writes)
QPC, 60 hits, a read and a write to a new    0 before the    0       pass    ``make test``
line in turn, one data bank                  24th write
(test_qpc_one_bank_room_boundary)
QPC, 90 hits, two reads and a write to a     0 before the    0       pass    ``make test``
new line in turn, one data bank              24th write
(test_qpc_one_bank_room_boundary_two_reads)
===========================================  ==============  ======  ======  =====================

The write burst and slow write rows are from the run at 1051b65 in
dv/tests (``make suite-d`` with ``SIM_ONLY`` set to test_capacity). In the
slow stream the same run had 1,645 refused cycles, the backlog of the 123
lost slots. The two room boundary rows are from the run at 867d610, the same
target with the test's filter. The 24th write was refused in cycle 47 and
granted in cycle 53 with one read per write, and refused in cycle 71 and
granted in cycle 79 with two.

The miss burst and one-bank stream rows are from the run at 2ffed1b in
dv/tests, with ``SIM_ONLY`` set to test_capacity. In the one-bank stream the
first refusal comes in cycle 546 of the stream. With every request reading
bank 0 that bank is idle only in the cycles the write queue asks for, one in
five, so 30% writes fill the queue. The Architecture (RAMs) states this case
and leaves it outside the throughput target, so the test's target of zero is
above what the specification gives, and the test stays a known issue. A
copy of the test with the hits spread over way 0 of sets 0 to 15, and so
over all four banks, and the misses as before, had no refused cycle.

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
top.lock.read_lock             outcome of a QPC read-lock: hit, behind a fill, behind another
                               client's lock, host error, poisoned, lock error, range error
top.lock.error                 the lock rule broken: second read-lock, unlock by a non-owner,
                               unlock of an unlocked line, unlock of another index
top.lock.owner_request         an owner read and an owner write answered as owner requests
top.lock.unlock_waiters        requests released by a write-unlock (0, 1, 2 to 5, 6 to 63, 64
                               or more)
top.lock.unlock_new_owner      a write-unlock whose release hands the lock to a queued
                               read-lock, and one that does not
top.lock.reset_held            reset with a QPC lock held
top.throughput.case            a short capacity stream run: the QPC miss burst, the QPC
                               stream on one data bank, and the write burst and the slow
                               writes on one data bank
=============================  ==============================================================

The opcode bin "other" holds the lock opcodes as well as the unsupported
ones, so it takes every status. Combinations that cannot happen (a read or
write answered ST_UNSUPPORTED or ST_LOCK_ERR) are excluded. The testbench
(dv/tb/sb_coverage.py) defines 69 cover points and crosses, in the groups of
the table above and of the cover point tables under Translation and
prefetch, ECC and counters, and Maintenance. ``make test`` writes every bin
never hit to build/dv/cover_points.txt.

``make coverage`` gates the cover points on the cover point file of its own
top-level run. Every cover point named in the table above must have been
sampled, and every bin of every cover point in the file must be hit at least
once. A bin that cannot be hit is listed in dv/coverage/cover_exclusions.txt
as ``cover point | bin | reason``, one line each, and a line without a
reason, one that names a bin the file does not have, or one whose bin was
hit, fails the target.
The list holds only the bins that tests on the known-issue list alone hit,
since ``make coverage`` leaves those tests out, and each comes off with its
test. Today that is the one-bank QPC stream of top.throughput.case. A bin
that can be hit but was not fails the target until a test reaches it. The
result is written to build/coverage/cover_points.txt.

Line and branch coverage come from the same tests, run with coverage on the
open simulator of tools/README.rst. ``make coverage`` at the top runs the
coverage target of dv/tests (the five parts of the suite on one Verilator
model, without the known issues) and of the unit suites in
``COVERAGE_UNITS`` of the top Makefile (dv/unit/mshr at the QPC size,
dv/unit/prefetch and dv/unit/xlate). Every run must pass and leave fresh
coverage data, or the target fails. The data of all runs are merged into one
lcov file, and dv/scripts/coverage_gate.py counts the lines and branches of
every file under rtl/. A line is hit when any coverage point on it was hit.
Every point of a line with two or more points counts as a branch, so the
arms of an ``if`` or ``case`` on one line and one statement in each
parameterization of a module are separate branches, and so is the same
statement seen from a unit testbench (tools/README.rst gives the details).
The target fails below 90% of lines or 90% of branches in total, on an RTL
file with no data that is not excluded, and on an unreadable line of the
data. Exclusions are listed in dv/coverage/rtl_exclusions.txt as ``file |
lines | first line | reason``, one line each. A row names its lines by their
text rather than by number, so an edit elsewhere in the file cannot move the
row onto other code. The gate looks for the one line of the file that reads
as the first line, with runs of blanks taken as one space, and excludes it
and the lines below it up to the count. A row of ``* | *`` excludes the whole
file. For example, ``rtl/cache/sb_mshr.sv | 2 | on_cycle[pid] = 1'b1; |
...`` excludes that assignment and the ``break`` after it. The target fails
on a row without a reason, on a row whose first line is missing from the
file or found on more than one line, on a row whose lines hold no point, and
on any point of an excluded line or file that was hit. A hit means that a
test reaches the code the row excludes, and the row must then be fixed.
When an edit changes the first line itself, the row has to be written again
and its reason checked against the new code. The report, per file and in
total with the lines and branches missed, is written to
build/coverage/rtl.txt. These are the exclusions:

==========================  ======================  ========================================
File                        Lines                   Why no test can count them
==========================  ======================  ========================================
sb_ctx_addr.sv              all                     one continuous assignment, which gets
                                                    no point
sb_secded_line_enc.sv       all                     encoder instances in a generate loop,
                                                    no point
sb_secded_pkg.sv            all                     functions run only at elaboration, for
                                                    localparams
sb_mshr.sv                  the ``on_cycle`` flag   a chain that loops back, which the
                            and its ``break``       module's assertion forbids and formal
                                                    property 2 rules out
sb_maint.sv                 the five arms of        arms of a case that each return from a
                            ``last_way_slot``       function
sb_csr.sv                   the four arms of        the same, in the error class lookup
                            ``error_class``
sb_cache_qpc.sv, and the    all                     the configuration and an include of the
same for CQC, SRQC, MPT                             shared body, which holds port
and MTT                                             connections and no procedural code, so
                                                    no point
==========================  ======================  ========================================

The sb_maint.sv and sb_csr.sv lines are reached, but Verilator 5.052 never
counts a point placed on a ``return`` inside a case arm of a function,
although it counts the line of the ``case`` itself. The classes of sb_csr.sv
are all checked by test_error_classes, and sb_maint.sv looks up the last way
of the cache for every write back all and flush all. Without the secded
exclusions the target fails on sb_secded_line_enc.sv having no data at all.

The README (Measured results) gives the figures of the last ``make
coverage``, and its report lists the lines and branches missed in every
file. One reachable line is neither tested nor excluded: write back all
meeting a line whose earlier write-back still awaits B (the ``MARK_FLIGHT``
arm of write back all in sb_s3_resolve.sv). We have not found a sequence the
Interface allows that reaches it, since commands run one at a time and each
waits for its own B responses.

Planted faults
--------------

We check the tests themselves with one-line faults planted in copies of
the RTL, each run against the test named for it (dv/mutants/README.rst gives
the rules, the table and the results). These are deliberate test bugs, never
planted in the design. ``make mutants`` runs the rows of the units in
``MUTANT_UNITS``, which holds all 17 units of the table, and is part of
``make ci``. A fault that no test catches needs a new test or a proof of
equivalence in dv/formal/mutants, and at most two may be waived with a
reason. The README (Measured results) gives the last run.

=========================  ====  =============  ======  ======
Table (dv/mutants)         Rows  Named a test   Proved  Waived
=========================  ====  =============  ======  ======
mutants.csv                105   91             12      2
=========================  ====  =============  ======  ======

The ``syn_ram`` unit holds the synthesis RAM wrappers of syn/ram, with ten
drawn rows and one added fault (M126 to M136). Each names a test of the RAM
wrapper unit testbench (dv/unit/ram), and ``make mutants
MUTANT_UNITS=syn_ram`` killed all eleven. The counts above are those of the
table, and the rows of the other units were not run again for them.

M032 in the outstanding manager, whose extra line RAM reads only delay spill
reads, is killed by test_spill_drain_during_walk of ``dv/unit/mshr``. A
client's spilled responses must be read back while a chain of 20 entries of
another client is walked: every spill read asked for after the head's
release is taken, and each of the ``s`` spilled PIDs is read within
``1 + 4 + 3s`` cycles of the head's release (the port opens the next cycle,
four responses wait in the FIFO, and a drain takes at most three cycles).

Formal
------

``make formal`` runs SymbiYosys on two harnesses in dv/formal/mshr. Every
task must pass, and a task that fails, is undecided or runs past the
15-minute limit of the Makefile fails the run.

The first harness, ``mshr_formal``, holds ``sb_mshr`` (with its table, fill
and wait modules, ``sb_release``, ``sb_line_ram`` and ``sb_fifo``) and
``sb_pid_pool`` at 4 PIDs, 2 sets, 2 ways, 128-byte lines (two fill beats)
and 2 write-back slots. Lines are drawn from 8 values (2 sets x 4 tags). It
is built twice: without locks, as every engine but QPC is, and with the QPC
lock walk (``LOCKS``). Inputs are free except for what the engine guarantees
to the outstanding manager:

* S3 issues only the MSHR commands, for reads, writes and prefetches, and with
  locks also ``CMD_LOCK``, read-locks and write-unlocks.
* A new entry takes the pool's PID when one is free.
* Every command except the bind's miss is for the line that S3 looks up. A
  miss, park or lock head is opened only for a line that no head holds, a
  hidden one included, and an append goes to the head the CAM names in that
  cycle. A hidden head keeps its way fill-pending until it closes, and S3
  sends every request that matches a fill-pending way to the retry queue.
* An invalidate hides only the head that the CAM names for the S3 line, in a
  cycle in which S3 issues no command (a bind may issue one). Any such head
  may be hidden, a chain behind a lock that is still waiting for its unlock
  included, so the proof covers more than the engine does.
* An unpark or repark comes only for a head whose wake was taken.
* The write-back buffer allocates only a slot that is neither busy nor
  poisoned, and the harness keeps each slot's line, which changes only at an
  allocation. A command that waits on a slot names one that is busy or
  poisoned and holds its line, which for a woken head is its line in the
  table.
* Fill beats come only for a PID whose AR was taken, and spill reads only for
  refused responses, with the done after the read.
* With locks, a write-unlock hands its line once to the head of a chain behind
  the lock, and only while the unlock stage has room. A forced unlock takes
  the same path and is held to the same rule. ``own_wait_i``, ``own_hold_i``
  and the wakes of a set by an unlock or by a B response that unmarks a way
  are free.

The second harness, ``lock_formal``, holds ``sb_lock_table`` next to a model
of the way states of a 2-set, 2-way cache (invalid, clean or dirty,
fill-pending, locked, poisoned, with the tag and the owner of a locked way).
The model follows the tag array's rules: a read-lock hit takes a clean or
dirty way of its line, a miss takes a victim that is neither fill-pending,
locked nor poisoned for a line that no way of the set holds, a walk that
takes a lock installs it in the fill-pending way of its line, and the
holder's write-unlock leaves the way clean, dirty or fill-pending. A forced
unlock is requester 8's request at S3: it clears the record that holds its
line, if one does, and leaves the way as the holder's write-unlock would, and
no client's record is updated from S3 in that cycle. An invalidate is also
requester 8's request and drops a clean, dirty or poisoned way, and ECC drops
or poisons clean and dirty ways at any time.

The harness carries the read-lock hit one stage on, as the tag pipeline does.
In the next cycle it may find a double-bit data error and drop its lock
(``s4_drop_i``) for its own client, set and way. Whether the line was clean
at S3 is left free. A clean line keeps the record waiting for the refetch and
the way is invalidated, and a dirty line clears the record and poisons the
way. A state write from S3 or the install wins over the drop on the same way,
as in the tag array. Taking the lock back after a refetch is an ordinary close
or hit, which the rules below already cover.

The table's input rules that ``sb_lock_table`` asserts are assumed: one S3
update a cycle for a QPC client, a record set only when free and held at S3
only when not held already, a close only for a waiting record of its line, a
failure only of a waiting record, and release updates never for the client
that S3 updates. Two more follow from the architecture and are assumed as
well: only the holder's write-unlock or a replayed read-lock that waits on
its own record clears a record, and a close and a failure never name one
client in one cycle. The table also asserts that a drop never meets an S3
update of its own client. That is not assumed, because the front end lets a
client's write-unlock through one cycle after its read-lock, which the
Interface (Locks) forbids the client to send. The proof holds with it.

Each property is an immediate assert in the harness. The chain properties
and their strengthening invariants are also concurrent assertions at the end
of ``sb_mshr`` (``g_chain_proofs`` and the block before it) and, for the
ones that concern one part alone, of ``sb_mshr_fill`` and ``sb_mshr_wait``.
They run in every simulation of the engine in ``make test``. There, the
harness's rules on S3, the host, the router and the unlock are checked as
assertions too (``a_new_pid_free``, ``a_beat_after_ar`` in ``sb_mshr_fill``,
``a_spill_read_refused``, ``a_spill_done_drained``, ``a_unlock_once``,
``a_new_head_alone``, ``a_hide_visible``, ``a_cmd_on_lookup_line``).
``a_hide_pending_head`` is stricter than the harness: in the engine a hidden
head is never parked, and a chain behind a lock is hidden only once its
unlock has left S3.

==========================================================  ===========================
Property                                                    Result
==========================================================  ===========================
1. Every PID is free in the pool, in its return register    proved, unbounded
   or in use by the MSHR, exactly one of them
2. An open link names an open entry; no cycle; at most one  proved, unbounded
   link into an entry; an open head's tail is in use and
   has no next
3. At most one CAM head per line, hidden heads included     proved, unbounded
4. An open head's PID is in use and not returned            proved, unbounded
5a. An owed entry stays in use and unapplied                proved, unbounded
5b. No entry is released twice or without being taken       proved, unbounded
5c. An owed merge stays reachable by the walk (or is the    proved, unbounded
    first entry a lock walk keeps), an owed head is on its
    way to release
6. A PID whose write-back wait is set has a slot match flop  proved, unbounded
   equal to the compare of its slot's line with its line
L1. A held lock record is a valid record                    proved, unbounded
L2. No two clients hold one line, or one set and way        proved, unbounded
L3. A held record names a way that is locked, holds the     proved, unbounded
    record's line and is locked for that client
L4. A locked way has the record of its client, and there    proved, unbounded
    are as many locked ways as held records (so a client
    holds at most one lock)
==========================================================  ===========================

Properties 1 to 6 are proved in both builds of the first harness, L1 to L4 in
the second. The proofs are by k-induction with k = 1 (smtbmc with yices): the
properties together with the invariants below hold after reset and are kept
by every legal step. abc pdr proves the same set as a second engine for the
lock table in ``make formal``. For the build without locks it runs in
``make -C dv/formal/mshr cross``, outside ``make formal``, and proved every
property in 319 s at 1f308ab. Besides the properties, the first harness
asserts 21 strengthening invariants (the table below, several of them one
term per PID) and the second asserts two.

=================================================  ==========================================
Strengthening invariant                            Relation
=================================================  ==========================================
Ranges                                             PIDs held in the walk, squash, fetch, wake
                                                   and ready registers name a PID of the table
Pool                                               the pool offers a free PID when it has one
Ready queue                                        distinct completed heads, write pointer =
                                                   read pointer + count
Fetch issue, wake offer                            the issue register holds a fetched head, the
                                                   offer register a parked head with no wake
                                                   pending or in flight
Tracked grants                                     ARs taken and wakes granted agree with the
                                                   fetched and in-flight flags, fill beats only
                                                   after the AR
Owed entries                                       owed is exactly apply pending
Entry flags                                        CAM, apply and response flags only on PIDs
                                                   in use
Head state                                         an open head is in exactly one of parked,
                                                   fetch pending, fetched, waiting for its
                                                   unlock, in the unlock stage, ready, squashed,
                                                   in the apply stage or walked, and is walked
                                                   exactly when it is applied
Merge state                                        a merge carries none of those
Links                                              a link the walk will follow names an open
                                                   merge, never a head or the first kept entry,
                                                   and only the last kept entry links to the
                                                   merge in the apply stage; at most one such
                                                   link into any entry
Chains                                             an open head's chain, followed from where
                                                   the walk next reads it, reaches the head's
                                                   tail, and every entry on it has the head's
                                                   line
Membership                                         every open merge lies on some head's chain
                                                   or among the kept entries
Responses                                          a pending entry owes a response unless it is
                                                   a prefetch; an applied entry still owing one
                                                   is refused, being drained, or is the held
                                                   read-lock answer
Walk registers                                     a held tail stays in use; the merge in the
                                                   apply stage is open; a squashed head waits
                                                   only during a walk
Lock walk                                          owner and pending answer together, only in a
                                                   walk; the held and late answers name applied
                                                   entries that owe a response; kept entries
                                                   run from the first to the last kept, are
                                                   open merges of the walked line, exclude the
                                                   apply stage's merge, and the last links on
                                                   only to that merge or as the held tail
Unlock stage                                       in order and distinct
Without locks                                      no lock walk, lock chain or staged unlock
Model tags (lock harness)                          no two ways of a set with one tag, each tag
                                                   in its own set
Lock at S4 and S5 (lock harness)                   a read-lock that took its lock at S3 still
                                                   holds it at S4 and S5, for the line and way it
                                                   took, and a client's two lock takes are never
                                                   a cycle apart
=================================================  ==========================================

Covers reached within 7 cycles of reset: a chain of three, an append in the
cycle its tail would close, a fill completing, a chain of two closing, every
PID in use, a freed PID taken again, a spill drained, an unpark, an append on
a held tail, a head squashed during a held close, a fetched chain hidden by an
invalidate, a hidden chain closing, a new head opened for the line of a hidden
chain whose entries are still in use, a waiting head's write-back slot
allocated to another line and to the head's own line again, and with locks a lock taken by the
walk, a kept entry linked and one cut, a relink, a late lock answer, an
unlock line meeting a fill beat, a walk of the chain behind a lock and the
hide of a chain that its unlock released. In the lock harness: two locks held
in one set, a lock taken by a walk, an unlock that hands its way to a chain,
a way locked again after its unlock, a forced unlock with and without a
chain behind the lock, a lock dropped at S5 with its record kept and with the
way poisoned, a kept record taking the lock at a walk's close, and an
invalidate of a way that a drop poisoned.

The tasks and their wall-clock times in one run of ``make formal``, with the
machine's eight cores loaded by other jobs (load average 15 to 20). The seven
tasks ran one after the other in 505 s. ``make -C dv/formal/mshr cross``
runs the eighth on its own, and its time is that of a run at 1f308ab.

=============  ===============================  ==============================  ========
Task           Harness                          Engine                          Time
=============  ===============================  ==============================  ========
chain_ind      outstanding manager, no locks    smtbmc yices, k-induction k=1   53 s
chain_cover    outstanding manager, no locks    smtbmc yices, depth 24          21 s
qpc_ind        outstanding manager, QPC locks   smtbmc yices, k-induction k=1   64 s
qpc_cover      outstanding manager, QPC locks   smtbmc yices, depth 24          29 s
lock_ind       lock table                       smtbmc yices, k-induction k=1   243 s
lock_pdr       lock table                       abc pdr                         89 s
lock_cover     lock table                       smtbmc yices, depth 24          5 s
chain_pdr      outstanding manager, no locks    abc pdr                         319 s
=============  ===============================  ==============================  ========

abc pdr did not converge on the build with locks within the 15-minute limit,
so that build is proved by induction alone.

To see that the proofs can fail, we planted deliberate faults in copies of
the RTL, one at a time: in ``sb_mshr`` and ``sb_release`` a held tail not kept
from the pool, a close that ignores an append in its cycle, an append linked
behind the head instead of the tail and a squashed head started anyway (run
before the lock walk was built), and no cut and no relink in the lock walk; in
``sb_lock_table`` a waiting record set as held, an unlock that leaves the
record held, a close that records the wrong way and a drop at S4 that leaves
the record held (the drop has since moved to S5). Each gave a counterexample by BMC within 7 cycles. For property 6 the faults were a
slot match flop that an allocation sets over a new record in the same
cycle, no write of the flop at an unpark and no update at an allocation, and
each gave a counterexample from reset in a BMC of 12 cycles. These
runs are not part of ``make formal``.

Not proved: the proofs are at 4 PIDs, 2 sets and 2 ways, not at the engines'
sizes, and fills of two beats where QPC has four. That every entry is
eventually released is a liveness property and is not checked, only that
none is dropped (5c). The lock harness proves the table against a model of
the tag array's lock rules, not against ``sb_tag_pipe``, and takes from
``sb_tag_pipe`` by construction, not by proof, that a lock is dropped only
at the S5 of the read-lock hit that took it. A forced unlock of the line at
S3 while that read-lock is at S4 or S5 finds no lock, in the harness as in
the engine (``s3_lock_young`` in ``sb_tag_pipe``), so the read-lock is
refetched and takes the lock on its replay, which
test_s4_races.test_force_unlock_beside_lock_drop checks. The harness assumes
that no S3 update reaches a client whose read-lock is at S4 or S5, because
the front end parses that client's unlock as an early ST_LOCK_ERR. The rule that no
head opens beside a hidden one does not rest on the hidden head's way
matching its line. S3 sends a request whose line has a hidden head to the
retry queue even when a double-bit tag error has hidden that way
(``hidden_hit_i`` of ``sb_s3_resolve``), which
test_ecc_tags.test_tag_double_hidden_chain reaches. In simulation, L1, L2
and the locked state and count of L3 and L4 are checked by
``a_held_has_record``, ``a_one_holder_per_line`` and
``a_one_holder_per_way`` in ``sb_lock_table`` and ``a_held_way_locked`` and
``a_locked_ways_held`` in ``sb_cache``. That the locked way holds the
record's line and is locked for that client has no simulator assertion.

ECC, error records and counters
-------------------------------

Errors are injected by flipping stored bits in the simulation models of the
RAM wrappers. The testbench deposits into ``mem_q`` of the tag RAM and of the
data banks between clock edges, so that no RAM write of the same edge is
lost. A tag word holds the four ways side by side, each as the tag with its
check bits above it, and a data word holds one 72-bit codeword per 64-bit
granule, data below and check bits above. Way ``w`` of set ``s`` sits in
bank ``(w + s) mod 4`` (Architecture, RAMs). The testbench has its own
extended Hamming encoder (dv/tb/secded.py), checked in the model unit tests,
which decides what one or two flips in a codeword must do. The expected data
is always the model's image of the line, so no check needs the design's
check-bit matrix.

=====================  =================================================================
File (dv/tb)           Role
=====================  =================================================================
secded.py              extended Hamming code, and the class (single, double) of a flip set
ecc_inject.py          reads and flips stored tag fields and data granules by cache, set,
                       way and granule
ecc_scenarios.py       error record access, scrubber interval, shared ECC stimulus
counters.py            counter registers, and the comparison with the model at the end
=====================  =================================================================

ECC outcomes in the model
~~~~~~~~~~~~~~~~~~~~~~~~~

A single-bit error changes nothing the model sees except the counters and
the record. A double-bit error on a clean line changes nothing either,
because the host holds the line's value. The request that finds it is
answered at no fixed latency, so the model takes its ST_OK with the host's
data (merged with the request's own write, if it writes) whenever it comes.
The test tells the model of the error with ``ecc_refetch``, which checks
that the host does hold the model's value and widens the counter ranges.
The tests themselves check that exactly one more host read of the line was
made and that the request was answered after its last beat. Only the request
that reads the bank counts the error, so the directed refetch tests expect
ECC uncorrected to rise by exactly one and the record's overflow bit to stay
clear, however many requests follow the finder. A dropped clean line may
also count as an eviction, when a miss took its way at S3 in the cycle it
was dropped, so each refetch raises the eviction bound by one.

A request of another client granted one cycle after a read-lock of the same
line goes to the retry queue, so on a line poisoned by the read-lock's own
double-bit error it is answered ST_POISONED from its replay, and the model
does not hold it to ``t+5``. For a dirty line the
test tells the model the cycle from which the line is poisoned, and every
request granted after it must be answered ST_POISONED at ``t+5`` and never
written back. For a double-bit tag error on a dirty way the test tells the
model that the line's data is lost, and the host copy becomes the line's
next version, so the refetch must return it and the lost data must never be
written back.

Counting events
~~~~~~~~~~~~~~~

Which class a request falls in (hit, miss, merge) is internal, so the model
keeps a range per counter and checks it at the end of every random test and
of every ECC and counter test, with the cache idle. The ranges are:

==================  ==============================================================
Counter             What the model expects
==================  ==============================================================
miss                the number of host reads of the cache, counting the pieces of
                    a split read once, plus at most the requests answered
                    ST_POISONED later than ``t+5`` (a chain head waiting for a
                    failed write-back opens a chain with no read)
hit + merge + miss  at least the client requests answered with neither an early
                    status (range, opcode) nor ST_LOCK_ERR or ST_POISONED, at most
                    that plus the ST_LOCK_ERR answers and the ST_POISONED answers
                    later than ``t+5``, plus one MPT and two MTT reads per
                    translation, plus one prefetch per doorbell hint (QPC) and per
                    granted MTT read
hit                 at least the requests answered ST_OK at exactly ``t+5``
merge               at most the sum above less the misses and the known hits
eviction            per set, at least the write-backs and the misses beyond four
                    less the ways freed by failed fills and ECC drops, at most the
                    misses beyond four plus one for each clean line dropped
                    for a refetch (only the upper bound once a maintenance
                    command has been queued to the cache)
ECC corrected,      exactly the errors a test made sure are found, plus at most
ECC uncorrected     one for each flip that may or may not be found
prefetch drop       zero for CQC, SRQC and MPT, at most the doorbell hints for QPC,
                    at most the granted MTT reads and walk reads for MTT
==================  ==============================================================

Counter values are compared modulo 2\ :sup:`32`. Requests answered
ST_POISONED at ``t+5`` count in none of the first four (Interface, Counters).
A later ST_POISONED answer may come to a request that waited in a chain for a
failed write-back, which counts, or to a replay answered at its own ``t+5``,
which does not, so those widen the range. Whether an
ST_LOCK_ERR answer counts as a hit is not fixed by the specification, so those
requests widen the range. The directed counter tests avoid all of these and
compare every counter exactly as well as against the hand count.

A single-bit error whose correction write is skipped, because the data write
queue is busy, is counted again by the next read that finds it (Interface,
ECC and scrubber). In the random mix the upper bound of ECC corrected
therefore allows every later read of the cache to count each flip again.

ECC and counter tests
~~~~~~~~~~~~~~~~~~~~~

===============  =====================================  ==================================================
Module           Test                                   What it checks
===============  =====================================  ==================================================
test_ecc         test_single_bit_tag                    one flipped bit (tag or check) in a valid way of
                                                        each cache, clean and dirty: hit at ``t+5``, field
                                                        restored in the tag RAM, record ERR_ECC_SINGLE
                                                        with the set number, IRQ_STATUS bit 2
test_ecc         test_single_bit_data                   one flipped bit in a granule of each cache, clean
                                                        and dirty: data correct at ``t+5``, granule
                                                        restored in the bank, record with the entry index
test_ecc         test_double_bit_data_clean             two flips in a clean line: ST_OK after exactly one
                                                        more host read and after its last beat, record
                                                        ERR_ECC_DOUBLE, then a hit at ``t+5``
test_ecc         test_double_bit_clean_masked_write     a byte-masked write hit on a clean line with two
                                                        flips (QPC, SRQC, MTT): ST_OK after one refetch
                                                        with the host's entry merged with the write, and
                                                        the bank ends holding the merged line
test_ecc         test_double_bit_clean_request_behind   a masked write one, two and three cycles behind
                                                        the read that finds the error (QPC, MPT), a hit
                                                        on way 1 of the set and a later read: the hit at
                                                        ``t+5``, the rest ST_OK after one refetch, the
                                                        write after the read in grant order
test_ecc         test_double_bit_clean_many_readers     six clients read the line in six consecutive
                                                        cycles (QPC, MTT): all ST_OK after one refetch
test_ecc         test_double_bit_clean_read_lock        a read-lock hit on a clean QPC line with two flips:
                                                        ST_OK after one refetch, a write of another client
                                                        granted four cycles later waits behind the lock,
                                                        the owner's write at ``t+5``, then the unlock
test_ecc         test_double_bit_dirty_read_lock        a read-lock hit on a dirty QPC line with two flips:
                                                        ST_POISONED at ``t+5`` and no lock taken (the client
                                                        then locks another line), a read of another client
                                                        one cycle behind answered ST_POISONED from its
                                                        replay, a write twelve cycles behind at ``t+5``
test_ecc         test_double_bit_clean_walk             a translation whose MPT read, and then one whose
                                                        MTT leaf read, finds the error: XL_OK with the
                                                        region's address after one refetch of the line
test_ecc         test_double_bit_clean_during_release   reads of the line granted within six cycles of the
                                                        last fill beat of a nine-entry chain in the same
                                                        set (CQC, MPT): chain and reads all ST_OK, one
                                                        refetch
test_ecc         test_ecc_double_clean_full_pipe        six hits on the line while misses hold every CQC
                                                        PID and all but two retry slots: none lost, all
                                                        ST_OK after one refetch
test_ecc         test_double_bit_data_dirty             two flips in a dirty line: reads and a write get
                                                        ST_POISONED at ``t+5``, eight later misses to the
                                                        set leave it in place, it is never written back,
                                                        and later requests add no error
test_ecc         test_double_bit_dirty_miss_behind      a miss to a full set (the other ways fill-pending)
                                                        granted one, two and three cycles after the read
                                                        that poisons a dirty line: the line stays, is never
                                                        written back and answers ST_POISONED
test_ecc         test_double_bit_dirty_victim           two flips in a dirty line first read as the victim of
                                                        a miss: recorded, never written back, and later
                                                        requests to it get ST_POISONED at ``t+5``
test_ecc         test_double_bit_tag                    two flips in a clean or dirty way's tag: the way is
                                                        dropped, the line is read from the host again (the
                                                        dirty data lost), record with the set number, the
                                                        other ways still hit at ``t+5``
test_ecc         test_error_beside_pending_chain        single tag and data flips, then a double tag flip,
                                                        in way 0 while a chain with a masked write waits
                                                        in way 1: the chain is answered from its fill and
                                                        the installed line hits at ``t+5``
test_ecc         test_single_bit_masked_merge           a byte-masked write hit on a flipped granule merges
                                                        into the corrected data, and the bank ends holding
                                                        the model's line
test_ecc         test_single_bit_several_granules       one flip in each of 9 QPC and all 8 MPT granules:
                                                        one hit corrects all, each counted
test_ecc         test_hit_latency_with_errors           six clients hit six lines in one cycle, each with a
                                                        corrected error: all at ``t+5``
test_ecc         test_scrubber_double_bit_dirty         the scrubber finds double flips in a dirty and a
                                                        clean line with no request: the dirty line answers
                                                        ST_POISONED at ``t+5``, the clean one is read again
test_ecc         test_poisoned_way_retry_waiter         an SRQC read waits in the retry queue for a PID
                                                        while a write installs its line dirty, the
                                                        scrubber poisons the line in its way and the
                                                        driver's invalidate drops it: the read answers
                                                        ST_POISONED at its replay, a read after the
                                                        invalidate gets the host copy
test_ecc         test_scrubber_locked_line              the scrubber corrects a tag and a data flip in a
                                                        locked QPC line, in the tag RAM and the bank, and
                                                        the owner's write and unlock follow as usual
test_ecc         test_scrub_interval                    SCRUB_INTERVAL resets to 0, 0 finds nothing in 3,072
                                                        cycles, and at 6 two flipped sets are found about
                                                        6 cycles per set apart and corrected in the bank
test_ecc         test_ecc_random_mix                    random traffic on QPC, CQC and MTT with a flip in a
                                                        random tag field or granule of the crowded sets
                                                        about every 30 cycles and the scrubber at 24, then
                                                        full scrubber sweeps of the idle block until one
                                                        finds nothing new (at most eight)
test_ecc         test_ecc_random_mix_double             a poisoned dirty line and a dirty line lost to a
                                                        double-bit tag error in QPC and SRQC, then the
                                                        random mix over their sets with the scrubber at 24
test_ecc         test_ecc_random_mix_refetch            random traffic on QPC, CQC and MTT with two flips
                                                        in a tag field or granule of a set of read-only
                                                        lines about every 40 cycles and the scrubber at
                                                        24: every request ST_OK
test_ecc         test_scrubber_first_and_last_granule   the scrubber alone finds one flip in granule 0,
                                                        one in the last granule and one in each (SRQC,
                                                        QPC, clean and dirty): ECC corrected rises by
                                                        exactly the flips, the bank is corrected and the
                                                        record holds the line's first entry
test_ecc         test_scrub_and_request_race            a hit on a single-bit error granted from seven
                                                        cycles before to five after the scrubber reads
                                                        its set, one sweep per offset (SRQC, interval
                                                        16): the error counts once at every offset
test_ecc         test_scrub_first_period                every cache reads a set in the first period after
                                                        SCRUB_INTERVAL is written and one in each period
                                                        after, so flips in sets 0 and 4 are corrected in
                                                        their banks within 200 cycles
test_ecc         test_scrubber_fix_in_way_one           the scrubber corrects a flip in way 1 of a full
                                                        SRQC set in way 1's bank and leaves way 0 as it
                                                        was
test_scrub_busy  test_scrub_interval_six_busy           see Scrubber beside one-bank traffic, below, at
                                                        SCRUB_INTERVAL 6
test_scrub_busy  test_scrub_interval_seven_busy         the same at SCRUB_INTERVAL 7
test_scrub_busy  test_scrub_install_in_write_queue      SCRUB_INTERVAL 6 from reset with random RAM
                                                        contents, 240 misses per cache timed so that their
                                                        installs land in ways not written since power-up
                                                        about when the scrubber reaches them: no ECC
                                                        count, no error record, one host read per line,
                                                        and every line hits at ``t+5`` afterwards
test_scrub_busy  test_scrub_beside_queued_correction    an SRQC read or write hit corrects one flipped
                                                        data bit one to four cycles before the scrub of
                                                        its line (slots placed by tag flips in an idle
                                                        cache at SCRUB_INTERVAL 8), so its corrected
                                                        line is queued at the scrub's S3 or enters the
                                                        queue at its S3 or S4: the record holds the
                                                        request's error with no overflow, and ECC
                                                        corrected counts the request alone
test_ecc_tags    test_tag_double_in_flight_way          two flips in the tag of a way whose write-back from
                                                        write back all awaits a B that fails (SRQC): the
                                                        line is poisoned, and after the driver's invalidate
                                                        a miss takes the way and the other three ways still
                                                        hit at ``t+5``
test_ecc_tags    test_tag_double_failed_b_way_taken     the same drop (SRQC), with a miss taking the way
                                                        before any invalidate: four more lines brought in
                                                        one after another all hit again at ``t+5``, so the
                                                        way the miss took can be evicted
test_ecc_tags    test_tag_double_hidden_chain           two flips in the way of a chain that an invalidate
                                                        has hidden (QPC, MTT): a read of the line fetches
                                                        only after the hidden fill has ended, the
                                                        invalidate completes OK, and all four ways of the
                                                        set are usable afterwards
test_ecc_tags    test_tag_double_pending_chain          two flips in a fill-pending way found by a hit on
                                                        the next way (QPC, CQC, MTT): the chain is answered
                                                        ST_OK, the line is not installed, and the index the
                                                        corrupted tag names is read from the host
test_ecc_tags    test_tag_double_locked_way             two flips that turn a locked QPC way's tag into the
                                                        tag of the next way's line, and again with that
                                                        line not cached: the read that finds them reaches
                                                        the named line (a hit at ``t+5``, or a miss that
                                                        does not wait for the lock), the owner's write and
                                                        read are answered at ``t+5``, another client's read
                                                        waits for the unlock, both lines hit at ``t+5``
                                                        afterwards and the locked line is read from the
                                                        host once
test_ecc_tags    test_tag_double_pending_lock_walk      two flips in the way of a read-lock's pending fill,
                                                        found by a hit on the next way: the read-lock takes
                                                        the lock at the walk's close, another client's read
                                                        kept in the chain waits for the unlock, the owner's
                                                        requests are answered at ``t+5``, the named index is
                                                        read from the host without waiting, and the line
                                                        hits under its own tag after the unlock
test_ecc_tags    test_tag_double_pending_named_first    the first request to find two flips in a
                                                        fill-pending way is to the index the corrupted tag
                                                        names (QPC cached and not, MTT cached, CQC not): a
                                                        hit at ``t+5`` or a miss of its own, the chain is
                                                        answered ST_OK and its line is not installed
test_ecc_tags    test_tag_double_released_way_b_ok      a locked QPC line sent by write back all with its B
                                                        held, released by an unlock with an empty mask to
                                                        eight reads, two flips found 2 to 9 cycles after
                                                        the unlock's grant, then the B succeeds: every
                                                        answer has the model's data, the named index is
                                                        read from the host, the set's four ways take and
                                                        keep new lines, and the engine is seen to meet the
                                                        error in the pending way beside its mark
                                                        (``tag_lost_flight``) at one offset at least
test_ecc_tags    test_tag_double_released_way_handoff   the same with a read-lock of another client among
                                                        the waiters, which takes the lock at the walk's
                                                        close: its owner's read and write are answered at
                                                        ``t+5``, the reads kept behind the new lock wait for
                                                        its unlock, the named index is read from the host,
                                                        and both indexes hit at ``t+5`` afterwards
test_s4_races    test_force_unlock_beside_lock_drop     a forced unlock granted two cycles after a
                                                        read-lock that finds two flips in a clean QPC line,
                                                        placed by measuring the internal grant: it clears
                                                        no lock, the read-lock gets ST_OK after a refetch
                                                        and its unlock ST_OK
test_s4_races    test_miss_beside_write_refetch         a write hit on a clean line with two flips and a
                                                        miss two (CQC) or one (QPC) cycles behind it whose
                                                        only victim is that way: the write gets ST_OK after
                                                        a refetch and no write-back slot is poisoned
test_s4_races    test_walk_beside_write_refetch         write back all of CQC with writes to eight clean
                                                        lines with two flips presented one to eight sets
                                                        ahead of the walk, at least one of them at S5 when
                                                        the walk reaches its way: every write ST_OK, no
                                                        slot poisoned
test_ecc_design  test_refetch_read_lock_dirty           a read-lock hit on a dirty line with two flips is
                                                        answered ST_POISONED and leaves no lock, and a
                                                        write granted three cycles after it is answered
                                                        ST_POISONED at ``t+5``
test_ecc_design  test_refetch_read_lock_neighbours      a read-lock refetches with another client's read
                                                        and its own write right behind it
test_ecc_design  test_refetch_way_taken_by_miss         a miss to another line takes the dropped way in the
                                                        cycle of the drop, and the refetch waits for a way
test_ecc_design  test_refetch_beside_claim              with every PID taken, the refetch is pushed from S5
                                                        in the cycle a miss two behind it claims its way at
                                                        S3
test_ecc_design  test_refetch_ahead_of_claim            the same with the miss right behind the refetch,
                                                        whose push from S5 takes the claim's slot
test_ecc_design  test_refetch_ready_low                 a client that holds its response ready low
                                                        refetches with all its credits in the retry queue
test_counters    test_counters_after_reset              every counter zero after reset and after a reset in
                                                        mid-traffic, the spare word answers PSLVERR
test_counters    test_counters_directed                 hits, misses, merges, evictions and early statuses
                                                        counted by hand on each cache
test_counters    test_counters_refetch                  a read that finds a double-bit error in a clean
                                                        line (QPC, MTT) and a write one cycle behind it:
                                                        by hand, miss 2, merge 1, hit 0, then a hit, ECC
                                                        uncorrected 1, no eviction
test_counters    test_counter_prefetch_drop             with PID_RESERVE at 255 every hint is dropped and
                                                        counted, and nothing is read
test_counters    test_counter_wrap                      hit and miss written to 2\ :sup:`32` - 2 and
                                                        2\ :sup:`32` - 1 wrap on the next events
test_counters    test_error_classes                     each of the four classes: disabled (no record, no
                                                        status), recorded with irq_o masked, irq_o raised
                                                        by the enable, W1C of zero ignored, W1C of one
                                                        clears
test_counters    test_error_record_first_and_overflow   the first error stays, two later ones set OVERFLOW,
                                                        the clear empties the record for the next, and the
                                                        DECERR kinds of a fill and a write-back
test_counters    test_error_wins_over_clear             a corrected error timed one cycle before, in and one
                                                        cycle after the cycle of its W1C clear leaves the
                                                        bit clear, set and set
===============  =====================================  ==================================================

Every random test of test_random, test_targets, test_interleaved_beats and
the two mid-traffic reset tests also reads all 35 counters at its end and
compares them with the model.

Scrubber beside one-bank traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two tests of test_scrub_busy set one single-bit tag error in way 0 of
each of QPC sets 0 to 379 and then run QPC hits on bank 0 (way 0 of sets
384 to 508) in runs of one request per cycle. Each run starts only when the
one before it is all granted, so one cycle or more with no request lies
between two runs. The scrubber starts at way 0 of set 0 and takes way 0 of
the sets in order, so the cycle in which each error set's tag word is rewritten gives the S3
of its scrub read, and the read's slot is three cycles earlier (Architecture
document, Pipeline and Scrubber). The test also watches the bank 0 words of
the written lines, so it sees in which cycle each queued line drains.

The first phase has runs of 3 to 9 reads at SCRUB_INTERVAL 6 or 7, so about
half the reads have a free cycle within the five cycles after them, which
the six-cycle rule keeps the scrubber from using (Registers, SCRUB_INTERVAL).
The test checks that every read slot is a cycle with no grant, that two
reads are six cycles or more apart and at most twice the interval apart,
and that the reads number between one per interval plus one cycle and one
per interval, plus or minus one. The second phase has runs of 50 to 60
requests with a write in every eighth, at the same interval, so the
scrubber asks in almost every period and the queue asks for its own cycles
too. The reads must still be six cycles apart, and their number between
one per interval plus two cycles and one per interval.

The third phase has 20 runs of 100 to 120 requests, again with a write in
every eighth, at SCRUB_INTERVAL 56. A free cycle can then come six or more
cycles after the scrubber's last read and before its next ask, and queued
bank 0 lines can age between scrub reads. They cannot at a short interval,
because a scrub reads only its own line's bank and consecutive scrubs read
consecutive banks, so bank 0 drains in most scrub slots. A free cycle is
taken as wanted by both when it comes in that window, the queue holds a
line queued 50 cycles or more by the test's own count, and no cycle of the
five before it was refused or free without a scrub read (a take or ask of
the queue holds off its next one for five cycles). In such a cycle the scrubber must not
read, a bank 0 line must drain three or four cycles later unless a write
granted within two cycles of it may have probed the queue, and the
scrubber must read a set by the end of its period. At least one such cycle
must come in each test. In every phase no bank 0 line may drain in the S3
of a scrub read of bank 0, since a scrub reads only the bank of its own
line (way 0 of its set in this part of the sweep). Afterwards every walked set must hold its original tag word,
the sets not reached are corrected by a read, ECC corrected must have risen
by exactly 380, and every written line's bank 0 copy must equal the model's
line.

The interval 6 run had 84 reads in 500 cycles in the first phase and 7
free cycles wanted by both in the third, and the interval 7 run 65 reads in
454 cycles and 6 such cycles in the third (``make suite-c`` in dv/tests,
with the RTL of 73fb1e5).

The cycle of the clear and of the error cannot be seen directly, so
test_error_wins_over_clear measures both from ``irq_o``. It takes the cycles
from a corrected hit's grant to ``irq_o`` rising, and from the start of the
APB write to ``irq_o`` falling, and then times the hit so that both would
move ``irq_o`` in the same cycle.

Double-bit tag errors beside locks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

test_tag_lock_errors flips two bits of the tag of a QPC way whose line is
locked, is handed a lock by its chain, or was just released by a
write-unlock. The flips are bits 0 and 1, so tag 4 reads as tag 7 of the same
set, and the tests also read that named index. Another line of the set is
resident, and a hit on it at ``t+5`` is the request that finds the error,
except in the last test.

The tests expect what the Interface (ECC and scrubber) states. The locked
line stays findable and single. The owner's requests and its write-unlock
are answered at ``t+5`` with the model's data, other clients wait behind the
lock and see the owner's data after the unlock, no host read of the line
starts while it is locked, and the named index is a plain miss, read from
the host without waiting for the lock. The final read-back of every touched
entry expects the owner's writes to be kept.

====================================  ============================================================
Test                                  What it checks
====================================  ============================================================
test_tag_error_locked_way             the error in the way of a locked, dirty line (set 200): the
                                      owner's read, write and read, three other clients' requests
                                      and a read of the named index while it is locked, then the
                                      unlock and reads of both indexes
test_tag_error_lock_handoff_chain     the error in a fill-pending way (set 210) whose chain holds a
                                      read and a read-lock of two clients and a read of a third,
                                      with one more read joining after the error: the read-lock
                                      takes the lock at the walk's close, the entries of other
                                      clients stay behind it, and the same checks follow, with one
                                      host read of the line in all
test_tag_error_released_way_failed_b  a locked, dirty line with four waiters is sent by write back
                                      all and its B held, the unlock releases the waiters, and the
                                      hit that finds the error is presented 2 to 11 cycles after the
                                      unlock's grant (sets 220 to 229) or after the waiters are
                                      answered (set 230). The B then fails: write back all ends with
                                      a host error, the line answers ST_POISONED at ``t+5``, the
                                      named index is read from the host, and after the driver's
                                      invalidate the line is read from the host again
test_tag_error_found_by_named_index   the first request to find the error in a fill-pending way is
                                      a read of the named index, uncached (set 230) and dirty in
                                      another way (set 231): the chain is answered ST_OK, the named
                                      index is a miss read from the host or a hit at ``t+5``, the
                                      record holds the set, the next read of the line fetches it
                                      again, and no simulation assertion fires
====================================  ============================================================

The tests do not check the ECC counters, because every request to the set
finds the corrupted field again until it is rewritten. All four pass,
because locked ways are matched by their lock records and pending ways with
a lost tag match no request (Interface, ECC and scrubber). The five tests of
test_ecc_tags above that follow test_tag_double_pending_chain check the same
cases with the expected data of the reference model and the ECC counters at
the end, and add no cover point.

ECC and counter cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============================  ==============================================================
Cover point                    Bins
=============================  ==============================================================
top.ecc                        cache, tag or data, single or double, found by a request or the
                               scrubber, clean or dirty line, and the crosses where x kind x
                               line state and kind x finder
top.ecc.case                   chain on a neighbouring way, masked merge, several granules, hit
                               at ``t+5``, random mix, scrubber stopped, scrubber interval,
                               scrubbed first and last granule, scrub and request race, a
                               read-lock on a poisoned line, and
                               the refetch of a read, a masked write, a request behind, many
                               readers, a read-lock, a walk read, during a release, with a full
                               retry queue and in the random mix, and a double-bit tag error in
                               a locked way, in a lock handoff chain, beside a held B and found
                               by the named index, the scrubber beside one-bank traffic, a
                               free cycle wanted by the scrubber and the write queue, and a
                               scrub beside a queued correction
top.error                      record kind 0 to 5, overflow 0 and 1
top.irq                        class 0 to 3 x interrupt enabled, class x recorded
top.irq.clear_race             error one cycle before, in, and one cycle after the clear
top.counter                    each counter checked, exactly and within a range
top.counter.wrapped            hit and miss passing 2\ :sup:`32` - 1
=============================  ==============================================================

Limits of the ECC and counter checks:

* Double-bit flips go into a random mix only in test_ecc_random_mix_refetch,
  and there only into sets whose lines are never written, so that every way
  they can hit is clean, invalid or pending. Elsewhere they go only into
  lines the test has just made dirty or clean, because the testbench cannot
  see whether a way is valid or dirty.
* In test_ecc_random_mix_refetch a double-bit tag error in a fill-pending
  way is counted by every request to its set and every scrub of it until the
  fill rewrites the field, so ECC uncorrected is checked there only against
  that bound, and each data flip against two (the request and the scrubber
  may both find it).
* model_dbe_replay (a double-bit error met by a replay from the retry
  queue) has no test.
* test_scrub_beside_same_set_hits places each set's scrub slot from the
  scrubs of two marker sets, seen as their tag rewrites at S3, and a third
  marker after the last set checks that the slots kept to that grid. All
  of them lie in the first pass, in which period ``s`` scrubs way 0 of set
  ``s``, so the flips are in way 0 and the test never reaches ways 1 to 3.
  The target sets are five apart, so the scrubbed line's bank changes from
  one set to the next. A scrub slot carries no grant, so the hits come one
  to five cycles from it and never in it.
* In the same test ECC corrected at the end of a scrub may be 0 or 1 where
  the hold rule does not fix it. A read hit on the set two cycles ahead
  holds the scrub in the Architecture document's wording (no write or hit
  in S4 or S5) but not in the Interface's (no hit on the set in S4), and a
  write three to five cycles ahead holds it only while it still waits in
  the data write queue. In a burst the hit one cycle ahead always holds the
  scrub, so the count is 1 when a request ahead reads way 0 and may be 0
  or 1 otherwise. The Interface does not say whether the two requests
  right behind a held scrub count the flip. The RTL does not hold the scrub
  for the read two cycles ahead, and in the burst without a request ahead
  on way 0 the flip was counted before the sweep read
  (``make suite-b SIM_ONLY=test_bank_decisions,test_review_cases`` on the
  RTL of bb46980).
* The Interface counts an error that a request and the scrubber both meet
  once, but does not say whether the scrubber records an error it does not
  count. So the record's overflow bit is checked only where the scrubber
  alone meets the flip. In the same run it is set where a request one to
  four cycles ahead reads the flipped line, where the scrub is held and in
  the bursts.
* A flip in the random mix may be overwritten by an install or never read,
  and may be counted more than once, so the ECC counters are checked there
  only against an upper bound, and the sweeps of the idle block only for
  coming to an end.
* The scrubber interval is measured at 6 cycles over SRQC with no traffic
  (test_scrub_interval), at 6, 7 and 12 beside one-bank QPC traffic
  (test_scrub_busy), and for the first period after it is written on every
  cache (test_scrub_first_period). Other intervals are not measured.
* The hit and merge counters are checked in the random tests only through
  the ranges above, which are wide when responses wait for their port. A
  prefetch that finds its line present may count as a hit or in none, and the
  MTT prefetches cannot be counted, which widens the MTT ranges further.
* The fifth interrupt class (a completed maintenance command) is tested in
  test_maint (Maintenance, below).

Maintenance
-----------

The driver side lives in dv/tb/maint_driver.py. A command is queued by
writing MAINT_FIRST, MAINT_LAST and then MAINT_CMD, and is followed through
MAINT_STATUS. The driver counts the commands it has queued since reset, so a
command has completed once DONE has moved past its number. LAST belongs to
the newest completion only, so a command's status is known when no later
command completed before the poll that saw it. Tests that check a status run
one command at a time.

The maintenance grant is internal, so the model places a command at the
start of the MAINT_CMD write and takes its completion at the poll that saw
it. Requests granted between the two may take effect on either side of it.

A test that needs requests granted after an invalidate of line L dates the
invalidate with a probe. It makes line L-1 resident and clean, queues the
range L-1 to L, and reads L-1 from one client until a read misses. That read
was granted after the invalidate of L-1, and the range issues L at the
engine's next grant, so requests sent ten cycles later are after both.

=====================  ==============================================================
Command                What the model does
=====================  ==============================================================
Invalidate, range,     Nothing to the line images, so every later read must return
flush all              the latest write, which checks that no dirty data is lost. An
                       invalidate drops a line poisoned by a failed write-back or a
                       double-bit error, and the host copy becomes its next version. A
                       request granted before the completion was seen may still be
                       answered ST_POISONED. After a flush the model accepts the drop
                       or a poisoned answer (see the limits below).
Write back all,        After the completion the host must hold every line at the
flush all              version of the newest write granted before the command, or a
                       newer one. Write back all checks only the lines with no request
                       in flight when it was queued.
Force unlock           Applied when queued, as a write-unlock with an empty mask: the
                       line gets a new version with the same bytes (it is dirty), the
                       owner's record is cleared and the queue behind the lock is
                       replayed, so a read-lock in it becomes the owner. A read-lock
                       that is not answered and was granted more than five cycles
                       before still waits in a chain, holds nothing and is left
                       alone. One granted within five cycles may or may not hold the
                       lock, so the model stops the test with an error.
Completion             OK or HOST_ERR, and HOST_ERR only if a write-back of one of the
                       command's lines failed between queueing and completion.
                       NOT_CONFIGURED exactly when the table size was zero.
=====================  ==============================================================

The host memory can apply writes of different IDs youngest first
(``write_order = "newest"``) or in any order among those due (``"random"``).
With either, two write-backs of one line in flight together would leave the
host with the older data, and the host-port checker also flags the second AW
of a line before the first one's B, and a read of a line while its
write-back awaits B.

Maintenance tests
~~~~~~~~~~~~~~~~~

=====================  =======================================  ==================================================
Module                 Test                                     What it checks
=====================  =======================================  ==================================================
test_maint             test_invalidate_index                    a clean line dropped with no write-back, a dirty one
                                                                written back once with the model's data, an absent
                                                                one with no host traffic, on every cache, each
                                                                fetched again afterwards; an invalidate of a locked
                                                                QPC line waits until the unlock
test_maint             test_invalidate_range                    a range from inside a line to beyond TABLE_SIZE on
                                                                every cache (MTT size not a multiple of eight):
                                                                the dirty lines are written back, every line is
                                                                fetched again, and a range with LAST below FIRST
                                                                changes nothing
test_maint             test_writeback_all                       every dirty line written back once and equal on the
                                                                host, the lines still hit at ``t+5``, evicting them
                                                                writes nothing back, a locked QPC line written back
                                                                and still locked
test_maint             test_flush_all                           after the flush the host equals the model for every
                                                                line, and every line is fetched again
test_maint             test_force_unlock_with_waiters           a lock taken by a hit and by a miss, with waiters
                                                                and a read-lock in the chain: the waiters are
                                                                released, the read-lock takes the lock, the old
                                                                owner's unlock gets ST_LOCK_ERR at ``t+5``; a forced
                                                                unlock of an unlocked line does nothing
test_maint             test_command_queue_full                  four commands fill the queue (FULL, COUNT 4), the
                                                                fifth and seven bad encodings answer PSLVERR and
                                                                queue nothing, DONE counts only the accepted ones
test_maint             test_command_to_unconfigured_cache       invalidate index and range, write back all and flush
                                                                of a cache with size zero complete at once as
                                                                NOT_CONFIGURED with MAINT_ERROR and the interrupt,
                                                                and touch the host not
test_maint             test_completion_status_and_irq           bit 4 of IRQ_STATUS with the enable off and on, its
                                                                clear, and a completion only after the B
test_maint             test_invalidate_meets_pending_fill       waiters served from the fill, the line not installed,
                                                                written back instead when the chain wrote it
test_maint             test_requests_after_invalidate           requests granted after the invalidate (dated by the
                                                                probe) of a dirty chain wait, with no host read,
                                                                until its write-back has its B (held by the host),
                                                                then see its data
test_maint             test_invalidate_five_deep_chain          five clients, reads and writes, pending on a fill,
                                                                then the invalidate (dated by the probe) and two or
                                                                three requests after it, which fetch again only
                                                                after the chain's write-back
test_maint             test_writeback_all_then_evict            write back all sends X, a write makes X dirty before
                                                                the B, misses fill the set: no second write-back of
                                                                X before the B, the host (youngest first) ends with
                                                                the second value
test_maint             test_invalidate_poisoned_slot            every CQC write-back slot poisoned, a flush leaves
                                                                them (reads get ST_POISONED at ``t+5``), 24 misses
                                                                with dirty victims stuck for 800 cycles; three
                                                                invalidates and a range free the slots and every
                                                                miss completes
test_maint             test_command_writeback_failure           invalidate, write back all and flush whose write-back
                                                                fails: HOST_ERR, ST_POISONED at ``t+5``, a second
                                                                invalidate drops the line, the host copy returns
test_maint             test_range_every_slot_poisoned           an invalidate range whose first write-back takes
                                                                and poisons CQC's last free slot: the two dirty
                                                                lines after it stay cached (hits at ``t+5`` with
                                                                their data, no AW), HOST_ERR, and the range writes
                                                                them back once the slots are freed
test_maint             test_range_parked_miss_slots_poisoned    SRQC with 15 slots poisoned and the last busy with
                                                                a held B: a range over dirty lines and a miss
                                                                parked for a slot waits, and once the B fails
                                                                leaves them, HOST_ERR; the parked read is answered
                                                                after the driver frees the slots
test_reset             test_reset_during_command                a reset during a flush with a command behind it:
                                                                MAINT_STATUS, MAINT_ERROR and IRQ_STATUS zero, the
                                                                next command counted as the first
test_reset             test_command_in_first_cycle              a MAINT_CMD write held through reset is taken in
                                                                cycle ``r`` and completes NOT_CONFIGURED
test_protocol_cases    test_model_wb_read_inv                   Protocol models, model_wb_read_inv
test_protocol_cases    test_model_inv_locked                    model_inv_locked, with the driver sequence of forced
                                                                unlock, then invalidate
test_protocol_cases    test_model_poison_waiter                 model_poison_waiter, the driver's second invalidate
                                                                queued as soon as the failed B is seen
test_protocol_cases    test_model_poison_lock_waiter            model_poison_lock_waiter, write back all fails on a
                                                                locked line with another client's read behind it
test_protocol_cases    test_model_poison_lock_write_waiter      the same with a write behind the lock: ST_POISONED,
                                                                merges counted, the way holds the unlock's line
test_protocol_cases    test_model_poison_lock_two_waiters       the same with three requests of two clients behind
                                                                the lock, a read-lock among them: all ST_POISONED
                                                                within t+4+n+3, each client's in chain order
test_protocol_cases    test_model_inv_wb_open                   model_inv_wb_open, an invalidate queued while write
                                                                back all's B is held and the line is dirty again
test_random            test_random_mix_maintenance              25 commands on random caches under random traffic on
                                                                all five, host writes in random order, then a flush
                                                                of every cache
test_random            test_random_mix_maintenance_errors       the same with SLVERR on 3% of write-backs
test_random            test_random_mix_forced_unlocks           random traffic on all five caches and six QPC
                                                                clients locking ten crowded lines, while the
                                                                driver queues about 30 commands: forced unlocks,
                                                                most of them taking a held lock away, invalidates
                                                                and ranges, write back all and flush all (lock
                                                                lines quiet first, see the limits below); every
                                                                command OK, the host checked after each write back
                                                                all and flush, each owner whose lock was forced
                                                                gets ST_LOCK_ERR at ``t+5`` on its unlock, no
                                                                client takes a lock another holds, and after a
                                                                final flush of every cache the host equals the
                                                                model line by line
test_random            test_random_mix_forced_unlocks_errors    the same on another seed with SLVERR on 2% of
                                                                write-backs
test_maint             test_flush_with_requests_in_flight       flush all queued while a clean and a dirty chain
                                                                wait on their fills, with reads of resident lines
                                                                during it, on every cache: completion after both
                                                                fills and after every write-back's B, the clean
                                                                chain's line not written back, the dirty lines
                                                                once each, the host equal to the model, and every
                                                                line not read during the flush fetched again
test_maint             test_force_unlock_unconfigured_cache     forced unlocks while the QPC table size is zero
                                                                complete within 60 cycles as NOT_CONFIGURED with
                                                                MAINT_ERROR and the interrupt; with a lock held and
                                                                the size set to zero, the command leaves the lock
                                                                alone and the owner's unlock gets ST_OK
test_maint             test_force_unlock_every_pid_waiting      every QPC PID and retry slot held by requests
                                                                behind a lock, the request ports refused: the
                                                                forced unlock completes and releases them all, and
                                                                the old owner's unlock gets ST_LOCK_ERR
test_maint             test_force_unlock_read_lock_on_fill      a forced unlock while the read-lock waits on its
                                                                fill completes before the fill and does nothing;
                                                                the read-lock then takes the lock and its unlock
                                                                gets ST_OK
test_maint             test_flush_locked_line                   flush all waits on a locked line until its unlock,
                                                                then writes it back once; after a forced unlock it
                                                                runs through, and the old owner's unlock gets
                                                                ST_LOCK_ERR
test_maint             test_writeback_all_skips_pending_fill    write back all of SRQC completes while a fill is
                                                                held for 3,000 cycles, without writing that line;
                                                                the chain then installs it dirty (a hit at
                                                                ``t+5``) and the next write back all sends it
test_maint             test_commands_in_queue_order             a range queued behind a flush keeps the FIRST and
                                                                LAST it was written with after both are rewritten,
                                                                and its write-backs start after the flush's last B
test_maint             test_flush_all_slots_poisoned            20 dirty SRQC lines, every B answered SLVERR,
                                                                flush all: it completes with HOST_ERR after 16
                                                                failed write-backs, the 16 lines read ST_POISONED
                                                                and the other 4 hit at ``t+5`` with their data,
                                                                and an invalidate of a poisoned index completes
                                                                and frees a slot that a dirty victim is then
                                                                written back through
test_maint             test_invalidate_dirty_slots_poisoned     sixteen SRQC slots poisoned by evictions, then an
                                                                invalidate of a dirty line and a range of three
                                                                more: both complete with HOST_ERR, write nothing
                                                                back and leave the lines hitting at ``t+5`` with
                                                                their data, and once a slot is freed an invalidate
                                                                writes one of them back
test_targets           test_maintenance_cycles_per_line         the figures below
test_formal_cases      test_invalidate_meets_unlock_release     an invalidate waiting on a locked line with five
                                                                waiters meets the chain the write-unlock releases
                                                                (the unlock stepped over eight cycles): waiters
                                                                ST_OK, one write-back, the next read fetches again,
                                                                and the outstanding manager's assertions on hidden
                                                                heads hold
test_coverage_gaps     test_invalidate_line_poisoned_by_ecc     a dirty line poisoned by two flips (QPC, SRQC,
                                                                MTT) answers ST_POISONED at ``t+5``, an invalidate
                                                                drops it with no write-back and completes OK, and
                                                                the next read fetches the host copy
test_coverage_gaps     test_writeback_all_double_bit_dirty      write back all over a set with a good dirty line
                                                                and one with two flips (QPC, CQC, MPT) completes
                                                                OK, sends only the good line, records
                                                                ERR_ECC_DOUBLE, and leaves the bad one answering
                                                                ST_POISONED at ``t+5`` until an invalidate
=====================  =======================================  ==================================================

The cycles per line of write back all and flush all are measured over a full
QPC (2,048 lines) with a fixed host latency of 333 cycles and no client
traffic, from the start of the MAINT_CMD write to the poll that sees the
completion. The specification gives no figure. A clean line costs a grant
and no round trip, so the clean runs must stay below five cycles per line,
the length of the pipeline. The dirty runs are reported.

Maintenance cover points
~~~~~~~~~~~~~~~~~~~~~~~~

=============================  ==============================================================
Cover point                    Bins
=============================  ==============================================================
top.maint                      cache x command kind (force unlock on QPC only), and kind x
                               whether any of its lines had requests in flight when queued
top.maint.result               kind x completion status (OK, HOST_ERR, NOT_CONFIGURED, or not
                               known because a later command completed first)
top.maint.case                 pending fill with a clean or dirty chain, locked line, poisoned
                               slot, write-back awaiting B, queue full, refused command, reset
                               while running, first cycle after reset, forced unlock with
                               waiters or of an unlocked line, random traffic
=============================  ==============================================================

Flush all with lines in flight is hit by test_flush_with_requests_in_flight,
and a forced unlock completing NOT_CONFIGURED by
test_force_unlock_unconfigured_cache.

Limits of the maintenance checks:

* A forced unlock is applied in the model when it is queued. The tests send
  no request to the line between the write and the completion except those
  the unlock is meant to release, because an owner's request in that window
  could fall on either side.
* In the random mix with locks, the driver takes a held lock away only
  while its owner has nothing of that line in flight, and the owner then
  sends nothing to the line until the command has completed. Other clients
  go on using the line. A forced unlock of a line nobody holds is queued
  only while no read-lock of the line is in flight, and none is sent until
  it completes. The random mixes check the completion status only without
  host errors.
* The driver must not invalidate a QPC line, or flush QPC, while a QP that
  can lock the line is still sending (Interface, Maintenance, and Protocol
  models, rule 7). Before an invalidate of a lock line, and before a flush
  of QPC, the random mix keeps the lock clients off the lines and
  waits until no lock is held or asked for there, forcing most of the held
  ones open. So no invalidate or flush meets a lock in that mix, and write
  back all is the one command that does.
* Write back all is checked on the host only for lines that had no request
  in flight when it was queued.
* Flush all drops a poisoned line that is still in the cache but not the
  poisoned write-back slot of a line that was evicted (Interface,
  Maintenance). The model does not know which of the two a poisoned line is,
  so after a flush it accepts a poisoned answer or the host copy for such a
  line. Invalidate index and range must drop it.
* A write-back of a line that fails while an invalidate or flush covering
  the line is still running may come before or after the command reaches
  the line, so the model then accepts a poisoned answer or the host copy
  for later requests to it, as the Interface allows for requests granted
  between a command's queueing and its completion (Maintenance).
  test_random_mix_forced_unlocks_errors found this gap in the model: an MTT
  request granted after the B error was expected at t+5 with ST_POISONED,
  while the running invalidate range had already dropped the line.

Way partitioning
----------------

Every client request, write-unlock and translation request carries a
function, and the doorbell port drives ``db_func_i``. Tests that do not name
one send function 0, whose masks stay at all ways, so they see the cache of
release 1.0. A test changes masks through ``set_way_masks`` of
dv/tb/scenarios.py, which writes WAY_MASK, samples the mask shapes and tells
the model that the cache has a split mask. The register offsets of WAY_MASK
and FUNC_HIT are taken from the Registers document into dv/tb/registers.py,
not from the C header.

Which way a miss takes is internal, so the tests see the masks only through
what stays resident (hits at ``t+5``), what is written back (each test
dirties the lines whose eviction it wants to see) and when host reads are
issued. After reset every way is invalid and a miss takes the lowest invalid
way of its mask, so a test that fills an empty set one line at a time knows
which way holds which line.

The model changes in two places:

* The per-function hit counters are checked in ``check_counters``, so at
  the end of every test that checks counters. For each function the count
  lies between the requests of that function answered ST_OK at exactly
  ``t+5`` and that number plus its other ST_OK and ST_LOCK_ERR answers and
  the walk reads of its translations (one MPT and two MTT reads each). The
  64 counters of a cache must add up to its hit counter. A written counter
  is followed from the value written and the test's own count at that time.
* Once a mask of a cache has left out a way, the eviction counter's upper
  bound is the number of misses, since a miss of a one-way mask evicts while
  the other ways are still invalid.

MTT lines of neighbouring sets and one tag are neighbouring lines, and the
next-line prefetcher may fetch the third after two of them were read, so the
MTT sets of a directed test are kept at least three apart.

Way partitioning tests
~~~~~~~~~~~~~~~~~~~~~~

=====================  ======================================  ============================================================
Module                 Test                                    What it checks
=====================  ======================================  ============================================================
test_partition         test_partition_isolation                function B's dirty lines in ways 2 and 3 of three sets
                                                               (mask 0xC) while function A streams eight lines into each
                                                               set with mask 0x3, then into two sets with mask 0x1: A's
                                                               own dirty lines are written back, and B's lines hit at
                                                               ``t+5`` with no host read or write-back, on every cache
test_partition         test_partition_func_hit_counters        hits of functions 0, 5, 17 and 63 on every cache, a
                                                               read-lock, owner write and write-unlock of three
                                                               functions, and translations whose walks hit: each
                                                               counter equals the hand count, a written counter counts
                                                               on from the value written and wraps
test_partition         test_partition_mask_change              narrowing to way 0 leaves the other lines hitting and later
                                                               misses write back only way 0's line; with mask 0x1 the
                                                               reads of one set go to the host one after the other;
                                                               widening with three misses parked lets them read at once
                                                               after way 0's fill; widening with a miss in the retry queue
                                                               (every CQC PID in use) lets it read before way 0's fill
                                                               ends; narrowing after four misses claimed the four ways
                                                               leaves all four lines resident
test_partition         test_partition_mask_two_cycles          a miss granted two or three cycles after the access phase
                                                               of a WAY_MASK write evicts the way of the new mask, three
                                                               mask changes on every cache
test_partition         test_partition_refused_cycles_short     case p1, short: refused cycles of QPC at one request per
                                                               cycle with two functions, two-two and one-three splits
test_partition         test_partition_lock_fallback            case p2
test_partition         test_partition_poisoned_way_fallback    case p3, on MPT and QPC
test_partition         test_partition_shared_way_wait          case p4, three rounds
test_partition         test_partition_writeback_all_one_way    case p5
test_partition         test_partition_registers                reset values of the 64 masks and 320 counters, distinct
                                                               values written and read back (reserved bits of WAY_MASK
                                                               ignored), every write with one zero field and one with all
                                                               fields zero answered PSLVERR and changing nothing, every
                                                               word of the reserved ranges answered PSLVERR and read as
                                                               zero, ID 0x5342_0101, and the reset values again after a
                                                               reset
test_partition         test_partition_random_mix               the random mix over 24 lines per cache with six functions
                                                               on masks of one to four ways, four mask changes while it
                                                               runs, every check of the random mixes
test_partition_review  test_review_q1_two_closes               case q1
test_partition_review  test_review_q2_park_at_close            case q2, the miss's S3 from two cycles before the close to
                                                               two after, one set each
test_partition_review  test_review_q3_holder_without_slot      case q3
test_partition_review  test_review_q5_young_held_way           case q5, C's hit one and two grants ahead of A's woken
                                                               grant
test_partition_review  test_review_q7_held_way_locked          case q7, the read-lock one and two grants ahead of A's
                                                               woken grant
test_partition_review  test_review_q8_failed_close_dirty_way   case q8, the miss of mask 0x3 granted from two cycles
                                                               before the close to one after, one set each
test_partition_review  test_review_q9_failed_close_wakes       case q9
test_partition_review  test_claimed_way_pid_drain              case q4: CQC function 1 on mask 0x1, every PID on a held
                                                               read, a miss claims way 0 of set 200, then the reads are
                                                               let go one a cycle while 72 misses to the set come one a
                                                               cycle
test_partition_review  test_claims_pass_merge_head             every CQC PID held, a claim heads the retry queue, a merge
                                                               with no PID and two claims behind it, held reads return
                                                               PIDs one at a time: each binds the next claim, past the
                                                               merge once it heads the queue, a later miss may not claim
                                                               and replays after the merge, and the merge replays only
                                                               once two PIDs are free
test_partition_review  test_claim_past_slot_wait_head          every CQC slot poisoned and a miss waiting for one at the
                                                               head, then q4's claim and a stream of misses to its set:
                                                               the claim binds and is answered before the invalidate
test_partition_review  test_prefetch_leaves_last_pid           PID_RESERVE 0 and one QPC PID free: a doorbell prefetch
                                                               is dropped, and a client miss claims and binds the PID
test_counters          test_error_record_sources_of_one_cache  one read, on QPC, MTT and CQC, and then the scrubber on
                                                               SRQC, finds a single-bit error in the tag of way 1 and one
                                                               in its own line in way 0: the record holds the tag error
                                                               (the set number) with OVERFLOW set
test_x_start           test_outputs_known_after_reset          also the 64 masks and 320 counters out of a start from X
=====================  ======================================  ============================================================

Review cases p1 to p5
~~~~~~~~~~~~~~~~~~~~~

=====  ==================================================================  ======================================
Case   Stimulus and expected outcome                                       Test
=====  ==================================================================  ======================================
p1     QPC at one request per cycle, 15% misses, host latency 333 cycles,  test_partition_refused_cycles_short
       two functions sharing the load on two-two and one-three splits.     (600 requests per split, figures
       The refused cycles are reported, since the Interface sets no        only)
       target for split masks
p2     Function F has way 0 only. Its line there is read-locked by         test_partition_lock_fallback
       client 0 while client 1's read-lock waits, then handed over. Six
       misses of F to the set are answered while client 0 holds the
       lock, four more around the hand-over and two while client 1 holds
       it (the fallback)
p3     Function F has way 0 only. Write back all of its dirty line there   test_partition_poisoned_way_fallback
       gets SLVERR, so the line stays poisoned in way 0 (ST_POISONED at
       ``t+5``). Five misses of F to the set are answered ST_OK, then an
       invalidate drops the line
p4     Functions A and C share way 0 of a QPC set. C streams 14 misses     test_partition_shared_way_wait
       with up to four outstanding, and A's miss parks among them. A's
       miss must get its read within as many closes of way 0 as QPC has
       PIDs, and every miss is answered
p5     Function F has way 0 only, another function ways 1 to 3. Write      test_partition_writeback_all_one_way
       back all sends F's dirty line with its B held, a client write
       makes the line dirty again, and four writes of F miss into the
       set. They are answered while the B is held, at most one
       write-back of the line is ever in flight, and after the B the
       line is written back again with its latest data
=====  ==================================================================  ======================================

Each test checks that it reached its case before it judges the outcome: p2
that the lock is still held when F's misses are answered and that six host
reads were made for them, p3 that the line answers ST_POISONED at ``t+5``
before and after F's misses, p4 that at least one of C's fills closed while
A's miss waited, and p5 that exactly one write-back of the line is in flight
after F's misses. test_partition_mask_change checks that only one read of
the set is in flight before it widens the mask, and that all 32 CQC PIDs
hold reads before the retried and the claimed misses are granted.
test_partition_mask_two_cycles dates the access phase from the APB signals
in the testbench's own cycle count and requires the miss's grant at exactly
two or three cycles after it.

Limits of these tests:

* The bound of p4 is the Interface's: as many closes as the cache has PIDs
  (64 for QPC). The test logs how many closes A's miss waited and the most
  misses waiting on the set beside it (granted, not yet read, A included).
  At seed 1 on the integration RTL it waited 4, 2 and 4 closes with at most
  five waiting, but only the Interface's bound is checked.
* The p1 figures are from 600 requests per split, and both were 0 refused
  cycles at seed 1. The misses go to fresh lines spread one per set over
  sets 64 to 511, so they seldom meet in a set and the split masks cost
  them little. The runs at length belong in test_targets_long and are not
  written yet.
* Whether a read's tag error and its data error reach the error record in
  the same cycle cannot be seen at the ports. The Architecture (Counters)
  delays a request's tag error by two cycles so that it arrives with the
  data errors of its S5, and test_error_record_sources_of_one_cache relies
  on that: were the data error recorded first in time, the Interface would
  allow the record to name it.
* The random mix uses fewer lines per cache than the cache has PIDs, so no
  miss ever claims a way. Misses parked on a claimed way with every PID
  taken are driven only by the directed tests of case q4 above.
* The cover bin for the held way is sampled when A's miss in p4 waited for a
  close of C's line. The ports do not show that the hold, rather than the
  wake-up order, gave A the way.
* The per-function hit count of a response that is not at ``t+5`` is only
  bounded, and the sum over functions ties the bounds together. Exact
  per-function counts are checked by hand in
  test_partition_func_hit_counters only.

Review cases q1 to q9
~~~~~~~~~~~~~~~~~~~~~

These cases come from a review of the way partitioning specification, after
which the Interface (Way partitioning, Wake-ups and the held way, Freedom
from deadlock) was changed. Each test is directed and short. It holds the
host read of a line back and then lets its R beats start in a chosen cycle,
so a close comes at a known cycle and the other requests are placed around
it. The offsets from the close are measured in the same test on a set of its
own, because the delay from the last R beat to the close is internal.
Every case uses function masks on CQC, except q7, which needs a QPC
read-lock. The watchdog, the tests' own cycle limits and the model are the
checks for "answered", and every test ends with the final check.

Which case a test reached is internal, so each test reads the wait queue
(``sb_mshr_wait``) and the way state (``sb_way_state``) of the engine every
cycle through a read-only side port and requires the event below. The
expected outcomes come from the Interface and the model, never from those
signals.

=====  ===========================================================  ==========================================
Case   Stimulus and expected outcome                                Reached when
=====  ===========================================================  ==========================================
q1     Ways 0 and 1 of a set are fill-pending for a function with   the last R beats are one cycle apart, the
       mask 0x3, and a third miss of it is parked on both. The two  two closes are one cycle apart, the first
       fills end one cycle apart. Misses of a function with mask    gives a hold, and at the second the parked
       0x1 follow, one right after the closes and one after the     miss already holds a way (so the second
       parked miss is answered. All are answered ST_OK              close gives none, as the Interface says)
q2     Way 0 of a set is fill-pending, and one miss of mask 0x1 to  the miss parks in the cycle of the close,
       another line of it is placed with its S3 at the close, with  in at least one of the five sets
       no other waiter and no later traffic. It is answered
q3     Every CQC write-back slot is poisoned by a failed B. Way 0   16 failed B responses, both misses parked
       of a set is fill-pending for C, and misses of A and then C,  before the release, and the clean close
       both mask 0x1, park on it. The fill closes clean. Both       gives a hold
       misses are answered with no driver invalidate
q5     A and C on mask 0x1. A's miss is parked on C's fill of way   A parks again keeping its hold at its S3
       0. C hits its new line one or two grants before A's woken    (in at least one of the two sets)
       grant, and C's next miss is granted right after it. A's
       line is read and filled before C's next line is read, A is
       answered first, and C's first line is read from the host
       again, so A took way 0
q7     As q5 on QPC, with a read-lock of C's new line (a hit at     the holder's S3 sees its held way LOCKED
       ``t+5``) one or two grants before A's woken grant, and ways  (in at least one of the two sets)
       1 to 3 invalid. A is answered while the lock is held, and
       afterwards A's line and the locked line both hit, so A took
       the fallback. The unlock ends each set
q8     Way 0 of a set is fill-pending for C with P parked on it,    a miss that is not the holder reaches S3
       and way 1 is dirty from a write of X (mask 0x3). The fill    with way 0 invalid and held and way 1
       fails with SLVERR, and a read miss of X is granted from two  dirty (in at least one of the four sets)
       cycles before the close to one after, one set each. C gets
       ST_HOST_ERR, P and X ST_OK, the final check finds the
       model's data at the host, and no assertion fires. The
       condition of the cover point ``c_dirty_victim_not_read``
       must never hold
q9     Way 0 of a set is fill-pending for C and A's miss (mask      the failed close gives a hold
       0x1) is parked on it. The fill fails with SLVERR and
       nothing else touches the set. C gets ST_HOST_ERR, and A is
       answered ST_OK from a host read that starts after the
       failed fill
=====  ===========================================================  ==========================================

Limits of these tests:

* q3 does not reach the path of the review, in which the miss that gets the
  hold had already parked again for want of a write-back slot. That needs
  way 0 to go from dirty to fill-pending again with every slot poisoned and
  no invalidate, and we found no stimulus that does it. Every wake-up of
  the miss, the close's hold included, also ends its wait for a slot in the
  RTL. The test logs how many parked misses waited for a slot at the close
  (none at seed 1).
* In q5 the hit two grants ahead (at S5 during A's S3) did not make the way
  young at seed 1, only the hit one grant ahead did. The test requires one
  of the two.
* q4 is driven in one stimulus per test, at one seed. The binds, the
  merge's replay and the free PID count are read from the engine by a side
  port (ClaimProbe) and judged against the cycles in which the held reads
  were let go. The answers, and the host reads of the prefetch, are judged
  at the ports. q6 (the bound over several sets) and q10 to q13 are not
  covered by these tests.

Way partitioning cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============================  ==============================================================
Cover point                    Bins
=============================  ==============================================================
top.partition.mask_ways        ways in a mask written, 1 to 4, and the cache
top.partition.case             fallback past a lock, a poisoned line and a write-back awaiting
                               B, held way used, mask widened with misses parked and with a
                               miss in the retry queue, mask narrowed with claimed misses and
                               with lines outside it, new mask two cycles after the write,
                               mask changed under random traffic
=============================  ==============================================================

Known issues
------------

A test that fails for a known reason is added to dv/tests/known_issues.txt
with its reason, runs in a simulation of its own, and is listed here. A
failed RTL assertion fails that simulation but no test in its results file,
so ``make known-issues`` prints the run's outcome beside a test that passed
there. This test fails on the released RTL:

============================================  ==============================================
Test                                          What goes wrong
============================================  ==============================================
test_qpc_one_bank_writes                      requests are refused from stream cycle 546
============================================  ==============================================

Known weaknesses of the testbench:

* In random tests a request that wrongly joins a failed chain is caught only
  when it was granted more than two cycles after the previous entry's
  response (Failed chains). The directed error tests use the strict rule.
* The order of one fill chain's responses to one client is checked only in
  test_chain_release_bound. The order of the responses released by a
  write-unlock is checked in every test.
* The release bound behind a write-unlock is checked only in
  test_release_after_unlock_bound and test_lock_unlock_with_waiters, where
  the engine is idle. A read-lock that takes the lock in a walk has no bound
  at all (Locks, above).
* Requests of a lock owner granted before its read-lock's response are held
  to the five-cycle minimum only, because a walk may still serve them.
* No random test client abandons a lock. The random mix with locks forces
  locks open while their owners wait, but the owner would have unlocked in
  the end. The forced unlock that recovers a lock held for good is tested
  in directed tests only (test_force_unlock_with_waiters,
  test_force_unlock_every_pid_waiting, test_model_inv_locked).
* Hit latency is checked exactly where the test knows a request hits (lines
  kept resident in sets no miss touches) and for every early status.
  Elsewhere only the five-cycle minimum is checked.
* The throughput figures depend on the share of writes, which the
  specification leaves open.
* A double-bit error met by a replay from the retry queue
  (model_dbe_replay) has no test.
* Write back all meeting a line whose earlier write-back still awaits B is
  neither tested nor excluded from coverage (Cover points, above).
