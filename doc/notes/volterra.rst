Second-order Volterra kernel
============================

A build with ``VOLTERRA = 1`` adds a second-order kernel beside the FFE. It
models the signal-signal beat that the Kramers-Kronig reconstruction leaves
in the field at low CSPR. In the field before the NCO the beat is a
time-invariant second-order term, so in the baseband frame of the FFE input
each kernel output is rotated by the same phasor that the NCO applied to the
centre sample. The rotated output is added into the FFE sum ahead of its
single rounding, and the kernel adapts in the delayed block LMS with the
linear taps.

The kernel is ``bqk_volterra``, instantiated inside ``bqk_ffe`` so that it
reads the FFE's registered window, and built from ``SYMBOLS`` one-symbol
slices (``bqk_volterra_symbol``). The coefficients and the kernel phase live
in ``bqk_tap_bank`` beside the taps, and the gradient is ``bqk_lms_kernel``
inside ``bqk_lms``. Constants, widths and term functions are in
``bqk_volterra_pkg``. ``VOLTERRA = 0`` elaborates none of this, and that
build is bit for bit the build without the option. ``VOLTERRA = 1`` with
``CDC = 1`` stops at elaboration, because behind the compensator the beat is
spread over the 80 km response and a five-sample kernel cannot model it.

Terms
-----

For symbol ``j`` of a block the centre sample is the FFE input sample under
tap 12,

.. math::

   c_j = 2j + p - 12

with ``p`` the window phase of the active bank (sample numbering as in the
FFE notes, negative ``n`` in earlier blocks). With ``V_MEM = 5`` the kernel
has 15 complex coefficients ``h_ab``, ``-2 <= a <= b <= 2``, and its output
is

.. math::

   v_j = R_{c_j} \sum_{a \le b} h_{ab} \left( x[c_j+a]\,\overline{x[c_j+b]}
         - \mu_{b-a} \right)

where ``μ_d`` is the running mean of the lag-``d`` products and ``R_c`` the
rotation of sample ``c``. The earlier sample of a pair is taken plain and
the later one conjugated. Terms are numbered by the lag ``d = b - a`` from
0 up, then by ``a`` from the earliest, and this order is used by the bank
index, the snapshot, the update ports and the model:

.. list-table::
   :header-rows: 1

   * - Lag ``d``
     - Terms ``(a, b)``
     - Term number ``n``
   * - 0
     - (-2,-2) (-1,-1) (0,0) (1,1) (2,2)
     - 0 to 4
   * - 1
     - (-2,-1) (-1,0) (0,1) (1,2)
     - 5 to 8
   * - 2
     - (-2,0) (-1,1) (0,2)
     - 9 to 11
   * - 3
     - (-2,1) (-1,2)
     - 12, 13
   * - 4
     - (-2,2)
     - 14

So ``n = B(d) + a + 2`` with ``B(d) = 5d - d(d-1)/2`` (0, 5, 9, 12, 14).

Arithmetic
----------

``>>`` is an arithmetic shift, ``sat_W`` clamps to the signed ``W``-bit
range and every product and sum is exact unless a rounding is written.
``x = a + jb`` is the FFE input, signed 3.7.

Lag products
~~~~~~~~~~~~

Once per FFE input sample ``n`` and lag ``d = 0..4``, indexed by the later
sample:

* ``q_d[n] = x[n-d]·conj(x[n])``
* ``re = a[n-d]·a[n] + b[n-d]·b[n]``, ``im = b[n-d]·a[n] - a[n-d]·b[n]``
* signed 21 bits each, LSB 2^-14. For ``d = 0`` only ``re`` is formed and
  ``im = 0``.

Term ``(a, b)`` of symbol ``j`` is ``q_{b-a}[c_j + b]``. Every symbol that
selects a product shares it, so a block forms about ``5·LANES`` of them.

Running means
~~~~~~~~~~~~~

Per lag and component (``d = 0``: ``re`` only), from the four lanes
``n = 4, 7, 10, 13`` of each block, so every pair lies inside the block:

* ``S_d = Σ q_d[n]`` over the four lanes, signed 23 bits, LSB 2^-14
* the first counted block after a reset loads ``M_d = S_d·2^6``
* every later counted block gives ``M_d ← M_d - ((M_d + 2^5) >> 6) + S_d``
  (signed 29 bits)
* the mean ``μ_d = (M_d + 2^7) >> 8``, signed 21 bits, LSB 2^-14

The time constant is 64 blocks at every lane count. Block ``u`` (the block
at the FFE input in cycle ``u``) counts when ``i_valid`` is high in cycle
``u`` and neither reset is asserted in any cycle from ``u`` to ``u + 4``.
A reset clears ``M_d`` at the edge that ends its cycle, and ``M_d`` stays
zero until the first counted block after it.

Block ``u`` uses the means formed from ``M_d`` as held in cycle ``u + 2``,
that is after the counted blocks up to ``u - 3`` (``MEAN_LAG = 3``), and
zero when no block has counted since the last reset. The means are
updated after the block and never depend on it, so the FFE's timing sets
the lag. The means a block used travel with it to the gradient.

Centred terms
~~~~~~~~~~~~~

One rounding, shared by every symbol that selects the product:

``w = sat12((q_d[n] - μ_d + 2^4) >> 5)`` per component

signed 12 bits, 3.9 (LSB 2^-9, range ±4 in field² units).

Coefficient products and kernel sum
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The kernel uses ``h = g + jk``, the 12 most significant bits of each
coefficient accumulator (``g = acc_i >> 16``, signed 6.6), with the
pre-adds ``k - g`` and ``g + k`` formed in the tap bank as for the taps. For
``w = α + jβ`` the three-multiply product is ``P1 = g·(α + β)``,
``P2 = (k - g)·α``, ``P3 = (g + k)·β``, ``re = P1 - P3``, ``im = P1 + P2``,
which equals ``g·α - k·β`` and ``g·β + k·α`` exactly. The ``d = 0`` terms
are real and take two products, ``g·α`` and ``k·α``. Each product is at
most 12 by 13 bits, and a complex product is 25 bits, LSB 2^-15.

