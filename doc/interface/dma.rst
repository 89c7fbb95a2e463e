DMA
---

The DMA unit is the block's AXI4 master. It writes records into three rings
in host memory and reads code images from host memory into the lanes' code
memories. Every transfer is an INCR burst of 8-byte beats with all strobes
set, at most 16 beats long, and no burst crosses a 4 KB page. At most four
write bursts and two read bursts are outstanding. Write bursts carry the ring
number as their ID (0 measurement, 1 correlator, 2 event) and read bursts
carry ID 4. ``AxCACHE`` is 0011 and ``AxPROT`` is 000. Responses other than
OKAY are errors.

Record rings
~~~~~~~~~~~~

Ring ``r`` (0 measurement, 1 correlator, 2 event) is programmed at
``0x300 + 0x20 r``.

=======  ===============  ======  ======  ==============================================
Offset   Name             Access  Reset   Fields
=======  ===============  ======  ======  ==============================================
0x00     ``BASE_LO``      RW      0       ring base 31:0, aligned to the record size (low bits read 0)
0x04     ``BASE_HI``      RW      0       7:0 ring base 39:32
0x08     ``CTRL``         RW      0       0 enable, 12:8 log2 of the size in records (0 to 24)
0x0C     ``STATUS``       RO      0       0 stopped on an AXI error, 1 writes in flight
0x10     ``RD_INDEX``     RW      0       records the host has consumed
0x14     ``WR_INDEX``     RO      0       records written and acknowledged OKAY
0x18     ``ISSUE_INDEX``  RO      0       records accepted for writing
0x1C     ``DROPS``        RO      0       records dropped since reset, wraps
=======  ===============  ======  ======  ==============================================

The indices are free-running 32-bit record counts. Record ``i`` of a ring
of ``2^k`` records is written at ``BASE + (i mod 2^k) * B``, where ``B`` is
64 bytes for the measurement ring and 128 bytes for the other two. The host
reads records from ``RD_INDEX`` up to ``WR_INDEX`` and then writes the new
``RD_INDEX``.

The measurement and correlator rings each have one staging buffer of eight
records inside the block. The event ring has two of them: the drop buffer
takes the events of the loop engine, the code loads and the time base, and
the wait buffer takes the events of verification and the peak-search
results. Records leave a staging buffer in the order they entered it. When a
record reaches the head of its buffer the ring decides its fate:

* It is issued when the ring is enabled, not stopped and has room, which is
  when ``ISSUE_INDEX - RD_INDEX < 2^k``. Issuing assigns it index
  ``ISSUE_INDEX`` and increments ``ISSUE_INDEX``, so records in flight count
  against the room and a record never overwrites one the host has not read.
* A record of the wait buffer stays at the head while the ring is enabled
  and not stopped but has no room. It is issued once the host frees a
  record, and it is neither dropped nor counted.
* Otherwise it is dropped. ``DROPS`` increments and ``IRQ_STATUS`` bit 3 is
  set.

The event ring issues the older of its two head records first, by the order
in which the buffers took them. A record taken by both buffers in the same
cycle counts as taken after the drop buffer's. A drop-buffer record that
meets no room is dropped even while an older record waits in the wait
buffer. A dropped record is never issued, so the records written to the
event ring keep the order in which they were taken.

An issued record is written whole as one burst. ``WR_INDEX`` increments when
the record's write response is OKAY, in index order, and ``IRQ_STATUS`` bit 0,
1 or 2 is set for the event, measurement or correlator ring.

Write errors. An error response for record ``i`` stops the ring:
``ISSUE_INDEX`` is set back to ``i`` (which equals ``WR_INDEX``),
``STATUS`` bit 0 is set, ``IRQ_STATUS`` bit 4 and ``ERR_STATUS`` bit 0 are
set, and responses for records issued after ``i`` are ignored. Note that the
data of those later records may have reached memory. Records reaching the
head of a stopped ring are dropped and counted.

Restart. Writing ``CTRL`` with bit 0 set on a disabled ring enables it and
clears ``RD_INDEX``, ``ISSUE_INDEX``, ``WR_INDEX`` and the stop. The write
returns SLVERR and changes nothing while the ring still has writes in flight
(``STATUS`` bit 1). ``BASE_LO`` and ``BASE_HI`` return SLVERR while the ring
is enabled, and the size field of ``CTRL`` is taken only by a write to a
disabled ring. A size above 24 returns SLVERR. Disabling a ring lets its
writes in flight complete and drops the records that reach its head.

