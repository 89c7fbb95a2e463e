Loop engine
-----------

The loop engine closes the carrier and code loops of every channel. It takes
the dumps of both lanes in dump order and runs one fixed program per dump on a
single sequenced datapath: a 20-stage CORDIC, one pipelined multiplier, one
adder, a log2 unit and a one-port state RAM with one word per channel. The
program computes the discriminators and indicators, runs the loop filters and
the channel state machine, posts the update for the channel's lane and pushes
one correlator record. Host commands, reload reports of the DMA and state
loads from the verification unit run as one-cycle programs on the same
sequencer. The secondary-code match runs as a background task beside it.

The engine never waits on the DMA or the verification unit. A correlator
record or an event is a one-cycle push, and a push that finds the DMA not
ready is lost there (the DMA counts it).

Dump order
~~~~~~~~~~

When the sequencer is free it starts, in this order of priority, the oldest
queued command, the oldest reload report (see Errors), an applied report (see
State loads), the oldest queued state load, or the dump at the head of one of
the lane FIFOs. Between the two FIFO heads it takes the smaller dump
sample, and lane 0 on a tie. Each lane FIFO is already in slot order within a
sample, so dumps are served by sample, then lane, then slot.

A lane 1 dump can reach its FIFO head before a lane 0 dump of the same
sample, because the lanes run their slots side by side. While the lane 0 FIFO
is empty, a lane 1 dump of the current sample is therefore held until the
frame cycle in which the dump of the last populated lane 0 slot would reach
the head (frame cycle ``CHANNELS/2 + 5``). A lane 1 dump of an earlier sample
is not held.

Accumulator ``a`` of a dump is the I and accumulator ``a+6`` the Q of arm
``a``, in the arm order VE, E, P, L, VL, D. We write ``IE``, ``QE`` and so on
for the accumulators, as signed 32-bit values.

A dump is dropped without a record when its channel is IDLE or ERROR, or
when its channel is in PULL_IN, TRACK or COAST while a state load of the
channel is posted (see State loads). After an applied report, a dump whose
sample is before the load's apply sample is also dropped without a record,
because its integration ran on the state before the load. The first dump that is kept after the report ends
this rule. Every other dump is kept. The integration of a kept dump is taken
to begin one sample after the channel's previous dump, or at the load's
apply sample for the first dump kept after an applied report.

Channel set of a dump
~~~~~~~~~~~~~~~~~~~~~

The loop engine runs the program of a dump under the set in force during its
integration, so a set that applies at a dump boundary governs the dumps after
that boundary. The dump that ends at the boundary runs under the set it
replaced. This holds for every read of the channel window in a dump's
program: the loop profile, the signal, ``CODE_LEN``, ``DUMP_CHIPS`` and
``SEC_LEN``, and through them the C/N0 offset, the end of an epoch, the E1
length check, the sign rules and whether the dump can raise handover
requests. A window queued for a secondary-code match keeps the ``SEC_LEN`` of
the dump that queued it.

The register block keeps these fields of the set that a boundary replaced,
with the low 16 bits of the boundary's sample, until the dump of that
boundary starts its program. A dump takes the kept fields while they are
held, and the dump whose sample matches releases them. The dump of a boundary
must therefore start its program before the channel's next boundary applies
another set. This holds while the engine takes each dump before its channel's
next dump ends, which the updates need anyway, and an assertion checks it.

Reads that belong to no dump use the applied set. These are the length
check of starts and state loads (see Channel state machine) and the search
for handover targets among all channels.

Notation
~~~~~~~~

All values are integers. ``>>`` is an arithmetic shift right (floor).
``sat32(x)`` clamps ``x`` to the signed 32-bit range and ``wrap32(x)`` keeps
the low 32 bits as a signed value. Angles are in cycles times 2^32 and wrap
modulo 2^32, so a phase of ``+1/2`` cycle is ``-2^31``.

The multiplier forms ``M_s(a, b) = (a b + 2^(s-1)) >> s`` for a shift ``s``
of 8, 29, 31 or 32, rounding half up. Its word result is ``M_s`` saturated to
signed 32 bits, and its wide result ``M_s`` saturated to signed 64 bits.

CORDIC
~~~~~~

The CORDIC runs 20 iterations on 36-bit signed ``x`` and ``y``.

Vectoring ``V(X, Y)`` of two signed 32-bit inputs returns a raw magnitude
``R`` and an angle ``z``:

#. ``x = 4 X``, ``y = 4 Y``, ``z = 0``.
#. When ``x < 0``: ``x = -x``, ``y = -y``, and ``z = 2^31`` in the atan2 mode
   or ``z = 0`` in the Costas mode.
#. For ``i = 0 .. 19``, from the old values: when ``y >= 0``,
   ``x += y >> i``, ``y -= x >> i``, ``z += A_i``; otherwise
   ``x -= y >> i``, ``y += x >> i``, ``z -= A_i``.
#. ``R = x >> 2`` and the angle is ``wrap32(z)``.

``A_i = round(atan(2^-i) 2^32 / 2 pi)``, so ``A_0 = 536870912`` and
``A_19 = 1304``. ``R`` carries the CORDIC gain ``K = 1.6467602581``. The
Costas mode returns ``atan(Y/X)`` in ``[-1/4, +1/4]`` cycle, and the atan2 mode
returns the full angle.

Division ``Q(N, D)`` of a numerator by a divisor ``D >= 0`` starts with
``y = N``, ``z = 0`` and, for ``i = 0 .. 19``, when ``y >= 0`` sets
``y -= D >> i``, ``z += 2^(30-i)``, and otherwise ``y += D >> i``,
``z -= 2^(30-i)``. The quotient is ``z`` in Q2.30. Wherever the divisor can
be zero the result is defined as 0 below.

Discriminators
~~~~~~~~~~~~~~

Every kept dump, good or bad, computes the following. ``sync`` is the sync
bit of the dump's own status, that is the state the lane wiped the dump with.

* Envelopes: ``Re = V(IE, QE).R``, ``Rl = V(IL, QL).R``, and
  ``(Rp, theta) = V(IP, QP)`` in the Costas mode before sync and the atan2 mode
  after it.
* PLL: ``theta``.
* FLL: 0 when the channel has no previous good prompt. Otherwise
  ``d = wrap32(theta - theta_prev)``, and before sync a ``d`` above ``2^30``
  or below ``-2^30`` has bit 31 inverted (it moves by half a cycle into
  ``[-1/4, +1/4]``). This is the angle of the cross and dot products of the
  two prompts, and before sync it ignores a sign flip between them.
* DLL: ``Q(Re - Rl, Re + Rl)``, or 0 when ``Re + Rl = 0``. It is the
  normalized early-minus-late envelope in Q2.30, positive when the early arm is
  stronger.
