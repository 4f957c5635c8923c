Hilbert FIR
===========

The Hilbert FIR turns the log amplitude into the Kramers-Kronig phase. Each
output lane is a 63-tap antisymmetric direct-form filter over its own window
of input samples, so no carry chain runs across the lanes. The window is
centred on a block that is ``B = ceil(31/LANES)`` blocks older than the newest
block, and the state carried from cycle to cycle is the history before that
block plus the lookahead that has arrived after it. In this note ``LANES``
is the unit's own lane count, which the top sets to ``RLANES``.

Only the 16 odd offsets carry a tap. Per lane we form the 16 differences
``x[n-m] - x[n+m]`` first. Each constant is recoded into offset radix-4 digits
{-2, -1, 0, 1}, following the reference thesis on residue number system FIR
filters (Chapter 4, section Offset Radix 4), so that every nonzero digit adds
the difference or twice it, shifted by two bits per digit position and
inverted with a carry-in where the digit is negative. All partial products of
a lane go into one carry-save tree, followed by one carry-propagate adder and
one rounding. The constants carry the factor 1/(2π), so the output is in
turns, and dropping the integer bits after the rounding is the phase wrap.

Ports
-----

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
     - synchronous reset, active low
   * - ``i_soft_rst``
     - in
     - 1
     - datapath soft reset, clears the valid bits
   * - ``i_valid``
     - in
     - 1
     - the block on ``i_log`` is valid
   * - ``i_apply``
     - in
     - 1
     - apply tag of the block slot, passed through
   * - ``i_log``
     - in
     - ``LANES·12``
     - log amplitude per lane, signed 3.9, ``0.5 ln(I/IREF)``
   * - ``o_valid``
     - out
     - 1
     - the block on ``o_phase`` is valid
   * - ``o_apply``
     - out
     - 1
     - apply tag, aligned with ``o_phase``
   * - ``o_phase``
     - out
     - ``LANES·12``
     - phase per lane, unsigned fraction of a turn, wraps

The unit has no settings, so the apply tag only travels with its block slot.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Value
   * - input sample ``x``
     - 12-bit signed, 9 fraction bits
     - ``x / 2^9`` log units
   * - difference ``D_m = x[n-m] - x[n+m]``
     - 13-bit signed
     - exact
   * - constant ``C_m``
     - 10-bit signed integer (all positive)
     - ``C_m / 2^12`` turns per log unit
   * - accumulator ``A``
     - 27-bit two's complement
     - ``A / 2^21`` turns
   * - output ``o_phase``
     - 12-bit unsigned
     - ``o_phase / 2^12`` turns, modulo one turn

Constants
---------

Tap ``h[+m] = C_m`` multiplies ``x[n-m]`` and ``h[-m] = -C_m`` multiplies
``x[n+m]``, for odd ``m`` from 1 to 31. Every even offset, the centre included,
is zero.

.. list-table::
   :header-rows: 1

   * - ``m``
     - ``C_m``
     - Digits ``d_0 .. d_5``
   * - 1
     - 415
     - -1, 0, -2, -1, -2, 1
   * - 3
     - 138
     - -2, -1, 1, -2, 1
   * - 5
     - 83
     - -1, 1, 1, 1
   * - 7
     - 59
     - -1, -1, 0, 1
   * - 9
     - 46
     - -2, 0, -1, 1
   * - 11
     - 37
     - 1, 1, -2, 1
   * - 13
     - 32
     - 0, 0, -2, 1
   * - 15
     - 27
     - -1, -1, -2, 1
   * - 17
     - 24
     - 0, -2, -2, 1
   * - 19
     - 21
     - 1, 1, 1
   * - 21
     - 19
     - -1, 1, 1
   * - 23
     - 17
     - 1, 0, 1
   * - 25
     - 16
     - 0, 0, 1
   * - 27
     - 15
     - -1, 0, 1
   * - 29
     - 14
     - -2, 0, 1
   * - 31
     - 13
     - 1, -1, 1

The constants give 49 nonzero digits, which is the number of partial products
per lane.

Design of the constants
~~~~~~~~~~~~~~~~~~~~~~~

