FFT engine notes
----------------

These notes add what the FFT engine does where FFT arithmetic and Streaming
leave a choice. We expect them to move into Acquisition once they are agreed.

Spectrum order
~~~~~~~~~~~~~~

A forward transform leaves frequency ``f`` at the digit-reversed position
given under Output order, and the engine does not reorder it. In the fused
first pass of a bin, ``X[(k + m) mod N]`` and ``R[k]`` are indexed by
frequency, so the engine adds ``m`` to ``k`` in natural order and then reads
the digit-reversed position of the sum. Digit reversal keeps the digit sum of
an index, and for odd ``log2 N`` the four operands of a radix-2 pair of
butterflies differ only in the top digit of ``f >> 1``. The four reads of each
buffer therefore still fall in four different banks.

Sequence of a job
~~~~~~~~~~~~~~~~~

The engine accepts a job only when it is idle. It then starts the replica
and, unless the job reuses the capture, the capture. Both write their points
into their own buffers, and the replica transform may run while the capture
is still being written. The capture transform follows once the capture is done.
Each bin then runs its passes back to back, with the last pass streamed.

The next job's capture starts only after the previous job has ended. The
engine does not start it early, once the last bin's first pass has released
X and R.

Result hand-off
~~~~~~~~~~~~~~~

The peak search holds a finished result until the event ring has taken it
and, for a job with ``confirm`` set, until verification has taken the
candidates. From the job end of the stream until both are served it reports
itself busy. The engine does not start the streamed last pass of a bin while
the peak search is busy. It waits in the setup of that pass, so a slow event
ring shows up as a longer bin and search time and never loses a result.

An abort delivers its job end to the peak search only when the peak search
is free, and the engine takes no new job until it has done so. The aborted
result therefore never overwrites a held one.

Energies
~~~~~~~~

Each buffer keeps the sum of ``I^2 + Q^2`` of the words written since its
last clear, next to its running maximum. The sum has ``log2 N + 16`` bits, so
it cannot overflow. The last forward pass of the capture and of the replica
leaves ``PX`` and ``PR`` in the buffers that become X and R, and a job that
reuses the capture reuses ``PX`` with it.

Cycle counts
~~~~~~~~~~~~

Every pass takes ``N/4`` cycles of butterflies plus 17 cycles for setup and
for the pipeline to drain. Because the maximum of a buffer is known only once
its last word is written, a pass cannot overlap the next one. A bin of ``P``
passes (``log2 N / 2`` rounded up) takes ``P (N/4 + 17) - 7`` cycles.

==========  ======  ===============  ==========================
``N``       Passes  Cycles per bin   Cycles per 161-bin search
==========  ======  ===============  ==========================
1,024       5       1,358            about 221,000
2,048       6       3,167            about 514,000
4,096       6       6,239            about 1.01 million
16,384      7       28,784           about 4.66 million
65,536      8       131,201          about 21.3 million
==========  ======  ===============  ==========================

Consecutive bins start 7 cycles apart beyond the bin time. The search time
includes the capture transform, because the replica is normally transformed
while the capture is still being written.

``make search-full`` runs one 161-bin search of the acquisition chain at
65,536 points (10,230 chips, 163,680-sample dwell). It measured 131,201
cycles for every bin, against the target of 140,000, and 21,255,742 cycles
from the capture's ``o_done`` to the cycle in which the event ring took the
result, against the target of 23 million.

``o_bin_cycles`` counts the clock edges from the one that starts the bin's
first pass to the one that raises ``o_pk_bin_end``. ``o_search_cycles``
counts the edges after the one that samples ``i_cap_done`` (or that accepts
a job which reuses the capture) up to the one that raises ``o_pk_job_end``.
Both keep their value until they are next updated. An abort inside a bin,
between the start of its first pass and its ``o_pk_bin_end``, loads
``o_bin_cycles`` with the edges up to the one that samples ``i_abort``. An
abort outside a bin leaves it unchanged.

Stream
~~~~~~

* ``o_pk_bin``, ``o_pk_exponent``, ``o_pk_job``, ``o_pk_start_time`` and
  ``o_pk_capture_bad`` are stable through a bin. The last three are stable
  through the job.
* ``o_code_busy`` falls in the cycle in which ``o_pk_job_end`` rises.
  ``o_busy`` falls 5 cycles later, when the pipeline is empty.
* An abort gives its ``o_pk_job_end`` and ``o_pk_aborted`` cycle one cycle
  after ``i_abort``, or once ``i_pk_busy`` is low if the peak search is still
  busy with the previous job. The abort is ignored while the engine is idle.
* ``o_pk_saturated`` holds the saturation count of the job and is final in
  the cycle of ``o_pk_job_end``.
* A job with ``bin_count`` of 0 runs one bin.

Capture reuse
~~~~~~~~~~~~~

A job that reuses the capture searches whatever buffer the role table names
as X. After an abort during a capture or its transform, that buffer does not
hold a valid spectrum, so the host must not reuse a capture after such an
abort.

Precision
~~~~~~~~~

The block-scaling rule keeps room for the worst-case growth of a pass, but
noise-like data grows by only two per pass, so the forward spectra end with
an rms word of a few steps. The first pass of a bin would lose most of the
remaining bits under a worst-case bound, because ``2 MX MR`` is rarely
approached by the product of two noise-like spectra. Its shift therefore
follows the energies, which targets an output rms of about 16 steps and
lets a strong peak saturate. The replica scale keeps the replica's own
rounding noise well below that of the capture.
