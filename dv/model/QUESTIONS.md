# Open questions on the specification

Each question below is one the model had to answer for itself. The reading we
picked is given with it, and the model follows that reading until the
specification says otherwise.

## Acquisition

3. **Window removal when the new point is not larger.** "It removes all of
   them and is inserted when it is strictly greater" is read as: the entries
   are removed only when the new point is inserted. Otherwise the new point is
   dropped and the list is unchanged.
4. **Replica chip wrap.** The replica code NCO wraps at `CODE_LEN` chips for the
   pilot and at `2 * CODE_LEN` composite chips for CM and CL, as in the lanes.
5. **Short cycles of the acquisition LFSRs.** CM uses `CODE_LEN` as its short
   cycle and CL uses `CL_LEN`, and both start from their initial states at
   replica chip 0.
7. **Flags byte of `EV_ACQ_RESULT`.** Beat 0 bits 39:32 are taken as zero.
8. **Pilot search at 4 samples per point.** With `FFT_POINTS` = 1,024 and a
   4,092-sample dwell, every point sums one whole BOC(1,1) chip, which is zero.
   Only the BOC(6,1) chips and misaligned chips remain, so the L1C pilot
   search is run on the 4,096-point build only.

## Registers

9. **Channel offsets 0x24 to 0x2C.** The shadow set is said to span 0x00 to
   0x2C but only 0x00 to 0x20 are listed. The model treats 0x24, 0x28 and 0x2C
   as unmapped (SLVERR).
10. **Reads of write-only registers.** `JOB_PUSH`, `JOB_CTRL` and `CMD` are read
    as 0 with OKAY.
11. **Front-end counters of a disabled band.** Whether a disabled band counts
    its bad samples in `GAPS` is not stated. The model checks only `SAMPLES`,
    `SATURATED` and `SLIPS` for a disabled band.
12. **Unit windows.** The loop-engine and verification windows are not yet
    checked for SLVERR. The DMA window is checked for its reset values and
    for SLVERR at 0x374 to 0x3FC.
13. **Read-back of the job staging words.** `JOB_W0..7` are read back as
    written, all 32 bits.

14. **`LOAD_ADDR_LO` bits 2:0.** "Ignored" is read as either stored or read
    as 0, so the model does not check those bits.
15. **Down flag at enable.** A band whose sample domain was never reset is
    taken as never down. The specification does not say whether a disabled
    band, or one just enabled, may report `down`.

## Code images

16. **Secondary word bit order.** Image word `P + v` is taken to hold
    secondary bit `64 v + b` in bit `b`, so "pilot half high" holds bits
    `64 v + 32 .. 64 v + 63`.

## Tracking

17. **CL chip index in a lane.** The CL chip of composite chip `c` in epoch
    `e` is taken as CL chip `(e * CODE_LEN + (c - 1) / 2) mod CL_LEN`.
18. **Phase fields a start command leaves open.** The start registers give no
    carrier cycle count, secondary index or status bits. The model starts the
    carrier cycles and the secondary index at 0 with sync and polarity clear.
19. **Snapshot on the sample of an update.** The snapshot is taken after the
    update for that sample is applied, as the frame schedule orders them
    (update in cycle `s+1`, snapshot record in `s+2`).
20. **Loop state at a start command.** Besides what Loop filters states, the
    model clears the C/N0 sums and count, the lock counter and the previous
    prompt (so the first FLL value is 0).
21. **`last dump good` before the first dump after a load.** Taken as not
    good. It only matters for a channel in TRACK, which has always dumped.
22. **Word or wide result of `M_29(c, c)`.** Either reading gives the same PLI
    because of the clamp at 32,767, so the model uses the wide result.
23. **C/N0 outside PULL_IN and TRACK.** Whether good dumps in COAST, REACQ
    and LOST add to the C/N0 window is not stated. The model adds them in
    every state.
