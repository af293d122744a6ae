Verification
============

The lane is verified against one Python transaction model in ``dv/model``,
written from the specification without reference to the RTL. Each unit model
is a cycle model of what the unit's ports show, and the unit models compose
into the lane model (``rxdsp.py``). The channel model (``channel.py``) gives
the ADC words from a pulse response at 64 phases per UI, with noise,
sinusoidal jitter, a frequency offset and the interpolator code applied to
the next word. The BCH encoder and hard decoder of ``bch.py`` are checked
independently against the ``galois`` package.

Benches
-------

Every bench runs cocotb 2.1 on Verilator with assertions on, fixed seeds and
a cycle watchdog. ``dv/run_tests.py`` builds each configuration once, runs
the benches in parallel and prints one summary line.

.. list-table::
   :header-rows: 1

   * - Bench
     - Top
     - What it checks
   * - ``model``
     - none (pytest)
     - Self-checks of the channel, code, framing, detector and decoder models.
   * - ``mlsd``
     - ``avr_mlsd``
     - Bit-exact detector output against the model, target 4
       (Sequence detector verification).
   * - ``chase``
     - ``avr_chase``
     - Bit-exact decoder output, the double-error sweep, Chase ties and the
       miscorrection rate (Chase decoder verification).
   * - ``top``
     - ``avr_rxdsp``
     - Registers and resets, closed-loop clock recovery, latency, lock and
       the whole chain against the model. The ``regs_*`` tests check the C
       header and every register window against the documents: addresses,
       reset values, strobes, reserved bits, refused and unmapped accesses,
       the adaptation and sequencer rules, the bank swap and access during
       and after the hardware reset.

In the closed-loop tests only the channel runs inside the simulation loop.
Every ADC word, code, register access and output is recorded, and the lane
model then runs over the record and is compared with every word. Runs longer
than a few thousand cycles are compared in pieces of 5,000 cycles against one
model that keeps its state. A piece lists at most ten mismatches, but the
model still runs over every cycle of it, so the next piece starts in step.

The whole-chain tests (``chain_latency_plain``,
``chain_latency_chase_precode_wraps``) also check every valid codeword
against the data sent 48 cycles earlier, and the pairs of the codewords
before the ``CW_STATUS`` read against the offset it returns. A wrong
codeword passes only when it carries a flag and its payload and both flags
equal the model's. A fault shared by the model and the RTL decoder is
therefore found by the decoder's own bench and not by these tests. The wrap
test runs at 0.4 of the slew limit, beyond the phase loop's own range, so the
phase slips until the frequency steps that follow the second rotation span,
and its run lasts the 4,000 cycles of target 2. Codeword lock is found and
lost while the phase slips, and those codewords are checked as well.

The top model is built with ``dv/tests/top/avr_rxdsp.vlt``, which splits the
shifter levels of the codeword-lock hunt and align units (``split_var`` on
``level``). The evaluation code is compiled at ``-O1`` and the code that runs
once (construction, initial values and the registration of coverage points)
without optimization, through the make variables ``OPT_FAST=-O1
OPT_GLOBAL=-O1 OPT_SLOW=-O0``. A coverage build adds
``--output-split-cfuncs 1000``, because Verilator registers every coverage
point of the inlined modules in one function, which the compiler could not
finish at ``-O1``. C++ compiles go through ``ccache`` when it is installed,
and the sources are named through a link ``rtl`` in the build folder so that
the generated C++ is the same for every copy of the tree.

Test sets and CI
----------------

``make test`` runs every bench in both builds with the CI set. Each
Verilator model is built once per run, with line and user coverage, and is
shared by the tests of its bench (``COVERAGE=0`` builds plain models). ``make
test-long`` runs the same tests and adds the long set of target figures,
grids, sweeps and statistics, and the large-build copies of five sequencer
and adaptation tests. The long-only tests are ``LONG_TESTS`` in
``dv/tests/top/run.py``, ``LONG_MODULES`` in ``dv/tests/chase/run.py`` and
the target 4 tasks of ``dv/tests/mlsd/run.py``.

A test that fails on the current design stays in its set and is listed in
``dv/known_failures.txt`` with its reason, for every build it fails in. It
runs and is reported as a known failure without failing the run, and a listed
test that passes is reported as well. Only the failure of one of the test's
own assertions is taken as the known failure. Any other exception, a
time-out, the bench watchdog, a skip or a missing result of a listed test
fails the run. A listed test holds only the case that fails, and the cases
measured with it that pass are tests of their own.

The top-level tests keep assertions for their requirements (lock time,
slips, error ratios, payload by latency, register values). Checks of the
bench itself raise ``BenchCheckError`` from ``dv/tests/top/bench.py``, which
is not an ``AssertionError``, so in a listed test they fail the run. These
are the comparison of the RTL with the model, the one-step slew of the code,
the placement of reads and writes, and checks that the stimulus did what it
was built for (a measured slip rate, a noise calibration, a search for error
positions or a window balance). A check that depends on how the design
responds is a requirement, even where a later check needs it (valid data
after automatic mode before a trim is measured). New tests must follow the
same split, because the runner reads only the exception type.

Random initial values are given to chosen tests. The top benches run
``chain_latency_plain`` from random initial values with seeds 11, 23 and 37
in both builds (``--init-seeds``) and every other test from zero. The decoder
bench runs every module from random initial values with seed 5, and
``test_chase_cases`` with seeds 11 and 23 as well. The detector bench starts
every test from random initial values with seed 5.

``.ci/run`` checks that every tool is present, runs ``make venv``, then
``make lint`` and ``make elab`` beside ``make test``, and then ``make
coverage``, ``make formal`` and ``make mutants``. It fails when any target
fails and prints the wall and CPU time of each. CI aims at half an hour and
120 CPU minutes. The run below was made on a clean clone of this release
with an empty home folder on 8 cores (``make`` ran 8 jobs), beside two
whole-build syntheses and three processes of long simulations, and passed
every target.

.. table:: ``.ci/run`` on 8 cores, seconds per make target

   ==========================  =====  ======
   Target                      Wall   CPU
   ==========================  =====  ======
   ``venv``                    38     37
   ``lint`` (beside ``test``)  78     110
   ``elab`` (beside ``test``)  446    515
   ``test``                    1,457  8,774
   ``coverage``                14     14
   ``formal``                  128    265
   ``mutants``                 2,024  4,168
   whole run                   3,661  13,883
   ==========================  =====  ======

488 test cases passed and the known failures were reported. The run exceeds
the budget of 120 CPU minutes. No run on two cores was made of this
release. The benches limit pytest's assertion rewriting to the project's own
modules (``COCOTB_REWRITE_ASSERTION_FILES``), and the top-level tests import
SciPy only where a study function needs it, which took a small-build test
from about 11.7 to 4.5 CPU seconds with the same results.

The top model build, the lane model and the channel were made cheaper
after that run, with every test, check and result unchanged. The figures
below were measured on the shared machine at a load of 9 to 16 on 8 cores,
so they are higher than on a quiet machine. A coverage build of the small top
model (``dv/tests/top/run.py --build small --coverage --jobs 1``) took 478
CPU seconds with the run-once code unoptimized, against 581 with ``-O1`` for
all code, the two built side by side. The large coverage build took 741 CPU
seconds, against 990 with the previous options in an earlier build at a
higher load. Fifteen top-level tests on coverage models (ten of the small
build and five of the large, ``run.py --coverage --no-build --jobs 1``), run
beside the same tests on the previous model and channel code, took 606 CPU
seconds against 644. Six tests of the small build on a model without
coverage, as the fault table runs them, took 178 CPU seconds against 194.
Both sets gave the same results and logged figures. Before the changes, most
of the Python time of a closed-loop test was the lane model's run over the
record (42 of 72 profiled seconds of ``seq_converge_reset`` on the small
model without coverage), followed by the channel (13 s) and the bench's
cycle loop, and the simulator took a quarter to a third of the CPU time.
The ``.ci/run`` above includes these changes.

Test plan
---------

Test list
~~~~~~~~~

Every test of the four benches, with its set and the builds it runs in.
"long" means ``make test-long`` only, and "known failure" that the test is
listed in ``dv/known_failures.txt`` for that build.

=====  ========================================================  =======================================  ============
Bench  Test                                                      Set                                      Builds
=====  ========================================================  =======================================  ============
top    ``regs_header``                                           CI                                       large, small
top    ``regs_reset_values``                                     CI                                       large, small
top    ``regs_read_write_strobes``                               CI                                       large, small
top    ``regs_read_only``                                        CI                                       large, small
top    ``regs_unmapped``                                         CI                                       large, small
top    ``regs_ownership``                                        CI                                       large, small
top    ``regs_ffe_swap``                                         CI                                       large, small
top    ``regs_hw_reset_access``                                  CI                                       large, small
top    ``regs_idle_bus``                                         CI                                       large, small
top    ``apb_access_during_hw_reset``                            CI                                       large, small
top    ``apb_dp_reset_mid_traffic``                              CI                                       large, small
top    ``apb_short_dp_reset``                                    CI                                       large, small
top    ``apb_hw_reset_mid_traffic``                              CI                                       large, small
top    ``apb_cap_statistics``                                    CI                                       large, small
top    ``control_start_set``                                     CI                                       large, small
top    ``control_clamps``                                        CI                                       large, small
top    ``cdr_lock_zero_ppm``                                     CI                                       large, small
top    ``cdr_lock_edge_ppm``                                     CI                                       large, small
top    ``cdr_wrap_no_slip``                                      CI                                       large, small
top    ``cdr_past_slew_limit``                                   CI, known failure                        large, small
top    ``cdr_hold_and_step``                                     CI                                       large, small
top    ``cdr_restart_clears_integrator``                         CI                                       large, small
top    ``ffe_swap_under_traffic``                                CI                                       large, small
top    ``cdr_lock_at_wrap``                                      CI                                       large, small
top    ``cdr_beyond_limit``                                      CI                                       large, small
top    ``cdr_beyond_limit_valid``                                CI                                       large, small
top    ``cdr_jitter_lock``                                       CI                                       large, small
top    ``cdr_unlock_after_failing_windows``                      CI                                       large, small
top    ``cdr_first_window_balance``                              CI                                       large, small
top    ``cdr_mag_floor``                                         CI                                       large, small
top    ``cdr_false_frequency``                                   CI                                       large, small
top    ``cdr_false_frequency_travel``                            CI, known failure                        large, small
top    ``cdr_rotation_jitter_quiet``                             CI                                       large, small
top    ``cdr_eye_lock_rules``                                    CI                                       large, small
top    ``cdr_eye_lock_jitter``                                   CI                                       large, small
top    ``cdr_eye_lock_jitter_post07``                            CI                                       large, small
top    ``cdr_integrator_clamp``                                  CI                                       large, small
top    ``cdr_target2_300ppm``                                    long, known failure                      large, small
top    ``cdr_acquire_grid``                                      long                                     large, small
top    ``cdr_lock_all_channels_long``                            long, known failure (large)              large, small
top    ``cdr_lock_all_channels_run23_long``                      long                                     large, small
top    ``cdr_lock_range_long``                                   long, known failure (large)              large, small
top    ``cdr_acquire_grid_post03_long``                          long, known failure (large)              large, small
top    ``cdr_acquire_grid_post05_long``                          long, known failure (small)              large, small
top    ``cdr_acquire_grid_post05_run24_long``                    long, known failure                      large, small
top    ``cdr_acquire_grid_post07_long``                          long, known failure (small)              large, small
top    ``cdr_acquire_grid_post07_run18_long``                    long                                     large, small
top    ``cdr_beyond_limit_long``                                 long                                     large, small
top    ``cdr_beyond_limit_valid_long``                           long                                     large, small
top    ``cdr_lock_at_wrap_long``                                 long                                     large, small
top    ``cdr_jitter_lock_long``                                  long                                     large, small
top    ``cdr_eye_lock_start_set``                                long                                     large, small
top    ``chain_latency_plain``                                   CI                                       large, small
top    ``chain_latency_chase_precode_wraps``                     CI                                       large, small
top    ``precode_switch_under_traffic``                          CI                                       large, small
top    ``precode_switch_at_word_end``                            CI                                       large, small
top    ``timing_chain_jitter``                                   CI                                       large, small
top    ``timing_chain_bypass``                                   CI                                       large, small
top    ``timing_chain_toggle_swap``                              CI                                       large, small
top    ``timing_slope_group``                                    CI                                       large, small
top    ``timing_slope_dead_zone``                                CI                                       large, small
top    ``timing_target3_long``                                   long                                     large, small
top    ``timing_target3_post07_long``                            long, known failure                      large, small
top    ``timing_target3_auto_long``                              long                                     large, small
top    ``timing_target3_auto_post07_long``                       long, known failure (small)              large, small
top    ``timing_target3_auto_post07_hold_long``                  long, known failure (large)              large, small
top    ``lock_search_idle_payloads``                             CI                                       large, small
top    ``lock_time_random_payload``                              CI                                       large, small
top    ``false_offset_idle_drop``                                CI                                       large, small
top    ``double_error_sweep_top``                                CI                                       large, small
top    ``lock_chase_weak_third_error``                           CI                                       large, small
top    ``relock_latency``                                        CI                                       large, small
top    ``latency_all_offsets``                                   CI                                       large, small
top    ``lock_dp_reset_mid_traffic``                             CI                                       large, small
top    ``lock_confirm_uncorrectable``                            CI                                       large, small
top    ``lock_restart_in_confirm``                               CI                                       large, small
top    ``lock_restart_meets_hit``                                CI                                       large, small
top    ``lock_search_idle_payloads_long``                        long                                     large, small
top    ``double_error_sweep_top_long``                           long                                     large, small
top    ``double_error_sweep_top_adversarial_long``               long                                     large, small
top    ``relock_latency_long``                                   long                                     large, small
top    ``latency_all_offsets_long``                              long                                     large, small
top    ``seq_converge_reset``                                    CI                                       large, small
top    ``seq_converge_reset_post07``                             CI                                       large, small
top    ``seq_converge_random``                                   CI                                       large, small
top    ``seq_reset_under_traffic``                               CI                                       large, small
top    ``seq_loss_of_signal``                                    CI, known failure (small)                large, small
top    ``seq_los_offset``                                        CI, known failure (small)                large, small
top    ``seq_short_drop``                                        CI (small), long (large)                 large, small
top    ``seq_inverted_main_tap``                                 CI (small), long (large)                 large, small
top    ``seq_lock_limit_path``                                   CI (small), long (large)                 large, small
top    ``seq_restart_points``                                    CI                                       large, small
top    ``seq_step_timeouts``                                     CI                                       large, small
top    ``seq_valid_gating``                                      CI                                       large, small
top    ``seq_los_config``                                        CI                                       large, small
top    ``seq_jitter_bring_up``                                   CI                                       large, small
top    ``seq_converge_reset_long``                               long                                     large, small
top    ``seq_converge_random_long``                              long                                     large, small
top    ``seq_loss_of_signal_long``                               long                                     large, small
top    ``seq_reacquire_statistics``                              long                                     large, small
top    ``seq_reacquire_statistics_long``                         long                                     large, small
top    ``seq_counter_saturation_long``                           long                                     large, small
top    ``seq_phase_lock_through_adapt``                          long                                     large, small
top    ``seq_jitter_bring_up_long``                              long                                     large, small
top    ``adapt_swap_between_updates``                            CI                                       large, small
top    ``adapt_freeze_and_steps``                                CI                                       large, small
top    ``adapt_tap_step_follows_hunt``                           CI                                       large, small
top    ``adapt_trims``                                           CI (small), long (large)                 large, small
top    ``adapt_trims_zeros``                                     CI (small), long (large), known failure  large, small
top    ``adapt_trims_idle_hold``                                 CI, known failure (large)                large, small
top    ``adapt_swap_meets_update``                               CI                                       large, small
top    ``adapt_trims_long``                                      long                                     large, small
top    ``adapt_trims_zeros_long``                                long, known failure                      large, small
top    ``adapt_steady_long``                                     long                                     large, small
top    ``mon_counters_prbs7``                                    CI                                       large, small
top    ``mon_counters_prbs31_inverted``                          CI                                       large, small
top    ``mon_pattern_change``                                    CI                                       large, small
top    ``mon_pattern_change_unselected``                         CI                                       large, small
top    ``mon_resync_and_idle``                                   CI                                       large, small
top    ``mon_histogram``                                         CI                                       large, small
top    ``mon_snapshot_clear_collisions``                         CI                                       large, small
top    ``mon_dp_reset``                                          CI                                       large, small
top    ``mon_counters_prbs15_long``                              long                                     large, small
top    ``mon_hist_saturation_long``                              long                                     large, small
top    ``acq_manual_precursor``                                  CI                                       large, small
top    ``acq_manual_precursor_relock``                           CI, known failure (small)                large, small
top    ``acq_manual_precursor_pair``                             CI, known failure (small)                large, small
top    ``acq_manual_precursor_from_reset``                       CI                                       large, small
top    ``acq_slow_slip``                                         CI                                       large, small
top    ``acq_auto_precursor``                                    CI                                       large, small
top    ``acq_manual_precursor_long``                             long, known failure                      large, small
top    ``acq_manual_precursor_pairs_long``                       long, known failure                      large, small
top    ``acq_slow_slip_long``                                    long                                     large, small
top    ``acq_auto_precursor_long``                               long, known failure                      large, small
top    ``chain_latency_plain_init*``                             CI (seeds 11, 23, 37)                    large, small
chase  ``test_chase_sweep.double_errors_chase_off``              CI                                       one for both
chase  ``test_chase_sweep.double_errors_chase_on``               CI                                       one for both
chase  ``test_chase_sweep.double_errors_adversarial_chase_on``   CI                                       one for both
chase  ``test_chase_sweep.double_errors_adversarial_chase_off``  CI                                       one for both
chase  ``test_chase_cases.single_errors``                        CI (seeds 5, 11, 23)                     one for both
chase  ``test_chase_cases.clean_words``                          CI (seeds 5, 11, 23)                     one for both
chase  ``test_chase_cases.review_weight_five_case``              CI (seeds 5, 11, 23)                     one for both
chase  ``test_chase_cases.equal_weight_ties``                    CI (seeds 5, 11, 23)                     one for both
chase  ``test_chase_cases.three_and_more_errors``                CI (seeds 5, 11, 23)                     one for both
chase  ``test_chase_cases.valid_epoch_and_flags``                CI (seeds 5, 11, 23)                     one for both
chase  ``test_chase_cases.reset_in_traffic``                     CI (seeds 5, 11, 23)                     one for both
chase  ``test_chase_rate.miscorrection_rate``                    long                                     one for both
mlsd   ``test_mlsd.random_samples``                              CI                                       large, small
mlsd   ``test_mlsd.channel_samples``                             CI                                       large, small
mlsd   ``test_mlsd.error_events_at_boundaries``                  CI                                       large, small
mlsd   ``test_mlsd.tie_cases``                                   CI                                       large, small
mlsd   ``test_mlsd.saturated_inputs``                            CI                                       large, small
mlsd   ``test_mlsd.target_changes_under_traffic``                CI                                       large, small
mlsd   ``test_mlsd.reset_in_mid_traffic``                        CI                                       large, small
mlsd   ``test_mlsd_ser.target4_channel_post03``                  long                                     large, small
mlsd   ``test_mlsd_ser.target4_channel_post05``                  long                                     large, small
mlsd   ``test_mlsd_ser.target4_channel_post07``                  long                                     large, small
mlsd   ``test_mlsd_ser.target4_two_tap_03``                      long                                     large, small
mlsd   ``test_mlsd_ser.target4_two_tap_05``                      long                                     large, small
mlsd   ``test_mlsd_ser.target4_two_tap_07``                      long                                     large, small
model  ``dv/tests/test_model_*.py``                              CI                                       model only
=====  ========================================================  =======================================  ============

