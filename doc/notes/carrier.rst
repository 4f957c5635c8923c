Carrier removal
===============

The carrier unit (``bqk_carrier``) subtracts a tracked carrier level from the
real part of the field. The level comes from a first-order loop that compares
the block sum of I with ``LANES`` times the level in use and scales the
difference to a mean per sample, so the estimate is the mean of I and the
loop gain is the same for any lane count. Firmware can freeze the loop or override
the level.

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
     - block valid and tag
   * - ``i_i``, ``i_q``
     - in
     - ``LANES·10``
     - field, signed 3.7
   * - ``i_cfg``
     - in
     - ``carrier_cfg_t``
     - pending settings
   * - ``o_valid``, ``o_apply``
     - out
     - 1
     - block valid and tag of the block on ``o_i``
   * - ``o_i``, ``o_q``
     - out
     - ``LANES·10``
     - field without carrier, signed 3.7
   * - ``o_level``
     - out
     - 10
     - level subtracted from the block on ``o_i``, signed 3.7

The latency is 1 cycle.

Subtraction
-----------

For block slot ``n`` with level ``c(n)``, every lane gives ``o_i =
min(max(i_i - c(n), -512), 511)`` and ``o_q = i_q``.

Level loop
----------

The loop keeps a signed 26-bit accumulator ``acc`` in units of 2^-23, and
``c(n) = floor(acc / 2^16)``. After ``i_rst_n`` and during every cycle of a
soft reset, ``acc = 0``.

The unit runs at ``N = LANES`` of its own, which is ``RLANES`` in the top, so
the low-CSPR build sums and compares over all 2·LANES reconstruction lanes
and settles at the mean of I. The block error is normalized to a mean per
sample by a multiply with a constant reciprocal of ``N``:

* ``b = ceil(log2(N))``, ``R = floor(2^(15+b) / N + 1/2)``, ``Z = b - 1``
* 14 lanes: ``R = 37449``, ``Z = 3``
* 28 lanes: ``R = 37449``, ``Z = 4``
* 140 lanes: ``R = 59919``, ``Z = 7``
* 280 lanes: ``R = 59919``, ``Z = 8``

For a block slot ``m``:

#. ``S = sum of i_i over all N lanes`` (exact).
#. ``e = S - N·c(m)`` (exact, signed).
#. ``q = floor((e·R + 2^(Z-1)) / 2^Z)``, the mean error per sample in units
   of 2^-16 field LSB, signed 27 bits. The product ``e·R`` is exact.
#. ``step = q`` if ``sh = 0``, else ``step = floor((q + 2^(sh-1)) / 2^sh)``,
   where ``sh`` is ``loop_shift``.
#. The update ``U(m)``, in this order of priority:

   * ``override``: ``acc = level_set·2^16``, in every slot, valid or not,
   * ``freeze`` or slot not valid: ``acc`` holds,
   * otherwise ``acc = min(max(acc + step, -2^25), 2^25 - 1)``.

A soft reset wins over every update and holds ``acc = 0``. The loop delay is
5 block slots: ``c(n)`` is taken from ``acc`` after the updates ``U(m)`` for
every ``m <= n-5``. In cycles, the partial sums (groups of 14 lanes, one
stage with ``o_i``), ``e``, ``q``, ``step`` and ``acc`` are each one
register stage, and the new ``acc`` is used for the slot at the input in the
cycle after it is written.

Loop gain and stability
-----------------------

A step moves the level by ``q·2^-(16+sh)`` field LSB, so the loop gain per
block is ``K = 2^-sh`` at every lane count. With a loop delay of ``L`` slots
the deviation of the level follows ``x(n) = x(n-1) - K·x(n-L)``, a
first-order loop with a pure delay of ``D = L - 1`` blocks. It is stable for
``K < 2·sin(π / (2(2D+1)))``, which is 0.347 for ``L = 5``. Time constant,
bandwidth and pole radius are defined as in the Ingress and AGC notes
(section Loop gain and stability), with one block per 2.5 ns cycle at every
lane count.

.. list-table::
   :header-rows: 1

   * - ``LOOP_SHIFT``
     - Loop gain
     - Time constant (blocks)
     - Bandwidth (cycles per block)
     - Bandwidth at 400 MHz
     - Stable
   * - 0
     - 1
     - none
     - none
     - none
     - no, pole radius 1.187
   * - 1
     - 2^-1
     - none
     - none
     - none
     - no, pole radius 1.060
   * - 2
     - 2^-2
     - 3.5
     - 0.0808
     - 32.3 MHz
     - yes, peaking 10.3 dB
   * - 3
     - 2^-3
     - 7.5
     - 0.0473
     - 18.9 MHz
     - yes, peaking 0.3 dB
   * - 4
     - 2^-4
     - 15.5
     - 0.0148
     - 5.91 MHz
     - yes
   * - 5
     - 2^-5
     - 31.5
     - 0.00586
     - 2.34 MHz
     - yes
   * - 6
     - 2^-6
     - 63.5
     - 0.00268
     - 1.07 MHz
     - yes
   * - 7
     - 2^-7
     - 127.5
     - 0.00129
     - 516 kHz
     - yes
   * - 8
     - 2^-8
     - 255.5
     - 0.000633
     - 253 kHz
     - yes
   * - 9
     - 2^-9
     - 511.5
     - 0.000314
     - 126 kHz
     - yes
   * - 10
     - 2^-10
     - 1023.5
     - 0.000156
     - 62.5 kHz
     - yes
   * - 11
     - 2^-11
     - 2047.5
     - 7.8e-05
     - 31.2 kHz
     - yes
   * - 12
     - 2^-12
     - 4095.5
     - 3.9e-05
     - 15.6 kHz
     - yes
   * - 13
     - 2^-13
     - 8191.5
     - 1.95e-05
     - 7.8 kHz
     - yes
   * - 14
     - 2^-14
     - 16383.5
     - 9.75e-06
     - 3.9 kHz
     - yes
   * - 15
     - 2^-15
     - 32767.5
     - 5e-06
     - 2 kHz
     - yes

``LOOP_SHIFT`` values 0 and 1 are unstable and are stored as 2 (see the
Registers notes, section Write clamps). The reset value 7 gives a time
constant of 128 blocks at every lane count. We chose it to keep the settling
of a 140-lane link close to the 117 blocks of a loop on the raw block sum at
shift 6. A step is nonzero once the mean error exceeds ``2^(sh-17)`` field
LSB.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Field
     - Reset value
     - First use
   * - ``loop_shift``
     - 7
     - ``step`` of the tagged slot
   * - ``freeze``, ``override``
     - 0
     - ``U(m)`` of the tagged slot
   * - ``level_set``
     - 0
     - ``U(m)`` of the tagged slot

The new ``loop_shift`` is already used for the tagged slot's own ``step``.
The active copies are reset by ``i_rst_n`` only and are kept through a soft
reset. Note that an override reaches the subtraction 5 slots after the
tagged slot, like every other update.