* Prompt envelope: ``m = M_31(Rp, 1304065748)``, word result. The constant
  is ``1/K`` in Q1.31.
* Phase-lock indicator: ``c = Q(IP, m)``, or 0 when ``m = 0``;
  ``q = sat32(M_29(c, c) - 2^30)``; ``PLI = min((q + 2^14) >> 15, 32767)``.
  It is ``cos 2 phi`` in Q1.15.

Loop filters
~~~~~~~~~~~~

Each dump uses the loop profile named by the ``CFG`` field of its channel
set. The filter state is a frequency integrator ``w``, an acceleration
integrator ``a``, a code integrator ``k``, and the carrier and code rates
``C0`` and ``K0`` of the last state load. Every multiply below is ``M_32``, word result.

#. ``t0 = M(PLL, PLL_K0)``, ``t1 = M(PLL, PLL_K1)``, ``t2 = M(PLL, PLL_K2)``,
   ``tf = M(FLL, FLL_K)``.
#. ``a' = sat32(a + t2)``.
#. ``w1 = sat32(w + a')`` for a third-order profile, ``w1 = w`` otherwise.
#. ``w' = sat32(sat32(w1 + t1) + tf)``.
#. Carrier rate ``r = sat32(w' + t0)``.
#. Aiding ``g = M(sat32(r - C0), AID_RATIO)``.
#. ``k' = sat32(k + M(DLL, DLL_K1))``.
#. Code rate ``sat32(sat32(sat32(K0 + g) + k') + M(DLL, DLL_K0))``.

The filter state takes ``w'``, ``k'`` and, for a third-order profile,
``a'`` only when the dump posts new rates. A state load sets ``w`` to the
loaded carrier rate, ``a`` and ``k`` to 0, and ``C0`` and ``K0`` to the
loaded rates. ``AID_RATIO`` is the change of code rate per change of carrier
rate, times 2^32 (2,788,867 is 1/1540 for L1 and 3,579,139 is 1/1200 for L2).
Its sign must follow the sign convention of the carrier NCO.

C/N0
~~~~

The estimate is formed from the prompt envelope over a window of ``2^n``
good dumps, where ``n`` is the ``CN0_CTRL`` window field. Each good dump adds
``m`` to the sum ``Sm`` and ``M_8(m, m)`` (wide) to ``Sp``, and counts one.
When the count reaches ``2^n``:

#. ``u = min(Sm >> n, 2^31 - 1)``, ``u2 = M_8(u, u)`` (wide).
#. ``v = (Sp >> n) - u2``, or 1 when that is not positive.
#. ``L(x)`` is the Mitchell log2 in Q6.8. ``L(0) = 0``. Otherwise, with ``e``
   the position of the leading one of ``x``, ``L(x) = 256 e + f``, where
   ``f`` is the 8 bits that follow the leading one (zero-filled on the right).
#. ``b = M_8(L(u2) - L(v), 771)``, word result. 771 is ``10 log10 2`` in
   Q8.8.
#. ``C/N0 = sat32(b + CN0_OFFSET)`` clamped to ``[0, 65535]``, in dB-Hz x 256.

The sums and count then restart at zero. ``CN0_OFFSET`` is the offset field
of ``CN0_CTRL`` for L1C and L2C channels and ``CN0_OFFSET_E1`` for E1
channels. It must be ``10 log10(1 / 2T)`` for a dump of ``T`` seconds (6,909
for 1 ms, 5,368 for 4 ms and 4,349 for 10 ms). The offset is read when the
dump's program starts. The reported C/N0 holds its value between windows and
is 0 after a state load.

With that offset the reading is the C/N0 of the component that the prompt
arm correlates: the pilot, which carries 3/4 of the L1C power and 1/2 of the
E1 power. To report the whole signal, the host adds 320 (1.25 dB) for L1C and
771 (3.01 dB) for E1. The E1 replica differs from the L1C pilot replica as
follows:

=====================================  ==============  ====================
Property                               L1C pilot       E1C (3:1 replica)
=====================================  ==============  ====================
mean square of the replica             1               5/2
pilot share of the signal power        3/4             1/2
correlation with the true waveform     1               ``(3a + b) / 2`` = 1.5810
loss against a matched replica         0               0.001 dB
=====================================  ==============  ====================

Here ``a = sqrt(10/11)`` and ``b = sqrt(1/11)``. The loss is
``10 log10((3a + b)^2 / 10)``, which is below one step of the reading
(1/256 dB). The estimate is a ratio of the envelope's mean and spread, so the
replica's gain of 1.58 in amplitude does not enter it.

``CN0_OFFSET_E1`` resets to 1,019 (``10 log10(10/4)``, the ratio of the two
epochs), so that at one dump per epoch an E1 reading with its reset offset
and an L1C reading with the reset ``CN0_CTRL`` are off from the pilot's C/N0
by the same 16.99 dB. At the same total signal power an E1 pilot reads 1.76 dB
below an L1C pilot with correct offsets, because of its smaller share.

Channel state machine
~~~~~~~~~~~~~~~~~~~~~

Every kept dump falls in one of three classes, by its front-end fault and
code fault (see Dump flags under Correlator lanes):

* good: neither is set;
* faulted: the front-end fault is set, whatever the code fault. The
  integration holds a bad sample of the channel's band;
* code fault: the code fault is set and the front-end fault is clear. The
  integration holds a word with a parity error, or its channel's code reload
  was pending or had failed during it.

Every dump that is not good clears the previous prompt, so the next FLL value
is 0. A code-fault dump is then set aside. It changes no state, no lock
counter, no filter state, no C/N0 sum and no bump-jump counter, and posts no
update, so the lane runs on with the last rates. The sign rules of
Secondary-code synchronization treat it as any dump that is not good. It
still pushes its correlator record, still adds one to ``n`` where Loss recovery
counts it, and still meets the parity rule of Errors, which can take the
channel to ERROR. A faulted dump follows the faulted-dump rows below and
otherwise changes nothing either.

A faulted dump that also holds a code fault is treated as faulted, so a code
fault never hides a front-end fault from the state machine and the
measurements. Its parity flag still meets the parity rule of Errors, and a
cause 2 entry takes the place of the faulted row.

A good dump passes the lock test when ``PLI >= LOCK_PLI`` and
``m >= PROMPT_MIN``. It fails the loss test when ``PLI < LOSS_PLI`` or
``m < PROMPT_MIN``. The targets below are ``LOCK_DUMPS`` and ``LOSS_DUMPS``,
read as 1 when programmed 0. The counter saturates at 255 and restarts at 0
on every state change and applied state load.

