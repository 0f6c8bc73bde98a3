Interface
=========

Shadbush-CC (``sb_top``) caches five host tables for the packet pipelines of
an RDMA NIC: queue-pair contexts (QPC), completion-queue contexts (CQC),
shared-receive-queue contexts (SRQC), memory protection entries (MPT) and
memory translation entries (MTT). Six clients reach each cache through their
own request and response ports. A hit is answered exactly five cycles after
its grant. A miss is fetched once over the AXI4 host port, however many
requests wait on the line, and the waiters are answered from that one fill.
Registers sit on APB.

This page is what the testbench and its reference model are written from.
It says what is seen at the ports of ``sb_top``, and where the design is
free to choose it says so. The internal structure is in the Architecture
document and the register map in the Registers document.

Build status
------------

Release 1.0 of the block contains every feature on this page but way
partitioning, which release 1.1 adds.

=============================================  ====================================
Feature                                        Specified in
=============================================  ====================================
Client read and write, hits, misses, chains    Latency, Per-line order, Replacement
Write-back, host errors, poisoned write-backs  Errors, Host port
AXI host port, APB registers, reset            Ports, Host port, Reset, Registers
Locks, forced unlock included                  Locks, Maintenance
Translation unit                               Translation
Prefetcher and doorbell port                   Prefetcher
Maintenance engine                             Maintenance
ECC and scrubber                               ECC and scrubber
Event counters                                 Counters, error records and interrupts
Way partitioning, per-function hit counters    Way partitioning, Counters
=============================================  ====================================

Tests that fail against the released RTL for a known reason are listed, with
the reason, in ``dv/tests/known_issues.txt``.

Ports
-----

The block has one clock and one reset. Client ``n`` of a cache is bit or
element ``n`` of that cache's vectors, ``n`` from 0 to 5. Every port below is
synchronous to ``clk_i``.

Clock, reset and interrupt

==============  =====  =========  ==============================================
Port            Dir    Width      Meaning
==============  =====  =========  ==============================================
``clk_i``       in     1          the only clock
``rst_ni``      in     1          asynchronous reset, active low
``irq_o``       out    1          level interrupt, high while any enabled source
                                  is pending
==============  =====  =========  ==============================================

Client ports, for each cache ``X`` in ``qpc``, ``cqc``, ``srqc``, ``mpt`` and
``mtt``

=====================  =====  ==================  ==================================
Port                   Dir    Type                Meaning
=====================  =====  ==================  ==================================
``X_req_valid_i``      in     ``[5:0]``           request valid, per client
``X_req_ready_o``      out    ``[5:0]``           request grant, per client
``X_req_i``            in     ``X_req_t [5:0]``   request
``X_rsp_valid_o``      out    ``[5:0]``           response valid, per client
``X_rsp_ready_i``      in     ``[5:0]``           response ready, per client
``X_rsp_o``            out    ``X_rsp_t [5:0]``   response
=====================  =====  ==================  ==================================

QPC unlock lanes

========================  =====  ====================  ===============================
Port                      Dir    Type                  Meaning
========================  =====  ====================  ===============================
``qpc_unlock_valid_i``    in     ``[5:0]``             write-unlock valid, per client
``qpc_unlock_ready_o``    out    ``[5:0]``             write-unlock grant, per client
``qpc_unlock_i``          in     ``qpc_req_t [5:0]``   write-unlock request
========================  =====  ====================  ===============================

The response to a write-unlock comes back on the client's ``qpc_rsp`` port
like any other QPC response.

Translation ports

==================  =====  ==================  =================================
Port                Dir    Type                Meaning
==================  =====  ==================  =================================
``xl_req_valid_i``  in     ``[5:0]``           translation request valid
``xl_req_ready_o``  out    ``[5:0]``           translation request accepted
``xl_req_i``        in     ``xl_req_t [5:0]``  translation request
``xl_rsp_valid_o``  out    ``[5:0]``           translation response valid
``xl_rsp_ready_i``  in     ``[5:0]``           translation response ready
``xl_rsp_o``        out    ``xl_rsp_t [5:0]``  translation response
==================  =====  ==================  =================================

Doorbell hint

==============  =====  ========  ============================================
Port            Dir    Width     Meaning
==============  =====  ========  ============================================
``db_valid_i``  in     1         doorbell hint valid
``db_ready_o``  out    1         hint accepted (it may still be dropped)
``db_qpn_i``    in     24        QP number, used as the QPC index
``db_func_i``   in     6         PCIe function of the hint
==============  =====  ========  ============================================

AXI4 host master (ID 10 bits, address 64 bits, data 512 bits)

=================  =====  =====  =====================================
Port               Dir    Width  Value driven by the block
=================  =====  =====  =====================================
``m_axi_awid``     out    10     ``{cache, write-back slot}``
``m_axi_awaddr``   out    64     host address of the piece
``m_axi_awlen``    out    8      beats in the piece minus one
``m_axi_awsize``   out    3      6 (64 bytes)
``m_axi_awburst``  out    2      1 (INCR)
``m_axi_awvalid``  out    1
``m_axi_awready``  in     1
``m_axi_wdata``    out    512
``m_axi_wstrb``    out    64     all ones
``m_axi_wlast``    out    1      last beat of a piece
``m_axi_wvalid``   out    1
``m_axi_wready``   in     1
``m_axi_bid``      in     10
``m_axi_bresp``    in     2
``m_axi_bvalid``   in     1
``m_axi_bready``   out    1      high whenever out of reset
``m_axi_arid``     out    10     ``{cache, PID}``
``m_axi_araddr``   out    64     host address of the piece
``m_axi_arlen``    out    8      beats in the piece minus one
``m_axi_arsize``   out    3      6 (64 bytes)
``m_axi_arburst``  out    2      1 (INCR)
``m_axi_arvalid``  out    1
``m_axi_arready``  in     1
``m_axi_rid``      in     10
``m_axi_rdata``    in     512
``m_axi_rresp``    in     2
``m_axi_rlast``    in     1
``m_axi_rvalid``   in     1
``m_axi_rready``   out    1      high whenever out of reset
=================  =====  =====  =====================================

APB register slave

=================  =====  =====  ===========================================
Port               Dir    Width  Meaning
=================  =====  =====  ===========================================
``s_apb_psel``     in     1
``s_apb_penable``  in     1
``s_apb_pwrite``   in     1
``s_apb_paddr``    in     12     byte address, 32-bit aligned
``s_apb_pwdata``   in     32
``s_apb_prdata``   out    32
``s_apb_pready``   out    1      low in reset, so a transfer waits it out
``s_apb_pslverr``  out    1      see the register map
=================  =====  =====  ===========================================

Request and response types
--------------------------

The types are defined in ``rtl/common/sb_pkg.sv``. Every struct is packed
with its first field at the most significant end. The tables give the bits
with ``E`` standing for the entry width of the cache (2048 for QPC, 512 for
CQC, SRQC and MPT, 64 for MTT).

Client request ``X_req_t``

==========  ==========================  =============================================
Field       Bits                        Meaning
==========  ==========================  =============================================
``func``    ``[E+E/8+41:E+E/8+36]``     PCIe function of the requester, 0 to 63
``op``      ``[E+E/8+35:E+E/8+32]``     opcode, ``op_e``
``index``   ``[E+E/8+31:E+E/8+8]``      entry index in the table
``tag``     ``[E+E/8+7:E+E/8]``         returned unchanged in the response
``mask``    ``[E+E/8-1:E]``             byte enable of a write, bit ``i`` for byte ``i``
``data``    ``[E-1:0]``                 entry written, ignored unless the op writes
==========  ==========================  =============================================

Client response ``X_rsp_t``

==========  ====================  ===========================================
Field       Bits                  Meaning
==========  ====================  ===========================================
``tag``     ``[E+11:E+4]``        the request's tag
``status``  ``[E+3:E]``           ``status_e``
``data``    ``[E-1:0]``           the entry, zero unless ``status`` is ST_OK
==========  ====================  ===========================================

Byte ``i`` of an entry is bits ``[8i+7:8i]`` of its struct, and the host
holds the entry in the same little-endian order, so entry byte 0 is the
lowest host address of the entry. Tags need not be unique, since the block
never looks at them.

Opcodes (``op_e``)

===================  =====  ==========================  =====================================
Opcode               Value  Accepted from               Effect
===================  =====  ==========================  =====================================
OP_READ              0      client request ports        returns the entry
OP_WRITE             1      client request ports        merges ``data`` under ``mask``, returns
                                                        the entry after the write
OP_READ_LOCK         2      QPC client request ports    returns the entry and locks its line
OP_WRITE_UNLOCK      3      QPC unlock lanes            writes like OP_WRITE, then unlocks
OP_PREFETCH          4      prefetcher only             fetches the line, no response
OP_INVALIDATE        5      maintenance engine only     see Maintenance
OP_WRITEBACK         6      maintenance engine only     see Maintenance
OP_FLUSH             7      maintenance engine only     see Maintenance
OP_FORCE_UNLOCK      8      maintenance engine, QPC     see Maintenance
9 to 15              \      nowhere                     \
===================  =====  ==========================  =====================================

Any opcode that a port does not accept is answered with ST_UNSUPPORTED and
has no effect. This includes OP_WRITE_UNLOCK on a request port, anything but
OP_WRITE_UNLOCK on an unlock lane, and the lock opcodes on CQC, SRQC, MPT
and MTT. A write with an all-zero mask is still a write, so the line becomes
dirty and is written back when evicted.

Status codes (``status_e``)

==================  =====  ===========================================================
Status              Value  Returned when
==================  =====  ===========================================================
ST_OK               0      the request completed
ST_HOST_ERR         1      the line's fill returned SLVERR or DECERR on any beat
ST_RANGE_ERR        2      ``index`` is not below the cache's table size register
ST_LOCK_ERR         3      a lock rule was broken (see Locks)
ST_POISONED         4      the line's only up-to-date copy was lost (failed write-back
                           or an uncorrectable error on a dirty line)
ST_UNSUPPORTED      5      the opcode is not accepted on that port
==================  =====  ===========================================================

When more than one applies, the first in this order is returned:
ST_UNSUPPORTED, ST_RANGE_ERR, ST_LOCK_ERR, then whatever the lookup finds.
A request answered with any status other than ST_OK has changed nothing.

Entry layouts
~~~~~~~~~~~~~

The engine never looks inside an entry. The translation unit reads MPT and
MTT fields, and the model needs their positions for that.

