# Avior-RXDSP

Avior-RXDSP is one PAM4 receive lane DSP in SystemVerilog. It takes 160 (or
80) seven-bit ADC samples per clock and returns BCH-corrected payload at a
fixed latency of 48 cycles, from one 332.03 MHz clock, with an APB4 control
port. A sequencer brings the lane up by itself: clock recovery, equalizer and
detector adaptation, codeword lock and data valid.

```
            +-----------+   +--------------+   +-----------+   +-----------+   +----------+
 adc_i ---->| avr_adc_  |-->| avr_ffe      |-->| avr_      |-->| avr_mlsd  |-->| avr_     |
 (N x 7b)   | cap       |   | FIR, 2 banks |   | timing_   |   | 4-state   |   | demap    |
            | trims,    |   | + DFE slicer |   | corr      |   | SOVA      |   | Gray,    |
            | LOS stat  |   +------+-------+   +-----^-----+   +-----------+   | 1/(1+D)  |
            +-----^-----+          | decisions,      | slicer error            +----+-----+
                  |                | error signs     |                              |
                  |          +-----v-----+    +------+------+                  +-----v-----+
 pi_code_o <------+----------| avr_cdr   |    | avr_slice_  |                  | avr_cwlock|
 (6b, 1 step/cycle)|         | MM PD, FD,|    | error       |                  | aligner,  |
                  |          | 2 locks   |    +-------------+                  | hunt,lock |
                  |          +-----^-----+                                     +-----+-----+
            +-----+-----+          |                                                 |
            | avr_adapt |<---+ avr_seq: CDR acquire, EQ adapt, estimates,            |
            | SS-LMS    |    |   codeword lock, data valid, restarts                 |
            +-----------+    +-------------------------------------------------------+
 payload_o <-- output --- delay line <--- avr_chase (1 or 2 lanes) <-------------------+
 valid, corrected,         to 48 cycles    BCH t=2, Chase-II
 uncorrectable
                 avr_regs (APB4): register block with one window per unit
```

## Builds

| Build | Symbol rate | Symbols per cycle | Sub-ADCs | FFE taps | Lanes out |
| --- | --- | --- | --- | --- | --- |
| large (`BUILD=0`) | 53.125 GBd | 160 | 32 | 24 | 2 x 144 bits |
| small (`BUILD=1`) | 26.5625 GBd | 80 | 16 | 12 | 1 x 144 bits |

## Features

- Per-sub-ADC offset and gain trims, per-sub-ADC statistics and a
  whole-word loss-of-signal statistic.
- Block-parallel FFE with 4 pre-cursor taps, 8-bit coefficients and two
  banks swapped at a word boundary, with an adaptation write port.
- One-tap speculative decision-feedback slicer resolved by a parallel prefix.
- Baud-rate Mueller-Muller clock recovery on the slicer error against the
  two-tap target, second-order loop with a +-300 ppm integrator, one code
  step per cycle, anti-windup, a rotational frequency detector for
  acquisition, and phase and eye lock flags.
- Feed-forward timing correction ahead of the detector: block phase from the
  multi-bit slicer error, smoothed over 160 symbols on either side in both
  builds with the gain applied per block, first-order correction with a
  nine-tap slope filter fitted to the equalized responses, 6 (7) cycles with
  or without the correction.
- Four-state sequence detector in 10 (5) sliding blocks of 16 symbols with
  8-symbol warm-up and look-ahead, two-step look-ahead ACS, register exchange
  and 4-bit soft output per bit. Branch metrics clipped and scaled once after
  selection.
- Gray demapping and optional 1/(1+D) mod 4 precoding inverse.
- Codeword alignment from syndromes with two coset patterns, alignment
  epochs, lock after 32 clean codewords, loss after 8 uncorrectable in 64 or
  64 codewords without a zero syndrome.
- Shortened BCH(160,144) t=2 decoder in closed form with Chase-II over the
  three least reliable bits.
- Decimated sign-sign LMS adaptation of the FFE taps, the detector's main and
  post-cursor estimates, the four levels and the sub-ADC trims, with freeze
  and step-size controls, a start set, ownership rules and a post-cursor
  limit of 0.75 of the main estimate at reset.
- Start-up and recovery sequencer with manual and automatic modes, timeouts,
  loss of signal, phase, eye and codeword lock handling, lock-step timeout
  count and restart counters.
- Monitors (`avr_mon`): level histograms, slicer-versus-detector count, FEC
  counters per lane and a PRBS7/15/31 checker on the payload, read through
  snapshots taken at one edge (`doc/mon.rst`).
- APB4 registers with a C header in `sw/`.

## Running

