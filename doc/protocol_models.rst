Protocol models
===============

The ordering and ownership rules of the cache engine are checked on two small
Murphi models. The message model follows requests, chains, locks, write-backs
and AXI messages one step at a time. The pipeline model follows grant and S1
to S5 cycle by cycle, with the tables that S3 consults. Both are checked
exhaustively by Rumur at the smallest sizes at which requests collide.
``make model`` builds and runs them (``dv/murphi``). It is not part of CI.

Each model carries a reference order next to the design tables. A request
takes its place in the reference order at its grant, except that a request
from another client to a locked line waits in a per-line deferred list until
the unlock, as the interface specification defines. A request of another
client to a locked line whose write-back has failed is the exception to the
exception. It is answered ST_POISONED at ``t+5`` and changes nothing, so the
reference order takes it as done at its grant and it may leave ahead of the
deferred requests. A request that waits in the retry queue when its line is
lost (a failed B, or a double-bit error in the dirty line) is answered
ST_POISONED at its replay, so the reference order likewise takes it as done
then, even if it was deferred behind another client's lock. Reads record
their expected value when they take effect there, and the client checks
each response against it. A response with an
error status is accepted only for a line on which the host returned an error
or a double-bit error was injected.

Message model
-------------

``cache_msg.m`` has two clients, two lines in one set of two ways, three PIDs
(one of them reserved from prefetches), two write-back slots, one retry slot,
and two tags per client. Clients issue read, write, read-lock, write-unlock
(on its own lane) and prefetch. The driver issues one invalidate or one
write-back-all (two in ``msg_maint``), and also drops a poisoned line and
forces the unlock of an abandoned lock whenever those arise. It never
invalidates a line that a client has locked or is about to lock, except
that it frees a poisoned slot while a read-lock of the line waits in the
retry queue (rule 22). A miss to a
line outside the model may take an evictable way once, so that dirty lines
are evicted.

Each grant is resolved at once, in the S3 order of the specification. The
tables are the way states, the MSHR entries (CAM fields, head, tail, next),
the release engine with its held read-lock answer, the retry queue with its
owner flags, the set wait queue, the write-back slots, the unlock stage and
the lock table. A fetch is a message in flight for its PID. Its R response
samples host memory when it arrives, and a write-back is applied to host memory
at any time before its B response, so a read can overtake a write to the same
line. R and B may each carry SLVERR once. The retry head replays when a PID
is free, and waits for a free write-back slot only when S3 sent it back for
want of one, as the RTL does (Design review, row 14). A message that its receiver does not
expect (an R for a PID that is not fetching, a second response for a tag, an
install into a way held by another line) is an assertion failure.

The lock rules follow the RTL as built. A read-lock that takes the lock in a
walk is answered at the close, and later if its client still has owner
entries in the retry queue. An owner entry is a read or write of a client to
the line its lock-table record names, pushed to the retry queue (the record
is set at the read-lock's first S3). Once the lock is held, the oldest owner
entry of that client leaves from anywhere in the queue with no PID, and the
head does not replay while it is such an entry. An owner request that reaches
S3 while owner entries of its client wait joins them. The walk takes no other
lock while a held answer waits. The unlock lane is granted only with room in
the unlock stage and with no owner entry of its client queued, and the
client's request port is not granted while its unlock lane is full (the lane
goes first when it can be granted, and holds the port when it cannot). A
write-unlock with a chain behind its lock passes the line through the stage,
which the model sizes at one entry, below the RTL's two, so that the room
check binds. A request to a line whose write-back slot is poisoned is
answered ST_POISONED right after the lock steps, ahead of the retry-queue and
CAM matches, and the model checks that every such request is answered at its
S3 (the fixed latency that the interface gives for an already poisoned line).
This includes another client's request to a line that its owner holds
locked. The requests that were already waiting behind that lock when the B
failed are answered ST_POISONED when the unlock releases them, and the
reference order marks them at the B so that the client checks the status.
The walk then installs the unlock's line as it stood, with none of their
writes.

The maintenance steps follow the interface's Maintenance section. A
maintenance request needs no retry slot, never enters the retry queue and
does not compare it. A line it cannot finish yet is answered "again" and
offered once more from a register of its own. Write-back-all writes back
every dirty line, locked lines included, and a locked line stays locked. It
skips fill-pending lines and lines whose write-back failed while they stayed
cached, and waits on a line whose earlier write-back still awaits B. An
invalidate that meets a fill-pending chain hides it from the CAM, and the
chain's waiters are served from the fill without installing the line, or
the line is written back if the chain dirtied it. A new chain for the line
waits to fetch until the old chain has closed and its write-back has had its
B. An invalidate of a dirty line whose write-back still awaits B is offered
again until the B, so two write-backs of one line are never in flight. A
write-back that an invalidate caused never serves a read from the buffer. An
invalidate of a poisoned line frees the slot, drops the cached copy without
a write-back, and makes the host copy current again. The reference order
takes that effect when the slot is freed, which can be after the grant.

A double-bit data error can be injected once, and is found either by the
next client hit on a clean or dirty way or by the scrubber. On a clean line
the way is dropped, the request that found the error goes to the retry queue,
and its replay refetches the line and answers ST_OK. On a dirty line the way
becomes poisoned. It is never evicted or written back, every request to the
line is answered ST_POISONED at its S3 (a read-lock that finds the error
takes no lock), and the driver's invalidate drops it.

With ``SERIAL_MAINT`` the driver's commands run one at a time, as in the
maintenance engine, so a command is granted only once the one before it has
completed. Only ``msg_poison`` and ``msg_poison_ecc`` set it. The other runs
let a command start while the one before it is still running, which covers
every order of the serial engine for the data and order checks but can hide
a hang of the serial engine. ``msg_maint`` needs the overlap: with commands
in series, an invalidate never meets the B of a write-back-all, so
``FIX_INV_WAITS_B`` would guard nothing there.

With every write-back slot poisoned, a maintenance line that needs a
write-back is left cached and dirty, and the command completes. For
example, line 0 is evicted dirty and its B fails, so the model's only slot
is poisoned, and write-back-all then meets dirty line 1. Without the rule it
waits for a slot, and the invalidate of line 0 that would free one waits
behind it. The same holds for an invalidate of a dirty line, and for the
dirty line that an invalidated chain closed into. That line becomes an
ordinary dirty line, and the chain opened by the requests after the
invalidate takes it as its fill, since in the RTL those requests wait in the
retry queue and then hit it. The completion status (HOST_ERR) is not
modelled.

