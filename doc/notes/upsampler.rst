Upsampler
=========

The low-CSPR build (``LOW_CSPR = 1``) runs the field reconstruction at 4
samples per symbol. A 2x interpolator (``bqk_interp``) sits between the AGC
and the log unit and turns every block of ``LANES`` intensity samples into
``2·LANES`` samples. The log unit, Hilbert FIR, field synthesis, carrier
removal and NCO then work on ``RLANES = 2·LANES`` lanes. A 2x decimator
(``bqk_decim``) after the NCO brings the baseband field back to ``LANES``
samples at 2 samples per symbol for the FFE and the LMS engine.

Both filters are half-band filters with symmetric constant taps. Every other
tap of a half-band filter is zero, so the interpolator's even output phase is
the input sample itself and its odd phase is a short symmetric FIR, and the
decimator needs a centre tap of 1/2 and a few odd-offset taps. The two units
are built from one lane module (``bqk_halfband_lane``), which works like a
lane of the Hilbert FIR:

* the two samples of every symmetric pair are added first,
* each constant is recoded into offset radix-4 digits {-2, -1, 0, 1}
  (the reference thesis on residue number system FIR filters, Chapter 4,
  section Offset Radix 4), so every nonzero digit selects the pair sum or
  twice it, inverted with a carry-in where the digit is negative,
* all partial products of a lane go into one carry-save tree, followed by
  one carry-propagate adder, one rounding and a saturation.

Every window that reaches into another block takes its samples from
cross-cycle history and lookahead, for any ``LANES``, and an output block is
valid only when every block in its window was valid.

Ports
-----

``bqk_interp``:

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
   * - ``i_valid``, ``i_apply``
     - in
     - 1
     - block valid and apply tag of the block on ``i_int``
   * - ``i_int``
     - in
     - ``LANES·12``
     - intensity, signed 12.0
   * - ``o_valid``, ``o_apply``
     - out
     - 1
     - block valid and apply tag of the block on ``o_int``
   * - ``o_int``
     - out
     - ``2·LANES·12``
     - intensity at twice the rate, signed 12.0

``bqk_decim``:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``, ``i_rst_n``, ``i_soft_rst``
     - in
     - 1
     - as for ``bqk_interp``
   * - ``i_valid``, ``i_apply``
     - in
     - 1
     - block valid and apply tag of the block on ``i_i``
   * - ``i_i``, ``i_q``
     - in
     - ``2·LANES·10``
     - baseband field at 4 samples per symbol, signed 3.7
   * - ``o_valid``, ``o_apply``
     - out
     - 1
     - block valid and apply tag of the block on ``o_i``
   * - ``o_i``, ``o_q``
     - out
     - ``LANES·10``
     - baseband field at 2 samples per symbol, signed 3.7

Neither unit has settings, so the apply tag only travels with its block slot.
Lane 0 is the earliest sample of a block in every port.

Interpolator
------------

Sample numbering
~~~~~~~~~~~~~~~~

Input lane ``l`` of block ``t`` is sample ``x[n]`` with ``n = t·LANES + l``.
Output block ``t`` holds the ``2·LANES`` samples ``y[2n]`` and ``y[2n + 1]``
for the same ``n``, in lanes ``2l`` and ``2l + 1``. Output lane ``2l`` is
therefore aligned with input lane ``l``, and output lane ``2l + 1`` lies
halfway between input samples ``n`` and ``n + 1``. Sample ``n + 1`` of the
last lane is lane 0 of the next block.

Arithmetic
~~~~~~~~~~

With the three constants ``C_0 = 601``, ``C_1 = -101`` and ``C_2 = 12``:

.. code-block:: text

   S_m[n]    = x[n - m] + x[n + 1 + m]                 m = 0, 1, 2
   A[n]      = C_0·S_0[n] + C_1·S_1[n] + C_2·S_2[n]
   y[2n]     = x[n]
   y[2n + 1] = min(max((A[n] + 2^9) >> 10, -2048), 2047)

``>>`` is an arithmetic shift (floor), so the odd sample is rounded half up
to an integer and then saturated to signed 12 bits. The constants carry 10
fraction bits and ``C_0 + C_1 + C_2 = 512``, so a constant intensity ``x``
gives ``A = 1024·x`` and the odd phase has exactly the gain of the even
phase at DC.

