# Shadbush-CC

Shadbush-CC is the context and translation cache of a 400 Gb/s RoCEv2 NIC.
It keeps QPC, CQC, SRQC, MPT and MTT entries on chip in five instances of
one non-blocking cache engine, answers every hit exactly five cycles after
its grant, and fetches a missing line from the host once however many
requests wait on it. It is written in SystemVerilog for one clock of
333 MHz in ASAP7.

This is release 1.1. It adds way partitioning per PCIe function, with
per-function hit counters, to release 1.0, whose tag unit data path was
redesigned for layout: every data bank macro is driven from registers, with
the banks to read picked at S2, and the decisions on a line's data errors
are taken at S5. It holds the RTL of the five engines and of the units around them
(translation unit, prefetcher, maintenance engine, AXI master and register
block), the C register header, the specification and design
documents in `doc/`, the reference model with the top-level and unit
testbenches, the formal harnesses, the protocol models, the planted-fault
table, and the synthesis and layout settings. Every target of the
specification was measured for it (Measured results). The figures that
miss are listed there, each with its best figure, and again under Known
issues.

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
  The data banks it reads are picked at S2 and every bank macro pin is driven
  from a register, and the decisions on a line's data errors are taken at S5
  from registered flags, so neither the S3 resolution nor a check over the
  whole line sits in the cycle of a macro access.
- Outstanding manager with 64, 32, 32, 64 and 128 PIDs: a target CAM on chain
  heads, `next_pid` chains with a tail pointer, one fetch per line, and a
  release engine that answers one chained request per cycle.
- Retry queue, per-set wait queue, data write queue, write-back buffer with
  poisoning on write errors, and a PID reserve for prefetches. A miss that
  finds no PID it may take keeps its way and binds one later without a
  second pass through the pipeline. The pool's last free PID is kept for
  these binds, which pass an unclaimed retry head that cannot replay. A
  request that waited through a failed write-back is answered ST_POISONED,
  even when the driver's invalidate frees the slot before it comes back. A
  client that stops taking responses can hold up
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
  With every write-back slot of a cache poisoned, a command leaves the
  dirty lines it cannot write back cached with their data and completes
  with a host error, so the invalidates that free the slots can run.
- SECDED on every tag field and 64-bit data granule, corrected on the fly
  within the five-cycle hit. A double-bit error drops a clean line and the
  request is refetched through the retry queue, and it poisons a dirty one.
  A background scrubber per cache that checks one line per period, and
  skips the data of a line whose latest copy is still in the data write
  queue, and seven
  32-bit event counters per cache.
- AXI4 master shared by the five caches: PID in the AXI ID, 4 KB burst
  splitting, out-of-order and interleaved returns, SLVERR and DECERR.
- Way partitioning per function: every request carries one of 64 PCIe
  functions, and each function has a way mask per cache (WAY_MASK). Misses,
  claims and prefetches allocate only ways of their function's mask, with a
  fallback outside it when every way of the mask is locked, poisoned, marked
  or lost. A close of a chain holds its way for one parked miss that may use
  it, and wakes only that miss. Hits count per function and cache in 320
  counters (FUNC_HIT).
- APB registers with table bases and sizes, arbitration weights, error record
  and interrupts, way masks and per-function hit counters, and a C register
  header in `sw/include/sb_regs.h`.
- Response FIFOs and the data write queues are held in RAMs behind the
  wrappers, so no storage array above 4,096 bits is built from flops.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL (`common/`, `cache/`, `xlate/`, `top/`) and the file lists `sb_top.f` and `sb_cache.f` |
| `dv/tb/`, `dv/tests/` | reference model, cocotb environment and top-level tests |
| `dv/unit/` | unit testbenches of the outstanding manager and retry queue (`mshr/`), the response router, the SECDED codec, the translation unit, the prefetcher and the RAM wrappers at every shape of the design (`ram/`) |
| `dv/mutants/` | planted-fault table and runner |
| `dv/coverage/` | exclusions of `make coverage`, each with its reason |
| `dv/formal/` | SymbiYosys harnesses (outstanding manager with the maintenance engine's hidden chains, lock table with the forced unlock and the read-lock's drop at S5, mutant equivalence) |
| `dv/murphi/` | protocol models (`make model`) |
| `dv/gate/` | the gate-level test and simulation models of the platform's macros |
| `doc/` | interface, architecture, registers, design review, protocol models, test plan, timing |
| `syn/` | constraints and synthesis RAM mapping, and in `syn/pnr/` the layout settings, constraints and the layout tops of the reduced engines and of the QPC and MTT units |
| `sw/include/` | register header |
| `tools/` | everything that names the team's simulator, synthesis, router and equivalence tools |

## Building and testing

The test command is

```
bash .ci/run
```

It installs the Python packages into `build/venv`, stops if a tool that
comes with the machine is missing (the linters, the coverage reader,
SymbiYosys, Yosys with the slang plug-in, Yices and Bitwuzla), and runs
`make ci`.
That runs test, formal and the mutants of every unit one after another.
Coverage runs beside them, because its simulations on Verilator are the
longest part of the run, and lint and elab run one after the other in a
third lane. Each step runs to its end whatever the others gave, with as
many parallel jobs as `nproc` gives. At the end the run prints the wall
and CPU time of every step and lists every failed test, row or task
again, and the table is kept in `build/ci/times.txt`. `.ci/run` stops
`make ci` after 6,900 s, which is below the CI slot's 120 minutes. A
clean-clone run at 65723ba pinned to two cores (`taskset -c 0,1 bash
.ci/run`, empty HOME) passed in 55.2 minutes of wall time, well inside that
limit (see CI times).
With a venv in place, the targets can be run one at a time:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build and on one engine |
| `make test SB_VENV=build/venv` | top-level and unit cocotb suites on the simulator, with one top-level run on the synthesis RAM wrappers and the macro models |
| `make targets SB_VENV=build/venv` | the specification's targets at full length (outside CI, before a release) |
| `make elab` | the synthesis reader on the whole design: no latch, loop, undriven or multiply driven net |
| `make mutants SB_VENV=build/venv` | planted faults of every unit, each against the one test named for it |
| `make model` | the two Murphi models (needs the `rumur` package; outside CI) |
| `make coverage SB_VENV=build/venv` | top-level and unit suites on Verilator with line and branch coverage: at least 90% of the RTL's lines and branches, and every bin of the test plan's cover points hit or excluded with a reason (report in `build/coverage/`) |
| `make formal` | SymbiYosys proofs of the outstanding manager and the lock table |
| `make synth`, `make synth-engines` | full-size synthesis and timing (outside CI) |
| `make pnr SB_VENV=build/venv` | synthesis, place and route, and the equivalence check of every unit at two corners, then the gate-level test of sb_top (outside CI, see below) |
| `make pnr-gate-engines SB_VENV=build/venv` | the gate-level test of sb_top with each engine's full-size netlist in turn, the rest in RTL (outside CI) |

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

### CI times

The top-level suite runs as five parts at once (`SUITE_A` to `SUITE_E` in
`dv/tests/Makefile`), with the X-start run and the run on the synthesis RAM
wrappers (`SUITE_SYN`) beside them. The parts were
balanced on the real time of each test module in one `make test` at
cc8d88b (below). `test_random` alone took half of the suite's time, so its
two forced-unlock mixes run in parts of their own, picked by a test
filter. Those two mixes now issue 15 driver commands each in place of 30,
which still forces 4 locks open in the first one and passes every check.
Coverage runs the same five parts on one Verilator model.

| Module | Tests | Real time (s) | Simulated time (us) |
|---|---|---|---|
| test_random | 14 | 511 | 768 |
| test_targets | 4 | 130 | 377 |
| test_ecc | 27 | 101 | 564 |
| test_maint | 21 | 55 | 423 |
| test_hazards | 15 | 45 | 310 |
| test_locks | 21 | 42 | 186 |
| test_reset | 12 | 42 | 163 |
| test_basic | 11 | 27 | 154 |
| test_host_port | 8 | 17 | 95 |
| test_protocol_cases | 11 | 14 | 116 |
| test_counters | 8 | 11 | 120 |
| test_xlate | 9 | 9 | 75 |
| the other ten | 39 | 34 | 238 |