Record sources
~~~~~~~~~~~~~~

================  ===========  ===========  ===========  ===================  ===================
Source            Ring         Buffer       Handshake    Buffer full          Ring without room
================  ===========  ===========  ===========  ===================  ===================
time base         measurement  measurement  valid/ready  waits                dropped and counted
loop engine       correlator   correlator   push         dropped and counted  dropped and counted
loop engine       event        drop         push         dropped and counted  dropped and counted
code loads        event        drop         valid/ready  waits                dropped and counted
time base         event        drop         valid/ready  waits                dropped and counted
verification      event        wait         valid/ready  waits                waits at the head
peak search       event        wait         valid/ready  waits                waits at the head
================  ===========  ===========  ===========  ===================  ===================

A push source offers a record for one cycle and never waits. A push seen
with ``ready`` low is a drop that counts in ``DROPS`` of its ring. Each buffer
of the event ring takes one event per cycle. When several sources of the
same buffer are valid in the same cycle they are taken in this order: loop
engine, code loads, time base for the drop buffer, and verification before
the peak search for the wait buffer. While the wait buffer is full its
sources are held, so the peak search keeps its result until the host frees
room in the event ring. Loop-engine events are dropped and counted
meanwhile. The measurement record and the correlator
record are written as delivered. The event record is built from the event
as the Event record section states, and a peak-search result becomes an
``EV_ACQ_RESULT`` record.

Code loads
~~~~~~~~~~

================  ===================  ======  ======  ==============================================
Offset            Name                 Access  Reset   Fields
================  ===================  ======  ======  ==============================================
0x360             ``LOAD_ADDR_LO``     RW      0       host address 31:0 of the code image (bits 2:0 ignored)
0x364             ``LOAD_ADDR_HI``     RW      0       7:0 host address 39:32
0x368             ``LOAD_WORDS``       RW      0       8:0 primary words ``P``, 1 to ``ceil(CODE_CHIPS / 32)``
0x36C             ``LOAD_CMD``         WO      --      4:0 channel, 8 inject a parity error, 24:16 code-memory word to corrupt
0x370             ``LOAD_STATUS``      RO      0       0 busy, 1 done, 2 AXI error, 3 refused, 12:8 channel of the last load
================  ===================  ======  ======  ==============================================

Other offsets of the window return SLVERR. The code image in host memory is
``P + 32`` consecutive 64-bit words: the ``P`` primary words followed by the
32 words of the secondary table. Each word is one code-memory word, pilot
half in bits 63:32 and data half in bits 31:0. Image word ``j`` is written
to code-memory word ``j`` of the channel's area when ``j < P`` and to word
``ceil(CODE_CHIPS / 32) + j - P`` otherwise, in lane ``c / (CHANNELS/2)``
and slot ``c mod (CHANNELS/2)``.

A write to ``LOAD_CMD`` starts a load and clears ``LOAD_STATUS`` bits 3:1.
It returns SLVERR, and starts nothing, while the previous host load is
still busy. A load waits for a reload that is running. It then checks the
channel and is refused when any of these holds (argument 0 of the event in
parentheses):

* the channel is not IDLE (1);
* the channel's code is in use by an acquisition job (2);
* the channel is not below ``CHANNELS``, or ``P`` is 0 or too large (3).

A channel's code is in use from the push of a job that names the channel
until that job's search, confirmation and CL stage have ended, and while any
verification task reads it. The register block marks the channel in the
cycle after the ``JOB_PUSH`` write and holds the mark while the job waits in
the queue. The FFT engine raises its own mark in the cycle in which it takes
the job, which is the cycle in which the queue's mark falls, and clears it
when the search ends or is aborted. The peak search marks the channel from
that cycle until the result and, for a job with ``confirm`` set, the
candidates have been taken, and verification marks the channels that its
tasks read. A flush of the queue releases the
channels of the jobs it drops. A job whose channel is not below
``CHANNELS`` marks nothing. Several queued jobs may name the same channel,
and the channel stays in use until the last of them has been searched.

A channel whose start is pending (from the start command until ``STATE``
has left IDLE) still reads IDLE, so a load into it is accepted. The lane may
already hold code words of the old code for the start, so the host loads a
channel's code before it writes the start command.

