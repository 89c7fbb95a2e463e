Verification
------------

The verification unit confirms acquisition candidates with time-domain
correlators before a channel is loaded. It searches around a channel's own
estimate when the loop engine asks for a reacquisition, and around the
estimate of the paired L1C channel when it asks for an L2C handover. A
confirmed CM candidate, found by a job or by a handover, also has its CL
phase resolved before any load (CL stage). It holds 64 complex correlators,
built as four pipelines of 16 slots that each serve one slot per core cycle
inside the frame. The correlators form eight groups of eight (group ``g`` is
pipeline ``g / 2``, slots ``8 (g mod 2)`` to ``8 (g mod 2) + 7``), and one
group runs one task at a time. Each correlator keeps its own carrier phase,
code phase and complex accumulator in its pipeline's state RAM and processes
every sample of a running task exactly once, in the frame of that sample. From
the state read to the write-back landing in the RAM a slot takes at most 21
cycles, RAM latency included, so a slot's next sample always reads its own
last write.

Confirmation tasks
~~~~~~~~~~~~~~~~~~

The unit takes acquisition results from the peak search into a two-entry
queue. Results of jobs without ``confirm`` and of aborted jobs do not reach
the unit. A result of a job with ``confirm`` set starts a task only when the
capture is good and the result has at least one candidate. Any other such
result is dropped and counted in ``SKIPPED``.

A task belongs to the job's channel and tests the candidates one at a time
in rank order. It stops at the first confirmed candidate or after the last
candidate. Every candidate tested produces one ``EV_CONFIRM`` event. A
confirmed pilot or CL candidate then produces a state load. A confirmed CM
candidate goes on to the CL stage, which produces the load when it finds the
CL phase. Jobs of every signal are confirmed: the L1C pilot, CM, CL and E1C.
The job queue refuses an E1C job on the L2 band. Should one reach the unit, it
ends at once with one event that has the ``unsupported`` flag set and no
dwells.

The unit holds at most one task per channel, whatever its kind. The queue
head, the per-channel request flags and the per-channel rerun flags (below)
are served round robin, one per cycle, and a requester whose channel already
has a task waits. Every requester also waits for a free group, except a queue
head that starts no task. A granted queue head starts its group one cycle
after the grant. A granted rerun or request reads its store in that cycle and
starts its group one cycle later. Nothing is granted until the task has
started.

Candidate
~~~~~~~~~

We write ``N`` for ``FFT_POINTS``, ``C`` for the code period in chips,
which is the channel's ``CODE_LEN`` for the L1C pilot and E1C and twice
``CODE_LEN`` composite chips for CM and CL, ``R`` for the job's
``code_rate``, ``L`` for the confirmation dwell, ``S`` for the job's
``step`` and ``T_c`` for the capture start sample. ``L`` is the job's
``dwell``, except for E1C, whose capture holds two code periods. An E1C
confirmation dwell is one period, ``floor(dwell / 2)`` samples. For a CL job we write
``c0`` for its ``cl_chip``, which the queue entry keeps with the candidates
and the channel's task store keeps for a rerun. For a candidate with code
point ``p`` and bin ``m``:

* the carrier rate of bin step ``s`` (-1, 0 or +1) is
  ``F_s = carr_word + H + floor((m + s) S / N)``, with ``H`` the job's
  half-bin offset fixed at its push (see Acquisition),
  modulo 2^32, where ``(m + s) S`` is the exact signed product and the floor
  rounds toward minus infinity;
* the code phase at ``T_c`` is ``P_c = p C 2^32 / N`` in units of 2^-32 chip,
  which is exact because ``N`` is a power of two;
* for E1C the dwell ``D = 2 CODE_LEN`` chips lies over the ``N`` points, and
  the code phase at ``T_c`` is ``P_c = (p D 2^32 / N) mod (CODE_LEN 2^32)``,
  also exact. The pilot's rule would place every point but 0 wrongly.

For example, with ``N = 1024`` and ``CODE_LEN = 1023`` the E1C points 3,
256, 511 and 515 lie at 6138/1024, 511.5, 1021 + 2/1024 and 6138/1024
chips.

A task confirms every candidate at the three bins ``m - 1``, ``m`` and
``m + 1``. A secondary code transition inside the capture dwell splits the
peak between the two bins next to the true carrier, so the candidate's own
bin can be one bin away from the signal.

The eight cells of the group sit at code offsets of ``d`` sixteenths of a
chip for cell ``k``. For the L1C pilot and E1C ``d = k - 4`` (``-4/16`` to
``+3/16``). For CM and CL ``d = 8 (k - 4)``, half a composite chip apart
(``-2`` to ``+3/2`` chips). ``C`` must be below 2^15.

Phase at a sample
~~~~~~~~~~~~~~~~~

The unit states every phase at a sample ``T`` with ``e = T - T_c`` (which
must be less than 2^32) and a cell offset ``d`` as follows:

* ``Q = P_c + R e + d 2^28`` (exact, never negative in practice);
* code fraction ``Q mod 2^32``, total chips ``K = floor(Q / 2^32)``;
* chip ``K mod C``, epoch ``floor(K / C) mod 2^16`` and chip modulo 33 of
  that chip;
* carrier ``F_s e`` as a signed 64-bit product for the bin step ``s`` in
  question, with the integer cycles in bits 63:32 and the fraction in bits
  31:0.

The carrier phase is therefore zero at the capture start. The acquisition
gives no carrier phase, and a fixed reference keeps the load exact.

Dwells
~~~~~~

After a task takes a candidate it waits while the channel's code load is in
progress (``load_busy``). In the cycle it stops waiting it takes
``T_m = T_s + START_LEAD``, where ``T_s`` is the current sample time. The
first dwell starts at ``T_0``, the first sample at or after ``T_m`` at which
the candidate starts a code period:

* with ``r = Q mod (C 2^32)`` for ``Q`` at ``T_m`` and ``d = 0``,
  ``T_0 = T_m`` when ``r < R``, and otherwise
  ``T_0 = T_m + ceil((C 2^32 - r) / R)``;
* equivalently, ``T_0`` is the first sample ``T >= T_m`` whose ``Q mod (C 2^32)``
  at ``d = 0`` is less than ``R``.