The real times were taken on a machine shared with other jobs, so they are
a guide to the balance, not figures to compare. That `make test`, unit
suites included, took 9.7 minutes and 18.5 minutes of CPU time.

The figures below are the step times that `.ci/run` prints itself. The
run at 93e0880 was `make ci` in a working copy with its venv in place, not
a clean clone, on the eight-core machine while other users' jobs ran on it
(load average 13 to 25 over the run). Every step passed, coverage with
lines at 99.6% and branches at 93.9%, and the test step finished at 16.6
minutes, the ordered steps at 28 and coverage at 30. Part B of coverage
was the last to end, two minutes after parts A and C. The run spent half
the CPU time of the one at 83ca3cf, but the changes since then move steps
in time and change no simulation, and the machine's other jobs differed,
so we take the cut as the machine's, not ours.

The last clean-clone run, at 83ca3cf with an empty HOME, shared its
eight-core machine with two layouts (six threads) and, for its first ten
minutes, the whole-design synthesis. Its coverage step failed on a line of the outstanding
manager's unit testbench that Verilator's parser refuses and the simulator
takes, so `make coverage` was run again alone after the fix (03855b3), where it
passed in 25.0 minutes and 85 minutes of CPU time. The
run at 3b81d05 shared the machine with the full-length targets (one
process) only.

| Step | Wall at 3b81d05 (min) | CPU at 3b81d05 (min) | Wall at 83ca3cf (min) | CPU at 83ca3cf (min) | Wall at 93e0880 (min) | CPU at 93e0880 (min) | Wall at 26ca568 (min) | CPU at 26ca568 (min) |
|---|---|---|---|---|---|---|---|---|
| lint | 4.5 | 3.6 | 3.9 | 3.4 | 7.1, beside | 2.5 | 5.3, beside | 1.6 |
| test | 20.0 | 52.9 | 21.8 | 51.5 | 16.6 | 24.9 | 26.1 | 37.0 |
| elab | 0.2 | 0.2 | 0.2 | 0.2 | 0.2, beside | 0.1 | 0.2, beside | 0.1 |
| formal | 2.3 | 6.3 | 3.7 | 6.7 | 6.7 | 3.8 | 0.7 | 2.4 |
| mutants | 5.4 | 37.1 | 7.3 | 44.5 | 4.4 | 19.8 | 3.2 | 19.8 |
| coverage, beside the steps above | 33.4 | 102.0 | 36.8 (failed, see above) | 100.5 | 30.0 | 48.8 | 24.6 | 39.7 |
| `make ci` | 33.5 | 202.0 | 36.9 | 206.8 | 30.1 | 99.9 | 30.1 | 100.5 |

The run at 26ca568 is a clean clone with an empty HOME, after the bank
controls and the decisions at S5 had landed. The whole `.ci/run` took 30.3
minutes. It shared the machine with two layouts and, for its last ten
minutes, the whole-design synthesis, which is why its test step ran longer
than coverage.

The clean-clone run at d4b97c6 with an empty HOME, on the RTL before the S1 move,
shared the eight-core machine with `make targets` and four layouts on two
cores each (load average 12 to 16). The whole `.ci/run` took 24.4 minutes.

| Step | Wall at d4b97c6 (min) | CPU at d4b97c6 (min) |
|---|---|---|
| lint, beside | 4.5 | 1.7 |
| elab, beside | 0.2 | 0.1 |
| test | 20.6 | 35.1 |
| formal | 0.6 | 2.2 |
| mutants | 2.9 | 20.0 |
| coverage, beside the steps above | 19.9 | 40.4 |
| `make ci` | 24.1 | 99.4 |

At e641a35, before the changes below, the run took 58 minutes and 290
minutes of CPU time. The whole `.ci/run` at 83ca3cf took 37.3 minutes of
wall time and 207 minutes of CPU time, which is about 104 minutes on two
cores, inside the 115 minutes after which `.ci/run` stops `make ci`. At
that time no whole two-core run had been made (one at fe9b7d8 follows). The run misses the specification's half
hour on eight cores, and coverage is the step that sets its length.

Four changes made the cut since e641a35. Every simulation on the simulator
runs on one thread (`SIM_THREADS`), where its default worker threads added
16% to the CPU time of two random mixes and saved no wall time. The mutant
runner runs each named test alone as its baseline, no longer runs the
known issues after each row, and proves the settled pairs and the
maintenance pair with Bitwuzla (M040 went from 979 to about 60
CPU-seconds). The coverage model is compiled at -O1 and its slow code at
-O0, which builds in less than half the CPU time of Verilator's -Os and
runs as fast.