==========  ============================================  ==========  =====================  ===========
State       Good dump                                     Next        Event                  Update
==========  ============================================  ==========  =====================  ===========
PULL_IN     passes, counter + 1 reaches the lock target   TRACK       ``EV_TRACK``           rates
PULL_IN     passes, below the target (counter + 1)        PULL_IN                            rates
PULL_IN     does not pass (counter to 0)                  PULL_IN                            rates
TRACK       fails, counter + 1 reaches the loss target    COAST       ``EV_LOSS_OF_LOCK``    status only
TRACK       fails, below the target (counter + 1)         TRACK                              rates
TRACK       does not fail (counter to 0)                  TRACK                              rates
IDLE, LOST  any                                           unchanged                          none
==========  ============================================  ==========  =====================  ===========

==========  ============================================  ==========  =====================  ===========
State       Faulted dump                                  Next        Event                  Update
==========  ============================================  ==========  =====================  ===========
PULL_IN     counter to 0                                  PULL_IN                            none
TRACK       counter to 0                                  PULL_IN                            status only
==========  ============================================  ==========  =====================  ===========

A channel that tracks when its band has a gap, a slip or goes down is thus
pulled in again, and it reaches TRACK only on ``LOCK_DUMPS`` passing dumps
that follow the fault. The rates stay as they were, because the update has
``set_rates`` at 0. The TRACK row raises no event and opens no loss
episode, because the front end reports the fault itself.

Pull-in limit. Every entry into PULL_IN starts the pull-in limit, whatever
its cause (an applied state load, a return from COAST or a faulted dump in
TRACK). Every kept dump in PULL_IN that does not take the channel to TRACK
adds one to ``n`` (see Loss recovery), so a channel that does not lock
leaves PULL_IN when ``n`` reaches ``PULLIN_LIMIT``. Inside a loss episode it
then gives up or asks, as Loss recovery states. Outside an episode it goes to
LOST, raises one ``EV_LOST`` with argument 0 set to 0 and posts a status
update, and no request is made.

COAST and REACQ, and PULL_IN during a loss episode, follow the rules of Loss
recovery below.

A start command or a state load moves the channel to PULL_IN when the lane
reports the load applied (see State loads), and a stop command moves it to
IDLE when the command is served. A start command or a state load of an E1
channel whose ``CODE_LEN`` is above ``CODE_CHIPS``, or whose ``DUMP_CHIPS`` is
0 or above ``CODE_LEN``, is dropped when it is served and counted in
``CMD_DROPS``, so the lane never reads past the channel's code area and the
channel stays as it was. The check reads the channel set that was applied one
cycle before the start or load is served. A start command or a state load for a
channel in ERROR is dropped and counted in ``CMD_DROPS``, so a channel
leaves ERROR only through a stop command. ``o_chan_state`` shows the state
at once. The lane sees it through the status bits of the posted update.

Cycle slip. A good dump in TRACK flags a slip when ``SLIP_THR`` is not 0 and
``|PLL| > SLIP_THR`` (unsigned). The slip bit goes out in that dump's update
and an ``EV_CYCLE_SLIP`` event is raised.

ERROR is entered on the memory faults listed under Errors.

Updates
~~~~~~~

Channel ``c`` is posted to lane ``c / (CHANNELS/2)``, slot
``c mod (CHANNELS/2)``, on ``o_upd_valid`` one cycle after its program ends.

==============  =========================  =======================  ====================
Field           Dump update                Start or state load      Stop
==============  =========================  =======================  ====================
``apply``       dump sample + delay        stamp + delay, or the    stamp + delay
                                           load's own sample
``set_rates``   1 with rates, 0 at loss    1                        0
                or fault
rates           filter outputs, or 0       loaded rates             0
``load``        0                          1                        0
``phase``       0, or the sync shift       command or load phase    0
``status``      state after the dump,      PULL_IN                  IDLE
                slip, sync, polarity
``step``        bump-jump step, or 0       0                        0
==============  =========================  =======================  ====================

The delay is ``UPDATE_DELAY``. The sync bits and the sync shift of a dump
update follow Secondary-code synchronization. A state load from the verification unit is
posted unchanged with its own apply sample. Because the lane keeps one pending
update per channel, a later post replaces an earlier one that has not been
applied.

A stop whose stamp is at least 4 samples before the apply sample of a pending
update of its channel replaces that update, and a stop stamped after that
sample follows it. For a stamp from 3 samples before the apply sample to the
apply sample itself either can happen, because the outcome depends on when the
engine serves the command.

Timing. A kept dump takes 55 cycles from its first program step to its
commit, plus one cycle to start, so 32 dumps that arrive together finish in
1,792 cycles. A dropped dump takes 3 cycles, a command 1 cycle and an applied
report 2 cycles. An E1 dump runs the same program, and 32 E1 dumps that
arrive together also finish in 1,792 cycles (``latency E1`` in the loop
testbench, ``loop_unit`` of ``make test``).
``UPDATE_LATENCY`` is the largest number of cycles from the first cycle in
which a dump is at the head of its lane FIFO to the cycle its update is on
``o_upd_valid``.

State loads
~~~~~~~~~~~

A start command and a state load from the verification unit, of any kind
(confirmation, CL stage, handover or reacquisition), reach the channel in the
same way: the engine serves the load, posts it to the lane, and changes the
channel only when the lane reports that it applied the load.

Serving. A load that passes its admission (see Channel state machine, Loss
recovery and Handover requests) is posted as in the table above, and the
channel's load is marked posted. The engine keeps the load's apply sample,
rates and kind until the lane reports on it. Serving changes nothing else:
the state, the lock counter, ``n``, the filter state, C/N0, the sync state,
the parity check, the loss episode with its count ``A``, and the handover
marks, requests and retries stay as they were. A load that fails its
admission is dropped, counted in ``CMD_DROPS`` and not posted.

While a load is posted, the channel's dumps in PULL_IN, TRACK or COAST are
dropped (see Dump order), because their updates would replace the load in
the lane. Dumps in REACQ and LOST are kept and run as usual. They post
nothing unless they change the state or raise a request.

Report. The lane reports every load it receives once, in the cycle after it
applies or refuses it, on ``i_load_applied`` or ``i_load_refused`` with
``i_late_slot``. A report for a channel whose load is not marked posted is
ignored.

