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
   * - ``u + 9``
     - running means that the K comparisons of the block use (as held)
   * - ``u + 10``
     - power estimate ``P`` visible, after the blocks up to ``u + 7``
   * - ``u + 11``
     - ``i_zc``, ``i_theta``, ``i_mse``, ``i_valid``, ``i_apply``; mode and
       QAM order of the block; ``Pr``, running means and ``W`` updated
   * - ``u + 14``
     - ring offset ``φ`` updated from the block (edge at the end)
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
   * - ``o_mode_hold``
     - out
     - 1
     - 1 while the mode hold runs (``H`` not 0), shown as
       ``STATUS.MODE_HOLD``
   * - ``o_cm_stage``
     - out
     - 1
     - 1 while the engine adapts in the 64-QAM constant-modulus stage,
       shown as ``STATUS.CM_STAGE`` (see 64-QAM stages)
   * - ``o_slip``
     - out
     - 1
     - one cycle per guard shift that slipped the symbol stream
   * - ``o_z2_mean``
     - out
     - 24
     - long-span running mean of ``|z|²`` (see Running means)
   * - ``o_z4_mean``
     - out
     - 32
     - long-span running mean of ``|z|⁴`` (see Running means)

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
the FFE output block, and the mode switch also a clipped fourth power. For
the block on ``i_z`` in cycle ``u + 7`` (all ``SYMBOLS`` symbols
``z_j = a_j + jb_j``, valid or not):

* ``s_j = a_j² + b_j²`` (exact, LSB 2^-14, 24 bits unsigned)
* ``S = Σ_j s_j`` (exact, ``23 + clog2(SYMBOLS)`` bits unsigned)
* ``Pn = (S·V + 2^15) >> 16`` with the constant ``V = round(2^16/SYMBOLS)``
  (936 at 140 lanes, 9362 at 14 lanes), the mean ``|z|²`` per symbol, LSB
  2^-14, 24 bits unsigned
* ``t_j = min((s_j + 2^10) >> 11, 4095)``, ``|z_j|²`` rounded to 12 bits
  (LSB 2^-3)
* ``h_j = min(t_j, C)`` with ``C = 240`` for a 16-QAM block and 1008 for a
  64-QAM block (``|z|²`` of 3·Es, 10 bits)
* ``S4 = Σ_j h_j²`` (exact, LSB 2^-6, ``20 + clog2(SYMBOLS)`` bits
  unsigned)
* ``Qn = (S4·V + 2^15) >> 16``, the mean clipped ``|z|⁴`` per symbol, LSB
  2^-6, 20 bits unsigned

``C`` depends on the QAM order of the block, which is known only when the
block is on ``i_zc`` (see Mode of a block). ``S4`` can be formed for both
values of ``C`` and selected then. ``Pn`` of block ``u`` is used, through
``Pr``, by the radius-directed errors of block ``u``, by the running power,
and with ``Qn`` by the running means (see Mode switch). The phase tracker only
rotates, so ``|z|`` equals ``|z'|`` up to the rotator's rounding, and
taking the power from the FFE output leaves four cycles to form it before
the errors.

The clip keeps the rare large errors of a Kramers-Kronig link out of the
fourth moment. Without it a converged low-CSPR link and a decision-directed
state there at a gain of 0.73 differ by only 0.04 in K, and one window of 64
blocks with an outlier moved the K of the converged 2-sps link from 1.47 to
1.66. The clip is fixed, so the statistic is no longer blind to the gain: a
state of low power is clipped less and reads higher, which helps to tell the
low-gain false states apart, and a Gaussian output at the power ``Es``
reads 1.60 instead of 2.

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
     - 2
     - 10
   * - 64-QAM
     - 2, 10, 18, 26, 34, 50, 58, 74, 98
     - 6, 14, 22, 30, 42, 54, 66, 86
     - 4
     - 42

The rings and midpoints are scaled by the output power, so that the
nearest-ring term does not depend on the output gain. The power ``Pr`` is a
running mean of ``Pn`` over about 70 symbols, with the shift
``NR = round(log2(70/SYMBOLS))`` (0 at 140 lanes, 3 at 14 lanes):

* the first valid block on ``i_zc`` after either reset loads
  ``A_R = Pn·2^NR``
* every later valid block gives
  ``A_R ← A_R - ((A_R + 2^(NR-1)) >> NR) + Pn``, or ``A_R = Pn`` when
  ``NR = 0`` (``24 + NR`` bits unsigned)
* ``Pr = A_R >> NR`` after the update with the block's own ``Pn``, so at 140
  lanes ``Pr`` is the ``Pn`` of the block

Once per block, for each ring and midpoint value ``v`` of the block's
order:

* ``v_s = (Pr·round(4096·v/Es) + 2^11) >> 12`` (LSB 2^-14)

The constants ``round(4096·v/Es)`` are 819, 4096 and 7373 for the 16-QAM
rings and 2458 and 5734 for its midpoints, and ``round(4096·v/42)`` for
64-QAM (195, 975, 1755, 2536, 3316, 4876, 5656, 7217 and 9557 for the
rings, 585, 1365, 2146, 2926, 4096, 5266, 6437 and 8387 for the
midpoints). For error symbol ``j_i`` with ``s = a² + b²``:

* ``R²_s`` is the scaled ring above the highest scaled midpoint that is at
  most ``s``, or the inner ring when ``s`` is below every scaled midpoint
* ``ρ_min = (Pr·3277 + 2^18) >> 19``, the ring floor (0.8 of the power,
  LSB 2^-7)
* ``ρ = min(max((R²_s - s + 64) >> 7, -ρ_min), 2^17 - 1)`` (signed 18
  bits, LSB 2^-7). The upper clamp never acts, because ``s`` is at most
  2^23, a scaled ring exceeds the scaled midpoint below it by at most 2/3 of
  that midpoint and the inner ring is at most 0.2 of ``Pr``, so ``ρ`` is at
  most 43,673. The RTL leaves the clamp out.
* ``c = (Es·2^14 - Pr) >> 10`` (signed, LSB 2^-7)
* ``r = sat14(ρ + c - φ)`` (LSB 2^-7), with ``φ`` the ring offset below
* ``e_i = sat12(rnd_{7+Q}(a·r))``, ``e_q = sat12(rnd_{7+Q}(b·r))``

This is ``e = z(max(R²·P̄/Es - |z|², -0.8·P̄) - φ + (Es - P̄)/8)·2^-Q``
with ``P̄`` the mean output power ``Pr``. It is the error of every 16-QAM RD
block and of the nearest-ring stage of 64-QAM. A 64-QAM block in the
constant-modulus stage uses one ring instead (see 64-QAM stages). The factor ``2^-Q`` only keeps the
error in 12 bits, and the rest of the per-format constant is in the gain
table below. ``ρ_min``, like the scaled rings, is formed once per block.

The floor bounds the pull of a symbol far outside the outer ring. The
noise of a Kramers-Kronig link has rare large errors (the error of the
low-CSPR link at the floating-point taps has a fourth moment about five
times its squared power, against two for a Gaussian error), and without the
floor those symbols set the RD fixed point. In the start-up study the
forced RD run at ``k = 10`` from the floating-point taps on the low-CSPR
link rose 1.75 dB over 8,000 blocks without the floor and 0.15 dB with it,
at RD gains of 1 and 1.25.

The nearest-ring term with fixed rings has a second stable output gain near
0.39 of the right one, where every symbol falls inside the inner ring, and
with noise it pushes the gain down at any gain, because noise spreads
``|z|²`` past the outer ring. Scaling the rings by the output power makes the
term blind to the gain of the whole tap vector, except for that noise push.
The ring offset ``φ`` removes the push. With ``e = z·r`` and ``r`` real,
``Re(e·z*) = r·|z|²``, so the component of the errors along ``z`` is zero
when ``φ`` is the mean ring error weighted by ``|z|²``. The common-scale term
``(Es - P̄)/8`` is added after the projection and alone sets the gain. It
pulls the block power to ``Es``, so the gain has one fixed point, a little
below one with noise. Its weight keeps the gain mode no stiffer than the
decision-directed loop at the largest RD gain of the table below (see
Stability).

Both measures are needed. With fixed rings and the offset alone, the
offset of an earlier block cancels the stiff gain component of the ring
term (about 2.6 times the decision-directed gain) only with a delay, and
the gain oscillated and collapsed in forced RD mode at ``k = 6``. With
scaled rings alone, the noise push remains (Design review, DR-35).

Ring offset
~~~~~~~~~~~

