Known issues
============

Each item is a missed target, a failing test, a feature not yet built or
a limit of the block, with its reason.

LMS adaptation
--------------

* Six LMS tests at 14 lanes still fail, with the mode hold in, and design
  and model agree on every beat of each (``make test``). The loop gain per
  block is the same at both lane counts, so a 14-lane build adapts ten
  times as fast per symbol with ten times the gradient noise, and the same
  cases at 140 lanes are the product's figures:

  * From taps 10 dB above steady state the 2-sps build enters
    decision-directed mode after 2,994 blocks but leaves it again and ends
    1.53 dB low in gain, and the low-CSPR build does not enter it in 4,000
    blocks, 1.29 dB low (``startup_14`` and ``startup_lowcspr_14``,
    ``test_startup_above_steady_state``). At 140 lanes the same start ends
    in decision-directed mode within 0.3 dB of gain in the 2-sps build,
    1.08 dB above the float taps' MSE, and in the low-CSPR build not held,
    1.77 dB above (``make lms-startup``, row 10 dB above), because
    radius-directed mode removes the ISI slowly.
  * The low-CSPR start from a gain of 0.35 stays in radius-directed mode
    for 4,000 blocks, 1.26 dB low in gain (``test_startup_low_gain``). At
    140 lanes it enters decision-directed mode after 1,121 blocks and
    passes (``make lms-startup``).
  * The false state is left after 56 blocks (2-sps, by the power, inside
    the hold that the return to automatic starts) and 182 blocks
    (low-CSPR, by ``K`` after the hold), and decision-directed mode is
    entered again after 1,906 and 2,926 blocks but not held over the last
    300, 1.14 dB and 0.99 dB low in gain (``mode_switch_14`` and
    ``mode_switch_lowcspr_14``, ``test_false_state``). At 140 lanes both
    pass, left by ``K`` after 62 and 69 blocks and 0.66 and 0.81 dB low
    in gain (``make targets``, ``lms_target_140``,
    ``lms_target_lowcspr_140``).
  * Forced radius-directed mode at k = 6 on a clean 16-QAM link rises
    2.11 dB over 320 blocks in the 2-sps build
    (``mode_switch_14::test_rd_stability_16qam``), where the same case at
    140 lanes rises 0.51 dB (``lms_target_140``).
* ``make lms-startup`` exits 1 on seven of its 26 16-QAM rows at 140
  lanes, as before the mode hold, and on seven of its twelve 64-QAM rows
  (next item). The starts from the reset taps, 10 dB above steady state
  and at a 3T/8 delay end 1.0 to 1.8 dB above the floating-point taps'
  MSE, and forced radius-directed mode at k = 10 rises 1.00 dB on the
  2-sps link, where the frozen taps alone rise 0.72 dB over the same
  blocks. The low-CSPR starts 10 dB above steady state and at a 3T/8 delay
  change mode 8 and 14 times, at least one short span apart, because
  their ``K`` of 1.57 sits at the exit threshold, and are not in
  decision-directed mode over all of the last 100 blocks.
* LMS stability at k = 6 in decision-directed mode
  is missed in the low-CSPR build (``make targets``,
  ``target_lowcspr_140::test_lms_stability``, 1.45 dB against a limit of
  1 dB), where radius-directed mode passes (0.89 dB). k = 16 passes
  everywhere.
* Every automatic mode change starts a hold of one short span, so the mode
  switch no longer flips on every block. The compensated 2-sps throughput
  test at 14 lanes, which swaps in bare spikes every 200 to 450 blocks and
  raises the MSE thresholds, now makes 13 mode changes where it made 231
  (``make test``, ``cdc_14::test_throughput_latency``). For the tagged
  block of an apply that changes ``QAM64`` and the two blocks after it the
  ``K`` tests still read the old order's means against the new order's
  thresholds (LMS notes), so a change of order outside a hold can enter
  decision-directed mode on a stale reading.
* The 64-QAM thresholds of ``K`` (``LMS_K64``) were chosen on three 64-QAM
  links, but the 64-QAM starts do not converge. From ``i_rst_n`` with only
  the order and ``NCO_FREQ`` written, the clean 40 km link ends in
  decision-directed mode 5.5 to 6.7 dB above the floating-point taps in
  the model study, and at 14 lanes it stays in radius-directed mode for
  12,000 blocks (``make lms-startup``, ``make test``, ``qam64_14`` and
  ``qam64_lowcspr_14``, ``test_qam64_reset_start``). At 140 lanes the same
  start enters decision-directed mode only after 9,296 (2-sps) and 7,490
  (low-CSPR) blocks and does not hold it, so ``test_qam64_reset_start`` of
  ``qam64_target_140`` and ``qam64_target_lowcspr_140`` fails too (``make
  targets``). The 64-QAM false state
  ends 5.1 to 7.0 dB above the float taps in the study. Its ``K`` of 1.45 to
  1.47 lies only 0.04 to 0.06 above a healthy link's, so no entry threshold
  separates them by five standard deviations of the short span. At 14 lanes
  the low-CSPR false state lies 2.8 standard deviations above ``ENTER``. In
  16-QAM the healthy low-CSPR link lies 2.7 (140 lanes) and 1.7 (14 lanes)
  standard deviations below ``ENTER``, which delays its entry. The 16-QAM
  spans were kept, because longer ones would delay the entry that the
  40 km convergence counts.