The tests below run only in the long set, in both builds or in the large
build. ``make test`` checks the same function with the tests in the last
column. The trim convergence of ``adapt_trims`` has no large-build test in
``make test``.

.. list-table::
   :header-rows: 1

   * - Long-only test
     - Kind
     - What ``make test`` checks of the same function
   * - ``top:cdr_target2_300ppm``
     - Target 2 figure, a known failure
     - ``cdr_lock_edge_ppm`` (lock at 0.92 of the slew limit),
       ``cdr_beyond_limit`` (phase lock never read at +-300 ppm)
   * - ``top:cdr_acquire_grid``
     - Subset of the acquisition grid
     - ``cdr_lock_zero_ppm``, ``cdr_lock_edge_ppm``, ``cdr_lock_at_wrap``,
       ``cdr_jitter_lock``
   * - ``top:seq_reacquire_statistics``
     - Lock-step timeout statistics at a 1e-3 error rate
     - ``seq_restart_points``, ``seq_step_timeouts``
   * - ``chase:test_chase_rate``
     - Decoding and miscorrection rates against their formulas
     - ``chase:test_chase_cases``, ``chase:test_chase_sweep``
   * - ``mlsd:target4_channel_post03``, ``_post05``, ``_post07``
     - Target 4 figure, 2e6 symbols
     - ``mlsd:test_mlsd`` (bit-exact against the model), every top-level
       closed-loop test
   * - ``top:seq_short_drop``, large build
     - Re-acquisition after a short drop
     - ``seq_restart_points`` (valid data within B after a loss of phase
       lock and within 2 B after two eye losses), ``relock_latency``
       (codeword lock lost after a symbol slip and found again)
   * - ``top:seq_inverted_main_tap``, large build
     - Re-acquisition with an inverted main tap
     - ``seq_restart_points`` (start set read in CDR acquire after each
       restart), ``control_start_set``
   * - ``top:seq_lock_limit_path``, large build
     - The lock-step limit path
     - ``seq_step_timeouts`` (lock-step timeouts, ``LOCK_LIMIT`` 3 and 0, and
       valid data within 2 B after the fix)
   * - ``top:adapt_trims``, ``adapt_trims_zeros``, large build
     - Trim convergence on random and on all-zero payload (the second a
       known failure)
     - ``adapt_trims_idle_hold`` (trims adapted in the background under a
       programmed sub-ADC mismatch), ``control_clamps``

``seq_reset_under_traffic``, ``seq_loss_of_signal``,
``adapt_swap_between_updates``, ``adapt_freeze_and_steps`` and
``adapt_trims_idle_hold`` run in the large build's ``make test``, because no
other large-build CI test checks re-acquisition after a reset under traffic,
a real loss of signal, a swap between two adaptation updates, the step-size
controls, or the trims under a sub-ADC mismatch.

Feature matrix
~~~~~~~~~~~~~~

Each item of the specification is listed with the top-level tests of
``make test`` that check it in each build. Every test named was read for its
checks. The model comparison that almost every top-level test makes is not
repeated in each row.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Item
     - ``make test``, both builds
     - Elsewhere
   * - Target 1, latency of exactly 48 cycles in every mode and through
       re-lock
     - ``chain_latency_plain``, ``chain_latency_chase_precode_wraps``,
       ``latency_all_offsets`` (16 offsets, all four ``DEC_CFG`` modes),
       ``relock_latency``, ``lock_dp_reset_mid_traffic``,
       ``precode_switch_under_traffic``, ``timing_chain_*``
     - ``latency_all_offsets_long`` (160 offsets),
       ``relock_latency_long``
   * - Target 2, CDR lock at +-300 ppm within 4,000 cycles
     - None for the figure (long set). ``cdr_lock_edge_ppm`` and
       ``cdr_beyond_limit`` check lock up to and past the slew limit
     - ``cdr_target2_300ppm`` (known failure), ``cdr_acquire_grid``,
       ``cdr_acquire_grid_post0*_long``, ``cdr_lock_range_long``
   * - Target 3, SER under 0.2 UIpp jitter at most twice the jitter-free
       SER
     - None for the figure (long set). ``cdr_jitter_lock`` and
       ``timing_chain_jitter`` run at that jitter
     - ``timing_target3_long``, ``timing_target3_auto_long`` and their
       ``_post07`` tests
   * - Target 4, detector SER at most 1.25 times floating-point ML at
       1e-3 on three channels
     - None at the top level
     - ``mlsd:target4_*`` (long set, each build)
   * - Every codeword with two or fewer errors comes back exact (12,720
       pairs)
     - ``double_error_sweep_top`` (Chase and precoding off)
     - ``chase:test_chase_sweep`` in CI (Chase on and off, adversarial
       reliabilities), ``double_error_sweep_top_long`` and
       ``double_error_sweep_top_adversarial_long`` (Chase on)
   * - No codeword flagged corrected leaves a nonzero syndrome
     - An assertion in ``avr_chase`` (named in the README, the RTL was
       not read for this table), active in every test. Corrected
       codewords are made in ``double_error_sweep_top``,
       ``mon_counters_prbs7`` and ``mon_counters_prbs31_inverted``
     - ``chase:test_chase_cases``
   * - Interpolator code moves at most one step per cycle
     - The bench's slew check in ``cdr_*`` closed-loop tests, ``apb_*``
       traffic tests, ``chain_latency_*`` and every bring-up
       (``seq_converge_*``, ``seq_reset_under_traffic``)
     - Formal proof (``make formal``, in ``.ci/run``)
   * - Interpolator wrap through a full UI with no symbol lost or
       repeated
     - ``cdr_wrap_no_slip``, ``chain_latency_chase_precode_wraps``,
       ``cdr_lock_at_wrap``
     - ``cdr_lock_at_wrap_long``
   * - Error events straddling sub-block and cycle boundaries
     - None at the top level
     - ``mlsd:error_events_at_boundaries`` in CI, each build
   * - Coefficient swap under traffic
     - ``ffe_swap_under_traffic``, ``adapt_swap_between_updates``,
       ``adapt_swap_meets_update``, ``timing_chain_toggle_swap``
     -
   * - All-zero and all-one payloads during codeword search
     - ``lock_search_idle_payloads`` (16 offsets each),
       ``false_offset_idle_drop`` (all-zero)
     - ``lock_search_idle_payloads_long`` (160 offsets)
   * - Equal-weight Chase candidates
     - None at the top level
     - ``chase:test_chase_cases`` (``equal_weight_ties``) in CI
   * - Sub-ADC offset and gain correction adapted in the background
     - ``adapt_trims_idle_hold``, ``control_clamps``,
       ``apb_cap_statistics`` (programmed trims), and in the small build
       ``adapt_trims`` and ``adapt_trims_zeros`` (known failure)
     - ``adapt_trims`` and ``adapt_trims_zeros`` (large),
       ``adapt_trims_long``, ``adapt_trims_zeros_long``
   * - FFE with double-buffered coefficients swapped on a word boundary
     - ``regs_ffe_swap``, ``ffe_swap_under_traffic`` (equalized words
       against the model), ``adapt_swap_meets_update``
     -
   * - Sign-sign LMS adaptation with freeze and step-size controls
     - ``adapt_freeze_and_steps``, ``adapt_tap_step_follows_hunt``,
       ``adapt_swap_between_updates``, ``adapt_swap_meets_update``,
       ``control_clamps``, ``regs_ownership``
     - ``adapt_steady_long``
   * - CDR: phase detector, second-order loop, frequency integrator,
       lock detector
     - ``cdr_lock_zero_ppm``, ``cdr_lock_edge_ppm``,
       ``cdr_restart_clears_integrator``, ``cdr_integrator_clamp``,
       ``cdr_hold_and_step``, ``cdr_past_slew_limit``,
       ``cdr_unlock_after_failing_windows``,
       ``cdr_first_window_balance``, ``cdr_mag_floor``,
       ``cdr_eye_lock_rules``, ``cdr_jitter_lock``
     - ``cdr_lock_all_channels_long``, ``cdr_lock_all_channels_run23_long``,
       ``cdr_lock_range_long``, ``cdr_beyond_limit_long``
   * - Four-state soft-output detector
     - ``chain_latency_*`` and ``timing_chain_*`` (detector output
       against the model)
     - ``mlsd:test_mlsd`` in CI
   * - Demapper with optional precoding inverse
     - ``chain_latency_chase_precode_wraps``,
       ``precode_switch_under_traffic``, ``precode_switch_at_word_end``,
       ``latency_all_offsets``
     -
   * - Codeword lock: lock after 32 clean codewords, loss after 8
       uncorrectable in 64
     - ``lock_search_idle_payloads``, ``lock_confirm_uncorrectable``,
       ``lock_restart_in_confirm``, ``lock_restart_meets_hit``,
       ``lock_time_random_payload``, ``false_offset_idle_drop``,
       ``relock_latency`` (one loss after a slip)
     - Formal proof of the exact counts (``make formal``)
   * - Chase-II decoder
     - ``chain_latency_chase_precode_wraps``, ``latency_all_offsets``,
       ``relock_latency``, ``lock_dp_reset_mid_traffic`` (Chase on)
     - ``chase:test_chase_cases`` and ``chase:test_chase_sweep`` in CI
   * - Sequencer start-up and re-acquisition within a bound after loss
       of signal or lock
     - ``seq_converge_reset``, ``seq_converge_reset_post07``,
       ``seq_converge_random``, ``seq_restart_points``,
       ``seq_step_timeouts``, ``seq_valid_gating``, ``seq_los_config``,
       ``seq_loss_of_signal``, ``seq_los_offset`` (known failure in the
       small build), ``seq_reset_under_traffic``, and in the small build
       ``seq_short_drop``, ``seq_lock_limit_path`` and
       ``seq_inverted_main_tap``
     - ``seq_*_long``, ``seq_reacquire_statistics``
   * - Monitors: level histograms, slicer-against-detector estimate, FEC
       counters, PRBS7, PRBS15 and PRBS31 checker
     - ``mon_histogram``, ``mon_counters_prbs7``,
       ``mon_counters_prbs31_inverted``, ``mon_pattern_change`` (PRBS15
       to PRBS7), ``mon_pattern_change_unselected``,
       ``mon_resync_and_idle``, ``mon_snapshot_clear_collisions``,
       ``mon_dp_reset``
     - ``mon_counters_prbs15_long``, ``mon_hist_saturation_long``
   * - APB4 registers with shadow copies
     - ``regs_*`` (nine tests, ``regs_ffe_swap`` for the shadow bank),
       ``apb_access_during_hw_reset``
     -
   * - Each reset alone, in mid-traffic, and an access in the first
       cycle after each reset ends
     - ``regs_hw_reset_access``, ``apb_access_during_hw_reset``,
       ``apb_short_dp_reset``, ``apb_hw_reset_mid_traffic``,
       ``apb_dp_reset_mid_traffic``, ``lock_dp_reset_mid_traffic``,
       ``mon_dp_reset``, ``seq_reset_under_traffic``
     -
   * - Random initial state
     - ``chain_latency_plain`` with seeds 11, 23 and 37
     - Decoder and detector benches (above)

Target 4, error events across sub-block and cycle boundaries, and
equal-weight Chase candidates have no top-level test in either build. Each
is checked on its unit bench only.

Clock recovery and timing correction tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests close the loop through the channel model in every cycle and
compare every code, register read, slicer error word, corrected word, flag
and payload word with the lane model. While a loop test runs, ``STATUS`` is
read back to back, so the phase-lock flag is read in about every second
cycle. The quantities below are taken from the model's per-cycle state once
the run has matched the RTL.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
   * - Lock time
     - Cycles from the write that sets ``CDR_EN`` to the first cycle with
       phase lock.
   * - Slip
     - A change of the channel model's transmit symbol index minus ADC symbol
       index at the first sample of a word.
   * - Settled integrator
     - Mean of ``CDR_INTEG`` over the last 1,000 cycles of the run, in ppm.
       It must lie within the larger of 5 % of the offset and 1 ppm of the
       channel's offset.
   * - Slew limit
     - One code step per cycle, 10^6 / (64 N) ppm: 97.66 ppm (large) and
       195.31 ppm (small).

.. list-table::
   :header-rows: 1

   * - Test
     - Set
     - Cases
     - Pass condition
   * - ``cdr_acquire_grid``
     - long
     - +0.9, 0 and -0.9 of the slew limit, one channel each, rotated between
       the builds, one initial phase each
     - Lock within 4,000 cycles, then no drop of phase lock and no slip for
       the rest of the 6,000 cycles, integrator settled. From the first lock
       to the end of the run, phase lock is never set in the model or read
       set in ``STATUS`` while the phase against the data (slip plus
       sampling phase) is 1 UI or more from its value at the first lock
   * - ``cdr_acquire_grid_post03_long``, ``_post05_long``, ``_post07_long``
     - long
     - 0, +-0.3, +-0.6 and +-0.9 of the slew limit, from the eight initial
       phases -0.5 to +0.375 UI in steps of 1/8 UI, one channel each. Run k
       of a grid is fraction k // 8 and phase k % 8 in these lists and has
       seed 300 + k. Run 24 of the 0.5 grid (0 ppm from -0.5 UI) and run 18
       of the 0.7 grid (-0.3 of the slew limit from -0.25 UI) are left out
     - As above
   * - ``cdr_acquire_grid_post05_run24_long``,
       ``cdr_acquire_grid_post07_run18_long``
     - long
     - The runs left out of the grids above
     - As above
   * - ``cdr_lock_at_wrap``, ``cdr_lock_at_wrap_long``
     - CI, long
     - 0 ppm, initial phase chosen from a model run so that the lock point is
       code 63.5, one channel in CI (0.3 large, 0.7 small), every channel in
       the long set
     - As above, and the code crosses between 63 and 0 at least four times
       each way in the last 2,000 cycles
   * - ``cdr_jitter_lock``, ``cdr_jitter_lock_long``
     - CI, long
     - 0.2 UI peak-to-peak sinusoidal jitter at 1/2000 of the symbol rate,
       channel 0.7 in CI, every channel in the long set
     - As the grid
   * - ``cdr_beyond_limit``, ``cdr_beyond_limit_valid``
     - CI
     - 1.001 times the slew limit both ways, +300 and -300 ppm, codeword hunt
       and output enabled, 3,000 cycles each
     - Phase lock never 1 in the model or in any ``STATUS`` read (first test),
       ``payload_valid_o`` never high (second test)
   * - ``cdr_beyond_limit_long``, ``cdr_beyond_limit_valid_long``
     - long
     - The same cases over 200,000 cycles each
     - As above
   * - ``cdr_eye_lock_jitter``, ``cdr_eye_lock_jitter_post07``
     - CI
     - Manual mode with ``EYE_ARM`` at 0 ppm under the same jitter, the 0.5
       channel at 2.5 LSB rms and the 0.3 channel at 4.3 LSB rms (first
       test) or the 0.7 channel at 1.22 LSB rms (second test), noise near a
       symbol error rate of 1e-3, a hold of 3,000 cycles
     - Phase and eye lock both set within 5,000 cycles and read set in every
       ``STATUS`` read of the hold, every cycle matched with the model.
       ``CDR_EYE_COUNT`` is read four times after the hold and logged
   * - ``cdr_eye_lock_start_set``
     - long
     - Manual mode with ``EYE_ARM`` on the start set, loaded by
       ``CMD.START_LOAD`` with no adaptation, the 0.7 channel at 0.7 LSB rms
       and 0 ppm, the damaged lane of the eye-lock study with the smallest
       share, 16 lock windows after phase lock
     - Phase lock set within 5,000 cycles and read set in every ``STATUS``
       read after it, eye lock never read set under the reset
       ``CDR_EYE_CFG``, every cycle matched with the model. ``CDR_EYE_COUNT``
       is read four times and logged
   * - ``cdr_mag_floor``
     - CI
     - Manual mode (``CDR_EN``) on the 0.5 channel at 0 ppm. Six data-path
       resets with ``WINDOW_LOG2`` 0 or 1 written while the reset is held,
       then ``CDR_MAG_FLOOR`` and ``CDR_MAG_SUM`` read in turn for 48 cycles
       from the first or second cycle in which the loop runs. The order and
       the first cycle vary over the resets, so that each register is read
       in each window of the loop's first two cycles. Then a data-path reset
       at the reset ``WINDOW_LOG2`` of 8, phase lock, and ``WINDOW_LOG2`` 9
       written 100 cycles into a lock window. ``CDR_MAG_SUM``, ``CDR_MAG_FLOOR`` and
       ``STATUS`` are read after every window end and ``STATUS`` again at the
       window's end, until phase lock has been read set after two window ends
       in a row (at most 14 windows of 512 cycles)
     - Every read of either register that shows only windows within the
       first two cycles of the loop, where ``mag`` is 0, reads 0 (the floor
       empty), and every read after the first nonzero one is nonzero. The
       floor reads the same after the write as before it. From the reads
       alone, each floor after the write equals min(U1, L + (L >> CREEP)),
       phase lock is clear after every window end whose magnitude term
       fails, it rises only at the end of ``LOCK_WINDOWS`` windows in a row
       that pass the term and never between window ends, and it is set again
       within the 14 windows
   * - ``timing_chain_jitter``
     - CI
     - Whole chain under the jitter above, correction on, channel 0.7, Chase
       and precoding on, a late pair offset
     - Every word equal to the model, codeword lock, every valid codeword
       equal to the data sent 48 cycles earlier, at most 1 % of them
       misdecoded with a flag. The loop acquires with ``CDR_EN`` alone, and
       the hunt and the output are enabled once ``STATUS.CDR_LOCK`` reads 1,
       as the sequencer orders them
   * - ``timing_chain_bypass``
     - CI
     - Whole chain, correction in bypass, channel 0.3
     - As above
   * - ``timing_chain_toggle_swap``
     - CI
     - Whole chain under the jitter above, channel 0.5, Chase and precoding
       on. While codewords flow, ``TC_CFG.ENABLE`` is written 0 and then 1,
       the shadow bank is loaded with the main tap one step larger and the
       first post-cursor tap one step smaller and swapped in, and then it is
       loaded with the original taps and swapped back, 200 cycles apart
     - As ``timing_chain_jitter``, with the capture, equalized and slicer
       words also equal to the model. ``TC_CFG`` and the active bank read
       back as written. From the second cycle after the bypass write lands
       to the second cycle after the enable write lands, every corrected
       word equals the equalized word that entered the unit a latency
       earlier, and the correction changes the words on both sides. Every
       lane carries a valid codeword in every cycle from 100 cycles before
       the first write to the end
   * - ``timing_target3_long``
     - long
     - Target 3 in the lane model on every channel, then an RTL run at the
       same noise under jitter (12,000 cycles large, 20,000 small)
     - Ratio at most 2 on the 0.3 and 0.5 channels, phase lock held and the
       RTL run equal to the model on every channel
   * - ``timing_target3_post07_long``
     - long
     - The lane-model runs of ``timing_target3_long`` on the 0.7 channel
     - Ratio at most 2
   * - ``timing_target3_auto_long``
     - long
     - Target 3 on the RTL on the 0.3 and 0.5 channels with the lane brought
       up by the sequencer in automatic mode, at the noise of the model's
       search. Without and with jitter, 3e6 symbols over the same records
       from 3,000 cycles after the later of the two first valid codewords
     - Ratio at most 2, with the 95 % interval from paired batches of five
       jitter periods. ``DATA_VALID`` from the first valid codeword to the
       end with no restart, eye lock in every measured cycle and in every
       ``STATUS`` read, every lane valid, RTL equal to the model
   * - ``timing_target3_auto_post07_long``
     - long
     - The same runs on the 0.7 channel
     - Ratio at most 2, RTL equal to the model
   * - ``timing_target3_auto_post07_hold_long``
     - long
     - The runs of ``timing_target3_auto_post07_long``
     - The checks of ``timing_target3_auto_long`` other than the ratio