``φ`` is a register, signed 18 bits, LSB 2^-7. A valid block on ``i_zc`` in
cycle ``c`` (``i_valid`` high, neither reset asserted) forms the sums ``N``
and ``D`` below from its error symbols and its QAM order, in every mode. At
the edge that ends cycle ``c + 3`` it adds them to two accumulators and
loads ``φ`` from them, unless a reset is asserted in one of the cycles
``c + 1`` to ``c + 3``. The radius-directed errors of the block on ``i_zc``
in cycle ``c`` use ``φ`` as held in cycle ``c``. With a valid block in every
slot at 140 lanes, the errors of block ``u`` therefore use the offset of
block ``u - 4``. Both resets clear ``φ`` and both accumulators to 0. For
the error symbols ``j_i`` of the block (the same ``a``, ``b``, ``s``,
``R²_s``, ``ρ_min`` as above, with the block's own ``Pr``):

* ``ρ_i``, the clamped ring error as above, with the one ring of the
  constant-modulus stage when the block's order is 64-QAM and the stage flag
  ``S`` as held in cycle ``c`` is 1, in either mode (see 64-QAM stages)
* ``t_i = min((s + 2^10) >> 11, 4095)``, as in Block power
* ``N = Σ_i ρ_i·t_i`` (exact, signed, ``30 + clog2(ERR_SYMBOLS)`` bits)
* ``D = Σ_i t_i`` (exact, unsigned, ``12 + clog2(ERR_SYMBOLS)`` bits)

With ``NF = round(log2(10/ERR_SYMBOLS))`` (0 at 140 lanes, 3 at 14 lanes)
the accumulators average the sums over about ten error symbols:

* ``A_N ← A_N - ((A_N + 2^(NF-1)) >> NF) + N`` (signed) and
  ``A_D ← A_D - ((A_D + 2^(NF-1)) >> NF) + D`` (unsigned), each ``NF`` bits
  wider than its sum, or ``A_N = N`` and ``A_D = D`` when ``NF = 0``
* where ``NF > 0`` the sums reach the accumulators and ``φ`` at the edge
  that ends cycle ``c + 5`` instead of ``c + 3``, unless a reset is
  asserted in one of the cycles ``c + 1`` to ``c + 5``, because the
  accumulator, its leading one, the table, the product and the shift
  cannot all sit in one cycle of a loop (with a valid block in every slot
  at 14 lanes the errors of block ``u`` use the sums up to block ``u - 6``)
* when ``A_D = 0``, ``φ = 0``
* otherwise ``L`` is the position of the leading one of ``A_D``
  (``2^L <= A_D < 2^(L+1)``), ``x = ((A_D·64) >> L) - 64`` (0 to 63) and
  ``φ = sat18((A_N·T_r[x] + 2^(11+L)) >> (12+L))`` with the reciprocal
  table ``T_r`` of Normalization

The sums, not the offsets, are averaged, because the offset is a ratio
weighted by ``|z|²``. A mean of single-symbol ratios is not weighted, and
it leaves an inward push.

The offset of one block is used by a later block, because it needs the
block's QAM order, which is known only when the block is on ``i_zc``, and
its sum, reciprocal, product and shift take four cycles. A later block has
the same statistics up to noise, so the projection stays neutral in gain
on average.

At 14 lanes a block has seven symbols and one error symbol. The power of
one block then scales the rings with an error of about 40 %, the offset of
one block is the ring error of one symbol, and the RD error, with a loop
gain per block equal to that at 140 lanes, adapts ten times as fast per
symbol with ten times the gradient noise. ``NR``, ``NF`` and ``NE`` (see
Update) therefore average the power and the offset sums over about as many symbols
as one block holds at 140 lanes and slow the RD step by 4. RD mode then
adapts about 2.5 times as fast per symbol at 14 lanes as at 140 lanes. A
slowdown of 8 made the two alike, but the 14-lane start-up tests run
28,000 symbols, a tenth of the study, and in them the start from a gain of
0.35 did not reach DD mode. At 140 lanes all three are 0 and change
nothing. DD mode keeps its gain per block.

We checked this in the model at 14 lanes with the start-up study
(``dv/model/lms_startup.py --lanes 14``, which ``make lms-startup`` does not
run). It splits each FFE input block of the study into ten 14-lane blocks,
so the reconstruction still ran at 140 lanes, and runs the same 280,000
symbols. Every start of the table in Mode switch ended held in DD mode at a
gain of 0.886 to 0.902 (2-sps) and 0.831 to 0.840 (low-CSPR) and within 0.2
dB of the floating-point row of its lane count, except the low-CSPR start 10
dB above, which entered DD mode at block 13,039 and was still changing mode
at the end, as at 140 lanes. On the way the starts changed mode up to 83
times on the 2-sps link and 143 times on the low-CSPR link. The start from a
gain of 0.35 entered DD mode at block 2,875 (2-sps) and 4,825 (low-CSPR).
Forced RD mode at ``k = 10`` rose 1.27 dB (2-sps) and 0.62 dB (low-CSPR)
over 80,000 blocks, where the frozen taps rose 0.74 dB and 0 dB over the
same windows, and at ``k = 6`` 1.58 dB and 1.91 dB. Without the three
measures the low-CSPR link did not reach DD mode from the floating-point
taps, and with the offsets averaged instead of the sums it stayed near a
gain of 0.7.

Mode of a block
~~~~~~~~~~~~~~~

A block uses the mode ``o_dd_mode`` shows in the cycle it is on ``i_zc``
(before the mode update made from that block). Its QAM order, for the
slicer, the rings, the clip of its fourth power, the ring offset, ``M``
and the K thresholds, is the value of ``i_qam64`` in the last cycle with
``i_apply`` high, up to and including the cycle the block is on ``i_zc``.
A block that carries the tag therefore uses the new order. Before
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
   * - RD, 16-QAM, ``b = 0``
     - 1638
     - ``1024·B·2^Q·α/Es`` with ``α = 2``, ``Es = 10``
   * - RD, 16-QAM, ``b = 1``
     - 2867
     - same with ``α = 3.5``
   * - RD, 64-QAM, ``b = 0``
     - 1560
     - same with ``α = 2``, ``Es = 42``
   * - RD, 64-QAM, ``b = 1``
     - 2731
     - same with ``α = 3.5``
   * - RD, 64-QAM constant-modulus stage, ``b = 0``
     - 780
     - ``1024·B·2^6·α/(4·Es)`` with ``α = 1``, ``Es = 42``
   * - RD, 64-QAM constant-modulus stage, ``b = 1``
     - 1560
     - same with ``α = 2``

``B = 2`` is the loop gain constant (see Stability). ``M`` is rounded half
up, 12 bits, and ``F`` is 14 bits unsigned (at most 11,379). ``b`` is the
K bin of the block, which selects the RD gain by the long-span K of the
output (see Running means): ``b = 1`` when ``Kb`` is set for the block's
order, and 0 otherwise. The errors of the block on
``i_zc`` in cycle ``c`` use ``Kb16`` or ``Kb64`` as formed from the means
held in cycle ``c - 2``, like the K comparisons of the mode switch.

Update
------

With ``k`` the step exponent of the block and ``Z = G·F``:

* ``k`` is ``STEP_K`` (6 to 16) in DD mode and ``max(STEP_K, 9) + NE`` in
  RD mode, with ``NE = max(0, round(log2(70/LANES)))`` (0 at 140 lanes, 2 at
  14 lanes), and ``max(STEP_K, 9) + NE - 2`` for a block in the 64-QAM
  constant-modulus stage
* ``R = L + k - 17`` (4 to 32)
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

* ``FORCE_MODE``, ``LMS_MSE_ENTER``, ``LMS_MSE_EXIT``, ``LMS_MSE64``,
  ``LMS_POWER_WINDOW``, ``LMS_K16``, ``LMS_K64`` and ``LMS_CM64`` in the
  mode and stage update made from the tagged block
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
``LMS_K16 = 0x01920188``, ``LMS_K64 = 0x017A016B``, ``LMS_CM64 = 0x16C``,
``LMS_MSE64 = 0x20001456``, ``THRESH = 64``, ``HOLDOFF = 32``). A soft reset
keeps them.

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
* at the entry level when ``4·W >= 5·LOW·Es·2^12`` and ``W <= HIGH·Es·2^12``

A power between ``LOW`` and ``1.25·LOW`` therefore keeps DD mode but does
not enter it. All three bounds are compared by multiplication, with no
divide. Until ``W`` is loaded after a reset the power is neither below the
window nor at the entry level.

Running means
~~~~~~~~~~~~~

The mode switch also judges the shape of the output by its normalized
fourth moment ``K = E|z|⁴/(E|z|²)²``, which, unlike the running MSE, does
not fold the noise onto the decisions. It is 1.32 for clean 16-QAM and 1.38
for clean 64-QAM. The fourth power is clipped at ``3·Es`` (see Block
power), so ``K`` here means the clipped statistic, 1.60 for a Gaussian
output at the power ``Es``. Four running means of ``Pn`` and ``Qn`` are
kept, over a long span of about 4,000 symbols and a short span of about
1,000 symbols in 16-QAM. The spans are set in symbols, so the shifts depend
on the lane count, and 64-QAM adds ``E64`` to both shifts, because its
healthy and rejected states lie closer together (see 64-QAM thresholds):

* ``NL = round(log2(4000/SYMBOLS))``, ``NS = round(log2(1000/SYMBOLS))``
  for 16-QAM
* ``NL = round(log2(4000/SYMBOLS)) + E64``, ``NS = round(log2(1000/SYMBOLS))
  + E64`` for 64-QAM, with ``E64 = 1``

.. list-table::
   :header-rows: 1

   * - ``LANES``
     - Order
     - ``NL``
     - Long span (symbols)
     - ``NS``
     - Short span (symbols)
   * - 14
     - 16-QAM
     - 9
     - 3,584
     - 7
     - 896
   * - 14
     - 64-QAM
     - 10
     - 7,168
     - 8
     - 1,792
   * - 140
     - 16-QAM
     - 6
     - 4,480
     - 4
     - 1,120
   * - 140
     - 64-QAM
     - 7
     - 8,960
     - 5
     - 2,240

The means belong to one order, the order ``O`` of the block that loaded
them, and every shift below is that order's. For each accumulator ``A``
with its shift ``n`` and input ``x`` (``A2L`` and ``A2S`` take ``Pn``,
``A4L`` and ``A4S`` take ``Qn``; ``NL`` for the first letter L, ``NS`` for
S):

* the first valid block on ``i_zc`` after either reset loads ``A = x·2^n``
  and sets ``O`` to the block's order
* so does the tagged block of an apply that changes ``DEMAP_CTRL.QAM64``,
  valid or not: the four accumulators are cleared in its cycle, as by a
  reset, and a valid tagged block loads them at once with the new order's
  shifts
* every later valid block gives ``A ← A - ((A + 2^(n-1)) >> n) + x``
  (``24 + n`` bits unsigned for ``A2L`` and ``A2S``, ``20 + n`` for ``A4L``
  and ``A4S``, sized for the 64-QAM shifts)
* block ``u`` updates the four means in the cycle it is on ``i_zc``, with
  the ``Pn`` and ``Qn`` of its own FFE output block

