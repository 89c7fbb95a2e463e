Registers
---------

The AXI4-Lite slave is 32 bits wide with a 16-bit byte address. Accesses are
whole words (``wstrb`` other than ``4'hF`` is accepted and applied per byte on
read-write registers). AW and W may arrive in either order, and the slave
takes one write and one read at a time. A read or write of an unmapped
address returns SLVERR and changes nothing. A write to a read-only register
is ignored and returns OKAY. RW1C bits clear where a 1 is written.
An address that is not a multiple of 4 is unmapped, and so are the
offsets of a window that its tables do not list.

The map is split into windows. The global, front-end, acquisition and channel
windows are held by the register block. The ring and code-load window, the
loop-engine window and the verification window are served by their units.
An access to one of them that its unit has not answered 64 cycles after the
request returns SLVERR, so a unit that never answers cannot hang the bus.

Access timing. The slave starts an access at the first clock edge after it
has taken the access's AW and W (or AR), provided no earlier access is in
progress and the response of the previous access of the same kind has been
accepted. When a read and a write both wait, they are started in turn, so a
write waits for at most one read. A write takes effect at its start edge,
and a ``COMMIT`` or ``CMD`` write is stamped with the ``T`` of that edge. For
the global, front-end and acquisition windows the response is valid from
the edge after the start. The channel window and the unit windows answer
later.

================  =================  ========================================
Window            Address range      Contents
================  =================  ========================================
global            0x0000 - 0x00FF    identity, control, interrupts, time
front end         0x0100 - 0x01FF    per-band counters, histograms and blanking (L1 at 0x100, L2 at 0x140)
acquisition       0x0200 - 0x02FF    job queue and measured cycles
DMA               0x0300 - 0x03FF    rings and code loads (see DMA)
loop engine       0x0400 - 0x04FF    loop profiles, lock, recovery and handover retry settings (see Loop engine)
verification      0x0500 - 0x05FF    task settings (see Verification)
channels          0x1000 - 0x1FFF    channel ``c`` at ``0x1000 + 0x80 c``
================  =================  ========================================

Global window
~~~~~~~~~~~~~

=======  ==================  ======  ============  =============================================
Offset   Name                Access  Reset         Fields
=======  ==================  ======  ============  =============================================
0x000    ``ID``              RO      0x4D4C5331
0x004    ``PARAMS``          RO      build         4:0 log2 ``FFT_POINTS``, 13:8 ``CHANNELS``, 19:16 ``SAMPLE_WIDTH``, 28:24 ``ACC_WIDTH``
0x008    ``CODE_CHIPS``      RO      build         13:0
0x010    ``CTRL``            RW      0             0 L1 enable, 1 L2 enable, 2 L1 format, 3 L2 format (0 offset binary, 1 sign-magnitude)
0x014    ``STATUS``          RO      0             0 L1 primed, 1 L2 primed, 2 L1 down, 3 L2 down, 4 FFT busy, 11:8 jobs queued
0x018    ``TIME_LO``         RO      0             ``T`` 31:0; a read latches ``TIME_HI``
0x01C    ``TIME_HI``         RO      0             ``T`` 63:32 as latched
0x020    ``IRQ_STATUS``      RW1C    0             sticky, bits below
0x024    ``IRQ_ENABLE``      RW      0             ``o_irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``
0x028    ``ERR_STATUS``      RW1C    0             sticky, bits below
0x030    ``UPDATE_DELAY``    RW      400           samples from a dump to the sample its update applies at. It must be shorter than the dump of every running channel.
0x034    ``TMBOC_LO``        RW      0x20000051    TMBOC mask bits 31:0 (bit ``i`` set: chip ``i`` mod 33 is BOC(6,1))
0x038    ``TMBOC_HI``        RW      0             0 mask bit 32
0x03C    ``HALF_BIN_WORD``   RW      13120         half-bin offset of L1C, CM and CL jobs (50 Hz)
0x040    ``SNAP_EPOCH_LO``   RW      0             first snapshot sample 31:0
0x044    ``SNAP_EPOCH_HI``   RW      0             first snapshot sample 63:32
0x048    ``SNAP_PERIOD``     RW      0             samples between snapshots, 0 for one snapshot
0x04C    ``SNAP_CTRL``       RW      0             0 enable
0x050    ``SNAP_DROPS``      RO      0             snapshots dropped whole
0x054    ``UPDATE_LATENCY``  RO      0             worst cycles from a dump reaching the head of its lane FIFO to its update being posted
0x05C    ``HALF_BIN_E1``     RW      16400         half-bin offset of E1C jobs (62.5 Hz)
=======  ==================  ======  ============  =============================================