The fourth is the coverage model's public signals. It made every signal
public and writable (Verilator's `--public-flat-rw`), and Verilator settles
again, after each change of a top-level input, all the logic that reads a
signal that might have been written from outside, which was almost the
whole design. The cocotb testbench changes inputs several times a cycle,
and in test_basic.test_dirty_eviction that region was settled 105,588 times
in about 13,100 cycles and took about 60% of the run. The model now lets the
tests read every signal but write only the ports and the RAM words
(`dv/tests/verilator_read.vlt`). Without the writable signals Verilator
unrolled the checkers' loops over every pair of PIDs, which tripled the
model's C++ and took its build to 70 CPU-minutes, so loops of more than four
passes stay loops (`--unroll-count 4`). Run side by side on the same
machine, test_dirty_eviction took 50 CPU-seconds on the new model and 100
on the old one (built at edfa6d8). The five coverage parts now ran 20, 23,
21, 17 and 4 minutes, against 35, 39, 32, 30 and 5 at edfa6d8, and the
model's build took under six minutes on eight jobs.

The test step takes about 52 CPU-minutes in CI, against 18.5 for the
`make test` above run alone, because it runs beside the coverage build and
parts, and each simulation runs slower on the full machine. A two-core
machine runs no more jobs than it has cores, so it would likely spend less
CPU time than measured here. The test step alone took 18.3 CPU-minutes on
two cores (below). The whole two-core run at fe9b7d8 is given below.

The whole `.ci/run` pinned to two cores at 65723ba, on the RTL before the S1 move
with its 19 new tests (clean clone, empty HOME), passed in 3,314 s, 55.2
minutes of wall time, with the figures of the eight-core run at d4b97c6.
The other six cores ran the last layout and the gate-level test of the QPC
netlist for part of it, pinned away from the two.

| Step | Wall on two cores at 65723ba (min) | CPU (min) |
|---|---|---|
| lint, beside | 5.4 | 1.7 |
| elab, beside | 0.3 | 0.1 |
| test | 38.8 | 36.5 |
| formal | 3.6 | 3.5 |
| mutants | 12.6 | 23.9 |
| coverage, beside the steps above | 44.0 | 44.1 |
| `make ci` | 55.0 | 109.8 |

The whole `.ci/run` pinned to two cores (`taskset -c 0,1 bash .ci/run` on a
clean clone at fe9b7d8 with an empty HOME, nothing else running on those
cores) passed in 2,716 s, 45.3 minutes of wall time, well inside the
specification's two hours. Every step passed with the figures of the
eight-core run at 5485c5c (same RTL and tests), and the known issue failed
as listed.

| Step | Wall on two cores at fe9b7d8 (min) | CPU (min) |
|---|---|---|
| lint, beside | 4.4 | 1.4 |
| elab, beside | 0.3 | 0.1 |
| test | 34.1 | 31.4 |
| formal | 1.2 | 1.7 |
| mutants | 9.7 | 18.4 |
| coverage, beside the steps above | 36.4 | 36.9 |
| `make ci` | 45.0 | 89.9 |

#### Where the time goes

We measured the steps one at a time at 0b1b06c, on the same eight-core
machine while other users' jobs ran on it (load average 2 to 6), each
command on at most four cores, with `/usr/bin/time`.

| What | Command | Wall (s) | CPU (s) |
|---|---|---|---|
| Coverage model, fast code at -O1 and slow code at -O0, four jobs | `make -C dv/tests cover-model COVERAGE=1 SIM_BUILD_JOBS=4` | 155 | 433 |
| The same with the fast code at -O2 | the same with `SIM_VLT_MAKEFLAGS='OPT_FAST=-O2 OPT_SLOW=-O0'` | 470 | 1,423 |
| test_basic on the -O1 model | `make -C dv/tests cover-a COVERAGE=1 SIM_ONLY=test_basic` | 48 | 48 |
| test_basic on the -O2 model, beside the run above | the same | 45 | 45 |
| Part B of the suite on the -O1 model, alone | `make -C dv/tests cover-b COVERAGE=1` | 496 | 495 |
| Outstanding manager's unit coverage, one build job | `make -C dv/unit/mshr coverage COVERAGE=1 SIM_BUILD_JOBS=1` | 95 | 95 |
| Prefetcher's unit coverage, the same | `make -C dv/unit/prefetch coverage COVERAGE=1 SIM_BUILD_JOBS=1` | 22 | 22 |
| Translation unit's coverage, the same | `make -C dv/unit/xlate coverage COVERAGE=1 SIM_BUILD_JOBS=1` | 34 | 34 |
| The test step on two cores, 287 tests passed | `taskset -c 0,1 make test` | 591 | 1,099 |

The model's build is a small part of coverage. Verilator itself took 35 s
of the 155 (its own report) and the C++ compile the rest, split into as
many files as there are build jobs. A sampled profile (perf) of the
test_basic run put 88% of its time in the model's code and 9.5% in Python.
The largest function, with 18%, is the clocked block that holds the ECC
decoders of every data granule. At -O2 the model ran test_basic 6% faster,
but its build took 16.5 CPU-minutes more than at -O1, more than the five
parts would save, so the model stays at -O1. A compiler cache would help
only a machine that keeps it between runs, and CI starts from a clean
clone, so it was not tried. The simulator's own build of sb_top is small
as well: a run of one short test of sb_top took 3.5 s of wall time and 6
CPU-seconds in all, so building it once for the five parts would save
well under a CPU-minute, and it was left as it is.

The figures move with the machine's load. Part B took 8.3 CPU-minutes
alone, against the 23 minutes of wall time given for it above, and the
test step took 18.3 CPU-minutes on two cores against 51.5 in the CI run at
83ca3cf.
test_basic on the model took 48 CPU-seconds in one run, 61 pinned alone
to one core a few minutes later, and 70 each when two copies shared one
core. So a CPU time taken on the full eight-core machine overstates what
a two-core machine would spend, and the CPU times here are a guide, not a
benchmark.

Two changes came out of this. Lint and elab now run one after the other
in a lane of their own beside test, formal and mutants, where they took 4
to 5 minutes at the front of the ordered steps. The three unit coverage
suites run one after the other beside the top-level coverage suite, where
they ran after its five parts. They took 149 s in the run at 93e0880 and
ended before the top-level model was built, whose parts started after
them in the step's log.

On two cores (`taskset -c 0,1 make coverage` at e902baf, while other
users' jobs kept the machine's load average between 10 and 23), the unit
suites took 277, 71 and 107 s one after the other, and the top-level
model's build took 694 s beside them, 145 s of it in Verilator and 532 s
in the C++ compile of its two files. The five parts then ran two at a
time. The step passed with the same figures as on eight cores (lines
99.6%, branches 93.9%, 374 of 374 bins) in 27.2 minutes of wall time and
42.0 of CPU time. With the test step's 18.3 CPU-minutes on two cores and
the other steps at their figures of the run at 93e0880, a two-core run
would need about 87 CPU-minutes, or about 44 minutes with both cores
busy. That was an estimate from step runs; the whole two-core run at
fe9b7d8 (above) took 45.0 minutes for `make ci` and 89.9 of CPU time.

## Place and route

The whole design is 1.66 million cells, so `make pnr` lays it out one unit
at a time in the stock ASAP7 flow of OpenROAD-flow-scripts, with the
settings in `syn/pnr/config.mk` and the constraints in
`syn/pnr/constraints.sdc`. The register block, prefetcher, maintenance
engine, AXI master and translation unit are laid out whole at full size.
CQC, SRQC, MPT and MTT are laid out whole at a reduced size, through the
tops in `syn/pnr/tops/`, which take the engine modules' shared body
(`rtl/top/sb_cache_engine.svh`) and so connect every port, the maintenance
outputs included:

| Setting | Release (QPC / CQC / SRQC / MPT / MTT) | Layout, every engine |
|---|---|---|
| Sets | 512 / 256 / 128 / 512 / 1,024 | 64 |
| PIDs | 64 / 32 / 32 / 64 / 128 | 8 |
| Retry slots | 40 / 40 / 40 / 40 / 48 | 4 |
| Write-back slots | 32 / 16 / 16 / 32 / 64 | 4 |
| Data write queue | 24 | 4 |
| Ways, line and entry bytes, response FIFO depth, ports, 512-bit AXI data | as released | as released |

Even so the engines stay far above the 40,000 cells that we aimed to keep
each run under (128,984 cells for CQC and 353,951 for QPC in synthesis).
Their cells are in the datapath, which does not shrink with sets or PIDs:
the stage registers that carry a line, the SECDED encoders and decoders of
the banks, and the response router's nine ports. Cutting them
would change what is laid out, so the engines were run at these sizes
anyway. The CQC, SRQC, MPT and MTT layouts before 933d0a7 (up to e450eaa
and 1449b0d) were made from earlier tops that left the maintenance outputs
unconnected, so they lack the logic that drives only those outputs. Their
runs at 933d0a7, 911f81f and bba3e4e are from the present tops, with CQC,
SRQC and MPT on a 30% core instead of 40%, because on the 40% core CQC and
MPT ran short of routing room. QPC is laid out both ways. Whole at the reduced
size (`qpc`), it is the only layout that holds the engine's own logic
between its units (the PID pool, the context address and answer units and
the glue in `sb_cache`). By its units at release size, each through a
small top in `syn/pnr/tops/` that instances the unit with the package's QPC
configuration, it is laid out as `qpc_front`, `qpc_tag`, `qpc_mshr`,
`qpc_router`, `qpc_wb`, `qpc_dwq`, `qpc_retry` and `qpc_lock`. The tag unit
holds the tag pipeline with its arrays, replacement and scrubber, and its
macros are placed by `syn/pnr/qpc_tag_macros.tcl` on a die sized from them.
MTT's outstanding manager is laid out the same way at its 128 PIDs
(`mtt_mshr`), with its register files placed by
`syn/pnr/mtt_mshr_macros.tcl`. The port delays are taken against the clock
at the first register's clock pin that the timer lists and that is not a
memory's, so that a unit's ports see the same clock tree as its neighbours
would inside `sb_top`. Every unit is signed off on setup and hold at both
corners, WC and BC, and its routed netlist is checked against its RTL by
the equivalence checker. The gate-level tests run `sb_top` from X once
with each engine as its full-size synthesized netlist, the rest in RTL, and
once with the five units around the engines as their layout netlists.

`make pnr` runs all of this as 25 jobs: the 19 layouts above and six
gate-level tests (`gate-units`, and `gate-qpc`, `gate-cqc`, `gate-srqc`,
`gate-mpt` and `gate-mtt`, each of which synthesizes its engine at full
size first). It runs `PNR_JOBS` jobs at a time (2 by default), the largest
layouts first, each layout on `PNR_CORES` threads (3). A job's output goes
to `build/pnr/runs/JOB.log` and its exit status to `JOB.status`, and each
layout's summary to `build/pnr/UNIT.rpt`. A job that misses does not stop
the others. At the end the target prints every summary and every status
and fails if any job failed or left no status. It needs `FLOW_HOME` and the
Python environment with cocotb in `build/venv` that `.ci/run` installs, and
stops at once without them. Single jobs: `make pnr-unit UNIT=NAME`, or a
subset such as `make pnr PNR_UNITS="csr qpc_tag" PNR_GATE_JOBS=`. The figures and the pass criteria are in `doc/timing.rst` (Place and
route).

The last full run was a plain `make pnr` from a clean checkout at 211fbcc
(`PNR_JOBS=2`, `PNR_CORES=3`). Its 25 jobs took 105 minutes, and every job
passed but `qpc_tag`, whose flow failed in global routing, so the target
failed in that one job. The QPC tag unit's band between its bank halves
then grew from 70 um to 120 um (f3799b0, RTL unchanged), and that layout
(`make pnr-unit UNIT=qpc_tag`) routes with no violation, holds and is
proved equal, but misses setup at WC by 174.7 ps. The other layouts depend
neither on that setting nor on any change after 211fbcc, and were not run
again. The figures of the layouts are under Measured results.

## Measured results

Each row names the commit it was measured at. The layouts and gate-level
tests of `make pnr` were last run at 211fbcc. Its RTL adds to that of
1cc2db8 the tag pipeline's bank read changes (Design review, rows b1 to
b8), and 1cc2db8 moves the S1 registers of a grant from the tag pipeline
into the front end (rows r1 to r5). Before it, the RTL was that of
1f308ab: release 1.1 with way partitioning, the mends of five faults found
at its ports (Design review, rows 53 to 56 and q4), and the write-back
match flop of the outstanding manager (row 57). Rows at 1f308ab and
earlier were measured before the S1 move, and the checks run on the S1
move itself are listed under Known issues. Rows at 83d1f4b and
d4b97c6 are of the mends before that flop, whose RTL differs only in the
outstanding manager's write-back check, and rows at d7acea1 and 5485c5c are
of release 1.1 before the mends. The layouts at 377ac36 are of the way-partitioning RTL before its
last change, which took the reset off the two mask registers of S2 and S3
(see `dv/mutants/README.rst`), and the CSR layout at d962a3e differs from
it only outside the CSR block. Rows at bb46980 to 26ca568 are of release 1.0
with the tag unit redesign, in which the data bank controls come from
registers and the decisions on a line's data errors are taken at S5. A row
at an older commit is of the RTL before that change, and is named as
such.
"CI run" is the clean-clone `bash .ci/run` with an empty HOME (see CI
times).
The specification's targets are in `doc/interface.rst`. The throughput mix
with 30% writes is our own addition, because the specification does not fix
the share of writes.

