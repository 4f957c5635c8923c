Dispersion compensation
=======================

The dispersion compensator (``CDC = 1``) is an overlap-save filter with one
FFT of ``CDC_N`` points per block. For every block it forms a window of the
last ``CDC_N`` baseband samples, takes the forward FFT, multiplies each bin
by one complex coefficient ``H[k]``, takes the inverse FFT and keeps
``LANES`` of the ``CDC_N`` results. It sits between the baseband field at
``LANES`` lanes (the NCO output, or the decimator output in the low-CSPR
build) and the FFE, and takes one block in and gives one block out in every
clock cycle at a fixed latency.

The unit is ``bqk_cdc``. It holds the window, the valid and apply
pipelines and the output stage, and instantiates ``bqk_fft`` twice and
``bqk_cdc_bank`` once. ``bqk_cdc_bank`` holds both coefficient banks and
the per-bin product (``bqk_cdc_product``, one instance per bin). The
constants and elaboration functions below are in ``bqk_cdc_pkg``.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - 140 lanes
     - 14 lanes
     - 14 lanes, overlap 16
   * - ``CDC_OVERLAP``
     - 48 (parameter ``OVERLAP``, 16 only for a layout of the unit alone)
     - 48
     - 48
     - 16
   * - ``CDC_N``, ``cdc_n()``
     - ``2^ceil(log2(LANES + OVERLAP))``
     - 256
     - 64
     - 32
   * - ``CDC_DELAY``, ``cdc_delay()``
     - ``2·floor((CDC_N - LANES)/4)``
     - 58
     - 24
     - 8
   * - history blocks ``B``, ``cdc_history_blocks()``
     - ``ceil((CDC_N - LANES)/LANES)``
     - 1
     - 4
     - 2
   * - forward ``OUT_W`` (product width ``P``)
     - see FFT Widths
     - 21
     - 19
     - 18
   * - inverse ``OUT_W`` (``V``)
     - see FFT Widths
     - 24
     - 22
     - 20
   * - output shift ``S``, ``cdc_output_shift()``
     - ``log2(CDC_N) + 2 - 2T``
     - 4
     - 4
     - 3
   * - latency, ``cdc_latency()``
     - ``2(3T + 1) + 5``
     - 25
     - 19
     - 19

``T`` is the number of twiddle stages of one FFT (see FFT Scale).
``CDC_COEF_W = 12`` and ``CDC_COEF_FRAC = 10`` give the coefficient format,
signed 2.10, so ``0x400`` is 1.0.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - clock, synchronous reset (active low)
   * - ``i_soft_rst``
     - in
     - 1
     - datapath soft reset
   * - ``i_valid``, ``i_apply``
     - in
     - 1
     - block valid and apply tag of the block on ``i_i``, ``i_q``
   * - ``i_i``, ``i_q``
     - in
     - ``LANES·10``
     - baseband field, signed 3.7, lane 0 the oldest sample
   * - ``i_bank_sel``
     - in
     - 1
     - pending ``CDC_CTRL.BANK_SEL``, taken with ``i_apply``
   * - ``i_coef_wr``, ``i_coef_bank``, ``i_coef_index``
     - in
     - 1, 1, ``log2 CDC_N``
     - coefficient write strobe and address
   * - ``i_coef_wdata_i``, ``i_coef_wdata_q``
     - in
     - 12, 12
     - coefficient to write, signed 2.10
   * - ``i_coef_rd_bank``, ``i_coef_rd_index``
     - in
     - 1, ``log2 CDC_N``
     - coefficient read address
   * - ``o_coef_rdata_i``, ``o_coef_rdata_q``
     - out
     - 12, 12
     - coefficient at the read address of the cycle before
   * - ``o_active_bank``
     - out
     - 1
     - bank in use (``STATUS.CDC_BANK``)
   * - ``o_valid``, ``o_apply``
     - out
     - 1
     - block valid and apply tag of the output block
   * - ``o_i``, ``o_q``
     - out
     - ``LANES·10``
     - compensated field, signed 3.7
   * - ``o_sat``
     - out
     - 1
     - an H product of the valid output block saturated

