Field synthesis
===============

The field unit (``bqk_field``) builds the optical field ``E = exp(L)·e^(j2πφ)``
from the log amplitude ``L`` and the Hilbert phase ``φ``. The log amplitude
enters straight from the log unit, in the same cycle as the Hilbert input, and
is delayed inside by exactly ``hilbert_latency(LANES)`` cycles, so it meets
the phase of the same block. The exponential comes from a table with linear
interpolation, and sine and cosine come from ``bqk_sincos``. Two multiplies
per lane give I and Q, rounded and saturated to signed 3.7. ``LANES`` is the
unit's own lane count, which the top sets to ``RLANES``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_valid``, ``i_apply``
     - in
     - 1
     - block valid and tag from the Hilbert output
   * - ``i_log``
     - in
     - ``LANES·12``
     - log amplitude from ``bqk_log``, signed 3.9, at the Hilbert input time
   * - ``i_phase``
     - in
     - ``LANES·12``
     - phase from the Hilbert output, unsigned turns
   * - ``o_valid``, ``o_apply``
     - out
     - 1
     - block valid and tag of the block on ``o_i``, ``o_q``
   * - ``o_i``, ``o_q``
     - out
     - ``LANES·10``
     - field, signed 3.7

The latency from ``i_phase`` to ``o_i`` is 5 cycles. Stages 1 to 3 are the
sine and cosine (in parallel with two stages of exponential and one delay),
stage 4 holds the two products and stage 5 the rounded field. The unit has no
settings and carries the tag with the valid bit.

Exponential
-----------

With ``L`` the delayed log amplitude (signed, -2048 to 2047):

#. ``i = floor(L / 32) + 64`` (7 bits, 0 to 127) and ``r = L mod 32``
   (5 bits).
#. ``a = floor((32·X[i] + Y[i]·r + 16) / 32)``, unsigned 14 bits, 3.11.

The table holds ``exp`` on a grid of 1/16 from -4, clamped below 8:

* ``X[i] = min(round(2048·exp((i - 64)/16)), 16383)`` for ``i`` = 0..128,
* ``Y[i] = X[i+1] - X[i]`` for ``i`` = 0..127.

``X[0..127]`` and ``Y[0..127]`` are stored. ``X`` is non-decreasing, so
``a`` never exceeds 16383.

Sine and cosine
---------------

``bqk_sincos`` is a per-lane block with parameters ``LANES``, ``PHASE_W`` (at
least 9) and ``OUT_W`` (at most ``PHASE_W + 9``). Its input is the phase ``p``
in unsigned turns of ``PHASE_W`` bits, and its outputs are ``sin(2πp/2^PHASE_W)``
and ``cos(2πp/2^PHASE_W)``, signed ``OUT_W`` bits with ``2^(OUT_W-2)`` for 1.0.
It has no valid, no reset and a latency of 3 cycles (fold, table read with
sign, interpolation). The field unit uses ``PHASE_W = 12`` and ``OUT_W = 14``.

With ``R = PHASE_W - 8``, ``Q = 2^(PHASE_W-2)`` and ``s = 18 + R - OUT_W``:

#. ``q = floor(p / Q)`` (quadrant) and ``u = p mod Q``.
#. ``vs = u`` and ``vc = Q - u`` (``vc`` runs from 1 to ``Q``).
#. For ``v`` in ``{vs, vc}``, ``k = floor(v / 2^R)`` (0 to 64) and ``r = v mod 2^R``.
#. The signed magnitude of ``v`` with sign ``σ`` is
   ``V = σ·(T[k]·2^R + Z[k]·r)`` and the output is
   ``floor((V + 2^(s-1)) / 2^s)``.

The quadrant selects the argument and sign:

.. list-table::
   :header-rows: 1

   * - ``q``
     - sine
     - cosine
   * - 0
     - ``+vs``
     - ``+vc``
   * - 1
     - ``+vc``
     - ``-vs``
   * - 2
     - ``-vs``
     - ``-vc``
   * - 3
     - ``-vc``
     - ``+vs``

The quarter-wave table has 64 intervals in units of 2^-16:

* ``T[k] = round(65536·sin(πk/128))`` for ``k`` = 0..64 (``T[64] = 65536``),
* ``Z[k] = T[k+1] - T[k]`` for ``k`` = 0..63, and ``Z[64] = 0``.

All 65 entries of each are stored. Rounding after the sign is applied makes
``-0.5`` LSB round up, so the negative half is not a mirror image of the
positive half at the LSB.

Field
-----

With ``c`` and ``s`` the cosine and sine (``OUT_W = 14``, 1.0 = 4096):

#. ``P_i = a·c`` and ``P_q = a·s`` (exact, units of 2^-23).
#. ``o_i = min(max(floor((P_i + 2^15) / 2^16), -512), 511)``, and the same
   for ``o_q`` from ``P_q``.

Delay matching
--------------

The log amplitude goes through ``hilbert_latency(LANES)`` plain registers, the
function that the Hilbert FIR exports from ``bqk_pkg`` (5 at 140 lanes and 7 at
14 lanes with its present definition). The exponential of the block whose phase
arrives in cycle ``t`` therefore uses ``i_log`` of cycle
``t - hilbert_latency(LANES)``. The delay has no valid bits, because the
Hilbert valid already covers the whole window.

Accuracy
--------

In the 2-sps build the field unit sets the field error against the
floating-point receiver. On the reference link (16-QAM, 10 dB CSPR, 20 dB
SNR, seed 48, 40,000 symbols, ``LOG_FLOOR`` of 1) the unit alone, with
float stages around it, measures -39.3 dB, against -51.6 dB for the log
unit and -50.3 dB for the Hilbert FIR, and the bit-exact chain from the
ADC measures -39.0 dB (``make field-budget``, which runs both builds at a
floor of 1). The rounding of I and Q to 3.7 alone accounts for -39.5 dB,
two roundings of 1/128 against a signal power of 1/11 of the mean
intensity. The low-CSPR build has the same limit, -42.1 dB at 6 dB CSPR,
and the upsampler's notes give its budget.
