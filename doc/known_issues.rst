Known issues
============

Each item is a missed target, a failing test, a feature not yet built or
a limit of the block, with its reason.

LMS adaptation
--------------

* Seven LMS tests at 14 lanes fail, with the mode hold and the entry
  level in, and design
  and model agree on every beat of each (``make test``). The loop gain per
  block is the same at both lane counts, so a 14-lane build adapts ten
  times as fast per symbol with ten times the gradient noise, and the same
  cases at 140 lanes are the product's figures:

  * From taps 10 dB above steady state the 2-sps build enters
    decision-directed mode after 2,620 blocks but leaves it again and ends
    1.65 dB low in gain, and the low-CSPR build does not enter it in 4,000
    blocks, 1.29 dB low (``startup_14`` and ``startup_lowcspr_14``,
    ``test_startup_above_steady_state``). At 140 lanes the same start ends
    in decision-directed mode within 0.3 dB of gain in the 2-sps build,
    1.08 dB above the float taps' MSE, and in the low-CSPR build not held,
    1.69 dB above (``make lms-startup``, row 10 dB above), because
    radius-directed mode removes the ISI slowly.
  * The start from a gain of 0.35 stays in radius-directed mode for
    4,000 blocks, 1.59 dB (2-sps) and 1.26 dB (low-CSPR) low in gain
    (``startup_14`` and ``startup_lowcspr_14``, ``test_startup_low_gain``).
    At 14 lanes the radius-directed error raises the gain slowly, and the
    2-sps run holds the running power at or below 0.76 of ``Es``, under the
    entry level of 0.78. The 2-sps test passed while decision-directed
    mode was entered at ``LOW``, after 15 mode changes, and fails since the
    entry level went in. At 140 lanes both starts enter decision-directed
    mode once, after 1,851 and 1,276 blocks, and pass (``make
    lms-startup``).
  * The false state is left after 56 blocks (2-sps, by the power, inside
    the hold that the return to automatic starts) and 182 blocks
    (low-CSPR, by ``K`` after the hold), and decision-directed mode is
    entered again after 2,076 and 2,926 blocks, held over the last 300
    blocks in the 2-sps build but not in the low-CSPR build, 1.04 dB and
    0.98 dB low in gain (``mode_switch_14`` and
    ``mode_switch_lowcspr_14``, ``test_false_state``). At 140 lanes both
    pass, left by ``K`` after 62 and 69 blocks and 0.66 and 0.79 dB low
    in gain (``make targets``, ``lms_target_140``,
    ``lms_target_lowcspr_140``).
  * Forced radius-directed mode at k = 6 on a clean 16-QAM link rises
    2.09 dB over 320 blocks in the 2-sps build
    (``mode_switch_14::test_rd_stability_16qam``), where the same case at
    140 lanes rises 0.69 dB (``lms_target_140``).
* ``make lms-startup`` exits 1 on six of its 26 16-QAM rows at 140
  lanes and on seven of its twelve 64-QAM rows (next item). The starts
  from the reset taps and 10 dB above steady state, and the low-CSPR
  start at a 3T/8 delay, end 1.0 to 1.7 dB above the floating-point
  taps' MSE, and forced radius-directed mode at k = 10 rises 1.00 dB on
  the 2-sps link, where the frozen taps alone rise 0.72 dB over the same
  blocks. The low-CSPR starts 10 dB above steady state and at a 3T/8 delay
  change mode 8 and 10 times, at least one short span apart, because
  their ``K`` of 1.56 to 1.57 sits at the exit threshold, and are not in
  decision-directed mode over all of the last 100 blocks. These changes
  are by ``K`` and the MSE, not by the power.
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
* The 64-QAM start now runs a constant-modulus stage ahead of the
  nearest-ring stage. At 140 lanes the 2-sps build meets every 64-QAM
  target, but the low-CSPR build misses two: from ``i_rst_n`` on the short
  (2 km) link it ends 1.47 dB and from the K-ranked preload 2.65 dB above
  the MSE held from the float taps (``make targets``,
  ``qam64_target_lowcspr_140``, ``test_qam64_reset_start_short`` and
  ``test_qam64_preload``). The 140-lane reset starts need the 20,000 blocks
  the tests give them: in the model they end 0.5 to 1.5 dB above the
  float taps at 12,000 blocks (``make cma-startup``, which exits 1 on its
  failing rows). At 14 lanes, with ten times the gradient noise per
  symbol, all six 64-QAM starts and preloads miss, with design and model
  in agreement on every beat (``make test``, ``qam64_14`` and
  ``qam64_lowcspr_14``): the 40 km reset starts stay in the
  constant-modulus stage (+1.74 dB in the 2-sps build, +3.64 dB in the
  low-CSPR build), the 2 km starts end 1.64 and 2.04 dB low in gain, and
  the preloads 1.15 and 1.70 dB high. In the model the 14-lane 2-sps
  starts are not held after 120,000 blocks.