* Applied. The report is served as a program of two cycles, after the
  queued commands and reload reports and ahead of state loads and dumps,
  lowest channel first when several wait. It clears the posted mark and
  loads the channel: the channel goes to PULL_IN,
  the lock counter, ``n`` and the bump-jump counters restart at 0, the filter
  state takes the loaded rates (``w = C0`` = carrier rate, ``K0`` = code
  rate, ``a = k = 0``), the C/N0 sums restart and C/N0 reads 0, the previous
  prompt is cleared, the sync state is cleared with any queued match
  discarded, the parity check is disarmed and the channel's handover mark is
  cleared. A load of kind ``TASK_REACQ`` keeps an open loss episode with its
  count ``A``, and every other load closes the episode. A channel that was in
  TRACK leaves TRACK at the report (see Handover requests).
* Refused. The report clears the posted mark and changes nothing else, so
  the channel stays as it was (for example in REACQ, IDLE or LOST). When the
  load came from the verification unit the task is run again (see Reruns of
  refused loads), and the re-run's load passes the same admission.

A later post for the channel clears the posted mark, because its update
replaces the load in the lane. This is a stop command, an ERROR entry, or a
REACQ dump that posts a status update. A second load served while
one is posted replaces it in the lane and in the engine, and the next report
refers to it.

The REACQ time-out therefore restarts only at an applied report, never at a
post, and a refused load leaves ``n`` running.

Correlator record fields
~~~~~~~~~~~~~~~~~~~~~~~~

Every kept dump pushes one correlator record, one cycle after its commit. The
flags, the dump sample and the accumulators follow the correlator record
layout, and the sync bit of beat 0 is the sync bit of the dump's own status.
The loop engine fills these fields:

====  =======  ================================================
Beat  Bits     Value
====  =======  ================================================
0     18:16    state after the dump
8     31:0     PLL, cycles x 2^32
8     63:32    FLL, cycles per dump x 2^32
9     31:0     DLL, Q2.30
9     47:32    C/N0 after the dump, dB-Hz x 256
9     63:48    PLI, Q1.15
10    63:0     code and carrier rates when the dump posted rates, otherwise 0
11    63:0     apply sample when the dump posted an update, otherwise 0
====  =======  ================================================

Events
~~~~~~

The engine pushes at most one event per cycle. A dump's lock event
(``EV_TRACK``, ``EV_LOSS_OF_LOCK`` or ``EV_LOST``) goes first, then its slip
event, its ``EV_SYNC``, its ``EV_PARITY``, an ``EV_CHAN_ERROR``, and then the
late reports of lane 0 and lane 1.

Every kept dump whose parity flag is set raises one ``EV_PARITY``, whatever
its class and whether or not it makes a cause 2 entry, so the host sees
each integration that held a bad code word. A dump that is dropped (its
channel IDLE or in ERROR) raises none.
Unused fields are 0.

=====================  ==========================  ===========================  ==============================
Event                  Channel                     Sample                       Arguments
=====================  ==========================  ===========================  ==============================
``EV_TRACK``           the dump's                  dump sample                  0: C/N0, 1: PLI
``EV_LOSS_OF_LOCK``    the dump's                  dump sample                  0: PLI, 1: ``m``
``EV_LOST``            the dump's                  dump sample                  0: requests in the episode, 1: ``m``
``EV_CYCLE_SLIP``      the dump's                  dump sample                  0: PLL
``EV_SYNC``            the dump's                  dump sample                  0: offset, 1: polarity, 2: shift, 3: mismatches
``EV_PARITY``          the dump's                  dump sample                  0: 0
``EV_CHAN_ERROR``      the channel                 dump sample or ``T``         0: cause
``EV_LOAD_LATE``       lane and ``i_late_slot``    ``T`` at the report          0: lane, 1: slot
``EV_UPDATE_LATE``     lane and ``i_late_slot``    ``T`` at the report          0: lane, 1: slot
=====================  ==========================  ===========================  ==============================

PLI is sign-extended. Each lane holds one late report. A report that
arrives while the previous one of the same lane waits is dropped and counted
in ``EVENT_DROPS``, and when a lane reports a refused load and a late update
in the same cycle the refused load is kept and the other counted.

Commands and state loads wait in queues of 4 and 2 entries. A command or load
that finds its queue full is dropped and counted in ``CMD_DROPS``. Only start
and stop are queued.

Registers
~~~~~~~~~

The window is served on the internal register bus and answers every request
on the next cycle. An offset that is not listed returns an error. Writes are
applied per byte. Bits that are not listed read 0.

Profile ``p`` (0 to 3) is at ``0x400 + 0x20 p``, and its offsets below are
relative to that base:

======  ===============  ======  ======  ==============================================
Offset  Name             Access  Reset   Fields
======  ===============  ======  ======  ==============================================
0x00    ``PLL_K0``       RW      0       proportional gain, signed, 2^-32
0x04    ``PLL_K1``       RW      0       frequency integrator gain, signed, 2^-32
0x08    ``PLL_K2``       RW      0       acceleration integrator gain, signed, 2^-32
0x0C    ``FLL_K``        RW      0       FLL gain into the frequency integrator, signed, 2^-32
0x10    ``DLL_K0``       RW      0       DLL proportional gain, signed, 2^-32
0x14    ``DLL_K1``       RW      0       DLL integrator gain, signed, 2^-32
0x18    ``AID_RATIO``    RW      0       carrier aiding ratio, signed, 2^-32
0x1C    ``ORDER``        RW      0       bit 0 set for a third-order carrier filter
======  ===============  ======  ======  ==============================================

Lock settings:

======  ================  ======  ===========  ==============================================
Offset  Name              Access  Reset        Fields
======  ================  ======  ===========  ==============================================
0x480   ``LOCK_PLI``      RW      26214        15:0 PLI to pass the lock test, signed Q1.15
0x484   ``LOSS_PLI``      RW      16384        15:0 PLI below which the loss test fails, signed Q1.15
0x488   ``PROMPT_MIN``    RW      0            smallest prompt envelope ``m`` of a locked channel
0x48C   ``LOCK_COUNTS``   RW      0x1414       7:0 ``LOCK_DUMPS``, 15:8 ``LOSS_DUMPS``
0x490   ``CN0_CTRL``      RW      5            2:0 window ``n`` (``2^n`` dumps), 31:16 ``CN0_OFFSET`` (signed, dB x 256)
0x494   ``SLIP_THR``      RW      0            PLL magnitude that flags a slip, 0 for off
0x498   ``EVENT_DROPS``   RO      0            late reports dropped
0x49C   ``CMD_DROPS``     RO      0            commands and state loads dropped
======  ================  ======  ===========  ==============================================

Recovery settings:

