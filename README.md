# Milos-GNSS

Milos-GNSS is a dual-frequency GPS L1C and L2C and Galileo E1 OS acquisition
and tracking baseband in SystemVerilog. It takes two front-end sample streams at
16.368 MHz, searches satellites with a block-floating-point FFT over up to
161 Doppler bins, confirms candidates in 64 time-domain correlators, tracks
up to 32 channels in two correlator lanes under a shared loop engine, and
writes measurement, correlator and event records into host memory over AXI4.
The core clock is 360.096 MHz, 22 times the sample clock.

```
 i_l1_*  --> [ FE port L1 ]--+                              AXI4-Lite
 i_l2_*  --> [ FE port L2 ]--+--> [ time base ] ----+         |
            (async FIFOs)         sample bus, T     |   [ registers, job queue,
                                                    |     shadow sets, IRQ ] --> o_irq
       +----------------+---------------+-----------+--------+
       |                |               |                    |
 [ capture ]      [ lane 0 ]       [ lane 1 ]        [ verification ]
       |           16 slots         16 slots          64 correlators
 [ replica ]-----+  code memory     code memory             |
       |         |      |  dumps        | dumps             | state loads
   [ FFT engine ]|      +------> [ loop engine ] <----------+
       |         |               CORDIC, filters, FSM
 [ peak search ] |                      |  updates, records, events
       |         +-- code reads         v
       +-------------------------> [ DMA and record rings ] <--> AXI4 master
```

Release 1.0 of the block (tag v1.0) tracks GPS only. Its RTL is that of
commit 2989a94. Release 1.1 (tag v1.1) adds Galileo E1 OS on the RTL of
commit fd92355. The RTL of this tree is that of commit ae1f4df, where a set
with new code fields that applies while a state load is pending makes the
lane fetch the load's code words or place its L2C generators again under the
new set. The commits after it change documents, tests and the proofs'
harnesses only. The syntheses, the layouts and equivalence checks of the
lane, the register block and the front-end port, the gate-level runs, the
random sweep, the seeds of the release and the worst recovery scenario of
each signal ran on the RTL of commit ae1f4df. The other eight units have the
same RTL as in release 1.1, and their layouts are those of commit fd92355.
The other recovery scenarios ran on the RTL of commit bf50051. Every other
figure names the tree it was measured on.

The interface, every register and record, and the sample-exact arithmetic
are specified in `doc/interface.rst`. The design review is in
`doc/design_review.rst`. The tool commands of the flow are in `tools/`
(see `tools/README.rst`).

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file; `mls_gnss.f` lists the sources, `builds/` the parameters of each shipped build, `macros/` behavioural models of the SRAM macros for simulation |
| `dv/` | unit testbenches (`dv/tb/<unit>/`), the top-level harness and tests (`dv/tb/top/`), the full-size search bench (`dv/tb/search/`), the C++ reference model (`dv/model/`), the scenario generator, test inputs (`dv/tests/cases/`), mutants |
| `doc/` | specification and design notes (reStructuredText) |
| `sw/` | C register header for software |
| `formal/` | SymbiYosys proofs |
| `tools/` | the flow's tool commands |

## Builds

| build | `FFT_POINTS` | `CHANNELS` | `SAMPLE_WIDTH` | `CODE_CHIPS` | `ACC_WIDTH` | used for |
| --- | --- | --- | --- | --- | --- | --- |
| default | 65,536 | 32 | 4 | 10,230 | 28 | the product, synthesis and two short top-level jobs |
| r1k | 1,024 | 4 | 4 | 1,023 | 28 | most top-level tests |
| r2k | 2,048 | 4 | 2 | 1,023 | 24 | 2-bit samples |
| r4k | 4,096 | 4 | 4 | 1,023 | 28 | acquisition tests |
| r16k | 16,384 | 8 | 4 | 1,023 | 32 | accuracy target, tracking |
| c32 | 1,024 | 32 | 4 | 1,023 | 28 | 32 channels dumping together |
| c12 | 2,048 | 12 | 2 | 1,023 | 24 | a channel count that is not a power of two |
| l10k | 1,024 | 4 | 4 | 10,230 | 28 | the recovery target on the real code |

Every build is linted and elaborated in CI.

## Running

```
make lint          # Verilator -Wall and slang on every build
make elab          # synthesis reader: no latch, loop, undriven or multiply driven net
make formal        # unbounded proofs; make formal-sim runs the same properties in the simulator
make mutants       # the 36 deliberate test bugs of dv/mutants/table.tsv
make test          # unit and top-level tests; ends with "N passed, N failed"
make coverage      # line, branch and cover-point coverage merged from the runs of make test
make search-full   # one 161-bin search at 65,536 points (outside CI, about 8 minutes)
make fft-full      # the FFT unit test at 65,536 points (outside CI)
make half-bin-full # a half-bin pass on a 10 ms dwell of the default build (outside CI, about 6 minutes)
make cl-window-full  # CL jobs across their window on a 20 ms dwell, l10k build (outside CI, about 9 minutes)
make recovery      # the recovery target on the l10k build (outside CI, CPU hours per scenario); SIGNAL=e1 for E1
make recovery-model  # the same ten scenarios on the reference model only
make synth         # synthesis and timing of the default build (see syn/README.rst)
make pnr           # place and route of the default build, unit by unit (outside CI)
make pnr-<unit>    # one unit, for example make pnr-timebase
make equiv         # each routed unit netlist proved equal to its RTL
make gate-sim      # gate-level tests of dv/tb/gate/tests.txt
make pnr-corners-<unit>  # time and check a finished unit layout again
make random-sweep  # random_mix on SWEEP_SEEDS seeds (100 by default, outside CI)
make test-release-seeds  # the seeds of dv/tb/top/release_seeds.txt, which each release runs (outside CI)
make test-times    # writes the CPU seconds of the last make test into dv/tb/top/times.txt
```

`make recovery` runs its scenarios on `JOBS` processes (all cores by default)
and takes a list of seeds in `SEEDS`, for example `make recovery JOBS=3
SEEDS="1 2 3"`. `SIGNAL=e1` runs the ten E1 scenarios (4,092-chip codes on
the l10k build, 4 ms dumps) in place of the L1C ones. A scenario is about 100 million core cycles and took 60 to 75
minutes on one core of a shared machine, so the ten need about 12 CPU hours.
`RECOVERY_CYCLES=N` stops each scenario after `N` core
cycles, to time the build. It builds a testbench of its own with faster
simulator and compiler settings than the test builds, with the assertions on.

`make test` runs the unit tests, the model checks and every top-level build
and test from one pool of `JOBS` cores (`dv/run_tests.py`). Each top-level
build is made once and shared by its tests, a test starts as soon as its
build is there, and the task with the longest chain behind it starts first,
by the times in `dv/tb/top/times.txt`. `python3 dv/run_tests.py --list
dv/tests.txt --top dv/tb/top/tests.txt --jobs 8 --plan` prints the schedule
that these times give, without running anything. `dv/tb/top/run.sh` writes
the wall and CPU seconds of every top-level run to `build/test/top/times.txt`,
and `make test-times` copies the CPU seconds of the last `make test` into
`dv/tb/top/times.txt`, so a new test gets its time from its first run. The
caller's `JOBS` is not passed on to the tests, because the peak bench takes
the number of its search jobs from it.

The r1k, r4k and c32 testbenches are profile-guided builds. `run.sh` compiles
each of them with `-fprofile-generate`, runs one of its tests (`reload_error`,
`acq_confirm_track` and `sync_all`) for its first 600,000 core cycles
(`DV_CYCLE_LIMIT`), and compiles it again with `-fprofile-use`. The compiler
cache is not used for these builds. `DV_PGO=0` makes a plain build.

The verification unit's testbench is built once (`verify_build`) and its
blocks run as four parts side by side, `verify_unit_1` to `verify_unit_4`.
Each part starts from a reset of its own and prints its own summary line,
and `make coverage` merges the data of all four. `dv/tb/verify/run.sh N`
builds the bench if a source has changed and runs part `N`, and without an
argument it runs every block in one process. The FFT bench is a build of its
own at every size, and it runs as five tests, `fft_unit_conflict` for the
bank-conflict check and `fft_unit_1024` to `fft_unit_16384` for the sizes.

`.ci/run` installs what the tests need and runs `make tools-check`. It then
runs `make test`, with `make lint`, `make elab`, `make formal`, `make
formal-sim` and `make mutants` beside it. The mutant rows run at once, but
their verdicts wait for the results of `make test`, which are their
baseline, and `make coverage` runs when `make test` has ended. Every build
of the run goes through a compiler cache (ccache, in `build/ci/ccache`), which
the mutant rows share. A mutant row stops at the first failed check of its
test (`dv/mutants/README.rst`). Every stage runs, the run fails at its end if any
stage failed, and its last line is the count of `make test`. The tests need
Verilator, a C++ compiler, Python 3 with NumPy and SciPy, slang, SymbiYosys
with yices, bitwuzla and boolector, and the synthesis reader.

Each stage prints its start and end second, counted from the start of the
run, when it ends. Before the closing count the run prints the same times as
one table, with the setup (packages and `make tools-check`) as its first row,
and then the time of the whole run. The table also gives the CPU seconds
(user and system) of each stage, read with the shell's `times` before and
after it, and the run prints the CPU seconds of all its processes after the
table. The table is also kept in `build/ci/stages.txt`, one line of name,
start and end second and CPU seconds per stage. The lint, elaboration and
formal stages run one after another, so their rows show where the checks
spend their time beside `make test`.

### Time of the CI run

`.ci/run` has a budget of 12,000 CPU seconds (user and system), 120 minutes
of wall time on 2 cores and 30 minutes on 8. Each run below started from a
clean clone with an empty `HOME`, and `/usr/bin/time` measured the whole of
`.ci/run` around it.

