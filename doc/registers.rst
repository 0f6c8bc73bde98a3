Registers
=========

The register block sits on an APB3 slave port with a 12-bit byte address and
32-bit data. Every register is one aligned 32-bit word. Transfers complete
with no wait states once the block is out of reset, and ``s_apb_pready`` is
low while it is in reset, so a transfer started then waits. An access to an
address that holds no register answers PSLVERR, reads as zero and writes
nothing. That includes unaligned addresses and the reserved ranges of the
map.

Writes to read-only registers and to read-only fields are ignored without an
error. Reserved bits read as zero.

Map
---

=======================  ===================  ======  ===============  ==========================================
Offset                   Name                 Access  Reset            Contents
=======================  ===================  ======  ===============  ==========================================
0x000                    ID                   RO      0x5342_0101      block identifier and version
0x010                    IRQ_STATUS           W1C     0x0              pending interrupt per error class
0x014                    IRQ_ENABLE           RW      0x0              interrupt enable per error class
0x020                    ERR_ENABLE           RW      0xF              error classes that are recorded
0x024                    ERR_RECORD           mixed   0x0              first error: valid, overflow, kind, cache
0x028                    ERR_INDEX            RO      0x0              index of the recorded error
0x040                    WEIGHT0              RW      0x1111_1111      arbiter weights of requesters 0 to 7
0x044                    WEIGHT1              RW      0x1              arbiter weight of requester 8
0x048                    PID_RESERVE          RW      0x8              PIDs that prefetches cannot take
0x100 + 0x10 * c         TABLE_BASE_LO        RW      0x0              table base of cache ``c``, bits 31:6
0x104 + 0x10 * c         TABLE_BASE_HI        RW      0x0              table base of cache ``c``, bits 63:32
0x108 + 0x10 * c         TABLE_SIZE           RW      0x0              table size of cache ``c`` in entries
0x200                    MAINT_CMD            WO      \                queues a maintenance command
0x204                    MAINT_FIRST          RW      0x0              first index, or the QP number
0x208                    MAINT_LAST           RW      0x0              last index of a range
0x20C                    MAINT_STATUS         RO      0x0              queue state and last completion
0x210                    MAINT_ERROR          W1C     0x0              sticky completion errors
0x214 to 0x2FC           (reserved)           \       \                reserved, answers PSLVERR
0x300                    SCRUB_INTERVAL       RW      0x0              cycles between two scrubbed lines
0x304 to 0x3FC           (reserved)           \       \                reserved, answers PSLVERR
0x400 + 0x20 * c + 4k    COUNTER              RW      0x0              event counter ``k`` of cache ``c``
0x4A0 to 0x7FC           (reserved)           \       \                reserved, answers PSLVERR
0x800 + 4 * f            WAY_MASK             RW      0x000F_FFFF      way masks of function ``f``
0x900 to 0x9FC           (reserved)           \       \                reserved, answers PSLVERR
0xA00 + 0x100 * c + 4f   FUNC_HIT             RW      0x0              hits of function ``f`` at cache ``c``
0xF00 to 0xFFC           (reserved)           \       \                reserved, answers PSLVERR
=======================  ===================  ======  ===============  ==========================================

The cache number ``c`` is the cache ID of the AXI port: QPC 0, CQC 1, SRQC 2,
MPT 3 and MTT 4. So the MPT table size is at 0x138. The word at
``0x10C + 0x10 * c`` is not mapped.

The five caches share the weights and the PID reserve.

Identifier
----------

ID (0x000)

=======  =========  ======  =======  ==========================================
Bits     Field      Access  Reset    Meaning
=======  =========  ======  =======  ==========================================
31:16    MAGIC      RO      0x5342   the letters "SB"
15:8     MAJOR      RO      1        major version
7:0      MINOR      RO      1        minor version
=======  =========  ======  =======  ==========================================

Tables
------

Each cache reads its entries from a table in host memory. The host address
of line ``n`` is the table base plus ``n`` times the line size (256 bytes for
QPC, 64 bytes for the others). The base must be 64-byte aligned, so bits 5:0
of TABLE_BASE_LO are not stored and read as zero. For example, a QPC table at
0x0000_0012_3400_0040 is set by writing 0x3400_0040 to 0x100 and 0x12 to
0x104.

TABLE_SIZE counts entries, and for MTT that means 8-byte MTT entries, not
lines. A request whose index is not below the size is answered ST_RANGE_ERR.
The sizes reset to zero, so every request is a range error until the driver
has set up the tables. Tables must be set up before traffic, since changing
a base or size while requests to that cache are in flight gives no defined
result.

TABLE_BASE_LO (0x100 + 0x10 * c)