```
make lint elab test coverage formal mutants   # what CI runs (.ci/run)
make test-long                # adds the long measurements
make formal                   # SymbiYosys proofs of formal/*.sby
make mutants-prove            # eqy proofs of the fault-table rows
make coverage                 # line, branch and cover-point figures of the last make test
make synth                    # whole large build on ASAP7, hierarchy kept
make synth-small              # whole small build, the same way
make synth-units              # unit synthesis on ASAP7
make pnr                      # layout of the small build, unit by unit
```

`make venv` creates `.venv` with the Python packages of
`dv/requirements.txt` (cocotb 2.1, cocotbext-apb, NumPy, SciPy, galois,
pytest). Verilator 5, slang, Yosys, eqy, SymbiYosys with yices and
bitwuzla, and Verible must be on the path, and `make synth` and `make pnr`
need the OpenROAD flow scripts (`FLOW_HOME`). `make test` builds each model
once with line and user coverage (`COVERAGE=0` builds plain models), so
`make coverage` reads the files that its tests leave. `.ci/run` prints the
wall and CPU time of each make target at its end.

## Tests

`make test`, which CI runs, runs every test marked CI. `make test-long` runs
the same tests and adds the ones marked long only: target figures, grids,
sweeps and statistics, and the large-build copies of four sequencer and
adaptation tests. The feature matrix and the CPU time of each test are in
`doc/verification.rst` (Regression runs).