A fill count ``F`` counts the valid blocks that have updated the means
since they were last loaded, the loading block included, and stops at
``2^NL``. The short span is filled when ``F >= 2^NS`` and the long span
when ``F >= 2^NL``. Both resets and the clearing by an order change set
``F`` to 0, clear the four accumulators and their loaded bit. The readback
ports show the long-span means as registers:

* ``o_z2_mean = A2L >> NL``, the mean ``|z|²`` per symbol, LSB 2^-14
* ``o_z4_mean = A4L >> (NL - 6)``, the mean clipped ``|z|⁴`` per symbol,
  LSB 2^-12 (below 2^26)

Firmware forms ``K = o_z4_mean·2^16/o_z2_mean²`` from the registers
``LMS_Z4`` and ``LMS_Z2``, which show these ports.

K comparisons
~~~~~~~~~~~~~

For each span, from the accumulators as held in a cycle, with the shifts of
their order ``O``:

* ``X2 = min(A2 >> (n + 7), 65535)``, the mean ``|z|²`` truncated to 16
  bits (LSB 2^-7)
* ``X4 = A4 >> n``, the mean clipped ``|z|⁴`` (LSB 2^-6, 20 bits)
* ``Y = X2²`` (32 bits, LSB 2^-14)

so that ``K·256 = 2^16·X4/Y``. A threshold ``κ`` in unsigned 2.8 is compared
by cross-multiplication:

* the short-span K is below ``κ`` when ``2^16·X4S < κ·YS``
* the short-span K is above ``κ`` when ``2^16·X4S > κ·YS``
* the long-span K is above ``κ`` when ``2^16·X4L > κ·YL``
* the K bin flags are ``Kb16 = (2^16·X4L >= 396·YL)`` (K of 1.547 and
  above) and ``Kb64 = (2^16·X4L >= 410·YL)`` (K of 1.602 and above)

The mode update made from the block on ``i_zc`` in cycle ``c`` and the
errors of that block use ``X2``, ``X4`` and ``Y`` formed from the
accumulators, their order, their loaded bit and the fill count as held in
cycle ``c - 2``, which is after the valid blocks on ``i_zc`` up to cycle
``c - 3``. ``Y`` is therefore one squaring of a 16-bit value in the
pipeline, and the product with ``κ``, which comes from the block's own
settings, and the comparison form one carry-save tree with its final add.
For the tagged block of an apply that changes ``QAM64`` and the two
blocks after it, that state is still the old order's means and fill count,
compared with the new order's thresholds. A span that is not filled takes no decision: as held in cycle ``c - 2``,
the short-span K is neither below nor above any threshold until the short
span is filled, and the long-span K is not above any threshold until the
long span is filled. The bin flags need only the loaded bit, and are 0
until the means are loaded.

The thresholds ``κ`` are the fields of ``LMS_K16`` for a 16-QAM block and
of ``LMS_K64`` for a 64-QAM block: ``ENTER`` (bits 9:0) and ``EXIT``
(bits 25:16).

Switch rule
~~~~~~~~~~~

The mode changes only in the cycle of a valid block on ``i_zc``, and only
for the next block. A block is automatic when its ``FORCE_MODE`` is 0 or 3
and forced when it is 1 or 2. A mode hold counter ``H`` counts valid blocks
(see Mode hold below), and a block is held when ``H`` is not 0 in its
cycle, or when it is the tagged block of an apply that changes
``FORCE_MODE`` from forced to automatic:

* ``FORCE_MODE = 1`` gives RD and ``FORCE_MODE = 2`` gives DD
* otherwise, RD goes to DD when the block is not held, it is not in the
  64-QAM constant-modulus stage, ``i_mse < ENTER``, the short-span K is
  below the K ``ENTER`` threshold and the power is at the entry level
* and DD goes to RD when the power is below the window, held or not, or,
  when the block is not held, when ``i_mse > EXIT`` or both the long-span K
  is above the K ``EXIT`` threshold and the short-span K is above the K
  ``ENTER`` threshold (all comparisons as written, the MSE ones strict)

The MSE thresholds ``ENTER`` and ``EXIT`` are ``LMS_MSE_ENTER`` and
``LMS_MSE_EXIT`` for a 16-QAM block and the fields of ``LMS_MSE64`` for a
64-QAM block.

Forcing overrides the automatic rule. On return to automatic the mode is
kept, and the tagged block starts a hold. ``o_dd_mode`` shows the new mode
from the cycle after that block, and ``o_mode_change`` is high in that
cycle when the mode changed, whatever the reason. Both resets set RD
without a pulse.

The running MSE is measured against the decisions, so it reads low both at
convergence and in a collapsed gain, where every symbol is decided onto the
inner ring. The power window tells the two apart. A power above the window
does not send the engine back, because decision-directed adaptation pulls a
high gain down by itself. A DD state entered too early can settle with its
power just above ``LOW``, at a gain that DD adaptation raises only slowly.
The entry level lies a quarter above ``LOW``, so such a state, once the
power has sent it back, is entered again only after RD mode has raised the
gain, and not after every hold.

Leaving on ``K`` asks for both spans, because the long span lags. While
the short-span K of a link that has just improved reads below the entry
threshold, the long-span K can still read above the exit threshold for
most of a long span, and a rule on the long span alone entered on one block
and left on the next. An entry on a lucky short-span reading is still
undone once the short-span K rises above the entry threshold after the
hold.

Mode hold
~~~~~~~~~

The hold keeps the MSE and ``K`` from changing the mode for one short span
after every automatic change and every return to automatic. ``H`` is
``NS + 1`` bits wide (``NS`` of 64-QAM), and in the cycle of the block on
``i_zc``:

* both resets set ``H = 0``
* an automatic block that changes the mode, by any of the three tests,
  loads ``H = 2^NS`` with ``NS`` of the block's order (a DD block whose
  power is below the window counts as a change by the power, whatever the
  MSE and ``K`` read)
* the tagged block of a return to automatic loads ``H = 2^NS`` the same
  way, valid or not
* a valid block that changes the 64-QAM stage by ``K`` loads ``H = 2^NS``,
  forced or automatic (see 64-QAM stages)
* otherwise a valid block with ``H`` not 0 gives ``H ← H - 1``, forced
  blocks included

A change at valid block ``u`` therefore holds the next ``2^NS`` valid
blocks, and two automatic changes by MSE or ``K`` lie at least ``2^NS + 1``
valid blocks apart with ``NS`` of 16-QAM (17 at 140 lanes and 129 at 14
lanes), whatever the order. The 64-QAM hold is longer, but an order change
during a hold followed by a change by the power loads the 16-QAM length. The
power below the window still sends a held DD block back to RD, because a
lost signal must not be tracked, and that change loads the hold again.
``o_mode_hold`` is high while ``H`` is not 0, from the cycle after the
block that set it, and ``STATUS.MODE_HOLD`` shows it.

An apply during a hold neither restarts nor clears it. New thresholds, a
new window or a new MSE setting take effect from the tagged block but can
change the mode by MSE or ``K`` only once the hold has ended. An apply that
changes ``QAM64`` also restarts the running means from its tagged block, so
after the hold the short-span ``K`` takes no decision until the spans of
the new order are filled. A return to automatic during a hold loads ``H``
again.

Reset thresholds and window
~~~~~~~~~~~~~~~~~~~~~~~~~~~

We chose the reset values from a start-up study of the bit-exact model on
both reference links (16-QAM, 20 dB SNR, roll-off 0.1, the 2-sps build at
10 dB CSPR and the low-CSPR build at 6 dB CSPR), back to back without fibre
dispersion. The equalizer model runs at
140 lanes on FFE input blocks from the reconstruction model, with every LMS,
phase tracker and MSE setting at its reset value (``make lms-startup``,
which runs ``dv/model/lms_startup.py``). The reconstruction uses the
settings of the target measurements (AGC gain set, carrier loop shift 6,
NCO at the link offset).

The MSE and power thresholds and the figures that support them below are
from the study of release 1.0, with its RD error, and we keep them. The
running MSE folds the noise onto the nearest decision, so it changes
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
* The entry level of ``1.25·LOW`` (0.78) lies below the running power
  that forced RD mode holds on both reference links (0.85 of ``Es`` in
  the median on the low-CSPR link) and above the DD states of an early
  entry. An entry at 1.375·LOW (0.86) was reached by only 28 % of the
  low-CSPR link's blocks in forced RD mode.
* ``HIGH = 0x80`` (2.0) keeps DD mode off above a gain of about 1.4.

Results at ``k = 10`` after 4,000 blocks, gain and output MSE against the
sent symbols over the last 100 blocks, and the long-span ``K`` as firmware
reads it over the same blocks. The starts are the floating-point taps, the
reset taps, the floating-point taps scaled by a gain, with random taps
added up to a given output MSE or to 10 dB above the MSE of the
floating-point taps, or delayed by a fraction of a symbol, and
the false state, which is the floating-point taps at a gain of 0.7 with
random taps up to -6 dB, adapted for 1,000 blocks in forced DD mode before
the automatic rule takes over. The DD entry and the mode changes of that row
count from block 1,000. A row passes when it is in DD mode over all of the
last 100 blocks, its gain is within 0.5 dB of the first row and its MSE no
more than 1 dB above it (0.905 and -11.77 dB on the 2-sps link, 0.855 and
-10.17 dB on the low-CSPR link).

