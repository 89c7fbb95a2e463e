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
make coverage      # line, branch and cover-point coverage merged from the runs of make test
make search-full   # one 161-bin search at 65,536 points (outside CI, about 8 minutes)
make fft-full      # the FFT unit test at 65,536 points (outside CI)
make half-bin-full # a half-bin pass on a 10 ms dwell of the default build (outside CI, about 6 minutes)
make cl-window-full  # CL jobs across their window on a 20 ms dwell, l10k build (outside CI, about 9 minutes)
make recovery      # the recovery target on the l10k build (outside CI, CPU hours per scenario)
make recovery-model  # the same ten scenarios on the reference model only
make synth         # synthesis and timing of the default build (see syn/README.rst)
make pnr           # place and route of the default build, unit by unit (outside CI)
make pnr-<unit>    # one unit, for example make pnr-timebase
make equiv         # each routed unit netlist proved equal to its RTL
make gate-sim      # gate-level tests of dv/tb/gate/tests.txt
```

`make recovery` runs its scenarios on `JOBS` processes (all cores by default)
and takes a list of seeds in `SEEDS`, for example `make recovery JOBS=3
SEEDS="1 2 3"`. `RECOVERY_CYCLES=N` stops each scenario after `N` core
cycles, to time the build. It builds a testbench of its own with faster
simulator and compiler settings than the test builds, with the assertions on.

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
  slips with re-priming and events, sample-clock stalls filled with bad
  samples at their true sample times, 64-bit sample time, gap-end register,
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
  repeat the task that made them, an end report of every handover task to
  the loop engine, and CL-job and CL-reacquisition generators placed at
  their start chips by the jump engine.
- Correlator lanes: 16 slots per lane, carrier and code NCOs, five pilot arms
  and a data arm, L1C TMBOC and BOC(1,1), L2C CL and CM with zero fill, L2C
  code steps both ways and state loads at any CM and CL position through a
  jump engine per lane, secondary wipe and sync shift once synchronized,
  saturating accumulators, dump FIFO, code memory with parity, reload, a
  parity flag on the dump that holds a bad read and a reload flag on every
  dump integrated while a reload was pending, one applied or refused report
  per state load, pending updates with late handling, snapshot capture with
  the true carrier phase at inverted secondary polarity. Every bad sample of a band marks its channels'
  measurements invalid until they have passed pull-in again.
- Loop engine: CORDIC datapath, PLL, FLL and DLL, loop filters from four
  profiles, carrier aiding, C/N0, phase-lock indicator, cycle-slip flag,
  secondary-code sync in a background task with either polarity, loss of
  lock with COAST, REACQ and LOST recovery inside a stated bound, state
  loads that take effect at the lane's applied report, a pull-in limit on
  every entry into PULL_IN, dumps with a parity error or a pending reload set
  aside, bump-jump, handover requests, aborts and retries at a set interval,
  ERROR on a failed reload or a persistent parity error, correlator records
  and events, and assertions that each loss episode has one event, leaves
  REACQ within its bound and that a refused load changes no state.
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
| side-peak correction and 50 ms blockage recovery at 40 dB-Hz | 9 of 10 scenarios | not yet decided on the design: no scenario ran to its end (see known issues). The reference model alone gives 10 of 10, worst return to TRACK 73.7 ms after the signal returns | `make recovery` (design), `make recovery-model` (model) |
| timing at 2,777 ps, slow corner, default build | no negative slack | worst +57 ps by the layout estimate (default build), +20 ps on the r16k build; -844 ps by netlist timing before buffering | `make synth`, `make synth-reduced` |

The top-level tests (`make test`, `top`, listed in `dv/tb/top/tests.txt`)
compare the block's records with the reference model exactly. They cover
acquisition at 1,024 to 65,536 points (a peak across the code-phase wrap, a
half-bin pass, a CM data flip at mid-dwell, CL jobs across their window,
refused code loads during a job), tracking of every channel at once on the
r1k and r16k builds, with 2-bit samples (r2k) and on the 10,230-chip code
(l10k), a gap and a stopped sample clock while channels track, sample-clock
stops of 1 to 20 samples while channels track and inside a dwell, a sample
clock at 21 core cycles, a sample-domain reset in mid-track and a band enable
while the other band tracks, L2C tracking after a CM job and its CL stage, host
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
engine's input queue and the register slave's response bound, the lane's
slot service (every used slot once per frame), the snapshot (every channel
in the frame of the strobe), the channel state machine (one loss event per
episode, recovery within its bound) and host code loads (never into a code
in use). The mutant
table (`make mutants`) holds 30 deliberate one-line faults. M24 and M18 are
proved equivalent, M04 and M07 are waived with their reasons in
`dv/mutants/survivors.tsv`, and the other 26 are killed.

## Place and route

The default build has about 786,000 cells, and on a shared 8-core machine the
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
parasitics of the finished layout (`syn/pnr/corners.tcl`). `make equiv` then
proves the routed netlist equal to the unit's RTL, macros compared at their
pins.

Every figure below was measured by `make pnr-<unit>` and `make
equiv-<unit>` on the RTL of commit 89ef9b0. The lane (timing and reload
changes) and the DMA (WLAST reset) have changed since and were not laid out
again. Cells are standard cells after routing,
without tap and fill cells. Area counts standard cells and macros. Slacks are in
ps.

| unit | top | cells | macros | area (um2) | setup WC | setup BC | hold WC | hold BC | DRC | equivalence | make target |
| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | --- |
| front-end port | `mls_fe_port` | 10,106 | 0 | 1,406 | 315.5 | 679.6 | 34.2 | 10.3 | 0 | proved | `make pnr-fe equiv-fe` |
| time base with snapshot | `mls_timebase` | 13,461 | 8 | 2,363 | 47.8 | 668.2 | 9.2 | 4.8 | 0 | proved | `make pnr-timebase equiv-timebase` |
| capture | `mls_acq_capture` | 3,184 | 0 | 413 | 151.1 | 1,011.6 | 23.2 | 7.3 | 0 | proved | `make pnr-capture equiv-capture` |
| peak search | `mls_peak` | 41,389 | 0 | 5,483 | 214.9 | 729.0 | 33.2 | 6.8 | 0 | proved | `make pnr-peak equiv-peak` |
| DMA | `mls_dma` | 67,909 | 18 | 9,851 | 425.4 | 675.9 | 11.8 | 5.2 | 0 | proved | `make pnr-dma equiv-dma` |
| replica builder | `mls_replica` | 36,753 | 4 | 10,735 | 107.7 | 932.2 | 29.3 | 12.1 | 0 | proved | `make pnr-replica equiv-replica` |
| correlator lane with code memory | `mls_lane` | 126,924 | 49 | 53,378 | **-7.9** | 416.7 | 15.2 | 6.8 | 0 | proved | `make pnr-lane equiv-lane` |
| register block | `mls_regs` | 117,768 | 1 | 14,901 | 597.1 | 1,175.9 | 26.7 | **-55.2** | 0 | proved | `make pnr-regs equiv-regs` |

The loop engine (`mls_loop`, about 81,000 cells in synthesis), the
verification unit (`mls_verify`, about 306,000 cells) and the FFT engine with
its 128 SRAM macros (`mls_fft`) were not laid out. The machine was shared
with other long runs, at a load of about 28 on 8 cores, and the
layouts above took 4 to 37 minutes each on one or two cores (summed stage
times of the flow's log), so these three did
not fit in the time. Their config entries are in place, and `make pnr-loop`,
`make pnr-verify` and `make pnr-fft` run them.

The lane (`LANE=0`, 16 slots) and the register block miss, after one attempt
each, and are listed with their figures in the known issues. Every net of
both is routed with no DRC violation.

Gate-level tests (`make gate-sim`, listed in `dv/tb/gate/tests.txt`):

| target | netlist | result |
| --- | --- | --- |
| `gate-top-fe` | routed front-end port (`make pnr-fe`) in both bands of the r1k block, the other units in RTL, `track_l1c` seed 16 in Verilator with the platform's cell models | fails (known): correlator records, channel states and loop-engine events equal the model's, but 928 measurement records are written against 116 expected, and record 4 differs |
| `gate-reset` | whole r1k block from synthesis (927,412 cells on commit 89ef9b0), from unknown state in the four-state simulator, 100 core cycles of reset and 64 after | passes on the RTL of this tree: every AXI valid, ready and response code, `o_m_wlast` and `o_irq` known from the second core edge in reset over the 163 cycles checked. It failed on commit 89ef9b0, where `o_m_wlast` had no reset |
| `gate-top` | whole r1k block from synthesis, `track_l1c` seed 16 | not run (see known issues) |

## Known issues

Every item is a line and a reason. Tests marked as known issues in
`dv/tests.txt` and `dv/tb/top/tests.txt` run in `make test` and are reported,
but do not fail it.

- The recovery target is not yet decided on the design. A scenario of `make
  recovery` is about 110 million cycles on the l10k build, at about 15,200
  cycles per CPU second (seed 1, from its progress lines and CPU time), so
  each needs about two CPU hours. The ten scenarios were started with `make
  recovery JOBS=3` on the RTL of commit 89ef9b0, on a machine shared with
  other work, and were stopped after about two hours with seeds 1, 2 and 3
  at about 50 ms of their 310 ms (before the blockage) and seeds 4 to 10 not
  started. Up to there every state change (PULL_IN, then TRACK at 28.1, 22.5
  and 35.0 ms, and a loss of lock in seed 2 at 52.5 ms) and every snapshot
  code error of the three seeds equals that of `recovery_check` started on
  the same sample of the stream. The RTL has changed since that commit
  (state loads at the lane's applied report, estimates at the sample after
  their dump, code-fault dumps set aside), so the ten seeds are to be run
  again on one later commit, which this list will name with the figure. The
  blockage is placed 149.7 ms after the start, 24.6 ms after the latest
  side-peak correction of the model (seed 2, 125.1 ms). The reference model
  alone gives 10 of 10 with a worst return to TRACK of 73.7 ms (`make
  recovery-model`).
- While the channels track, idle units take much of the simulation time. By
  perf on seed 1 of `make recovery` (60 seconds at about 20 ms into the
  scenario, each sample counted to the unit whose state the nearest
  instruction reads, 13 % not attributed), the four candidate lists of the
  peak search took about 24 % and the eight task groups of the verification
  unit about 15 %, with no acquisition job and no verification task running. The candidate lists now
  hold their registers unless a point is taken or decided. The design run
  above does not contain this change, the whole design has not been timed
  with it, and the top-level acquisition tests have not been run on it (the
  peak search's unit test passes). The verification unit is unchanged.
- A dump whose integration holds both a bad band sample and a parity-marked
  read or a pending reload is classed as a code fault, so a tracking channel
  stays in TRACK through that front-end fault, and its measurements stay
  invalid until it next enters TRACK. The dump's flags do not tell the two
  apart.
- `recovery_episode` returns to TRACK on r1k only with eighth-chip arms. The
  reacquisition estimate now names the sample after the dump, and with it
  the test's episode returns to TRACK within the recovery settings' pull-in
  limit of 10 dumps (it needed 20 before). With the scenario's own arm
  spacing the pull-in still runs out, with a limit of 10 or of 20, in the
  design and in the model alike. These three runs used a copy of the test
  with the settings changed, and the test in the project is unchanged. The
  reacquisition cells are a quarter chip apart, which may leave the load
  outside the pull-in range of the narrower arms. This was not measured.
- The lane misses setup at WC by 7.9 ps (`make pnr-lane`, one attempt). The
  path runs from `i_chan_cfg[2049]` to `o_cr_ready[1]` through the code
  memory's read grant, which is combinational from the port to the port, and
  it loses a further 182 ps to the spread of the clock tree's latency between
  the corners (LPN-0102). The flow's own report, timed between registers,
  gives +60.2 ps.
- The register block misses hold at BC by 55.2 ps (`make pnr-regs`, one
  attempt). The flow's own report gives -16.9 ps from
  `u_chan.seq_channel_r[3]` to the address of the `u_start_ram` macro.
- `gate-top-fe` fails (marked known in `dv/tb/gate/tests.txt`). With the
  routed front-end port in both bands, `track_l1c` seed 16 matches the model in
  its correlator records, channel states and loop-engine events, but writes
  928 measurement records where the model gives 116, and record 4 differs.
  The same test on the RTL of this tree passes with 116 records
  (`dv/tb/top/run.sh track_l1c 16 r1k`), and every power-up state of the
  routed netlist is proved to act as some power-up state of the port's RTL,
  so the cause is not yet found. The
  harness's handling of the netlist (its cell models, power-up values and the
  dropped parameter override) is the first suspect.
- The top-level test on the whole synthesized r1k netlist (`make gate-top`)
  was not run. The netlist holds 927,412 cells, and its Verilator build had
  taken 10 GB and only 2 minutes 44 seconds of CPU in 13 minutes on the
  shared machine when it was stopped. The test runs on the routed front-end
  port beside the RTL of the other units instead (`gate-top-fe`).
- The loop engine, the verification unit and the FFT engine were not laid
  out, for lack of time on the shared machine (see Place and route).
- The port budgets of the unit layouts hold for registered drivers and
  receivers. A path through logic in two units, such as the lane's code-read
  ready, which follows the readers' requests in the same cycle, is only
  checked by the unit's own port-to-port budget (30% of the period at each
  end).
- `load_refused_reacq` (known): the refused reacquisition loads, their
  reruns, every correlator record, loop-engine event and reacquisition equal
  the model's, but after the rerun's load channel 1 stays in PULL_IN and
  does not reach TRACK within the run, in the design and in the model
  alike. The test expects TRACK, so either its run is too short or its
  channel 1 signal too weak for the pull-in. This was not looked into
  further.
- `l2c_handover_abort` (known): the abort itself (`EV_HANDOVER_ABORT` with
  the running task stopped when the L1C channel loses lock) comes as
  specified, but since failed handovers are retried, the model's second
  handover request comes only when the L1C channel re-enters TRACK at sample
  116,130 and is still running when the run ends. The test's own check that
  the model hands over as planned then fails before the records are
  compared. The run must be made longer or the check moved to the retry.
- `parity_reload` seed 35 (known): correlator record 1 differs from the
  model's in bit 28 of beat 0 only. The design sets the reload flag on that
  dump (`0x13020002`) and the model does not (`0x03020002`). Which of the two
  follows the lane's rule for the flag (every sample processed while a
  reload is pending or has failed sets it) was not found.
- `sync_data` seed 31 (known): every state, correlator record and
  measurement record equals the model's, and the model itself syncs
  channels 2 and 3 at sample 148,778 and channels 0 and 1 at 152,870, one
  code period later. The test expects the four channels to sync on the same
  dump, so its check and the merged rules (dumps dropped while a start is
  posted) no longer agree. Whether the check or the sync rule is wrong was
  not found.
- `cl_job_end_of_code` (known) rejects both candidates of a confirmed CL job
  whose CL position is about a thousand chips before the end of the CL code
  (seed 70, `EV_CONFIRM` flags 0x00 and 0x18). No other top-level test
  confirms a CL job, and whether the CL placement of the confirmation or the
  test's job settings cause it was not found.
- A sample-clock stop that ends while the band's FIFO holds more than the
  priming level of 8 entries is not filled in. Its missing samples are lost
  without a slip, and the later samples are delivered early. This needs the
  sample clock to have run fast before the stop, and no test drives it.
- The stall watch counts a sample dropped on a full FIFO as activity, but no
  test can tell whether it does. Such a drop needs a fill well above the
  priming level, where no missing sample is counted anyway, so the front-end
  bench passes with the drops left out of the watch.
- `fe_overrun_21` allows the overflow count to differ from the model's by
  one slip, because the specification does not state how late the write side
  sees the read pointer. The model takes two sample clocks.
- `fe_stall_track` seed 69 (known): a stop of 8 sample clocks raises two
  `EV_FE_SLIP` events, at the first missing sample (`T` 29998) and 8 samples
  later (`T` 30006), so `SLIPS` counts 6 for 5 stops. The specification gives
  one slip at the first missing sample for a stop of any length. Seed 61 passes.
- `fe_sample_reset_track` (known): when a band goes down, its first bad
  sample is the one after the `T` that `EV_FE_DOWN` carries, while a slip's
  event carries its first bad sample. The specification does not state the
  sample, and the test takes the event's `T`. Every record after the dumps
  that hold that sample equals the model's, so the band keeps its alignment
  through the reset.
- `make coverage` is not yet part of `.ci/run`. The top-level test builds
  collect line, branch and cover-point coverage, and `make coverage` merges
  the data of `make test` and fails under 90 % of lines or branches or on a
  cover point missed without a reason in `dv/cover/exclusions.txt`. The
  unit benches do not collect coverage yet, and the channel-state changes
  that the state machine cannot make are not yet listed with their reasons,
  so the target is expected to fail. On six r1k top-level tests alone
  (`track_l1c`, `irq_sources`, `parity_reload`, `commit_on_dump`,
  `acq_l2c_cm`, `l2c_handover_abort`) on the RTL of commit 89ef9b0 it gave
  79.7 % of lines and 82.7 % of branches.
- In one earlier run of `sync_all` one channel of 32 used the opposite
  secondary bit four epochs after sync, and the cause was not found. The
  run of `sync_all` on 20 or more seeds that should find a seed repeating it
  was started on the c32 build (RTL of commit 89ef9b0) but completed only
  seed 32, which passes, before it was stopped for lack of time on the
  shared machine. Note that the channels sync at sample 152,908 of a
  168,000-sample run, so the test checks fewer than four epochs after sync.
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
  jump engine's 512-cycle bound is 3 cycles above its worst case by
  analysis, and about 768 bits of per-slot jump requests are still in flops.
- Several modules are past the style's split at about 600 lines of logic
  (counting lines that are neither blank nor comments): `mls_fft.sv` (783),
  `mls_loop.sv` (698), `mls_verify_task.sv` (620), `mls_regs.sv` (616) and
  `mls_lane.sv` (612, of which about 140 are assertions). The top level
  (`mls_gnss.sv`, 771) holds only instances and their connections, and the
  twiddle ROM is a generated constant table. `mls_replica.sv` is below the
  split.
- The jump engine's latency bound has no passing proof. The harness in
  `formal/jump_bound` (one request tracked, responses in order, at most 512
  cycles) passes in the simulator, but the PDR engine did not decide it
  within the proof time of the other proofs, so it is left out of `make
  formal` (`formal/README.rst`).
- The verification unit's dispatch (one task per target channel, a handover
  replacing a pending reacquisition and never a tracking channel) has no
  proof. The request flags sit inside `mls_verify`, whose groups and
  pipelines would all be in the proof, and no smaller module holds them.
- The RAM wrappers check their addresses on every edge, reset or not, so a
  four-state simulation of a harness that holds the lane fails at the first
  edge, where the slot counters are still unknown. The lane harnesses turn
  assertions on after that edge.
- Mutants M11, M12 and M31 left the table because their lines are gone (M11
  and M12 from the time base, M31 from the verification unit's group select).
  M31, M32 and M33 were drawn in their places, in that order. M02,
  M14 and M32 were pointed back at their drawn statements after edits moved them
  below other lines of the same text, and the verification rows follow their
  statements into the modules split from the task sequencer
  (`dv/mutants/README.rst`).