An invalidate that frees a poisoned slot, or drops a line poisoned in its
way, marks every request of the line in the retry queue. A marked replay is
answered ST_POISONED after the owner check, whatever the slot state then,
because the request was granted before the invalidate. Without the mark the
replay misses and fetches the host copy, which is older than the lost data.
A miss parked in the set wait queue is marked at the B already (rule 4).

Pipeline model
--------------

``cache_pipe.m`` has two clients with two tags each, two lines in one set of
two ways, two PIDs, two retry slots, one write-back slot and a two-entry data
write queue. One rule is one clock. Per-way state lives in flops and is read
at S3 as it stands. Tags are read from RAM at S1 and the tag writes of S4 and
S5 are forwarded at S3. The MSHR CAM, write-back slot and retry queue are
compared at S3 against their current contents. Grant order is wake-up,
replay, then a client. The RTL takes the replay ahead of the wake-up, which
makes no difference here because this model never parks a miss (below). A
client request is granted only with a free retry slot for each client
request in S1 to S5 plus one. Replays and wake-ups are not counted, because
neither takes a new slot. Both grant checks use the counts registered at the
start of the cycle. The release engine serves one entry per cycle and
installs at the tail, and an append that lands on the tail in that cycle
keeps the walk going.

Each way is its own bank here. S2 picks the banks that S3 reads, as in the
Architecture (RAMs, Bank reads). It looks at the way states registered at the
start of its cycle, with the install of that cycle counted, at the S4 tag
register, and at the write queue as it will be after the edge. It reads the
bank of a way that matches and, unless a hit or a free way is certain, the
bank of every dirty way. With a request at S3 (always in the same set here)
nothing is certain. A way whose line is in the queue is not read, and the
queue holds that line for the next cycle. Nor is a way whose line a write at
S4 will certainly queue at S5, that is a write that is not a refetch
candidate. At S4 the line comes from S5 when the request ahead hit the same
way, else from the queue when S2 held it or S5 queued it during S3, else
from the bank that S2 picked. A hit or dirty victim whose line is in none of
these is an assertion failure, which is the model's form of
``a_line_at_hand`` and ``a_victim_line_at_hand``.

The queue drains its oldest entry, at most one a cycle. The drain is chosen a
cycle ahead and registered. Only an entry that was already in the queue's
RAM in that cycle qualifies (one cycle after an S5 write, two after an
install), and only if S2 neither holds it nor picked its bank for the next
cycle. A bank read at S3 and a drain into the same bank in one cycle is an
assertion failure. An install needs room beyond the queued writes and the
writes in S1 to S5, and the release engine waits at the tail of a walk
until it has it.

A double-bit error is placed once per run, in the bank of a clean way, when
a hit reads that bank at S3 and will take its line from it. Every later read
of the same bank word finds it until a drain overwrites the word. S3 marks
refetch candidates as the Architecture does (ECC): a hit that reads a clean
way's bank, a hit right behind a candidate at S4 on the same way, and a hit
that reads the bank of a way whose hit at S5 is a candidate. The error
travels with a line taken from S5. At S5 a candidate with the error gives no
response and queues nothing. It drops its way if the way is still clean or
dirty and S3 did not write it in that cycle, and it is pushed into the retry
queue ahead of the S3 pushes of that cycle and the one before. A replayed
candidate keeps its place at the head instead. A miss whose victim is a
dirty way with a candidate on it at S4 or S5 goes to the retry queue (a
woken head parks again). The model has no poisoning, so an error on a line
that is not a candidate's (a dirty hit or a dirty victim) is an assertion
failure.

The retry queue counts a push for its lookup and for the slot check at
once, but the head replays only once its payload is in, three cycles after
an S3 push and two after an S5 push. A replay resolves at S3, or at S5 if it
is a candidate, and the resolve takes effect one cycle later, so the next
replay is granted two cycles after the last one's S3 at the earliest. The
lookup leaves out a head that is leaving and a replayed candidate at S4 or
S5.

The victim is the lowest invalid way, else any way that is not pending (the
model keeps no PLRU bits). At reset way 0 holds a line that no client
requests, so that misses still evict at this size. The model is checked in
three configurations:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Run
     - Configuration
   * - pipe
     - as above
   * - pipe_r1
     - one PID and one retry slot, the size at which the retry-slot count of
       Design review row 11 matters within four requests
   * - pipe_warm
     - line 0 clean in way 0 and the outside line in way 1 at reset, three
       retry slots and three requests

The order of pushes from S5 (Design review row 43) matters only with a write
and a later request of the line behind a refetching hit, all three in S1 to
S5 at once. The slot check allows that only with three slots, and the warm
start lets three requests reach it.

What the models leave out
-------------------------

The message model leaves out the pipeline timing, credits and response FIFOs,
byte masks (a write replaces the line), flush-all (it is write-back-all
followed by invalidates), range invalidates (a run of single invalidates) and
the translation unit. Of the ECC rules it has the double-bit data error only.
A single-bit error changes no state, tag errors are not modelled, and neither
is a double-bit error in a locked line, in a line that write-back-all or an
invalidate reads, or in a dirty victim. Data values are 0 and 1. Each write
stores the opposite of the latest value in grant order, so a stale or lost
write shows in a later read.

The message model is cut into configurations so that every run stays under
five minutes on the shared machine. Every run has two clients, two lines in
one set of two ways and two write-back slots, and three PIDs, one retry slot
and two tags per client unless the table says otherwise. The driver's
recovery commands and the write-unlocks come on top of the client requests.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Run
     - Requests and events
     - Left out
   * - msg_cap
     - three requests with prefetches, one driver command, one foreign
       eviction
     - host errors, abandoned lock, double-bit errors
   * - msg_die
     - three requests, one driver command, one abandoned lock and its forced
       unlock
     - prefetches, foreign eviction, host errors, double-bit errors
   * - msg_rerr
     - three requests, one driver command, one SLVERR on R
     - prefetches, foreign eviction, abandoned lock, B errors, double-bit
       errors
   * - msg_berr
     - three requests, one driver command, one SLVERR on B
     - prefetches, foreign eviction, abandoned lock, R errors, double-bit
       errors
   * - msg_ecc
     - two requests, one driver command, one double-bit error, one foreign
       eviction
     - prefetches, host errors, abandoned lock, a third request
   * - msg_maint
     - two requests, two driver commands
     - prefetches, foreign eviction, abandoned lock, host and double-bit
       errors, a third request
   * - msg_own
     - three requests with prefetches, one driver command, one PID, two
       retry slots, three tags per client
     - foreign eviction, abandoned lock, host and double-bit errors