The 15 products of a symbol are summed exactly in one carry-save tree and
rounded once:

* ``Σ`` signed 29 bits, LSB 2^-15
* ``V = sat10((Σ + 2^9) >> 10)`` per component, signed 10 bits, 5.5
  (LSB 2^-5, range ±16)

Rotation
~~~~~~~~

``R_c`` is the phasor that the NCO applied to sample ``c``, turned on by the
kernel phase ``ψ`` of the active bank. With ``Φ_c`` the NCO lane phase of
sample ``c`` (next section), in units of 2^-32 turn,

* ``k_c = ((Φ_c + ψ + 2^19) >> 20) mod 2^12``
* ``C = cos(2π k_c/4096)``, ``S = sin(2π k_c/4096)`` from ``bqk_sincos``
  with ``PHASE_W = 12`` and ``OUT_W = 10`` (1.0 is 256, the table
  arithmetic of the field synthesis notes)
* ``R_c = C - jS``, the same sense as the NCO's ``e^(-j2π·phase)``

The kernel output is rotated with one three-multiply product and kept
exact:

* ``K_re = V_re·C + V_im·S``, ``K_im = V_im·C - V_re·S``
* signed 21 bits, LSB 2^-13

2^-13 is the LSB of the FFE's ``RE`` and ``IM``, so ``K`` joins them
without a shift, and the soft symbol is rounded once:

.. code-block:: text

   y_i = sat12((RE + K_re + 32) >> 6)
   y_q = sat12((IM + K_im + 32) >> 6)

``|K|`` stays below 2^18, so the 29-bit ``RE`` and ``IM`` need no extra
bit. A block equalized with ``KERNEL_CTRL.ENABLE`` clear has ``K = 0`` and
the soft symbols of the linear FFE.

Phase of the centre sample
--------------------------

The NCO's block phase and word travel with every block to the FFE input:
``Θ`` (32 bits, 2^-32 turn) and ``F`` (the ``NCO_FREQ`` word the slot was
rotated with, 32 bits signed). In the 2-sps build ``Θ`` is the NCO's block
phase ``θ``. In the low-CSPR build ``θ`` has 33 bits, its LSB is always
zero because it starts at zero and steps by ``2·LANES·F``, and ``Θ = θ >> 1``.
In both builds FFE input lane ``l`` was rotated by the phase ``Θ + l·F``:
in the low-CSPR build the decimator centres output lane ``l`` on
reconstruction lane ``2l`` of the same block, whose phase is
``θ + 2l·F`` in units of 2^-33. The decimator delays ``Θ`` and ``F`` by its
own latency, like the apply tag.

For symbol ``j`` of block ``u``:

* ``c_j >= 0``: ``Φ = Θ(u) + c_j·F(u)``
* ``c_j < 0``: ``Φ = Θ(u-1) + (c_j + LANES)·F(u-1)``, the phase and word of
  the previous block slot

all modulo 2^32. ``c_j < 0`` exactly for ``j < 6``, whatever ``p``. A word
change therefore switches the rotation on exactly the samples that the NCO
rotated with the new word, and ``θ`` restarts at zero after either reset
as in the NCO.

Kernel phase
~~~~~~~~~~~~

``ψ`` is 32 bits unsigned, in units of 2^-32 turn, one per bank. It resets
to zero, is written through the kernel bank registers, swaps with the bank
select, is part of the snapshot and is kept through a soft reset.

Guard shift
-----------

