# Shadbush-CC

Shadbush-CC is the context and translation cache of a 400 Gb/s RoCEv2 NIC.
It keeps QPC, CQC, SRQC, MPT and MTT entries on chip in five instances of
one non-blocking cache engine, answers every hit exactly five cycles after
its grant, and fetches a missing line from the host once however many
requests wait on it. It is written in SystemVerilog for one clock of
333 MHz in ASAP7.

```
        6 clients x 5 caches (valid/ready)             APB       irq
             |     |     |     |     |                  |         ^
   +---------v-----v-----v-----v-----v----------+   +---v---------+---+
   |  sb_cache x5: QPC  CQC  SRQC  MPT  MTT     |   |     sb_csr      |
   |                                            |<--| table bases,    |
   |  front end: WRR grant, credits, parse      |   | sizes, weights, |
   |      |                                     |-->| error record    |
   |  tag pipe S1..S5 ---- hit at t+5 ------------> response router --> clients
   |      | miss / merge / retry / park         |   +-----------------+
   |  outstanding manager: CAM, next_pid chains,|
   |  line RAM, release engine, wait queue      |
   |      | fetch          ^ fill    | dirty victims
   |      v                |         v
   |  context adapter   write-back buffer       |
   +------|----------------^---------|----------+
          | AR             | R       | AW/W, B
   +------v----------------+---------v----------+
   |  sb_axi_master: RR over caches, 4 KB split  |
   +---------------------+----------------------+
                         | AXI4, 512-bit data, ID {cache, PID}
                     host memory (PCIe)
```

## Features

- One generic engine (`sb_cache`) with the configuration struct and the
  request and response types as parameters, instanced for QPC (2,048 x 256 B),
  CQC (1,024 x 64 B), SRQC (512 x 64 B), MPT (2,048 x 64 B) and MTT (4,096
  lines of eight 8-byte entries), all 4-way.
- Five-stage tag pipeline that never stalls: hits, hit-under-miss,
  byte-masked writes and forwarding between back-to-back requests to one set.
- Outstanding manager with 64, 32, 32, 64 and 128 PIDs: a target CAM on chain
  heads, `next_pid` chains with a tail pointer, one fetch per line, and a
  release engine that answers one chained request per cycle.
- Retry queue, per-set wait queue, data write queue, write-back buffer with
  poisoning on write errors, and a PID reserve for prefetches. A miss that
  finds no free PID keeps its way and takes a PID later without a second pass
  through the pipeline, so it costs no grant slot.
- AXI4 master shared by the five caches: PID in the AXI ID, 4 KB burst
  splitting, out-of-order and interleaved returns, SLVERR and DECERR.
- APB registers with table bases and sizes, arbitration weights, error record
  and interrupt, and a C register header in `sw/include/sb_regs.h`.
- SECDED on every tag field and 64-bit data granule, corrected on the fly
  within the five-cycle hit, a background scrubber per cache, and seven
  32-bit event counters per cache.

QPC locks (read-lock and write-unlock, each client with its own unlock lane)
are built, and so is the maintenance engine: a four-deep command queue in the
registers for invalidate, invalidate range, write back all, flush all and
forced unlock, issued into each cache as requester 8 at one line per granted
cycle. The build-status section of `doc/interface.rst` says which other
features are built.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL (`common/`, `cache/`, `top/`) and the file lists `sb_top.f` and `sb_cache.f` |
| `dv/tb/`, `dv/tests/` | reference model, cocotb environment and top-level tests |
| `dv/unit/mshr/` | unit testbench of the outstanding manager |
| `dv/mutants/` | planted-fault table and runner |
| `dv/coverage/` | exclusions of `make coverage`, each with its reason |
| `dv/formal/` | SymbiYosys harnesses (outstanding manager, lock table, mutant equivalence) |
| `dv/murphi/` | protocol models (`make model`) |
| `doc/` | interface, architecture, registers, design review, protocol models, test plan, timing |
| `syn/` | constraints, synthesis RAM mapping and engine tops |
| `sw/include/` | register header |
| `tools/` | everything that names the team's simulator, synthesis, router and equivalence tools |

## Building and testing

The test command is

```
bash .ci/run
```

It installs the Python packages into `build/venv`, stops if a tool that
comes with the machine is missing (the linters, the coverage reader,
SymbiYosys, Yosys with the slang plug-in and Yices), and runs `make ci`,
which is lint, test, elab, the enabled mutants, coverage and formal. With a
venv in place, the targets can be run one at a time:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build and on one engine |
| `make test SB_VENV=build/venv` | top-level and unit cocotb suites on the simulator |
| `make targets SB_VENV=build/venv` | the specification's targets at full length (outside CI, before a release) |
| `make elab` | the synthesis reader on the whole design: no latch, loop, undriven or multiply driven net |
| `make mutants SB_VENV=build/venv` | planted faults of the enabled units against their tests |
| `make model` | the two Murphi models (needs the `rumur` package; outside CI) |
| `make coverage SB_VENV=build/venv` | top-level and unit suites with line and branch coverage: at least 90% of the RTL's lines and branches, and every bin of the test plan's cover points hit (report in `build/coverage/`) |
| `make formal` | SymbiYosys proofs of the outstanding manager and the lock table |
| `make synth`, `make synth-engines` | full-size synthesis and timing (outside CI) |

