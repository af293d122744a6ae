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

## Release 1.0

Release 1.0 has every feature above in RTL in both builds, and the lane
brings itself up from reset in automatic mode. No hang is known, and no
valid codeword has been seen wrong without a flag. A codeword with three or
more errors can be miscorrected and flagged as corrected, as any
double-error-correcting code allows (Known issues). Every missed target and
failing test is in Known issues with its reason, and Measured results gives
each figure with the make target that measured it.

| Target | Large build | Small build |
| --- | --- | --- |
| 1. Latency of exactly 48 cycles | met | met |
| 2. CDR lock at +-300 ppm within 4,000 cycles | missed (tracking limit +-97.7 ppm) | missed (+-195 ppm) |
| 3. Jitter SER at most twice the jitter-free SER | met on 0.3 and 0.5; on 0.7 missed at the reset gain (2.87), met in automatic mode (1.28) | met on 0.3 and 0.5; missed on 0.7 (3.67 at the reset gain, 3.57 in automatic mode) |
| 4. Detector SER at most 1.25 times ML | met (1.01, 0.98, 1.20) | met (1.04, 0.99, 1.20) |

| Sign-off check | Result |
| --- | --- |
| `make test` (`.ci/run`) | Every CI test passes in both builds, and the known failures are reported without failing the run |
| `make coverage` | 98.9 % of lines and 97.1 % of branches, every unit at least 90 %, every cover point hit or excluded with its reason |
| `make formal` | 15 SymbiYosys tasks pass |
| `make mutants` | 46 deliberate faults: 39 caught, 6 proved equivalent, 1 waived, none surviving |
| `make synth`, `make synth-small` | Both whole builds leave at least 300 ps for wires in every unit at 3,012 ps (large 6,293,670 cells, least +305 ps; small 2,712,790 cells, least +331 ps) |
| `make pnr` | 12 of the 16 layout units of the small build pass at WC and BC with every net routed and no router violation, and their routed netlists leave reset with every output known; the codeword lock misses after two runs, the monitor and the sample capture slice ran out of memory in detailed routing, and the timing correction slice has no run |
| `make netlist-check` | The whole small-build netlist of this release passes `chain_latency_plain` against the model in Verilator. The netlist from before the last two RTL changes also passes it from random initial values, and leaves reset from X in Icarus with every control output known |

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
make netlist-check NETLIST=<file>  # a small-build netlist: reset from X in Icarus, one top test in Verilator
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
adaptation tests. A test marked as a known failure is listed in
`dv/known_failures.txt` with its reason, for every build it fails or was
not run in. It runs and is reported without failing the run. The feature
matrix and the CPU time of each test are in `doc/verification.rst`
(Regression runs).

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
| top | `cdr_eye_lock_jitter_post07` | CI | large, small |
| top | `cdr_integrator_clamp` | CI | large, small |
| top | `cdr_target2_300ppm` | **long only** (known failure) | large, small |
| top | `cdr_acquire_grid` | **long only** | large, small |
| top | `cdr_lock_all_channels_long` | **long only** (known failure, large) | large, small |
| top | `cdr_lock_range_long` | **long only** | large, small |
| top | `cdr_acquire_grid_post03_long` | **long only** | large, small |
| top | `cdr_acquire_grid_post05_long` | **long only** (known failure in both) | large, small |
| top | `cdr_acquire_grid_post07_long` | **long only** (known failure, small) | large, small |
| top | `cdr_beyond_limit_long` | **long only** | large, small |
| top | `cdr_beyond_limit_valid_long` | **long only** | large, small |
| top | `cdr_lock_at_wrap_long` | **long only** | large, small |
| top | `cdr_jitter_lock_long` | **long only** | large, small |
| top | `cdr_eye_lock_start_set` | **long only** | large, small |
| top | `chain_latency_plain` | CI | large, small |
| top | `chain_latency_chase_precode_wraps` | CI | large, small |
| top | `precode_switch_under_traffic` | CI | large, small |
| top | `precode_switch_at_word_end` | CI | large, small |
| top | `timing_chain_jitter` | CI | large, small |
| top | `timing_chain_bypass` | CI | large, small |
| top | `timing_chain_toggle_swap` | CI | large, small |
| top | `timing_target3_long` | **long only** (known failure) | large, small |
| top | `timing_target3_auto_long` | **long only** (known failure) | large, small |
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
| top | `seq_phase_lock_through_adapt` | **long only** | large, small |
| top | `seq_jitter_bring_up` | **long only** (known failure) | large, small |
| top | `adapt_swap_between_updates` | CI | large, small |
| top | `adapt_freeze_and_steps` | CI | large, small |
| top | `adapt_trims` | CI (small), long only (large), known failure in both | large, small |
| top | `adapt_trims_idle_hold` | CI | large, small |
| top | `adapt_swap_meets_update` | CI | large, small |
| top | `adapt_trims_long` | **long only** (known failure) | large, small |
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
| 1. Latency 48 cycles from ADC word to payload | Holds in both builds at the 16 offsets of CI (Chase and precoding on and off), across a re-lock, after a data-path reset, and with the timing correction on and in bypass. At all 160 offsets in the four decoder modes (640 cases) it holds in both builds, and the search on all-zero and all-one payloads locks at the true offset at every offset | CI (`top:latency_all_offsets`, `top:relock_latency`, `top:chain_latency_*`, `top:timing_chain_*`, `top:lock_dp_reset_mid_traffic`), `make test-long` (`top:latency_all_offsets_long`, `top:lock_search_idle_payloads_long`) |
| 2. CDR lock at +-300 ppm within 4,000 cycles | Missed (one code step per cycle limits tracking to +-97.7 ppm large and +-195 ppm small), and phase lock never reads 1 there. Up to 0.92 of the slew limit the RTL locks in both builds (89.8 and 179.7 ppm). In the model grid to +-0.9 of the limit (both builds, three channels, eight phases) 431 of 432 runs meet the requirement, the latest locking after 3,071 cycles. In the same grid on the RTL (56 runs per channel and build) 333 of 336 runs meet it. Every run locks within 4,000 cycles, the latest after 2,305 cycles (large) and 3,329 (small), and three drop lock afterwards, one of them with symbol slips (Known issues). At 0 and +-0.92 of the limit on every channel from four phases, 71 of the 72 runs read phase lock after 3,000 cycles (one large-build run did not, Known issues). Past the limit, at 1.001 of it and at +-300 ppm, phase lock never read 1 and valid never rose over 200,000 cycles per case in either build | CI (`top:cdr_beyond_limit`), `make test-long` (`top:cdr_target2_300ppm`, `top:cdr_acquire_grid`, `top:cdr_lock_all_channels_long`, `top:cdr_beyond_limit_long`, `top:cdr_beyond_limit_valid_long`, `top:cdr_lock_range_long`, `top:cdr_acquire_grid_post03_long`, `_post05_long`, `_post07_long`), `python -m dv.studies.cdr_acq_study` (`doc/cdr_lock_range.rst`) |
| 3. Jitter: SER at most 2x the jitter-free SER | With the rebuilt timing correction, in the bit-exact lane model at the reset gain (1e6 symbols, 1.5e6 on 0.7): large 1.27, 1.38 and 2.84 (95 % interval 2.45 to 3.22), small 1.30, 1.43 and 3.60 (3.23 to 3.97) on the 0.3, 0.5 and 0.7 channels, intervals from batches of whole jitter periods. Missed on the 0.7 channel in both builds, with phase lock held and no slip. The long test's own model runs (3e6 symbols) give large 1.27, 1.39 and 2.87 (2.63 to 3.12), small 1.33, 1.45 and 3.67 (3.38 to 3.97), and its RTL runs at the same noise under jitter match the model word for word on every channel. The RTL matches the model word for word under jitter with the correction on, in bypass, across a bypass toggle and across bank swaps in CI. In automatic mode on the RTL (3e6 symbols, eye lock held, no restart): large 1.44, 1.30 and 1.28 (1.05 to 1.50), small 1.46, 1.37 and 3.57 (2.75 to 4.38), missed on the small build's 0.7 channel (see known issues) | `python -m dv.studies.jitter_study built` (`doc/jitter_study.rst`), CI (`top:timing_chain_jitter`, `top:timing_chain_bypass`, `top:timing_chain_toggle_swap`), `make test-long` (`top:timing_target3_long`, `top:timing_target3_auto_long`) |
| 4. Detector SER at most 1.25x floating-point ML at 1e-3 | Through the three channel models (2e6 symbols): 0.3: 1.04 small, 1.01 large; 0.5: 0.99, 0.98; 0.7: 1.20 (95 % interval 1.14 to 1.26) small, 1.20 (1.13 to 1.26) large. Met, with a thin margin on 0.7 | `make test-long` (`mlsd:target4_channel_*`, `doc/verification_mlsd.rst`) |
| Convergence from reset in automatic mode | Data valid after AUTO, bound 20,999 cycles, all three channels: large 6,046 (0.3), 5,438 (0.5), 5,551 (0.7); small 8,992 (0.3, after one lock-step timeout), 5,479 (0.5), 5,704 (0.7). Payload and every model output match, on this release as on the RTL before taps voted only on inputs of both signs | CI (`top:seq_converge_reset`, `top:seq_converge_reset_post07`), `make test-long` (`top:seq_converge_reset_long`, both builds) |
| Convergence from random coefficients | All three channels, with and without a negative main tap: valid after 5,434 to 6,021 cycles (large) and 5,523 to 8,475 cycles (small, the 0.3 runs after one lock-step timeout), on this release | CI (`top:seq_converge_random`), `make test-long` (`top:seq_converge_random_long`, both builds) |
| Re-acquisition | Large build: valid again 5,439 cycles after a hardware reset and 5,437 after a data-path reset in traffic; after 3,000 cycles of zero or noise input, 4,850 to 4,877 cycles after the return on all channels (small 5,007 to 8,669); a 40-cycle drop recovers in 199 cycles without CDR acquire; an inverted main tap reaches CDR acquire after 13,179 cycles (bound 14,855); the lock-step limit path is valid 2,224 cycles after the fix. At the noise of a 1e-3 detector error rate 19 of 219 lock steps timed out (0.087, SER 7.3e-4) in the large build and 7 of 207 (0.034, SER 5.6e-4) in the small build, against p = 0.150. The large-build and long runs used the RTL before the tap-vote rule | CI (`top:seq_*`; `seq_short_drop`, `seq_inverted_main_tap` and `seq_lock_limit_path` small only), `make test-long` (their large copies, `top:seq_loss_of_signal_long`, `top:seq_reacquire_statistics`, `top:seq_reacquire_statistics_long`) |
| Estimates and levels in steady traffic | Over 30,000 cycles on every channel in both builds, H0 within 2, H1 within 4, levels within 1, span held | `make test-long` (`top:adapt_steady_long`) |
| Sequencer and adaptation controls | Restart points (loss of signal, phase, eye and codeword lock), step timeouts and the lock-step limit, output gating in both modes, loss-of-signal window and threshold, the start-set rules with frozen groups and with a bank swap in the same cycle, and the register clamps match the model in both builds | CI (`top:seq_restart_points`, `top:seq_step_timeouts`, `top:seq_valid_gating`, `top:seq_los_config`, `top:control_start_set`, `top:control_clamps`) |
| Every codeword with at most two errors comes back exact | All 12,720 double-error pairs, Chase on and off and with adversarial reliabilities on the decoder bench, Chase off at the top level in CI | CI (`chase:double_errors_*`, `top:double_error_sweep_top`) |
| No corrected codeword with a nonzero syndrome | Assertion in `avr_chase` in every test, and re-encoding checks on the decoder bench | CI |
| Interpolator code moves at most one step per cycle | Assertion in `avr_rxdsp`, checked every cycle of every closed-loop test | CI |
| Random initial values | The decoder's case tests and the top's plain chain test pass from random initial values on three seeds in both builds | CI (`chase` bench with seeds 11 and 23 as well as 5, `top:chain_latency_plain_init*`) |
| Register map and monitors | The C header, the documents and the RTL agree register by register in every window. Every monitor matches the model in both builds, with PRBS errors at known positions, a pattern change, snapshots and clears | CI (`top:regs_*`, `top:mon_*`) |
| Unit timing before placement, ASAP7 slow corner, 3,012 ps | Detector block 221,660 cells (was 470,479), worst slack +1,201 ps; pair unit +1,491 ps, stage +1,391 ps. Clock recovery +692 ps (lock path +1,230 ps), monitor +1,384 ps, sequencer +1,419 ps, register block +1,358 ps, adaptation +514 ps (ABC area script, the speed script stops in ABC), and its register window summed across the register block at least +905 ps (`synth-window`). The FFE and decoder unit figures are from the first build | `make synth-units` and the per-unit targets (`doc/synthesis.rst`) |
| Whole builds, hierarchy kept, each unit timed on its own | Small build of this release: 2,712,790 cells, 331,889 um2 (ABC area script). Every unit leaves at least 300 ps for wires: the target unit +331 ps, the timing correction +999 ps, the adaptation unit +648 ps (-240 ps before the vote totals of the absent taps and sub-ADCs became constants and the trim range checks moved behind the trim registers). Large build of this release (`make synth` to the netlist, 71 minutes, 5.4 GB): 6,293,670 cells, 768,183 um2, every unit at least +305 ps (the adaptation unit, then the target unit at +331 ps) | `make synth-small`, `make synth` (`doc/synthesis.rst`) |
| Rebuilt timing correction on its own, at most 400,000 cells (large build, flattened) and at least +300 ps in both builds | Met in both builds with the fitted slope filter (ABC speed script): large 341,556 cells, 41,450 um2, worst slack +702 ps; small 178,246 cells, 21,652 um2, +831 ps, both at the block sum register from `error_i`. With the hierarchy kept, the block estimates hold 50,395 cells (large) and 26,239 (small), and the correction 328,983 and 166,455, of which 169,955 and 85,928 are the slope filter. The one-block slice of the small build holds 36,935 cells with +1,010 ps | `make -f syn/Makefile synth-timing_corr` (`BUILD=large`, `BUILD=small`), `synth-timing_corr_parts`, `synth-tc_slice` (`doc/synthesis.rst`) |
| Layout of the small build, unit by unit, ASAP7 at 3,012 ps, WC and BC | Twelve units pass, with every net routed, no router violation and no negative slack at either corner: the sequencer, the register block, the demapper, the target unit and the detector skew whole, the equalizer slice, one detector pair unit, one detector stage, the slicer error at 40 symbols, the decoder lane with one test bit, the clock recovery with 20 kept symbols and the adaptation unit with the bank write of five taps (table below). The routed netlist of each of them leaves reset with every output known, started from X in Icarus (`pnr-netlist-<unit>`). The target unit keeps only +75 ps of setup slack at WC. The codeword lock misses after two runs, the runs of the monitor and the sample capture slice were stopped in detailed routing when the machine ran out of memory, and the timing correction slice has no run (Known issues) | `make pnr`, `make -f syn/Makefile pnr-<unit>` (`doc/synthesis.rst`) |
| Whole small-build netlist in simulation (hierarchy kept, 2,710,697 cells) | `chain_latency_plain` passes on the synthesized netlist with the Liberty cell functions in Verilator: lock at both offsets, 1,202 and 1,028 codewords checked by latency, no model mismatch, also from random initial values. 23 libraries built in 1,379 s (1.2 GB peak), the top in 223 s (0.9 GB), the test in 15 s. This netlist is from before the last two RTL changes; on the netlist of this release's RTL (2,712,790 cells) the test passes with the same counts (1,732 s wall for the step, 1.2 GB). On the older netlist, started from X in Icarus, every output is known from the first reset cycle on, with the APB idle, but only with the memory limit raised to 14 GB: `iverilog` needs 10.9 GB (749 s) and `vvp` 4.2 GB (939 s); under the 10 GB limit `iverilog` stops after 425 s | `make netlist-check NETLIST=<file>` (`doc/verification.rst`, Netlist checks) |
| Coverage of `rtl/`, target 90 % of lines and branches per unit | Lines 98.9 % and branches 97.1 % in total, every unit at or above 90 % (lowest: `ffe` branches 90.3 %). Every cover point hit in each build where it exists, four left out with their reasons. Taken from the same simulations as `make test` | `make coverage` (after `make test`, in `.ci/run`), per-unit table below |
| Deliberate faults | 46 rows in `dv/mutants/mutants.tsv` (deliberate test bugs, applied to a copy), one of them (m56) drawn on the rebuilt timing correction. CI runs every row of every unit. Each bench (top small, detector small, decoder) is built once with every row of that bench as an alternative chosen at run time by a plusarg, in a copy of `rtl/` only, and a row whose line cannot hold the choice (m05, a generate condition) gets its own build: 39 caught, 6 proved equivalent by eqy on their module, 1 waived (m28, whose line is in simulation-only checks), no known survivor. The whole table has not been run since m05 and m15 came back, only those rows and m28 | `make mutants`, `make mutants-prove` (the proofs, which `make mutants` runs first) |
| Formal proofs | All 15 SymbiYosys tasks pass: 12 unbounded proofs (abc pdr or k-induction) and 3 cover tasks, for the interpolator slew, the codeword lock counts, the coefficient banks with their ownership and post-cursor ratio refusals under an APB4 master, the sequencer's step limits, re-acquisition bounds and counter saturation, the APB responses and the delay-line order (152 CPU seconds, 118 s wall on two cores) | `make formal` (`doc/verification.rst`) |