The noise of target 3 is the level at which the lane model, correction on
and no jitter, reaches a symbol error rate of 1e-3 (400,000 symbols per grid
point, log-linear interpolation), as in the Jitter study. At that noise 3e6
symbols are run without and with jitter, with the same symbols and noise
samples, and the decisions of the bit-exact detector model are compared with
the transmitted symbols. The 95 % interval of the ratio comes from 60 paired
batches.

In ``timing_target3_auto_long`` and its 0.7 tests every ADC symbol s is placed by its own
sampling instant t(s) in the channel model, in transmit UI, and carries
transmit symbol rint(t(s) - p), where p is the mean of t(s) - s over the
measured window. The jitter and the loop keep t(s) - p within a fraction of
a UI, while a slip moves it by a whole UI. The whole-chain and precoding
switch tests and the bring-up study (``doc/jitter_study.rst``) start every
pair at the first sample s for which rint(t(s) - p) is the pair's first
symbol, with p the circular mean of t(s) - s over the last 1,024 cycles of
the run, between -0.5 and 0.5. The other tests take the slip of a word from
its first sample. They run without jitter, but a lane that settles near half
a UI from the grid can still cross the rounding point with the loop's own
wander.

Adaptation and sequencing tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The adaptation engine and the sequencer are modelled in ``adapt.py`` and
``seq.py`` and composed into ``rxdsp.py``. Their self-checks
(``test_model_adapt.py``, ``test_model_seq.py``) test the rules that the
documents state, among them the held directions, the clamps, the update
timing, the swap and load rules, the transitions, the re-acquisition bound B
and the miss probability p. They also check that the batched detector and the
lazily started back end give the same outputs as the plain cycle model.

In automatic mode the detector model starts with the hunt and rebuilds its
state from the inputs of the last 80 cycles, because the back end shows
nothing before that. The decoder model batches in the same way. The words in
its nine-cycle pipeline are decoded together when the oldest reaches the
head, so an entry of ``ChaseModel.pipe`` holds only the valid flag and the
epoch until then, and a cycle's result is read with ``head()``.

The tests below run from a hardware reset with only ``SEQ_CTRL`` written,
unless the row says otherwise. Every run is compared with the model word for
word, adapted values included, and every valid codeword is checked against
the data sent 48 cycles earlier. A wrong codeword that carries neither flag
fails the test, and flagged ones may make up at most 1 %. Each bring-up must
reach valid data within B = 25,095 cycles of its entry into CDR acquire (the
Sequencer document).

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``seq_converge_reset``
     - Automatic mode from reset, noise 1.0 ADC LSB rms, random initial phase
       and pair offset. CI: the 0.3 and 0.5 channels (small), the 0.5 channel
       (large), and the 0.7 channel in both builds as
       ``seq_converge_reset_post07``. Long: all three in both builds.
     - Valid within B, model, payload by latency, final step ``DATA_VALID``.
   * - ``seq_converge_random``
     - Random taps (one set with a negative main tap), estimates within the
       reset ratio, levels and trims written before ``AUTO``.
     - As above, through the start set.
   * - ``seq_reset_under_traffic``
     - Hardware reset in traffic with the ``AUTO`` write held in its access
       phase so that it completes in the first cycle out of reset, then the
       data-path reset in traffic with a read in the first cycle after it.
     - Valid within B after each reset, no payload flag during the
       data-path reset, model, payload.
   * - ``seq_loss_of_signal``
     - Zero input for 3,000 cycles (long: also noise of 1.5 LSB rms, all
       channels).
     - ``SIGNAL_LOW`` and a ``LOS`` restart during the loss, valid low from
       two windows after the loss, valid again within two windows plus B of
       the return and within B of the last entry into CDR acquire.
   * - ``seq_los_offset``
     - Bring-up on the 0.5 channel at 0 ppm, zero input for 3,000 cycles,
       longer than the first phase lock after a clear takes, and the line
       back at +25 ppm (large) or +50 ppm (small).
     - The checks of ``seq_loss_of_signal`` after the return, and then every
       lane valid in each of the 600 cycles from the first valid codeword.
       The restarts from the loss on are logged with their causes and
       cycles.
   * - ``seq_short_drop``
     - Noise far above the loss-of-signal threshold for 40 cycles, fewer than
       one loss-of-signal window.
     - No ``LOS`` restart, valid again within the codeword-lock loss time
       (64 codewords and the pipeline) plus M (16 X + 1) plus B.
   * - ``seq_inverted_main_tap``
     - The adapted taps swapped back in with the main tap inverted, which
       adaptation never repairs.
     - No ``LOS`` restart, CDR acquire within M (16 X + 1) of leaving
       ``DATA_VALID`` (M (16 X + 1) + E when an eye-loss restart falls in
       between), valid again within the same bound as ``seq_short_drop``
       with E added in the same way, to the lock path and to an attempt.
   * - ``seq_lock_limit_path``
     - The precoding inverse switched on in ``DATA_VALID`` while the
       transmitter does not precode, so the eye and phase lock stay good and
       no codeword locks, then switched off again.
     - No ``PHASE_LOSS`` or ``LOS`` restart, ``LOCK_LIMIT`` restarts, the
       first CDR acquire within M (16 X + 1) of leaving ``DATA_VALID``,
       every failing attempt within B, valid within 2 B of the fix.
   * - ``seq_reacquire_statistics``
     - 0.5 channel, noise set in the run to a detector error rate near 1e-3,
       one sweep per lock step (``LOCK_TIMEOUT`` = P/16 + 4), ``HUNT_RESTART``
       repeated. ``seq_reacquire_statistics``: 12 restarts.
       ``seq_reacquire_statistics_long``: 200. Both are in the long set.
     - The run's detector error rate within a factor of two of 1e-3, and the
       share of lock steps that time out not above p (binomial test at a
       significance of 1e-3, p from the formula of the Sequencer document at the
       stated and at the measured rate).
   * - ``adapt_swap_between_updates``
     - A software tap set (the adapted set with the outer taps moved by 6)
       written to the shadow bank and swapped a few cycles after an update.
     - The swap falls between two updates, exactly one update follows before
       the taps are frozen, and every tap is within one update of the
       software value.
   * - ``adapt_freeze_and_steps``
     - Freeze bits, writes to owned and frozen values, step exponents 15 and
       3 for the estimates.
     - Frozen groups do not move, owned values refuse writes with
       ``pslverr_o``, frozen ones take them, ``OWNED`` status, a step of
       2^-15 holds the estimates and 2^-3 moves them.
   * - ``adapt_tap_step_follows_hunt``
     - After an automatic bring-up on the 0.5 channel, manual mode with only
       the taps adapting, four windows of 32 periods: ``HUNT_EN`` clear and
       set with ``TAPS`` 4 and ``TAPS_LOCK`` 15, then set and clear with the
       fields exchanged. The taps are frozen while they are read.
     - Every tap moves within what the selected field allows over the
       window's K updates (floor(K N 2^-s) + 1), every window has at least
       30 updates, and in a window with the coarse step some tap moves
       further than the fine field would allow.
   * - ``adapt_trims``, ``adapt_trims_zeros``
     - Sub-ADC offsets of -1.5 to 1.5 LSB and gains of -4 % to +4 % in the
       channel, random payload (``adapt_trims``) and all-zero payload
       (``adapt_trims_zeros``). Long (``adapt_trims_long``,
       ``adapt_trims_zeros_long``): all channels.
     - Trims within 2 (offset) and 3 (gain) LSB rms of the compensating
       trims about their means, trim means held, level span unchanged
       (bounds of the Adaptation engine document). The all-zero payload
       tests also hold their trims within the same bounds of the
       random-payload trims of the channel, so they run those cases too
       unless they run in the process of the random-payload test.
   * - ``adapt_steady_long``
     - 30,000 cycles of traffic after convergence, all channels.
     - ``H0`` and ``H1`` within 4 and the levels within 3 of their values at
       the start of the window, span unchanged, ``H1`` within the ratio.
   * - ``seq_restart_points``
     - From ``DATA_VALID`` on the 0.5 channel (``EST_DWELL`` 0x40):
       ``HUNT_RESTART``, eye lock made impossible (``CDR_EYE_CFG`` 0) twice
       in one attempt while the precoding inverse keeps the lock steps
       running, the phase-lock balance threshold set to 0, and a
       loss-of-signal ``THRESHOLD`` of 255.
     - Each restart enters the step that the Sequencer document gives and counts
       its cause once: ``CW_LOSS`` into ``CW_LOCK``, the first ``EYE_LOSS``
       into ``EQ_ADAPT`` and the second into ``CDR_ACQUIRE``,
       ``PHASE_LOSS`` and ``LOS`` into ``CDR_ACQUIRE``. The step holds in
       CDR acquire while ``SIGNAL_LOW`` is set, every adapted value read in
       CDR acquire is the reset start set, valid returns within B, model,
       payload.
   * - ``seq_step_timeouts``
     - Zero input with ``CDR_TIMEOUT`` 4, ``EST_TIMEOUT`` 0x20 below
       ``EST_DWELL`` 0x40, ``EYE_GATE`` with eye lock made impossible and
       ``EST_TIMEOUT`` 0x60, then ``LOCK_TIMEOUT`` 0x10 with ``LOCK_LIMIT``
       3 and 0 under a precoding mismatch.
     - The ``CDR_TIMEOUT`` count equals the number of 65-cycle periods since
       the entry. The estimates step ends on its timeout within 16 * 0x20 + 8
       cycles of its first read, and with ``EYE_GATE`` it outlasts its dwell
       and ends on ``EST_TIMEOUT``. ``LOCK_LIMIT`` - 1 ``LOCK_TIMEOUT``
       restarts (none for 0 and 1), ``LOCK_TIMEOUTS`` read 0 up to
       ``LOCK_LIMIT`` - 1, then one ``LOCK_LIMIT`` restart into
       ``CDR_ACQUIRE``, where every adapted value is the reset start set,
       model.
   * - ``seq_valid_gating``
     - Manual mode with the channel's equalizer loaded and the hunt on,
       first without and then with ``OUTPUT_EN``, then automatic mode with
       ``OUTPUT_EN`` left set in ``ENABLE``, then manual mode again and
       ``OUTPUT_EN`` cleared.
     - No valid while ``OUTPUT_EN`` is clear although the codeword is
       locked, valid with it, and in every cycle with valid the model shows
       codeword lock, the output enable and, in automatic mode,
       ``DATA_VALID`` in the cycle before, model.
   * - ``seq_los_config``
     - A constant ADC code in manual mode, windows of 2^0, 2^3, 2^8 and
       2^2 words, thresholds m, m + 1 and 0, where m is the mean magnitude
       that ``SEQ_LOS_STAT`` shows. Then zero input with thresholds 0 and 1.
     - ``SEQ_LOS_STAT`` is N 2^W m for every window, ``SIGNAL_LOW`` in
       ``SEQ_STATUS`` and ``STATUS`` is set exactly when
       M < ``THRESHOLD`` N 2^W, a threshold of 0 never flags, model.
   * - ``seq_phase_lock_through_adapt``
     - Automatic mode from reset on the 0.3 and 0.7 channels, where the
       start set leaves the most ISI. Long set.
     - As ``seq_converge_reset``, and the model's phase lock set in every
       cycle of the equalizer, estimate, lock and data-valid steps before
       the first valid codeword, which must include the equalizer step, with
       no ``PHASE_LOSS`` restart.
   * - ``seq_jitter_bring_up``
     - Automatic mode from reset on the 0.7 channel under the target 3
       jitter, at the noise of the lane model's 1e-3 point found by
       ``timing_target3_auto_post07_long`` (1.216 LSB rms large, 1.237
       small), seed 570. After the first valid codeword ``STATUS`` and
       ``CDR_STATUS`` are read in turn for 2,400 cycles. CI set.
     - The bring-up requirement of the Sequencer document, as the bring-up
       study applies it. Model, slew and payload by latency as
       ``seq_converge_reset``, with the wrong valid codewords counted as
       uncorrectable, corrected (a miscorrection) or without a flag. Each
       attempt reaches ``DATA_VALID``, or ends in the next entry into CDR
       acquire, within B, or within B + E when it contains an eye-loss
       restart, so a run of k attempts comes up within k bounds. The
       restart counters show no ``PHASE_LOSS``, ``EYE_LOSS``,
       ``CDR_TIMEOUT`` or ``EST_TIMEOUT`` restart. The model's rotation
       flag Rt is clear in every cycle outside CDR acquire, and the phase
       moves by at most 2 UI after any entry into the equalizer step. In the
       2,400 cycles from the first valid codeword the model keeps phase and
       codeword lock and ``DATA_VALID`` in every cycle, eye lock is set and
       then held, and every read shows phase lock, codeword lock, eye lock
       once it is set and ``ROTATION`` clear. The number of runs that need
       a second lock step or attempt must lie within the one-sided 95 %
       binomial limit for p^v at an error rate of 2e-3, which is 0 for one
       run.
   * - ``seq_jitter_bring_up_long``
     - As ``seq_jitter_bring_up``, with seeds 571 to 575 on the 0.3
       channel, 576 to 580 on the 0.5 channel and 581 to 585 on the 0.7
       channel, each at its channel's 1e-3 noise (4.263, 2.985 and 1.216
       LSB rms large, 4.303, 2.996 and 1.237 small). Seed 570 is left to
       the CI test. Long set.
     - The checks of ``seq_jitter_bring_up`` in every run, and the binomial
       limit for the five runs of each channel, which is also 0. The
       figures of every run are logged, and a failure names every failing
       run.
   * - ``seq_counter_saturation_long``
     - Zero input, ``CDR_TIMEOUT`` 1, about 1.12 million cycles without
       the bench record.
     - The ``CDR_TIMEOUT`` count is within 2 of one per 17 cycles at 17,000
       and 1,114,010 cycles, reads 65,535 past the limit and still 65,535
       3,400 cycles later, the other counts stay 0.
   * - ``control_start_set``
     - Start-set loads by ``CMD.START_LOAD`` with the estimates frozen, with
       ``FFE_SWAP`` in the same write, and with both and the taps frozen.
       Then automatic mode with zero input (``CDR_TIMEOUT`` 8): the first
       entry after the hardware reset, re-entries with the estimates frozen
       and unfrozen, and the first entry after a data-path reset.
     - A frozen group keeps its value and the others take the start set.
       With the swap the banks exchange and the start taps are in the new
       active bank, the former active bank is the shadow. With the taps
       frozen only the swap acts. Every entry into CDR acquire loads the
       start set, the model shows the swap and the load in one cycle.
   * - ``control_clamps``
     - Random ADC words, every group adapted in manual mode with step
       exponent 1, from values at the ends of their ranges.
     - Model, and no value moves between two reads by more than N/2, the
       most one update allows, so none wraps.

Cover points
------------

Points named ``tb_`` are recorded by the bench, because they depend on the
stimulus. Every other point is a ``cover property`` in the module named.