Each client takes every response in the step that sends it, and the checks of
the reference order are made there. The model has no credits or response
FIFOs, so a client that takes a response later only issues its next request
later, which the model also explores. Splitting the runs loses the runs that
combine those events. No run has a forced unlock together with a capacity
eviction, or an R error together with a B error, and no run combines a host
error with a forced unlock, with capacity eviction, with a double-bit error or
with owner entries. Prefetches are left in ``msg_cap`` and ``msg_own`` only,
so rule 17 is checked without host errors and without maintenance runs of two
commands. The double-bit error and the second driver command come with two
client requests only, so a double-bit error never meets a third request behind
its replay, and an invalidate waiting for a B never has another client's
request queued behind it. No run has a lock with two waiters behind it
followed by the unlock.

Some of the lock rules are not reached at these sizes. The unlock stage
never holds two unlocks, because that needs two locks with waiters, which is
five requests, so the stage-room check is modelled but never refuses a
grant. The walk's refusal to take a second lock while a held answer waits
needs a second chain with a read-lock ready in that time, which one PID does
not allow, so it too is modelled but not exercised. An owner entry that
becomes an ordinary entry because its read-lock failed is modelled but not
reached, because ``msg_own`` has no host errors. No run combines a poisoned
slot with the retry queue, so the poisoned step is checked against CAM
matches only, not against retry-queue matches.

The pipeline model has reads and writes only. Locks, invalidates, prefetches
and host errors are in the message model, and the lock table is not compared
in this model. With two lines and two ways a miss always finds a victim, so the
set wait queue is present but never used here, and wake-ups are checked in the
message model. Response-port conflicts and credits are left out, so a released
response is taken by its client at once.

Of the bank and data-error rules, the pipeline model leaves out the scrubber,
poisoning (a double-bit error in a dirty line or a dirty victim, and the
poisoned slot of Design review row 47), the read-lock cases of rows 48 to 50,
and the retry queue's payload slots (row 44). The write queue keeps a second
write to a queued line as a second entry, where the RTL merges it, and S4
takes the newest. It drains one line a cycle, where the RTL has two RAMs
that may drain two, and it never takes or asks for an idle cycle. An error
is placed only where a hit reads the bank, so a word that goes bad with no
reader is not modelled. ``pipe`` never has three client requests in S1 to S5
(its two retry slots allow two), ``pipe_warm`` has no cold start and no
fourth request, and ``pipe_r1`` has one client request in the pipeline at a
time.

A miss that finds no PID that S3 may take but has its way claims the way
and waits in the retry queue for a PID, which it binds without a second
pipeline pass (Design review, row f), and the pool's last free PID is kept
for these binds (Architecture, Claims and the kept PID). This is not in the
models. It is tested at the top level by the tests that the Design review
names for that row. The pipeline model replays the retry head only with its
one write-back slot free, where the RTL and the message model wait for a
slot only when S3 sent the head back for want of one (Design review, row
14). The pipeline model has no poisoned slots, so the difference matters
only for when a replay can start.

The maintenance steps differ from the RTL in how a request waits, not in what
it sees. Requests granted after an invalidate that met a
fill-pending chain wait in the retry queue in the RTL until the hidden chain
has closed and its line has been written back, where the model opens their
new chain at once and holds only its fetch. An invalidate that meets an
open chain marks it and completes at the chain's close, where the RTL offers
the line again. The Interface also lets a command with every slot poisoned
leave a line whose fetch, parked miss or claim it would wait for. The model
has no such rule, and ``msg_poison`` finds no hang without it at its sizes.
A dirty line in which a request
finds a double-bit error is marked poisoned in its way in both. The RTL also
keeps a dirty victim with a double-bit error in a poisoned write-back slot,
which the model leaves out. Both answer every request to such a line
ST_POISONED at ``t+5``.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 18 50 12 12

   * - Property
     - Check
     - Message
     - Pipeline
   * - Ownership
     - At most one locked way per line, the lock table and the locked ways
       agree, a lock held in the cache is held in the reference order, and no
       response to another client's request leaves before the reference order
       lets it
     - yes
     - no locks
   * - Data
     - Every read answered OK returns the reference value. When all work is
       done, each line's value (cache, else host) equals the reference, and a
       clean line always equals host memory unless a write-back of it is open.
       In the message model a request that waits behind a lock or in the
       retry queue when its line is lost is answered ST_POISONED.
       In the pipeline model S4 always has the line that a hit or dirty
       victim names, no bank is read and drained in one cycle, a double-bit
       error reaches S5 only with a refetch candidate, and when all work is
       done no cached line keeps an error
     - yes
     - yes
   * - Order
     - At most one host read in flight per line, no fetch is in flight while
       a write-back of its line is open, and (message model) at most one
       write-back of a line is in flight
     - yes
     - yes
   * - Deadlock
     - A response only for an outstanding tag and never two, and no state with
       work pending is stuck or can only repeat itself (Rumur's stuttering
       deadlock check)
     - yes
     - yes

Each run has a bounded number of requests, so a run that cannot finish its
work ends in a state where nothing moves, and the deadlock check reports it.
A livelock that cycles through several states is not caught this way. Rumur's
``liveness`` check would catch it, but it proves about a thousand states a
second, far too slow for millions of states, so it is not used. The one such
cycle the pipeline can enter, a retry head that replays and is held again and
again, is caught by a bound: every held replay needs another request to take
the PID it saw free, so more than five holds in a row is an error.