The tools and their versions, and which tool runs each step, are listed in
`tools/README.rst`.

`make test` measures the targets over short runs (1,500 offered requests per
throughput mix, chains of nine, about 250 hits per cache) so that CI stays
near ten minutes. `make targets` measures them at full length and takes about
25 minutes, so it is run before a release and not in CI: at least 20,000
offered requests per throughput mix after 2,000 of warm-up, chains of every
length from 1 to the cache's PID count with clients ready and again over a
50%-miss background, and at least 5,000 hits per cache with every PID busy.
Its figures are written to `build/dv/targets_long.rst`.

## Measured results

Figures from the commit of this release, unless a row names another. The
specification's targets are in `doc/interface.rst`. The throughput mix with
30% writes is our own addition, because the specification does not fix the
share of writes. `make ci` took about seven minutes on a clean clone before
coverage and formal were added to it. Those two were timed on their own (rows
below), so the time of the whole `make ci` has not been measured.

| Figure | Target | Measured | Result | Make target |
|---|---|---|---|---|
| Hit latency over a 50% miss mix with every PID in use | exactly 5 cycles | 1,261 of 1,261 hits at t+5 over the five caches | pass | `make test` |
| nth chained response after the last fill beat, n = 1 to 9 | within n+3 cycles | n+3 for every n on every cache | pass | `make test` |
| Refused request cycles at the target load, 15% misses (30% for MTT), reads only | 0 | 0 on every cache | pass | `make test` |
| The same with 30% writes | 0 | 0 on every cache | pass | `make test` |
| Hit latency over a 50% miss mix, every PID in use, at least 5,000 hits per cache | exactly 5 cycles | 27,326 of 27,326 hits at t+5 (5,411 to 5,517 per cache), every cache at all its PIDs | pass | `make targets` (at ba9d4de) |
| nth chained response after the last fill beat, n = 1 to the PID count (64, 32, 32, 64, 128), clients ready | within n+3 cycles | n+3 for every n on every cache | pass | `make targets` (at ba9d4de) |
| The same over a 50%-miss background on other lines, the bound moved out by each cycle the client's port carried another response | within n+3 cycles plus those cycles | within the bound for every n on every cache | pass | `make targets` (at ba9d4de) |
| Refused request cycles at the target load over 20,000 offered requests after 2,000 of warm-up, reads only | 0 | QPC 19,420, CQC 85, SRQC, MPT and MTT 0 | miss | `make targets` (at ba9d4de) |
| The same with 30% writes | 0 | QPC 20,004, MPT 15,351, MTT 9,118, CQC and SRQC 0 | miss | `make targets` (at ba9d4de) |
| Top-level and unit tests | all pass | 147 passed, none failed (at 7c14503, before the merge that added test_decerr_fill_long_chain) | pass | `make test` |
| Write back all over a full QPC (2,048 lines), cycles per line, clean / all dirty | a line issued every granted cycle (test bound for clean lines: under 5); dirty reported | 1.01 / 10.88 | pass | `make test` |
| Flush all over a full QPC, cycles per line, clean / all dirty | the same | 1.01 / 10.88 | pass | `make test` |
| Top-level and unit tests | all pass | 74 passed, none failed | pass | `make test` |
| Planted faults, 30 rows | every row killed, or proved equivalent, at most two waived | 25 killed, 3 proved, 2 waived | pass | `make mutants` |
| Cover points of the test plan | reported | 26 cover points, bins never hit listed in `build/dv/cover_points.txt` | reported | `make test` |
| Clock, full-size synthesis, slow corner, layout estimate | 3.0 ns, no negative slack | +104 ps (whole design at 83c4eca); QPC engine +35 ps at the release commit | pass | `make synth`, `make synth-engine ENGINE=qpc` |
| The same, netlist before buffering | no negative slack | -1,963 ps whole design, -2,016 ps QPC engine (large nets not yet buffered) | miss | `make synth` |
| Line and branch coverage of the RTL, top-level and unit suites | 90% of lines and 90% of branches | lines 99.3% (2,135 of 2,150), branches 93.0% (10,820 of 11,633), one file excluded with its reason; 106 top-level and 22 unit tests passed; 29 minutes with the top-level build made beforehand (26 minutes), machine loaded | pass | `make coverage` |
| Cover points of the test plan, in the same run | every bin hit, or excluded with a reason | 196 of 197 bins hit, none excluded; the DECERR fill with nine or more waiters is never hit | fail | `make coverage` |
| Formal properties of the outstanding manager at 4 PIDs, with and without locks, and lock exclusion in the lock table | proved | all seven tasks passed (1-induction of the chain properties with and without the QPC lock walk, the lock table by 1-induction and abc pdr, and three cover tasks), from a clean clone with an empty HOME; 9 minutes in all with the machine loaded, tasks of 3 to 228 s | pass | `make formal` |
| Protocol models (Rumur) | no violation, no deadlock, each run under five minutes | four runs of the message and pipeline models, 5.4 to 27.5 million states, 13 to 167 s each, no error, every cover hit | pass | `make model` |

