Phase tracker
=============

bqk_cpr rotates every symbol of a block by one common phase and updates
that phase once per valid block with a proportional and integral loop. The
phase detector is decision directed in decision-directed mode and uses only
the corner ring in radius-directed mode. The rotator takes sine and cosine
from a quarter-wave table of its own (bqk_cpr_sin_table), so its rounding
and latency do not depend on the shared sine and cosine unit.

Ports
-----

``SYMBOLS = LANES/2``. Every output is registered.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``, ``i_rst_n``, ``i_soft_rst``
     - in
     - 1
     - clock, reset, datapath soft reset
   * - ``i_valid``, ``i_apply``
     - in
     - 1
     - block valid, apply tag
   * - ``i_y_i``, ``i_y_q``
     - in
     - ``SYMBOLS x 12``
     - FFE output, signed 5.7
   * - ``i_slip``, ``i_swap``
     - in
     - 1
     - block flags, passed through
   * - ``i_dd_mode``
     - in
     - 1
     - LMS mode, 1 for decision directed
   * - ``i_cfg``
     - in
     - ``cpr_cfg_t``
     - pending ``KP_SHIFT`` and ``KI_SHIFT``
   * - ``i_qam64``
     - in
     - 1
     - pending ``DEMAP_CTRL.QAM64``
   * - ``o_z_i``, ``o_z_q``
     - out
     - ``SYMBOLS x 12``
     - rotated symbols z', signed 5.7
   * - ``o_theta``
     - out
     - 12
     - phase used for the block, turns
   * - ``o_y_i``, ``o_y_q``
     - out
     - ``SYMBOLS x 12``
     - ``i_y`` delayed to line up with ``o_z``
   * - ``o_valid``, ``o_apply``, ``o_slip``, ``o_swap``
     - out
     - 1
     - block valid, tag and flags, lined up with ``o_z``

The latency from ``i_y`` to ``o_z`` is 4 cycles for every output.

Settings
--------

The apply tag is sampled with the block at the input. ``i_qam64`` is taken
for the tagged block and every later block at the input. ``KP_SHIFT`` and
``KI_SHIFT`` are captured at the input as well but take effect in the loop
update made from the tagged block, which is 10 cycles later. The captured
copy is needed because the pending set is only guaranteed stable while the
tag is inside the pipeline, and the tag leaves this unit after 4 cycles.
``i_dd_mode`` is sampled with each block at the input and travels with it.

After ``i_rst_n`` the active settings are ``KP_SHIFT = 4``,
``KI_SHIFT = 10`` and 16-QAM, the reset values of the registers.

Rotator
-------

The phase is ``θ`` in 12-bit turns. With ``q = θ[11:10]`` and
``r = θ[9:0]`` the table gives magnitudes ``T[r]`` and ``T[1024 - r]``,
where

``T[k] = floor(4096·sin(2πk/4096) + 1/2)`` for ``k = 0..1024``

(13 bits unsigned, ``T[1024] = 4096``). The signed cosine ``C`` and sine
``S`` of ``2πθ/4096`` are:

.. list-table::
   :header-rows: 1

   * - ``q``
     - ``C``
     - ``S``
   * - 0
     - ``T[1024-r]``
     - ``T[r]``
   * - 1
     - ``-T[r]``
     - ``T[1024-r]``
   * - 2
     - ``-T[1024-r]``
     - ``-T[r]``
   * - 3
     - ``T[r]``
     - ``-T[1024-r]``

Every symbol ``y = a + jb`` of the block is rotated by ``e^{-j2πθ/4096}``
and rounded once:

* ``z'_i = sat12(floor((a·C + b·S + 2^11) / 2^12))``
* ``z'_q = sat12(floor((b·C - a·S + 2^11) / 2^12))``

``sat12`` clamps to ``[-2048, 2047]``. The products are formed with three
multiplies per symbol, which gives exactly these sums.

Phase detector
--------------

The detector works on ``z'`` of every symbol ``j`` of the block. In
integer decision units the per-dimension decision is

``dec(v) = clamp(2·floor(v/256) + 1, -D, D)``

with ``D = 3`` for 16-QAM and ``D = 7`` for 64-QAM, so a value on a
boundary goes to the level above it.

In decision-directed mode every symbol counts, with
``d = dec(z'_i) + j·dec(z'_q)``.

In radius-directed mode only corner-ring symbols count, each measured
against the diagonal of its own quadrant:

* ``u_i = floor(z'_i/16)``, ``u_q = floor(z'_q/16)``
* the symbol counts if ``u_i² + u_q² >= RING``, with ``RING = 896``
  (16-QAM, radius² 14) or ``RING = 5504`` (64-QAM, radius² 86)
* ``d = D·sgn(z'_i) + j·D·sgn(z'_q)``, with ``sgn(v) = +1`` for
  ``v >= 0`` and -1 otherwise

The block detector output is the exact sum over the counted symbols

``e = Σ (z'_q·d_i - z'_i·d_q)``