26. **Carrier cycles of a confirmation load.** The carrier phase `F_s e` is a
    signed 64-bit product of the signed rate and `e`, so the cycle count is
    its bits 63:32 taken as signed. The model takes `F_s` as signed.
27. **Lock counter on the return from COAST.** The counter that counted
    returns in COAST restarts at 0 with the change to PULL_IN, so a returning
    channel needs `RETURN_DUMPS` returns and then `LOCK_DUMPS` passing dumps
    before `EV_TRACK`.
28. **Filter state across a loss episode.** The integrators keep the values
    of the last dump that posted rates, and PULL_IN after a return continues
    from them. The C/N0 window also runs on through COAST.
29. **Dump order when the sequencer is free.** The model orders the dumps of
    one sample by lane, then slot, as Dump order sums it up. The block starts
    a lane-1 slot-0 dump that reaches its FIFO head before the lane-0 dumps
    of the same sample that sit in higher slots. Which of the two the
    specification means decides the order of correlator records.
42. **Read of a stuck word after a reload report.** The lane reads a held
    word with a parity error again "after `i_reload_done`", in the slot's
    next pass. A slot whose pass of the report's sample `T` comes after the
    report's cycle could read it in sample `T`. The model reads it in sample
    `T + 1`, so sample `T` carries the reload flag and the read only the
    parity flag. The tests take `T` as the sample of the last R beat's
    handshake plus 2 (DMA, Report timing), so only the lane's side of this
    doubt is left.
43. **Reload report and an epoch's last dump in the same sample.** When a
    successful report has the sample `T` of a kept dump that ends an epoch,
    the order of the two decides whether the report's dirty flag counts for
    the epoch that ends or for the next one. That dump carries the reload
    flag either way, so only the next epoch's clearing of the count depends
    on it. The model serves the report after the dumps of its sample, so the
    next epoch is dirty.

## Recovery

30. **Bump-jump on the dump that enters TRACK.** The counters are 0 after every
    state change. The model clears them on the dump that moves PULL_IN to TRACK
    and takes no step there, so the first dump counted is the next TRACK dump.
31. **Serve order of a reacquisition load.** The specification does not fix
    whether the load of a reacquisition task is served before or after the
    lane dump of the sample that follows its last dwell. The model serves it
    after that dump, which is then processed in REACQ.
32. **Sample of a reacquisition estimate.** The loop engine's text names
    ``dump sample + 1`` as the estimate's sample, and the verification text
    takes ``T_e`` as the dump's last sample and states the phases from
    ``B = T_e + 1``. Both together would state them two samples after the
    dump. The model takes the estimate's sample as ``dump sample + 1`` and
    states every phase from it with ``e = T - T_e``.
33. **Dump flags after a parity error.** The model flags the reload from the
    sample after the read up to the report's `T`, taken from the read trace,
    in every parity test of the tracking lanes. The bad copy of the word
    stays in the window until it is read again, which the model places in
    sample `T + 1` as for a stuck word (question 42), so the good word is
    first used in sample `T + 2`. Every sample before that whose arms use a
    chip of the bad copy reads the chip as zero and sets the parity flag. A
    report whose cycle comes before the slot's pass of `T` could let the
    design use the good word from `T + 1`, so the boundary tests place the
    report late in its frame. Which chips the design zeroes is not checked,
    because the accumulators of a flagged dump are not compared, apart from
    `parity_uncured`, whose flagged dumps use no chip of a bad word.
34. **Sample of a failed reload.** The model enters ERROR after the dumps of
    the sample of ``EV_RELOAD_FAIL``, which is the report's `T`.

## L2C

35. **CL history after a load or a step.** "Until the first CL chip boundary"
    is read as: until the prompt chip index of the channel next moves to an
    even value. Until then a lagging pilot arm that needs the CL chip before
    the current one reads zero.
36. **Bump-jump on the dump that reaches TRACK.** The dump that moves a channel
    from PULL_IN to TRACK clears the counters and does not update them, so
    the first counted dump is the next one.
