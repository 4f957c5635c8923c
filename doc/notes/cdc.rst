Dispersion compensation
=======================

The dispersion compensator (``CDC = 1``) is an overlap-save filter with one
FFT of ``CDC_N`` points per block: a forward FFT, one complex coefficient
per bin, and an inverse FFT. The forward and the inverse transform are two
instances of one module, ``bqk_fft``. This note specifies that module. The
window, the output selection and the coefficient banks are added to this
note with ``bqk_cdc`` and ``bqk_cdc_bank``.

FFT
---

``bqk_fft`` computes one transform of ``N`` complex points in every clock
cycle. It is a fully parallel radix-2² decimation-in-frequency pipeline, so
every stage holds all ``N`` points, the reordering between stages is wiring,
and the bit-reversed result is put back in natural order by wiring at the
output. The inverse transform is the forward transform with I and Q swapped
at the input and at the output, and its ``1/N`` is a shift that the caller
applies when it rounds the result.

Butterfly sums are exact. Each point is rounded once per twiddle stage, and
nowhere else. The twiddle factors are constants, recoded at elaboration into
offset radix-4 digits like the Hilbert constants (the reference thesis on
residue number system FIR filters, Chapter 4, section Offset Radix 4), so
each twiddle product is one carry-save tree and one carry-propagate add.
Twiddles of 1, -1 and -j need no product, and the factors ``(±1 ± j)/√2``
form the sum or difference of I and Q first and multiply it by the single
constant ``K = 2896``.

Parameters
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Description
   * - ``N``
     - 32, 64, 256 (any power of two from 8)
     - transform size, ``CDC_N``
   * - ``IN_W``
     - 2 to 32
     - input width of I and Q
   * - ``GUARD``
     - 0 to 8
     - zero fraction bits appended to every input sample
   * - ``SHIFT``
     - 0, 1 or 2
     - extra right shift of every twiddle stage's rounding
   * - ``INVERSE``
     - 0 or 1
     - 1 swaps I and Q at the input and the output

The compensator uses two settings:

.. list-table::
   :header-rows: 1

   * - Instance
     - ``IN_W``
     - ``GUARD``
     - ``SHIFT``
     - ``INVERSE``
   * - forward
     - 10 (baseband field, signed 3.7)
     - 2
     - 0
     - 0
   * - inverse
     - ``OUT_W`` of the forward instance
     - 0
     - 2
     - 1

``OUT_W`` is derived from the other parameters (see Widths below) and is
returned by ``bqk_cdc_pkg::fft_out_width(N, IN_W, GUARD, SHIFT)``.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low, clears the valid bits
   * - ``i_valid``
     - in
     - 1
     - the vector on ``i_i`` and ``i_q`` is valid
   * - ``i_i``, ``i_q``
     - in
     - ``N·IN_W``
     - I and Q of points 0 to ``N-1``, signed, element ``n`` is point ``n``
   * - ``o_valid``
     - out
     - 1
     - the vector on ``o_i`` and ``o_q`` is valid
   * - ``o_i``, ``o_q``
     - out
     - ``N·OUT_W``
     - I and Q of bins 0 to ``N-1``, signed, element ``k`` is bin ``k``

Both orders are natural. For the forward transform element ``n`` of the
input is time sample ``n`` of the window (0 is the oldest) and element ``k``
of the output is bin ``k`` at frequency ``k·fs/N``, so bins ``N/2`` to
``N-1`` are the negative frequencies ``(k - N)·fs/N``. The inverse instance
takes bins in the same order and returns time samples in the same order.

