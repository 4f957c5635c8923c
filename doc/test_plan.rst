Test plan
=========

The block is checked against one transaction-level model per unit chain,
written from the interface specification and the unit notes. The
reconstruction model covers units 1 to 5, the equalizer model units 7 to 9,
and two smaller models cover the registers and the output buffer. Every suite
starts the design from a random two-state state, drives a reset first and runs
with the RTL assertions on. A floating-point receiver built on
``scipy.signal.hilbert`` is the accuracy reference.

Suites
------

Each suite is one line of ``dv/tests/suites.tsv`` and runs at 14 and 140
lanes, with these exceptions. ``loops`` runs at 140 lanes in each build.
``counters`` and ``release`` run at 14 lanes in each build, and
``lowcspr_features`` at 14 lanes. ``regs`` also runs at 14 lanes in the
low-CSPR build, and ``startup``, ``mode_switch`` and ``cdc`` at 14 lanes
in each build (``cdc`` with ``CDC = 1``), and ``volterra`` at 14 lanes in
each build with ``VOLTERRA = 1``. ``fft`` runs at the transform sizes and
settings named in its rows.

Some tests are skipped by lane count. At 140 lanes ``equalizer`` skips its
mode switch, freeze and leakage, and tap saturation tests, and ``review``
runs only its LMS stability test, which the 14-lane run skips. The ``cdc``
suites skip the accuracy, stage cost and 80 km convergence tests, which run
at 140 lanes in ``cdc_target``. ``make test`` runs every suite in parallel
and records each suite's wall time. The 140-lane target measurements are in
``dv/tests/targets.tsv`` and run with ``make targets``.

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
       drops, isolated one-cycle stalls under continuous input up to the
       first drop at 8 held blocks, discontinuity and slip flags, soft reset
       with TVALID high and TREADY low and with reads in flight, ``i_rst_n``
       under traffic, TKEEP, TLAST and the fixed latency, every cycle against
       the model
   * - ``recon``
     - ``bqk_top``
     - units 1 to 5 at their output ports every cycle: random traffic,
       intensity below zero and at the floor, phase wrap across the seam, NCO
       word change, each reset alone under traffic with an access in the
       first cycle after it, ADC gaps, AGC freeze, override and loop shift,
       counters, and the field error against the floating-point receiver
   * - ``regs``
     - ``bqk_top`` in each build
     - every register, reset values, byte strobes, PSLVERR, clamps, PREADY
       after reset, apply timing and atomicity across units, APPLY while
       busy and during soft reset, counters and interrupts, tap writes,
       snapshot, the monitors under traffic with ``LMS_Z2`` and ``LMS_Z4``
       read while nonzero, and the active bank after a swap; in the
       compensated builds also the compensator's registers, coefficient
       writes and reads of both banks, writes refused on the bank in use,
       and the bank swap by an apply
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
       four guard cases, adaptation across a soft reset, and a guard shift
       cancelled by a soft reset
   * - ``lowcspr``
     - ``bqk_top`` with ``LOW_CSPR = 1``
     - the low-CSPR build every cycle against the chained unit models: link
       traffic with random TREADY and ADC gaps through the interpolator and
       decimator, the fixed latency, each reset alone under traffic, the log
       floor, phase wrap at the seam, NCO word change, bank swap and guard
       slips
   * - ``counters``
     - ``bqk_top`` in each build
     - each of the six counters loaded near ``2^32 - 1`` through a backdoor,
       counting its own events up to the maximum, holding there and clearing
   * - ``lowcspr_features``
     - ``bqk_top`` with ``LOW_CSPR = 1``
     - the equalizer cases of the low-CSPR build: 64-QAM with every rotation,
       snapshots at a swap, at a guard shift and while busy,
       ``CMD.CLEAR_COUNTERS`` meeting increments, tap saturation at both
       rails, freeze and leakage
   * - ``release``
     - ``bqk_top`` in each build
     - a guard slip in eight cases around a soft reset, from a slip flagged
       inside the soft reset to a slipped block held on the port, and a
       guard slip in a stall past the buffer depth, with the slipped block
       dropped and with it stored. TUSER, ``SLIP_COUNT`` and
       ``IRQ_STATUS.SLIP`` are checked against the rule of the interface
       specification, and every beat, ``o_irq``, ``o_pready`` and the
       counters against the chained models
   * - ``loops``
     - ``bqk_top``
     - the AGC and carrier loops after a 3 dB intensity step at the smallest
       and largest ``LOOP_SHIFT``, bit for bit against the model
   * - ``startup``
     - ``bqk_top`` in each build
     - the LMS at its reset settings on the reference link from taps scaled
       to a gain of 0.35 and from taps 10 dB above steady state, the power
       window's edges, a window with ``LOW`` above ``HIGH``, the return to
       radius-directed mode below the window, and 2,000 blocks of forced
       radius-directed mode, every beat against the model
   * - ``mode_switch``
     - ``bqk_top`` in each build
     - the thresholds of ``K`` at both edges and in a pattern, a QAM order
       change by an apply in mid-run, forced modes and the return to
       automatic, a soft reset with ``LMS_Z2`` and ``LMS_Z4`` reloaded after
       it, a start in the false state (gain 0.7 with junk taps, forced
       decision-directed then automatic), and forced radius-directed mode
       at k = 6 and 16 on a clean 20 dB link in 16-QAM and 64-QAM and from
       reset at 40 km, every beat and the running means against the model
   * - ``mode_hold``
     - ``bqk_top`` in each build
     - the mode hold: a short-span ``K`` below ``ENTER`` with the long-span
       ``K`` above ``EXIT`` (no exit), a lucky entry left after the hold, a
       lost signal inside a hold, a forced mode and the return to automatic
       with ``STATUS.MODE_HOLD`` read over APB, a soft reset with the spans
       filling again, and a QAM order change inside a hold, every beat,
       ``o_mode_hold`` and the running means against the model, and each
       run replayed against a hold counter built from the switch rule
   * - ``qam64``
     - ``bqk_top`` in each build
     - 64-QAM starts from ``i_rst_n`` with only the order and ``NCO_FREQ``
       written on the clean 40 km link and the short 2 km link, and a
       firmware preload ranked by the running ``K`` on the 40 km link, each
       against the float taps' gain and the MSE that the LMS then holds from
       the least-squares taps of the same run; a 64-QAM false state left into
       the constant-modulus stage; and the stage rules (an order change in
       mid-traffic, a return to automatic, a forced exit from
       decision-directed mode and a soft reset each restarting the
       constant-modulus stage, no entry from it), every beat and
       ``o_cm_stage`` in every cycle against the model
   * - ``cdc``
     - ``bqk_top`` with ``CDC = 1`` in each build
     - the compensator's output inside the top every cycle and every beat
       against the chained models: the unit bank as a pure delay of
       ``CDC_DELAY``, the 80 km link with H for 80 km, bank swaps from the
       reset bank to an 80 km bank and back (with an FFE swap in the same
       apply and next to a guard slip), LMS at k = 6 behind a bank whose
       mean ``|H|²`` is not one, gaps, ``i_rst_n`` under traffic with stale
       history, a soft reset with an access in the first cycle after it,
       product saturation with its sticky bit and interrupt, ``CDC_INDEX``
       increment and wrap, readback of both banks and the refused write to
       the bank in use, and 10,000 cycles of throughput with a fixed latency
   * - ``volterra``
     - ``bqk_top`` with ``VOLTERRA = 1`` in each build
     - the kernel registers (reset values, writable bits, the ``STEP``
       clamp, ``KERNEL_INDEX`` increment and wrap, byte strobes, reads of
       both banks, writes refused on the active bank and while
       ``APPLY_BUSY`` is set, the wider ``SNAP_INDEX`` and ``IRQ_ENABLE``),
       a preloaded kernel swapped in with ``ENABLE`` on and off, adaptation
       in forced decision-directed mode and the hold in radius-directed
       mode, the kernel's freeze, the LMS freeze and ``ENABLE`` clear and
       set again, NCO word changes with the kernel on, ADC gaps, the four
       guard shift cases with the kernel moved and ``ψ`` stepped in the
       snapshot, guard shifts and swaps while the kernel adapts, a
       coefficient driven into each rail with
       ``STATUS.KERNEL_SAT`` and its interrupt, and each reset alone under
       traffic with an access in the first cycle after it, every beat and
       every register read against the model with the kernel
   * - ``volterra_symbol``
     - ``bqk_volterra`` at 14 and 140 lanes
     - random windows, means, coefficients and phases, full-scale inputs
       and the rails of every rounding, resets and gaps, both window
       phases, with the kernel's output ``K`` and the running means of
       every block compared with a computation of the kernel notes written
       apart from the bit-exact model
   * - ``fft``
     - ``bqk_fft``
     - impulses, full-scale tones, rails, uniform and Gaussian random
       vectors, gaps in valid and resets at power-up and in mid-stream, in
       both directions, every vector against the bit-exact FFT model
   * - ``target`` (``make targets``)
     - ``bqk_top``
     - throughput and latency over 10,000 cycles with swaps, mode changes,
       freeze and slips, output SNR against the floating-point receiver, and
       convergence from a preload 4 dB above steady state on a clean link
   * - ``convergence`` (``make targets``)
     - ``bqk_top`` in each build
     - convergence on the reference link from taps for 40 km of dispersion
       alone, swapped in at a random sampling phase, against the steady
       state that the LMS keeps from the least-squares float taps
   * - ``lms_target`` (``make targets``)
     - ``bqk_top`` in each build
     - 8,000 blocks of forced radius-directed mode from the float taps, the
       start from ``i_rst_n`` with every register at its reset value, the
       false state at 140 lanes, and forced radius-directed stability at
       k = 6 and 16 in 16-QAM and 64-QAM
   * - ``lowcspr_startup`` (``make targets``)
     - ``bqk_top`` in the low-CSPR build
     - start from ``i_rst_n`` on a clean 16-QAM link (14 dB CSPR, 35 dB
       SNR against the carrier-signal beat, roll-off 0.01) with a small
       spike preloaded: at most one mode change after the first entry into
       decision-directed mode, the output MSE within 1 dB of the float
       receiver's within 8,000 cycles, and decision-directed mode held
       over 300 blocks after it, with the bit-exact model in step
   * - ``cdc_target`` (``make targets``)
     - ``bqk_top`` with ``CDC = 1`` in each build
     - throughput and latency at 140 lanes over 10,000 cycles with
       compensator bank swaps, FFE swaps, forced and automatic mode
       switches, freeze and guard slips, at the ports only. Accuracy on the
       80 km link against the float receiver with an ideal overlap-save
       compensator. The stage's cost on the 40 km link with a unit bank
       against the bit-exact model of the build without it. Convergence
       from the reset taps behind the 80 km bank
   * - ``cdc_lms_target`` (``make targets``)
     - ``bqk_top`` with ``CDC = 1`` in each build
     - convergence behind the 80 km bank from the firmware preload ranked by
       the running ``K``, and 4,000 blocks of the LMS from the least-squares
       taps on one sampling phase, each against the target and a separate
       run of the model on the same link
   * - ``qam64_target`` (``make targets``)
     - ``bqk_top`` in each build
     - the cases of ``qam64`` at 140 lanes, the reset starts over 20,000
       blocks (12,000 at 14 lanes)
   * - ``volterra_target`` (``make targets``)
     - ``bqk_top`` with ``VOLTERRA = 1`` in each build
     - accuracy with the floating-point receiver's taps and kernel loaded
       on the build's release accuracy link, and in the 2-sps build on the
       8 dB links at 0 and 40 km, each with the kernel off beside it;
       the kernel steps ``kv = 6`` and 16 in forced decision-directed mode
       from the float fit; convergence from the 40 km preload with the
       kernel at zero against the steady state held with the kernel;
       throughput and the fixed
       latency over 10,000 cycles with kernel adaptation, swaps with a
       preloaded kernel, freezes and guard slips, at the ports only