| Figure | Target | Measured | Result | Make target | Commit |
|---|---|---|---|---|---|
| Hit latency over a 50% miss mix with every PID in use | exactly 5 cycles | 1,261 of 1,261 hits at t+5 over the five caches, every cache at all its PIDs | pass | `make test` | CI run at d4b97c6 |
| The same, at least 5,000 hits per cache | exactly 5 cycles | 27,326 of 27,326 hits at t+5 (5,411 to 5,517 per cache) | pass | `make targets` | 946a664 |
| Hit latency with the ways split between functions 5 and 9 (0x3 / 0xC, then 0x1 / 0xE), misses parking in the hits' sets | exactly 5 cycles | 740 / 741 of 740 / 741 hits at t+5 over the five caches | pass | `make test` (test_hit_latency_split_masks) | CI run at d4b97c6 |
| nth chained response after the last fill beat, n = 1 to 9 | within n+3 cycles | n+3 for every n on every cache | pass | `make test` | CI run at d4b97c6 |
| The same, n = 1 to the PID count (64, 32, 32, 64, 128), clients ready | within n+3 cycles | n+3 for every n on every cache | pass | `make targets` | 946a664 |
| The same over a 50%-miss background on other lines | within n+3 cycles plus one per cycle the client's port carried another response | within the bound for every n on every cache | pass | `make targets` | 946a664 |
| nth request released behind a write-unlock granted in t, n = 1 to 5 and 10, reads and writes | within t+4+n+3 | t+4+n+2 for every n | pass | `make test` | CI run at d4b97c6 |
| Refused request cycles at the target load, 15% misses (30% for MTT), 1,500 requests, reads only and 30% writes | 0 | 0 on every cache in both mixes | pass | `make test` | CI run at d4b97c6 |
| The same over 20,000 offered requests after 2,000 of warm-up, reads only / 30% writes | 0 | 0 on every cache in both mixes, and no grant slot lost to any cause (retry check, queue room, idle cycle, replay, wake-up, credit, port rule, unlock lane, other); no miss kept from claiming by the claim block but 3 in SRQC at 30% writes, largest retry queue occupancy 11 to 15 | pass | `make targets` | 946a664 |
| Misses in flight (grant to response) in those runs, largest seen, against the miss capacity (Interface, Throughput) | under the capacity | reads only / 30% writes: QPC 77 / 75 of 98, CQC 44 / 40 and SRQC 41 / 42 of 66, MPT 70 / 75 of 98, MTT 134 / 124 of 170 | pass | `make targets` | 946a664 |
| QPC at the target load with functions 5 and 9 sharing it, ways split 0x3 / 0xC and 0x1 / 0xE, 30% writes, misses walking the sets / in 64 sets (doc/test_plan.rst, Targets) | none set, measured | refused cycles 0 / 20,312 and 0 / 21,153, longest wait of a parked miss none / 587 and none / 1,923 cycles, misses kept from claiming 0 / 78 and 0 / 282 | measured | `make targets` | 946a664 |
| Short QPC capacity cases (test_capacity): 80 misses then 240 hits at one request per cycle / 30% writes with every line in one data bank | 0 refused cycles | 0 / 756 (the one-bank stream is outside the throughput target, see Known issues) | pass / miss | `make test`, `make known-issues` | CI run at d4b97c6 |
| Other clients' retried requests while one client holds response ready low (CQC) | answered within three host round trips and 200 cycles (by cycle 1,199) | answered in cycle 716 | pass | `make test` | CI run at d4b97c6 |
| Translations accepted per cycle and latency, every read hitting, 0 / 1 / 2 MTT levels | one a cycle while a slot is free; latency not fixed | 0.74 / 0.70 / 0.37 per cycle (slot-bound 0.75 / 0.71 / 0.34), mean latency 21.2 / 22.7 / 46.7 cycles | pass | `make test` | CI run at d4b97c6 |
| The same with every walk missing (two levels, host latency 333 cycles) | the same | 16 accepted in 16 cycles, mean latency 1,053 cycles | pass | `make test` | CI run at d4b97c6 |
| Write back all and flush all over a full QPC (2,048 lines), cycles per line, clean / all dirty | a line issued every granted cycle (test bound for clean lines: under 5) | 1.01 / 10.91 for both (dirty set by the 32 write-back slots against 333-cycle host latency) | pass | `make test` | CI run at d4b97c6 |
| Top-level and unit tests | all pass | 375 passed, none failed (empty HOME), among them test_basic and test_ram_wrappers on the synthesis RAM wrappers and the RAM wrapper unit testbench; test_qpc_one_bank_writes, the one test listed as a known issue, failed as listed | pass | `make test` | CI runs at f845256 |
| Cover points of the test plan | reported | 100% of bins | pass | `make test` | CI run at d4b97c6 |
| Planted faults, deliberate test bugs (`dv/mutants/`) | every row killed, or proved equivalent, at most two waived | 105 rows over every unit and the synthesis RAM wrappers: 91 killed, each by the one test its row names, run alone, 12 proved equivalent (M026, M028, M034, M040, M050, M065, M066, M070, M087, M088, M113, M125), 2 waived (M004, M024), none open | pass | `make mutants` | CI runs at f845256 |
| Formal properties of the outstanding manager at 4 PIDs, with and without locks, and lock exclusion in the lock table | proved | all seven tasks pass (1-induction of the chain properties with and without the QPC lock walk and with the maintenance engine's hidden chains, the lock table with the forced unlock and the read-lock's drop at S5 by 1-induction and abc pdr, three cover tasks), with property 6 (the write-back match flop) in both builds, 1.3 and 2.3 minutes of wall time in the two runs | pass | `make formal` | CI runs at f845256 |
| Line and branch coverage of the RTL, top-level and unit suites | 90% of lines and 90% of branches | lines 99.7% (3,229 of 3,240), branches 94.4% (16,670 of 17,658), with the eleven exclusions of `dv/coverage/rtl_exclusions.txt`, each found by the text of its lines and none of them hit (five of them the engine modules, which hold no procedural code); the whole top-level suite in five parts on one Verilator model, data merged | pass | `make coverage` | CI runs at f845256 |
| Cover points in the same coverage run | every bin hit, or excluded with a reason | 394 of 394 bins hit and one excluded (the QPC stream on one data bank, hit only by its known-issue test) | pass | `make coverage` | CI runs at f845256 |
| `make ci` on eight cores, in a working copy beside other users' jobs (load average 13 to 25) | under 30 minutes | 30.1 minutes of wall time and 99.9 of CPU time, every step passed (see CI times) | miss | `make ci` | 93e0880 |
| CI run on eight cores | under 30 minutes | 46.4 and 61.7 minutes of wall time for two clean-clone runs of `.ci/run` with an empty HOME, one after the other on an otherwise idle machine (`make ci` 46.1 and 61.0 minutes, 284.6 and 385.5 of CPU time), every step passed. The coverage step, whose work did not change since bc55eda, took 31.5 and 43.2 minutes, so most of the rise is the machine's speed under load that day (see Known issues) | miss | `bash .ci/run` | f845256 |
| CI run on eight cores, before the run on the synthesis RAM wrappers | under 30 minutes | 14.8 minutes of wall time for the whole `.ci/run` on a clean clone with an empty HOME (`make ci` 14.6 minutes and 85.2 of CPU time), every step passed, on an otherwise idle machine; 24.4 minutes at d4b97c6 beside `make targets` and four layouts | pass | `bash .ci/run` | bc55eda |
| CI run on two cores (`taskset -c 0,1`) | well inside 2 hours | 55.2 minutes of wall time for the whole `.ci/run` on a clean clone with an empty HOME (`make ci` 55.0 minutes and 109.8 of CPU time), every step passed with the figures of the eight-core run at d4b97c6; 45.3 minutes at fe9b7d8, before the 19 tests of the mends. Not run again at f845256, which adds about 17 CPU-minutes (the synthesis-wrapper run, the RAM unit testbench and eleven mutant rows) | pass | `taskset -c 0,1 bash .ci/run` | 65723ba |
| Clock, whole design, layout estimate / netlist | 3.0 ns, no negative slack | +84 ps / -667.7 ps with buffer trees on signals to 8 or more data pins (the netlist's worst path is MPT's scrubber `line_single_q` through 70 cells into a data bank's chip-enable register); 1,822,000 cells, 260,091 registers, 809,831.4 um2, 440 s; at d7acea1, before the mends and without the trees, +62 ps / -1,510.5 ps on the QPC pipe tail's `s5_ctl_q` into a response router bank's write enable, 13 cells on one unbuffered net | pass / miss | `make synth` | 091b3b1 (RTL of 1f308ab) |
| Clock, QPC engine, layout estimate / netlist | 3.0 ns, no negative slack | +70 ps / -373.8 ps with buffer trees on signals to 8 or more data pins (540,006 cells, 76,327 registers; worst path the release engine's `w1_valid_q` through 66 cells into a data bank's chip-enable register); the same RTL without the trees -3,881.9 ps (the release bank's write address behind one small gate). Before the mends (b2ef4f4) -776.9 ps with the trees and -832.1 ps without, with the mends before the write-back match flop (c082c1d) -653.1 ps and -1,653.7 ps (`doc/timing.rst`, Mends of release 1.1) | pass / miss | `make synth-engine ENGINE=qpc` | 1f308ab |
| Clock, CQC / SRQC / MPT / MTT engines, layout estimate / netlist | 3.0 ns, no negative slack | +31 / +86 / +10 / +77 ps; -227 / -312 / -478 / -410 ps | pass / miss | `make synth-engine ENGINE=NAME` | 724f4d1 (CQC, MTT), fb1517b (SRQC, MPT) |
| Translation unit alone / prefetcher alone, netlist before buffering | 3.0 ns | +108 ps / +1,314 ps | pass | `make synth-xlate`, `make synth-prefetch` | 8346782, fa9332e |
| Place and route per unit at 3.0 ns, port delays against the clock at a register's clock pin: every net routed, no router violation, setup and hold at WC and BC, routed netlist proved equal to its RTL | all routed, 0 violations, no negative slack, proved equal | 18 of the 19 layouts pass (table below), the reduced QPC engine among them with its macro ring and its pins by line byte. The QPC tag unit misses. With the 70 um band of 211fbcc its flow failed in global routing with 12.6% of the die above what detailed routing can fill (154% at the tightest spot), and so did a second run (`make pnr-unit UNIT=qpc_tag PNR_CORES=6`) at the same commit. With the present 120 um band (f3799b0, same RTL, `make pnr-unit UNIT=qpc_tag`) it routes all 378,712 nets with 0 violations, holds at both corners and is proved equal, but misses setup at WC by 174.7 ps (total -1,266.8 ps) on the port-to-port path from `inst_line_i` to `dwq_inst_valid_o`. No ECO or metal-change script or patch exists in the tree, and no layout used one. The figures of every run are in `doc/timing.rst` (Place and route) | pass (18 units), miss (QPC tag) | `make pnr`, `make pnr-unit UNIT=qpc_tag` | 211fbcc (QPC tag f3799b0) |
| Gate-level test from X: every control output known out of reset, then misses, hits, write-backs and a lock | passes | all six gate-level jobs of `make pnr` at 211fbcc passed (status 0): `gate-units`, with the register block, prefetcher, maintenance engine, AXI master and translation unit as netlists, and `gate-qpc`, `gate-cqc`, `gate-srqc`, `gate-mpt` and `gate-mtt`, each with its engine's full-size synthesis netlist inside sb_top and the rest in RTL. Earlier runs, 3 of 3 tests each: QPC at 1f308ab, the RTL before the S1 move, in 7.8 GiB and 6.4 minutes, at 83d1f4b in 8.5 GiB and 5.8 minutes, at d7acea1, before the mends, in 8.5 GiB and 5.6 minutes, and at bb46980 in 8.3 GiB and 17.9 minutes; CQC at 724f4d1, SRQC and MPT at fb1517b, MTT at 724f4d1, the RTL before the bank change, in 3.6 to 6.9 GiB; the five units as netlists at fb1517b. The whole sb_top netlist was not run (see `doc/timing.rst`, Gate-level test) | pass | `make pnr`, `make pnr-gate-engine ENGINE=NAME`, `make pnr-gate-units` | 211fbcc, and 1f308ab, 83d1f4b, d7acea1, bb46980, 724f4d1, fb1517b |
| Protocol models (Rumur) | no violation, no deadlock, each run under five minutes | message model with the rules of the poisoned slots (every slot poisoned, marks of the waiting requests): all nine runs pass with no error and every cover hit, from 54,298 to 1,849,735 states and 2 to 59 s each (`msg_poison` 1,054,056 states in 12 s, `msg_poison_ecc` 1,849,735 in 20 s), and all 26 message fault runs fail as they must; pipeline model, unchanged since, with the bank reads at S2, the decisions at S5 and the rule of the refetch candidate's way: `pipe` 21,152,297 states in 236 s, `pipe_r1` 3,712,133 in 45 s and `pipe_warm` 2,118,912 in 22 s, no error, every cover hit, the two `pipe_warm` fault runs fail as they must, the other pipeline fault runs were last run before that rule | pass | `make model` | 63c5e8c (message model), 365248c (pipeline model) |

The layouts of `make pnr` at 211fbcc gave these figures. Slacks are in ps,
and every unit was proved equal to its RTL. The QPC tag row is its layout
with the 120 um band (`make pnr-unit UNIT=qpc_tag` at f3799b0, the same
RTL), since in the run at 211fbcc, with the 70 um band, its flow failed
in global routing.

| Unit | Size | Cells | Routed nets | DRC | Setup WC / BC | Hold WC / BC | Flow (s) | Result |
|---|---|---|---|---|---|---|---|---|
| `qpc` | whole, reduced size | 532,521 | 594,854 of 594,854 | 0 | +31.5 / +542.0 | +15.8 / +9.5 | 2,192 | pass |
| `cqc` | whole, reduced size | 162,312 | 173,545 of 173,545 | 0 | +241.1 / +714.8 | +30.6 / +19.4 | 420 | pass |
| `srqc` | whole, reduced size | 162,312 | 173,545 of 173,545 | 0 | +241.1 / +714.8 | +30.6 / +19.4 | 433 | pass |
| `mpt` | whole, reduced size | 162,009 | 173,239 of 173,239 | 0 | +208.4 / +692.5 | +26.2 / +16.2 | 452 | pass |
| `mtt` | whole, reduced size | 123,418 | 128,782 of 128,782 | 0 | +261.1 / +737.5 | +25.0 / +14.8 | 319 | pass |
| `qpc_front` | QPC unit, release size | 66,170 | 103,988 of 103,988 | 0 | +257.4 / +709.8 | +40.5 / +17.7 | 194 | pass |
| `qpc_tag` | QPC unit, release size | 341,666 | 378,712 of 378,712 | 0 | -174.7 / +457.5 | +17.1 / +9.0 | 1,218 | miss: setup WC |
| `qpc_mshr` | QPC unit, release size | 135,567 | 145,047 of 145,047 | 0 | +295.6 / +759.2 | +26.6 / +21.5 | 300 | pass |
| `qpc_router` | QPC unit, release size | 155,759 | 168,162 of 168,162 | 0 | +308.8 / +697.3 | +9.7 / +37.9 | 534 | pass |
| `qpc_wb` | QPC unit, release size | 30,028 | 34,168 of 34,168 | 0 | +240.0 / +733.5 | +34.8 / +47.2 | 111 | pass |
| `qpc_dwq` | QPC unit, release size | 92,258 | 100,681 of 100,681 | 0 | +138.7 / +671.4 | +9.1 / +12.6 | 300 | pass |
| `qpc_retry` | QPC unit, release size | 39,911 | 44,696 of 44,696 | 0 | +265.0 / +744.4 | +21.1 / +36.0 | 155 | pass |
| `qpc_lock` | QPC unit, release size | 1,466 | 1,688 of 1,688 | 0 | +754.2 / +981.6 | +37.8 / +37.7 | 48 | pass |
| `mtt_mshr` | MTT unit, release size | 140,390 | 143,447 of 143,447 | 0 | +317.8 / +768.1 | +0.6 / +26.1 | 505 | pass |
| `csr` | whole, full size | 67,627 | 69,086 of 69,086 | 0 | +488.4 / +844.0 | +28.9 / +32.0 | 212 | pass |
| `prefetch` | whole, full size | 5,176 | 5,245 of 5,245 | 0 | +1,109.2 / +1,155.1 | +37.8 / +36.9 | 58 | pass |
| `maint` | whole, full size | 3,610 | 3,982 of 3,982 | 0 | +735.5 / +982.1 | +69.4 / +37.2 | 54 | pass |
| `axi` | whole, full size | 11,825 | 15,666 of 15,666 | 0 | +461.2 / +937.5 | +51.9 / +31.7 | 67 | pass |
| `xlate` | whole, full size | 32,692 | 34,403 of 34,403 | 0 | +629.9 / +916.9 | +47.4 / +21.5 | 119 | pass |

`doc/timing.rst` has the synthesis figures per engine, the worst paths and
the figures of every layout run (Place and route).

## Known issues

This is the one list of known issues. A test that fails for a known reason
is also listed in `dv/tests/known_issues.txt`, from which the suite runs it
apart.

Features and behaviour

- Retry queue: while no write-back slot is free, claimed misses may take
  the last PID each time it comes back, so an unclaimed retry head can
  wait until a slot frees, and with every slot poisoned until the driver's
  invalidate (Interface, Freedom from deadlock).
- With every write-back slot poisoned, a woken parked miss whose own line's
  write-back failed takes a way, and a slot for a dirty victim, before it
  is answered ST_POISONED, so it holds its PID until the driver frees a
  slot (Design review, row s5). A maintenance line that waits for a freed
  slot has no bound on that wait, since client misses can take each freed
  slot first (row s6).
- The outstanding manager's write-back match flop equals the compare of
  the slot's line that it replaced only under premises of the cache around
  it: a slot's line changes only at its allocation, and a command that
  waits on a slot names one that holds its line. Both are assertions of the
  simulation, and property 6 of `make formal` proves the equality at 4
  PIDs and 2 slots. For a woken head the premise assertion takes the
  command's line, which is the head's own line only because S3 wakes it
  with that line, and nothing asserts that apart (the equality assertion
  would still fire). The top-level tests of a slot taken again run on SRQC
  alone.
- The scrubber skips the data of a line whose latest copy is in the data
  write queue, so a line rewritten more often than the queue drains can go
  unchecked by the scrubber for many sweeps (Interface, ECC and scrubber).
- Way partitioning: holds go round-robin over a cache's PIDs in any set, so
  a parked miss's wait is bounded (by the cache's PID count of closes of
  its ways) only while no other set has parked misses. Across sets no bound
  is given, and a miss is not shown to be answered if closes in other sets
  keep taking the order past it (Interface, Way partitioning and Freedom
  from deadlock).
- Way partitioning: a close wakes only its holder, and an ECC, refetch or
  scrub drop of a way wakes nobody, as in release 1.0, so other misses
  parked on the set can wait longer for an install, unlock or invalidate.
- Flush all waits on every fill-pending or locked way it meets, so a lock
  that is never released stalls it and the commands behind it. The driver
  must force-unlock and stop lock traffic first, as the Interface says.
- Flush all frees no poisoned write-back slot, whether or not its line is
  still cached. Only an invalidate of the index frees it (the Interface says
  so).
- Requests granted after an invalidate that met a fill-pending chain wait at
  the head of the retry queue until the invalidate has dropped the line, so
  other retried requests wait behind them. Correct, but slow under load.
- An MTT prefetch is offered only after a cycle in which no other requester
  asked for MTT, so a scan at one read per cycle gets its prefetches only
  when it pauses. This keeps the MTT throughput target, and the specification
  leaves free whether and when a prefetch is issued.
- Every data write queue drains at most two lines a cycle from its two
  RAMs. Requests that all read one data bank leave that bank idle only in
  the cycles the queue asks for, one in five, so 30% writes to that bank
  fill the queue and are refused (test_capacity.test_qpc_one_bank_writes,
  756 refused cycles over 1,200 requests, the one test in
  `dv/tests/known_issues.txt`). The Architecture (RAMs) states this case
  and leaves it outside the throughput target. The test expects no refused
  cycle, which we take to be more than the specification gives for such a
  stream. Since the bank reads are picked at S2, a request right behind
  another in the same set reads every way that request could leave dirty,
  so such a stream drains less often than at release (692 refused cycles).

Verification limits

- A double-bit tag error in the fill-pending way whose walk hands the lock
  on while write back all's B is due, and in the released way whose B then
  succeeds, are tested only by test_ecc_tags
  (test_tag_double_released_way_handoff and
  test_tag_double_released_way_b_ok), each over eight cycle offsets of one
  set at a time.
- The scrubber and the write queue reaching for the same free cycle, and
  scrub intervals of 6 and 7 beside one-bank traffic (Design review, rows
  40 and 41), are tested by test_scrub_busy. Row 41's exact case, one free
  cycle placed right after each asked read, cannot be built at one request
  per cycle, because the refused request stays valid and takes the next
  cycle, so the test checks the reads that free cycles allow within five
  cycles of an asked read. Two aged lines of one bank in the two RAMs at an
  asked cycle (row 34) are checked only by the write queue's assertions and
  by test_write_queue_idle_candidate.
- Synthesis warns that nine reads of the retry queue's 40- and 48-entry
  arrays by a 6-bit slot pointer can pass their end. The pointers wrap from
  the last slot to 0, and an assertion checks in every simulation that they
  stay inside the queue, but this is not proved. The equivalence check of
  the routed retry queue lets the RTL's x at such a read take any value, so
  it rests on the same argument.
- The testbench samples its ports each cycle through the bit string of the
  simulator handle (`handle._handle`), which is not a public cocotb call,
  to skip building a value object per read. That change, with the clock
  moved into the simulator interface, cut test_basic's CPU time by a fifth.
  A cocotb upgrade can break it.
- Once any way mask of a cache leaves out a way, the reference model lets
  every miss of that cache evict, because a miss may then pass over an
  invalid way outside its mask. The eviction counter is then checked only
  loosely from above. test_throughput_split_masks holds it to one eviction
  per host read as well.
- Way partitioning tests: test_partition_refused_cycles_short measured 0
  refused cycles for both splits, because its misses rarely meet in a set,
  so the split-mask figures come from the long runs of `make targets`.
  test_partition_shared_way_wait checks only the specification's bound of
  the cache's PID count of closes (the miss waited 2 to 4). The error
  record's test of two sources of one cache in one cycle relies on the
  Architecture's two-cycle delay of tag errors, since the ports cannot
  show that the two errors arrive together. test_review_q3_holder_without_slot
  does not reach the review's exact path (a holder that had parked for
  want of a write-back slot), for which no stimulus was found, and in
  test_review_q5_young_held_way only a hit one grant ahead of the woken
  miss made the held way young. The SVA cover points of the engine's
  partitioning logic (fallback taken, held way taken, hold ended untaken,
  hold kept through a young way, mask shapes) are not counted by any run,
  since the simulator's logs do not report SVA covers; the cover points of
  the test plan count what the ports show.