The maintenance figures are from the write to MAINT_CMD to the completion
seen in MAINT_STATUS, with the host answering every write after 333 cycles.
All dirty, the rate is set by the 32 write-back slots of QPC (about 350
cycles for every 32 lines), not by the engine.

Place and route, hold timing at the fast corner, the equivalence check of a
netlist and the gate-level test have not been run. `doc/timing.rst` has the
synthesis figures per engine and the worst paths.

## Known issues

This is the one list of known issues. A test that fails for a known reason
is also listed in `dv/tests/known_issues.txt`, from which the suite runs it
apart.

- The throughput target is missed at full length (`make targets`): refused
  request cycles over 20,000 offered requests are QPC 19,420 (reads only)
  and 20,004 (30% writes), CQC 85 (reads only), MPT 15,351 and MTT 9,118
  (30% writes). The cycles in which a request was offered and no client was
  granted number only 5, 7, 1 and 1 in the four mixes at one request per
  cycle, and 49 for CQC. We read this, without having traced it, as a few
  lost grant slots (replays, wake-ups or idle cycles for the data write
  queue) each leaving a backlog that one request per cycle never lets
  drain, so that a request is refused in almost every later cycle. The
  short runs of `make test` meet the target.
- The forced unlock is not yet built and is answered ST_UNSUPPORTED. It
  comes with the maintenance engine.
- The translation unit, the prefetcher, the maintenance engine, ECC with the
  scrubber, and the event counters are not yet built. Their ports behave as
  the build-status section of `doc/interface.rst` says.
- A poisoned write-back slot is never freed, because the driver invalidate
  that frees it comes with the maintenance engine. Once every slot of a cache
  is poisoned, a miss with a dirty victim waits for good.
- A double-bit error in a clean line drops the line, but the request that
  found it is answered ST_POISONED instead of going to the retry queue for a
  refetch. The next request to the line refetches it.
- A read-lock hit that finds a double-bit data error at S4 has already
  taken the lock at S3, so it is answered ST_POISONED while holding the
  lock, against rule 8 of the protocol models. Found by reasoning, not by
  a test.
- For a few cycles around a scrub of a set, a request and the scrubber can
  both correct, and both count, the same single-bit error. Found by
  reasoning, not by a test.
- Requests granted after an invalidate that met a fill-pending chain wait at
  the head of the retry queue until the invalidate has dropped the line, and
  replay there every few cycles, so other retried requests wait behind them.
  Correct, but slow under load.
- Flush all waits on every fill-pending or locked way it meets, so under
  steady traffic to one set it can take long, and a lock that is never
  released stalls it (and the queue behind it) for good. The driver should
  force-unlock first, as the specification says.
- A double-bit tag error that drops a way whose line has a maintenance
  write-back in flight leaves the way marked until the B, and one whose
  write-back failed keeps its mark until a flush visits the way. Found by
  reasoning, not by a test.
- The maintenance changes in S3 (way marks in the victim choice, the walk's
  way select, the forced unlock on the unlock path) have not been through
  synthesis, so the 3.0 ns figures below predate them.
- The response FIFOs of the response router (QPC: nine requesters of four
  2,060-bit entries) and the data write queue (eight whole lines) are flop
  arrays above the 4,096-bit size at which arrays go to macros. Synthesis
  needs `SYNTH_MEMORY_LIMIT=16384` for them.
- The netlist misses 3.0 ns before buffering (-1,963 ps, QPC release PID
  select to the line RAM address; QPC S3 to the data bank address). The
  layout estimate meets the clock, but nothing has been placed and routed.
- The formal proofs (`make formal`) are at 4 PIDs, 2 sets, 2 ways and
  two-beat fills, not at the engines' sizes, and lock exclusion is proved for
  the lock table against a model of the tag array's lock rules, not against
  the tag pipeline. That a locked way holds its record's line and is locked
  for that client is proved there but has no simulator assertion. abc pdr
  does not converge on the build with locks within 15 minutes, so that build
  is proved by induction alone.
- `make coverage` fails, because no test reaches the cover bin of a DECERR
  fill with nine or more waiters (`top.fill.resp_x_depth`). The bin can be
  hit, so it is not excluded.
- `make coverage` takes about 55 minutes from scratch on a loaded machine
  (26 for the top-level build, 22 for the top-level run, 7 for the unit
  suites), well over the half hour that CI aims at.
- Mutants M004 and M024 (reset values of two tag pipeline registers) are
  waived as equivalent by an argument from the RTL, not by a proof.
