Design review
=============

The plan was read against the requirements alone before design work. Each row is a case that broke the
plan as first written, with the fix that is now in the specification and the
test that covers it. A second reading of the plan added rows S1 to S6, and a
reading of the changed plan added the rows from T1. A reading of the plan
changes after the second build, with the block's specification, added the
rows from U1, and the rows from U14 on are faults that tests, probes,
profiles and synthesis found in the built block. A reading of the plan's
Galileo E1 OS addition, with the block's specification, added rows G1 to G5.
Where no test covers a row yet, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Eight-record ring with one free slot and four writes outstanding. The
       write index moves only on OKAY, so three records in flight each see
       the same free slot and overwrite unread records.
     - data corruption
     - Room is judged against an issue index that advances when a record is
       accepted. The published write index trails it on OKAY, and an error
       rolls the issue index back.
     - ``host_unit``: a small ring with records in flight writes exactly the free slots and counts the rest. Proof ``dma_rings`` (``make formal``).
   * - R2
     - A confirmation ends while 32 channels have just dumped. Its state load
       lands hundreds of samples late and is applied with phases of an
       earlier sample.
     - wrong result
     - A task states its load for its last dwell end plus ``UPDATE_DELAY``
       and propagates every field to that sample. A late state load is
       refused with an event and the task runs again.
     - ``lane_unit``: a late state load is refused. ``verify_unit_1``: a re-run starts the task again. ``loop_unit``: a refused load from verification raises a re-run. ``top`` test ``acq_confirm_track``: a confirmed candidate reaches TRACK. ``top`` test ``l2c_handover_burst`` (c32 build): a handover whose last dwell ends just after a 31-channel dump burst reaches TRACK with the model's phase at the load sample. The test fails unless the model's last dwell ends at or after the burst's dump sample and its load, two samples later, comes within the 31 x 56 cycles (78 samples) that the loop engine needs for the burst, and unless every L1C channel dumps in that burst.
   * - R3
     - Measurement validity ignored the lock state, and reading the loop
       engine's state at record time depended on its queue position.
     - wrong result
     - Status bits travel in the pending update and are applied at the
       update's sample. The snapshot copies them with the phases.
     - ``lane_unit``: snapshots carry the applied status bits. ``top`` test ``track_l1c``: measurement records of every channel equal the model's.
   * - R4
     - Secondary-code sync had no path to the table, and reading it inside
       the per-dump program pushed 32 simultaneous syncs past 9,000 cycles.
     - missed target
     - The loop engine reads the table in code-memory spare cycles in a
       background task outside the per-dump program.
     - ``loop_unit``: 32 channels reaching sync on the same dump, worst update 1,792 cycles after its dump. ``top`` test ``sync_data``: every channel syncs with records equal to the model's. ``top`` test ``sync_all`` (c32 build): all 32 channels sync on the same dump, with the prompt sign and resolved bit of every later epoch equal to the model's.
   * - R5
     - Half-chip confirmation cells leave the BOC main lobe up to a quarter
       chip from the nearest cell, so M-of-N fails at 40 dB-Hz.
     - missed target
     - L1C pilot confirmation uses 1/16-chip cells from -4/16 to +3/16. CM
       and CL keep half-chip cells.
     - ``verify_unit_1``: L1C pilot confirmation with 1/16-chip cells.
   * - R6
     - Reduced builds needed dwells of several code periods, giving several
       equal peaks. The second peak was a copy and every job was rejected.
     - wrong result
     - The dwell is exactly one code period. With fewer samples than points
       a sample fills every point that starts inside it.
     - ``top`` tests ``acq_l1c_pilot``, ``acq_l2c_cm`` and ``acq_l2c_cm_2bit`` (r2k): one-period dwells at 1,024, 2,048 and 4,096 points, result records equal to the model's. ``capture_unit``: fill and accumulate cases.
   * - R7
     - PULL_IN had no limit, so a false return from COAST could hold a
       channel for ever or loop through new events and attempt counts.
     - hang
     - PULL_IN has a dump limit, and a loss episode has one event, one coast
       window and one attempt count until TRACK or LOST.
     - ``loop_unit``: recovery paths with the pull-in limit and one event per episode. ``top`` test ``track_blockage``: one loss event and a return to TRACK. ``top`` test ``recovery_setting``: a satellite sets during a blockage beside a cross-correlating one, with one loss event and LOST inside the stated bound. Assertions in the loop engine: one loss event per episode and REACQ left within its bound.
   * - R8
     - A recovered L1C channel starts a handover into an L2C channel that is
       still tracking, or into one whose reacquisition load is pending.
     - wrong result
     - A handover starts only for an IDLE or LOST L2C channel, replaces a
       pending reacquisition, and the unit holds one task per channel.
     - ``verify_unit_1``: a reacquisition replaced by a handover. ``verify_unit_3`` and ``verify_unit_4``: a handover refused for a channel that is not IDLE or LOST. ``top`` tests ``l2c_l1_blockage`` (no state load on the tracking L2C channel) and ``l2c_handover_abort`` (abort, event, retry, no stale load).
   * - R9
     - A core reset in mid-burst leaves the fabric owed W beats and holding
       stale R and B beats that corrupt the next burst.
     - data corruption
     - ``i_rst_n`` is ARESETn of both AXI ports, and the interconnect is reset
       with the core.
     - ``top`` test ``core_reset_midstream``: an access in the first cycle after a core reset. ``top`` test ``core_reset_bursts``: core resets with record writes and a code load in flight, then a load and records from a clean state.
   * - R10
     - All 32 channels lose lock together and their requests, events and
       records meet full queues with no rule, so the engine waits or drops a
       request.
     - deadlock
     - Requests are per-channel flags served round robin. The loop engine
       never waits, and a record that finds no room is dropped and counted.
     - ``loop_unit``: 32 simultaneous dumps with both record rings stalled. ``host_unit``: dropped pushes are counted.
   * - R11
     - The last pass streams each quarter in digit-reversed order, so a
       peak's flanks are listed before the peak, which replaces only one of
       them and leaves the second peak inside the window.
     - wrong result
     - A point within the window of several entries removes all of them when
       it is larger than each, and is dropped otherwise.
     - ``peak_unit``: digit-reversed streams with random peak shapes and wrapped peaks, compared with an independent model.
   * - R12
     - Four correlator pipelines need 64 state updates per frame from one
       RAM that gives 22.
     - missed throughput
     - One 16-word RAM per pipeline.
     - Assertions ``a_served_once`` and ``a_served_every_sample`` in ``mls_verify_pipe``, on in ``verify_unit_1`` to ``verify_unit_4`` and every ``top`` test.
   * - R13
     - A rounded capture step gives one point too few.
     - wrong result
     - The point count is exact: the step is rounded up and the last point is
       closed on the dwell's last sample.
     - ``capture_unit`` and ``replica_unit``: exact point count at every tested size.
   * - R14
     - With the radix-2 pass last, the rotated first-pass reads conflict in
       the banks at odd sizes.
     - missed target
     - The radix-2 pass is first.
     - ``fft_unit_2048``, with the bank-conflict assertion on, and ``fft_unit_conflict``, a negative test that the assertion fires.
   * - R15
     - A backward code step or a state load across a word boundary finds only
       the current and next code words cached.
     - wrong result
     - The lane prefetches the words a pending step or load needs before its
       apply sample.
     - ``lane_unit``: backward and forward code steps across word boundaries.
   * - R16
     - A code load races a job or a tracking channel that reads the same
       code memory.
     - data corruption
     - A load into a channel that is not IDLE is refused, and a job or task
       waits for a load in progress.
     - ``host_unit``: loads into a channel that is not IDLE, or whose code a job needs, are refused. ``replica_unit``: the replica waits while a load is in progress. ``peak_unit``: the peak search marks the job's channel until its result and candidates are taken. ``top`` tests ``acq_load_refused`` (loads during a job's capture, search and confirmation) and ``load_while_tracking`` (a load into a tracking channel is refused and one into an idle channel is accepted while the others track).
   * - S1
     - A secondary-code flip inside the dwell splits the peak into the two
       neighbouring bins, and confirmation, which varies only code offset,
       rejects the satellite.
     - missed detection
     - Confirmation tests every candidate at bins m-1, m and m+1 and loads the carrier of the strongest.
     - ``verify_unit_2``: a signal one bin away from the candidate, with secondary flips.
   * - S2
     - A FIFO slip shifts the stream by one sample while a channel tracks,
       and measurements before the next dump are still reported valid.
     - wrong result
     - Every bad sample of a band (a gap, a slip, the band down) sets a
       sticky per-channel mark that makes measurements invalid. The mark
       restarts only at the entry into TRACK, from the integration that holds
       it, and a dump with a bad sample takes a tracking channel back to
       PULL_IN, so measurements stay invalid until the channel has passed
       pull-in on dumps after the fault.
     - ``lane_unit`` (mark set by bad samples and slips, restarted at the entry into TRACK), ``loop_unit`` (bad dumps against its bench model, which has the faulted-dump rows) and ``fe_unit``. Top-level: ``track_fe_faults`` (a gap and a stopped sample clock while four channels track, every state and measurement record against the model) and ``fe_short_stop`` (a stop of three samples raises one slip at the tick of its first missing sample).
   * - S3
     - A dump's update overwrites a pending state load in the single pending
       register before its sample.
     - wrong result
     - While a state load is pending the loop engine posts no other update
       for the channel and discards dumps that began before the load sample.
     - ``loop_unit``: dumps that began before a pending load are dropped and no other update is posted.
   * - S4
     - A code load into an IDLE channel is accepted while a queued or running
       job still needs the old code.
     - wrong result
     - A channel's code is in use from the job's push until its search and
       confirmation end, and loads to it are refused.
     - ``host_unit``: a load is refused from the push of a job naming the channel until its search ends. ``top`` test ``acq_load_refused``: loads during the capture, the search and the confirmation are refused and the result is unchanged.
   * - S5
     - A short core reset is missed by the sample domain, leaving write and
       read pointers inconsistent.
     - data corruption
     - The write side clears its pointers until it has seen the core's request low, and the read side waits for that acknowledgement before it raises its request. The power-up reset order is stated.
     - ``fe_unit`` (``core_reset``): a core reset of 2 cycles and one of 91 at the seed that ``make test`` uses. The short reset's length is 1 to 5 cycles by seed. Proof ``cdc_fifo`` (``make formal``). Assertion that each reset clears its pointers.
   * - S6
     - A CM job with confirmation cannot lead to tracking, because the CL
       phase is never resolved, and a CL job averages 12 chips per point.
     - feature gap
     - After a confirmed CM candidate the verification unit tests the 75 CL candidates at CM-period spacing and loads the lane with the CL position. A CL job searches a zero-padded CL segment (row T3).
     - ``verify_unit_3``: CL stage with the true candidate at several periods and with none. ``top`` test ``l2c_cm_confirm_cl``: a CM job reaches L2C TRACK with the model's CL position.
   * - T1
     - The slot pipeline is allowed to grow for timing. Built 24 stages deep,
       slot 3 reads its state at 22f+3, writes it at 22f+27 and reads it
       again at 22f+25, so every other frame's advance is lost.
     - data corruption
     - From a slot's state read to its write-back landing in the RAM takes at
       most 21 cycles, RAM latency included, in the lanes and in the
       verification pipelines.
     - Assertions ``a_slot_turnaround`` in ``mls_lane`` and ``a_write_back_in_budget`` in ``mls_verify_pipe``, on in every lane, verification and top-level test. ``top`` tests ``track_l1c`` (r1k and r16k): code phases equal to the model's.
   * - T2
     - A CM channel at chip 5,000 steps back one chip. A jump of S - 1 from
       the current state gives the state at 15,229, not 4,999, because the
       short cycle is a reload and not a period of the generator.
     - wrong result
     - Every step or load computes the absolute position (c + d) mod S and
       jumps from the initial state.
     - ``jump_unit``: random taps and lengths, c = 0, S - 1 and mid-period, both directions across the reload, against a generator stepped from its initial state. ``lane_unit``: L2C steps both ways across the CM period end and the CL reload. ``top`` test ``l2c_start_steps``: records equal to the model's after steps of both signs.
   * - T3
     - A CL job correlates a 10,230-chip CL segment circularly over 20 ms.
       With the true chip 8,000 past the segment start, the job sees 2,230
       chips at one lag and reports the chip one CM period late at another.
     - wrong result, missed detection
     - The CL replica holds the segment over the first half of the dwell and
       zeros over the second half, so the correlation is linear for lags up
       to half the dwell. The specification states the window of CL
       positions a job covers and how a lag maps to a CL chip.
     - ``replica_unit``: CL segments at several start chips, across the short cycle and after an aborted jump. ``top`` test ``acq_cl_window``: the true position at the start, middle and end of the window and just past it.
   * - T4
     - A 20 ms CM dwell that starts mid-symbol straddles a data flip, and the
       peak in the true bin cancels.
     - missed detection
     - No change. The neighbouring bins keep 2/pi of the peak at a mid-dwell
       flip, and confirmation tests bins m-1, m and m+1.
     - ``top`` test ``acq_cm_flip_confirm``.
   * - T5
     - Two bits of headroom on the largest of ``|I|`` and ``|Q|`` let a
       radix-4 pass with its twiddle reach 175, so strong captures saturate
       the peak and read up to 3 dB low.
     - wrong result
     - Block scaling works on the largest ``|I| + |Q|``, which bounds every
       output component by 127. Only the first pass of a bin, whose shift
       follows the buffer energies, can saturate, and the saturated
       components are counted in ``EV_ACQ_RESULT``.
     - ``fft_unit_1024`` to ``fft_unit_16384``: full-scale jobs, bit-exact against the model with the saturation count. ``acq_accuracy``: strong-signal captures.
   * - T6
     - Blanking ahead of the histogram hides every level at or above the
       blanking threshold from the external AGC and counts blanked samples
       as zeros.
     - wrong result, minor
     - The histogram and the saturation counts see the raw samples, and
       blanking follows them.
     - ``fe_unit``: pulses inside and across histogram windows. ``top`` tests ``blank_acq`` and ``blank_track``: the held histogram counts the raw levels, ``BLANKED`` counts the blanked samples, and the job result and correlator records equal the model's with blanked samples as zeros. ``top`` test ``hist_windows``: windows and the double buffer across a window boundary.
   * - U1
     - A stall watch on the write pointer alone misreads a full FIFO. At 21
       core cycles a sample the writer drops samples, the frozen pointer
       reads as a stall, and each inserted bad sample causes the next drop.
       A reset of a sample domain for 1,000 samples inserts 1,000 bad
       samples and shifts every later ``T``, and every band enable raises a
       slip.
     - wrong result, lost band
     - A drop on a full FIFO counts as pointer activity and stays with the
       overflow rule, and a missing sample is counted only while the fill is
       at or below the priming level. The watch arms at the first pointer
       move of an enabled band that is up and primed, and it disarms when
       the band goes down, is disabled or the core is reset. No bad sample
       is inserted while the fill is above the priming level.
     - ``fe_unit``: ``stall_short`` (stops of 1, 2 and 7 samples), ``stall_long`` (8, 20 and 40), ``stall_close``, ``stall_fraction``, ``overrun_21``, ``sample_reset_stream``, ``enable_no_slip`` and ``stop_while_priming``, each against the stall rule computed in the bench from the driven edge times. ``top`` tests ``fe_stall_track``, ``fe_stall_dwell``, ``fe_overrun_21``, ``fe_sample_reset_track`` and ``fe_enable_no_slip``.
   * - U2
     - A handover load that the lane refuses as late. The engine has already
       put the IDLE target in PULL_IN and cleared its mark, the slot never
       dumps, the re-run's load is dropped for the cleared mark, and the
       channel stays in PULL_IN with no limit. A refused confirmation load
       hangs the same way.
     - hang
     - Serving a load only posts it. The state, marks, episode and counters
       change at the lane's applied report, a refusal leaves the channel as
       it was, and every entry into PULL_IN starts the pull-in limit.
     - ``loop_unit``: a refused load of each kind and its re-run applied. ``top`` tests ``load_refused_confirm``, ``load_refused_cl``, ``load_refused_handover``, ``load_refused_reacq``, ``reacq_rerun``, ``l2c_handover``, ``track_l1c``.
   * - U3
     - A refused reacquisition load restarts the REACQ time-out at its post.
       With refusals recurring the count never reaches the time-out and no
       ``EV_LOST`` comes.
     - hang, broken invariant
     - Dumps in REACQ are never dropped for a posted load, and only an
       applied report restarts the count.
     - REACQ time-out and episode-bound assertions, proof ``loop_fsm`` (``make formal``). ``loop_unit``: repeated refusals ending in LOST. ``top`` tests ``reacq_refusals_lost`` and ``reacq_rerun``.
   * - U4
     - A handover that fails or is stopped tells the loop engine nothing, so
       the engine cannot time a retry from it. A retry waiting behind a
       handover in flight starts at once after a failure, and a success can
       be followed by a spurious abort.
     - hang, duplicated task
     - The verification unit reports the end of every handover task, with
       the target and whether it posted a load, in the cycle its last event
       is first presented. A rerun of a refused load reports again at its
       own end, and a pending handover that an abort clears reports with its
       event. An abort between a handover's grant and its start stops the
       task in its first cycle instead of being ignored. The loop engine
       keeps per target a handover in flight and a retry wait, counts
       ``HANDOVER_RETRY`` dumps of the L1C channel from a failed end, and
       drops the wait when that channel leaves TRACK.
     - ``loop_unit``: two failed ends then a success, the wait dropped on a loss of lock. ``verify_unit_3`` and ``verify_unit_4``: the end report of every outcome (load posted, both
       CM candidates rejected, CL stage rejects, bad setting, target not
       IDLE at the start and at the load, running task stopped, pending
       handover cleared, rerun stopped), aborts in each cycle from the
       request to the task's first cycle, and the assertions
       ``a_report_owed`` and ``a_report_given``. ``top`` tests
       ``l2c_handover``, ``l2c_handover_abort``, ``l2c_handover_retry``,
       ``l2c_l1_blockage``, ``handover_retry_twice`` (two failed ends, then
       a load) and ``handover_retry_l1_leaves`` (the wait dropped when the
       L1C channel loses lock).

   * - U5
     - A dump spoiled by a pending code reload has bad set and parity clear,
       which reads as a front-end fault, so a parity error in mid-track
       sends the channel to PULL_IN.
     - wrong result
     - Dumps carry a reload flag, also in the correlator record. A dump with
       its parity or reload flag set is set aside and the channel keeps its
       state. The persistent-parity rule still ends in ERROR.
     - ``loop_unit``: reload-flagged dumps in TRACK. ``lane_unit``: a reload that spans a dump boundary. ``top`` tests ``parity_midtrack_reload`` (a reload-flagged dump in TRACK), ``parity_reload`` (a parity error in mid-track), ``parity_uncured`` (the persistent-parity rule) and ``fe_fault_pullin_limit`` (a front-end fault still leaves TRACK).
   * - U6
     - A sample-clock stop that ends while the band's FIFO holds more than
       the priming level of 8 entries, after the sample clock has run fast.
       The stall watch counted missing samples only at a fill of 8 or less,
       so the stop lost its samples without a slip and every later sample
       was delivered early by one sample per missing sample, with the
       measurements that held them still valid.
     - wrong result
     - Missing samples are counted and put in the stream at any fill, and a
       drop on a full FIFO stays the only thing that keeps a frozen pointer
       from counting, which a sample clock of 21 core cycles now shows. A
       stop that empties the FIFO takes its remaining bad samples from the
       watch's count at the empty ticks, so it neither re-primes the band
       nor moves later samples. Only an empty tick before the first count,
       after a slow clock has left fewer than 2 entries, is an underflow.
       The latencies of both pointer crossings are stated, so drops and
       overflow slips can be modelled exactly.
     - ``fe_unit``: ``stall_fast_1``, ``stall_fast_8``, ``stall_fast_20``
       and ``stall_fast_40`` (stops after the fill has risen to 12),
       ``stall_long`` (8, 20 and 40 at the priming fill), ``dead_clock``,
       ``underflow``, ``stop_fill_one_counted``, ``stop_tie_underflow``
       and ``stop_tie_counted`` (a stop from a fill of one on either side
       of the first count, and in the cycle of it), ``drop_on_full`` and
       ``overrun_21`` (no stall slip at 21 cycles a sample),
       ``stall_eight_phases``. ``top`` tests ``fe_fast_stop`` (the fill
       raised to 10 to 14 entries before stops of 1, 8 and 20 samples while
       channels track), ``fe_overrun_20`` and ``fe_overrun_21`` (each also
       tells a watch that misses the drops apart), ``fe_fast_long_stop``
       (a stop that empties the FIFO, and an underflow after a fill of one),
       ``fe_full_stop`` and ``fe_full_stop_double`` (stops on a full FIFO, with one and two writes dropped after each) and ``fe_stall_track``.

   * - U7
     - A band gap that falls into the integration of a parity-marked read
       or a pending reload gives a dump that reads as a code fault only.
       The channel stays in TRACK through the front-end fault, and its
       measurements stay invalid until it next enters TRACK.
     - wrong result
     - Dumps carry a front-end fault flag beside the parity and reload
       flags, shown in bit 29 of the correlator record. A dump with a front-end
       fault takes the faulted rows (TRACK to PULL_IN) whatever code fault it
       also holds, and its parity flag still meets the persistent-parity
       rule.
     - ``loop_unit``: a front-end fault with a pending reload and with a
       parity error in TRACK, each to PULL_IN. ``lane_unit``: a bad sample
       during a pending reload. Assertions ``a_fault_leaves_track`` and
       ``a_bad_sample_kept``. ``top`` test ``parity_fe_gap``.

   * - U8
     - A reacquisition whose signal lies between two of its quarter-chip
       cells. The load can be an eighth of a chip from the signal, outside
       the pull-in range of arm spacings narrower than an eighth of a chip,
       so the channel returns to TRACK only with the wider spacings.
     - lost channel
     - A found estimate gets one more dwell on cells a sixteenth of a CM
       chip apart around its best quarter-chip cell, at the bin of the last
       round, and the load takes the middle of the strongest run of equal
       powers, since cells between the same two samples see the same
       replica. At 16 samples a chip the load then lies within one sample
       (1/16 chip) of the signal, the narrowest arm offset.
     - ``verify_unit_2``: reacquisitions with the signal midway between two quarter-chip cells, on the pilot and on CL, loaded from the fine cell next to the signal, and the assertion ``a_reacq_load_fine``. ``top`` tests ``recovery_episode``, ``recovery_episode_narrow`` (``S1`` of 1) and ``recovery_episode_wide`` (``S1`` of 15).

   * - U9
     - A CL job confirmed at a ``cl_chip`` other than 0. The confirmation
       placed its CL generator as if the job's replica began at CL chip 0, so
       every candidate was rejected.
     - wrong result
     - The job's ``cl_chip`` rides with its candidates into the confirmation
       task and its task store, and the CL start position is
       ``z(n_0)``, which adds ``c0`` and takes back one code period for code
       points of ``N/2`` or more, in the same serial reduction.
     - ``verify_unit_4``: CL jobs at ``cl_chip`` 30 and 300 chips before the end
       of the CL code. ``top`` tests ``cl_job_end_of_code`` and
       ``cl_job_code_start``.

   * - U10
     - A job whose replica code rate is above 3/4 chip a sample. From the
       first four samples in a row that each move the chip, the replica
       builder's words mix chips one CM chip early or late.
     - wrong result
     - The register block refuses such a push with SLVERR, and the
       specification limits ``code_rate`` to ``0xC0000000``. The shipped
       builds run 4 to 16 samples a chip.
     - ``host_unit``: pushes on both sides of the limit. ``top`` test
       ``random_mix_fast``.

   * - U11
     - A code word with a parity error in a tracking channel. Nothing raised
       ``EV_PARITY``, so ``ERR_STATUS`` bit 3 could never be set and the host
       saw the fault only in the correlator records.
     - hidden fault
     - Every kept dump with the parity flag raises ``EV_PARITY``, which sets
       ``ERR_STATUS`` bit 3.
     - ``loop_unit`` (the bench's event check). ``top`` tests
       ``parity_reload``, ``parity_midtrack_reload``, ``parity_fe_gap`` and
       ``parity_uncured``.

   * - U12
     - A code word that no reload rewrites. The lane reads it again within
       the margin of each reload report and asks for the next reload, each
       report moved the reload sample, and the channel stayed in TRACK with
       its dumps set aside and a reload about every 6 samples.
     - hang
     - A report while the parity check is armed keeps the first report's
       sample, so the first kept dump past its margin meets the check while
       the word is still in the window, and the channel enters ERROR with
       cause 2. A word that has left the window by then is caught by the
       reload limit (U14).
     - ``top`` tests ``parity_stuck`` (31-chip or 40-chip dumps, drawn from the seed) and
       ``parity_stuck_aligned``.

   * - U13
     - A job aborted during its capture. Its result carried a capture start
       left over from an earlier job, or from power-up, and sums and test
       flags of a search that did not run.
     - wrong result
     - An aborted job's result holds its id, channel and the aborted flag,
       and every other field is 0.
     - ``peak_unit``: aborted jobs at random points. ``top`` test
       ``acq_abort_running``.

   * - U14
     - A stuck word with 93-chip dumps (word 30). The dump after the read's
       dump begins inside the cause 2 margin and ends where the word leaves
       the window, so no kept dump past the margin holds a read, and as 93
       divides 1,023 every code period repeats this. The channel stayed in
       TRACK with a reload about every 48 samples.
     - hang
     - The engine counts successful reload reports per channel and clears
       the count only after a whole epoch of clean kept dumps. A report that
       finds ``RELOAD_LIMIT`` (8) reloads enters ERROR with cause 3, so a
       stuck word ends in ERROR at its ninth report at the latest in every
       geometry.
     - ``loop_unit`` (the count and the cause 3 entry). ``top`` tests
       ``parity_stuck_aligned`` (93-chip dumps), ``parity_stuck_long``
       (341-chip dumps) and ``parity_stuck``, each against the model.

   * - U15
     - A test that computes the sample of a successful reload report from
       the AXI trace. Reload done waited for the last words to drain into
       the code memory's hold, whose spare cycles depend on the lane's reads
       and the other readers, and for any earlier load event still waiting
       for the event ring. The report could move by several samples.
     - untestable rule
     - A successful reload raises reload done exactly 44 cycles (two
       frames) after the handshake of its last R beat, which covers the
       worst drain of 42 cycles. An assertion checks that the DMA's buffer
       is empty at that point.
     - ``host_unit`` (``code_load_and_reload``) and the ``top`` parity tests,
       with the assertions ``a_report_in_time`` and
       ``a_report_after_last_beat`` on. The second checks the delay against
       the RTL's own constant, and the tests take each report's sample from
       the read trace by the stated rule. ``parity_report_last`` and
       ``parity_report_next`` place that sample on the last sample of the
       read's dump and on the first of the next, and compare both dumps'
       reload flags with the model.

   * - U16
     - A sample-clock stop after the clock has run fast, with a nearly full
       FIFO whose entries carry missing samples. The FIFO owes more than 31
       ticks, so the 5-bit stall count wraps and the stop is filled in with
       a few bad samples, or none. Every later sample is then delivered early
       and the measurements that hold them stay valid. Only an assertion in
       simulation caught the case.
     - wrong result
     - The count saturates at 31 and the stop is lost. A lost stop is an
       underflow slip at the ``T`` of its first missing sample, after the
       entries ahead of it. If its entry has arrived by then, that entry and
       every later one are discarded before the band primes again.
     - ``fe_unit``: ``lost_stop_underflow`` and ``lost_stop_discarded``
       (three stops of 30 samples with bursts at 5 core cycles a sample
       before a fourth of 80 or 34), against the rule computed in the bench
       from the driven edge times. ``top`` tests ``fe_lost_stop`` and
       ``fe_lost_stop_empty``: slips, ``SLIPS``, ``GAP_END``, ``SAMPLES``
       and every record against the model. ``fe_unit`` cases
       ``lost_tie_tick_*`` and ``lost_tie_move_*`` place the 32nd count one
       cycle before, in and one cycle after the tick and the ending move, and
       ``top`` tests ``fe_lost_tie_early``, ``fe_lost_tie`` and
       ``fe_lost_tie_late`` do so at the tick, against the model.

   * - U17
     - A pilot confirmation or reacquisition that reads an L1C code word with
       bad parity. The task decided from the corrupted word, could confirm a
       candidate and load a channel from it, and raised nothing (seen on a
       4,096-point build).
     - wrong result
     - The verification unit checks the parity of every pilot read. A bad
       word ends the attempt, raises ``EV_PARITY`` with argument 0 at 1 and
       has the lane reload the channel's code once. After a good report the
       candidate is tested again from its first dwell. A failed report or a
       second bad word ends the task with a code fault and no load.
     - ``verify_unit_4`` (cured, failed report, still bad) and
       ``verify_unit_2`` (a bad word first read in a reacquisition's fine
       dwell, cases ``fine parity cured``, ``fine parity not cured``,
       ``fine parity reload failed``, ``E1 fine parity cured`` and
       ``E1 fine parity not cured``). ``top`` tests
       ``confirm_parity_cured``, ``confirm_parity_stuck``,
       ``reacq_parity_cured`` and ``reacq_parity_stuck``, each against the
       model. No top-level test reads a bad word in a reacquisition's fine
       dwell, and no test reads two bad words in one attempt. The top level
       cannot reach the first of these, because the fine dwell starts a
       code period as the first dwell does and, with codes of 1,023, 4,092
       and 10,230 chips, its cells read no word that the attempt's first
       round has not read, and the lane reads every word of the code once a
       period.

   * - U18
     - The dispatch's estimate store kept fields that no task reads,
       among them a whole register-file column. Synthesis dropped that
       macro, the equivalence check then had no partner for it and gave no
       verdict, and keeping every macro left dead register files in the
       layout.
     - sign-off blocker, area
     - The store holds only the 275 bits that a task reads, six register
       files in place of eight, and the setting that kept unread macros is
       gone. Lint flags a stored field that nothing reads.
     - ``make lint``, ``verify_unit_1`` to ``verify_unit_4``, the ``top``
       reacquisition and handover tests. ``make pnr-verify`` and ``make
       equiv-verify`` ran on this store and paired all 20 macros.

   * - U19
     - Tracking with no verification task running. The correlator pipes,
       the groups' decision stages and the jump engines' read stages loaded
       every cycle, about 6.3 million register toggles in 20,000 cycles of
       ``track_l1c``.
     - power, no functional fault
     - Each stage loads only with its valid bit, or while its unit is
       active, and assertions check that the held registers stay stable
       while idle. The same window then counts 120,000 toggles.
     - The held-register assertions of the verification pipes
       (``a_stage1_held`` to ``a_stage4_held``, ``a_result_held``), decision stages
       (``a_part_held``, ``a_power_held``) and jump engines
       (``a_read_held``), on in every test. No test checks the toggle
       count. It was measured with ``dv/activity/run.sh`` (verification
       notes), which no make target runs and which has no limit to fail on.

   * - U20
     - ``make synth`` on the default build. The lane's fetch address took the
       32-bit code-phase add, the chip increment and wrap, the word window
       and the fetch choice in one cycle, and missed the clock by 160 ps.
       Its slack moved with the synthesis of the rest of the block.
     - missed target
     - The carry of the code-phase add is formed in the stage before and
       registered, and the window is formed for both carry outcomes, so the
       carry only selects.
     - ``make synth`` and ``make synth-reduced`` (timing met). ``lane_unit``
       and the ``top`` tracking tests, with an assertion that the early
       carry equals the add's.

   * - U21
     - A sample clock that runs fast soon after a stop leaves a FIFO whose
       entries still owe missing samples, and a stop then ends with a
       count that the fill cannot take. At 22 core cycles a sample the
       FIFO overflows while the bad samples go out (four or five drops
       after an entry that carries 31), so the stated return of the fill
       to its value before the stop did not hold.
     - specification gap, no design change
     - The depth of a stop, its fill, the samples owed by the entries ahead
       and its count at the move that ends it, decides the outcome. At 22
       core cycles a depth up to 14 is absorbed and the fill comes back to
       it, and a deeper debt ends in overflow slips with their events, so a
       shift is never silent.
     - ``top`` tests ``fe_depth_absorbed`` (depth 14 with counts of 1 and
       13, and behind entries that still owe samples), ``fe_depth_overflow``
       (depth 15 with counts of 1 and 14) and ``fe_depth_debt`` (counts of
       30 and 31 after five refilled stops of 40): slips, ``SLIPS``,
       ``GAP_END``, the code phase of every valid measurement against the
       signal and every record against the model.

   * - U22
     - A shadow set that changes ``DUMP_CHIPS`` on a running channel
       applies at a boundary that need not be a multiple of the new length.
       The slot counted the new length from that boundary, so an L1C channel
       moved from 33 to 99 chips at chip 66 dumped at chip 66 of every later
       epoch, and an E1 channel went to ERROR with cause 4.
     - wrong result
     - At a set that changes the length the slot restarts its dump count
       from the chip index modulo the new length, so the next integration
       ends at the next multiple of it.
     - ``top`` test ``dump_length_change`` (c12, seed 431): L1C and E1
       channels in both lanes, lengths raised and cut at boundaries that are
       and are not multiples of the new length, every record against the
       model and every dump end against the signal's code phase.
       ``dump_length_e1`` (c12, seed 434): E1 channels of both lanes moved
       from 33 to 99 chips at chip 66 of a 99-chip code stay in TRACK.
       ``lane_unit``: length changes on L1C, E1 and L2C slots, one across a
       frame end, and state loads pending across a change.

   * - U23
     - Bit 27 of a measurement came from the applied slip status, which
       holds from the apply of the slip update to the apply of the next
       update. Every snapshot in that span reported the slip, and none did
       when both updates applied between two snapshots. ``discontinuous``
       took the same level on every sample, so a snapshot cleared it only
       until the next sample.
     - wrong result
     - A per-slot slip mark is set by the apply of an update with the slip
       bit and is reported and cleared by the snapshot, and the same apply
       sets ``discontinuous``.
     - ``top`` tests ``slip_mark`` (r1k, seed 432: three snapshots between
       the slip update and the next) and ``slip_mark_short`` (c12, seed
       433: both updates between two snapshots), bits 25 and 27 of every
       measurement against the slip's apply sample, and
       ``track_slip_marks`` (r1k, seed 59: a slip in every dump).
       ``lane_unit``: snapshots before, at and after slip applies.

   * - U24
     - A job whose dwell is below about ``N/20`` samples was accepted. In
       the fill case its first sample writes ``ceil(S / 2^32)`` points, one
       a cycle, and a 22-cycle frame holds 21 writes before the next sample
       is mixed. At 2,048 points and an 85-sample dwell the capture
       overran its frame and the result was wrong.
     - wrong result
     - A push whose step ``S`` is above ``21 * 2^32`` is refused with
       SLVERR, a dwell of at least ``ceil(N / 21)`` samples.
     - ``top`` test ``acq_step_limit`` (c12 seed 411, r1k seed 412): L1C
       and E1C jobs at the shortest dwell against the model, pushes one
       sample shorter and one step above the limit refused.
       ``host_unit``: ``job_step_limit``. Proof ``jobq``.

   * - U25
     - A set applies two cycles after the lane's boundary pulse, and the
       loop engine read the applied set when it ran a dump's program. The
       dump that ends at the apply boundary ran under the old set or the
       new one by lane, slot and the engine's queue, so its posted rates
       and its epoch and E1 length checks could not be predicted.
     - wrong result
     - The register block keeps the loop fields of the replaced set until
       the loop engine has taken the boundary's dump, and every dump's
       program runs under the set in force during its integration.
     - ``top`` test ``commit_loop_set`` (c12, seeds 401 to 403: profile and
       spacings committed on both lanes, at lone and shared boundaries),
       ``dump_length_e1`` and ``e1_bad_config``. ``loop_unit``:
       ``test_set_apply`` with an idle and a busy engine. ``host_unit``:
       ``prior_sets``.

   * - U26
     - The core and sample clocks were declared asynchronous, so nothing
       bounded the gray pointer bits or the FIFO storage read between
       them. The pointer-crossing latencies of the specification rest on
       both, and no step timed them.
     - timing exception without a bound
     - Every path between the core and sample clocks of the front-end port
       has a maximum delay of one core period, with hold cut, and the
       corner checks report the pointer and storage paths and fail on a
       missing or negative one. The whole-block synthesis bounds the
       write pointer and the storage read only, and the read pointer is
       among the known issues of the README.
     - ``make pnr-fe`` (``syn/pnr/check.py`` reads the crossing section at
       WC and BC) and ``make synth`` (``crossing.rpt``).

   * - U27
     - A set committed on an IDLE channel applies at once, and "IDLE" was
       not fixed by sample. A set with a new ``DUMP_CHIPS`` stamped in the
       sample before a start's apply sample made the lane refuse the
       start, one stamped at that sample waited for the first boundary, and
       one that applied while the loop engine still showed IDLE left the
       dump count on the old length. A set frozen before a stop applied
       when the stop was served, which the channel window did not say. A
       ``DUMP_CHIPS`` that does not divide an L1C code was counted on across
       the epoch, as stated for E1 only.
     - wrong result on inputs the specification did not rule out
     - The channel window allows a commit on an IDLE channel up to two
       samples before the start's apply sample and forbids one from the
       sample before it until ``STATE`` has left IDLE, and a set of a
       channel that verification can load is committed before the job or
       the handover. A frozen set applies when the loop engine serves a
       stop. A length that does not divide the code is counted on across
       the epoch on every signal. A set on a running channel keeps the
       signal, band, ``CODE_LEN`` and code registers. The block checks
       none of these host rules.
     - ``top`` tests ``commit_before_load`` (c12, seed 458: stamps from
       before the start command to two samples before its apply sample, on
       both lanes), ``commit_stop_idle`` (c12, seed 456) and
       ``dump_length_odd`` (c12, seed 455), every record against the model.
       ``commit_near_load`` (c12, seed 457) drives the forbidden stamps and
       fails as a known issue.

   * - U28
     - A set that applies at once (a commit while ``STATE`` reads IDLE, or
       a frozen set at a served stop) lands in any cycle while the lane
       still runs the stopping channel. Landing after the recount had read
       ``DUMP_CHIPS`` in a dumping pass, it reached the next pass without a
       recount, and the lane's recount assertion failed on that legal input.
     - assertion failure on legal input, records not affected
     - Each slot counts under the length that its last recount read, or
       that its load was computed for, so the count and its length change
       together at a recount whenever the set lands. The lane checks that
       every running count is below its length and that the boundary pulse
       leaves three cycles after the NCO stage, and the register block
       checks that a set due at a boundary is in force two cycles after the
       pulse.
     - ``top`` tests ``commit_idle_stopping`` (c12, seed 459) and
       ``commit_stop_in_dump`` (c12, seed 460), each with a restart under
       the new set, every record against the model. ``lane_unit``.

   * - U29
     - A set committed on an IDLE channel between a start and its apply
       sample applies at once, but the lane had prepared the pending load
       under the set before. The jump control decided at the update's
       arrival whether the load needs L2C jumps and ran them with the old
       taps, initial states and lengths, and the prefetch kept words fetched
       under the old ``CODE_LEN`` and ``SEC_LEN``. An L1C start turned L2C
       was refused as late, and an L2C start given another satellite's code
       ran the old code.
     - wrong result on legal input
     - The register block flags a channel in the first cycle of a set that
       changes the signal, ``CODE_LEN``, ``SEC_LEN`` or a code register. On
       a slot with a pending load the lane fetches the load's words again
       and decides and requests its jumps again under the new set, in a new
       generation. The channel window states the lead such a set needs (10
       samples on L1C and E1, the load lead, and 100 on L2C, from the jump
       engine's worst case) and that a later one gives the new set or
       ``EV_LOAD_LATE``.
     - ``top`` tests ``commit_start_to_l2c`` and ``commit_start_l2c_code``
       (c12, seed 1), ``commit_start_code_len``, ``commit_start_sec_len``,
       ``commit_start_from_l2c`` and ``commit_start_same_code`` (c12, seeds
       461 to 464), every record against the model, and
       ``commit_start_to_l2c_cold`` (c12, seed 2), a late L2C set refused.
       ``lane_unit``: code changes on pending loads, every slot of a lane
       at the L2C lead with held and with new tap words, and a late change
       refused. ``host_unit``: the code-change flag on every field and every
       kind of apply.

   * - G1
     - An E1C dwell holds two code periods over ``N`` points, but the
       candidate's code point is converted with the pilot's
       ``CODE_LEN / N``. At 65,536 points and a true phase of 1,000 chips
       the conversion gives 2,546 chips, so every confirmation away from
       lag 0 rejects.
     - wrong result, missed target
     - A code point ``p`` of an E1C job converts as ``(p D / N) mod
       CODE_LEN`` with ``D = 2 CODE_LEN``, in the verification unit (formed
       as ``(2p mod N) CODE_LEN``) and for the host.
     - ``top`` test ``e1_acq_lags`` (r4k, seed 201): peaks near lag 0, near
       ``N/4``, at ``N/2 - 1`` and split across 0 and ``N/2 - 1``, each
       confirmed and loaded to TRACK, with the result, the best cell and
       the load chip compared with the model and the signal.
       ``verify_unit_1``: E1C confirmations at points 3, ``N/4`` and
       ``N/2 - 1`` and the wrap of point ``N/2 + 3``. Mutant M39.

   * - G2
     - An E1 and an L1C channel in REACQ share one dwell setting, so E1
       dwells straddle secondary-code flips or L1C dwells straddle their
       10 ms epoch. The E1 replica's mean square of 5/2 makes noise pass
       the L1C threshold 2.5 times as often, so 2-of-3 detections on noise
       come 69 % of the time.
     - missed target, wrong result
     - Reacquisition dwells are one period of the channel's own code
       (``REACQ_DWELL_E1`` for E1) and start on its epochs. E1 cell powers
       are compared with ``2t + floor(t/2)``, in confirmations and
       reacquisitions.
     - ``top`` tests ``e1_reacq_pair`` (r1k, seed 307: an L1C and an E1
       channel in REACQ together after a blockage longer than the coast
       window, both back in TRACK, dwell starts on each channel's epochs and
       every record equal to the model's) and ``e1_reacq_noise`` (seed 308:
       20 noise-only E1 tasks, false loads counted against the stated
       rate). ``verify_unit_3``: the two signals in
       REACQ together, the scaled threshold on noise.

   * - G3
     - The E1 signal subtracts the pilot from the data component. A PLL on
       E1C under the L1C polarity rule reports the carrier half a cycle
       off at either lock point and inverts the E1B symbols.
     - wrong result
     - The E1C replica carries the minus sign of the signal definition,
       and at the inverted lock polarity the lane inverts the E1B replica
       as well as the pilot, with the snapshot's half-cycle correction.
     - ``top`` test ``e1_sync`` (r1k, seed 304: both polarities, carrier
       phase modulo one cycle and E1B symbol signs against the signal). ``lane_unit``: E1
       levels from the signal formulas at both polarities. Mutant M37.

   * - G4
     - One half-bin register must hold 50 Hz for L1C and 62.5 Hz for E1C.
       With an L1C and an E1C half-bin job queued back to back, a
       confirmation reads the register at a moment the host cannot see.
       One C/N0 offset also misreports E1 at 4 ms dumps by 4 dB.
     - wrong result, minor
     - The job's half-bin offset is fixed at its push (``HALF_BIN_WORD``
       or ``HALF_BIN_E1``) and goes with it to its capture, confirmation
       and re-runs. E1 channels take their C/N0 offset from
       ``CN0_OFFSET_E1``.
     - ``top`` test ``e1_half_bin_queue`` (r4k, seed 208), with register
       writes between the pushes, and ``e1_track`` (l10k, seed 303), the
       C/N0 of an L1C and an E1 channel at one signal level against the
       signal. ``loop_unit``: C/N0 of an E1 and an L1C channel on the same
       dumps.

   * - G5
     - Restricting CL jobs to lags below ``N/2`` drops lag ``N/2``, a full
       overlap for CL, so one CL position becomes unfindable on the
       1,024-point build.
     - minor
     - The lag restriction and the ``N/2`` wrap apply to E1C jobs only.
     - The CL window tests ``acq_cl_window`` and ``cl-window-full`` pass
       unchanged. ``peak_unit``: CL jobs beside E1C jobs.