| cores | commit | wall time | CPU s, user + system | result |
| --- | --- | ---: | ---: | --- |
| 2 (`taskset -c 0,1`, so `nproc` and `JOBS` are 2) | 12a45b0 | 5,811 s (96.9 min) | 11,323 (10,942 + 381) | every stage passed, 198 tests, 98.8 % of lines and 98.1 % of branches, 112 of 133 cover points hit and 21 out of reach with their reasons, 32 mutants killed |
| 8, nothing else running | e4fa596 (the RTL and tests of 12a45b0) | 1,278 s (21.3 min) | 9,857 (9,449 + 408) | every stage passed, 198 tests, the same coverage and cover points, 32 mutants killed |
| 2 (`taskset -c 0,1`, so `nproc` and `JOBS` are 2), on a new machine (the compiler cache installed and empty) | 5946605 (the RTL of release 1.1) | 4,863 s (81.0 min) | 9,417 (9,073 + 344) | every stage passed, 221 tests passed and `commit_near_load` failed as listed, 98.8 % of lines and 98.1 % of branches, 112 of 133 cover points hit and 21 out of reach with their reasons, 32 mutants killed |
| 2 (`taskset -c 0,1`, so `nproc` and `JOBS` are 2), the compiler cache empty | 4d50da8 (the RTL of commit bf50051) | 9,221 s (153.7 min) | 17,935 (17,467 + 468) | every stage passed, 223 tests passed and `commit_near_load` failed as listed, 98.8 % of lines and 98.1 % of branches, 112 of 133 cover points hit and 21 out of reach with their reasons, 32 mutants killed |
| 2 (`taskset -c 0,1`, so `nproc` and `JOBS` are 2), the compiler cache empty | 86d4dae (the RTL of commit bf50051) | 6,130 s (102.2 min) | 11,878 (11,461 + 417) | every stage passed, 223 tests passed and `commit_near_load` failed as listed, 98.8 % of lines and 98.1 % of branches, 112 of 133 cover points hit and 21 out of reach with their reasons, 32 mutants killed |
| 8, the compiler cache empty, beside two recovery scenarios for its first 27 minutes | cfbd250 (the RTL and tests of this tree) | 1,698 s (28.3 min) | 12,072 (11,649 + 423) | every stage passed, 230 tests passed and `commit_near_load` failed as listed, 98.8 % of lines and 98.1 % of branches, 114 of 135 cover points hit and 21 out of reach with their reasons, 32 mutants killed |

The two-core run of commit 12a45b0 had the machine's other six cores busy
with recovery scenarios and a unit layout, and that of commit 5946605 ran
beside eight recovery scenarios, a random sweep and simulations pinned to
the other six cores, so their wall times are those of a loaded machine. The
run of commit 4d50da8 had fifteen recovery scenarios, a random sweep, the
seeds of the release and two syntheses on the other six cores, and every
stage took about twice the CPU seconds of the run of commit 5946605,
including those that this tree does not change (`make lint` 105 against 59,
`make formal` 441 against 244, the mutant rows 2,482 against 1,238). Its
wall time is over the budget of 120 minutes and is that of the loaded
machine, not of a machine with two cores of its own. The run of commit
86d4dae, after the machine had restarted, had two syntheses (three threads each) and
one simulation on the other six cores in its first 15 minutes and nothing
after them. Its stages took between the CPU seconds of the two runs before
it (`make lint` 70, `make formal` 342, the mutant rows 1,680), and it met
the budgets of 120 minutes and 12,000 CPU seconds. The run of commit
cfbd250, which holds the RTL and tests of this tree, had two recovery
scenarios on two of its eight cores for its first 27 minutes. It met the
budget of 30 minutes on 8 cores and used 72 CPU seconds over the budget of
12,000 (`make lint` 75, `make formal` 250, the mutant rows 1,894). Its time
on 2 cores was not measured (Known issues).

Of the 9,417 CPU seconds of commit 5946605, `make test` took 7,856 (the
test row less the checks that ran beside it), the mutant rows 1,238, `make
formal` 244, `make lint` 59 and the setup, `make elab`, `make formal-sim`
and `make coverage` 20 together. The stage table that `.ci/run`
prints shows the checks' CPU seconds inside the test row and those of the
mutant rows inside the coverage row, because the shell counts a background
stage's time when it ends, in whichever stage is then running. The release
1.0 run on 8 cores took 2,525 s and 19,690 CPU seconds, and the cut since
came from the profile-guided builds, mutant rows that
stop at their first failed check and the 27 seeds below.

### Seeds of a release

A seed of a test that runs on several seeds of one build leaves `make test`
only when every line, branch and cover point that it reaches is also reached
by runs that stay in `make test`, so the coverage figures and the cover
points hit stay exactly as they were. `dv/scripts/coverage.py --spare` lists
such seeds from the data of a `make test` run. The seeds taken out are listed
in `dv/tb/top/release_seeds.txt`, and `make test-release-seeds` runs them
for each release.

The 27 seeds below left `make test` (all on r1k). When they were moved, each
was checked against the coverage data of 77 passing top-level runs on the r1k
coverage build, each run with `dv/tb/top/run.sh --run TEST SEED r1k`. They are the 27
seeds and 50 runs that stay in `make test`, among them every seed of these
tests that stays. With the 27 seeds left out, the
other 50 runs reach exactly the same lines (1,396 of 1,433), branches (2,275
of 2,384), cover points (84 of 126) and per-file figures as all 77, by
`dv/scripts/coverage.py`. The first seed of every test stays, seeds of the
front-end stall and stop tests were not moved, and seeds of under about 20
CPU seconds stay because they cost little.

| test | seeds kept in `make test` | seeds moved to `make test-release-seeds` |
| --- | --- | --- |
| `random_mix` | 201, 205 | 202, 203, 204, 206, 207, 208, 209, 210 |
| `recovery_setting` | 34, 78 | 76, 77, 79, 80 |
| `sync_data` | 31 | 104, 105, 106 |
| `load_while_tracking` | 39, 81 | 82, 83, 84, 85 |
| `commit_on_dump` | 17, 75 | 71, 72, 73, 74 |
| `parity_reload` | 35 | 101, 102, 103 |
| `cl_job_end_of_code` | 70 | 72 |