A guard shift with ``s = ±1`` moves the taps by ``w'_t = w_{t+s}`` and sets
``p' = p - s`` (FFE notes). The centre then sits ``s`` samples earlier
(``c' = c - s`` for the same signal samples), so the kernel's offsets move
by ``s`` to keep every term on the same samples, with zero fill:

* ``h'_ab = h_{a-s, b-s}``, and ``h'_ab = 0`` where ``a - s < -2`` or
  ``b - s > 2``
* ``s = +1``: within each lag, ``h'[B(d) + i] = h[B(d) + i - 1]`` for
  ``i >= 1`` and ``h'[B(d)] = 0`` (the terms with ``a = -2`` are vacated)
* ``s = -1``: ``h'[B(d) + i] = h[B(d) + i + 1]`` for ``i < 4 - d`` and
  ``h'[B(d) + 4 - d] = 0`` (the terms with ``b = 2`` are vacated)

The NCO phase of the new centre is lower by ``s`` times the NCO's phase
step per FFE input sample, which is ``F`` in both builds, so on the same
block the kernel phase steps up by as much:

``ψ' = (ψ + s·F) mod 2^32``

with ``F`` the word that travels with the block at the FFE input in the
cycle of the shift. The rotation then stays on the same signal sample. A
``p`` wrap (a slip) changes nothing in this rule. The shift and the step
happen together in the tap bank, and only in the active bank.

Bank events in one cycle
------------------------

The kernel and ``ψ`` follow the tap bank's order of events of a cycle
(FFE notes, Events in one cycle) with the taps:

#. A swap makes the other bank's taps, ``p``, kernel and ``ψ`` active
   together. A shift and both updates of the cycle are discarded.
#. A shift without a swap moves the taps and the kernel, steps ``ψ``, and
   discards both updates of the cycle.
#. A kernel update (``i_kupd_valid``) without a swap or a shift is applied
   when ``i_upd_bank`` is the active bank. Each of the 30 accumulators
   becomes ``sat28(acc + delta)``. ``o_kernel_sat`` is high in cycle
   ``c + 1`` when any exact sum of an applied kernel update was outside the
   range.
#. A firmware write loads the inactive bank's coefficient or ``ψ``. A write
   to the active bank never reaches the tap bank.

In a cycle with ``i_soft_rst`` high the shift and both updates are ignored
as for the taps.

The tap bank shows the active kernel after the events of cycle ``c`` in
cycle ``c + 2`` (``o_kcoef_*``, ``o_psi``), beside the taps, so every event
of cycle ``c`` is first used by the block at the FFE input in cycle ``c``.
``o_kacc_i``, ``o_kacc_q`` and ``o_psi_acc`` show the active registers in
cycle ``c`` at full width for the leakage and the gradient.

Gradient
--------

The kernel adapts in the same delayed block LMS, from the same error
symbols ``j_i = 7i + m`` and errors ``e_i`` as the taps (LMS notes). For
block ``u`` with ``p`` its window phase, ``c_i = 2j_i + p - 12``:

* ``w_{n,i}`` the centred term ``n`` of symbol ``j_i``, formed exactly as in
  the kernel from block ``u``'s samples and the means block ``u`` used
* ``r_{n,i} = R_{c_i}·w_{n,i}`` rounded once, ``r_re = (w_re·C + w_im·S +
  2^7) >> 8``, ``r_im = (w_im·C - w_re·S + 2^7) >> 8``, signed 13 bits,
  LSB 2^-9, with ``C``, ``S`` of ``k_{c_i}`` as in the kernel
* ``G_n = Σ_i e_i·conj(r_{n,i})``, so ``G_re = Σ (e_re·r_re + e_im·r_im)``
  and ``G_im = Σ (e_im·r_re - e_re·r_im)``, exact, LSB 2^-16, width
  ``26 + clog2(ERR_SYMBOLS)``

The rotated terms do not depend on the errors, so they are ready when the
errors arrive, and the error products, sums and update take the same four
stages as the linear gradient's.

This is the mean over the error symbols of ``e·conj(R_c·w)`` up to the
constant ``ERR_SYMBOLS``. ``ψ`` in ``k_c`` is the active bank's ``ψ``. Only
a shift or a swap changes it between block ``u`` and its update, and both
discard the update, so every cycle from ``u + 1`` to ``u + D_LMS - 1``
gives the value block ``u`` used.

Normalization and update
~~~~~~~~~~~~~~~~~~~~~~~~

The terms scale with the square of the input power, so the kernel uses the
square of the linear taps' reciprocal. With ``T_r`` and ``L`` of the power
estimate ``P`` that the linear update of block ``u`` uses (LMS notes,
Reciprocal and gain):

* ``Fv = (T_r²·Mv + 2^15) >> 16`` with ``Mv = 1024·Bv·ERR_SYMBOLS`` and
  ``Bv = 1/2`` (``Mv`` is 5120 at 140 lanes and 512 at 14 lanes), unsigned
  21 bits
* ``Zv = G_n·Fv``
* ``Rv = 2L + kv - 30`` (at least 6)
* ``gv = (Zv + 2^(Rv-1)) >> Rv``
* ``lv = 0`` when ``LEAK_SHIFT = 0``, otherwise ``rnd_LS`` of the kernel
  accumulator, taken as the linear leakage takes ``i_acc``
* ``delta = sat28(gv - lv)`` for I and Q of each term

In real units this is ``h ← h + 2^-kv·Bv·G/(ERR_SYMBOLS·P²)``, with ``P``
the mean ``|x|²`` per sample, and ``kv = KERNEL_CTRL.STEP``, used clamped to
6..16.

Write rules
~~~~~~~~~~~

The kernel update of block ``u`` is on the update port in cycle
``u + D_LMS``, the cycle of the linear update, with ``o_kupd_valid`` high
only when ``o_upd_valid`` is high for that block and:

* ``KERNEL_CTRL.ENABLE`` was set for the block
* ``KERNEL_CTRL.FREEZE`` was clear for the block
* the block's errors were decision-directed

``LMS_CTRL.FREEZE`` therefore freezes both, the hold after a soft reset
holds both, and kernel gradients in flight at a swap or a shift are
discarded with the linear ones. ``ENABLE``, ``FREEZE`` and ``STEP`` are
taken with the apply tag at the phase tracker output, like ``STEP_K``, for
the update computed from the tagged block. In radius-directed mode the
kernel holds its coefficients.

Loop delay and latency
----------------------

The kernel path (lag product, centring, coefficient product, tree,
rotation) is three register stages longer than the FFE's own sum. The FFE
sum waits for it, so in every VOLTERRA build the FFE latency is 10 cycles
and

``D_LMS = 20``

at 14 and 140 lanes in both builds. The LMS engine pads nothing
(``FFE_LATENCY + CPR_LATENCY + 6 = 20``), its delay line is
``D_LMS - 6 = 14`` blocks deep, and ``GUARD_CTRL.HOLDOFF`` is raised to 20.
A suggested split of the stages, by the cycle whose edge loads the
register for the block at the FFE input in cycle ``c``:

.. list-table::
   :header-rows: 1

   * - Cycle
     - FFE
     - Kernel
   * - ``c + 2``
     - products
     - lag products, mean-lane products, ``k_c`` with ``p`` and ``ψ``
   * - ``c + 3``
     - tree 1
     - centred terms and their pre-adds, mean sums ``S_d``, sin/cos fold
   * - ``c + 4``
     - tree 2
     - coefficient products, ``M_d``, table read
   * - ``c + 5``
     - sums
     - kernel tree, interpolation, ``μ_d``
   * - ``c + 6``
     - waits
     - ``V``, rotation pre-adds
   * - ``c + 7``
     - waits
     - rotation products
   * - ``c + 8``
     - waits
     - ``K``
   * - ``c + 9``
     - output
     - 

Only the FFE output timing (``o_y`` in cycle ``c + 10``), the means'
lag and the port timing below bind an implementation.

.. list-table::
   :header-rows: 1

   * - Build
     - ADC port to ``o_tdata``, 140 lanes
     - 14 lanes
     - ``T_TAG``, 140 lanes
     - 14 lanes
     - ``APPLY_BUSY``, 140 lanes
     - 14 lanes
   * - 2-sps with the kernel
     - 50
     - 52
     - 46
     - 48
     - 47
     - 49
   * - low-CSPR with the kernel
     - 60
     - 61
     - 56
     - 57
     - 57
     - 58

The 2-sps VOLTERRA build stays inside the 64-cycle limit.

Delay line
~~~~~~~~~~

Each block slot in the LMS delay line holds, beside its ``LANES`` samples:

* ``p`` of the block (from the FFE output, as now)
* ``Θ`` and ``F`` of the block, 32 bits each, from the FFE input
* the means ``μ_0 .. μ_4`` that the block used, signed 21 bits (``μ_0``
  real), from ``bqk_ffe`` in cycle ``u + 3``

The gradient recomputes the centred terms and the rotations of the error
symbols from these, with ``Θ`` and ``F`` of block ``u - 1`` for ``c < 0``.

Widths
------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Format or LSB
   * - lag product ``q_d``, mean ``μ_d``
     - 21 + 21
     - LSB 2^-14
   * - mean sum ``S_d``
     - 23
     - LSB 2^-14
   * - mean accumulator ``M_d``
     - 29
     - LSB 2^-20
   * - centred term ``w``
     - 12 + 12
     - signed 3.9
   * - coefficient accumulator
     - 28 + 28
     - signed 6.22
   * - coefficient used by the kernel ``h``
     - 12 + 12
     - signed 6.6
   * - coefficient through APB and snapshot
     - 16 + 16
     - signed 6.10
   * - kernel sum ``Σ``
     - 29 + 29
     - LSB 2^-15
   * - rounded kernel output ``V``
     - 10 + 10
     - signed 5.5
   * - ``C``, ``S``
     - 10
     - 1.0 is 256
   * - rotated output ``K``
     - 21 + 21
     - LSB 2^-13
   * - kernel phase ``ψ``, ``Θ``, ``F``
     - 32
     - 2^-32 turn
   * - rotated term ``r`` of the gradient
     - 13 + 13
     - LSB 2^-9
   * - gradient ``G``
     - ``26 + clog2(ERR_SYMBOLS)``
     - LSB 2^-16
   * - normalization ``Fv``
     - 21
     - unsigned

The centred term, coefficient, sum, rotation and output widths come from the
model study below, which measured at most 0.003 dB of the floating-point
kernel's gain lost with them.

Resets
------

.. list-table::
   :header-rows: 1

   * - State
     - ``i_rst_n``
     - Soft reset
   * - coefficients and ``ψ`` of both banks
     - zero
     - kept
   * - running means ``M_d``
     - zero, loaded by the next counted block
     - zero, loaded by the next counted block
   * - kernel valid bits and gradients in flight
     - cleared
     - cleared
   * - ``KERNEL_CTRL`` in use
     - reset value
     - kept
   * - ``STATUS.KERNEL_SAT``
     - cleared
     - kept

The means restart at a soft reset because the carrier estimate does, and the
beat's mean moves with it. The blocks that use a mean of zero are inside the
512-block hold after a soft reset, so no update is formed from them. After
``i_rst_n`` both banks hold a zero kernel, so a VOLTERRA build starts as the
linear receiver.

Ports
-----

``bqk_volterra`` sits inside ``bqk_ffe``. Cycles are counted from the block
at the FFE input in cycle ``c``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``i_clk``, ``i_rst_n``, ``i_soft_rst``
     - in
     - 1
     - clock, reset, soft reset
   * - ``i_valid``, ``i_apply``
     - in
     - 1
     - FFE input valid and tag, cycle ``c``
   * - ``i_cfg``
     - in
     - ``volterra_cfg_t``
     - pending kernel settings, ``enable`` taken with ``i_apply``
   * - ``i_theta``, ``i_freq``
     - in
     - 32
     - ``Θ`` and ``F`` of the block, cycle ``c``
   * - ``i_span_i``, ``i_span_q``
     - in
     - ``[LANES+23:0][9:0]``
     - the FFE's registered window, index ``q`` is sample ``q - 24``,
       cycle ``c + 2``
   * - ``i_span_sum``
     - in
     - ``[LANES+23:0][10:0]``
     - the FFE's sample pre-adds ``a + b`` of the same window, cycle
       ``c + 2``
   * - ``i_diff``
     - in
     - ``[LANES-1:0][10:0]``
     - ``a - b`` of the block's own samples, cycle ``c + 2``
   * - ``i_p``
     - in
     - 1
     - window phase from the tap bank, cycle ``c + 2``
   * - ``i_kcoef_i``, ``i_kcoef_q``
     - in
     - ``[14:0][11:0]``
     - ``g`` and ``k``, cycle ``c + 2``
   * - ``i_kcoef_sum``, ``i_kcoef_diff``
     - in
     - ``[14:0][12:0]``
     - ``g + k`` and ``k - g``, cycle ``c + 2``
   * - ``i_psi``
     - in
     - 32
     - ``ψ`` of the active bank, cycle ``c + 2``
   * - ``o_k_i``, ``o_k_q``
     - out
     - ``[SYMBOLS-1:0][20:0]``
     - ``K`` per symbol, zero when ``enable`` was clear, cycle ``c + 9``
   * - ``o_mean_i``, ``o_mean_q``
     - out
     - ``[4:0][20:0]``
     - ``μ_d`` used by the block, cycle ``c + 3`` (``o_mean_q[0]`` zero)

With ``VOLTERRA = 1``, ``bqk_ffe`` takes the kernel's inputs and passes
the means on. Every output of ``bqk_ffe`` moves from cycle ``c + 7`` to
``c + 10``, and the soft-reset window of its valid rule ends at ``c + 9``.

.. list-table::
   :header-rows: 1

   * - ``bqk_ffe`` port
     - Dir
     - Width
     - Timing and meaning
   * - ``i_theta``, ``i_freq``
     - in
     - 32
     - ``Θ`` and ``F`` of the block, cycle ``c``
   * - ``i_vol_cfg``
     - in
     - ``volterra_cfg_t``
     - pending kernel settings
   * - ``i_kcoef_i``, ``i_kcoef_q``, ``i_kcoef_sum``, ``i_kcoef_diff``,
       ``i_psi``
     - in
     - as ``bqk_volterra``
     - from the tap bank, cycle ``c + 2``
   * - ``o_mean_i``, ``o_mean_q``
     - out
     - ``[4:0][20:0]``
     - means the block used, cycle ``c + 3``

``bqk_nco`` gives ``o_theta`` and ``o_freq`` with every block on its output
(``Θ`` and ``F`` of the slot, in the cycle of ``o_valid``), and ``bqk_decim``
delays ``i_theta`` and ``i_freq`` to ``o_theta`` and ``o_freq`` by exactly its
latency.

The tap bank adds these ports:

.. list-table::
   :header-rows: 1

   * - ``bqk_tap_bank`` port
     - Dir
     - Width
     - Timing and meaning
   * - ``i_shift_freq``
     - in
     - 32
     - ``F`` of the block at the FFE input in the same cycle
   * - ``i_kupd_valid``
     - in
     - 1
     - kernel update, same cycle and ``i_upd_bank`` as the linear update
   * - ``i_kupd_delta_i``, ``i_kupd_delta_q``
     - in
     - ``[14:0][27:0]``
     - signed increments in accumulator LSBs (2^-22)
   * - ``i_kernel_wr``, ``i_kernel_bank``, ``i_kernel_index``,
       ``i_kernel_wdata``
     - in
     - 1, 1, 4, 32
     - firmware write of one entry in the ``KERNEL_DATA`` format
   * - ``i_kernel_rd_bank``, ``i_kernel_rd_index``
     - in
     - 1, 4
     - firmware read address
   * - ``o_kernel_rdata``
     - out
     - 32
     - entry at the read address, from the registers at the start of the
       cycle
   * - ``i_ksnap_index``, ``o_ksnap_data``
     - in, out
     - 4, 32
     - kernel snapshot entry, zero after ``i_rst_n``
   * - ``o_kernel_sat``
     - out
     - 1
     - an applied kernel update saturated, cycle ``c + 1``
   * - ``o_kacc_i``, ``o_kacc_q``, ``o_psi_acc``
     - out
     - ``[14:0][27:0]``, 32
     - active kernel accumulators and ``ψ``, ``T(c - 1)`` in cycle ``c``
   * - ``o_kcoef_i``, ``o_kcoef_q``
     - out
     - ``[14:0][11:0]``
     - ``g`` and ``k`` of ``T(c)``, cycle ``c + 2``
   * - ``o_kcoef_sum``, ``o_kcoef_diff``
     - out
     - ``[14:0][12:0]``
     - ``g + k`` and ``k - g`` of ``T(c)``, cycle ``c + 2``
   * - ``o_psi``
     - out
     - 32
     - ``ψ`` of ``T(c)``, cycle ``c + 2``

The LMS engine adds these ports, for block ``u``:

.. list-table::
   :header-rows: 1

   * - ``bqk_lms`` port
     - Dir
     - Width
     - Timing and meaning
   * - ``i_x_theta``, ``i_x_freq``
     - in
     - 32
     - ``Θ`` and ``F``, cycle ``u``
   * - ``i_x_mean_i``, ``i_x_mean_q``
     - in
     - ``[4:0][20:0]``
     - means block ``u`` used, cycle ``u + 3``
   * - ``i_vol_cfg``
     - in
     - ``volterra_cfg_t``
     - pending kernel settings, taken with the tag on ``i_zc``
   * - ``i_kacc_i``, ``i_kacc_q``, ``i_psi``
     - in
     - ``[14:0][27:0]``, 32
     - tap bank ``o_kacc_i``, ``o_kacc_q``, ``o_psi_acc``
   * - ``o_kupd_valid``
     - out
     - 1
     - kernel update of block ``u``, cycle ``u + 20``
   * - ``o_kupd_delta_i``, ``o_kupd_delta_q``
     - out
     - ``[14:0][27:0]``
     - kernel increments, cycle ``u + 20``

Study
-----

We repeated the design plan's least-squares study of the kernel on the
floating-point receiver of each build before the widths and the step were
fixed. ``make volterra-study`` runs it in about three minutes on one core
and writes its log and every figure to its build folder. The receivers use
the 63-tap least-squares Hilbert design and the upsampler's half-band
designs of the release in floating point and clamp at the reset
``LOG_FLOOR`` unless a row says otherwise. The links carry 16-QAM at 20 dB
SNR with a roll-off of 0.1. The taps and the kernel are fitted jointly by
least squares to the sent symbols (``FloatKernel`` of the floating-point
receiver), and the SNR is measured after the best complex gain. The target
fails when the receiver misses a release figure by more than 0.1 dB, when
the fixed-point kernel loses more than 0.1 dB of the float kernel's gain on
a link, or when a pair of steps is unstable at ``D_LMS``.

Release figures
~~~~~~~~~~~~~~~

The study first repeats the float side of the release's accuracy test
(``make targets``, ``test_accuracy``) on the same links: 260,000 symbols,
taps trained on symbols 100 to 60,099, and the SNR over the 42,000 symbols
measured with the taps frozen and the 70,000 symbols measured with the LMS
adapting. The test does not log the first symbol of its segments, so we
estimated it from the test's cycle counts (about symbol 52,000) and give
the range over first symbols from 48,000 to 56,000. In the 2-sps build the
release's float receiver clamps at 10^-6 of the mean intensity, not at
``LOG_FLOOR``.

.. list-table:: Float SNR on the release accuracy links (dB, ``make volterra-study``)
   :header-rows: 1

   * - Build and segment
     - Release
     - Study, release floor
     - Range over the first symbol
     - Study, reset floor
   * - 2-sps, 10 dB CSPR, taps frozen
     - 11.41
     - 11.42
     - 11.40 to 11.45
     - 11.61
   * - 2-sps, 10 dB CSPR, LMS adapting
     - 11.56
     - 11.56
     - 11.55 to 11.56
     - 11.65
   * - low-CSPR, 6 dB CSPR, taps frozen
     - 9.69
     - 9.71
     - 9.68 to 9.74
     - 9.71
   * - low-CSPR, 6 dB CSPR, LMS adapting
     - 9.77
     - 9.79
     - 9.78 to 9.80
     - 9.79

Every figure is within 0.05 dB of the release at the release's own floor.
The reset floor raises the 2-sps figures by 0.19 and 0.09 dB, because the
deep fades that clamp at 10^-6 put bursts of phase error into the segments,
and the rest of the study uses the reset floor in both builds. On the
reference-floor link of the same target (seed 46, 30,000 symbols) the
receiver gives 11.74 dB with the 63 Hilbert taps at 10 dB CSPR, where the
release's results give 11.6 dB, and 9.80 dB at 6 dB CSPR and the reset
floor, where they give 9.8 dB.

Link table
~~~~~~~~~~

Each row is the mean over four links of its own seeds, each with 60,000
training and 60,000 test symbols. The kernel is centred on the FFE's centre
tap at the decision delay that is best for the FFE alone, as in the
hardware, where the linear taps set the delay. The last column moves the
decision delay by up to two samples either way and keeps the best for the
kernel.

.. list-table:: Output SNR with the rotated, centred kernel (dB, ``make volterra-study``)
   :header-rows: 1

   * - Link
     - FFE alone
     - ``V_MEM`` = 3
     - 5
     - 7
     - Plan: FFE, 5, 7
     - 5, best delay
   * - 2-sps, 10 dB, 0 km
     - 11.59
     - 11.85
     - 12.02
     - 12.09
     - 11.78, 12.11, 12.17
     - 12.02
   * - 2-sps, 10 dB, 40 km
     - 11.17
     - 11.34
     - 11.47
     - 11.56
     - 11.26, 11.49, 11.60
     - 11.48
   * - 2-sps, 8 dB, 0 km
     - 9.68
     - 10.32
     - 10.68
     - 10.88
     - 9.72, 10.62, 10.78
     - 10.82
   * - 2-sps, 8 dB, 40 km
     - 9.20
     - 9.49
     - 9.84
     - 10.08
     - 9.27, 9.98, 10.15
     - 10.01
   * - 2-sps, 6 dB, 40 km
     - 7.40
     - 7.65
     - 8.01
     - 8.41
     - 7.47, 8.25, 8.57
     - 8.51
   * - low-CSPR, 6 dB, 0 km
     - 9.83
     - 10.62
     - 10.79
     - 10.97
     - 9.88, 10.69, 10.90
     - 10.81
   * - low-CSPR, 6 dB, 40 km
     - 9.41
     - 9.50
     - 9.67
     - 9.84
     - 9.44, 9.67, 9.83
     - 9.78
   * - low-CSPR, 4 dB, 40 km
     - 7.75
     - 7.88
     - 8.06
     - 8.27
     - 7.74, 7.99, 8.17
     - 8.21

No figure is more than 0.3 dB from the design plan's. The largest
differences are
-0.24 dB for ``V_MEM = 5`` on the 2-sps link at 6 dB CSPR and 40 km and
-0.19 dB for the FFE alone on the 2-sps link at 10 dB CSPR and 0 km, where
single links of the row spread by 0.18 dB.

The gain depends on where the kernel sits against the FFE's delay. On every
link of the four 40 km rows at 8 dB CSPR and below, the kernel gains most
with the decision delay two samples shorter than the FFE's own best, that
is with the kernel centre one symbol older than the taps' centre. This costs
the FFE alone at most 0.03 dB and adds 0.11 to 0.50 dB with
``V_MEM = 5``. On the 2-sps link at 6 dB CSPR and 40 km the four links
gained 0.28 to 0.97 dB at the FFE's delay, depending on which of two nearly
equal delays the FFE picked. In the hardware the taps set the delay and the
kernel sits on tap 12, so the gain at 40 km depends on the preload. A
kernel centre one symbol from tap 12, or a preload with the taps two places
toward tap 0, would recover it, and we have not studied either with the
LMS and the guard.

.. list-table:: Gain over the FFE alone for V_MEM = 3 / 5 / 7 (dB, ``make volterra-study``)
   :header-rows: 1

   * - Link
     - Rotated, centred
     - Rotated, no means
     - Not rotated, centred
     - Neither
   * - 2-sps, 10 dB, 0 km
     - 0.26 / 0.43 / 0.50
     - 0.14 / 0.31 / 0.41
     - 0.00 / 0.00 / 0.00
     - 0.00 / 0.00 / 0.00
   * - 2-sps, 10 dB, 40 km
     - 0.16 / 0.30 / 0.39
     - 0.11 / 0.23 / 0.32
     - 0.00 / 0.00 / -0.01
     - 0.00 / 0.00 / -0.01
   * - 2-sps, 8 dB, 0 km
     - 0.64 / 1.00 / 1.20
     - 0.41 / 0.78 / 1.02
     - 0.00 / -0.01 / -0.01
     - 0.00 / -0.01 / -0.01
   * - 2-sps, 8 dB, 40 km
     - 0.30 / 0.65 / 0.88
     - 0.25 / 0.54 / 0.76
     - 0.00 / 0.00 / -0.01
     - 0.00 / 0.00 / -0.01
   * - 2-sps, 6 dB, 40 km
     - 0.25 / 0.60 / 1.01
     - 0.21 / 0.50 / 0.87
     - 0.00 / 0.00 / 0.00
     - 0.00 / 0.00 / 0.00
   * - low-CSPR, 6 dB, 0 km
     - 0.79 / 0.95 / 1.14
     - 0.60 / 0.75 / 1.02
     - 0.00 / 0.00 / 0.00
     - 0.00 / 0.00 / 0.00
   * - low-CSPR, 6 dB, 40 km
     - 0.09 / 0.26 / 0.43
     - 0.09 / 0.23 / 0.39
     - 0.00 / 0.00 / 0.00
     - 0.00 / 0.00 / 0.00
   * - low-CSPR, 4 dB, 40 km
     - 0.14 / 0.32 / 0.52
     - 0.12 / 0.29 / 0.46
     - 0.00 / 0.00 / 0.00
     - 0.00 / 0.00 / 0.00

Without the rotation the kernel gains nothing on any link. The means help
the least-squares fit too, not only the step. Without them the fit must keep
the rotated mean of every term, a tone that the FFE cannot cancel, out of
the output, and it gains up to 0.23 dB less.

Fixed-point widths
~~~~~~~~~~~~~~~~~~

The fixed-point kernel of the study follows the arithmetic above, with
``MEAN_LAG = 3`` and zero means before the first counted block. Its input is
the float baseband rounded to signed 3.7, the taps of a joint
least-squares fit on that input are rounded to 6.6 as the FFE uses them, and
the kernel to 6.6. The FFE sums and ``K`` are exact and rounded once to the
soft symbol. The one difference is the sine and cosine, which the study
rounds from the exact values where the hardware interpolates its table. The
loss is the float kernel's gain on the float baseband minus the fixed-point
kernel's gain over the fixed-point FFE alone, on one link of each row
(60,000 test symbols).

.. list-table:: Fixed-point kernel, V_MEM = 5 (dB, ``make volterra-study``)
   :header-rows: 1

   * - Link
     - Float gain
     - Fixed-point gain
     - Loss
     - Largest ``|V|`` (LSB)
     - Largest ``|h|``
   * - 2-sps, 10 dB, 0 km
     - 0.39
     - 0.39
     - 0.003
     - 165
     - 3.49
   * - 2-sps, 10 dB, 40 km
     - 0.29
     - 0.29
     - 0.001
     - 204
     - 3.05
   * - 2-sps, 8 dB, 0 km
     - 1.15
     - 1.15
     - 0.002
     - 281
     - 1.92
   * - 2-sps, 8 dB, 40 km
     - 0.64
     - 0.64
     - 0.000
     - 223
     - 2.02
   * - 2-sps, 6 dB, 40 km
     - 0.58
     - 0.58
     - -0.001
     - 163
     - 1.00
   * - low-CSPR, 6 dB, 0 km
     - 0.96
     - 0.96
     - 0.003
     - 140
     - 2.72
   * - low-CSPR, 6 dB, 40 km
     - 0.27
     - 0.27
     - 0.001
     - 87
     - 1.80
   * - low-CSPR, 4 dB, 40 km
     - 0.35
     - 0.35
     - 0.002
     - 70
     - 1.87

The widths keep all but 0.003 dB of the float gain, against a budget of
0.1 dB. ``V`` never saturated and used at most 281 of its 511 LSB. The
centred terms saturated on the 2-sps 40 km links only, in 6·10^-6 and
3·10^-5 of the products. The coefficients stay below 3.5, a tenth of the
range of 6.6.

The alternatives on the 2-sps and low-CSPR links at 0 km show where the
margin lies:

.. list-table:: Loss with one change to the chosen widths (dB, ``make volterra-study``)
   :header-rows: 1

   * - Change
     - 2-sps, 8 dB, 0 km
     - low-CSPR, 6 dB, 0 km
   * - none
     - 0.002
     - 0.003
   * - centred term LSB 2^-8, 11 bits, or 2^-10, 13 bits
     - 0.002
     - 0.003
   * - coefficient LSB 2^-5 or 2^-7
     - 0.002 to 0.003
     - 0.002 to 0.003
   * - ``V`` LSB 2^-3 with ``C``, ``S`` at 1.0 = 1024
     - 0.018
     - 0.016
   * - ``V`` LSB 2^-4 with 1.0 = 512
     - 0.006
     - 0.007
   * - ``V`` LSB 2^-6 with 1.0 = 128
     - 0.001
     - 0.001
   * - mean shift 4 (16 blocks)
     - 0.015
     - 0.010
   * - mean shift 8 (256 blocks)
     - 0.001
     - 0.002
   * - means 1 or 8 blocks late
     - 0.002 to 0.003
     - 0.003 to 0.004

The single rounding of ``V`` costs the most, so ``V`` and the table share the
13 bits below the FFE sum's LSB as 5 and 8. The term and coefficient widths
could each lose a bit, and we kept them at the 12 bits of the FFE's
operands.

Stability
~~~~~~~~~

In decision-directed mode the mean loop of the taps and the kernel is
``θ ← θ - M·R·(θ_delayed - θ_opt)`` with ``R`` the correlation of the FFE
window per ``P`` and of the centred, rotated terms per ``P²``, including
their cross terms, and ``M`` the steps ``B·2^-k`` (``B = 2``) and
``Bv·2^-kv`` (``Bv = 1/2``). Every mode of ``M·R`` obeys the scalar recursion
of the LMS notes, which is stable below ``2·sin(π/(2(2D-1)))``, 0.0805 at
``D_LMS = 20``. We computed ``R`` on one link of each row with 60,000
symbols.

.. list-table:: Largest eigenvalues (``make volterra-study``)
   :header-rows: 1

   * - Link
     - Window per ``P``
     - Kernel per ``P²``
     - Kernel, smallest
     - Kernel without the means
   * - 2-sps, 10 dB, 0 km
     - 2.13
     - 3.86
     - 0.014
     - 8.64
   * - 2-sps, 10 dB, 40 km
     - 2.11
     - 3.76
     - 0.018
     - 9.38
   * - 2-sps, 8 dB, 0 km
     - 2.11
     - 3.70
     - 0.025
     - 9.47
   * - 2-sps, 8 dB, 40 km
     - 2.14
     - 4.12
     - 0.032
     - 10.06
   * - 2-sps, 6 dB, 40 km
     - 2.20
     - 4.47
     - 0.056
     - 10.08
   * - low-CSPR, 6 dB, 0 km
     - 2.66
     - 4.32
     - 0.007
     - 9.93
   * - low-CSPR, 6 dB, 40 km
     - 2.69
     - 4.48
     - 0.006
     - 10.28
   * - low-CSPR, 4 dB, 40 km
     - 2.68
     - 4.67
     - 0.007
     - 10.41

The means more than halve the kernel's largest eigenvalue. The window's
largest eigenvalue is 2.1 to 2.2 times ``P`` in the 2-sps build, as the LMS
notes assume, but 2.7 times ``P`` in the low-CSPR build, because the
interpolator's droop tilts the baseband spectrum (2.7 times the mean
density at -0.2 cycles per sample, 1.2 times at +0.16).