Interrupts. Each bit of ``IRQ_STATUS`` is set in the cycle after its source
fires and stays set until the host writes 1 to it. ``IRQ_ENABLE`` has the same
layout and keeps bits 15:0. ``o_irq`` is registered from
``|(IRQ_STATUS & IRQ_ENABLE)``, so it follows the status by one cycle.

===  ==========================  ==============================================================
Bit  Source                      Set when
===  ==========================  ==============================================================
0    event record written        an event record is acknowledged OKAY
1    measurement record written  a measurement record is acknowledged OKAY
2    correlator record written   a correlator record is acknowledged OKAY
3    ring drop                   any ring drops a record
4    ring stopped                a ring stops on an error response
5    code load done              a host load completes
6    code load failed            a host load is refused or fails on an error response
7    reload failed               a reload fails
8    front-end fault             a band slips, or an enabled band goes down
9    snapshot dropped            ``SNAP_DROPS`` counts
10   L1 histogram ready          an L1 window is loaded into the held set
11   L2 histogram ready          an L2 window is loaded into the held set
12   acquisition job done        the event ring takes an ``EV_ACQ_RESULT``, aborted jobs included
13   channel tracking            the loop engine offers ``EV_TRACK``
14   channel lost lock           the loop engine offers ``EV_LOSS_OF_LOCK`` or ``EV_LOST``
15   verification task finished  the event ring takes ``EV_CONFIRM``, ``EV_HANDOVER_DONE``,
                                 ``EV_HANDOVER_ABORT`` or ``EV_REACQ_DONE`` from the
                                 verification unit
===  ==========================  ==============================================================

The loop engine pushes its events, so bits 13 and 14 are set whether or not
the ring has room for the record. Bits 12 and 15 are set when the event is
taken, which includes events that the ring then drops. Events of these codes
from any other source set no bit.

``ERR_STATUS`` bits: 0 AXI error on a record write, 1 AXI error on a code
read, 2 code load refused, 3 parity error, 4 reload failed, 5 state load
refused as late, 6 front-end slip, 7 front-end band down.

Front-end window
~~~~~~~~~~~~~~~~

Band ``b`` (0 L1, 1 L2) is at ``0x100 + 0x40 b``.

=======  ==================  ======  ======  ==============================================
Offset   Name                Access  Reset   Fields
=======  ==================  ======  ======  ==============================================
0x00     ``SAMPLES``         RO      0       good samples delivered
0x04     ``SATURATED``       RO      0       samples at the largest level on I or Q
0x08     ``GAPS``            RO      0       bad samples delivered
0x0C     ``SLIPS``           RO      0       FIFO slips
0x10     ``GAP_END_LO``      RO      0       ``T`` of the first good sample after the last bad one, 31:0
0x14     ``GAP_END_HI``      RO      0       63:32
0x18     ``FAULT``           RW1C    0       0 gap seen, 1 slip, 2 band down
0x1C     ``BLANKED``         RO      0       samples zeroed by blanking
0x20     ``HIST_LEN``        RW      0       23:0 samples per histogram window, 0 stops
0x24     ``HIST_STATUS``     RW1C    0       0 ready (RW1C), 15:8 windows missed (RO)
0x28     ``HIST_SEL``        RW      0       5:0 bin read through ``HIST_DATA``
0x2C     ``HIST_DATA``       RO      0       23:0 selected count of the held set
0x30     ``HIST_START_LO``   RO      0       ``T`` of the first sample of the held window, 31:0
0x34     ``HIST_START_HI``   RO      0       63:32
0x38     ``BLANK_CTRL``      RW      0       0 enable, 12:8 blanking level
0x3C     ``BLANK_HOLD``      RW      0       15:0 samples blanked after the last pulse sample
=======  ==================  ======  ======  ==============================================

The counters wrap. ``HIST_LEN``, ``BLANK_CTRL`` and ``BLANK_HOLD`` writes and
``HIST_STATUS`` releases are stamped with the current ``T`` and take effect
from sample ``stamp + 1``. The histogram and blanking rules are given under
Front end and time base notes.

