FFE and tap bank
================

The feed-forward equalizer takes one block of ``LANES`` baseband samples per
clock at two samples per symbol and produces ``SYMBOLS = LANES/2`` soft
symbols per clock. It is built from ``SYMBOLS`` one-symbol slices
(``bqk_ffe_symbol``) that share one input register, one pre-add stage and one
history. The 25 complex taps and the window phase ``p`` come from the tap bank
(``bqk_tap_bank``), which holds two banks, takes firmware writes, LMS updates
and guard shifts, and keeps the snapshot.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Format
     - Value of one LSB
   * - baseband sample ``x = a + jb``
     - 10 + 10
     - signed 3.7
     - 2^-7
   * - tap accumulator (I and Q)
     - 28 + 28 (``TAP_ACC_W``)
     - signed 6.22
     - 2^-22
   * - tap used by the FFE ``w = c + jd``
     - 12 + 12 (``TAP_W``)
     - signed 6.6
     - 2^-6
   * - tap through APB and snapshot
     - 16 + 16 (``TAP_REG_W``)
     - signed 6.10
     - 2^-10
   * - soft symbol ``y``
     - 12 + 12 (``SOFT_W``)
     - signed 5.7
     - 2^-7

A tap is a plain gain: a single tap of value 1.0 (64 in FFE units) copies a
sample to the output in the same real units, because the sample and the soft
symbol both have 7 fraction bits. Constellation points sit at odd integer
coordinates, so 16-QAM has an RMS of sqrt(10) (405 LSB). At 10 dB CSPR the
baseband signal RMS is about 0.30 (38 LSB), so the equalizer needs a gain of
about 10.5 for 16-QAM and 21.5 for 64-QAM. The tap range of ±32 covers both
with margin, and a dispersion-compensating tap vector at 40 km spreads that
gain over roughly nine taps of magnitude 2 to 5, which the 2^-6 step resolves
finely.

The FFE uses the 12 most significant bits of each accumulator (``c =
acc_i >> 16``, ``d = acc_q >> 16``, arithmetic shift, no rounding). We do not
round here because the LMS error already sees the tap that is used, so the
truncation bias is trained out.

APB and snapshot tap format
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``TAP_WDATA`` and ``SNAP_DATA`` carry the 16 most significant bits of each
accumulator, I in [15:0] and Q in [31:16], as signed 6.10 (one LSB is
2^-10, 1.0 is 0x0400). A write loads ``acc = wdata16 · 2^12``, that is the
16-bit value in the top bits and zero below. For index 25, bit 0 is ``p``
and the other bits are ignored on a write and read as zero.

Reset value
~~~~~~~~~~~

After ``i_rst_n`` both banks hold a centre spike at tap 12 and ``p = 0``:

.. list-table::
   :header-rows: 1

   * - Tap
     - Accumulator I
     - Accumulator Q
     - APB value
     - FFE tap ``c``
   * - 12
     - 44,040,192 (0x2A00000, 10.5)
     - 0
     - 0x00002A00
     - 672
   * - every other
     - 0
     - 0
     - 0
     - 0

A gain of 10.5 maps a 10 dB CSPR signal of RMS 0.30 onto the 16-QAM grid with
unit average symbol energy in constellation units (RMS sqrt(10)).

Equalizer arithmetic
--------------------

Samples are numbered within the current block as ``n = 0..LANES-1``, lane 0
first. Negative ``n`` reaches into earlier blocks, ``x[-1]`` being the last
lane of the previous block. Symbol ``j`` (``0..SYMBOLS-1``) of the block is

.. math::

   y_j = \sum_{t=0}^{24} w_t \, x[2j + p + K - t], \qquad K = 0

so the window of symbol ``j`` is ``n = 2j + p - 24 .. 2j + p``. The window
reaches ``24 - p`` samples into earlier blocks. The FFE keeps the 24 newest
samples before the current block, which come from ``HIST = ceil(24/LANES)``
earlier blocks (1 at 140 lanes, 2 at 14 lanes).
With the centre spike, ``y_j`` follows ``x[2j + p - 12]``.

Each complex product uses three real multiplies. With ``w = c + jd`` and
``x = a + jb``:

.. list-table::
   :header-rows: 1

   * - Term
     - Operands
     - Width
   * - sample pre-add ``s = a + b``, once per sample
     - 10 + 10 bits
     - 11 bits
   * - tap pre-adds ``e = d - c`` and ``f = c + d``, once per tap
     - 12 + 12 bits
     - 13 bits
   * - ``P1_t = c_t · s[n]``
     - 12 × 11
     - 23 bits
   * - ``P2_t = e_t · a[n]``
     - 13 × 10
     - 23 bits
   * - ``P3_t = f_t · b[n]``
     - 13 × 10
     - 23 bits
   * - ``S1 = ΣP1``, ``S2 = ΣP2``, ``S3 = ΣP3`` over 25 taps
     - 25 terms
     - 28 bits
   * - ``RE = S1 - S3``, ``IM = S1 + S2``
     -
     - 29 bits

Here ``n = 2j + p - t``. ``RE`` and ``IM`` equal the exact sums
``Σ (c·a - d·b)`` and ``Σ (c·b + d·a)`` of the complex products, because
``c(a+b) - (c+d)b = ca - db`` and ``c(a+b) + (d-c)a = cb + da``. No bit is
dropped before the single rounding, so a model can use either form. Every
product and sum above is exact in its width, and the value of ``RE`` and
``IM`` always fits 27 bits.

The output rounds once and saturates, with ``>>`` an arithmetic shift:

.. code-block:: text

   y_i = sat12((RE + 32) >> 6)
   y_q = sat12((IM + 32) >> 6)
   sat12(v) = min(max(v, -2048), 2047)

The LSB of ``RE`` is 2^-13 (2^-7 times 2^-6), and the shift by 6 brings it
to the 2^-7 of the soft symbol.

Pipeline and latency
--------------------

The FFE has a latency of 7 cycles. The block at the FFE input in cycle
``c`` appears on ``o_y_i``, ``o_y_q`` with its flags in cycle ``c + 7``.

.. list-table::
   :header-rows: 1

   * - Register stage
     - Loaded at the end of cycle
     - Contents
   * - input
     - ``c``
     - ``a``, ``b``, valid, apply
   * - pre-add and history
     - ``c + 1``
     - ``a``, ``b``, ``s`` of the block, and of the 24 newest samples
       before it
   * - products
     - ``c + 2``
     - 75 products per symbol, with the taps and ``p`` on the tap bank
       outputs in cycle ``c + 2``
   * - tree 1
     - ``c + 3``
     - 7 partial sums per product sum
   * - tree 2
     - ``c + 4``
     - 2 partial sums per product sum
   * - sums
     - ``c + 5``
     - ``S1 + 32``, ``S2``, ``S3``
   * - output
     - ``c + 6``
     - ``y``, valid, apply, swap, slip, ``p``

The apply tag moves with the block. ``o_p`` is the ``p`` that the block used.

Output valid
~~~~~~~~~~~~

``o_valid`` for the block at the input in cycle ``c`` is high when
``i_valid`` was high in every cycle from ``c - HIST`` to ``c``, and
``i_soft_rst`` was low in every cycle from ``c - HIST`` to ``c + 6``.
``i_rst_n`` clears every valid bit. The data of a block with ``o_valid`` low
is not defined.

Swap and slip flags
~~~~~~~~~~~~~~~~~~~

``o_swap`` marks the first block equalized after a bank swap, and ``o_slip``
the first block equalized with taps that a guard shift moved across a symbol
(``p`` wrapped). Both are raised only with ``o_valid``. When the first block
after the event has ``o_valid`` low, the flag is carried to the next block
with ``o_valid`` high. The carried flags are cleared by ``i_rst_n`` only, so
the first valid block after a soft reset can carry a flag from a swap
during the soft reset or from a shift made just before it.

Tap bank
--------

Each bank holds 25 complex accumulators and its own ``p``. One bank is
active, and the FFE and the LMS engine use it. Everything that changes the
bank state in cycle ``c`` is used by the FFE from the block at the FFE input
in cycle ``c`` on. This one rule covers updates, guard shifts, swaps and
firmware writes.