Corner cases
------------

The corner cases of the requirements are tested at the top in both builds.
The 2-sps tests sit in the suites named, and the low-CSPR tests in
``lowcspr`` and ``release``, or in ``volterra`` for the kernel.

.. list-table::
   :header-rows: 1

   * - Case
     - 2-sps build
     - Low-CSPR build
   * - intensity at or below zero
     - ``recon`` ``test_negative_intensity_and_floor``
     - ``test_floor``, also for interpolated samples
   * - phase through half a turn between the last lane and lane 0
     - ``recon`` and ``hilbert`` ``test_phase_wrap_at_seam``
     - ``test_phase_wrap_at_seam``
   * - NCO word change mid-stream
     - ``recon`` ``test_nco_word_change``
     - ``test_nco_word_change``
   * - tap slip in an output stall past the buffer depth
     - ``release`` ``test_slip_in_stall``, and ``out``
       ``test_flags_and_drops`` at the unit
     - ``test_slip_in_stall``
   * - reset under traffic with stale Hilbert history
     - ``recon`` ``test_hard_reset_under_traffic`` and
       ``test_soft_reset_under_traffic``, ``hilbert``
       ``test_resets_gaps_and_stale_history``
     - ``test_hard_reset_under_traffic`` and
       ``test_soft_reset_under_traffic``
   * - each reset alone in mid-traffic, with an access right after it
     - ``recon``, ``equalizer`` and ``volterra``
       ``test_hard_reset_under_traffic`` and
       ``test_soft_reset_under_traffic``
     - ``test_hard_reset_under_traffic`` and
       ``test_soft_reset_under_traffic``, also in ``volterra``
   * - slip around a soft reset
     - ``release`` ``test_slip_around_soft_reset``
     - ``test_slip_around_soft_reset``
   * - kernel coefficient driven past full scale (``VOLTERRA = 1``)
     - ``volterra`` ``test_saturation``
     - ``test_saturation``
   * - NCO word change mid-stream with the kernel on
     - ``volterra`` ``test_nco_word_change``
     - ``test_nco_word_change``
   * - guard slip with the kernel on
     - ``volterra`` ``test_guard_shift``
     - ``test_guard_shift``
   * - firmware write to the active bank's kernel
     - ``volterra`` ``test_registers`` and ``test_preload_and_swap``
     - ``test_registers`` and ``test_preload_and_swap``

