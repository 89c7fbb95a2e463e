Acquisition
-----------

A job searches one satellite over ``B`` Doppler bins. The host writes the
nine-word job descriptor and pushes it into the eight-entry job queue. The
FFT engine takes jobs in order. A job captures one dwell (or reuses the
previous capture), builds and transforms the replica, transforms the capture,
runs one inverse transform per bin and streams each bin's last pass into the
peak search, which writes one ``EV_ACQ_RESULT`` event.

Job descriptor
~~~~~~~~~~~~~~

====  ========  ================  =============================================
Word  Bits      Field             Meaning
====  ========  ================  =============================================
0     7:0       ``id``            returned in the result
0     12:8      ``channel``       code source, and the target of confirmation
0     13        ``band``          0 L1, 1 L2
0     15:14     ``signal``        0 L1C pilot, 1 CM, 2 CL, 3 E1C
0     16        ``half_bin``      add the half-bin offset to the carrier
0     17        ``reuse``         skip the capture, search the previous one
0     18        ``confirm``       pass the candidates to verification
0     21:19     ``cap_shift``     capture scaling shift, 0..7
1     31:0      ``carr_word``     centre frequency, signed, cycles/sample x 2^32
2     31:0      ``code_rate``     replica chips/sample x 2^32
3     31:0      ``dwell``         samples in the dwell, ``L``
4     31:0      ``step``          grid step ``S`` bits 31:0, points/sample x 2^32
5     8:0       ``bin_count``     ``B``, 1..161
5     23:16     ``bin_first``     signed first bin ``m0``
5     31:24     ``step``          grid step ``S`` bits 39:32
6     15:0      ``thr_floor``     unsigned Q8.8
6     31:16     ``thr_second``    unsigned Q8.8
7     15:0      ``window``        exclusion window ``W`` in points
7     19:16     ``confirm_m``     M of M-of-N
7     23:20     ``confirm_n``     N of M-of-N
7     31:24     ``confirm_thr``   confirmation threshold, Q4.4
8     19:0      ``cl_chip``       first CL chip of the replica (CL jobs only)
====  ========  ================  =============================================

Half-bin offset. The job's ``H`` is fixed at its push. When ``half_bin`` is
set, ``H`` is ``HALF_BIN_E1`` for an E1C job and ``HALF_BIN_WORD`` for the
other signals. When it is clear, ``H`` is 0. ``H`` goes with the job to its
capture, to its confirmation and to every re-run of that confirmation, so a
register write after the push changes none of them.

A push of an E1C job on the L2 band is refused with SLVERR, and nothing is
queued.

The host must program ``S = ceil(N * 2^32 / L)``, where ``N`` is
``FFT_POINTS``. The block does not divide. ``S`` must not exceed
``21 * 2^32``, which is a dwell of at least ``ceil(N / 21)`` samples
(3,121 at 65,536 points), and a push with a larger ``S`` is refused.
Bins are ``m = m0 .. m0+B-1``.
The replica's code rate must not exceed 3/4 chip per sample (``code_rate``
at most ``0xC0000000``), and a push of a faster job is refused. The shipped
builds run 4 to 16 samples per chip.

Capture
~~~~~~~

The dwell starts on the first tick after the capture unit is started and
covers ``L`` consecutive samples ``n = 0 .. L-1`` of the selected band. The
``T`` of sample 0 is reported as the capture start.

Mixing. The mixer phase is ``phi_0 = 0`` and ``phi_{n+1} = phi_n + f`` modulo
2^32, where ``f`` is ``carr_word`` plus the job's half-bin offset ``H``.
With ``k = phi_n[31:27]`` the carrier table gives
``c = round(15 cos(2 pi (k + 0.5) / 32))`` and
``s = round(15 sin(2 pi (k + 0.5) / 32))`` (rounding half away from zero).
The mixed sample is ``(I c + Q s) + j (Q c - I s)``.

Grid. Sample ``n`` occupies positions ``[n S, (n+1) S)`` in units of
2^-32 points.

* When ``N <= L`` every sample is added into point
  ``floor(n S / 2^32)``. The ceiling rule for ``S`` guarantees that every
  point receives at least one sample and that sample ``L-1`` lands in point
  ``N-1``.
* When ``N > L`` sample ``n`` fills every point ``p`` whose start
  ``p * 2^32`` lies in ``[n S, (n+1) S)``, and the last sample also fills
  every point up to ``N-1``. A filled point takes the sample's mixed value.