.. list-table::
   :header-rows: 1

   * - Point
     - Where
     - What it shows
     - Builds
   * - ``c_swap_under_traffic``
     - ``avr_rxdsp``
     - A bank swap in a cycle with a valid codeword on the payload port.
     - large, small
   * - ``c_swap``
     - ``avr_ffe``
     - A bank swap.
     - large, small
   * - ``c_swap_with_update``
     - ``avr_ffe``
     - A swap in the cycle in which adaptation presents new taps, which are
       discarded.
     - large, small
   * - ``c_swap_with_write``
     - ``avr_ffe``
     - A swap and a shadow write in one cycle, which APB cannot produce.
     - large, small
   * - ``c_swap_at_commit``
     - ``avr_adapt``
     - A swap in the cycle u of an update with a group due, which drops the
       update.
     - large, small
   * - ``c_update_with_swap``
     - ``avr_adapt``
     - New taps on ``ffe_update_o`` in the cycle of a swap.
     - large, small
   * - ``c_load_with_swap``
     - ``avr_adapt``
     - A start-set load and a swap in one cycle.
     - large, small
   * - ``c_carry_nonzero``
     - ``avr_ffe_slicer``
     - A word whose last decision, carried to the next word, is not the
       lowest level.
     - large, small
   * - ``tb_wrap_full_ui_up``
     - top bench
     - After phase lock the code turns through 64 steps upward across the
       wrap with one slip value, so no symbol is lost or repeated.
     - large, small
   * - ``tb_wrap_full_ui_down``
     - top bench
     - The same turn downward.
     - large, small
   * - ``c_wrap_up``
     - ``avr_cdr_loop``
     - The code steps from 63 to 0.
     - large, small
   * - ``c_wrap_down``
     - ``avr_cdr_loop``
     - The code steps from 0 to 63.
     - large, small
   * - ``c_saturated_high``
     - ``avr_cdr_loop``
     - The slew limiter holds back an upward command.
     - large, small
   * - ``c_saturated_low``
     - ``avr_cdr_loop``
     - The slew limiter holds back a downward command.
     - large, small
   * - ``c_integ_clamp``
     - ``avr_cdr_loop``
     - The integrator sum passes its limit and is clamped.
     - large, small
   * - ``c_step_command``
     - ``avr_cdr_loop``
     - A step command in hold.
     - large, small
   * - ``c_settle_holds_integral``
     - ``avr_cdr_loop``
     - ``settle_i`` drops the integral increment of a nonzero vote sum.
     - large, small
   * - ``c_sum_positive``
     - ``avr_cdr_pd``
     - A positive phase-detector sum.
     - large, small
   * - ``c_sum_negative``
     - ``avr_cdr_pd``
     - A negative phase-detector sum.
     - large, small
   * - ``c_threshold_negative``
     - ``avr_cdr_error``
     - A negative eye threshold.
     - large, small
   * - ``c_outer_error_dropped``
     - ``avr_cdr_error``
     - A nonzero error on an outer-level decision, which the magnitude sum
       leaves out.
     - large, small
   * - ``c_span_step``
     - ``avr_cdr_rotation``
     - A rotation span that confirms Rt with no fast step in it steps the
       integrator.
     - small
   * - ``c_step_up``
     - ``avr_cdr_rotation``
     - The rotational detector steps the integrator up.
     - large, small
   * - ``c_step_down``
     - ``avr_cdr_rotation``
     - The rotational detector steps the integrator down.
     - large, small
   * - ``c_first_span_end``
     - ``avr_cdr_rotation``
     - The first rotation span after a clear ends and decides nothing.
     - large, small
   * - ``c_settle_voids_span``
     - ``avr_cdr_rotation``
     - A rotation span with ``settle_i`` ends after a decided one and
       decides nothing.
     - large, small
   * - ``c_rotation_set``
     - ``avr_cdr_rotation``
     - A rotation span sets Rt.
     - large, small
   * - ``c_rotation_cleared``
     - ``avr_cdr_rotation``
     - A rotation span clears Rt.
     - large, small
   * - ``c_fast_span_dead``
     - ``avr_cdr_rotation``
     - A fast span ends inside its dead zone while Rt is set.
     - large, small
   * - ``c_phase_lock_gained``
     - ``avr_cdr_lock``
     - Phase lock set after LOCK_WINDOWS passing windows.
     - large, small
   * - ``c_phase_lock_lost``
     - ``avr_cdr_lock``
     - Phase lock cleared after UNLOCK_WINDOWS failing windows.
     - large, small
   * - ``c_phase_lock_cleared``
     - ``avr_cdr_lock``
     - Phase lock cleared by a loop restart or by the loop stopping.
     - large, small
   * - ``c_wrap_judged``
     - ``avr_cdr_lock``
     - A window fails the wrap test (excluded, see Coverage).
     - large, small
   * - ``c_lock_lost_to_rotation``
     - ``avr_cdr_lock``
     - Phase lock cleared by Rt in a cycle that is not a window end.
     - small
   * - ``c_pass_counted_in_rotation``
     - ``avr_cdr_lock``
     - A passing window counted while Rt is set.
     - large, small
   * - ``c_eye_lock_gained``
     - ``avr_cdr_lock``
     - Eye lock set.
     - large, small
   * - ``c_eye_lock_lost``
     - ``avr_cdr_lock``
     - Eye lock cleared after failing windows while phase lock holds.
     - large, small
   * - ``c_eye_lock_lost_with_phase``
     - ``avr_cdr_lock``
     - Eye lock cleared together with phase lock.
     - large, small
   * - ``c_eye_lock_disarmed``
     - ``avr_cdr_lock``
     - Eye lock cleared by ``eye_arm_i`` going low.
     - large, small
   * - ``c_lock_lost_to_magnitude``
     - ``avr_cdr_lock``
     - Phase lock cleared at a window end whose magnitude term fails, with
       Rt clear and Rd set.
     - large, small
   * - ``c_mag_capped``
     - ``avr_cdr_lock``
     - A cycle's ``mag`` above the cap, so the cap enters the magnitude sum.
     - large, small
   * - ``c_read_only_write``
     - ``avr_cdr_regs``
     - A write to a read-only register of the clock-recovery window, refused.
     - large, small
   * - ``tb_event_across_block``
     - mlsd bench
     - A detector error event decided across the edge of two 16-symbol
       blocks.
     - large, small
   * - ``tb_event_across_input_word``
     - mlsd bench
     - A detector error event decided across the edge of two input words.
     - large, small
   * - ``tb_event_across_output_word``
     - mlsd bench
     - A detector error event decided across the edge of two output words.
     - large, small
   * - ``c_bm_clipped``
     - ``avr_mlsd_pair``
     - A branch metric clipped at its largest value.
     - large, small
   * - ``c_mid_gap_zero``
     - ``avr_mlsd_pair``
     - Two middle states tie in a two-step branch metric.
     - large, small
   * - ``c_cut_zero``
     - ``avr_mlsd_stage``
     - Two paths tie in a compare-select.
     - large, small
   * - ``c_best_not_zero``
     - ``avr_mlsd_block``
     - The best end state of a block is not state 0.
     - large, small
   * - ``c_mode_on``
     - ``avr_demap``
     - The precoding inverse switched on at a pair boundary.
     - large, small
   * - ``c_mode_off``
     - ``avr_demap``
     - The precoding inverse switched off at a pair boundary.
     - large, small
   * - ``c_boundary_last``
     - ``avr_demap``
     - A pair boundary at the last symbol of a word.
     - large, small
   * - ``tb_search_all_zeros``
     - top bench
     - Codeword search on an all-zero payload from reset, locked at the true
       offset.
     - large, small
   * - ``tb_search_all_ones``
     - top bench
     - The same with an all-one payload.
     - large, small
   * - ``c_hit``
     - ``avr_cwlock_fsm``
     - A hit in ``HUNT``, which moves to ``CONFIRM``.
     - large, small
   * - ``c_lock``
     - ``avr_cwlock_fsm``
     - ``CONFIRM`` to ``LOCKED`` on the 32nd clean codeword.
     - large, small
   * - ``c_confirm_uncorrectable``
     - ``avr_cwlock_fsm``
     - An uncorrectable codeword returns ``CONFIRM`` to ``HUNT``.
     - large, small
   * - ``c_confirm_fail``
     - ``avr_cwlock_fsm``
     - ``CONFIRM`` to ``HUNT`` by either rule.
     - large, small
   * - ``c_drop_window``
     - ``avr_cwlock_fsm``
     - ``LOCKED`` lost by 8 uncorrectable codewords in 64.
     - large, small
   * - ``c_drop_syndrome_run``
     - ``avr_cwlock_fsm``
     - ``LOCKED`` lost by 64 codewords without a zero syndrome.
     - large, small
   * - ``c_loss``
     - ``avr_cwlock_fsm``
     - ``LOSSES`` increments.
     - large, small
   * - ``c_restart_confirm``
     - ``avr_cwlock_fsm``
     - ``HUNT_RESTART`` in ``CONFIRM``.
     - large, small
   * - ``c_restart_locked``
     - ``avr_cwlock_fsm``
     - ``HUNT_RESTART`` in ``LOCKED``.
     - large, small
   * - ``c_restart_meets_hit``
     - ``avr_cwlock_fsm``
     - ``HUNT_RESTART`` in the cycle of a hit, the restart wins.
     - large, small
   * - ``c_zero``
     - ``avr_cwlock_hunt``
     - A tested offset with zero syndromes in both codewords.
     - large, small
   * - ``c_last_candidate``
     - ``avr_cwlock_hunt``
     - A test launched at candidate offset 159.
     - large, small
   * - ``c_double_a``
     - ``avr_cwlock_align``
     - Two A slots in a row, which drop the held B.
     - small
   * - ``c_double_b``
     - ``avr_cwlock_align``
     - Two B slots in a row.
     - small
   * - ``c_last_word_used``
     - ``avr_cwlock_align``
     - A pair that needs the last word of the aligner window.
     - large, small
   * - ``c_chase_correction``
     - ``avr_chase``
     - A codeword decoded by a test pattern other than pattern 0.
     - large, small
   * - ``c_equal_weights``
     - ``avr_chase``
     - The chosen pattern ties in weight with another, and the lowest index
       wins.
     - large, small
   * - ``c_pattern0_over_lighter``
     - ``avr_chase``
     - Pattern 0 decodes and is kept over a lighter pattern.
     - large, small
   * - ``c_uncorrectable``
     - ``avr_chase``
     - An uncorrectable codeword.
     - large, small
   * - ``c_enter_idle``
     - ``avr_seq_fsm``
     - Entry into ``IDLE`` when ``AUTO`` is cleared.
     - large, small
   * - ``c_enter_cdr_acquire``
     - ``avr_seq_fsm``
     - Entry into ``CDR_ACQUIRE``.
     - large, small
   * - ``c_enter_eq_adapt``
     - ``avr_seq_fsm``
     - Entry into ``EQ_ADAPT``.
     - large, small
   * - ``c_enter_est_adapt``
     - ``avr_seq_fsm``
     - Entry into ``EST_ADAPT``.
     - large, small
   * - ``c_enter_cw_lock``
     - ``avr_seq_fsm``
     - Entry into ``CW_LOCK``.
     - large, small
   * - ``c_enter_data_valid``
     - ``avr_seq_fsm``
     - Entry into ``DATA_VALID``.
     - large, small
   * - ``c_los``
     - ``avr_seq_fsm``
     - A ``LOS`` restart.
     - large, small
   * - ``c_phase_loss``
     - ``avr_seq_fsm``
     - A ``PHASE_LOSS`` restart.
     - large, small
   * - ``c_eye_loss_to_eq``
     - ``avr_seq_fsm``
     - An ``EYE_LOSS`` restart into ``EQ_ADAPT``.
     - large, small
   * - ``c_eye_loss_to_cdr``
     - ``avr_seq_fsm``
     - A second ``EYE_LOSS`` restart of an attempt, into ``CDR_ACQUIRE``.
     - large, small
   * - ``c_cw_loss``
     - ``avr_seq_fsm``
     - A ``CW_LOSS`` restart.
     - large, small
   * - ``c_cdr_timeout``
     - ``avr_seq_fsm``
     - A ``CDR_TIMEOUT`` restart.
     - large, small
   * - ``c_est_timeout``
     - ``avr_seq_fsm``
     - An ``EST_TIMEOUT`` restart.
     - large, small
   * - ``c_lock_timeout``
     - ``avr_seq_fsm``
     - A ``LOCK_TIMEOUT`` restart.
     - large, small
   * - ``c_lock_limit``
     - ``avr_seq_fsm``
     - A ``LOCK_LIMIT`` restart.
     - large, small
   * - ``c_read_only_write``
     - ``avr_seq``
     - A write to a read-only register of the sequencer window, refused.
     - large, small
   * - ``c_lock``
     - ``avr_mon_prbs``
     - The PRBS checker locks.
     - large, small
   * - ``c_lock_prbs7``
     - ``avr_mon_prbs``
     - The checker locks on PRBS7.
     - large, small
   * - ``c_lock_prbs15``
     - ``avr_mon_prbs``
     - The checker locks on PRBS15.
     - large, small
   * - ``c_lock_prbs31``
     - ``avr_mon_prbs``
     - The checker locks on PRBS31.
     - large, small
   * - ``c_unlock_by_errors``
     - ``avr_mon_prbs``
     - The checker loses lock on errors.
     - large, small
   * - ``c_saturates``
     - ``avr_mon_counter``
     - A monitor counter increment at its largest value.
     - large, small
   * - ``c_disagreement``
     - ``avr_mon_disagree``
     - Slicer and detector decisions differ.
     - large, small
   * - ``c_bin_saturated``
     - ``avr_mon_hist``
     - A histogram bin increment at its largest value.
     - large, small
   * - ``c_clipped_low``
     - ``avr_mon_hist``
     - A histogram sample below the first bin.
     - large, small
   * - ``c_clipped_high``
     - ``avr_mon_hist``
     - A histogram sample above the last bin.
     - large, small
   * - ``c_read_only_write``
     - ``avr_mon_regs``
     - A write to a read-only register of the monitor window, refused.
     - large, small
   * - ``c_snapshot_and_clear``
     - ``avr_mon_regs``
     - Snapshot and clear in one command.
     - large, small
   * - ``c_unmapped_read``
     - ``avr_regs``
     - A read of an address that no unit maps, answered with ``pslverr_o``.
     - large, small
   * - ``c_unmapped_write``
     - ``avr_regs``
     - A write of an address that no unit maps, answered with ``pslverr_o``.
     - large, small
   * - ``c_read_only_write``
     - ``avr_regs``
     - A write to a read-only register of the block's own window, refused.
     - large, small
   * - ``c_enable_refused``
     - ``avr_regs``
     - A write of ``ENABLE`` while ``AUTO`` is set, refused.
     - large, small
   * - ``c_read_only_write``
     - ``avr_adapt_regs``
     - A write of ``ADAPT_STATUS``, refused.
     - large, small
   * - ``c_trim_owned``
     - ``avr_adapt_regs``
     - A ``TRIM`` write refused while adaptation owns the trims.
     - large, small
   * - ``c_target_owned``
     - ``avr_adapt_regs``
     - A ``DET_TARGET`` write refused while adaptation owns the estimates.
     - large, small
   * - ``c_target_ratio``
     - ``avr_adapt_regs``
     - A ``DET_TARGET`` write refused by the post-cursor ratio.
     - large, small
   * - ``c_levels_owned``
     - ``avr_adapt_regs``
     - A ``DET_LEVELS`` write refused while adaptation owns the levels.
     - large, small
   * - ``c_start_ratio``
     - ``avr_adapt_regs``
     - A ``START_TARGET`` write refused by the post-cursor ratio.
     - large, small
   * - ``c_slope_owned``
     - ``avr_adapt_regs``
     - A ``SLOPE`` write refused while adaptation owns the slope taps.
     - large, small
   * - ``c_slope_load_meets_write``
     - ``avr_adapt_regs``
     - A ``SLOPE`` write in the cycle of a start-set load of an unowned
       slope group (excluded, see Coverage).
     - large, small
   * - ``c_slope_update_withheld``
     - ``avr_adapt``
     - A slope update withheld in the first period after a swap, a load or
       the data-path reset.
     - large, small
   * - ``c_below_threshold``
     - ``avr_adapt_slope_vote``
     - A voting block whose phase is nonzero but under ``SLOPE_THRESHOLD``.
     - large, small
   * - ``c_negative_counted``
     - ``avr_adapt_slope_vote``
     - A counted block with a negative phase.
     - large, small
   * - ``c_slope_spread_withheld``
     - ``avr_adapt_update``
     - A slope tap's vote withheld by the quarter-sign rule.
     - large, small
   * - ``c_slope_clamped``
     - ``avr_adapt_update``
     - A slope tap held at the end of its range (excluded, see Coverage).
     - large, small
   * - ``c_tap_lock_step``
     - ``avr_adapt_update``
     - A tap update with ``TAPS_LOCK`` while hunting is enabled, the two steps differing.
     - large, small
   * - ``c_tap_plain_step``
     - ``avr_adapt_update``
     - A tap update with ``TAPS`` while hunting is disabled, the two steps differing.
     - large, small
   * - ``c_window_end``
     - ``avr_adc_cap``
     - A statistics window ends.
     - large, small
   * - ``c_sample_saturated``
     - ``avr_adc_cap``
     - A trimmed sample at either end of its range.
     - large, small

Coverage
--------

``make coverage`` gives the line and branch coverage of ``rtl/`` and checks
the cover points above, from the coverage files that ``make test`` leaves.
Every test folder of the top, decoder and detector benches that holds a
``results.xml`` must hold the Verilator coverage file of that run.
``scripts/coverage.py`` merges them with ``verilator_coverage``, over both
builds for the figures and once per build for the cover points. The decoder
bench has no build parameter and counts for both builds, and the detector
bench for the build it was built for.

.. list-table::
   :header-rows: 1

   * - Figure
     - Verilator points counted
   * - Lines
     - The line points (statement blocks and the arms of ``if`` and
       ``case`` statements), each spread over the source lines it spans, as
       in the ``DA`` records that ``verilator_coverage --filter-type line
       --write-info`` writes. A line is covered when a point on it was hit.
   * - Branches
     - Every decision arm once: the ``if``, ``elsif``, ``else`` and ``case``
       line points and the ``if``, ``else``, ``cond_then`` and
       ``cond_else`` branch points. An arm is covered when it was hit in
       any instance in either build.
   * - Cover points
     - The ``cover property`` points (``AVR_COVER`` in
       ``rtl/common/avr_assert.svh``) by module and name, and the bench
       points that a test records in ``bench_covers.txt`` in its folder
       through ``dv/cover.py``.