After ``i_rst_n`` the access phase of a write falls in the first cycle after
the reset, with one wait state, and in a second run the setup phase does.
The write that clears ``CTRL.SOFT_RST`` takes the access phase of the last
soft-reset cycle, so the next transfer starts its setup phase in the first
cycle after the soft reset.

Coverage
--------

``make coverage`` runs every 14-lane suite of both builds, with and without
the compensator and with the Volterra kernel, the kernel's 14-lane unit suite
and the FFT unit suites on Verilator, merges the line and cover-point data
with ``verilator_coverage`` and writes it in lcov's format. lcov applies the
exclusions and fails the target below 90 % of the RTL's lines or of its
branches. An if or else arm, a case item and each side of a conditional
operator count as branches. Verilator 5.052 counts an if arm of a function
that ends in ``return`` as never taken, and its ``return`` line as never run,
however often it ran (seen on a small module whose arm ran 8 times), so such
arms are listed as missed even where a test takes them. The limit holds for
the merged total and for each build, where a build is the set of suites of one
file list and its total counts the RTL files of that list with the data of the
whole run. The target also prints each build's figures from its own suites
alone, which are not held against the limit.

The exclusions, each with its reason, are the lines of
``dv/coverage_waivers.tsv``:

* the package, which holds types, constants and constant functions only
* the constant functions of the Hilbert lane and of the half-band lane,
  which give and recode their coefficients and size their adder trees
  during elaboration