Acquisition window
~~~~~~~~~~~~~~~~~~

=============  ==================  ======  ======  ==============================================
Offset         Name                Access  Reset   Fields
=============  ==================  ======  ======  ==============================================
0x200-0x21C    ``JOB_W0..7``       RW      0       job descriptor staging words 0 to 7
0x220          ``JOB_PUSH``        WO      --      any write pushes the staged job; SLVERR when refused
0x224          ``JOB_STATUS``      RO      0       3:0 jobs queued, 8 a job is running
0x228          ``JOB_CTRL``        WO      --      0 flush the queue, 1 abort the running job
0x22C          ``BIN_CYCLES``      RO      0       cycles of the last bin
0x230          ``SEARCH_CYCLES``   RO      0       cycles of the last search, from the end of its capture
0x234          ``JOB_W8``          RW      0       job descriptor staging word 8
=============  ==================  ======  ======  ==============================================

A push is refused with SLVERR, and nothing is queued, when the queue holds 8
jobs, when the staged ``channel`` field is not below ``CHANNELS``, when
the staged ``code_rate`` is above ``0xC0000000`` or the staged ``step`` is
above ``21 * 2^32`` (Acquisition, Job descriptor), or when it stages an E1C
job on the L2 band.

A pushed job holds its channel's code in use until its search has ended,
its result has been taken by the event ring and, when ``confirm`` is set,
its candidates have been taken by verification. Verification then holds the
code while any of its tasks reads it, which covers the confirmation and the
CL stage. While the code is in use, a code load into that channel is refused
with ``EV_LOAD_REFUSED`` and ``ERR_STATUS`` bit 2, as the DMA section
describes. A flush releases the channels of the jobs it drops.

Channel window
~~~~~~~~~~~~~~

Channel ``c`` is at ``0x1000 + 0x80 c``. Offsets 0x00 to 0x2C form the
shadow set. Writing 1 to ``COMMIT`` stamps the set with the current ``T``.
The set applies at the channel's first dump boundary after the stamp, or at
once when the channel is IDLE. Until then the set is frozen, writes to it
return SLVERR, and ``COMMIT`` reads 1. A dump boundary whose sample equals
the stamp does not apply the set.