The first adders take ``i_i`` and ``i_q`` directly, so the input must come
from a register (the compensator's window register). ``o_i`` and ``o_q``
come from registers. There is no other interface: the unit has no settings,
no apply tag and no soft reset. The compensator holds the soft reset in its
own valid bits.

Transform
~~~~~~~~~

Let ``m = log2 N`` and ``F = 12`` (twiddle fraction bits). With ``INVERSE =
1`` the input point ``n`` is taken as ``x[n] = i_q[n] + j·i_i[n]``, and
otherwise as ``x[n] = i_i[n] + j·i_q[n]``. Every point is first multiplied
by ``2^GUARD``. All values below are integers, and every operation on the
real and imaginary parts is exact, except the rounding in the twiddle stage.

The transform runs ``P = floor(m/2)`` radix-2² pairs, on block sizes ``L =
N, N/4, N/16, ...`` down to 4 (``m`` even) or 8 (``m`` odd), and then, when
``m`` is odd, one radix-2 stage on blocks of 2. The array ``x`` is updated
in place. Within a pair of block size ``L``, for every block base ``b``
(a multiple of ``L``) and every ``n3`` from 0 to ``L/4 - 1``, with
``x0 .. x3`` the points at ``b + n3 + c·L/4`` for ``c = 0 .. 3``:

.. code-block:: text

   u0 = x0 + x2            u1 = x1 + x3
   u2 = x0 - x2            u3 = -j·(x1 - x3)
   x[b + n3]           = u0 + u1
   x[b + n3 + L/4]     = u0 - u1
   x[b + n3 + L/2]     = u2 + u3
   x[b + n3 + 3L/4]    = u2 - u3

where ``-j·(p + jq) = q - jp``. Then, if ``L > 4``, the twiddle stage
multiplies every point of the block. The point at offset ``i = c·L/4 + n3``
in its block (quarter ``c``) gets the exponent

.. code-block:: text

   e = n3 · r(c),    r(0) = 0, r(1) = 2, r(2) = 1, r(3) = 3

and with ``x = a + jb`` the stage computes

.. code-block:: text

   C_r = rnd( 2^F · cos(2π e / L))
   C_i = rnd(-2^F · sin(2π e / L))
   a'  = (C_r·a - C_i·b + 2^(F + SHIFT - 1)) >> (F + SHIFT)
   b'  = (C_i·a + C_r·b + 2^(F + SHIFT - 1)) >> (F + SHIFT)

``>>`` is an arithmetic shift (floor), so each part is rounded half up once,
and ``rnd`` rounds to the nearest integer. No constant lies within 0.01 of a
tie, so the tie rule never matters (the RTL rounds half away from zero).
Where ``e`` is a multiple of ``L/8`` the constants are exact: ``2^F``, 0 or
``-2^F`` at multiples of ``L/4``, and ``±K`` with ``K = 2896`` at the odd
multiples of ``L/8``. The formula holds for these points too. At ``e = 0``
with ``SHIFT = 0`` the point is unchanged. Examples for ``L = 256``:

.. list-table::
   :header-rows: 1

   * - ``e``
     - ``C_r``
     - ``C_i``
   * - 1
     - 4095
     - -101
   * - 2
     - 4091
     - -201
   * - 3
     - 4085
     - -301
   * - 32
     - 2896
     - -2896
   * - 64
     - 0
     - -4096

The exponent never reaches ``3L/4``, so ``e`` runs from 0 to ``3L/4 - 3``.

The radix-2 stage (``m`` odd) replaces every pair of points ``x[2t]``,
``x[2t + 1]`` by their sum and difference, with no twiddle.

At the end, element ``k`` of the result is the point at position
``rev_m(k)``, the ``m``-bit reversal of ``k``. With ``INVERSE = 0`` the
outputs are ``o_i[k] = Re`` and ``o_q[k] = Im`` of that point, and with
``INVERSE = 1`` they are ``o_i[k] = Im`` and ``o_q[k] = Re``.

Scale
~~~~~

The number of twiddle stages is ``T = ceil(m/2) - 1`` (3 at ``N = 256``, 2
at 64 and 32). Apart from the rounding errors,

.. code-block:: text

   forward:  o[k] = 2^(GUARD - T·SHIFT) · Σ_n x[n] e^(-j2πnk/N)
   inverse:  o[n] = 2^(GUARD - T·SHIFT) · Σ_k X[k] e^(+j2πnk/N)

where ``o = o_i + j·o_q``, ``x = i_i + j·i_q`` and ``X = i_i + j·i_q``. The
inverse's ``1/N`` is therefore a right shift by ``m + GUARD - T·SHIFT`` bits
that the caller applies. With the two instances above the forward output
has the weight of the 3.7 input times 4, and a unit coefficient bank gives
an inverse output of ``N·4/2^(2T)`` times the input, so the compensator
rounds it by a shift of ``m + 2 - 2T`` bits (4 at ``N = 256`` and 64, 3 at
32) back to the 3.7 field.

Widths
~~~~~~

No operation can overflow, so no value saturates or wraps inside the unit.
The width of each step comes from two bounds that hold for every input: a
component bound (a butterfly doubles it, a twiddle stage multiplies it by at
most ``√2`` before the shift) and a modulus bound (a butterfly doubles the
modulus, a twiddle keeps it within ``1 + 2^-F``). Starting from ``W = IN_W +
GUARD`` and ``M = √2 · 2^(W-1)``, for every step in order:

.. code-block:: text

   butterfly layer:  M = 2M
                     W = min(W + 1, floor(log2 M) + 2)
   twiddle stage:    M = M · (1 + 2^-F) / 2^SHIFT + 1
                     W = min(W + 1 - SHIFT, floor(log2 M) + 2)

A pair has two butterfly layers, then its twiddle stage if ``L > 4``. The
last ``W`` is ``OUT_W``.

.. list-table::
   :header-rows: 1

   * - ``N``
     - Forward widths, step by step
     - Forward ``OUT_W``
     - Inverse widths, step by step
     - Inverse ``OUT_W``
   * - 32
     - 12, 13 14 15, 16 17 17, 18
     - 18
     - 18, 19 20 19, 20 21 19, 20
     - 20
   * - 64
     - 12, 13 14 15, 16 17 17, 18 19
     - 19
     - 19, 20 21 20, 21 22 20, 21 22
     - 22
   * - 256
     - 12, 13 14 15, 16 17 17, 18 19 19, 20 21
     - 21
     - 21, 22 23 22, 23 24 22, 23 24 22, 23 24
     - 24

The first entry is the input with its guard bits. Each group is one pair,
or the radix-2 stage at the end when ``m`` is odd.

Accuracy
~~~~~~~~

The budget is that a bank of unit coefficients (forward FFT, ``H = 1``,
inverse FFT, through the signed 3.7 field format at the input and the
output) costs at most 0.05 dB of output SNR at 20 dB SNR. The script
``dv/model/fft_budget.py`` runs a fixed-point sketch of the transform above
through that chain. It assumes that the coefficient product is rounded to
the forward output's format, which is exact for ``H = 1``. The signal is
complex Gaussian noise of power 1/11 (the baseband field at 10 dB CSPR)
with white noise 20 dB below it, quantized to 3.7, in 1,000 vectors per
size.

.. list-table::
   :header-rows: 1

   * - ``N``
     - SNR loss (dB)
     - Samples returned exactly
     - Error before the output rounding (LSB rms)
   * - 32
     - 0.0000
     - 100 %
     - 0.029
   * - 64
     - 0.0000
     - 100 %
     - 0.040
   * - 256
     - 0.0000
     - 100 %
     - 0.046

The error of the transform pair stays below half an LSB of the 3.7 output,
so the output rounding puts every sample back on its input value and a unit
bank is lossless. Rails, a full-scale tone and full-scale random vectors
also come back exactly. For a bank that is not the identity the output
rounding adds its own 1/12 LSB², and the transform pair adds about
0.002 LSB² to it, which is what the two guard bits buy. Without them
(``GUARD = 0``) about 5 % of the samples at ``N = 256`` come back off by
one LSB, and the unit bank costs 0.01 to 0.02 dB. ``F`` matters less, as 10
and 12 twiddle fraction bits give the same loss. We keep 12 because the
constants' gain error then stays below the rounding noise for full-scale
signals.

``SHIFT = 0`` in the forward instance keeps the full growth of the
transform, so its rounding works on the largest signal. ``SHIFT = 2`` in
the inverse instance removes that growth again stage by stage, which keeps
the inverse widths within 24 bits at ``N = 256``.

Pipeline and latency
~~~~~~~~~~~~~~~~~~~~

Every pair takes one cycle for its two butterfly layers (two
carry-propagate adds in series, the ``-j`` is a swap and a choice of add or
subtract) and, when it has a twiddle stage, two more. The first registers
the operands of the twiddle product, and for the ``(±1 ± j)/√2`` points it
forms the sum or difference of I and Q on the way. The second holds the
carry-save tree, the final add and the rounding. Points with a trivial
twiddle pass the same two registers, so every point of a stage has the same
latency. The radix-2 stage takes one cycle.

.. list-table::
   :header-rows: 1

   * - ``N``
     - Latency (cycles)
   * - 32
     - 7
   * - 64
     - 7
   * - 256
     - 10

In general the latency is ``3T + 1`` cycles, returned by
``bqk_cdc_pkg::fft_latency(N)``. With the vector on ``i_i`` and ``i_q`` in
cycle ``c``, the result is on ``o_i`` and ``o_q`` in cycle ``c + 3T + 1``,
and

.. code-block:: text

   o_valid(c + 3T + 1) = i_valid(c) AND i_rst_n in every cycle from c to c + 3T

``o_i`` and ``o_q`` are unspecified while ``o_valid`` is low. The datapath
registers are not reset.

Twiddle products
~~~~~~~~~~~~~~~~

A general twiddle product is two trees, one for each part. The tree for
``a'`` takes the digits of ``C_r`` applied to ``a`` and the digits of
``-C_i`` applied to ``b``, and the tree for ``b'`` the digits of ``C_i`` on
``a`` and of ``C_r`` on ``b``. The digits are found as for the Hilbert
constants: a digit ``d`` at position ``k`` selects the operand at bit
``2k`` (``d = 1``), its inverse at bit ``2k`` (``d = -1``) or its inverse
at bit ``2k + 1`` (``d = -2``), and every inverse brings a carry-in at its
lowest bit. The carry-ins and the rounding constant ``2^(F + SHIFT - 1)``
are one constant row of the tree. A constant of 12 fraction bits has at
most 7 nonzero digits, so a tree has at most 15 rows and six 3:2 levels.
The factors ``(±1 ± j)/√2`` take the 5 nonzero digits of ``K`` on the
registered ``±a ± b``. A trivial twiddle leaves one row of the operand or
its inverse beside the constant row, so the final add is the rounding.
Every tree is exact modulo its accumulator width, ``IN_W + F + 2`` bits
for an operand of ``IN_W`` bits, before the shift.