* the compensator's package, whose constant functions size the FFT and
  recode its twiddle constants

The target fails if a line of an excluded function ran.

Verilator counts the points of a module once for every parameter set, so
a function or a condition that is constant within an instance counts a
missed branch in every set that does not take it. Such code has coverage
switched off by ``verilator coverage_off`` and ``coverage_on`` comments in
the RTL, each with its reason:

* the constant functions of the FFT's twiddle products and of the
  compensator's bin products, which give their constants and size their
  adder trees
* the twiddle's pre-add functions, which only a root-half twiddle calls,
  with a mode fixed by its parameters
* the operand select of each twiddle product row, which depends on the
  row index alone
* the swap of I and Q at the input and output of the FFT, which follows
  ``INVERSE``

The datapath of these units stays counted. The coverage build makes the units'
signals public for the testbench's probes, but not those of the compensator's
FFTs and bin products or of the kernel's forward path, whose unit suites read
only their ports. Built this way, the C++ of the compensated 2-sps model was
126 MB, against 312 MB with every signal public. With the pragmas above, the
C++ sources and headers that ``make coverage`` generates are 112 MB for the
compensated 2-sps model and 160 MB for the compensated low-CSPR model, and 61
MB and 91 MB for the 2-sps and low-CSPR models with the kernel. Those two
models and the kernel's unit suite took 16 minutes of processor time in all
and 9 minutes on two jobs (``make coverage`` with ``COVERAGE_SUITES`` set to
the three suites), and neither model is as large as a compensated one.