| Bench | Test | Set | Builds |
| --- | --- | --- | --- |
| top | `regs_header` | CI | large, small |
| top | `regs_reset_values` | CI | large, small |
| top | `regs_read_write_strobes` | CI | large, small |
| top | `regs_read_only` | CI | large, small |
| top | `regs_unmapped` | CI | large, small |
| top | `regs_ownership` | CI | large, small |
| top | `regs_ffe_swap` | CI | large, small |
| top | `regs_hw_reset_access` | CI | large, small |
| top | `regs_idle_bus` | CI | large, small |
| top | `apb_access_during_hw_reset` | CI | large, small |
| top | `apb_dp_reset_mid_traffic` | CI | large, small |
| top | `apb_short_dp_reset` | CI | large, small |
| top | `apb_hw_reset_mid_traffic` | CI | large, small |
| top | `apb_cap_statistics` | CI | large, small |
| top | `control_start_set` | CI | large, small |
| top | `control_clamps` | CI | large, small |
| top | `cdr_lock_zero_ppm` | CI | large, small |
| top | `cdr_lock_edge_ppm` | CI | large, small |
| top | `cdr_wrap_no_slip` | CI | large, small |
| top | `cdr_past_slew_limit` | CI | large, small |
| top | `cdr_hold_and_step` | CI | large, small |
| top | `cdr_restart_clears_integrator` | CI | large, small |
| top | `ffe_swap_under_traffic` | CI | large, small |
| top | `cdr_lock_at_wrap` | CI | large, small |
| top | `cdr_beyond_limit` | CI | large, small |
| top | `cdr_beyond_limit_valid` | CI | large, small |
| top | `cdr_jitter_lock` | CI | large, small |
| top | `cdr_unlock_after_failing_windows` | CI | large, small |
| top | `cdr_first_window_balance` | CI | large, small |
| top | `cdr_eye_lock_rules` | CI | large, small |
| top | `cdr_eye_lock_jitter` | CI | large, small |
| top | `cdr_eye_lock_jitter_post07` | CI (known failure) | large, small |
| top | `cdr_integrator_clamp` | CI | large, small |
| top | `cdr_target2_300ppm` | **long only** | large, small |
| top | `cdr_acquire_grid` | **long only** | large, small |
| top | `cdr_lock_all_channels_long` | **long only** | large, small |
| top | `cdr_lock_range_long` | **long only** | large, small |
| top | `cdr_acquire_grid_post03_long` | **long only** | large, small |
| top | `cdr_acquire_grid_post05_long` | **long only** | large, small |
| top | `cdr_acquire_grid_post07_long` | **long only** | large, small |
| top | `cdr_beyond_limit_long` | **long only** | large, small |
| top | `cdr_beyond_limit_valid_long` | **long only** | large, small |
| top | `cdr_lock_at_wrap_long` | **long only** | large, small |
| top | `cdr_jitter_lock_long` | **long only** | large, small |
| top | `chain_latency_plain` | CI | large, small |
| top | `chain_latency_chase_precode_wraps` | CI | large, small |
| top | `precode_switch_under_traffic` | CI | large, small |
| top | `precode_switch_at_word_end` | CI | large, small |
| top | `timing_chain_jitter` | CI | large, small |
| top | `timing_chain_bypass` | CI | large, small |
| top | `timing_chain_toggle_swap` | CI | large, small |
| top | `timing_target3_long` | **long only** | large, small |
| top | `timing_target3_auto_long` | **long only** | large, small |
| top | `lock_search_idle_payloads` | CI | large, small |
| top | `lock_time_random_payload` | CI | large, small |
| top | `false_offset_idle_drop` | CI | large, small |
| top | `double_error_sweep_top` | CI | large, small |
| top | `relock_latency` | CI | large, small |
| top | `latency_all_offsets` | CI | large, small |
| top | `lock_dp_reset_mid_traffic` | CI | large, small |
| top | `lock_confirm_uncorrectable` | CI | large, small |
| top | `lock_restart_in_confirm` | CI | large, small |
| top | `lock_restart_meets_hit` | CI | large, small |
| top | `lock_search_idle_payloads_long` | **long only** | large, small |
| top | `double_error_sweep_top_long` | **long only** | large, small |
| top | `double_error_sweep_top_adversarial_long` | **long only** | large, small |
| top | `relock_latency_long` | **long only** | large, small |
| top | `latency_all_offsets_long` | **long only** | large, small |
| top | `seq_converge_reset` | CI | large, small |
| top | `seq_converge_reset_post07` | CI | large, small |
| top | `seq_converge_random` | CI | large, small |
| top | `seq_reset_under_traffic` | CI | large, small |
| top | `seq_loss_of_signal` | CI | large, small |
| top | `seq_short_drop` | CI (small), long only (large) | large, small |
| top | `seq_inverted_main_tap` | CI (small), long only (large) | large, small |
| top | `seq_lock_limit_path` | CI (small), long only (large) | large, small |
| top | `seq_restart_points` | CI | large, small |
| top | `seq_step_timeouts` | CI | large, small |
| top | `seq_valid_gating` | CI | large, small |
| top | `seq_los_config` | CI | large, small |
| top | `seq_converge_reset_long` | **long only** | large, small |
| top | `seq_converge_random_long` | **long only** | large, small |
| top | `seq_loss_of_signal_long` | **long only** | large, small |
| top | `seq_reacquire_statistics` | **long only** | large, small |
| top | `seq_reacquire_statistics_long` | **long only** | large, small |
| top | `seq_counter_saturation_long` | **long only** | large, small |
| top | `adapt_swap_between_updates` | CI | large, small |
| top | `adapt_freeze_and_steps` | CI | large, small |
| top | `adapt_trims` | CI (small), long only (large) | large, small |
| top | `adapt_trims_idle_hold` | CI | large, small |
| top | `adapt_swap_meets_update` | CI | large, small |
| top | `adapt_trims_long` | **long only** | large, small |
| top | `adapt_steady_long` | **long only** | large, small |
| top | `mon_counters_prbs7` | CI | large, small |
| top | `mon_counters_prbs31_inverted` | CI | large, small |
| top | `mon_pattern_change` | CI | large, small |
| top | `mon_pattern_change_unselected` | CI | large, small |
| top | `mon_resync_and_idle` | CI | large, small |
| top | `mon_histogram` | CI | large, small |
| top | `mon_snapshot_clear_collisions` | CI | large, small |
| top | `mon_dp_reset` | CI | large, small |
| top | `mon_counters_prbs15_long` | **long only** | large, small |
| top | `mon_hist_saturation_long` | **long only** | large, small |
| top | `chain_latency_plain_init11, _init23, _init37` | CI | large, small |
| chase | `test_chase_sweep.double_errors_chase_off` | CI | one build for both |
| chase | `test_chase_sweep.double_errors_chase_on` | CI | one build for both |
| chase | `test_chase_sweep.double_errors_adversarial_chase_on` | CI | one build for both |
| chase | `test_chase_sweep.double_errors_adversarial_chase_off` | CI | one build for both |
| chase | `test_chase_cases.single_errors` | CI (seeds 5, 11, 23) | one build for both |
| chase | `test_chase_cases.clean_words` | CI (seeds 5, 11, 23) | one build for both |
| chase | `test_chase_cases.review_weight_five_case` | CI (seeds 5, 11, 23) | one build for both |
| chase | `test_chase_cases.equal_weight_ties` | CI (seeds 5, 11, 23) | one build for both |
| chase | `test_chase_cases.three_and_more_errors` | CI (seeds 5, 11, 23) | one build for both |
| chase | `test_chase_cases.valid_epoch_and_flags` | CI (seeds 5, 11, 23) | one build for both |
| chase | `test_chase_cases.reset_in_traffic` | CI (seeds 5, 11, 23) | one build for both |
| chase | `test_chase_rate.miscorrection_rate` | **long only** | one build for both |
| mlsd | `test_mlsd.random_samples` | CI | large, small |
| mlsd | `test_mlsd.channel_samples` | CI | large, small |
| mlsd | `test_mlsd.error_events_at_boundaries` | CI | large, small |
| mlsd | `test_mlsd.tie_cases` | CI | large, small |
| mlsd | `test_mlsd.saturated_inputs` | CI | large, small |
| mlsd | `test_mlsd.target_changes_under_traffic` | CI | large, small |
| mlsd | `test_mlsd.reset_in_mid_traffic` | CI | large, small |
| mlsd | `test_mlsd_ser.target4_channel_post03` | **long only** | large, small |
| mlsd | `test_mlsd_ser.target4_channel_post05` | **long only** | large, small |
| mlsd | `test_mlsd_ser.target4_channel_post07` | **long only** | large, small |
| mlsd | `test_mlsd_ser.target4_two_tap_03` | **long only** | large, small |
| mlsd | `test_mlsd_ser.target4_two_tap_05` | **long only** | large, small |
| mlsd | `test_mlsd_ser.target4_two_tap_07` | **long only** | large, small |
| model | `dv/tests/test_model_*.py (pytest)` | CI | both, in the model |