which is ``Σ Im(z'·conj(d))`` in units of ``2^-7``. A symbol that does not
count adds zero.

The radius-directed detector is there to avoid a false lock. With the
decision-directed detector alone, a well equalized 16-QAM constellation
left 30 degrees from ``θ`` has further stable points. We evaluated the
noiseless detector over the first-quadrant points (1,1), (3,3), (3,1) and
(1,3). It gives -2.615 at 24 degrees, 0.069 at 28 degrees and 2.082 at 31
degrees, so the loop settles near 27.9 degrees. Over all 16 points the
decision-directed detector has stable zeros at 0, 20.6, 27.9 and 35.5
degrees and their mirror images. The MSE at those points stays above any
sensible enter threshold, so the LMS would never switch. The corner
detector has a single stable zero at 0 degrees within plus or minus 45
degrees, because the diagonal of a corner point is its own decision over
the whole quadrant. It keeps the usual four-fold ambiguity, which
``DEMAP_CTRL.ROTATION`` resolves.

Loop filter
-----------

The block output is scaled to one symbol and to the constellation, then
shifted by the programmed gains:

* ``g = e·2^SH`` with ``SH = 2`` (decision directed, 16-QAM), 0 (decision
  directed, 64-QAM), 3 (radius directed, either order)
* ``v = g·RECIP`` with ``RECIP = floor(2^16/SYMBOLS + 1/2)`` (9362 at 14
  lanes, 936 at 140 lanes)
* ``p = rsh(v, KP_SHIFT)``, ``i = rsh(v, KI_SHIFT)``, where
  ``rsh(x, 0) = x`` and ``rsh(x, s) = floor((x + 2^(s-1)) / 2^s)``

``v``, ``p`` and ``i`` are in units of ``2^-20`` of the phase LSB. The
state is an accumulator ``A`` (32 bits, 12.20 turns, wrapping) and an
integrator ``I`` (21 bits signed, saturating). The update made from valid
block ``k`` is

* ``A ← (A + p_k + I) mod 2^32``, with ``I`` before its own update
* ``I ← clamp(I + i_k, -2^20, 2^20 - 1)``

and the phase is ``θ = floor((A + 2^19) / 2^20) mod 4096``. An invalid block
changes neither ``A`` nor ``I``.

The integrator therefore turns the phase by at most one phase LSB a
block, 98 kHz at 140 lanes and 977 kHz at 14 lanes. The carrier travels
with the signal, so the only frequency left for the loop is the setting
error of the NCO, far below that. With 28 bits the integrator was seen to
lock near ``4·2^20``, a false frequency, in the start-up study behind the
80 km compensator bank, where the least-squares taps then held -5.5 to
-5.8 dB instead of about -11 dB (LMS notes, Convergence behind the
compensator).

The SH values bring the four detectors to about the same gain. For small
phase errors, ``v/2^20 ≈ G·Δθ`` per block with ``G`` 0.49 (decision
directed, 16-QAM), 0.51 (decision directed, 64-QAM), 0.44 (radius directed,
16-QAM) and 0.60 (radius directed, 64-QAM), ``Δθ`` in phase LSBs.

Loop delay
----------

We number block slots by the cycle in which they are presented at the
input, counting invalid slots. The phase used for slot ``n`` is computed
from the updates of every valid slot ``m <= n - 12`` and of no later
slot, so the loop delay is ``L = 12`` blocks at every lane count. The
adder tree is padded to the depth of 140 lanes to keep ``L`` constant, and
lane counts above 256 add one block for every two further tree levels.

With ``Kp = 2^-KP_SHIFT``, ``Ki = 2^-KI_SHIFT`` and the detector gain
``G`` above, the small-signal phase error has the characteristic polynomial

``z^11·(z - 1)^2 + G·(Kp·(z - 1) + Ki)``

and the loop is stable when every root lies inside the unit circle. As for
the AGC and carrier loops, the update from slot ``n - 12`` acts as a pure
delay of ``D = L - 1 = 11`` blocks. Without the integral path a first-order
loop is stable for ``G·Kp < 2·sin(π / (2(2D+1)))``, which is 0.136 for
``D = 11``. ``KP_SHIFT = 2`` gives 0.150 at ``G = 0.60`` (radius directed,
64-QAM), so ``KP_SHIFT`` must be 3 or more.

The integral path adds phase lag and narrows the region further. We computed
the roots with ``numpy.roots`` for every ``KP_SHIFT`` from 0 to 15 and
``KI_SHIFT`` from 0 to 31 at the four values of ``G``. The loop is stable at
all four exactly when

* ``KP_SHIFT >= 3`` and
* ``KI_SHIFT >= max(KP_SHIFT + 4, 8)``.

For example ``KP_SHIFT = 4`` with ``KI_SHIFT <= 7`` has a pole radius of
1.010 at ``G = 0.49``, and ``KP_SHIFT = 6`` with ``KI_SHIFT = 9`` has 1.002.
At the boundary the loop is lightly damped (pole radius 0.997 for
``KP_SHIFT = 4``, ``KI_SHIFT = 8``). The register unit clamps ``CPR_CTRL``
to this region (see the Registers notes, section Write clamps). The reset
values ``KP_SHIFT = 4`` and ``KI_SHIFT = 10`` have a pole radius of 0.981 at
``G = 0.49`` and give a damping factor of about 0.7.

Resets and mode switches
------------------------

``i_rst_n`` and ``i_soft_rst`` each set ``A = 0`` and ``I = 0``, so ``θ =
0``, and clear the valid bits. ``i_rst_n`` also clears the ``o_theta``
pipeline, so ``o_theta`` reads 0 from the first cycle after it.
``i_soft_rst`` leaves the apply tag and the active settings alone. A change
of ``i_dd_mode`` changes only the detector of the blocks that carry it, and
``A`` and ``I`` carry through.

Timing
------

.. list-table::
   :header-rows: 1

   * - Cycle after the input
     - Step
   * - 0
     - input register, table read with the current ``θ``
   * - 1
     - signed sine and cosine, rotator pre-adds
   * - 2
     - three multiplies per symbol
   * - 3
     - round and saturate, ``o_z`` valid in cycle 4
   * - 4
     - decisions, detector products, corner-ring squares
   * - 5
     - detector term per symbol, first adder level
   * - 6 to 8
     - adder tree, two levels per cycle
   * - 9
     - ``SH`` shift and ``RECIP`` multiply
   * - 10
     - gain shifts with rounding
   * - 11
     - ``A`` and ``I`` update, used by the slot at the input in cycle 12
