Milos-GNSS interface specification
==================================

The block is a GPS L1C and L2C and Galileo E1 OS acquisition and tracking
baseband. It has one
core clock domain (``i_clk``, 360.096 MHz) and two sample domains
(``i_l1_clk`` and ``i_l2_clk``, 16.368 MHz each). The core clock is
frequency-locked to the sample clocks at exactly 22 to 1, so the core handles
one sample of each band in every frame of 22 core cycles. Every sample that
reaches the core has one index, the sample time ``T``, and every record and
every rule below is stated in sample times.

Anything whose timing depends on scheduling inside the core takes effect at a
sample time that is either fixed in advance or reported in a record. A
transaction-level model that is given the input samples, the host's accesses
stamped with their sample time, and the start samples that the block reports
can therefore repeat every record exactly.

Parameters
----------

=================  ==========  ===============================
Parameter          Default     Range
=================  ==========  ===============================
``FFT_POINTS``     65,536      1,024 to 65,536, powers of 2
``CHANNELS``       32          4 to 32, even
``SAMPLE_WIDTH``   4           2 or 4
``CODE_CHIPS``     10,230      1,023 to 10,230
``ACC_WIDTH``      28          24 to 32
=================  ==========  ===============================

The shipped builds are listed in ``rtl/`` as file lists. The reduced test
builds use 1,023-chip codes at 4 samples per chip, so one code period is
4,092 samples.

Ports
-----

========================  =====  ========================  ==========================================
Port                      Dir    Clock                     Function
========================  =====  ========================  ==========================================
``i_clk``                 in     --                        core clock
``i_rst_n``               in     ``i_clk``                 core reset, synchronous, active low
``i_l1_clk``              in     --                        L1 sample clock
``i_l1_rst_n``            in     ``i_l1_clk``              L1 sample-domain reset
``i_l2_clk``              in     --                        L2 sample clock
``i_l2_rst_n``            in     ``i_l2_clk``              L2 sample-domain reset
``i_lN_valid``            in     ``i_lN_clk``              sample present; low marks a gap
``i_lN_i``, ``i_lN_q``    in     ``i_lN_clk``              ``SAMPLE_WIDTH`` bits each
``i_s_*``, ``o_s_*``      --     ``i_clk``                 AXI4-Lite slave, 16-bit address, 32-bit data
``i_m_*``, ``o_m_*``      --     ``i_clk``                 AXI4 master, 40-bit address, 64-bit data, 4-bit ID
``o_irq``                 out    ``i_clk``                 level interrupt
========================  =====  ========================  ==========================================

``i_rst_n`` is ARESETn of both AXI interfaces. The interconnect attached to
them must be reset together with the core, because outstanding bursts and
responses do not survive a core reset.

Resets
------

All resets are synchronous and active low, each in its own clock domain.

* A core reset clears every control register, queue, ring index, channel and
  job. Every AXI output is driven from a register, so ``o_s_awready``,
  ``o_s_wready``, ``o_s_arready``, ``o_s_bvalid``, ``o_s_rvalid``,
  ``o_m_*valid``, ``o_m_bready`` and ``o_m_rready`` are low from the first
  clock edge at which ``i_rst_n`` is low until the reset ends. Before that
  edge they are undefined, because the reset is synchronous. The slave's
  ready outputs rise at the first edge at which ``i_rst_n`` is high, so an
  AXI4-Lite access offered in the first cycle after the reset is accepted at
  the edge after that and served. The sample domains see the core reset
  through a synchronized flag and hold their FIFO write pointers cleared
  until the core is out of reset, so samples offered during a core reset are
  dropped.
