Correlator lanes
----------------

Channel ``c`` lives in lane ``c / (CHANNELS/2)``, slot ``c mod (CHANNELS/2)``.
Every populated slot processes every sample of its band exactly once, in the
frame of that sample. The state of a channel is stated below for one sample
``n``: the replica for sample ``n`` uses the state before the sample's
advance.

Carrier NCO. The carrier phase is a 64-bit value, a signed 32-bit integer
cycle count above a 32-bit fraction. After each sample it advances by the
sign-extended 32-bit carrier rate. The carrier table index is
``frac[31:27]`` and the table is the capture's (see Capture), so the wiped
sample is ``(I c + Q s) + j (Q c - I s)``.

Code NCO. The code phase is an epoch count, a chip index and a 32-bit
fraction. After each sample the fraction advances by the code rate. A carry
out of the fraction advances the chip index, and the chip index wraps to 0
at the code length (``CODE_LEN`` chips for L1C and E1, twice ``CODE_LEN``
composite chips for L2C), where the epoch count advances and wraps at 2^16.
The chip index modulo 33 and the secondary index advance with it (the
secondary index wraps at ``SEC_LEN``). The chip index modulo 33 wraps at 33
and is not restarted at the code boundary, so the ``CODE_LEN`` of an L1C
channel must be a multiple of 33 (10,230 and 1,023 are). Another length is
not checked, and the pilot arms of such a channel are then not specified.

Arms. The pilot arms VE, E, P, L and VL sample the replica at code offsets
of ``+S2``, ``+S1``, 0, ``-S1`` and ``-S2`` sixteenths of a chip from the
prompt phase, so an early arm leads. An offset of ``d`` sixteenths adds
``d 2^28`` to the fraction with carry into the chip index, wrapping across
the code boundary. The data arm is a prompt. ``S1`` and ``S2`` must each be
at most 16, so that every arm lies within one chip of the prompt, which the
lane's code window needs (see the lane notes under Code words). An ``S2``
above 16 is reserved, and the very early and very late arms are then not
specified.

Replica values are +1, -1 or 0, and E1 channels also use +2 and -2:

* L1C pilot arms: pilot chip times the TMBOC subcarrier at the arm's phase
  (see Replica), times the secondary bit of the current epoch once the
  channel is synchronized (bit 0 +1, bit 1 -1, inverted when the
  synchronization found the inverted polarity). The secondary bit is table
  bit ``sec_index``.
* L1C data arm: data chip times the BOC(1,1) subcarrier.
* L2C pilot arms: the CL chip at odd composite chips, 0 at even chips.
* L2C data arm: the CM chip at even composite chips, 0 at odd chips.
* E1 pilot arms (E1C): ``-c (3 sc_a - sc_b) / 2`` at the arm's phase,
  times the secondary bit once the channel is synchronized, as on L1C.
* E1 data arm (E1B): ``c (3 sc_a + sc_b) / 2`` at the prompt phase,
  inverted while ``sync`` and ``sec_invert`` are both 1.

On E1, ``c`` is the pilot or data chip (bit 0 +1, bit 1 -1), ``sc_a`` the
BOC(1,1) and ``sc_b`` the BOC(6,1) subcarrier as the L1C pilot computes them
(see Replica). BOC(6,1) is used on every chip and the TMBOC mask is ignored.
The values for a chip of +1 are below, and a chip of -1 negates them.

========  ========  ==============  ============
``sc_a``  ``sc_b``  E1C pilot arms  E1B data arm
========  ========  ==============  ============
+1        +1        -1              +2
+1        -1        -2              +1
-1        +1        +2              -1
-1        -1        +1              -2
========  ========  ==============  ============

Accumulators. Each arm has an I and a Q accumulator of ``ACC_WIDTH`` bits
that adds the wiped sample times the replica value and saturates. A bad
sample adds nothing and marks the integration bad.

Accumulator range. A wiped component is at most ``22 m`` in magnitude, where
``m`` is the largest sample level (15 for 4-bit samples, 3 for 2-bit
samples) and 22 the largest ``|c| + |s|`` of the carrier table. An E1 level
of 2 doubles it, so an E1 dump of ``N`` samples cannot saturate while
``44 m N`` is at most ``2^(ACC_WIDTH-1) - 1``. A 4 ms dump holds 65,472
samples.