=======  =========  ======  =======  ==========================================
Bits     Field      Access  Reset    Meaning
=======  =========  ======  =======  ==========================================
31:6     BASE_LO    RW      0        table base, bits 31:6
5:0      \          RO      0        reserved, the base is 64-byte aligned
=======  =========  ======  =======  ==========================================

TABLE_BASE_HI (0x104 + 0x10 * c)

=======  =========  ======  =======  ==========================================
Bits     Field      Access  Reset    Meaning
=======  =========  ======  =======  ==========================================
31:0     BASE_HI    RW      0        table base, bits 63:32
=======  =========  ======  =======  ==========================================

TABLE_SIZE (0x108 + 0x10 * c)

=======  =========  ======  =======  ==========================================
Bits     Field      Access  Reset    Meaning
=======  =========  ======  =======  ==========================================
31:0     SIZE       RW      0        entries in the table
=======  =========  ======  =======  ==========================================

Arbitration
-----------

Each cache arbitrates over nine requesters: clients 0 to 5, then the
translation unit (6), the prefetcher (7) and the maintenance engine (8). A
requester with weight ``W`` can take up to ``W`` grants in a row while it
keeps asking, after which the next asking requester is served. A weight of
0 acts as 1, so no requester can be shut out. With every weight at its reset
value of 1 the arbiter is a plain round-robin.

WEIGHT0 (0x040)

=======  =========  ======  =======  ==========================================
Bits     Field      Access  Reset    Meaning
=======  =========  ======  =======  ==========================================
31:28    W7         RW      1        prefetcher
27:24    W6         RW      1        translation unit
23:20    W5         RW      1        client 5
19:16    W4         RW      1        client 4
15:12    W3         RW      1        client 3
11:8     W2         RW      1        client 2
7:4      W1         RW      1        client 1
3:0      W0         RW      1        client 0
=======  =========  ======  =======  ==========================================

WEIGHT1 (0x044)

=======  =========  ======  =======  ==========================================
Bits     Field      Access  Reset    Meaning
=======  =========  ======  =======  ==========================================
3:0      W8         RW      1        maintenance engine
=======  =========  ======  =======  ==========================================

PID_RESERVE (0x048)

=======  =========  ======  =======  ==========================================
Bits     Field      Access  Reset    Meaning
=======  =========  ======  =======  ==========================================
7:0      RESERVE    RW      8        free PIDs that a prefetch must leave
=======  =========  ======  =======  ==========================================

Errors and interrupts
---------------------

Errors fall into four classes, and the same bit stands for a class in
ERR_ENABLE, IRQ_STATUS and IRQ_ENABLE.

=====  ==============  ==========================================================
Bit    Class           Error kinds (``err_kind_e``)
=====  ==============  ==========================================================
0      FILL            ERR_FILL_SLVERR (0), ERR_FILL_DECERR (1)
1      WRITE_BACK      ERR_WB_SLVERR (2), ERR_WB_DECERR (3)
2      ECC_SINGLE      ERR_ECC_SINGLE (4)
3      ECC_DOUBLE      ERR_ECC_DOUBLE (5)
=====  ==============  ==========================================================

An error whose class is disabled in ERR_ENABLE is neither recorded nor
flagged. Any other error sets its class bit in IRQ_STATUS and, if the record
is empty, fills the record. ``irq_o`` is a level, high while any IRQ_STATUS
bit is set together with its IRQ_ENABLE bit.

The record keeps the first error after it was last cleared. A later error
only sets OVERFLOW. When several errors arrive in one cycle and the record
is empty, the lowest-numbered cache is recorded and OVERFLOW is set as
well. Several errors of one cache in one cycle are ordered by their source
in the cache: fill, write-back, tag ECC of a request, data ECC of a
request, tag ECC of the scrubber, data ECC of the scrubber. The first of
them is recorded and OVERFLOW is set. Writing 1 to VALID empties the record and clears OVERFLOW, and
an error in the same cycle as that write is recorded. KIND, CACHE and
ERR_INDEX keep their last values after the clear, so software should read
them only while VALID is set.

IRQ_STATUS and IRQ_ENABLE have a fifth bit, MAINT (bit 4), which is set at
every completion of a maintenance command. It is not an error class, so
ERR_ENABLE has no bit 4 and the error record does not see it.

IRQ_STATUS bits are cleared by writing 1 to them. An error or completion in
the same cycle as the clear leaves its bit set.

ERR_ENABLE (0x020), IRQ_STATUS (0x010), IRQ_ENABLE (0x014)

=======  ===========  ============  =====================================================
Bits     Field        Reset         Meaning
=======  ===========  ============  =====================================================
4        MAINT        0             maintenance command completed (IRQ_STATUS and
                                    IRQ_ENABLE only, reserved in ERR_ENABLE)
