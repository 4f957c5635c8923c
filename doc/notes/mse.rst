MSE estimator
=============

bqk_mse measures the mean squared distance between each phase-corrected
symbol and its decision, averages it over blocks with a programmable time
constant, and derives from the average the SNR estimate and the noise
scale that the demapper uses. It takes the same ``z'`` as the demapper, in
the same cycle.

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
   * - ``i_qam64``
     - in
     - 1
     - pending ``DEMAP_CTRL.QAM64``
   * - ``i_cfg``
     - in
     - ``mse_cfg_t``
     - pending ``AVG_SHIFT``
   * - ``o_mse``
     - out
     - 16
     - running MSE ``M``, unsigned 0.16 of ``Es``
   * - ``o_snr_db``
     - out
     - 16
     - SNR estimate, signed 8.8 dB
   * - ``o_noise_scale``
     - out
     - 20
     - ``NS``, unsigned, to the demapper
   * - ``o_valid``, ``o_apply``
     - out
     - 1
     - pulse in the cycle ``o_mse`` takes a valid block, and the tag with it

Settings
--------

``i_qam64`` is taken for the tagged block and every later block at the
input. ``AVG_SHIFT`` is captured at the input with the tag and takes effect
in the average update made from the tagged block. After ``i_rst_n`` the
active settings are 16-QAM and ``AVG_SHIFT = 6``.

Block error
-----------

For every symbol ``j`` the decision in each dimension is
``dec(v) = clamp(2·floor(v/256) + 1, -D, D)``, ``D = 3`` (16-QAM) or 7
(64-QAM), the same rule as the phase tracker. The error is
``ε = v - 128·dec(v)`` and the block sum is exact:

``s = Σ_j (ε_i,j² + ε_q,j²)``

The per-symbol mean relative to the constellation energy ``Es`` (10 for
16-QAM, 42 for 64-QAM, in decision units) is formed with a constant
reciprocal, rounded once and saturated:

* ``K = floor(2^26 / (SYMBOLS·Es) + 1/2)`` (958698 and 228261 at 14 lanes,
  95870 and 22826 at 140 lanes)
* ``m = min(65535, floor((s·K + 2^23) / 2^24))``

so that ``m ≈ 2^16·mean|z' - d|²/Es``.

Running average
---------------

The average is held as ``Mf``, 32 bits unsigned with 16 fraction bits.
For each valid block, with ``a = AVG_SHIFT``:

* ``Δ = m·2^16 - Mf`` (signed)
* ``Mf ← Mf + rsh(Δ, a)``, where ``rsh(x, 0) = x`` and
  ``rsh(x, a) = floor((x + 2^(a-1)) / 2^a)``

``Mf`` never leaves ``[0, 65535·2^16]``, so the update needs no clamp. The
running MSE is ``M = floor((Mf + 2^15) / 2^16)``, which cannot exceed 65535.
The time constant is ``2^a`` blocks. The unit also keeps the order of the
block that made the latest update (``Q``, 0 for 16-QAM), which selects
``Es`` for the noise scale.

``i_rst_n`` and ``i_soft_rst`` set ``Mf = 65535·2^16`` (``M = 0xFFFF``)
and ``Q = 0``.

SNR estimate
------------

The SNR is ``-10·log10(M/2^16)`` in dB, from a leading-one detect and one
table. With ``M1 = max(M, 1)``:

* ``p = floor(log2 M1)``, 0 to 15
* ``f = floor(M1·2^(15-p) / 128) - 256``, the 8 mantissa bits below the
  leading one
* ``LT[f] = floor(2^16·10·log10(1 + (f + 1)/256) + 1/2)``, 256 entries of
  18 bits
* ``o_snr_db = floor(((16 - p)·197283 - LT[f] + 128) / 256)``

197283 is ``floor(2^16·10·log10(2) + 1/2)``. The table takes the upper end
of each mantissa interval, so that ``M = 0xFFFF`` reads as exactly 0 dB, as
the register map gives. The error against ``-10·log10(M/2^16)`` lies
between -0.019 dB and +0.002 dB. The largest value is 0x3026 (48.15 dB, at ``M`` of 0 or 1).

Noise scale
-----------

The demapper needs ``1/N0`` with ``N0 = M·Es/2^16`` in squared decision
units. The unit gives ``NS ≈ 2^29/(M·Es)`` from the same ``p`` and ``f``
and a reciprocal table:

* ``RQ[Q][f] = floor(2^20 / (Es·(1 + (f + 0.5)/256)) + 1/2)``, 512 entries
  of 17 bits, ``Es = 10`` for ``Q = 0`` and 42 for ``Q = 1``
* ``NS = min(2^20 - 1, RQ[Q][f]·2^(9-p))`` for ``p <= 9``
* ``NS = rsh(RQ[Q][f], p - 9)`` for ``p >= 10``

The clamp only acts when ``M·Es`` is below about 512, which is above 31 dB
SNR. There every LLR saturates anyway.

After either reset the two outputs hold the values for ``M = 0xFFFF`` and
``Q = 0``: ``o_snr_db = 0`` and ``o_noise_scale = 820``.

Timing
------

Cycles count from the cycle a block is on ``i_z``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - decisions and errors
   * - 1
     - squares
   * - 2
     - symbol sum, first adder level
   * - 3 to 5
     - adder tree, two levels per cycle, padded to the depth of 140 lanes
   * - 6
     - ``K`` multiply
   * - 7
     - round and saturate ``m``
   * - 8
     - average update, ``o_mse``, ``o_valid`` and ``o_apply`` in cycle 9
   * - 9
     - leading-one detect
   * - 10
     - table reads
   * - 11
     - ``o_snr_db`` and ``o_noise_scale`` in cycle 12

The demapper samples ``o_noise_scale`` in the cycle a block is on its own
input, which is the cycle the block is on ``i_z`` here. The LLRs of slot
``n`` therefore use the noise scale from the average after every valid slot
``m <= n - 12`` and no later one.

Mode thresholds
---------------

``LMS_MSE_ENTER`` and ``LMS_MSE_EXIT`` compare against ``M`` in the same
format. The reset values are chosen for the 16-QAM reference links, whose
equalized output SNR is only about 10 to 12 dB:

.. list-table::
   :header-rows: 1

   * - Order
     - ``LMS_MSE_ENTER``
     - ``LMS_MSE_EXIT``
   * - 16-QAM (reset values)
     - 0x1456 (-11.0 dB)
     - 0x2000 (-9.0 dB)
   * - 64-QAM, a link with 6 dB more SNR
     - 0x019E (-22.0 dB)
     - 0x040F (-18.0 dB)

``M`` is measured against the decisions, so it folds the noise onto them
and reads low both at convergence and when the output gain has collapsed,
when the output sits at a low gain with much residual ISI, or when the
phase detector has locked falsely. A threshold near -11 dB therefore cannot
tell these apart alone. Before it enters decision-directed mode, the LMS
engine also requires the running output power at least 1.25 times the
lower bound of ``LMS_POWER_WINDOW`` and at most its upper bound, which
rejects a collapsed gain, and the short-span fourth moment ``K`` of
the output below its entry threshold (``LMS_K16``, ``LMS_K64``), which
rejects a state of low gain and much ISI. A long-span ``K`` above the exit
threshold sends it back. A phase false lock keeps both the power and ``K``
and is rejected by neither. The reasoning for the reset values is in the
LMS notes, section Mode switch.