Window
------

Every clock cycle is one block slot. In every cycle, whatever ``i_valid``,
``i_soft_rst`` or ``i_apply``, the window register drops its ``LANES``
oldest samples and takes the ``LANES`` samples on ``i_i`` and ``i_q`` as its
newest. Window sample ``p`` (0 the oldest, ``CDC_N - 1`` the newest) of the
block that entered in cycle ``c`` is therefore

.. code-block:: text

   w[p] = x_(c - j)[l]   with  p = CDC_N - LANES·(j + 1) + l,  0 <= l < LANES

where ``x_t`` is the block on the input in cycle ``t``. The window reaches
``B`` blocks back, and the oldest of them contributes only its newest
``CDC_N - B·LANES`` samples when ``LANES`` does not divide ``CDC_N -
LANES`` (at 14 lanes, 8 of the 14 samples of block ``c - 4``). Samples of
invalid blocks, and of blocks from before a reset, enter the window like any
other, and the valid rule below drops every output that they reach.

The output of block ``c`` is valid exactly when

* ``i_valid`` was high in every cycle from ``c - B`` to ``c``, and
* ``i_rst_n`` was high and ``i_soft_rst`` low in every cycle from
  ``c - B`` to ``c + LATENCY - 1``.

A block in flight when a reset of either kind is asserted is therefore
dropped, and after a reset or a gap in ``i_valid`` the first ``B`` valid
blocks give no output. The valid bits are the only state that a soft reset
clears in the unit.

Forward transform
-----------------

The window register drives the forward ``bqk_fft`` instance (FFT
Parameters) directly. Its input point ``n`` is window sample ``n`` (``i_i``
to I, ``i_q`` to Q), and its output is bin ``k`` in natural order, ``P``
bits a part, at ``4·Σ w[n]·e^(-j2πnk/CDC_N)`` apart from the twiddle
rounding. Bin ``k`` is at ``k·fs/CDC_N`` in the baseband frame of the
input, and bins ``CDC_N/2`` and above are the negative frequencies
``(k - CDC_N)·fs/CDC_N``.

Coefficient product
-------------------

Bin ``k`` with ``X = a + jb`` and the coefficient ``H[k] = c + jd`` of the
block's bank gives

.. code-block:: text

   re = c·a - d·b
   im = d·a + c·b
   y_re = sat_P((re + 2^9) >> 10)
   y_im = sat_P((im + 2^9) >> 10)

where ``>>`` is an arithmetic shift, so each part is rounded half up once,
and ``sat_P`` clamps to the signed range of ``P`` bits, ``-2^(P-1)`` to
``2^(P-1) - 1``. ``re`` and ``im`` are exact. The hardware forms them with
three multiplies,

.. code-block:: text

   k1 = c·(a + b)     k2 = a·(d - c)     k3 = b·(c + d)
   re = k1 - k3       im = k1 + k2

where ``d - c`` and ``c + d`` are stored with the coefficient when it is
written, and ``a + b`` is formed one stage ahead of the multiplies. The
products and sums wrap in ``P + 12`` bits, which holds every ``re`` and
``im`` exactly, so the result is the formula above bit for bit.

Each multiply is a set of radix-4 Booth rows of its coefficient, reduced to
two rows by a carry-save tree, and ``k3`` takes its rows from ``-(c + d)``.
Two more 3:2 levels add the rows of ``k1`` to those of ``-k3`` for ``re``
and to those of ``k2`` for ``im``, with the rounding half in the constant
rows. The multiply stage then adds only the 10 bits below the rounding
point and registers their carry beside the upper ``P + 2`` bits of both
rows. The sum stage adds those, which is the rounded part, and clamps it.
We split the add this way because synthesis builds every carry-propagate
add as a ripple chain while the clock allows, and a whole multiply with
its add in one stage then left no margin.