* After a soft reset the LMS makes no tap change for 512 blocks (35,840
  symbols at 140 lanes), longer than the 30,000-symbol convergence window,
  so the convergence target holds from ``i_rst_n`` or from a bank swap
  after the hold.

Dispersion compensator
----------------------

* Behind the 80 km bank the low-CSPR build misses the convergence target
  from the firmware preload at 140 lanes, 1.25 dB above steady state at
  30,000 symbols after coming within 1 dB at 9,240 symbols (``make
  targets``, ``cdc_lms_target_lowcspr_140``), and in the model study on
  two of its five sampling phases (``make cdc-startup``, which exits 1),
  a slow drift in decision-directed mode after the swap like the 0.74 dB
  at 40 km. The 2-sps target test meets the target (+0.14 dB) but fails
  its own check that a separate model run of the link agrees within
  0.5 dB (the model ends -0.57 dB). The model study's reset start misses
  on one phase of each build (decision-directed over 99 % and 62 % of the
  last 1,000 blocks). The older tests from the reset taps end 2.54 dB (2-sps) and 7.56 dB
  (low-CSPR) above steady state against the 1 dB limit (``cdc_target_140``,
  ``cdc_target_lowcspr_140``, ``test_convergence_80km``) and stay as
  known failing. A swap of least-squares taps in decision-directed mode
  steps the output phase by up to 45 degrees, which the phase tracker
  takes slowly, so firmware should swap with the LMS in radius-directed
  mode or with phase-matched taps. The firmware helper keeps the 80 km
  response cut to the bank's span, because a fit to the signal band gave
  the float FFE only 0.09 to 0.11 dB and saturated the low-CSPR
  least-squares taps (LMS notes, Convergence behind the compensator).
* Behind a compensator bank whose mean ``|H|²`` is 2.56, the LMS
  normalization follows the power after the compensator as intended, but
  the run at k = 6 from a centre spike ends 2.71 dB (2-sps) and 8.34 dB
  (low-CSPR, still radius-directed) worse than behind the unit-power bank
  (``make test``, ``cdc_14`` and ``cdc_lowcspr_14``,
  ``test_lms_gain_normalized``). The model traces this term by term to the
  start, not to the normalization or to a saturation of the compensator:
  the same spike behind the scaled bank starts the output 1.6 times too
  high, and at that power the 12-bit clip of the radius-directed error
  removes most of the pull on the gain (22 to 35 % of the errors clipped in
  the low-CSPR build). With the spike divided by 1.6 both builds end within
  0.39 dB of the unit-power run (``test_lms_gain_scaled_preload``, which
  passes). A radius-directed error that clips at high output power is a
  weakness of the design, and the gain window does not flag a high-gain
  radius-directed state (compensator notes, Gain behind a scaled bank).
* Before the phase tracker's integrator limit the compensator's stage cost
  with a unit bank was 0.033 dB with frozen taps in the 2-sps build, close
  to the 0.05 dB budget, which the model traced to the phase tracker still
  acquiring when the frozen window opened, and with the swap a few cycles
  later the tracker drifted off lock for more than 500 blocks (``make
  cdc-stage-cost``, dispersion compensation notes). With the limit the
  same test gives -0.001 dB (``make targets``, ``test_compensator_cost``),
  but the study of the swap time was not run again.

Reconstruction and loops
------------------------

* The ADC's 28 GHz band cuts the detected intensity before the logarithm,
  which limits the reference link to about 12 dB output SNR in floating
  point (measured results).
* ``LOG_FLOOR`` resets to 1, although ``make floor-sweep`` finds 64 best
  once the AGC gain has settled (0.36 dB better on the 2-sps reference
  link and 1.37 dB on the low-CSPR one, with least-squares taps). With a
  reset of 64 a start from ``i_rst_n`` on the 2-sps reference link held an
  output MSE about 5 dB worse than at 1 (``make targets``,
  ``convergence_140``, on a revision whose reset floor was 64), because
  the AGC gain starts at 1.0 and settles near 3.9 over thousands of
  blocks. Firmware should write 64
  once ``AGC_GAIN`` has settled.
* The smallest allowed loop shifts are stable but lightly damped (3.8 dB
  of peaking for the AGC at 3 and 10.3 dB for the carrier at 2, from the
  linearized loops of the AGC and carrier notes, not from a make target).
  The loop tests run the largest shift (15) for only 1,200 to 3,000 blocks
  of its much longer time constant.

Timing and equivalence
----------------------