37. **Noise level of CM and CL cells.** The Decision section states that
    `P_k / (225 E)` has a mean of 1 for noise alone. The CM and CL replicas
    are zero on half of the composite chips while `E` counts every sample,
    so for those cells the noise mean is 1/2 and a fully aligned cell sees
    half the ratio of a full-code replica. With the CL stage placing every
    cell at the CM stage's strongest offset, a signal a quarter of a
    composite chip from that offset at 56 dB-Hz and 2,046-sample dwells was
    seen below `t` = 6, so the paired scenarios run L2 at 60 dB-Hz.
38. **Code-fault dump at a recovery limit.** A code-fault dump adds one to
    `n` but "changes no state". The model lets such a dump count and leaves
    the step that `n` reaches to the next dump that is not a code fault.
39. **Time of the end-of-handover report.** The report comes with the task's
    last event, which no record dates. The model takes it one sample after the
    task's last dwell, and a handover load two samples after it.

## Front end

39. **Synchronizer latencies.** The overflow count of a fast sample clock
    depends on how late the write side sees the read pointer and the read
    side sees a drop, and the first is not stated. The model takes 44 core
    cycles (two sample clocks) for the read pointer and 25 for a drop, and the
    top-level test allows one slip either way.
40. **Enable to first write.** "Two sample-clock cycles after its enable is
    set" is read as: the first rising edge after the `CTRL` write writes
    nothing and the second writes the first entry.
41. **First bad sample of a band going down.** The read side drops the
    entries still in the FIFO when the write side goes down, and the
    specification does not give the `T` of the first bad sample. The tests take
    the `T` of `EV_FE_DOWN` as that sample, and the first good sample after the
    band primes again is at its true `T`.

## Code parity

43. **Code-fault sample of a word read in the first dwell.** "When that
    attempt had run no dwell" is read as: the bad word returned before the
    attempt's `T_0`. A word read while the first dwell runs gives the
    attempt's `T_0`.
44. **Sample of a verification read.** The sample of a verification
    `EV_PARITY` depends on when the word returns, so the model takes it from
    the design and checks that it lies in its attempt. That is from the end
    of the capture (a confirmation) or `B` (a reacquisition), or from the
    reload report for a second attempt, up to the first sample at which a cell
    uses a chip of the word, and before `T_0` for a start word. The first
    attempt's `T_0` is not reported, so its window allows one missed start.
45. **Reload report of a verification read.** A successful reload raises no
    event, so the tests take its report from the last beat of the reload's
    read burst, with the one-sample doubt of question 42. The reload flag of
    the lane's dumps and the earliest `T_0` of the second attempt are taken
    from that sample.

## Closed

* Set of the dump at a commit boundary: the channel window now states that
  the loop engine runs a dump's program under the set in force during its
  integration, so the dump at that boundary takes the old profile, lengths,
  C/N0 offset and signal for its handover requests, and the integration
  after it the new set.
* Retry of a failed handover: the loop engine now retries every
  `HANDOVER_RETRY` dumps of the paired channel from the end report.
* Dumps dropped while a load is pending: dumps are now dropped while a load is
  posted in PULL_IN, TRACK and COAST, and after the applied report until a dump
  of the apply sample or later.

* CL jobs at 56 dB-Hz on 1,024 points: the acquisition notes (CL jobs on a
  coarse grid) give the cause, point boundaries that split the two-sample CL
  pulses, and the dwell rule for such jobs. The model and the design agree.

* Grid step wider than 32 bits: the job descriptor now carries `step[39:32]`
  in word 5, so the 4,096-point tests use the 4,092-sample dwell.
* Spectrum order in the inverse pass: the specification now states the
  spectra by frequency and their digit-reversed positions.
* Job code rate for CM and CL: the replica text states that the composite
  chip index advances at `code_rate`.