Saturation is an event of a valid block only. ``o_sat`` is high with
``o_valid`` of a block when at least one part of at least one of its
``CDC_N`` products was clamped, and low in every other cycle after the
first cycle with ``i_rst_n`` low.

With the reset coefficient (``c = 0x400``, ``d = 0``) the product returns
every bin unchanged and never saturates.

Inverse transform and output
----------------------------

The products drive the inverse ``bqk_fft`` instance (FFT Parameters) from a
register, bin ``k`` on input ``k``, with ``IN_W = P``. Its output ``v[p] =
v_i[p] + j·v_q[p]``, ``V`` bits a part, is window sample ``p`` scaled by
``2^S`` (see FFT Scale).
Output lane ``l`` is window sample ``q = CDC_N - LANES - CDC_DELAY + l``:

.. code-block:: text

   o_i[l] = sat_10((v_i[q] + 2^(S-1)) >> S)
   o_q[l] = sat_10((v_q[q] + 2^(S-1)) >> S)

with ``sat_10`` the clamp to signed 10 bits (-512 to 511). An output clamp
raises no flag. The other ``CDC_N - LANES`` samples of the inverse output
are not used.

A bank whose coefficients are the DFT of an impulse response ``h[m]``
supported on ``-CDC_DELAY <= m <= CDC_N - LANES - CDC_DELAY`` (``m`` taken
modulo ``CDC_N``) gives ``y[n] = Σ h[m]·x[n - CDC_DELAY - m]`` apart from
rounding. The reset bank gives ``y[n] = x[n - CDC_DELAY]``, exactly on
every vector tried (see Accuracy).

Pipeline and latency
--------------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
     - Registers
   * - window
     - 1
     - window samples, slot valid bits, bank of the block
   * - forward FFT
     - ``3T + 1``
     - those of every FFT pair, below
   * - pre-add and bank select
     - 1
     - ``a``, ``b``, ``a + b``, the coefficient of the block's bank
   * - multiplies
     - 1
     - ``re`` and ``im`` above the rounding point as two rows each, the carry from below it
   * - sum, rounding and saturation
     - 1
     - ``y``, clamp flags
   * - inverse FFT
     - ``3T + 1``
     - those of every FFT pair, below
   * - output rounding and selection
     - 1
     - ``o_i``, ``o_q``, ``o_valid``, ``o_sat``

The block on ``i_i`` and ``i_q`` in cycle ``c`` comes out on ``o_i`` and
``o_q`` in cycle ``c + LATENCY``, with ``LATENCY = cdc_latency(LANES,
OVERLAP)``: 25 cycles at 140 lanes and 19 at 14 lanes (also 19 at 14 lanes
with ``OVERLAP = 16``).

The apply tag passes at the same latency: ``o_apply`` in cycle ``c +
LATENCY`` is ``i_apply`` of cycle ``c``, whatever the valid bits and the
soft reset, and only ``i_rst_n`` clears the tag pipeline.

Inside each FFT (``bqk_fft``, with its pairs, twiddle stages and parameters
described under FFT below) every pair takes one cycle for its two butterfly
layers (two carry-propagate adds in series, the ``-j`` is a swap and a
choice of add or subtract) and, when it has a twiddle stage, two more. In
general the first registers the operands of the twiddle product, and for
the ``(±1 ± j)/√2`` points it forms the sum or difference of I and Q on the
way. The second holds the carry-save tree, the final add and the rounding.
Points with a trivial twiddle pass the same two registers, so every point
of a stage has the same latency. The radix-2 stage takes one cycle.

A general twiddle whose final add spans more than ``FFT_SPLIT_SUM = 32``
bits (``F + SHIFT + OUT_W``, which is every twiddle stage of the inverse
instance) is split differently. Its first cycle holds the tree and the low
part of the final add, and its register takes the result bits below the top
``FFT_SPLIT_W = 10``, the carry out of them, and the top 10 bits of both
tree rows. The second cycle adds those. We split these because synthesis
builds the final add as a ripple chain while the clock allows, and with the
tree and a 34 to 36-bit add in one cycle the path left no margin. The forward
instance, whose final adds span 27 to 31 bits, keeps the operand register,
because its stages alone left +212 ps and more by the layout estimate.