The target is 90 % of the lines and 90 % of the branches in every unit
(``rtl/<unit>/``) and in total. Lines are left out only through
``dv/coverage/exclusions.txt``, one entry per line with the file, the line or
range and the reason. An entry removes every point on its lines, including a
covered ``else`` arm that Verilator places on the same line, and a cover
point on an excluded line is not required. The target fails on a unit or
total below the figure, a cover point not hit in a build named in its row or
missing from the table, an exclusion without a reason or matching no point,
a test folder without a coverage file, an empty file or a line that cannot be
parsed.

Verilator 5.052 counts an arm after the arm's statements, so an arm of a
function that ends in ``return`` reads 0 even when it runs. These arms count
as missed and are not excluded. They are the clamps of ``clamp_acc`` and
``vote_sign`` (``avr_adapt_update``), ``clamp_threshold`` (``avr_target``),
the sample clamp of ``avr_adc_cap``, the near-value clamp of
``avr_mlsd_pkg`` and the two early returns of ``pair_vote``
(``avr_cdr_pd``). A function with one assignment to its result per arm is
counted, as ``clip`` and ``scale`` of ``avr_tc_estimate`` are.

Coverage of this release
~~~~~~~~~~~~~~~~~~~~~~~~

The figures below come from ``make coverage`` in ``.ci/run`` on a clean clone
of this release, over every CI test of the top, decoder and detector benches
in both builds, with every test passing apart from the known failures.

===========  ======================  ==================  ======
Unit         Lines                   Branches            Result
===========  ======================  ==================  ======
``adapt``    435 / 439 (99.1 %)      187 / 196 (95.4 %)  pass
``adc_cap``  63 / 65 (96.9 %)        23 / 25 (92.0 %)    pass
``cdr``      330 / 332 (99.4 %)      172 / 177 (97.2 %)  pass
``chase``    142 / 142 (100 %)       40 / 40 (100 %)     pass
``common``   4 / 4 (100 %)           4 / 4 (100 %)       pass
``cwlock``   140 / 140 (100 %)       88 / 89 (98.9 %)    pass
``demap``    28 / 28 (100 %)         29 / 29 (100 %)     pass
``ffe``      141 / 145 (97.2 %)      28 / 31 (90.3 %)    pass
``mlsd``     180 / 182 (98.9 %)      31 / 33 (93.9 %)    pass
``mon``      160 / 169 (94.7 %)      113 / 117 (96.6 %)  pass
``pkg``      5 / 5 (100 %)           none                pass
``regs``     98 / 98 (100 %)         44 / 44 (100 %)     pass
``seq``      170 / 170 (100 %)       84 / 85 (98.8 %)    pass
``tc``       185 / 186 (99.5 %)      68 / 70 (97.1 %)    pass
``top``      30 / 30 (100 %)         4 / 4 (100 %)       pass
total        2,111 / 2,135 (98.9 %)  915 / 944 (96.9 %)  pass
===========  ======================  ==================  ======

Every cover point of the table above was hit in every build named in its row,
except the seven that ``dv/coverage/exclusions.txt`` leaves out. Two cannot
occur (``c_swap_with_write``, ``c_double_b``). Five are not reached within
``make test``: ``c_saturates`` of the 32-bit monitor counters,
``c_bin_saturated`` (65,535 samples in one bin, which
``mon_hist_saturation_long`` gives), ``c_slope_clamped``,
``c_slope_load_meets_write`` and ``c_wrap_judged``, which no CI test of the
rotational detector reaches.

Apart from the ``return`` arms, the arms still missed are saturations that
only long runs reach (the frequency detector's agree count, the 16-bit lock
counters, the monitor counters and bins, the PRBS bad run and the sequencer
timer), ``MON_CMD`` and ``ADAPT_CTRL`` writes that leave out a byte strobe,
``CDR_ACQ_CFG.WINDOW_LOG2`` above 5, a swap in the cycle after a start-set
load while the start taps wait on the write port, and the upper clamp of the
expected values, which needs ``H0``, ``H1`` and a level all at -128. The
saturation arms of the timing correction's window (``avr_tc_window``) and of
its reference check are never reached, because no CI test drives the phase
estimate to its limit.

The directed tests below run in ``make test`` in both builds.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
     - Result
   * - ``adapt_swap_meets_update``
     - ``DATA_VALID`` with a period of 512 cycles, the shadow bank a copy of
       the active one. One swap in the cycle u of an update, one in cycle
       u + 1 of the next, placed by the period rule of the Adaptation engine document after a
       first swap restarts the period. The taps are frozen right after
       each swap.
     - Each swap in its planned cycle, ``UPDATES`` unchanged over the first
       and up by one over the second, both banks exchanged and neither
       written, no taps update shown after the first, model, payload.
     - Pass in both builds.
   * - ``cdr_eye_lock_rules``
     - Manual mode with ``EYE_ARM`` on the 0.5 channel at 0 ppm, then
       ``EYE_ARM`` cleared and set, ``CDR_EYE_CFG`` 0 and restored, and the
       balance threshold 0, with ``STATUS`` read back to back.
     - Eye lock clears in the cycle after ``EYE_ARM`` reads 0 while phase
       lock holds, failing eye windows never clear phase lock, the zero
       threshold clears both in one cycle, no read shows eye lock without
       phase lock, model.
     - Pass in both builds.
   * - ``cdr_integrator_clamp``
     - ``KI_SHIFT`` 0 at 0 ppm on the 0.5 channel, initial phases tried in
       turn until the model holds the integrator at +IMAX, and again at
       -IMAX.
     - Both rails reached, every ``CDR_INTEG`` read within ±IMAX, one code
       step per cycle at most, model.
     - Pass in both builds (-0.2 and 0.0 UI small, -0.2 and 0.1 UI large).
   * - ``lock_confirm_uncorrectable``
     - Three errors that the hard decoder cannot correct in both codewords
       of every fourth pair over the first three sweeps.
     - Locked at the true offset with more than one move and no loss, so
       a confirmation ended on an uncorrectable codeword, every valid
       codeword exact, model.
     - Pass in both builds (3 moves small, 5 large).
   * - ``lock_restart_in_confirm``
     - ``HUNT_RESTART`` as soon as ``CW_STATUS`` shows ``CONFIRM``.
     - ``CONFIRM`` in the restart cycle and ``HUNT`` after it in the
       model, the offset kept, then locked with two moves and no loss.
     - Pass in both builds.
   * - ``lock_restart_meets_hit``
     - A first run finds the hit cycle from the model, a second run of the
       same stimulus places the ``HUNT_RESTART`` pulse in it.
     - The pulse in the hit cycle, no move from that hit, then locked with
       one move.
     - Pass in both builds.
   * - ``precode_switch_at_word_end``
     - The switches of ``precode_switch_under_traffic`` at pair offset
       N - 13, whose boundary is the last position of a detector word.
     - As ``precode_switch_under_traffic``.
     - Pass in both builds.


Formal proofs
-------------

