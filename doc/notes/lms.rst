LMS engine
==========

bqk_lms adapts the active tap bank with a delayed block LMS. It forms
``ERR_SYMBOLS = LANES/14`` errors per block, correlates them with the FFE
input samples that produced them, normalizes the sum by the measured signal
power and hands a signed increment per tap to the tap bank. It also runs the
mode switch between radius-directed (RD) and decision-directed (DD) errors
and the tap centre-of-mass guard.

We number block slots by the cycle in which the block is at the FFE input,
counting invalid slots, and call the block at the FFE input in cycle ``u``
block ``u``. ``>>`` is an arithmetic shift (floor division by a power of
two), ``sat_n(v)`` clamps ``v`` to ``[-2^(n-1), 2^(n-1) - 1]`` and
``rnd_s(v) = (v + 2^(s-1)) >> s``.

Loop delay
----------

``D_LMS = 17``. The errors of block ``u`` change the taps that are first used
by block ``u + 17``. The update is on the update port in cycle ``u + 17``,
and the tap bank uses a change made in cycle ``c`` from the block at the FFE
input in cycle ``c`` on. The 17 cycles are the FFE (7), the phase tracker
(4) and this unit (6). The unit has the parameters ``FFE_LATENCY = 7`` and
``CPR_LATENCY = 4``, and it fails elaboration when
``FFE_LATENCY + CPR_LATENCY + 6`` exceeds ``D_LMS``. A smaller sum is padded
with error registers, so ``D_LMS`` stays 17.

Timing of one block
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event for block ``u``
   * - ``u``
     - FFE input samples on ``i_x``
   * - ``u + 1``
     - ``i_active_bank`` gives the bank of the block (``o_upd_bank``)
   * - ``u + 7``
     - FFE output on ``i_z``, error phase ``m`` and ``p`` taken
   * - ``u + 10``
     - power estimate ``P`` visible, after the blocks up to ``u + 7``
   * - ``u + 11``
     - ``i_zc``, ``i_theta``, ``i_mse``, ``i_valid``, ``i_apply``; mode and
       QAM order of the block
   * - ``u + 16``
     - ``i_acc`` for leakage
   * - ``u + 17``
     - update on the port, used from block ``u + 17`` on

The table is for ``CPR_LATENCY = 4``. With a shorter phase tracker the
inputs of cycle ``u + 11`` arrive in cycle ``u + 7 + CPR_LATENCY`` and the
rest stays.

Ports
-----

``SYMBOLS = LANES/2``, ``ERR_SYMBOLS = LANES/14``, ``TAPS = 25``. Every
output except ``o_shift_valid`` is a register.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``i_clk``, ``i_rst_n``, ``i_soft_rst``
     - in
     - 1
     - clock, reset, datapath soft reset
   * - ``i_x_valid``, ``i_x_i``, ``i_x_q``
     - in
     - 1, ``LANES x 10``
     - FFE input block, signed 3.7, same cycle as the FFE input
   * - ``i_z_valid``, ``i_z_p``, ``i_z_i``, ``i_z_q``
     - in
     - 1, 1, ``SYMBOLS x 12``
     - FFE output ``o_valid``, ``o_p`` and ``o_y``, signed 5.7
   * - ``i_valid``, ``i_apply``
     - in
     - 1
     - phase tracker output valid and apply tag
   * - ``i_zc_i``, ``i_zc_q``
     - in
     - ``SYMBOLS x 12``
     - phase tracker output ``z'``, signed 5.7
   * - ``i_theta``
     - in
     - 12
     - phase used for that block, turns
   * - ``i_qam64``
     - in
     - 1
     - pending ``DEMAP_CTRL.QAM64``, taken with the apply tag
   * - ``i_mse``
     - in
     - 16
     - running MSE from bqk_mse
   * - ``i_cfg``
     - in
     - ``lms_cfg_t``
     - pending settings
   * - ``i_active_bank``, ``i_acc_i``, ``i_acc_q``
     - in
     - 1, ``TAPS x 28``
     - tap bank ``o_active_bank``, ``o_acc_i``, ``o_acc_q``
   * - ``i_tap_i``, ``i_tap_q``, ``i_tap_p``
     - in
     - ``TAPS x 12``, 1
     - tap bank ``o_tap_i``, ``o_tap_q``, ``o_tap_p``
   * - ``o_upd_valid``, ``o_upd_bank``
     - out
     - 1
     - update strobe and the bank the gradient was computed for
   * - ``o_upd_delta_i``, ``o_upd_delta_q``
     - out
     - ``TAPS x 28``
     - signed increment in accumulator LSBs (2^-22)
   * - ``o_shift_valid``, ``o_shift_dir``
     - out
     - 1
     - guard shift, direction 0 for ``s = +1`` and 1 for ``s = -1``
   * - ``o_valid``, ``o_apply``
     - out
     - 1
     - gradient valid and apply tag, with the update port
   * - ``o_dd_mode``
     - out
     - 1
     - 1 in decision-directed mode
   * - ``o_mode_change``
     - out
     - 1
     - one cycle per mode change
   * - ``o_slip``
     - out
     - 1
     - one cycle per guard shift that slipped the symbol stream