The model starts from a random state, and Verilator checks the clock edge at
time 0 against it. The coverage build therefore switches the assertions on
only after the design has taken one clock edge in reset, and a suite that
never drives ``i_rst_n`` low fails.

The cover points are named cover properties, bound into the register unit, the
LMS mode switch, the tap bank, the output buffer and the top of a VOLTERRA
build in the coverage build only. The kernel's points take the enable in use
from the pending ``ENABLE`` and the FFE's tag, as the kernel does, and count
the kernel as on for a block when that enable is set and the active kernel is
not zero. ``make coverage`` prints the hits of each, and a cover point that is
not hit fails the target unless it is listed as not hit, with its reason, in
the same file.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``cover_mode_to_decision_directed``, ``cover_mode_to_radius_directed``
     - an LMS mode switch each way, outside a soft reset for the second
   * - ``cover_guard_late_phase_0`` and the three others
     - a guard shift in each direction at each window phase, which covers
       the skipped and the repeated symbol
   * - ``cover_drop_with_slip``, ``cover_drop_with_pending_slip``
     - a dropped block that carries a slip, and a further drop while that
       slip is pending
   * - ``cover_apply_in_soft_reset``
     - ``CMD.APPLY`` accepted during a soft reset
   * - ``cover_apply_while_busy``
     - ``CMD.APPLY`` while ``APPLY_BUSY`` is set
   * - ``cover_shadow_write_while_busy``, ``cover_shadow_write_with_tag``
     - a shadow write while ``APPLY_BUSY`` is set, and in the cycle the tag
       is issued
   * - ``cover_reset_during_apply``
     - ``i_rst_n`` during an apply
   * - ``cover_clear_on_increment``
     - ``CMD.CLEAR_COUNTERS`` in a cycle with a counter event
   * - ``cover_counter_at_maximum``
     - a counter read at ``2^32 - 1``
   * - ``cover_w1c_on_set``
     - a W1C write to ``IRQ_STATUS`` in the cycle a source sets the same bit
   * - ``cover_snapshot_while_busy``
     - ``CMD.SNAPSHOT`` while ``SNAP_BUSY`` is set
   * - ``cover_snapshot_at_shift``, ``cover_snapshot_at_swap``
     - a snapshot taken in the cycle of a guard shift or of a bank swap
   * - ``cover_tap_write_active_bank``, ``cover_tap_write_while_busy``,
       ``cover_tap_write_past_index``
     - refused tap writes: to the active bank, while ``APPLY_BUSY`` is set,
       and with ``TAP_INDEX.INDEX`` above 25
   * - ``cover_kernel_shift_late``, ``cover_kernel_shift_early``
     - a guard shift in each direction with the kernel on
   * - ``cover_kernel_saturation``
     - a kernel update that saturates a coefficient accumulator
   * - ``cover_kernel_word_change``
     - a change of the NCO word on a valid block with the kernel on
   * - ``cover_kernel_swap``
     - a bank swap that brings in another nonzero kernel or ``ψ`` for a block
       with ``ENABLE`` in use
   * - ``cover_k_enter``
     - a change from RD to DD by the MSE and K thresholds, which needs the
       short-span K below its ENTER threshold
   * - ``cover_k_exit``
     - a change from DD to RD by the K thresholds while the MSE is not above
       ``EXIT``
   * - ``cover_hold_power_exit``
     - a change from DD to RD by the power window in a held block
   * - ``cover_hold_forced``
     - a forced block while the hold counter is not 0
   * - ``cover_forced_radius_against_k_enter``,
       ``cover_forced_decision_against_k_exit``
     - a forced mode while the mode unit's test for leaving it (MSE, K and
       the power window into DD, MSE or K out of it) passes
   * - ``cover_stage_to_ring``, ``cover_stage_to_constant_modulus``
     - a 64-QAM stage change by ``K`` each way
   * - ``cover_stage_change_forced``
     - a 64-QAM stage change by ``K`` in forced radius-directed mode
   * - ``cover_thresh_below_minimum`` and the nine other clamps
     - a write below the limit of ``GUARD_CTRL.THRESH``,
       ``GUARD_CTRL.HOLDOFF``, ``LMS_CTRL.STEP_K`` (and above),
       ``LOG_FLOOR`` (zero and above), both ``LOOP_SHIFT`` fields, and
       ``CPR_CTRL.KP_SHIFT`` and ``KI_SHIFT``