======  ============================================================================
Entry   Fields, least significant first
======  ============================================================================
QPC     qp_state [3:0], qp_type [7:4], pd [31:8], dest_qpn [55:32],
        send_psn [79:56], recv_psn [103:80], send_cqn [127:104],
        recv_cqn [151:128], srqn [175:152], reserved [2047:176]
CQC     pd_and_flags [31:0], cq_state [34:32], log_size [39:35], eqn [63:40],
        producer_index [95:64], consumer_index [127:96], ring_base [191:128],
        reserved [511:192]
SRQC    srq_state [2:0], log_size [7:3], pd [31:8], producer_index [63:32],
        consumer_index [95:64], ring_base [159:96], reserved [511:160]
MPT     valid [0], key [32:1], pd [56:33], access [60:57], levels [62:61],
        page_shift [67:63], virt_base [131:68], length [195:132],
        mtt_index [219:196], phys_base [283:220], reserved [511:284]
MTT     present [0], reserved [11:1], address [63:12]
======  ============================================================================

Caches and tables
-----------------

============  ========  ==========  ============  =========  =====  ================
Cache         ID        Entry       Line          Sets x     PIDs   Entries cached
                                                  ways
============  ========  ==========  ============  =========  =====  ================
QPC           0         256 B       256 B         512 x 4    64     2,048
CQC           1         64 B        64 B          256 x 4    32     1,024
SRQC          2         64 B        64 B          128 x 4    32     512
MPT           3         64 B        64 B          512 x 4    64     2,048
MTT           4         8 B         64 B          1,024 x 4  128    32,768
============  ========  ==========  ============  =========  =====  ================

An MTT line holds entries ``8k`` to ``8k+7``, entry ``j`` of the line at
bytes ``8j`` to ``8j+7``. For the other caches the line is the entry. The
line index is ``index >> 3`` for MTT and ``index`` otherwise. Its low bits
select the set (9 bits for QPC and MPT, 8 for CQC, 7 for SRQC, 10 for MTT)
and the rest is the tag.

Each cache has a table base and a table size in the register map. The base
is a byte address and must be 64-byte aligned. The size counts entries (MTT
entries for MTT), and any request with ``index`` at or above it is a range
error. The driver must keep the five tables apart in host memory.

Handshakes
----------

Request ports follow valid/ready. Once a client raises valid it must hold the
request stable until ready is high in the same cycle. Ready is the grant of
the cache's arbiter and may depend on valid in the same cycle, so a client
must not wait for ready before raising valid, and a ready seen without valid
means nothing. A cache grants at most one request per cycle over all its
requesters, so the grants of one cache have a total order, and that order is
visible at the ports except for the internal requesters.

A response is transferred in a cycle where ``X_rsp_valid_o`` and
``X_rsp_ready_i`` are both high. Unlike an AXI channel, the response on the
port may change while valid stays high and ready is low, because a hit owns
its client's port in the fifth cycle after its grant (below). The client must
take the response that is on the port in the cycle of the handshake and
nothing else. A client must not make ``X_rsp_ready_i`` depend on any of its
requests being granted, and must take every response in finite time.

Responses to one client leave in any order and are matched by tag. The model
must not expect any order between responses, except for the timing rules
given next and the order within one chain.

Latency
-------

A request granted in cycle ``t`` is resolved three cycles later. The
following are answered at the client port in cycle ``t+5`` exactly, provided
the client's response ready is high in that cycle:

* a hit (the line is present, clean or dirty, and nothing older waits for it),
* a hit in the write-back buffer by a read,
* a request of the lock owner to its locked line, granted after the
  read-lock's response has left the port (see Locks for the owner's
  requests granted earlier),
* ST_UNSUPPORTED, ST_RANGE_ERR and ST_LOCK_ERR,
* ST_POISONED for a line that is already poisoned.

A hit that finds a double-bit data error in a clean line is the exception.
It is sent to the retry queue instead and answered after a refetch (see ECC
and scrubber).

This holds whatever else the cache is doing, including while every PID is in
use and while other clients' chains are being released. If ready is low in
``t+5`` the response joins the client's response FIFO and leaves from there.

Everything else is a miss, a merge onto a line that is already being
fetched, a request that waits behind a lock, or a request sent to the retry
queue. Their latency is not fixed. It depends on the host and on what is
ahead of them, and the model must accept any latency for them.

Chain release
~~~~~~~~~~~~~

All requests that wait on one line form a chain, the miss that opened it
(the head) first and the rest in grant order. When the fill completes, the
chain is released one entry per cycle. Take ``f`` as the cycle of the last R
beat of the fill. If the release engine is idle in ``f`` and no other
response uses the ports of the chain's clients, the ``n``\ th entry of the
chain (the head is the first) has its response valid at its client's port no
later than cycle ``f+n+3``. Every cycle in which one of those ports carries
a hit or another chain's response delays that client's later responses of
the chain by one cycle. A response that has to wait in its client's FIFO
behind two or more others can also lose one cycle to another port reading
the same response RAM, so the bound is counted only for responses that reach
a port holding at most one queued response. A prefetch in a chain takes its
cycle of the walk but has no response. Responses of one chain to one client
leave in chain order, and so does the response of a request that waited in
the retry queue for that line and is answered on its replay after the walk.

A request behind a lock is released in the same way when the lock is
dropped. For a write-unlock granted in cycle ``t`` the role of ``f`` is
taken by ``t+4``.

A read-lock that takes the lock during a walk is the exception (rule 1 of the
Protocol models document). It is answered when the walk closes, not when the
walk reaches it, and later still if its client has requests to the line
waiting in the retry queue (see Locks). The entries that stay behind the new
lock take their cycle of the walk with no response, like a prefetch, so for
the other entries ``n`` counts them too. The read-lock's answer takes one more
cycle after the last entry of the walk.

A chain is released even when some of its clients do not take responses.
A response that finds its client's FIFO full is held in the line RAM and
queued for that client, so it never holds up other clients.

Response credits
~~~~~~~~~~~~~~~~

Each client has a response FIFO of ``CFG.rsp_fifo_depth`` entries (4) in
every cache, and the same number of credits. A request is granted only if
its client has a credit in that cache. The credit is held from the grant
until the response leaves the port, except that a request that turns out to
need no fixed-latency response (miss, merge, wait behind a lock) gives it
back at S3, in time for a grant in ``t+4``. A request sent to the retry
queue keeps it, as described below. A released response
takes a credit when it enters the FIFO. It enters only while at least two of
the client's credits are free and nothing of the client waits in the line
RAM, so one credit is always left for a new request. Otherwise it waits in
the line RAM as above and enters later, oldest first. A credit freed by a
handshake in cycle ``c`` can be used by a grant in ``c+1`` at the earliest.

In practice a client that stops taking responses can leave four responses
waiting. While four are waiting, or four of its requests are in the pipeline
holding credits, its request ready stays low. For example, a client that
holds ``qpc_rsp_ready_i`` low and issues hits gets four grants, and the
fifth request is not granted until one response has been taken. Misses
granted in that time are not limited by credits but by the PID pool, and
their responses are queued until the FIFO has room.

The unlock lane shares the client's QPC credits, since its response comes
back on the same port.

A request in the retry queue keeps the credit of its first grant. Released
responses may still fill the client's FIFO in the meantime, so a replay that
would answer at S5 is granted only while its client's FIFO and pipeline hold
fewer than ``CFG.rsp_fifo_depth`` responses. A miss that has claimed its way
and waits only for a PID is the exception. It never passes S5 again, and its
response is released like a chain's, so it gives its credit back at S3 like
any other miss. Otherwise a client whose misses wait for PIDs would find its
credits taken and its hits refused. A miss that may not claim (see
Isolation) keeps its credit in the retry queue like any other request sent
there, so four such misses of one client, while the oldest entry of the
queue waits unclaimed, hold back that client's hits until they replay.

Isolation
~~~~~~~~~

A client that stops taking responses can delay another client's requests
only through the resources that the clients share: PIDs, retry slots and
write-back slots. Its own requests hold these for as long as their responses
wait, but the order in which the retry queue replays never adds to that.

A miss that finds no PID it may take but has a victim claims its way and
waits in the retry queue until it binds a PID, with no second pass through
the pipeline (see Throughput). The last free PID of a cache is kept for these binds. A
request at S3 (new, replayed or a prefetch) takes a PID only while at least
two are free, so with one PID free a new miss with a victim claims, and a
merge, a miss that would park or wait behind a lock, and a replay go to the
retry queue or stay there.

The retry queue replays in the order the requests entered it. The oldest
entry goes when two PIDs are free, or one if it has claimed, and also waits for a write-back slot if it
was sent back for want of one. When the oldest entry waits only because its
client's FIFO is full, any later entry may go ahead of it, as a replay or as
the bind of a claimed miss, provided that a PID is free for it, its own
client has room and no older entry of the same line is still in the queue.
Two entries of one line therefore still replay in grant order, and the
waiting client's own entries keep their order, because none of them has room
either.

A claimed miss also binds ahead of an older entry that has not claimed
whenever that entry cannot replay, because fewer than two PIDs are free, or
it waits for a write-back slot and none is free, or its client has no room.
The rule on older entries of the same line applies here too. When two PIDs
are free the oldest entry replays first. So that the binds cannot starve the
oldest entry, a new miss does not claim while the oldest entry has not
claimed and a write-back slot is free. It enters the queue unclaimed behind
that entry and keeps its response credit, like any request sent there. With
no write-back slot free, misses claim as usual, because the PIDs that the
oldest entry waits for may be held by misses that wait for a slot. At the
ports a claimed miss's host read leaves a few cycles after its S3, once it
has bound its PID, and it can leave before the read of a miss to another
line that entered the retry queue earlier.

For example, client 0 holds ``cqc_rsp_ready_i`` low with four responses in
its FIFO, and its read of line A heads the retry queue. Client 1's miss to
line B finds at most one PID free at its S3, so it enters the queue behind
client 0's read unclaimed, replays as soon as two PIDs are free and is
answered a host round trip later. Had two PIDs been free it would simply
have missed. Client 1's read of line A, had it been there, would wait for
client 0's read.

Arbitration
~~~~~~~~~~~

Each cache arbitrates every cycle over its six clients and its internal
requesters (translation unit for MPT and MTT, prefetcher for QPC and MTT,
maintenance engine for all five). Replays from the retry queue go first,
then wake-ups from the set wait queues, then the QPC unlock lanes, then a
weighted round-robin over the requesters. A requester with weight ``W``
(from the weight registers, 1 to 15, where 0 acts as 1) can take up to
``W`` grants in a row before the next one is served. Precisely, the
round-robin works on the requesters that pass the checks below in that
cycle. The requester holding the turn keeps it while it asks and has had
fewer than ``W`` grants in this turn. Otherwise the turn passes to the next
asking requester above it in number, wrapping to the lowest. The turn
starts at requester 0 after reset and moves only on a round-robin grant.

