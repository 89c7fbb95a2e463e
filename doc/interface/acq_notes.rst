Acquisition notes
-----------------

These are the points we found while building the capture unit and the peak
search that the Acquisition section does not yet state.

Grid step width
~~~~~~~~~~~~~~~

A step of 32 fraction bits alone cannot hold ``S`` when ``N > L``. The fill
case needs ``S`` up to ``N / L * 2^32`` (16 x 2^32 for 65,536 points over a
4,092-sample dwell), so the ``step`` field is 40 bits wide, with its integer
part (bits 39:32) in a spare field of descriptor word 5. The capture unit
follows that width.

Capture
~~~~~~~

* A sample is written in the frame after its tick. In the fill case a sample
  writes one point a cycle from the third cycle after its tick, and its
  writes must end before the next sample is mixed, two cycles after the next
  tick, which leaves 21 writes. Sample 0 writes ``ceil(S / 2^32)`` points,
  the most of any sample but the last, and this sets the limit on ``S`` in
  Acquisition. The last sample also fills the points up to ``N - 1`` and is
  not bound by the frame.
* The accumulate case keeps a 24-bit sum per component, so at most 18,000
  samples may fall into one point.
* ``o_done`` follows the last point write by one cycle. An aborted capture
  gives no ``o_done``.
* ``o_bad`` is 0 after reset and after an abort. A start clears it, and it
  then holds the flag of the dwell so far, which is final with ``o_done``.
* An E1C job needs nothing of its own in the capture, which takes its band,
  carrier and half-bin word like any job. Its 8 ms dwell of 130,944 samples
  puts two samples into a point at 65,536 points. With 1,023-chip codes at 4
  samples per chip the dwell is 8,184 samples, and each sample fills two
  points at 16,384 points.

Peak search stream
~~~~~~~~~~~~~~~~~~

* ``i_job_start``, ``i_bin_start`` and ``i_bin_end`` count only with
  ``i_valid``. ``i_job_end`` counts with or without ``i_valid``, so an abort
  is one cycle with ``i_job_end`` and ``i_aborted`` and no data.
* The block exponent of a bin must be below 128, because the power exponent
  ``2 E`` is reported in 8 bits.
* A bin that ends without ``i_bin_end`` (an abort inside a bin) adds its
  points to the lists but not to ``Fsum``.
* A result for a job with no points has count 0, ``Fsum`` 0 and floor
  exponent 0. The peak and the second peak then have power 0 in the ratio
  tests.
* The result reports ``floor_exponent`` as the power exponent ``2 E_ref``.
* The lag test of an E1C job is made in the power stage on the top bit of
  the lag. A dropped point goes to no list and adds 0 to the bin sum. The
  lists and the merge take the lag mask (``N - 1`` or ``N/2 - 1``) and
  ``M - W`` from the job.
* The job's signal reaches the peak search in ``o_pk_job`` of the FFT
  engine, which carries the whole descriptor with every stream cycle, so the
  FFT engine is unchanged for E1C jobs.

Job spacing
~~~~~~~~~~~

The peak search needs 4 cycles after ``i_job_end`` to settle its lists and
floor sum, at most 35 cycles to merge (one cycle per list entry plus three)
and 5 cycles for the ratio tests, so a result is ready about 45 cycles after
the end of the stream. The peak search reports itself busy from the job
end until both result ports have been served, and the FFT engine holds the
next job's stream until then (see Result hand-off).

Replica builder
~~~~~~~~~~~~~~~

The builder runs the code NCO over groups of up to four replica samples per
cycle. A group ends before the first sample whose chip is two past the
group's first chip, so every sample of a group sees one of two chips and the
chip state moves by at most one chip per cycle. At the shipped rates (4 to 16
samples per chip) a group holds four samples. A faster code rate can give
shorter groups, but never fewer than ``min(4, floor(2^32 / code_rate))``
samples.

The builder gives the grid's words for code rates up to 3/4 chip per
sample, where no four samples in a row each move the chip. Above that rate
its words were seen to mix chips one CM chip early or late from the first
run of four such samples on (a CM job at 0.82 chips per sample, and every
signal at 0xC8000000), so the register block refuses those jobs at the push
rather than build a wrong replica.

