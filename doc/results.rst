Measured results
================

Every figure below names the make target that measured it. The limits of
the compensated builds are the targets set for the compensator option,
which repeat the release targets on the 80 km link and add a 0.05 dB
budget for the stage. The +50 ps aim of the synthesis rows is our own
margin for layout, not a requirement.

The present RTL enters decision-directed mode at 1.25 times the power
window's lower bound. On it we ran the 14-lane layouts of the four builds
without the kernel, the equivalence of each routed netlist with its
synthesized netlist, the netlist simulations, the equivalence by units of
the LMS engine's parts and products, every 140-lane target row, the model
studies, and the test suites, coverage, mutant and formal runs of ``make
ci``. The 140-lane syntheses of the four tops are of an earlier RTL,
before the LMS mode hold, the per-tap saturation flags of the tap bank,
the demapper's digit decode, the phase tracker's integrator limit, the LMS
products as modules, the 64-QAM constant-modulus stage and the entry
level, and were not run again. Rows that name an earlier revision were not
run again.

Throughput, latency and accuracy
--------------------------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Make target
   * - throughput over 10,000 cycles with bank swaps, mode changes, LMS
       freeze and guard slips
     - 2-sps: 9,951 beats in the 9,951 cycles after the pipeline filled;
       low-CSPR: 9,939 beats in 9,939 cycles; no bubble; compensated
       builds with compensator bank swaps and forced mode changes added
       (11 and 10 mode changes, 4 and 5 guard slips): no bubble in either
     - one block per clock, no bubble
     - ``make targets`` (``target_140``, ``target_lowcspr_140``,
       ``cdc_target_140``, ``cdc_target_lowcspr_140``)
   * - ADC-to-LLR latency with ``i_tready`` high
     - 2-sps: 47 cycles at 140 lanes, 49 at 14; low-CSPR: 57 at 140 lanes,
       58 at 14; with the compensator 72 and 68 (2-sps) and 82 and 77
       (low-CSPR), the same on the reset bank and an 80 km bank
     - fixed, at most 64 in the 2-sps build without the compensator
     - ``make targets``, ``make test``
   * - output SNR against the floating-point receiver with the same tap
       counts, 16-QAM, 20 dB SNR, 10 dB CSPR (2-sps) and 6 dB CSPR
       (low-CSPR), reset LMS settings
     - 2-sps: 11.59 dB against 11.56 dB with the LMS adapting, 11.57 dB
       against 11.41 dB with the taps frozen; low-CSPR: 9.71 dB against
       9.77 dB adapting, 9.67 dB against 9.69 dB frozen
     - within 0.5 dB
     - ``make targets``
   * - output SNR on the 80 km link with H for 80 km against the
       floating-point receiver with an ideal overlap-save compensator of the
       same ``CDC_N`` and H and the same tap counts, 16-QAM, 20 dB SNR,
       10 dB CSPR (2-sps) and 6 dB CSPR (low-CSPR), compensated builds
     - 2-sps: 10.81 dB, 0.05 dB below the float receiver with the LMS
       adapting (0.02 dB with the taps frozen); low-CSPR: 9.26 dB, 0.05 dB
       below (0.03 dB frozen, 0.26 dB before the integrator limit)
     - within 0.5 dB
     - ``make targets`` (``cdc_target_140``, ``cdc_target_lowcspr_140``,
       ``test_accuracy_80km``)
   * - cost of the compensator with a unit bank on the 40 km reference
       link, against the bit-exact model of the build without it on the
       same codes, registers and taps
     - 2-sps: -0.001 dB with the taps frozen, -0.003 dB adapting;
       low-CSPR: -0.002 dB and -0.008 dB (0.033 dB frozen in the 2-sps
       build before the phase tracker's integrator limit)
     - within 0.05 dB
     - ``make targets`` (``test_compensator_cost``)
   * - output SNR of the floating-point receivers on the reference link
       (16-QAM, 10 dB CSPR, 20 dB SNR, roll-off 0.1)
     - 21.6 dB with the intensity detected at 4 samples per symbol in
       30.8 GHz, 14.2 dB with the ADC's 28 GHz band and ideal
       interpolation, 12.0 dB at 2 samples per symbol, 11.7 dB with the 63
       Hilbert taps, 12.7 dB for the low-CSPR receiver with its half-band
       filters and 63 Hilbert taps (9.8 dB at 6 dB CSPR)
     - none
     - ``make targets``
   * - field error against the floating-point receiver with the same tap
       counts and filter design rule, 140 lanes
     - 2-sps -39.0 dB; low-CSPR -41.2 dB, split by stage in the upsampler
       notes
     - none
     - ``make targets``, ``make field-budget``
   * - output SNR against ``LOG_FLOOR`` with least-squares taps, reference
       links
     - best at 64 once the AGC gain has settled: +0.36 dB (2-sps) and
       +1.37 dB (low-CSPR) over a floor of 1
     - none
     - ``make floor-sweep``
   * - AGC and carrier loops at 140 lanes after a 3 dB step, smallest and
       largest shift, both builds
     - settled at the smallest shift, tracking the first-order loop at the
       largest, no limit reached, every block equal to the model
     - none
     - ``make test`` (``loops_140``, ``loops_lowcspr_140``)

LMS convergence and start-up
----------------------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Make target
   * - convergence at a step of 2^-10 from the best of eight preloads for
       40 km (two window phases, four fractional delays) ranked by the
       running ``K`` with the LMS frozen, swapped in at the link's random
       sampling phase, on the reference links
     - 2-sps: from -10.67 dB, in decision-directed mode from the swap,
       within 1 dB after 700 symbols and -11.08 dB over the ten blocks to
       symbol 30,000, 0.23 dB above the -11.31 dB held from the
       least-squares taps; low-CSPR: from -6.79 dB, decision-directed after
       51 blocks, within 1 dB after 5,390 symbols and -9.02 dB over the ten
       blocks to symbol 30,000, 0.68 dB above -9.70 dB. At another sampling
       phase the low-CSPR build ends 1.42 dB above (known issues)
     - within 1 dB of steady state, output MSE over the 3,000 symbols
       that end at symbol 30,000
     - ``make targets`` (``convergence_140``, ``convergence_lowcspr_140``)
   * - convergence from taps preloaded for 46 km on a clean 40 km link
       (14 dB CSPR, 30 dB SNR, roll-off 0.01), 2-sps
     - from 3.91 dB above steady state: within 1 dB after 21,910 symbols,
       0.84 dB above over the ten blocks to symbol 30,000
     - within 1 dB of steady state, output MSE over the 3,000 symbols
       that end at symbol 30,000
     - ``make targets`` (``target_140``)
   * - convergence at a step of 2^-10 behind the bank for 80 km from the
       best of eight firmware preloads (two window phases, four fractional
       delays in the FFE taps) ranked by the running ``K`` with the LMS
       frozen, compensated builds, 140 lanes
     - 2-sps: from -10.12 dB, decision-directed from block 44, -10.94 dB
       over the ten blocks to symbol 30,000, 0.14 dB above the -11.08 dB
       held from the least-squares taps, within 1 dB after 700 symbols.
       Low-CSPR: from -7.55 dB, decision-directed from block 51, within
       1 dB after 9,240 symbols but 1.25 dB above -9.69 dB over the ten
       blocks to symbol 30,000, so it misses (known issues). By the same
       ten-block figure, in the model study the preload meets the target on all
       five sampling phases of the 2-sps build and three of five of the
       low-CSPR build (+1.41 and +1.09 dB on the other two)
     - within 1 dB of steady state, output MSE over the 3,000 symbols
       that end at symbol 30,000
     - ``make targets`` (``cdc_lms_target_140``,
       ``cdc_lms_target_lowcspr_140``), ``make cdc-startup``
   * - the LMS at k = 10 from the least-squares taps behind the bank for
       80 km, 4,000 blocks
     - within 0.18 dB (2-sps, sampling phase 0.437) and 0.15 dB
       (low-CSPR, 1.201) of the same taps frozen at 140 lanes, and within
       0.04 to 0.12 dB on all ten phases of the model study, once the
       phase tracker's integrator is limited (before the limit one
       low-CSPR phase ended at -5.47 dB, a false frequency lock)
     - within 1 dB
     - ``make targets`` (``cdc_lms_target_140``,
       ``cdc_lms_target_lowcspr_140``), ``make cdc-startup``
   * - convergence at a step of 2^-10 from the reset taps behind the bank
       for 80 km, compensated builds
     - 2-sps: from -4.80 dB, decision-directed from block 756, 2.54 dB
       above the -10.13 dB held from the least-squares taps over the ten
       blocks to symbol 30,000; low-CSPR: from 0.55 dB, never
       decision-directed in 70,000 symbols, 7.56 dB above -9.66 dB over the
       same ten blocks. In the model study the reset start reaches
       decision-directed mode and
       holds it on four of five phases of each build
     - none since the target is measured from a preload (the tests keep
       the 1 dB limit and are listed as known failing)
     - ``make targets`` (``test_convergence_80km``), ``make cdc-startup``
   * - start from ``i_rst_n`` with every register but ``NCO_FREQ`` at its
       reset value, reference links, 140 lanes
     - decision-directed mode after 770 blocks in both builds (polled every
       250 blocks), held to the end; output gain 0.33 dB and 0.89 dB below
       the float taps'
     - decision-directed mode
     - ``make targets`` (``lms_target_140``, ``lms_target_lowcspr_140``)
   * - forced radius-directed mode from the floating-point taps, k = 10,
       8,000 blocks, 140 lanes
     - 2-sps: MSE +0.51 dB; low-CSPR: +0.42 dB; gain within 0.5 dB, no
       tap saturated
     - MSE within 1 dB, gain within 0.5 dB
     - ``make targets`` (``lms_target_140``, ``lms_target_lowcspr_140``)
   * - a false state (gain 0.7 with junk taps, forced decision-directed,
       then automatic), 140 lanes
     - left by ``K`` after 62 blocks (2-sps) and 69 blocks (low-CSPR), once
       the hold that the return to automatic starts has ended,
       decision-directed again after 606 and 919 blocks, gain 0.66 dB and
       0.79 dB below the float taps'
     - none (the test allows 1 dB)
     - ``make targets`` (``lms_target_140``, ``lms_target_lowcspr_140``)
   * - LMS at k = 6 and k = 16 from the floating-point taps, 320 blocks
     - 2-sps, 10 dB CSPR: at most 0.98 dB above frozen taps on the same
       symbols at k = 6 and 0.49 dB at k = 16; low-CSPR, 6 dB CSPR: up
       0.89 dB (radius-directed) and 1.45 dB (decision-directed, which
       fails, see known issues) at k = 6,
       0.56 dB and 0.05 dB at k = 16; forced radius-directed on a clean
       link, 140 lanes, at k = 6 and k = 16: 16-QAM +0.69 and +0.21 dB,
       64-QAM +0.43 and +0.33 dB (2-sps), 16-QAM +0.00 and +0.43 dB,
       64-QAM +0.01 and +0.36 dB (low-CSPR); no tap saturated
     - none (the tests allow 1 dB over 320 blocks at either end of the k
       range)
     - ``make test`` (``review_140``), ``make targets``
   * - LMS start-up in the model at the reset settings, both reference
       links, 4,000 blocks at 140 lanes, k = 10
     - every start reaches decision-directed mode and none settles in a
       collapsed gain or the false state; the starts from a gain of 0.35 to
       1.7, from random taps at -3 to -7 dB, a T/4 delay, the 2-sps 3T/8
       delay and the false state end within 0.5 dB of gain and 1 dB of MSE
       of the float taps; six rows miss by up to 0.7 dB (the reset taps, a
       start 10 dB above, the low-CSPR 3T/8 delay, and forced
       radius-directed mode at k = 10 on the 2-sps link, whose taps frozen
       already rise 0.72 dB over the same blocks).
       64-QAM on three links: the float taps and the preloads of the 2-sps
       links pass; the low-CSPR preload ends 3.5 dB high, and the starts
       from reset and from the false state end in decision-directed mode
       5.1 to 7.0 dB above the float taps (known issues). These 64-QAM
       rows were made before the constant-modulus stage and were not run
       again
     - none
     - ``make lms-startup`` (exits 1 on the failing rows)
   * - 64-QAM start with the constant-modulus stage from ``i_rst_n`` with
       only ``DEMAP_CTRL.QAM64`` and ``NCO_FREQ`` written on the clean 40 km
       and the short (2 km) 64-QAM links, a K-ranked preload, the stage
       rules and a 64-QAM false state, 140 lanes, present RTL
     - 2-sps: all five pass, the reset starts within the limits after
       20,000 blocks; low-CSPR: the 40 km reset start, the stage rules and
       the false state pass, the 2 km start ends 1.47 dB and the preload
       2.65 dB above the MSE held from the float taps (known issues);
       design and model agree on every beat
     - decision-directed mode, held, gain within 1 dB of the float taps',
       MSE within 1 dB of the MSE held from them
     - ``make targets`` (``qam64_target_140``, ``qam64_target_lowcspr_140``)
   * - 64-QAM start-up study with the constant-modulus stage, 140 lanes
       and 14 lanes
     - chosen: one ring at E|s|⁴/Es scaled by the output power, common-scale
       weight 1/4, ``LMS_CM64.STAGE`` = 0x16C (K 1.422), ``LMS_K64.ENTER``
       lowered to 0x16B (1.418), ``LMS_MSE64`` at the 16-QAM values; the
       stage is at most 0.52 of the decision-directed loop's stiffness in
       the ISI directions. The 140-lane reset starts end 0.5 to 1.5 dB
       above the float taps at 12,000 blocks and within 0.42 dB at 20,000;
       the low-CSPR preload ends 1.06 dB high; the 14-lane 2-sps starts are
       not held after 120,000 blocks (known issues)
     - none
     - ``make cma-startup`` (exits 1 on the failing rows)

