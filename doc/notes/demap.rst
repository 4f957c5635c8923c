Demapper
========

bqk_demap turns each phase-corrected symbol into 4 (16-QAM) or 6 (64-QAM)
max-log LLRs of 5 bits. A block may first be turned by a multiple of 90
degrees, because the phase tracker can lock in any of the four quadrant
positions. The LLRs are exact max-log values, scaled by the noise scale from
bqk_mse and rounded once.

Ports
-----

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
   * - ``i_z_i``, ``i_z_q``
     - in
     - ``SYMBOLS x 12``
     - phase-corrected symbols, signed 5.7
   * - ``i_slip``, ``i_swap``
     - in
     - 1
     - block flags, passed through
   * - ``i_cfg``
     - in
     - ``demap_cfg_t``
     - pending ``QAM64`` and ``ROTATION``
   * - ``i_noise_scale``
     - in
     - 20
     - ``NS`` from bqk_mse
   * - ``o_llr``
     - out
     - ``SYMBOLS x 30``
     - LLRs, packed as below
   * - ``o_qam64``
     - out
     - 1
     - order the block was demapped with
   * - ``o_valid``, ``o_apply``, ``o_slip``, ``o_swap``
     - out
     - 1
     - block valid, tag and flags, lined up with ``o_llr``

The latency from ``i_z`` to ``o_llr`` is 4 cycles. With the 4 cycles of the
phase tracker, a block takes 8 cycles from the FFE output to the LLRs.

Settings
--------

``QAM64`` and ``ROTATION`` are taken for the tagged block and every later
block at the input. After ``i_rst_n`` both are 0. ``i_noise_scale`` is
sampled in the cycle the block is on ``i_z``.

Gray mapping
------------

Each dimension carries half of the label. The levels map to labels as
follows, the first label bit being the sign (1 for a positive level):

.. list-table::
   :header-rows: 1

   * - Order
     - Levels
     - Labels
   * - 16-QAM
     - -3, -1, +1, +3
     - 00, 01, 11, 10
   * - 64-QAM
     - -7, -5, -3, -1, +1, +3, +5, +7
     - 000, 001, 011, 010, 110, 111, 101, 100

The symbol label is the I label followed by the Q label. LLR ``b`` is label
bit ``b``, so ``b = 0, 1`` are the I bits and ``b = 2, 3`` the Q bits for
16-QAM, and ``b = 0..2`` and ``b = 3..5`` for 64-QAM, each most significant
bit first.

A positive LLR favours a label bit of 0.

Rotation
--------

With ``r = ROTATION``, the symbol is multiplied by ``j^r`` before the
slicer, exactly and without saturation (13 bits signed):

.. list-table::
   :header-rows: 1

   * - ``r``
     - ``x_i``
     - ``x_q``
   * - 0
     - ``z_i``
     - ``z_q``
   * - 1
     - ``-z_q``
     - ``z_i``
   * - 2
     - ``-z_i``
     - ``-z_q``
   * - 3
     - ``z_q``
     - ``-z_i``

The constellation has no marker that tells the correct quadrant, so the
rotation is stepped by firmware until the FEC frame locks.

LLR of one dimension
--------------------

For a coordinate ``x`` (``x_i`` or ``x_q``, units of ``2^-7``) the max-log
LLR of a label bit is ``(D1 - D0)/N0``, where ``D1`` and ``D0`` are the
squared distances to the nearest level whose bit is 1 and 0. With ``a`` the
nearest level with the bit set and ``b`` the nearest with the bit clear, in
decision units,

``D1 - D0 = (b - a)·(2x/128 - a - b)``

For every bit of both orders the midpoints between consecutive levels of
each subset are even integers, so ``a`` and ``b`` are fixed within each
region ``[2q, 2q + 2)`` of the decision axis and the result does not depend
on which side of a boundary a value goes. The region is

``q = clamp(floor(x/256), -2, 1)`` (16-QAM) or ``clamp(floor(x/256), -4, 3)``
(64-QAM)

and the outer regions extend to infinity, where ``a`` and ``b`` stay the
outermost choices. ``a`` and ``b`` are the levels of each subset nearest to
``2q + 1``. The unit stores them as ``h = (b - a)/2`` and
``k = (b² - a²)/8``, which are integers because the levels are odd:

