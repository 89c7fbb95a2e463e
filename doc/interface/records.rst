Records and events
------------------

The block writes three rings in host memory: measurement, correlator and
event. A record is a whole number of 64-bit beats, written little-endian as
one INCR burst. Unused bits are zero.

=============  =======  =====
Ring           Record   Beats
=============  =======  =====
measurement    64 B     8
correlator     128 B    16
event          128 B    16
=============  =======  =====

Beat 0 of every record has the record type in bits 7:0 (1 measurement,
2 correlator, 3 event) and the channel in bits 15:8 (0xFF when none).

Measurement record
~~~~~~~~~~~~~~~~~~

====  =======  ================================================
Beat  Bits     Field
====  =======  ================================================
0     18:16    applied channel state
0     24       valid
0     25       carrier phase discontinuous
0     26       secondary code resolved
0     27       cycle slip since the previous measurement
0     63:32    snapshot number, from 0 after reset
1     63:0     snapshot sample ``T``
2     15:0     code phase fraction, 2^-16 chip
2     30:16    chip index
2     47:32    epoch count
3     15:0     carrier phase fraction, 2^-16 cycle
3     47:16    carrier phase integer cycles, signed
4     31:0     carrier rate
4     63:32    code rate
====  =======  ================================================

One record is written per populated channel, in channel order, for every
snapshot. The record of an IDLE channel holds only its channel, the state
IDLE, valid 0, the snapshot number and the sample, and every other field is
zero.

Bit 27 is set when an update with the slip bit applied after the channel's
previous measurement, up to and including the snapshot sample, so each slip
is reported once.

Correlator record
~~~~~~~~~~~~~~~~~

====  =======  ================================================
Beat  Bits     Field
====  =======  ================================================
0     18:16    channel state after this dump
0     24       dump bad (a bad sample, a parity error or a pending reload)
0     25       parity error in the integration
0     26       an accumulator saturated
0     27       secondary code resolved
0     28       code reload pending or failed during the integration
0     29       front-end fault (a bad sample of the band in the integration)
1     63:0     dump sample ``T`` (last sample of the integration)
2-7   31:0     I of VE, E, P, L, VL, D (beats 2 to 7)
2-7   63:32    Q of the same arm
8     31:0     PLL discriminator
8     63:32    FLL discriminator
9     31:0     DLL discriminator
9     47:32    C/N0, dB-Hz x 256
9     63:48    phase-lock indicator, Q1.15
10    31:0     carrier rate posted
10    63:32    code rate posted
11    63:0     sample at which the posted update applies
====  =======  ================================================

Accumulators are sign-extended from ``ACC_WIDTH`` bits. The scaling of the
discriminators and indicators is given under Loop engine.

Event record
~~~~~~~~~~~~

====  =======  ================================================
Beat  Bits     Field
====  =======  ================================================
0     23:16    event code
0     31:24    job or task id
0     39:32    flags
1     63:0     sample ``T`` of the event
2     31:0     argument 0
2     63:32    argument 1
3     31:0     argument 2
3     63:32    argument 3
====  =======  ================================================

``EV_ACQ_RESULT`` uses the rest of the record:

====  =======  ================================================
Beat  Bits     Field
====  =======  ================================================
0     15:8     job channel
0     31:24    job id
1     63:0     capture start sample
2     63:0     floor sum ``Fsum``
3     7:0      floor power exponent ``2 E_ref``
3     8        capture bad
3     9        aborted
3     10       floor test passed
3     11       second-peak test passed
3     15:12    number of candidates
3     63:32    saturated components of the job's transforms
4-11  47:0     candidate ``i`` in beat ``4+i``: 47:32 code point, 31:24 bin (signed), 23:16 power exponent, 15:0 power
====  =======  ================================================

A job with ``reuse`` reports the capture start and the capture-bad flag of
the capture it searched.

The result of an aborted job holds its job id, its channel and the aborted
flag, and every other field is 0, whether the abort came during the capture,
the transforms or the peak search.

Event codes
~~~~~~~~~~~

=====  ======================  ==============================================
Code   Name                    Meaning
=====  ======================  ==============================================
0x01   ``EV_ACQ_RESULT``       a job finished (layout above)
0x02   ``EV_CONFIRM``          a confirmation task finished
0x03   ``EV_LOSS_OF_LOCK``     a channel lost lock and entered COAST
0x04   ``EV_LOST``             a loss episode ended in LOST
0x05   ``EV_LOAD_LATE``        a state load arrived after its sample and was refused
0x06   ``EV_UPDATE_LATE``      a rate update arrived after its sample and was applied at once
0x07   ``EV_HANDOVER_ABORT``   an L2C handover was aborted
0x08   ``EV_HANDOVER_DONE``    an L2C handover succeeded
0x09   ``EV_REACQ_DONE``       a reacquisition task succeeded
0x0A   ``EV_PARITY``           a code-memory parity error (argument 0: 0 tracking read, 1 verification read)
0x0B   ``EV_RELOAD_FAIL``      a code reload failed
0x0C   ``EV_LOAD_DONE``        a host code load finished
0x0D   ``EV_LOAD_ERROR``       a host code load failed on an AXI error
0x0E   ``EV_FE_SLIP``          a front-end FIFO slip (argument 0: band, argument 1: 0 underflow, 1 overflow)
0x0F   ``EV_FE_DOWN``          a band went down (argument 0: band)
0x10   ``EV_SYNC``             secondary code resolved
0x11   ``EV_CYCLE_SLIP``       a cycle slip was flagged
0x12   ``EV_SNAP_DROP``        a whole snapshot was dropped
0x13   ``EV_TRACK``            a channel reached TRACK
0x14   ``EV_JOB_ABORTED``      reserved and never raised: an abort is reported by the job's ``EV_ACQ_RESULT``
0x15   ``EV_LOAD_REFUSED``     a code load was refused
0x16   ``EV_CHAN_ERROR``       a channel entered ERROR (argument 0: cause)
=====  ======================  ==============================================