* The point words follow the capture grid bit for bit: the same 49-bit
  position, ``floor`` in the accumulate case, and the end point
  ``ceil((n + 1) S / 2^32)`` (``N`` for the last sample) in the fill case.
  Each cycle closes at most one point, so a group that crosses two point
  boundaries takes two cycles. The point sum has 24 bits, as in the capture.
* The build takes about ``max(L / 4, N)`` cycles after the code load wait,
  plus about 15 cycles of pipeline.
* The chip index wraps at ``CODE_LEN`` chips for the pilot and at twice
  ``CODE_LEN`` composite chips for CM and CL, as in the lanes. The chip index
  modulo 33 restarts at 0 on the wrap. The CM generator is reloaded with its
  initial state on the wrap. The CL generator is reloaded only at its short
  cycle, because a CL job starts it at ``cl_chip``. A short-cycle length of 0
  means no short-cycle reload for CM.
* A CL job asks the jump engine for the state at ``cl_chip`` after the load
  wait, and the build starts when the answer arrives. The zeros of the second
  half of the dwell are written like any other replica sample.
* The replica scale ``rs`` is taken from the job's dwell when the build
  starts and is applied to every point word.
* The builder waits while ``load_busy`` of the job's channel is set, for
  every signal, and then holds the channel settings and ``TMBOC_MASK`` for the
  rest of the build.
* The pilot words are read in order from word 0 and wrap after word
  ``(CODE_LEN - 1) >> 5``, whose chips above ``CODE_LEN`` are ignored. At most
  two requests are outstanding and two words are held ahead of the current
  one. The builder accepts responses in request order with any delay.
* After an abort or the last sample the requests still in flight are counted
  out and their responses dropped. ``o_cr_lane`` does not change while a
  request is in flight, because the top selects the response by that lane.
* An aborted build gives no ``o_done`` and no further point writes.
  ``CODE_LEN`` must be between 1 and ``CODE_CHIPS``.
* An E1C build reads the pilot words as an L1C build does, through the
  whole dwell, although it writes zeros after the first period. The period
  ends at the first wrap of the chip count, and a group that holds the wrap
  is zero from its first sample on the next chip. ``TMBOC_MASK`` is not used.

CL jobs on a coarse grid
~~~~~~~~~~~~~~~~~~~~~~~~

A CL chip fills every other composite chip. At two samples per composite
chip, as on the 1,024-point builds with a 4,092-sample CM period, it is a
pulse of two samples, and a point of about four samples holds one CL chip. A
point whose boundary falls inside a pulse holds half of each of two CL chips,
so its value is their sum, which is 0 for half of the chip pairs.

With ``L = 4,092`` on 1,024 points the grid step is 3.996 samples, and the
point boundaries move one sample against the chips every 256 points. The
replica starts with code phase 0, so the pulses of its first 256 CL chips lie
inside single points and those of the next 256 cross a boundary (points 255
to 510), which is half of its non-zero part. The capture has a run of split
points of the same length, at a place set by the code phase at its start.
The gain at lag ``tau`` is lost in the points where only one of the two is
split, so it changes with the lag and with the capture start. This is why CL
jobs at 56 dB-Hz found the peak only in part of their window, near the middle
for some code phases at the start and near the ends for others. The replica
placement, the zero padding and the replica scale (4 for this dwell) are not
the cause.

When ``L`` is a whole multiple of ``N`` the boundaries keep their place
against the chips, and the gain is the same at every lag. Only the code phase
at the capture start then matters. A capture that starts in the second half
of a CL chip splits every pulse and loses most of the peak. For CL jobs whose
points are about one CL chip wide we therefore use:

* ``L = 4N`` (4,096 samples on 1,024 points, one CM period and four samples
  more), so that ``S = 2^30`` exactly and ``D/2 = N/2`` CL chips;
* a new capture when the start reported with the result lies in the second
  half of a CL chip, by the code phase that the CM stage found.