The phase tracker output for block ``u`` is on the ports in cycle ``u + 11``
and the FFE output in cycle ``u + 7``. ``i_z`` and ``i_zc`` of one block must
come from the same FFE output block. The phase tracker must satisfy
``z' = rot(z, -θ)`` in the sense of its own rotator.

Error symbols
-------------

A counter ``m`` (0 to 6) steps once per valid block at the FFE output
(``i_z_valid``), from 6 back to 0, and both resets set it to 0. A reset
wins over the step of a valid block in the same cycle, so ``m`` is 0 in the
cycle after every cycle with a reset asserted. A valid block takes the value
of ``m`` before its own step. Its error symbols are
``j_i = 7i + m`` for ``i = 0..ERR_SYMBOLS-1``, so every symbol position is
used once in seven valid blocks.

Errors
------

Both errors are signed 12 bits with 7 fraction bits (the soft symbol
format). ``z = a + jb`` is the FFE output and ``z' = a' + jb'`` the phase
tracker output of symbol ``j_i``.

Decision-directed error
~~~~~~~~~~~~~~~~~~~~~~~

The decision per dimension is ``dec(v) = clamp(2·(v >> 8) + 1, -D, D)``
with ``D = 3`` (16-QAM) or 7 (64-QAM), so a value on a boundary goes to the
level above. ``d = dec(a') + j·dec(b')``.

The cosine ``C`` and sine ``S`` of ``2πθ/4096`` are taken from the phase
tracker table ``T[k] = floor(4096·sin(2πk/4096) + 1/2)``, ``k = 0..1024``,
exactly as the phase tracker forms them (``q = θ[11:10]``, ``r = θ[9:0]``;
``C, S`` are ``T[1024-r], T[r]`` for ``q = 0``, ``-T[r], T[1024-r]`` for 1,
``-T[1024-r], -T[r]`` for 2, ``T[r], -T[1024-r]`` for 3). The rotated
decision is formed with shifts and adds, since ``d`` has the coordinates 1,
3, 5 or 7:

* ``re = d_i·C - d_q·S``, ``im = d_i·S + d_q·C`` (exact, LSB 2^-12)
* ``e_i = sat12((re + 16 - 32·a) >> 5)``
* ``e_q = sat12((im + 16 - 32·b) >> 5)``

This is ``e = rnd(d·e^{jθ}) - z`` with one rounding.

Block power
~~~~~~~~~~~

The radius-directed error and the mode switch both use the mean power of
the FFE output block. For the block on ``i_z`` in cycle ``u + 7`` (all
``SYMBOLS`` symbols ``z_j = a_j + jb_j``, valid or not):

* ``S = Σ_j (a_j² + b_j²)`` (exact, LSB 2^-14, ``23 + clog2(SYMBOLS)`` bits
  unsigned)
* ``Pn = (S·V + 2^15) >> 16`` with the constant ``V = round(2^16/SYMBOLS)``
  (936 at 140 lanes, 9362 at 14 lanes), the mean ``|z|²`` per symbol, LSB
  2^-14, 24 bits unsigned

``Pn`` of block ``u`` is used by the radius-directed errors of block ``u``
and by the running power below. The phase tracker only rotates, so ``|z|``
equals ``|z'|`` up to the rotator's rounding, and taking the power from the
FFE output leaves four cycles to form it before the errors.

Radius-directed error
~~~~~~~~~~~~~~~~~~~~~

The rings are the values of ``R²`` in constellation units, and ``|z|²`` is
compared with the midpoints between them:

.. list-table::
   :header-rows: 1

   * - Order
     - Rings ``R²``
     - Midpoints (``|z|²`` at or above a midpoint takes the ring above it)
     - ``Q``
     - ``Es``
   * - 16-QAM
     - 2, 10, 18
     - 6, 14
     - 4
     - 10
   * - 64-QAM
     - 2, 10, 18, 26, 34, 50, 58, 74, 98
     - 6, 14, 22, 30, 42, 54, 66, 86
     - 6
     - 42

* ``s = a² + b²`` (exact, LSB 2^-14, 24 bits unsigned)
* ``R²`` from ``s`` compared with ``midpoint·2^14``
* ``r = sat14((R²·2^14 + 2·(Es·2^14 - Pn) + 64 - s) >> 7)`` (LSB 2^-7)
* ``e_i = sat12(rnd_{7+Q}(a·r))``, ``e_q = sat12(rnd_{7+Q}(b·r))``