A refused load writes nothing, records ``EV_LOAD_REFUSED``, sets
``LOAD_STATUS`` bit 3, ``IRQ_STATUS`` bit 6 and ``ERR_STATUS`` bit 2, and
leaves the channel's last load as it was. An accepted load becomes the
channel's last load. The channel's ``load busy`` flag is raised from the
check until the last word is in the code memory, and jobs and tasks that
read the channel's code wait for it. A load that completes records
``EV_LOAD_DONE`` (argument 0 is ``P``) and sets ``LOAD_STATUS`` bit 1 and
``IRQ_STATUS`` bit 5. An error response on any beat stops the load: no
further bursts are issued, the beats still due are drained without being
written, and the load records ``EV_LOAD_ERROR`` and sets ``LOAD_STATUS``
bit 2, ``IRQ_STATUS`` bit 6 and ``ERR_STATUS`` bit 1. Words written before
the error stay in the code memory.

Parity injection. When ``LOAD_CMD`` bit 8 is set, the code-memory word
given in bits 24:16 is written with a deliberately wrong parity, so the next
tracking read of that word reports a parity error. Reloads never inject.

Reloads. A lane raises a reload request for a slot after a parity error
and holds it until it sees the answer. The DMA serves host loads first and
then the lowest requesting channel. A reload repeats the channel's last
accepted load and is not checked against the channel state. It answers
with a one-cycle ``reload done`` for the lane, with the slot and an ``ok``
flag. The lane must drop its request within two cycles of the answer. A
reload fails when the channel has never been loaded (argument 0 is 2) or on
an error response (argument 0 is 1). A failed reload answers ``ok`` low,
records ``EV_RELOAD_FAIL`` and sets ``IRQ_STATUS`` bit 7 and ``ERR_STATUS``
bit 4, and an error response also sets ``ERR_STATUS`` bit 1.

Report timing. The answer of a reload comes at a fixed point, so that its
sample ``T`` follows from the AXI read trace:

* A successful reload raises ``reload done`` exactly 44 cycles (two frames)
  after the cycle of the handshake of the last R beat of its read, which is
  the beat with ``RLAST`` of its last burst. Its ``T`` is therefore the
  sample of that handshake plus 2. No other traffic, record or AXI write
  moves it.
* A failed reload raises ``reload done`` in the cycle in which it offers its
  ``EV_RELOAD_FAIL``, so its ``T`` is the sample field of that event.

The delay covers the wait of the last words for the code memory. After the
last beat at most four words are still on their way (two in the DMA's own
buffer and two in the lane's write hold), and the hold writes a word only
in a spare cycle of the code memory that the write port wins. A frame of 22
cycles holds at least six consecutive spare cycles, because the lane reads
at most one word in each of its 16 slot passes, and the round robin gives
the write port one cycle in any four in which it asks. The last word is
therefore in the hold, where every reader already sees it, at most 42
cycles after the handshake. An assertion checks that the DMA's buffer is
empty when the delay ends. The word may still wait in the hold after the
answer, and a read of it returns the new word. The channel's ``load busy``
flag stays raised until the answer.

Interrupt and error flags
~~~~~~~~~~~~~~~~~~~~~~~~~

The DMA reports one-cycle flags that the register block adds to the sticky
status registers.

=====================  ================================================
Status bit             Set by
=====================  ================================================
``IRQ_STATUS`` 0       event record acknowledged OKAY
``IRQ_STATUS`` 1       measurement record acknowledged OKAY
``IRQ_STATUS`` 2       correlator record acknowledged OKAY
``IRQ_STATUS`` 3       any record dropped
``IRQ_STATUS`` 4       a ring stopped on an error response
``IRQ_STATUS`` 5       host load done
``IRQ_STATUS`` 6       host load refused or failed on an error response
``IRQ_STATUS`` 7       reload failed
``ERR_STATUS`` 0       error response to a record write
``ERR_STATUS`` 1       error response to a code read (load or reload)
``ERR_STATUS`` 2       host load refused
``ERR_STATUS`` 3       an ``EV_PARITY`` event offered by the loop engine or verification
``ERR_STATUS`` 4       reload failed
``ERR_STATUS`` 5       an ``EV_LOAD_LATE`` event offered by the loop engine or verification
=====================  ================================================

Error bits 3 and 5 are set when the loop engine pushes the event, or when a
waiting source's event is taken, whether or not its record is written. The register block sets ``ERR_STATUS`` bits 6 and 7 and
``IRQ_STATUS`` bits 8 and 9 itself.