A request is granted only if all of the following hold in that cycle:

* its client has a response credit,
* the data write queue has room for every write in the pipeline, this one
  and one install,
* the retry queue has a free slot for every request in S1 to S5 that might
  enter it and for this one (a lock owner's requests to its locked line,
  replays and wake-ups are exempt),
* in this cycle the client's port does not carry a fixed-latency response
  while other responses to that client wait in its FIFO or the line RAM,
* for a QPC unlock lane, the engine's unlock stage has room for every
  unlock in S1 to S4 and this one (a write-unlock with requests behind its
  lock hands its line to the release engine through a two-entry stage when
  a fill beat takes the line RAM in that cycle),
* for a QPC unlock lane, and for a QPC client's request to the line it
  holds locked, no request of that client granted while its read-lock
  waited still waits in the retry queue (see Locks),
* for a QPC client's request port, the client's unlock lane does not hold
  an unlock that fails the checks above, so a request sent after an unlock
  is never granted before it.

The last rule keeps queued responses from starving behind hits. The skipped
grant leaves the client's port free five cycles later for the oldest waiting
response. Among the unlock lanes the lowest-numbered client goes first.

The block also grants nothing in a cycle where the data write queue or the
scrubber asks for an idle cycle. Both first take a cycle in which nothing
was granted anyway, and ask only when none came in time. The queue asks
only while a queued write has waited 64 cycles or more for its bank, or
while the queue is full, and at most once in five cycles. The scrubber asks
only at the end of a period of ``SCRUB_INTERVAL`` cycles in which no such
cycle came (see Registers).

The resource counts behind these checks are internal, so the model follows
the grants it observes rather than predicting them. A requester that keeps a
grantable request valid is granted within the sum of the other requesters'
weights in round-robin grants. Replays take grant slots from the WRR (see
Throughput).

Per-line order
--------------

Order is defined per line by grant order at its cache. The model keeps one
image of every entry. Requests change it in grant order, and every response
reflects the image at its own place in that order:

* a read returns the entry with every write granted before it applied,
* a write response carries the entry as it is after that write,
* requests that end with a status other than ST_OK change nothing.