`.ci/run` was run on a clean clone of this release with an empty home
folder on the 8-core machine, beside a netlist check on two of its cores. It
passed every target in 22 minutes and 87 CPU minutes. A run restricted to
two cores (`taskset -c 0,1`), on a clean clone of an earlier design of this
release (before the eye-lock reset, the shared beyond-limit run, the lint's
level split, the automatic-mode target 3 measurement, the adaptation timing
fixes and the fault-table repairs), passed every target in 65 minutes and
111 CPU minutes. Each make target's wall and CPU time, as `.ci/run` prints
them:

| Target | 8 cores, wall (s) | 8 cores, CPU (s) | 2 cores, earlier design, wall (s) | 2 cores, earlier design, CPU (s) |
| --- | --- | --- | --- | --- |
| `venv` | 19 | 18 | 31 | 30 |
| `lint` (beside `test`) | 56 | 78 | 460 | 263 |
| `elab` (beside `test`) | 241 | 271 | 552 | 352 |
| `test` | 586 | 3,339 | 2,978 | 4,558 |
| `coverage` | 5 | 5 | 7 | 7 |
| `formal` | 49 | 100 | 66 | 124 |
| `mutants` | 647 | 1,434 | 813 | 1,341 |
| whole run | 1,306 | 5,245 | 3,896 | 6,675 |