The unit then computes the start phases at ``T_0``. For the L1C pilot it
reads three code words around the centre cell, and for CL it places the CL
generator of the first dwell (Correlator arithmetic). If these start steps
are not done before the tick of ``T_0`` it takes a new ``T_m`` the same way.
``T_0`` depends on scheduling and is reported as the event's sample. Because
a dwell starts a code period, a secondary code transition never falls inside
a dwell when ``L`` is one code period.

Start time. We write ``P`` for the code period in samples,
``ceil(C 2^32 / R)``. The start steps of a CM or CL task take at most 5,000
cycles from the cycle in which it takes ``T_m``, whatever the candidate's
chip, epoch or CL position. Nearly all of that is the CL placement, whose one
jump can wait behind one jump of each of the seven other groups and the jump
held in the engine, each answered within ``JUMP_LATENCY_MAX`` (512 cycles,
LFSR jump engine). A start is therefore never missed when ``START_LEAD`` is
228 or more, and then ``T_0 < T_m + P``. With a smaller ``START_LEAD`` a
start can be missed once, and when ``START_LEAD + 230 <= P`` the first
dwell starts at ``T_0 < T_m + 2 P + START_LEAD`` for the first ``T_m`` of
the candidate. A missed start redoes every start step for the new ``T_0``.
The pilot's code reads wait for the lanes' code memory ports and are not
bounded here.

The task runs in rounds of three dwells. Dwell ``j`` (from 0) covers the
``L`` samples ``T_0 + j L`` to ``T_0 + (j + 1) L - 1`` of the job's band, so
the dwells are back to back. Dwell ``j`` belongs to round ``floor(j / 3)``
and uses the carrier rate ``F_s`` with ``s = (j mod 3) - 1``, so a round
tests ``m - 1``, ``m`` and ``m + 1`` in that order. ``L`` is one code period
for the shipped settings, so an E1C dwell starts on an E1C epoch of the
candidate and never holds a secondary code or E1B symbol edge.

Correlator arithmetic
~~~~~~~~~~~~~~~~~~~~~

Cell ``k`` starts at ``T_0`` with its code phase (chip, fraction, chip modulo
33) stated for ``T_0`` and its offset ``d``, and with the carrier fraction
of ``F_-1`` stated for ``T_0``. For each sample it then follows the lane
rules of the carrier and code NCOs (Correlator lanes), without secondary
code:

* for the L1C pilot the replica is the pilot chip at the cell's chip index
  times the TMBOC subcarrier at its fraction and chip modulo 33 (see
  Replica);
* for E1C the replica is ``-c (3 sc_a - sc_b) / 2`` with ``c`` the pilot chip
  at the cell's chip index and ``sc_a``, ``sc_b`` the BOC(1,1) and BOC(6,1)
  signs at its fraction, on every chip (Galileo E1 OS, Replica). Its levels
  are +-1 and +-2;
* for CM the replica is the CM chip at even chip indices and 0 at odd ones,
  and for CL it is the CL chip at odd chip indices and 0 at even ones
  (below);
* the wiped sample uses the carrier table at ``frac[31:27]`` of the cell's
  carrier phase, ``(I c + Q s) + j (Q c - I s)``;
* the replica value times the wiped sample is added to the I and Q
  accumulators, which saturate at +-(2^27 - 1);
* a bad sample adds nothing;
* after the sample the carrier fraction advances by the dwell's ``F_s`` and
  the code fraction by ``R``, with a carry into the chip index, which wraps
  to 0 at ``C``. The chip modulo 33 advances with it and wraps at 33.

The accumulators restart from zero at the first sample of every dwell. The
phases run on across dwells, so the carrier fraction at the start of a dwell
is the sum of the rates of every earlier sample.