.. list-table::
   :header-rows: 1

   * - Start
     - 2-sps: DD from block (changes)
     - Gain, MSE (dB), K
     - Low-CSPR: DD from block (changes)
     - Gain, MSE (dB), K
   * - float taps
     - 240 (1)
     - 0.905, -11.77, 1.435
     - 277 (1)
     - 0.855, -10.17, 1.502
   * - reset taps
     - 351 (1), fails
     - 0.881, -10.77, 1.466
     - 1,040 (1), fails
     - 0.795, -8.49, 1.549
   * - gain 0.35
     - 1,851 (1)
     - 0.897, -11.54, 1.446
     - 1,276 (1)
     - 0.844, -10.01, 1.514
   * - gain 0.5
     - 1,512 (1)
     - 0.901, -11.66, 1.442
     - 1,105 (1)
     - 0.850, -10.09, 1.508
   * - gain 1.4
     - 454 (1)
     - 0.905, -11.69, 1.432
     - 668 (1)
     - 0.858, -10.18, 1.499
   * - gain 1.7
     - 719 (1)
     - 0.904, -11.56, 1.431
     - 1,027 (1)
     - 0.859, -10.12, 1.499
   * - MSE -3 dB
     - 752 (1)
     - 0.891, -11.00, 1.446
     - 1,364 (9)
     - 0.820, -9.43, 1.543
   * - MSE -5 dB
     - 567 (1)
     - 0.899, -11.35, 1.439
     - 830 (3)
     - 0.838, -9.83, 1.523
   * - MSE -7 dB
     - 449 (1)
     - 0.903, -11.54, 1.437
     - 328 (1)
     - 0.847, -10.01, 1.512
   * - 10 dB above
     - 880 (1), fails
     - 0.882, -10.69, 1.451
     - 2,530 (8), fails
     - 0.826, -8.48, 1.565
   * - delay T/4
     - 456 (1)
     - 0.897, -11.43, 1.444
     - 583 (5)
     - 0.849, -10.07, 1.509
   * - delay 3T/8
     - 828 (3)
     - 0.874, -10.79, 1.463
     - 1,450 (10), fails
     - 0.802, -8.95, 1.559
   * - false state
     - 1,000 (0)
     - 0.899, -11.50, 1.442
     - 1,928 (3)
     - 0.833, -9.81, 1.525

The table was run with the mode hold, the exit on both spans and the entry
level. Without the entry level, entering at ``LOW``, the 2-sps starts at a
gain of 0.35 and 0.5 entered DD mode after 1,334 and 909 blocks with 5 and
9 changes, the low-CSPR 3T/8 delay changed mode 14 times, and the 2-sps
3T/8 delay ended 1.03 dB above the first row. Both links
reached DD mode from every start, from the reset taps at block 351 and
1,040, and no run settled in a collapsed gain or in the false state.
The low-CSPR link left the false state for RD mode and entered DD mode
again at block 1,928, with three changes in all. The 2-sps link stayed in
DD mode, where its false state is not stable, and converged. Six rows
fail the criteria of the study, so ``make lms-startup`` exits with an
error:

* From the reset taps both links stay in DD mode with one change, 1.00 dB
  (2-sps) and 1.68 dB (low-CSPR) above the first row, and the low-CSPR link
  at a gain 0.63 dB low. The taps there are still close to the centre spike
  and have not learnt the dispersion of the link, so these are slow DD
  modes, not a state that ``K`` could reject (``K`` of 1.47 and 1.55 against
  1.44 and 1.50 at the first row).
* The start 10 dB above the floating-point taps enters DD mode at block 880
  (2-sps) and 2,530 (low-CSPR) and ends 1.08 dB and 1.69 dB above the first
  row, with the gain within 0.3 dB. The low-CSPR run changes mode 8 times
  and is not in DD mode over all of the last 100 blocks, because its ``K``
  of 1.57 sits at the exit threshold while the ISI is still being removed.
  The mode hold keeps these changes at least one short span apart.
* The low-CSPR 3T/8 delay ends 1.22 dB above the first row and 0.55 dB
  low in gain, and changes mode 10 times near the end, for the same
  reason (``K`` of 1.56). The 2-sps 3T/8 delay ends 0.98 dB above the
  first row and passes.
* Forced RD mode at ``k = 10`` rises 1.00 dB on the 2-sps link, on the
  limit of the study. With the taps frozen the same 100-block windows rise
  0.72 dB above the first, so most of the rise is the spread of the link's
  windows, not the LMS. The rows at ``k = 6`` rise 1.15 and 0.86 dB, which
  the study reports without counting them (see Stability).

The old rule, with the RD error and the thresholds of release 1.0, missed
the random-tap starts at -3 and -5 dB and both delays on the low-CSPR link
by 3.2 to 5.7 dB and left the 3T/8 delay on the 2-sps link in RD mode.

We chose the new values from these observations:

* The running ``K`` without the clip could not separate the states. The
  noise of a Kramers-Kronig link has rare large errors, so the converged
  output read 1.49 to 1.52 (2-sps) and 1.60 to 1.64 (low-CSPR) instead of
  the 1.41 and 1.44 of a Gaussian error, and the DD states at a gain of
  0.73 on the low-CSPR link read 1.66 to 1.68. With the clip at ``3·Es`` the
  converged links read 1.43 to 1.47 and 1.50 to 1.51 (table above), those
  DD states 1.59 to 1.65 (measured with clips at 2.8·Es and 3.2·Es), and a
  Gaussian output at the power ``Es`` 1.60.
* ``LMS_K16.ENTER = 0x188`` (1.531) and ``EXIT = 0x192`` (1.570). The entry
  lies 0.02 above the converged low-CSPR link, the exit 0.02 below the
  lowest of those DD states and 0.06 above the converged low-CSPR link. In
  a run with ``α = 4`` a lower entry (1.508) did not lift the reset-tap
  row.
* ``LMS_K64`` is ``0x017A016B`` (1.418 and 1.477), chosen on 64-QAM links
  (see 64-QAM thresholds and 64-QAM stages).
* The RD gain ``α`` of 2 below ``K`` of 1.547 and 3.5 above (see
  Normalization). With 1 and 1.25, in runs with the clip at 2.4·Es, the
  starts with much ISI stayed in RD mode or entered DD mode early and
  stalled at -7 to -8.5 dB on the low-CSPR link. ``α = 4`` in the upper bin
  gave the same passes and failures, within 0.3 dB, but made the gain mode
  1.15 times as stiff as the DD loop.
* The ring floor at 0.8 of the block power. Without it, forced RD mode on
  the low-CSPR link drifted 0.7 to 2.3 dB at ``k = 10`` over the RD gains
  tried. At 0.4 it was steadier still (0.1 dB) but slowed the starts with
  much ISI, which then stayed in RD mode.
* A constant-modulus first stage was not tried. The runs above reached DD
  mode from every start without it.

``ENTER``, ``EXIT``, ``LOW`` and ``HIGH`` of the MSE and power tests keep
their reset values. Firmware that knows its link can set tighter ``K``
thresholds: the 2-sps link alone separates its converged state (1.44) from
the false state (1.59) by far more than the reset values assume.

64-QAM thresholds
~~~~~~~~~~~~~~~~~

We chose ``E64`` and ``LMS_K64`` on three 64-QAM links with the same
140-lane model as the 16-QAM study (``make lms-startup``). The clean 40 km
link is the 64-QAM link of the tests. The short link sits near the highest
output SNR that the 8-bit ADC and the Hilbert FIR allow.

.. list-table::
   :header-rows: 1

   * - Link
     - Build
     - CSPR, SNR (dB)
     - Roll-off
     - Length (km)
     - Float FFE SNR (dB)
   * - clean 40 km
     - 2-sps
     - 14, 30
     - 0.01
     - 40
     - 17.20
   * - clean 40 km
     - low-CSPR
     - 14, 30
     - 0.01
     - 40
     - 17.29
   * - short
     - 2-sps
     - 20, 40
     - 0.01
     - 2
     - 19.30

Each link ran from the floating-point taps for 8,000 blocks, of which the
first 1,000 are left out, and from the false state of the 16-QAM study held
in forced DD mode for 3,000 blocks. The same symbols ran at 14 lanes. The
blocks' ``Pn`` and ``Qn`` were fed through running means with ``E64`` of 0,
1 and 2. The standard deviation of a span's ``K`` is taken from the blocks'
values, which are nearly independent, by weighting the variance of the
linearized ``K`` with ``1/(2^(n+1) - 1)`` for a shift ``n``. The spread of
the replayed means agrees with it within about 15 %.

The false state does not stay put in forced DD mode. Its output power keeps
falling (0.73 to 0.63 of ``Es`` at 140 lanes on the 40 km links, 0.60 to 0.40 at 14
lanes) and its ``K`` moves with it, so we give its gaps over blocks 200 to
1,000, 1,000 to 2,000 and 2,000 to 3,000 and quote the smallest. A gap is
``(ENTER - K)`` or ``(EXIT - K)`` of the healthy link and ``(K - ENTER)``
or ``(K - EXIT)`` of the false state, in standard deviations of the short
span for ``ENTER`` and of the long span for ``EXIT``. All figures are from
``make lms-startup``.

.. list-table::
   :header-rows: 1

   * - Order, ``LANES``
     - Healthy ``K``
     - ``ENTER`` gap
     - ``EXIT`` gap
     - False state ``K``
     - ``ENTER`` gap
     - ``EXIT`` gap
   * - 64-QAM, 140
     - 1.401 to 1.410
     - 5.9
     - 15.4
     - 1.531 to 1.635
     - 6.1
     - 9.5
   * - 64-QAM, 14
     - 1.401 to 1.411
     - 5.1
     - 13.4
     - 1.494 to 1.613
     - 2.8
     - 3.0
   * - 16-QAM, 140
     - 1.437 (2-sps), 1.486 (low-CSPR)
     - 2.7
     - 10.3
     - 1.734 to 1.751 (low-CSPR)
     - 5.7
     - 9.5
   * - 16-QAM, 14
     - 1.440 (2-sps), 1.500 (low-CSPR)
     - 1.7
     - 7.7
     - 1.855 to 1.916 (low-CSPR)
     - 8.1
     - 14.3

We chose these values:

* ``E64 = 1``. The healthy 64-QAM links read about the same ``K`` with
  either span (1.40 to 1.41), but with the 16-QAM spans (``E64 = 0``) the
  gap from the 40 km link to ``ENTER`` is 4.1 standard deviations at 140
  lanes and 3.6 at 14 lanes. With ``E64 = 1`` every 140-lane gap is 5.9 or
  more.