The interpolated intensity can be zero or negative where the true intensity
dips, and it can overshoot the input range, which is why it is saturated.
The log unit clamps every sample at or below its floor, the interpolated
ones included, and counts it.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Range
   * - input ``x``
     - signed 12.0
     - -2048 to 2047
   * - pair sum ``S_m``
     - signed 13.0
     - -4096 to 4094
   * - constant ``C_m``
     - signed 11 bits, 10 fraction bits
     - -101 to 601
   * - accumulator ``A``
     - signed 26 bits, 10 fraction bits
     - ``|A| <= 4096·714``, under 2^22
   * - output ``y``
     - signed 12.0
     - -2048 to 2047, saturated

The accumulator width follows the thesis rule (input bits plus coefficient
bits plus log2 of the number of terms, Chapter 6, section Hardware
Required/Contrast with RNS architecture): 12 + 11 + ceil(log2 6) = 26 bits.
The largest magnitude actually reached is under 2^22, so synthesis removes
the upper bits.

Digits and partial products
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``m``
     - ``C_m``
     - Digits ``d_0 .. d_5``
     - Partial products
   * - 0
     - 601
     - 1, -2, -2, -2, -1, 1
     - 6
   * - 1
     - -101
     - -1, -1, -2, -1
     - 4
   * - 2
     - 12
     - 0, -1, 1
     - 2

A lane has 12 partial products and one constant row, 13 rows in all.

Decimator
---------

Sample numbering
~~~~~~~~~~~~~~~~

Input lane ``j`` of block ``t`` is sample ``z[k]`` with ``k = t·2·LANES +
j``, for I and Q alike. Output lane ``l`` of block ``t`` is the filtered
sample centred on ``z[2n]`` with ``n = t·LANES + l``, so it is aligned with
reconstruction lane ``2l``, which is interpolator output lane ``2l`` and ADC
sample ``n``.

Arithmetic
~~~~~~~~~~

With the two constants ``G_0 = 304`` and ``G_1 = -48``, for I and Q
separately:

.. code-block:: text

   P_k[n] = z[2n - (2k + 1)] + z[2n + (2k + 1)]        k = 0, 1
   B[n]   = 512·z[2n] + G_0·P_0[n] + G_1·P_1[n]
   o[n]   = min(max((B[n] + 2^9) >> 10, -512), 511)

The constants carry 10 fraction bits, so the centre tap of 1/2 is 512, and
``512 + 2·(G_0 + G_1) = 1024`` gives unit gain at DC. The output is rounded
half up to the 3.7 LSB and saturated to signed 10 bits.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Range
   * - input ``z``
     - signed 3.7
     - -512 to 511
   * - pair sum ``P_k``
     - signed 11 bits, 7 fraction bits
     - -1024 to 1022
   * - constant ``G_k`` and centre 512
     - signed 11 bits, 10 fraction bits
     - -48 to 512
   * - accumulator ``B``
     - signed 24 bits, 17 fraction bits
     - ``|B| <= 512·512 + 1024·352``, under 2^20
   * - output ``o``
     - signed 3.7
     - -512 to 511, saturated

The accumulator width is 10 + 11 + ceil(log2 5) = 24 bits by the same rule.
The centre term is one partial product, ``z[2n]`` shifted left by 9 bits.

.. list-table::
   :header-rows: 1

   * - ``k``
     - ``G_k``
     - Digits ``d_0 .. d_4``
     - Partial products
   * - 0
     - 304
     - 0, 0, -1, 1, 1
     - 3
   * - 1
     - -48
     - 0, 0, 1, -1
     - 2

A lane has 6 partial products with the centre term and one constant row,
7 rows in all, for each of I and Q.

Digit recoding
--------------

The digits of a constant ``C``, negative ones included, are found least
significant first:

.. code-block:: text

   k = 0
   while C != 0:
       r = C mod 4                (0..3)
       d_k = r if r < 2 else r - 4
       C = (C - d_k) / 4
       k = k + 1

so ``C = Σ d_k 4^k``. The RTL recodes the constants at elaboration with a
constant function. Digit ``d_k`` of the constant on pair sum ``S`` gives a
partial product at bit ``s``, with ``s = 2k`` for ``d_k = ±1`` and ``s = 2k
+ 1`` for ``d_k = -2``:

* ``d_k = 1``: ``S · 2^s``
* ``d_k = -1`` or ``-2``: ``(~S) · 2^s``, sign extended, plus a carry-in of
  ``2^s``

where ``~S = -S - 1``. The carry-ins and the rounding half LSB (``2^9``) are
constants and are summed at elaboration into one constant row. The tree is
exact modulo 2 to the accumulator width, so the order of the additions does
not change the result.

