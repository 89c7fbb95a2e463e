# Open questions on the specification

Each question below is one the model had to answer for itself. The reading we
picked is given with it, and the model follows that reading until the
specification says otherwise.

## Acquisition

1. **Grid step wider than 32 bits.** `S = ceil(N * 2^32 / L)` does not fit the
   32-bit `step` word when `N >= L` (for example `N` = 4,096 and `L` = 4,092).
   The model takes the exact `S` from `N` and `L`. With the low 32 bits in the
   word the block finds nothing on the 4,096-point build, so the top-level
   tests use a dwell of `N + 1` samples there. The job word needs an integer
   part, or the rule needs the bound `L > N`.
2. **Spectrum order in the inverse pass.** `Z[k] = conj(X[(k + m) mod N]) R[k]`
   is read with `k` and `k + m` as frequencies, so both spectra are taken from
   their digit-reversed positions. Reading them as buffer positions does not
   give a correlation. The text should say "frequency `k`".
3. **Window removal when the new point is not larger.** "It removes all of
   them and is inserted when it is strictly greater" is read as: the entries
   are removed only when the new point is inserted. Otherwise the new point is
   dropped and the list is unchanged.
4. **Replica chip wrap.** The replica code NCO wraps at `CODE_LEN` chips for the
   pilot and at `2 * CODE_LEN` composite chips for CM and CL, as in the lanes.
5. **Short cycles of the acquisition LFSRs.** CM uses `CODE_LEN` as its short
   cycle and CL uses `CL_LEN`, and both start from their initial states at
   replica chip 0.
6. **Job code rate for CM and CL.** `code_rate` is read as composite chips per
   sample, so a CM search at 4 samples per CM chip uses `2^31`.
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

## Lanes

17. **CL chip index in a lane.** The CL chip of composite chip `c` in epoch
    `e` is taken as CL chip `(e * CODE_LEN + (c - 1) / 2) mod CL_LEN`.
