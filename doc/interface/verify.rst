Verification
------------

The verification unit confirms acquisition candidates with time-domain
correlators before a channel is loaded. It holds 64 complex correlators,
built as four pipelines of 16 slots that each serve one slot per core cycle
inside the frame. The correlators form eight groups of eight (group ``g`` is
pipeline ``g / 2``, slots ``8 (g mod 2)`` to ``8 (g mod 2) + 7``), and one
group runs one task at a time. Each correlator keeps its own carrier phase,
code phase and complex accumulator in its pipeline's state RAM and processes
every sample of a running task exactly once, in the frame of that sample.

Confirmation tasks
~~~~~~~~~~~~~~~~~~

The unit takes acquisition results from the peak search into a two-entry
queue. A result starts a task only when the job's ``confirm`` bit is set, the
capture is good, the job was not aborted and it has at least one candidate.
Any other result is dropped and counted in ``SKIPPED``.

A task belongs to the job's channel and tests the candidates one at a time
in rank order. It stops at the first confirmed candidate, which produces a
state load, or after the last candidate. Every candidate tested produces one
``EV_CONFIRM`` event. Only the L1C pilot is supported in this release. A CM
or CL job ends at once with one event that has the ``unsupported`` flag set
and no dwells.

The unit holds at most one task per channel. The queue head and the
per-channel request flags (below) are served round robin, one per cycle, and
a requester whose channel already has a task waits. The queue head also
waits for a free group.

Candidate
~~~~~~~~~

We write ``N`` for ``FFT_POINTS``, ``C`` for the channel's ``CODE_LEN``,
``R`` for the job's ``code_rate``, ``L`` for its ``dwell``, ``S`` for its
``step`` and ``T_c`` for the capture start sample. For a candidate with code
point ``p`` and bin ``m``:

* the carrier rate is ``F = carr_word + HALF_BIN_WORD (when half_bin is set)
  + floor(m S / N)``, modulo 2^32, where ``m S`` is the exact signed product
  and the floor rounds toward minus infinity;
* the code phase at ``T_c`` is ``P_c = p C 2^32 / N`` in units of 2^-32 chip,
  which is exact because ``N`` is a power of two.

The eight cells of the group sit at code offsets of ``d = k - 4`` sixteenths
of a chip for cell ``k`` (``-4/16`` to ``+3/16``).

Phase at a sample
~~~~~~~~~~~~~~~~~

The unit states every phase at a sample ``T`` with ``e = T - T_c`` (which
must be less than 2^32) and a cell offset ``d`` as follows:

* ``Q = P_c + R e + d 2^28`` (exact, never negative in practice);
* code fraction ``Q mod 2^32``, total chips ``K = floor(Q / 2^32)``;
* chip ``K mod C``, epoch ``floor(K / C) mod 2^16`` and chip modulo 33 of
  that chip;
* carrier ``F e`` as a signed 64-bit product, with the integer cycles in bits
  63:32 and the fraction in bits 31:0.

The carrier phase is therefore zero at the capture start. The acquisition
gives no carrier phase, and a fixed reference keeps the load exact.

Dwells
~~~~~~

After a task takes a candidate it waits while the channel's code load is in
progress (``load_busy``). In the cycle it stops waiting it picks its first
dwell start ``T_0 = T_s + START_LEAD``, where ``T_s`` is the current sample
time, computes the start phases and reads three code words around the centre
cell. If these steps are not done before the tick of ``T_0`` it picks a new
``T_0`` the same way. ``T_0`` depends on scheduling and is reported as the
event's sample.

Dwell ``j`` (from 0) covers the ``L`` samples ``T_0 + j L`` to
``T_0 + (j + 1) L - 1`` of the job's band, so the dwells are back to back.
``L`` is the job's dwell, one code period for the shipped settings.

Correlator arithmetic
~~~~~~~~~~~~~~~~~~~~~

Cell ``k`` starts at ``T_0`` with its code phase (chip, fraction, chip modulo
33) stated for ``T_0`` and offset ``d = k - 4``, and with the carrier fraction
stated for ``T_0``. For each sample it then follows the lane rules of the
carrier and code NCOs (Correlator lanes), without secondary code:

* the replica is the L1C pilot chip at the cell's chip index times the TMBOC
  subcarrier at its fraction and chip modulo 33 (see Replica);
* the wiped sample uses the carrier table at ``frac[31:27]`` of the cell's
  carrier phase, ``(I c + Q s) + j (Q c - I s)``;
* the replica sign times the wiped sample is added to the I and Q
  accumulators, which saturate at +-(2^27 - 1);
* a bad sample adds nothing;
* after the sample the carrier fraction advances by ``F`` and the code
  fraction by ``R``, with a carry into the chip index, which wraps to 0 at
  ``C``. The chip modulo 33 advances with it and wraps at 33.

The accumulators restart from zero at the first sample of every dwell. The
phases run on across dwells.

Decision
~~~~~~~~