``make formal`` runs SymbiYosys on every task of the files in ``formal/`` and
prints one line per task with its result, method and CPU time. Two tasks run
at a time, each with ``sby -j 1``. Each task reads the unit's file list with
``read_slang -D FORMAL``, in which the project's assertion macros are empty,
and a wrapper (``formal/*_fv.sv``) that drives the unit's inputs freely,
states the assumptions and holds the proof form of each property as immediate
assertions. Most wrappers compare the unit with a small reference model
written from its unit document. The same properties are concurrent SVA in
the RTL (names in the table), so every Verilator test checks them as well.

The proofs are unbounded, by ``abc pdr`` or by k-induction at the depth
given. A cover task shows that the events a property talks about are
reached, within the depth given. Every task has a time limit of 120 to 400
seconds. A task that ends in anything but PASS (a counterexample, an
induction that does not close, a time-out, an error or a missing tool) fails
the target, and so does a nonzero exit of ``sby``. The results of a task are
removed before it starts. On a copy of the tree a planted ratio fault gave
FAIL, a time limit of one second TIMEOUT and an unknown engine ERROR, and the
target exited with 1 each time.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit and size
     - Proof
     - SVA in the RTL
     - Result
     - CPU time
   * - Interpolator code moves by at most one step per cycle, modulo 64,
       and only toward the phase or by a step command; offset and integrator
       stay in range, and the integrator holds while saturated
     - ``avr_cdr_loop``, constants of each build (``cdr_slew``)
     - ``abc pdr``, unbounded
     - ``a_code_slew``, ``a_code_up_toward_phase``,
       ``a_code_down_toward_phase``, ``a_offset_range``, ``a_integ_range``,
       ``a_integ_holds_saturated``
     - PASS, PASS
     - 2.1 s, 2.1 s
   * - The rotational detector steps only with Rt and ``FD_EN`` set in the
       cycle before, its product counts stay below their span lengths, Rt
       and Rd stay clear until the first span has ended, and the product
       pipeline's flags never hold in two cycles in a row
     - ``avr_cdr_rotation`` in ``formal/avr_cdr_rotation_fv.sv``, each build
       (``cdr_rotation``)
     - unbounded proof
     - the wrapper's properties
     - PASS, PASS
     - 2.4 s, 2.6 s
   * - Codeword lock sets after exactly 32 clean codewords and drops after 8
       uncorrectable in 64 or 64 without a zero syndrome, from any state
     - ``avr_cwlock_fsm``, full size, both builds (``cwlock_lock``)
     - k-induction, depth 1 (bitwuzla); cover to depth 32 (large)
     - ``a_lock_exactly_32``, ``a_loss_rule``, ``a_window_history``,
       ``a_window_sum``
     - PASS, PASS, cover PASS
     - 21.8 s, 6.2 s, 16.1 s
   * - Banks swap as whole banks and a word uses one bank; a shadow write
       and a tap update are never both lost; value writes and updates follow
       the ownership rule; target writes follow the post-cursor ratio
     - ``avr_regs``, ``avr_adapt`` and ``avr_ffe`` joined, small build
       (``coef_banks``)
     - k-induction, depth 2 (bitwuzla); cover to depth 16 (yices)
     - ``a_swap_whole_bank``, ``a_update_lands``, ``a_write_lands``,
       ``a_write_lands_after_swap``, ``a_update_owned``,
       ``a_trim_write_refused``, ``a_target_write_refused``,
       ``a_levels_write_refused``, ``a_target_write_lands``,
       ``a_levels_write_lands``, ``a_trim_write_lands``,
       ``a_ratio_kept_by_writes``, ``a_start_taps_wait``
     - PASS, cover PASS
     - 33.1 s, 31.8 s
   * - Every step with a limit ends within it, attempts end within the
       re-acquisition bounds, restart counters count by cause and saturate
     - ``avr_seq_fsm``, limits of 0 to 3 units (``seq_steps``)
     - k-induction, depth 2 (steps and counters) and depth 3 (bounds)
       (yices); cover to depth 100
     - ``a_limit_ends_step``, ``a_count_saturates``, ``a_count_by_cause``,
       ``a_count_increments``, ``a_lock_timeouts_step``
     - PASS, PASS, cover PASS
     - 1.0 s, 18.6 s, 13.9 s
   * - The APB slave answers every access with zero wait states outside the
       hardware reset, raises ``pslverr_o`` only in an access phase and only
       where the map says, and acts only on accepted writes
     - ``avr_regs``, both builds, unit answers free (``apb``)
     - k-induction, depth 2 (yices)
     - ``a_zero_wait``, ``a_error_only_in_access``, ``a_unmapped_error``,
       ``a_mapped_read_ok``, ``a_read_only_error``, ``a_unit_error_passed``,
       ``a_enable_owned_by_sequencer``, ``a_request_in_access``,
       ``a_effect_after_write``
     - PASS, PASS
     - 1.6 s, 1.5 s
   * - The delay line keeps order and neither drops nor repeats a word
     - ``avr_delay_line``, 3-bit words, depth 0, 1 and 5 (``delay_line``)
     - ``abc pdr``, unbounded
     - ``a_word_enters``, ``a_word_moves``
     - PASS, PASS, PASS
     - 0.4 s, 0.5 s, 0.6 s

The CPU times are from one ``make formal`` with two jobs, measured with
``/usr/bin/time -v make formal``. All 15 tasks passed in 152 CPU seconds and
118 seconds of wall time.

Interpolator slew. Every input of ``avr_cdr_loop`` is free, with the
constants of each build, and the hardware reset carries the data-path reset.
The code changes by 0, +1 or -1 modulo 64 in every cycle outside the hardware
reset. A step up comes only from a closed loop with D above half a step or
from a step command in hold, and likewise downward. D stays within DMAX and
I within IMAX, and I holds in every cycle after a saturated one.

Codeword lock. Every input of ``avr_cwlock_fsm`` is free at full size, except
that a hit names an offset below 160, which the hunt unit guarantees. The
wrapper keeps a counting model of the state table (clean codewords since
entry into ``CONFIRM``, the uncorrectable flags of the last 64 codewords in
``LOCKED`` and their count, and codewords since the last zero syndrome,
applied lane by lane). The state, the three counts, the epoch and the offset
equal the model's in every cycle, so lock follows exactly the 32nd clean
codeword and loss exactly the 8th uncorrectable codeword of 64 or the 64th
codeword without a zero syndrome, from every reachable state. The cover task
reaches lock in cycle 18 and a loss by the window rule in cycle 22 (large
build).

Coefficient banks and ownership. ``avr_regs``, ``avr_adapt`` and ``avr_ffe``
of the small build are joined as at the top level. The sequencer outputs
(``auto_mode_i``, ``run_i``, ``start_load_i``) and both resets are free, and
the vote and update arithmetic of ``avr_adapt`` is cut, so its results are
free values. An APB4 master drives the port, and a transfer can wait in its
access phase through the hardware reset. Two further assumptions follow the
top level. ``auto_mode_i`` changes only in the cycle after a write access or
inside the hardware reset, and ``start_load_i`` is low during the hardware
reset.

A bank model written from the equalizer document (swap first, update to the
active bank unless a swap is seen, shadow write after the swap) matches both
banks and the active index in every cycle, and every equalizer group
multiplies with exactly the model's active bank. A write of ``DET_TARGET``,
``DET_LEVELS`` or ``TRIM[k]`` answers ``pslverr_o`` exactly when the group is
owned, a start-set load of the group meets it, or (for ``DET_TARGET``) the
ratio rule is broken, and a write of ``START_TARGET`` exactly when the ratio
rule is broken. The model decides every refusal from the access phase, which
is the outcome the interface specification gives for a held transfer, while
the unit takes the ratio check registered from the cycle before. An accepted
write holds its merged value in the next cycle, a refused one leaves the
value unless the owner's update or a load wrote it, and an update writes only
an owned group.

The induction closes at depth 2 without auxiliary invariants. The task uses
bitwuzla, because with yices it does not finish within its 400-second limit.
Each assumption was removed once in a copy. Without the held data and
strobes, or without the ``start_load_i`` rule, ``f_refusal`` fails in the
base case at step 1, and without the ``auto_mode_i`` rule the induction does
not close. The concurrent SVA of ``avr_adapt_regs`` check the ownership
refusals but only the acceptance side of the ratio rule for ``DET_TARGET``
(``a_ratio_kept_by_writes``). A refused target write within the ratio, and
the ratio refusal of ``START_TARGET``, are caught by the proof only.

Sequencer. ``avr_seq_fsm`` runs with free lock flags, loss-of-signal flag,
manual enables and ``AUTO``. The other fields hold one value per run, every
timeout and dwell from 0 to 3 units of 16 cycles and any ``LOCK_LIMIT``. A
step whose timeout or dwell F is reached (with T of at least 1) lasts at most
16 F + 1 cycles, and 2 cycles for a dwell of 0. With every limit nonzero an
attempt reaches ``DATA_VALID`` or a new entry into CDR acquire within B
cycles, or B + E when it holds an eye-loss restart, and the steps that follow
a loss of codeword or eye lock in ``DATA_VALID`` end within M (16 X + 1)
cycles, or that plus E (the bounds of the Sequencer document). The cover task
reaches the last cycle of an attempt of exactly B = 85 cycles (all fields 1,
``LOCK_LIMIT`` 2) in cycle 86. Each of the eight 16-bit restart counters
changes only at a restart of its own cause, by one, and holds at 65,535,
proved at full width. K changes only by one step up or to 0.

APB port. ``avr_regs`` of each build runs with every input free and each
unit answering only inside its window. ``pready_o`` is high in every cycle
outside the hardware reset and low inside it, and ``pslverr_o`` is high only
in an access phase and there exactly as the register map gives it. A
reference copy of every read-write register, written only by accepted writes
with their byte strobes, equals the register and its outputs in every cycle,
a read returns the value of the field table, and command pulses and shadow
writes appear only in the cycle after an accepted write.

Delay line. ``avr_delay_line`` with 3-bit words and depths 0, 1 and 5. The
solver picks one word at any cycle, and that word is on ``data_o`` exactly
Depth cycles later. Until Depth cycles after the reset the output is 0.

Each proof was also run once against planted one-line faults in a copy of
``rtl/``, among them a code step of two, an offset clamp off by one, a
confirmation count of 31, a loss threshold of 9, a restart counter without
saturation, a swap that keeps the update, a write refusal without the load,
a ratio comparison of ``<`` in place of ``<=`` and a ``START_TARGET`` write
that is never refused. Every run ended in FAIL or in an induction that did
not close, except two faults that are equivalent. The lock-timeout count
cannot reach 15 by rule 14, because ``LOCK_LIMIT`` is at most 15, and the
command write of ``avr_regs`` can never be refused.

The SVA of ``avr_cwlock_fsm`` and ``avr_seq_fsm`` were also run alone in
Verilator with random inputs (400,000 cycles with about 1,000 locks and
losses, and 300,000 cycles through every step) and held. Faults planted in
the confirmation count, the loss threshold, the window shift, a step limit
and a restart counter each made one of them fire.

Deliberate faults
-----------------

``dv/mutants/mutants.tsv`` holds 53 one-line faults, drawn with ``shuf`` by
``scripts/mutants.py draw`` (half in control logic, or split among the kinds
a unit has when the draw names units). ``scripts/mutants.py run`` runs the
test named in each row on a copy of ``rtl/`` that holds the fault, and the
test must fail. A fault that fails to build, or whose run exceeds the
wall-clock limit, does not count as caught and fails ``make mutants``. A run
stopped by the bench's cycle watchdog, or in which an RTL assertion fires,
counts as caught. A row whose fault no test catches and for which no test
exists yet is listed in ``dv/mutants/known_survivors.txt`` with the missing
test. It still runs and is reported, and does not fail the target.

Row m22 was retired and its id is not reused. It changes the generate
condition ``depth == 0`` of ``g_leaf`` in ``avr_ffe_slicer.sv`` to ``!=``,
and slang stops at line 114 of that file in both builds ("hierarchical index
-1 is out of scope's declared range", ``g_prefix[depth-1]`` at depth 0).

A row whose fault leaves the design equivalent names its eqy proof in the
waiver column, which then begins with ``equivalent: eqy``. ``make
mutants-prove`` (``scripts/mutants.py prove``, which ``make mutants`` runs
first) reads the unit with ``read_slang`` at the small build's parameters,
once from ``rtl/`` as gold and once from a copy with the fault as gate, keeps
the module that holds the line and boxes the modules below it. Every
specialization of that module in the small build is proved. ``SYNTHESIS`` is
defined, so a fault in simulation-only checks drops out of both designs, and
such a row is waived with its reason instead. eqy compares one partition per
matched signal, and the proof counts only when every partition is proved. A
partition found different or left undecided, an eqy error and a proof past
its wall-clock limit fail the target. A row's own eqy settings are kept in
``dv/mutants/proofs`` under its id. They start both designs from the reset
state where the fault changes a reset value, leave unmatched the signals that
differ until the fault is masked, and may set the order of the strategies.

A waiver without a proof carries its reasoning, and ``make mutants-prove``
fails when more than two rows do. Proved and waived rows still run their
test and are reported as proved or waived. Any other row that passes fails
``make mutants`` unless it is a listed known survivor.

========================  ================================  ======================
Verdict                   Rows                              Measured by
========================  ================================  ======================
Caught by the row's test  43                                ``make mutants``
Proved equivalent by eqy  8 (m05, m11, m27, m33, m49, m53,  ``make mutants-prove``
                          m59, m60)
Waived with a reason      1 (m28)                           ``make mutants``
Known survivor            1 (m15)                           ``make mutants``
========================  ================================  ======================

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Verdict and reason
   * - m05
     - ``OutDelay < 2`` to ``<=`` on the latency check of ``avr_rxdsp.sv``
     - Equivalent. ``OutDelay`` is 4 (small) and 6 (large), so the check's
       generate block is empty either way. All 15 partitions are proved.
   * - m07
     - Reset value of the payload register
     - Caught by ``apb_dp_reset_mid_traffic``, which checks that the payload
       port reads zero through the data-path reset (Interface
       specification).
   * - m28
     - A line of the simulation-only reference checks of ``avr_chase``
     - Waived. ``a_lrb_least`` can no longer fire and no output changes, so
       no test can fail on it.
   * - m59
     - ``>=`` in place of ``>`` in the window phase clip of
       ``avr_tc_window``
     - Equivalent. The same phase results at equality, proved for all five
       specializations.
   * - m60
     - Default of the value that ``avr_adapt_regs`` merges with the write
       data
     - Equivalent. Every register that takes the value is written only at
       its own address, where the default is not used, so the value is
       compared where a write lands (``m60.eqy``).
   * - m63
     - Chase-mode history of ``avr_cwlock_align`` held in reset, so Chase
       never runs
     - Caught by ``lock_chase_weak_third_error``, whose codewords carry two
       errors and a third on a symbol pulled back toward the boundary it
       crossed. Chase must return them exact and flagged corrected.
       ``chain_latency_plain``, ``double_error_sweep_top``,
       ``chain_latency_chase_precode_wraps`` and ``latency_all_offsets`` do
       not fail on it.

The rows of the timing correction, the adaptation and the codeword lock
were run on this release's RTL with ``scripts/mutants.py run --units tc
adapt cwlock --jobs 3 --build-jobs 1 --timeout 1200 --build-timeout 3600``.
The verdicts of the other rows are not of this release's RTL. They were
last run by ``make mutants`` in ``.ci/run`` on an earlier design of this
release, with no known survivor.

Shared models
~~~~~~~~~~~~~

``make mutants`` runs the rows of every unit in ``MUTANT_UNITS`` of the
``Makefile``, which is every unit with rows. The rows are grouped by bench
(the small top level, the small ``avr_mlsd`` bench and the ``avr_chase``
bench), and each bench is built once for all of its rows from one copy of
``rtl/``. In that copy each row's line keeps its original text and gains the
faulty text as an alternative, taken only when ``avr_mutant_pkg::selected``
equals the row's number. An initial block added to the bench's top module
sets the selector from the ``+AVR_MUTANT`` plusarg (``+AVR_MUTANT=56`` for
row m56), and it is 0 without the plusarg. Package functions read the
selector as well (m20, m23). The product ``rtl/`` has no selector.

.. list-table::
   :header-rows: 1

   * - Line
     - Rewrite
   * - Whole procedural statement
     - ``begin if (avr_mutant_pkg::selected == N) <faulty> else <original>
       end``. A statement that continues on later lines (m52) is joined onto
       its first line and the lines it leaves are blank, so no other line
       moves.
   * - Continuous assignment
     - A conditional operator on its right side.
   * - ``if`` or ``else if``
     - A conditional operator on the condition.
   * - Any other line
     - The innermost parenthesized group around the change, or the operand
       of that group that holds it, becomes
       ``((avr_mutant_pkg::selected == N) ? (faulty) : (original))`` (m01,
       m32, m37, m41).

A row whose line is a parameter, a generate condition or a width (m05,
m57), that no rewrite fits, or whose alternative Verilator rejects runs on
its own copy with its own build, one such build at a time. A rejected
alternative is found by the file and line of Verilator's error, and the
bench is built again without it.

Before any row runs, each distinct test of a bench runs once on the shared
model with the selector at 0 and must pass as it does on the product. A test
that fails there makes every row on it an error. The top-level rows run
through ``run_one`` of ``dv/tests/top/run.py`` with the extra plusarg, the
unit benches through ``--plusargs`` of their runners. The ``avr_chase``
rows share one test folder and run one at a time. Each row prints its
verdict with its wall and CPU seconds, and the summary goes to
``build/mutants/summary.txt``.

Netlist checks
--------------

``make netlist-check NETLIST=<file>`` checks a synthesized netlist of the
small build (``scripts/netlist_check.sh``) in three steps, outside CI. Every
step runs on cores 2 to 7 under a memory limit of 10 GB (``ulimit -v``,
``NETLIST_MEMORY_KB``) and a time limit of two hours (``NETLIST_SECONDS``),
and prints its wall time and peak resident memory. A step stopped by a limit
fails.

``cells``
   ``syn/netlist_cells.py`` writes every ASAP7 cell as its function from the
   RVT TT Liberty files, with the hierarchy kept, so a module used many times
   is written once. A gate becomes one continuous assignment and a flop one
   register whose clear and preset are asynchronous events. A gate of a known
   family (AND, OR, NAND, NOR, XOR, XNOR, AO, AOI, OA, OAI, INV, BUF) takes
   its one-level form once a truth table over all its inputs matches the
   Liberty function, and the others keep the Liberty sum of products. A
   buffer between two internal wires is replaced by one wire.

``icarus``
   ``syn/netlist_check.py`` compiles the cell netlist with Icarus Verilog and
   starts it with every flop unknown. ``rst_ni`` is held low for 4 cycles and
   released, ``psel_i`` and ``penable_i`` stay low, and every other input
   takes a random value in each of 204 cycles. The step fails when
   ``pready_o``, ``pslverr_o``, ``prdata_o``, ``pi_code_o``,
   ``payload_valid_o``, ``payload_corrected_o`` or ``payload_uncorrectable_o``
   has an unknown bit in the last reset cycle or later, or when
   ``payload_o`` still has one in the second half of the run. It checks no
   value.

``verilator``
   ``dv/tests/top/run_netlist.py`` builds the cell netlist for the top bench
   and runs ``chain_latency_plain`` on it, which locks the lane twice (pair
   offsets 75 and 3, Chase and precoding off) and compares every code, read,
   flag and payload with the lane model and every valid codeword with the
   data sent 48 cycles earlier. Verilator writes the code of a module once per
   instance, so every module without submodules that is used more than once,
   and every child of the top with more than 50,000 netlist lines left, is
   verilated on its own into a library (``--lib-create``) and instantiated
   through its wrapper. The top is then built around the 23 wrappers. A
   library whose source is unchanged is kept.

A netlist keeps no internal word under its RTL name, so in a netlist build
(``AVR_NETLIST=1``) ``compare_internal`` (``cap_sample``, ``eq_sample``,
``eq_slice``) skips its test after the test's other checks, and the tests
that record ``slice_error`` and ``tc_sample`` (``timing_chain_jitter``,
``timing_chain_bypass``, ``timing_chain_toggle_swap``,
``timing_target3_long``) are skipped at their start. A skipped test counts as
an error in the summary. ``chain_latency_plain`` uses no probe.

The cell functions are written from the Liberty files because Icarus with the
platform's RVT cell models needs about 23 GB in ``iverilog`` and 11 GB in
``vvp`` for the lane. With the cell functions ``iverilog`` still needs
more than the default limit of 10 GB on the whole small build, so the
``icarus`` step needs ``NETLIST_MEMORY_KB`` raised to 14 GB and a quiet
machine.

The netlist of ``make synth-small`` on the final RTL of this release
(Synthesis and layout, Whole builds) has 2,734,562 cells. Every step of
``make netlist-check NETLIST=<netlist> NETLIST_MEMORY_KB=14000000`` passed on
it, on a machine shared with a synthesis and simulations. The ``icarus`` step
ran in a second call with ``NETLIST_STEPS=icarus``, because in the first one
``iverilog`` was killed for lack of memory beside a layout. Wall time and
peak memory are those each step prints.

.. list-table:: Netlist checks of the whole small build, final RTL
   :header-rows: 1

   * - Step
     - Result
     - Wall time
     - Peak memory
   * - ``cells``
     - 793,833 cells written, 70 of 77 cell types in their family's form
     - 17 s
     - 0.3 GB
   * - ``icarus``
     - Pass. Every output (``pi_code_o``, ``prdata_o``, ``pready_o``,
       ``pslverr_o``, the three payload flags and ``payload_o``) is known
       from the first reset cycle to the end of the 200 cycles after release
     - 2,381 s, of which 1,267 s ``iverilog``
     - 11.6 GB
   * - ``verilator``
     - Pass. The libraries were built, then the top around their wrappers
       (428 s), and ``chain_latency_plain`` passed on it with no model
       mismatch (19 s)
     - 1,747 s
     - 1.4 GB

The netlist build was itself checked on two copies of an earlier cell
netlist, each with one gate changed. An XNOR of ``avr_bch_syndrome`` (bits 0
and 77) written as an XOR made ``chain_latency_plain`` fail. The codeword
lock never locked at either offset, and ``payload_valid_o`` differed from the
model from cycle 241. An XNOR of ``avr_demap`` written as an XOR was not caught,
because the test runs with precoding and Chase off. Which function that gate
serves was not traced. The one test checks the netlist only where it reaches
it.

Results of this release
-----------------------

Each figure below names the command that measured it. The CI tests ran in
the ``make test`` of ``.ci/run`` on a clean clone of this release, and every
one passed apart from the known failures. The long tests belong to ``make
test-long`` and were run one at a time with ``python dv/tests/top/run.py
--build <build> --long --jobs 1 --tests`` and the test name, or as the row
says. A figure that is not of this release's RTL says so. The README gives
the summary of the targets and sign-off checks.

Latency and codeword lock
~~~~~~~~~~~~~~~~~~~~~~~~~

Both sweeps over every offset pass in both builds, with every output equal to
the model (``--no-build --jobs 1``, one core each).

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Wall time
   * - ``latency_all_offsets_long``
     - All 640 cases (160 pair offsets in each of the four ``DEC_CFG``
       modes) locked at their offset and gave at least 16 codewords exact 48
       cycles after their ADC word, and no wrong one
     - 497 s (large), 429 s (small)
   * - ``lock_search_idle_payloads_long``
     - All 320 searches (all-zero and all-one payloads at every offset)
       locked at the true offset with one move and no loss, with 182 (large)
       and 91 to 92 (small) valid codewords from the true offset and none
       from another
     - 207 s (large), 188 s (small)

Clock recovery
~~~~~~~~~~~~~~

The long clock-recovery tests of the first table were run on this release's
RTL before its last clock-recovery change (the inner-level error magnitude
and the reset values of ``CDR_ROT_CFG``, ``CDR_LOCK_CFG`` and
``CDR_ACQ_CFG``), each test and build in a simulator process of its own (the
beyond-limit pair shares one). They were not repeated on the final RTL,
except where the text below says so:

.. code-block:: none

   python dv/tests/top/run.py --build <build> --long --no-build --jobs 1 --tests <test>

In every run that ended, each code, register read, slicer error word and
corrected word matched the model, and the code never moved by more than one
step in a cycle. Three processes ran at a time on a machine shared with other
jobs (a load of 12 to 15 on 8 cores), so the wall and CPU times are higher
than on an idle machine and are not comparable with earlier ones. The tests
that were not run are listed under Not run.

.. list-table:: Long clock-recovery tests on this release's RTL
   :header-rows: 1

   * - Test
     - Large build
     - Small build
   * - ``cdr_acquire_grid``
     - Pass. Lock after 2,305 cycles at +0.9 of the slew limit (0.3
       channel), 1,281 at 0 ppm (0.5 channel) and 2,817 at -0.9 (0.7
       channel), no drop, no slip, integrator within 0.01 of its band
     - Pass. Lock after 3,073 cycles at -0.9 (0.3 channel), 2,305 at +0.9
       (0.5 channel) and 1,793 at 0 ppm (0.7 channel), no drop, no slip,
       integrator within 0.01 of its band
   * - ``cdr_lock_at_wrap_long``
     - Pass. Lock after 1,281 cycles on every channel, no drop, no slip, 54
       to 73 crossings of the wrap each way in the last 2,000 cycles
     - Pass. Lock after 1,281 cycles on every channel, no drop, no slip, 61
       to 95 crossings each way
   * - ``cdr_jitter_lock_long``
     - Pass. Lock after 1,281 cycles on every channel, no drop, no slip,
       integrator within 0.02 ppm of 0
     - Pass. The same, integrator within 0.06 ppm of 0
   * - ``cdr_eye_lock_start_set``
     - Pass. Phase lock in all 2,048 reads of the 16 windows, eye lock never
       read set, ``CDR_EYE_COUNT`` shares of 117.4 to 120.5 per 1024 against
       ``EYE_LIMIT`` 96
     - Pass. The same, shares of 118.2 to 125.0
   * - ``cdr_target2_300ppm``
     - Fails as expected. No phase lock at +-300 ppm, symbols slip,
       integrator at +142.9 and -145.0 ppm after 4,000 cycles
     - Fails as expected. The same, integrator at +238.4 and -242.3 ppm
   * - ``cdr_lock_all_channels_long``, ``cdr_lock_all_channels_run23_long``
     - Pass. Each of the 72 runs (0 and +-0.92 of the slew limit on every
       channel from four phases) reads phase lock after 4,000 cycles, with
       the settled phase within 8 code steps of the best phase. The tests
       log no other figure
     - Pass. The same
   * - ``cdr_lock_range_long``
     - Pass. Largest offset that locks from every start 89.8 ppm (0.92 of the
       slew limit). Every start locks at 0.25, 0.5, 0.7 and 0.92 of the
       limit, but at 0.8 (78.1 ppm) at least one of the six starts does not
       read lock at 4,000 cycles or slips after cycle 2,000. The test does
       not log which
     - Pass. Every start locks at every fraction, the largest being 179.7 ppm
       (0.92 of the limit)
   * - ``cdr_beyond_limit_long``, ``cdr_beyond_limit_valid_long``
     - Pass. Phase lock never set in the model or in the 100,000 ``STATUS``
       reads of each case and valid never high over 200,000 cycles per case,
       with 25 slips at +-1.001 of the slew limit (+-97.75 ppm) and 6,494 at
       +-300 ppm (4,324 s wall, 3,986 s CPU)
     - Pass. Phase lock never set in the model or in the 100,000 ``STATUS``
       reads of each case and valid never high over 200,000 cycles per case,
       with 28 and 26 slips at +-1.001 of the slew limit (+-195.5 ppm) and
       1,696 at +-300 ppm
   * - Acquisition grids
     - See the table below
     - See the table below

The CI clock-recovery tests ran in ``make test`` on the final RTL, in both
builds on the coverage models, and every run matched the model in every
cycle. ``cdr_past_slew_limit`` and ``cdr_false_frequency_travel`` fail and
are listed in ``dv/known_failures.txt``.

.. list-table:: CI clock-recovery figures on the final RTL
   :header-rows: 1

   * - Test
     - Result (small build unless stated)
   * - ``cdr_lock_at_wrap``
     - Pass. Lock after 1,281 cycles in both builds, 78 crossings of the
       wrap each way in the last 2,000 cycles (61 large)
   * - ``cdr_jitter_lock``
     - Pass. Lock after 1,281 cycles in both builds, no drop, no slip
   * - ``cdr_beyond_limit``, ``cdr_beyond_limit_valid``
     - Pass. Phase lock read 0 in 1,500 reads per case, valid never high
       within 3,000 cycles
   * - ``cdr_mag_floor``
     - Pass in both builds on this release's final RTL. After each
       data-path reset the window sums are 0 up to cycle r+3 of the loop,
       both registers read 0 there, and the floor holds a value from the
       window of cycle r+4 on. ``WINDOW_LOG2`` 9 is written with the floor
       at 39,179 (large) and 19,377 (small). The first window end after the
       write sums to 75,556 and 36,792, its magnitude term fails and phase
       lock clears. The floor then rises by 1/16 per window, the term passes
       from the 6th (large) and 7th (small) window end after the write, and
       phase lock is set again 3,996 and 4,508 cycles after the write. 13.7 s
       CPU (large) and 8.7 s (small), two processes at a time on a shared
       machine
   * - ``cdr_eye_lock_jitter``
     - Pass in both builds with the reset ``CDR_EYE_CFG`` 0x0000_6017. Eye
       lock read set in all 1,500 reads of each hold, with ``CDR_EYE_COUNT``
       shares of 16.4 to 20.6 (0.5 channel) and 33.3 to 35.2 (0.3 channel)
       per 1024 in the small build, 13.7 to 17.5 and 31.6 to 32.6 in the
       large build, against ``EYE_LIMIT`` 96
   * - ``cdr_eye_lock_jitter_post07``
     - Pass in both builds with the same reset value. Eye lock read set in
       all 1,500 reads of the hold, shares of 60.3 to 69.9 (small) and 51.9
       to 52.8 (large) per 1024
   * - ``cdr_lock_edge_ppm``, ``cdr_wrap_no_slip``, ``cdr_lock_zero_ppm``,
       ``cdr_hold_and_step``, ``ffe_swap_under_traffic``,
       ``cdr_eye_lock_rules``
     - Pass
   * - ``cdr_unlock_after_failing_windows``
     - Pass in both builds. After a step to 1.5 times the slew limit, phase
       lock clears at the end of the ``UNLOCK_WINDOWS``-th failing window in
       a row (2 and 3), in the cycle the model gives, with reads on both
       sides of that window end
   * - ``cdr_first_window_balance``
     - Pass in both builds. The first lock window after a data-path reset
       with the CDR enabled, its balance exactly on the limit on the passing
       and on the failing side, read one cycle on each side of its end
   * - ``cdr_rotation_jitter_quiet``
     - Pass in both builds. Over the hold under jitter the largest rotation
       span sum read is 0.98 of ``ROT_DEAD`` on the 0.7 channel (0.33 on the
       0.3 channel, 0.76 large), with ``ROTATION`` never read set and
       ``LOCK`` never read clear. With the loop opened at about 0.15 step per
       cycle, ``ROTATION`` is first read set 249 cycles after the change (753
       large) and ``LOCK`` reads 0 505 cycles after it (1,009 large)
   * - ``cdr_false_frequency``
     - Pass in both builds. After the line changes from +120 ppm to 0 ppm
       (+60 ppm large) with the integrator wound, ``ROTATION`` is first read
       set 273 cycles after the change (519 large), phase lock is read set
       again 2,047 cycles after it (2,557 large) with no slip, and
       ``CDR_INTEG`` then averages 0.01 ppm
   * - ``cdr_false_frequency_travel``
     - Fails in both builds (known failure). ``CDR_LOCK`` reads set for 253
       cycles after the change while the phase turns 2.22 UI against the data
       (1.83 UI large), where 1 UI is allowed. Phase lock falls at the first
       lock window end after the change, where the magnitude term fails,
       before ``ROTATION`` is read set
   * - ``cdr_past_slew_limit``
     - Fails in both builds (known failure). From reset at 1.5 times the slew
       limit the code steps against the offset 44 times after cycle 300 (80
       large), where the test allows none

``cdr_lock_edge_ppm`` locks in both builds at 0.92 of the slew limit (89.8
and 179.7 ppm). In manual mode nothing gates ``payload_valid_o`` with phase
lock, and beyond the slew limit no codeword lock was found between slips.

Each long acquisition grid and each of its single-run tests was run once per
build. The large build's 0.3 and 0.7 grids were split over three processes
with ``python dv/tests/top/run.py --build large --long --no-build --shards 3
--jobs 3 --tests`` and the grid's name, and the other grids ran in one process
each. Run k of a grid is fraction k // 8 and phase k % 8 of the lists in the
test plan, with seed 300 + k, and each run starts from a reset, so a split run
gives the same runs. A row counts the runs of
a grid test and of its single-run test together. The latest lock is in
cycles, the integrator error a share of its settle band, and the wall and CPU
times are those of the grid test (of its three processes together where it was
split).

.. table:: Long acquisition grids on this release's RTL, 56 runs of 6,000 cycles each

   ================================  =====  ============================  ===========  ======================  =============
   Grid                              Build  Runs passing                  Latest lock  Worst integrator error  Wall, CPU (s)
   ================================  =====  ============================  ===========  ======================  =============
   ``cdr_acquire_grid_post03_long``  large  55, run 9 fails               4,609        0.10                    742, 1,585
   ``cdr_acquire_grid_post05_long``  large  55, run 24 fails              3,841        0.03                    3,691, 1,684
   ``cdr_acquire_grid_post07_long``  large  56                            3,585        0.01                    726, 1,518
   ``cdr_acquire_grid_post03_long``  small  56                            3,329        0.01                    1,203, 1,009
   ``cdr_acquire_grid_post05_long``  small  53, runs 24, 37 and 48 fail   3,841        0.05                    1,990, 1,041
   ``cdr_acquire_grid_post07_long``  small  53, runs 9, 12 and 32 fail    4,353        0.01                    2,015, 1,061
   ================================  =====  ============================  ===========  ======================  =============

Run 18 of the 0.7 grid (``cdr_acquire_grid_post07_run18_long``) passes in
both builds, with lock after 1,793 (large) and 2,305 (small) cycles. Every
failing run but two locks within 4,000 cycles and then loses phase lock once,
without a slip, and sets it again 512 cycles later. Run 24 of the 0.5 grid (0
ppm from -0.5 UI) does so in the same cycles in both builds: lock after 1,281
cycles, lost at 1,793 and set again at 2,305. In the small build's 0.5 grid run
37 (+58.6 ppm from +0.125 UI) locks after 2,305 cycles and drops at 3,841, and
run 48 (+175.8 ppm from -0.5 UI) locks after 2,561 and drops at 2,817. In the
0.7 grid runs 12 (-117.2 ppm from 0 UI) and 32 (+58.6 ppm from -0.5 UI) lock
after 2,305 cycles and drop at 2,817, and run 9 (-117.2 ppm from -0.375 UI)
sets phase lock only after 4,353 cycles, with no drop. In the large build run
9 of the 0.3 grid (-58.6 ppm from -0.375 UI) sets phase lock only after 4,609
cycles and then holds it. The lane-model grid of
the Clock-recovery lock range document shows late locks and single drops of
the same kind, mostly in the small build. The failing runs were not analysed
on the RTL.

The three long tests on the channel with a 0.08 first pre-cursor were run on
the final RTL of this release in both builds, each split over three
processes, with ``python dv/tests/top/run.py --build large small --long
--no-build --shards 3 --jobs 3 --tests acq_manual_precursor_long
acq_slow_slip_long acq_auto_precursor_long``. Every run matched the model in
every cycle. The wall time is that of the longest of the three processes.
The machine was shared with two syntheses and a layout, so the wall times
are longer than those of an idle machine.

.. table:: Long tests on the pre-cursor channel

   ===============================  =====  ============  ========
   Test                             Build  Runs passing  Wall (s)
   ===============================  =====  ============  ========
   ``acq_manual_precursor_long``    large  74 of 76      1,444
   ``acq_manual_precursor_long``    small  70 of 76      800
   ``acq_slow_slip_long``           large  28 of 28      247
   ``acq_slow_slip_long``           small  28 of 28      119
   ``acq_auto_precursor_long``      large  15 of 18      530
   ``acq_auto_precursor_long``      small  13 of 18      348
   ===============================  =====  ============  ========

In manual mode the large build locks after 1,280 to 3,584 cycles in every
run. Two runs drop phase lock once: +0.3 of the slew limit (+29.3 ppm) from
0.70 UI without a slip, and +0.8 (+78.1 ppm) from 0.20 UI with 5 symbol slips
after lock, the phase lying up to 0.89 UI from its value at the first lock.
In the small build every run locks, after 1,280 to 5,120 cycles. Four lock
after the 4,000 cycles (+0.6 of the limit from 0.45 UI after 4,096, +0.7
from 0.20, 0.45 and 0.70 UI after 5,120, 4,608 and 4,608) and then hold,
+0.1 from 0.45 UI drops lock once without a slip, and -0.8 (-156.2 ppm) from
0.95 UI drops lock, slips 3 symbols and holds phase lock in 440 cycles while
the phase lies 1 to 1.49 UI from its value at the first lock (``CDR_LOCK``
set in 220 reads). No other run sets phase lock a UI or more from the first
lock.

``acq_manual_precursor_relock`` repeats two manual acquisitions at +0.5 of
the slew limit, from 0.2 UI and, after a data-path reset 3,000 cycles after
the first release, from 0.7 UI.

``acq_manual_precursor_pair`` makes two manual acquisitions at +0.4 of the
slew limit (78.0 ppm small, 39.0 ppm large), from 0.38 UI and, after a
data-path reset 3,000 cycles after the first lock, from 0.88 UI.
``acq_manual_precursor_from_reset`` runs the loop with the line at +0.7 of
the limit (136.5 and 68.25 ppm) and 0.72 UI from the hardware reset on. In
these tests and in ``acq_manual_precursor_pairs_long`` every acquisition must
lock within 4,000 cycles of its start, and no lock may stand while the phase
lies 1 UI or more from its value in the cycle that lock was set, over the
3,000 cycles from it.

The CI acquisition tests on the pre-cursor channel ran in ``make test`` on
the final RTL, and every run matched the model in every cycle.
``acq_manual_precursor`` locks after 2,304 cycles in both builds and holds
within 0.03 UI of its first lock. In ``acq_manual_precursor_relock`` the
large build locks after 2,560 and 2,304 cycles. In the small build the first
acquisition sets no phase lock within the 3,000 cycles, while the second
locks after 2,560 cycles and holds without a drop, within 0.03 UI of its
first lock. ``acq_manual_precursor_pair`` passes in the large build, both
acquisitions locking after 2,304 cycles. In the small build its first
acquisition locks after 4,352 cycles and the second after 2,304, and each
lock holds within 0.03 UI. ``acq_manual_precursor_from_reset`` passes in
both builds. The large build locks after 2,305 cycles, and the small build
locks after 3,073 cycles, drops lock once and sets it again after 5,633, the
phase moving at most 0.04 UI while locked. ``acq_slow_slip`` passes in both
builds with ``CDR_LOCK`` read clear in all 1,500 reads of each run, and
``acq_auto_precursor`` reaches valid data 11,326 (large) and 11,884 (small)
cycles after ``AUTO`` with no restart and holds it.

``acq_manual_precursor_pairs_long`` makes 228 such pairs, from two phases
drawn from each payload seed: 40 seeds at each offset from +0.3 to +0.7 of
the slew limit and 2 at every other offset from -0.9 to +0.9 in steps of
0.1. It was run on the RTL of this release with ``python
dv/tests/top/run.py --build small --long --no-build --shards 3 --jobs 3
--tests acq_manual_precursor_pairs_long``, and the same with ``--build
large``. Every run matched the model in every cycle. In the large build 227
pairs pass. At +0.7 of the limit from 0.27 UI the first acquisition locks
after 4,864 cycles, and every other acquisition locks after 1,280 to 3,840
cycles. In the small build 198 pairs pass. In 29 pairs an acquisition locks
after 4,096 to 5,888 cycles (30 of 456 acquisitions, all at +0.3 to +0.7,
13 of them at +0.7), and at +0.5 from 0.46 and 0.89 UI the second lock
stands in 7 cycles with the phase up to 1.01 UI from where it was set. The
three processes of a build took 39 min (small) and 46 min (large) on a
shared machine, 98 and 126 CPU min in all.

In the open-loop slip runs phase lock is never set, and ``CDR_LOCK`` reads
clear in all 1,500 reads of every run, in both builds.

Automatic bring-up from reset on the pre-cursor channels reaches valid data
and holds it on every lane for 1,500 cycles with every valid codeword right
in 15 of 18 runs of the large build, 10,911 to 14,443 cycles after ``AUTO``,
in one attempt. On the 0.3 channel -0.9 of the limit gives no valid data
after three ``PHASE_LOSS`` restarts and +0.9 restarts for ``PHASE_LOSS``
after valid data, and on the 0.7 channel -0.9 gives none after a
``PHASE_LOSS`` and a ``CDR_TIMEOUT`` restart. In the small build the 0.3 and
0.5 channels pass at every offset, 11,555 to 14,369 cycles after ``AUTO``,
and the 0.7 channel passes only at -0.3 of the limit (23,399 cycles after
one ``PHASE_LOSS`` restart). At -0.9, +0.6 and +0.9 CDR acquire ends in
three ``CDR_TIMEOUT`` restarts, +0.3 takes three ``PHASE_LOSS`` restarts,
and -0.6 reaches valid data after two restarts and loses it again.
``acq_auto_precursor``, the CI case (+0.3 of the limit on the 0.5 channel),
passes in both builds.

Timing correction and target 3
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The timing chain tests of ``make test`` pass in both builds with no model
mismatch. ``timing_slope_group`` converges from the channel's slope taps
offset by 16 to within 6 at step 4 and holds at step 15, and in
``timing_slope_dead_zone`` every tap stays within 2 of its start over 6,000
cycles of updates without jitter.

Target 3 on the RTL is measured at each channel's 1e-3 noise point over 3e6
symbols, with 95 % intervals from batch means over whole jitter periods.
``timing_target3_long`` and ``timing_target3_post07_long`` run in manual
mode with the slope taps at their start set, and ``timing_target3_auto_long``
and the two ``timing_target3_auto_post07`` tests in automatic mode, where the
slope taps adapt. The ratios of the 0.7 channel are checked by the
``_post07_long`` tests. All five were run on the RTL of the rotational
detector, one process per build, with ``python dv/tests/top/run.py --build
<build> --long --no-build --jobs 1 --tests`` and the names of the manual-mode
pair, of ``timing_target3_auto_long``, and of the two automatic-mode tests of
the 0.7 channel. The wall and CPU times on a shared machine were 724 s and
717 CPU-s (large) and 895 s and 886 CPU-s (small) for the manual pair, 926 s
and 910 CPU-s and 937 s and 926 CPU-s for ``timing_target3_auto_long``, and
420 s and 417 CPU-s and 520 s and 514 CPU-s for the pair of the 0.7 channel.

.. table:: Target 3 ratio, 95 % interval

   =====  =======  =============================  =============================
   Build  Channel  Manual mode                    Automatic mode
   =====  =======  =============================  =============================
   large  0.3      1.23 (1.20 to 1.26)            1.23 (1.20 to 1.26)
   large  0.5      1.34 (1.28 to 1.40)            1.20 (1.16 to 1.24)
   large  0.7      3.78 (3.45 to 4.11), missed    1.24 (0.99 to 1.48)
   small  0.3      1.30 (1.27 to 1.34)            1.29 (1.26 to 1.33)
   small  0.5      1.47 (1.41 to 1.54)            1.28 (1.24 to 1.31)
   small  0.7      5.03 (4.65 to 5.40), missed    2.74 (2.20 to 3.29), missed
   =====  =======  =============================  =============================

In manual mode the 0.7 channel was measured at 1.214 LSB rms (large) and
1.245 LSB rms (small), with symbol error rates of 7.96e-04 and 3.01e-03
(large) and 1.07e-03 and 5.36e-03 (small) without and with jitter. In
``timing_target3_long`` the lane-model runs held phase lock in every
measured cycle, and the RTL runs under jitter matched the model in every
cycle (13,351 cycles large, 21,327 small, with phase lock in every cycle of
the second half).

In automatic mode every run came up 10,063 to 10,782 cycles after ``AUTO``,
and every compared cycle matched the model. No run was repeated, because the
two runs of each channel came up within 344 cycles of each other. The
measured records start 3,000 cycles after the later first valid codeword and
hold 3.13e6 to 3.29e6 symbols. On the 0.3 and 0.5 channels, and in the small
build on the 0.7 channel, eye lock, ``DATA_VALID`` and every lane's valid
held with no restart. On the large build's 0.7 channel the run without
jitter restarts once for ``CW_LOSS`` after its first valid codeword, which
leaves 194 measured cycles without a valid codeword on every lane
(``timing_target3_auto_post07_hold_long`` fails), while its ratio, from
5.50e-04 without and 6.80e-04 with jitter, meets the target. The small
build's 0.7 channel misses it with 1.10e-04 and 3.03e-04. Both builds settle
at -0.44 to -0.46 UI from the transmit grid on the 0.7 channel. These runs
leave ``ADAPT_STEP`` at its reset value. The Jitter study (Decision-directed
slope) gives the reason for the misses on the 0.7 channel.

Target 4
~~~~~~~~

Target 4 is measured on the detector bench through the three channel models
with 2e6 symbols per record (``python dv/tests/mlsd/run.py --build <build>
--long --jobs 1 --testcase target4_channel_post07`` and likewise). The long
set also runs the detector on plain two-tap targets with white noise at the
detector input. All twelve records were run on this release's RTL, one at a
time, in both builds. Every one passes, and every recorded output word
equals the model.

.. table:: Target 4, ratio to the floating-point detector (95 % interval)

   ===================  ======================  ======================
   Case                 Small build             Large build
   ===================  ======================  ======================
   Channel model 0.3    1.037 (1.017 to 1.056)  1.014 (0.996 to 1.032)
   Channel model 0.5    0.992 (0.968 to 1.016)  0.978 (0.959 to 0.997)
   Channel model 0.7    1.199 (1.140 to 1.258)  1.196 (1.127 to 1.264)
   Two-tap target 0.3   1.005 (0.988 to 1.023)  1.001 (0.986 to 1.016)
   Two-tap target 0.5   1.012 (0.995 to 1.028)  1.008 (0.988 to 1.029)
   Two-tap target 0.7   1.004 (0.975 to 1.034)  1.015 (0.988 to 1.043)
   ===================  ======================  ======================

On the 0.7 channel model the upper end of the interval lies above 1.25 in
both builds, so these records do not exclude a small miss there.

Adaptation and sequencing
~~~~~~~~~~~~~~~~~~~~~~~~~

The rows of ``seq_converge_reset_long``, ``seq_converge_random_long``,
``seq_loss_of_signal_long``, ``seq_reacquire_statistics``,
``seq_reacquire_statistics_long`` and ``seq_phase_lock_through_adapt`` are of
the RTL of the rotational detector, with the sequencer's settle output and
the ``EST_DWELL`` reset of 0x200. Each was run in one process per build with
``python dv/tests/top/run.py --build <build> --long --no-build --jobs 1
--tests`` and the test name, on a machine shared with other jobs, and the row
gives its wall time. Every one of these runs matched the model word for word.
The rows of the four trim tests were run with ``python dv/tests/top/run.py
--build large small --no-build --jobs 1 --tests adapt_trims
adapt_trims_zeros`` and with ``--long --jobs 3 --tests adapt_trims_long
adapt_trims_zeros_long adapt_steady_long``, each zero-payload test in the
process of its random-payload test, all on the rotational detector. Of
the other rows, those marked "previous release" were measured on the
previous release's RTL and the rest on earlier RTL, in both cases before
this release's timing-correction and slope-tap changes. The CI tests among them
pass on this release's RTL (``make test``). The bound B is 25,095 cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - Small build
     - Large build
   * - ``seq_converge_reset_long``
     - Pass. Valid 10,279 (0.3), 10,088 (0.5) and 10,313 (0.7) cycles after
       ``AUTO``, no restart. 115 s.
     - Pass. Valid 10,143 (0.3), 10,047 (0.5) and 10,160 (0.7), no restart.
       166 s.
   * - ``seq_converge_random_long``
     - Pass. Negative main tap and the other start: 0.3 10,124 and 10,080,
       0.5 10,134 and 10,259, 0.7 10,132 and 10,229, no restart. 221 s.
     - Pass. 0.3 10,065 and 10,043, 0.5 10,070 and 10,133, 0.7 10,069 and
       10,118, no restart. 338 s.
   * - ``seq_loss_of_signal_long``
     - Pass. Valid 9,103 to 9,147 cycles after the input returns on every
       channel, zero and noise input alike, after one ``LOS`` and one
       ``CW_LOSS`` restart. 570 s.
     - Pass. Valid 8,946 to 8,973 cycles after the return on every channel,
       after one ``LOS`` and one ``CW_LOSS`` restart (two ``CW_LOSS`` on
       0.7 with noise). 817 s.
   * - ``seq_los_offset``
     - Fail, listed (this release's final RTL, CI command). Back at +50 ppm,
       valid again 8,903 cycles after the return (bound 133 + 25,095) but
       not held: 8 of 41 valid codewords wrong and flagged, a ``CW_LOSS``
       restart 41 cycles after the first valid codeword and a
       ``PHASE_LOSS`` restart 519 cycles after it, valid clear on a lane in
       559 of the 600 cycles, ``CDR_ACQUIRE`` at the end. Restarts from the
       loss on: ``CW_LOSS`` 54 cycles into it, ``LOS`` at 113, ``CW_LOSS``
       at 11,944 and ``PHASE_LOSS`` at 12,422. Phase lock is set on the
       silent line 1,394 cycles into the loss, ``EQ_ADAPT`` is entered 57
       cycles after the return, and the integrator reads +5.7 ppm at the
       first valid codeword. 34 s CPU, two processes at a time.
     - Pass (final RTL, CI command). Back at +25 ppm, valid again 12,260
       cycles after the return and 10,809 after the last entry into CDR
       acquire, then held. Restarts: ``CW_LOSS`` at 47, ``PHASE_LOSS`` at
       97, and ``PHASE_LOSS`` at 4,451, 1,451 cycles after the return.
       Phase lock is set on the silent line 1,378 cycles into the loss,
       ``EQ_ADAPT`` is entered 44 cycles after the return and again at
       6,501, and the integrator reads +24.0 ppm at the first valid
       codeword. 62 s CPU, two processes at a time.
   * - ``seq_reacquire_statistics``
     - Pass. SER 1.15e-3, 3 of 15 lock steps timed out (0.200, interval
       0.043 to 0.481) against p = 0.171 at the measured SER. 73 s.
     - Pass. SER 1.17e-3, 2 of 14 timed out (0.143, 0.018 to 0.428) against
       p = 0.174. 84 s.
   * - ``seq_reacquire_statistics_long``
     - Pass. SER 6.51e-4, 4 of 204 lock steps timed out (0.020, interval
       0.005 to 0.049) against p = 0.150 (0.100 at the measured SER). 395 s.
     - Pass. SER 7.23e-4, 15 of 215 timed out (0.070, 0.040 to 0.112)
       against p = 0.150 (0.110 at the measured SER). 409 s.
   * - ``adapt_steady_long``
     - Pass. Over the 30,000 cycles ``H0`` spanned at most 2 and ``H1`` at
       most 3 codes, and every level moved by at most 1. 526 s.
     - Pass. ``H0`` spanned at most 3 and ``H1`` at most 5 codes, every level
       within 1. 818 s.
   * - ``adapt_trims_long``
     - Pass. Offset trims 0.59, 0.53 and 0.70, gain trims 0.82, 0.78 and
       1.01 LSB rms from the compensating values (0.3, 0.5, 0.7). 548 s with
       ``adapt_trims_zeros_long``.
     - Pass. Offset trims 0.66, 0.82 and 0.75, gain trims 0.72, 0.97 and
       1.18 LSB rms. 776 s with ``adapt_trims_zeros_long``.
   * - ``adapt_trims_zeros_long``
     - Fail, listed. The 0.3 channel reaches no valid codeword within B (3
       ``LOCK_TIMEOUT`` restarts and one ``LOCK_LIMIT`` restart, in
       ``EST_ADAPT`` at the end). On 0.5 and 0.7 every trim keeps its start
       value, 7.07 (offset) and 6.95 (gain) LSB rms from the compensating
       trims, and 7.25 and 6.79 (0.5) and 6.97 and 6.93 (0.7) from the
       random-payload trims.
     - Fail, listed. Every case reaches valid data, but every trim keeps its
       start value, 7.69 and 5.91 LSB rms from the compensating trims, and
       7.68 and 6.01 (0.3), 7.69 and 6.10 (0.5) and 7.87 and 5.75 (0.7) from
       the random-payload trims.
   * - ``seq_reset_under_traffic``
     - Pass (earlier RTL).
     - Pass. Valid again 5,439 cycles after the hardware reset and 5,437
       after the data-path reset.
   * - ``seq_short_drop``
     - Pass (earlier RTL).
     - Fail, listed (rotational detector, ``--long --no-build --jobs 3``).
       Valid again 201 cycles after the damage through one ``CW_LOSS``
       restart, then a ``PHASE_LOSS`` restart enters CDR acquire 742 cycles
       after the damage, and the run ends in ``CDR_ACQUIRE``.
   * - ``seq_inverted_main_tap``
     - Pass.
     - Pass (rotational detector). CDR acquire 17,271 cycles after
       ``DATA_VALID`` was left, with one ``EYE_LOSS`` restart in between
       (bound 18,951), valid again 27,341 cycles after the damage (bound
       44,129).
   * - ``seq_lock_limit_path``
     - Pass.
     - Pass (rotational detector). Valid 2,737 cycles after the fix.
   * - ``adapt_trims_idle_hold``
     - Pass. 16,734 of 16,734 cycles valid, no restart, trims moved 0.35
       (offset) and 0.43 (gain) LSB rms, ``H0`` within a range of 1 and
       ``H1`` of 2, levels within 1.
     - Fail, listed. 17,198 of 17,198 cycles valid, no restart, trims moved
       0.35 and 0.35 LSB rms, levels held, but ``H0`` fell from 60 to 51 and
       ``H1`` rose from 18 to 30 (bound 4), with ``TAPS_LOCK`` at 7. With
       ``TAPS_LOCK`` at its reset value 6 the test passes, with ``H0`` within
       a range of 1 and ``H1`` of 3.
   * - ``adapt_trims``
     - Pass. Offset trims 1.16 and gain trims 1.29 LSB rms from the
       compensating values.
     - Pass. 0.93 and 1.36 LSB rms.
   * - ``adapt_trims_zeros``
     - Fail, listed. The lane comes up, but every trim keeps its start
       value, 7.07 and 6.95 LSB rms from the compensating trims and 6.61
       and 6.20 from the random-payload trims.
     - Fail, listed. 7.69 and 5.91 LSB rms from the compensating trims, 7.33
       and 5.12 from the random-payload trims.
   * - ``adapt_swap_between_updates``, ``adapt_freeze_and_steps``
     - Pass.
     - Pass.
   * - ``adapt_tap_step_follows_hunt``
     - Pass. Largest tap move 2 in both windows with a step of 2^-4 and 0
       in both with 2^-15, 32 updates in every window. With the select
       inverted in the RTL and the model the test fails in three of the
       four windows.
     - Pass. Largest tap move 5 and 4 with 2^-4 and 0 with 2^-15, 31 or 32
       updates per window.

``seq_phase_lock_through_adapt`` was run on this release's RTL with
``python dv/tests/top/run.py --build <build> --long --no-build --jobs 1
--tests seq_phase_lock_through_adapt``, and the CI tests of the second table
with ``python dv/tests/top/run.py --build small large --tests`` and the test
names. ``seq_jitter_bring_up`` and ``seq_jitter_bring_up_long`` were run on
this release's RTL with ``python dv/tests/top/run.py --build large small
--long --no-build --jobs 2 --tests`` and each name, on 8 cores shared with
other jobs, and the RTL matched the model in every cycle of every run. Every
run of the two tests reached ``DATA_VALID`` in one attempt and one lock step,
with no restart of any cause, no wrong codeword without a flag, Rt clear after
CDR acquire and phase, eye and codeword lock held over the 2,400 cycles. The
times are those of the runner, per build.

.. list-table::
   :header-rows: 1

   * - Test
     - Small build
     - Large build
   * - ``seq_restart_points``
     - Pass. ``CW_LOSS`` into ``CW_LOCK`` and back, the first eye loss into
       ``EQ_ADAPT`` and the second, 514 cycles after eye lock returned in
       the lock step, into ``CDR_ACQUIRE``. ``PHASE_LOSS`` went from
       ``DATA_VALID`` straight to ``CDR_ACQUIRE``, and ``LOS`` held the
       step. The start set was read in CDR acquire after each of the last
       three.
     - Pass, with the same restart points.
   * - ``seq_step_timeouts``
     - Pass. 10 ``CDR_TIMEOUT`` restarts when read about 700 cycles after
       ``AUTO``, as the 65-cycle period gives. ``EST_ADAPT`` was read over
       512 cycles before the ``EST_TIMEOUT`` restart, and over 1,538 cycles
       with ``EYE_GATE``. ``LOCK_LIMIT`` 3 gave two ``LOCK_TIMEOUT``
       restarts and K 0 to 2, ``LOCK_LIMIT`` 0 none and K 0.
     - Pass, with the same counts.
   * - ``seq_valid_gating``
     - Pass. No valid with the codeword locked and ``OUTPUT_EN`` clear,
       valid one cycle after ``OUTPUT_EN`` landed, in automatic mode 5,749
       cycles after ``AUTO``, and none after ``OUTPUT_EN`` was cleared.
     - Pass. Valid in automatic mode 5,574 cycles after ``AUTO``.
   * - ``seq_los_config``
     - Pass. A constant ADC code of 11 gave a mean magnitude of 22 in every
       window.
     - Pass, mean magnitude 22.
   * - ``control_start_set``
     - Pass.
     - Pass.
   * - ``control_clamps``
     - Pass. 87 updates, the outer levels held at -128 and 127, the watched
       taps and trims read at a range end in 5 to 119 of 200 reads.
     - Pass. 87 updates, the outer levels held, the watched taps and trims
       read at a range end in 3 to 24 of 200 reads.
   * - ``seq_phase_lock_through_adapt``
     - Pass. Valid 10,223 (0.3) and 10,082 (0.7) cycles after ``AUTO``,
       phase lock set in all 8,940 and 8,799 cycles past CDR acquire before
       it, no restart. 79 s.
     - Pass. Valid 10,115 (0.3) and 10,044 (0.7), phase lock set in all
       8,832 and 8,761 cycles past CDR acquire, no restart. 124 s.
   * - ``seq_jitter_bring_up``
     - Pass. Valid 10,090 cycles after ``AUTO``. Of 2,411 valid codewords
       1 was wrong and uncorrectable and 2 wrong with the corrected flag.
       Eye lock from 664 cycles after the first valid codeword, the phase
       moved by at most 0.62 UI after CDR acquire, and all 1,199 reads
       showed the locks. 74 s, 49 CPU-s.
     - Pass. Valid 10,047 cycles after ``AUTO``. Of 4,822 valid codewords
       11 were wrong and uncorrectable and 4 wrong with the corrected flag.
       Eye lock from 707 cycles, the phase moved by at most 0.11 UI. 94 s,
       73 CPU-s.
   * - ``seq_jitter_bring_up_long``
     - Fail, listed. Valid 10,078 to 11,822 cycles after ``AUTO``. Of
       36,165 valid codewords 166 were wrong and uncorrectable and 30 wrong
       with the corrected flag. Seeds 572 and 574 on the 0.3 channel have 36
       and 37 of their 2,411 wrong and flagged (1.5 %), above the 1 %
       allowed, spread over the whole 2,400 cycles. The other runs have 1
       to 24. The lane model gives the same counts for both seeds, and
       over seeds 570 to 619 it puts 14 of 50 runs of this configuration
       above 1 %. Eye lock from 0 to 676 cycles after the first valid
       codeword, the phase moved by at most 0.53 UI. 1,211 s, 722 CPU-s.
     - Pass. Valid 10,048 to 11,666 cycles after ``AUTO``. Of 72,330 valid
       codewords 254 were wrong and uncorrectable and 51 wrong with the
       corrected flag, 3 to 33 per run (at most 0.68 %). Eye lock from 0 to
       706 cycles, the phase moved by at most 0.25 UI. 1,514 s, 1,038
       CPU-s.
   * - ``seq_counter_saturation_long``
     - Pass (rotational detector, ``python dv/tests/top/run.py --build small
       --long --no-build --jobs 1 --tests seq_counter_saturation_long``). The
       ``CDR_TIMEOUT`` count read 1,000 after 17,010 cycles and 65,530 after
       1,114,020, then 65,535 after 1,116,122 and still 65,535 after
       1,119,522. 1,493 s and 1,488 CPU-s on a shared machine.
     - Pass (previous release). The same reads, with every other count 0
       and the step in ``CDR_ACQUIRE``. 877 s. Not rerun on the rotational
       detector.

Lane-model studies
~~~~~~~~~~~~~~~~~~

The studies run the bit-exact lane model outside the test sets and have no
make target. Their documents give the method and every figure.

.. list-table::
   :header-rows: 1

   * - Study
     - Figures of this release
     - Document
   * - ``python -m dv.studies.cdr_acq_study``
     - Acquisition grid to +-0.9 of the slew limit, both builds, three
       channels, eight phases: 431 of 432 runs lock within 4,000 cycles and
       hold, the latest after 3,071 cycles. One small-build run (0.5 channel,
       0 ppm, from -0.5 UI) loses phase lock at 1,535 cycles and locks again
       at 2,303, without a slip
     - Clock-recovery lock range
   * - ``python -m dv.studies.slope_study``
     - Target 3 with the slope from the slicer decisions, seven taps led by
       four, 3e6 symbols, manual mode: 0.3 and 0.5 pass in every case, 0.7
       misses with the estimate and adapted taps (3.47 large, 4.47 small) and
       meets it only with true decisions (1.20, 1.24). No span from 3 to 13
       taps meets it (best 3.40 large, 4.47 small).
     - Jitter study, Decision-directed slope
   * - ``python -m dv.studies.eye_study``
     - With the reset ``CDR_EYE_CFG`` (``FRACTION`` 23, ``EYE_LIMIT`` 96)
       all 70 adapted runs keep eye lock, at most 76.8 per 1024 in a lock
       window with the target 3 jitter (64.0 without), and every slipping,
       inverted-main-tap and start-set copy loses it after two windows, the
       smallest damaged share being 119.2. The margin is about 1.25 on each
       side. The choice rests on the start target's inner spacing of 25, and
       the damaged lanes were measured with adaptation stopped
     - Jitter study
   * - ``python -m dv.studies.bring_up_study``
     - Automatic bring-up on the 0.7 channel under the target 3 jitter:
       restarts with 18 of 50 seeds (small, against 1 of 20 without the
       jitter) and 25 of 50 (large). No valid codeword was wrong without a
       flag in any of the 300 runs of the study, with and without jitter, and
       659 of 3,352 wrong ones carried only the corrected flag
     - Jitter study, Bring-up under jitter
   * - ``python -m dv.studies.conv_study --full --seeds 20 --seed 1000
       --cycles 22000``
     - One of 17 small-build runs on the 0.3 channel did not converge from the
       reset start set and stayed in CDR acquire with the integrator beyond
       ``INTEG_LIMIT``. The sweep did not run to its end
     - Adaptation engine

Not run
~~~~~~~

- On the RTL of the lock-detection revision, every long test except
  ``acq_manual_precursor_long``, ``acq_manual_precursor_pairs_long``,
  ``acq_slow_slip_long``, ``acq_auto_precursor_long``, ``cdr_acquire_grid``,
  ``cdr_target2_300ppm``, ``cdr_lock_range_long``,
  ``cdr_lock_all_channels_long``, ``cdr_jitter_lock_long``, the small
  build's ``cdr_beyond_limit_long``, ``seq_short_drop`` (large),
  ``seq_loss_of_signal_long`` and the small build's
  ``seq_jitter_bring_up_long``, which ran on that RTL without its last change
  (a window sum of 0 leaves the magnitude floor empty). The figures of the
  other long tests in this section are of earlier RTL of this release.
- ``double_error_sweep_top_long``, ``double_error_sweep_top_adversarial_long``,
  ``relock_latency_long``, ``mon_counters_prbs15_long`` and
  ``mon_hist_saturation_long``, of which no run of this release is recorded.
- ``latency_all_offsets_long`` and ``lock_search_idle_payloads_long`` on the
  RTL of the rotational detector. Their figures above are of earlier RTL.
- ``seq_counter_saturation_long`` in the large build on the RTL of the
  rotational detector.
- Re-acquisition statistics after loss of signal and after loss of CDR lock.
  These are tested by single runs (``seq_loss_of_signal``,
  ``seq_restart_points``), and ``seq_reacquire_statistics`` restarts the
  codeword lock only.
- Saturation of the 32-bit monitor counters on the RTL, which would need
  about 4e9 events. It is checked in the model's own tests.
- The large-build copies of ``seq_short_drop``, ``seq_inverted_main_tap``,
  ``seq_lock_limit_path``, ``adapt_trims`` and ``adapt_trims_zeros`` in
  ``make test``, for CI time.
  They run in ``make test-long``.
- ``.ci/run`` on two cores on this release.