``CMD.APPLY`` and ``CTRL.SOFT_RST`` in one transfer cannot happen, so it has
no cover point. A shadow write cannot complete in the cycle after the APPLY
write, because an APB transfer takes a setup and an access cycle, so
``cover_shadow_write_with_tag`` stays unhit in simulation. The register
proof's invariant, with an unconstrained requester, also holds in that
cycle, but no formal cover shows it reached.

Formal proofs
-------------

``make formal`` runs the proofs with SymbiYosys at 14 lanes, except the
compensator alone, which is proved at 2, 14 and 140 lanes (8, 64 and 256
points), and the LMS mode switch, which is proved at 140 lanes, where its
hold is shortest. Every proof is by k-induction or, for the mode switch, by
property-directed reachability (abc pdr), so a pass holds for every cycle and
not only to the depth. The harness keeps a model of the unit's ports, and its
properties also run as concurrent assertions in a random simulation of the
same harness (``make formal-sim-out``, ``formal-sim-regs``,
``formal-sim-tag`` and ``formal-sim-lms_mode``).

.. list-table::
   :header-rows: 1

   * - Harness
     - Properties
     - Induction depth
     - Cover depth
   * - output buffer
     - blocks leave in order, none is duplicated or lost outside the drop
       rule, flags and TKEEP follow the block, a presented beat holds
       through a soft reset, no slip is reported on an older block, and a
       block waits at most 7 cycles with TREADY high before it is accepted
       or flushed
     - 3
     - 24
   * - register unit
     - the pending set changes only with an accepted APPLY, the tag is one
       cycle per accepted APPLY, a soft reset allowed in any cycle,
       ``APPLY_BUSY`` and PREADY follow the specification
     - 12
     - 16
   * - register unit of a VOLTERRA build
     - as above, with the pending ``KERNEL_CTRL`` settings in the set, equal
       to the shadow of the last accepted APPLY, and ``KERNEL_CTRL`` read as
       written with ``STEP`` clamped to 6..16
     - 12
     - 16
   * - apply tag, whole top of each build
     - the tag reaches every unit's ``i_apply`` at the sum of the unit
       latencies of the design notes after the register unit issues it,
       and returns as ``i_apply_done`` after ``T_TAG`` (45 cycles in the
       2-sps build and 54 in the low-CSPR build), with a soft reset allowed
       in any cycle and ``i_rst_n`` clearing every tag in flight
     - 12
     - none
   * - apply tag and kernel settings, whole top of each VOLTERRA build
     - the tag arrival above at the FFE latency of 10 cycles (``T_TAG`` 48
       in the 2-sps and 57 in the low-CSPR build), the kernel's tag with the
       FFE's, ``ENABLE`` in use at the FFE and ``ENABLE``, ``FREEZE`` and
       ``STEP`` in use in the LMS engine changing only with their own tag and
       to the pending set, and the pending kernel settings held while a tag
       is in flight, so both units take the settings of one APPLY
     - 12
     - none
   * - compensator bank select, the unit alone at 8, 64 and 256 points
       and the whole top of each compensated build at 14 lanes, with the
       FFTs replaced by their ports
     - a block without the tag is computed with the bank of the block
       before it, a tagged block with the select that its apply carried,
       ``STATUS.CDC_BANK`` shows the newest block's bank, the tag reaches
       the compensator at its fixed latency with the ``CDC_CTRL`` shadow
       value, a bank changes only by a coefficient write, and no write
       lands in a bank that a block in flight uses (the last two at
       8 points), through soft resets and coefficient writes
     - 10 to 14
     - 16
   * - LMS mode hold, the mode switch alone at 140 lanes with the block
       power and the running moments replaced by free outputs, and the MSE,
       settings, applies, valid blocks and both resets free
     - a change by MSE or K comes only after the hold of the last automatic
       change or return to automatic has ended, two such changes lie at
       least 17 valid blocks apart, the hold counter equals its load less
       the valid blocks since and never exceeds it, and a held block neither
       enters DD mode nor leaves it by MSE or K
     - unbounded (abc pdr)
     - 40