* A reset of one sample domain alone stops that band's writes. The core sees
  the band as down: the band delivers bad samples, its fault count and the
  ``down`` fault flag are set, and an ``EV_FE_DOWN`` event is recorded. When
  writes resume the core re-primes the band (below). The other band and the
  core carry on unchanged. A band counts as down only after its sample
  domain has seen the core out of reset, which takes a few sample-clock
  cycles after a core reset. Until then the band is unprimed but not down,
  so neither the handshake that follows a core reset nor a sample-domain
  reset that outlasts the core reset is a fault.
* At power-up the core reset must have been applied on at least one core
  clock edge before either sample-domain reset is released. Otherwise the
  write side can take the core's unreset request flag for a live one, come
  up, and lose its first entries when the real request arrives.

The sample stream
-----------------

Each sample-clock cycle writes exactly one entry into the band's 16-entry
asynchronous FIFO: the sample, or a zero sample marked bad when
``i_lN_valid`` is low (a gap). A disabled band writes nothing.

Sample levels. A raw sample code ``c`` of ``SAMPLE_WIDTH`` = ``w`` bits is
mapped to an odd level:

* offset binary (format 0): ``level = 2c - (2^w - 1)``;
* sign-magnitude (format 1): the top bit is the sign (1 negative), the
  remaining ``w-1`` bits are the magnitude ``m``, and
  ``level = +-(2m + 1)``.

Levels therefore lie in -15..+15 for 4-bit samples and -3..+3 for 2-bit
samples. A bad sample has level 0 on both I and Q. A sample whose I or Q
level has the largest magnitude of the format counts as saturated. A format
change applies to entries as they are read, those already in the FIFO
included.

Ticks and priming. The time base runs a frame counter of 22 cycles and raises
one sample tick per frame. ``T`` starts at 0 with the first tick after the
core reset and increases by one on every tick, whether or not any band is
enabled. After a band is enabled the time base waits until its FIFO holds at
least 8 entries (priming) and then pops exactly one entry on every tick.
Until the band is primed it delivers bad samples. The band counts as primed
from the core cycle after the first cycle in which its fill is at least 8,
and its first pop is at the first tick at which it is primed.

Pointer crossings. The two sides of a FIFO see each other's pointers through
two-flop synchronizers. The rules below depend on their latency, which is
stated in clock edges:

* A write at a sample-clock edge is in the read side's fill from the second
  core-clock edge after it. The fill is the synchronized write pointer less
  the read pointer.
* A drop at a sample-clock edge is seen by the read side in the one core
  cycle that begins at the third core-clock edge after it, one cycle later
  than a write at the same edge would be.
* A read (a pop or a discard) moves the read pointer at a core-clock edge.
  The write side takes that pointer into its full test from the second
  sample-clock edge after the core edge, so the write at the third
  sample-clock edge after a read is the first that can use the entry the
  read freed. A write at sample-clock edge ``n`` thus counts as read every
  entry read at a core-clock edge before sample-clock edge ``n - 2``, and it
  is dropped when 16 written entries are not yet read by that count. Because
  the synchronizer runs on the sample clock, the first two writes after a
  stopped clock judge the fill by the reads made before the stop.

Slips. An empty FIFO at a tick (underflow) delivers a bad sample and
re-primes the band: it delivers bad samples until the FIFO again holds 8
entries. A full FIFO at a write (overflow) drops the incoming sample. A drop
that the read side sees in a frame is handled at the tick that ends that
frame, provided the band is primed at that tick: the band delivers a bad
sample, and from the next core cycle on it discards one entry per cycle
while its fill is above 8. An entry that arrives during the discards counts
in the fill like any other. The discards stop at the first cycle that finds
the fill at 8 or below, which comes before the next tick, and later entries
are kept. Both
kinds of slip shift the stream by whole samples, add one to the band's slip
count, set the sticky fault flag and record an ``EV_FE_SLIP`` event whose
sample is the ``T`` of the tick that saw the slip. That ``T`` is the band's
first bad sample of the slip.