This holds across hits, misses, merges, the retry queue and the write-back
buffer, and for the eight entries of an MTT line, which share one line. It
holds only within one cache. Between lines, and between caches, there is no
order. A response can leave before the response of a request granted
earlier, even to the same line (a hit can leave while the released response
of an earlier read of the line still waits for the client's port). Its data
is still that of its place in grant order.

A locked line is the one exception, described under Locks.

Example. Client 0 reads QPC index 7 in cycle 10 and misses. Client 1 writes
index 7 in cycle 11 and client 2 reads it in cycle 12. Both merge onto the
chain. When the fill arrives the release engine answers client 0 with the
host data, client 1 with host data merged with its write, and client 2 with
the same as client 1. The line is installed dirty.

Replacement
-----------

A miss takes a way of its set at S3. The victim is the lowest-numbered
invalid way if there is one. Otherwise it is chosen by a 3-bit tree PLRU
among the evictable ways, which are the clean and dirty ways whose line has
no write-back awaiting B. Bit 0 picks the pair (0 for ways 0 and 1, 1 for
ways 2 and 3), bit 1 picks within ways 0 and 1, and bit 2 within ways 2 and
3. The walk follows each bit unless the side it points to has no evictable
way. Every hit, owner request and miss allocation sets the bits on the path
to its way to point away from it. The bits reset to zero. Prefetch hits and
releases do not touch them. Fill-pending and locked ways are never victims,
and a miss that finds no evictable way parks until a way of its set is
installed, unlocked or invalidated.

A clean victim is dropped. A dirty victim is written back, and its line is
read from the write-back buffer until the B response returns.

A way whose line a hit at S4 or S5 may still refetch (see ECC and
scrubber) is not taken as a victim until that hit has left S5. A miss whose
victim it would be goes to the retry queue, or parks again if it was woken,
so a later miss never installs the line ahead of the refetch.

Way partitioning
----------------

The driver can split the four ways of every cache among the NIC's 64 PCIe
functions, so that one function streaming misses cannot evict the lines of
another. Every client request, write-unlock, translation request and
doorbell hint carries the function of its requester in ``func``. Each
function has a 4-bit way mask per cache in its WAY_MASK register, and every
mask resets to all four ways, which gives the replacement above.

Only allocation looks at the mask. Hits, merges, chains behind locks and
write-back buffer reads find a line in any way, whatever the mask. A miss,
a miss that claims its way and a prefetch choose their victim among the
ways that are evictable (as in Replacement) and in the mask: the
lowest-numbered invalid way in the mask if there is one, otherwise the tree
PLRU walk, which follows each bit unless the side it points to holds no
such way. An invalid way outside the mask is not taken. A line left in a way
outside its function's mask, after the driver narrowed the mask, stays and
hits until a function allowed in that way evicts it, or maintenance drops
it.

When no way of the mask is evictable:

* if a way of the mask is fill-pending, or held for a parked miss (below),
  the miss parks in its set's wait queue as before,
* if a way of the mask is held back only for a moment, because a hit at S4
  or S5 may refetch it or because it is dirty and no write-back slot is
  free, the miss goes to the retry queue, or parks again if it was woken,
  as without masks,
* otherwise every way of the mask is locked, poisoned, marked for a
  write-back whose B is awaited, or lost (a fill-pending way whose tag a
  double-bit error destroyed), and each of them frees only at the end of a
  lock, at a B response or by a driver action. The miss then takes an
  evictable way outside its mask that is not held, chosen as in
  Replacement, and parks only if the set has none. This fallback is the one
  case in which a function allocates outside its mask.
* a prefetch with no evictable way in its mask is dropped and counted as a
  prefetch drop. Prefetches never use the fallback.

A miss that claims its way follows the same rules and keeps the claimed way
until it binds its PID, whatever happens to its mask meanwhile. A claimed
way is fill-pending, so the misses that would take it park on it like on any
other fill-pending way and are woken when the claim's fill installs it. The
claim still binds, because it binds ahead of the unclaimed entries of the
retry queue and the last free PID is kept for it (Isolation).

For example, function 1 has CQC mask 0x1 and every other function 0xF. Held
host reads of function 0 take all 32 CQC PIDs, and a read of function 1 to
set 7 claims way 0. While the held fills return, misses of function 1 to set
7 go to the retry queue as long as at most one PID is free, and park on way
0 once two are free, while the first PID freed goes to the claim. The
claim's read goes out, its install wakes one parked miss, which takes way 0
in turn, and so on until every miss is answered.
Maintenance requests have no function. They never allocate, and their
``func`` is ignored.

The function of a request inside the block:

* a translation gives its function to every MPT and MTT read of its walk,
  directory lines included,
* a QPC prefetch takes the function of its doorbell hint,
* an MTT next-line prefetch takes the function of the read that triggered
  it.

The mask is looked up from the function at every grant, whether the
request is new, replayed from the retry queue or a woken parked miss. A
request granted two or more cycles after the access phase of the APB write
that changed a mask uses the new mask, and one granted earlier may use
either. Widening a mask therefore helps misses already in the retry queue
at their next grant, and parked misses at their next wake-up. Narrowing a
mask never moves a line.

A WAY_MASK write that would leave any cache's field zero is refused with
PSLVERR and changes nothing, so every function can always allocate. The
reserved bits of the write are ignored.

Wake-ups and the held way
~~~~~~~~~~~~~~~~~~~~~~~~~

A parked miss remembers the ways it waits for: its mask at the S3 that
parked it, or all four ways if it parked under the fallback. A close of a
chain on a way of its set (an install, a failed fill that leaves the way
invalid, or an install of a locked line) wakes it only if that way is one
of those it waits for. When such a close comes, the way is held for one
parked miss of the set that waits for it, and only that miss is woken.
Such a miss is chosen only if it is parked, not already woken, and holds
no other way, so a miss holds at most one way. Until the woken miss reaches
S3, no other miss, claim or prefetch takes the way, while hits to the line
in it still hit. The woken miss is offered to the front end whatever the
write-back slots.

At the woken miss's S3 its held way counts as an ordinary way of its mask
if its mask still has it, and the miss chooses its victim as above. The
hold ends at that S3, except that a miss that parks again only because its
held way has a hit at S4 or S5 that may refetch it keeps the hold and is
offered again. A
hold that ends without the way being taken wakes the misses parked on the
set that wait for that way, as the close would have. A held way counts like
a fill-pending way for the choice between parking and the fallback, since
either its install or the end of its hold wakes the misses parked on it.

A miss that parks at the clock edge of a close of a way it waits for, in
its set, is woken by that close as in release 1.0, although it does not
get the hold. An unlock, the end of a write-back's mark or an invalidate in
the set wakes every miss parked on it, as before.

For example, functions A and C both have QPC mask 0x1, so they share way 0
of every set. A's miss to set 9 parks because way 0 is fill-pending for C.
When C's fill installs way 0, the way is held for A's miss, so C's next miss
to set 9, even if granted a cycle earlier, parks behind it instead of taking
way 0 again.

Holds go round-robin over the cache's PIDs: each goes to the first eligible
PID after the one last chosen, in any set. While no other set of the cache
has parked misses, a parked miss therefore gets a hold within as many
closes of the ways it waits for as the cache has PIDs, because each close
moves the choice past at least one PID ahead of it. Holds in other sets
move the round-robin order, so with several sets parked no bound in closes
is given, and a parked miss is not shown to be answered if closes in other
sets keep taking the order past it. ``make targets`` reports the longest
wait of a parked miss, in cycles, in its split-mask runs. A close whose way
a hit locks before the woken miss reaches S3 does not count toward the
bound.

Where requests meet
-------------------

==================================================  ===================================================
Case                                                Outcome
==================================================  ===================================================
Two misses to one line, any clients                 one host read, the second merges onto the chain
Requests to a line whose fill is pending            merged in grant order, answered from the fill
Write to a line whose fill is pending               merged, applied in grant order at release, the
                                                    line is installed dirty
Read of a line in the write-back buffer, no chain   answered from the buffer at ``t+5``
Write or second miss to a line in the write-back    opens a chain whose read is issued only after
buffer                                              the write-back's B response
Miss when at most one PID is free                   claims its way and binds the next free PID, or
                                                    waits in the retry queue and replays once two
                                                    are free (Isolation)
Two requests to one line both in the retry queue    stay in grant order
Miss to a set with no evictable way                 parks with its PID until a way frees, later misses
                                                    to the same line merge behind it
Hit and released response due on one client port    the hit takes the port, the released response
in one cycle                                        waits (and the client's next grant is skipped)
Two chains complete in the same cycle               released one after the other, order free
Fills from several caches                           R beats interleave freely, no cache refuses R
Write-backs from several caches                     AW order free between caches
Requests of one client to two caches                independent, no order
Writes to one line from several requesters          applied in grant order (Per-line order)
Request of another client to a locked line          waits behind the lock, applied after the unlock in
                                                    grant order (Locks)
Read-lock of a line whose fill is pending           merges, takes the lock when the release reaches
                                                    it and is answered when the walk closes (Locks)
Write-unlocks on several lanes in one cycle         the lowest-numbered client is granted first
Forced unlock and the owner's write-unlock          the first granted releases the lock, and a later
                                                    write-unlock gets ST_LOCK_ERR (Maintenance)
Prefetch and a client request to one line           the client merges onto the prefetch's chain, a
                                                    prefetch of a line being fetched is dropped
Request and an invalidate, write back all or flush  the command's place among requests granted while
of its line                                         it runs is free (Maintenance)
Invalidate of a dirty line whose write-back awaits  waits for that B, then writes the line back again
B                                                   (Maintenance)
Maintenance write-back with every write-back slot   line left cached and dirty, command completes
poisoned                                            with host error (Maintenance)
Request waiting in the retry queue or a wait queue  ST_POISONED at its replay or wake, also after the
when its line's write-back fails                    driver's invalidate has freed the slot (Errors)
Translation walk and a client write to its MPT or   each walk read sees the entry as of its own grant
MTT entry                                           (Translation)
Scrub and a request to the same set                 the scrub changes no entry, and ECC and scrubber
                                                    says how an error both find is counted
Register write and an event in the same cycle       the event wins for IRQ_STATUS, ERR_RECORD and
                                                    MAINT_ERROR, the write wins for a counter
                                                    (Registers document)
==================================================  ===================================================

Resource exhaustion never refuses a request once it has been granted, and
never loses one. A full resource shows up as request ready low (credits,
retry slots, write queue) or as added latency (PIDs, write-back slots, ways).

Locks
-----

QPC clients can lock a line so that a read-modify-write sequence on a QP
(for example a PSN update by the TX engine) is not interleaved with another
client's. A client locks with OP_READ_LOCK on its request port and unlocks
with OP_WRITE_UNLOCK on its unlock lane. The line is index ``i`` of QPC, and
the QP number is that index.

Taking and holding a lock

* A read-lock takes effect at its place in grant order like a read. It
  returns the entry with ST_OK and its client becomes the line's owner. A
  locked line is never evicted.
* Requests of the owner to its locked line (read, write) take effect at
  once and are answered at ``t+5``, whatever waits behind the lock or in the
  retry queue.
* Requests of other clients to the line, and maintenance requests, that are
  granted while the lock is held wait behind the lock. Each takes a PID.
  They take effect after the unlock, in grant order. A prefetch of a locked
  line is dropped.
* The write-unlock merges its data under its mask like a write, leaves the
  line dirty and unlocked, and answers ST_OK with the entry after the write
  at ``t+5``. The requests waiting behind the lock are then released as a
  chain, timed from ``t+4`` as for a fill.

A read-lock can itself wait, behind a fill or behind another client's lock.
When the release reaches it, it takes the lock and the release goes on
through the chain, serving the new owner's own later entries in order. The
other clients' entries stay linked behind the new lock. A read-lock whose
fill fails gets ST_HOST_ERR and takes no lock. A read-lock of a poisoned line
gets ST_POISONED and takes no lock.

Lock rules

Each client may hold one lock in QPC, counted from the grant of its
read-lock. The record is cleared when the lock is released by its
write-unlock or a forced unlock, or when the read-lock is answered with an
error.

==================================================  ==============================
Request                                             Outcome
==================================================  ==============================
OP_READ_LOCK while the client's record is set       ST_LOCK_ERR at ``t+5``
OP_WRITE_UNLOCK of a line the client does not own   ST_LOCK_ERR at ``t+5``
OP_WRITE_UNLOCK with a different index              ST_LOCK_ERR at ``t+5``
OP_WRITE_UNLOCK before the read-lock is answered    ST_LOCK_ERR at ``t+5``
==================================================  ==============================

Ownership is judged at the request's S3, in grant order. A client must send
its write-unlock only after it has taken the read-lock's ST_OK response. An
unlock granted while a read-lock of its client is unanswered is refused with
ST_LOCK_ERR, even if that read-lock goes on to take the lock. The lock then
stays held, and the client sends its unlock again. A read-lock is unanswered
up to and including the first cycle in which its response can be at the
port. That is ``t+5`` of its grant, or of its replay from the retry queue,
for one answered at S5, and the cycle after the release engine sends the
response for one that waited behind a fill or a lock. With response ready
high and nothing else queued for the client, this is the cycle of the
read-lock's handshake, so every unlock sent before the client has taken the
response is refused. When the response waits in the client's FIFO, an
unlock granted before the handshake may already be judged by ownership and
answered ST_OK.

For example, client 2 read-locks QPC index 9 (granted in cycle 40, a hit)
and sends its write-unlock, granted in cycle 42. The unlock is answered
ST_LOCK_ERR in cycle 47 and writes nothing, the read-lock is answered ST_OK
in cycle 45, and client 2 holds the lock until an unlock granted in cycle 46
or later.

A client may send requests to the line while its read-lock still waits.
They take effect in grant order after the read-lock, as the owner's, and
their latency is not fixed. Those that wait in the retry queue (for want of
a PID) are applied once the lock is taken. A read-lock answered at the close
of a walk holds its response until they have been applied. A read-lock that
itself waited in the retry queue and hits on its replay is answered at
``t+5`` of that replay, possibly before them. In both cases the owner's
unlock lane is not granted while any of them waits, so the unlock that
follows cannot pass them. A request of the owner that is granted
before the read-lock's response has left may also wait in the retry queue
behind such requests, and is then not answered at ``t+5``. Requests of the
owner granted after that response are answered at ``t+5``.

A request of another client to a locked line whose write-back has failed
is answered ST_POISONED at ``t+5`` (see Errors) instead of waiting behind the
lock, so it can leave ahead of requests granted before it that wait there.
Requests of other clients that were already waiting behind the lock when
the write-back failed are answered ST_POISONED when the unlock releases
them while the slot is still poisoned, because only the owner's requests
may reach the cached copy of a poisoned line. Once the driver's invalidate
has freed the slot they are served with the unlock's line, which is
current, since the invalidate leaves a locked line cached. A request of
another client that waits in the retry queue instead, for want of a PID,
is answered ST_POISONED at its replay like any request that waited through
the failure (Errors). The owner's own requests to the line are applied as
usual.

The model can follow a locked line with an owner and a queue of deferred
requests. A request is applied at once when the line has no owner or comes
from the owner, and is appended to the queue otherwise. A write-unlock
clears the owner and then replays the queue in order under the same rule,
so a read-lock met in the queue makes its client the owner and the entries
of other clients behind it stay queued.

Example. Client 0 read-locks QPC index 5 (hit, granted in cycle 10, ST_OK at
15). Client 1 writes index 5 in cycle 12 and waits. Client 0 writes index 5
in cycle 14, which takes effect at once, and write-unlocks in cycle 20 with
a third value. Client 1's write is applied after that, and its response
(no later than cycle 28 on an idle engine) carries client 0's unlock data
merged with client 1's bytes.

Client obligations

A client that uses locks must:

1. take every response in finite time, without waiting for any request to be
   granted,
2. send the write-unlock of every lock in finite time after the read-lock's
   response, without waiting for any other response from any cache.

Freedom from deadlock
~~~~~~~~~~~~~~~~~~~~~

We show that with these obligations and a host that answers every
transaction, every lock is released and every granted request is answered.
The argument rests on four facts of the design, each named here with the RTL
that makes it true (Architecture, Locks, has the detail).

F1. A client waiting for a lock holds none in that cache. ``sb_lock_table``
keeps one record per client. It is set at the S3 of the client's read-lock
(``s3_pend_i``, or ``s3_take_i`` on a hit) and cleared only by the client's
write-unlock (``s3_clear_i``) or an error answer to that read-lock
(``fail_i``, or ``s3_clear_i`` for ST_POISONED at S3). ``sb_s3_resolve``
answers ST_LOCK_ERR to every new read-lock whose client has a record
(``lock_err``), so a client whose read-lock waits neither holds another lock
nor waits for one.

F2. The owner's write-unlock needs no PID, no retry slot and no fill. It comes
on its own lane (``unlock_valid_i``), is exempt from the retry-slot check
(``lock_owner_unlock_i`` of ``sb_frontend``), and is resolved at step 2 of
``sb_s3_resolve`` as an owner request (``s3_owner_o``, a compare of registered
records), ahead of the retry-queue and CAM matches. It is applied to the
locked way and answered at S5, and a chain behind the lock gets the merged
line at S4 (``unlock_rel_valid_i`` of ``sb_mshr``) with no PID of the
unlock's own. Its grant waits for two more things, and neither depends on the
owner or on the requests behind its lock: room in the MSHR's two-entry unlock
stage (``unlock_stage_free_o``), which drains in every cycle without a fill
beat, and the absence of owner entries of its client in the retry queue
(``own_wait_o`` of ``sb_retry_queue``), which replay with no PID and ahead of
the queue's head once the lock is held.

F3. A chained request never blocks its client's request port. A request that
merges (``CMD_APPEND``) or waits behind a lock (``CMD_LOCK``) gives back its
credit at S3 (``credit_ret_valid_o`` of ``sb_tag_pipe``), so the client can
go on issuing, its write-unlock included. The request port is held back only
while the client's own unlock lane waits (``unlock_held`` in
``sb_frontend``), which F2 bounds.

F4. The arbiter grants every requester within a bounded time.
``sb_frontend`` serves the retry replay, then wake-ups, then the unlock
lanes, then the weighted round-robin (``sb_wrr_arbiter``), which gives every
requester a grant within the sum of the other weights. Only one replay is in
flight at a time (``in_flight_q`` of ``sb_retry_queue``) and it lets one new
request go first, and wake-ups are bounded by the PIDs parked.

Proof. Take a lock on line L held by client A. If A's read-lock hit, it was
answered at ``t+5``. Otherwise the release engine took the lock in a walk,
which never waits for a client (a response that finds its FIFO full is
parked in the line RAM), and answered the read-lock at the walk's close, or
later once A's owner entries had left the retry queue. Those entries need
only a replay slot, their client's room and the data write queue, all of
which free without A's unlock. So the answer reaches A in finite time, since
A takes responses by obligation 1, and by obligation 2 the write-unlock then
becomes valid in finite time. It needs a grant, a response credit, stage room
and no owner entry of A (F2). A's credits are held by responses on their way
to A's port, or already in its FIFO, and A takes them by obligation 1, so a
credit frees in finite time. The unlock lane is served ahead of A's request
port, and that port is not granted while the unlock waits, so none of A's new
requests takes the freed credits, and the only other users are replays of
A's requests already in the retry queue. Those are at most the queue depth,
and each gives its credit back at S3 or when its response is taken. So the
unlock gets a credit and, by F4, a grant in finite time. It resolves at S3
without waiting for the chain or the retry queue, so the lock is released.
Hence every lock is released in finite time.

Now take any granted request R that waits. It waits for one of five things.
A fill arrives because the host answers every read and every write-back
that the read may wait for. The release engine walks one entry per cycle
and never waits for a client. A lock is released by the paragraph above. A
way of a full set becomes evictable when a fill there completes or a lock
there is released. A PID or a retry slot is freed when a chain closes or a
response is taken, and both happen once fills and unlocks have come. The
only way to close a cycle of waits would be through locks, with an owner
waiting for a lock that someone else holds. By F1 a client that waits for a
lock holds none, and by obligation 2 and F3 the owner's unlock depends on no
other response or grant of its own. So the wait-for relation has no cycle,
and every chain of waits ends in a fill or an unlock, each of which comes in
finite time. Every granted request is therefore answered, and by F4 every
valid request is granted.

Note that the same holds with every PID of QPC chained behind one lock,
which is the case F2 exists for. Without the separate lane the unlock would
sit in the retry queue behind requests that wait for it.

Maintenance commands run one at a time, so a line of a command must not
wait for something that only a later command can give. A write-back slot
is such a thing once every slot of the cache is poisoned, and so is a miss
that waits for a way or a PID, because a way may need a slot for its dirty
victim and parked misses hold PIDs. Once every slot is poisoned, a line that
would wait for a slot, for such a miss or for its fetch is left as it is
instead (Maintenance). A line of a command then waits only for a B
response, for a chain that the command met before every slot was poisoned,
or for the end of a lock, which obligation 2 bounds. So the invalidates
that free poisoned slots can always run.

Way masks add four things to the argument. First, a miss whose mask has no
evictable way parks only while a way of its mask is fill-pending or held,
and those ways close or end their hold in finite time (the second point
below), which wakes it. If no way of its mask is fill-pending or held, the
fallback lets it take any evictable way of the set that is not held,
exactly as without masks, so a locked, poisoned, marked or lost way never
makes a function wait longer than it would wait with the reset masks.
Second, a held way is held only until the S3 of the one miss it was held
for. That miss is a woken parked miss, which is offered whatever the
write-back slots and which the front end grants ahead of new requests (F4),
and it keeps the hold past that S3 only while the way has a hit at S4 or
S5, which lasts two cycles. So a hold ends in finite time and at most
delays other misses of the set. Third, a parked miss waits for the closes
of its own ways, or of any way under the fallback, and the end of an
untaken hold, an unlock or an invalidate in its set still wakes it, so it
is woken by every event that can give it a way. Fourth, the bound on a
parked miss's wait holds only while no other set has parked misses (Way
partitioning), so the argument shows that the cache as a whole makes
progress, not that every parked miss is answered when closes in other sets
keep passing it over.