.. list-table::
   :header-rows: 1

   * - Order
     - ``q``
     - bit 0 ``(h, k)``
     - bit 1 ``(h, k)``
     - bit 2 ``(h, k)``
   * - 16-QAM
     - -2
     - (-2, 1)
     - (-1, 1)
     -
   * - 16-QAM
     - -1
     - (-1, 0)
     - (-1, 1)
     -
   * - 16-QAM
     - 0
     - (-1, 0)
     - (1, 1)
     -
   * - 16-QAM
     - 1
     - (-2, -1)
     - (1, 1)
     -
   * - 64-QAM
     - -4
     - (-4, 6)
     - (-2, 5)
     - (-1, 3)
   * - 64-QAM
     - -3
     - (-3, 3)
     - (-1, 2)
     - (-1, 3)
   * - 64-QAM
     - -2
     - (-2, 1)
     - (-1, 2)
     - (1, -1)
   * - 64-QAM
     - -1
     - (-1, 0)
     - (-2, 3)
     - (1, -1)
   * - 64-QAM
     - 0
     - (-1, 0)
     - (2, 3)
     - (-1, -1)
   * - 64-QAM
     - 1
     - (-2, -1)
     - (1, 2)
     - (-1, -1)
   * - 64-QAM
     - 2
     - (-3, -3)
     - (1, 2)
     - (1, 3)
   * - 64-QAM
     - 3
     - (-4, -6)
     - (2, 5)
     - (1, 3)

The unscaled metric is the exact integer ``R = 4h·x - 1024k``, which equals
``128·(D1 - D0)``.

Scaling and rounding
--------------------

The LLR LSB is 0.5 nat, so ``LLR = 2·(D1 - D0)/N0``. With
``NS ≈ 2^29/(M·Es)`` from bqk_mse this is ``R·NS/2^19``:

``llr = sat5(floor((R·NS + 2^18) / 2^19))``

``sat5`` clamps to ``[-16, 15]`` and the result is two's complement. The
product is formed as ``4h·(x·NS) - 1024k·NS``, one multiply per
dimension, which is the same integer. Because ``NS`` comes from the running
MSE, the LLRs of slot ``n`` use the average after every valid slot
``m <= n - 12``, as the MSE notes give.

Packing
-------

.. list-table::
   :header-rows: 1

   * - Order
     - Symbol ``j``
     - LLR ``b``
   * - 16-QAM
     - ``o_llr[20j+19:20j]``
     - ``o_llr[20j+5b+4:20j+5b]``, ``b = 0..3``
   * - 64-QAM
     - ``o_llr[30j+29:30j]``
     - ``o_llr[30j+5b+4:30j+5b]``, ``b = 0..5``

For 16-QAM the bits from ``20·SYMBOLS`` up are zero.

Timing
------

.. list-table::
   :header-rows: 1

   * - Cycle after the input
     - Step
   * - 0
     - rotation, regions, ``NS`` sampled
   * - 1
     - ``x·NS`` per dimension in two halves, table read of ``h`` and ``k``,
       levels ``2^8 - k·NS``
   * - 2
     - ``4h·(x·NS) - 1024k·NS + 2^18`` above the LLR point, carries from below
       it
   * - 3
     - carries added, saturate and pack, ``o_llr`` in cycle 4

We keep every carry chain to about 20 bits, so that the two arithmetic
stages fit the clock with margin. The product ``x·NS`` is summed from the radix-4
digits of ``x`` in two halves that meet at bit 17. The carries out of the
low half are not added into the high half but go on as a count ``c`` (0 to
7), and cycle 2 adds ``h·c`` at the LLR point, because
``4h·c·2^17 = h·c·2^19``. Cycle 2 in turn keeps only the two carries out of
the 19 bits below the LLR point, and cycle 3 adds them before it saturates.

The table entries are recoded in cycle 1, ``h`` into two radix-4 digits and
``k`` into a one-hot select. Each value of ``k`` has one level
``2^8 - k·NS``, which holds the rounding constant and is shared by all
symbols. The noise scale is registered once for every 7 symbols and once
more for the levels, so that no register drives every product.

Resets
------

``i_rst_n`` and ``i_soft_rst`` clear the valid bits. The unit holds no
tracker state. ``i_soft_rst`` leaves the apply tag and the active settings
alone.