.. list-table::
   :header-rows: 1

   * - ``N``
     - FFT latency (cycles)
   * - 32
     - 7
   * - 64
     - 7
   * - 256
     - 10

In general the FFT latency is ``3T + 1`` cycles, returned by
``bqk_cdc_pkg::fft_latency(N)``. With the vector on the FFT's ``i_i`` and
``i_q`` in cycle ``c``, the result is on its ``o_i`` and ``o_q`` in cycle
``c + 3T + 1``, and

.. code-block:: text

   o_valid(c + 3T + 1) = i_valid(c) AND i_rst_n in every cycle from c to c + 3T

In the compensator and in each FFT, ``o_i`` and ``o_q`` are unspecified
while ``o_valid`` is low, and the datapath registers are not reset.

Banks and bank select
---------------------

``bqk_cdc_bank`` holds two banks of ``CDC_N`` coefficients in flops, because
every bin is read in every cycle. Each coefficient is stored as ``c``,
``d - c`` and ``c + d`` (12, 13 and 13 bits). ``i_rst_n`` sets every
coefficient of both banks to ``c = 0x400``, ``d = 0`` and the bank in use to
0. The soft reset changes neither bank nor the bank in use.

The bank select is taken with the tag at the unit's input. In a cycle with
``i_apply`` high the block on the input and every later block use bank
``i_bank_sel``, and ``o_active_bank`` shows it from the next cycle on. In
other cycles the block uses the bank in use. The bank number travels with
the block to the product stage, so every block is computed with exactly one
bank, and a tag on an invalid block or during a soft reset swaps the bank
all the same.

A write (``i_coef_wr`` high in cycle ``t``) loads coefficient
``i_coef_index`` of bank ``i_coef_bank`` at the edge that ends cycle ``t``.
A read address in cycle ``t`` gives the coefficient on ``o_coef_rdata_i``
and ``o_coef_rdata_q`` in cycle ``t + 1``, as it was before any write of
cycle ``t``. The product of the block that entered in cycle ``c`` reads the
bank in cycle ``c + 3T + 2``, so a write is only safe to a bank that no
block between the input and that stage uses. The registers ensure this,
because they refuse writes to the bank in use and every write while an
apply is in flight, and the tag leaves the unit after every block that
entered before it has passed the product. A write that breaks the rule is
caught by an assertion in simulation.

Accuracy
--------

With ``H = 1 + 0j`` the product returns each bin exactly, so the chain through the compensator is the forward FFT, the
inverse FFT and the output rounding, which is the chain that the FFT
Accuracy section below analyses against the budget of 0.05 dB. That analysis measured no loss at any of
the three sizes, because the error of the transform pair stayed below half
an LSB of the output and every sample came back exactly. The self-check of
the bit-exact FFT model repeats the test on 500 random vectors at each size.
These are measurements on random, rail and full-scale vectors, not a bound
for every input, so the testbench compares the reset bank against the
bit-exact model like any other bank.

For a bank that is not the identity the product rounding and the output
rounding add their own error. The budget covers the unit bank only, and
other banks are judged by the receiver targets on the 80 km link.

Stage cost with a unit bank
---------------------------

Behind the reset bank the compensated 2-sps build equalizes the same stream
as the build without the compensator, ``CDC_DELAY`` samples and the unit's
latency later. ``test_compensator_cost`` nevertheless measured 0.033 dB
with the taps frozen at 140 lanes. We repeated its register sequence on the
bit-exact model of both builds (``make cdc-stage-cost``), on the
link of the target suite (seed 123), and also put plain delay lines of
other lengths in place of the compensator, each with the unit's latency and
valid rule. In the model the unit bank adds no error. A delay line of 58
samples gives the same phase tracker output bit for bit, and the FFE output
of every common symbol is the same in both builds. The difference lies in
the phase tracker's rotation alone.

