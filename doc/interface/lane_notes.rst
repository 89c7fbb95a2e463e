Correlator lane notes
---------------------

These notes add what the lane does where the tracking rules leave a choice.
We expect them to move into Correlator lanes and Snapshots once they are
agreed.

Frame schedule
~~~~~~~~~~~~~~

Lane ``L`` reads slot ``s`` from the state RAM in frame cycle ``s+L`` and
writes it back four cycles later, so a slot is always written long before its
next read. Lane 1 runs one cycle behind lane 0 so that no pipeline register of
one lane equals the same register of the other. Synthesis would otherwise merge
the two lanes' slot registers into one and load it with both lanes' state RAMs.
From a slot's state read to its write-back landing in the RAM a slot may take
at most 21 cycles, RAM latency included, and an assertion checks it.

=======================  ===========================  ==============================
Event                    Frame cycle                  Notes
=======================  ===========================  ==============================
state read, slot ``s``   ``s+L``                      populated slots only
update applied           ``s+L+1``                    compared with ``T`` in ``s+L``
snapshot record          ``s+L+2``                    ``o_snap_valid``, slot order
lane code read           ``s+L+3``                    at most one per slot and sample
state write-back         ``s+L+4``                    dump into the FIFO
boundary pulse           ``s+L+5``                    dump at the FIFO head in ``s+L+6``
=======================  ===========================  ==============================

The lane decides the word to fetch in cycle ``s+L+2`` and registers its
address, so the code memory is read a cycle later from a register. The word
reaches the slot's window, and the pending load, in the write-back cycle.

The other cycles of the code memory are spare. The DMA write port and the
three readers share them round robin, one grant per cycle. A reader holds
``i_cr_valid`` and its address until it sees ``o_cr_ready``. A word is read
in a cycle in which both are high, and the reader sees ``o_cr_rvalid``
exactly one cycle later, with the word on ``o_cr_rdata``. The ready is
decided from registers alone, so no path runs from a port of the lane to it.
It therefore comes at the earliest one cycle after the valid, a reader is not
served in two cycles in a row, and a ready that meets a low valid reads
nothing.

The lane keeps the frame cycle of this cycle and of the next one in its own
registers, which are loaded from the time base's next frame cycle
(``o_frame_next``). The pending update of the next cycle's slot is selected,
and its apply sample compared, one cycle ahead. When the next cycle starts a
frame, the compare takes the time base's next sample (``o_time_next``). An
update that arrives in the read cycle of its slot is compared in that cycle.
The schedule above is unchanged.

The write ready ``o_cw_ready`` comes from a register. Every accepted word
waits in a hold of two words and is written in a later spare cycle that the
write port wins, oldest first. The ready is low while both entries are full,
so the DMA can still hand over one word a cycle.
A read of an address whose word is waiting returns the waiting word, so every
reader sees a word from the cycle after its acceptance, as if it had been
written then.

Code words
~~~~~~~~~~

Each L1C slot keeps three primary words (the word of the prompt chip and
its two neighbours) and three secondary bits (the current epoch and its two
neighbours). Because
every arm lies within one chip of the prompt, this window serves any code
step of up to 30 chips in either direction, so the full range of
``step_sixteenths`` needs no prefetch of its own.

Each pass of a slot reads at most one word, chosen after the sample's
advance from the window of the advanced prompt chip. It reads the first
missing entry in the order current, next and previous word, then the
secondary bits in the same order, and otherwise a word of a pending state
load. An entry is missing when it is not held, or when it holds a parity
error and no reload is pending or has failed. When the advance of sample
``n`` moves the prompt into word ``w-1``, word ``w`` is therefore read in the
pass of sample ``n``, unless an entry ahead of it in that order is missing
too. A parity error on that read falls into the integration that holds
sample ``n`` (the dump of sample ``n`` when ``n`` ends an integration), and
the reload flag starts at sample ``n+1``. The word reaches the window at the
write-back, so sample ``n+1`` is the first to use it.

A state load needs a new window. The lane fetches it, and computes the
loaded chip modulo ``DUMP_CHIPS``, while the load is pending. A state load
on an L1C channel must therefore reach the lane at least 10 samples before
its apply sample. One that is not ready at its apply sample is refused like
a late one. A set with new code fields fetches the window again (see Sets
applied to a pending load).

Secondary sync shift
~~~~~~~~~~~~~~~~~~~~