* Further 64-QAM limits from ``make cma-startup``: the least-squares taps
  of the 2 km link at 20 dB CSPR need 33.3 to 36.3 in one part, past the
  tap range of 32, so the 14-lane starts saturate taps (1,131 and 1,404
  updates); forced radius-directed mode at k = 6 rises 1.00 to 1.28 dB
  against the 1 dB allowed, where the frozen taps rise 0.35 to 0.58 dB
  over the same windows; and the 64-QAM MSE register reads -18 to
  -19 dB in good and bad states alike, so ``LMS_MSE64`` keeps the
  16-QAM values and ``K`` alone separates them.
* The low-CSPR build misses the 40 km convergence target on at least one
  sampling phase. From the firmware preload at ``k = 10`` on the 40 km
  reference link of the low-CSPR kernel build's convergence test (seed
  144), with the kernel off, the release low-CSPR build ends 1.42 dB above
  the steady state over the ten blocks to symbol 30,000, in a run outside
  the make targets. On its own target link it ends 0.68 dB above
  (``make targets``, ``convergence_lowcspr_140``). The drift is in
  decision-directed mode after the swap, as behind the 80 km bank.
* The 140-lane convergence tests and the compensator's start-up study
  judge the output MSE over the ten blocks (700 symbols) that end at
  symbol 30,000, not over the 3,000 symbols that the specification
  measures, so their verdicts can differ from the specification's near
  the 1 dB limit.
* After a soft reset the LMS makes no tap change for 512 blocks (35,840
  symbols at 140 lanes), longer than the 30,000-symbol convergence window,
  so the convergence target holds from ``i_rst_n`` or from a bank swap
  after the hold.

Dispersion compensator
----------------------

* Behind the 80 km bank the low-CSPR build misses the convergence target
  from the firmware preload at 140 lanes, 1.25 dB above steady state over
  the ten blocks to symbol 30,000 after coming within 1 dB at 9,240
  symbols (``make
  targets``, ``cdc_lms_target_lowcspr_140``), and in the model study on
  two of its five sampling phases (``make cdc-startup``, which exits 1),
  a slow drift in decision-directed mode after the swap like the 0.68 dB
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

* The 140-lane syntheses of the four tops were not run on the present
  RTL, which moved every LMS product into a module, changed the ring
  errors, added the 64-QAM constant-modulus stage, the Volterra kernel
  builds and the entry level of the power window. Their figures are of an
  earlier RTL. The 14-lane layouts, their equivalence with the
  synthesized netlists and the netlist simulations are of the present
  RTL.
* The compensated 2-sps 14-lane layout keeps 5.2 ps of setup at the slow
  corner, on an APB input path through hold buffers, and was laid out
  before setup was repaired to 20 ps. The compensated low-CSPR layout
  missed by 6.3 ps on the same kind of path without that setting. Hold
  buffers against the 50 ps minimum input delay and the clock tree's
  latency take most of these paths.
* On the RTL of the last sign-off the compensated 2-sps 140-lane top
  missed our +50 ps aim by the layout estimate, though it met the period
  (+30.9 ps, on the LMS ring error, ``make synth BUILD_VARIANT=2sps_cdc``).
  With the ring errors formed from terms summed a cycle ahead, and before
  the 64-QAM stage went in, the same top gave +55.0 ps with its worst path
  in the compensator, but it was not run on the present RTL.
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
* The LMS parts (engine, mode switch, rings, guard, gradient, power and
  error part) and the top's glue are proved in all four builds with their
  products as boxes (``make equiv-units``). Of the 173 product modules of
  each build, 126, 124, 124 and 47 are proved on the present RTL. Not run
  there: 46 to 50 of the gradient's 50 scaling products in each build, the
  guard's moment products, 75 more modules of the compensated low-CSPR
  build, and the flat jobs. The
  open-tool proof that the ring error change left the rings bit for bit
  the same had no answer after 1,647 s, and that of the mode switch's
  refactor at 140 lanes after 1,200 s (the 14-lane ones and those of the
  power, guard, error and gradient passed); their identity rests on the
  suites, which show no difference from the model before the change in
  16-QAM. ``dv/formal/equiv_lms`` now takes the kept products along with
  each unit, and this was not run.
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