The frozen window opens 500 cycles after the APPLY that swaps in the float
taps, and the phase tracker is still acquiring then. Before the swap it
works on the output of the reset taps, which leave the 40 km link
unequalized, and its integrator holds about -0.12 degrees per block when
the swap arrives. The swap leaves it 28 degrees off without the compensator
and 30 degrees off with it, and it is still 4.6 and 4.7 degrees off when
the window opens. In the compensated run the tracker meets the swap 25
cycles later and on blocks framed 29 symbols apart. It starts further off
and settles along another path. Over the first 100 blocks of the window its
output phase is 3.2 degrees from the window's mean, against 2.3 degrees
without the compensator, and one complex gain over the whole window charges
that to the SNR.

.. list-table::
   :header-rows: 1

   * - In front of the FFE
     - Block framing moved by (symbols)
     - Cost, taps frozen (dB)
     - Cost with a gain per 100 blocks (dB)
     - Cost, LMS adapting (dB)
   * - unit bank, or a delay of 58 samples
     - 29
     - 0.021
     - 0.001
     - -0.005
   * - delay of 198 samples
     - 29
     - 0.017
     - 0.001
     - -0.007
   * - delay of 140 samples
     - 0
     - -0.005
     - -0.001
     - 0.000
   * - delay of 30 samples
     - 15
     - -0.011
     - -0.002
     - -0.008
   * - delay of 86 samples
     - 43
     - 0.007
     - 0.001
     - 0.000
   * - no delay, the unit's latency and valid rule only
     - 0
     - 0.005
     - 0.000
     - -0.004

The cost does not follow the block framing, because a delay of 140 samples
and the unit's latency alone keep the framing and still move the result. A
complex gain per 100 blocks leaves at most 0.002 dB, and a window that
opens 1,500 cycles after the APPLY gives 0.000 dB for the unit bank. The
model's alignment averages 24 blocks where the simulator run's averages 26,
and its register accesses were not matched to the simulator's cycle by
cycle. Its taps and its swap therefore differ slightly from the simulator
run, and it gives 0.021 dB where the simulator gave 0.033 dB (0.013 dB with
the swap 7 cycles earlier). The adapting figure, -0.005 dB, is the same in
both.

The acquisition is close to its limit in this sequence. We changed the wait
before the alignment by -7 to +56 cycles in steps of 7, which moves the
swap by as much, and the phase error after the swap then ranged from 27 to
39 degrees. In every case the loop has overshot by 4 to 9 degrees when the
LMS enters DD mode, 108 to 124 blocks after the swap. From a phase error
after the swap of about 30.5 degrees on, the tracker then drifts away from
lock instead of settling. We take this to be the weak pull of the
decision-directed detector near its false stable points (phase tracker
notes, section Phase detector), but we did not trace the loop state
further. The tracker then enters the window 10 to 90 degrees off lock and
keeps drifting, the frozen output SNR of that build falls to between 3.4
and 10.9 dB, and the difference between the builds ranges from -1.5 to +5.2
dB. With the window 1,500 cycles after the APPLY, two of the ten cases
still had one build off lock. The stage cost with frozen taps therefore
measures the phase tracker's acquisition as much as the compensator.

We also ran the sequence at 14 lanes with its waits and windows ten times
as long in cycles, so that they hold the same symbols. Both builds are
locked when the frozen window opens, and the frozen cost is 0.001 dB. With
the LMS adapting, the unit bank and plain delays of 24, 14 and 0 samples
all give -0.06 to -0.08 dB against the build without the compensator, so
that figure reflects the run's history as well.

Gain behind a scaled bank
-------------------------

The LMS normalizes its gradient by the power of the FFE input blocks, which
in a compensated build is measured after the compensator (LMS engine notes,
section Normalization). A bank with a mean ``|H|²`` other than one scales
the FFE input, the power estimate and the optimum taps alike, so the loop
gain does not change. ``test_lms_gain_normalized`` runs the LMS at ``k = 6``
from a centre spike of 10.0 for 1,200 cycles, first behind the 80 km bank
and then behind the same bank times 1.6 (mean ``|H|²`` 2.554). The run
behind the scaled bank ends 2.8 dB (2-sps) and 8.4 dB (low-CSPR) above the
run behind the unit-power bank, where 1 dB is allowed.