Stalls. A stopped sample clock writes nothing. The read side therefore
watches the band's write pointer as the core sees it through the
synchronizer, where it moves once every sample period of 22 core cycles, and
puts a bad sample in the stream for every sample that the port missed, at
any fill, so every later sample keeps its true ``T``. The rule works per
band, in core cycles:

* Activity is a move of the synchronized write pointer (a cycle in which
  the fill gains an entry), or a sample that the write side dropped on a
  full FIFO, seen as stated under pointer crossings. The write side reports
  its drops as a count synchronized into the core, and every change of that
  count is one drop. A drop is handled by the overflow rule alone, so a
  pointer that is frozen by a full FIFO is never a stall. A test can see
  this at a sample clock of 21 core cycles: a full FIFO frees an entry every
  22 cycles, so the pointer stands still for 41 cycles around each drop, and
  a watch that missed the drop would count a missing sample there and raise
  a stall slip (argument 1 at 0) beside the overflow slips.
* The watch is armed in the cycle after a pointer move that the core sees
  while the band is enabled, up and primed. It is disarmed in every cycle in
  which the band is disabled, down or not primed, and by a core reset. An
  underflow re-primes the band, so it disarms the watch until the band is
  primed again and its pointer moves.
* A cycle without activity is quiet. While the watch is armed, the 34th
  consecutive quiet cycle counts one missing sample, and so does every 22nd
  quiet cycle after it (the 56th, the 78th and so on), whatever the fill. A
  stop that leaves the pointer still for ``E`` cycles between two moves
  (``E - 1`` quiet cycles) thus counts no sample for ``E`` up to 34, and
  ``floor((E - 13) / 22)`` samples from 35 on. A stop of ``k`` whole sample
  periods gives ``E = 22 (k + 1)`` and counts exactly ``k``. Activity clears
  the quiet count. The count of missing samples is cleared only by the move
  that ends the stop and by disarming the watch, so a drop at the end of a
  stop keeps it.
* The count of a stall ends at the move that ends it, and it belongs to the
  entry whose write made that move, which is the first sample after the
  stop. The entry takes the count only when the band is primed in the cycle
  in which its move is seen, so an entry seen after an underflow carries
  none. The watch counts afresh from that move.
* At a tick where the next entry of a primed band still carries missing
  samples, no overflow is pending and the FIFO is not empty, the time base
  delivers a bad sample instead of popping, whatever the fill, and the
  entry carries one missing sample less. The entry is popped at the first
  tick after its count is used up. The bad samples therefore take the ``T``
  of the samples that were missed, after every entry that was in the FIFO
  when the stop began. The fill then comes back to the depth of the stop
  (see Depth below).
* A stop that outlasts the entries in the FIFO leaves it empty at the tick
  where the first missing sample is due. While the watch is armed and its
  count holds a missing sample, such a tick is not an underflow: the time
  base delivers a bad sample and takes one from the count. The count thus
  runs down as the watch adds to it, and the entry whose move ends the stop
  carries only the samples still missing. A tick that takes a sample from
  the count in the cycle in which the watch adds one sees the count before
  the addition, and a sample taken in the cycle of the move that ends the
  stop is taken from the count that the entry carries. The bad samples take
  the ``T`` of the missed samples whatever the length of the stop, and the
  fill comes back to the depth of the stop. A clock that stops for good
  thus leaves the band primed, delivering bad samples.
* The count never exceeds the entries in the FIFO after the last move
  before the stop together with the missing samples that those entries
  still carry. With no entry carrying missing samples that is 16 at most.
  More needs a nearly full FIFO whose entries carry missing samples, which
  only a sample clock that runs fast soon after a stop, or one of 35 to 43
  core cycles a sample, can leave. The count and the count of an entry hold
  31 at most, and a stop that needs more is lost, as stated below.
