Test plan
=========

The block is verified against one transaction-level model per unit chain,
written from the interface specification and the unit notes without reading
the RTL. The reconstruction model covers units 1 to 5, the equalizer model
units 7 to 9, and two smaller models cover the registers and the output
buffer. Every suite starts the design from a random two-state state, drives
a reset first and runs with the RTL assertions on. A floating-point receiver
built on ``scipy.signal.hilbert`` is the accuracy reference.

Suites
------

Each suite is one line of ``dv/tests/suites.tsv`` and runs at 14 and 140
lanes. ``make test`` runs them all in parallel and records each suite's wall
time. The 140-lane target measurements are in ``dv/tests/targets.tsv`` and
run with ``make targets``.

.. list-table::
   :header-rows: 1

   * - Suite
     - Top
     - What it checks
   * - ``hilbert``
     - ``bqk_hilbert``
     - random blocks, impulses, phase wrap across the lane seam, resets and
       gaps, bit for bit against the model
   * - ``out``
     - ``bqk_out``
     - random blocks and gaps under random TREADY, stalls past 8 blocks with
       drops, discontinuity and slip flags, soft reset with TVALID high and
       TREADY low, ``i_rst_n`` under traffic, TKEEP, TLAST and the fixed
       latency, every cycle against the model
   * - ``recon``
     - ``bqk_top``
     - units 1 to 5 at their output ports every cycle: random traffic,
       intensity below zero and at the floor, phase wrap across the seam, NCO
       word change, each reset alone under traffic with an access in the
       first cycle after it, ADC gaps, AGC freeze, override and loop shift,
       counters, and the field error against the floating-point receiver
   * - ``regs``
     - ``bqk_top``
     - every register, reset values, byte strobes, PSLVERR, clamps, PREADY
       after reset, apply timing and atomicity across units, APPLY while
       busy and during soft reset, counters and interrupts, tap writes,
       snapshot, and the active bank after a swap
   * - ``equalizer``
     - ``bqk_top``
     - FFE, phase tracker, MSE, demapper, LMS and tap bank every cycle
       against the model from the NCO output on, AXI4-Stream beats under
       random TREADY, tap bank access, mode switch, freeze and leakage, tap
       saturation at both rails, guard slip, 64-QAM and rotation, each reset
       alone, and the ADC-to-LLR latency
   * - ``ffe_lms``
     - ``bqk_top``
     - the LMS engine with the tap bank on a synthetic signal forced at the
       NCO output: convergence, step limits, gaps, swap with gradients in
       flight, the four guard cases, saturation, soft reset in the loop
   * - ``review``
     - ``bqk_top``
     - behaviour on realistic links: start-up from four phases, a 30° false
       lock, a power step with the AGC frozen, the 90° rotation control,
       discontinuity after a bank swap, LMS stability at k = 6 and 16, the
       four guard cases
   * - ``target`` (``make targets``)
     - ``bqk_top``
     - throughput and latency over 10,000 cycles with swaps, mode changes,
       freeze and slips, output SNR against the floating-point receiver, and
       convergence from preloaded 40 km taps, also from a preload 4 dB above
       steady state

``make formal`` proves at 14 lanes that the output buffer never reorders,
duplicates or loses a block outside the drop rule, holds a presented beat
through a soft reset and never reports a slip on an older block, and that an
apply changes the pending set and issues its tag atomically, with a soft
reset allowed in any cycle. The same properties run as concurrent
assertions in a random simulation.

``make mutants`` applies each one-line fault of ``dv/mutants/mutants.tsv``
to a copy of the RTL and runs its catching suite.

Not yet covered
---------------

* The low-CSPR build. Its upsampler and decimator are not built, so the
  6 dB CSPR accuracy run, the 280-lane carrier estimate check (DR-7) and the
  Hilbert constants at 4 samples per symbol are planned only.
* LMS stability and convergence at 6 dB CSPR.
* ``make coverage`` holds line and branch coverage of the 14-lane suites
  at 90 % or more, but it is not part of ``make ci`` yet.