Events in one cycle
~~~~~~~~~~~~~~~~~~~

The tap bank handles the events of a cycle in this order:

1. A swap happens when ``i_apply`` is high and ``i_cfg.bank_sel`` differs
   from the active bank. The other bank becomes active with the taps and
   ``p`` it holds. A shift and an update in the same cycle are discarded,
   because they were computed for the old bank.
2. A guard shift (``i_shift_valid``) without a swap moves the active bank:
   ``w'_t = w_{t+s}`` with zero fill, and ``p' = p - s``. A ``p'`` of -1
   becomes 1 and a ``p'`` of 2 becomes 0, and that wrap is a slip. With
   ``s = +1`` and ``p = 0`` one symbol is skipped, and with ``s = -1`` and
   ``p = 1`` one symbol is repeated. An update in the same cycle is
   discarded.
3. An update (``i_upd_valid``) without a swap or a shift is applied when
   ``i_upd_bank`` equals the active bank and discarded otherwise. Each of
   the 50 accumulators becomes ``sat28(acc + delta)``, with ``sat28``
   clamping to ``-2^27 .. 2^27 - 1``. ``o_tap_sat`` is high in cycle ``c + 1``
   when any of the 50 exact sums of an applied update was outside that range.
4. A firmware write (``i_tap_wr``) loads the bank ``i_tap_bank`` when it is
   not the bank that was active at the start of the cycle, and is ignored
   otherwise. The registers never write during an apply, so a write cannot
   meet a swap. Index 0 to 24 loads a tap, 25 loads ``p``, and 26 to 31 are
   ignored.

In a cycle with ``i_soft_rst`` high the tap bank ignores ``i_shift_valid``
and ``i_upd_valid``, so no shift, update, slip or ``o_tap_sat`` comes from
that cycle. Swaps and firmware writes act as in any other cycle.

The tap bank cannot tell a gradient that was computed from blocks equalized
before a swap or shift. The LMS engine must discard those itself, using
``o_swap`` and its own shift decisions.

Timing to the FFE
~~~~~~~~~~~~~~~~~

Let ``T(c)`` be the active bank after the events of cycle ``c``. The tap bank
registers the taps twice, so ``o_tap_i``, ``o_tap_q``, ``o_tap_sum``,
``o_tap_diff`` and ``o_tap_p`` show ``T(c)`` in cycle ``c + 2``, together with
``o_tap_swap`` and ``o_tap_slip`` for the events of cycle ``c``. The FFE
multiplies the block that was at its input in cycle ``c`` in cycle ``c + 2``,
so:

* an update, shift or swap in cycle ``c`` is first used by the block at the
  FFE input in cycle ``c``, and that block leaves the FFE in cycle
  ``c + 7``;
* the LMS engine can count ``D_LMS`` from this rule.

``o_acc_i``, ``o_acc_q`` and ``o_active_bank`` show the active bank
registers in cycle ``c``, that is ``T(c - 1)`` at full width, for the LMS
leakage and the guard.

Snapshot
~~~~~~~~

``i_snap_req`` is a level. When it is high in cycle ``c`` and the snapshot is
armed, the tap bank copies ``T(c)`` (the 16 most significant bits of each
active accumulator and ``p``) at the end of cycle ``c + 1``, and
``o_snap_done`` is high for one cycle in cycle ``c + 2``. The snapshot is
armed again in the cycle after ``i_snap_req`` is seen low. A swap or shift in
cycle ``c`` is therefore in the snapshot. ``o_snap_data`` is combinational
from ``i_snap_index`` and reads zero for indices 26 to 31 and after
``i_rst_n``.

Resets
~~~~~~

``i_rst_n`` resets both banks to the centre spike with ``p = 0``, makes bank 0
active, clears the snapshot, the flags and every valid bit. ``i_soft_rst``
clears the FFE valid bits. In the tap bank it resets no state: both banks,
``p``, the active bank and the snapshot are kept, and only the shifts and
updates of its cycles are refused (see Events in one cycle). An update or
shift that the LMS engine presents in the first cycle of a soft reset is
therefore dropped.

Size and timing
---------------