``dv/tb/accuracy/cl_grid.sh`` runs CL jobs through the reference model on
the ``acq_cl`` scenario at 56 dB-Hz, with 19 capture starts per row and one
code phase per row. The first sample of a capture is the second sample of a
CL chip in phase 0, the first and the second sample of a CM chip in phases 1
and 2, and the first sample of a CL chip in phase 3. A job counts when its
peak is in bin 0 and within one CL chip of the truth.

=====  =====  ==================================================
Dwell  Phase  Jobs found of 19, for ``c0`` minus the truth of 3,
              128, 253, 378 and 503 CL chips
=====  =====  ==================================================
4,092  0      3, 6, 9, 9, 8
4,092  1      7, 6, 2, 4, 6
4,092  2      8, 10, 10, 5, 2
4,092  3      9, 10, 10, 10, 9
4,096  0      2, 3, 2, 3, 3
4,096  1      10, 11, 15, 13, 14
4,096  2      13, 12, 15, 15, 13
4,096  3      14, 13, 11, 13, 15
=====  =====  ==================================================

At 66 dB-Hz (``dv/tb/accuracy/cl_grid.sh 66``) every job of the 4,096-sample
rows finds the peak, while the 4,092-sample rows still miss 3 and 8 of 19 at
one placement each. At 56 dB-Hz a CL job on 1,024 points stays marginal even
at a good phase.

E1C grid
~~~~~~~~

The correlation of an E1C job is taken at whole points of lag, and a code
phase between two points costs more than for a BPSK code, because the
BOC(1,1) correlation falls three times as fast with the code phase error.
We computed the loss of an E1C job against a fine grid with ``python3
dv/scripts/e1c_grid.py`` (seed 1, one 4,092-chip code). The script forms
the E1C component with its CBOC weights at 48 samples per chip, with white
noise on every sample and no front-end filter, and sums it and the replica
(code times BOC(1,1)) into points. The loss is the peak SNR of the point
correlation against that of one point per sample at the true delay, with
the signal's delay stepped across one point. The worst column is the
largest loss over these delays, and the average column is the loss of the
SNR averaged over them. With an even number of points per chip the loss
depends only on the distance from the delay to the nearest point, and the
point sums themselves cost nothing.

L1C pilot jobs have the same narrow BOC(1,1) peak on 29 chips of every 33.
Their columns come from the same computation with the TMBOC pilot as the
signal and as the replica (``--signal l1c``, seed 1, one 10,230-chip code,
``TMBOC_MASK`` at its reset).

===============  ==========  ============  ==========  ============
Points per chip  E1C worst   E1C average   L1C worst   L1C average
                 (dB)        (dB)          (dB)        (dB)
===============  ==========  ============  ==========  ============
2                13.21       3.77          12.60       4.14
3                4.33        3.11          4.82        3.45
4                4.30        1.89          4.68        2.35
6                2.82        1.26          3.06        1.69
8                2.03        0.93          2.48        1.41
12               1.30        0.61          2.23        1.01
16               0.62        0.41          0.93        0.69
24               0.62        0.30          1.04        0.49
===============  ==========  ============  ==========  ============

An E1C job loses at most 1 dB on average over the code phase from 8 points
per chip, which the default build and the 16,384-point build with 1,023-chip
codes have. At the worst code phase, half a point from the nearest point,
the loss stays within 1 dB only from 16 points per chip, and at 8 points per
chip it is 2.0 dB. At one point per chip or fewer the replica sums to 0 in
every point, so an E1C job finds nothing.

At two points per chip, which L1C pilot jobs have on the 2,048-point builds
with 1,023-chip codes, a code phase a quarter chip from the nearest point
gives the BOC(1,1) side peaks half a chip from the true peak the same power
as the true peak, for E1C jobs as well. Such a job can report a side peak
even for a strong signal.

E1C search time
~~~~~~~~~~~~~~~

An E1C job takes the same cycles per bin as an L1C job, because a bin's
passes depend only on ``N``. On the full-size search bench (``make
search-full``, RTL of commit 910f761) an E1C job on 65,536 points with a
4,092-chip code and 161 bins took 131,201 cycles in every bin and 21,255,726
cycles from the end of its capture to the result record. The targets are
140,000 cycles per bin and 23 million per search. The L1C pilot search of
the same run took 131,201 cycles per bin and 21,255,742 cycles.