This is ``e = z(R² - |z|² + 2·(Es - P̄))·2^-Q`` with ``P̄`` the mean power of
the block. The factor ``2^-Q`` only keeps the error in 12 bits. The rest of
the per-format constant is in the gain table below.

The nearest-ring term alone has a second stable output gain near 0.39 of
the right one, where every symbol falls inside the inner ring, and with
noise and ISI it can be the only one. The common-scale term
``2·(Es - P̄)`` pulls the block power towards ``Es`` and removes that fixed
point. It is zero on average at the right gain without noise, and it
contributes only along the gain of the whole tap vector to first order.

We weight the common-scale term by 2 rather than 1. In the start-up study
(see Mode switch) the heavier term holds the output power near ``Es`` while
the nearest-ring term still decides many symbols onto the wrong ring. The
running MSE, which reads too low at a low gain, is then rarely compared with
the entry threshold at such a gain. The heavier term also recovers a gain
of 0.35 about 1.5 times as fast. The price is slower RD adaptation in every
other mode (see Stability).

Mode of a block
~~~~~~~~~~~~~~~

A block uses the mode ``o_dd_mode`` shows in the cycle it is on ``i_zc``
(before the mode update made from that block). Its QAM order, for the
slicer, the rings and ``M``, is the value of ``i_qam64`` in the last cycle
with ``i_apply`` high, up to and including the cycle the block is on
``i_zc``. A block that carries the tag therefore uses the new order. Before
the first tag after ``i_rst_n`` the order is 16-QAM, and a soft reset keeps
the order. The phase tracker uses the same rule at its input.

Gradient
--------

For tap ``t`` the gradient sums over the error symbols of the block:

``G_t = Σ_i e_i · conj(x[2·j_i + p - t])``

with ``p`` the window phase on ``i_z_p`` for that block and ``x[n]`` the FFE
input sample ``n`` of block ``u`` (negative ``n`` reaches into blocks
``u - 1``, ``u - 2`` as in the FFE). Per component, exact:

* ``G_i = Σ (e_i·x_i + e_q·x_q)``, ``G_q = Σ (e_q·x_i - e_i·x_q)``
* LSB 2^-14, width ``GW = 23 + clog2(ERR_SYMBOLS)`` (27 at 140 lanes, 23
  at 14 lanes)

The samples come from a delay line (bqk_ram_1r1w, ``DEPTH = D_LMS - 6``)
written with every block slot. A gradient is valid when the phase tracker
output of the block is valid (``i_valid`` in cycle ``u + 11``), its FFE
output was valid (``i_z_valid`` in cycle ``u + 7``), ``i_x_valid`` was high
for blocks ``u - H .. u`` with ``H = ceil(24/LANES)``, and neither reset was
asserted in any cycle from ``u - H`` to ``u + 16``. ``o_valid`` shows this
with the update.

Normalization
-------------

Power estimate
~~~~~~~~~~~~~~

The power is measured on lanes 0, 3, 7 and 10 of every block at the FFE
input that has ``i_x_valid`` high:

* ``w = Σ (x_i² + x_q²)`` over the four lanes (LSB 2^-14, 22 bits)
* only blocks in slots after the last cycle in which either reset was
  asserted count, so a block at the FFE input in a cycle with a reset
  asserted does not count (the reset wins)
* the first such block loads ``P = 32·w``
* every later valid block gives ``P ← P - ((P + 16) >> 5) + w`` (27 bits
  unsigned)

``P/2^21`` is the mean ``|x|²`` per sample in field units, averaged over
about 32 blocks. The update made from block ``u`` uses ``P`` after the
blocks up to ``u + D_LMS - 10`` (that is ``u + 7``).

Reciprocal and gain
~~~~~~~~~~~~~~~~~~~

* ``P_c = max(P, 2^15)``, which is a mean power of 2^-6 (about 12 dB below
  the signal at 10 dB CSPR)
* ``P_n = ERR_SYMBOLS·P_c``
* ``L`` the position of the leading one of ``P_n`` (``2^L <= P_n < 2^(L+1)``)
* ``i = (P_n >> (L - 6)) - 64`` (0 to 63)
* ``T_r[i] = floor(2^19/(129 + 2i) + 1/2)`` (64 entries, 12 bits, from
  4064 to 2056), so that ``1/P_n ≈ T_r·2^-(12+L)``
* ``F = floor(T_r·M/2^10 + 1/2)`` with ``M`` from this table:

.. list-table::
   :header-rows: 1

   * - Mode and order
     - ``M``
     - Formula
   * - DD, either order
     - 2048
     - ``1024·B``
   * - RD, 16-QAM
     - 493
     - ``1024·B·2^Q·Es/(2·(E|s|⁴ + 2·Es²))``, ``Es = 10``, ``E|s|⁴ = 132``
   * - RD, 64-QAM
     - 462
     - same with ``Es = 42``, ``E|s|⁴ = 2436``

``B = 2`` is the loop gain constant (see Stability). ``M`` is rounded half
up.

Update
------

With ``k`` the step exponent of the block (6 to 16) and ``Z = G·F``:

* ``R = L + k - 17`` (4 to 29)
* ``g = (Z + 2^(R-1)) >> R``
* ``l = 0`` when ``LEAK_SHIFT = 0``, otherwise ``l = rnd_LS(A)`` with
  ``LS = LEAK_SHIFT`` and ``A`` the accumulator on ``i_acc`` in the cycle
  before the update is on the port
* ``delta = sat28(g - l)``, for I and Q of each tap

The tap bank then makes ``acc ← sat28(acc + delta)``. In real units this is
``w ← w + 2^-k·B·c·G/(ERR_SYMBOLS·P)`` with ``c = 1`` for DD and the
per-format constant for RD. The ``A`` used for leakage is the accumulator
after the events of the cycle two before the update, one update older than
the value the increment is added to.

``L`` and ``F`` of one update come from the same ``P``.

Write suppression
~~~~~~~~~~~~~~~~~

The update of block ``u`` is on the port in cycle ``u + 17`` with
``o_upd_valid`` high, unless one of these holds:

* the gradient is not valid
* ``FREEZE`` is set for that block (the pipeline runs and the write is
  dropped)
* a guard shift was on ``o_shift_valid`` in any of the cycles ``u + 1`` to
  ``u + 16``
* a guard shift decision made in cycle ``u + 16`` leaves in cycle
  ``u + 17``, whether the shift is on ``o_shift_valid`` in that cycle or is
  cancelled there by a swap or by a soft reset
* the block is held after a soft reset, that is the hold counter was not
  zero in cycle ``u + 11`` (see Hold after a soft reset)

When a shift decision made in cycle ``u + 16`` suppresses the update,
``o_upd_valid`` is low in cycle ``u + 17``, the same cycle as the shift or
the cancelled shift, so ``o_upd_valid`` and ``o_shift_valid`` are never high
together. The suppression is registered in cycle ``u + 16``, so a soft reset
that starts in cycle ``u + 17`` and cancels the shift leaves ``o_upd_valid``
low in that cycle as well. A swap in cycle ``u + 17`` discards the update
inside the tap bank. ``o_upd_bank`` is the active bank
after the events of cycle ``u``, the bank that equalized block ``u``, so the
tap bank drops every update computed before a swap. Together, an update is
written only when no swap or shift happened in cycles ``u + 1`` to
``u + 17``.

Settings
--------

The apply tag is taken with the block on ``i_zc``. Settings take effect for
the tagged block and every later block:

* ``FORCE_MODE``, ``LMS_MSE_ENTER``, ``LMS_MSE_EXIT`` and
  ``LMS_POWER_WINDOW`` in the mode update made from the tagged block
* ``DEMAP_CTRL.QAM64`` (``i_qam64``) for the errors of the tagged block
* ``STEP_K``, ``FREEZE`` and ``LEAK_SHIFT`` in the update computed from the
  tagged block
* ``GUARD_EN``, ``THRESH`` and ``HOLDOFF`` from the cycle after the tag is
  on ``i_apply``, so a shift decision made in the cycle of the tag still
  uses the old ``GUARD_EN``, and a hold-off loaded in that cycle takes the
  old ``HOLDOFF``

The unit keeps its own copy of the pending set taken with the tag, because
the pending set may change before the tagged update reaches the port.
``STEP_K`` is used clamped to 6..16 and ``HOLDOFF`` raised to ``D_LMS``.
After ``i_rst_n`` the settings are the register reset values (``STEP_K =
10``, ``FREEZE = 0``, ``FORCE_MODE = 0``, ``GUARD_EN = 0``, ``LEAK_SHIFT =
0``, ``ENTER = 0x1456``, ``EXIT = 0x2000``, ``LOW = 0x28``, ``HIGH = 0x80``,
``THRESH = 64``, ``HOLDOFF = 32``). A soft reset keeps them.

Mode switch
-----------

Running power
~~~~~~~~~~~~~

The mode switch judges the output gain by a running mean of ``Pn``:

* the first valid block on ``i_zc`` after either reset loads ``W = 16·Pn``
* every later valid block gives ``W ← W - ((W + 8) >> 4) + Pn`` (28 bits
  unsigned, LSB 2^-18)