At the end of a dwell the unit forms ``P_k = I_k^2 + Q_k^2`` for every cell
and takes the strongest cell ``b``. On equal powers the lower cell wins. The
floor of the dwell is ``E``, the sum of ``I^2 + Q^2`` over the dwell's raw
sample levels (a bad sample counts 0). With ``confirm_thr`` as an unsigned
Q4.4 value ``t`` (bits 7:0 of the job field), the dwell passes when

``16 P_b >= 225 t E``

where 225 is the mean of ``c^2 + s^2`` over the carrier table. For noise
alone ``P_k / (225 E)`` has a mean of 1 in every cell, so ``t`` sets the
wanted ratio of signal-plus-noise power to noise power in one dwell. The
strongest of eight noise cells is larger than 1, and ``t`` must allow for
that. A dwell that contains a bad sample is not a detection even when it
passes.

With ``M = confirm_m`` and ``N_d = confirm_n`` (at most 15) the task runs
dwells until one of the following holds, tested after every dwell:

* the detections reach ``M``, and the candidate is confirmed;
* the detections plus the dwells left are fewer than ``M``, and the candidate
  is rejected.

A job with ``M = 0``, ``M > N_d`` or ``L < 16`` tests no candidate. It ends
with one event that has the ``bad setting`` flag set and no dwells.

State load
~~~~~~~~~~

A confirmed candidate hands one state load to the loop engine on
``o_load_valid`` (one cycle) before its event. With ``D`` dwells run and
``b`` the strongest cell of the last dwell:

* ``kind`` is ``TASK_CONFIRM`` and ``channel`` is the job channel;
* ``apply`` is ``A = T_0 + D L - 1 + UPDATE_DELAY``, the last dwell's end plus
  the ``UPDATE_DELAY`` in force when the last dwell was decided;
* the code phase (epoch, chip, fraction, chip modulo 33) and the carrier
  phase (cycles, fraction) are stated at ``A`` with offset ``d = b - 4``;
* ``carr_rate`` is ``F`` and ``code_rate`` is ``R``;
* ``sec_index``, ``cm_state``, ``cl_state`` and ``cl_count`` are 0.

``EV_CONFIRM``
~~~~~~~~~~~~~~

=========  =======  ===============================================
Field      Bits     Content
=========  =======  ===============================================
channel    7:0      job channel
id         7:0      job id
flags      0        candidate confirmed
flags      1        unsupported signal, no dwells
flags      2        bad setting, no dwells
flags      6:4      candidate rank
sample     63:0     ``T_0``, or ``T_c`` when no dwell ran
arg 0      3:0      dwells run ``D``
arg 0      7:4      detections
arg 0      11:8     dwells with a bad sample
arg 0      14:12    strongest cell ``b`` of the last dwell
arg 0      31:16    candidate code point
arg 1      14:0     bit ``j`` set when dwell ``j`` was a detection
arg 1      30:16    bit ``16 + j`` set when dwell ``j`` had a bad sample
arg 2      31:0     I accumulator of cell ``b`` in the last dwell, sign-extended
arg 3      31:0     Q accumulator of cell ``b`` in the last dwell, sign-extended
=========  =======  ===============================================

The event is held on ``o_event_valid`` until ``i_event_ready``. Events of
different groups leave in the order their tasks finish. When two finish in
the same cycle the order is round robin and free.

Requests from the loop engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reacquisition and handover requests set a flag per channel, so a request is
never refused. The flags obey these rules, applied in this order within a
cycle:

* a flag that is served clears;
* a handover request sets the flag and marks it as a handover;
* a reacquisition request sets the flag unless a handover is pending for that
  channel, which it leaves in place;
* an abort clears a pending handover of its channel.

In this release a served request starts no correlation and produces no load
or event. It is counted in ``SERVED``.

Registers
~~~~~~~~~

The window is 0x0500 to 0x05FF. Offsets below are from 0x0500. Any other
offset returns an error. Writes to read-only registers are ignored.

=======  ================  ======  ======  =============================================
Offset   Name              Access  Reset   Fields
=======  ================  ======  ======  =============================================
0x00     ``START_LEAD``    RW      16      15:0 samples from a task's start to its first dwell
0x04     ``STATUS``        RO      0       7:0 groups busy, 9:8 results queued
0x08     ``REQ_PENDING``   RO      0       bit ``c`` set while channel ``c`` has a request flag
0x0C     ``REQ_HANDOVER``  RO      0       bit ``c`` set when that request is a handover
0x10     ``CONFIRMED``     RO      0       candidates confirmed
0x14     ``REJECTED``      RO      0       candidates rejected after their dwells
0x18     ``BAD_DWELLS``    RO      0       dwells that contained a bad sample
0x1C     ``SKIPPED``       RO      0       results that started no task
0x20     ``SERVED``        RO      0       loop-engine requests served
=======  ================  ======  ======  =============================================

Counters are 32 bits and wrap.