A fill-pending way can also be a way claimed by a miss that waits in the
retry queue for a PID, and misses park on it with their PIDs. Claims add
three facts, which together show that every claim binds in finite time, so
that its fill starts and the misses parked on its way are woken.

C1. Requests resolved at S3 never hold the last PID. ``sb_pid_pool`` raises
``spare_o`` while two or more PIDs are free, and S3 takes a PID only under it
(``pid_free`` of ``sb_cache``). Only a bind takes the last one. So whenever
no PID is free, at least one is held by a claimed miss that has bound. Its
fill and release need only the host and its client, so that PID comes back
in finite time.

C2. A claimed entry is never held up for long by an unclaimed one. It binds
from behind an unclaimed head whenever that head cannot replay
(``pass_claim`` and ``head_waits`` of ``sb_retry_queue``), which is always
the case with one PID free, and claims are picked in queue order. With two
or more PIDs free the head replays first, and it then leaves, or is sent
back for a reason that ends in finite time, or S3 takes PIDs until one is
left. So a claim binds once the finitely many claims ahead of it have bound
and a PID is free.

C3. A bind is turned away only in a cycle in which S3 issues a command, and
then S3 may take no PID in the next cycle (``bind_refused_q`` of
``sb_cache``). S3 then issues a command only for a woken parked miss, which
takes no PID. While the bind is offered in consecutive cycles and turned
away, no request takes a PID, so no new chain starts, the closes and other
events that wake parked misses run out, and a cycle without a command comes
in finite time. The offer itself is interrupted only by a replay in flight,
which resolves at its S3, or by an entry already selected from the side,
which is taken or dropped, so it resumes in finite time.

The oldest entry, when it has not claimed, is not starved by the claims
that pass it while a write-back slot is free. Then no new miss claims
(``claim_block_o`` of ``sb_retry_queue``), so the claims queued bind and
leave, and with none left it replays once two PIDs are free, as any head
does. While no slot is free, new misses may claim and take the last PID as
it comes back, so a head whose PIDs come back one at a time waits until a
slot frees. With every slot poisoned that is the driver's invalidate, as for
the requests that wait for a slot (Errors).

Errors
------

==============================================  ===========================  =================================
Case                                            Status                       Side effects
==============================================  ===========================  =================================
Opcode not accepted on that port                ST_UNSUPPORTED at ``t+5``    none
``index`` at or above the table size            ST_RANGE_ERR at ``t+5``      none
Lock rule broken                                ST_LOCK_ERR at ``t+5``       none
SLVERR or DECERR on any beat of a fill          ST_HOST_ERR to every entry   chained writes dropped, way back
                                                of the chain                 to invalid, error record, irq
SLVERR or DECERR on a write-back's B            ST_POISONED to the chain     line kept poisoned until a driver
                                                waiting on it and to every   invalidate, error record, irq
                                                later request to the line
Double-bit ECC error on a clean line            none, the line is refetched  counted, error record, irq
Double-bit ECC error on a dirty line            ST_POISONED from then on     counted, error record, irq
Single-bit ECC error                            none, data corrected         counted, error record, irq
==============================================  ===========================  =================================

A failed fill is judged only when every beat of every piece has arrived, so
the status is given once, at release, and the PID is not reused before. If
the beats carry different errors the record keeps the first. The chain's
writes are answered ST_HOST_ERR and never reach the line, and a later
request to the line opens a new chain with a new host read.

A failed write-back means the host does not hold the line's latest data. The
block keeps that data in its write-back slot, never returns it, and never
fetches stale host data in its place. Every request to the line, from a
chain that was waiting for the B response or granted later, is answered
ST_POISONED at ``t+5`` or at release. Only a driver invalidate of that index
clears it. After that the line is fetched from the host again as it is,
without the lost write.

A request to the line that still waits when the B fails is answered
ST_POISONED as well, whether it waits in the chain on that write-back, in
the retry queue, or as a miss parked in its set's wait queue (with the
requests chained behind it). This holds even
when the driver's invalidate frees the slot before the request is replayed
or woken, because the request is placed before the invalidate. Requests
granted after the invalidate completed see the host copy, and those granted
while it runs may be answered either way. The same holds for a slot kept
poisoned after a double-bit error in a dirty victim, and for a dirty line
poisoned in its way by a double-bit error, which the driver's invalidate or
a flush drops.

A poisoned write-back slot is freed only by a driver invalidate of its index.
Until then, once all write-back slots of a cache are poisoned, a miss whose
victim is dirty waits in the retry queue or in its set's wait queue, and the
unclaimed requests behind it in the retry queue wait with it. Misses that
need no write-back slot still complete, with a PID at S3 or by claiming
their way and binding a PID past the waiting entries (Isolation). The
invalidate is resolved ahead of those requests (see Maintenance), so the
driver can always free the slots. A maintenance command never waits for
such a slot, since a line it cannot write back is left as it is (see
Maintenance).

Host port
---------

Each cache has an ID in the top three bits of every AXI ID: QPC 0, CQC 1,
SRQC 2, MPT 3, MTT 4. A read carries ``{cache, PID}`` with the 7-bit PID of
the chain head. A write carries ``{cache, slot}`` with the write-back slot
in the low seven bits. QPC and MPT have 32 slots, CQC and SRQC 16 and MTT
64, so the slot field runs from 0 to one less than that count.

The host address of a line is the table base plus the line index times the
line size (256 B for QPC, 64 B otherwise), modulo 2\ :sup:`64`. A QPC line
is four beats, the others one. Every burst is INCR with 64-byte beats and
whole-line transfers, so write strobes are all ones. A burst that would cross
a 4 KB boundary is split there into pieces issued in address order under the
same ID. Only QPC lines can be split, and only when the QPC base is not
256-byte aligned. For example, with the QPC base at ``0x1000_0040`` line 15
sits at ``0x1000_0F40`` and is read as three beats at ``0x1000_0F40``
(ARLEN 2) and one at ``0x1000_1000`` (ARLEN 0), both with ARID 0x00p where
``p`` is the PID. A split write-back gets one B per piece and fails if any of
them fails.

The host model must respect these rules of the block:

* RREADY and BREADY are high in every cycle out of reset, and the block never
  refuses a beat.
* R beats of different IDs may interleave, and reads of different IDs may
  return in any order. Beats of one ID return in order, as AXI requires.
* At most one read of a line is in flight at a time, counted from the first
  AR handshake to the last R beat.
* No read of a line is issued while a write-back of that line awaits its B
  response.
* At most one write-back of a line is in flight. A line whose write-back
  awaits B is neither evicted nor written back again until B returns.
* An ID is reused only after every beat (or B) of its previous use has
  returned. In particular a PID is reused only after its fill is complete
  and, for a chain head, after the chain has closed and the head's response
  has left.
* AR and AW order between caches is free. W beats follow AW order, and may
  be driven before their AW handshake.

Reset
-----

The block has one clock domain and one reset. ``rst_ni`` asserts
asynchronously. Inside, it is released through a two-stage synchronizer, so
the logic leaves reset at the second rising edge of ``clk_i`` after
``rst_ni`` rises. Call the cycle that starts at that edge ``r``.