The review rows are those of the Design review document. Every reviewed case
has a ``cover`` in the model that reached it, and Rumur fails a run whose
cover is never hit. A cover for events or sizes that a run leaves out (a host
error in ``msg_cap``, for example) is written to hold in every state of that
run, so a run's "every cover hit" speaks only for what it includes. Each fix
is a constant in the model. ``make faults`` switches the fixes off one at a
time and expects each run to fail.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Case
     - Run and constant
     - Failure with the fix off
   * - Review row 1, unlock behind its own waiter
     - msg_cap, ``FIX_LOCK_FIRST``
     - the write-unlock is appended behind the waiter while the line stays
       locked, so the cache holds a lock the reference order has released
   * - Review row 7, new chain after an invalidate
     - msg_cap, ``FIX_NEW_CHAIN_WAITS``
     - two host reads of one line in flight
   * - Review row 8, unlock walk and an eviction
     - msg_cap, ``FIX_PEND_UNTIL_CLOSE``
     - the walk's install finds its way evicted (reported as a read of the
       evicted way's undefined line in the install check)
   * - Review row 9, S1 compares
     - pipe, ``FIX_S3_COMPARE``
     - two host reads of one line in flight
   * - Review row 10, replay matches a younger entry
     - pipe, ``FIX_REPLAY_OLDER``
     - the retry head replays without progress
   * - Review row 10, woken head meets its own entry
     - msg_cap, ``FIX_WAKE_OWN_ENTRY``
     - deadlock
   * - Review row 11, retry slots for S5
     - pipe_r1, ``FIX_RETRY_S5``
     - retry queue overflow: a read granted while a refetching hit is at S5
       meets the hit's entry at S3 and finds the only slot taken
   * - Review row 42, drop of a way taken since
     - pipe, ``FIX_DROP_USABLE``
     - the drop clears a way that a miss took one cycle after the hit, the
       hit's replay takes that way for its own line, and the miss's fill is
       installed into a way that names the other line. Depending on the
       search order the miss's write is then lost, or a fetch goes out while
       a write-back of its line is open
   * - Review row 43, order of pushes from S5
     - pipe_warm, ``FIX_LATE_PUSH_SLOT``
     - a request one or two behind a refetching read is pushed from S5
       behind a later write of the line, which met the read's entry at S3.
       The later write is applied first, so an earlier write is lost or an
       earlier read returns the later write's data (see Run results for how
       this run was checked)
   * - Review row 45, install in the cycle of the pick
     - pipe, ``FIX_PICK_SEES_INSTALL``
     - a read at S2 in the cycle of an install into the other way picks no
       bank for it, then misses and takes that way as a dirty victim whose
       line is not at hand at S4
   * - Review row 46, queue probed as after the edge
     - pipe, ``FIX_PROBE_AFTER_EDGE``
     - S2 does not find the line installed in its own cycle and reads the
       bank for a dirty victim, which holds an older word (in the trace a
       word never written, reported as a read of an undefined value)
   * - Review row 51, drain of a held line
     - pipe, ``FIX_DRAIN_HOLD``
     - the queue drains a line that S2 held, in the cycle in which S3 reads
       it back, and S4 finds it gone
   * - Refetch candidates behind a candidate
     - pipe, ``FIX_REFETCH_BEHIND``
     - a read right behind a write hit that refetches takes the write's line
       from S5 with its error and reaches S5 without being a candidate
   * - Dirty way of a candidate not written back
     - pipe, ``FIX_YOUNG_WAY``
     - a miss right behind a write hit that refetches takes the hit's way as
       a dirty victim and writes back the write's line with its error
   * - Clean way of a candidate as a victim (model_refetch_victim)
     - pipe_warm, ``FIX_YOUNG_VICTIM``
     - a miss takes the clean way of a read that refetches, a later write of
       the read's line misses and fetches, and the read's replay merges
       behind it and returns the write's data, although the read was granted
       first
   * - Replayed candidate resolves at S5
     - pipe, ``FIX_REPLAY_RESOLVES_AT_S5``
     - a replayed write leaves the queue at S3, refetches at S5 and is pushed
       behind a later read of its line, which replays first and returns data
       older than the write
   * - Review row a, head PID returned early
     - msg_cap, ``FIX_HEAD_PID``
     - a new miss overwrites the head and the chain's tail is lost
   * - Review row b, two write-backs of one line
     - msg_cap, ``FIX_WB_NOT_EVICTABLE``
     - two write-backs of one line in flight
   * - Review row c, owner's write behind its read-lock
     - msg_cap, ``FIX_OWNER_WALK``
     - a read does not return the latest write
   * - Review row e, forced unlock
     - msg_die, ``FIX_MAINT_EXEMPT``
     - the forced unlock is appended behind the lock's waiter, so the cache
       keeps a lock that the reference order has released
   * - Review row d, unlock lane
     - all runs, always on
     - argued, not switched (see below)
   * - Owner entries leave ahead of the head
     - msg_own, ``FIX_OWN_LEAVES_FIRST``
     - deadlock: the owner's write waits at the head for the only PID,
       which the read-lock keeps until its answer, and the answer waits for
       the write
   * - Owner request joins its entries
     - msg_own, ``FIX_OWNER_JOINS``
     - the owner's read granted after the close hits at once and misses the
       owner's older write still in the retry queue
   * - Unlock waits for owner entries
     - msg_own, ``FIX_UNLOCK_WAITS_OWN``
     - the owner's read-lock waits in the retry queue with the owner's read
       or write behind it, replays and hits after the fill, and is answered
       at once. The unlock then passes the queued request, so a read returns
       the unlock's data, or a write is applied over it and the line ends
       with the older write's data
   * - Request port held behind the unlock lane
     - msg_own, ``FIX_UNLOCK_HOLDS_PORT``
     - a read sent after the write-unlock is granted before it
   * - Poisoned line answered ahead of the matches
     - msg_berr, ``FIX_POISON_FIRST``
     - a read granted after the failed B merges onto the chain that waits
       for that write-back and is not answered at its S3
   * - Poisoned line answered ahead of another client's lock
     - msg_berr, ``FIX_POISON_PASSES_LOCK``
     - another client's read of a locked line whose write-back by
       write-back-all failed waits behind the lock and is not answered at
       its S3
   * - Requests behind a lock wait for the unlock after a failed B
     - msg_berr, ``FIX_B_SPARES_LOCK_WAITERS``
     - another client's read, granted before the B error and waiting behind
       the lock, is answered at the B, ahead of its turn
   * - Requests behind a lock released as poisoned after a failed B
     - msg_berr, ``FIX_LOCK_WAITERS_POISONED``
     - another client's read waits behind the lock while write-back-all
       writes the line back and the B fails, and the unlock releases it
       with ST_OK
   * - Invalidate waits for the line's write-back
     - msg_maint, ``FIX_INV_WAITS_B``
     - write-back-all writes a dirty line back, a client writes the line
       again, and the invalidate starts a second write-back of the line
       while the first awaits B
   * - Clean line with a double-bit error refetched
     - msg_ecc, ``FIX_DBE_CLEAN_REFETCH``
     - the read that found the error is answered with an error status on a
       line with no host or dirty-line error
   * - Dirty line with a double-bit error poisoned
     - msg_ecc, ``FIX_DBE_DIRTY_POISONS``
     - the line is dropped with its dirty data and no error recorded, so
       the last write is lost
   * - Read-lock that finds a double-bit error takes no lock
     - msg_ecc, ``FIX_DBE_LOCK_REFUSED``
     - the way stays locked by a client whose read-lock was answered
       ST_POISONED, so the cache holds a lock the reference order does not
   * - Poisoned line never evicted
     - msg_ecc, ``FIX_POISON_LINE_KEPT``
     - the foreign miss evicts the poisoned line, and a later read returns
       host data older than the latest write
   * - Maintenance with every slot poisoned (model_maint_all_poisoned)
     - msg_poison, ``FIX_MAINT_SKIPS_POISONED``
     - deadlock: after the B of the only slot failed, write-back-all meets
       a dirty way, or an invalidated chain closes into a dirty line, and
       the invalidate that would free the slot waits behind the command
   * - Retry-queue request marked by the poisoned-slot invalidate
       (model_retry_poison_inv)
     - msg_poison, ``FIX_POISON_MARKS_WAITERS``
     - a read or write that merged with no PID free waits in the retry
       queue while its line's B fails, replays after the driver's
       invalidate, misses, and is answered OK (a read with the host's stale
       copy)
   * - Retry-queue request marked by the drop of a line poisoned in its way
       (model_retry_ecc_inv)
     - msg_poison_ecc, ``FIX_ECC_DROP_MARKS_WAITERS``
     - the same with the line poisoned by a double-bit error that the
       scrubber finds in the dirty way