* block ``u`` updates ``W`` in the cycle it is on ``i_zc``, so the mode
  update made from block ``u`` uses ``W`` after the valid blocks before it

With ``Es`` of the block's order and ``LOW``, ``HIGH`` the fields of
``LMS_POWER_WINDOW`` (unsigned 2.6 multiples of ``Es``), the power is

* below the window when ``W < LOW·Es·2^12``
* inside the window when ``LOW·Es·2^12 <= W <= HIGH·Es·2^12``

Both are compared by multiplication, with no divide. Until ``W`` is loaded
after a reset the power is neither below nor inside the window.

Switch rule
~~~~~~~~~~~

The mode changes only in the cycle of a valid block on ``i_zc``, and only
for the next block:

* ``FORCE_MODE = 1`` gives RD and ``FORCE_MODE = 2`` gives DD
* otherwise, RD goes to DD when ``i_mse < ENTER`` and the power is inside
  the window, and DD goes to RD when ``i_mse > EXIT`` or the power is below
  the window (all comparisons as written, the MSE ones strict)

Forcing overrides the automatic rule. On return to automatic the mode is
kept and the rule resumes with the next valid block. ``o_dd_mode`` shows the
new mode from the cycle after that block, and ``o_mode_change`` is high in
that cycle when the mode changed, whatever the reason. Both resets set RD
without a pulse.

The running MSE is measured against the decisions, so it reads low both at
convergence and in a collapsed gain, where every symbol is decided onto the
inner ring. The power window tells the two apart. A power above the window
does not send the engine back, because decision-directed adaptation pulls a
high gain down by itself.

Reset thresholds and window
~~~~~~~~~~~~~~~~~~~~~~~~~~~

We chose the reset values from a start-up study of the bit-exact model on
both reference links (16-QAM, 20 dB SNR, roll-off 0.1, the 2-sps build at
10 dB CSPR and the low-CSPR build at 6 dB CSPR). The equalizer model runs at
140 lanes on FFE input blocks from the reconstruction model, with every LMS,
phase tracker and MSE setting at its reset value (``make lms-startup``,
which runs ``dv/model/lms_startup.py``). The reconstruction uses the
settings of the target measurements (AGC gain set, carrier loop shift 6,
NCO at the link offset).

The running MSE folds the noise onto the nearest decision, so it changes
little at low SNR. A Gaussian error at the right output power reads -9.6,
-10.2, -11.0 and -12.8 dB at 3, 5, 8 and 12 dB SNR, and below the right
power it reads lower. At convergence the running MSE read -12.5 to -13.1 dB
on the 2-sps link and -11.7 to -12.1 dB on the low-CSPR link, in either
mode. Forced DD adaptation from the floating-point taps with random taps
added converged from an output MSE of -7 dB on the 2-sps link, but from
-5 dB it fell to a gain of 0.64 at -4.7 dB. On the low-CSPR link, after an
entry into DD mode at -7.3 dB, it stalled at a gain of 0.75 and -8.0 dB. The
entry threshold therefore asks for about 8 dB of SNR:

* ``ENTER = 0x1456`` (-11 dB) lies 0.7 dB above the highest reading at
  convergence on the low-CSPR link. From the reset taps that link read
  -11.0 to -11.3 dB in forced RD mode over 8,000 blocks, so -11.5 dB would
  have kept it in RD mode.
* ``EXIT = 0x2000`` (-9 dB) lies 3 dB above the readings at convergence on
  both links.
* ``LOW = 0x28`` (0.625). At convergence in DD mode ``W`` is 0.84 to 0.89 of
  ``Es`` on the 2-sps link and 0.79 to 0.83 on the low-CSPR link, because the
  gain settles below one with noise. The DD states that formed after an
  early entry lay at 0.46 to 0.69. With ``LOW = 0x20`` (0.5) the engine
  stayed in them. With 0x30 (0.75) it left them but changed mode up to 220
  times in 3,000 blocks, and the margin to the low-CSPR link at convergence
  was 0.3 dB.
* ``HIGH = 0x80`` (2.0) keeps DD mode off above a gain of about 1.4.

Results at ``k = 10`` after 4,000 blocks, gain and output MSE against the
sent symbols over the last 100 blocks. The starts are the floating-point
taps, the reset taps, the floating-point taps scaled by a gain, with random
taps added up to a given output MSE, or delayed by a fraction of a symbol.
The right gain is that of the first row (0.906 and 0.856).

