Design review
=============

The plan was reviewed against the requirements before design work started,
and a second set of cases was raised later from the plan alone. Each finding
is kept here with its failing case, its severity, the fix or the reason for
none, and the test or run that covers it. Test names are given as
``bench:test``. A finding whose test does not exist yet says so.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Lock at +-300 ppm needs 3.07 (large) or 1.54 (small) code steps per
       cycle, but the code may move one step per cycle and there is no slot
       for surplus symbols.
     - high
     - None that keeps both. The slew invariant is kept and the integrator
       still covers +-300 ppm. The miss is listed as a known issue.
     - ``top:cdr_target2_300ppm`` (known failure), ``top:cdr_lock_edge_ppm``,
       ``top:cdr_lock_range_long``
   * - A plain Mueller-Muller detector on the equalizer output settles where
       the first pre-cursor equals the post-cursor.
     - high
     - The phase detector correlates the slicer error against the two-tap
       target, so it settles where the first pre-cursor is zero.
     - ``top:cdr_lock_zero_ppm`` (settled phase against the phase that
       minimizes the floating-point detector's errors)
   * - A Chase override reaches a wrong codeword of lower weight when two
       confident errors sit next to three unreliable correct bits of a
       weight-5 codeword.
     - high
     - Pattern 0 is the output whenever it decodes.
     - ``chase:double_errors_adversarial_chase_on`` (12,720 pairs with
       adversarial reliabilities), ``chase:review_weight_five_case``,
       ``top:double_error_sweep_top_adversarial_long``
   * - A pair late in ADC word j ends two detector words later, so a
       two-word aligner makes latency depend on the offset.
     - high
     - The aligner counts offsets in ADC symbol index and holds one more
       word.
     - ``top:chain_latency_plain``, ``top:chain_latency_chase_precode_wraps``,
       ``top:relock_latency``, ``top:latency_all_offsets`` (16 offsets,
       among them 148, 149 and 159), ``top:latency_all_offsets_long`` (all
       160 in the four decoder modes, long set, passes in both builds)
   * - Two chained add-compare-select steps do not fit 3,012 ps.
     - high
     - Two-step look-ahead form, one add and one four-way compare-select per
       stage.
     - ``make -f syn/Makefile synth-mlsd_stage`` (``synthesis.rst``: +1,391 ps
       on one stage), the layout of one stage in ``make pnr``
       (``pnr-mlsd_stage``, +887 ps setup slack at the slow corner), the
       detector bench ``mlsd`` against the model
   * - Codewords cut at the old offset are still in the decoder after a move
       and most are uncorrectable, so confirmation almost never completes.
     - high
     - An alignment epoch travels with each pair, stale flags are ignored
       and the counts clear on every move.
     - ``top:lock_time_random_payload``
   * - Near the range edge the phase accumulator winds up and the code runs
       backwards around the wrap.
     - high
     - The accumulator is held within one step of the code and the
       integrator holds while the limiter is saturated.
     - ``top:cdr_past_slew_limit``, ``top:cdr_lock_edge_ppm`` (closed-loop
       lock at 0.92 of the slew limit, integrator within 10 % of the offset,
       no slip), assertions in ``avr_cdr_loop``
   * - Blind trim adaptation is pulled off by patterned payloads.
     - high
     - Decision-directed trim updates with the trim means held. A sub-ADC
       votes only in a period in which it decided both halves of the eye,
       and the levels and trims vote only in a period that decided every
       level at least N/16 times, so an idle payload leaves them where they
       are (``adapt.rst``).
     - ``top:adapt_trims_idle_hold`` (trims, levels and estimates within
       their bounds through an all-zero payload after convergence, both
       builds pass), ``top:adapt_trims`` and ``top:adapt_trims_long``
       (random payload), ``top:adapt_trims_zeros`` and
       ``top:adapt_trims_zeros_long`` (all-zero payload; a sub-ADC that sees
       one level cannot converge, so these are known failures)
   * - Levels and detector estimates have no common scale reference.
     - medium
     - The level span is held as the scale reference (``adapt.rst``).
     - ``top:adapt_steady_long`` (estimates and levels within the bounds of
       ``adapt.rst``), ``top:adapt_trims`` (level span unchanged)
   * - Target 3 jitter is not tracked by the loop and may exceed the
       detector's margin.
     - high
     - The model study settles whether a feed-forward timing correction is
       needed. Five cycles of latency were held for it, and the unit as built
       takes 6 (large) and 7 (small) cycles (``datapath.rst``).
     - ``avr_timing_corr`` is built (``timing_corr.rst``).
       ``top:timing_chain_jitter`` (bit-exact under jitter),
       ``top:timing_target3_long`` (RTL part bit-exact under jitter at the
       target noise), ``top:timing_target3_auto_long`` and
       ``top:timing_target3_auto_post07_long`` (target 3 measured on the RTL
       in automatic mode, both builds), ``jitter_study.rst``. The 0.7 channel
       still misses at the reset configuration in both builds
       (``top:timing_target3_post07_long``) and in automatic mode on the
       small build (``top:timing_target3_auto_post07_long``), known issues.
   * - Place-and-route units are too big for these machines.
     - high
     - Reduced sizes from the same RTL parameters for place and route.
     - ``make synth-units`` (detector block 221,660 cells), ``make synth``,
       ``make pnr`` (the small build unit by unit, with the units not laid
       out listed in the README known issues)
   * - The closed-loop testbench is too slow for the CI aim.
     - medium
     - Only the channel runs in the loop, the DSP model runs in a batch,
       target 4 is measured on the detector bench, builds are reused and
       tests run in parallel.
     - The CI run time stated in the README (Measured results). On 8 cores
       ``.ci/run`` took 23 minutes, within the half hour. Restricted to two
       cores, on the design before the last changes of this release, it took
       65 minutes, which misses it.
   * - At a symbol error rate of 1e-3 the hunt can miss the true offset on a
       sweep, so a fixed sweep limit breaks the re-acquisition bound.
     - medium
     - A lock-step timeout returns to the hunt and the bound is stated per
       attempt (``control.rst``).
     - ``top:seq_reacquire_statistics``, ``top:seq_reacquire_statistics_long``
       (lock steps after a codeword-lock restart at a detector error rate
       near 1e-3). Re-acquisition after loss of signal and after loss of
       phase lock is checked against the bound without statistics
       (``top:seq_loss_of_signal``, ``top:seq_restart_points``).
   * - A reset that clears the code register makes the code jump.
     - medium
     - The hardware reset is the lane's power-on reset. The data-path reset
       holds the code.
     - ``top:apb_dp_reset_mid_traffic``, ``top:apb_hw_reset_mid_traffic``,
       slew assertion in ``avr_rxdsp``
   * - With one coset pattern, A = B payloads lock one symbol off.
     - high
     - Different coset patterns for A and B, chosen by
       ``scripts/gen_bch_tables.py``.
     - ``top:lock_search_idle_payloads`` (16 offsets),
       ``top:lock_search_idle_payloads_long`` (all 160, long set, passes in
       both builds), generator self-check (``doc/code.rst``)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Random coefficients with an inverted main tap settle with every
       symbol inverted, and nothing restores a known equalizer.
     - high
     - A start set that adaptation never writes is loaded on every entry to
       CDR acquire (``adapt.rst``).
     - ``top:seq_converge_random``, ``top:seq_inverted_main_tap``
   * - After a dead-input episode the eye stays closed, CDR lock stays, and
       the sequencer only re-hunts.
     - high
     - After a number of lock-step timeouts the sequencer restarts from CDR
       acquire with the start set (``control.rst``).
     - ``top:seq_lock_limit_path``, ``top:seq_short_drop``
   * - An idle payload slipped to a false offset that decodes as correctable
       keeps lock and leaves wrong data marked valid.
     - high
     - Lock is also dropped after 64 codewords without a zero syndrome.
     - ``top:false_offset_idle_drop``
   * - A swap between two adaptation updates is overwritten by the next
       update.
     - high
     - Every swap reloads the adaptation accumulators and discards votes
       taken with the old bank (``adapt.rst``).
     - ``top:adapt_swap_between_updates``
   * - An APB write in the first cycles after the hardware reset is
       acknowledged while the register is still in reset.
     - medium
     - ``pready_o`` is low while the synchronized hardware reset is
       asserted.
     - ``top:regs_hw_reset_access``, ``top:apb_access_during_hw_reset``

Review of the revision
----------------------

The plan was revised after the first build for two lock flags, frequency
acquisition, the timing correction, the detector's area and post-cursor
limit, the start set and the lock-step timeouts. The revision was reviewed
in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - On the 0.3 or 0.7 channel the start set leaves about 0.3 level
       spacings of ISI, so an eye-quality lock either never passes in CDR
       acquire or is too loose to catch slips, and a restart on its loss
       loops forever.
     - high
     - Two flags. Phase lock ends CDR acquire. Eye lock is armed only after
       the equalizer and estimates have adapted (``cdr.rst``).
     - ``top:cdr_acquire_grid`` (long set, phase lock with the eye not
       armed, from the channel's own equalizer), ``top:seq_converge_reset``
       (valid data from the start set within the bound),
       ``top:seq_phase_lock_through_adapt`` (long set, phase lock set in
       every cycle from the end of CDR acquire to the first valid codeword
       and no ``PHASE_LOSS`` restart, 0.3 and 0.7 channels, both builds
       pass), ``top:cdr_acquire_grid_post03_long`` to ``_post07_long``
       with ``top:cdr_acquire_grid_post05_run24_long`` and
       ``top:cdr_acquire_grid_post07_run18_long`` (three of 336 runs drop
       lock after it was set, known issue).
   * - With the lock point between codes 63 and 0 the code toggles across
       the wrap, half the wraps oppose a near-zero integrator, and lock
       drops.
     - high
     - Wraps are counted net per lock window and judged only when the
       integrator is above ``WRAP_MIN``.
     - ``top:cdr_lock_at_wrap``, ``top:cdr_lock_at_wrap_long``
   * - A rotational frequency detector with a lock-length window aliases
       (2.8 UI per window at 87.9 ppm), so the integrator settles at a false
       point.
     - high
     - The detector has its own window of 16 cycles at reset, at most 32,
       separate from the 256-cycle lock windows, and steps only after
       agreeing votes.
     - ``top:cdr_acquire_grid`` (long set),
       ``top:cdr_acquire_grid_post03_long`` to ``_post07_long`` (every
       integrator within 0.06 of its band), the model grid
       (``cdr_lock_range.rst``)
   * - Just past the slew limit the phase drifts so slowly that every window
       test holds, so lock could read 1 and valid rise.
     - medium
     - At most ``SAT_MAX`` saturated cycles per window and the integrator
       below 248/256 of a step per cycle.
     - ``top:cdr_beyond_limit``, ``top:cdr_beyond_limit_valid`` (3,000
       cycles), and ``top:cdr_target2_300ppm``, at whose end phase lock
       reads 0 in both builds. The 200,000-cycle forms
       ``top:cdr_beyond_limit_long`` and ``top:cdr_beyond_limit_valid_long``
       pass in both builds, with lock never read and valid never high,
       although in manual mode nothing gates valid with phase lock.
   * - At 0 ppm the frequency detector's sign is noise and walks the
       integrator, and a 5 % settle band is zero wide there.
     - medium
     - The detector steps only after ``AGREE`` votes of one sign beyond a
       dead band and is cleared from the first passing lock window. The
       settle band is the larger of 5 % and 1 ppm.
     - 0 ppm cases of ``top:cdr_acquire_grid`` (long set) and of the model
       grid, with the settled-integrator check, and the long grids on the
       RTL (``top:cdr_acquire_grid_post03_long`` to ``_post07_long``, every
       run within its settle band).

Review of the timing-correction revision
----------------------------------------

The whole-build synthesis put the timing correction at 507,853 cells in the
large build with its phase estimate 2.6 ns over the clock, and the jitter
study showed the first-order correction short of target 3 on the 0.7 channel
even with the true phase. The plan was revised for block sums computed once,
a gain applied per block and a correction structure chosen by a true-phase
study, and the revision was reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With 80 samples and a second-order correction the small build's
       timing correction is estimated at 150,000 to 200,000 cells, four to
       five times what one layout run can take, and it has no reduced size.
     - high
     - ``avr_tc_slice`` is the unit at one or two blocks, built from the same
       estimate and correction modules, with the neighbouring block sums,
       the samples on either side and the symbol before it as ports
       (``timing_corr.rst``). The sample capture, also over the limit, is
       laid out with all 16 sub-ADCs and one symbol each (``adc_cap_slice``).
     - ``make -f syn/Makefile synth-tc_slice`` (one block, 37,879 cells,
       +536 ps before placement) and a layout of the slice in ``make pnr``
       (``pnr-tc_slice``), which has not been run yet.
   * - A window of one word on either side is 160 symbols in the large build
       but 80 in the small build, where the estimate cost 3.43 to 3.83 times
       the jitter-free rate against 3.05 to 3.15, and one gain reset value
       cannot suit both.
     - medium
     - The window holds the 21 blocks from 10 before to 10 after each block
       of the block stream in both builds, with the same shift and gain
       reset value. The small build looks two words ahead and takes 7 cycles
       (37 + 7 = 44 of 48).
     - ``top:timing_target3_long`` (0.3 and 0.5) and
       ``top:timing_target3_post07_long`` (0.7, a known failure) in both
       builds at the reset configuration, ``top:timing_target3_auto_long``
       (0.3 and 0.5) and ``top:timing_target3_auto_post07_long`` (0.7, a
       known failure on the small build at 2.50) in automatic mode,
       ``top:timing_chain_jitter`` (the corrected word against the model in
       every cycle)
   * - Under the target 3 jitter the slicer error grows about 1.5 times rms
       and the share of large slicer errors can approach a slipping lane's,
       so eye lock, which sees the uncorrected eye, drops and the sequencer
       restarts equalizer adapt.
     - high
     - The eye count is taken from the timing correction's output word,
       against the slicer decisions delayed to meet it (``cdr.rst``). A
       higher ``EYE_LIMIT`` on the uncorrected error was not taken, because
       it loosens the eye test for every lane. The correction stays out of
       the loop from the sample to the interpolator code. With the former
       reset (``FRACTION`` 24, ``EYE_LIMIT`` 32) eye lock did not hold at
       the noise of a 1e-3 symbol error rate even without jitter, so the
       reset is now ``FRACTION`` 23 and ``EYE_LIMIT`` 96, chosen by a lane
       model study of adapted lanes against slipping, inverted-main-tap,
       damaged and start-set lanes in both builds, with a margin of about
       1.25 on each side (``jitter_study.rst``, known issue).
     - ``python -m dv.studies.eye_study`` (``jitter_study.rst``),
       ``top:cdr_eye_lock_jitter`` (0.5 and 0.3 channels, manual mode),
       ``top:cdr_eye_lock_jitter_post07``, ``top:cdr_eye_lock_rules``,
       ``top:cdr_eye_lock_start_set`` (long set, eye lock never set on the
       start set of the 0.7 channel at 0.7 LSB rms, the damaged lane with
       the smallest share in the study, both builds pass),
       ``top:cdr_beyond_limit`` (phase lock only, eye lock not armed),
       ``top:seq_inverted_main_tap``,
       ``top:timing_target3_auto_long`` and
       ``top:timing_target3_auto_post07_hold_long`` (eye lock and
       ``DATA_VALID`` held with no restart from the first valid codeword on,
       on every channel of both builds except the large build's 0.7 run
       without jitter, which restarts once for ``CW_LOSS``, a known failure;
       restarts before the first valid codeword are not checked),
       ``top:seq_jitter_bring_up`` (CI set) and
       ``top:seq_jitter_bring_up_long`` (eye lock set and held over the
       2,400 cycles after the first valid codeword in every run of both
       builds)
   * - The 95% interval of the jitter ratio is taken from a count of symbol
       errors, although detector errors come in events of several symbols
       that bunch at the jitter's phase peaks, so the interval is too narrow
       and a marginal correction passes.
     - medium
     - Intervals come from paired batches of five whole jitter periods, for
       the jittered and the jitter-free rate alike, and fewer than 20
       batches stop the run (``jitter_study.rst``).
     - ``python -m dv.studies.jitter_study``, ``top:timing_target3_long``,
       ``top:timing_target3_post07_long``

Review of the jitter revision
-----------------------------

The second build missed target 3 on the 0.7 channel, and its automatic
bring-up under the target 3 jitter restarted in up to half the runs of the
lane model, through a false frequency lock and a rotation monitor that takes
the jitter for a rotation. The plan was revised for a slope formed from the
slicer decisions, rules against false lock and against lock terms that the
jitter fools, a bring-up requirement, and rules for layout memory and
congestion. The revision was reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A bring-up requirement that every one of 600 runs reaches data valid
       within the bound fails a correct design. With a per-attempt miss
       probability p of the codeword hunt it passes with probability
       (1 - p)^600, which is 0.24 % at p = 1 %, and a clean 160-symbol pair
       is only about 0.85 likely at a symbol error rate of 1e-3 and 0.73 at
       2e-3, which target 3 allows under jitter.
     - medium
     - The specification states p before the runs, at each configuration's
       own error rate. A run with k attempts reaches data valid within k
       bounds, the count of runs that need another attempt lies within the
       one-sided 95 % binomial limit for p, and no run restarts for a loss
       of phase or eye lock or for a CDR or estimate timeout.
     - ``control.rst`` states p and its limit (0 of 50 runs in every
       configuration) ahead of the runs. The bring-up study in the lane
       model (``python -m dv.studies.bring_up_study``, ``jitter_study.rst``,
       50 seeds per configuration, 600 runs) counts restarts by cause. No
       run restarts for a loss of phase or eye lock or a CDR or estimate
       timeout, and no run rotates. The requirement is missed by 4
       ``CW_LOSS`` restarts on the large build's 0.7 channel under jitter
       and one run of the small build's 0.3 channel that needs a second lock
       step (README, known issues). ``top:seq_jitter_bring_up`` (CI, seed
       570 on the 0.7 channel) and ``top:seq_jitter_bring_up_long`` (five
       seeds per channel) apply the same checks to the RTL. Every one of
       their 32 runs comes up in one attempt without a restart and holds its
       locks, and two small-build runs on the 0.3 channel fail the bench's
       1 % limit on wrong flagged codewords (README, known issues). The
       study and the tests run at zero offset. With a positive offset of
       0.1 of the slew limit automatic bring-up fails in many lane-model
       runs (README, known issues).
   * - A rotation term decided on agreeing window signs is fooled by the
       jitter. A 16-word window is 1.28 jitter periods in the large build,
       so the jitter phase advances 1.76 rad per window and the sign of the
       detector's product beats against the window. Three windows in a row
       agree about every 400 words at zero offset, and in the small build a
       16-word window is only 0.64 of a period. A lock term of three or four
       agreeing windows then drops phase lock, and a frequency detector kept
       on after hand-over steps the integrator with no offset, which starts
       the rotation the rule is meant to stop.
     - medium
     - Every rotation term and integrator step is decided on the signed sum
       of products over its span against a dead zone above what the jitter
       can give, never on a count of agreeing signs, and the small build's
       window is at least 25 words.
     - Built as ``cdr.rst``, Rotational detector: signed product sums over a
       fast span of 32 (large) or 64 (small) cycles and a rotation span of
       512 cycles against dead zones above the largest sums of a locked lane
       under the target 3 jitter, half-windows of 16 words (small), so a
       product covers 32 words. ``python -m dv.studies.rotation_study``
       (``cdr_lock_range.rst``) measured the sums, and
       ``top:cdr_rotation_jitter_quiet``, ``top:cdr_false_frequency`` and
       ``top:acq_slow_slip`` pass in both builds, with the formal task
       ``cdr_rotation`` on the detector's step and flag rules.
   * - A floorplan set for one unit breaks the single layout configuration.
       A die size or pin order for the codeword lock alone is a second
       configuration, and layout runs of 35,000 to 44,000 cells exceed the
       limit of about 40,000 cells per run.
     - low
     - Floorplan settings stay in the one configuration and constraint file
       for all units, and a per-unit value in it carries its reason.
       Congestion is fixed in the RTL, by a registered restructure or a
       reduced-size parameter, and every layout run stays under about
       40,000 cells.
     - ``make pnr`` with the single configuration (``syn/config.mk``,
       ``syn/avr_units.sdc``), run unit by unit. All 16 units pass,
       each with at most 39,067 cells after synthesis, among them the
       codeword lock with its registered two-step aligner (37,977 cells,
       +1,334 ps at WC, ``make -f syn/Makefile pnr-cwlock``)
       (``synthesis.rst``).

Review of the lock-detection revision
-------------------------------------

On a channel with an uncancelled first pre-cursor the clock recovery held
phase lock while the phase slipped through a UI, locked later than 4,000
cycles, and brought the lane up at a line offset in few runs. The lock
detection was revised for a magnitude term of phase lock, a rotation flag
that clears phase lock in the cycle it is set, a frequency step by a
rotation span that confirms the rotation, and new reset values of
``CDR_LOCK_CFG``. The revision was reviewed in the same way, from the
requirements, the plan and the revised specification alone.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A slip of about 0.1 step per cycle on the pre-cursor channel
       balances the vote sum and stays below ``ROT_DEAD``, so phase lock is
       set and held while the phase turns more than a UI.
     - high
     - The magnitude term (floor and two-window rise) fails a window in
       which the phase leaves the eye, and clears phase lock at that window
       end. Rt clears phase lock in the cycle it is set.
     - ``top:acq_manual_precursor_pair`` (CI) and
       ``top:acq_manual_precursor_pairs_long`` check every lock against 1 UI
       of travel. A slip faster than about a UI per window from a locked
       lane is caught only by Rt (``top:cdr_false_frequency_travel``, README,
       known issues).
   * - With the start set the fast spans of the 0.7 pre-cursor channel never
       pass ``FAST_DEAD``, the rotation persists and CDR acquire times out.
     - high
     - A rotation span that confirms Rt steps the integrator by its own sign
       when no fast span stepped within it.
     - ``top:acq_auto_precursor`` (CI) and ``top:acq_auto_precursor_long``.
       The remaining misses are listed (README, known issues).
   * - The equalizer and estimate steps raise the scale of the error by up
       to a fifth per window with the phase at rest, so the magnitude term
       would fail every bring-up.
     - high
     - A window that sees ``settle_i`` passes the term and restarts the
       floor and the rise history.
     - ``top:seq_jitter_bring_up`` (CI), ``top:acq_auto_precursor_long`` and
       the bring-up study (``jitter_study.rst``).
   * - A burst of 40 noisy words in data valid fails the magnitude term and
       restarts the lane.
     - medium
     - Each cycle's magnitude is capped at twice the floor's mean, so a
       burst of up to W/4 cycles passes.
     - ``top:seq_short_drop`` (small build in CI).
   * - After a loss of signal the loop keeps running in CDR acquire on a
       dead line, whose votes and products are all 0, so every lock term
       passes and phase lock is set. When the signal returns the lane enters
       the equalizer step on that stale lock with the integrator at 0, and
       at an offset the first attempt is lost.
     - medium
     - None in this release. The behaviour does not come from the revision
       (the balance and steady-integrator terms pass on a dead line as
       before), and the fix belongs to the sequencer (re-enter CDR acquire
       when loss of signal ends). Listed in the README, known issues.
     - ``top:seq_los_offset`` (CI) restores the line at an offset after a
       loss of signal.
   * - A slip that one rotation span misses under the target 3 jitter is
       locked, and the following equalizer and estimate steps hide it,
       since their spans decide nothing and their windows pass the
       magnitude term.
     - medium
     - None in this release. Requiring two clear spans before the first
       lock would cost 512 cycles of every acquisition, against the 4,000
       cycles of target 2. Listed in the README, known issues.
     - The bring-up study (``jitter_study.rst``) and
       ``top:seq_jitter_bring_up_long`` measure the phase travel with lock
       held.
   * - At 0.9 of the slew limit with the start set, where only the
       rotation-span step acts, at most three steps fall before a lock
       within 4,000 cycles, so lock cannot come within target 2 there.
     - medium
     - The step is kept at one per confirming span. Automatic bring-up has
       the CDR acquire timeout and the bound B, and the specification now
       states when a step restarts the lock count.
     - ``top:acq_auto_precursor_long`` at +-0.9 of the slew limit.
   * - A window without any inner-level error (``WINDOW_LOG2`` 0 or 1 after
       a data-path reset, or a line held beyond the outer thresholds) sets
       the floor to 0, the cap to 0, and turns the term off until the next
       clear.
     - low
     - A window sum of 0 leaves the floor empty.
     - ``top:cdr_mag_floor`` (CI).
   * - A write of ``WINDOW_LOG2`` while the loop runs leaves a floor of the
       old window size, so the term fails and clears phase lock.
     - low
     - None needed. The specification states it.
     - ``top:cdr_mag_floor`` (CI).
   * - A loss of signal in data valid can fail the magnitude term before
       the loss-of-signal flag is set, so the restart counts a phase loss.
     - low
     - None needed for function. ``control.rst`` states it.
     - ``top:seq_loss_of_signal`` (small build, README, known issues).
   * - A change of the line's rate by more than about 0.08 step per cycle
       fails the steady-integrator term twice and clears phase lock.
     - low
     - None needed, since the targets hold the offset fixed. The
       specification states the tolerance.
     - ``top:cdr_false_frequency``.
   * - The specification reused letters for the rise reference and the
       latched integrator, left the width of Upp out, said that a rotation
       after lock is stepped back also in automatic mode, and called the
       gain after Rt clears full gain while phase lock is still clear.
     - low
     - Wording corrected. The cap and the floor are stated to run whatever
       ``CDR_MAG_CFG.ENABLE`` is.
     - RTL and model agree in every cycle of every top-level test.

Sequencer and adaptation controls
---------------------------------

The sequencer and adaptation controls were checked rule by rule against the
top-level tests, and the cases below had no test that asserted them. Each
row names the case that a fault would break.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A restart enters the wrong step, so a codeword-lock loss reruns CDR
       acquire or an eye loss never reaches the start set.
     - high
     - Each cause has one restart point, and a second eye loss in an
       attempt restarts from CDR acquire (``control.rst``).
     - ``top:seq_restart_points``
   * - A start-set load that meets a bank swap writes the start taps into
       the bank that becomes the shadow, or loads a frozen group.
     - medium
     - Both take effect, the start taps land in the new active bank, and a
       frozen group keeps its value (``adapt.rst``).
     - ``top:control_start_set``
   * - Valid rises in manual mode without ``OUTPUT_EN``, or in automatic
       mode before ``DATA_VALID`` while ``OUTPUT_EN`` is still set.
     - high
     - The output enable of ``IDLE`` is ``OUTPUT_EN`` and not ``AUTO``.
     - ``top:seq_valid_gating``
   * - A step timeout or the lock-step limit counts wrongly, so a lane that
       cannot lock never returns to the start set.
     - medium
     - K counts consecutive lock-step timeouts and ``LOCK_LIMIT`` 0 and 1
       both restart at the first.
     - ``top:seq_step_timeouts``
   * - The loss-of-signal flag ignores a programmed window or threshold.
     - medium
     - The flag compares the window sum with ``THRESHOLD`` N 2^W.
     - ``top:seq_los_config``
   * - A restart counter wraps to zero and hides a flapping lane.
     - low
     - The counters saturate at 65,535.
     - ``make formal`` (``seq_steps``, at full width),
       ``top:seq_counter_saturation_long`` (both builds pass)
   * - An adapted value wraps past the end of its range.
     - medium
     - Every accumulator is clamped, the outer levels and the trims move
       only when every written value stays inside (``adapt.rst``).
     - ``top:control_clamps``