============================  =======  =====  ==========  =============  ===============
Builds                        Samples  Width  4 ms bound  Limit          Longest dump
============================  =======  =====  ==========  =============  ===============
default, r1k, r4k, c32, l10k  4-bit    28     43,211,520  134,217,727    203,360 samples
r16k                          4-bit    32     43,211,520  2,147,483,647  3,253,763 samples
r2k, c12                      2-bit    24     8,642,304   8,388,607      63,550 samples
============================  =======  =====  ==========  =============  ===============

A 4 ms E1 dump fits on every 4-bit build. On the 2-bit builds the bound
exceeds the limit by 3 percent, so a 4 ms dump can saturate there, while a
dump of up to 63,550 samples cannot. The bound assumes a level of 2 on every
sample, but the E1 level is 2 on half of each chip and 1 on the other half,
so at the nominal code rate a 4 ms dump reaches about 65,472 x 1.5 x 66 =
6,481,728, which fits. The 2-bit builds also hold codes of at most 1,023
chips (4,092 samples at 4 samples per chip). A saturated dump is flagged as
for every signal.

Dumps. An integration holds the samples whose prompt chip index lies in one
interval ``[k D, (k+1) D)`` with ``D`` = ``DUMP_CHIPS`` (composite chips for
L2C). A shadow set that changes ``DUMP_CHIPS`` applies at a dump boundary,
and the next integration ends at the next multiple of the new length.
``DUMP_CHIPS`` must divide the code length, so no integration spans an epoch
boundary. A length that does not divide it is counted on across the
boundary on every signal, each integration holding ``DUMP_CHIPS`` chips. The
loop engine then takes an E1 channel to ERROR (cause 4, see Loop engine),
and does not check L1C and L2C channels. With ``DUMP_CHIPS`` equal to
``CODE_LEN`` the channel dumps once per primary period (4 ms for the
4,092-chip code). The dump is taken after the last such sample: its sample
is that sample's ``T``, and its phase fields are the state after that
sample's advance. Twelve accumulators, the flags and the phase go into the
lane's 16-entry dump FIFO, and the accumulators clear.

Pending update. The loop engine posts at most one update per channel per
dump, stated for an apply sample ``A``. Before the slot processes sample
``A`` it applies, in this order, the state load, the sync shift, the rates and
the code step (``d`` sixteenths of a chip, signed), and copies the status
bits.

* The update that raises ``sync`` on an L1C or E1 channel (no state load,
  ``sync`` 1 in the update and 0 in the channel) carries the sync shift
  ``h`` in ``phase.sec_index``. The lane sets the channel's secondary index to
  ``(sec_index + h) mod SEC_LEN`` and uses the table bits of the new index
  from sample ``A`` on. The other phase fields of such an update are
  ignored, and every later update takes no shift.
* The inverted polarity is applied as an inversion of the pilot replica. The
  carrier NCO is not stepped at the sync, so it runs half a cycle from the
  true carrier while ``sec_invert`` is 1. The snapshots take the half cycle
  out of the reported carrier phase (see Snapshots and measurements). On an
  E1 channel the data replica is inverted too, so the E1B symbols in the
  dumps have their true sign at either polarity.

* An update whose apply sample has already been processed is late. A late
  rate update or code step is applied before the next sample the slot
  processes and raises ``EV_UPDATE_LATE``. A late state load is refused,
  raises ``EV_LOAD_LATE``, and the task that produced it runs again.
* From the post of a state load to the lane's report on it, the loop engine
  posts no other update for that channel, apart from a stop, an ERROR entry
  or a REACQ time-out, which replace the load. After an applied report it
  discards the channel's dumps whose sample is before the load's apply
  sample.
* On an L2C channel the state load and the code step also place the CM and
  CL generators, from the composite chip index and ``cl_count``. The
  ``cm_state`` and ``cl_state`` of a state load are ignored. An L2C code step
  needs a longer lead than other updates, and one that arrives too late is
  dropped. The rules and leads are given in the lane notes under L2C code
  positions.