.. list-table::
   :header-rows: 1

   * - Start
     - 2-sps: DD from block
     - Gain, MSE (dB)
     - Low-CSPR: DD from block
     - Gain, MSE (dB)
   * - floating-point taps
     - 240
     - 0.906, -11.77
     - 267
     - 0.856, -10.18
   * - reset taps
     - 313
     - 0.878, -10.67
     - 844
     - 0.782, -8.16
   * - gain 0.35
     - 1,116 (21 changes)
     - 0.898, -11.54
     - 1,074 (9 changes)
     - 0.812, -9.50
   * - gain 0.5
     - 783
     - 0.902, -11.66
     - 754
     - 0.844, -10.03
   * - gain 1.4
     - 342
     - 0.905, -11.69
     - 392
     - 0.859, -10.18
   * - gain 1.7
     - 411
     - 0.904, -11.55
     - 680
     - 0.858, -10.12
   * - MSE -3 dB
     - 1,192
     - 0.858, -10.21
     - never
     - 0.750, -4.65
   * - MSE -5 dB
     - 738
     - 0.896, -11.23
     - never
     - 0.808, -6.18
   * - MSE -7 dB
     - 446
     - 0.902, -11.52
     - 392
     - 0.836, -9.86
   * - delay T/4
     - 2,633
     - 0.821, -9.42
     - never
     - 0.828, -7.02
   * - delay 3T/8
     - never
     - 0.766, -4.72
     - never
     - 0.736, -4.50

Every start reached the right gain within 0.5 dB and DD mode where its
effective SNR came from the gain alone. No run settled in a collapsed gain.
Starts with much ISI did not converge within 4,000 blocks, because RD
adaptation removes ISI slowly (0.15 of the DD gain in every mode but the
gain, see Stability) and decides many symbols onto the wrong ring below
about 8 dB of SNR. A larger step helps only in part. In runs of the study at ``STEP_K = 8``,
which the make target does not repeat, the 2-sps link reached DD mode from the reset taps, the random-tap start at
-3 dB and both delays, and came within 1.3 dB of the first row. On the
low-CSPR link the T/4 delay converged, but the random-tap starts at -3 and
-5 dB entered DD mode early, changed mode 29 and 103 times and stalled at
-6.4 and -6.9 dB. A start from a poor preload therefore still needs the preload
search of Stability.

Tap guard
---------

The guard works on the 12-bit taps ``c_t + j·d_t`` of ``i_tap_i``,
``i_tap_q``, which show the active bank after the events of the cycle two
before.

* ``E_t = c_t² + d_t²`` (25 bits unsigned)
* ``N = Σ (t - 12)·E_t`` (signed, 32 bits), ``W = Σ E_t`` (28 bits)
* ``s = +1`` when ``64·N > THRESH·W``, ``s = -1`` when ``64·N < -THRESH·W``,
  no shift otherwise

The comparison made from the taps on the ports in cycle ``τ`` uses the
``THRESH`` in effect in cycle ``τ + 3`` (the new value when the tag was on
``i_apply`` in cycle ``τ + 2`` or earlier) and is ready in cycle ``τ + 5``.
It is ready only when neither reset was asserted in cycles ``τ`` to
``τ + 4``. A shift is decided in cycle ``τ + 5`` when the comparison gives a
side, the ``GUARD_EN`` in effect in that cycle is set, the hold-off counter
is zero, the hold counter of the soft reset is zero, no swap is seen in that
cycle and ``i_soft_rst`` is low. The shift is on ``o_shift_valid`` in cycle
``τ + 6``. A shift on the port in cycle
``e`` was therefore computed from the taps on the ports in cycle ``e - 6``,
which are the active bank after the events of cycle ``e - 8``.

A swap is seen in the cycle after it happens, by a change of
``i_active_bank``. ``o_shift_valid`` is the registered decision gated with
that detection and with ``i_soft_rst``, so a shift presented right after a
swap, or in the first cycle of a soft reset, is cancelled. This is the only
output that is not a register, and the gate is one XOR and one AND on
registered inputs. A cancelled shift makes no slip and loads no suppression
counter.

The hold-off counter loads ``HOLDOFF`` when a shift is decided and when a
swap is seen, and otherwise counts down to zero once per cycle. A second
shift therefore comes at least ``HOLDOFF + 1`` cycles after the first.

``o_slip`` is high two cycles after a shift was on ``o_shift_valid`` when the
tap bank applied it (no swap in that cycle) and ``p`` wrapped, that is for
``s = +1`` with ``p = 0`` and for ``s = -1`` with ``p = 1``, with ``p`` taken
from ``i_tap_p`` in the cycle after the shift.

Resets
------