* ``ENTER = 0x176`` (1.461) and ``EXIT = 0x17A`` (1.477), about half way
  between the healthy links and the false state in standard deviations of
  each span. The exit lies just above the entry, and leaving on ``K`` needs
  both. The study of the 64-QAM stages later lowered ``ENTER`` to ``0x16B``
  (1.418), and the gaps of the table are those of 0x176.

The 14-lane gaps under five belong to the false state of the low-CSPR build
(``K`` of 1.494 to 1.511). Its output power has fallen to 0.49 to 0.60 of
``Es`` there, below ``LOW`` of the power window, so the power test also sends it
back. ``E64 = 2`` lifts these gaps only to 4.0 and 4.2. In 16-QAM the
healthy low-CSPR link lies 2.7 (140 lanes) and 1.7 (14 lanes) standard
deviations below ``ENTER``. This delays an entry but cannot send the link
back, because leaving on ``K`` also needs the long-span ``K`` above
``EXIT``, 10.3 and 7.7 standard deviations away. The 2-sps false state of
16-QAM is not stable in forced DD mode. Its ``K`` falls from 1.52 to 1.46 as
it converges, below both thresholds, so its gaps are negative and are left
out of the table. We kept ``LMS_K16`` and the 16-QAM spans.

Start-up rows of 64-QAM, at the reset settings with ``LMS_K64`` and
``E64`` above, in the form of the 16-QAM table. The reset start writes only
the order and ``NCO_FREQ``, so the reconstruction also starts from its reset
settings and the AGC from its reset gain, and it runs 12,000 blocks. The
preload is the firmware candidate for the link's length with the lowest
running ``K`` after 300 blocks with the LMS frozen.

.. list-table::
   :header-rows: 1

   * - Link
     - Start
     - DD from block (changes)
     - Gain, MSE (dB), K
     - Result
   * - 40 km, 2-sps
     - float taps
     - 182 (1)
     - 0.960, -17.05, 1.409
     - pass
   * - 40 km, 2-sps
     - reset
     - 9,993 (13)
     - 0.890, -11.60, 1.471
     - fails
   * - 40 km, 2-sps
     - preload
     - 184 (1)
     - 0.959, -16.83, 1.411
     - pass
   * - 40 km, 2-sps
     - false state
     - 1,000 (4)
     - 0.864, -11.76, 1.456
     - fails
   * - 40 km, low-CSPR
     - float taps
     - 181 (1)
     - 0.969, -17.27, 1.405
     - pass
   * - 40 km, low-CSPR
     - reset
     - 5,847 (11)
     - 0.811, -11.07, 1.450
     - fails
   * - 40 km, low-CSPR
     - preload
     - 187 (1)
     - 0.901, -13.75, 1.428
     - fails
   * - 40 km, low-CSPR
     - false state
     - 1,000 (4)
     - 0.868, -12.20, 1.451
     - fails
   * - 2 km, 2-sps
     - float taps
     - 180 (1)
     - 0.979, -18.21, 1.401
     - pass
   * - 2 km, 2-sps
     - reset
     - 8,160 (11)
     - 0.866, -11.53, 1.462
     - fails
   * - 2 km, 2-sps
     - preload
     - 184 (1)
     - 0.969, -18.14, 1.401
     - pass
   * - 2 km, 2-sps
     - false state
     - 3,221 (5)
     - 0.912, -11.23, 1.465
     - fails

The thresholds do not make the 64-QAM starts converge. The reset start and
the false state end in DD mode at -11.1 to -12.2 dB, 5.1 to 7.0 dB above
the floating-point taps, with the gain 0.6 to 1.5 dB low. Their ``K`` of
1.45 to 1.47 straddles ``ENTER`` and lies only 0.04 to 0.06 above the
healthy links, five to seven standard deviations of the short span, so no
entry threshold can keep five from both. The low-CSPR preload ends 3.5 dB
above its first row. At 14 lanes the reset start of the 40 km link stays in
radius-directed mode for 12,000 blocks, where the long-span ``K`` has fallen
only to 1.56, and the false state, whose output power has fallen below the
window after 3,000 blocks in forced DD mode, is left by the power test 50
(2-sps) and 62 (low-CSPR) blocks after the return to automatic (``make
test``, ``qam64_14`` and ``qam64_lowcspr_14``).

The rows and gaps above were run before the 64-QAM stages, with the
nearest-ring stage alone and ``LMS_K64.ENTER = 0x176``. ``make lms-startup``
now runs its 64-QAM rows with the stages and the present reset values.

64-QAM stages
~~~~~~~~~~~~~

In 64-QAM, RD mode has two stages. The nine rings of 64-QAM lie too close
for nearest-ring errors until the output SNR is well above what a start
reaches, so the engine first adapts with a constant-modulus error, whose
single ring needs no decision, and takes the nearest-ring error only once
the output is clean enough. A stage flag ``S`` (one register, 1 for the
constant-modulus stage and 0 for the nearest-ring stage) selects the error
of a 64-QAM RD block. 16-QAM blocks ignore ``S``, so every 16-QAM error,
mode and hold is the same as without it.

A block is a constant-modulus block when its QAM order (see Mode of a
block) is 64-QAM, its mode is RD and ``S`` as held in the cycle it is on
``i_zc`` is 1. Its errors use the one ring ``R²_c = 58``, which is
``E|s|⁴/Es`` of 64-QAM, scaled by the output power like the other rings,
with the floor and the ring offset as in Radius-directed error, and a
common-scale term of twice the weight. For error symbol ``j_i`` with
``s = a² + b²`` and the block's ``Pr``, ``ρ_min`` and ``φ``:

* ``R²_s = (Pr·5656 + 2^11) >> 12`` for every symbol (5656 is
  ``round(4096·58/42)``, the constant of the 64-QAM ring 58)
* ``ρ = max((R²_s - s + 64) >> 7, -ρ_min)`` (signed 18 bits, LSB 2^-7).
  ``s`` and ``Pr`` are at most 2^23, so ``ρ`` is at most 90,496 and needs
  no upper clamp.
* ``c_c = (42·2^14 - Pr) >> 9`` (signed, LSB 2^-7)
* ``r = sat14(ρ + c_c - φ)``
* ``e_i = sat12(rnd_13(a·r))``, ``e_q = sat12(rnd_13(b·r))``

This is ``e = z(max(58·P̄/42 - |z|², -0.8·P̄) - φ + (42 - P̄)/4)·2^-6``.
The shift of 13 (``Q = 6``) keeps the larger constant-modulus errors out of
the 12-bit clamp. The gain table gives ``M`` of 780 (``b = 0``) and 1560
(``b = 1``) for these blocks, and their step is four times the RD step (see
Update), so the loop gain is ``α = 1`` and ``α = 2`` against ``Es``. The
ring-offset sums of a 64-QAM block take the ring error of this stage
whenever ``S`` as held is 1, in either mode.

The stage changes only in the cycle of a valid block on ``i_zc``, and only
for the next block, in the same cycle as the mode. Both resets set
``S = 1``. For the block on ``i_zc`` in cycle ``c``:

* ``S`` is set to 1 when the block changes the mode from DD to RD, by any
  test or by forcing
* ``S`` is set to 1 by the tagged block of an apply that changes
  ``DEMAP_CTRL.QAM64``, and by the tagged block of a return from a forced
  mode to automatic, valid or not
* otherwise, when the block is valid, its mode is RD before and after its
  update (forced RD included), its order is 64-QAM, it is not held (see
  Switch rule) and the running means held in cycle ``c - 2`` belong to
  64-QAM (``O = 1``), ``S`` goes from 1 to 0 when the short-span K is below
  ``STAGE`` and from 0 to 1 when the short-span K is above ``STAGE``
  (``LMS_CM64.STAGE`` of the block's settings, unsigned 2.8, compared as in
  K comparisons, so an unfilled short span takes no stage decision)

A change of ``S`` by ``K`` loads the mode hold ``H = 2^NS`` with ``NS`` of
64-QAM, like an automatic mode change. It raises no ``o_mode_change`` and
is not counted in ``MODE_CHANGE_COUNT``. A
return to automatic and a mode change load the hold by their own rules, and
an order change loads none. Because a held block makes no stage change and
DD mode needs ``S = 0``, the engine spends at least one short span in the
nearest-ring stage before it enters DD mode. ``O = 1`` keeps the stale
16-QAM means that the tagged block of an order change and the two blocks
after it still read (see K comparisons) from moving the stage.

``o_cm_stage`` is the register ``S ∧ Q64 ∧ ¬DD``, where ``Q64`` is the QAM
order of the last tag taken on ``i_zc`` and ``DD`` the mode, all as updated
in the cycle of the block, so it changes in the cycle after that block like
``o_dd_mode``. It reads 0 after ``i_rst_n``, because the order resets to
16-QAM.

We chose the error, the steps and the thresholds of the stages with the
140-lane model on the three links of 64-QAM thresholds, with every other
setting at its reset value (``make cma-startup``, which runs
``dv/model/cma_startup.py`` in under ten minutes). The starts are those of
64-QAM thresholds. Results after 8,000 blocks (12,000 from reset), gain and
MSE against the sent symbols over the last 100 blocks, with the first row
of each link as the reference of the 16-QAM study (DD mode over all of the
last 100 blocks, gain within 0.5 dB, MSE no more than 1 dB above):