Code memory. Each lane has one one-port code memory. A channel's area holds
its primary words (word ``w`` holds pilot chips ``32w .. 32w+31`` in the
pilot half and data chips in the data half, bit ``j`` for chip ``32w+j``)
followed by 32 words of secondary table (word ``v`` holds bits
``64v .. 64v+63``, pilot half high). An E1 channel keeps E1C in the pilot
half and E1B in the data half, and its table holds the E1C secondary code
with ``SEC_LEN`` 25. Code reads, parity and reloads follow the L1C rules.
A parity error on a word read for tracking sets the parity flag of the
integration that holds the read, so that dump is bad, and requests a reload,
which repeats the channel's last code load. Chips of the bad word that are
used before the reload read zero. The NCOs keep running. A failed reload
puts the channel in ERROR with an ``EV_RELOAD_FAIL`` event.

Reload flag. The reload of a channel is pending from the sample after the
one whose pass read the bad word, up to and including the sample ``T`` of the
cycle in which the reload is reported done (``i_reload_done``, the ``T`` that
the loop engine takes for the report). Every integration that holds a sample
in that range sets the reload flag of its dump. The sample of the read sets
only the parity flag, so the dump that holds the read also carries the
reload flag unless the read was in its last sample, in which case the next
dump carries it. A reload that fails holds the flag on every later sample
until a state load or an IDLE status applies.

Dump flags. A dump carries the two causes of a bad integration as separate
flags, so that neither hides the other:

* front-end fault: the integration holds a bad sample of the channel's band;
* code fault: the parity flag or the reload flag is set.

The dump is bad when either is set. A dump can hold both. The loop engine
then takes the front-end fault's rule, and the parity flag still counts
toward the parity rule (see Channel state machine and Errors).

Snapshots and measurements
--------------------------

On each snapshot sample every populated slot captures its state before the
sample's advance: the code phase (epoch, chip, top 16 fraction bits), the
carrier phase (integer cycles, top 16 fraction bits), the rates and the
applied state and ``sync`` bit. All channels are captured on the same sample.

The reported carrier phase is that of the true carrier. While the applied
status of an L1C or E1 channel has both ``sync`` and ``sec_invert`` set, the
pilot replica is inverted, and the report is the NCO phase minus half a cycle:
2^31 is subtracted from the 64-bit phase (the signed cycle count above the
32-bit fraction), with a borrow from the cycle count, before the top 16
fraction bits are taken. Otherwise the report is the NCO phase. The NCO itself
and the phase fields of the dumps are never corrected.

A measurement is valid when the channel's applied state is TRACK, its last
dump was good, and its band delivered no bad sample (a gap, a slip or
stall, or the band down or disabled) since the channel last entered TRACK. The entry counts
from the first sample of the integration that holds the apply sample of the
update that changed the applied state to TRACK, so a bad sample anywhere from
there up to and including the snapshot sample makes the measurement invalid.
Its carrier phase is discontinuous when, since the previous
measurement of that channel, the channel saw a bad sample, a cycle slip, a
state load, the rise of ``sync`` or a change of the half-cycle correction
(the correction is on while ``sync`` and ``sec_invert`` are both 1). A bad
sample at the snapshot sample makes that measurement invalid and the next one
discontinuous.

Because the loop engine takes a tracking channel back to PULL_IN on a dump
that holds a bad sample (see Channel state machine), every measurement from a
bad sample on is invalid until the channel has passed pull-in on dumps that
all come after it. This needs each update to apply before the next dump of
its channel, which holds while ``UPDATE_DELAY`` is shorter than a dump.

Snapshots are double-buffered. One half of the buffer collects a snapshot
while the records of the other half are written, so a snapshot sample that
arrives while the previous snapshot's records are still being written is
collected into the free half. A snapshot is dropped whole only when neither
half is free, because the records of the snapshot before the previous one
are still being written. ``SNAP_DROPS`` counts it and an ``EV_SNAP_DROP``
event is raised. Records are written in snapshot order.