.. list-table::
   :header-rows: 1

   * - State
     - After ``i_rst_n``
     - After ``i_soft_rst``
   * - mode
     - RD
     - RD
   * - ``m``
     - 0
     - 0
   * - power estimate ``P`` and running power ``W``
     - load from the next valid block
     - load from the next valid block
   * - valid bits, gradients in flight, suppression counter
     - cleared
     - cleared
   * - hold counter
     - zero
     - 512, counts valid blocks after the soft reset
   * - guard pipeline and hold-off
     - cleared, hold-off zero
     - cleared, hold-off zero
   * - settings
     - register reset values
     - kept
   * - apply tag
     - cleared
     - kept moving

``o_upd_valid`` and the shift decision are registers that a soft reset
clears at the edge that ends each of its cycles. An update on the port in
the first cycle of a soft reset was made before the reset. It is presented
as usual, and the tap bank drops it because it sees the soft reset too.
``o_shift_valid`` is low in every cycle of a soft reset. ``o_upd_valid`` is
low from the second cycle of a soft reset to the first cycle after it. The
first update after either reset comes from a block whose delay-line window
holds only blocks written after the reset.

Hold after a soft reset
~~~~~~~~~~~~~~~~~~~~~~~

A soft reset keeps both tap banks but restarts the carrier estimate, the
phase tracker and the running MSE from their initial values. Adapting
through that transient, above all in forced decision-directed mode at a
large step, trains the taps against a carrier and a phase that are still
moving and can spoil a good bank. The engine therefore makes no tap change
for the first ``RESET_HOLD = 512`` valid blocks after a soft reset:

* a hold counter loads 512 in every cycle with ``i_soft_rst`` high and
  counts down by one in every cycle with ``i_valid`` high while it is not
  zero, so the 512 blocks are counted at the phase tracker output, the
  unit's own ``i_valid``
* ``i_rst_n`` clears the counter, also in a cycle where ``i_soft_rst`` is
  high, so ``i_rst_n`` wins over a soft reset and starts no hold