.. list-table::
   :header-rows: 1

   * - Link
     - Start
     - DD from block (mode changes, stage changes)
     - Gain, MSE (dB), K
     - Result
   * - 40 km, 2-sps
     - float taps
     - 182 (1, 1)
     - 0.954, -16.64, 1.412
     - pass
   * - 40 km, 2-sps
     - reset
     - 7,478 (1, 9)
     - 0.934, -15.23, 1.426
     - fails, MSE +1.40 dB
   * - 40 km, 2-sps
     - preload
     - 251 (1, 5)
     - 0.954, -16.46, 1.414
     - pass
   * - 40 km, 2-sps
     - false state
     - 1,000 (2, 1)
     - 0.950, -16.16, 1.416
     - pass
   * - 40 km, low-CSPR
     - float taps
     - 247 (1, 3)
     - 0.960, -16.77, 1.409
     - pass
   * - 40 km, low-CSPR
     - reset
     - 4,318 (1, 5)
     - 0.950, -16.13, 1.408
     - pass
   * - 40 km, low-CSPR
     - preload
     - 633 (1, 5)
     - 0.944, -15.71, 1.414
     - fails, MSE +1.06 dB
   * - 40 km, low-CSPR
     - false state
     - 1,000 (2, 5)
     - 0.947, -16.05, 1.414
     - pass
   * - 2 km, 2-sps
     - float taps
     - 180 (1, 1)
     - 0.975, -18.33, 1.400
     - pass
   * - 2 km, 2-sps
     - reset
     - 6,718 (1, 11)
     - 0.953, -17.03, 1.413
     - fails, MSE +1.29 dB
   * - 2 km, 2-sps
     - preload
     - 182 (1, 1)
     - 0.975, -18.34, 1.400
     - pass
   * - 2 km, 2-sps
     - false state
     - 2,834 (1, 5)
     - 0.965, -17.88, 1.402
     - pass

Every start ends held in DD mode with the gain within 0.25 dB of the first
row, where the nearest-ring stage alone left the reset starts and the false
states 5.1 to 7.0 dB high with the gain 0.6 to 1.5 dB low. The reset starts
of the 2-sps build still end 1.40 dB (40 km) and 1.29 dB (2 km) above the
first row. The front end at its reset settings needs about 1,500 blocks to
settle, the output starts at 0.02 to 0.09 of ``Es``, and the
constant-modulus stage takes about 6,000 blocks to bring ``K`` near 1.42,
so DD mode has too few blocks left to remove the rest. Run on to 20,000
blocks (a second draw of each link), the reset starts were 0.49 to 1.54 dB
above the first row at 12,000 blocks, 0.26 to 0.60 dB at 16,000 and at most
0.42 dB at 20,000, held in DD mode at each mark, so the 140-lane reset tests
run 20,000 blocks. The low-CSPR preload ends 1.06 dB high (3.5 dB with the
nearest-ring stage alone).

At 14 lanes the reset starts of the same symbols (120,000 blocks, split
from the 140-lane input) fall short. The low-CSPR link ends held in DD mode
at a gain of 0.959 and -16.66 dB and passes, but the 2-sps 40 km and 2 km
links are not held in DD mode over the last 1,000 blocks and end at -12.00
and -13.65 dB, 4.6 and 4.7 dB above the first rows at 140 lanes. The three
change mode 2 to 5 times, with the first entries after 1,389 to 1,878
blocks. With the entry at ``LOW`` instead of the entry level they changed
mode 14 to 21 times, the first entries after 516 blocks, while the front
end's transient still read a low ``K``, and the power test left each such
entry.

The runs that set the choices, all on the reset starts:

* One ring at ``E|s|⁴/Es`` scaled by the output power, with the floor and
  the offset of the RD error, so the ring term stays neutral in gain and
  the common-scale term alone sets it.
* ``Q = 6``. With ``Q = 4`` the large constant-modulus errors of the outer
  symbols hit the 12-bit clamp once the output power rose above about
  1.3·Es, the clamped errors lost their inward pull, and the power ran to
  2·Es on the 40 km link.
* A common-scale weight of 1/4. With 1/8 the stage settled at 0.63 to 0.75
  of ``Es`` on the 2 km link, because the offset of a block of ten error
  symbols is a ratio whose mean lies below the weighted mean, and DD mode,
  entered at a gain of 0.82, settled about 7 dB above the first row. A
  weight that doubled for every halving of the power below ``Es`` stalled
  the 40 km link at ``K`` of 1.8.
* ``α = 1`` below the bin edge and 2 above it, with the step four times the
  RD step. ``α = 1.75`` below the edge stalled the 40 km link at ``K`` of
  1.85 for 12,000 blocks.
* ``LMS_K64.ENTER = 0x16B`` (1.418), about 15.5 dB of output SNR. With
  1.461, DD mode was entered at 10 to 12 dB and settled at a gain of 0.8
  and -9 to -12 dB. In forced DD mode from the float taps with random taps
  added, 64-QAM DD adaptation recovered from -14 dB within about 4,000
  blocks on both 2-sps links, and from -12 dB on the 40 km link only. With
  1.430 the 40 km and 2 km reset starts ended 1.1 and 0.4 dB higher. The
  healthy links read 1.400 to 1.412, 0.7 to 2.1 standard deviations of the
  short span below ``ENTER`` at 140 lanes, so an entry waits for a low
  reading, and the float-taps rows entered after 180 to 247 blocks.
* ``LMS_CM64.STAGE = 0x16C`` (1.422). 0x170 and 0x176 left the 40 km
  reset start 0.4 and 1.5 dB higher. 0x168 (1.406) ended the reset starts
  0.1 to 0.3 dB lower but lies below the ``K`` of the healthy links, which
  would then seldom reach the nearest-ring stage, and it was not run
  further. With 0x16C a healthy link's short-span ``K`` crosses ``STAGE``
  now and then, so forced RD mode changes stage up to 123 times in 8,000
  blocks, each change one hold apart.
* ``LMS_MSE64`` keeps the 16-QAM reset values. The 64-QAM running MSE folds
  onto cells whose own variance is -18 dB of ``Es``, so it read -18.2 to
  -19.3 dB over the last blocks of every row above, whatever the output
  MSE, and -17.4 to -17.9 dB in the stalled DD states of the nearest-ring
  stage. No MSE threshold separates them.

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
   * - running means ``A2L``, ``A4L``, ``A2S``, ``A4S``
     - 0, load from the next valid block
     - 0, load from the next valid block
   * - ring offset ``φ``
     - 0
     - 0
   * - ring power ``A_R``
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
The DD table below therefore holds for every mode of the DD loop.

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

Those figures predate the present RD error.

Radius-directed mode
~~~~~~~~~~~~~~~~~~~~

The RD error ``e = z·r·2^-Q`` is scaled by ``c = α/Es`` through ``M``. Its
gain relative to the DD loop is ``α·h`` in a mode of the taps, where ``h``
is the stiffness of ``r`` in that mode relative to ``Es``. The projection
and the scaled rings leave only the common-scale term along the gain of the
whole tap vector, ``h = P̄/(4·Es)`` or about 0.27 with the offset and the
clip. In the ISI modes ``h`` depends on the noise and the ISI. We computed
it by differentiating the mean error of the RD error as specified (scaled
rings, floor, offset of the same block) on 16-QAM and 64-QAM with Gaussian
noise at 9 to 30 dB SNR and Gaussian ISI of -40 to +5 dB, both along the
ISI itself and along an independent direction. The largest values per range
of the clipped ``K`` (see Running means) were:

.. list-table::
   :header-rows: 1

   * - ``K``
     - Largest ``h`` (ISI)
     - ``h`` (gain)
     - K bin, ``α``
     - Largest RD gain against DD (ISI, gain)
   * - 1.32 to 1.36
     - 0.47 (16-QAM, 30 dB)
     - 0.26
     - 0, 2
     - 0.94, 0.53
   * - 1.36 to 1.547
     - 0.21
     - 0.27
     - 0, 2
     - 0.42, 0.55
   * - 1.547 to 1.61 (a Gaussian output reads 1.60)
     - 0.22
     - 0.29
     - 1, 3.5
     - 0.77, 1.00

So no RD mode is stiffer than the DD loop of the same step, and the DD
table holds for RD mode as well. The bin follows the long-span ``K``, which
lags the output by about 64 blocks. When a clean link converges through the
bin edge, ``α = 3.5`` can meet ``h = 0.47`` for that long, a gain of 1.65
times the DD gain. RD mode therefore never steps faster than 2^-9 (``k`` is
raised to 9, see Update), where even that gain is 0.14 of the limit. A
step of 2^-6 to 2^-8 applies in DD mode only.

In the model (``make lms-startup``), forced RD mode from the floating-point
taps over 8,000 blocks at 140 lanes kept the output MSE within 1.0 dB of its
first 100 blocks on the 2-sps link and 0.4 dB on the low-CSPR link at
``k = 10``, with the gain within 0.4 dB. With the taps frozen the same
windows rose 0.72 dB on the 2-sps link. At ``k = 6`` (run at 2^-9) the MSE
rose 1.15 dB and 0.86 dB, with the gain within 0.5 dB. With RD mode
limited to 2^-8 it rose 1.5 dB and 1.4 dB. The rise comes from the RD fixed
point, which is not the least-squares one, and from the gradient noise of
the RD error, not from a growing mode.

The constant-modulus stage of 64-QAM has its own stiffness. We computed it
the same way for its error as specified (the ring 58 scaled by the output
power, the floor, the offset of the same block, the output held at ``Es``)
at 14 to 40 dB SNR and Gaussian ISI of -40 to +10 dB (``make
cma-startup``). Its gain mode has ``h = 2·P̄/(4·Es)``, twice that of the
RD error, because the common-scale weight is 1/4:

.. list-table::
   :header-rows: 1

   * - ``K``
     - Largest ``h`` (ISI, independent)
     - ``h`` (gain)
     - K bin, ``α``
     - Largest gain against DD (ISI, gain)
   * - 1.36 to 1.547
     - 0.52, 0.51
     - 0.50
     - 0, 1
     - 0.52, 0.50
   * - 1.547 to 1.602
     - 0.05, 0.23
     - 0.50
     - 0, 1
     - 0.23, 0.50
   * - 1.602 and above
     - 0.00, 0.03
     - 0.50
     - 1, 2
     - 0.06, 1.00