- The run of `sb_top` on the synthesis RAM wrappers takes test_basic and
  test_ram_wrappers only. The error-injection tests deposit into the arrays
  of the simulation wrappers and cannot run there. test_ram_wrappers never
  has all 24 entries of a data write queue valid at once (23 at most), never
  fills retry queue slots 34 to 39 (42 to 47 in MTT) together with the
  rest, fills the response RAMs written at a release and at a drain only as
  far as 30% response ready leaves them, and never uses the translation
  unit's words of the MPT and MTT response RAMs. The RAM wrapper unit
  testbench reaches every word of every shape.
- The RAM wrapper unit testbench checks that the one-read one-write wrapper
  holds its read word until the next read, which both versions do but the
  Architecture (RAMs) does not state. It drives no X on the inputs, and
  reset only at the start of a test, apart from its reset test of the
  single-port wrapper. Eight of the eleven mutant rows of the synthesis
  wrappers lie in generate branches that no shape of `sb_top` builds, and
  are killed on shapes that the testbench adds beyond the design.
- `set_of`, the set of a line index, is defined in `sb_tag_pipe`,
  `sb_way_state` and `sb_bank_pick`, and `tag_of` in `sb_tag_pipe` and
  `sb_bank_pick`. Each is one line whose width comes from the module's
  configuration, so a function in `sb_pkg` would need a cast at every call,
  and handing the modules sets in place of lines would add ports.