* While in reset, and until cycle ``r``, every ready output
  (``X_req_ready_o``, ``qpc_unlock_ready_o``, ``xl_req_ready_o``,
  ``db_ready_o``, ``s_apb_pready``, ``m_axi_rready``, ``m_axi_bready``) is
  low and every valid output and ``irq_o`` is low. No port accepts a
  transfer while the logic behind it is in reset.
* From cycle ``r`` the PID pool, every queue and every line state is
  usable. A request valid in cycle ``r`` is granted in ``r`` (if it wins
  arbitration) and answered like any other. Registers hold their reset
  values from the register map, so with a table size of zero that first
  request is answered ST_RANGE_ERR at ``r+5``.
* Every line is invalid after reset and every counter is zero. Dirty data
  held at reset is lost.
* A reset in mid-traffic abandons everything. Requests granted before it get
  no response, and AXI transactions outstanding at reset are abandoned. The
  host interconnect and host model must therefore be reset with the block,
  and the model must drop all its expectations at reset.

Translation
-----------

The translation unit turns a memory key and virtual address into a physical
address. It reads the MPT entry of the key through the MPT cache, checks the
request against it, and walks zero to two levels of MTT through the MTT
cache. It is requester 6 of those two caches and holds up to 16 walks.

Request ``xl_req_t`` and response ``xl_rsp_t``

===============  =============  =================================================
Field            Bits           Meaning
===============  =============  =================================================
``func``         ``[169:164]``  PCIe function of the requester, 0 to 63
``tag``          ``[163:156]``  returned unchanged
``key``          ``[155:124]``  memory key, ``key[31:8]`` is the MPT index
``pd``           ``[123:100]``  protection domain of the requester
``access``       ``[99:96]``    rights needed, bit 0 local read, 1 local write,
                                2 remote read, 3 remote write
``virt_addr``    ``[95:32]``    first byte
``length``       ``[31:0]``     bytes, 0 is taken as 1
===============  =============  =================================================

===============  =============  =================================================
Field            Bits           Meaning
===============  =============  =================================================
``tag``          ``[75:68]``    the request's tag
``status``       ``[67:64]``    ``xl_status_e``
``phys_addr``    ``[63:0]``     physical address of ``virt_addr``, zero unless
                                XL_OK
===============  =============  =================================================

Translation status codes (``xl_status_e``)

====================  =====  ====================================================
Status                Value  Returned when
====================  =====  ====================================================
XL_OK                 0      the walk found the physical address
XL_INVALID_KEY        1      the MPT entry does not match the key, or its level
                             count or index is out of range
XL_PD_MISMATCH        2      the protection domains differ
XL_ACCESS_DENIED      3      a requested right is missing from the MPT entry
XL_OUT_OF_BOUNDS      4      the access leaves the region or crosses a page
XL_NOT_PRESENT        5      an MTT entry is not present or out of range
XL_HOST_ERR           6      a cache read of the walk got ST_HOST_ERR
XL_POISONED           7      a cache read of the walk got ST_POISONED
====================  =====  ====================================================

A port accepts a request when a walk slot is free and its client has fewer
than four translations accepted whose responses it has not yet taken. A
response taken in cycle ``c`` gives its port room from cycle ``c+1``. A
walk holds its slot until its response is taken, so at most 16
translations are accepted and not yet taken. The
six ports are served round-robin, one request a cycle. Responses leave in any
order and their latency is not fixed. The port behaves otherwise like a
client response port, except that no response owns it at a fixed cycle, so
a response on it stays until taken.

Walk
~~~~

Write ``m`` for the MPT entry, ``L`` for ``max(length, 1)``, ``off`` for
``virt_addr - m.virt_base``, ``ps`` for ``m.page_shift``, the page number
``p = off >> ps`` and the page offset ``o = off & (2^ps - 1)``. All sums are
exact, without wrap, except the final physical address, which is taken
modulo 2\ :sup:`64`.

1. Read MPT index ``key[31:8]``.
2. Check, in this order, and return the first failure:

   ==============================================  =================
   Check                                           Failure
   ==============================================  =================
   ``m.valid`` is 1 and ``m.key`` equals ``key``   XL_INVALID_KEY
   ``m.levels`` is 0, 1 or 2                       XL_INVALID_KEY
   ``m.pd`` equals ``pd``                          XL_PD_MISMATCH
   ``access & ~m.access`` is zero                  XL_ACCESS_DENIED
   ``virt_addr >= m.virt_base``                    XL_OUT_OF_BOUNDS
   ``virt_addr + L <= m.virt_base + m.length``     XL_OUT_OF_BOUNDS
   ``off >> ps`` equals ``(off + L - 1) >> ps``    XL_OUT_OF_BOUNDS
   ==============================================  =================

3. Find the address by level count:

   ======  ======================================================================
   Levels  Physical address
   ======  ======================================================================
   0       ``m.phys_base + off``, with no MTT access
   1       read MTT entry ``e = m.mtt_index + p``, then ``(e.address << 12) + o``
   2       read the directory entry ``d = m.mtt_index + (p >> 3)``, then the leaf
           entry whose index has bits [23:3] from ``d.address[23:3]`` and bits
           [2:0] from ``p[2:0]``, then ``(leaf.address << 12) + o``
   ======  ======================================================================

A directory entry names an MTT line of eight leaf entries, so the leaf read
stays within one line, and directory lines are cached in MTT like any other
line. Bits of ``d.address`` above bit 23 are ignored. An MTT entry read with
``present`` clear, or an MTT index that does not fit in 24 bits, gives
XL_NOT_PRESENT.

The status of each cache read maps as follows, and ends the walk:

=====================  ===================  ===================
Cache status           From MPT             From MTT
=====================  ===================  ===================
ST_RANGE_ERR           XL_INVALID_KEY       XL_NOT_PRESENT
ST_HOST_ERR            XL_HOST_ERR          XL_HOST_ERR
ST_POISONED            XL_POISONED          XL_POISONED
=====================  ===================  ===================

Example. An MPT entry with ``virt_base`` 0x7000_0000, ``length`` 0x10_0000,
``page_shift`` 12, ``levels`` 2 and ``mtt_index`` 64. A read of 256 bytes at
0x7001_2340 gives ``off`` 0x1_2340, ``p`` 0x12 and ``o`` 0x340. The
directory entry is 64 + 2 = 66. If it holds ``address`` 800 (0x320) the leaf
is 0x320 | 2 = 802, and if that holds ``address`` 0x12345 the result is
0x1234_5340.

Each cache read of a walk is an ordinary read of requester 6 and sees the
entry as of its own grant. A walk is not atomic: a client write to the MPT
entry or to an MTT entry between the walk's reads is seen by the later reads
only. Status values 8 to 15 are never returned.

Prefetcher
----------

The prefetcher fetches lines the pipelines are about to use. It never
produces a response and never changes an entry, so the only things a test
can see are extra host reads, the hits they cause and the drop counter.

* A doorbell hint is a QP number and a function. ``db_ready_o`` is high in
  every cycle out of reset. The hint enters an eight-entry queue and is
  dropped if the queue is full. Each queued hint becomes an OP_PREFETCH of
  that QPC index from requester 7, with the hint's function, and is offered
  to QPC until it is granted.
* For MTT the prefetcher watches the line of every read granted at the MTT
  cache, from clients and from the translation unit, and keeps the last four
  distinct lines seen. An access to line ``k`` while line ``k-1`` is among
  them can queue a prefetch of line ``k+1``. The prefetcher skips lines it has
  queued lately and offers an MTT prefetch only after a cycle in which no other
  requester asked for MTT, so that it takes no grant slot from the clients.
  The prefetch carries the function of the read of line ``k``.

A prefetch is resolved at S3 like a request. It fetches its line only as a
miss that finds a PID outside the reserve (more free PIDs than the PID
reserve register, and at least two), an evictable way in its function's
mask (see Way partitioning) and, for a dirty victim, a free write-back
slot. A prefetch whose index is out of range does nothing and is not
counted. Any other prefetch that does not fetch its line (present, locked,
being fetched, in the write-back buffer or poisoned, or lacking a PID
outside the reserve, a way of its mask or a write-back slot) is dropped and
counted in PREFETCH_DROP, as is a hint or MTT prefetch that finds its queue
full. A prefetch never enters the retry queue or a wait queue. A fetched
line is installed clean, and client requests to it that arrive meanwhile
merge onto its chain as usual. A host error on a prefetch fill is recorded
like any other.

Whether and when an MTT next-line prefetch is queued is free. The model
must accept extra reads of lines, within the host port rules above.

Maintenance
-----------

The driver queues maintenance commands through registers. The engine runs
them one at a time in queue order and issues their work into the caches as
requester 8, at its own weight. A command completes when every line it
touched is resolved and every write-back it caused has its B response. It
then sets the completion status in its register and raises the maintenance
interrupt if enabled. The command queue, its depth and what a full queue or
an unconfigured cache does are in the Registers document (Maintenance).

=====================  ==============================================================
Command                Effect
=====================  ==============================================================
Invalidate index       Drops the line of that index in one cache. A dirty line is
                       written back first. A poisoned line or write-back slot is
                       dropped without a write-back.
Invalidate range       Invalidate of every line from a first to a last index, in
                       increasing order. Indices beyond the table size are skipped.
Write back all         Writes back every dirty line of one cache, which stays valid
                       and clean. Locked lines are written back as they stand and
                       stay locked.
Flush all              Write back all, then invalidate every line of one cache.
                       Flush all frees no poisoned write-back slot, whether or not
                       its line is still cached. Only an invalidate of the index
                       frees it.
Force unlock           Releases the QPC lock on the line of a QP number (below).
=====================  ==============================================================

Completion status is OK, or host error when a write-back caused by the
command failed. In that case the line is left poisoned as for any failed
write-back, and a second invalidate drops it.

A write-back needs a free write-back slot. While a slot of the cache is
busy (its B is awaited) the command waits for one, since that slot will
either free or be poisoned. Misses of the clients take freed slots too, so
no bound is given on that wait. Once every slot of the cache is poisoned, no
slot frees before a driver invalidate, which would queue behind the command.
So a line that the command would write back then is left as it is: still
cached, dirty and with its data, and requests see it as if the command had
not reached it. Nor does the command wait for a line that is still being
fetched when it reaches it, or whose miss waits for a way or a PID, since
that wait may need a slot in turn. Such a line is left as it is as well.
The command still waits for a lock to end. Each line left counts as a failed
write-back, and the command goes on with its other lines and completes with
host error. This holds for invalidate, invalidate range, write back all and
flush all. A line left is neither poisoned nor recorded in the error record,
and the command issues no write-back of it, so a dirty line that a failed
command reached was left exactly when no write-back of it was issued while
the command ran.