Some parts are not reached at these sizes. With three client requests and
three PIDs the ``msg_cap``, ``msg_die``, ``msg_rerr`` and ``msg_berr`` runs
never fill their retry slot for want of a PID, and ``msg_own`` has no
forced unlock or poisoned slot. ``msg_ecc`` and ``msg_maint`` fill it (with
the refetch of a double-bit error and with an invalidate that waits for a
B) but have no forced unlock or poisoned slot. ``msg_poison`` and
``msg_poison_ecc`` have one PID, so they fill it, and one write-back slot,
so a single failed B loses a line with every slot poisoned. In
``msg_poison_ecc`` the scrubber's double-bit error poisons the dirty line in
its way instead, and no slot is ever poisoned. Neither run has a forced
unlock, a fill error or prefetches, and no cover shows whether a
poisoned-slot invalidate is granted there while the retry slot is full.
Review row 10's replay case is therefore checked in the pipeline model
only, and the forced unlock's exemption from the retry-slot check (review
row e) is not exercised. Only the forced unlock's place ahead of the CAM
match is.

The fixes for the model's own findings (rules 3 and 4 below) are switched
the same way. Without ``FIX_WB_READ_SEES_OLD_CHAIN`` (msg_cap) or
``FIX_POISON_WAITERS_AT_B`` (msg_berr) a read returns data older than the
latest write. The same-line hold at S3 of the earlier rule 14 is gone with the
decisions at S4, and the refetch candidates of the Architecture (ECC) take
its place.

The read-lock answer's wait for owner entries (``FIX_ANSWER_WAITS_OWN``)
is not in ``make faults``. With it off the ``msg_own`` run stays clean
(1,611,309 states, 140 s), because the unlock lane's wait covers every case
it covers. The reverse does not hold. A read-lock replayed from the retry
queue that hits is answered at ``t+5`` as a hit (step 5 of the S3 order has
no owner-entry check), while the client's requests queued behind it are
still waiting, so the unlock lane's wait is the only guard there. With both
off the run fails the same way.

Review row d is part of the deadlock argument rather than a switch.
The model gives each client a separate unlock lane with no retry-slot check,
and a client never holds its unlock back for another response. With that, a
lock owner's unlock is always granted within a bounded time, needs no PID, no
retry slot and no fill, and the deadlock check passes with every lock held by
a client that may stop issuing. A client that abandons its lock is recovered
by the forced unlock, which is likewise exempt.

Rules the models needed
-----------------------

Writing the models forced the following choices. Each one is a rule the
specification must carry, and the RTL must follow it.

#. A read-lock that takes the lock during a chain walk sends its response when
   that walk closes, not when the walk reaches it. The lock table is written at
   once, the line is installed locked at the close, and until then the owner's
   requests match the chain and are served in order by the walk.
#. A write-unlock from a client that holds no lock on the line is answered
   with the not-held status at the top of S3, with no PID and no change.
#. A read is served from the write-back buffer only when no chain for its line
   is open, counting a chain that an invalidate has hidden from the CAM. A
   write-back whose line also has such a chain open is older than that
   chain's data.
#. A B error answers every chain that is waiting on that line's write-back
   with the poisoned status in the same cycle. The per-cycle level check alone
   is not enough, because the driver's invalidate can free the poisoned slot
   before the waiting chain looks again, and the chain would then fetch stale
   host data and return it as good.
#. A chain that an invalidate marked and that dirtied the line keeps its way,
   unmatched and not evictable, until a write-back slot is free. The release
   engine never waits for a slot.
#. The invalidate completes when its chain closes clean, or when the B
   response of the write-back that the close caused returns.
#. The driver must not invalidate a QPC line while its QP can still lock it
   (force the unlock and quiesce the QP first). An invalidate that meets a
   pending chain holding a read-lock would leave the line locked in one way
   while the requests granted after the invalidate fetch it into another.
#. A read-lock answered with an error status (host error or poisoned) takes
   no lock, and the requests chained behind it are served as though it had
   not been issued.
#. A forced unlock is for a lock that was granted. One that finds no lock
   does nothing, and a read-lock granted later is not affected.
#. Write-back-all skips fill-pending lines, writes a locked line back as it
   stands and leaves it locked, and waits on a dirty line whose earlier
   write-back has not had its B response.
#. A B error on a write-back of a line that is still cached (after
   write-back-all) leaves the line poisoned, as the interface says for any
   failed write-back. The poisoned step comes ahead of the tag hit, so only
   the lock owner's requests reach the cached copy, and every other request
   to the line is answered ST_POISONED at S3 until the driver's invalidate
   frees the slot. That includes another client's request while the owner
   holds its lock. The requests of other clients that were already waiting
   behind the lock when the B failed are not answered at the B. They wait
   for the unlock and are answered ST_POISONED when it releases them. A
   request of another client that waits in the retry queue instead (a merge
   that found no PID, say) is answered ST_POISONED at its replay, which can
   come before the unlock. The RTL does this, and Interface, Locks does not
   yet say which waiters wait for the unlock.