Volterra kernel builds
----------------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Make target
   * - output SNR against the floating-point receiver with the same taps
       and kernel, 16-QAM, 20 dB SNR, on the release accuracy link of each
       build and the 2-sps links at 8 dB CSPR at 0 and 40 km
     - float minus fixed 0.04 dB (2-sps, 10 dB, 0 km), 0.01 dB (8 dB,
       0 km), 0.02 dB (8 dB, 40 km) and 0.03 dB (low-CSPR, 6 dB, 0 km);
       the kernel's gain in fixed point against the same build with the
       kernel off 0.46, 1.21, 0.99 and 0.92 dB
     - within 0.5 dB
     - ``make targets`` (``volterra_target_140``,
       ``volterra_target_lowcspr_140``)
   * - convergence from the 40 km preload with the kernel at zero, k = 10,
       kv = 8
     - 2-sps: 0.06 dB above the steady state held with the kernel over
       the ten blocks to symbol 30,000; low-CSPR: within 1 dB after 9,310
       symbols, then 2.07 dB above over the same ten blocks (known issues)
     - within 1 dB of steady state, output MSE over the 3,000 symbols
       that end at symbol 30,000
     - ``make targets``
   * - kernel step stability at kv = 6 and 16 from the least-squares taps
       and kernel, 140 lanes
     - +0.37 and +0.54 dB (2-sps), +0.47 and -0.15 dB (low-CSPR)
     - 1 dB
     - ``make targets``
   * - throughput over 10,000 cycles with kernel adaptation, swaps with a
       preloaded kernel, freeze and a guard slip; latency with ``i_tready``
       high
     - no bubble in either build; 50 cycles (2-sps) and 60 cycles
       (low-CSPR) at 140 lanes, 52 and 61 at 14
     - one block per clock; at most 64 cycles in the 2-sps build
     - ``make targets``, ``make test``
   * - 14-lane suites, every beat, register read and PSLVERR against the
       bit-exact model (preload and swap, adaptation and hold, freezes,
       enable, NCO word change, guard shifts in both directions at both
       window phases, active-bank write refused, saturation, snapshot,
       both resets with an access in the first cycle after each, register
       walks) and the forward path's unit testbench against an independent
       computation at 14 and 140 lanes
     - 10 of 10 tests in each build, 3 of 3 in each unit suite
     - every beat equal
     - ``make test`` (``volterra_14``, ``volterra_lowcspr_14``,
       ``volterra_symbol_14``, ``volterra_symbol_140``)
   * - model study on the float receiver with the shipped Hilbert and
       upsampler constants and the reset log floor
     - release figures reproduced within 0.05 dB; on the plan's eight links
       the kernel of V_MEM 3, 5 and 7 lies within 0.3 dB of the plan's
       table, gains 0.01 dB or less without the rotation and up to 0.23 dB
       less without the means; the fixed-point kernel loses at most
       0.003 dB of the float kernel's gain; at a loop delay of 20 blocks
       all 121 pairs of k and kv are stable in the 2-sps build and 110 in
       the low-CSPR build, where k = 6 is not (known issues)
     - 0.1 dB of the kernel's gain; every pair stable
     - ``make volterra-study`` (exits 1 on the low-CSPR k = 6 rows)
   * - line and branch coverage of the kernel's new units by the three
       kernel suites
     - 98.1 % of lines and 96.4 % of branches (forward path 98.1 % and
       96.7 %, gradient 99.3 % and 93.9 %, bank 96.7 % and 97.3 %); the
       five kernel cover points hit
     - 90 %
     - ``make coverage``
   * - mutants M055 to M060 on the forward path, the gradient and the bank
     - 6 killed
     - every row killed or its reason written
     - ``make mutants``
   * - apply atomicity of the kernel's settings (enable, freeze, step) in
       the register unit and along the apply tag, both kernel builds
     - proved by k-induction at depth 12
     - proved
     - ``make formal``