The compensator's checks are also bound into the ``cdc_14`` and
``cdc_lowcspr_14`` suites (``dv/tb/bqk_cdc_tag_bind.sv``) and run in a
random simulation (``make formal-sim-cdc_tag``).

The register proof assumes that a tag returns once, and only after it left,
and the tag proof shows that it returns exactly ``T_TAG`` cycles after it
left. Together they give ``APPLY_BUSY`` high for ``T_TAG + 1`` cycles after
an accepted APPLY. In the low-CSPR build the tag harness also checks the
interpolator and the decimator. The tag harness takes several minutes to
read the top, so it has no cover run, and its simulation counts the tags that
return in each build, in a soft reset among them. In the VOLTERRA builds the
tag harness also holds the register unit's ``APPLY_BUSY`` to the tag history
(one tag in flight at most) as lemmas for the induction, and its simulation
runs the two VOLTERRA tops beside the two builds without the kernel, with
``KERNEL_CTRL`` writes added to the stimulus.

Mutants
-------

``make mutants`` applies each one-line fault of ``dv/mutants/mutants.tsv`` to
a copy of the RTL and runs the suite that the row names against it. The table
holds 59 rows: 41 over the ten units, 6 on the FFT, 6 on the rest of the
compensator and 6 on the Volterra kernel. Two of them are replaced and not
run (below). Of the 57 that run, 28 are in control logic. The upsampler's rows
name the ``lowcspr_14`` suite, the rows on the kernel's gradient
``volterra_lowcspr_14`` and the other kernel rows ``volterra_14``. These are
deliberate test bugs, never a switch in the product. A row is killed when a
test fails or an assertion fires, the testbench's cycle watchdog included. A
build error or a wall-clock time-out is no kill. ``dv/mutants/draw.py`` drew
the lines with ``shuf`` and picked each fault from a fixed list of operators,
skipping a fault that leaves the code as it was, and every row was in the
table before it was run. Lines move as the RTL is edited, so the runner looks
for a row's old text when its recorded line no longer holds it, and a row
whose text is gone fails the run until it is taken out of the table.