.. list-table:: Largest loop gain as a fraction of the bound at D_LMS = 20, worst link of each build (``make volterra-study``)
   :header-rows: 1

   * - ``kv``
     - Kernel alone, 2-sps / low-CSPR
     - With any ``k`` from 7 to 16
     - With ``k = 6``
   * - 6
     - 0.43 / 0.45
     - 0.53 / 0.53
     - 0.89 / 1.05
   * - 7
     - 0.22 / 0.23
     - 0.44 / 0.52
     - 0.86 / 1.05
   * - 8
     - 0.11 / 0.11
     - 0.43 / 0.52
     - 0.86 / 1.05
   * - 9
     - 0.054 / 0.057
     - 0.43 / 0.52
     - 0.86 / 1.05
   * - 10
     - 0.027 / 0.028
     - 0.43 / 0.52
     - 0.85 / 1.05
   * - 11 to 16
     - 0.014 / 0.014 to below 0.001
     - 0.43 / 0.52
     - 0.85 / 1.05

The linear taps alone reach 0.85 (2-sps) and 1.05 (low-CSPR) of the bound at
``k = 6``, 0.43 and 0.52 at ``k = 7``, and half as much for every step
above. The kernel is stable with a margin of at least 2.2 at every ``kv``,
and the cross terms add little. Every pair of steps is stable in the 2-sps
build, with ``D_LMS`` up to 22. In the low-CSPR build every pair with
``k >= 7`` is stable, but ``k = 6`` is not, whatever ``kv``, so the target
fails there. ``D_LMS = 19`` would put ``k = 6`` at 0.99 of the bound, so
the low-CSPR VOLTERRA build needs ``STEP_K`` limited to 7 or more, or a
smaller ``B`` for its linear taps. At the release's ``D_LMS = 17`` the same
eigenvalue puts ``k = 6`` at 0.88 of the bound, not 0.66.