The point word is ``sat8(round(sum / 2^cap_shift))`` for I and Q, where
rounding adds ``2^(cap_shift-1)`` before an arithmetic shift right (nothing
when ``cap_shift`` is 0) and ``sat8`` clamps to -128..127. A point word is
16 bits, I in 15:8 and Q in 7:0.

Replica
~~~~~~~

The replica runs the same grid over ``L`` replica samples, with code phase 0
at sample 0, code NCO ``(chip, frac)`` advanced by ``code_rate`` after each
sample, and no carrier. Its value per sample is:

* L1C pilot: the pilot chip of the job's channel (code bit 0 is +1, 1 is -1)
  times the subcarrier sign. The subcarrier is BOC(6,1) when the chip index
  modulo 33 is set in ``TMBOC_MASK``, else BOC(1,1). BOC(1,1) is +1 while
  ``frac < 2^31`` and -1 after. BOC(6,1) is +1 when
  ``floor(frac[31:16] * 12 / 2^16)`` is even, else -1.
* CM: composite chip index ``c`` advances at ``code_rate``. Even ``c`` is
  CM chip ``c/2`` (+1 or -1), odd ``c`` is 0.
* CL: even ``c`` is 0, odd ``c`` is CL chip ``(c-1)/2``.
* E1C: the pilot chip of the job's channel times the BOC(1,1) sign, as for
  the L1C pilot but with no BOC(6,1) chip whatever ``TMBOC_MASK`` holds. Only
  the samples whose chip count ``floor(n code_rate / 2^32)`` is below
  ``CODE_LEN`` carry it, which is the first code period of the dwell. Every
  later sample is 0.

The replica point word uses the full range of the word. With
``u = ceil(L / N)``, which bounds the number of replica samples in a point,
the scale is ``rs = 7 - b(u)`` (``b`` is the bit length, as under Block
scaling). The word is ``floor(sum * 2^rs)`` in the accumulate case and the
filled value times ``2^rs`` in the fill case, with Q = 0. A dwell of 128 or
more samples per point gives a negative ``rs``, so the sum is shifted right
and rounded down. When ``S`` follows the ceiling rule, ``|sum| <= u < 2^b(u)``
and the word lies in -128..127 for every dwell, so it is never clamped. The
replica still starts with block exponent 0, so the powers of a result carry a
factor of ``4^rs``, which cancels in the ratio tests.

CL segment. A CL job does not search the whole CL code. Its replica starts
at CL chip ``c0 = cl_chip``, placed by jump-ahead from ``CL_INIT``. The
``j``-th odd composite chip since sample 0 (``j`` from 0) carries CL position
``(c0 + j) mod CL_LEN``, so the generator is reloaded only at its short cycle
and runs on through the composite wrap. Only the replica samples
``n < floor(L/2)`` carry the code, and the later samples are 0. The host
sets ``L`` to about one CM period of samples (20 ms), so the segment covers
``D/2`` CL chips, where ``D = L code_rate / 2^33`` is the number of CL chips
in the dwell (10,230 for 20 ms). When a point is about one CL chip wide,
``L`` must be a whole multiple of ``N``, because otherwise the gain of a CL
job changes across its window. ``c0`` must be below ``CL_LEN``.

The zeros make the correlation linear for lags ``tau`` from 0 to ``N/2``.
A peak at lag ``tau`` in that range puts the CL chip at the capture start at
``c0 - tau D / N`` (modulo ``CL_LEN``). A job therefore covers the
capture-start positions from ``c0 - D/2`` to ``c0``, and a host that wants
positions from ``a`` to ``a + D/2`` sets ``c0 = a + D/2``. The peak search
does not restrict the lags of a CL job. A peak at ``tau`` above ``N/2``
(code points from 1 to ``N/2 - 1``) overlaps the segment only in part and
must be discarded by the host.

E1C jobs. An E1C job searches the E1C pilot of an E1 channel. The host sets
the dwell to two E1C code periods (8 ms, 130,944 samples at 16.368 MHz with
4,092-chip codes), so the dwell holds ``D = 2 CODE_LEN`` chips. The replica
carries the first period and is 0 over the second. The correlation is then
linear for lags ``tau`` from 0 to ``N/2 - 1``, and each of these lags
correlates one whole code period of the capture with the replica, so a
secondary-code flip anywhere in the capture costs nothing. A lag of ``N/2``
or more overlaps the replica only in part, and the lag ``tau + N/2``
repeats the full peak at ``tau`` whenever the secondary chips in the
capture agree. The peak search therefore takes only the lags below
``N/2`` of an E1C job (see Peak search).

