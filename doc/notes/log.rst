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

Floor setting
-------------

Where the signal nearly cancels the carrier, the intensity of a sample is
close to zero and its log amplitude is set by noise and rounding. The
Hilbert FIR spreads the error of such a sample over the phase of 63
samples. A higher floor limits that error, at the cost of a bounded
amplitude error on the clamped samples, so the best floor is well above
one LSB at low CSPR.

We swept ``LOG_FLOOR`` with ``make floor-sweep`` on the
reference link of each build (16-QAM, 20 dB SNR, roll-off 0.1, 10 dB CSPR
for the 2-sps build and 6 dB for the low-CSPR build, seeds 48 and 49 of
40,000 symbols each). The bit-exact chain of the reconstruction model runs
at every floor, and the float receiver of the same tap counts clamps at
``LOG_FLOOR/IREF``. Each baseband is equalized by a 25-tap T/2 equalizer
whose float taps are a least-squares fit to the sent symbols on that
baseband, so the figure is the best that fixed taps can do and does not
depend on where the taps come from. The same taps rounded to 12-bit tap
words in the model's FFE arithmetic give the same SNR within 0.01 dB. We
did not run the LMS engine, so its adaptation loss comes on top and is
measured by the target tests.

.. list-table:: Output SNR against LOG_FLOOR (dB)
   :header-rows: 1

   * - ``LOG_FLOOR``
     - 2-sps, float
     - 2-sps, bit-exact
     - Low-CSPR, float
     - Low-CSPR, bit-exact
     - Low-CSPR, clamped samples
   * - none (float, 10^-6 of the mean)
     - 11.66
     -
     - 8.20
     -
     -
   * - 1
     - 11.83
     - 11.81
     - 10.03
     - 10.01
     - 0.29 %
   * - 2
     - 11.86
     - 11.84
     - 10.24
     - 10.21
     - 0.30 %
   * - 4
     - 11.88
     - 11.87
     - 10.44
     - 10.42
     - 0.39 %
   * - 8
     - 11.90
     - 11.87
     - 10.69
     - 10.67
     - 0.49 %
   * - 16
     - 11.92
     - 11.90
     - 10.96
     - 10.94
     - 0.76 %
   * - 32
     - 11.97
     - 11.95
     - 11.27
     - 11.23
     - 1.68 %
   * - 48
     - 12.06
     - 12.03
     - 11.43
     - 11.42
     - 3.22 %
   * - 64
     - 12.22
     - 12.17
     - 11.42
     - 11.38
     - 5.42 %
   * - 96
     - 12.55
     - 12.43
     - 10.79
     - 10.76
     - 11.56 %
   * - 128
     - 12.07
     - 12.03
     - 9.58
     - 9.55
     - 19.28 %

At 6 dB CSPR a floor of 32 to 64 gains about 3 dB over a float
receiver without a floor, but only 1.2 to 1.4 dB over ``LOG_FLOOR = 1``,
which already clamps at 1/256 of the mean intensity. The bit-exact chain
follows the float receiver within 0.05 dB up to a floor of 64. Above 64
the low-CSPR SNR falls fast, because a tenth of the samples and more are
clamped. The 2-sps build gains less, 0.36 dB at 64 and 0.62 dB at 96.

To check that the choice holds away from the reference CSPR, we ran the
same sweep on one seed (``--seeds 48``) with ``--cspr`` set to other
values:

.. list-table:: Bit-exact SNR change against LOG_FLOOR = 1, one seed (dB)
   :header-rows: 1

   * - Build and CSPR
     - 32
     - 48
     - 64
     - 96
   * - 2-sps, 8 dB
     - +0.95
     - +1.31
     - +1.61
     - +1.73
   * - 2-sps, 14 dB
     - 0.00
     - 0.00
     - 0.00
     - -0.09
   * - low-CSPR, 4 dB
     - +1.66
     - +1.69
     - +1.53
     - +0.79
   * - low-CSPR, 8 dB
     - +0.37
     - +0.53
     - +0.67
     - +0.47
   * - low-CSPR, 10 dB
     - +0.01
     - +0.06
     - +0.08
     - +0.05

With the AGC gain settled, 64 is the best single floor for both builds.
It gains 0.36 dB on the 2-sps reference link and 1.37 dB on the low-CSPR
one, where 48 is better by only 0.04 dB. At every CSPR swept, from 4 to
14 dB, it is within 0.26 dB of the best floor of the sweep. A floor of 96
would gain another 0.26 dB on the 2-sps reference link but lose 0.6 dB on
the low-CSPR one.

The reset value stays 1 all the same. The floor is an intensity, and the
AGC gain starts at 1.0 after ``i_rst_n`` and settles near 3.9 on the
reference links over a few thousand blocks, so until then the mean
intensity is well below ``IREF`` and a floor of 64 clamps a large share of
the samples. With the reset at 64, a start from ``i_rst_n`` on the 2-sps
reference link (``make targets``, ``convergence_140``) held an output MSE
of about -6 dB where the same run at a floor of 1 held -11.3 dB, in the
model and in simulation alike. We did not separate how much of that loss
comes from the AGC transient. Firmware should write 64 once ``AGC_GAIN``
has settled, and can lower it for links below 6 dB CSPR.