Verification
------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Make target
   * - test suites, present RTL
     - 343 tests in 48 suites, 14 of these tests in 8 suites known
       failing, 51 minutes of simulation in all
     - none
     - ``make test``
   * - line and branch coverage of the 14-lane suites of every build (plain,
       compensated and with the kernel) and of the FFT and kernel unit
       suites on Verilator, merged and for each build, present RTL
     - 98.8 % of lines, 98.0 % of branches merged, and the same for each
       top build on the data of the whole run. On their own suites alone
       the builds reach 98.4 % and 94.0 % (2-sps with its kernel suite),
       98.7 % and 94.3 % (low-CSPR with its kernel suite), 90.9 % and
       97.1 % (compensated 2-sps), 92.1 % and 97.2 % (compensated
       low-CSPR), 100 % (FFT) and 99.0 % and 95.5 % (kernel unit). 45 of
       46 cover points hit, among them entry and exit by ``K``, an exit by
       the power inside a hold, a forced mode inside a hold, both 64-QAM
       stage changes, and a guard shift, a saturation, a word change and a
       swap with the kernel on; the other is listed with its reason in
       ``dv/coverage_waivers.tsv``
     - 90 %
     - ``make coverage``
   * - one-line RTL faults, 59 rows, 41 over the ten units, 6 on the FFT,
       6 on the rest of the compensator and 6 on the Volterra kernel, 28 of
       the 57 that run in control logic, present RTL
     - 54 killed, 2 proved equivalent (M033, and M054, whose check took
       well under the run's limit once the LMS products are modules of
       their own), 1 waived on its reason (its proof at 2 lanes passed in
       19 minutes and runs under ``make mutants-slow``). Two rows are
       replaced and not run: M050, which was the original code, by M054,
       and M051, whose line was rewritten, by M061 (killed)
     - a survivor gets a new test or is proved equivalent, at most two
       waived
     - ``make mutants``
   * - output buffer ordering and its 4-cycle presentation rule, apply
       atomicity, saturating counters, every unit's apply at its fixed
       latency in both builds, the compensator's bank select changing
       only on the tagged block, the LMS mode hold, and a 64-QAM stage
       change only after the hold
     - proved by k-induction at 14 lanes, at depth 3 (output buffer) and
       12 (registers, apply tag); the bank select at depth 10 to 14 on the
       compensator alone at 8, 64 and 256 points and on both compensated
       tops at 14 lanes; two changes of the mode by MSE or ``K`` at least
       17 valid blocks apart, proved without a bound by PDR on the mode
       switch at 140 lanes with its statistics left free
     - proved
     - ``make formal``

