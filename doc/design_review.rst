Design review
=============

The plan was checked against the requirements before design work, from the
requirements and the plan alone. A second reading of the plan against the
requirements added DR-13 to DR-17. Reading the landed design, its tests and
its known issues added DR-18 to DR-20. Working the low-CSPR extension and
the loop changes case by case through the changed specification added
DR-21 to DR-25. A check of the radius-directed change, the output prefetch
and the dispersion compensation option added DR-26 to DR-30, and the
measurements of the same changes added DR-31 to DR-33. A check of the mode
switch statistic and the gain-neutral radius-directed error added DR-34 to
DR-39, and a check of the mode hold and of the convergence measurement
behind the 80 km bank added DR-40 to DR-43. A check of the plan of the
second-order Volterra kernel and of the 64-QAM start added DR-44 to DR-48.
Each row gives the failing case, its severity, the fix or the reason for
none, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Radius-directed start-up with the phase tracker held at zero never
       reaches the MSE threshold when the constellation is rotated (15° of
       static rotation leaves 16-QAM at about -11.5 dB), so the receiver
       stays in radius-directed mode.
     - high
     - The phase tracker runs in both LMS modes, and its angle and
       integrator carry through every mode switch.
     - ``review_14``, start-up from 0°, 20°, 45° and a random phase, each
       reaching decision-directed mode within 1,000 blocks on a 14 dB CSPR
       link.
   * - DR-2
     - The FFE window phase was held apart from the taps it was trained
       with, so a guard shift followed by a soft reset, a bank swap or a
       snapshot restore ran taps at the wrong phase, half a symbol off.
     - high
     - ``p`` is a field of each tap bank. It is written with a preload,
       moves only with its own bank, swaps with it, survives a soft reset
       and is part of the snapshot.
     - ``equalizer_14`` tap bank access and snapshot readback, ``ffe_lms``
       swap with gradients in flight and soft reset in the loop, bit for bit
       against the model.
   * - DR-3
     - The guard moved ``p`` the wrong way, so every one of the four
       (direction, ``p``) cases flagged a slip wrongly or missed one.
     - high
     - With ``w'_t = w_{t+s}`` the window phase becomes ``p - s``. A shift
       with ``s = +1`` at ``p = 0`` skips one symbol, and ``s = -1`` at
       ``p = 1`` repeats one.
     - ``ffe_lms`` guard cases against the model, and ``review_14`` guard
       cases on SLIP_COUNT and the TUSER slip bit.
   * - DR-4
     - With the output buffer full, a slip on a dropped block was reported
       on the next block emitted, which is eight blocks older than the slip.
     - high
     - The discontinuity and slip flags are attached when a block is
       written into the buffer, so a slip from a dropped block travels on
       the next block written.
     - ``out`` testbench with stalls past the buffer depth, and the formal
       property that a slip never appears on an older block.
   * - DR-5
     - A soft reset cleared an apply tag in flight, so some units took the
       new settings, others did not, and ``APPLY_BUSY`` never cleared.
     - high
     - The apply tag and the pending set are reset only by ``i_rst_n``, and
       the tag keeps moving through a soft reset.
     - ``regs`` apply tests with soft resets during an apply, and the formal
       apply proof with a soft reset free in every cycle.
   * - DR-6
     - A soft reset dropped ``TVALID`` in the middle of a handshake, which
       AXI4-Stream does not allow.
     - medium
     - A presented beat is held until it is accepted and the rest of the
       buffer is flushed. The next block written carries the discontinuity
       flag.
     - ``out`` testbench, soft reset with ``TVALID`` high and ``TREADY``
       low, under the handshake assertions, and the formal hold property.
   * - DR-7
     - In the low-CSPR build the carrier tracker compared a 280-lane sum
       with 140 times its estimate and settled at twice the carrier.
     - high
     - Every per-block sum in units 2 to 5 is compared with ``RLANES``
       times its estimate. The RTL takes the lane count of its own input.
     - ``recon`` carrier estimate against the model at ``RLANES = LANES``,
       ``loops_lowcspr_140`` carrier level at 280 reconstruction lanes in
       every block against the model, and ``lowcspr_140`` at the ports.
   * - DR-8
     - At a step of 2^-10 the LMS missed the 30,000-symbol target, k = 6
       was unstable, and the radius-directed error had about 20 times the
       decision-directed gain.
     - high
     - Normalized gradient, per-format radius-directed constant,
       ``D_LMS`` of at most 20 blocks, shift-and-add rotation of the
       decision, and a stability analysis for every k from 6 to 16.
     - ``make targets`` convergence run from 40 km taps, ``review_140``
       stability at k = 6 and k = 16 at 10 dB CSPR, and ``make targets``
       (``target_lowcspr_140``) at 6 dB CSPR. At k = 6 ``review_140``
       passes with an MSE rise of 0.98 dB. The decision-directed case of
       ``target_lowcspr_140`` fails with a rise of 1.45 dB and is in the
       known-issues list.
   * - DR-9
     - A guard threshold below half a sample shifts back and forth, slipping
       and discarding gradients at every hold-off.
     - medium
     - The threshold is at least 0.75 sample, and a smaller write is stored
       as 0.75.
     - ``regs`` clamp test, and the ``review_14`` guard cases at the
       smallest threshold.
   * - DR-10
     - The layout exceeds 40,000 cells even at 14 lanes.
     - medium
     - The 40,000-cell figure is where reduced sizes or unit-by-unit layout
       become allowed, not a ceiling. Whole-build layout at 14 lanes, unit
       by unit from the same configuration as the fallback.
     - ``make pnr``, see Measured results for how far it was run.
   * - DR-11
     - Simulating the 140-lane top would exceed the CI time aim.
     - medium
     - Every event sequence also runs at 14 lanes, the 140-lane runs are
       shorter, and every suite records its wall time.
     - Wall times recorded by ``make test``.
   * - DR-12
     - The output buffer takes 2 to 3 cycles through a synchronous RAM, not
       the 1 cycle budgeted.
     - low
     - The budget allows 2 cycles. Since DR-27 the buffer takes 4.
     - ``out`` latency of 4 cycles, and the ADC-to-LLR latency of 47 cycles
       at 140 lanes (``make targets``) and 49 at 14 lanes (``equalizer``).
   * - DR-13
     - At 140 lanes the gradient sums 10 errors, so at k = 6 the delayed
       loop gain is past the delayed-LMS limit for ``D_LMS`` near 20, while
       14-lane tests with one error a block pass.
     - high
     - The gradient is divided by ``ERR_SYMBOLS`` and by the measured
       power, so the in-band gain at k = 6 is 0.0625 against the limit of
       0.095 for ``D_LMS`` = 17 at every lane count.
     - ``review_140`` stability at k = 6 and k = 16 with ten error symbols a
       block. The loop stays bounded, and at k = 6 the MSE drifts 0.98 dB,
       inside the test's 1 dB limit.
   * - DR-14
     - The decision-directed phase detector has a false lock near 28° for
       well-equalized 16-QAM, where the MSE stays near -11 dB, so the switch
       to decision-directed mode never happens.
     - high
     - In radius-directed mode the phase loop is driven only by corner
       points, measured against their quadrant's diagonal.
     - ``review_14`` start from a 30° rotation with converged taps, reaching
       decision-directed mode below -16 dB.
   * - DR-15
     - Normalizing by ``1 - Â²`` reaches zero or goes negative after a
       0.4 dB power rise with the AGC frozen, and the LMS then destroys good
       taps.
     - high
     - The gradient is normalized by a running average of the measured
       power of the carrier-free FFE input, clamped to a positive minimum.
     - ``review_14`` power steps of 0.4 dB and 2 dB with the AGC frozen
       (``test_power_step_frozen_agc``), each of which must hold
       decision-directed mode with the MSE within 1 dB. Both steps pass.
   * - DR-16
     - The constellation can lock at any multiple of 90°, which no
       detector can see, so every Gray label can be wrong with perfect MSE.
     - high
     - A shadowed rotation of 0°, 90°, 180° or 270° before the demapper
       (``DEMAP_CTRL.ROTATION``). Firmware steps it until the FEC frame
       locks.
     - ``equalizer`` rotations against the model, and ``review_14``, where
       exactly one rotation matches the transmitted labels.
   * - DR-17
     - A bank swap back to taps saved before a guard slip repeats or skips a
       symbol, and neither TUSER flag marks it.
     - medium
     - The first block equalized after every bank swap carries the
       discontinuity flag, and a drop carries it to the next block written.
     - ``review_14`` discontinuity after swaps and across a stall with
       drops, and ``equalizer`` swaps against the model.
   * - DR-18
     - The AGC and carrier loops compared a block sum with the lane count
       times the target, so their gain per block grew with the lane count.
       At 140 lanes a ``LOOP_SHIFT`` of 0 drove the AGC gain to its limit.
     - high
     - Each loop error is normalized to a per-sample mean by a constant
       reciprocal of the lane count it sums over (``RLANES`` for the
       carrier). Shifts that are unstable with the loop delay are clamped
       at the register (AGC below 3, carrier below 2).
     - ``loops_140`` and ``loops_lowcspr_140``, smallest and largest shift
       after a 3 dB step, bit for bit against the model; ``recon`` and
       ``regs`` suites.
   * - DR-19
     - In the low-CSPR build the NCO advanced ``RLANES·F`` per block with a
       lane step of ``F``, so ``NCO_FREQ`` meant twice the offset it means
       in the 2-sps build.
     - high
     - At ``RLANES`` the lane step is ``F/2``, kept exact by one more
       fraction bit, and ``F`` is signed and sign-extended.
     - ``lowcspr_14`` and ``lowcspr_140`` NCO word changes, including
       negative words, bit for bit against the model.
   * - DR-20
     - An LMS update or guard shift presented in the first soft-reset cycle
       was still applied, and forced decision-directed adaptation at k = 6
       across a soft reset took good taps from -11.5 dB to -7.8 dB MSE while
       the carrier estimate restarted from zero.
     - high
     - The tap bank refuses updates and shifts during a soft reset, and the
       LMS makes no tap change for 512 valid blocks after it.
     - ``review_14`` adaptation across a soft reset, within 1 dB of the MSE
       before it, and the hold bit for bit in ``ffe_lms`` and ``review``.
   * - DR-21
     - A soft reset restarted the AGC at unity gain. With a settled gain of
       4 the AGC needs about 2,000 blocks, so after the 512-block hold the
       field is still 3.8 dB low and forced decision-directed adaptation
       pulls good taps toward a false equilibrium.
     - medium
     - The AGC gain is kept through a soft reset, because it describes the
       optical input level. ``i_rst_n`` still resets it.
     - ``recon`` and ``lowcspr`` soft reset under traffic, bit for bit
       against the model.
   * - DR-22
     - ``CPR_CTRL`` accepted any ``KI_SHIFT``. With the phase loop delay of
       12 blocks, ``KP_SHIFT`` 4 with ``KI_SHIFT`` 7 or less is unstable.
     - medium
     - Writes are clamped to ``KP_SHIFT`` of at least 3 and ``KI_SHIFT`` of
       at least the larger of 8 and ``KP_SHIFT + 4``, the region where the
       roots of the loop stay inside the unit circle.
     - ``regs_14`` and ``regs_140`` write and readback against the model.
       The region rests on the small-signal loop and was not simulated.
   * - DR-23
     - At 140 lanes the 512-block hold after a soft reset is 35,840
       symbols, longer than the 30,000-symbol convergence window.
     - medium
     - None. The convergence figure holds from ``i_rst_n`` or from a bank
       swap after the hold, as the LMS notes state.
     - Not tested. Listed in the known issues.
   * - DR-24
     - The apply-tag count, ``APPLY_BUSY`` time and ADC-to-LLR latency were
       given for the 2-sps build only.
     - medium
     - The design notes give both builds.
     - ``lowcspr_14`` and ``lowcspr_140`` latency and ``APPLY_BUSY`` checks.
   * - DR-25
     - A slip decided just before a soft reset is carried by the FFE to the
       first block after it, which the interface said was discarded.
     - low
     - The interface now states what the design does. A slip whose block
       is already past the FFE when the soft reset starts is still counted
       but loses its flag.
     - ``release_14`` and ``release_lowcspr_14``
       (``test_slip_around_soft_reset``), eight cases around a soft reset
       against the rule of the interface specification. When the slipped
       block is past the FFE at the start of a long soft reset, no beat
       carries the slip flag, and ``SLIP_COUNT`` and ``IRQ_STATUS.SLIP``
       still count the slip.
   * - DR-26
     - The nearest-ring error has a second stable output gain near 0.35,
       where every symbol falls inside the inner ring. A start-up with much
       ISI settles there first, and the MSE against the decisions then reads
       lower than at convergence, so an MSE threshold alone switches to
       decision-directed mode in the collapse and stays.
     - high
     - The radius-directed error carries a common-scale term, twice the
       block power's distance from ``Es``, and entering decision-directed
       mode also needs the running power at the entry level of
       ``LMS_POWER_WINDOW``. A power below the window sends the engine
       back.
     - ``startup_14`` and ``startup_lowcspr_14`` (gain 0.35, a start 10 dB
       above steady state, the window edges, forced radius-directed mode),
       ``lms_target_140`` and ``lms_target_lowcspr_140`` (8,000 blocks of
       forced radius-directed mode, start-up from ``i_rst_n``) and
       ``make lms-startup``. At 14 lanes the starts with much ISI and both
       gain-0.35 starts fail and are listed in
       ``dv/tests/known_failing.tsv``.
   * - DR-27
     - A prefetch that reads ahead of ``i_tready`` loses its data after a
       one-cycle stall, so three entries go per stall, ``o_tvalid`` drops
       for two cycles and the third isolated stall under continuous input
       drops a block.
     - medium
     - Reads are issued from registered state against a credit count into a
       4-entry flop FIFO at the port, whose entries count within the 8
       blocks. ``i_tready`` pops only the FIFO, and a soft reset cancels the
       reads in flight.
     - ``out_14`` and ``out_140`` (isolated one-cycle stalls, soft resets
       with reads in flight), the output buffer proof with the 4-cycle
       presentation rule (``make formal``) and the latency tests.
   * - DR-28
     - The 14-lane builds with dispersion compensation are about 190,000
       cells larger than the plan first said, because the unit scales with
       ``CDC_N``, not ``LANES``.
     - medium
     - The plan states the sizes and keeps whole layouts at 14 lanes, with
       ``bqk_cdc`` alone at a layout-only ``CDC_OVERLAP`` of 16 as the
       fallback.
     - ``make pnr BUILD_VARIANT=2sps_cdc`` and ``lowcspr_cdc``: both
       whole 14-lane tops (855,573 and 989,914 cells from synthesis) were
       laid out from the release config and SDC, with the hold margin
       raised to 40 ps, with every net routed, no routing violation and no
       negative slack at either corner, so the fallback was not needed.
   * - DR-29
     - A reset bank with no delay and loaded banks with a delay in H would
       repeat 29 symbols at the first swap, with no flag.
     - medium
     - Every bank, the reset bank included, delays the stream by exactly
       ``CDC_DELAY``, and H is centred on zero.
     - ``cdc_14`` and ``cdc_lowcspr_14`` (``test_unit_bank_and_link``,
       ``test_bank_swap``, ``test_swap_next_to_slip``): swaps from the reset
       bank to an 80 km bank and back, every block against the model of the
       bank it was computed with, and the latency on both banks.
   * - DR-30
     - A bank with a mean ``|H|²`` other than one would change the LMS loop
       gain if the power were measured before the compensator.
     - low
     - The LMS measures the power of the FFE input blocks, which in a
       compensated build is after the compensator.
     - ``cdc_14`` and ``cdc_lowcspr_14`` (``test_lms_gain_normalized``):
       LMS at k = 6 with a bank whose mean ``|H|²`` is not one, bit for bit
       against the model. The normalization follows the power after the
       compensator, but in both builds the run behind the scaled bank ends
       more than the allowed 1 dB above the run behind a unit-power bank,
       because it starts from the same spike, 1.6 times too high, and the
       clip of the radius-directed error removes the pull on the gain.
       Both runs are listed as known failing. ``test_lms_gain_scaled_preload``
       scales the spike with the bank and passes in the low-CSPR build
       (-9.74 and -9.41 dB) and matches the model in the 2-sps build
       (-10.59 and -10.82 dB).
   * - DR-31
     - The floating-point receiver's half-band interpolator had a pass band
       edge four times the design's and no unit-gain constraint at DC, so
       the low-CSPR field error against it read -18.1 dB.
     - medium
     - The floating-point receiver designs its filters by the upsampler's
       own rule in floating point.
     - ``make field-budget`` (the bit-exact chain at -41.2 dB of field
       error against the corrected receiver) and the field error row of
       ``make targets``.
   * - DR-32
     - The reset ``LMS_MSE_ENTER`` and ``LMS_MSE_EXIT`` (-16 and -12 dB)
       were never reached on the reference links, whose equalized MSE is
       about -12 dB, so the LMS stayed in radius-directed mode at reset.
     - high
     - The reset values are -11 and -9 dB, which the power window makes
       safe against a collapsed gain.
     - ``lms_target_140`` and ``lms_target_lowcspr_140``
       (``test_reset_startup``): both builds reach decision-directed mode
       from ``i_rst_n`` with every register but ``NCO_FREQ`` at its reset.
   * - DR-33
     - A reset ``LOG_FLOOR`` of 64, the best floor of the sweep with a
       settled AGC, clamps much of the signal while the AGC gain settles
       after ``i_rst_n``, and a start from reset on the 2-sps reference link
       held an output MSE about 5 dB worse than at a floor of 1.
     - medium
     - The reset stays 1, and the log notes tell firmware to write 64 once
       the AGC gain has settled.
     - ``make floor-sweep``, and ``convergence_140`` at the reset floor of
       1 and on a revision whose reset floor was 64.
       How much of the loss comes from the AGC transient was not measured.
   * - DR-34
     - The running MSE is measured against the decisions and folds, so a
       decision-directed state at a gain of 0.7 with junk of 0.16 ``Es``
       reads -11.6 dB inside the power window, below the entry threshold,
       and the engine enters and keeps decision-directed mode in it.
     - high
     - The switch also needs the normalized fourth moment
       ``K = E|z|⁴/(E|z|²)²`` of the FFE output below ``LMS_K16`` or
       ``LMS_K64.ENTER`` over the short span, and ``K`` above ``EXIT`` over
       the long span sends the engine back. The running means are readable
       as ``LMS_Z2`` and ``LMS_Z4``.
     - ``mode_switch_14`` and ``mode_switch_lowcspr_14`` (``test_false_state``,
       ``test_k_edges``, ``test_k_edges_pattern``), ``lms_target_140`` and
       ``lms_target_lowcspr_140`` (``test_false_state``), and the false-state
       row of ``make lms-startup``. The state is left by ``K`` within 41 to
       56 blocks in every run. The 140-lane runs then converge, and the
       14-lane runs end 1.25 to 1.36 dB low in gain (known issues).
   * - DR-35
     - Nearest-ring errors on fixed rings push the gain down with noise, so
       radius-directed mode settles near a gain of 0.75 at the reference
       links' SNR, next to the false state.
     - high
     - The rings are scaled by the output power, and once per block the
       component of the ring errors along ``z`` (the ring offset) is
       removed, so the common-scale term alone sets the gain. At 14 lanes
       the offset and the power are averaged over as many symbols as one
       140-lane block holds.
     - ``startup_14`` and ``startup_lowcspr_14`` (``test_forced_rd``,
       ``test_startup_low_gain``), ``lms_target_140`` and
       ``lms_target_lowcspr_140`` (``test_forced_rd``) and the forced
       radius-directed rows of ``make lms-startup``. The low-CSPR gain-0.35
       start fails (1.26 dB low in gain) and is listed as known failing.
   * - DR-36
     - A radius-directed error set for decision-directed speed on the
       reference links is two to four times stiffer on a clean link or in
       64-QAM, which makes ``k = 6`` and 7 unstable.
     - high
     - The radius-directed gain comes from a table indexed by the long-span
       ``K``, the radius-directed step is at least ``k = 8``, and the LMS
       notes extend the stability table to radius-directed mode for ``K``
       from 1.32 to 2 in both orders.
     - ``mode_switch_14`` and ``mode_switch_lowcspr_14``
       (``test_rd_stability_16qam``, ``test_rd_stability_64qam``,
       ``test_rd_stability_from_reset``), ``lms_target_140`` and
       ``lms_target_lowcspr_140`` (the same cases at 140 lanes). The
       16-QAM case at 14 lanes (2-sps, 2.11 dB) misses the 1 dB limit and
       is listed as known failing. The 2-sps 64-QAM case at 140 lanes rose
       1.83 dB before the step floor was raised and now passes at +0.36 dB
       (``make targets``).
   * - DR-37
     - A start far above steady state reads ``K`` near 1.8, and with a
       64-block running ``K`` the entry fires only at the end of the
       30,000-symbol window.
     - medium
     - The entry uses the short span (about 1,000 symbols) and the exit the
       long span (about 4,000 symbols). Firmware ranks preloads for 40 km
       by the running ``K`` with the LMS frozen before it swaps one in.
     - ``convergence_140`` and ``convergence_lowcspr_140``, which report the
       block of the entry (0 and 51 blocks after the swap). Both pass.
   * - DR-38
     - Spans counted in blocks average ten times fewer symbols at 14 lanes,
       so the 14-lane tests would switch on noise that the 140-lane build
       never sees.
     - medium
     - Every span of the switch is defined in symbols, with its shift given
       for 14 and 140 lanes, and at 14 lanes the ring offset and the ring
       scale are averaged over the symbols of one 140-lane block.
     - The 14-lane ``startup`` and ``mode_switch`` suites and the 140-lane
       ``lms_target`` runs with the same thresholds, and the ``--lanes 14``
       run of the start-up study.
   * - DR-39
     - A plateau rule without a tolerance fails about half of the
       converged runs, because two averages of one converged state differ
       by about 0.035 dB rms.
     - medium
     - The target is the requirements' own: the MSE averaged over the
       blocks just before symbol 30,000 within 1 dB of the steady state
       that the LMS holds from the least-squares taps.
     - ``convergence_140`` and ``convergence_lowcspr_140``.
   * - DR-40
     - A reload of the long-span means at an entry locks in a lucky entry,
       and a hold of one long span after it lets a false or stalled state
       stay for 64 to 103 blocks at 140 lanes.
     - high
     - No reload. Leaving on ``K`` needs the long-span ``K`` above ``EXIT``
       and the short-span ``K`` above ``ENTER``, and every automatic change
       starts a hold of one short span in which the MSE and ``K`` change
       nothing. A power below the window still leaves at once.
     - ``mode_hold_14`` and ``mode_hold_lowcspr_14``
       (``test_short_low_long_high``, ``test_lucky_entry_left_after_hold``,
       ``test_power_loss_in_hold``), the proof ``formal-lms_mode-prove``
       that two changes by MSE or ``K`` lie a hold apart, and ``cdc_14::test_throughput_latency``, which made 231 mode
       changes before the hold and makes 13 now.
   * - DR-41
     - A return to automatic after ranking preloads leaves on a long-span
       ``K`` that still holds the poor candidates, and after a soft reset the
       means judge from one block.
     - medium
     - A return to automatic starts a hold, and after either reset a span
       takes no decision until it has been filled once.
     - ``mode_hold_14`` and ``mode_hold_lowcspr_14`` (``test_forced_return_hold``,
       ``test_soft_reset_fill``, ``test_qam_order_in_hold``), and the same proof.
   * - DR-42
     - The 64-QAM thresholds of ``K`` were carried over from 16-QAM, with
       little room between a healthy link and the states to reject.
     - medium
     - ``LMS_K64`` was chosen on three 64-QAM links and the 64-QAM spans are
       twice as long. The LMS notes give the gaps of each order in standard
       deviations of each span. The 16-QAM low-CSPR link lies 2.7 (140
       lanes) and 1.7 (14 lanes) standard deviations below ``ENTER``, which
       delays an entry, and the 16-QAM spans were kept, because longer ones
       delay the entry that the 40 km convergence counts.
     - ``make lms-startup`` (the 64-QAM rows and the spread of ``K``),
       ``qam64_14`` and ``qam64_lowcspr_14``, ``qam64_target_140`` and
       ``qam64_target_lowcspr_140``. The 64-QAM start from reset and the
       64-QAM false state do not converge in the study and are listed as
       known failing.
   * - DR-43
     - Read as a sum over the error symbols, the gradient would make the
       loop gain per block ten times larger at 140 lanes than at 14.
     - low
     - None needed. The design takes the mean over the error symbols times
       a constant, as the LMS notes and the stability table state.
     - ``convergence_140`` and ``convergence_lowcspr_140`` and the k = 6
       runs of ``lms_target_140`` and ``lms_target_lowcspr_140``.
   * - DR-44
     - A guard shift moves the kernel so that it multiplies the same
       products, but its centre sample moves by one, so the rotation of
       the next sample turns the kernel output by one NCO step per sample
       (about a quarter turn at the link's offset). The SNR then falls
       below that of the same build with the kernel off until the kernel
       adapts again.
     - high
     - Each bank holds a kernel phase ``ψ``. The shift moves the kernel
       with zero fill and steps ``ψ`` by ``s·F`` on the same block, and
       ``ψ`` is added to the NCO phase ahead of the table read in the
       kernel and the gradient. It resets to zero and swaps, loads and
       snapshots with the bank.
     - ``volterra_14`` and ``volterra_lowcspr_14`` (``test_guard_shift``:
       the four (s, p) cases with a preloaded kernel, the snapshot after
       each shift against the shift rule of the kernel notes, every beat
       against the model), and the guard slips of
       ``test_throughput_latency`` in ``volterra_target_140`` and
       ``volterra_target_lowcspr_140``.
   * - DR-45
     - The kernel has three multiplies in a row where the FFE has one. If
       its result joined the FFE sum four or more stages after the FFE's
       own, ``D_LMS`` would pass 20 and the delayed-LMS margin shown for
       k = 6 would be lost.
     - high
     - The lag products come from the FFE's registered window, the table
       read runs beside them and the kernel path is three stages longer
       than the FFE sum, so a VOLTERRA build has an FFE latency of 10 and
       ``D_LMS = 20``.
     - The model's update port at ``u + 20`` against every beat of
       ``volterra_14`` and ``volterra_lowcspr_14``, the 14-lane latency
       in ``test_adaptation`` (52 and 61 cycles), and
       ``test_throughput_latency`` in ``volterra_target_140`` and
       ``volterra_target_lowcspr_140`` (50 and 60 cycles at 140 lanes,
       64 at most in the 2-sps build). ``test_kernel_stability`` there runs
       ``kv = 6`` and 16 at ``k = 10``. The other pairs of the kernel notes'
       stability table, ``k = 6`` among them, are not run.
   * - DR-46
     - On a nearly Gaussian field the five ``d = 0`` terms share a common
       mode with about eight times the eigenvalue of the other kernel
       directions. Rotated by ``R_c`` it is a tone where the carrier was,
       which the carrier tracker already removes, yet it would set the
       largest stable kernel step.
     - medium
     - A running mean of each lag product is subtracted in the kernel and
       the gradient, and the means a block used travel with it to the
       gradient.
     - The means, their counting rule across gaps and resets and their use
       in the gradient against every beat of ``volterra_14`` and
       ``volterra_lowcspr_14``, and the accuracy runs of
       ``volterra_target_140`` and ``volterra_target_lowcspr_140``
       against the floating-point kernel with the same subtraction.
   * - DR-47
     - Only a start from reset entered the constant-modulus stage. The
       order resets to 16-QAM, so a 64-QAM start writes it after
       ``i_rst_n``, and the engine went on in the nearest-ring stage after
       the tag, the path that ends 5 to 7 dB above the float taps. An exit
       from decision-directed mode and a return to automatic did the same.
     - medium
     - Under 64-QAM every entry into radius-directed mode starts in the
       constant-modulus stage: both resets, the tagged block of an apply
       that changes the order, a change from DD to RD and the tagged block
       of a return to automatic. The nearest-ring stage falls back when the
       short-span ``K`` rises above ``LMS_CM64.STAGE``, a stage change by
       ``K`` loads the mode hold, and DD mode is entered only from the
       nearest-ring stage.
     - ``test_qam64_stage_rules`` of ``qam64_14`` and ``qam64_lowcspr_14``
       (order change in mid-traffic, return to automatic, forced exit from
       DD mode, soft reset, ``o_cm_stage`` against the model in every
       cycle), ``test_qam64_false_state`` (the automatic exit into the
       constant-modulus stage), the reset starts and the preload of the
       same suites and of ``qam64_target_140`` and
       ``qam64_target_lowcspr_140``, and ``make cma-startup``.
   * - DR-48
     - The plan's study table had been made with ideal Hilbert and
       rate-change filters and a log floor of 10^-6. Its low-CSPR FFE
       figure at 6 dB was 7.85 dB where the release measures 9.77 dB in
       floating point.
     - medium
     - The study uses the shipped constants and the log floor at its reset
       value and first reproduces the release figures. The kernel gains
       0.2 to 0.4 dB on the low-CSPR 40 km links, so the kernel is built
       with ``V_MEM = 5`` and the 2-sps links at 8 dB CSPR are the ones
       where it earns its cost. The gradient's multipliers are counted in
       the kernel's cost.
     - ``make volterra-study``, and the accuracy runs of
       ``volterra_target_140`` (10 dB and 8 dB CSPR at 0 km, 8 dB at
       40 km) and ``volterra_target_lowcspr_140`` (6 dB), each with the
       kernel off beside it.
   * - DR-49
     - A low-CSPR start from ``i_rst_n`` on a clean 14 dB CSPR link enters
       decision-directed mode with the running power just above ``LOW``,
       settles in a state of low gain (0.64 to 0.69 of ``Es``) that
       decision-directed adaptation raises only slowly, and leaves it
       whenever the power dips below ``LOW``, to enter again 17 blocks
       later: 35 mode changes in 4,000 blocks at 140 lanes, with the MSE
       inside both thresholds.
     - medium
     - Decision-directed mode is entered only at 1.25 times ``LOW`` and
       still left below ``LOW``, in both orders and every build, so a
       state that the power has left is entered again only after
       radius-directed mode has raised the gain. A longer hold after a
       power exit did not stop the changes in the model.
     - ``lowcspr_startup_140`` (``make targets``), ``test_power_window`` of
       ``startup_14`` and ``startup_lowcspr_14``, and ``make lms-startup``
       and ``make cma-startup``. The 2-sps gain-0.35 start at 14 lanes now
       stays in radius-directed mode (known issues).