======  ==================  ======  ==========  =================================================================
Offset  Name                Access  Reset       Fields
======  ==================  ======  ==========  =================================================================
0x4A0   ``COAST_CTRL``      RW      0x00050032  15:0 ``COAST_WINDOW``, 23:16 ``RETURN_DUMPS``
0x4A4   ``PULLIN_LIMIT``    RW      100         15:0 ``PULLIN_LIMIT``
0x4A8   ``REACQ_CTRL``      RW      0x000301F4  15:0 ``REACQ_TIMEOUT``, 23:16 ``REACQ_ATTEMPTS``
0x4AC   ``RERUNS``          RO      0           rerun pulses sent to the verification unit
0x4B0   ``BUMP_CTRL``       RW      0           7:0 ``BUMP_LIMIT``, 0 for bump-jump off
0x4B4   ``SYNC_CTRL``       RW      2           5:0 ``SYNC_MISMATCH``, largest mismatch count of a match
0x4B8   ``HANDOVER_RETRY``  RW      50          15:0 dumps of the L1C channel from a failed handover to its retry
0x4BC   ``CN0_OFFSET_E1``   RW      1019        15:0 ``CN0_OFFSET`` of E1 channels (signed, dB x 256)
======  ==================  ======  ==========  =================================================================

The window, the limit, the time-out and the retry interval count kept dumps.
Each of them and ``RETURN_DUMPS`` is read as 1 when programmed 0. ``REACQ_ATTEMPTS`` may be 0,
in which case a loss episode goes to LOST without a request.

Loss recovery
~~~~~~~~~~~~~

A loss episode opens at the dump that raises ``EV_LOSS_OF_LOCK`` and closes
when the channel reaches TRACK or LOST. An episode has one loss event, one
coast window and one attempt count ``A``, which starts at 0. In COAST the NCOs
hold their rates and the engine watches the prompt envelope of each dump for
the signal's return. Reacquisition is left to the verification unit, which is
asked for it with a request and answers with a state load.

The engine keeps a second per-channel counter ``n`` of kept dumps. It
restarts at 0 on every state change, every applied state load and every new
request,
and saturates at 65,535. Unlike the lock counter, ``n`` also counts bad dumps,
so a recovery step ends even while the signal is blocked. The lock counter
keeps its rules and, in COAST, counts returns.

Every kept dump in COAST and REACQ, and every kept dump in PULL_IN that does
not lock, first adds one to ``n``. A good dump returns
when ``m >= PROMPT_MIN``.

========  =========================================================  ==========  ==================
State     Kept dump                                                  Next        Action
========  =========================================================  ==========  ==================
COAST     good, returns, lock counter + 1 reaches ``RETURN_DUMPS``   PULL_IN     status update
COAST     otherwise, ``n`` reaches ``COAST_WINDOW``                  REACQ       give up or ask
COAST     otherwise                                                  COAST       none
PULL_IN   in an episode, not locked, ``n`` reaches ``PULLIN_LIMIT``  REACQ       give up or ask
PULL_IN   no episode, not locked, ``n`` reaches ``PULLIN_LIMIT``     LOST        ``EV_LOST``
REACQ     ``n`` reaches ``REACQ_TIMEOUT``                            REACQ       give up or ask
REACQ     otherwise                                                  REACQ       none
========  =========================================================  ==========  ==================

In COAST a good dump that returns adds one to the lock counter and a good dump
that does not return sets it to 0. A bad dump leaves the lock counter alone.
A PULL_IN dump in an episode otherwise follows the PULL_IN rows of the channel
state machine, and the dump that reaches the lock target ends the episode in
TRACK with ``EV_TRACK`` as before. A PULL_IN dump outside an episode (after a
start command, a state load while no episode is open, or a front-end fault in
TRACK) has the same limit, and reaching it takes the channel to LOST with
``EV_LOST`` (argument 0 is 0) and a status update, without a request.

"Give up or ask" is decided on ``A``:

* When ``A < REACQ_ATTEMPTS`` the channel goes to (or stays in) REACQ, ``A``
  goes up by one and a reacquisition request is raised.
* Otherwise the channel goes to LOST, the episode closes and one ``EV_LOST``
  is raised with ``A`` as argument 0.

Every dump that changes the state in this section, and every dump that raises
a request, posts a status update: ``set_rates`` 0, rates 0 and the new state
in ``status``, with the apply sample of a dump update. The filter state does
not change on such a dump. The other dumps of COAST, REACQ and LOST post
nothing.

A state load of kind ``TASK_REACQ`` puts the channel in PULL_IN at its
applied report, as any state load does, and, when an episode is open, keeps
it open with its count ``A``. A ``TASK_REACQ`` load that finds its channel in
any state but REACQ when it is served (because the attempt timed out into
LOST, or a command moved the channel) is dropped and counted in
``CMD_DROPS``, so a late answer never revives a channel outside its episode
bound. A REACQ dump that times out while the load is posted replaces the load
in the lane (see State loads), and the report that may still come for it is
ignored. Any other applied state load, a start command at its applied report
and a stop command close the episode.
A state load of another kind is not an answer, and a channel in LOST leaves
it only through a command or a state load.

A ``TASK_REACQ`` load comes from a last dwell on cells a sixteenth of a chip
apart (Verification, Reacquisition tasks), so at 16 samples a chip its code
phase lies within one sample of the signal, inside the early-late range of
every ``S1`` from 1 up. The return to TRACK therefore does not depend on the
arm spacing.

Bound. An episode spends at most ``COAST_WINDOW`` dumps in COAST, and each
attempt at most ``REACQ_TIMEOUT`` dumps waiting for its task's load plus
``PULLIN_LIMIT`` dumps in PULL_IN. A return from COAST adds at most one
pull-in of its own, because a failed pull-in never goes back to COAST.
Counted in kept dumps after its ``EV_LOSS_OF_LOCK``, an episode therefore
ends within

``B = COAST_WINDOW + PULLIN_LIMIT + REACQ_ATTEMPTS (REACQ_TIMEOUT + PULLIN_LIMIT)``

kept dumps, with every field read as above. A channel leaves REACQ after at
most ``REACQ_TIMEOUT`` dumps. This holds through any number of refused loads,
because dumps in REACQ are never dropped and only an applied report restarts
``n``. Dumps dropped after an applied report, before the load's apply
sample, are not counted. A load is accepted at most ``UPDATE_DELAY`` samples
before its apply sample, and the first dump after it may be short, so in
samples an episode ends within

``P (B + REACQ_ATTEMPTS) + REACQ_ATTEMPTS UPDATE_DELAY``

samples after its loss dump, where ``P`` is the longest dump period of the
channel in samples. With the reset values, a 1 ms dump (``P`` = 16,368) and an
``UPDATE_DELAY`` of 400 this is 1,950 dumps and 31,967,904 samples (about
1.95 s). The engine checks the count of kept dumps, and the time-out of each
stay in REACQ, with assertions.

Reacquisition requests
~~~~~~~~~~~~~~~~~~~~~~