In the 8-core `make test` the top benches took 1,575 CPU-s (large, 74 test
cases) and 1,217 (small, 78), coverage builds included, the decoder bench
206, the detector benches 184 and 116, and the model tests 40. 438 test
cases passed and the known failures were reported. CPU figures on this
machine depend on its load: with other builds on every core the same
coverage builds of the top level took 1,393 and 900 CPU-s, against 657 and
429 on two quiet cores.

### Coverage per unit

Lines and branches of `rtl/<unit>/` from `make coverage` after the `make
test` of `.ci/run` on a clean clone (both builds merged, every CI test of the
top, detector and decoder benches). The exclusions, each with its reason,
are in `dv/coverage/exclusions.txt`.

| Unit | Lines | Branches | Result |
| --- | --- | --- | --- |
| `adapt` | 352 / 356 (98.9 %) | 149 / 156 (95.5 %) | pass |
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
| total | 1,901 / 1,923 (98.9 %) | 826 / 851 (97.1 %) | pass |

### Layout per unit

The small build laid out unit by unit on ASAP7 at 3,012 ps (`make pnr`,
`doc/synthesis.rst`). Slack is the worst over all paths at each corner, from
the routed block with extracted parasitics. A row passes with every net
routed, no router violation and no negative slack.

| Unit | Size | Cells, synthesis / layout | WC setup / hold (ps) | BC setup / hold (ps) | DRC | Routed nets | Result | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `seq` | whole | 1,714 / 2,264 | +1,222 / +25 | +1,549 / +24 | 0 | 2,142 of 2,142 | pass | `pnr-seq` |
| `ffe_slice` | one output symbol of the 12-tap equalizer, full-depth 80-symbol slicer path | 10,536 / 12,202 | +741 / +28 | +1,650 / +23 | 0 | 12,129 of 12,129 | pass | `pnr-ffe_slice` |
| `mlsd_pair` | one detector pair unit | 11,383 / 12,436 | +1,258 / +17 | +1,884 / +23 | 0 | 11,923 of 11,923 | pass | `pnr-mlsd_pair` |
| `regs` | whole | 1,038 / 1,759 | +1,185 / +30 | +1,519 / +30 | 0 | 2,167 of 2,167 | pass | `pnr-regs` |
| `mlsd_stage` | one detector stage (`Pair` = 11) behind launch flops | 11,483 / 15,220 | +887 / +16 | +2,036 / +19 | 0 | 15,295 of 15,295 | pass | `pnr-mlsd_stage` |
| `demap` | whole | 7,353 / 10,076 | +1,502 / +27 | +1,994 / +26 | 0 | 10,396 of 10,396 | pass | `pnr-demap` |
| `target` | whole | 13,694 / 15,385 | +75 / +25 | +1,332 / +26 | 0 | 14,708 of 14,708 | pass | `pnr-target` |
| `cwlock` | whole | 36,776 / not finished | not measured | not measured | 10,977 after the first pass, 7,985 at 30 % of the second (12,102 after the first pass at 40 % utilization) | not finished | second run, at 25 % utilization, stopped in detailed routing when the machine ran out of memory | `pnr-cwlock` |
| `mon` | whole | 34,607 / not finished | not measured | not measured | 1,704 at 30 % of the first pass | not finished | stopped twice in detailed routing when the machine ran out of memory | `pnr-mon` |
| `tc_slice` | one block of the timing correction (`Blocks` = 1) | 36,935 in `synth-tc_slice` / not run | not measured | not measured | not measured | not run | not run for lack of machine time | none |
| `skew` | whole | 16,001 / 27,797 | +1,603 / +18 | +1,746 / +19 | 0 | 26,962 of 26,962 | pass | `pnr-skew` |
| `slice_error` | 40 symbols (`Syms`) | 15,198 / 16,772 | +1,405 / +14 | +1,937 / +16 | 0 | 16,563 of 16,563 | pass | `pnr-slice_error` |
| `chase` | one decoder lane with `TestBits` = 1 | 18,019 / 19,859 | +1,518 / +23 | +1,998 / +22 | 0 | 19,513 of 19,513 | pass | `pnr-chase` |
| `cdr_slice` | clock recovery with 20 distinct symbols repeated over the 80-symbol word, full-depth sums (`Kept`) | 21,274 / 22,701 | +312 / +22 | +1,439 / +23 | 0 | 22,273 of 22,273 | pass | `pnr-cdr_slice` |
| `adc_cap_slice` | sample capture with its 16 sub-ADCs and one symbol each (`SubAdcs`, `Syms`) | 25,396 / not finished | not measured | not measured | 1,664 at 70 % of the first pass | not finished | killed in detailed routing at the machine's memory limit | `pnr-adc_cap_slice` |
| `adapt_slice` | adaptation unit with the bank write of the first five taps only (`KeptTaps`) | 34,208 / 38,799 | +383 / +24 | +1,321 / +24 | 0 | 37,452 of 37,452 | pass | `pnr-adapt_slice` |