* The compensated 2-sps 140-lane top misses our +50 ps aim by the layout
  estimate, though it meets the period: +30.9 ps on the present RTL and
  +48.0 ps, the best figure, on the revision before the phase tracker's
  integrator limit, both on the LMS ring error, from the ring registers to
  the radius (``make synth BUILD_VARIANT=2sps_cdc``). This follows two
  attempts at the compensated tops' timing. The tap bank's saturation
  flag, which limited both compensated tops at +30.2 and +21.6 ps, is now
  registered per tap and no longer among the worst paths, and the other
  three 140-lane tops meet the aim on the present RTL (2-sps +77.0 ps,
  low-CSPR +102.4 ps, compensated low-CSPR +51.0 ps). The ring error's
  select was not pipelined, because a change to the LMS would have meant
  making every sign-off run again.
* No synthesized netlist is proved equal to its RTL as a whole, and no
  proof covers the flat netlists that were laid out against the RTL, only
  against their synthesized netlists (``make equiv``). ``make
  equiv-units`` proves a second synthesis that keeps the units. Its flat
  job, the laid-out netlist against the kept one, had no answer in 47
  minutes on the 2-sps build (one attempt). On both compensated builds of
  the present RTL it had no answer in two attempts: after about 5 minutes
  without a relation between the registers, and with the reset named
  after 21 (2-sps) and 17 minutes (low-CSPR), when the 10 GB budget ran
  out. It was not run on the low-CSPR build.
* The LMS gradient, guard, mode switch and rings have no proof. ``make
  equiv-units`` had no answer in two attempts of 30 and 60 minutes on the
  2-sps build of the revision before the mode hold (8,299, 79, 2 and 675
  points open), and these units were not run on the other builds, whose
  text and parameters for them are the same. The open-tool proof (``make
  equiv-open``, two attempts per unit where time allowed, one for the
  guard and the gradient) proved 11,318 of 14,725 outputs of the present
  RTL's kept netlist and left open every output behind a product, a
  carry-save sum or a compare of one (``dv/formal/equiv_lms``). It assumes
  that registers without reset start equal on both sides. Keeping each
  product and carry-save tree as a module of its own, so that each is
  proved alone, needs those products written as modules in the RTL, which
  was not done because a change to the LMS would have meant making every
  sign-off run again.
* Not run by ``make equiv-units`` for want of machine time: the carrier,
  the FFE's symbol slice and the LMS error part in the compensated 2-sps
  build, and the carrier at 28 lanes, the symbol slice, the LMS error part
  and the MSE in both low-CSPR builds. The 2-sps units were proved on the
  revision before the mode hold and not run again.
* The low-CSPR synthesis job of the whole top (``make equiv-synth
  BUILD_VARIANT=lowcspr``) has no answer in two attempts: stopped after 59
  minutes on the revision before the mode hold, and ended without a
  relation between the registers after 32 minutes on the present RTL. It
  had passed in 22 minutes on the revision before the output FIFO. A run
  that names the reset, which the check's message suggests, was not made
  (tools notes).
* The netlist simulation runs a second 14-lane synthesis that keeps eight
  units as modules for the testbench's probes. The equivalence check is
  run on the netlist that was laid out.

Verification
------------

* Coverage of the compensated builds counts the FFT's and bin products'
  datapath, but not their constant functions, the row-index operand
  select or the ``INVERSE`` swap, which are constant within each instance
  and carry comment pragmas with their reasons (test plan, Coverage).
  Each compensated build reaches the limit on the data of the whole run,
  and on its own suites alone 90.8 % (2-sps) and 92.0 % (low-CSPR) of
  lines (``make coverage``).
  The lines still missed there are mostly entries of constant tables (MSE
  reciprocal, exponential, demapper regions) that only other suites reach.
  One branch arm of the compensator's output saturation counts 0 although
  the condition inside it counts 17,186 hits, for a reason not found.
* The bit-exact compensator tests run at 14 lanes only, and at 140 lanes
  the targets measure the throughput and latency at the ports and compare
  the LMS figures with separate model runs.
* The proofs of the compensator's bank select replace the FFTs by their
  ports, because the proof tool's reader did not finish reading them, so
  no proof covers the FFT datapath. The tops are proved at 14 lanes only,
  the coefficient checks at 8 points only, and the top proofs' base case
  (12 cycles) does not reach the compensator, so a fault on the tag's way
  there ends as a failed induction step, not as a trace.
* The equivalence proof of the waived mutant M026 took 19 minutes on the
  retimed demapper, on a revision before the demapper's digit decode, and
  was not run on the present RTL. It runs under ``make mutants-slow`` and
  not in ``make ci``, where the row counts as waived on its reason.
* ``CDC_DATA`` reads have no wait state and rely on the APB setup cycle
  between transfers, which only simulation assertions check. No proof
  covers the coefficient port.
* The low-CSPR suites compare at the ports and the register reads, not unit
  by unit inside the top.
* The cover point of a shadow write in the cycle the apply tag is issued is
  not reachable by an APB transfer (``dv/coverage_waivers.tsv``). The
  register proof's invariant holds in that cycle too, but no formal cover
  shows the case reached.
* The formal harnesses and the counter suite's backdoor name internal
  registers of ``bqk_out``, ``bqk_regs`` and ``bqk_regs_counters``, and the
  top's instance names, so renaming them breaks those checks. The
  equivalence proof of mutant M026 ran at 2 lanes, and that of M033 on one
  8-point FFT stage.
