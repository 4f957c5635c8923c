Design notes
============

Bananaquit-KK is one pipeline on one clock. Every unit takes one block per
cycle, carries the block-valid bit and the apply tag beside its data, and
never stalls. These notes collect the numbers that hold across units. The
bit-level arithmetic of each unit is in its own notes (Ingress and AGC, Log
unit, Hilbert FIR, Field synthesis, Carrier removal, NCO mixer, Upsampler,
FFE and tap bank, LMS engine, Phase tracker, MSE estimator, Demapper,
Registers, Output buffer), which together with the interface specification
make up the specification of the block.

Number formats
--------------

``sN.F`` is a signed two's complement value of N integer bits (sign
included) and F fraction bits, ``uN.F`` the unsigned one.

.. list-table::
   :header-rows: 1

   * - Signal
     - Format
     - Between
   * - ADC code
     - u8.0
     - port, ingress
   * - intensity
     - s12.0, mean 256 (IREF) when the AGC has settled
     - ingress, interpolator, log
   * - log amplitude, 0.5 ln(I/IREF)
     - s3.9
     - log, Hilbert FIR, field synthesis
   * - phase
     - u0.12 turns, wraps
     - Hilbert FIR, field synthesis
   * - field and baseband I/Q
     - s3.7
     - field synthesis, carrier removal, NCO, decimator, FFE, LMS
   * - FFE tap
     - s6.6, 1.0 is unity gain
     - tap bank, FFE
   * - tap accumulator
     - s6.22, the tap is bits 27:16
     - tap bank, LMS
   * - tap through APB
     - s6.10, the 16 most significant accumulator bits
     - registers, tap bank
   * - soft symbol
     - s5.7, constellation points at odd integers
     - FFE, phase tracker, demapper, MSE, LMS
   * - phase tracker angle
     - u0.12 turns
     - phase tracker, LMS
   * - running MSE
     - u0.16 of the constellation energy
     - MSE estimator, LMS, registers
   * - LLR
     - s5.0, 0.5 nat per LSB, positive favours bit 0
     - demapper, output buffer

Rounding and widths
-------------------

There is one rounding rule: add half an LSB of the result, then drop the
lower bits (round half up). A value is saturated after its rounding only
where the unit notes say so. Every filter and sum keeps the exact width
before its single rounding, input bits plus coefficient bits plus the base-2
logarithm of the number of terms, rounded up (the reference thesis on
residue number system FIR filters, Chapter 6, section Hardware Required).
This gives 27 bits in the Hilbert FIR (12 + 10 + 5), 28 bits for each of
the three FFE sums, and 23 + ceil(log2(ERR_SYMBOLS)) bits for the LMS
gradient. One exception is deliberate: the FFE takes its 12-bit taps from
the accumulator by truncation, for the reason given in the FFE notes.

Hilbert constants
-----------------

The 16 constants ``C_m`` for the odd offsets ``m = 1, 3, ..., 31`` are 415,
138, 83, 59, 46, 37, 32, 27, 24, 21, 19, 17, 16, 15, 14 and 13, in units of
2^-12 turn per log unit, so the 1/2π factor is inside them. They are a
least-squares fit to the ideal transform over 0.002 to 0.498 cycles per
sample, the band edge that gave the smallest field error on a 16-QAM link
at 10 dB CSPR. The Hilbert FIR notes give the design, the offset radix-4
digits and the error figures.

Loop delays
-----------

.. list-table::
   :header-rows: 1

   * - Loop
     - Delay
   * - AGC gain
     - 7 block slots
   * - carrier estimate
     - 5 block slots
   * - phase tracker angle
     - 12 blocks
   * - noise scale from the MSE estimator to the demapper
     - 12 blocks
   * - LMS update, ``D_LMS``
     - 17 blocks, from the block whose errors are used to the first block
       that sees the new taps

The LMS notes show that the mean loop is stable at every step from 2^-6 to
2^-16 at this delay. In simulation of the whole receiver the taps drift to a
worse fixed point at 2^-6, as the LMS notes describe. The normalized
in-band loop gain at k = 6 is 0.0625, two thirds of the delayed-LMS limit of
0.095 for 17 blocks, at every lane count and CSPR.

Latency
-------

Latencies are in cycles, from a block at a unit's input to the same block
at its output. The reconstruction units from the log to the NCO run at
``RLANES`` lanes, which is ``LANES`` in the 2-sps build and ``2·LANES`` in
the low-CSPR build. Only the Hilbert FIR latency depends on the lane count.