#. A set is woken by each of: a chain close, an unlock, an invalidate or
   double-bit error that empties a way, and a B response. A woken head that
   still finds no victim, or a dirty victim and no free write-back slot, parks
   again at the tail of the wait queue. It never goes to the retry queue,
   because it holds a PID.
#. The retry head replays only when a PID is free. It waits for a free
   write-back slot only when S3 sent it back for want of one, so that
   poisoned slots cannot stop the requests that need none.
#. A replayed hit that may refetch resolves at S5, and keeps its place at
   the head of the retry queue when it refetches. The queue's lookup leaves
   it out while it is at S4 or S5. A refetch from S5 is pushed ahead of the
   S3 pushes of its own cycle and of the cycle before, which come from
   requests granted after it. S3 reads the way state as it stood and does
   not see a push from S5 of the same cycle, so the hits on the same way
   right behind a candidate are candidates too and refetch behind it. The
   drop invalidates the way only while it is still clean or dirty and S3 has
   not written it in that cycle, because a miss that has taken the way since
   owns it. A way with a candidate on it at S4 or S5 is neither written
   back nor taken as a victim, whether it is clean or dirty. A miss that
   would take it goes to the retry queue, and a woken head parks again
   (model_refetch_victim).
#. Write-back buffer data for a read hit is read at S3, so a B response in the
   next cycle may free the slot. A victim's data written into the slot at S4
   in the same cycle is bypassed to that read.
#. The grant counts the data write queue's entries, every write in S1 to S5
   and a pending install against the queue depth, as registered at the start
   of the cycle. An install needs room beyond the queued entries and the
   writes in S1 to S5, and the release engine waits at the tail of a walk
   until it has it. A queued line drains two or more cycles after its write,
   in a cycle chosen one ahead, so a full queue alone is too late a check for
   the install (model_dwq_installs).
#. A prefetch is dropped whenever it would merge, wait behind a lock, go to
   the retry queue, park, or take a reserved PID.
#. A read-lock answer held past its walk's close for owner entries keeps the
   only copy of its answer line, so the release engine must not take another
   lock until that answer has left. With one PID this is forced anyway,
   because the held read-lock keeps its PID.
#. Owner entries must leave the retry queue with no PID. The read-lock that
   names them keeps its PID until its answer, and its answer waits for them,
   so with every PID held by the read-lock and the requests behind the new
   lock, a replay from the head that needs a PID never comes.
#. Once every write-back slot of the cache is poisoned, a maintenance line
   that needs a write-back is left cached and dirty and the command
   completes (with HOST_ERR). Commands run one at a time, so a line that
   waited for a slot would keep out the invalidate that frees one. A dirty
   line that an invalidated chain closed into becomes an ordinary line, and
   the requests after the invalidate are served from it.
#. An invalidate that frees a poisoned slot, or drops a line poisoned in its
   way by a double-bit error, marks every request of the line in the retry
   queue. A marked replay is answered ST_POISONED after the owner check,
   whatever the slot state then. The mark at the drop of a line poisoned in
   its way is a rule of the model that the specification does not carry
   yet.
#. The driver may free a poisoned slot while a read-lock of the line waits
   in the retry queue. A read-lock that misses with a dirty victim and no
   free slot waits there for a slot, and if the only slot is then poisoned
   by its own line's failed B, only that invalidate frees it.

Counterexamples and their tests
-------------------------------