We replayed the test's stimulus and register sequence on the bit-exact
model of both 14-lane builds, cycle for cycle, in a script outside the
simulator that is not kept in the repository. It gives the simulator's
figures (-10.59 and -7.79 dB, -9.74 and -1.39 dB).
We then ran each bank alone from the same start, once with the same spike
and once with the spike behind the scaled bank divided by 1.6, so that
both start from the same output, and logged every term of the LMS per
block. The table gives each term behind the scaled bank over the same term
behind the unit-power bank, as means over blocks 200 to 1,212 after the
APPLY, when the power estimate has settled. The error, the gradient and
the increment are taken over RD blocks.

.. list-table::
   :header-rows: 1

   * - Term, scaled over unit-power bank
     - 2-sps, same spike
     - 2-sps, spike / 1.6
     - Low-CSPR, same spike
     - Low-CSPR, spike / 1.6
   * - Power estimate ``P``
     - 2.559
     - 2.559
     - 2.559
     - 2.559
   * - Reciprocal ``T_r·2^-(12+L)``
     - 0.391
     - 0.391
     - 0.391
     - 0.391
   * - ``|x|²`` of the gradient window
     - 2.559
     - 2.559
     - 2.560
     - 2.560
   * - Error ``e``, RMS
     - 2.35
     - 0.99
     - 2.33
     - 1.04
   * - Gradient ``Σ e·conj(x)``, RMS
     - 3.71
     - 1.60
     - 3.60
     - 1.67
   * - Tap increment, RMS
     - 1.45
     - 0.62
     - 1.40
     - 0.65
   * - Ring power ``Pr``
     - 2.02
     - 0.99
     - 2.53
     - 1.03
   * - Running MSE
     - 3.17
     - 1.00
     - 4.23
     - 1.07
   * - RD errors clipped to 12 bits, unit and scaled bank
     - 0 and 5.7 %
     - 0 and 0 %
     - 2.2 and 26.7 %
     - 2.2 and 2.5 %
   * - MSE at the end, unit and scaled bank (dB)
     - -10.59 and -7.47
     - -10.59 and -11.12
     - -9.74 and -1.71
     - -9.74 and -9.63

No compensator product or output, no soft symbol and no tap saturated in
any run. The K bin was 0 in every block of every run, because the
long-span ``K`` stayed below the bin threshold, still rising from the start
of the stream.

With the spike divided by 1.6 the power and its reciprocal follow the bank,
the gradient grows by 1.6 and the tap increment shrinks by 1.6, as the taps
do. Every term formed from the FFE output (the error, the ring power, the
ring offset, the common-scale term and the MSE) is the same up to the noise
of the run. In nine blocks of ten the tracker phase of the two runs differs
by less than 6 degrees (2-sps) and 10 degrees (low-CSPR), with a mean
within 1.3 degrees of zero, because RD mode leaves the common phase of the
taps free and the two runs drift apart. The
normalization therefore works as specified.

With the same spike the output starts 1.6 times too high. The terms formed
from the output are in absolute units, so the RD error grows as
``Pr^1.5`` before its clip, and the running MSE and the running power keep
the engine in RD mode until the common-scale term has brought the gain
down. The RD error is
formed as ``sat12(rnd(a·r))``, which is sized for an output power near
``Es`` (LMS engine notes, section Radius-directed error). The low-CSPR run
starts at 1.8 ``Es`` behind the unit-power bank and reaches 2.9 to 4.1
``Es`` behind the scaled bank, where 22 to 35 % of the error symbols are
clipped. The clipped errors lose most of their component along ``z``. Over
blocks 200 to 600 after the APPLY the mean of ``Σ Re(e·z*)`` per block is
-97,000 against -814,000 for the same errors unclipped, most of it from the
common-scale term, and the ring offset, formed from the unclipped ring
errors, no longer cancels the ring term along ``z``. The gain then stalls
near 4 ``Es`` in RD mode. The 2-sps run sits at 1.7 to 2.1 ``Es`` with 5
to 7 % clipped, keeps a third to a half of that pull and comes down, but
not within 1,200 cycles.