A set committed on an IDLE channel at least two samples before the apply
sample ``A`` of its start (the start's stamp plus ``UPDATE_DELAY``) applies
at once, and the start runs under it in every field. From sample ``A - 1``
until ``STATE`` has left IDLE the host writes no ``COMMIT`` for the channel,
and it commits the set of a channel that verification can load (the channel
of a job with ``confirm``, or a handover target) before it pushes the job or
enables the handover. A commit in that window can make the lane refuse the
start (``EV_LOAD_LATE``), or apply at once while the lane already runs the
channel, and the lane then takes a new ``DUMP_CHIPS`` one or two samples
after the set applies (Correlator lane notes, Dump count).

A set that changes the signal (``CFG`` bits 0 and 19), ``CODE_LEN``,
``SEC_LEN`` or a code register (``CM_TAPS`` to ``CL_LEN``) makes the lane
fetch the start's code words or place its CM and CL generators again, which
takes time. Such a set must be committed at least 10 samples before ``A``
when it is an L1C or E1 set, the lead of a new load, and at least 100
samples before ``A`` when it is an L2C set (Correlator lane notes, Sets
applied to a pending load). One committed later, up to ``A - 2``, still
applies at once. The start then runs under it if the lane has the new code
by ``A``, and is otherwise refused (``EV_LOAD_LATE``), which leaves
``STATE`` IDLE under the new set. A start never runs with the code of the
set that was replaced. The loop engine checks the code and dump lengths of
an E1 start against the set in force when it serves the start command, not
against a later set (Loop engine).

A set frozen on a channel that a stop takes to IDLE applies when the loop
engine serves the stop, while the lane runs the channel until the stop's
apply sample (the stop's stamp plus ``UPDATE_DELAY``). A set committed in
that span finds ``STATE`` IDLE and applies at once as well. The loop engine
drops the channel's dumps from the service of the stop, so such a set first
shows in the dumps of the next start.

A set that applies on a running channel keeps the signal and band (``CFG``
bits 0, 1 and 19), ``CODE_LEN`` and the code registers (``CM_TAPS`` to
``CL_LEN``). The channel is stopped to change them, and a set that changes
them is committed after the stop's apply sample, because the lane still
reads them for the channel until then. Otherwise the channel's code phase
is not specified, and until that sample the lane can read code words outside
the channel's area.

The loop engine runs the program of a dump under the set in force during its
integration, so a set that applies at a dump boundary governs the dumps after
that boundary. The dump that ends at the boundary runs under the set it
replaced, whenever the engine serves it (see Loop engine, Channel set of a
dump).

=======  ====================  ======  ======  ==============================================
Offset   Name                  Access  Reset   Fields
=======  ====================  ======  ======  ==============================================
0x00     ``CFG``               RW      0       0 signal bit 0, 1 band, 5:2 S1, 10:6 S2 (at most 16), 12:11 loop profile, 13 automatic handover, 18:14 paired L1C channel, 19 signal bit 1
0x04     ``CODE_LEN``          RW      0       14:0 primary chips (L1C, E1) or CM chips (L2C)
0x08     ``DUMP_CHIPS``        RW      0       14:0 chips per dump (composite chips for L2C), a divisor of the epoch
0x0C     ``SEC_LEN``           RW      0       10:0 secondary code bits, 0 for none
0x10     ``CM_TAPS``           RW      0
0x14     ``CM_INIT``           RW      0
0x18     ``CL_TAPS``           RW      0
0x1C     ``CL_INIT``           RW      0
0x20     ``CL_LEN``            RW      0       19:0 CL short cycle
0x30     ``COMMIT``            RW      0       write 1 commits; reads 1 while frozen
0x34     ``CMD``               WO      --      1:0 operation: 1 stop (to IDLE), 2 start from the start registers
0x38     ``STATE``             RO      0       2:0 channel state (0 IDLE, 1 PULL_IN, 2 TRACK, 3 COAST, 4 REACQ, 5 LOST, 6 ERROR)
0x40     ``START_CARR_RATE``   RW      0       carrier rate, signed cycles/sample x 2^32
0x44     ``START_CODE_RATE``   RW      0       code rate, chips/sample x 2^32
0x48     ``START_CHIP``        RW      0       14:0 chip index
0x4C     ``START_CODE_FRAC``   RW      0       code phase fraction, 2^-32 chip
0x50     ``START_EPOCH``       RW      0       15:0 epoch count
0x54     ``START_CARR_FRAC``   RW      0       carrier phase fraction, 2^-32 cycle
0x58     ``START_CL``          RW      0       19:0 CL position in chips
=======  ====================  ======  ======  ==============================================

The signal code is 0 for L1C, 1 for L2C and 2 for Galileo E1 OS. Code 3 is
reserved, and a ``CFG`` write that would store it returns SLVERR and changes
nothing. An L1C or L2C channel written with bit 19 clear keeps the layout of
earlier releases.

A start command is stamped with the current ``T`` and puts the channel into
PULL_IN with the start registers as its state at sample
``stamp + UPDATE_DELAY``. ``STATE`` reads PULL_IN from the lane's report that
it applied the start, and a start that the lane refuses as late leaves
``STATE`` as it was (see Loop engine, State loads). The command carries ``START_CHIP`` as the chip
index and ``START_CL`` as the CL position. For an L1C start the chip index
modulo 33 is derived from ``START_CHIP`` by the register block, and
``START_CL`` is not used. For an L2C start ``START_CHIP`` is the composite
chip index, and the lane places the CM and CL generators by jump from the
two positions, so the command carries zero LFSR states. The secondary index
is zero in both cases. An E1 start is built as an L1C start. Its chip index
modulo 33 is derived as well, and the lane does not use it, because E1 has no
TMBOC.

The loop engine drops an E1 start whose ``CODE_LEN`` is above ``CODE_CHIPS``,
or whose ``DUMP_CHIPS`` is 0 or above ``CODE_LEN``, and counts it in the loop
engine's ``CMD_DROPS``, so ``STATE`` stays as it was. The same holds for a
state load from verification. An E1 channel whose ``DUMP_CHIPS`` does not
divide ``CODE_LEN`` enters ERROR with ``EV_CHAN_ERROR`` cause 4 at the first
dump after its first epoch boundary (see Loop engine, Errors). L1C and L2C
channels are not checked, and their lengths remain the host's to keep (an
L1C ``CODE_LEN`` must be a multiple of 33, see Correlator lanes).
