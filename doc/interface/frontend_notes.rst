Front end and time base notes
-----------------------------

Each band writes its input pins straight into a 16-entry asynchronous FIFO
with gray-coded pointers. There is no capture register in front of the FIFO,
so the sample taken on a rising edge is in the FIFO after that edge, and a
stopped clock leaves nothing behind. The write side holds its pointers
cleared until it has seen the core's request flag low and then high again, so
a core reset of any length leaves both pointers at zero. The read side clears
its own pointer while the write side is not up, so a band that comes back
after its own reset primes from an empty FIFO. It reports the band down only
when the write side drops after having been up since the core reset, so the
handshake that follows a core reset is not a fault.
The time base reads both FIFOs in the last cycle of a frame and presents the
sample pair from frame cycle 0 for the whole frame.

The points below are the behaviour we built where the interface text leaves
room. They are proposed for the specification.

Stream timing
~~~~~~~~~~~~~

* The first cycle after a core reset is frame cycle 0 of ``T`` = 0, so
  ``o_tick`` is high in that cycle. It is the cycle that begins at the last
  core-clock edge at which ``i_rst_n`` is low, so a pop at the tick that
  ends the frame of ``T`` moves the read pointer ``22 (T + 1)`` core-clock
  edges after that edge.
* ``o_sample``, ``o_time``, ``o_snap`` and ``o_band_slip`` change in frame
  cycle 0 and hold for the frame.
* A band writes its first entry at the fourth sample-clock edge after the
  core edge at which its enable is set. Two edges synchronize the enable and
  one registers it. After a
  core reset, writes resume a few sample-clock cycles after the reset ends,
  once the handshake between the two sides has completed.
* When a band is disabled the time base drains its FIFO, so a band that is
  enabled again primes afresh.

Slips
~~~~~

* The sample of the frame that sees a slip is bad, and ``o_band_slip`` is
  high for that frame. ``EV_FE_SLIP`` carries the frame's ``T``.
* The drop count of the write side is a single bit that toggles on every
  dropped sample, which is a one-bit Gray count. Drops come at most once per
  sample period, so the core sees every change through the synchronizer.
* An overflow loses the incoming sample. After the tick that handles it the
  oldest entries above the priming level are discarded. The delivered stream
  can therefore show two breaks for one overflow slip: one where the newest
  sample was lost and one where the oldest entries were discarded.
* A band going down is not a slip. It raises ``EV_FE_DOWN`` once, when the
  band goes down while it is enabled, and it does not count in ``SLIPS``.
  The handshake that follows a core reset does not raise it. The event is
  held until the last cycle of the frame, so that it can carry the ``T`` of
  the first bad sample.
* Only an enabled band can be down. A disabled band is never down, so a
  reset of its sample domain sets no ``FAULT`` or ``STATUS`` bit, records no
  event and sets no interrupt or error bit. A band that is enabled while its
  write side is down (its sample domain was reset after having been up) is
  down from the cycle after the ``CTRL`` write. It then raises
  ``EV_FE_DOWN``, ``FAULT`` bit 2, ``IRQ_STATUS`` bit 8 and ``ERR_STATUS``
  bit 7 once, as any band going down does.

Counters
~~~~~~~~

``SAMPLES``, ``SATURATED`` and ``GAPS`` count entries read from the FIFO.
An entry is counted at the core-clock edge that reads it from the FIFO.
Entries discarded after an overflow or behind a lost stop and entries drained
from a disabled band are counted too, because they are read like any other
entry. Bad samples
that the time base inserts (band not primed, slip, stall, down or disabled) are not
FIFO entries and are not counted in ``GAPS``. ``GAP_END`` is 0 after a core
reset, and the first good sample after the reset sets it.

Conditioning
~~~~~~~~~~~~

Each band has a level histogram and a pulse blanker in the core domain,
between its FIFO and the time base. Both work on the sample the time base
delivers for each ``T``, in the last cycle of the frame before it. The
histogram sees the raw levels, because an external AGC needs the true
level distribution. The blanker follows it, so the capture, the lanes and
the verification correlators all see the blanked stream.

Writes to ``HIST_LEN``, ``BLANK_CTRL`` and ``BLANK_HOLD`` and a release
through ``HIST_STATUS`` are stamped with the current ``T``, the value that
``TIME_LO`` would read in the same cycle. They take effect from sample
``stamp + 1``, whichever frame cycle the write lands in. The register block
passes the written value on in the cycle of the write, so a write in the
last frame cycle still counts for the sample taken on that edge.

Histograms
~~~~~~~~~~

A histogram counts, over a window of ``N`` = ``HIST_LEN`` samples, how often
each I level and each Q level occurs, and how many samples are saturated
(I or Q at the largest magnitude). Bin ``k`` counts level
``2k - (2^w - 1)``, with ``w`` = ``SAMPLE_WIDTH``. A bad sample counts in no
bin but still takes its place in the window, so the I bins of a window sum
to ``N`` minus the bad samples in it. Blanked samples are counted with their
raw levels.

* Writing ``HIST_LEN`` with stamp ``T0`` drops the window being counted,
  clears the missed count and starts window 0 at sample ``T0 + 1``. Window
  ``k`` covers samples ``T0 + 1 + kN`` to ``T0 + (k+1)N``. Writing 0 stops
  the histogram. The held set and ``READY`` are left as they are.
