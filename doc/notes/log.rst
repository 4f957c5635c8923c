Log unit
========

The log unit (``bqk_log``) turns every intensity into the log amplitude
``0.5 ln(I/IREF)``. It clamps samples at or below the floor, normalizes with
a leading-one detector, reads the mantissa term from a 32-interval table with
linear interpolation, and adds the exponent term, which includes the ``IREF``
offset. The result is rounded once.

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
   * - ``i_int``
     - in
     - ``LANES·12``
     - intensity, signed
   * - ``i_cfg``
     - in
     - ``log_cfg_t``
     - pending settings (``floor_level``, unsigned 12 bits)
   * - ``o_valid``, ``o_apply``
     - out
     - 1
     - block valid and tag of the block on ``o_log``
   * - ``o_log``
     - out
     - ``LANES·12``
     - log amplitude, signed 3.9
   * - ``o_floor_count``
     - out
     - ``CNT_W = clog2(LANES+1)``
     - clamped samples of the block on ``o_log``, 0 unless ``o_valid``

The latency is 5 cycles: a block at the input in cycle ``t`` is on ``o_log``
in cycle ``t+5``. The stages are the clamp, the leading-one detector, the
table read, the interpolation product and the final sum with rounding.

Arithmetic per sample
---------------------

With ``I`` the signed 12-bit intensity and ``F`` the active floor:

#. ``F' = max(F, 1)``.
#. ``clamp = (I <= F')`` (``I`` signed, ``F'`` unsigned, compared as
   integers), and ``x = F'`` if ``clamp``, else ``x = I``. Now ``1 <= x <=
   4095``.
#. ``e = floor(log2 x)``, 0 to 11.
#. ``m = x·2^(11-e)``, so ``2048 <= m <= 4095``, and ``f = m - 2048``
   (11 bits).
#. ``i = floor(f / 64)`` (5 bits) and ``r = f mod 64`` (6 bits).
#. ``P = 64·A[i] + D[i]·r`` (exact, units of 2^-19).
#. ``S = P + (e - 8)·K + 512`` with ``K = 181704``.
#. ``log = floor(S / 1024)``.

The result lies between -1420 (``x = 1``) and 710, so no saturation is
needed. ``o_floor_count`` is the number of lanes with ``clamp`` set when the
block is valid, and 0 otherwise. The top runs the unit at ``RLANES``, so in
the low-CSPR build the count covers all ``2·LANES`` samples of the block,
interpolated samples included, and ``CNT_W`` is ``clog2(RLANES+1)``.

Tables
------

The mantissa table has 32 entries of ``0.5 ln(1 + i/32)`` in units of
2^-13, and the slope table holds the difference to the next entry:

* ``A[i] = round(4096·ln(1 + i/32))`` for ``i`` = 0..32, where ``round``
  takes the nearest integer (no entry lies on a half),
* ``D[i] = A[i+1] - A[i]`` for ``i`` = 0..31.

``A[0..31]`` and ``D[0..31]`` are stored. ``K = round(2^18·ln 2)`` is the
exponent step ``0.5 ln 2`` in units of 2^-19. Both are written by the table
generator in ``rtl/gen``.

Settings
--------

``floor_level`` resets to 1 with ``i_rst_n`` and is kept through a soft
reset. The tagged block's own samples are clamped with the new floor.