Synthesis, layout and equivalence
---------------------------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Make target
   * - synthesis of the 140-lane top at the slow corner, 2.5 ns, built
       for 98 % of the period
     - RTL of the last sign-off. 2-sps: 3,665,869 cells, 435,975 registers, worst setup
       slack +77.0 ps by the layout estimate (+27.0 ps against the 98 %
       aim), on the LMS gradient scaling, and -141.7 ps unbuffered, where
       the 20 worst paths are 13 in the LMS ring error, 4 in the
       demapper's metrics, 2 in the phase tracker's normalization and 1 in
       the LMS gradient. Low-CSPR: 4,974,463 cells, 642,209 registers,
       +102.4 ps by the estimate (+52.4 ps against the aim), on the LMS
       gradient scaling, and -164.7 ps unbuffered, 14 of the 20 worst
       paths in the LMS gradient scaling, 4 in the LMS ring error, 1 in
       the FFE's symbol products and 1 in the MSE average
     - 400 MHz (aim +50 ps by the layout estimate)
     - ``make synth``, ``make synth BUILD_VARIANT=lowcspr``
   * - synthesis of the compensated 140-lane tops, the same settings
     - With the tap bank's saturation flag registered per tap. 2-sps,
       RTL of the last sign-off: 5,811,905 cells, 726,874 registers, +30.9 ps by the
       layout estimate (-19.1 ps against the aim), on the LMS ring error
       (from the ring registers to the radius), and -102.4 ps unbuffered,
       14 of the 20 worst paths in the MSE block products and average, 5
       in the LMS ring error and 1 in the LMS gradient. On the revision
       before the phase tracker's integrator limit the same top gave
       +48.0 ps, also on the ring error. Low-CSPR, RTL of the last sign-off:
       7,139,719 cells, 933,112 registers, +51.0 ps (+1.0 ps against the
       aim), on the LMS ring error, and -76.2 ps unbuffered, 11 of the 20
       worst paths in the LMS error, 8 in the ring error and 1 in the MSE
       average. The saturation flag and the compensator are among none of
       them. The 2-sps top missed the aim there, but met the period. After
       the ring error change, with every LMS product a module and before
       the 64-QAM constant-modulus stage went in, the compensated 2-sps
       top gave 5,823,927 cells, 727,302 registers and +55.0 ps (+5.0 ps
       against the aim), with its worst path in the compensator. It was
       not run on the present RTL
     - 400 MHz (aim +50 ps by the layout estimate)
     - ``make synth BUILD_VARIANT=2sps_cdc``, ``lowcspr_cdc``
   * - synthesis of the 140-lane tops with the Volterra kernel, the same
       settings
     - Not measured. The 2-sps top was stopped twice for want of memory
       (at 15.0 GB and 17.5 GB, with other jobs on the machine), and the
       low-CSPR top was not started
     - 400 MHz (aim +50 ps by the layout estimate)
     - ``make synth BUILD_VARIANT=2sps_volterra``, ``lowcspr_volterra``
   * - synthesis of the Volterra kernel's units and of the FFE and LMS
       with the kernel, each alone at 140 lanes, the same settings
     - Kernel RTL a few edits before the present one (the centring stage
       of the forward path and the 64-QAM stage of the LMS changed after
       these runs, which were not repeated, except the kernel alone and
       the FFE at 14 lanes, given last). FFE with the kernel: 3,757,437 cells (more
       than the whole 2-sps top above), 371,503 registers, +32.5 ps by the
       layout estimate (-17.5 ps against the aim), on the kernel's
       centring, from a copy of the negated mean to the pre-add of a
       centred term, and -100.7 ps unbuffered, where the 20 worst paths
       are 10 in the kernel's coefficient products and 10 in its sum. LMS
       with the kernel: 945,850 cells, 58,296 registers, +50.5 ps
       (+0.5 ps against the aim), on the kernel update's scaling, and
       -317.3 ps unbuffered, 10 of the 20 worst paths from the apply tag's
       input to the mode switch and 10 in the kernel update's scaling.
       The kernel alone: 1,880,275 cells, 174,011 registers, +68.6 ps
       (+18.6 ps), on its coefficient products, and -228.7 ps unbuffered,
       all 20 worst paths from the input window to the lag products. Its
       gradient alone: 487,925 cells, 24,125 registers, +66.4 ps
       (+16.4 ps), on the update's scaling. Its bank alone: 14,385 cells,
       3,053 registers, +56.4 ps (+6.4 ps), from the active bank to the
       accumulators. The FFE with the kernel misses the aim, but meets
       the period. On the present RTL the kernel alone gave 1,859,414
       cells, 176,388 registers and +68.6 ps (+18.6 ps), and the FFE with
       the kernel at 14 lanes 389,725 cells, 43,041 registers and +54.8 ps
       (+4.8 ps); the FFE with the kernel at 140 lanes was not run again
     - 400 MHz (aim +50 ps by the layout estimate)
     - ``make synth-unit`` with ``UNIT=bqk_ffe UNIT_PARAMETERS="LANES=140
       VOLTERRA=1"``, ``UNIT=bqk_lms UNIT_PARAMETERS="LANES=140
       FFE_LATENCY=10 VOLTERRA=1"``, ``UNIT=bqk_volterra
       UNIT_PARAMETERS=LANES=140``, ``UNIT=bqk_lms_kernel
       UNIT_PARAMETERS="LANES=140 LOOP_DELAY=20"`` and
       ``UNIT=bqk_tap_bank_kernel``; ``UNIT=bqk_ffe UNIT_PARAMETERS="LANES=14
       VOLTERRA=1"``
   * - layout of the whole 14-lane top, slow (WC) and fast (BC) corners,
       400 MHz
     - Present RTL, hold margin 40 ps. 2-sps: 507,189 cells from synthesis
       (640,644 after layout without fill and tap cells), every net routed,
       no routing violation, setup +148.0 ps and hold +96.3 ps at WC, setup
       +846.7 ps and hold +24.1 ps at BC, 40 minutes on four threads beside
       the low-CSPR layout. Low-CSPR: 639,078 cells (821,485), every net
       routed, no violation, +85.9 ps and +91.5 ps at WC, +825.0 ps and
       +20.0 ps at BC, 39 minutes
     - every net routed, no routing violation, no negative slack
     - ``make pnr``, with ``BUILD_VARIANT=lowcspr`` for the second build
   * - layout of the whole compensated 14-lane tops, the same config and
       SDC, with the hold margin of 40 ps
     - Present RTL. 2-sps: 859,570 cells from synthesis (1,139,340 after
       layout without fill and tap cells), every net routed, no routing
       violation, setup +5.2 ps and hold +69.1 ps at WC, setup +775.8 ps
       and hold +12.5 ps at BC, 22 minutes on six threads. Low-CSPR:
       991,922 cells from synthesis (1,285,805), every net routed, no
       violation, +55.6 ps and +53.2 ps at WC, +811.1 ps and +7.9 ps at BC,
       19 minutes, on the second attempt, with setup repaired to 20 ps
       (``SETUP_SLACK_MARGIN``). The first attempt, without that setting,
       missed setup at WC by 6.3 ps on one path from the APB input
       ``i_pstrb`` into a shadow register through 51 hold buffers. The
       other three tops were laid out before the setting went in
     - every net routed, no routing violation, no negative slack
     - ``make pnr BUILD_VARIANT=2sps_cdc``, ``lowcspr_cdc``
   * - equivalence of the routed 14-lane netlist with its synthesized
       netlist
     - proved for all four builds on the present RTL, each on the layout
       in the rows above: 2-sps 128,022 points (23 s), low-CSPR 169,472
       (40 s), compensated 2-sps 228,958 (28 s) and compensated low-CSPR
       (second attempt) in 25 s
     - proved
     - ``make equiv EQ_JOBS=layout`` with each ``BUILD_VARIANT``
   * - equivalence of the synthesized 14-lane netlist with its RTL
     - Unit by unit on a second synthesis of each build that keeps the
       units as modules, with the top's glue proved with the units as
       boxes. This proves the kept netlist, not the flat one that was laid
       out. The flat job against the kept one had no answer on the 2-sps
       build and on both compensated builds (known issues). 2-sps, on the revision before the mode hold: 17
       of 21 unit modules and the glue proved. Compensated 2-sps, RTL of
       the last sign-off: the glue, the compensator with its FFTs, 6 FFT stages, bank and
       64 bin products, and 14 other units proved. Low-CSPR and compensated
       low-CSPR, RTL of the last sign-off: the glue, the interpolator, decimator, and
       the log, Hilbert FIR, field and NCO at 28 lanes (the field and, in
       the low-CSPR build, the NCO in a second attempt with 6 GB), 9 other
       units, and
       in the compensated build the compensator's 74 modules, proved. No
       unit that ran was left without a proof, but the LMS gradient, guard,
       mode switch and rings (no answer in two attempts on the 2-sps build)
       and a few units listed under known issues were not run. Low-CSPR
       synthesis job of the whole top: no answer in two attempts
     - proved
     - ``make equiv-units`` with each ``BUILD_VARIANT``, ``make
       equiv-synth BUILD_VARIANT=lowcspr``
   * - the four LMS units without an answer, proved with open tools word by
       word on the kept 2-sps netlist of the RTL of the last sign-off, both sides cut at
       matched registers
     - 11,318 of 14,725 outputs proved, none found different; the open
       words are products, carry-save sums and the compares that take them
       (mode switch 136 open, guard 160, rings 61, gradient 3,050)
     - proved
     - ``make equiv-open`` (not in ``make ci``)
   * - equivalence of the LMS parts with every product kept as a module,
       present RTL, 14 lanes
     - the engine, mode switch (with the entry level's product as a box),
       rings, guard, gradient, power and error part and the top's glue
       proved in all four builds with their products as boxes (the
       gradient in 151 s, 93 s, 59 s and 52 s). Of the 173 product modules
       of each build 126, 124, 124 and 47 proved, the entry level's
       product in each, from the unit jobs with the clock taken out by
       hand, before the unit script named no clock for a unit without one.
       Not run: 46 to 50 of the gradient's 50 scaling products (200 to
       345 s each), the guard's moment products, and 75 more modules of
       the compensated low-CSPR build. The flat jobs were not run
     - proved
     - ``make equiv-units EQ_UNITS_JOBS=units`` with ``EQ_UNITS_ONLY`` set
       to the LMS parts and each ``BUILD_VARIANT``
   * - a synthesized 14-lane netlist in simulation
     - Present RTL. 2-sps (518,380 cells): the equalizer suite's latency
       test passes. Low-CSPR (649,955 cells): the low-CSPR suite's latency
       test passes. Compensated 2-sps (849,013 cells): the unit bank and
       80 km link test passes, 810 blocks at the compensator's ports and
       808 beats equal to the model. Compensated low-CSPR (983,697 cells):
       the same test passes, 818 blocks and 816 beats equal to the model.
       Started from unknown state, each netlist leaves 16 reset cycles with
       every control output known. The tests took 132 s, 252 s, 613 s and
       674 s of simulation
     - one top-level test, control outputs known after reset
     - ``make gatesim`` with each ``BUILD_VARIANT``