* Depth. In the cycle of the move that ends a stop with a count ``c`` of 1
  or more, the depth of the stop is ``d = f + o + c``, where ``f`` is the
  fill that the core sees in that cycle (the arriving entry included, before
  a pop in that cycle) and ``o`` is the sum of the missing samples carried
  by the entries ahead of the arriving one, as they stand at the start of
  that cycle. ``d`` is the number of ticks that the band needs before it
  pops the entry after the arriving one, and the fill comes back to ``d``
  once the bad samples are delivered, because the port writes one entry
  for every tick.
* The FIFO absorbs the debt of a stop when no write finds it full while
  the bad samples go out. At a sample clock of exactly 22 core cycles a
  write counts as unread the fill before it and the reads of about the two
  sample periods before it, which the write side does not see yet (see
  Pointer crossings), so a fill that has come back to 15 makes it find 16.
  At that clock a stop with ``d`` up to 13 is absorbed at every phase, and
  one with ``d`` of 15 or more is not. A stop with ``d`` of 14 is absorbed
  unless the sample-clock edges after it fall in frame cycle 20 or 21,
  where one write is dropped (a sweep of the reference model over 27,493
  stops found no other case). A
  slower clock absorbs a deeper stop, and a faster one can overflow a
  shallower one.
* A debt that the FIFO cannot absorb ends in overflow slips as stated
  under Slips. The write that finds the FIFO full is dropped, the band
  delivers a bad sample at the tick that ends the frame in which it sees
  the drop, takes an overflow slip (``SLIPS``, ``FAULT`` and
  ``EV_FE_SLIP`` with argument 1 at 1) and discards entries down to a fill
  of 8, each with the missing samples that it carries. As after any
  overflow, the bad sample takes one ``T``, the samples after it come
  earlier than their true ``T`` by the entries and missing samples
  discarded, and a dropped write moves the stream one sample earlier where
  the stream reaches it, with no bad sample of its own. The overflow slip
  comes before every such move and marks the place. Every count from 1 to 31 at every fill thus has a stated
  outcome, and a debt is never dropped without an overflow slip.
* The watch counts a missing sample 12 core cycles after the move that it
  misses would have been seen, and a tick can take it from the next cycle
  on. The tick that needs that sample comes after every entry that was in
  the FIFO. Count the entries at the end of the cycle of the last move
  before the stop, after a pop at a tick in that cycle. With 2 or more
  entries, that tick is at least 45 cycles after that move, 23 cycles after
  the missed one, so every missing sample is counted by the tick that needs
  it. With fewer entries an empty tick can come before the first count, and
  that tick is an underflow as above: the stop's only slip, the band primes
  again from the first sample after the stop, and the later samples come 8
  entries deep. A steady stream is primed at 8 entries, so only a sample
  clock that has run slow can reach such a fill.
* The first bad sample of a stall is a slip with the effects of an
  underflow: ``SLIPS`` goes up by one, the slip flag of ``FAULT`` is set,
  and ``EV_FE_SLIP`` carries argument 1 at 0 and the ``T`` of that sample,
  the first missing one. The later bad samples of the same stop, from an
  empty FIFO or from the entry's count, raise no slip. The bad samples are
  not FIFO entries, so they do not count in ``GAPS``, and they mark every
  capture, dump and measurement that holds them as any bad sample does.

Every stop therefore raises exactly one ``EV_FE_SLIP``, at the ``T`` of its
first missing sample, whatever its length and the fill. A stop whose debt
the FIFO cannot absorb also raises the overflow slips of its drops, and so
does a stop whose first writes are dropped because the FIFO was full before
it.