Window and valid rule
---------------------

Every output block is computed from the input blocks that hold its samples.
The reach of a filter is the largest distance from an output's own centre
sample to a sample it uses, counted in input lanes:

.. list-table::
   :header-rows: 1

   * - Unit
     - History reach
     - Lookahead reach
     - Blocks before ``t``, ``BACK``
     - Blocks after ``t``, ``AHEAD``
   * - ``bqk_interp``
     - 2
     - 3
     - ``ceil(2/LANES)``
     - ``ceil(3/LANES)``
   * - ``bqk_decim``
     - 3
     - 3
     - ``ceil(3/(2·LANES))``
     - ``ceil(3/(2·LANES))``

At 14 lanes and above, ``BACK = AHEAD = 1`` in both units. The window may
span several blocks at smaller lane counts, and the RTL is written for that
case too.

A block slot is good when ``i_valid`` is high in its cycle and neither reset
is asserted in that cycle. With ``c`` the input cycle of block ``t`` and
``LAT`` the latency of the unit:

.. code-block:: text

   o_valid(c + LAT) = AND over k in [c - BACK, c + AHEAD] of i_valid(k)
                      AND over k in [c - BACK, c + LAT - 1] of (i_rst_n(k) and not i_soft_rst(k))

A reset therefore drops every block still inside the unit and the blocks
of the first ``BACK`` slots after its last cycle. A slot with ``i_valid``
low drops the blocks of the ``AHEAD`` slots before it and of the ``BACK``
slots after it, so a gap costs ``AHEAD`` good blocks before it and ``BACK``
after it. Every block that is emitted has the same latency. The data
outputs are unspecified in a cycle where ``o_valid`` is low.

The apply tag is delayed by exactly ``LAT`` cycles, ``o_apply(c + LAT) =
i_apply(c)``, whatever ``i_valid`` is. It is cleared only by ``i_rst_n``,
which clears every tag in flight. A soft reset leaves the tags moving.

Latency
-------

Both units use the same four register stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Register
     - Logic before the register
   * - 1
     - window
     - none, the input block enters the shift window
   * - 2
     - pair sums and centre samples
     - one add per pair
   * - 3
     - sum and carry vectors
     - partial product selection, carry-save tree
   * - 4
     - outputs
     - one carry-propagate add, rounding shift, saturation

The block in the centre of the window is ``AHEAD`` blocks older than the
newest, so the latency is ``LAT = AHEAD + 4`` cycles. The interpolator's
even lanes take the centre samples through the same stages.

.. list-table::
   :header-rows: 1

   * - Unit
     - ``LAT``
     - 14 lanes
     - 140 lanes
   * - ``bqk_interp``
     - ``ceil(3/LANES) + 4``
     - 5
     - 5
   * - ``bqk_decim``
     - ``ceil(3/(2·LANES)) + 4``
     - 5
     - 5

Resets
------

``i_rst_n`` clears the block-valid bits of the window and of every stage,
and every apply tag in flight. ``i_soft_rst`` clears the block-valid bits
and holds them clear while it is asserted. The samples in the window and the
pipeline registers are not reset, because the valid rule never lets a result
built from them out.

Accuracy
--------

We chose the tap counts and designed the constants on a floating-point
Kramers-Kronig link at 4 samples per symbol. ``python3
rtl/gen/bqk_halfband.py`` designs both filters, rounds them to the constants
above, checks them against the constants typed into the lane module, and
prints every figure in this section. It needs NumPy and SciPy and takes
about four minutes.

The link is the project's stimulus model: 16-QAM, raised-cosine roll-off
0.1, CSPR 6 dB and 10 dB, 20 dB electrical SNR, no fibre, two seeds of
32,768 symbols each. The ADC intensity at 2 samples per symbol is
interpolated to 4 samples per symbol, and the receiver takes the log, the
Hilbert transform (``scipy.signal.hilbert``), the exponential, removes the
mean of I and shifts the signal to baseband. The field is then decimated to
2 samples per symbol and equalized by a 25-tap T/2 equalizer whose taps are
a least-squares fit to the sent symbols. The figure of merit is the output
SNR of that equalizer, averaged over the seeds. A loss is the drop in SNR
against the same receiver with ideal filters (zero padding in the frequency
domain for the interpolator, a brick-wall low-pass at the output Nyquist
frequency for the decimator).