To finish the job the driver frees the poisoned slots and runs the command
again. The error record names only the first failed write-back, so the
driver can free them all with an invalidate range over the whole table. That
range also writes back the dirty lines it reaches once a slot is free, so
the host must accept writes again first.

For example, SRQC (16 slots) holds 20 dirty lines and the host answers
every write with SLVERR. A flush all of SRQC writes back 16 of them and
drops them, and their failed B responses poison all 16 slots. It drops
every clean line, leaves the other 4 dirty lines cached and completes with
HOST_ERR. Requests to the 16 lines are answered ST_POISONED until the
driver invalidates them, and requests to the 4 lines hit with their latest
data.

Invalidate meeting other requests

* An invalidate that meets a pending fill marks the chain, so its waiters
  are served from the fill but the line is not installed. If writes in the
  chain dirtied the line it is written back instead of installed.
* Requests granted after an invalidate see host memory as of the
  invalidate. They form a new chain whose read is issued only after the old
  chain has closed and, if it wrote the line back, after that B response.
  This holds for every write-back an invalidate or flush causes, so a read
  of such a line is never served from the write-back buffer.
* Write back all skips fill-pending lines, whose chains install them later.
  It waits on a line whose earlier write-back still awaits B. Flush all
  waits on fill-pending and locked lines like an invalidate.
* An invalidate of a dirty line whose earlier write-back still awaits B
  (after write back all, for example) waits for that B. It then writes the
  line back again and completes after the second B, so two write-backs of
  one line are never in flight.
* An invalidate of a locked line waits behind the lock like another
  client's request, so the driver should force-unlock first.
* The driver must not invalidate a QPC line, or flush QPC, while a read-lock
  of the line may still be in flight (Protocol models, rule 7). It forces
  the unlock and stops the QP's lock traffic first. Plain reads and writes
  of the line may go on. An invalidate that met a pending chain holding a
  waiting read-lock would leave the line locked in one way while requests
  granted after the invalidate fetch it into another. An invalidate of an
  index whose write-back slot is poisoned is allowed all the same, since
  only it frees the slot. It meets no chain, and a read-lock of the line
  that still waits is answered ST_POISONED and takes no lock.
* An invalidate of an index whose write-back slot is poisoned, and a forced
  unlock, are resolved at S3 ahead of the retry-queue and CAM matches and are
  exempt from the retry-slot check, so they cannot wait behind the requests
  they are meant to clear.

Because the maintenance grant is internal, the model places a command
after every request granted before the command was queued and before every
request granted after it completed. For requests in between, either place
is correct. Data is never changed by an invalidate, write-back or flush,
except that dropping a poisoned line makes the host copy current again.

Forced unlock

The command carries a QP number ``q``. If QPC line ``q`` is locked, the lock
is released as by a write-unlock with an empty mask: the line stays dirty,
the owner's lock record is cleared, and the requests waiting behind the lock
are released. The owner's later write-unlock gets ST_LOCK_ERR. If the line
is not locked the command does nothing. A read-lock of ``q`` that has not
been answered yet, whether it waits in a chain or its hit is at S4 or S5,
is not affected and can take the lock later.

ECC and scrubber
----------------

Tags are protected by SECDED per way and data by SECDED per 64-bit granule.
Errors are found when a request or the scrubber reads the array.

=====================================  ==========================================================
Error                                  Outcome
=====================================  ==========================================================
Single-bit, tag or data                Corrected on the fly and in the array, the response is
                                       correct and on time, counted, error record ERR_ECC_SINGLE
Double-bit data, clean line            Line invalidated, the request goes to the retry queue and
                                       is answered ST_OK after a refetch, counted, error record
                                       ERR_ECC_DOUBLE
Double-bit data, dirty line            Line poisoned: every request to it gets ST_POISONED at
                                       ``t+5`` until a driver invalidate drops it, counted, error
                                       record ERR_ECC_DOUBLE
Double-bit tag                         Way invalidated, counted, error record ERR_ECC_DOUBLE with
                                       the set number
=====================================  ==========================================================

A poisoned line is never evicted and never written back, so its data is not
lost silently, and it stays in its way until invalidated. A double-bit tag
error on a dirty way loses that line's data, because the line it belonged to
is no longer known, and the error record tells the driver.

The scrubber scrubs one line, one way of one set, in a cycle with no grant,
at the rate set in its register (zero stops it). A scrub checks the tag
fields of every way of the set and, unless the line waits in the data write
queue (below), the data of its own line, so a full sweep of a cache takes
one period per line, four per set (see Registers). It
handles errors as above with no request involved. It changes no entry and so is invisible
to the model except through counters, records and dropped clean lines.

Tests inject errors through the simulation models of the RAM wrappers, which
can flip stored bits. A flip in a bank word whose line waits in the data
write queue is overwritten when the queue drains and is never reported, so
a test flips bits only once the line has reached its bank, for example
after a few idle cycles of the cache.

Which words are checked

* A request checks the tag field of every way of its set whose state is not
  invalid, unless it has an early status from the grant (range or opcode).
  A request right behind a tag write to the same set (a miss, or a tag
  correction) takes the word from the pipeline and finds no error in it.
* A request checks the data of the line it takes from its bank, for a hit
  or a dirty victim. Lines taken from the data write queue, the pipeline or
  the write-back buffer are not checked. A request right behind a hit on the
  same way takes that hit's line, and with it a double-bit error found in it.
  It neither counts nor records that error again. Nor does a request two
  behind such a hit, which reads the same word from the bank (it finds the
  error, and is answered or refetched as the hit was).
* The scrubber checks tag fields as a request does, and the data of its
  line when the line's way is clean, dirty or locked and the line's bank
  holds its latest copy. A scrub reads the bank at its S3, three cycles
  after its slot. It skips the data check when the data write queue holds
  a line for that way in that cycle (an install, a write or a corrected
  line not yet in the bank), or when a request granted one or two cycles
  before the slot queues one for the way at its own S5, in the scrub's S3
  or S4. It then counts, records, corrects, poisons and drops nothing for
  the line's data, and makes its tag check as usual. The line's data is
  checked by the scrub of a later sweep that finds the bank up to date, so
  a line written more often than the queue drains it may go unchecked by
  the scrubber for many sweeps. Requests that take such a line from the
  queue do not check the bank word either.

The ECC counters count words: one per tag field or data granule found in
error. A read that finds both kinds records ERR_ECC_DOUBLE. A corrected tag
word is written back at once. A request's corrected line goes back through
the data write queue when the queue has room beyond the install's spare
entry. Otherwise the error stays and is corrected, and counted, again by
the next read. The scrubber writes its line back when the line has
single-bit errors only, and only when no write to the cache is queued or
in S4 or S5 and no hit on the same set is in S4. It counts the corrected
granules only when it writes the line back, so a line it leaves is counted
on the pass that corrects it. Every double-bit error it finds is counted.

A single-bit data error that a request and the scrubber both read before
either correction reaches the bank is counted once. A request ahead of the
scrub holds the scrubber's write-back and count as above. The two requests
right behind the scrub read the word before the scrubber's corrected line
has left S5, so they do not count single-bit errors in the line the
scrubber corrects. A single-bit error whose correction was skipped is still counted
again by a later read.

A double-bit tag error in a way whose line has something in flight is
counted and recorded like any other, but the way is handled as follows:

* A locked way keeps its state and its line. The lock record names the
  line and the way, so the block restores the tag from it, and the line stays
  cached once, under its own tag. The owner's requests and its write-unlock
  are applied to the locked line at ``t+5``, other clients' requests to the
  line wait behind the lock, and a request to the index that the corrupted
  tag names does not see the locked way. It is resolved as if that way held
  another line (a hit if the index is cached in another way, a miss
  otherwise), and never waits behind the lock. After the unlock the line is
  found under its own tag.
* A fill-pending way keeps its state, and so does one whose chain an
  invalidate has hidden. Requests to the line that arrive before the fill
  completes are handled as if there were no error, so no second chain opens
  for the line. The chain is served from the fill, but its line is not
  installed, because its tag is no longer known. Writes in the chain are lost
  with it, as for a dirty way. Until the fill completes, the way matches no
  request, so a request to the index that the corrupted tag names is
  resolved as if that way held another line. This includes the request that
  finds the error.
* When the chain of that fill-pending way hands the lock to a waiting
  read-lock at its close, the line is installed locked instead, and is then
  found through the lock record as above.
* A fill-pending way whose chain was released by a write-unlock (or a forced
  unlock) after write back all had sent the line, with its B still due or
  failed, is handled like any fill-pending way: the chain is served and the
  line is not installed. No miss takes the way until the B has returned, and
  a failed B poisons the line in its write-back slot as for any failed
  write-back.
* A clean or dirty way whose write-back awaits its B response is invalidated
  as usual, but no miss takes it until that B has returned. If the B fails,
  the line is poisoned in its write-back slot as for any failed write-back,
  and the way is free.

For example, client 1 holds the lock on QPC index 0x205 in way 2 of set 5,
and a request of client 3 to index 0xe05 of the same set finds a double-bit
error in way 2 whose corrupted tag names 0xe05. The error is counted and
recorded with set 5. Client 3's request misses and fetches 0xe05 into
another way. Client 1's writes and its write-unlock are applied to 0x205 in
way 2, and a read of 0x205 by client 4 waits behind the lock and is answered
with the unlock's data, with no host read of 0x205.

A double-bit data error in a line locked before the request is counted and
recorded but changes no way state. A request that finds it is answered
ST_POISONED. A dirty victim with a double-bit data error is not written
back. Its write-back slot is kept poisoned, as after a failed write-back,
so every request to the line is answered ST_POISONED until a driver
invalidate frees the slot.

Refetch of a clean line

The line is read and checked at S4, a cycle after S3 has resolved the
request as a hit, and the outcome of the check is taken at S5. A hit that
finds a double-bit data error in a line that was clean at its S3 drops the
line at S5 and goes to the retry queue from there. Its response at ``t+5``
is not sent, and it keeps its response credit in the retry queue like a
request sent there at S3. Its replay misses, opens a chain with a new host
read (or merges onto one opened meanwhile) and is answered ST_OK with the
host's data. A write is applied under its mask to the refetched line, so
its response and the line show the host's data merged with the write. It
enters the retry queue ahead of any request granted after it. The grant
keeps a retry slot for every request in S1 to S5, so the push always finds
room.