The priority at a tick of a primed band is: a pending overflow, an empty
FIFO (a bad sample from the watch's count, or else an underflow), a next
entry that carries a lost stop, missing samples due on the next entry, and
then the pop of the next entry. An entry discarded after an overflow takes
its missing samples with it.

Lost stops. When the watch would count a 32nd missing sample, that is when
it counts one in a cycle in which the count stands at 31 and no tick takes
from it, the count stays at 31 and the stop is lost. With the last move
before the stop seen in cycle ``s``, the 32nd count comes in cycle
``s + 716``. The stop is therefore lost when the move that ends it comes
after that cycle and the tick of its first missing sample comes after it
too. A count in the cycle of that tick leaves the count at 31, because the
tick takes from the count first. A lost stop is an underflow at the ``T`` of
its first missing sample:

* The entries ahead of the stop are delivered first, with the bad samples
  that they carry, so they keep their true ``T``.
* If the stop is still going at the tick of its first missing sample, that
  tick finds the FIFO empty and is an underflow as stated under Slips. The
  count is not used.
* If the move that ends the stop is seen first, in the cycle of that tick
  at the latest, its entry carries the lost mark in place of a count, and
  the watch counts afresh from that move. At the tick where that entry is
  next, the band delivers a bad sample, takes the underflow slip and pops
  nothing. From the next core cycle on it discards one entry per cycle,
  except in the last cycle of a frame, until a cycle finds its fill at 0,
  and it primes from the cycle after that one. An entry that arrives during
  the discards is discarded like the others, with the missing samples that
  it carries.
* Either way the band then delivers bad samples until it has primed again on
  8 new entries, as after any underflow. A clock that stops for good with
  its count lost therefore leaves the band unprimed.

The slip of a lost stop is the slip of that stop: it adds one to ``SLIPS``,
sets the slip flag of ``FAULT`` and records ``EV_FE_SLIP`` with argument 1
at 0 at the ``T`` of the first missing sample, and it marks every capture,
dump and measurement that holds its bad samples like any underflow. A later
stop whose entry is discarded behind a lost one raises no slip of its own,
and neither does a lost stop whose entry is discarded after an overflow.

A band that goes down is not a stall. The watch disarms, and the band
returns as stated under Resets and primes afresh. A reset of a sample
domain whose clock runs takes effect at the next sample edge, so the band is
down one sample period after its last write and no stall is counted. A reset
applied while the clock is stopped takes effect only when the clock runs
again, because the reset is synchronous, and the stop before it is a stall
or an underflow like any other. Enabling a band raises no slip, because the
watch arms only at the first pointer move after the band has primed.

Down. The core sees a band down from the second core-clock edge after the
sample-clock edge that takes the sample-domain reset, and the entries still
in its FIFO are lost with the write side. ``EV_FE_DOWN`` carries ``T + 1``,
where ``T`` is the sample time of the frame in which the core first sees the
band down while it is enabled. That sample is the first one the band
delivers bad because it is down, which is the same convention as a slip's
event. The band stays bad until it has primed again. The write side comes
back through its own synchronizers of the enable and of the core's request
flag: counting the first sample-clock edge at which the reset is released as
edge 1, edges 1 to 3 write nothing and edge 4 writes the first entry, which
is the sample on the pins at that edge. The read pointer is cleared by then,
because the core sees the band down two core-clock edges after the reset
is taken.

Gap end. Each band keeps ``GAP_END``, the ``T`` of the first good sample
after the most recent bad one. A testbench or a host that starts driving
valid samples into a primed band finds the ``T`` of its first sample there.

Validity of dependents. A capture whose dwell contains a bad sample is marked
bad. A dump whose integration contains a bad sample is marked bad. A
verification dwell that contains a bad sample is not counted as a detection.
A measurement is valid only as stated under Measurements.

.. include:: interface/frontend_notes.rst

.. include:: interface/registers.rst

.. include:: interface/records.rst

.. include:: interface/galileo.rst

.. include:: interface/acquisition.rst

.. include:: interface/jump.rst

.. include:: interface/fft_notes.rst

.. include:: interface/acq_notes.rst

.. include:: interface/tracking.rst

.. include:: interface/lane_notes.rst

.. include:: interface/loop.rst

.. include:: interface/verify.rst

.. include:: interface/verify_notes.rst

.. include:: interface/dma.rst