- CI missed the specification's half hour on eight cores at f845256: two
  clean-clone runs took 46.4 and 61.7 minutes and 284.6 and 385.5
  CPU-minutes, against 14.8 minutes and 85.2 CPU-minutes at bc55eda. That
  change added some 17 CPU-minutes of work, while coverage, whose work did
  not change, took 31.5 and 43.2 minutes. The RAM unit testbench alone took
  the same time on the idle machine before and after those runs (34 and 37
  s), so the machine ran the full parallel load far slower than on the day
  of bc55eda. The runs were not repeated on another day. The margin
  depends on the machine's load. The clean-clone `.ci/run` at 26ca568 took
  30.3 minutes beside two layouts and the whole-design synthesis, the one
  at 5485c5c 19.3 minutes beside `make targets` and a layout, and the one
  at d4b97c6 24.4 minutes beside `make targets` and four layouts.
  Coverage and the test step set its length. Pinned to two cores the whole
  `.ci/run` at 65723ba took 55.2 minutes, against 45.3 at fe9b7d8 before
  the 19 tests of the mends (see CI times).

Targets and sign-off

- The throughput target is met at full length since the retry queue grew
  to 40 slots (48 in MTT) and the write queue to 24 entries, sized in the
  Architecture (Budgets). The margin is statistical. The retry queue is
  sized to six standard deviations of the misses in flight, not to a worst
  case, and a model of the queue that counts the longer life of
  a miss that waits for a PID puts the chance that a full-length run
  reaches the miss capacity at about 1e-3 per cache and mix. The long runs
  report the largest number of misses in flight and every lost grant slot
  by cause, so such a run would show it.