.. list-table::
   :header-rows: 1

   * - Unit
     - 2-sps, 140 lanes
     - 2-sps, 14 lanes
     - low-CSPR, 140 lanes
     - low-CSPR, 14 lanes
   * - ingress and AGC (from the ADC port)
     - 4
     - 4
     - 4
     - 4
   * - interpolator, ``ceil(3/LANES) + 4``
     - none
     - none
     - 5
     - 5
   * - log
     - 5
     - 5
     - 5
     - 5
   * - Hilbert FIR, ``ceil(31/RLANES) + 4``
     - 5
     - 7
     - 5
     - 6
   * - field synthesis
     - 5
     - 5
     - 5
     - 5
   * - carrier removal
     - 1
     - 1
     - 1
     - 1
   * - NCO
     - 8
     - 8
     - 8
     - 8
   * - decimator, ``ceil(3/(2·LANES)) + 4``
     - none
     - none
     - 5
     - 5
   * - FFE
     - 7
     - 7
     - 7
     - 7
   * - phase tracker
     - 4
     - 4
     - 4
     - 4
   * - demapper
     - 4
     - 4
     - 4
     - 4
   * - output buffer
     - 4
     - 4
     - 4
     - 4
   * - ADC port to ``o_tdata``, ``i_tready`` high
     - 47
     - 49
     - 57
     - 58

The totals are sums of the unit latencies above. The FFE window reaches into
earlier blocks but not into later ones, so it adds no centring delay. The
apply tag travels with its block from the ingress to the demapper output.
It leaves the demapper ``T_TAG`` cycles after the register unit issues it,
where ``T_TAG`` is the latency to ``o_tdata`` less the 4 cycles of the output
buffer. ``APPLY_BUSY`` is high for ``T_TAG + 1`` cycles, counted as in the
register notes:

.. list-table::
   :header-rows: 1

   * - Build
     - ``T_TAG``, 140 lanes
     - ``T_TAG``, 14 lanes
     - ``APPLY_BUSY``, 140 lanes
     - ``APPLY_BUSY``, 14 lanes
   * - 2-sps
     - 43
     - 45
     - 44
     - 46
   * - low-CSPR
     - 53
     - 54
     - 54
     - 55

A CDC build places the dispersion compensator between the NCO (or the
decimator) and the FFE. Its latency is ``cdc_latency`` of ``bqk_cdc_pkg``:
two FFTs of ``3·ceil(log2(CDC_N)/2) - 2`` cycles each, 3 cycles of
coefficient product and one register each for the window and the output.
That is 25 cycles at 140 lanes (``CDC_N = 256``) and 19 at 14 lanes
(``CDC_N = 64``). The window only
reaches into earlier blocks, so the compensator adds no centring delay, and
its output delay of ``CDC_DELAY`` samples is part of the stream, not of the
block latency. The apply tag passes through it at the same latency, so
``T_TAG`` and ``APPLY_BUSY`` grow by the same amount:

.. list-table::
   :header-rows: 1

   * - Build
     - ADC port to ``o_tdata``, 140 lanes
     - ADC port to ``o_tdata``, 14 lanes
     - ``T_TAG``, 140 lanes
     - ``T_TAG``, 14 lanes
     - ``APPLY_BUSY``, 140 lanes
     - ``APPLY_BUSY``, 14 lanes
   * - 2-sps with CDC
     - 72
     - 68
     - 68
     - 64
     - 69
     - 65
   * - low-CSPR with CDC
     - 82
     - 77
     - 78
     - 73
     - 79
     - 74

The 64-cycle latency limit belongs to the 2-sps build without the
compensator, which keeps its figures above. The CDC figures are sums of the
unit latencies. At 14 lanes the suites ``cdc_14`` and ``cdc_lowcspr_14`` of
``make test`` measured 68 and 77 cycles, the same on both coefficient banks.

Gray mapping
------------

Per dimension, 16-QAM levels -3, -1, +1, +3 carry the labels 00, 01, 11, 10
and 64-QAM levels -7 to +7 carry 000, 001, 011, 010, 110, 111, 101, 100.
The first label bit is the sign, 1 for a positive level. A symbol's label is
its I bits followed by its Q bits, most significant first, so LLR 0 is the
I sign.
