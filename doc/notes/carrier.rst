Carrier removal
===============

The carrier unit (``bqk_carrier``) subtracts a tracked carrier level from the
real part of the field. The level comes from a first-order loop that compares
the block sum of I with ``LANES`` times the level in use, so the estimate is
the mean of I for any lane count. Firmware can freeze the loop or override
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

The loop keeps a signed 18-bit accumulator ``acc`` in units of 2^-15, and
``c(n) = floor(acc / 256)``. After ``i_rst_n`` and during every cycle of a
soft reset, ``acc = 0``.

For a block slot ``m``:

#. ``S = sum of i_i over all LANES lanes`` (exact).
#. ``e = S - LANES·c(m)`` (exact, signed).
#. ``step = e`` if ``sh = 0``, else ``step = floor((e + 2^(sh-1)) / 2^sh)``,
   where ``sh`` is ``loop_shift``.
#. The update ``U(m)``, in this order of priority:

   * ``override``: ``acc = level_set·256``, in every slot, valid or not,
   * ``freeze`` or slot not valid: ``acc`` holds,
   * otherwise ``acc = min(max(acc + step, -2^17), 2^17 - 1)``.

A soft reset wins over every update and holds ``acc = 0``. The loop delay is
4 block slots: ``c(n)`` is taken from ``acc`` after the updates ``U(m)`` for
every ``m <= n-4``. In cycles, the partial sums (groups of 14 lanes, one
stage with ``o_i``), ``e``, ``step`` and ``acc`` are each one register stage,
and the new ``acc`` is used for the slot at the input in the cycle after it
is written.

The loop gain is ``LANES / 2^(8+sh)`` per block. The reset value ``sh = 6``
gives a time constant of about 117 blocks at 140 lanes and 1,170 at 14 lanes.
With the delay of 4 slots the loop is stable for a loop gain below about
0.45, so ``sh`` must be at least 1 at 140 lanes.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Field
     - Reset value
     - First use
   * - ``loop_shift``
     - 6
     - ``step`` of the tagged slot
   * - ``freeze``, ``override``
     - 0
     - ``U(m)`` of the tagged slot
   * - ``level_set``
     - 0
     - ``U(m)`` of the tagged slot

The new ``loop_shift`` is already used for the tagged slot's own ``step``.
The active copies are reset by ``i_rst_n`` only and are kept through a soft
reset. Note that an override reaches the subtraction 4 slots after the
tagged slot, like every other update.