We tried three changes of the RD error in a copy of the model on the test's
sequence. The LMS engine notes are unchanged. The exponent form is
``E = 2·max(0, l(Pr) - l(Es·2^14))`` with ``l`` the bit length, the error
``sat12(rnd_{7+Q+E}(a·r))`` and the update shift ``R = L + k - 17 - E``,
with ``E`` at most 6 so that ``R`` stays positive. The error then stays
within about 1.4 times its size at ``Es`` whatever the output power, and
the shift gives it back its weight in the update.

.. list-table::
   :header-rows: 1

   * - Model run of the test's sequence (MSE in dB)
     - 2-sps, unit bank
     - 2-sps, scaled bank
     - Low-CSPR, unit bank
     - Low-CSPR, scaled bank
   * - As specified
     - -10.59
     - -7.79
     - -9.74
     - -1.39
   * - As specified, 2,400 cycles a bank
     - -11.01
     - -10.18
     - -10.45
     - -3.78
   * - Spike divided by 1.6 behind the scaled bank
     - -10.59
     - -10.83
     - -9.74
     - -9.42
   * - RD error not clipped
     - -10.59
     - -9.62
     - -10.10
     - -8.21
   * - RD error not clipped, 2,400 cycles a bank
     - -11.01
     - -10.58
     - -10.74
     - -9.51
   * - RD error with the exponent ``E``
     - -10.59
     - -9.65
     - -10.00
     - -8.03
   * - RD error with the exponent ``E``, 2,400 cycles a bank
     - -11.01
     - -10.69
     - -10.68
     - -9.31
   * - RD error times ``Es/Pr``
     - -10.60
     - -8.22
     - -9.67
     - -4.39

The failure of ``test_lms_gain_normalized`` is therefore not in the
normalization. Its scaled run starts 4.1 dB above the right output power,
from which RD mode recovers slowly at 14 lanes, and in the low-CSPR build
the clip of the RD error at that power removes the pull on the gain. An
error without the clip, or with the exponent, ends the stall, but neither
brings the low-CSPR run within 1 dB in 1,200 cycles. What remains is the
recovery from a start above steady state, as in the start-up tests.
``test_lms_gain_scaled_preload`` runs the same sequence with the spike
divided by 1.6, as firmware scales a preload with its bank, and so checks
the normalization alone. In the simulator it ends at -10.59 and -10.82 dB
(2-sps) and -9.74 and -9.41 dB (low-CSPR) behind the unit-power and the
scaled bank, as in the model (``make test``, ``cdc_14`` and
``cdc_lowcspr_14``).

Synthesis
---------

We synthesized ``bqk_cdc`` alone at the slow corner with the 2.5 ns clock
and the constraints of the top, with the synthesis script of the project
and ``bqk_cdc`` as its top (not a make target).

.. list-table::
   :header-rows: 1

   * - ``LANES``
     - Cells
     - Registers
     - Area (um²)
     - Worst setup slack, layout estimate
     - Worst setup slack, unbuffered netlist
   * - 14
     - 331,057
     - 50,375
     - 48,901
     - +127.5 ps
     - +188.5 ps

Synthesis builds every carry-propagate add and every multiply as a ripple
chain or an array where the clock allows, so a stage whose smallest form
only just fits ends with no margin. Before the split registers described
above, the unit at 14 lanes had 308,188 cells, 49,739 registers and an
area of 46,176 um². Its twiddle products of the first stage of the inverse
FFT left +7.2 ps by the layout estimate and -171.3 ps in the unbuffered
netlist. At 140 lanes (1,794,331 cells, 282,173 registers) they left
+1.3 ps by the estimate, and a multiply of the coefficient product left
-353.7 ps in the unbuffered netlist. The
split kept every output bit and the latency, and cost 5.9 % of area at 14
lanes. The twiddle split adds 18 to 20 registers to a general point of the
inverse FFT, and the coefficient product takes about 14 % more area, most
of it in the selection of its Booth rows.