The script ``dv/model/hilbert_design.py`` designs the constants and prints
them with the figures below. We fit the ideal response ``-j sgn(w)`` by least
squares over the band from ``f_e`` to ``0.5 - f_e`` cycles per sample, with
only the odd offsets free. A type-III filter has zeros at DC and at the
Nyquist frequency, and the log amplitude of a Kramers-Kronig signal at 2
samples per symbol has energy at both ends, so we choose ``f_e`` by the field
error. The script sweeps ``f_e`` over a grid and keeps the value with the
smallest field error against the ideal transform (``scipy.signal.hilbert``)
on a simulated link (16-QAM, roll-off 0.1, CSPR 10 dB, no noise, 65,536
samples, from the project's stimulus model). The best edge is
``f_e = 0.002``. The script also prints equiripple designs over the same
bands. Their best edge is 0.015, where they reach -23.5 dB, 0.7 dB worse than
the least-squares design. The float
constants are multiplied by ``2^12 / (2π)`` and rounded to the nearest
integer.

The field error is the mean-square difference of the reconstructed fields
``exp(L + jφ)`` relative to the signal power (field minus its mean).

.. list-table::
   :header-rows: 1

   * - Comparison
     - Field error (dB)
   * - truncated ideal response (``2/(πm)``) against the ideal transform
     - -24.2
   * - least-squares float constants against the ideal transform
     - -24.2
   * - rounded constants against the float constants
     - -54.4
   * - bit-exact unit (3.9 input, 12-bit output) against the float constants
     - -49.0
   * - bit-exact unit against the ideal transform
     - -24.2
   * - for scale, intensity noise at 20 dB electrical SNR
     - -21.0

The phase error of the bit-exact unit against the float constants is
9.2e-4 rad rms and 3.9e-3 rad at most. The constant word length sets both
the error of the rounded constants and the number of partial products:

.. list-table::
   :header-rows: 1

   * - Fraction bits
     - Partial products per lane
     - Rounded constants against float (dB)
   * - 10
     - 38
     - -42.3
   * - 11
     - 46
     - -48.3
   * - 12
     - 49
     - -54.4
   * - 13
     - 58
     - -61.4
   * - 14
     - 62
     - -66.6

From 12 bits on, the error of the whole unit is set by the 3.9 input and the
12-bit output, so we stop at 12 bits.

Digit recoding
--------------

The digits of a constant ``C`` are found least significant first:

.. code-block:: text

   k = 0
   while C != 0:
       r = C mod 4                (0..3)
       d_k = r if r < 2 else r - 4
       C = (C - d_k) / 4
       k = k + 1

so ``C = Σ d_k 4^k``. The RTL does this at elaboration with a constant
function. The partial product of digit ``d_k`` of constant ``C_m`` is
placed at bit ``s``, where ``s = 2k`` for ``d_k = ±1`` and ``s = 2k + 1`` for
``d_k = -2``:

* ``d_k = 1``: ``D_m · 2^s``
* ``d_k = -1`` or ``-2``: ``(~D_m) · 2^s``, sign extended, plus a carry-in of
  ``2^s``

where ``~D_m = -D_m - 1`` is the bitwise inverse. Every carry-in and the
rounding half LSB are constants, so they are summed at elaboration into one
constant vector that enters the tree beside the partial products. The tree
is exact modulo ``2^27``, so the order of the additions does not matter.

Accumulator width
-----------------

An exact sum needs input bits plus coefficient bits plus log2 of the number
of terms (the reference thesis, Chapter 6, section Hardware Required/Contrast
with RNS architecture). With 12 input bits, 10 coefficient bits and 32
nonzero taps the accumulator is ``12 + 10 + 5 = 27`` bits. The largest
magnitude reached is ``4095 · Σ C_m = 4095 · 976``, under ``2^22``. Only bits
20 down to 9 reach the output, and synthesis removes the logic above them.

Output
------

For output lane ``l`` of block ``t`` the sample index is ``n = t·LANES + l``
(lane 0 is the earliest) and the unit computes

.. code-block:: text

   A[n]       = Σ_{m = 1, 3, .., 31} C_m · (x[n-m] - x[n+m])
   o_phase[n] = ((A[n] + 2^8) >> 9) mod 2^12

with ``>>`` an arithmetic shift (floor). This is round half up to the output
LSB of ``2^-12`` turn, then the wrap. The samples ``x[n±m]`` cross block
boundaries freely, including the seam from lane ``LANES-1`` of one block to
lane 0 of the next.

A constant added to every input sample, such as the ``IREF`` term, cancels
exactly in each difference, so it never reaches the output.

Window and valid rule
---------------------

The window of block ``t`` reaches from ``x[t·LANES - 31]`` to
``x[t·LANES + LANES - 1 + 31]``, which lies in blocks ``t - B`` to ``t + B``
with ``B = ceil(31/LANES)``. A block slot is good when ``i_valid`` is high in
its cycle and neither reset is asserted in that cycle. The output block of
``t`` is marked valid only when all ``2B + 1`` slots from ``t - B`` to
``t + B`` are good and neither reset is asserted in any cycle from the slot
of ``t - B`` until the output appears. Written with the input cycle ``c`` of
block ``t`` and the latency ``LAT``:

.. code-block:: text

   o_valid(c + LAT) = AND over k in [c - B, c + B] of i_valid(k)
                      AND over k in [c - B, c + LAT - 1] of (i_rst_n(k) and not i_soft_rst(k))

So after either reset, or after a gap, the first ``2B`` good blocks are
dropped and every block that is emitted has the same latency. ``o_phase`` is
unspecified in a cycle where ``o_valid`` is low.

The apply tag is delayed by exactly ``LAT`` cycles, ``o_apply(c + LAT) =
i_apply(c)``. It is cleared only by ``i_rst_n``, which clears every tag in
flight, and a soft reset leaves it moving.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Stage
     - Register
     - Logic before the register
   * - 1
     - window
     - none, the input block enters the shift window
   * - 2
     - differences
     - 16 subtractions of 12 bits per lane
   * - 3
     - sum and carry vectors
     - partial product selection, carry-save tree of nine 3:2 levels
   * - 4
     - ``o_phase``
     - one 27-bit carry-propagate add, bit selection

The window register holds ``31 + (B + 1)·LANES`` samples, the newest block
included. The block in the centre of the window is ``B`` blocks older than the newest,
which adds ``B`` cycles. The latency from ``i_log`` to ``o_phase`` is therefore
``LAT = ceil(31/LANES) + 4`` cycles, returned by
``bqk_pkg::hilbert_latency(LANES)``.

.. list-table::
   :header-rows: 1

   * - ``LANES``
     - ``B``
     - ``LAT``
   * - 14
     - 3
     - 7
   * - 28
     - 2
     - 6
   * - 140
     - 1
     - 5
   * - 280
     - 1
     - 5

Resets
------

``i_rst_n`` clears the block-valid bits of the window and of every stage and
every apply tag in flight. ``i_soft_rst`` clears the block-valid bits and
holds them clear while it is asserted. The samples in the window and the
pipeline registers are not reset, because the valid rule never lets a result
built from them out.