## Documents

`doc/interface.rst` specifies the ports, registers and resets.
`doc/datapath.rst` gives the pipeline timing, and the unit documents give the
arithmetic of each unit (`adapt.rst` and `control.rst` for adaptation and the
sequencer). `doc/design_review.rst` lists the review findings with their
tests, and `doc/verification.rst` the benches and tests.

## Measured results

Figures from the benches named in each row. Targets are the requirements'
figures. "CI" means `make test`, run by `.ci/run`.

| Target or check | Result | Measured by |
| --- | --- | --- |
| 1. Latency 48 cycles from ADC word to payload | Holds in both builds at all 160 offsets (Chase and precoding on and off), across a re-lock, after a data-path reset, and with the timing correction on and in bypass. CI runs 16 offsets | CI (`top:latency_all_offsets`, `top:relock_latency`, `top:chain_latency_*`, `top:timing_chain_*`, `top:lock_dp_reset_mid_traffic`), `make test-long` (`top:latency_all_offsets_long`, `top:lock_search_idle_payloads_long`) |
| 2. CDR lock at +-300 ppm within 4,000 cycles | Missed (one code step per cycle limits tracking to +-97.7 ppm large and +-195 ppm small), and phase lock never reads 1 there. Up to 0.92 of the slew limit the RTL locks in both builds (89.8 and 179.7 ppm). In the model grid to +-0.9 of the limit (both builds, three channels, eight phases) 431 of 432 runs meet the requirement, the latest locking after 3,071 cycles | CI (`top:cdr_beyond_limit`), `make test-long` (`top:cdr_target2_300ppm`, `top:cdr_acquire_grid`, `top:cdr_lock_range_long`), `python -m dv.studies.cdr_acq_study` (`doc/cdr_lock_range.rst`) |
| 3. Jitter: SER at most 2x the jitter-free SER | With the rebuilt timing correction, in the bit-exact lane model at the reset gain (1e6 symbols, 1.5e6 on 0.7): large 1.27, 1.38 and 2.84 (95 % interval 2.45 to 3.22), small 1.30, 1.43 and 3.60 (3.23 to 3.97) on the 0.3, 0.5 and 0.7 channels, intervals from batches of whole jitter periods. Missed on the 0.7 channel in both builds, with phase lock held and no slip. The RTL matches the model word for word under jitter with the correction on, in bypass, across a bypass toggle and across bank swaps in CI. In automatic mode the small build's RTL gave 1.51 (1.48 to 1.55) on 0.3 and 1.34 (1.30 to 1.38) on 0.5 over 3.1e6 symbols, without eye lock at that noise (see known issues), and 3,200 on 0.7, where eye losses restarted the jittered run. The large build has not been run in automatic mode | `python -m dv.studies.jitter_study built` (`doc/jitter_study.rst`), CI (`top:timing_chain_jitter`, `top:timing_chain_bypass`, `top:timing_chain_toggle_swap`), `make test-long` (`top:timing_target3_long`, `top:timing_target3_auto_long`) |
| 4. Detector SER at most 1.25x floating-point ML at 1e-3 | Through the three channel models (2e6 symbols): 0.3: 1.04 small, 1.01 large; 0.5: 0.99, 0.98; 0.7: 1.20 (95 % interval 1.14 to 1.26) small, 1.20 (1.13 to 1.26) large. Met, with a thin margin on 0.7 | `make test-long` (`mlsd:target4_channel_*`, `doc/verification_mlsd.rst`) |
| Convergence from reset in automatic mode | Data valid after AUTO, bound 20,999 cycles, all three channels: large 6,046 (0.3), 5,438 (0.5), 5,551 (0.7); small 8,992 (0.3, after one lock-step timeout), 5,479 (0.5), 5,704 (0.7). Payload and every model output match. These long runs used the RTL before taps voted only on inputs of both signs; CI runs its subset on this release | CI (`top:seq_converge_reset`, `top:seq_converge_reset_post07`), `make test-long` (`top:seq_converge_reset_long`, both builds) |
| Convergence from random coefficients | All three channels, with and without a negative main tap: valid after 5,434 to 6,021 cycles (large) and 5,523 to 9,667 cycles (small, the 0.3 runs after one lock-step timeout). Same RTL note as above | CI (`top:seq_converge_random`), `make test-long` (`top:seq_converge_random_long`, both builds) |
| Re-acquisition | Large build: valid again 5,439 cycles after a hardware reset and 5,437 after a data-path reset in traffic; after 3,000 cycles of zero or noise input, 4,850 to 4,877 cycles after the return on all channels (small 5,007 to 8,669); a 40-cycle drop recovers in 199 cycles without CDR acquire; an inverted main tap reaches CDR acquire after 13,179 cycles (bound 14,855); the lock-step limit path is valid 2,224 cycles after the fix. At the noise of a 1e-3 detector error rate 19 of 219 lock steps timed out (0.087, SER 7.3e-4) in the large build and 7 of 207 (0.034, SER 5.6e-4) in the small build, against p = 0.150. The large-build and long runs used the RTL before the tap-vote rule | CI (`top:seq_*`; `seq_short_drop`, `seq_inverted_main_tap` and `seq_lock_limit_path` small only), `make test-long` (their large copies, `top:seq_loss_of_signal_long`, `top:seq_reacquire_statistics`, `top:seq_reacquire_statistics_long`) |
| Estimates and levels in steady traffic | Over 30,000 cycles on every channel in both builds, H0 within 2, H1 within 4, levels within 1, span held (RTL before the tap-vote rule) | `make test-long` (`top:adapt_steady_long`) |
| Sequencer and adaptation controls | Restart points (loss of signal, phase, eye and codeword lock), step timeouts and the lock-step limit, output gating in both modes, loss-of-signal window and threshold, the start-set rules with frozen groups and with a bank swap in the same cycle, and the register clamps match the model in both builds | CI (`top:seq_restart_points`, `top:seq_step_timeouts`, `top:seq_valid_gating`, `top:seq_los_config`, `top:control_start_set`, `top:control_clamps`) |
| Every codeword with at most two errors comes back exact | All 12,720 double-error pairs, Chase on and off and with adversarial reliabilities on the decoder bench, Chase off at the top level in CI | CI (`chase:double_errors_*`, `top:double_error_sweep_top`) |
| No corrected codeword with a nonzero syndrome | Assertion in `avr_chase` in every test, and re-encoding checks on the decoder bench | CI |
| Interpolator code moves at most one step per cycle | Assertion in `avr_rxdsp`, checked every cycle of every closed-loop test | CI |
| Random initial values | The decoder's case tests and the top's plain chain test pass from random initial values on three seeds in both builds | CI (`chase` bench with seeds 11 and 23 as well as 5, `top:chain_latency_plain_init*`) |
| Register map and monitors | The C header, the documents and the RTL agree register by register in every window. Every monitor matches the model in both builds, with PRBS errors at known positions, a pattern change, snapshots and clears | CI (`top:regs_*`, `top:mon_*`) |
| Unit timing before placement, ASAP7 slow corner, 3,012 ps | Detector block 221,660 cells (was 470,479), worst slack +1,201 ps; pair unit +1,491 ps, stage +1,391 ps. Clock recovery +692 ps (lock path +1,230 ps), monitor +1,384 ps, sequencer +1,419 ps, register block +1,358 ps, adaptation +514 ps (ABC area script, the speed script stops in ABC), and its register window summed across the register block at least +905 ps (`synth-window`). The FFE and decoder unit figures are from the first build | `make synth-units` and the per-unit targets (`doc/synthesis.rst`) |
| Whole builds, hierarchy kept, each unit timed on its own | Large 7,611,404 cells, 874,528 um2; small 3,304,750 cells, 375,852 um2 (ABC area script, RTL of the previous release). One unit missed in each: the timing correction's phase estimate, -2,627 ps large and -880 ps small. Every other unit had at least +470 ps. Neither whole build has been synthesized again with the rebuilt timing correction | `make synth`, `make synth-small` (`doc/synthesis.rst`) |
| Rebuilt timing correction on its own, at most 400,000 cells (large build, flattened) and at least +300 ps in both builds | Met in both builds with the fitted slope filter (ABC speed script): large 341,556 cells, 41,450 um2, worst slack +702 ps; small 178,246 cells, 21,652 um2, +831 ps, both at the block sum register from `error_i`. With the hierarchy kept, the block estimates hold 50,395 cells (large) and 26,239 (small), and the correction 328,983 and 166,455, of which 169,955 and 85,928 are the slope filter. The one-block slice of the small build holds 36,935 cells with +1,010 ps | `make -f syn/Makefile synth-timing_corr` (`BUILD=large`, `BUILD=small`), `synth-timing_corr_parts`, `synth-tc_slice` (`doc/synthesis.rst`) |
| Layout of the small build, unit by unit, ASAP7 at 3,012 ps, WC and BC | Seven units pass, with every net routed, no router violation and no negative slack at either corner: the sequencer, the register block, the demapper and the target unit whole, the equalizer slice, one detector pair unit and one detector stage (table below). The target unit keeps only +75 ps of setup slack at WC. See Known issues for the units not run | `make pnr`, `make -f syn/Makefile pnr-<unit>` (`doc/synthesis.rst`) |
| Coverage of `rtl/`, target 90 % of lines and branches per unit | Lines 98.9 % and branches 97.1 % in total, every unit at or above 90 % (lowest: `ffe` branches 90.3 %). Every cover point hit in each build where it exists, four left out with their reasons. Taken from the same simulations as `make test` | `make coverage` (after `make test`, in `.ci/run`), per-unit table below |
| Deliberate faults | 44 rows in `dv/mutants/mutants.tsv` (deliberate test bugs, applied to a copy), one of them (m56) drawn on the rebuilt timing correction. CI runs every row of every unit. Each bench (top small, detector small, decoder) is built once with every row of that bench as an alternative chosen at run time by a plusarg, in a copy of `rtl/` only: 38 caught, 6 proved equivalent by eqy on their module, none waived, no known survivor | `make mutants`, `make mutants-prove` (the proofs, which `make mutants` runs first) |
| Formal proofs | All 15 SymbiYosys tasks pass: 12 unbounded proofs (abc pdr or k-induction) and 3 cover tasks, for the interpolator slew, the codeword lock counts, the coefficient banks with their ownership and post-cursor ratio refusals under an APB4 master, the sequencer's step limits, re-acquisition bounds and counter saturation, the APB responses and the delay-line order (152 CPU seconds, 118 s wall on two cores) | `make formal` (`doc/verification.rst`) |