- Timing: every engine meets 3.0 ns on the layout estimate, but the
  netlists before repair miss. Since cce24ad, synthesis of an engine or of
  the whole design builds buffer trees for signals that reach 8 or more data
  pins (tools/, Buffer trees in the netlist). Without them a net to some 40
  macro pins is timed from one small gate, and between the commits of the
  mends of release 1.1 that alone moved the QPC netlist slack from -832.1 ps
  to figures between -1,327.4 ps and -3,833.3 ps, on paths whose logic did
  not change (Design review, row 58). On the RTL of 1f308ab the QPC engine
  meets the estimate by 70 ps and its netlist misses by 373.8 ps, from the
  release engine's `w1_valid_q` into a data bank's chip-enable register (66
  cells), where the RTL before the mends misses by 776.9 ps under the same
  setting. The whole design (`make synth`, RTL of 1f308ab) meets the
  estimate by 84 ps and its netlist misses by 667.7 ps, on MPT's scrubber
  into a data bank's chip-enable register. CQC, SRQC, MPT and MTT were
  last synthesized alone at 724f4d1 and
  fb1517b, without trees (-227 ps to -478 ps, estimates met), and their
  reduced layouts on the RTL of 1f308ab pass (`doc/timing.rst`, Place and
  route).
- Place and route: every unit is laid out alone, the QPC engine whole at
  the reduced size and by its units at release size, and CQC, SRQC, MPT
  and MTT whole at the reduced size, and each is signed off on setup and
  hold at both corners. In the plain `make pnr` at 211fbcc every layout
  and gate-level job passed but the QPC tag unit, so `make pnr` fails in
  that one job. The QPC tag pipeline with its arrays, replacement and
  scrubber (`make pnr-unit UNIT=qpc_tag`, macros placed by script, a die of
  918.54 by 511.38 um with a 120 um band between the bank halves since
  f3799b0) routes all 378,712 nets with no violation, holds at both corners
  (+17.1 ps at WC, +9.0 ps at BC) and is proved equal to its RTL, but
  misses setup at WC by 174.7 ps (total -1,266.8 ps), its best figure so
  far. The worst path runs from the install line `inst_line_i` through the
  way states' loss lookup among the 2,048 ways to `dwq_inst_valid_o`, a
  port-to-port path with the 1,200 ps that the two 900 ps port budgets
  leave. Taking it off that path needs RTL that looks the loss up a cycle
  ahead of the install, which was not written. With the 70 um band of
  211fbcc its global routing failed (12.6% of the die above what detailed
  routing can fill), and the best run before, at 06a1b97, missed setup at
  WC by 499.6 ps and hold at BC by 5.4 ps. The reduced QPC engine passes
  since its macro ring and its pins by line byte (+31.5 ps of setup at WC,
  +9.5 ps of hold at BC). The hold slack of several units is under the 20
  ps that repair aims for, though not negative (the reduced QPC engine at
  both corners, the write queue at WC +9.1 ps and BC +12.6 ps, MTT's
  outstanding manager at WC +0.6 ps, the response router at WC +9.7 ps,
  and others in `doc/timing.rst`, Place and route). The response router
  and the write-back buffer are repaired with hold aims of 40 ps and 50
  ps, because with the 20 ps aim they missed hold at WC by 1.8 ps and
  14.6 ps.