.. list-table:: Output SNR with ideal filters (dB)
   :header-rows: 1

   * - CSPR
     - 2 samples per symbol, no upsampler
     - 4 samples per symbol
   * - 6 dB
     - 6.83
     - 8.76
   * - 10 dB
     - 11.93
     - 14.08

Filter design
~~~~~~~~~~~~~

Both filters are least-squares fits over a pass band from DC to an edge,
with unit gain at DC as a constraint. For the interpolator the fit is of
``Σ 2 h_m cos(2π f (m + 1/2)) = 1`` in cycles per 2-sps sample. Without the
DC constraint the odd phase has a different mean from the even phase, which
puts an image of the carrier at the output Nyquist frequency. The decimator
response ``1/2 + Σ 2 g_k cos(2π f (2k + 1))`` is the same function at twice
the frequency, halved, so one design routine serves both. The script also
prints equiripple designs over the same bands for comparison.

The script sweeps the edge and keeps the one with the smallest sum of the
two losses. For the decimator that is 0.1375 cycles per 4-sps sample, the
edge of the signal band, ``(1 + 0.1)/8``. For the interpolator it is the
narrowest edge tried, 0.05 cycles per 2-sps sample, where the design is
close to the maximally flat interpolator. A wider pass band helps at 10 dB
CSPR and hurts at 6 dB, where the ringing of a sharper filter drives more
interpolated samples to the log floor. The sum changes by less than 0.03 dB
between edges of 0.05 and 0.20.

.. list-table:: SNR loss of float filters by tap count, least squares, best edge (dB)
   :header-rows: 1

   * - Filter
     - Pairs
     - Half-band taps
     - 6 dB CSPR
     - 10 dB CSPR
   * - interpolator
     - 1
     - 3
     - 0.30
     - 1.46
   * - interpolator
     - 2
     - 7
     - 0.08
     - 1.19
   * - interpolator
     - 3
     - 11
     - 0.04
     - 1.15
   * - interpolator
     - 4
     - 15
     - 0.08
     - 1.09
   * - interpolator
     - 5
     - 19
     - 0.18
     - 1.03
   * - interpolator
     - 6
     - 23
     - 0.22
     - 1.00
   * - decimator
     - 1
     - 3
     - 0.03
     - 0.01
   * - decimator
     - 2
     - 7
     - 0.00
     - 0.01
   * - decimator
     - 3
     - 11
     - 0.00
     - 0.00

The decimator is cheap to get right, because the baseband field fills
little more than a quarter of the band at 4 samples per symbol. We take two
pairs, where the loss is 0.01 dB or less at both CSPRs. One pair is nearly
as good, but with unit gain at DC it is fixed at taps of 1/4, 1/2 and 1/4,
which droop by 1.7 dB at the edge of the signal band.

The interpolator is harder. The stimulus model cuts the intensity with an
ideal low-pass at the ADC Nyquist frequency, and the carrier-signal beat
fills the band flat up to that edge, so no short filter rebuilds the top of
the band. At 10 dB CSPR the loss falls only slowly with the tap count, to
1.0 dB at six pairs. At 6 dB CSPR, the case the low-CSPR build is made for,
three pairs give the smallest loss, and more taps make it worse. We take
three pairs. With the bit-exact filters the low-CSPR receiver still gains
1.9 dB at 6 dB CSPR and 1.0 dB at 10 dB over the float 2-sps receiver with
the ideal transform.

The equiripple designs are not constrained at DC. Five pairs with an edge
of 0.44 measure better at 10 dB CSPR (0.80 dB loss), but their odd phase has
about 9 % more gain at DC than the even phase, which puts an image of the
carrier at the output Nyquist frequency. We did not adopt them.

.. list-table:: Chosen filters, output SNR and loss against ideal filters (dB)
   :header-rows: 1

   * - Case
     - SNR, 6 dB CSPR
     - Loss
     - SNR, 10 dB CSPR
     - Loss
   * - float interpolator, ideal decimator
     - 8.71
     - 0.04
     - 12.93
     - 1.15
   * - ideal interpolator, float decimator
     - 8.76
     - 0.00
     - 14.07
     - 0.01
   * - float, both
     - 8.70
     - 0.05
     - 12.93
     - 1.15
   * - rounded constants, both
     - 8.70
     - 0.06
     - 12.93
     - 1.15
   * - ideal filters fed with 12.0 and 3.7 codes
     - 8.74
     - 0.01
     - 14.05
     - 0.02
   * - bit-exact filters, 12.0 and 3.7 codes
     - 8.68
     - 0.08
     - 12.90
     - 1.17

