Ingress and AGC
===============

The ingress (``bqk_ingress``) registers the ADC bus, subtracts the dark
level, applies the AGC gain with rounding and saturation, counts clips and
flags lost valid. The gain loop (``bqk_agc``, inside the ingress) compares the
block sum of the output intensity with ``IREF·LANES`` and integrates the
difference into the gain.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_adc_valid``
     - in
     - 1
     - ADC block valid, no backpressure
   * - ``i_adc_data``
     - in
     - ``LANES·8``
     - unsigned ADC codes, lane 0 in the LSBs
   * - ``i_apply``
     - in
     - 1
     - apply tag of the block slot on ``i_adc_data``
   * - ``i_cfg``
     - in
     - ``agc_cfg_t``
     - pending settings
   * - ``o_valid``, ``o_apply``
     - out
     - 1
     - block valid and tag of the block on ``o_int``
   * - ``o_int``
     - out
     - ``LANES·12``
     - intensity, signed, target mean ``IREF = 256``
   * - ``o_clip_count``
     - out
     - ``CNT_W = clog2(LANES+1)``
     - clipped samples of the block on ``o_int``, 0 unless ``o_valid``
   * - ``o_lost_valid``
     - out
     - 1
     - one-cycle pulse per gap
   * - ``o_gain``
     - out
     - 12
     - gain used for the block on ``o_int``, unsigned 4.8

Latency
-------

The ingress has four register stages, so a block presented at the port in
cycle ``t`` is on ``o_int`` in cycle ``t+4``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Register contents
   * - S1
     - ADC codes, ``i_adc_valid``, ``i_soft_rst`` and the tag, as sampled
   * - S2
     - ``d``, rail flags
   * - S3
     - product ``p``, rail flags, gain used
   * - S4
     - ``o_int``, ``o_clip_count``, ``o_gain``

Block acceptance and lost valid
-------------------------------

A slot is accepted (valid in S1) when ``i_adc_valid`` is high and
``i_soft_rst`` is low at the same clock edge, with ``i_rst_n`` high. Every
valid bit of the unit (S1 to S4 and the loop stages) is cleared at every edge
where ``i_soft_rst`` is high or ``i_rst_n`` is low.

``o_lost_valid`` is a registered pulse. For the slot sampled in port cycle
``t`` it is high in cycle ``t+2`` when all of these hold:

* ``i_adc_valid`` was low and ``i_soft_rst`` low in cycle ``t``,
* the slot of cycle ``t-1`` was accepted.

This counts every maximal run of cycles without valid once, and only after a
block was accepted since the last reset of either kind. A run that starts
during a soft reset is not counted.

Arithmetic per sample
---------------------

For every lane, with ``c`` the 8-bit code, ``k`` the dark level (unsigned
8 bits) and ``g`` the gain in use (unsigned 12 bits, 4.8):

#. ``d = c - k``, signed 9 bits, range -255 to 255.
#. ``rail = (c == 0) or (c == 255)``.
#. ``p = d·g + 128``, exact (21 bits signed).
#. ``v = floor(p / 256)`` (arithmetic shift).
#. ``int = min(max(v, -2048), 2047)``, and ``sat = (v != int)``.
#. ``clip = rail or sat``.

``o_clip_count`` is the number of lanes with ``clip`` set when the block is
valid, and 0 otherwise.

Gain loop
---------

The loop keeps an unsigned 20-bit accumulator ``acc`` in units of 2^-16 of
gain. The gain in use is ``g = floor(acc / 256)``, so the low 8 bits are extra
fraction. After ``i_rst_n`` and during every cycle of a soft reset, ``acc =
65536`` (gain 1.0, ``0x100``).

For a block slot ``m`` that reaches S4 the loop computes:

#. ``S = sum of int over all LANES lanes`` (exact).
#. ``e = IREF·LANES - S`` (exact, signed).
#. ``step = e`` if ``sh = 0``, else ``step = floor((e + 2^(sh-1)) / 2^sh)``,
   where ``sh`` is ``loop_shift``.
#. The update ``U(m)``, in this order of priority:

   * ``override``: ``acc = gain_set·256``, in every slot, valid or not,
   * ``freeze`` or slot not valid: ``acc`` holds,
   * otherwise ``acc = min(max(acc + step, 0), 2^20 - 1)``.

A soft reset wins over every update and holds ``acc = 65536``.

The loop delay is 6 block slots. The gain used for slot ``n`` is ``floor(acc
/ 256)`` after the updates ``U(m)`` for every ``m <= n-6``. In cycles, the
partial sums (groups of 14 lanes), ``e``, ``step`` and ``acc`` are each one
register stage, and the new ``acc`` multiplies the slot that is in S2 in the
cycle after it is written.

The loop gain is ``LANES / (256·g·2^sh)`` per block for a gain ``g`` near
its settled value. The reset value ``sh = 8`` gives a time constant of about
470 blocks at 140 lanes and 4,700 at 14 lanes with ``g = 1``. With the
delay of 6 slots the loop is stable for a loop gain below about 0.28.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Field
     - Reset value
     - First use
   * - ``dark_level``
     - 0
     - the tagged slot's own samples (S1 to S2)
   * - ``loop_shift``
     - 8
     - ``step`` of the tagged slot
   * - ``freeze``, ``override``
     - 0
     - ``U(m)`` of the tagged slot
   * - ``gain_set``
     - ``0x100``
     - ``U(m)`` of the tagged slot

The new ``loop_shift`` is already used for the tagged slot's own ``step``.
The active copies are reset by ``i_rst_n`` only and are kept through a soft
reset. The tag moves through S1 to S4 and the loop stages every cycle.
