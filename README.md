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
  through the pipeline. A client that stops taking responses can hold up
  others only through PIDs, retry slots and write-back slots, because later
  retried requests pass a head that waits for its own client's room.
- QPC read-lock and write-unlock, each client with its own unlock lane: a
  lock table with one record per client, locked ways that are never evicted,
  other clients' requests chained behind the lock, and the chain released
  from the unlock at one request per cycle.
- Translation unit: sixteen walks in flight over the MPT and MTT caches, the
  key, PD, access and bounds checks, and zero to two MTT levels with the
  directory lines cached in MTT.
- Prefetcher: QPC prefetch from doorbell hints through an eight-entry queue,
  and next-line MTT prefetch from the last four lines read. Prefetches never
  take a reserved PID or wait in a queue of the engine.
- Maintenance engine: a four-deep command queue in the registers for
  invalidate, invalidate range, write back all, flush all and forced unlock,
  issued into each cache as requester 8 at one line per granted cycle.
- SECDED on every tag field and 64-bit data granule, corrected on the fly
  within the five-cycle hit. A double-bit error drops a clean line and the
  request is refetched through the retry queue, and it poisons a dirty one.
  A background scrubber per cache, and seven 32-bit event counters per
  cache.
- AXI4 master shared by the five caches: PID in the AXI ID, 4 KB burst
  splitting, out-of-order and interleaved returns, SLVERR and DECERR.
- APB registers with table bases and sizes, arbitration weights, error record
  and interrupts, and a C register header in `sw/include/sb_regs.h`.
- Response FIFOs and the QPC data write queue are held in RAMs behind the
  wrappers, so no storage array above 4,096 bits is built from flops.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL (`common/`, `cache/`, `xlate/`, `top/`) and the file lists `sb_top.f` and `sb_cache.f` |
| `dv/tb/`, `dv/tests/` | reference model, cocotb environment and top-level tests |
| `dv/unit/` | unit testbenches of the outstanding manager and retry queue (`mshr/`), the response router, the SECDED codec, the translation unit and the prefetcher |
| `dv/mutants/` | planted-fault table and runner |
| `dv/coverage/` | exclusions of `make coverage`, each with its reason |
| `dv/formal/` | SymbiYosys harnesses (outstanding manager with the maintenance engine's hidden chains, lock table with the forced unlock and the read-lock's drop at S4, mutant equivalence) |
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
which is lint, test, elab, formal and the enabled mutants. Coverage is not
part of it yet (see Known issues). With a venv in place, the targets can be run one at a time:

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
| `make pnr SB_VENV=build/venv` | synthesis, place and route, and the equivalence check of every unit at two corners, then the gate-level test of sb_top (outside CI, see below) |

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

## Place and route

The whole design is 1.66 million cells, so `make pnr` lays it out one unit
at a time in the stock ASAP7 flow of OpenROAD-flow-scripts, with the
settings in `syn/pnr/config.mk` and the constraints in
`syn/pnr/constraints.sdc`. The register block, prefetcher, maintenance
engine, AXI master and translation unit are laid out at full size. The
engines are laid out at a reduced size, through the tops in `syn/pnr/tops/`:

| Setting | Release (QPC / CQC / SRQC / MPT / MTT) | Layout, every engine |
|---|---|---|
| Sets | 512 / 256 / 128 / 512 / 1,024 | 64 |
| PIDs | 64 / 32 / 32 / 64 / 128 | 8 |
| Retry slots | 16 | 4 |
| Write-back slots | 32 / 16 / 16 / 32 / 64 | 4 |
| Data write queue | 8 | 4 |
| Ways, line and entry bytes, response FIFO depth, ports, 512-bit AXI data | as released | as released |

Even so the engines stay far above the 40,000 cells that we aimed to keep
each run under (132,322 cells for CQC and 353,951 for QPC in synthesis).
Their cells are in the datapath, which does not shrink with sets or PIDs:
the stage registers that carry four ways of a line, the SECDED encoders and
decoders of every bank, and the response router's nine ports. Cutting them
would change what is laid out, so the engines were run at these sizes
anyway. Every unit is signed off at two corners, setup at WC and hold at BC,
and its routed netlist is checked against its RTL by the equivalence
checker. The gate-level test runs on the synthesized netlist of the whole
`sb_top` at the release's sizes, since `sb_top` fixes the engine sizes.
The figures and the pass criteria are in `doc/timing.rst` (Place and
route).