The previous release ran `.ci/run` on a clean clone with an empty home
folder in 65 minutes on this 8-core machine while other builds shared it.
On this release a clean clone with an empty home folder ran `.ci/run` as far
as the formal proofs before the submission: lint and elab passed in both
builds, and `make test` took 31 minutes with the large top level at 1,841 s
and the small one at 1,491 s side by side, 421 test cases passing and the
known failures reported. Three cases failed there. The precoding switch
test of both builds used the detector latency of the previous release and
was corrected and rerun on both builds. `top-small:seq_inverted_main_tap`
took the last flagged codeword that the codeword lock passed after the damage
for the lane's return, because the longer timing correction leaves two fewer
delay-line cycles behind the lock. The test now looks for the return after
valid has fallen, and it passes in both builds (`dv/tests/top/run.py --build
small large --tests seq_inverted_main_tap`). The formal proofs and the fault table
of that run had not finished at the submission. The fault table's eqy proofs
passed on the merged design on their own (`make mutants-prove`, 6 proofs,
607 CPU-s).

### Coverage per unit

Lines and branches of `rtl/<unit>/` from `make coverage` after the `make
test` of `.ci/run` on a clean clone (both builds merged, every CI test of the
top, detector and decoder benches). The exclusions, each with its reason,
are in `dv/coverage/exclusions.txt`.