Example. QPC line 0x41e is clean in its way and two bits of one granule are
flipped. Client 2 reads index 0x41e, granted in cycle 400. At S4 (cycle 404)
the data check finds the double-bit error, and at S5 (cycle 405) the way is
invalidated, the read enters the retry queue and nothing is answered. The replay
misses, and client 2 gets ST_OK with the host's entry one host round trip
later. ECC uncorrected counts one, the error record shows ERR_ECC_DOUBLE for
index 0x41e, and the read counts as a miss when its replay resolves.

The requests around it see the following:

* The two requests right behind it on the same way (granted one and two
  cycles after it) have read its line too, and go to the retry queue at
  their own S5, behind it, whatever their client. The same holds for the
  next request behind those, and so on. Their writes are not applied before
  the refetch, and the refetched line is installed dirty only if one of them
  writes.
* A request to the line whose S3 comes after the push finds the way invalid
  and the line in the retry queue, and goes to the retry queue behind it. So
  requests to the line still take effect in grant order.
* A request that took the way at S3 in the cycle of the invalidation, a miss
  to another line of the set or a claim, keeps it, because the S3 state write
  wins. The dropped line counts as an eviction.
* A miss or claim whose victim is that way, after a write among the hits
  that refetch has made it dirty, does not take it while the hit is at S4 or
  S5 (granted one or two cycles after the hit). It goes to the retry queue
  and takes a way on its replay. A write back all, flush or invalidate that
  would write the way back in those cycles comes back to it later. Neither
  writes the line back nor poisons a write-back slot, because the host copy
  is current.
* A hit that itself was a replay keeps its place in the retry queue and is
  replayed again from there.
* A translation-unit request is refetched like a client's. A prefetch never
  hits and maintenance commands do not read a clean line, so neither meets
  the error. When the scrubber finds the same error first, it drops the
  line and the request misses. When both find it, both count it.

A read-lock hit takes its lock at S3, so a read-lock that finds a double-bit
error gives the lock back at its S5. On a clean line it goes to the
retry queue like a read, with its lock record left pending, and takes the
lock when its replay is answered ST_OK after the refetch. On a dirty line
the line is poisoned and the read-lock is answered ST_POISONED at ``t+5``
and takes no lock, as for a line poisoned earlier. Requests of the owner
right behind it take the line from it and share its outcome. A request of
another client whose S3 comes in the read-lock's S4 or S5 cycle (granted
one or two cycles after the read-lock), on that line's way, goes to the
retry queue instead of waiting behind the new lock, whether or not the
read-lock finds an error. On its replay it waits behind the lock if the
lock was kept, or is answered ST_POISONED if the line was poisoned, so in
that case it is not answered at ``t+5``. A forced unlock of the line whose
S3 comes in those cycles finds no lock and does nothing, as if it had come
before the read-lock (see Forced unlock). On a clean line the read-lock
then takes the lock after the refetch, and its client's write-unlock is
answered ST_OK.

Counters, error records and interrupts
--------------------------------------

Each cache counts these events in 32-bit counters that wrap:

===============  ==========================================================
Counter          Counts
===============  ==========================================================
hit              requests resolved at S3 as a hit, an owner request or a
                 write-back-buffer read
miss             requests that open a chain (a parked miss counts once)
merge            requests appended to a chain, behind a fill or a lock
eviction         valid lines replaced by a miss
ECC corrected    single-bit errors corrected
ECC uncorrected  double-bit errors
prefetch drop    prefetches dropped at S3, and hints and MTT prefetches that
                 find their queue full (QPC and MTT only, see Prefetcher)
===============  ==========================================================

A request sent to the retry queue, at S3 or at S5, is counted when its
replay resolves. A miss that claims its way counts as a miss at once, and a
woken parked miss does not count again. Early statuses and maintenance
requests count in none of them. A request answered ST_POISONED at ``t+5``
counts in none of the first four, also when a hit finds a double-bit error
in a dirty line. A request that opened or joined a chain counts as a
miss or a merge whatever status the chain ends with.

Each cache also counts hits per function, in 64 counters of 32 bits that
wrap. They count the events of the hit counter, each under the function of
its request: client and translation requests answered as hits, owner
requests and write-unlocks that release their lock. No request answered
ST_LOCK_ERR is a hit, whether it was a write-unlock or a refused
read-lock, since early statuses count in no counter. Prefetches never count as hits, and maintenance
has no function. The 64 counters of a cache therefore add up to its hit
counter once the cache is idle. They run at most eight cycles behind the
events, like the event counters, so a test that writes a counter must do
it while no request of that cache is in flight.

The error record keeps the cache, index and kind (``err_kind_e``) of the
first error after it was last cleared. The index is the entry index of the
line's first entry, or the set number for a tag error. Later errors only set
its overflow bit.

Errors fall in four classes, each with a bit in the error enable, interrupt
status and interrupt enable registers: fill error, write-back error,
single-bit ECC error and double-bit ECC error (poisoned lines included). An
error whose class is disabled in the error enable register is neither
recorded nor flagged. Any other error sets its class's status bit, which
stays set until the driver writes one to it, and a new error in the same
cycle wins over the clear. ``irq_o`` is high while a status bit and its
enable bit are both set. The maintenance engine adds a fifth class for a
completed command.

Throughput
----------

With a fixed host latency of 333 cycles, client traffic only and the way
masks at reset, each cache must accept every offered request at these
loads, measured one cache at a time: one request per cycle for QPC, MPT and MTT and one per two cycles for
CQC and SRQC, with miss rates up to 15% (30% for MTT). The figure reported
is the number of cycles in which an offered request was refused.

A refused request stays valid, and its client's later requests wait behind
it. At one request per cycle the cache has no spare grant, so a single
cycle without a client grant leaves one request behind for the rest of the
run, and that request is refused in every later cycle. The figure counts
every such cycle.

A miss that finds no PID it may take but has its way keeps the way and
waits in the retry queue for a PID, which it takes without a second pass
through the pipeline, so it costs no grant slot. Replays of other retried
requests (merges and parked misses with no PID, misses that may not claim
because the oldest entry waits for a PID, misses with no free write-back
slot) still take grant slots, and each one can refuse an offered request at
one request per cycle.

Misses wait for a PID in the retry queue, and a cache refuses a request for
want of a retry slot only once the misses it holds, with a PID or waiting
for one, reach its miss capacity. Other requests that wait in the retry
queue (a request behind a waiting entry of its line, for example) count as
misses here, and a miss counts until its PID has been taken again, one or
two cycles after its response has left.

=========  ====  ===========  ==============
Cache      PIDs  Retry slots  Miss capacity
=========  ====  ===========  ==============
QPC        64    40           98
CQC        32    40           66
SRQC       32    40           66
MPT        64    40           98
MTT        128   48           170
=========  ====  ===========  ==============

For example, 98 QPC misses to distinct lines whose victims are clean,
offered back to back with no other miss outstanding, are all granted at one
request per cycle, however long the host takes to answer them. The capacity
is six standard deviations or more above the mean number of misses in flight
at the loads above.

With the ways split between functions a miss finds fewer ways, so misses
park more often and each wake-up takes a grant slot. No target is set for
split masks. The long throughput runs report, as measured figures, the
refused cycles of QPC with two functions sharing the load and a two-two and
a one-three split of the ways, with the longest wait of a parked miss. The
statement above on the data write queue is made for the reset masks
only. At those loads, with 30% writes and lines spread over
the banks, the data write queue also never refuses a write for room and
never asks for an idle cycle.

Rules from the protocol models
------------------------------

The rules listed in the Protocol models document (Rules the models needed)
belong to this specification. The table shows where this page states each of
them for the ports. The rules marked internal concern the engine's own
tables and add nothing at the ports beyond what this page gives.

=====  ==========================================================  ==================================
Rule   Subject                                                     Stated in
=====  ==========================================================  ==================================
1      read-lock answered when the walk that took the lock closes  Latency (Chain release), Locks
2      write-unlock without the lock answered ST_LOCK_ERR          Locks (Lock rules)
3      write-back buffer serves a read only with no chain open     Maintenance
4      failed B poisons the chains waiting on that write-back      Errors
5      marked chain that dirtied the line keeps its way            internal
6      completion of an invalidate                                 Maintenance
7      no invalidate of a QPC line that may still be locked        Maintenance
8      read-lock answered with an error takes no lock              Locks
9      forced unlock that finds no lock does nothing               Maintenance (Forced unlock)
10     write back all and locked or fill-pending lines             Maintenance
11     failed B of a line that is still cached                     Errors, Locks
12     wake-ups of a parked miss                                   Replacement
13     retry head replays when a PID and a write-back slot are     Isolation, which differs (below)
       free
14     requests behind a double-bit error found at S4              ECC and scrubber (Refetch of a
                                                                   clean line)
15     write-back buffer data read at S3                           internal
16     data write queue counted at the grant                       Arbitration
17     prefetches dropped rather than queued                       Prefetcher
18     release engine takes no lock while a held answer waits      internal, Locks for the answer
19     owner entries leave the retry queue with no PID             Locks
=====  ==========================================================  ==================================

Rule 13 describes the models. In the RTL the retry head waits for a
write-back slot only when it was sent back for want of one, as Isolation
says, so that poisoned write-back slots cannot stop misses that need none.

Registers
---------

The register map, with addresses, fields, reset values and access types, is
in the Registers document and the C header ``sw/include/sb_regs.h``. APB
transfers complete with no wait states out of reset, and an access to an
unmapped address answers PSLVERR. Tests need these registers:

=================================  =============================================  ==============
Register                           Use                                            Reset
=================================  =============================================  ==============
Table base (low and high), x5      byte address of each table, 64-byte aligned    0
Table size, x5                     entries in each table                          0
WEIGHT0, WEIGHT1                   arbiter weight of each of the nine requesters  1 each
PID_RESERVE                        PIDs that prefetches cannot take               8
ERR_RECORD, ERR_INDEX              error record: valid, overflow, kind, cache,    empty
                                   index
ERR_ENABLE                         error classes recorded                         all enabled
IRQ_STATUS, IRQ_ENABLE             interrupt status (write one to clear) and      0
                                   enable per class
WAY_MASK, x64                      way mask of each cache for each function       all ways
FUNC_HIT, x5 x64                   hits of each function at each cache            0
=================================  =============================================  ==============

The scrubber interval, the event counters and the maintenance command queue
are listed there too. Tables must be configured before traffic. Changing a
table base or size while requests to that cache are in flight gives no
defined result. Because table sizes reset to zero, every request before the
driver configures a table is answered ST_RANGE_ERR.