At 14 lanes the worst path by the estimate now leaves the register of a
coefficient product for the module port (+127.5 ps). The worst path
between registers, and the worst of the unbuffered netlist, is a twiddle
product of the first forward stage, which keeps its one-cycle add
(+180.6 ps and +188.5 ps). The unit at 140 lanes has not been synthesized
alone since the split, so its own figures are those of the pieces below.
In the whole compensated 140-lane tops (``make synth`` with
``BUILD_VARIANT=2sps_cdc`` and ``lowcspr_cdc``, built for 98 % of the
period) the worst path by the estimate lies outside the compensator, and
none of the 20 worst paths of the unbuffered netlist is in it.

The pieces were also synthesized alone with two threads, at their sizes at
140 lanes, with their ports under the constraints of the top. The first
figure of each pair is the layout estimate, the second the unbuffered
netlist.

.. list-table::
   :header-rows: 1

   * - Unit
     - Before the split
     - After
     - Worst path after
   * - ``bqk_fft_product``, inverse, ``e = 106`` of 256
     - +3.3 ps, -33.5 ps
     - +284.0 ps, +228.5 ps
     - tree and low add, from the operand ports
   * - ``bqk_fft_twiddle``, the same point
     - +4.9 ps, +22.6 ps
     - +134.5 ps, +105.3 ps
     - tree and low add, from the operand ports
   * - ``bqk_fft_stage``, first inverse stage
     - +1.7 ps, -265.3 ps
     - +262.3 ps, +117.2 ps
     - tree and low add, from the butterfly registers
   * - ``bqk_fft_stage``, second inverse stage
     - +1.5 ps, -185.4 ps
     - +234.2 ps, +71.4 ps
     - tree and low add, from the butterfly registers
   * - ``bqk_fft_stage``, forward stages
     - +212.4 ps, +37.8 ps or more
     - unchanged
     - twiddle product, first stage
   * - ``bqk_fft``, inverse instance
     - +1.1 ps, -284.2 ps
     - +19.4 ps, +94.2 ps
     - butterflies of the third stage, from a twiddle register
   * - ``bqk_cdc_product``
     - +74.3 ps, -6.5 ps
     - +573.9 ps, +589.5 ps
     - sum and clamp
   * - ``bqk_cdc_bank``
     - +1.6 ps, -338.0 ps
     - +28.5 ps, +302.9 ps
     - coefficient read, from the index port

In the inverse FFT alone (729,768 cells, 124,865 registers, 1.6 % more
area than before) the worst path by the estimate is now one butterfly of
the third stage, two ripple adds behind a twiddle register of the second
stage, whose nets the estimate takes as long wires. The next path between
registers, a twiddle tree of the first stage, leaves +147.6 ps. The two
butterfly layers are a carry-propagate add each and were not split, so
they are the next limit of the unit at 140 lanes.

The coefficient read of ``bqk_cdc_bank`` alone starts at its index port,
under the input delay of the constraints, and in the top that index comes
from a register of the register block. Between registers the bank leaves
+401.6 ps. In an earlier run the bank select sat in the multiply stage,
where it left 8 ps by the estimate at 14 lanes and 49 ps at 140 lanes, so
it moved into the pre-add stage.

FFT
---

``bqk_fft`` computes one transform of ``N`` complex points in every clock
cycle. It is a fully parallel radix-2² decimation-in-frequency pipeline, so
every stage holds all ``N`` points, the reordering between stages is wiring,
and the bit-reversed result is put back in natural order by wiring at the
output. The inverse transform is the forward transform with I and Q swapped
at the input and at the output, and its ``1/N`` is a shift that the caller
applies when it rounds the result. The stages of its pipeline and its
latency are given with the compensator's, under Pipeline and latency.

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