A request goes out on ``o_vreq_valid`` for one cycle, one cycle after the
commit of the dump that raised it, with ``o_vreq_kind`` set to
``TASK_REACQ``. The estimate ``o_vreq`` holds the dump's channel, the
dump's phase fields unchanged, and the sample ``dump sample + 1``. The phase
fields of a dump are the state after the advance of its last sample, which
is the state that the next sample starts from, so the estimate is the phase
at the sample boundary that follows the dump, with no sample between them. At most one request leaves per cycle, and the
verification unit never refuses one.

Reruns of refused loads
~~~~~~~~~~~~~~~~~~~~~~~

The engine remembers, per channel, whether the last state load it posted came
from the verification unit. A start or stop command clears this mark, and a
state load from ``i_vload`` sets it. When a lane reports a refused load
(``i_load_refused`` with ``i_late_slot``) for a channel whose mark is set, the
channel's rerun flag is set in the next cycle. This happens whether or not
the report's ``EV_LOAD_LATE`` is kept.

In every cycle in which a flag is set, one flag is served and cleared. The
flag served is the first set flag after the channel served last, in channel
order, wrapping at ``CHANNELS``. After reset the search starts at channel 0.
One cycle later ``o_vrerun_valid`` pulses with the channel on
``o_vrerun_channel``, and ``RERUNS`` counts the pulse. A refusal for a channel
whose flag is still set adds no pulse, except in the cycle the flag is
served, when the flag is set again.

Bump-jump
~~~~~~~~~

Bump-jump guards a BOC channel against tracking a side peak. Every kept dump
also computes the raw envelopes ``Rve = V(IVE, QVE).R`` and
``Rvl = V(IVL, QVL).R`` and compares them with the raw prompt envelope
``Rp``. Each channel has an early counter ``e`` and a late counter ``l`` of
8 bits, which are 0 after a state load and after every state change.

While ``BUMP_LIMIT`` is 0 the counters stay as they are and nothing else
happens. Otherwise, on a good dump that leaves the channel in TRACK:

#. ``e' = min(e + 1, 255)`` when ``Rve > Rp``, and ``max(e - 1, 0)``
   otherwise. ``l'`` follows the same rule with ``Rvl``.
#. When ``e' >= BUMP_LIMIT`` or ``l' >= BUMP_LIMIT``, the dump's update
   carries a code step of half a chip toward the larger counter, ``step`` 1
   and ``step_sixteenths`` +8 when ``e' >= l'``, and -8 otherwise. Both
   counters then restart at 0.
#. Otherwise the counters take ``e'`` and ``l'``, and ``step`` stays 0.

A step of +8 moves the prompt toward the very early arm. The step goes out
with the dump's normal rate update and changes no filter state. The
correlator record does not show it.

Secondary-code synchronization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An L1C channel with ``SEC_LEN`` of at least 32, and an E1 channel with
``SEC_LEN`` of at least 25, collects one prompt sign per code epoch. Once it holds 32 signs, a background task matches them against
the channel's secondary table and, on a unique match, the engine sets the
channel's sync state. The lane then wipes the secondary code from the pilot
arms and the PLL changes to the atan2 discriminator. We write ``L`` for
``SEC_LEN`` and ``K`` for ``SYNC_MISMATCH``.

Signs. A kept dump ends an epoch when the ``chip`` of its phase is below the
``DUMP_CHIPS`` of its set. Its ``sec_index`` is then the index of the epoch
that follows. The engine keeps per channel a window ``W`` of 32 sign bits, a count
``n`` (0 to 32) and the index ``r`` of the last sign. While the channel's
sync state is 0, such a channel treats every kept dump that
ends an epoch as follows:

* When the dump is good and the channel was in TRACK before the dump, the
  dump gives the sign ``s = 1`` when ``IP < 0`` and ``s = 0`` otherwise.
  When ``n > 0`` and the dump's ``sec_index`` is not ``(r + 1) mod L``, ``n``
  first restarts at 0. Then ``W`` shifts by one toward bit 0 with ``s`` in
  bit 31, ``n = min(n + 1, 32)`` and ``r`` takes the dump's ``sec_index``.
* Otherwise ``n`` restarts at 0.

Bit ``i`` of ``W`` is therefore the sign of the ``i``-th of the last 32
epochs, oldest first. An applied start command or state load, a stop command and an
ERROR entry set ``n`` to 0 and clear the sync state.

Each channel collects its signs from its own entry into TRACK, so channels
started together reach sync on one dump only when they reach TRACK in the
same epoch. The first dump kept after a start may be short (see Dump order),
so with one dump per epoch, starts that apply on either side of the
channels' dump boundary reach TRACK, and sync, one dump apart.

Match. Every sign that leaves ``n = 32`` queues the window ``(W, r)`` for a
match. For each offset ``o`` from 0 to ``L - 1`` the task counts the
mismatches ``M(o)``, the number of ``i`` in 0..31 for which bit ``i`` of ``W``
differs from table bit ``(o + i) mod L``. Table bit ``b`` is bit ``b mod 64``
of secondary word ``b / 64``, counting from bit 0 of the data half. The offset
is a normal candidate when ``M(o) <= K`` and an inverted candidate when
``32 - M(o) <= K``. The match succeeds only when there is exactly one
candidate over all offsets and both polarities. It then gives:

* the offset ``o`` and the polarity ``p`` (1 for inverted);
* the shift ``h = (o + 32 - r) mod L``, which turns the lane's secondary
  index into the table index;
* the mismatch count, ``M(o)`` or ``32 - M(o)``.

No candidate, or two or more, is not an error. The window keeps sliding, and
the next sign queues a new match. A ``K`` of 16 or more never gives a unique
match, because every offset is then a candidate of one polarity.

Tables shorter than the window. The E1C table has 25 bits, so the window
reads it circularly, up to twice past its end. The shortest table accepted is
25 bits for an E1 channel and 32 bits for an L1C channel. A window with at
most ``K`` errors gives a unique match whenever ``2K`` is below the minimum
distance ``d`` between the 32-bit windows of any two offsets or polarities of
the table, so the largest safe ``K`` is ``(d - 1) / 2``, rounded down. For the
25-bit E1C code of the test scenarios (``0101111010100011000110110``, first
bit first) ``d`` is 12, so ``K`` may be at most 5 (``e1 sync`` in the loop
testbench, and ``dv/scripts/secondary_distance.py``). At ``K`` = 6 a window
can lie six errors from two candidates and give no match. Another table must
be checked the same way. The reset ``K`` of 2 suits both signals.