The reset step is ``kv = 8``. The excess MSE from the kernel's gradient
noise is about ``Bv·2^-kv·tr(R_v)/(2·ERR_SYMBOLS)``, with the trace of the
kernel block at most 22.5, and at ``kv = 8`` that is 0.2 % at 140 lanes and
2.2 % at 14 lanes, close to the 2.4 % of the taps at ``k = 10`` and 14
lanes. Its largest mode is at 0.11 of the bound. The kernel's smallest
eigenvalues are small, so it takes much longer than the taps to settle. In
the mean loop from the least-squares FFE alone with the kernel at zero and
``k = 10``, the kernel reached this share of its gain in 30,000 symbols:

.. list-table:: Share of the kernel's gain after 30,000 symbols, 140 lanes (``make volterra-study``)
   :header-rows: 1

   * - ``kv``
     - Range over the links
     - Symbols to 90 %, range
     - Excess MSE, 140 / 14 lanes
   * - 6
     - 0.73 to 0.85
     - 66,000 to 165,000
     - 0.9 % / 8.8 %
   * - 7
     - 0.60 to 0.80
     - 126,000 to 236,000
     - 0.4 % / 4.4 %
   * - 8
     - 0.41 to 0.74
     - 165,000 to 460,000
     - 0.2 % / 2.2 %
   * - 9
     - 0.26 to 0.63
     - 235,000 to 900,000
     - 0.1 % / 1.1 %
   * - 10
     - 0.15 to 0.47
     - 358,000 to over 1.4 million
     - 0.05 % / 0.5 %

The share is of a gain of 0.24 to 1.04 dB, so at ``kv = 8`` the MSE at
30,000 symbols is at most 0.31 dB above the steady state with the kernel
once the taps have converged. A kernel preloaded by firmware starts at its steady state.