So the stage is no stiffer than the DD loop of the same step. Its step is
four times the RD step and its ``M`` a quarter of ``1024·B·2^6·α/Es``, so
its loop gain is that of ``α`` at the RD step, never faster than 2^-9. When
a link converges through the bin edge with the lag of the long span,
``α = 2`` can meet ``h = 0.52``, 1.04 times the DD gain, 0.085 of the
limit at 2^-9.

Forced RD mode from the floating-point taps over 8,000 blocks at 140 lanes
on the 64-QAM links (``make cma-startup``) passes through both stages (35
to 134 constant-modulus blocks, 1 to 7 stage changes). At ``k = 10`` the
output MSE stayed within 0.59 dB (40 km, 2-sps), 0.85 dB (40 km,
low-CSPR) and 0.69 dB (2 km) of its first 100 blocks, and at ``k = 6``
(run at 2^-9) within 0.96, 1.14 and 1.10 dB, with the gain within 0.11 dB.
With the taps frozen the same windows rose 0.35, 0.58 and 0.57 dB, so the
two rows above 1 dB, which the study counts as failures, rise about
0.55 dB over the frozen taps.

The convergence target is measured from the swap of a firmware preload
with the LMS at ``k = 10``. The output MSE over the 3,000 symbols that end
at symbol 30,000 must lie within 1 dB of the steady state that the LMS
holds from the least-squares taps of the same link. A shorter span does
not decide the target, because windows of ten blocks of a converged LMS
on 40 km links at 20 dB SNR swing by 0.5 dB and more either way. The
140-lane target tests and the compensator's start-up study report the ten
blocks (700 symbols at 140 lanes) that end at symbol 30,000, and every
convergence figure below names its span. "Within 1 dB after N symbols"
gives the end of the first ten-block window within 1 dB.

Convergence at ``k = 10``: a single in-band mode with an excess of ``X``
times the steady-state MSE would fall to the 1 dB target in
``ln(X/0.259)/(2·g_in) + D_LMS`` blocks. A real preload error spreads over
modes of smaller gain and falls more slowly. On a 40 km link whose preload
was computed for a dispersion 15 % too high, at the worst sampling phase
that the preload search can leave, the output MSE started 3.9 dB above
steady state, came within 1 dB after 21,910 symbols and was 0.84 dB above
steady state over the ten blocks to symbol 30,000 (``make targets``). With ``B = 1.5`` an
earlier run of the same case was still 1.3 dB above over the ten blocks to
symbol 30,000, so we
raised ``B`` to 2, which leaves k = 6 at two thirds of the stability limit.
A start more than about 4 dB above steady state misses the 30,000-symbol
target. A preload at a random sampling phase can start up to about 13 dB
above, so firmware must pick the preload closest in sampling phase. The
search must cover the window phase ``p`` (0 and 1) as well as four tap sets
spaced T/8, which gives eight candidates, each tried with ``FREEZE`` set,
and takes the one with the lowest running ``K`` (from ``LMS_Z2`` and
``LMS_Z4``), with the MSE to break a tie. The model's firmware helper
(``dv/model/firmware.py``) gives these candidates, fitted to the inverse
dispersion over the signal band only, and the ranking.

The 2-sps convergence run of release 1.0 stalled 1.41 dB above the steady
state. We looked for the cause in a longer model run at 140 lanes on a
40 km 2-sps link at a sampling phase of 0.7 sample, with the present LMS at
its reset values and ``k = 10`` (``dv/model/lms_startup.py --plateau``,
which ``make lms-startup`` does not run). The eight candidates above, tried
with the LMS frozen for 300 blocks, read ``K`` from 1.415 to 1.591, and the
lowest ``K`` was also the lowest MSE. From that preload the output MSE was
5.8 dB above the run from the least-squares taps over the first 50 blocks,
0.80 dB above over the 50 blocks before symbol 30,000, and 0.2 to 0.34 dB
above from block 1,000 to 6,000. We split the difference of the two tap
vectors by where its output power lies, with the input spectrum of the
link:

* The preload solution sits one symbol later (centre of mass +0.57 against
  -0.59 samples at block 428). The LMS keeps that delay, and it costs
  nothing by itself: once it is removed, the two solutions differ by
  0.004·Es after 6,000 blocks.
* At block 428 the rest is 0.015·Es, of which 48 % lies in the roll-off
  band (0.225 to 0.275 cycles per sample), which carries 4.8 % of the input
  power, 38 % in the core of the band and 14 % out of band.

The excess at 30,000 symbols is therefore mostly the slow convergence of
the roll-off modes, whose eigenvalues are about 20 times below the in-band
gain of the table above, and of the weaker in-band modes, and neither the
centre of mass nor the out-of-band taps. A preload shaped in the roll-off
like a least-squares equalizer (``P/(P² + A² + n)``, with ``P`` the
raised-cosine spectrum and ``A`` its alias), tried outside the helper on a
link of the same kind, was not better (0.82 dB against 0.58 dB), so the
specification is unchanged. The model run stays within the 1 dB target,
but it does not reproduce the 1.41 dB of the release 1.0 test, which used
the whole-band preload and the old RD error, and the test itself has to be
run again on the new RTL.

Convergence behind the compensator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The compensated builds repeat the convergence target behind the bank for
80 km. It is measured as at 40 km, from a preload that firmware would make:
with the LMS at 2^-10 from the swap, the output MSE over the 3,000 symbols
that end at symbol 30,000 must lie within 1 dB of the steady state that the LMS
holds from the least-squares taps of the same link. Behind the same bank
the LMS must also hold the least-squares taps and reach DD mode from the
reset taps and stay there.

Firmware builds the preload as follows (``firmware.compensated_candidates``
in the model):

* The bank holds the response for 80 km cut to the span that a bank can
  describe, as the compensator notes give it.
* The fractional delay of the link sits in the FFE taps, as a delay of 0,
  0.25, 0.5 or 0.75 sample fitted over the signal band at the preload gain
  of the CSPR, in each window phase ``p``. The alternative puts the delay
  into H as a linear phase behind a centre spike at the same gain.
* Each of the eight candidates is swapped in with ``FREEZE`` set for 16,000
  symbols and ranked by the running ``K`` from ``LMS_Z2`` and ``LMS_Z4``.
* The best is swapped in with ``STEP_K = 10``, ``MSE_CTRL = 6`` and
  ``CPR_CTRL = 0x0F04`` (``KI_SHIFT`` 15), and ``CPR_CTRL`` returns to its
  reset value 150 blocks later.

The study (``make cdc-startup``, ``dv/model/cdc_startup.py``) drives the
bit-exact equalizer model at 140 lanes, with the present mode switch rule,
on FFE input blocks from the reconstruction and compensator models. It takes
five links per build, the link of each target suite (seed 123 for the 2-sps
build, 124 for the low-CSPR build) and four more seeds at other sampling
phases. The steady state is the mean output MSE over the last 1,000 of
1,500 blocks at ``k = 10`` from the least-squares float taps behind the
same bank, loaded before the first block and frozen for 150 blocks. The
target takes 24 minutes (1,442 s) on one core and exits 1 while a case misses.

Preload
^^^^^^^

The delay in the taps did better than the delay in H on 10 of 10 links, by
0.22 to 1.67 dB over the ten blocks to symbol 30,000, so firmware keeps it
in the taps. The
table gives that placement.

.. list-table::
   :header-rows: 1

   * - Link (seed, phase)
     - Start (dB)
     - DD from block
     - MSE over the ten blocks to symbol 30,000 (dB)
     - Steady state (dB)
     - Symbols to within 1 dB
   * - 2-sps (123, 0.255)
     - -10.57
     - 58
     - -11.21 (-0.06)
     - -11.15
     - 700
   * - 2-sps (139, 0.437)
     - -10.19
     - 43
     - -11.69 (-0.44)
     - -11.25
     - 770
   * - 2-sps (117, 0.907)
     - -10.87
     - 0
     - -11.43 (-0.15)
     - -11.29
     - 700
   * - 2-sps (128, 1.473)
     - -10.68
     - 47
     - -10.40 (+0.78)
     - -11.18
     - 700
   * - 2-sps (141, 1.168)
     - -8.85
     - 0
     - -10.90 (+0.25)
     - -11.15
     - 980
   * - low-CSPR (124, 1.716)
     - -7.66
     - 45
     - -8.23 (+1.41), misses
     - -9.63
     - 7,630
   * - low-CSPR (103, 0.345)
     - -7.67
     - 18
     - -8.66 (+1.09), misses
     - -9.76
     - 1,680
   * - low-CSPR (116, 0.769)
     - -9.00
     - 0
     - -8.82 (+0.92)
     - -9.74
     - 700
   * - low-CSPR (132, 1.201)
     - -8.30
     - 0
     - -9.40 (+0.30)
     - -9.70
     - 1,190
   * - low-CSPR (140, 1.870)
     - -8.15
     - 53
     - -8.91 (+0.78)
     - -9.69
     - 2,100

By the ten-block figure the preload meets the target on 5 of 5 2-sps links
and 3 of 5 low-CSPR links. The two misses, the low-CSPR reference link and
the link at 0.345 sample, lie 1.41 and 1.09 dB above the steady state over
the ten blocks to symbol 30,000, although both runs came within 1 dB after
7,630 and 1,680 symbols. The LMS
at 2^-10 drifts away again from a start close to the optimum, as it does on
the 40 km low-CSPR link (0.82 dB above). The bank placement missed on more
links (table not shown, same make target).

Least-squares taps and reset taps
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

From the least-squares taps, loaded before the first block and frozen for
300 blocks, the LMS ran 4,000 blocks at ``k = 10``. We compare every window
of 100 blocks with the same taps frozen on the same blocks. From the reset
taps the LMS ran 3,000 blocks at ``k = 10`` with every other setting at
its reset value, and must be in DD mode over the last 1,000.