## Measured results

Figures from the commit of this release, unless a row names another commit.
The specification's targets are in `doc/interface.rst`. The throughput mix
with 30% writes is our own addition, because the specification does not fix
the share of writes. The last clean-clone `bash .ci/run` (lint, test, elab,
formal and mutants, at 1f54b71) took about 70 minutes on a machine shared
with other jobs, of which `make test` took about 22 minutes, formal 6 and
the mutants about 40.

| Figure | Target | Measured | Result | Make target |
|---|---|---|---|---|
| Hit latency over a 50% miss mix with every PID in use | exactly 5 cycles | 1,261 of 1,261 hits at t+5 over the five caches, every cache at all its PIDs | pass | `make test` |
| The same, at least 5,000 hits per cache | exactly 5 cycles | 27,326 of 27,326 hits at t+5 (5,411 to 5,517 per cache) | pass | `make targets` (at dead448) |
| nth chained response after the last fill beat, n = 1 to 9 | within n+3 cycles | n+3 for every n on every cache | pass | `make test` |
| The same, n = 1 to the PID count (64, 32, 32, 64, 128), clients ready | within n+3 cycles | n+3 for every n on every cache | pass | `make targets` (at dead448) |
| The same over a 50%-miss background on other lines | within n+3 cycles plus one per cycle the client's port carried another response | within the bound for every n on every cache | pass | `make targets` (at dead448) |
| nth request released behind a write-unlock granted in t, n = 1 to 5 and 10, reads and writes | within t+4+n+3 | t+4+n+2 for every n | pass | `make test` |
| Refused request cycles at the target load, 15% misses (30% for MTT), 1,500 requests, reads only and 30% writes | 0 | 0 on every cache in both mixes | pass | `make test` |
| The same over 20,000 offered requests after 2,000 of warm-up, reads only | 0 | QPC 19,407 (3 grant slots lost), CQC, SRQC, MPT and MTT 0 | miss | `make targets` (at dead448) |
| The same with 30% writes | 0 | QPC 20,003 (5 grant slots lost), MTT 9,118 (1 slot lost), CQC, SRQC and MPT 0 | miss | `make targets` (at dead448) |
| Other clients' retried requests while one client holds response ready low (CQC) | answered within three host round trips and 200 cycles (by cycle 1,199) | answered in cycle 714 | pass | `make test` |
| Translations accepted per cycle and latency, every read hitting, 0 / 1 / 2 MTT levels | one a cycle while a slot is free; latency not fixed | 0.74 / 0.70 / 0.37 per cycle (slot-bound 0.75 / 0.71 / 0.34), mean latency 21.2 / 22.7 / 46.7 cycles | pass | `make test` |
| The same with every walk missing (two levels, host latency 333 cycles) | the same | 16 accepted in 16 cycles, mean latency 1,053 cycles | pass | `make test` |
| Write back all and flush all over a full QPC (2,048 lines), cycles per line, clean / all dirty | a line issued every granted cycle (test bound for clean lines: under 5) | 1.01 / 10.88 for both (dirty set by the 32 write-back slots against 333-cycle host latency) | pass | `make test` |
| Top-level and unit tests | all pass | 251 passed, none failed, at 1f54b71 (clean clone, empty HOME); no test is listed as a known issue | pass | `make test` |
| Cover points of the test plan | reported | 68 cover points, 100% of bins | pass | `make test` |
| Planted faults | every row killed, or proved equivalent, at most two waived | 75 rows over every unit: 62 killed, 11 proved equivalent (M026, M028, M034, M040, M050, M064, M065, M066, M070, M087, M088), 2 waived (M004, M024), none open; about 40 minutes on four jobs in the clean-clone run at 1f54b71 | pass | `make mutants` |
| Formal properties of the outstanding manager at 4 PIDs, with and without locks, and lock exclusion in the lock table | proved | all seven tasks pass (1-induction of the chain properties with and without the QPC lock walk and with the maintenance engine's hidden chains, the lock table with the forced unlock and the read-lock's drop at S4 by 1-induction and abc pdr, three cover tasks), 346 s in all in the clean-clone run at 1f54b71 | pass | `make formal` |
| Line and branch coverage of the RTL, top-level and unit suites | 90% of lines and 90% of branches | lines 99.3% (2,135 of 2,150), branches 93.0% (10,820 of 11,633) at a1b8ef9, before the maintenance engine, ECC, counters and the isolation change; a run at 5afcb1b was stopped unfinished, because its top-level run needs about twice the 3,600 s the Makefile gives it (see Known issues) | pass (at a1b8ef9), not measured since | `make coverage` |
| Cover points in the same coverage run | every bin hit, or excluded with a reason | 196 of 197 bins at a1b8ef9; the missing bin (DECERR fill, nine or more waiters) is hit by test_decerr_fill_long_chain since | fail (at a1b8ef9) | `make coverage` |
| Clock, QPC engine, slow corner, layout estimate | 3.0 ns, no negative slack | +11 ps at a1ec9ea (release close and S5 bank change, poisoned-lock change merged); +1 ps at 0fa0d09 | pass | `make synth-engine ENGINE=qpc` |
| The same, netlist before buffering | no negative slack | -2,073 ps at a1ec9ea (release select to the line RAM read address, two unbuffered macro nets); -2,351 ps at 0fa0d09 (release engine to the response RAM write enable) | miss | `make synth-engine ENGINE=qpc` |
| Clock, whole design, layout estimate / netlist | 3.0 ns, no negative slack | +21 ps / -1,660 ps at a1ec9ea (release close and S5 bank change, poisoned-lock change); +11 ps / -9,565 ps at 0fa0d09; 216,177 registers | pass / miss | `make synth` |
| Translation unit alone / prefetcher alone, netlist before buffering | 3.0 ns | +108 ps / +1,314 ps | pass | `make synth-xlate`, `make synth-prefetch` |
| Place and route per unit at 3.0 ns: every net routed, no router violation, setup at WC and hold at BC | all routed, 0 violations, no negative slack | CSR, prefetcher, maintenance engine, AXI master and translation unit at full size, CQC and MTT at the reduced size: all nets routed, 0 violations, worst setup slack at WC +138 ps (MTT), worst hold slack at BC +18 ps (CQC); QPC at the reduced size routed all 888,681 nets with 0 violations but misses setup at WC (-558 ps) and hold at BC (-398 ps), after hold repair ran into its buffer limit on input-port paths behind a deep clock tree (see `doc/timing.rst`, Place and route); SRQC and MPT not run | pass (7 units), miss (QPC) | `make pnr-unit UNIT=NAME` |
| Routed netlist of each laid-out unit against its RTL | proved equal | equal for all eight laid-out units, QPC included (its 410 macros compared at their pins, in 327 s) | pass | `make pnr-equiv UNIT=NAME` |
| Gate-level test from X: every control output known out of reset, then misses, hits, a write-back and a lock | passes | 2 of 2 tests pass with the register block, prefetcher, maintenance engine, AXI master and translation unit as synthesis netlists inside sb_top, at 30556c4; the engines were not simulated as gates (see `doc/timing.rst`, Gate-level test) | pass (engines not run) | `make pnr-gate-units` |
| Protocol models (Rumur) | no violation, no deadlock, each run under five minutes | nine runs clean: seven message-model configurations (54 thousand to 1.5 million states, 3 to 81 s) and the pipeline model pipe and pipe_r1 (27.5 and 5.7 million states, 147 and 26 s); `make faults` fails all 26 fault runs as it must (366 s, run on the model's own branch); msg_berr was run again after the poisoned lock waiters (489,709 states, 40 s) with its five fault runs, the new one included, and the rest not | pass | `make model`, `make faults` |

`doc/timing.rst` has the synthesis figures per engine, the worst paths and
the figures of every layout run (Place and route).

## Known issues

This is the one list of known issues. A test that fails for a known reason
is also listed in `dv/tests/known_issues.txt`, from which the suite runs it
apart.

Features and behaviour

- A double-bit tag error in a locked way leaves it locked, as the Interface
  says, but the lock's line can no longer be found by its tag. The owner's
  later requests and its write-unlock then resolve on another way of the
  set, other clients' requests to the line miss and fetch a second copy, and
  a request to the index that the corrupted tag names can wait behind the
  lock. The same follows when the error is in a fill-pending way whose chain
  hands the lock to a waiting read-lock at its close, or in one that a
  write-unlock released to its waiters after write back all had sent the
  line (its B still due, or failed). Both are installed under the corrupted
  tag. Found by reasoning, not tested. Restoring the tag from the lock
  table's record of the line would close it and was not attempted.
- When the request that first finds a double-bit tag error in a
  fill-pending way is itself to the index that the corrupted tag names, the
  outcome is as the Interface says, but two simulation assertions can fire
  (`a_pending_has_entry`, and `a_one_way_matches` if that index is also
  cached in another way). Found by reasoning, not tested.
- Requests granted after an invalidate that met a fill-pending chain wait at
  the head of the retry queue until the invalidate has dropped the line, so
  other retried requests wait behind them. Correct, but slow under load.
- Flush all waits on every fill-pending or locked way it meets, so a lock
  that is never released stalls it and the commands behind it. The driver
  must force-unlock and stop lock traffic first, as the Interface says.
- A flush leaves the poisoned write-back slot of a line already evicted;
  only an invalidate of that index frees it (the Interface says so).
- An MTT prefetch is offered only after a cycle in which no other requester
  asked for MTT, so a scan at one read per cycle gets its prefetches only
  when it pauses. This keeps the MTT throughput target, and the specification
  leaves free whether and when a prefetch is issued.
- The QPC data write queue drains at most two lines a cycle since it moved
  into RAMs (four before).

Targets and sign-off

- The throughput target is missed at full length (`make targets`), though
  the short runs of `make test` meet it. Over 20,000 offered requests the
  refused request cycles are QPC 19,407 (reads only) and 20,003 (30% writes)
  and MTT 9,118 (30% writes); CQC, SRQC and MPT now reach 0 in both mixes.
  Only 1 to 5 grant slots per failing mix are lost, but at one request per
  cycle a lost slot leaves a request behind that is refused in every later
  cycle (Interface, Throughput). The slots are lost to two grant checks of
  the Interface (Arbitration): the retry-slot check, when more QPC misses
  are outstanding than PIDs plus free retry slots, and the data write queue
  room check. The misses are drawn at random at 15% (30% for MTT), and over
  one host round trip their share reached 21.8% for QPC. Meeting the target
  needs more PIDs or retry slots and a deeper write queue, or a bound on
  misses per round trip in the specification. Two attempts were made (the
  claimed miss that binds a PID without a second pass, and the claimed miss
  that gives its credit back at S3), and the figures above are the best.
- Timing: the whole design meets 3.0 ns on the layout estimate (+21 ps)
  but its netlist before buffering misses by 1,660 ps, at a1ec9ea. The
  worst netlist path is the QPC release engine's select to the line RAM's
  read address, whose last 2.8 ns are unbuffered macro nets. The path from
  the release engine's PID register into the QPC response RAMs, which was
  -9,565 ps at 0fa0d09, is traced in `doc/timing.rst` (Release path to the
  response RAMs). It was long, not a loop: the router's accept chose the
  head that the release's close read, and a release or drain of the same
  cycle chose the S5 bank's write slot. Commit 0a9ea8c takes both selects
  off the release path with no change of cycle. The release bank's write
  enable still waits for the release, and the macro address and enable
  nets stay unbuffered in the netlist. The QPC engine synthesized alone,
  which missed the estimate by 4 ps at 889f9d2 on the host address add
  between two ports, meets it by 11 ps at a1ec9ea (netlist -2,073 ps).
  The design has been placed and routed one unit at a time, never whole,
  and the engines only at the reduced size (see Place and route).
- Place and route: the QPC engine does not close at the reduced size. It
  routes with no violation, but its worst setup slack at WC is -558 ps and
  its worst hold slack at BC -398 ps. Hold repair after the clock tree found
  44,333 endpoints short of hold and ran into its buffer limit twice. The
  worst of them are input ports, timed against the clock at the port while
  their registers see the edge up to about 1 ns later through the unit's
  deep tree. Two runs were made (the first was killed for memory by the
  machine), so QPC is recorded as a miss. SRQC and MPT were
  not laid out. The engines are laid out only at the reduced size, which is
  still three to nine times the 40,000 cells we aimed at, and no unit was
  run inside `sb_top`, so the wires between units are not timed. The
  gate-level test covers the five units around the engines. The netlist of
  the whole `sb_top` did not fit the machine's memory beside other jobs. At BC
  the flow skips the A-to-Y arc of the XOR2x2 and XNOR2x2 cells of the FF
  library (STA-1122), so a hold path through them may go untimed. Details
  are in `doc/timing.rst` (Place and route).
- The proof of M070 (`make -C dv/formal/mutants M070`) takes longer since
  the router's S5 bank keeps its own ring (0a9ea8c). On a machine with a
  load near 17 it ran past its 900 s limit. Given 1,500 s it passed in
  976 s, where the router before that change took 765 s beside it. In the
  later mutant run of the router and outstanding manager rows at a1ec9ea
  it passed in about 620 s. A proof's limit is now 1,800 s, so that a busy
  CI machine does not fail a proof that passes, and a proof that reaches
  it still fails the run.
- `make coverage` is not part of `make ci`, and at 5afcb1b it cannot finish.
  The Verilator build with coverage took 20 minutes, and the top-level run
  then simulated about 450 ns of design time per second on the loaded
  machine. The top-level suite now simulates at least 2.6 ms (the test
  times of earlier runs on the simulator, with six modules not counted),
  so the run needs at least an hour and a half, against the 3,600 s that
  `COVERAGE_TIMEOUT` gives it, and no coverage data is written unless the
  run ends normally. We stopped the run after its first 14 tests. The last
  whole run was at a1b8ef9, before the maintenance engine, ECC, counters
  and the isolation change. The top-level run has to be split into parts
  whose data are merged, or given a longer limit on a quieter machine,
  before the figures can be brought up to date. A coverage run of the lock,
  ECC design, counter and maintenance modules alone (Test plan, Cover
  points) found two untested ECC and maintenance paths, now covered by
  test_coverage_gaps, and showed that the gate would also have failed on
  `sb_secded_line_enc.sv`, which gets no coverage point. It and four more
  groups of lines that no test can count are now listed in
  `dv/coverage/rtl_exclusions.txt` with their reasons.
- The message model (`make model`) is cut into seven configurations that
  leave out combinations of events (Protocol models, What the models leave
  out). It does not model flush all, range invalidates, tag errors, or
  double-bit errors in locked lines or dirty victims.
  On a loaded machine the pipeline model has run past its five-minute limit
  (479 s); it took 147 s on the release commit.
- The formal proofs (`make formal`) are at 4 PIDs, 2 sets, 2 ways and
  two-beat fills, not at the engines' sizes, and lock exclusion is proved for
  the lock table against a model of the tag array's lock rules, not against
  the tag pipeline. The harness takes from the tag pipeline, by its own
  rules, that a lock is dropped only at the S4 of the hit that took it, and
  it lets an invalidate hide any visible head, which covers more than the
  engine does. abc pdr does not converge on the build with locks, so that
  build is proved by induction alone, and on the build without locks
  (`make -C dv/formal/mshr cross`, outside `make formal`) it no longer
  decides within 15 minutes. Liveness is not checked.
- Mutants M004 and M024 (reset values of two tag pipeline registers) are
  waived as equivalent by an argument from the RTL, not by a proof.
- The SECDED codec has six lines that can take a planted fault; two were
  drawn.