The result reports the code point ``p = (N - tau) mod N`` as for every
job. For an E1C candidate the code phase at the capture start is

``(p D / N) mod CODE_LEN`` chips,

which is exact because ``N`` is a power of two. The host and the
verification unit use this conversion, never the pilot's ``p CODE_LEN / N``.
For example, on 65,536 points with 4,092-chip codes the code point 65,000
gives ``65,000 x 8,184 / 65,536 = 8,117.07`` and the code phase 4,025.07
chips.

Bins of an 8 ms dwell are 125 Hz apart, and ``HALF_BIN_E1`` holds the
half-bin offset of 62.5 Hz. The BOC(1,1) correlation peak is narrow, so
an E1C job needs a fine grid (see E1C grid in the acquisition notes). The
default build has 8 points per chip with 4,092-chip codes, and the
16,384-point build has 8 with 1,023-chip codes.

Programmable LFSR. A generator has a 32-bit state, a 32-bit tap word, an
initial state and a short-cycle length ``K``. Its chip is ``state[0]``.
A step is ``state = (state >> 1) ^ (state[0] ? taps : 0)``. After ``K``
steps from the initial state the state is reloaded with the initial state.

FFT arithmetic
~~~~~~~~~~~~~~

Words are 8-bit I and Q. A buffer carries one block exponent ``E``; the
value of a word is ``word * 2^E``. The capture and the replica start with
``E = 0``.

Twiddles. For ``e`` in 0..65535, ``W(e) = exp(-j 2 pi e / 65536)`` is formed
from two 256-entry tables ``C[a] = round(16384 exp(-j 2 pi a / 256))`` and
``F[b] = round(16384 exp(-j 2 pi b / 65536))`` (each component rounded half
away from zero) with ``e = 256 a + b``:
``W = ((C F) + 8192) >>> 14`` per component. For a size-``N`` transform
``W_N^k = W(k * 65536 / N)``.

Passes. The transform is decimation in frequency with natural-order input.
With ``n = log2 N``, an odd ``n`` starts with one radix-2 pass, and every
other pass is radix 4. A radix-2 pass on the whole block computes, for
``k < N/2``, ``y[k] = a + b`` and ``y[k + N/2] = (a - b) W_N^k`` with
``a = x[k]``, ``b = x[k + N/2]``. A radix-4 pass on blocks of size ``L``
computes, for each block base and ``k < L/4``, with ``a_i = x[base + k + i L/4]``:

* ``y[base + k] = a0 + a1 + a2 + a3``
* ``y[base + k + L/4] = (a0 - j a1 - a2 + j a3) W_L^k``
* ``y[base + k + L/2] = (a0 - a1 + a2 - a3) W_L^(2k)``
* ``y[base + k + 3L/4] = (a0 + j a1 - a2 - j a3) W_L^(3k)``

Rounding. Every output, twiddled or not (an untwiddled output uses
``W = 16384``), is formed per component from the exact product ``p = v W``,
where ``v`` is the exact butterfly sum, as ``sat8(rne(p / 2^(14+sh)))``.
``rne`` rounds to the nearest integer and a tie to the even one, which is
``(p + 2^(13+sh) - 1 + p[14+sh]) >>> (14+sh)`` with ``p[i]`` bit ``i`` of
``p`` in two's complement. ``sat8`` clamps to -128..127.

Block scaling. Before a pass, let ``M`` be the largest of ``|I| + |Q|``
over every word of its input buffer and ``b`` the bit length of ``M``
(``b(0) = 0``, ``b(255) = 8``, ``b(256) = 9``). The pass shift is
``sh = max(0, b + g - 7)`` with ``g = 2`` for radix 4 and ``g = 1`` for
radix 2, and the output exponent is ``E + sh``.

This rule cannot saturate. An input word adds at most
``(|I| + |Q|) max(|W_re|, |W_im|)`` to a component of ``v W``, and no
twiddle component exceeds 16384, so a radix-4 output component is at most
``4 M / 2^sh``, which is 124, 126 and 127 for ``b`` up to 5, 6 and 7. For
``b`` of 8 or 9 each input component is at most 128 in magnitude, so an
input word is below 182 in magnitude and the output component below 91. A
radix-2 pass has half the growth and one bit less headroom, with the same
bounds.