* At the end of a window its counts are copied into the held set when
  ``READY`` is 0. ``READY`` is then set, ``HIST_START`` holds the first
  sample of the window and ``IRQ_STATUS`` bit 10 (L1) or 11 (L2) is set.
  When ``READY`` is 1 the window is discarded and the missed count (which
  wraps at 256) goes up by one.
* A window that ends at sample ``E`` is handed over on the last edge of
  the frame before ``E``, so the new held set and ``READY`` are seen from
  the first cycle in which ``T`` is ``E``. Nothing else changes the held set,
  so a host that sees ``READY`` at 1 reads a complete set for as long as it
  leaves ``READY`` set.
* Writing 1 to ``READY`` with stamp ``Tr`` releases the held set. A window
  that ends at ``Tr + 1`` or later can then be loaded. A set loaded for a
  window ending at ``E`` can only be released by a write with
  ``Tr >= E``.

``HIST_SEL`` picks the count that ``HIST_DATA`` returns from the held set.
Selections that name no count read 0, and so do the level bins above
``2^w - 1`` on a 2-bit build.

=========  ===========================================
HIST_SEL   Count
=========  ===========================================
0 - 15     I level bin ``k`` = ``HIST_SEL``
16 - 31    Q level bin ``k`` = ``HIST_SEL - 16``
32         saturated samples
=========  ===========================================

Counts are 24 bits wide, as is ``HIST_LEN``, so a count never wraps. The
counting set and the held set of one band take 1,584 flops at 4-bit
samples, below the 4,096-bit limit for a register array, so they need no
RAM.

Blanking
~~~~~~~~

While ``BLANK_CTRL`` bit 0 is set, a good sample whose I or Q level has a
magnitude of at least the blanking level (``BLANK_CTRL`` 12:8) is a pulse
sample. The pulse samples and the ``H`` = ``BLANK_HOLD`` samples after the
last of them are delivered with I and Q at level 0. A blanked sample is
still a good sample, because blanking is normal operation, so it marks no
dwell or dump bad and leaves ``GAP_END`` alone. ``BLANKED`` counts the
blanked samples.

* The tail counts sample times, bad samples included. A pulse sample loads
  the tail with ``H``, and every later sample that is not a pulse takes one
  off it. A good sample is blanked while the tail is not 0. A bad sample
  stays bad and does not count in ``BLANKED``.
* Clearing the enable clears the tail. A new ``BLANK_HOLD`` is loaded at
  the next pulse sample and does not shorten a tail in progress.
* A blanking level of 0 blanks every good sample. A level above the
  largest of the format (15 at 4 bits, 3 at 2 bits) blanks none.
* ``SAMPLES``, ``SATURATED``, ``GAPS`` and the histograms see the raw
  samples.

Events
~~~~~~

The time base has five event sources: a slip on each band, each band going
down, and a dropped snapshot. Each source holds one pending event until the
event output takes it, and pending events leave in the order listed here.
An event from a source that already holds one is dropped.
Argument 3 of every time-base event is the number of time-base events
dropped after the core reset and before the cycle in which the event leaves
its source.

=================  ============  ==========================  =================
Event              Argument 0    Argument 1                  Argument 3
=================  ============  ==========================  =================
``EV_FE_SLIP``     band          0 underflow, 1 overflow     events dropped
``EV_FE_DOWN``     band          0                           events dropped
``EV_SNAP_DROP``   snapshot      0                           events dropped
                   number
=================  ============  ==========================  =================

Snapshots
~~~~~~~~~

* The schedule is loaded from ``SNAP_EPOCH`` while ``SNAP_CTRL`` is 0. While
  it is enabled, each snapshot sample adds the current ``SNAP_PERIOD`` to
  find the next one. The host must therefore write the epoch before setting
  the enable.
* The snapshot number counts every snapshot sample from 0, dropped ones
  included, so a dropped snapshot shows as a missing number in the
  measurement ring.
* The snapshot store has two halves, taken in turn. One half collects while
  the other drains to the measurement interface. A half is free again in
  the cycle after its last record is accepted there.
* A snapshot sample is taken when the next half in turn is free in the last
  cycle of the frame before it. Otherwise it is dropped. The halves drain in
  the order they were filled, so the next half is busy only when the other
  one is busy too, and a drop always means that neither half is free.
  ``o_snap`` stays low for a dropped snapshot, so the lanes keep their flags
  that run from the previous measurement.
* A record is written for every populated channel, in channel order, and
  the records of one snapshot all leave before those of the next.
* A channel whose lane wrote no entry in the snapshot frame gives a record
  with the header only: its channel, state IDLE, valid 0, the snapshot
  number and sample, and every other field zero. An IDLE channel gives the
  same record even when its lane wrote it, because the phase of a slot that
  was never started is whatever its state memory holds.
* The lane writes slot ``s`` in frame cycle ``s+2`` of the snapshot frame,
  so every write lands in that frame with four cycles to spare. A write
  outside a snapshot frame fails an assertion.
* While the measurement interface takes a record every cycle, the store
  gives one every cycle. A store read is issued only when the record
  register or its skid register will have room for it.