Volterra kernel
---------------

* In the low-CSPR kernel build the loop delay of 20 blocks puts the linear
  step k = 6 at 1.05 of the delayed-LMS bound, whatever the kernel's step,
  so that pair is unstable (``make volterra-study``, which exits 1). The
  eigenvalue spread of the FFE window is the cause: its largest
  eigenvalue is 2.66 to 2.69 times the power on the low-CSPR links, where
  the LMS notes' stability table assumed 2. The same figure puts k = 6 of
  the low-CSPR release build at 0.88 of its bound, not 0.66, which fits
  the k = 6 miss listed above. A loop delay of 19 would reach only 0.99 of
  the bound. Every pair with k of 7 or more is stable, and the 2-sps
  kernel build is stable at every pair.
* From the 40 km preload with the kernel at zero the low-CSPR kernel build
  comes within 1 dB after 9,310 symbols but drifts to 2.07 dB above the
  steady state over the ten blocks to symbol 30,000 (``make targets``,
  ``volterra_target_lowcspr_140::test_convergence``). Two runs outside the
  targets trace it to the linear loop: the same run with the kernel off
  ends 2.16 dB above, and the release low-CSPR build at the same sampling
  phase 1.42 dB above (see LMS adaptation).
* The kernel is centred on tap 12. On the 40 km links at 8 dB CSPR and
  below a kernel centred one symbol earlier gains another 0.11 to
  0.50 dB, and on the 2-sps 6 dB link at 40 km the gain spreads from 0.28
  to 0.97 dB over four seeds (``make volterra-study``).
* The kernel adapts slowly: at kv = 8 and k = 10 the averaged loop reaches
  41 to 74 % of its gain in 30,000 symbols and 90 % only after 165,000 to
  460,000 (``make volterra-study``), so firmware should preload a kernel
  for the link's CSPR. At 14 lanes kv = 6 makes the MSE swing between
  -11.5 and -6.7 dB on the 2-sps 8 dB link in a model run made outside
  the make targets, where the kernel notes give an excess MSE of 8.8 %;
  at 140 lanes kv = 6 passes.
* Neither 140-lane kernel top was synthesized: the 2-sps top was stopped
  twice for want of memory (15.0 and 17.5 GB, with other jobs on the
  machine) and the low-CSPR one was not started (``make synth
  BUILD_VARIANT=2sps_volterra``, ``lowcspr_volterra``). The FFE with the
  kernel missed our +50 ps aim alone at 140 lanes by 17.5 ps on the
  centring stage before its last change and was not run again; at 14
  lanes it is +4.8 ps inside the aim, and the LMS with the kernel +0.5 ps
  (``make synth-unit``). No kernel build was laid out, proved equivalent
  or simulated as a netlist, and the build variants have no settings for
  those targets yet.
* The kernel's gradient takes about 1,640 multipliers at 140 lanes, where
  the plan counted about 900, because every term is rotated before it
  meets the error, and it keeps its own copy of the samples (33,600 bits,
  61 register-file macros at 140 lanes) because the linear gradient's
  delay line is read two cycles too late for it. It takes the linear
  reciprocal as half the decision-directed gain factor, which holds only
  while that constant stays 2048.
* The saturation of a kernel coefficient's imaginary part is never reached
  by the tests, which drive only real parts to the rails. Verilator counts
  an if-branch of a function that ends in ``return`` as never taken, so
  the centred-term, kernel-output and increment saturation branches and
  the first-block load of the running means read as missed in ``make
  coverage`` whether they run or not.
* The apply tag's proof of the low-CSPR kernel build took 562 to 1,308 s
  against the proof tool's limit of 1,800 s (``make formal``).
* The port tables of the NCO, upsampler, FFE and LMS notes do not list the
  ports that carry the NCO phase and word and the kernel's terms and
  updates. The kernel notes give them.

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