.. list-table::
   :header-rows: 1

   * - Link (seed, phase)
     - Frozen taps (dB)
     - Worst window against them (dB)
     - Reset taps: DD from block, mode changes
     - DD share over the last 1,000 blocks
   * - 2-sps (123, 0.255)
     - -11.21
     - +0.05
     - 285, 1
     - 1.00
   * - 2-sps (139, 0.437)
     - -11.32
     - +0.07
     - 0, 0
     - 1.00
   * - 2-sps (117, 0.907)
     - -11.26
     - +0.08
     - 283, 1
     - 1.00
   * - 2-sps (128, 1.473)
     - -11.20
     - +0.04
     - 1360, 3
     - 0.99, misses
   * - 2-sps (141, 1.168)
     - -11.19
     - +0.05
     - 617, 1
     - 1.00
   * - low-CSPR (124, 1.716)
     - -9.69
     - +0.12
     - 2199, 6
     - 0.62, misses
   * - low-CSPR (103, 0.345)
     - -9.74
     - +0.11
     - 962, 1
     - 1.00
   * - low-CSPR (116, 0.769)
     - -9.76
     - +0.11
     - 857, 1
     - 1.00
   * - low-CSPR (132, 1.201)
     - -9.75
     - +0.12
     - 1262, 1
     - 1.00
   * - low-CSPR (140, 1.870)
     - -9.78
     - +0.10
     - 1368, 3
     - 1.00

The least-squares taps held within 1 dB of the frozen taps on 10 of 10
links, with no tap saturation and no guard shift. The reset start reached DD
mode and held it on 4 of 5 2-sps links and 4 of 5 low-CSPR links. On the
2-sps link at 1.473 sample the engine left DD mode again for about 1 % of
the last 1,000 blocks, and on the low-CSPR reference link it entered DD mode
only at block 2,199 and spent 0.62 of the last 1,000 blocks in it. The 2-sps
link at 0.437 sample, which missed through the false lock below, now passes.

False frequency lock of the phase tracker
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The earlier target test swapped the least-squares taps in after 1,000
blocks from the reset taps, with the LMS running, and on one low-CSPR
sampling phase the LMS then ended at -5.47 dB. The study repeats that
swap after its 3,000 blocks from the reset taps and follows the next 1,500
blocks.

In the run before the integrator limit, the tracker's 28-bit integrator
locked to a false frequency on the 2-sps link at 0.437 sample during the
run from the reset taps. It read 4,410,823 (10^-3 turn per block) against a
few 10^4 on a healthy link, θ turned at that rate, and the engine changed
mode 30 times (DD share 0.85 over the last 1,000 blocks). The
least-squares taps swapped in then held -5.79 dB against -11.29 dB frozen,
with the integrator at 4,468,531 at the end, and -5.76 dB with the freeze
and ``KI_SHIFT = 15``. In an earlier run of the same sequence on the model
before the present mode switch rule, outside the make target, the low-CSPR
link at 1.201 sample locked the same way after the swap (integrator about
4·10^6, -5.52 dB), which matches the -5.47 dB of the target test.

The lock was kept by the tracker itself, not by the taps. Removing the
common rotation from every DD update of the taps, tried on the 2-sps link
at 0.437 sample outside the make target, left the integrator at 5.7·10^6
and the engine flipping. Slowing the integrator with ``KI_SHIFT = 15`` and
freezing the LMS for 150 blocks after the swap did not clear a lock that
was already there. A clamp at ±10^6, also tried outside the make target,
removed it.

The integrator is now limited to 21 bits, ``clamp(-2^20, 2^20 - 1)``, which
turns the phase by at most one phase LSB a block (Phase tracker notes,
section Loop filter, the loop update). The model applies the same limit.
With it no link of the study locks. The 2-sps link at 0.437 sample enters
DD mode at block 0 from the reset taps with no mode change, its integrator
reads -59,280 after the 3,000 blocks, and the least-squares taps swapped in
hold -10.53 dB instead of -5.79 dB. On every link the integrator stays
within ±2·10^5 after the reset run and at the end of the swap. The swaps
after the reset run gave (blocks 150 to 1,650 after the swap):

.. list-table::
   :header-rows: 1

   * - Link (seed, phase)
     - Integrator after the reset run
     - Frozen taps (dB)
     - LMS running (dB)
     - Integrator at the end
     - Freeze and ``KI_SHIFT = 15`` (dB)
   * - 2-sps (123, 0.255)
     - -120,107
     - -11.25
     - -9.02
     - 7,665
     - -7.75
   * - 2-sps (139, 0.437)
     - -59,280
     - -11.29
     - -10.53
     - 37,189
     - -10.31
   * - 2-sps (117, 0.907)
     - 30,237
     - -11.24
     - -11.20
     - 3,442
     - -11.22
   * - 2-sps (128, 1.473)
     - -25,658
     - -11.17
     - -11.11
     - -6,597
     - -11.03
   * - 2-sps (141, 1.168)
     - -195,050
     - -11.20
     - -9.44
     - 47,603
     - -8.60
   * - low-CSPR (124, 1.716)
     - -185,968
     - -9.69
     - -9.63
     - -7,543
     - -9.64
   * - low-CSPR (103, 0.345)
     - -70,381
     - -9.74
     - -7.99
     - 82,493
     - -7.44
   * - low-CSPR (116, 0.769)
     - 17,408
     - -9.73
     - -9.68
     - 48,943
     - -9.69
   * - low-CSPR (132, 1.201)
     - -41,316
     - -9.73
     - -8.33
     - -18,141
     - -7.80
   * - low-CSPR (140, 1.870)
     - 79,554
     - -9.77
     - -9.68
     - -97,049
     - -9.70

With the LMS running the swapped taps still end more than 1 dB above the
same taps frozen on four links, the 2-sps links at 0.255 sample (2.23 dB)
and 1.168 sample (1.76 dB) and the low-CSPR links at 0.345 sample (1.75 dB)
and 1.201 sample (1.40 dB), and 0.76 dB above on the 2-sps link at 0.437
sample. The freeze with ``KI_SHIFT = 15`` gained at most 0.02 dB on any link
and lost up to 1.27 dB (2-sps reference link). The make target sets no
limit on the swap after the reset run. The -5.47 dB case is a target test
and has to be run again on the new RTL.

A swap of taps in DD mode has a second weakness, and the shortfalls after
the swap that remain with the limit all come with a small integrator, so we
put them down to it. The new taps give the output a common phase step of up
to 45°, which the tracker takes slowly when the step lies near 45°. In the
run before the limit, the least-squares taps swapped in after the reset run
on the 2-sps reference link read -2.7 dB for the first 150 blocks with the
LMS frozen and needed about 500 blocks to recover, with no false lock
(integrator below 10^5). With the limit, the same swap with the freeze
still has its worst 100-block window 8.26 dB above the frozen taps.
Firmware can avoid the step by loading taps that keep the output phase, or
by swapping in RD mode. The preload swap of the study starts from a frozen
search and did not show it.

With the limit, four cases of ``make cdc-startup`` still miss:

* the preload on the low-CSPR reference link (124, 1.716), 1.41 dB above
  the steady state over the ten blocks to symbol 30,000
* the preload on the low-CSPR link (103, 0.345), 1.09 dB above
* the reset start on the 2-sps link (128, 1.473), DD share 0.99 over the
  last 1,000 blocks
* the reset start on the low-CSPR reference link (124, 1.716), DD share 0.62

Band fit of the bank
^^^^^^^^^^^^^^^^^^^^

A response fitted to the signal band (weight 1 up to 0.275 cycle per sample,
0.1 above it, target 0 above it) has a mean ``|H|²`` of 0.557 and gave the
float FFE 0.09 to 0.11 dB more SNR than the cut response on four of the
study's links, in a comparison of the float receiver outside any make
target. Behind it the least-squares float taps of the low-CSPR build grow
out of band, where the input then carries no power, and saturate in the FFE.
On the low-CSPR link at 0.345 sample they held -6.12 dB frozen with 956 tap
saturations over 4,000 blocks, against -9.74 dB behind the cut response
(``dv/model/cdc_startup.py --fit band``, outside the make target). Firmware
therefore keeps the cut response.

Target tests
^^^^^^^^^^^^

``test_cdc_lms`` runs the preload case on the reference link of each build
and the hold of the least-squares taps for 4,000 blocks on the link at
0.437 sample (2-sps) and 1.201 sample (low-CSPR), at 140 lanes, and
compares each figure with a run of the bit-exact model of the whole top on
the same link and register settings (``make targets``,
``cdc_lms_target_140`` and ``cdc_lms_target_lowcspr_140``). They ran on
the RTL with the integrator limit:

.. list-table::
   :header-rows: 1

   * - Case
     - Design
     - Model
     - Result
   * - 2-sps preload (123, 0.255)
     - from -10.12 dB, DD from block 44, -10.94 dB over the ten blocks to
       symbol 30,000
       (+0.14 dB against -11.08 dB), within 1 dB after 700 symbols
     - -0.57 dB
     - target met, but the test's check that design and model agree
       within 0.5 dB fails (0.71 dB apart)
   * - low-CSPR preload (124, 1.716)
     - from -7.55 dB, DD from block 51, -8.44 dB over the ten blocks to
       symbol 30,000
       (+1.25 dB against -9.69 dB), within 1 dB after 9,240 symbols
     - +1.72 dB
     - target missed
   * - 2-sps least-squares hold (139, 0.437)
     - frozen -11.32 dB, adapting -11.28 dB, worst window +0.18 dB
     - +0.07 dB
     - pass
   * - low-CSPR least-squares hold (132, 1.201)
     - frozen -9.75 dB, adapting -9.69 dB, worst window +0.15 dB
     - +0.12 dB
     - pass

The model run is driven by its own register sequence, not by the design's
cycles, so design and model are two runs of the same link rather than one
run compared beat by beat, and the 0.5 dB tolerance of the check was not
derived from their spread. Both preload tests are listed as known
failing.