The bit-exact filters cost 0.03 dB at 6 dB CSPR and 0.02 dB at 10 dB
against the float filters with the same tap counts, a small part of the
0.5 dB accuracy budget. The constant word length matters even less: from 8
to 12 fraction bits the rounded constants stay within 0.003 dB of the float
design. We keep 10 bits, which fits every constant and the centre tap in 11
signed bits.

Hilbert FIR at 4 samples per symbol
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The low-CSPR build reuses the 63 Hilbert constants of the 2-sps build at
twice the sample rate, which halves the time span of the filter and doubles
its relative reach towards DC. We measured them on the same link, with the
phase from the 63-tap filter in place of ``scipy.signal.hilbert``:

.. list-table:: 63-tap Hilbert constants at 4 samples per symbol
   :header-rows: 1

   * - CSPR
     - SNR, ideal transform (dB)
     - SNR, 63 taps (dB)
     - Loss (dB)
     - Field error, 63 taps against ideal (dB)
   * - 6 dB
     - 8.76
     - 8.79
     - -0.03
     - -20.3
   * - 10 dB
     - 14.08
     - 13.86
     - 0.21
     - -30.6

Both runs use ideal half-band filters. With the chosen half-band filters as
well, the loss against the fully ideal receiver is 0.05 dB at 6 dB CSPR and
1.31 dB at 10 dB. The 63 constants therefore serve at 4 samples per symbol
without a redesign, at a cost of 0.21 dB at 10 dB CSPR.

Error budget
------------

The target tests compare the field at the output of ``bqk_field`` and the
baseband at the FFE input with the floating-point receiver of the same tap
counts. We split that error by stage with ``make field-budget``. The script runs the
arithmetic of the reconstruction model on the whole reference link
(16-QAM, 6 dB CSPR, 20 dB SNR, roll-off 0.1, seed 48, 40,000 symbols,
``LOG_FLOOR`` of 1) and the float receiver stage by stage. Each stage is
made bit-exact alone, with the float receiver around it, and then the
chain is made bit-exact from the ADC up to and including that stage. The
cycle model of the whole reconstruction gives the same field, sample for
sample, as the chain built this way. Errors are in dB against the power of
the float field less its mean, or of the float baseband.

.. list-table:: Low-CSPR error against the float receiver (dB)
   :header-rows: 1

   * - Stage
     - Field, stage alone
     - Baseband, stage alone
     - Field, ADC through stage
     - Baseband, ADC through stage
   * - ingress (gain, 12.0 intensity)
     - -70.8
     - -78.2
     - -70.8
     - -78.2
   * - interpolator
     - -52.1
     - -54.1
     - -52.1
     - -54.1
   * - log and floor
     - -51.1
     - -52.8
     - -50.1
     - -52.0
   * - Hilbert FIR
     - -51.0
     - -53.4
     - -48.0
     - -50.0
   * - exponential, sine, cosine and field rounding
     - -42.1
     - -45.7
     - -41.2
     - -44.5
   * - carrier removal
     -
     - -39.6
     -
     - -39.0
   * - NCO
     -
     - -43.0
     -
     - -38.2
   * - decimator
     -
     - -40.7
     -
     - -36.8

The field synthesis sets the field error, through the rounding of I and Q
to 3.7. The carrier level, which moves by one field LSB as its loop
dithers, and the decimator set the baseband error. A 25-tap T/2 equalizer
fitted by least squares gives 9.93 dB on the float baseband and 9.91 dB on
the bit-exact one.

The float receiver must build its half-band filters by the design rule of
this note (least squares with unit gain at DC, pass band to 0.05 cycles
per 2-sps sample for the interpolator and to 0.1375 cycles per 4-sps
sample for the decimator). The rounded weights of that rule are exactly
``C_m`` and ``G_k``. A float interpolator of another design turns the
field error into a measure of the design difference. With a pass band to
0.2 cycles per 4-sps sample and no DC constraint, which gives the odd
phase a gain of 1.038 at DC, the bit-exact chain measures -17.9 dB of
field error and -19.3 dB of baseband error on this link, nearly all of it
the difference between the two interpolators. With the DC constraint
added to that pass band it measures -16.3 dB. Equalizer taps trained on
that float receiver lose 0.21 dB on the bit-exact baseband (9.75 dB
against 9.96 dB), and taps trained on the float receiver of the design
rule lose 0.02 dB (9.91 dB against 9.93 dB).