Synthesis of the units alone at the slow ASAP7 corner with a 2,500 ps clock
gave these pre-layout estimates. They come from the first revision of the
units, before the tap bank gained its soft-reset rules, and the table has
not been updated. The 140-lane FFE is synthesized as part of the whole top
by ``make synth``.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Registers
     - Estimated slack
   * - ``bqk_ffe_symbol``
     - 25,784
     - 2,514
     - 5 ps
   * - ``bqk_ffe``, 14 lanes
     - 156,806
     - 19,089
     - 2 ps
   * - ``bqk_tap_bank``
     - 19,758
     - 4,838
     - 4 ps

The latest path of the 14-lane FFE runs from ``i_tap_p`` through the window
select into a product register. ``i_tap_p`` drives the select of every
multiplier operand (75 per symbol), so at 140 lanes it may need copies.

Ports
-----

``bqk_ffe`` has the parameter ``LANES`` (a multiple of 14).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``, ``i_rst_n``, ``i_soft_rst``
     - in
     - 1
     - clock, reset, soft reset
   * - ``i_valid``, ``i_apply``
     - in
     - 1
     - block valid and apply tag
   * - ``i_x_i``, ``i_x_q``
     - in
     - ``[LANES-1:0][9:0]``
     - baseband samples, signed 3.7
   * - ``i_tap_i``
     - in
     - ``[24:0][11:0]``
     - ``c`` of each tap
   * - ``i_tap_sum``, ``i_tap_diff``
     - in
     - ``[24:0][12:0]``
     - ``c + d`` and ``d - c``
   * - ``i_tap_p``, ``i_tap_swap``, ``i_tap_slip``
     - in
     - 1
     - window phase and events from the tap bank
   * - ``o_valid``, ``o_apply``
     - out
     - 1
     - block valid and apply tag
   * - ``o_y_i``, ``o_y_q``
     - out
     - ``[SYMBOLS-1:0][11:0]``
     - soft symbols, signed 5.7
   * - ``o_swap``, ``o_slip``, ``o_p``
     - out
     - 1
     - first block after a swap, slip block, ``p`` used

``bqk_tap_bank`` has no parameter.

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
   * - ``i_apply``, ``i_cfg``
     - in
     - 1, ``ffe_cfg_t``
     - apply tag at the FFE input and pending settings
   * - ``i_tap_wr``, ``i_tap_bank``
     - in
     - 1
     - firmware write strobe and bank
   * - ``i_tap_index``
     - in
     - 5
     - 0 to 24 a tap, 25 ``p``
   * - ``i_tap_wdata``
     - in
     - 32
     - I in [15:0], Q in [31:16], ``p`` in [0]
   * - ``i_upd_valid``, ``i_upd_bank``
     - in
     - 1
     - update strobe and the bank the gradient was computed for
   * - ``i_upd_delta_i``, ``i_upd_delta_q``
     - in
     - ``[24:0][27:0]``
     - signed increment in accumulator LSBs
   * - ``i_shift_valid``, ``i_shift_dir``
     - in
     - 1
     - guard shift, direction 0 for ``s = +1`` and 1 for ``s = -1``
   * - ``i_snap_req``
     - in
     - 1
     - snapshot request, level
   * - ``i_snap_index``
     - in
     - 5
     - snapshot read index
   * - ``o_snap_data``
     - out
     - 32
     - snapshot entry in the APB format
   * - ``o_snap_done``
     - out
     - 1
     - snapshot taken, one cycle
   * - ``o_active_bank``
     - out
     - 1
     - active bank
   * - ``o_tap_sat``
     - out
     - 1
     - an update saturated, one cycle
   * - ``o_acc_i``, ``o_acc_q``
     - out
     - ``[24:0][27:0]``
     - active accumulators
   * - ``o_tap_i``, ``o_tap_q``
     - out
     - ``[24:0][11:0]``
     - ``c`` and ``d``
   * - ``o_tap_sum``, ``o_tap_diff``
     - out
     - ``[24:0][12:0]``
     - ``c + d`` and ``d - c``
   * - ``o_tap_p``, ``o_tap_swap``, ``o_tap_slip``
     - out
     - 1
     - window phase, swap and slip of the taps shown
