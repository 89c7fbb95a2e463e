Verification unit notes
-----------------------

These notes add what the verification unit does where Verification leaves a
choice. We expect them to move into Verification once they are agreed.

Estimate store
~~~~~~~~~~~~~~

The dispatch keeps one estimate a channel, written one cycle after its
request. A word holds only the fields that a task reads (Requests from the
loop engine), 275 bits, so the store of the default build is six 32 x 46
register files. The store holds no channel number, because the channel is
its address. Lint checks that every stored field is read: the group setup
lists only ``sample`` and ``code_rate`` as unused, which the dispatch reads
itself, so a field added to the word and read nowhere is reported.

E1 cells
~~~~~~~~

The E1C replica reaches the cells as a sign and a doubling bit from the shared
replica arithmetic. The pipe registers the bit beside the sign in stage 3 and
shifts the wiped sample left by one in stage 4, on the way into the
accumulate register, so the stage count and the 21-cycle slot rule do not
change. The largest wiped sample is 15 x 22 = 330 (carrier table entries 12
and 10), or 660 at level 2. A cell can therefore reach the accumulator limit
of 2^27 - 1 only after 203,360 full-scale samples, so an E1 dwell of one code
period (65,472 samples at 16.368 MHz) never saturates.

The group forms 225 times the threshold, or 225 (2 t + floor(t / 2)) for E1,
once per candidate in the setup state and holds it in an 18-bit register. The
decision's floor product takes it from that register and grows by two bits,
and the product and compare stages keep their registers.

A confirmation takes the E1C code point as ``2 p mod N`` times ``CODE_LEN``,
so the conversion of Verification (Candidate) costs a shift and the
existing product, with no divider.

Idle registers
~~~~~~~~~~~~~~

While the channels track, the verification unit, the capture, the replica
builder and the FFT engine mostly have nothing to do. Their registers load
only with a valid bit or a busy state, so they hold their values while idle:

* each stage of a correlator pipe loads with the valid bit of the stage
  before it, and its result only in the cycle whose result valid it carries;
* the product and power stages of a group's decision load with the valid bit
  of the pipe result and of the product stage;
* the read stage of each jump engine unit loads only while the unit is
  active. The response age counters of the engine's checks count only while
  a response is outstanding.

Every held register keeps the value of the last valid cycle, and nothing
reads it before the next one, so every output and result is unchanged.
Assertions at the end of ``mls_verify_pipe``, ``mls_verify_decide`` and
``mls_lfsr_jump`` check that the held registers are stable while idle. The
phase counter of the jump engine still runs, because the engine's units
start at fixed offsets from it.

We counted register toggles with ``dv/activity/run.sh``, a toggle-coverage
build of the r1k top level limited to these units and the jump engines. It
clears the counts at one cycle and writes them 20,000 cycles later, and
``dv/activity/activity.py`` adds up the toggles of every ``_r`` register.
The windows were:

* ``track_l1c`` seed 16, from cycle 1,000,000, with four channels tracking;
* ``recovery_episode`` seed 33, from cycle 2,000,000, after its
  reacquisitions have loaded;
* ``acq_confirm_outcomes`` seed 125, from cycle 2,700,000, after two FFT
  jobs and their confirmations, while one group runs the dwells of a CL
  stage.

In the table, the task groups are counted without their pipes, and the four
jump engines are those of the verification unit, the replica builder and the
two lanes. The check registers are the pipe's write-back slot record and the
jump engines' response ages, which exist in simulation only.

========================  ======  ===========  =========  ============  =====================  =========  =============
Window, 20,000 cycles     RTL     Task groups  Pipes      Jump engines  Capture, replica, FFT  Total      Of it, checks
========================  ======  ===========  =========  ============  =====================  =========  =============
``track_l1c``             before  1,746,152    2,656,128  1,880,011     0                      6,282,291  1,920,011
``track_l1c``             after   0            0          120,000       0                      120,000    0
``recovery_episode``      before  1,219,222    2,439,005  1,879,985     0                      5,538,212  1,919,981
``recovery_episode``      after   0            0          120,000       0                      120,000    0
``acq_confirm_outcomes``  before  2,159,892    3,725,034  1,879,975     0                      7,764,901  1,919,971
``acq_confirm_outcomes``  after   5,284        1,292,707  120,000       0                      1,417,991  80,000
========================  ======  ===========  =========  ============  =====================  =========  =============

What remains in the idle windows is the two-bit phase counter of each jump
engine. In the last window the rest is the work of the running CL stage. The
capture, the replica builder outside its jump engine and the FFT engine had
no register toggle in any window before the change, including the one after
the FFT jobs, so their RTL was left as it was.