Result. The match of a window that was queued by a dump takes effect at the
channel's next kept dump that ends an epoch, whatever its flags and state.
When the match succeeded, that dump sets the channel's sync state with ``p``
and ``h``, adds no sign, and raises ``EV_SYNC``. Otherwise the dump follows
the sign rules above. An applied start command or state load, a stop command or an
ERROR entry between the two dumps discards the match.

Updates. From the dump that sets the sync state on, every dump update of the
channel carries ``sync`` 1 and ``sec_invert`` ``p`` in its status. While the
posting dump's own status still has ``sync`` 0, the update also carries ``h``
in ``phase.sec_index``. Otherwise ``phase`` is 0. The shift is repeated
because a later post replaces an update that has not been applied yet. The
lane takes the shift only from the update that raises its ``sync`` bit. Before
the sample of that update it sets its secondary index to ``(index + h) mod L``
and fetches the secondary bits again. From then on the pilot replica carries
the table bit of the current epoch, inverted when ``p`` is 1. The inversion is
the half-cycle correction, because it turns the carrier phase that the pilot
arms see by half a cycle. The carrier NCO is not stepped. On an E1 channel
the lane inverts the data replica as well while ``p`` is 1, so the E1B
symbols keep their sign at either lock polarity.

Timing. The task serves one window at a time, in the order the windows were
queued. It reads the table through the spare cycles of the lane's code memory
(``o_cr_*``, ``ceil(L / 64)`` words) and compares 32 offsets per cycle, two
cycles per word. The task runs outside the dump program and never delays it.
Every match must end before the channel's next epoch ends, which an assertion
checks. The loop testbench (``sync burst`` in ``dv/tb/loop/run.sh``) queues
the windows of all 32 channels on the same dump sample, with ``L`` = 2,047 and
one read grant per frame:

=======================================  ==============================
Result                                   Value
=======================================  ==============================
all 32 matches done                      22,581 cycles (1,026 samples)
worst dump-to-update time in the burst   1,827 cycles
=======================================  ==============================

An epoch is 4,092 samples on the reduced builds, and 163,680 samples for
L1C and 65,472 samples for E1 on the full build. A 25-bit table is one word,
so an E1 window takes fewer cycles than a 2,047-bit one, and a burst that
holds E1 windows ends sooner than the one above.

Handover requests
~~~~~~~~~~~~~~~~~

A channel is a handover target of L1C channel ``q`` when its ``CFG`` has the
signal L2C, automatic handover set and the paired channel ``q``. Only an L1C
channel raises requests and retries. An L2C channel whose paired channel is an
E1 or L2C channel never gets a request, and automatic handover on an E1
channel has no effect. A retry wait whose paired channel is no longer L1C
keeps counting, and its request waits for the first dump of the paired
channel as an L1C channel. The engine
keeps three things per target:

* the mark, set while a handover of the target may still hand a load to the
  engine;
* in flight, set from the request until the verification unit reports the
  end of that handover task;
* the retry wait, with a count of dumps of ``q``.

Request. The dump of ``q`` that raises ``EV_TRACK`` raises a handover request
for every target of ``q`` that is IDLE or LOST at that commit and has no
handover in flight. A retry (below) raises one in the same way. The requests
leave on ``o_vreq_valid`` with ``o_vreq_kind`` set to ``TASK_HANDOVER``, one
per cycle in channel order, from the cycle after the commit. The estimate
``o_vreq`` holds the target as channel and the sample and phase fields of the
dump of ``q``, as for a reacquisition request (the sample is the dump sample
plus 1). Each request sets the target's mark and its in-flight bit and ends
its retry wait. A target that is in any other state gets no request, so an
L1C channel that comes back from a blockage never disturbs an L2C channel
that still tracks.

End of a task. The verification unit reports the end of every handover task,
whether it handed over a load or not, on ``i_hend_valid`` with the target and
the ``loaded`` flag in ``i_hend``. The report clears the target's in-flight
bit. With ``loaded`` 1 the mark stays set, so the load (and a re-run of it
after a refusal) is admitted. A rerun pulse (see Reruns of refused loads) for
a target whose mark is set sets its in-flight bit again, because the re-run
is a handover task of its own and ends with its own report. With ``loaded`` 0 the handover failed or was
aborted. The mark is cleared and, when ``q`` is in TRACK at the report and
the target is IDLE or LOST, the target starts a retry wait with its count at
0.

Retry. Every kept dump of ``q`` that leaves ``q`` in TRACK adds one to the
count of each waiting target of ``q``. The dump at which a count reaches
``HANDOVER_RETRY`` ends that wait and raises a request for the target when it
is still IDLE or LOST, and otherwise drops the wait. A retry that fails again
waits again from its own end report, so a target is tried every
``HANDOVER_RETRY`` dumps of ``q`` while ``q`` tracks. A target has at most one
handover in flight, because a request is raised only for a target that has
none, and the wait starts only at an end report.

Abort. When ``q`` leaves TRACK, the engine raises ``o_vabort_valid`` with
``o_vabort_channel`` set to every target of ``q`` whose mark is set, one per
cycle in channel order, clears those marks, and drops the retry wait of every
target of ``q``. ``q`` leaves TRACK at a dump that takes it out of TRACK (a
loss of lock or a faulted dump), at the applied report of a start command or
state load of ``q`` made while ``q`` is in TRACK, at a stop command of ``q``
served while ``q`` is in TRACK, and at an ERROR entry of ``q`` from TRACK.
Requests of ``q`` that have not left yet are dropped instead. The
verification unit must end a pending or running handover of the aborted
channel without a state load, and report its end, and it ignores an abort of
a channel that has none. The in-flight bit of an aborted target stays set
until that end report, and its next entry of ``q`` into TRACK requests
afresh only for targets with none in flight. A target whose handover is
still in flight then waits for its end report, which starts a retry wait
because ``q`` is in TRACK again.

Marks and loads. A mark and a retry wait are also cleared by a start command
at its applied report, a stop command, an applied state load or an ERROR
entry of the target. A state load of kind ``TASK_HANDOVER`` is admitted only
while its channel's mark is set. Otherwise it is dropped and counted in
``CMD_DROPS``, so a load that crossed an abort never reaches the lane.

Galileo E1 channels
~~~~~~~~~~~~~~~~~~~

An E1 channel runs the program of an L1C channel with an epoch of one primary
period, ``CODE_LEN`` chips (4 ms). The pilot drives the PLL and the DLL, with
the Costas discriminator before sync and atan2 after it. Bump-jump, C/N0, the
lock and loss tests, COAST, REACQ, LOST, ERROR and the reload limit follow
the L1C rules, counted in the channel's own dumps. What differs:

* C/N0 takes ``CN0_OFFSET_E1``;
* secondary sync accepts tables from 25 bits, read circularly;
* the channel raises no handover request;
* starts, loads and dumps are checked for lengths the build cannot hold
  (cause 4 under Errors).

Every setting of the window is held as follows. The dump periods are those of
one dump per epoch (10 ms for L1C, 4 ms for E1).

==========================================  ============  ==========================================================
Setting                                     Held          Use on E1 channels
==========================================  ============  ==========================================================
loop gains, ``ORDER``                       per profile   gains act per dump, so 4 ms dumps need a profile of their own
``AID_RATIO``                               per profile   1/1540 for both, because E1 and L1C share the L1 carrier
``CN0_OFFSET``                              per signal    ``CN0_CTRL`` for L1C and L2C, ``CN0_OFFSET_E1`` for E1
``LOCK_PLI``, ``LOSS_PLI``, ``SLIP_THR``    shared        PLI and PLL are angles, whatever the dump length and replica
``PROMPT_MIN``                              shared        the envelope's noise floor is the same (see below)
``SYNC_MISMATCH``                           shared        unique for the 25-bit code up to 5 (see Secondary-code synchronization)
counts of dumps                             shared        counted in the channel's own dumps
``HANDOVER_RETRY``                          L1C only      not used
==========================================  ============  ==========================================================

The noise in ``m`` grows with the square root of the dump length times the
replica's mean square. A 4 ms dump with a mean square of 5/2 has the noise of
a 10 ms dump with a mean square of 1, so ``PROMPT_MIN`` set above the noise
floor gives both signals the same false rate. At the same total power the
E1 envelope is 5.7 dB lower than the L1C one, which is its lower
signal-to-noise ratio per dump.

The counts of dumps are ``LOCK_DUMPS``, ``LOSS_DUMPS``, the C/N0 window,
``COAST_WINDOW``, ``RETURN_DUMPS``, ``PULLIN_LIMIT``, ``REACQ_TIMEOUT``,
``REACQ_ATTEMPTS`` and ``BUMP_LIMIT``. At 4 ms dumps each of them lasts 0.4 of
its time on an L1C channel at 10 ms, and the episode bound of Loss recovery
holds in dumps, with ``P`` the E1 channel's own dump period. ``REACQ_TIMEOUT``
must still cover the reacquisition task of the channel's signal.

Errors
~~~~~~

A channel enters ERROR on a code-memory fault that a reload does not cure,
or on an E1 code or dump length that the build cannot hold:

======  ==============================================================================
Cause   Entry
======  ==============================================================================
1       the DMA reports a failed reload of the channel (``i_reload_ok`` 0)
2       a kept dump has the parity flag, and its integration began more than 16 samples
        after the channel's last successful reload report
3       a successful reload report finds ``RELOAD_LIMIT`` reloads since the channel's code
        was last seen clean for a whole epoch
4       a kept dump of an E1 channel finds a code or dump length that the build cannot
        hold (see below)
======  ==============================================================================

A reload report is taken in the cycle ``i_reload_done`` is high, with the
channel of its lane and slot and the sample ``T`` of that cycle. Reports are
served in order as one-cycle programs, after the queued commands and ahead of
the state loads. A report for a channel that is IDLE or in ERROR when it is
served is ignored. A successful report arms the parity check and, when the
check was not armed, stores ``T`` as the channel's reload sample. A report
while the check is armed keeps the earlier sample, so the margin runs from
the first reload of a fault. A word that the reloads do not cure is read
again within the margin of each report and asks for the next reload while
it stays in the lane's window. It meets the check when the first kept dump
past the first report's margin begins while the word is still in the
window. A dump that begins after the word has left the window holds no read
of it and disarms the check, and the reloads start again at the word's next
read. The reload limit below then ends the fault.
The check compares the integration start of each kept dump, as defined under
Dump order, with the reload sample, as ``wrap32(start - T) > 16``. The margin
covers the first passes after a reload, in which the lane fetches the bad
words again and still reports their parity. The first
kept dump that passes this comparison disarms the check after it is applied.
An applied start command or state load, and a stop command, also disarm it.

Reload limit. The engine keeps per channel a count of successful reload
reports and a dirty flag. ``RELOAD_LIMIT`` is 8.

* A successful report that is served and finds the count below
  ``RELOAD_LIMIT`` adds one to the count and sets the dirty flag. One that
  finds the count at ``RELOAD_LIMIT`` makes a cause 3 entry instead.
* Every kept dump with the parity flag or the reload flag sets the dirty
  flag.
* A kept dump that ends an epoch (as defined under Signs) first adds its own
  flags to the dirty flag. When the dirty flag is then clear, the count is
  cleared. The dirty flag is cleared after that.
* An applied start command, an applied state load and a stop command clear
  both.

A whole epoch of clean kept dumps, in which every word of the code was read,
therefore clears the count. A word that no reload rewrites is read in every
epoch and keeps the count, so its channel enters ERROR at its ninth
successful report at the latest, whatever the dump length and the word's
place in the code. Cause 2 can come first. The count and the flag are flops
beside the parity check and cost the dump program no step.

E1 lengths. The dumps of an E1 channel end on multiples of ``DUMP_CHIPS``,
so with a dump length that divides ``CODE_LEN`` every kept dump that ends an
epoch has ``chip`` 0. A kept dump of an E1 channel makes a cause 4 entry when
it ends an epoch at any other chip (``DUMP_CHIPS`` does not divide
``CODE_LEN``), or when ``CODE_LEN`` is above ``CODE_CHIPS`` or ``DUMP_CHIPS`` is
0 or above ``CODE_LEN``. A start or load with the last three is dropped before
it reaches the lane (see Channel state machine), so the dump check catches a
channel set that was applied at a dump boundary while the channel ran, at the
first dump after that boundary. With a dump length that does not divide the
code the channel runs until the first dump after its first epoch boundary, at
most ``DUMP_CHIPS`` chips past it.
L1C and L2C channels are not checked.

The sample of a cause 1 or cause 3 entry is the ``T`` of its report. A
cause 2 or cause 4 entry is made by the dump itself, in place of the dump's own
transition, and its sample is the dump sample. A dump that meets both gives
cause 4. In every case the channel goes
to ERROR, any loss episode closes without an event, and one ``EV_CHAN_ERROR``
is raised with the cause as argument 0. The entry posts a status update with
``set_rates`` 0, rates 0, state ERROR and the apply sample ``sample +
UPDATE_DELAY``. The ``EV_RELOAD_FAIL`` of cause 1 comes from the DMA. A
cause 3 entry raises no ``EV_RELOAD_FAIL``, because its reload succeeded.

A channel in ERROR drops its dumps, posts nothing and raises no request. Only
a stop command takes it out, to IDLE.