Inverse per bin. For bin ``m`` the first pass reads
``Z[k] = conj(X[(k + m) mod N]) R[k]`` exactly (17-bit components) in place
of ``x[k]``. Here ``X[f]`` and ``R[f]`` are the spectra by frequency ``f``,
which the forward transforms leave at the digit-reversed position of ``f``,
so the index ``(k + m) mod N`` is formed in natural order and then read at
its digit-reversed position. The shift of this pass comes from the energies
of the two buffers. Let ``PX`` be the sum of ``I^2 + Q^2`` over the ``N``
words of the X buffer, ``PR`` the same sum over the R buffer, and ``eX`` and
``eR`` their bit lengths. Then

``sh = max(0, floor((eX + eR + 1 - 2n - 8) / 2))``

for a radix-2 and a radix-4 first pass alike, and the output exponent is
``EX + ER + sh``. The rule puts the rms of the output near 16 steps, so a
strong correlation peak can exceed the word and saturate. The remaining
passes of the bin are ordinary.

Saturation count. The engine counts the components that ``sat8`` clamps in
the outputs of every pass of a job: the replica and capture transforms and
every pass of every bin, the streamed last pass included. A job that reuses
the capture does not count the capture transform, which ran in an earlier
job. The count stops at ``2^32 - 1`` and is reported in the
``EV_ACQ_RESULT`` record. Under the block-scaling rule only the first pass
of a bin can add to it.

Output order. After the last pass, frequency ``f`` sits at position ``p``
given by digit reversal. For even ``n``, ``p`` holds the base-4 digits of
``f`` in reverse order. For odd ``n``, the top bit of ``p`` is ``f mod 2``
and the remaining ``n-1`` bits hold the base-4 digits of ``f >> 1`` in
reverse order. For the inverse per bin, ``f`` is the lag ``tau``.

Streaming. The last pass of each bin is not written. Its butterflies run in
increasing order of block base, and each cycle delivers the four outputs of
one butterfly, output ``i`` to candidate list ``i``.

Code phase. A peak at lag ``tau`` gives the code phase at the capture start
as point ``(N - tau) mod N``, which is ``((N - tau) mod N) * code length / N``
chips (for E1C jobs see E1C jobs). Bin ``m`` corresponds to the carrier
``f + m / L`` cycles/sample.

Peak search
~~~~~~~~~~~

Power. A point's power is ``P = I^2 + Q^2`` with exponent ``2 E_bin``. Two
powers are compared exactly as ``P 4^E``.

Lags. The search takes the points of every lag, except on an E1C job,
where it takes only the lags ``tau < N/2`` and drops every other point
before the lists and the floor. We write ``M`` for the number of lags taken
per bin, which is ``N``, or ``N/2`` on an E1C job. CL jobs take every lag.

Window. Two lags are within the window when their circular distance
``min(|t1 - t2|, M - |t1 - t2|)`` is less than ``W``. On an E1C job the
window and the merge therefore wrap modulo ``N/2``, so lags 0 and
``N/2 - 1`` are neighbours.

Lists. Each of the four lists holds up to eight entries (power, exponent,
lag, bin) in decreasing power, and takes its points in stream order over all
bins of the job. For a new point:

* if it is within the window of one or more entries, it removes all of them
  and is inserted when it is strictly greater than each of them, and is
  dropped otherwise;
* otherwise it is inserted by power when the list has room or when it is
  strictly greater than the last entry, which then drops out.

An inserted point goes after entries of equal power.

Merge. At job end the entries of the four lists are taken in decreasing
power (ties: lower list first, then list order) and each is kept when it is
outside the window of every kept entry, up to eight. The first kept entry is
the peak and the second is the second peak (power 0 when absent).

Floor. ``Fsum`` is the sum over every point taken in every bin of ``P``
aligned to the power exponent ``2 E_ref`` of the first bin: a bin with exponent
``E_b`` adds ``S_b << 2(E_b - E_ref)`` or ``S_b >> 2(E_ref - E_b)`` (bits
shifted out are lost), where ``S_b`` is the bin's exact power sum. ``Fsum`` is
a 64-bit unsigned sum that saturates.

Ratio tests, exactly:

* floor test passes when ``P_peak 4^(E_peak - E_ref) * M * B * 256 >= thr_floor * Fsum``;
* second test passes when ``P_peak 4^E_peak * 256 >= thr_second * P_second 4^E_second``.

Candidates are the kept entries in order. A candidate reports its code point
``(N - tau) mod N``, its bin, its power and its power exponent.