- The S1 registers of a grant now sit in the front end (81f0e09), so its
  grant select ends at a register, and the QPC front end passes in its
  first run on that RTL, where the last three runs had missed with the
  select driving `grant_mask_o`. Its worst setup path at WC runs from
  `retry_free_i` through the arbiter to `req_ready_o` (+257.4 ps). Its hold
  slack at BC (+17.7 ps, `s1_data_q` to `s1_data_o`) is under the 20 ps
  that repair aims for, though not negative. The same change gives the
  QPC tag unit the S1 registers at its ports, so its tag RAM read address
  now comes from an input, and the reduced engines hold the changed units.
  Both were laid out again at 211fbcc (Place and route above).
- The S1 move (1cc2db8) and the tag pipeline's bank read changes after it
  have been through the whole of `.ci/run` on a clean clone (at 3142df7)
  and through `make pnr` (at 211fbcc, the same RTL). No unit testbench of
  the front end or the tag pipeline exists.
- The reference register of the port delays is the first that the timer
  lists (memories skipped since 05a9c7a), not one chosen for its place on
  the tree, so a port is off from the unit's registers by up to the tree's
  skew (266 ps in the write-back buffer). No unit was run inside `sb_top`,
  so the wires between units are not timed. The gate-level test takes one
  engine netlist at a time, so no run has two engines as gates, and the
  netlist of the whole `sb_top` did not fit the machine's memory beside
  other jobs. At BC the flow's timer skips the A-to-Y arc of the XOR2x2 and
  XNOR2x2 cells of the FF library, so a hold path through them may go
  untimed. Details are in `doc/timing.rst` (Place and route).
- Inside the engine the install still reaches the bank reads and the write
  queue's hold outputs through the write queue's probe, which holds the
  install in the same cycle. The bank pick without the install and the
  loss lookup by the S2 row remove that path only in the QPC tag unit laid
  out alone (Design review, b7). A second probe vector without the install
  would remove it in the engine too, and was not made.
- An equivalence check of a routed netlist against the RTL of another
  revision (the front end at 914940a against b85437e, before and after the
  S1 move) ended not equivalent, with 5,267 registers left unmatched, and
  the cause was not found. The per-unit check of each routed netlist
  against its own RTL passes as the tables show. The two revisions were
  compared instead in lockstep at the engine ports (`dv/lockstep`), which
  found no difference in the runs its README lists, but cannot inject ECC
  errors and runs two-state from zero.
- The engine gate-level runs take the synthesis netlists, not routed ones,
  with no delays (`-nospecify`) and with our models of the RAM macros, so
  they check the logic that synthesis built, not timing. The reduced CQC,
  SRQC, MPT and MTT layouts up to e450eaa and 1449b0d were made from tops
  that left the maintenance outputs unconnected, so they lack the logic that
  drives only those outputs. Their layouts at 933d0a7 (MTT), 911f81f (CQC,
  SRQC) and bba3e4e (MPT) are from the present tops in `syn/pnr/tops/`,
  which share the engine modules' body and connect them (layout synthesis of
  CQC at the reduced size: 128,984 cells). CQC, SRQC and MPT got a 30% core
  there, because on the 40% core CQC stopped in global routing with
  congestion and MPT's detailed routing had not converged after 26 minutes.
  A simulation ended by the kernel's out-of-memory killer is reported by the
  make include as a wall-clock time-out, because both end with status 137.
- Several RAMs are read or written in cycles that need no access, to keep
  selects off their enable nets. The outstanding manager's line RAM and
  payload RAM read in every cycle, the router writes the release RAM at
  every accept, taken or not, both RAMs of each data write queue read in
  every cycle, and the payload RAM is written at the pool's next PID for
  every write at S3 or offered bind while a PID is free, whether or not
  the request takes the PID. This costs dynamic power (in QPC up to 2,048
  bits of line RAM, 2,304 bits of payload RAM read and as many written,
  and a 2,060-bit release RAM word a cycle), which has not been
  estimated.
- The mutant proofs of the response router (M070, M087, M088) are built
  with a response of the tag, the status and one data byte, because with
  the full width M070 took up to 1,000 s. The argument that one byte stands
  for any width is given in `dv/mutants/README.rst` (Equivalence proofs),
  and is not itself proved.
- The message model (`make model`) is cut into seven configurations that
  leave out combinations of events (Protocol models, What the models leave
  out). It does not model flush all, range invalidates, tag errors, or
  double-bit errors in locked lines or dirty victims.
  On a busy machine `msg_cap` and the pipeline model run past the
  five-minute limit of `make model` (1,002 s and 581 s with two threads
  each at release), so `TIME_LIMIT` has to be raised there. On an idle
  machine every run ends within it.
- The pipeline protocol model found, after the bank and data-error change,
  that a read on a clean line with a double-bit error could be passed by a
  later write of its line when a miss between them took the read's way as
  its victim while the read was still at S4. The RTL now keeps such a way,
  clean or dirty, from being taken until the read has left S5, and
  test_protocol_cases.test_model_refetch_victim reaches the case (it fails
  on the RTL before the change). The model also showed that the release
  model's grant counted requests twice and never granted two client
  requests in consecutive cycles, so the release `pipe` results did not
  cover back-to-back requests.
- The formal proofs (`make formal`) are at 4 PIDs, 2 sets, 2 ways and
  two-beat fills, not at the engines' sizes, and lock exclusion is proved for
  the lock table against a model of the tag array's lock rules, not against
  the tag pipeline. The harness takes from the tag pipeline, by its own
  rules, that a lock is dropped only at the S5 of the hit that took it, and
  it lets an invalidate hide any visible head, which covers more than the
  engine does. abc pdr does not converge on the build with locks, so that
  build is proved by induction alone, and on the build without locks
  (`make -C dv/formal/mshr cross`, outside `make formal`) it no longer
  decides within 15 minutes. Liveness is not checked.
- Mutants M004 and M024 (reset values of two tag pipeline registers) are
  waived as equivalent by an argument from the RTL, not by a proof.
- The settled-pair proof of M040 builds the whole tag pipeline with its
  modules, and its time depends on the machine's load (90 s in the CI run
  at 83ca3cf, up to about 9 minutes on a loaded machine).
- Design review row 50 (the owner's requests four and five cycles after a
  read-lock that refetches, with the retry queue full) was not reached by
  its test, in which the front end refused both requests until the queue
  had drained. Whether another timing reaches the overflow was not worked
  out.
- The error record, when one cache reports several errors in one cycle,
  keeps the lowest source and sets OVERFLOW. The register description
  covers several caches at once but not this case, and no test checks it.
- Two internal grant rules of the RTL are wider than the Interface states,
  and neither can be seen at the ports: every maintenance request is
  exempt from the retry-slot check (the maintenance engine never enters the
  retry queue), and a forced unlock is also held for room in the unlock
  stage.
- The SECDED codec has six lines that can take a planted fault; two were
  drawn.
- Two cases of the review of the poisoned-slot mends have no directed
  top-level test: a replay at S4 or S5 that may still refetch when the
  invalidate frees its slot (the retry queue's unit test
  test_retry_lost_marks checks its mark) and an invalidate in the cycle in
  which the S5 check poisons a dirty victim's slot (the assertion
  a_release_after_poison_shown of `sb_wb_buffer` checks the rule). The
  message model's traces of a write back all that meets a lock with every
  slot poisoned, an invalidated chain that closes dirty, a read-lock that
  waits for a slot and a lock waiter in the retry queue have no top-level
  test of their own.
- The reference model accepts a host error from a command once as many
  lines as the cache has write-back slots hold unfreed poison, an upper
  bound on the poisoned slots, and it accepts either answer for a request
  of a locked line, or of a line poisoned in its way, that waited through
  the failure. Those cases rest on the explicit status checks of their
  tests (test_maint, test_hazards, test_ecc.test_poisoned_way_retry_waiter).
- test_scrub_install_in_write_queue found the scrubber fault of release 1.1
  in MPT and MTT only, depending on the seed, so it is not shown to reach
  the case in QPC, CQC and SRQC. The turn passing of the arbiter after a
  lowered weight is checked by its assertions, not at the ports.
- Claims and the kept PID are not in the protocol models, and the arguments
  that nothing starves behind them (Interface, Freedom from deadlock) are
  written out, not model-checked. A bind turned away by S3
  (`bind_refused_q`) was seen in one directed test only.
