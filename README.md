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
| `dv/` | unit testbenches (`dv/tb/<unit>/`), the top-level harness and tests, the C++ reference model, the scenario generator, mutants |
| `doc/` | specification and design notes (reStructuredText) |
| `sw/` | C register header for software |
| `formal/` | SymbiYosys proofs |
| `tools/` | the flow's tool commands |

## Builds

| build | `FFT_POINTS` | `CHANNELS` | `SAMPLE_WIDTH` | `CODE_CHIPS` | `ACC_WIDTH` |
| --- | --- | --- | --- | --- | --- |
| default | 65,536 | 32 | 4 | 10,230 | 28 |
| r1k | 1,024 | 4 | 4 | 1,023 | 28 |
| r2k | 2,048 | 4 | 2 | 1,023 | 24 |
| r4k | 4,096 | 4 | 4 | 1,023 | 28 |
| r16k | 16,384 | 8 | 4 | 1,023 | 32 |

## Running

```
make lint     # Verilator -Wall and slang on every build
make elab     # synthesis reader: no latch, loop, undriven or multiply driven net
make test     # unit and top-level tests; ends with "N passed, N failed"
```

`.ci/run` installs what the tests need and runs `make lint elab test`.
The tests need Verilator, a C++ compiler, Python 3 with NumPy and SciPy,
slang and the synthesis reader.

## Features

Every unit of the plan is built in its final microarchitecture and runs in
the top level. What works, by unit:

- Front-end ports: 2- and 4-bit offset-binary or sign-magnitude samples mapped
  to odd levels, one FIFO entry per sample clock, gaps marked bad, 16-entry
  asynchronous FIFO whose two sides survive each other's reset, sample,
  saturation and gap counts, fault flags.
- Time base: 22-cycle frame, priming to 8 entries, underflow and overflow
  slips with re-priming and events, 64-bit sample time, gap-end register,
  double-buffered snapshots with whole-snapshot drops.
- Acquisition: capture with band select, mixer NCO and half-bin offset onto
  an exact point grid (accumulate and fill), replica builder for the L1C
  pilot (TMBOC) and zero-filled CM and CL, FFT engine with four buffers of
  four banks, radix-4 passes with a first radix-2 pass at odd sizes, block
  floating point, fused conjugate product and bin rotation, peak search with
  four candidate lists, exclusion window, exact floor and ratio tests.
- Verification: 64 correlators in four pipelines, M-of-N confirmation at the
  candidate's bin and both neighbours, 1/16-chip cells for the pilot and
  half-chip cells for CM and CL, reacquisition around a channel's propagated
  estimate, exact state loads, re-runs of refused loads.
- Correlator lanes: 16 slots per lane, carrier and code NCOs, five pilot arms
  and a data arm, L1C TMBOC and BOC(1,1), L2C CL and CM with zero fill,
  secondary wipe once synchronized, saturating accumulators, dump FIFO, code
  memory with parity and reload, pending updates with late handling,
  snapshot capture.
- Loop engine: CORDIC datapath, PLL, FLL and DLL, loop filters from four
  profiles, carrier aiding, C/N0, phase-lock indicator, cycle-slip flag,
  loss of lock with COAST, REACQ and LOST recovery, bump-jump, correlator
  records and events.
- DMA and registers: AXI4 master with bursts that never cross 4 KB, code
  loads and reloads, three record rings with issue and write indices,
  AXI4-Lite register block, job queue, shadow sets applied at dump
  boundaries, interrupts and error status.

## Measured results

Each figure names the make target that measured it.