Each counterexample below was found while the models were written, with the
rule that fixes it, and is a case for a directed top-level test.
test_protocol_cases runs those it has as ``test_`` and the case's name, and
model_dbe_s3 is test_ecc.test_double_bit_clean_request_behind. The cases
model_dbe_replay, model_dbe_victim, model_own_no_pid, model_own_join,
model_own_unlock, model_unlock_port, model_poison_locked,
model_poison_merge and model_dwq_installs have no directed test of their
own. The last six cases came with rules 11 and 20 to 22. Whether the
maintenance and hazard tests cover them is not checked here.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Test
     - Stimulus
     - Expected
   * - model_lock_resp
     - QPC line L not cached. Client B read-locks L, then client A writes L
       before the fill returns. B issues its write-unlock on the cycle after
       its lock response.
     - B's lock response leaves only when the walk has passed A's write
       (rule 1). A's write stays behind the lock and is answered after B's
       unlock, which is accepted OK. A later read returns B's unlock data with
       A's bytes over it.
   * - model_wb_read_inv
     - Line L dirty in cache is evicted (write-back held open by the host
       model). A write to L opens a chain waiting for that B. A driver
       invalidate of L, then a read of L from another client.
     - The read is not served from the write-back buffer (rule 3). It returns
       the chained write's data after the old chain's write-back and its B.
   * - model_inv_locked
     - Client A read-locks L while L misses. The driver invalidates L before
       the fill returns.
     - Not supported (rule 7). The test checks that the driver sequence
       (forced unlock, then invalidate) leaves L invalid and returns later
       reads from host memory.
   * - model_wb_read_b
     - Evict dirty line L, then read L so that its S3 falls in the cycle
       before the write-back's B response.
     - The read returns the evicted data (rule 15).
   * - model_dwq_full
     - A chain of two writes to L completes while two write hits to another
       line of the set are in S3 and S4 and S3 reads the same bank every
       cycle.
     - No write is lost, every response has the written data on a later
       read, and the grant pauses instead (rule 16).
   * - model_dbe_replay
     - No PID free. A read and then a write of L wait in the retry queue. A
       double-bit error is injected on L's clean copy when the read replays.
     - The read returns the value before the write, the write is applied
       after it (rule 14).
   * - model_dbe_s3
     - A read of clean line L and a write of L one cycle behind it. A
       double-bit error is injected at the read's S4.
     - The read returns the old value, the write's value is seen by later
       reads (rule 14).
   * - model_poison_waiter
     - A write of L misses and a driver invalidate of L marks its chain. A
       read of L follows, so a new chain waits for the old one. The old
       chain's write-back gets SLVERR on B, and the driver invalidates L to
       free the poisoned slot.
     - The read is answered with the poisoned status (rule 4). It is never
       answered OK with host data.
   * - model_dbe_victim
     - Line A clean in way 0, the other way pending. A read of A is at S4
       with a double-bit error injected while a write miss to line B in S3
       takes way 0 as its victim.
     - B's write is installed and later read back, and A's read is replayed
       and returns A's host data (rule 14).
   * - model_fill_err_lock
     - Client A read-locks L and client B read-locks L behind it. The fill
       returns SLVERR.
     - Both read-locks get the host-error status, neither client holds the
       lock, and a later read-lock of L by B succeeds (rule 8).
   * - model_own_no_pid
     - Every QPC PID but one is held. Client A read-locks L (miss, last
       PID) and writes L before the fill, so the write goes to the retry
       queue.
     - A's write is applied after the fill with no PID, then A gets the
       read-lock's ST_OK with the line as it was before its write (rule 19).
   * - model_own_join
     - As model_own_no_pid, and A reads L after the walk has closed but
       while its write still waits in the retry queue.
     - The read joins the write in the retry queue and returns A's written
       data. It is not answered at ``t+5``.
   * - model_own_unlock
     - No PID free. Client B reads L and then A reads L, both to the retry
       queue, while A's read-lock of L waits for its fill.
     - A's read-lock answer leaves only after A's read has left the queue,
       and A's read returns the line before A's unlock data.
   * - model_unlock_port
     - Client A holds the lock on L. A sends a write-unlock and then a read
       of L in the next cycle.
     - The read is granted after the unlock and returns the unlock's data.
   * - model_poison_locked
     - Client A writes L, write-back-all writes L back (held open by the
       host model), A read-locks L (hit), the B response has SLVERR, and
       client B reads L.
     - B's read is answered ST_POISONED at ``t+5`` while A still holds the
       lock (Interface, Locks). A's later read of L returns A's data, and
       A's write-unlock is accepted.
   * - model_poison_merge
     - Line L's write-back is outstanding with a chain for L waiting on it.
       The B response has SLVERR. A read of L follows before the chain is
       released.
     - The read is answered ST_POISONED at ``t+5``, not from the chain.
   * - model_poison_lock_waiter
     - Client A writes QPC line L (miss, installed dirty) and read-locks it
       (hit). Client B reads L and waits behind the lock. Write back all
       writes L back and the B response has SLVERR. A then write-unlocks L.
     - B's read is not answered before the unlock. It is answered
       ST_POISONED when the unlock releases it (Interface, Locks), and the
       model checks both. test_model_poison_lock_write_waiter and
       test_model_poison_lock_two_waiters repeat the case with a write
       behind the lock and with a read, a read-lock and a write of two
       clients.
   * - model_inv_wb_open
     - Client A writes L (miss, installed dirty). Write back all writes L
       back with its B held open by the host model. A writes L again (hit)
       and the driver invalidates L.
     - No second AW for L before the first B. The invalidate writes A's
       second value back after that B and completes after the second B. A
       later read and host memory hold the second value. The test runs
       on QPC and CQC.

   * - model_dwq_installs
     - With the data write queue two entries short of full, a write miss to
       line A and a read miss to line B of one set, then a write hit to A
       granted before either fill returns, so that both installs and the
       hit's write reach the queue within three cycles.
     - Both installs and the write reach the banks, and later reads return
       them. The second install waits for room beyond the granted write
       (rule 16).
   * - model_maint_all_poisoned
     - Every write-back slot but one poisoned. Client A reads L0 and writes
       it (dirty). Write back all starts. Client B read-locks L1, a miss
       that evicts L0 into the last slot, and write-unlocks L1 (dirty). L0's
       B returns SLVERR before write back all reaches L1's way.
     - Write back all leaves L1 cached and dirty and completes with
       HOST_ERR, and the driver's invalidate of L0 then runs (rule 20). Seen
       without the rule: write back all waits for ever.
   * - model_inv_hidden_all_poisoned
     - Every write-back slot but one poisoned. Client A writes L1 (dirty)
       and client B writes L0, a miss that evicts L1 into the last slot.
       The driver invalidates L0 before its fill returns, so the chain is
       hidden and closes into a dirty line. L1's B returns SLVERR.
     - The invalidate leaves L0 cached and dirty, an ordinary line, and
       completes with HOST_ERR. A later read of L0 returns B's data, and the
       driver's invalidate of L1 then runs (rule 20). Seen without the rule:
       the invalidate of L0 waits for a slot for ever.
   * - model_retry_poison_inv
     - Client A reads L0 and writes L1 (miss, last PID). Client B reads L1
       before the fill, which waits in the retry queue. L1 is installed
       dirty and evicted, and its B returns SLVERR. The driver invalidates
       L1, then PIDs free.
     - B's read is answered ST_POISONED at its replay (rule 21). Seen
       without the rule: ST_OK with the host's old data.
   * - model_retry_ecc_inv
     - Client A writes L0 (miss, last PID). Client B reads L0 before the
       fill, which waits in the retry queue. L0 is installed dirty and the
       scrubber finds a double-bit data error in its way. The driver
       invalidates L0, then PIDs free.
     - B's read is answered ST_POISONED at its replay (rule 21). Seen
       without the rule: ST_OK with the host's old data.
   * - model_rl_slot_wait
     - One write-back slot free. L0 dirty is evicted by a miss to L1, whose
       fill installs L1 dirty. Client A read-locks L0, a miss whose only
       victim is L1, so it waits in the retry queue for a slot. L0's B
       returns SLVERR. The driver invalidates L0.
     - The invalidate frees the slot and A's read-lock is answered
       ST_POISONED and takes no lock (rule 22). Seen with the driver holding
       the invalidate back while the read-lock is outstanding: a hang.
   * - model_retry_lock_waiter
     - Client A read-locks L1 (miss, last PID). Client B reads L1 before the
       fill, which waits in the retry queue. A holds the lock and writes L1.
       Write back all writes L1 back and the B returns SLVERR. B's read
       replays while A holds the lock.
     - B's read is answered ST_POISONED at its replay, before A's unlock
       (rule 11). A's later read returns A's data.

Refetch candidate's way as a victim
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the bank and data-error change, ``pipe_warm`` failed on a case that
the specification then allowed: a request passed an older request of its
line that had just refetched. With X
granted in cycle ``t``:

* ``t``: client 0 reads line 0 (X), which is clean in way 0. ``t+1``: client
  0 writes line 1 (W). ``t+2``: client 1 writes line 0 (Y).
* ``t+3``: X hits way 0 at S3 and reads its bank, so it is a refetch
  candidate. The bank word has a double-bit error.
* ``t+4``: W misses at S3 and takes way 0, which is clean, as its victim. X
  finds the error at S4.
* ``t+5``: X at S5 leaves way 0 alone, since it is now fill-pending for line
  1, and is pushed into the retry queue. Y is at S3 in the same cycle. Line 0
  is in no way and the lookup does not see X's push yet, so Y misses, takes
  way 1 and fetches line 0.