| Unit | Lines | Branches | Result |
| --- | --- | --- | --- |
| `adapt` | 344 / 348 (98.9 %) | 149 / 156 (95.5 %) | pass |
| `adc_cap` | 63 / 65 (96.9 %) | 23 / 25 (92.0 %) | pass |
| `cdr` | 264 / 264 (100 %) | 144 / 148 (97.3 %) | pass |
| `chase` | 142 / 142 (100 %) | 40 / 40 (100 %) | pass |
| `common` | 5 / 5 (100 %) | 4 / 4 (100 %) | pass |
| `cwlock` | 139 / 139 (100 %) | 80 / 81 (98.8 %) | pass |
| `demap` | 28 / 28 (100 %) | 29 / 29 (100 %) | pass |
| `ffe` | 141 / 145 (97.2 %) | 28 / 31 (90.3 %) | pass |
| `mlsd` | 180 / 182 (98.9 %) | 31 / 33 (93.9 %) | pass |
| `mon` | 160 / 169 (94.7 %) | 113 / 117 (96.6 %) | pass |
| `pkg` | 5 / 5 (100 %) | none | pass |
| `regs` | 97 / 97 (100 %) | 44 / 44 (100 %) | pass |
| `seq` | 167 / 167 (100 %) | 84 / 85 (98.8 %) | pass |
| `tc` | 128 / 129 (99.2 %) | 53 / 54 (98.1 %) | pass |
| `top` | 30 / 30 (100 %) | 4 / 4 (100 %) | pass |
| total | 1,893 / 1,915 (98.9 %) | 826 / 851 (97.1 %) | pass |

### Layout per unit

The small build laid out unit by unit on ASAP7 at 3,012 ps (`make pnr`,
`doc/synthesis.rst`). Slack is the worst over all paths at each corner, from
the routed block with extracted parasitics. A row passes with every net
routed, no router violation and no negative slack. The rows of `seq`,
`ffe_slice`, `mlsd_pair` and `regs` were measured with the port delays taken
from the ideal clock at the port and have not been run again with the
current constraints, which take them from the clock at one of the unit's
flops.