## Known issues

One line each, with its reason. Failing tests stay in the suite and are
listed in `dv/known_failures.txt`, so they run and are reported without
failing CI. The measurements behind each line are in `doc/verification.rst`
(Known issues in detail) and the documents named there.

| Issue | Reason | Measured by |
| --- | --- | --- |
| Target 2 missed in both builds: no lock at +-300 ppm | One interpolator step per cycle limits tracking to +-97.7 ppm (large) and +-195 ppm (small), and the frequency detector aliases at +-300 ppm | `make test-long` (`top:cdr_target2_300ppm`) |
| Target 3 missed on the 0.7 channel: 2.87 (large) and 3.67 (small) at the reset gain, and 3.57 on the small build in automatic mode | Symbol-spaced samples define the slope of a signal with a post-cursor of 0.75 poorly, and no correction linear in the samples meets it even with the true phase (2.11 large, 2.30 small) | `make test-long` (`top:timing_target3_long`, `top:timing_target3_auto_long`), `python -m dv.studies.jitter_study built` |
| Automatic bring-up under the target 3 jitter often restarts (18 of 50 seeds small, 25 of 50 large on 0.7), and `top:seq_jitter_bring_up` fails on the small build | The phase walk after CDR acquire turns into a rotation that phase lock misses for thousands of cycles, and the large build's 4-cycle rotation monitor reads the jitter as rotation | `python -m dv.studies.bring_up_study`, `make test-long` (`top:seq_jitter_bring_up`) |
| Three of the 336 RTL acquisition-grid runs drop phase lock after setting it, one of them (small, 0.7 channel, -58.6 ppm) with 13 symbol slips | Not analysed | `make test-long` (`top:cdr_acquire_grid_post05_long`, `_post07_long`) |
| One of the large build's 36 runs of `top:cdr_lock_all_channels_long` (0.5 channel, -89.8 ppm, from +0.25 UI) reads no phase lock after 3,000 cycles, with its phase settled within tolerance | Not analysed; the test reads lock only at its end | `make test-long` (`top:cdr_lock_all_channels_long`) |
| Eye lock holds at the target 3 noise with a margin of only about 1.25 | No threshold at or beyond half the level spacing separates adapted lanes from damaged ones, because the slicer holds an inner level's error within half a spacing | `python -m dv.studies.eye_study` |
| Wrong codewords can leave with only the corrected flag (659 of 3,352 wrong codewords in the bring-up study; none without a flag) | A t=2 BCH code miscorrects some patterns of three or more errors | `python -m dv.studies.bring_up_study` |
| The offset and gain trims keep their start values on an all-zero payload, and on the small build's 0.3 channel that payload gives no valid codeword within 20,999 cycles (`top:adapt_trims`, `top:adapt_trims_long`) | A sub-ADC that sees one level cannot have its offset and gain told apart, and 2 of 16 (small) and 18 of 32 (large) never see a second level | `make test`, `make test-long` |
| One of 17 small-build lane-model runs on the 0.3 channel did not converge from the start set | It stayed in CDR acquire with the integrator beyond `INTEG_LIMIT` | `python -m dv.studies.conv_study` |
| The 32-bit monitor counters' saturation is checked only in the model's own tests | About 4e9 events would be needed on the RTL | `make test` (model tests) |
| The saturation arms of the timing correction's window and of its reference check are never reached in CI | No CI test drives the phase estimate to its limit | `make coverage` |
| `.ci/run` has little margin on two cores: 87 CPU minutes on 8 cores for this release, 111 CPU minutes and 65 minutes on two cores for an earlier design, against 120 | Model builds with coverage and the lane model dominate, and CPU time grows by up to about twice on a loaded machine | `.ci/run` |
| Four cover points are left out (`dv/coverage/exclusions.txt`) | A swap with a shadow write and two B slots in a row cannot occur, and a 32-bit monitor counter or a histogram bin does not saturate within `make test` | `make coverage` |
| The large-build copies of `seq_short_drop`, `seq_inverted_main_tap`, `seq_lock_limit_path` and `adapt_trims` run only in `make test-long` | CI time | `make test-long` |
| `make pnr`: four of the sixteen layout units have no passing run. The codeword lock misses after two runs (7,985 router violations when the second was stopped at 15.0 GB), the monitor's two runs and the sample capture slice's run were stopped in detailed routing when the machine ran out of memory, and the timing correction slice has no run | Router memory of 9 to 15 GB per unit on a 24 GB machine shared with the other jobs, and machine time | `make pnr` |
| The reset check from X in Icarus ran only on the small build's netlist from before the last two RTL changes (the `CDR_EYE_CFG` reset and the adaptation unit's totals and range checks), and one top-level test leaves parts of the netlist unexercised (a gate changed in the demapper of a copy was not caught) | Machine time (the Icarus step takes about 28 minutes and 11 GB); `chain_latency_plain` runs with precoding and Chase off | `make netlist-check` |
