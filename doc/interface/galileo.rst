Galileo E1 OS
-------------

An E1 channel tracks Galileo E1 OS on the L1 band with the L1C hardware. E1
shares the L1 carrier and the 1.023 Mchip/s chip rate with L1C. Its primary
codes are 4,092 chips long (4 ms), E1B carries data symbols at 250 per second
with no secondary code, and E1C, the pilot, carries a 25-chip secondary code
(100 ms). E1B and E1C each have half of the signal power.

Signal codes
~~~~~~~~~~~~

===============  =====  ============================================
Field            Code   Meaning
===============  =====  ============================================
channel signal   2      E1, set through ``CFG`` bits 19 and 0
job signal       3      E1C, an acquisition of the E1C pilot
===============  =====  ============================================

Signal definition
~~~~~~~~~~~~~~~~~

We write ``e_B`` for the E1B chip times the current symbol and ``e_C`` for
the E1C chip times the current secondary chip, each +1 or -1. ``sc_a`` is the
BOC(1,1) subcarrier and ``sc_b`` the BOC(6,1) subcarrier at the chip's phase,
with the signs that the L1C pilot uses (see Replica). The received signal is

``s = (e_B (a sc_a + b sc_b) - e_C (a sc_a - b sc_b)) / sqrt(2)``

with ``a = sqrt(10/11)`` and ``b = sqrt(1/11)``. Note the minus sign of the
pilot term. A receiver that treated E1C like the L1C pilot would lock half a
cycle from the true carrier and read every E1B symbol inverted, so the block
takes the sign into the E1C replica, as below.

Replica
~~~~~~~

Every time-domain correlator of an E1 channel, the lane arms and the
verification cells, uses a replica with levels of +-1 and +-2:

* E1C (pilot arms and verification cells):
  ``r_C = -c_C (3 sc_a - sc_b) / 2``, times the secondary chip once the
  channel is synchronized;
* E1B (data arm): ``r_B = c_B (3 sc_a + sc_b) / 2``.

Here ``c_B`` and ``c_C`` are the code chips as +1 or -1. The hardware forms
the level as a sign and a one-bit shift, so no multiplier is needed. The
L1C and L2C replicas do not change.

Code memory
~~~~~~~~~~~

An E1 channel holds E1C in the pilot half and E1B in the data half of its
code words, in the L1C word format, with ``CODE_LEN`` chips. The secondary
words hold the E1C secondary code, and ``SEC_LEN`` is its length (25 for the
E1C code). The tests use codes of their own, 4,092 chips long
on builds whose ``CODE_CHIPS`` holds them and 1,023 chips long at 4 samples
per chip on the reduced builds.
