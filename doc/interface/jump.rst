LFSR jump engine
----------------

A programmable generator (see Programmable LFSR) is placed at a position by
jump-ahead, never by stepping. With ``A`` the companion matrix of the taps
over GF(2), the state at position ``p`` of the short cycle (``0 <= p < K``)
is ``A^p`` times the initial state. The engine holds the matrices ``A^(2^i)``
for ``i`` = 0..19 and multiplies the initial state by the matrix of every set
bit of ``p``. It runs all 20 stages for every request, so its timing does not
depend on ``p``. Each lane and the units that place CM and CL generators have
their own engine.

Because the short cycle ends in a reload, ``A^K`` is not the identity, and a
position is never reached by a relative jump from a current state. Every
request names a base position ``c`` and a signed distance ``d`` and the
engine jumps from the initial state to ``p = (c + d) mod K``.

Requests and responses
~~~~~~~~~~~~~~~~~~~~~~

=================  ======  ====================================================
Field              Width   Meaning
=================  ======  ====================================================
``taps``           32      tap word
``init``           32      initial state
``length``         20      short-cycle length ``K``, 1 to 2^20 - 1
``base``           20      ``c``, 0 to ``K - 1``
``delta``          21      ``d``, signed, ``|d| < K``
``tag``            8       returned with the response
``state``          32      response: the state at ``p``
``position``       20      response: ``p``
=================  ======  ====================================================

A request is accepted in a cycle with valid and ready high. Every accepted
request gets exactly one response, a one-cycle pulse, in request order.

Matrices
~~~~~~~~

The engine builds the matrices itself when a request carries a tap word it
does not hold. The build writes ``A`` and squares it 19 times. It holds the
matrices of the two most recently used tap words, so CM and CL requests can
alternate without a build. A build starts only when no jump is in progress,
and requests wait while it runs.

The matrices are stored by column in four one-port RAM banks of 40 words of
256 bits. Bank ``g`` holds columns ``8g`` to ``8g+7`` of every matrix, so a
matrix is read in four cycles with eight columns per cycle. Four jump units
share the banks. Unit ``u`` reads bank ``(t - u) mod 4`` in cycle ``t``, so
the units never meet on a bank.

Timing
~~~~~~

``JUMP_LATENCY_MAX`` is 512 cycles from acceptance to the response. It
covers the worst case, in which a request with new taps arrives while all
four units are busy.

============================================  ========
Step                                          Cycles
============================================  ========
position ``p`` formed after acceptance        1
wait for a free unit, at most                 84
jump on a unit, dispatch to response          82
wait for the units to drain before a build    82
matrix build                                  343
============================================  ========

A request whose taps are held is answered within 168 cycles, and one with
new taps within 509 cycles. Each unit takes 84 cycles per jump, so the
engine sustains one jump per 21 cycles. The worst latency measured by
``dv/tb/jump/run.sh`` is 506 cycles.

Sizes
~~~~~

The matrix banks hold 40,960 bits in four 64 x 256 one-port macros. The
squaring source (1,024 bits) and the unit and request registers are flops.