* X replays later, matches Y's chain in the CAM and is appended behind it.
  The walk answers X with Y's data, although X was granted first.

The model takes any way that is not pending as the victim. With the PLRU,
X's hit points the bits away from way 0, so in a two-way set W would take
way 1. In the four-way sets of the RTL the case needs way 0 to be the only
evictable way of its set, for example with the other three ways
fill-pending. Y then finds no victim and parks with its CAM entry, and X's
replay merges behind it all the same. The three retry slots of
``pipe_warm`` are needed only so that X, W and Y can be granted back to
back.

The case is closed by keeping a candidate's way, clean as well as dirty,
from being taken as a victim while the candidate is at S4 or S5, which the
Interface now states (Replacement) and rule 14 above includes. W then goes
to the retry queue, and Y hits way 0 as a candidate and refetches behind X.
``FIX_YOUNG_VICTIM`` switches the new half of the rule off, and
``pipe_warm`` with it off fails on the trace above. The directed test is
test_protocol_cases.test_model_refetch_victim.

Run results
-----------

The message model's runs were made at commit 63c5e8c with ``make``'s
targets for each run, two verifiers at a time with four threads each
(``RUMURFLAGS`` with ``--threads 4``) and the default ``TIME_LIMIT`` of
300 s, on an 8-thread machine shared with other jobs. Times are the
verifier's own and leave out the compile. The nine runs took 6 min 43 s of
wall time, most of it in the C compiler.

.. list-table::
   :header-rows: 1
   :widths: 18 22 14 46

   * - Run
     - States
     - Time (s)
     - Result
   * - msg_cap
     - 1,512,025
     - 59
     - no error, every cover hit
   * - msg_die
     - 503,890
     - 21
     - no error, every cover hit
   * - msg_rerr
     - 667,968
     - 24
     - no error, every cover hit
   * - msg_berr
     - 494,699
     - 17
     - no error, every cover hit
   * - msg_ecc
     - 71,455
     - 4
     - no error, every cover hit
   * - msg_maint
     - 54,298
     - 2
     - no error, every cover hit
   * - msg_own
     - 383,282
     - 7
     - no error, every cover hit
   * - msg_poison
     - 1,054,056
     - 12
     - no error, every cover hit
   * - msg_poison_ecc
     - 1,849,735
     - 20
     - no error, every cover hit

``make faults`` has 38 fault runs, 26 on the message model and 12 on the
pipeline model. The 26 message-model fault runs were made at the same
commit in the same way, in 15 min 37 s of wall time, and each failed with
the failure listed for it above. With several threads the first
counterexample found can differ from run to run, so a fault run may stop on
another trace of the same fault (``FIX_HEAD_PID`` stopped once on the lost
tail and once on a walk that fell off its chain). The traces of the three
new fault runs and of ``FIX_UNLOCK_WAITS_OWN`` were read step by step. For
the others only the failing check was compared with the table. The
pipeline model's runs and fault runs were not run again.

The Makefile always hands sed an expression, so a run with no configuration
and no switch (``pipe``) checks the model as written rather than an empty
one, and a switch missing from the source stops the build of its fault run.

Pipeline model after the bank and data-error change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cache_pipe.m`` has not changed since the runs of this section, so they
were not run again with the message model.

``cache_pipe.m`` now follows the bank reads picked at S2 and the data-error
decisions at S5 (Architecture, Pipeline, RAMs and ECC). Writing it also
turned up three faults of the earlier pipeline model, which are corrected:

* The grant counted the stages after the shift but before S1 was refilled,
  so the request in S1 counted twice, and a push decided at S3 in the same
  cycle counted both as an entry and as a stage. With two retry slots the
  earlier model therefore never granted client requests in consecutive
  cycles. A probe on the earlier model, an invariant that S1 and S2 never
  both hold a client request, held in all 27,497,657 states of ``pipe``, so
  the earlier results do not cover back-to-back client requests.
* The victim could be any way that was not pending, even with an invalid way
  in the set. The S2 pick relies on an invalid way being taken first
  (Interface, Replacement), so the model now does that, and a line that no
  client requests sits in way 0 at reset so that misses still evict.
* The release engine installed whenever the queue was not full. With drains
  chosen a cycle ahead, two installs and a write hit overflow the queue
  (model_dwq_installs), so an install now needs room beyond the writes in
  S1 to S5.

The runs below used ``make model``'s targets for the three configurations,
two threads each and the default ``TIME_LIMIT`` of 300 s, run together on
the same 8-thread machine, with the rule of the refetch candidate's way
(above) in the model.

.. list-table::
   :header-rows: 1
   :widths: 16 22 14 48

   * - Run
     - States
     - Time (s)
     - Result
   * - pipe
     - 21,152,297
     - 236
     - no error, every cover hit
   * - pipe_r1
     - 3,712,133
     - 45
     - no error, every cover hit
   * - pipe_warm
     - 2,118,912
     - 22
     - no error, every cover hit

Before that rule, ``pipe`` explored 21,139,541 states in 218 s on the idle
machine and ``pipe_warm`` stopped on its counterexample after 28,175
states. While the model was written, ``pipe`` took 254 s at a load average
near 12, so on a busy machine it may run past the limit. An earlier
``pipe_warm`` with one PID, two retry slots and four requests took 387 s for
25,734,736 states with no error and was cut down to the configuration above.
It found neither the refetch candidate's case nor the failure of ``FIX_LATE_PUSH_SLOT``,
because two retry slots keep the third request out of the pipeline.

Before that rule ``make faults`` had 34 fault runs, 11 of them on the
pipeline model. The 11 were run on the final model with ``make`` one after another, two
threads each and the default ``TIME_LIMIT``, in 225 s of wall time on the
idle machine. Each failed with the failure in the table above. The traces
were read for all of them but ``FIX_REPLAY_OLDER``, whose message is the one
it gave before the change. Six of them were read in an earlier run of the
same switches, on a draft that differed only in the S1 write-back compare
of the ``FIX_S3_COMPARE`` variant, and gave the same messages there.
Before the rule of the refetch candidate's way, ``pipe_warm`` failed even
with every fix on, so its fault run said nothing. With the rule in the
model, ``pipe_warm`` with ``FIX_LATE_PUSH_SLOT`` off fails on a read that
does not return the latest write after 1,194,409 states (two threads), and
``FIX_YOUNG_VICTIM`` off fails after 2,118,912 states on the trace of the
section above. The traces of these two were not read step by step, only
their messages and state counts.