The secondary bits of the shifted index are fetched while the update that
raises ``sync`` is pending, in the slot's spare passes, for the index that
the slot holds at the time. When an epoch boundary moves that index before
the apply sample, the bits are fetched again. Such an update must therefore
reach the lane at least 10 samples before its apply sample, as a state load
must. The loop engine posts it from a dump that ends an epoch, so the next
boundary is far away. An epoch boundary in the last few samples before the
apply sample can still leave a bit missing. A missing bit is fetched in the
slot's next pass, and until it arrives it zeroes the pilot arms and flags the
integration as a parity error.

L2C code positions
~~~~~~~~~~~~~~~~~~

L2C channels read no code memory, and their arm offsets are in composite
chips. The lane places the CM and CL generators of an L2C channel itself,
with its own jump engine (see LFSR jump engine), whenever a state load or a
code step moves the chip. The CM generator of composite chip ``c`` is at
position ``floor(c / 2)`` of a short cycle of ``CODE_LEN`` chips, and the CL
generator is at ``cl_count`` of a short cycle of ``CL_LEN`` chips.

* A state load takes its chip index, code fraction and ``cl_count`` and
  ignores its ``cm_state`` and ``cl_state``. The lane sets ``cm_state`` to
  the CM generator at ``floor(chip / 2)`` and ``cl_state`` to the CL
  generator at ``cl_count``.