A survivor fails the run unless it is waived with a reason (two at most) or
has an equivalence check of its own beside the table, which the runner hands
to eqy with the RTL as gold and the mutated copy as gate. The runner uses
such a check only when its row survives. A row whose fault turns out to be
the original code stays in the table with the status ``replaced by ID:
REASON``, where ``ID`` is the row drawn in its place, and is not run.
The same status marks a row whose line was rewritten by a later change of
the RTL, so that its old text is gone: M051 reset the reduced state of the
running means, whose line changed when that state gained the order bit,
and M061 was drawn in its place by the same script on the same file and
suite (``draw.py --unit lms --suite mode_hold_14 --count 1 --seed
lms-moments-state rtl/bqk_lms_moments.sv``).

M050 replaced ``1'b0`` with ``'0`` in the reset of the running means' order
bit, which is the same code, because both write zero to every bit. Its
replacement M054 was drawn by the same script on the same file and suite
(``draw.py --unit lms --suite mode_hold_14 --count 1
rtl/bqk_lms_moments.sv``). It widens the size cast of ``mean >> X2_SHIFT``
in the clip of the mean ``|z|²`` from ``BLOCK_POWER_W - X2_SHIFT`` to
``BLOCK_POWER_W + X2_SHIFT`` bits. The shifted mean of the unsigned
``BLOCK_POWER_W``-bit input has its top ``X2_SHIFT`` bits zero, and the
assignment to ``reduced`` cuts the wider cast back, so only zero bits are
added and dropped. M054 survives ``mode_hold_14`` (6 tests pass) and is
proved equivalent on the moments unit at 14 lanes by its own check
(``dv/mutants/M054.eqy``). The proof took 593 s under ``make mutants``
with ``MUTANTS=M054`` on the RTL before the LMS products became modules of
their own. With those modules the check reads ``bqk_lms_product.sv`` as
well, and run alone it took 47 s.

The kernel's rows M055 to M060 were drawn by three calls of the script, two
rows each, on the forward path (``bqk_volterra.sv``,
``bqk_volterra_lag.sv`` and ``bqk_volterra_symbol.sv``), on the gradient
(the nine ``bqk_lms_kernel`` files) and on the kernel's part of the tap bank
(``bqk_tap_bank_kernel.sv``). The kernel lines inside ``bqk_tap_bank.sv``
are the instance of that module and the ties of a build without the kernel,
and were not drawn from. Each of the six
is killed by its suite. M060 is also caught by the tap bank's own range
assertion.

M033, the valid input of an FFT stage's twiddle product, which feeds only an
assertion, survives ``fft_64`` and is proved equivalent on one 8-point stage.
M026, the saturation compare of the demapper at ``LLR_MAX``, survives the
equalizer suite. Its proof at 2 lanes, where the compare is the same for every
symbol, takes 19 minutes, so it runs under ``make mutants-slow``, and in
``make mutants`` the row counts as waived on its reason. M045 has a proof file
of its own (``dv/mutants/M045.eqy``), but in the last ``make mutants`` run
every row from M044 to M049 was killed by its suite, so that proof was not
used.