For release 1.1, `make test-release-seeds JOBS=2` on the tree of commit
fd92355 passed all 27 seeds and the model's own check (`28 passed, 0
failed`, 14.8 minutes of wall time), and `make test-release-seeds JOBS=6`
on the tree of commit 5946605, whose model counts a dump length on across
the epoch and applies a frozen set at a stop, passed them again (`28
passed, 0 failed`, 7.4 minutes on six cores). On the tree of commit
ccd5334, with the RTL of commit bf50051, `make test-release-seeds JOBS=2`
passed all 27 seeds and the model check again (`28 passed, 0 failed`, 27.3
minutes of wall time beside recovery scenarios, 3,168 CPU seconds). With the
RTL of commit ae1f4df, `make test-release-seeds JOBS=3` passed them again
(`28 passed, 0 failed`, 12.8 minutes of wall time beside layouts, syntheses
and simulations).

### Cost of the simulation

The r1k build was profiled on the release 1.0 RTL, where it ran 149 of the 179
top-level tests (140 of 201 in this tree), with
`track_l1c` seed 16 (1,346,569 core cycles) as the measured run. Every
figure is user and system CPU seconds from `/usr/bin/time` on the shared
8-core machine, and the runs marked loaded ran beside about 20 other
processes. The run passed at the same cycle on every build, and every build
with full coverage gave exactly the same coverage counts.

| build of `dv/tb/top/run.sh --build r1k` (`DV_JOBS=2`) | build CPU s | `track_l1c` seed 16, CPU s |
| --- | ---: | ---: |
| coverage, as in `make test` | 137 | 84.1 (91.1 loaded) |
| no coverage (`DV_COVERAGE=0`) | 197 (loaded) | 30.5 (loaded) |
| line coverage only | 172 (loaded) | 85.5 (loaded) |
| cover points only | 156 (loaded) | 57.6 (loaded) |
| coverage without `--output-split-cfuncs 1000` | 550 (loaded) | 91.1 (loaded) |
| coverage, Verilator `-O3` | 157 (loaded) | 87.3 (loaded) |
| coverage, model compiled at `-O3` (`OPT_FAST=-O3`) | 181 (loaded) | 94.6 (loaded) |
| coverage, profile-guided (instrumented build, training run, build from the profile) | 212 + 103 + 201 (loaded) | 30.2 (loaded) |

A `perf record` of the coverage build on the same run put 98 % of the
samples in the Verilated model. Of the whole, the sampling of the
assertions took 4.9 %, the runtime's check that assertions are enabled
4.1 % and the covergroups 2.3 %. The harness (`dv/tb/top`) took 0.6 %, the
C++ reference model (`dv/model`) under 0.1 % and the C library 0.5 %. Line
coverage is most of the cost of a coverage run, and the profile-guided build
won it back. The training run above was `reload_error` seed 36 in full (1.12
million cycles). The builds of `make test` train on 600,000 cycles, and the
scenario cases took 65 CPU seconds to write (`run.sh --cases`). The hit rate
of the compiler cache was not measured, since that machine had no ccache.

On the profile-guided builds, with `dv/tb/top/run.sh --build NAME` and
`dv/tb/top/run.sh --run TEST SEED NAME` on the loaded machine, the r1k build
took 427 CPU seconds (508 s of wall time with two compiler jobs) and the c32
build 546 (with one). `random_mix` seed 202 ran in 33 CPU seconds against
109 on the plain coverage build, with the same log and coverage counts,
`load_refused_cl` in 105, `handover_retry_twice` in 106 and `sync_all` (c32)
in 158. The 17 r4k tests ran in 265 CPU seconds together
(`dv/run_tests.py --only r4k`) and passed. No top-level test was shortened
or merged.

## Features

Every unit of the plan is built and runs in the top level. What works, by
unit:

- Front-end ports: 2- and 4-bit offset-binary or sign-magnitude samples mapped
  to odd levels, one FIFO entry per sample clock, gaps marked bad, 16-entry
  asynchronous FIFO whose two sides survive each other's reset, sample, gap
  and saturation counts, fault flags (a disabled band is never down),
  double-buffered level histograms on the raw samples, and pulse blanking
  after the histogram with a blanked-sample count.
- Time base: 22-cycle frame, priming to 8 entries, underflow and overflow
  slips with re-priming and events, sample-clock stalls counted at any FIFO
  fill and filled with bad samples at their true sample times, one slip per
  stop, a stop that would count past 31 missing samples taken as an
  underflow at its first missing sample, stated pointer-crossing latencies,
  64-bit sample time, gap-end
  register, double-buffered snapshots with whole-snapshot drops.
- Acquisition: capture with band select, mixer NCO and half-bin offset onto
  an exact point grid, replica builder for the L1C pilot (TMBOC), zero-filled
  CM, and CL segments placed by jump-ahead and zero-padded over half the
  dwell (CL jobs), FFT engine with four buffers of four banks, radix-4 passes
  with a first radix-2 pass at odd sizes, block floating point with rounding
  half to even, block shifts from the largest `|I| + |Q|`, the first inverse
  shift from the two buffers' energies and a saturation count in the result,
  fused conjugate product and bin rotation, peak search with four candidate
  lists, exclusion window, exact floor and ratio tests. A finished result is
  held until it is taken, and the next job's streamed pass waits for it. A
  channel's code is in use from the push of a job that names it until its
  result and candidates are taken, and while a verification task reads it.
- LFSR jump engine: companion-matrix powers 2^0 to 2^19 built from the taps by
  repeated squaring into RAM, one matrix per bit of the position, at most 512
  cycles per jump whatever the position, matrices of the two latest tap words
  held.
- Verification: 64 correlators in four pipelines, M-of-N confirmation at the
  candidate's bin and both neighbours, 1/16-chip cells for the pilot and
  half-chip cells for CM and CL, the 75-candidate CL stage after every
  confirmed CM candidate (its cells a quarter chip from the CM stage's best
  cell, toward the stronger neighbour), L2C handover from a tracked L1C channel (carrier
  scaled by 60/77, two CM candidates per L1C epoch, then the CL stage, abort
  when the L1C channel leaves TRACK), reacquisition around a channel's
  propagated estimate with a last dwell on 1/16-chip cells around the best
  cell before the load, exact state loads, re-runs of refused loads that
  repeat the task that made them (a handover re-run checks its target
  again), an end report of every handover task to
  the loop engine, CL-job and CL-reacquisition generators placed at
  their start chips by the jump engine, and a parity check of every pilot
  code read, whose bad word ends the attempt with `EV_PARITY`, one reload of
  the channel's code and a retry, or a code fault with no load. Idle
  correlator pipes, decision stages and jump engines hold their registers.
- Correlator lanes: 16 slots per lane, carrier and code NCOs, five pilot arms
  and a data arm, L1C TMBOC and BOC(1,1), L2C CL and CM with zero fill, L2C
  code steps both ways and state loads at any CM and CL position through a
  jump engine per lane, secondary wipe and sync shift once synchronized,
  saturating accumulators, a dump count that restarts at the chip index
  modulo a new `DUMP_CHIPS` when a set changes it, dump FIFO, code memory
  with parity, reload, a
  code-read grant decided from registers, a parity flag on the dump that
  holds a bad read, a reload flag on every dump integrated while a reload
  was pending and a front-end fault flag of its own, one applied or refused report
  per state load, pending updates with late handling, snapshot capture with
  the true carrier phase at inverted secondary polarity, and a slip mark that
  reports each applied cycle slip in one measurement. Every bad sample of a band marks its channels'
  measurements invalid until they have passed pull-in again.
- Loop engine: CORDIC datapath, PLL, FLL and DLL, loop filters from four
  profiles, carrier aiding, C/N0, phase-lock indicator, cycle-slip flag,
  secondary-code sync in a background task with either polarity, loss of
  lock with COAST, REACQ and LOST recovery inside a stated bound, state
  loads that take effect at the lane's applied report, a pull-in limit on
  every entry into PULL_IN, dumps with only a parity error or a pending reload
  set aside while a front-end fault takes its own rule, bump-jump, handover requests, aborts and retries at a set interval,
  ERROR on a failed reload, a persistent parity error or a ninth reload
  without a clean epoch, every dump's program under the set in force during
  its integration, correlator records and events, and assertions that each loss episode has one event, leaves
  REACQ within its bound and that a refused load changes no state.
- DMA and registers: AXI4 master with bursts that never cross 4 KB and
  registered data outputs, code loads and reloads (a successful reload
  reported exactly two frames after its last read beat), three record rings with
  issue and write indices, AXI4-Lite register block, job queue (a job for a
  channel past `CHANNELS`, with a code rate above 3/4 chip per sample or a
  grid step above 21 points a sample is refused), shadow sets
  applied at dump boundaries (two banks below the 4,096-bit register-array
  limit), host start commands for L1C and L2C channels, sixteen interrupt
  sources with enable and write-one-to-clear, error status. Verification
  events and job results wait in a buffer of their own for room in the event
  ring, while loop-engine, code-load and time-base events are dropped and
  counted when it is full. Every AXI output comes from a register.
- Galileo E1 OS (`doc/interface/galileo.rst` and the unit sections): channel
  signal E1 (`CFG` bits 19 and 0, code 3 refused) and job signal E1C. Every
  E1 correlator, lane arm and verification cell alike, uses the replica
  `(3 BOC(1,1) + s BOC(6,1)) / 2` at levels of 1 and 2, formed as a sign and
  a one-bit shift, with the pilot's minus sign of the E1 signal definition,
  so a lock at the normal polarity reports the true carrier, and the E1B
  replica inverted with the pilot at the inverted polarity, so the symbols
  keep their sign. E1 channels read E1C and E1B from the two halves of their
  code words (4,092 chips where `CODE_CHIPS` holds them), dump once per 4 ms
  epoch by default, run the L1C loop program, sync on a 25-bit secondary
  table read circularly in the 32-sign window, and take their C/N0 offset
  from `CN0_OFFSET_E1`. An E1 start or state load with a code or dump
  length that the build cannot hold is dropped and counted, and a dump
  length that does not divide the code takes the channel to ERROR (cause
  4). E1C jobs capture 8 ms, build the E1C replica with BOC(1,1) over the
  first period and zeros after it, and search lags below `N/2` only, with
  the floor over `N/2` points and the exclusion window and merge modulo
  `N/2`. The verification unit converts an E1C code point over two periods,
  confirms with 1/16-chip cells on dwells of one E1C period, reacquires an
  E1 channel on dwells of its own code (`REACQ_DWELL_E1`) beside L1C
  channels, and scales the threshold of E1 cells by 5/2. A job's half-bin
  offset is fixed at its push (`HALF_BIN_WORD` or `HALF_BIN_E1`). An E1C
  job on the L2 band is refused, and an L2C channel paired with an E1
  channel never gets a handover.
- Clock gate: `mls_clock_gate` is a latch-based clock gate. `o_clk` is
  `i_clk` while `i_enable` or `i_test_enable`, latched while `i_clk` is low,
  is set. No unit instantiates it, so the block has no gated clock.

## Measured results

Each figure names the make target that measured it.

| target | required | measured | make target |
| --- | --- | --- | --- |
| cycles per Doppler bin, 65,536 points | at most 140,000 | 131,201 in every one of 161 bins | `make search-full` |
| 161-bin search of one satellite, 65,536 points | at most 23 million cycles | 21,255,742 cycles from the end of the capture to the result record, on a bench of the real capture, replica, FFT and peak-search RTL (not the whole top level) | `make search-full` |
| NCO update after its dump, 32 channels dumping together | within 9,000 cycles | worst 952 cycles (`UPDATE_LATENCY`) with all 32 channels of the c32 build dumping and reaching sync on the same dump; 1,792 cycles in the loop engine's unit test. The update applies 400 samples (8,800 cycles) after the dump | `make test` (`top` test `sync_all`, `loop_unit`) |
| peak-to-floor within 0.5 dB of double precision, 16,384 points | 48 of 50 captures | 49 of 50 with the same code-phase sample and bin, mean error -0.11 dB, and all ten strong captures (50 to 68 dB-Hz). The same sample means that the block's and the reference's peak points `p` lie in one sample, `floor(p 2^32 / S)` for the grid step `S`, and in the same bin. Each of the 50 captures is one 4,092-sample period of an L1C pilot with a random 1,023-chip code at 52 dB-Hz, in 4-bit samples with noise of rms 5 levels in I and in Q, `cap_shift` 1, searched over 9 bins from -4. Its code phase is a random whole sample, and its Doppler lies within a quarter bin of the centre of a bin from -2 to +2 | `make test` (`acq_accuracy`) |
| side-peak correction and 50 ms blockage recovery at 40 dB-Hz | 9 of 10 scenarios, within 100 ms of the signal's return | 10 of 10 on the RTL of commit bf50051, each seed with the same figures as on the RTL of release 1.1 (commit fd92355). On the RTL of commit ae1f4df only seed 4, the worst, was run, and it gave the same figures (TRACK 68.7 ms after the signal's return, one loss event, the main peak in TRACK after it). Every seed passed the test's checks: the side peak corrected before the blockage, one loss event, TRACK within 100 ms of the signal's return and the main peak in TRACK after it. Return to TRACK after the signal's return, seeds 1 to 10: 38.2, 52.6, 45.2, 68.7, 37.2, 37.1, 63.7, 57.9, 59.6 and 40.9 ms (worst seed 4), the same as on the release 1.0 RTL (commit 13d7e0c). On seeds 7 to 10 the channel was in TRACK on the main peak from 45.1, 70.1, 50.1 and 55.1 ms after the start, ahead of the blockage from 149.8 to 199.8 ms, and no LOST was raised. The reference model alone gives 10 of 10, worst 73.7 ms | `make recovery` (design), `make recovery-model` (model) |
| E1C job, 65,536 points, 4,092-chip code | at most 140,000 cycles a bin and 23 million for 161 bins | 131,201 cycles in every one of 161 bins, 21,255,726 cycles from the end of the capture to the result record, on the acquisition RTL of release 1.1, the same as on commit 7f22233 where it was run | `make search-full` |
| E1C peak-to-floor within 0.5 dB of double precision, 16,384 points | 48 of 50 captures | 49 of 50 with the same code-phase sample and bin, mean error -0.13 dB. The same sample means that the block's and the reference's peak points `p` lie in one sample, `floor(p 2^32 / S)` for the grid step `S`, and in the same bin. Each of the 50 captures is two 4,092-sample periods of an E1 signal with random 1,023-chip E1B and E1C codes at 56 dB-Hz, half of it in E1C, with the same samples, noise and `cap_shift` as the L1C set, searched over 3 bins from -1. Its code phase is a random whole sample of the period, and its Doppler lies within a quarter bin of the centre of a bin from -1 to +1 | `make test` (`acq_accuracy_e1c`) |
| NCO update after its dump, 32 E1 channels dumping together | within 9,000 cycles | worst 951 cycles (`UPDATE_LATENCY`) with all 32 E1 channels of the c32 build syncing on one dump; 1,792 cycles for 32 E1 dumps in the loop engine's unit test | `make test` (`top` test `e1_sync_all`, `loop_unit`) |
| E1 side-peak correction and 50 ms blockage recovery at 40 dB-Hz | 9 of 10 scenarios, within 100 ms of the signal's return | 9 of 10 on the RTL of commit bf50051, each seed with the same figures as on the RTL of release 1.1 (commit fd92355), and each recovered seed passing the same checks as the L1C scenarios. On the RTL of commit ae1f4df only seed 3, the worst, was run, and it gave the same figures (TRACK 70.1 ms after the signal's return). Return to TRACK after the signal's return, seeds 1 to 9: 43.4, 21.1, 70.1, 23.6, 47.0, 58.9, 45.6, 59.3 and 19.9 ms (worst seed 3), the same as on commit 12a45b0. Seed 10 starts on the side lobe at +0.5 chip, stays in PULL_IN for its limit of 25 dumps and ends in LOST at 96.3 ms, before the blockage, as in the model. The reference model alone gives 9 of 10, worst 59.3 ms | `make recovery SIGNAL=e1` (design), `make recovery-model SIGNAL=e1` (model) |
| timing at 2,777 ps, slow corner, default build | no negative slack | met on the RTL of commit ae1f4df by the flow of commit ce20874, which builds from three seeds and keeps the best by the layout estimate: worst +11 ps by the layout estimate (876,076 cells, 643,976 um2), from the time base's `sample_r` to a verification task's frame energy `energy_r`, -583.8 ps by netlist timing before buffering (a lane path from the write-back's replica register to the state RAM's write data). The r16k build meets with +40 ps (779,284 cells, 264,397 um2), on a lane's stage-2 state. On the RTL of commit bf50051 the same flow gave +33 ps and +3 ps, and one build from the default seed gave +100 ps and -53 ps. Release 1.1 (commit fd92355) met with +55 ps and +13 ps. The E1 RTL of commit 12a45b0 met with +66 ps and +2 ps, and the release 1.0 RTL (commit b996f1a) with +82 ps and +2 ps | `make synth` (default), `make synth-reduced` (r16k) |

The top-level tests (`make test`, `top`, listed in `dv/tb/top/tests.txt`)
compare the block's records with the reference model exactly. They cover
acquisition at 1,024 to 65,536 points (a peak across the code-phase wrap, a
half-bin pass, a CM data flip at mid-dwell, CL jobs across their window,
refused code loads during a job, a job aborted in its capture, CL jobs
confirmed at a start chip near the end of the CL code and at 0), tracking of every channel at once on the
r1k and r16k builds, with 2-bit samples (r2k) and on the 10,230-chip code
(l10k), a gap and a stopped sample clock while channels track, sample-clock
stops of 1 to 20 samples while channels track and inside a dwell, stops of 1,
8, 20 and 40 samples after a fast sample clock has filled the FIFO above its
priming level and stops after a fill of one entry, each checked against the
signal's true `T`, a sample clock at 20 and at 21 core cycles, a sample-domain
reset in mid-track and a band enable while the other band tracks, L2C tracking after a CM job and its CL stage, host
L2C starts with code steps both ways, handover, handover abort and retry, an
L1 blockage under L2C tracking, a handover finishing in a 31-channel dump
burst, secondary sync with data bits and at inverted polarity, a cycle slip in
every dump with four measurements a dump, a loss episode through REACQ
at the narrowest, the default and the widest arm spacing, a
setting satellite ending in LOST, parity errors with good and failing
reloads, one that its reload does not cure and a stuck word that no reload rewrites, each with its `EV_PARITY` events, a band gap in the
integration of a parity error whose reload is still pending, refused state loads of every kind and their re-runs, histograms, blanking in a dwell and in tracking, interrupt sources
(reload failed, lost lock and verification task finished among them), a
held event ring across two jobs and a confirmation,
confirmations that end without a dwell on a bad setting, an E1C job refused
on the L2 band, a CL stage that rejects every candidate, a search of 2-bit
sign-magnitude samples, a host stop in TRACK, COAST, REACQ and LOST and a
failed reload in PULL_IN, COAST, REACQ and LOST (`cover_states`), shadow-set
commits swept through the frame of a dump, another loop profile and arm
spacings committed at a dump boundary of L1C channels in both lanes with the
loop engine's queue empty and busy (`commit_loop_set`), `DUMP_CHIPS`
changes that apply on running L1C and E1 channels at a boundary that is no
multiple of the new length (`dump_length_change`, `dump_length_e1`), a cycle
slip reported by exactly the next measurement (`slip_mark`,
`slip_mark_short`), dump length steps on both lanes, on L2C and beside starts
and stops (`dump_length_steps`, `dump_length_l2c`, `dump_length_commands`),
sets committed between a start and its first dump and several within one
dump (`commit_first_dump`, `commit_twice`), a set committed on a stopped
channel that the lane still runs and a frozen set applied by a stop served
after the channel's pass, each followed by a restart under the new set
(`commit_idle_stopping`, `commit_stop_in_dump`), sets with new code fields
committed between a start and its apply sample: an L1C start turned L2C, an
L2C start given other CM and CL codes, a new `CODE_LEN`, `SEC_LEN` or signal
at the L1C lead, a rewritten set with only a new `DUMP_CHIPS` two samples
before the apply sample, and an L2C set too late for the lane, refused
(`commit_start_to_l2c`, `commit_start_l2c_code`, `commit_start_code_len`,
`commit_start_sec_len`, `commit_start_from_l2c`, `commit_start_same_code`,
`commit_start_to_l2c_cold`), two slips between snapshots and a
slip in or just after a snapshot's sample or before bad samples
(`slip_mark_pair`, `slip_mark_snap`, `slip_mark_after_snap`,
`slip_mark_gap`), CM and CL jobs at the step limit (`acq_step_limit_l2`),
code loads while channels track, each reset alone in mid-traffic, a core
reset with bursts in flight, jobs for channels past the build, pushes on
either side of the grid step limit and L1C and E1C jobs at it
(`acq_step_limit`), and
`random_mix`, a constrained-random mix of L1C, CM and CL jobs on seeds 201
and 205 (eight more in `make test-release-seeds`, and `make random-sweep`
runs more). It drives the queue to full, reuses the
previous capture, and confirms pilot and CL candidates, whose loads then
track until the host stops the channel. It also draws confirmations with a
bad setting, code loads that are refused, accepted or failed on SLVERR or
DECERR, L1C and L2C channel starts, commits with a write to the frozen set,
stops, an event ring that is held or stopped by an error response and then
restarted, and a reset of one random domain. Every result, CL
confirmation, correlator and measurement record, loop-engine event, channel
state and register read is compared with the reference model, and pilot
confirmations are checked against the decision rules. `random_mix_fast` runs
the same mix with replica rates up to the limit of 3/4 chip per sample, after
a push above the limit that is refused. `random_loss` draws fades of the L1 signal that coast and return, go to
reacquisition or end in LOST, and fades and a blockage of the L2 signal, with
host stops and restarts of an L1C and an L2C channel and the acquisition,
confirmation, code-load and frozen-set traffic of `random_mix`. It compares
every record and loop-engine event, about 4,000 `STATE` reads and every L1C
reacquisition with the model.

The E1 tests (`tests_e1_acq.cpp`, `tests_e1_track.cpp`) compare with the
model in the same way. `e1_acq_lags` (r4k) places E1C peaks near lag 0, near
`N/4`, at `N/2 - 1` and split across 0 and `N/2 - 1`, confirms each and
tracks it, with the code point, best cell and load chip checked against the
model and the signal. `e1_acq_flip` puts a secondary flip between the two
periods of a capture, `e1_acq_size` runs E1C jobs at 1,024 (2-bit samples on
r2k), 4,096, 16,384 and 65,536 points, `e1_half_bin_queue` queues an L1C and
an E1C half-bin job with confirmation back to back with register writes
between them, and `e1_l2_refused` pushes an E1C job on L2. `e1_track` runs
E1 beside L1C and L2C channels on both lanes on r1k, r16k and l10k (4,092-chip
codes, with the C/N0 of E1 and L1C at one signal level), `e1_sync` locks at
both polarities and checks the carrier phase modulo one cycle and the E1B
symbol signs against the signal, `e1_parity` reloads a bad word in TRACK,
`e1_commit_dump` lands a commit on an E1 dump, `e1_reacq_pair` puts an L1C
and an E1 channel in REACQ together after a blockage longer than the coast
window, with a gap inside an E1 dwell, `e1_reacq_noise` counts false loads
of noise-only E1 reacquisitions, `e1_no_handover` pairs an L2C channel with
an E1 channel, `e1_bad_config` refuses signal code 3 and drops or stops
channels with lengths the build cannot hold, and `e1_sync_all` syncs 32 E1
channels on one dump. `random_mix` draws E1C jobs, and `random_mix_e1` and
`random_loss_e1` draw E1 channel starts, the latter with fades and host
restarts.

Proofs (`make formal`) are unbounded: the CDC FIFO (nothing lost or duplicated,
order kept), the job queue, the ring indices, the dump FIFO, the loop
engine's input queue and the register slave's response bound, the lane's
slot service (every used slot once per frame), the snapshot (every channel
in the frame of the strobe), the channel state machine (one loss event per
episode, recovery within its bound), host code loads (never into a code
in use), the verification dispatch (at most one task per target channel, a
handover replacing a pending reacquisition), the verification unit's
handover loads (only to a target that is IDLE or LOST when its group hands
the load over, k-induction) and the jump engine's latency bound of 512
cycles (k-induction). The mutant
table (`make mutants`) holds 36 deliberate one-line faults. M24 and M18 are
proved equivalent, M04 and M07 are waived with their reasons in
`dv/mutants/survivors.tsv`, and the other 32 are killed. M34 to M39 were
drawn with `dv/mutants/draw.py --append --control 3 --data 3
--changed-since 3df109f` on the lines changed for E1 (peak list, replica
wrap, channel `CFG` check, lane accumulate, loop length check, E1C code
point), and each was killed by its unit test in a run of `dv/mutants/run.py
--only` on this tree.

## Place and route

The default build has about 863,000 cells, and on a shared 8-core machine the
flow takes several minutes for every 10,000 cells, so the whole block is not
laid out at once. `make pnr` synthesizes, places and routes it unit by unit
on ASAP7 under the stock OpenROAD flow instead. Each unit is its own top with
the parameters of the default build, and every unit is laid out from the same
config (`syn/pnr/config.mk`) and SDC (`syn/pnr/constraint.sdc`). Both
front-end ports are one module with the same parameters, so the port is laid
out once (`fe`). The SRAM and register-file macros of the RAM wrappers are
placed as macros. The tool commands of each step are in `tools/`.

The core clock is 2,777 ps and the sample clock of the front-end port 61,095
ps. Every port has a maximum delay of 30% of its clock period and a minimum of
20 ps (1 ns on the sample inputs), given on a virtual copy of the clock that
follows the unit's own clock tree. This budget holds where the neighbouring
unit drives or receives the port from a register. A path through logic in two
units is not covered by these runs.

A unit passes `syn/pnr/check.py` when every net is routed, the router reports
no DRC violation, and no setup or hold slack is negative at the WC (SS, 0.63 V,
100 C) or the BC (FF, 0.77 V, 25 C) corner, timed on the extracted
parasitics of the finished layout (`syn/pnr/corners.tcl`). Each corner is
timed in a run of its own, with only that corner's libraries loaded, so that
the virtual copies of the clock follow that corner's clock tree. With both
corners in one run every port path was charged the spread of the clock
tree's latency between them (140 to 230 ps). For the same reason the clock
tree and global route steps, which repair hold, time each corner in a mode of
its own (`syn/pnr/scenes.tcl`, see `syn/README.rst`). `make pnr-corners-<unit>` times
and checks a finished layout again. `make equiv` then proves the routed
netlist equal to the unit's RTL, macros compared at their pins.

Every path between the core clock and the sample clock of the front-end port
is held to one core period from its launch, clock latency ignored, and hold is
not timed between the two clocks. This bounds each gray pointer bit into the
other side's synchronizer and the storage read of the FIFO into the core
(`syn/README.rst` gives the reasons). For the front-end port the check also
needs both pointers and the storage read reported at each corner, every
synchronizer flop and storage register reached by a bounded path, and no
negative slack on them.

Every figure below was measured by `make pnr-<unit> PNR_CORES=2` and `make
equiv-<unit>` with the layout settings of commit decd28c. The lane, the
register block and the front-end port were laid out on the RTL of commit
ae1f4df, which is the RTL of this tree. The other eight units were laid out
on the RTL of commit fd92355, and their RTL is the same in this tree. The
settings lay out the loop engine at 35% and the register block at 30%
utilization, so that their edges hold the ports of the replaced sets.
Cells are standard cells after routing, without tap and fill cells. Area
counts standard cells and macros. Slacks are in ps. Hold buffers are the hold
cells of the routed netlist. Every unit passed `syn/pnr/check.py` (every net
routed, no router DRC violation, no negative setup or hold slack at WC or BC),
and every routed netlist was proved equal to its RTL.

| unit | top | cells | macros | area (um2) | setup WC | setup BC | hold WC | hold BC | DRC | hold buffers | equivalence | make target |
| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | --- |
| front-end port | `mls_fe_port` | 9,835 | 0 | 1,393 | 355.2 | 728.0 | 45.8 | 10.0 | 0 | 103 | proved | `make pnr-fe equiv-fe` |
| time base with snapshot | `mls_timebase` | 12,456 | 8 | 2,327 | 150.1 | 730.2 | 46.1 | 7.5 | 0 | 1,443 | proved | `make pnr-timebase equiv-timebase` |
| capture | `mls_acq_capture` | 3,067 | 0 | 403 | 76.8 | 1,016.0 | 22.7 | 7.9 | 0 | 15 | proved | `make pnr-capture equiv-capture` |
| peak search | `mls_peak` | 39,962 | 0 | 5,404 | 194.1 | 835.4 | 17.1 | 5.3 | 0 | 610 | proved | `make pnr-peak equiv-peak` |
| DMA | `mls_dma` | 53,937 | 18 | 8,846 | 593.0 | 878.0 | 38.0 | 10.4 | 0 | 7,945 | proved | `make pnr-dma equiv-dma` |
| replica builder | `mls_replica` | 35,952 | 4 | 10,730 | 207.9 | 1,066.3 | 50.7 | 11.9 | 0 | 777 | proved | `make pnr-replica equiv-replica` |
| correlator lane with code memory | `mls_lane` | 119,497 | 49 | 52,916 | 189.2 | 1,061.8 | 27.6 | 4.9 | 0 | 7,146 | proved | `make pnr-lane equiv-lane` |
| register block | `mls_regs` | 108,337 | 1 | 14,541 | 531.1 | 1,320.0 | 24.2 | 8.9 | 0 | 1,395 | proved | `make pnr-regs equiv-regs` |
| loop engine | `mls_loop` | 133,707 | 2 | 20,836 | 377.6 | 699.0 | 17.7 | 4.2 | 0 | 4,188 | proved | `make pnr-loop equiv-loop` |
| FFT engine | `mls_fft` | 59,020 | 128 | 445,168 | 221.1 | 986.2 | 40.1 | 7.4 | 0 | 8,345 | proved | `make pnr-fft equiv-fft` |
| verification unit | `mls_verify` | 406,966 | 21 | 61,777 | 45.1 | 676.4 | 34.3 | 8.0 | 0 | 8,753 | proved | `make pnr-verify equiv-verify` |

The front-end port's crossings met their bounds with these slacks (ps). Each
pointer reached all five synchronizer flops and the storage read all 144
storage registers at both corners. The worst storage read runs from
`u_fifo.mem_r[7][8]` to the blanked count `u_blank.count_r[31]`.

| crossing | WC | BC |
| --- | ---: | ---: |
| read pointer into the sample clock | 2,629.7 | 2,708.8 |
| write pointer into the core | 2,608.4 | 2,700.6 |
| storage read into the core | 998.3 | 1,587.8 |

The layouts of commit fd92355 ran one at a time on two cores, beside
recovery scenarios, a synthesis and simulations (57 minutes for all eleven).
On commit ae1f4df the lane took about 12 minutes with its equivalence check
and the register block about 12, at once, beside a synthesis and
simulations, and the front-end port about 2 minutes. The front-end port gave
the same figures as on commit fd92355, and its RTL is the same. The time base, the
capture unit, the peak search, the replica builder and the verification unit
have the same RTL as on commit 12a45b0 and gave the same figures as their
layouts there. The verification unit's estimate
before layout misses the clock by 918 ps (`est_carr_r` of a task's
setup stage to its report's `load_r`), and the layout closes it, with its
worst path at WC from `u_regs.if_l1_r` to a handover product register. Its
store has six register-file macros, and synthesis for the layout keeps every
macro without a setting of its own, so the equivalence check pairs all 21.
The layouts of earlier RTL, with the hold-buffer counts of the shared and the
per-corner repair, are in `syn/README.rst`.

On the RTL of commit ae1f4df, with the flow of commit ce20874, `make synth`
met 2,777 ps with +11 ps by the layout estimate (876,076 cells with 280
macros, 643,976 um2; worst path from the time base's `sample_r` to a
verification task's frame energy `energy_r`), and `make synth-reduced` met
it with +40 ps (779,284 cells with 152 macros, 264,397 um2; worst path from
a lane's `s1_slot_r` to its stage-2 state `s2_state_r`). Each builds the
block from three seeds and keeps the netlist that rates best by the layout
estimate, seed 1 in both runs. They ran with `JOBS=2` beside layouts and
simulations. The crossing report of `make synth` gives the write pointers
+2,607.4 ps (L1) and +2,614.4 ps (L2) and the storage reads +641.5 ps (L1)
and +1,317.3 ps (L2) against one core period. The code-change compare of
the register block and the lanes' new control add about 11,400 cells to the
block against commit bf50051, where the same flow gave +33 ps and +3 ps
(864,691 and 776,664 cells), and one build from the default seed (the flow
of commit 86d4dae) gave +100 ps and a miss of 53 ps in the r16k group's
carrier product `carr_prod_r`. On the RTL of commit fd92355 the two had met
with +55 ps and +13 ps from one build each.

Gate-level tests (`make gate-sim`, listed in `dv/tb/gate/tests.txt`):

| target | netlist | result |
| --- | --- | --- |
| `gate-top-fe` | routed front-end port (`make pnr-fe`) in both bands of the r1k block, the other units in RTL, `track_l1c` seed 16 in Verilator with the platform's cell models | passed on the layout of the front-end port in the table above, with the RTL of commit ae1f4df: 60 correlator records, 4 loop-engine events, the channel states and 116 measurement records equal the model's (`PASS track_l1c seed 16 at cycle 1346569`) |
| `gate-reset` | whole r1k block from synthesis (974,423 cells), from unknown state in the four-state simulator, 100 core cycles of reset and 64 after | passed on the RTL of commit ae1f4df: every AXI valid, ready and response code, `o_m_wlast` and `o_irq` known from the second core edge in reset over the 163 cycles checked. It failed on commit 89ef9b0, where `o_m_wlast` had no reset |
| `gate-top` | whole r1k block from synthesis (974,423 cells), built by the simulator with the harness and model of the RTL tests, `acq_l2c_cm` seed 8 | passed on the RTL of commit ae1f4df: the 16 beats of the acquisition result record equal the model's (`PASS acq_l2c_cm seed 8 at cycle 114163`) |

## Known issues

Every item is a line and a reason. Tests marked as known issues in
`dv/tests.txt` and `dv/tb/top/tests.txt` run in `make test` and are reported,
but do not fail it. One test is marked so in this tree.

- `commit_near_load` (c12, seed 457) commits sets with a new `DUMP_CHIPS`
  one sample before a start's apply sample `A` and at `A`, which the
  channel window forbids. At `A - 1` the lane refuses the start
  (`EV_LOAD_LATE`) on both lanes, and at `A` the set waits for the first
  boundary, while the model applies both at once. The block does not check
  the rule, and whether a commit in the window applies at once also
  depends on when the loop engine serves the start's applied report (up
  to about 56 cycles after it). A set that applies at once while the lane
  already runs the channel is counted from the lane's recount one or two
  samples later, so the dumps up to there keep the old length.
  `commit_before_load` (seed 458) drives the stamps that the window allows
  and passes.

- The recovery scenarios of the RTL of commit ae1f4df were not run again but
  for the worst seed of each signal (`make recovery SEEDS=4 JOBS=1` and
  `make recovery SIGNAL=e1 SEEDS=3 JOBS=1`, 72 minutes each beside other
  runs), because the 20 scenarios take about 23 CPU hours. The change of that
  commit acts only on a set with new code fields that applies while a load is
  pending, and each scenario commits its set before its start, by reading of
  `tests_recovery.cpp`.
- The recovery scenarios of commit bf50051 ran as one call of `make
  recovery` per seed (`JOBS=1`, with `DV_NO_BUILD=1` after the build),
  seeds 1 to 5 of both signals five at a time and seeds 6 to 10 of both
  signals ten at a time, beside other runs (69 CPU minutes a scenario).
  Each scenario has one blockage, so the bound of
  100 ms is shown for that one shape of episode.
- At four samples a chip (the reduced builds) a reacquisition load can lie
  up to 3/16 chip from the signal, because the sampled correlation is flat
  across a sample. The largest code error at a reacquisition load over
  `recovery_episode`, `recovery_episode_narrow` and `recovery_episode_wide`
  (r1k, seed 33) was 0.082 chip, with `S1` of 15. `EV_REACQ_DONE` does not
  report the fine dwell's start sample, so the verification unit bench
  derives it from the load's apply sample and the top-level tests take it
  from the model.
- `random_mix` checks the EV_CONFIRM of a pilot candidate against the
  decision rules only (rank order, code point, rounds, detections and their
  masks). The model's pilot confirmation stage, which the verification
  parity tests use, is not run there, so the strongest cell and the sums of
  a pilot candidate are not compared. The load of a confirmed pilot
  candidate is formed from the event and then tracked by the model. CL
  candidates are compared field by field with the model's stage.
- `random_mix` draws confirmations of CM jobs only with a bad setting, which
  end without a dwell, so it runs no CM stage and no CL stage after one. It
  draws no handover, reacquisition, parity error or reload, and no error
  response on the correlator or measurement ring. Confirmations, capture
  reuse and channel starts are drawn only in rounds without a reset, and a
  round that holds the event ring starts no channel and runs no confirmation
  dwell, because a held ring drops loop-engine events. The tracking model is
  not run through the reset round.
- In `random_mix` the bands repeat the `random_l1c` and `random_l2c` files,
  which hold 64 L1C code periods and one CL period. Both hold a whole number
  of carrier cycles, and the code moves by about 0.1 chip at the join. In
  every tracking round the host starts channel 2 on the signal, up to 1/8
  chip off, and stops it after 9 to 11 dumps, once `STATE` has been compared
  with the model between two dumps. The L2C start runs with the L1 code
  aiding of profile 0. On seeds 201 to 210 every start reached TRACK, and
  EV_TRACK was compared on nine seeds (seed 202 held the event ring in both
  rounds). No loss of lock, COAST or REACQ is raised in `random_mix`,
  because its signal never fades (`random_loss` draws them). The host stops a confirmed load of channel 0 or 1 about
  16,000 samples after it applies, about four dumps of channel 0, and these
  loads stay in PULL_IN. Their low confirmation threshold also lets noise
  candidates confirm. A write to a frozen shadow set is not checked when the
  model places a dump of the channel between the commit and the write,
  because the set may have applied by then.
- The register checks of the top-level tests (the read of every mapped
  register against the model, and the SLVERR sweep of `unmapped_slverr`)
  leave out the loop-engine and verification windows (0x400 to 0x5FF),
  because the register model does not hold them. Their registers and
  unmapped offsets are checked by the loop-engine and verification unit
  benches, and at the top level only through the registers that single tests
  use.
- `make random-sweep` ran its default 100 seeds (1001 to 1100) on the tree
  of commit fd92355 with `JOBS=2`, and all passed (`random_mix: 100 passed
  of 100`, 37.8 minutes of wall time and 4,382 CPU seconds), and again on
  the tree of commit 5946605 with `JOBS=6`, where all 100 passed as well
  (13.9 minutes on six cores), and on the tree of commit ccd5334 (the RTL
  of commit bf50051) with `JOBS=2`, where all 100 passed (86.0 minutes of
  wall time beside recovery scenarios and a CI run, 7,809 CPU seconds), and
  with the RTL of commit ae1f4df with `JOBS=3`, where all 100 passed (29.6
  minutes of wall time beside recovery scenarios and simulations, 4,894 CPU
  seconds). Its
  `random_mix` draws E1C jobs, but the sweep runs `random_mix` only, so it
  starts no E1 channel (`random_mix_e1` and `random_loss_e1` do, in `make
  test`). The sweep's runs have no coverage, so its seeds add nothing to
  the figures of `make coverage`.
- `random_loss` passed on seeds 1 to 10 (seed 4 in `make test`), seeds 1 to
  3 on earlier draws of the same test. A short fade often causes no loss, so
  a return from COAST came in only four of the ten seeds. The model has no
  CL reacquisition stage, so an L2C reacquisition is checked only against
  the rule that a task whose dwells all lie in a blockage finds nothing, and
  no L2C channel was found again by one. `REACQ_ATTEMPTS` is 1, so a second
  attempt is never drawn. Resets, held event rings and error responses on
  record writes are not drawn, because they drop loop-engine events that
  could then not be compared. Each model request is paired with the
  channel's next `EV_REACQ_DONE`, which would pair wrongly if two requests
  of one channel were queued before a task started. The sweep of
  `random_mix` ran on a build before `random_loss` was added. That change
  makes members of the random mix protected and two of its functions
  virtual, and the log of `random_mix` seed 201 was identical line for line
  after it.
- A successful reload raises no event. The tests take each report's sample
  `T` from the read trace, as the sample of the handshake of the reload's
  last R beat plus 2, and the model flags the reload from the sample after
  the bad read up to `T`. Every parity test of the lanes compares every
  dump's parity and reload flags with the model, and `parity_report_last`
  (seed 135) and `parity_report_next` (seed 136) hold the reload's last beat
  so that `T` falls on the last sample of the read's dump or on the first of
  the next, and fail unless it does. They hold the beat to mid-frame, so a
  report early in the frame of `T` is not tested. `cover_states` still takes
  the reload flag of a dump that has it without the parity flag from the
  design's records. The verification parity tests take `T` as the handshake
  sample plus 1 and use it only for bounds. The 44-cycle report delay is
  checked by an assertion against the RTL's own constant, so only the top
  tests, which take `T` by the rule above, would see a wrong constant. The
  accumulators of flagged dumps are masked in every comparison, so the
  zeroed chips of a bad word are not checked.
- A word that stays bad after every reload asks for a reload about every 6
  samples while it is in the lane's window, because the lane reads it again
  after each report. The reload limit ends this at the ninth successful
  report, unless cause 2 comes first. `parity_stuck` keeps word 28 stuck and
  draws 31-chip or 40-chip dumps from its seed, so its two seeds in `make
  test` (109 and 110) are not sure to run both lengths.
  `parity_stuck_aligned` (93-chip dumps, word 30) and `parity_stuck_long`
  (341-chip dumps, word 27) are geometries in which the dump length divides
  1,023 and the first dump past the cause 2 margin holds no read, so only
  the limit takes the channel to ERROR. Each test takes the cause and the
  sample of the entry from the model.
- After some stops the channels stay in PULL_IN for the rest of the run, so
  no measurement after those stops is checked against the signal. In
  `fe_full_stop` each overflow before and after a stop moves the stream by
  about five samples, and the channels stay in PULL_IN after the first of
  its three stops. In `fe_lost_stop` (seed 121) and `fe_lost_stop_empty`
  (seed 123) they stay in PULL_IN after the lost stop, and in
  `fe_fast_long_stop` after its last stop, which ends in an underflow. These
  tests do not require the channels to leave PULL_IN. They check slips,
  `SLIPS`, `GAP_END` and every record against the model, and the lost-stop
  tests check `SAMPLES` as well. `fe_full_stop` stops the sample clock right
  after a stretch at 20 cycles a sample has filled the FIFO, and on seeds
  118 to 120 exactly one write after each stop was dropped.
  `fe_full_stop_double` (seeds 211 to 213) drops two, and fails unless at
  least two are dropped after each stop. No test drops three or more.
- The code-phase check of `fe_fast_stop` and `fe_fast_long_stop` against the
  signal has been seen to pass but not to fail. On the earlier stall rule
  both tests were run and failed on `GAP_END` (the later samples 2 to 6
  samples early) before that check was reached. About four valid
  measurements fall between two stops.
- The harness's `frame_zero()` is one core edge after the frame start that
  the specification states, and the front-end tests correct for it.
- A sample clock that stops for good leaves its band primed, delivering bad
  samples from the stall count at every tick. A stopped clock does not make
  the band down, so the host sees only the stop's one `EV_FE_SLIP` and the
  bad samples. The stall count is 5 bits. A stop that would count past 31 (a
  sample clock far off its nominal period soon after a stop) is a lost stop,
  an underflow at its first missing sample, so the samples after it lose
  their true `T`. The front-end bench places the 32nd count one cycle
  before, in and one cycle after the tick and the ending move, and the top
  tests `fe_lost_tie_early`, `fe_lost_tie` and `fe_lost_tie_late` (seeds 214
  to 216) do so at the tick.
- A stop whose depth (fill, samples owed by the entries ahead and count at
  the move that ends it) is above 14 overflows the FIFO at a sample clock of
  22 core cycles, as the specification states. `fe_depth_absorbed` (seed
  221), `fe_depth_overflow` (222) and `fe_depth_debt` (223) place stops of
  depth 14 with counts of 1 and 13, of depth 15 with counts of 1 and 14, and
  with counts of 30 and 31 after five refilled stops of 40. By the
  pointer-crossing rule, which the model follows, a stop of depth 14 also
  drops one write when the sample edges after it fall in frame cycle 20 or
  21, so the statement that a depth up to 14 is absorbed holds at the other
  20 phases of the sample clock. A sweep of the model over 27,493 planned
  stops, outside the tests, found no other exception. The seeds of `fe_depth_absorbed` do not
  land on those phases. After an overflow the channels stay in PULL_IN, so
  the samples after the deeper stops are checked against the model's stream
  and `GAP_END`, not against the signal.
- `l2c_handover_burst` (c32, seed 46) fails unless the model's last dwell of
  the handover ends at or after the sample of a dump of all 31 L1C channels
  and its load, two samples later, comes within the 78 samples (31 times 56
  cycles) that the loop engine needs for them. It ends 11 samples after the
  burst. In a copy of the tree with `START_LEAD` 100 samples longer it ended
  111 samples after the burst and the test failed on this check. The lead is
  chosen for seed 46, so another seed needs a lead of its own.
- At the top level the parity rule of verification reads is tested on one
  word each. `confirm_parity_cured` (word 16) and `confirm_parity_stuck`
  (word 28) on r4k read it in the first dwell, and `reacq_parity_cured` and
  `reacq_parity_stuck` (r1k) read word 1 as a start word. No top-level test
  reads a bad word in the fine dwell of a reacquisition, and the top level
  cannot make that dwell the first to read one. The fine dwell starts a code
  period as the first dwell does, so with codes of 1,023, 4,092 and 10,230
  chips its start words and its cells reach only words that the first round
  of the same attempt has read before it. The lane reads every word of the
  code once a code period, and only a host load, which needs the channel
  IDLE, can make a word bad. The verification unit's bench reaches that case
  in `verify_unit_2`, where word 15 turns bad once the round of a found
  estimate has ended. Its cases `fine parity cured`, `fine parity not cured`
  and `fine parity reload failed` on the L1C pilot and `E1 fine parity cured`
  and `E1 fine parity not cured` check the parity events, the reload and the
  retry or the code fault against the model. A word fetched ahead that
  returns after the dwells have ended is dropped unchecked.
- Hold is repaired per corner. In the register block and the DMA the
  hold-buffer count of the shared mode (`syn/README.rst`) is the repair's
  buffer limit, so the count that mode needed there is not known.
  Placement and routing time the WC corner only, and hold is repaired at
  each corner before the clock tree and before global routing.
- Both whole-block syntheses meet the clock by small margins that move
  between builds of the same RTL: +11 ps for the default build and +40 ps for
  r16k on the RTL of commit ae1f4df, +33 ps and +3 ps on the RTL of commit
  bf50051, where one build from the default seed alone missed by 53 ps in
  r16k, on the carrier product of a verification group
  (`mls_verify_prop.sv`, a shift by a registered amount in front of a 64-bit
  add). That block has not changed since release 1.1, so its margin moves
  with how synthesis builds the rest of the block, and the flow builds from
  three seeds and keeps the best. Every unit's layout meets the clock at both
  corners. Registering the shifted partial product would take the shift off
  the add. It was not tried.
- `syn/mls_gnss.sdc` cuts the paths from the core into the sample clocks
  (the read pointer of each front-end FIFO and the single-bit
  synchronizers), so `make synth` does not bound the read pointer. The
  synthesis estimate keeps one required time per pin, so a limit at a
  synchronizer's first flop also held the sample reset's port path into that
  flop, and the estimate missed by 43 ps on a path that the netlist timing
  met by 42,501 ps. The layout of the front-end port bounds and checks these
  paths at both corners.
- The gray pointers have no bus-skew bound, because neither the synthesis
  tool nor the router takes `set_bus_skew`. The maximum delay of one core
  period from launch keeps the skew between the bits below one core period,
  but it also limits the delay of each bit, which a skew bound would not.
- The model reports the capture-bad flag of a job with `reuse` as clear,
  while the block reports the flag of the capture it searched, as the
  specification states. No test reuses a bad capture, so no comparison
  meets the difference.
- The lanes and the verification unit count the chip index modulo 33 on
  through the code boundary, while the model reduces each arm's chip index
  modulo 33. The specification therefore requires an L1C `CODE_LEN` that
  is a multiple of 33 (Correlator lanes), which the real code and every
  test code meet, and the block does not check it. On a 186-chip code the
  block's leading arms differed from the model's in the dump that ends at
  the first code boundary, and every pilot arm differed after it. No test
  runs such a code.
- The register block makes the loop fields of a replaced set visible in the
  same cycle as the earliest first step of the boundary's own dump, so the
  capture has no cycle of margin. `a_prior_not_after_boundary` and
  `a_prior_taken` would see a later capture only at a later dump or
  boundary, and no assertion checks the margin directly.
- A set on a running channel must keep the signal, band, `CODE_LEN` and
  code registers, and so must a set committed on a stopped channel before
  the stop's apply sample, while the lane still runs the channel. The block
  checks neither. A `CODE_LEN` cut below the chip that the channel holds is
  never reached by the lane's wrap, which is an equality test, so the chip
  counts on past the code. An L2C channel stopped and given an L1C set with
  a 990-chip code while `STATE` read IDLE made the lane read a code word
  outside the slot's area (`a_lane_addr_in_area`) before the stop applied,
  in a probe on c12 that is not in the suite.
- The CI run of commit cfbd250 on 8 cores used 12,072 CPU seconds, 72 over
  the budget of 12,000 (Time of the CI run). Its time on 2 cores was not
  measured. The tests of this tree add about 400 CPU seconds to the run of
  commit 86d4dae, which took 102.2 minutes and 11,878 CPU seconds on 2
  cores. `dv/scripts/coverage.py --spare` on the data of that run lists 44
  top-level seeds, about 900 CPU seconds, whose lines, branches and cover
  points the other runs reach, so they could move to `make
  test-release-seeds`. None was moved.
- The jump control of a lane tells the answers of a slot's jumps apart by a
  three-bit generation, which every update and every set with new code
  fields on a slot with a pending load moves on. Eight of them while a
  request of that slot is still in the engine (up to 512 cycles) would let
  its answer count. For this a host must commit eight such sets on one IDLE
  channel within about 23 samples, and no test does so.
- The loop engine checks the code and dump lengths of an E1 start against
  the set in force when it serves the start, as the loop engine section
  states, and not against a set committed after that. By reading, a set
  committed between the serve and `A - 1` with a `CODE_LEN` above
  `CODE_CHIPS` is only found at the first dump (cause 4), and the lane
  reads past the channel's code area until then. A start served under a set
  that fails the check is dropped even when a set that fits is committed
  before `A - 1`, so it does not run under the set in force at its apply
  sample. No test drives either case.
- A code load into an IDLE channel between its start command and the
  start's apply sample is accepted, but the lane keeps the code words it has
  already fetched for the start, so the host loads the code before the start
  command (DMA, Code loads). By reading, the start can run its first chips
  with words of the old code. The block does not check the order, and no
  test drives it.
- The model does not hold the kept fields of a replaced set or their release.
  It takes each dump's set as the set of its integration, which is the same
  while every boundary's dump starts its program before the channel's next
  boundary. A window queued for a secondary-code match under an old
  `SEC_LEN` and met under a new one is not modelled, and no test reaches it.
- The port budgets of the unit layouts hold for registered drivers and
  receivers. A path through logic in two units is only checked by each
  unit's own port budget (30% of the period at each end).
- The top-level test on the whole synthesized r1k netlist (`make gate-top`)
  is `acq_l2c_cm` seed 8, not `track_l1c`. The netlist runs about 400 core
  cycles per CPU second, so `track_l1c` (1,346,569 cycles) needs about an
  hour of CPU. On the shared machine it had 9.6 CPU minutes in 20 minutes,
  and it was stopped. `track_l1c` runs on the routed front-end port beside
  the RTL of the other units (`gate-top-fe`). Verilator's front end did not
  finish the whole netlist (it was stopped at 10 GB after 17 CPU minutes on
  commit 57f0cb2), so the target builds it with the simulator, which needs
  about 7 GB (`tools/README.rst`). The simulator does not check its own
  build of this netlist, and only the test's comparison with the model does.
- `make coverage` (in `.ci/run`) gave 98.8 % of lines (1,464 of 1,482) and
  98.1 % of branches (2,394 of 2,440) over the 531 runs of `make test` on
  commit cfbd250, and 114 of 135 cover points were hit. The other 21 are out
  of reach, each with its reason in `dv/cover/exclusions.txt`, and no point
  is listed as a gap of the tests. Verilator counts a line point per block of
  statements, not per source line. `EV_JOB_ABORTED` is reserved and never
  raised, so its point is among those out of reach. Earlier figures counted
  the verification unit's bench from freed memory (its data was written
  after its model was deleted), which is fixed. The four parts of that bench
  reach one branch fewer of the verification unit than the whole bench did
  in one process: the wait for the event grant in `TASK_EVENT`
  (`mls_verify_seq.sv`), which the whole bench reached once by its random
  event-ready pattern.
- E1 recovery seed 10 fails on the design and on the model alike. Its start
  lies on the side lobe at +0.5 chip, where the pull-in does not reach TRACK
  within its limit of 25 dumps, so the channel ends in LOST before the
  blockage.
- An E1C job loses at most 1 dB against a fine grid, on average over the
  code phase, from 8 points per chip, and at every code phase from 16
  (`dv/scripts/e1c_grid.py`, acquisition notes). At 8 the worst phase loses
  2.0 dB. The reduced builds run E1C tests with codes at about four points
  per chip (up to 4.3 dB at the worst phase), and at one point per chip or
  fewer the E1C replica sums to zero in every point, so the 1,024-point
  builds use shorter codes for E1C. An E1C job whose dwell is not two code
  periods gets confirmation dwells of half its dwell.
- On the 2-bit builds (r2k, c12) an E1 dump longer than 63,550 samples can
  saturate its 24-bit accumulators at full-scale input. A 4 ms dump of the
  real signal reaches about 6.5 million against the limit of 8,388,607.
- An E1 channel whose `DUMP_CHIPS` does not divide `CODE_LEN` runs until the
  first dump after its first epoch boundary and only then enters ERROR
  (cause 4), so the dumps up to there straddle the boundary. The length
  check of E1 starts and loads reads a per-channel flag registered one cycle
  earlier, so a set applied in the cycle before a start or load is served
  is checked as the previous set.
- An E1 channel with a secondary table under 25 bits, or an L1C channel with
  one of 25 to 31 bits, never syncs and raises nothing. The check that an
  L2C target never retries a handover while its paired channel is not L1C
  runs only in the loop engine's bench.
- The E1 tests keep their CPU small: the sync, parity, reacquisition, noise
  and bad-setting tests use 511-chip E1 codes, and the random modes place E1
  starts within 1/16 chip (at 1/8 chip an E1 channel did not reach TRACK
  within the 10 dumps that the test allows). `random_loss_e1` seed 223 draws
  E1 starts but no E1 reacquisition, and in `random_mix` E1C jobs run
  without confirmation, so E1C confirmation is covered by the directed
  tests. The C/N0 of E1 and L1C at one signal level is checked against the
  signal on l10k only (53.99 and 53.14 dB-Hz against 54.0), because windows
  of four dumps are too noisy on the 1,023-chip builds, where only the C/N0
  fields are compared with the model.
- `e1_reacq_noise` bounds the false loads of 20 noise-only E1 tasks (4 seen,
  bound 9.3) as if the 24 cells of a task were independent, so the bound is
  an upper one. The per-cell and per-task rates in the verification section
  are analytic. The verification unit bench gives every channel one code
  length, so dwells of each signal's own length are shown there through the
  two dwell registers, and in the block by `e1_reacq_pair`.
- No proof covers the E1C lag window of the peak search. It is tested by the
  peak search bench (peaks near lag 0, near `N/2 - 1`, split across them,
  and points above `N/2` that must be ignored) and by `e1_acq_lags`.
- The last wait of `run_episode_design` (`tests_recovery.cpp`) is 100
  samples, shorter than a burst of 32 records, so a dump 50 to 200 samples
  before the end of an episode run would fail its record check. The
  recovery tests that use it have fewer channels, and the E1 tests wait on
  their own.
- In one earlier run of `sync_all` one channel of 32 used the opposite
  secondary bit four epochs after sync. It has not been seen again. The test
  now runs 258,000 samples of a longer scenario and compares the prompt sign
  and the resolved bit of every epoch after sync with the model, and fails
  unless every channel has at least 20 such epochs. It passed on seeds 32 and 321 to 340 (c32, 21 runs,
  RTL of commit 4fd759b, each with `dv/tb/top/run.sh sync_all SEED c32`) and
  on seed 32 on the RTL of this tree. A reading of the sync task, the
  pending update that raises sync and the lane's secondary fetch, shift and
  wipe found no fault, and the cause is not known. Only seed 32 runs in
  `make test`, about 5 minutes of CPU.
- `verify_target` proves the verification dispatch only, and
  `handover_target` proves the target check of a handover at its load (also
  in a re-run) on the whole verification unit with its datapath blocks cut.
  The same check at the start and before each CM candidate is covered by the
  verification unit bench, not proved. The proof takes the state of the cycle
  in which the group hands the load over, as the specification states, and
  does not cover a target that a host start moves between that cycle and the
  load's apply sample. Its helper assertions assume two channel fields that
  the unit does not read (`pair` and `sec_len`) to carry each channel's
  number, so a change that makes the unit read them needs another helper.
  The helper assertions of `jump_bound` hold the engine's cycle counts, so a
  change to its schedule needs the same change in the harness.
- The proofs run on reduced units (`formal/README.rst`). The CDC FIFO is
  proved at 4 entries of 2 bits with neither reset asserted again after
  start-up, so the 16-entry FIFO and a later core or band reset run only in
  its simulator testbench. `verify_target` holds for channel counts that are
  a power of two, which leaves out the 12 channels of the c12 build.
  `loop_fsm` runs with 2 channels and recovery settings of at most 3.
- CL jobs whose points are about one CL chip wide (1,024 points and a
  4,092-sample dwell) do not have the same gain over their window, because
  the grid splits CL chips between points in runs that move with the lag and
  the capture start (acquisition notes, CL jobs on a coarse grid). A dwell of
  ``4N`` samples evens the gain, but a capture that starts in the second half
  of a CL chip still misses most peaks, and at 56 dB-Hz such jobs stay
  marginal. The top-level L2C tests still run CL jobs on 4,092 samples.
- The half-bin pass with a 50 Hz half bin (a 10 ms dwell on 65,536 points)
  runs only in `make half-bin-full`, because its capture alone is 3.6 million
  cycles. The half-bin test of `make test` uses the 4,092-sample dwell of the
  reduced builds, where a half bin is 2 kHz.
- A lane whose L2C channels use more than two tap words is not covered by the
  jump leads: loads are then refused or steps dropped with an event. The
  jump engine's 512-cycle bound is 7 cycles above its worst case of 505
  cycles, and about 768 bits of per-slot jump requests are still in flops.
- The top level (`mls_gnss.sv`, 795 lines that are neither blank nor
  comments) holds only instances, their connections and a few continuous
  assignments, and is not split. The twiddle ROM is a generated constant
  table. Five other modules pass 600 such lines with their assertions:
  `mls_verify_task.sv` (739), `mls_loop.sv` (673), `mls_timebase.sv` (666),
  `mls_verify.sv` (647) and `mls_lane.sv` (611). Without the assertions
  `mls_verify_task.sv` still has 663 and `mls_loop.sv` 636.
- The RAM wrappers check their addresses on every edge, reset or not, so a
  four-state simulation of a harness that holds the lane fails at the first
  edge, where the slot counters are still unknown. The lane harnesses turn
  assertions on after that edge.
- Mutants M11, M12 and M31 left the table because their lines are gone (M11
  and M12 from the time base, M31 from the verification unit's group
  select). M31, M32 and M33 were drawn in their places, in that order. M02,
  M14 and M32 were pointed back at their drawn statements after edits moved
  them below other lines of the same text, and rows follow their statements
  into split modules (`dv/mutants/README.rst`). M04 and M07 survive and are
  waived, because each changes a reset value that every job reloads before
  it is read.
