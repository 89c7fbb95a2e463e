# Milos-GNSS

Milos-GNSS is a dual-frequency GPS L1C and L2C acquisition and tracking
baseband in SystemVerilog. It takes two front-end sample streams at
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
| default | 65,536 | 32 | 4 | 10,230 | 28 | the product; synthesis; one short top-level job |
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
make mutants       # the 30 deliberate test bugs of dv/mutants/table.tsv
make test          # unit and top-level tests; ends with "N passed, N failed"
make search-full   # one 161-bin search at 65,536 points (outside CI, about 8 minutes)
make fft-full      # the FFT unit test at 65,536 points (outside CI)
make half-bin-full # a half-bin pass on a 10 ms dwell of the default build (outside CI, about 6 minutes)
make cl-window-full  # CL jobs across their window on a 20 ms dwell, l10k build (outside CI, about 9 minutes)
make recovery      # the recovery target on the l10k build (outside CI, CPU hours per scenario)
make recovery-model  # the same ten scenarios on the reference model only
make synth         # synthesis and timing of the default build (see syn/README.rst)
```

`make recovery` runs its scenarios on `JOBS` processes (all cores by default)
and takes a list of seeds in `SEEDS`, for example `make recovery JOBS=3
SEEDS="1 2 3"`. It builds a testbench of its own with faster simulator and
compiler settings than the test builds, with the assertions on.

`.ci/run` installs what the tests need and runs `make tools-check lint elab
formal formal-sim mutants test`. The tests need Verilator, a C++ compiler,
Python 3 with NumPy and SciPy, slang, SymbiYosys and the synthesis reader.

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
  slips with re-priming and events, 64-bit sample time, gap-end register,
  double-buffered snapshots with whole-snapshot drops.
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
  propagated estimate, exact state loads, re-runs of refused loads that
  repeat the task that made them.
- Correlator lanes: 16 slots per lane, carrier and code NCOs, five pilot arms
  and a data arm, L1C TMBOC and BOC(1,1), L2C CL and CM with zero fill, L2C
  code steps both ways and state loads at any CM and CL position through a
  jump engine per lane, secondary wipe and sync shift once synchronized,
  saturating accumulators, dump FIFO, code memory with parity, reload and a
  parity flag on the dump that holds a bad read, pending updates with late
  handling, snapshot capture. Every bad sample of a band marks its channels'
  measurements invalid until they have passed pull-in again.
- Loop engine: CORDIC datapath, PLL, FLL and DLL, loop filters from four
  profiles, carrier aiding, C/N0, phase-lock indicator, cycle-slip flag,
  secondary-code sync in a background task with either polarity, loss of
  lock with COAST, REACQ and LOST recovery inside a stated bound, bump-jump,
  handover requests and aborts, ERROR on a failed reload or a persistent
  parity error, correlator records and events, and assertions that each loss
  episode has one event and leaves REACQ within its bound.
- DMA and registers: AXI4 master with bursts that never cross 4 KB and
  registered data outputs, code loads and reloads, three record rings with
  issue and write indices, AXI4-Lite register block, job queue, shadow sets
  applied at dump boundaries (two banks below the 4,096-bit register-array
  limit), host start commands for L1C and L2C channels, sixteen interrupt
  sources with enable and write-one-to-clear, error status. Verification
  events and job results wait in a buffer of their own for room in the event
  ring, while loop-engine, code-load and time-base events are dropped and
  counted when it is full. Every AXI output comes from a register.

## Measured results

Each figure names the make target that measured it.

| target | required | measured | make target |
| --- | --- | --- | --- |
| cycles per Doppler bin, 65,536 points | at most 140,000 | 131,201 in every one of 161 bins | `make search-full` |
| 161-bin search of one satellite, 65,536 points | at most 23 million cycles | 21,255,742 cycles from the end of the capture to the result record, on a bench of the real capture, replica, FFT and peak-search RTL (not the whole top level) | `make search-full` |
| NCO update after its dump, 32 channels dumping together | within 9,000 cycles | worst 952 cycles (`UPDATE_LATENCY`) with all 32 channels of the c32 build dumping and reaching sync on the same dump; 1,792 cycles in the loop engine's unit test. The update applies 400 samples (8,800 cycles) after the dump | `make test` (`top` test `sync_all`, `loop_unit`) |
| peak-to-floor within 0.5 dB of double precision, 16,384 points | 48 of 50 captures | 49 of 50 with the same code-phase sample and bin, mean error -0.11 dB, and all ten strong captures (50 to 68 dB-Hz) | `make test` (`acq_accuracy`) |
| side-peak correction and 50 ms blockage recovery at 40 dB-Hz | 9 of 10 scenarios | not run to its end on the design (see known issues); the reference model alone gives 10 of 10, worst return to TRACK 70.8 ms after the signal returns | `make recovery` (design), `make recovery-model` (model) |
| timing at 2,777 ps, slow corner, default build | no negative slack | worst -132 ps by the layout estimate (lane's code-memory fetch address) | `make synth` |

The top-level tests (`make test`, `top`, listed in `dv/tb/top/tests.txt`)
compare the block's records with the reference model exactly. They cover
acquisition at 1,024 to 65,536 points (a peak across the code-phase wrap, a
half-bin pass, a CM data flip at mid-dwell, CL jobs across their window,
refused code loads during a job), tracking of every channel at once on the
r1k and r16k builds, with 2-bit samples (r2k) and on the 10,230-chip code
(l10k), a gap and a stopped sample clock while channels track, L2C tracking after a CM job and its CL stage, host
L2C starts with code steps both ways, handover, handover abort and retry, an
L1 blockage under L2C tracking, a handover finishing in a 31-channel dump
burst, secondary sync with data bits and at inverted polarity, a loss episode through REACQ, a
setting satellite ending in LOST, parity errors with good and failing
reloads, histograms, blanking in a dwell and in tracking, interrupt sources
(reload failed, lost lock and verification task finished among them), a
held event ring across two jobs and a confirmation,
code loads while channels track, each reset alone in mid-traffic and a core
reset with bursts in flight.

Proofs (`make formal`) are unbounded: the CDC FIFO (nothing lost or duplicated,
order kept), the job queue, the ring indices, the dump FIFO, the loop
engine's input queue and the register slave's response bound. The mutant
table (`make mutants`) holds 30 deliberate one-line faults. M24 and M18 are
proved equivalent, M04 and M07 are waived with their reasons in
`dv/mutants/survivors.tsv`, and the other 26 are killed.

## Known issues

Every item is a line and a reason. Tests marked as known issues in
`dv/tests.txt` and `dv/tb/top/tests.txt` run in `make test` and are reported,
but do not fail it.

- Recovery target not run to its end on the design, after two attempts
  at making the run fit. A scenario of `make
  recovery` is about 100 million cycles on the l10k build, and nearly all of
  the simulation time is spent in the design's clocked logic (by perf, the
  testbench's own code takes about 1 %). The recovery build of the
  testbench simulates about 15,900 cycles per CPU second, against 15,000
  with the options of the test builds (seed 1, timed between 0.6 and 2
  million cycles), so one scenario needs about 1.8 CPU hours and the ten
  need about 18. Seeds 1, 2 and 3 of `recovery_l10k` were run in the
  recovery build on the RTL of commit 956c11d on a shared machine and
  stopped after 87 minutes (35 CPU minutes each, about 90 ms of each
  scenario at that rate), before the blockage. Every state change in that
  time (PULL_IN and TRACK in the three seeds, and in seed 2 a loss of lock at
  52.5 ms and a return to PULL_IN at 72.5 ms) fell on the same dump as in
  the model of `make recovery-model` started on the same sample, compared
  from the run's progress lines. The
  reference model alone gives 10 of 10 with a worst return of 70.8 ms
  (`make recovery-model`).
- Tests that must place a command in one sample do not yet use the AXI4-Lite
  access timing of the register map, so they can miss it on some seeds.
- Timing of the default build is not met after two rounds of RTL fixes:
  worst slack -132 ps by the layout estimate (`make synth`), from the lane's
  `s2_state_r` through the code window to the read address of its code
  memory, and -886 ps by netlist timing before buffering, on the write data
  of the lanes' state RAMs (see `syn/README.rst`). The design holds 157,994
  registers. The r16k build meets the clock with 0 ps to spare by the
  layout estimate (`make synth-reduced`).
- A sample-clock stop shorter than the FIFO fill (about 8 sample clocks) is
  not detected (`fe_short_stop`, known). The FIFO absorbs it and the band
  delivers the later samples early, every one of them good, so no slip is
  raised and tracking channels keep valid measurements. The time base slips
  only on an empty FIFO.
- Place and route (`make pnr`), equivalence of the netlists, the gate-level
  reset test and line and branch coverage (`make coverage`) are not built.
- Reacquisition and handover estimates are moved forward one sample twice.
  The loop engine's specification sends the dump sample plus one as the
  estimate's sample, and the verification unit's specification takes that
  sample as the dump's last and states the phases from the sample after it,
  so the merged design searches two samples after the dump. The model
  follows the loop engine's text (one sample). `reacq_rerun`,
  `load_refused_reacq` and `reacq_refusals_lost` (known) fail on it with the
  strongest cell of every `EV_REACQ_DONE` one cell above the model's. The
  handover tests state the handover estimate the same way and were not run
  on the merged design with the committed model. With the model moved to two
  samples in a scratch copy, `reacq_rerun` matched every record and event of
  its run, and `load_refused_handover` passed. `recovery_episode` needs eighth-chip arms
  and a longer pull-in limit to return to TRACK on r1k.
- `handover_retry_twice` and `handover_retry_l1_leaves` (known) depend on
  the same handover estimate. With the model moved to two samples in a
  scratch copy, `handover_retry_twice` passed: it retried at the interval,
  never had two handovers in flight, and matched every record and event of
  the model. In `handover_retry_l1_leaves` the retry wait was dropped when
  the L1C channel lost lock and its return to TRACK asked afresh, as in the
  model, but the test expected a load that its run is too short for. That
  expectation is fixed and the test was not run again.
- `cl_job_end_of_code` (known) rejects both candidates of a confirmed CL job
  whose CL position is about a thousand chips before the end of the CL code
  (seed 70, `EV_CONFIRM` flags 0x00 and 0x18). No other top-level test
  confirms a CL job, and whether the CL placement of the confirmation or the
  test's job settings cause it was not found.
- `load_refused_cl` (known) refused its CL-stage load and its rerun loaded the
  channel as the model did, but the channel had not reached TRACK 50,000
  samples after the load in the design or the model. The test now runs
  90,000 samples and was not run again. `load_refused_confirm` (known, r4k)
  was not run on the merged design.
- In one earlier run of `sync_all` one channel of 32 used the opposite
  secondary bit four epochs after sync. The run on the final tree passes,
  and the cause of the earlier failure was not found.
- A failed handover is tried again only at the paired L1C channel's next
  entry into TRACK, so its L2C channel stays IDLE while the L1C channel
  tracks.
- CL jobs whose points are about one CL chip wide (1,024 points and a
  4,092-sample dwell) do not have the same gain over their window, because
  the grid splits CL chips between points in runs that move with the lag and
  the capture start (acquisition notes, CL jobs on a coarse grid). A dwell of
  ``4N`` samples evens the gain, but a capture that starts in the second half
  of a CL chip still misses most peaks, and at 56 dB-Hz such jobs stay
  marginal. The top-level L2C tests still run CL jobs on 4,092 samples.
- CL-job and CL-reacquisition correlators in the verification unit step
  their generators one chip a cycle to their start position. Only the CL
  stage and the loads use the jump engine.
- The half-bin pass with a 50 Hz half bin (a 10 ms dwell on 65,536 points)
  runs only in `make half-bin-full`, because its capture alone is 3.6 million
  cycles. The half-bin test of `make test` uses the 4,092-sample dwell of the
  reduced builds, where a half bin is 2 kHz.
- A lane whose L2C channels use more than two tap words is not covered by the
  jump leads: loads are then refused or steps dropped with an event. The
  jump engine's 512-cycle bound is 3 cycles above its worst case by
  analysis, and about 768 bits of per-slot jump requests are still in flops.
- Several modules are past the style's split at about 600 lines of logic
  (counting lines that are neither blank nor comments): `mls_verify.sv`
  (908), `mls_loop.sv` (839), `mls_fft.sv` (783), `mls_lane.sv` (722) and
  `mls_verify_task.sv` (696). The task sequencer was split once and still
  holds its datapath.
- The rule that drops a reacquisition load for a channel that has left REACQ
  has no stimulus of its own in the loop engine's unit test.
- Mutants M11, M12 and M31 left the table because their lines are gone (M11
  and M12 from the time base, M31 from the verification unit's group select).
  M31, M32 and M33 were drawn in their places, in that order. M02
  and M14 were pointed back at their drawn statements after edits moved them
  below other lines of the same text, and the verification rows follow their
  statements into the modules split from the task sequencer
  (`dv/mutants/README.rst`).