* a block on ``i_zc`` in a cycle where the counter is not zero (the value
  before that block's own count) is held, so its update is suppressed
  (see Write suppression)
* no guard shift is decided in a cycle where the counter is not zero

The gradients, the power estimate, the error phase ``m``, the mode switch and
the hold-off counter run as usual during the hold, and ``o_valid`` still
marks every valid gradient. ``FREEZE`` and the hold suppress the write
independently. ``i_rst_n`` starts no hold, because after it both banks hold
the centre spike and there are no trained taps to protect.

We chose 512 blocks from the carrier loop. At its reset ``LOOP_SHIFT`` the
carrier estimate has a time constant of 128 blocks at every lane count, so
after 512 blocks its distance from the carrier is ``e^-4`` (1.8 %) of the
step at the reset. At 10 dB CSPR the carrier power is ten times the signal
power, and the residual is then 25 dB below the signal, under the noise at
20 dB SNR. At its reset shifts (``KP_SHIFT = 4``, ``KI_SHIFT = 10``) the
phase tracker has a time constant of 34 to 62 blocks over the four detector
gains (pole radius 0.971 to 0.984, see the Phase tracker notes, section
Loop delay) and settles in at most about 250, and the running MSE settles
in a few of its 64 blocks, so both are well inside the hold.

The hold could not cover a restart of the AGC loop. Its time constant is
about ``2^LOOP_SHIFT·g`` blocks at a settled gain ``g`` (see the Ingress and AGC
notes, section Loop gain and stability), which at the reset shift is 2,048
blocks for ``g = 4``. A gain restarted at 1.0 would leave the field 3.8 dB
low when the hold ends. The radius-directed phase detector then finds
almost no corner-ring symbols, and forced decision-directed adaptation
pulls good taps towards a false equilibrium. A soft reset therefore keeps
the AGC gain, and only ``i_rst_n`` restarts it. Firmware that sets larger
carrier or phase loop shifts than the reset values must allow for longer
settling, for example by keeping ``FREEZE`` set for longer after the soft
reset.

At 140 lanes the hold alone lasts 35,840 symbols (3,584 at 14 lanes), more
than the 30,000-symbol convergence window of the requirements. Adaptation
after a soft reset starts only when the hold ends. The convergence figure
in Stability is therefore counted from ``i_rst_n``, or from a bank swap
made after the hold has ended, and not from a soft reset.

Stability
---------

The normalization makes the loop gain per block of a tap mode with
eigenvalue ``λ`` equal to ``g = B·2^-k·λ/P``, independent of the CSPR, the
lane count and the QAM order. We divide by ``ERR_SYMBOLS`` so that the gain
per block is the same at 14 and 140 lanes. Because ``D_LMS`` is counted in
blocks, the stability limit is then the same at both lane counts.

With the samples at T/2 the signal fills half the band, so the largest
eigenvalue of a 25-tap window is twice the mean ``P``. We computed it as
2.00 without noise and 1.99 at 20 dB SNR for raised-cosine roll-offs of
0.05, 0.1 and 0.2. Noise and residual beat interference at 6 dB CSPR lower
the ratio further, so the in-band gain is ``g_in = 2·B·2^-k`` at both CSPRs.
An RD error scaled by a constant ``c`` has ``c·2·E|s|⁴/Es`` times the DD
gain along the gain of the whole tap vector and ``c·Es`` times it in every
other mode. The common-scale term adds ``c·4·Es`` along the gain, so that
mode has ``c·2·(E|s|⁴ + 2·Es²)/Es`` times the DD gain. The constants ``M``
set ``c = Es/(2·(E|s|⁴ + 2·Es²))``, so the largest RD gain equals the DD
gain and the other RD modes are slower by ``Es²/(2·(E|s|⁴ + 2·Es²))`` (0.15
for 16-QAM and for 64-QAM).

A mode with a loop delay of ``D`` blocks obeys
``v(n+1) = v(n) - g·v(n+1-D)``, which is stable for
``g < 2·sin(π/(2(2D-1)))``. At ``D_LMS = 17`` the limit is 0.0952 (we
found the same value from the roots of ``z^D - z^(D-1) + g``).

.. list-table::
   :header-rows: 1

   * - ``k``
     - Mean gain ``B·2^-k``
     - In-band gain
     - Fraction of the limit
     - Gain margin
   * - 6
     - 0.0313
     - 0.0625
     - 0.66
     - 1.5
   * - 7
     - 0.0156
     - 0.0313
     - 0.33
     - 3.0
   * - 8
     - 0.00781
     - 0.0156
     - 0.16
     - 6.1
   * - 9
     - 0.00391
     - 0.00781
     - 0.082
     - 12
   * - 10
     - 0.00195
     - 0.00391
     - 0.041
     - 24
   * - 11 to 16
     - 9.8e-4 to 3.1e-5
     - 2.0e-3 to 6.1e-5
     - 0.021 to 0.00064
     - 49 to 1560

The table holds at 10 dB and at 6 dB CSPR, because ``P`` is measured. It is
a computation on the mean loop and was not checked by simulation of the
whole receiver.

The excess MSE from gradient noise is about ``25·B·2^-k/(2·ERR_SYMBOLS)``:
4 % at ``k = 6`` with 140 lanes and 39 % with 14 lanes, and below 3 % for
``k >= 10`` at both.

The whole receiver does worse at ``k = 6`` than this estimate. With taps
started at the floating-point optimum and the LMS then adapting for 320
blocks at 140 lanes, the output MSE rose 1.24 dB in decision-directed mode
at 10 dB CSPR against the frozen blocks before it, and 0.78 dB against the
frozen taps on the same symbols (``review_140``), and at 6 dB CSPR it rose 2.3 dB in forced
decision-directed mode and 5.1 dB in forced radius-directed mode, where the
output gain fell from 0.90 to 0.44 with no tap saturation (``make
targets``). The taps move to a worse fixed point rather than grow without
bound, and the running MSE does not show it, because it is measured against
the decisions. Steps of 2^-7 and smaller were not measured this way, and
``k = 16`` stayed within 0.6 dB in every case.

Those figures predate the common-scale term of the RD error. In the model
with it, forced RD mode from the floating-point taps over 8,000 blocks at
140 lanes kept the output MSE within 0.74 dB of its first 100 blocks and the
gain within 0.19 dB at ``k = 10`` on both links. At ``k = 6`` the MSE rose
1.53 dB on the 2-sps link and 2.41 dB on the low-CSPR link, with the gain
within 0.65 dB (``make lms-startup``).

Convergence at ``k = 10``: a single in-band mode with an excess of ``X``
times the steady-state MSE would fall to the 1 dB target in
``ln(X/0.259)/(2·g_in) + D_LMS`` blocks. A real preload error spreads over
modes of smaller gain and falls more slowly. On a 40 km link whose preload
was computed for a dispersion 15 % too high, at the worst sampling phase
that the preload search can leave, the output MSE started 3.9 dB above
steady state, came within 1 dB after 21,910 symbols and was 0.84 dB above
steady state at 30,000 symbols (``make targets``). With ``B = 1.5`` an
earlier run of the same case was still 1.3 dB above at 30,000 symbols, so we
raised ``B`` to 2, which leaves k = 6 at two thirds of the stability limit.
A start more than about 4 dB above steady state misses the 30,000-symbol
target. A preload at a random sampling phase can start up to about 13 dB
above, so firmware must pick the preload closest in sampling phase. The
search must cover the window phase ``p`` (0 and 1) as well as four tap sets
spaced T/8, which gives eight candidates, and can for example take the best
of them by MSE.