CM and CL cells. Each cell keeps a generator state (the programmable LFSR
with the channel's ``CM_TAPS`` or ``CL_TAPS``), a CL chip count and a known
flag. The flag is set when ``(Q mod (C 2^32)) + d 2^28`` is 0 or more, with
``Q`` taken at ``T_0`` and ``d = 0``, and clear when the cell starts in the
period before the centre's. At ``T_0`` every cell holds the start state:

* for CM, ``CM_INIT``;
* for CL, ``CL_INIT`` stepped ``z(n_0)`` times, with ``n_0 = floor(Q / 2^33)``
  for ``Q`` at ``T_0`` and ``d = 0``. The count is ``z(n_0)``.

Here ``z(n)`` is the CL position of CM chip ``n``, the chip that ``Q``
counts as ``floor(Q / 2^33)``:

* ``z(n) = (c0 + n - CODE_LEN) mod CL_LEN`` when ``p >= N / 2``;
* ``z(n) = (c0 + n) mod CL_LEN`` when ``p < N / 2``.

The remainder is taken from 0 to ``CL_LEN - 1``. ``Q`` counts composite
chips from the replica's sample 0, which carries CL position ``c0``
(Acquisition, CL segment), but ``P_c`` gives the code phase only modulo
``C``. A peak at a lag ``tau`` from 1 to ``N / 2`` has the code point
``N - tau`` and lies ``tau C / N`` chips before the replica's chip 0, so a
code point of ``N / 2`` or more is moved back one code period, which is
``CODE_LEN`` CM chips. A code point below ``N / 2`` is read as lying at or
after the replica's chip 0, which is exact for 0, and the host discards the
others.

The replica at a chip index of the signal's parity (even for CM, odd for CL)
is +1 for ``state[0] = 0`` and -1 for ``state[0] = 1`` when the flag is set,
and 0 otherwise. When a carry moves the chip index to an even value:

* a cell with a clear flag sets it on reaching chip 0 and keeps its state;
* a CL cell steps once, or reloads ``CL_INIT`` and clears its count when the
  count would reach ``CL_LEN``;
* a CM cell reloads ``CM_INIT`` on reaching chip 0 and steps once otherwise.

A cell with a clear flag therefore contributes nothing until it reaches the
centre's period start, which is at most two chips.

The CL start state is placed by one request to the unit's shared jump
engine, from ``CL_INIT`` to position ``z(n_0)``, never by stepping.
The unit forms ``n_0 + c0``, less ``CODE_LEN`` when ``p >= N / 2``, once the
start phases at ``T_0`` are known, and reduces it modulo ``CL_LEN`` by a
serial subtraction of 32 cycles. The placement is a start step (Dwells), so
a task whose CL state is not placed by the tick of ``T_0`` takes a new
``T_m`` and places the generator again for the new ``T_0``.

Decision
~~~~~~~~

At the end of a dwell the unit forms ``P_k = I_k^2 + Q_k^2`` for every cell
and takes the strongest cell ``b``. On equal powers the lower cell wins. The
floor of the dwell is ``E``, the sum of ``I^2 + Q^2`` over the dwell's raw
sample levels (a bad sample counts 0). With ``confirm_thr`` as an unsigned
Q4.4 value ``t`` (bits 7:0 of the job field), the dwell passes when

``16 P_b >= 225 t E``

where 225 is the mean of ``c^2 + s^2`` over the carrier table.

The strongest dwell of a round is the one with the largest ``P_b``. On equal
powers the earlier dwell (the lower bin) wins. The round passes when its
strongest dwell passes, and it is a detection when it passes and none of its
three dwells contains a bad sample. For noise alone ``P_k / (225 E)`` has a
mean of 1 in every cell, so ``t`` sets the wanted ratio of signal-plus-noise
power to noise power in one dwell. The strongest of the 24 noise cells of a
round is well above 1 (about 3.8 on average), and ``t`` must allow for that.

E1 threshold. The E1C replica has a mean square of 5/2 against 1 for the
other replicas, so noise alone would pass a threshold 2.5 times as easily.
Every E1 dwell (E1C confirmations and E1 reacquisitions) is therefore tested
with ``t_E = 2 t + floor(t / 2)`` in place of ``t``, which is ``5 t / 2``
rounded down to a sixteenth (1/32 below it when ``t`` is odd). A threshold
then gives the same false-detection rate for both signals. For noise alone
``P_k / (225 E)`` is close to exponential with a mean of 1, or 5/2 for E1,
so a cell passes with probability ``exp(-t / 16)`` for the raw field ``t``
(``exp(-t_E / 40)`` for E1). At the default ``REACQ_CTRL`` (``t`` of 8.0,
``M = 2``, ``N_d = 3``) that gives the following rates. The round and task
figures treat the cells as independent. Neighbouring cells are correlated, so
the true rates are lower.

===========================  ==============  ================================
Noise only, default setting  L1C and E1      E1 without the scaling
===========================  ==============  ================================
cell passes                  3.4e-4          0.041
round passes (24 cells)      at most 8.0e-3  at most 0.63
task loads (2 of 3 rounds)   at most 1.9e-4  at most 0.69
===========================  ==============  ================================

With ``M = confirm_m`` and ``N_d = confirm_n`` (at most 15) the task runs
rounds until one of the following holds, tested after every round:

* the detections reach ``M``, and the candidate is confirmed;
* the detections plus the rounds left are fewer than ``M``, and the candidate
  is rejected.

A job with ``M = 0``, ``M > N_d`` or ``L < 16`` (the halved dwell for E1C)
tests no candidate. It ends with one event that has the ``bad setting`` flag
set and no dwells.

State load
~~~~~~~~~~

A confirmed pilot or CL candidate hands one state load to the loop engine
on ``o_load_valid`` (one cycle) before its event. With ``D`` rounds run,
``s`` the bin step of the strongest dwell of the last round and ``b`` that
dwell's strongest cell:

* ``kind`` is ``TASK_CONFIRM`` and ``channel`` is the job channel;
* ``apply`` is ``A = T_0 + 3 D L - 1 + UPDATE_DELAY``, the last dwell's end
  plus the ``UPDATE_DELAY`` in force when the last round was decided;
* the code phase (epoch, chip, fraction, chip modulo 33) and the carrier
  phase (cycles, fraction) are stated at ``A`` with the offset ``d`` of cell
  ``b`` and carrier rate ``F_s``;
* ``carr_rate`` is ``F_s`` and ``code_rate`` is ``R``;
* for CL, ``cl_count`` is ``z(floor(Q_A / 2^33))``, where ``Q_A`` is ``Q``
  at ``A`` with the load offset. It is 0 for the pilot;
* ``sec_index``, ``cm_state`` and ``cl_state`` are 0.

The lane places both generators of an L2C channel from the loaded chip and
``cl_count``, so a load carries no generator state. The unit forms
``cl_count`` from the CL position of its cells at the last period start,
which is known when the last round is decided. The load sample must
therefore lie in the period after the last dwell for every cell, so for CL
``(UPDATE_DELAY - 1) R`` must be at least ``2^33``.

``EV_CONFIRM``
~~~~~~~~~~~~~~

=========  =======  ===============================================
Field      Bits     Content
=========  =======  ===============================================
channel    7:0      job channel
id         7:0      job id
flags      0        candidate confirmed
flags      1        unsupported signal (E1C on L2), no dwells
flags      2        bad setting, no dwells
flags      3        strongest dwell of the last round at ``m - 1``
flags      6:4      candidate rank
flags      7        strongest dwell of the last round at ``m + 1``
sample     63:0     ``T_0``, or ``T_c`` when no dwell ran
arg 0      3:0      rounds run ``D``
arg 0      7:4      detections
arg 0      11:8     rounds with a bad sample
arg 0      14:12    strongest cell ``b`` of the strongest dwell of the last round
arg 0      15       code fault, no dwell reported (Code parity)
arg 0      31:16    candidate code point
arg 1      14:0     bit ``j`` set when round ``j`` was a detection
arg 1      30:16    bit ``16 + j`` set when round ``j`` had a bad sample
arg 2      31:0     I accumulator of cell ``b`` in that dwell, sign-extended
arg 3      31:0     Q accumulator of cell ``b`` in that dwell, sign-extended
=========  =======  ===============================================

The event is held on ``o_event_valid`` until ``i_event_ready``. Events of
different groups leave in the order their tasks finish. When two finish in
the same cycle the order is round robin and free.

CL stage
~~~~~~~~

A CM search places the code phase within one CM period, but the CL code is
75 CM periods long. After a CM candidate is confirmed, the task therefore
tests the 75 CL positions that agree with it, one CM period apart, in the
same group. The stage follows a confirmed candidate of a CM job and the
confirmed CM candidate of a handover (below), and only its success hands a
state load to the loop engine.

The stage requires ``CL_LEN = 75 CODE_LEN``. A CM job or a handover that
does not meet it, or whose ``L`` is below 256, tests no candidate and ends
with one event that has the ``bad setting`` flag set and no dwells.

Cells. We write ``b`` for the strongest cell and ``s`` for the bin step of
the strongest dwell of the CM stage's last round, and ``P_k`` for the powers
of that dwell. The CM cells are half a composite chip apart, so the signal
can lie a quarter chip from cell ``b`` and lose a quarter of its CL
amplitude there. The stage therefore moves a quarter chip toward the
stronger neighbour of ``b``. Every cell of the stage sits at

``d_cl = 8 (b - 4) + 4`` when ``P_(b+1) > P_(b-1)``, and
``d_cl = 8 (b - 4) - 4`` otherwise,

where a neighbour outside the group (``P_(-1)`` or ``P_8``) counts as 0, so
equal neighbours move the stage down. Every cell uses the carrier rate
``F_s``, and every phase is stated from the same reference as in the CM
stage, so the stage continues the CM search's phase model. A cell's known
flag is always set. Its replica is the CL chip at odd composite chips and 0 at even
ones, and its generator steps and reloads as in Correlator arithmetic.

Start. When the CM stage's event has been taken the task takes
``T_cl = T_s + START_LEAD + 128``, where the 128 samples cover the
placement of eight generators by the shared jump engine. It states the start
phases at ``T_cl`` and places the generators of the first dwell. If these
steps are not done before the tick of ``T_cl`` it takes a new ``T_cl`` the
same way. ``T_cl`` is not aligned to a code period and is reported as the
event's sample.

Dwells. Dwell ``j`` (from 0) covers the ``L`` samples ``T_cl + j L`` to
``T_cl + (j + 1) L - 1``, back to back, with the CM stage's ``L``. The
accumulators restart at every dwell and the code and carrier phases run on.
At the first sample of dwell ``j`` cell ``k`` tests candidate
``c = 8 (j mod 10) + k``, read as ``c - 75`` when it is 75 or more, so ten
dwells test every candidate once and cells 3 to 7 of the tenth repeat
candidates 0 to 4. The cell's generator is placed at that sample at the CL
position

``p = ((c + e_j - e_cl) mod 75) CODE_LEN + floor(chip_j / 2)``

with ``chip_j`` and ``e_j`` the chip and epoch at ``T_cl + j L`` with offset
``d_cl``, ``e_cl`` the epoch at ``T_cl``, and the epoch difference taken modulo
2^16. Its state is ``CL_INIT`` stepped ``p`` times and its count is ``p``.
Candidate ``c`` therefore claims that the CM period holding the cells at
``T_cl`` is CL period ``c``. The unit places the generators of a dwell
during the dwell before it, which ``L >= 256`` allows.

Decision. Each dwell is decided as in Decision, with the strongest cell and
the threshold test. Ten dwells form a sweep, and sweep ``n`` holds dwells
``10 n`` to ``10 n + 9``. The strongest dwell of a sweep is the one with the
largest ``P_b``, and on equal powers the earlier dwell wins. The sweep
passes when its strongest dwell passes, and it is a detection when it
passes and none of its ten dwells contains a bad sample. The stage runs
sweeps under the M-of-N rule of the CM stage (the job's ``confirm_m``,
``confirm_n`` and ``confirm_thr``, or ``REACQ_CTRL`` for a handover). The
found candidate ``c*`` is the candidate of the strongest cell of the
strongest dwell of the last sweep.

Load. When the stage confirms after ``D`` sweeps it hands one state load to
the loop engine before its event. The load is that of the CM stage, stated
at ``A = T_cl + 10 D L - 1 + UPDATE_DELAY`` with the offset ``d_cl`` and
rate ``F_s`` above, with these fields:

* ``kind`` is ``TASK_CONFIRM`` after a job and ``TASK_HANDOVER`` after a
  handover;
* ``cl_count`` is ``((c* + e_A - e_cl) mod 75) CODE_LEN + floor(chip_A / 2)``
  with ``chip_A`` and ``e_A`` the loaded chip and epoch;
* ``cm_state``, ``cl_state`` and ``sec_index`` are 0.

A stage that rejects ends with its event and no load, and a job task does
not go on to its next candidate.

Time. A stage runs at most ``N_d`` sweeps of ten dwells. Counted from the
sample at which the CM stage's event is taken, it ends within
``START_LEAD + 128 + 10 N_d L`` samples, plus that lead again for every
missed start and the cycles of its last decision. With ``L`` one CM period
(20 ms) that is 0.6 s for ``N_d = 3`` and 3.0 s for ``N_d = 15``, before the
load's ``UPDATE_DELAY``.

``EV_CL_DONE``
~~~~~~~~~~~~~~

A job's CL stage ends with one ``EV_CL_DONE`` (0x1A) event. Its fields are
those of ``EV_CONFIRM`` with these changes:

=========  =======  ===============================================
Field      Bits     Content
=========  =======  ===============================================
flags      0        CL phase found, with a state load
flags      3, 7     0
flags      6:4      rank of the confirmed CM candidate
sample     63:0     ``T_cl``
arg 0      3:0      sweeps run ``D``
arg 0      7:4      detections
arg 0      11:8     sweeps with a bad sample
arg 0      14:12    strongest cell of the strongest dwell of the last sweep
arg 0      22:16    its candidate ``c*``
arg 0      31:23    0
arg 1      14:0     bit ``n`` set when sweep ``n`` was a detection
arg 1      30:16    bit ``16 + n`` set when sweep ``n`` had a bad sample
=========  =======  ===============================================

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

A request that sets the flag also stores its estimate for the channel,
replacing the one stored before. Only the fields that a task reads are
stored: ``sample``, ``carr_cycles``, ``carr_frac``, ``carr_rate``, ``epoch``,
``chip``, ``code_frac``, ``code_rate`` and ``cl_count``, 275 bits a channel. A reacquisition request that leaves a
pending handover in place stores nothing. A served request starts a task
with the estimate stored last for its channel and is counted in ``SERVED``.
When a new request of the same channel arrives in the cycle its flag is
served, the task runs the earlier estimate and the new request stays
pending.

A handover request names the L2C channel to be handed over (the target) and
carries the estimate of its paired L1C channel. A handover task whose target
is not IDLE or LOST in its first cycle runs no dwell and ends with one
``EV_HANDOVER_ABORT`` (below). The same check is made before each CM
candidate. A handover repeated after its refused load (Reruns) makes the same
checks. The lane's refusal leaves the target as it was, so the target of a
repeated handover is still IDLE or LOST unless something else, such as a
host start, has moved it since, and such a target is not loaded.

An abort names the target channel. It clears a pending handover of that
channel and stops a running handover task of that channel, in the same
cycle. Either produces one ``EV_HANDOVER_ABORT`` and no load. A handover
that has been granted but has not started yet counts as running, so an abort
in the grant cycle or in the two cycles after it stops the task in its first
cycle (arg 0 of 1). An abort that finds neither is ignored, and so is an
abort that arrives after the running task has handed over its load or while
its last event waits. An abort that
arrives while an earlier event of the task waits stops the task once that
event has been taken. Because the unit holds one task per channel,
a handover that is pending while another handover of the same channel runs
is cleared together with it, and the abort then produces two events.

Reacquisition tasks
~~~~~~~~~~~~~~~~~~~

A served reacquisition request runs one search around the stored estimate,
on the channel's band (``CFG`` band). The search covers eight code offsets
and three carrier rates with the dwells, correlators and M-of-N rounds of a
confirmation. A channel set to L1C is searched on the pilot, a channel set to
E1 on E1C and a channel set to L2C on CL. An E1 search follows every rule of
the pilot below, with the E1C replica and the E1 threshold.

The estimate gives the sample ``B``, the carrier phase (``carr_cycles``,
``carr_frac``), the carrier rate ``F_e``, the ``epoch``, ``chip`` and
``code_frac``, the code rate ``R`` and, for CL, ``cl_count``. The other
estimate fields are not used. The phase fields are
the phase at ``B``. The loop engine sets ``B`` to the sample after the last
sample of the dump that the estimate comes from, so the phase fields, which
are the state after that dump, describe ``B`` with no sample added or
dropped, and the unit states them at ``B`` as they are. The task takes its settings from the registers when
it starts:

* the dwell ``L`` from ``REACQ_DWELL`` for the L1C pilot, from
  ``REACQ_DWELL_E1`` for E1C and from ``REACQ_DWELL_L2`` for CL;
* the frequency step ``W`` from ``REACQ_STEP``;
* ``M``, ``N_d`` and the threshold ``t`` from ``REACQ_CTRL``.

A task with ``M = 0``, ``M > N_d``, ``L < 16`` or ``R = 0`` ends with one
event that has the ``bad setting`` flag set and no dwells.

Phases. We write ``C`` for the code period in chips as in Candidate
(``CODE_LEN`` for the pilot and E1C, twice ``CODE_LEN`` composite chips for
CL) and
``e = T - B``, which must be less than 2^32. The code phase at a sample
``T`` and cell offset ``d`` is stated from

``Q = (epoch C + chip) 2^32 + code_frac + R e + d 2^28``

exactly as in Phase at a sample (code fraction, chip, epoch modulo 2^16 and
chip modulo 33). The estimate's ``chip`` must be below ``C``. The carrier
rate of bin step ``s`` is ``F_s = F_e + s W``, modulo 2^32. The carrier
phase at ``T`` is ``carr_cycles 2^32 + carr_frac + F_s e`` modulo 2^64, with
``F_s e`` the signed 64-bit product, the cycles in bits 63:32 and the
fraction in bits 31:0.

Cells. For the pilot, cell ``k`` sits at ``d = 4 (k - 4)`` sixteenths of a
chip, so the cells are a quarter chip apart and cover ``-1`` to ``+3/4``
chip around the estimate. For CL the cells keep the confirmation's
``d = 8 (k - 4)``, half a composite chip apart, which covers the same window
of ``-1`` to ``+3/4`` CM chip.

CL generator. The estimate's ``cl_count`` belongs to CM chip
``floor(K_e / 2)``, where ``K_e = epoch C + chip``, and its ``cl_state`` is
not used. The generator at a later CM chip ``n`` is ``CL_INIT`` stepped
``(cl_count + n - floor(K_e / 2)) mod CL_LEN`` times, which is also its
count. Every cell starts at ``T_0`` with the generator at
``n_0 = floor(Q / 2^33)`` (``Q`` at ``T_0`` and ``d = 0``), placed by the
jump engine as for a confirmation, and the load's ``cl_count`` is the count
at ``floor(Q_A / 2^33)``. This rule takes the place of ``z`` and ``c0``,
which belong to a CL job.

Dwells and decision. From here the task follows the Dwells, Correlator
arithmetic and Decision sections with these phases, cells and rates:
``T_m`` and ``T_0`` are found in the same way after ``load_busy`` is clear,
dwell ``j`` uses ``F_s`` with ``s = (j mod 3) - 1``, and the rounds end on the
same M-of-N rule.

Signals in one search. Every dwell of a task, the fine dwell included, starts
on an epoch of the channel's own code and lasts the channel's own dwell
setting. With the reset values that is one code period, so no dwell holds a
secondary code or E1B symbol edge. Tasks of L1C, E1 and L2C channels share
nothing but the pipelines, so channels of every signal can be in REACQ at
once.

Fine dwell. The quarter-chip cells can leave the signal an eighth of a chip
from cell ``b``, which is outside the early-late range of the narrower arm
spacings. A found estimate therefore gets one more dwell, on cells a
sixteenth of a CM chip apart around cell ``b``, before its load. We write
``b`` and ``s`` for the strongest cell and the bin step of the strongest
dwell of the last round, and ``d_b`` for the offset of cell ``b``. The fine
dwell runs as follows:

* Once the last round is decided and ``load_busy`` is clear, the task takes
  a new ``T_m = T_s + START_LEAD``. The fine dwell starts at ``T_f``, the
  first sample at or after ``T_m`` whose ``Q mod (C 2^32)`` at ``d = 0`` is
  below ``R``, so it starts a code period as the first dwell does. A missed
  start takes a new ``T_m`` in the same way.
* It covers the ``L`` samples ``T_f`` to ``T_f + L - 1`` at the rate ``F_s``.
* Cell ``k`` sits at ``d_f = d_b + (k - 4)`` for the pilot and at
  ``d_f = d_b + 2 (k - 4)`` for CL, so the cells cover ``-1/4`` to ``+3/16``
  CM chip around cell ``b``.
* Every cell starts at ``T_f`` as in Correlator arithmetic, with its code
  phase stated for ``d_f``, the carrier fraction of ``F_s`` stated for
  ``T_f`` and, for CL, the known flag and the generator at ``n_0`` taken at
  ``T_f``.

The fine dwell is not tested against the threshold and is not counted as a
round. Fine cells whose offsets fall between the same two samples see the
same replica, so equal powers come in runs. With ``k_lo`` the lowest and
``k_hi`` the highest cell that has the largest power, the load is given by
``b_f = floor((k_lo + k_hi + 1) / 2)``, the middle of them rounded up. The
task then hands one state load to the loop engine before its event, stated
as in State load with these phases:

* ``kind`` is ``TASK_REACQ`` and ``channel`` is the request's channel;
* ``apply`` is ``A = T_f + L - 1 + UPDATE_DELAY``;
* the code and carrier phases are stated at ``A`` with the offset ``d_f`` of
  cell ``b_f`` and the rate ``F_s``;
* ``carr_rate`` is ``F_s`` and ``code_rate`` is ``R``;
* for CL, ``cl_count`` is the count of the CL generator above at CM chip
  ``floor(Q_A / 2^33)``, and it is 0 for the pilot;
* ``sec_index``, ``cm_state`` and ``cl_state`` are 0.

The fine cells of a CL search reach 2.5 composite chips behind the centre,
so for CL ``(UPDATE_DELAY - 1) R`` must be at least ``5 2^31``, which
replaces the bound given in State load.

Code error at the load. Without noise the strongest quarter-chip cell is the
one nearest the signal, so the signal lies within 1/8 chip of cell ``b`` and
inside the fine cells. The nearest fine cell is then within 1/32 chip of the
signal for the pilot and within 1/16 composite chip for CL. The correlation
of sampled codes is flat across one sample, and ``b_f`` is the middle of the
flat run that holds the signal. With ``w`` the code advance of one sample,
the load's code phase therefore lies within that figure of the signal when
``w`` is much shorter than a fine cell, and otherwise within the smaller of
``w`` and ``w / 2 + 1/16`` chip, plus the drift of the code rate error over
the ``A - T_f - L/2`` samples from the middle of the fine dwell to the load. For the pilot at 16 samples a chip the bound is one
sample (1/16 chip), the arm offset of the narrowest spacing (``S1`` of 1),
so both early and late arms stay on the main peak and the load lands inside
the pull-in range of every spacing that ``CFG`` allows. At four samples a
chip (the reduced builds) the bound is 3/16 chip.

Time. Counted from the sample at which the last round is decided, the fine
dwell starts within ``START_LEAD + P`` samples when its start is not missed
(``START_LEAD`` of 228 or more, Dwells). Counted from a task's start, the
load's apply sample is then within
``2 START_LEAD + 2 P + (3 N_d + 1) L + UPDATE_DELAY`` samples, plus the
samples of the two decisions. With ``L`` and ``P`` one code period and
``N_d = 3`` that is 12 code periods, 120 ms for the L1C pilot, 48 ms for
E1C and 240 ms for CL. The loop engine's REACQ bound (Loss recovery) counts ``REACQ_TIMEOUT``
dumps and does not change, but ``REACQ_TIMEOUT`` must cover this time for a
found estimate to be loaded inside its attempt.

A task that fails produces its event and no load. The loop engine counts its
own attempts and time-outs, so the unit does not repeat a failed search.

``EV_REACQ_DONE``
~~~~~~~~~~~~~~~~~

The event has the fields of ``EV_CONFIRM`` with these changes:

=========  =======  ===============================================
Field      Bits     Content
=========  =======  ===============================================
channel    7:0      request channel
id         7:0      0
flags      0        estimate found, with a state load
flags      6:4      0
sample     63:0     ``T_0``, or ``B`` when no dwell ran
arg 0      15       code fault, no dwell reported (Code parity)
arg 0      18:16    fine cell ``b_f`` of the load when found, otherwise 0
arg 0      31:19    0
=========  =======  ===============================================

Handover tasks
~~~~~~~~~~~~~~

A handover task searches the target's CM code on L2 at the code phase and
Doppler of the paired L1C channel, in two stages. The CM stage tests the two
CM candidates that the L1C epoch allows, one after the other, and the CL
stage then resolves the CL phase of the confirmed one. Only a found CL phase
hands a state load to the loop engine. The task takes its settings from the
registers when it starts:

* the dwell ``L`` from ``REACQ_DWELL_L2`` and the frequency step ``W`` from
  ``REACQ_STEP``;
* ``M``, ``N_d`` and the threshold ``t`` from ``REACQ_CTRL``;
* the intermediate frequencies ``IF_1`` and ``IF_2`` from ``HO_IF_L1`` and
  ``HO_IF_L2``.

A task with ``M = 0``, ``M > N_d``, ``L < 256``, ``R = 0`` or ``CL_LEN``
other than ``75 CODE_LEN`` (the target's fields) ends with one
``EV_HANDOVER_DONE`` that has the ``bad setting`` flag set and no dwells.
E1 has no handover. The loop engine never asks for one, and a handover whose
target is set to E1 ends in the same way, with ``loaded`` clear in its end
report, so it neither runs a dwell nor reads the channel. When such a target
is not IDLE or LOST, the task ends with ``EV_HANDOVER_ABORT`` instead, as any
handover does.

Carrier. The L2 carrier rate is formed from the L1C rate ``F_e`` as

``F_c = IF_2 + ((F_e - IF_1) 3346727763 + 2^31) >> 32``

modulo 2^32, where ``F_e - IF_1`` is taken modulo 2^32 as a signed 32-bit
value, the product is exact and the shift is arithmetic. The constant is
``60/77`` times 2^32, rounded. The bins are ``F_s = F_c + s W`` modulo 2^32
for ``s`` of -1, 0 and +1. The carrier phase is zero at the estimate's
sample ``B`` (Reacquisition tasks), as it is at
the capture start of a confirmation.

Code. Code rates in chips per second scale alike on both bands, so the CM
stage uses the L1C code rate ``R`` for composite chips. An L1C epoch is half
a CM period, so the CM period can start at either of the two L1C epochs that
it spans. With ``C = 2 CODE_LEN`` (the target's ``CODE_LEN``, which must
equal the L1C channel's) and ``e = T - B``, candidate ``h`` (0 or 1) is
stated from

``Q = (h CODE_LEN + chip) 2^32 + code_frac + R e + d 2^28``

exactly as in Phase at a sample, with the estimate's ``chip`` (below
``CODE_LEN``) and ``code_frac``. The estimate's epoch, carrier phase and
generator fields are not used.

CM stage. Candidate 0 is tested first and candidate 1 only when candidate 0
is rejected. Each follows the Dwells, Correlator arithmetic and Decision
sections with this ``Q``, the CM cells of a confirmation
(``d = 8 (k - 4)``, half a composite chip apart) and the bins above, and
each produces one ``EV_HANDOVER_CM``. A confirmed candidate goes on to the
CL stage, whose event is ``EV_HANDOVER_DONE`` and whose load has kind
``TASK_HANDOVER`` and the target channel. A task whose two candidates are
rejected ends with the second ``EV_HANDOVER_CM``.

The target must still be IDLE or LOST when the load is handed over. If it is
not, the task hands over no load and ends with ``EV_HANDOVER_ABORT``
instead of ``EV_HANDOVER_DONE``.

Time. Each CM candidate takes at most ``START_LEAD`` plus one code period to
its first dwell, and ``3 N_d L`` samples of dwells. With the CL stage, a
handover therefore ends within ``3 START_LEAD + 128 + 2 P + 16 N_d L``
samples of its start plus the load's ``UPDATE_DELAY``, where ``P`` is the
code period in samples, unless a start is missed or an event waits. With ``L`` and ``P`` one CM period
(20 ms) that is 1.0 s for ``N_d = 3`` and 4.84 s for ``N_d = 15``.

Handover events
~~~~~~~~~~~~~~~

``EV_HANDOVER_CM`` (0x1B) has the fields of ``EV_REACQ_DONE``, with
flags 0 set when the candidate is confirmed, flags 6:4 holding ``h`` and
arg 0 bits 18:16 of 0, since a CM stage runs no fine dwell.
``EV_HANDOVER_DONE`` has the fields of ``EV_CL_DONE``, with the target
channel, id 0 and flags 6:4 holding ``h``. When no dwell ran its sample is
``B`` and its arguments are 0.

``EV_HANDOVER_ABORT`` has the target channel and these fields, all others 0:

=========  =======  ===============================================
Field      Bits     Content
=========  =======  ===============================================
sample     63:0     ``B`` of the stopped task, or 0 for a pending handover
arg 0      1:0      0 pending handover cleared, 1 running task stopped,
                    2 target not IDLE or LOST
=========  =======  ===============================================

A stopped task waits until its correlators, decision, propagation and
generator placements have drained before its event, so nothing of it
remains when the group takes its next task.

End of a handover
~~~~~~~~~~~~~~~~~

The unit reports the end of every handover to the loop engine, which times
its retries from the report and keeps one handover of a target in flight.
The report is a one-cycle pulse on ``o_hend_valid`` with these fields:

==========  ==================================================================
Field       Content
==========  ==================================================================
``target``  the handover's target (L2C) channel
``loaded``  set when the handover posted its state load on ``o_load_valid``
==========  ==================================================================

A handover task ends with one last event, which is one of these:

* ``EV_HANDOVER_DONE`` with flag 0 set, after its load was posted
  (``loaded`` set);
* ``EV_HANDOVER_DONE`` with flag 0 clear, when the CL stage rejects or the
  task has a bad setting;
* the second ``EV_HANDOVER_CM``, when both CM candidates are rejected;
* ``EV_HANDOVER_ABORT``, when an abort stops the task or the target is not
  IDLE or LOST at the start, before a CM candidate or at the load.

The report is asserted in exactly the cycle in which that last event first
appears on ``o_event`` with ``o_event_valid`` high, and in no other cycle, so
it waits with the event while ``i_event_ready`` holds earlier events back. A
task that posted its load reports at least one cycle after the load's
``o_load_valid`` pulse, and ``loaded`` tells the engine that a load applied
or refused by the lane is still to come. A pending handover that an abort
clears before it starts reports in the same way, with its
``EV_HANDOVER_ABORT`` (arg 0 of 0) and ``loaded`` clear.

Every handover task reports exactly once, at its end. A rerun of a refused
handover load is a task of its own, so a refused load is followed by a
second report when the rerun ends. A handover request that finds the
handover flag of its target already set joins the pending handover and adds
no report. Confirmation and reacquisition tasks never report.

Since the unit holds one task per channel and one flag per channel, at most
one handover of a target is pending or running at a time. A handover request
replaces a pending reacquisition of its target. A handover never loads a
target that tracks, because it checks that the target is IDLE or LOST at its
start, before each CM candidate and at its load.

Reruns
~~~~~~

The lane refuses a state load whose apply sample has passed, and the loop
engine raises ``EV_LOAD_LATE``. When the refused load came from this unit the
engine pulses ``i_rerun_valid`` for one cycle with the load's channel on
``i_rerun_channel``. The pulse repeats the channel's last task, which is the
last task started for the channel, from the queue or from a request. A
rerun does not change it, and a pulse for a channel that has run no task
since reset is ignored.

When the last task was a confirmation, the pulse sets the channel's rerun
flag. A flag that is already set stays set, so pulses do not add up. A
served rerun flag clears and starts the confirmation again from rank 0, with
the same job fields and candidate list and a fresh ``T_0`` picked as above.
It is counted in ``RERUNS`` when it starts.

When the last task was a reacquisition or a handover, the pulse acts as a
new request of that kind for the channel that carries the estimate stored
last for it, under the rules of Requests from the loop engine. It is applied
after the served flag clears and before the requests of the same cycle. It is
counted in ``RERUNS`` in the cycle of the pulse. ``SERVED`` counts the flag
once when it is served, as for any flag. A pulse or a request that finds the
flag already set adds nothing to ``SERVED``, and a request that sets the flag
again after it was served (for example the loop engine's next attempt after
``REACQ_TIMEOUT``) is counted once more when it is served.

A repeated task produces its own events and load exactly like the first
run.

Code ownership
~~~~~~~~~~~~~~

A task reads its channel's code from the code memory or its generator
settings. ``o_code_busy`` has one bit per channel, set while the channel is
named by a running task, by a queue entry that will start a task, by a
request flag or by a rerun flag, and in the cycles between a grant and the
start of its task. The top level refuses a host code load into a channel
whose bit is set, as it does for a channel whose code an acquisition job
holds.

Code parity
~~~~~~~~~~~

Only pilot tasks read the code memory. These are the confirmation of an L1C
pilot or E1C job and the reacquisition of a channel set to L1C or E1, with
its fine dwell. An E1 task reads the E1C chips from the pilot half of the
channel's words. CM, CL and handover tasks use their generators, read no
code memory and have no parity rule. Every rule below holds for E1 tasks as
it does for L1C.

The unit checks the parity of every word that returns to a pilot task while
the task fetches its start words, waits for ``T_0`` or runs its dwells, the
fine dwell included. These are the words that can enter the window. A word
is bad when the parity of either half fails, as for a tracking read. The
unit sees a read in the cycle in which its word returns (``i_cr_rvalid``),
and ``T`` below is the sample of that cycle. A word that returns after the
task has left its dwells (a word fetched ahead while the last round was
decided) is used by no dwell. It is dropped and not checked.

A bad read ends the current attempt at the candidate at once. Every dwell of
the attempt since its ``T_0`` is discarded, so its rounds, detections and bad
rounds count for nothing, are not reported and make no state load. The
first bad read of a task then does the following:

* The unit raises one ``EV_PARITY`` with the task's channel, the sample
  ``T``, argument 0 of 1 and argument 1 holding the index of the word in the
  channel's code area (0 for chips 0 to 31). The loop engine's
  ``EV_PARITY`` has argument 0 of 0.
* The unit raises the reload request of the channel's lane slot at the first
  frame start after the bad read, so the slot's request is high from the
  sample after ``T`` and the lane's reload flag rule holds for the slot's
  dumps up to the report. The request is raised whatever the slot's
  failed-reload hold. A request that is already high stays high. The DMA
  repeats the channel's last code load as for a tracking read.
* The task waits for the first reload report of its lane and slot that comes
  after that frame start. A report in the cycle of the frame start itself
  does not count, and the request stays high for the next reload.
* On a successful report the task takes a new ``T_m`` by the rules of
  Dwells, with ``T_s`` the sample of the cycle after the report, and tests
  the same candidate again from its first dwell with rounds and detections
  from zero.

A task has one reload. A bad read after it raises its ``EV_PARITY`` but no
reload request. Such a read, or a failed report (``ok`` 0), ends the task
with a code fault:

* The task produces the candidate's ``EV_CONFIRM`` or ``EV_REACQ_DONE`` with
  arg 0 bit 15 set and makes no state load.
* Every dwell result field of the event is 0. These are flags 0, 3 and 7 and
  arg 0 bits 3:0, 7:4, 11:8, 14:12 and 18:16, and arguments 1 to 3. The
  channel, id, rank and code point are reported as usual.
* The sample is the ``T_0`` of the attempt that read the bad word. When that
  attempt had run no dwell the sample is ``T_c`` for a confirmation and
  ``B`` for a reacquisition. A failed report takes the attempt of the first
  bad read.
* A confirmation task tests no further candidate. A reacquisition task ends
  as a failed one, so the loop engine's attempts and time-outs apply.

A code fault counts in neither ``CONFIRMED`` nor ``REJECTED``. A
reacquisition with a code fault counts in ``REACQ_FAILED``. The discarded
dwells add nothing to ``BAD_DWELLS``.

The ``EV_PARITY`` events of a group wait in a buffer of two entries and
leave on the unit's event output ahead of the group's later events, so none
is dropped and none holds up the task. The DMA sets ``ERR_STATUS`` bit 3
when it takes one. While the task waits for its report it keeps its group,
and the channel's ``o_code_busy`` bit stays set.

Registers
~~~~~~~~~

The window is 0x0500 to 0x05FF. Offsets below are from 0x0500. Any other
offset returns an error. Writes to read-only registers are ignored.

=======  ==================  ======  ======  =============================================
Offset   Name                Access  Reset   Fields
=======  ==================  ======  ======  =============================================
0x00     ``START_LEAD``      RW      16      15:0 samples from a task's start to its first dwell
0x04     ``STATUS``          RO      0       7:0 groups busy, 9:8 results queued
0x08     ``REQ_PENDING``     RO      0       bit ``c`` set while channel ``c`` has a request flag
0x0C     ``REQ_HANDOVER``    RO      0       bit ``c`` set when that request is a handover
0x10     ``CONFIRMED``       RO      0       candidates confirmed
0x14     ``REJECTED``        RO      0       candidates rejected after their dwells
0x18     ``BAD_DWELLS``      RO      0       rounds that contained a bad sample
0x1C     ``SKIPPED``         RO      0       queued results that started no task
0x20     ``SERVED``          RO      0       request flags served, one for each task started from a flag
0x24     ``RERUN_PENDING``   RO      0       bit ``c`` set while channel ``c`` has a rerun flag
0x28     ``RERUNS``          RO      0       reruns started
0x2C     ``REACQ_DWELL``     RW      163680  31:0 samples in a reacquisition dwell
0x30     ``REACQ_STEP``      RW      13120   31:0 carrier rate step between bins, 2^-32 cycle per sample
0x34     ``REACQ_CTRL``      RW      0x8032  3:0 ``M``, 7:4 ``N_d``, 15:8 threshold ``t`` (Q4.4)
0x38     ``REACQ_FOUND``     RO      0       reacquisition tasks that handed over a load
0x3C     ``REACQ_FAILED``    RO      0       reacquisition tasks that ended without a load
0x40     ``REACQ_DWELL_L2``  RW      327360  31:0 samples in a CL reacquisition dwell and a handover dwell
0x44     ``HO_IF_L1``        RW      0       31:0 L1 intermediate frequency, signed, 2^-32 cycle per sample
0x48     ``HO_IF_L2``        RW      0       31:0 L2 intermediate frequency, signed, 2^-32 cycle per sample
0x4C     ``REACQ_DWELL_E1``  RW      65472   31:0 samples in an E1 reacquisition dwell
=======  ==================  ======  ======  =============================================

Counters are 32 bits and wrap. ``CONFIRMED`` and ``REJECTED`` count the
candidates of confirmation tasks only, and ``BAD_DWELLS`` counts the rounds
and sweeps of every kind that contained a bad sample.
At 16.368 MHz the reset of ``REACQ_DWELL`` is one L1C code period, that of
``REACQ_DWELL_E1`` one E1C period (4 ms), that of ``REACQ_DWELL_L2`` one CM
period and that of ``REACQ_STEP`` 50 Hz.

No single read shows the unit idle. A granted queue head leaves the queue one
cycle before its group shows busy in ``STATUS``, and a granted request or
rerun clears its flag two cycles before. The unit is idle when
``REQ_PENDING`` and ``RERUN_PENDING`` read 0 and two later reads of
``STATUS`` both read 0 in bits 9:0. The order relies on register reads
being at least four cycles apart, as the register slave makes them.