3        ECC_DOUBLE   see the map   double-bit ECC errors, poisoned lines included
2        ECC_SINGLE   see the map   corrected single-bit ECC errors
1        WRITE_BACK   see the map   SLVERR or DECERR on a write-back
0        FILL         see the map   SLVERR or DECERR on a fill
=======  ===========  ============  =====================================================

ERR_RECORD (0x024)

=======  =========  ======  =======  ==========================================
Bits     Field      Access  Reset    Meaning
=======  =========  ======  =======  ==========================================
10:8     CACHE      RO      0        cache of the recorded error
6:4      KIND       RO      0        ``err_kind_e`` of the recorded error
1        OVERFLOW   RO      0        another error came after the recorded one
0        VALID      W1C     0        the record holds an error
=======  =========  ======  =======  ==========================================

ERR_INDEX (0x028)

=======  =========  ======  =======  ==========================================
Bits     Field      Access  Reset    Meaning
=======  =========  ======  =======  ==========================================
23:0     INDEX      RO      0        entry index of the line's first entry, or
                                     the set number for a tag error
=======  =========  ======  =======  ==========================================

Scrubber
--------

Each cache has a scrubber that scrubs one line at a time, in a cycle in
which its front end grants nothing. A scrub checks the tag word of the
line's set, all four ways, and the data of the line unless the line's
latest copy is not yet in its bank (Interface, ECC and scrubber). After
reset the scrubber starts at way 0 of set 0 and takes way 0 of every set
in increasing order, then way 1 of every set, and so on, wrapping after
the last way of the last set. One register paces the scrubbers of all
five caches.

SCRUB_INTERVAL (0x300)

=======  =========  ======  =======  ==========================================
Bits     Field      Access  Reset    Meaning
=======  =========  ======  =======  ==========================================
15:0     INTERVAL   RW      0        cycles per line scrubbed, 0 stops
                                     the scrubbers
=======  =========  ======  =======  ==========================================

A scrubber scrubs one line in each period of INTERVAL cycles, so a full
sweep of a cache takes as many periods as it has lines (sets times four
ways). It uses the first cycle of the period in which its front end grants
nothing, and asks for a cycle with no grant only when the period ends
without one. It waits while the data write queue asks for or takes a cycle
of its own, and it scrubs at most one line in six cycles, so values below
6 act as 6. An ask that has to wait is made as soon as it may, and the next
period starts in the cycle after it. For example, an INTERVAL of 1,000
scrubs all 2,048 QPC lines in about two million cycles (6.1 ms at
333 MHz), and checks each QPC tag word four times in that sweep. It takes
at most one grant slot in a thousand, none when the cache has a cycle
without a grant in each period.

A write to INTERVAL does not move the walk, which goes on with the next
line in its order (way 0 of every set from set 0, then way 1, and so on).
The period under way ends as soon as it has lasted as long as the new
value, which may be at once, and writing 0 stops the scrubbers where they
are.

Event counters
--------------

Each cache has seven 32-bit counters that wrap. The events are defined in
the interface specification (Counters, error records and interrupts).

======  ================  ======================================================
``k``   Counter           Offset in the block of cache ``c`` (0x400 + 0x20 * c)
======  ================  ======================================================
0       HIT               0x00
1       MISS              0x04
2       MERGE             0x08
3       EVICTION          0x0C
4       ECC_CORRECTED     0x10
5       ECC_UNCORRECTED   0x14
6       PREFETCH_DROP     0x18
======  ================  ======================================================

The word at 0x1C of each block is not mapped. A write sets a counter to the
written value, and an event of the same cycle is then not counted. Counters
run a few cycles behind the events (eight at most), so software that needs
exact figures reads them while the cache is idle. For example, the MTT
merge counter is at 0x400 + 0x20 * 4 + 0x08 = 0x488.

Way masks
---------

Each of the 64 PCIe functions has a register of way masks, one 4-bit field
per cache. Bit ``w`` of a field allows the function's misses at that cache
to allocate way ``w``. The interface specification (Way partitioning) gives
the rules, including the fallback outside the mask when every way of the
mask is locked, poisoned or lost.

WAY_MASK (0x800 + 4 * f)

=======  =========  ======  =======  ==========================================
Bits     Field      Access  Reset    Meaning
=======  =========  ======  =======  ==========================================
19:16    MTT        RW      0xF      ways of MTT
15:12    MPT        RW      0xF      ways of MPT
11:8     SRQC       RW      0xF      ways of SRQC
7:4      CQC        RW      0xF      ways of CQC
3:0      QPC        RW      0xF      ways of QPC
=======  =========  ======  =======  ==========================================

A write that leaves any of the five fields zero is refused with PSLVERR and
changes nothing, so every function keeps at least one way in every cache.
Bits 31:20 are reserved and ignored on a write, so they never cause
PSLVERR. A request granted two or more cycles after the write's access phase
uses the new masks. For example, to give function 5 ways 2 and 3 of
QPC and leave it every way elsewhere, write 0x000F_FFFC to 0x814.