| target | required | measured | make target |
| --- | --- | --- | --- |
| cycles per Doppler bin, 65,536 points | at most 140,000 | 131,201 | `make fft-full` |
| cycles per Doppler bin, 16,384 points | (scales with N) | 28,784 | `make test` (`fft_unit`) |
| 161-bin search of one satellite, 65,536 points | at most 23 million cycles | not simulated; 161 bins at the measured per-bin figure plus the forward transforms come to about 21.4 million | none yet |
| NCO update after its dump, 32 channels dumping together | within 9,000 cycles | worst 1,792 cycles from dump to posted update in the loop engine's unit test; 280 cycles in `UPDATE_LATENCY` with all 8 channels of the r16k build dumping together at the top level. The update applies 400 samples (8,800 cycles) after the dump | `make test` (`loop_unit`, `top`) |
| peak-to-floor within 0.5 dB of double precision, 16,384 points | 48 of 50 captures | 0 of 50, mean 3.71 dB low | `make test` (`acq_accuracy`, a known issue) |
| side-peak correction and 50 ms blockage recovery at 40 dB-Hz | 9 of 10 scenarios | not measured | none yet |

The top-level tests (`make test`, `top`) compare the block's records with
the reference model exactly: acquisition results at 1,024, 2,048 (2-bit
samples) and 4,096 points for the L1C pilot and CM, a gap inside a dwell, correlator, event and
measurement records of every channel tracking at once on the r1k and r16k
builds, a host commit on a dump sample, an acquisition confirmed into TRACK,
and a blockage with loss of lock, coast and return to TRACK.

Proofs (`make formal`) are unbounded: the CDC FIFO (nothing lost or duplicated,
order kept), the job queue, the ring indices, the dump FIFO, the loop
engine's input queue and the register slave's response bound. The mutant
table (`make mutants`) holds 30 deliberate one-line faults; its result is
in the known-issues list.

## Known issues

Every item is a line and a reason. Tests marked as known issues in
`dv/tests.txt` run in `make test` and are reported, but do not fail it.

- Acquisition accuracy target missed: 0 of 50 captures within 0.5 dB, mean
  3.71 dB low (`acq_accuracy`). The loss is in the specified 8-bit
  arithmetic, mostly the worst-case shift of the first inverse pass. A
  modelled change that keeps 8-bit words (round half to even, headroom 2,
  replica words scaled by 64, first inverse shift from the buffer energies)
  reaches 50 of 50 in `dv/tb/accuracy/explore.py`, but is not yet in the
  specification or the RTL.
- Timing of the default build is not met: worst slack -1,042 ps at the slow
  corner (`make synth`), in the lane's apply stage and the verification
  unit's task selection. The r16k build meets it with 71 ps to spare
  (`make synth-reduced`). The channel shadow bank in the register block
  exceeds the 4,096-bit memory limit and passes only with a raised limit.
  Place and route (`make pnr`), equivalence of the netlists and the
  gate-level reset test are not built.
- The 161-bin full-size search time is computed from the per-bin figure, not
  simulated.
- The recovery target (side-peak correction and 50 ms blockage in 9 of 10
  scenarios at 40 dB-Hz) is not measured: one blockage scenario runs at the
  top level (`track_blockage`), but not the ten seeded scenarios, and there
  is no side-peak scenario. Bump-jump is off in every top-level test.
- Secondary-code synchronization is not built, so the sync and polarity
  status bits stay 0 and the pilot is tracked with the Costas discriminator.
- The CL stage after a confirmed CM candidate and the L2C handover run in
  the verification unit test (`dv/tb/verify/run.sh`) only. No top-level test
  drives a CM job or a handover into L2C tracking yet.
- The loop engine has no transitions into ERROR other than the lane's failed
  reload, and no handover aborts.
- A host start command carries zero LFSR states, so it starts L1C channels
  only.
- Reacquisition tasks run in the verification unit and its unit test, but
  no top-level test drives an episode through REACQ yet.
- Front-end level histograms and pulse blanking are not built.
- The next job's capture does not start until the previous search ends.
- The lane ignores code steps on L2C channels, because the LFSRs cannot step
  back, and needs a state load at least 10 samples ahead of its sample.
- Mutants: 30 drawn, M24 proved equivalent, M04 and M07 waived, and M18
  survives without a test or a proof
  (`dv/mutants/survivors.tsv`). The table was committed after its first
  run, which was made on scratch copies.
- Line and branch coverage (`make coverage`) is not built.
- The FAULT down bit is also set for a disabled band whose sample domain is
  reset after it was up.
