Ingress and AGC
===============

The ingress (``bqk_ingress``) registers the ADC bus, subtracts the dark
level, applies the AGC gain with rounding and saturation, counts clips and
flags lost valid. The gain loop (``bqk_agc``, inside the ingress) compares the
block sum of the output intensity with ``IREF·LANES``, scales the difference
to a mean per sample and integrates it into the gain.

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

The loop keeps an unsigned 28-bit accumulator ``acc`` in units of 2^-24 of
gain. The gain in use is ``g = floor(acc / 2^16)``, so the low 16 bits are
extra fraction. ``i_rst_n`` sets ``acc = 2^24`` (gain 1.0, ``0x100``). A soft
reset keeps ``acc``, because the gain describes the optical input level and
not the state of the pipeline. The first blocks after a soft reset are
therefore scaled with the gain that was settled before it.

We normalize the block error to a mean per sample before the shift, so the
loop gain of a given ``loop_shift`` does not depend on the lane count. The
mean comes from a multiply by a constant reciprocal of ``N = LANES``:

* ``b = ceil(log2(N))``, ``R = floor(2^(15+b) / N + 1/2)``, ``Z = b - 1``
* 14 lanes: ``R = 37449``, ``Z = 3``
* 140 lanes: ``R = 59919``, ``Z = 7``

For a block slot ``m`` that reaches S4 the loop computes:

#. ``S = sum of int over all N lanes`` (exact).
#. ``e = IREF·N - S`` (exact, signed).
#. ``q = floor((e·R + 2^(Z-1)) / 2^Z)``, the mean error per sample in units
   of 2^-16 intensity LSB, signed 29 bits. The product ``e·R`` is exact.
#. ``step = q`` if ``sh = 0``, else ``step = floor((q + 2^(sh-1)) / 2^sh)``,
   where ``sh`` is ``loop_shift``.
#. The update ``U(m)``, in this order of priority:

   * ``override``: ``acc = gain_set·2^16``, in every slot, valid or not,
   * ``freeze`` or slot not valid: ``acc`` holds,
   * otherwise ``acc = min(max(acc + step, 0), 2^28 - 1)``.

``acc`` does not change at an edge where ``i_soft_rst`` is high, and this
wins over ``override``, so a slot that was in the step stage when the soft
reset began makes no update. ``i_rst_n`` wins over both.

The loop delay is 7 block slots. The gain used for slot ``n`` is ``floor(acc
/ 2^16)`` after the updates ``U(m)`` for every ``m <= n-7``. In cycles, the
partial sums (groups of 14 lanes), ``e``, ``q``, ``step`` and ``acc`` are
each one register stage, and the new ``acc`` multiplies the slot that is in
S2 in the cycle after it is written.

Loop gain and stability
-----------------------

A change of ``acc`` by ``step`` moves the gain by ``q·2^-(24+sh)``, and the
mean intensity by ``IREF/g`` times that, so the loop gain per block is ``K =
2^-sh / g`` for a settled gain ``g`` at any lane count. The dark-subtracted
code is at most 255, so a settled mean of ``IREF`` needs ``g >= 256/255``
and ``K <= 2^-sh``. The table gives the loop at ``g = 1``.

With a loop delay of ``L`` slots the deviation of the gain follows ``x(n) =
x(n-1) - K·x(n-L)``, a first-order loop with a pure delay of ``D = L - 1``
blocks. It is stable for ``K < 2·sin(π / (2(2D+1)))``, which is 0.241 for
``L = 7``. The time constant is ``-1 / ln(1 - K)`` blocks. The bandwidth is
the -3 dB point of the closed-loop response ``K·z^-L / (1 - z^-1 +
K·z^-L)``, in cycles per block and in Hz at one block per 2.5 ns cycle,
which holds at every lane count. The pole radius is the largest root of
``z^L - z^(L-1) + K``.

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
     - no, pole radius 1.174
   * - 1
     - 2^-1
     - none
     - none
     - none
     - no, pole radius 1.085
   * - 2
     - 2^-2
     - none
     - none
     - none
     - no, pole radius 1.004
   * - 3
     - 2^-3
     - 7.5
     - 0.0464
     - 18.6 MHz
     - yes, peaking 3.8 dB
   * - 4
     - 2^-4
     - 15.5
     - 0.0192
     - 7.69 MHz
     - yes
   * - 5
     - 2^-5
     - 31.5
     - 0.00643
     - 2.57 MHz
     - yes
   * - 6
     - 2^-6
     - 63.5
     - 0.00279
     - 1.11 MHz
     - yes
   * - 7
     - 2^-7
     - 127.5
     - 0.00131
     - 525 kHz
     - yes
   * - 8
     - 2^-8
     - 255.5
     - 0.000638
     - 255 kHz
     - yes
   * - 9
     - 2^-9
     - 511.5
     - 0.000315
     - 126 kHz
     - yes
   * - 10
     - 2^-10
     - 1023.5
     - 0.000157
     - 62.6 kHz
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

``LOOP_SHIFT`` values 0 to 2 are unstable and are stored as 3 (see the
Registers notes, section Write clamps). The reset value 9 gives a time
constant of about 512 blocks at ``g = 1`` and ``512·g`` blocks at a settled
gain ``g``, at every lane count (2,048 blocks at ``g = 4``). We chose it to
keep the settling of a 140-lane link close to the 470 blocks of a loop on
the raw block sum at shift 8.

Below the loop's resolution the gain holds. A step is nonzero once the mean
error exceeds ``2^(sh-17)`` intensity LSB, which is 0.004 LSB at the reset
value and 0.25 LSB at ``sh = 15``.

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
     - 9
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