| Unit | Size | Cells, synthesis / layout | WC setup / hold (ps) | BC setup / hold (ps) | DRC | Routed nets | Result | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `seq` | whole | 1,714 / 2,366 | +1,222 / +35 | +1,549 / +26 | 0 | 2,244 of 2,244 | pass | `pnr-seq` |
| `ffe_slice` | one output symbol of the 12-tap equalizer, full-depth 80-symbol slicer path | 10,536 / 13,220 | +868 / +83 | +1,723 / +38 | 0 | 13,147 of 13,147 | pass | `pnr-ffe_slice` |
| `mlsd_pair` | one detector pair unit | 11,383 / 12,810 | +1,366 / +80 | +1,948 / +40 | 0 | 12,297 of 12,297 | pass | `pnr-mlsd_pair` |
| `regs` | whole | 1,038 / 1,793 | +1,164 / +23 | +1,503 / +22 | 0 | 2,201 of 2,201 | pass | `pnr-regs` |
| `mlsd_stage` | one detector stage (`Pair` = 11) behind launch flops | 11,483 / 15,220 | +887 / +16 | +2,036 / +19 | 0 | 15,295 of 15,295 | pass | `pnr-mlsd_stage` |
| `demap` | whole | 7,353 / 10,076 | +1,502 / +27 | +1,994 / +26 | 0 | 10,396 of 10,396 | pass | `pnr-demap` |
| `target` | whole | 13,694 / 15,385 | +75 / +25 | +1,332 / +26 | 0 | 14,708 of 14,708 | pass | `pnr-target` |
| `skew` | whole | 16,001 / 27,797 | +1,603 / +18 | +1,746 / +19 | 0 | 26,962 of 26,962 | pass | `pnr-skew` |
| `slice_error` | 40 symbols (`Syms`) | 15,198 / 16,772 | +1,405 / +14 | +1,937 / +16 | 0 | 16,563 of 16,563 | pass | `pnr-slice_error` |
| `chase` | one decoder lane with `TestBits` = 1 | 18,019 / 19,859 | +1,518 / +23 | +1,998 / +22 | 0 | 19,513 of 19,513 | pass | `pnr-chase` |

## Known issues

Each failing test below stays in the suite and is listed in
`dv/known_failures.txt`, so that it runs and is reported without failing CI.

- Target 2 cannot be met under the one-step slew invariant
  (`top:cdr_target2_300ppm`, in `make test-long` since this release). At
  +-300 ppm the large build's frequency detector still aliases, so its
  integrator settles at -66.4 and +69.8 ppm (phase lock reads 0 throughout).
- In the model grid, one small-build run (0.5 channel, 0 ppm, start at
  -0.5 UI) loses phase lock once after 1,535 cycles, while the phase pulls
  in toward the eye centre, and locks again at 2,303, without a slip. The six
  acquisition grids on the RTL (`top:cdr_acquire_grid_*_long`) have not been
  run, because each needs 1.5 to 3 hours. The rotation monitors of the lock
  detector have fixed limits.
- Target 3 is missed on the 0.7 channel in both builds (2.84 large, 3.60
  small in the bit-exact lane model), with phase lock held and no symbol
  slip. The jitter study shows that no correction linear in the samples
  meets it even with the true phase (2.11 large, 2.30 small for the best
  per-phase least-squares correction), because the slope of an equalized
  signal with a post-cursor of 0.75 is poorly defined by symbol-spaced
  samples, and the estimate adds about 0.2 (large) and 0.4 (small). Both
  builds' `timing_target3_long` are listed. After the study the fitted
  first-order filter was built, so this stands as a miss with its best
  figure.
- Eye lock does not hold at the noise of target 3 in automatic mode. Eye
  lock is judged on the corrected word, so the target 3 jitter no longer
  counts against it where the correction removes it. In manual mode eye lock
  holds under the jitter on the 0.5 channel at 2.5 LSB rms and the 0.3
  channel at 4.3 LSB rms in both builds (`top:cdr_eye_lock_jitter`), but not
  on the 0.7 channel at 1.22 LSB rms, where the corrected share is 40 to 56
  per 1024 against `EYE_LIMIT` 32 (`top:cdr_eye_lock_jitter_post07`, listed
  for both builds). In the full small-build run of
  `top:timing_target3_auto_long`, at the noise of a 1e-3 symbol error rate
  (4.30, 3.00 and 1.24 LSB rms), eye lock was not set in any measured cycle
  on the 0.3 and 0.5 channels with or without jitter, and without jitter it
  came and went, so the sequencer restarted equalizer adapt twice on each.
  The eye rule therefore fails at that noise without jitter as well. On the
  0.7 channel the jitter-free run held eye lock and `DATA_VALID`, while the
  jittered run was restarted by two eye losses and ended at a symbol error
  rate of 0.28. The large build has not been run. In the lane model
  (`python -m dv.studies.eye_study`, one seed, 40 lock windows per case)
  adapted lanes at the target 3 noise reach shares of 41 to 59 per 1024
  under jitter, while the start set on the noise-free 0.7 channel gives 51
  to 71, so no `EYE_LIMIT` at `FRACTION` 24 (nor at 16 or 32) separates
  them with margin, and the reset values are unchanged. A different eye
  measure is needed.