Per-function hit counters
-------------------------

FUNC_HIT (0xA00 + 0x100 * c + 4 * f) counts the hits of function ``f`` at
cache ``c``, as the interface specification defines them (Counters, error
records and interrupts). Each is a 32-bit counter that wraps, and a write
sets it to the written value, so an event of the same cycle is then not
counted. Like the event counters, they run at most eight cycles behind the
events. For example, the MTT hits of function 63 are at 0xA00 + 0x400 +
0xFC = 0xEFC.

Maintenance
-----------

The driver queues maintenance commands by writing MAINT_FIRST and MAINT_LAST
as the command needs them, then MAINT_CMD. The write to MAINT_CMD takes a copy
of both, so the driver may set them up for the next command at once. The
queue holds four commands, counting the one that runs. Commands run one at a
time in queue order, and each completes as the Maintenance section of the
interface specification says. At completion the engine updates MAINT_STATUS,
and sets bit 4 (MAINT) of IRQ_STATUS.

========  ================  ======================  ==================================
OP        Command           MAINT_FIRST             MAINT_LAST
========  ================  ======================  ==================================
1         Invalidate        entry index             not used
2         Invalidate range  first entry index       last entry index
3         Write back all    not used                not used
4         Flush all         not used                not used
5         Force unlock      QP number (QPC only)    not used
========  ================  ======================  ==================================

A range covers every line that holds an entry from MAINT_FIRST to MAINT_LAST,
so for MTT it works on whole lines of eight entries. Entries at or above the
cache's TABLE_SIZE are skipped, and a range whose MAINT_LAST is below
MAINT_FIRST does nothing. Either way the command completes with status OK.

A write to MAINT_CMD is refused with PSLVERR, and nothing is queued, when the
queue already holds four commands (MAINT_STATUS.FULL), when OP is not one of
the values above, when CACHE is 5 or more, or when OP is 5 and CACHE is not
QPC. The driver can poll FULL, or count completions in DONE, to avoid the
first case.

A command to a cache whose TABLE_SIZE is zero when the command starts is not
run. It completes at once with status NOT_CONFIGURED, raises the MAINT class
like any completion, and sets MAINT_ERROR.NOT_CONFIGURED. This keeps the
queue moving when a driver flushes a cache that it never set up.

MAINT_CMD (0x200), write only, reads as zero

=======  =========  ======  =======  ==========================================
Bits     Field      Access  Reset    Meaning
=======  =========  ======  =======  ==========================================
10:8     CACHE      WO      \        cache number ``c``
2:0      OP         WO      \        command, from the table above
=======  =========  ======  =======  ==========================================

MAINT_FIRST (0x204), MAINT_LAST (0x208)

=======  =========  ======  =======  ==========================================
Bits     Field      Access  Reset    Meaning
=======  =========  ======  =======  ==========================================
23:0     INDEX      RW      0        entry index (QP number for a forced unlock)
=======  =========  ======  =======  ==========================================

MAINT_STATUS (0x20C)

=======  ===========  ======  =======  ==========================================
Bits     Field        Access  Reset    Meaning
=======  ===========  ======  =======  ==========================================
31:24    DONE         RO      0        commands completed since reset, modulo 256
17:16    LAST         RO      0        status of the last completed command:
                                       0 OK, 1 HOST_ERR, 2 NOT_CONFIGURED
10:8     COUNT        RO      0        commands queued, the running one included
1        FULL         RO      0        COUNT is four, a write to MAINT_CMD fails
0        BUSY         RO      0        a command runs
=======  ===========  ======  =======  ==========================================

A command completes with HOST_ERR when a write-back it caused got SLVERR or
DECERR on its B response. That write-back is also recorded as a write-back
error in the error record like any other. A command also completes with
HOST_ERR when a line it had to write back found every write-back slot of
the cache poisoned. That line is left as it was and nothing is recorded
(Interface, Maintenance).

MAINT_ERROR (0x210)

=======  ===============  ======  =======  ==========================================
Bits     Field            Access  Reset    Meaning
=======  ===============  ======  =======  ==========================================
1        NOT_CONFIGURED   W1C     0        a command completed NOT_CONFIGURED
0        HOST_ERR         W1C     0        a command completed HOST_ERR
=======  ===============  ======  =======  ==========================================

A completion in the same cycle as the clear leaves its bit set.

Example. To flush MTT and then invalidate QPC entries 16 to 31, write 4 |
(4 << 8) to MAINT_CMD, then 16 to MAINT_FIRST, 31 to MAINT_LAST and 2 to
MAINT_CMD. MAINT_STATUS.DONE goes up by two once both have completed.