* A code step of ``s`` sixteenths moves the composite chip from ``c`` to
  ``c' = c + floor((code_frac + s 2^28) / 2^32)``, counted without the wrap,
  and the chip index then wraps at ``2 CODE_LEN`` as on L1C (with the epoch
  count). The CL position becomes
  ``(cl_count + floor(c' / 2) - floor(c / 2)) mod CL_LEN``, so the CL
  generator runs on across the CM period boundary and reloads only at the
  end of its own short cycle. ``cm_state`` and ``cl_state`` are the
  generators at the new positions.
* A state load that also carries a step places the generators at the
  stepped positions.

The lane requests a load's jumps when the load arrives, and the load is
ready when both are answered. A set with new code fields that applies while
the load is pending makes the lane request them again (see Sets applied to a
pending load). A state load on an L2C channel must reach the
lane at least 128 samples before its apply sample.

A step must be known before the slot reaches its apply sample ``A``. The
lane requests the jumps of a step in the slot's pass of sample ``A - 128``,
from the chip the slot will reach at ``A``. That chip is the chip at
``A - 128`` plus the carry out of ``code_frac + 128 code_rate``. The
prediction is exact because a slot holds one pending update, so the rate
cannot change before ``A``. An update with
an L2C code step must therefore reach the lane before the slot processes
sample ``A - 128``, so 129 samples ahead is always enough. When it arrives
later the step is dropped, the rest of the update applies at ``A``, and
``EV_UPDATE_LATE`` is raised.

Both leads hold with all 16 slots of a lane loading or stepping at the same
sample, provided that the L2C channels of a lane use at most two tap words
between them. The lane unit test (``dv/tb/lane/run.sh``) loads and then
steps every slot at one sample, with two tap words that the engine must
first build. A third tap word makes the engine rebuild its matrices, and
the lead does not cover repeated builds. Steps on an L2C channel need
``CODE_LEN`` and ``CL_LEN`` of at least 128, because a jump's distance must
stay below its short cycle, and ``UPDATE_DELAY`` of at least 256, so that
the loop engine's update arrives in time.

The CL history bit is unknown after a state load or a code step on an L2C
channel, so a lagging pilot arm that needs the CL chip before the current
one reads zero until the first CL chip boundary.

E1 channels
~~~~~~~~~~~

An E1 channel takes the L1C path through the lane. It keeps the same window
of three words and three secondary bits, fetches in the same order,
prefetches the bits of a sync shift, and needs the same 10-sample lead for
a state load or a sync update. Parity errors, reloads and the half-cycle
correction of the snapshots work as on L1C. Every lane site that tells the
signals apart treats E1 as L1C, except the L2C generator placement, which
stays with L2C alone.

The replica arithmetic gives each E1 arm a sign and a flag for a level of
2, so the accumulators add either the wiped sample or the wiped sample
shifted left by one. No multiplier is used.

* The E1C pilot sign is the chip times the BOC(1,1) sign, negated. The E1B
  data sign is the chip times the BOC(1,1) sign. The BOC(1,1) term always
  outweighs the BOC(6,1) term, so the sign never depends on BOC(6,1).
* The pilot level is 2 where BOC(1,1) and BOC(6,1) differ, and the data
  level is 2 where they agree. Each is 2 on half of every chip.
* The data sign is inverted while ``sync`` and ``sec_invert`` are both 1.
  On L1C the data replica is never inverted.
* The chip index modulo 33 is not used, so an E1 code length need not be a
  multiple of 33 for the replica (4,092 is one anyway).

The level reaches the accumulate stage as one more replica bit beside the
sign. Each accumulator there selects ``w``, ``-w``, ``2w`` or ``-2w`` of the
registered wipe ``w`` in front of its add and clamp, so the slot pipeline
keeps its stages and its frame cycles, and the write-back still lands within
the 21-cycle rule. We tried forming the negated wipe in the arm stage and
registering it, to keep the negation out of the accumulate stage, but
``make synth`` then missed the clock by 11 ps on a loop engine path, and
with the plain form it met the clock.

The lane unit test (``dv/tb/lane/run.sh``) runs six E1 channels in each
16-slot lane shape beside L1C and L2C channels. Their codes are 1,023 chips
long, and 4,092 chips on the shape with the product's code memory. The
bench model computes the E1 levels from the formulas of the tracking rules.
The E1 channels include both polarities, a sync shift, a parity error with
its reload, and a dump per code period.

Dump count
~~~~~~~~~~

Each slot counts the chips since its last dump and dumps when the NCO advance
brings the count to the slot's dump length. A state load sets the count to
the remainder that the lane computes while the load is pending (see Code
words), and the length to the ``DUMP_CHIPS`` that the remainder was computed
for.

Every pass takes its advanced prompt chip through a remainder pipeline of 21
stages. In cycle ``s+L+7`` the pipeline reads the slot's ``DUMP_CHIPS``, and
when it differs from the slot's length it reduces the chip modulo the new
length, two restoring steps a stage. The remainder meets the slot's next pass
in its update cycle, where it replaces the count and the new length becomes
the slot's length. The count and its length change only together, so a set
can reach the lane in any cycle without leaving a count above its length.

A shadow set that applies at a boundary lands two cycles after the boundary
pulse, in cycle ``s+L+7`` of the dumping pass, so its ``DUMP_CHIPS`` is in
force from the slot's next pass, as the channel window requires. A set that
applies at once (a commit while ``STATE`` reads IDLE, or a frozen set when
the loop engine serves a stop) can land later in a frame while the lane still
runs the slot, up to the stop's apply sample. The recount of the next pass
then reads it, and the count takes it one pass later. The loop engine drops
the dumps of a stopped channel, so no record carries that pass.

Three assertions hold this timing. The lane checks that the count of every
running slot is below its length and that the boundary pulse leaves three
cycles after the NCO stage, and the register block checks that a set due at
a boundary is in force two cycles after the pulse.

A pending state load restarts its remainder whenever the slot's
``DUMP_CHIPS`` changes, and it is not ready in the cycle of the change. After
a change at a boundary the remainder ends by the update cycle of the next
pass, so a load at the next sample still applies.

Sets applied to a pending load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A state load is prepared while it is pending, from the set in force at the
time, and a set committed on an IDLE channel can apply before the load's
apply sample. The register block therefore flags a channel for one cycle
(``o_code_change``), in the first cycle of a new set, when that set differs
from the one it replaced in the signal, ``CODE_LEN``, ``SEC_LEN`` or a code
register. For a slot that holds a pending state load the flag makes the lane
prepare the load again under the new set:

* The load's code words and secondary bits are cleared and fetched again,
  as for a load that has just arrived.
* The jump control decides again from the new signal whether the load needs
  L2C generators, and requests both jumps from the load's chip and
  ``cl_count`` with the new taps, initial states and lengths. The slot's
  generation moves on, so answers to earlier requests are dropped.

The load is ready once this is done, and its remainder follows
``DUMP_CHIPS`` as above. A set that changes no field of the flag (a new
``DUMP_CHIPS``, loop profile or arm spacing, or registers written again with
their old values) leaves the prefetch and the jumps alone. A flagged set
that comes too late for the lane to finish leaves the load unready at its
apply sample, and the load is then refused like a late one.

An L1C or E1 set must reach the lane 10 samples ahead of the apply sample,
as a new load must. An L2C set must reach it 100 samples ahead. In the worst
case every slot of the lane changes its set at once, the new sets bring two
tap words that the engine must build, and the engine's head still holds a
request of a replaced set that waits for a build of its own. That is three
drains and builds and 32 jumps at one per 21 cycles, about 2,030 cycles or
93 samples (see LFSR jump engine). The lane unit test
(``dv/tb/lane/run.sh``) changes the set of every slot with a pending L2C
load at one sample, 100 samples before the apply sample, with new tap words,
once with the head holding such a request, and every load applies. The last
answer came 1,942 cycles (88 samples) after the change. The lead assumes, as the load lead does, that the L2C channels
of a lane use at most two tap words between them once the change is made.

Pending updates
~~~~~~~~~~~~~~~

* A refused state load discards the whole update, including its rates and
  status bits.
* A code step on an L2C channel is applied as stated under L2C code
  positions.
* A step that crosses the code boundary moves the epoch count and the
  secondary index with it. The chip index modulo 33 moves by the same
  number of chips and is not corrected at the boundary, which is exact
  because an L1C code length is a multiple of 33 (see Correlator lanes).
* A dump is detected only when the NCO advance carries the chip into a new
  interval. A step across a dump boundary does not dump, and a backward step
  across one gives a second, short integration. ``DUMP_CHIPS`` must be at
  least 8 on channels that take steps.
* A state load clears the accumulators and the integration flags.

Flags
~~~~~

* A parity error on any word read for tracking, including the words fetched
  for a pending load, raises the slot's reload request and sets the parity
  flag of the integration that holds the read. A chip from a bad half reads
  zero, and a bad secondary bit zeroes the pilot arms while the channel is
  synchronized. Both also set the parity flag. The word is read again after
  ``i_reload_done``.
* The reload flag of an integration is set by every sample of it that the
  slot processes while its reload request is raised or a failed reload holds
  it. The request is raised from the sample after the read that found the
  error, so that read sets only the parity flag. The request stays raised
  until ``i_reload_done``. A slot whose pass of the report's sample came
  before the report's cycle in the frame still flags that sample, through a
  per-slot mark that the report sets and the next frame start clears, so the
  last flagged sample is the report's ``T`` whatever the slot.
* The verification unit can raise a slot's reload request for a bad word of
  its own reads (Verification, Code parity). It raises the request at the
  first frame start after that read and whatever the failed-reload hold, so
  the reload flag starts at the sample after the read here too.
* A bad sample sets the front-end fault flag of its integration, whatever
  the parity and reload flags, so a dump whose integration holds a bad sample
  and a code fault carries both flags. The dump is bad when any of the three
  is set.
* ``discontinuous`` is set by a bad sample while the channel is not IDLE, a
  state load, the apply of an update with the ``slip`` bit, the rise of
  ``sync`` and a change of the half-cycle correction of the carrier phase.
  The snapshot of a channel that is not IDLE reports and clears it, and the
  events of the snapshot sample's own update are included.
* A per-slot slip mark is set by the apply of an update with the ``slip``
  bit, and is reported and cleared as ``discontinuous`` is. The snapshot
  entry carries it in place of the applied ``slip`` bit, for bit 27 of the
  measurement. A slip that applies at sample ``A`` is therefore reported by
  the first snapshot at ``A`` or later.
* ``band_slip`` is set on every sample at which ``i_band_slip`` of the
  channel's band is high.
* An IDLE channel neither accumulates, dumps nor raises a boundary pulse.
* A failed reload (``i_reload_ok`` 0) stops the slot from fetching its bad
  words and from raising a new request until a state load or an IDLE status
  applies, and its dumps stay bad. The ERROR state that the loop engine
  posts applies only ``UPDATE_DELAY`` samples later, and without the hold
  every pass would raise another request and another failed reload.
* A channel in ERROR fetches no code words.

Load reports
~~~~~~~~~~~~

The lane reports every state load in the cycle after the slot's update
cycle, with the slot on ``o_late_slot``. ``o_load_applied`` is asserted when
the load was applied and ``o_load_refused`` when it was refused as late or not
ready. Each state load gets exactly one of the two, once, and no other update
gets either. ``o_upd_late`` can come with ``o_load_applied`` in the same cycle
when the load also carries a late L2C step. A new update replaces a pending
one of its slot, and a replaced load gets no report. Because the loop engine
posts no update from a dump while a load is pending, only a command or an
ERROR entry can replace a load. Assertions in the lane check that every report
belongs to a pending load and that a load is never both applied and
refused.

Bounds
~~~~~~

Every populated slot is served exactly once per frame, which an assertion
checks. All 16 slots of a lane can dump in one frame, so the 16-entry dump
FIFO is full only when the loop engine falls behind. At 200 cycles per
dump and 32 channels, a channel must not dump more often than every 291
samples.