- An all-zero payload does not carry what the trims need. A sub-ADC that
  sees one level cannot have its offset and gain told apart, and 2 of the 16
  sub-ADCs of the small build (18 of 32 of the large) never see a second
  level on that payload. From the start set both builds come up on it,
  because a tap votes only when its inputs show both signs, but every trim
  keeps its start value, 7.07 (offset) and 6.95 (gain) LSB rms from the
  compensating trims in the small build and 7.69 and 5.91 in the large
  (`top:adapt_trims`, both builds listed). The levels and trims vote only in
  a period that decides every level at least N/16 times, so after
  convergence on random payload they hold through 16,000 cycles of all-zero
  payload, and `top:adapt_trims_idle_hold` passes in both builds (trims moved
  0.25 and 0.43 LSB rms small, 0.47 and 0.31 large, levels within 1).
- The large-build runs of `seq_short_drop`, `seq_inverted_main_tap`,
  `seq_lock_limit_path` and `adapt_trims` run only in `make test-long`, for
  the CI time. The re-acquisition ones passed on the RTL before the tap-vote
  rule, and `seq_inverted_main_tap` has not been run on the large build of
  this release. `adapt_swap_between_updates`,
  `adapt_freeze_and_steps`, `adapt_trims` and `adapt_trims_idle_hold` of the
  large build were run on the current RTL with the other adaptation tests
  (`doc/verification.rst`).
- The timing correction missed 3,012 ps by 2,627 ps in the whole large
  build and by 880 ps in the small one (`make synth`, `make synth-small`),
  because its phase estimate summed the votes of a whole word into each
  window in one cycle. It was rebuilt with one registered sum per block and
  windows formed from those sums. On its own, the rebuilt unit with the
  fitted slope filter meets its limits: 341,556 cells and +702 ps in the
  large build, 178,246 cells and +831 ps in the small (`make -f
  syn/Makefile synth-timing_corr`). The whole builds have not been
  synthesized with it.
- The large build's figures come from a run whose database step after the
  netlist was stopped at 16 GB of memory. Its netlist was then timed by the
  per-unit script by hand. `make synth` now stops at the netlist, and has
  not been run end to end since that change. A detector block holds about
  395,000 cells with the hierarchy kept, against 221,660 flattened.
- `make pnr` lays out the small build unit by unit. The equalizer group and
  the slicer are laid out as one output symbol of the equalizer with the
  full-depth slicer path (`ffe_slice`), the detector block as one pair unit
  and one stage (`mlsd_pair`, `mlsd_stage` with `Pair` = 11), the decoder
  lane with `TestBits` = 1, the timing correction as its one-block slice
  (`tc_slice`, 36,935 cells in `synth-tc_slice`) and the slicer error at 40 symbols (`Syms`). The other units
  are laid out whole. The layouts of the codeword lock, the clock recovery,
  the monitor and the timing correction slice have not been run for lack of
  machine time. The
  sequencer, register block, equalizer slice and pair unit rows were
  measured before the port delays were taken from the clock tree and have
  not been run again. The sample capture and the adaptation unit are over
  40,000 cells and have no parameter that reduces them, so they have no
  layout run (`doc/synthesis.rst`).
- The 32-bit monitor counters are checked for saturation only in the model's
  own tests, since about 4e9 events would be needed on the RTL.
- `top:seq_counter_saturation_long` needs about 1.1 million cycles and
  was stopped after 51 minutes, at a correct count of 1,000. Saturation of
  the restart counters is proved instead (`make formal`, `seq_steps`).
- `.ci/run` misses the half-hour aim on 8 cores and the budget of 120
  CPU minutes. Its last complete run took 65 minutes and 332 CPU minutes,
  and on this release `make test` alone took 31 minutes on 8 cores (see
  above). Every top-level fault row still builds its own copy of the small
  top, and no run on two cores has been made; it would exceed the
  120-minute limit there.
- The saturation arms of the timing correction's window (`avr_tc_window`)
  and of its reference check are never reached in CI, because no CI test
  drives the phase estimate to its limit. They count as missed.
- Four cover points are left out in `dv/coverage/exclusions.txt`: a swap
  with a shadow write and two B slots in a row cannot occur, and the
  saturation of a 32-bit monitor counter and of a histogram bin are not
  reached within the run time of `make test`.
